// =============================================================================
// tb_th_fifo.sv : th_fifo against a queue model
// =============================================================================

module tb_th_fifo #(
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned DEPTH  = 5,
    parameter int unsigned CYCLES = 40000
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_fifo: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic               push = 1'b0;
  logic               pop = 1'b0;
  logic [  WIDTH-1:0] push_data = '0;
  logic               full;
  logic               empty;
  logic [  WIDTH-1:0] head;
  logic [COUNT_W-1:0] count;

  th_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (push_data),
      .o_full (full),
      .i_pop  (pop),
      .o_data (head),
      .o_empty(empty),
      .o_count(count)
  );

  // ---------------------------------------------------------------------------
  // Model and checks
  // ---------------------------------------------------------------------------

  logic [WIDTH-1:0] model[$];

  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned full_hits = 0;
  int unsigned push_pop_at_full = 0;
  int unsigned push_pop_at_empty_plus_one = 0;
  int unsigned resets = 0;
  int unsigned first_cycle_pushes = 0;

  task automatic check_outputs();
    if (count != COUNT_W'(model.size()))
      $fatal(1, "tb_th_fifo: count %0d, model %0d", count, model.size());
    if (empty != (model.size() == 0))
      $fatal(1, "tb_th_fifo: empty %0b, model %0d", empty, model.size());
    if (full != (model.size() == DEPTH))
      $fatal(1, "tb_th_fifo: full %0b, model %0d", full, model.size());
    if (model.size() != 0 && head != model[0])
      $fatal(1, "tb_th_fifo: head %h, model %h", head, model[0]);
  endtask

  // Phases lean towards filling, draining or balance, so full and empty are
  // both reached often.
  function automatic int unsigned push_percent(int unsigned phase);
    case (phase)
      0: return 80;
      1: return 20;
      default: return 50;
    endcase
  endfunction

  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    repeat (length) @(negedge clk);
    model.delete();
    rst_n = 1'b1;
    resets++;
  endtask

  initial begin
    int unsigned phase;
    bit first_after_reset;
    bit want_push;
    bit want_pop;

    apply_reset(3);
    first_after_reset = 1'b1;
    phase = 0;

    for (int unsigned step = 0; step < CYCLES; step++) begin
      // Outputs reflect the state left by the last edge
      check_outputs();

      if ($urandom_range(99) < 2) phase = $urandom_range(2);

      // Mid-traffic reset, then traffic on the first cycle after it
      if ($urandom_range(2999) == 0) begin
        apply_reset($urandom_range(4, 1));
        first_after_reset = 1'b1;
        check_outputs();
      end

      want_push = ($urandom_range(99) < push_percent(phase)) || first_after_reset;
      want_pop  = ($urandom_range(99) < (100 - push_percent(phase)));
      if (model.size() == 0) want_pop = 1'b0;
      if (model.size() == DEPTH && !want_pop) want_push = 1'b0;

      push      = want_push;
      pop       = want_pop;
      push_data = WIDTH'($urandom());

      if (first_after_reset && want_push) first_cycle_pushes++;
      if (model.size() == DEPTH) full_hits++;
      if (model.size() == DEPTH && want_push && want_pop) push_pop_at_full++;
      if (model.size() == 1 && want_push && want_pop) push_pop_at_empty_plus_one++;
      first_after_reset = 1'b0;

      @(negedge clk);
      if (want_pop) begin
        void'(model.pop_front());
        pops++;
      end
      if (want_push) begin
        model.push_back(push_data);
        pushes++;
      end
    end

    push = 1'b0;
    pop  = 1'b0;

    // Drain and compare what is left
    while (model.size() != 0) begin
      check_outputs();
      pop = 1'b1;
      @(negedge clk);
      void'(model.pop_front());
    end
    pop = 1'b0;
    @(negedge clk);
    check_outputs();

    // Every corner must have been reached
    if (full_hits == 0 || push_pop_at_full == 0 || push_pop_at_empty_plus_one == 0 ||
        resets < 2 || first_cycle_pushes < 2)
      $fatal(
          1,
          "tb_th_fifo: corners missed (full %0d, push+pop at full %0d, at one %0d, resets %0d)",
          full_hits,
          push_pop_at_full,
          push_pop_at_empty_plus_one,
          resets
      );

    $display("tb_th_fifo: DEPTH %0d, %0d pushes, %0d pops, %0d cycles at full, %0d resets", DEPTH,
             pushes, pops, full_hits, resets);
    $display("PASS tb_th_fifo");
    $finish;
  end

endmodule
