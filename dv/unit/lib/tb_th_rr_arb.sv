// =============================================================================
// tb_th_rr_arb.sv : th_rr_arb against a rotating pointer model
// =============================================================================

module tb_th_rr_arb #(
    parameter int unsigned N        = 5,
    parameter int unsigned FLAT_MAX = 16,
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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_rr_arb: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic [    N-1:0] request;
  logic             advance;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_index;
  logic             grant_valid;

  th_rr_arb #(
      .N       (N),
      .FLAT_MAX(FLAT_MAX)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_req    (request),
      .i_advance(advance),
      .o_gnt    (grant),
      .o_gnt_idx(grant_index),
      .o_valid  (grant_valid)
  );

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  // Next index to be considered first
  int unsigned pointer;

  // Grants served to others while each requester kept waiting
  int unsigned passed_over[N];
  int unsigned worst_wait = 0;

  // Search from the pointer, wrapping once
  function automatic int model_pick(logic [N-1:0] requests);
    for (int unsigned offset = 0; offset < N; offset++) begin
      if (requests[(pointer+offset)%N]) return int'((pointer + offset) % N);
    end
    return -1;
  endfunction

  task automatic apply_reset(int unsigned length);
    rst_n   = 1'b0;
    request = '0;
    advance = 1'b0;
    repeat (length) @(negedge clk);
    pointer = 0;
    for (int unsigned i = 0; i < N; i++) passed_over[i] = 0;
    rst_n = 1'b1;
  endtask

  // Request patterns: sparse, dense, all, and a single requester
  function automatic logic [N-1:0] random_requests(int unsigned pattern);
    logic [N-1:0] requests;
    for (int unsigned i = 0; i < N; i++) begin
      case (pattern)
        0: requests[i] = ($urandom_range(N - 1) == 0);
        1: requests[i] = ($urandom_range(3) != 0);
        2: requests[i] = 1'b1;
        default: requests[i] = ($urandom_range(1) == 1);
      endcase
    end
    if (pattern == 4) requests = N'(1) << $urandom_range(N - 1);
    return requests;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus and checks
  // ---------------------------------------------------------------------------

  initial begin
    int expected;
    int unsigned pattern;
    int unsigned advances;
    int unsigned wraps;
    int unsigned resets;
    bit first_after_reset;
    logic [N-1:0] held;

    advances = 0;
    wraps    = 0;
    resets   = 0;

    apply_reset(3);
    resets++;
    first_after_reset = 1'b1;
    pattern = 2;
    held = '1;

    for (int unsigned step = 0; step < CYCLES; step++) begin
      if ($urandom_range(2999) == 0) begin
        apply_reset($urandom_range(3, 1));
        resets++;
        first_after_reset = 1'b1;
      end
      if ($urandom_range(199) == 0) pattern = $urandom_range(4);

      // Some requesters hold their request until served, the rest change freely
      if ($urandom_range(63) == 0) held = random_requests(3);
      request = (random_requests(pattern) & ~held) | (request & held);
      if (first_after_reset) request = random_requests(2);
      advance = ($urandom_range(3) != 0) || first_after_reset;
      #1;

      expected = model_pick(request);
      if (expected < 0) begin
        if (grant_valid || grant != '0) $fatal(1, "tb_th_rr_arb: grant %h with no request", grant);
        advance = 1'b0;
      end else begin
        if (!grant_valid || grant != (N'(1) << expected) || grant_index != IDX_W'(expected))
          $fatal(
              1,
              "tb_th_rr_arb: grant %h index %0d, model %0d (pointer %0d)",
              grant,
              grant_index,
              expected,
              pointer
          );
      end

      @(negedge clk);
      if (advance) begin
        // Fairness: nobody who kept requesting may watch N grants go by
        for (int unsigned i = 0; i < N; i++) begin
          if (int'(i) == expected || !request[i]) passed_over[i] = 0;
          else begin
            passed_over[i]++;
            if (passed_over[i] > worst_wait) worst_wait = passed_over[i];
            if (passed_over[i] > N - 1)
              $fatal(1, "tb_th_rr_arb: requester %0d passed over %0d times", i, passed_over[i]);
          end
        end
        if (int'(pointer) > expected) wraps++;
        pointer = (int'(expected) + 1) % N;
        advances++;
        held[expected] = 1'b0;
      end
      first_after_reset = 1'b0;
    end

    if (worst_wait != N - 1 || wraps == 0 || resets < 2)
      $fatal(
          1,
          "tb_th_rr_arb: corners missed (worst wait %0d, wraps %0d, resets %0d)",
          worst_wait,
          wraps,
          resets
      );

    $display("tb_th_rr_arb: N %0d, %0d grants, worst wait %0d grants, %0d resets", N, advances,
             worst_wait, resets);
    $display("PASS tb_th_rr_arb");
    $finish;
  end

endmodule
