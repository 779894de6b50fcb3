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
    input longint                  i_dat_time [NUM_CLUSTERS],

    // as the slice sends them
    input logic                  i_home_rsp_valid,
    input logic [RSP_FLIT_W-1:0] i_home_rsp_flit,
    input logic                  i_home_dat_valid,
    input logic [DAT_FLIT_W-1:0] i_home_dat_flit
);

  localparam int unsigned MAX_TXN = 64;
  localparam node_id_t HOME = node_id_t'(HOME_NODE);
  localparam int unsigned NUM_OPCODES = 128;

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
  bit     old_mix;
  int     non_snoop_pct;
  int     excl_pct;
  int     race_pct;

  initial begin
    if (!$value$plusargs("CACHE_LINES=%d", cache_lines)) cache_lines = 16;
    if (!$value$plusargs("MAX_OUT=%d", max_outstanding)) max_outstanding = 8;
    if (!$value$plusargs("SILENT_EVICT=%d", silent_evict)) silent_evict = 1'b1;
    if (!$value$plusargs("WU_COMP_ACK=%d", write_comp_ack)) write_comp_ack = 1'b0;
    if (!$value$plusargs("COMPLETION_BOUND=%d", completion_bound)) completion_bound = 20000;
    if (!$value$plusargs("NON_SNOOP_PCT=%d", non_snoop_pct)) non_snoop_pct = 12;
    if (!$value$plusargs("EXCL_PCT=%d", excl_pct)) excl_pct = 0;
    if (!$value$plusargs("CB_RACE_PCT=%d", race_pct)) race_pct = 0;
    if (max_outstanding > int'(MAX_TXN)) max_outstanding = MAX_TXN;
    check_do_not_goto_sd = !$test$plusargs("NO_DNGSD_CHECK");
    old_mix              = $test$plusargs("OLD_MIX");
  end

  // ---------------------------------------------------------------------------
  // Flows
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    FLOW_NONE,
    FLOW_READ_SHARED,
    FLOW_READ_UNIQUE,
    FLOW_READ_ONCE,
    FLOW_CLEAN_UNIQUE,
    FLOW_MAKE_UNIQUE,
    FLOW_EVICT,
    FLOW_STASH,
    FLOW_CMO,
    FLOW_WRITE,
    FLOW_COPY_BACK,
    FLOW_WRITE_EVICT_OR_EVICT,
    FLOW_ATOMIC,
    FLOW_RAW
  } flow_e;

  typedef enum logic [1:0] {
    PHASE_NONE,
    PHASE_WRITE_DATA,
    PHASE_COPY_BACK_DATA,
    PHASE_OPERAND
  } data_phase_e;

  // Opcode to flow. New opcodes get their arm here and in the three
  // functions below it.
  function automatic flow_e flow_of(req_opcode_e op);
    /*verilator no_inline_task*/
    case (op)
      REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED: return FLOW_READ_SHARED;
      REQ_READ_UNIQUE, REQ_READ_PREFER_UNIQUE, REQ_MAKE_READ_UNIQUE: return FLOW_READ_UNIQUE;
      REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_ONCE_CLEAN_INVALID, REQ_READ_ONCE_MAKE_INVALID:
      return FLOW_READ_ONCE;
      REQ_CLEAN_UNIQUE: return FLOW_CLEAN_UNIQUE;
      REQ_MAKE_UNIQUE: return FLOW_MAKE_UNIQUE;
      REQ_EVICT: return FLOW_EVICT;
      REQ_STASH_ONCE_UNIQUE, REQ_STASH_ONCE_SHARED: return FLOW_STASH;
      REQ_CLEAN_SHARED, REQ_CLEAN_INVALID, REQ_MAKE_INVALID, REQ_CLEAN_SHARED_PERSIST,
      REQ_CLEAN_SHARED_PERSIST_SEP:
      return FLOW_CMO;
      REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL:
      return FLOW_WRITE;
      REQ_WRITE_BACK_PTL, REQ_WRITE_BACK_FULL, REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL:
      return FLOW_COPY_BACK;
      REQ_WRITE_EVICT_OR_EVICT: return FLOW_WRITE_EVICT_OR_EVICT;
      REQ_WRITE_NO_SNP_ZERO, REQ_WRITE_UNIQUE_ZERO, REQ_WRITE_UNIQUE_FULL_STASH: return FLOW_WRITE;
      REQ_WRITE_NO_SNP_FULL_CLEAN_SH, REQ_WRITE_NO_SNP_FULL_CLEAN_INV,
      REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_NO_SNP_PTL_CLEAN_SH,
      REQ_WRITE_NO_SNP_PTL_CLEAN_INV, REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
      REQ_WRITE_UNIQUE_FULL_CLEAN_SH, REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP,
      REQ_WRITE_UNIQUE_PTL_CLEAN_SH, REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP:
      return FLOW_WRITE;
      REQ_WRITE_BACK_FULL_CLEAN_SH, REQ_WRITE_BACK_FULL_CLEAN_INV,
      REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_CLEAN_FULL_CLEAN_SH,
      REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP:
      return FLOW_COPY_BACK;
      REQ_ATOMIC_STORE_ADD, REQ_ATOMIC_STORE_CLR, REQ_ATOMIC_STORE_EOR, REQ_ATOMIC_STORE_SET,
      REQ_ATOMIC_STORE_SMAX, REQ_ATOMIC_STORE_SMIN, REQ_ATOMIC_STORE_UMAX, REQ_ATOMIC_STORE_UMIN,
      REQ_ATOMIC_LOAD_ADD, REQ_ATOMIC_LOAD_CLR, REQ_ATOMIC_LOAD_EOR, REQ_ATOMIC_LOAD_SET,
      REQ_ATOMIC_LOAD_SMAX, REQ_ATOMIC_LOAD_SMIN, REQ_ATOMIC_LOAD_UMAX, REQ_ATOMIC_LOAD_UMIN,
      REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE:
      return FLOW_ATOMIC;
      default: return FLOW_NONE;
    endcase
  endfunction

  function automatic data_phase_e data_phase(flow_e flow);
    case (flow)
      FLOW_WRITE:     return PHASE_WRITE_DATA;
      FLOW_COPY_BACK: return PHASE_COPY_BACK_DATA;
      FLOW_ATOMIC:    return PHASE_OPERAND;
      default:        return PHASE_NONE;
    endcase
  endfunction

  // Completion that follows the write or Comp of a combined or persist
  // request (sections 4.4 and 4.9)
  typedef enum logic [1:0] {
    CMO_NONE,
    CMO_COMP_CMO,
    CMO_PERSIST
  } cmo_e;

  function automatic cmo_e cmo_of(req_opcode_e op);
    case (op)
      REQ_WRITE_NO_SNP_FULL_CLEAN_SH, REQ_WRITE_NO_SNP_FULL_CLEAN_INV, REQ_WRITE_NO_SNP_PTL_CLEAN_SH,
      REQ_WRITE_NO_SNP_PTL_CLEAN_INV, REQ_WRITE_UNIQUE_FULL_CLEAN_SH, REQ_WRITE_UNIQUE_PTL_CLEAN_SH,
      REQ_WRITE_BACK_FULL_CLEAN_SH, REQ_WRITE_BACK_FULL_CLEAN_INV, REQ_WRITE_CLEAN_FULL_CLEAN_SH:
      return CMO_COMP_CMO;
      REQ_CLEAN_SHARED_PERSIST_SEP, REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP,
      REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP, REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP,
      REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP, REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP,
      REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP:
      return CMO_PERSIST;
      default: return CMO_NONE;
    endcase
  endfunction

  function automatic logic write_clean_form(req_opcode_e op);
    return op inside {REQ_WRITE_CLEAN_FULL, REQ_WRITE_CLEAN_FULL_CLEAN_SH,
                      REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP};
  endfunction

  // Resp values allowed on the Comp that ends a dataless flow (sections
  // 4.3, 4.4 and 4.8)
  function automatic logic comp_resp_allowed(flow_e flow, resp_state_e resp);
    case (flow)
      FLOW_CLEAN_UNIQUE, FLOW_MAKE_UNIQUE:                         return resp == RESP_UC;
      FLOW_EVICT, FLOW_STASH, FLOW_CMO, FLOW_WRITE_EVICT_OR_EVICT: return resp == RESP_I;
      default:                                                     return 1'b0;
    endcase
  endfunction

  // Cluster state after a grant on CompData (section 4.2). Once reads and
  // ReadNoSnp keep no copy, so the state held before is kept.
  function automatic logic grant_allowed(flow_e flow, resp_state_e resp, node_id_t source);
    case (flow)
      FLOW_READ_SHARED:
      return is_cluster(source) ? resp == RESP_SC : resp inside {RESP_UC, RESP_SC};
      FLOW_READ_UNIQUE: return resp inside {RESP_UC, RESP_UC_PD};
      FLOW_READ_ONCE: return is_subordinate(source) ? resp == RESP_UC : resp == RESP_I;
      default: return 1'b0;
    endcase
  endfunction

  // RespErr accepted on every response and data flit of a transaction
  function automatic logic resp_err_allowed(flow_e flow, resp_err_e err);
    return flow == FLOW_RAW || err == RESP_ERR_OK;
  endfunction

  // ---------------------------------------------------------------------------
  // Cache, transactions and queues
  // ---------------------------------------------------------------------------

  typedef struct {
    bit          active;
    cmd_kind_e   kind;
    cmd_t        cmd;
    flow_e flow;
    req_flit_t   req;
    line_addr_t  addr;
    cstate_e     start_state;
    bit          retried;
    bit          got_data;
    bit          got_comp;
    bit          got_dbid;
    bit          got_sep;
    bit          data_sent;
    bit          ack_sent;
    bit          fill;
    bit          dwt;
    bit          error_answer;
    bit          write_done;
    bit          got_cmo;
    bit          got_persist;
    txn_id_t     comp_dbid;
    longint      t_first;
    longint      t_comp;
    longint      t_order;
    line_t       wdata;
    line_be_t    wbe;
    int          version;
  } txn_t;

  typedef struct {
    longint    due;
    rsp_flit_t flit;
  } timed_rsp_t;

  // answers to raw requests, for tests that expect errors
  typedef struct {
    int          cluster;
    txn_id_t     txn_id;
    logic        is_data;
    logic [4:0]  opcode;
    resp_err_e   resp_err;
    resp_state_e resp;
    txn_id_t     dbid;
    node_id_t    src_id;
  } raw_answer_t;

  cstate_e      state                   [NUM_CLUSTERS] [    line_addr_t];
  line_t        image                   [NUM_CLUSTERS] [    line_addr_t];
  line_be_t     dirty_bytes             [NUM_CLUSTERS] [    line_addr_t];
  line_poison_t held_poison             [NUM_CLUSTERS] [    line_addr_t];
  longint       last_use                [NUM_CLUSTERS] [    line_addr_t];
  int           busy                    [NUM_CLUSTERS] [    line_addr_t];
  txn_t         txn                     [NUM_CLUSTERS] [        MAX_TXN];
  int           active_txns             [NUM_CLUSTERS];
  int           fills                   [NUM_CLUSTERS];
  int           grants                  [NUM_CLUSTERS] [NUM_QOS_CLASSES];
  int           retry_q                 [NUM_CLUSTERS] [NUM_QOS_CLASSES] [$];
  cmd_t         cmd_q                   [NUM_CLUSTERS] [              $];
  longint       delay_until             [NUM_CLUSTERS];
  int           ordered_open            [NUM_CLUSTERS];
  req_flit_t    req_q                   [NUM_CLUSTERS] [              $];
  rsp_flit_t    rsp_q                   [NUM_CLUSTERS] [              $];
  dat_flit_t    dat_q                   [NUM_CLUSTERS] [              $];
  timed_rsp_t   ack_q                   [NUM_CLUSTERS] [              $];

  // hooks
  raw_data_e    raw_data_mode           [NUM_CLUSTERS];
  dat_flit_t    raw_data_held           [NUM_CLUSTERS] [              $];
  int           comp_ack_delay          [NUM_CLUSTERS];
  int           comp_ack_hold           [NUM_CLUSTERS] [    line_addr_t];
  int           cancel_next             [NUM_CLUSTERS];
  raw_answer_t  raw_answers             [           $];

  // statistics
  longint       requests_sent;
  longint       requests_done;
  longint       requests_dropped = 0;
  longint       retries_dropped = 0;
  longint       retries_seen;
  longint       grants_seen;
  longint       snoops_seen;
  longint       forwards_sent;
  longint       local_hits;
  longint       commands_skipped;
  longint       partial_snoop_data;
  longint       silent_evictions = 0;
  longint       copy_back_races = 0;
  longint       copy_backs_lost = 0;
  longint       races_provoked = 0;
  longint       worst_latency;
  int           worst_latency_op;
  longint       op_done                 [  cmd_kind_e];
  longint       opcode_sent             [ NUM_OPCODES];

  // random stream
  longint       random_left;
  line_addr_t   random_pool             [           $];
  line_addr_t   coherent_pool           [           $];
  line_addr_t   non_snoop_pool          [           $];
  int           pct_write_unique;
  int           pct_read_unique;
  int           pct_store;
  int           pct_write_back;
  int           pct_evict;
  qos_t         random_qos;
  int           opcode_weight           [ NUM_OPCODES];
  int           store_weight;
  req_opcode_e  mix_opcode              [           2] [              $];
  int           mix_weight              [           2] [              $];
  int           mix_total               [           2];

  // source and grant of the last CompData, for directed path checks
  node_id_t     last_data_src           [NUM_CLUSTERS];
  cstate_e      last_grant              [NUM_CLUSTERS];
  logic         last_skipped            [NUM_CLUSTERS];

  // checker self-test faults, each armed for one cluster and line
  int           read_fault_cluster = -1;
  line_addr_t   read_fault_line;
  int           read_fault_bit;
  int           keep_fault_cluster = -1;
  line_addr_t   keep_fault_line;
  int           faults_applied = 0;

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

  // Dirty bytes are those a clean copy would not hold. They are what
  // WriteBackPtl and SnpRespDataPtl carry.
  function automatic void set_line(int c, line_addr_t addr, cstate_e new_state, line_t data);
    if (new_state == CS_I) begin
      state[c].delete(addr);
      image[c].delete(addr);
      last_use[c].delete(addr);
      dirty_bytes[c].delete(addr);
      held_poison[c].delete(addr);
    end else begin
      state[c][addr]    = new_state;
      image[c][addr]    = data;
      last_use[c][addr] = i_cycle;
      if (!cs_dirty(new_state)) dirty_bytes[c][addr] = '0;
      else if (!dirty_bytes[c].exists(addr)) dirty_bytes[c][addr] = '1;
    end
    set_state(addr, c, new_state);
  endfunction

  // Poisoned words of a held copy travel with every data flit of the line
  // that has a byte of them enabled.
  function automatic line_poison_t held_words(int c, line_addr_t addr, line_be_t be);
    line_poison_t value;
    value = '0;
    if (held_poison[c].exists(addr))
      for (int w = 0; w < int'(WORDS_PER_LINE); w++)
      value[w] = held_poison[c][addr][w] && be[8*w+:8] != '0;
    return value;
  endfunction

  // Poison bits of write data, on the words that have a byte enabled
  function automatic line_poison_t sent_poison(line_poison_t poison, line_be_t be);
    line_poison_t value;
    for (int w = 0; w < int'(WORDS_PER_LINE); w++) value[w] = poison[w] && be[8*w+:8] != '0;
    return value;
  endfunction

  function automatic line_be_t line_dirty_bytes(int c, line_addr_t addr);
    if (!dirty_bytes[c].exists(addr)) return '0;
    return dirty_bytes[c][addr];
  endfunction

  function automatic line_t random_line();
    line_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic line_be_t random_be(line_be_t window);
    line_be_t be;
    for (int w = 0; w < LINE_BYTES / 32; w++) be[w*32+:32] = $urandom();
    be = be & window;
    if (be == '0) be = window;
    return be;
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

  // CompAck leaves after the delay set for the cluster or held for the line.
  function automatic void send_comp_ack(int c, line_addr_t addr, txn_id_t dbid, qos_t qos);
    timed_rsp_t entry;
    int         wait_cycles;
    wait_cycles = comp_ack_delay[c];
    if (comp_ack_hold[c].exists(addr)) begin
      wait_cycles += comp_ack_hold[c][addr];
      comp_ack_hold[c].delete(addr);
    end
    entry.flit = make_rsp(c, HOME, dbid, RSP_COMP_ACK, RESP_I, qos);
    if (wait_cycles == 0) begin
      rsp_q[c].push_back(entry.flit);
    end else begin
      entry.due = i_cycle + longint'(wait_cycles);
      ack_q[c].push_back(entry);
    end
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
    if (ordered_open[c] == idx) ordered_open[c] = -1;
    if (busy[c].exists(txn[c][idx].addr) && busy[c][txn[c][idx].addr] == idx)
      busy[c].delete(txn[c][idx].addr);
    txn[c][idx].active = 1'b0;
    active_txns[c]--;
    requests_done++;
    excl_load_done(c, idx);
  endfunction

  function automatic void open_txn(int c, int idx, cmd_kind_e kind, cmd_t cmd, flow_e flow,
                                   req_flit_t req);
    txn[c][idx].retried       = 1'b0;
    txn[c][idx].got_data      = 1'b0;
    txn[c][idx].got_comp      = 1'b0;
    txn[c][idx].got_dbid      = 1'b0;
    txn[c][idx].got_sep       = 1'b0;
    txn[c][idx].data_sent     = 1'b0;
    txn[c][idx].ack_sent      = 1'b0;
    txn[c][idx].fill          = 1'b0;
    txn[c][idx].dwt           = 1'b0;
    txn[c][idx].error_answer  = 1'b0;
    txn[c][idx].write_done    = 1'b0;
    txn[c][idx].got_cmo       = 1'b0;
    txn[c][idx].got_persist   = 1'b0;
    txn[c][idx].comp_dbid     = '0;
    txn[c][idx].wdata         = '0;
    txn[c][idx].wbe           = '1;
    txn[c][idx].active        = 1'b1;
    txn[c][idx].kind          = kind;
    txn[c][idx].cmd           = cmd;
    txn[c][idx].flow          = flow;
    txn[c][idx].addr          = req.addr[PA_W-1:LINE_OFFSET_W];
    txn[c][idx].start_state   = line_state(c, txn[c][idx].addr);
    txn[c][idx].req           = req;
    txn[c][idx].t_first       = i_cycle;
    txn[c][idx].version       = -1;
    txn[c][idx].t_comp        = -1;
    txn[c][idx].t_order       = -1;
    busy[c][txn[c][idx].addr] = idx;
    active_txns[c]++;
    requests_sent++;
    opcode_sent[int'(req.opcode)]++;
    if (random_left > 0) random_left--;
    req_q[c].push_back(req);
    if (race_pct > 0 && random_left > 0) provoke_copy_backs(c, txn[c][idx].addr);
  endfunction

  // Random stream only: other holders of the line start a copy-back at
  // once, so that it races the snoop this request may cause. The copy-back
  // reaches the slice before or after the request, depending on the mesh.
  function automatic void provoke_copy_backs(int c, line_addr_t addr);
    for (int other = 0; other < num_clusters; other++) begin
      if (other == c || !state[other].exists(addr) || line_busy(other, addr)) continue;
      if ($urandom_range(99, 0) >= race_pct) continue;
      cmd_q[other].push_front(command(CMD_WRITE_EVICT_FULL, addr));
      races_provoked++;
    end
  endfunction

  function automatic void send_request(int c, int idx, cmd_kind_e kind, req_opcode_e opcode,
                                       line_addr_t addr, qos_t qos, pgroup_t pgroup,
                                       logic exp_comp_ack);
    cmd_t cmd;
    cmd              = request_command(opcode, addr);
    cmd.qos          = qos;
    cmd.pgroup       = pgroup;
    cmd.exp_comp_ack = exp_comp_ack;
    open_txn(c, idx, kind, cmd, flow_of(opcode), make_req(
             c, idx, opcode, addr, qos, pgroup, exp_comp_ack));
  endfunction

  // Request flit of a generic command, with the fields of cmd_t
  function automatic req_flit_t command_req(int c, int idx, cmd_t cmd);
    /*verilator no_inline_task*/
    req_flit_t   r;
    req_opcode_e opcode;
    opcode = cmd.opcode;
    if (opcode inside {[REQ_ATOMIC_STORE_ADD : REQ_ATOMIC_LOAD_UMIN]})
      opcode = req_opcode_e'({opcode[6:3], cmd.atomic_op});
    r = make_req(c, idx, opcode, cmd.addr, cmd.qos, cmd.pgroup, cmd.exp_comp_ack);
    // atomics keep the offset as given, because AtomicCompare is aligned to
    // half its size
    if (!opcode_line_only(opcode)) begin
      r.size = cmd.size;
      r.addr = {cmd.addr, cmd.offset & ~6'((1 << int'(cmd.size)) - 1)};
      if (is_atomic(opcode)) r.addr = {cmd.addr, cmd.offset};
    end
    r.order           = cmd.order;
    r.excl            = cmd.excl;
    r.stash_nid       = cmd.stash_nid;
    r.stash_nid_valid = cmd.stash_nid_valid;
    if (cmd.lpid != '0) r.lpid = cmd.lpid;
    return r;
  endfunction

  // A cluster sends its own number in LPID[5:1].
  function automatic void check_lpid(int c, req_flit_t r);
    if (r.lpid[LPID_W-1:1] != cluster_t'(c))
      fail(c, $sformatf(
           "LPID %0d given to cluster %0d, whose LPIDs are %0d and %0d", r.lpid, c, 2 * c, 2 * c + 1
           ));
  endfunction

  // ---------------------------------------------------------------------------
  // Snoops
  // ---------------------------------------------------------------------------

  function automatic void handle_snoop(int c, snp_flit_t f);
    line_addr_t  addr;
    cstate_e     s;
    cstate_e     next;
    line_t       data;
    line_be_t    data_be;
    logic        copy_back;
    logic        partial;
    logic        forward;
    resp_state_e resp;
    resp_state_e fwd_resp;
    logic        with_data;
    rsp_opcode_e rsp_opcode;
    dat_opcode_e dat_opcode;

    addr = f.addr;
    s    = line_state(c, addr);
    data = state[c].exists(addr) ? image[c][addr] : '0;
    snoops_seen++;

    if (f.src_id != HOME || f.tgt_id != node_id_t'(c))
      fail(c, $sformatf("snoop with source %0d target %0d", f.src_id, f.tgt_id));
    if (f.ret_to_src) fail(c, "snoop with RetToSrc set");

    // A stash snoop is answered with SnpResp and the state kept (2.4), even
    // with a copy-back in flight, so that the copy-back still carries the data.
    copy_back = line_busy(c, addr) && txn[c][busy[c][addr]].flow == FLOW_COPY_BACK &&
        !(f.opcode inside {SNP_STASH_UNIQUE, SNP_STASH_SHARED});
    forward   = f.opcode inside {SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_ONCE_FWD,
                                 SNP_NOT_SHARED_DIRTY_FWD, SNP_UNIQUE_FWD};
    if (!forward && !f.do_not_goto_sd && check_do_not_goto_sd)
      fail(c, $sformatf("snoop %0h without DoNotGoToSD", f.opcode));
    if (forward && (!is_cluster(f.fwd_nid) || f.fwd_nid == node_id_t'(c)))
      fail(c, $sformatf("forwarding snoop names requester %0d", f.fwd_nid));

    next       = s;
    with_data  = 1'b0;
    data_be    = '1;
    partial    = 1'b0;
    resp       = RESP_I;
    fwd_resp   = RESP_I;
    rsp_opcode = RSP_SNP_RESP;

    if (copy_back) begin
      copy_back_races++;
      // A copy-back in flight answers as if the line were already gone. A
      // WriteBackPtl with only some bytes dirty passes just those bytes
      // where SnpRespDataPtl is allowed.
      with_data = cs_dirty(s) && f.opcode != SNP_MAKE_INVALID;
      resp      = with_data ? RESP_I_PD : RESP_I;
      next      = CS_I;
      if (with_data && txn[c][busy[c][addr]].req.opcode == REQ_WRITE_BACK_PTL &&
          f.opcode inside {SNP_UNIQUE, SNP_CLEAN_INVALID, SNP_CLEAN_SHARED} &&
          line_dirty_bytes(
              c, addr
          ) != '1) begin
        partial = 1'b1;
        data_be = line_dirty_bytes(c, addr);
        data    = merge_bytes('0, data, data_be);
      end
      if (f.opcode == SNP_MAKE_INVALID && cs_dirty(s)) note_dirty_dropped(addr);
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
        SNP_MAKE_INVALID: begin
          if (cs_dirty(s)) note_dirty_dropped(addr);
          next = CS_I;
        end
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
            dat_q[c][$].poison   = held_words(c, addr, '1);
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
            dat_q[c][$].poison   = held_words(c, addr, '1);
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
            dat_q[c][$].poison   = held_words(c, addr, '1);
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

    // dirty data handed to the slice
    if (with_data && resp == RESP_I_PD) home_may_take_latest(addr);
    else if (with_data && resp inside {RESP_SC_PD, RESP_UC_PD}) home_takes_latest(addr);

    if (rsp_opcode == RSP_SNP_RESP_FWDED) forwards_sent++;
    if (with_data) begin
      dat_opcode = partial ? DAT_SNP_RESP_DATA_PTL : DAT_SNP_RESP_DATA;
      if (partial) partial_snoop_data++;
      dat_q[c].push_back(make_dat(c, f.src_id, f.txn_id, dat_opcode, resp, data, data_be, f.qos));
      dat_q[c][$].poison = held_words(c, addr, data_be);
    end else begin
      rsp_q[c].push_back(make_rsp(c, f.src_id, f.txn_id, rsp_opcode, resp, f.qos));
      rsp_q[c][$].fwd_state = fwd_resp;
    end

    // The faulty cluster answers as if it went to I but keeps its UC copy.
    if (c == keep_fault_cluster && addr == keep_fault_line && s == CS_UC && next == CS_I) begin
      next               = s;
      keep_fault_cluster = -1;
      faults_applied++;
    end
    if (next != s) set_line(c, addr, next, data);
  endfunction

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  function automatic void send_write_data(int c, int idx, node_id_t tgt, txn_id_t dbid);
    line_addr_t addr;
    addr = txn[c][idx].addr;
    if (txn[c][idx].data_sent) fail(c, "second DBID for one write");
    case (data_phase(
        txn[c][idx].flow
    ))
      PHASE_COPY_BACK_DATA: begin
        cstate_e  s;
        line_be_t be;
        s  = line_state(c, addr);
        be = (s == CS_I) ? '0 : '1;
        if (s != CS_I && txn[c][idx].req.opcode == REQ_WRITE_BACK_PTL && cs_dirty(s))
          be = line_dirty_bytes(c, addr);
        dat_q[c].push_back(make_dat(
                           c,
                           tgt,
                           dbid,
                           DAT_COPY_BACK_WR_DATA,
                           copy_back_resp(
                               s
                           ),
                           (s == CS_I) ? '0 : merge_bytes(
                               '0, image[c][addr], be
                           ),
                           be,
                           txn[c][idx].req.qos
                           ));
        dat_q[c][$].poison = (s == CS_I) ? '0 : held_words(c, addr, be);
        if (cs_dirty(s)) home_takes_latest(addr);
        if (cs_dirty(s) && be != '0) monitor_write(addr, txn[c][idx].req.lpid, txn[c][idx].t_comp);
        if (s == CS_I) copy_backs_lost++;
        if (write_clean_form(txn[c][idx].req.opcode) && s != CS_I)
          set_line(c, addr, cs_unique(s) ? CS_UC : CS_SC, image[c][addr]);
        else if (s != CS_I) set_line(c, addr, CS_I, '0);
      end
      PHASE_WRITE_DATA: begin
        dat_opcode_e opcode;
        logic        cancel;
        cancel = txn[c][idx].cmd.cancel_data;
        if (cancel_next[c] > 0) begin
          cancel = 1'b1;
          cancel_next[c]--;
        end
        opcode = DAT_NON_COPY_BACK_WR_DATA;
        // NCBWrDataCompAck carries the CompAck when Comp is already here,
        // unless the test holds the CompAck back
        if (txn[c][idx].got_comp && txn[c][idx].req.exp_comp_ack && !cancel && tgt == HOME &&
            comp_ack_delay[c] == 0 && !comp_ack_hold[c].exists(
                addr
            ) && $urandom_range(
                1, 0
            ) == 1) begin
          opcode               = DAT_NCB_WR_DATA_COMP_ACK;
          txn[c][idx].ack_sent = 1'b1;
        end
        if (cancel) begin
          dat_q[c].push_back(
              make_dat(c, tgt, dbid, DAT_WRITE_DATA_CANCEL, RESP_I, '0, '0, txn[c][idx].req.qos));
        end else begin
          line_poison_t poison;
          poison = sent_poison(txn[c][idx].cmd.poison, txn[c][idx].wbe);
          dat_q[c].push_back(make_dat(
                             c,
                             tgt,
                             dbid,
                             opcode,
                             RESP_I,
                             merge_bytes(
                                 '0, txn[c][idx].wdata, txn[c][idx].wbe
                             ),
                             txn[c][idx].wbe,
                             txn[c][idx].req.qos
                             ));
          dat_q[c][$].poison = poison;
          if (txn[c][idx].wbe == '1)
            txn[c][idx].version = begin_write(addr, c, txn[c][idx].wdata, i_cycle, poison);
          else
            txn[c][idx].version = begin_partial_write(
                addr, c, txn[c][idx].wdata, txn[c][idx].wbe, i_cycle, poison
            );
          if (txn[c][idx].t_order >= 0) order_write(txn[c][idx].version, txn[c][idx].t_order);
        end
      end
      PHASE_NONE:
      if (txn[c][idx].flow == FLOW_RAW && carries_write_data(txn[c][idx].req.opcode)) begin
        dat_flit_t d;
        d = make_dat(
            c,
            tgt,
            dbid,
            is_copy_back(
                txn[c][idx].req.opcode
            ) ? DAT_COPY_BACK_WR_DATA : DAT_NON_COPY_BACK_WR_DATA,
            RESP_I,
            txn[c][idx].wdata,
            txn[c][idx].wbe,
            txn[c][idx].req.qos
        );
        case (raw_data_mode[c])
          RAW_DATA_HOLD: raw_data_held[c].push_back(d);
          RAW_DATA_DROP: ;
          default:       dat_q[c].push_back(d);
        endcase
      end
      default: fail(c, "operand phase not modelled");
    endcase
    txn[c][idx].data_sent = 1'b1;
  endfunction

  function automatic void try_finish_write(int c, int idx);
    if (txn[c][idx].got_comp && txn[c][idx].data_sent && !txn[c][idx].write_done) begin
      // no CompAck follows an error responder answer
      if (txn[c][idx].req.exp_comp_ack && !txn[c][idx].ack_sent && !txn[c][idx].error_answer)
        send_comp_ack(c, txn[c][idx].addr, txn[c][idx].comp_dbid, txn[c][idx].req.qos);
      if (txn[c][idx].flow != FLOW_RAW) requester_done(txn[c][idx].addr, 1'b0);
      txn[c][idx].write_done = 1'b1;
    end
    if (txn[c][idx].write_done && cmo_complete(c, idx)) finish_txn(c, idx);
  endfunction

  // The CompCMO and Persist of a combined request, or one CompPersist
  function automatic logic cmo_complete(int c, int idx);
    if (txn[c][idx].flow == FLOW_RAW) return 1'b1;
    case (cmo_of(
        txn[c][idx].req.opcode
    ))
      CMO_COMP_CMO: return txn[c][idx].got_cmo;
      CMO_PERSIST:  return txn[c][idx].got_cmo && txn[c][idx].got_persist;
      default:      return 1'b1;
    endcase
  endfunction

  // CompCMO, Persist and CompPersist to the requester (sections 4.4 and
  // 4.9). CompCMO follows Comp, and Comp or CompCMO never follows Persist.
  function automatic void handle_cmo_rsp(int c, int idx, rsp_flit_t f);
    cmo_e kind;
    kind = cmo_of(txn[c][idx].req.opcode);
    if (f.src_id != HOME) fail(c, $sformatf("response %0h not from the slice", f.opcode));
    if (kind == CMO_NONE || (f.opcode != RSP_COMP_CMO && kind != CMO_PERSIST))
      fail(c, $sformatf("response %0h for %s", f.opcode, txn[c][idx].req.opcode.name()));
    if (f.resp != RESP_I) fail(c, $sformatf("response %0h with Resp %0d", f.opcode, f.resp));
    if (txn[c][idx].req.opcode == REQ_CLEAN_SHARED_PERSIST_SEP) begin
      // Comp takes the place of CompCMO
      if (f.opcode == RSP_COMP_CMO) fail(c, "CompCMO for CleanSharedPersistSep");
      if (f.opcode == RSP_PERSIST && !txn[c][idx].got_comp) fail(c, "Persist before Comp");
      if (f.opcode == RSP_COMP_PERSIST && txn[c][idx].got_comp) fail(c, "CompPersist after Comp");
      finish_dataless(c, idx, RESP_I);
      return;
    end
    if (!txn[c][idx].got_comp) fail(c, $sformatf("response %0h before Comp", f.opcode));
    if (f.opcode != RSP_PERSIST) begin
      if (txn[c][idx].got_cmo) fail(c, "second CompCMO");
      txn[c][idx].got_cmo = 1'b1;
    end
    if (f.opcode != RSP_COMP_CMO) begin
      if (txn[c][idx].got_persist) fail(c, "second Persist");
      if (f.opcode == RSP_PERSIST && !txn[c][idx].got_cmo) fail(c, "Persist before CompCMO");
      txn[c][idx].got_persist = 1'b1;
    end
    try_finish_write(c, idx);
  endfunction

  // ---------------------------------------------------------------------------
  // Dataless completion
  // ---------------------------------------------------------------------------

  // Final state of a dataless flow at its Comp (sections 4.3 and 4.4)
  function automatic void finish_dataless(int c, int idx, resp_state_e resp);
    line_addr_t addr;
    cstate_e    s;
    addr = txn[c][idx].addr;
    s    = line_state(c, addr);
    if (!comp_resp_allowed(txn[c][idx].flow, resp))
      fail(c, $sformatf("%s answered with Comp Resp %0d", txn[c][idx].req.opcode.name(), resp));
    case (txn[c][idx].flow)
      FLOW_CLEAN_UNIQUE: begin
        // A copy lost to a snoop in flight leaves nothing to upgrade.
        if (s == CS_SC) set_line(c, addr, CS_UC, image[c][addr]);
        else if (s == CS_SD) set_line(c, addr, CS_UD, image[c][addr]);
        else if (s != CS_I) fail(c, "CleanUnique completed on a unique line");
      end
      FLOW_MAKE_UNIQUE: begin
        // MakeUnique carries no data, so every byte is written at once.
        line_t data;
        data = random_line();
        set_line(c, addr, CS_UD, data);
        dirty_bytes[c][addr] = '1;
        held_poison[c].delete(addr);
        apply_store(addr, c, data, i_cycle);
        clear_dirty_dropped(addr);
      end
      default: ;
    endcase
    requester_done(addr, 1'b0);
    if (txn[c][idx].req.exp_comp_ack)
      send_comp_ack(c, addr, txn[c][idx].comp_dbid, txn[c][idx].req.qos);
    finish_txn(c, idx);
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  function automatic void record_raw(int c, int idx, logic is_data, logic [4:0] opcode,
                                     resp_err_e err, resp_state_e resp, txn_id_t dbid,
                                     node_id_t src);
    raw_answer_t a;
    a.cluster  = c;
    a.txn_id   = txn_id_t'(idx);
    a.is_data  = is_data;
    a.opcode   = opcode;
    a.resp_err = err;
    a.resp     = resp;
    a.dbid     = dbid;
    a.src_id   = src;
    raw_answers.push_back(a);
  endfunction

  // Order points as the flit leaves the slice. A write is placed in its
  // line's order here rather than on arrival, because the mesh may hold a
  // completion behind a later one for the same line. A Comp that leaves
  // before the write data is ordered when the data leaves, which is safe
  // because the slice holds the line until the data arrives. The monitor is
  // cleared here whether or not the data is later cancelled, because the
  // slice clears it at the pass.
  function automatic void home_sent(int c, int idx, logic is_data, int opcode, longint cycle);
    req_flit_t req;
    if (idx >= int'(MAX_TXN) || !txn[c][idx].active || txn[c][idx].flow == FLOW_RAW) return;
    req = txn[c][idx].req;
    if (is_atomic(req.opcode)) begin
      if (txn[c][idx].t_order < 0 && ((is_data && opcode == int'(DAT_COMP_DATA)) ||
                                      (!is_data && opcode == int'(RSP_COMP))))
        atomic_order(c, idx, cycle);
      return;
    end
    if (req.excl && req.opcode == REQ_READ_NO_SNP) begin
      if (is_data && opcode == int'(DAT_COMP_DATA)) txn[c][idx].t_order = cycle;
      return;
    end
    if (is_data || excl_write(req)) return;
    if (txn[c][idx].flow == FLOW_WRITE && txn[c][idx].t_order < 0 &&
        opcode inside {int'(RSP_COMP), int'(RSP_COMP_DBID_RESP)}) begin
      txn[c][idx].t_order = cycle;
      if (txn[c][idx].version >= 0) order_write(txn[c][idx].version, cycle);
      monitor_write(txn[c][idx].addr, req.lpid, cycle);
    end
    if (req.opcode == REQ_MAKE_INVALID && opcode == int'(RSP_COMP))
      apply_make_invalid(txn[c][idx].addr, cycle);
  endfunction

  function automatic void handle_rsp(int c, rsp_flit_t f, longint sent);
    int          idx;
    logic  [1:0] cls;
    flow_e       flow;
    if (f.tgt_id != node_id_t'(c)) fail(c, $sformatf("response for node %0d", f.tgt_id));

    if (f.opcode == RSP_PCRD_GRANT) begin
      cls = qos_class(f.qos);
      grants_seen++;
      if (f.src_id != HOME) fail(c, "PCrdGrant not from the slice");
      if (f.pcrd_type != 1'b0 || f.txn_id != '0 || f.qos[1:0] != 2'b00 || f.dbid != '0 ||
          f.resp != RESP_I || f.resp_err != RESP_ERR_OK || f.fwd_state != RESP_I)
        fail(c, "PCrdGrant fields");
      if (retry_q[c][cls].size() <= grants[c][cls])
        fail(c, $sformatf("PCrdGrant for class %0d with no retried request waiting", cls));
      grants[c][cls]++;
      return;
    end

    idx = int'(f.txn_id);
    if (idx >= int'(MAX_TXN) || !txn[c][idx].active)
      fail(c, $sformatf("unexpected response %0h for TxnID %0d", f.opcode, f.txn_id));
    if (f.opcode != RSP_RETRY_ACK && txn[c][idx].flow != FLOW_RAW && feature_flit(
            txn[c][idx].req
        ) && feature_rsp(
            c, idx, f, sent
        ))
      return;
    flow = txn[c][idx].flow;
    if (!resp_err_allowed(flow, f.resp_err))
      fail(c, $sformatf("response %0h with RespErr %0d", f.opcode, f.resp_err));
    if (flow == FLOW_RAW) begin
      record_raw(c, idx, 1'b0, f.opcode, f.resp_err, f.resp, f.dbid, f.src_id);
      if (f.resp_err == RESP_ERR_NDERR) txn[c][idx].error_answer = 1'b1;
    end

    case (f.opcode)
      RSP_RETRY_ACK: begin
        if (f.src_id != HOME) fail(c, "RetryAck not from the slice");
        if (!txn[c][idx].req.allow_retry || txn[c][idx].got_comp || txn[c][idx].got_dbid ||
            txn[c][idx].got_data || txn[c][idx].got_sep)
          fail(c, "RetryAck for a request that cannot be retried");
        if (f.qos != txn[c][idx].req.qos) fail(c, "RetryAck QoS differs from the request");
        if (f.pcrd_type != 1'b0 || f.dbid != '0 || f.resp != RESP_I || f.resp_err != RESP_ERR_OK ||
            f.fwd_state != RESP_I)
          fail(c, "RetryAck fields");
        txn[c][idx].retried = 1'b1;
        retries_seen++;
        retry_q[c][qos_class(txn[c][idx].req.qos)].push_back(idx);
      end
      RSP_COMP_DBID_RESP: begin
        if (f.src_id != HOME) fail(c, "CompDBIDResp not from the slice");
        if (txn[c][idx].got_comp || txn[c][idx].got_dbid) fail(c, "second CompDBIDResp");
        if (flow != FLOW_RAW && data_phase(flow) == PHASE_NONE)
          fail(c, $sformatf("CompDBIDResp for %s", txn[c][idx].req.opcode.name()));
        if (txn[c][idx].req.order != 2'b00) fail(c, "CompDBIDResp for an ordered write");
        txn[c][idx].got_comp  = 1'b1;
        txn[c][idx].got_dbid  = 1'b1;
        txn[c][idx].t_comp    = sent;
        txn[c][idx].comp_dbid = f.dbid;
        send_write_data(c, idx, f.src_id, f.dbid);
        try_finish_write(c, idx);
      end
      RSP_DBID_RESP, RSP_DBID_RESP_ORD: begin
        if (flow != FLOW_RAW && !(data_phase(flow) inside {PHASE_WRITE_DATA, PHASE_OPERAND}))
          fail(c, $sformatf("DBIDResp for %s", txn[c][idx].req.opcode.name()));
        if (txn[c][idx].got_dbid) fail(c, "second DBIDResp");
        if (f.opcode == RSP_DBID_RESP_ORD) begin
          if (f.src_id != HOME) fail(c, "DBIDRespOrd not from the slice");
          if (txn[c][idx].req.order == 2'b00) fail(c, "DBIDRespOrd for an unordered write");
          if (ordered_open[c] == idx) ordered_open[c] = -1;
        end else if (txn[c][idx].req.order != 2'b00 && flow != FLOW_RAW) begin
          fail(c, "ordered write answered with DBIDResp, not DBIDRespOrd");
        end
        if (is_subordinate(f.src_id)) begin
          // DWT is never chosen for ordered or exclusive writes (section 4.5)
          if (txn[c][idx].req.order != 2'b00 || txn[c][idx].req.excl)
            fail(c, "DWT for an ordered or exclusive write");
          txn[c][idx].dwt = 1'b1;
          dwt_comp_cycle.delete(dwt_key(c, idx));
        end else if (f.src_id != HOME) begin
          fail(c, $sformatf("DBIDResp from node %0d", f.src_id));
        end
        txn[c][idx].got_dbid = 1'b1;
        send_write_data(c, idx, f.src_id, f.dbid);
        try_finish_write(c, idx);
      end
      RSP_COMP: begin
        if (f.src_id != HOME) fail(c, "Comp not from the slice");
        if (txn[c][idx].got_comp) fail(c, "second Comp");
        txn[c][idx].comp_dbid = f.dbid;
        case (flow)
          FLOW_WRITE, FLOW_RAW: begin
            txn[c][idx].got_comp = 1'b1;
            txn[c][idx].t_comp   = sent;
            if (flow == FLOW_WRITE && !txn[c][idx].got_dbid)
              fail(c, "Comp before DBIDResp on a write");
            // the slice's Comp follows the subordinate's (section 4.5)
            if (txn[c][idx].dwt && (!dwt_comp_cycle.exists(
                    dwt_key(c, idx)
                ) || dwt_comp_cycle[dwt_key(
                    c, idx
                )] >= sent))
              fail(c, $sformatf(
                   "Comp for a DWT write sent at %0d before the subordinate's Comp", sent));
            if (flow == FLOW_RAW && !carries_write_data(txn[c][idx].req.opcode))
              txn[c][idx].data_sent = 1'b1;
            try_finish_write(c, idx);
          end
          FLOW_CMO:
          if (txn[c][idx].req.opcode == REQ_CLEAN_SHARED_PERSIST_SEP) begin
            if (f.resp != RESP_I)
              fail(c, $sformatf("Comp Resp %0d for CleanSharedPersistSep", f.resp));
            txn[c][idx].got_comp = 1'b1;
          end else finish_dataless(c, idx, f.resp);
          FLOW_CLEAN_UNIQUE, FLOW_MAKE_UNIQUE, FLOW_EVICT, FLOW_STASH, FLOW_WRITE_EVICT_OR_EVICT:
          finish_dataless(c, idx, f.resp);
          default: fail(c, $sformatf("Comp for %s", txn[c][idx].req.opcode.name()));
        endcase
      end
      RSP_COMP_CMO, RSP_PERSIST, RSP_COMP_PERSIST: handle_cmo_rsp(c, idx, f);
      RSP_RESP_SEP_DATA: begin
        if (f.src_id != HOME) fail(c, "RespSepData not from the slice");
        if (flow != FLOW_RAW && (flow != FLOW_READ_ONCE || txn[c][idx].req.exp_comp_ack))
          fail(c, "RespSepData for a read other than a once read or ReadNoSnp without CompAck");
        if (f.resp != RESP_I) fail(c, $sformatf("RespSepData Resp %0d", f.resp));
        if (txn[c][idx].got_sep || txn[c][idx].got_comp) fail(c, "second RespSepData");
        txn[c][idx].got_sep = 1'b1;
        if (txn[c][idx].got_data) finish_txn(c, idx);
      end
      default: fail(c, $sformatf("response opcode %0h is not part of this flow", f.opcode));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------

  function automatic void handle_dat(int c, dat_flit_t f);
    int         idx;
    cstate_e    next;
    cstate_e    s;
    int         version;
    flow_e      flow;
    line_addr_t addr;
    logic       keep_own;
    if (f.tgt_id != node_id_t'(c)) fail(c, $sformatf("data for node %0d", f.tgt_id));
    idx = int'(f.txn_id);
    if (idx >= int'(MAX_TXN) || !txn[c][idx].active)
      fail(c, $sformatf("unexpected data %0h for TxnID %0d", f.opcode, f.txn_id));
    if (txn[c][idx].flow != FLOW_RAW && feature_flit(txn[c][idx].req) && feature_dat(c, idx, f))
      return;
    flow = txn[c][idx].flow;
    addr = txn[c][idx].addr;
    if (flow == FLOW_RAW) begin
      record_raw(c, idx, 1'b1, 5'(f.opcode), f.resp_err, f.resp, f.dbid, f.src_id);
      if (f.opcode == DAT_COMP_DATA && txn[c][idx].req.exp_comp_ack && f.resp_err != RESP_ERR_NDERR)
        send_comp_ack(c, addr, f.dbid, txn[c][idx].req.qos);
      finish_txn(c, idx);
      return;
    end

    if (!(f.opcode inside {DAT_COMP_DATA, DAT_DATA_SEP_RESP}))
      fail(c, $sformatf("data opcode %0h is not part of this flow", f.opcode));
    if (!(flow inside {FLOW_READ_SHARED, FLOW_READ_UNIQUE, FLOW_READ_ONCE}))
      fail(c, $sformatf("read data for %s", txn[c][idx].req.opcode.name()));
    if (txn[c][idx].got_data) fail(c, "second read data");
    if (f.home_nid != HOME) fail(c, $sformatf("read data HomeNID %0d", f.home_nid));
    if (!resp_err_allowed(flow, f.resp_err))
      fail(c, $sformatf("read data RespErr %0d", f.resp_err));
    if (f.be != '1) fail(c, "read data without every byte enabled");

    // source rules: slice, DMT or Sep subordinate, or DCT owner
    if (f.opcode == DAT_DATA_SEP_RESP) begin
      if (!is_subordinate(f.src_id)) fail(c, $sformatf("DataSepResp from node %0d", f.src_id));
      if (flow != FLOW_READ_ONCE || txn[c][idx].req.exp_comp_ack)
        fail(c, "DataSepResp for a read other than a once read or ReadNoSnp without CompAck");
      if (f.resp != RESP_I) fail(c, $sformatf("DataSepResp Resp %0d", f.resp));
    end else if (f.src_id == HOME) begin
      if (f.dbid >= MEM_TXN_BASE) fail(c, "CompData from the slice with a downstream DBID");
    end else if (is_subordinate(f.src_id)) begin
      if (f.dbid < MEM_TXN_BASE || f.dbid > 8'hBF) fail(c, "DMT CompData DBID out of range");
      if (f.resp != RESP_UC) fail(c, "DMT CompData with a grant other than UC");
      if (!txn[c][idx].req.exp_comp_ack) fail(c, "DMT CompData for a read without CompAck");
    end else if (is_cluster(f.src_id)) begin
      if (f.src_id == node_id_t'(c)) fail(c, "CompData from itself");
      if (f.dbid >= MEM_TXN_BASE) fail(c, "DCT CompData DBID out of range");
    end else begin
      fail(c, $sformatf("CompData from node %0d", f.src_id));
    end
    if (f.opcode == DAT_COMP_DATA && !grant_allowed(flow, f.resp, f.src_id))
      fail(c, $sformatf(
           "%s granted Resp %0d by node %0d", txn[c][idx].req.opcode.name(), f.resp, f.src_id));

    case (f.resp)
      RESP_UC:    next = CS_UC;
      RESP_UC_PD: next = CS_UD;
      RESP_SC:    next = CS_SC;
      default:    next = CS_I;
    endcase
    s = line_state(c, addr);

    // MakeReadUnique from SD keeps its own dirty copy, because the slice
    // data does not hold it.
    keep_own = txn[c][idx].req.opcode == REQ_MAKE_READ_UNIQUE && s == CS_SD;
    if (!keep_own) begin
      line_t seen;
      seen = f.data;
      if (c == read_fault_cluster && addr == read_fault_line) begin
        seen[read_fault_bit] = !seen[read_fault_bit];
        read_fault_cluster   = -1;
        faults_applied++;
      end
      version = check_read(addr, c, seen, txn[c][idx].t_first, i_cycle, f.poison);
      if (version < 0 && !checks_counted)
        fail(c, $sformatf("read data mismatch on line %h: %s", addr, last_error));
    end

    txn[c][idx].got_data = 1'b1;
    last_data_src[c]     = f.src_id;
    last_grant[c]        = next;
    case (flow)
      FLOW_READ_ONCE: ;
      default: begin
        if (keep_own) begin
          set_line(c, addr, CS_UD, image[c][addr]);
        end else begin
          set_line(c, addr, next, f.data);
          if (next == CS_UD) dirty_bytes[c][addr] = '1;
          if (next != CS_I && f.poison != '0) held_poison[c][addr] = f.poison;
          else held_poison[c].delete(addr);
        end
      end
    endcase
    requester_done(addr, f.src_id == HOME && f.resp == RESP_UC_PD);
    if (f.opcode == DAT_COMP_DATA && txn[c][idx].req.exp_comp_ack)
      send_comp_ack(c, addr, f.dbid, txn[c][idx].req.qos);
    if (f.opcode == DAT_COMP_DATA || txn[c][idx].got_sep) finish_txn(c, idx);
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
      silent_evictions++;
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
    line_t        data;
    line_be_t     changed;
    int           count;
    int           b;
    line_poison_t poison;
    data    = image[c][addr];
    changed = '0;
    count   = $urandom_range(8, 1);
    for (int i = 0; i < count; i++) begin
      b            = $urandom_range(63, 0);
      data[8*b+:8] = 8'($urandom());
      changed[b]   = 1'b1;
    end
    if (data == image[c][addr]) begin
      data[7:0]  = ~data[7:0];
      changed[0] = 1'b1;
    end
    poison  = merge_poison(held_words(c, addr, '1), '0, changed);
    changed = changed | line_dirty_bytes(c, addr);
    set_line(c, addr, CS_UD, data);
    dirty_bytes[c][addr] = changed;
    if (poison != '0) held_poison[c][addr] = poison;
    else held_poison[c].delete(addr);
    apply_store(addr, c, data, i_cycle, poison);
  endfunction

  function automatic void skip_command(int c);
    commands_skipped++;
    last_skipped[c] = 1'b1;
  endfunction

  // Whether a generic request may be sent from the state held. Reads and
  // writes that would replace or bypass dirty data are not sent, and
  // requests of a line held unique that need no message are served here.
  typedef enum logic [1:0] {
    ISSUE_SEND,
    ISSUE_LOCAL,
    ISSUE_SKIP
  } issue_e;

  function automatic issue_e issue_rule(req_opcode_e op, cstate_e s);
    /*verilator no_inline_task*/
    case (flow_of(
        op
    ))
      FLOW_READ_SHARED:          return (s == CS_I) ? ISSUE_SEND : ISSUE_LOCAL;
      FLOW_READ_UNIQUE: begin
        if (cs_unique(s)) return ISSUE_LOCAL;
        if (s == CS_SD && op != REQ_MAKE_READ_UNIQUE) return ISSUE_SKIP;
        return ISSUE_SEND;
      end
      FLOW_READ_ONCE:            return cs_dirty(s) ? ISSUE_SKIP : ISSUE_SEND;
      FLOW_CLEAN_UNIQUE:         return cs_unique(s) ? ISSUE_LOCAL : ISSUE_SEND;
      FLOW_MAKE_UNIQUE:          return cs_unique(s) ? ISSUE_LOCAL : ISSUE_SEND;
      FLOW_EVICT:                return cs_dirty(s) ? ISSUE_SKIP : ISSUE_SEND;
      FLOW_STASH:                return ISSUE_SEND;
      FLOW_CMO:                  return cs_dirty(s) ? ISSUE_SKIP : ISSUE_SEND;
      FLOW_WRITE:                return cs_dirty(s) ? ISSUE_SKIP : ISSUE_SEND;
      FLOW_COPY_BACK: begin
        if (s == CS_I) return ISSUE_SKIP;
        if (op == REQ_WRITE_EVICT_FULL && cs_dirty(s)) return ISSUE_SKIP;
        if ((op == REQ_WRITE_BACK_PTL || write_clean_form(op)) && !cs_dirty(s)) return ISSUE_SKIP;
        return ISSUE_SEND;
      end
      FLOW_WRITE_EVICT_OR_EVICT: return (s == CS_I || cs_dirty(s)) ? ISSUE_SKIP : ISSUE_SEND;
      FLOW_ATOMIC:               return cs_dirty(s) ? ISSUE_SKIP : ISSUE_SEND;
      default:                   return ISSUE_SKIP;
    endcase
  endfunction

  // Returns 1 when the generic command has been consumed.
  function automatic logic issue_request(int c, cmd_t cmd);
    cstate_e   s;
    int        idx;
    flow_e     flow;
    issue_e    rule;
    req_flit_t req;
    logic      fill;
    s    = line_state(c, cmd.addr);
    flow = flow_of(cmd.opcode);
    if (flow == FLOW_NONE) fail(c, $sformatf("opcode %s is not modelled", cmd.opcode.name()));
    rule = issue_rule(cmd.opcode, s);
    last_skipped[c] = 1'b0;
    if (rule == ISSUE_SKIP) begin
      skip_command(c);
      return 1'b1;
    end
    if (rule == ISSUE_LOCAL) begin
      if (flow inside {FLOW_CLEAN_UNIQUE, FLOW_MAKE_UNIQUE}) begin
        local_store(c, cmd.addr);
      end else begin
        check_local(cmd.addr, c, image[c][cmd.addr]);
        if (model_errors > 0) fail(c, last_error);
        last_use[c][cmd.addr] = i_cycle;
      end
      local_hits++;
      return 1'b1;
    end

    // an ordered write waits for DBIDRespOrd of the one before
    if (cmd.order != 2'b00) begin
      if (ordered_open[c] >= 0) return 1'b0;
      cmd.exp_comp_ack = 1'b1;
    end
    if (opcode_needs_comp_ack(cmd.opcode)) cmd.exp_comp_ack = 1'b1;
    idx = free_txn(c);
    if (idx < 0) return 1'b0;
    fill = s == CS_I && flow inside {FLOW_READ_SHARED, FLOW_READ_UNIQUE, FLOW_MAKE_UNIQUE};
    if (fill) begin
      if (!make_room(c, cmd.qos)) return 1'b0;
      idx = free_txn(c);
      if (idx < 0) return 1'b0;
    end

    // a requester of these holds no copy, so a clean one is dropped first
    if (s != CS_I && (flow inside {FLOW_WRITE, FLOW_EVICT, FLOW_WRITE_EVICT_OR_EVICT} ||
                      cmd.opcode inside {REQ_CLEAN_INVALID, REQ_MAKE_INVALID}))
      set_line(c, cmd.addr, CS_I, '0);

    req = command_req(c, idx, cmd);
    check_lpid(c, req);
    open_txn(c, idx, CMD_REQUEST, cmd, flow, req);
    if (fill) begin
      txn[c][idx].fill = 1'b1;
      fills[c]++;
    end
    if (cmd.order != 2'b00) ordered_open[c] = idx;
    if (flow == FLOW_WRITE) begin
      txn[c][idx].wdata = cmd.data_given ? cmd.data : random_line();
      if (opcode_line_only(req.opcode)) txn[c][idx].wbe = '1;
      else if (cmd.no_byte_enabled) txn[c][idx].wbe = '0;
      else if (cmd.byte_enable != '0)
        txn[c][idx].wbe = cmd.byte_enable & request_window_be(req.addr[5:0], req.size);
      else txn[c][idx].wbe = random_be(request_window_be(req.addr[5:0], req.size));
    end
    return 1'b1;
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
    if (cmd.kind == CMD_REQUEST && feature_request(cmd)) return feature_issue(c, cmd);
    if (cmd.kind == CMD_REQUEST) return issue_request(c, cmd);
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
          silent_evictions++;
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

  // ---------------------------------------------------------------------------
  // Random stream
  // ---------------------------------------------------------------------------

  // The earlier mix of six commands, kept for tests that ask for it
  function automatic cmd_t random_cmd_old(int c);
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

  // Opcodes of the full mix. Each weight can be set by a plusarg named W_
  // and the opcode name without REQ_ (for example +W_MAKE_INVALID=0).
  function automatic void default_weights();
    foreach (opcode_weight[i]) opcode_weight[i] = 0;
    opcode_weight[REQ_READ_NO_SNP]             = 6;
    opcode_weight[REQ_READ_ONCE]               = 4;
    opcode_weight[REQ_READ_ONCE_CLEAN_INVALID] = 2;
    opcode_weight[REQ_READ_ONCE_MAKE_INVALID]  = 2;
    opcode_weight[REQ_READ_CLEAN]              = 4;
    opcode_weight[REQ_READ_NOT_SHARED_DIRTY]   = 4;
    opcode_weight[REQ_READ_SHARED]             = 8;
    opcode_weight[REQ_READ_UNIQUE]             = 6;
    opcode_weight[REQ_READ_PREFER_UNIQUE]      = 3;
    opcode_weight[REQ_MAKE_READ_UNIQUE]        = 4;
    opcode_weight[REQ_CLEAN_UNIQUE]            = 3;
    opcode_weight[REQ_MAKE_UNIQUE]             = 2;
    opcode_weight[REQ_EVICT]                   = 3;
    opcode_weight[REQ_STASH_ONCE_UNIQUE]       = 1;
    opcode_weight[REQ_STASH_ONCE_SHARED]       = 1;
    opcode_weight[REQ_CLEAN_SHARED]            = 2;
    opcode_weight[REQ_CLEAN_INVALID]           = 2;
    opcode_weight[REQ_MAKE_INVALID]            = 1;
    opcode_weight[REQ_WRITE_NO_SNP_PTL]        = 4;
    opcode_weight[REQ_WRITE_NO_SNP_FULL]       = 4;
    opcode_weight[REQ_WRITE_UNIQUE_PTL]        = 5;
    opcode_weight[REQ_WRITE_UNIQUE_FULL]       = 5;
    opcode_weight[REQ_WRITE_BACK_PTL]          = 3;
    opcode_weight[REQ_WRITE_BACK_FULL]         = 5;
    opcode_weight[REQ_WRITE_CLEAN_FULL]        = 3;
    opcode_weight[REQ_WRITE_EVICT_FULL]        = 3;
    opcode_weight[REQ_WRITE_EVICT_OR_EVICT]    = 3;
    store_weight                               = 20;
    for (int i = 0; i < int'(NUM_OPCODES); i++) begin
      req_opcode_e op;
      string       name;
      int          value;
      op = req_opcode_e'(i);
      if (flow_of(op) == FLOW_NONE) continue;
      name = op.name();
      if ($value$plusargs($sformatf("W_%s=%%d", name.substr(4, name.len() - 1)), value))
        opcode_weight[i] = value;
    end
    void'($value$plusargs("W_STORE=%d", store_weight));
    build_mix();
  endfunction

  // Draw lists for coherent lines (0) and non-snoopable lines (1)
  function automatic void build_mix();
    for (int k = 0; k < 2; k++) begin
      mix_opcode[k].delete();
      mix_weight[k].delete();
      mix_total[k] = 0;
    end
    for (int i = 0; i < int'(NUM_OPCODES); i++) begin
      int k;
      if (opcode_weight[i] <= 0) continue;
      k = int'(non_snoop_opcode(req_opcode_e'(i)));
      mix_opcode[k].push_back(req_opcode_e'(i));
      mix_weight[k].push_back(opcode_weight[i]);
      mix_total[k] += opcode_weight[i];
    end
  endfunction

  function automatic logic non_snoop_opcode(req_opcode_e op);
    return op inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL,
                      REQ_WRITE_NO_SNP_ZERO, [REQ_WRITE_NO_SNP_FULL_CLEAN_SH :
                                              REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP]};
  endfunction

  // Size and offset of a request that allows less than a line
  function automatic void random_window(ref cmd_t cmd);
    cmd.size   = req_size_e'($urandom_range(6, 0));
    cmd.offset = 6'($urandom()) & ~6'((1 << int'(cmd.size)) - 1);
  endfunction

  // One draw of the full mix. A draw that cannot be sent from the state held
  // is drawn again, so every weight reaches its flow.
  function automatic cmd_t random_request(int c);
    cmd_t        cmd;
    cstate_e     s;
    line_addr_t  addr;
    logic        non_snoop;
    int          total;
    int          roll;
    req_opcode_e op;
    non_snoop = non_snoop_pool.size() > 0 && $urandom_range(99, 0) < non_snoop_pct;
    if (non_snoop) addr = non_snoop_pool[$urandom_range(non_snoop_pool.size()-1, 0)];
    else addr = coherent_pool[$urandom_range(coherent_pool.size()-1, 0)];
    s  = line_state(c, addr);
    op = REQ_READ_SHARED;
    for (int attempt = 0; attempt < 8; attempt++) begin
      total = mix_total[int'(non_snoop)];
      if (!non_snoop) total += store_weight;
      if (total == 0) break;
      roll = $urandom_range(total - 1, 0);
      if (!non_snoop && roll < store_weight) begin
        if (cs_unique(s)) begin
          cmd      = '0;
          cmd.kind = CMD_STORE;
          cmd.addr = addr;
          return cmd;
        end
        continue;
      end
      if (!non_snoop) roll -= store_weight;
      foreach (mix_opcode[int'(non_snoop)][i]) begin
        if (roll < mix_weight[int'(non_snoop)][i]) begin
          op = mix_opcode[int'(non_snoop)][i];
          break;
        end
        roll -= mix_weight[int'(non_snoop)][i];
      end
      if (issue_rule(op, s) == ISSUE_SEND) break;
    end
    // half the evictions of clean lines are silent
    if (op == REQ_EVICT && silent_evict && !cs_dirty(s) && $urandom_range(1, 0) == 1) begin
      cmd      = '0;
      cmd.kind = CMD_EVICT;
      cmd.addr = addr;
      return cmd;
    end
    cmd        = request_command(op, addr);
    cmd.qos    = (random_qos == 4'hF) ? qos_t'($urandom()) : random_qos;
    cmd.pgroup = pgroup_t'($urandom());
    if (excl_pct > 0 && excl_random(op) && $urandom_range(99, 0) < excl_pct) begin
      cmd.excl = 1'b1;
      cmd.lpid = {cluster_t'(c), 1'($urandom())};
    end
    case (flow_of(
        op
    ))
      FLOW_READ_ONCE: begin
        random_window(cmd);
        cmd.exp_comp_ack = 1'($urandom());
      end
      FLOW_WRITE: begin
        if (!opcode_line_only(op)) random_window(cmd);
        cmd.exp_comp_ack = 1'($urandom());
        if (op inside {REQ_WRITE_UNIQUE_PTL, REQ_WRITE_UNIQUE_FULL} && $urandom_range(3, 0) == 0)
          cmd.order = 2'b10;
      end
      FLOW_ATOMIC: random_atomic(cmd);
      FLOW_STASH: begin
        cmd.stash_nid_valid = $urandom_range(7, 0) != 0;
        cmd.stash_nid       = node_id_t'($urandom_range(num_clusters - 1, 0));
      end
      default:     ;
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
      dirty_bytes[c].delete();
      held_poison[c].delete();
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
      ack_q[c].delete();
      comp_ack_hold[c].delete();
      raw_data_held[c].delete();
      delay_until[c]   = -1;
      ordered_open[c]  = -1;
      last_data_src[c] = '0;
      last_grant[c]    = CS_I;
      last_skipped[c]  = 1'b0;
    end
    reset_states();
    random_left = 0;
  endfunction

  initial begin
    requests_sent      = 0;
    requests_done      = 0;
    retries_seen       = 0;
    grants_seen        = 0;
    snoops_seen        = 0;
    forwards_sent      = 0;
    local_hits         = 0;
    commands_skipped   = 0;
    partial_snoop_data = 0;
    worst_latency      = 0;
    worst_latency_op   = 0;
    pct_write_unique   = 20;
    pct_read_unique    = 0;
    pct_store          = 40;
    pct_write_back     = 20;
    pct_evict          = 10;
    random_qos         = 4'hF;
    foreach (opcode_sent[i]) opcode_sent[i] = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      comp_ack_delay[c] = 0;
      cancel_next[c]    = 0;
      raw_data_mode[c]  = RAW_DATA_SEND;
    end
    default_weights();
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
      if (i_home_rsp_valid) begin
        rsp_flit_t f;
        f = rsp_flit_t'(i_home_rsp_flit);
        if (is_cluster(f.tgt_id) && f.src_id == HOME)
          home_sent(int'(f.tgt_id), int'(f.txn_id), 1'b0, int'(f.opcode), i_cycle);
      end
      if (i_home_dat_valid) begin
        dat_flit_t f;
        f = dat_flit_t'(i_home_dat_flit);
        if (is_cluster(f.tgt_id) && f.src_id == HOME)
          home_sent(int'(f.tgt_id), int'(f.txn_id), 1'b1, int'(f.opcode), i_cycle);
      end

      for (int c = 0; c < num_clusters; c++) begin
        // inbound messages
        if (i_snp_valid[c]) handle_snoop(c, snp_flit_t'(i_snp_flit[c]));
        if (i_rsp_valid[c]) handle_rsp(c, rsp_flit_t'(i_rsp_flit[c]), i_rsp_time[c]);
        if (i_dat_valid[c]) handle_dat(c, dat_flit_t'(i_dat_flit[c]));

        // held CompAcks that are due
        for (int i = 0; i < ack_q[c].size(); i++) begin
          if (ack_q[c][i].due <= i_cycle) begin
            rsp_q[c].push_back(ack_q[c][i].flit);
            ack_q[c].delete(i);
            break;
          end
        end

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
          cmd = old_mix ? random_cmd_old(c) : random_request(c);
          if (!line_busy(c, cmd.addr) && issue(c, cmd)) pair_excl_load(c, cmd);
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

  final begin
    string line;
    line = "";
    for (int i = 0; i < int'(NUM_OPCODES); i++) begin
      req_opcode_e op;
      op = req_opcode_e'(i);
      if (opcode_sent[i] > 0) line = {line, $sformatf(" %s=%0d", op.name(), opcode_sent[i])};
    end
    if (requests_sent > 0) begin
      $display("cluster requests by opcode:%s (skipped %0d, partial snoop data %0d)", line,
               commands_skipped, partial_snoop_data);
      $display(
          "cluster races: %0d silent evictions, %0d snoops met a copy-back, %0d copy-backs sent in I, %0d copy-backs provoked",
          silent_evictions, copy_back_races, copy_backs_lost, races_provoked);
      feature_stats();
    end
  end

  // ---------------------------------------------------------------------------
  // Test interface
  // ---------------------------------------------------------------------------

  function automatic void push_cmd(int c, cmd_t cmd);
    cmd_q[c].push_back(cmd);
  endfunction

  // The next CompData of a line to cluster c reaches the reference model with
  // one bit flipped, while the cluster keeps the line as received.
  function automatic void flip_next_read(int c, line_addr_t addr, int position);
    read_fault_cluster = c;
    read_fault_line    = addr;
    read_fault_bit     = position;
  endfunction

  // The next snoop that takes a UC copy of a line in cluster c to I leaves it
  // in UC. The snoop answer still says I.
  function automatic void keep_next_unique(int c, line_addr_t addr);
    keep_fault_cluster = c;
    keep_fault_line    = addr;
  endfunction

  // Queue any command, including a generic request built with
  // request_command() and then given its fields
  function automatic void run_cmd(int c, cmd_t cmd);
    if (cmd.kind == CMD_REQUEST && flow_of(cmd.opcode) == FLOW_NONE)
      fail(c, $sformatf("opcode %s is not modelled", cmd.opcode.name()));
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

  // Send one request flit as given, with no state change and no check of
  // its answers, which are kept in raw_answers. Write data owed after a DBID
  // is sent with the bytes given. Returns the TxnID, or -1 when none is free.
  function automatic int send_raw(int c, req_flit_t r, line_t data, line_be_t be);
    int   idx;
    cmd_t cmd;
    idx = free_txn(c);
    if (idx < 0) return -1;
    r.tgt_id = HOME;
    r.src_id = node_id_t'(c);
    r.txn_id = txn_id_t'(idx);
    cmd      = request_command(r.opcode, r.addr[PA_W-1:LINE_OFFSET_W]);
    open_txn(c, idx, CMD_REQUEST, cmd, FLOW_RAW, r);
    busy[c].delete(txn[c][idx].addr);
    txn[c][idx].wdata = data;
    txn[c][idx].wbe   = be;
    return idx;
  endfunction

  // How the write data of later raw requests of a cluster is sent
  function automatic void set_raw_data(int c, raw_data_e mode);
    raw_data_mode[c] = mode;
  endfunction

  // Send the held raw write data of a cluster, one flit per cycle from the
  // next cycle on
  function automatic void release_raw_data(int c);
    while (raw_data_held[c].size() > 0) dat_q[c].push_back(raw_data_held[c].pop_front());
  endfunction

  // Delay every CompAck of a cluster
  function automatic void set_comp_ack_delay(int c, int cycles);
    comp_ack_delay[c] = cycles;
  endfunction

  // Delay the next CompAck a cluster sends for one line
  function automatic void hold_comp_ack(int c, line_addr_t addr, int cycles);
    comp_ack_hold[c][addr] = cycles;
  endfunction

  // Send WriteDataCancel in place of the next count write data flits
  function automatic void cancel_writes(int c, int count);
    cancel_next[c] = count;
  endfunction

  function automatic void set_weight(req_opcode_e op, int weight);
    opcode_weight[int'(op)] = weight;
    build_mix();
  endfunction

  function automatic void set_store_weight(int weight);
    store_weight = weight;
  endfunction

  function automatic logic idle(int c);
    return cmd_q[c].size() == 0 && active_txns[c] == 0 && req_q[c].size() == 0 &&
        rsp_q[c].size() == 0 && dat_q[c].size() == 0 && ack_q[c].size() == 0;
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

  function automatic line_poison_t peek_poison(int c, line_addr_t addr);
    return held_poison[c].exists(addr) ? held_poison[c][addr] : '0;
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

  // Every eighth line of the pool is used only by ReadNoSnp and WriteNoSnp
  // in the full mix, so that no cluster ever caches it.
  function automatic void set_pool(line_addr_t pool[$]);
    random_pool = pool;
    coherent_pool.delete();
    non_snoop_pool.delete();
    foreach (pool[i]) begin
      if (i % 8 == 3 && !old_mix) non_snoop_pool.push_back(pool[i]);
      else coherent_pool.push_back(pool[i]);
    end
  endfunction

  // ===========================================================================
  // Atomics, exclusive stores, zero writes and stash writes
  // ===========================================================================

  import th_ref_feature_pkg::*;

  // These requests are issued and completed here. Their responses and data
  // reach this block from handle_rsp and handle_dat before any flow rule,
  // except RetryAck, which takes the common path.
  line_t     feature_operand      [NUM_CLUSTERS][    MAX_TXN];
  line_t     feature_old          [NUM_CLUSTERS][    MAX_TXN];
  resp_err_e feature_err          [NUM_CLUSTERS][    MAX_TXN];
  longint    feature_data_sent_at [NUM_CLUSTERS][    MAX_TXN];
  bit        excl_store_due       [NUM_CLUSTERS][line_addr_t];
  bit        excl_pair            [NUM_CLUSTERS][    MAX_TXN];

  // statistics
  longint    atomics_done = 0;
  longint    zero_writes_done = 0;
  longint    excl_passed = 0;
  longint    excl_failed = 0;
  longint    excl_errors = 0;
  longint    excl_pairs = 0;
  int        feature_weight;

  function automatic logic feature_request(cmd_t cmd);
    return is_atomic(cmd.opcode) || is_zero_write(cmd.opcode) ||
        (cmd.excl && cmd.opcode inside {REQ_CLEAN_UNIQUE, REQ_MAKE_READ_UNIQUE, REQ_READ_NO_SNP,
                                        REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL});
  endfunction

  function automatic logic feature_flit(req_flit_t req);
    return is_atomic(req.opcode) || is_zero_write(req.opcode) ||
        (req.excl && req.opcode inside {REQ_CLEAN_UNIQUE, REQ_MAKE_READ_UNIQUE, REQ_READ_NO_SNP,
                                        REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL});
  endfunction

  function automatic logic excl_load(req_opcode_e op);
    return op inside {REQ_READ_NO_SNP, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_SHARED,
                      REQ_READ_PREFER_UNIQUE};
  endfunction

  // opcodes that the random stream marks with Excl
  function automatic logic excl_random(req_opcode_e op);
    return excl_load(op) || op inside {REQ_CLEAN_UNIQUE, REQ_MAKE_READ_UNIQUE,
                                       REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
  endfunction

  function automatic logic excl_write(req_flit_t req);
    return req.excl && req.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
  endfunction

  function automatic logic monitor_busy(int c, lpid_t lpid);
    for (int i = 0; i < max_txn; i++)
    if (txn[c][i].active && txn[c][i].req.excl && txn[c][i].req.lpid == lpid &&
        txn[c][i].req.opcode inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL})
      return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // Returns 1 when the command has been consumed.
  function automatic logic feature_issue(int c, cmd_t cmd);
    cstate_e   s;
    int        idx;
    req_flit_t req;
    logic      store;
    s = line_state(c, cmd.addr);
    last_skipped[c] = 1'b0;

    // exclusive stores need a shared copy; on a unique line they are local
    if (cmd.opcode inside {REQ_CLEAN_UNIQUE, REQ_MAKE_READ_UNIQUE}) begin
      if (cs_unique(s)) begin
        local_store(c, cmd.addr);
        local_hits++;
        return 1'b1;
      end
      if (s == CS_I) begin
        skip_command(c);
        return 1'b1;
      end
    end

    // the requester of an atomic or a write holds no copy, so a clean one
    // is dropped first and a dirty one stops the command
    store = is_atomic(cmd.opcode) || is_zero_write(cmd.opcode) ||
        cmd.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL, REQ_READ_NO_SNP};
    if (store && cs_dirty(s)) begin
      skip_command(c);
      return 1'b1;
    end

    // A core has one non-snoopable exclusive open at a time. Two of one
    // LPID to different lines could pass in the slice in either order, and
    // that order is not seen at the ports.
    if (cmd.excl && cmd.opcode inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_FULL,
                                       REQ_WRITE_NO_SNP_PTL} &&
        monitor_busy(
            c, (cmd.lpid != '0) ? cmd.lpid : {cluster_t'(c), 1'b0}
        ))
      return 1'b0;

    idx = free_txn(c);
    if (idx < 0) return 1'b0;
    if (store && s != CS_I && cmd.opcode != REQ_READ_NO_SNP) set_line(c, cmd.addr, CS_I, '0);

    cmd.order = 2'b00;
    if (is_atomic(cmd.opcode)) cmd.exp_comp_ack = 1'b0;
    if (opcode_needs_comp_ack(cmd.opcode)) cmd.exp_comp_ack = 1'b1;
    req = command_req(c, idx, cmd);
    check_lpid(c, req);
    // AtomicCompare is aligned to half its size, not to its size
    if (req.opcode == REQ_ATOMIC_COMPARE)
      req.addr[5:0] = cmd.offset & ~6'(size_bytes(cmd.size) / 2 - 1);
    if (is_atomic(req.opcode) && !atomic_legal(req.opcode, req.size, req.addr[5:0]))
      fail(c, $sformatf(
           "atomic %0h with size %0d at offset %h is malformed", req.opcode, req.size, req.addr[5:0]
           ));
    open_txn(c, idx, CMD_REQUEST, cmd, flow_of(req.opcode), req);
    feature_err[c][idx]          = RESP_ERR_OK;
    feature_data_sent_at[c][idx] = -1;
    if (is_atomic(req.opcode))
      feature_operand[c][idx] = operand_line(
          req.opcode, req.size, req.addr[5:0], cmd.atomic_operand
      );
    if (is_zero_write(req.opcode))
      txn[c][idx].version = begin_write(txn[c][idx].addr, c, zero_line(), i_cycle);
    if (excl_write(req)) begin
      txn[c][idx].wdata = cmd.data_given ? cmd.data : random_line();
      if (opcode_line_only(req.opcode)) txn[c][idx].wbe = '1;
      else if (cmd.no_byte_enabled) txn[c][idx].wbe = '0;
      else if (cmd.byte_enable != '0)
        txn[c][idx].wbe = cmd.byte_enable & request_window_be(req.addr[5:0], req.size);
      else txn[c][idx].wbe = random_be(request_window_be(req.addr[5:0], req.size));
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Exclusive pairs
  // ---------------------------------------------------------------------------

  // An exclusive load of the random stream is followed by its store as soon
  // as the load completes, because a store drawn on its own rarely meets its
  // LPID's entry or a held copy. The store is placed at the head of the
  // command queue so that nothing of this cluster comes between.
  function automatic void pair_excl_load(int c, cmd_t cmd);
    if (cmd.kind != CMD_REQUEST || !cmd.excl || !excl_load(cmd.opcode)) return;
    if (busy[c].exists(cmd.addr)) excl_pair[c][busy[c][cmd.addr]] = 1'b1;
  endfunction

  function automatic void excl_load_done(int c, int idx);
    cmd_t        cmd;
    req_opcode_e op;
    if (!excl_pair[c][idx]) return;
    excl_pair[c][idx] = 1'b0;
    if (txn[c][idx].req.opcode == REQ_READ_NO_SNP)
      op = $urandom_range(1, 0) ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
    else op = $urandom_range(1, 0) ? REQ_CLEAN_UNIQUE : REQ_MAKE_READ_UNIQUE;
    cmd = request_command(op, txn[c][idx].addr);
    if (op == REQ_WRITE_NO_SNP_PTL) random_window(cmd);
    if (op inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL}) cmd.exp_comp_ack = 1'($urandom());
    cmd.qos    = txn[c][idx].req.qos;
    cmd.pgroup = txn[c][idx].req.pgroup;
    cmd.excl   = 1'b1;
    cmd.lpid   = txn[c][idx].req.lpid;
    cmd_q[c].push_front(cmd);
    excl_pairs++;
  endfunction

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  // An atomic is serialized when the slice sends its last response: the old
  // value is the latest version then, and the result becomes the next one.
  function automatic void atomic_order(int c, int idx, longint sent);
    line_addr_t addr;
    req_flit_t  req;
    line_t      result;
    int         id;
    addr = txn[c][idx].addr;
    req = txn[c][idx].req;
    feature_old[c][idx] = current_data(addr);
    result = atomic_result(req.opcode, req.size, req.addr[5:0], feature_old[c][idx],
                           feature_operand[c][idx]);
    id = begin_write(addr, c, result, feature_data_sent_at[c][idx]);
    order_write(id, sent);
    txn[c][idx].t_order = sent;
  endfunction

  function automatic void atomic_done(int c, int idx, logic has_data, line_t data, line_be_t be);
    line_addr_t addr;
    req_flit_t  req;
    string      error;
    addr = txn[c][idx].addr;
    req  = txn[c][idx].req;
    if (txn[c][idx].t_order < 0)
      fail(c, $sformatf("atomic %0h completed before the slice sent its response", req.opcode));
    if (has_data) begin
      error = check_old_value(req.opcode, req.size, req.addr[5:0], feature_old[c][idx], data, be);
      if (error != "")
        fail(c, $sformatf("atomic %0h to %h old value: %s", req.opcode, addr, error));
    end
    requester_done(addr, 1'b0);
    monitor_write(addr, req.lpid, txn[c][idx].t_order);
    atomics_done++;
    finish_txn(c, idx);
  endfunction

  function automatic void zero_done(int c, int idx);
    requester_done(txn[c][idx].addr, 1'b0);
    zero_writes_done++;
    if (txn[c][idx].req.exp_comp_ack)
      send_comp_ack(c, txn[c][idx].addr, txn[c][idx].comp_dbid, txn[c][idx].req.qos);
    finish_txn(c, idx);
  endfunction

  // A non-snoopable exclusive store is judged at its completion, and only a
  // passing store writes.
  function automatic void excl_write_done(int c, int idx);
    line_addr_t addr;
    req_flit_t  req;
    logic       passes;
    int         id;
    addr   = txn[c][idx].addr;
    req    = txn[c][idx].req;
    passes = monitor_store(req.lpid, addr, txn[c][idx].t_comp);
    if (passes && feature_err[c][idx] inside {RESP_ERR_DERR, RESP_ERR_NDERR}) excl_errors++;
    else if (feature_err[c][idx] != exclusive_resp(passes))
      fail(c, $sformatf(
           "exclusive %0h of LPID %0d to %h answered RespErr %0d, model %0s",
           req.opcode,
           req.lpid,
           addr,
           feature_err[c][idx],
           passes ? "passes" : "fails"
           ));
    if (passes && txn[c][idx].cmd.cancel_data) begin
      requester_done(addr, 1'b0);
      excl_passed++;
    end else if (passes) begin
      line_poison_t poison;
      poison = sent_poison(txn[c][idx].cmd.poison, txn[c][idx].wbe);
      if (txn[c][idx].wbe == '1)
        id = begin_write(addr, c, txn[c][idx].wdata, feature_data_sent_at[c][idx], poison);
      else
        id = begin_partial_write(
            addr, c, txn[c][idx].wdata, txn[c][idx].wbe, feature_data_sent_at[c][idx], poison
        );
      requester_done(addr, 1'b0);
      order_write(id, txn[c][idx].t_comp);
      excl_passed++;
    end else begin
      excl_failed++;
    end
    if (req.exp_comp_ack) send_comp_ack(c, addr, txn[c][idx].comp_dbid, req.qos);
    finish_txn(c, idx);
  endfunction

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  function automatic void send_feature_data(int c, int idx, txn_id_t dbid);
    req_flit_t req;
    line_be_t  be;
    req = txn[c][idx].req;
    if (txn[c][idx].data_sent) fail(c, "second DBID for one write");
    if (is_atomic(req.opcode)) begin
      be = window_be(outbound_window(req.opcode, req.size, req.addr[5:0]));
      dat_q[c].push_back(make_dat(
                         c,
                         HOME,
                         dbid,
                         DAT_NON_COPY_BACK_WR_DATA,
                         RESP_I,
                         merge_bytes(
                             '0, feature_operand[c][idx], be
                         ),
                         be,
                         req.qos
                         ));
    end else if (txn[c][idx].cmd.cancel_data) begin
      dat_q[c].push_back(make_dat(c, HOME, dbid, DAT_WRITE_DATA_CANCEL, RESP_I, '0, '0, req.qos));
    end else begin
      dat_q[c].push_back(make_dat(
                         c,
                         HOME,
                         dbid,
                         DAT_NON_COPY_BACK_WR_DATA,
                         RESP_I,
                         merge_bytes(
                             '0, txn[c][idx].wdata, txn[c][idx].wbe
                         ),
                         txn[c][idx].wbe,
                         req.qos
                         ));
      dat_q[c][$].poison = sent_poison(txn[c][idx].cmd.poison, txn[c][idx].wbe);
    end
    txn[c][idx].data_sent        = 1'b1;
    feature_data_sent_at[c][idx] = i_cycle;
  endfunction

  // Returns 1 when the response was handled here. A response to an
  // exclusive request that takes the common path is passed on with RespErr
  // OK once its own value has been checked.
  function automatic logic feature_rsp(int c, int idx, inout rsp_flit_t f, input longint sent);
    req_flit_t req;
    cstate_e   s;
    logic      passes;
    req = txn[c][idx].req;
    if (f.src_id != HOME)
      fail(c, $sformatf("response %0h for %0h from node %0d", f.opcode, req.opcode, f.src_id));

    // atomics: DBIDResp, then Comp for AtomicStore
    if (is_atomic(req.opcode)) begin
      if (f.resp_err != RESP_ERR_OK) fail(c, $sformatf("atomic answered RespErr %0d", f.resp_err));
      case (f.opcode)
        RSP_DBID_RESP: begin
          if (txn[c][idx].got_dbid) fail(c, "second DBIDResp for an atomic");
          txn[c][idx].got_dbid  = 1'b1;
          txn[c][idx].comp_dbid = f.dbid;
          send_feature_data(c, idx, f.dbid);
        end
        RSP_COMP: begin
          if (atomic_returns_data(req.opcode)) fail(c, "Comp for an atomic that returns data");
          if (!txn[c][idx].data_sent) fail(c, "AtomicStore Comp before its operand was sent");
          if (f.resp != RESP_I) fail(c, $sformatf("AtomicStore Comp Resp %0d", f.resp));
          atomic_done(c, idx, 1'b0, '0, '0);
        end
        default: fail(c, $sformatf("response %0h for an atomic", f.opcode));
      endcase
      return 1'b1;
    end

    // zero writes: no data flit, never DWT
    if (is_zero_write(req.opcode)) begin
      if (f.resp_err != RESP_ERR_OK)
        fail(c, $sformatf("zero write answered RespErr %0d", f.resp_err));
      case (f.opcode)
        RSP_COMP_DBID_RESP: begin
          if (txn[c][idx].got_dbid || txn[c][idx].got_comp) fail(c, "second CompDBIDResp");
          txn[c][idx].got_dbid  = 1'b1;
          txn[c][idx].got_comp  = 1'b1;
          txn[c][idx].comp_dbid = f.dbid;
          zero_done(c, idx);
        end
        RSP_DBID_RESP, RSP_DBID_RESP_ORD: begin
          if (txn[c][idx].got_dbid) fail(c, "second DBIDResp for a zero write");
          if (f.opcode == RSP_DBID_RESP_ORD) fail(c, "DBIDRespOrd for an unordered zero write");
          txn[c][idx].got_dbid = 1'b1;
          if (txn[c][idx].got_comp) zero_done(c, idx);
        end
        RSP_COMP: begin
          if (txn[c][idx].got_comp) fail(c, "second Comp for a zero write");
          txn[c][idx].got_comp  = 1'b1;
          txn[c][idx].t_comp    = sent;
          txn[c][idx].comp_dbid = f.dbid;
          if (txn[c][idx].got_dbid) zero_done(c, idx);
        end
        default: fail(c, $sformatf("response %0h for a zero write", f.opcode));
      endcase
      return 1'b1;
    end

    // non-snoopable exclusive stores, never DWT
    if (excl_write(req)) begin
      if (!(f.resp_err inside {RESP_ERR_OK, RESP_ERR_EXOK, RESP_ERR_DERR, RESP_ERR_NDERR}))
        fail(c, $sformatf("exclusive store answered RespErr %0d", f.resp_err));
      case (f.opcode)
        RSP_COMP_DBID_RESP, RSP_DBID_RESP: begin
          if (txn[c][idx].got_dbid) fail(c, "second DBIDResp for an exclusive store");
          txn[c][idx].got_dbid = 1'b1;
          if (f.opcode == RSP_COMP_DBID_RESP) begin
            txn[c][idx].got_comp  = 1'b1;
            txn[c][idx].t_comp    = sent;
            txn[c][idx].comp_dbid = f.dbid;
            feature_err[c][idx]   = f.resp_err;
          end
          send_feature_data(c, idx, f.dbid);
        end
        RSP_COMP: begin
          if (txn[c][idx].got_comp) fail(c, "second Comp for an exclusive store");
          txn[c][idx].got_comp  = 1'b1;
          txn[c][idx].t_comp    = sent;
          txn[c][idx].comp_dbid = f.dbid;
          feature_err[c][idx]   = f.resp_err;
        end
        default: fail(c, $sformatf("response %0h for an exclusive store", f.opcode));
      endcase
      if (txn[c][idx].got_comp && txn[c][idx].data_sent) excl_write_done(c, idx);
      return 1'b1;
    end

    // snoopable exclusive CleanUnique: it passes exactly when the requester
    // still holds its copy, because a snoop that took it came from a
    // request that passed first and removed it from the SF
    if (req.opcode == REQ_CLEAN_UNIQUE) begin
      if (f.opcode != RSP_COMP) fail(c, $sformatf("response %0h for CleanUnique", f.opcode));
      s      = line_state(c, txn[c][idx].addr);
      passes = s != CS_I;
      if (f.resp_err != exclusive_resp(passes))
        fail(c, $sformatf(
             "exclusive CleanUnique holding %s answered RespErr %0d", cs_name(s), f.resp_err));
      txn[c][idx].comp_dbid = f.dbid;
      if (passes) begin
        if (f.resp != RESP_UC) fail(c, $sformatf("passing CleanUnique Comp Resp %0d", f.resp));
        set_line(c, txn[c][idx].addr, cs_dirty(s) ? CS_UD : CS_UC, image[c][txn[c][idx].addr]);
        local_store(c, txn[c][idx].addr);
        excl_passed++;
      end else begin
        if (f.resp != RESP_I) fail(c, $sformatf("failing CleanUnique Comp Resp %0d", f.resp));
        excl_failed++;
      end
      requester_done(txn[c][idx].addr, 1'b0);
      send_comp_ack(c, txn[c][idx].addr, f.dbid, req.qos);
      finish_txn(c, idx);
      return 1'b1;
    end

    // MakeReadUnique and ReadNoSnp with Excl take no response but RetryAck
    fail(c, $sformatf("response %0h for exclusive %0h", f.opcode, req.opcode));
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------

  function automatic logic feature_dat(int c, int idx, inout dat_flit_t f);
    req_flit_t req;
    cstate_e   s;
    logic      passes;
    req = txn[c][idx].req;

    if (is_atomic(req.opcode)) begin
      if (f.opcode != DAT_COMP_DATA || !atomic_returns_data(req.opcode))
        fail(c, $sformatf("data %0h for atomic %0h", f.opcode, req.opcode));
      if (f.src_id != HOME || f.home_nid != HOME)
        fail(c, $sformatf("atomic CompData from node %0d", f.src_id));
      if (f.resp != RESP_I || f.resp_err != RESP_ERR_OK)
        fail(c, $sformatf("atomic CompData Resp %0d RespErr %0d", f.resp, f.resp_err));
      if (!txn[c][idx].data_sent) fail(c, "atomic CompData before its operand was sent");
      if (f.dbid != txn[c][idx].comp_dbid)
        fail(c, $sformatf("atomic CompData DBID %h, DBIDResp gave %h", f.dbid, txn[c][idx].comp_dbid
             ));
      if (f.poison != '0) fail(c, "atomic CompData poisoned");
      atomic_done(c, idx, 1'b1, f.data, f.be);
      return 1'b1;
    end

    // ReadNoSnp with Excl is monitored and answered EXOK by the slice itself
    if (req.opcode == REQ_READ_NO_SNP) begin
      if (f.opcode != DAT_COMP_DATA || f.src_id != HOME)
        fail(c, $sformatf("exclusive ReadNoSnp answered with %0h from node %0d", f.opcode, f.src_id
             ));
      if (!(f.resp_err inside {RESP_ERR_EXOK, RESP_ERR_DERR, RESP_ERR_NDERR}))
        fail(c, $sformatf("exclusive ReadNoSnp answered RespErr %0d", f.resp_err));
      if (txn[c][idx].t_order < 0) fail(c, "exclusive ReadNoSnp data never left the slice");
      monitor_load(req.lpid, txn[c][idx].addr, txn[c][idx].t_order);
      if (f.resp_err == RESP_ERR_EXOK) begin
        f.resp_err = RESP_ERR_OK;
        return 1'b0;
      end

      // A subordinate error takes the place of EXOK and still sets the entry.
      // Its data is unreliable, so it is not compared.
      excl_errors++;
      txn[c][idx].got_data = 1'b1;
      requester_done(txn[c][idx].addr, 1'b0);
      if (req.exp_comp_ack) send_comp_ack(c, txn[c][idx].addr, f.dbid, req.qos);
      finish_txn(c, idx);
      return 1'b1;
    end

    // MakeReadUnique with Excl: a pass runs the unique read without DCT or
    // DMT and answers EXOK from the slice, and a fail runs as ReadShared.
    if (req.opcode == REQ_MAKE_READ_UNIQUE) begin
      s      = line_state(c, txn[c][idx].addr);
      passes = s != CS_I;
      if (passes && f.src_id != HOME)
        fail(c, $sformatf("passing exclusive MakeReadUnique got its data from node %0d", f.src_id));
      if (f.src_id == HOME && f.resp_err != exclusive_resp(passes))
        fail(c, $sformatf(
             "exclusive MakeReadUnique holding %s answered RespErr %0d", cs_name(s), f.resp_err));
      if (f.src_id != HOME && f.resp_err != RESP_ERR_OK)
        fail(c, $sformatf("MakeReadUnique data from node %0d with RespErr %0d", f.src_id, f.resp_err
             ));
      if (passes) begin
        excl_passed++;
        excl_store_due[c][txn[c][idx].addr] = 1'b1;
      end else begin
        excl_failed++;
        txn[c][idx].flow = FLOW_READ_SHARED;
      end
      f.resp_err = RESP_ERR_OK;
      return 1'b0;
    end

    fail(c, $sformatf("data %0h for %0h", f.opcode, req.opcode));
    return 1'b1;
  endfunction

  // The store of a passing MakeReadUnique follows its grant.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < num_clusters; c++) excl_store_due[c].delete();
      monitor_reset();
    end else begin
      for (int c = 0; c < num_clusters; c++) begin
        line_addr_t addr;
        if (excl_store_due[c].first(addr) && !line_busy(c, addr)) begin
          if (cs_unique(line_state(c, addr))) local_store(c, addr);
          excl_store_due[c].delete(addr);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Random stream
  // ---------------------------------------------------------------------------

  // +FEATURE_WEIGHT=n gives every atomic, zero write and WriteUniqueFullStash
  // the weight n in the full mix. It is off unless given.
  function automatic void feature_weights(int weight);
    for (int i = int'(REQ_ATOMIC_STORE_ADD); i <= int'(REQ_ATOMIC_COMPARE); i++)
    opcode_weight[i] = weight;
    opcode_weight[REQ_WRITE_NO_SNP_ZERO]       = weight;
    opcode_weight[REQ_WRITE_UNIQUE_ZERO]       = weight;
    opcode_weight[REQ_WRITE_UNIQUE_FULL_STASH] = weight;
    build_mix();
  endfunction

  // Persist CMOs and combined write-plus-CMO requests join the random mix
  // only with +PERSIST_WEIGHT, so that a line can turn them on once the
  // slice runs their flows.
  function automatic void persist_weights(int weight);
    opcode_weight[REQ_CLEAN_SHARED_PERSIST]     = weight;
    opcode_weight[REQ_CLEAN_SHARED_PERSIST_SEP] = weight;
    for (
        int i = int'(REQ_WRITE_NO_SNP_FULL_CLEAN_SH);
        i <= int'(REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP);
        i++
    )
    opcode_weight[i] = weight;
    build_mix();
  endfunction

  int persist_weight;

  initial begin
    if (!$value$plusargs("FEATURE_WEIGHT=%d", feature_weight)) feature_weight = 0;
    if (!$value$plusargs("PERSIST_WEIGHT=%d", persist_weight)) persist_weight = 0;
    @(posedge i_clk);
    if (feature_weight > 0) feature_weights(feature_weight);
    if (persist_weight > 0) persist_weights(persist_weight);
  end

  // Size, offset and operand of a random atomic
  function automatic void random_atomic(ref cmd_t cmd);
    int bytes;
    if (cmd.opcode == REQ_ATOMIC_COMPARE) begin
      cmd.size   = req_size_e'($urandom_range(5, 1));
      bytes      = size_bytes(cmd.size);
      cmd.offset = 6'($urandom()) & ~6'(bytes / 2 - 1);
    end else begin
      cmd.size   = req_size_e'($urandom_range(3, 0));
      bytes      = size_bytes(cmd.size);
      cmd.offset = 6'($urandom()) & ~6'(bytes - 1);
    end
    cmd.atomic_op = atomic_op(cmd.opcode);
    cmd.exp_comp_ack = 1'b0;
    cmd.atomic_operand = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  // Test interface
  function automatic void feature_stats();
    $display(
        "cluster feature requests: atomics %0d, zero writes %0d, exclusive passes %0d fails %0d errors %0d pairs %0d",
        atomics_done, zero_writes_done, excl_passed, excl_failed, excl_errors, excl_pairs);
  endfunction

endmodule
