// =============================================================================
// th_trk_store.sv : request copy of every tracker
// =============================================================================

module th_trk_store
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input node_id_t i_home_nid,

    // ---- writes
    input logic       i_alloc_valid,
    input trk_idx_t   i_alloc_trk,
    input req_flit_t  i_alloc_req,
    input logic       i_victim_valid,
    input trk_idx_t   i_victim_trk,
    input line_addr_t i_victim_addr,

    // ---- replay candidate
    input  trk_idx_t  i_rpl_trk,
    output req_flit_t o_rpl_req,

    // ---- response and CompData schedulers
    input  trk_idx_t i_rsp_trk,
    output node_id_t o_rsp_src_id,
    output txn_id_t  o_rsp_txn_id,
    output qos_t     o_rsp_qos,
    input  trk_idx_t i_dat_trk,
    output node_id_t o_dat_src_id,
    output txn_id_t  o_dat_txn_id,
    output qos_t     o_dat_qos,

    // ---- downstream and SLC data schedulers
    input  trk_idx_t   i_mem_trk,
    output line_addr_t o_mem_addr,
    output node_id_t   o_mem_src_id,
    output txn_id_t    o_mem_txn_id,
    output qos_t       o_mem_qos,
    output logic       o_mem_exp_comp_ack,
    input  trk_idx_t   i_slc_trk,
    output line_addr_t o_slc_addr,

    // ---- deferred snoops
    input  trk_idx_t   i_snp_trk,
    output line_addr_t o_snp_addr,
    output qos_t       o_snp_qos,

    // ---- error reports
    input  trk_idx_t         i_err_trk,
    output line_addr_t       o_err_addr,
    output node_id_t         o_err_src_id,
    input  trk_idx_t   [1:0] i_dbuf_err_trk,
    output line_addr_t [1:0] o_dbuf_err_addr
);

  localparam int unsigned N = NUM_TRACKERS;

  req_flit_t [N-1:0] req_r;

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) req_r[i_alloc_trk] <= i_alloc_req;
    if (i_victim_valid) begin
      req_r[i_victim_trk]        <= '0;
      req_r[i_victim_trk].src_id <= i_home_nid;
      req_r[i_victim_trk].qos    <= SLICE_FLOW_QOS;
      req_r[i_victim_trk].addr   <= {i_victim_addr, LINE_OFFSET_W'(0)};
    end
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  // Every port is read in every cycle and registered, so its index is
  // presented one cycle before the fields are used.
  always_ff @(posedge i_clk) begin
    o_rpl_req          <= req_r[i_rpl_trk];

    o_rsp_src_id       <= req_r[i_rsp_trk].src_id;
    o_rsp_txn_id       <= req_r[i_rsp_trk].txn_id;
    o_rsp_qos          <= req_r[i_rsp_trk].qos;

    o_dat_src_id       <= req_r[i_dat_trk].src_id;
    o_dat_txn_id       <= req_r[i_dat_trk].txn_id;
    o_dat_qos          <= req_r[i_dat_trk].qos;

    o_mem_addr         <= req_r[i_mem_trk].addr[PA_W-1:LINE_OFFSET_W];
    o_mem_src_id       <= req_r[i_mem_trk].src_id;
    o_mem_txn_id       <= req_r[i_mem_trk].txn_id;
    o_mem_qos          <= req_r[i_mem_trk].qos;
    o_mem_exp_comp_ack <= req_r[i_mem_trk].exp_comp_ack;

    o_slc_addr         <= req_r[i_slc_trk].addr[PA_W-1:LINE_OFFSET_W];

    o_snp_addr         <= req_r[i_snp_trk].addr[PA_W-1:LINE_OFFSET_W];
    o_snp_qos          <= req_r[i_snp_trk].qos;

    o_err_addr         <= req_r[i_err_trk].addr[PA_W-1:LINE_OFFSET_W];
    o_err_src_id       <= req_r[i_err_trk].src_id;
    for (int port = 0; port < 2; port++) begin
      o_dbuf_err_addr[port] <= req_r[i_dbuf_err_trk[port]].addr[PA_W-1:LINE_OFFSET_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_write_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_victim_valid |-> i_alloc_trk != i_victim_trk)
  else $error("th_trk_store: tracker %0d allocated and taken as a victim at once", i_alloc_trk);
`endif

endmodule
