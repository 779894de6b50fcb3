// =============================================================================
// th_hazard.sv : per-line serialization table and locked-way masks
// =============================================================================

module th_hazard
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS,
    parameter int unsigned WB_ENTRIES   = FULL_WB_ENTRIES,
    parameter int unsigned SF_SETS      = FULL_SF_SETS,
    parameter int unsigned SLC_SETS     = FULL_SLC_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    // P0: the pass launched this cycle, registered here for the P1 compare
    input logic       i_p0_valid,
    input line_addr_t i_p0_addr,
    input trk_idx_t   i_p0_trk,
    input logic       i_p0_maint,  // set/way pass: no line compare, every line of the set locks

    // P1 results for th_sf and th_slc, which register them into P2. "Other"
    // means entries whose line differs from the pass's line, so a pass never
    // locks itself out of its own line's ways.
    output logic [SF_WAYS-1:0] o_p1_sf_lock,  // SF set ways recorded by owners of other lines
    output logic [SLC_WAYS-1:0] o_p1_slc_lock,  // same for the SLC set
    output logic o_p1_own_sf_way_valid,  // the pass's tracker owns its line and holds an SF way
    output way_t o_p1_own_sf_way,

    // P2 results
    output logic o_p2_match,  // another tracker or write-back entry owns this line
    output hz_idx_t o_p2_tail,  // tail of the line's chain
    output logic o_p2_own,  // the pass's tracker is already owner (woken pass)
    output logic o_p2_own_slc_way_valid,
    output way_t o_p2_own_slc_way,
    output logic [SLC_WAYS-1:0] o_p2_slc_lock,

    // P2: chosen SF victim line, compared with the table and registered into P3
    input logic       i_p2_victim_valid,
    input line_addr_t i_p2_victim_addr,

    // P3 commit for the pass
    input logic i_p3_valid,
    input logic i_p3_insert,  // new entry: owner if no match at P2, else waiter behind o_p2_tail
    input logic i_p3_waiter,  // link as waiter (match at P2)
    input trk_idx_t i_p3_trk,
    input line_addr_t i_p3_addr,
    input logic i_p3_sf_way_valid,  // way record of the line, also used if the chain emptied
    input way_t i_p3_sf_way,
    input logic i_p3_slc_way_valid,
    input way_t i_p3_slc_way,

    // P3: victim tracker for the SF victim. It becomes owner of the victim line, or a
    // waiter behind the chain already holding that line (o_p3_victim_waits).
    input  logic     i_p3_victim_valid,
    input  trk_idx_t i_p3_victim_trk,
    input  logic     i_p3_victim_slc_way_valid,
    input  way_t     i_p3_victim_slc_way,
    output logic     o_p3_victim_waits,

    // P3: write-back entry for a dirty SLC victim, a new owner that takes its
    // record from its first waiter
    input logic       i_p3_wb_valid,
    input wb_idx_t    i_p3_wb,
    input line_addr_t i_p3_wb_addr,
    input logic       i_p3_wb_on_victim,      // the entry's line is the SF victim's line
    input logic       i_p3_wb_slc_way_valid,  // line stays in the SLC (set/way clean)
    input way_t       i_p3_wb_slc_way,

    // releases, at most one of each per cycle
    input logic     i_trk_release_valid,
    input trk_idx_t i_trk_release,
    input logic     i_wb_release_valid,
    input wb_idx_t  i_wb_release,

    // trackers that became owner and must replay, one cycle after the table update
    output logic     [1:0] o_wake_valid,
    output trk_idx_t [1:0] o_wake_trk
);

  localparam int unsigned ENTRIES = NUM_TRACKERS + WB_ENTRIES;
  localparam int unsigned SF_SET_W = $clog2(SF_SETS);
  localparam int unsigned SLC_SET_W = $clog2(SLC_SETS);
  localparam int unsigned TRK_VEC_IDX_W = $clog2(NUM_TRACKERS);

  if (ENTRIES > 2 ** HZ_W) begin : g_bad_entries
    $error("th_hazard entries do not fit the hazard index");
  end

  if (SLC_SET_W > SF_SET_W) begin : g_bad_sets
    $error("th_hazard expects the SF set index to contain the SLC set index");
  end

  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [NUM_TRACKERS-1:0] trk_vec_t;

  function automatic hz_idx_t encode(entry_vec_t onehot);
    hz_idx_t result;
    result = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) result = result | (onehot[e] ? hz_idx_t'(e) : '0);
    return result;
  endfunction

  function automatic trk_vec_t prefix_up(trk_vec_t value);
    trk_vec_t result;
    result = value;
    for (int unsigned level = 0; (1 << level) < NUM_TRACKERS; level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  function automatic trk_vec_t prefix_down(trk_vec_t value);
    trk_vec_t result;
    result = value;
    for (int unsigned level = 0; (1 << level) < NUM_TRACKERS; level++) begin
      result = result | (result >> (1 << level));
    end
    return result;
  endfunction

  function automatic trk_idx_t encode_trk(trk_vec_t onehot);
    trk_idx_t result;
    result = '0;
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      result = result | (onehot[i] ? trk_idx_t'(i) : '0);
    end
    return result;
  endfunction

  function automatic logic entry_bit(entry_vec_t vector, hz_idx_t index);
    return |(vector & (entry_vec_t'(1) << index));
  endfunction

  // ---------------------------------------------------------------------------
  // Table
  // ---------------------------------------------------------------------------

  entry_vec_t entry_valid_r;
  entry_vec_t entry_valid_nxt;
  entry_vec_t entry_owner_r;
  entry_vec_t entry_owner_nxt;
  entry_vec_t entry_tail_r;
  entry_vec_t entry_tail_nxt;
  entry_vec_t entry_sf_valid_r;
  entry_vec_t entry_sf_valid_nxt;
  entry_vec_t entry_slc_valid_r;
  entry_vec_t entry_slc_valid_nxt;
  line_addr_t entry_addr_r        [ENTRIES];
  line_addr_t entry_addr_nxt      [ENTRIES];
  hz_idx_t    entry_next_r        [ENTRIES];
  hz_idx_t    entry_next_nxt      [ENTRIES];
  way_t       entry_sf_way_r      [ENTRIES];
  way_t       entry_sf_way_nxt    [ENTRIES];
  way_t       entry_slc_way_r     [ENTRIES];
  way_t       entry_slc_way_nxt   [ENTRIES];

  // ---------------------------------------------------------------------------
  // Releases
  // ---------------------------------------------------------------------------

  hz_idx_t    trk_release_idx;
  hz_idx_t    wb_release_idx;

  assign trk_release_idx = hz_idx_t'(i_trk_release);
  assign wb_release_idx  = hz_idx_t'(NUM_TRACKERS) + hz_idx_t'(i_wb_release);

  function automatic logic released(hz_idx_t index);
    return (i_trk_release_valid && (index == trk_release_idx)) ||
        (i_wb_release_valid && (index == wb_release_idx));
  endfunction

  // Fields of the two releasing owners
  logic trk_rel_tail;
  hz_idx_t trk_rel_next;
  logic trk_rel_sf_valid;
  way_t trk_rel_sf_way;
  logic trk_rel_slc_valid;
  way_t trk_rel_slc_way;
  logic wb_rel_tail;
  hz_idx_t wb_rel_next;
  logic wb_rel_sf_valid;
  way_t wb_rel_sf_way;
  logic wb_rel_slc_valid;
  way_t wb_rel_slc_way;

  always_comb begin
    trk_rel_tail      = 1'b0;
    trk_rel_next      = '0;
    trk_rel_sf_valid  = 1'b0;
    trk_rel_sf_way    = '0;
    trk_rel_slc_valid = 1'b0;
    trk_rel_slc_way   = '0;
    for (int unsigned e = 0; e < NUM_TRACKERS; e++) begin
      if (trk_release_idx == hz_idx_t'(e)) begin
        trk_rel_tail      = trk_rel_tail | entry_tail_r[e];
        trk_rel_next      = trk_rel_next | entry_next_r[e];
        trk_rel_sf_valid  = trk_rel_sf_valid | entry_sf_valid_r[e];
        trk_rel_sf_way    = trk_rel_sf_way | entry_sf_way_r[e];
        trk_rel_slc_valid = trk_rel_slc_valid | entry_slc_valid_r[e];
        trk_rel_slc_way   = trk_rel_slc_way | entry_slc_way_r[e];
      end
    end
    wb_rel_tail      = 1'b0;
    wb_rel_next      = '0;
    wb_rel_sf_valid  = 1'b0;
    wb_rel_sf_way    = '0;
    wb_rel_slc_valid = 1'b0;
    wb_rel_slc_way   = '0;
    for (int unsigned e = NUM_TRACKERS; e < ENTRIES; e++) begin
      if (wb_release_idx == hz_idx_t'(e)) begin
        wb_rel_tail      = wb_rel_tail | entry_tail_r[e];
        wb_rel_next      = wb_rel_next | entry_next_r[e];
        wb_rel_sf_valid  = wb_rel_sf_valid | entry_sf_valid_r[e];
        wb_rel_sf_way    = wb_rel_sf_way | entry_sf_way_r[e];
        wb_rel_slc_valid = wb_rel_slc_valid | entry_slc_valid_r[e];
        wb_rel_slc_way   = wb_rel_slc_way | entry_slc_way_r[e];
      end
    end
  end

  logic trk_handover;
  logic wb_handover;

  assign trk_handover = i_trk_release_valid && !trk_rel_tail;
  assign wb_handover  = i_wb_release_valid && !wb_rel_tail;

  // ---------------------------------------------------------------------------
  // P1 compare
  // ---------------------------------------------------------------------------

  // The pass is registered here rather than in th_tracker, so the masks
  // leave this unit from its own flops and th_sf and th_slc can register
  // them.
  logic       p1_valid_r;
  line_addr_t p1_addr_r;
  trk_idx_t   p1_trk_r;
  logic       p1_maint_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r <= 1'b0;
      p1_maint_r <= 1'b0;
    end else begin
      p1_valid_r <= i_p0_valid;
      p1_maint_r <= i_p0_valid && i_p0_maint;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_addr_r <= i_p0_addr;
    p1_trk_r  <= i_p0_trk;
  end

  entry_vec_t line_hit;
  entry_vec_t sf_lock_hit;
  entry_vec_t slc_lock_hit;
  entry_vec_t self_onehot;
  logic p1_match;
  logic p1_own;
  hz_idx_t p1_tail;
  logic [SF_WAYS-1:0] p1_sf_lock;
  logic [SLC_WAYS-1:0] p1_slc_lock;
  logic p1_own_sf_valid;
  way_t p1_own_sf_way;
  logic p1_own_slc_valid;
  way_t p1_own_slc_way;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      line_hit[e] = entry_valid_r[e] && !p1_maint_r && (entry_addr_r[e] == p1_addr_r);
      self_onehot[e] = (hz_idx_t'(p1_trk_r) == hz_idx_t'(e));
      sf_lock_hit[e] = entry_valid_r[e] && entry_owner_r[e] && entry_sf_valid_r[e] &&
          !line_hit[e] && (entry_addr_r[e][SF_SET_W-1:0] == p1_addr_r[SF_SET_W-1:0]);
      slc_lock_hit[e] = entry_valid_r[e] && entry_owner_r[e] && entry_slc_valid_r[e] &&
          !line_hit[e] && (entry_addr_r[e][SLC_SET_W-1:0] == p1_addr_r[SLC_SET_W-1:0]);
    end

    p1_match = |(line_hit & entry_owner_r & ~self_onehot);
    p1_own = |(line_hit & entry_owner_r & self_onehot);
    p1_tail = encode(line_hit & entry_tail_r);

    p1_sf_lock = '0;
    p1_slc_lock = '0;
    p1_own_sf_valid = 1'b0;
    p1_own_sf_way = '0;
    p1_own_slc_valid = 1'b0;
    p1_own_slc_way = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (sf_lock_hit[e]) p1_sf_lock[entry_sf_way_r[e]] = 1'b1;
      if (slc_lock_hit[e]) p1_slc_lock[entry_slc_way_r[e]] = 1'b1;
      if (line_hit[e] && entry_owner_r[e] && self_onehot[e]) begin
        p1_own_sf_valid  = p1_own_sf_valid | entry_sf_valid_r[e];
        p1_own_sf_way    = p1_own_sf_way | entry_sf_way_r[e];
        p1_own_slc_valid = p1_own_slc_valid | entry_slc_valid_r[e];
        p1_own_slc_way   = p1_own_slc_way | entry_slc_way_r[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // P2 registers
  // ---------------------------------------------------------------------------

  // The chain's tail can only leave by releasing as sole owner, because no
  // other pass of the same set is in flight. A tail released after the
  // compare means the chain emptied before the pass commits.
  logic p2_valid_r;
  trk_idx_t p2_trk_r;
  logic p2_match_r;
  hz_idx_t p2_tail_r;
  logic p2_tail_gone_r;
  logic p2_own_r;
  logic p2_own_slc_valid_r;
  way_t p2_own_slc_way_r;
  logic [SF_WAYS-1:0] p2_sf_lock_r;
  logic [SLC_WAYS-1:0] p2_slc_lock_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r         <= 1'b0;
      p2_match_r         <= 1'b0;
      p2_tail_gone_r     <= 1'b0;
      p2_own_r           <= 1'b0;
      p2_own_slc_valid_r <= 1'b0;
      p2_sf_lock_r       <= '0;
      p2_slc_lock_r      <= '0;
    end else begin
      p2_valid_r         <= p1_valid_r;
      p2_match_r         <= p1_valid_r && p1_match;
      p2_tail_gone_r     <= released(p1_tail);
      p2_own_r           <= p1_valid_r && p1_own;
      p2_own_slc_valid_r <= p1_valid_r && p1_own_slc_valid;
      p2_sf_lock_r       <= o_p1_sf_lock;
      p2_slc_lock_r      <= o_p1_slc_lock;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_trk_r         <= p1_trk_r;
    p2_tail_r        <= p1_tail;
    p2_own_slc_way_r <= p1_own_slc_way;
  end

  assign o_p1_sf_lock           = p1_valid_r ? p1_sf_lock : '0;
  assign o_p1_slc_lock          = p1_valid_r ? p1_slc_lock : '0;
  assign o_p1_own_sf_way_valid  = p1_valid_r && p1_own_sf_valid;
  assign o_p1_own_sf_way        = p1_own_sf_way;

  assign o_p2_match             = p2_match_r;
  assign o_p2_tail              = p2_tail_r;
  assign o_p2_own               = p2_own_r;
  assign o_p2_own_slc_way_valid = p2_own_slc_valid_r;
  assign o_p2_own_slc_way       = p2_own_slc_way_r;
  assign o_p2_slc_lock          = p2_slc_lock_r;

  // ---------------------------------------------------------------------------
  // P2 victim compare
  // ---------------------------------------------------------------------------

  // A write-back entry has no record until its first waiter links, so an SF
  // victim can still fall on its line. The victim tracker then waits behind
  // the entry. Every entry is compared, although only that case can match.
  entry_vec_t victim_hit;
  logic p2_victim_match;
  hz_idx_t p2_victim_tail;

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      victim_hit[e] = entry_valid_r[e] && (entry_addr_r[e] == i_p2_victim_addr);
    end
    p2_victim_match = i_p2_victim_valid && (victim_hit != '0);
    p2_victim_tail  = encode(victim_hit & entry_tail_r);
  end

  // ---------------------------------------------------------------------------
  // P3 registers
  // ---------------------------------------------------------------------------

  logic p3_valid_r;
  trk_idx_t p3_trk_r;
  logic p3_match_r;
  hz_idx_t p3_tail_r;
  logic p3_tail_gone_r;
  logic p3_victim_valid_r;
  logic p3_victim_match_r;
  hz_idx_t p3_victim_tail_r;
  logic p3_victim_gone_r;
  line_addr_t p3_victim_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r        <= 1'b0;
      p3_match_r        <= 1'b0;
      p3_tail_gone_r    <= 1'b0;
      p3_victim_valid_r <= 1'b0;
      p3_victim_match_r <= 1'b0;
      p3_victim_gone_r  <= 1'b0;
    end else begin
      p3_valid_r        <= p2_valid_r;
      p3_match_r        <= p2_match_r;
      p3_tail_gone_r    <= p2_tail_gone_r || released(p2_tail_r);
      p3_victim_valid_r <= i_p2_victim_valid;
      p3_victim_match_r <= p2_victim_match;
      p3_victim_gone_r  <= released(p2_victim_tail);
    end
  end

  always_ff @(posedge i_clk) begin
    p3_trk_r         <= p2_trk_r;
    p3_tail_r        <= p2_tail_r;
    p3_victim_tail_r <= p2_victim_tail;
    p3_victim_addr_r <= i_p2_victim_addr;
  end

  // ---------------------------------------------------------------------------
  // P3 commit
  // ---------------------------------------------------------------------------

  hz_idx_t pass_idx;
  hz_idx_t victim_idx;
  hz_idx_t wb_idx;
  logic pass_gone;
  logic pass_owner_insert;
  logic pass_waiter_insert;
  logic pass_wake;
  logic pass_update;
  logic victim_behind_wb;
  logic victim_gone;
  logic victim_waiter_insert;
  logic victim_owner_insert;
  logic victim_wake;
  hz_idx_t victim_link;
  logic wb_first_waiter;

  assign pass_idx = hz_idx_t'(i_p3_trk);
  assign victim_idx = hz_idx_t'(i_p3_victim_trk);
  assign wb_idx = hz_idx_t'(NUM_TRACKERS) + hz_idx_t'(i_p3_wb);

  assign pass_gone = p3_tail_gone_r || released(p3_tail_r);
  assign pass_owner_insert = i_p3_valid && i_p3_insert && (!i_p3_waiter || pass_gone);
  assign pass_waiter_insert = i_p3_valid && i_p3_insert && i_p3_waiter && !pass_gone;
  assign pass_wake = i_p3_valid && i_p3_insert && i_p3_waiter && pass_gone;
  assign pass_update = i_p3_valid && !i_p3_insert && entry_bit(
      entry_valid_r, pass_idx
  ) && entry_bit(
      entry_owner_r, pass_idx
  );

  // The SLC victim and the SF victim of one pass can be the same line. The
  // write-back goes first, so the victim tracker queues behind the new entry.
  // th_tracker compares the two lines at P2 and registers the result, which
  // keeps a line compare off the path to o_p3_victim_waits.
  assign victim_behind_wb = i_p3_victim_valid && i_p3_wb_valid && i_p3_wb_on_victim;
  assign victim_gone = p3_victim_gone_r || released(p3_victim_tail_r);
  assign victim_waiter_insert = i_p3_victim_valid &&
      ((p3_victim_match_r && !victim_gone) || victim_behind_wb);
  assign victim_owner_insert = i_p3_victim_valid && !victim_waiter_insert;
  assign victim_wake = i_p3_victim_valid && p3_victim_match_r && victim_gone && !victim_behind_wb;
  assign victim_link = victim_behind_wb ? wb_idx : p3_victim_tail_r;

  assign o_p3_victim_waits = p3_victim_valid_r &&
      (p3_victim_match_r || (i_p3_wb_valid && i_p3_wb_on_victim));

  // The creating pass read the SF set of its own line, which can differ from
  // the victim line's SF set, so a write-back entry takes its record from its
  // first waiter. That pass read the line's own rows under the same-set
  // interlock, and from then on the SF way is locked for the whole chain.
  assign wb_first_waiter = pass_waiter_insert && (int'(p3_tail_r) >= int'(NUM_TRACKERS));

  always_comb begin
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      logic at_pass;
      logic at_victim;
      logic at_wb;
      logic owner_insert;
      logic waiter_insert;
      logic release_here;
      logic trk_heir;
      logic wb_heir;
      logic link_pass;
      logic link_victim;
      logic wb_record;

      at_pass = pass_idx == hz_idx_t'(e);
      at_victim = victim_idx == hz_idx_t'(e);
      at_wb = i_p3_wb_valid && (wb_idx == hz_idx_t'(e));
      owner_insert = (pass_owner_insert && at_pass) || (victim_owner_insert && at_victim) || at_wb;
      waiter_insert = (pass_waiter_insert && at_pass) || (victim_waiter_insert && at_victim);
      release_here = released(hz_idx_t'(e));
      trk_heir = trk_handover && (trk_rel_next == hz_idx_t'(e));
      wb_heir = wb_handover && (wb_rel_next == hz_idx_t'(e));
      link_pass = pass_waiter_insert && (p3_tail_r == hz_idx_t'(e));
      link_victim = victim_waiter_insert && (victim_link == hz_idx_t'(e));
      wb_record = wb_first_waiter && (p3_tail_r == hz_idx_t'(e));

      entry_valid_nxt[e] = (entry_valid_r[e] && !release_here) || owner_insert || waiter_insert;
      entry_owner_nxt[e] = owner_insert ||
          (!waiter_insert && (entry_owner_r[e] || trk_heir || wb_heir));
      entry_tail_nxt[e] = (owner_insert || waiter_insert || entry_tail_r[e]) &&
          !link_pass && !link_victim;
      entry_next_nxt[e] = link_pass ? pass_idx : (link_victim ? victim_idx : entry_next_r[e]);

      entry_addr_nxt[e] = entry_addr_r[e];
      if (at_pass && (pass_owner_insert || pass_waiter_insert)) entry_addr_nxt[e] = i_p3_addr;
      if (at_victim && i_p3_victim_valid) entry_addr_nxt[e] = p3_victim_addr_r;
      if (at_wb) entry_addr_nxt[e] = i_p3_wb_addr;

      entry_sf_valid_nxt[e]  = entry_sf_valid_r[e];
      entry_sf_way_nxt[e]    = entry_sf_way_r[e];
      entry_slc_valid_nxt[e] = entry_slc_valid_r[e];
      entry_slc_way_nxt[e]   = entry_slc_way_r[e];
      if ((at_pass && (pass_owner_insert || pass_update))) begin
        entry_sf_valid_nxt[e]  = i_p3_sf_way_valid;
        entry_sf_way_nxt[e]    = i_p3_sf_way;
        entry_slc_valid_nxt[e] = i_p3_slc_way_valid;
        entry_slc_way_nxt[e]   = i_p3_slc_way;
      end else if (at_victim && victim_owner_insert) begin
        entry_sf_valid_nxt[e]  = 1'b0;
        entry_slc_valid_nxt[e] = i_p3_victim_slc_way_valid;
        entry_slc_way_nxt[e]   = i_p3_victim_slc_way;
      end else if (trk_heir) begin
        entry_sf_valid_nxt[e]  = trk_rel_sf_valid;
        entry_sf_way_nxt[e]    = trk_rel_sf_way;
        entry_slc_valid_nxt[e] = trk_rel_slc_valid;
        entry_slc_way_nxt[e]   = trk_rel_slc_way;
      end else if (wb_heir) begin
        entry_sf_valid_nxt[e]  = wb_rel_sf_valid;
        entry_sf_way_nxt[e]    = wb_rel_sf_way;
        entry_slc_valid_nxt[e] = wb_rel_slc_valid;
        entry_slc_way_nxt[e]   = wb_rel_slc_way;
      end else if (wb_record) begin
        entry_sf_valid_nxt[e]  = i_p3_sf_way_valid;
        entry_sf_way_nxt[e]    = i_p3_sf_way;
        entry_slc_valid_nxt[e] = i_p3_slc_way_valid;
        entry_slc_way_nxt[e]   = i_p3_slc_way;
      end else if (at_wb) begin
        entry_sf_valid_nxt[e]  = 1'b0;
        entry_slc_valid_nxt[e] = i_p3_wb_slc_way_valid;
        entry_slc_way_nxt[e]   = i_p3_wb_slc_way;
      end else if (owner_insert || waiter_insert) begin
        entry_sf_valid_nxt[e]  = 1'b0;
        entry_slc_valid_nxt[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_valid_r     <= '0;
      entry_owner_r     <= '0;
      entry_tail_r      <= '0;
      entry_sf_valid_r  <= '0;
      entry_slc_valid_r <= '0;
    end else begin
      entry_valid_r     <= entry_valid_nxt;
      entry_owner_r     <= entry_owner_nxt;
      entry_tail_r      <= entry_tail_nxt;
      entry_sf_valid_r  <= entry_sf_valid_nxt;
      entry_slc_valid_r <= entry_slc_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_addr_r    <= entry_addr_nxt;
    entry_next_r    <= entry_next_nxt;
    entry_sf_way_r  <= entry_sf_way_nxt;
    entry_slc_way_r <= entry_slc_way_nxt;
  end

  // ---------------------------------------------------------------------------
  // Wake-ups
  // ---------------------------------------------------------------------------

  // Up to four trackers can become owner in one cycle (two hand-overs and two
  // emptied chains at P3), so wakes wait in a vector and leave two at a time.
  trk_vec_t wake_pending_r;
  trk_vec_t wake_pending_nxt;
  trk_vec_t wake_set;
  trk_vec_t wake_first;
  trk_vec_t wake_last;

  always_comb begin
    wake_set = '0;
    if (trk_handover) wake_set[trk_rel_next[TRK_VEC_IDX_W-1:0]] = 1'b1;
    if (wb_handover) wake_set[wb_rel_next[TRK_VEC_IDX_W-1:0]] = 1'b1;
    if (pass_wake) wake_set[i_p3_trk[TRK_VEC_IDX_W-1:0]] = 1'b1;
    if (victim_wake) wake_set[i_p3_victim_trk[TRK_VEC_IDX_W-1:0]] = 1'b1;
  end

  assign wake_first = wake_pending_r & ~(prefix_up(wake_pending_r) << 1);
  assign wake_last = wake_pending_r & ~(prefix_down(wake_pending_r) >> 1);
  assign wake_pending_nxt = (wake_pending_r & ~wake_first & ~wake_last) | wake_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wake_pending_r <= '0;
    else wake_pending_r <= wake_pending_nxt;
  end

  assign o_wake_valid[0] = wake_first != '0;
  assign o_wake_trk[0]   = encode_trk(wake_first);
  assign o_wake_valid[1] = (wake_last != '0) && (wake_last != wake_first);
  assign o_wake_trk[1]   = encode_trk(wake_last);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic table_one_owner;
  logic table_one_tail;
  logic table_reachable;
  logic table_record_owner;

  // Walk every chain from its owner and count the entries of each line
  always_comb begin
    int owners;
    int tails;
    int members;
    int walked;
    int current;
    owners = 0;
    tails = 0;
    members = 0;
    walked = 0;
    current = 0;
    table_one_owner = 1'b1;
    table_one_tail = 1'b1;
    table_reachable = 1'b1;
    table_record_owner = 1'b1;
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (entry_valid_r[e]) begin
        owners  = 0;
        tails   = 0;
        members = 0;
        for (int f = 0; f < int'(ENTRIES); f++) begin
          if (entry_valid_r[f] && (entry_addr_r[f] == entry_addr_r[e])) begin
            members++;
            if (entry_owner_r[f]) owners++;
            if (entry_tail_r[f]) tails++;
          end
        end
        if (owners != 1) table_one_owner = 1'b0;
        if (tails != 1) table_one_tail = 1'b0;
        if (!entry_owner_r[e] && (entry_sf_valid_r[e] || entry_slc_valid_r[e])) begin
          table_record_owner = 1'b0;
        end
        if (entry_owner_r[e]) begin
          walked  = 1;
          current = e;
          while (!entry_tail_r[current] && (walked <= int'(ENTRIES))) begin
            current = int'(entry_next_r[current]);
            if ((current >= int'(ENTRIES)) || !entry_valid_r[current] ||
                entry_owner_r[current] || (entry_addr_r[current] != entry_addr_r[e])) begin
              table_reachable = 1'b0;
              break;
            end
            walked++;
          end
          if (walked != members) table_reachable = 1'b0;
        end
      end
    end
  end

  a_one_owner_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_one_owner)
  else $error("th_hazard: a line has no owner or two owners");

  a_one_tail_per_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_one_tail)
  else $error("th_hazard: a line has no tail or two tails");

  a_chain_reachable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_reachable)
  else $error("th_hazard: chain broken or holds an unreachable entry");

  a_record_on_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) table_record_owner)
  else $error("th_hazard: waiter holds a way record");

  // The line of a write-back entry left the SLC when the entry was made,
  // unless a set/way clean kept it in the way that the entry records
  function automatic way_t slc_way_at(hz_idx_t index);
    way_t way;
    way = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) if (hz_idx_t'(e) == index) way = entry_slc_way_r[e];
    return way;
  endfunction

  a_wb_record_no_slc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wb_first_waiter && i_p3_slc_way_valid |->
      entry_bit(
      entry_slc_valid_r, p3_tail_r
  ) && (slc_way_at(
      p3_tail_r
  ) == i_p3_slc_way))
  else $error("th_hazard: waiter behind a write-back entry found its line in the SLC");

  // A record written at P3 names a way that no other line had locked at P1.
  // Otherwise the SF or SLC handed out a locked way as victim or hit.
  logic [SF_WAYS-1:0] p3_sf_lock_r;
  logic [SLC_WAYS-1:0] p3_slc_lock_r;
  logic p3_records;

  always_ff @(posedge i_clk) begin
    p3_sf_lock_r  <= p2_sf_lock_r;
    p3_slc_lock_r <= p2_slc_lock_r;
  end

  assign p3_records = pass_owner_insert || pass_update || wb_first_waiter;

  a_record_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_records |-> (!(i_p3_sf_way_valid && p3_sf_lock_r[i_p3_sf_way]) &&
      !(i_p3_slc_way_valid && p3_slc_lock_r[i_p3_slc_way])))
  else
    $error(
        "th_hazard: P3 records a way that another line holds locked (tracker %0d, SF %0b/%0d lock %h, SLC %0b/%0d lock %h)",
        i_p3_trk,
        i_p3_sf_way_valid,
        i_p3_sf_way,
        p3_sf_lock_r,
        i_p3_slc_way_valid,
        i_p3_slc_way,
        p3_slc_lock_r
    );

  // Owner inserts at P3 find no live entry of their line
  function automatic logic line_live(line_addr_t addr);
    logic found;
    found = 1'b0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (entry_valid_r[e] && (entry_addr_r[e] == addr) && !released(hz_idx_t'(e))) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  a_pass_sole_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_owner_insert |-> !line_live(
      i_p3_addr
  ))
  else $error("th_hazard: pass becomes owner of a line that already has one");

  a_victim_sole_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) victim_owner_insert |-> !line_live(
      p3_victim_addr_r
  ))
  else $error("th_hazard: victim tracker becomes owner of a line that already has one");

  a_wb_sole_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p3_wb_valid |-> !line_live(
      i_p3_wb_addr
  ))
  else $error("th_hazard: write-back entry becomes owner of a line that already has one");

  // The victim's SF way was unlocked at P1, so its line holds no record and
  // has no waiter
  a_victim_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p2_victim_valid |-> ((victim_hit & (entry_sf_valid_r | ~entry_owner_r)) == '0))
  else $error("th_hazard: SF victim is a line with a way record or a waiter");

  logic trk_release_ok;
  logic wb_release_ok;

  assign trk_release_ok = entry_bit(
      entry_valid_r, trk_release_idx
  ) && entry_bit(
      entry_owner_r, trk_release_idx
  );
  assign wb_release_ok = entry_bit(
      entry_valid_r, wb_release_idx
  ) && entry_bit(
      entry_owner_r, wb_release_idx
  );

  a_release_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_trk_release_valid || trk_release_ok) && (!i_wb_release_valid || wb_release_ok))
  else $error("th_hazard: release of an entry that is not an owner");

  a_heir_is_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!trk_handover || (int'(trk_rel_next) < int'(NUM_TRACKERS))) &&
      (!wb_handover || (int'(wb_rel_next) < int'(NUM_TRACKERS))))
  else $error("th_hazard: waiter that is not a tracker");

  a_insert_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!(i_p3_valid && i_p3_insert) || !entry_bit(
      entry_valid_r, pass_idx
  )) && (!i_p3_victim_valid || !entry_bit(
      entry_valid_r, victim_idx
  )) && (!i_p3_wb_valid || !entry_bit(
      entry_valid_r, wb_idx
  )))
  else $error("th_hazard: insert into an entry in use");

  a_insert_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_p3_valid && i_p3_victim_valid && (i_p3_trk == i_p3_victim_trk)))
  else $error("th_hazard: pass and victim tracker are one entry");

  a_p3_follows_p2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p3_valid |-> (p3_valid_r && (i_p3_trk == p3_trk_r)))
  else $error("th_hazard: P3 pass was not compared at P1");

  a_waiter_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_p3_valid && i_p3_insert) |-> (i_p3_waiter == p3_match_r))
  else $error("th_hazard: waiter decision disagrees with the P2 match");

  a_victim_follows_p2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p3_victim_valid |-> p3_victim_valid_r)
  else $error("th_hazard: victim tracker without a P2 victim address");

  a_victim_not_pass_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_p3_valid && i_p3_victim_valid) |-> (p3_victim_addr_r != i_p3_addr))
  else $error("th_hazard: victim line is the pass's own line");

  a_wb_on_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_p3_victim_valid && i_p3_wb_valid) |-> (i_p3_wb_on_victim == (i_p3_wb_addr == p3_victim_addr_r)))
  else $error("th_hazard: write-back and victim line flag disagrees with the lines");

  a_wb_line_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(victim_behind_wb && p3_victim_match_r && !victim_gone))
  else $error("th_hazard: write-back entry for a line that already has a chain");

  // A set/way pass carries no tracker, so its index is not checked
  a_p1_not_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_valid_r && !p1_maint_r |-> !(entry_bit(
      entry_valid_r, hz_idx_t'(p1_trk_r)
  ) && !entry_bit(
      entry_owner_r, hz_idx_t'(p1_trk_r)
  )))
  else $error("th_hazard: pass launched for a tracker that is still waiting");

  a_wake_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wake_set & wake_pending_r & ~wake_first & ~wake_last) == '0)
  else $error("th_hazard: tracker woken twice");
`endif

endmodule
