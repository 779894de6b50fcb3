// =============================================================================
// fakeregfile_32x46.v : ASAP7 register file black box for synthesis
// =============================================================================

(* blackbox *)
module fakeregfile_32x46 (
    input  wire          rclk,
    input  wire          ren_in,
    input  wire [4:0]    raddr_in,
    output wire [45:0]   rdata_out,
    input  wire          wclk,
    input  wire          wen_in,
    input  wire [4:0]    waddr_in,
    input  wire [45:0]   wdata_in,
    input  wire [45:0]   wmask_in
);
endmodule
