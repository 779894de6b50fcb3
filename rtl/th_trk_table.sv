// =============================================================================
// th_trk_table.sv : tracker entries, plans and step schedulers
// =============================================================================

module th_trk_table
  import th_pkg::*;
  import th_trk_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input node_id_t i_home_nid,

    // ---- P0: new request and replay candidate
    input  logic      i_alloc_valid,
    input  trk_idx_t  i_alloc_trk,
    output logic      o_rpl_valid,
    output trk_idx_t  o_rpl_trk,
    output req_flit_t o_rpl_req,
    output req_flit_t o_rpl_req_next,
    output logic      o_rpl_replay_flag,
    output logic      o_rpl_rsv_valid,
    output trk_idx_t  o_rpl_rsv_trk,
    input  logic      i_rpl_launch,

    // ---- P2: resource wait lists seen by the decision
    output logic o_park_tracker_busy,
    output logic o_park_wb_busy,

    // ---- P3 commit
    input  logic              i_p3_valid,
    input  trk_idx_t          i_p3_trk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_flit_t         i_p3_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              i_p3_rsv_valid,
    input  trk_idx_t          i_p3_rsv_trk,
    // only the plan-related fields of the decision and event are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  decision_t         i_p3_dec,
    /* verilator lint_on UNUSEDSIGNAL */
    input  trk_idx_t          i_p3_victim_trk,
    input  line_addr_t        i_p3_victim_addr,
    input  logic              i_p3_victim_waits,
    input  logic              i_p3_sfv_hit,
    input  way_t              i_p3_sfv_way,
    input  logic       [10:0] i_p3_slc_set,
    output logic              o_p3_snoop_deferred,

    // ---- events
    input logic      [              1:0] i_wake_valid,
    input trk_idx_t  [              1:0] i_wake_trk,
    input logic                          i_wb_release_valid,
    input logic                          i_snp_done_valid,
    input snp_done_t                     i_snp_done,
    input logic      [MEM_EVT_PORTS-1:0] i_mem_evt_valid,
    input mem_evt_t  [MEM_EVT_PORTS-1:0] i_mem_evt,
    input logic                          i_slc_rd_valid,
    input trk_idx_t                      i_slc_rd_trk,
    input logic                          i_slc_rd_poisoned,
    input logic                          i_slc_wr_done_valid,
    input trk_idx_t                      i_slc_wr_done_trk,
    input logic                          i_wdat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input dat_evt_t                      i_wdat,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                          i_mem_sent_valid,
    input trk_idx_t                      i_mem_sent_trk,
    input logic                          i_req_left_valid,
    input trk_idx_t                      i_req_left_trk,
    input logic                          i_comp_ack_valid,
    input trk_idx_t                      i_comp_ack_trk,
    input logic      [ NUM_TRACKERS-1:0] i_dbuf_full,
    input logic                          i_atomic_done_valid,
    input trk_idx_t                      i_atomic_done_trk,

    // ---- schedulers
    output logic          o_rsp_valid,
    output rsp_flit_t     o_rsp,
    input  logic          i_rsp_ready,
    output logic          o_dat_valid,
    output dat_hdr_t      o_dat_hdr,
    input  logic          i_dat_ready,
    output logic          o_mem_cmd_valid,
    output mem_cmd_t      o_mem_cmd,
    input  logic          i_mem_cmd_ready,
    output logic          o_slc_cmd_valid,
    output slc_data_cmd_t o_slc_cmd,
    output line_addr_t    o_slc_cmd_addr,
    input  logic          i_slc_cmd_ready,
    output logic          o_snp_valid,
    output snp_cmd_t      o_snp,
    input  logic          i_snp_ready,
    output logic          o_atomic_exec_valid,
    output trk_idx_t      o_atomic_exec_trk,
    input  logic          i_atomic_exec_ready,

    // ---- request copy store (th_trk_store)
    output logic       o_store_victim_valid,
    output trk_idx_t   o_store_victim_trk,
    output line_addr_t o_store_victim_addr,
    output trk_idx_t   o_store_rpl_trk,
    input  req_flit_t  i_store_rpl_req,
    output trk_idx_t   o_store_rsp_trk,
    input  node_id_t   i_store_rsp_src_id,
    input  txn_id_t    i_store_rsp_txn_id,
    input  qos_t       i_store_rsp_qos,
    output trk_idx_t   o_store_dat_trk,
    input  node_id_t   i_store_dat_src_id,
    input  txn_id_t    i_store_dat_txn_id,
    input  qos_t       i_store_dat_qos,
    output trk_idx_t   o_store_mem_trk,
    input  line_addr_t i_store_mem_addr,
    input  node_id_t   i_store_mem_src_id,
    input  txn_id_t    i_store_mem_txn_id,
    input  qos_t       i_store_mem_qos,
    input  logic       i_store_mem_exp_comp_ack,
    output trk_idx_t   o_store_slc_trk,
    input  line_addr_t i_store_slc_addr,
    output trk_idx_t   o_store_snp_trk,
    input  line_addr_t i_store_snp_addr,
    input  qos_t       i_store_snp_qos,
    input  node_id_t   i_store_snp_src_id,
    input  txn_id_t    i_store_snp_txn_id,

    // ---- tracker release
    output logic     o_release_valid,
    output trk_idx_t o_release_trk,
    output logic     o_free_valid,
    output trk_idx_t o_free_trk,
    output logic     o_clear_valid,
    output trk_idx_t o_clear_trk
);

  localparam int unsigned N = NUM_TRACKERS;
  localparam int unsigned SNP_STORE_W = LINE_ADDR_W + QOS_W + NODE_W + TXN_W;

  typedef enum logic [2:0] {
    ST_FREE     = 3'd0,
    ST_PIPE     = 3'd1,
    ST_WAITER   = 3'd2,
    ST_PARKED   = 3'd3,
    ST_REPLAY   = 3'd4,
    ST_ACTIVE   = 3'd5,
    ST_VWAIT    = 3'd6,
    ST_RESERVED = 3'd7
  } entry_state_e;

  // ---------------------------------------------------------------------------
  // Entry storage
  // ---------------------------------------------------------------------------

  entry_state_e [N-1:0] state_r;
  steps_t       [N-1:0] steps;
  plan_t        [N-1:0] plan_r;
  logic         [N-1:0] replay_flag_r;
  logic         [N-1:0] rsv_valid_r;
  logic         [N-1:0] owns_r;
  trk_idx_t     [N-1:0] rsv_trk_r;
  park_e        [N-1:0] park_r;
  snp_opcode_e  [N-1:0] snp_opcode_r;
  presence_t    [N-1:0] snp_targets_r;
  logic         [N-1:0] snp_ret_to_src_r;
  logic         [N-1:0] snp_do_not_goto_sd_r;
  resp_err_e    [N-1:0] sub_err;
  logic         [N-1:0] fill_r;
  logic         [N-1:0] fill_read_r;
  logic         [N-1:0] active;
  logic         [N-1:0] rdy_rsp;
  logic         [N-1:0] rdy_dat;
  logic         [N-1:0] rdy_mem;
  logic         [N-1:0] rdy_slc;
  logic         [N-1:0] rdy_snp;
  logic         [N-1:0] rdy_atomic;
  logic         [N-1:0] rdy_free;

  always_comb begin
    for (int index = 0; index < N; index++) begin
      active[index] = state_r[index] == ST_ACTIVE;
    end
  end

  // ---------------------------------------------------------------------------
  // Replay candidate
  // ---------------------------------------------------------------------------

  // The candidate reaches P0 from flops, so the launch choice and the SF and
  // SLC tag addresses see neither the 128-way pick nor the store's read. The
  // pick registers an index, the request copy read at the pick is registered
  // a cycle later, and only then is the candidate offered. An entry stays in
  // ST_REPLAY until it is launched, so neither goes stale.
  logic [        N-1:0] replay_req;
  logic [$clog2(N)-1:0] replay_idx;
  logic [$clog2(N)-1:0] replay_read_idx;

  always_comb begin
    for (int index = 0; index < N; index++) begin
      replay_req[index] = state_r[index] == ST_REPLAY;
    end
  end

  th_trk_pick #(
      .N              (N),
      .WIDTH          (REQ_FLIT_W),
      .DATA_REGISTERED(1'b1)
  ) u_replay_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (replay_req),
      .i_take     (i_rpl_launch),
      .o_valid    (o_rpl_valid),
      .o_idx      (replay_idx),
      .o_read_idx (replay_read_idx),
      .i_read_data(i_store_rpl_req),
      .o_data     (o_rpl_req),
      .o_data_next(o_rpl_req_next)
  );

  assign o_store_rpl_trk   = trk_idx_t'(replay_read_idx);
  assign o_rpl_trk         = trk_idx_t'(replay_idx);
  assign o_rpl_replay_flag = replay_flag_r[replay_idx];
  assign o_rpl_rsv_valid   = rsv_valid_r[replay_idx];
  assign o_rpl_rsv_trk     = rsv_trk_r[replay_idx];

  // ---------------------------------------------------------------------------
  // Resource wait lists
  // ---------------------------------------------------------------------------

  // A freed tracker is held for the oldest pass parked on trackers, so the
  // tracker list is a FIFO. The other lists are woken whole when their
  // resource frees, and a woken pass that still finds nothing parks again.
  logic                       tracker_list_push;
  logic                       tracker_list_pop;
  logic                       tracker_list_full;
  logic                       tracker_list_empty;
  trk_idx_t                   tracker_list_head;
  logic     [$clog2(N+1)-1:0] tracker_list_count;
  logic                       wb_wake;
  logic                       sf_way_wake;
  logic                       atomic_wake;
  logic     [          N-1:0] parked_on_wb;

  always_comb begin
    for (int index = 0; index < N; index++) begin
      parked_on_wb[index] = (state_r[index] == ST_PARKED) && (park_r[index] == PARK_WB);
    end
  end

  assign o_park_tracker_busy = !tracker_list_empty;
  assign o_park_wb_busy      = |parked_on_wb;

  th_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(N)
  ) u_tracker_list (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (tracker_list_push),
      .i_data (i_p3_trk),
      .o_full (tracker_list_full),
      .i_pop  (tracker_list_pop),
      .o_data (tracker_list_head),
      .o_empty(tracker_list_empty),
      .o_count(tracker_list_count)
  );

  assign wb_wake = i_wb_release_valid;
  assign sf_way_wake = i_wb_release_valid || o_release_valid;
  assign atomic_wake = i_atomic_done_valid;

  // A resource freed while the pass was between its P1 read and its P3
  // commit would never wake it, so such a pass replays instead of parking.
  localparam int unsigned RECENT = 3;

  logic [RECENT-1:0] tracker_free_hist_r;
  logic [RECENT-1:0] wb_wake_hist_r;
  logic [RECENT-1:0] sf_way_wake_hist_r;
  logic [RECENT-1:0] atomic_wake_hist_r;
  logic              p3_park;
  logic              p3_park_missed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracker_free_hist_r <= '0;
      wb_wake_hist_r      <= '0;
      sf_way_wake_hist_r  <= '0;
      atomic_wake_hist_r  <= '0;
    end else begin
      tracker_free_hist_r <= {tracker_free_hist_r[RECENT-2:0], o_free_valid};
      wb_wake_hist_r      <= {wb_wake_hist_r[RECENT-2:0], wb_wake};
      sf_way_wake_hist_r  <= {sf_way_wake_hist_r[RECENT-2:0], sf_way_wake};
      atomic_wake_hist_r  <= {atomic_wake_hist_r[RECENT-2:0], atomic_wake};
    end
  end

  assign p3_park = i_p3_valid && (i_p3_dec.outcome == OUT_PARK);

  always_comb begin
    case (i_p3_dec.park)
      PARK_TRACKER: p3_park_missed = (|tracker_free_hist_r) || o_free_valid;
      PARK_WB:      p3_park_missed = (|wb_wake_hist_r) || wb_wake;
      PARK_SF_WAY:  p3_park_missed = (|sf_way_wake_hist_r) || sf_way_wake;
      default:      p3_park_missed = (|atomic_wake_hist_r) || atomic_wake;
    endcase
  end

  assign tracker_list_push = p3_park && !p3_park_missed && (i_p3_dec.park == PARK_TRACKER);

  // A subordinate error replaces the planned RespErr of the final Comp or
  // CompData. The first response of a write is sent before any downstream
  // result and keeps its planned value.
  function automatic resp_err_e pass_err(resp_err_e planned, resp_err_e reported);
    return (reported == RESP_ERR_OK) ? planned : reported;
  endfunction

  // ---------------------------------------------------------------------------
  // Response scheduler (tx_rsp)
  // ---------------------------------------------------------------------------

  // Every scheduler below picks in one cycle and reads the picked entry in
  // the next, so a step leaves one cycle after it becomes ready.
  logic     [         $clog2(N)-1:0] rsp_idx;
  logic     [         $clog2(N)-1:0] rsp_read_idx;
  logic     [NODE_W+TXN_W+QOS_W-1:0] rsp_fields;
  logic     [NODE_W+TXN_W+QOS_W-1:0] rsp_fields_next;
  node_id_t                          rsp_src_id;
  txn_id_t                           rsp_txn_id;
  qos_t                              rsp_qos;
  logic                              rsp_fire;
  logic                              rsp_early;

  th_trk_pick #(
      .N    (N),
      .WIDTH(NODE_W + TXN_W + QOS_W)
  ) u_rsp_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (rdy_rsp),
      .i_take     (rsp_fire),
      .o_valid    (o_rsp_valid),
      .o_idx      (rsp_idx),
      .o_read_idx (rsp_read_idx),
      .i_read_data({i_store_rsp_src_id, i_store_rsp_txn_id, i_store_rsp_qos}),
      .o_data     (rsp_fields),
      .o_data_next(rsp_fields_next)
  );

  assign o_store_rsp_trk = trk_idx_t'(rsp_read_idx);
  assign {rsp_src_id, rsp_txn_id, rsp_qos} = rsp_fields;

  assign rsp_early = steps[rsp_idx][STEP_RSP_EARLY];
  assign rsp_fire = o_rsp_valid && i_rsp_ready;

  always_comb begin
    o_rsp = '0;
    o_rsp.tgt_id = rsp_src_id;
    o_rsp.src_id = i_home_nid;
    o_rsp.txn_id = rsp_txn_id;
    o_rsp.opcode = rsp_early ? plan_r[rsp_idx].rsp_early_op : plan_r[rsp_idx].rsp_late_op;
    o_rsp.resp_err = rsp_early ? plan_r[rsp_idx].rsp_err :
        pass_err(plan_r[rsp_idx].rsp_err, sub_err[rsp_idx]);
    o_rsp.resp = rsp_early ? RESP_I : plan_r[rsp_idx].rsp_late_resp;
    o_rsp.dbid = txn_id_t'(rsp_idx);
    o_rsp.qos = rsp_qos;
    if (!rsp_early && !steps[rsp_idx][STEP_RSP_LATE]) begin
      o_rsp.opcode = cmo_rsp_opcode(steps[rsp_idx], plan_r[rsp_idx].rsp_cmo_op);
      o_rsp.resp   = RESP_I;
    end
  end

  // ---------------------------------------------------------------------------
  // CompData scheduler (tx_dat)
  // ---------------------------------------------------------------------------

  logic     [         $clog2(N)-1:0] dat_idx;
  logic     [         $clog2(N)-1:0] dat_read_idx;
  logic     [NODE_W+TXN_W+QOS_W-1:0] dat_fields;
  logic     [NODE_W+TXN_W+QOS_W-1:0] dat_fields_next;
  node_id_t                          dat_src_id;
  txn_id_t                           dat_txn_id;
  qos_t                              dat_qos;
  logic                              dat_fire;

  th_trk_pick #(
      .N    (N),
      .WIDTH(NODE_W + TXN_W + QOS_W)
  ) u_dat_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (rdy_dat),
      .i_take     (dat_fire),
      .o_valid    (o_dat_valid),
      .o_idx      (dat_idx),
      .o_read_idx (dat_read_idx),
      .i_read_data({i_store_dat_src_id, i_store_dat_txn_id, i_store_dat_qos}),
      .o_data     (dat_fields),
      .o_data_next(dat_fields_next)
  );

  assign o_store_dat_trk = trk_idx_t'(dat_read_idx);
  assign {dat_src_id, dat_txn_id, dat_qos} = dat_fields;

  assign dat_fire = o_dat_valid && i_dat_ready;

  always_comb begin
    o_dat_hdr          = '0;
    o_dat_hdr.tgt_id   = dat_src_id;
    o_dat_hdr.txn_id   = dat_txn_id;
    o_dat_hdr.opcode   = DAT_COMP_DATA;
    o_dat_hdr.resp_err = pass_err(plan_r[dat_idx].cd_err, sub_err[dat_idx]);
    o_dat_hdr.resp     = plan_r[dat_idx].cd_resp;
    o_dat_hdr.dbid     = txn_id_t'(dat_idx);
    o_dat_hdr.home_nid = i_home_nid;
    o_dat_hdr.qos      = dat_qos;
    o_dat_hdr.trk      = trk_idx_t'(dat_idx);
  end

  // ---------------------------------------------------------------------------
  // Downstream scheduler (th_mem)
  // ---------------------------------------------------------------------------

  localparam int unsigned MEM_FIELDS_W = LINE_ADDR_W + NODE_W + TXN_W + QOS_W + 1;

  logic       [   $clog2(N)-1:0] mem_idx;
  logic       [   $clog2(N)-1:0] mem_read_idx;
  logic       [MEM_FIELDS_W-1:0] mem_fields;
  logic       [MEM_FIELDS_W-1:0] mem_fields_next;
  line_addr_t                    mem_addr;
  node_id_t                      mem_src_id;
  txn_id_t                       mem_txn_id;
  qos_t                          mem_qos;
  logic                          mem_exp_comp_ack;
  logic                          mem_fire;
  logic                          mem_is_read;
  logic                          mem_is_cmo;
  logic                          mem_is_slice_write;
  logic       [           N-1:0] dbuf_full_r;

  th_trk_pick #(
      .N    (N),
      .WIDTH(MEM_FIELDS_W)
  ) u_mem_pick (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_ready(rdy_mem),
      .i_take(mem_fire),
      .o_valid(o_mem_cmd_valid),
      .o_idx(mem_idx),
      .o_read_idx(mem_read_idx),
      .i_read_data({
        i_store_mem_addr,
        i_store_mem_src_id,
        i_store_mem_txn_id,
        i_store_mem_qos,
        i_store_mem_exp_comp_ack
      }),
      .o_data(mem_fields),
      .o_data_next(mem_fields_next)
  );

  assign o_store_mem_trk = trk_idx_t'(mem_read_idx);
  assign {mem_addr, mem_src_id, mem_txn_id, mem_qos, mem_exp_comp_ack} = mem_fields;

  assign mem_is_read = steps[mem_idx][STEP_MEM_RD] && ((steps[mem_idx] & FETCH_AFTER) == '0);
  assign mem_is_cmo = !mem_is_read && !steps[mem_idx][STEP_MEM_WR];
  assign mem_fire = o_mem_cmd_valid && i_mem_cmd_ready;
  assign mem_is_slice_write = !mem_is_read && !mem_is_cmo && !plan_r[mem_idx].mem_wr_dwt
      && (plan_r[mem_idx].mem_wr_opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL});

  // The line buffer's full flags are taken from a flop, so that no input of
  // the unit reaches the downstream command in the same cycle. A write's data
  // steps end before its pick, so its flag has settled by then, and
  // a_mem_write_full_settled checks it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dbuf_full_r <= '0;
    else dbuf_full_r <= i_dbuf_full;
  end

  always_comb begin
    o_mem_cmd               = '0;
    o_mem_cmd.trk           = trk_idx_t'(mem_idx);
    o_mem_cmd.addr          = mem_addr;
    o_mem_cmd.qos           = mem_qos;
    o_mem_cmd.return_nid    = mem_src_id;
    o_mem_cmd.return_txn_id = mem_txn_id;
    if (mem_is_read) begin
      o_mem_cmd.opcode       = plan_r[mem_idx].mem_rd_sep ? REQ_READ_NO_SNP_SEP : REQ_READ_NO_SNP;
      o_mem_cmd.dmt          = plan_r[mem_idx].mem_rd_dmt && !plan_r[mem_idx].mem_rd_sep;
      o_mem_cmd.exp_comp_ack = plan_r[mem_idx].mem_rd_dmt && mem_exp_comp_ack;
    end else begin
      o_mem_cmd.opcode = plan_r[mem_idx].mem_wr_opcode;
      o_mem_cmd.dwt    = plan_r[mem_idx].mem_wr_dwt;
      // a slice-issued write is full or partial by what the line buffer holds
      if (mem_is_slice_write) begin
        o_mem_cmd.opcode = dbuf_full_r[mem_idx] ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL;
      end
    end
    if (mem_is_cmo) begin
      o_mem_cmd.opcode = REQ_CLEAN_SHARED_PERSIST;
      o_mem_cmd.dwt    = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // SLC data scheduler
  // ---------------------------------------------------------------------------

  logic       [  $clog2(N)-1:0] slc_idx;
  logic       [  $clog2(N)-1:0] slc_read_idx;
  logic       [LINE_ADDR_W-1:0] slc_fields;
  logic       [LINE_ADDR_W-1:0] slc_fields_next;
  line_addr_t                   slc_addr;
  logic                         slc_fire;
  logic                         slc_is_read;

  th_trk_pick #(
      .N    (N),
      .WIDTH(LINE_ADDR_W)
  ) u_slc_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (rdy_slc),
      .i_take     (slc_fire),
      .o_valid    (o_slc_cmd_valid),
      .o_idx      (slc_idx),
      .o_read_idx (slc_read_idx),
      .i_read_data(i_store_slc_addr),
      .o_data     (slc_fields),
      .o_data_next(slc_fields_next)
  );

  assign o_store_slc_trk = trk_idx_t'(slc_read_idx);
  assign slc_addr = slc_fields;

  assign slc_is_read = steps[slc_idx][STEP_SLC_RD] && ((steps[slc_idx] & FETCH_AFTER) == '0);
  assign slc_fire = o_slc_cmd_valid && i_slc_cmd_ready;

  always_comb begin
    o_slc_cmd       = '0;
    o_slc_cmd.write = !slc_is_read;
    o_slc_cmd.trk   = trk_idx_t'(slc_idx);
    o_slc_cmd.set   = plan_r[slc_idx].slc_set;
    o_slc_cmd.way   = plan_r[slc_idx].slc_way;
  end

  assign o_slc_cmd_addr = slc_addr;

  // ---------------------------------------------------------------------------
  // Deferred snoops
  // ---------------------------------------------------------------------------

  logic       [  $clog2(N)-1:0] snp_idx;
  logic       [  $clog2(N)-1:0] snp_read_idx;
  logic       [SNP_STORE_W-1:0] snp_fields;
  logic       [SNP_STORE_W-1:0] snp_fields_next;
  line_addr_t                   snp_addr;
  qos_t                         snp_qos;
  node_id_t                     snp_src_id;
  txn_id_t                      snp_txn_id;
  logic                         snp_fire;

  th_trk_pick #(
      .N    (N),
      .WIDTH(SNP_STORE_W)
  ) u_snp_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (rdy_snp),
      .i_take     (snp_fire),
      .o_valid    (o_snp_valid),
      .o_idx      (snp_idx),
      .o_read_idx (snp_read_idx),
      .i_read_data({i_store_snp_addr, i_store_snp_qos, i_store_snp_src_id, i_store_snp_txn_id}),
      .o_data     (snp_fields),
      .o_data_next(snp_fields_next)
  );

  assign o_store_snp_trk = trk_idx_t'(snp_read_idx);
  assign {snp_addr, snp_qos, snp_src_id, snp_txn_id} = snp_fields;

  assign snp_fire = o_snp_valid && i_snp_ready;

  // A deferred snoop never forwards. Its line, QoS, FwdNID and FwdTxnID come
  // from the tracker's request copy, which names the slice for a victim.
  always_comb begin
    o_snp                = '0;
    o_snp.trk            = trk_idx_t'(snp_idx);
    o_snp.opcode         = snp_opcode_r[snp_idx];
    o_snp.targets        = snp_targets_r[snp_idx];
    o_snp.ret_to_src     = snp_ret_to_src_r[snp_idx];
    o_snp.do_not_goto_sd = snp_do_not_goto_sd_r[snp_idx];
    o_snp.addr           = snp_addr;
    o_snp.qos            = snp_qos;
    o_snp.fwd_nid        = snp_src_id;
    o_snp.fwd_txn_id     = snp_txn_id;
  end

  // ---------------------------------------------------------------------------
  // Atomic execute scheduler
  // ---------------------------------------------------------------------------

  // The pick is registered before it reaches th_atomic, so the 128-way
  // choice and the execute queue are in separate cycles.
  logic     [        N-1:0] atomic_gnt;
  logic     [$clog2(N)-1:0] atomic_idx;
  logic                     atomic_pick_valid;
  logic                     atomic_fire;
  logic                     atomic_exec_valid_r;
  trk_idx_t                 atomic_exec_trk_r;

  th_rr_arb #(
      .N(N)
  ) u_atomic_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (rdy_atomic),
      .i_advance(atomic_fire),
      .o_gnt    (atomic_gnt),
      .o_gnt_idx(atomic_idx),
      .o_valid  (atomic_pick_valid)
  );

  assign atomic_fire = atomic_pick_valid && (!atomic_exec_valid_r || i_atomic_exec_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) atomic_exec_valid_r <= 1'b0;
    else if (atomic_fire) atomic_exec_valid_r <= 1'b1;
    else if (i_atomic_exec_ready) atomic_exec_valid_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (atomic_fire) atomic_exec_trk_r <= trk_idx_t'(atomic_idx);
  end

  assign o_atomic_exec_valid = atomic_exec_valid_r;
  assign o_atomic_exec_trk   = atomic_exec_trk_r;

  // ---------------------------------------------------------------------------
  // Release
  // ---------------------------------------------------------------------------

  logic [$clog2(N)-1:0] free_idx;
  logic [$clog2(N)-1:0] free_read_idx;
  logic                 free_fire;
  logic                 free_to_list;
  logic                 free_internal;
  logic                 free_data;
  logic                 free_data_next;

  // The finished tracker is picked a cycle ahead like every step, so the
  // release outputs leave from the registered index.
  th_trk_pick #(
      .N    (N),
      .WIDTH(1)
  ) u_free_pick (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ready    (rdy_free),
      .i_take     (free_fire),
      .o_valid    (free_fire),
      .o_idx      (free_idx),
      .o_read_idx (free_read_idx),
      .i_read_data(1'b0),
      .o_data     (free_data),
      .o_data_next(free_data_next)
  );

  // A finished tracker releases its line once picked. It returns to th_ingress
  // unless a pass is parked waiting for a tracker, which then gets it.
  assign free_internal    = plan_r[free_idx].internal;
  assign free_to_list     = free_fire && !tracker_list_empty;
  assign tracker_list_pop = free_to_list;
  assign o_release_valid  = free_fire && owns_r[free_idx];
  assign o_release_trk    = trk_idx_t'(free_idx);
  assign o_free_valid     = free_fire && !free_to_list;
  assign o_free_trk       = trk_idx_t'(free_idx);

  // Every finished tracker clears its line buffer, owner of its line or not,
  // because a flow that ended in error may still have taken write data.
  assign o_clear_valid    = free_fire;
  assign o_clear_trk      = trk_idx_t'(free_idx);

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------

  logic [N-1:0] wake_hit;
  logic [N-1:0] pass_hit;
  logic [N-1:0] victim_hit;
  logic [N-1:0] unused_rsv_hit;
  logic         p3_commit;
  logic         rsv_return;

  assign p3_commit = i_p3_valid && (i_p3_dec.outcome == OUT_COMMIT);

  // A pass that links behind its line also hands its reserve back. Kept,
  // the reserve can be the tracker that the line's owner is parked for, and
  // the owner never finishes to wake the waiter.
  assign rsv_return = i_p3_valid && i_p3_rsv_valid
                      && ((p3_commit && !i_p3_dec.victim) || (i_p3_dec.outcome == OUT_WAIT));

  always_comb begin
    for (int index = 0; index < N; index++) begin
      wake_hit[index] = (i_wake_valid[0] && (i_wake_trk[0] == trk_idx_t'(index)))
                        || (i_wake_valid[1] && (i_wake_trk[1] == trk_idx_t'(index)));
      pass_hit[index] = i_p3_valid && (i_p3_trk == trk_idx_t'(index));
      victim_hit[index] = p3_commit && i_p3_dec.victim && (i_p3_victim_trk == trk_idx_t'(index));
      // a tracker held for a pass that no longer needs a victim goes back
      unused_rsv_hit[index] = rsv_return && (i_p3_rsv_trk == trk_idx_t'(index));
    end
  end

  // Steps loaded by the pass, by its victim tracker or by an unused reserve
  logic   [N-1:0] step_load;
  steps_t [N-1:0] step_load_steps;

  always_comb begin
    for (int index = 0; index < N; index++) begin
      step_load[index]       = (pass_hit[index] && (i_p3_dec.outcome == OUT_COMMIT))
                               || victim_hit[index] || unused_rsv_hit[index];
      step_load_steps[index] = i_p3_dec.steps;
      if (victim_hit[index]) begin
        step_load_steps[index] = step_bit(STEP_SNP_WAIT);
        if (i_p3_victim_waits) step_load_steps[index] |= step_bit(STEP_SNP_SEND);
        if (i_p3_dec.victim_presence == '0) step_load_steps[index] = '0;
      end
      if (unused_rsv_hit[index]) step_load_steps[index] = '0;
    end
  end

  th_trk_steps #(
      .NUM_TRACKERS(N)
  ) u_steps (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_load             (step_load),
      .i_load_steps       (step_load_steps),
      .i_active           (active),
      .i_plan             (plan_r),
      .i_fill             (fill_r),
      .i_fill_read        (fill_read_r),
      .i_dbuf_full        (i_dbuf_full),
      .i_snp_done_valid   (i_snp_done_valid),
      .i_snp_done         (i_snp_done),
      .i_mem_evt_valid    (i_mem_evt_valid),
      .i_mem_evt          (i_mem_evt),
      .i_slc_rd_valid     (i_slc_rd_valid),
      .i_slc_rd_trk       (i_slc_rd_trk),
      .i_slc_wr_done_valid(i_slc_wr_done_valid),
      .i_slc_wr_done_trk  (i_slc_wr_done_trk),
      .i_wdat_valid       (i_wdat_valid),
      .i_wdat             (i_wdat),
      .i_mem_sent_valid   (i_mem_sent_valid),
      .i_mem_sent_trk     (i_mem_sent_trk),
      .i_req_left_valid   (i_req_left_valid),
      .i_req_left_trk     (i_req_left_trk),
      .i_comp_ack_valid   (i_comp_ack_valid),
      .i_comp_ack_trk     (i_comp_ack_trk),
      .i_atomic_done_valid(i_atomic_done_valid),
      .i_atomic_done_trk  (i_atomic_done_trk),
      .i_rsp_fire         (rsp_fire),
      .i_rsp_idx          (rsp_idx),
      .i_rsp_early        (rsp_early),
      .i_dat_fire         (dat_fire),
      .i_dat_idx          (dat_idx),
      .i_mem_fire         (mem_fire),
      .i_mem_idx          (mem_idx),
      .i_mem_is_read      (mem_is_read),
      .i_mem_is_cmo       (mem_is_cmo),
      .i_slc_fire         (slc_fire),
      .i_slc_idx          (slc_idx),
      .i_slc_is_read      (slc_is_read),
      .i_snp_fire         (snp_fire),
      .i_snp_idx          (snp_idx),
      .i_atomic_fire      (atomic_fire),
      .i_atomic_idx       (atomic_idx),
      .o_steps            (steps),
      .o_sub_err          (sub_err),
      .o_rdy_rsp          (rdy_rsp),
      .o_rdy_dat          (rdy_dat),
      .o_rdy_mem          (rdy_mem),
      .o_rdy_slc          (rdy_slc),
      .o_rdy_snp          (rdy_snp),
      .o_rdy_atomic       (rdy_atomic),
      .o_rdy_free         (rdy_free)
  );

  assign o_p3_snoop_deferred = i_p3_valid && (i_p3_dec.outcome == OUT_COMMIT)
                               && i_p3_dec.victim && i_p3_victim_waits;

  // Deferred snoop of an SF victim, or the stash snoop of a write. A write
  // never takes an SF victim, so the two share one write port.
  logic     snp_wr_valid;
  trk_idx_t snp_wr_trk;
  snp_cmd_t snp_wr;

  always_comb begin
    snp_wr_valid = i_p3_valid && (i_p3_dec.outcome == OUT_COMMIT)
                   && (i_p3_dec.victim || i_p3_dec.steps[STEP_STASH_SEND]);
    snp_wr_trk = i_p3_dec.victim ? i_p3_victim_trk : i_p3_trk;
    snp_wr = i_p3_dec.snp;
    snp_wr.qos = SLICE_FLOW_QOS;
    if (!i_p3_dec.victim) begin
      snp_wr                = '0;
      snp_wr.trk            = i_p3_trk;
      snp_wr.opcode         = SNP_STASH_UNIQUE;
      snp_wr.targets        = presence_t'(1) << i_p3_req.stash_nid[CLUSTER_W-1:0];
      snp_wr.do_not_goto_sd = 1'b1;
      snp_wr.addr           = i_p3_req.addr[PA_W-1:LINE_OFFSET_W];
      snp_wr.qos            = i_p3_req.qos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= '{default: ST_FREE};
      replay_flag_r <= '0;
      rsv_valid_r   <= '0;
      owns_r        <= '0;
      fill_r        <= '0;
      fill_read_r   <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        entry_state_e state_nxt;

        state_nxt = state_r[index];

        // launch
        if (i_alloc_valid && (i_alloc_trk == trk_idx_t'(index))) begin
          state_nxt = ST_PIPE;
          replay_flag_r[index] <= 1'b0;
          rsv_valid_r[index]   <= 1'b0;
        end
        if (i_rpl_launch && (o_rpl_trk == trk_idx_t'(index))) state_nxt = ST_PIPE;

        // pass outcome
        if (pass_hit[index]) begin
          case (i_p3_dec.outcome)
            OUT_COMMIT: begin
              state_nxt = ST_ACTIVE;
              replay_flag_r[index] <= 1'b0;
              rsv_valid_r[index]   <= 1'b0;
              owns_r[index]        <= 1'b1;
              fill_r[index]        <= i_p3_dec.slc_fill;
              fill_read_r[index]   <= i_p3_dec.slc_fill && !i_p3_dec.steps[STEP_MEM_DATA];
            end
            OUT_WAIT: begin
              state_nxt = ST_WAITER;
              rsv_valid_r[index] <= 1'b0;
              owns_r[index]      <= 1'b1;
            end
            OUT_SCRUB: begin
              state_nxt = ST_REPLAY;
              replay_flag_r[index] <= 1'b1;
            end
            default: state_nxt = p3_park_missed ? ST_REPLAY : ST_PARKED;
          endcase
        end

        // victim tracker taken at P2
        if (victim_hit[index]) begin
          state_nxt = i_p3_victim_waits ? ST_VWAIT : ST_ACTIVE;
          owns_r[index] <= 1'b1;
        end
        if (unused_rsv_hit[index]) begin
          state_nxt = ST_ACTIVE;
          owns_r[index] <= 1'b0;
        end

        // hazard hand-over
        if (wake_hit[index]) begin
          if (state_nxt == ST_VWAIT) state_nxt = ST_ACTIVE;
          else if (state_nxt inside {ST_WAITER, ST_PIPE}) state_nxt = ST_REPLAY;
        end

        // resource wake-ups
        if (state_r[index] == ST_PARKED) begin
          if ((park_r[index] == PARK_WB && wb_wake) || (park_r[index] == PARK_SF_WAY && sf_way_wake)
              || (park_r[index] == PARK_ATOMIC && atomic_wake)) begin
            state_nxt = ST_REPLAY;
          end
          if (park_r[index] == PARK_TRACKER && free_to_list
              && (tracker_list_head == trk_idx_t'(index))) begin
            state_nxt = ST_REPLAY;
            rsv_valid_r[index] <= 1'b1;
          end
        end

        // finished
        if (free_fire && (free_idx == $clog2(N)'(index))) begin
          state_nxt = ST_FREE;
          owns_r[index] <= 1'b0;
        end

        state_r[index] <= state_nxt;
      end

      // the freed tracker is held for the parked pass
      if (free_to_list) begin
        state_r[free_idx]            <= ST_RESERVED;
        rsv_trk_r[tracker_list_head] <= trk_idx_t'(free_idx);
      end
      // a reserved tracker becomes a victim tracker at P3 like any other
    end
  end

  // Plan parameters and request copies. A unique read learns its grant from
  // the snoop result: UD when dirty data came back.
  always_ff @(posedge i_clk) begin
    if (i_snp_done_valid && plan_r[i_snp_done.trk].snp_mode == SNP_MODE_UNIQUE
        && i_snp_done.dirty_received) begin
      plan_r[i_snp_done.trk].cd_resp <= RESP_UC_PD;
    end
    // A fallback that found no data anywhere reads memory by DMT when the
    // plan allows it, so the read goes to the requester.
    if (i_snp_done_valid && plan_r[i_snp_done.trk].fallback_dmt
        && !plan_r[i_snp_done.trk].slc_way_valid && !i_snp_done.forwarded
        && !i_snp_done.data_received) begin
      plan_r[i_snp_done.trk].mem_rd_dmt <= 1'b1;
    end
    if (i_p3_valid) begin
      if (i_p3_dec.outcome == OUT_COMMIT) begin
        plan_r[i_p3_trk] <= i_p3_dec.plan;
      end
      if (rsv_return) begin
        plan_r[i_p3_rsv_trk] <= '0;
      end
      if (i_p3_dec.outcome == OUT_PARK) park_r[i_p3_trk] <= i_p3_dec.park;
      if (snp_wr_valid) begin
        snp_opcode_r[snp_wr_trk]                     <= snp_wr.opcode;
        snp_targets_r[snp_wr_trk]                    <= snp_wr.targets;
        snp_ret_to_src_r[$clog2(N)'(snp_wr_trk)]     <= snp_wr.ret_to_src;
        snp_do_not_goto_sd_r[$clog2(N)'(snp_wr_trk)] <= snp_wr.do_not_goto_sd;
      end
      if (i_p3_dec.outcome == OUT_COMMIT && i_p3_dec.victim) begin
        plan_r[i_p3_victim_trk]               <= '0;
        plan_r[i_p3_victim_trk].snp_mode      <= SNP_MODE_WRITEBACK;
        plan_r[i_p3_victim_trk].slc_way_valid <= i_p3_sfv_hit;
        plan_r[i_p3_victim_trk].slc_set       <= i_p3_slc_set;
        plan_r[i_p3_victim_trk].slc_way       <= i_p3_sfv_way;
        plan_r[i_p3_victim_trk].mem_wr_opcode <= REQ_WRITE_NO_SNP_FULL;
        plan_r[i_p3_victim_trk].internal      <= 1'b1;
      end
    end
  end

  // The request copy of a victim tracker is written in th_trk_store
  assign o_store_victim_valid = i_p3_valid && (i_p3_dec.outcome == OUT_COMMIT) && i_p3_dec.victim;
  assign o_store_victim_trk   = i_p3_victim_trk;
  assign o_store_victim_addr  = i_p3_victim_addr;

  logic unused_signals;
  assign unused_signals = ^{free_read_idx, free_data, free_data_next, rsp_fields_next,
                            dat_fields_next, mem_fields_next, slc_fields_next, snp_fields_next,
                            atomic_gnt, snp_wr.fwd_nid, snp_wr.fwd_txn_id,
                            tracker_list_full, tracker_list_count, free_internal,
                            i_slc_rd_poisoned};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> state_r[i_alloc_trk] == ST_FREE)
  else $error("tracker %0d allocated while in use", i_alloc_trk);

  a_event_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snp_done_valid |-> state_r[i_snp_done.trk] == ST_ACTIVE
                         && (steps[i_snp_done.trk][STEP_SNP_WAIT]
                             || (steps[i_snp_done.trk][STEP_STASH_WAIT]
                                 && !steps[i_snp_done.trk][STEP_STASH_SEND])))
  else $error("snoop result for tracker %0d that waits for none", i_snp_done.trk);

  a_atomic_exec_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_atomic_exec_valid && !i_atomic_exec_ready |=> o_atomic_exec_valid
                                                    && $stable(
      o_atomic_exec_trk
  ));

  a_snoop_write_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snp_wr_valid |-> !(i_p3_dec.victim && i_p3_dec.steps[STEP_STASH_SEND]));

  a_snoop_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snp_wr_valid |-> !snp_wr.forward && (snp_wr.trk == snp_wr_trk)
                     && (!i_p3_dec.victim || ((snp_wr.addr == i_p3_victim_addr)
                                              && (snp_wr.qos == SLICE_FLOW_QOS))))
  else $error("deferred snoop of tracker %0d differs from its request copy", snp_wr_trk);

  a_mem_write_full_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_cmd_valid && mem_is_slice_write |-> dbuf_full_r[mem_idx] == i_dbuf_full[mem_idx])
  else $error("line buffer of tracker %0d changed under its downstream write", mem_idx);

  a_tracker_list_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tracker_list_push |-> !tracker_list_full);
`endif

endmodule
