// =============================================================================
// th_link_tx.sv : credited link transmitter
// =============================================================================

module th_link_tx #(
    parameter int unsigned WIDTH       = 64,
    parameter int unsigned MAX_CREDITS = 15
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  logic [                WIDTH-1:0] i_flit,
    output logic                             o_ready,
    output logic                             o_flitv,
    output logic [                WIDTH-1:0] o_flit,
    input  logic                             i_lcrdv,
    output logic [$clog2(MAX_CREDITS+1)-1:0] o_credits
);

  if (MAX_CREDITS < 1) begin : g_bad_max_credits
    $error("th_link_tx MAX_CREDITS must be at least 1");
  end

  localparam int unsigned CREDIT_W = $clog2(MAX_CREDITS + 1);

  // ---------------------------------------------------------------------------
  // Credit count
  // ---------------------------------------------------------------------------

  logic [CREDIT_W-1:0] credits_r;
  logic [CREDIT_W-1:0] credits_nxt;
  logic                send;

  assign o_ready     = (credits_r != '0);
  assign send        = i_valid && o_ready;
  assign credits_nxt = credits_r + CREDIT_W'(i_lcrdv) - CREDIT_W'(send);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credits_r <= '0;
    else credits_r <= credits_nxt;
  end

  assign o_credits = credits_r;

  // ---------------------------------------------------------------------------
  // Output flit
  // ---------------------------------------------------------------------------

  logic             flitv_r;
  logic [WIDTH-1:0] flit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flitv_r <= 1'b0;
    else flitv_r <= send;
  end

  always_ff @(posedge i_clk) begin
    if (send) flit_r <= i_flit;
  end

  assign o_flitv = flitv_r;
  assign o_flit  = flit_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lcrdv |-> (credits_r != CREDIT_W'(MAX_CREDITS)))
  else $error("th_link_tx: credit received with the counter full");

  if ((2 ** CREDIT_W) != MAX_CREDITS + 1) begin : g_range_check
    a_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(MAX_CREDITS))
    else $error("th_link_tx: credit count above maximum");
  end
`endif

endmodule
