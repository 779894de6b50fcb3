// =============================================================================
// tb_th_ram_sp.sv : th_ram_sp against an array model
// =============================================================================

module tb_th_ram_sp #(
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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_ram_sp: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic              enable;
  logic              write;
  logic [ADDR_W-1:0] address;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] read_data;

  th_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (enable),
      .i_we   (write),
      .i_addr (address),
      .i_wdata(write_data),
      .o_rdata(read_data)
  );

  // ---------------------------------------------------------------------------
  // Model and checks
  // ---------------------------------------------------------------------------

  logic        [WIDTH-1:0] model           [DEPTH];
  logic        [WIDTH-1:0] expected_read;
  bit                      read_done;

  int unsigned             reads = 0;
  int unsigned             writes = 0;
  int unsigned             held_checks = 0;
  int unsigned             injections = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  initial begin
    int unsigned nonzero_words;
    logic [$clog2(WIDTH)-1:0] flip_bit;
    logic [ADDR_W-1:0] flip_address;

    enable     = 1'b0;
    write      = 1'b0;
    address    = '0;
    write_data = '0;
    read_done  = 1'b0;
    @(negedge clk);

    // The power-up image is random and unknown to the design, so the model
    // starts from a copy of it.
    nonzero_words = 0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      model[i] = u_dut.mem[i];
      if (model[i] != '0) nonzero_words++;
    end
    if (nonzero_words == 0) $fatal(1, "tb_th_ram_sp: power-up contents are all zero");

    for (int unsigned step = 0; step < CYCLES; step++) begin
      // Read data appears one cycle after the read and then holds
      if (read_done) begin
        if (read_data !== expected_read)
          $fatal(1, "tb_th_ram_sp: read %h, model %h", read_data, expected_read);
        held_checks++;
      end

      // Fault injection through the array, as other testbenches do it
      if ($urandom_range(199) == 0) begin
        flip_address = ADDR_W'($urandom_range(DEPTH - 1));
        flip_bit = ($clog2(WIDTH))'($urandom_range(WIDTH - 1));
        u_dut.mem[flip_address][flip_bit] = ~u_dut.mem[flip_address][flip_bit];
        model[flip_address][flip_bit] = ~model[flip_address][flip_bit];
        injections++;
      end

      enable     = ($urandom_range(3) != 0);
      write      = $urandom_range(1) == 1;
      address    = ADDR_W'($urandom_range(DEPTH - 1));
      write_data = random_word();

      @(negedge clk);
      if (enable && write) begin
        model[address] = write_data;
        writes++;
      end
      if (enable && !write) begin
        expected_read = model[address];
        read_done = 1'b1;
        reads++;
      end
    end

    // Final image
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (u_dut.mem[i] !== model[i])
        $fatal(1, "tb_th_ram_sp: word %0d is %h, model %h", i, u_dut.mem[i], model[i]);
    end

    if (reads < CYCLES / 4 || writes < CYCLES / 4 || injections == 0)
      $fatal(1, "tb_th_ram_sp: too little traffic (%0d reads, %0d writes)", reads, writes);

    $display("tb_th_ram_sp: DEPTH %0d WIDTH %0d, %0d reads, %0d writes, %0d flips", DEPTH, WIDTH,
             reads, writes, injections);
    $display("PASS tb_th_ram_sp");
    $finish;
  end

endmodule
