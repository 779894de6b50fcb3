// =============================================================================
// th_err_addr.sv : line address of each tracker for error reports
// =============================================================================

module th_err_addr
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // P3: the pass's tracker and line, and the SF victim's tracker
    input logic       i_p3_valid,
    input trk_idx_t   i_p3_trk,
    input line_addr_t i_p3_addr,
    input line_addr_t i_p2_victim_addr,
    input logic       i_p3_victim_valid,
    input trk_idx_t   i_p3_victim_trk,

    // line buffer parity error, reported one cycle later with its line
    input  logic     i_dbuf_err_valid,
    input  trk_idx_t i_dbuf_err_trk,
    output err_evt_t o_err
);

  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);
  localparam int unsigned PASS = 0;
  localparam int unsigned VICTIM = 1;
  localparam int unsigned WRITERS = 2;

  // ---------------------------------------------------------------------------
  // Address tables
  // ---------------------------------------------------------------------------

  // A pass and the SF victim it creates write in the same cycle, so each has
  // its own table, and one flag per tracker names the table written last.
  line_addr_t                                     victim_addr_r;
  logic       [WRITERS-1:0]                       wr_en;
  logic       [WRITERS-1:0][         IDX_W-1:0] wr_idx;
  line_addr_t [WRITERS-1:0]                       wr_addr;
  line_addr_t [WRITERS-1:0]                       rd_addr;
  logic       [NUM_TRACKERS-1:0]                  from_victim_r;

  always_ff @(posedge i_clk) begin
    victim_addr_r <= i_p2_victim_addr;
  end

  assign wr_en[PASS]      = i_p3_valid;
  assign wr_idx[PASS]     = IDX_W'(i_p3_trk);
  assign wr_addr[PASS]    = i_p3_addr;
  assign wr_en[VICTIM]    = i_p3_victim_valid;
  assign wr_idx[VICTIM]   = IDX_W'(i_p3_victim_trk);
  assign wr_addr[VICTIM]  = victim_addr_r;

  for (genvar writer = 0; writer < WRITERS; writer++) begin : g_table
    th_ram_1r1w #(
        .DEPTH(NUM_TRACKERS),
        .WIDTH(LINE_ADDR_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (wr_en[writer]),
        .i_wr_addr(wr_idx[writer]),
        .i_wr_mask('1),
        .i_wr_data(wr_addr[writer]),
        .i_rd_en  (i_dbuf_err_valid),
        .i_rd_addr(IDX_W'(i_dbuf_err_trk)),
        .o_rd_data(rd_addr[writer])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      from_victim_r <= '0;
    end else begin
      if (wr_en[PASS]) from_victim_r[wr_idx[PASS]] <= 1'b0;
      if (wr_en[VICTIM]) from_victim_r[wr_idx[VICTIM]] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------

  // A read of a row written in the same cycle takes the written address,
  // because the register-file macro leaves that read undefined.
  logic                                  err_valid_r;
  logic                                  use_victim_r;
  logic       [WRITERS-1:0]              bypass_r;
  line_addr_t [WRITERS-1:0]              bypass_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
    end else begin
      err_valid_r <= i_dbuf_err_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    use_victim_r <= from_victim_r[IDX_W'(i_dbuf_err_trk)];
    for (int writer = 0; writer < WRITERS; writer++) begin
      bypass_r[writer]      <= wr_en[writer] && (wr_idx[writer] == IDX_W'(i_dbuf_err_trk));
      bypass_addr_r[writer] <= wr_addr[writer];
    end
    if (wr_en[VICTIM] && (wr_idx[VICTIM] == IDX_W'(i_dbuf_err_trk))) use_victim_r <= 1'b1;
    else if (wr_en[PASS] && (wr_idx[PASS] == IDX_W'(i_dbuf_err_trk))) use_victim_r <= 1'b0;
  end

  always_comb begin
    o_err       = '0;
    o_err.valid = err_valid_r;
    o_err.code  = ERR_SLC_DATA_UE;
    if (use_victim_r) o_err.addr = bypass_r[VICTIM] ? bypass_addr_r[VICTIM] : rd_addr[VICTIM];
    else o_err.addr = bypass_r[PASS] ? bypass_addr_r[PASS] : rd_addr[PASS];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_err_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_err.valid |-> !$isunknown(o_err.addr))
  else $error("th_err_addr: line buffer error reported without a known line address");
`endif

endmodule
