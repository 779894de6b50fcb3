// =============================================================================
// th_mem.sv : downstream request table, write-back pool and tx_req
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
    /* verilator lint_off UNUSEDSIGNAL */
    input rsp_flit_t i_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // subordinate read data from rx_dat, turned into a line buffer write
    input  logic      i_dat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_flit_t i_dat,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int unsigned WORD_DATA_W = WORD_BITS + 1;
  localparam int unsigned WORD_CHECK_W = th_secded_pkg::check_width(WORD_DATA_W);
  localparam int unsigned WORD_CODE_W = WORD_DATA_W + WORD_CHECK_W;
  localparam int unsigned ROW_W = WORDS_PER_LINE * WORD_CODE_W;
  localparam int unsigned FILL_DEPTH = 4;
  localparam int unsigned FILL_W = WB_IDX_W + LINE_BITS + WORDS_PER_LINE;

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

  typedef struct packed {
    logic       is_wb;
    trk_idx_t   trk;
    wb_idx_t    wb;
    line_addr_t addr;
    node_id_t   tgt;
    qos_t       qos;
    txn_id_t    sub_dbid;
    logic       partial;
    logic       dwt;
    logic       offered;
    rsp_mask_t  wanted;
    rsp_mask_t  got;
  } entry_t;

  typedef enum logic [1:0] {
    WB_FREE   = 2'd0,
    WB_FILL   = 2'd1,
    WB_READY  = 2'd2,
    WB_ISSUED = 2'd3
  } wb_state_e;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  logic       [   ENTRIES-1:0] valid_r;
  entry_t     [   ENTRIES-1:0] entry_r;
  wb_state_e  [WB_ENTRIES-1:0] wb_state_r;
  line_addr_t [WB_ENTRIES-1:0] wb_addr_r;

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
      REQ_READ_NO_SNP:     return REQ_READ_NO_SNP;
      REQ_READ_NO_SNP_SEP: return REQ_READ_NO_SNP_SEP;
      REQ_CLEAN_SHARED_PERSIST, REQ_CLEAN_SHARED_PERSIST_SEP: return REQ_CLEAN_SHARED_PERSIST_SEP;
      REQ_WRITE_NO_SNP_PTL: return REQ_WRITE_NO_SNP_PTL;
      default:             return REQ_WRITE_NO_SNP_FULL;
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
    case (down_opcode(cmd.opcode))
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
  // Free entries
  // ---------------------------------------------------------------------------

  logic                    entry_free_avail;
  logic    [MEM_IDX_W-1:0] entry_free_idx;
  logic                    wb_free_avail;
  wb_idx_t                 wb_free_idx;

  always_comb begin
    entry_free_avail = 1'b0;
    entry_free_idx   = '0;
    for (int index = ENTRIES - 1; index >= 0; index--) begin
      if (!valid_r[index]) begin
        entry_free_avail = 1'b1;
        entry_free_idx   = MEM_IDX_W'(index);
      end
    end
  end

  always_comb begin
    wb_free_avail = 1'b0;
    wb_free_idx   = '0;
    for (int index = WB_ENTRIES - 1; index >= 0; index--) begin
      if (wb_state_r[index] == WB_FREE) begin
        wb_free_avail = 1'b1;
        wb_free_idx   = wb_idx_t'(index);
      end
    end
  end

  assign o_wb_avail = wb_free_avail;
  assign o_wb_idx   = wb_free_idx;

  // ---------------------------------------------------------------------------
  // Request issue: tracker commands and write-back writes
  // ---------------------------------------------------------------------------

  localparam int unsigned SRC_CMD = 0;
  localparam int unsigned SRC_WB = 1;
  localparam int unsigned SOURCES = 2;

  logic      [               WB_ENTRIES-1:0] wb_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // the one-hot grants duplicate the indices
  logic      [               WB_ENTRIES-1:0] wb_pick_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  wb_idx_t                                   wb_pick_idx;
  logic      [$clog2(WB_ENTRIES)-1:0]        wb_pick_local;
  logic                                      wb_pick_valid;
  logic      [                  SOURCES-1:0] issue_req;
  logic      [                  SOURCES-1:0] issue_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [        $clog2(SOURCES)-1:0] issue_gnt_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      issue_valid;
  logic                                      link_ready;
  logic                                      issue_fire;
  logic                                      issue_cmd;
  logic                                      issue_wb;
  req_flit_t                                 issue_flit;
  mem_cmd_t                                  wb_cmd;
  mem_cmd_t                                  new_cmd;
  req_opcode_e                               new_opcode;
  logic      [$clog2(LINK_TX_CREDITS+1)-1:0] link_credits;

  always_comb begin
    for (int index = 0; index < WB_ENTRIES; index++) begin
      wb_ready[index] = wb_state_r[index] == WB_READY;
    end
  end

  th_rr_arb #(
      .N(WB_ENTRIES)
  ) u_wb_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (wb_ready),
      .i_advance(issue_wb),
      .o_gnt    (wb_pick_gnt),
      .o_gnt_idx(wb_pick_local),
      .o_valid  (wb_pick_valid)
  );

  assign wb_pick_idx = wb_idx_t'(wb_pick_local);

  assign issue_req = {wb_pick_valid, i_cmd_valid}
                     & {SOURCES{entry_free_avail && link_ready}};

  th_rr_arb #(
      .N(SOURCES)
  ) u_issue_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (issue_req),
      .i_advance(issue_fire),
      .o_gnt    (issue_gnt),
      .o_gnt_idx(issue_gnt_idx),
      .o_valid  (issue_valid)
  );

  assign issue_fire  = issue_valid;
  assign issue_cmd   = issue_valid && issue_gnt[SRC_CMD];
  assign issue_wb    = issue_valid && issue_gnt[SRC_WB];
  assign o_cmd_ready = issue_cmd;

  always_comb begin
    wb_cmd        = '0;
    wb_cmd.opcode = REQ_WRITE_NO_SNP_FULL;
    wb_cmd.addr   = wb_addr_r[wb_pick_idx];
    wb_cmd.qos    = '1;

    new_cmd       = issue_gnt[SRC_WB] ? wb_cmd : i_cmd;
    new_opcode    = down_opcode(new_cmd.opcode);
  end

  // DMT, DWT and ReadNoSnpSep answer the requester directly
  logic to_requester;

  assign to_requester = new_cmd.dmt || new_cmd.dwt || (new_opcode == REQ_READ_NO_SNP_SEP);

  always_comb begin
    issue_flit = '0;
    issue_flit.tgt_id = target_of(new_cmd.addr);
    issue_flit.src_id = i_home_nid;
    issue_flit.txn_id = MEM_TXN_BASE | TXN_W'(entry_free_idx);
    issue_flit.return_nid = to_requester ? new_cmd.return_nid : i_home_nid;
    issue_flit.return_txn_id = to_requester ? new_cmd.return_txn_id
                                            : MEM_TXN_BASE | TXN_W'(entry_free_idx);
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

  th_link_tx #(
      .WIDTH      (REQ_FLIT_W),
      .MAX_CREDITS(LINK_TX_CREDITS)
  ) u_link (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (issue_fire),
      .i_flit   (issue_flit),
      .o_ready  (link_ready),
      .o_flitv  (o_tx_req_flitv),
      .o_flit   (o_tx_req_flit),
      .i_lcrdv  (i_tx_req_lcrdv),
      .o_credits(link_credits)
  );

  assign o_cnt_read  = issue_fire && (new_opcode inside {REQ_READ_NO_SNP, REQ_READ_NO_SNP_SEP});
  assign o_cnt_write = issue_fire && is_write(new_opcode) && !new_cmd.dwt;

  // ---------------------------------------------------------------------------
  // Inbound response and data decode
  // ---------------------------------------------------------------------------

  logic                      rsp_hit;
  logic      [MEM_IDX_W-1:0] rsp_idx;
  rsp_mask_t                 rsp_bits;
  logic                      dat_hit;
  logic      [MEM_IDX_W-1:0] dat_idx;

  assign rsp_idx = MEM_IDX_W'(i_rsp.txn_id - MEM_TXN_BASE);
  assign rsp_hit = i_rsp_valid && (i_rsp.txn_id >= MEM_TXN_BASE)
                   && (i_rsp.txn_id < MEM_TXN_BASE + TXN_W'(ENTRIES)) && valid_r[rsp_idx];
  assign dat_idx = MEM_IDX_W'(i_dat.txn_id - MEM_TXN_BASE);
  assign dat_hit = i_dat_valid && (i_dat.opcode == DAT_COMP_DATA)
                   && (i_dat.txn_id >= MEM_TXN_BASE)
                   && (i_dat.txn_id < MEM_TXN_BASE + TXN_W'(ENTRIES)) && valid_r[dat_idx];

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

  // Subordinate data with an error response is written poisoned, so an
  // allocating fill never leaves good check bits over bad bytes.
  always_comb begin
    o_dbuf_wr_valid  = dat_hit && !entry_r[dat_idx].is_wb;
    o_dbuf_wr        = '0;
    o_dbuf_wr.trk    = entry_r[dat_idx].trk;
    o_dbuf_wr.rank   = RANK_MEM;
    o_dbuf_wr.be     = i_dat.be;
    o_dbuf_wr.poison = (i_dat.resp_err != RESP_ERR_OK) ? '1 : i_dat.poison;
    o_dbuf_wr.data   = i_dat.data;
  end

  // ---------------------------------------------------------------------------
  // Write data offers
  // ---------------------------------------------------------------------------

  logic [  ENTRIES-1:0] data_due;
  logic [  ENTRIES-1:0] offer_gnt;
  logic [MEM_IDX_W-1:0] offer_idx;
  logic                 offer_valid;
  logic                 offer_fire;
  logic                 fill_pending;

  // A pool-sourced offer waits while a victim fill is queued, so the pool
  // RAM is never read and written in one cycle.
  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      data_due[index] = valid_r[index] && entry_r[index].got[B_DBID]
                        && entry_r[index].wanted[B_SENT] && !entry_r[index].offered
                        && !(entry_r[index].is_wb && fill_pending);
    end
  end

  th_rr_arb #(
      .N(ENTRIES)
  ) u_offer_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (data_due),
      .i_advance(offer_fire),
      .o_gnt    (offer_gnt),
      .o_gnt_idx(offer_idx),
      .o_valid  (offer_valid)
  );

  always_comb begin
    o_dat_hdr               = '0;
    o_dat_hdr.tgt_id        = entry_r[offer_idx].tgt;
    o_dat_hdr.txn_id        = entry_r[offer_idx].sub_dbid;
    o_dat_hdr.opcode        = DAT_NON_COPY_BACK_WR_DATA;
    o_dat_hdr.resp_err      = RESP_ERR_OK;
    o_dat_hdr.resp          = RESP_I;
    o_dat_hdr.dbid          = '0;
    o_dat_hdr.home_nid      = i_home_nid;
    o_dat_hdr.qos           = entry_r[offer_idx].qos;
    o_dat_hdr.from_wb       = entry_r[offer_idx].is_wb;
    o_dat_hdr.trk           = entry_r[offer_idx].trk;
    o_dat_hdr.wb            = entry_r[offer_idx].wb;
    o_dat_hdr.use_buffer_be = entry_r[offer_idx].partial;
  end

  // th_dat_tx grants only with a link credit in hand, so a granted flit
  // always leaves and the grant counts as sent.
  assign o_dat_valid = offer_valid;
  assign offer_fire  = offer_valid && i_dat_ready;

  // ---------------------------------------------------------------------------
  // Table update
  // ---------------------------------------------------------------------------

  logic [ENTRIES-1:0] got_rsp;
  logic [ENTRIES-1:0] got_dat;
  logic [ENTRIES-1:0] got_sent;
  logic [ENTRIES-1:0] done;
  rsp_mask_t [ENTRIES-1:0] got_nxt;

  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      got_rsp[index] = rsp_hit && (rsp_idx == MEM_IDX_W'(index));
      got_dat[index] = dat_hit && (dat_idx == MEM_IDX_W'(index));
      got_sent[index] = offer_fire && (offer_idx == MEM_IDX_W'(index));
      got_nxt[index]  = entry_r[index].got
                        | (got_rsp[index] ? rsp_bits : '0)
                        | (got_dat[index] ? rsp_mask_t'(1 << B_DATA) : '0)
                        | (got_sent[index] ? rsp_mask_t'(1 << B_SENT) : '0);
      done[index]     = valid_r[index] && ((got_nxt[index] & entry_r[index].wanted)
                                           == entry_r[index].wanted);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int index = 0; index < ENTRIES; index++) begin
        if (done[index]) valid_r[index] <= 1'b0;
      end
      if (issue_fire) valid_r[entry_free_idx] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < ENTRIES; index++) begin
      entry_r[index].got <= got_nxt[index];
      if (got_rsp[index] && rsp_bits[B_DBID]) entry_r[index].sub_dbid <= i_rsp.dbid;
      if (got_sent[index]) entry_r[index].offered <= 1'b1;
    end
    if (issue_fire) begin
      entry_r[entry_free_idx].is_wb   <= issue_wb;
      entry_r[entry_free_idx].trk     <= new_cmd.trk;
      entry_r[entry_free_idx].wb      <= wb_pick_idx;
      entry_r[entry_free_idx].addr    <= new_cmd.addr;
      entry_r[entry_free_idx].tgt     <= issue_flit.tgt_id;
      entry_r[entry_free_idx].qos     <= new_cmd.qos;
      entry_r[entry_free_idx].partial <= new_opcode == REQ_WRITE_NO_SNP_PTL;
      entry_r[entry_free_idx].dwt     <= new_cmd.dwt;
      entry_r[entry_free_idx].offered <= 1'b0;
      entry_r[entry_free_idx].wanted  <= wanted_of(new_cmd);
      entry_r[entry_free_idx].got     <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Events to the owning tracker
  // ---------------------------------------------------------------------------

  always_comb begin
    o_evt_valid = '0;
    o_evt = '0;

    o_evt_valid[0]    = rsp_hit && !entry_r[rsp_idx].is_wb
                        && ((rsp_bits & notify_of(entry_r[rsp_idx].wanted)) != '0);
    o_evt[0].trk = entry_r[rsp_idx].trk;
    o_evt[0].resp_err = i_rsp.resp_err;
    case (i_rsp.opcode)
      RSP_READ_RECEIPT: o_evt[0].kind = MEM_EVT_RECEIPT;
      RSP_COMP_CMO:     o_evt[0].kind = MEM_EVT_COMP_CMO;
      RSP_PERSIST:      o_evt[0].kind = MEM_EVT_PERSIST;
      RSP_COMP_PERSIST: o_evt[0].kind = MEM_EVT_COMP_PERSIST;
      RSP_COMP_ACK:     o_evt[0].kind = MEM_EVT_COMP_ACK;
      default:          o_evt[0].kind = MEM_EVT_COMP;
    endcase

    o_evt_valid[1]    = o_dbuf_wr_valid;
    o_evt[1].trk      = entry_r[dat_idx].trk;
    o_evt[1].kind     = MEM_EVT_DATA;
    o_evt[1].resp_err = i_dat.resp_err;

    o_evt_valid[2]    = offer_fire && !entry_r[offer_idx].is_wb;
    o_evt[2].trk      = entry_r[offer_idx].trk;
    o_evt[2].kind     = MEM_EVT_ACCEPTED;
    o_evt[2].resp_err = RESP_ERR_OK;
  end

  // ---------------------------------------------------------------------------
  // Write-back pool
  // ---------------------------------------------------------------------------

  logic                                    fill_push;
  logic                                    fill_pop;
  logic                                    fill_full;
  logic                                    fill_empty;
  logic         [              FILL_W-1:0] fill_head;
  logic         [$clog2(FILL_DEPTH+1)-1:0] fill_count;
  wb_idx_t                                 fill_wb;
  line_data_t                              fill_data;
  line_poison_t                            fill_poison;
  logic         [               ROW_W-1:0] fill_row;
  logic         [               ROW_W-1:0] pool_row;
  logic                                    pool_en;
  logic                                    pool_we;
  logic      [$clog2(WB_ENTRIES)-1:0]      pool_addr;
  logic         [      WORDS_PER_LINE-1:0] pool_double;
  logic         [      WORDS_PER_LINE-1:0] pool_single;

  assign fill_push    = i_wb_fill_valid;
  assign fill_pending = !fill_empty;
  assign fill_pop     = !fill_empty && !i_wb_rd_valid;

  th_fifo #(
      .WIDTH(FILL_W),
      .DEPTH(FILL_DEPTH)
  ) u_fill (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (fill_push),
      .i_data ({i_wb_fill, i_wb_fill_poison, i_wb_fill_data}),
      .o_full (fill_full),
      .i_pop  (fill_pop),
      .o_data (fill_head),
      .o_empty(fill_empty),
      .o_count(fill_count)
  );

  assign {fill_wb, fill_poison, fill_data} = fill_head;

  // Each word's poison bit is coded with its data.
  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_word
    logic [ WORD_DATA_W-1:0] enc_data;
    logic [WORD_CHECK_W-1:0] enc_check;
    logic [ WORD_DATA_W-1:0] dec_data;
    logic [WORD_CHECK_W-1:0] dec_check_in;
    // the pool row is never written back, so the corrected check bits are unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_CHECK_W-1:0] dec_check;
    logic                    dec_error;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                    dec_single;
    logic                    dec_double;

    assign enc_data = {fill_poison[word], fill_data[word*WORD_BITS+:WORD_BITS]};

    th_secded_enc #(
        .DATA_W (WORD_DATA_W),
        .CHECK_W(WORD_CHECK_W)
    ) u_enc (
        .i_data (enc_data),
        .o_check(enc_check)
    );

    assign fill_row[word*WORD_CODE_W+:WORD_CODE_W] = {enc_check, enc_data};
    assign dec_check_in = pool_row[word*WORD_CODE_W+WORD_DATA_W+:WORD_CHECK_W];

    th_secded_dec #(
        .DATA_W (WORD_DATA_W),
        .CHECK_W(WORD_CHECK_W)
    ) u_dec (
        .i_data  (pool_row[word*WORD_CODE_W+:WORD_DATA_W]),
        .i_check (dec_check_in),
        .o_data  (dec_data),
        .o_check (dec_check),
        .o_error (dec_error),
        .o_single(dec_single),
        .o_double(dec_double)
    );

    assign o_wb_rd_data[word*WORD_BITS+:WORD_BITS] = dec_data[WORD_BITS-1:0];
    assign o_wb_rd_poison[word] = dec_data[WORD_BITS] || dec_double;
    assign pool_double[word]    = dec_double;
    assign pool_single[word]    = dec_single;
  end

  assign pool_en   = i_wb_rd_valid || fill_pop;
  assign pool_we   = !i_wb_rd_valid;
  assign pool_addr = $clog2(WB_ENTRIES)'(i_wb_rd_valid ? i_wb_rd : fill_wb);

  th_ram_sp #(
      .DEPTH(WB_ENTRIES),
      .WIDTH(ROW_W)
  ) u_pool (
      .i_clk  (i_clk),
      .i_en   (pool_en),
      .i_we   (pool_we),
      .i_addr (pool_addr),
      .i_wdata(fill_row),
      .o_rdata(pool_row)
  );

  // write-back entry life: taken at P3, filled, issued, released once the
  // subordinate has accepted the write and its data has left
  logic    wb_release;
  wb_idx_t wb_release_idx;
  logic    pool_read_r;

  assign wb_release         = offer_fire && entry_r[offer_idx].is_wb;
  assign wb_release_idx     = entry_r[offer_idx].wb;
  assign o_wb_release_valid = wb_release;
  assign o_wb_release       = wb_release_idx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_state_r <= '{default: WB_FREE};
    end else begin
      if (fill_pop) wb_state_r[fill_wb] <= WB_READY;
      if (issue_wb) wb_state_r[wb_pick_idx] <= WB_ISSUED;
      if (wb_release) wb_state_r[wb_release_idx] <= WB_FREE;
      if (i_wb_take) wb_state_r[wb_free_idx] <= WB_FILL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wb_take) wb_addr_r[wb_free_idx] <= i_wb_addr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_read_r <= 1'b0;
    end else begin
      pool_read_r <= i_wb_rd_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  // Pool, response and data errors can fall in one cycle, so each has its own
  // lane into th_regs. A read whose data came to the slice with an error has
  // it logged at the data, and its ReadReceipt is not logged again.
  logic               rsp_error;
  logic               dwt_cancel;
  logic               dat_error;
  logic               pool_error;
  logic               pool_corrected;
  line_addr_t         pool_read_addr_r;
  logic [ENTRIES-1:0] err_seen_r;

  assign rsp_error = rsp_hit && (i_rsp.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR})
                     && !(rsp_bits[B_RECEIPT] && err_seen_r[rsp_idx]);
  assign dat_error = dat_hit && (i_dat.resp_err inside {RESP_ERR_DERR, RESP_ERR_NDERR});

  // A subordinate reports a cancelled DWT write with Resp 1 in its Comp.
  assign dwt_cancel = rsp_hit && entry_r[rsp_idx].dwt && rsp_bits[B_COMP]
                      && (i_rsp.resp == RESP_SC);
  assign pool_error = pool_read_r && (pool_double != '0);
  assign pool_corrected = pool_read_r && (pool_single != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_seen_r <= '0;
    end else begin
      if (dat_error) err_seen_r[dat_idx] <= 1'b1;
      if (issue_fire) err_seen_r[entry_free_idx] <= 1'b0;
    end
  end

  // The entry may be taken again in the cycle after its read, so the address
  // is captured with the read.
  always_ff @(posedge i_clk) begin
    if (i_wb_rd_valid) pool_read_addr_r <= wb_addr_r[i_wb_rd];
  end

  // An error response wins over a cancel reported in the same Comp.
  always_comb begin
    o_err            = '0;
    o_err.valid      = pool_error || pool_corrected;
    o_err.code       = pool_error ? ERR_WB_DATA_UE : ERR_SLC_DATA_CE;
    o_err.addr       = pool_read_addr_r;
    o_err.src_id     = i_home_nid;

    o_err_rsp        = '0;
    o_err_rsp.valid  = rsp_error || dwt_cancel;
    o_err_rsp.code   = rsp_error ? ERR_SUB_RESP : ERR_DWT_CANCEL;
    o_err_rsp.addr   = entry_r[rsp_idx].addr;
    o_err_rsp.src_id = i_rsp.src_id;

    o_err_dat        = '0;
    o_err_dat.valid  = dat_error;
    o_err_dat.code   = ERR_SUB_RESP;
    o_err_dat.addr   = entry_r[dat_idx].addr;
    o_err_dat.src_id = i_dat.src_id;
  end

  // Sent reports are covered by the grant, and the credit count by th_dat_tx.
  logic unused_inputs;
  assign unused_inputs = ^{i_dat_sent_valid, i_dat_sent_hdr, link_credits, fill_count, offer_gnt,
                           NUM_TRACKERS};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_rsp_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> rsp_hit)
  else $error("downstream response with no entry: txn %0h opcode %0d", i_rsp.txn_id, i_rsp.opcode);

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rsp_valid || !i_rst_n)
    rsp_hit |-> ((rsp_bits & ~entry_r[rsp_idx].wanted) == '0)
                && ((rsp_bits & entry_r[rsp_idx].got) == '0))
  else $error("unexpected or repeated response %0d for entry %0d", i_rsp.opcode, rsp_idx);

  a_dat_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dat_valid |-> dat_hit && entry_r[dat_idx].wanted[B_DATA] && !entry_r[dat_idx].got[B_DATA])
  else $error("downstream data with no entry: txn %0h", i_dat.txn_id);

  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_push |-> !fill_full);

  a_fill_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill_push |-> wb_state_r[i_wb_fill] == WB_FILL);

  a_wb_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wb_take |-> wb_free_avail);

  a_cmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid |-> known_command(i_cmd.opcode) && !(i_cmd.dmt && i_cmd.dwt))
  else $error("th_mem: command opcode %0h is not a downstream command", i_cmd.opcode);

  a_dmt_read_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && i_cmd.dmt |-> i_cmd.opcode == REQ_READ_NO_SNP)
  else $error("th_mem: DMT on a command that is not ReadNoSnp");

  a_dwt_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd_valid && i_cmd.dwt |-> is_write(down_opcode(i_cmd.opcode)))
  else $error("th_mem: DWT on a command that is not a write");

  a_issue_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(issue_gnt))
  else $error("th_mem: two request sources granted in one cycle");

  a_pool_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wb_rd_valid |-> wb_state_r[i_wb_rd] == WB_ISSUED);

`endif

endmodule
