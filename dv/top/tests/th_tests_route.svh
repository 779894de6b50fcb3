// =============================================================================
// th_tests_route.svh : link credits, refused nodes and lost copy-back lines
// =============================================================================

  localparam line_addr_t ROUTE_BASE = 42'h00A0_0000;

  // ---------------------------------------------------------------------------
  // snp_one_credit
  // ---------------------------------------------------------------------------

  // The tx_snp partner keeps one credit outstanding. Three lines are shared
  // by clusters 1 to 4, and each WriteUniqueFull or ReadUnique then needs a
  // snoop to two or three sharers.
  task automatic test_snp_one_credit();
    line_addr_t  lines[3];
    cmd_kind_e   kinds[6];
    longint      multicast_before;
    int          writes;

    feature_start();
    if (u_mesh_snp.tx_credit_limit != 1)
      $fatal(1, "%s: needs +TX_CREDITS_SNP=1, limit is %0d", test_name, u_mesh_snp.tx_credit_limit);
    foreach (lines[i]) lines[i] = ROUTE_BASE + line_addr_t'(i);
    kinds = '{CMD_READ_SHARED, CMD_READ_SHARED, CMD_READ_UNIQUE, CMD_WRITE_UNIQUE_FULL,
              CMD_WRITE_UNIQUE_FULL, CMD_STORE};
    multicast_before = snp_multi_count;

    // sharers, then a write from each of them in turn
    for (int w = 1; w <= 4; w++)
    foreach (lines[i]) begin
      for (int c = 1; c <= 4; c++) run(c, CMD_READ_SHARED, lines[i]);
      wait_quiet(20000);
      run(w, CMD_WRITE_UNIQUE_FULL, lines[i]);
      wait_quiet(20000);
    end

    // the four clusters at once, on all three lines
    writes = 0;
    for (int n = 0; n < 400; n++) begin
      int        c;
      cmd_kind_e kind;
      c    = 1 + (n % 4);
      kind = kinds[$urandom_range(5, 0)];
      if (kind == CMD_WRITE_UNIQUE_FULL) writes++;
      run(c, kind, lines[$urandom_range(2, 0)]);
    end
    wait_quiet(40000);

    $display("%s: %0d random WriteUniqueFull, %0d non-forwarding snoops, tx_snp credit peak %0d",
             test_name, writes, snp_multi_count - multicast_before, u_mesh_snp.tx_credits_max);
    feature_check(u_mesh_snp.tx_credits_max == 1,
                  $sformatf("partner gave %0d snoop credits at once", u_mesh_snp.tx_credits_max));
    feature_check(snp_multi_count - multicast_before >= 24, "too few snoops to sharers");
    read_back_all();
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // rsp_sep_after_sep_read
  // ---------------------------------------------------------------------------

  localparam int SEP_READERS = 6;
  localparam int SEP_OFFSETS = 24;
  localparam int SEP_HOLD    = 150;

  // Six reads without ExpCompAck miss the SLC and take the Sep flow, while
  // the tx_req partner, which holds one credit outstanding, returns none for
  // 150 cycles from an offset after the first request flit. An early
  // RespSepData is printed here and fails the test in the sequence checker.
  task automatic test_rsp_sep_after_sep_read();
    int      early;
    int      starved;
    int      checked;
    int      sep_before;
    longint  since;
    longint  first_flit;

    feature_start();
    if (u_mesh_req.tx_credit_limit != 1)
      $fatal(1, "%s: needs +TX_CREDITS_REQ=1, limit is %0d", test_name, u_mesh_req.tx_credit_limit);
    early   = 0;
    starved = 0;
    checked = 0;

    for (int offset = 0; offset < SEP_OFFSETS; offset++) begin
      since      = cycle;
      sep_before = u_sub.sep_reads;
      for (int i = 0; i < SEP_READERS; i++) begin
        cmd_t k;
        k = request_command(i % 2 == 0 ? REQ_READ_ONCE : REQ_READ_NO_SNP,
                            ROUTE_BASE + 42'h1000 + line_addr_t'(offset * SEP_READERS + i));
        k.exp_comp_ack = 1'b0;
        u_cluster.push_cmd(1 + i, k);
      end

      // hold window from the first request flit
      first_flit = -1;
      while (first_flit < 0) begin
        @(posedge clk);
        foreach (log_rx_req[i])
        if (log_rx_req[i].cycle >= since &&
            log_rx_req[i].flit.opcode inside {REQ_READ_ONCE, REQ_READ_NO_SNP}) begin
          first_flit = log_rx_req[i].cycle;
          break;
        end
        if (cycle - since > 2000) $fatal(1, "%s: reads never reached the slice", test_name);
      end
      u_mesh_req.hold_tx_credits(first_flit + longint'(offset), SEP_HOLD);
      wait_quiet(20000);

      feature_check(u_sub.sep_reads - sep_before == SEP_READERS,
                    $sformatf("offset %0d: %0d Sep reads, expected %0d", offset,
                              u_sub.sep_reads - sep_before, SEP_READERS));
      foreach (log_tx_rsp[i]) begin
        rsp_flit_t f;
        longint    sent;
        f = log_tx_rsp[i].flit;
        if (log_tx_rsp[i].cycle < since || f.opcode != RSP_RESP_SEP_DATA) continue;
        sent = -1;
        foreach (log_tx_req[j])
        if (log_tx_req[j].cycle >= since && log_tx_req[j].flit.opcode == REQ_READ_NO_SNP_SEP &&
            log_tx_req[j].flit.return_nid == f.tgt_id &&
            log_tx_req[j].flit.return_txn_id == f.txn_id)
          sent = log_tx_req[j].cycle;
        checked++;
        if (sent - since > longint'(SEP_HOLD) / 2) starved++;
        if (sent < 0 || sent > log_tx_rsp[i].cycle) begin
          early++;
          $display("%s: offset %0d: RespSepData to %0d TxnID %h at %0d, ReadNoSnpSep at %0d",
                   test_name, offset, f.tgt_id, f.txn_id, log_tx_rsp[i].cycle, sent);
        end
      end
    end

    $display("%s: %0d RespSepData checked, %0d of their reads waited for a credit, %0d early",
             test_name, checked, starved, early);
    feature_check(checked == SEP_READERS * SEP_OFFSETS,
                  $sformatf("%0d RespSepData, expected %0d", checked, SEP_READERS * SEP_OFFSETS));
    feature_check(starved >= SEP_OFFSETS, "too few reads waited for a tx_req credit");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // dat_refused_sub_node
  // ---------------------------------------------------------------------------

  localparam int REFUSED_ANSWER_BOUND = 64;

  // One WriteUniqueFull from a subordinate's node ID, answered by the error
  // responder, and its data. Returns the cycle of the answer.
  task automatic refused_write(int node, txn_id_t txn, line_addr_t x, output longint answered);
    req_flit_t r;
    dat_flit_t d;
    longint    sent;
    int        seen;

    r              = err_req(REQ_WRITE_UNIQUE_FULL, x);
    r.tgt_id       = HOME;
    r.src_id       = node_id_t'(node);
    r.txn_id       = txn;
    r.exp_comp_ack = 1'b0;
    seen           = dev_rsp_seen.size();
    dev_req_q.push_back(r);
    sent = cycle;
    while (dev_rsp_seen.size() == seen) begin
      @(posedge clk);
      if (cycle - sent > 3000) $fatal(1, "%s: node %0d: write %h not answered", test_name, node, txn);
    end
    answered = cycle;
    $display("%s: node %0d TxnID %h answered %0d cycles after it was sent", test_name, node, txn,
             answered - sent);
    err_check(answered - sent <= REFUSED_ANSWER_BOUND,
              $sformatf("node %0d: write %h answered after %0d cycles", node, txn, answered - sent));
    err_check(dev_rsp_seen[seen].opcode == RSP_COMP_DBID_RESP &&
              dev_rsp_seen[seen].resp_err == RESP_ERR_NDERR &&
              dev_rsp_seen[seen].dbid == ERR_DBID && dev_rsp_seen[seen].txn_id == txn,
              $sformatf("node %0d: answered with opcode %0h RespErr %0d DBID %h TxnID %h", node,
                        dev_rsp_seen[seen].opcode, dev_rsp_seen[seen].resp_err,
                        dev_rsp_seen[seen].dbid, dev_rsp_seen[seen].txn_id));

    d        = '0;
    d.tgt_id = HOME;
    d.src_id = node_id_t'(node);
    d.txn_id = ERR_DBID;
    d.opcode = DAT_NON_COPY_BACK_WR_DATA;
    d.be     = '1;
    d.data   = {16{32'hBAD0_0000 | 32'(node)}};
    dev_dat_q.push_back(d);
  endtask

  // Nodes 48, 55, 56 and 57 are subordinate IDs that send requests. Each
  // write's data must reach the error responder, so only ERR_BAD_SOURCE is
  // logged and the next refused write is answered at once.
  task automatic test_dat_refused_sub_node();
    int         nodes[4];
    line_addr_t x;
    line_addr_t y;
    longint     answered;

    nodes = '{48, 55, 56, 57};
    wait_first_credit();
    foreach (nodes[n]) begin
      x = ROUTE_BASE + 42'h2000 + line_addr_t'(2 * n);
      y = x + 1;
      wait_quiet(5000);
      dev_node = nodes[n];
      dev_rsp_seen.delete();

      refused_write(nodes[n], 8'h40 + txn_id_t'(n), x, answered);
      repeat (16) @(posedge clk);
      err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, x, 1'b0,
                 $sformatf("node %0d, first write", nodes[n]), nodes[n]);

      refused_write(nodes[n], 8'h50 + txn_id_t'(n), y, answered);
      repeat (16) @(posedge clk);
      err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, y, 1'b0,
                 $sformatf("node %0d, second write", nodes[n]), nodes[n]);

      // past the data time-out of both writes
      while (cycle - answered < 1100) @(posedge clk);
      err_expect_clear($sformatf("node %0d, after the time-out", nodes[n]));
      err_check(dev_rsp_seen.size() == 2,
                $sformatf("node %0d got %0d responses, expected 2", nodes[n], dev_rsp_seen.size()));
    end
    wait_quiet(5000);
    dev_node = DEVICE_NODE;
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // cb_cmo_lost_owner
  // ---------------------------------------------------------------------------

  localparam int CB_HOLD = 300;

  // Cluster 1 holds x dirty and sends a combined copy-back, which the mesh
  // holds while cluster 2 takes the line (ReadUnique, or MakeUnique and a
  // store). The copy-back then passes with Resp I and no bytes. Its CMO
  // part must still leave every copy clean, with the latest data in memory,
  // and for the persist forms in the persistent array, before R is told.
  task automatic lost_owner_case(req_opcode_e opcode, logic make_unique, line_addr_t x);
    string            what;
    longint           since;
    longint           done_at;
    longint           write_at;
    longint           cmo_down_at;
    int               index;
    int               writes;
    line_t            expected;
    cstate_e          taker;
    feature_rsp_rec_t responses[$];

    what = $sformatf("%s after %s", opcode.name(), make_unique ? "MakeUnique" : "ReadUnique");
    run(1, CMD_READ_UNIQUE, x);
    run(1, CMD_STORE, x);
    wait_quiet(5000);
    expect_state(1, x, CS_UD);

    // copy-back held, the other cluster passes first
    since = cycle;
    u_mesh_req.hold_source(1, cycle, CB_HOLD);
    u_cluster.push_cmd(1, request_command(opcode, x));
    repeat (8) @(posedge clk);
    if (make_unique) begin
      u_cluster.push_cmd(2, request_command(REQ_MAKE_UNIQUE, x));
      run(2, CMD_STORE, x);
    end else begin
      run(2, CMD_READ_UNIQUE, x);
    end
    wait_quiet(20000);
    expected = current_data(x);

    index = find_request(1, opcode, x, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: copy-back not seen", what));
      return;
    end
    feature_check(snooped(make_unique ? SNP_MAKE_INVALID : SNP_UNIQUE_FWD, x, since) == presence_t'(2),
                  $sformatf("%s: cluster 1 not snooped before its copy-back passed", what));
    feature_check(first_data_from(1, DAT_COPY_BACK_WR_DATA, log_rx_req[index].cycle) >= 0,
                  $sformatf("%s: no copy-back data", what));

    done_at = check_ending(index, what);
    if (done_at < 0) begin
      responses_of(index, responses);
      foreach (responses[i]) if (responses[i].flit.opcode == RSP_COMP_CMO) done_at = responses[i].cycle;
    end
    feature_check(done_at >= 0, $sformatf("%s: CMO never completed", what));

    taker = u_cluster.peek_state(2, x);
    feature_check(!cs_dirty(taker),
                  $sformatf("%s: cluster 2 still holds the line %s", what, cs_name(taker)));
    writes = downstream_at(x, REQ_WRITE_NO_SNP_FULL, log_rx_req[index].cycle, write_at);
    feature_check(writes == 1 && write_at < done_at,
                  $sformatf("%s: %0d writes down, the last at %0d, CMO answered at %0d", what,
                            writes, write_at, done_at));
    if (combined_persist(opcode)) begin
      feature_check(downstream_at(x, REQ_CLEAN_SHARED_PERSIST_SEP, log_rx_req[index].cycle,
                                  cmo_down_at) == 1 && write_at < cmo_down_at,
                    $sformatf("%s: CleanSharedPersistSep down at %0d, write down at %0d", what,
                              cmo_down_at, write_at));
      feature_check(u_sub.persisted(x) == expected,
                    $sformatf("%s: persistent array holds %h, expected %h", what,
                              u_sub.persisted(x), expected));
    end
    feature_check(u_sub.peek(x) == expected,
                  $sformatf("%s: memory holds %h, expected %h", what, u_sub.peek(x), expected));
    $display("%s: %s: copy-back at %0d, write down at %0d, CMO answered at %0d", test_name, what,
             log_rx_req[index].cycle, write_at, done_at);
    read_back(20, x, expected, what);
  endtask

  task automatic test_cb_cmo_lost_owner();
    feature_start();
    lost_owner_case(REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, 1'b0, PMEM0_LINE + 42'h400);
    lost_owner_case(REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP, 1'b0, PMEM0_LINE + 42'h401);
    lost_owner_case(REQ_WRITE_BACK_FULL_CLEAN_SH, 1'b0, ROUTE_BASE + 42'h3000);
    lost_owner_case(REQ_WRITE_CLEAN_FULL_CLEAN_SH, 1'b0, ROUTE_BASE + 42'h3001);
    lost_owner_case(REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, 1'b1, PMEM1_LINE + 42'h400);
    lost_owner_case(REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP, 1'b1, PMEM1_LINE + 42'h401);
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // cb_cmo_lost_bytes
  // ---------------------------------------------------------------------------

  // Cluster 1 holds x SC while the SF names cluster 2 as owner, and sends a
  // combined copy-back from SC, so its data carries Resp SC with every byte
  // enabled. With dirty set, cluster 2 holds x SD with a few bytes stored
  // and has a WriteBackPtl held in the mesh, so it answers SnpCleanShared
  // with SnpRespDataPtl I_PD, and cluster 1's bytes must complete the line
  // for one WriteNoSnpFull. With dirty clear, cluster 2 holds x SC and
  // answers without data, and nothing may be written.
  task automatic lost_bytes_case(req_opcode_e opcode, logic dirty, line_addr_t x);
    string            what;
    longint           since;
    longint           done_at;
    longint           full_at;
    longint           partial_at;
    longint           cmo_down_at;
    int               index;
    int               full_writes;
    int               partial_writes;
    logic             slc_dirty;
    line_t            expected;
    cstate_e          owner_state;
    feature_rsp_rec_t responses[$];

    what = $sformatf("%s from SC, %s owner", opcode.name(), dirty ? "dirty" : "clean");

    // owner 2, sharer 1
    if (dirty) begin
      run(2, CMD_READ_UNIQUE, x);
      run(2, CMD_STORE, x);
      wait_quiet(5000);
    end else begin
      run_wait(2, CMD_READ_SHARED, x);
      expect_state(2, x, CS_UC);
    end
    since = cycle;
    run_wait(1, CMD_READ_SHARED, x);
    expect_state(1, x, CS_SC);
    expect_state(2, x, dirty ? CS_SD : CS_SC);
    if (snooped(SNP_SHARED_FWD, x, since) != presence_t'(1) << 2 || u_check.slc_way(x, slc_dirty) >= 0)
      $fatal(1, "%s: %s: cluster 2 not snooped as owner, or the line is in the SLC", test_name, what);

    // the owner's copy-back held, the sharer's combined copy-back first
    since = cycle;
    if (dirty) begin
      u_mesh_req.hold_source(2, cycle, CB_HOLD);
      u_cluster.push_cmd(2, request_command(REQ_WRITE_BACK_PTL, x));
      repeat (8) @(posedge clk);
    end
    u_cluster.push_cmd(1, request_command(opcode, x));
    wait_quiet(20000);
    expected = current_data(x);

    index = find_request(1, opcode, x, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: copy-back not seen", what));
      return;
    end
    feature_check(copy_back_state(1, since) == int'(RESP_SC) && copy_back_be(1, since) == '1,
                  $sformatf("%s: copy-back data Resp %0d BE %h, expected SC with every byte", what,
                            copy_back_state(1, since), copy_back_be(1, since)));
    feature_check(snooped(SNP_CLEAN_SHARED, x, since) == presence_t'(1) << 2 &&
                  snoop_count(x, since) == 1,
                  $sformatf("%s: %0d snoops, SnpCleanShared to%s, expected one to 2", what,
                            snoop_count(x, since), mask_text(snooped(SNP_CLEAN_SHARED, x, since))));
    if (dirty)
      feature_check(first_data_from(2, DAT_SNP_RESP_DATA_PTL, since) >= 0,
                    $sformatf("%s: owner did not answer with SnpRespDataPtl", what));

    if (combined_persist(opcode)) begin
      done_at = check_ending(index, what);
    end else begin
      void'(check_ending(index, what));
      done_at = -1;
      responses_of(index, responses);
      foreach (responses[i]) if (responses[i].flit.opcode == RSP_COMP_CMO) done_at = responses[i].cycle;
    end
    feature_check(done_at >= 0, $sformatf("%s: CMO never completed", what));

    // R's bytes over the owner's partial data make a whole line
    full_writes    = downstream_at(x, REQ_WRITE_NO_SNP_FULL, log_rx_req[index].cycle, full_at);
    partial_writes = downstream_at(x, REQ_WRITE_NO_SNP_PTL, log_rx_req[index].cycle, partial_at);
    if (dirty)
      feature_check(full_writes == 1 && partial_writes == 0 && full_at < done_at,
                    $sformatf("%s: %0d WriteNoSnpFull and %0d WriteNoSnpPtl down, the full one at %0d, CMO answered at %0d, expected one WriteNoSnpFull first",
                              what, full_writes, partial_writes, full_at, done_at));
    else
      feature_check(full_writes == 0 && partial_writes == 0,
                    $sformatf("%s: %0d WriteNoSnpFull and %0d WriteNoSnpPtl down with no dirty data",
                              what, full_writes, partial_writes));
    if (combined_persist(opcode)) begin
      feature_check(downstream_at(x, REQ_CLEAN_SHARED_PERSIST_SEP, log_rx_req[index].cycle,
                                  cmo_down_at) == 1 && (!dirty || full_at < cmo_down_at),
                    $sformatf("%s: CleanSharedPersistSep down at %0d, write down at %0d", what,
                              cmo_down_at, full_at));
      feature_check(u_sub.persisted(x) == expected,
                    $sformatf("%s: persistent array holds %h, expected %h", what,
                              u_sub.persisted(x), expected));
    end
    feature_check(u_sub.peek(x) == expected,
                  $sformatf("%s: memory holds %h, expected %h", what, u_sub.peek(x), expected));
    owner_state = u_cluster.peek_state(2, x);
    feature_check(!cs_dirty(owner_state),
                  $sformatf("%s: cluster 2 still holds the line %s", what, cs_name(owner_state)));
    $display("%s: %s: copy-back at %0d, write down at %0d, CMO answered at %0d", test_name, what,
             log_rx_req[index].cycle, full_at, done_at);
    read_back(20, x, expected, what);
  endtask

  task automatic test_cb_cmo_lost_bytes();
    feature_start();
    lost_bytes_case(REQ_WRITE_BACK_FULL_CLEAN_SH, 1'b1, ROUTE_BASE + 42'h3100);
    lost_bytes_case(REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, 1'b1, PMEM0_LINE + 42'h410);
    lost_bytes_case(REQ_WRITE_BACK_FULL_CLEAN_SH, 1'b0, ROUTE_BASE + 42'h3101);
    lost_bytes_case(REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, 1'b0, PMEM1_LINE + 42'h410);
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  initial begin select_test("snp_one_credit");         test_snp_one_credit();         end
  initial begin select_test("rsp_sep_after_sep_read"); test_rsp_sep_after_sep_read(); end
  initial begin select_test("dat_refused_sub_node");   test_dat_refused_sub_node();   end
  initial begin select_test("cb_cmo_lost_owner");      test_cb_cmo_lost_owner();      end
  initial begin select_test("cb_cmo_lost_bytes");      test_cb_cmo_lost_bytes();      end
