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

  logic snoop_data;
  logic write_data;
  logic operand;
  logic buffer_write;
  logic error_data;
  logic from_other;

  assign snoop_data = head_valid && from_cluster && is_snoop_data && txn_in_range;
  assign write_data = head_valid && from_cluster && is_write_data && txn_in_range;
  assign operand = write_data && to_atomic;
  assign error_data = head_valid && to_error;
  assign from_other = head_valid && !from_subordinate;

  // Cancelled writes and copy-backs with no byte enables write no bytes.
  assign buffer_write = (snoop_data || (write_data && !to_atomic && !is_cancel)) && (head.be != '0);

  // Subordinate data goes to th_mem unregistered. th_mem registers it before
  // its entry lookup, so it reaches line buffer port 1 in the same cycle as
  // cluster data would.
  assign o_mem_valid = head_valid && from_subordinate;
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
    end else begin
      snoop_valid_r   <= snoop_data;
      write_valid_r   <= write_data;
      operand_valid_r <= operand;
      buffer_valid_r  <= buffer_write;
      error_valid_r   <= error_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (from_other) begin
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

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_known_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_valid |-> (snoop_data || write_data || o_mem_valid || error_data))
  else
    $error(
        "rx_dat flit with no sink: src %0d opcode %0d txn %0d",
        head.src_id,
        head.opcode,
        head.txn_id
    );
`endif

endmodule
