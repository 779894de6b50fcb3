// =============================================================================
// th_rsp_route.sv : rx_rsp receive buffer and response steering
// =============================================================================

module th_rsp_route
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_en,

    input  logic      i_rx_rsp_flitv,
    input  rsp_flit_t i_rx_rsp_flit,
    output logic      o_rx_rsp_lcrdv,

    output logic      o_snp_valid,
    output rsp_flit_t o_snp,
    output logic      o_comp_ack_valid,
    output trk_idx_t  o_comp_ack_trk,
    output logic      o_mem_valid,
    output rsp_flit_t o_mem,
    output err_evt_t  o_err
);

  logic      head_valid;
  rsp_flit_t head;
  logic      from_cluster;
  logic      from_subordinate;
  logic      is_snoop_resp;
  logic      is_comp_ack;
  logic      is_mem_rsp;
  logic      txn_is_trk;
  logic      txn_is_mem;

  th_link_rx #(
      .WIDTH(RSP_FLIT_W),
      .DEPTH(LINK_RX_DEPTH)
  ) u_link (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_link_en),
      .i_flitv (i_rx_rsp_flitv),
      .i_flit  (i_rx_rsp_flit),
      .o_lcrdv (o_rx_rsp_lcrdv),
      .o_valid (head_valid),
      .o_flit  (head),
      .i_pop   (head_valid)
  );

  // ---------------------------------------------------------------------------
  // Steering
  // ---------------------------------------------------------------------------

  // Every sink is reserved before the message that causes the response is
  // sent, so the head drains every cycle. The TxnID names the sink, and a
  // response that its sink cannot take is dropped and logged.
  assign from_cluster = is_cluster(head.src_id);
  assign from_subordinate = is_subordinate(head.src_id);
  assign is_snoop_resp = head.opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED};
  assign is_comp_ack = head.opcode == RSP_COMP_ACK;
  assign is_mem_rsp = head.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP, RSP_DBID_RESP,
                                          RSP_READ_RECEIPT, RSP_COMP_CMO, RSP_PERSIST,
                                          RSP_COMP_PERSIST};
  assign txn_is_trk = head.txn_id < TXN_W'(NUM_TRACKERS);
  assign txn_is_mem = (head.txn_id >= MEM_TXN_BASE)
                      && (head.txn_id < MEM_TXN_BASE + TXN_W'(MEM_OUTSTANDING));

  assign o_snp_valid = head_valid && txn_is_trk && from_cluster && is_snoop_resp;
  assign o_snp = head;
  assign o_comp_ack_valid = head_valid && txn_is_trk && from_cluster && is_comp_ack;
  assign o_comp_ack_trk = trk_idx_t'(head.txn_id);
  // A DMT CompAck carries the subordinate's DBID, which is the downstream TxnID.
  assign o_mem_valid      = head_valid && txn_is_mem
                            && ((from_subordinate && is_mem_rsp) || (from_cluster && is_comp_ack));
  assign o_mem = head;

  // Anything else is dropped and logged.
  always_comb begin
    o_err        = '0;
    o_err.valid  = head_valid && !o_snp_valid && !o_comp_ack_valid && !o_mem_valid;
    o_err.code   = ERR_UNEXPECTED;
    o_err.src_id = head.src_id;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_sink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> $onehot(
      {o_snp_valid, o_comp_ack_valid, o_mem_valid, o_err.valid}
  ))
  else $error("rx_rsp flit steered to more than one sink: txn %0h", head.txn_id);
`endif

endmodule
