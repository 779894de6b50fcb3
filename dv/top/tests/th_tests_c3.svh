// =============================================================================
// th_tests_c3.svh : class-3 retry bound over repeated starts from idle
// =============================================================================

// ---------------------------------------------------------------------------
// Workload
// ---------------------------------------------------------------------------

// The 50,000 consecutive lines spread evenly over the SF sets (12 or 13 to
// a set) and overfill the SLC, so SLC victims occur but back-invalidations
// do not. The clusters must hold at least START_LINES lines each
// (+CACHE_LINES), or they would send capacity evictions beside the mix.
localparam line_addr_t START_BASE = 42'h0;
localparam int START_LINES = 50000;
localparam int START_COUNT = 24;
localparam longint START_CYCLES = 1800;
localparam longint START_DRAIN = 200000;
localparam longint START_SETTLE = 1000;

bit     start_driving = 1'b0;
bit     start_counting = 1'b0;
longint start_sent            [NUM_QOS_CLASSES];

function automatic line_addr_t start_line();
  return START_BASE + line_addr_t'($urandom_range(START_LINES - 1, 0));
endfunction

function automatic cmd_t start_eight_bytes(cmd_t value);
  value.size   = SIZE_8;
  value.offset = 6'(8 * $urandom_range(7, 0));
  return value;
endfunction

// A line with a request of the cluster open is drawn again
function automatic void start_cmd(int c, qos_t qos);
  line_addr_t addr;
  cstate_e    held;
  cmd_t       value;
  int         roll;
  addr = start_line();
  while (u_cluster.line_busy(c, addr)) addr = start_line();
  held = u_cluster.peek_state(c, addr);
  roll = $urandom_range(99, 0);

  // held lines
  if (held != CS_I) begin
    if (cs_dirty(held)) u_cluster.push_cmd(c, cmd(CMD_WRITE_BACK_FULL, addr, qos));
    else if (roll < 50) u_cluster.run_cmd(c, perf_request(REQ_EVICT, addr, qos));
    else if (held == CS_UC) u_cluster.push_cmd(c, cmd(CMD_STORE, addr, qos));
    else u_cluster.run_cmd(c, perf_request(REQ_CLEAN_SHARED, addr, qos));
    return;
  end

  // lines not held
  if (roll < 30) u_cluster.push_cmd(c, cmd(CMD_READ_SHARED, addr, qos));
  else if (roll < 55) u_cluster.push_cmd(c, cmd(CMD_READ_UNIQUE, addr, qos));
  else if (roll < 65) u_cluster.run_cmd(c, perf_request(REQ_READ_ONCE, addr, qos));
  else if (roll < 80) u_cluster.push_cmd(c, cmd(CMD_WRITE_UNIQUE_FULL, addr, qos));
  else if (roll < 90) begin
    value             = start_eight_bytes(perf_request(REQ_WRITE_UNIQUE_PTL, addr, qos));
    value.byte_enable = '1;
    u_cluster.run_cmd(c, value);
  end else if (roll < 95) u_cluster.run_cmd(c, perf_request(REQ_CLEAN_SHARED, addr, qos));
  else begin
    value = perf_request(
        th_ref_feature_pkg::atomic_opcode(
            th_ref_feature_pkg::ATOMIC_KIND_LOAD, atomic_op_e'($urandom_range(7, 0))
        ),
        addr,
        qos
    );
    u_cluster.random_atomic(value);
    u_cluster.run_cmd(c, start_eight_bytes(value));
  end
endfunction

always @(posedge clk) begin
  if (rst_n && start_driving)
    for (int c = 0; c < num_clusters; c++)
    if (u_cluster.cmd_q[c].size() == 0 && u_cluster.active_txns[c] < int'(PERF_MAX_OUT))
      start_cmd(c, perf_qos(c));
end

// New requests per class at rx_req
always @(posedge clk) begin
  if (rst_n && start_counting) begin
    req_flit_t r;
    r = req_flit_t'(rx_req_flit);
    if (rx_req_flitv && is_cluster(r.src_id) && r.allow_retry) start_sent[r.qos[3:2]]++;
  end
end

// ---------------------------------------------------------------------------
// Test
// ---------------------------------------------------------------------------

// The waits are taken by the grant-run monitor of th_tests_perf.svh, which
// stays on over every start, because it counts rx_req credits from reset.
task automatic test_c3_idle_starts();
  longint begun         [START_COUNT];
  longint resent_before;
  longint over_before;
  longint seed;
  int     worst_start;
  longint worst_at;
  if (!u_sub.write_latency) case_fail("needs +SUB_WRITE_LATENCY, as in the measurement conditions");
  if (!sf_check_enabled || !image_check_enabled) case_fail("needs +SF_CHECK and +IMAGE_CHECK");
  if (u_cluster.cache_lines < START_LINES)
    case_fail($sformatf("needs +CACHE_LINES=%0d or more", START_LINES));
  if (!$value$plusargs("verilator+seed+%d", seed)) seed = -1;
  foreach (start_sent[k]) start_sent[k] = 0;

  // starts
  run_start();
  perf_classes    = 1;
  perf_top_always = 1'b0;
  start_counting  = 1'b1;
  for (int s = 0; s < START_COUNT; s++) begin
    resent_before = run_resent[3];
    over_before   = run_top_over;
    begun[s]      = cycle;
    start_driving = 1'b1;
    repeat (START_CYCLES) @(posedge clk);
    start_driving = 1'b0;
    wait_quiet(START_DRAIN);
    repeat (100) @(posedge clk);
    u_check.check_sf_superset();
    $display("%s: start %0d from cycle %0d, idle at %0d, %0d class-3 re-sends, %0d over %0d cycles",
             test_name, s, begun[s], cycle, run_resent[3] - resent_before,
             run_top_over - over_before, PERF_WAIT_TARGET_TOP);
  end
  start_counting = 1'b0;
  run_on         = 1'b0;

  // figures
  worst_start    = 0;
  for (int s = 0; s < START_COUNT; s++) if (begun[s] <= run_worst_retry_at[3]) worst_start = s;
  $display("%s: seed %0d, %0d starts of %0d cycles over %0d lines", test_name, seed, START_COUNT,
           START_CYCLES, START_LINES);
  for (int k = 0; k < int'(NUM_QOS_CLASSES); k++) begin
    string bound;
    bound = $sformatf("bound %0d", perf_wait_target(k));
    $display("%s: class %0d: %0d requests sent, %0d retried, longest wait %0d cycles (%s)",
             test_name, k, start_sent[k], run_resent[k], run_worst[k], bound);
  end
  if (run_resent[3] == 0) begin
    $display("%s: no class-3 request was retried", test_name);
  end else begin
    worst_at = run_worst_retry_at[3] - begun[worst_start];
    $display("%s: longest class-3 wait in start %0d, its RetryAck %0d cycles after the start",
             test_name, worst_start, worst_at);
  end

  // checks
  if (model_retries_open() != 0)
    case_fail($sformatf("%0d retried requests never re-sent", model_retries_open()));
  run_check(begun[worst_start], 1'b0);
  if (run_worst[3] > PERF_WAIT_TARGET_TOP)
    case_fail($sformatf(
              "class 3 waited %0d cycles, bound %0d, %0d of %0d waits over",
              run_worst[3],
              PERF_WAIT_TARGET_TOP,
              run_top_over,
              run_resent[3]
              ));

  // The ports fall quiet before the slice's last SLC writes, such as an
  // atomic's result after its CompData, so the array checks wait.
  repeat (START_SETTLE) @(posedge clk);
  u_check.check_sf_superset();
  u_check.check_memory_image();
  $display("checks: %0d SF checks over %0d lines, image over %0d lines (%0d in the SLC)",
           u_check.sf_checks, u_check.sf_lines_checked, u_check.image_lines,
           u_check.image_slc_lines);
  finish();
endtask

initial begin
  select_test("c3_idle_starts");
  test_c3_idle_starts();
end
