// =============================================================================
// th_tests_err.svh : error log, fault injection and partition tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Registers and codes
  // ---------------------------------------------------------------------------

  localparam logic [11:0] ERR_ADDR_HI_ADDR = 12'h088;
  localparam logic [11:0] ERR_NODE_ADDR = 12'h08C;
  localparam logic [11:0] UE_COUNT_ADDR = 12'h094;
  localparam logic [11:0] IRQ_ENABLE_ADDR = 12'h0A0;
  localparam logic [11:0] IRQ_STATUS_ADDR = 12'h0A4;
  localparam logic [11:0] PART_MASK_ADDR = 12'h020;

  localparam logic [3:0] CODE_SF_TAG_CE = 4'h1;
  localparam logic [3:0] CODE_SF_TAG_UE = 4'h2;
  localparam logic [3:0] CODE_SLC_TAG_CE = 4'h3;
  localparam logic [3:0] CODE_SLC_TAG_UE = 4'h4;
  localparam logic [3:0] CODE_TAG_HARD = 4'h5;
  localparam logic [3:0] CODE_DATA_CE = 4'h6;
  localparam logic [3:0] CODE_DATA_UE = 4'h7;
  localparam logic [3:0] CODE_WB_DATA_UE = 4'h8;
  localparam logic [3:0] CODE_SUB_RESP = 4'h9;
  localparam logic [3:0] CODE_WRITE_CANCEL = 4'hA;
  localparam logic [3:0] CODE_DWT_CANCEL = 4'hB;
  localparam logic [3:0] CODE_MALFORMED = 4'hC;
  localparam logic [3:0] CODE_BAD_SOURCE = 4'hD;

  localparam logic [2:0] SOURCE_INGRESS = 3'd0;
  localparam logic [2:0] SOURCE_SF = 3'd1;
  localparam logic [2:0] SOURCE_SLC = 3'd2;
  localparam logic [2:0] SOURCE_MEM = 3'd3;
  localparam logic [2:0] SOURCE_TRACKER = 3'd4;
  localparam logic [2:0] SOURCE_DBUF = 3'd6;

  localparam int unsigned POOL_WORD_W = WORD_BITS + 1 + 8;

  // Every failed check is printed, and the test fails at its end.
  int err_errors = 0;

  function automatic void err_check(logic ok, string msg);
    if (!ok) begin
      err_errors++;
      $display("ERROR %s at cycle %0d: %s", test_name, cycle, msg);
    end
  endfunction

  task automatic err_finish();
    if (err_errors != 0) $fatal(1, "%s: %0d error check(s) failed", test_name, err_errors);
    finish();
  endtask

  // Back-to-back writes through th_tb_apb lose the second transfer in this
  // simulator, whose select then stays low, so every write here ends with
  // an idle cycle.
  task automatic err_write(logic [11:0] addr, logic [31:0] data);
    u_apb.write(addr, data);
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Log checks
  // ---------------------------------------------------------------------------

  // The record must hold exactly this error, with OVERFLOW as given. The
  // record is then cleared.
  task automatic err_expect(logic [3:0] code, logic [2:0] source, line_addr_t addr,
                            logic overflow, string what, int node = -1);
    logic [31:0] status;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    logic [31:0] logged_node;
    u_apb.read(ERR_STATUS_ADDR, status);
    u_apb.read(ERR_ADDR_LO_ADDR, addr_lo);
    u_apb.read(ERR_ADDR_HI_ADDR, addr_hi);
    u_apb.read(ERR_NODE_ADDR, logged_node);
    $display("%s: %s: status %h address %h_%h node %0d", test_name, what, status, addr_hi,
             addr_lo, logged_node);
    err_check(status[0] == 1'b1, $sformatf("%s: nothing logged", what));
    err_check(status[7:4] == code, $sformatf("%s: code %h, expected %h", what, status[7:4], code));
    err_check(status[10:8] == source,
              $sformatf("%s: source %0d, expected %0d", what, status[10:8], source));
    err_check(status[1] == overflow,
              $sformatf("%s: overflow %0b, expected %0b", what, status[1], overflow));
    err_check({addr_hi[9:0], addr_lo} == addr,
              $sformatf("%s: address %h_%h, expected %h", what, addr_hi, addr_lo, addr));
    if (node >= 0)
      err_check(logged_node == 32'(node),
                $sformatf("%s: node %0d, expected %0d", what, logged_node, node));
    err_write(ERR_STATUS_ADDR, 32'h1);
  endtask

  task automatic err_expect_clear(string what);
    logic [31:0] status;
    u_apb.read(ERR_STATUS_ADDR, status);
    err_check(status[1:0] == 2'b00, $sformatf("%s: ERR_STATUS %h, VALID or OVERFLOW set", what,
                                               status));
  endtask

  task automatic err_expect_counts(int ce, int ue, string what);
    logic [31:0] count;
    u_apb.read(CE_COUNT_ADDR, count);
    err_check(count == 32'(ce), $sformatf("%s: CE_COUNT %0d, expected %0d", what, count, ce));
    u_apb.read(UE_COUNT_ADDR, count);
    err_check(count == 32'(ue), $sformatf("%s: UE_COUNT %0d, expected %0d", what, count, ue));
  endtask

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  function automatic req_flit_t err_req(req_opcode_e opcode, line_addr_t x);
    req_flit_t r;
    r              = '0;
    r.opcode       = opcode;
    r.size         = SIZE_64;
    r.addr         = {x, 6'b0};
    r.allow_retry  = 1'b1;
    r.exp_comp_ack = opcode inside {REQ_READ_SHARED, REQ_READ_UNIQUE};
    return r;
  endfunction

  // A request whose answers are recorded unchecked, so that RespErr and
  // poison can reach the cluster model. Returns its TxnID.
  task automatic err_raw(int c, req_opcode_e opcode, line_addr_t x, output int txn);
    txn = u_cluster.send_raw(c, err_req(opcode, x), {16{32'hC0DE_0000 | 32'(x[15:0])}}, '1);
    if (txn < 0) $fatal(1, "%s: cluster %0d has no free TxnID", test_name, c);
    wait_quiet(20000);
  endtask

  // A checked read of a line with poisoned words. The cluster model compares
  // each word's poison, and the data of the other words, with the model.
  task automatic err_read_poisoned(int c, line_addr_t x, string what);
    int already;
    already = poisoned_reads_checked;
    run_wait(c, CMD_READ_SHARED, x);
    err_check(poisoned_reads_checked == already + 1,
              $sformatf("%s: read of %h not checked as poisoned", what, x));
  endtask

  function automatic int raw_count(int c, int txn, logic is_data, resp_err_e err);
    int count;
    count = 0;
    foreach (u_cluster.raw_answers[i])
    if (u_cluster.raw_answers[i].cluster == c && int'(u_cluster.raw_answers[i].txn_id) == txn &&
        u_cluster.raw_answers[i].is_data == is_data && u_cluster.raw_answers[i].resp_err == err)
      count++;
    return count;
  endfunction

  task automatic run_pgroup(int c, cmd_kind_e kind, line_addr_t x, int group);
    cmd_t k;
    k        = cmd(kind, x);
    k.pgroup = pgroup_t'(group);
    u_cluster.push_cmd(c, k);
  endtask

  // ---------------------------------------------------------------------------
  // Array faults
  // ---------------------------------------------------------------------------

  // Flip bits of the write-back pool row filled next, after it is written
  // and before it is read out.
  int pool_flips_done = 0;

  task automatic pool_flip_next(int word, int bits[$]);
    int row;
    do @(negedge clk); while (!u_dut.u_mem.u_pool.i_fill_valid);
    row = int'(u_dut.u_mem.u_pool.i_fill);
    @(negedge clk);
    foreach (bits[i]) begin
      int position;
      position = word * POOL_WORD_W + bits[i];
      u_dut.u_mem.u_pool.u_ram.mem[row][position] = !u_dut.u_mem.u_pool.u_ram.mem[row][position];
    end
    pool_flips_done++;
  endtask

  // A stuck tag bit is forced into the RAM copy every cycle.
  int stuck_slc_set = -1;
  int stuck_slc_way;
  int stuck_slc_bit;
  logic stuck_slc_value;
  int stuck_sf_set = -1;
  int stuck_sf_way;
  int stuck_sf_bit;
  logic stuck_sf_value;

  always @(negedge clk) begin
    if (rst_n && stuck_slc_set >= 0) begin
      logic [127:0] entry;
      entry = u_check.slc_entry(stuck_slc_set, stuck_slc_way);
      entry[stuck_slc_bit] = stuck_slc_value;
      u_check.slc_entry_write(stuck_slc_set, stuck_slc_way, entry);
    end
    if (rst_n && stuck_sf_set >= 0) begin
      logic [127:0] entry;
      entry = u_check.sf_entry(stuck_sf_set, stuck_sf_way);
      entry[stuck_sf_bit] = stuck_sf_value;
      u_check.sf_entry_write(stuck_sf_set, stuck_sf_way, entry);
    end
  end

  // Two tag bits of one entry, flipped together because the first flip
  // already hides the line from a lookup by tag
  function automatic logic flip_slc_tag_bits(line_addr_t x, int first, int second);
    logic [127:0] entry;
    logic         dirty;
    int           way;
    way = u_check.slc_way(x, dirty);
    if (way < 0) return 1'b0;
    entry = u_check.slc_entry(u_check.slc_set_of(x), way);
    entry[first]  = !entry[first];
    entry[second] = !entry[second];
    u_check.slc_entry_write(u_check.slc_set_of(x), way, entry);
    return 1'b1;
  endfunction

  function automatic logic flip_sf_bits(line_addr_t x, int first, int second);
    logic [127:0] entry;
    presence_t    listed;
    int           way;
    way = u_check.sf_way(x, listed);
    if (way < 0) return 1'b0;
    entry = u_check.sf_entry(u_check.sf_set_of(x), way);
    entry[first]  = !entry[first];
    entry[second] = !entry[second];
    u_check.sf_entry_write(u_check.sf_set_of(x), way, entry);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // err_flip: single and double flips in every protected array
  // ---------------------------------------------------------------------------

  task automatic test_err_flip();
    line_addr_t   x[8];
    line_addr_t   a;
    line_addr_t   b;
    line_addr_t   p;
    line_addr_t   q;
    logic         dirty;
    int           way;
    logic [31:0]  value;
    int           bits[$];
    logic [127:0] tag_before;
    logic [127:0] tag_after;

    for (int i = 0; i < 8; i++) x[i] = BASE + 42'h6000 + line_addr_t'(i);
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, 32'h3);
    for (int i = 0; i < 5; i++) make_slc_clean(1, x[i]);
    run_wait(5, CMD_READ_SHARED, x[5]);
    repeat (50) @(posedge clk);
    err_check(irq == 1'b0, "interrupt before any error");

    // SLC data, two data bits of word 2: the word comes back poisoned
    inject_ok(u_check.flip_data_bit(x[0], 2, 3), "data bit");
    inject_ok(u_check.flip_data_bit(x[0], 2, 40), "data bit");
    secded_word_flipped(x[0], 2, 2, cycle);
    err_read_poisoned(2, x[0], "double data flip");
    err_expect(CODE_DATA_UE, SOURCE_SLC, x[0], 1'b0, "SLC data double bit");
    repeat (4) @(posedge clk);
    err_check(irq == 1'b1, "no interrupt after an uncorrectable error");

    // SLC poison and one check bit of word 6
    inject_ok(u_check.flip_data_bit(x[1], 6, WORD_BITS), "poison bit");
    inject_ok(u_check.flip_data_bit(x[1], 6, WORD_BITS + 3), "check bit");
    secded_word_flipped(x[1], 6, 2, cycle);
    err_read_poisoned(3, x[1], "poison and check flip");
    err_expect(CODE_DATA_UE, SOURCE_SLC, x[1], 1'b0, "SLC poison and check bits");

    // SLC check bit alone is corrected, and the cluster model checks the data
    inject_ok(u_check.flip_data_bit(x[2], 0, WORD_BITS + 7), "check bit");
    secded_word_flipped(x[2], 0, 1, cycle);
    run_wait(4, CMD_READ_SHARED, x[2]);
    expect_source(4, HOME, "SLC hit after a check bit flip");
    err_expect(CODE_DATA_CE, SOURCE_SLC, x[2], 1'b0, "SLC check bit");

    // SLC tag single bit: corrected, logged, and the row scrubbed
    way = u_check.slc_way(x[3], dirty);
    tag_before = u_check.slc_entry(u_check.slc_set_of(x[3]), way);
    inject_ok(u_check.flip_slc_tag_bit(x[3], u_check.SLC_TAG_LSB + 5), "SLC tag bit");
    run_wait(6, CMD_READ_SHARED, x[3]);
    expect_source(6, HOME, "SLC hit after a tag flip");
    err_expect(CODE_SLC_TAG_CE, SOURCE_SLC, x[3], 1'b0, "SLC tag single bit");
    repeat (20) @(posedge clk);
    tag_after = u_check.slc_entry(u_check.slc_set_of(x[3]), way);
    err_check(tag_after[u_check.SLC_TAG_LSB+5] == tag_before[u_check.SLC_TAG_LSB+5],
              "SLC tag bit not scrubbed");

    // SLC tag double bit: the way is dropped, so the clean line is read from
    // memory with the model's data
    inject_ok(flip_slc_tag_bits(x[4], u_check.SLC_TAG_LSB + 1, u_check.SLC_TAG_LSB + 4),
              "SLC tag bits");
    run_wait(7, CMD_READ_SHARED, x[4]);
    err_expect(CODE_SLC_TAG_UE, SOURCE_SLC, x[4], 1'b0, "SLC tag double bit");
    err_check(u_check.slc_way(x[4], dirty) < 0, "SLC way with a double tag error still valid");

    // SF tag double bit on a line held by cluster 5, found by its own
    // WriteEvictFull, which then meets no SF copy
    inject_ok(flip_sf_bits(x[5], u_check.SF_TAG_LSB + 2, u_check.SF_TAG_LSB + 6), "SF tag bits");
    run_wait(5, CMD_WRITE_EVICT_FULL, x[5]);
    err_expect(CODE_SF_TAG_UE, SOURCE_SF, x[5], 1'b0, "SF tag double bit");

    // Write-back pool: one way per set for group 0, so a second dirty line
    // in a set writes the first down through the pool
    err_write(PART_MASK_ADDR, 32'h0001);
    a = slc_line(40, 3001);
    b = slc_line(40, 3002);
    p = slc_line(41, 3001);
    q = slc_line(41, 3002);

    make_slc_dirty(8, a);
    bits.delete();
    bits.push_back(17);
    bits.push_back(29);
    fork
      pool_flip_next(3, bits);
    join_none
    make_slc_dirty(8, b);
    wait_quiet(20000);
    err_check(pool_flips_done == 1, "no write-back pool fill for the double flip");
    secded_word_flipped(a, 3, bits.size(), cycle);
    err_expect(CODE_WB_DATA_UE, SOURCE_MEM, a, 1'b0, "write-back pool double bit");
    err_check(u_sub.poison_mem.exists(a) && u_sub.poison_mem[a] == line_poison_t'(1 << 3),
              "write-back pool double flip: memory poison is not word 3 alone");
    err_read_poisoned(9, a, "poisoned write-back");
    err_expect_clear("after the poisoned read from memory");

    make_slc_dirty(8, p);
    bits.delete();
    bits.push_back(POOL_WORD_W - 1);
    fork
      pool_flip_next(5, bits);
    join_none
    make_slc_dirty(8, q);
    wait_quiet(20000);
    err_check(pool_flips_done == 2, "no write-back pool fill for the single flip");
    secded_word_flipped(p, 5, bits.size(), cycle);
    err_expect(CODE_DATA_CE, SOURCE_MEM, p, 1'b0, "write-back pool single bit");
    run_wait(10, CMD_READ_SHARED, p);
    err_write(PART_MASK_ADDR, 32'hFFFF);

    // Counts: corrected x2, x3 and p, uncorrectable x0, x1, x4, x5 and a
    err_expect_counts(3, 5, "counts");
    u_apb.read(IRQ_STATUS_ADDR, value);
    err_check(value[1:0] == 2'b11, $sformatf("IRQ_STATUS %h, expected CE and UE", value));
    err_write(IRQ_STATUS_ADDR, 32'h3);
    repeat (3) @(posedge clk);
    err_check(irq == 1'b0, "interrupt still high after IRQ_STATUS was cleared");
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_sub_resp: subordinate errors, cancels, malformed and non-cluster
  // ---------------------------------------------------------------------------

  task automatic test_err_sub_resp();
    line_addr_t x;
    int         txn;
    int         sub;
    req_flit_t  r;
    longint     start;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, 32'h4);

    // DMT read: the error reaches the requester in the data and is logged
    // from ReadReceipt
    x   = BASE + 42'h7000;
    sub = u_sub.sub_of(x);
    u_sub.inject(sub, 1, RESP_ERR_DERR);
    err_raw(3, REQ_READ_SHARED, x, txn);
    err_check(raw_count(3, txn, 1'b1, RESP_ERR_DERR) == 1, "DMT read data without DERR");
    err_expect(CODE_SUB_RESP, SOURCE_MEM, x, 1'b0, "DMT read DERR", int'(NODE_DDR_BASE) + sub);
    err_check(irq == 1'b1, "no interrupt after a subordinate error");

    // Read through the slice: logged once, from the data
    err_write(CTRL_REG_ADDR, 32'h5);
    x   = BASE + 42'h7001;
    sub = u_sub.sub_of(x);
    u_sub.inject(sub, 1, RESP_ERR_DERR);
    err_raw(4, REQ_READ_SHARED, x, txn);
    err_expect(CODE_SUB_RESP, SOURCE_MEM, x, 1'b0, "slice read DERR", int'(NODE_DDR_BASE) + sub);

    // Write through the slice, DWT disabled
    err_write(CTRL_REG_ADDR, 32'h3);
    x   = BASE + 42'h7002;
    sub = u_sub.sub_of(x);
    u_sub.inject(sub, 1, RESP_ERR_DERR);
    err_raw(5, REQ_WRITE_NO_SNP_FULL, x, txn);
    err_expect(CODE_SUB_RESP, SOURCE_MEM, x, 1'b0, "slice write DERR", int'(NODE_DDR_BASE) + sub);

    // DWT write
    err_write(CTRL_REG_ADDR, 32'h7);
    x   = BASE + 42'h7003;
    sub = u_sub.sub_of(x);
    u_sub.inject(sub, 1, RESP_ERR_DERR);
    err_raw(6, REQ_WRITE_NO_SNP_FULL, x, txn);
    err_check(u_sub.dwt_writes > 0, "no DWT write seen by the subordinates");
    err_expect(CODE_SUB_RESP, SOURCE_MEM, x, 1'b0, "DWT write DERR", int'(NODE_DDR_BASE) + sub);

    // WriteDataCancel on a DWT write, reported in the subordinate's Comp
    x = BASE + 42'h7004;
    u_cluster.cancel_writes(7, 1);
    run_wait(7, CMD_WRITE_UNIQUE_FULL, x);
    err_expect(CODE_DWT_CANCEL, SOURCE_MEM, x, 1'b0, "DWT cancel", int'(NODE_DDR_BASE) + u_sub.sub_of(x));

    // Malformed: a line request with a partial size
    x = BASE + 42'h7006;
    r = err_req(REQ_READ_SHARED, x);
    r.size = SIZE_8;
    txn = u_cluster.send_raw(9, r, '0, '0);
    wait_quiet(20000);
    err_check(raw_count(9, txn, 1'b0, RESP_ERR_NDERR) == 1, "malformed request without NDERR");
    err_expect(CODE_MALFORMED, SOURCE_INGRESS, x, 1'b0, "malformed", 9);

    // Request from a node that is not a cluster
    x = BASE + 42'h7007;
    r = err_req(REQ_READ_SHARED, x);
    r.tgt_id = HOME;
    r.src_id = node_id_t'(DEVICE_NODE);
    r.txn_id = 8'h21;
    dev_req_q.push_back(r);
    start = cycle;
    while (dev_rsp_seen.size() < 1) begin
      @(posedge clk);
      if (cycle - start > 5000) $fatal(1, "%s: non-cluster request not answered", test_name);
    end
    wait_quiet(5000);
    err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, x, 1'b0, "bad source", int'(DEVICE_NODE));
    err_expect_counts(0, 0, "other errors are not counted");
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_resp_pass: a subordinate error reaches the requester
  // ---------------------------------------------------------------------------

  // A read through the slice, DMT disabled, whose subordinate data carries
  // DERR: the slice's CompData carries DERR as well.
  task automatic test_err_resp_pass();
    line_addr_t x;
    int         txn;
    int         sub;
    wait_first_credit();
    err_write(CTRL_REG_ADDR, 32'h5);
    x   = BASE + 42'h7101;
    sub = u_sub.sub_of(x);
    u_sub.inject(sub, 1, RESP_ERR_DERR);
    err_raw(4, REQ_READ_SHARED, x, txn);
    err_check(raw_count(4, txn, 1'b1, RESP_ERR_DERR) == 1, "slice CompData without DERR");
    err_expect(CODE_SUB_RESP, SOURCE_MEM, x, 1'b0, "slice read DERR", int'(NODE_DDR_BASE) + sub);
    err_write(CTRL_REG_ADDR, 32'h7);
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_write_cancel: WriteDataCancel to the slice
  // ---------------------------------------------------------------------------

  // DWT disabled, so the cancel reaches the slice, which logs it with the
  // requester's node, and the line keeps its old bytes.
  task automatic test_err_write_cancel();
    line_addr_t x;
    wait_first_credit();
    err_write(CTRL_REG_ADDR, 32'h3);
    x = BASE + 42'h7105;
    u_cluster.cancel_writes(8, 1);
    run_wait(8, CMD_WRITE_UNIQUE_FULL, x);
    err_expect(CODE_WRITE_CANCEL, SOURCE_TRACKER, x, 1'b0, "WriteDataCancel", 8);
    err_write(CTRL_REG_ADDR, 32'h7);
    run_wait(9, CMD_READ_SHARED, x);
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_stuck_tag: a stuck SLC and SF tag bit end in a hard error
  // ---------------------------------------------------------------------------

  task automatic err_side_traffic(int first_cluster, int tag_base);
    for (int i = 0; i < 32; i++) begin
      line_addr_t y;
      y = slc_line(100 + (i % 16), tag_base + i);
      run(first_cluster + (i % 8), (i % 3 == 0) ? CMD_READ_UNIQUE : CMD_READ_SHARED, y);
      if (i % 4 == 0) run(first_cluster + (i % 8), CMD_WRITE_BACK_FULL, y);
    end
  endtask

  task automatic test_err_stuck_tag();
    line_addr_t x;
    line_addr_t w;
    logic       dirty;
    presence_t  listed;
    longint     start;
    logic [127:0] slc_value;
    logic [127:0] sf_value;
    x = slc_line(7, 500);
    w = sf_line(9, 700);
    wait_first_credit();
    make_slc_clean(1, x);
    run_wait(5, CMD_READ_SHARED, w);
    repeat (50) @(posedge clk);

    // SLC tag bit stuck at the wrong value
    stuck_slc_way   = u_check.slc_way(x, dirty);
    err_check(stuck_slc_way >= 0, "line not in the SLC");
    slc_value       = u_check.slc_entry(u_check.slc_set_of(x), stuck_slc_way);
    stuck_slc_bit   = u_check.SLC_TAG_LSB + 2;
    stuck_slc_value = !slc_value[stuck_slc_bit];
    stuck_slc_set   = u_check.slc_set_of(x);
    repeat (4) @(posedge clk);
    err_side_traffic(16, 9000);
    run(2, CMD_READ_SHARED, x);
    start = cycle;
    wait_quiet(30000);
    err_check(u_cluster.last_data_src[2] == HOME, "stuck SLC tag bit: read not served by the SLC");
    err_expect(CODE_SLC_TAG_CE, SOURCE_SLC, x, 1'b1, "stuck SLC tag bit, first report");
    err_expect_counts(2, 1, "stuck SLC tag bit");
    stuck_slc_set = -1;
    @(negedge clk);
    slc_value = u_check.slc_entry(u_check.slc_set_of(x), stuck_slc_way);
    slc_value[stuck_slc_bit] = !stuck_slc_value;
    u_check.slc_entry_write(u_check.slc_set_of(x), stuck_slc_way, slc_value);
    err_write(CE_COUNT_ADDR, 32'h0);
    err_write(UE_COUNT_ADDR, 32'h0);

    // SF tag bit stuck on the line held by cluster 5
    stuck_sf_way   = u_check.sf_way(w, listed);
    err_check(stuck_sf_way >= 0 && listed[5], "line not in the SF for cluster 5");
    sf_value       = u_check.sf_entry(u_check.sf_set_of(w), stuck_sf_way);
    stuck_sf_bit   = u_check.SF_TAG_LSB + 3;
    stuck_sf_value = !sf_value[stuck_sf_bit];
    stuck_sf_set   = u_check.sf_set_of(w);
    repeat (4) @(posedge clk);
    err_side_traffic(24, 9100);
    run(6, CMD_READ_SHARED, w);
    wait_quiet(30000);
    err_expect(CODE_SF_TAG_CE, SOURCE_SF, w, 1'b1, "stuck SF tag bit, first report");
    err_expect_counts(2, 1, "stuck SF tag bit");
    stuck_sf_set = -1;
    @(negedge clk);
    sf_value = u_check.sf_entry(u_check.sf_set_of(w), stuck_sf_way);
    sf_value[stuck_sf_bit] = !stuck_sf_value;
    u_check.sf_entry_write(u_check.sf_set_of(w), stuck_sf_way, sf_value);
    $display("%s: stuck bits cleared after %0d cycles", test_name, cycle - start);
    read_back_all();
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_partition: allocations stay inside their group's mask
  // ---------------------------------------------------------------------------

  logic [3:0][15:0] part_masks;
  logic [15:0]      part_allowed[line_addr_t];

  task automatic part_write_masks(logic [3:0][15:0] masks);
    part_masks = masks;
    for (int g = 0; g < 4; g++) err_write(PART_MASK_ADDR + 12'(4 * g), 32'(masks[g]));
  endtask

  // Clean allocations of group g on new lines: ReadShared then
  // WriteEvictFull, each line from one cluster of its group. A line may sit
  // only in the ways given.
  task automatic part_batch(int group, int tag_base, int count, logic [15:0] allowed);
    for (int i = 0; i < count; i++) begin
      line_addr_t y;
      int         c;
      y = slc_line(20 + (i % 4), tag_base + i);
      c = 4 * group + (i % 4);
      part_allowed[y] = allowed;
      run_pgroup(c, CMD_READ_SHARED, y, group);
      run_pgroup(c, CMD_WRITE_EVICT_FULL, y, group);
    end
  endtask

  task automatic part_check(string what);
    int checked;
    checked = 0;
    foreach (part_allowed[y]) begin
      logic dirty;
      int   way;
      way = u_check.slc_way(y, dirty);
      if (way < 0) continue;
      err_check(part_allowed[y][way], $sformatf("%s: line %h in way %0d, allowed ways %h", what, y,
                                                way, part_allowed[y]));
      checked++;
    end
    $display("%s: %s: %0d SLC lines checked against their masks", test_name, what, checked);
    err_check(checked > 0, $sformatf("%s: no line allocated", what));
  endtask

  task automatic test_err_partition();
    logic [3:0][15:0] old_masks;
    logic [3:0][15:0] masks;
    int               empty_lines;
    wait_first_credit();

    // Distinct masks, all groups at once
    masks = {16'hF000, 16'h0F00, 16'h00F0, 16'h000F};
    part_write_masks(masks);
    for (int g = 0; g < 4; g++) part_batch(g, 1000 + 100 * g, 24, masks[g]);
    wait_quiet(40000);
    part_check("distinct masks");

    // Masks rotated while a batch runs. Lines sent before the change may
    // take either mask, lines sent after it only the new one.
    old_masks = masks;
    masks     = {16'h000F, 16'hF000, 16'h0F00, 16'h00F0};
    for (int g = 0; g < 4; g++) part_batch(g, 2000 + 100 * g, 12, old_masks[g] | masks[g]);
    repeat (30) @(posedge clk);
    part_write_masks(masks);
    for (int g = 0; g < 4; g++) part_batch(g, 2050 + 100 * g, 12, masks[g]);
    wait_quiet(40000);
    part_check("masks changed in mid-traffic");

    // An empty mask never allocates
    masks[3] = 16'h0000;
    part_write_masks(masks);
    for (int i = 0; i < 16; i++) begin
      line_addr_t y;
      y = slc_line(60 + (i % 4), 4000 + i);
      run_pgroup(12 + (i % 4), CMD_READ_SHARED, y, 3);
      run_pgroup(12 + (i % 4), CMD_WRITE_EVICT_FULL, y, 3);
    end
    wait_quiet(40000);
    empty_lines = 0;
    for (int i = 0; i < 16; i++) begin
      logic dirty;
      if (u_check.slc_way(slc_line(60 + (i % 4), 4000 + i), dirty) >= 0) empty_lines++;
    end
    err_check(empty_lines == 0, $sformatf("%0d lines allocated under an empty mask", empty_lines));
    part_check("empty mask for group 3");

    // Every line read back against the model
    part_write_masks('1);
    read_back_all();
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_reset_mid: reset under traffic with errors being logged
  // ---------------------------------------------------------------------------

  task automatic test_err_reset_mid();
    line_addr_t  pool[$];
    req_flit_t   r;
    logic [31:0] value;
    longint      start;
    for (int i = 0; i < pool_size; i++) pool.push_back(BASE + 42'h8000 + line_addr_t'(i));
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, 32'h7);
    u_cluster.set_pool(pool);
    u_cluster.start_random(2000, 20, 0, 40, 20, 10);

    // Non-cluster requests are logged while the clusters run
    r = err_req(REQ_READ_SHARED, BASE + 42'h8100);
    r.tgt_id = HOME;
    r.src_id = node_id_t'(DEVICE_NODE);
    for (int i = 0; i < 6; i++) begin
      r.txn_id = txn_id_t'(8'h30 + i);
      dev_req_q.push_back(r);
      repeat (60 + $urandom_range(60, 0)) @(posedge clk);
    end
    u_apb.read(ERR_STATUS_ADDR, value);
    err_check(value[0] && value[7:4] == CODE_BAD_SOURCE && value[1],
              $sformatf("before reset: ERR_STATUS %h", value));
    err_check(irq == 1'b1, "before reset: no interrupt");

    // The interrupt falls with i_rst_n, before the reset reaches th_regs
    rst_n <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      err_check(irq == 1'b0, "interrupt high while i_rst_n is low");
    end
    foreach (line_order[addr]) rebase(addr, u_sub.peek(addr), cycle);
    reset_states();
    rst_n <= 1'b1;
    @(posedge clk);
    u_apb.read(ERR_STATUS_ADDR, value);
    err_check(value == 32'h0, $sformatf("first cycle after reset: ERR_STATUS %h", value));
    err_check(irq == 1'b0, "interrupt after reset");
    u_apb.read(IRQ_ENABLE_ADDR, value);
    err_check(value == 32'h0, $sformatf("after reset: IRQ_ENABLE %h", value));
    err_expect_counts(0, 0, "after reset");

    // The log works again once the slice is up
    wait_first_credit();
    run(0, CMD_READ_SHARED, BASE + 42'h8000);
    r.txn_id = 8'h3F;
    r.addr   = {BASE + 42'h8101, 6'b0};
    dev_req_q.push_back(r);
    start = cycle;
    wait_quiet(20000);
    err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, BASE + 42'h8101, 1'b0, "after reset",
               int'(DEVICE_NODE));
    read_back_all();
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_dbuf_parity: a flipped bit in a line buffer macro
  // ---------------------------------------------------------------------------

  localparam int unsigned DBUF_FLIP_WORD = 3;
  localparam int unsigned DBUF_FLIP_BIT  = DBUF_FLIP_WORD * WORD_BITS + 10;

  int     dbuf_rows = NUM_TRACKERS;
  longint err_down_write_at[line_addr_t];
  longint err_cluster_data_at[NUM_CLUSTERS];
  longint err_sub_data_at;

  always @(posedge clk) begin
    if (rst_n) begin
      req_flit_t r;
      dat_flit_t d;
      r = req_flit_t'(tx_req_flit);
      if (tx_req_flitv && r.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL})
        err_down_write_at[r.addr[PA_W-1:LINE_OFFSET_W]] = cycle;
      d = dat_flit_t'(rx_dat_flit);
      if (rx_dat_flitv && is_cluster(d.src_id)) err_cluster_data_at[d.src_id] = cycle;
      d = dat_flit_t'(tx_dat_flit);
      if (tx_dat_flitv && is_subordinate(d.tgt_id)) err_sub_data_at = cycle;
    end
  end

  // The tracker that holds the line is not visible at the ports, so the bit
  // is flipped in every row of the receive plane, in both copies. Rows of
  // idle trackers are rewritten byte by byte before any of their bytes is
  // valid again.
  function automatic void dbuf_flip_receive_plane(int position);
    for (int row = 0; row < dbuf_rows; row++) begin
      u_dut.u_dbuf.g_copy[0].g_plane[0].u_ram.mem[row][position] =
          !u_dut.u_dbuf.g_copy[0].g_plane[0].u_ram.mem[row][position];
      u_dut.u_dbuf.g_copy[1].g_plane[0].u_ram.mem[row][position] =
          !u_dut.u_dbuf.g_copy[1].g_plane[0].u_ram.mem[row][position];
    end
  endfunction

  // A WriteUniqueFull through the slice (DWT off, no copies) is written down
  // from its line buffer only after the subordinate's DBIDResp, which is
  // held back. The flip lands between the requester's data and that read,
  // so the word leaves poisoned and the parity error is logged once.
  task automatic test_err_dbuf_parity();
    line_addr_t   x;
    int           writer;
    longint       since;
    longint       start;
    line_t        written;
    line_t        image;
    logic [31:0]  value;
    x      = BASE + 42'h7300;
    writer = 3;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, 32'h2);
    err_write(CTRL_REG_ADDR, 32'h3);

    since           = cycle;
    err_sub_data_at = -1;
    u_sub.hold_line(x, 600);
    run(writer, CMD_WRITE_UNIQUE_FULL, x);
    start = cycle;
    while (!(err_down_write_at.exists(x) && err_down_write_at[x] >= since &&
             err_cluster_data_at[writer] >= since)) begin
      @(posedge clk);
      if (cycle - start > 3000)
        $fatal(1, "%s: no write down or no requester data within 3000 cycles", test_name);
    end
    repeat (20) @(posedge clk);
    @(negedge clk);
    err_check(err_sub_data_at < 0, "data sent down before the flip, so the flip missed the read");
    dbuf_flip_receive_plane(DBUF_FLIP_BIT);
    wait_quiet(20000);
    parity_word_flipped(x, DBUF_FLIP_WORD, cycle);

    // Log, count and interrupt
    err_expect(CODE_DATA_UE, SOURCE_DBUF, x, 1'b0, "line buffer parity", 0);
    err_expect_counts(0, 1, "line buffer parity");
    u_apb.read(IRQ_STATUS_ADDR, value);
    err_check(value[1], $sformatf("line buffer parity: IRQ_STATUS %h without UE", value));
    err_check(irq == 1'b1, "line buffer parity: no interrupt");

    // Memory holds the written line with the flipped word poisoned
    written = current_data(x);
    image   = u_sub.peek(x);
    err_check(u_sub.poison_mem.exists(x) && u_sub.poison_mem[x] == line_poison_t'(1 << DBUF_FLIP_WORD),
              "line buffer parity: memory poison is not the flipped word alone");
    for (int w = 0; w < int'(WORDS_PER_LINE); w++)
    if (w != int'(DBUF_FLIP_WORD))
      err_check(image[w*WORD_BITS+:WORD_BITS] == written[w*WORD_BITS+:WORD_BITS],
                $sformatf("line buffer parity: memory word %0d is not the written data", w));

    // A read returns the same poison and the written bytes
    err_write(CTRL_REG_ADDR, 32'h7);
    err_read_poisoned(5, x, "read after the line buffer flip");
    err_expect_clear("after reading the poisoned line");
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_fallback_data: flipped SLC data read for a DCT fallback
  // ---------------------------------------------------------------------------

  // The owner dropped its clean copy silently, so the forwarding snoop finds
  // nothing and the tracker's scheduler reads the SLC copy.
  task automatic fallback_setup(line_addr_t x, int owner);
    make_slc_clean(1, x);
    run_wait(owner, CMD_READ_SHARED, x);
    expect_state(owner, x, CS_UC);
    run_wait(owner, CMD_EVICT, x);
    repeat (50) @(posedge clk);
  endtask

  task automatic test_err_fallback_data();
    line_addr_t   y;
    line_addr_t   z;
    y = BASE + 42'h7310;
    z = BASE + 42'h7311;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, 32'h3);

    // Single bit: corrected, so the model checks the data
    fallback_setup(y, 4);
    inject_ok(u_check.flip_data_bit(y, 2, 9), "data bit");
    secded_word_flipped(y, 2, 1, cycle);
    u_seq.expect_next(5, "owner, DCT fallback, SLC", clusters(4), 1'b1);
    run_wait(5, CMD_READ_SHARED, y);
    expect_source(5, HOME, "fallback from the SLC after a single flip");
    err_expect(CODE_DATA_CE, SOURCE_SLC, y, 1'b0, "fallback single bit", 0);

    // Double bit: word 5 poisoned, the rest of the clean line intact
    fallback_setup(z, 6);
    inject_ok(u_check.flip_data_bit(z, 5, 1), "data bit");
    inject_ok(u_check.flip_data_bit(z, 5, 50), "data bit");
    secded_word_flipped(z, 5, 2, cycle);
    u_seq.expect_next(7, "owner, DCT fallback, SLC", clusters(6), 1'b1);
    err_read_poisoned(7, z, "fallback double flip");
    expect_source(7, HOME, "fallback from the SLC after a double flip");
    err_expect(CODE_DATA_UE, SOURCE_SLC, z, 1'b0, "fallback double bit", 0);
    err_expect_counts(1, 1, "fallback flips");
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_persist_resp: subordinate errors on persist CMOs
  // ---------------------------------------------------------------------------

  // A CleanSharedPersist on a line in no cache sends its CMO downstream at
  // once. The subordinate's CompCMO or CompPersist carries DERR, which the
  // slice passes in its Comp and logs with the line and the subordinate.
  localparam logic [3:0] CODE_DATA_TIMEOUT = 4'hF;

  task automatic err_persist_case(int c, line_addr_t x, string what);
    int txn;
    int sub;
    sub = u_sub.sub_of(x);
    u_sub.inject(sub, 1, RESP_ERR_DERR);
    err_raw(c, REQ_CLEAN_SHARED_PERSIST, x, txn);
    err_check(raw_count(c, txn, 1'b0, RESP_ERR_DERR) == 1,
              $sformatf("%s: Comp without DERR", what));
    err_expect(CODE_SUB_RESP, SOURCE_MEM, x, 1'b0, what, int'(NODE_DDR_BASE) + sub);
  endtask

  task automatic test_err_persist_resp();
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, 32'h4);
    err_persist_case(3, 42'h3_C000_2000, "persist CMO DERR, region 0");
    err_check(irq == 1'b1, "no interrupt after a persist CMO error");
    err_persist_case(4, 42'h3_E000_2000, "persist CMO DERR, region 1");
    err_persist_case(5, BASE + 42'h7200, "persist CMO DERR, DDR");
    err_expect_counts(0, 0, "subordinate errors are not counted");
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_data_timeout: write data owed to the error responder never sent
  // ---------------------------------------------------------------------------

  // A write from a node that is not a cluster gets CompDBIDResp from the
  // error responder, and its data is never sent. The responder gives up
  // 1,024 cycles later, logs the write, and a cluster read queued behind it
  // then completes.
  task automatic test_err_data_timeout();
    line_addr_t  x;
    line_addr_t  y;
    req_flit_t   r;
    logic [31:0] value;
    longint      answered_at;
    longint      logged_at;
    x = BASE + 42'h7210;
    y = BASE + 42'h7211;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, 32'h4);

    r              = err_req(REQ_WRITE_NO_SNP_FULL, x);
    r.tgt_id       = HOME;
    r.src_id       = node_id_t'(DEVICE_NODE);
    r.txn_id       = 8'h71;
    r.exp_comp_ack = 1'b0;
    dev_req_q.push_back(r);
    answered_at = cycle;
    while (dev_rsp_seen.size() < 1) begin
      @(posedge clk);
      if (cycle - answered_at > 2000) $fatal(1, "%s: the write was not answered", test_name);
    end
    answered_at = cycle;
    err_check(dev_rsp_seen[0].opcode == RSP_COMP_DBID_RESP && dev_rsp_seen[0].dbid == ERR_DBID,
              $sformatf("write answered with opcode %0h DBID %h", dev_rsp_seen[0].opcode,
                        dev_rsp_seen[0].dbid));
    run(3, CMD_READ_SHARED, y);
    err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, x, 1'b0, "write from a non-cluster",
               int'(DEVICE_NODE));

    logged_at = -1;
    while (logged_at < 0) begin
      u_apb.read(ERR_STATUS_ADDR, value);
      if (value[0]) logged_at = cycle;
      if (cycle - answered_at > 3000) $fatal(1, "%s: no error logged for the missing data", test_name);
    end
    $display("%s: timeout logged %0d cycles after the CompDBIDResp reached the node", test_name,
             logged_at - answered_at);
    err_check(logged_at - answered_at >= 1000,
              $sformatf("timeout logged after %0d cycles", logged_at - answered_at));
    err_expect(CODE_DATA_TIMEOUT, SOURCE_INGRESS, x, 1'b0, "write data timeout", int'(DEVICE_NODE));
    err_check(irq == 1'b1, "no interrupt after the timeout");

    wait_quiet(5000);
    err_check(u_cluster.peek_state(3, y) != CS_I, "read queued behind the write never completed");
    err_check(dev_dat_seen == 0 && dev_rsp_seen.size() == 1, "more answers to the non-cluster node");
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  initial begin select_test("err_flip");          test_err_flip();          end
  initial begin select_test("err_sub_resp");      test_err_sub_resp();      end
  initial begin select_test("err_resp_pass");     test_err_resp_pass();     end
  initial begin select_test("err_write_cancel");  test_err_write_cancel();  end
  initial begin select_test("err_stuck_tag");     test_err_stuck_tag();     end
  initial begin select_test("err_partition");     test_err_partition();     end
  initial begin select_test("err_reset_mid");     test_err_reset_mid();     end
  initial begin select_test("err_dbuf_parity");   test_err_dbuf_parity();   end
  initial begin select_test("err_fallback_data"); test_err_fallback_data(); end
  initial begin select_test("err_persist_resp");  test_err_persist_resp();  end
  initial begin select_test("err_data_timeout");  test_err_data_timeout();  end
