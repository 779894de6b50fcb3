// =============================================================================
// th_sram_model.sv : ASAP7 one-port fakeram simulation body
// =============================================================================

// Pin names follow the platform LEF. The output holds while ce_in is low and
// turns random on a write, so a design that reads it at those times fails
// its checks. The platform's own Verilog ORs write data into the row, which
// is why it is not used.
module th_sram_model #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 256,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom());
    return word;
  endfunction

  // Testbench access
  function automatic void flip(int unsigned row, int unsigned position);
    mem[row][position] = ~mem[row][position];
  endfunction

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= random_word();
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
