// =============================================================================
// tb_gate.sv : gate-level reset and read test of the reduced build
// =============================================================================

`timescale 1ns / 1ps

module tb_gate;

  // ---------------------------------------------------------------------------
  // Constants from the interface specification and register map
  // ---------------------------------------------------------------------------

  localparam int REQ_W = 127;
  localparam int RSP_W = 48;
  localparam int SNP_W = 90;
  localparam int DAT_W = 634;

  localparam int HOME_NODE = 32;
  localparam int CLUSTER = 5;
  localparam int REQ_TXN = 8'h2C;
  localparam logic [47:0] LINE_ADDR = 48'h0000_0012_3440;
  // Line address 0x48D1, so DDR channel 1 at the reset interleave
  localparam int DDR_NODE = 49;

  localparam logic [6:0] REQ_READ_NO_SNP = 7'h00;
  localparam logic [6:0] REQ_READ_SHARED = 7'h06;
  localparam logic [4:0] RSP_COMP_ACK = 5'h03;
  localparam logic [4:0] RSP_READ_RECEIPT = 5'h0A;
  localparam logic [3:0] DAT_COMP_DATA = 4'h1;
  localparam logic [2:0] RESP_UC = 3'd2;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [31:0] ID_SLICE0 = 32'h5448_0000;
  localparam logic [31:0] BUILD_REDUCED = (32'd256 << 8) | 32'd32;

  // Reduced build: units out of reset at cycle 2, sweep of 128 cycles, first
  // receive credit by cycle 138
  localparam int FIRST_CREDIT_LIMIT = 138;
  localparam int RESET_CYCLES = 8;
  localparam int RESET_STAGES = 2;
  localparam int WAIT_LIMIT = 400;

  localparam real PERIOD = 10.0;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;

  logic             rx_req_flitv = 1'b0;
  logic [REQ_W-1:0] rx_req_flit = '0;
  logic             rx_req_lcrdv;
  logic             tx_req_flitv;
  logic [REQ_W-1:0] tx_req_flit;
  logic             tx_req_lcrdv = 1'b0;
  logic             tx_snp_flitv;
  logic [SNP_W-1:0] tx_snp_flit;
  logic             tx_snp_lcrdv = 1'b0;
  logic             rx_rsp_flitv = 1'b0;
  logic [RSP_W-1:0] rx_rsp_flit = '0;
  logic             rx_rsp_lcrdv;
  logic             tx_rsp_flitv;
  logic [RSP_W-1:0] tx_rsp_flit;
  logic             tx_rsp_lcrdv = 1'b0;
  logic             rx_dat_flitv = 1'b0;
  logic [DAT_W-1:0] rx_dat_flit = '0;
  logic             rx_dat_lcrdv;
  logic             tx_dat_flitv;
  logic [DAT_W-1:0] tx_dat_flit;
  logic             tx_dat_lcrdv = 1'b0;

  logic             psel = 1'b0;
  logic             penable = 1'b0;
  logic             pwrite = 1'b0;
  logic [     11:0] paddr = '0;
  logic [     31:0] pwdata = '0;
  logic [      3:0] pstrb = '0;
  logic [      2:0] pprot = '0;
  logic [     31:0] prdata;
  logic             pready;
  logic             pslverr;
  logic             irq;

  always #(PERIOD / 2) clk = ~clk;

  th_home_reduced u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_rx_req_flitv(rx_req_flitv),
      .i_rx_req_flit (rx_req_flit),
      .o_rx_req_lcrdv(rx_req_lcrdv),
      .o_tx_req_flitv(tx_req_flitv),
      .o_tx_req_flit (tx_req_flit),
      .i_tx_req_lcrdv(tx_req_lcrdv),
      .o_tx_snp_flitv(tx_snp_flitv),
      .o_tx_snp_flit (tx_snp_flit),
      .i_tx_snp_lcrdv(tx_snp_lcrdv),
      .i_rx_rsp_flitv(rx_rsp_flitv),
      .i_rx_rsp_flit (rx_rsp_flit),
      .o_rx_rsp_lcrdv(rx_rsp_lcrdv),
      .o_tx_rsp_flitv(tx_rsp_flitv),
      .o_tx_rsp_flit (tx_rsp_flit),
      .i_tx_rsp_lcrdv(tx_rsp_lcrdv),
      .i_rx_dat_flitv(rx_dat_flitv),
      .i_rx_dat_flit (rx_dat_flit),
      .o_rx_dat_lcrdv(rx_dat_lcrdv),
      .o_tx_dat_flitv(tx_dat_flitv),
      .o_tx_dat_flit (tx_dat_flit),
      .i_tx_dat_lcrdv(tx_dat_lcrdv),
      .i_psel        (psel),
      .i_penable     (penable),
      .i_pwrite      (pwrite),
      .i_paddr       (paddr),
      .i_pwdata      (pwdata),
      .i_pstrb       (pstrb),
      .i_pprot       (pprot),
      .o_prdata      (prdata),
      .o_pready      (pready),
      .o_pslverr     (pslverr),
      .o_irq         (irq)
  );

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------

  // Inputs change at the falling edge and outputs are sampled just before the
  // rising edge, so the testbench never races the netlist.
  int               cycle = 0;
  int               errors = 0;
  logic             check_known = 1'b0;
  logic       [9:0] controls;
  int               req_credits = 0;
  int               rsp_credits = 0;
  int               dat_credits = 0;
  int               req_sent = 0;
  int               rsp_sent = 0;
  int               dat_sent = 0;
  int               first_credit = -1;
  int               tx_req_seen = 0;
  int               tx_snp_seen = 0;
  int               tx_rsp_seen = 0;
  int               tx_dat_seen = 0;
  logic [REQ_W-1:0] tx_req_last;
  logic [DAT_W-1:0] tx_dat_last;

  assign controls = {
    rx_req_lcrdv,
    rx_rsp_lcrdv,
    rx_dat_lcrdv,
    tx_req_flitv,
    tx_snp_flitv,
    tx_rsp_flitv,
    tx_dat_flitv,
    pready,
    pslverr,
    irq
  };

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  always @(negedge clk) begin
    #(PERIOD / 2 - 1.0);
    if (check_known && ((^controls) === 1'bx))
      fail($sformatf("control output unknown, lcrdv req/rsp/dat %b%b%b flitv req/snp/rsp/dat %b%b%b%b pready %b pslverr %b irq %b",
                     rx_req_lcrdv, rx_rsp_lcrdv, rx_dat_lcrdv, tx_req_flitv, tx_snp_flitv,
                     tx_rsp_flitv, tx_dat_flitv, pready, pslverr, irq));
    if (rst_n) begin
      if (rx_req_lcrdv === 1'b1) begin
        req_credits++;
        if (first_credit < 0) first_credit = cycle;
      end
      if (rx_rsp_lcrdv === 1'b1) rsp_credits++;
      if (rx_dat_lcrdv === 1'b1) dat_credits++;
      if (tx_req_flitv === 1'b1) begin
        tx_req_seen++;
        tx_req_last = tx_req_flit;
      end
      if (tx_snp_flitv === 1'b1) tx_snp_seen++;
      if (tx_rsp_flitv === 1'b1) tx_rsp_seen++;
      if (tx_dat_flitv === 1'b1) begin
        tx_dat_seen++;
        tx_dat_last = tx_dat_flit;
      end
    end
  end

  // Cycle 0 is the first rising edge that samples reset high
  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // APB4 and link tasks
  // ---------------------------------------------------------------------------

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic error);
    int waited;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    #(PERIOD / 2 - 1.0);
    while (pready !== 1'b1) begin
      if (waited++ > 16) begin
        fail($sformatf("APB access to 0x%03h never ready", addr));
        break;
      end
      @(negedge clk);
      #(PERIOD / 2 - 1.0);
    end
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_check(input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] rdata;
    logic        error;
    apb(1'b0, addr, '0, rdata, error);
    if (error !== 1'b0 || rdata !== expected)
      fail($sformatf("APB read 0x%03h gave 0x%08h error %b, expected 0x%08h", addr, rdata,
                     error, expected));
  endtask

  task automatic wait_credit(input int channel);
    int waited;
    waited = 0;
    while ((channel == 0 && req_credits <= req_sent) || (channel == 1 && rsp_credits <= rsp_sent) ||
           (channel == 2 && dat_credits <= dat_sent)) begin
      if (waited++ > WAIT_LIMIT) begin
        fail($sformatf("no receive credit on channel %0d", channel));
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic send_req(input logic [REQ_W-1:0] flit);
    wait_credit(0);
    @(negedge clk);
    rx_req_flitv = 1'b1;
    rx_req_flit  = flit;
    req_sent++;
    @(negedge clk);
    rx_req_flitv = 1'b0;
  endtask

  task automatic send_rsp(input logic [RSP_W-1:0] flit);
    wait_credit(1);
    @(negedge clk);
    rx_rsp_flitv = 1'b1;
    rx_rsp_flit  = flit;
    rsp_sent++;
    @(negedge clk);
    rx_rsp_flitv = 1'b0;
  endtask

  task automatic send_dat(input logic [DAT_W-1:0] flit);
    wait_credit(2);
    @(negedge clk);
    rx_dat_flitv = 1'b1;
    rx_dat_flit  = flit;
    dat_sent++;
    @(negedge clk);
    rx_dat_flitv = 1'b0;
  endtask

  // Fifteen credits on every transmit channel, the counter's limit
  task automatic grant_tx_credits();
    repeat (15) begin
      @(negedge clk);
      tx_req_lcrdv = 1'b1;
      tx_snp_lcrdv = 1'b1;
      tx_rsp_lcrdv = 1'b1;
      tx_dat_lcrdv = 1'b1;
    end
    @(negedge clk);
    tx_req_lcrdv = 1'b0;
    tx_snp_lcrdv = 1'b0;
    tx_rsp_lcrdv = 1'b0;
    tx_dat_lcrdv = 1'b0;
  endtask

  function automatic int seen(input int channel);
    case (channel)
      0: return req_credits;
      1: return tx_req_seen;
      default: return tx_dat_seen;
    endcase
  endfunction

  task automatic wait_seen(input int channel, input int target, input string what);
    int waited;
    waited = 0;
    while (seen(channel) < target) begin
      if (waited++ > WAIT_LIMIT) begin
        fail($sformatf("no %s", what));
        break;
      end
      @(negedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Flits
  // ---------------------------------------------------------------------------

  function automatic logic [REQ_W-1:0] read_shared();
    logic [REQ_W-1:0] flit;
    flit           = '0;
    flit[126:120]  = 7'(HOME_NODE);
    flit[119:113]  = 7'(CLUSTER);
    flit[112:105]  = 8'(REQ_TXN);
    flit[81:75]    = REQ_READ_SHARED;
    flit[74:72]    = 3'd6;
    flit[71:24]    = LINE_ADDR;
    flit[19]       = 1'b1;
    flit[18]       = 1'b1;
    flit[11:6]     = 6'(CLUSTER * 2);
    return flit;
  endfunction

  function automatic logic [511:0] line_pattern();
    logic [511:0] data;
    for (int i = 0; i < 64; i++) data[8*i+:8] = 8'(8'hA5 ^ (i * 7));
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  logic [ 7:0] downstream_txn;
  logic [ 7:0] tracker;
  logic [31:0] rdata;
  logic        error;

  initial begin
    $display("tb_gate: reset from unknown state");

    // Reset, with every control output known from its fourth cycle, two
    // cycles later than the units would be without the reset register stages
    repeat (RESET_STAGES + 2) @(negedge clk);
    check_known = 1'b1;
    repeat (RESET_CYCLES - RESET_STAGES - 2) @(negedge clk);
    #(PERIOD / 2 - 1.0);
    if (controls[9:2] !== 8'b0) fail("credit, valid or pready not low in reset");
    @(negedge clk);
    rst_n = 1'b1;

    // Registers, with DMT off so that the line comes through the slice
    apb_check(REG_ID, ID_SLICE0);
    apb_check(REG_BUILD, BUILD_REDUCED);
    apb(1'b1, REG_CTRL, 32'h0000_0005, rdata, error);
    if (error !== 1'b0) fail("APB write of CTRL failed");
    apb_check(REG_CTRL, 32'h0000_0005);
    grant_tx_credits();

    // Tag sweep and first credit
    wait_seen(0, 1, "request credit after the tag sweep");
    if (first_credit > FIRST_CREDIT_LIMIT)
      fail($sformatf("first request credit at cycle %0d", first_credit));

    // ReadShared from a cluster, missing the SLC and the SF
    send_req(read_shared());
    wait_seen(1, 1, "downstream read");
    if (tx_req_last[126:120] !== 7'(DDR_NODE) || tx_req_last[119:113] !== 7'(HOME_NODE) ||
        tx_req_last[112:111] !== 2'b10 || tx_req_last[104:98] !== 7'(HOME_NODE) ||
        tx_req_last[81:75] !== REQ_READ_NO_SNP || tx_req_last[74:72] !== 3'd6 ||
        tx_req_last[71:24] !== LINE_ADDR)
      fail($sformatf("downstream read flit %h", tx_req_last));
    downstream_txn = tx_req_last[112:105];

    // Subordinate data, then its ReadReceipt
    begin
      logic [DAT_W-1:0] flit;
      flit           = '0;
      flit[633:627]  = 7'(HOME_NODE);
      flit[626:620]  = 7'(DDR_NODE);
      flit[619:612]  = downstream_txn;
      flit[604:601]  = DAT_COMP_DATA;
      flit[598:596]  = RESP_UC;
      flit[575:512]  = '1;
      flit[511:0]    = line_pattern();
      send_dat(flit);
    end
    send_rsp({7'(HOME_NODE), 7'(DDR_NODE), downstream_txn, RSP_READ_RECEIPT, 21'b0});

    // CompData to the requester, granted UC with no other holder
    wait_seen(2, 1, "CompData to the requester");
    if (tx_dat_last[633:627] !== 7'(CLUSTER) || tx_dat_last[626:620] !== 7'(HOME_NODE) ||
        tx_dat_last[619:612] !== 8'(REQ_TXN) || tx_dat_last[611:605] !== 7'(HOME_NODE) ||
        tx_dat_last[604:601] !== DAT_COMP_DATA || tx_dat_last[600:599] !== 2'b00 ||
        tx_dat_last[598:596] !== RESP_UC || tx_dat_last[595:588] >= 8'd32 ||
        tx_dat_last[583:576] !== 8'h00 || tx_dat_last[575:512] !== '1 ||
        tx_dat_last[511:0] !== line_pattern())
      fail($sformatf("CompData flit %h", tx_dat_last));
    tracker = tx_dat_last[595:588];

    // CompAck, then nothing else may leave
    send_rsp({7'(HOME_NODE), 7'(CLUSTER), tracker, RSP_COMP_ACK, 21'b0});
    repeat (50) @(negedge clk);
    if (tx_req_seen != 1 || tx_snp_seen != 0 || tx_rsp_seen != 0 || tx_dat_seen != 1)
      fail($sformatf("extra flits: req %0d snp %0d rsp %0d dat %0d", tx_req_seen, tx_snp_seen,
                     tx_rsp_seen, tx_dat_seen));
    apb_check(REG_ID, ID_SLICE0);

    if (errors != 0) $fatal(1, "FAIL tb_gate with %0d errors", errors);
    $display("PASS tb_gate after %0d cycles", cycle);
    $finish;
  end

  initial begin
    #(PERIOD * 5000);
    $fatal(1, "FAIL tb_gate timed out");
  end

endmodule
