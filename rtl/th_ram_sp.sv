// =============================================================================
// th_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module th_ram_sp #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  if (DEPTH < 2) begin : g_bad_depth
    $error("th_ram_sp DEPTH must be at least 2");
  end

`ifndef TH_ASAP7_MACROS

  // ---------------------------------------------------------------------------
  // Array
  // ---------------------------------------------------------------------------

  // Left without reset or initial contents, like the macro it stands for.
  logic [WIDTH-1:0] mem     [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) mem[i_addr] <= i_wdata;
    if (i_en && !i_we) rdata_r <= mem[i_addr];
  end

  assign o_rdata = rdata_r;

`else

  // ---------------------------------------------------------------------------
  // Macro choice
  // ---------------------------------------------------------------------------

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned MACRO_KINDS = 3;

  // Candidate ASAP7 fakeram macros, all one-port without a write mask.
  // Area is the footprint in square micrometres.
  localparam int unsigned MACRO_DEPTH[MACRO_KINDS] = '{256, 64, 2048};
  localparam int unsigned MACRO_WIDTH[MACRO_KINDS] = '{256, 256, 39};
  localparam int unsigned MACRO_AREA[MACRO_KINDS] = '{2793, 1556, 3387};

  function automatic int unsigned tile_count(int unsigned tile_depth, int unsigned tile_width);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width);
  endfunction

  // Fewest macros first, then least area, because every macro adds a halo
  // and a placement decision.
  function automatic int unsigned pick_kind();
    int unsigned best;
    int unsigned best_tiles;
    int unsigned tiles;
    best = 0;
    best_tiles = tile_count(MACRO_DEPTH[0], MACRO_WIDTH[0]);
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      tiles = tile_count(MACRO_DEPTH[kind], MACRO_WIDTH[kind]);
      if ((tiles < best_tiles) ||
          ((tiles == best_tiles) && (MACRO_AREA[kind] < MACRO_AREA[best]))) begin
        best = kind;
        best_tiles = tiles;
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

  if (DEPTH * WIDTH > FLOP_LIMIT_BITS) begin : g_macro

    // -------------------------------------------------------------------------
    // Tiles
    // -------------------------------------------------------------------------

    logic [    WIDE_ADDR_W-1:0]                      wide_addr;
    logic [    TILE_ADDR_W-1:0]                      tile_addr;
    logic [COLS*TILE_WIDTH-1:0]                      tile_wdata;
    logic [           ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;
    logic [          ROW_W-1:0]                      row;
    logic [          ROW_W-1:0]                      row_r;

    // Depths below one macro leave the upper address bits at zero
    assign wide_addr  = WIDE_ADDR_W'(i_addr);
    assign tile_addr  = wide_addr[TILE_ADDR_W-1:0];
    assign row        = ROW_W'(wide_addr >> TILE_ADDR_W);
    assign tile_wdata = (COLS * TILE_WIDTH)'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_en;

      assign tile_en = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (KIND)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tile_rdata[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

    // -------------------------------------------------------------------------
    // Read select
    // -------------------------------------------------------------------------

    // The select moves on reads only, and a row that is not enabled keeps
    // its output, so o_rdata holds until the next read. A write to the row
    // last read is the exception, as the macro drives the addressed word.
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) row_r <= row;
    end

    assign o_rdata = tile_rdata[row_r][WIDTH-1:0];

  end else begin : g_flops

    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) mem[i_addr] <= i_wdata;
      if (i_en && !i_we) rdata_r <= mem[i_addr];
    end

    assign o_rdata = rdata_r;

  end

`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A single i_we bit makes a read and a write in one cycle unrepresentable,
  // so only the address range needs a check, and only when it can be exceeded.
  if ((2 ** $clog2(DEPTH)) != DEPTH) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge i_clk) i_en |-> (i_addr < ($clog2(DEPTH))'(DEPTH)))
    else $error("th_ram_sp: address out of range");
  end
`endif

endmodule
