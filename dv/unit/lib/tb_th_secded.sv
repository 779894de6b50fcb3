// =============================================================================
// tb_th_secded.sv : SECDED encoder and decoder error coverage
// =============================================================================

module tb_th_secded #(
    parameter int unsigned DATA_W        = 64,
    parameter int unsigned RANDOM_WORDS  = 2000,
    parameter int unsigned EXHAUST_WORDS = 6
);

  localparam int unsigned CHECK_W = th_secded_pkg::check_width(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [ DATA_W-1:0] stored_data;
  logic [CHECK_W-1:0] stored_check;
  logic [ DATA_W-1:0] corrected_data;
  logic [CHECK_W-1:0] corrected_check;
  logic               error;
  logic               single;
  logic               double;

  th_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (data),
      .o_check(check)
  );

  th_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data  (stored_data),
      .i_check (stored_check),
      .o_data  (corrected_data),
      .o_check (corrected_check),
      .o_error (error),
      .o_single(single),
      .o_double(double)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  int unsigned decodes = 0;

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < DATA_W; i += 32) word = (word << 32) | DATA_W'($urandom());
    return word;
  endfunction

  task automatic encode(input logic [DATA_W-1:0] value, output logic [CHECK_W-1:0] code);
    data = value;
    #1;
    code = check;
  endtask

  // Present a codeword with the given bits of {check, data} flipped
  task automatic decode(input logic [DATA_W-1:0] value, input logic [CHECK_W-1:0] code,
                        input logic [CODE_W-1:0] flips);
    {stored_check, stored_data} = {code, value} ^ flips;
    #1;
    decodes++;
  endtask

  task automatic expect_clean(input logic [DATA_W-1:0] value, input logic [CHECK_W-1:0] code);
    decode(value, code, '0);
    if (error || single || double || corrected_data != value || corrected_check != code)
      $fatal(
          1,
          "tb_th_secded: clean word %h flagged (error %b single %b double %b)",
          value,
          error,
          single,
          double
      );
  endtask

  task automatic expect_single(input logic [DATA_W-1:0] value, input logic [CHECK_W-1:0] code,
                               input int unsigned position);
    decode(value, code, CODE_W'(1) << position);
    if (!error || !single || double || corrected_data != value || corrected_check != code)
      $fatal(
          1,
          "tb_th_secded: flip of bit %0d in %h not corrected (error %b single %b double %b)",
          position,
          value,
          error,
          single,
          double
      );
  endtask

  task automatic expect_double(input logic [DATA_W-1:0] value, input logic [CHECK_W-1:0] code,
                               input int unsigned first, input int unsigned second);
    decode(value, code, (CODE_W'(1) << first) | (CODE_W'(1) << second));
    if (!error || single || !double)
      $fatal(
          1,
          "tb_th_secded: flips of bits %0d and %0d in %h not flagged double",
          first,
          second,
          value
      );
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  initial begin
    logic        [ DATA_W-1:0] value;
    logic        [ DATA_W-1:0] other;
    logic        [CHECK_W-1:0] code;
    logic        [CHECK_W-1:0] other_code;
    logic        [CHECK_W-1:0] sum_code;
    logic        [CHECK_W-1:0] columns    [DATA_W];
    int unsigned               first;
    int unsigned               second;
    int unsigned               third;

    // Width: the smallest Hamming r with 2**r >= DATA_W + r + 1, plus parity
    if ((2 ** (CHECK_W - 1)) < DATA_W + CHECK_W || (2 ** (CHECK_W - 2)) >= DATA_W + CHECK_W - 1)
      $fatal(1, "tb_th_secded: check width %0d is not minimal for %0d bits", CHECK_W, DATA_W);
    if ((DATA_W == 33 && CHECK_W != 7) || (DATA_W == 64 && CHECK_W != 8) ||
        (DATA_W == 65 && CHECK_W != 8) || (DATA_W == 68 && CHECK_W != 8))
      $fatal(1, "tb_th_secded: check width %0d for %0d data bits", CHECK_W, DATA_W);

    // Code structure: linear, and every data column distinct with odd weight
    // of at least three, which with unit check columns gives distance four.
    encode('0, code);
    if (code != '0) $fatal(1, "tb_th_secded: zero data has check %h", code);
    for (int unsigned d = 0; d < DATA_W; d++) begin
      encode(DATA_W'(1) << d, columns[d]);
      if ($countones(columns[d]) < 3 || $countones(columns[d]) % 2 == 0)
        $fatal(1, "tb_th_secded: column %0d is %b", d, columns[d]);
      for (int unsigned e = 0; e < d; e++)
      if (columns[e] == columns[d]) $fatal(1, "tb_th_secded: columns %0d and %0d equal", e, d);
    end
    for (int unsigned n = 0; n < RANDOM_WORDS; n++) begin
      value = random_data();
      other = random_data();
      encode(value, code);
      encode(other, other_code);
      encode(value ^ other, sum_code);
      if (sum_code != (code ^ other_code)) $fatal(1, "tb_th_secded: encoder is not linear");
    end

    // Exhaustive singles and doubles on a few words, including all zeros and all ones
    for (int unsigned n = 0; n < EXHAUST_WORDS; n++) begin
      value = (n == 0) ? '0 : (n == 1) ? '1 : random_data();
      encode(value, code);
      expect_clean(value, code);
      for (int unsigned p = 0; p < CODE_W; p++) expect_single(value, code, p);
      for (int unsigned p = 0; p < CODE_W; p++)
      for (int unsigned q = p + 1; q < CODE_W; q++) expect_double(value, code, p, q);
    end

    // Random words with every single flip and random doubles and triples
    for (int unsigned n = 0; n < RANDOM_WORDS; n++) begin
      value = random_data();
      encode(value, code);
      expect_clean(value, code);
      for (int unsigned p = 0; p < CODE_W; p++) expect_single(value, code, p);

      repeat (8) begin
        first  = $urandom_range(CODE_W - 1);
        second = $urandom_range(CODE_W - 2);
        if (second >= first) second++;
        expect_double(value, code, first, second);
      end

      // Distance four means three flips are never taken for a clean word
      repeat (4) begin
        first  = $urandom_range(CODE_W - 1);
        second = $urandom_range(CODE_W - 1);
        third  = $urandom_range(CODE_W - 1);
        if (first != second && second != third && first != third) begin
          decode(value, code,
                 (CODE_W'(1) << first) | (CODE_W'(1) << second) | (CODE_W'(1) << third));
          if (!error || (single == double))
            $fatal(
                1, "tb_th_secded: triple flip %0d %0d %0d in %h missed", first, second, third, value
            );
        end
      end
    end

    $display("tb_th_secded: DATA_W %0d CHECK_W %0d, %0d decodes", DATA_W, CHECK_W, decodes);
    $display("PASS tb_th_secded");
    $finish;
  end

endmodule
