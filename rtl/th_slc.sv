// =============================================================================
// th_slc.sv : system-level cache tags, allocation and data banks
// =============================================================================

module th_slc
  import th_pkg::*;
#(
    parameter int unsigned SLC_SETS     = FULL_SLC_SETS,
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS,
    parameter int unsigned WB_ENTRIES   = FULL_WB_ENTRIES
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    /* verilator lint_off UNUSEDSIGNAL */
    // only the partition masks are used here
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // P0: launch the tag row read (bank = set[1:0])
    input logic i_p0_valid,
    input line_addr_t i_p0_addr,
    output logic [TAG_BANKS-1:0] o_p0_bank_block,
    output logic [TAG_BANKS-1:0] o_wbuf_valid,
    output line_addr_t [TAG_BANKS-1:0] o_wbuf_addr,
    output logic o_wbuf_spare_valid,
    output line_addr_t o_wbuf_spare_addr,
    output logic o_p0_data_block,  // data command queue cannot take one more P3 read

    // P2: lookup result (corrected words)
    output logic o_p2_hit,
    output way_t o_p2_hit_way,
    output logic o_p2_hit_dirty,
    output logic o_p2_err_single,
    output logic o_p2_err_double,

    // P2: allocation. Invalid unlocked way in the group's mask, else PLRU unlocked way in the mask.
    // The locked ways and the partition group are given at P1.
    input  logic       [SLC_WAYS-1:0] i_p1_lock,
    input  pgroup_t                   i_p1_pgroup,
    output logic                      o_p2_alloc_avail,
    output way_t                      o_p2_alloc_way,
    output logic                      o_p2_victim_valid,
    output logic                      o_p2_victim_dirty,
    output line_addr_t                o_p2_victim_addr,

    // P2: the SF victim's copy in this SLC row (same SLC set), result registered into P3
    input  logic       i_p2_sfv_valid,
    input  line_addr_t i_p2_sfv_addr,
    output logic       o_p3_sfv_hit,
    output way_t       o_p3_sfv_way,
    output logic       o_p3_sfv_dirty,

    // P2: set/way maintenance read of one way of the row
    input  way_t       i_p2_read_way,
    output logic       o_p2_read_valid,
    output logic       o_p2_read_dirty,
    output line_addr_t o_p2_read_addr,

    // P3: commit on the row read at P0
    input logic i_p3_valid,
    input logic i_p3_fill,           // retag i_p3_way to the pass's line, valid, dirty = i_p3_dirty
    input logic i_p3_set_dirty,      // set the dirty bit of the hit way (i_p3_way)
    input logic i_p3_invalidate,     // invalidate i_p3_way
    input logic i_p3_touch,          // PLRU update for i_p3_way
    input logic i_p3_scrub,          // write the corrected row back, no other change
    input way_t i_p3_way,
    input logic i_p3_dirty,
    input logic i_p3_sfv_set_dirty,  // mark the SF victim's SLC copy dirty
    input logic i_p3_clean,          // clear the dirty bit of i_p3_way

    // data commands, served in issue order. Port 0 (P3) is always accepted; port 1 has ready.
    // A scheduler command names the line it reads, which only the error log uses.
    input  logic          i_p3_data_valid,
    input  slc_data_cmd_t i_p3_data_cmd,
    input  logic          i_sched_data_valid,
    input  slc_data_cmd_t i_sched_data_cmd,
    input  line_addr_t    i_sched_data_addr,
    output logic          o_sched_data_ready,

    // write data from line buffer read port B, one cycle after the request
    output logic         o_dbuf_rd_valid,
    output trk_idx_t     o_dbuf_rd_trk,
    input  line_data_t   i_dbuf_rd_data,
    input  line_poison_t i_dbuf_rd_poison,

    // read data (corrected; uncorrectable words poisoned) to a line buffer or a write-back entry
    output logic         o_rd_valid,
    output logic         o_rd_to_wb,
    output trk_idx_t     o_rd_trk,
    output wb_idx_t      o_rd_wb,
    output line_data_t   o_rd_data,
    output line_poison_t o_rd_poison,

    // data write finished
    output logic     o_wr_done_valid,
    output trk_idx_t o_wr_done_trk,

    // tag errors, and data errors on their own lane
    output err_evt_t o_err,
    output err_evt_t o_err_data
);

  localparam int unsigned SET_W = $clog2(SLC_SETS);
  localparam int unsigned BANK_W = $clog2(TAG_BANKS);
  localparam int unsigned TAG_W = tag_width(SLC_SETS);
  localparam int unsigned DATA_W = TAG_W + 2;
  localparam int unsigned CHECK_W = th_secded_pkg::check_width(DATA_W);
  localparam int unsigned PLRU_W = SLC_WAYS - 1;
  localparam int unsigned LEVELS = $clog2(SLC_WAYS);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SLC_WAYS-1:0] way_mask_t;
  typedef logic [PLRU_W-1:0] plru_t;

  typedef struct packed {
    tag_t tag;
    logic valid;
    logic dirty;
  } entry_t;

  typedef struct packed {
    logic [CHECK_W-1:0] check;
    entry_t             data;
  } word_t;

  // PLRU bits are left without a code because a flipped bit only changes a
  // victim choice.
  typedef struct packed {
    plru_t                plru;
    word_t [SLC_WAYS-1:0] ways;
  } row_t;

  localparam int unsigned ROW_W = $bits(row_t);

  function automatic way_t first_way(way_mask_t vec);
    way_t result;
    result = '0;
    for (int w = SLC_WAYS - 1; w >= 0; w--) begin
      if (vec[w]) result = way_t'(w);
    end
    return result;
  endfunction

  // Tree PLRU in heap order: node n has children 2n+1 (lower ways) and 2n+2.
  // A node bit of 1 sends the victim search to the upper half.
  function automatic int plru_node(int level, int way);
    return (1 << level) - 1 + (way >> (LEVELS - level));
  endfunction

  function automatic logic plru_upper(int level, int way);
    return ((way >> (LEVELS - 1 - level)) & 1) == 1;
  endfunction

  // Ways of the other half at one node on the path to a way
  function automatic way_mask_t plru_sibling(int level, int way);
    way_mask_t   mask;
    int unsigned base;
    base = (way >> (LEVELS - 1 - level)) ^ 1;
    mask = '0;
    for (int w = 0; w < SLC_WAYS; w++) mask[w] = (w >> (LEVELS - 1 - level)) == base;
    return mask;
  endfunction

  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t result;
    result = bits;
    for (int level = 0; level < LEVELS; level++) begin
      result[plru_node(level, int'(way))] = !plru_upper(level, int'(way));
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Pass pipeline
  // ---------------------------------------------------------------------------

  logic       p1_valid_r;
  logic       p2_valid_r;
  logic       p3_valid_r;
  line_addr_t p1_addr_r;
  line_addr_t p2_addr_r;
  line_addr_t p3_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
    end else begin
      p1_valid_r <= i_p0_valid;
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_addr_r <= i_p0_addr;
    p2_addr_r <= p1_addr_r;
    p3_addr_r <= p2_addr_r;
  end

  // ---------------------------------------------------------------------------
  // Tag banks
  // ---------------------------------------------------------------------------

  logic [TAG_BANKS-1:0]            p3_busy;
  logic                            commit;
  row_t                            commit_row;
  row_t                            p1_row_raw;
  logic [TAG_BANKS-1:0][SET_W-1:0] wbuf_set;
  logic [    SET_W-1:0]            wbuf_spare_set;

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_busy
    assign p3_busy[b]     = p3_valid_r && (p3_addr_r[BANK_W-1:0] == BANK_W'(b));
    assign o_wbuf_addr[b] = line_addr_t'(wbuf_set[b]);
  end

  assign o_wbuf_spare_addr = line_addr_t'(wbuf_spare_set);

  // Every hit commits its PLRU touch, so back-to-back passes to one bank
  // need a second buffered row to avoid blocking P0.
  th_tag_array #(
      .SETS     (SLC_SETS),
      .ROW_W    (ROW_W),
      .SPARE_ROW(1'b1)
  ) u_array (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (o_init_done),
      .i_rd_valid        (i_p0_valid),
      .i_rd_set          (i_p0_addr[SET_W-1:0]),
      .o_rd_row          (p1_row_raw),
      .i_p3_busy         (p3_busy),
      .o_bank_block      (o_p0_bank_block),
      .i_wr_valid        (commit),
      .i_wr_set          (p3_addr_r[SET_W-1:0]),
      .i_wr_row          (commit_row),
      .o_wbuf_valid      (o_wbuf_valid),
      .o_wbuf_set        (wbuf_set),
      .o_wbuf_spare_valid(o_wbuf_spare_valid),
      .o_wbuf_spare_set  (wbuf_spare_set)
  );

  // ---------------------------------------------------------------------------
  // P1: correct and compare
  // ---------------------------------------------------------------------------

  row_t      p1_row;
  way_mask_t p1_single;
  way_mask_t p1_double;
  way_mask_t p1_way_valid;
  way_mask_t p1_way_dirty;
  way_mask_t p1_hit_vec;
  tag_t      p1_tag;

  assign p1_tag      = p1_addr_r[LINE_ADDR_W-1:SET_W];
  assign p1_row.plru = p1_row_raw.plru;

  for (genvar w = 0; w < SLC_WAYS; w++) begin : g_decode
    entry_t               corrected_data;
    logic   [CHECK_W-1:0] corrected_check;
    /* verilator lint_off UNUSEDSIGNAL */
    // single and double already cover a nonzero syndrome
    logic                 error;
    /* verilator lint_on UNUSEDSIGNAL */

    th_secded_dec #(
        .DATA_W (DATA_W),
        .CHECK_W(CHECK_W)
    ) u_dec (
        .i_data  (p1_row_raw.ways[w].data),
        .i_check (p1_row_raw.ways[w].check),
        .o_data  (corrected_data),
        .o_check (corrected_check),
        .o_error (error),
        .o_single(p1_single[w]),
        .o_double(p1_double[w])
    );

    // An uncorrectable entry is dropped here, so the hit, the allocation and
    // every later write of the row all see it as invalid.
    assign p1_row.ways[w]  = p1_double[w] ? '0 : {corrected_check, corrected_data};
    assign p1_way_valid[w] = p1_row.ways[w].data.valid;
    assign p1_way_dirty[w] = p1_row.ways[w].data.dirty;
    assign p1_hit_vec[w]   = p1_way_valid[w] && (p1_row.ways[w].data.tag == p1_tag);
  end

  // ---------------------------------------------------------------------------
  // P2 registers and lookup result
  // ---------------------------------------------------------------------------

  row_t      p2_row_r;
  way_mask_t p2_way_valid_r;
  way_mask_t p2_way_dirty_r;
  logic      p2_hit_r;
  way_t      p2_hit_way_r;
  logic      p2_hit_dirty_r;
  logic      p2_err_single_r;
  logic      p2_err_double_r;

  always_ff @(posedge i_clk) begin
    p2_row_r        <= p1_row;
    p2_way_valid_r  <= p1_way_valid;
    p2_way_dirty_r  <= p1_way_dirty;
    p2_hit_r        <= |p1_hit_vec;
    p2_hit_way_r    <= first_way(p1_hit_vec);
    p2_hit_dirty_r  <= |(p1_hit_vec & p1_way_dirty);
    p2_err_single_r <= |p1_single;
    p2_err_double_r <= |p1_double;
  end

  assign o_p2_hit        = p2_hit_r;
  assign o_p2_hit_way    = p2_hit_way_r;
  assign o_p2_hit_dirty  = p2_hit_dirty_r;
  assign o_p2_err_single = p2_err_single_r;
  assign o_p2_err_double = p2_err_double_r;

  // ---------------------------------------------------------------------------
  // P2: allocation
  // ---------------------------------------------------------------------------

  way_mask_t allowed_r;
  way_mask_t allowed;
  way_mask_t allowed_free;
  way_mask_t free_pick;
  way_mask_t plru_pick;
  way_mask_t alloc_pick;
  way_t      alloc_way;
  tag_t      victim_tag;

  // The ways the pass may take are registered at P1, so the allocation and
  // the victim's fields start at flops of this unit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) allowed_r <= '0;
    else allowed_r <= i_cfg.part_mask[i_p1_pgroup] & ~i_p1_lock;
  end

  assign allowed      = allowed_r;
  assign allowed_free = allowed & ~p2_way_valid_r;

  // PLRU walk restricted to the allowed ways, flattened per way: a way is
  // picked when every node on its path points to it or has no allowed way on
  // the other side.
  always_comb begin
    for (int w = 0; w < SLC_WAYS; w++) begin
      plru_pick[w] = allowed[w];
      for (int level = 0; level < LEVELS; level++) begin
        if (!((p2_row_r.plru[plru_node(
                level, w
            )] == plru_upper(
                level, w
            )) || ((allowed & plru_sibling(
                level, w
            )) == '0)))
          plru_pick[w] = 1'b0;
      end
    end
  end

  // Lowest free way, each bit from its own OR of the lower ways
  always_comb begin
    for (int w = 0; w < SLC_WAYS; w++) begin
      free_pick[w] = allowed_free[w] && ((allowed_free & way_mask_t'((1 << w) - 1)) == '0);
    end
  end

  assign alloc_pick = |allowed_free ? free_pick : plru_pick;
  assign alloc_way  = first_way(alloc_pick);

  // One-hot AND-OR of the victim tag, to keep the way encoder off this path
  always_comb begin
    victim_tag = '0;
    for (int w = 0; w < SLC_WAYS; w++) begin
      victim_tag |= p2_row_r.ways[w].data.tag & {TAG_W{alloc_pick[w]}};
    end
  end

`ifndef SYNTHESIS
  way_mask_t p3_allowed_r;

  always_ff @(posedge i_clk) begin
    p3_allowed_r <= allowed;
  end
`endif

  assign o_p2_alloc_avail  = |allowed;
  assign o_p2_alloc_way    = alloc_way;
  assign o_p2_victim_valid = o_p2_alloc_avail && !p2_hit_r && (allowed_free == '0);
  assign o_p2_victim_dirty = |(alloc_pick & p2_way_dirty_r);
  assign o_p2_victim_addr  = {victim_tag, p2_addr_r[SET_W-1:0]};

  // ---------------------------------------------------------------------------
  // P2: SF victim copy
  // ---------------------------------------------------------------------------

  way_mask_t sfv_match;
  logic      p3_sfv_hit_r;
  way_t      p3_sfv_way_r;
  logic      p3_sfv_dirty_r;

  for (genvar w = 0; w < SLC_WAYS; w++) begin : g_sfv
    assign sfv_match[w] = p2_way_valid_r[w] &&
        (p2_row_r.ways[w].data.tag == i_p2_sfv_addr[LINE_ADDR_W-1:SET_W]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) p3_sfv_hit_r <= 1'b0;
    else p3_sfv_hit_r <= p2_valid_r && i_p2_sfv_valid && (|sfv_match);
  end

  always_ff @(posedge i_clk) begin
    p3_sfv_way_r   <= first_way(sfv_match);
    p3_sfv_dirty_r <= |(sfv_match & p2_way_dirty_r);
  end

  assign o_p3_sfv_hit   = p3_sfv_hit_r;
  assign o_p3_sfv_way   = p3_sfv_way_r;
  assign o_p3_sfv_dirty = p3_sfv_dirty_r;

  // ---------------------------------------------------------------------------
  // P2: set/way read
  // ---------------------------------------------------------------------------

  // The way is registered a cycle ahead of its use, so the select runs from
  // flops and no path crosses the unit from port to port. A set/way command
  // holds its way from acceptance to its end, and th_tracker checks that the
  // way has not moved when the command's pass reaches P2.
  way_t p2_read_way_r;

  always_ff @(posedge i_clk) begin
    p2_read_way_r <= i_p2_read_way;
  end

  assign o_p2_read_valid = p2_way_valid_r[p2_read_way_r];
  assign o_p2_read_dirty = p2_way_dirty_r[p2_read_way_r];
  assign o_p2_read_addr  = {p2_row_r.ways[p2_read_way_r].data.tag, p2_addr_r[SET_W-1:0]};

  // ---------------------------------------------------------------------------
  // P3: commit
  // ---------------------------------------------------------------------------

  row_t                 p3_row_r;
  entry_t               way_entry;
  logic   [CHECK_W-1:0] way_check;
  entry_t               sfv_entry;
  logic   [CHECK_W-1:0] sfv_check;
  logic                 way_change;

  always_ff @(posedge i_clk) begin
    p3_row_r <= p2_row_r;
  end

  always_comb begin
    way_entry = p3_row_r.ways[i_p3_way].data;
    if (i_p3_fill) begin
      way_entry.tag   = p3_addr_r[LINE_ADDR_W-1:SET_W];
      way_entry.valid = 1'b1;
      way_entry.dirty = i_p3_dirty;
    end
    if (i_p3_set_dirty) way_entry.dirty = 1'b1;
    if (i_p3_clean) way_entry.dirty = 1'b0;
  end

  always_comb begin
    sfv_entry       = p3_row_r.ways[p3_sfv_way_r].data;
    sfv_entry.dirty = 1'b1;
  end

  th_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_way_enc (
      .i_data (way_entry),
      .o_check(way_check)
  );

  th_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_sfv_enc (
      .i_data (sfv_entry),
      .o_check(sfv_check)
  );

  assign way_change = i_p3_fill || i_p3_set_dirty || i_p3_invalidate || i_p3_clean;
  assign commit = i_p3_valid && (way_change || i_p3_touch || i_p3_scrub || i_p3_sfv_set_dirty);

  always_comb begin
    commit_row = p3_row_r;
    if (i_p3_sfv_set_dirty) commit_row.ways[p3_sfv_way_r] = {sfv_check, sfv_entry};
    if (i_p3_invalidate) commit_row.ways[i_p3_way] = '0;
    else if (way_change) commit_row.ways[i_p3_way] = {way_check, way_entry};
    if (i_p3_touch) commit_row.plru = plru_touch(p3_row_r.plru, i_p3_way);
  end

  // ---------------------------------------------------------------------------
  // Data banks
  // ---------------------------------------------------------------------------

  // A P3 read names the line held in its way when the row was read, the hit
  // line or the victim, because the data banks hold no tag.
  err_evt_t   data_err;
  line_addr_t p3_data_addr;

  assign p3_data_addr = {p3_row_r.ways[i_p3_data_cmd.way].data.tag, p3_addr_r[SET_W-1:0]};

  th_slc_data #(
      .SLC_SETS    (SLC_SETS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES)
  ) u_data (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_passes_in_flight(2'(p1_valid_r) + 2'(p2_valid_r) + 2'(p3_valid_r)),
      .o_p0_data_block   (o_p0_data_block),
      .i_p3_data_valid   (i_p3_data_valid),
      .i_p3_data_cmd     (i_p3_data_cmd),
      .i_p3_data_addr    (p3_data_addr),
      .i_sched_data_valid(i_sched_data_valid),
      .i_sched_data_cmd  (i_sched_data_cmd),
      .i_sched_data_addr (i_sched_data_addr),
      .o_sched_data_ready(o_sched_data_ready),
      .o_dbuf_rd_valid   (o_dbuf_rd_valid),
      .o_dbuf_rd_trk     (o_dbuf_rd_trk),
      .i_dbuf_rd_data    (i_dbuf_rd_data),
      .i_dbuf_rd_poison  (i_dbuf_rd_poison),
      .o_rd_valid        (o_rd_valid),
      .o_rd_to_wb        (o_rd_to_wb),
      .o_rd_trk          (o_rd_trk),
      .o_rd_wb           (o_rd_wb),
      .o_rd_data         (o_rd_data),
      .o_rd_poison       (o_rd_poison),
      .o_wr_done_valid   (o_wr_done_valid),
      .o_wr_done_trk     (o_wr_done_trk),
      .o_err             (data_err)
  );

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------

  always_comb begin
    o_err       = '0;
    o_err.valid = p2_valid_r && (p2_err_single_r || p2_err_double_r);
    o_err.code  = p2_err_double_r ? ERR_SLC_TAG_UE : ERR_SLC_TAG_CE;
    o_err.addr  = p2_addr_r;
  end

  assign o_err_data = data_err;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_p0_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p0_valid |-> o_init_done)
  else $error("th_slc: pass launched before the sweep finished");

  a_p0_set_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p0_valid |-> !(p1_valid_r && (p1_addr_r[SET_W-1:0] == i_p0_addr[SET_W-1:0])) &&
      !(p2_valid_r && (p2_addr_r[SET_W-1:0] == i_p0_addr[SET_W-1:0])) &&
      !(p3_valid_r && (p3_addr_r[SET_W-1:0] == i_p0_addr[SET_W-1:0])))
  else $error("th_slc: same-set interlock violated");

  a_p3_follows_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_p3_valid || i_p3_data_valid) |-> p3_valid_r)
  else $error("th_slc: P3 commit or data command without a pass");

  a_p3_one_way_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p3_valid |-> !(i_p3_invalidate && (i_p3_fill || i_p3_set_dirty)))
  else $error("th_slc: invalidate combined with fill or set dirty");

  a_sfv_dirty_needs_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_p3_valid && i_p3_sfv_set_dirty) |-> (p3_sfv_hit_r &&
      !((i_p3_fill || i_p3_invalidate) && (i_p3_way == p3_sfv_way_r))))
  else $error("th_slc: SF victim dirty bit without its copy, or on the way being replaced");

  a_p3_data_own_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p3_data_valid |-> (i_p3_data_cmd.set[SET_W-1:0] == p3_addr_r[SET_W-1:0]))
  else $error("th_slc: P3 data command outside the pass's set");

  a_sfv_same_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && i_p2_sfv_valid) |-> (i_p2_sfv_addr[SET_W-1:0] == p2_addr_r[SET_W-1:0]))
  else $error("th_slc: SF victim outside the pass's SLC set");

  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_r |-> $onehot0(p1_hit_vec))
  else $error("th_slc: line present in two ways");

  a_plru_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r |-> ((allowed == '0) ? (plru_pick == '0) : $onehot(
      plru_pick
  )))
  else $error("th_slc: restricted PLRU pick not one-hot");

  a_fill_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_p3_valid && i_p3_fill) |-> p3_allowed_r[i_p3_way])
  else $error("th_slc: fill outside the partition mask of the pass's group");

  a_alloc_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && o_p2_alloc_avail) |-> allowed[alloc_way])
  else $error("th_slc: allocation outside the mask or on a locked way");
`endif

endmodule
