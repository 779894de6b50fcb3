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

// ---------------------------------------------------------------------------
// Class-3 request behind its cluster's finishing write
// ---------------------------------------------------------------------------

// Full build at the floors of interface section 7.1. rx_req passes one flit
// per cycle, so 112 trackers cannot be filled within the hold of a memory
// read. The background reads hold their trackers by a late CompAck instead,
// and the subordinates keep the latencies of section 9.2. DMT is off so that
// a read gives back its downstream entry at its data, leaving entries for the
// write, and DWT is off so that the write goes down through the slice.
localparam int Q1_CLUSTER = 5;
localparam int Q1_OTHERS = 31;
localparam int Q1_LOW_EACH = 30;
localparam int Q1_LOW_FLOOR = 8;
localparam int Q1_LOW_FULL = 80;
localparam int Q1_TOP_FULL = 32;
localparam int Q1_ACK_HOLD = 600;
localparam int Q1_HOLD = 160;
localparam int Q1_RESEND = 16;
localparam int Q1_CALM = 50;
localparam longint Q1_STEP_BOUND = 3000;
localparam logic [31:0] Q1_CTRL = 32'h1;
localparam line_addr_t Q1_BASE = 42'h0060_0000;

bit         q1_on = 1'b0;
line_addr_t q1_old_line;
line_addr_t q1_new_line;
int         q1_sent         [NUM_QOS_CLASSES];
int         q1_resent       [NUM_QOS_CLASSES];
int         q1_retried      [NUM_QOS_CLASSES];
int         q1_granted      [NUM_QOS_CLASSES];
int         q1_comp_acks;
int         q1_read_data;
int         q1_snoops;
longint     q1_last_busy;
int         q1_old_txn;
int         q1_old_dbid;
int         q1_new_txn;
node_id_t   q1_down_node;
int         q1_down_txn;
int         q1_down_dbid;
logic       q1_down_dwt;
int         q1_top_held;
int         q1_low_held;
int         q1_low_waiting;
int         q1_ahead;
longint     q1_later_grants [              $];

// port cycles, -1 until seen
longint     q1_first_ack_at;
longint     q1_comp_dbid_at;
longint     q1_data_sent_at;
longint     q1_data_in_at;
longint     q1_new_sent_at;
longint     q1_new_in_at;
longint     q1_new_down_at;
longint     q1_retry_at;
longint     q1_down_at;
longint     q1_down_dbid_at;
longint     q1_down_data_at;
longint     q1_down_comp_at;
longint     q1_grant_at;
longint     q1_resend_at;

function automatic void q1_clear();
  foreach (q1_sent[k]) begin
    q1_sent[k]    = 0;
    q1_resent[k]  = 0;
    q1_retried[k] = 0;
    q1_granted[k] = 0;
  end
  q1_comp_acks    = 0;
  q1_read_data    = 0;
  q1_snoops       = 0;
  q1_last_busy    = cycle;
  q1_old_txn      = -1;
  q1_old_dbid     = -1;
  q1_new_txn      = -1;
  q1_down_node    = '0;
  q1_down_txn     = -1;
  q1_down_dbid    = -1;
  q1_down_dwt     = 1'b0;
  q1_ahead        = 0;
  q1_first_ack_at = -1;
  q1_comp_dbid_at = -1;
  q1_data_sent_at = -1;
  q1_data_in_at   = -1;
  q1_new_sent_at  = -1;
  q1_new_in_at    = -1;
  q1_new_down_at  = -1;
  q1_retry_at     = -1;
  q1_down_at      = -1;
  q1_down_dbid_at = -1;
  q1_down_data_at = -1;
  q1_down_comp_at = -1;
  q1_grant_at     = -1;
  q1_resend_at    = -1;
  q1_later_grants.delete();
endfunction

function automatic line_addr_t q1_line(logic [PA_W-1:0] addr);
  return addr[PA_W-1:LINE_OFFSET_W];
endfunction

function automatic int q1_held(int k);
  return q1_sent[k] + q1_resent[k] - q1_retried[k];
endfunction

function automatic int q1_waiting(int k);
  return q1_retried[k] - q1_granted[k];
endfunction

// Cluster 5 at its side of the mesh
always @(posedge clk) begin
  if (rst_n && q1_on) begin
    req_flit_t cq;
    dat_flit_t cd;
    logic      first_send;
    cq = req_flit_t'(cl_req_flit[Q1_CLUSTER]);
    cd = dat_flit_t'(cl_dat_flit[Q1_CLUSTER]);
    if (cl_dat_valid[Q1_CLUSTER] && int'(cd.txn_id) == q1_old_dbid && q1_data_sent_at < 0)
      q1_data_sent_at = cycle;
    first_send = cl_req_valid[Q1_CLUSTER] && cq.allow_retry;
    if (first_send && q1_line(cq.addr) == q1_new_line && q1_new_sent_at < 0) q1_new_sent_at = cycle;
  end
end

// Slice ports
always @(posedge clk) begin
  if (rst_n && q1_on) begin
    req_flit_t rq;
    req_flit_t tq;
    rsp_flit_t rr;
    rsp_flit_t tr;
    dat_flit_t rd;
    dat_flit_t td;
    int        k;
    logic      own;
    logic      down_write;
    rq = req_flit_t'(rx_req_flit);
    tq = req_flit_t'(tx_req_flit);
    rr = rsp_flit_t'(rx_rsp_flit);
    tr = rsp_flit_t'(tx_rsp_flit);
    rd = dat_flit_t'(rx_dat_flit);
    td = dat_flit_t'(tx_dat_flit);
    if (rx_req_flitv || (tx_rsp_flitv && tr.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT}))
      q1_last_busy = cycle;

    // requests
    if (rx_req_flitv && is_cluster(rq.src_id)) begin
      k   = int'(rq.qos[3:2]);
      own = int'(rq.src_id) == Q1_CLUSTER;
      if (rq.allow_retry) q1_sent[k]++;
      else q1_resent[k]++;
      if (own && q1_line(rq.addr) == q1_old_line && q1_old_txn < 0) q1_old_txn = int'(rq.txn_id);
      if (own && q1_line(rq.addr) == q1_new_line) begin
        if (rq.allow_retry && q1_new_in_at < 0) begin
          q1_new_in_at = cycle;
          q1_new_txn   = int'(rq.txn_id);
        end
        if (!rq.allow_retry && q1_resend_at < 0) q1_resend_at = cycle;
      end else if (q1_grant_at >= 0 && q1_resend_at < 0) begin
        q1_ahead++;
      end
    end

    // responses to clusters
    if (tx_rsp_flitv && is_cluster(tr.tgt_id)) begin
      k   = int'(tr.qos[3:2]);
      own = int'(tr.tgt_id) == Q1_CLUSTER;
      if (tr.opcode == RSP_RETRY_ACK) begin
        q1_retried[k]++;
        if (own && k == 3 && int'(tr.txn_id) == q1_new_txn && q1_retry_at < 0) begin
          q1_retry_at    = cycle;
          q1_top_held    = q1_held(3);
          q1_low_held    = q1_held(0) + q1_held(1) + q1_held(2);
          q1_low_waiting = q1_waiting(0) + q1_waiting(1) + q1_waiting(2);
        end
      end
      if (tr.opcode == RSP_PCRD_GRANT) begin
        q1_granted[k]++;
        if (q1_grant_at >= 0) begin
          q1_later_grants.push_back(cycle);
        end else if (own && k == 3 && q1_retry_at >= 0) begin
          q1_grant_at = cycle;
          q1_ahead    = run_queue.size();
        end
      end
      if (tr.opcode == RSP_COMP_DBID_RESP && own && int'(tr.txn_id) == q1_old_txn &&
          q1_comp_dbid_at < 0) begin
        q1_comp_dbid_at = cycle;
        q1_old_dbid     = int'(tr.dbid);
      end
    end

    // responses to the slice
    if (rx_rsp_flitv && rr.opcode == RSP_COMP_ACK && is_cluster(rr.src_id)) begin
      q1_comp_acks++;
      if (q1_first_ack_at < 0) q1_first_ack_at = cycle;
    end
    if (rx_rsp_flitv && rr.src_id == q1_down_node && int'(rr.txn_id) == q1_down_txn) begin
      if (rr.opcode == RSP_DBID_RESP && q1_down_dbid_at < 0) begin
        q1_down_dbid_at = cycle;
        q1_down_dbid    = int'(rr.dbid);
      end
      if (rr.opcode == RSP_COMP && q1_down_comp_at < 0) q1_down_comp_at = cycle;
    end

    // downstream requests
    down_write = tx_req_flitv && tq.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
    if (down_write && q1_line(tq.addr) == q1_old_line && q1_down_at < 0) begin
      q1_down_at   = cycle;
      q1_down_node = tq.tgt_id;
      q1_down_txn  = int'(tq.txn_id);
      q1_down_dwt  = tq.do_dwt;
    end
    if (tx_req_flitv && q1_line(tq.addr) == q1_new_line && q1_new_down_at < 0)
      q1_new_down_at = cycle;

    // data
    if (rx_dat_flitv && int'(rd.src_id) == Q1_CLUSTER && int'(rd.txn_id) == q1_old_dbid &&
        q1_data_in_at < 0)
      q1_data_in_at = cycle;
    if (tx_dat_flitv && td.opcode == DAT_COMP_DATA && is_cluster(td.tgt_id)) q1_read_data++;
    if (tx_dat_flitv && q1_down_dbid_at >= 0 && td.tgt_id == q1_down_node &&
        int'(td.txn_id) == q1_down_dbid && q1_down_data_at < 0)
      q1_down_data_at = cycle;
    if (tx_snp_flitv) q1_snoops++;
  end
end

// Every request sent is decided, and rx_req and the RetryAcks and grants
// have been quiet for Q1_CALM cycles
task automatic q1_settle(longint sent, string what);
  longint start;
  start = cycle;
  while (u_cluster.requests_sent < sent || u_mesh_req.queued() != 0 ||
         cycle - q1_last_busy < Q1_CALM) begin
    @(posedge clk);
    if (cycle - start > Q1_STEP_BOUND)
      case_fail($sformatf("%s not decided within %0d cycles", what, Q1_STEP_BOUND));
  end
endtask

task automatic q1_wait(ref longint at, input string what);
  longint start;
  start = cycle;
  while (at < 0) begin
    @(posedge clk);
    if (cycle - start > Q1_STEP_BOUND)
      case_fail($sformatf("no %s within %0d cycles", what, Q1_STEP_BOUND));
  end
endtask

// Cycle counted from the write's CompDBIDResp
function automatic string q1_at(longint at);
  return at < 0 ? "never" : $sformatf("%0d", at - q1_comp_dbid_at);
endfunction

task automatic test_c3_behind_own_write();
  longint     start;
  longint     sent;
  longint     accepted_at;
  longint     waited;
  longint     granted;
  line_addr_t next_line;
  int         others      [$];
  int         low_held;
  int         reads;
  int         grants_met;
  int         bound;
  string      tag;
  string      missed;
  if (NUM_TRACKERS != FULL_NUM_TRACKERS) case_fail("needs the full build");
  if (!u_sub.write_latency) case_fail("needs +SUB_WRITE_LATENCY, as in the measurement conditions");
  for (int c = 0; c < num_clusters; c++) if (c != Q1_CLUSTER) others.push_back(c);
  q1_old_line = Q1_BASE;
  q1_new_line = Q1_BASE + 1;
  next_line   = Q1_BASE + 2;

  run_start();
  start = cycle;
  err_write(CTRL_REG_ADDR, Q1_CTRL);
  u_apb.read_check(CTRL_REG_ADDR, Q1_CTRL);
  q1_clear();
  q1_on = 1'b1;

  // class 3 of the other clusters
  sent  = u_cluster.requests_sent;
  foreach (others[i]) begin
    u_cluster.hold_comp_ack(others[i], next_line, Q1_ACK_HOLD);
    run(others[i], CMD_READ_SHARED, next_line, qos_t'(3 << 2));
    next_line++;
  end
  q1_settle(sent + Q1_OTHERS, "class-3 reads");
  if (q1_held(3) != Q1_OTHERS || q1_retried[3] != 0)
    case_fail($sformatf("class 3 holds %0d trackers, %0d retried", q1_held(3), q1_retried[3]));

  // classes 0 to 2 past their floors and the shared part
  sent = u_cluster.requests_sent;
  for (int i = 0; i < 3 * Q1_LOW_EACH; i++) begin
    u_cluster.hold_comp_ack(others[i%Q1_OTHERS], next_line, Q1_ACK_HOLD);
    run(others[i%Q1_OTHERS], CMD_READ_SHARED, next_line, qos_t'((i % 3) << 2));
    next_line++;
  end
  q1_settle(sent + 3 * Q1_LOW_EACH, "class-0 to 2 reads");
  low_held = q1_held(0) + q1_held(1) + q1_held(2);
  reads    = low_held + q1_held(3);
  $display("%s: classes 0 to 3 hold %0d %0d %0d %0d trackers, %0d %0d %0d retries waiting",
           test_name, q1_held(0), q1_held(1), q1_held(2), q1_held(3), q1_waiting(0), q1_waiting(1),
           q1_waiting(2));
  for (int k = 0; k < 3; k++)
    if (q1_held(k) < Q1_LOW_FLOOR)
      case_fail($sformatf("class %0d holds %0d trackers, below its floor", k, q1_held(k)));
  if (low_held != Q1_LOW_FULL)
    case_fail($sformatf("classes 0 to 2 hold %0d trackers, not %0d", low_held, Q1_LOW_FULL));

  // Every read has its data, so the downstream entries are free for the
  // write, while every CompAck is still held.
  while (q1_read_data < reads) begin
    @(posedge clk);
    if (cycle - q1_last_busy > Q1_STEP_BOUND)
      case_fail($sformatf("%0d of %0d reads returned data", q1_read_data, reads));
  end
  if (q1_comp_acks != 0) case_fail("a CompAck arrived before the write");

  // the write, and the next class-3 request once the write is complete
  q1_snoops = 0;
  run(Q1_CLUSTER, CMD_WRITE_UNIQUE_FULL, q1_old_line, qos_t'(3 << 2));
  q1_wait(q1_comp_dbid_at, "CompDBIDResp for the write");
  while (u_cluster.active_txns[Q1_CLUSTER] != 0) begin
    @(posedge clk);
    if (cycle - q1_comp_dbid_at > Q1_STEP_BOUND) case_fail("the write never completed");
  end
  run(Q1_CLUSTER, CMD_READ_SHARED, q1_new_line, qos_t'(3 << 2));
  q1_wait(q1_new_in_at, "next class-3 request on rx_req");
  while (q1_retry_at < 0 && q1_new_down_at < 0) begin
    @(posedge clk);
    if (cycle - q1_new_in_at > Q1_STEP_BOUND)
      case_fail("the next class-3 request was neither retried nor sent down");
  end
  if (q1_retry_at < 0) case_fail("the next class-3 request was accepted without a retry");
  q1_wait(q1_grant_at, "class-3 PCrdGrant");
  q1_wait(q1_resend_at, "re-send");
  while (run_resent[3] == 0) begin
    @(posedge clk);
    if (cycle - q1_resend_at > Q1_STEP_BOUND) case_fail("the re-send was never accepted");
  end
  waited      = run_worst[3];
  granted     = q1_grant_at - q1_retry_at;
  accepted_at = run_worst_retry_at[3] + waited;
  grants_met  = 0;
  foreach (q1_later_grants[i]) if (q1_later_grants[i] <= accepted_at) grants_met++;
  bound = Q1_HOLD + Q1_RESEND + 2 * grants_met;

  wait_quiet(20000);
  repeat (100) @(posedge clk);
  run_on = 1'b0;
  q1_on  = 1'b0;

  // timeline
  $display("%s: cycles from the write's CompDBIDResp", test_name);
  $display("%s:   write data sent %s", test_name, q1_at(q1_data_sent_at));
  $display("%s:   write data on rx_dat %s", test_name, q1_at(q1_data_in_at));
  $display("%s:   next request sent %s", test_name, q1_at(q1_new_sent_at));
  $display("%s:   next request on rx_req %s", test_name, q1_at(q1_new_in_at));
  $display("%s:   RetryAck %s", test_name, q1_at(q1_retry_at));
  $display("%s:   WriteNoSnpFull %s", test_name, q1_at(q1_down_at));
  $display("%s:   DBIDResp %s", test_name, q1_at(q1_down_dbid_at));
  $display("%s:   write data to the subordinate %s", test_name, q1_at(q1_down_data_at));
  $display("%s:   PCrdGrant %s", test_name, q1_at(q1_grant_at));
  $display("%s:   re-send on rx_req %s", test_name, q1_at(q1_resend_at));
  $display("%s:   re-send accepted %s", test_name, q1_at(accepted_at));
  $display("%s:   Comp from the subordinate %s", test_name, q1_at(q1_down_comp_at));
  $display("%s: at the RetryAck class 3 held %0d trackers, classes 0 to 2 held %0d", test_name,
           q1_top_held, q1_low_held);
  $display("%s: %0d class-0 to 2 retries waiting, %0d flits ahead of the re-send, %0d grants met",
           test_name, q1_low_waiting, q1_ahead, grants_met);
  $display("%s: class-3 grant %0d cycles after the RetryAck (bound %0d)", test_name, granted,
           Q1_HOLD);
  $display("%s: class-3 wait %0d cycles to acceptance (bound %0d, target %0d)", test_name, waited,
           bound, PERF_WAIT_TARGET_TOP);

  // the case as built
  if (q1_retried[3] != 1 || run_resent[3] != 1 || run_worst_retry_at[3] != q1_retry_at)
    case_fail($sformatf("%0d class-3 RetryAcks, %0d re-sends", q1_retried[3], run_resent[3]));
  if (q1_snoops != 0 || q1_down_dwt) case_fail("the write snooped or used DWT");
  if (q1_data_sent_at < 0 || q1_new_sent_at <= q1_data_sent_at)
    case_fail("the next request left the cluster before the write data");
  if (q1_top_held != Q1_TOP_FULL || q1_low_held != Q1_LOW_FULL || q1_low_waiting == 0)
    case_fail("the reservations were not full at the RetryAck");
  if (q1_down_data_at >= 0 && q1_down_data_at <= q1_retry_at)
    case_fail("the write data went down before the RetryAck");
  if (q1_first_ack_at >= 0 && q1_first_ack_at <= accepted_at)
    case_fail("a held CompAck arrived before the re-send was accepted");
  if (q1_ahead != 0) case_fail($sformatf("%0d request flits ahead of the re-send", q1_ahead));

  // retry bounds of section 7.3
  tag    = "";
  missed = "";
  if (q1_down_data_at < 0 || q1_grant_at <= q1_down_data_at) begin
    tag    = "c3_early_grant";
    missed = $sformatf("%s PCrdGrant before the write data went down.", missed);
  end
  if (granted > Q1_HOLD) begin
    if (tag == "") tag = "c3_late_grant";
    missed = $sformatf("%s PCrdGrant %0d cycles after the RetryAck.", missed, granted);
  end
  if (waited > bound) begin
    if (tag == "") tag = "c3_wait";
    missed = $sformatf("%s Accepted %0d cycles after the RetryAck.", missed, waited);
  end

  if (model_retries_open() != 0)
    case_fail($sformatf("%0d retried requests never re-sent", model_retries_open()));
  run_check(start);
  if (tag != "") finish_short(tag, missed.substr(1, missed.len() - 1));
  finish();
endtask

initial begin
  select_test("c3_behind_own_write");
  test_c3_behind_own_write();
end
