// =============================================================================
// th_rr_arb.sv : round-robin arbiter with log-depth priority pick
// =============================================================================

module th_rr_arb #(
    parameter int unsigned N = 4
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

  // Inclusive prefix OR in log2(N) levels of shifted ORs
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] value);
    logic [N-1:0] result;
    result = value;
    for (int unsigned level = 0; level < IDX_W; level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  // Constant mask of the indices that have one index bit set
  function automatic logic [N-1:0] index_bit_mask(int unsigned index_bit);
    logic [N-1:0] result;
    for (int unsigned i = 0; i < N; i++) result[i] = ((i >> index_bit) & 1) == 1;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Priority pick
  // ---------------------------------------------------------------------------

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

  // ---------------------------------------------------------------------------
  // Pointer
  // ---------------------------------------------------------------------------

  // Everything above the grant. A grant at N-1 clears the mask and wraps.
  assign mask_nxt = (i_advance && o_valid) ? (pick_prefix << 1) : mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mask_r <= '1;
    else mask_r <= mask_nxt;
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

  // The mask is always a thermometer code from some index up to N-1
  a_mask_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mask_r == '0) || (mask_r[N-1] && $onehot(
      mask_r & ~(mask_r << 1)
  )))
  else $error("th_rr_arb: pointer mask corrupt");
`endif

endmodule
