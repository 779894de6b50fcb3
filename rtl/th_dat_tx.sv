// =============================================================================
// th_dat_tx.sv : tx_dat arbitration, payload read and link sender
// =============================================================================

module th_dat_tx
  import th_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input node_id_t i_home_nid,

    // CompData from the trackers
    input  logic     i_trk_valid,
    input  dat_hdr_t i_trk_hdr,
    output logic     o_trk_ready,

    // write data to subordinates from th_mem
    input  logic     i_mem_valid,
    input  dat_hdr_t i_mem_hdr,
    output logic     o_mem_ready,

    // payload sources: line buffer data two cycles after the request, pool
    // data one cycle after
    output logic         o_dbuf_rd_valid,
    output trk_idx_t     o_dbuf_rd_trk,
    input  line_data_t   i_dbuf_rd_data,
    input  line_be_t     i_dbuf_rd_be,
    input  line_poison_t i_dbuf_rd_poison,
    output logic         o_wb_rd_valid,
    output wb_idx_t      o_wb_rd,
    input  line_data_t   i_wb_rd_data,
    input  line_poison_t i_wb_rd_poison,

    // sent (the tracker or th_mem learns its flit has left)
    output logic     o_sent_valid,
    output logic     o_sent_mem,
    output dat_hdr_t o_sent_hdr,

    // tx_dat link
    output logic      o_tx_dat_flitv,
    output dat_flit_t o_tx_dat_flit,
    input  logic      i_tx_dat_lcrdv
);

  localparam int unsigned SOURCES = 2;
  localparam int unsigned SOURCE_TRK = 0;
  localparam int unsigned SOURCE_MEM = 1;
  localparam int unsigned CREDIT_W = $clog2(LINK_TX_CREDITS + 1);

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  logic     [ SOURCES-1:0] request;
  logic     [ SOURCES-1:0] grant;
  logic                    grant_idx;
  logic                    grant_any;
  logic                    credit_free;
  logic                    launch;
  dat_hdr_t                launch_hdr;
  logic     [CREDIT_W-1:0] credits;
  logic                    link_ready;

  logic                    header_r;
  logic                    header_mem_r;
  dat_hdr_t                header_hdr_r;
  logic                    send_r;
  logic                    send_mem_r;
  dat_hdr_t                send_hdr_r;

  assign request[SOURCE_TRK] = i_trk_valid;
  assign request[SOURCE_MEM] = i_mem_valid;

  th_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request),
      .i_advance(launch),
      .o_gnt    (grant),
      .o_gnt_idx(grant_idx),
      .o_valid  (grant_any)
  );

  // A grant needs a credit beyond the flits in the header and payload
  // stages, so a granted flit never waits. Nothing is taken in reset.
  assign credit_free = i_rst_n && (credits > (CREDIT_W'(header_r) + CREDIT_W'(send_r)));
  assign launch = grant_any && credit_free;
  assign o_trk_ready = credit_free && grant[SOURCE_TRK];
  assign o_mem_ready = credit_free && grant[SOURCE_MEM];
  assign launch_hdr = grant_idx ? i_mem_hdr : i_trk_hdr;

  assign o_dbuf_rd_valid = launch && !launch_hdr.from_wb;
  assign o_dbuf_rd_trk = launch_hdr.trk;
  assign o_wb_rd_valid = launch && launch_hdr.from_wb;
  assign o_wb_rd = launch_hdr.wb;

  // ---------------------------------------------------------------------------
  // Header stage
  // ---------------------------------------------------------------------------

  // The pool data is held here one cycle to meet the line buffer data. The
  // pool read stays at the grant, because th_mem frees the entry then.
  line_data_t   header_wb_data_r;
  line_poison_t header_wb_poison_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) header_r <= 1'b0;
    else header_r <= launch;
  end

  always_ff @(posedge i_clk) begin
    if (launch) begin
      header_mem_r <= grant_idx;
      header_hdr_r <= launch_hdr;
    end
    header_wb_data_r   <= i_wb_rd_data;
    header_wb_poison_r <= i_wb_rd_poison;
  end

  // ---------------------------------------------------------------------------
  // Payload stage
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) send_r <= 1'b0;
    else send_r <= header_r;
  end

  always_ff @(posedge i_clk) begin
    if (header_r) begin
      send_mem_r <= header_mem_r;
      send_hdr_r <= header_hdr_r;
    end
  end

  dat_flit_t flit;

  always_comb begin
    flit.tgt_id   = send_hdr_r.tgt_id;
    flit.src_id   = i_home_nid;
    flit.txn_id   = send_hdr_r.txn_id;
    flit.home_nid = send_hdr_r.home_nid;
    flit.opcode   = send_hdr_r.opcode;
    flit.resp_err = send_hdr_r.resp_err;
    flit.resp     = send_hdr_r.resp;
    flit.dbid     = send_hdr_r.dbid;
    flit.qos      = send_hdr_r.qos;
    if (send_hdr_r.from_wb) begin
      flit.poison = header_wb_poison_r;
      flit.be     = '1;
      flit.data   = header_wb_data_r;
    end else begin
      flit.poison = i_dbuf_rd_poison;
      flit.be     = send_hdr_r.use_buffer_be ? i_dbuf_rd_be : '1;
      flit.data   = i_dbuf_rd_data;
    end
  end

  th_link_tx #(
      .WIDTH      (DAT_FLIT_W),
      .MAX_CREDITS(LINK_TX_CREDITS)
  ) u_link (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (send_r),
      .i_flit   (flit),
      .o_ready  (link_ready),
      .o_flitv  (o_tx_dat_flitv),
      .o_flit   (o_tx_dat_flit),
      .i_lcrdv  (i_tx_dat_lcrdv),
      .o_credits(credits)
  );

  assign o_sent_valid = send_r;
  assign o_sent_mem   = send_mem_r;
  assign o_sent_hdr   = send_hdr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_granted_flit_sends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send_r |-> link_ready)
  else $error("th_dat_tx: granted flit found no credit");

  a_pool_whole_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch |-> !(launch_hdr.from_wb && launch_hdr.use_buffer_be))
  else $error("th_dat_tx: write-back entry sent with line buffer byte enables");
`endif

endmodule
