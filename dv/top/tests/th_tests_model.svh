// =============================================================================
// th_tests_model.svh : model counterexample and review-case tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Port records of watched lines
  // ---------------------------------------------------------------------------

  typedef struct {
    longint at;
    int     target;
    int     opcode;
  } model_snoop_t;

  typedef struct {
    longint at;
    line_t  data;
  } model_write_t;

  bit           model_watch      [line_addr_t];
  model_snoop_t model_snoops     [line_addr_t] [$];
  model_write_t model_mem_writes [line_addr_t] [$];
  line_t        model_mem_last   [line_addr_t];
  longint       model_req_at     [line_addr_t] [NUM_CLUSTERS];
  resp_state_e  model_cb_resp    [NUM_CLUSTERS];
  line_be_t     model_cb_be      [NUM_CLUSTERS];
  int           model_cb_count   [NUM_CLUSTERS];
  longint       model_data_at    [NUM_CLUSTERS];

  logic         dirty_scratch;

  initial begin
    for (int c = 0; c < num_clusters; c++) begin
      model_cb_count[c] = 0;
      model_data_at[c]  = -1;
    end
  end

  task automatic model_watch_line(line_addr_t addr);
    model_watch[addr] = 1'b1;
    model_snoops[addr].delete();
    model_mem_writes[addr].delete();
    model_mem_last[addr] = u_sub.peek(addr);
    for (int c = 0; c < num_clusters; c++) model_req_at[addr][c] = -1;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      snp_flit_t s;
      req_flit_t r;
      dat_flit_t d;
      s = snp_flit_t'(tx_snp_flit);
      r = req_flit_t'(rx_req_flit);
      d = dat_flit_t'(rx_dat_flit);
      if (tx_snp_flitv && model_watch.exists(s.addr))
        model_snoops[s.addr].push_back('{at: cycle, target: int'(s.tgt_id), opcode: int'(s.opcode)});
      if (rx_req_flitv && is_cluster(r.src_id) && model_watch.exists(r.addr[PA_W-1:LINE_OFFSET_W]))
        model_req_at[r.addr[PA_W-1:LINE_OFFSET_W]][r.src_id] = cycle;
      if (rx_dat_flitv && d.opcode == DAT_COPY_BACK_WR_DATA && is_cluster(d.src_id)) begin
        model_cb_resp[d.src_id] = d.resp;
        model_cb_be[d.src_id]   = d.be;
        model_cb_count[d.src_id]++;
      end
      for (int c = 0; c < num_clusters; c++) begin
        dat_flit_t delivered;
        delivered = dat_flit_t'(dat_out_flit[c]);
        if (dat_out_valid[c] && delivered.opcode == DAT_COMP_DATA) model_data_at[c] = cycle;
      end
      foreach (model_watch[addr]) begin
        line_t now;
        now = u_sub.peek(addr);
        if (now != model_mem_last[addr]) begin
          model_mem_writes[addr].push_back('{at: cycle, data: now});
          model_mem_last[addr] = now;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // A line in the given SLC set whose SF set differs from the SLC set index,
  // so it fills SLC ways without taking SF ways of that set.
  function automatic line_addr_t slc_only_line(int set, int tag);
    return sf_line(set + int'(SLC_SETS), tag);
  endfunction

  task automatic model_delay(int c, int cycles);
    cmd_t value;
    value       = cmd(CMD_DELAY, '0);
    value.delay = cycles;
    u_cluster.push_cmd(c, value);
  endtask

  task automatic case_fail(string what);
    $fatal(1, "%s: %s", test_name, what);
  endtask

  function automatic int model_first_snoop(line_addr_t addr, int target, longint after);
    foreach (model_snoops[addr][i])
    if (model_snoops[addr][i].at > after && model_snoops[addr][i].opcode == int'(SNP_CLEAN_INVALID) &&
        (target < 0 || model_snoops[addr][i].target == target))
      return i;
    return -1;
  endfunction

  // Fill the other ways of an SLC set with clean lines. The reads run
  // together and the write-evicts one at a time, so the SLC line placed
  // before them is the least recently used.
  task automatic model_fill_slc(int set, int count, int first_tag);
    for (int t = 0; t < count; t++) run(1 + (t % 8), CMD_READ_SHARED, slc_only_line(set, first_tag + t));
    wait_quiet(20000);
    for (int t = 0; t < count; t++) begin
      run(1 + (t % 8), CMD_WRITE_EVICT_FULL, slc_only_line(set, first_tag + t));
      wait_quiet(5000);
    end
  endtask

  // Fill the other ways of an SF set with lines that clusters keep
  task automatic model_fill_sf(int set, int count, int first_tag, int first_cluster);
    for (int t = 0; t < count; t++)
    run((first_cluster + t) % num_clusters, CMD_READ_SHARED, sf_line(set, first_tag + t));
    wait_quiet(20000);
  endtask

  // Take the other ways of an SF set with reads that a slow subordinate (a
  // long +SUB_READ_MIN) holds open, so the one line left is the only victim
  task automatic model_lock_sf(int set, int count, int first_tag, int first_cluster);
    for (int t = 0; t < count; t++)
    run((first_cluster + t) % num_clusters, CMD_READ_SHARED, sf_line(set, first_tag + t));
    repeat (100) @(posedge clk);
    if (model_open_from(first_cluster, count) != count)
      case_fail($sformatf("%0d of %0d locking reads open; the test needs a long +SUB_READ_MIN",
                          model_open_from(first_cluster, count), count));
  endtask

  function automatic int model_open_from(int first_cluster, int count);
    int busy_count = 0;
    for (int t = 0; t < count; t++)
    if (!u_cluster.idle((first_cluster + t) % num_clusters)) busy_count++;
    return busy_count;
  endfunction

  task automatic model_expect_slc(line_addr_t addr, logic dirty, line_t data, string what);
    logic         held_dirty;
    line_poison_t poison;
    int           way;
    way = u_check.slc_way(addr, held_dirty);
    if (way < 0) case_fail($sformatf("%s: line %h not in the SLC", what, addr));
    if (held_dirty != dirty)
      case_fail($sformatf("%s: SLC copy of %h is %s", what, addr, held_dirty ? "dirty" : "clean"));
    if (u_check.slc_line(addr, way, poison) != data)
      case_fail($sformatf("%s: SLC copy of %h differs from the model", what, addr));
  endtask

  // Push a line out of the SLC with dirty copy-backs to its SLC set from
  // other SF sets.
  task automatic model_evict_slc(line_addr_t addr, int first_tag);
    logic dirty;
    for (int t = 0; t < conflicts && u_check.slc_way(addr, dirty) >= 0; t++)
      make_slc_dirty(24 + (t % 6), slc_only_line(u_check.slc_set_of(addr), first_tag + t));
    if (u_check.slc_way(addr, dirty) >= 0)
      case_fail($sformatf("line %h still in the SLC after %0d conflicts", addr, conflicts));
  endtask

  task automatic model_expect_memory(line_addr_t addr, string what);
    if (u_sub.peek(addr) != current_data(addr))
      case_fail($sformatf("%s: memory line %h differs from the model", what, addr));
  endtask

  // ---------------------------------------------------------------------------
  // Write-back entry and back-invalidation of one line
  // ---------------------------------------------------------------------------

  // Line X is dirty in the SLC with an old value while cluster 0 holds it UD
  // with a newer one. Both arrays of its set are full with X least recently
  // used. A copy-back into the SLC set pushes X to the write-back pool, and a
  // read miss in the SF set, delay cycles later, takes X's SF way. The old
  // value must reach memory before the back-invalidation's data. Returns 1
  // when the miss arrived before the old value was written.
  task automatic model_wb_then_bi(int set, int delay, output bit reached);
    line_addr_t x;
    line_addr_t y;
    line_addr_t z;
    line_t      old_value;
    line_t      new_value;
    int         snoop;
    int         old_at;
    int         new_at;
    x = sf_line(set, 1);
    y = sf_line(set, 60);
    z = slc_only_line(set, 50);

    make_slc_dirty(0, x);
    old_value = current_data(x);
    run(0, CMD_READ_SHARED, x);
    run(0, CMD_STORE, x);
    wait_quiet(5000);
    expect_state(0, x, CS_UD);
    new_value = current_data(x);
    model_fill_slc(set, slc_ways_of() - 1, 10);
    run(30, CMD_READ_SHARED, z);
    run(30, CMD_STORE, z);
    wait_quiet(5000);
    model_lock_sf(set, sf_ways - 1, 10, 9);

    // The locking reads and the copy-back take every tracker that class 0
    // can hold in the reduced build, so the miss is sent in class 3 to avoid
    // a RetryAck that would delay it past the write-back.
    model_watch_line(x);
    model_watch_line(y);
    run(30, CMD_WRITE_BACK_FULL, z);
    model_delay(31, delay);
    run(31, CMD_READ_SHARED, y, 4'hC);
    wait_quiet(20000);

    snoop  = model_first_snoop(x, 0, 0);
    old_at = -1;
    new_at = -1;
    foreach (model_mem_writes[x][i]) begin
      if (model_mem_writes[x][i].data == old_value && old_at < 0) old_at = i;
      if (model_mem_writes[x][i].data == new_value) new_at = i;
    end
    $display("%s: set %0d delay %0d: snoop of X %s, memory writes of X %0d (old at %0d, new at %0d)",
             test_name, set, delay, snoop >= 0 ? "seen" : "not seen", model_mem_writes[x].size(),
             old_at, new_at);
    if (new_at >= 0 && old_at > new_at)
      case_fail($sformatf("set %0d: the old SLC value of %h reached memory after the newer one",
                           set, x));
    reached = snoop >= 0 && old_at >= 0 && new_at >= 0 &&
        model_req_at[y][31] < model_mem_writes[x][old_at].at;

    if (reached && u_check.slc_way(x, dirty_scratch) < 0 && u_cluster.peek_state(0, x) == CS_I)
      model_expect_memory(x, "after the write-back and the back-invalidation");
    run_wait(2, CMD_READ_SHARED, x);
    wait_quiet(20000);
  endtask

  function automatic int slc_ways_of();
    return u_check.slc_ways;
  endfunction

  // protocol_model.rst 7.1
  task automatic test_model_wb_victim();
    bit reached;
    wait_first_credit();
    model_wb_then_bi(41, 3, reached);
    if (!reached) case_fail("the miss did not arrive while the write-back of X was in flight");
    finish();
  endtask

  // R15: the same race over several sets and miss delays
  task automatic test_r15_bi_wb_inflight();
    bit reached;
    int count;
    wait_first_credit();
    count = 0;
    for (int round = 0; round < 6; round++) begin
      model_wb_then_bi(70 + 2 * round, round, reached);
      if (reached) count++;
    end
    $display("%s: %0d of 6 rounds had the miss arrive during the write-back", test_name, count);
    if (count == 0) case_fail("no round reached the race");
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Copy-back losing its data to a snoop
  // ---------------------------------------------------------------------------

  // Cluster 1 holds X UD and writes it back while cluster 2's ReadShared,
  // sent a few cycles earlier, snoops it. Cluster 1 answers from its
  // copy-back (SnpRespData I_PD), and its CopyBackWrData must then carry
  // state I with no bytes. slc_kind: 0 no SLC copy, 1 clean copy, 2 dirty.
  task automatic model_declined_copy_back(line_addr_t x, int slc_kind, int first_tag);
    line_t value;
    int    cb_flits;
    if (slc_kind == 1) make_slc_clean(5, x);
    if (slc_kind == 2) make_slc_dirty(5, x);
    run(1, CMD_READ_SHARED, x);
    run(1, CMD_STORE, x);
    wait_quiet(5000);
    expect_state(1, x, CS_UD);
    value  = current_data(x);
    cb_flits = model_cb_count[1];

    run(2, CMD_READ_SHARED, x);
    model_delay(1, 4);
    run(1, CMD_WRITE_BACK_FULL, x);
    wait_quiet(20000);

    if (model_cb_count[1] != cb_flits + 1)
      case_fail($sformatf("%0d copy-back data flits from cluster 1", model_cb_count[1] - cb_flits));
    if (model_cb_resp[1] != RESP_I || model_cb_be[1] != '0)
      case_fail($sformatf("copy-back data Resp %0d, expected I with no bytes (snoop not first)",
                           model_cb_resp[1]));
    expect_state(1, x, CS_I);
    if (current_data(x) != value) case_fail("the model lost the owner's store");

    // the owner's value is now in the SLC (allocated or updated) or memory
    if (slc_kind == 0) begin
      run_wait(3, CMD_READ_SHARED, x);
      expect_source(3, HOME, "SLC copy filled from memory after a copy-back in state I");
    end else begin
      model_expect_slc(x, 1'b1, value, "dirty snoop data into the SLC copy");
      run_wait(3, CMD_READ_SHARED, x);
      expect_source(3, HOME, "SLC hit after the declined forward");
    end
    run_wait(3, CMD_EVICT, x);
    run_wait(2, CMD_EVICT, x);
    model_evict_slc(x, first_tag);
    model_expect_memory(x, "after the SLC copy was evicted");
    run_wait(4, CMD_READ_SHARED, x);
  endtask

  // protocol_model.rst 7.2
  task automatic test_model_cb_state_i();
    wait_first_credit();
    model_declined_copy_back(BASE + 42'h6100, 0, 100);
    finish();
  endtask

  // protocol_model.rst 7.4: dirty snoop data into a clean SLC copy
  task automatic test_model_dct_clean_slc();
    wait_first_credit();
    model_declined_copy_back(BASE + 42'h6200, 1, 100);
    finish();
  endtask

  // R16: copy-back after a snoop took the line, with no, a clean and a
  // dirty SLC copy
  task automatic test_r16_copy_back_state_i();
    wait_first_credit();
    model_declined_copy_back(BASE + 42'h6300, 0, 100);
    model_declined_copy_back(BASE + 42'h6301, 1, 200);
    model_declined_copy_back(BASE + 42'h6302, 2, 300);
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Allocating WriteBackPtl whose data arrives in state I
  // ---------------------------------------------------------------------------

  // Cluster 1 holds X UD with a few bytes stored and sends WriteBackPtl a few
  // cycles after cluster 2's request, whose snoop it answers from the
  // copy-back. Neither snooper removes cluster 1 from the SF (CleanShared
  // changes no entry, a DCT fallback keeps the owner), so the copy-back still
  // allocates on its SLC miss and then receives data with Resp I and no byte
  // enabled. The way must be filled from memory by exactly one read, after
  // the snooper has written the dirty bytes down.
  int ptl_errors = 0;

  function automatic void ptl_check(logic ok, string msg);
    if (!ok) begin
      ptl_errors++;
      $display("ERROR %s at cycle %0d: %s", test_name, cycle, msg);
    end
  endfunction

  task automatic model_ptl_state_i(line_addr_t x, logic by_read);
    line_t        value;
    line_t        old_memory;
    line_t        held;
    line_poison_t poison;
    logic         dirty;
    int           way;
    int           cb_flits;
    longint       since;
    longint       fill_from;
    int           fill_reads;
    int           all_reads;
    int           writes;
    cmd_t         snooper;
    cmd_t         back;
    string        what;
    what = by_read ? "ReadShared snoop" : "CleanShared snoop";

    make_owner_dirty(1, x);
    if (u_check.slc_way(x, dirty) >= 0) case_fail($sformatf("%s: line %h already in the SLC", what, x));
    value      = current_data(x);
    old_memory = u_sub.peek(x);
    cb_flits   = model_cb_count[1];
    u_sub.record_arrivals(1'b1);
    since = cycle;

    snooper = request_command(by_read ? REQ_READ_SHARED : REQ_CLEAN_SHARED, x);
    back    = request_command(REQ_WRITE_BACK_PTL, x);
    u_seq.expect_next(2, by_read ? "owner, DCT fallback dirty" : "dirty data", clusters(1), 1'b1);
    u_seq.expect_next(1, "allocated, merged over memory|allocated, filled from memory");
    u_cluster.run_cmd(2, snooper);
    model_delay(1, 4);
    u_cluster.run_cmd(1, back);
    wait_quiet(20000);

    // the snoop met the copy-back
    if (model_cb_count[1] != cb_flits + 1)
      case_fail($sformatf("%s: %0d copy-back data flits from cluster 1", what,
                          model_cb_count[1] - cb_flits));
    if (model_cb_resp[1] != RESP_I || model_cb_be[1] != '0)
      case_fail($sformatf("%s: copy-back data Resp %0d, expected I with no bytes", what,
                          model_cb_resp[1]));
    expect_state(1, x, CS_I);
    expect_state(2, x, by_read ? CS_SC : CS_I);
    if (current_data(x) != value) case_fail($sformatf("%s: the model lost the owner's store", what));

    // Reads that reach the subordinate after the ReadShared's CompData can
    // only be the copy-back's, because its pass follows the read's CompAck.
    fill_from = since;
    if (by_read) begin
      if (model_data_at[2] < since) case_fail($sformatf("%s: no CompData for the read", what));
      fill_from = model_data_at[2];
    end
    all_reads  = u_sub.arrivals_of(x, REQ_READ_NO_SNP, since, -1);
    fill_reads = u_sub.arrivals_of(x, REQ_READ_NO_SNP, fill_from, -1);
    writes     = u_sub.arrivals_of(x, REQ_WRITE_NO_SNP_FULL, since, -1) +
        u_sub.arrivals_of(x, REQ_WRITE_NO_SNP_PTL, since, -1);
    $display("%s: %s: %0d reads of %h at the subordinate, %0d after the snooper's data, %0d writes",
             test_name, what, all_reads, x, fill_reads, writes);
    ptl_check(fill_reads == 1,
              $sformatf("%s: %0d memory reads for the allocated way, expected 1", what,
                        fill_reads));
    ptl_check(by_read || all_reads == 1,
              $sformatf("%s: %0d memory reads of the line, expected 1", what, all_reads));
    ptl_check(u_sub.arrivals_of(x, REQ_READ_NO_SNP_SEP, since, -1) == 0,
              $sformatf("%s: ReadNoSnpSep for the line", what));
    ptl_check(writes == 1,
              $sformatf("%s: %0d writes of the line, expected the snooper's one", what, writes));
    ptl_check(u_sub.peek(x) == value,
              $sformatf("%s: memory line %h differs from the model", what, x));

    // The allocated way holds the line, and the next read hits it. The port
    // quiet point can come before the fill reaches the data bank, so the
    // array is read later.
    repeat (200) @(posedge clk);
    way = u_check.slc_way(x, dirty);
    ptl_check(way >= 0, $sformatf("%s: no SLC way allocated for %h", what, x));
    if (way >= 0) held = u_check.slc_line(x, way, poison);
    if (way >= 0 && held != value) begin
      int differ;
      differ = 0;
      for (int b = 0; b < 64; b++) if (held[8*b+:8] != value[8*b+:8]) differ++;
      ptl_check(1'b0, $sformatf("%s: allocated way of %h (%s) differs from the model in %0d bytes%s",
                                what, x, dirty ? "dirty" : "clean", differ,
                                held == old_memory ? ", and holds the line from before the store" :
                                held == '0 ? ", and holds zeros" : ""));
    end
    since = cycle;
    run_wait(3, CMD_READ_SHARED, x);
    ptl_check(u_cluster.last_data_src[3] == HOME,
              $sformatf("%s: read after the copy-back served by node %0d", what,
                        u_cluster.last_data_src[3]));
    ptl_check(u_sub.arrivals_of(x, REQ_READ_NO_SNP, since, -1) == 0,
              $sformatf("%s: the read after the copy-back went to memory", what));
    u_sub.record_arrivals(1'b0);
  endtask

  task automatic test_cb_ptl_state_i();
    wait_first_credit();
    model_ptl_state_i(BASE + 42'h6A00, 1'b0);
    model_ptl_state_i(BASE + 42'h6A01, 1'b1);
    if (ptl_errors != 0) case_fail($sformatf("%0d check(s) failed", ptl_errors));
    u_check.check_memory_image();
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Back-invalidation of a dirty line with a clean SLC copy
  // ---------------------------------------------------------------------------

  // Cluster 1 holds X UD over a clean SLC copy. New lines of X's SF set are
  // read until X is chosen as victim. The victim flow must write cluster 1's
  // data into the SLC copy and mark it dirty.
  task automatic model_bi_into_clean(int set);
    line_addr_t x;
    line_t      value;
    int         tag;
    x = sf_line(set, 1);
    make_slc_clean(5, x);
    run(1, CMD_READ_SHARED, x);
    run(1, CMD_STORE, x);
    wait_quiet(5000);
    value = current_data(x);
    model_fill_sf(set, sf_ways - 1, 10, 8);
    // The SF victim is pseudo-random among the unlocked ways, so each read
    // picks X with probability 1/SF_WAYS. Reads go on until X is chosen, up
    // to 8 x SF_WAYS, which misses X with probability below 1e-3.
    tag = 100;
    while (u_cluster.peek_state(1, x) != CS_I && tag < 100 + 8 * sf_ways) begin
      run(8 + (tag % 16), CMD_READ_SHARED, sf_line(set, tag));
      wait_quiet(5000);
      tag++;
    end
    if (u_cluster.peek_state(1, x) != CS_I)
      case_fail($sformatf("line %h never chosen as SF victim", x));
    model_expect_slc(x, 1'b1, value, "back-invalidation data into the clean SLC copy");
    model_evict_slc(x, 200);
    model_expect_memory(x, "after the SLC copy was evicted");
    run_wait(2, CMD_READ_SHARED, x);
  endtask

  // protocol_model.rst 7.5
  task automatic test_model_bi_clean_slc();
    wait_first_credit();
    model_bi_into_clean(45);
    finish();
  endtask

  // R19: DCT fallback and back-invalidation returning dirty data into a
  // clean SLC copy, then eviction
  task automatic test_r19_dirty_into_clean();
    wait_first_credit();
    model_declined_copy_back(BASE + 42'h6400, 1, 300);
    model_bi_into_clean(47);
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Woken requests in a full SF set
  // ---------------------------------------------------------------------------

  // X is dirty in the SLC and held by cluster 1. The other ways of X's SF set
  // are taken by reads held open by a slow subordinate (the test runs with a
  // long +SUB_READ_MIN). A WriteUniqueFull to X is followed at once by the
  // given requests to X. Every one must complete while the other ways are
  // still locked, because a woken pass allocates the way its chain records.
  task automatic model_woken_chain(int set, cmd_kind_e kinds[$]);
    line_addr_t x;
    longint     start;
    int         done;
    x = sf_line(set, 1);
    make_slc_dirty(0, x);
    run_wait(1, CMD_READ_SHARED, x);
    for (int t = 0; t < sf_ways - 1; t++) run(8 + t, CMD_READ_SHARED, sf_line(set, 10 + t));
    repeat (200) @(posedge clk);
    if (model_fillers_open(sf_ways - 1) != sf_ways - 1)
      case_fail($sformatf("%0d filler reads open, expected %0d", model_fillers_open(sf_ways - 1),
                           sf_ways - 1));

    run(2, CMD_WRITE_UNIQUE_FULL, x);
    foreach (kinds[i]) run(3 + i, kinds[i], x);
    start = cycle;
    done  = 0;
    while (done < kinds.size() + 1) begin
      @(posedge clk);
      done = u_cluster.idle(2) ? 1 : 0;
      foreach (kinds[i]) if (u_cluster.idle(3 + i)) done++;
      if (model_fillers_open(sf_ways - 1) < sf_ways - 1)
        case_fail($sformatf("the chain on %h waited for the filler reads (%0d of %0d done)", x,
                             done, kinds.size() + 1));
      if (cycle - start > 20000) case_fail("the chain did not complete");
    end
    $display("%s: chain of %0d on %h done in %0d cycles with %0d filler reads open", test_name,
             kinds.size() + 1, x, cycle - start, model_fillers_open(sf_ways - 1));
    wait_quiet(20000);
    if (kinds[kinds.size()-1] == CMD_READ_UNIQUE &&
        !cs_unique(u_cluster.peek_state(3 + kinds.size() - 1, x)))
      case_fail("ReadUnique ended without a unique copy");
  endtask

  function automatic int model_fillers_open(int count);
    int busy_count = 0;
    for (int t = 0; t < count; t++) if (!u_cluster.idle(8 + t)) busy_count++;
    return busy_count;
  endfunction

  // protocol_model.rst 7.3
  task automatic test_model_woken_ru();
    cmd_kind_e kinds[$];
    wait_first_credit();
    kinds.push_back(CMD_READ_UNIQUE);
    model_woken_chain(43, kinds);
    finish();
  endtask

  // R18: three requests on one line in a full SF set
  task automatic test_r18_chain_full_set();
    cmd_kind_e kinds[$];
    wait_first_credit();
    kinds.push_back(CMD_READ_UNIQUE);
    kinds.push_back(CMD_READ_SHARED);
    model_woken_chain(44, kinds);
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Owner completing while a waiter is in the pipeline
  // ---------------------------------------------------------------------------

  // The owner is a DMT read with a fixed subordinate latency (the test sets
  // +SUB_READ_MIN and +SUB_READ_MAX equal). A second request to the line is
  // sent at every offset across the owner's release, so one of them reaches
  // P1 the cycle before the owner frees.
  task automatic test_model_owner_release();
    line_addr_t lines[$];
    int         latency;
    if (!$value$plusargs("SUB_READ_MIN=%d", latency)) latency = 60;
    wait_first_credit();
    for (int offset = 0; offset < 48; offset++) begin
      line_addr_t x;
      x = BASE + 42'h6500 + line_addr_t'(offset);
      lines.push_back(x);
      run(0, CMD_READ_SHARED, x);
      model_delay(1 + (offset % 4), latency - 16 + offset);
      run(1 + (offset % 4), (offset % 2) ? CMD_READ_UNIQUE : CMD_WRITE_UNIQUE_FULL, x);
      wait_quiet(5000);
    end
    foreach (lines[i]) run(8 + (i % 8), CMD_READ_SHARED, lines[i]);
    wait_quiet(20000);
    foreach (lines[i]) run(16 + (i % 8), CMD_READ_UNIQUE, lines[i]);
    wait_quiet(20000);
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Resource released while a pass parks
  // ---------------------------------------------------------------------------

  // Every way of an SF set is locked by a DMT read with a fixed latency, and
  // a read of one more line of the set arrives at every offset across their
  // release. It must complete with no further traffic.
  task automatic test_model_park_release();
    int latency;
    if (!$value$plusargs("SUB_READ_MIN=%d", latency)) latency = 60;
    wait_first_credit();
    for (int offset = 0; offset < 24; offset++) begin
      int set;
      set = 48 + offset;
      for (int t = 0; t < sf_ways; t++) run(t, CMD_READ_SHARED, sf_line(set, 10 + t));
      model_delay(16 + (offset % 8), latency - 12 + offset);
      run(16 + (offset % 8), CMD_READ_SHARED, sf_line(set, 40));
      wait_quiet(5000);
      if (u_cluster.peek_state(16 + (offset % 8), sf_line(set, 40)) == CS_I)
        case_fail($sformatf("offset %0d: the read of the extra line left no copy", offset));
    end
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Waiters behind a write-back entry
  // ---------------------------------------------------------------------------

  // Line X is dirty in the SLC and held clean by cluster 1, and both arrays
  // of its set are full with X least recently used. A copy-back into the SLC
  // set sends X to the write-back pool while X stays in the SF, reads of X
  // wait behind the entry, and a miss to a new line of the SF set follows.
  // No snoop of X may be sent after the miss arrived and before the reads of
  // X complete. Returns 1 when the miss arrived while X's write-back was
  // still open (before the old value reached memory).
  task automatic model_wb_waiters(int set, int waiters, int delay, output bit reached);
    line_addr_t x;
    line_addr_t w;
    line_addr_t z;
    longint     miss_at;
    longint     reads_done_at;
    int         written;
    x = sf_line(set, 1);
    w = sf_line(set, 60);
    z = slc_only_line(set, 50);

    make_slc_dirty(0, x);
    run_wait(1, CMD_READ_SHARED, x);
    model_fill_slc(set, slc_ways_of() - 1, 10);
    run(30, CMD_READ_SHARED, z);
    run(30, CMD_STORE, z);
    wait_quiet(5000);
    model_lock_sf(set, sf_ways - 1, 10, 9);

    // Class 0 is full after the copy-back in the reduced build, so the
    // waiters and the miss are sent in class 3 to avoid RetryAcks.
    model_watch_line(x);
    model_watch_line(w);
    run(30, CMD_WRITE_BACK_FULL, z);
    for (int i = 0; i < waiters; i++) begin
      model_delay(2 + i, 1 + i);
      run(2 + i, CMD_READ_SHARED, x, 4'hC);
    end
    model_delay(31, delay);
    run(31, CMD_READ_SHARED, w, 4'hC);

    reads_done_at = -1;
    while (reads_done_at < 0) begin
      bit all;
      @(posedge clk);
      all = 1'b1;
      for (int i = 0; i < waiters; i++) all &= u_cluster.peek_state(2 + i, x) != CS_I;
      if (all) reads_done_at = cycle;
      if (cycle > watchdog_limit - 10) case_fail("reads of X never completed");
    end
    wait_quiet(20000);

    miss_at = model_req_at[w][31];
    written = model_mem_writes[x].size();
    reached = miss_at >= 0 && written > 0 && miss_at < model_mem_writes[x][0].at;
    $display("%s: set %0d delay %0d: miss at %0d, X written at %0d, reads of X done at %0d", test_name,
             set, delay, miss_at, written > 0 ? model_mem_writes[x][0].at : -1, reads_done_at);
    foreach (model_snoops[x][i])
    if (model_snoops[x][i].opcode == int'(SNP_CLEAN_INVALID) && model_snoops[x][i].at > miss_at &&
        model_snoops[x][i].at < reads_done_at)
      case_fail($sformatf(
                 "set %0d: snoop %0h of X to cluster %0d at cycle %0d while reads of X waited",
                 set,
                 model_snoops[x][i].opcode,
                 model_snoops[x][i].target,
                 model_snoops[x][i].at
                 ));
  endtask

  // protocol_model.rst 7.8
  task automatic test_model_wb_waiter();
    bit reached;
    wait_first_credit();
    u_check.start_sf_random_check();
    model_wb_waiters(46, 1, 4, reached);
    if (!reached) case_fail("the miss did not arrive while X was in the write-back pool");
    finish();
  endtask

  // The write-back entry's SF way record: several waiters and miss delays
  task automatic test_wb_way_record();
    bit reached;
    int count;
    wait_first_credit();
    u_check.start_sf_random_check();
    count = 0;
    for (int round = 0; round < 6; round++) begin
      model_wb_waiters(90 + 2 * round, 1 + (round % 3), 2 + round, reached);
      if (reached) count++;
    end
    $display("%s: %0d of 6 rounds had the miss arrive during the write-back", test_name, count);
    if (count == 0) case_fail("no round reached the write-back window");
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Last free tracker and retry credits
  // ---------------------------------------------------------------------------

  // Per-request retry record at the ports: first RetryAck, and the re-sent
  // request with AllowRetry clear.
  longint model_retry_at    [NUM_CLUSTERS] [256];
  int     model_resent      [NUM_CLUSTERS] [256];
  longint model_retry_count;
  longint model_resend_count;
  longint model_retry_worst [NUM_QOS_CLASSES];

  initial begin
    for (int c = 0; c < num_clusters; c++)
    for (int t = 0; t < txn_ids; t++) model_retry_at[c][t] = -1;
    for (int k = 0; k < NUM_QOS_CLASSES; k++) model_retry_worst[k] = 0;
    model_retry_count  = 0;
    model_resend_count = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      rsp_flit_t a;
      req_flit_t r;
      a = rsp_flit_t'(tx_rsp_flit);
      r = req_flit_t'(rx_req_flit);
      if (tx_rsp_flitv && a.opcode == RSP_RETRY_ACK && is_cluster(a.tgt_id)) begin
        model_retry_count++;
        if (model_retry_at[a.tgt_id][a.txn_id] < 0) model_retry_at[a.tgt_id][a.txn_id] = cycle;
      end
      if (rx_req_flitv && is_cluster(r.src_id) && !r.allow_retry) begin
        longint waited;
        if (model_retry_at[r.src_id][r.txn_id] < 0)
          $fatal(1, "%s: cluster %0d re-sent TxnID %0h without a RetryAck", test_name, r.src_id,
                 r.txn_id);
        waited = cycle - model_retry_at[r.src_id][r.txn_id];
        if (waited > model_retry_worst[r.qos[3:2]]) model_retry_worst[r.qos[3:2]] = waited;
        model_retry_at[r.src_id][r.txn_id] = -1;
        model_resend_count++;
      end
    end
  end

  function automatic int model_retries_open();
    int count = 0;
    for (int c = 0; c < num_clusters; c++)
    for (int t = 0; t < txn_ids; t++) if (model_retry_at[c][t] >= 0) count++;
    return count;
  endfunction

  // SF sets full of dirty lines, then every cluster misses in them with a
  // slow subordinate, so victim flows need trackers while the ingress pool
  // is exhausted.
  task automatic test_model_last_tracker();
    wait_first_credit();
    for (int set = 0; set < 2; set++)
    for (int t = 0; t < sf_ways; t++) begin
      run(t + 16 * set, CMD_READ_SHARED, sf_line(52 + set, 10 + t));
      run(t + 16 * set, CMD_STORE, sf_line(52 + set, 10 + t));
    end
    wait_quiet(20000);
    for (int round = 0; round < 3; round++)
    for (int c = 0; c < num_clusters; c++)
    run(c, (c % 3 == 0) ? CMD_WRITE_UNIQUE_FULL : CMD_READ_SHARED,
        sf_line(52 + (c % 2), 100 + round * 32 + c));
    wait_quiet(60000);
    if (model_retry_count == 0) case_fail("no RetryAck, so the tracker pool never ran out");
    if (model_retries_open() != 0) case_fail("a retried request was never re-sent");
    $display("%s: %0d RetryAcks, %0d re-sent requests", test_name, model_retry_count,
             model_resend_count);
    finish();
  endtask

  // Every ingress tracker busy: RetryAck, then PCrdGrant and an accepted
  // re-send with AllowRetry clear for every retried request.
  task automatic test_model_retry_credit();
    wait_first_credit();
    saturate(8, 8192);
    wait_quiet(60000);
    if (model_retry_count == 0) case_fail("no RetryAck under saturation");
    if (model_retries_open() != 0)
      case_fail($sformatf("%0d retried requests never re-sent", model_retries_open()));
    if (model_resend_count != u_cluster.grants_seen)
      case_fail($sformatf("%0d re-sent requests for %0d PCrdGrants", model_resend_count,
                           u_cluster.grants_seen));
    $display("%s: %0d RetryAcks, %0d re-sent, longest wait per class %0d %0d %0d %0d cycles",
             test_name, model_retry_count, model_resend_count, model_retry_worst[0],
             model_retry_worst[1], model_retry_worst[2], model_retry_worst[3]);
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Downstream TxnID reuse
  // ---------------------------------------------------------------------------

  // A downstream TxnID is in use from the request until the subordinate's
  // last response, and for DMT until the requester's CompAck to the slice.
  // Reads owe CompData (unless DMT or Sep) and ReadReceipt, writes owe Comp
  // or CompDBIDResp.
  int model_down_owed [256];

  initial begin
    for (int t = 0; t < txn_ids; t++) model_down_owed[t] = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < txn_ids; t++) model_down_owed[t] = 0;
    end else begin
      req_flit_t q;
      rsp_flit_t r;
      dat_flit_t d;
      q = req_flit_t'(tx_req_flit);
      r = rsp_flit_t'(rx_rsp_flit);
      d = dat_flit_t'(rx_dat_flit);
      if (rx_rsp_flitv && r.txn_id >= MEM_TXN_BASE && model_down_owed[r.txn_id] > 0 &&
          (r.opcode inside {RSP_READ_RECEIPT, RSP_COMP, RSP_COMP_DBID_RESP, RSP_COMP_ACK}))
        model_down_owed[r.txn_id]--;
      if (rx_dat_flitv && d.opcode == DAT_COMP_DATA && is_subordinate(d.src_id) &&
          d.txn_id >= MEM_TXN_BASE && model_down_owed[d.txn_id] > 0)
        model_down_owed[d.txn_id]--;
      if (tx_req_flitv && q.txn_id >= MEM_TXN_BASE) begin
        if (model_down_owed[q.txn_id] > 0)
          $fatal(1, "%s: downstream TxnID %0h reused with %0d responses still owed", test_name,
                 q.txn_id, model_down_owed[q.txn_id]);
        case (q.opcode)
          REQ_READ_NO_SNP:
          model_down_owed[q.txn_id] = (q.return_nid == HOME) ? 2 : (q.exp_comp_ack ? 2 : 1);
          REQ_READ_NO_SNP_SEP: model_down_owed[q.txn_id] = 1;
          REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL: model_down_owed[q.txn_id] = 1;
          default: model_down_owed[q.txn_id] = 0;
        endcase
      end
    end
  end

  // R17: trackers and downstream entries reused back to back while
  // subordinates still owe ReadReceipt and Comp
  task automatic test_r17_txn_reuse();
    wait_first_credit();
    for (int round = 0; round < 6; round++) begin
      for (int c = 0; c < num_clusters; c++)
      for (int i = 0; i < 4; i++)
      run(c, (i == 3) ? CMD_WRITE_UNIQUE_FULL : CMD_READ_SHARED,
          BASE + 42'h20000 + line_addr_t'(round * 256 + c * 8 + i));
      wait_quiet(40000);
    end
    for (int t = 0; t < txn_ids; t++)
    if (model_down_owed[t] != 0)
      case_fail($sformatf("downstream TxnID %0h ends with %0d responses owed", t,
                           model_down_owed[t]));
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Copy-backs of every kind under set conflicts
  // ---------------------------------------------------------------------------

  // Clusters write back, write clean, write evict and evict lines of a few
  // SF sets with more lines than ways, and of one SLC set from other SF sets,
  // while the SF superset is checked at random cycles.
  longint     copy_back_left;
  line_addr_t copy_back_pool[$];

  function automatic void copy_back_issue(int c);
    line_addr_t addr;
    cstate_e    s;
    int         roll;
    logic       held;
    if (u_cluster.cmd_q[c].size() != 0 || u_cluster.active_txns[c] >= 4) return;
    // Up to four draws, keeping the first line held dirty, else the first
    // held at all, so that held lines are stored to and written back before
    // other clusters snoop them away.
    held = 1'b0;
    for (int draw = 0; draw < 4; draw++) begin
      line_addr_t drawn;
      drawn = copy_back_pool[$urandom_range(copy_back_pool.size() - 1, 0)];
      if (cs_dirty(u_cluster.peek_state(c, drawn))) begin
        addr = drawn;
        break;
      end
      if (draw == 0 || (!held && u_cluster.peek_state(c, drawn) != CS_I)) begin
        addr = drawn;
        held = u_cluster.peek_state(c, drawn) != CS_I;
      end
    end
    if (u_cluster.line_busy(c, addr)) return;
    s    = u_cluster.peek_state(c, addr);
    roll = $urandom_range(99, 0);
    case (s)
      CS_I: begin
        if (roll < 60) u_cluster.push_cmd(c, cmd(CMD_READ_SHARED, addr));
        else u_cluster.push_cmd(c, cmd(CMD_READ_UNIQUE, addr));
      end
      CS_UC: begin
        if (roll < 35) u_cluster.push_cmd(c, cmd(CMD_STORE, addr));
        else if (roll < 60) u_cluster.push_cmd(c, cmd(CMD_WRITE_EVICT_FULL, addr));
        else if (roll < 85) u_cluster.run_cmd(c, request_command(REQ_WRITE_EVICT_OR_EVICT, addr));
        else u_cluster.push_cmd(c, cmd(CMD_EVICT, addr));
      end
      CS_SC: begin
        if (roll < 40) u_cluster.push_cmd(c, cmd(CMD_WRITE_EVICT_FULL, addr));
        else if (roll < 70) u_cluster.run_cmd(c, request_command(REQ_WRITE_EVICT_OR_EVICT, addr));
        else u_cluster.push_cmd(c, cmd(CMD_READ_UNIQUE, addr));
      end
      default: begin
        if (roll < 40) u_cluster.push_cmd(c, cmd(CMD_WRITE_BACK_FULL, addr));
        else if (roll < 75) u_cluster.run_cmd(c, request_command(REQ_WRITE_CLEAN_FULL, addr));
        else if (s == CS_UD) u_cluster.push_cmd(c, cmd(CMD_STORE, addr));
        else u_cluster.push_cmd(c, cmd(CMD_WRITE_BACK_FULL, addr));
      end
    endcase
    if (copy_back_left > 0) copy_back_left--;
  endfunction

  always @(posedge clk) begin
    if (rst_n && copy_back_left > 0) for (int c = 0; c < num_clusters; c++) copy_back_issue(c);
  end

  task automatic test_copy_back_conflicts();
    longint requests;
    if (!$value$plusargs("REQUESTS=%d", requests)) requests = 3000;
    for (int set = 0; set < 3; set++)
    for (int t = 0; t < sf_ways + 8; t++) copy_back_pool.push_back(sf_line(60 + set, 1 + t));
    for (int t = 0; t < slc_ways_of() + 8; t++) copy_back_pool.push_back(slc_only_line(60, 1 + t));
    wait_first_credit();
    u_check.start_sf_random_check();
    copy_back_left = requests;
    while (copy_back_left > 0) @(posedge clk);
    wait_quiet(100000);
    u_check.check_sf_superset();
    u_check.check_memory_image();
    $display("%s: %0d random-cycle SF checks, %0d excused, WriteBackFull %0d WriteCleanFull %0d WriteEvictFull %0d WriteEvictOrEvict %0d",
             test_name, u_check.sf_random_checks, u_check.sf_random_excused,
             u_cluster.opcode_sent[int'(REQ_WRITE_BACK_FULL)],
             u_cluster.opcode_sent[int'(REQ_WRITE_CLEAN_FULL)],
             u_cluster.opcode_sent[int'(REQ_WRITE_EVICT_FULL)],
             u_cluster.opcode_sent[int'(REQ_WRITE_EVICT_OR_EVICT)]);
    if (u_check.sf_random_checks == 0) case_fail("no random-cycle SF check ran");
    if (u_cluster.opcode_sent[int'(REQ_WRITE_CLEAN_FULL)] == 0 ||
        u_cluster.opcode_sent[int'(REQ_WRITE_EVICT_OR_EVICT)] == 0 ||
        u_cluster.opcode_sent[int'(REQ_WRITE_EVICT_FULL)] == 0 ||
        u_cluster.opcode_sent[int'(REQ_WRITE_BACK_FULL)] == 0)
      case_fail("a copy-back kind was never sent");
    read_back_all();
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Write answered with an error, then tracker reuse
  // ---------------------------------------------------------------------------

  // Each round sends writes whose bytes must never land: a WriteUniqueFull
  // with Size 32 (malformed, so the error responder takes and drops its data)
  // and write-data requests that the slice answers with an error or performs
  // on a line that is never read. Then more flows than there are trackers
  // run on other lines, every read checked by the model.
  task automatic test_err_write_reuse();
    line_t     poison_bytes;
    int        answers;
    req_flit_t r;
    wait_first_credit();
    for (int w = 0; w < int'(LINE_BITS) / 32; w++) poison_bytes[w*32+:32] = 32'hEEEE_EEEE;
    for (int round = 0; round < 3; round++) begin
      line_addr_t dump;
      dump    = BASE + 42'h7F00 + line_addr_t'(round);
      answers = u_cluster.raw_answers.size();

      r              = '0;
      r.opcode       = REQ_WRITE_UNIQUE_FULL;
      r.size         = SIZE_32;
      r.addr         = {dump, 6'b0};
      r.allow_retry  = 1'b1;
      r.snp_attr     = 1'b1;
      if (u_cluster.send_raw(round, r, poison_bytes, '1) < 0) case_fail("no free TxnID");
      r.opcode = REQ_WRITE_UNIQUE_FULL_STASH;
      r.size   = SIZE_64;
      if (u_cluster.send_raw(round + 4, r, poison_bytes, '1) < 0) case_fail("no free TxnID");
      r.opcode = REQ_ATOMIC_STORE_ADD;
      r.size   = SIZE_8;
      if (u_cluster.send_raw(round + 8, r, poison_bytes, line_be_t'(8'hFF)) < 0)
        case_fail("no free TxnID");
      wait_quiet(20000);

      for (int i = answers; i < u_cluster.raw_answers.size(); i++)
      $display("%s: round %0d cluster %0d answer opcode %0h RespErr %0d DBID %0h", test_name, round,
               u_cluster.raw_answers[i].cluster, u_cluster.raw_answers[i].opcode,
               u_cluster.raw_answers[i].resp_err, u_cluster.raw_answers[i].dbid);
      for (int i = answers; i < u_cluster.raw_answers.size(); i++)
      if (u_cluster.raw_answers[i].cluster == round && !u_cluster.raw_answers[i].is_data &&
          !(u_cluster.raw_answers[i].opcode == 5'(RSP_COMP_DBID_RESP) &&
            u_cluster.raw_answers[i].resp_err == RESP_ERR_NDERR &&
            u_cluster.raw_answers[i].dbid == ERR_DBID))
        case_fail("malformed write not answered with CompDBIDResp NDERR DBID 0xFF");

      // more flows than trackers, reads and partial writes, all checked
      for (int i = 0; i < 2 * int'(NUM_TRACKERS); i++) begin
        line_addr_t x;
        x = BASE + 42'h7000 + line_addr_t'(round * 256 + (i % 48));
        if (i % 5 == 4) u_cluster.run_cmd(12 + (i % 16), request_command(REQ_WRITE_UNIQUE_PTL, x));
        else run(12 + (i % 16), CMD_READ_SHARED, x);
        if (i % 16 == 15) wait_quiet(20000);
      end
      wait_quiet(20000);
      for (int i = 0; i < 48; i++)
      run(28 + (i % 4), CMD_READ_SHARED, BASE + 42'h7000 + line_addr_t'(round * 256 + i));
      wait_quiet(20000);
    end
    if (reads_checked < 3 * int'(NUM_TRACKERS)) case_fail($sformatf("%0d reads checked", reads_checked));
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Two back-invalidations of one line on one tracker
  // ---------------------------------------------------------------------------

  // One back-invalidation fan-out of the watched line, as seen at the ports
  typedef struct {
    int     tracker;
    longint first_snoop;
    longint last_answer;
    longint named_before;
    int     open_snoops;
    logic   dirty;
    logic   written;
  } twice_flow_t;

  // The sequence checker closes a finished slice flow after 5,000 quiet
  // cycles. The second fan-out must come sooner to find the first one open.
  localparam longint TWICE_WINDOW = 5000;
  localparam int     TWICE_SIDE_SET = 100;

  line_addr_t  twice_line;
  logic        twice_on = 1'b0;
  twice_flow_t twice_flows  [$];
  longint      twice_passes [$];
  longint      twice_named  [NUM_TRACKERS];

  initial begin
    for (int k = 0; k < int'(NUM_TRACKERS); k++) twice_named[k] = -1;
  end

  function automatic logic twice_names_dbid(rsp_opcode_e op);
    return op inside {RSP_COMP, RSP_COMP_DBID_RESP, RSP_DBID_RESP, RSP_DBID_RESP_ORD,
                      RSP_RESP_SEP_DATA, RSP_COMP_CMO, RSP_PERSIST, RSP_COMP_PERSIST,
                      RSP_COMP_STASH_DONE, RSP_STASH_DONE};
  endfunction

  // Tracker index seen in a flit other than a snoop, answer or write down of
  // the watched fan-out
  function automatic void twice_name(int k);
    if (k >= 0 && k < int'(NUM_TRACKERS)) twice_named[k] = cycle;
  endfunction

  function automatic int twice_open_flow(int k);
    int last;
    last = twice_flows.size() - 1;
    if (last >= 0 && twice_flows[last].tracker == k) return last;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && twice_on) begin
      snp_flit_t s;
      req_flit_t rq;
      req_flit_t down;
      rsp_flit_t ra;
      rsp_flit_t rt;
      dat_flit_t da;
      dat_flit_t dt;
      int        i;
      s    = snp_flit_t'(tx_snp_flit);
      rq   = req_flit_t'(rx_req_flit);
      down = req_flit_t'(tx_req_flit);
      ra   = rsp_flit_t'(rx_rsp_flit);
      rt   = rsp_flit_t'(tx_rsp_flit);
      da   = dat_flit_t'(rx_dat_flit);
      dt   = dat_flit_t'(tx_dat_flit);

      // passes on the line
      if (rx_req_flitv && is_cluster(rq.src_id) && rq.addr[PA_W-1:LINE_OFFSET_W] == twice_line)
        twice_passes.push_back(cycle);

      // snoops
      if (tx_snp_flitv) begin
        if (s.fwd_nid == HOME && s.addr == twice_line && s.opcode == SNP_CLEAN_INVALID) begin
          i = twice_open_flow(int'(s.txn_id));
          if (i < 0 || twice_flows[i].open_snoops == 0) begin
            twice_flows.push_back('{tracker: int'(s.txn_id), first_snoop: cycle, last_answer: -1,
                                    named_before: twice_named[s.txn_id], open_snoops: 0,
                                    dirty: 1'b0, written: 1'b0});
            i = twice_flows.size() - 1;
          end
          twice_flows[i].open_snoops++;
        end else twice_name(int'(s.txn_id));
      end

      // snoop answers and data to the slice
      if (rx_rsp_flitv && is_cluster(ra.src_id)) begin
        i = twice_open_flow(int'(ra.txn_id));
        if (ra.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED} && i >= 0 &&
            twice_flows[i].open_snoops > 0) begin
          twice_flows[i].open_snoops--;
          twice_flows[i].last_answer = cycle;
        end else twice_name(int'(ra.txn_id));
      end
      if (rx_dat_flitv && is_cluster(da.src_id)) begin
        i = twice_open_flow(int'(da.txn_id));
        if (da.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL} && i >= 0 &&
            twice_flows[i].open_snoops > 0) begin
          twice_flows[i].open_snoops--;
          twice_flows[i].last_answer = cycle;
          if (da.resp == RESP_I_PD || da.opcode == DAT_SNP_RESP_DATA_PTL) twice_flows[i].dirty = 1'b1;
        end else twice_name(int'(da.txn_id));
      end

      // responses and data from the slice
      if (tx_rsp_flitv && is_cluster(rt.tgt_id) && twice_names_dbid(rt.opcode))
        twice_name(int'(rt.dbid));
      if (tx_dat_flitv && is_cluster(dt.tgt_id) && dt.opcode == DAT_COMP_DATA) twice_name(int'(dt.dbid));

      // downstream requests owned by a tracker
      if (tx_req_flitv && down.return_nid == HOME) begin
        i = twice_open_flow(int'(down.return_txn_id));
        if (down.opcode == REQ_WRITE_NO_SNP_FULL && down.addr[PA_W-1:LINE_OFFSET_W] == twice_line &&
            down.qos == 4'hF && i >= 0)
          twice_flows[i].written = 1'b1;
        else twice_name(int'(down.return_txn_id));
      end
    end
  end

  // Whether two fan-outs of the line ran on one tracker, the first answered
  // clean and the second with dirty data written down, with a pass on the
  // line between them and no other use of the tracker seen at the ports
  function automatic logic twice_reached();
    for (int i = 0; i + 1 < twice_flows.size(); i++) begin
      twice_flow_t first;
      twice_flow_t second;
      logic        pass_between;
      first  = twice_flows[i];
      second = twice_flows[i+1];
      pass_between = 1'b0;
      foreach (twice_passes[p])
      if (twice_passes[p] > first.last_answer && twice_passes[p] < second.first_snoop)
        pass_between = 1'b1;
      if (first.tracker == second.tracker && !first.dirty && !first.written &&
          first.last_answer >= 0 && second.dirty && second.written && pass_between &&
          second.named_before < first.first_snoop &&
          second.first_snoop - first.last_answer < TWICE_WINDOW)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void twice_report(int round);
    foreach (twice_flows[i])
    $display("%s: round %0d line %h fan-out on tracker %0d snoop %0d answer %0d dirty %0b written %0b tracker last named %0d",
             test_name, round, twice_line, twice_flows[i].tracker, twice_flows[i].first_snoop,
             twice_flows[i].last_answer, twice_flows[i].dirty, twice_flows[i].written,
             twice_flows[i].named_before);
  endfunction

  // Take every other way of the SF set with reads that the subordinate holds
  // open (the test sets +SUB_READ_MIN), then read one more line of the set,
  // so the watched line is the only victim.
  task automatic twice_force_victim(int set, int first_tag, int holder);
    int open_reads;
    for (int t = 0; t < sf_ways - 1; t++) run(8 + t, CMD_READ_SHARED, sf_line(set, first_tag + t));
    repeat (150) @(posedge clk);
    open_reads = 0;
    for (int t = 0; t < sf_ways - 1; t++) if (!u_cluster.idle(8 + t)) open_reads++;
    if (open_reads != sf_ways - 1)
      case_fail($sformatf("%0d of %0d locking reads still open", open_reads, sf_ways - 1));
    run(23, CMD_READ_SHARED, sf_line(set, first_tag + sf_ways));
    wait_quiet(20000);
    if (u_cluster.peek_state(holder, twice_line) != CS_I)
      case_fail($sformatf("line %h kept by cluster %0d with every other way locked", twice_line,
                           holder));
  endtask

  task automatic twice_round(int round, int set);
    twice_line = sf_line(set, 1);
    twice_flows.delete();
    twice_passes.delete();
    twice_on = 1'b1;

    // clean copy, then the first back-invalidation
    run_wait(0, CMD_READ_SHARED, twice_line);
    twice_force_victim(set, 10, 0);

    // free the set one line at a time, then two passes leave the line dirty
    for (int t = 0; t < sf_ways - 1; t++) begin
      run(8 + t, CMD_WRITE_EVICT_FULL, sf_line(set, 10 + t));
      wait_quiet(5000);
    end
    run_wait(23, CMD_WRITE_EVICT_FULL, sf_line(set, 10 + sf_ways));
    run_wait(1, CMD_READ_SHARED, twice_line);
    run(2, CMD_READ_UNIQUE, twice_line);
    run(2, CMD_STORE, twice_line);
    wait_quiet(5000);
    expect_state(2, twice_line, CS_UD);

    // Internal trackers are handed out in an order that the ports do not
    // show, so each round puts a different number of back-invalidations of
    // other lines between the two of the watched line.
    for (int i = 0; i < round % 4; i++)
    run(24 + i, CMD_READ_SHARED, sf_line(TWICE_SIDE_SET, 1000 + round * 4 + i));
    wait_quiet(5000);

    // second back-invalidation, with the dirty data written down
    twice_force_victim(set, 40, 2);
    twice_on = 1'b0;
    twice_report(round);
  endtask

  task automatic test_bi_same_tracker_twice();
    int   rounds_bound;
    int   round;
    logic reached;
    if (!sf_check_enabled || !image_check_enabled)
      case_fail("needs +SF_CHECK and +IMAGE_CHECK");
    rounds_bound = 16;
    wait_first_credit();
    model_fill_sf(TWICE_SIDE_SET, sf_ways, 900, 16);
    reached = 1'b0;
    for (round = 0; round < rounds_bound && !reached; round++) begin
      twice_round(round, 200 + round);
      reached = twice_reached();
    end
    if (!reached)
      case_fail($sformatf("no line back-invalidated twice on one tracker in %0d rounds", rounds_bound));
    $display("%s: line %h back-invalidated twice on one tracker in round %0d", test_name, twice_line,
             round - 1);

    wait_quiet(20000);
    repeat (1000) @(posedge clk);
    u_check.check_sf_superset();
    u_check.check_memory_image();
    read_back_all();
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Passes parked on trackers behind back-invalidations
  // ---------------------------------------------------------------------------

  localparam int unsigned HIT_HOLD_BOUND = 160;
  localparam int unsigned CLASS_RETRY_BOUND = 1500;
  localparam int unsigned SERIAL_SETS = 20;

  longint park_snoop_at [$];
  bit     park_retried  [NUM_CLUSTERS];
  bit     park_probe_on = 1'b0;
  int     park_unused   = 0;
  int     park_busy     = 0;
  int     park_peak     = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      snp_flit_t s;
      rsp_flit_t a;
      s = snp_flit_t'(tx_snp_flit);
      a = rsp_flit_t'(tx_rsp_flit);
      if (tx_snp_flitv && s.opcode == SNP_CLEAN_INVALID) park_snoop_at.push_back(cycle);
      if (tx_rsp_flitv && a.opcode == RSP_RETRY_ACK && is_cluster(a.tgt_id))
        park_retried[a.tgt_id] = 1'b1;
    end
  end

  // Probes of the tracker list, read only to show that a case was reached
  always @(negedge clk) begin
    if (rst_n && park_probe_on) begin
      if (u_dut.u_tracker.u_table.unused_rsv_hit != '0) park_unused++;
      if (u_dut.u_tracker.park_tracker_busy) park_busy++;
      if (int'(u_dut.u_tracker.u_table.tracker_list_count) > park_peak)
        park_peak = int'(u_dut.u_tracker.u_table.tracker_list_count);
    end
  end

  function automatic void park_probe_start();
    park_snoop_at.delete();
    for (int c = 0; c < num_clusters; c++) park_retried[c] = 1'b0;
    park_unused   = 0;
    park_busy     = 0;
    park_peak     = 0;
    park_probe_on = 1'b1;
  endfunction

  // Fill the SF sets from first_set with lines that clusters hold dirty.
  // Consecutive sets go to the two halves of the clusters in turn, so no
  // cluster cache fills up and writes a line back.
  task automatic park_fill_sets(int first_set, int sets);
    for (int set = first_set; set < first_set + sets; set++)
    for (int t = 0; t < sf_ways; t++) begin
      run((set * sf_ways + t) % num_clusters, CMD_READ_UNIQUE, sf_line(set, 1 + t));
      run((set * sf_ways + t) % num_clusters, CMD_STORE, sf_line(set, 1 + t));
    end
    wait_quiet(60000);
  endtask

  task automatic park_expect_idle(string what);
    int busy;
    busy = $countones(u_dut.u_ingress.u_pool.busy_r) + $countones(u_dut.u_ingress.u_pool.held_r);
    if (busy != 0) case_fail($sformatf("%s: %0d trackers still busy on an idle slice", what, busy));
  endtask

  // Misses into six full SF sets are held open by a slow subordinate while
  // their back-invalidation snoops take 300 to 400 cycles, so the passes
  // beyond the internal trackers park on trackers. A copy-back then frees a
  // way in every set, so a parked pass that is woken with a reserved tracker
  // needs no victim. The reserved tracker must go back, and no tracker may
  // stay busy once the slice is idle.
  task automatic test_model_park_unused();
    wait_first_credit();
    park_fill_sets(40, 6);

    park_probe_start();
    u_mesh_snp.delay_min = 300;
    u_mesh_snp.delay_max = 400;
    for (int set = 40; set < 46; set++) run(set - 40 + 24, CMD_READ_SHARED, sf_line(set, 100));
    for (int set = 40; set < 46; set++) begin
      model_delay((set * sf_ways) % num_clusters, 60);
      run((set * sf_ways) % num_clusters, CMD_WRITE_BACK_FULL, sf_line(set, 1));
    end
    wait_quiet(60000);
    park_probe_on        = 1'b0;
    u_mesh_snp.delay_min = 2;
    u_mesh_snp.delay_max = 4;
    repeat (1000) @(posedge clk);

    $display("%s: %0d woken passes released their reserved tracker, at most %0d passes parked",
             test_name, park_unused, park_peak);
    if (park_unused == 0) case_fail("no woken pass found a free way, so the case was not reached");
    for (int set = 40; set < 46; set++)
    if (u_cluster.peek_state(set - 40 + 24, sf_line(set, 100)) == CS_I)
      case_fail($sformatf("the miss into set %0d left no copy", set));
    park_expect_idle("after the misses");

    // the pool must still serve a full round of misses
    for (int set = 40; set < 46; set++) run(set - 40 + 16, CMD_READ_SHARED, sf_line(set, 101));
    wait_quiet(60000);
    repeat (1000) @(posedge clk);
    park_expect_idle("after the second round");
    u_check.check_sf_superset();
    u_check.check_memory_image();
    finish();
  endtask

  // Twenty ReadShared requests, sent together from twenty clusters, each to a
  // line that is clean in the SLC and absent from its full SF set. Every one
  // is an SLC hit that needs a back-invalidation, so they meet the tracker
  // list one behind another. A hit that is not retried must complete within
  // H of its request flit, and a retried one within the retry bound.
  task automatic test_model_bi_serial();
    longint start;
    longint worst;
    longint total;
    int     worst_cluster;
    int     retried;
    wait_first_credit();
    for (int k = 0; k < SERIAL_SETS; k++) make_slc_clean(k % num_clusters, sf_line(160 + k, 100));
    park_fill_sets(160, SERIAL_SETS);
    for (int k = 0; k < SERIAL_SETS; k++) begin
      int way;
      way = u_check.slc_way(sf_line(160 + k, 100), dirty_scratch);
      if (way < 0) case_fail($sformatf("line of set %0d left the SLC before the test", 160 + k));
    end

    park_probe_start();
    start = cycle;
    for (int k = 0; k < SERIAL_SETS; k++) run((k + 12) % num_clusters, CMD_READ_SHARED, sf_line(160 + k, 100));
    wait_quiet(60000);
    park_probe_on = 1'b0;
    retried       = 0;
    for (int c = 0; c < num_clusters; c++) retried += park_retried[c];

    worst         = 0;
    total         = 0;
    worst_cluster = -1;
    for (int k = 0; k < SERIAL_SETS; k++) begin
      int     c;
      int     txn;
      longint latency;
      c   = (k + 12) % num_clusters;
      txn = -1;
      for (int i = 0; i < txn_ids; i++)
      if (req_seen_at[c][i] >= start && data_seen_at[c][i] >= 0) txn = i;
      if (txn < 0) case_fail($sformatf("cluster %0d: request or CompData not seen", c));
      latency = data_seen_at[c][txn] - req_seen_at[c][txn];
      if (!park_retried[c] && latency > HIT_HOLD_BOUND)
        case_fail($sformatf("cluster %0d: SLC hit not retried took %0d cycles, bound %0d", c,
                            latency, HIT_HOLD_BOUND));
      total += latency;
      if (latency > worst) begin
        worst         = latency;
        worst_cluster = c;
      end
      if (u_cluster.last_data_src[c] != HOME)
        case_fail($sformatf("cluster %0d: CompData from node %0d, not an SLC hit", c,
                            u_cluster.last_data_src[c]));
    end
    $display("%s: %0d hits, %0d retried, mean %0d and longest %0d cycles (cluster %0d) from request flit to CompData",
             test_name, SERIAL_SETS, retried, total / SERIAL_SETS, worst, worst_cluster);
    $display("%s: %0d back-invalidation snoops from cycle %0d to %0d, tracker list busy %0d cycles, at most %0d passes parked",
             test_name, park_snoop_at.size(), park_snoop_at.size() > 0 ? park_snoop_at[0] - start : -1,
             park_snoop_at.size() > 0 ? park_snoop_at[$] - start : -1, park_busy, park_peak);
    $display("%s: longest retry wait per class %0d %0d %0d %0d cycles", test_name,
             model_retry_worst[0], model_retry_worst[1], model_retry_worst[2], model_retry_worst[3]);
    if (park_snoop_at.size() < SERIAL_SETS)
      case_fail($sformatf("%0d back-invalidation snoops for %0d misses into full sets",
                           park_snoop_at.size(), SERIAL_SETS));
    for (int k = 0; k < NUM_QOS_CLASSES; k++)
    if (model_retry_worst[k] > CLASS_RETRY_BOUND)
      case_fail($sformatf("class %0d retry waited %0d cycles", k, model_retry_worst[k]));
    repeat (1000) @(posedge clk);
    park_expect_idle("after the hits");
    u_check.check_sf_superset();
    u_check.check_memory_image();
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Subordinate write timing and write-back entry life
  // ---------------------------------------------------------------------------

  // Interface section 9.2: a write gets DBIDResp 2 to 6 cycles after the
  // request, and its drawn latency of 60 to 120 cycles runs from the data to
  // Comp. Both are measured at the subordinate ports, for every write.
  localparam longint SUB_DBID_MIN    = 2;
  localparam longint SUB_DBID_MAX    = 6;
  localparam longint SUB_LATENCY_MIN = 60;
  localparam longint SUB_LATENCY_MAX = 120;

  typedef struct {
    int       sub;
    node_id_t dbid_tgt;
    txn_id_t  dbid_txn;
    txn_id_t  dbid;
    longint   req_at;
    longint   dbid_at;
    longint   data_at;
  } sub_write_t;

  // A write-back as the slice sees it: request, DBIDResp, data and Comp
  typedef struct {
    node_id_t node;
    txn_id_t  dbid;
    longint   sent_at;
    longint   dbid_at;
    longint   data_at;
  } wb_life_t;

  bit         sub_timing_on = 1'b0;
  sub_write_t sub_writes       [txn_id_t];
  wb_life_t   wb_lives         [txn_id_t];
  int         sub_timing_errors;
  longint     sub_writes_done;
  longint     sub_dwt_done;
  longint     sub_dbid_low;
  longint     sub_dbid_high;
  longint     sub_comp_low;
  longint     sub_comp_high;
  longint     wb_lives_done;
  longint     wb_life_sum;
  longint     wb_life_low;
  longint     wb_life_high;

  function automatic void sub_timing_fail(string msg);
    sub_timing_errors++;
    if (sub_timing_errors <= 10) $display("ERROR %s at cycle %0d: %s", test_name, cycle, msg);
  endfunction

  function automatic void sub_timing_clear();
    sub_writes.delete();
    wb_lives.delete();
    sub_timing_errors = 0;
    sub_writes_done   = 0;
    sub_dwt_done      = 0;
    sub_dbid_low      = -1;
    sub_dbid_high     = -1;
    sub_comp_low      = -1;
    sub_comp_high     = -1;
    wb_lives_done     = 0;
    wb_life_sum       = 0;
    wb_life_low       = -1;
    wb_life_high      = -1;
  endfunction

  function automatic void sub_write_done(txn_id_t t, longint comp_at);
    sub_write_t w;
    longint     dbid_wait;
    longint     comp_wait;
    w = sub_writes[t];
    sub_writes.delete(t);
    if (w.dbid_at < 0 || w.data_at < 0) begin
      sub_timing_fail($sformatf("write %h at node %0d: Comp before DBIDResp or data", t,
                                int'(NODE_DDR_BASE) + w.sub));
      return;
    end
    dbid_wait = w.dbid_at - w.req_at;
    comp_wait = comp_at - w.data_at;
    sub_writes_done++;
    if (w.dbid_tgt != HOME) sub_dwt_done++;
    if (sub_dbid_low < 0 || dbid_wait < sub_dbid_low) sub_dbid_low = dbid_wait;
    if (dbid_wait > sub_dbid_high) sub_dbid_high = dbid_wait;
    if (sub_comp_low < 0 || comp_wait < sub_comp_low) sub_comp_low = comp_wait;
    if (comp_wait > sub_comp_high) sub_comp_high = comp_wait;
    if (dbid_wait < SUB_DBID_MIN || dbid_wait > SUB_DBID_MAX)
      sub_timing_fail($sformatf("write %h at node %0d: DBIDResp %0d cycles after the request", t,
                                int'(NODE_DDR_BASE) + w.sub, dbid_wait));
    if (comp_wait < SUB_LATENCY_MIN || comp_wait > SUB_LATENCY_MAX)
      sub_timing_fail($sformatf("write %h at node %0d: Comp %0d cycles after the data", t,
                                int'(NODE_DDR_BASE) + w.sub, comp_wait));
  endfunction

  // Subordinate ports
  always @(posedge clk) begin
    if (rst_n && sub_timing_on) begin
      for (int sub = 0; sub < int'(NUM_SUBS); sub++) begin
        req_flit_t q;
        rsp_flit_t p;
        dat_flit_t d;
        q = req_flit_t'(sub_req_flit_in[sub]);
        p = rsp_flit_t'(sub_rsp_flit[sub]);
        d = dat_flit_t'(sub_dat_flit_in[sub]);
        if (sub_req_valid_in[sub] && q.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL}) begin
          if (sub_writes.exists(q.txn_id))
            sub_timing_fail($sformatf("write TxnID %h reused while open", q.txn_id));
          sub_writes[q.txn_id] = '{sub: sub, dbid_tgt: q.do_dwt ? q.return_nid : HOME,
                                   dbid_txn: q.do_dwt ? q.return_txn_id : q.txn_id, dbid: '0,
                                   req_at: cycle, dbid_at: -1, data_at: -1};
        end
        if (sub_rsp_valid[sub]) begin
          if (p.opcode == RSP_DBID_RESP) begin
            int found;
            found = 0;
            foreach (sub_writes[t])
            if (sub_writes[t].sub == sub && sub_writes[t].dbid_at < 0 &&
                sub_writes[t].dbid_tgt == p.tgt_id && sub_writes[t].dbid_txn == p.txn_id) begin
              sub_writes[t].dbid_at = cycle;
              sub_writes[t].dbid    = p.dbid;
              found++;
            end
            if (found != 1)
              sub_timing_fail($sformatf("DBIDResp from node %0d to %0d TxnID %h matches %0d writes",
                                        int'(NODE_DDR_BASE) + sub, p.tgt_id, p.txn_id, found));
          end else if (p.opcode == RSP_COMP_DBID_RESP) begin
            sub_timing_fail($sformatf("CompDBIDResp from node %0d", int'(NODE_DDR_BASE) + sub));
          end else if (p.opcode == RSP_COMP && p.tgt_id == HOME && sub_writes.exists(p.txn_id)) begin
            sub_write_done(p.txn_id, cycle);
          end
        end
        if (sub_dat_valid_in[sub]) begin
          foreach (sub_writes[t])
          if (sub_writes[t].sub == sub && sub_writes[t].dbid_at >= 0 && sub_writes[t].data_at < 0 &&
              sub_writes[t].dbid == d.txn_id)
            sub_writes[t].data_at = cycle;
        end
      end
    end
  end

  // Slice ports. A pool entry is released when its data is sent, before the
  // subordinate's Comp (microarchitecture section 3.11), so its life from
  // the write to the data does not contain the drawn latency.
  always @(posedge clk) begin
    if (rst_n && sub_timing_on) begin
      req_flit_t q;
      rsp_flit_t p;
      dat_flit_t d;
      q = req_flit_t'(tx_req_flit);
      p = rsp_flit_t'(rx_rsp_flit);
      d = dat_flit_t'(tx_dat_flit);
      if (tx_req_flitv && q.opcode == REQ_WRITE_NO_SNP_FULL && q.return_nid == HOME &&
          q.return_txn_id >= WB_TXN_BASE)
        wb_lives[q.txn_id] = '{node: q.tgt_id, dbid: '0, sent_at: cycle, dbid_at: -1, data_at: -1};
      if (rx_rsp_flitv && wb_lives.exists(p.txn_id) && p.src_id == wb_lives[p.txn_id].node) begin
        if (p.opcode == RSP_DBID_RESP) begin
          wb_lives[p.txn_id].dbid    = p.dbid;
          wb_lives[p.txn_id].dbid_at = cycle;
        end else if (p.opcode == RSP_COMP) begin
          wb_life_t w;
          longint   life;
          w = wb_lives[p.txn_id];
          wb_lives.delete(p.txn_id);
          if (w.data_at < 0) begin
            sub_timing_fail($sformatf("write-back %h: Comp at the slice before its data left",
                                      p.txn_id));
          end else begin
            life = w.data_at - w.sent_at;
            wb_lives_done++;
            wb_life_sum += life;
            if (wb_life_low < 0 || life < wb_life_low) wb_life_low = life;
            if (life > wb_life_high) wb_life_high = life;
            if (life >= SUB_LATENCY_MIN)
              sub_timing_fail($sformatf("write-back %h: data left %0d cycles after the write",
                                        p.txn_id, life));
          end
        end
      end
      if (tx_dat_flitv)
        foreach (wb_lives[t])
        if (wb_lives[t].node == d.tgt_id && wb_lives[t].dbid_at >= 0 && wb_lives[t].data_at < 0 &&
            wb_lives[t].dbid == d.txn_id)
          wb_lives[t].data_at = cycle;
    end
  end

  // Immediate writes with and without DWT, WriteNoSnp, copy-backs and SLC
  // victims. Each cluster keeps two requests open, every line is new.
  localparam int SUB_TIMING_SETS = 8;

  int sub_timing_serial;

  function automatic cmd_t sub_timing_cmd(int kind, line_addr_t x);
    cmd_t k;
    case (kind)
      0: k = cmd(CMD_WRITE_UNIQUE_FULL, x);
      1: begin
        k             = request_command(REQ_WRITE_UNIQUE_PTL, x);
        k.byte_enable = '0;
      end
      2: begin
        k             = request_command(REQ_WRITE_NO_SNP_FULL, x);
        k.byte_enable = '1;
      end
      default: begin
        k             = request_command(REQ_WRITE_NO_SNP_PTL, x);
        k.byte_enable = '0;
      end
    endcase
    return k;
  endfunction

  task automatic sub_timing_round(logic allocate, int count);
    int issued;
    issued = 0;
    while (issued < count) begin
      for (int c = 0; c < 16 && issued < count; c++)
      if (u_cluster.active_txns[c] + u_cluster.cmd_q[c].size() < 2) begin
        line_addr_t x;
        x = slc_line(80 + sub_timing_serial % SUB_TIMING_SETS, 16'h6000 + sub_timing_serial / SUB_TIMING_SETS);
        if (allocate) begin
          if (sub_timing_serial % 3 == 0) begin
            run(c, CMD_READ_UNIQUE, x);
            run(c, CMD_STORE, x);
            run(c, CMD_WRITE_BACK_FULL, x);
          end else begin
            run(c, CMD_WRITE_UNIQUE_FULL, x);
          end
        end else begin
          u_cluster.run_cmd(c, sub_timing_cmd(sub_timing_serial % 4, x));
        end
        sub_timing_serial++;
        issued++;
      end
      @(posedge clk);
    end
    wait_quiet(40000);
  endtask

  task automatic test_r41_sub_write_timing();
    if (!u_sub.write_latency) case_fail("needs +SUB_WRITE_LATENCY");
    wait_first_credit();
    sub_timing_clear();
    sub_timing_serial = 0;
    sub_timing_on     = 1'b1;

    // DWT and writes through the slice with no allocation, then writes and
    // copy-backs that allocate into eight SLC sets, so that dirty victims
    // are written back
    sub_timing_round(1'b0, 400);
    set_alloc(th_ref_feature_pkg::ALLOC_WRITE, 1'b1);
    sub_timing_round(1'b1, 600);
    set_alloc(th_ref_feature_pkg::ALLOC_WRITE, 1'b0);
    repeat (200) @(posedge clk);
    sub_timing_on = 1'b0;

    $display("%s: %0d writes completed at the subordinates (%0d DWT), DBIDResp %0d to %0d cycles after the request (stated %0d to %0d), Comp %0d to %0d cycles after the data (stated %0d to %0d)",
             test_name, sub_writes_done, sub_dwt_done, sub_dbid_low, sub_dbid_high, SUB_DBID_MIN,
             SUB_DBID_MAX, sub_comp_low, sub_comp_high, SUB_LATENCY_MIN, SUB_LATENCY_MAX);
    if (wb_lives_done > 0)
      $display("%s: %0d write-back entries, write to data %0d to %0d cycles, mean %.1f", test_name,
               wb_lives_done, wb_life_low, wb_life_high, real'(wb_life_sum) / real'(wb_lives_done));
    if (sub_writes.num() != 0) sub_timing_fail($sformatf("%0d writes without Comp", sub_writes.num()));
    if (wb_lives.num() != 0) sub_timing_fail($sformatf("%0d write-backs without Comp", wb_lives.num()));
    if (sub_writes_done < 500 || sub_dwt_done == 0 || wb_lives_done < 100)
      sub_timing_fail($sformatf("%0d writes, %0d DWT, %0d write-backs: too few to show the windows",
                                sub_writes_done, sub_dwt_done, wb_lives_done));
    if (sub_timing_errors != 0) case_fail($sformatf("%0d timing check(s) failed", sub_timing_errors));
    read_back_all();
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Snoop TxnID, FwdNID and FwdTxnID
  // ---------------------------------------------------------------------------

  // Every snoop and snoop answer at the ports while the test runs. The
  // field rules of interface section 2.9 are checked on each snoop, and
  // each answer must name a snoop still open to its cluster.
  typedef struct {
    longint    at;
    snp_flit_t flit;
  } fwd_snoop_t;

  typedef struct {
    longint    at;
    req_flit_t flit;
  } fwd_req_t;

  typedef struct {
    longint    at;
    rsp_flit_t flit;
  } fwd_rsp_t;

  bit         fwd_on = 1'b0;
  fwd_snoop_t fwd_snoops    [$];
  fwd_req_t   fwd_requests  [$];
  fwd_rsp_t   fwd_to_home   [$];
  fwd_rsp_t   fwd_from_home [$];
  fwd_req_t   fwd_down      [$];
  int         fwd_open      [NUM_CLUSTERS] [256];
  int         fwd_errors;

  function automatic void fwd_check(logic ok, string msg);
    if (!ok) begin
      fwd_errors++;
      $display("ERROR %s at cycle %0d: %s", test_name, cycle, msg);
    end
  endfunction

  function automatic logic fwd_request_seen(node_id_t r, txn_id_t t, line_addr_t x);
    foreach (fwd_requests[i])
    if (fwd_requests[i].flit.src_id == r && fwd_requests[i].flit.txn_id == t &&
        fwd_requests[i].flit.addr[PA_W-1:LINE_OFFSET_W] == x)
      return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && fwd_on) begin
      snp_flit_t s;
      req_flit_t q;
      req_flit_t down;
      rsp_flit_t a;
      rsp_flit_t h;
      dat_flit_t d;
      s    = snp_flit_t'(tx_snp_flit);
      q    = req_flit_t'(rx_req_flit);
      down = req_flit_t'(tx_req_flit);
      a    = rsp_flit_t'(rx_rsp_flit);
      h    = rsp_flit_t'(tx_rsp_flit);
      d    = dat_flit_t'(rx_dat_flit);
      if (rx_req_flitv && is_cluster(q.src_id)) fwd_requests.push_back('{cycle, q});
      if (tx_req_flitv) fwd_down.push_back('{cycle, down});
      if (tx_rsp_flitv && is_cluster(h.tgt_id)) fwd_from_home.push_back('{cycle, h});
      if (rx_rsp_flitv) fwd_to_home.push_back('{cycle, a});
      if (tx_snp_flitv) begin
        fwd_snoops.push_back('{cycle, s});
        fwd_check(s.src_id == HOME && is_cluster(s.tgt_id) && s.txn_id < txn_id_t'(NUM_TRACKERS),
                  $sformatf("snoop %0h of %h: SrcID %0d, TgtID %0d, TxnID %h", s.opcode, s.addr,
                            s.src_id, s.tgt_id, s.txn_id));
        if (s.fwd_nid == HOME)
          fwd_check(s.fwd_txn_id == '0 && s.qos == 4'hF && s.opcode == SNP_CLEAN_INVALID,
                    $sformatf("internal snoop %0h of %h: FwdTxnID %h, QoS %h", s.opcode, s.addr,
                              s.fwd_txn_id, s.qos));
        else
          fwd_check(is_cluster(s.fwd_nid) && fwd_request_seen(s.fwd_nid, s.fwd_txn_id, s.addr),
                    $sformatf("snoop %0h of %h names %0d/%h, no such request on the line", s.opcode,
                              s.addr, s.fwd_nid, s.fwd_txn_id));
        if (is_cluster(s.tgt_id)) fwd_open[s.tgt_id][s.txn_id]++;
      end
      if (rx_rsp_flitv && is_cluster(a.src_id) && a.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED}) begin
        fwd_check(a.tgt_id == HOME && fwd_open[a.src_id][a.txn_id] > 0,
                  $sformatf("snoop answer from %0d with TxnID %h names no open snoop", a.src_id,
                            a.txn_id));
        if (fwd_open[a.src_id][a.txn_id] > 0) fwd_open[a.src_id][a.txn_id]--;
      end
      if (rx_dat_flitv && is_cluster(d.src_id) &&
          d.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL, DAT_SNP_RESP_DATA_FWDED}) begin
        fwd_check(d.tgt_id == HOME && fwd_open[d.src_id][d.txn_id] > 0,
                  $sformatf("snoop data from %0d with TxnID %h names no open snoop", d.src_id,
                            d.txn_id));
        if (fwd_open[d.src_id][d.txn_id] > 0) fwd_open[d.src_id][d.txn_id]--;
      end
    end
  end

  // Back-invalidation fan-out of one line: its TxnID, first snoop, and the
  // write down of the victim's dirty data with its DBIDResp
  task automatic fwd_fan_out(line_addr_t x, output int tracker, output longint first,
                             output longint last, input string what);
    int     count;
    txn_id_t down_txn;
    tracker = -1;
    first   = -1;
    last    = -1;
    count   = 0;
    foreach (fwd_snoops[i])
    if (fwd_snoops[i].flit.addr == x && fwd_snoops[i].flit.fwd_nid == HOME) begin
      if (tracker < 0) begin
        tracker = int'(fwd_snoops[i].flit.txn_id);
        first   = fwd_snoops[i].at;
      end
      fwd_check(int'(fwd_snoops[i].flit.txn_id) == tracker,
                $sformatf("%s: fan-out of %h on TxnIDs %h and %h", what, x, tracker,
                          fwd_snoops[i].flit.txn_id));
      count++;
    end
    fwd_check(count > 0, $sformatf("%s: no back-invalidation of %h", what, x));
    foreach (fwd_down[i])
    if (fwd_down[i].flit.addr[PA_W-1:LINE_OFFSET_W] == x && fwd_down[i].at > first &&
        fwd_down[i].flit.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL}) begin
      fwd_check(fwd_down[i].flit.return_nid == HOME && int'(fwd_down[i].flit.return_txn_id) == tracker,
                $sformatf("%s: write down of %h with ReturnNID %0d ReturnTxnID %h, fan-out TxnID %h",
                          what, x, fwd_down[i].flit.return_nid, fwd_down[i].flit.return_txn_id,
                          tracker));
      down_txn = fwd_down[i].flit.txn_id;
      foreach (fwd_to_home[j])
      if (fwd_to_home[j].at > fwd_down[i].at && last < 0 && fwd_to_home[j].flit.txn_id == down_txn &&
          fwd_to_home[j].flit.opcode inside {RSP_DBID_RESP, RSP_COMP_DBID_RESP})
        last = fwd_to_home[j].at;
    end
    fwd_check(last >= 0, $sformatf("%s: no accepted write down of the dirty victim %h", what, x));
  endtask

  // Lines of SF set S back-invalidated since a cycle
  function automatic void fwd_victims(int set, longint since, ref line_addr_t found[$]);
    found.delete();
    foreach (fwd_snoops[i])
    if (fwd_snoops[i].at >= since && fwd_snoops[i].flit.fwd_nid == HOME &&
        int'(fwd_snoops[i].flit.addr) % int'(SF_SETS) == set) begin
      logic known;
      known = 1'b0;
      foreach (found[j]) if (found[j] == fwd_snoops[i].flit.addr) known = 1'b1;
      if (!known) found.push_back(fwd_snoops[i].flit.addr);
    end
  endfunction

  localparam int FWD_SET_A = 300;
  localparam int FWD_SET_B = 301;
  localparam int FWD_HOLD  = 300;
  localparam int FWD_GAP   = 40;

  task automatic fwd_two_back_invalidations();
    line_addr_t victims_a [$];
    line_addr_t victims_b [$];
    int         tracker_a;
    int         tracker_b;
    longint     first_a;
    longint     first_b;
    longint     last_a;
    longint     last_b;
    longint     since;

    // Two full SF sets of lines held UD, one cluster each
    for (int t = 0; t < sf_ways; t++) begin
      run(t, CMD_READ_UNIQUE, sf_line(FWD_SET_A, 10 + t));
      run(t, CMD_STORE, sf_line(FWD_SET_A, 10 + t));
      run(16 + t, CMD_READ_UNIQUE, sf_line(FWD_SET_B, 10 + t));
      run(16 + t, CMD_STORE, sf_line(FWD_SET_B, 10 + t));
    end
    wait_quiet(20000);

    // A miss in each set. The subordinates hold every response, so each
    // victim's write down keeps its fan-out open. The second miss follows
    // after FWD_GAP cycles, because a pass right behind a pass that took an
    // internal tracker parks until a tracker frees.
    for (int sub = 0; sub < int'(NUM_SUBS); sub++) u_sub.set_delay(sub, FWD_HOLD);
    since = cycle;
    run(sf_ways - 1, CMD_READ_SHARED, sf_line(FWD_SET_A, 100));
    repeat (FWD_GAP) @(posedge clk);
    run(16 + sf_ways - 1, CMD_READ_SHARED, sf_line(FWD_SET_B, 100));
    repeat (2 * FWD_HOLD) @(posedge clk);
    for (int sub = 0; sub < int'(NUM_SUBS); sub++) u_sub.set_delay(sub, 0);
    wait_quiet(20000);

    fwd_victims(FWD_SET_A, since, victims_a);
    fwd_victims(FWD_SET_B, since, victims_b);
    if (victims_a.size() != 1 || victims_b.size() != 1)
      case_fail($sformatf("%0d and %0d lines back-invalidated in the two sets, expected one each",
                           victims_a.size(), victims_b.size()));
    fwd_fan_out(victims_a[0], tracker_a, first_a, last_a, "first back-invalidation");
    fwd_fan_out(victims_b[0], tracker_b, first_b, last_b, "second back-invalidation");
    $display("%s: back-invalidations of %h on TxnID %h (cycles %0d to %0d) and %h on TxnID %h (cycles %0d to %0d), both FwdNID %0d FwdTxnID 0",
             test_name, victims_a[0], tracker_a, first_a, last_a, victims_b[0], tracker_b, first_b,
             last_b, HOME);
    fwd_check(first_a < last_b && first_b < last_a,
              "the two back-invalidations were not in flight at once");
    fwd_check(tracker_a != tracker_b,
              $sformatf("two back-invalidations in flight share TxnID %h", tracker_a));
  endtask

  // Stash snoop after Comp, and a later request of the stash requester on
  // the same TxnID whose own snoop carries the same FwdNID and FwdTxnID
  localparam int FWD_REQUESTER = 12;
  localparam int FWD_OWNER     = 13;
  localparam int FWD_STASH     = 14;

  task automatic fwd_stash_reuse();
    line_addr_t a;
    line_addr_t b;
    cmd_t       k;
    longint     since;
    longint     start;
    longint     b_at;
    int         a_index;
    int         b_index;
    int         stash_index;
    int         fwd_index;
    int         stash_dbid;
    int         ack_txn;
    longint     comp_at;
    longint     stash_answer_at;
    a = BASE + 42'h31000;
    b = BASE + 42'h31001;
    run_wait(FWD_STASH, CMD_READ_SHARED, a);
    run(FWD_OWNER, CMD_READ_UNIQUE, b);
    run(FWD_OWNER, CMD_STORE, b);
    wait_quiet(5000);

    k                 = request_command(REQ_WRITE_UNIQUE_FULL_STASH, a);
    k.stash_nid_valid = 1'b1;
    k.stash_nid       = node_id_t'(FWD_STASH);
    k.data_given      = 1'b1;
    k.data            = {8{64'h5354_4153_4800_0000 | 64'(cycle)}};
    k.byte_enable     = '1;
    since = cycle;
    u_cluster.run_cmd(FWD_REQUESTER, k);
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > 5000) case_fail("stash write never completed");
    end while (u_cluster.active_txns[FWD_REQUESTER] + u_cluster.cmd_q[FWD_REQUESTER].size() != 0);
    run(FWD_REQUESTER, CMD_READ_UNIQUE, b);
    wait_quiet(20000);

    // Requests and their snoops
    a_index = -1;
    b_index = -1;
    foreach (fwd_requests[i])
    if (fwd_requests[i].at >= since && fwd_requests[i].flit.src_id == node_id_t'(FWD_REQUESTER)) begin
      if (fwd_requests[i].flit.addr[PA_W-1:LINE_OFFSET_W] == a) a_index = i;
      if (fwd_requests[i].flit.addr[PA_W-1:LINE_OFFSET_W] == b) b_index = i;
    end
    if (a_index < 0 || b_index < 0) case_fail("stash write or later read not seen at rx_req");
    b_at = fwd_requests[b_index].at;
    fwd_check(fwd_requests[a_index].flit.txn_id == fwd_requests[b_index].flit.txn_id,
              $sformatf("the later read used TxnID %h, not the stash write's %h",
                        fwd_requests[b_index].flit.txn_id, fwd_requests[a_index].flit.txn_id));
    stash_index = -1;
    fwd_index   = -1;
    foreach (fwd_snoops[i])
    if (fwd_snoops[i].at >= since) begin
      if (fwd_snoops[i].flit.addr == a && fwd_snoops[i].flit.opcode == SNP_STASH_UNIQUE)
        stash_index = i;
      if (fwd_snoops[i].flit.addr == b && fwd_snoops[i].flit.opcode == SNP_UNIQUE_FWD) fwd_index = i;
    end
    if (stash_index < 0 || fwd_index < 0)
      case_fail($sformatf("stash snoop %0s, forwarding snoop %0s", stash_index < 0 ? "missing" : "seen",
                          fwd_index < 0 ? "missing" : "seen"));
    fwd_check(fwd_snoops[stash_index].flit.tgt_id == node_id_t'(FWD_STASH) &&
              fwd_snoops[fwd_index].flit.tgt_id == node_id_t'(FWD_OWNER),
              "snoops sent to the wrong clusters");

    // Both snoops carry the requester and its TxnID
    fwd_check(fwd_snoops[stash_index].flit.fwd_nid == node_id_t'(FWD_REQUESTER) &&
              fwd_snoops[stash_index].flit.fwd_txn_id == fwd_requests[a_index].flit.txn_id &&
              fwd_snoops[fwd_index].flit.fwd_nid == node_id_t'(FWD_REQUESTER) &&
              fwd_snoops[fwd_index].flit.fwd_txn_id == fwd_requests[b_index].flit.txn_id,
              $sformatf("stash snoop names %0d/%h and forwarding snoop %0d/%h",
                        fwd_snoops[stash_index].flit.fwd_nid, fwd_snoops[stash_index].flit.fwd_txn_id,
                        fwd_snoops[fwd_index].flit.fwd_nid, fwd_snoops[fwd_index].flit.fwd_txn_id));

    // The stash snoop names the tracker of the write: the DBID of every
    // response to the write, and it follows the Comp.
    stash_dbid = -1;
    comp_at    = -1;
    foreach (fwd_from_home[i])
    if (fwd_from_home[i].at >= fwd_requests[a_index].at && fwd_from_home[i].at < b_at &&
        fwd_from_home[i].flit.tgt_id == node_id_t'(FWD_REQUESTER) &&
        fwd_from_home[i].flit.txn_id == fwd_requests[a_index].flit.txn_id &&
        twice_names_dbid(fwd_from_home[i].flit.opcode)) begin
      if (stash_dbid < 0) stash_dbid = int'(fwd_from_home[i].flit.dbid);
      fwd_check(int'(fwd_from_home[i].flit.dbid) == stash_dbid,
                $sformatf("responses to the stash write name trackers %h and %h", stash_dbid,
                          fwd_from_home[i].flit.dbid));
      if (fwd_from_home[i].flit.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP}) comp_at = fwd_from_home[i].at;
    end
    fwd_check(stash_dbid >= 0 && int'(fwd_snoops[stash_index].flit.txn_id) == stash_dbid,
              $sformatf("stash snoop TxnID %h, the write's tracker %h",
                        fwd_snoops[stash_index].flit.txn_id, stash_dbid));
    fwd_check(comp_at >= 0 && fwd_snoops[stash_index].at > comp_at,
              $sformatf("stash snoop at %0d, Comp at %0d", fwd_snoops[stash_index].at, comp_at));

    // The forwarding snoop names the read's tracker, which the requester's
    // CompAck returns as the DBID of the owner's CompData.
    ack_txn = -1;
    foreach (fwd_to_home[i])
    if (fwd_to_home[i].at > b_at && ack_txn < 0 &&
        fwd_to_home[i].flit.src_id == node_id_t'(FWD_REQUESTER) &&
        fwd_to_home[i].flit.opcode == RSP_COMP_ACK)
      ack_txn = int'(fwd_to_home[i].flit.txn_id);
    fwd_check(ack_txn >= 0 && int'(fwd_snoops[fwd_index].flit.txn_id) == ack_txn,
              $sformatf("forwarding snoop TxnID %h, requester's CompAck TxnID %h",
                        fwd_snoops[fwd_index].flit.txn_id, ack_txn));

    stash_answer_at = -1;
    foreach (fwd_to_home[i])
    if (fwd_to_home[i].at > fwd_snoops[stash_index].at && stash_answer_at < 0 &&
        fwd_to_home[i].flit.src_id == node_id_t'(FWD_STASH) &&
        fwd_to_home[i].flit.txn_id == fwd_snoops[stash_index].flit.txn_id)
      stash_answer_at = fwd_to_home[i].at;
    $display("%s: stash snoop TxnID %h at %0d answered at %0d, read with the same TxnID %h at rx_req at %0d, its snoop TxnID %h at %0d, both FwdNID %0d FwdTxnID %h",
             test_name, fwd_snoops[stash_index].flit.txn_id, fwd_snoops[stash_index].at,
             stash_answer_at, fwd_requests[b_index].flit.txn_id, b_at,
             fwd_snoops[fwd_index].flit.txn_id, fwd_snoops[fwd_index].at, FWD_REQUESTER,
             fwd_snoops[fwd_index].flit.fwd_txn_id);
    if (stash_answer_at > b_at)
      fwd_check(fwd_snoops[stash_index].flit.txn_id != fwd_snoops[fwd_index].flit.txn_id,
                "stash and forwarding snoops in flight at once on one TxnID");
  endtask

  task automatic test_r37_snoop_txn_ids();
    wait_first_credit();
    for (int c = 0; c < num_clusters; c++)
    for (int t = 0; t < txn_ids; t++) fwd_open[c][t] = 0;
    fwd_errors = 0;
    fwd_on     = 1'b1;
    fwd_two_back_invalidations();
    fwd_stash_reuse();
    repeat (100) @(posedge clk);
    fwd_on = 1'b0;
    for (int c = 0; c < num_clusters; c++)
    for (int t = 0; t < txn_ids; t++)
    fwd_check(fwd_open[c][t] == 0, $sformatf("%0d snoops to %0d with TxnID %h never answered",
                                             fwd_open[c][t], c, t));
    $display("%s: %0d snoops checked", test_name, fwd_snoops.size());
    if (fwd_errors != 0) case_fail($sformatf("%0d snoop field check(s) failed", fwd_errors));
    read_back_all();
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatcher
  // ---------------------------------------------------------------------------

  initial begin select_test("model_wb_victim");       test_model_wb_victim();       end
  initial begin select_test("model_cb_state_i");      test_model_cb_state_i();      end
  initial begin select_test("model_woken_ru");        test_model_woken_ru();        end
  initial begin select_test("model_dct_clean_slc");   test_model_dct_clean_slc();   end
  initial begin select_test("model_bi_clean_slc");    test_model_bi_clean_slc();    end
  initial begin select_test("model_owner_release");   test_model_owner_release();   end
  initial begin select_test("model_park_release");    test_model_park_release();    end
  initial begin select_test("model_wb_waiter");       test_model_wb_waiter();       end
  initial begin select_test("model_last_tracker");    test_model_last_tracker();    end
  initial begin select_test("model_retry_credit");    test_model_retry_credit();    end
  initial begin select_test("r15_bi_wb_inflight");    test_r15_bi_wb_inflight();    end
  initial begin select_test("r16_copy_back_state_i"); test_r16_copy_back_state_i(); end
  initial begin select_test("cb_ptl_state_i");        test_cb_ptl_state_i();        end
  initial begin select_test("r17_txn_reuse");         test_r17_txn_reuse();         end
  initial begin select_test("r18_chain_full_set");    test_r18_chain_full_set();    end
  initial begin select_test("r19_dirty_into_clean");  test_r19_dirty_into_clean();  end
  initial begin select_test("wb_way_record");         test_wb_way_record();         end
  initial begin select_test("copy_back_conflicts");   test_copy_back_conflicts();   end
  initial begin select_test("err_write_reuse");       test_err_write_reuse();       end
  initial begin select_test("bi_same_tracker_twice"); test_bi_same_tracker_twice(); end
  initial begin select_test("model_park_unused");     test_model_park_unused();     end
  initial begin select_test("model_bi_serial");       test_model_bi_serial();       end
  initial begin select_test("r41_sub_write_timing");  test_r41_sub_write_timing();  end
  initial begin select_test("r37_snoop_txn_ids");     test_r37_snoop_txn_ids();     end

`include "th_tests_perf.svh"
