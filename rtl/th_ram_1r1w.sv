// =============================================================================
// th_ram_1r1w.sv : two-port RAM wrapper with bit write mask
// =============================================================================

module th_ram_1r1w #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 64
) (
    input logic i_clk,

    input logic                     i_wr_en,
    input logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input logic [        WIDTH-1:0] i_wr_mask,
    input logic [        WIDTH-1:0] i_wr_data,

    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

  if (DEPTH < 2) begin : g_bad_depth
    $error("th_ram_1r1w DEPTH must be at least 2");
  end

`ifndef TH_ASAP7_MACROS

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------

  // Left without reset or initial contents, like the macro it stands for.
  logic [WIDTH-1:0] mem     [DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic             collide;

  assign collide = i_wr_en && (i_wr_addr == i_rd_addr);

  // A read of the row being written returns unknown bits wherever the mask
  // is set, as the register-file macros give no better.
  always_ff @(posedge i_clk) begin
    if (i_wr_en) mem[i_wr_addr] <= (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
    if (i_rd_en) begin
      if (collide) rdata_r <= (mem[i_rd_addr] & ~i_wr_mask) | ({WIDTH{1'bx}} & i_wr_mask);
      else rdata_r <= mem[i_rd_addr];
    end
  end

  assign o_rd_data = rdata_r;

`else

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_KINDS = 3;

  // ASAP7 fakeregfile macros, one read and one write port with a bit mask.
  // Area is the footprint with the 2 um placement halo on every side, in
  // square micrometres.
  localparam int unsigned MACRO_DEPTH[MACRO_KINDS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[MACRO_KINDS] = '{64, 64, 46};
  localparam int unsigned MACRO_AREA[MACRO_KINDS] = '{465, 396, 210};

  function automatic int unsigned tile_count(int unsigned tile_depth, int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  // Least area with halos, then fewest macros
  function automatic int unsigned pick_kind();
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best = 0;
    best_area = tile_count(MACRO_DEPTH[0], MACRO_WIDTH[0]) * MACRO_AREA[0];
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      area = tile_count(MACRO_DEPTH[kind], MACRO_WIDTH[kind]) * MACRO_AREA[kind];
      if ((area < best_area) || ((area == best_area) && (tile_count(
              MACRO_DEPTH[kind], MACRO_WIDTH[kind]
          ) < tile_count(
              MACRO_DEPTH[best], MACRO_WIDTH[best]
          )))) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = pick_kind();
  localparam int unsigned TILE_DEPTH = MACRO_DEPTH[KIND];
  localparam int unsigned TILE_WIDTH = MACRO_WIDTH[KIND];
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE_ADDR_W = $clog2(DEPTH) + TILE_ADDR_W;
  localparam int unsigned PADDED_W = COLS * TILE_WIDTH;

  if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_macro

    // -------------------------------------------------------------------------
    // Tiles
    // -------------------------------------------------------------------------

    logic [WIDE_ADDR_W-1:0]               wr_wide;
    logic [WIDE_ADDR_W-1:0]               rd_wide;
    logic [TILE_ADDR_W-1:0]               wr_tile_addr;
    logic [TILE_ADDR_W-1:0]               rd_tile_addr;
    logic [      ROW_W-1:0]               wr_row;
    logic [      ROW_W-1:0]               rd_row;
    logic [      ROW_W-1:0]               rd_row_r;
    logic [   PADDED_W-1:0]               tile_wdata;
    logic [   PADDED_W-1:0]               tile_wmask;
    logic [       ROWS-1:0][PADDED_W-1:0] tile_rdata;

    // Depths below one macro leave the upper address bits at zero, and the
    // padding columns are never written.
    assign wr_wide      = WIDE_ADDR_W'(i_wr_addr);
    assign rd_wide      = WIDE_ADDR_W'(i_rd_addr);
    assign wr_tile_addr = wr_wide[TILE_ADDR_W-1:0];
    assign rd_tile_addr = rd_wide[TILE_ADDR_W-1:0];
    assign wr_row       = ROW_W'(wr_wide >> TILE_ADDR_W);
    assign rd_row       = ROW_W'(rd_wide >> TILE_ADDR_W);
    assign tile_wdata   = PADDED_W'(i_wr_data);
    assign tile_wmask   = PADDED_W'(i_wr_mask);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_wen;
      logic tile_ren;

      assign tile_wen = i_wr_en && (wr_row == ROW_W'(r));
      assign tile_ren = i_rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (KIND)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (tile_ren),
                .raddr_in (rd_tile_addr),
                .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (tile_wen),
                .waddr_in (wr_tile_addr),
                .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (tile_wmask[c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (tile_ren),
                .raddr_in (rd_tile_addr),
                .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (tile_wen),
                .waddr_in (wr_tile_addr),
                .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (tile_wmask[c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (tile_ren),
                .raddr_in (rd_tile_addr),
                .rdata_out(tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (tile_wen),
                .waddr_in (wr_tile_addr),
                .wdata_in (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (tile_wmask[c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

    // -------------------------------------------------------------------------
    // Read select
    // -------------------------------------------------------------------------

    always_ff @(posedge i_clk) begin
      if (i_rd_en) rd_row_r <= rd_row;
    end

    assign o_rd_data = tile_rdata[rd_row_r][WIDTH-1:0];

    // padding columns are read back and dropped
    logic unused_padding;
    assign unused_padding = ^{tile_rdata, wr_wide, rd_wide};

  end else begin : g_flops

    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) mem[i_wr_addr] <= (mem[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
      if (i_rd_en) rdata_r <= mem[i_rd_addr];
    end

    assign o_rd_data = rdata_r;

  end

`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if ((2 ** $clog2(DEPTH)) != DEPTH) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge i_clk) (!i_wr_en || (i_wr_addr < ($clog2(
        DEPTH
    ))'(DEPTH))) && (!i_rd_en || (i_rd_addr < ($clog2(
        DEPTH
    ))'(DEPTH))))
    else $error("th_ram_1r1w: address out of range");
  end
`endif

endmodule
