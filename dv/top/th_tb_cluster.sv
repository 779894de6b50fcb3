// =============================================================================
// th_tb_cluster.sv : cluster cache models for all 32 clusters
// =============================================================================

module th_tb_cluster
  import th_pkg::*;
  import th_ref_pkg::*;
#(
    parameter int unsigned HOME_NODE = 32
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle,

    // to the mesh
    output logic                  o_req_valid[NUM_CLUSTERS],
    output logic [REQ_FLIT_W-1:0] o_req_flit [NUM_CLUSTERS],
    output logic                  o_rsp_valid[NUM_CLUSTERS],
    output logic [RSP_FLIT_W-1:0] o_rsp_flit [NUM_CLUSTERS],
    output logic                  o_dat_valid[NUM_CLUSTERS],
    output logic [DAT_FLIT_W-1:0] o_dat_flit [NUM_CLUSTERS],

    // from the mesh
    input logic                    i_snp_valid[NUM_CLUSTERS],
    input logic   [SNP_FLIT_W-1:0] i_snp_flit [NUM_CLUSTERS],
    input longint                  i_snp_time [NUM_CLUSTERS],
    input logic                    i_rsp_valid[NUM_CLUSTERS],
    input logic   [RSP_FLIT_W-1:0] i_rsp_flit [NUM_CLUSTERS],
    input longint                  i_rsp_time [NUM_CLUSTERS],
    input logic                    i_dat_valid[NUM_CLUSTERS],
    input logic   [DAT_FLIT_W-1:0] i_dat_flit [NUM_CLUSTERS],
    input longint                  i_dat_time [NUM_CLUSTERS]
);

  localparam int unsigned MAX_TXN = 64;
  localparam node_id_t HOME = node_id_t'(HOME_NODE);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  // Loops over clusters use a variable bound, so Verilator keeps them rolled.
  int     num_clusters = NUM_CLUSTERS;
  int     max_txn = MAX_TXN;
  int     cache_lines;
  int     max_outstanding;
  bit     silent_evict;
  bit     write_comp_ack;
  longint completion_bound;
  bit     check_do_not_goto_sd;

  initial begin
    if (!$value$plusargs("CACHE_LINES=%d", cache_lines)) cache_lines = 16;
    if (!$value$plusargs("MAX_OUT=%d", max_outstanding)) max_outstanding = 8;
    if (!$value$plusargs("SILENT_EVICT=%d", silent_evict)) silent_evict = 1'b1;
    if (!$value$plusargs("WU_COMP_ACK=%d", write_comp_ack)) write_comp_ack = 1'b0;
    if (!$value$plusargs("COMPLETION_BOUND=%d", completion_bound)) completion_bound = 20000;
    if (max_outstanding > int'(MAX_TXN)) max_outstanding = MAX_TXN;
    check_do_not_goto_sd = !$test$plusargs("NO_DNGSD_CHECK");
  end

  // ---------------------------------------------------------------------------
  // Cache, transactions and queues
  // ---------------------------------------------------------------------------

  typedef struct {
    bit         active;
    cmd_kind_e  kind;
    req_flit_t  req;
    line_addr_t addr;
    bit         retried;
    bit         got_data;
    bit         got_comp;
    bit         got_dbid;
    bit         data_sent;
    bit         fill;
    longint     t_first;
    longint     t_comp;
    line_t      wdata;
    int         version;
  } txn_t;

  cstate_e    state                [NUM_CLUSTERS] [    line_addr_t];
  line_t      image                [NUM_CLUSTERS] [    line_addr_t];
  longint     last_use             [NUM_CLUSTERS] [    line_addr_t];
  int         busy                 [NUM_CLUSTERS] [    line_addr_t];
  txn_t       txn                  [NUM_CLUSTERS] [        MAX_TXN];
  int         active_txns          [NUM_CLUSTERS];
  int         fills                [NUM_CLUSTERS];
  int         grants               [NUM_CLUSTERS] [NUM_QOS_CLASSES];
  int         retry_q              [NUM_CLUSTERS] [NUM_QOS_CLASSES] [$];
  cmd_t       cmd_q                [NUM_CLUSTERS] [              $];
  longint     delay_until          [NUM_CLUSTERS];
  req_flit_t  req_q                [NUM_CLUSTERS] [              $];
  rsp_flit_t  rsp_q                [NUM_CLUSTERS] [              $];
  dat_flit_t  dat_q                [NUM_CLUSTERS] [              $];

  // statistics
  longint     requests_sent;
  longint     requests_done;
  longint     requests_dropped = 0;
  longint     retries_dropped = 0;
  longint     retries_seen;
  longint     grants_seen;
  longint     snoops_seen;
  longint     forwards_sent;
  longint     local_hits;
  longint     worst_latency;
  int         worst_latency_op;
  longint     op_done              [  cmd_kind_e];

  // random stream
  longint     random_left;
  line_addr_t random_pool          [           $];
  int         pct_write_unique;
  int         pct_read_unique;
  int         pct_store;
  int         pct_write_back;
  int         pct_evict;
  qos_t       random_qos;

  // source and grant of the last CompData, for directed path checks
  node_id_t   last_data_src        [NUM_CLUSTERS];
  cstate_e    last_grant           [NUM_CLUSTERS];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic void fail(int c, string msg);
    $fatal(1, "cluster %0d at cycle %0d: %s", c, i_cycle, msg);
  endfunction

  function automatic cstate_e line_state(int c, line_addr_t addr);
    if (!state[c].exists(addr)) return CS_I;
    return state[c][addr];
  endfunction

  function automatic logic line_busy(int c, line_addr_t addr);
    return busy[c].exists(addr);
  endfunction

  function automatic void set_line(int c, line_addr_t addr, cstate_e new_state, line_t data);
    if (new_state == CS_I) begin
      state[c].delete(addr);
      image[c].delete(addr);
      last_use[c].delete(addr);
    end else begin
      state[c][addr]    = new_state;
      image[c][addr]    = data;
      last_use[c][addr] = i_cycle;
    end
    set_state(addr, c, new_state);
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [1:0] qos_class(qos_t qos);
    return qos[3:2];
  endfunction

  function automatic int free_txn(int c);
    for (int i = 0; i < max_outstanding; i++) if (!txn[c][i].active) return i;
    return -1;
  endfunction

  function automatic req_flit_t make_req(int c, int idx, req_opcode_e opcode, line_addr_t addr,
                                         qos_t qos, pgroup_t pgroup, logic exp_comp_ack);
    /*verilator no_inline_task*/
    req_flit_t r;
    r               = '0;
    r.tgt_id        = HOME;
    r.src_id        = node_id_t'(c);
    r.txn_id        = txn_id_t'(idx);
    r.opcode        = opcode;
    r.size          = SIZE_64;
    r.addr          = {addr, 6'b0};
    r.snp_attr      = 1'b1;
    r.allow_retry   = 1'b1;
    r.exp_comp_ack  = exp_comp_ack;
    r.mem_cacheable = 1'b1;
    r.mem_allocate  = 1'b1;
    r.mem_ewa       = 1'b1;
    r.lpid          = {cluster_t'(c), 1'b0};
    r.qos           = qos;
    r.pgroup        = pgroup;
    return r;
  endfunction

  function automatic rsp_flit_t make_rsp(int c, node_id_t tgt, txn_id_t txn_id, rsp_opcode_e opcode,
                                         resp_state_e resp, qos_t qos);
    /*verilator no_inline_task*/
    rsp_flit_t r;
    r        = '0;
    r.tgt_id = tgt;
    r.src_id = node_id_t'(c);
    r.txn_id = txn_id;
    r.opcode = opcode;
    r.resp   = resp;
    r.qos    = qos;
    return r;
  endfunction

  function automatic dat_flit_t make_dat(int c, node_id_t tgt, txn_id_t txn_id, dat_opcode_e opcode,
                                         resp_state_e resp, line_t data, line_be_t be, qos_t qos);
    /*verilator no_inline_task*/
    dat_flit_t d;
    d          = '0;
    d.tgt_id   = tgt;
    d.src_id   = node_id_t'(c);
    d.txn_id   = txn_id;
    d.home_nid = HOME;
    d.opcode   = opcode;
    d.resp     = resp;
    d.qos      = qos;
    d.be       = be;
    d.data     = data;
    return d;
  endfunction

  // Resp field of a snoop response for a state that is kept
  function automatic resp_state_e kept_resp(cstate_e s);
    /*verilator no_inline_task*/
    case (s)
      CS_UC, CS_UD: return RESP_UC;
      CS_SC:        return RESP_SC;
      CS_SD:        return RESP_SD;
      default:      return RESP_I;
    endcase
  endfunction

  // Resp field of copy-back data for the state held when it is sent
  function automatic resp_state_e copy_back_resp(cstate_e s);
    /*verilator no_inline_task*/
    case (s)
      CS_UD:   return RESP_UC_PD;
      CS_SD:   return RESP_SD_PD;
      CS_UC:   return RESP_UC;
      CS_SC:   return RESP_SC;
      default: return RESP_I;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Transaction completion
  // ---------------------------------------------------------------------------

  function automatic void finish_txn(int c, int idx);
    longint latency;
    latency = i_cycle - txn[c][idx].t_first;
    if (latency > worst_latency) begin
      worst_latency    = latency;
      worst_latency_op = int'(txn[c][idx].req.opcode);
    end
    if (!op_done.exists(txn[c][idx].kind)) op_done[txn[c][idx].kind] = 0;
    op_done[txn[c][idx].kind]++;
    if (txn[c][idx].fill) fills[c]--;
    busy[c].delete(txn[c][idx].addr);
    txn[c][idx].active = 1'b0;
    active_txns[c]--;
    requests_done++;
  endfunction

  function automatic void send_request(int c, int idx, cmd_kind_e kind, req_opcode_e opcode,
                                       line_addr_t addr, qos_t qos, pgroup_t pgroup,
                                       logic exp_comp_ack);
    txn[c][idx].retried   = 1'b0;
    txn[c][idx].got_data  = 1'b0;
    txn[c][idx].got_comp  = 1'b0;
    txn[c][idx].got_dbid  = 1'b0;
    txn[c][idx].data_sent = 1'b0;
    txn[c][idx].fill      = 1'b0;
    txn[c][idx].wdata     = '0;
    txn[c][idx].active    = 1'b1;
    txn[c][idx].kind      = kind;
    txn[c][idx].addr      = addr;
    txn[c][idx].req       = make_req(c, idx, opcode, addr, qos, pgroup, exp_comp_ack);
    txn[c][idx].t_first   = i_cycle;
    txn[c][idx].version   = -1;
    txn[c][idx].t_comp    = -1;
    busy[c][addr]         = idx;
    active_txns[c]++;
    requests_sent++;
    if (random_left > 0) random_left--;
    req_q[c].push_back(txn[c][idx].req);
  endfunction

  // ---------------------------------------------------------------------------
  // Snoops
  // ---------------------------------------------------------------------------

  function automatic void handle_snoop(int c, snp_flit_t f);
    line_addr_t  addr;
    cstate_e     s;
    cstate_e     next;
    line_t       data;
    logic        copy_back;
    logic        forward;
    resp_state_e resp;
    resp_state_e fwd_resp;
    logic        with_data;
    rsp_opcode_e rsp_opcode;

    addr = f.addr;
    s    = line_state(c, addr);
    data = state[c].exists(addr) ? image[c][addr] : '0;
    snoops_seen++;

    if (f.src_id != HOME || f.tgt_id != node_id_t'(c))
      fail(c, $sformatf("snoop with source %0d target %0d", f.src_id, f.tgt_id));
    if (f.ret_to_src) fail(c, "snoop with RetToSrc set");

    copy_back = line_busy(c, addr) &&
        txn[c][busy[c][addr]].kind inside {CMD_WRITE_BACK_FULL, CMD_WRITE_EVICT_FULL};
    forward   = f.opcode inside {SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_ONCE_FWD,
                                 SNP_NOT_SHARED_DIRTY_FWD, SNP_UNIQUE_FWD};
    if (!forward && !f.do_not_goto_sd && check_do_not_goto_sd)
      fail(c, $sformatf("snoop %0h without DoNotGoToSD", f.opcode));
    if (forward && (!is_cluster(f.fwd_nid) || f.fwd_nid == node_id_t'(c)))
      fail(c, $sformatf("forwarding snoop names requester %0d", f.fwd_nid));

    next       = s;
    with_data  = 1'b0;
    resp       = RESP_I;
    fwd_resp   = RESP_I;
    rsp_opcode = RSP_SNP_RESP;

    if (copy_back) begin
      // a copy-back in flight answers as if the line were already gone
      with_data = cs_dirty(s);
      resp      = with_data ? RESP_I_PD : RESP_I;
      next      = CS_I;
    end else begin
      case (f.opcode)
        SNP_SHARED, SNP_CLEAN, SNP_NOT_SHARED_DIRTY: begin
          if (s != CS_I) begin
            with_data = cs_dirty(s);
            resp      = with_data ? RESP_SC_PD : RESP_SC;
            next      = CS_SC;
          end
        end
        SNP_ONCE: begin
          with_data = cs_dirty(s);
          resp      = kept_resp(s);
        end
        SNP_UNIQUE, SNP_CLEAN_INVALID: begin
          with_data = cs_dirty(s);
          resp      = with_data ? RESP_I_PD : RESP_I;
          next      = CS_I;
        end
        SNP_MAKE_INVALID: next = CS_I;
        SNP_CLEAN_SHARED: begin
          with_data = cs_dirty(s);
          case (s)
            CS_UD: begin
              resp = RESP_UC_PD;
              next = CS_UC;
            end
            CS_SD: begin
              resp = RESP_SC_PD;
              next = CS_SC;
            end
            default: resp = kept_resp(s);
          endcase
        end
        SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_NOT_SHARED_DIRTY_FWD: begin
          if (s != CS_I) begin
            next = cs_dirty(s) ? CS_SD : CS_SC;
            dat_q[c].push_back(
                make_dat(c, f.fwd_nid, f.fwd_txn_id, DAT_COMP_DATA, RESP_SC, data, '1, f.qos));
            dat_q[c][$].dbid     = f.txn_id;
            dat_q[c][$].home_nid = f.src_id;
            rsp_opcode           = RSP_SNP_RESP_FWDED;
            resp                 = (next == CS_SD) ? RESP_SD : RESP_SC;
            fwd_resp             = RESP_SC;
          end
        end
        SNP_ONCE_FWD: begin
          if (s != CS_I) begin
            dat_q[c].push_back(make_dat(
                               c, f.fwd_nid, f.fwd_txn_id, DAT_COMP_DATA, RESP_I, data, '1, f.qos));
            dat_q[c][$].dbid     = f.txn_id;
            dat_q[c][$].home_nid = f.src_id;
            rsp_opcode           = RSP_SNP_RESP_FWDED;
            resp                 = kept_resp(s);
            fwd_resp             = RESP_I;
          end
        end
        SNP_UNIQUE_FWD: begin
          if (s != CS_I) begin
            fwd_resp = cs_dirty(s) ? RESP_UC_PD : RESP_UC;
            dat_q[c].push_back(
                make_dat(c, f.fwd_nid, f.fwd_txn_id, DAT_COMP_DATA, fwd_resp, data, '1, f.qos));
            dat_q[c][$].dbid     = f.txn_id;
            dat_q[c][$].home_nid = f.src_id;
            rsp_opcode           = RSP_SNP_RESP_FWDED;
            resp                 = RESP_I;
            next                 = CS_I;
          end
        end
        SNP_STASH_UNIQUE, SNP_STASH_SHARED: resp = kept_resp(s);
        default: fail(c, $sformatf("snoop opcode %0h is never sent", f.opcode));
      endcase
    end

    if (rsp_opcode == RSP_SNP_RESP_FWDED) forwards_sent++;
    if (with_data) begin
      dat_q[c].push_back(make_dat(c, f.src_id, f.txn_id, DAT_SNP_RESP_DATA, resp, data, '1, f.qos));
    end else begin
      rsp_q[c].push_back(make_rsp(c, f.src_id, f.txn_id, rsp_opcode, resp, f.qos));
      rsp_q[c][$].fwd_state = fwd_resp;
    end
    if (next != s) set_line(c, addr, next, data);
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  function automatic void send_write_data(int c, int idx, node_id_t tgt, txn_id_t dbid);
    line_addr_t addr;
    addr = txn[c][idx].addr;
    if (txn[c][idx].data_sent) fail(c, "second DBID for one write");
    if (txn[c][idx].kind inside {CMD_WRITE_BACK_FULL, CMD_WRITE_EVICT_FULL}) begin
      cstate_e s;
      s = line_state(c, addr);
      dat_q[c].push_back(make_dat(
                         c,
                         tgt,
                         dbid,
                         DAT_COPY_BACK_WR_DATA,
                         copy_back_resp(
                             s
                         ),
                         (s == CS_I) ? '0 : image[c][addr],
                         (s == CS_I) ? '0 : '1,
                         txn[c][idx].req.qos
                         ));
      if (s != CS_I) set_line(c, addr, CS_I, '0);
    end else begin
      dat_q[c].push_back(make_dat(
                         c,
                         tgt,
                         dbid,
                         DAT_NON_COPY_BACK_WR_DATA,
                         RESP_I,
                         txn[c][idx].wdata,
                         '1,
                         txn[c][idx].req.qos
                         ));
      txn[c][idx].version = begin_write(addr, c, txn[c][idx].wdata, i_cycle);
      if (txn[c][idx].t_comp >= 0) order_write(txn[c][idx].version, txn[c][idx].t_comp);
    end
    txn[c][idx].data_sent = 1'b1;
  endfunction

  function automatic void try_finish_write(int c, int idx);
    if (txn[c][idx].got_comp && txn[c][idx].data_sent) begin
      if (txn[c][idx].req.exp_comp_ack)
        rsp_q[c].push_back(
            make_rsp(c, HOME, txn[c][idx].req.txn_id, RSP_COMP_ACK, RESP_I, txn[c][idx].req.qos));
      finish_txn(c, idx);
    end
  endfunction

  function automatic void handle_rsp(int c, rsp_flit_t f, longint sent);
    int         idx;
    logic [1:0] cls;
    if (f.tgt_id != node_id_t'(c)) fail(c, $sformatf("response for node %0d", f.tgt_id));

    if (f.opcode == RSP_PCRD_GRANT) begin
      cls = qos_class(f.qos);
      grants_seen++;
      if (f.src_id != HOME) fail(c, "PCrdGrant not from the slice");
      if (f.pcrd_type != 1'b0 || f.txn_id != '0 || f.qos[1:0] != 2'b00) fail(c, "PCrdGrant fields");
      if (retry_q[c][cls].size() <= grants[c][cls])
        fail(c, $sformatf("PCrdGrant for class %0d with no retried request waiting", cls));
      grants[c][cls]++;
      return;
    end

    idx = int'(f.txn_id);
    if (idx >= int'(MAX_TXN) || !txn[c][idx].active)
      fail(c, $sformatf("unexpected response %0h for TxnID %0d", f.opcode, f.txn_id));
    if (f.resp_err != RESP_ERR_OK)
      fail(c, $sformatf("response %0h with RespErr %0d", f.opcode, f.resp_err));

    case (f.opcode)
      RSP_RETRY_ACK: begin
        if (f.src_id != HOME) fail(c, "RetryAck not from the slice");
        if (!txn[c][idx].req.allow_retry || txn[c][idx].got_comp || txn[c][idx].got_dbid ||
            txn[c][idx].got_data)
          fail(c, "RetryAck for a request that cannot be retried");
        if (f.qos != txn[c][idx].req.qos) fail(c, "RetryAck QoS differs from the request");
        txn[c][idx].retried = 1'b1;
        retries_seen++;
        retry_q[c][qos_class(txn[c][idx].req.qos)].push_back(idx);
      end
      RSP_COMP_DBID_RESP: begin
        if (f.src_id != HOME) fail(c, "CompDBIDResp not from the slice");
        if (txn[c][idx].got_comp || txn[c][idx].got_dbid) fail(c, "second CompDBIDResp");
        if (!(txn[c][idx].kind inside {CMD_WRITE_BACK_FULL, CMD_WRITE_EVICT_FULL,
                                       CMD_WRITE_UNIQUE_FULL}))
          fail(c, "CompDBIDResp for a read");
        txn[c][idx].got_comp = 1'b1;
        txn[c][idx].got_dbid = 1'b1;
        txn[c][idx].t_comp   = sent;
        send_write_data(c, idx, f.src_id, f.dbid);
        try_finish_write(c, idx);
      end
      RSP_DBID_RESP: begin
        if (txn[c][idx].kind != CMD_WRITE_UNIQUE_FULL)
          fail(c, "DBIDResp for a non-immediate write");
        if (txn[c][idx].got_dbid) fail(c, "second DBIDResp");
        if (f.src_id != HOME && !is_subordinate(f.src_id))
          fail(c, $sformatf("DBIDResp from node %0d", f.src_id));
        txn[c][idx].got_dbid = 1'b1;
        send_write_data(c, idx, f.src_id, f.dbid);
        try_finish_write(c, idx);
      end
      RSP_COMP: begin
        if (f.src_id != HOME) fail(c, "Comp not from the slice");
        if (txn[c][idx].got_comp) fail(c, "second Comp");
        case (txn[c][idx].kind)
          CMD_WRITE_UNIQUE_FULL: begin
            txn[c][idx].got_comp = 1'b1;
            txn[c][idx].t_comp   = sent;
            if (txn[c][idx].version >= 0) order_write(txn[c][idx].version, sent);
            try_finish_write(c, idx);
          end
          CMD_EVICT: begin
            if (f.resp != RESP_I) fail(c, "Evict answered with a state other than I");
            finish_txn(c, idx);
          end
          default: fail(c, "Comp for a read or copy-back");
        endcase
      end
      default: fail(c, $sformatf("response opcode %0h is not part of this flow", f.opcode));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------

  function automatic void handle_dat(int c, dat_flit_t f);
    int      idx;
    cstate_e next;
    int      version;
    if (f.tgt_id != node_id_t'(c)) fail(c, $sformatf("data for node %0d", f.tgt_id));
    idx = int'(f.txn_id);
    if (idx >= int'(MAX_TXN) || !txn[c][idx].active)
      fail(c, $sformatf("unexpected data %0h for TxnID %0d", f.opcode, f.txn_id));
    if (f.opcode != DAT_COMP_DATA)
      fail(c, $sformatf("data opcode %0h is not part of this flow", f.opcode));
    if (!(txn[c][idx].kind inside {CMD_READ_SHARED, CMD_READ_UNIQUE}))
      fail(c, "CompData for a write");
    if (txn[c][idx].got_data) fail(c, "second CompData");
    if (f.home_nid != HOME) fail(c, $sformatf("CompData HomeNID %0d", f.home_nid));
    if (f.resp_err != RESP_ERR_OK) fail(c, $sformatf("CompData RespErr %0d", f.resp_err));
    if (f.poison != '0) fail(c, "CompData poisoned");
    if (f.be != '1) fail(c, "CompData without every byte enabled");

    // source rules: slice, DMT subordinate or DCT owner
    if (f.src_id == HOME) begin
      if (f.dbid >= MEM_TXN_BASE) fail(c, "CompData from the slice with a downstream DBID");
    end else if (is_subordinate(f.src_id)) begin
      if (f.dbid < MEM_TXN_BASE || f.dbid > 8'hBF) fail(c, "DMT CompData DBID out of range");
      if (f.resp != RESP_UC) fail(c, "DMT CompData with a grant other than UC");
    end else if (is_cluster(f.src_id)) begin
      if (f.src_id == node_id_t'(c)) fail(c, "CompData from itself");
      if (f.dbid >= MEM_TXN_BASE) fail(c, "DCT CompData DBID out of range");
    end else begin
      fail(c, $sformatf("CompData from node %0d", f.src_id));
    end

    case (f.resp)
      RESP_UC:    next = CS_UC;
      RESP_UC_PD: next = CS_UD;
      RESP_SC:    next = CS_SC;
      default:    next = CS_I;
    endcase
    if (txn[c][idx].kind == CMD_READ_SHARED && !(next inside {CS_UC, CS_SC}))
      fail(c, $sformatf("ReadShared granted Resp %0d", f.resp));
    if (txn[c][idx].kind == CMD_READ_UNIQUE && !(next inside {CS_UC, CS_UD}))
      fail(c, $sformatf("ReadUnique granted Resp %0d", f.resp));

    version = check_read(txn[c][idx].addr, c, f.data, txn[c][idx].t_first, i_cycle);
    if (version < 0)
      fail(c, $sformatf("read data mismatch on line %h: %s", txn[c][idx].addr, last_error));

    txn[c][idx].got_data = 1'b1;
    last_data_src[c]     = f.src_id;
    last_grant[c]        = next;
    set_line(c, txn[c][idx].addr, next, f.data);
    rsp_q[c].push_back(make_rsp(c, HOME, f.dbid, RSP_COMP_ACK, RESP_I, txn[c][idx].req.qos));
    finish_txn(c, idx);
  endfunction

  // ---------------------------------------------------------------------------
  // Command issue
  // ---------------------------------------------------------------------------

  // Free a cache slot for a fill. Returns 1 when a slot is free now.
  function automatic logic make_room(int c, qos_t qos);
    line_addr_t victim;
    longint     oldest;
    logic       found;
    int         idx;
    if (state[c].num() + fills[c] < cache_lines) return 1'b1;
    found  = 1'b0;
    oldest = 0;
    foreach (state[c][addr]) begin
      if (!line_busy(c, addr) && (!found || last_use[c][addr] < oldest)) begin
        victim = addr;
        oldest = last_use[c][addr];
        found  = 1'b1;
      end
    end
    if (!found) return 1'b0;
    if (!cs_dirty(state[c][victim]) && silent_evict) begin
      set_line(c, victim, CS_I, '0);
      return 1'b1;
    end
    idx = free_txn(c);
    if (idx < 0) return 1'b0;
    if (cs_dirty(state[c][victim]))
      send_request(c, idx, CMD_WRITE_BACK_FULL, REQ_WRITE_BACK_FULL, victim, qos, '0, 1'b0);
    else begin
      set_line(c, victim, CS_I, '0);
      send_request(c, idx, CMD_EVICT, REQ_EVICT, victim, qos, '0, 1'b0);
    end
    return 1'b0;
  endfunction

  function automatic void local_store(int c, line_addr_t addr);
    line_t data;
    int    count;
    data  = image[c][addr];
    count = $urandom_range(8, 1);
    for (int i = 0; i < count; i++) data[8*$urandom_range(63, 0)+:8] = 8'($urandom());
    if (data == image[c][addr]) data[7:0] = ~data[7:0];
    set_line(c, addr, CS_UD, data);
    apply_store(addr, c, data, i_cycle);
  endfunction

  // Returns 1 when the command has been consumed.
  function automatic logic issue(int c, cmd_t cmd);
    cstate_e s;
    int      idx;
    s = line_state(c, cmd.addr);
    if (cmd.kind == CMD_DELAY) begin
      if (delay_until[c] < 0) delay_until[c] = i_cycle + cmd.delay;
      if (i_cycle < delay_until[c]) return 1'b0;
      delay_until[c] = -1;
      return 1'b1;
    end
    if (line_busy(c, cmd.addr)) return 1'b0;
    idx = free_txn(c);
    case (cmd.kind)
      CMD_READ_SHARED, CMD_READ_UNIQUE: begin
        if (s != CS_I && (cmd.kind == CMD_READ_SHARED || cs_unique(s))) begin
          check_local(cmd.addr, c, image[c][cmd.addr]);
          if (model_errors > 0) fail(c, last_error);
          last_use[c][cmd.addr] = i_cycle;
          local_hits++;
          return 1'b1;
        end
        if (idx < 0) return 1'b0;
        if (s == CS_I) begin
          if (!make_room(c, cmd.qos)) return 1'b0;
          idx = free_txn(c);
          if (idx < 0) return 1'b0;
        end
        send_request(c, idx, cmd.kind,
                     (cmd.kind == CMD_READ_SHARED) ? REQ_READ_SHARED : REQ_READ_UNIQUE, cmd.addr,
                     cmd.qos, cmd.pgroup, 1'b1);
        if (s == CS_I) begin
          txn[c][idx].fill = 1'b1;
          fills[c]++;
        end
        return 1'b1;
      end
      CMD_WRITE_UNIQUE_FULL: begin
        if (idx < 0) return 1'b0;
        if (cs_dirty(s)) return 1'b1;
        if (s != CS_I) set_line(c, cmd.addr, CS_I, '0);
        send_request(c, idx, cmd.kind, REQ_WRITE_UNIQUE_FULL, cmd.addr, cmd.qos, cmd.pgroup,
                     cmd.exp_comp_ack | write_comp_ack);
        txn[c][idx].wdata = random_line();
        return 1'b1;
      end
      CMD_WRITE_BACK_FULL, CMD_EVICT: begin
        if (!cs_valid(s)) return 1'b1;
        if (!cs_dirty(s) && cmd.kind == CMD_EVICT && silent_evict) begin
          set_line(c, cmd.addr, CS_I, '0);
          return 1'b1;
        end
        if (!cs_dirty(s) && cmd.kind == CMD_WRITE_BACK_FULL) return 1'b1;
        if (idx < 0) return 1'b0;
        if (cs_dirty(s))
          send_request(c, idx, CMD_WRITE_BACK_FULL, REQ_WRITE_BACK_FULL, cmd.addr, cmd.qos,
                       cmd.pgroup, 1'b0);
        else begin
          set_line(c, cmd.addr, CS_I, '0);
          send_request(c, idx, CMD_EVICT, REQ_EVICT, cmd.addr, cmd.qos, cmd.pgroup, 1'b0);
        end
        return 1'b1;
      end
      CMD_WRITE_EVICT_FULL: begin
        if (!cs_valid(s)) return 1'b1;
        if (idx < 0) return 1'b0;
        send_request(c, idx, CMD_WRITE_EVICT_FULL, cs_dirty(s
                     ) ? REQ_WRITE_BACK_FULL : REQ_WRITE_EVICT_FULL, cmd.addr, cmd.qos, cmd.pgroup,
                     1'b0);
        return 1'b1;
      end
      CMD_STORE: begin
        if (cs_unique(s)) local_store(c, cmd.addr);
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  function automatic cmd_t random_cmd(int c);
    cmd_t    cmd;
    cstate_e s;
    int      roll;
    cmd        = '0;
    cmd.addr   = random_pool[$urandom_range(random_pool.size()-1, 0)];
    cmd.qos    = (random_qos == 4'hF) ? qos_t'($urandom()) : random_qos;
    cmd.pgroup = pgroup_t'($urandom());
    s          = line_state(c, cmd.addr);
    roll       = $urandom_range(99, 0);
    case (s)
      CS_I: begin
        if (roll < pct_write_unique) cmd.kind = CMD_WRITE_UNIQUE_FULL;
        else if (roll < pct_write_unique + pct_read_unique) cmd.kind = CMD_READ_UNIQUE;
        else cmd.kind = CMD_READ_SHARED;
      end
      CS_UC, CS_UD: begin
        if (roll < pct_store) cmd.kind = CMD_STORE;
        else if (roll < pct_store + pct_write_back) cmd.kind = CMD_WRITE_BACK_FULL;
        else if (roll < pct_store + pct_write_back + pct_evict) cmd.kind = CMD_EVICT;
        else cmd.kind = CMD_READ_SHARED;
      end
      default: begin
        if (roll < pct_read_unique) cmd.kind = CMD_READ_UNIQUE;
        else if (roll < pct_read_unique + pct_write_back) cmd.kind = CMD_WRITE_BACK_FULL;
        else if (roll < pct_read_unique + pct_write_back + pct_evict) cmd.kind = CMD_EVICT;
        else cmd.kind = CMD_READ_SHARED;
      end
    endcase
    return cmd;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle behaviour
  // ---------------------------------------------------------------------------

  function automatic void clear_all();
    // a reset drops every open request and every ungranted retry
    requests_dropped += open_requests();
    retries_dropped += retries_seen - grants_seen - retries_dropped;
    for (int c = 0; c < num_clusters; c++) begin
      state[c].delete();
      image[c].delete();
      last_use[c].delete();
      busy[c].delete();
      for (int i = 0; i < max_txn; i++) txn[c][i].active = 1'b0;
      active_txns[c] = 0;
      fills[c]       = 0;
      for (int k = 0; k < NUM_QOS_CLASSES; k++) begin
        grants[c][k] = 0;
        retry_q[c][k].delete();
      end
      cmd_q[c].delete();
      req_q[c].delete();
      rsp_q[c].delete();
      dat_q[c].delete();
      delay_until[c]   = -1;
      last_data_src[c] = '0;
      last_grant[c]    = CS_I;
    end
    reset_states();
    random_left = 0;
  endfunction

  initial begin
    requests_sent    = 0;
    requests_done    = 0;
    retries_seen     = 0;
    grants_seen      = 0;
    snoops_seen      = 0;
    forwards_sent    = 0;
    local_hits       = 0;
    worst_latency    = 0;
    worst_latency_op = 0;
    pct_write_unique = 20;
    pct_read_unique  = 0;
    pct_store        = 40;
    pct_write_back   = 20;
    pct_evict        = 10;
    random_qos       = 4'hF;
    clear_all();
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_all();
      for (int c = 0; c < num_clusters; c++) begin
        o_req_valid[c] <= 1'b0;
        o_rsp_valid[c] <= 1'b0;
        o_dat_valid[c] <= 1'b0;
        o_req_flit[c]  <= '0;
        o_rsp_flit[c]  <= '0;
        o_dat_flit[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < num_clusters; c++) begin
        // inbound messages
        if (i_snp_valid[c]) handle_snoop(c, snp_flit_t'(i_snp_flit[c]));
        if (i_rsp_valid[c]) handle_rsp(c, rsp_flit_t'(i_rsp_flit[c]), i_rsp_time[c]);
        if (i_dat_valid[c]) handle_dat(c, dat_flit_t'(i_dat_flit[c]));

        // re-send retried requests that hold a grant
        for (int k = 0; k < NUM_QOS_CLASSES; k++) begin
          while (grants[c][k] > 0 && retry_q[c][k].size() > 0) begin
            int idx;
            idx = retry_q[c][k].pop_front();
            grants[c][k]--;
            txn[c][idx].req.allow_retry = 1'b0;
            txn[c][idx].req.pcrd_type   = 1'b0;
            txn[c][idx].retried         = 1'b0;
            req_q[c].push_back(txn[c][idx].req);
          end
        end

        // new work
        if (cmd_q[c].size() > 0) begin
          if (issue(c, cmd_q[c][0])) void'(cmd_q[c].pop_front());
        end else if (random_left > 0 && random_pool.size() > 0 &&
                     active_txns[c] < max_outstanding) begin
          cmd_t cmd;
          cmd = random_cmd(c);
          if (!line_busy(c, cmd.addr)) void'(issue(c, cmd));
        end

        // completion bound
        for (int i = 0; i < max_outstanding; i++)
        if (txn[c][i].active && i_cycle - txn[c][i].t_first > completion_bound)
          fail(c, $sformatf(
               "request %0h to line %h open for %0d cycles (dbid %0b comp %0b data %0b sent %0b)",
               txn[c][i].req.opcode,
               txn[c][i].addr,
               i_cycle - txn[c][i].t_first,
               txn[c][i].got_dbid,
               txn[c][i].got_comp,
               txn[c][i].got_data,
               txn[c][i].data_sent
               ));

        // one flit per channel per cycle
        o_req_valid[c] <= req_q[c].size() > 0;
        if (req_q[c].size() > 0) o_req_flit[c] <= req_q[c].pop_front();
        o_rsp_valid[c] <= rsp_q[c].size() > 0;
        if (rsp_q[c].size() > 0) o_rsp_flit[c] <= rsp_q[c].pop_front();
        o_dat_valid[c] <= dat_q[c].size() > 0;
        if (dat_q[c].size() > 0) o_dat_flit[c] <= dat_q[c].pop_front();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test interface
  // ---------------------------------------------------------------------------

  function automatic void push_cmd(int c, cmd_t cmd);
    cmd_q[c].push_back(cmd);
  endfunction

  function automatic cmd_t command(cmd_kind_e kind, line_addr_t addr);
    /*verilator no_inline_task*/
    cmd_t cmd;
    cmd      = '0;
    cmd.kind = kind;
    cmd.addr = addr;
    return cmd;
  endfunction

  function automatic logic idle(int c);
    return cmd_q[c].size() == 0 && active_txns[c] == 0 && req_q[c].size() == 0 &&
        rsp_q[c].size() == 0 && dat_q[c].size() == 0;
  endfunction

  function automatic logic all_idle();
    for (int c = 0; c < num_clusters; c++) if (!idle(c)) return 1'b0;
    return random_left == 0;
  endfunction

  function automatic int open_requests();
    int count = 0;
    for (int c = 0; c < num_clusters; c++) count += active_txns[c];
    return count;
  endfunction

  function automatic int unused_grants();
    int count = 0;
    for (int c = 0; c < num_clusters; c++)
    for (int k = 0; k < NUM_QOS_CLASSES; k++) count += grants[c][k];
    return count;
  endfunction

  function automatic cstate_e peek_state(int c, line_addr_t addr);
    return line_state(c, addr);
  endfunction

  function automatic line_t peek_image(int c, line_addr_t addr);
    return image[c].exists(addr) ? image[c][addr] : '0;
  endfunction

  function automatic void start_random(longint count, int write_unique, int read_unique, int store,
                                       int write_back, int evict);
    random_left      = count;
    pct_write_unique = write_unique;
    pct_read_unique  = read_unique;
    pct_store        = store;
    pct_write_back   = write_back;
    pct_evict        = evict;
  endfunction

  function automatic void set_pool(line_addr_t pool[$]);
    random_pool = pool;
  endfunction

endmodule
