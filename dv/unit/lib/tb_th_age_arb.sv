// =============================================================================
// tb_th_age_arb.sv : th_age_arb against an age-ordered queue model
// =============================================================================

module tb_th_age_arb #(
    parameter int unsigned N        = 12,
    parameter int unsigned FLAT_MAX = 16,
    parameter bit          NEXT     = 1'b1,
    parameter int unsigned CYCLES   = 40000
);

  localparam int unsigned IDX_W = $clog2(N);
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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_age_arb: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic             set_valid;
  logic [IDX_W-1:0] set_index;
  logic             clear_valid;
  logic [IDX_W-1:0] clear_index;
  logic [    N-1:0] request;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_index;
  logic             grant_valid;
  logic [    N-1:0] next;
  logic [IDX_W-1:0] next_index;
  logic             next_valid;

  th_age_arb #(
      .N       (N),
      .FLAT_MAX(FLAT_MAX),
      .NEXT    (NEXT)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_set_valid(set_valid),
      .i_set_idx  (set_index),
      .i_clr_valid(clear_valid),
      .i_clr_idx  (clear_index),
      .i_req      (request),
      .o_gnt      (grant),
      .o_gnt_idx  (grant_index),
      .o_valid     (grant_valid),
      .o_next_gnt  (next),
      .o_next_idx  (next_index),
      .o_next_valid(next_valid)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  // Live entries, oldest first
  int unsigned age_order[$];

  function automatic bit is_live(int unsigned index);
    foreach (age_order[i]) if (age_order[i] == index) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void remove(int unsigned index);
    foreach (age_order[i]) begin
      if (age_order[i] == index) begin
        age_order.delete(i);
        return;
      end
    end
  endfunction

  // A random entry that is not live, given that one exists
  function automatic int unsigned random_free();
    int unsigned skip;
    skip = $urandom_range(N - 1 - age_order.size());
    for (int unsigned i = 0; i < N; i++) begin
      if (!is_live(i)) begin
        if (skip == 0) return i;
        skip--;
      end
    end
    return 0;
  endfunction

  // Oldest requester after skipping the given number of older ones
  function automatic int model_pick(logic [N-1:0] requests, int unsigned skip);
    foreach (age_order[i]) begin
      if (requests[age_order[i]]) begin
        if (skip == 0) return int'(age_order[i]);
        skip--;
      end
    end
    return -1;
  endfunction

  task automatic apply_reset(int unsigned length);
    rst_n       = 1'b0;
    set_valid   = 1'b0;
    clear_valid = 1'b0;
    set_index   = '0;
    clear_index = '0;
    request     = '0;
    repeat (length) @(negedge clk);
    age_order.delete();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  initial begin
    int expected;
    int expected_next;
    int unsigned nexts;
    int unsigned fill_percent;
    int unsigned request_percent;
    int unsigned grants;
    int unsigned full_cycles;
    int unsigned resets;
    int unsigned resets_of_live;
    int unsigned not_oldest;
    bit first_after_reset;

    grants = 0;
    nexts = 0;
    full_cycles = 0;
    resets = 0;
    resets_of_live = 0;
    not_oldest = 0;
    fill_percent = 60;
    request_percent = 50;

    apply_reset(3);
    resets++;
    first_after_reset = 1'b1;

    for (int unsigned step = 0; step < CYCLES; step++) begin
      if ($urandom_range(4999) == 0) begin
        apply_reset($urandom_range(3, 1));
        resets++;
        first_after_reset = 1'b1;
      end
      if ($urandom_range(299) == 0) begin
        fill_percent = $urandom_range(90, 10);
        request_percent = $urandom_range(100, 5);
      end
      if (age_order.size() == N) full_cycles++;

      // Requests from live entries only
      request = '0;
      foreach (age_order[i]) if ($urandom_range(99) < request_percent) request[age_order[i]] = 1'b1;
      #1;

      expected = model_pick(request, 0);
      expected_next = NEXT ? model_pick(request, 1) : -1;
      if (expected_next < 0) begin
        if (next_valid || next != '0) $fatal(1, "tb_th_age_arb: next %h with one request", next);
      end else begin
        if (!next_valid || next != (N'(1) << expected_next) || next_index != IDX_W'(expected_next))
          $fatal(1, "tb_th_age_arb: next %h index %0d, model %0d", next, next_index, expected_next);
        nexts++;
      end
      if (expected < 0) begin
        if (grant_valid || grant != '0) $fatal(1, "tb_th_age_arb: grant %h with no request", grant);
      end else begin
        if (!grant_valid || grant != (N'(1) << expected) || grant_index != IDX_W'(expected))
          $fatal(1, "tb_th_age_arb: grant %h index %0d, model %0d", grant, grant_index, expected);
        grants++;
        if (age_order[0] != expected) not_oldest++;
      end

      // Clear: usually the granted entry, sometimes any live one
      clear_valid = 1'b0;
      if (age_order.size() != 0 && $urandom_range(99) >= fill_percent) begin
        clear_valid = 1'b1;
        if (expected >= 0 && $urandom_range(1) == 1) clear_index = IDX_W'(expected);
        else clear_index = IDX_W'(age_order[$urandom_range(age_order.size()-1)]);
      end

      // Set: a free entry, or a live one moved to youngest
      set_valid = 1'b0;
      if ($urandom_range(99) < fill_percent || first_after_reset) begin
        set_index = IDX_W'($urandom_range(N - 1));
        if (age_order.size() < N && $urandom_range(9) != 0) set_index = IDX_W'(random_free());
        set_valid = !(clear_valid && set_index == clear_index);
      end
      first_after_reset = 1'b0;

      @(negedge clk);
      if (clear_valid) remove(int'(clear_index));
      if (set_valid) begin
        if (is_live(int'(set_index))) resets_of_live++;
        remove(int'(set_index));
        age_order.push_back(int'(set_index));
      end
    end

    if (full_cycles == 0 || not_oldest == 0 || resets_of_live == 0 || resets < 2 || (NEXT && nexts == 0))
      $fatal(
          1,
          "tb_th_age_arb: corners missed (full %0d, skipped oldest %0d, re-set %0d)",
          full_cycles,
          not_oldest,
          resets_of_live
      );

    $display("tb_th_age_arb: N %0d, %0d grants, %0d next, %0d past a non-requesting oldest, %0d resets",
             N, grants, nexts, not_oldest, resets);
    $display("PASS tb_th_age_arb");
    $finish;
  end

endmodule
