// =============================================================================
// th_mem.sv : downstream request table and tx_req
// =============================================================================

module th_mem
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS,
    parameter int unsigned WB_ENTRIES   = FULL_WB_ENTRIES
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input node_id_t i_home_nid,
    // Only the memory map fields of the configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // downstream commands from the tracker's schedulers
    input  logic     i_cmd_valid,
    input  mem_cmd_t i_cmd,
    output logic     o_cmd_ready,

    // write-back pool: free entry offered at P2, taken at P3 with the victim address
    output logic       o_wb_avail,
    output wb_idx_t    o_wb_idx,
    input  logic       i_wb_take,
    input  line_addr_t i_wb_addr,
    input  logic       i_wb_maint,

    // the set/way command's write-back has had its subordinate's Comp
    output logic o_wb_maint_done,

    // victim data from the SLC data banks
    input logic         i_wb_fill_valid,
    input wb_idx_t      i_wb_fill,
    input line_data_t   i_wb_fill_data,
    input line_poison_t i_wb_fill_poison,

    // write-back entry leaves the hazard table (write accepted and data sent)
    output logic    o_wb_release_valid,
    output wb_idx_t o_wb_release,

    // tx_req link
    output logic      o_tx_req_flitv,
    output req_flit_t o_tx_req_flit,
    input  logic      i_tx_req_lcrdv,

    // subordinate responses and DMT CompAck from rx_rsp, always accepted
    input logic      i_rsp_valid,
    input rsp_flit_t i_rsp,

    // subordinate read data from rx_dat, turned into a line buffer write
    input  logic      i_dat_valid,
    input  dat_flit_t i_dat,
    output logic      o_dbuf_wr_valid,
    output dbuf_wr_t  o_dbuf_wr,

    // write data to send on tx_dat
    output logic     o_dat_valid,
    output dat_hdr_t o_dat_hdr,
    input  logic     i_dat_ready,
    input  logic     i_dat_sent_valid,
    input  dat_hdr_t i_dat_sent_hdr,

    // write-back pool read port for th_dat_tx, data one cycle after the request
    input  logic         i_wb_rd_valid,
    input  wb_idx_t      i_wb_rd,
    output line_data_t   o_wb_rd_data,
    output line_poison_t o_wb_rd_poison,

    // progress of tracker-owned downstream transactions: responses, read data, sent data
    output logic     [MEM_EVT_PORTS-1:0] o_evt_valid,
    output mem_evt_t [MEM_EVT_PORTS-1:0] o_evt,

    // a tracker's downstream request is on tx_req
    output logic     o_req_left_valid,
    output trk_idx_t o_req_left_trk,

    // errors: pool reads, subordinate responses and subordinate data, each
    // on its own lane so that none waits or is lost
    output err_evt_t o_err,
    output err_evt_t o_err_rsp,
    output err_evt_t o_err_dat,
    output logic     o_cnt_read,
    output logic     o_cnt_write
);

  // ---------------------------------------------------------------------------
  // Parameters and types
  // ---------------------------------------------------------------------------

  localparam int unsigned ENTRIES = MEM_OUTSTANDING;

  // Responses and steps an entry waits for
  localparam int unsigned B_DBID = 0;
  localparam int unsigned B_SENT = 1;
  localparam int unsigned B_COMP = 2;
  localparam int unsigned B_COMP_CMO = 3;
  localparam int unsigned B_PERSIST = 4;
  localparam int unsigned B_DATA = 5;
  localparam int unsigned B_RECEIPT = 6;
  localparam int unsigned B_COMP_ACK = 7;
  localparam int unsigned WAIT_BITS = 8;
  typedef logic [WAIT_BITS-1:0] rsp_mask_t;

  // Entry fields written once at issue and read only by the write data offer
  // and the error lanes. The row is kept in two RAM copies so that a response
  // error and a data error can look up their addresses in one cycle.
  typedef struct packed {
    line_addr_t addr;
    node_id_t   tgt;
    qos_t       qos;
    trk_idx_t   trk;
    wb_idx_t    wb;
    logic       is_wb;
    logic       partial;
  } entry_row_t;

  localparam int unsigned ENTRY_ROW_W = $bits(entry_row_t);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic      [ENTRIES-1:0] valid_r;
  rsp_mask_t [ENTRIES-1:0] wanted_r;
  rsp_mask_t [ENTRIES-1:0] got_r;
  trk_idx_t  [ENTRIES-1:0] trk_r;
  logic      [ENTRIES-1:0] is_wb_r;
  logic      [ENTRIES-1:0] dwt_r;
  logic      [ENTRIES-1:0] offered_r;
  logic      [ENTRIES-1:0] err_seen_r;
  txn_id_t   [ENTRIES-1:0] sub_dbid_r;

  // ---------------------------------------------------------------------------
  // Target decode
  // ---------------------------------------------------------------------------

  function automatic node_id_t target_of(line_addr_t addr);
    /* verilator lint_off UNUSEDSIGNAL */
    line_addr_t shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    node_id_t   target;
    shifted = addr >> (2 * i_cfg.ddr_interleave);
    target  = NODE_DDR_BASE + node_id_t'(shifted[2:0]);
    for (int region = NUM_PMEM - 1; region >= 0; region--) begin
      if (addr >= i_cfg.pmem_base[region] && addr <= i_cfg.pmem_limit[region]) begin
        target = NODE_PMEM_BASE + node_id_t'(region);
      end
    end
    return target;
  endfunction

  // Command opcodes map onto the five downstream opcodes. Both persist CMOs
  // go down as CleanSharedPersistSep.
  function automatic req_opcode_e down_opcode(req_opcode_e opcode);
    case (opcode)
      REQ_READ_NO_SNP:                                        return REQ_READ_NO_SNP;
      REQ_READ_NO_SNP_SEP:                                    return REQ_READ_NO_SNP_SEP;
      REQ_CLEAN_SHARED_PERSIST, REQ_CLEAN_SHARED_PERSIST_SEP: return REQ_CLEAN_SHARED_PERSIST_SEP;
      REQ_WRITE_NO_SNP_PTL:                                   return REQ_WRITE_NO_SNP_PTL;
      default:                                                return REQ_WRITE_NO_SNP_FULL;
    endcase
  endfunction

  function automatic logic known_command(req_opcode_e opcode);
    return opcode inside {REQ_READ_NO_SNP, REQ_READ_NO_SNP_SEP, REQ_CLEAN_SHARED_PERSIST,
                          REQ_CLEAN_SHARED_PERSIST_SEP, REQ_WRITE_NO_SNP_FULL,
                          REQ_WRITE_NO_SNP_PTL};
  endfunction

  // What an entry waits for before it frees
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rsp_mask_t wanted_of(mem_cmd_t cmd);
    rsp_mask_t mask;
    mask = '0;
    case (down_opcode(
        cmd.opcode
    ))
      REQ_READ_NO_SNP: begin
        mask[B_RECEIPT] = 1'b1;
        if (cmd.dmt) mask[B_COMP_ACK] = cmd.exp_comp_ack;
        else mask[B_DATA] = 1'b1;
      end
      REQ_READ_NO_SNP_SEP: mask[B_RECEIPT] = 1'b1;
      REQ_CLEAN_SHARED_PERSIST_SEP: begin
        mask[B_COMP_CMO] = 1'b1;
        mask[B_PERSIST]  = 1'b1;
      end
      default: begin
        mask[B_COMP] = 1'b1;
        mask[B_DBID] = !cmd.dwt;
        mask[B_SENT] = !cmd.dwt;
      end
    endcase
    return mask;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Responses reported to the tracker. A slice write's Comp and the receipt
  // of a read whose data came to the slice can arrive after the tracker has
  // freed, so they are never reported: a reused tracker would take them as
  // its own.
  function automatic rsp_mask_t notify_of(rsp_mask_t wanted);
    rsp_mask_t mask;
    mask = wanted;
    mask[B_DBID] = 1'b0;
    mask[B_SENT] = 1'b0;
    mask[B_DATA] = 1'b0;
    if (wanted[B_DBID]) mask[B_COMP] = 1'b0;
    if (wanted[B_DATA]) mask[B_RECEIPT] = 1'b0;
    return mask;
  endfunction

  function automatic logic is_write(req_opcode_e opcode);
    return opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL};
  endfunction

  // ---------------------------------------------------------------------------
  // Free entry pick
  // ---------------------------------------------------------------------------

  // A registered pick is held until it is used, and the next pick passes
  // over it. An entry freed in this cycle joins the pick one cycle later.
  logic                 issue_fire;
  logic                 free_load;
  logic [  ENTRIES-1:0] free_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  ENTRIES-1:0] free_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MEM_IDX_W-1:0] free_pick_idx;
  logic                 free_pick_valid;
  logic                 free_valid_r;
  logic [MEM_IDX_W-1:0] free_idx_r;

  always_comb begin
    free_req = ~valid_r;
    if (free_valid_r) free_req[free_idx_r] = 1'b0;
  end

  assign free_load = !free_valid_r || issue_fire;

  th_rr_arb #(
      .N(ENTRIES)
  ) u_free_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (free_req),
      .i_advance(free_load && free_pick_valid),
      .o_gnt    (free_gnt),
      .o_gnt_idx(free_pick_idx),
      .o_valid  (free_pick_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) free_valid_r <= 1'b0;
    else if (free_load) free_valid_r <= free_pick_valid;
  end

  always_ff @(posedge i_clk) begin
    if (free_load) free_idx_r <= free_pick_idx;
  end

  // ---------------------------------------------------------------------------
  // Write-back pool
  // ---------------------------------------------------------------------------

  logic       issue_wb;
  logic       pool_pick_valid;
  wb_idx_t    pool_pick_idx;
  line_addr_t pool_pick_addr;
  logic       wb_release;
  wb_idx_t    wb_release_idx;

  th_mem_pool #(
      .WB_ENTRIES(WB_ENTRIES)
  ) u_pool (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_home_nid     (i_home_nid),
      .o_avail        (o_wb_avail),
      .o_idx          (o_wb_idx),
      .i_take         (i_wb_take),
      .i_addr         (i_wb_addr),
      .i_fill_valid   (i_wb_fill_valid),
      .i_fill         (i_wb_fill),
      .i_fill_data    (i_wb_fill_data),
      .i_fill_poison  (i_wb_fill_poison),
      .o_pick_valid   (pool_pick_valid),
      .o_pick_idx     (pool_pick_idx),
      .o_pick_addr    (pool_pick_addr),
      .i_issue        (issue_wb),
      .i_release_valid(wb_release),
      .i_release      (wb_release_idx),
      .i_rd_valid     (i_wb_rd_valid),
      .i_rd           (i_wb_rd),
      .o_rd_data      (o_wb_rd_data),
      .o_rd_poison    (o_wb_rd_poison),
      .o_err          (o_err)
  );

  // ---------------------------------------------------------------------------
  // Request issue: tracker commands and write-back writes
  // ---------------------------------------------------------------------------

  logic                                        issue_cmd;
  logic                                        can_issue;
  logic                                        prefer_wb_r;
  logic                                        stage_open;
  logic                                        link_ready;
  req_flit_t                                   issue_flit;
  mem_cmd_t                                    wb_cmd;
  mem_cmd_t                                    new_cmd;
  req_opcode_e                                 new_opcode;
  entry_row_t                                  new_row;
  logic                                        req_valid_r;
  req_flit_t                                   req_flit_r;
  logic                                        req_tracker_r;
  trk_idx_t                                    req_trk_r;
  logic                                        req_leaves;
  logic                                        left_valid_r;
  trk_idx_t                                    left_trk_r;
  logic                                        cnt_read_r;
  logic                                        cnt_write_r;
  logic        [$clog2(LINK_TX_CREDITS+1)-1:0] link_credits;

  // The request register feeds the link transmitter, and a new request
  // enters it only as the last one leaves.
  assign stage_open = !req_valid_r || link_ready;
  assign can_issue  = free_valid_r && stage_open;

  // Commands and write-back writes take turns when both wait. The ready is
  // built from flip-flops only, so it does not wait on the command valid.
  assign o_cmd_ready = can_issue && !(pool_pick_valid && prefer_wb_r);
  assign issue_cmd   = i_cmd_valid && o_cmd_ready;
  assign issue_wb    = can_issue && pool_pick_valid && !issue_cmd;
  assign issue_fire  = issue_cmd || issue_wb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) prefer_wb_r <= 1'b0;
    else if (issue_fire) prefer_wb_r <= issue_cmd;
  end

  always_comb begin
    wb_cmd               = '0;
    wb_cmd.opcode        = REQ_WRITE_NO_SNP_FULL;
    wb_cmd.addr          = pool_pick_addr;
    wb_cmd.qos           = '1;
    wb_cmd.return_txn_id = WB_TXN_BASE | TXN_W'(pool_pick_idx);

    new_cmd              = issue_wb ? wb_cmd : i_cmd;
    new_opcode           = down_opcode(new_cmd.opcode);
  end

  // DMT, DWT and ReadNoSnpSep answer the requester directly. A request that
  // answers the slice names its issuer in ReturnTxnID instead: the tracker, or
  // the write-back entry, whose value is already in the write-back command.
  logic to_requester;
  logic keep_return;

  assign to_requester = new_cmd.dmt || new_cmd.dwt || (new_opcode == REQ_READ_NO_SNP_SEP);
  assign keep_return  = to_requester || issue_wb;

  always_comb begin
    issue_flit = '0;
    issue_flit.tgt_id = target_of(new_cmd.addr);
    issue_flit.src_id = i_home_nid;
    issue_flit.txn_id = MEM_TXN_BASE | TXN_W'(free_idx_r);
    issue_flit.return_nid = to_requester ? new_cmd.return_nid : i_home_nid;
    issue_flit.return_txn_id = keep_return ? new_cmd.return_txn_id : TXN_W'(new_cmd.trk);
    issue_flit.opcode = new_opcode;
    issue_flit.size = SIZE_64;
    issue_flit.addr = {new_cmd.addr, LINE_OFFSET_W'(0)};
    issue_flit.do_dwt = new_cmd.dwt;
    issue_flit.exp_comp_ack = new_cmd.dmt && new_cmd.exp_comp_ack
        && (new_opcode == REQ_READ_NO_SNP);
    issue_flit.mem_cacheable = 1'b1;
    issue_flit.mem_ewa = 1'b1;
    issue_flit.qos = new_cmd.qos;
  end

  always_comb begin
    new_row         = '0;
    new_row.addr    = new_cmd.addr;
    new_row.tgt     = issue_flit.tgt_id;
    new_row.qos     = new_cmd.qos;
    new_row.trk     = new_cmd.trk;
    new_row.wb      = pool_pick_idx;
    new_row.is_wb   = issue_wb;
    new_row.partial = new_opcode == REQ_WRITE_NO_SNP_PTL;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      cnt_read_r  <= 1'b0;
      cnt_write_r <= 1'b0;
    end else begin
      req_valid_r <= issue_fire || (req_valid_r && !link_ready);
      cnt_read_r  <= issue_fire && (new_opcode inside {REQ_READ_NO_SNP, REQ_READ_NO_SNP_SEP});
      cnt_write_r <= issue_fire && is_write(new_opcode);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_fire) begin
      req_flit_r    <= issue_flit;
      req_tracker_r <= issue_cmd;
      req_trk_r     <= new_cmd.trk;
    end
  end

  // The report is registered like the link's flit valid, so it is raised in
  // the cycle the flit is on tx_req.
  assign req_leaves = req_valid_r && link_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) left_valid_r <= 1'b0;
    else left_valid_r <= req_leaves && req_tracker_r;
  end

  always_ff @(posedge i_clk) begin
    if (req_leaves) left_trk_r <= req_trk_r;
  end

  assign o_req_left_valid = left_valid_r;
  assign o_req_left_trk   = left_trk_r;

  th_link_tx #(
      .WIDTH      (REQ_FLIT_W),
      .MAX_CREDITS(LINK_TX_CREDITS)
  ) u_link (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (req_valid_r),
      .i_flit   (req_flit_r),
      .o_ready  (link_ready),
      .o_flitv  (o_tx_req_flitv),
      .o_flit   (o_tx_req_flit),
      .i_lcrdv  (i_tx_req_lcrdv),
      .o_credits(link_credits)
  );

  assign o_cnt_read  = cnt_read_r;
  assign o_cnt_write = cnt_write_r;

  // ---------------------------------------------------------------------------
  // Inbound registers
  // ---------------------------------------------------------------------------

  // Responses and read data are registered before their entry lookup, so no
  // path runs through th_mem from an input port to an output port. The
  // response opcode is decoded into the bits it reports on the way in.
  logic      rsp_valid_r;
  logic      dat_valid_r;
  rsp_mask_t rsp_bits;
  rsp_mask_t rsp_bits_r;
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_flit_t rsp_r;
  dat_flit_t dat_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rsp_bits = '0;
    case (i_rsp.opcode)
      RSP_DBID_RESP:    rsp_bits[B_DBID] = 1'b1;
      RSP_COMP_DBID_RESP: begin
        rsp_bits[B_DBID] = 1'b1;
        rsp_bits[B_COMP] = 1'b1;
      end
      RSP_COMP:         rsp_bits[B_COMP] = 1'b1;
      RSP_COMP_CMO:     rsp_bits[B_COMP_CMO] = 1'b1;
      RSP_PERSIST:      rsp_bits[B_PERSIST] = 1'b1;
      RSP_COMP_PERSIST: begin
        rsp_bits[B_COMP_CMO] = 1'b1;
        rsp_bits[B_PERSIST]  = 1'b1;
      end
      RSP_READ_RECEIPT: rsp_bits[B_RECEIPT] = 1'b1;
      RSP_COMP_ACK:     rsp_bits[B_COMP_ACK] = 1'b1;
      default:          rsp_bits = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= 1'b0;
      dat_valid_r <= 1'b0;
    end else begin
      rsp_valid_r <= i_rsp_valid;
      dat_valid_r <= i_dat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rsp_valid) begin
      rsp_r      <= i_rsp;
      rsp_bits_r <= rsp_bits;
    end
    if (i_dat_valid) dat_r <= i_dat;
  end

  // ---------------------------------------------------------------------------
  // Inbound response and data decode
  // ---------------------------------------------------------------------------

  logic                 rsp_hit;
  logic [MEM_IDX_W-1:0] rsp_idx;
  logic                 dat_hit;
  logic [MEM_IDX_W-1:0] dat_idx;

  assign rsp_idx = MEM_IDX_W'(rsp_r.txn_id - MEM_TXN_BASE);
  assign rsp_hit = rsp_valid_r && (rsp_r.txn_id >= MEM_TXN_BASE)
                   && (rsp_r.txn_id < MEM_TXN_BASE + TXN_W'(ENTRIES)) && valid_r[rsp_idx];
  assign dat_idx = MEM_IDX_W'(dat_r.txn_id - MEM_TXN_BASE);
  assign dat_hit = dat_valid_r && (dat_r.opcode == DAT_COMP_DATA)
                   && (dat_r.txn_id >= MEM_TXN_BASE)
                   && (dat_r.txn_id < MEM_TXN_BASE + TXN_W'(ENTRIES)) && valid_r[dat_idx];

  // Subordinate data with an error response is written poisoned, so an
  // allocating fill never leaves good check bits over bad bytes.
  always_comb begin
    o_dbuf_wr_valid  = dat_hit && !is_wb_r[dat_idx];
    o_dbuf_wr        = '0;
    o_dbuf_wr.trk    = trk_r[dat_idx];
    o_dbuf_wr.rank   = RANK_MEM;
    o_dbuf_wr.be     = dat_r.be;
    o_dbuf_wr.poison = (dat_r.resp_err != RESP_ERR_OK) ? '1 : dat_r.poison;
    o_dbuf_wr.data   = dat_r.data;
  end

  // ---------------------------------------------------------------------------
  // Error detection
  // ---------------------------------------------------------------------------

  // A read whose data comes to the slice is logged once, at the data. A
  // ReadReceipt error that arrives before the data, or with it, is held in
  // rcpt_err_r and logged with the data, so that the read is never logged
  // twice. A receipt error after good data is logged at the receipt. An
  // error response wins over a cancel reported in the same Comp.
  logic               rsp_bad;
  logic               rcpt_early;
  logic               rcpt_held;
  logic               rsp_error;
  logic               dwt_cancel;
  logic               dat_error;
  logic               rsp_lookup;
  logic               dat_lookup;
  logic [ENTRIES-1:0] rcpt_err_r;

  assign rsp_bad = rsp_hit && (rsp_r.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR});
  assign rcpt_early = rsp_bits_r[B_RECEIPT] && wanted_r[rsp_idx][B_DATA] && !got_r[rsp_idx][B_DATA];
  assign rcpt_held = rsp_bad && rcpt_early;
  assign rsp_error = rsp_bad && !rcpt_early && !(rsp_bits_r[B_RECEIPT] && err_seen_r[rsp_idx]);
  assign dat_error  = dat_hit && ((dat_r.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR})
                                  || rcpt_err_r[dat_idx] || (rcpt_held && (rsp_idx == dat_idx)));

  // A subordinate reports a cancelled DWT write with Resp 1 in its Comp.
  assign dwt_cancel = rsp_hit && dwt_r[rsp_idx] && rsp_bits_r[B_COMP] && (rsp_r.resp == RESP_SC);

  assign rsp_lookup = rsp_error || dwt_cancel;
  assign dat_lookup = dat_error;

  // ---------------------------------------------------------------------------
  // Write data offer
  // ---------------------------------------------------------------------------

  // The offer pick reads its row from whichever RAM copy no error lookup
  // uses in this cycle, and the row is presented from the RAM output in the
  // next. An offer that waits keeps its row in slot_row_r, because an error
  // lookup can change the RAM output under it.
  logic       [  ENTRIES-1:0] data_due;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  ENTRIES-1:0] offer_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [MEM_IDX_W-1:0] offer_pick_idx;
  logic                       offer_pick_valid;
  logic                       offer_load;
  logic                       offer_fire;
  logic                       load_from_b;
  logic                       slot_valid_r;
  logic       [MEM_IDX_W-1:0] slot_idx_r;
  txn_id_t                    slot_dbid_r;
  logic                       slot_fresh_r;
  logic                       slot_from_b_r;
  entry_row_t                 slot_row_r;
  entry_row_t                 slot_row;
  entry_row_t                 row_a;
  entry_row_t                 row_b;

  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      data_due[index] = valid_r[index] && got_r[index][B_DBID] && wanted_r[index][B_SENT]
                        && !offered_r[index];
    end
  end

  th_rr_arb #(
      .N(ENTRIES)
  ) u_offer_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (data_due),
      .i_advance(offer_load),
      .o_gnt    (offer_gnt),
      .o_gnt_idx(offer_pick_idx),
      .o_valid  (offer_pick_valid)
  );

  assign load_from_b = rsp_lookup;
  assign offer_load  = offer_pick_valid && (!slot_valid_r || offer_fire)
                       && !(rsp_lookup && dat_lookup);
  assign slot_row = slot_fresh_r ? (slot_from_b_r ? row_b : row_a) : slot_row_r;

  // th_dat_tx grants only with a link credit in hand, so a granted flit
  // always leaves and the grant counts as sent.
  assign offer_fire = slot_valid_r && i_dat_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
      slot_fresh_r <= 1'b0;
    end else begin
      slot_valid_r <= offer_load || (slot_valid_r && !offer_fire);
      slot_fresh_r <= offer_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer_load) begin
      slot_idx_r    <= offer_pick_idx;
      slot_dbid_r   <= sub_dbid_r[offer_pick_idx];
      slot_from_b_r <= load_from_b;
    end
    if (slot_fresh_r) slot_row_r <= slot_row;
  end

  always_comb begin
    o_dat_hdr               = '0;
    o_dat_hdr.tgt_id        = slot_row.tgt;
    o_dat_hdr.txn_id        = slot_dbid_r;
    o_dat_hdr.opcode        = DAT_NON_COPY_BACK_WR_DATA;
    o_dat_hdr.resp_err      = RESP_ERR_OK;
    o_dat_hdr.resp          = RESP_I;
    o_dat_hdr.dbid          = '0;
    o_dat_hdr.home_nid      = i_home_nid;
    o_dat_hdr.qos           = slot_row.qos;
    o_dat_hdr.from_wb       = slot_row.is_wb;
    o_dat_hdr.trk           = slot_row.trk;
    o_dat_hdr.wb            = slot_row.wb;
    o_dat_hdr.use_buffer_be = slot_row.partial;
  end

  assign o_dat_valid = slot_valid_r;

  // ---------------------------------------------------------------------------
  // Entry rows
  // ---------------------------------------------------------------------------

  // Copy A serves response error lookups and copy B data error lookups.
  // Either serves the offer when its own lookup is idle.
  logic                 row_a_rd_en;
  logic [MEM_IDX_W-1:0] row_a_rd_addr;
  logic                 row_b_rd_en;
  logic [MEM_IDX_W-1:0] row_b_rd_addr;

  assign row_a_rd_en   = rsp_lookup || offer_load;
  assign row_a_rd_addr = rsp_lookup ? rsp_idx : offer_pick_idx;
  assign row_b_rd_en   = dat_lookup || (offer_load && load_from_b);
  assign row_b_rd_addr = dat_lookup ? dat_idx : offer_pick_idx;

  th_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_ROW_W)
  ) u_row_a (
      .i_clk    (i_clk),
      .i_wr_en  (issue_fire),
      .i_wr_addr(free_idx_r),
      .i_wr_mask('1),
      .i_wr_data(new_row),
      .i_rd_en  (row_a_rd_en),
      .i_rd_addr(row_a_rd_addr),
      .o_rd_data(row_a)
  );

  th_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_ROW_W)
  ) u_row_b (
      .i_clk    (i_clk),
      .i_wr_en  (issue_fire),
      .i_wr_addr(free_idx_r),
      .i_wr_mask('1),
      .i_wr_data(new_row),
      .i_rd_en  (row_b_rd_en),
      .i_rd_addr(row_b_rd_addr),
      .o_rd_data(row_b)
  );

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------

  logic      [ENTRIES-1:0] got_rsp;
  logic      [ENTRIES-1:0] got_dat;
  logic      [ENTRIES-1:0] got_sent;
  logic      [ENTRIES-1:0] done;
  rsp_mask_t [ENTRIES-1:0] got_nxt;

  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      got_rsp[index] = rsp_hit && (rsp_idx == MEM_IDX_W'(index));
      got_dat[index] = dat_hit && (dat_idx == MEM_IDX_W'(index));
      got_sent[index] = offer_fire && (slot_idx_r == MEM_IDX_W'(index));
      got_nxt[index]  = got_r[index]
                        | (got_rsp[index] ? rsp_bits_r : '0)
                        | (got_dat[index] ? rsp_mask_t'(1 << B_DATA) : '0)
                        | (got_sent[index] ? rsp_mask_t'(1 << B_SENT) : '0);
      done[index] = valid_r[index] && ((got_nxt[index] & wanted_r[index]) == wanted_r[index]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      offered_r  <= '0;
      err_seen_r <= '0;
      rcpt_err_r <= '0;
    end else begin
      for (int index = 0; index < ENTRIES; index++) begin
        if (done[index]) valid_r[index] <= 1'b0;
      end
      if (offer_load) offered_r[offer_pick_idx] <= 1'b1;
      if (dat_error) err_seen_r[dat_idx] <= 1'b1;
      if (rcpt_held) rcpt_err_r[rsp_idx] <= 1'b1;
      if (issue_fire) begin
        valid_r[free_idx_r]    <= 1'b1;
        offered_r[free_idx_r]  <= 1'b0;
        err_seen_r[free_idx_r] <= 1'b0;
        rcpt_err_r[free_idx_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < ENTRIES; index++) begin
      got_r[index] <= got_nxt[index];
      if (got_rsp[index] && rsp_bits_r[B_DBID]) sub_dbid_r[index] <= rsp_r.dbid;
    end
    if (issue_fire) begin
      got_r[free_idx_r]    <= '0;
      wanted_r[free_idx_r] <= wanted_of(new_cmd);
      trk_r[free_idx_r]    <= new_cmd.trk;
      is_wb_r[free_idx_r]  <= issue_wb;
      dwt_r[free_idx_r]    <= new_cmd.dwt;
    end
  end

  // ---------------------------------------------------------------------------
  // Events to the owning tracker
  // ---------------------------------------------------------------------------

  always_comb begin
    o_evt_valid = '0;
    o_evt = '0;

    o_evt_valid[0] = rsp_hit && !is_wb_r[rsp_idx] &&
        ((rsp_bits_r & notify_of(wanted_r[rsp_idx])) != '0);
    o_evt[0].trk = trk_r[rsp_idx];
    o_evt[0].resp_err = rsp_r.resp_err;
    case (rsp_r.opcode)
      RSP_READ_RECEIPT: o_evt[0].kind = MEM_EVT_RECEIPT;
      RSP_COMP_CMO:     o_evt[0].kind = MEM_EVT_COMP_CMO;
      RSP_PERSIST:      o_evt[0].kind = MEM_EVT_PERSIST;
      RSP_COMP_PERSIST: o_evt[0].kind = MEM_EVT_COMP_PERSIST;
      RSP_COMP_ACK:     o_evt[0].kind = MEM_EVT_COMP_ACK;
      default:          o_evt[0].kind = MEM_EVT_COMP;
    endcase

    o_evt_valid[1]    = o_dbuf_wr_valid;
    o_evt[1].trk      = trk_r[dat_idx];
    o_evt[1].kind     = MEM_EVT_DATA;
    o_evt[1].resp_err = dat_r.resp_err;

    o_evt_valid[2]    = offer_fire && !slot_row.is_wb;
    o_evt[2].trk      = slot_row.trk;
    o_evt[2].kind     = MEM_EVT_ACCEPTED;
    o_evt[2].resp_err = RESP_ERR_OK;
  end

  // ---------------------------------------------------------------------------
  // Write-back release
  // ---------------------------------------------------------------------------

  // A write-back entry is released once the subordinate has accepted its
  // write and its data has left.
  assign wb_release         = offer_fire && slot_row.is_wb;
  assign wb_release_idx     = slot_row.wb;
  assign o_wb_release_valid = wb_release;
  assign o_wb_release       = wb_release_idx;

  // ---------------------------------------------------------------------------
  // Set/way write-back completion
  // ---------------------------------------------------------------------------

  // The set/way command's write-back is followed past the release of its
  // pool entry to the end of its downstream entry, so that BUSY clears only
  // after the subordinate's Comp. One command runs at a time.
  logic                    maint_pooled_r;
  wb_idx_t                 maint_wb_r;
  logic                    maint_issued_r;
  logic    [MEM_IDX_W-1:0] maint_entry_r;
  logic                    maint_done_r;
  logic                    maint_issue;
  logic                    maint_complete;

  assign maint_issue    = issue_wb && maint_pooled_r && (pool_pick_idx == maint_wb_r);
  assign maint_complete = maint_issued_r && done[maint_entry_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_pooled_r <= 1'b0;
      maint_issued_r <= 1'b0;
      maint_done_r   <= 1'b0;
    end else begin
      maint_done_r <= maint_complete;
      if (i_wb_take && i_wb_maint) maint_pooled_r <= 1'b1;
      else if (maint_issue) maint_pooled_r <= 1'b0;
      if (maint_issue) maint_issued_r <= 1'b1;
      else if (maint_complete) maint_issued_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wb_take && i_wb_maint) maint_wb_r <= o_wb_idx;
    if (maint_issue) maint_entry_r <= free_idx_r;
  end

  assign o_wb_maint_done = maint_done_r;

  // ---------------------------------------------------------------------------
  // Error lanes
  // ---------------------------------------------------------------------------

  // Pool, response and data errors can fall in one cycle, so each has its own
  // lane into th_regs. Response and data errors leave one cycle after their
  // entry lookup, with the address read from the entry rows.
  logic      err_rsp_valid_r;
  err_code_e err_rsp_code_r;
  node_id_t  err_rsp_src_r;
  logic      err_dat_valid_r;
  node_id_t  err_dat_src_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_rsp_valid_r <= 1'b0;
      err_dat_valid_r <= 1'b0;
    end else begin
      err_rsp_valid_r <= rsp_lookup;
      err_dat_valid_r <= dat_lookup;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rsp_lookup) begin
      err_rsp_code_r <= rsp_error ? ERR_SUB_RESP : ERR_DWT_CANCEL;
      err_rsp_src_r  <= rsp_r.src_id;
    end
    if (dat_lookup) err_dat_src_r <= dat_r.src_id;
  end

  always_comb begin
    o_err_rsp        = '0;
    o_err_rsp.valid  = err_rsp_valid_r;
    o_err_rsp.code   = err_rsp_code_r;
    o_err_rsp.addr   = row_a.addr;
    o_err_rsp.src_id = err_rsp_src_r;

    o_err_dat        = '0;
    o_err_dat.valid  = err_dat_valid_r;
    o_err_dat.code   = ERR_SUB_RESP;
    o_err_dat.addr   = row_b.addr;
    o_err_dat.src_id = err_dat_src_r;
  end

  // Sent reports are covered by the grant, and the credit count by th_dat_tx.
  logic unused_inputs;
  assign unused_inputs = ^{i_dat_sent_valid, i_dat_sent_hdr, link_credits, NUM_TRACKERS};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rsp_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rsp_valid_r |-> rsp_hit)
  else $error("downstream response with no entry: txn %0h opcode %0d", rsp_r.txn_id, rsp_r.opcode);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!rsp_valid_r || !i_rst_n)
    rsp_hit |-> ((rsp_bits_r & ~wanted_r[rsp_idx]) == '0)
                && ((rsp_bits_r & got_r[rsp_idx]) == '0))
  else $error("unexpected or repeated response %0d for entry %0d", rsp_r.opcode, rsp_idx);

  a_dat_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dat_valid_r |-> dat_hit && wanted_r[dat_idx][B_DATA] && !got_r[dat_idx][B_DATA])
  else $error("downstream data with no entry: txn %0h", dat_r.txn_id);

  a_cmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> known_command(
      i_cmd.opcode
  ) && !(i_cmd.dmt && i_cmd.dwt))
  else $error("th_mem: command opcode %0h is not a downstream command", i_cmd.opcode);

  a_dmt_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && i_cmd.dmt |-> i_cmd.opcode == REQ_READ_NO_SNP)
  else $error("th_mem: DMT on a command that is not ReadNoSnp");

  a_dwt_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid && i_cmd.dwt |-> is_write(
      down_opcode(i_cmd.opcode)
  ))
  else $error("th_mem: DWT on a command that is not a write");

  // The registered pick still names what it chose
  a_free_pick_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_valid_r |-> !valid_r[free_idx_r]);

  a_slot_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid_r |-> valid_r[slot_idx_r] && offered_r[slot_idx_r]
                     && !got_r[slot_idx_r][B_SENT])
  else $error("th_mem: write data offer for entry %0d that is not due", slot_idx_r);

  a_slot_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid_r |-> (slot_row.is_wb == is_wb_r[slot_idx_r])
                     && (slot_row.is_wb || (slot_row.trk == trk_r[slot_idx_r])))
  else $error("th_mem: write data offer row differs from entry %0d", slot_idx_r);

  // The request register holds until the link takes it
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r && !link_ready |=> req_valid_r && $stable(
      req_flit_r
  ));

  a_req_left_with_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_left_valid |-> o_tx_req_flitv)
  else $error("th_mem: sent report for tracker %0d with no flit on tx_req", o_req_left_trk);

  a_maint_wb_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wb_take && i_wb_maint |-> !maint_pooled_r && !maint_issued_r)
  else $error("th_mem: second set/way write-back while one is under way");

  a_maint_wb_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_issued_r |-> valid_r[maint_entry_r] && is_wb_r[maint_entry_r]);

  // No row is read in the cycle it is written
  a_row_no_collide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue_fire |-> !(row_a_rd_en && row_a_rd_addr == free_idx_r)
                   && !(row_b_rd_en && row_b_rd_addr == free_idx_r));

`endif

endmodule
