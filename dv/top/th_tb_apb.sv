// =============================================================================
// th_tb_apb.sv : APB4 requester tasks
// =============================================================================

module th_tb_apb (
    input logic i_clk,
    input logic i_rst_n,

    output logic        o_psel,
    output logic        o_penable,
    output logic        o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [ 3:0] o_pstrb,
    output logic [ 2:0] o_pprot,
    input  logic [31:0] i_prdata,
    input  logic        i_pready,
    input  logic        i_pslverr
);

  localparam int unsigned READY_BOUND = 64;

  int unsigned accesses = 0;

  initial begin
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  end

  // Setup and access phases, with the wait for PREADY bounded
  task automatic transfer(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int unsigned waited;
    o_psel    <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite  <= write;
    o_paddr   <= addr;
    o_pwdata  <= write ? wdata : 32'h0;
    o_pstrb   <= write ? strb : 4'h0;
    o_pprot   <= 3'b000;
    @(posedge i_clk);
    o_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
      if (waited > READY_BOUND)
        $fatal(1, "apb: no PREADY within %0d cycles at %h", READY_BOUND, addr);
    end while (!i_pready);
    rdata  = i_prdata;
    slverr = i_pslverr;
    o_psel    <= 1'b0;
    o_penable <= 1'b0;
    o_pwrite  <= 1'b0;
    accesses++;

    // One idle cycle between transfers. Without it Verilator's timing
    // scheduler let the idle values win over the next transfer's setup phase,
    // so a second back-to-back write was never selected.
    @(posedge i_clk);
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input logic expect_error = 1'b0);
    logic [31:0] unused;
    logic        slverr;
    transfer(1'b1, addr, data, strb, unused, slverr);
    if (slverr != expect_error)
      $fatal(1, "apb: write %h got PSLVERR %0b, expected %0b", addr, slverr, expect_error);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data,
                      input logic expect_error = 1'b0);
    logic slverr;
    transfer(1'b0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr != expect_error)
      $fatal(1, "apb: read %h got PSLVERR %0b, expected %0b", addr, slverr, expect_error);
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    read(addr, data);
    if ((data & mask) != (expected & mask))
      $fatal(1, "apb: read %h returned %h, expected %h under mask %h", addr, data, expected, mask);
  endtask

endmodule
