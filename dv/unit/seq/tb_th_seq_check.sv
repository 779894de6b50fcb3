// =============================================================================
// tb_th_seq_check.sv : sequence checker on hand-made port traces
// =============================================================================

module tb_th_seq_check;
  import th_pkg::*;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  longint    cycle = 0;
  logic      rx_req_v = 1'b0;
  logic      tx_req_v = 1'b0;
  logic      tx_snp_v = 1'b0;
  logic      rx_rsp_v = 1'b0;
  logic      tx_rsp_v = 1'b0;
  logic      rx_dat_v = 1'b0;
  logic      tx_dat_v = 1'b0;
  req_flit_t rx_req;
  req_flit_t tx_req;
  snp_flit_t tx_snp;
  rsp_flit_t rx_rsp;
  rsp_flit_t tx_rsp;
  dat_flit_t rx_dat;
  dat_flit_t tx_dat;
  logic                  node_rsp_v[128];
  logic [RSP_FLIT_W-1:0] node_rsp  [128];
  logic                  node_dat_v[128];
  logic [DAT_FLIT_W-1:0] node_dat  [128];

  initial
    foreach (node_rsp_v[i]) begin
      node_rsp_v[i] = 1'b0;
      node_dat_v[i] = 1'b0;
      node_rsp[i]   = '0;
      node_dat[i]   = '0;
    end

  th_tb_seq_check #(
      .HOME_NODE   (32),
      .NODES       (128),
      .NUM_TRACKERS(32)
  ) u_seq (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cycle         (cycle),
      .i_rx_req_flitv  (rx_req_v),
      .i_rx_req_flit   (rx_req),
      .i_tx_req_flitv  (tx_req_v),
      .i_tx_req_flit   (tx_req),
      .i_tx_snp_flitv  (tx_snp_v),
      .i_tx_snp_flit   (tx_snp),
      .i_rx_rsp_flitv  (rx_rsp_v),
      .i_rx_rsp_flit   (rx_rsp),
      .i_tx_rsp_flitv  (tx_rsp_v),
      .i_tx_rsp_flit   (tx_rsp),
      .i_rx_dat_flitv  (rx_dat_v),
      .i_rx_dat_flit   (rx_dat),
      .i_tx_dat_flitv  (tx_dat_v),
      .i_tx_dat_flit   (tx_dat),
      .i_node_rsp_valid(node_rsp_v),
      .i_node_rsp_flit (node_rsp),
      .i_node_dat_valid(node_dat_v),
      .i_node_dat_flit (node_dat)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Flits
  // ---------------------------------------------------------------------------

  task automatic tick(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      rx_req_v = 1'b0;
      tx_req_v = 1'b0;
      tx_snp_v = 1'b0;
      rx_rsp_v = 1'b0;
      tx_rsp_v = 1'b0;
      rx_dat_v = 1'b0;
      tx_dat_v = 1'b0;
      cycle++;
    end
  endtask

  task automatic req(int src, int txn, req_opcode_e op, line_addr_t line, int qos, bit ack);
    rx_req              = '0;
    rx_req.tgt_id       = 32;
    rx_req.src_id       = node_id_t'(src);
    rx_req.txn_id       = txn_id_t'(txn);
    rx_req.opcode       = op;
    rx_req.size         = SIZE_64;
    rx_req.addr         = {line, 6'd0};
    rx_req.allow_retry  = 1'b1;
    rx_req.exp_comp_ack = ack;
    rx_req.qos          = qos_t'(qos);
    rx_req_v            = 1'b1;
    tick();
  endtask

  task automatic rsp(int tgt, int txn, rsp_opcode_e op, int dbid, int qos,
                   resp_state_e resp = RESP_I);
    tx_rsp        = '0;
    tx_rsp.tgt_id = node_id_t'(tgt);
    tx_rsp.src_id = 32;
    tx_rsp.txn_id = txn_id_t'(txn);
    tx_rsp.opcode = op;
    tx_rsp.dbid   = txn_id_t'(dbid);
    tx_rsp.qos    = qos_t'(qos);
    tx_rsp.resp   = resp;
    tx_rsp_v      = 1'b1;
    tick();
  endtask

  // rn and rt name the request, or the slice (32, 0) for its own flows
  task automatic snoop(int tgt, int txn, snp_opcode_e op, line_addr_t line, int qos, int rn,
                       int rt);
    tx_snp                = '0;
    tx_snp.tgt_id         = node_id_t'(tgt);
    tx_snp.src_id         = 32;
    tx_snp.txn_id         = txn_id_t'(txn);
    tx_snp.fwd_nid        = node_id_t'(rn);
    tx_snp.fwd_txn_id     = txn_id_t'(rt);
    tx_snp.opcode         = op;
    tx_snp.addr           = line;
    tx_snp.do_not_goto_sd = 1'b1;
    tx_snp.qos            = qos_t'(qos);
    tx_snp_v              = 1'b1;
    tick();
  endtask

  task automatic in_rsp(int src, int txn, rsp_opcode_e op, int dbid = 0);
    rx_rsp        = '0;
    rx_rsp.tgt_id = 32;
    rx_rsp.src_id = node_id_t'(src);
    rx_rsp.txn_id = txn_id_t'(txn);
    rx_rsp.opcode = op;
    rx_rsp.dbid   = txn_id_t'(dbid);
    rx_rsp.resp   = RESP_I;
    rx_rsp_v      = 1'b1;
    tick();
  endtask

  // WriteNoSnpFull to DDR node 51 with its DBIDResp, data and Comp. ret is
  // the tracker or 0xC0 plus the write-back entry.
  task automatic write_down(int m, line_addr_t line, int qos, int ret);
    tx_req               = '0;
    tx_req.tgt_id        = 51;
    tx_req.src_id        = 32;
    tx_req.txn_id        = txn_id_t'(m);
    tx_req.return_nid    = 32;
    tx_req.return_txn_id = txn_id_t'(ret);
    tx_req.opcode        = REQ_WRITE_NO_SNP_FULL;
    tx_req.size          = SIZE_64;
    tx_req.addr          = {line, 6'd0};
    tx_req.qos           = qos_t'(qos);
    tx_req_v             = 1'b1;
    tick(3);
    in_rsp(51, m, RSP_DBID_RESP, m - 100);
    tick(2);
    tx_dat        = '0;
    tx_dat.tgt_id = 51;
    tx_dat.src_id = 32;
    tx_dat.txn_id = txn_id_t'(m - 100);
    tx_dat.opcode = DAT_NON_COPY_BACK_WR_DATA;
    tx_dat.be     = '1;
    tx_dat.qos    = qos_t'(qos);
    tx_dat_v      = 1'b1;
    tick(3);
    in_rsp(51, m, RSP_COMP);
  endtask

  task automatic comp_data(int tgt, int txn, int dbid, int qos, resp_state_e resp);
    tx_dat          = '0;
    tx_dat.tgt_id   = node_id_t'(tgt);
    tx_dat.src_id   = 32;
    tx_dat.txn_id   = txn_id_t'(txn);
    tx_dat.home_nid = 32;
    tx_dat.opcode   = DAT_COMP_DATA;
    tx_dat.dbid     = txn_id_t'(dbid);
    tx_dat.qos      = qos_t'(qos);
    tx_dat.resp     = resp;
    tx_dat.be       = '1;
    tx_dat_v        = 1'b1;
    tick();
  endtask

  task automatic wdata(int src, int dbid, int qos);
    rx_dat        = '0;
    rx_dat.tgt_id = 32;
    rx_dat.src_id = node_id_t'(src);
    rx_dat.txn_id = txn_id_t'(dbid);
    rx_dat.opcode = DAT_NON_COPY_BACK_WR_DATA;
    rx_dat.be     = '1;
    rx_dat.qos    = qos_t'(qos);
    rx_dat_v      = 1'b1;
    tick();
  endtask

  task automatic fwd_snoop(int tgt, int txn, line_addr_t line, int qos, int rn, int rt);
    tx_snp            = '0;
    tx_snp.tgt_id     = node_id_t'(tgt);
    tx_snp.src_id     = 32;
    tx_snp.txn_id     = txn_id_t'(txn);
    tx_snp.fwd_nid    = node_id_t'(rn);
    tx_snp.fwd_txn_id = txn_id_t'(rt);
    tx_snp.opcode     = SNP_SHARED_FWD;
    tx_snp.addr       = line;
    tx_snp.qos        = qos_t'(qos);
    tx_snp_v          = 1'b1;
    tick();
  endtask

  task automatic dct_data(int src, int tgt, int txn, int dbid, int qos);
    dat_flit_t d;
    d          = '0;
    d.tgt_id   = node_id_t'(tgt);
    d.src_id   = node_id_t'(src);
    d.txn_id   = txn_id_t'(txn);
    d.home_nid = 32;
    d.opcode   = DAT_COMP_DATA;
    d.dbid     = txn_id_t'(dbid);
    d.resp     = RESP_SC;
    d.qos      = qos_t'(qos);
    d.be       = '1;
    node_dat[tgt]   = d;
    node_dat_v[tgt] = 1'b1;
    @(negedge clk);
    node_dat_v[tgt] = 1'b0;
    cycle++;
  endtask

  task automatic fwded(int src, int txn);
    rx_rsp           = '0;
    rx_rsp.tgt_id    = 32;
    rx_rsp.src_id    = node_id_t'(src);
    rx_rsp.txn_id    = txn_id_t'(txn);
    rx_rsp.opcode    = RSP_SNP_RESP_FWDED;
    rx_rsp.resp      = RESP_SC;
    rx_rsp.fwd_state = RESP_SC;
    rx_rsp_v         = 1'b1;
    tick();
  endtask

  task automatic dirty_answer(int src, int txn);
    rx_dat        = '0;
    rx_dat.tgt_id = 32;
    rx_dat.src_id = node_id_t'(src);
    rx_dat.txn_id = txn_id_t'(txn);
    rx_dat.opcode = DAT_SNP_RESP_DATA;
    rx_dat.resp   = RESP_I_PD;
    rx_dat.be     = '1;
    rx_dat_v      = 1'b1;
    tick();
  endtask

  // ---------------------------------------------------------------------------
  // Traces
  // ---------------------------------------------------------------------------

  task automatic play(string name);
    case (name)
      // A zero write down leaves the cycle after its CompDBIDResp while a
      // second zero write of the same QoS waits for the line
      "zero": begin
        req(22, 3, REQ_WRITE_NO_SNP_ZERO, 42'h408003, 5, 0);
        req(20, 2, REQ_WRITE_NO_SNP_ZERO, 42'h408003, 5, 1);
        tick(10);
        rsp(22, 3, RSP_COMP_DBID_RESP, 5, 5);
        write_down(8'hbc, 42'h408003, 5, 5);
        tick(5);
        rsp(20, 2, RSP_COMP_DBID_RESP, 6, 5);
        write_down(8'hbd, 42'h408003, 5, 6);
        in_rsp(20, 6, RSP_COMP_ACK);
      end
      // The chain of random_hot 405, where the last two write downs leave
      // before the CompDBIDResp that names their tracker
      "zero3": begin
        req(22, 3, REQ_WRITE_NO_SNP_ZERO, 42'h408004, 5, 0);
        req(20, 2, REQ_WRITE_NO_SNP_ZERO, 42'h408004, 5, 1);
        tick(10);
        rsp(22, 3, RSP_COMP_DBID_RESP, 5, 5);
        write_down(8'hbc, 42'h408004, 5, 5);
        rsp(20, 2, RSP_COMP_DBID_RESP, 6, 5);
        write_down(8'hbd, 42'h408004, 5, 6);
        in_rsp(20, 6, RSP_COMP_ACK);
        tick(50);
        req(4, 0, REQ_WRITE_NO_SNP_ZERO, 42'h408004, 5, 0);
        req(26, 3, REQ_WRITE_NO_SNP_ZERO, 42'h408004, 5, 0);
        tick(10);
        write_down(8'ha1, 42'h408004, 5, 7);
        rsp(26, 3, RSP_COMP_DBID_RESP, 7, 5);
        write_down(8'ha2, 42'h408004, 5, 8);
        rsp(4, 0, RSP_COMP_DBID_RESP, 8, 5);
      end
      // Back-invalidation snoop on tracker 2 while a QoS 0xF CleanUnique
      // waits, which then completes on tracker 19 without a snoop
      "bi": begin
        req(21, 2, REQ_CLEAN_UNIQUE, 42'h27609, 15, 1);
        tick(8);
        snoop(4, 2, SNP_CLEAN_INVALID, 42'h27609, 15, 32, 0);
        tick(6);
        in_rsp(4, 2, RSP_SNP_RESP);
        tick(12);
        rsp(21, 2, RSP_COMP, 19, 15, RESP_UC);
        tick(10);
        in_rsp(21, 19, RSP_COMP_ACK);
      end
      // The request's own snoop on tracker 2, whose Comp names tracker 19
      "wrong": begin
        req(21, 2, REQ_CLEAN_UNIQUE, 42'h27610, 5, 1);
        tick(8);
        snoop(4, 2, SNP_CLEAN_INVALID, 42'h27610, 5, 21, 2);
        tick(6);
        in_rsp(4, 2, RSP_SNP_RESP);
        tick(12);
        rsp(21, 2, RSP_COMP, 19, 5, RESP_UC);
        tick(10);
        in_rsp(21, 19, RSP_COMP_ACK);
      end
      // Two CleanUniques of one QoS, the later arrival passing first
      "swap": begin
        req(2, 1, REQ_CLEAN_UNIQUE, 42'h3000, 3, 1);
        req(1, 1, REQ_CLEAN_UNIQUE, 42'h3000, 3, 1);
        tick(8);
        snoop(5, 30, SNP_CLEAN_INVALID, 42'h3000, 3, 1, 1);
        tick(4);
        in_rsp(5, 30, RSP_SNP_RESP);
        tick(4);
        rsp(1, 1, RSP_COMP, 30, 3, RESP_UC);
        tick(4);
        in_rsp(1, 30, RSP_COMP_ACK);
        tick(4);
        snoop(6, 29, SNP_CLEAN_INVALID, 42'h3000, 3, 2, 1);
        tick(4);
        in_rsp(6, 29, RSP_SNP_RESP);
        rsp(2, 1, RSP_COMP, 29, 3, RESP_UC);
        tick(4);
        in_rsp(2, 29, RSP_COMP_ACK);
      end
      // Two ReadUniques of one QoS, the later arrival passing first, each
      // snooping before its CompData names the tracker
      "ru2": begin
        req(5, 1, REQ_READ_UNIQUE, 42'h5000, 2, 1);
        req(1, 1, REQ_READ_UNIQUE, 42'h5000, 2, 1);
        tick(8);
        snoop(3, 25, SNP_UNIQUE, 42'h5000, 2, 1, 1);
        snoop(4, 25, SNP_UNIQUE, 42'h5000, 2, 1, 1);
        tick(4);
        in_rsp(3, 25, RSP_SNP_RESP);
        in_rsp(4, 25, RSP_SNP_RESP);
        tick(4);
        comp_data(1, 1, 25, 2, RESP_UC);
        tick(4);
        in_rsp(1, 25, RSP_COMP_ACK);
        tick(4);
        snoop(1, 26, SNP_UNIQUE, 42'h5000, 2, 5, 1);
        in_rsp(1, 26, RSP_SNP_RESP);
        comp_data(5, 1, 26, 2, RESP_UC);
        tick(4);
        in_rsp(5, 26, RSP_COMP_ACK);
      end
      // WriteUniqueFull with DBIDResp before its snoop, and a CleanUnique of
      // the same QoS waiting behind it
      "wu": begin
        req(1, 2, REQ_WRITE_UNIQUE_FULL, 42'h5100, 15, 0);
        req(7, 2, REQ_CLEAN_UNIQUE, 42'h5100, 15, 1);
        tick(5);
        rsp(1, 2, RSP_DBID_RESP, 20, 15);
        snoop(3, 20, SNP_CLEAN_INVALID, 42'h5100, 15, 1, 2);
        wdata(1, 20, 15);
        in_rsp(3, 20, RSP_SNP_RESP);
        tick(3);
        rsp(1, 2, RSP_COMP, 20, 15);
        tick(4);
        rsp(7, 2, RSP_COMP, 20, 15, RESP_UC);
        in_rsp(7, 20, RSP_COMP_ACK);
      end
      // Two ReadShareds of one QoS served by DCT, the later arrival first
      "dct": begin
        req(9, 3, REQ_READ_SHARED, 42'h5200, 4, 1);
        req(1, 3, REQ_READ_SHARED, 42'h5200, 4, 1);
        tick(5);
        fwd_snoop(3, 24, 42'h5200, 4, 1, 3);
        dct_data(3, 1, 3, 24, 4);
        fwded(3, 24);
        in_rsp(1, 24, RSP_COMP_ACK);
        tick(6);
        fwd_snoop(3, 24, 42'h5200, 4, 9, 3);
        dct_data(3, 9, 3, 24, 4);
        fwded(3, 24);
        in_rsp(9, 24, RSP_COMP_ACK);
      end
      // Back-invalidation with dirty data and its write down while a QoS 0xF
      // CleanUnique waits, which then completes on another tracker
      "dirty": begin
        req(7, 2, REQ_CLEAN_UNIQUE, 42'h5300, 15, 1);
        tick(5);
        snoop(3, 1, SNP_CLEAN_INVALID, 42'h5300, 15, 32, 0);
        tick(3);
        dirty_answer(3, 1);
        tick(3);
        write_down(8'hb5, 42'h5300, 15, 1);
        tick(10);
        rsp(7, 2, RSP_COMP, 20, 15, RESP_UC);
        in_rsp(7, 20, RSP_COMP_ACK);
      end
      // A QoS 0xF zero write and an SLC write-back of its line from entry 3
      "victim": begin
        req(12, 4, REQ_WRITE_NO_SNP_ZERO, 42'h5400, 15, 0);
        tick(5);
        rsp(12, 4, RSP_COMP_DBID_RESP, 9, 15);
        write_down(8'hb6, 42'h5400, 15, 9);
        tick(5);
        write_down(8'hb7, 42'h5400, 15, 8'hc3);
      end
      // The same zero write sending its write down twice
      "twice": begin
        req(12, 5, REQ_WRITE_NO_SNP_ZERO, 42'h5500, 15, 0);
        tick(5);
        rsp(12, 5, RSP_COMP_DBID_RESP, 9, 15);
        write_down(8'hb6, 42'h5500, 15, 9);
        tick(5);
        write_down(8'hb7, 42'h5500, 15, 9);
      end
      default: $fatal(1, "unknown trace %s", name);
    endcase
  endtask

  // Each trace must end with its own count of errors
  initial begin
    string names  [11] = '{"zero", "zero3", "bi", "dirty", "swap", "ru2", "wu", "dct", "victim",
                           "wrong", "twice"};
    int    allowed[11] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1};
    int    failed;
    failed = 0;
    tick(3);
    rst_n = 1'b1;
    tick(2);

    foreach (names[i]) begin
      int errors_before;
      int seen;
      errors_before = u_seq.error_count();
      play(names[i]);
      tick(20);
      void'(u_seq.final_check(names[i]));
      seen = u_seq.error_count() - errors_before;
      $display("tb_th_seq_check: %s ended with %0d errors, expected %0d", names[i], seen, allowed[i]);
      if (seen != allowed[i]) failed++;
    end
    if (failed != 0) $fatal(1, "tb_th_seq_check: %0d traces wrong", failed);
    $display("PASS tb_th_seq_check");
    $finish;
  end

endmodule
