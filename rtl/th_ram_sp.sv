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
