// =============================================================================
// th_tests_mutant.svh : directed tests for surviving mutant rows
// =============================================================================

  localparam line_addr_t MUTANT_BASE = 42'h0060_0000;
  localparam logic [11:0] PERF_SLC_HIT_ADDR = 12'h108;
  localparam logic [11:0] PERF_SLC_MISS_ADDR = 12'h10C;
  localparam int MUTANT_WB_SET = 40;
  localparam int MUTANT_WB_HOLD = 2000;

  int mutant_errors = 0;
  longint mutant_wb_busy = 0;
  bit mutant_wb_watching = 1'b0;

  function automatic void mutant_check(logic ok, string msg);
    if (!ok) begin
      mutant_errors++;
      $display("ERROR %s at cycle %0d: %s", test_name, cycle, msg);
    end
  endfunction

  task automatic mutant_finish();
    if (mutant_errors != 0) $fatal(1, "%s: %0d check(s) failed", test_name, mutant_errors);
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Zero writes over clean SLC copies
  // ---------------------------------------------------------------------------

  // A zero write never uses DWT, so it takes the slice's own write path. The
  // clean SLC copy must be invalidated and the zero line written down.
  task automatic mutant_zero_case(int c, req_opcode_e opcode, line_addr_t x, string what);
    longint since;
    int     way;
    int     dwt;
    logic   dirty;
    make_slc_clean(c, x);
    way = u_check.slc_way(x, dirty);
    mutant_check(way >= 0 && !dirty, $sformatf("%s: no clean SLC copy to start from", what));

    since = cycle;
    u_cluster.push_cmd(c + 1, request_command(opcode, x));
    wait_quiet(10000);
    mutant_check(u_check.slc_way(x, dirty) < 0,
                 $sformatf("%s: SLC still holds the line (dirty %0b)", what, dirty));
    mutant_check(downstream_count(x, REQ_WRITE_NO_SNP_FULL, since, dwt) == 1,
                 $sformatf("%s: zero line not written down as one WriteNoSnpFull", what));
    mutant_check(dwt == 0, $sformatf("%s: DWT used for a zero write", what));
    mutant_check(u_sub.peek(x) == '0, $sformatf("%s: memory holds %h", what, u_sub.peek(x)));
    read_back(c + 2, x, zero_line(), what);
  endtask

  task automatic test_mt_zero_clean_slc();
    feature_start();
    mutant_zero_case(1, REQ_WRITE_UNIQUE_ZERO, MUTANT_BASE + 42'h10, "WriteUniqueZero");
    mutant_zero_case(4, REQ_WRITE_NO_SNP_ZERO, MUTANT_BASE + 42'h11, "WriteNoSnpZero");
    if (feature_errors != 0) mutant_errors += feature_errors;
    mutant_finish();
  endtask

  // ---------------------------------------------------------------------------
  // WriteNoSnp keeps the SF entry
  // ---------------------------------------------------------------------------

  // Clusters 1 and 2 share the line while cluster 3 writes it with
  // WriteNoSnpFull. The SF entry must be unchanged, so a later WriteUnique
  // still snoops both sharers.
  task automatic test_mt_no_snp_sf();
    line_addr_t x;
    presence_t  listed;
    presence_t  now_listed;
    longint     since;
    x = MUTANT_BASE + 42'h20;
    feature_start();
    run_wait(1, CMD_READ_SHARED, x);
    run_wait(2, CMD_READ_SHARED, x);
    listed = sf_presence(x);
    mutant_check(listed[1] && listed[2],
                 $sformatf("sharers not listed before the write:%s", mask_text(listed)));

    since = cycle;
    u_cluster.push_cmd(3, write_full_cmd(REQ_WRITE_NO_SNP_FULL, x, random_line_value()));
    wait_quiet(10000);
    now_listed = sf_presence(x);
    mutant_check(now_listed == listed,
                 $sformatf("SF lists%s after WriteNoSnpFull, expected%s", mask_text(now_listed),
                           mask_text(listed)));
    mutant_check(snoop_count(x, since) == 0, "WriteNoSnpFull sent a snoop");

    since = cycle;
    run_wait(4, CMD_WRITE_UNIQUE_FULL, x);
    mutant_check(snooped(SNP_CLEAN_INVALID, x, since) == listed,
                 $sformatf("SnpCleanInvalid to%s, expected%s",
                           mask_text(snooped(SNP_CLEAN_INVALID, x, since)), mask_text(listed)));
    mutant_check(u_cluster.peek_state(1, x) == CS_I && u_cluster.peek_state(2, x) == CS_I,
                 "sharer copies left after WriteUniqueFull");
    if (feature_errors != 0) mutant_errors += feature_errors;
    mutant_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Tag scrub on a pass that misses the flipped way
  // ---------------------------------------------------------------------------

  // A flipped tag bit of line z is seen by a read of another line in the same
  // SLC set. That pass must write the corrected row back, so a later hit on z
  // finds nothing to correct and CE_COUNT counts the flip once.
  task automatic test_mt_tag_scrub_miss();
    line_addr_t   z;
    line_addr_t   other;
    int           way;
    int           slc_set;
    logic         dirty;
    logic [127:0] tag_before;
    logic [127:0] tag_after;
    logic [31:0]  count;
    z     = slc_line(30, 6001);
    other = slc_line(30, 6002);
    feature_start();
    make_slc_clean(1, z);
    way = u_check.slc_way(z, dirty);
    slc_set = u_check.slc_set_of(z);
    mutant_check(way >= 0, "no SLC copy to flip");
    if (way >= 0) begin
      tag_before = u_check.slc_entry(slc_set, way);
      inject_ok(u_check.flip_slc_tag_bit(z, u_check.SLC_TAG_LSB + 4), "SLC tag bit");

      run_wait(2, CMD_READ_SHARED, other);
      repeat (20) @(posedge clk);
      tag_after = u_check.slc_entry(slc_set, way);
      mutant_check(tag_after[u_check.SLC_TAG_LSB+4] == tag_before[u_check.SLC_TAG_LSB+4],
                   "flipped tag bit not scrubbed by the pass to the same set");
      u_apb.read(CE_COUNT_ADDR, count);
      mutant_check(count[15:0] == 16'd1,
                   $sformatf("CE_COUNT %0d after the first pass, expected 1", count[15:0]));

      run_wait(3, CMD_READ_SHARED, z);
      expect_source(3, HOME, "SLC hit after the scrub");
      u_apb.read(CE_COUNT_ADDR, count);
      mutant_check(count[15:0] == 16'd1,
                   $sformatf("CE_COUNT %0d after the hit, expected 1", count[15:0]));
    end
    if (feature_errors != 0) mutant_errors += feature_errors;
    mutant_finish();
  endtask

  // ---------------------------------------------------------------------------
  // SLC hit and miss counters
  // ---------------------------------------------------------------------------

  // PERF2 counts requests whose line is valid in the SLC at their pass and
  // PERF3 the others (interface 5 and registers 8), whatever the flow then
  // does with the line. One uncontended request moves exactly one of them.
  task automatic mutant_count_case(int c, line_addr_t x, logic hit, string what);
    logic [31:0] hits_before;
    logic [31:0] misses_before;
    logic [31:0] hits_after;
    logic [31:0] misses_after;
    u_apb.read(PERF_SLC_HIT_ADDR, hits_before);
    u_apb.read(PERF_SLC_MISS_ADDR, misses_before);
    run_wait(c, CMD_READ_SHARED, x);
    repeat (10) @(posedge clk);
    u_apb.read(PERF_SLC_HIT_ADDR, hits_after);
    u_apb.read(PERF_SLC_MISS_ADDR, misses_after);
    mutant_check(hits_after - hits_before == 32'(hit),
                 $sformatf("%s: PERF2 moved by %0d, expected %0d", what,
                           hits_after - hits_before, hit));
    mutant_check(misses_after - misses_before == 32'(!hit),
                 $sformatf("%s: PERF3 moved by %0d, expected %0d", what,
                           misses_after - misses_before, !hit));
  endtask

  task automatic test_mt_slc_counts();
    line_addr_t fresh;
    line_addr_t cached;
    int         way;
    logic       dirty;
    fresh  = MUTANT_BASE + 42'h30;
    cached = MUTANT_BASE + 42'h31;
    feature_start();
    mutant_count_case(1, fresh, 1'b0, "ReadShared of a line in no cache");
    make_slc_clean(2, cached);
    way = u_check.slc_way(cached, dirty);
    mutant_check(way >= 0, "no SLC copy to hit");
    mutant_count_case(3, cached, 1'b1, "ReadShared of a clean SLC line");
    if (feature_errors != 0) mutant_errors += feature_errors;
    mutant_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Write-back wait list after a full pool
  // ---------------------------------------------------------------------------

  // Two SLC sets are filled with dirty lines. Copy-backs of 32 new lines then
  // evict all of them while the subordinates hold back DBIDResp, so the pool
  // fills and later victims park on the write-back list. Once everything is
  // written, the list is empty again, so one more dirty victim must go
  // straight to the pool. Reads do not allocate in the SLC at reset.
  function automatic line_addr_t mutant_wb_line(int c, int first_tag);
    return slc_line(MUTANT_WB_SET + c / int'(SLC_WAYS), first_tag + c % int'(SLC_WAYS));
  endfunction

  task automatic mutant_owned_lines(int first_tag);
    for (int c = 0; c < num_clusters; c++) begin
      run(c, CMD_READ_SHARED, mutant_wb_line(c, first_tag));
      run(c, CMD_STORE, mutant_wb_line(c, first_tag));
    end
    wait_quiet(20000);
  endtask

  task automatic test_mt_wb_park();
    line_addr_t x;

    // two SLC sets of dirty lines
    feature_start();
    mutant_owned_lines(10);
    for (int c = 0; c < num_clusters; c++) run(c, CMD_WRITE_BACK_FULL, mutant_wb_line(c, 10));
    wait_quiet(20000);

    // evict them all while writes wait for DBIDResp
    mutant_owned_lines(40);
    for (int sub = 0; sub < int'(NUM_SUBS); sub++) u_sub.set_delay(sub, MUTANT_WB_HOLD);
    mutant_wb_busy     = 0;
    mutant_wb_watching = 1'b1;
    fork
      while (mutant_wb_watching) begin
        @(posedge clk);
        if (u_dut.u_tracker.park_wb_busy) mutant_wb_busy++;
      end
    join_none
    for (int c = 0; c < num_clusters; c++) run(c, CMD_WRITE_BACK_FULL, mutant_wb_line(c, 40));
    wait_quiet(20000);
    for (int sub = 0; sub < int'(NUM_SUBS); sub++) u_sub.set_delay(sub, 0);
    mutant_wb_watching = 1'b0;
    $display("%s: write-back list busy for %0d cycles", test_name, mutant_wb_busy);
    mutant_check(mutant_wb_busy > 0, "no victim parked on the write-back list");
    mutant_check(!u_dut.u_tracker.park_wb_busy, "write-back list busy with nothing parked");

    // one more dirty victim with the pool empty
    x = slc_line(MUTANT_WB_SET, 80);
    run(0, CMD_READ_SHARED, x);
    run(0, CMD_STORE, x);
    run(0, CMD_WRITE_BACK_FULL, x);
    wait_quiet(5000);
    expect_state(0, x, CS_I);
    read_back(1, x, current_data(x), "line copied back after the pool drained");
    if (feature_errors != 0) mutant_errors += feature_errors;
    mutant_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  initial begin select_test("mt_zero_clean_slc"); test_mt_zero_clean_slc(); end
  initial begin select_test("mt_no_snp_sf");      test_mt_no_snp_sf();      end
  initial begin select_test("mt_tag_scrub_miss"); test_mt_tag_scrub_miss(); end
  initial begin select_test("mt_slc_counts");     test_mt_slc_counts();     end
  initial begin select_test("mt_wb_park"); test_mt_wb_park(); end
