// =============================================================================
// th_sf.sv : snoop filter tag banks, lookup, victim choice and update
// =============================================================================

module th_sf
  import th_pkg::*;
#(
    parameter int unsigned SF_SETS = FULL_SF_SETS
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done, // sweep finished, stays high until reset

    // P0: launch the row read (bank = set[1:0])
    input logic i_p0_valid,
    input line_addr_t i_p0_addr,
    output logic [TAG_BANKS-1:0] o_p0_bank_block, // bank must not be read this cycle (write buffer must drain)
    output logic [TAG_BANKS-1:0] o_wbuf_valid,    // same-set interlock: sets held by the bank write buffers
    output line_addr_t [TAG_BANKS-1:0] o_wbuf_addr,  // low bits carry the set index

    // P2: lookup result (corrected words)
    output logic      o_p2_hit,
    output way_t      o_p2_hit_way,
    output presence_t o_p2_presence,
    output logic      o_p2_owner_valid,
    output cluster_t  o_p2_owner,
    output logic      o_p2_err_single,   // some entry had a correctable error
    output logic      o_p2_err_double,   // some entry had an uncorrectable error

    // P2: allocation on a miss. The inherited record wins, then an unlocked
    // invalid way, then a pseudo-random unlocked valid way (the victim). The
    // locked ways and the record come from th_hazard at P1.
    input logic [SF_WAYS-1:0] i_p1_lock,
    input logic i_p1_own_way_valid,
    input way_t i_p1_own_way,
    output logic o_p2_alloc_avail,
    output way_t o_p2_alloc_way,
    output logic o_p2_victim_valid,  // the allocated way holds another valid line
    output line_addr_t o_p2_victim_addr,
    output presence_t o_p2_victim_presence,
    output logic o_p2_victim_owner_valid,
    output cluster_t o_p2_victim_owner,

    // P3: commit. One way is written (or the row is scrubbed), through the write buffer.
    input logic      i_p3_valid,
    input logic      i_p3_write,        // write entry i_p3_way of the row read at P0
    input logic      i_p3_scrub,        // write the corrected row back, no other change
    input way_t      i_p3_way,
    input logic      i_p3_entry_valid,  // 0 invalidates the way
    input presence_t i_p3_presence,
    input logic      i_p3_owner_valid,
    input cluster_t  i_p3_owner,

    output err_evt_t o_err
);

  localparam int unsigned SET_W = $clog2(SF_SETS);
  localparam int unsigned BANK_W = $clog2(TAG_BANKS);
  localparam int unsigned TAG_W = tag_width(SF_SETS);
  localparam int unsigned DATA_W = TAG_W + NUM_CLUSTERS + 1 + CLUSTER_W;
  localparam int unsigned CHECK_W = th_secded_pkg::check_width(DATA_W);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;

  typedef struct packed {
    tag_t      tag;
    presence_t presence;
    logic      owner_valid;
    cluster_t  owner;
  } entry_t;

  typedef struct packed {
    logic [CHECK_W-1:0] check;
    entry_t             data;
  } word_t;

  typedef word_t [SF_WAYS-1:0] row_t;

  localparam int unsigned ROW_W = $bits(row_t);

  function automatic way_t first_way(logic [SF_WAYS-1:0] vec);
    way_t result;
    result = '0;
    for (int w = SF_WAYS - 1; w >= 0; w--) begin
      if (vec[w]) result = way_t'(w);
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
  /* verilator lint_off UNUSEDSIGNAL */
  // the SF array is built without the spare row
  logic                            wbuf_spare_valid;
  logic [    SET_W-1:0]            wbuf_spare_set;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_busy
    assign p3_busy[b]     = p3_valid_r && (p3_addr_r[BANK_W-1:0] == BANK_W'(b));
    assign o_wbuf_addr[b] = line_addr_t'(wbuf_set[b]);
  end

  th_tag_array #(
      .SETS     (SF_SETS),
      .ROW_W    (ROW_W),
      .SPARE_ROW(1'b0)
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
      .o_wbuf_spare_valid(wbuf_spare_valid),
      .o_wbuf_spare_set  (wbuf_spare_set)
  );

  // ---------------------------------------------------------------------------
  // P1: correct and compare
  // ---------------------------------------------------------------------------

  row_t                 p1_row;
  logic   [SF_WAYS-1:0] p1_single;
  logic   [SF_WAYS-1:0] p1_double;
  logic   [SF_WAYS-1:0] p1_way_valid;
  logic   [SF_WAYS-1:0] p1_hit_vec;
  tag_t                 p1_tag;
  entry_t               p1_hit_entry;

  assign p1_tag = p1_addr_r[LINE_ADDR_W-1:SET_W];

  for (genvar w = 0; w < SF_WAYS; w++) begin : g_decode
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
        .i_data  (p1_row_raw[w].data),
        .i_check (p1_row_raw[w].check),
        .o_data  (corrected_data),
        .o_check (corrected_check),
        .o_error (error),
        .o_single(p1_single[w]),
        .o_double(p1_double[w])
    );

    // An uncorrectable entry is dropped here, so the hit, the allocation and
    // every later write of the row all see it as invalid.
    assign p1_row[w]       = p1_double[w] ? '0 : {corrected_check, corrected_data};
    assign p1_way_valid[w] = |p1_row[w].data.presence;
    assign p1_hit_vec[w]   = p1_way_valid[w] && (p1_row[w].data.tag == p1_tag);
  end

  always_comb begin
    p1_hit_entry = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (p1_hit_vec[w]) p1_hit_entry = p1_hit_entry | p1_row[w].data;
    end
  end

  // ---------------------------------------------------------------------------
  // P2 registers
  // ---------------------------------------------------------------------------

  row_t                    p2_row_r;
  logic      [SF_WAYS-1:0] p2_way_valid_r;
  logic                    p2_hit_r;
  way_t                    p2_hit_way_r;
  presence_t               p2_presence_r;
  logic                    p2_owner_valid_r;
  cluster_t                p2_owner_r;
  logic                    p2_err_single_r;
  logic                    p2_err_double_r;

  always_ff @(posedge i_clk) begin
    p2_row_r         <= p1_row;
    p2_way_valid_r   <= p1_way_valid;
    p2_hit_r         <= |p1_hit_vec;
    p2_hit_way_r     <= first_way(p1_hit_vec);
    p2_presence_r    <= p1_hit_entry.presence;
    p2_owner_valid_r <= p1_hit_entry.owner_valid;
    p2_owner_r       <= p1_hit_entry.owner;
    p2_err_single_r  <= |p1_single;
    p2_err_double_r  <= |p1_double;
  end

  assign o_p2_hit         = p2_hit_r;
  assign o_p2_hit_way     = p2_hit_way_r;
  assign o_p2_presence    = p2_presence_r;
  assign o_p2_owner_valid = p2_owner_valid_r;
  assign o_p2_owner       = p2_owner_r;
  assign o_p2_err_single  = p2_err_single_r;
  assign o_p2_err_double  = p2_err_double_r;

  // ---------------------------------------------------------------------------
  // P2: allocation
  // ---------------------------------------------------------------------------

  // The locked ways and the record are registered here, so the allocation
  // and the victim's fields start at flops of this unit.
  logic [SF_WAYS-1:0] p2_lock_r;
  logic               p2_own_way_valid_r;
  way_t               p2_own_way_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_lock_r          <= '0;
      p2_own_way_valid_r <= 1'b0;
    end else begin
      p2_lock_r          <= i_p1_lock;
      p2_own_way_valid_r <= i_p1_own_way_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_own_way_r <= i_p1_own_way;
  end

  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'hACE1;

  logic [LFSR_W-1:0] lfsr_r;
  logic [LFSR_W-1:0] lfsr_nxt;

  // x^16 + x^14 + x^13 + x^11 + 1, advanced every cycle
  assign lfsr_nxt = {lfsr_r[LFSR_W-2:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lfsr_r <= LFSR_SEED;
    else lfsr_r <= lfsr_nxt;
  end

  logic   [SF_WAYS-1:0] unlocked;
  logic   [SF_WAYS-1:0] free_ways;
  logic   [SF_WAYS-1:0] upper_ways;
  logic   [SF_WAYS-1:0] upper_unlocked;
  way_t                 random_start;
  way_t                 random_way;
  way_t                 alloc_way;
  entry_t               alloc_entry;

  assign random_start   = lfsr_r[WAY_W-1:0];
  assign unlocked       = ~p2_lock_r;
  assign free_ways      = unlocked & ~p2_way_valid_r;

  // Pseudo-random pick: the first unlocked way at or above the LFSR start,
  // wrapping to the lowest. Every unlocked way is valid when this is used.
  assign upper_ways     = ~((SF_WAYS'(1) << random_start) - SF_WAYS'(1));
  assign upper_unlocked = unlocked & upper_ways;
  assign random_way     = |upper_unlocked ? first_way(upper_unlocked) : first_way(unlocked);

  always_comb begin
    if (p2_own_way_valid_r) alloc_way = p2_own_way_r;
    else if (|free_ways) alloc_way = first_way(free_ways);
    else alloc_way = random_way;
  end

  assign alloc_entry             = p2_row_r[alloc_way].data;

  assign o_p2_alloc_avail        = p2_own_way_valid_r || (|unlocked);
  assign o_p2_alloc_way          = alloc_way;
  assign o_p2_victim_valid       = o_p2_alloc_avail && !p2_hit_r && p2_way_valid_r[alloc_way];
  assign o_p2_victim_addr        = {alloc_entry.tag, p2_addr_r[SET_W-1:0]};
  assign o_p2_victim_presence    = alloc_entry.presence;
  assign o_p2_victim_owner_valid = alloc_entry.owner_valid;
  assign o_p2_victim_owner       = alloc_entry.owner;

  // ---------------------------------------------------------------------------
  // P3: commit
  // ---------------------------------------------------------------------------

  row_t                 p3_row_r;
  entry_t               new_entry;
  logic   [CHECK_W-1:0] new_check;

  always_ff @(posedge i_clk) begin
    p3_row_r <= p2_row_r;
  end

  assign new_entry = '{
          tag: p3_addr_r[LINE_ADDR_W-1:SET_W],
          presence: i_p3_presence,
          owner_valid: i_p3_owner_valid,
          owner: i_p3_owner
      };

  th_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_enc (
      .i_data (new_entry),
      .o_check(new_check)
  );

  assign commit = i_p3_valid && (i_p3_write || i_p3_scrub);

  always_comb begin
    commit_row = p3_row_r;
    if (i_p3_write) begin
      commit_row[i_p3_way] = i_p3_entry_valid ? {new_check, new_entry} : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------

  always_comb begin
    o_err       = '0;
    o_err.valid = p2_valid_r && (p2_err_single_r || p2_err_double_r);
    o_err.code  = p2_err_double_r ? ERR_SF_TAG_UE : ERR_SF_TAG_CE;
    o_err.addr  = p2_addr_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_p0_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p0_valid |-> o_init_done)
  else $error("th_sf: pass launched before the sweep finished");

  a_p0_set_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p0_valid |-> !(p1_valid_r && (p1_addr_r[SET_W-1:0] == i_p0_addr[SET_W-1:0])) &&
      !(p2_valid_r && (p2_addr_r[SET_W-1:0] == i_p0_addr[SET_W-1:0])) &&
      !(p3_valid_r && (p3_addr_r[SET_W-1:0] == i_p0_addr[SET_W-1:0])))
  else $error("th_sf: same-set interlock violated");

  a_p3_follows_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p3_valid |-> p3_valid_r)
  else $error("th_sf: P3 commit without a pass");

  a_p3_entry_has_presence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_p3_valid && i_p3_write && i_p3_entry_valid) |-> (|i_p3_presence))
  else $error("th_sf: valid entry written with empty presence");

  a_p3_owner_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_p3_valid && i_p3_write && i_p3_entry_valid && i_p3_owner_valid) |->
      i_p3_presence[i_p3_owner])
  else $error("th_sf: owner not in the presence vector");

  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_r |-> $onehot0(p1_hit_vec))
  else $error("th_sf: line present in two ways");

  a_victim_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && !p2_own_way_valid_r && o_p2_alloc_avail) |-> !p2_lock_r[alloc_way])
  else $error("th_sf: locked way chosen");

  a_lfsr_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lfsr_r != '0)
  else $error("th_sf: LFSR stuck at zero");
`endif

endmodule
