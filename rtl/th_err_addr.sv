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

    // line buffer parity errors, one lane per read port, logged one cycle
    // later as uncorrectable data
    input  logic     [1:0] i_dbuf_err_valid,
    input  trk_idx_t [1:0] i_dbuf_err_trk,
    output err_evt_t [1:0] o_dbuf_err
);

  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);
  localparam int unsigned PASS = 0;
  localparam int unsigned VICTIM = 1;
  localparam int unsigned WRITERS = 2;
  localparam int unsigned READERS = 2;

  // ---------------------------------------------------------------------------
  // Address tables
  // ---------------------------------------------------------------------------

  // A pass and the SF victim it creates write in the same cycle, so each has
  // its own table, and one flag per tracker names the table written last.
  // Each reader has its own copy of both tables.
  line_addr_t                                         victim_addr_r;
  logic       [WRITERS-1:0]                           wr_en;
  logic       [WRITERS-1:0][IDX_W-1:0]                wr_idx;
  line_addr_t [WRITERS-1:0]                           wr_addr;
  logic       [READERS-1:0]                           rd_en;
  logic       [READERS-1:0][IDX_W-1:0]                rd_idx;
  line_addr_t [READERS-1:0][WRITERS-1:0]              rd_addr;
  logic       [NUM_TRACKERS-1:0]                      from_victim_r;

  always_ff @(posedge i_clk) begin
    victim_addr_r <= i_p2_victim_addr;
  end

  assign wr_en[PASS]     = i_p3_valid;
  assign wr_idx[PASS]    = IDX_W'(i_p3_trk);
  assign wr_addr[PASS]   = i_p3_addr;
  assign wr_en[VICTIM]   = i_p3_victim_valid;
  assign wr_idx[VICTIM]  = IDX_W'(i_p3_victim_trk);
  assign wr_addr[VICTIM] = victim_addr_r;

  for (genvar reader = 0; reader < READERS; reader++) begin : g_read_port
    assign rd_en[reader]  = i_dbuf_err_valid[reader];
    assign rd_idx[reader] = IDX_W'(i_dbuf_err_trk[reader]);
  end

  for (genvar reader = 0; reader < READERS; reader++) begin : g_reader
    for (genvar writer = 0; writer < WRITERS; writer++) begin : g_writer
      th_ram_1r1w #(
          .DEPTH(NUM_TRACKERS),
          .WIDTH(LINE_ADDR_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (wr_en[writer]),
          .i_wr_addr(wr_idx[writer]),
          .i_wr_mask('1),
          .i_wr_data(wr_addr[writer]),
          .i_rd_en  (rd_en[reader]),
          .i_rd_addr(rd_idx[reader]),
          .o_rd_data(rd_addr[reader][writer])
      );
    end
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
  // Lookup
  // ---------------------------------------------------------------------------

  // A read of a row written in the same cycle takes the written address,
  // because the register-file macro leaves that read undefined.
  logic       [READERS-1:0]                           use_victim_r;
  logic       [READERS-1:0][WRITERS-1:0]              bypass_r;
  line_addr_t [WRITERS-1:0]                           bypass_addr_r;
  line_addr_t [READERS-1:0]                           found;

  always_ff @(posedge i_clk) begin
    bypass_addr_r <= wr_addr;
    for (int reader = 0; reader < READERS; reader++) begin
      use_victim_r[reader] <= from_victim_r[rd_idx[reader]];
      for (int writer = 0; writer < WRITERS; writer++) begin
        bypass_r[reader][writer] <= wr_en[writer] && (wr_idx[writer] == rd_idx[reader]);
      end
      if (wr_en[VICTIM] && (wr_idx[VICTIM] == rd_idx[reader])) use_victim_r[reader] <= 1'b1;
      else if (wr_en[PASS] && (wr_idx[PASS] == rd_idx[reader])) use_victim_r[reader] <= 1'b0;
    end
  end

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      if (use_victim_r[reader]) begin
        found[reader] = bypass_r[reader][VICTIM] ? bypass_addr_r[VICTIM] :
            rd_addr[reader][VICTIM];
      end else begin
        found[reader] = bypass_r[reader][PASS] ? bypass_addr_r[PASS] : rd_addr[reader][PASS];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reports
  // ---------------------------------------------------------------------------

  logic [READERS-1:0] dbuf_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) dbuf_valid_r <= '0;
    else dbuf_valid_r <= i_dbuf_err_valid;
  end

  always_comb begin
    for (int reader = 0; reader < READERS; reader++) begin
      o_dbuf_err[reader]       = '0;
      o_dbuf_err[reader].valid = dbuf_valid_r[reader];
      o_dbuf_err[reader].code  = ERR_SLC_DATA_UE;
      o_dbuf_err[reader].addr  = found[reader];
    end
  end

  // Tracker indices are padded to the full build's width, and the padding is
  // checked below.
  logic unused_index;
  assign unused_index = ^{i_p3_trk, i_p3_victim_trk, i_dbuf_err_trk};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_p3_valid || (32'(i_p3_trk) < NUM_TRACKERS))
      && (!i_p3_victim_valid || (32'(i_p3_victim_trk) < NUM_TRACKERS))
      && (!i_dbuf_err_valid[0] || (32'(i_dbuf_err_trk[0]) < NUM_TRACKERS))
      && (!i_dbuf_err_valid[1] || (32'(i_dbuf_err_trk[1]) < NUM_TRACKERS)))
  else $error("th_err_addr: tracker index beyond the tracker count");

  a_dbuf_addr_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_dbuf_err[0].valid && $isunknown(o_dbuf_err[0].addr))
      && !(o_dbuf_err[1].valid && $isunknown(o_dbuf_err[1].addr)))
  else $error("th_err_addr: line buffer error reported without a known line address");
`endif

endmodule
