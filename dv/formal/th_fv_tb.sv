// =============================================================================
// th_fv_tb.sv : random stimulus for one formal harness
// =============================================================================

`ifndef FV_PARAMS
`define FV_PARAMS
`endif

module th_fv_tb;

  logic        clk;
  logic        rst_n;
  logic [63:0] stim;
  logic [31:0] hits;
  int unsigned cycles;
  int unsigned resets;

  `FV_HARNESS `FV_PARAMS u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim),
      .o_hits (hits)
  );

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
    stim  = {$urandom, $urandom};
  endtask

  initial begin
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 200000;
    resets = 0;
    rst_n  = 1'b0;
    stim   = '0;
    repeat (4) drive_cycle(1'b1);
    for (int unsigned c = 0; c < cycles; c++) begin
      if ($urandom_range(19999, 0) == 0) begin
        resets++;
        repeat ($urandom_range(5, 2)) drive_cycle(1'b1);
      end
      drive_cycle(1'b0);
    end
    @(negedge clk);
    if (hits == 0) begin
      $display("FAIL no watched event completed in %0d cycles", cycles);
      $fatal(1);
    end
    $display("PASS %0d cycles, %0d resets, %0d watched events after the last reset", cycles,
             resets, hits);
    $finish;
  end

endmodule
