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
    output node_id_t o_err_src,

    // flit that names no sink, dropped
    output err_evt_t o_unexpected
);

  logic      head_valid;
  dat_flit_t head;
  trk_idx_t  trk;
  logic      from_cluster;
  logic      from_subordinate;
  logic      txn_is_trk;
  logic      txn_is_mem;
  logic      is_snoop_data;
  logic      is_write_data;
  logic      is_cancel;
  logic      is_mem_data;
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
  assign txn_is_trk = head.txn_id < TXN_W'(NUM_TRACKERS);
  assign txn_is_mem = (head.txn_id >= MEM_TXN_BASE)
                      && (head.txn_id < MEM_TXN_BASE + TXN_W'(MEM_OUTSTANDING));
  assign is_snoop_data    = head.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_PTL,
                                                DAT_SNP_RESP_DATA_FWDED};
  assign is_write_data    = head.opcode inside {DAT_COPY_BACK_WR_DATA, DAT_NON_COPY_BACK_WR_DATA,
                                                DAT_NCB_WR_DATA_COMP_ACK, DAT_WRITE_DATA_CANCEL};
  assign is_cancel = head.opcode == DAT_WRITE_DATA_CANCEL;
  assign is_mem_data = from_subordinate && (head.opcode == DAT_COMP_DATA);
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

  // The TxnID names the sink. A flit that its sink cannot take is dropped
  // and logged like one whose TxnID names no sink. Write data to ERR_DBID is
  // taken from any node, subordinates included, because a request from any
  // node can be answered with that DBID.
  logic snoop_data;
  logic write_data;
  logic operand;
  logic buffer_write;
  logic error_data;
  logic mem_data;
  logic unexpected;
  logic to_register;

  assign snoop_data = head_valid && txn_is_trk && from_cluster && is_snoop_data;
  assign write_data = head_valid && txn_is_trk && from_cluster && is_write_data;
  assign operand = write_data && to_atomic;
  assign error_data = head_valid && (head.txn_id == ERR_DBID) && is_write_data;
  assign mem_data = head_valid && txn_is_mem && is_mem_data;
  assign unexpected = head_valid && !(snoop_data || write_data || error_data || mem_data);
  assign to_register = head_valid && !mem_data;

  // Cancelled writes and copy-backs with no byte enables write no bytes.
  assign buffer_write = (snoop_data || (write_data && !to_atomic && !is_cancel)) && (head.be != '0);

  // Subordinate data goes to th_mem unregistered. th_mem registers it before
  // its entry lookup, so it reaches line buffer port 1 in the same cycle as
  // cluster data would.
  assign o_mem_valid = mem_data;
  assign o_mem = head;

  // ---------------------------------------------------------------------------
  // Output stage
  // ---------------------------------------------------------------------------

  // Cluster and error responder flits are registered here, so that the line
  // buffer merge and the tracker events start from flip-flops. Events and
  // writes keep their relative timing.
  logic         snoop_valid_r;
  logic         write_valid_r;
  logic         operand_valid_r;
  logic         buffer_valid_r;
  logic         error_valid_r;
  logic         unexpected_r;
  dat_evt_t     event_r;
  rank_e        rank_r;
  node_id_t     source_r;
  line_be_t     be_r;
  line_poison_t poison_r;
  line_data_t   data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snoop_valid_r   <= 1'b0;
      write_valid_r   <= 1'b0;
      operand_valid_r <= 1'b0;
      buffer_valid_r  <= 1'b0;
      error_valid_r   <= 1'b0;
      unexpected_r    <= 1'b0;
    end else begin
      snoop_valid_r   <= snoop_data;
      write_valid_r   <= write_data;
      operand_valid_r <= operand;
      buffer_valid_r  <= buffer_write;
      error_valid_r   <= error_data;
      unexpected_r    <= unexpected;
    end
  end

  always_ff @(posedge i_clk) begin
    if (to_register) begin
      event_r  <= event_fields;
      rank_r   <= snoop_data ? RANK_SNOOP : RANK_REQ;
      source_r <= head.src_id;
      be_r     <= head.be;
      poison_r <= head.poison;
      data_r   <= head.data;
    end
  end

  assign o_snp_valid  = snoop_valid_r;
  assign o_snp        = event_r;
  assign o_snp_src    = source_r;

  assign o_wdat_valid = write_valid_r;
  assign o_wdat       = event_r;

  assign o_opnd_valid = operand_valid_r;
  assign o_opnd_trk   = event_r.trk;
  assign o_opnd_data  = data_r;
  assign o_opnd_be    = be_r;

  assign o_dbuf_valid = buffer_valid_r;
  always_comb begin
    o_dbuf        = '0;
    o_dbuf.trk    = event_r.trk;
    o_dbuf.rank   = rank_r;
    o_dbuf.be     = be_r;
    o_dbuf.poison = poison_r;
    o_dbuf.data   = data_r;
  end

  assign o_err_valid = error_valid_r;
  assign o_err_src   = source_r;

  always_comb begin
    o_unexpected        = '0;
    o_unexpected.valid  = unexpected_r;
    o_unexpected.code   = ERR_UNEXPECTED;
    o_unexpected.src_id = source_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_sink :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid |-> $onehot(
      {snoop_data, write_data, error_data, mem_data, unexpected}
  ))
  else $error("rx_dat flit steered to more than one sink: txn %0h", head.txn_id);

  a_error_dbid_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid && is_write_data && (head.txn_id == ERR_DBID) |-> error_data && !o_mem_valid)
  else $error("write data to the error responder from node %0d not taken", head.src_id);
`endif

endmodule
