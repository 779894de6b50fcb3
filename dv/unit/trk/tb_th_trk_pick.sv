// =============================================================================
// tb_th_trk_pick.sv : th_trk_pick against an entry and store model
// =============================================================================

module tb_th_trk_pick #(
    parameter int unsigned N      = 8,
    parameter int unsigned WIDTH           = 16,
    parameter int unsigned CYCLES          = 40000,
    parameter bit          DATA_REGISTERED = 1'b0
);

  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned MAX_STEPS = 3;
  localparam int unsigned DRAIN_CYCLES = 4 * N * MAX_STEPS + 100;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + DRAIN_CYCLES + 1000;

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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_trk_pick: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test and store
  // ---------------------------------------------------------------------------

  logic [    N-1:0] ready;
  logic             take;
  logic             pick_valid;
  logic [IDX_W-1:0] pick_index;
  logic [IDX_W-1:0] read_index;
  logic [WIDTH-1:0] read_data;
  logic [WIDTH-1:0] pick_data;
  logic [WIDTH-1:0] pick_data_next;

  logic [WIDTH-1:0] contents   [N];

  th_trk_pick #(
      .N              (N),
      .WIDTH          (WIDTH),
      .DATA_REGISTERED(DATA_REGISTERED)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_ready    (ready),
      .i_take     (take),
      .o_valid    (pick_valid),
      .o_idx      (pick_index),
      .o_read_idx (read_index),
      .i_read_data(read_data),
      .o_data     (pick_data),
      .o_data_next(pick_data_next)
  );

  // With registered data the fields offered are those read a cycle before
  if (DATA_REGISTERED) begin : g_next_check
    a_data_next :
    assert property (@(posedge clk) disable iff (!rst_n) pick_data == $past(pick_data_next))
    else $error("tb_th_trk_pick: offered fields differ from the previous read");
  end

  // Registered read, as th_trk_store
  always_ff @(posedge clk) begin
    read_data <= contents[read_index];
  end

  // ---------------------------------------------------------------------------
  // Entry model
  // ---------------------------------------------------------------------------

  // Steps left per entry, and the cycles an entry has been free. An entry is
  // rewritten only after the pick has seen it not ready for a cycle, because a
  // tracker is never freed and allocated again in one cycle.
  int unsigned steps_left  [N];
  bit          was_busy    [N];
  int unsigned free_cycles [N];
  int unsigned passed_over [N];
  int unsigned worst_wait = 0;

  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    take  = 1'b0;
    ready = '0;
    for (int unsigned e = 0; e < N; e++) begin
      steps_left[e]  = 0;
      free_cycles[e] = 0;
      passed_over[e] = 0;
    end
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic logic [N-1:0] model_ready();
    logic [N-1:0] result;
    for (int unsigned e = 0; e < N; e++) result[e] = steps_left[e] != 0;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned arm_per_mille;
    int unsigned take_percent;
    int unsigned takes;
    int unsigned repeat_takes;
    int unsigned idle_cycles;
    int unsigned held_cancels;
    int unsigned resets;
    int unsigned drain;
    int          taken;
    int          cancelled;
    bit          offered_cancel;

    takes        = 0;
    repeat_takes = 0;
    idle_cycles  = 0;
    held_cancels = 0;
    resets       = 0;

    for (int unsigned e = 0; e < N; e++) contents[e] = WIDTH'($urandom);
    apply_reset(3);
    resets++;
    arm_per_mille = 20;
    take_percent  = 70;

    for (int unsigned step = 0; step < CYCLES + DRAIN_CYCLES; step++) begin
      if (step < CYCLES && $urandom_range(4999) == 0) begin
        apply_reset($urandom_range(3, 1));
        resets++;
      end

      // Load phases: idle, light, heavy, and every entry at once
      if ($urandom_range(299) == 0) begin
        case ($urandom_range(3))
          0:       arm_per_mille = 0;
          1:       arm_per_mille = 5;
          2:       arm_per_mille = 100;
          default: arm_per_mille = 1000;
        endcase
        take_percent = $urandom_range(100, 20);
      end
      if (step >= CYCLES) begin
        arm_per_mille = 0;
        take_percent  = 100;
      end

      // Allocation of free entries, with one to MAX_STEPS steps each
      for (int unsigned e = 0; e < N; e++) begin
        if (steps_left[e] == 0 && free_cycles[e] > 0
            && $urandom_range(999) < arm_per_mille) begin
          contents[e]    = WIDTH'($urandom);
          steps_left[e]  = $urandom_range(MAX_STEPS, 1);
          free_cycles[e] = 0;
        end
      end

      ready = model_ready();
      if (step < CYCLES && ready == '0) idle_cycles++;
      #1;
      take = pick_valid && ($urandom_range(99) < take_percent);
      #1;

      if (pick_valid) begin
        if (!ready[pick_index])
          $fatal(1, "tb_th_trk_pick: entry %0d offered while not ready", pick_index);
        if (pick_data !== contents[pick_index])
          $fatal(
              1,
              "tb_th_trk_pick: entry %0d offered with %h, store holds %h",
              pick_index,
              pick_data,
              contents[pick_index]
          );
      end

      // A cancel drops every step of one entry, sometimes the offered one
      cancelled = -1;
      offered_cancel = 1'b0;
      if (step < CYCLES && $urandom_range(49) == 0) begin
        if (pick_valid && !take && $urandom_range(1) == 0) begin
          cancelled = int'(pick_index);
          offered_cancel = 1'b1;
        end else begin
          cancelled = $urandom_range(N - 1);
        end
      end

      taken = take ? int'(pick_index) : -1;
      @(negedge clk);

      // Fairness: an entry that stayed ready may see at most N other takes
      if (take) begin
        for (int unsigned e = 0; e < N; e++) begin
          if (int'(e) == taken || !ready[e]) passed_over[e] = 0;
          else begin
            passed_over[e]++;
            if (passed_over[e] > worst_wait) worst_wait = passed_over[e];
            if (passed_over[e] > N)
              $fatal(1, "tb_th_trk_pick: entry %0d passed over %0d times", e, passed_over[e]);
          end
        end
      end

      for (int unsigned e = 0; e < N; e++) was_busy[e] = steps_left[e] != 0;

      if (take) begin
        takes++;
        steps_left[taken]--;
        if (steps_left[taken] != 0) repeat_takes++;
      end
      if (cancelled >= 0 && steps_left[cancelled] != 0) begin
        if (offered_cancel) held_cancels++;
        steps_left[cancelled] = 0;
      end
      for (int unsigned e = 0; e < N; e++) begin
        if (steps_left[e] == 0) begin
          free_cycles[e] = was_busy[e] ? 0 : free_cycles[e] + 1;
          passed_over[e] = 0;
        end
      end
    end

    // Every step must have left during the drain
    drain = 0;
    for (int unsigned e = 0; e < N; e++) drain += steps_left[e];
    if (drain != 0) $fatal(1, "tb_th_trk_pick: %0d steps left after the drain", drain);

    if (takes < CYCLES / 10 || repeat_takes == 0 || idle_cycles == 0 || held_cancels == 0
        || resets < 2)
      $fatal(
          1,
          "tb_th_trk_pick: corners missed (takes %0d, repeat %0d, idle %0d, held cancels %0d, resets %0d)",
          takes,
          repeat_takes,
          idle_cycles,
          held_cancels,
          resets
      );

    $display(
        "tb_th_trk_pick: N %0d, %0d takes, %0d idle cycles, %0d held cancels, worst wait %0d takes",
        N, takes, idle_cycles, held_cancels, worst_wait);
    $display("PASS tb_th_trk_pick");
    $finish;
  end

endmodule
