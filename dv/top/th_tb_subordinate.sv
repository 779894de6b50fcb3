// =============================================================================
// th_tb_subordinate.sv : DDR and persistent-memory subordinate models
// =============================================================================

module th_tb_subordinate
  import th_pkg::*;
  import th_ref_pkg::*;
#(
    parameter int unsigned HOME_NODE = 32
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle,

    // from the mesh
    input logic                  i_req_valid[NUM_SUBS],
    input logic [REQ_FLIT_W-1:0] i_req_flit [NUM_SUBS],
    input logic                  i_dat_valid[NUM_SUBS],
    input logic [DAT_FLIT_W-1:0] i_dat_flit [NUM_SUBS],

    // to the mesh
    output logic                  o_rsp_valid[NUM_SUBS],
    output logic [RSP_FLIT_W-1:0] o_rsp_flit [NUM_SUBS],
    output logic                  o_dat_valid[NUM_SUBS],
    output logic [DAT_FLIT_W-1:0] o_dat_flit [NUM_SUBS]
);

  // Loops over subordinates and bytes use a variable bound, so Verilator
  // keeps them rolled.
  int num_subs = NUM_SUBS;
  int line_bytes = LINE_BYTES;

  localparam node_id_t HOME = node_id_t'(HOME_NODE);
  localparam int unsigned NUM_DBIDS = 256;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  int read_min;
  int read_max;
  int err_pct;
  bit write_latency;
  bit combined_write = 1'b0;

  initial begin
    if (!$value$plusargs("SUB_READ_MIN=%d", read_min)) read_min = 60;
    if (!$value$plusargs("SUB_READ_MAX=%d", read_max)) read_max = 120;
    if (!$value$plusargs("SUB_ERR_PCT=%d", err_pct)) err_pct = 0;
    write_latency = $test$plusargs("SUB_WRITE_LATENCY");
  end

  // ---------------------------------------------------------------------------
  // Storage and operations
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    OP_READ,
    OP_WRITE,
    OP_PERSIST,
    OP_OTHER
  } op_kind_e;

  typedef struct {
    op_kind_e     kind;
    int           sub;
    req_flit_t    req;
    longint       t_accept;
    longint       t_ready;
    txn_id_t      dbid;
    bit           data_in;
    bit           comp_sent;
    bit           cancelled;
    line_t        data;
    line_be_t     be;
    line_poison_t poison;
    resp_err_e    err;
  } op_t;

  // Persistent-memory writes land in a volatile buffer first and reach the
  // persistent array only on a persist CMO, so a dropped buffer loses them.
  line_t        memory      [line_addr_t];
  line_poison_t poison_mem  [line_addr_t];
  line_t        volatile_buf[line_addr_t];
  int           line_sub    [line_addr_t];

  op_t          ops         [int];
  int           next_op;
  int           line_ops    [line_addr_t] [        $];
  int           dbid_op     [   NUM_SUBS] [NUM_DBIDS];
  int           next_dbid   [   NUM_SUBS];
  rsp_flit_t    rsp_q       [   NUM_SUBS] [        $];
  dat_flit_t    dat_q       [   NUM_SUBS] [        $];

  typedef struct {
    longint    due;
    rsp_flit_t flit;
    int        dwt_requester;
  } timed_rsp_t;
  timed_rsp_t later_q     [NUM_SUBS] [$];

  // Cycles already given to a timed response of a node
  bit         slot_taken  [NUM_SUBS] [longint];

  // error injection: the next n responses of a node carry the given RespErr
  int         inject_count[NUM_SUBS];
  resp_err_e  inject_err  [NUM_SUBS];

  // extra latency: every response of a node, or the next operation of a line
  int         extra_delay [NUM_SUBS];
  int         line_hold   [line_addr_t];
  int         comp_hold   [line_addr_t];

  // every read waits until this cycle, -1 for none
  longint     reads_held_until = -1;

  // power failure
  longint     drop_cycle;
  longint     dropped_at = -1;
  int         lines_lost = 0;
  line_t      kept_image  [line_addr_t];

  initial if (!$value$plusargs("PMEM_DROP_AT=%d", drop_cycle)) drop_cycle = -1;

  // requests as they arrive, kept while a test asks for them
  typedef struct {
    longint      cycle;
    node_id_t    node;
    req_opcode_e opcode;
    line_addr_t  addr;
    txn_id_t     txn_id;
  } arrival_t;

  bit         log_arrivals = 1'b0;
  arrival_t   arrivals    [$];

  // SLC victim write-backs accepted and still waiting for their data, by
  // ReturnTxnID
  int         wb_waiting  [txn_id_t];

  // statistics
  longint     reads_done;
  longint     writes_done;
  longint     dmt_reads;
  longint     dwt_writes;
  longint     sep_reads;
  longint     cancels;

  function automatic node_id_t node_of(int sub);
    return node_id_t'(int'(NODE_DDR_BASE) + sub);
  endfunction

  // ---------------------------------------------------------------------------
  // Memory map
  // ---------------------------------------------------------------------------

  // Register reset values of the persistent windows, as line addresses
  localparam line_addr_t PMEM0_BASE_RESET  = 42'h003_C000_0000;
  localparam line_addr_t PMEM0_LIMIT_RESET = 42'h003_DFFF_FFFF;
  localparam line_addr_t PMEM1_BASE_RESET  = 42'h003_E000_0000;
  localparam line_addr_t PMEM1_LIMIT_RESET = 42'h3FF_FFFF_FFFF;

  int         map_shift;
  line_addr_t map_base [2];
  line_addr_t map_limit[2];

  function automatic void reset_memory_map();
    map_shift    = 0;
    map_base[0]  = PMEM0_BASE_RESET;
    map_limit[0] = PMEM0_LIMIT_RESET;
    map_base[1]  = PMEM1_BASE_RESET;
    map_limit[1] = PMEM1_LIMIT_RESET;
  endfunction

  // Follow new DDR_INTERLEAVE.SHIFT and PMEM window values. Limits are
  // inclusive. Lines already placed are forgotten, since their target may
  // have changed.
  function automatic void set_memory_map(int shift, line_addr_t base0, line_addr_t limit0,
                                         line_addr_t base1, line_addr_t limit1);
    map_shift    = shift;
    map_base[0]  = base0;
    map_limit[0] = limit0;
    map_base[1]  = base1;
    map_limit[1] = limit1;
    line_sub.delete();
  endfunction

  // Region 0 is checked first, and a region whose limit is below its base
  // is empty.
  function automatic node_id_t expected_node(line_addr_t addr);
    for (int r = 0; r < 2; r++)
    if (map_base[r] <= map_limit[r] && addr >= map_base[r] && addr <= map_limit[r])
      return NODE_PMEM_BASE + node_id_t'(r);
    return NODE_DDR_BASE + node_id_t'((addr >> (2 * map_shift)) & line_addr_t'(7));
  endfunction

  function automatic logic is_pmem(int sub);
    return sub >= int'(NUM_DDR);
  endfunction

  function automatic void fail(int sub, string msg);
    $fatal(1, "subordinate %0d at cycle %0d: %s", node_of(sub), i_cycle, msg);
  endfunction

  function automatic line_t read_image(line_addr_t addr);
    if (volatile_buf.exists(addr)) return volatile_buf[addr];
    if (memory.exists(addr)) return memory[addr];
    return initial_line(addr);
  endfunction

  function automatic resp_err_e pick_err(int sub);
    if (inject_count[sub] > 0) begin
      inject_count[sub]--;
      return inject_err[sub];
    end
    if (err_pct > 0 && $urandom_range(99, 0) < err_pct) return RESP_ERR_DERR;
    return RESP_ERR_OK;
  endfunction

  // Due cycle of a timed response drawn low to high cycles after now. With
  // +SUB_WRITE_LATENCY a window counted from a request or from write data is
  // drawn a cycle early (early set), because a response loaded at the edge of
  // cycle n is on the port in cycle n + 1. A ReadReceipt counts from the read
  // data, which is loaded the same way. A cycle already given to another
  // response of the node is moved to a free one of the same window, so that
  // no response waits past its window.
  function automatic longint timed_due(int sub, int low, int high, int extra, int early);
    longint drawn;
    longint first;
    longint last;
    longint due;
    drawn = i_cycle + $urandom_range(high, low) + extra;
    if (!write_latency) return drawn;
    first = i_cycle + low + extra - early;
    last  = i_cycle + high + extra - early;
    drawn = drawn - early;
    due   = drawn;
    while (slot_taken[sub].exists(due) && due < last) due++;
    if (slot_taken[sub].exists(due)) begin
      due = drawn;
      while (slot_taken[sub].exists(due) && due > first) due--;
    end
    if (slot_taken[sub].exists(due)) due = drawn;
    slot_taken[sub][due] = 1'b1;
    return due;
  endfunction

  function automatic rsp_flit_t make_rsp(int sub, node_id_t tgt, txn_id_t txn_id,
                                         rsp_opcode_e opcode, txn_id_t dbid, resp_err_e err,
                                         qos_t qos);
    /*verilator no_inline_task*/
    rsp_flit_t r;
    r          = '0;
    r.tgt_id   = tgt;
    r.src_id   = node_of(sub);
    r.txn_id   = txn_id;
    r.opcode   = opcode;
    r.resp_err = err;
    r.dbid     = dbid;
    r.qos      = qos;
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Request intake
  // ---------------------------------------------------------------------------

  function automatic logic write_back(req_flit_t req);
    return req.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL} && !req.do_dwt &&
        req.return_nid == HOME && req.return_txn_id >= WB_TXN_BASE;
  endfunction

  function automatic void accept(int sub, req_flit_t req);
    op_t        op;
    line_addr_t addr;
    int         id;
    int         extra;
    addr = req.addr[PA_W-1:LINE_OFFSET_W];
    if (req.src_id != HOME) fail(sub, $sformatf("request from node %0d", req.src_id));
    if (req.tgt_id != node_of(sub)) fail(sub, "request for another node");
    if (req.txn_id < MEM_TXN_BASE || req.txn_id > 8'hBF)
      fail(sub, $sformatf("downstream TxnID %0h outside 0x80 to 0xBF", req.txn_id));
    if (node_of(sub) != expected_node(addr))
      fail(sub, $sformatf("line %h belongs to node %0d", addr, expected_node(addr)));
    if (line_sub.exists(addr) && line_sub[addr] != sub)
      fail(sub, $sformatf("line %h was sent to node %0d before", addr, node_of(line_sub[addr])));
    line_sub[addr] = sub;
    if (log_arrivals) arrivals.push_back('{i_cycle, node_of(sub), req.opcode, addr, req.txn_id});

    op.dbid        = '0;
    op.data_in     = 1'b0;
    op.comp_sent   = 1'b0;
    op.cancelled   = 1'b0;
    op.data        = '0;
    op.be          = '0;
    op.poison      = '0;
    op.sub         = sub;
    op.req         = req;
    op.t_accept    = i_cycle;
    extra          = extra_delay[sub];
    if (line_hold.exists(addr)) begin
      extra += line_hold[addr];
      line_hold.delete(addr);
    end
    op.t_ready     = i_cycle + $urandom_range(read_max, read_min) + extra;
    op.err         = RESP_ERR_OK;
    case (req.opcode)
      REQ_READ_NO_SNP, REQ_READ_NO_SNP_SEP: op.kind = OP_READ;
      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL: op.kind = OP_WRITE;
      REQ_CLEAN_SHARED_PERSIST_SEP: op.kind = OP_PERSIST;
      default: fail(sub, $sformatf("request opcode %0h is never sent downstream", req.opcode));
    endcase
    if (op.kind == OP_WRITE && req.do_dwt && req.size != SIZE_64 &&
        req.opcode == REQ_WRITE_NO_SNP_FULL)
      fail(sub, "WriteNoSnpFull with a partial size");

    id      = next_op++;
    ops[id] = op;
    line_ops[addr].push_back(id);
    if (write_back(req)) begin
      if (wb_waiting.exists(req.return_txn_id)) wb_waiting[req.return_txn_id]++;
      else wb_waiting[req.return_txn_id] = 1;
    end

    // DBIDResp soon after the request, which is also the acceptance point
    if (op.kind == OP_WRITE) begin
      int         dbid;
      timed_rsp_t entry;
      dbid = next_dbid[sub];
      if (dbid_op[sub][dbid] >= 0) fail(sub, "write table full");
      next_dbid[sub]     = (dbid + 1) % NUM_DBIDS;
      dbid_op[sub][dbid] = id;
      ops[id].dbid       = txn_id_t'(dbid);
      entry.due          = timed_due(sub, 2, 6, extra, 1);
      entry.dwt_requester = -1;
      if (req.do_dwt) begin
        if (!is_cluster(req.return_nid)) fail(sub, "DWT write with ReturnNID not a cluster");
        entry.flit = make_rsp(
            sub,
            req.return_nid,
            req.return_txn_id,
            RSP_DBID_RESP,
            txn_id_t'(dbid),
            RESP_ERR_OK,
            req.qos
        );
        dwt_writes++;
      end else if (combined_write) begin
        entry.flit = make_rsp(sub, HOME, req.txn_id, RSP_COMP_DBID_RESP, txn_id_t'(dbid),
                              pick_err(sub), req.qos);
        ops[id].comp_sent = 1'b1;
      end else begin
        entry.flit =
            make_rsp(sub, HOME, req.txn_id, RSP_DBID_RESP, txn_id_t'(dbid), RESP_ERR_OK, req.qos);
      end
      later_q[sub].push_back(entry);
    end
  endfunction

  function automatic void take_data(int sub, dat_flit_t f);
    int id;
    if (f.tgt_id != node_of(sub)) fail(sub, "data for another node");
    id = dbid_op[sub][f.txn_id];
    if (id < 0 || !ops.exists(id)) fail(sub, $sformatf("data for unknown DBID %0d", f.txn_id));
    if (ops[id].data_in) fail(sub, "second data flit for one write");
    if (ops[id].req.do_dwt) begin
      if (f.src_id != ops[id].req.return_nid)
        fail(sub, "DWT data from a node other than ReturnNID");
    end else if (f.src_id != HOME) begin
      fail(sub, "write data not from the slice");
    end
    case (f.opcode)
      DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK: begin
        if (ops[id].req.opcode == REQ_WRITE_NO_SNP_FULL && f.be != '1)
          fail(sub, "WriteNoSnpFull data without every byte enabled");
      end
      DAT_WRITE_DATA_CANCEL: begin
        if (f.be != '0) fail(sub, "WriteDataCancel with bytes enabled");
        ops[id].cancelled = 1'b1;
        cancels++;
      end
      default: fail(sub, $sformatf("data opcode %0h on a write", f.opcode));
    endcase
    if (write_back(ops[id].req) && wb_waiting.exists(ops[id].req.return_txn_id)) begin
      wb_waiting[ops[id].req.return_txn_id]--;
      if (wb_waiting[ops[id].req.return_txn_id] == 0) wb_waiting.delete(ops[id].req.return_txn_id);
    end
    ops[id].data_in        = 1'b1;
    ops[id].data           = f.data;
    ops[id].be             = f.be;
    ops[id].poison         = f.poison;
    dbid_op[sub][f.txn_id] = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Execution in per-line order
  // ---------------------------------------------------------------------------

  // Returns 1 when the operation at the head of its line has finished.
  function automatic logic execute(int id);
    op_t        op;
    line_addr_t addr;
    int         sub;
    op   = ops[id];
    sub  = op.sub;
    addr = op.req.addr[PA_W-1:LINE_OFFSET_W];
    case (op.kind)
      OP_READ: begin
        dat_flit_t  d;
        timed_rsp_t entry;
        resp_err_e  err;
        if (i_cycle < op.t_ready || i_cycle < reads_held_until) return 1'b0;
        err        = pick_err(sub);
        d          = '0;
        d.src_id   = node_of(sub);
        d.home_nid = HOME;
        d.resp_err = err;
        d.qos      = op.req.qos;
        d.be       = '1;
        d.data     = read_image(addr);
        d.poison   = poison_mem.exists(addr) ? poison_mem[addr] : '0;
        if (op.req.opcode == REQ_READ_NO_SNP_SEP) begin
          d.tgt_id = op.req.return_nid;
          d.txn_id = op.req.return_txn_id;
          d.opcode = DAT_DATA_SEP_RESP;
          d.dbid   = op.req.txn_id;
          d.resp   = RESP_I;
          sep_reads++;
        end else if (op.req.return_nid != HOME) begin
          d.tgt_id = op.req.return_nid;
          d.txn_id = op.req.return_txn_id;
          d.opcode = DAT_COMP_DATA;
          d.dbid   = op.req.txn_id;
          d.resp   = RESP_UC;
          dmt_reads++;
        end else begin
          d.tgt_id = HOME;
          d.txn_id = op.req.txn_id;
          d.opcode = DAT_COMP_DATA;
          d.resp   = RESP_UC;
        end
        if ((op.req.return_nid != HOME || op.req.opcode == REQ_READ_NO_SNP_SEP) && !is_cluster(
                op.req.return_nid
            ))
          fail(sub, $sformatf("read returns data to node %0d", op.req.return_nid));
        dat_q[sub].push_back(d);

        // ReadReceipt follows the data by a few cycles
        entry.due  = timed_due(sub, 1, 4, 0, 0);
        entry.dwt_requester = -1;
        entry.flit = make_rsp(sub, HOME, op.req.txn_id, RSP_READ_RECEIPT, '0, err, op.req.qos);
        later_q[sub].push_back(entry);
        reads_done++;
        return 1'b1;
      end
      OP_WRITE: begin
        timed_rsp_t entry;
        line_t      image;
        if (!op.data_in) return 1'b0;
        if (!op.cancelled) begin
          image = read_image(addr);
          for (int b = 0; b < line_bytes; b++) if (op.be[b]) image[8*b+:8] = op.data[8*b+:8];
          // A line moved out of a persistent window can still hold an
          // unpersisted write there, which must not hide the new data.
          if (is_pmem(sub)) begin
            volatile_buf[addr] = image;
          end else begin
            memory[addr] = image;
            volatile_buf.delete(addr);
          end
          poison_mem[addr] = op.poison;
        end
        if (op.comp_sent) begin
          writes_done++;
          return 1'b1;
        end
        // with +SUB_WRITE_LATENCY a write's Comp follows its data by the
        // read latency, as in the measurement conditions
        if (write_latency) begin
          int hold;
          hold = 0;
          if (comp_hold.exists(addr)) begin
            hold = comp_hold[addr];
            comp_hold.delete(addr);
          end
          entry.due = timed_due(sub, read_min, read_max, extra_delay[sub] + hold, 1);
        end else begin
          entry.due = i_cycle + $urandom_range(8, 2) + extra_delay[sub];
          if (comp_hold.exists(addr)) begin
            entry.due += comp_hold[addr];
            comp_hold.delete(addr);
          end
        end
        entry.flit = make_rsp(sub, HOME, op.req.txn_id, RSP_COMP, '0, pick_err(sub), op.req.qos);
        entry.dwt_requester = op.req.do_dwt ?
            dwt_key(int'(op.req.return_nid), int'(op.req.return_txn_id)) : -1;
        entry.flit.resp = (op.req.do_dwt && op.cancelled) ? resp_state_e'(3'd1) : RESP_I;
        later_q[sub].push_back(entry);
        writes_done++;
        return 1'b1;
      end
      OP_PERSIST: begin
        timed_rsp_t entry;
        if (volatile_buf.exists(addr)) begin
          memory[addr] = volatile_buf[addr];
          volatile_buf.delete(addr);
        end
        entry.due = i_cycle + $urandom_range(8, 2);
        entry.dwt_requester = -1;
        if ($urandom_range(1, 0) == 1) begin
          entry.flit =
              make_rsp(sub, HOME, op.req.txn_id, RSP_COMP_PERSIST, '0, pick_err(sub), op.req.qos);
          later_q[sub].push_back(entry);
        end else begin
          entry.flit =
              make_rsp(sub, HOME, op.req.txn_id, RSP_COMP_CMO, '0, pick_err(sub), op.req.qos);
          later_q[sub].push_back(entry);
          entry.due = entry.due + $urandom_range(6, 0);
          entry.flit = make_rsp(sub, HOME, op.req.txn_id, RSP_PERSIST, '0, RESP_ERR_OK, op.req.qos);
          later_q[sub].push_back(entry);
        end
        return 1'b1;
      end
      default: return 1'b1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle behaviour
  // ---------------------------------------------------------------------------

  function automatic void clear_transactions();
    reset_memory_map();
    ops.delete();
    line_ops.delete();
    line_hold.delete();
    comp_hold.delete();
    wb_waiting.delete();
    reads_held_until = -1;
    next_op = 0;
    for (int s = 0; s < num_subs; s++) begin
      for (int d = 0; d < int'(NUM_DBIDS); d++) dbid_op[s][d] = -1;
      next_dbid[s]    = 0;
      inject_count[s] = 0;
      inject_err[s]   = RESP_ERR_OK;
      extra_delay[s]  = 0;
      rsp_q[s].delete();
      dat_q[s].delete();
      later_q[s].delete();
      slot_taken[s].delete();
    end
  endfunction

  initial begin
    reads_done  = 0;
    writes_done = 0;
    dmt_reads   = 0;
    dwt_writes  = 0;
    sep_reads   = 0;
    cancels     = 0;
    clear_transactions();
  end


  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_transactions();
      for (int s = 0; s < num_subs; s++) begin
        o_rsp_valid[s] <= 1'b0;
        o_dat_valid[s] <= 1'b0;
        o_rsp_flit[s]  <= '0;
        o_dat_flit[s]  <= '0;
      end
    end else begin
      line_addr_t done_lines[$];
      done_lines.delete();

      for (int s = 0; s < num_subs; s++) begin
        if (i_req_valid[s]) accept(s, req_flit_t'(i_req_flit[s]));
        if (i_dat_valid[s]) take_data(s, dat_flit_t'(i_dat_flit[s]));
      end

      // the head of every line queue
      foreach (line_ops[addr]) begin
        while (line_ops[addr].size() > 0 && execute(
            line_ops[addr][0]
        )) begin
          ops.delete(line_ops[addr][0]);
          void'(line_ops[addr].pop_front());
        end
        if (line_ops[addr].size() == 0) done_lines.push_back(addr);
      end
      foreach (done_lines[i]) line_ops.delete(done_lines[i]);

      // power failure
      if (drop_cycle >= 0 && i_cycle >= drop_cycle && dropped_at < 0) begin
        foreach (memory[addr]) if (is_pmem(sub_of(addr))) kept_image[addr] = memory[addr];
        lines_lost = volatile_buf.num();
        volatile_buf.delete();
        dropped_at = i_cycle;
      end

      for (int s = 0; s < num_subs; s++) begin
        // timed responses leave in due order, one per cycle
        for (int i = 0; i < later_q[s].size(); i++) begin
          if (later_q[s][i].due <= i_cycle) begin
            if (later_q[s][i].dwt_requester >= 0)
              dwt_comp_cycle[later_q[s][i].dwt_requester] = i_cycle + 1;
            rsp_q[s].push_back(later_q[s][i].flit);
            if (write_latency) slot_taken[s].delete(later_q[s][i].due);
            later_q[s].delete(i);
            break;
          end
        end
        o_rsp_valid[s] <= rsp_q[s].size() > 0;
        if (rsp_q[s].size() > 0) o_rsp_flit[s] <= rsp_q[s].pop_front();
        o_dat_valid[s] <= dat_q[s].size() > 0;
        if (dat_q[s].size() > 0) o_dat_flit[s] <= dat_q[s].pop_front();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test interface
  // ---------------------------------------------------------------------------

  // Unpersisted persistent-memory data is lost.
  function automatic void drop_volatile();
    volatile_buf.delete();
  endfunction

  // Lose every unpersisted line at the end of a given cycle, as a power
  // failure would, and keep the persistent image of that moment. Later
  // persists still update the array but not the kept image.
  function automatic void schedule_drop(longint at);
    drop_cycle = at;
  endfunction

  function automatic logic dropped();
    return dropped_at >= 0;
  endfunction

  // Persistent image of a line when the drop took place
  function automatic line_t image_at_drop(line_addr_t addr);
    if (kept_image.exists(addr)) return kept_image[addr];
    return initial_line(addr);
  endfunction

  // Persistent array only, without the volatile buffer
  function automatic line_t persisted(line_addr_t addr);
    if (memory.exists(addr)) return memory[addr];
    return initial_line(addr);
  endfunction

  function automatic logic persist_pending(line_addr_t addr);
    return volatile_buf.exists(addr);
  endfunction

  function automatic void inject(int sub, int count, resp_err_e err);
    inject_count[sub] = count;
    inject_err[sub]   = err;
  endfunction

  // Answer every write without DWT with one CompDBIDResp in place of
  // DBIDResp and a later Comp
  function automatic void combine_write_responses(bit on);
    combined_write = on;
  endfunction

  // Add cycles to every response of one subordinate (index 0 to NUM_SUBS-1)
  function automatic void set_delay(int sub, int cycles);
    extra_delay[sub] = cycles;
  endfunction

  // Add cycles to the next read or write of one line; 0 clears it
  function automatic void hold_line(line_addr_t addr, int cycles);
    if (cycles == 0) line_hold.delete(addr);
    else line_hold[addr] = cycles;
  endfunction

  // Answer no read, of any line, before the given cycle
  function automatic void hold_reads_until(longint at);
    reads_held_until = at;
  endfunction

  // Add cycles between the data and the Comp of the next write of one line
  function automatic void hold_write_comp(line_addr_t addr, int cycles);
    comp_hold[addr] = cycles;
  endfunction

  // Subordinate index of a line under the memory map in force
  function automatic int sub_of(line_addr_t addr);
    return int'(expected_node(addr)) - int'(NODE_DDR_BASE);
  endfunction

  function automatic void record_arrivals(bit on);
    log_arrivals = on;
    arrivals.delete();
  endfunction

  // Requests of one opcode for a line that arrived since a cycle, at one
  // node or, with node -1, at any
  function automatic int arrivals_of(line_addr_t addr, req_opcode_e opcode, longint since,
                                     int node);
    int count;
    count = 0;
    foreach (arrivals[i])
    if (arrivals[i].cycle >= since && arrivals[i].addr == addr && arrivals[i].opcode == opcode &&
        (node < 0 || int'(arrivals[i].node) == node))
      count++;
    return count;
  endfunction

  // TxnID and cycle of the latest request of one opcode for a line
  function automatic logic last_arrival(line_addr_t addr, req_opcode_e opcode, output txn_id_t txn_id,
                                        output longint at, output node_id_t node);
    txn_id = '0;
    at     = -1;
    node   = '0;
    foreach (arrivals[i])
    if (arrivals[i].addr == addr && arrivals[i].opcode == opcode) begin
      txn_id = arrivals[i].txn_id;
      at     = arrivals[i].cycle;
      node   = arrivals[i].node;
    end
    return at >= 0;
  endfunction

  // Write-back entries whose write has arrived and whose data has not
  function automatic int wb_entries_waiting();
    return wb_waiting.num();
  endfunction

  // ReturnTxnID of the write waiting for data under a DBID of a node, or -1
  // when none waits there
  function automatic int write_owner(int sub, txn_id_t dbid);
    int id;
    id = dbid_op[sub][dbid];
    if (id < 0 || !ops.exists(id)) return -1;
    return int'(ops[id].req.return_txn_id);
  endfunction

  // Checker self-test fault: what the checkers see of one line has one bit
  // flipped, while the slice is still served the true line. A negative
  // position clears it.
  line_addr_t peek_fault_line;
  int         peek_fault_bit = -1;

  function automatic void flip_peek(line_addr_t addr, int position);
    peek_fault_line = addr;
    peek_fault_bit  = position;
  endfunction

  function automatic line_t peek(line_addr_t addr);
    line_t value;
    value = read_image(addr);
    if (peek_fault_bit >= 0 && addr == peek_fault_line)
      value[peek_fault_bit] = !value[peek_fault_bit];
    return value;
  endfunction

  function automatic logic was_written(line_addr_t addr);
    return memory.exists(addr) || volatile_buf.exists(addr);
  endfunction

  function automatic int busy_ops();
    int count = ops.num();
    for (int s = 0; s < num_subs; s++)
    count += rsp_q[s].size() + dat_q[s].size() + later_q[s].size();
    return count;
  endfunction

endmodule
