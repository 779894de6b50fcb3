// =============================================================================
// th_home.sv : coherent home-node slice top level
// =============================================================================

module th_home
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

    // rx_req
    input  logic                  i_rx_req_flitv,
    input  logic [REQ_FLIT_W-1:0] i_rx_req_flit,
    output logic                  o_rx_req_lcrdv,

    // tx_req
    output logic                  o_tx_req_flitv,
    output logic [REQ_FLIT_W-1:0] o_tx_req_flit,
    input  logic                  i_tx_req_lcrdv,

    // tx_snp
    output logic                  o_tx_snp_flitv,
    output logic [SNP_FLIT_W-1:0] o_tx_snp_flit,
    input  logic                  i_tx_snp_lcrdv,

    // rx_rsp
    input  logic                  i_rx_rsp_flitv,
    input  logic [RSP_FLIT_W-1:0] i_rx_rsp_flit,
    output logic                  o_rx_rsp_lcrdv,

    // tx_rsp
    output logic                  o_tx_rsp_flitv,
    output logic [RSP_FLIT_W-1:0] o_tx_rsp_flit,
    input  logic                  i_tx_rsp_lcrdv,

    // rx_dat
    input  logic                  i_rx_dat_flitv,
    input  logic [DAT_FLIT_W-1:0] i_rx_dat_flit,
    output logic                  o_rx_dat_lcrdv,

    // tx_dat
    output logic                  o_tx_dat_flitv,
    output logic [DAT_FLIT_W-1:0] o_tx_dat_flit,
    input  logic                  i_tx_dat_lcrdv,

    // APB4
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

    output logic o_irq
);

  localparam node_id_t HOME_NID = NODE_HOME_BASE + node_id_t'(SLICE_ID);

  // Hardware floors of the QoS reservations: 8, 8, 8 and 32 trackers in the
  // full build, scaled with the tracker count. The class-3 floor gives every
  // cluster room for one class-3 request.
  localparam int unsigned QOS_FLOOR_LOW = NUM_TRACKERS / 16;
  localparam int unsigned QOS_FLOOR_HIGH = NUM_TRACKERS / 4;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------

  node_id_t home_nid;
  cfg_t cfg;
  logic init_done;
  logic sf_init_done;
  logic slc_init_done;
  err_evt_t [NUM_ERR_LANES-1:0] err;
  logic [NUM_CNT-1:0] cnt;

  // ingress and pool
  logic ing_req_valid;
  trk_idx_t ing_req_trk;
  req_flit_t ing_req;
  logic ing_req_ready;
  logic trk_free_valid;
  trk_idx_t trk_free;
  logic int_avail;
  trk_idx_t int_trk;
  logic int_take;
  logic ing_rsp_valid;
  rsp_flit_t ing_rsp;
  logic ing_rsp_ready;
  logic err_dat_valid;
  node_id_t err_dat_src;
  logic [1:0] dbuf_err_valid;
  trk_idx_t [1:0] dbuf_err_trk;

  // maintenance
  logic maint_valid;
  maint_op_e maint_op;
  logic [10:0] maint_set;
  way_t maint_way;
  logic maint_ready;
  logic maint_done;

  // snoop filter
  logic sf_p0_valid;
  line_addr_t sf_p0_addr;
  logic [TAG_BANKS-1:0] sf_p0_bank_block;
  logic [TAG_BANKS-1:0] sf_wbuf_valid;
  line_addr_t [TAG_BANKS-1:0] sf_wbuf_addr;
  logic sf_p2_hit;
  way_t sf_p2_hit_way;
  presence_t sf_p2_presence;
  logic sf_p2_owner_valid;
  cluster_t sf_p2_owner;
  logic sf_p2_err_single;
  logic sf_p2_err_double;
  logic sf_p2_alloc_avail;
  way_t sf_p2_alloc_way;
  logic sf_p2_victim_valid;
  line_addr_t sf_p2_victim_addr;
  presence_t sf_p2_victim_presence;
  logic sf_p2_victim_owner_valid;
  cluster_t sf_p2_victim_owner;
  logic sf_p3_valid;
  logic sf_p3_write;
  logic sf_p3_scrub;
  way_t sf_p3_way;
  logic sf_p3_entry_valid;
  presence_t sf_p3_presence;
  logic sf_p3_owner_valid;
  cluster_t sf_p3_owner;

  // SLC tags
  logic slc_p0_valid;
  line_addr_t slc_p0_addr;
  logic [TAG_BANKS-1:0] slc_p0_bank_block;
  logic [TAG_BANKS-1:0] slc_wbuf_valid;
  line_addr_t [TAG_BANKS-1:0] slc_wbuf_addr;
  logic slc_wbuf_spare_valid;
  line_addr_t slc_wbuf_spare_addr;
  logic slc_p0_data_block;
  logic trk_p0_data_block;
  logic slc_p2_hit;
  way_t slc_p2_hit_way;
  logic slc_p2_hit_dirty;
  logic slc_p2_err_single;
  logic slc_p2_err_double;
  logic [SLC_WAYS-1:0] slc_p2_lock;
  pgroup_t slc_p1_pgroup;
  logic slc_p2_alloc_avail;
  way_t slc_p2_alloc_way;
  logic slc_p2_victim_valid;
  logic slc_p2_victim_dirty;
  line_addr_t slc_p2_victim_addr;
  logic slc_p3_sfv_hit;
  way_t slc_p3_sfv_way;
  logic slc_p3_sfv_dirty;
  logic slc_p3_valid;
  logic slc_p3_fill;
  logic slc_p3_set_dirty;
  logic slc_p3_invalidate;
  logic slc_p3_touch;
  logic slc_p3_scrub;
  way_t slc_p3_way;
  logic slc_p3_dirty;
  logic slc_p3_sfv_set_dirty;
  logic slc_p3_clean;
  way_t slc_p2_read_way;
  logic slc_p2_read_valid;
  logic slc_p2_read_dirty;
  line_addr_t slc_p2_read_addr;
  logic hz_p0_maint;

  // SLC data
  logic slc_p3_data_valid;
  slc_data_cmd_t slc_p3_data_cmd;
  logic slc_sched_data_valid;
  slc_data_cmd_t slc_sched_data_cmd;
  line_addr_t slc_sched_data_addr;
  logic slc_sched_data_ready;
  logic trk_sched_data_ready;
  logic slc_dbuf_rd_valid;
  trk_idx_t slc_dbuf_rd_trk;
  logic slc_rd_valid;
  logic slc_rd_to_wb;
  trk_idx_t slc_rd_trk;
  wb_idx_t slc_rd_wb;
  line_data_t slc_rd_data;
  line_poison_t slc_rd_poison;
  logic slc_wr_done_valid;
  trk_idx_t slc_wr_done_trk;

  // hazard
  logic hz_p0_valid;
  line_addr_t hz_p0_addr;
  trk_idx_t hz_p0_trk;
  logic [SF_WAYS-1:0] hz_p1_sf_lock;
  logic [SLC_WAYS-1:0] hz_p1_slc_lock;
  logic hz_p1_own_sf_way_valid;
  way_t hz_p1_own_sf_way;
  logic hz_p2_match;
  hz_idx_t hz_p2_tail;
  logic hz_p2_own;
  logic hz_p2_own_slc_way_valid;
  way_t hz_p2_own_slc_way;
  logic hz_p2_victim_valid;
  line_addr_t hz_p2_victim_addr;
  logic hz_p3_valid;
  logic hz_p3_insert;
  logic hz_p3_waiter;
  trk_idx_t hz_p3_trk;
  line_addr_t hz_p3_addr;
  logic hz_p3_sf_way_valid;
  way_t hz_p3_sf_way;
  logic hz_p3_slc_way_valid;
  way_t hz_p3_slc_way;
  logic hz_p3_victim_valid;
  trk_idx_t hz_p3_victim_trk;
  logic hz_p3_victim_slc_way_valid;
  way_t hz_p3_victim_slc_way;
  logic hz_p3_victim_waits;
  logic hz_p3_wb_valid;
  wb_idx_t hz_p3_wb;
  line_addr_t hz_p3_wb_addr;
  logic hz_p3_wb_on_victim;
  logic hz_p3_wb_slc_way_valid;
  way_t hz_p3_wb_slc_way;
  logic hz_trk_release_valid;
  trk_idx_t hz_trk_release;
  logic hz_wb_release_valid;
  wb_idx_t hz_wb_release;
  logic [1:0] hz_wake_valid;
  trk_idx_t [1:0] hz_wake_trk;

  // exclusives
  logic excl_p1_valid;
  line_addr_t excl_p1_addr;
  node_id_t excl_p1_src;
  lpid_t excl_p1_lpid;
  logic excl_p2_excl;
  logic excl_p2_snoopable;
  logic excl_p2_pass;
  logic excl_p3_valid;
  logic excl_p3_excl_load;
  logic excl_p3_write;
  line_addr_t excl_p3_addr;
  lpid_t excl_p3_lpid;
  logic excl_p3_copy_back;
  trk_idx_t excl_p3_trk;

  // snoops
  logic snp_cmd_valid;
  snp_cmd_t snp_cmd;
  logic snp_done_valid;
  snp_done_t snp_done;
  logic snp_rsp_valid;
  rsp_flit_t snp_rsp;
  logic snp_dat_valid;
  dat_evt_t snp_dat;
  node_id_t snp_dat_src;
  snp_flit_t tx_snp_flit;

  // downstream
  logic mem_cmd_valid;
  mem_cmd_t mem_cmd;
  logic mem_cmd_ready;
  logic mem_wb_avail;
  wb_idx_t mem_wb_idx;
  logic mem_wb_take;
  line_addr_t mem_wb_addr;
  logic mem_wb_maint;
  logic mem_wb_maint_done;
  logic [MEM_EVT_PORTS-1:0] mem_evt_valid;
  mem_evt_t [MEM_EVT_PORTS-1:0] mem_evt;
  logic mem_req_left_valid;
  trk_idx_t mem_req_left_trk;
  logic mem_rsp_valid;
  rsp_flit_t mem_rsp;
  logic mem_dat_valid;
  dat_flit_t mem_dat;
  logic mem_dbuf_wr_valid;
  dbuf_wr_t mem_dbuf_wr;
  logic mem_dat_req_valid;
  dat_hdr_t mem_dat_hdr;
  logic mem_dat_ready;
  logic wb_rd_valid;
  wb_idx_t wb_rd;
  line_data_t wb_rd_data;
  line_poison_t wb_rd_poison;
  req_flit_t tx_req_flit;

  // line buffers
  logic dbuf_clear_valid;
  trk_idx_t dbuf_clear_trk;
  logic dbuf_zero_valid;
  trk_idx_t dbuf_zero_trk;
  logic route_dbuf_wr_valid;
  dbuf_wr_t route_dbuf_wr;
  logic dbuf_wr1_valid;
  dbuf_wr_t dbuf_wr1;
  logic dbuf_wr2_valid;
  dbuf_wr_t dbuf_wr2;
  logic dbuf_rda_valid;
  trk_idx_t dbuf_rda_trk;
  line_data_t dbuf_rda_data;
  line_be_t dbuf_rda_be;
  line_poison_t dbuf_rda_poison;
  logic dbuf_rdb_valid;
  trk_idx_t dbuf_rdb_trk;
  line_data_t dbuf_rdb_data;
  // port B readers always take whole lines, so its byte enables are unused
  /* verilator lint_off UNUSEDSIGNAL */
  line_be_t dbuf_rdb_be;
  /* verilator lint_on UNUSEDSIGNAL */
  line_poison_t dbuf_rdb_poison;
  logic [NUM_TRACKERS-1:0] dbuf_full;
  logic [NUM_TRACKERS-1:0] dbuf_alloc;

  // atomics
  logic atomic_slot_avail;
  logic atomic_alloc_valid;
  trk_idx_t atomic_alloc_trk;
  req_opcode_e atomic_alloc_opcode;
  req_size_e atomic_alloc_size;
  logic [5:0] atomic_alloc_offset;
  logic [NUM_TRACKERS-1:0] trk_atomic;
  logic atomic_opnd_valid;
  trk_idx_t atomic_opnd_trk;
  line_data_t atomic_opnd_data;
  line_be_t atomic_opnd_be;
  logic atomic_exec_valid;
  trk_idx_t atomic_exec_trk;
  logic atomic_exec_ready;
  logic atomic_dbuf_rd_valid;
  trk_idx_t atomic_dbuf_rd_trk;
  logic atomic_dbuf_rd_gnt;
  logic atomic_wr_valid;
  dbuf_wr_t atomic_wr;
  logic atomic_wr_gnt;
  logic atomic_done_valid;
  trk_idx_t atomic_done_trk;

  // inbound events and outbound responses
  logic comp_ack_valid;
  trk_idx_t comp_ack_trk;
  logic wdat_valid;
  dat_evt_t wdat;
  logic trk_rsp_valid;
  rsp_flit_t trk_rsp;
  logic trk_rsp_ready;
  logic trk_dat_valid;
  dat_hdr_t trk_dat_hdr;
  logic trk_dat_ready;
  logic dat_sent_valid;
  logic dat_sent_mem;
  dat_hdr_t dat_sent_hdr;
  rsp_flit_t tx_rsp_flit;
  dat_flit_t tx_dat_flit;

  logic cnt_accepted;
  logic cnt_retry;
  logic cnt_slc_hit;
  logic cnt_slc_miss;
  logic cnt_snoop;
  logic cnt_sf_victim;
  logic cnt_mem_read;
  logic cnt_mem_write;

  assign home_nid = HOME_NID;
  assign init_done = sf_init_done && slc_init_done;

  assign o_tx_req_flit = tx_req_flit;
  assign o_tx_snp_flit = tx_snp_flit;
  assign o_tx_rsp_flit = tx_rsp_flit;
  assign o_tx_dat_flit = tx_dat_flit;

  assign cnt[CNT_REQ_ACCEPTED] = cnt_accepted;
  assign cnt[CNT_RETRY] = cnt_retry;
  assign cnt[CNT_SLC_HIT] = cnt_slc_hit;
  assign cnt[CNT_SLC_MISS] = cnt_slc_miss;
  assign cnt[CNT_SNOOP] = cnt_snoop;
  assign cnt[CNT_SF_VICTIM] = cnt_sf_victim;
  assign cnt[CNT_MEM_READ] = cnt_mem_read;
  assign cnt[CNT_MEM_WRITE] = cnt_mem_write;

  // ---------------------------------------------------------------------------
  // Reset distribution
  // ---------------------------------------------------------------------------

  logic [NUM_RST_COPIES-1:0] unit_rst_n;
  logic                      ports_open;
  logic                      rx_req_lcrdv;
  logic                      tx_req_flitv;
  logic                      tx_snp_flitv;
  logic                      rx_rsp_lcrdv;
  logic                      tx_rsp_flitv;
  logic                      rx_dat_lcrdv;
  logic                      tx_dat_flitv;
  logic                      regs_pready;
  logic                      regs_irq;
  logic                      tx_req_lcrdv;
  logic                      tx_snp_lcrdv;
  logic                      tx_rsp_lcrdv;
  logic                      tx_dat_lcrdv;

  th_reset_pipe #(
      .COPIES(NUM_RST_COPIES)
  ) u_reset_pipe (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_rst_n     (unit_rst_n),
      .o_ports_open(ports_open),
      .i_credit    ({i_tx_dat_lcrdv, i_tx_rsp_lcrdv, i_tx_snp_lcrdv, i_tx_req_lcrdv}),
      .o_credit    ({tx_dat_lcrdv, tx_rsp_lcrdv, tx_snp_lcrdv, tx_req_lcrdv})
  );

  // Handshake outputs held through reset
  assign o_rx_req_lcrdv = rx_req_lcrdv && ports_open;
  assign o_tx_req_flitv = tx_req_flitv && ports_open;
  assign o_tx_snp_flitv = tx_snp_flitv && ports_open;
  assign o_rx_rsp_lcrdv = rx_rsp_lcrdv && ports_open;
  assign o_tx_rsp_flitv = tx_rsp_flitv && ports_open;
  assign o_rx_dat_lcrdv = rx_dat_lcrdv && ports_open;
  assign o_tx_dat_flitv = tx_dat_flitv && ports_open;
  assign o_pready = regs_pready && ports_open;
  assign o_irq = regs_irq && ports_open;

  // ---------------------------------------------------------------------------
  // Line buffer port sharing
  // ---------------------------------------------------------------------------

  // Port 1 takes one rx_dat flit per cycle, from a cluster or a subordinate.
  assign dbuf_wr1_valid = route_dbuf_wr_valid || mem_dbuf_wr_valid;
  assign dbuf_wr1 = mem_dbuf_wr_valid ? mem_dbuf_wr : route_dbuf_wr;

  // SLC read data is never stalled, so atomics yield port 2 and read port B to it.
  assign dbuf_wr2_valid = (slc_rd_valid && !slc_rd_to_wb) || (atomic_wr_valid && atomic_wr_gnt);
  assign atomic_wr_gnt = !(slc_rd_valid && !slc_rd_to_wb);
  assign dbuf_wr2 = atomic_wr_gnt ? atomic_wr : '{
          trk    : slc_rd_trk,
          rank   : RANK_SLC,
          be     : '1,
          poison : slc_rd_poison,
          data   : slc_rd_data
      };

  assign atomic_dbuf_rd_gnt = !slc_dbuf_rd_valid;
  assign dbuf_rdb_valid = slc_dbuf_rd_valid || atomic_dbuf_rd_valid;
  assign dbuf_rdb_trk = slc_dbuf_rd_valid ? slc_dbuf_rd_trk : atomic_dbuf_rd_trk;

  // Requests and internal work take their trackers here
  // An SF victim tracker is marked at its P3 commit rather than by the
  // th_ingress take, because a tracker held for a pass parked on trackers
  // becomes a victim tracker with no take.
  always_comb begin
    dbuf_alloc = '0;
    if (ing_req_valid && ing_req_ready) dbuf_alloc[ing_req_trk[$clog2(NUM_TRACKERS)-1:0]] = 1'b1;
    if (hz_p3_victim_valid) dbuf_alloc[hz_p3_victim_trk[$clog2(NUM_TRACKERS)-1:0]] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Atomic wait guard
  // ---------------------------------------------------------------------------

  // An atomic request that has waited ATOMIC_GUARD_WAIT cycles for port 2 or
  // read B stops new SLC data commands until no atomic request has waited
  // that long, so the SLC cannot hold both ports forever.
  localparam int unsigned ATOMIC_GUARD_WAIT = 4;
  localparam int unsigned ATOMIC_WAIT_LIMIT = 32;
  localparam int unsigned ATOMIC_WAIT_W = $clog2(ATOMIC_WAIT_LIMIT + 2);

  logic [ATOMIC_WAIT_W-1:0] atomic_rd_wait_r;
  logic [ATOMIC_WAIT_W-1:0] atomic_wr_wait_r;
  logic                     atomic_guard;

  always_ff @(posedge i_clk) begin
    if (!unit_rst_n[RST_HOME]) begin
      atomic_rd_wait_r <= '0;
      atomic_wr_wait_r <= '0;
    end else begin
      if (!atomic_dbuf_rd_valid || atomic_dbuf_rd_gnt) atomic_rd_wait_r <= '0;
      else if (atomic_rd_wait_r != '1) atomic_rd_wait_r <= atomic_rd_wait_r + 1'b1;
      if (!atomic_wr_valid || atomic_wr_gnt) atomic_wr_wait_r <= '0;
      else if (atomic_wr_wait_r != '1) atomic_wr_wait_r <= atomic_wr_wait_r + 1'b1;
    end
  end

  assign atomic_guard = (atomic_rd_wait_r >= ATOMIC_WAIT_W'(ATOMIC_GUARD_WAIT)) ||
      (atomic_wr_wait_r >= ATOMIC_WAIT_W'(ATOMIC_GUARD_WAIT));
  assign trk_p0_data_block = slc_p0_data_block || atomic_guard;
  assign trk_sched_data_ready = slc_sched_data_ready && !atomic_guard;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  th_ingress #(
      .NUM_TRACKERS     (NUM_TRACKERS),
      .INTERNAL_TRACKERS(INTERNAL_TRACKERS),
      .QOS_FLOOR_0      (QOS_FLOOR_LOW),
      .QOS_FLOOR_1      (QOS_FLOOR_LOW),
      .QOS_FLOOR_2      (QOS_FLOOR_LOW),
      .QOS_FLOOR_3      (QOS_FLOOR_HIGH)
  ) u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RST_INGRESS]),
      .i_rx_req_flitv  (i_rx_req_flitv),
      .i_rx_req_flit   (req_flit_t'(i_rx_req_flit)),
      .o_rx_req_lcrdv  (rx_req_lcrdv),
      .i_link_en       (init_done),
      .i_cfg           (cfg),
      .o_req_valid     (ing_req_valid),
      .o_req_trk       (ing_req_trk),
      .o_req           (ing_req),
      .i_req_ready     (ing_req_ready),
      .i_trk_free_valid(trk_free_valid),
      .i_trk_free      (trk_free),
      .o_int_avail     (int_avail),
      .o_int_trk       (int_trk),
      .i_int_take      (int_take),
      .o_rsp_valid     (ing_rsp_valid),
      .o_rsp           (ing_rsp),
      .i_rsp_ready     (ing_rsp_ready),
      .i_err_dat_valid (err_dat_valid),
      .i_err_dat_src   (err_dat_src),
      .i_home_nid      (home_nid),
      .o_err           (err[ERR_SRC_INGRESS]),
      .o_cnt_accepted  (cnt_accepted),
      .o_cnt_retry     (cnt_retry)
  );

  // Request copy store
  logic             store_victim_valid;
  trk_idx_t         store_victim_trk;
  line_addr_t       store_victim_addr;
  trk_idx_t         store_rpl_trk;
  req_flit_t        store_rpl_req;
  trk_idx_t         store_rsp_trk;
  node_id_t         store_rsp_src_id;
  txn_id_t          store_rsp_txn_id;
  qos_t             store_rsp_qos;
  trk_idx_t         store_dat_trk;
  node_id_t         store_dat_src_id;
  txn_id_t          store_dat_txn_id;
  qos_t             store_dat_qos;
  trk_idx_t         store_mem_trk;
  line_addr_t       store_mem_addr;
  node_id_t         store_mem_src_id;
  txn_id_t          store_mem_txn_id;
  qos_t             store_mem_qos;
  logic             store_mem_exp_comp_ack;
  trk_idx_t         store_slc_trk;
  line_addr_t       store_slc_addr;
  trk_idx_t         store_snp_trk;
  line_addr_t       store_snp_addr;
  qos_t             store_snp_qos;
  node_id_t         store_snp_src_id;
  txn_id_t          store_snp_txn_id;
  line_addr_t       store_err_addr;
  node_id_t         store_err_src_id;
  line_addr_t [1:0] store_dbuf_err_addr;

  th_tracker #(
      .NUM_TRACKERS     (NUM_TRACKERS),
      .INTERNAL_TRACKERS(INTERNAL_TRACKERS),
      .WB_ENTRIES       (WB_ENTRIES),
      .SF_SETS          (SF_SETS),
      .SLC_SETS         (SLC_SETS)
  ) u_tracker (
      .i_clk                       (i_clk),
      .i_rst_n                     (unit_rst_n[RST_TRACKER]),
      .i_home_nid                  (home_nid),
      .i_cfg                       (cfg),
      .i_init_done                 (init_done),
      .i_req_valid                 (ing_req_valid),
      .i_req_trk                   (ing_req_trk),
      .i_req                       (ing_req),
      .o_req_ready                 (ing_req_ready),
      .i_maint_valid               (maint_valid),
      .i_maint_op                  (maint_op),
      .i_maint_set                 (maint_set),
      .i_maint_way                 (maint_way),
      .o_maint_ready               (maint_ready),
      .o_maint_done                (maint_done),
      .o_trk_free_valid            (trk_free_valid),
      .o_trk_free                  (trk_free),
      .i_int_avail                 (int_avail),
      .i_int_trk                   (int_trk),
      .o_int_take                  (int_take),
      .o_sf_p0_valid               (sf_p0_valid),
      .o_sf_p0_addr                (sf_p0_addr),
      .i_sf_p0_bank_block          (sf_p0_bank_block),
      .i_sf_wbuf_valid             (sf_wbuf_valid),
      .i_sf_wbuf_addr              (sf_wbuf_addr),
      .i_sf_p2_hit                 (sf_p2_hit),
      .i_sf_p2_hit_way             (sf_p2_hit_way),
      .i_sf_p2_presence            (sf_p2_presence),
      .i_sf_p2_owner_valid         (sf_p2_owner_valid),
      .i_sf_p2_owner               (sf_p2_owner),
      .i_sf_p2_err_single          (sf_p2_err_single),
      .i_sf_p2_err_double          (sf_p2_err_double),
      .i_sf_p2_alloc_avail         (sf_p2_alloc_avail),
      .i_sf_p2_alloc_way           (sf_p2_alloc_way),
      .i_sf_p2_victim_valid        (sf_p2_victim_valid),
      .i_sf_p2_victim_addr         (sf_p2_victim_addr),
      .i_sf_p2_victim_presence     (sf_p2_victim_presence),
      .i_sf_p2_victim_owner_valid  (sf_p2_victim_owner_valid),
      .i_sf_p2_victim_owner        (sf_p2_victim_owner),
      .o_sf_p3_valid               (sf_p3_valid),
      .o_sf_p3_write               (sf_p3_write),
      .o_sf_p3_scrub               (sf_p3_scrub),
      .o_sf_p3_way                 (sf_p3_way),
      .o_sf_p3_entry_valid         (sf_p3_entry_valid),
      .o_sf_p3_presence            (sf_p3_presence),
      .o_sf_p3_owner_valid         (sf_p3_owner_valid),
      .o_sf_p3_owner               (sf_p3_owner),
      .o_slc_p0_valid              (slc_p0_valid),
      .o_slc_p0_addr               (slc_p0_addr),
      .i_slc_p0_bank_block         (slc_p0_bank_block),
      .i_slc_wbuf_valid            (slc_wbuf_valid),
      .i_slc_wbuf_addr             (slc_wbuf_addr),
      .i_slc_wbuf_spare_valid      (slc_wbuf_spare_valid),
      .i_slc_wbuf_spare_addr       (slc_wbuf_spare_addr),
      .i_slc_p0_data_block         (trk_p0_data_block),
      .i_slc_p2_hit                (slc_p2_hit),
      .i_slc_p2_hit_way            (slc_p2_hit_way),
      .i_slc_p2_hit_dirty          (slc_p2_hit_dirty),
      .i_slc_p2_err_single         (slc_p2_err_single),
      .i_slc_p2_err_double         (slc_p2_err_double),
      .o_slc_p1_pgroup             (slc_p1_pgroup),
      .i_slc_p2_alloc_avail        (slc_p2_alloc_avail),
      .i_slc_p2_alloc_way          (slc_p2_alloc_way),
      .i_slc_p2_victim_valid       (slc_p2_victim_valid),
      .i_slc_p2_victim_dirty       (slc_p2_victim_dirty),
      .i_slc_p2_victim_addr        (slc_p2_victim_addr),
      .i_slc_p3_sfv_hit            (slc_p3_sfv_hit),
      .i_slc_p3_sfv_way            (slc_p3_sfv_way),
      .i_slc_p3_sfv_dirty          (slc_p3_sfv_dirty),
      .o_slc_p3_valid              (slc_p3_valid),
      .o_slc_p3_fill               (slc_p3_fill),
      .o_slc_p3_set_dirty          (slc_p3_set_dirty),
      .o_slc_p3_invalidate         (slc_p3_invalidate),
      .o_slc_p3_touch              (slc_p3_touch),
      .o_slc_p3_scrub              (slc_p3_scrub),
      .o_slc_p3_way                (slc_p3_way),
      .o_slc_p3_dirty              (slc_p3_dirty),
      .o_slc_p3_sfv_set_dirty      (slc_p3_sfv_set_dirty),
      .o_slc_p3_clean              (slc_p3_clean),
      .o_slc_p2_read_way           (slc_p2_read_way),
      .i_slc_p2_read_valid         (slc_p2_read_valid),
      .i_slc_p2_read_dirty         (slc_p2_read_dirty),
      .i_slc_p2_read_addr          (slc_p2_read_addr),
      .o_slc_p3_data_valid         (slc_p3_data_valid),
      .o_slc_p3_data_cmd           (slc_p3_data_cmd),
      .o_slc_sched_data_valid      (slc_sched_data_valid),
      .o_slc_sched_data_cmd        (slc_sched_data_cmd),
      .o_slc_sched_data_addr       (slc_sched_data_addr),
      .i_slc_sched_data_ready      (trk_sched_data_ready),
      .i_slc_rd_valid              (slc_rd_valid),
      .i_slc_rd_to_wb              (slc_rd_to_wb),
      .i_slc_rd_trk                (slc_rd_trk),
      .i_slc_rd_poison             (slc_rd_poison),
      .i_slc_wr_done_valid         (slc_wr_done_valid),
      .i_slc_wr_done_trk           (slc_wr_done_trk),
      .o_hz_p0_valid               (hz_p0_valid),
      .o_hz_p0_addr                (hz_p0_addr),
      .o_hz_p0_trk                 (hz_p0_trk),
      .o_hz_p0_maint               (hz_p0_maint),
      .i_hz_p2_slc_lock            (slc_p2_lock),
      .i_hz_p2_match               (hz_p2_match),
      .i_hz_p2_tail                (hz_p2_tail),
      .i_hz_p2_own                 (hz_p2_own),
      .i_hz_p2_own_slc_way_valid   (hz_p2_own_slc_way_valid),
      .i_hz_p2_own_slc_way         (hz_p2_own_slc_way),
      .o_hz_p2_victim_valid        (hz_p2_victim_valid),
      .o_hz_p2_victim_addr         (hz_p2_victim_addr),
      .o_hz_p3_valid               (hz_p3_valid),
      .o_hz_p3_insert              (hz_p3_insert),
      .o_hz_p3_waiter              (hz_p3_waiter),
      .o_hz_p3_trk                 (hz_p3_trk),
      .o_hz_p3_addr                (hz_p3_addr),
      .o_hz_p3_sf_way_valid        (hz_p3_sf_way_valid),
      .o_hz_p3_sf_way              (hz_p3_sf_way),
      .o_hz_p3_slc_way_valid       (hz_p3_slc_way_valid),
      .o_hz_p3_slc_way             (hz_p3_slc_way),
      .o_hz_p3_victim_valid        (hz_p3_victim_valid),
      .o_hz_p3_victim_trk          (hz_p3_victim_trk),
      .o_hz_p3_victim_slc_way_valid(hz_p3_victim_slc_way_valid),
      .o_hz_p3_victim_slc_way      (hz_p3_victim_slc_way),
      .i_hz_p3_victim_waits        (hz_p3_victim_waits),
      .o_hz_p3_wb_valid            (hz_p3_wb_valid),
      .o_hz_p3_wb                  (hz_p3_wb),
      .o_hz_p3_wb_addr             (hz_p3_wb_addr),
      .o_hz_p3_wb_on_victim        (hz_p3_wb_on_victim),
      .o_hz_p3_wb_slc_way_valid    (hz_p3_wb_slc_way_valid),
      .o_hz_p3_wb_slc_way          (hz_p3_wb_slc_way),
      .o_hz_trk_release_valid      (hz_trk_release_valid),
      .o_hz_trk_release            (hz_trk_release),
      .i_hz_wake_valid             (hz_wake_valid),
      .i_hz_wake_trk               (hz_wake_trk),
      .i_hz_wb_release_valid       (hz_wb_release_valid),
      .o_excl_p1_valid             (excl_p1_valid),
      .o_excl_p1_addr              (excl_p1_addr),
      .o_excl_p1_src               (excl_p1_src),
      .o_excl_p1_lpid              (excl_p1_lpid),
      .o_excl_p2_excl              (excl_p2_excl),
      .o_excl_p2_snoopable         (excl_p2_snoopable),
      .i_excl_p2_pass              (excl_p2_pass),
      .o_excl_p3_valid             (excl_p3_valid),
      .o_excl_p3_excl_load         (excl_p3_excl_load),
      .o_excl_p3_write             (excl_p3_write),
      .o_excl_p3_addr              (excl_p3_addr),
      .o_excl_p3_lpid              (excl_p3_lpid),
      .o_excl_p3_copy_back         (excl_p3_copy_back),
      .o_excl_p3_trk               (excl_p3_trk),
      .o_snp_cmd_valid             (snp_cmd_valid),
      .o_snp_cmd                   (snp_cmd),
      .i_snp_done_valid            (snp_done_valid),
      .i_snp_done                  (snp_done),
      .o_mem_cmd_valid             (mem_cmd_valid),
      .o_mem_cmd                   (mem_cmd),
      .i_mem_cmd_ready             (mem_cmd_ready),
      .i_mem_wb_avail              (mem_wb_avail),
      .i_mem_wb_idx                (mem_wb_idx),
      .o_mem_wb_take               (mem_wb_take),
      .o_mem_wb_addr               (mem_wb_addr),
      .o_mem_wb_maint              (mem_wb_maint),
      .i_mem_wb_maint_done         (mem_wb_maint_done),
      .i_mem_evt_valid             (mem_evt_valid),
      .i_mem_evt                   (mem_evt),
      .i_mem_req_left_valid        (mem_req_left_valid),
      .i_mem_req_left_trk          (mem_req_left_trk),
      .o_dbuf_clear_valid          (dbuf_clear_valid),
      .o_dbuf_clear_trk            (dbuf_clear_trk),
      .o_dbuf_zero_valid           (dbuf_zero_valid),
      .o_dbuf_zero_trk             (dbuf_zero_trk),
      .i_dbuf_full                 (dbuf_full),
      .i_atomic_slot_avail         (atomic_slot_avail),
      .o_atomic_alloc_valid        (atomic_alloc_valid),
      .o_atomic_alloc_trk          (atomic_alloc_trk),
      .o_atomic_alloc_opcode       (atomic_alloc_opcode),
      .o_atomic_alloc_size         (atomic_alloc_size),
      .o_atomic_alloc_offset       (atomic_alloc_offset),
      .o_atomic_exec_valid         (atomic_exec_valid),
      .o_atomic_exec_trk           (atomic_exec_trk),
      .i_atomic_exec_ready         (atomic_exec_ready),
      .i_atomic_done_valid         (atomic_done_valid),
      .i_atomic_done_trk           (atomic_done_trk),
      .i_comp_ack_valid            (comp_ack_valid),
      .i_comp_ack_trk              (comp_ack_trk),
      .i_wdat_valid                (wdat_valid),
      .i_wdat                      (wdat),
      .o_rsp_valid                 (trk_rsp_valid),
      .o_rsp                       (trk_rsp),
      .i_rsp_ready                 (trk_rsp_ready),
      .o_dat_valid                 (trk_dat_valid),
      .o_dat_hdr                   (trk_dat_hdr),
      .i_dat_ready                 (trk_dat_ready),
      .i_dat_sent_valid            (dat_sent_valid),
      .i_dat_sent_mem              (dat_sent_mem),
      .i_dat_sent_hdr              (dat_sent_hdr),
      .i_dbuf_err_valid            (dbuf_err_valid),
      .o_store_victim_valid        (store_victim_valid),
      .o_store_victim_trk          (store_victim_trk),
      .o_store_victim_addr         (store_victim_addr),
      .o_store_rpl_trk             (store_rpl_trk),
      .i_store_rpl_req             (store_rpl_req),
      .o_store_rsp_trk             (store_rsp_trk),
      .i_store_rsp_src_id          (store_rsp_src_id),
      .i_store_rsp_txn_id          (store_rsp_txn_id),
      .i_store_rsp_qos             (store_rsp_qos),
      .o_store_dat_trk             (store_dat_trk),
      .i_store_dat_src_id          (store_dat_src_id),
      .i_store_dat_txn_id          (store_dat_txn_id),
      .i_store_dat_qos             (store_dat_qos),
      .o_store_mem_trk             (store_mem_trk),
      .i_store_mem_addr            (store_mem_addr),
      .i_store_mem_src_id          (store_mem_src_id),
      .i_store_mem_txn_id          (store_mem_txn_id),
      .i_store_mem_qos             (store_mem_qos),
      .i_store_mem_exp_comp_ack    (store_mem_exp_comp_ack),
      .o_store_slc_trk             (store_slc_trk),
      .i_store_slc_addr            (store_slc_addr),
      .o_store_snp_trk             (store_snp_trk),
      .i_store_snp_addr            (store_snp_addr),
      .i_store_snp_qos             (store_snp_qos),
      .i_store_snp_src_id          (store_snp_src_id),
      .i_store_snp_txn_id          (store_snp_txn_id),
      .i_store_err_addr            (store_err_addr),
      .i_store_err_src_id          (store_err_src_id),
      .i_store_dbuf_err_addr       (store_dbuf_err_addr),
      .o_dbuf_err                  ({err[ERR_LANE_DBUF_B], err[ERR_SRC_DBUF]}),
      .o_err                       (err[ERR_SRC_TRACKER]),
      .o_err_cancel                (err[ERR_LANE_TRK_CANCEL]),
      .o_cnt_slc_hit               (cnt_slc_hit),
      .o_cnt_slc_miss              (cnt_slc_miss),
      .o_cnt_sf_victim             (cnt_sf_victim)
  );

  th_trk_store #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_trk_store (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[RST_TRK_STORE]),
      .i_home_nid        (home_nid),
      .i_alloc_valid     (ing_req_ready),
      .i_alloc_trk       (ing_req_trk),
      .i_alloc_req       (ing_req),
      .i_victim_valid    (store_victim_valid),
      .i_victim_trk      (store_victim_trk),
      .i_victim_addr     (store_victim_addr),
      .i_rpl_trk         (store_rpl_trk),
      .o_rpl_req         (store_rpl_req),
      .i_rsp_trk         (store_rsp_trk),
      .o_rsp_src_id      (store_rsp_src_id),
      .o_rsp_txn_id      (store_rsp_txn_id),
      .o_rsp_qos         (store_rsp_qos),
      .i_dat_trk         (store_dat_trk),
      .o_dat_src_id      (store_dat_src_id),
      .o_dat_txn_id      (store_dat_txn_id),
      .o_dat_qos         (store_dat_qos),
      .i_mem_trk         (store_mem_trk),
      .o_mem_addr        (store_mem_addr),
      .o_mem_src_id      (store_mem_src_id),
      .o_mem_txn_id      (store_mem_txn_id),
      .o_mem_qos         (store_mem_qos),
      .o_mem_exp_comp_ack(store_mem_exp_comp_ack),
      .i_slc_trk         (store_slc_trk),
      .o_slc_addr        (store_slc_addr),
      .i_snp_trk         (store_snp_trk),
      .o_snp_addr        (store_snp_addr),
      .o_snp_qos         (store_snp_qos),
      .o_snp_src_id      (store_snp_src_id),
      .o_snp_txn_id      (store_snp_txn_id),
      .i_err_trk         (wdat.trk),
      .o_err_addr        (store_err_addr),
      .o_err_src_id      (store_err_src_id),
      .i_dbuf_err_trk    (dbuf_err_trk),
      .o_dbuf_err_addr   (store_dbuf_err_addr)
  );

  th_hazard #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES),
      .SF_SETS     (SF_SETS),
      .SLC_SETS    (SLC_SETS)
  ) u_hazard (
      .i_clk                    (i_clk),
      .i_rst_n                  (unit_rst_n[RST_HAZARD]),
      .i_p0_valid               (hz_p0_valid),
      .i_p0_addr                (hz_p0_addr),
      .i_p0_trk                 (hz_p0_trk),
      .i_p0_maint               (hz_p0_maint),
      .o_p1_sf_lock             (hz_p1_sf_lock),
      .o_p1_slc_lock            (hz_p1_slc_lock),
      .o_p1_own_sf_way_valid    (hz_p1_own_sf_way_valid),
      .o_p1_own_sf_way          (hz_p1_own_sf_way),
      .o_p2_match               (hz_p2_match),
      .o_p2_tail                (hz_p2_tail),
      .o_p2_own                 (hz_p2_own),
      .o_p2_own_slc_way_valid   (hz_p2_own_slc_way_valid),
      .o_p2_own_slc_way         (hz_p2_own_slc_way),
      .o_p2_slc_lock            (slc_p2_lock),
      .i_p2_victim_valid        (hz_p2_victim_valid),
      .i_p2_victim_addr         (hz_p2_victim_addr),
      .i_p3_valid               (hz_p3_valid),
      .i_p3_insert              (hz_p3_insert),
      .i_p3_waiter              (hz_p3_waiter),
      .i_p3_trk                 (hz_p3_trk),
      .i_p3_addr                (hz_p3_addr),
      .i_p3_sf_way_valid        (hz_p3_sf_way_valid),
      .i_p3_sf_way              (hz_p3_sf_way),
      .i_p3_slc_way_valid       (hz_p3_slc_way_valid),
      .i_p3_slc_way             (hz_p3_slc_way),
      .i_p3_victim_valid        (hz_p3_victim_valid),
      .i_p3_victim_trk          (hz_p3_victim_trk),
      .i_p3_victim_slc_way_valid(hz_p3_victim_slc_way_valid),
      .i_p3_victim_slc_way      (hz_p3_victim_slc_way),
      .o_p3_victim_waits        (hz_p3_victim_waits),
      .i_p3_wb_valid            (hz_p3_wb_valid),
      .i_p3_wb                  (hz_p3_wb),
      .i_p3_wb_addr             (hz_p3_wb_addr),
      .i_p3_wb_on_victim        (hz_p3_wb_on_victim),
      .i_p3_wb_slc_way_valid    (hz_p3_wb_slc_way_valid),
      .i_p3_wb_slc_way          (hz_p3_wb_slc_way),
      .i_trk_release_valid      (hz_trk_release_valid),
      .i_trk_release            (hz_trk_release),
      .i_wb_release_valid       (hz_wb_release_valid),
      .i_wb_release             (hz_wb_release),
      .o_wake_valid             (hz_wake_valid),
      .o_wake_trk               (hz_wake_trk)
  );

  th_sf #(
      .SF_SETS(SF_SETS)
  ) u_sf (
      .i_clk                  (i_clk),
      .i_rst_n                (unit_rst_n[RST_SF]),
      .o_init_done            (sf_init_done),
      .i_p0_valid             (sf_p0_valid),
      .i_p0_addr              (sf_p0_addr),
      .o_p0_bank_block        (sf_p0_bank_block),
      .o_wbuf_valid           (sf_wbuf_valid),
      .o_wbuf_addr            (sf_wbuf_addr),
      .o_p2_hit               (sf_p2_hit),
      .o_p2_hit_way           (sf_p2_hit_way),
      .o_p2_presence          (sf_p2_presence),
      .o_p2_owner_valid       (sf_p2_owner_valid),
      .o_p2_owner             (sf_p2_owner),
      .o_p2_err_single        (sf_p2_err_single),
      .o_p2_err_double        (sf_p2_err_double),
      .i_p1_lock              (hz_p1_sf_lock),
      .i_p1_own_way_valid     (hz_p1_own_sf_way_valid),
      .i_p1_own_way           (hz_p1_own_sf_way),
      .o_p2_alloc_avail       (sf_p2_alloc_avail),
      .o_p2_alloc_way         (sf_p2_alloc_way),
      .o_p2_victim_valid      (sf_p2_victim_valid),
      .o_p2_victim_addr       (sf_p2_victim_addr),
      .o_p2_victim_presence   (sf_p2_victim_presence),
      .o_p2_victim_owner_valid(sf_p2_victim_owner_valid),
      .o_p2_victim_owner      (sf_p2_victim_owner),
      .i_p3_valid             (sf_p3_valid),
      .i_p3_write             (sf_p3_write),
      .i_p3_scrub             (sf_p3_scrub),
      .i_p3_way               (sf_p3_way),
      .i_p3_entry_valid       (sf_p3_entry_valid),
      .i_p3_presence          (sf_p3_presence),
      .i_p3_owner_valid       (sf_p3_owner_valid),
      .i_p3_owner             (sf_p3_owner),
      .o_err                  (err[ERR_SRC_SF])
  );

  th_slc #(
      .SLC_SETS    (SLC_SETS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES)
  ) u_slc (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[RST_SLC]),
      .o_init_done       (slc_init_done),
      .i_cfg             (cfg),
      .i_p0_valid        (slc_p0_valid),
      .i_p0_addr         (slc_p0_addr),
      .o_p0_bank_block   (slc_p0_bank_block),
      .o_wbuf_valid      (slc_wbuf_valid),
      .o_wbuf_addr       (slc_wbuf_addr),
      .o_wbuf_spare_valid(slc_wbuf_spare_valid),
      .o_wbuf_spare_addr (slc_wbuf_spare_addr),
      .o_p0_data_block   (slc_p0_data_block),
      .o_p2_hit          (slc_p2_hit),
      .o_p2_hit_way      (slc_p2_hit_way),
      .o_p2_hit_dirty    (slc_p2_hit_dirty),
      .o_p2_err_single   (slc_p2_err_single),
      .o_p2_err_double   (slc_p2_err_double),
      .i_p1_lock         (hz_p1_slc_lock),
      .i_p1_pgroup       (slc_p1_pgroup),
      .o_p2_alloc_avail  (slc_p2_alloc_avail),
      .o_p2_alloc_way    (slc_p2_alloc_way),
      .o_p2_victim_valid (slc_p2_victim_valid),
      .o_p2_victim_dirty (slc_p2_victim_dirty),
      .o_p2_victim_addr  (slc_p2_victim_addr),
      .i_p2_sfv_valid    (sf_p2_victim_valid),
      .i_p2_sfv_addr     (sf_p2_victim_addr),
      .o_p3_sfv_hit      (slc_p3_sfv_hit),
      .o_p3_sfv_way      (slc_p3_sfv_way),
      .o_p3_sfv_dirty    (slc_p3_sfv_dirty),
      .i_p2_read_way     (slc_p2_read_way),
      .o_p2_read_valid   (slc_p2_read_valid),
      .o_p2_read_dirty   (slc_p2_read_dirty),
      .o_p2_read_addr    (slc_p2_read_addr),
      .i_p3_valid        (slc_p3_valid),
      .i_p3_fill         (slc_p3_fill),
      .i_p3_set_dirty    (slc_p3_set_dirty),
      .i_p3_invalidate   (slc_p3_invalidate),
      .i_p3_touch        (slc_p3_touch),
      .i_p3_scrub        (slc_p3_scrub),
      .i_p3_way          (slc_p3_way),
      .i_p3_dirty        (slc_p3_dirty),
      .i_p3_sfv_set_dirty(slc_p3_sfv_set_dirty),
      .i_p3_clean        (slc_p3_clean),
      .i_p3_data_valid   (slc_p3_data_valid),
      .i_p3_data_cmd     (slc_p3_data_cmd),
      .i_sched_data_valid(slc_sched_data_valid && !atomic_guard),
      .i_sched_data_cmd  (slc_sched_data_cmd),
      .i_sched_data_addr (slc_sched_data_addr),
      .o_sched_data_ready(slc_sched_data_ready),
      .o_dbuf_rd_valid   (slc_dbuf_rd_valid),
      .o_dbuf_rd_trk     (slc_dbuf_rd_trk),
      .i_dbuf_rd_data    (dbuf_rdb_data),
      .i_dbuf_rd_poison  (dbuf_rdb_poison),
      .o_rd_valid        (slc_rd_valid),
      .o_rd_to_wb        (slc_rd_to_wb),
      .o_rd_trk          (slc_rd_trk),
      .o_rd_wb           (slc_rd_wb),
      .o_rd_data         (slc_rd_data),
      .o_rd_poison       (slc_rd_poison),
      .o_wr_done_valid   (slc_wr_done_valid),
      .o_wr_done_trk     (slc_wr_done_trk),
      .o_err             (err[ERR_SRC_SLC]),
      .o_err_data        (err[ERR_LANE_SLC_DATA])
  );

  th_excl u_excl (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n[RST_EXCL]),
      .i_p1_valid    (excl_p1_valid),
      .i_p1_addr     (excl_p1_addr),
      .i_p1_src      (excl_p1_src),
      .i_p1_lpid     (excl_p1_lpid),
      .i_p2_excl     (excl_p2_excl),
      .i_p2_snoopable(excl_p2_snoopable),
      .i_p2_sf_hit   (sf_p2_hit),
      .i_p2_presence (sf_p2_presence),
      .o_p2_pass     (excl_p2_pass),
      .i_p3_valid    (excl_p3_valid),
      .i_p3_excl_load(excl_p3_excl_load),
      .i_p3_write    (excl_p3_write),
      .i_p3_addr     (excl_p3_addr),
      .i_p3_lpid     (excl_p3_lpid),
      .i_p3_copy_back(excl_p3_copy_back),
      .i_p3_trk      (excl_p3_trk),
      .i_cb_valid    (wdat_valid),
      .i_cb_trk      (wdat.trk),
      .i_cb_dirty    ((wdat.resp inside {RESP_UC_PD, RESP_SD_PD}) && !wdat.be_empty)
  );

  th_snoop #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_snoop (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n[RST_SNOOP]),
      .i_home_nid    (home_nid),
      .i_cmd_valid   (snp_cmd_valid),
      .i_cmd         (snp_cmd),
      .o_tx_snp_flitv(tx_snp_flitv),
      .o_tx_snp_flit (tx_snp_flit),
      .i_tx_snp_lcrdv(tx_snp_lcrdv),
      .i_rsp_valid   (snp_rsp_valid),
      .i_rsp         (snp_rsp),
      .i_dat_valid   (snp_dat_valid),
      .i_dat         (snp_dat),
      .i_dat_src     (snp_dat_src),
      .o_done_valid  (snp_done_valid),
      .o_done        (snp_done),
      .o_cnt_snoop   (cnt_snoop)
  );

  th_mem #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES)
  ) u_mem (
      .i_clk             (i_clk),
      .i_rst_n           (unit_rst_n[RST_MEM]),
      .i_home_nid        (home_nid),
      .i_cfg             (cfg),
      .i_cmd_valid       (mem_cmd_valid),
      .i_cmd             (mem_cmd),
      .o_cmd_ready       (mem_cmd_ready),
      .o_wb_avail        (mem_wb_avail),
      .o_wb_idx          (mem_wb_idx),
      .i_wb_take         (mem_wb_take),
      .i_wb_addr         (mem_wb_addr),
      .i_wb_maint        (mem_wb_maint),
      .o_wb_maint_done   (mem_wb_maint_done),
      .i_wb_fill_valid   (slc_rd_valid && slc_rd_to_wb),
      .i_wb_fill         (slc_rd_wb),
      .i_wb_fill_data    (slc_rd_data),
      .i_wb_fill_poison  (slc_rd_poison),
      .o_wb_release_valid(hz_wb_release_valid),
      .o_wb_release      (hz_wb_release),
      .o_tx_req_flitv    (tx_req_flitv),
      .o_tx_req_flit     (tx_req_flit),
      .i_tx_req_lcrdv    (tx_req_lcrdv),
      .i_rsp_valid       (mem_rsp_valid),
      .i_rsp             (mem_rsp),
      .i_dat_valid       (mem_dat_valid),
      .i_dat             (mem_dat),
      .o_dbuf_wr_valid   (mem_dbuf_wr_valid),
      .o_dbuf_wr         (mem_dbuf_wr),
      .o_dat_valid       (mem_dat_req_valid),
      .o_dat_hdr         (mem_dat_hdr),
      .i_dat_ready       (mem_dat_ready),
      .i_dat_sent_valid  (dat_sent_valid && dat_sent_mem),
      .i_dat_sent_hdr    (dat_sent_hdr),
      .i_wb_rd_valid     (wb_rd_valid),
      .i_wb_rd           (wb_rd),
      .o_wb_rd_data      (wb_rd_data),
      .o_wb_rd_poison    (wb_rd_poison),
      .o_evt_valid       (mem_evt_valid),
      .o_evt             (mem_evt),
      .o_req_left_valid  (mem_req_left_valid),
      .o_req_left_trk    (mem_req_left_trk),
      .o_err             (err[ERR_SRC_MEM]),
      .o_err_rsp         (err[ERR_LANE_MEM_RSP]),
      .o_err_dat         (err[ERR_LANE_MEM_DAT]),
      .o_cnt_read        (cnt_mem_read),
      .o_cnt_write       (cnt_mem_write)
  );

  th_dbuf #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_dbuf (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n[RST_DBUF]),
      .i_clear_valid(dbuf_clear_valid),
      .i_clear_trk  (dbuf_clear_trk),
      .i_zero_valid (dbuf_zero_valid),
      .i_zero_trk   (dbuf_zero_trk),
      .i_wr1_valid  (dbuf_wr1_valid),
      .i_wr1        (dbuf_wr1),
      .i_wr2_valid  (dbuf_wr2_valid),
      .i_wr2        (dbuf_wr2),
      .i_rda_valid  (dbuf_rda_valid),
      .i_rda_trk    (dbuf_rda_trk),
      .o_rda_data   (dbuf_rda_data),
      .o_rda_be     (dbuf_rda_be),
      .o_rda_poison (dbuf_rda_poison),
      .i_rdb_valid  (dbuf_rdb_valid),
      .i_rdb_trk    (dbuf_rdb_trk),
      .o_rdb_data   (dbuf_rdb_data),
      .o_rdb_be     (dbuf_rdb_be),
      .o_rdb_poison (dbuf_rdb_poison),
      .o_full       (dbuf_full),
      .o_err_valid  (dbuf_err_valid),
      .o_err_trk    (dbuf_err_trk),
      .i_alloc      (dbuf_alloc)
  );

  th_dat_tx u_dat_tx (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RST_DAT_TX]),
      .i_home_nid      (home_nid),
      .i_trk_valid     (trk_dat_valid),
      .i_trk_hdr       (trk_dat_hdr),
      .o_trk_ready     (trk_dat_ready),
      .i_mem_valid     (mem_dat_req_valid),
      .i_mem_hdr       (mem_dat_hdr),
      .o_mem_ready     (mem_dat_ready),
      .o_dbuf_rd_valid (dbuf_rda_valid),
      .o_dbuf_rd_trk   (dbuf_rda_trk),
      .i_dbuf_rd_data  (dbuf_rda_data),
      .i_dbuf_rd_be    (dbuf_rda_be),
      .i_dbuf_rd_poison(dbuf_rda_poison),
      .o_wb_rd_valid   (wb_rd_valid),
      .o_wb_rd         (wb_rd),
      .i_wb_rd_data    (wb_rd_data),
      .i_wb_rd_poison  (wb_rd_poison),
      .o_sent_valid    (dat_sent_valid),
      .o_sent_mem      (dat_sent_mem),
      .o_sent_hdr      (dat_sent_hdr),
      .o_tx_dat_flitv  (tx_dat_flitv),
      .o_tx_dat_flit   (tx_dat_flit),
      .i_tx_dat_lcrdv  (tx_dat_lcrdv)
  );

  th_atomic #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_atomic (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RST_ATOMIC]),
      .o_slot_avail    (atomic_slot_avail),
      .i_alloc_valid   (atomic_alloc_valid),
      .i_alloc_trk     (atomic_alloc_trk),
      .i_alloc_opcode  (atomic_alloc_opcode),
      .i_alloc_size    (atomic_alloc_size),
      .i_alloc_offset  (atomic_alloc_offset),
      .o_trk_atomic    (trk_atomic),
      .i_opnd_valid    (atomic_opnd_valid),
      .i_opnd_trk      (atomic_opnd_trk),
      .i_opnd_data     (atomic_opnd_data),
      .i_opnd_be       (atomic_opnd_be),
      .i_exec_valid    (atomic_exec_valid),
      .i_exec_trk      (atomic_exec_trk),
      .o_exec_ready    (atomic_exec_ready),
      .o_dbuf_rd_valid (atomic_dbuf_rd_valid),
      .o_dbuf_rd_trk   (atomic_dbuf_rd_trk),
      .i_dbuf_rd_gnt   (atomic_dbuf_rd_gnt),
      .i_dbuf_rd_data  (dbuf_rdb_data),
      .i_dbuf_rd_poison(dbuf_rdb_poison),
      .o_wr_valid      (atomic_wr_valid),
      .o_wr            (atomic_wr),
      .i_wr_gnt        (atomic_wr_gnt),
      .o_done_valid    (atomic_done_valid),
      .o_done_trk      (atomic_done_trk)
  );

  th_regs #(
      .SLICE_ID    (SLICE_ID),
      .NUM_TRACKERS(NUM_TRACKERS),
      .SLC_SETS    (SLC_SETS)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (unit_rst_n[RST_REGS]),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_prdata     (o_prdata),
      .o_pready     (regs_pready),
      .o_pslverr    (o_pslverr),
      .o_cfg        (cfg),
      .i_init_done  (init_done),
      .o_maint_valid(maint_valid),
      .o_maint_op   (maint_op),
      .o_maint_set  (maint_set),
      .o_maint_way  (maint_way),
      .i_maint_ready(maint_ready),
      .i_maint_done (maint_done),
      .i_err        (err),
      .i_cnt        (cnt),
      .o_irq        (regs_irq)
  );

  // ---------------------------------------------------------------------------
  // Inbound routing and tx_rsp
  // ---------------------------------------------------------------------------

  th_rsp_route #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_rsp_route (
      .i_clk           (i_clk),
      .i_rst_n         (unit_rst_n[RST_RSP_ROUTE]),
      .i_link_en       (init_done),
      .i_rx_rsp_flitv  (i_rx_rsp_flitv),
      .i_rx_rsp_flit   (rsp_flit_t'(i_rx_rsp_flit)),
      .o_rx_rsp_lcrdv  (rx_rsp_lcrdv),
      .o_snp_valid     (snp_rsp_valid),
      .o_snp           (snp_rsp),
      .o_comp_ack_valid(comp_ack_valid),
      .o_comp_ack_trk  (comp_ack_trk),
      .o_mem_valid     (mem_rsp_valid),
      .o_mem           (mem_rsp),
      .o_err           (err[ERR_SRC_ROUTE])
  );

  th_dat_route #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_dat_route (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n[RST_DAT_ROUTE]),
      .i_link_en     (init_done),
      .i_rx_dat_flitv(i_rx_dat_flitv),
      .i_rx_dat_flit (dat_flit_t'(i_rx_dat_flit)),
      .o_rx_dat_lcrdv(rx_dat_lcrdv),
      .i_trk_atomic  (trk_atomic),
      .o_dbuf_valid  (route_dbuf_wr_valid),
      .o_dbuf        (route_dbuf_wr),
      .o_wdat_valid  (wdat_valid),
      .o_wdat        (wdat),
      .o_snp_valid   (snp_dat_valid),
      .o_snp         (snp_dat),
      .o_snp_src     (snp_dat_src),
      .o_opnd_valid  (atomic_opnd_valid),
      .o_opnd_trk    (atomic_opnd_trk),
      .o_opnd_data   (atomic_opnd_data),
      .o_opnd_be     (atomic_opnd_be),
      .o_mem_valid   (mem_dat_valid),
      .o_mem         (mem_dat),
      .o_err_valid   (err_dat_valid),
      .o_err_src     (err_dat_src),
      .o_unexpected  (err[ERR_LANE_ROUTE_DAT])
  );

  th_rsp_tx u_rsp_tx (
      .i_clk         (i_clk),
      .i_rst_n       (unit_rst_n[RST_RSP_TX]),
      .i_trk_valid   (trk_rsp_valid),
      .i_trk         (trk_rsp),
      .o_trk_ready   (trk_rsp_ready),
      .i_ing_valid   (ing_rsp_valid),
      .i_ing         (ing_rsp),
      .o_ing_ready   (ing_rsp_ready),
      .o_tx_rsp_flitv(tx_rsp_flitv),
      .o_tx_rsp_flit (tx_rsp_flit),
      .i_tx_rsp_lcrdv(tx_rsp_lcrdv)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_atomic_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (atomic_rd_wait_r < ATOMIC_WAIT_W'(ATOMIC_WAIT_LIMIT))
      && (atomic_wr_wait_r < ATOMIC_WAIT_W'(ATOMIC_WAIT_LIMIT)))
  else $error("th_home: atomic request waited %0d cycles for the line buffer", ATOMIC_WAIT_LIMIT);
`endif

endmodule
