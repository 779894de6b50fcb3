// =============================================================================
// th_tests_excl.svh : non-snoopable exclusive monitor rule tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Clusters, LPIDs and lines
  // ---------------------------------------------------------------------------

  // Cluster 13 holds LPIDs 26 and 27 and cluster 14 holds LPID 28, as
  // LPID[5:1] names the cluster. Clusters 3 to 6 cache and write the
  // monitored lines, and cluster 12 reads them back.
  localparam int         MON_CLUSTER       = 13;
  localparam int         MON_OTHER_CLUSTER = 14;
  localparam int         MON_A             = 26;
  localparam int         MON_B             = 27;
  localparam int         MON_OTHER         = 28;
  localparam int         MON_READER        = 12;
  localparam int         MON_BI_SET        = 77;
  localparam line_addr_t MON_BASE          = FEATURE_BASE + 42'h9000;

  // ---------------------------------------------------------------------------
  // Commands and log look-ups
  // ---------------------------------------------------------------------------

  function automatic cmd_t with_excl(cmd_t k);
    k.excl = 1'b1;
    return k;
  endfunction

  function automatic cmd_t cancelled(cmd_t k);
    k.cancel_data = 1'b1;
    return k;
  endfunction

  function automatic cmd_t mon_store_cmd(line_addr_t x, int lpid);
    cmd_t k;
    k             = excl_cmd(REQ_WRITE_NO_SNP_FULL, x, lpid);
    k.data_given  = 1'b1;
    k.data        = random_line_value();
    k.byte_enable = '1;
    return k;
  endfunction

  // RespErr of the last response to the exclusive store of one LPID since
  // a cycle, -1 when none was seen. Stores of one cluster can reuse a
  // TxnID, so only the responses before the next request with it count.
  function automatic int mon_store_err(int c, int lpid, line_addr_t x, longint since);
    int               index;
    feature_rsp_rec_t responses [$];
    index = -1;
    foreach (log_rx_req[i])
    if (log_rx_req[i].cycle >= since && log_rx_req[i].flit.src_id == node_id_t'(c) &&
        log_rx_req[i].flit.opcode == REQ_WRITE_NO_SNP_FULL && log_rx_req[i].flit.excl &&
        log_rx_req[i].flit.lpid == lpid_t'(lpid) &&
        log_rx_req[i].flit.addr[PA_W-1:LINE_OFFSET_W] == x)
      index = i;
    if (index < 0) return -1;
    responses_of(index, responses);
    if (responses.size() == 0) return -1;
    return int'(responses[$].flit.resp_err);
  endfunction

  // Byte enables of the first CopyBackWrData from cluster c since a cycle
  function automatic line_be_t copy_back_be(int c, longint since);
    foreach (log_rx_dat[i])
    if (log_rx_dat[i].cycle >= since && log_rx_dat[i].flit.src_id == node_id_t'(c) &&
        log_rx_dat[i].flit.opcode == DAT_COPY_BACK_WR_DATA)
      return log_rx_dat[i].flit.be;
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------

  // LPID A loads x, the given command runs on cluster c, and A's store then
  // passes or fails as the rule in passes says.
  task automatic mon_case(line_addr_t x, int c, cmd_t between, logic passes, string what);
    lpid_load(MON_CLUSTER, x, MON_A, what);
    u_cluster.push_cmd(c, between);
    wait_quiet(10000);
    lpid_store(MON_CLUSTER, x, MON_A, passes, what);
    read_back(MON_READER, x, current_data(x), what);
  endtask

  // An exclusive store whose data is replaced by WriteDataCancel. A passing
  // one writes nothing but still clears as a passing store.
  task automatic mon_cancelled_store(int c, line_addr_t x, int lpid, logic passes, string what);
    longint since;
    int     err;
    line_t  previous;
    previous = current_data(x);
    since    = cycle;
    u_cluster.push_cmd(c, cancelled(mon_store_cmd(x, lpid)));
    wait_quiet(5000);
    err = mon_store_err(c, lpid, x, since);
    feature_check(err == int'(exclusive_resp(passes)),
                  $sformatf("%s: cancelled exclusive store of LPID %0d answered RespErr %0d, expected %0d",
                            what, lpid, err, exclusive_resp(passes)));
    feature_check(first_data_from(c, DAT_WRITE_DATA_CANCEL, since) >= 0,
                  $sformatf("%s: no WriteDataCancel sent", what));
    feature_check(current_data(x) == previous,
                  $sformatf("%s: model line changed by a cancelled store", what));
  endtask

  // Cluster 5 sends CleanInvalid, so that a dirty copy of cluster c leaves
  // as snoop data, never as a copy-back, and no copy is left.
  task automatic mon_snoop_away(int c, line_addr_t x, string what);
    longint    since;
    presence_t targets;
    since = cycle;
    u_cluster.push_cmd(5, request_command(REQ_CLEAN_INVALID, x));
    wait_quiet(10000);
    targets = snooped(SNP_CLEAN_INVALID, x, since);
    feature_check(targets[c], $sformatf("%s: cluster %0d not snooped by the CleanInvalid", what, c));
    feature_check(u_cluster.peek_state(c, x) == CS_I,
                  $sformatf("%s: cluster %0d still holds %s", what, c,
                            cs_name(u_cluster.peek_state(c, x))));
  endtask

  // Clusters 3 and 4 share x, so that a snoopable store has a copy to upgrade
  task automatic mon_share(line_addr_t x, string what);
    run_wait(3, CMD_READ_SHARED, x);
    run_wait(4, CMD_READ_SHARED, x);
    feature_check(u_cluster.peek_state(3, x) == CS_SC && u_cluster.peek_state(4, x) == CS_SC,
                  $sformatf("%s: sharers hold %s and %s, not SC", what,
                            cs_name(u_cluster.peek_state(3, x)), cs_name(u_cluster.peek_state(4, x))));
  endtask

  task automatic mon_maint(logic [1:0] op, line_addr_t x, string what);
    logic        dirty;
    int          way;
    logic [31:0] value;
    longint      start;
    way = u_check.slc_way(x, dirty);
    feature_check(way >= 0 && dirty, $sformatf("%s: line %h not dirty in the SLC", what, x));
    if (way < 0) return;
    err_write(MAINT_REG_ADDR, MAINT_GO | maint_word(op, u_check.slc_set_of(x), way));
    start = cycle;
    do begin
      u_apb.read(MAINT_REG_ADDR, value);
      if (cycle - start > MAINT_BOUND)
        $fatal(1, "%s: %s: BUSY still set after %0d cycles", test_name, what, cycle - start);
    end while ((value & MAINT_BUSY) != 0);
    feature_check((value & MAINT_ERROR) == 0, $sformatf("%s: command refused, MAINT %h", what, value));
    wait_quiet(5000);
    feature_check(u_sub.peek(x) == current_data(x),
                  $sformatf("%s: memory does not hold the latest line after the command", what));
  endtask

  // ---------------------------------------------------------------------------
  // excl_monitor_clear: events that clear other LPIDs' entries
  // ---------------------------------------------------------------------------

  task automatic test_excl_monitor_clear();
    line_addr_t x;
    longint     since;
    int         dwt;
    line_t      old_line;
    logic [8*MAX_COMPARE_BYTES-1:0] operand;
    feature_start();
    x = MON_BASE;

    // immediate writes cancelled after their pass
    lpid_load(MON_CLUSTER, x, MON_A, "cancelled DWT WriteNoSnpFull");
    since = cycle;
    u_cluster.push_cmd(MON_OTHER_CLUSTER, cancelled(lpid_write(REQ_WRITE_NO_SNP_FULL, x, MON_OTHER)));
    wait_quiet(5000);
    void'(downstream_count(x, REQ_WRITE_NO_SNP_FULL, since, dwt));
    feature_check(dwt == 1, $sformatf("cancelled DWT WriteNoSnpFull: %0d DWT writes, expected 1", dwt));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "cancelled DWT WriteNoSnpFull");
    read_back(MON_READER, x, current_data(x), "cancelled DWT WriteNoSnpFull");
    x++;

    err_write(CTRL_REG_ADDR, 32'h3);
    lpid_load(MON_CLUSTER, x, MON_A, "cancelled WriteUniquePtl");
    since = cycle;
    u_cluster.push_cmd(MON_OTHER_CLUSTER, cancelled(lpid_write(REQ_WRITE_UNIQUE_PTL, x, MON_OTHER)));
    wait_quiet(5000);
    feature_check(first_data_from(MON_OTHER_CLUSTER, DAT_WRITE_DATA_CANCEL, since) >= 0,
                  "cancelled WriteUniquePtl: no WriteDataCancel reached the slice");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "cancelled WriteUniquePtl");
    read_back(MON_READER, x, current_data(x), "cancelled WriteUniquePtl");
    x++;

    mon_case(x, MON_OTHER_CLUSTER,
             cancelled(lpid_write(REQ_WRITE_NO_SNP_PTL_CLEAN_INV, x, MON_OTHER)), 1'b0,
             "cancelled WriteNoSnpPtlCleanInv");
    x++;
    err_write(CTRL_REG_ADDR, 32'h7);

    // a passing store clears at its pass even when its data is cancelled
    lpid_load(MON_CLUSTER, x, MON_A, "cancelled passing store");
    lpid_load(MON_OTHER_CLUSTER, x, MON_OTHER, "cancelled passing store");
    mon_cancelled_store(MON_OTHER_CLUSTER, x, MON_OTHER, 1'b1, "cancelled passing store");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "cancelled passing store");
    lpid_store(MON_OTHER_CLUSTER, x, MON_OTHER, 1'b0, "cancelled passing store");
    read_back(MON_READER, x, current_data(x), "cancelled passing store");
    x++;

    // AtomicCompare whose compare value differs
    lpid_load(MON_CLUSTER, x, MON_A, "AtomicCompare without a match");
    old_line = current_data(x);
    operand  = '0;
    operand[63:0]   = ~get_value(old_line, 'h28, 8);
    operand[127:64] = {$urandom(), $urandom()};
    u_cluster.push_cmd(MON_OTHER_CLUSTER,
                       lpid_cmd(atomic_cmd(REQ_ATOMIC_COMPARE, x, SIZE_16, 6'h28, operand), MON_OTHER));
    wait_quiet(5000);
    feature_check(current_data(x) == old_line, "AtomicCompare without a match changed the model line");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "AtomicCompare without a match");
    read_back(MON_READER, x, old_line, "AtomicCompare without a match");
    x++;

    mon_case(x, MON_OTHER_CLUSTER, lpid_cmd(request_command(REQ_WRITE_UNIQUE_ZERO, x), MON_OTHER),
             1'b0, "WriteUniqueZero");
    x++;

    // copy-back data passed dirty with bytes enabled
    lpid_load(MON_CLUSTER, x, MON_A, "SD_PD WriteBackFull");
    run(3, CMD_READ_UNIQUE, x);
    run(3, CMD_STORE, x);
    wait_quiet(10000);
    run_wait(4, CMD_READ_SHARED, x);
    feature_check(u_cluster.peek_state(3, x) == CS_SD,
                  $sformatf("SD_PD WriteBackFull: owner holds %s, not SD",
                            cs_name(u_cluster.peek_state(3, x))));
    run_wait(4, CMD_EVICT, x);
    since = cycle;
    run_wait(3, CMD_WRITE_BACK_FULL, x);
    feature_check(copy_back_state(3, since) == int'(RESP_SD_PD),
                  $sformatf("SD_PD WriteBackFull: copy-back data Resp %0d", copy_back_state(3, since)));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "SD_PD WriteBackFull");
    read_back(MON_READER, x, current_data(x), "SD_PD WriteBackFull");
    x++;

    lpid_load(MON_CLUSTER, x, MON_A, "UC_PD WriteBackPtl");
    run(3, CMD_READ_UNIQUE, x);
    run(3, CMD_STORE, x);
    wait_quiet(10000);
    since = cycle;
    u_cluster.push_cmd(3, request_command(REQ_WRITE_BACK_PTL, x));
    wait_quiet(5000);
    feature_check(copy_back_state(3, since) == int'(RESP_UC_PD) && copy_back_be(3, since) != '0 &&
                  copy_back_be(3, since) != '1,
                  $sformatf("UC_PD WriteBackPtl: copy-back data Resp %0d BE %h", copy_back_state(3, since),
                            copy_back_be(3, since)));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "UC_PD WriteBackPtl");
    read_back(MON_READER, x, current_data(x), "UC_PD WriteBackPtl");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // excl_monitor_keep: events that clear nothing
  // ---------------------------------------------------------------------------

  task automatic test_excl_monitor_keep();
    line_addr_t  x;
    longint      since;
    int          txn;
    int          err;
    rsp_opcode_e last;
    feature_start();
    x = MON_BASE + 42'h100;

    // copy-back data that is clean, I, or dirty with no byte enabled
    lpid_load(MON_CLUSTER, x, MON_A, "UC WriteBackFull");
    run_wait(3, CMD_READ_UNIQUE, x);
    since = cycle;
    u_cluster.push_cmd(3, request_command(REQ_WRITE_BACK_FULL, x));
    wait_quiet(5000);
    feature_check(copy_back_state(3, since) == int'(RESP_UC),
                  $sformatf("UC WriteBackFull: copy-back data Resp %0d", copy_back_state(3, since)));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "UC WriteBackFull");
    read_back(MON_READER, x, current_data(x), "UC WriteBackFull");
    x++;

    lpid_load(MON_CLUSTER, x, MON_A, "SC WriteEvictFull");
    mon_share(x, "SC WriteEvictFull");
    run_wait(4, CMD_EVICT, x);
    since = cycle;
    run_wait(3, CMD_WRITE_EVICT_FULL, x);
    feature_check(copy_back_state(3, since) == int'(RESP_SC),
                  $sformatf("SC WriteEvictFull: copy-back data Resp %0d", copy_back_state(3, since)));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "SC WriteEvictFull");
    read_back(MON_READER, x, current_data(x), "SC WriteEvictFull");
    x++;

    lpid_load(MON_CLUSTER, x, MON_A, "WriteBackFull with Resp I");
    since = cycle;
    txn   = raw_request(3, REQ_WRITE_BACK_FULL, x, SIZE_64, 6'h00, '0, '0);
    wait_quiet(5000);
    feature_check(txn >= 0 && copy_back_state(3, since) == int'(RESP_I) && copy_back_be(3, since) == '0,
                  $sformatf("WriteBackFull with Resp I: copy-back data Resp %0d BE %h",
                            copy_back_state(3, since), copy_back_be(3, since)));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "WriteBackFull with Resp I");
    read_back(MON_READER, x, current_data(x), "WriteBackFull with Resp I");
    x++;

    // The cluster model marks a clean unique copy dirty without a store, so
    // that WriteBackPtl carries Resp UC_PD with no byte dirty.
    lpid_load(MON_CLUSTER, x, MON_A, "UC_PD WriteBackPtl with no byte enabled");
    run_wait(3, CMD_READ_UNIQUE, x);
    u_cluster.set_line(3, x, CS_UD, u_cluster.peek_image(3, x));
    since = cycle;
    u_cluster.push_cmd(3, request_command(REQ_WRITE_BACK_PTL, x));
    wait_quiet(5000);
    feature_check(copy_back_state(3, since) == int'(RESP_UC_PD) && copy_back_be(3, since) == '0,
                  $sformatf("UC_PD WriteBackPtl with no byte enabled: copy-back data Resp %0d BE %h",
                            copy_back_state(3, since), copy_back_be(3, since)));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "UC_PD WriteBackPtl with no byte enabled");
    read_back(MON_READER, x, current_data(x), "UC_PD WriteBackPtl with no byte enabled");
    x++;

    // snoopable exclusive stores, passing and failing
    lpid_load(MON_CLUSTER, x, MON_A, "passing CleanUnique with Excl");
    mon_share(x, "passing CleanUnique with Excl");
    since = cycle;
    u_cluster.push_cmd(3, excl_cmd(REQ_CLEAN_UNIQUE, x, 6));
    wait_quiet(5000);
    err = last_resp_err(3, REQ_CLEAN_UNIQUE, x, since, last);
    feature_check(err == int'(RESP_ERR_EXOK),
                  $sformatf("passing CleanUnique with Excl: answered RespErr %0d", err));
    mon_snoop_away(3, x, "passing CleanUnique with Excl");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "passing CleanUnique with Excl");
    read_back(MON_READER, x, current_data(x), "passing CleanUnique with Excl");
    x++;

    lpid_load(MON_CLUSTER, x, MON_A, "failing CleanUnique with Excl");
    mon_share(x, "failing CleanUnique with Excl");
    since = cycle;
    run(6, CMD_READ_UNIQUE, x);
    u_cluster.push_cmd(3, delay_cmd(4));
    u_cluster.push_cmd(3, excl_cmd(REQ_CLEAN_UNIQUE, x, 6));
    wait_quiet(10000);
    err = last_resp_err(3, REQ_CLEAN_UNIQUE, x, since, last);
    feature_check(err == int'(RESP_ERR_OK),
                  $sformatf("failing CleanUnique with Excl: answered RespErr %0d", err));
    mon_snoop_away(6, x, "failing CleanUnique with Excl");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "failing CleanUnique with Excl");
    read_back(MON_READER, x, current_data(x), "failing CleanUnique with Excl");
    x++;

    lpid_load(MON_CLUSTER, x, MON_A, "passing MakeReadUnique with Excl");
    mon_share(x, "passing MakeReadUnique with Excl");
    since = cycle;
    u_cluster.push_cmd(3, excl_cmd(REQ_MAKE_READ_UNIQUE, x, 6));
    wait_quiet(5000);
    err = last_resp_err(3, REQ_MAKE_READ_UNIQUE, x, since, last);
    feature_check(err == int'(RESP_ERR_EXOK),
                  $sformatf("passing MakeReadUnique with Excl: answered RespErr %0d", err));
    mon_snoop_away(3, x, "passing MakeReadUnique with Excl");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "passing MakeReadUnique with Excl");
    read_back(MON_READER, x, current_data(x), "passing MakeReadUnique with Excl");
    x++;

    // MakeUnique, MakeInvalid and dirty snoop data
    lpid_load(MON_CLUSTER, x, MON_A, "MakeUnique");
    u_cluster.push_cmd(3, request_command(REQ_MAKE_UNIQUE, x));
    wait_quiet(5000);
    feature_check(u_cluster.peek_state(3, x) == CS_UD,
                  $sformatf("MakeUnique: requester holds %s", cs_name(u_cluster.peek_state(3, x))));
    mon_snoop_away(3, x, "MakeUnique");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "MakeUnique");
    read_back(MON_READER, x, current_data(x), "MakeUnique");
    x++;

    mon_case(x, 3, request_command(REQ_MAKE_INVALID, x), 1'b1, "MakeInvalid");
    x++;

    lpid_load(MON_CLUSTER, x, MON_A, "dirty snoop data");
    run(3, CMD_READ_UNIQUE, x);
    run(3, CMD_STORE, x);
    wait_quiet(10000);
    mon_snoop_away(3, x, "dirty snoop data");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "dirty snoop data");
    read_back(MON_READER, x, current_data(x), "dirty snoop data");
    x++;

    // a load answered with the subordinate's DERR still sets its entry
    u_sub.inject(u_sub.sub_of(x), 1, RESP_ERR_DERR);
    since = cycle;
    u_cluster.push_cmd(MON_CLUSTER, excl_cmd(REQ_READ_NO_SNP, x, MON_A));
    wait_quiet(5000);
    err = last_resp_err(MON_CLUSTER, REQ_READ_NO_SNP, x, since, last);
    feature_check(err == int'(RESP_ERR_DERR),
                  $sformatf("ReadNoSnp with Excl and DERR: answered RespErr %0d, expected DERR", err));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "ReadNoSnp with Excl and DERR");
    read_back(MON_READER, x, current_data(x), "ReadNoSnp with Excl and DERR");
    x++;

    // set/way maintenance writes the dirty SLC line back
    make_slc_dirty(5, x);
    lpid_load(MON_CLUSTER, x, MON_A, "set/way clean");
    mon_maint(MAINT_CLEAN, x, "set/way clean");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "set/way clean");
    read_back(MON_READER, x, current_data(x), "set/way clean");
    x++;

    make_slc_dirty(5, x);
    lpid_load(MON_CLUSTER, x, MON_A, "set/way clean and invalidate");
    mon_maint(MAINT_CLEAN_INVALIDATE, x, "set/way clean and invalidate");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "set/way clean and invalidate");
    read_back(MON_READER, x, current_data(x), "set/way clean and invalidate");

    // Back-invalidation of a dirty line. New lines fill its SF set until the
    // slice picks it as the victim.
    x = sf_line(MON_BI_SET, 1);
    lpid_load(MON_CLUSTER, x, MON_A, "back-invalidation");
    run(6, CMD_READ_UNIQUE, x);
    run(6, CMD_STORE, x);
    wait_quiet(10000);
    since = cycle;
    for (int t = 0; t < 8 * sf_ways && sf_presence(x) != '0; t++) begin
      run(16 + t % 16, CMD_READ_SHARED, sf_line(MON_BI_SET, 200 + t));
      wait_quiet(10000);
    end
    feature_check(sf_presence(x) == '0 && u_cluster.peek_state(6, x) == CS_I &&
                  snooped(SNP_CLEAN_INVALID, x, since) == presence_t'(1) << 6,
                  $sformatf("back-invalidation: line still listed%s, owner holds %s, snooped%s",
                            mask_text(sf_presence(x)), cs_name(u_cluster.peek_state(6, x)),
                            mask_text(snooped(SNP_CLEAN_INVALID, x, since))));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "back-invalidation");
    read_back(MON_READER, x, current_data(x), "back-invalidation");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // excl_monitor_ignored: Excl on other requests, malformed requests
  // ---------------------------------------------------------------------------

  // Writes of LPID A that carry Excl without being exclusive stores
  function automatic cmd_t ignored_write(int kind, line_addr_t y, output string name);
    case (kind)
      0: begin
        name = "WriteUniquePtl";
        return with_excl(lpid_write(REQ_WRITE_UNIQUE_PTL, y, MON_A));
      end
      1: begin
        name = "WriteNoSnpZero";
        return with_excl(lpid_cmd(request_command(REQ_WRITE_NO_SNP_ZERO, y), MON_A));
      end
      2: begin
        name = "AtomicStore";
        return with_excl(lpid_cmd(atomic_cmd(REQ_ATOMIC_STORE_ADD, y, SIZE_8, 6'h08, 256'h1), MON_A));
      end
      default: begin
        name = "WriteNoSnpFullCleanSh";
        return with_excl(lpid_write(REQ_WRITE_NO_SNP_FULL_CLEAN_SH, y, MON_A));
      end
    endcase
  endfunction

  task automatic test_excl_monitor_ignored();
    line_addr_t x;
    int         txn;
    int         seen;
    longint     start;
    cmd_t       write;
    string      name;
    req_flit_t  r;
    dat_flit_t  d;
    feature_start();
    x = MON_BASE + 42'h200;

    // A's own entry is kept, whether the write goes to another line or to
    // the monitored one
    for (int same = 0; same < 2; same++)
      for (int kind = 0; kind < 4; kind++) begin
        write = ignored_write(kind, (same == 1) ? x : x + 42'h80, name);
        mon_case(x, MON_CLUSTER, write, 1'b1,
                 $sformatf("%s with Excl to %s line", name, (same == 1) ? "the same" : "another"));
        x++;
      end

    // Excl on another LPID's write does not spare the entry
    mon_case(x, MON_OTHER_CLUSTER, with_excl(lpid_write(REQ_WRITE_UNIQUE_FULL, x, MON_OTHER)), 1'b0,
             "WriteUniqueFull with Excl of another LPID");
    x++;

    // ReadOnce with Excl sets nothing, so the entry stays on the earlier line
    lpid_load(MON_CLUSTER, x, MON_A, "ReadOnce with Excl");
    u_cluster.push_cmd(MON_CLUSTER, excl_cmd(REQ_READ_ONCE, x + 1, MON_A));
    wait_quiet(5000);
    lpid_store(MON_CLUSTER, x + 1, MON_A, 1'b0, "ReadOnce with Excl");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "ReadOnce with Excl");
    read_back(MON_READER, x, current_data(x), "ReadOnce with Excl");
    x += 2;

    // a malformed write of another LPID is never performed
    lpid_load(MON_CLUSTER, x, MON_A, "malformed WriteNoSnpFull");
    txn = raw_request(MON_OTHER_CLUSTER, REQ_WRITE_NO_SNP_FULL, x, SIZE_8, 6'h00, random_line_value(),
                      '1);
    wait_quiet(5000);
    feature_check(txn >= 0 && raw_count(MON_OTHER_CLUSTER, txn, 1'b0, RESP_ERR_NDERR) == 1,
                  "malformed WriteNoSnpFull: not answered NDERR");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "malformed WriteNoSnpFull");
    read_back(MON_READER, x, current_data(x), "malformed WriteNoSnpFull");
    x++;

    // a write from a node that is not a cluster is refused
    lpid_load(MON_CLUSTER, x, MON_A, "WriteNoSnpFull from a non-cluster");
    seen           = dev_rsp_seen.size();
    r              = '0;
    r.tgt_id       = HOME;
    r.src_id       = node_id_t'(DEVICE_NODE);
    r.txn_id       = 8'h31;
    r.opcode       = REQ_WRITE_NO_SNP_FULL;
    r.size         = SIZE_64;
    r.addr         = {x, 6'b0};
    r.allow_retry  = 1'b1;
    r.lpid         = lpid_t'(MON_OTHER);
    dev_req_q.push_back(r);
    start = cycle;
    while (dev_rsp_seen.size() == seen) begin
      @(posedge clk);
      if (cycle - start > 5000) $fatal(1, "%s: non-cluster write not answered", test_name);
    end
    feature_check(dev_rsp_seen[seen].opcode == RSP_COMP_DBID_RESP &&
                  dev_rsp_seen[seen].resp_err == RESP_ERR_NDERR,
                  $sformatf("WriteNoSnpFull from a non-cluster: answered %0h RespErr %0d",
                            dev_rsp_seen[seen].opcode, dev_rsp_seen[seen].resp_err));
    d        = '0;
    d.tgt_id = HOME;
    d.src_id = node_id_t'(DEVICE_NODE);
    d.txn_id = dev_rsp_seen[seen].dbid;
    d.opcode = DAT_NON_COPY_BACK_WR_DATA;
    d.be     = '1;
    d.data   = '1;
    dev_dat_q.push_back(d);
    wait_quiet(5000);
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "WriteNoSnpFull from a non-cluster");
    read_back(MON_READER, x, current_data(x), "WriteNoSnpFull from a non-cluster");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // excl_monitor_race: LPIDs racing stores to one line
  // ---------------------------------------------------------------------------

  // Every LPID loads x, then all stores are sent together. Exactly one
  // passes, and the line holds its data.
  task automatic mon_race(line_addr_t x, int clusters[$], int lpids[$], string what);
    longint since;
    cmd_t   stores [$];
    int     err;
    int     passed;
    int     winner;
    foreach (lpids[i]) lpid_load(clusters[i], x, lpids[i], what);
    since = cycle;
    foreach (lpids[i]) begin
      stores.push_back(mon_store_cmd(x, lpids[i]));
      u_cluster.push_cmd(clusters[i], stores[i]);
    end
    wait_quiet(10000);
    passed = 0;
    winner = -1;
    foreach (lpids[i]) begin
      err = mon_store_err(clusters[i], lpids[i], x, since);
      $display("%s: %s: store of LPID %0d answered RespErr %0d", test_name, what, lpids[i], err);
      feature_check(err inside {RESP_ERR_OK, RESP_ERR_EXOK},
                    $sformatf("%s: store of LPID %0d answered RespErr %0d", what, lpids[i], err));
      if (err == int'(RESP_ERR_EXOK)) begin
        passed++;
        winner = i;
      end
    end
    feature_check(passed == 1, $sformatf("%s: %0d stores passed, expected 1", what, passed));
    if (winner >= 0) read_back(MON_READER, x, stores[winner].data, what);
  endtask

  task automatic test_excl_monitor_race();
    line_addr_t x;
    int         clusters [$];
    int         lpids    [$];
    feature_start();
    x = MON_BASE + 42'h300;
    for (int trial = 0; trial < 4; trial++) begin
      clusters = {MON_CLUSTER, MON_OTHER_CLUSTER};
      lpids    = {MON_A, MON_OTHER};
      mon_race(x, clusters, lpids, $sformatf("two clusters, trial %0d", trial));
      x++;
      clusters = {MON_CLUSTER, MON_CLUSTER};
      lpids    = {MON_A, MON_B};
      mon_race(x, clusters, lpids, $sformatf("two LPIDs of one cluster, trial %0d", trial));
      x++;
      clusters = {MON_CLUSTER, MON_CLUSTER, MON_OTHER_CLUSTER};
      lpids    = {MON_A, MON_B, MON_OTHER};
      mon_race(x, clusters, lpids, $sformatf("three LPIDs, trial %0d", trial));
      x++;
    end
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // excl_monitor_reset: reset empties every entry
  // ---------------------------------------------------------------------------

  task automatic test_excl_monitor_reset();
    line_addr_t x;
    line_addr_t y;
    feature_start();
    x = MON_BASE + 42'h400;
    y = x + 1;
    lpid_load(MON_CLUSTER, x, MON_A, "before reset");
    lpid_load(MON_OTHER_CLUSTER, y, MON_OTHER, "before reset");
    wait_quiet(5000);

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    foreach (line_order[addr]) rebase(addr, u_sub.peek(addr), cycle);
    reset_states();
    rst_n <= 1'b1;
    @(posedge clk);
    wait_first_credit();

    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "store after reset");
    lpid_store(MON_OTHER_CLUSTER, y, MON_OTHER, 1'b0, "store after reset");
    lpid_load(MON_CLUSTER, x, MON_A, "new load after reset");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "new load after reset");
    read_back(MON_READER, x, current_data(x), "after reset");
    read_back(MON_READER, y, current_data(y), "after reset");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // excl_monitor_poison: poisoned write data
  // ---------------------------------------------------------------------------

  localparam line_poison_t MON_POISON = 8'b0010_0100;
  localparam line_be_t     MON_PTL_BE = 64'h0000_0F00_00FF_FF00;

  function automatic cmd_t poisoned(cmd_t k);
    k.poison = MON_POISON;
    return k;
  endfunction

  // Poison and byte enables of the first immediate write data flit from
  // cluster c to the slice since a cycle
  function automatic logic written_data(int c, longint since, output line_poison_t poison,
                                        output line_be_t be);
    foreach (log_rx_dat[i])
    if (log_rx_dat[i].cycle >= since && log_rx_dat[i].flit.src_id == node_id_t'(c) &&
        log_rx_dat[i].flit.opcode inside {DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK}) begin
      poison = log_rx_dat[i].flit.poison;
      be     = log_rx_dat[i].flit.be;
      return 1'b1;
    end
    poison = '0;
    be     = '0;
    return 1'b0;
  endfunction

  // The reader's copy of x must carry the model's poison bits and its data
  // in every other word.
  task automatic mon_read_poisoned(line_addr_t x, string what);
    line_poison_t poison;
    poison = current_poison(x);
    feature_check(poison != '0, $sformatf("%s: model line %h has no poisoned word", what, x));
    if (u_cluster.peek_state(MON_READER, x) != CS_I) run_wait(MON_READER, CMD_EVICT, x);
    run_wait(MON_READER, CMD_READ_SHARED, x);
    feature_check(u_cluster.peek_poison(MON_READER, x) == poison &&
                  same_words(u_cluster.peek_image(MON_READER, x), current_data(x), poison),
                  $sformatf("%s: line %h read with poison %b, expected %b and the model's data",
                            what, x, u_cluster.peek_poison(MON_READER, x), poison));
  endtask

  task automatic test_excl_monitor_poison();
    line_addr_t   x;
    longint       since;
    int           dwt;
    int           err;
    cmd_t         k;
    line_poison_t poison;
    line_be_t     be;
    feature_start();
    x = MON_BASE + 42'h500;

    // another LPID's poisoned writes, with DWT and through the slice
    lpid_load(MON_CLUSTER, x, MON_A, "poisoned DWT WriteNoSnpFull");
    since = cycle;
    u_cluster.push_cmd(MON_OTHER_CLUSTER, poisoned(lpid_write(REQ_WRITE_NO_SNP_FULL, x, MON_OTHER)));
    wait_quiet(5000);
    void'(downstream_count(x, REQ_WRITE_NO_SNP_FULL, since, dwt));
    feature_check(dwt == 1, $sformatf("poisoned DWT WriteNoSnpFull: %0d DWT writes, expected 1", dwt));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "poisoned DWT WriteNoSnpFull");
    mon_read_poisoned(x, "poisoned DWT WriteNoSnpFull");
    x++;

    err_write(CTRL_REG_ADDR, 32'h3);
    lpid_load(MON_CLUSTER, x, MON_A, "poisoned WriteUniquePtl");
    k             = poisoned(lpid_write(REQ_WRITE_UNIQUE_PTL, x, MON_OTHER));
    k.byte_enable = MON_PTL_BE;
    since         = cycle;
    u_cluster.push_cmd(MON_OTHER_CLUSTER, k);
    wait_quiet(5000);
    feature_check(written_data(MON_OTHER_CLUSTER, since, poison, be) && poison == MON_POISON &&
                  be == MON_PTL_BE,
                  $sformatf("poisoned WriteUniquePtl: data sent with poison %b BE %h", poison, be));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "poisoned WriteUniquePtl");
    mon_read_poisoned(x, "poisoned WriteUniquePtl");
    x++;
    err_write(CTRL_REG_ADDR, 32'h7);

    // a passing exclusive store with poisoned data clears as a passing store
    lpid_load(MON_CLUSTER, x, MON_A, "poisoned passing store");
    lpid_load(MON_OTHER_CLUSTER, x, MON_OTHER, "poisoned passing store");
    since = cycle;
    u_cluster.push_cmd(MON_OTHER_CLUSTER, poisoned(mon_store_cmd(x, MON_OTHER)));
    wait_quiet(5000);
    err = mon_store_err(MON_OTHER_CLUSTER, MON_OTHER, x, since);
    feature_check(err == int'(RESP_ERR_EXOK),
                  $sformatf("poisoned passing store: answered RespErr %0d, expected EXOK", err));
    feature_check(written_data(MON_OTHER_CLUSTER, since, poison, be) && poison == MON_POISON,
                  $sformatf("poisoned passing store: data sent with poison %b", poison));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "poisoned passing store");
    mon_read_poisoned(x, "poisoned passing store");
    x++;

    // the own LPID's poisoned write keeps the entry
    lpid_load(MON_CLUSTER, x, MON_A, "poisoned write of the own LPID");
    u_cluster.push_cmd(MON_CLUSTER, poisoned(lpid_write(REQ_WRITE_NO_SNP_FULL, x, MON_A)));
    wait_quiet(5000);
    feature_check(current_poison(x) == MON_POISON,
                  $sformatf("poisoned write of the own LPID: model poison %b", current_poison(x)));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "poisoned write of the own LPID");
    read_back(MON_READER, x, current_data(x), "poisoned write of the own LPID");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // excl_monitor_no_bytes: immediate writes with no byte enabled
  // ---------------------------------------------------------------------------

  function automatic cmd_t no_bytes(cmd_t k);
    k.no_byte_enabled = 1'b1;
    return k;
  endfunction

  // LPID A loads x, cluster c writes it with no byte enabled, and A's store
  // then passes or fails. The write must leave the line as it was.
  task automatic mon_no_bytes_case(line_addr_t x, int c, cmd_t write, logic dwt_expected,
                                   logic passes, string what);
    longint       since;
    int           dwt;
    line_t        previous;
    line_poison_t poison;
    line_be_t     be;
    lpid_load(MON_CLUSTER, x, MON_A, what);
    previous = current_data(x);
    since    = cycle;
    u_cluster.push_cmd(c, write);
    wait_quiet(5000);
    void'(downstream_count(x, REQ_WRITE_NO_SNP_PTL, since, dwt));
    feature_check(dwt == int'(dwt_expected),
                  $sformatf("%s: %0d DWT writes, expected %0d", what, dwt, dwt_expected));
    if (!dwt_expected)
      feature_check(written_data(c, since, poison, be) && be == '0,
                    $sformatf("%s: write data BE %h, expected none", what, be));
    feature_check(current_data(x) == previous && u_sub.peek(x) == previous,
                  $sformatf("%s: the line changed", what));
    lpid_store(MON_CLUSTER, x, MON_A, passes, what);
    read_back(MON_READER, x, current_data(x), what);
  endtask

  task automatic test_excl_monitor_no_bytes();
    line_addr_t x;
    longint     since;
    int          err;
    cmd_t        store;
    rsp_opcode_e last;
    feature_start();
    x = MON_BASE + 42'h540;

    // another LPID's writes, with DWT and through the slice
    mon_no_bytes_case(x, MON_OTHER_CLUSTER,
                      no_bytes(lpid_write(REQ_WRITE_NO_SNP_PTL, x, MON_OTHER)), 1'b1, 1'b0,
                      "DWT WriteNoSnpPtl with no byte enabled");
    x++;
    err_write(CTRL_REG_ADDR, 32'h3);
    mon_no_bytes_case(x, MON_OTHER_CLUSTER,
                      no_bytes(lpid_write(REQ_WRITE_UNIQUE_PTL, x, MON_OTHER)), 1'b0, 1'b0,
                      "WriteUniquePtl with no byte enabled");
    x++;
    mon_no_bytes_case(x, MON_OTHER_CLUSTER,
                      no_bytes(lpid_write(REQ_WRITE_NO_SNP_PTL, x, MON_OTHER)), 1'b0, 1'b0,
                      "WriteNoSnpPtl with no byte enabled");
    x++;

    // the own LPID's write keeps the entry
    mon_no_bytes_case(x, MON_CLUSTER, no_bytes(lpid_write(REQ_WRITE_NO_SNP_PTL, x, MON_A)), 1'b0,
                      1'b1, "WriteNoSnpPtl of the own LPID with no byte enabled");
    x++;
    err_write(CTRL_REG_ADDR, 32'h7);

    // a passing exclusive store with no byte enabled clears the others
    lpid_load(MON_CLUSTER, x, MON_A, "passing store with no byte enabled");
    lpid_load(MON_OTHER_CLUSTER, x, MON_OTHER, "passing store with no byte enabled");
    store = no_bytes(excl_cmd(REQ_WRITE_NO_SNP_PTL, x, MON_OTHER));
    since = cycle;
    u_cluster.push_cmd(MON_OTHER_CLUSTER, store);
    wait_quiet(5000);
    err = last_resp_err(MON_OTHER_CLUSTER, REQ_WRITE_NO_SNP_PTL, x, since, last);
    feature_check(err == int'(RESP_ERR_EXOK),
                  $sformatf("passing store with no byte enabled: answered RespErr %0d, expected EXOK",
                            err));
    lpid_store(MON_CLUSTER, x, MON_A, 1'b0, "passing store with no byte enabled");
    read_back(MON_READER, x, current_data(x), "passing store with no byte enabled");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // excl_monitor_retry: retried exclusives act when re-sent
  // ---------------------------------------------------------------------------

  // Class 3 reserves four trackers more than its floor, and reads of class
  // 0 held at the subordinates take every tracker class 0 may use. A
  // class-0 request then gets RetryAck, and its grant waits for the held
  // reads, while a class-3 request still has more than four trackers free
  // and is accepted at once.
  localparam int MON_FILL_HOLD  = 1500;
  localparam int MON_RETRY_WAIT = 500;

  function automatic int mon_class3_reserve();
    return reserve_floor(3) + 4;
  endfunction

  task automatic mon_fill_class0(int tag, string what);
    longint retries_before;
    int     count;
    count          = int'(INGRESS_POOL) - reserve_floor(1) - reserve_floor(2) - mon_class3_reserve();
    retries_before = u_cluster.retries_seen;
    for (int i = 0; i < count; i++) begin
      line_addr_t y;
      y = MON_BASE + 42'h800 + line_addr_t'(128 * tag + i);
      u_sub.hold_line(y, MON_FILL_HOLD);
      run(16 + i % 12, CMD_READ_SHARED, y, 4'h0);
    end
    repeat (200) @(posedge clk);
    feature_check(u_cluster.retries_seen == retries_before,
                  $sformatf("%s: %0d of the %0d class-0 fill reads retried", what,
                            u_cluster.retries_seen - retries_before, count));
  endtask

  // Cycle of the first RetryAck to cluster c since a cycle, -1 when none
  function automatic longint retry_ack_at(int c, longint since);
    foreach (log_tx_rsp[i])
    if (log_tx_rsp[i].cycle >= since && log_tx_rsp[i].flit.tgt_id == node_id_t'(c) &&
        log_tx_rsp[i].flit.opcode == RSP_RETRY_ACK)
      return log_tx_rsp[i].cycle;
    return -1;
  endfunction

  task automatic wait_retry_ack(int c, longint since, string what, output longint at);
    at = -1;
    while (at < 0 && cycle - since < MON_RETRY_WAIT) begin
      @(posedge clk);
      at = retry_ack_at(c, since);
    end
    feature_check(at >= 0, $sformatf("%s: cluster %0d got no RetryAck", what, c));
  endtask

  // Cycle of the re-send (AllowRetry 0) of cluster c on line x since a
  // cycle, -1 when none
  function automatic longint resent_at(int c, line_addr_t x, longint since);
    foreach (log_rx_req[i])
    if (log_rx_req[i].cycle >= since && log_rx_req[i].flit.src_id == node_id_t'(c) &&
        !log_rx_req[i].flit.allow_retry && log_rx_req[i].flit.addr[PA_W-1:LINE_OFFSET_W] == x)
      return log_rx_req[i].cycle;
    return -1;
  endfunction

  // Cycle of the last completion the slice sent cluster c since a cycle
  function automatic longint last_completion_at(int c, longint since);
    longint at;
    at = -1;
    foreach (log_tx_rsp[i])
    if (log_tx_rsp[i].cycle >= since && log_tx_rsp[i].flit.tgt_id == node_id_t'(c) &&
        log_tx_rsp[i].flit.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP})
      at = log_tx_rsp[i].cycle;
    return at;
  endfunction

  // The retried request of cluster retried is re-sent only after the
  // class-3 request of cluster passing has completed.
  task automatic mon_retry_order(int retried, int passing, line_addr_t x, longint since,
                                 string what);
    longint resent;
    longint passed;
    resent = resent_at(retried, x, since);
    passed = last_completion_at(passing, since);
    feature_check(retry_ack_at(passing, since) < 0,
                  $sformatf("%s: the class-3 request of cluster %0d was retried", what, passing));
    feature_check(passed >= 0 && resent > passed,
                  $sformatf("%s: re-send at %0d, the class-3 request completed at %0d", what,
                            resent, passed));
  endtask

  task automatic test_excl_monitor_retry();
    line_addr_t x;
    longint     since;
    longint     retried;
    int         err;
    cmd_t       k;
    feature_start();
    err_write(QOS_RESERVE_ADDR, 32'(mon_class3_reserve()) << 24);
    x = MON_BASE + 42'h580;

    // a retried store fails after another LPID's write accepted meanwhile
    lpid_load(MON_CLUSTER, x, MON_A, "store retried, write between");
    mon_fill_class0(0, "store retried, write between");
    since = cycle;
    u_cluster.push_cmd(MON_CLUSTER, mon_store_cmd(x, MON_A));
    wait_retry_ack(MON_CLUSTER, since, "store retried, write between", retried);
    k     = lpid_write(REQ_WRITE_NO_SNP_FULL, x, MON_OTHER);
    k.qos = 4'hC;
    u_cluster.push_cmd(MON_OTHER_CLUSTER, k);
    wait_quiet(20000);
    mon_retry_order(MON_CLUSTER, MON_OTHER_CLUSTER, x, since, "store retried, write between");
    err = mon_store_err(MON_CLUSTER, MON_A, x, since);
    feature_check(err == int'(RESP_ERR_OK),
                  $sformatf("store retried, write between: answered RespErr %0d, expected OK", err));
    read_back(MON_READER, x, current_data(x), "store retried, write between");
    x++;

    // a retried write clears nothing before its re-send
    lpid_load(MON_CLUSTER, x, MON_A, "write retried, store between");
    mon_fill_class0(1, "write retried, store between");
    since = cycle;
    u_cluster.push_cmd(MON_OTHER_CLUSTER, lpid_write(REQ_WRITE_NO_SNP_FULL, x, MON_OTHER));
    wait_retry_ack(MON_OTHER_CLUSTER, since, "write retried, store between", retried);
    k     = mon_store_cmd(x, MON_A);
    k.qos = 4'hC;
    u_cluster.push_cmd(MON_CLUSTER, k);
    wait_quiet(20000);
    mon_retry_order(MON_OTHER_CLUSTER, MON_CLUSTER, x, since, "write retried, store between");
    err = mon_store_err(MON_CLUSTER, MON_A, x, since);
    feature_check(err == int'(RESP_ERR_EXOK),
                  $sformatf("write retried, store between: answered RespErr %0d, expected EXOK", err));
    read_back(MON_READER, x, current_data(x), "write retried, store between");
    x++;

    // a retried load sets its entry only when re-sent, after the write
    mon_fill_class0(2, "load retried, write between");
    since = cycle;
    u_cluster.push_cmd(MON_CLUSTER, excl_cmd(REQ_READ_NO_SNP, x, MON_A));
    wait_retry_ack(MON_CLUSTER, since, "load retried, write between", retried);
    k     = lpid_write(REQ_WRITE_NO_SNP_FULL, x, MON_OTHER);
    k.qos = 4'hC;
    u_cluster.push_cmd(MON_OTHER_CLUSTER, k);
    wait_quiet(20000);
    mon_retry_order(MON_CLUSTER, MON_OTHER_CLUSTER, x, since, "load retried, write between");
    lpid_store(MON_CLUSTER, x, MON_A, 1'b1, "load retried, write between");
    read_back(MON_READER, x, current_data(x), "load retried, write between");

    err_write(QOS_RESERVE_ADDR, QOS_RESERVE_RESET);
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // excl_monitor_two_lines: two loads of one LPID in flight
  // ---------------------------------------------------------------------------

  // LPID A sends exclusive ReadNoSnp to x and y in the same cycle, then an
  // exclusive store to x and one to y, one after the other. The entry holds
  // exactly one of the lines, whichever order the slice took the loads in,
  // so exactly one store passes, and only its data reaches memory. The
  // requests are raw, because the reference monitor places the loads in
  // CompData order, which need not be the slice's order. The model is
  // rebased on memory afterwards.
  localparam int MON_PAIRS = 6;

  function automatic int mon_raw(req_opcode_e opcode, line_addr_t x, line_t data);
    req_flit_t r;
    r      = u_cluster.make_req(MON_CLUSTER, 0, opcode, x, 4'h0, '0, 1'b0);
    r.excl = 1'b1;
    r.lpid = lpid_t'(MON_A);
    return u_cluster.send_raw(MON_CLUSTER, r, data, '1);
  endfunction

  task automatic test_excl_monitor_two_lines();
    line_addr_t x;
    line_addr_t y;
    line_t      data_x;
    line_t      data_y;
    line_t      old_x;
    line_t      old_y;
    int         load_x;
    int         load_y;
    int         store;
    logic       pass_x;
    logic       pass_y;
    int         x_first;
    feature_start();
    x_first = 0;
    for (int pair = 0; pair < MON_PAIRS; pair++) begin
      string what;
      x      = MON_BASE + 42'h600 + line_addr_t'(2 * pair);
      y      = x + 1;
      what   = $sformatf("pair %0d", pair);
      old_x  = current_data(x);
      old_y  = current_data(y);
      data_x = random_line_value();
      data_y = random_line_value();

      u_cluster.raw_answers.delete();
      load_x = mon_raw(REQ_READ_NO_SNP, x, '0);
      load_y = mon_raw(REQ_READ_NO_SNP, y, '0);
      wait_quiet(5000);
      feature_check(load_x >= 0 && load_y >= 0 &&
                    raw_count(MON_CLUSTER, load_x, 1'b1, RESP_ERR_EXOK) == 1 &&
                    raw_count(MON_CLUSTER, load_y, 1'b1, RESP_ERR_EXOK) == 1,
                    $sformatf("%s: the loads were not both answered EXOK", what));

      u_cluster.raw_answers.delete();
      store = mon_raw(REQ_WRITE_NO_SNP_FULL, x, data_x);
      wait_quiet(5000);
      pass_x = raw_count(MON_CLUSTER, store, 1'b0, RESP_ERR_EXOK) == 1;
      feature_check(pass_x || raw_count(MON_CLUSTER, store, 1'b0, RESP_ERR_OK) == 1,
                    $sformatf("%s: store to x not answered OK or EXOK", what));
      u_cluster.raw_answers.delete();
      store = mon_raw(REQ_WRITE_NO_SNP_FULL, y, data_y);
      wait_quiet(5000);
      pass_y = raw_count(MON_CLUSTER, store, 1'b0, RESP_ERR_EXOK) == 1;
      feature_check(pass_y || raw_count(MON_CLUSTER, store, 1'b0, RESP_ERR_OK) == 1,
                    $sformatf("%s: store to y not answered OK or EXOK", what));

      $display("%s: %s: store to x %s, store to y %s", test_name, what, pass_x ? "passed" : "failed",
               pass_y ? "passed" : "failed");
      feature_check(pass_x != pass_y,
                    $sformatf("%s: %0d of the two stores passed, expected 1", what,
                              int'(pass_x) + int'(pass_y)));
      feature_check(u_sub.peek(x) == (pass_x ? data_x : old_x) &&
                    u_sub.peek(y) == (pass_y ? data_y : old_y),
                    $sformatf("%s: memory does not hold exactly the passing store's data", what));
      if (pass_x) x_first++;
      rebase(x, u_sub.peek(x), cycle);
      rebase(y, u_sub.peek(y), cycle);
      read_back(MON_READER, x, current_data(x), what);
      read_back(MON_READER, y, current_data(y), what);
    end
    $display("%s: the entry held the first line sent in %0d of %0d pairs", test_name, x_first,
             MON_PAIRS);
    feature_finish();
  endtask

  initial begin select_test("excl_monitor_clear");   test_excl_monitor_clear();   end
  initial begin select_test("excl_monitor_keep");    test_excl_monitor_keep();    end
  initial begin select_test("excl_monitor_ignored"); test_excl_monitor_ignored(); end
  initial begin select_test("excl_monitor_race");    test_excl_monitor_race();    end
  initial begin select_test("excl_monitor_reset");   test_excl_monitor_reset();   end
  initial begin select_test("excl_monitor_poison");  test_excl_monitor_poison();  end
  initial begin select_test("excl_monitor_no_bytes"); test_excl_monitor_no_bytes(); end
  initial begin select_test("excl_monitor_retry");   test_excl_monitor_retry();   end
  initial begin select_test("excl_monitor_two_lines"); test_excl_monitor_two_lines(); end
