// =============================================================================
// tb_th_snoop.sv : th_snoop against cluster responders and a gather model
// =============================================================================

module tb_th_snoop #(
    parameter int unsigned NUM_TRACKERS = 32,
    parameter int unsigned COMMANDS     = 8000
);
  import th_pkg::*;

  localparam int unsigned MODEL_TRACKERS = 2 ** TRK_W;
  localparam int unsigned MAX_DELAY = 40;
  localparam int unsigned DONE_BOUND = NUM_TRACKERS + 3;
  localparam int unsigned BURST_COMMANDS = 8;
  localparam int unsigned WATCHDOG_CYCLES = 200 * COMMANDS + 40000;
  localparam node_id_t HOME_NID = 7'd41;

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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_snoop: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic      cmd_valid;
  snp_cmd_t  cmd;
  logic      flitv;
  snp_flit_t flit;
  logic      lcrdv;
  logic      rsp_valid;
  rsp_flit_t rsp;
  logic      dat_valid;
  dat_evt_t  dat;
  node_id_t  dat_src;
  logic      done_valid;
  snp_done_t done;
  logic      cnt_snoop;

  th_snoop #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_home_nid    (HOME_NID),
      .i_cmd_valid   (cmd_valid),
      .i_cmd         (cmd),
      .o_tx_snp_flitv(flitv),
      .o_tx_snp_flit (flit),
      .i_tx_snp_lcrdv(lcrdv),
      .i_rsp_valid   (rsp_valid),
      .i_rsp         (rsp),
      .i_dat_valid   (dat_valid),
      .i_dat         (dat),
      .i_dat_src     (dat_src),
      .o_done_valid  (done_valid),
      .o_done        (done),
      .o_cnt_snoop   (cnt_snoop)
  );

  // ---------------------------------------------------------------------------
  // Tracker model
  // ---------------------------------------------------------------------------

  typedef enum int {
    KIND_RESP,
    KIND_RESP_FWDED,
    KIND_DATA,
    KIND_DATA_PTL,
    KIND_DATA_FWDED
  } answer_kind_e;

  typedef struct {
    trk_idx_t     trk;
    cluster_t     cluster;
    int           due;
    answer_kind_e kind;
    resp_state_e  resp;
    resp_err_e    resp_err;
  } answer_t;

  bit          busy                         [MODEL_TRACKERS];
  bit          finished                     [MODEL_TRACKERS];
  snp_cmd_t    command                      [MODEL_TRACKERS];
  presence_t   to_snoop                     [MODEL_TRACKERS];
  presence_t   to_answer                    [MODEL_TRACKERS];
  int          finish_cycle                 [MODEL_TRACKERS];
  snp_done_t   want_done                    [MODEL_TRACKERS];

  answer_t     answers                      [             $];

  // forwarding snoops in command order, with the posedge each was sampled
  trk_idx_t    fwd_order                    [             $];
  int          fwd_cycle                    [             $];
  int          fwd_deadline                 [MODEL_TRACKERS];

  // link receiver books: credits with the DUT, held flits, freed slots
  int unsigned credits_out;
  int unsigned buffered;
  int unsigned to_return;
  int unsigned drain_rate;
  int unsigned return_rate;

  // credit history for the latency check
  int unsigned lcrdv_total;
  int unsigned lcrdv_total_prev;
  int unsigned flit_total;

  // The partner gives one credit and the next only after the slice spent it.
  bit          single_credit = 0;
  int unsigned single_credit_flits = 0;

  // rising edges seen by the monitor
  int          edge_count = 0;

  // stimulus settings
  int unsigned command_rate;
  int unsigned forward_rate;
  int unsigned broadcast_rate;
  int unsigned commands_issued;
  int unsigned commands_limit;

  // coverage of the corners the checks rely on
  int unsigned flits_seen = 0;
  int unsigned dones_seen = 0;
  int unsigned fwd_checked = 0;
  int unsigned fwd_checked_in_broadcast = 0;
  int unsigned fwd_late_allowed = 0;
  int unsigned double_finishes = 0;
  int unsigned same_tracker_pairs = 0;
  int unsigned resets = 0;
  int          worst_done_wait = 0;

  task automatic model_reset();
    for (int t = 0; t < MODEL_TRACKERS; t++) begin
      busy[t]         = 0;
      finished[t]     = 0;
      to_snoop[t]     = '0;
      to_answer[t]    = '0;
      fwd_deadline[t] = -1;
    end
    answers.delete();
    fwd_order.delete();
    fwd_cycle.delete();
    credits_out      = 0;
    buffered         = 0;
    to_return        = LINK_TX_CREDITS;
    lcrdv_total      = 0;
    lcrdv_total_prev = 0;
    flit_total       = 0;
  endtask

  function automatic bit broadcast_in_progress();
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (busy[t] && !command[t].forward && $countones(to_snoop[t]) >= 16) return 1;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor at the rising edge, before the DUT updates
  // ---------------------------------------------------------------------------

  task automatic observe_command();
    trk_idx_t t;
    if (!cmd_valid) return;
    t = cmd.trk;
    if (busy[t]) $fatal(1, "tb_th_snoop: stimulus reused busy tracker %0d", t);
    busy[t]          = 1;
    finished[t]      = 0;
    command[t]       = cmd;
    to_snoop[t]      = cmd.targets;
    to_answer[t]     = '0;
    want_done[t]     = '0;
    want_done[t].trk = t;
    if (cmd.forward) begin
      fwd_order.push_back(t);
      fwd_cycle.push_back(edge_count);
    end
  endtask

  task automatic observe_flit();
    resp_state_e partial_states[4] = '{RESP_I, RESP_UC, RESP_I_PD, RESP_UC_PD};
    trk_idx_t    t;
    answer_t     answer;
    int          kind_pick;
    if (cnt_snoop !== flitv)
      $fatal(1, "tb_th_snoop: o_cnt_snoop %b with flitv %b", cnt_snoop, flitv);
    if (!flitv) return;

    flits_seen++;
    flit_total++;
    if (credits_out == 0) $fatal(1, "tb_th_snoop: snoop sent without a credit");
    credits_out--;
    buffered++;

    t = trk_idx_t'(flit.txn_id);
    if (flit.txn_id >= TXN_W'(NUM_TRACKERS) || !busy[t])
      $fatal(1, "tb_th_snoop: snoop for idle tracker %0d", flit.txn_id);
    if (flit.tgt_id >= node_id_t'(NUM_CLUSTERS) || !to_snoop[t][flit.tgt_id[CLUSTER_W-1:0]])
      $fatal(
          1,
          "tb_th_snoop: tracker %0d snooped node %0d, still to snoop %h",
          t,
          flit.tgt_id,
          to_snoop[t]
      );
    if (flit.src_id != HOME_NID || flit.opcode != command[t].opcode || flit.addr != command[t].addr
        || flit.ret_to_src != command[t].ret_to_src
        || flit.do_not_goto_sd != command[t].do_not_goto_sd || flit.qos != command[t].qos)
      $fatal(1, "tb_th_snoop: tracker %0d snoop fields %h, command %h", t, flit, command[t]);
    if (flit.fwd_nid != command[t].fwd_nid || flit.fwd_txn_id != command[t].fwd_txn_id)
      $fatal(1, "tb_th_snoop: tracker %0d FwdNID and FwdTxnID %h", t, flit);
    if (command[t].forward) begin
      if (fwd_order.size() == 0 || fwd_order[0] != t)
        $fatal(1, "tb_th_snoop: forwarding snoop for tracker %0d out of order", t);
      void'(fwd_order.pop_front());
      void'(fwd_cycle.pop_front());
      fwd_deadline[t] = -1;
    end else begin
      // Priority: every forwarding command sampled two or more edges ago
      // must already be on the link.
      if (fwd_cycle.size() > 0 && fwd_cycle[0] + 2 <= edge_count)
        $fatal(
            1,
            "tb_th_snoop: multicast snoop sent ahead of tracker %0d forwarding snoop",
            fwd_order[0]
        );
      if (single_credit) single_credit_flits++;
    end

    to_snoop[t][flit.tgt_id[CLUSTER_W-1:0]] = 1'b0;
    to_answer[t][flit.tgt_id[CLUSTER_W-1:0]] = 1'b1;

    // the cluster answers once, after a random delay
    answer.trk = t;
    answer.cluster = flit.tgt_id[CLUSTER_W-1:0];
    answer.due = edge_count + int'($urandom_range(MAX_DELAY, 1));
    answer.resp_err = ($urandom_range(19) == 0) ? resp_err_e'($urandom_range(3, 1)) : RESP_ERR_OK;
    kind_pick = $urandom_range(9);
    if (command[t].forward) begin
      answer.kind = (kind_pick < 5) ? KIND_RESP_FWDED : (kind_pick < 7) ? KIND_DATA_FWDED :
          (kind_pick < 9) ? KIND_RESP : KIND_DATA;
    end else begin
      answer.kind = (kind_pick < 6) ? KIND_RESP : (kind_pick < 8) ? KIND_DATA : KIND_DATA_PTL;
    end
    case (answer.kind)
      KIND_RESP, KIND_RESP_FWDED: answer.resp = resp_state_e'($urandom_range(3));
      // partial data counts as dirty whatever its Resp, so clean forms are sent too
      KIND_DATA_PTL: answer.resp = partial_states[$urandom_range(3)];
      default: answer.resp = resp_state_e'($urandom_range(7));
    endcase
    answers.push_back(answer);
  endtask

  // A forwarding snoop sampled on the previous edge must be on the link by the
  // next one whenever a credit was held for it and no older one was waiting.
  task automatic check_forward_latency();
    for (int i = 0; i < fwd_cycle.size(); i++) begin
      if (fwd_cycle[i] + 1 != edge_count) continue;
      if (i == 0 && lcrdv_total_prev > flit_total) begin
        fwd_deadline[fwd_order[i]] = edge_count + 1;
        fwd_checked++;
        if (broadcast_in_progress()) fwd_checked_in_broadcast++;
      end else begin
        fwd_late_allowed++;
      end
    end
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (fwd_deadline[t] >= 0 && edge_count >= fwd_deadline[t])
        $fatal(1, "tb_th_snoop: forwarding snoop for tracker %0d missed its cycle", t);
    end
  endtask

  task automatic observe_done();
    trk_idx_t t;
    if (!done_valid) return;
    t = done.trk;
    if (!busy[t] || !finished[t])
      $fatal(1, "tb_th_snoop: done for tracker %0d with responses outstanding", t);
    if (done != want_done[t])
      $fatal(1, "tb_th_snoop: tracker %0d done %h, model %h", t, done, want_done[t]);
    if (edge_count - finish_cycle[t] > worst_done_wait)
      worst_done_wait = edge_count - finish_cycle[t];
    busy[t]     = 0;
    finished[t] = 0;
    dones_seen++;
  endtask

  initial
    forever begin
      @(posedge clk);
      edge_count++;
      if (!rst_n) continue;
      observe_done();
      observe_flit();
      check_forward_latency();
      observe_command();
      if (lcrdv) begin
        credits_out++;
        lcrdv_total++;
      end
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        if (finished[t] && edge_count - finish_cycle[t] > int'(DONE_BOUND))
          $fatal(1, "tb_th_snoop: tracker %0d done not reported after %0d cycles", t, DONE_BOUND);
      end
      lcrdv_total_prev = lcrdv_total;
    end

  // ---------------------------------------------------------------------------
  // Stimulus at the falling edge
  // ---------------------------------------------------------------------------

  function automatic snp_cmd_t random_command(trk_idx_t t);
    snp_cmd_t value;
    snp_opcode_e multicast_ops[11] = '{
        SNP_SHARED,
        SNP_CLEAN,
        SNP_ONCE,
        SNP_NOT_SHARED_DIRTY,
        SNP_UNIQUE,
        SNP_PREFER_UNIQUE,
        SNP_CLEAN_SHARED,
        SNP_CLEAN_INVALID,
        SNP_MAKE_INVALID,
        SNP_STASH_UNIQUE,
        SNP_STASH_SHARED
    };
    snp_opcode_e forward_ops[6] = '{
        SNP_SHARED_FWD,
        SNP_CLEAN_FWD,
        SNP_ONCE_FWD,
        SNP_NOT_SHARED_DIRTY_FWD,
        SNP_UNIQUE_FWD,
        SNP_PREFER_UNIQUE_FWD
    };
    value                = '0;
    value.trk            = t;
    value.addr           = {$urandom(), 10'($urandom())};
    value.qos            = qos_t'($urandom_range(15));
    value.ret_to_src     = 1'($urandom_range(1));
    value.do_not_goto_sd = 1'($urandom_range(1));
    value.forward        = ($urandom_range(99) < forward_rate);
    value.fwd_nid        = node_id_t'($urandom_range(NUM_CLUSTERS));
    value.fwd_txn_id     = txn_id_t'($urandom_range(255));
    if (value.forward) begin
      value.opcode  = forward_ops[$urandom_range(5)];
      value.targets = presence_t'(1) << $urandom_range(NUM_CLUSTERS - 1);
    end else begin
      value.opcode = multicast_ops[$urandom_range(10)];
      if ($urandom_range(99) < broadcast_rate) value.targets = '1;
      else if ($urandom_range(2) == 0) value.targets = presence_t'(1) << $urandom_range(31);
      else value.targets = $urandom();
      if (value.targets == '0) value.targets = presence_t'(1);
    end
    return value;
  endfunction

  task automatic drive_command();
    trk_idx_t free_list[$];
    cmd_valid = 1'b0;
    cmd       = random_command('0);
    if (!rst_n || commands_issued >= commands_limit || $urandom_range(99) >= command_rate) return;
    for (int t = 0; t < NUM_TRACKERS; t++) if (!busy[t]) free_list.push_back(trk_idx_t'(t));
    if (free_list.size() == 0) return;
    cmd_valid = 1'b1;
    cmd       = random_command(free_list[$urandom_range(free_list.size()-1)]);
    commands_issued++;
  endtask

  // Take one due answer of the given port, oldest first
  function automatic int pick_answer(bit data_port);
    for (int i = 0; i < answers.size(); i++) begin
      bit is_data;
      is_data = answers[i].kind inside {KIND_DATA, KIND_DATA_PTL, KIND_DATA_FWDED};
      if (is_data == data_port && answers[i].due <= edge_count) return i;
    end
    return -1;
  endfunction

  // The model takes the answer as it is driven
  task automatic gather(answer_t answer);
    trk_idx_t t;
    t = answer.trk;
    if (!to_answer[t][answer.cluster]) $fatal(1, "tb_th_snoop: responder answered twice");
    to_answer[t][answer.cluster] = 1'b0;
    if (answer.kind inside {KIND_RESP_FWDED, KIND_DATA_FWDED}) want_done[t].forwarded = 1'b1;
    if (answer.kind inside {KIND_DATA, KIND_DATA_PTL, KIND_DATA_FWDED})
      want_done[t].data_received = 1'b1;
    if (answer.kind == KIND_DATA_PTL) begin
      want_done[t].partial_dirty  = 1'b1;
      want_done[t].dirty_received = 1'b1;
    end
    if (answer.kind inside {KIND_DATA, KIND_DATA_FWDED} && answer.resp[2])
      want_done[t].dirty_received = 1'b1;
    if (answer.resp[1:0] != 2'b00) want_done[t].kept_copy[answer.cluster] = 1'b1;
    if (answer.resp_err != RESP_ERR_OK) want_done[t].any_error = 1'b1;
  endtask

  task automatic drive_answers();
    int rsp_pick;
    int dat_pick;
    answer_t rsp_answer;
    answer_t dat_answer;
    int finished_now;

    rsp_valid = 1'b0;
    dat_valid = 1'b0;
    rsp       = '0;
    dat       = '0;
    dat_src   = '0;
    if (!rst_n) return;

    rsp_pick = pick_answer(0);
    dat_pick = pick_answer(1);
    // one cluster never answers one tracker on both ports in one cycle
    if (rsp_pick >= 0 && dat_pick >= 0 && answers[rsp_pick].trk == answers[dat_pick].trk &&
        answers[rsp_pick].cluster == answers[dat_pick].cluster)
      dat_pick = -1;

    finished_now = 0;
    if (rsp_pick >= 0) begin
      rsp_answer   = answers[rsp_pick];
      rsp_valid    = 1'b1;
      rsp.tgt_id   = HOME_NID;
      rsp.src_id   = node_id_t'(rsp_answer.cluster);
      rsp.txn_id   = txn_id_t'(rsp_answer.trk);
      rsp.opcode   = (rsp_answer.kind == KIND_RESP_FWDED) ? RSP_SNP_RESP_FWDED : RSP_SNP_RESP;
      rsp.resp_err = rsp_answer.resp_err;
      rsp.resp     = rsp_answer.resp;
      rsp.qos      = qos_t'($urandom_range(15));
      gather(rsp_answer);
    end
    if (dat_pick >= 0) begin
      dat_answer = answers[dat_pick];
      dat_valid = 1'b1;
      dat_src = node_id_t'(dat_answer.cluster);
      dat.trk = dat_answer.trk;
      dat.opcode   = (dat_answer.kind == KIND_DATA_PTL) ? DAT_SNP_RESP_DATA_PTL :
          (dat_answer.kind == KIND_DATA_FWDED) ? DAT_SNP_RESP_DATA_FWDED : DAT_SNP_RESP_DATA;
      dat.resp = dat_answer.resp;
      dat.resp_err = dat_answer.resp_err;
      dat.be_full = 1'($urandom_range(1));
      gather(dat_answer);
    end
    if (rsp_pick >= 0 && dat_pick >= 0 && rsp_answer.trk == dat_answer.trk) same_tracker_pairs++;

    // remove the taken entries, higher index first
    if (rsp_pick > dat_pick) begin
      answers.delete(rsp_pick);
      if (dat_pick >= 0) answers.delete(dat_pick);
    end else begin
      if (dat_pick >= 0) answers.delete(dat_pick);
      if (rsp_pick >= 0) answers.delete(rsp_pick);
    end

    // trackers whose last answer was just driven finish at the coming edge
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (busy[t] && !finished[t] && to_snoop[t] == '0 && to_answer[t] == '0 &&
          ((rsp_valid && rsp_answer.trk == trk_idx_t'(t)) ||
           (dat_valid && dat_answer.trk == trk_idx_t'(t)))) begin
        finished[t]     = 1;
        finish_cycle[t] = edge_count + 1;
        finished_now++;
      end
    end
    if (finished_now == 2) double_finishes++;
  endtask

  // credits_out counts a credit from the edge that samples its pulse
  bit lcrdv_pending = 0;

  task automatic drive_link();
    lcrdv = 1'b0;
    if (!rst_n) return;
    if (credits_out + buffered + to_return != LINK_TX_CREDITS)
      $fatal(
          1,
          "tb_th_snoop: link credit books off (%0d + %0d + %0d)",
          credits_out,
          buffered,
          to_return
      );
    if (buffered > 0 && $urandom_range(99) < drain_rate) begin
      buffered--;
      to_return++;
    end
    if (single_credit) begin
      if (to_return > 0 && credits_out == 0 && !lcrdv_pending) begin
        lcrdv = 1'b1;
        to_return--;
      end
    end else if (to_return > 0 && $urandom_range(99) < return_rate) begin
      lcrdv = 1'b1;
      to_return--;
    end
    lcrdv_pending = lcrdv;
  endtask

  task automatic run_cycles(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      @(negedge clk);
      drive_command();
      drive_answers();
      drive_link();
    end
  endtask

  task automatic set_mode(int unsigned commands, int unsigned forwards, int unsigned broadcasts,
                          int unsigned drain, int unsigned give_back);
    command_rate   = commands;
    forward_rate   = forwards;
    broadcast_rate = broadcasts;
    drain_rate     = drain;
    return_rate    = give_back;
  endtask

  task automatic issue_all(int unsigned bound);
    int unsigned waited;
    waited = 0;
    while (commands_issued < commands_limit) begin
      run_cycles(1);
      waited++;
      if (waited > bound)
        $fatal(
            1,
            "tb_th_snoop: %0d of %0d commands issued in %0d cycles",
            commands_issued,
            commands_limit,
            bound
        );
    end
  endtask

  function automatic bit all_idle();
    for (int t = 0; t < NUM_TRACKERS; t++) if (busy[t]) return 0;
    return 1;
  endfunction

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while (!all_idle()) begin
      run_cycles(1);
      waited++;
      if (waited > 20000) $fatal(1, "tb_th_snoop: trackers never finished");
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    run_cycles(3);
    model_reset();
    @(negedge clk);
    rst_n = 1'b1;
    drive_command();
    drive_answers();
    drive_link();
    resets++;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int          burst_start;
    int unsigned burst_flits;

    cmd_valid       = 1'b0;
    cmd             = '0;
    rsp_valid       = 1'b0;
    rsp             = '0;
    dat_valid       = 1'b0;
    dat             = '0;
    dat_src         = '0;
    lcrdv           = 1'b0;
    commands_issued = 0;
    commands_limit  = COMMANDS;
    set_mode(0, 0, 0, 100, 100);
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    resets++;

    // Burst: broadcasts fill the link at one flit per cycle. The first
    // command is sampled on the second edge from here, and its first flit is
    // seen three edges later.
    run_cycles(20);
    set_mode(100, 0, 100, 100, 100);
    commands_limit = BURST_COMMANDS;
    burst_start    = edge_count + 2;
    burst_flits    = flits_seen;
    while (flits_seen - burst_flits < BURST_COMMANDS * NUM_CLUSTERS) begin
      run_cycles(1);
      if (edge_count - burst_start > int'(2 * BURST_COMMANDS * NUM_CLUSTERS))
        $fatal(1, "tb_th_snoop: broadcast burst never finished");
    end
    if (edge_count - burst_start > int'(BURST_COMMANDS * NUM_CLUSTERS + 2))
      $fatal(
          1,
          "tb_th_snoop: %0d broadcast flits took %0d cycles from the first command",
          BURST_COMMANDS * NUM_CLUSTERS,
          edge_count - burst_start
      );
    set_mode(0, 0, 0, 100, 100);
    wait_idle();

    // Forwarding snoops into running broadcasts, credits plentiful
    commands_issued = 0;
    commands_limit  = COMMANDS / 4;
    set_mode(60, 30, 60, 100, 100);
    while (commands_issued < commands_limit) run_cycles(1);

    // Random mixes, including scarce credits and a reset in mid-traffic
    for (int phase = 0; phase < 12; phase++) begin
      commands_issued = 0;
      commands_limit  = COMMANDS / 16;
      set_mode($urandom_range(100, 10), $urandom_range(60, 5), $urandom_range(40), $urandom_range(
               100, 5), $urandom_range(100, 10));
      if (phase % 3 == 0) begin
        commands_limit = COMMANDS / 64;
        set_mode(90, 40, 30, $urandom_range(15, 5), $urandom_range(30, 5));
      end
      while (commands_issued < commands_limit) run_cycles(1);
      if (phase == 6) apply_reset();
    end

    // One credit at a time: every multicast snoop still leaves, and
    // forwarding snoops keep their place ahead of it.
    set_mode(0, 0, 0, 100, 100);
    wait_idle();
    apply_reset();
    single_credit   = 1;
    commands_issued = 0;
    commands_limit  = COMMANDS / 16;
    set_mode(20, 0, 30, 100, 100);
    issue_all(40 * COMMANDS);
    commands_issued = 0;
    set_mode(20, 30, 30, 100, 100);
    issue_all(40 * COMMANDS);
    set_mode(0, 0, 0, 100, 100);
    wait_idle();
    single_credit   = 0;

    // Few trackers at a time, so one tracker's answers meet on both ports
    commands_issued = 0;
    commands_limit  = COMMANDS / 32;
    set_mode(3, 0, 0, 100, 100);
    while (commands_issued < commands_limit) run_cycles(1);

    // Single-target snoops finishing together
    commands_issued = 0;
    commands_limit  = COMMANDS / 4;
    set_mode(100, 50, 0, 100, 100);
    while (commands_issued < commands_limit) run_cycles(1);

    set_mode(0, 0, 0, 100, 100);
    wait_idle();
    run_cycles(MAX_DELAY + 10);
    if (answers.size() != 0 || done_valid)
      $fatal(1, "tb_th_snoop: %0d answers left after every tracker finished", answers.size());

    if (fwd_checked < 200 || fwd_checked_in_broadcast < 50 || double_finishes < 20 ||
        same_tracker_pairs < 20 || resets < 3 || dones_seen < COMMANDS / 2 ||
        single_credit_flits < COMMANDS / 16)
      $fatal(
          1,
          "tb_th_snoop: corners missed (fwd %0d, fwd in broadcast %0d, %s",
          fwd_checked,
          fwd_checked_in_broadcast,
          $sformatf(
              "double finishes %0d, same-tracker pairs %0d, resets %0d, dones %0d)",
              double_finishes,
              same_tracker_pairs,
              resets,
              dones_seen
          )
      );

    $display("tb_th_snoop: %0d snoops, %0d done reports, %0d forwarding latency checks",
             flits_seen, dones_seen, fwd_checked);
    $display("tb_th_snoop: %0d forwarding checks during a broadcast, worst done wait %0d cycles",
             fwd_checked_in_broadcast, worst_done_wait);
    $display("PASS tb_th_snoop");
    $finish;
  end

endmodule
