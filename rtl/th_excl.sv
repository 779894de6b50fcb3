// =============================================================================
// th_excl.sv : exclusive pass or fail and the LPID monitor
// =============================================================================

module th_excl
  import th_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // P1: monitor lookup for the pass
    input logic       i_p1_valid,
    input line_addr_t i_p1_addr,
    input node_id_t   i_p1_src,
    input lpid_t      i_p1_lpid,

    // P2: pass or fail for an exclusive request of the pass
    input  logic      i_p2_excl,       // the pass carries Excl
    input  logic      i_p2_snoopable,  // snoopable exclusive (SF decides), else the monitor decides
    input  logic      i_p2_sf_hit,
    input  presence_t i_p2_presence,
    output logic      o_p2_pass,

    // P3: monitor update
    input logic i_p3_valid,
    input logic i_p3_excl_load,  // non-snoopable exclusive load sets the LPID's entry
    input  logic        i_p3_write,        // any write or passing exclusive store clears other LPIDs' entries on the line
    input line_addr_t i_p3_addr,
    input lpid_t i_p3_lpid,
    input logic i_p3_copy_back,  // copy-back pass: other LPIDs' entries wait for its data
    input trk_idx_t i_p3_trk,

    // copy-back data state, from rx_dat
    input logic     i_cb_valid,
    input trk_idx_t i_cb_trk,
    input logic     i_cb_dirty
);

  localparam int unsigned LPIDS = EXCL_LPIDS;

  typedef logic [LPIDS-1:0] lpid_mask_t;

  // ---------------------------------------------------------------------------
  // Monitor entries
  // ---------------------------------------------------------------------------

  lpid_mask_t entry_valid_r;
  lpid_mask_t entry_valid_nxt;
  line_addr_t entry_addr_r    [LPIDS];

  // ---------------------------------------------------------------------------
  // P3 update
  // ---------------------------------------------------------------------------

  logic       p3_valid_r;
  lpid_mask_t p3_match_r;
  logic       p3_excl_r;

  lpid_mask_t p3_own;
  lpid_mask_t p3_set;
  lpid_mask_t p3_clear;
  lpid_mask_t p3_touched;

  assign p3_own = lpid_mask_t'(1) << i_p3_lpid;
  assign p3_set = (i_p3_valid && i_p3_excl_load) ? p3_own : '0;

  // A passing exclusive store also drops the writer's own entry. Excl on any
  // other write is ignored, so only WriteNoSnp with Excl counts here.
  always_comb begin
    p3_clear = '0;
    if (i_p3_valid && i_p3_write) begin
      p3_clear = p3_match_r & ~p3_own;
      if (p3_excl_r) p3_clear = p3_clear | p3_own;
    end
  end

  assign p3_touched = p3_set | p3_clear;

  // ---------------------------------------------------------------------------
  // Copy-back clears
  // ---------------------------------------------------------------------------

  // Only dirty copy-back data clears, and its state is known only when the
  // data arrives. The pass marks the other LPIDs' entries of its line with
  // its tracker, and the data clears or unmarks them. The copy-back holds
  // its line until the data is written, so no other pass to the line can
  // decide on a marked entry.
  lpid_mask_t pend_r;
  lpid_mask_t pend_nxt;
  trk_idx_t   pend_trk_r  [LPIDS];
  lpid_mask_t p3_pend_set;
  logic       cb_valid_r;
  trk_idx_t   cb_trk_r;
  logic       cb_dirty_r;
  lpid_mask_t cb_match;
  lpid_mask_t cb_clear;

  assign p3_pend_set = (i_p3_valid && i_p3_copy_back) ? (p3_match_r & ~p3_own) : '0;

  for (genvar e = 0; e < LPIDS; e++) begin : g_pending
    assign cb_match[e] = cb_valid_r && pend_r[e] && (pend_trk_r[e] == cb_trk_r);
  end

  assign cb_clear = cb_dirty_r ? cb_match : '0;
  assign pend_nxt = ((pend_r & ~cb_match) | p3_pend_set) & ~p3_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cb_valid_r <= 1'b0;
      pend_r     <= '0;
    end else begin
      cb_valid_r <= i_cb_valid;
      pend_r     <= pend_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cb_trk_r   <= i_cb_trk;
    cb_dirty_r <= i_cb_dirty;
    for (int e = 0; e < LPIDS; e++) begin
      if (p3_pend_set[e]) pend_trk_r[e] <= i_p3_trk;
    end
  end

  assign entry_valid_nxt = (entry_valid_r & ~p3_clear & ~cb_clear) | p3_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) entry_valid_r <= '0;
    else entry_valid_r <= entry_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_p3_valid && i_p3_excl_load) entry_addr_r[i_p3_lpid] <= i_p3_addr;
  end

  // ---------------------------------------------------------------------------
  // P1 compare
  // ---------------------------------------------------------------------------

  // Match bits are computed two cycles before they are applied, so each stage
  // drops the entries that the pass in P3 rewrites on the same edge.
  lpid_mask_t p1_match;

  for (genvar e = 0; e < LPIDS; e++) begin : g_compare
    assign p1_match[e] = entry_valid_r[e] && (entry_addr_r[e] == i_p1_addr);
  end

  logic       p2_valid_r;
  lpid_mask_t p2_match_r;
  logic       p2_own_r;
  lpid_t      p2_lpid_r;
  presence_t  p2_requester_r;

  lpid_mask_t p2_match_nxt;
  logic       p2_own_nxt;
  presence_t  p2_requester_nxt;

  assign p2_match_nxt = p1_match & ~p3_touched;
  assign p2_own_nxt = p2_match_nxt[i_p1_lpid];
  assign p2_requester_nxt = is_cluster(i_p1_src) ? presence_t'(1) << cluster_t'(i_p1_src) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= i_p1_valid;
      p3_valid_r <= p2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_match_r     <= p2_match_nxt;
    p2_own_r       <= p2_own_nxt;
    p2_lpid_r      <= i_p1_lpid;
    p2_requester_r <= p2_requester_nxt;
    p3_match_r     <= p2_match_r & ~p3_touched;
    p3_excl_r      <= i_p2_excl && !i_p2_snoopable;
  end

  // ---------------------------------------------------------------------------
  // P2 decision
  // ---------------------------------------------------------------------------

  // The pass in P3 is serialized ahead of this one, so its set or clear of the
  // same LPID's entry decides a monitored store.
  logic own_rewritten;
  logic monitor_pass;
  logic sf_pass;

  assign own_rewritten = i_p3_valid && (i_p3_lpid == p2_lpid_r) &&
      (i_p3_excl_load || (i_p3_write && p3_excl_r));
  assign monitor_pass = p2_own_r && !own_rewritten;
  assign sf_pass = i_p2_sf_hit && |(i_p2_presence & p2_requester_r);

  assign o_p2_pass = i_p2_excl && (i_p2_snoopable ? sf_pass : monitor_pass);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  line_addr_t p2_addr_r;
  line_addr_t p3_addr_r;

  always_ff @(posedge i_clk) begin
    p2_addr_r <= i_p1_addr;
    p3_addr_r <= p2_addr_r;
  end

  a_p3_follows_p1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p3_valid |-> p3_valid_r && (i_p3_addr == p3_addr_r))
  else $error("th_excl: P3 pass does not match the pass looked up at P1");

  a_p3_update_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_p3_excl_load || i_p3_write) |-> i_p3_valid)
  else $error("th_excl: P3 update without a valid pass");

  a_copy_back_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p3_copy_back |-> i_p3_valid && !i_p3_write && !i_p3_excl_load)
  else $error("th_excl: copy-back pass that also writes or loads");

  a_load_or_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_p3_excl_load && i_p3_write))
  else $error("th_excl: exclusive load and write in one pass");

  a_p2_excl_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p2_excl |-> p2_valid_r)
  else $error("th_excl: exclusive at P2 without a pass");

  // A line never has two passes in P1..P3, so a clear from P3 cannot reach
  // the entry that a store in P2 relies on. The match bits are computed every
  // cycle, so they count only while P2 holds a pass.
  a_no_cross_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(p2_valid_r && p2_own_r && i_p3_valid && i_p3_write && p3_match_r[p2_lpid_r]))
  else $error("th_excl: P3 write clears the entry of the store in P2");

  for (genvar e = 0; e < LPIDS; e++) begin : g_entry_checks
    a_write_clears_others :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_p3_valid && i_p3_write && (i_p3_lpid != lpid_t'(e))) |=>
        !(entry_valid_r[e] && (entry_addr_r[e] == $past(
        i_p3_addr
    ))))
    else $error("th_excl: LPID %0d still monitors a written line", e);

    a_load_sets_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_p3_valid && i_p3_excl_load && (i_p3_lpid == lpid_t'(e))) |=>
        (entry_valid_r[e] && (entry_addr_r[e] == $past(
        i_p3_addr
    ))))
    else $error("th_excl: exclusive load did not set LPID %0d", e);
  end
`endif

endmodule
