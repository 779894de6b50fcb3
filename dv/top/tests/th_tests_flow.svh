// =============================================================================
// th_tests_flow.svh : flow tests with sequence checks
// =============================================================================

  localparam line_addr_t FLOW_BASE = 42'h0060_0000;
  localparam logic [31:0] CTRL_ALL = 32'h7;
  localparam logic [31:0] CTRL_NO_DCT = 32'h6;
  localparam logic [31:0] CTRL_NO_DMT = 32'h5;
  localparam logic [31:0] CTRL_NO_DWT = 32'h3;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Issue one command from cluster c whose request must take the named
  // condition (or one of several, separated by '|') of its flow.
  task automatic flow_step(int c, cmd_kind_e kind, line_addr_t addr, string cond,
                           logic comp_ack = 1'b0);
    cmd_t value;
    value              = cmd(kind, addr);
    value.exp_comp_ack = comp_ack;
    u_seq.expect_next(c, cond);
    u_cluster.push_cmd(c, value);
    wait_quiet(10000);
  endtask

  // As flow_step, and the request must snoop exactly the clusters in mask.
  task automatic flow_step_snoops(int c, cmd_kind_e kind, line_addr_t addr, string cond,
                                  presence_t mask, logic comp_ack = 1'b0);
    cmd_t value;
    value              = cmd(kind, addr);
    value.exp_comp_ack = comp_ack;
    u_seq.expect_next(c, cond, mask, 1'b1);
    u_cluster.push_cmd(c, value);
    wait_quiet(10000);
  endtask

  task automatic set_ctrl(logic [31:0] value);
    u_apb.write(CTRL_REG_ADDR, value);
    u_apb.read_check(CTRL_REG_ADDR, value);
  endtask

  function automatic presence_t clusters(int a, int b = -1, int c = -1);
    presence_t mask;
    mask = '0;
    if (a >= 0) mask[a] = 1'b1;
    if (b >= 0) mask[b] = 1'b1;
    if (c >= 0) mask[c] = 1'b1;
    return mask;
  endfunction

  // Line owned dirty by cluster c. A unique read, so that stale SF entries
  // of silently dropped copies cannot leave the line shared.
  task automatic make_owner_dirty(int c, line_addr_t addr);
    run(c, CMD_READ_UNIQUE, addr);
    run(c, CMD_STORE, addr);
    wait_quiet(10000);
    expect_state(c, addr, CS_UD);
  endtask

  // Read back through a cluster that holds nothing, then check the slice and
  // memory images against the model.
  task automatic flow_finish(int reader, line_addr_t addr);
    run_wait(reader, CMD_READ_SHARED, addr);
    wait_quiet(20000);
    u_check.check_memory_image();
    finish();
  endtask

  // One generic request from cluster c whose flow must take the named
  // condition. Partial forms write Size bytes at the offset.
  task automatic flow_request(int c, req_opcode_e op, line_addr_t addr, string cond,
                              logic comp_ack = 1'b0, int offset = 0, req_size_e size = SIZE_64,
                              logic [1:0] order = 2'b00, presence_t mask = '0,
                              logic check_mask = 1'b0);
    cmd_t value;
    value              = request_command(op, addr);
    value.exp_comp_ack = value.exp_comp_ack | comp_ack;
    value.offset       = LINE_OFFSET_W'(offset);
    value.size         = size;
    value.order        = order;
    u_seq.expect_next(c, cond, mask, check_mask);
    u_cluster.run_cmd(c, value);
    wait_quiet(10000);
  endtask

  // The error log must hold code for the line, then it is cleared.
  task automatic expect_log_code(logic [3:0] code, line_addr_t addr, string what);
    logic [31:0] status;
    logic [31:0] logged_addr;
    u_apb.read(ERR_STATUS_ADDR, status);
    u_apb.read(ERR_ADDR_LO_ADDR, logged_addr);
    $display("%s: %s logged status %h address %h", test_name, what, status, logged_addr);
    if (!status[0] || status[7:4] != code || logged_addr != addr[31:0])
      $fatal(1, "%s: %s: expected code %h for line %h", test_name, what, code, addr);
    u_apb.write(ERR_STATUS_ADDR, 32'h1);
  endtask

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  task automatic test_flow_rs_slc();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 1;
    y = FLOW_BASE + 2;
    wait_first_credit();
    make_slc_clean(1, x);
    flow_step(2, CMD_READ_SHARED, x, "no others, SLC", 1'b1);
    expect_source(2, HOME, "SLC clean hit");
    expect_state(2, x, CS_UC);
    make_slc_dirty(3, y);
    flow_step(4, CMD_READ_SHARED, y, "no others, SLC", 1'b1);
    expect_source(4, HOME, "SLC dirty hit");
    flow_finish(5, y);
  endtask

  task automatic test_flow_rs_dmt();
    line_addr_t x;
    x = FLOW_BASE + 3;
    wait_first_credit();
    flow_step(1, CMD_READ_SHARED, x, "no others, DMT", 1'b1);
    expect_subordinate_source(1, "SF and SLC miss");
    expect_state(1, x, CS_UC);
    flow_finish(2, x);
  endtask

  task automatic test_flow_rs_memory();
    line_addr_t x;
    x = FLOW_BASE + 4;
    wait_first_credit();
    set_ctrl(CTRL_NO_DMT);
    flow_step(1, CMD_READ_SHARED, x, "no others, memory", 1'b1);
    expect_source(1, HOME, "DMT disabled");
    flow_finish(2, x);
  endtask

  // Sharers without an owner need a non-forwarding snoop first: with DCT off
  // the owner is snooped with SnpShared and the SF keeps no owner.
  task automatic test_flow_rs_sharers();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 5;
    y = FLOW_BASE + 6;
    wait_first_credit();
    set_ctrl(CTRL_NO_DCT);
    flow_step(1, CMD_READ_SHARED, x, "no others, DMT", 1'b1);
    flow_step_snoops(2, CMD_READ_SHARED, x, "owner, no DCT, memory", clusters(1), 1'b1);
    flow_step_snoops(3, CMD_READ_SHARED, x, "sharers, memory", '0, 1'b1);
    expect_state(3, x, CS_SC);
    make_slc_clean(4, y);
    flow_step(5, CMD_READ_SHARED, y, "no others, SLC", 1'b1);
    flow_step_snoops(6, CMD_READ_SHARED, y, "owner, no DCT, SLC", clusters(5), 1'b1);
    flow_step_snoops(7, CMD_READ_SHARED, y, "sharers, SLC", '0, 1'b1);
    flow_finish(8, x);
  endtask

  task automatic test_flow_rs_dct();
    line_addr_t x;
    x = FLOW_BASE + 7;
    wait_first_credit();
    make_owner_dirty(1, x);
    flow_step_snoops(2, CMD_READ_SHARED, x, "owner, DCT", clusters(1), 1'b1);
    expect_source(2, node_id_t'(1), "forwarded by the owner");
    expect_state(1, x, CS_SD);
    expect_state(2, x, CS_SC);
    flow_finish(3, x);
  endtask

  // The owner dropped its clean copy silently, so it answers SnpResp I and
  // the slice serves the read from memory or from the SLC.
  task automatic test_flow_rs_dct_fallback();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 8;
    y = FLOW_BASE + 9;
    wait_first_credit();
    flow_step(1, CMD_READ_SHARED, x, "no others, DMT", 1'b1);
    run_wait(1, CMD_EVICT, x);
    flow_step_snoops(2, CMD_READ_SHARED, x, "owner, DCT fallback, memory", clusters(1), 1'b1);
    expect_source(2, HOME, "fallback from memory");
    make_slc_clean(3, y);
    flow_step(4, CMD_READ_SHARED, y, "no others, SLC", 1'b1);
    run_wait(4, CMD_EVICT, y);
    flow_step_snoops(5, CMD_READ_SHARED, y, "owner, DCT fallback, SLC", clusters(4), 1'b1);
    expect_source(5, HOME, "fallback from the SLC");
    flow_finish(6, x);
  endtask

  // DCT off, dirty owner: SnpShared returns SC_PD data, which the slice hands
  // on and writes down because the line has no SLC copy.
  task automatic test_flow_rs_no_dct_dirty();
    line_addr_t x;
    x = FLOW_BASE + 10;
    wait_first_credit();
    set_ctrl(CTRL_NO_DCT);
    make_owner_dirty(1, x);
    flow_step_snoops(2, CMD_READ_SHARED, x, "owner, no DCT, snoop data", clusters(1), 1'b1);
    expect_source(2, HOME, "snoop data through the slice");
    expect_state(1, x, CS_SC);
    flow_finish(3, x);
  endtask

  task automatic test_flow_ru_dmt();
    line_addr_t x;
    x = FLOW_BASE + 11;
    wait_first_credit();
    flow_step(1, CMD_READ_UNIQUE, x, "no others, DMT", 1'b1);
    expect_subordinate_source(1, "unique read miss");
    expect_state(1, x, CS_UC);
    flow_finish(2, x);
  endtask

  task automatic test_flow_ru_dct();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 12;
    y = FLOW_BASE + 13;
    wait_first_credit();
    make_owner_dirty(1, x);
    flow_step_snoops(2, CMD_READ_UNIQUE, x, "owner, DCT", clusters(1), 1'b1);
    expect_source(2, node_id_t'(1), "forwarded by the owner");
    expect_state(2, x, CS_UD);
    expect_state(1, x, CS_I);

    // fallback: the owner dropped its clean copy, DMT serves the read
    flow_step(3, CMD_READ_SHARED, y, "no others, DMT", 1'b1);
    run_wait(3, CMD_EVICT, y);
    flow_step_snoops(4, CMD_READ_UNIQUE, y, "owner, DCT fallback, DMT", clusters(3), 1'b1);
    expect_subordinate_source(4, "unique read fallback");
    flow_finish(5, x);
  endtask

  task automatic test_flow_ru_others();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 14;
    y = FLOW_BASE + 15;
    wait_first_credit();

    // dirty owner and a sharer: SnpUnique to both, UD from the slice
    make_owner_dirty(1, x);
    flow_step(2, CMD_READ_SHARED, x, "owner, DCT", 1'b1);
    flow_step_snoops(3, CMD_READ_UNIQUE, x, "others, dirty data", clusters(1, 2), 1'b1);
    expect_source(3, HOME, "dirty data through the slice");
    expect_state(3, x, CS_UD);

    // clean sharers with no owner: SnpUnique to both, then DMT
    set_ctrl(CTRL_NO_DCT);
    flow_step(4, CMD_READ_SHARED, y, "no others, DMT", 1'b1);
    flow_step(5, CMD_READ_SHARED, y, "owner, no DCT, memory", 1'b1);
    set_ctrl(CTRL_ALL);
    flow_step_snoops(6, CMD_READ_UNIQUE, y, "others, DMT", clusters(4, 5), 1'b1);
    expect_subordinate_source(6, "unique read after clean snoops");
    flow_finish(7, x);
  endtask

  // A back-invalidation and a read under DCT never meet: a victim is never a
  // line with a transaction in flight, and a read that arrives after its line
  // was chosen waits and then misses in the SF. Each round fills one SF set
  // with dirty owners and then sends, in the same cycle, a DCT read of one
  // owned line and a read of a new line that needs a way of the set.
  task automatic test_flow_bi_dct();
    int         set;
    line_addr_t target;
    set = 9;
    wait_first_credit();
    for (int t = 0; t < sf_ways; t++) make_owner_dirty(t % 16, sf_line(set, 1 + t));
    for (int round = 0; round < 4; round++) begin
      target = sf_line(set, 1 + round);
      u_seq.expect_next(20 + round, "owner, DCT|no others, SLC|no others, DMT|no others, memory");
      u_seq.expect_next(24 + round, "no others, DMT");
      fork
        run(20 + round, CMD_READ_SHARED, target);
        run(24 + round, CMD_READ_SHARED, sf_line(set, 200 + round));
      join
      wait_quiet(20000);
    end
    wait_quiet(20000);
    if (sf_check_enabled) u_check.check_sf_superset();
    flow_finish(31, sf_line(set, 1));
  endtask

  // ---------------------------------------------------------------------------
  // WriteUniqueFull
  // ---------------------------------------------------------------------------

  task automatic test_flow_wuf_dwt(logic comp_ack);
    line_addr_t x;
    longint     dwt_before;
    x = FLOW_BASE + 16 + line_addr_t'(comp_ack);
    wait_first_credit();
    dwt_before = u_sub.dwt_writes;
    flow_step(1, CMD_WRITE_UNIQUE_FULL, x, "DWT", comp_ack);
    if (u_sub.dwt_writes != dwt_before + 1) $fatal(1, "%s: no DWT write", test_name);
    flow_finish(2, x);
  endtask

  task automatic test_flow_wuf_no_dwt(logic comp_ack);
    line_addr_t x;
    x = FLOW_BASE + 18 + line_addr_t'(comp_ack);
    wait_first_credit();
    set_ctrl(CTRL_NO_DWT);
    flow_step(1, CMD_WRITE_UNIQUE_FULL, x, "no snoops, written down", comp_ack);
    flow_finish(2, x);
  endtask

  // A dirty SLC copy is updated in place, never by DWT.
  task automatic test_flow_wuf_slc_dirty(logic comp_ack);
    line_addr_t x;
    x = FLOW_BASE + 20 + line_addr_t'(comp_ack);
    wait_first_credit();
    make_slc_dirty(1, x);
    flow_step(2, CMD_WRITE_UNIQUE_FULL, x, "no snoops, SLC", comp_ack);
    flow_finish(3, x);
  endtask

  // An owner rules DWT out, so the slice takes the data after snooping.
  task automatic test_flow_wuf_snoops(logic comp_ack);
    line_addr_t x;
    x = FLOW_BASE + 22 + line_addr_t'(comp_ack);
    wait_first_credit();
    make_owner_dirty(1, x);
    flow_step(2, CMD_READ_SHARED, x, "owner, DCT", 1'b1);
    flow_step_snoops(3, CMD_WRITE_UNIQUE_FULL, x, "snoops, written down", clusters(1, 2), comp_ack);
    expect_state(1, x, CS_I);
    expect_state(2, x, CS_I);
    flow_finish(4, x);
  endtask

  // Clean sharers with no owner allow DWT, sent after the snoops are answered.
  task automatic test_flow_wuf_dwt_snoops(logic comp_ack);
    line_addr_t x;
    x = FLOW_BASE + 24 + line_addr_t'(comp_ack);
    wait_first_credit();
    set_ctrl(CTRL_NO_DCT);
    flow_step(1, CMD_READ_SHARED, x, "no others, DMT", 1'b1);
    flow_step(2, CMD_READ_SHARED, x, "owner, no DCT, memory", 1'b1);
    flow_step_snoops(3, CMD_WRITE_UNIQUE_FULL, x, "DWT", clusters(1, 2), comp_ack);
    flow_finish(4, x);
  endtask

  // ---------------------------------------------------------------------------
  // Once reads and ReadNoSnp
  // ---------------------------------------------------------------------------

  // Without CompAck a miss uses ReadNoSnpSep with RespSepData and DataSepResp,
  // with CompAck it uses DMT, and an SLC hit is served by the slice.
  task automatic test_flow_read_once();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 40;
    y = FLOW_BASE + 41;
    wait_first_credit();
    flow_request(1, REQ_READ_ONCE, x, "no owner, Sep");
    flow_request(2, REQ_READ_ONCE, x, "no owner, DMT", 1'b1);
    flow_request(3, REQ_READ_ONCE_CLEAN_INVALID, x, "no owner, Sep", 1'b0, 16, SIZE_16);
    flow_request(4, REQ_READ_ONCE_MAKE_INVALID, x, "no owner, DMT", 1'b1, 32, SIZE_4);
    make_slc_clean(5, y);
    flow_request(6, REQ_READ_ONCE, y, "no owner, SLC");
    flow_request(6, REQ_READ_ONCE, y, "no owner, SLC", 1'b1);
    set_ctrl(CTRL_NO_DMT);
    flow_request(7, REQ_READ_ONCE, x, "no owner, memory");
    flow_request(7, REQ_READ_ONCE, x, "no owner, memory", 1'b1);
    flow_finish(8, x);
  endtask

  task automatic test_flow_read_once_owner();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 42;
    y = FLOW_BASE + 43;
    wait_first_credit();
    make_owner_dirty(1, x);
    flow_request(2, REQ_READ_ONCE, x, "owner, DCT", 1'b0, 0, SIZE_64, 2'b00, clusters(1), 1'b1);
    expect_state(1, x, CS_UD);
    flow_request(3, REQ_READ_ONCE, x, "owner, DCT", 1'b1);
    set_ctrl(CTRL_NO_DCT);
    flow_request(4, REQ_READ_ONCE, x, "owner, no DCT, snoop data", 1'b1);
    set_ctrl(CTRL_ALL);
    flow_step(5, CMD_READ_SHARED, y, "no others, DMT", 1'b1);
    run_wait(5, CMD_EVICT, y);
    flow_request(6, REQ_READ_ONCE, y, "owner, DCT fallback, memory");
    flow_finish(7, x);
  endtask

  task automatic test_flow_read_no_snp();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 44;
    y = FLOW_BASE + 45;
    wait_first_credit();
    flow_request(1, REQ_READ_NO_SNP, x, "Sep");
    flow_request(1, REQ_READ_NO_SNP, x, "DMT", 1'b1);
    flow_request(2, REQ_READ_NO_SNP, x, "Sep", 1'b0, 8, SIZE_8);
    make_slc_clean(3, y);
    flow_request(4, REQ_READ_NO_SNP, y, "SLC");
    set_ctrl(CTRL_NO_DMT);
    flow_request(5, REQ_READ_NO_SNP, x, "memory");
    flow_request(5, REQ_READ_NO_SNP, x, "memory", 1'b1);
    flow_finish(6, x);
  endtask

  // ---------------------------------------------------------------------------
  // Immediate writes
  // ---------------------------------------------------------------------------

  // One WriteNoSnp or WriteUnique, partial or full, with or without DWT and
  // CompAck, ordered or not, to a line that no cluster holds.
  task automatic test_flow_write(req_opcode_e op, logic dwt, logic comp_ack, logic ordered);
    line_addr_t x;
    logic       partial;
    longint     dwt_before;
    string      cond;
    partial = op inside {REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL};
    x = FLOW_BASE + 48 + line_addr_t'(op) * 8 + line_addr_t'({dwt, comp_ack, ordered});
    wait_first_credit();
    if (!dwt) set_ctrl(CTRL_NO_DWT);
    dwt_before = u_sub.dwt_writes;
    if (op inside {REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL}) begin
      if (ordered) cond = "ordered, written down";
      else if (dwt) cond = "DWT";
      else cond = "no DWT, written down";
    end else begin
      if (ordered) cond = "ordered, no snoops, written down";
      else if (dwt) cond = "DWT";
      else cond = "no snoops, written down";
    end
    flow_request(2, op, x, cond, comp_ack | ordered, partial ? 24 : 0, partial ? SIZE_8 : SIZE_64,
                 ordered ? 2'b01 : 2'b00);
    if ((u_sub.dwt_writes != dwt_before) != (dwt && !ordered))
      $fatal(1, "%s: %0d DWT writes", test_name, u_sub.dwt_writes - dwt_before);
    flow_finish(3, x);
  endtask

  // WriteUniquePtl over an owner's partial dirty data. The owner has written
  // some bytes and sends WriteBackPtl just after the WriteUniquePtl, so the
  // snoop finds the copy-back in flight and is answered with SnpRespDataPtl.
  task automatic test_flow_wup_merge_ptl();
    line_addr_t x;
    cmd_t       write;
    cmd_t       back;
    longint     partial_before;
    x = FLOW_BASE + 30;
    wait_first_credit();
    make_owner_dirty(1, x);
    partial_before = u_cluster.partial_snoop_data;
    write          = request_command(REQ_WRITE_UNIQUE_PTL, x);
    write.offset   = 6'd16;
    write.size     = SIZE_16;
    back           = request_command(REQ_WRITE_BACK_PTL, x);
    u_seq.expect_next(2, "snoops, written down|snoops, SLC|no snoops, SLC", clusters(1), 1'b1);
    u_seq.expect_next(1, "kept or dropped|written down");
    u_cluster.run_cmd(2, write);
    repeat (3) @(posedge clk);
    u_cluster.run_cmd(1, back);
    wait_quiet(10000);
    $display("%s: %0d SnpRespDataPtl answers", test_name,
             u_cluster.partial_snoop_data - partial_before);
    if (u_cluster.partial_snoop_data == partial_before)
      $fatal(1, "%s: the snoop met no partial copy-back", test_name);
    expect_state(1, x, CS_I);
    flow_finish(3, x);
  endtask

  // WriteUniquePtl while the owner's WriteBackFull is in flight: either order
  // gives the requester's bytes over the owner's dirty line.
  task automatic test_flow_wup_wbf_inflight();
    line_addr_t x;
    cmd_t       write;
    x = FLOW_BASE + 31;
    wait_first_credit();
    for (int round = 0; round < 4; round++) begin
      make_owner_dirty(1, x);
      write        = request_command(REQ_WRITE_UNIQUE_PTL, x);
      write.offset = 6'd40;
      write.size   = SIZE_8;
      u_seq.expect_next(2, "snoops, written down|snoops, SLC|no snoops, SLC|no snoops, written down");
      u_seq.expect_next(1, "kept or dropped|written down");
      if (round % 2 == 0) begin
        u_cluster.run_cmd(2, write);
        repeat (round) @(posedge clk);
        run(1, CMD_WRITE_BACK_FULL, x);
      end else begin
        run(1, CMD_WRITE_BACK_FULL, x);
        repeat (round) @(posedge clk);
        u_cluster.run_cmd(2, write);
      end
      wait_quiet(10000);
      expect_state(1, x, CS_I);
      run_wait(3, CMD_READ_SHARED, x);
    end
    flow_finish(4, x);
  endtask

  // A DWT write cancelled after the subordinate's DBIDResp: the subordinate
  // reports the cancel, the requester gets a normal Comp, the line keeps its
  // value and the cancel is logged.
  task automatic test_flow_dwt_cancel(req_opcode_e op);
    line_addr_t x;
    logic       partial;
    x       = FLOW_BASE + 32 + line_addr_t'(op == REQ_WRITE_UNIQUE_PTL);
    partial = op == REQ_WRITE_UNIQUE_PTL;
    wait_first_credit();
    u_cluster.cancel_writes(2, 1);
    flow_request(2, op, x, "DWT, cancelled", 1'b0, partial ? 8 : 0, partial ? SIZE_8 : SIZE_64);
    expect_log_code(4'hB, x, "DWT cancel");
    flow_request(3, REQ_READ_ONCE, x, "no owner, Sep");
    flow_request(4, op, x, "DWT", 1'b1, partial ? 8 : 0, partial ? SIZE_8 : SIZE_64);
    flow_finish(5, x);
  endtask

  // ---------------------------------------------------------------------------
  // Late CompAck and subordinate cancel
  // ---------------------------------------------------------------------------

  localparam int FLOW_ACK_HOLD = 400;

  bit         flow_watch = 1'b0;
  line_addr_t flow_watch_line;
  int         flow_watch_writer;
  longint     flow_comp_at;
  longint     flow_ack_at;
  longint     flow_read_down_at;

  // Comp to the writer, the writer's CompAck at the slice, and the first
  // downstream read of the line
  always @(posedge clk) begin
    if (rst_n && flow_watch) begin
      rsp_flit_t r;
      req_flit_t q;
      r = rsp_flit_t'(tx_rsp_flit);
      if (tx_rsp_flitv && int'(r.tgt_id) == flow_watch_writer && flow_comp_at < 0 &&
          r.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP})
        flow_comp_at = cycle;
      r = rsp_flit_t'(rx_rsp_flit);
      if (rx_rsp_flitv && int'(r.src_id) == flow_watch_writer && r.opcode == RSP_COMP_ACK)
        flow_ack_at = cycle;
      q = req_flit_t'(tx_req_flit);
      if (tx_req_flitv && flow_read_down_at < 0 &&
          q.opcode inside {REQ_READ_NO_SNP, REQ_READ_NO_SNP_SEP} &&
          q.addr[PA_W-1:LINE_OFFSET_W] == flow_watch_line)
        flow_read_down_at = cycle;
    end
  end

  // A WriteUniqueFull whose CompAck is held back, with a read of the line
  // queued behind it. The write releases the line only on its CompAck, so
  // the read must not go downstream before the CompAck has arrived.
  task automatic test_flow_write_ack_late(logic dwt);
    line_addr_t x;
    cmd_t       write;
    longint     start;
    x = FLOW_BASE + 42'h800 + line_addr_t'(dwt);
    wait_first_credit();
    if (!dwt) set_ctrl(CTRL_NO_DWT);

    flow_watch_line   = x;
    flow_watch_writer = 1;
    flow_comp_at      = -1;
    flow_ack_at       = -1;
    flow_read_down_at = -1;
    flow_watch        = 1'b1;
    u_cluster.hold_comp_ack(1, x, FLOW_ACK_HOLD);
    write              = request_command(REQ_WRITE_UNIQUE_FULL, x);
    write.exp_comp_ack = 1'b1;
    u_seq.expect_next(1, dwt ? "DWT" : "no snoops, written down");
    u_seq.expect_next(3, "no others, DMT");
    u_cluster.run_cmd(1, write);
    start = cycle;
    while (flow_comp_at < 0) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "%s: no Comp for the write", test_name);
    end
    repeat (20) @(posedge clk);
    run(3, CMD_READ_SHARED, x);
    wait_quiet(10000);
    flow_watch = 1'b0;

    $display("%s: Comp at %0d, CompAck at %0d, read sent down at %0d", test_name, flow_comp_at,
             flow_ack_at, flow_read_down_at);
    if (flow_ack_at < flow_comp_at + FLOW_ACK_HOLD)
      $fatal(1, "%s: CompAck arrived %0d cycles after Comp, held for %0d", test_name,
             flow_ack_at - flow_comp_at, FLOW_ACK_HOLD);
    if (flow_read_down_at <= flow_ack_at)
      $fatal(1, "%s: the read went downstream at %0d, before the CompAck at %0d", test_name,
             flow_read_down_at, flow_ack_at);
    expect_subordinate_source(3, "read behind the write");
    flow_finish(4, x);
  endtask

  // A DWT WriteNoSnp with ExpCompAck cancelled after the subordinate's
  // DBIDResp. The subordinate reports the cancel in its Comp, the requester
  // gets a normal Comp, the line keeps its value and the cancel is logged.
  task automatic test_flow_wns_dwt_cancel(req_opcode_e op);
    line_addr_t x;
    logic       partial;
    longint     cancels_before;
    partial = op == REQ_WRITE_NO_SNP_PTL;
    x       = FLOW_BASE + 42'h802 + line_addr_t'(partial);
    wait_first_credit();
    cancels_before = u_sub.cancels;
    u_cluster.cancel_writes(2, 1);
    flow_request(2, op, x, "DWT, cancelled", 1'b1, partial ? 16 : 0, partial ? SIZE_16 : SIZE_64);
    if (u_sub.cancels != cancels_before + 1)
      $fatal(1, "%s: %0d cancels reached the subordinates", test_name,
             u_sub.cancels - cancels_before);
    expect_log_code(4'hB, x, "DWT cancel");
    flow_request(3, REQ_READ_ONCE, x, "no owner, Sep");
    flow_request(4, op, x, "DWT", 1'b1, partial ? 16 : 0, partial ? SIZE_16 : SIZE_64);
    flow_finish(5, x);
  endtask

  // ---------------------------------------------------------------------------
  // Dataless requests and CMOs
  // ---------------------------------------------------------------------------

  // Line states for dataless and CMO requests: absent (no copy anywhere),
  // clean (shared by two clusters), dirty (owned UD by one cluster), and
  // dirty in the SLC with no cluster copy.
  task automatic make_shared(int a, int b, line_addr_t addr);
    run_wait(a, CMD_READ_SHARED, addr);
    run_wait(b, CMD_READ_SHARED, addr);
  endtask

  task automatic test_flow_clean_unique();
    line_addr_t x;
    line_addr_t y;
    line_addr_t z;
    x = FLOW_BASE + 34;
    y = FLOW_BASE + 35;
    z = FLOW_BASE + 36;
    wait_first_credit();
    flow_request(1, REQ_CLEAN_UNIQUE, x, "no others", 1'b1);
    make_shared(2, 3, y);
    flow_request(3, REQ_CLEAN_UNIQUE, y, "others", 1'b1, 0, SIZE_64, 2'b00, clusters(2), 1'b1);
    expect_state(2, y, CS_I);
    make_owner_dirty(4, z);
    flow_step(5, CMD_READ_SHARED, z, "owner, DCT", 1'b1);
    flow_request(5, REQ_CLEAN_UNIQUE, z, "others, dirty data", 1'b1, 0, SIZE_64, 2'b00,
                 clusters(4), 1'b1);
    flow_finish(6, z);
  endtask

  task automatic test_flow_make_unique();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 37;
    y = FLOW_BASE + 38;
    wait_first_credit();
    flow_request(1, REQ_MAKE_UNIQUE, x, "no others", 1'b1);
    make_shared(2, 3, y);
    flow_request(4, REQ_MAKE_UNIQUE, y, "others", 1'b1, 0, SIZE_64, 2'b00, clusters(2, 3), 1'b1);
    flow_finish(5, x);
  endtask

  task automatic test_flow_evict_stash();
    line_addr_t x;
    cmd_t       stash;
    x = FLOW_BASE + 39;
    wait_first_credit();
    run_wait(1, CMD_READ_SHARED, x);
    flow_request(1, REQ_EVICT, x, "evict");
    run_wait(2, CMD_READ_SHARED, x);
    flow_request(2, REQ_WRITE_EVICT_OR_EVICT, x, "evict", 1'b1);
    flow_request(3, REQ_STASH_ONCE_SHARED, x, "no stash snoop");
    stash                 = request_command(REQ_STASH_ONCE_UNIQUE, x);
    stash.stash_nid_valid = 1'b1;
    stash.stash_nid       = node_id_t'(5);
    u_seq.expect_next(3, "stash snoop", clusters(5), 1'b1);
    u_cluster.run_cmd(3, stash);
    wait_quiet(10000);
    stash.stash_nid = node_id_t'(3);
    u_seq.expect_next(3, "no stash snoop", '0, 1'b1);
    u_cluster.run_cmd(3, stash);
    wait_quiet(10000);
    flow_finish(6, x);
  endtask

  // One CMO over an absent, a clean shared, a dirty owned and an SLC-dirty line
  task automatic test_flow_cmo(req_opcode_e op);
    line_addr_t absent;
    line_addr_t clean;
    line_addr_t dirty;
    line_addr_t slc;
    string      dirty_cond;
    int         base;
    base   = 64 + int'(op - REQ_CLEAN_SHARED) * 4;
    absent = FLOW_BASE + line_addr_t'(base);
    clean  = FLOW_BASE + line_addr_t'(base + 1);
    dirty  = FLOW_BASE + line_addr_t'(base + 2);
    slc    = FLOW_BASE + line_addr_t'(base + 3);
    dirty_cond = (op == REQ_MAKE_INVALID) ? "invalidate" : "dirty data";
    wait_first_credit();
    flow_request(1, op, absent, (op == REQ_MAKE_INVALID) ? "invalidate" : "no dirty data",
                 1'b0, 0, SIZE_64, 2'b00, '0, 1'b1);
    make_shared(2, 3, clean);
    flow_request(4, op, clean, (op == REQ_MAKE_INVALID) ? "invalidate" : "no dirty data",
                 1'b0, 0, SIZE_64, 2'b00, clusters(2, 3), 1'b1);
    make_owner_dirty(5, dirty);
    flow_request(6, op, dirty, dirty_cond, 1'b0, 0, SIZE_64, 2'b00, clusters(5), 1'b1);
    make_slc_dirty(7, slc);
    flow_request(8, op, slc, (op == REQ_MAKE_INVALID) ? "invalidate" : "no dirty data",
                 1'b0, 0, SIZE_64, 2'b00, '0, 1'b1);
    run_wait(9, CMD_READ_SHARED, clean);
    run_wait(9, CMD_READ_SHARED, dirty);
    flow_finish(9, slc);
  endtask

  // ---------------------------------------------------------------------------
  // Copy-backs
  // ---------------------------------------------------------------------------

  task automatic test_flow_copy_back();
    line_addr_t x;
    line_addr_t y;
    x = FLOW_BASE + 26;
    y = FLOW_BASE + 27;
    wait_first_credit();
    make_owner_dirty(1, x);
    flow_step(1, CMD_WRITE_BACK_FULL, x, "kept or dropped");
    flow_step(2, CMD_READ_SHARED, y, "no others, DMT", 1'b1);
    flow_step(2, CMD_WRITE_EVICT_FULL, y, "kept or dropped");
    flow_step(3, CMD_READ_SHARED, y, "no others, SLC", 1'b1);
    flow_step(3, CMD_EVICT, y, "evict");
    flow_finish(4, x);
  endtask

  // A sharer's WriteEvictFull while another cluster owns the line SD carries
  // data newer than memory. Once MakeInvalid drops the owner's copy, the line
  // must read as memory, so no clean SLC copy of the evicted data may remain.
  task automatic test_flow_evict_sharer_of_owner();
    line_addr_t x;
    x = FLOW_BASE + 28;
    wait_first_credit();
    make_owner_dirty(1, x);
    flow_step_snoops(2, CMD_READ_SHARED, x, "owner, DCT", clusters(1), 1'b1);
    expect_state(1, x, CS_SD);
    expect_state(2, x, CS_SC);
    flow_step(2, CMD_WRITE_EVICT_FULL, x, "kept or dropped");
    flow_request(3, REQ_MAKE_INVALID, x, "invalidate", 1'b0, 0, SIZE_64, 2'b00, clusters(1), 1'b1);
    expect_state(1, x, CS_I);
    flow_finish(4, x);
  endtask

  // ---------------------------------------------------------------------------
  // MakeReadUnique over a dirty owner
  // ---------------------------------------------------------------------------

  localparam line_addr_t MRU_BASE = FLOW_BASE + 42'h900;
  localparam int MRU_SETTLE = 100;

  // The SF must list exactly the clusters of presence and record owner (-1
  // for none).
  task automatic expect_sf(line_addr_t addr, presence_t presence, int owner);
    presence_t listed;
    if (u_check.sf_way(addr, listed) < 0) listed = '0;
    if (listed != presence || u_check.sf_owner(addr) != owner)
      $fatal(1, "%s: SF lists %h with owner %0d for line %h, expected %h with owner %0d", test_name,
             listed, u_check.sf_owner(addr), addr, presence, owner);
  endtask

  // The tag is written at the pass and the data some cycles after it
  // arrives, so the arrays are read once the slice has been idle a while.
  task automatic expect_slc_dirty(line_addr_t addr, line_t data);
    logic         dirty;
    int           way;
    line_t        held;
    line_poison_t poison;
    repeat (MRU_SETTLE) @(posedge clk);
    way = u_check.slc_way(addr, dirty);
    if (way < 0 || !dirty) $fatal(1, "%s: line %h is not dirty in the SLC", test_name, addr);
    held = u_check.slc_line(addr, way, poison);
    if (held != data || poison != '0) begin
      $display("%s: SLC line %h holds %h", test_name, addr, held);
      $display("%s: cluster 2 wrote      %h", test_name, data);
      $fatal(1, "%s: SLC copy of line %h does not hold the bytes cluster 2 wrote", test_name, addr);
    end
  endtask

  // Cluster 2 writes the line and cluster 1 reads it by DCT, so cluster 2
  // stays the SD owner beside cluster 1 in SC. The slice never sees the
  // data, so the written bytes exist only in the two cluster copies.
  task automatic mru_setup(line_addr_t addr, output line_t written);
    logic dirty;
    make_owner_dirty(2, addr);
    flow_step_snoops(1, CMD_READ_SHARED, addr, "owner, DCT", clusters(2), 1'b1);
    expect_state(1, addr, CS_SC);
    expect_state(2, addr, CS_SD);
    expect_sf(addr, clusters(1, 2), 2);
    written = current_data(addr);
    if (u_sub.peek(addr) == written || u_check.slc_way(addr, dirty) >= 0)
      $fatal(1, "%s: the bytes of line %h reached the SLC or memory before the test", test_name,
             addr);
  endtask

  // The grant must be UD (Resp UC_PD), forwarded by the owner with DCT or
  // sent by the slice with the owner's I_PD data without it.
  task automatic mru_from_sharer(line_addr_t addr, logic dct, line_t written);
    flow_request(1, REQ_MAKE_READ_UNIQUE, addr, dct ? "owner, DCT" : "others, dirty data", 1'b1, 0,
                 SIZE_64, 2'b00, clusters(2), 1'b1);
    if (u_cluster.last_skipped[1]) $fatal(1, "%s: MakeReadUnique was not sent", test_name);
    expect_source(1, dct ? node_id_t'(2) : HOME, "MakeReadUnique data");
    if (u_cluster.last_grant[1] != CS_UD)
      $fatal(1, "%s: MakeReadUnique of line %h granted %s, expected UD", test_name, addr,
             cs_name(u_cluster.last_grant[1]));
    expect_state(1, addr, CS_UD);
    expect_state(2, addr, CS_I);
    expect_sf(addr, clusters(1), 1);
    if (u_cluster.peek_image(1, addr) != written)
      $fatal(1, "%s: cluster 1 does not hold the bytes cluster 2 wrote to %h", test_name, addr);
  endtask

  // Cluster 1 (SC) sends MakeReadUnique while cluster 2 owns the line SD.
  // Line x is then written back and read by cluster 3 from the SLC, and line
  // y is snooped by a read of cluster 3 while cluster 1 holds it.
  task automatic test_mru_sc_owner_sd(logic dct);
    line_addr_t x;
    line_addr_t y;
    line_t      written_x;
    line_t      written_y;
    x = MRU_BASE + line_addr_t'(2 * dct);
    y = x + 1;
    wait_first_credit();

    mru_setup(x, written_x);
    mru_setup(y, written_y);
    if (!dct) set_ctrl(CTRL_NO_DCT);
    mru_from_sharer(x, dct, written_x);
    mru_from_sharer(y, dct, written_y);

    // copy-back, then a read from the SLC
    flow_step(1, CMD_WRITE_BACK_FULL, x, "kept or dropped");
    expect_state(1, x, CS_I);
    expect_sf(x, '0, -1);
    expect_slc_dirty(x, written_x);
    flow_step_snoops(3, CMD_READ_SHARED, x, "no others, SLC", '0, 1'b1);
    expect_source(3, HOME, "SLC copy");
    expect_state(3, x, CS_UC);

    // snoop of the new owner
    if (dct) begin
      flow_step_snoops(3, CMD_READ_SHARED, y, "owner, DCT", clusters(1), 1'b1);
      expect_source(3, node_id_t'(1), "forwarded by the new owner");
      expect_state(1, y, CS_SD);
      flow_step(1, CMD_WRITE_BACK_FULL, y, "kept or dropped");
      expect_state(1, y, CS_I);
      expect_slc_dirty(y, written_y);
    end else begin
      flow_step_snoops(3, CMD_READ_SHARED, y, "owner, no DCT, snoop data", clusters(1), 1'b1);
      expect_source(3, HOME, "snoop data through the slice");
      expect_state(1, y, CS_SC);
      if (u_sub.peek(y) != written_y)
        $fatal(1, "%s: memory line %h does not hold the bytes cluster 2 wrote", test_name, y);
    end
    expect_state(3, y, CS_SC);

    wait_quiet(20000);
    repeat (MRU_SETTLE) @(posedge clk);
    u_check.check_memory_image();
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatcher
  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Request opcodes from every state pair
  // ---------------------------------------------------------------------------

  // State of a cluster other than the requester after the request, with DCT
  // enabled (interface.rst sections 4.2 to 4.5)
  function automatic cstate_e opcode_other_after(req_opcode_e op, cstate_e s);
    case (op)
      REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED: begin
        if (s == CS_UC) return CS_SC;
        if (s == CS_UD) return CS_SD;
        return s;
      end
      REQ_READ_UNIQUE, REQ_READ_PREFER_UNIQUE, REQ_MAKE_READ_UNIQUE, REQ_CLEAN_UNIQUE,
      REQ_MAKE_UNIQUE, REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_WRITE_UNIQUE_PTL,
      REQ_WRITE_UNIQUE_FULL:
      return CS_I;
      REQ_CLEAN_SHARED: begin
        if (s == CS_UD) return CS_UC;
        if (s == CS_SD) return CS_SC;
        return s;
      end
      default: return s;
    endcase
  endfunction

  // State of the requester afterwards. Requests that the cluster model does
  // not send from its state (a read or write over its own dirty copy) leave
  // it unchanged.
  function automatic cstate_e opcode_requester_after(req_opcode_e op, cstate_e s, cstate_e held);
    case (op)
      REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED: begin
        if (s != CS_I) return s;
        return (held == CS_I) ? CS_UC : CS_SC;
      end
      REQ_READ_UNIQUE, REQ_READ_PREFER_UNIQUE, REQ_MAKE_READ_UNIQUE: begin
        if (cs_unique(s)) return s;
        if (s == CS_SD && op != REQ_MAKE_READ_UNIQUE) return s;
        return (cs_dirty(held) || s == CS_SD) ? CS_UD : CS_UC;
      end
      REQ_CLEAN_UNIQUE: begin
        if (s == CS_SC) return CS_UC;
        if (s == CS_I) return CS_I;
        return CS_UD;
      end
      REQ_MAKE_UNIQUE: return CS_UD;
      REQ_EVICT, REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL,
      REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_EVICT_FULL, REQ_WRITE_EVICT_OR_EVICT:
      return cs_dirty(s) ? s : CS_I;
      REQ_WRITE_BACK_FULL: return CS_I;
      REQ_WRITE_BACK_PTL: return cs_dirty(s) ? CS_I : s;
      REQ_WRITE_CLEAN_FULL: begin
        if (s == CS_UD) return CS_UC;
        if (s == CS_SD) return CS_SC;
        return s;
      end
      default: return s;
    endcase
  endfunction

  // Put a line in the given states at the requester, one other cluster and a
  // helper that holds a shared copy where one is needed
  task automatic place_states(int requester, cstate_e own, int other, cstate_e held, int helper,
                              line_addr_t addr);
    int unique_holder;
    int sharer;
    unique_holder = -1;
    sharer        = -1;
    if (own != CS_I && held != CS_I) begin
      unique_holder = cs_dirty(own) ? requester : other;
      sharer        = cs_dirty(own) ? other : requester;
    end else if (own != CS_I) begin
      unique_holder = requester;
      if (own inside {CS_SC, CS_SD}) sharer = helper;
    end else if (held != CS_I) begin
      unique_holder = other;
      if (held inside {CS_SC, CS_SD}) sharer = helper;
    end
    if (unique_holder < 0) return;
    if (cs_dirty(own) || cs_dirty(held)) begin
      run(unique_holder, CMD_READ_UNIQUE, addr);
      run(unique_holder, CMD_STORE, addr);
    end else begin
      run(unique_holder, CMD_READ_SHARED, addr);
    end
    wait_quiet(5000);
    if (sharer >= 0) run_wait(sharer, CMD_READ_SHARED, addr);
  endtask

  task automatic test_bfm_opcodes();
    req_opcode_e ops          [$];
    cstate_e     states       [5];
    int          requester;
    int          other;
    int          helper;
    int          reader;
    int          line;
    int          combinations;
    line_addr_t  addr;
    ops = '{
        REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED, REQ_READ_UNIQUE,
        REQ_READ_PREFER_UNIQUE, REQ_MAKE_READ_UNIQUE, REQ_READ_ONCE, REQ_READ_ONCE_CLEAN_INVALID,
        REQ_READ_ONCE_MAKE_INVALID, REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE, REQ_EVICT,
        REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED, REQ_CLEAN_SHARED, REQ_CLEAN_INVALID,
        REQ_MAKE_INVALID, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_BACK_PTL,
        REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL, REQ_WRITE_EVICT_OR_EVICT,
        REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL
    };
    states       = '{CS_I, CS_UC, CS_UD, CS_SC, CS_SD};
    requester    = 2;
    other        = 5;
    helper       = 9;
    reader       = 14;
    line         = 0;
    combinations = 0;
    wait_first_credit();
    foreach (ops[i]) begin
      foreach (states[own_index]) begin
        foreach (states[held_index]) begin
          cstate_e own;
          cstate_e held;
          cstate_e own_after;
          cstate_e held_after;
          cmd_t    request;
          logic    non_snoop;
          own       = states[own_index];
          held      = states[held_index];
          non_snoop = ops[i] inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL};
          // one unique or dirty copy at most, and no copy at all under WriteNoSnp
          if (cs_unique(own) && held != CS_I) continue;
          if (cs_unique(held) && own != CS_I) continue;
          if (cs_dirty(own) && cs_dirty(held)) continue;
          if (non_snoop && (held != CS_I || !(own inside {CS_I, CS_UC}))) continue;
          addr = BASE + 42'h30000 + line_addr_t'(line);
          line++;
          place_states(requester, own, other, held, helper, addr);
          expect_state(requester, addr, own);
          expect_state(other, addr, held);

          request = request_command(ops[i], addr);
          if (!opcode_line_only(ops[i])) begin
            request.size   = req_size_e'($urandom_range(6, 0));
            request.offset = 6'($urandom());
          end
          if (ops[i] inside {REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_PTL,
                             REQ_WRITE_NO_SNP_FULL, REQ_READ_ONCE, REQ_READ_NO_SNP})
            request.exp_comp_ack = 1'($urandom());
          if (ops[i] inside {REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL} && line % 3 == 0)
            request.order = 2'b01;
          if (ops[i] inside {REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED}) begin
            request.stash_nid_valid = 1'b1;
            request.stash_nid       = node_id_t'(other);
          end
          u_cluster.run_cmd(requester, request);
          wait_quiet(5000);

          own_after  = opcode_requester_after(ops[i], own, held);
          held_after = opcode_other_after(ops[i], held);
          // a request the model does not send from its state changes no other copy
          if (u_cluster.last_skipped[requester]) held_after = held;
          expect_state(requester, addr, own_after);
          expect_state(other, addr, held_after);

          // read the line back through the slice from a cluster with no copy
          run_wait(reader, CMD_READ_SHARED, addr);
          combinations++;
        end
      end
    end
    $display("bfm_opcodes: %0d opcode and state combinations, %0d commands not sent",
             combinations, u_cluster.commands_skipped);
    finish();
  endtask

  initial begin select_test("flow_rs_slc");              test_flow_rs_slc();                                       end
  initial begin select_test("flow_rs_dmt");              test_flow_rs_dmt();                                       end
  initial begin select_test("flow_rs_memory");           test_flow_rs_memory();                                    end
  initial begin select_test("flow_rs_sharers");          test_flow_rs_sharers();                                   end
  initial begin select_test("flow_rs_dct");              test_flow_rs_dct();                                       end
  initial begin select_test("flow_rs_dct_fallback");     test_flow_rs_dct_fallback();                              end
  initial begin select_test("flow_rs_no_dct_dirty");     test_flow_rs_no_dct_dirty();                              end
  initial begin select_test("flow_ru_dmt");              test_flow_ru_dmt();                                       end
  initial begin select_test("flow_ru_dct");              test_flow_ru_dct();                                       end
  initial begin select_test("flow_ru_others");           test_flow_ru_others();                                    end
  initial begin select_test("flow_bi_dct");              test_flow_bi_dct();                                       end
  initial begin select_test("flow_wuf_dwt");             test_flow_wuf_dwt(1'b0);                                  end
  initial begin select_test("flow_wuf_dwt_ack");         test_flow_wuf_dwt(1'b1);                                  end
  initial begin select_test("flow_wuf_no_dwt");          test_flow_wuf_no_dwt(1'b0);                               end
  initial begin select_test("flow_wuf_no_dwt_ack");      test_flow_wuf_no_dwt(1'b1);                               end
  initial begin select_test("flow_wuf_slc_dirty");       test_flow_wuf_slc_dirty(1'b0);                            end
  initial begin select_test("flow_wuf_slc_dirty_ack");   test_flow_wuf_slc_dirty(1'b1);                            end
  initial begin select_test("flow_wuf_snoops");          test_flow_wuf_snoops(1'b0);                               end
  initial begin select_test("flow_wuf_snoops_ack");      test_flow_wuf_snoops(1'b1);                               end
  initial begin select_test("flow_wuf_dwt_snoops");      test_flow_wuf_dwt_snoops(1'b0);                           end
  initial begin select_test("flow_wuf_dwt_snoops_ack");  test_flow_wuf_dwt_snoops(1'b1);                           end
  initial begin select_test("flow_copy_back");           test_flow_copy_back();                                    end
  initial begin select_test("flow_read_once");           test_flow_read_once();                                    end
  initial begin select_test("flow_read_once_owner");     test_flow_read_once_owner();                              end
  initial begin select_test("flow_read_no_snp");         test_flow_read_no_snp();                                  end
  initial begin select_test("flow_wup_merge_ptl");       test_flow_wup_merge_ptl();                                end
  initial begin select_test("flow_wup_wbf_inflight");    test_flow_wup_wbf_inflight();                             end
  initial begin select_test("flow_dwt_cancel_full");     test_flow_dwt_cancel(REQ_WRITE_UNIQUE_FULL);              end
  initial begin select_test("flow_dwt_cancel_ptl");      test_flow_dwt_cancel(REQ_WRITE_UNIQUE_PTL);               end
  initial begin select_test("flow_clean_unique");        test_flow_clean_unique();                                 end
  initial begin select_test("flow_make_unique");         test_flow_make_unique();                                  end
  initial begin select_test("flow_evict_stash");         test_flow_evict_stash();                                  end
  initial begin select_test("flow_clean_shared");        test_flow_cmo(REQ_CLEAN_SHARED);                          end
  initial begin select_test("flow_clean_invalid");       test_flow_cmo(REQ_CLEAN_INVALID);                         end
  initial begin select_test("flow_make_invalid");        test_flow_cmo(REQ_MAKE_INVALID);                          end
  initial begin select_test("flow_evict_sharer_of_owner"); test_flow_evict_sharer_of_owner(); end
  initial begin select_test("flow_wns_full_dwt");        test_flow_write(REQ_WRITE_NO_SNP_FULL, 1'b1, 1'b0, 1'b0); end
  initial begin select_test("flow_wns_full_dwt_ack");    test_flow_write(REQ_WRITE_NO_SNP_FULL, 1'b1, 1'b1, 1'b0); end
  initial begin select_test("flow_wns_full_no_dwt");     test_flow_write(REQ_WRITE_NO_SNP_FULL, 1'b0, 1'b0, 1'b0); end
  initial begin select_test("flow_wns_full_no_dwt_ack"); test_flow_write(REQ_WRITE_NO_SNP_FULL, 1'b0, 1'b1, 1'b0); end
  initial begin select_test("flow_wns_full_ordered");    test_flow_write(REQ_WRITE_NO_SNP_FULL, 1'b1, 1'b1, 1'b1); end
  initial begin select_test("flow_wns_ptl_dwt");         test_flow_write(REQ_WRITE_NO_SNP_PTL, 1'b1, 1'b0, 1'b0);  end
  initial begin select_test("flow_wns_ptl_dwt_ack");     test_flow_write(REQ_WRITE_NO_SNP_PTL, 1'b1, 1'b1, 1'b0);  end
  initial begin select_test("flow_wns_ptl_no_dwt");      test_flow_write(REQ_WRITE_NO_SNP_PTL, 1'b0, 1'b0, 1'b0);  end
  initial begin select_test("flow_wns_ptl_no_dwt_ack");  test_flow_write(REQ_WRITE_NO_SNP_PTL, 1'b0, 1'b1, 1'b0);  end
  initial begin select_test("flow_wns_ptl_ordered");     test_flow_write(REQ_WRITE_NO_SNP_PTL, 1'b1, 1'b1, 1'b1);  end
  initial begin select_test("flow_wu_full_dwt");         test_flow_write(REQ_WRITE_UNIQUE_FULL, 1'b1, 1'b0, 1'b0); end
  initial begin select_test("flow_wu_full_dwt_ack");     test_flow_write(REQ_WRITE_UNIQUE_FULL, 1'b1, 1'b1, 1'b0); end
  initial begin select_test("flow_wu_full_no_dwt");      test_flow_write(REQ_WRITE_UNIQUE_FULL, 1'b0, 1'b0, 1'b0); end
  initial begin select_test("flow_wu_full_no_dwt_ack");  test_flow_write(REQ_WRITE_UNIQUE_FULL, 1'b0, 1'b1, 1'b0); end
  initial begin select_test("flow_wu_full_ordered");     test_flow_write(REQ_WRITE_UNIQUE_FULL, 1'b1, 1'b1, 1'b1); end
  initial begin select_test("flow_wu_ptl_dwt");          test_flow_write(REQ_WRITE_UNIQUE_PTL, 1'b1, 1'b0, 1'b0);  end
  initial begin select_test("flow_wu_ptl_dwt_ack");      test_flow_write(REQ_WRITE_UNIQUE_PTL, 1'b1, 1'b1, 1'b0);  end
  initial begin select_test("flow_wu_ptl_no_dwt");       test_flow_write(REQ_WRITE_UNIQUE_PTL, 1'b0, 1'b0, 1'b0);  end
  initial begin select_test("flow_wu_ptl_no_dwt_ack");   test_flow_write(REQ_WRITE_UNIQUE_PTL, 1'b0, 1'b1, 1'b0);  end
  initial begin select_test("flow_wu_ptl_ordered");      test_flow_write(REQ_WRITE_UNIQUE_PTL, 1'b1, 1'b1, 1'b1);  end
  initial begin select_test("bfm_opcodes");              test_bfm_opcodes();                                       end
  initial begin select_test("flow_wuf_ack_late"); test_flow_write_ack_late(1'b0); end
  initial begin select_test("flow_wuf_dwt_ack_late"); test_flow_write_ack_late(1'b1); end
  initial begin select_test("flow_wns_dwt_cancel_full"); test_flow_wns_dwt_cancel(REQ_WRITE_NO_SNP_FULL); end
  initial begin select_test("flow_wns_dwt_cancel_ptl"); test_flow_wns_dwt_cancel(REQ_WRITE_NO_SNP_PTL); end
  initial begin select_test("mru_sc_owner_sd_dct");   test_mru_sc_owner_sd(1'b1); end
  initial begin select_test("mru_sc_owner_sd_nodct"); test_mru_sc_owner_sd(1'b0); end
