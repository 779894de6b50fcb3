// =============================================================================
// th_tests_maint.svh : set/way maintenance tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Register fields
  // ---------------------------------------------------------------------------

  localparam logic [1:0] MAINT_CLEAN            = 2'd0;
  localparam logic [1:0] MAINT_INVALIDATE       = 2'd1;
  localparam logic [1:0] MAINT_CLEAN_INVALIDATE = 2'd2;
  localparam logic [1:0] MAINT_RESERVED         = 2'd3;

  localparam logic [31:0] MAINT_FIELDS = 32'h00F7_FF03;
  localparam logic [31:0] IRQ_MAINT    = 32'h8;
  localparam longint      MAINT_BOUND  = 5000;

  function automatic logic [31:0] maint_word(logic [1:0] op, int set, int way);
    return 32'(op) | (32'(set) << 8) | (32'(way) << 20);
  endfunction

  function automatic string maint_name(logic [1:0] op);
    case (op)
      MAINT_CLEAN:      return "clean";
      MAINT_INVALIDATE: return "invalidate";
      default:          return "clean-and-invalidate";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Downstream requests per line
  // ---------------------------------------------------------------------------

  typedef struct {
    longint      cycle;
    req_opcode_e opcode;
    qos_t        qos;
    node_id_t    return_nid;
    txn_id_t     return_txn_id;
  } maint_down_t;

  bit          maint_watch = 1'b0;
  maint_down_t maint_down  [line_addr_t][$];

  always @(posedge clk) begin
    if (rst_n && maint_watch && tx_req_flitv) begin
      req_flit_t r;
      r = req_flit_t'(tx_req_flit);
      maint_down[r.addr[PA_W-1:LINE_OFFSET_W]].push_back('{cycle, r.opcode, r.qos, r.return_nid,
                                                           r.return_txn_id});
    end
  end

  // Writes of line x sent downstream since a cycle. A write of the slice's
  // own flow must be a WriteNoSnpFull with QoS 0xF that names a write-back
  // entry (0xC0 to 0xC0 + WB_ENTRIES - 1) in ReturnTxnID.
  function automatic int maint_writes(line_addr_t x, longint since, string what);
    int writes;
    writes = 0;
    if (!maint_down.exists(x)) return 0;
    foreach (maint_down[x][i]) begin
      if (maint_down[x][i].cycle < since) continue;
      if (maint_down[x][i].opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL}) begin
        writes++;
        err_check(maint_down[x][i].opcode == REQ_WRITE_NO_SNP_FULL,
                  $sformatf("%s: write of %h sent as opcode %0h", what, x,
                            maint_down[x][i].opcode));
        err_check(maint_down[x][i].qos == 4'hF,
                  $sformatf("%s: write of %h with QoS %h", what, x, maint_down[x][i].qos));
        err_check(maint_down[x][i].return_nid == HOME &&
                  maint_down[x][i].return_txn_id >= WB_TXN_BASE &&
                  maint_down[x][i].return_txn_id < WB_TXN_BASE + txn_id_t'(WB_ENTRIES),
                  $sformatf("%s: write of %h with ReturnNID %0d and ReturnTxnID %h", what, x,
                            maint_down[x][i].return_nid, maint_down[x][i].return_txn_id));
      end else begin
        err_check(1'b0, $sformatf("%s: downstream opcode %0h for %h", what,
                                  maint_down[x][i].opcode, x));
      end
    end
    return writes;
  endfunction

  // ---------------------------------------------------------------------------
  // Command and completion
  // ---------------------------------------------------------------------------

  task automatic maint_start(logic [1:0] op, int set, int way);
    err_write(MAINT_REG_ADDR, MAINT_GO | maint_word(op, set, way));
  endtask

  // BUSY must clear within the bound, with the command still readable, and
  // the finished command must raise IRQ_STATUS.MAINT and o_irq once.
  task automatic maint_wait_done(logic [1:0] op, int set, int way, string what);
    logic [31:0] value;
    longint      start;
    start = cycle;
    do begin
      u_apb.read(MAINT_REG_ADDR, value);
      if (cycle - start > MAINT_BOUND)
        $fatal(1, "%s: %s: BUSY still set after %0d cycles", test_name, what, cycle - start);
    end while ((value & MAINT_BUSY) != 0);
    err_check((value & MAINT_ERROR) == 0, $sformatf("%s: ERROR set, MAINT %h", what, value));
    err_check((value & MAINT_FIELDS) == maint_word(op, set, way),
              $sformatf("%s: MAINT reads %h after the command, expected fields %h", what, value,
                        maint_word(op, set, way)));
    maint_irq_once(what);
  endtask

  task automatic maint_irq_once(string what);
    logic [31:0] value;
    u_apb.read(IRQ_STATUS_ADDR, value);
    err_check((value & IRQ_MAINT) != 0, $sformatf("%s: IRQ_STATUS %h without MAINT", what, value));
    repeat (2) @(posedge clk);
    err_check(irq == 1'b1, $sformatf("%s: o_irq low with MAINT enabled and set", what));
    err_write(IRQ_STATUS_ADDR, IRQ_MAINT);
    repeat (3) @(posedge clk);
    u_apb.read(IRQ_STATUS_ADDR, value);
    err_check((value & IRQ_MAINT) == 0, $sformatf("%s: IRQ_STATUS %h after W1C", what, value));
    err_check(irq == 1'b0, $sformatf("%s: o_irq high after IRQ_STATUS was cleared", what));
  endtask

  // A command that must be refused: ERROR set, nothing started
  task automatic maint_expect_refused(logic [1:0] op, int set, int way, string what);
    logic [31:0] value;
    longint      since;
    since = cycle;
    maint_start(op, set, way);
    u_apb.read(MAINT_REG_ADDR, value);
    err_check((value & MAINT_ERROR) != 0, $sformatf("%s: GO not refused, MAINT %h", what, value));
    err_check((value & MAINT_BUSY) == 0, $sformatf("%s: BUSY set by a refused GO", what));
    err_write(MAINT_REG_ADDR, MAINT_ERROR);
    u_apb.read(MAINT_REG_ADDR, value);
    err_check((value & MAINT_ERROR) == 0, $sformatf("%s: ERROR not cleared by W1C", what));
    repeat (200) @(posedge clk);
    u_apb.read(IRQ_STATUS_ADDR, value);
    err_check((value & IRQ_MAINT) == 0, $sformatf("%s: IRQ_STATUS.MAINT after a refused GO", what));
    foreach (maint_down[x])
      foreach (maint_down[x][i])
        err_check(maint_down[x][i].cycle < since,
                  $sformatf("%s: downstream request for %h after a refused GO", what, x));
  endtask

  // While a command is under way, a second GO is refused and changes no
  // field, and a W1C of ERROR still clears ERROR.
  task automatic maint_busy_checks(logic [1:0] op, int set, int way, string what);
    logic [31:0] value;
    logic [1:0]  other_op;
    other_op = (op == MAINT_CLEAN) ? MAINT_INVALIDATE : MAINT_CLEAN;
    u_apb.read(MAINT_REG_ADDR, value);
    err_check((value & MAINT_BUSY) != 0, $sformatf("%s: BUSY clear while the command waits", what));
    maint_start(other_op, set ^ 1, way ^ 1);
    u_apb.read(MAINT_REG_ADDR, value);
    err_check((value & (MAINT_BUSY | MAINT_ERROR)) == (MAINT_BUSY | MAINT_ERROR),
              $sformatf("%s: GO while BUSY: MAINT %h, expected BUSY and ERROR", what, value));
    err_check((value & MAINT_FIELDS) == maint_word(op, set, way),
              $sformatf("%s: GO while BUSY changed MAINT to %h", what, value));
    err_write(MAINT_REG_ADDR, MAINT_ERROR);
    u_apb.read(MAINT_REG_ADDR, value);
    err_check((value & (MAINT_BUSY | MAINT_ERROR)) == MAINT_BUSY,
              $sformatf("%s: W1C of ERROR while BUSY: MAINT %h", what, value));
    err_check((value & MAINT_FIELDS) == maint_word(op, set, way),
              $sformatf("%s: W1C of ERROR changed MAINT to %h", what, value));
  endtask

  // ---------------------------------------------------------------------------
  // Line state after a command
  // ---------------------------------------------------------------------------

  // A clean writes dirty data down once and keeps the line clean in its
  // way. An invalidate drops the line with its dirty data, which memory
  // never receives, so the model is rebased on memory. A
  // clean-and-invalidate writes dirty data down once and drops the line.
  task automatic maint_check_line(logic [1:0] op, line_addr_t x, int way, logic was_dirty,
                                  line_t latest, line_t memory_before, longint since,
                                  string what);
    logic         dirty;
    int           way_after;
    int           writes;
    int           expected_writes;
    line_poison_t poison;
    repeat (200) @(posedge clk);
    wait_quiet(20000);
    writes          = maint_writes(x, since, what);
    expected_writes = (op != MAINT_INVALIDATE && was_dirty) ? 1 : 0;
    err_check(writes == expected_writes,
              $sformatf("%s: %0d writes of %h sent down, expected %0d", what, writes, x,
                        expected_writes));
    way_after = u_check.slc_way(x, dirty);
    if (op == MAINT_CLEAN) begin
      err_check(way_after == way && !dirty,
                $sformatf("%s: after clean the line is in way %0d, dirty %0b, expected way %0d clean",
                          what, way_after, dirty, way));
      if (way_after >= 0)
        err_check(u_check.slc_line(x, way_after, poison) == latest,
                  $sformatf("%s: SLC copy is not the latest version", what));
    end else begin
      err_check(way_after < 0, $sformatf("%s: line still valid in way %0d", what, way_after));
    end
    if (op == MAINT_INVALIDATE && was_dirty) begin
      err_check(u_sub.peek(x) == memory_before, $sformatf("%s: memory written by invalidate", what));
      rebase(x, memory_before, cycle);
    end else begin
      err_check(u_sub.peek(x) == latest, $sformatf("%s: memory does not hold the latest version",
                                                   what));
    end
  endtask

  // A read after the command sees the new state. Its data is checked by the
  // model, and its source shows whether the SLC still held the line.
  task automatic maint_read_after(logic [1:0] op, line_addr_t x, int reader, string what);
    run_wait(reader, CMD_READ_SHARED, x);
    if (op == MAINT_CLEAN) expect_source(reader, HOME, what);
    else expect_subordinate_source(reader, what);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Line x cached nowhere and valid in the SLC
  task automatic maint_idle_line(logic [1:0] op, line_addr_t x, int reader, string what);
    logic   dirty;
    int     way;
    int     set;
    line_t  latest;
    line_t  memory_before;
    longint since;
    way = u_check.slc_way(x, dirty);
    if (way < 0) $fatal(1, "%s: %s: line %h not in the SLC", test_name, what, x);
    set           = u_check.slc_set_of(x);
    latest        = current_data(x);
    memory_before = u_sub.peek(x);
    since         = cycle;
    maint_start(op, set, way);
    maint_wait_done(op, set, way, what);
    maint_check_line(op, x, way, dirty, latest, memory_before, since, what);
    maint_read_after(op, x, reader, what);
  endtask

  // The command is written while a ReadShared from holder is in flight on the
  // line, held open by a late CompAck. It is serialized behind the read, so
  // BUSY stays set until the read ends and the holder keeps its UC copy.
  task automatic maint_line_in_flight(logic [1:0] op, line_addr_t x, int holder, int reader,
                                      string what);
    logic   dirty;
    int     way;
    int     set;
    line_t  latest;
    line_t  memory_before;
    longint since;
    longint start;
    way = u_check.slc_way(x, dirty);
    if (way < 0) $fatal(1, "%s: %s: line %h not in the SLC", test_name, what, x);
    set           = u_check.slc_set_of(x);
    latest        = current_data(x);
    memory_before = u_sub.peek(x);

    u_cluster.hold_comp_ack(holder, x, 800);
    run(holder, CMD_READ_SHARED, x);
    start = cycle;
    while (u_cluster.peek_state(holder, x) == CS_I) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "%s: %s: no CompData for the read", test_name, what);
    end
    since = cycle;
    maint_start(op, set, way);
    maint_busy_checks(op, set, way, what);
    maint_wait_done(op, set, way, what);
    err_check(cycle - start > 800, $sformatf("%s: command finished %0d cycles after the read's data, before its CompAck",
                                             what, cycle - start));
    maint_check_line(op, x, way, dirty, latest, memory_before, since, what);
    expect_state(holder, x, CS_UC);
    run_wait(reader, CMD_READ_SHARED, x);
  endtask

  // ---------------------------------------------------------------------------
  // maint_clean, maint_invalidate, maint_clean_invalidate
  // ---------------------------------------------------------------------------

  task automatic test_maint_op(logic [1:0] op);
    line_addr_t clean_line;
    line_addr_t dirty_line;
    line_addr_t busy_line;
    line_addr_t kept_line;
    string      name;
    logic       dirty;
    int         way;
    int         base_tag;
    name           = maint_name(op);
    base_tag       = 600 + 10 * int'(op);
    clean_line     = slc_line(30, base_tag);
    dirty_line     = slc_line(31, base_tag);
    busy_line      = slc_line(32, base_tag);
    kept_line      = slc_line(35, base_tag);
    maint_watch    = 1'b1;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, IRQ_MAINT);

    // Clean and dirty lines cached nowhere
    make_slc_clean(1, clean_line);
    maint_idle_line(op, clean_line, 2, $sformatf("%s of a clean line", name));
    make_slc_dirty(1, dirty_line);
    maint_idle_line(op, dirty_line, 3, $sformatf("%s of a dirty line", name));

    // A transaction in flight on the line. An invalidate is raced against a
    // clean line only, because dropping dirty data under a cluster's copy
    // would leave that copy newer than memory.
    if (op == MAINT_INVALIDATE) make_slc_clean(1, busy_line);
    else make_slc_dirty(1, busy_line);
    maint_line_in_flight(op, busy_line, 4, 5, $sformatf("%s with a read in flight", name));

    // A set that holds no line: nothing is sent, the command still finishes
    maint_start(op, 34, 7);
    maint_wait_done(op, 34, 7, $sformatf("%s of an empty way", name));
    repeat (200) @(posedge clk);
    foreach (maint_down[x])
      err_check(u_check.slc_set_of(x) != 34,
                $sformatf("%s of an empty way: request for %h", name, x));

    // Refused commands start nothing, so a dirty line in the named way stays
    make_slc_dirty(1, kept_line);
    way = u_check.slc_way(kept_line, dirty);
    if (way < 0) $fatal(1, "%s: line %h not in the SLC", test_name, kept_line);
    maint_expect_refused(MAINT_RESERVED, 35, way, "OP 3");
    if (SLC_SETS < 2048) maint_expect_refused(op, int'(SLC_SETS), way, "SET beyond the SLC");
    err_check(u_check.slc_way(kept_line, dirty) == way && dirty,
              "refused commands changed the line in their way");

    read_back_all();
    maint_watch = 1'b0;
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // maint_sweep: commands written during the tag sweep after reset
  // ---------------------------------------------------------------------------

  // Each command is written halfway through the sweep, or in the first cycle
  // after reset, after a line was made dirty before the reset. It waits
  // behind BUSY until the sweep ends, runs once on the empty array and leaves
  // traffic working.
  task automatic test_maint_sweep(logic first_cycle);
    line_addr_t  x;
    logic [31:0] value;
    logic        dirty;
    longint      start;
    longint      released;
    maint_watch = 1'b1;
    wait_first_credit();
    for (int op = 0; op < 3; op++) begin
      string what;
      // A line of its own per command, because the last command's read
      // leaves a sharer that would keep the next store from dirtying it
      x = slc_line(40, 900 + op);
      what = $sformatf("%s %s", maint_name(2'(op)),
                       first_cycle ? "in the first cycle after reset" : "during the sweep");
      make_slc_dirty(1, x);

      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      foreach (line_order[addr]) rebase(addr, u_sub.peek(addr), cycle);
      reset_states();
      maint_down.delete();
      rst_n <= 1'b1;
      @(posedge clk);
      start = cycle;
      if (!first_cycle) repeat (SWEEP_CYCLES / 2) @(posedge clk);
      err_check(u_mesh_req.first_rx_credit < 0, $sformatf("%s: credit before the sweep ended", what));
      maint_start(2'(op), 40, 5);
      err_write(IRQ_ENABLE_ADDR, IRQ_MAINT);
      maint_busy_checks(2'(op), 40, 5, what);
      maint_wait_done(2'(op), 40, 5, what);
      released = u_mesh_req.first_rx_credit;
      err_check(released >= 0 && released < cycle,
                $sformatf("%s: BUSY cleared before the sweep ended", what));
      err_check(u_check.slc_way(x, dirty) < 0, $sformatf("%s: line valid after reset", what));

      // Taken exactly once: no second completion, and a new command runs
      repeat (300) @(posedge clk);
      u_apb.read(IRQ_STATUS_ADDR, value);
      err_check((value & IRQ_MAINT) == 0, $sformatf("%s: second completion", what));
      err_check(maint_down.num() == 0, $sformatf("%s: downstream request on an empty SLC", what));
      maint_start(MAINT_CLEAN, 41, 2);
      maint_wait_done(MAINT_CLEAN, 41, 2, $sformatf("%s, next command", what));
      wait_first_credit();
      run_wait(2, CMD_READ_SHARED, x);
      $display("%s: %s: BUSY clear by cycle %0d after reset", test_name, what, cycle - start);
    end
    read_back_all();
    maint_watch = 1'b0;
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // maint_busy_line: a command on a line under unbroken traffic
  // ---------------------------------------------------------------------------

  // BUSY must clear within 200 cycles per cluster on the line plus 800, and
  // 320 more for the write-back, while the traffic keeps running. New
  // requests to the line are held at the ingress head meanwhile, so the feed
  // stays ahead of the slice.
  localparam int     BUSY_LINE_CLUSTERS    = 6;
  localparam longint MAINT_VICTIM_WINDOW   = 200 * (BUSY_LINE_CLUSTERS + 4);
  localparam longint MAINT_BUSY_LINE_BOUND = MAINT_VICTIM_WINDOW + 320;

  bit         busy_line_traffic = 1'b0;
  line_addr_t maint_busy_x;

  // Each cluster repeats its own pattern on the line: owners write it back
  // dirty, readers share and drop it, one writer writes it whole.
  task automatic busy_line_feed();
    while (busy_line_traffic) begin
      for (int c = 2; c < 2 + BUSY_LINE_CLUSTERS; c++)
      if (u_cluster.cmd_q[c].size() < 3) begin
        case (c % 3)
          0: begin
            run(c, CMD_READ_UNIQUE, maint_busy_x);
            run(c, CMD_STORE, maint_busy_x);
            run(c, CMD_WRITE_BACK_FULL, maint_busy_x);
          end
          1: begin
            run(c, CMD_READ_SHARED, maint_busy_x);
            run(c, CMD_EVICT, maint_busy_x);
          end
          default: run(c, CMD_WRITE_UNIQUE_FULL, maint_busy_x);
        endcase
      end
      @(posedge clk);
    end
  endtask

  // In the victim variant the other clusters keep WriteUniqueFulls with WRITE
  // allocation open to fresh lines of VICTIM_SETS sets. The sets are filled
  // with dirty lines before the busy traffic starts, so every later write
  // makes a dirty SLC victim. Consecutive lines go to consecutive sets, which
  // spreads them over every tag bank, data bank and DDR subordinate.
  //
  // The subordinates answer each write with one CompDBIDResp. With DBIDResp
  // and Comp apart, every victim would take two rx_rsp flits, which holds the
  // victims to one per two cycles before any other response is counted.
  //
  // +VICTIM_CLASSES spreads the writing clusters over QoS classes. Class 0
  // alone can hold only 20 of the 28 request trackers of the reduced build,
  // and the retries of its other writes take rx_req and tx_rsp slots.
  localparam int VICTIM_FIRST_CLUSTER = 2 + BUSY_LINE_CLUSTERS;
  localparam int VICTIM_FIRST_SET     = 64;

  int victim_sets;
  int victim_open;
  int victim_classes;

  initial begin
    if (!$value$plusargs("VICTIM_SETS=%d", victim_sets)) victim_sets = 32;
    if (!$value$plusargs("VICTIM_OPEN=%d", victim_open)) victim_open = 1;
    if (!$value$plusargs("VICTIM_CLASSES=%d", victim_classes)) victim_classes = 1;
  end

  bit     victim_traffic = 1'b0;
  int     victim_serial;
  longint victim_window_start;
  longint victim_window_end;
  int     victim_writes;
  int     window_flits [5];

  function automatic line_addr_t victim_line(int serial);
    return slc_line(VICTIM_FIRST_SET + serial % victim_sets, 16'h5000 + serial / victim_sets);
  endfunction

  task automatic victim_feed();
    while (victim_traffic) begin
      for (int c = VICTIM_FIRST_CLUSTER; c < num_clusters; c++)
      if (u_cluster.active_txns[c] + u_cluster.cmd_q[c].size() < victim_open) begin
        run(c, CMD_WRITE_UNIQUE_FULL, victim_line(victim_serial), qos_t'((c % victim_classes) << 2));
        victim_serial++;
      end
      @(posedge clk);
    end
  endtask

  // Downstream writes of the slice's own flows other than the maintained
  // line, and the flits of each channel, inside the measured window
  always @(posedge clk) begin
    if (rst_n && victim_traffic && cycle >= victim_window_start && cycle < victim_window_end) begin
      if (tx_req_flitv) begin
        req_flit_t r;
        r = req_flit_t'(tx_req_flit);
        if (r.opcode == REQ_WRITE_NO_SNP_FULL && r.qos == 4'hF &&
            r.addr[PA_W-1:LINE_OFFSET_W] != maint_busy_x)
          victim_writes++;
      end
      window_flits[0] += int'(rx_req_flitv);
      window_flits[1] += int'(tx_rsp_flitv);
      window_flits[2] += int'(rx_rsp_flitv);
      window_flits[3] += int'(rx_dat_flitv);
      window_flits[4] += int'(tx_dat_flitv);
    end
  end

  task automatic test_maint_busy_line(logic victims = 1'b0);
    logic        dirty;
    int          way;
    int          set;
    logic [31:0] value;
    longint      go_at;
    longint      done_at;
    int          open_at_done;
    longint      retries_at_go;
    maint_busy_x = slc_line(36, 700);
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, IRQ_MAINT);
    make_slc_dirty(1, maint_busy_x);
    way = u_check.slc_way(maint_busy_x, dirty);
    if (way < 0) $fatal(1, "%s: line %h not in the SLC", test_name, maint_busy_x);
    set = u_check.slc_set_of(maint_busy_x);

    if (victims) begin
      set_alloc(int'(ALLOC_WRITE), 1'b1);
      u_sub.combine_write_responses(1'b1);
      victim_window_start = -1;
      victim_window_end   = -1;
      victim_writes       = 0;
      foreach (window_flits[i]) window_flits[i] = 0;
      victim_serial       = 0;
      victim_traffic      = 1'b1;
      fork
        victim_feed();
      join_none
      while (victim_serial < 17 * victim_sets) @(posedge clk);
    end
    busy_line_traffic = 1'b1;
    fork
      busy_line_feed();
    join_none
    repeat (500) @(posedge clk);
    go_at = cycle;
    victim_window_start = go_at;
    victim_window_end   = go_at + MAINT_VICTIM_WINDOW;
    retries_at_go       = u_cluster.retries_seen;
    maint_start(MAINT_CLEAN_INVALIDATE, set, way);
    done_at = -1;
    open_at_done = 0;
    while (done_at < 0 && cycle - go_at < 3 * MAINT_BUSY_LINE_BOUND) begin
      u_apb.read(MAINT_REG_ADDR, value);
      if ((value & MAINT_BUSY) == 0) begin
        done_at      = cycle;
        open_at_done = u_cluster.open_requests();
      end
    end
    busy_line_traffic = 1'b0;
    if (victims) begin
      while (cycle < victim_window_end) @(posedge clk);
      victim_traffic = 1'b0;
      $display("%s: %0d victim writes sent down in the %0d cycles after GO", test_name,
               victim_writes, MAINT_VICTIM_WINDOW);
      $display("%s: flits in the window: rx_req %0d, tx_rsp %0d, rx_rsp %0d, rx_dat %0d, tx_dat %0d",
               test_name, window_flits[0], window_flits[1], window_flits[2], window_flits[3],
               window_flits[4]);
      $display("%s: %0d RetryAcks in the window", test_name, u_cluster.retries_seen - retries_at_go);
      err_check(victim_writes >= MAINT_VICTIM_WINDOW / 2,
                $sformatf("%0d victim writes in %0d cycles, fewer than one per two cycles",
                          victim_writes, MAINT_VICTIM_WINDOW));
    end

    if (done_at < 0)
      $display("%s: BUSY still set %0d cycles after GO (bound %0d)", test_name, cycle - go_at,
               MAINT_BUSY_LINE_BOUND);
    else
      $display("%s: BUSY cleared %0d cycles after GO (bound %0d), %0d requests open", test_name,
               done_at - go_at, MAINT_BUSY_LINE_BOUND, open_at_done);
    err_check(done_at >= 0 && done_at - go_at <= MAINT_BUSY_LINE_BOUND,
              $sformatf("BUSY set for more than %0d cycles under traffic", MAINT_BUSY_LINE_BOUND));
    if (done_at >= 0)
      err_check(open_at_done > 0, "traffic to the line had stopped before BUSY cleared");
    err_check((value & MAINT_ERROR) == 0, $sformatf("ERROR set, MAINT %h", value));
    err_check((value & MAINT_FIELDS) == maint_word(MAINT_CLEAN_INVALIDATE, set, way),
              $sformatf("MAINT reads %h after the command", value));

    wait_quiet(40000);
    u_apb.read(IRQ_STATUS_ADDR, value);
    err_check((value & IRQ_MAINT) != 0, $sformatf("IRQ_STATUS %h without MAINT", value));
    if (victims) begin
      // The victim lines are too many to read back, so a sample is read
      run_wait(1, CMD_READ_SHARED, maint_busy_x);
      for (int i = 0; i < 64; i++) run(1, CMD_READ_SHARED, victim_line(i * victim_serial / 64));
      wait_quiet(20000);
    end else begin
      read_back_all();
    end
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // maint_busy_wb: BUSY until the write-back's Comp
  // ---------------------------------------------------------------------------

  // A clean and a clean-and-invalidate of a dirty line, with the Comp of
  // each write-back held at the subordinate for MAINT_COMP_HOLD cycles after
  // its data. BUSY and IRQ_STATUS.MAINT must stay clear of the finish while
  // the Comp is owed, also after the data has left the slice, and BUSY must
  // clear within the 8 cycles of microarchitecture section 2.6 after it
  // reaches rx_rsp. One APB read is added to that bound, because a poll
  // sees the bit a few cycles before it returns.
  localparam int     MAINT_COMP_HOLD  = 400;
  localparam longint MAINT_COMP_BOUND = 8 + 4;

  bit         wb_watch = 1'b0;
  line_addr_t wb_line;
  txn_id_t    wb_txn;
  node_id_t   wb_node;
  txn_id_t    wb_dbid;
  longint     wb_sent_at;
  longint     wb_dbid_at;
  longint     wb_data_at;
  longint     wb_comp_at;

  // The write of wb_line, its DBIDResp, its data and its Comp at the ports
  always @(posedge clk) begin
    if (rst_n && wb_watch && wb_comp_at < 0) begin
      if (tx_req_flitv) begin
        req_flit_t r;
        r = req_flit_t'(tx_req_flit);
        if (r.addr[PA_W-1:LINE_OFFSET_W] == wb_line &&
            r.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL}) begin
          err_check(wb_sent_at < 0, $sformatf("second write of %h", wb_line));
          wb_sent_at = cycle;
          wb_txn     = r.txn_id;
          wb_node    = r.tgt_id;
        end
      end
      if (rx_rsp_flitv && wb_sent_at >= 0) begin
        rsp_flit_t p;
        p = rsp_flit_t'(rx_rsp_flit);
        if (p.txn_id == wb_txn && p.src_id == wb_node) begin
          if (p.opcode inside {RSP_DBID_RESP, RSP_COMP_DBID_RESP}) begin
            wb_dbid    = p.dbid;
            wb_dbid_at = cycle;
          end
          if (p.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP}) wb_comp_at = cycle;
        end
      end
      if (tx_dat_flitv && wb_dbid_at >= 0 && wb_data_at < 0) begin
        dat_flit_t d;
        d = dat_flit_t'(tx_dat_flit);
        if (d.tgt_id == wb_node && d.txn_id == wb_dbid) wb_data_at = cycle;
      end
    end
  end

  task automatic test_maint_busy_wb();
    line_addr_t  x;
    logic        dirty;
    int          way;
    int          set;
    logic [31:0] value;
    logic [31:0] status;
    line_t       latest;
    line_t       memory_before;
    longint      since;
    longint      cleared_at;
    int          polls_owed;
    string       what;
    maint_watch = 1'b1;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, IRQ_MAINT);
    for (int k = 0; k < 2; k++) begin
      logic [1:0] op;
      op   = (k == 0) ? MAINT_CLEAN : MAINT_CLEAN_INVALIDATE;
      what = $sformatf("%s with the write-back's Comp held", maint_name(op));
      x    = slc_line(44, 1100 + k);
      make_slc_dirty(1, x);
      way = u_check.slc_way(x, dirty);
      if (way < 0 || !dirty) $fatal(1, "%s: %s: line %h not dirty in the SLC", test_name, what, x);
      set           = u_check.slc_set_of(x);
      latest        = current_data(x);
      memory_before = u_sub.peek(x);

      wb_line    = x;
      wb_sent_at = -1;
      wb_dbid_at = -1;
      wb_data_at = -1;
      wb_comp_at = -1;
      wb_watch   = 1'b1;
      u_sub.hold_write_comp(x, MAINT_COMP_HOLD);
      since = cycle;
      maint_start(op, set, way);

      // Poll until BUSY clears. Every poll that returns before the Comp has
      // reached the slice must see BUSY, and no finish in IRQ_STATUS.
      cleared_at = -1;
      polls_owed = 0;
      while (cleared_at < 0) begin
        u_apb.read(MAINT_REG_ADDR, value);
        if ((value & MAINT_BUSY) == 0) begin
          cleared_at = cycle;
        end else if (wb_data_at >= 0 && wb_comp_at < 0) begin
          polls_owed++;
          if (polls_owed == 1) begin
            u_apb.read(IRQ_STATUS_ADDR, status);
            if (wb_comp_at < 0)
              err_check((status & IRQ_MAINT) == 0,
                        $sformatf("%s: IRQ_STATUS %h with MAINT while the Comp is owed", what,
                                  status));
          end
        end
        if (cycle - since > MAINT_BOUND)
          $fatal(1, "%s: %s: BUSY still set after %0d cycles", test_name, what, cycle - since);
      end
      $display("%s: %s: write sent %0d, data %0d, Comp %0d, BUSY read clear %0d cycles after GO",
               test_name, what, wb_sent_at - since, wb_data_at - since, wb_comp_at - since,
               cleared_at - since);
      err_check(wb_comp_at >= 0 && wb_comp_at < cleared_at,
                $sformatf("%s: BUSY read clear %0d cycles after GO, before the Comp of the write-back",
                          what, cleared_at - since));
      err_check(wb_data_at >= 0 && polls_owed > 0,
                $sformatf("%s: no poll between the write-back's data (%0d) and its Comp", what,
                          wb_data_at));
      if (wb_comp_at >= 0)
        err_check(cleared_at - wb_comp_at <= MAINT_COMP_BOUND,
                  $sformatf("%s: BUSY read clear %0d cycles after the Comp, bound %0d", what,
                            cleared_at - wb_comp_at, MAINT_COMP_BOUND));
      wb_watch = 1'b0;

      maint_wait_done(op, set, way, what);
      maint_check_line(op, x, way, 1'b1, latest, memory_before, since, what);
      maint_read_after(op, x, 2, what);
    end
    read_back_all();
    maint_watch = 1'b0;
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // maint_pool_full: a command that finds every write-back entry taken
  // ---------------------------------------------------------------------------

  // The victim clusters keep WriteUniqueFulls with WRITE allocation open to
  // full dirty SLC sets while the subordinates hold every DBIDResp for about
  // POOL_HOLD cycles, inside the 60 to 120 cycles of the measurement
  // conditions. A command on an idle dirty line is written once the
  // subordinates hold a write-back for every entry and none has had its data.
  // No cluster keeps a request to the line, so the bound is 200 x (0 + 4),
  // and 320 more for the command's own write-back.
  localparam int     POOL_HOLD        = 110;
  localparam int     POOL_VICTIM_SETS = 8;
  localparam longint POOL_QUIET       = 40;
  localparam longint MAINT_POOL_BOUND = 200 * 4 + 320;

  bit     pool_watch = 1'b0;
  longint pool_release_at    [$];
  int     pool_release_entry [$];
  int     pool_most_waiting;

  // Write-back data leaving for a subordinate frees its entry
  always @(posedge clk) begin
    if (rst_n && pool_watch) begin
      dat_flit_t d;
      int        owner;
      d = dat_flit_t'(tx_dat_flit);
      if (tx_dat_flitv && is_subordinate(d.tgt_id)) begin
        owner = u_sub.write_owner(int'(d.tgt_id) - int'(NODE_DDR_BASE), d.txn_id);
        if (owner >= int'(WB_TXN_BASE)) begin
          pool_release_at.push_back(cycle);
          pool_release_entry.push_back(owner - int'(WB_TXN_BASE));
        end
      end
      if (u_sub.wb_entries_waiting() > pool_most_waiting)
        pool_most_waiting = u_sub.wb_entries_waiting();
    end
  end

  // The pool stays full past the command's first pass, so the command must
  // wait for the next release and take the entry it frees ahead of the
  // parked victims.
  task automatic maint_pool_round(logic [1:0] op, line_addr_t x, int reader);
    logic        dirty;
    int          way;
    int          set;
    line_t       latest;
    line_t       memory_before;
    logic [31:0] value;
    longint      since;
    longint      start;
    longint      go_start;
    longint      go_at;
    longint      done_at;
    int          waiting_at_go;
    int          command_entry;
    string       what;
    what = $sformatf("%s with the write-back pool full", maint_name(op));

    make_slc_dirty(1, x);
    way = u_check.slc_way(x, dirty);
    if (way < 0 || !dirty) $fatal(1, "%s: %s: line %h not dirty in the SLC", test_name, what, x);
    set           = u_check.slc_set_of(x);
    latest        = current_data(x);
    memory_before = u_sub.peek(x);

    // Fill the pool
    for (int sub = 0; sub < int'(NUM_SUBS); sub++) u_sub.set_delay(sub, POOL_HOLD);
    u_sub.record_arrivals(1'b1);
    pool_release_at.delete();
    pool_release_entry.delete();
    pool_most_waiting = 0;
    pool_watch        = 1'b1;
    since             = cycle;
    victim_traffic    = 1'b1;
    fork
      victim_feed();
    join_none
    start = cycle;
    while (u_sub.wb_entries_waiting() < int'(WB_ENTRIES)) begin
      @(posedge clk);
      if (cycle - start > 2000)
        $fatal(1, "%s: %s: %0d write-backs waiting after %0d cycles, pool of %0d never full",
               test_name, what, u_sub.wb_entries_waiting(), cycle - start, WB_ENTRIES);
    end
    waiting_at_go = u_sub.wb_entries_waiting();
    $display("%s: %s: %0d write-backs waiting at the subordinates %0d cycles after the victims started",
             test_name, what, waiting_at_go, cycle - start);

    // Command and BUSY
    go_start = cycle;
    maint_start(op, set, way);
    go_at   = cycle;
    done_at = -1;
    while (done_at < 0 && cycle - go_start <= 3 * MAINT_POOL_BOUND) begin
      u_apb.read(MAINT_REG_ADDR, value);
      if ((value & MAINT_BUSY) == 0) done_at = cycle;
    end
    victim_traffic = 1'b0;
    for (int sub = 0; sub < int'(NUM_SUBS); sub++) u_sub.set_delay(sub, 0);
    wait_quiet(40000);
    pool_watch = 1'b0;

    if (done_at < 0)
      $display("%s: %s: BUSY still set %0d cycles after GO (bound %0d)", test_name, what,
               cycle - go_start, MAINT_POOL_BOUND);
    else
      $display("%s: %s: BUSY cleared %0d cycles after GO (bound %0d), first entry released %0d cycles after GO",
               test_name, what, done_at - go_start, MAINT_POOL_BOUND,
               pool_release_at.size() > 0 ? pool_release_at[0] - go_start : -1);
    err_check(done_at >= 0 && done_at - go_start <= MAINT_POOL_BOUND,
              $sformatf("%s: BUSY set for more than %0d cycles", what, MAINT_POOL_BOUND));
    err_check((value & MAINT_ERROR) == 0, $sformatf("%s: ERROR set, MAINT %h", what, value));
    err_check((value & MAINT_FIELDS) == maint_word(op, set, way),
              $sformatf("%s: MAINT reads %h after the command", what, value));

    // The pool was full at GO and stayed so past the command's first pass
    err_check(waiting_at_go == int'(WB_ENTRIES) && pool_most_waiting == int'(WB_ENTRIES),
              $sformatf("%s: %0d write-backs waiting at GO, %0d at most, for %0d entries", what,
                        waiting_at_go, pool_most_waiting, WB_ENTRIES));
    err_check(pool_release_at.size() > 0, $sformatf("%s: no write-back entry released", what));
    if (pool_release_at.size() > 0) begin
      err_check(pool_release_at[0] > go_at + POOL_QUIET,
                $sformatf("%s: an entry released %0d cycles after GO, so the pool was not held full",
                          what, pool_release_at[0] - go_at));
      err_check(done_at < 0 || done_at > pool_release_at[0],
                $sformatf("%s: BUSY clear at cycle %0d, before the first entry released at %0d",
                          what, done_at, pool_release_at[0]));
    end

    // The command's write-back takes the entry of the first release
    command_entry = -1;
    if (maint_down.exists(x))
      foreach (maint_down[x][i])
        if (maint_down[x][i].cycle >= since && maint_down[x][i].opcode == REQ_WRITE_NO_SNP_FULL)
          command_entry = int'(maint_down[x][i].return_txn_id) - int'(WB_TXN_BASE);
    $display("%s: %s: write-back of the line on entry %0d, first entry released %0d", test_name,
             what, command_entry, pool_release_entry.size() > 0 ? pool_release_entry[0] : -1);
    err_check(pool_release_entry.size() > 0 && command_entry == pool_release_entry[0],
              $sformatf("%s: write-back of %h on entry %0d, first entry released %0d", what, x,
                        command_entry, pool_release_entry.size() > 0 ? pool_release_entry[0] : -1));

    // Written down once with the latest data, line state, interrupt
    err_check(u_sub.arrivals_of(x, REQ_WRITE_NO_SNP_FULL, since, -1) == 1 &&
                  u_sub.arrivals_of(x, REQ_WRITE_NO_SNP_PTL, since, -1) == 0 &&
                  u_sub.arrivals_of(x, REQ_READ_NO_SNP, since, -1) == 0,
              $sformatf("%s: %0d WriteNoSnpFull, %0d WriteNoSnpPtl and %0d reads of %h at the subordinate",
                        what, u_sub.arrivals_of(x, REQ_WRITE_NO_SNP_FULL, since, -1),
                        u_sub.arrivals_of(x, REQ_WRITE_NO_SNP_PTL, since, -1),
                        u_sub.arrivals_of(x, REQ_READ_NO_SNP, since, -1), x));
    u_sub.record_arrivals(1'b0);
    maint_check_line(op, x, way, 1'b1, latest, memory_before, since, what);
    maint_irq_once(what);
    maint_read_after(op, x, reader, what);
  endtask

  task automatic test_maint_pool_full();
    maint_watch = 1'b1;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, IRQ_MAINT);
    set_alloc(int'(ALLOC_WRITE), 1'b1);
    victim_sets    = POOL_VICTIM_SETS;
    victim_open    = 2;
    victim_classes = 4;

    // Victim sets full of dirty lines, at full speed
    victim_serial  = 0;
    victim_traffic = 1'b1;
    fork
      victim_feed();
    join_none
    while (victim_serial < 17 * victim_sets) @(posedge clk);
    victim_traffic = 1'b0;
    wait_quiet(40000);

    maint_pool_round(MAINT_CLEAN, slc_line(40, 900), 2);
    maint_pool_round(MAINT_CLEAN_INVALIDATE, slc_line(41, 900), 3);

    // A sample of the victim lines is read back
    for (int i = 0; i < 64; i++) run(1, CMD_READ_SHARED, victim_line(i * victim_serial / 64));
    wait_quiet(20000);
    maint_watch = 1'b0;
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // maint_hold_other_line: a request to another line behind the held line
  // ---------------------------------------------------------------------------

  // A command that finds its way locked holds new requests to the line at
  // the head of rx_req, and requests behind them wait too. The hold ends
  // within 200 (C + 4) cycles of the write for C clusters on the line, so a
  // later SLC hit to another line must have its CompData within that plus
  // H = 160 of the write. The 160-cycle hit bound does not cover this wait,
  // so the hit's own latency is only printed.
  localparam int     HOLD_CLUSTERS      = BUSY_LINE_CLUSTERS;
  localparam longint HOLD_BOUND         = 200 * (HOLD_CLUSTERS + 4);
  localparam longint HOLD_HIT_BOUND     = HOLD_BOUND + 160;
  localparam int     HOLD_LINE_READER   = 10;
  localparam int     HOLD_OTHER_READER  = 12;
  localparam int     HOLD_FEED_CLUSTERS = 2;
  localparam longint HOLD_POOL_BOUND    = 200 * (HOLD_FEED_CLUSTERS + 4) + 320;

  // Request flit and first CompData of one watched request per cluster
  bit         hold_watch = 1'b0;
  line_addr_t hold_line    [NUM_CLUSTERS];
  longint     hold_req_at  [NUM_CLUSTERS];
  longint     hold_data_at [NUM_CLUSTERS];
  int         hold_retried [NUM_CLUSTERS];
  longint     hold_delivered_at [NUM_CLUSTERS];

  always @(posedge clk) begin
    if (rst_n && hold_watch) begin
      req_flit_t r;
      rsp_flit_t a;
      dat_flit_t d;
      r = req_flit_t'(rx_req_flit);
      a = rsp_flit_t'(tx_rsp_flit);
      d = dat_flit_t'(tx_dat_flit);
      if (rx_req_flitv && is_cluster(r.src_id) && hold_req_at[r.src_id] < 0 &&
          r.addr[PA_W-1:LINE_OFFSET_W] == hold_line[r.src_id])
        hold_req_at[r.src_id] = cycle;
      if (tx_rsp_flitv && a.opcode == RSP_RETRY_ACK && is_cluster(a.tgt_id) &&
          hold_req_at[a.tgt_id] >= 0)
        hold_retried[a.tgt_id]++;
      if (tx_dat_flitv && d.opcode == DAT_COMP_DATA && is_cluster(d.tgt_id) &&
          hold_req_at[d.tgt_id] >= 0 && hold_data_at[d.tgt_id] < 0)
        hold_data_at[d.tgt_id] = cycle;

      // data of any source as the cluster receives it
      for (int c = 0; c < num_clusters; c++) begin
        dat_flit_t delivered;
        delivered = dat_flit_t'(dat_out_flit[c]);
        if (dat_out_valid[c] && delivered.opcode == DAT_COMP_DATA && hold_req_at[c] >= 0 &&
            hold_delivered_at[c] < 0)
          hold_delivered_at[c] = cycle;
      end
    end
  end

  task automatic hold_watch_request(int c, line_addr_t x);
    hold_line[c]    = x;
    hold_req_at[c]  = -1;
    hold_data_at[c] = -1;
    hold_retried[c] = 0;
    hold_delivered_at[c] = -1;
  endtask

  task automatic test_maint_hold_other_line();
    line_addr_t  other;
    logic        dirty;
    int          way;
    int          set;
    logic [31:0] value;
    longint      go_at;
    longint      done_at;
    longint      start;
    maint_busy_x = slc_line(36, 720);
    other        = slc_line(37, 720);
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, IRQ_MAINT);
    make_slc_dirty(1, maint_busy_x);
    make_slc_clean(1, other);
    way = u_check.slc_way(maint_busy_x, dirty);
    if (way < 0) $fatal(1, "%s: line %h not in the SLC", test_name, maint_busy_x);
    set = u_check.slc_set_of(maint_busy_x);
    err_check(u_check.slc_way(other, dirty) >= 0 && u_check.slc_set_of(other) != set,
              "other line not in the SLC or in the maintained set");

    busy_line_traffic = 1'b1;
    fork
      busy_line_feed();
    join_none
    repeat (500) @(posedge clk);
    err_check(u_cluster.open_requests() > 0, "no request open to the line at GO");

    // The command, then a new request to the line, then the hit behind it.
    // The hit leaves its cluster 8 cycles later, more than the mesh's
    // spread, so it reaches rx_req after the request to the line.
    hold_watch_request(HOLD_LINE_READER, maint_busy_x);
    hold_watch_request(HOLD_OTHER_READER, other);
    hold_watch = 1'b1;
    go_at      = cycle;
    maint_start(MAINT_CLEAN_INVALIDATE, set, way);
    repeat (20) @(posedge clk);
    run(HOLD_LINE_READER, CMD_READ_SHARED, maint_busy_x);
    repeat (8) @(posedge clk);
    run(HOLD_OTHER_READER, CMD_READ_SHARED, other);

    done_at = -1;
    while (done_at < 0 && cycle - go_at < 3 * MAINT_BUSY_LINE_BOUND) begin
      u_apb.read(MAINT_REG_ADDR, value);
      if ((value & MAINT_BUSY) == 0) done_at = cycle;
    end
    busy_line_traffic = 1'b0;
    start = cycle;
    while (hold_data_at[HOLD_OTHER_READER] < 0 && cycle - start < 5000) @(posedge clk);
    wait_quiet(40000);
    hold_watch = 1'b0;

    if (done_at < 0)
      $display("%s: BUSY still set %0d cycles after GO (bound %0d)", test_name, cycle - go_at,
               MAINT_BUSY_LINE_BOUND);
    else
      $display("%s: BUSY cleared %0d cycles after GO (bound %0d)", test_name, done_at - go_at,
               MAINT_BUSY_LINE_BOUND);
    $display("%s: request to the line from %0d at GO + %0d, CompData at the cluster %0d cycles later",
             test_name, HOLD_LINE_READER, hold_req_at[HOLD_LINE_READER] - go_at,
             hold_delivered_at[HOLD_LINE_READER] - hold_req_at[HOLD_LINE_READER]);
    $display("%s: SLC hit to the other line from %0d at GO + %0d, CompData %0d cycles later (hit target 160, not applicable), GO + %0d (bound %0d)",
             test_name, HOLD_OTHER_READER, hold_req_at[HOLD_OTHER_READER] - go_at,
             hold_data_at[HOLD_OTHER_READER] - hold_req_at[HOLD_OTHER_READER],
             hold_data_at[HOLD_OTHER_READER] - go_at, HOLD_HIT_BOUND);

    err_check(done_at >= 0 && done_at - go_at <= MAINT_BUSY_LINE_BOUND,
              $sformatf("BUSY set for more than %0d cycles under traffic", MAINT_BUSY_LINE_BOUND));
    err_check((value & MAINT_ERROR) == 0, $sformatf("ERROR set, MAINT %h", value));
    err_check(hold_delivered_at[HOLD_LINE_READER] >= 0, "no CompData for the request to the line");
    err_check(hold_req_at[HOLD_LINE_READER] >= 0 && hold_req_at[HOLD_OTHER_READER] >= 0 &&
              hold_req_at[HOLD_OTHER_READER] > hold_req_at[HOLD_LINE_READER],
              $sformatf("hit at cycle %0d did not reach rx_req behind the request to the line (%0d)",
                        hold_req_at[HOLD_OTHER_READER], hold_req_at[HOLD_LINE_READER]));
    err_check(hold_retried[HOLD_OTHER_READER] == 0,
              $sformatf("hit to the other line retried %0d times", hold_retried[HOLD_OTHER_READER]));
    err_check(hold_data_at[HOLD_OTHER_READER] >= 0 &&
              hold_data_at[HOLD_OTHER_READER] - go_at <= HOLD_HIT_BOUND,
              $sformatf("hit to the other line has no CompData within %0d cycles of GO",
                        HOLD_HIT_BOUND));
    err_check(u_cluster.last_data_src[HOLD_OTHER_READER] == HOME,
              $sformatf("other line served by node %0d, not an SLC hit",
                        u_cluster.last_data_src[HOLD_OTHER_READER]));

    u_apb.read(IRQ_STATUS_ADDR, value);
    err_check((value & IRQ_MAINT) != 0, $sformatf("IRQ_STATUS %h without MAINT", value));
    read_back_all();
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // maint_hold_pool_full: a locked way and a full write-back pool at once
  // ---------------------------------------------------------------------------

  // Two clusters keep SLC-hit reads of a dirty line open, each CompAck a
  // little late, while the victim clusters keep every write-back entry taken.
  // The command must find the way locked and no entry free, and BUSY must
  // clear within 200 (2 + 4) + 320 cycles of the write.
  bit hold_feed_on = 1'b0;

  task automatic hold_feed(line_addr_t x);
    while (hold_feed_on) begin
      for (int c = 2; c < 2 + HOLD_FEED_CLUSTERS; c++)
      if (u_cluster.cmd_q[c].size() == 0 && !u_cluster.line_busy(c, x)) begin
        run(c, CMD_READ_SHARED, x);
        run(c, CMD_EVICT, x);
      end
      @(posedge clk);
    end
  endtask

  task automatic test_maint_hold_pool_full();
    line_addr_t  x;
    logic        dirty;
    int          way;
    int          set;
    line_t       latest;
    line_t       memory_before;
    logic [31:0] value;
    longint      since;
    longint      start;
    longint      go_at;
    longint      done_at;
    int          waiting_at_go;
    int          open_at_go;
    int          writes;
    string       what;
    what        = "clean-and-invalidate of a locked way with the pool full";
    x           = slc_line(42, 900);
    maint_watch = 1'b1;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, IRQ_MAINT);
    set_alloc(int'(ALLOC_WRITE), 1'b1);
    victim_sets    = POOL_VICTIM_SETS;
    victim_open    = 2;
    victim_classes = 4;

    // Victim sets full of dirty lines
    victim_serial  = 0;
    victim_traffic = 1'b1;
    fork
      victim_feed();
    join_none
    while (victim_serial < 17 * victim_sets) @(posedge clk);
    victim_traffic = 1'b0;
    wait_quiet(40000);

    make_slc_dirty(1, x);
    way = u_check.slc_way(x, dirty);
    if (way < 0 || !dirty) $fatal(1, "%s: %s: line %h not dirty in the SLC", test_name, what, x);
    set           = u_check.slc_set_of(x);
    latest        = current_data(x);
    memory_before = u_sub.peek(x);

    // Reads of the line, then the pool filled behind them
    for (int c = 2; c < 2 + HOLD_FEED_CLUSTERS; c++) u_cluster.set_comp_ack_delay(c, 40);
    hold_feed_on = 1'b1;
    fork
      hold_feed(x);
    join_none
    for (int sub = 0; sub < int'(NUM_SUBS); sub++) u_sub.set_delay(sub, POOL_HOLD);
    since          = cycle;
    victim_traffic = 1'b1;
    fork
      victim_feed();
    join_none
    start = cycle;
    while (u_sub.wb_entries_waiting() < int'(WB_ENTRIES) ||
           !(u_cluster.line_busy(2, x) || u_cluster.line_busy(3, x))) begin
      @(posedge clk);
      if (cycle - start > 2000)
        $fatal(1, "%s: %s: %0d write-backs waiting after %0d cycles, pool of %0d never full",
               test_name, what, u_sub.wb_entries_waiting(), cycle - start, WB_ENTRIES);
    end
    waiting_at_go = u_sub.wb_entries_waiting();
    open_at_go    = int'(u_cluster.line_busy(2, x)) + int'(u_cluster.line_busy(3, x));

    go_at = cycle;
    maint_start(MAINT_CLEAN_INVALIDATE, set, way);
    done_at = -1;
    while (done_at < 0 && cycle - go_at <= 3 * HOLD_POOL_BOUND) begin
      u_apb.read(MAINT_REG_ADDR, value);
      if ((value & MAINT_BUSY) == 0) done_at = cycle;
    end
    hold_feed_on   = 1'b0;
    victim_traffic = 1'b0;
    for (int sub = 0; sub < int'(NUM_SUBS); sub++) u_sub.set_delay(sub, 0);
    for (int c = 2; c < 2 + HOLD_FEED_CLUSTERS; c++) u_cluster.set_comp_ack_delay(c, 0);
    wait_quiet(40000);

    $display("%s: %s: %0d write-backs waiting and %0d reads of the line open at GO", test_name,
             what, waiting_at_go, open_at_go);
    if (done_at < 0)
      $display("%s: %s: BUSY still set %0d cycles after GO (bound %0d)", test_name, what,
               cycle - go_at, HOLD_POOL_BOUND);
    else
      $display("%s: %s: BUSY cleared %0d cycles after GO (bound %0d)", test_name, what,
               done_at - go_at, HOLD_POOL_BOUND);
    err_check(waiting_at_go == int'(WB_ENTRIES) && open_at_go > 0,
              $sformatf("%s: %0d write-backs waiting and %0d reads open at GO", what,
                        waiting_at_go, open_at_go));
    err_check(done_at >= 0 && done_at - go_at <= HOLD_POOL_BOUND,
              $sformatf("%s: BUSY set for more than %0d cycles", what, HOLD_POOL_BOUND));
    err_check((value & MAINT_ERROR) == 0, $sformatf("%s: ERROR set, MAINT %h", what, value));
    err_check((value & MAINT_FIELDS) == maint_word(MAINT_CLEAN_INVALIDATE, set, way),
              $sformatf("%s: MAINT reads %h after the command", what, value));

    // The held reads of the line go to memory after the command, so only
    // the writes are counted here.
    writes = 0;
    if (maint_down.exists(x))
      foreach (maint_down[x][i])
      if (maint_down[x][i].cycle >= since &&
          maint_down[x][i].opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL}) begin
        writes++;
        err_check(maint_down[x][i].opcode == REQ_WRITE_NO_SNP_FULL && maint_down[x][i].qos == 4'hF &&
                  maint_down[x][i].return_nid == HOME &&
                  maint_down[x][i].return_txn_id >= WB_TXN_BASE &&
                  maint_down[x][i].return_txn_id < WB_TXN_BASE + txn_id_t'(WB_ENTRIES),
                  $sformatf("%s: write of %h as opcode %0h, QoS %h, ReturnNID %0d, ReturnTxnID %h",
                            what, x, maint_down[x][i].opcode, maint_down[x][i].qos,
                            maint_down[x][i].return_nid, maint_down[x][i].return_txn_id));
      end
    err_check(writes == 1, $sformatf("%s: %0d writes of %h sent down, expected 1", what, writes, x));
    err_check(u_check.slc_way(x, dirty) < 0, $sformatf("%s: line still valid in the SLC", what));
    err_check(u_sub.peek(x) == latest && latest != memory_before,
              $sformatf("%s: memory does not hold the latest version", what));
    maint_irq_once(what);
    for (int i = 0; i < 64; i++) run(1, CMD_READ_SHARED, victim_line(i * victim_serial / 64));
    wait_quiet(20000);
    maint_watch = 1'b0;
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // reset_maint_err: reset with a command under way and errors held
  // ---------------------------------------------------------------------------

  // A command waits behind a read whose CompAck is held, and the error log
  // holds a record with OVERFLOW, when reset is asserted under random
  // traffic. In the first cycle after reset the APB reads the reset values
  // and a request is queued. The dropped command never finishes, and a new
  // command and a new error work once the sweep is over.
  task automatic test_reset_maint_err();
    line_addr_t  pool [$];
    line_addr_t  x;
    line_addr_t  y;
    req_flit_t   r;
    logic [31:0] value;
    logic        dirty;
    int          way;
    int          set;
    longint      start;
    x = slc_line(38, 800);
    y = BASE + 42'h9100;
    for (int i = 0; i < pool_size; i++) pool.push_back(BASE + 42'h9000 + line_addr_t'(i));
    maint_watch = 1'b1;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, 32'hF);

    // Command held behind a read of its line
    make_slc_clean(1, x);
    way = u_check.slc_way(x, dirty);
    if (way < 0) $fatal(1, "%s: line %h not in the SLC", test_name, x);
    set = u_check.slc_set_of(x);
    u_cluster.hold_comp_ack(4, x, 4000);
    run(4, CMD_READ_SHARED, x);
    start = cycle;
    while (u_cluster.peek_state(4, x) == CS_I) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "%s: no CompData for the held read", test_name);
    end
    maint_start(MAINT_CLEAN_INVALIDATE, set, way);

    // Errors logged under random traffic
    u_cluster.set_pool(pool);
    u_cluster.start_random(2000, 20, 0, 40, 20, 10);
    r = err_req(REQ_READ_SHARED, BASE + 42'h9200);
    r.tgt_id = HOME;
    r.src_id = node_id_t'(DEVICE_NODE);
    for (int i = 0; i < 3; i++) begin
      r.txn_id = txn_id_t'(8'h60 + i);
      dev_req_q.push_back(r);
      repeat (80 + $urandom_range(80, 0)) @(posedge clk);
    end

    // Requests wait behind the random traffic on rx_req, so the log is
    // polled until the third one has set OVERFLOW.
    start = cycle;
    do begin
      u_apb.read(ERR_STATUS_ADDR, value);
    end while (value[1:0] != 2'b11 && cycle - start < 2000);
    err_check(value[1:0] == 2'b11, $sformatf("before reset: ERR_STATUS %h", value));
    u_apb.read(MAINT_REG_ADDR, value);
    err_check((value & MAINT_BUSY) != 0, $sformatf("before reset: MAINT %h without BUSY", value));
    err_check(irq == 1'b1, "before reset: no interrupt");

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    foreach (line_order[addr]) rebase(addr, u_sub.peek(addr), cycle);
    reset_states();
    maint_down.delete();
    rst_n <= 1'b1;
    fork
      begin
        @(posedge clk);
        u_apb.read(MAINT_REG_ADDR, value);
        err_check(value == 32'h0, $sformatf("first cycle after reset: MAINT %h", value));
        u_apb.read(ERR_STATUS_ADDR, value);
        err_check(value == 32'h0, $sformatf("after reset: ERR_STATUS %h", value));
        u_apb.read(IRQ_STATUS_ADDR, value);
        err_check(value == 32'h0, $sformatf("after reset: IRQ_STATUS %h", value));
        u_apb.read(IRQ_ENABLE_ADDR, value);
        err_check(value == 32'h0, $sformatf("after reset: IRQ_ENABLE %h", value));
        err_check(irq == 1'b0, "interrupt after reset");
      end
      begin
        @(posedge clk);
        run(0, CMD_READ_SHARED, y);
        wait_first_credit();
      end
    join
    err_expect_counts(0, 0, "after reset");

    // The dropped command never reports, and nothing is written for it
    err_write(IRQ_ENABLE_ADDR, 32'hF);
    wait_quiet(20000);
    repeat (500) @(posedge clk);
    u_apb.read(IRQ_STATUS_ADDR, value);
    err_check(value == 32'h0, $sformatf("after reset and traffic: IRQ_STATUS %h", value));
    err_check(irq == 1'b0, "interrupt after reset and traffic");
    err_check(maint_writes(x, 0, "dropped command") == 0, "write of the dropped command's line");

    // A new command and a new error
    maint_start(MAINT_CLEAN, set, way);
    maint_wait_done(MAINT_CLEAN, set, way, "command after reset");
    r.txn_id = 8'h6F;
    r.addr   = {BASE + 42'h9201, 6'b0};
    dev_req_q.push_back(r);
    wait_quiet(20000);
    err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, BASE + 42'h9201, 1'b0, "after reset",
               int'(DEVICE_NODE));
    maint_watch = 1'b0;
    read_back_all();
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  initial begin select_test("maint_clean");            test_maint_op(MAINT_CLEAN);            end
  initial begin select_test("maint_invalidate");       test_maint_op(MAINT_INVALIDATE);       end
  initial begin select_test("maint_clean_invalidate"); test_maint_op(MAINT_CLEAN_INVALIDATE); end
  initial begin select_test("maint_sweep");            test_maint_sweep(1'b0);                end
  initial begin select_test("maint_first_cycle");      test_maint_sweep(1'b1);                end
  initial begin select_test("maint_busy_line");        test_maint_busy_line();                end
  initial begin select_test("reset_maint_err");        test_reset_maint_err();                end
  initial begin select_test("maint_busy_line_victims"); test_maint_busy_line(1'b1); end
  initial begin select_test("maint_busy_wb");          test_maint_busy_wb();                  end
  initial begin select_test("maint_pool_full");        test_maint_pool_full();                end
  initial begin select_test("maint_hold_other_line");  test_maint_hold_other_line();          end
  initial begin select_test("maint_hold_pool_full");   test_maint_hold_pool_full();           end
