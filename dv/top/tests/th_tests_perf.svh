// =============================================================================
// th_tests_perf.svh : throughput, retry-wait and loaded-latency reports
// =============================================================================

  localparam line_addr_t PERF_HOT_BASE = 42'h1000_0000;
  localparam line_addr_t PERF_CONVOY_LINE = 42'h2000_0000;
  localparam int unsigned PERF_HOT_LINES = 16384;
  localparam int unsigned PERF_WIDE_LINES = 1 << 24;
  localparam int unsigned PERF_WINDOW = 20000;
  localparam int unsigned PERF_WARM = 2000;
  localparam int unsigned PERF_MAX_OUT = 8;
  localparam real PERF_MIX_TARGET = 0.85;
  localparam real PERF_LITTLE_BOUND = 64.0 / 90.0;
  localparam int unsigned PERF_WAIT_TARGET = 1500;
  localparam int unsigned PERF_WAIT_TARGET_TOP = 200;
  localparam int unsigned PERF_HOLD_BOUND = 160;

  // ---------------------------------------------------------------------------
  // Port counters
  // ---------------------------------------------------------------------------

  // Lines are counted as the specification counts them: CompData flits sent
  // by the slice plus write data flits received by the slice.
  bit     perf_counting;
  longint perf_lines;
  longint perf_requester_lines;
  longint perf_copy_backs;
  longint perf_first_at  [NUM_CLUSTERS] [256];
  bit     perf_retried   [NUM_CLUSTERS] [256];
  bit     perf_hitter    [NUM_CLUSTERS];
  longint perf_hit_count;
  longint perf_hit_sum;
  longint perf_hit_worst;
  longint perf_hit_worst_retried;
  longint perf_hit_retried;

  initial begin
    perf_counting          = 1'b0;
    perf_lines             = 0;
    perf_copy_backs        = 0;
    perf_hit_count         = 0;
    perf_hit_sum           = 0;
    perf_hit_worst         = 0;
    perf_hit_worst_retried = 0;
    perf_hit_retried       = 0;
    for (int c = 0; c < num_clusters; c++) begin
      perf_hitter[c] = 1'b0;
      for (int t = 0; t < txn_ids; t++) begin
        perf_first_at[c][t] = -1;
        perf_retried[c][t]  = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      req_flit_t r;
      rsp_flit_t a;
      dat_flit_t sent;
      dat_flit_t got;
      r    = req_flit_t'(rx_req_flit);
      a    = rsp_flit_t'(tx_rsp_flit);
      sent = dat_flit_t'(tx_dat_flit);
      got  = dat_flit_t'(rx_dat_flit);
      if (perf_counting) begin
        if (tx_dat_flitv && sent.opcode == DAT_COMP_DATA) perf_lines++;
        if (rx_dat_flitv && got.opcode inside {DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA,
                                               DAT_NCB_WR_DATA_COMP_ACK})
          perf_lines++;
        if (rx_dat_flitv && got.opcode == DAT_COPY_BACK_WR_DATA) perf_copy_backs++;

        // DMT and DWT data bypass the slice ports, so lines are also counted
        // where the requesters receive and send them
        for (int c = 0; c < num_clusters; c++) begin
          dat_flit_t in_flit;
          dat_flit_t out_flit;
          in_flit  = dat_flit_t'(cl_dat_flit_in[c]);
          out_flit = dat_flit_t'(cl_dat_flit[c]);
          if (cl_dat_valid_in[c] && in_flit.opcode inside {DAT_COMP_DATA, DAT_DATA_SEP_RESP})
            perf_requester_lines++;
          if (cl_dat_valid[c] && out_flit.opcode inside {DAT_COPY_BACK_WR_DATA,
                                                          DAT_NON_COPY_BACK_WR_DATA,
                                                          DAT_NCB_WR_DATA_COMP_ACK})
            perf_requester_lines++;
        end
      end

      // loaded latency of the chosen clusters, from the first request flit
      if (rx_req_flitv && is_cluster(r.src_id) && r.allow_retry) begin
        perf_first_at[r.src_id][r.txn_id] = cycle;
        perf_retried[r.src_id][r.txn_id]  = 1'b0;
      end
      if (tx_rsp_flitv && a.opcode == RSP_RETRY_ACK && is_cluster(a.tgt_id))
        perf_retried[a.tgt_id][a.txn_id] = 1'b1;
      if (tx_dat_flitv && sent.opcode == DAT_COMP_DATA && is_cluster(sent.tgt_id) &&
          perf_hitter[sent.tgt_id] && perf_first_at[sent.tgt_id][sent.txn_id] >= 0) begin
        longint latency;
        latency = cycle - perf_first_at[sent.tgt_id][sent.txn_id];
        if (perf_retried[sent.tgt_id][sent.txn_id]) begin
          perf_hit_retried++;
          if (latency > perf_hit_worst_retried) perf_hit_worst_retried = latency;
        end else begin
          perf_hit_count++;
          perf_hit_sum += latency;
          if (latency > perf_hit_worst) perf_hit_worst = latency;
        end
        perf_first_at[sent.tgt_id][sent.txn_id] = -1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------------

  typedef enum int {
    PERF_MIX,
    PERF_RETRY_MIX,
    PERF_CONVOY_MIX,
    PERF_HIT_MIX,
    PERF_COPY_BACK_MIX
  } perf_mix_e;

  bit        perf_driving;
  perf_mix_e perf_mix;
  line_addr_t perf_base;
  int        perf_span;
  int        perf_classes;
  line_addr_t perf_hit_lines[$];

  function automatic int perf_open_class(int c, int cls);
    int count = 0;
    for (int i = 0; i < int'(PERF_MAX_OUT); i++)
    if (u_cluster.txn[c][i].active && u_cluster.txn[c][i].req.qos[3:2] == 2'(cls)) count++;
    return count;
  endfunction

  function automatic logic perf_convoy_open(int c);
    return u_cluster.line_busy(c, PERF_CONVOY_LINE);
  endfunction

  // QoS classes 0 to 3 with weights 40, 30, 20 and 10, at most one class-3
  // request open per cluster
  function automatic qos_t perf_qos(int c);
    int roll;
    int cls;
    if (!perf_classes) return '0;
    roll = $urandom_range(99, 0);
    cls  = roll < 40 ? 0 : roll < 70 ? 1 : roll < 90 ? 2 : 3;
    if (cls == 3 && perf_open_class(c, 3) > 0) cls = 2;
    return qos_t'(cls << 2);
  endfunction

  function automatic line_addr_t perf_line();
    return perf_base + line_addr_t'($urandom_range(perf_span - 1, 0));
  endfunction

  function automatic cmd_t perf_request(req_opcode_e opcode, line_addr_t addr, qos_t qos);
    cmd_t value;
    value     = request_command(opcode, addr);
    value.qos = qos;
    if (opcode == REQ_READ_ONCE) value.exp_comp_ack = 1'b0;
    if (opcode == REQ_WRITE_UNIQUE_PTL) value.byte_enable = '0;
    return value;
  endfunction

  // Lines each cluster has read unique and stored to, for the write-back
  // share of the retry mix
  line_addr_t perf_dirty[NUM_CLUSTERS][$];

  // Wide-set and hot-set retry mix. The atomics share is sent as ReadShared,
  // because the tracker answers atomics with NDERR.
  function automatic void perf_retry_cmd(int c, line_addr_t addr, qos_t qos);
    int roll;
    roll = $urandom_range(99, 0);
    if (roll >= 85 && roll < 95) begin
      while (perf_dirty[c].size() > 0) begin
        line_addr_t held;
        held = perf_dirty[c].pop_front();
        if (cs_dirty(u_cluster.peek_state(c, held)) && !u_cluster.line_busy(c, held)) begin
          u_cluster.push_cmd(c, cmd(CMD_WRITE_BACK_FULL, held, qos));
          return;
        end
      end
      roll = 0;
    end
    if (u_cluster.line_busy(c, addr)) return;
    if (roll < 35) u_cluster.push_cmd(c, cmd(CMD_READ_SHARED, addr, qos));
    else if (roll < 50) begin
      u_cluster.push_cmd(c, cmd(CMD_READ_UNIQUE, addr, qos));
      u_cluster.push_cmd(c, cmd(CMD_STORE, addr, qos));
      perf_dirty[c].push_back(addr);
    end
    else if (roll < 60) u_cluster.run_cmd(c, perf_request(REQ_READ_ONCE, addr, qos));
    else if (roll < 75) u_cluster.push_cmd(c, cmd(CMD_WRITE_UNIQUE_FULL, addr, qos));
    else if (roll < 85) u_cluster.run_cmd(c, perf_request(REQ_WRITE_UNIQUE_PTL, addr, qos));
    else u_cluster.run_cmd(c, perf_request(REQ_CLEAN_SHARED, addr, qos));
  endfunction

  function automatic void perf_convoy_cmd(int c, qos_t qos);
    int roll;
    roll = $urandom_range(3, 0);
    if (roll < 2) u_cluster.push_cmd(c, cmd(CMD_READ_UNIQUE, PERF_CONVOY_LINE, qos));
    else if (roll < 3) u_cluster.push_cmd(c, cmd(CMD_READ_SHARED, PERF_CONVOY_LINE, qos));
    else u_cluster.run_cmd(c, perf_request(REQ_WRITE_UNIQUE_PTL, PERF_CONVOY_LINE, qos));
  endfunction

  function automatic void perf_issue(int c);
    line_addr_t addr;
    qos_t       qos;
    if (u_cluster.cmd_q[c].size() != 0 || u_cluster.active_txns[c] >= int'(PERF_MAX_OUT)) return;
    qos  = perf_qos(c);
    addr = perf_line();
    case (perf_mix)
      PERF_MIX: begin
        if (u_cluster.line_busy(c, addr)) return;
        if ($urandom_range(1, 0) == 0) u_cluster.run_cmd(c, perf_request(REQ_READ_ONCE, addr, qos));
        else u_cluster.push_cmd(c, cmd(CMD_WRITE_UNIQUE_FULL, addr, qos));
      end
      PERF_RETRY_MIX: perf_retry_cmd(c, addr, qos);
      PERF_CONVOY_MIX: begin
        if (!perf_convoy_open(c)) perf_convoy_cmd(c, qos);
        else perf_retry_cmd(c, addr, qos);
      end
      PERF_HIT_MIX: begin
        if (perf_hitter[c]) addr = perf_hit_lines[$urandom_range(perf_hit_lines.size() - 1, 0)];
        if (u_cluster.line_busy(c, addr)) return;
        if (perf_hitter[c] || $urandom_range(1, 0) == 0)
          u_cluster.run_cmd(c, perf_request(REQ_READ_ONCE, addr, qos));
        else u_cluster.push_cmd(c, cmd(CMD_WRITE_UNIQUE_FULL, addr, qos));
      end
      default: begin
        // copy-back mix: read unique and store, and the cluster's own
        // evictions write the dirty lines back
        if (u_cluster.line_busy(c, addr) || u_cluster.peek_state(c, addr) != CS_I) return;
        u_cluster.push_cmd(c, cmd(CMD_READ_UNIQUE, addr, qos));
        u_cluster.push_cmd(c, cmd(CMD_STORE, addr, qos));
      end
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && perf_driving) for (int c = 0; c < num_clusters; c++) perf_issue(c);
  end

  // ---------------------------------------------------------------------------
  // Report lines
  // ---------------------------------------------------------------------------

  function automatic void perf_row(string figure, string target, string measured, logic miss);
    $display("PERF %-44s | %-22s | %-24s | %s", {figure, perf_condition}, target, measured,
             miss ? "MISS" : "met");
  endfunction

  function automatic void perf_info(string figure, string measured);
    $display("PERF %-44s | %-22s | %-24s | %s", {figure, perf_condition}, "not a target", measured,
             "-");
  endfunction

  // +NO_DWT clears DWT_EN, so immediate writes go through the slice
  localparam logic [11:0] PERF_CTRL_ADDR = 12'h010;
  localparam logic [31:0] PERF_CTRL_NO_DWT = 32'h3;
  string perf_condition = "";

  task automatic perf_setup();
    wait_first_credit();
    if ($test$plusargs("NO_DWT")) begin
      u_apb.write(PERF_CTRL_ADDR, PERF_CTRL_NO_DWT);
      perf_condition = " (DWT off)";
    end
  endtask

  // Start the driver, warm up, count over the window, stop and drain.
  task automatic perf_measure(output real per_cycle);
    perf_driving = 1'b1;
    repeat (PERF_WARM) @(posedge clk);
    perf_lines           = 0;
    perf_requester_lines = 0;
    perf_copy_backs      = 0;
    perf_counting        = 1'b1;
    repeat (PERF_WINDOW) @(posedge clk);
    perf_counting = 1'b0;
    perf_driving  = 1'b0;
    per_cycle     = real'(perf_lines) / real'(PERF_WINDOW);
    perf_info("Lines at the requesters (DMT and DWT included)",
              $sformatf("%.3f lines/cycle", real'(perf_requester_lines) / real'(PERF_WINDOW)));
    wait_quiet(200000);
  endtask

  // Hot set warm-up: every line read unique, stored to and written back, so
  // it is dirty in the SLC and cached nowhere.
  task automatic perf_warm_hot();
    for (int base = 0; base < int'(PERF_HOT_LINES); base += num_clusters * 8) begin
      for (int c = 0; c < num_clusters; c++) begin
        for (int i = 0; i < 8; i++)
        run(c, CMD_READ_UNIQUE, PERF_HOT_BASE + line_addr_t'(base + c * 8 + i));
        for (int i = 0; i < 8; i++) begin
          run(c, CMD_STORE, PERF_HOT_BASE + line_addr_t'(base + c * 8 + i));
          run(c, CMD_WRITE_BACK_FULL, PERF_HOT_BASE + line_addr_t'(base + c * 8 + i));
        end
      end
      wait_quiet(100000);
    end
  endtask

  function automatic string perf_wait_text(int cls);
    return $sformatf("%0d cycles", model_retry_worst[cls]);
  endfunction

  task automatic perf_report_waits(string workload);
    for (int cls = 0; cls < int'(NUM_QOS_CLASSES); cls++) begin
      int target;
      target = (cls == 3) ? PERF_WAIT_TARGET_TOP : PERF_WAIT_TARGET;
      perf_row($sformatf("Longest retry wait, %s, class %0d", workload, cls),
               $sformatf("at most %0d cycles", target), perf_wait_text(cls),
               model_retry_worst[cls] > target);
    end
    perf_info($sformatf("RetryAcks, %s", workload), $sformatf("%0d", model_retry_count));
    if (model_retries_open() != 0)
      case_fail($sformatf("%0d retried requests never re-sent", model_retries_open()));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // 50/50 ReadOnce and WriteUniqueFull on the SLC-resident hot set
  task automatic test_perf_mix();
    real per_cycle;
    perf_setup();
    perf_warm_hot();
    perf_mix     = PERF_MIX;
    perf_base    = PERF_HOT_BASE;
    perf_span    = PERF_HOT_LINES;
    perf_classes = 0;
    perf_measure(per_cycle);
    perf_row("50/50 read/write mix, SLC-resident hot set", "at least 0.85 lines/cycle",
             $sformatf("%.3f lines/cycle", per_cycle), per_cycle < PERF_MIX_TARGET);
    finish();
  endtask

  // The same mix over 2^24 lines
  task automatic test_perf_mem_bound();
    real per_cycle;
    perf_setup();
    perf_mix     = PERF_MIX;
    perf_base    = '0;
    perf_span    = PERF_WIDE_LINES;
    perf_classes = 0;
    perf_measure(per_cycle);
    perf_info("50/50 mix, memory-bound (bound about 0.71)", $sformatf("%.3f lines/cycle", per_cycle));
    finish();
  endtask

  task automatic test_perf_retry(perf_mix_e mix, logic hot, string workload);
    real per_cycle;
    perf_setup();
    perf_mix     = mix;
    perf_base    = hot ? PERF_HOT_BASE : '0;
    perf_span    = hot ? PERF_HOT_LINES : PERF_WIDE_LINES;
    perf_classes = 1;
    perf_measure(per_cycle);
    perf_report_waits(workload);
    perf_info($sformatf("Throughput, %s", workload), $sformatf("%.3f lines/cycle", per_cycle));
    finish();
  endtask

  // R8: 24 clusters saturate memory while 8 read SLC-resident lines
  task automatic test_perf_mem_hit();
    real per_cycle;
    real mean;
    perf_setup();
    for (int i = 0; i < 512; i++) begin
      run(i % num_clusters, CMD_READ_UNIQUE, PERF_HOT_BASE + line_addr_t'(i));
      run(i % num_clusters, CMD_STORE, PERF_HOT_BASE + line_addr_t'(i));
      run(i % num_clusters, CMD_WRITE_BACK_FULL, PERF_HOT_BASE + line_addr_t'(i));
      perf_hit_lines.push_back(PERF_HOT_BASE + line_addr_t'(i));
      if (i % 64 == 63) wait_quiet(100000);
    end
    for (int c = 24; c < num_clusters; c++) perf_hitter[c] = 1'b1;
    perf_mix     = PERF_HIT_MIX;
    perf_base    = '0;
    perf_span    = PERF_WIDE_LINES;
    perf_classes = 0;
    perf_measure(per_cycle);
    if (perf_hit_count == 0) case_fail("no SLC hit was measured");
    mean = real'(perf_hit_sum) / real'(perf_hit_count);
    perf_info("SLC hit under memory-bound load, mean", $sformatf("%.1f cycles (%0d hits)", mean,
                                                                 perf_hit_count));
    perf_row("SLC hit under memory-bound load, longest", $sformatf("at most %0d cycles",
                                                                   PERF_HOLD_BOUND),
             $sformatf("%0d cycles", perf_hit_worst), perf_hit_worst > PERF_HOLD_BOUND);
    perf_info("SLC hit after a retry, longest", $sformatf("%0d cycles (%0d hits)",
                                                          perf_hit_worst_retried, perf_hit_retried));
    perf_info("Throughput under memory-bound load", $sformatf("%.3f lines/cycle", per_cycle));
    if (perf_hit_worst > PERF_HOLD_BOUND)
      $display("%s: SLC hit waited %0d cycles under load, bound %0d", test_name, perf_hit_worst,
               PERF_HOLD_BOUND);
    finish();
  endtask

  // R11: copy-backs that evict dirty SLC lines
  task automatic test_perf_copy_back();
    real per_cycle;
    perf_setup();
    perf_mix     = PERF_COPY_BACK_MIX;
    perf_base    = PERF_HOT_BASE;
    perf_span    = 4 * int'(SLC_SETS) * int'(SLC_WAYS);
    perf_classes = 0;
    perf_measure(per_cycle);
    perf_info("Copy-backs evicting dirty SLC lines", $sformatf("%.3f lines/cycle", per_cycle));
    perf_info("Copy-back data flits", $sformatf("%.3f per cycle",
                                                real'(perf_copy_backs) / real'(PERF_WINDOW)));
    if (perf_copy_backs == 0) case_fail("no copy-back was counted");
    finish();
  endtask

  task automatic run_perf_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "perf_mix":          test_perf_mix();
      "perf_mem_bound":    test_perf_mem_bound();
      "perf_retry_hot":    test_perf_retry(PERF_RETRY_MIX, 1'b1, "hot set");
      "perf_retry_wide":   test_perf_retry(PERF_RETRY_MIX, 1'b0, "wide set");
      "perf_retry_convoy": test_perf_retry(PERF_CONVOY_MIX, 1'b0, "convoy");
      "perf_mem_hit":      test_perf_mem_hit();
      "perf_copy_back":    test_perf_copy_back();
      default:             found = 1'b0;
    endcase
  endtask
