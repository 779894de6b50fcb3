// =============================================================================
// th_tb_home_stub.sv : sequential home model for testbench self-tests
// =============================================================================

// One request at a time, exact presence per line, no SLC. It follows the
// slice's message sequences closely enough to exercise the link, cluster and
// subordinate models, and it is never a reference for the slice itself.
module th_tb_home_stub
  import th_pkg::*;
#(
    parameter int unsigned SLICE_ID          = 0,
    parameter int unsigned NUM_TRACKERS      = FULL_NUM_TRACKERS,
    parameter int unsigned INTERNAL_TRACKERS = FULL_INTERNAL_TRACKERS,
    parameter int unsigned WB_ENTRIES        = FULL_WB_ENTRIES,
    parameter int unsigned SF_SETS           = FULL_SF_SETS,
    parameter int unsigned SLC_SETS          = FULL_SLC_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_rx_req_flitv,
    input  logic [REQ_FLIT_W-1:0] i_rx_req_flit,
    output logic                  o_rx_req_lcrdv,
    output logic                  o_tx_req_flitv,
    output logic [REQ_FLIT_W-1:0] o_tx_req_flit,
    input  logic                  i_tx_req_lcrdv,
    output logic                  o_tx_snp_flitv,
    output logic [SNP_FLIT_W-1:0] o_tx_snp_flit,
    input  logic                  i_tx_snp_lcrdv,
    input  logic                  i_rx_rsp_flitv,
    input  logic [RSP_FLIT_W-1:0] i_rx_rsp_flit,
    output logic                  o_rx_rsp_lcrdv,
    output logic                  o_tx_rsp_flitv,
    output logic [RSP_FLIT_W-1:0] o_tx_rsp_flit,
    input  logic                  i_tx_rsp_lcrdv,
    input  logic                  i_rx_dat_flitv,
    input  logic [DAT_FLIT_W-1:0] i_rx_dat_flit,
    output logic                  o_rx_dat_lcrdv,
    output logic                  o_tx_dat_flitv,
    output logic [DAT_FLIT_W-1:0] o_tx_dat_flit,
    input  logic                  i_tx_dat_lcrdv,

    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq
);

  localparam node_id_t HOME = node_id_t'(32 + SLICE_ID);
  localparam int unsigned SWEEP = (SF_SETS >= SLC_SETS ? SF_SETS : SLC_SETS) / TAG_BANKS;
  localparam txn_id_t DOWN_TXN = MEM_TXN_BASE;
  localparam int unsigned WAIT_BOUND = 20000;

  // ---------------------------------------------------------------------------
  // Link layer
  // ---------------------------------------------------------------------------

  req_flit_t rx_req_q    [$];
  rsp_flit_t rx_rsp_q    [$];
  dat_flit_t rx_dat_q    [$];
  req_flit_t tx_req_q    [$];
  snp_flit_t tx_snp_q    [$];
  rsp_flit_t tx_rsp_q    [$];
  dat_flit_t tx_dat_q    [$];
  int        tx_credits  [4];
  int        owed        [3];
  longint    since_reset;
  int        epoch;
  int        retry_pct;

  // deliberate faults that the testbench checkers must catch
  bit        fault_data;
  bit        fault_grant;

  initial begin
    epoch = 0;
    if (!$value$plusargs("STUB_RETRY_PCT=%d", retry_pct)) retry_pct = 0;
    fault_data  = $test$plusargs("STUB_FAULT_DATA");
    fault_grant = $test$plusargs("STUB_FAULT_GRANT");
  end

  assign o_prdata  = (i_paddr == 12'h000) ? 32'h5448_0000 | 32'(SLICE_ID) : 32'h0;
  assign o_pready  = i_psel & i_penable;
  assign o_pslverr = 1'b0;
  assign o_irq     = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_req_q.delete();
      rx_rsp_q.delete();
      rx_dat_q.delete();
      tx_req_q.delete();
      tx_snp_q.delete();
      tx_rsp_q.delete();
      tx_dat_q.delete();
      foreach (tx_credits[i]) tx_credits[i] = 0;
      foreach (owed[i]) owed[i] = int'(LINK_RX_DEPTH);
      since_reset = 0;
      if (epoch % 2 == 0) epoch++;
      o_rx_req_lcrdv <= 1'b0;
      o_rx_rsp_lcrdv <= 1'b0;
      o_rx_dat_lcrdv <= 1'b0;
      o_tx_req_flitv <= 1'b0;
      o_tx_snp_flitv <= 1'b0;
      o_tx_rsp_flitv <= 1'b0;
      o_tx_dat_flitv <= 1'b0;
      o_tx_req_flit  <= '0;
      o_tx_snp_flit  <= '0;
      o_tx_rsp_flit  <= '0;
      o_tx_dat_flit  <= '0;
    end else begin
      if (epoch % 2 == 1) epoch++;
      since_reset++;
      if (i_rx_req_flitv) rx_req_q.push_back(req_flit_t'(i_rx_req_flit));
      if (i_rx_rsp_flitv) begin
        rx_rsp_q.push_back(rsp_flit_t'(i_rx_rsp_flit));
        owed[1]++;
      end
      if (i_rx_dat_flitv) begin
        rx_dat_q.push_back(dat_flit_t'(i_rx_dat_flit));
        owed[2]++;
      end
      tx_credits[0] += int'(i_tx_req_lcrdv);
      tx_credits[1] += int'(i_tx_snp_lcrdv);
      tx_credits[2] += int'(i_tx_rsp_lcrdv);
      tx_credits[3] += int'(i_tx_dat_lcrdv);

      o_rx_req_lcrdv <= 1'b0;
      o_rx_rsp_lcrdv <= 1'b0;
      o_rx_dat_lcrdv <= 1'b0;
      if (since_reset > longint'(SWEEP)) begin
        if (owed[0] > 0) begin
          o_rx_req_lcrdv <= 1'b1;
          owed[0]--;
        end
        if (owed[1] > 0) begin
          o_rx_rsp_lcrdv <= 1'b1;
          owed[1]--;
        end
        if (owed[2] > 0) begin
          o_rx_dat_lcrdv <= 1'b1;
          owed[2]--;
        end
      end

      o_tx_req_flitv <= 1'b0;
      o_tx_snp_flitv <= 1'b0;
      o_tx_rsp_flitv <= 1'b0;
      o_tx_dat_flitv <= 1'b0;
      if (tx_req_q.size() > 0 && tx_credits[0] > 0) begin
        o_tx_req_flitv <= 1'b1;
        o_tx_req_flit  <= tx_req_q.pop_front();
        tx_credits[0]--;
      end
      if (tx_snp_q.size() > 0 && tx_credits[1] > 0) begin
        o_tx_snp_flitv <= 1'b1;
        o_tx_snp_flit  <= tx_snp_q.pop_front();
        tx_credits[1]--;
      end
      if (tx_rsp_q.size() > 0 && tx_credits[2] > 0) begin
        o_tx_rsp_flitv <= 1'b1;
        o_tx_rsp_flit  <= tx_rsp_q.pop_front();
        tx_credits[2]--;
      end
      if (tx_dat_q.size() > 0 && tx_credits[3] > 0) begin
        o_tx_dat_flitv <= 1'b1;
        o_tx_dat_flit  <= tx_dat_q.pop_front();
        tx_credits[3]--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Message helpers
  // ---------------------------------------------------------------------------

  presence_t presence     [ line_addr_t];
  int        owner        [ line_addr_t];
  int        pending_retry[NUM_CLUSTERS] [NUM_QOS_CLASSES];
  int        next_dbid;

  function automatic int retries_waiting();
    int count = 0;
    foreach (pending_retry[c, k]) count += pending_retry[c][k];
    return count;
  endfunction
  dat_flit_t early_data[$];

  function automatic node_id_t sub_of(line_addr_t addr);
    return node_id_t'(int'(NODE_DDR_BASE) + int'(addr % NUM_DDR));
  endfunction

  function automatic void rsp(node_id_t tgt, txn_id_t txn_id, rsp_opcode_e opcode, txn_id_t dbid,
                              resp_state_e resp_state, resp_err_e err, qos_t qos);
    rsp_flit_t r;
    r          = '0;
    r.tgt_id   = tgt;
    r.src_id   = HOME;
    r.txn_id   = txn_id;
    r.opcode   = opcode;
    r.dbid     = dbid;
    r.resp     = resp_state;
    r.resp_err = err;
    r.qos      = qos;
    tx_rsp_q.push_back(r);
  endfunction

  function automatic void snoop(int target, txn_id_t txn_id, snp_opcode_e opcode, line_addr_t addr,
                                node_id_t fwd_nid, txn_id_t fwd_txn_id, qos_t qos);
    snp_flit_t s;
    s                = '0;
    s.tgt_id         = node_id_t'(target);
    s.src_id         = HOME;
    s.txn_id         = txn_id;
    s.fwd_nid        = fwd_nid;
    s.fwd_txn_id     = fwd_txn_id;
    s.opcode         = opcode;
    s.addr           = addr;
    s.do_not_goto_sd = (fwd_nid == '0 && fwd_txn_id == '0);
    s.qos            = qos;
    tx_snp_q.push_back(s);
  endfunction

  function automatic void comp_data(node_id_t tgt, txn_id_t txn_id, txn_id_t dbid,
                                    resp_state_e resp_state, line_data_t data, qos_t qos);
    dat_flit_t d;
    d          = '0;
    d.tgt_id   = tgt;
    d.src_id   = HOME;
    d.txn_id   = txn_id;
    d.home_nid = HOME;
    d.opcode   = DAT_COMP_DATA;
    d.resp     = resp_state;
    d.dbid     = dbid;
    d.qos      = qos;
    d.be       = '1;
    d.data     = data;
    tx_dat_q.push_back(d);
  endfunction

  function automatic void down_req(req_opcode_e opcode, line_addr_t addr, node_id_t return_nid,
                                   txn_id_t return_txn_id, logic dwt, qos_t qos);
    req_flit_t r;
    r               = '0;
    r.tgt_id        = sub_of(addr);
    r.src_id        = HOME;
    r.txn_id        = DOWN_TXN;
    r.return_nid    = return_nid;
    r.return_txn_id = return_txn_id;
    r.opcode        = opcode;
    r.size          = SIZE_64;
    r.addr          = {addr, 6'b0};
    r.exp_comp_ack  = return_nid != HOME;
    r.do_dwt        = dwt;
    r.qos           = qos;
    tx_req_q.push_back(r);
  endfunction

  // Next inbound response or data flit. Returns 0 after a reset.
  task automatic next_in(output logic is_dat, output rsp_flit_t r, output dat_flit_t d,
                         output logic ok);
    int     start_epoch;
    longint waited;
    start_epoch = epoch;
    waited      = 0;
    ok          = 1'b0;
    is_dat      = 1'b0;
    r           = '0;
    d           = '0;
    while (rx_rsp_q.size() == 0 && rx_dat_q.size() == 0) begin
      @(posedge i_clk);
      if (epoch != start_epoch) return;
      if (++waited > WAIT_BOUND)
        $fatal(1, "home stub: no inbound message within %0d cycles", WAIT_BOUND);
    end
    if (rx_rsp_q.size() > 0) r = rx_rsp_q.pop_front();
    else begin
      d      = rx_dat_q.pop_front();
      is_dat = 1'b1;
    end
    ok = 1'b1;
  endtask

  task automatic expect_rsp(rsp_opcode_e opcode, txn_id_t txn_id, output rsp_flit_t r,
                            output logic ok);
    logic      is_dat;
    dat_flit_t d;
    next_in(is_dat, r, d, ok);
    if (ok && (is_dat || r.opcode != opcode || r.txn_id != txn_id))
      $fatal(
          1,
          "home stub: expected response %0h TxnID %0h, got %s %0h TxnID %0h",
          opcode,
          txn_id,
          is_dat ? "data" : "response",
          is_dat ? d.opcode : r.opcode,
          is_dat ? d.txn_id : r.txn_id
      );
  endtask

  task automatic expect_dat(dat_opcode_e opcode, txn_id_t txn_id, output dat_flit_t d,
                            output logic ok);
    logic      is_dat;
    rsp_flit_t r;
    next_in(is_dat, r, d, ok);
    if (ok && (!is_dat || d.opcode != opcode || d.txn_id != txn_id))
      $fatal(
          1,
          "home stub: expected data %0h TxnID %0h, got %s %0h TxnID %0h",
          opcode,
          txn_id,
          is_dat ? "data" : "response",
          is_dat ? d.opcode : r.opcode,
          is_dat ? d.txn_id : r.txn_id
      );
  endtask

  // Memory read through the home, with its ReadReceipt in either order
  task automatic memory_read(line_addr_t addr, qos_t qos, output line_data_t data, output logic ok);
    logic      is_dat;
    rsp_flit_t r;
    dat_flit_t d;
    logic      got_data;
    logic      got_receipt;
    down_req(REQ_READ_NO_SNP, addr, HOME, '0, 1'b0, qos);
    got_data    = 1'b0;
    got_receipt = 1'b0;
    while (!(got_data && got_receipt)) begin
      next_in(is_dat, r, d, ok);
      if (!ok) return;
      if (is_dat && d.opcode == DAT_COMP_DATA && d.txn_id == DOWN_TXN) begin
        data     = d.data;
        got_data = 1'b1;
      end else if (!is_dat && r.opcode == RSP_READ_RECEIPT && r.txn_id == DOWN_TXN)
        got_receipt = 1'b1;
      else $fatal(1, "home stub: unexpected message during a memory read");
    end
  endtask

  task automatic write_down(line_addr_t addr, line_data_t data, qos_t qos, output logic ok);
    rsp_flit_t r;
    dat_flit_t d;
    down_req(REQ_WRITE_NO_SNP_FULL, addr, HOME, '0, 1'b0, qos);
    expect_rsp(RSP_DBID_RESP, DOWN_TXN, r, ok);
    if (!ok) return;
    d        = '0;
    d.tgt_id = sub_of(addr);
    d.src_id = HOME;
    d.txn_id = r.dbid;
    d.opcode = DAT_NON_COPY_BACK_WR_DATA;
    d.be     = '1;
    d.data   = data;
    if (fault_data) d.data[0] = ~d.data[0];
    d.qos = qos;
    tx_dat_q.push_back(d);
    expect_rsp(RSP_COMP, DOWN_TXN, r, ok);
  endtask

  // Snoop every cluster in the mask and gather the answers
  task automatic snoop_all(presence_t targets, snp_opcode_e opcode, line_addr_t addr, txn_id_t dbid,
                           qos_t qos, output logic dirty, output line_data_t data, output logic ok);
    int        count;
    logic      is_dat;
    rsp_flit_t r;
    dat_flit_t d;
    count = 0;
    dirty = 1'b0;
    ok    = 1'b1;
    for (int c = 0; c < int'(NUM_CLUSTERS); c++)
      if (targets[c]) begin
        snoop(c, dbid, opcode, addr, '0, '0, qos);
        count++;
      end
    while (count > 0) begin
      next_in(is_dat, r, d, ok);
      if (!ok) return;
      if (is_dat && d.opcode == DAT_NON_COPY_BACK_WR_DATA && d.txn_id == dbid) begin
        // write data may overtake the snoop answers
        early_data.push_back(d);
        continue;
      end
      if (is_dat && d.opcode == DAT_SNP_RESP_DATA && d.txn_id == dbid) begin
        if (d.resp inside {RESP_I_PD, RESP_SC_PD, RESP_UC_PD}) begin
          dirty = 1'b1;
          data  = d.data;
        end
      end else if (!(!is_dat && r.opcode == RSP_SNP_RESP && r.txn_id == dbid))
        $fatal(1, "home stub: unexpected message while gathering snoops");
      count--;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Flows
  // ---------------------------------------------------------------------------

  task automatic do_read(req_flit_t q, output logic ok);
    line_addr_t addr;
    int         r;
    presence_t  others;
    logic       has_owner;
    txn_id_t    k;
    line_data_t data;
    logic       dirty;
    logic       is_dat;
    rsp_flit_t  rr;
    dat_flit_t  dd;
    addr      = q.addr[PA_W-1:LINE_OFFSET_W];
    r         = int'(q.src_id);
    k         = txn_id_t'(next_dbid);
    others    = presence.exists(addr) ? presence[addr] & ~(presence_t'(1) << r) : '0;
    has_owner = owner.exists(addr) && owner[addr] >= 0 && owner[addr] != r;
    ok        = 1'b1;

    if (q.opcode == REQ_READ_SHARED && others != '0 && has_owner) begin
      snoop(owner[addr], k, SNP_SHARED_FWD, addr, q.src_id, q.txn_id, q.qos);
      next_in(is_dat, rr, dd, ok);
      if (!ok) return;
      if (!is_dat && rr.opcode == RSP_SNP_RESP_FWDED) begin
        expect_rsp(RSP_COMP_ACK, k, rr, ok);
      end else begin
        if (is_dat) begin
          data = dd.data;
          write_down(addr, data, q.qos, ok);
        end else memory_read(addr, q.qos, data, ok);
        if (!ok) return;
        comp_data(q.src_id, q.txn_id, k, RESP_SC, data, q.qos);
        expect_rsp(RSP_COMP_ACK, k, rr, ok);
      end
      presence[addr] |= presence_t'(1) << r;
      return;
    end

    if (q.opcode == REQ_READ_SHARED && others != '0) begin
      memory_read(addr, q.qos, data, ok);
      if (!ok) return;
      comp_data(q.src_id, q.txn_id, k, fault_grant ? RESP_UC : RESP_SC, data, q.qos);
      expect_rsp(RSP_COMP_ACK, k, rr, ok);
      presence[addr] |= presence_t'(1) << r;
      return;
    end

    // unique grant: snoop every other copy out first
    dirty = 1'b0;
    if (others != '0) snoop_all(others, SNP_UNIQUE, addr, k, q.qos, dirty, data, ok);
    if (!ok) return;
    if (dirty) begin
      comp_data(q.src_id, q.txn_id, k, RESP_UC_PD, data, q.qos);
      expect_rsp(RSP_COMP_ACK, k, rr, ok);
    end else begin
      logic got_ack;
      logic got_receipt;
      down_req(REQ_READ_NO_SNP, addr, q.src_id, q.txn_id, 1'b0, q.qos);
      got_ack     = 1'b0;
      got_receipt = 1'b0;
      while (!(got_ack && got_receipt)) begin
        next_in(is_dat, rr, dd, ok);
        if (!ok) return;
        if (!is_dat && rr.opcode == RSP_COMP_ACK && rr.txn_id == DOWN_TXN) got_ack = 1'b1;
        else if (!is_dat && rr.opcode == RSP_READ_RECEIPT && rr.txn_id == DOWN_TXN)
          got_receipt = 1'b1;
        else $fatal(1, "home stub: unexpected message during a DMT read");
      end
    end
    presence[addr] = presence_t'(1) << r;
    owner[addr]    = r;
  endtask

  task automatic do_write_unique(req_flit_t q, output logic ok);
    line_addr_t addr;
    int         r;
    presence_t  others;
    txn_id_t    k;
    line_data_t data;
    line_data_t snoop_data;
    logic       dirty;
    rsp_flit_t  rr;
    dat_flit_t  dd;
    addr   = q.addr[PA_W-1:LINE_OFFSET_W];
    r      = int'(q.src_id);
    k      = txn_id_t'(next_dbid);
    others = presence.exists(addr) ? presence[addr] & ~(presence_t'(1) << r) : '0;
    ok     = 1'b1;
    if (others == '0) begin
      down_req(REQ_WRITE_NO_SNP_FULL, addr, q.src_id, q.txn_id, 1'b1, q.qos);
      expect_rsp(RSP_COMP, DOWN_TXN, rr, ok);
      if (!ok) return;
      rsp(q.src_id, q.txn_id, RSP_COMP, k, RESP_I, RESP_ERR_OK, q.qos);
    end else begin
      rsp(q.src_id, q.txn_id, RSP_DBID_RESP, k, RESP_I, RESP_ERR_OK, q.qos);
      snoop_all(others, SNP_CLEAN_INVALID, addr, k, q.qos, dirty, snoop_data, ok);
      if (!ok) return;
      rsp(q.src_id, q.txn_id, RSP_COMP, k, RESP_I, RESP_ERR_OK, q.qos);
      if (early_data.size() > 0) dd = early_data.pop_front();
      else expect_dat(DAT_NON_COPY_BACK_WR_DATA, k, dd, ok);
      if (!ok) return;
      data = dd.data;
      write_down(addr, data, q.qos, ok);
      if (!ok) return;
    end
    if (q.exp_comp_ack) expect_rsp(RSP_COMP_ACK, k, rr, ok);
    presence.delete(addr);
    owner.delete(addr);
  endtask

  task automatic do_copy_back(req_flit_t q, output logic ok);
    line_addr_t addr;
    int         r;
    txn_id_t    k;
    dat_flit_t  dd;
    addr = q.addr[PA_W-1:LINE_OFFSET_W];
    r    = int'(q.src_id);
    k    = txn_id_t'(next_dbid);
    rsp(q.src_id, q.txn_id, RSP_COMP_DBID_RESP, k, RESP_I, RESP_ERR_OK, q.qos);
    expect_dat(DAT_COPY_BACK_WR_DATA, k, dd, ok);
    if (!ok) return;
    if (!(presence.exists(addr) && presence[addr][r]) && (dd.resp != RESP_I || dd.be != '0))
      $fatal(1, "home stub: copy-back data from an unlisted cluster");
    if (dd.resp inside {RESP_UC_PD, RESP_SD_PD}) write_down(addr, dd.data, q.qos, ok);
    if (presence.exists(addr)) presence[addr][r] = 1'b0;
    if (owner.exists(addr) && owner[addr] == r) owner[addr] = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Request loop
  // ---------------------------------------------------------------------------

  initial begin
    req_flit_t q;
    logic      ok;
    rsp_flit_t rr;
    dat_flit_t dd;
    next_dbid = 0;
    forever begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        presence.delete();
        owner.delete();
        foreach (pending_retry[c, k]) pending_retry[c][k] = 0;
        continue;
      end
      // grant one waiting retry ahead of new requests
      if (retries_waiting() > 0) begin
        int granted;
        granted = 0;
        for (int c = 0; c < int'(NUM_CLUSTERS); c++)
        for (int k = 0; k < int'(NUM_QOS_CLASSES); k++)
        if (granted == 0 && pending_retry[c][k] > 0) begin
          rsp(node_id_t'(c), '0, RSP_PCRD_GRANT, '0, RESP_I, RESP_ERR_OK, qos_t'(k << 2));
          pending_retry[c][k]--;
          granted = 1;
        end
      end
      if (rx_req_q.size() == 0) continue;
      q = rx_req_q.pop_front();
      owed[0]++;
      next_dbid = (next_dbid + 1) % NUM_TRACKERS;

      if (!is_cluster(q.src_id)) begin
        if (has_write_data(q.opcode)) begin
          rsp(q.src_id, q.txn_id, RSP_COMP_DBID_RESP, ERR_DBID, RESP_I, RESP_ERR_NDERR, q.qos);
          expect_dat(DAT_NON_COPY_BACK_WR_DATA, ERR_DBID, dd, ok);
        end else rsp(q.src_id, q.txn_id, RSP_COMP, '0, RESP_I, RESP_ERR_NDERR, q.qos);
        continue;
      end
      if (q.allow_retry && retry_pct > 0 && $urandom_range(99, 0) < retry_pct) begin
        rsp(q.src_id, q.txn_id, RSP_RETRY_ACK, '0, RESP_I, RESP_ERR_OK, q.qos);
        pending_retry[q.src_id][q.qos[3:2]]++;
        continue;
      end

      case (q.opcode)
        REQ_READ_SHARED, REQ_READ_UNIQUE: do_read(q, ok);
        REQ_WRITE_UNIQUE_FULL: do_write_unique(q, ok);
        REQ_WRITE_BACK_FULL, REQ_WRITE_EVICT_FULL: do_copy_back(q, ok);
        REQ_EVICT: begin
          line_addr_t addr;
          addr = q.addr[PA_W-1:LINE_OFFSET_W];
          rsp(q.src_id, q.txn_id, RSP_COMP, txn_id_t'(next_dbid), RESP_I, RESP_ERR_OK, q.qos);
          if (presence.exists(addr)) presence[addr][q.src_id] = 1'b0;
          if (owner.exists(addr) && owner[addr] == int'(q.src_id)) owner[addr] = -1;
        end
        default: $fatal(1, "home stub: opcode %0h not modelled", q.opcode);
      endcase
    end
  end

endmodule
