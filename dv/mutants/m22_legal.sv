// =============================================================================
// m22_legal.sv : th_mem with only the response opcodes the interface allows
// =============================================================================

module th_mem_legal
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS,
    parameter int unsigned WB_ENTRIES   = FULL_WB_ENTRIES
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input node_id_t i_home_nid,
    // Only the memory map fields of the configuration are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t     i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // downstream commands from the tracker's schedulers
    input  logic     i_cmd_valid,
    input  mem_cmd_t i_cmd,
    output logic     o_cmd_ready,

    // write-back pool: free entry offered at P2, taken at P3 with the victim address
    output logic       o_wb_avail,
    output wb_idx_t    o_wb_idx,
    input  logic       i_wb_take,
    input  line_addr_t i_wb_addr,

    // victim data from the SLC data banks
    input logic         i_wb_fill_valid,
    input wb_idx_t      i_wb_fill,
    input line_data_t   i_wb_fill_data,
    input line_poison_t i_wb_fill_poison,

    // write-back entry leaves the hazard table (write accepted and data sent)
    output logic    o_wb_release_valid,
    output wb_idx_t o_wb_release,

    // tx_req link
    output logic      o_tx_req_flitv,
    output req_flit_t o_tx_req_flit,
    input  logic      i_tx_req_lcrdv,

    // subordinate responses and DMT CompAck from rx_rsp, always accepted
    input logic      i_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input rsp_flit_t i_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    // subordinate read data from rx_dat, turned into a line buffer write
    input  logic      i_dat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dat_flit_t i_dat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_dbuf_wr_valid,
    output dbuf_wr_t  o_dbuf_wr,

    // write data to send on tx_dat
    output logic     o_dat_valid,
    output dat_hdr_t o_dat_hdr,
    input  logic     i_dat_ready,
    input  logic     i_dat_sent_valid,
    input  dat_hdr_t i_dat_sent_hdr,

    // write-back pool read port for th_dat_tx, data one cycle after the request
    input  logic         i_wb_rd_valid,
    input  wb_idx_t      i_wb_rd,
    output line_data_t   o_wb_rd_data,
    output line_poison_t o_wb_rd_poison,

    // progress of tracker-owned downstream transactions: responses, read data, sent data
    output logic     [MEM_EVT_PORTS-1:0] o_evt_valid,
    output mem_evt_t [MEM_EVT_PORTS-1:0] o_evt,

    // errors: pool reads, subordinate responses and subordinate data, each
    // on its own lane so that none waits or is lost
    output err_evt_t o_err,
    output err_evt_t o_err_rsp,
    output err_evt_t o_err_dat,
    output logic     o_cnt_read,
    output logic     o_cnt_write
);

  th_mem #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES)
  ) u_mem (
      .i_clk (i_clk),
      .i_rst_n (i_rst_n),
      .i_home_nid (i_home_nid),
      .i_cfg (i_cfg),
      .i_cmd_valid (i_cmd_valid),
      .i_cmd (i_cmd),
      .o_cmd_ready (o_cmd_ready),
      .o_wb_avail (o_wb_avail),
      .o_wb_idx (o_wb_idx),
      .i_wb_take (i_wb_take),
      .i_wb_addr (i_wb_addr),
      .i_wb_fill_valid (i_wb_fill_valid),
      .i_wb_fill (i_wb_fill),
      .i_wb_fill_data (i_wb_fill_data),
      .i_wb_fill_poison (i_wb_fill_poison),
      .o_wb_release_valid (o_wb_release_valid),
      .o_wb_release (o_wb_release),
      .o_tx_req_flitv (o_tx_req_flitv),
      .o_tx_req_flit (o_tx_req_flit),
      .i_tx_req_lcrdv (i_tx_req_lcrdv),
      .i_rsp_valid (i_rsp_valid && (i_rsp.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP, RSP_DBID_RESP,
                     RSP_READ_RECEIPT, RSP_COMP_CMO, RSP_PERSIST, RSP_COMP_PERSIST, RSP_COMP_ACK})),
      .i_rsp (i_rsp),
      .i_dat_valid (i_dat_valid),
      .i_dat (i_dat),
      .o_dbuf_wr_valid (o_dbuf_wr_valid),
      .o_dbuf_wr (o_dbuf_wr),
      .o_dat_valid (o_dat_valid),
      .o_dat_hdr (o_dat_hdr),
      .i_dat_ready (i_dat_ready),
      .i_dat_sent_valid (i_dat_sent_valid),
      .i_dat_sent_hdr (i_dat_sent_hdr),
      .i_wb_rd_valid (i_wb_rd_valid),
      .i_wb_rd (i_wb_rd),
      .o_wb_rd_data (o_wb_rd_data),
      .o_wb_rd_poison (o_wb_rd_poison),
      .o_evt_valid (o_evt_valid),
      .o_evt (o_evt),
      .o_err (o_err),
      .o_err_rsp (o_err_rsp),
      .o_err_dat (o_err_dat),
      .o_cnt_read (o_cnt_read),
      .o_cnt_write (o_cnt_write)
  );

endmodule
