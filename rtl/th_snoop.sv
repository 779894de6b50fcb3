// =============================================================================
// th_snoop.sv : snoop fan-out and response gathering
// =============================================================================

module th_snoop
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input node_id_t i_home_nid,

    // from P3, always accepted (one command per tracker at a time)
    input logic     i_cmd_valid,
    input snp_cmd_t i_cmd,

    // tx_snp link (credit counter inside)
    output logic      o_tx_snp_flitv,
    output snp_flit_t o_tx_snp_flit,
    input  logic      i_tx_snp_lcrdv,

    // snoop responses from rx_rsp (SnpResp, SnpRespFwded), always accepted
    input logic      i_rsp_valid,
    input rsp_flit_t i_rsp,

    // snoop data headers from rx_dat (SnpRespData, SnpRespDataPtl, SnpRespDataFwded);
    // the payload goes to the line buffer at snooped rank
    input logic     i_dat_valid,
    input dat_evt_t i_dat,
    input node_id_t i_dat_src,

    // every response gathered, at most one per cycle
    output logic      o_done_valid,
    output snp_done_t o_done,
    output logic      o_cnt_snoop
);

  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);
  localparam int unsigned CREDIT_W = $clog2(LINK_TX_CREDITS + 1);

  typedef logic [IDX_W-1:0] line_idx_t;

  // Fields shared by every flit of one command
  typedef struct packed {
    snp_opcode_e opcode;
    line_addr_t  addr;
    logic        ret_to_src;
    logic        do_not_goto_sd;
    qos_t        qos;
  } snp_fields_t;

  // Command table row
  typedef struct packed {
    snp_fields_t fields;
    node_id_t    fwd_nid;
    txn_id_t     fwd_txn_id;
  } table_row_t;

  // Forwarding queue entry
  typedef struct packed {
    trk_idx_t trk;
    cluster_t target;
  } fwd_entry_t;

  // Lowest set bit of a presence vector
  function automatic presence_t lowest_target(presence_t targets);
    presence_t above;
    above = targets;
    for (int level = 0; level < $clog2(NUM_CLUSTERS); level++) begin
      above = above | (above << (1 << level));
    end
    return targets & ~(above << 1);
  endfunction

  // Index of a one-hot presence vector
  function automatic cluster_t target_index(presence_t onehot);
    cluster_t index;
    index = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (onehot[c]) index = index | cluster_t'(c);
    end
    return index;
  endfunction

  // Final state in Resp keeps a copy
  function automatic logic keeps_copy(resp_state_e resp);
    return resp inside {RESP_SC, RESP_UC, RESP_SD, RESP_SC_PD, RESP_UC_PD, RESP_SD_PD};
  endfunction

  function automatic logic passes_dirty(resp_state_e resp);
    return resp inside {RESP_I_PD, RESP_SC_PD, RESP_UC_PD, RESP_SD_PD};
  endfunction

  // ---------------------------------------------------------------------------
  // Command intake
  // ---------------------------------------------------------------------------

  line_idx_t   cmd_line;
  cluster_t    cmd_fwd_target;
  snp_fields_t cmd_fields;
  table_row_t  cmd_row;

  assign cmd_line       = i_cmd.trk[IDX_W-1:0];
  assign cmd_fwd_target = target_index(i_cmd.targets);

  always_comb begin
    cmd_fields.opcode         = i_cmd.opcode;
    cmd_fields.addr           = i_cmd.addr;
    cmd_fields.ret_to_src     = i_cmd.ret_to_src;
    cmd_fields.do_not_goto_sd = i_cmd.do_not_goto_sd;
    cmd_fields.qos            = i_cmd.qos;

    cmd_row.fields            = cmd_fields;
    cmd_row.fwd_nid           = i_cmd.fwd_nid;
    cmd_row.fwd_txn_id        = i_cmd.fwd_txn_id;
  end

  // ---------------------------------------------------------------------------
  // Command table
  // ---------------------------------------------------------------------------

  // One read per cycle, for a forwarding entry entering its send stage or for
  // a multicast grant, forwarding first. Each stage takes the row from the
  // table output in the cycle after the read and holds it in flops after
  // that. A command never writes a row being read, because its tracker is
  // idle and so neither queued nor pending.
  logic       table_read;
  line_idx_t  table_read_line;
  table_row_t table_row;
  logic       fwd_pop;
  line_idx_t  fwd_head_line;
  logic       mc_load;
  line_idx_t  mc_grant_idx;

  assign table_read      = fwd_pop || mc_load;
  assign table_read_line = fwd_pop ? fwd_head_line : mc_grant_idx;

  th_ram_1r1w #(
      .DEPTH(NUM_TRACKERS),
      .WIDTH($bits(table_row_t))
  ) u_table (
      .i_clk    (i_clk),
      .i_wr_en  (i_cmd_valid),
      .i_wr_addr(cmd_line),
      .i_wr_mask('1),
      .i_wr_data(cmd_row),
      .i_rd_en  (table_read),
      .i_rd_addr(table_read_line),
      .o_rd_data(table_row)
  );

  // ---------------------------------------------------------------------------
  // Response decode
  // ---------------------------------------------------------------------------

  line_idx_t rsp_line;
  presence_t rsp_cluster;
  logic      rsp_forwarded;
  logic      rsp_kept;
  logic      rsp_error;
  line_idx_t dat_line;
  presence_t dat_cluster;
  logic      dat_forwarded;
  logic      dat_dirty;
  logic      dat_partial;
  logic      dat_kept;
  logic      dat_error;

  assign rsp_line      = i_rsp.txn_id[IDX_W-1:0];
  assign rsp_cluster   = presence_t'(1) << i_rsp.src_id[CLUSTER_W-1:0];
  assign rsp_forwarded = i_rsp.opcode == RSP_SNP_RESP_FWDED;
  assign rsp_kept      = keeps_copy(i_rsp.resp);
  assign rsp_error     = i_rsp.resp_err != RESP_ERR_OK;

  assign dat_line      = i_dat.trk[IDX_W-1:0];
  assign dat_cluster   = presence_t'(1) << i_dat_src[CLUSTER_W-1:0];
  assign dat_forwarded = i_dat.opcode == DAT_SNP_RESP_DATA_FWDED;
  assign dat_partial   = i_dat.opcode == DAT_SNP_RESP_DATA_PTL;
  assign dat_dirty     = dat_partial || passes_dirty(i_dat.resp);
  assign dat_kept      = keeps_copy(i_dat.resp);
  assign dat_error     = i_dat.resp_err != RESP_ERR_OK;

  // ---------------------------------------------------------------------------
  // Per-tracker state
  // ---------------------------------------------------------------------------

  // busy from the command until its done report is taken
  logic      [NUM_TRACKERS-1:0] busy_r;
  // multicast targets not yet snooped
  presence_t                    pending_r        [NUM_TRACKERS];
  // targets not yet answered
  presence_t                    awaiting_r       [NUM_TRACKERS];
  logic      [NUM_TRACKERS-1:0] done_pending_r;

  // gathered summary
  logic      [NUM_TRACKERS-1:0] forwarded_r;
  logic      [NUM_TRACKERS-1:0] data_received_r;
  logic      [NUM_TRACKERS-1:0] dirty_received_r;
  logic      [NUM_TRACKERS-1:0] partial_dirty_r;
  logic      [NUM_TRACKERS-1:0] any_error_r;
  presence_t                    kept_copy_r      [NUM_TRACKERS];

  logic      [NUM_TRACKERS-1:0] pending_any;
  logic      [NUM_TRACKERS-1:0] done_take;
  logic                         mc_send;
  line_idx_t                    mc_line_r;
  presence_t                    mc_lowest;

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_trk
    localparam line_idx_t LINE = line_idx_t'(t);

    logic      cmd_hit;
    logic      rsp_hit;
    logic      dat_hit;
    logic      sent_hit;
    presence_t answered;
    presence_t awaiting_left;
    presence_t pending_nxt;
    presence_t awaiting_nxt;
    logic      busy_nxt;
    logic      done_pending_nxt;

    assign cmd_hit = i_cmd_valid && (cmd_line == LINE);
    assign rsp_hit = i_rsp_valid && (rsp_line == LINE);
    assign dat_hit = i_dat_valid && (dat_line == LINE);
    assign sent_hit = mc_send && (mc_line_r == LINE);

    assign answered = (rsp_hit ? rsp_cluster : '0) | (dat_hit ? dat_cluster : '0);
    assign awaiting_left = awaiting_r[t] & ~answered;

    always_comb begin
      pending_nxt = pending_r[t];
      awaiting_nxt = awaiting_left;
      busy_nxt = busy_r[t] && !done_take[t];
      done_pending_nxt = (done_pending_r[t] && !done_take[t])
                         || ((awaiting_r[t] != '0) && (awaiting_left == '0));
      if (sent_hit) pending_nxt = pending_r[t] & ~mc_lowest;
      if (cmd_hit) begin
        pending_nxt  = i_cmd.forward ? '0 : i_cmd.targets;
        awaiting_nxt = i_cmd.targets;
        busy_nxt     = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r[t]         <= 1'b0;
        pending_r[t]      <= '0;
        awaiting_r[t]     <= '0;
        done_pending_r[t] <= 1'b0;
      end else begin
        busy_r[t]         <= busy_nxt;
        pending_r[t]      <= pending_nxt;
        awaiting_r[t]     <= awaiting_nxt;
        done_pending_r[t] <= done_pending_nxt;
      end
    end

    // Summary bits are cleared by the command and read only after the last
    // response, so they need no reset.
    always_ff @(posedge i_clk) begin
      if (cmd_hit) begin
        forwarded_r[t]      <= 1'b0;
        data_received_r[t]  <= 1'b0;
        dirty_received_r[t] <= 1'b0;
        partial_dirty_r[t]  <= 1'b0;
        any_error_r[t]      <= 1'b0;
        kept_copy_r[t]      <= '0;
      end else begin
        forwarded_r[t] <= forwarded_r[t] || (rsp_hit && rsp_forwarded)
                          || (dat_hit && dat_forwarded);
        data_received_r[t] <= data_received_r[t] || dat_hit;
        dirty_received_r[t] <= dirty_received_r[t] || (dat_hit && dat_dirty);
        partial_dirty_r[t] <= partial_dirty_r[t] || (dat_hit && dat_partial);
        any_error_r[t] <= any_error_r[t] || (rsp_hit && rsp_error) || (dat_hit && dat_error);
        kept_copy_r[t] <= kept_copy_r[t] | ((rsp_hit && rsp_kept) ? rsp_cluster : '0)
                          | ((dat_hit && dat_kept) ? dat_cluster : '0);
      end
    end

    assign pending_any[t] = pending_r[t] != '0;
  end

  // ---------------------------------------------------------------------------
  // Multicast scheduler
  // ---------------------------------------------------------------------------

  // The arbiter picks the next tracker while the send stage holds the current
  // one. The tracker in the send stage is masked out, which keeps every table
  // vector the arbiter reads exact. When nobody else is waiting, the send
  // stage stays on its tracker and sends one flit per cycle.
  logic                          mc_valid_r;
  logic       [NUM_TRACKERS-1:0] mc_onehot_r;
  presence_t                     mc_targets_r;
  logic                          mc_fresh_r;
  table_row_t                    mc_row_r;
  table_row_t                    mc_row;

  logic       [NUM_TRACKERS-1:0] mc_request;
  logic       [NUM_TRACKERS-1:0] mc_grant;
  logic                          mc_grant_valid;
  presence_t                     mc_pick_targets;
  presence_t                     mc_remaining;

  assign mc_request = pending_any & ~(mc_valid_r ? mc_onehot_r : '0);

  th_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_mc_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (mc_request),
      .i_advance(mc_load),
      .o_gnt    (mc_grant),
      .o_gnt_idx(mc_grant_idx),
      .o_valid  (mc_grant_valid)
  );

  always_comb begin
    mc_pick_targets = '0;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      mc_pick_targets = mc_pick_targets | (mc_grant[t] ? pending_r[t] : '0);
    end
  end

  // A grant waits while a forwarding entry reads the table, which costs no
  // flit because multicast never sends while forwarding work is held.
  assign mc_lowest    = lowest_target(mc_targets_r);
  assign mc_remaining = mc_targets_r & ~mc_lowest;
  assign mc_load      = mc_grant_valid && (!mc_valid_r || mc_send) && !fwd_pop;
  assign mc_row       = mc_fresh_r ? table_row : mc_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mc_fresh_r <= 1'b0;
    else mc_fresh_r <= mc_load;
  end

  always_ff @(posedge i_clk) begin
    if (mc_fresh_r) mc_row_r <= table_row;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mc_valid_r  <= 1'b0;
      mc_onehot_r <= '0;
    end else if (mc_load) begin
      mc_valid_r  <= 1'b1;
      mc_onehot_r <= mc_grant;
    end else if (mc_send) begin
      mc_valid_r <= mc_remaining != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mc_load) begin
      mc_line_r    <= mc_grant_idx;
      mc_targets_r <= mc_pick_targets;
    end else if (mc_send) begin
      mc_targets_r <= mc_remaining;
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding queue
  // ---------------------------------------------------------------------------

  // Queue and send stage hold at most one entry per tracker, so the queue
  // never overflows.
  fwd_entry_t                              fwd_push_entry;
  fwd_entry_t                              fwd_head;
  logic                                    fwd_empty;
  logic                                    fwd_full;
  logic       [$clog2(NUM_TRACKERS+1)-1:0] fwd_count;
  logic                                    fwd_send;
  logic                                    fwd_direct;
  logic                                    fwd_stage_free;
  table_row_t                              fwd_row;

  // Send stage
  logic                                    fwd_valid_r;
  fwd_entry_t                              fwd_entry_r;
  logic                                    fwd_fresh_r;
  table_row_t                              fwd_row_r;

  assign fwd_push_entry.trk    = i_cmd.trk;
  assign fwd_push_entry.target = cmd_fwd_target;

  // A command that finds the queue empty and the stage free goes straight to
  // the stage with its row, because the table row is only written in this
  // cycle. Queued entries read their row from the table.
  assign fwd_stage_free        = !fwd_valid_r || fwd_send;
  assign fwd_pop               = !fwd_empty && fwd_stage_free;
  assign fwd_direct            = i_cmd_valid && i_cmd.forward && fwd_empty && fwd_stage_free;
  assign fwd_head_line         = fwd_head.trk[IDX_W-1:0];

  th_fifo #(
      .WIDTH($bits(fwd_entry_t)),
      .DEPTH(NUM_TRACKERS)
  ) u_fwd_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_cmd_valid && i_cmd.forward && !fwd_direct),
      .i_data (fwd_push_entry),
      .o_full (fwd_full),
      .i_pop  (fwd_pop),
      .o_data (fwd_head),
      .o_empty(fwd_empty),
      .o_count(fwd_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
      fwd_fresh_r <= 1'b0;
    end else begin
      fwd_valid_r <= fwd_direct || fwd_pop || (fwd_valid_r && !fwd_send);
      fwd_fresh_r <= fwd_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_direct) fwd_entry_r <= fwd_push_entry;
    else if (fwd_pop) fwd_entry_r <= fwd_head;
  end

  always_ff @(posedge i_clk) begin
    if (fwd_direct) fwd_row_r <= cmd_row;
    else if (fwd_fresh_r) fwd_row_r <= table_row;
  end

  assign fwd_row = fwd_fresh_r ? table_row : fwd_row_r;

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------

  // Either kind may spend the last credit. A forwarding snoop goes first
  // whenever one is queued or staged, and multicast waits behind it.
  logic      [CREDIT_W-1:0] credits;
  logic                     link_ready;
  logic                     link_valid;
  snp_flit_t                fwd_flit;
  snp_flit_t                mc_flit;
  snp_flit_t                link_flit;

  assign fwd_send   = fwd_valid_r && (credits != '0);
  assign mc_send    = mc_valid_r && !fwd_valid_r && fwd_empty && (credits != '0);
  assign link_valid = fwd_send || mc_send;

  always_comb begin
    fwd_flit                = '0;
    fwd_flit.tgt_id         = node_id_t'(fwd_entry_r.target);
    fwd_flit.src_id         = i_home_nid;
    fwd_flit.txn_id         = txn_id_t'(fwd_entry_r.trk);
    fwd_flit.fwd_nid        = fwd_row.fwd_nid;
    fwd_flit.fwd_txn_id     = fwd_row.fwd_txn_id;
    fwd_flit.opcode         = fwd_row.fields.opcode;
    fwd_flit.addr           = fwd_row.fields.addr;
    fwd_flit.ret_to_src     = fwd_row.fields.ret_to_src;
    fwd_flit.do_not_goto_sd = fwd_row.fields.do_not_goto_sd;
    fwd_flit.qos            = fwd_row.fields.qos;

    mc_flit                 = '0;
    mc_flit.tgt_id          = node_id_t'(target_index(mc_lowest));
    mc_flit.src_id          = i_home_nid;
    mc_flit.txn_id          = txn_id_t'(mc_line_r);
    mc_flit.fwd_nid         = mc_row.fwd_nid;
    mc_flit.fwd_txn_id      = mc_row.fwd_txn_id;
    mc_flit.opcode          = mc_row.fields.opcode;
    mc_flit.addr            = mc_row.fields.addr;
    mc_flit.ret_to_src      = mc_row.fields.ret_to_src;
    mc_flit.do_not_goto_sd  = mc_row.fields.do_not_goto_sd;
    mc_flit.qos             = mc_row.fields.qos;

    link_flit               = fwd_send ? fwd_flit : mc_flit;
  end

  th_link_tx #(
      .WIDTH      (SNP_FLIT_W),
      .MAX_CREDITS(LINK_TX_CREDITS)
  ) u_link (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (link_valid),
      .i_flit   (link_flit),
      .o_ready  (link_ready),
      .o_flitv  (o_tx_snp_flitv),
      .o_flit   (o_tx_snp_flit),
      .i_lcrdv  (i_tx_snp_lcrdv),
      .o_credits(credits)
  );

  assign o_cnt_snoop = o_tx_snp_flitv;

  // ---------------------------------------------------------------------------
  // Done reports
  // ---------------------------------------------------------------------------

  // A response and a data flit can finish two trackers in one cycle. Each
  // finished tracker holds one pending bit until its report is picked, so the
  // backlog is bounded by the tracker count and cannot overflow.
  logic      [NUM_TRACKERS-1:0] done_grant;
  line_idx_t                    done_grant_idx;
  logic                         done_grant_valid;
  snp_done_t                    done_pick;
  logic                         done_valid_r;
  snp_done_t                    done_r;

  th_rr_arb #(
      .N(NUM_TRACKERS)
  ) u_done_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (done_pending_r),
      .i_advance(done_grant_valid),
      .o_gnt    (done_grant),
      .o_gnt_idx(done_grant_idx),
      .o_valid  (done_grant_valid)
  );

  assign done_take = done_grant;

  always_comb begin
    done_pick     = '0;
    done_pick.trk = trk_idx_t'(done_grant_idx);
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      done_pick.forwarded      = done_pick.forwarded | (done_grant[t] & forwarded_r[t]);
      done_pick.data_received  = done_pick.data_received | (done_grant[t] & data_received_r[t]);
      done_pick.dirty_received = done_pick.dirty_received | (done_grant[t] & dirty_received_r[t]);
      done_pick.partial_dirty  = done_pick.partial_dirty | (done_grant[t] & partial_dirty_r[t]);
      done_pick.any_error      = done_pick.any_error | (done_grant[t] & any_error_r[t]);
      done_pick.kept_copy      = done_pick.kept_copy | (done_grant[t] ? kept_copy_r[t] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_valid_r <= 1'b0;
    else done_valid_r <= done_grant_valid;
  end

  always_ff @(posedge i_clk) begin
    if (done_grant_valid) done_r <= done_pick;
  end

  assign o_done_valid = done_valid_r;
  assign o_done       = done_r;

  // response fields that gathering does not use
  logic unused_inputs;
  assign unused_inputs = ^{i_rsp.tgt_id, i_rsp.src_id[NODE_W-1:CLUSTER_W], i_rsp.txn_id,
                           i_rsp.fwd_state, i_rsp.dbid, i_rsp.pcrd_type, i_rsp.qos, i_dat.trk,
                           i_dat.be_empty, i_dat.be_full, i_dat_src[NODE_W-1:CLUSTER_W], i_cmd.trk,
                           fwd_full, fwd_count};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam trk_idx_t LAST_TRK = trk_idx_t'(NUM_TRACKERS - 1);

  a_cmd_idle_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> !busy_r[cmd_line])
  else $error("th_snoop: command for busy tracker %0d", i_cmd.trk);

  a_cmd_has_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid |-> (i_cmd.targets != '0) && (!i_cmd.forward || $onehot(
      i_cmd.targets
  )))
  else $error("th_snoop: tracker %0d command with targets %h", i_cmd.trk, i_cmd.targets);

  if (NUM_TRACKERS < 2 ** TRK_W) begin : g_range_check
    a_index_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_cmd_valid || i_cmd.trk <= LAST_TRK) && (!i_dat_valid || i_dat.trk <= LAST_TRK))
    else $error("th_snoop: tracker index beyond NUM_TRACKERS");
  end

  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> is_cluster(
      i_rsp.src_id
  ) && (i_rsp.txn_id <= TXN_W'(LAST_TRK)) &&
      ((awaiting_r[rsp_line] & ~pending_r[rsp_line] & rsp_cluster) != '0))
  else
    $error(
        "th_snoop: response from node %0d for tracker %0d not expected", i_rsp.src_id, i_rsp.txn_id
    );

  a_dat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dat_valid |-> is_cluster(
      i_dat_src
  ) && ((awaiting_r[dat_line] & ~pending_r[dat_line] & dat_cluster) != '0))
  else
    $error("th_snoop: snoop data from node %0d for tracker %0d not expected", i_dat_src, i_dat.trk);

  a_rsp_dat_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rsp_valid && i_dat_valid && rsp_line == dat_line) |-> (rsp_cluster != dat_cluster))
  else $error("th_snoop: node %0d answered tracker %0d twice in one cycle", i_dat_src, i_dat.trk);

  a_forward_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mc_send |-> fwd_empty && !fwd_valid_r && !fwd_send)
  else $error("th_snoop: multicast snoop sent while a forwarding snoop waits");

  a_multicast_not_starved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mc_valid_r && fwd_empty && !fwd_valid_r && (credits != '0) |-> mc_send)
  else $error("th_snoop: multicast snoop held back with a credit in hand");

  a_table_row_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd_valid && table_read) |-> (cmd_line != table_read_line))
  else $error("th_snoop: command for tracker %0d writes the table row being read", i_cmd.trk);

  a_link_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) link_valid |-> link_ready)
  else $error("th_snoop: snoop sent without a credit");

  a_send_stage_matches_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mc_valid_r |-> (mc_targets_r != '0) && (mc_targets_r == pending_r[mc_line_r])
                     && (mc_onehot_r == ({{(NUM_TRACKERS-1){1'b0}}, 1'b1} << mc_line_r)))
  else $error("th_snoop: send stage disagrees with tracker %0d pending targets", mc_line_r);

  a_done_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_grant_valid |-> busy_r[done_grant_idx] && (awaiting_r[done_grant_idx] == '0)
                           && (pending_r[done_grant_idx] == '0))
  else $error("th_snoop: done report for tracker %0d with snoops outstanding", done_grant_idx);

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_trk_check
    a_pending_awaited :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((pending_r[t] & ~awaiting_r[t]) == '0) && ((awaiting_r[t] == '0) || busy_r[t]))
    else $error("th_snoop: tracker %0d pending or awaiting targets while idle", t);
  end
`endif

endmodule
