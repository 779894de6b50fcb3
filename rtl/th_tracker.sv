// =============================================================================
// th_tracker.sv : main pipeline, tracker entries, flow plans and schedulers
// =============================================================================

module th_tracker
  import th_pkg::*;
  import th_trk_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS      = FULL_NUM_TRACKERS,
    parameter int unsigned INTERNAL_TRACKERS = FULL_INTERNAL_TRACKERS,
    parameter int unsigned WB_ENTRIES        = FULL_WB_ENTRIES,
    parameter int unsigned SF_SETS           = FULL_SF_SETS,
    parameter int unsigned SLC_SETS          = FULL_SLC_SETS
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input node_id_t i_home_nid,
    input cfg_t     i_cfg,
    input logic     i_init_done,

    // ---- P0 candidates
    input  logic             i_req_valid,
    input  trk_idx_t         i_req_trk,
    input  req_flit_t        i_req,
    output logic             o_req_ready,
    input  logic             i_maint_valid,
    input  maint_op_e        i_maint_op,
    input  logic      [10:0] i_maint_set,
    input  way_t             i_maint_way,
    output logic             o_maint_ready,
    output logic             o_maint_done,

    // ---- tracker pool
    output logic     o_trk_free_valid,
    output trk_idx_t o_trk_free,
    input  logic     i_int_avail,
    input  trk_idx_t i_int_trk,
    output logic     o_int_take,

    // ---- th_sf
    output logic                       o_sf_p0_valid,
    output line_addr_t                 o_sf_p0_addr,
    input  logic       [TAG_BANKS-1:0] i_sf_p0_bank_block,
    input  logic       [TAG_BANKS-1:0] i_sf_wbuf_valid,
    input  line_addr_t [TAG_BANKS-1:0] i_sf_wbuf_addr,
    input  logic                       i_sf_p2_hit,
    input  way_t                       i_sf_p2_hit_way,
    input  presence_t                  i_sf_p2_presence,
    input  logic                       i_sf_p2_owner_valid,
    input  cluster_t                   i_sf_p2_owner,
    input  logic                       i_sf_p2_err_single,
    input  logic                       i_sf_p2_err_double,
    input  logic                       i_sf_p2_alloc_avail,
    input  way_t                       i_sf_p2_alloc_way,
    input  logic                       i_sf_p2_victim_valid,
    input  line_addr_t                 i_sf_p2_victim_addr,
    input  presence_t                  i_sf_p2_victim_presence,
    input  logic                       i_sf_p2_victim_owner_valid,
    input  cluster_t                   i_sf_p2_victim_owner,
    output logic                       o_sf_p3_valid,
    output logic                       o_sf_p3_write,
    output logic                       o_sf_p3_scrub,
    output way_t                       o_sf_p3_way,
    output logic                       o_sf_p3_entry_valid,
    output presence_t                  o_sf_p3_presence,
    output logic                       o_sf_p3_owner_valid,
    output cluster_t                   o_sf_p3_owner,

    // ---- th_slc tags
    output logic                       o_slc_p0_valid,
    output line_addr_t                 o_slc_p0_addr,
    input  logic       [TAG_BANKS-1:0] i_slc_p0_bank_block,
    input  logic       [TAG_BANKS-1:0] i_slc_wbuf_valid,
    input  line_addr_t [TAG_BANKS-1:0] i_slc_wbuf_addr,
    input  logic                       i_slc_wbuf_spare_valid,
    input  line_addr_t                 i_slc_wbuf_spare_addr,
    input  logic                       i_slc_p0_data_block,
    input  logic                       i_slc_p2_hit,
    input  way_t                       i_slc_p2_hit_way,
    input  logic                       i_slc_p2_hit_dirty,
    input  logic                       i_slc_p2_err_single,
    input  logic                       i_slc_p2_err_double,
    output pgroup_t                    o_slc_p1_pgroup,
    input  logic                       i_slc_p2_alloc_avail,
    input  way_t                       i_slc_p2_alloc_way,
    input  logic                       i_slc_p2_victim_valid,
    input  logic                       i_slc_p2_victim_dirty,
    input  line_addr_t                 i_slc_p2_victim_addr,
    input  logic                       i_slc_p3_sfv_hit,
    input  way_t                       i_slc_p3_sfv_way,
    input  logic                       i_slc_p3_sfv_dirty,
    output logic                       o_slc_p3_valid,
    output logic                       o_slc_p3_fill,
    output logic                       o_slc_p3_set_dirty,
    output logic                       o_slc_p3_invalidate,
    output logic                       o_slc_p3_touch,
    output logic                       o_slc_p3_scrub,
    output way_t                       o_slc_p3_way,
    output logic                       o_slc_p3_dirty,
    output logic                       o_slc_p3_sfv_set_dirty,
    output logic                       o_slc_p3_clean,
    output way_t                       o_slc_p2_read_way,
    input  logic                       i_slc_p2_read_valid,
    input  logic                       i_slc_p2_read_dirty,
    input  line_addr_t                 i_slc_p2_read_addr,

    // ---- th_slc data
    output logic          o_slc_p3_data_valid,
    output slc_data_cmd_t o_slc_p3_data_cmd,
    output logic          o_slc_sched_data_valid,
    output slc_data_cmd_t o_slc_sched_data_cmd,
    output line_addr_t    o_slc_sched_data_addr,
    input  logic          i_slc_sched_data_ready,
    input  logic          i_slc_rd_valid,          // SLC data landed in a line buffer
    input  logic          i_slc_rd_to_wb,
    input  trk_idx_t      i_slc_rd_trk,
    input  line_poison_t  i_slc_rd_poison,
    input  logic          i_slc_wr_done_valid,
    input  trk_idx_t      i_slc_wr_done_trk,

    // ---- th_hazard
    output logic                      o_hz_p0_valid,
    output line_addr_t                o_hz_p0_addr,
    output trk_idx_t                  o_hz_p0_trk,
    output logic                      o_hz_p0_maint,
    input  logic       [SLC_WAYS-1:0] i_hz_p2_slc_lock,
    input  logic                      i_hz_p2_match,
    input  hz_idx_t                   i_hz_p2_tail,
    input  logic                      i_hz_p2_own,
    input  logic                      i_hz_p2_own_slc_way_valid,
    input  way_t                      i_hz_p2_own_slc_way,
    output logic                      o_hz_p2_victim_valid,
    output line_addr_t                o_hz_p2_victim_addr,
    output logic                      o_hz_p3_valid,
    output logic                      o_hz_p3_insert,
    output logic                      o_hz_p3_waiter,
    output trk_idx_t                  o_hz_p3_trk,
    output line_addr_t                o_hz_p3_addr,
    output logic                      o_hz_p3_sf_way_valid,
    output way_t                      o_hz_p3_sf_way,
    output logic                      o_hz_p3_slc_way_valid,
    output way_t                      o_hz_p3_slc_way,
    output logic                      o_hz_p3_victim_valid,
    output trk_idx_t                  o_hz_p3_victim_trk,
    output logic                      o_hz_p3_victim_slc_way_valid,
    output way_t                      o_hz_p3_victim_slc_way,
    input  logic                      i_hz_p3_victim_waits,
    output logic                      o_hz_p3_wb_valid,
    output wb_idx_t                   o_hz_p3_wb,
    output line_addr_t                o_hz_p3_wb_addr,
    output logic                      o_hz_p3_wb_on_victim,
    output logic                      o_hz_p3_wb_slc_way_valid,
    output way_t                      o_hz_p3_wb_slc_way,
    output logic                      o_hz_trk_release_valid,
    output trk_idx_t                  o_hz_trk_release,
    input  logic       [         1:0] i_hz_wake_valid,
    input  trk_idx_t   [         1:0] i_hz_wake_trk,
    input  logic                      i_hz_wb_release_valid,

    // ---- th_excl
    output logic       o_excl_p1_valid,
    output line_addr_t o_excl_p1_addr,
    output node_id_t   o_excl_p1_src,
    output lpid_t      o_excl_p1_lpid,
    output logic       o_excl_p2_excl,
    output logic       o_excl_p2_snoopable,
    input  logic       i_excl_p2_pass,
    output logic       o_excl_p3_valid,
    output logic       o_excl_p3_excl_load,
    output logic       o_excl_p3_write,
    output line_addr_t o_excl_p3_addr,
    output lpid_t      o_excl_p3_lpid,
    output logic       o_excl_p3_copy_back,
    output trk_idx_t   o_excl_p3_trk,

    // ---- th_snoop
    output logic      o_snp_cmd_valid,
    output snp_cmd_t  o_snp_cmd,
    input  logic      i_snp_done_valid,
    input  snp_done_t i_snp_done,

    // ---- th_mem
    output logic                           o_mem_cmd_valid,
    output mem_cmd_t                       o_mem_cmd,
    input  logic                           i_mem_cmd_ready,
    input  logic                           i_mem_wb_avail,
    input  wb_idx_t                        i_mem_wb_idx,
    output logic                           o_mem_wb_take,
    output line_addr_t                     o_mem_wb_addr,
    output logic                           o_mem_wb_maint,
    input  logic                           i_mem_wb_maint_done,
    input  logic       [MEM_EVT_PORTS-1:0] i_mem_evt_valid,
    input  mem_evt_t   [MEM_EVT_PORTS-1:0] i_mem_evt,
    input  logic                           i_mem_req_left_valid,
    input  trk_idx_t                       i_mem_req_left_trk,

    // ---- th_dbuf control
    output logic                        o_dbuf_clear_valid,
    output trk_idx_t                    o_dbuf_clear_trk,
    output logic                        o_dbuf_zero_valid,
    output trk_idx_t                    o_dbuf_zero_trk,
    input  logic     [NUM_TRACKERS-1:0] i_dbuf_full,

    // ---- th_atomic
    input  logic              i_atomic_slot_avail,
    output logic              o_atomic_alloc_valid,
    output trk_idx_t          o_atomic_alloc_trk,
    output req_opcode_e       o_atomic_alloc_opcode,
    output req_size_e         o_atomic_alloc_size,
    output logic        [5:0] o_atomic_alloc_offset,
    output logic              o_atomic_exec_valid,
    output trk_idx_t          o_atomic_exec_trk,
    input  logic              i_atomic_exec_ready,
    input  logic              i_atomic_done_valid,
    input  trk_idx_t          i_atomic_done_trk,

    // ---- inbound events from the routers
    input logic     i_comp_ack_valid,  // CompAck on rx_rsp, txn_id = tracker
    input trk_idx_t i_comp_ack_trk,
    input logic     i_wdat_valid,      // write data or WriteDataCancel on rx_dat
    input dat_evt_t i_wdat,

    // ---- tx_rsp and tx_dat
    output logic      o_rsp_valid,
    output rsp_flit_t o_rsp,
    input  logic      i_rsp_ready,
    output logic      o_dat_valid,
    output dat_hdr_t  o_dat_hdr,
    input  logic      i_dat_ready,
    input  logic      i_dat_sent_valid,
    input  logic      i_dat_sent_mem,
    input  dat_hdr_t  i_dat_sent_hdr,

    input  logic     [1:0] i_dbuf_err_valid,
    output err_evt_t [1:0] o_dbuf_err,

    // ---- request copy store (th_trk_store)
    output logic             o_store_victim_valid,
    output trk_idx_t         o_store_victim_trk,
    output line_addr_t       o_store_victim_addr,
    output trk_idx_t         o_store_rpl_trk,
    input  req_flit_t        i_store_rpl_req,
    output trk_idx_t         o_store_rsp_trk,
    input  node_id_t         i_store_rsp_src_id,
    input  txn_id_t          i_store_rsp_txn_id,
    input  qos_t             i_store_rsp_qos,
    output trk_idx_t         o_store_dat_trk,
    input  node_id_t         i_store_dat_src_id,
    input  txn_id_t          i_store_dat_txn_id,
    input  qos_t             i_store_dat_qos,
    output trk_idx_t         o_store_mem_trk,
    input  line_addr_t       i_store_mem_addr,
    input  node_id_t         i_store_mem_src_id,
    input  txn_id_t          i_store_mem_txn_id,
    input  qos_t             i_store_mem_qos,
    input  logic             i_store_mem_exp_comp_ack,
    output trk_idx_t         o_store_slc_trk,
    input  line_addr_t       i_store_slc_addr,
    output trk_idx_t         o_store_snp_trk,
    input  line_addr_t       i_store_snp_addr,
    input  qos_t             i_store_snp_qos,
    input  node_id_t         i_store_snp_src_id,
    input  txn_id_t          i_store_snp_txn_id,
    input  line_addr_t       i_store_err_addr,
    input  node_id_t         i_store_err_src_id,
    input  line_addr_t [1:0] i_store_dbuf_err_addr,

    output err_evt_t o_err,
    output err_evt_t o_err_cancel,
    output logic     o_cnt_slc_hit,
    output logic     o_cnt_slc_miss,
    output logic     o_cnt_sf_victim
);

  localparam int unsigned SLC_SET_W = $clog2(SLC_SETS);

  // ---------------------------------------------------------------------------
  // Pass registers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic      valid;
    logic      maint;
    trk_idx_t  trk;
    req_flit_t req;
    logic      replay_flag;
    logic      rsv_valid;
    trk_idx_t  rsv_trk;
  } pass_t;

  pass_t      p0;
  pass_t      p1_r;
  pass_t      p2_r;
  pass_t      p3_r;
  decision_t  dec_p2;
  decision_t  dec_p3_r;
  trk_idx_t   victim_trk_p2;
  trk_idx_t   victim_trk_p3_r;
  line_addr_t victim_addr_p3_r;
  logic       int_take_p2;
  logic       int_take_p3_r;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_addr_t line_of(req_flit_t req);
    return req.addr[PA_W-1:LINE_OFFSET_W];
  endfunction

  // SLC set index zero-extended to the data command's set field
  function automatic logic [10:0] slc_set_field(line_addr_t addr);
    logic [10:0] field;
    field                = '0;
    field[SLC_SET_W-1:0] = addr[SLC_SET_W-1:0];
    return field;
  endfunction

  function automatic logic [SLC_SET_W-1:0] slc_set_of(line_addr_t addr);
    return addr[SLC_SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Tracker table
  // ---------------------------------------------------------------------------

  logic                       rpl_valid;
  trk_idx_t                   rpl_trk;
  req_flit_t                  rpl_req;
  logic                       rpl_replay_flag;
  logic                       rpl_rsv_valid;
  trk_idx_t                   rpl_rsv_trk;
  logic                       launch_ing;
  logic                       launch_rpl;
  logic                       park_tracker_busy;
  logic                       park_wb_busy;
  logic                       snoop_deferred;
  logic                       table_snp_valid;
  snp_cmd_t                   table_snp;
  logic                       table_snp_ready;
  logic                       release_valid;
  trk_idx_t                   release_trk;
  logic                       p3_commit;
  logic                       p3_snoop;

  // ---------------------------------------------------------------------------
  // Set/way maintenance command
  // ---------------------------------------------------------------------------

  maint_op_e                  maint_op_r;
  logic       [SLC_SET_W-1:0] maint_set_r;
  way_t                       maint_way_r;
  logic                       maint_ready;
  logic                       maint_replay_r;
  logic                       maint_hold_r;
  line_addr_t                 maint_hold_addr_r;
  logic                       maint_wb_first;
  logic                       maint_p3;
  logic                       launch_maint;

  assign maint_p3 = p3_r.valid && p3_r.maint;

  th_trk_maint #(
      .SLC_SETS(SLC_SETS)
  ) u_maint (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_maint_valid(i_maint_valid),
      .i_maint_op   (i_maint_op),
      .i_maint_set  (i_maint_set[SLC_SET_W-1:0]),
      .i_maint_way  (i_maint_way),
      .o_maint_ready(o_maint_ready),
      .o_maint_done (o_maint_done),
      .i_launch     (launch_maint),
      .i_p3_valid   (maint_p3),
      .i_p3_outcome (dec_p3_r.outcome),
      .i_p3_wb_take (dec_p3_r.wb_take),
      .i_release    (release_valid || i_hz_wb_release_valid),
      .i_p2_way_addr(i_slc_p2_read_addr),
      .i_wb_done    (i_mem_wb_maint_done),
      .o_ready      (maint_ready),
      .o_replay     (maint_replay_r),
      .o_op         (maint_op_r),
      .o_set        (maint_set_r),
      .o_way        (maint_way_r),
      .o_hold       (maint_hold_r),
      .o_hold_addr  (maint_hold_addr_r),
      .o_wb_first   (maint_wb_first)
  );

  // ---------------------------------------------------------------------------
  // P0: candidate choice and same-set interlock
  // ---------------------------------------------------------------------------

  logic                       head_valid_r;
  trk_idx_t                   head_trk_r;
  req_flit_t                  head_req_r;
  logic                       head_block_r;
  logic                       rpl_block_r;
  logic                       maint_block_r;
  logic                       ing_held;
  logic                       ing_ok;
  logic                       rpl_ok;
  logic                       launch_go;
  logic                       accept;
  logic                       last_ing_r;
  line_addr_t                 maint_addr;
  req_flit_t                  rpl_req_next;

  // A bank may be blocked in the next cycle while the pass now in P2, which
  // will be in P3, falls in it and its write buffer holds or takes a row.
  logic       [TAG_BANKS-1:0] bank_busy_next;
  logic       [          1:0] p2_bank;
  logic       [          1:0] p3_bank;

  assign p2_bank = p2_r.req.addr[LINE_OFFSET_W+:2];
  assign p3_bank = p3_r.req.addr[LINE_OFFSET_W+:2];

  always_comb begin
    for (int bank_index = 0; bank_index < TAG_BANKS; bank_index++) begin
      bank_busy_next[bank_index] = p2_r.valid && (p2_bank == 2'(bank_index))
          && (i_sf_wbuf_valid[bank_index] || i_slc_wbuf_valid[bank_index]
              || (i_slc_wbuf_spare_valid && (i_slc_wbuf_spare_addr[1:0] == 2'(bank_index)))
              || (p3_r.valid && (p3_bank == 2'(bank_index))));
    end
  end

  // Set compare against the pipeline and the tag write buffers of the next
  // cycle, made a cycle ahead so that P0 chooses from flops. P1 to P3 of the
  // next cycle are P0 to P2 of this one. A write buffer row of the next cycle
  // is one held now or the P3 commit of this cycle, and a bank is blocked
  // only while P3 writes it, so both are taken as held whenever they may be.
  function automatic logic blocked_next(line_addr_t addr);
    logic                 hit;
    logic [SLC_SET_W-1:0] set;
    logic [          1:0] bank;
    set  = slc_set_of(addr);
    bank = addr[1:0];
    hit  = 1'b0;
    if (p0.valid && slc_set_of(line_of(p0.req)) == set) hit = 1'b1;
    if (p1_r.valid && slc_set_of(line_of(p1_r.req)) == set) hit = 1'b1;
    if (p2_r.valid && slc_set_of(line_of(p2_r.req)) == set) hit = 1'b1;
    if (p3_r.valid && slc_set_of(line_of(p3_r.req)) == set) hit = 1'b1;
    for (int bank_index = 0; bank_index < TAG_BANKS; bank_index++) begin
      if (i_sf_wbuf_valid[bank_index] && slc_set_of(i_sf_wbuf_addr[bank_index]) == set) hit = 1'b1;
      if (i_slc_wbuf_valid[bank_index] && slc_set_of(i_slc_wbuf_addr[bank_index]) == set)
        hit = 1'b1;
    end
    if (i_slc_wbuf_spare_valid && slc_set_of(i_slc_wbuf_spare_addr) == set) hit = 1'b1;
    if (bank_busy_next[bank]) hit = 1'b1;
    return hit;
  endfunction

  assign maint_addr = line_addr_t'(maint_set_r);

  // Ingress head
  // Requests from th_ingress wait in two registered slots, the head and the
  // one behind it, so o_req_ready comes from a flop and the head's set
  // compare is made as the head is filled. This adds one cycle to every
  // request.
  logic      back_valid_r;
  trk_idx_t  back_trk_r;
  req_flit_t back_req_r;
  logic      head_from_back;
  logic      head_from_input;
  logic      back_from_input;
  req_flit_t head_req_next;

  assign accept          = i_req_valid && !back_valid_r;
  assign head_from_back  = launch_ing && back_valid_r;
  assign head_from_input = accept && (!head_valid_r || launch_ing);
  assign back_from_input = accept && head_valid_r && !launch_ing;
  assign head_req_next   = head_from_back ? back_req_r : (head_from_input ? i_req : head_req_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
      back_valid_r <= 1'b0;
    end else begin
      head_valid_r <= head_from_back || head_from_input || (head_valid_r && !launch_ing);
      back_valid_r <= back_from_input || (back_valid_r && !launch_ing);
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_from_back) begin
      head_trk_r <= back_trk_r;
      head_req_r <= back_req_r;
    end else if (head_from_input) begin
      head_trk_r <= i_req_trk;
      head_req_r <= i_req;
    end
    if (back_from_input) begin
      back_trk_r <= i_req_trk;
      back_req_r <= i_req;
    end
  end

  // Candidate blocks for the next cycle
  always_ff @(posedge i_clk) begin
    head_block_r <= blocked_next(line_of(head_req_next));
    rpl_block_r <= blocked_next(line_of(rpl_req_next));
    maint_block_r <= blocked_next(
        o_maint_ready ? line_addr_t'(i_maint_set[SLC_SET_W-1:0]) : maint_addr
    );
  end

  // A maintenance command goes first. It launches at most once per pass
  // result, so it cannot hold the pipeline. The ingress head gets at least
  // every other launch of the rest while it waits.
  logic      maint_first;
  req_flit_t maint_req;

  assign maint_first = maint_ready && !maint_block_r;
  assign ing_held    = maint_hold_r && (line_of(head_req_r) == maint_hold_addr_r);
  assign ing_ok      = head_valid_r && !head_block_r && !ing_held;
  assign rpl_ok      = rpl_valid && !rpl_block_r;

  always_comb begin
    maint_req        = '0;
    maint_req.addr   = {maint_addr, LINE_OFFSET_W'(0)};
    maint_req.src_id = i_home_nid;
    maint_req.qos    = SLICE_FLOW_QOS;
  end

  // The data command queue and initialization hold every candidate alike,
  // so they gate the launch after the choice and never the P0 address.
  logic choose_rpl;
  logic choose_ing;

  assign launch_go    = i_init_done && !i_slc_p0_data_block;
  assign choose_rpl   = !maint_first && rpl_ok && (last_ing_r || !ing_ok);
  assign choose_ing   = !maint_first && !choose_rpl && ing_ok;
  assign launch_maint = launch_go && maint_first;
  assign launch_rpl   = launch_go && choose_rpl;
  assign launch_ing   = launch_go && choose_ing;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) last_ing_r <= 1'b0;
    else if (launch_ing || launch_rpl) last_ing_r <= launch_ing;
  end

  always_comb begin
    p0             = '0;
    p0.valid       = launch_ing || launch_rpl || launch_maint;
    p0.maint       = launch_maint;
    p0.trk         = choose_ing ? head_trk_r : (maint_first ? '0 : rpl_trk);
    p0.req         = choose_ing ? head_req_r : (maint_first ? maint_req : rpl_req);
    p0.replay_flag = launch_rpl ? rpl_replay_flag : (launch_maint && maint_replay_r);
    p0.rsv_valid   = launch_rpl && rpl_rsv_valid;
    p0.rsv_trk     = rpl_rsv_trk;
  end

  assign o_req_ready    = accept;
  assign o_sf_p0_valid  = p0.valid;
  assign o_sf_p0_addr   = line_of(p0.req);
  assign o_slc_p0_valid = p0.valid;
  assign o_slc_p0_addr  = line_of(p0.req);

  // ---------------------------------------------------------------------------
  // P1
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_r.valid <= 1'b0;
      p2_r.valid <= 1'b0;
      p3_r.valid <= 1'b0;
      p1_r.maint <= 1'b0;
      p2_r.maint <= 1'b0;
      p3_r.maint <= 1'b0;
    end else begin
      p1_r.valid <= p0.valid;
      p2_r.valid <= p1_r.valid;
      p3_r.valid <= p2_r.valid;
      p1_r.maint <= p0.maint;
      p2_r.maint <= p1_r.maint;
      p3_r.maint <= p2_r.maint;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_r.trk         <= p0.trk;
    p1_r.req         <= p0.req;
    p1_r.replay_flag <= p0.replay_flag;
    p1_r.rsv_valid   <= p0.rsv_valid;
    p1_r.rsv_trk     <= p0.rsv_trk;
    p2_r.trk         <= p1_r.trk;
    p2_r.req         <= p1_r.req;
    p2_r.replay_flag <= p1_r.replay_flag;
    p2_r.rsv_valid   <= p1_r.rsv_valid;
    p2_r.rsv_trk     <= p1_r.rsv_trk;
    p3_r.trk         <= p2_r.trk;
    p3_r.req         <= p2_r.req;
    p3_r.replay_flag <= p2_r.replay_flag;
    p3_r.rsv_valid   <= p2_r.rsv_valid;
    p3_r.rsv_trk     <= p2_r.rsv_trk;
  end

  assign o_hz_p0_valid = p0.valid;
  assign o_hz_p0_addr = line_of(p0.req);
  assign o_hz_p0_trk = p0.trk;
  assign o_hz_p0_maint = p0.maint;
  assign o_excl_p1_valid = p1_r.valid && !p1_r.maint;
  assign o_excl_p1_addr = line_of(p1_r.req);
  assign o_excl_p1_src = p1_r.req.src_id;
  assign o_excl_p1_lpid = p1_r.req.lpid;

  // ---------------------------------------------------------------------------
  // P2: decision
  // ---------------------------------------------------------------------------

  assign o_slc_p1_pgroup = p1_r.req.pgroup;
  assign o_excl_p2_excl = p2_r.valid && p2_r.req.excl;
  // SnpAttr is not used: the opcode says which monitor decides.
  assign o_excl_p2_snoopable   = !(p2_r.req.opcode inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_FULL,
                                                           REQ_WRITE_NO_SNP_PTL});

  logic int_take_dec;

  th_trk_decide #(
      .SF_SETS (SF_SETS),
      .SLC_SETS(SLC_SETS)
  ) u_decide (
      .i_home_nid          (i_home_nid),
      .i_trk               (p2_r.trk),
      .i_req               (p2_r.req),
      .i_replay_flag       (p2_r.replay_flag),
      .i_rsv_valid         (p2_r.rsv_valid),
      .i_rsv_trk           (p2_r.rsv_trk),
      .i_cfg               (i_cfg),
      .i_sf_hit            (i_sf_p2_hit),
      .i_sf_hit_way        (i_sf_p2_hit_way),
      .i_sf_presence       (i_sf_p2_presence),
      .i_sf_owner_valid    (i_sf_p2_owner_valid),
      .i_sf_owner          (i_sf_p2_owner),
      .i_sf_err            (i_sf_p2_err_single || i_sf_p2_err_double),
      .i_sf_alloc_avail    (i_sf_p2_alloc_avail),
      .i_sf_alloc_way      (i_sf_p2_alloc_way),
      .i_sf_victim_valid   (i_sf_p2_victim_valid),
      .i_sf_victim_addr    (i_sf_p2_victim_addr),
      .i_sf_victim_presence(i_sf_p2_victim_presence),
      .i_slc_hit           (i_slc_p2_hit),
      .i_slc_hit_way       (i_slc_p2_hit_way),
      .i_slc_hit_dirty     (i_slc_p2_hit_dirty),
      .i_slc_err           (i_slc_p2_err_single || i_slc_p2_err_double),
      .i_slc_alloc_avail   (i_slc_p2_alloc_avail),
      .i_slc_alloc_way     (i_slc_p2_alloc_way),
      .i_slc_victim_valid  (i_slc_p2_victim_valid),
      .i_slc_victim_dirty  (i_slc_p2_victim_dirty),
      .i_slc_victim_addr   (i_slc_p2_victim_addr),
      .i_hz_match          (i_hz_p2_match),
      .i_hz_own            (i_hz_p2_own),
      .i_excl_pass         (i_excl_p2_pass),
      .i_atomic_slot_avail (i_atomic_slot_avail),
      .i_int_avail         (i_int_avail && !int_take_p3_r),
      .i_int_trk           (i_int_trk),
      .i_tracker_list_busy (park_tracker_busy),
      .i_wb_avail          (i_mem_wb_avail && (p2_r.maint || !maint_wb_first)),
      .i_wb_list_busy      (park_wb_busy && !p2_r.maint),
      .i_maint             (p2_r.maint),
      .i_maint_op          (maint_op_r),
      .i_maint_way         (maint_way_r),
      .i_maint_way_valid   (i_slc_p2_read_valid),
      .i_maint_way_dirty   (i_slc_p2_read_dirty),
      .i_maint_way_addr    (i_slc_p2_read_addr),
      .i_maint_way_locked  (i_hz_p2_slc_lock[maint_way_r]),
      .o_dec               (dec_p2),
      .o_int_take          (int_take_dec),
      .o_victim_trk        (victim_trk_p2)
  );

  assign int_take_p2 = p2_r.valid && !p2_r.maint && (dec_p2.outcome == OUT_COMMIT) && int_take_dec;
  assign o_slc_p2_read_way = maint_way_r;

  // The internal tracker is taken from th_ingress at P3, from a flop, as the
  // decision is too late for th_ingress at P2. Its candidate does not move
  // until the take, so the pass behind it sees no candidate for that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) int_take_p3_r <= 1'b0;
    else int_take_p3_r <= int_take_p2;
  end

  assign o_int_take = int_take_p3_r;

  // th_hazard compares every pass that finds an SF victim, taken or not, and
  // uses the result only with the P3 victim valid, so the decision stays off
  // this path.
  assign o_hz_p2_victim_valid = p2_r.valid && i_sf_p2_victim_valid;
  assign o_hz_p2_victim_addr = i_sf_p2_victim_addr;

  // ---------------------------------------------------------------------------
  // P3: commit
  // ---------------------------------------------------------------------------

  logic p3_own_r;
  logic wb_on_victim_p3_r;

  always_ff @(posedge i_clk) begin
    p3_own_r          <= i_hz_p2_own;
    dec_p3_r          <= dec_p2;
    victim_trk_p3_r   <= victim_trk_p2;
    victim_addr_p3_r  <= i_sf_p2_victim_addr;
    wb_on_victim_p3_r <= dec_p2.wb_addr == i_sf_p2_victim_addr;
  end

  logic p3_scrub;
  logic p3_wait;
  logic p3_request;
  logic [10:0] p3_slc_set;

  assign p3_commit = p3_r.valid && (dec_p3_r.outcome == OUT_COMMIT);
  assign p3_scrub = p3_r.valid && (dec_p3_r.outcome == OUT_SCRUB);
  assign p3_wait = p3_r.valid && !p3_r.maint && (dec_p3_r.outcome == OUT_WAIT);
  assign p3_request = p3_commit && !p3_r.maint;
  assign p3_slc_set = slc_set_field(line_of(p3_r.req));

  // snoop filter
  assign o_sf_p3_valid = p3_commit || p3_scrub;
  assign o_sf_p3_write = p3_commit && dec_p3_r.sf_write;
  assign o_sf_p3_scrub = p3_scrub;
  assign o_sf_p3_way = dec_p3_r.sf_way;
  assign o_sf_p3_entry_valid = dec_p3_r.sf_entry_valid;
  assign o_sf_p3_presence = dec_p3_r.sf_presence;
  assign o_sf_p3_owner_valid = dec_p3_r.sf_owner_valid;
  assign o_sf_p3_owner = dec_p3_r.sf_owner;

  // SLC tags
  assign o_slc_p3_valid = p3_commit || p3_scrub;
  assign o_slc_p3_fill = p3_commit && dec_p3_r.slc_fill;
  assign o_slc_p3_set_dirty = p3_commit && dec_p3_r.slc_set_dirty;
  assign o_slc_p3_invalidate = p3_commit && dec_p3_r.slc_invalidate;
  assign o_slc_p3_touch = p3_commit && dec_p3_r.slc_touch;
  assign o_slc_p3_scrub = p3_scrub;
  assign o_slc_p3_way = dec_p3_r.slc_way;
  assign o_slc_p3_dirty = dec_p3_r.slc_dirty;
  assign o_slc_p3_sfv_set_dirty = p3_commit && dec_p3_r.slc_sfv_set_dirty && i_slc_p3_sfv_hit;
  // a maintenance write-back that keeps the way leaves it clean
  assign o_slc_p3_clean = p3_commit && p3_r.maint && dec_p3_r.wb_take && !dec_p3_r.slc_invalidate;

  // SLC data read of a hit line, or of a dirty victim into the write-back pool
  always_comb begin
    o_slc_p3_data_valid     = p3_commit && (dec_p3_r.slc_read || dec_p3_r.wb_take);
    o_slc_p3_data_cmd       = '0;
    o_slc_p3_data_cmd.write = 1'b0;
    o_slc_p3_data_cmd.to_wb = dec_p3_r.wb_take;
    o_slc_p3_data_cmd.trk   = p3_r.trk;
    o_slc_p3_data_cmd.wb    = i_mem_wb_idx;
    o_slc_p3_data_cmd.set   = p3_slc_set;
    o_slc_p3_data_cmd.way   = dec_p3_r.wb_take ? dec_p3_r.wb_way : dec_p3_r.slc_way;
  end

  // hazard table
  assign o_hz_p3_valid                = p3_request || p3_wait;
  assign o_hz_p3_insert               = p3_wait || (p3_request && !p3_own_r);
  assign o_hz_p3_waiter               = p3_wait;
  assign o_hz_p3_trk                  = p3_r.trk;
  assign o_hz_p3_addr                 = line_of(p3_r.req);
  assign o_hz_p3_sf_way_valid         = dec_p3_r.rec_sf_valid;
  assign o_hz_p3_sf_way               = dec_p3_r.rec_sf_way;
  assign o_hz_p3_slc_way_valid        = dec_p3_r.rec_slc_valid;
  assign o_hz_p3_slc_way              = dec_p3_r.rec_slc_way;
  assign o_hz_p3_victim_valid         = p3_commit && dec_p3_r.victim;
  assign o_hz_p3_victim_trk           = victim_trk_p3_r;
  assign o_hz_p3_victim_slc_way_valid = i_slc_p3_sfv_hit;
  assign o_hz_p3_victim_slc_way       = i_slc_p3_sfv_way;
  assign o_hz_p3_wb_valid             = p3_commit && dec_p3_r.wb_take;
  assign o_hz_p3_wb                   = i_mem_wb_idx;
  assign o_hz_p3_wb_addr              = dec_p3_r.wb_addr;
  assign o_hz_p3_wb_on_victim         = wb_on_victim_p3_r;
  // A set/way clean keeps its line in the way, so its write-back entry locks
  // the way like any owner until the write has left.
  assign o_hz_p3_wb_slc_way_valid     = p3_r.maint && !dec_p3_r.slc_invalidate;
  assign o_hz_p3_wb_slc_way           = dec_p3_r.wb_way;
  assign o_hz_trk_release_valid       = release_valid;
  assign o_hz_trk_release             = release_trk;

  // write-back pool
  assign o_mem_wb_take                = p3_commit && dec_p3_r.wb_take;
  assign o_mem_wb_addr                = dec_p3_r.wb_addr;
  assign o_mem_wb_maint               = p3_r.maint;

  // exclusive monitor
  assign o_excl_p3_valid              = p3_request;
  assign o_excl_p3_excl_load          = p3_request && dec_p3_r.excl_load;
  assign o_excl_p3_write              = p3_request && dec_p3_r.excl_write;
  assign o_excl_p3_copy_back          = p3_request && dec_p3_r.excl_copy_back;
  assign o_excl_p3_trk                = p3_r.trk;
  assign o_excl_p3_addr               = line_of(p3_r.req);
  assign o_excl_p3_lpid               = p3_r.req.lpid;

  // snoops: P3 first, deferred victim snoops when P3 plans none
  // The choice looks at the planned P3 snoop only, because th_hazard's late
  // victim wait would otherwise select the snoop command. A cycle whose P3
  // snoop is deferred therefore sends none.
  logic p3_snoop_planned;

  assign p3_snoop_planned      = p3_commit && dec_p3_r.snoop;
  assign p3_snoop              = p3_snoop_planned && !snoop_deferred;
  assign table_snp_ready       = !p3_snoop_planned;
  assign o_snp_cmd_valid       = p3_snoop || (table_snp_valid && !p3_snoop_planned);
  assign o_snp_cmd             = p3_snoop_planned ? dec_p3_r.snp : table_snp;

  // atomic slot
  assign o_atomic_alloc_valid  = p3_commit && dec_p3_r.atomic_alloc;
  assign o_atomic_alloc_trk    = p3_r.trk;
  assign o_atomic_alloc_opcode = p3_r.req.opcode;
  assign o_atomic_alloc_size   = p3_r.req.size;
  assign o_atomic_alloc_offset = p3_r.req.addr[LINE_OFFSET_W-1:0];

  // line buffers
  assign o_dbuf_zero_valid     = p3_commit && dec_p3_r.zero_fill;
  assign o_dbuf_zero_trk       = p3_r.trk;

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------

  logic free_valid;
  trk_idx_t free_trk;

  th_trk_table #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_table (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_home_nid              (i_home_nid),
      .i_alloc_valid           (launch_ing),
      .i_alloc_trk             (head_trk_r),
      .o_rpl_valid             (rpl_valid),
      .o_rpl_trk               (rpl_trk),
      .o_rpl_req               (rpl_req),
      .o_rpl_req_next          (rpl_req_next),
      .o_rpl_replay_flag       (rpl_replay_flag),
      .o_rpl_rsv_valid         (rpl_rsv_valid),
      .o_rpl_rsv_trk           (rpl_rsv_trk),
      .i_rpl_launch            (launch_rpl),
      .o_park_tracker_busy     (park_tracker_busy),
      .o_park_wb_busy          (park_wb_busy),
      .i_p3_valid              (p3_r.valid && !p3_r.maint),
      .i_p3_trk                (p3_r.trk),
      .i_p3_req                (p3_r.req),
      .i_p3_rsv_valid          (p3_r.rsv_valid),
      .i_p3_rsv_trk            (p3_r.rsv_trk),
      .i_p3_dec                (dec_p3_r),
      .i_p3_victim_trk         (victim_trk_p3_r),
      .i_p3_victim_addr        (victim_addr_p3_r),
      .i_p3_victim_waits       (i_hz_p3_victim_waits),
      .i_p3_sfv_hit            (i_slc_p3_sfv_hit),
      .i_p3_sfv_way            (i_slc_p3_sfv_way),
      .i_p3_slc_set            (p3_slc_set),
      .o_p3_snoop_deferred     (snoop_deferred),
      .i_wake_valid            (i_hz_wake_valid),
      .i_wake_trk              (i_hz_wake_trk),
      .i_wb_release_valid      (i_hz_wb_release_valid),
      .i_snp_done_valid        (i_snp_done_valid),
      .i_snp_done              (i_snp_done),
      .i_mem_evt_valid         (i_mem_evt_valid),
      .i_mem_evt               (i_mem_evt),
      .i_slc_rd_valid          (i_slc_rd_valid && !i_slc_rd_to_wb),
      .i_slc_rd_trk            (i_slc_rd_trk),
      .i_slc_rd_poisoned       (i_slc_rd_poison != '0),
      .i_slc_wr_done_valid     (i_slc_wr_done_valid),
      .i_slc_wr_done_trk       (i_slc_wr_done_trk),
      .i_wdat_valid            (i_wdat_valid),
      .i_wdat                  (i_wdat),
      .i_mem_sent_valid        (i_dat_sent_valid && i_dat_sent_mem && !i_dat_sent_hdr.from_wb),
      .i_mem_sent_trk          (i_dat_sent_hdr.trk),
      .i_req_left_valid        (i_mem_req_left_valid),
      .i_req_left_trk          (i_mem_req_left_trk),
      .i_comp_ack_valid        (i_comp_ack_valid),
      .i_comp_ack_trk          (i_comp_ack_trk),
      .i_dbuf_full             (i_dbuf_full),
      .i_atomic_done_valid     (i_atomic_done_valid),
      .i_atomic_done_trk       (i_atomic_done_trk),
      .o_rsp_valid             (o_rsp_valid),
      .o_rsp                   (o_rsp),
      .i_rsp_ready             (i_rsp_ready),
      .o_dat_valid             (o_dat_valid),
      .o_dat_hdr               (o_dat_hdr),
      .i_dat_ready             (i_dat_ready),
      .o_mem_cmd_valid         (o_mem_cmd_valid),
      .o_mem_cmd               (o_mem_cmd),
      .i_mem_cmd_ready         (i_mem_cmd_ready),
      .o_slc_cmd_valid         (o_slc_sched_data_valid),
      .o_slc_cmd               (o_slc_sched_data_cmd),
      .o_slc_cmd_addr          (o_slc_sched_data_addr),
      .i_slc_cmd_ready         (i_slc_sched_data_ready),
      .o_snp_valid             (table_snp_valid),
      .o_snp                   (table_snp),
      .i_snp_ready             (table_snp_ready),
      .o_atomic_exec_valid     (o_atomic_exec_valid),
      .o_atomic_exec_trk       (o_atomic_exec_trk),
      .i_atomic_exec_ready     (i_atomic_exec_ready),
      .o_release_valid         (release_valid),
      .o_release_trk           (release_trk),
      .o_free_valid            (free_valid),
      .o_free_trk              (free_trk),
      .o_clear_valid           (o_dbuf_clear_valid),
      .o_clear_trk             (o_dbuf_clear_trk),
      .o_store_victim_valid    (o_store_victim_valid),
      .o_store_victim_trk      (o_store_victim_trk),
      .o_store_victim_addr     (o_store_victim_addr),
      .o_store_rpl_trk         (o_store_rpl_trk),
      .i_store_rpl_req         (i_store_rpl_req),
      .o_store_rsp_trk         (o_store_rsp_trk),
      .i_store_rsp_src_id      (i_store_rsp_src_id),
      .i_store_rsp_txn_id      (i_store_rsp_txn_id),
      .i_store_rsp_qos         (i_store_rsp_qos),
      .o_store_dat_trk         (o_store_dat_trk),
      .i_store_dat_src_id      (i_store_dat_src_id),
      .i_store_dat_txn_id      (i_store_dat_txn_id),
      .i_store_dat_qos         (i_store_dat_qos),
      .o_store_mem_trk         (o_store_mem_trk),
      .i_store_mem_addr        (i_store_mem_addr),
      .i_store_mem_src_id      (i_store_mem_src_id),
      .i_store_mem_txn_id      (i_store_mem_txn_id),
      .i_store_mem_qos         (i_store_mem_qos),
      .i_store_mem_exp_comp_ack(i_store_mem_exp_comp_ack),
      .o_store_slc_trk         (o_store_slc_trk),
      .i_store_slc_addr        (i_store_slc_addr),
      .o_store_snp_trk         (o_store_snp_trk),
      .i_store_snp_addr        (i_store_snp_addr),
      .i_store_snp_qos         (i_store_snp_qos),
      .i_store_snp_src_id      (i_store_snp_src_id),
      .i_store_snp_txn_id      (i_store_snp_txn_id)
  );

  assign o_trk_free_valid = free_valid;
  assign o_trk_free       = free_trk;

  // ---------------------------------------------------------------------------
  // Errors and counters
  // ---------------------------------------------------------------------------

  // The request copy is read a cycle after the cancel, so the report is
  // registered to meet it.
  logic           err_cancel_r;
  logic     [1:0] dbuf_err_valid_r;
  err_evt_t       cancel_err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_cancel_r     <= 1'b0;
      dbuf_err_valid_r <= '0;
    end else begin
      err_cancel_r     <= i_wdat_valid && (i_wdat.opcode == DAT_WRITE_DATA_CANCEL);
      dbuf_err_valid_r <= i_dbuf_err_valid;
    end
  end

  always_comb begin
    cancel_err        = '0;
    cancel_err.valid  = err_cancel_r;
    cancel_err.code   = ERR_WRITE_CANCEL;
    cancel_err.addr   = i_store_err_addr;
    cancel_err.src_id = i_store_err_src_id;
  end

  // A line buffer error is reported one cycle after the read that found it.
  // The request copy of a tracker holds its line from allocation, and that of
  // a victim tracker from P3, so it serves as the error address.
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      o_dbuf_err[port]       = '0;
      o_dbuf_err[port].valid = dbuf_err_valid_r[port];
      o_dbuf_err[port].code  = ERR_SLC_DATA_UE;
      o_dbuf_err[port].addr  = i_store_dbuf_err_addr[port];
    end
  end

  // A WriteDataCancel error that meets a hard tag error leaves on the second
  // port, so no report is lost and none is counted twice.
  always_comb begin
    o_err        = cancel_err;
    o_err_cancel = '0;
    if (p3_r.valid && dec_p3_r.hard_error) begin
      o_err_cancel = cancel_err;
      o_err        = '0;
      o_err.valid  = 1'b1;
      o_err.code   = ERR_TAG_HARD;
      o_err.addr   = line_of(p3_r.req);
      o_err.src_id = p3_r.req.src_id;
    end
  end

  // A hit is the line valid in the SLC at the pass, whatever the flow does with it.
  assign o_cnt_slc_hit   = p3_request && dec_p3_r.slc_hit;
  assign o_cnt_slc_miss  = p3_request && !dec_p3_r.slc_hit;
  assign o_cnt_sf_victim = p3_request && dec_p3_r.victim;

  logic unused_inputs;
  assign unused_inputs = ^{i_dat_sent_hdr, i_maint_set, i_slc_p3_sfv_dirty, i_hz_p2_tail,
                           i_hz_p2_own_slc_way_valid, i_hz_p2_own_slc_way,
                           i_sf_p2_victim_owner_valid, i_sf_p2_victim_owner, p3_r.replay_flag,
                           INTERNAL_TRACKERS, WB_ENTRIES, p1_r, p2_r.valid};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_launch_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sf_p0_valid |-> i_init_done);

  a_one_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(launch_ing && launch_rpl));

  // th_slc registers the set/way read way a cycle before the pass's P2
  a_read_way_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_r.valid && p2_r.maint |-> $stable(
      o_slc_p2_read_way
  ))
  else $error("th_tracker: set/way read way moved under a maintenance pass");

  // The same-set interlock on the live pipeline and write buffers
  function automatic logic blocked(line_addr_t addr);
    logic                 hit;
    logic [SLC_SET_W-1:0] set;
    logic [          1:0] bank;
    set  = slc_set_of(addr);
    bank = addr[1:0];
    hit  = i_slc_p0_data_block || i_sf_p0_bank_block[bank] || i_slc_p0_bank_block[bank];
    // The SLC set index is the low part of the SF set index, so an SLC set
    // compare covers both arrays.
    if (p1_r.valid && slc_set_of(line_of(p1_r.req)) == set) hit = 1'b1;
    if (p2_r.valid && slc_set_of(line_of(p2_r.req)) == set) hit = 1'b1;
    if (p3_r.valid && slc_set_of(line_of(p3_r.req)) == set) hit = 1'b1;
    for (int bank_index = 0; bank_index < TAG_BANKS; bank_index++) begin
      if (i_sf_wbuf_valid[bank_index] && slc_set_of(i_sf_wbuf_addr[bank_index]) == set) hit = 1'b1;
      if (i_slc_wbuf_valid[bank_index] && slc_set_of(i_slc_wbuf_addr[bank_index]) == set)
        hit = 1'b1;
    end
    if (i_slc_wbuf_spare_valid && slc_set_of(i_slc_wbuf_spare_addr) == set) hit = 1'b1;
    return hit;
  endfunction

  a_interlock_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p0.valid |-> !blocked(line_of(p0.req)))
  else $error("th_tracker: pass launched into a set or bank still in use");

  a_back_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) back_valid_r |-> head_valid_r)
  else $error("th_tracker: second ingress slot full with the head empty");

  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid_r && !launch_ing |=> head_valid_r && $stable(
      head_trk_r
  ))
  else $error("th_tracker: ingress head lost before its launch");

  a_interlock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p0.valid && p1_r.valid |-> slc_set_of(
      line_of(p0.req)
  ) != slc_set_of(
      line_of(p1_r.req)
  ));

  a_maint_one_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launch_maint |-> !launch_ing && !launch_rpl);

  a_maint_hold_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) launch_ing && maint_hold_r |-> line_of(
      head_req_r
  ) != maint_hold_addr_r);

  a_maint_wb_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_wb_take && !p3_r.maint |-> !$past(
      maint_wb_first
  ));

  a_victim_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_int_take |-> i_int_avail);

  a_victim_tracker_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_int_take |-> i_int_trk == victim_trk_p3_r)
  else $error("th_tracker: internal candidate moved before its take");

  // Every SLC data write carries a whole line, an allocated way included.
  a_slc_write_whole_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_slc_sched_data_valid && i_slc_sched_data_ready && o_slc_sched_data_cmd.write
    |-> i_dbuf_full[o_slc_sched_data_cmd.trk[$clog2(
      NUM_TRACKERS
  )-1:0]])
  else
    $error(
        "th_tracker: SLC write of tracker %0d with its line buffer not full",
        o_slc_sched_data_cmd.trk
    );

  a_snoop_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_snoop && table_snp_valid |-> !table_snp_ready);

  // Victim ways never belong to a line that a tracker holds in th_hazard.
  // An SF victim may still wait behind a write-back entry, which is not a
  // tracker.
  logic       slc_victim_p3_r;
  line_addr_t slc_victim_addr_p3_r;

  always_ff @(posedge i_clk) begin
    slc_victim_p3_r      <= i_slc_p2_victim_valid;
    slc_victim_addr_p3_r <= i_slc_p2_victim_addr;
  end

  // The request copies sit in th_trk_store, outside this unit, so the checks
  // keep their own copy of each tracker's line.
  line_addr_t [NUM_TRACKERS-1:0] trk_line_r;

  always_ff @(posedge i_clk) begin
    if (launch_ing) trk_line_r[head_trk_r] <= line_of(head_req_r);
    if (p3_commit && !p3_r.maint && dec_p3_r.victim)
      trk_line_r[victim_trk_p3_r] <= victim_addr_p3_r;
  end

  function automatic logic line_held(line_addr_t addr);
    logic held;
    held = 1'b0;
    for (int index = 0; index < int'(NUM_TRACKERS); index++) begin
      if (u_table.owns_r[index] && (trk_line_r[index] == addr)) held = 1'b1;
    end
    return held;
  endfunction

  a_sf_victim_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_commit && dec_p3_r.victim |-> !line_held(
      victim_addr_p3_r
  ))
  else $error("th_tracker: SF victim %h is a line held by a tracker", victim_addr_p3_r);

  a_maint_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    maint_p3 && (dec_p3_r.outcome == OUT_COMMIT) && (dec_p3_r.slc_invalidate || dec_p3_r.wb_take)
    |-> !line_held(
      u_maint.way_addr_p3_r
  ))
  else $error("th_tracker: maintenance changed line %h held by a tracker", u_maint.way_addr_p3_r);

  a_slc_victim_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    p3_commit && dec_p3_r.slc_fill && slc_victim_p3_r |-> !line_held(
      slc_victim_addr_p3_r
  ))
  else $error("th_tracker: SLC victim %h is a line held by a tracker", slc_victim_addr_p3_r);
`endif

endmodule
