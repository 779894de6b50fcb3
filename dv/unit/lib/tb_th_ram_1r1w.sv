// =============================================================================
// tb_th_ram_1r1w.sv : th_ram_1r1w against an array model
// =============================================================================

module tb_th_ram_1r1w #(
    parameter int unsigned DEPTH  = 13,
    parameter int unsigned WIDTH  = 39,
    parameter int unsigned CYCLES = 40000
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------

  logic        clk;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_ram_1r1w: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_mask;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  th_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_mask(wr_mask),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  // ---------------------------------------------------------------------------
  // Model and checks
  // ---------------------------------------------------------------------------

  logic        [WIDTH-1:0] model            [DEPTH];
  bit          [WIDTH-1:0] known            [DEPTH];
  logic        [WIDTH-1:0] expected_read;
  logic        [WIDTH-1:0] expected_care;
  bit                      read_done;

  int unsigned             reads = 0;
  int unsigned             writes = 0;
  int unsigned             collisions = 0;
  int unsigned             checked_bits = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return random_word();
      2: return random_word() & random_word();
      default: return WIDTH'(1) << $urandom_range(WIDTH - 1);
    endcase
  endfunction

  // A read checks only bits the model knows. On a same-row write the
  // written bits are unknown for that read and known afterwards.
  initial begin
    for (int r = 0; r < DEPTH; r++) known[r] = '0;
    read_done = 0;
    wr_en = 0;
    rd_en = 0;
    wr_addr = '0;
    rd_addr = '0;
    wr_mask = '0;
    wr_data = '0;
    for (int unsigned n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      if (read_done) begin
        for (int b = 0; b < WIDTH; b++) begin
          if (expected_care[b]) begin
            checked_bits++;
            if (rd_data[b] !== expected_read[b])
              $fatal(
                  1, "tb_th_ram_1r1w: bit %0d read %b, model %b", b, rd_data[b], expected_read[b]
              );
          end
        end
      end
      wr_en = ($urandom_range(9) < 6);
      wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
      wr_mask = random_mask();
      wr_data = random_word();
      rd_en = ($urandom_range(9) < 6);
      rd_addr = ($urandom_range(3) == 0) ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));

      read_done = rd_en;
      if (rd_en) begin
        reads++;
        expected_read = model[rd_addr];
        expected_care = known[rd_addr];
        if (wr_en && wr_addr == rd_addr) begin
          collisions++;
          expected_care &= ~wr_mask;
        end
      end
      if (wr_en) begin
        writes++;
        model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        known[wr_addr] |= wr_mask;
      end
    end

    if (reads < CYCLES / 3 || writes < CYCLES / 3 || collisions < CYCLES / 20 ||
        checked_bits < CYCLES * WIDTH / 8)
      $fatal(
          1,
          "tb_th_ram_1r1w: too few events (reads %0d, writes %0d, collisions %0d, bits %0d)",
          reads,
          writes,
          collisions,
          checked_bits
      );
    $display("tb_th_ram_1r1w: %0d x %0d, %0d reads, %0d writes, %0d collisions", DEPTH, WIDTH,
             reads, writes, collisions);
    $display("PASS tb_th_ram_1r1w");
    $finish;
  end

endmodule
