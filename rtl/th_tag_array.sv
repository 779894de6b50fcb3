// =============================================================================
// th_tag_array.sv : four-bank tag RAM with write buffers and sweep
// =============================================================================

module th_tag_array
  import th_pkg::*;
#(
    parameter int unsigned SETS  = 512,
    parameter int unsigned ROW_W = 64
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // row read, data valid the next cycle
    input  logic                    i_rd_valid,
    input  logic [$clog2(SETS)-1:0] i_rd_set,
    output logic [       ROW_W-1:0] o_rd_row,

    // banks with a pass in P3, and banks that must not be read
    input  logic [TAG_BANKS-1:0] i_p3_busy,
    output logic [TAG_BANKS-1:0] o_bank_block,

    // committed row into the bank write buffer
    input logic                    i_wr_valid,
    input logic [$clog2(SETS)-1:0] i_wr_set,
    input logic [       ROW_W-1:0] i_wr_row,

    output logic [TAG_BANKS-1:0]                   o_wbuf_valid,
    output logic [TAG_BANKS-1:0][$clog2(SETS)-1:0] o_wbuf_set
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned BANK_W = $clog2(TAG_BANKS);
  localparam int unsigned ROWS = SETS / TAG_BANKS;
  localparam int unsigned ROW_IDX_W = SET_W - BANK_W;
  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(ROWS - 1);

  if (SETS < 2 * TAG_BANKS || (2 ** SET_W) != SETS) begin : g_bad_sets
    $error("th_tag_array SETS must be a power of two of at least 8");
  end

  // ---------------------------------------------------------------------------
  // Initialization sweep
  // ---------------------------------------------------------------------------

  logic [ROW_IDX_W-1:0] init_row_r;
  logic [ROW_IDX_W-1:0] init_row_nxt;
  logic                 init_done_r;
  logic                 init_done_nxt;

  always_comb begin
    init_row_nxt  = init_row_r;
    init_done_nxt = init_done_r;
    if (!init_done_r) begin
      init_row_nxt  = init_row_r + ROW_IDX_W'(1);
      init_done_nxt = (init_row_r == LAST_ROW);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_row_r  <= '0;
      init_done_r <= 1'b0;
    end else begin
      init_row_r  <= init_row_nxt;
      init_done_r <= init_done_nxt;
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------------
  // Banks and write buffers
  // ---------------------------------------------------------------------------

  logic [   BANK_W-1:0]                rd_bank;
  logic [ROW_IDX_W-1:0]                rd_row;
  logic [   BANK_W-1:0]                wr_bank;
  logic [ROW_IDX_W-1:0]                wr_row;
  logic [   BANK_W-1:0]                rd_bank_r;

  logic [TAG_BANKS-1:0]                bank_read;
  logic [TAG_BANKS-1:0]                bank_drain;
  logic [TAG_BANKS-1:0]                bank_capture;
  logic [TAG_BANKS-1:0]                wbuf_valid_r;
  logic [TAG_BANKS-1:0]                wbuf_valid_nxt;
  logic [TAG_BANKS-1:0][ROW_IDX_W-1:0] wbuf_row_r;
  logic [TAG_BANKS-1:0][    ROW_W-1:0] wbuf_data_r;
  logic [TAG_BANKS-1:0][    ROW_W-1:0] bank_rdata;

  assign rd_bank = i_rd_set[BANK_W-1:0];
  assign rd_row  = i_rd_set[SET_W-1:BANK_W];
  assign wr_bank = i_wr_set[BANK_W-1:0];
  assign wr_row  = i_wr_set[SET_W-1:BANK_W];

  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_bank
    logic                 ram_en;
    logic                 ram_we;
    logic [ROW_IDX_W-1:0] ram_addr;
    logic [    ROW_W-1:0] ram_wdata;

    assign bank_read[b]      = i_rd_valid && (rd_bank == BANK_W'(b));
    assign bank_drain[b]     = wbuf_valid_r[b] && !bank_read[b];
    assign bank_capture[b]   = i_wr_valid && (wr_bank == BANK_W'(b));
    assign wbuf_valid_nxt[b] = bank_capture[b] || (wbuf_valid_r[b] && !bank_drain[b]);

    // Rows are swept to zero, which is an all-invalid row whose check bits
    // are also zero because the code is linear.
    assign ram_en            = !init_done_r || bank_read[b] || bank_drain[b];
    assign ram_we            = !bank_read[b];
    assign ram_addr          = bank_read[b] ? rd_row : (init_done_r ? wbuf_row_r[b] : init_row_r);
    assign ram_wdata         = init_done_r ? wbuf_data_r[b] : '0;

    th_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(ROW_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(bank_rdata[b])
    );

    always_ff @(posedge i_clk) begin
      if (bank_capture[b]) begin
        wbuf_row_r[b]  <= wr_row;
        wbuf_data_r[b] <= i_wr_row;
      end
    end

    assign o_wbuf_set[b] = {wbuf_row_r[b], BANK_W'(b)};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wbuf_valid_r <= '0;
    else wbuf_valid_r <= wbuf_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) rd_bank_r <= rd_bank;
  end

  assign o_rd_row     = bank_rdata[rd_bank_r];
  assign o_wbuf_valid = wbuf_valid_r;

  // A buffered row cannot drain in a cycle its bank is read, so a P3 commit
  // to that bank would find the buffer still full.
  assign o_bank_block = wbuf_valid_r & i_p3_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_read_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> init_done_r)
  else $error("th_tag_array: read before the sweep finished");

  a_no_write_during_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> init_done_r)
  else $error("th_tag_array: write before the sweep finished");

  a_read_not_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !o_bank_block[rd_bank])
  else $error("th_tag_array: read of a blocked bank");

  a_read_not_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> !(wbuf_valid_r[rd_bank] && (wbuf_row_r[rd_bank] == rd_row)))
  else $error("th_tag_array: read of a set held in the write buffer");

  a_wbuf_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> !(wbuf_valid_r[wr_bank] && !bank_drain[wr_bank]))
  else $error("th_tag_array: write buffer overwritten before it drained");

  a_init_done_sticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r)
  else $error("th_tag_array: init done fell");
`endif

endmodule
