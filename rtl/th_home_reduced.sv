// =============================================================================
// th_home_reduced.sv : reduced-size slice for place and route
// =============================================================================

module th_home_reduced
  import th_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_rx_req_flitv,
    input  logic [REQ_FLIT_W-1:0] i_rx_req_flit,
    output logic                  o_rx_req_lcrdv,
    output logic                  o_tx_req_flitv,
    output logic [REQ_FLIT_W-1:0] o_tx_req_flit,
    input  logic                  i_tx_req_lcrdv,
    output logic                  o_tx_snp_flitv,
    output logic [SNP_FLIT_W-1:0] o_tx_snp_flit,
    input  logic                  i_tx_snp_lcrdv,
    input  logic                  i_rx_rsp_flitv,
    input  logic [RSP_FLIT_W-1:0] i_rx_rsp_flit,
    output logic                  o_rx_rsp_lcrdv,
    output logic                  o_tx_rsp_flitv,
    output logic [RSP_FLIT_W-1:0] o_tx_rsp_flit,
    input  logic                  i_tx_rsp_lcrdv,
    input  logic                  i_rx_dat_flitv,
    input  logic [DAT_FLIT_W-1:0] i_rx_dat_flit,
    output logic                  o_rx_dat_lcrdv,
    output logic                  o_tx_dat_flitv,
    output logic [DAT_FLIT_W-1:0] o_tx_dat_flit,
    input  logic                  i_tx_dat_lcrdv,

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

  th_home #(
      .SLICE_ID         (0),
      .NUM_TRACKERS     (RED_NUM_TRACKERS),
      .INTERNAL_TRACKERS(RED_INTERNAL_TRACKERS),
      .WB_ENTRIES       (RED_WB_ENTRIES),
      .SF_SETS          (RED_SF_SETS),
      .SLC_SETS         (RED_SLC_SETS)
  ) u_home (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rx_req_flitv(i_rx_req_flitv),
      .i_rx_req_flit (i_rx_req_flit),
      .o_rx_req_lcrdv(o_rx_req_lcrdv),
      .o_tx_req_flitv(o_tx_req_flitv),
      .o_tx_req_flit (o_tx_req_flit),
      .i_tx_req_lcrdv(i_tx_req_lcrdv),
      .o_tx_snp_flitv(o_tx_snp_flitv),
      .o_tx_snp_flit (o_tx_snp_flit),
      .i_tx_snp_lcrdv(i_tx_snp_lcrdv),
      .i_rx_rsp_flitv(i_rx_rsp_flitv),
      .i_rx_rsp_flit (i_rx_rsp_flit),
      .o_rx_rsp_lcrdv(o_rx_rsp_lcrdv),
      .o_tx_rsp_flitv(o_tx_rsp_flitv),
      .o_tx_rsp_flit (o_tx_rsp_flit),
      .i_tx_rsp_lcrdv(i_tx_rsp_lcrdv),
      .i_rx_dat_flitv(i_rx_dat_flitv),
      .i_rx_dat_flit (i_rx_dat_flit),
      .o_rx_dat_lcrdv(o_rx_dat_lcrdv),
      .o_tx_dat_flitv(o_tx_dat_flitv),
      .o_tx_dat_flit (o_tx_dat_flit),
      .i_tx_dat_lcrdv(i_tx_dat_lcrdv),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .i_pstrb       (i_pstrb),
      .i_pprot       (i_pprot),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq)
  );

endmodule
