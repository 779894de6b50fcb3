// =============================================================================
// th_regfile_model.sv : ASAP7 register-file simulation body
// =============================================================================

// Pin names follow the platform LEF. A read of the row written in the same
// cycle returns random bits wherever the write mask is set, and the output
// is random in any cycle after no read, so a design that depends on either
// fails its checks.
module th_regfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic        [WIDTH-1:0] mem            [DEPTH];
  int unsigned             collisions = 0;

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

  always_ff @(posedge rclk) begin
    if (!ren_in) rdata_out <= random_word();
    else if (wen_in && (waddr_in == raddr_in)) begin
      rdata_out  <= (mem[raddr_in] & ~wmask_in) | (random_word() & wmask_in);
      collisions <= collisions + 1;
    end else rdata_out <= mem[raddr_in];
  end

  always @(posedge rclk) begin
    if (ren_in && wen_in && (waddr_in == raddr_in)) collisions++;
  end

  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

endmodule
