// =============================================================================
// th_rsp_tx.sv : tx_rsp arbitration and link sender
// =============================================================================

module th_rsp_tx
  import th_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_trk_valid,
    input  rsp_flit_t i_trk,
    output logic      o_trk_ready,
    input  logic      i_ing_valid,
    input  rsp_flit_t i_ing,
    output logic      o_ing_ready,

    output logic      o_tx_rsp_flitv,
    output rsp_flit_t o_tx_rsp_flit,
    input  logic      i_tx_rsp_lcrdv
);

  localparam int unsigned SOURCES = 2;

  logic      [                  SOURCES-1:0] request;
  logic      [                  SOURCES-1:0] grant;
  logic                                      grant_idx;
  logic                                      grant_valid;
  logic                                      link_ready;
  logic                                      send;
  rsp_flit_t                                 flit;
  logic      [$clog2(LINK_TX_CREDITS+1)-1:0] credits;

  assign request = {i_ing_valid, i_trk_valid};

  th_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request),
      .i_advance(send),
      .o_gnt    (grant),
      .o_gnt_idx(grant_idx),
      .o_valid  (grant_valid)
  );

  assign send        = grant_valid && link_ready;
  assign o_trk_ready = link_ready && grant[0];
  assign o_ing_ready = link_ready && grant[1];
  assign flit        = grant_idx ? i_ing : i_trk;

  th_link_tx #(
      .WIDTH      (RSP_FLIT_W),
      .MAX_CREDITS(LINK_TX_CREDITS)
  ) u_link (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (send),
      .i_flit   (flit),
      .o_ready  (link_ready),
      .o_flitv  (o_tx_rsp_flitv),
      .o_flit   (o_tx_rsp_flit),
      .i_lcrdv  (i_tx_rsp_lcrdv),
      .o_credits(credits)
  );

  // credit count is only used by senders that hold credits in reserve
  logic unused_credits;
  assign unused_credits = ^credits;

endmodule
