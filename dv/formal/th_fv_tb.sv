// =============================================================================
// th_fv_tb.sv : random stimulus for every formal harness
// =============================================================================

module th_fv_tb;

  localparam int unsigned HARNESSES = 7;

  logic        clk;
  logic        rst_n;
  logic        harness_rst_n[HARNESSES];
  string       selected;
  logic [63:0] stim    [HARNESSES];
  logic [31:0] hits    [HARNESSES];
  longint      total   [HARNESSES];
  string       names   [HARNESSES];
  int unsigned cycles;
  int unsigned resets;
  int unsigned idle;

  // ---------------------------------------------------------------------------
  // Harnesses, named as in proofs.txt
  // ---------------------------------------------------------------------------

  th_fv_fifo u_fifo (
      .i_clk  (clk),
      .i_rst_n(harness_rst_n[0]),
      .i_stim (stim[0]),
      .o_hits (hits[0])
  );

  th_fv_link u_link (
      .i_clk  (clk),
      .i_rst_n(harness_rst_n[1]),
      .i_stim (stim[1]),
      .o_hits (hits[1])
  );

  th_fv_rr_arb #(
      .N(4)
  ) u_rr_arb_n4 (
      .i_clk  (clk),
      .i_rst_n(harness_rst_n[2]),
      .i_stim (stim[2]),
      .o_hits (hits[2])
  );

  th_fv_rr_arb #(
      .N(20)
  ) u_rr_arb_n20 (
      .i_clk  (clk),
      .i_rst_n(harness_rst_n[3]),
      .i_stim (stim[3]),
      .o_hits (hits[3])
  );

  th_fv_ingress_pool u_ingress_pool (
      .i_clk  (clk),
      .i_rst_n(harness_rst_n[4]),
      .i_stim (stim[4]),
      .o_hits (hits[4])
  );

  th_fv_excl u_excl (
      .i_clk  (clk),
      .i_rst_n(harness_rst_n[5]),
      .i_stim (stim[5]),
      .o_hits (hits[5])
  );

  th_fv_hazard #(
      .NUM_TRACKERS(2)
  ) u_hazard (
      .i_clk  (clk),
      .i_rst_n(harness_rst_n[6]),
      .i_stim (stim[6]),
      .o_hits (hits[6])
  );

  initial begin
    names = '{"fifo", "link", "rr_arb_n4", "rr_arb_n20", "ingress_pool", "excl", "hazard"};
  end

  // Only the harness named by +HARNESS leaves reset, so a failure in one
  // harness never stops the others' runs.
  always_comb begin
    for (int h = 0; h < HARNESSES; h++) harness_rst_n[h] = rst_n && (names[h] == selected);
  end

  // ---------------------------------------------------------------------------
  // Clock and stimulus
  // ---------------------------------------------------------------------------

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // A reset of two to five cycles lands about every 20,000 cycles, so the
  // properties also see traffic cut off and restarted.
  task automatic drive_cycle(input logic reset_cycle);
    @(negedge clk);
    rst_n = !reset_cycle;
    for (int h = 0; h < HARNESSES; h++) stim[h] = {$urandom, $urandom};
  endtask

  initial begin
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200000;
    if (!$value$plusargs("HARNESS=%s", selected)) begin
      $display("FAIL no +HARNESS given");
      $fatal(1);
    end
    resets = 0;
    rst_n  = 1'b0;
    for (int h = 0; h < HARNESSES; h++) begin
      stim[h]  = '0;
      total[h] = 0;
    end
    repeat (4) drive_cycle(1'b1);
    for (int unsigned c = 0; c < cycles; c++) begin
      if ($urandom_range(19999, 0) == 0) begin
        resets++;

        // A reset clears the harness counters, so keep what they reached
        for (int h = 0; h < HARNESSES; h++) total[h] += longint'(hits[h]);
        repeat ($urandom_range(5, 2)) drive_cycle(1'b1);
      end
      drive_cycle(1'b0);
    end
    @(negedge clk);
    for (int h = 0; h < HARNESSES; h++) total[h] += longint'(hits[h]);

    // The harness must have completed watched events
    idle = 1;
    for (int h = 0; h < HARNESSES; h++) begin
      if (names[h] == selected) begin
        $display("MIRROR %s %0d", names[h], total[h]);
        if (total[h] != 0) idle = 0;
      end
    end
    if (idle != 0) begin
      $display("FAIL %s completed no watched event", selected);
      $fatal(1);
    end
    $display("PASS %s %0d cycles, %0d resets", selected, cycles, resets);
    $finish;
  end

endmodule
