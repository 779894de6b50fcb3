// =============================================================================
// th_dat_route.sv : rx_dat receive buffer and data steering
// =============================================================================

module th_dat_route
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_en,

    input  logic      i_rx_dat_flitv,
    input  dat_flit_t i_rx_dat_flit,
    output logic      o_rx_dat_lcrdv,

    input logic [NUM_TRACKERS-1:0] i_trk_atomic,

    // line buffer write for cluster data
    output logic     o_dbuf_valid,
    output dbuf_wr_t o_dbuf,

    // write data and cancel events to the tracker
    output logic     o_wdat_valid,
    output dat_evt_t o_wdat,

    // snoop data headers to th_snoop
    output logic     o_snp_valid,
    output dat_evt_t o_snp,
    output node_id_t o_snp_src,

    // atomic operand data
    output logic       o_opnd_valid,
    output trk_idx_t   o_opnd_trk,
    output line_data_t o_opnd_data,
    output line_be_t   o_opnd_be,

    // subordinate read data to th_mem
    output logic      o_mem_valid,
    output dat_flit_t o_mem,

    // write data for the error responder
    output logic     o_err_valid,
    output node_id_t o_err_src
);

  logic      head_valid;
  dat_flit_t head;
  trk_idx_t  trk;
  logic      from_cluster;
  logic      from_subordinate;
  logic      txn_in_range;
  logic      is_snoop_data;
  logic      is_write_data;
  logic      is_cancel;
  logic      to_error;
  logic      to_atomic;
  dat_evt_t  event_fields;

  th_link_rx #(
      .WIDTH(DAT_FLIT_W),
      .DEPTH(LINK_RX_DEPTH)
  ) u_link (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_link_en),
      .i_flitv (i_rx_dat_flitv),
      .i_flit  (i_rx_dat_flit),
      .o_lcrdv (o_rx_dat_lcrdv),
      .o_valid (head_valid),
      .o_flit  (head),
      .i_pop   (head_valid)
  );

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------

  assign trk = trk_idx_t'(head.txn_id);
  assign from_cluster = is_cluster(head.src_id);
  assign from_subordinate = is_subordinate(head.src_id);
  assign txn_in_range = head.txn_id < TXN_W'(NUM_TRACKERS);
  assign is_snoop_data    = head.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL,
                                                DAT_SNP_RESP_DATA_FWDED};
  assign is_write_data    = head.opcode inside {DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA,
                                                DAT_NCB_WR_DATA_COMP_ACK, DAT_WRITE_DATA_CANCEL};
  assign is_cancel = head.opcode == DAT_WRITE_DATA_CANCEL;
  // The error responder takes data from clusters and from non-cluster
  // sources alike, since either can be answered with ERR_DBID.
  assign to_error = !from_subordinate && is_write_data && (head.txn_id == ERR_DBID);
  assign to_atomic = i_trk_atomic[trk[$clog2(NUM_TRACKERS)-1:0]] && !is_cancel;

  always_comb begin
    event_fields          = '0;
    event_fields.trk      = trk;
    event_fields.opcode   = head.opcode;
    event_fields.resp     = head.resp;
    event_fields.resp_err = head.resp_err;
    event_fields.be_empty = head.be == '0;
    event_fields.be_full  = &head.be;
  end

  // ---------------------------------------------------------------------------
  // Steering
  // ---------------------------------------------------------------------------

  assign o_snp_valid = head_valid && from_cluster && is_snoop_data && txn_in_range;
  assign o_snp = event_fields;
  assign o_snp_src = head.src_id;

  assign o_wdat_valid = head_valid && from_cluster && is_write_data && txn_in_range;
  assign o_wdat = event_fields;

  assign o_opnd_valid = o_wdat_valid && to_atomic;
  assign o_opnd_trk = trk;
  assign o_opnd_data = head.data;
  assign o_opnd_be = head.be;

  // Cancelled writes and copy-backs with no byte enables write no bytes.
  assign o_dbuf_valid = (o_snp_valid || (o_wdat_valid && !to_atomic && !is_cancel))
                        && (head.be != '0);
  always_comb begin
    o_dbuf        = '0;
    o_dbuf.trk    = trk;
    o_dbuf.rank   = o_snp_valid ? RANK_SNOOP : RANK_REQ;
    o_dbuf.be     = head.be;
    o_dbuf.poison = head.poison;
    o_dbuf.data   = head.data;
  end

  assign o_mem_valid = head_valid && from_subordinate;
  assign o_mem       = head;

  assign o_err_valid = head_valid && to_error;
  assign o_err_src   = head.src_id;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_known_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid |-> (o_snp_valid || o_wdat_valid || o_mem_valid || o_err_valid))
  else
    $error(
        "rx_dat flit with no sink: src %0d opcode %0d txn %0d",
        head.src_id,
        head.opcode,
        head.txn_id
    );
`endif

endmodule
