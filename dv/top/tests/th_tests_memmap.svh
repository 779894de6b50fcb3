// =============================================================================
// th_tests_memmap.svh : DDR interleave and persistent window tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Registers and lines
  // ---------------------------------------------------------------------------

  localparam logic [11:0] DDR_INTERLEAVE_ADDR  = 12'h038;
  localparam logic [11:0] PMEM_WINDOW_ADDR     = 12'h040;
  localparam logic [11:0] PMEM_REGION_STRIDE   = 12'h010;

  localparam line_addr_t  PMEM0_BASE_RESET     = 42'h003_C000_0000;
  localparam line_addr_t  PMEM0_LIMIT_RESET    = 42'h003_DFFF_FFFF;
  localparam line_addr_t  PMEM1_BASE_RESET     = 42'h003_E000_0000;
  localparam line_addr_t  PMEM1_LIMIT_RESET    = 42'h3FF_FFFF_FFFF;
  localparam line_addr_t  LAST_LINE            = 42'h3FF_FFFF_FFFF;

  localparam line_addr_t  MAP_BASE             = 42'h0080_0000;

  localparam int          MAP_DDR              = -1;

  typedef struct {
    line_addr_t addr;
    int         region;
  } map_probe_t;

  // ---------------------------------------------------------------------------
  // Subordinate responses at the slice
  // ---------------------------------------------------------------------------

  bit               map_log_on = 1'b0;
  feature_rsp_rec_t map_sub_rsp[$];

  always @(posedge clk) begin
    if (rst_n && map_log_on && rx_rsp_flitv) begin
      rsp_flit_t rr;
      rr = rsp_flit_t'(rx_rsp_flit);
      if (is_subordinate(rr.src_id)) map_sub_rsp.push_back('{cycle, rr});
    end
  end

  // ---------------------------------------------------------------------------
  // Programming
  // ---------------------------------------------------------------------------

  task automatic map_expect_reg(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    u_apb.read(addr, value);
    feature_check(value == expected,
                  $sformatf("%s: register %h reads %h, expected %h", what, addr, value, expected));
  endtask

  task automatic map_set_shift(int shift);
    u_apb.write(DDR_INTERLEAVE_ADDR, 32'(shift));
    map_expect_reg(DDR_INTERLEAVE_ADDR, 32'(shift), "DDR_INTERLEAVE");
  endtask

  // The HI words are written with their reserved bits set, which must read
  // back as zero.
  task automatic map_set_region(int r, line_addr_t base, line_addr_t limit);
    logic [11:0] at;
    at = PMEM_WINDOW_ADDR + PMEM_REGION_STRIDE * 12'(r);
    u_apb.write(at, base[31:0]);
    u_apb.write(at + 12'h4, {22'h3F_FFFF, base[41:32]});
    u_apb.write(at + 12'h8, limit[31:0]);
    u_apb.write(at + 12'hC, {22'h3F_FFFF, limit[41:32]});
    map_expect_reg(at, base[31:0], $sformatf("PMEM%0d_BASE_LO", r));
    map_expect_reg(at + 12'h4, {22'h0, base[41:32]}, $sformatf("PMEM%0d_BASE_HI", r));
    map_expect_reg(at + 12'h8, limit[31:0], $sformatf("PMEM%0d_LIMIT_LO", r));
    map_expect_reg(at + 12'hC, {22'h0, limit[41:32]}, $sformatf("PMEM%0d_LIMIT_HI", r));
  endtask

  // Traffic drains first, so every request still open was sent under the
  // old map.
  task automatic map_program(int shift, line_addr_t base0, line_addr_t limit0, line_addr_t base1,
                             line_addr_t limit1);
    wait_quiet(20000);
    map_set_shift(shift);
    map_set_region(0, base0, limit0);
    map_set_region(1, base1, limit1);
  endtask

  task automatic map_program_reset();
    map_program(0, PMEM0_BASE_RESET, PMEM0_LIMIT_RESET, PMEM1_BASE_RESET, PMEM1_LIMIT_RESET);
  endtask

  function automatic node_id_t map_ddr_node(line_addr_t x, int shift);
    return NODE_DDR_BASE + node_id_t'((x >> (2 * shift)) & line_addr_t'(7));
  endfunction

  function automatic node_id_t map_node(map_probe_t probe, int shift);
    if (probe.region == MAP_DDR) return map_ddr_node(probe.addr, shift);
    return NODE_PMEM_BASE + node_id_t'(probe.region);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks at the subordinates
  // ---------------------------------------------------------------------------

  // Exactly count requests of one opcode for x since a cycle, all at node
  function automatic void map_expect_arrivals(line_addr_t x, req_opcode_e opcode, longint since,
                                              node_id_t node, int count, string what);
    int at_node;
    int anywhere;
    at_node  = u_sub.arrivals_of(x, opcode, since, int'(node));
    anywhere = u_sub.arrivals_of(x, opcode, since, -1);
    feature_check(at_node == count && anywhere == count,
                  $sformatf("%s: line %h: %0d %s at node %0d and %0d elsewhere, expected %0d at node %0d",
                            what, x, at_node, opcode.name(), node, anywhere - at_node, count, node));
  endfunction

  // Every downstream request for x since a cycle went to node
  function automatic void map_expect_all_at(line_addr_t x, longint since, node_id_t node,
                                            string what);
    req_opcode_e opcodes[4];
    opcodes = '{REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL,
                REQ_CLEAN_SHARED_PERSIST_SEP};
    foreach (opcodes[i]) begin
      int count;
      count = u_sub.arrivals_of(x, opcodes[i], since, -1);
      map_expect_arrivals(x, opcodes[i], since, node, count, what);
    end
  endfunction

  // DMT data names its subordinate. A read served through the slice, after
  // a snoop of a silently dropped copy, carries the slice's node instead.
  function automatic void map_expect_data_source(int c, node_id_t node, string what);
    node_id_t source;
    source = u_cluster.last_data_src[c];
    if (is_subordinate(source))
      feature_check(source == node,
                    $sformatf("%s: cluster %0d got CompData from node %0d, expected %0d", what, c,
                              source, node));
  endfunction

  // ---------------------------------------------------------------------------
  // Line operations
  // ---------------------------------------------------------------------------

  // ReadShared from c on a line that no cluster holds, then an Evict
  task automatic map_read(int c, line_addr_t x, node_id_t node, line_t expected, string what);
    longint since;
    since = cycle;
    run_wait(c, CMD_READ_SHARED, x);
    map_expect_arrivals(x, REQ_READ_NO_SNP, since, node, 1, {what, ", read"});
    map_expect_data_source(c, node, {what, ", read"});
    feature_check(u_cluster.peek_state(c, x) != CS_I,
                  $sformatf("%s: read of %h by cluster %0d got no data", what, x, c));
    feature_check(u_cluster.peek_image(c, x) == expected,
                  $sformatf("%s: line %h reads %h, expected %h", what, x,
                            u_cluster.peek_image(c, x), expected));
    run_wait(c, CMD_EVICT, x);
  endtask

  task automatic map_write(int c, line_addr_t x, node_id_t node, output line_t value,
                           input string what);
    longint since;
    value = random_line_value();
    since = cycle;
    u_cluster.push_cmd(c, write_full_cmd(REQ_WRITE_NO_SNP_FULL, x, value));
    wait_quiet(5000);
    map_expect_arrivals(x, REQ_WRITE_NO_SNP_FULL, since, node, 1, {what, ", write"});
    feature_check(u_sub.peek(x) == value,
                  $sformatf("%s: memory holds %h for %h after the write, expected %h", what,
                            u_sub.peek(x), x, value));
  endtask

  // ReadUnique, store and WriteBackFull with copy-backs not allocating, so
  // the dirty line is written down by the slice
  task automatic map_write_back(int c, line_addr_t x, node_id_t node, output line_t value,
                                input string what);
    longint since;
    since = cycle;
    run(c, CMD_READ_UNIQUE, x);
    run(c, CMD_STORE, x);
    wait_quiet(5000);
    value = u_cluster.peek_image(c, x);
    run_wait(c, CMD_WRITE_BACK_FULL, x);
    map_expect_arrivals(x, REQ_READ_NO_SNP, since, node, 1, {what, ", ReadUnique"});
    map_expect_arrivals(x, REQ_WRITE_NO_SNP_FULL, since, node, 1, {what, ", write-back"});
    feature_check(u_sub.peek(x) == value,
                  $sformatf("%s: memory holds %h for %h after the write-back, expected %h", what,
                            u_sub.peek(x), x, value));
  endtask

  // Read, write, read back
  task automatic map_probe(map_probe_t probe, int shift, string what);
    node_id_t node;
    line_t    value;
    string    where;
    node  = map_node(probe, shift);
    where = $sformatf("%s, line %h", what, probe.addr);
    map_read(0, probe.addr, node, current_data(probe.addr), where);
    map_write(1, probe.addr, node, value, where);
    map_read(2, probe.addr, node, value, where);
  endtask

  // ---------------------------------------------------------------------------
  // Persist ordering
  // ---------------------------------------------------------------------------

  // The response that tells R the line is persistent must leave after the
  // subordinate's Persist or CompPersist for the line's CleanSharedPersistSep.
  function automatic void map_expect_persist_order(int index, string what);
    req_opcode_e      opcode;
    line_addr_t       x;
    feature_rsp_rec_t responses[$];
    txn_id_t          txn_id;
    longint           sent_at;
    longint           sub_persist_at;
    longint           told_at;
    node_id_t         node;
    opcode = log_rx_req[index].flit.opcode;
    x      = log_rx_req[index].flit.addr[PA_W-1:LINE_OFFSET_W];
    if (!u_sub.last_arrival(x, REQ_CLEAN_SHARED_PERSIST_SEP, txn_id, sent_at, node)) begin
      feature_check(1'b0, $sformatf("%s: no CleanSharedPersistSep reached a subordinate", what));
      return;
    end
    sub_persist_at = -1;
    foreach (map_sub_rsp[i])
    if (sub_persist_at < 0 && map_sub_rsp[i].cycle >= sent_at &&
        map_sub_rsp[i].flit.src_id == node && map_sub_rsp[i].flit.txn_id == txn_id &&
        map_sub_rsp[i].flit.opcode inside {RSP_PERSIST, RSP_COMP_PERSIST})
      sub_persist_at = map_sub_rsp[i].cycle;
    told_at = -1;
    responses_of(index, responses);
    foreach (responses[i])
    if ((opcode == REQ_CLEAN_SHARED_PERSIST && responses[i].flit.opcode == RSP_COMP) ||
        (opcode != REQ_CLEAN_SHARED_PERSIST &&
         responses[i].flit.opcode inside {RSP_PERSIST, RSP_COMP_PERSIST}))
      told_at = responses[i].cycle;
    feature_check(sub_persist_at >= 0,
                  $sformatf("%s: no Persist from node %0d reached the slice", what, node));
    feature_check(told_at > sub_persist_at,
                  $sformatf("%s: R told persistent at %0d, subordinate Persist at %0d", what,
                            told_at, sub_persist_at));
  endfunction

  // ---------------------------------------------------------------------------
  // Persist cases
  // ---------------------------------------------------------------------------

  // A persist CMO from cluster 3, optionally with cluster 1 a dirty owner
  // so that its data goes down ahead of the CMO
  task automatic map_persist_cmo(req_opcode_e opcode, map_probe_t probe, int shift, logic dirty,
                                 string what);
    node_id_t node;
    longint   since;
    longint   cmo_since;
    int       index;
    int       writes;
    node  = map_node(probe, shift);
    since = cycle;
    if (dirty) begin
      run(1, CMD_READ_UNIQUE, probe.addr);
      run(1, CMD_STORE, probe.addr);
      wait_quiet(5000);
    end
    run_wait(3, CMD_READ_SHARED, probe.addr);
    cmo_since = cycle;
    persist_cmo_case(3, opcode, probe.addr, what);
    index = find_request(3, opcode, probe.addr, cmo_since);
    if (index < 0) return;
    map_expect_arrivals(probe.addr, REQ_CLEAN_SHARED_PERSIST_SEP, cmo_since, node, 1, what);
    map_expect_all_at(probe.addr, since, node, what);
    writes = u_sub.arrivals_of(probe.addr, REQ_WRITE_NO_SNP_FULL, cmo_since, -1) +
        u_sub.arrivals_of(probe.addr, REQ_WRITE_NO_SNP_PTL, cmo_since, -1);
    feature_check(writes == (dirty ? 1 : 0),
                  $sformatf("%s: %0d writes of the owner's data down, expected %0d", what, writes,
                            dirty ? 1 : 0));
    map_expect_persist_order(index, what);
    feature_check(!u_sub.persist_pending(probe.addr),
                  $sformatf("%s: line %h still waits in the volatile buffer", what, probe.addr));
    if (u_cluster.peek_state(20, probe.addr) != CS_I) run_wait(20, CMD_EVICT, probe.addr);
    if (u_cluster.peek_state(3, probe.addr) != CS_I) run_wait(3, CMD_EVICT, probe.addr);
    if (u_cluster.peek_state(1, probe.addr) != CS_I) run_wait(1, CMD_EVICT, probe.addr);
  endtask

  // WriteNoSnpFullCleanShPerSep from a cluster with no copy, or
  // WriteBackFullCleanShPerSep from a UD owner
  task automatic map_persist_combined(req_opcode_e opcode, map_probe_t probe, int shift,
                                      string what);
    node_id_t node;
    cmd_t     k;
    line_t    expected;
    longint   since;
    int       index;
    node  = map_node(probe, shift);
    if (is_copy_back(opcode)) begin
      run(4, CMD_READ_UNIQUE, probe.addr);
      run(4, CMD_STORE, probe.addr);
      wait_quiet(5000);
      k        = request_command(opcode, probe.addr);
      expected = u_cluster.peek_image(4, probe.addr);
    end else begin
      k             = request_command(opcode, probe.addr);
      k.data_given  = 1'b1;
      k.data        = random_line_value();
      k.byte_enable = '1;
      expected      = k.data;
    end
    since = cycle;
    u_cluster.push_cmd(4, k);
    wait_quiet(20000);
    index = find_request(4, opcode, probe.addr, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: request not seen", what));
      return;
    end
    void'(check_ending(index, what));
    map_expect_arrivals(probe.addr, REQ_WRITE_NO_SNP_FULL, since, node, 1, what);
    map_expect_arrivals(probe.addr, REQ_CLEAN_SHARED_PERSIST_SEP, since, node, 1, what);
    map_expect_all_at(probe.addr, since, node, what);
    map_expect_persist_order(index, what);
    feature_check(u_sub.persisted(probe.addr) == expected,
                  $sformatf("%s: persistent array holds %h, expected %h", what,
                            u_sub.persisted(probe.addr), expected));
    if (u_cluster.peek_state(4, probe.addr) != CS_I) run_wait(4, CMD_EVICT, probe.addr);
    read_back(20, probe.addr, expected, what);
    run_wait(20, CMD_EVICT, probe.addr);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Nothing allocates, so every read and write of a line reaches memory.
  task automatic map_start();
    feature_start();
    map_log_on = 1'b1;
    u_sub.record_arrivals(1'b1);
    u_apb.write(ALLOC_REG_ADDR, 32'h0);
    map_expect_reg(ALLOC_REG_ADDR, 32'h0, "ALLOC");
  endtask

  task automatic map_finish();
    if (err_errors != 0) $fatal(1, "%s: %0d register check(s) failed", test_name, err_errors);
    feature_finish();
  endtask

  // Loop bounds are variables, so Verilator keeps the loops rolled.
  int map_shifts      = 4;
  int map_channels    = 8;
  int map_dirty_cases = 2;

  // Line k of each SHIFT value carries channel k in bits [2s+2:2s], other
  // values in the bits above and below, so its node is 48 + k.
  task automatic test_reg_ddr_interleave();
    map_start();
    for (int shift = 0; shift < map_shifts; shift++) begin
      map_program(shift, PMEM0_BASE_RESET, PMEM0_LIMIT_RESET, PMEM1_BASE_RESET, PMEM1_LIMIT_RESET);
      for (int k = 0; k < map_channels; k++) begin
        line_addr_t x;
        line_t      value;
        node_id_t   node;
        string      what;
        x = MAP_BASE + line_addr_t'(shift) * 42'h1_0000 + (line_addr_t'(k) << (2 * shift)) +
            (line_addr_t'(7 - k) << (2 * shift + 3)) +
            (line_addr_t'(k * 5) & ((line_addr_t'(1) << (2 * shift)) - 1));
        node = NODE_DDR_BASE + node_id_t'(k);
        what = $sformatf("SHIFT %0d, channel %0d, line %h", shift, k, x);
        map_read(0, x, node, current_data(x), what);
        map_write_back(1, x, node, value, what);
        map_write(2, x, node, value, what);
        map_read(3, x, node, value, what);
      end
      $display("%s: SHIFT %0d: %0d lines on %0d channels", test_name, shift, map_channels,
               map_channels);
    end
    map_program_reset();
    read_back_all();
    map_finish();
  endtask

  typedef struct {
    string      what;
    int         shift;
    line_addr_t base0;
    line_addr_t limit0;
    line_addr_t base1;
    line_addr_t limit1;
  } map_setting_t;

  typedef struct {
    int         setting;
    map_probe_t probe;
  } map_setting_probe_t;

  task automatic test_reg_pmem_windows();
    map_setting_t       settings[$];
    map_setting_probe_t probes  [$];
    map_start();

    // both regions moved, region 1 above bit 31
    settings.push_back('{"moved windows", 0, 42'h0080_4000, 42'h0080_40FF, 42'h1_2345_6700,
                         42'h1_2345_67FF});
    probes.push_back('{0, '{42'h0080_3FFF, MAP_DDR}});
    probes.push_back('{0, '{42'h0080_4000, 0}});
    probes.push_back('{0, '{42'h0080_4037, 0}});
    probes.push_back('{0, '{42'h0080_40FF, 0}});
    probes.push_back('{0, '{42'h0080_4100, MAP_DDR}});
    probes.push_back('{0, '{42'h1_2345_66FF, MAP_DDR}});
    probes.push_back('{0, '{42'h1_2345_6700, 1}});
    probes.push_back('{0, '{42'h1_2345_67FF, 1}});
    probes.push_back('{0, '{42'h1_2345_6800, MAP_DDR}});
    probes.push_back('{0, '{42'h3_C000_1000, MAP_DDR}});
    probes.push_back('{0, '{42'h3_E000_1000, MAP_DDR}});
    probes.push_back('{0, '{LAST_LINE, MAP_DDR}});

    // region 0 ends at the last line, inside the larger region 1
    settings.push_back('{"region 0 to the last line", 1, 42'h3FF_FFFF_FF00, LAST_LINE,
                         42'h200_0000_0000, LAST_LINE});
    probes.push_back('{1, '{LAST_LINE, 0}});
    probes.push_back('{1, '{42'h3FF_FFFF_FF00, 0}});
    probes.push_back('{1, '{42'h3FF_FFFF_FEFF, 1}});
    probes.push_back('{1, '{42'h200_0000_0000, 1}});
    probes.push_back('{1, '{42'h1FF_FFFF_FFFF, MAP_DDR}});
    probes.push_back('{1, '{42'h3_C000_1001, MAP_DDR}});

    // region 0 empty with its limit one below its base, region 1 one line
    settings.push_back('{"empty region 0, one-line region 1", 2, 42'h0081_0010, 42'h0081_000F,
                         42'h0081_0020, 42'h0081_0020});
    probes.push_back('{2, '{42'h0081_000F, MAP_DDR}});
    probes.push_back('{2, '{42'h0081_0010, MAP_DDR}});
    probes.push_back('{2, '{42'h0081_0011, MAP_DDR}});
    probes.push_back('{2, '{42'h0081_001F, MAP_DDR}});
    probes.push_back('{2, '{42'h0081_0020, 1}});
    probes.push_back('{2, '{42'h0081_0021, MAP_DDR}});

    // both empty, base at the top and limit zero
    settings.push_back('{"both regions empty", 3, LAST_LINE, 42'h0, LAST_LINE, 42'h0});
    probes.push_back('{3, '{42'h0000_0001, MAP_DDR}});
    probes.push_back('{3, '{42'h0081_0020, MAP_DDR}});
    probes.push_back('{3, '{42'h3_C000_1002, MAP_DDR}});
    probes.push_back('{3, '{42'h3FF_FFFF_FFFE, MAP_DDR}});
    probes.push_back('{3, '{LAST_LINE, MAP_DDR}});

    // region 1 holds all of region 0
    settings.push_back('{"region 0 inside region 1", 0, 42'h0082_0100, 42'h0082_01FF,
                         42'h0082_0000, 42'h0082_02FF});
    probes.push_back('{4, '{42'h0081_FFFF, MAP_DDR}});
    probes.push_back('{4, '{42'h0082_0000, 1}});
    probes.push_back('{4, '{42'h0082_00FF, 1}});
    probes.push_back('{4, '{42'h0082_0100, 0}});
    probes.push_back('{4, '{42'h0082_01FF, 0}});
    probes.push_back('{4, '{42'h0082_0200, 1}});
    probes.push_back('{4, '{42'h0082_02FF, 1}});
    probes.push_back('{4, '{42'h0082_0300, MAP_DDR}});

    // partial overlap
    settings.push_back('{"overlapping regions", 1, 42'h0083_0000, 42'h0083_00FF, 42'h0083_0080,
                         42'h0083_017F});
    probes.push_back('{5, '{42'h0083_0000, 0}});
    probes.push_back('{5, '{42'h0083_007F, 0}});
    probes.push_back('{5, '{42'h0083_0080, 0}});
    probes.push_back('{5, '{42'h0083_00FF, 0}});
    probes.push_back('{5, '{42'h0083_0100, 1}});
    probes.push_back('{5, '{42'h0083_017F, 1}});
    probes.push_back('{5, '{42'h0083_0180, MAP_DDR}});

    for (int s = 0; s < settings.size(); s++) begin
      int placed;
      placed = 0;
      map_program(settings[s].shift, settings[s].base0, settings[s].limit0, settings[s].base1,
                  settings[s].limit1);
      foreach (probes[i])
      if (probes[i].setting == s) begin
        map_probe(probes[i].probe, settings[s].shift, settings[s].what);
        placed++;
      end
      $display("%s: %s: %0d lines placed", test_name, settings[s].what, placed);
    end

    // every line touched, read again under the reset map
    map_program_reset();
    read_back_all();
    map_finish();
  endtask

  task automatic test_reg_pmem_persist();
    map_probe_t  probes  [$];
    req_opcode_e opcodes [$];
    int          shift;
    map_start();
    shift = 2;
    probes.push_back('{42'h0084_0010, 0});
    probes.push_back('{42'h1_0000_0020, 1});
    probes.push_back('{42'h3_C000_2000, MAP_DDR});
    probes.push_back('{42'h0084_0123, MAP_DDR});
    map_program(shift, 42'h0084_0000, 42'h0084_00FF, 42'h1_0000_0000, 42'h1_0000_00FF);

    // persist CMOs with a dirty owner and with no dirty copy
    opcodes.push_back(REQ_CLEAN_SHARED_PERSIST);
    opcodes.push_back(REQ_CLEAN_SHARED_PERSIST_SEP);
    foreach (opcodes[o])
      foreach (probes[p])
        for (int dirty = 0; dirty < map_dirty_cases; dirty++) begin
          map_probe_t probe;
          probe      = probes[p];
          probe.addr = probe.addr + line_addr_t'(o * 2 + dirty);
          map_persist_cmo(opcodes[o], probe, shift, dirty == 1,
                          $sformatf("%s, line %h, %s", opcodes[o].name(), probe.addr,
                                    dirty == 1 ? "dirty owner" : "no dirty copy"));
        end

    // combined forms
    opcodes.delete();
    opcodes.push_back(REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP);
    opcodes.push_back(REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP);
    foreach (opcodes[o])
      foreach (probes[p]) begin
        map_probe_t probe;
        probe      = probes[p];
        probe.addr = probe.addr + 42'h8 + line_addr_t'(o);
        map_persist_combined(opcodes[o], probe, shift,
                             $sformatf("%s, line %h", opcodes[o].name(), probe.addr));
      end

    map_program_reset();
    read_back_all();
    map_finish();
  endtask

  // One line moved between requests, each change made with no traffic open
  task automatic test_reg_map_change();
    line_addr_t x;
    line_addr_t y;
    line_t      value;
    map_probe_t probe;
    logic       dirty;
    int         way;
    int         set;
    longint     since;
    longint     start;
    logic [31:0] status;
    map_start();
    x = MAP_BASE + 42'h5_01C5;

    // DDR under the reset map, channel 5
    map_write(1, x, NODE_DDR_BASE + 7'd5, value, "reset map");
    map_read(2, x, NODE_DDR_BASE + 7'd5, value, "reset map");

    // region 0 is the one line, and the request follows the APB write at once
    u_apb.write(PMEM_WINDOW_ADDR, x[31:0]);
    u_apb.write(PMEM_WINDOW_ADDR + 12'h4, {22'h0, x[41:32]});
    u_apb.write(PMEM_WINDOW_ADDR + 12'h8, x[31:0]);
    u_apb.write(PMEM_WINDOW_ADDR + 12'hC, {22'h0, x[41:32]});
    map_read(2, x, NODE_PMEM_BASE, value, "region 0 moved onto the line");
    map_write(1, x, NODE_PMEM_BASE, value, "region 0 moved onto the line");
    probe = '{x, 0};
    map_persist_cmo(REQ_CLEAN_SHARED_PERSIST_SEP, probe, 0, 1'b0, "region 0 moved onto the line");

    // SHIFT 3 with region 0 emptied: channel from bits [8:6]
    wait_quiet(20000);
    map_set_shift(3);
    map_set_region(0, x + 1, x);
    map_read(2, x, NODE_DDR_BASE + 7'd7, value, "SHIFT 3, region 0 empty");

    // region 1 around the line, then region 0 on it as well
    wait_quiet(20000);
    map_set_region(1, x - 42'h10, x + 42'h10);
    map_read(2, x, NODE_PMEM_BASE + 7'd1, value, "region 1 around the line");
    wait_quiet(20000);
    map_set_region(0, x, x + 42'h10);
    map_read(2, x, NODE_PMEM_BASE, value, "region 0 inside region 1");
    map_write(1, x, NODE_PMEM_BASE, value, "region 0 inside region 1");

    // Dirty SLC line cleaned by set/way after its line moved: the slice's own
    // write goes to the new node.
    u_apb.write(ALLOC_REG_ADDR, ALLOC_RESET);
    y = x + 42'h100;
    make_slc_dirty(5, y);
    way = u_check.slc_way(y, dirty);
    feature_check(way >= 0 && dirty, $sformatf("line %h not dirty in the SLC (way %0d)", y, way));
    if (way >= 0) begin
      set = int'(y) % int'(SLC_SETS);
      wait_quiet(20000);
      map_set_region(1, y, y);
      since = cycle;
      u_apb.write(MAINT_REG_ADDR, MAINT_GO | maint_word(MAINT_CLEAN, set, way));
      start = cycle;
      do begin
        u_apb.read(MAINT_REG_ADDR, status);
        if (cycle - start > MAINT_BOUND)
          $fatal(1, "%s: clean of set %0d way %0d still busy", test_name, set, way);
      end while ((status & MAINT_BUSY) != 0);
      wait_quiet(20000);
      map_expect_arrivals(y, REQ_WRITE_NO_SNP_FULL, since, NODE_PMEM_BASE + 7'd1, 1,
                          "set/way clean after the move");
      feature_check(u_sub.peek(y) == current_data(y),
                    $sformatf("set/way clean: memory holds %h for %h, expected %h",
                              u_sub.peek(y), y, current_data(y)));
    end

    map_program_reset();
    read_back_all();
    map_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  initial begin select_test("reg_ddr_interleave"); test_reg_ddr_interleave(); end
  initial begin select_test("reg_pmem_windows");   test_reg_pmem_windows();   end
  initial begin select_test("reg_pmem_persist");   test_reg_pmem_persist();   end
  initial begin select_test("reg_map_change");     test_reg_map_change();     end
