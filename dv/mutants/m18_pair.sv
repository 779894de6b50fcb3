// =============================================================================
// m18_pair.sv : th_tracker and th_hazard joined as in th_home
// =============================================================================

module m18_pair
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
    output logic       [ SF_WAYS-1:0] o_hz_p1_sf_lock,
    output logic       [SLC_WAYS-1:0] o_hz_p1_slc_lock,
    output logic                      o_hz_p1_own_sf_way_valid,
    output way_t                      o_hz_p1_own_sf_way,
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
    output logic                      o_hz_p3_wb_valid,
    output wb_idx_t                   o_hz_p3_wb,
    output line_addr_t                o_hz_p3_wb_addr,
    output logic                      o_hz_p3_wb_on_victim,
    output logic                      o_hz_p3_wb_slc_way_valid,
    output way_t                      o_hz_p3_wb_slc_way,
    output logic                      o_hz_trk_release_valid,
    output trk_idx_t                  o_hz_trk_release,
    input  logic                      i_hz_wb_release_valid,
    input  wb_idx_t                   i_hz_wb_release,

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

  // th_hazard to th_tracker
  logic                    hz_p2_match;
  hz_idx_t                 hz_p2_tail;
  logic                    hz_p2_own;
  logic                    hz_p2_own_slc_way_valid;
  way_t                    hz_p2_own_slc_way;
  logic     [SLC_WAYS-1:0] hz_p2_slc_lock;
  logic                    hz_p3_victim_waits;
  logic     [         1:0] hz_wake_valid;
  trk_idx_t [         1:0] hz_wake_trk;

  th_tracker #(
      .NUM_TRACKERS     (NUM_TRACKERS),
      .INTERNAL_TRACKERS(INTERNAL_TRACKERS),
      .WB_ENTRIES       (WB_ENTRIES),
      .SF_SETS          (SF_SETS),
      .SLC_SETS         (SLC_SETS)
  ) u_tracker (
      .i_hz_p2_slc_lock         (hz_p2_slc_lock),
      .i_hz_p2_match            (hz_p2_match),
      .i_hz_p2_tail             (hz_p2_tail),
      .i_hz_p2_own              (hz_p2_own),
      .i_hz_p2_own_slc_way_valid(hz_p2_own_slc_way_valid),
      .i_hz_p2_own_slc_way      (hz_p2_own_slc_way),
      .i_hz_p3_victim_waits     (hz_p3_victim_waits),
      .i_hz_wake_valid          (hz_wake_valid),
      .i_hz_wake_trk            (hz_wake_trk),
      .*
  );

  th_hazard #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES),
      .SF_SETS     (SF_SETS),
      .SLC_SETS    (SLC_SETS)
  ) u_hazard (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_p0_valid               (o_hz_p0_valid),
      .i_p0_addr                (o_hz_p0_addr),
      .i_p0_trk                 (o_hz_p0_trk),
      .i_p0_maint               (o_hz_p0_maint),
      .o_p1_sf_lock             (o_hz_p1_sf_lock),
      .o_p1_slc_lock            (o_hz_p1_slc_lock),
      .o_p1_own_sf_way_valid    (o_hz_p1_own_sf_way_valid),
      .o_p1_own_sf_way          (o_hz_p1_own_sf_way),
      .o_p2_match               (hz_p2_match),
      .o_p2_tail                (hz_p2_tail),
      .o_p2_own                 (hz_p2_own),
      .o_p2_own_slc_way_valid   (hz_p2_own_slc_way_valid),
      .o_p2_own_slc_way         (hz_p2_own_slc_way),
      .o_p2_slc_lock            (hz_p2_slc_lock),
      .i_p2_victim_valid        (o_hz_p2_victim_valid),
      .i_p2_victim_addr         (o_hz_p2_victim_addr),
      .i_p3_valid               (o_hz_p3_valid),
      .i_p3_insert              (o_hz_p3_insert),
      .i_p3_waiter              (o_hz_p3_waiter),
      .i_p3_trk                 (o_hz_p3_trk),
      .i_p3_addr                (o_hz_p3_addr),
      .i_p3_sf_way_valid        (o_hz_p3_sf_way_valid),
      .i_p3_sf_way              (o_hz_p3_sf_way),
      .i_p3_slc_way_valid       (o_hz_p3_slc_way_valid),
      .i_p3_slc_way             (o_hz_p3_slc_way),
      .i_p3_victim_valid        (o_hz_p3_victim_valid),
      .i_p3_victim_trk          (o_hz_p3_victim_trk),
      .i_p3_victim_slc_way_valid(o_hz_p3_victim_slc_way_valid),
      .i_p3_victim_slc_way      (o_hz_p3_victim_slc_way),
      .o_p3_victim_waits        (hz_p3_victim_waits),
      .i_p3_wb_valid            (o_hz_p3_wb_valid),
      .i_p3_wb                  (o_hz_p3_wb),
      .i_p3_wb_addr             (o_hz_p3_wb_addr),
      .i_p3_wb_on_victim        (o_hz_p3_wb_on_victim),
      .i_p3_wb_slc_way_valid    (o_hz_p3_wb_slc_way_valid),
      .i_p3_wb_slc_way          (o_hz_p3_wb_slc_way),
      .i_trk_release_valid      (o_hz_trk_release_valid),
      .i_trk_release            (o_hz_trk_release),
      .i_wb_release_valid       (i_hz_wb_release_valid),
      .i_wb_release             (i_hz_wb_release),
      .o_wake_valid             (hz_wake_valid),
      .o_wake_trk               (hz_wake_trk)
  );

endmodule
