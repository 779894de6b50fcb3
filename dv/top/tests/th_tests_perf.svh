// =============================================================================
// th_tests_perf.svh : throughput, retry-wait and loaded-latency reports
// =============================================================================

  localparam line_addr_t PERF_HOT_BASE = 42'h1000_0000;
  localparam line_addr_t PERF_CONVOY_LINE = 42'h2000_0000;
  localparam line_addr_t PERF_SPILL_BASE = 42'h3000_0000;
  localparam int unsigned PERF_HOT_LINES = 16384;
  localparam int unsigned PERF_WIDE_LINES = 1 << 24;
  localparam int unsigned PERF_WINDOW = 20000;
  localparam int unsigned PERF_WARM = 2000;
  localparam int unsigned PERF_MAX_OUT = 8;
  localparam real PERF_MIX_TARGET = 0.85;
  localparam int unsigned PERF_WAIT_TARGET = 1500;
  localparam int unsigned PERF_WAIT_TARGET_TOP = 200;
  localparam int unsigned PERF_HOLD_BOUND = 160;

  // ---------------------------------------------------------------------------
  // Line counters
  // ---------------------------------------------------------------------------

  // perf_lines counts at the requesters: read data that a cluster receives
  // (from the slice, a subordinate by DMT or a peer by DCT) and write data
  // that a cluster sends (to the slice, or to a subordinate by DWT).
  // perf_port_lines is the count of section 9.2 of the interface
  // specification at the slice ports, which DMT and DWT data bypass.
  bit     perf_counting;
  longint perf_lines;
  longint perf_read_lines;
  longint perf_write_lines;
  longint perf_dwt_lines;
  longint perf_port_lines;
  longint perf_mem_read_lines;
  longint perf_mem_write_lines;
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

  function automatic logic perf_write_data(dat_opcode_e opcode);
    return opcode inside {DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK};
  endfunction

  always @(posedge clk) begin
    if (rst_n && perf_counting) begin
      dat_flit_t sent;
      dat_flit_t got;
      sent = dat_flit_t'(tx_dat_flit);
      got  = dat_flit_t'(rx_dat_flit);
      if (tx_dat_flitv && sent.opcode == DAT_COMP_DATA) perf_port_lines++;
      if (rx_dat_flitv && perf_write_data(got.opcode)) perf_port_lines++;
      if (rx_dat_flitv && got.opcode == DAT_COPY_BACK_WR_DATA) perf_copy_backs++;

      for (int c = 0; c < num_clusters; c++) begin
        dat_flit_t in_flit;
        dat_flit_t out_flit;
        in_flit  = dat_flit_t'(cl_dat_flit_in[c]);
        out_flit = dat_flit_t'(cl_dat_flit[c]);
        if (cl_dat_valid_in[c] && in_flit.opcode inside {DAT_COMP_DATA, DAT_DATA_SEP_RESP})
          perf_read_lines++;
        if (cl_dat_valid[c] && perf_write_data(out_flit.opcode)) begin
          perf_write_lines++;
          if (out_flit.tgt_id != HOME) perf_dwt_lines++;
        end
      end

      for (int s = 0; s < int'(NUM_SUBS); s++) begin
        dat_flit_t to_sub;
        to_sub = dat_flit_t'(sub_dat_flit_in[s]);
        if (sub_dat_valid[s]) perf_mem_read_lines++;
        if (sub_dat_valid_in[s] && to_sub.opcode != DAT_WRITE_DATA_CANCEL) perf_mem_write_lines++;
      end
    end
  end

  // Loaded latency of the chosen clusters, from the first request flit
  always @(posedge clk) begin
    if (rst_n) begin
      req_flit_t r;
      rsp_flit_t a;
      dat_flit_t sent;
      r    = req_flit_t'(rx_req_flit);
      a    = rsp_flit_t'(tx_rsp_flit);
      sent = dat_flit_t'(tx_dat_flit);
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
  // Granted retries awaiting re-send
  // ---------------------------------------------------------------------------

  // A PCrdGrant sent on tx_rsp holds a tracker until its re-sent request
  // (AllowRetry 0) reaches rx_req. A cluster re-sends the grants of one class
  // in the order it receives them, and the mesh keeps each source's order, so
  // every re-send is paired with the oldest open grant of its cluster and
  // class. The wait is split at the cluster's mesh ports into the response
  // transit, the time in the cluster and the time in the request mesh.
  typedef struct {
    longint granted;
    longint delivered;
    longint left;
    longint new_before;
  } perf_grant_t;

  perf_grant_t perf_grant_q        [NUM_CLUSTERS] [NUM_QOS_CLASSES] [$];
  longint      perf_new_arrived;
  longint      perf_grant_open     [NUM_QOS_CLASSES];
  longint      perf_grant_sent     [NUM_QOS_CLASSES];
  longint      perf_grant_held_sum [NUM_QOS_CLASSES];
  longint      perf_grant_held_max [NUM_QOS_CLASSES];
  longint      perf_grant_resends  [NUM_QOS_CLASSES];
  longint      perf_grant_wait_sum [NUM_QOS_CLASSES];
  longint      perf_grant_rsp_sum  [NUM_QOS_CLASSES];
  longint      perf_grant_cl_sum   [NUM_QOS_CLASSES];
  longint      perf_grant_mesh_sum [NUM_QOS_CLASSES];
  longint      perf_grant_new_sum  [NUM_QOS_CLASSES];

  task automatic perf_grant_clear();
    for (int k = 0; k < int'(NUM_QOS_CLASSES); k++) begin
      perf_grant_sent[k]     = 0;
      perf_grant_held_sum[k] = 0;
      perf_grant_held_max[k] = 0;
      perf_grant_resends[k]  = 0;
      perf_grant_wait_sum[k] = 0;
      perf_grant_rsp_sum[k]  = 0;
      perf_grant_cl_sum[k]   = 0;
      perf_grant_mesh_sum[k] = 0;
      perf_grant_new_sum[k]  = 0;
    end
  endtask

  initial begin
    perf_new_arrived = 0;
    for (int k = 0; k < int'(NUM_QOS_CLASSES); k++) perf_grant_open[k] = 0;
    perf_grant_clear();
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      perf_new_arrived = 0;
      for (int k = 0; k < int'(NUM_QOS_CLASSES); k++) begin
        perf_grant_open[k] = 0;
        for (int c = 0; c < num_clusters; c++) perf_grant_q[c][k].delete();
      end
    end else begin
      rsp_flit_t   a;
      req_flit_t   r;
      perf_grant_t entry;
      int          k;
      a = rsp_flit_t'(tx_rsp_flit);
      r = req_flit_t'(rx_req_flit);

      // grant leaves the slice
      if (tx_rsp_flitv && a.opcode == RSP_PCRD_GRANT && is_cluster(a.tgt_id)) begin
        k                = int'(a.qos[3:2]);
        entry.granted    = cycle;
        entry.delivered  = -1;
        entry.left       = -1;
        entry.new_before = 0;
        perf_grant_q[a.tgt_id][k].push_back(entry);
        perf_grant_open[k]++;
        if (perf_counting) perf_grant_sent[k]++;
      end

      // grant reaches the cluster, re-send leaves it
      for (int c = 0; c < num_clusters; c++) begin
        rsp_flit_t got;
        req_flit_t out;
        got = rsp_flit_t'(rsp_out_flit[c]);
        out = req_flit_t'(req_in_flit[c]);
        if (rsp_out_valid[c] && got.opcode == RSP_PCRD_GRANT) begin
          k = int'(got.qos[3:2]);
          for (int i = 0; i < perf_grant_q[c][k].size(); i++) begin
            if (perf_grant_q[c][k][i].delivered < 0) begin
              perf_grant_q[c][k][i].delivered = cycle;
              break;
            end
          end
        end
        if (req_in_valid[c] && out.tgt_id == HOME && !out.allow_retry) begin
          k = int'(out.qos[3:2]);
          for (int i = 0; i < perf_grant_q[c][k].size(); i++) begin
            if (perf_grant_q[c][k][i].left < 0 && perf_grant_q[c][k][i].delivered >= 0) begin
              perf_grant_q[c][k][i].left       = cycle;
              perf_grant_q[c][k][i].new_before = perf_new_arrived;
              break;
            end
          end
        end
      end

      // re-send or new request reaches the slice
      if (rx_req_flitv && is_cluster(r.src_id) && r.allow_retry) perf_new_arrived++;
      if (rx_req_flitv && is_cluster(r.src_id) && !r.allow_retry) begin
        k = int'(r.qos[3:2]);
        if (perf_grant_q[r.src_id][k].size() > 0) begin
          entry = perf_grant_q[r.src_id][k].pop_front();
          perf_grant_open[k]--;
          if (perf_counting && entry.left >= 0) begin
            perf_grant_resends[k]++;
            perf_grant_wait_sum[k] += cycle - entry.granted;
            perf_grant_rsp_sum[k]  += entry.delivered - entry.granted;
            perf_grant_cl_sum[k]   += entry.left - entry.delivered;
            perf_grant_mesh_sum[k] += cycle - entry.left;
            perf_grant_new_sum[k]  += perf_new_arrived - entry.new_before;
          end
        end
      end

      // held count every cycle of the window
      if (perf_counting) begin
        for (k = 0; k < int'(NUM_QOS_CLASSES); k++) begin
          perf_grant_held_sum[k] += perf_grant_open[k];
          if (perf_grant_open[k] > perf_grant_held_max[k])
            perf_grant_held_max[k] = perf_grant_open[k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slice probes
  // ---------------------------------------------------------------------------

  // Internal signals sampled over the window to find the limiting resource.
  // They feed the PROBE lines only and never decide a result.
  longint probe_trackers;
  longint probe_trackers_max;
  longint probe_accepted;
  longint probe_retries;
  longint probe_rx_req;
  longint probe_launch_ing;
  longint probe_launch_rpl;
  longint probe_head_idle;
  longint probe_head_data;
  longint probe_head_bank;
  longint probe_head_set;
  longint probe_head_replay;
  longint probe_rx_held;
  longint probe_rx_credit;
  longint probe_p3_wait;
  longint probe_slc_hit;
  longint probe_slc_miss;
  longint probe_mem_busy;
  longint probe_mem_max;
  longint probe_mem_stall;
  longint probe_data_queue;
  longint probe_data_reads;
  longint probe_data_writes;
  longint probe_slc_write_wait;
  longint probe_dat_wait;
  longint probe_rsp_wait;
  longint probe_tx_dat_dry;
  longint probe_tx_rsp_dry;
  longint probe_tx_dat;
  longint probe_rx_dat;

  task automatic probe_clear();
    probe_trackers       = 0;
    probe_trackers_max   = 0;
    probe_accepted       = 0;
    probe_retries        = 0;
    probe_rx_req         = 0;
    probe_launch_ing     = 0;
    probe_launch_rpl     = 0;
    probe_head_idle      = 0;
    probe_head_data      = 0;
    probe_head_bank      = 0;
    probe_head_set       = 0;
    probe_head_replay    = 0;
    probe_rx_held        = 0;
    probe_rx_credit      = 0;
    probe_p3_wait        = 0;
    probe_slc_hit        = 0;
    probe_slc_miss       = 0;
    probe_mem_busy       = 0;
    probe_mem_max        = 0;
    probe_mem_stall      = 0;
    probe_data_queue     = 0;
    probe_data_reads     = 0;
    probe_data_writes    = 0;
    probe_slc_write_wait = 0;
    probe_dat_wait       = 0;
    probe_rsp_wait       = 0;
    probe_tx_dat_dry     = 0;
    probe_tx_rsp_dry     = 0;
    probe_tx_dat         = 0;
    probe_rx_dat         = 0;
  endtask

  always @(posedge clk) begin
    if (rst_n && perf_counting) begin
      longint busy;
      longint mem_busy;
      rsp_flit_t a;
      logic [1:0] bank;
      a        = rsp_flit_t'(tx_rsp_flit);
      bank     = u_dut.ing_req.addr[LINE_OFFSET_W+:2];
      busy     = $countones(u_dut.u_ingress.u_pool.busy_r);
      mem_busy = $countones(u_dut.u_mem.valid_r);
      probe_trackers += busy;
      if (busy > probe_trackers_max) probe_trackers_max = busy;
      probe_mem_busy += mem_busy;
      if (mem_busy > probe_mem_max) probe_mem_max = mem_busy;
      if (u_dut.cnt_accepted) probe_accepted++;
      if (tx_rsp_flitv && a.opcode == RSP_RETRY_ACK) probe_retries++;
      if (rx_req_flitv) probe_rx_req++;
      if (u_dut.u_tracker.launch_ing) probe_launch_ing++;
      if (u_dut.u_tracker.launch_rpl) probe_launch_rpl++;

      // why the ingress stage register did not launch
      if (!u_dut.ing_req_valid) probe_head_idle++;
      else if (u_dut.u_tracker.launch_rpl) probe_head_replay++;
      else if (u_dut.trk_p0_data_block) probe_head_data++;
      else if (u_dut.sf_p0_bank_block[bank] || u_dut.slc_p0_bank_block[bank]) probe_head_bank++;
      else if (!u_dut.u_tracker.launch_ing) probe_head_set++;

      if (u_dut.u_ingress.head_valid && !u_dut.u_ingress.head_pop) probe_rx_held++;
      if (u_mesh_req.to_home.size() > 0 && u_mesh_req.rx_credits == 0) probe_rx_credit++;
      if (u_dut.u_tracker.p3_wait) probe_p3_wait++;
      if (u_dut.cnt_slc_hit) probe_slc_hit++;
      if (u_dut.cnt_slc_miss) probe_slc_miss++;
      if (u_dut.mem_cmd_valid && !u_dut.mem_cmd_ready) probe_mem_stall++;
      probe_data_queue += longint'(u_dut.u_slc.u_data.count_r);
      if (u_dut.u_slc.u_data.read_issue) probe_data_reads++;
      if (u_dut.u_slc.u_data.write_issue) probe_data_writes++;
      if (u_dut.slc_sched_data_valid && !u_dut.trk_sched_data_ready) probe_slc_write_wait++;
      if (u_dut.trk_dat_valid && !u_dut.trk_dat_ready) probe_dat_wait++;
      if (u_dut.trk_rsp_valid && !u_dut.trk_rsp_ready) probe_rsp_wait++;
      if (u_mesh_dat.tx_credits == 0) probe_tx_dat_dry++;
      if (u_mesh_rsp.tx_credits == 0) probe_tx_rsp_dry++;
      if (tx_dat_flitv) probe_tx_dat++;
      if (rx_dat_flitv) probe_rx_dat++;
    end
  end

  function automatic string probe_rate(longint count);
    return $sformatf("%.3f per cycle", real'(count) / real'(PERF_WINDOW));
  endfunction

  function automatic string probe_share(longint count);
    return $sformatf("%.1f%% of cycles", 100.0 * real'(count) / real'(PERF_WINDOW));
  endfunction

  function automatic void probe_line(string workload, string name, string value);
    $display("PROBE %-18s | %-44s | %s", workload, name, value);
  endfunction

  function automatic void probe_report(string workload);
    real hold;
    hold = probe_accepted == 0 ? 0.0 : real'(probe_trackers) / real'(probe_accepted);
    probe_line(workload, "Trackers busy, mean and most",
               $sformatf("%.1f and %0d of %0d", real'(probe_trackers) / real'(PERF_WINDOW),
                         probe_trackers_max, NUM_TRACKERS));
    probe_line(workload, "Requests accepted", probe_rate(probe_accepted));
    probe_line(workload, "Tracker hold (busy over accepted)", $sformatf("%.1f cycles", hold));
    probe_line(workload, "Request flits on rx_req", probe_rate(probe_rx_req));
    probe_line(workload, "RetryAck on tx_rsp", probe_rate(probe_retries));
    probe_line(workload, "P0 launches, ingress and replay",
               $sformatf("%.3f and %.3f per cycle", real'(probe_launch_ing) / real'(PERF_WINDOW),
                         real'(probe_launch_rpl) / real'(PERF_WINDOW)));
    probe_line(workload, "Ingress stage empty", probe_share(probe_head_idle));
    probe_line(workload, "Ingress stage held, SLC data queue", probe_share(probe_head_data));
    probe_line(workload, "Ingress stage held, tag write buffer", probe_share(probe_head_bank));
    probe_line(workload, "Ingress stage held, same set in flight", probe_share(probe_head_set));
    probe_line(workload, "Ingress stage held, replay launched", probe_share(probe_head_replay));
    probe_line(workload, "Receive buffer head held", probe_share(probe_rx_held));
    probe_line(workload, "Request waiting for an rx_req credit", probe_share(probe_rx_credit));
    probe_line(workload, "P3 waits on the line", probe_rate(probe_p3_wait));
    probe_line(workload, "SLC hit rate at P3",
               $sformatf("%.1f%% of %0d passes",
                         100.0 * real'(probe_slc_hit) / real'(probe_slc_hit + probe_slc_miss + 1),
                         probe_slc_hit + probe_slc_miss));
    probe_line(workload, "Downstream entries busy, mean and most",
               $sformatf("%.1f and %0d of %0d", real'(probe_mem_busy) / real'(PERF_WINDOW),
                         probe_mem_max, MEM_OUTSTANDING));
    probe_line(workload, "Downstream command held", probe_share(probe_mem_stall));
    probe_line(workload, "SLC data queue depth, mean",
               $sformatf("%.2f", real'(probe_data_queue) / real'(PERF_WINDOW)));
    probe_line(workload, "SLC data reads and writes issued",
               $sformatf("%.3f and %.3f per cycle", real'(probe_data_reads) / real'(PERF_WINDOW),
                         real'(probe_data_writes) / real'(PERF_WINDOW)));
    probe_line(workload, "SLC write command held", probe_share(probe_slc_write_wait));
    probe_line(workload, "Tracker data flit held for tx_dat", probe_share(probe_dat_wait));
    probe_line(workload, "Tracker response held for tx_rsp", probe_share(probe_rsp_wait));
    probe_line(workload, "No tx_dat credit", probe_share(probe_tx_dat_dry));
    probe_line(workload, "No tx_rsp credit", probe_share(probe_tx_rsp_dry));
    probe_line(workload, "Flits on tx_dat and rx_dat",
               $sformatf("%.3f and %.3f per cycle", real'(probe_tx_dat) / real'(PERF_WINDOW),
                         real'(probe_rx_dat) / real'(PERF_WINDOW)));
  endfunction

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

  bit         perf_driving;
  perf_mix_e  perf_mix;
  line_addr_t perf_base;
  int         perf_span;
  int         perf_classes;
  bit         perf_top_always;
  bit         perf_atomics;
  line_addr_t perf_hit_lines[$];

  function automatic int perf_open_class(int c, int cls);
    int count = 0;
    for (int i = 0; i < int'(PERF_MAX_OUT); i++)
    if (u_cluster.txn[c][i].active && u_cluster.txn[c][i].req.qos[3:2] == 2'(cls)) count++;
    return count;
  endfunction

  // QoS classes 0 to 3 with weights 40, 30, 20 and 10, at most one class-3
  // request open per cluster. Under perf_top_always every cluster keeps two
  // class-3 requests open instead, 64 in the full build. One per cluster
  // would always fit in the 32-tracker class-3 reservation and never be
  // retried. Classes 0 to 2 then fill the shared trackers.
  localparam int PERF_TOP_OPEN = 2;

  function automatic qos_t perf_qos(int c);
    int roll;
    int cls;
    if (!perf_classes) return '0;
    if (perf_top_always && perf_open_class(c, 3) < PERF_TOP_OPEN) return qos_t'(3 << 2);
    roll = perf_top_always ? $urandom_range(89, 0) : $urandom_range(99, 0);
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

  // One of the four atomic kinds with one of its eight operations
  function automatic cmd_t perf_atomic(line_addr_t addr, qos_t qos);
    cmd_t value;
    req_opcode_e opcode;
    opcode = th_ref_feature_pkg::atomic_opcode(
        th_ref_feature_pkg::atomic_kind_e'($urandom_range(3, 0)), atomic_op_e'($urandom_range(7, 0)));
    value = perf_request(opcode, addr, qos);
    u_cluster.random_atomic(value);
    return value;
  endfunction

  // Lines each cluster has read unique and stored to, for the write-back
  // share of the retry mix
  line_addr_t perf_dirty[NUM_CLUSTERS][$];

  // Wide-set and hot-set retry mix of section 9.3. With +PERF_NO_ATOMICS the
  // atomic share is sent as ReadShared.
  function automatic void perf_retry_cmd(int c, line_addr_t addr, qos_t qos);
    int roll;
    roll = $urandom_range(99, 0);
    if (roll >= 80 && roll < 90) begin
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
    if (roll < 30) u_cluster.push_cmd(c, cmd(CMD_READ_SHARED, addr, qos));
    else if (roll < 45) begin
      u_cluster.push_cmd(c, cmd(CMD_READ_UNIQUE, addr, qos));
      u_cluster.push_cmd(c, cmd(CMD_STORE, addr, qos));
      perf_dirty[c].push_back(addr);
    end
    else if (roll < 55) u_cluster.run_cmd(c, perf_request(REQ_READ_ONCE, addr, qos));
    else if (roll < 70) u_cluster.push_cmd(c, cmd(CMD_WRITE_UNIQUE_FULL, addr, qos));
    else if (roll < 80) u_cluster.run_cmd(c, perf_request(REQ_WRITE_UNIQUE_PTL, addr, qos));
    else if (roll < 95) u_cluster.run_cmd(c, perf_request(REQ_CLEAN_SHARED, addr, qos));
    else if (perf_atomics) u_cluster.run_cmd(c, perf_atomic(addr, qos));
    else u_cluster.push_cmd(c, cmd(CMD_READ_SHARED, addr, qos));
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
        if (!u_cluster.line_busy(c, PERF_CONVOY_LINE)) perf_convoy_cmd(c, qos);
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

  // Each test names its rows with PLAN before it starts, so that a run that
  // stops early is reported as failed row by row. PERF rows carry the
  // figures and are read only from a run that printed PASS.
  string perf_workload = "";
  string perf_condition = "";

  function automatic void perf_plan(string figure, string target);
    $display("PLAN %s|%s", figure, target);
  endfunction

  function automatic void perf_row(string figure, string target, string measured, logic miss);
    $display("PERF %s|%s|%s%s|%s", figure, target, measured, perf_condition,
             miss ? "MISS" : "met");
  endfunction

  // A target row whose case never arose, so nothing was measured
  function automatic void perf_absent(string figure, string target, string what);
    $display("PERF %s|%s|%s%s|%s", figure, target, what, perf_condition, "not shown");
  endfunction

  function automatic void perf_info(string figure, string measured);
    $display("PERF %s|%s|%s%s|%s", figure, "not a target", measured, perf_condition, "-");
  endfunction

  // +NO_DWT clears DWT_EN, so immediate writes go through the slice
  localparam logic [11:0] PERF_CTRL_ADDR = 12'h010;
  localparam logic [31:0] PERF_CTRL_NO_DWT = 32'h3;

  // ALLOC with READ_ONCE and WRITE set beside the reset classes, so that
  // every miss of the mix allocates and evicts
  localparam logic [11:0] PERF_ALLOC_ADDR = 12'h014;
  localparam logic [31:0] PERF_ALLOC_MIX = 32'h3E;

  task automatic perf_setup(string workload);
    perf_workload = workload;
    perf_atomics  = !$test$plusargs("PERF_NO_ATOMICS");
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
    perf_read_lines      = 0;
    perf_write_lines     = 0;
    perf_dwt_lines       = 0;
    perf_port_lines      = 0;
    perf_mem_read_lines  = 0;
    perf_mem_write_lines = 0;
    perf_copy_backs      = 0;
    probe_clear();
    perf_grant_clear();
    perf_counting = 1'b1;
    repeat (PERF_WINDOW) @(posedge clk);
    perf_counting = 1'b0;
    perf_driving  = 1'b0;
    perf_lines    = perf_read_lines + perf_write_lines;
    per_cycle     = real'(perf_lines) / real'(PERF_WINDOW);
    $display("%s: window of %0d cycles: %0d read and %0d write lines at the requesters (%0d by DWT), %0d at the slice ports, %0d read from and %0d written to memory",
             test_name, PERF_WINDOW, perf_read_lines, perf_write_lines, perf_dwt_lines,
             perf_port_lines, perf_mem_read_lines, perf_mem_write_lines);
    probe_report(perf_workload);
    wait_quiet(200000);
  endtask

  function automatic string perf_rate(longint count);
    return $sformatf("%.3f lines/cycle", real'(count) / real'(PERF_WINDOW));
  endfunction

  function automatic string perf_held_figure(string workload, int cls);
    return $sformatf("Grants awaiting re-send, class %0d, %s", cls, workload);
  endfunction

  function automatic string perf_resend_figure(string workload, int cls);
    return $sformatf("Grant to re-send, class %0d, %s", cls, workload);
  endfunction

  function automatic string perf_mean(longint sum, longint count);
    return $sformatf("%.1f", real'(sum) / real'(count));
  endfunction

  // Rows every workload prints beside its own, with the grant rows of each
  // class that the workload draws
  function automatic void perf_plan_common(string workload, int classes = 1);
    perf_plan($sformatf("Lines at the requesters, %s", workload), "not a target");
    perf_plan($sformatf("Lines at the slice ports, %s", workload), "not a target");
    perf_plan($sformatf("Mean tracker occupancy, %s", workload), "not a target");
    for (int cls = 0; cls < classes; cls++) begin
      perf_plan(perf_held_figure(workload, cls), "not a target");
      perf_plan(perf_resend_figure(workload, cls), "not a target");
    end
  endfunction

  function automatic void perf_report_common(string workload, int classes = 1);
    perf_info($sformatf("Lines at the requesters, %s", workload), perf_rate(perf_lines));
    perf_info($sformatf("Lines at the slice ports, %s", workload), perf_rate(perf_port_lines));
    perf_info($sformatf("Mean tracker occupancy, %s", workload),
              $sformatf("%.1f of %0d", real'(probe_trackers) / real'(PERF_WINDOW), NUM_TRACKERS));
    for (int cls = 0; cls < classes; cls++) begin
      perf_info(perf_held_figure(workload, cls),
                $sformatf("mean %.1f, most %0d (%0d grants)",
                          real'(perf_grant_held_sum[cls]) / real'(PERF_WINDOW),
                          perf_grant_held_max[cls], perf_grant_sent[cls]));
      if (perf_grant_resends[cls] == 0)
        perf_info(perf_resend_figure(workload, cls), "no re-send in the window");
      else
        perf_info(perf_resend_figure(workload, cls),
                  $sformatf("%s cycles (%s, %s, %s), %s new ahead",
                            perf_mean(perf_grant_wait_sum[cls], perf_grant_resends[cls]),
                            perf_mean(perf_grant_rsp_sum[cls], perf_grant_resends[cls]),
                            perf_mean(perf_grant_cl_sum[cls], perf_grant_resends[cls]),
                            perf_mean(perf_grant_mesh_sum[cls], perf_grant_resends[cls]),
                            perf_mean(perf_grant_new_sum[cls], perf_grant_resends[cls])));
    end
  endfunction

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

  // SLC fill: one allocating WriteUniqueFull per line, in line order, so
  // every way of every set ends up dirty
  task automatic perf_fill_slc(line_addr_t base, int lines);
    int next;
    next = 0;
    while (next < lines) begin
      for (int c = 0; c < num_clusters && next < lines; c++) begin
        if (u_cluster.cmd_q[c].size() == 0 && u_cluster.active_txns[c] < int'(PERF_MAX_OUT)) begin
          u_cluster.push_cmd(c, cmd(CMD_WRITE_UNIQUE_FULL, base + line_addr_t'(next)));
          next++;
        end
      end
      @(posedge clk);
    end
    wait_quiet(100000);
  endtask

  function automatic string perf_wait_figure(string workload, int cls);
    return $sformatf("Longest wait from first retry, %s, class %0d", workload, cls);
  endfunction

  function automatic int perf_wait_target(int cls);
    return (cls == 3) ? PERF_WAIT_TARGET_TOP : PERF_WAIT_TARGET;
  endfunction

  // Retries are counted per class as they are re-sent, so a class that was
  // never retried reports that instead of a wait of zero.
  longint perf_resent [NUM_QOS_CLASSES];

  initial for (int k = 0; k < NUM_QOS_CLASSES; k++) perf_resent[k] = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      req_flit_t r;
      r = req_flit_t'(rx_req_flit);
      if (rx_req_flitv && is_cluster(r.src_id) && !r.allow_retry) perf_resent[r.qos[3:2]]++;
    end
  end

  function automatic void perf_plan_waits(string workload);
    for (int cls = 0; cls < int'(NUM_QOS_CLASSES); cls++)
    perf_plan(perf_wait_figure(workload, cls),
              $sformatf("at most %0d cycles", perf_wait_target(cls)));
    perf_plan($sformatf("RetryAcks, %s", workload), "not a target");
  endfunction

  task automatic perf_report_waits(string workload);
    if (model_retries_open() != 0)
      case_fail($sformatf("%0d retried requests never re-sent", model_retries_open()));
    for (int cls = 0; cls < int'(NUM_QOS_CLASSES); cls++) begin
      if (perf_resent[cls] == 0)
        perf_absent(perf_wait_figure(workload, cls), $sformatf("at most %0d cycles",
                                                               perf_wait_target(cls)),
                    "no retry of this class");
      else
        perf_row(perf_wait_figure(workload, cls), $sformatf("at most %0d cycles",
                                                            perf_wait_target(cls)),
                 $sformatf("%0d cycles (%0d retried)", model_retry_worst[cls], perf_resent[cls]),
                 model_retry_worst[cls] > perf_wait_target(cls));
    end
    perf_info($sformatf("RetryAcks, %s", workload), $sformatf("%0d", model_retry_count));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // 50/50 ReadOnce and WriteUniqueFull on the SLC-resident hot set
  task automatic test_perf_mix();
    real   per_cycle;
    string figure;
    figure = "50/50 read/write mix, SLC-resident hot set";
    perf_plan(figure, "at least 0.85 lines/cycle");
    perf_plan_common("50/50 mix");
    perf_setup("50/50 mix");
    perf_warm_hot();
    perf_mix     = PERF_MIX;
    perf_base    = PERF_HOT_BASE;
    perf_span    = PERF_HOT_LINES;
    perf_classes = 0;
    perf_measure(per_cycle);
    perf_row(figure, "at least 0.85 lines/cycle", $sformatf("%.3f lines/cycle", per_cycle),
             per_cycle < PERF_MIX_TARGET);
    perf_report_common("50/50 mix");
    finish();
  endtask

  // The same mix over 2^24 lines
  task automatic test_perf_mem_bound();
    real   per_cycle;
    string figure;
    figure = "50/50 mix, memory-bound (Little bound 0.71)";
    perf_plan(figure, "not a target");
    perf_plan_common("memory-bound");
    perf_setup("memory-bound");
    perf_mix     = PERF_MIX;
    perf_base    = '0;
    perf_span    = PERF_WIDE_LINES;
    perf_classes = 0;
    perf_measure(per_cycle);
    perf_info(figure, $sformatf("%.3f lines/cycle", per_cycle));
    perf_report_common("memory-bound");
    finish();
  endtask

  // The same mix over twice the SLC, so that misses and dirty victims reach
  // the subordinates. The lower half of the set fills the SLC dirty first.
  task automatic test_perf_mix_spill();
    real   per_cycle;
    string figure;
    int    slc_lines;
    figure    = "50/50 read/write mix, twice the SLC";
    slc_lines = int'(SLC_SETS) * int'(SLC_WAYS);
    perf_plan(figure, "at least 0.85 lines/cycle");
    perf_plan_common("spill mix");
    perf_setup("spill mix");
    u_apb.write(PERF_ALLOC_ADDR, PERF_ALLOC_MIX);
    perf_fill_slc(PERF_SPILL_BASE, slc_lines);
    perf_mix     = PERF_MIX;
    perf_base    = PERF_SPILL_BASE;
    perf_span    = 2 * slc_lines;
    perf_classes = 0;
    perf_measure(per_cycle);
    perf_row(figure, "at least 0.85 lines/cycle", $sformatf("%.3f lines/cycle", per_cycle),
             per_cycle < PERF_MIX_TARGET);
    perf_report_common("spill mix");
    finish();
  endtask

  task automatic test_perf_retry(perf_mix_e mix, logic hot, string workload,
                                 logic top_always = 1'b0);
    real per_cycle;
    perf_plan_waits(workload);
    perf_plan_common(workload, NUM_QOS_CLASSES);
    perf_setup(workload);
    if (hot && $test$plusargs("HOT_WARM")) perf_warm_hot();
    perf_mix        = mix;
    perf_base       = hot ? PERF_HOT_BASE : '0;
    perf_span       = hot ? PERF_HOT_LINES : PERF_WIDE_LINES;
    perf_classes    = 1;
    perf_top_always = top_always;
    perf_measure(per_cycle);
    if (top_always && perf_resent[3] == 0) case_fail("no class-3 request was retried");
    perf_report_waits(workload);
    perf_report_common(workload, NUM_QOS_CLASSES);
    finish();
  endtask

  // 24 clusters saturate memory while 8 read SLC-resident lines
  task automatic test_perf_mem_hit();
    real   per_cycle;
    real   mean;
    string figure;
    figure = "SLC hit under memory-bound load, longest";
    perf_plan(figure, $sformatf("at most %0d cycles", PERF_HOLD_BOUND));
    perf_plan("SLC hit under memory-bound load, mean", "not a target");
    perf_plan("SLC hit after a retry, longest", "not a target");
    perf_plan_common("memory and hits");
    perf_setup("memory and hits");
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
    perf_row(figure, $sformatf("at most %0d cycles", PERF_HOLD_BOUND),
             $sformatf("%0d cycles", perf_hit_worst), perf_hit_worst > PERF_HOLD_BOUND);
    perf_info("SLC hit under memory-bound load, mean",
              $sformatf("%.1f cycles (%0d hits)", mean, perf_hit_count));
    if (perf_hit_retried == 0) perf_info("SLC hit after a retry, longest", "no hit was retried");
    else
      perf_info("SLC hit after a retry, longest",
                $sformatf("%0d cycles (%0d hits)", perf_hit_worst_retried, perf_hit_retried));
    perf_report_common("memory and hits");
    finish();
  endtask

  // Copy-backs that evict dirty SLC lines
  task automatic test_perf_copy_back();
    real   per_cycle;
    string figure;
    figure = "Copy-back data flits evicting dirty SLC lines";
    perf_plan(figure, "not a target");
    perf_plan_common("copy-back");
    perf_setup("copy-back");
    perf_mix     = PERF_COPY_BACK_MIX;
    perf_base    = PERF_HOT_BASE;
    perf_span    = 4 * int'(SLC_SETS) * int'(SLC_WAYS);
    perf_classes = 0;
    perf_measure(per_cycle);
    if (perf_copy_backs == 0) case_fail("no copy-back was counted");
    perf_info(figure, $sformatf("%.3f per cycle", real'(perf_copy_backs) / real'(PERF_WINDOW)));
    perf_report_common("copy-back");
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Grant runs ahead of a class-3 re-send
  // ---------------------------------------------------------------------------

  // Interface section 7.3 counts a re-send's wait as 12 + 2G cycles behind a
  // run of G PCrdGrants, so the 200-cycle class-3 bound holds only for G up
  // to 14. Acceptance is taken at the ports: rx_req drains in order and
  // returns one credit per freed slot, so after the first LINK_RX_DEPTH
  // credits the n-th credit marks the n-th request flit leaving the buffer.
  localparam int     RUN_GAP      = 2;
  localparam int     RUN_TOP_MAX  = 14;
  localparam longint RUN_CYCLES   = 8000;

  typedef struct {
    longint    at;
    req_flit_t flit;
    longint    grants_before;
  } run_arrival_t;

  bit           run_on = 1'b0;
  run_arrival_t run_queue    [$];
  longint       run_credits;
  longint       run_grants;
  longint       run_last_grant;
  int           run_length;
  int           run_longest;
  longint       run_retry_at [NUM_CLUSTERS] [256];
  longint       run_worst    [NUM_QOS_CLASSES];
  longint       run_resent   [NUM_QOS_CLASSES];
  int           run_met_top;
  longint       run_met_top_wait;
  int           run_top_behind_long;
  int           run_order_errors;
  longint       run_worst_retry_at [NUM_QOS_CLASSES];
  int           run_top_over;

  always @(posedge clk) begin
    if (rst_n && run_on) begin
      req_flit_t r;
      rsp_flit_t a;
      r = req_flit_t'(rx_req_flit);
      a = rsp_flit_t'(tx_rsp_flit);

      // Grant runs: grants at most RUN_GAP cycles apart
      if (tx_rsp_flitv && a.opcode == RSP_PCRD_GRANT) begin
        run_length     = (run_last_grant >= 0 && cycle - run_last_grant <= RUN_GAP) ? run_length + 1 : 1;
        run_last_grant = cycle;
        run_grants++;
        if (run_length > run_longest) run_longest = run_length;
      end
      if (tx_rsp_flitv && a.opcode == RSP_RETRY_ACK && is_cluster(a.tgt_id) &&
          run_retry_at[a.tgt_id][a.txn_id] < 0)
        run_retry_at[a.tgt_id][a.txn_id] = cycle;

      if (rx_req_flitv) run_queue.push_back('{cycle, r, run_grants});

      // A request flit leaves the receive buffer
      if (rx_req_lcrdv) begin
        run_credits++;
        if (run_credits > longint'(LINK_RX_DEPTH)) begin
          run_arrival_t left;
          if (run_queue.size() == 0) begin
            run_order_errors++;
          end else begin
            left = run_queue.pop_front();
            if (left.at >= cycle) run_order_errors++;
            if (is_cluster(left.flit.src_id) && !left.flit.allow_retry) begin
              longint waited;
              int     cls;
              int     met;
              if (run_retry_at[left.flit.src_id][left.flit.txn_id] < 0) run_order_errors++;
              cls    = int'(left.flit.qos[3:2]);
              met    = int'(run_grants - left.grants_before);
              waited = cycle - run_retry_at[left.flit.src_id][left.flit.txn_id];
              run_resent[cls]++;
              if (waited > run_worst[cls]) begin
                run_worst[cls]          = waited;
                run_worst_retry_at[cls] = run_retry_at[left.flit.src_id][left.flit.txn_id];
              end
              if (cls == 3) begin
                if (waited > PERF_WAIT_TARGET_TOP) run_top_over++;
                if (met > run_met_top) begin
                  run_met_top      = met;
                  run_met_top_wait = waited;
                end
                if (met > RUN_TOP_MAX) run_top_behind_long++;
              end
              run_retry_at[left.flit.src_id][left.flit.txn_id] = -1;
            end
          end
        end
      end
    end
  end

  // Counters clear and the monitor starts before the first credit, because
  // the credits of the first sweep are counted from reset.
  task automatic run_start();
    run_credits         = 0;
    run_grants          = 0;
    run_last_grant      = -1;
    run_length          = 0;
    run_longest         = 0;
    run_met_top         = 0;
    run_met_top_wait    = -1;
    run_top_behind_long = 0;
    run_top_over        = 0;
    run_order_errors    = 0;
    run_queue.delete();
    for (int c = 0; c < num_clusters; c++)
    for (int t = 0; t < txn_ids; t++) run_retry_at[c][t] = -1;
    for (int k = 0; k < NUM_QOS_CLASSES; k++) begin
      run_worst[k]          = 0;
      run_worst_retry_at[k] = -1;
      run_resent[k]         = 0;
    end
    run_on = 1'b1;
    wait_first_credit();
  endtask

  // Wide-set retry mix for the given number of cycles, then drain
  task automatic run_drive(logic top_always, longint cycles, output longint start);
    perf_atomics    = 1'b1;
    perf_mix        = PERF_RETRY_MIX;
    perf_base       = '0;
    perf_span       = PERF_WIDE_LINES;
    perf_classes    = 1;
    perf_top_always = top_always;
    perf_driving    = 1'b1;
    start           = cycle;
    repeat (cycles) @(posedge clk);
    perf_driving = 1'b0;
    wait_quiet(200000);
    repeat (100) @(posedge clk);
    run_on = 1'b0;
  endtask

  // Checks every run test makes: credit order, drain, class-3 retries seen
  // and the 1,500-cycle bound of classes 0 to 2. A workload that need not
  // retry class 3 clears need_top.
  task automatic run_check(longint start, logic need_top = 1'b1);
    $display("%s: %0d grants, longest run %0d grants at most %0d cycles apart, %0d class-3 re-sends behind more than %0d grants, most grants met by a class-3 re-send %0d (waited %0d cycles)",
             test_name, run_grants, run_longest, RUN_GAP, run_top_behind_long, RUN_TOP_MAX,
             run_met_top, run_met_top_wait);
    $display("%s: longest wait from first RetryAck to acceptance per class %0d %0d %0d %0d cycles, re-sends %0d %0d %0d %0d",
             test_name, run_worst[0], run_worst[1], run_worst[2], run_worst[3], run_resent[0],
             run_resent[1], run_resent[2], run_resent[3]);
    if (run_resent[3] > 0)
      $display("%s: longest class-3 wait from a RetryAck %0d cycles after the start, %0d class-3 waits over %0d cycles",
               test_name, run_worst_retry_at[3] - start, run_top_over, PERF_WAIT_TARGET_TOP);
    if (run_order_errors != 0)
      case_fail($sformatf("%0d rx_req credits matched no request flit", run_order_errors));
    if (run_queue.size() > int'(LINK_RX_DEPTH))
      case_fail($sformatf("%0d request flits never left the receive buffer", run_queue.size()));
    if (need_top && run_resent[3] == 0) case_fail("no class-3 request was retried");
    for (int k = 0; k < 3; k++)
    if (run_worst[k] > PERF_WAIT_TARGET)
      case_fail($sformatf("class %0d waited %0d cycles, bound %0d", k, run_worst[k], PERF_WAIT_TARGET));
  endtask

  // Every cluster keeps eight requests of the wide-set retry mix open, two of
  // them class 3, with the subordinate latency of the measurement conditions.
  task automatic test_c3_grant_run();
    longint start;
    if (!u_sub.write_latency) case_fail("needs +SUB_WRITE_LATENCY, as in the measurement conditions");
    run_start();
    run_drive(1'b1, RUN_CYCLES, start);
    run_check(start);
    if (run_worst[3] > PERF_WAIT_TARGET_TOP)
      case_fail($sformatf("class 3 waited %0d cycles, bound %0d", run_worst[3], PERF_WAIT_TARGET_TOP));
    if (run_top_behind_long == 0)
      finish_short("grant_run_not_built", $sformatf(
                   "no class-3 re-send met a run of more than %0d grants (most %0d, longest run %0d)",
                   RUN_TOP_MAX, run_met_top, run_longest));
    finish();
  endtask

  // The wide-set retry mix from idle. Every cluster keeps two class-3
  // requests open, twice what the class-3 reservation holds, so that
  // class-3 requests are retried whatever the seed.
  localparam longint MIX_START_CYCLES = 3000;

  task automatic test_c3_mix_start();
    longint start;
    if (!u_sub.write_latency) case_fail("needs +SUB_WRITE_LATENCY, as in the measurement conditions");
    run_start();
    run_drive(1'b1, MIX_START_CYCLES, start);
    run_check(start);
    if (run_worst[3] > PERF_WAIT_TARGET_TOP)
      finish_short("class3_wait", $sformatf(
                   "class 3 waited %0d cycles from a RetryAck %0d cycles after the start, %0d of %0d waits over %0d",
                   run_worst[3], run_worst_retry_at[3] - start, run_top_over, run_resent[3],
                   PERF_WAIT_TARGET_TOP));
    finish();
  endtask

  initial begin select_test("perf_mix");          test_perf_mix();                                             end
  initial begin select_test("perf_mem_bound");    test_perf_mem_bound();                                       end
  initial begin select_test("perf_mix_spill");    test_perf_mix_spill();                                       end
  initial begin select_test("perf_retry_hot");    test_perf_retry(PERF_RETRY_MIX, 1'b1, "hot set");            end
  initial begin select_test("perf_retry_wide");   test_perf_retry(PERF_RETRY_MIX, 1'b0, "wide set");           end
  initial begin select_test("perf_retry_convoy"); test_perf_retry(PERF_CONVOY_MIX, 1'b0, "convoy");            end
  initial begin select_test("perf_retry_top");    test_perf_retry(PERF_RETRY_MIX, 1'b0, "class 3 held", 1'b1); end
  initial begin select_test("perf_mem_hit");      test_perf_mem_hit();                                         end
  initial begin select_test("perf_copy_back");    test_perf_copy_back();                                       end
  initial begin select_test("c3_grant_run");      test_c3_grant_run();                                         end
  initial begin select_test("c3_mix_start");      test_c3_mix_start();                                         end
