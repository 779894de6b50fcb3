// =============================================================================
// th_rr_arb.sv : round-robin arbiter with log-depth priority pick
// =============================================================================

module th_rr_arb #(
    parameter int unsigned N        = 4,
    parameter int unsigned FLAT_MAX = 16
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_advance,
    output logic [        N-1:0] o_gnt,
    output logic [$clog2(N)-1:0] o_gnt_idx,
    output logic                 o_valid
);

  if (N < 2) begin : g_bad_n
    $error("th_rr_arb N must be at least 2");
  end

  localparam int unsigned IDX_W = $clog2(N);

  // Past FLAT_MAX requesters the pick runs in two levels of GROUP: every group
  // finds its first request, then the pointer's group and the groups above it
  // are searched before the wrap. The order is the same as one flat rotating
  // search.
  localparam int unsigned GROUP = 16;
  localparam int unsigned SLOT_W = $clog2(GROUP);
  localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // Constant mask of the indices that have one index bit set
  function automatic logic [N-1:0] index_bit_mask(int unsigned index_bit);
    logic [N-1:0] result;
    for (int unsigned i = 0; i < N; i++) result[i] = ((i >> index_bit) & 1) == 1;
    return result;
  endfunction

  if (N <= FLAT_MAX) begin : g_flat

    // Inclusive prefix OR in log2(N) levels of shifted ORs
    function automatic logic [N-1:0] prefix_or(logic [N-1:0] value);
      logic [N-1:0] result;
      result = value;
      for (int unsigned level = 0; level < IDX_W; level++) begin
        result = result | (result << (1 << level));
      end
      return result;
    endfunction

    // -------------------------------------------------------------------------
    // Priority pick
    // -------------------------------------------------------------------------

    // Requesters at or above the pointer. All ones puts the pointer at zero.
    logic [N-1:0] mask_r;
    logic [N-1:0] mask_nxt;

    logic [N-1:0] masked_prefix;
    logic [N-1:0] request_prefix;
    logic [N-1:0] pick_prefix;

    assign masked_prefix  = prefix_or(i_req & mask_r);
    assign request_prefix = prefix_or(i_req);
    assign pick_prefix    = masked_prefix[N-1] ? masked_prefix : request_prefix;

    // First set bit of a thermometer code
    assign o_gnt          = pick_prefix & ~(pick_prefix << 1);
    assign o_valid        = request_prefix[N-1];

    for (genvar b = 0; b < IDX_W; b++) begin : g_index
      localparam logic [N-1:0] INDEX_BIT_MASK = index_bit_mask(b);
      assign o_gnt_idx[b] = |(o_gnt & INDEX_BIT_MASK);
    end

    // -------------------------------------------------------------------------
    // Pointer
    // -------------------------------------------------------------------------

    // Everything above the grant. A grant at N-1 clears the mask and wraps.
    assign mask_nxt = (i_advance && o_valid) ? (pick_prefix << 1) : mask_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) mask_r <= '1;
      else mask_r <= mask_nxt;
    end

`ifndef SYNTHESIS
    // The mask is always a thermometer code from some index up to N-1
    a_mask_thermometer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (mask_r == '0) || (mask_r[N-1] && $onehot(
        mask_r & ~(mask_r << 1)
    )))
    else $error("th_rr_arb: pointer mask corrupt");
`endif

  end else begin : g_two_level

    typedef logic [GROUP-1:0] slot_vec_t;
    typedef logic [GROUPS-1:0] group_vec_t;

    function automatic slot_vec_t slot_prefix(slot_vec_t value);
      slot_vec_t result;
      result = value;
      for (int unsigned level = 0; level < SLOT_W; level++) begin
        result = result | (result << (1 << level));
      end
      return result;
    endfunction

    function automatic group_vec_t group_prefix(group_vec_t value);
      group_vec_t result;
      result = value;
      for (int unsigned level = 0; level < GROUP_W; level++) begin
        result = result | (result << (1 << level));
      end
      return result;
    endfunction

    function automatic logic [SLOT_W-1:0] slot_encode(slot_vec_t onehot);
      logic [SLOT_W-1:0] result;
      result = '0;
      for (int unsigned s = 0; s < GROUP; s++) result = result | (onehot[s] ? SLOT_W'(s) : '0);
      return result;
    endfunction

    function automatic logic [GROUP_W-1:0] group_encode(group_vec_t onehot);
      logic [GROUP_W-1:0] result;
      result = '0;
      for (int unsigned g = 0; g < GROUPS; g++) result = result | (onehot[g] ? GROUP_W'(g) : '0);
      return result;
    endfunction

    // -------------------------------------------------------------------------
    // Pointer
    // -------------------------------------------------------------------------

    // The pointer is its group (one-hot), a slot mask from the pointer up in
    // that group, and a mask of the groups above it.
    group_vec_t                    ptr_group_r;
    group_vec_t                    above_r;
    slot_vec_t                     slot_mask_r;

    // -------------------------------------------------------------------------
    // First level: every group alone
    // -------------------------------------------------------------------------

    // A group searches from the pointer only when it holds the pointer and has
    // a request at or above it. In every other case the group is either passed
    // over or searched from its first slot, so each group settles its own
    // first request while the second level runs.
    logic       [GROUPS*GROUP-1:0] request;
    slot_vec_t                     local_first  [GROUPS];
    slot_vec_t                     local_thermo [GROUPS];
    logic       [      SLOT_W-1:0] local_index  [GROUPS];
    group_vec_t                    group_any;
    group_vec_t                    group_masked;

    if (GROUPS * GROUP > N) begin : g_request_pad
      assign request = {{(GROUPS * GROUP - N) {1'b0}}, i_req};
    end else begin : g_request_exact
      assign request = i_req;
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      slot_vec_t group_request;
      slot_vec_t masked_request;
      slot_vec_t request_prefix;
      slot_vec_t masked_prefix;
      logic      from_pointer;

      assign group_request   = request[g*GROUP+:GROUP];
      assign masked_request  = group_request & slot_mask_r;
      assign request_prefix  = slot_prefix(group_request);
      assign masked_prefix   = slot_prefix(masked_request);
      assign group_any[g]    = |group_request;
      assign group_masked[g] = |masked_request;
      assign from_pointer    = ptr_group_r[g] && group_masked[g];
      assign local_thermo[g] = from_pointer ? masked_prefix : request_prefix;
      assign local_first[g]  = local_thermo[g] & ~(local_thermo[g] << 1);
      assign local_index[g]  = slot_encode(local_first[g]);
    end

    // -------------------------------------------------------------------------
    // Second level: pointer group, groups above, then the wrap
    // -------------------------------------------------------------------------

    group_vec_t                      eligible;
    group_vec_t                      eligible_prefix;
    group_vec_t                      any_prefix;
    group_vec_t                      pick_prefix;
    group_vec_t                      group_pick;
    logic       [        SLOT_W-1:0] slot_index;
    slot_vec_t                       slot_thermo;
    logic       [GROUP_W+SLOT_W-1:0] gnt_index;

    assign eligible        = (ptr_group_r & group_masked) | (above_r & group_any);
    assign eligible_prefix = group_prefix(eligible);
    assign any_prefix      = group_prefix(group_any);
    assign pick_prefix     = eligible_prefix[GROUPS-1] ? eligible_prefix : any_prefix;
    assign group_pick      = pick_prefix & ~(pick_prefix << 1);

    always_comb begin
      slot_index  = '0;
      slot_thermo = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        slot_index  = slot_index | (group_pick[g] ? local_index[g] : '0);
        slot_thermo = slot_thermo | (group_pick[g] ? local_thermo[g] : '0);
      end
    end

    for (genvar i = 0; i < N; i++) begin : g_grant
      assign o_gnt[i] = group_pick[i/GROUP] && local_first[i/GROUP][i%GROUP];
    end

    assign o_valid   = |i_req;
    assign gnt_index = {group_encode(group_pick), slot_index};
    assign o_gnt_idx = gnt_index[IDX_W-1:0];

    // Everything above the grant, in the grant's group and in the groups above
    // it. A grant in the last slot leaves an empty slot mask, which hands the
    // search to the groups above.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ptr_group_r <= group_vec_t'(1);
        above_r     <= ~group_vec_t'(1);
        slot_mask_r <= '1;
      end else if (i_advance && o_valid) begin
        ptr_group_r <= group_pick;
        above_r     <= pick_prefix << 1;
        slot_mask_r <= slot_thermo << 1;
      end
    end

`ifndef SYNTHESIS
    a_pointer_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(
        ptr_group_r
    ) && (above_r == (group_prefix(
        ptr_group_r
    ) << 1)))
    else $error("th_rr_arb: pointer group corrupt");

    a_slot_thermometer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (slot_mask_r == '0) || (slot_mask_r[GROUP-1] && $onehot(
        slot_mask_r & ~(slot_mask_r << 1)
    )))
    else $error("th_rr_arb: pointer slot mask corrupt");
`endif

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_advance_needs_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_valid)
  else $error("th_rr_arb: advance without a grant");

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt))
  else $error("th_rr_arb: grant not one-hot");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_gnt & ~i_req) == '0)
  else $error("th_rr_arb: grant without request");

  a_valid_matches_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (o_gnt != '0))
  else $error("th_rr_arb: valid disagrees with grant");
`endif

endmodule
