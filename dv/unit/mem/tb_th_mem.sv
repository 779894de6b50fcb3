// =============================================================================
// tb_th_mem.sv : th_mem against the subordinate sequences
// =============================================================================

module tb_th_mem #(
    parameter int unsigned NUM_TRACKERS = 32,
    parameter int unsigned WB_ENTRIES   = 16
);

  import th_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ENTRIES = MEM_OUTSTANDING;
  localparam node_id_t HOME = NODE_HOME_BASE + 7'd3;
  localparam int unsigned WORD_CODE_W = 73;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n = 1'b0;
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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_mem: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  cfg_t                               cfg;
  logic                               cmd_valid = 1'b0;
  mem_cmd_t                           cmd = '0;
  logic                               cmd_ready;
  logic                               wb_avail;
  wb_idx_t                            wb_idx;
  logic                               wb_take = 1'b0;
  line_addr_t                         wb_addr = '0;
  logic                               wb_maint = 1'b0;
  logic                               wb_maint_done;
  logic                               wb_fill_valid = 1'b0;
  wb_idx_t                            wb_fill = '0;
  line_data_t                         wb_fill_data = '0;
  line_poison_t                       wb_fill_poison = '0;
  logic                               wb_release_valid;
  wb_idx_t                            wb_release;
  logic                               tx_req_flitv;
  req_flit_t                          tx_req_flit;
  logic                               tx_req_lcrdv = 1'b0;
  logic                               rsp_valid = 1'b0;
  rsp_flit_t                          rsp = '0;
  logic                               dat_valid = 1'b0;
  dat_flit_t                          dat = '0;
  logic                               dbuf_wr_valid;
  dbuf_wr_t                           dbuf_wr;
  logic                               dat_req_valid;
  dat_hdr_t                           dat_hdr;
  logic                               dat_ready = 1'b0;
  logic                               wb_rd_valid = 1'b0;
  wb_idx_t                            wb_rd = '0;
  line_data_t                         wb_rd_data;
  line_poison_t                       wb_rd_poison;
  logic         [MEM_EVT_PORTS-1:0]   evt_valid;
  mem_evt_t     [MEM_EVT_PORTS-1:0]   evt;
  logic                               req_left_valid;
  trk_idx_t                           req_left_trk;
  err_evt_t                           err;
  err_evt_t                           err_rsp;
  err_evt_t                           err_dat;
  logic                               cnt_read;
  logic                               cnt_write;

  th_mem #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_home_nid        (HOME),
      .i_cfg             (cfg),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .o_cmd_ready       (cmd_ready),
      .o_wb_avail        (wb_avail),
      .o_wb_idx          (wb_idx),
      .i_wb_take         (wb_take),
      .i_wb_addr         (wb_addr),
      .i_wb_maint        (wb_maint),
      .o_wb_maint_done   (wb_maint_done),
      .i_wb_fill_valid   (wb_fill_valid),
      .i_wb_fill         (wb_fill),
      .i_wb_fill_data    (wb_fill_data),
      .i_wb_fill_poison  (wb_fill_poison),
      .o_wb_release_valid(wb_release_valid),
      .o_wb_release      (wb_release),
      .o_tx_req_flitv    (tx_req_flitv),
      .o_tx_req_flit     (tx_req_flit),
      .i_tx_req_lcrdv    (tx_req_lcrdv),
      .i_rsp_valid       (rsp_valid),
      .i_rsp             (rsp),
      .i_dat_valid       (dat_valid),
      .i_dat             (dat),
      .o_dbuf_wr_valid   (dbuf_wr_valid),
      .o_dbuf_wr         (dbuf_wr),
      .o_dat_valid       (dat_req_valid),
      .o_dat_hdr         (dat_hdr),
      .i_dat_ready       (dat_ready),
      .i_dat_sent_valid  (1'b0),
      .i_dat_sent_hdr    ('0),
      .i_wb_rd_valid     (wb_rd_valid),
      .i_wb_rd           (wb_rd),
      .o_wb_rd_data      (wb_rd_data),
      .o_wb_rd_poison    (wb_rd_poison),
      .o_evt_valid       (evt_valid),
      .o_evt             (evt),
      .o_req_left_valid  (req_left_valid),
      .o_req_left_trk    (req_left_trk),
      .o_err             (err),
      .o_err_rsp         (err_rsp),
      .o_err_dat         (err_dat),
      .o_cnt_read        (cnt_read),
      .o_cnt_write       (cnt_write)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  typedef enum int {
    SRC_CMD,
    SRC_WB
  } source_e;

  // One downstream transaction, named by its TxnID
  typedef struct {
    source_e     source;
    mem_cmd_t    cmd;
    req_opcode_e opcode;
    int          wb;
    line_addr_t  addr;
    node_id_t    tgt;
    txn_id_t     sub_dbid;
    logic        need_dbid;
    logic        got_dbid;
    logic        data_sent;
    logic        comp_sent;
    int          rsp_left;
    logic        ack_left;
    logic        data_err;
    logic        data_seen;
    logic        rcpt_err;
    logic        maint;
    longint      issued_at;
  } txn_t;

  // A timed flit from the subordinate (or the requester's CompAck)
  typedef struct {
    longint    due;
    logic      is_dat;
    rsp_flit_t rsp;
    dat_flit_t dat;
  } timed_t;

  typedef struct {
    line_addr_t   addr;
    logic         maint;
    logic         filled;
    logic         issued;
    line_data_t   data;
    line_poison_t poison;
  } wb_model_t;

  txn_t       txns       [int];
  int         dbid_owner [int];
  timed_t     timed      [$];
  mem_cmd_t   cmd_queue  [$];
  err_evt_t   err_expect [$];
  wb_model_t  wb_model   [int];
  int         fill_queue [$];

  logic       hold_rsp = 1'b0;
  int         err_pct = 0;
  int         cancel_pct = 0;
  int         credit_stall_pct = 0;
  int         ready_pct = 100;
  int         flits_seen = 0;
  int         checks = 0;
  int         errors_seen = 0;
  int         persist_split = 0;
  int         persist_joined = 0;
  int         persist_cmos = 0;
  int         wb_drains = 0;
  int         pool_checks = 0;
  int         cmds_taken = 0;
  int         cnt_reads = 0;
  int         cnt_writes = 0;
  int         exp_reads = 0;
  int         exp_writes = 0;
  int         credits_out = 0;
  int         next_dbid = 0;
  mem_cmd_t   taken_cmds [$];
  logic       rd_pending = 1'b0;
  int         rd_pending_wb;

  // The set/way write-back is reported one cycle after its entry ends: a
  // cycle after its data is sent, or two after its last response is driven.
  logic       maint_open = 1'b0;
  int         maint_txn = -1;
  int         maint_done_due = -1;
  int         maint_dones = 0;
  longint     credit_due [$];

  function automatic void fail(string msg);
    $fatal(1, "tb_th_mem: cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Expected values from the specification
  // ---------------------------------------------------------------------------

  // Register map, memory targets: inclusive persistent windows, region 0 first
  function automatic node_id_t expected_target(line_addr_t addr);
    line_addr_t shifted;
    shifted = addr >> (2 * cfg.ddr_interleave);
    if (addr >= cfg.pmem_base[0] && addr <= cfg.pmem_limit[0]) return NODE_PMEM_BASE;
    if (addr >= cfg.pmem_base[1] && addr <= cfg.pmem_limit[1]) return NODE_PMEM_BASE + 7'd1;
    return NODE_DDR_BASE + node_id_t'(shifted[2:0]);
  endfunction

  // Only ReadNoSnp, ReadNoSnpSep, WriteNoSnpFull, WriteNoSnpPtl and
  // CleanSharedPersistSep go downstream.
  function automatic req_opcode_e expected_opcode(req_opcode_e opcode);
    case (opcode)
      REQ_CLEAN_SHARED_PERSIST, REQ_CLEAN_SHARED_PERSIST_SEP: return REQ_CLEAN_SHARED_PERSIST_SEP;
      default: return opcode;
    endcase
  endfunction

  function automatic logic is_write_op(req_opcode_e opcode);
    return opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
  endfunction

  function automatic mem_evt_kind_e expected_kind(rsp_opcode_e opcode);
    case (opcode)
      RSP_READ_RECEIPT: return MEM_EVT_RECEIPT;
      RSP_COMP_CMO:     return MEM_EVT_COMP_CMO;
      RSP_PERSIST:      return MEM_EVT_PERSIST;
      RSP_COMP_PERSIST: return MEM_EVT_COMP_PERSIST;
      RSP_COMP_ACK:     return MEM_EVT_COMP_ACK;
      default:          return MEM_EVT_COMP;
    endcase
  endfunction

  function automatic line_data_t pattern(line_addr_t addr, int salt);
    line_data_t value;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      value[w*WORD_BITS+:WORD_BITS] = {addr[31:0] ^ 32'(salt), 32'(w) ^ 32'hA5A5_0000};
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Subordinate and requester models
  // ---------------------------------------------------------------------------

  function automatic resp_err_e pick_err();
    if ($urandom_range(99) < err_pct) return ($urandom_range(1) == 1) ? RESP_ERR_DERR
                                                                      : RESP_ERR_NDERR;
    return RESP_ERR_OK;
  endfunction

  function automatic void push_rsp(longint due, node_id_t src, txn_id_t txn, rsp_opcode_e opcode,
                                   txn_id_t dbid, resp_err_e resp_err, resp_state_e resp);
    timed_t item;
    item            = '{default: '0};
    item.due        = due;
    item.is_dat     = 1'b0;
    item.rsp        = '0;
    item.rsp.tgt_id = HOME;
    item.rsp.src_id = src;
    item.rsp.txn_id = txn;
    item.rsp.opcode = opcode;
    item.rsp.dbid   = dbid;
    item.rsp.resp_err = resp_err;
    item.rsp.resp   = resp;
    timed.push_back(item);
  endfunction

  function automatic txn_id_t take_dbid(int txn);
    for (int tries = 0; tries < 256; tries++) begin
      next_dbid = (next_dbid + 1) % 256;
      if (!dbid_owner.exists(next_dbid)) begin
        dbid_owner[next_dbid] = txn;
        return txn_id_t'(next_dbid);
      end
    end
    fail("no free subordinate DBID");
    return '0;
  endfunction

  // The subordinate's side of each downstream request, from the table of
  // subordinate sequences.
  function automatic void answer(int txn);
    txn_t   t;
    longint at;
    t  = txns[txn];
    at = cycle + longint'($urandom_range(20, 2));
    case (t.opcode)
      REQ_READ_NO_SNP: begin
        if (t.cmd.dmt) begin
          // CompData goes to R, which acknowledges to the downstream TxnID
          if (t.cmd.exp_comp_ack)
            push_rsp(at + longint'($urandom_range(6, 0)), t.cmd.return_nid, txn_id_t'(txn),
                     RSP_COMP_ACK, '0, RESP_ERR_OK, RESP_I);
        end else begin
          timed_t item;
          item = '{default: '0};
          item.due = at;
          item.is_dat = 1'b1;
          item.dat = '0;
          item.dat.tgt_id = HOME;
          item.dat.src_id = t.tgt;
          item.dat.txn_id = txn_id_t'(txn);
          item.dat.home_nid = HOME;
          item.dat.opcode = DAT_COMP_DATA;
          item.dat.resp_err = pick_err();
          item.dat.resp = RESP_UC;
          item.dat.be = '1;
          item.dat.poison = ($urandom_range(9) == 0) ? 8'h10 : 8'h00;
          item.dat.data = pattern(t.addr, txn);
          timed.push_back(item);
        end
        // the mesh can deliver the receipt ahead of the data or with it
        push_rsp(at + longint'($urandom_range(7, 0)) - 3, t.tgt, txn_id_t'(txn), RSP_READ_RECEIPT,
                 '0, pick_err(), RESP_I);
      end
      REQ_READ_NO_SNP_SEP: begin
        push_rsp(at + longint'($urandom_range(4, 1)), t.tgt, txn_id_t'(txn), RSP_READ_RECEIPT, '0,
                 pick_err(), RESP_I);
      end
      REQ_CLEAN_SHARED_PERSIST_SEP: begin
        if ($urandom_range(2) == 0) begin
          persist_joined++;
          push_rsp(at, t.tgt, txn_id_t'(txn), RSP_COMP_PERSIST, '0, pick_err(), RESP_I);
        end else begin
          longint other;
          persist_split++;
          other = at + longint'($urandom_range(6, 0)) - 3;
          push_rsp(at, t.tgt, txn_id_t'(txn), RSP_COMP_CMO, '0, pick_err(), RESP_I);
          push_rsp(other, t.tgt, txn_id_t'(txn), RSP_PERSIST, '0, pick_err(), RESP_I);
        end
      end
      default: begin
        if (t.cmd.dwt) begin
          // DBIDResp and data pass between S and R, then S reports to H
          logic cancel;
          cancel = $urandom_range(99) < cancel_pct;
          push_rsp(at + 10, t.tgt, txn_id_t'(txn), RSP_COMP, '0, cancel ? RESP_ERR_OK : pick_err(),
                   cancel ? RESP_SC : RESP_I);
        end else begin
          txn_id_t dbid;
          int      order;
          dbid  = take_dbid(txn);
          order = $urandom_range(2);
          txns[txn].sub_dbid = dbid;
          if (order == 0) begin
            push_rsp(at, t.tgt, txn_id_t'(txn), RSP_COMP_DBID_RESP, dbid, pick_err(), RESP_I);
          end else if (order == 1) begin
            push_rsp(at, t.tgt, txn_id_t'(txn), RSP_DBID_RESP, dbid, pick_err(), RESP_I);
            push_rsp(at + longint'($urandom_range(8, 1)), t.tgt, txn_id_t'(txn), RSP_COMP, '0,
                     pick_err(), RESP_I);
          end else begin
            push_rsp(at, t.tgt, txn_id_t'(txn), RSP_COMP, '0, pick_err(), RESP_I);
            push_rsp(at + longint'($urandom_range(8, 1)), t.tgt, txn_id_t'(txn), RSP_DBID_RESP,
                     dbid, pick_err(), RESP_I);
          end
        end
      end
    endcase
  endfunction

  function automatic int count_rsp(int txn);
    int n;
    n = 0;
    foreach (timed[i]) begin
      if (timed[i].is_dat ? (timed[i].dat.txn_id == txn_id_t'(txn))
                          : (timed[i].rsp.txn_id == txn_id_t'(txn)))
        n++;
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Downstream request check
  // ---------------------------------------------------------------------------

  function automatic logic finished(txn_t t);
    return (t.rsp_left == 0) && !(t.need_dbid && !t.data_sent) && !t.ack_left;
  endfunction

  function automatic void retire(int txn);
    if (txns.exists(txn) && finished(txns[txn]) && count_rsp(txn) == 0) begin
      if (txns[txn].need_dbid) dbid_owner.delete(int'(txns[txn].sub_dbid));
      txns.delete(txn);
    end
  endfunction

  function automatic void take_flit(req_flit_t f);
    txn_t t;
    int   txn;
    flits_seen++;
    t = '{source: SRC_CMD, opcode: REQ_READ_NO_SNP, default: '0};
    txn = int'(f.txn_id);
    if (f.txn_id < MEM_TXN_BASE || f.txn_id >= MEM_TXN_BASE + TXN_W'(ENTRIES))
      fail($sformatf("TxnID %0h outside the downstream space", f.txn_id));
    if (txns.exists(txn)) fail($sformatf("TxnID %0h reused before its last response", f.txn_id));
    if (f.src_id != HOME) fail("request SrcID is not the slice");
    if (f.size != SIZE_64 || f.addr[LINE_OFFSET_W-1:0] != '0) fail("request is not a whole line");
    t.addr = f.addr[PA_W-1:LINE_OFFSET_W];
    t.tgt  = expected_target(t.addr);
    t.wb   = -1;
    t.issued_at = cycle;
    if (f.tgt_id != t.tgt) fail($sformatf("line %h sent to node %0d, expected %0d", t.addr,
                                          f.tgt_id, t.tgt));

    // Requests leave in the order they were taken, with write-backs between
    // them. A write-back line is never also a command line here.
    if (taken_cmds.size() > 0 && taken_cmds[0].addr == t.addr) begin
      t.source = SRC_CMD;
      t.cmd    = taken_cmds.pop_front();
      t.opcode = expected_opcode(t.cmd.opcode);
      if (t.cmd.addr != t.addr) fail("command sent with another address");
      if (f.exp_comp_ack != (t.opcode == REQ_READ_NO_SNP && t.cmd.dmt && t.cmd.exp_comp_ack))
        fail($sformatf("downstream %s for %h has ExpCompAck %0b", t.opcode.name(), t.addr,
                       f.exp_comp_ack));
    end else begin
      int found;
      found = -1;
      foreach (wb_model[i]) begin
        if (found < 0 && wb_model[i].filled && !wb_model[i].issued && wb_model[i].addr == t.addr)
          found = i;
      end
      if (found < 0) fail($sformatf("request for %h from no command or write-back entry", t.addr));
      wb_model[found].issued = 1'b1;
      t.source     = SRC_WB;
      t.wb         = found;
      t.maint      = wb_model[found].maint;
      t.cmd        = '0;
      t.cmd.qos    = 4'hF;
      t.opcode     = REQ_WRITE_NO_SNP_FULL;
      if (f.exp_comp_ack) fail("write-back with ExpCompAck");
    end

    // The tracker learns that its request has left in the cycle it is on tx_req.
    if (req_left_valid !== (t.source == SRC_CMD))
      fail($sformatf("sent report %b for a request flit from %s", req_left_valid,
                     t.source.name()));
    if (t.source == SRC_CMD && req_left_trk != t.cmd.trk)
      fail($sformatf("sent report names tracker %0d, flit is of tracker %0d", req_left_trk,
                     t.cmd.trk));

    if (f.opcode != t.opcode) fail($sformatf("opcode %0h, expected %0h", f.opcode, t.opcode));
    if (f.qos != t.cmd.qos) fail("QoS not copied to the downstream request");
    if (f.do_dwt != t.cmd.dwt) fail("DoDWT differs from the command");
    if (t.cmd.dmt || t.cmd.dwt || t.opcode == REQ_READ_NO_SNP_SEP) begin
      if (f.return_nid != t.cmd.return_nid || f.return_txn_id != t.cmd.return_txn_id)
        fail("ReturnNID and ReturnTxnID do not name the requester");
    end else begin
      if (f.return_nid != HOME) fail("ReturnNID does not name the slice");
      if (t.source == SRC_WB && f.return_txn_id != WB_TXN_BASE + TXN_W'(t.wb))
        fail($sformatf("write-back of entry %0d with ReturnTxnID %0h", t.wb, f.return_txn_id));
      if (t.source == SRC_CMD && f.return_txn_id != TXN_W'(t.cmd.trk))
        fail($sformatf("command of tracker %0d with ReturnTxnID %0h", t.cmd.trk,
                       f.return_txn_id));
    end
    if (t.opcode == REQ_READ_NO_SNP || t.opcode == REQ_READ_NO_SNP_SEP) exp_reads++;
    if (t.opcode == REQ_CLEAN_SHARED_PERSIST_SEP) persist_cmos++;
    if (is_write_op(t.opcode)) exp_writes++;

    t.need_dbid = is_write_op(t.opcode) && !t.cmd.dwt;
    t.ack_left  = t.opcode == REQ_READ_NO_SNP && t.cmd.dmt && t.cmd.exp_comp_ack;
    t.data_err  = 1'b0;
    txns[txn]   = t;
    if (t.maint) maint_txn = txn;
    answer(txn);
    txns[txn].rsp_left = count_rsp(txn);
    if (txns[txn].ack_left) txns[txn].rsp_left--;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop: observe registered outputs, drive inputs, check responses
  // ---------------------------------------------------------------------------

  logic   rsp_is_ack;
  int     rsp_txn;
  int     dat_txn;
  logic   offer_fire;
  int     offer_txn;
  logic   fill_now;

  // th_mem registers responses and read data before acting on them, so
  // their events and line buffer writes are checked one cycle later.
  logic     rsp_evt_due = 1'b0;
  mem_evt_t rsp_evt_exp;
  logic     dat_evt_due = 1'b0;
  mem_evt_t dat_evt_exp;
  dbuf_wr_t dat_wr_exp;

  task automatic drive_cycle();
    // registered outputs of the last edge
    if (rst_n && req_left_valid && !tx_req_flitv) fail("sent report with no flit on tx_req");
    if (rst_n && tx_req_flitv) begin
      take_flit(tx_req_flit);
      credit_due.push_back(cycle + longint'($urandom_range(6, 1)));
      credits_out--;
    end

    // a poisoned word's data is not defined
    if (rd_pending) begin
      if (wb_rd_poison !== wb_model[rd_pending_wb].poison)
        fail($sformatf("write-back entry %0d returned other poison", rd_pending_wb));
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        if (!wb_rd_poison[w] && wb_rd_data[w*WORD_BITS+:WORD_BITS]
            !== wb_model[rd_pending_wb].data[w*WORD_BITS+:WORD_BITS])
          fail($sformatf("write-back entry %0d returned other data", rd_pending_wb));
      end
      pool_checks++;
      wb_model.delete(rd_pending_wb);
      rd_pending = 1'b0;
    end


    // link credits
    tx_req_lcrdv = 1'b0;
    if (credit_due.size() > 0 && credit_due[0] <= cycle
        && $urandom_range(99) >= credit_stall_pct) begin
      void'(credit_due.pop_front());
      tx_req_lcrdv = 1'b1;
      credits_out++;
    end

    // one response and one data flit per cycle
    rsp_valid = 1'b0;
    dat_valid = 1'b0;
    rsp = '0;
    dat = '0;
    if (!hold_rsp) begin
      int pick_rsp;
      int pick_dat;
      pick_rsp = -1;
      pick_dat = -1;
      foreach (timed[i]) begin
        if (timed[i].due <= cycle) begin
          if (!timed[i].is_dat && pick_rsp < 0) pick_rsp = i;
          if (timed[i].is_dat && pick_dat < 0) pick_dat = i;
        end
      end
      // a subordinate never answers a write's DBID before it has one
      if (pick_rsp >= 0) begin
        rsp_valid = 1'b1;
        rsp = timed[pick_rsp].rsp;
      end
      if (pick_dat >= 0) begin
        dat_valid = 1'b1;
        dat = timed[pick_dat].dat;
      end
      if (pick_rsp >= 0 && pick_dat >= 0) begin
        if (pick_rsp > pick_dat) begin
          timed.delete(pick_rsp);
          timed.delete(pick_dat);
        end else begin
          timed.delete(pick_dat);
          timed.delete(pick_rsp);
        end
      end else if (pick_rsp >= 0) begin
        timed.delete(pick_rsp);
      end else if (pick_dat >= 0) begin
        timed.delete(pick_dat);
      end
    end

    // tx_dat side: take the offer, reading a write-back entry at once
    dat_ready   = rst_n && ($urandom_range(99) < ready_pct);
    wb_rd_valid = dat_ready && dat_req_valid && dat_hdr.from_wb;
    wb_rd       = dat_hdr.wb;

    // write-back fills, one at a time, with or without a pool read
    wb_fill_valid = 1'b0;
    fill_now = fill_queue.size() > 0 && $urandom_range(3) == 0;
    if (fill_now) begin
      int e;
      e = fill_queue.pop_front();
      wb_fill_valid  = 1'b1;
      wb_fill        = wb_idx_t'(e);
      wb_fill_data   = wb_model[e].data;
      wb_fill_poison = wb_model[e].poison;
      wb_model[e].filled = 1'b1;
    end

    // commands
    cmd_valid = cmd_queue.size() > 0;
    if (cmd_valid) cmd = cmd_queue[0];
  endtask

  function automatic void check_err(err_evt_t lane, string what);
    int hit;
    if (!lane.valid) return;
    hit = -1;
    foreach (err_expect[i]) begin
      if (hit < 0 && err_expect[i].code == lane.code && err_expect[i].addr == lane.addr
          && err_expect[i].src_id == lane.src_id)
        hit = i;
    end
    if (hit < 0)
      fail($sformatf("unexpected %s error code %0h addr %h node %0d", what, lane.code, lane.addr,
                     lane.src_id));
    else err_expect.delete(hit);
    errors_seen++;
  endfunction

  task automatic check_cycle();
    dbuf_wr_t         dat_wr_new;
    mem_evt_t         exp_evt;
    logic             exp_valid;
    txn_t             t;

    // response event
    exp_valid = 1'b0;
    exp_evt   = '0;
    if (rsp_valid) begin
      rsp_txn = int'(rsp.txn_id);
      if (!txns.exists(rsp_txn)) fail($sformatf("response for finished TxnID %0h", rsp.txn_id));
      t = txns[rsp_txn];
      // the tracker hears only what it waits for: never DBIDResp, nor a slice
      // write's Comp, nor the receipt of a read whose data came to the slice
      exp_valid = t.source != SRC_WB && rsp.opcode != RSP_DBID_RESP
                  && !(t.need_dbid && rsp.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP})
                  && !(t.opcode == REQ_READ_NO_SNP && !t.cmd.dmt && rsp.opcode == RSP_READ_RECEIPT);
      exp_evt.trk = t.cmd.trk;
      exp_evt.kind = expected_kind(rsp.opcode);
      exp_evt.resp_err = rsp.resp_err;
      if (rsp.opcode == RSP_COMP_ACK) begin
        txns[rsp_txn].ack_left = 1'b0;
      end else begin
        txns[rsp_txn].rsp_left--;
      end
      if (rsp.opcode inside {RSP_DBID_RESP, RSP_COMP_DBID_RESP}) txns[rsp_txn].got_dbid = 1'b1;
      if (rsp.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP}) txns[rsp_txn].comp_sent = 1'b1;
      // A read with data to the slice is logged once, at its data, when its
      // receipt comes first or with the data.
      if (rsp.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR}) begin
        if (rsp.opcode == RSP_READ_RECEIPT && t.opcode == REQ_READ_NO_SNP && !t.cmd.dmt
            && !t.data_seen)
          txns[rsp_txn].rcpt_err = 1'b1;
        else if (!(rsp.opcode == RSP_READ_RECEIPT && t.data_err))
          err_expect.push_back('{valid: 1'b1, code: ERR_SUB_RESP, addr: t.addr,
                                 src_id: rsp.src_id});
      end else if (t.cmd.dwt && rsp.opcode == RSP_COMP && rsp.resp == RESP_SC) begin
        err_expect.push_back('{valid: 1'b1, code: ERR_DWT_CANCEL, addr: t.addr,
                               src_id: rsp.src_id});
      end
    end
    if (evt_valid[0] !== rsp_evt_due || (rsp_evt_due && evt[0] !== rsp_evt_exp))
      fail($sformatf("response event %b kind %0d trk %0d, expected %b kind %0d trk %0d",
                     evt_valid[0], evt[0].kind, evt[0].trk, rsp_evt_due, rsp_evt_exp.kind,
                     rsp_evt_exp.trk));
    rsp_evt_due = exp_valid;
    rsp_evt_exp = exp_evt;
    checks++;

    // read data to the line buffer
    exp_valid = 1'b0;
    if (dat_valid) begin
      dat_txn = int'(dat.txn_id);
      if (!txns.exists(dat_txn)) fail("data for a finished TxnID");
      t = txns[dat_txn];
      exp_valid = 1'b1;
      exp_evt.trk = t.cmd.trk;
      exp_evt.kind = MEM_EVT_DATA;
      exp_evt.resp_err = dat.resp_err;
      txns[dat_txn].rsp_left--;
      txns[dat_txn].data_seen = 1'b1;
      if (dat.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR} || t.rcpt_err) begin
        err_expect.push_back('{valid: 1'b1, code: ERR_SUB_RESP, addr: t.addr, src_id: dat.src_id});
        txns[dat_txn].data_err = 1'b1;
      end
      dat_wr_new.trk    = t.cmd.trk;
      dat_wr_new.rank   = RANK_MEM;
      dat_wr_new.be     = dat.be;
      dat_wr_new.poison = (dat.resp_err == RESP_ERR_OK) ? dat.poison : '1;
      dat_wr_new.data   = dat.data;
    end
    if (dat_evt_due) begin
      if (!dbuf_wr_valid || dbuf_wr !== dat_wr_exp)
        fail("read data not written to the line buffer as received");
    end else if (dbuf_wr_valid) begin
      fail("line buffer write with no read data");
    end
    if (evt_valid[1] !== dat_evt_due || (dat_evt_due && evt[1] !== dat_evt_exp))
      fail("data event differs");
    dat_evt_due = exp_valid;
    dat_evt_exp = exp_evt;
    dat_wr_exp  = dat_wr_new;

    // write data offer
    offer_fire = dat_ready && dat_req_valid;
    exp_valid  = 1'b0;
    if (offer_fire) begin
      if (!dbid_owner.exists(int'(dat_hdr.txn_id))) fail("write data for no subordinate DBID");
      offer_txn = dbid_owner[int'(dat_hdr.txn_id)];
      t = txns[offer_txn];
      if (!t.got_dbid) fail("write data before DBIDResp");
      if (t.data_sent) fail("write data sent twice");
      if (dat_hdr.tgt_id != t.tgt || dat_hdr.opcode != DAT_NON_COPY_BACK_WR_DATA
          || dat_hdr.home_nid != HOME || dat_hdr.qos != t.cmd.qos)
        fail("write data header differs");
      if (dat_hdr.from_wb != (t.source == SRC_WB)) fail("write data from the wrong store");
      if (dat_hdr.use_buffer_be != (t.opcode == REQ_WRITE_NO_SNP_PTL))
        fail("byte enables of a full write taken from the buffer");
      if (t.source == SRC_WB) begin
        if (int'(dat_hdr.wb) != t.wb) fail("write-back data from another entry");
        if (!wb_release_valid || int'(wb_release) != t.wb) fail("write-back entry not released");
        rd_pending    = 1'b1;
        rd_pending_wb = t.wb;
        wb_drains++;
      end else begin
        if (dat_hdr.trk != t.cmd.trk) fail("write data names another tracker");
        exp_valid = 1'b1;
        exp_evt.trk = t.cmd.trk;
        exp_evt.kind = MEM_EVT_ACCEPTED;
        exp_evt.resp_err = RESP_ERR_OK;
      end
      txns[offer_txn].data_sent = 1'b1;
    end else if (wb_release_valid) begin
      fail("write-back entry released with no data sent");
    end
    if (evt_valid[2] !== exp_valid || (exp_valid && evt[2] !== exp_evt))
      fail("accepted event differs");

    // set/way write-back completion
    if (wb_maint_done !== (int'(cycle) == maint_done_due))
      fail($sformatf("set/way write-back completion %b, expected at cycle %0d", wb_maint_done,
                     maint_done_due));
    if (wb_maint_done) begin
      maint_open = 1'b0;
      maint_dones++;
    end
    if (maint_txn >= 0 && txns[maint_txn].comp_sent && txns[maint_txn].data_sent) begin
      maint_done_due = int'(cycle) + ((rsp_valid && rsp_txn == maint_txn) ? 2 : 1);
      maint_txn = -1;
    end

    // commands taken
    if (cmd_valid && cmd_ready) begin
      taken_cmds.push_back(cmd_queue.pop_front());
      cmds_taken++;
    end

    if (cnt_read) cnt_reads++;
    if (cnt_write) cnt_writes++;

    // every lane, each event matched to one expected error
    check_err(err, "pool");
    check_err(err_rsp, "response");
    check_err(err_dat, "data");

    if (rsp_valid) retire(rsp_txn);
    if (dat_valid) retire(dat_txn);
    if (offer_fire) retire(offer_txn);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      #1;
      drive_cycle();
      #2;
      check_cycle();
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  int next_trk = 0;

  function automatic mem_cmd_t make_cmd(req_opcode_e opcode, line_addr_t addr, logic dmt,
                                        logic dwt, logic ack);
    mem_cmd_t c;
    c               = '0;
    c.trk           = trk_idx_t'(next_trk);
    next_trk        = (next_trk + 1) % NUM_TRACKERS;
    c.opcode        = opcode;
    c.addr          = addr;
    c.dmt           = dmt;
    c.dwt           = dwt;
    c.return_nid    = node_id_t'($urandom_range(31));
    c.return_txn_id = txn_id_t'($urandom_range(255));
    c.exp_comp_ack  = ack;
    c.qos           = qos_t'($urandom_range(15));
    return c;
  endfunction

  task automatic send(mem_cmd_t c);
    cmd_queue.push_back(c);
  endtask

  task automatic settle(int limit);
    int waited;
    waited = 0;
    while (cmd_queue.size() > 0 || taken_cmds.size() > 0 || txns.size() > 0 || timed.size() > 0
           || fill_queue.size() > 0 || wb_model.size() > 0 || err_expect.size() > 0 || rd_pending
           || maint_open) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        foreach (txns[i])
        $display("open %0h: opcode %0h rsp_left %0d ack %b dbid %b sent %b", i, txns[i].opcode,
                 txns[i].rsp_left, txns[i].ack_left, txns[i].got_dbid, txns[i].data_sent);
        fail($sformatf("not settled: %0d commands, %0d transactions, %0d flits, %0d errors due",
                       cmd_queue.size(), txns.size(), timed.size(), err_expect.size()));
      end
    end
    repeat (5) @(posedge clk);
    if (txns.size() != 0) fail("transaction left open");
  endtask

  // A victim line taken into the write-back pool at P3 and filled later, or
  // the write-back of a set/way command
  task automatic victim(line_addr_t addr, line_poison_t poison, logic maint = 1'b0);
    wb_model_t m;
    @(posedge clk);
    #2;
    while (!wb_avail) begin
      @(posedge clk);
      #2;
    end
    m.addr   = addr;
    m.maint  = maint;
    m.filled = 1'b0;
    m.issued = 1'b0;
    m.data   = pattern(addr, 77);
    m.poison = poison;
    if (wb_model.exists(int'(wb_idx))) fail("write-back index handed out twice");
    wb_model[int'(wb_idx)] = m;
    fill_queue.push_back(int'(wb_idx));
    wb_take  = 1'b1;
    wb_addr  = addr;
    wb_maint = maint;
    if (maint) maint_open = 1'b1;
    @(posedge clk);
    #2;
    wb_take  = 1'b0;
    wb_maint = 1'b0;
  endtask

  function automatic line_addr_t ddr_line(int n);
    return line_addr_t'(42'h100_0000 + n);
  endfunction

  function automatic line_addr_t pmem_line(int region, int n);
    return cfg.pmem_base[region] + line_addr_t'(n);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reads();
    // memory read, DMT with and without CompAck, ReadNoSnpSep
    send(make_cmd(REQ_READ_NO_SNP, ddr_line(1), 1'b0, 1'b0, 1'b0));
    send(make_cmd(REQ_READ_NO_SNP, ddr_line(2), 1'b1, 1'b0, 1'b1));
    send(make_cmd(REQ_READ_NO_SNP, ddr_line(3), 1'b1, 1'b0, 1'b0));
    send(make_cmd(REQ_READ_NO_SNP_SEP, ddr_line(4), 1'b0, 1'b0, 1'b0));
    send(make_cmd(REQ_READ_NO_SNP, pmem_line(0, 5), 1'b0, 1'b0, 1'b0));
    send(make_cmd(REQ_READ_NO_SNP, pmem_line(1, 6), 1'b1, 1'b0, 1'b1));
    settle(2000);
  endtask

  task automatic test_writes();
    // slice writes in each response order, and DWT writes
    for (int i = 0; i < 12; i++) begin
      send(make_cmd((i % 2 == 0) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL, ddr_line(16 + i),
                    1'b0, 1'b0, 1'b0));
    end
    for (int i = 0; i < 6; i++) begin
      send(make_cmd((i % 2 == 0) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL, ddr_line(40 + i),
                    1'b0, 1'b1, 1'b0));
    end
    settle(4000);
  endtask

  task automatic test_dwt_cancel();
    cancel_pct = 100;
    for (int i = 0; i < 3; i++)
    send(make_cmd(REQ_WRITE_NO_SNP_FULL, ddr_line(60 + i), 1'b0, 1'b1, 1'b0));
    settle(2000);
    cancel_pct = 0;
  endtask

  // Both persist CMOs to each region and to DDR, two at once to one line,
  // and a CMO behind a write of its line. Each takes its own entry.
  task automatic test_persist();
    int split_before;
    int joined_before;
    int cmos_before;
    split_before  = persist_split;
    joined_before = persist_joined;
    cmos_before   = persist_cmos;
    for (int i = 0; i < 8; i++) begin
      send(make_cmd(REQ_CLEAN_SHARED_PERSIST_SEP, pmem_line(i % 2, 100 + i), 1'b0, 1'b0, 1'b0));
      send(make_cmd(REQ_CLEAN_SHARED_PERSIST, pmem_line(i % 2, 100 + i), 1'b0, 1'b0, 1'b0));
      send(make_cmd(REQ_WRITE_NO_SNP_FULL, pmem_line(0, 120 + i), 1'b0, i % 2 == 1, 1'b0));
      send(make_cmd(REQ_CLEAN_SHARED_PERSIST, pmem_line(0, 120 + i), 1'b0, 1'b0, 1'b0));
      send(make_cmd(REQ_CLEAN_SHARED_PERSIST_SEP, ddr_line(140 + i), 1'b0, 1'b0, 1'b0));
    end
    settle(6000);
    if (persist_cmos - cmos_before != 32)
      fail($sformatf("%0d CleanSharedPersistSep sent down, expected 32", persist_cmos - cmos_before));
    if (persist_split == split_before || persist_joined == joined_before)
      fail("persist responses were not seen both separate and combined");
  endtask

  task automatic test_write_backs();
    line_poison_t poison;
    for (int i = 0; i < int'(WB_ENTRIES) + 4; i++) begin
      poison = (i == 3) ? 8'h04 : 8'h00;
      victim(ddr_line(300 + i), poison, i == 5);
    end
    settle(6000);
  endtask

  // Takes on back-to-back cycles, each decided from o_wb_avail in the cycle
  // before as P2 and P3 do. With the write-backs held, exactly every free
  // entry is taken and none twice.
  task automatic test_take_burst();
    logic      avail_seen;
    int        takes;
    wb_model_t m;
    hold_rsp   = 1'b1;
    avail_seen = 1'b0;
    takes      = 0;
    for (int c = 0; c < int'(WB_ENTRIES) + 4; c++) begin
      @(posedge clk);
      #2;
      wb_take = avail_seen;
      if (avail_seen) begin
        if (wb_model.exists(int'(wb_idx))) fail("write-back index handed out twice");
        m.addr   = ddr_line(900 + c);
        m.maint  = 1'b0;
        m.filled = 1'b0;
        m.issued = 1'b0;
        m.data   = pattern(m.addr, 78);
        m.poison = '0;
        wb_model[int'(wb_idx)] = m;
        fill_queue.push_back(int'(wb_idx));
        wb_addr = m.addr;
        takes++;
      end
      #1;
      avail_seen = wb_avail;
    end
    @(posedge clk);
    #2;
    wb_take = 1'b0;
    if (takes != int'(WB_ENTRIES))
      fail($sformatf("%0d back-to-back takes from an empty pool, expected %0d", takes, WB_ENTRIES));
    hold_rsp = 1'b0;
    settle(6000);
  endtask

  task automatic test_errors();
    err_pct = 40;
    for (int i = 0; i < 6; i++) begin
      send(make_cmd(REQ_READ_NO_SNP, ddr_line(400 + i), 1'b0, 1'b0, 1'b0));
      send(make_cmd(REQ_WRITE_NO_SNP_FULL, ddr_line(420 + i), 1'b0, 1'b0, 1'b0));
      send(make_cmd(REQ_CLEAN_SHARED_PERSIST_SEP, pmem_line(0, 440 + i), 1'b0, 1'b0, 1'b0));
    end
    settle(4000);
    err_pct = 0;
  endtask

  // Pool words are SECDED coded with their poison bit: a single flip is
  // corrected and logged, a double flip returns poison and is logged.
  task automatic test_pool_flips();
    int e;
    e = -1;
    victim(ddr_line(500), '0);
    victim(ddr_line(501), '0);
    hold_rsp = 1'b1;
    // wait for both fills to land, then flip bits before the reads
    while (fill_queue.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    foreach (wb_model[i]) begin
      if (wb_model[i].addr == ddr_line(500)) begin
        u_dut.u_pool.u_ram.mem[i][WORD_CODE_W*2+7] = ~u_dut.u_pool.u_ram.mem[i][WORD_CODE_W*2+7];
        err_expect.push_back('{valid: 1'b1, code: ERR_SLC_DATA_CE, addr: ddr_line(500),
                               src_id: HOME});
      end
      if (wb_model[i].addr == ddr_line(501)) begin
        e = i;
        u_dut.u_pool.u_ram.mem[i][WORD_CODE_W*5+1] = ~u_dut.u_pool.u_ram.mem[i][WORD_CODE_W*5+1];
        u_dut.u_pool.u_ram.mem[i][WORD_CODE_W*5+9] = ~u_dut.u_pool.u_ram.mem[i][WORD_CODE_W*5+9];
        wb_model[i].poison[5] = 1'b1;
        err_expect.push_back('{valid: 1'b1, code: ERR_WB_DATA_UE, addr: ddr_line(501),
                               src_id: HOME});
      end
    end
    hold_rsp = 1'b0;
    settle(3000);
    if (e < 0) fail("pool entry not found");
  endtask

  // Every downstream entry in use: the 65th command waits for a free entry,
  // and freed entries are reused only after their last response.
  task automatic test_full_table();
    int first_flits;
    int waiting;
    hold_rsp = 1'b1;
    first_flits = flits_seen;
    victim(ddr_line(700), '0);
    for (int i = 0; i < int'(ENTRIES) + 8; i++) begin
      send(make_cmd((i % 3 == 0) ? REQ_CLEAN_SHARED_PERSIST_SEP : REQ_READ_NO_SNP,
                    (i % 3 == 0) ? pmem_line(1, 600 + i) : ddr_line(600 + i), 1'b0, 1'b0, 1'b0));
    end
    repeat (300) @(posedge clk);
    if (flits_seen - first_flits != int'(ENTRIES))
      fail($sformatf("%0d requests with the table full, expected %0d", flits_seen - first_flits,
                     ENTRIES));
    waiting = cmd_queue.size();
    foreach (wb_model[i]) if (!wb_model[i].issued) waiting++;
    if (waiting != 9) fail($sformatf("%0d requests waiting with the table full, expected 9", waiting));
    hold_rsp = 1'b0;
    settle(6000);
  endtask

  // Random mix of every command with stalls on every side
  task automatic test_random(int count);
    line_addr_t addr;
    int         kind;
    credit_stall_pct = 30;
    ready_pct        = 60;
    err_pct          = 5;
    cancel_pct       = 10;
    for (int i = 0; i < count; i++) begin
      addr = ($urandom_range(3) == 0) ? pmem_line($urandom_range(1), 800 + i) : ddr_line(800 + i);
      kind = $urandom_range(9);
      case (kind)
        0: send(make_cmd(REQ_READ_NO_SNP, addr, 1'b0, 1'b0, 1'b0));
        1: send(make_cmd(REQ_READ_NO_SNP, addr, 1'b1, 1'b0, $urandom_range(1)));
        2: send(make_cmd(REQ_READ_NO_SNP_SEP, addr, 1'b0, 1'b0, 1'b0));
        3: send(make_cmd(REQ_WRITE_NO_SNP_FULL, addr, 1'b0, $urandom_range(1), 1'b0));
        4: send(make_cmd(REQ_WRITE_NO_SNP_PTL, addr, 1'b0, $urandom_range(1), 1'b0));
        5: send(make_cmd(REQ_CLEAN_SHARED_PERSIST_SEP, addr, 1'b0, 1'b0, 1'b0));
        6: send(make_cmd(REQ_CLEAN_SHARED_PERSIST, addr, 1'b0, 1'b0, 1'b0));
        7: begin
          send(make_cmd(REQ_WRITE_NO_SNP_PTL, addr, 1'b0, $urandom_range(1), 1'b0));
          send(make_cmd(REQ_CLEAN_SHARED_PERSIST_SEP, addr, 1'b0, 1'b0, 1'b0));
        end
        8: victim(addr, '0, !maint_open);
        default: repeat ($urandom_range(3)) @(posedge clk);
      endcase
      if (cmd_queue.size() > 16) @(posedge clk);
    end
    settle(40000);
    credit_stall_pct = 0;
    ready_pct        = 100;
    err_pct          = 0;
    cancel_pct       = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg = '0;
    cfg.pmem_base[0]   = 42'h003_C000_0000;
    cfg.pmem_limit[0]  = 42'h003_DFFF_FFFF;
    cfg.pmem_base[1]   = 42'h003_E000_0000;
    cfg.pmem_limit[1]  = 42'h3FF_FFFF_FFFF;
    cfg.ddr_interleave = 2'd1;

    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    // the link partner hands over its credits after reset
    repeat (2) @(posedge clk);
    for (int i = 0; i < int'(LINK_TX_CREDITS); i++) credit_due.push_back(cycle + i);

    test_reads();
    test_writes();
    test_dwt_cancel();
    test_persist();
    test_write_backs();
    test_take_burst();
    test_errors();
    test_pool_flips();
    test_full_table();

    // the last line of the address space is in region 1
    send(make_cmd(REQ_CLEAN_SHARED_PERSIST_SEP, 42'h3FF_FFFF_FFFF, 1'b0, 1'b0, 1'b0));
    send(make_cmd(REQ_CLEAN_SHARED_PERSIST, 42'h3FF_FFFF_FFFE, 1'b0, 1'b0, 1'b0));
    send(make_cmd(REQ_READ_NO_SNP, 42'h003_DFFF_FFFF, 1'b0, 1'b0, 1'b0));
    settle(2000);

    test_random(3000);

    if (cnt_reads != exp_reads || cnt_writes != exp_writes)
      fail($sformatf("counted %0d reads and %0d writes, expected %0d and %0d", cnt_reads,
                     cnt_writes, exp_reads, exp_writes));
    if (pool_checks == 0 || wb_drains == 0) fail("no write-back drained");
    if (maint_dones < 2) fail($sformatf("%0d set/way write-backs completed", maint_dones));
    $display("tb_th_mem: %0d requests, %0d commands, %0d persist CMOs (%0d split, %0d joined)",
             flits_seen, cmds_taken, persist_cmos, persist_split, persist_joined);
    $display("tb_th_mem: %0d write-backs drained (%0d of set/way commands), %0d errors logged, %0d cycles checked",
             wb_drains, maint_dones, errors_seen, checks);
    $display("PASS tb_th_mem");
    $finish;
  end

endmodule
