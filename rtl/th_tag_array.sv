// =============================================================================
// th_tag_array.sv : four-bank tag RAM with write buffers and sweep
// =============================================================================

module th_tag_array
  import th_pkg::*;
#(
    parameter int unsigned SETS      = 512,
    parameter int unsigned ROW_W     = 64,
    parameter bit          SPARE_ROW = 1'b0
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

    output logic [   TAG_BANKS-1:0]                   o_wbuf_valid,
    output logic [   TAG_BANKS-1:0][$clog2(SETS)-1:0] o_wbuf_set,
    output logic                                      o_wbuf_spare_valid,
    output logic [$clog2(SETS)-1:0]                   o_wbuf_spare_set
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
  logic [    ROW_W-1:0]                wr_data;
  logic                                wr_clear;
  logic [TAG_BANKS-1:0]                rd_bank_r;

  logic [TAG_BANKS-1:0]                bank_read;
  logic [TAG_BANKS-1:0]                bank_capture;
  logic [TAG_BANKS-1:0][    ROW_W-1:0] bank_rdata;

  logic [TAG_BANKS-1:0]                wbuf_valid_r;
  logic [TAG_BANKS-1:0]                wbuf_valid_nxt;
  logic [TAG_BANKS-1:0][ROW_IDX_W-1:0] wbuf_row_r;
  logic [TAG_BANKS-1:0][    ROW_W-1:0] wbuf_data_r;
  logic [TAG_BANKS-1:0]                head_drain;
  logic [TAG_BANKS-1:0]                head_take;

  logic                                wbuf_spare_valid_r;
  logic                                wbuf_spare_valid_nxt;
  logic [   BANK_W-1:0]                wbuf_spare_bank_r;
  logic [ROW_IDX_W-1:0]                wbuf_spare_row_r;
  logic [    ROW_W-1:0]                wbuf_spare_data_r;
  logic [TAG_BANKS-1:0]                spare_drain;
  logic                                spare_take;

  assign rd_bank  = i_rd_set[BANK_W-1:0];
  assign rd_row   = i_rd_set[SET_W-1:BANK_W];
  assign wr_bank  = i_wr_set[BANK_W-1:0];
  assign wr_row   = i_wr_set[SET_W-1:BANK_W];

  // The head rows load zeros in reset and through the sweep, so the sweep
  // writes them with no gate on the RAM data. Zero is an all-invalid row
  // whose check bits are also zero because the code is linear.
  assign wr_clear = !i_rst_n || !init_done_r;
  assign wr_data  = wr_clear ? '0 : i_wr_row;

  // Each bank has a head row, and one spare row serves whichever bank is
  // read while a commit finds its head full. Only one bank is read per
  // cycle, so at most one bank ever holds two rows and one spare behaves
  // like a second row in every bank. The spare drains first.
  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_bank
    logic                 ram_en;
    logic                 ram_we;
    logic [ROW_IDX_W-1:0] ram_addr;
    logic [    ROW_W-1:0] ram_wdata;

    assign bank_read[b] = i_rd_valid && (rd_bank == BANK_W'(b));
    assign bank_capture[b] = i_wr_valid && (wr_bank == BANK_W'(b));
    assign spare_drain[b]  = wbuf_spare_valid_r && (wbuf_spare_bank_r == BANK_W'(b)) &&
        !bank_read[b];
    assign head_drain[b] = wbuf_valid_r[b] && !bank_read[b] && !spare_drain[b];
    assign head_take[b] = bank_capture[b] && (!wbuf_valid_r[b] || head_drain[b]);
    assign wbuf_valid_nxt[b] = head_take[b] || (wbuf_valid_r[b] && !head_drain[b]);

    assign ram_en = !init_done_r || bank_read[b] || head_drain[b] || spare_drain[b];
    assign ram_we = !bank_read[b];

    always_comb begin
      ram_addr = wbuf_row_r[b];
      if (bank_read[b]) ram_addr = rd_row;
      else if (!init_done_r) ram_addr = init_row_r;
      else if (spare_drain[b]) ram_addr = wbuf_spare_row_r;
    end

    assign ram_wdata = spare_drain[b] ? wbuf_spare_data_r : wbuf_data_r[b];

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
      if (head_take[b] || wr_clear) begin
        wbuf_row_r[b]  <= wr_row;
        wbuf_data_r[b] <= wr_data;
      end
    end

    assign o_wbuf_set[b] = {wbuf_row_r[b], BANK_W'(b)};
  end

  // Spare row
  assign spare_take = i_wr_valid && !head_take[wr_bank];
  assign wbuf_spare_valid_nxt = spare_take || (wbuf_spare_valid_r && (spare_drain == '0));

  if (SPARE_ROW) begin : g_spare
    always_ff @(posedge i_clk) begin
      if (spare_take) begin
        wbuf_spare_bank_r <= wr_bank;
        wbuf_spare_row_r  <= wr_row;
        wbuf_spare_data_r <= wr_data;
      end
    end
  end else begin : g_no_spare
    assign wbuf_spare_bank_r = '0;
    assign wbuf_spare_row_r  = '0;
    assign wbuf_spare_data_r = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbuf_valid_r       <= '0;
      wbuf_spare_valid_r <= 1'b0;
    end else begin
      wbuf_valid_r       <= wbuf_valid_nxt;
      wbuf_spare_valid_r <= SPARE_ROW && wbuf_spare_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) rd_bank_r <= bank_read;
  end

  // One-hot AND-OR select, since a macro holds its last read on its output
  always_comb begin
    o_rd_row = '0;
    for (int b = 0; b < TAG_BANKS; b++) begin
      o_rd_row |= bank_rdata[b] & {ROW_W{rd_bank_r[b]}};
    end
  end

  assign o_wbuf_valid       = wbuf_valid_r;
  assign o_wbuf_spare_valid = wbuf_spare_valid_r;
  assign o_wbuf_spare_set   = {wbuf_spare_row_r, wbuf_spare_bank_r};

  // A bank whose buffered rows are all full cannot drain in a cycle it is
  // read, so a P3 commit to it would find no free row.
  for (genvar b = 0; b < TAG_BANKS; b++) begin : g_block
    if (SPARE_ROW) begin : g_two_rows
      assign o_bank_block[b] = i_p3_busy[b] && wbuf_valid_r[b] && wbuf_spare_valid_r &&
          (wbuf_spare_bank_r == BANK_W'(b));
    end else begin : g_one_row
      assign o_bank_block[b] = i_p3_busy[b] && wbuf_valid_r[b];
    end
  end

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
      i_rd_valid |-> !(wbuf_valid_r[rd_bank] && (wbuf_row_r[rd_bank] == rd_row)) &&
      !(wbuf_spare_valid_r && (o_wbuf_spare_set == i_rd_set)))
  else $error("th_tag_array: read of a set held in the write buffer");

  a_wbuf_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid |-> head_take[wr_bank] ||
      (SPARE_ROW && (!wbuf_spare_valid_r || (spare_drain != '0))))
  else $error("th_tag_array: write buffer overwritten before it drained");

  a_spare_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wbuf_spare_valid_r |-> wbuf_valid_r[wbuf_spare_bank_r])
  else $error("th_tag_array: spare row held without a head row in its bank");

  a_spare_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wbuf_spare_valid_r |-> (wbuf_row_r[wbuf_spare_bank_r] != wbuf_spare_row_r))
  else $error("th_tag_array: one set buffered twice");

  a_init_done_sticks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r)
  else $error("th_tag_array: init done fell");
`endif

endmodule
