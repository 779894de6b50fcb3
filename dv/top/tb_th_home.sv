// =============================================================================
// tb_th_home.sv : top-level testbench of the home-node slice
// =============================================================================

module tb_th_home
  import th_pkg::*;
  import th_ref_pkg::*;
#(
    parameter int unsigned SLICE_ID          = 0,
    parameter int unsigned NUM_TRACKERS      = FULL_NUM_TRACKERS,
    parameter int unsigned INTERNAL_TRACKERS = FULL_INTERNAL_TRACKERS,
    parameter int unsigned WB_ENTRIES        = FULL_WB_ENTRIES,
    parameter int unsigned SF_SETS           = FULL_SF_SETS,
    parameter int unsigned SLC_SETS          = FULL_SLC_SETS
);

  localparam int unsigned HOME_NODE = 32 + SLICE_ID;
  localparam node_id_t HOME = node_id_t'(HOME_NODE);
  localparam int unsigned SF_SET_W = $clog2(SF_SETS);
  localparam int unsigned SLC_SET_W = $clog2(SLC_SETS);
  localparam int unsigned SWEEP_CYCLES = (SF_SETS >= SLC_SETS ? SF_SETS : SLC_SETS) / TAG_BANKS;
  localparam int unsigned INGRESS_POOL = NUM_TRACKERS - INTERNAL_TRACKERS;
  localparam int unsigned SLC_HIT_TARGET = 14;
  localparam logic [11:0] ID_REG_ADDR = 12'h000;
  localparam logic [11:0] CTRL_REG_ADDR = 12'h010;
  localparam logic [11:0] MAINT_REG_ADDR = 12'h060;
  localparam logic [31:0] ID_VALUE = 32'h5448_0000 | 32'(SLICE_ID);
  localparam logic [31:0] MAINT_GO = 32'h10;
  localparam logic [31:0] MAINT_BUSY = 32'h20;
  localparam logic [31:0] MAINT_ERROR = 32'h40;

  // ---------------------------------------------------------------------------
  // Clock, reset, cycle count and watchdog
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  longint cycle;
  longint watchdog_limit;
  string test_name;

  // Test loops use variable bounds, so Verilator keeps them rolled.
  int num_clusters = NUM_CLUSTERS;
  int sf_ways = SF_WAYS;
  int conflicts = 20;
  int rounds = 8;
  int newcomers = 24;
  int pool_size = 64;
  int txn_ids = 256;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 400000;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) $fatal(1, "%s: watchdog expired at cycle %0d", test_name, cycle);
  end

  initial cycle = 0;

  // Reset pipeline start-up
  // The units' reset copies power up at random and take the port's reset two
  // edges after it is first sampled, so concurrent assertions are switched on
  // only after the third edge.
  initial begin
    $assertcontrol(4);
    repeat (3) @(posedge clk);
    #1 $assertcontrol(3);
  end

  // ---------------------------------------------------------------------------
  // Mesh channels
  // ---------------------------------------------------------------------------

  localparam int unsigned NODES = NUM_NODES;

  // A second node that is not a cluster, in the unused range
  localparam int unsigned SPARE_NODE = 90;

  logic [NODES-1:0] present;

  always_comb begin
    present = '0;
    for (int n = 0; n < int'(NUM_CLUSTERS); n++) present[n] = 1'b1;
    for (int n = 0; n < int'(NUM_SUBS); n++) present[int'(NODE_DDR_BASE)+n] = 1'b1;
    present[DEVICE_NODE] = 1'b1;
    present[SPARE_NODE]  = 1'b1;
  end

  logic                    req_in_valid       [NODES];
  logic   [REQ_FLIT_W-1:0] req_in_flit        [NODES];
  logic                    req_out_valid      [NODES];
  logic   [REQ_FLIT_W-1:0] req_out_flit       [NODES];
  longint                  req_out_time       [NODES];
  logic                    rsp_in_valid       [NODES];
  logic   [RSP_FLIT_W-1:0] rsp_in_flit        [NODES];
  logic                    rsp_out_valid      [NODES];
  logic   [RSP_FLIT_W-1:0] rsp_out_flit       [NODES];
  longint                  rsp_out_time       [NODES];
  logic                    snp_in_valid       [NODES];
  logic   [SNP_FLIT_W-1:0] snp_in_flit        [NODES];
  logic                    snp_out_valid      [NODES];
  logic   [SNP_FLIT_W-1:0] snp_out_flit       [NODES];
  longint                  snp_out_time       [NODES];
  logic                    dat_in_valid       [NODES];
  logic   [DAT_FLIT_W-1:0] dat_in_flit        [NODES];
  logic                    dat_out_valid      [NODES];
  logic   [DAT_FLIT_W-1:0] dat_out_flit       [NODES];
  longint                  dat_out_time       [NODES];

  // slice ports
  logic                    rx_req_flitv;
  logic   [REQ_FLIT_W-1:0] rx_req_flit;
  logic                    rx_req_lcrdv;
  logic                    tx_req_flitv;
  logic   [REQ_FLIT_W-1:0] tx_req_flit;
  logic                    tx_req_lcrdv;
  logic                    tx_snp_flitv;
  logic   [SNP_FLIT_W-1:0] tx_snp_flit;
  logic                    tx_snp_lcrdv;
  logic                    rx_rsp_flitv;
  logic   [RSP_FLIT_W-1:0] rx_rsp_flit;
  logic                    rx_rsp_lcrdv;
  logic                    tx_rsp_flitv;
  logic   [RSP_FLIT_W-1:0] tx_rsp_flit;
  logic                    tx_rsp_lcrdv;
  logic                    rx_dat_flitv;
  logic   [DAT_FLIT_W-1:0] rx_dat_flit;
  logic                    rx_dat_lcrdv;
  logic                    tx_dat_flitv;
  logic   [DAT_FLIT_W-1:0] tx_dat_flit;
  logic                    tx_dat_lcrdv;

  // unused slice directions of a channel
  logic                    snp_rx_unused;
  logic   [SNP_FLIT_W-1:0] snp_rx_flit_unused;

  th_tb_link_mesh #(
      .W        (REQ_FLIT_W),
      .NODES    (NODES),
      .HOME_NODE(HOME_NODE),
      .HOME_RX  (1'b1),
      .HOME_TX  (1'b1),
      .NAME     ("req")
  ) u_mesh_req (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cycle       (cycle),
      .i_node_present(present),
      .i_node_valid  (req_in_valid),
      .i_node_flit   (req_in_flit),
      .o_node_valid  (req_out_valid),
      .o_node_flit   (req_out_flit),
      .o_node_time   (req_out_time),
      .o_rx_flitv    (rx_req_flitv),
      .o_rx_flit     (rx_req_flit),
      .i_rx_lcrdv    (rx_req_lcrdv),
      .i_tx_flitv    (tx_req_flitv),
      .i_tx_flit     (tx_req_flit),
      .o_tx_lcrdv    (tx_req_lcrdv)
  );

  th_tb_link_mesh #(
      .W        (SNP_FLIT_W),
      .NODES    (NODES),
      .HOME_NODE(HOME_NODE),
      .HOME_RX  (1'b0),
      .HOME_TX  (1'b1),
      .NAME     ("snp")
  ) u_mesh_snp (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cycle       (cycle),
      .i_node_present(present),
      .i_node_valid  (snp_in_valid),
      .i_node_flit   (snp_in_flit),
      .o_node_valid  (snp_out_valid),
      .o_node_flit   (snp_out_flit),
      .o_node_time   (snp_out_time),
      .o_rx_flitv    (snp_rx_unused),
      .o_rx_flit     (snp_rx_flit_unused),
      .i_rx_lcrdv    (1'b0),
      .i_tx_flitv    (tx_snp_flitv),
      .i_tx_flit     (tx_snp_flit),
      .o_tx_lcrdv    (tx_snp_lcrdv)
  );

  th_tb_link_mesh #(
      .W        (RSP_FLIT_W),
      .NODES    (NODES),
      .HOME_NODE(HOME_NODE),
      .HOME_RX  (1'b1),
      .HOME_TX  (1'b1),
      .NAME     ("rsp")
  ) u_mesh_rsp (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cycle       (cycle),
      .i_node_present(present),
      .i_node_valid  (rsp_in_valid),
      .i_node_flit   (rsp_in_flit),
      .o_node_valid  (rsp_out_valid),
      .o_node_flit   (rsp_out_flit),
      .o_node_time   (rsp_out_time),
      .o_rx_flitv    (rx_rsp_flitv),
      .o_rx_flit     (rx_rsp_flit),
      .i_rx_lcrdv    (rx_rsp_lcrdv),
      .i_tx_flitv    (tx_rsp_flitv),
      .i_tx_flit     (tx_rsp_flit),
      .o_tx_lcrdv    (tx_rsp_lcrdv)
  );

  th_tb_link_mesh #(
      .W        (DAT_FLIT_W),
      .NODES    (NODES),
      .HOME_NODE(HOME_NODE),
      .HOME_RX  (1'b1),
      .HOME_TX  (1'b1),
      .NAME     ("dat")
  ) u_mesh_dat (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_cycle       (cycle),
      .i_node_present(present),
      .i_node_valid  (dat_in_valid),
      .i_node_flit   (dat_in_flit),
      .o_node_valid  (dat_out_valid),
      .o_node_flit   (dat_out_flit),
      .o_node_time   (dat_out_time),
      .o_rx_flitv    (rx_dat_flitv),
      .o_rx_flit     (rx_dat_flit),
      .i_rx_lcrdv    (rx_dat_lcrdv),
      .i_tx_flitv    (tx_dat_flitv),
      .i_tx_flit     (tx_dat_flit),
      .o_tx_lcrdv    (tx_dat_lcrdv)
  );

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  th_home #(
      .SLICE_ID         (SLICE_ID),
      .NUM_TRACKERS     (NUM_TRACKERS),
      .INTERNAL_TRACKERS(INTERNAL_TRACKERS),
      .WB_ENTRIES       (WB_ENTRIES),
      .SF_SETS          (SF_SETS),
      .SLC_SETS         (SLC_SETS)
  ) u_dut (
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
  // Link partners
  // ---------------------------------------------------------------------------

  logic                    cl_req_valid    [NUM_CLUSTERS];
  logic   [REQ_FLIT_W-1:0] cl_req_flit     [NUM_CLUSTERS];
  logic                    cl_rsp_valid    [NUM_CLUSTERS];
  logic   [RSP_FLIT_W-1:0] cl_rsp_flit     [NUM_CLUSTERS];
  logic                    cl_dat_valid    [NUM_CLUSTERS];
  logic   [DAT_FLIT_W-1:0] cl_dat_flit     [NUM_CLUSTERS];
  logic                    cl_snp_valid_in [NUM_CLUSTERS];
  logic   [SNP_FLIT_W-1:0] cl_snp_flit_in  [NUM_CLUSTERS];
  longint                  cl_snp_time_in  [NUM_CLUSTERS];
  logic                    cl_rsp_valid_in [NUM_CLUSTERS];
  logic   [RSP_FLIT_W-1:0] cl_rsp_flit_in  [NUM_CLUSTERS];
  longint                  cl_rsp_time_in  [NUM_CLUSTERS];
  logic                    cl_dat_valid_in [NUM_CLUSTERS];
  logic   [DAT_FLIT_W-1:0] cl_dat_flit_in  [NUM_CLUSTERS];
  longint                  cl_dat_time_in  [NUM_CLUSTERS];

  logic                    sub_req_valid_in[    NUM_SUBS];
  logic   [REQ_FLIT_W-1:0] sub_req_flit_in [    NUM_SUBS];
  logic                    sub_dat_valid_in[    NUM_SUBS];
  logic   [DAT_FLIT_W-1:0] sub_dat_flit_in [    NUM_SUBS];
  logic                    sub_rsp_valid   [    NUM_SUBS];
  logic   [RSP_FLIT_W-1:0] sub_rsp_flit    [    NUM_SUBS];
  logic                    sub_dat_valid   [    NUM_SUBS];
  logic   [DAT_FLIT_W-1:0] sub_dat_flit    [    NUM_SUBS];

  th_tb_cluster #(
      .HOME_NODE(HOME_NODE)
  ) u_cluster (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cycle         (cycle),
      .o_req_valid     (cl_req_valid),
      .o_req_flit      (cl_req_flit),
      .o_rsp_valid     (cl_rsp_valid),
      .o_rsp_flit      (cl_rsp_flit),
      .o_dat_valid     (cl_dat_valid),
      .o_dat_flit      (cl_dat_flit),
      .i_snp_valid     (cl_snp_valid_in),
      .i_snp_flit      (cl_snp_flit_in),
      .i_snp_time      (cl_snp_time_in),
      .i_rsp_valid     (cl_rsp_valid_in),
      .i_rsp_flit      (cl_rsp_flit_in),
      .i_rsp_time      (cl_rsp_time_in),
      .i_dat_valid     (cl_dat_valid_in),
      .i_dat_flit      (cl_dat_flit_in),
      .i_dat_time      (cl_dat_time_in),
      .i_home_rsp_valid(tx_rsp_flitv),
      .i_home_rsp_flit (tx_rsp_flit),
      .i_home_dat_valid(tx_dat_flitv),
      .i_home_dat_flit (tx_dat_flit)
  );

  th_tb_subordinate #(
      .HOME_NODE(HOME_NODE)
  ) u_sub (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cycle    (cycle),
      .i_req_valid(sub_req_valid_in),
      .i_req_flit (sub_req_flit_in),
      .i_dat_valid(sub_dat_valid_in),
      .i_dat_flit (sub_dat_flit_in),
      .o_rsp_valid(sub_rsp_valid),
      .o_rsp_flit (sub_rsp_flit),
      .o_dat_valid(sub_dat_valid),
      .o_dat_flit (sub_dat_flit)
  );

  th_tb_apb u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  // ---------------------------------------------------------------------------
  // Memory map mirror
  // ---------------------------------------------------------------------------

  // Accepted APB writes to DDR_INTERLEAVE and the PMEM windows are copied to
  // the subordinate model, which checks the target of every request against
  // them. A test must let traffic drain before it moves a line, because a
  // request sent under the old map would arrive after the copy.
  localparam logic [11:0] MAP_FIRST_ADDR = 12'h038;
  localparam logic [11:0] MAP_LAST_ADDR  = 12'h05C;

  logic [31:0] map_shadow[10];

  function automatic logic [31:0] map_reset_value(int index);
    case (index)
      0:       return 32'h0000_0000;
      2:       return 32'hC000_0000;
      3:       return 32'h0000_0003;
      4:       return 32'hDFFF_FFFF;
      5:       return 32'h0000_0003;
      6:       return 32'hE000_0000;
      7:       return 32'h0000_0003;
      8:       return 32'hFFFF_FFFF;
      9:       return 32'h0000_03FF;
      default: return 32'h0000_0000;
    endcase
  endfunction

  // Word index from 0x038. Index 1 (0x03C) is not a register and keeps zero.
  function automatic logic [31:0] map_field_mask(int index);
    case (index)
      0:             return 32'h0000_0003;
      3, 5, 7, 9:    return 32'h0000_03FF;
      2, 4, 6, 8:    return 32'hFFFF_FFFF;
      default:       return 32'h0000_0000;
    endcase
  endfunction

  function automatic line_addr_t map_line(int index);
    return line_addr_t'({map_shadow[index+1][9:0], map_shadow[index]});
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 10; i++) map_shadow[i] = map_reset_value(i);
    end else if (psel && penable && pready && pwrite && !pslverr && paddr >= MAP_FIRST_ADDR &&
                 paddr <= MAP_LAST_ADDR && paddr[1:0] == 2'b00) begin
      int          index;
      logic [31:0] mask;
      index = int'(paddr - MAP_FIRST_ADDR) / 4;
      mask  = map_field_mask(index);
      for (int b = 0; b < 4; b++)
      if (pstrb[b]) map_shadow[index][8*b+:8] = pwdata[8*b+:8] & mask[8*b+:8];
      u_sub.set_memory_map(int'(map_shadow[0][1:0]), map_line(2), map_line(4), map_line(6),
                           map_line(8));
    end
  end

  th_tb_checkers #(
      .SF_SETS (SF_SETS),
      .SLC_SETS(SLC_SETS)
  ) u_check (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_cycle(cycle)
  );

  th_tb_seq_check #(
      .HOME_NODE   (HOME_NODE),
      .NODES       (NODES),
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES)
  ) u_seq (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cycle         (cycle),
      .i_rx_req_flitv  (rx_req_flitv),
      .i_rx_req_flit   (rx_req_flit),
      .i_tx_req_flitv  (tx_req_flitv),
      .i_tx_req_flit   (tx_req_flit),
      .i_tx_snp_flitv  (tx_snp_flitv),
      .i_tx_snp_flit   (tx_snp_flit),
      .i_rx_rsp_flitv  (rx_rsp_flitv),
      .i_rx_rsp_flit   (rx_rsp_flit),
      .i_tx_rsp_flitv  (tx_rsp_flitv),
      .i_tx_rsp_flit   (tx_rsp_flit),
      .i_rx_dat_flitv  (rx_dat_flitv),
      .i_rx_dat_flit   (rx_dat_flit),
      .i_tx_dat_flitv  (tx_dat_flitv),
      .i_tx_dat_flit   (tx_dat_flit),
      .i_node_rsp_valid(rsp_out_valid),
      .i_node_rsp_flit (rsp_out_flit),
      .i_node_dat_valid(dat_out_valid),
      .i_node_dat_flit (dat_out_flit)
  );

  // Non-cluster requester. Each flit leaves from the node named by its SrcID,
  // SPARE_NODE or else dev_node. A test may move dev_node to a subordinate's
  // node ID, whose data flits then share that node's port with the subordinate.
  int                         dev_node = DEVICE_NODE;
  int                         dev_req_node = DEVICE_NODE;
  int                         dev_dat_node = DEVICE_NODE;
  logic                       dev_req_valid;
  logic      [REQ_FLIT_W-1:0] dev_req_flit;
  logic                       dev_dat_valid;
  logic      [DAT_FLIT_W-1:0] dev_dat_flit;
  req_flit_t                  dev_req_q     [$];
  dat_flit_t                  dev_dat_q     [$];
  rsp_flit_t                  dev_rsp_seen  [$];
  int                         dev_dat_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      dev_req_q.delete();
      dev_dat_q.delete();
      dev_req_valid <= 1'b0;
      dev_dat_valid <= 1'b0;
      dev_req_flit  <= '0;
      dev_dat_flit  <= '0;
      dev_req_node  <= DEVICE_NODE;
      dev_dat_node  <= DEVICE_NODE;
    end else begin
      dev_req_valid <= dev_req_q.size() > 0;
      if (dev_req_q.size() > 0) begin
        dev_req_node <= (dev_req_q[0].src_id == node_id_t'(SPARE_NODE)) ? SPARE_NODE : dev_node;
        dev_req_flit <= dev_req_q.pop_front();
      end
      dev_dat_valid <= dev_dat_q.size() > 0;
      if (dev_dat_q.size() > 0) begin
        dev_dat_node <= (dev_dat_q[0].src_id == node_id_t'(SPARE_NODE)) ? SPARE_NODE : dev_node;
        dev_dat_flit <= dev_dat_q.pop_front();
      end
      if (rsp_out_valid[dev_node]) dev_rsp_seen.push_back(rsp_flit_t'(rsp_out_flit[dev_node]));
      if (dev_node != SPARE_NODE && rsp_out_valid[SPARE_NODE])
        dev_rsp_seen.push_back(rsp_flit_t'(rsp_out_flit[SPARE_NODE]));
      if ((dat_out_valid[dev_node] && !is_subordinate(node_id_t'(dev_node))) ||
          dat_out_valid[SPARE_NODE])
        dev_dat_seen++;
      if (snp_out_valid[dev_node] || snp_out_valid[SPARE_NODE])
        $fatal(1, "snoop sent to a non-cluster node");
      if (dev_dat_valid && is_subordinate(node_id_t'(dev_dat_node)) &&
          sub_dat_valid[dev_dat_node-int'(NODE_DDR_BASE)])
        $fatal(1, "requester and subordinate %0d sent data in one cycle", dev_dat_node);
    end
  end

  // ---------------------------------------------------------------------------
  // Node wiring
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int n = 0; n < int'(NODES); n++) begin
      req_in_valid[n] = 1'b0;
      req_in_flit[n]  = '0;
      rsp_in_valid[n] = 1'b0;
      rsp_in_flit[n]  = '0;
      snp_in_valid[n] = 1'b0;
      snp_in_flit[n]  = '0;
      dat_in_valid[n] = 1'b0;
      dat_in_flit[n]  = '0;
    end
    for (int c = 0; c < int'(NUM_CLUSTERS); c++) begin
      req_in_valid[c] = cl_req_valid[c];
      req_in_flit[c] = cl_req_flit[c];
      rsp_in_valid[c] = cl_rsp_valid[c];
      rsp_in_flit[c] = cl_rsp_flit[c];
      dat_in_valid[c] = cl_dat_valid[c];
      dat_in_flit[c] = cl_dat_flit[c];
      cl_snp_valid_in[c] = snp_out_valid[c];
      cl_snp_flit_in[c] = snp_out_flit[c];
      cl_snp_time_in[c] = snp_out_time[c];
      cl_rsp_valid_in[c] = rsp_out_valid[c];
      cl_rsp_flit_in[c] = rsp_out_flit[c];
      cl_rsp_time_in[c] = rsp_out_time[c];
      cl_dat_valid_in[c] = dat_out_valid[c];
      cl_dat_flit_in[c] = dat_out_flit[c];
      cl_dat_time_in[c] = dat_out_time[c];
    end
    for (int s = 0; s < int'(NUM_SUBS); s++) begin
      rsp_in_valid[int'(NODE_DDR_BASE)+s] = sub_rsp_valid[s];
      rsp_in_flit[int'(NODE_DDR_BASE)+s] = sub_rsp_flit[s];
      dat_in_valid[int'(NODE_DDR_BASE)+s] = sub_dat_valid[s];
      dat_in_flit[int'(NODE_DDR_BASE)+s] = sub_dat_flit[s];
      sub_req_valid_in[s] = req_out_valid[int'(NODE_DDR_BASE)+s];
      sub_req_flit_in[s] = req_out_flit[int'(NODE_DDR_BASE)+s];
      sub_dat_valid_in[s] = dat_out_valid[int'(NODE_DDR_BASE)+s];
      sub_dat_flit_in[s] = dat_out_flit[int'(NODE_DDR_BASE)+s];
    end
    req_in_valid[dev_req_node] = dev_req_valid;
    req_in_flit[dev_req_node]  = dev_req_flit;
    if (dev_dat_valid) begin
      dat_in_valid[dev_dat_node] = 1'b1;
      dat_in_flit[dev_dat_node]  = dev_dat_flit;
    end
  end

  // Nothing may reach a node that only ever sends: clusters get no requests,
  // subordinates get no snoops.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < int'(NUM_CLUSTERS); c++)
      if (req_out_valid[c]) $fatal(1, "request delivered to cluster %0d", c);
      for (int s = 0; s < int'(NUM_SUBS); s++)
      if (snp_out_valid[int'(NODE_DDR_BASE)+s] ||
          (rsp_out_valid[int'(NODE_DDR_BASE)+s] && int'(NODE_DDR_BASE) + s != dev_node))
        $fatal(1, "snoop or response delivered to subordinate %0d", int'(NODE_DDR_BASE) + s);
    end
  end

  // ---------------------------------------------------------------------------
  // Port monitors for measurements
  // ---------------------------------------------------------------------------

  // Cycle of the latest request flit per (cluster, TxnID) at the slice port,
  // and of the first CompData that followed it.
  longint req_seen_at  [NUM_CLUSTERS][256];
  longint data_seen_at [NUM_CLUSTERS][256];
  longint snp_fwd_seen;
  longint snp_multi_count = 0;
  longint snp_multi_first = -1;
  longint snp_multi_last = -1;
  logic [NUM_CLUSTERS-1:0] snp_multi_targets = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      req_flit_t r;
      dat_flit_t d;
      snp_flit_t s;
      r = req_flit_t'(rx_req_flit);
      d = dat_flit_t'(tx_dat_flit);
      s = snp_flit_t'(tx_snp_flit);
      if (rx_req_flitv && is_cluster(r.src_id)) begin
        req_seen_at[r.src_id][r.txn_id]  = cycle;
        data_seen_at[r.src_id][r.txn_id] = -1;
      end
      if (tx_dat_flitv && d.opcode == DAT_COMP_DATA && is_cluster(
              d.tgt_id
          ) && data_seen_at[d.tgt_id][d.txn_id] < 0)
        data_seen_at[d.tgt_id][d.txn_id] = cycle;
      if (tx_snp_flitv && s.opcode inside {SNP_SHARED_FWD, SNP_CLEAN_FWD, SNP_NOT_SHARED_DIRTY_FWD,
                                           SNP_ONCE_FWD, SNP_UNIQUE_FWD})
        snp_fwd_seen = cycle;
      else if (tx_snp_flitv) begin
        snp_multi_count++;
        if (snp_multi_first < 0) snp_multi_first = cycle;
        snp_multi_last = cycle;
        if (is_cluster(s.tgt_id)) snp_multi_targets[s.tgt_id] = 1'b1;
      end
    end
  end

  // Port trace for debugging, on with +TRACE
  bit trace_on;
  initial trace_on = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (rst_n && trace_on) begin
      req_flit_t rq;
      req_flit_t tq;
      snp_flit_t sn;
      rsp_flit_t rr;
      rsp_flit_t tr;
      dat_flit_t rd;
      dat_flit_t td;
      rq = req_flit_t'(rx_req_flit);
      tq = req_flit_t'(tx_req_flit);
      sn = snp_flit_t'(tx_snp_flit);
      rr = rsp_flit_t'(rx_rsp_flit);
      tr = rsp_flit_t'(tx_rsp_flit);
      rd = dat_flit_t'(rx_dat_flit);
      td = dat_flit_t'(tx_dat_flit);
      if (rx_req_flitv)
        $display(
            "trace %0d rx_req src %0d txn %0h op %0h line %h retry %0b",
            cycle,
            rq.src_id,
            rq.txn_id,
            rq.opcode,
            rq.addr[PA_W-1:LINE_OFFSET_W],
            rq.allow_retry
        );
      if (tx_req_flitv)
        $display(
            "trace %0d tx_req tgt %0d txn %0h op %0h line %h ret %0d/%0h dwt %0b",
            cycle,
            tq.tgt_id,
            tq.txn_id,
            tq.opcode,
            tq.addr[PA_W-1:LINE_OFFSET_W],
            tq.return_nid,
            tq.return_txn_id,
            tq.do_dwt
        );
      if (tx_snp_flitv)
        $display(
            "trace %0d tx_snp tgt %0d txn %0h op %0h line %h fwd %0d/%0h",
            cycle,
            sn.tgt_id,
            sn.txn_id,
            sn.opcode,
            sn.addr,
            sn.fwd_nid,
            sn.fwd_txn_id
        );
      if (rx_rsp_flitv)
        $display(
            "trace %0d rx_rsp src %0d txn %0h op %0h resp %0d",
            cycle,
            rr.src_id,
            rr.txn_id,
            rr.opcode,
            rr.resp
        );
      if (tx_rsp_flitv)
        $display(
            "trace %0d tx_rsp tgt %0d txn %0h op %0h dbid %0h err %0d",
            cycle,
            tr.tgt_id,
            tr.txn_id,
            tr.opcode,
            tr.dbid,
            tr.resp_err
        );
      if (rx_dat_flitv)
        $display(
            "trace %0d rx_dat src %0d txn %0h op %0h resp %0d",
            cycle,
            rd.src_id,
            rd.txn_id,
            rd.opcode,
            rd.resp
        );
      if (tx_dat_flitv)
        $display(
            "trace %0d tx_dat tgt %0d txn %0h op %0h resp %0d dbid %0h",
            cycle,
            td.tgt_id,
            td.txn_id,
            td.opcode,
            td.resp,
            td.dbid
        );
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------

  function automatic line_addr_t sf_line(int set, int tag);
    return line_addr_t'((longint'(tag) << SF_SET_W) | longint'(set));
  endfunction

  function automatic line_addr_t slc_line(int set, int tag);
    return line_addr_t'((longint'(tag) << SLC_SET_W) | longint'(set));
  endfunction

  function automatic cmd_t cmd(cmd_kind_e kind, line_addr_t addr, qos_t qos = 4'h0);
    /*verilator no_inline_task*/
    cmd_t value;
    value      = '0;
    value.kind = kind;
    value.addr = addr;
    value.qos  = qos;
    return value;
  endfunction

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_first_credit();
    longint start;
    start = cycle;
    while (u_mesh_req.first_rx_credit < 0) begin
      @(posedge clk);
      if (cycle - start > longint'(SWEEP_CYCLES) + 64)
        $fatal(1, "%s: no rx_req credit within %0d cycles of reset", test_name, cycle - start);
    end
  endtask

  function automatic logic quiet();
    return u_cluster.all_idle() && u_sub.busy_ops() == 0 && u_mesh_req.queued() == 0 &&
        u_mesh_rsp.queued() == 0 && u_mesh_snp.queued() == 0 && u_mesh_dat.queued() == 0 &&
        dev_req_q.size() == 0 && dev_dat_q.size() == 0;
  endfunction

  // Every wait is bounded. The bound is a test failure, not a time-out. The
  // waits run in one service process, so the many call sites stay small.
  event   quiet_start;
  event   quiet_done;
  longint quiet_bound;

  initial begin
    forever begin
      longint start;
      int     calm;
      @(quiet_start);
      start = cycle;
      calm  = 0;
      while (calm < 8) begin
        @(posedge clk);
        calm = quiet() ? calm + 1 : 0;
        if (cycle - start > quiet_bound)
          $fatal(
              1,
              "%s: traffic not finished within %0d cycles (%0d requests open)",
              test_name,
              quiet_bound,
              u_cluster.open_requests()
          );
      end
      ->quiet_done;
    end
  end

  task automatic wait_quiet(longint bound);
    quiet_bound = bound;
    ->quiet_start;
    @(quiet_done);
  endtask

  task automatic run(int c, cmd_kind_e kind, line_addr_t addr, qos_t qos = 4'h0);
    u_cluster.push_cmd(c, cmd(kind, addr, qos));
  endtask

  task automatic run_wait(int c, cmd_kind_e kind, line_addr_t addr);
    run(c, kind, addr);
    wait_quiet(5000);
  endtask

  task automatic expect_state(int c, line_addr_t addr, cstate_e expected);
    if (u_cluster.peek_state(c, addr) != expected)
      $fatal(
          1,
          "%s: cluster %0d holds %h in %s, expected %s",
          test_name,
          c,
          addr,
          cs_name(
              u_cluster.peek_state(c, addr)
          ),
          cs_name(
              expected
          )
      );
  endtask

  task automatic expect_source(int c, node_id_t expected, string what);
    if (u_cluster.last_data_src[c] != expected)
      $fatal(
          1,
          "%s: %s: cluster %0d got CompData from node %0d, expected %0d",
          test_name,
          what,
          c,
          u_cluster.last_data_src[c],
          expected
      );
  endtask

  task automatic expect_subordinate_source(int c, string what);
    if (!is_subordinate(u_cluster.last_data_src[c]))
      $fatal(
          1,
          "%s: %s: cluster %0d got CompData from node %0d, expected a subordinate (DMT)",
          test_name,
          what,
          c,
          u_cluster.last_data_src[c]
      );
  endtask

  // Make line dirty in the SLC and cached nowhere: read, store, write back.
  task automatic make_slc_dirty(int c, line_addr_t addr);
    run(c, CMD_READ_SHARED, addr);
    run(c, CMD_STORE, addr);
    run(c, CMD_WRITE_BACK_FULL, addr);
    wait_quiet(5000);
    expect_state(c, addr, CS_I);
  endtask

  // Make line clean in the SLC and cached nowhere: read, WriteEvictFull.
  task automatic make_slc_clean(int c, line_addr_t addr);
    run(c, CMD_READ_SHARED, addr);
    run(c, CMD_WRITE_EVICT_FULL, addr);
    wait_quiet(5000);
    expect_state(c, addr, CS_I);
  endtask

  // A read from a cluster that does not hold the line checks it against the
  // model, so every line touched can be read back through the slice.
  event read_back_start;
  event read_back_done;

  initial begin
    forever begin
      line_addr_t lines  [$];
      int         reader;
      @(read_back_start);
      lines.delete();
      foreach (line_order[addr]) lines.push_back(addr);
      foreach (lines[i]) begin
        reader = -1;
        for (int c = 0; c < num_clusters; c++)
        if (u_cluster.peek_state(c, lines[i]) == CS_I) begin
          reader = c;
          break;
        end
        if (reader >= 0) run(reader, CMD_READ_SHARED, lines[i]);
        if (i % 64 == 63) wait_quiet(20000);
      end
      wait_quiet(20000);
      ->read_back_done;
    end
  end

  task automatic read_back_all();
    ->read_back_start;
    @(read_back_done);
  endtask

  function automatic void report_stats();
    $display("%s: cycles %0d requests %0d done %0d reads checked %0d writes ordered %0d stores %0d",
             test_name, cycle, u_cluster.requests_sent, u_cluster.requests_done, reads_checked,
             writes_ordered, stores_applied);
    $display("%s: retries %0d grants %0d snoops %0d forwards %0d local hits %0d", test_name,
             u_cluster.retries_seen, u_cluster.grants_seen, u_cluster.snoops_seen,
             u_cluster.forwards_sent, u_cluster.local_hits);
    $display("%s: subordinate reads %0d (DMT %0d, Sep %0d) writes %0d (DWT %0d)", test_name,
             u_sub.reads_done, u_sub.dmt_reads, u_sub.sep_reads, u_sub.writes_done,
             u_sub.dwt_writes);
    $display("%s: worst request latency %0d cycles (opcode %0h)", test_name,
             u_cluster.worst_latency, u_cluster.worst_latency_op);
  endfunction

  // End-of-test checks common to every test. A test that missed only its
  // listed shortfall ends on a SHORTFALL line instead of PASS, after the same
  // checks, so that run_tests.sh can tell it from any other failure.
  event  finish_start;
  string shortfall = "";

  initial begin
    int lines;
    @(finish_start);
    wait_quiet(50000);
    if (model_errors != 0) $fatal(1, "%s: model errors: %s", test_name, last_error);
    if (swmr_errors != 0) $fatal(1, "%s: %s", test_name, swmr_message);
    if (u_cluster.unused_grants() != 0)
      $fatal(1, "%s: %0d PCrdGrants never used", test_name, u_cluster.unused_grants());
    if (u_cluster.retries_seen != u_cluster.grants_seen + u_cluster.retries_dropped)
      $fatal(
          1,
          "%s: %0d RetryAcks but %0d PCrdGrants (%0d dropped by reset)",
          test_name,
          u_cluster.retries_seen,
          u_cluster.grants_seen,
          u_cluster.retries_dropped
      );
    if (u_cluster.requests_sent != u_cluster.requests_done + u_cluster.requests_dropped)
      $fatal(
          1,
          "%s: %0d requests sent, %0d completed, %0d dropped by reset",
          test_name,
          u_cluster.requests_sent,
          u_cluster.requests_done,
          u_cluster.requests_dropped
      );
    lines = u_check.check_cluster_copies();
    report_stats();
    if (u_seq.final_check(test_name) != 0)
      $fatal(1, "%s: %0d sequence errors", test_name, u_seq.error_count());
    $display("%s: %0d lines checked at the end", test_name, lines);
    if (shortfall != "") $display("SHORTFALL %s", shortfall);
    else $display("PASS %s", test_name);
    $finish;
  end

  task automatic finish();
    ->finish_start;
    forever @(posedge clk);
  endtask

  task automatic finish_short(string tag, string figure);
    shortfall = {tag, ": ", figure};
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  localparam line_addr_t BASE = 42'h0040_0000;


  task automatic test_smoke();
    logic [31:0] id;
    line_addr_t x;
    x = BASE + 1;
    wait_first_credit();
    run_wait(0, CMD_READ_SHARED, x);
    if (reads_checked != 1) $fatal(1, "smoke: %0d reads checked, expected 1", reads_checked);
    expect_state(0, x, CS_UC);
    u_apb.read_check(ID_REG_ADDR, ID_VALUE);
    finish();
  endtask

  // ReadShared, SF miss and SLC miss: DMT with grant UC
  task automatic test_rs_dmt();
    line_addr_t x;
    longint     dmt_before;
    x = BASE + 2;
    wait_first_credit();
    dmt_before = u_sub.dmt_reads;
    run_wait(3, CMD_READ_SHARED, x);
    expect_state(3, x, CS_UC);
    expect_subordinate_source(3, "SF miss");
    if (u_sub.dmt_reads != dmt_before + 1) $fatal(1, "rs_dmt: no DMT read seen");
    finish();
  endtask

  // ReadShared with an owner and DCT on: forwarded from the dirty owner
  task automatic test_rs_owner_dct();
    line_addr_t x;
    x = BASE + 3;
    wait_first_credit();
    run(1, CMD_READ_SHARED, x);
    run(1, CMD_STORE, x);
    wait_quiet(5000);
    expect_state(1, x, CS_UD);
    run_wait(2, CMD_READ_SHARED, x);
    expect_source(2, node_id_t'(1), "owner present with DCT");
    expect_state(2, x, CS_SC);
    expect_state(1, x, CS_SD);
    run_wait(4, CMD_READ_SHARED, x);
    expect_source(4, node_id_t'(1), "owner kept after forwarding");
    finish();
  endtask

  // Owner that dropped its clean copy silently: the fallback reads memory
  task automatic test_rs_owner_evicted();
    line_addr_t x;
    x = BASE + 4;
    wait_first_credit();
    run_wait(5, CMD_READ_SHARED, x);
    run_wait(5, CMD_EVICT, x);
    expect_state(5, x, CS_I);
    run_wait(6, CMD_READ_SHARED, x);
    if (u_cluster.last_data_src[6] == node_id_t'(5))
      $fatal(1, "rs_owner_evicted: data from the evicted owner");
    finish();
  endtask

  // Sharers without an owner, and an SLC hit on dirty data
  task automatic test_rs_sharers_slc_dirty();
    line_addr_t x;
    x = BASE + 5;
    wait_first_credit();
    run(7, CMD_READ_SHARED, x);
    run(7, CMD_STORE, x);
    wait_quiet(5000);
    run_wait(8, CMD_READ_SHARED, x);
    expect_state(7, x, CS_SD);
    run_wait(7, CMD_WRITE_BACK_FULL, x);
    expect_state(7, x, CS_I);
    run_wait(9, CMD_READ_SHARED, x);
    expect_source(9, HOME, "sharers, no owner, SLC dirty hit");
    expect_state(9, x, CS_SC);
    finish();
  endtask

  // SLC hit on clean and on dirty data with no other copy: grant UC
  task automatic test_rs_slc_hit();
    line_addr_t x;
    line_addr_t y;
    x = BASE + 6;
    y = BASE + 7;
    wait_first_credit();
    make_slc_clean(10, x);
    run_wait(11, CMD_READ_SHARED, x);
    expect_source(11, HOME, "SLC clean hit");
    expect_state(11, x, CS_UC);
    make_slc_dirty(12, y);
    run_wait(13, CMD_READ_SHARED, y);
    expect_source(13, HOME, "SLC dirty hit");
    expect_state(13, y, CS_UC);
    finish();
  endtask

  // WriteUniqueFull to an untouched line: DWT, then the line is read back
  task automatic test_wu_dwt();
    line_addr_t x;
    longint     dwt_before;
    x = BASE + 8;
    wait_first_credit();
    dwt_before = u_sub.dwt_writes;
    run_wait(14, CMD_WRITE_UNIQUE_FULL, x);
    if (u_sub.dwt_writes != dwt_before + 1) $fatal(1, "wu_dwt: write did not use DWT");
    run_wait(15, CMD_READ_SHARED, x);
    finish();
  endtask

  // WriteUniqueFull with sharers and a dirty owner: snoops, no DWT
  task automatic test_wu_snoop();
    line_addr_t x;
    line_addr_t y;
    longint     dwt_before;
    x = BASE + 9;
    y = BASE + 10;
    wait_first_credit();
    run_wait(16, CMD_READ_SHARED, x);
    run_wait(17, CMD_READ_SHARED, x);
    dwt_before = u_sub.dwt_writes;
    run_wait(18, CMD_WRITE_UNIQUE_FULL, x);
    if (u_sub.dwt_writes != dwt_before) $fatal(1, "wu_snoop: DWT used with an owner recorded");
    expect_state(16, x, CS_I);
    expect_state(17, x, CS_I);
    run_wait(19, CMD_READ_SHARED, x);
    run(20, CMD_READ_SHARED, y);
    run(20, CMD_STORE, y);
    wait_quiet(5000);
    run_wait(21, CMD_WRITE_UNIQUE_FULL, y);
    expect_state(20, y, CS_I);
    run_wait(22, CMD_READ_SHARED, y);
    finish();
  endtask

  // Immediate writes over clean and dirty SLC copies, then reads and eviction
  task automatic test_wu_slc_clean_dirty();
    line_addr_t x;
    line_addr_t y;
    longint     dwt_before;
    x = slc_line(17, 40);
    y = slc_line(18, 40);
    wait_first_credit();

    // clean copy is dropped, the write may use DWT, a read sees the new data
    make_slc_clean(23, x);
    run_wait(24, CMD_WRITE_UNIQUE_FULL, x);
    run_wait(25, CMD_READ_SHARED, x);

    // dirty copy is written in place, never by DWT
    make_slc_dirty(26, y);
    dwt_before = u_sub.dwt_writes;
    run_wait(27, CMD_WRITE_UNIQUE_FULL, y);
    if (u_sub.dwt_writes != dwt_before) $fatal(1, "wu_slc: DWT used over a dirty SLC copy");
    run_wait(28, CMD_READ_SHARED, y);
    expect_source(28, HOME, "dirty SLC copy updated in place");
    run_wait(28, CMD_EVICT, y);

    // evict both lines from the SLC with copy-backs to the same sets, then
    // read them again from memory
    for (int t = 0; t < conflicts; t++) begin
      make_slc_dirty(29 + (t % 3), slc_line(17, 100 + t));
      make_slc_dirty(29 + (t % 3), slc_line(18, 100 + t));
    end
    run_wait(25, CMD_EVICT, x);
    run_wait(0, CMD_READ_SHARED, x);
    run_wait(1, CMD_READ_SHARED, y);
    finish();
  endtask

  // WriteBackFull alone, then racing a WriteUniqueFull and a ReadShared
  task automatic test_wb_race();
    line_addr_t x;
    line_addr_t y;
    x = BASE + 11;
    y = BASE + 12;
    wait_first_credit();
    make_slc_dirty(2, x);
    run_wait(3, CMD_READ_SHARED, x);
    for (int round = 0; round < rounds; round++) begin
      run(4, CMD_READ_SHARED, y);
      run(4, CMD_STORE, y);
      wait_quiet(5000);
      run(4, CMD_WRITE_BACK_FULL, y);
      if (round % 2 == 0) run(5, CMD_WRITE_UNIQUE_FULL, y);
      else run(5, CMD_READ_SHARED, y);
      wait_quiet(5000);
      run_wait(5, CMD_EVICT, y);
      run_wait(6, CMD_READ_SHARED, y);
      run_wait(6, CMD_EVICT, y);
    end
    finish();
  endtask

  // Back-invalidation under SF set conflicts with a chain on a line of the set
  task automatic test_bi_conflict();
    int         set;
    line_addr_t chain_line;
    set        = 5;
    chain_line = sf_line(set, 1);
    wait_first_credit();

    // fill the set from different clusters
    for (int t = 0; t < sf_ways; t++) run((t % 16), CMD_READ_SHARED, sf_line(set, 1 + t));
    wait_quiet(10000);
    run(0, CMD_STORE, chain_line);
    wait_quiet(1000);

    // a chain of readers and a writer on one line while new lines push out others
    for (int c = 16; c < num_clusters - 4; c++) run(c, CMD_READ_SHARED, chain_line);
    run(28, CMD_WRITE_UNIQUE_FULL, chain_line);
    for (int c = num_clusters - 3; c < num_clusters; c++) run(c, CMD_READ_SHARED, chain_line);
    for (int t = 0; t < newcomers; t++) run(16 + (t % 16), CMD_READ_SHARED, sf_line(set, 100 + t));
    wait_quiet(40000);

    for (int t = 0; t < newcomers; t++) run((t % 16), CMD_READ_SHARED, sf_line(set, 1 + (t % 16)));
    wait_quiet(40000);
    if (sf_check_enabled) u_check.check_sf_superset();
    finish();
  endtask

  // Saturation: every cluster keeps many reads open, so requests are retried
  // and every RetryAck must be matched by exactly one PCrdGrant.
  task automatic saturate(int per_cluster, int tag_base);
    for (int c = 0; c < num_clusters; c++)
      for (int i = 0; i < per_cluster; i++)
        run(c, CMD_READ_SHARED, BASE + 42'h10000 + line_addr_t'(tag_base + c * 64 + i),
            qos_t'((i % 4) << 2));
  endtask

  task automatic test_retry();
    wait_first_credit();
    saturate(8, 0);
    wait_quiet(60000);
    if (u_cluster.retries_seen == 0) $fatal(1, "retry: no RetryAck under %0d open reads", 256);
    finish();
  endtask

  // A non-cluster request while the trackers are full gets NDERR, never a retry
  task automatic test_nonclust();
    req_flit_t r;
    longint    start;
    wait_first_credit();
    saturate(8, 4096);
    repeat (40) @(posedge clk);
    r              = '0;
    r.tgt_id       = HOME;
    r.src_id       = node_id_t'(DEVICE_NODE);
    r.txn_id       = 8'h11;
    r.opcode       = REQ_READ_SHARED;
    r.size         = SIZE_64;
    r.addr         = {BASE + 42'h99, 6'b0};
    r.allow_retry  = 1'b1;
    r.exp_comp_ack = 1'b1;
    dev_req_q.push_back(r);
    r.txn_id       = 8'h12;
    r.opcode       = REQ_WRITE_UNIQUE_FULL;
    r.exp_comp_ack = 1'b0;
    dev_req_q.push_back(r);
    start = cycle;
    while (dev_rsp_seen.size() < 2) begin
      @(posedge clk);
      if (cycle - start > 20000)
        $fatal(1, "nonclust: %0d of 2 answers to node %0d", dev_rsp_seen.size(), DEVICE_NODE);
    end
    foreach (dev_rsp_seen[i]) begin
      rsp_flit_t a;
      a = dev_rsp_seen[i];
      if (a.opcode == RSP_RETRY_ACK || a.opcode == RSP_PCRD_GRANT)
        $fatal(1, "nonclust: node %0d got opcode %0h", DEVICE_NODE, a.opcode);
      if (a.resp_err != RESP_ERR_NDERR) $fatal(1, "nonclust: answer without NDERR");
      if (a.txn_id == 8'h11 && !(a.opcode == RSP_COMP && a.resp == RESP_I))
        $fatal(1, "nonclust: read answered with opcode %0h", a.opcode);
      if (a.txn_id == 8'h12) begin
        dat_flit_t d;
        if (!(a.opcode == RSP_COMP_DBID_RESP && a.dbid == ERR_DBID))
          $fatal(1, "nonclust: write answered with opcode %0h DBID %h", a.opcode, a.dbid);
        d        = '0;
        d.tgt_id = HOME;
        d.src_id = node_id_t'(DEVICE_NODE);
        d.txn_id = ERR_DBID;
        d.opcode = DAT_NON_COPY_BACK_WR_DATA;
        d.be     = '1;
        d.data   = '1;
        dev_dat_q.push_back(d);
      end
    end
    wait_quiet(60000);
    if (dev_rsp_seen.size() != 2 || dev_dat_seen != 0)
      $fatal(
          1,
          "nonclust: node %0d got %0d responses and %0d data flits",
          DEVICE_NODE,
          dev_rsp_seen.size(),
          dev_dat_seen
      );
    finish();
  endtask

  // Reset in mid-traffic, then a request at the first credit and an APB
  // access in the first cycle after reset
  task automatic test_reset_mid();
    logic [31:0] id;
    line_addr_t pool[$];
    for (int i = 0; i < pool_size; i++) pool.push_back(BASE + 42'h2000 + line_addr_t'(i));
    wait_first_credit();
    u_cluster.set_pool(pool);
    u_cluster.start_random(2000, 20, 0, 40, 20, 10);
    repeat (600 + $urandom_range(400, 0)) @(posedge clk);

    rst_n <= 1'b0;
    repeat (4) @(posedge clk);
    foreach (line_order[addr]) rebase(addr, u_sub.peek(addr), cycle);
    reset_states();
    rst_n <= 1'b1;
    fork
      begin
        @(posedge clk);
        u_apb.read_check(ID_REG_ADDR, ID_VALUE);
      end
      begin
        @(posedge clk);
        run(0, CMD_READ_SHARED, BASE + 42'h2000);
        wait_first_credit();
      end
    join
    wait_quiet(20000);
    read_back_all();
    finish();
  endtask

  // Reset in mid-traffic with a set/way clean-and-invalidate written in the
  // first cycle after reset. The command must wait behind BUSY for the tag
  // sweep, run exactly once, and leave traffic working.
  task automatic test_reset_maint();
    line_addr_t        pool  [$];
    logic       [31:0] maint;
    longint            start;
    for (int i = 0; i < pool_size; i++) pool.push_back(BASE + 42'h3000 + line_addr_t'(i));
    wait_first_credit();
    u_cluster.set_pool(pool);
    u_cluster.start_random(2000, 20, 0, 40, 20, 10);
    repeat (500 + $urandom_range(400, 0)) @(posedge clk);

    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    foreach (line_order[addr]) rebase(addr, u_sub.peek(addr), cycle);
    reset_states();
    rst_n <= 1'b1;
    @(posedge clk);
    u_apb.write(MAINT_REG_ADDR, MAINT_GO | 32'h2 | (32'd5 << 8) | (32'd3 << 20));
    u_apb.read(MAINT_REG_ADDR, maint);
    if ((maint & MAINT_BUSY) == 0) $fatal(1, "reset_maint: BUSY clear during the tag sweep");
    if ((maint & MAINT_ERROR) != 0) $fatal(1, "reset_maint: command refused");
    run(0, CMD_READ_SHARED, BASE + 42'h3000);
    wait_first_credit();
    start = cycle;
    do begin
      u_apb.read(MAINT_REG_ADDR, maint);
      if (cycle - start > 5000)
        $fatal(1, "reset_maint: BUSY still set after %0d cycles", cycle - start);
    end while ((maint & MAINT_BUSY) != 0);
    if ((maint & 32'h00F3_FF03) != (32'h2 | (32'd5 << 8) | (32'd3 << 20)))
      $fatal(1, "reset_maint: MAINT reads %h after the command", maint);
    wait_quiet(20000);
    read_back_all();
    finish();
  endtask

  // Reset pulses of four cycles and of one cycle in mid-traffic, with an APB
  // read of ID pending across each. Every credit and flit valid and PREADY
  // must be low while i_rst_n is low and in cycles 0 and 1. The read must
  // complete in cycle 2, and no receive credit may come before the sweep ends
  // (cycle SWEEP_CYCLES + 1) or after cycle SWEEP_CYCLES + 10.
  localparam longint RELEASE_QUIET_CYCLES = 2;
  localparam longint RELEASE_SWEEP_END = longint'(SWEEP_CYCLES) + 1;
  localparam longint RELEASE_CREDIT_BY = longint'(SWEEP_CYCLES) + 10;

  bit     release_watch = 1'b0;
  bit     release_low = 1'b0;
  longint release_at = -1;
  longint release_apb_at = -1;

  always @(posedge clk) begin
    if (release_watch) begin
      logic high;
      high = rx_req_lcrdv || rx_rsp_lcrdv || rx_dat_lcrdv || tx_req_flitv || tx_snp_flitv ||
          tx_rsp_flitv || tx_dat_flitv || pready;
      if (!rst_n) begin
        release_low = 1'b1;
        release_at = -1;
        release_apb_at = -1;
        if (high) $fatal(1, "reset_release: handshake output high at cycle %0d in reset", cycle);
      end else if (release_low) begin
        if (release_at < 0) release_at = cycle;
        if (cycle - release_at < RELEASE_QUIET_CYCLES && high)
          $fatal(1, "reset_release: handshake output high in cycle %0d after reset",
                 cycle - release_at);
        if (psel && penable && pready && release_apb_at < 0) release_apb_at = cycle - release_at;
      end
    end
  end

  function automatic void release_credit_check(string channel, longint first_credit);
    longint at;
    at = first_credit - release_at;
    if (first_credit < 0 || at <= RELEASE_SWEEP_END || at > RELEASE_CREDIT_BY)
      $fatal(1, "reset_release: first %s credit in cycle %0d, expected %0d to %0d", channel, at,
             RELEASE_SWEEP_END + 1, RELEASE_CREDIT_BY);
  endfunction

  task automatic test_reset_release();
    line_addr_t pool   [$];
    int         pulses [2] = '{4, 1};
    for (int i = 0; i < pool_size; i++) pool.push_back(BASE + 42'h4000 + line_addr_t'(i));
    wait_first_credit();
    release_watch = 1'b1;
    foreach (pulses[p]) begin
      u_cluster.set_pool(pool);
      u_cluster.start_random(2000, 20, 0, 40, 20, 10);
      repeat (600 + $urandom_range(400, 0)) @(posedge clk);

      rst_n <= 1'b0;
      fork
        u_apb.read_check(ID_REG_ADDR, ID_VALUE);
        begin
          repeat (pulses[p]) @(posedge clk);
          foreach (line_order[addr]) rebase(addr, u_sub.peek(addr), cycle);
          reset_states();
          rst_n <= 1'b1;
        end
      join
      if (release_apb_at != 2)
        $fatal(1, "reset_release: APB read pending across reset completed in cycle %0d",
               release_apb_at);

      run(0, CMD_READ_SHARED, BASE + 42'h4000);
      while ((u_mesh_req.first_rx_credit < 0 || u_mesh_rsp.first_rx_credit < 0 ||
              u_mesh_dat.first_rx_credit < 0) && cycle - release_at <= RELEASE_CREDIT_BY)
        @(posedge clk);
      release_credit_check("rx_req", u_mesh_req.first_rx_credit);
      release_credit_check("rx_rsp", u_mesh_rsp.first_rx_credit);
      release_credit_check("rx_dat", u_mesh_dat.first_rx_credit);
      $display("reset_release: %0d-cycle pulse, APB read in cycle %0d, first rx_req credit in cycle %0d",
               pulses[p], release_apb_at, u_mesh_req.first_rx_credit - release_at);
      wait_quiet(20000);
    end
    release_watch = 1'b0;
    read_back_all();
    finish();
  endtask

  // DCT disabled: the owner is snooped with SnpShared and data goes through
  // the slice
  task automatic test_rs_owner_no_dct();
    line_addr_t x;
    x = BASE + 14;
    wait_first_credit();
    u_apb.write(CTRL_REG_ADDR, 32'h6);
    u_apb.read_check(CTRL_REG_ADDR, 32'h6);
    run(1, CMD_READ_SHARED, x);
    run(1, CMD_STORE, x);
    wait_quiet(5000);
    run_wait(2, CMD_READ_SHARED, x);
    expect_source(2, HOME, "owner present with DCT off");
    expect_state(2, x, CS_SC);
    expect_state(1, x, CS_SC);
    if (u_cluster.forwards_sent != 0) $fatal(1, "rs_owner_no_dct: a forwarding snoop was sent");
    run_wait(3, CMD_READ_SHARED, x);
    expect_source(3, HOME, "sharers with no owner");
    finish();
  endtask

  // Random traffic over a hot or a wide address set
  task automatic test_random(logic wide);
    line_addr_t pool     [$];
    longint     requests;
    if (!$value$plusargs("REQUESTS=%d", requests)) requests = 2000;
    if (wide) begin
      for (int i = 0; i < pool_size * 8; i++) pool.push_back(BASE + 42'h4000 + line_addr_t'(i * 7));
      for (int t = 0; t < newcomers + 16; t++) pool.push_back(sf_line(9, 300 + t));
    end else begin
      for (int i = 0; i < pool_size / 16; i++) pool.push_back(BASE + 42'h8000 + line_addr_t'(i));
    end
    wait_first_credit();
    u_cluster.set_pool(pool);
    u_cluster.start_random(requests, 15, 0, 40, 20, 10);
    while (u_cluster.random_left > 0) begin
      repeat (2000) @(posedge clk);
      if (sf_check_enabled) u_check.check_sf_superset(1'b0);
    end
    wait_quiet(100000);
    // The ports fall quiet before the slice's own last steps, such as the SLC
    // write of an atomic's result after its CompData, so the array checks wait.
    repeat (1000) @(posedge clk);
    if ($test$plusargs("CORRUPT_SF")) u_check.corrupt_sf();
    if (sf_check_enabled) u_check.check_sf_superset();
    if ($test$plusargs("CORRUPT_IMAGE")) u_check.corrupt_image();
    if (image_check_enabled) u_check.check_memory_image();
    read_back_all();
    if (sf_check_enabled || image_check_enabled)
      $display("checks: %0d SF checks over %0d lines, image over %0d lines (%0d in the SLC)",
               u_check.sf_checks, u_check.sf_lines_checked, u_check.image_lines,
               u_check.image_slc_lines);
    finish();
  endtask

  // Uncontended SLC read hit latency at the slice ports
  task automatic test_slc_hit_latency();
    line_addr_t x;
    longint     latency;
    int         txn;
    x = BASE + 13;
    wait_first_credit();
    make_slc_clean(1, x);
    repeat (50) @(posedge clk);
    run_wait(2, CMD_READ_SHARED, x);
    expect_source(2, HOME, "SLC hit");
    txn = -1;
    for (int i = 0; i < txn_ids; i++)
      if (req_seen_at[2][i] >= 0 && data_seen_at[2][i] >= 0) txn = i;
    if (txn < 0) $fatal(1, "slc_hit_latency: request or CompData not seen at the ports");
    latency = data_seen_at[2][txn] - req_seen_at[2][txn];
    $display("slc_hit_latency: SLC read hit latency %0d cycles (target %0d)", latency,
             SLC_HIT_TARGET);
    if (latency > SLC_HIT_TARGET)
      $fatal(1, "slc_hit_latency: %0d cycles, target %0d", latency, SLC_HIT_TARGET);
    finish();
  endtask


  // ---------------------------------------------------------------------------
  // Error injection and measurements
  // ---------------------------------------------------------------------------

  localparam logic [11:0] ERR_STATUS_ADDR = 12'h080;
  localparam logic [11:0] ERR_ADDR_LO_ADDR = 12'h084;
  localparam logic [11:0] CE_COUNT_ADDR = 12'h090;
  localparam int unsigned DCT_TARGET = 8;

  // The log must hold exactly this first error, which is then cleared. A
  // mismatch is counted so that every injection of a test is reported.
  int log_mismatches = 0;

  task automatic expect_logged(logic [3:0] code, logic [2:0] source, line_addr_t addr, string what);
    logic [31:0] status;
    logic [31:0] logged_addr;
    u_apb.read(ERR_STATUS_ADDR, status);
    u_apb.read(ERR_ADDR_LO_ADDR, logged_addr);
    $display("%s: %s logged status %h address %h", test_name, what, status, logged_addr);
    if (!status[0] || status[7:4] != code || status[10:8] != source || logged_addr != addr[31:0])
    begin
      $display("%s: %s: expected code %h source %0d address %h", test_name, what, code, source,
               addr[31:0]);
      log_mismatches++;
    end
    u_apb.write(ERR_STATUS_ADDR, 32'h1);
  endtask

  task automatic inject_ok(logic done, string what);
    if (!done) $fatal(1, "%s: %s: line not found in the array", test_name, what);
    repeat (2) @(posedge clk);
  endtask

  // Single-bit flips in an SLC data word, its poison bit, an SLC tag entry
  // and an SF tag entry are corrected, the read returns the model's data and
  // the log names the line.
  task automatic test_err_single();
    line_addr_t  x;
    line_addr_t  y;
    line_addr_t  z;
    line_addr_t  w;
    logic [31:0] count;
    x = BASE + 42'h5000;
    y = BASE + 42'h5001;
    z = BASE + 42'h5002;
    w = BASE + 42'h5003;
    wait_first_credit();
    make_slc_clean(1, x);
    make_slc_clean(1, y);
    make_slc_clean(1, z);
    run_wait(5, CMD_READ_SHARED, w);
    repeat (50) @(posedge clk);

    inject_ok(u_check.flip_data_bit(x, 2, 17), "data bit");
    run_wait(2, CMD_READ_SHARED, x);
    expect_source(2, HOME, "SLC hit after a data flip");
    expect_logged(4'h6, 3'd2, x, "SLC data single bit");

    inject_ok(u_check.flip_data_bit(y, 5, WORD_BITS), "poison bit");
    run_wait(3, CMD_READ_SHARED, y);
    expect_source(3, HOME, "SLC hit after a poison flip");
    expect_logged(4'h6, 3'd2, y, "SLC poison bit");

    inject_ok(u_check.flip_slc_tag_bit(z, u_check.SLC_TAG_LSB + 3), "SLC tag bit");
    run_wait(4, CMD_READ_SHARED, z);
    expect_source(4, HOME, "SLC hit after a tag flip");
    expect_logged(4'h3, 3'd2, z, "SLC tag single bit");

    inject_ok(u_check.flip_sf_bit(w, u_check.SF_TAG_LSB + 1), "SF tag bit");
    run_wait(6, CMD_READ_SHARED, w);
    expect_logged(4'h1, 3'd1, w, "SF tag single bit");

    u_apb.read(CE_COUNT_ADDR, count);
    $display("%s: CE_COUNT %0d", test_name, count);
    if (count[15:0] != 16'd4) $fatal(1, "%s: CE_COUNT %0d, expected 4", test_name, count[15:0]);
    if (log_mismatches != 0) $fatal(1, "%s: %0d error log mismatches", test_name, log_mismatches);
    finish();
  endtask

  // Request flit valid to forwarding snoop valid for a ReadShared from c
  task automatic measure_dct(int c, line_addr_t addr, output longint latency,
                             output longint multicast);
    longint first_multi;
    longint request_at;
    snp_fwd_seen = -1;
    first_multi  = snp_multi_count;
    run(c, CMD_READ_SHARED, addr);
    wait_quiet(20000);
    request_at = -1;
    for (int i = 0; i < txn_ids; i++)
    if (req_seen_at[c][i] > request_at) request_at = req_seen_at[c][i];
    if (snp_fwd_seen < 0 || request_at < 0)
      $fatal(1, "%s: no forwarding snoop seen for cluster %0d", test_name, c);
    latency   = snp_fwd_seen - request_at;
    multicast = snp_multi_count - first_multi;
  endtask

  // ReadUnique from a sharer of a line that all 32 clusters share
  task automatic test_ru_sharers();
    line_addr_t y;
    y = BASE + 42'h5300;
    wait_first_credit();
    for (int c = 0; c < num_clusters; c++) run(c, CMD_READ_SHARED, y);
    wait_quiet(20000);
    run_wait(0, CMD_READ_UNIQUE, y);
    expect_state(0, y, CS_UC);
    expect_state(1, y, CS_I);
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // DCT snoop latency during a back-invalidation
  // ---------------------------------------------------------------------------

  localparam int DCT_SET = 37;
  localparam int DCT_OWN_SET = 64;
  localparam int DCT_OWNER = 1;
  localparam int DCT_READER = 2;
  localparam int DCT_TRIGGER = 0;
  localparam int DCT_MAX_TRIALS = 96;

  function automatic longint latest_request(int c);
    longint latest = -1;
    for (int i = 0; i < txn_ids; i++) if (req_seen_at[c][i] > latest) latest = req_seen_at[c][i];
    return latest;
  endfunction

  // Line held UD by the owner, in an SF and SLC set of its own
  task automatic dct_owned_line(line_addr_t addr);
    run(DCT_OWNER, CMD_READ_UNIQUE, addr);
    run(DCT_OWNER, CMD_STORE, addr);
  endtask

  // Every cluster reads the line, so the SF lists all of them for it.
  // Clean lines leave the cluster caches silently and stay listed.
  task automatic dct_share_all(line_addr_t addr);
    for (int c = 0; c < num_clusters; c++)
    if (u_cluster.peek_state(c, addr) == CS_I) run(c, CMD_READ_SHARED, addr);
  endtask

  // The DCT set line is the SF set of the back-invalidation, with tags from
  // 1 up. Each trial sends a new tag into the full set, so one of the lines
  // that all clusters hold is evicted, and the DCT read follows the trigger
  // by one more cycle than in the trial before. The sweep ends once the DCT
  // request reaches rx_req after the last snoop of the broadcast.
  task automatic test_dct_latency();
    line_addr_t alone_line;
    line_addr_t owned;
    longint     alone;
    longint     multicast;
    longint     trigger_at;
    longint     request_at;
    longint     latency;
    longint     offset;
    longint     worst;
    longint     worst_offset;
    longint     worst_first;
    longint     worst_last;
    int         trials;
    int         next_tag;
    bit         swept;

    wait_first_credit();

    // alone
    alone_line = sf_line(DCT_OWN_SET - 1, 5);
    dct_owned_line(alone_line);
    wait_quiet(20000);
    measure_dct(DCT_READER, alone_line, alone, multicast);
    $display("dct_latency: alone %0d cycles (target %0d)", alone, DCT_TARGET);
    if (multicast != 0) $fatal(1, "dct_latency: %0d other snoops beside the lone DCT", multicast);

    // full SF set shared by every cluster
    for (int t = 1; t <= sf_ways; t++) dct_share_all(sf_line(DCT_SET, t));
    wait_quiet(200000);
    next_tag = sf_ways + 1;

    worst  = -1;
    trials = 0;
    swept  = 1'b0;
    while (!swept) begin
      if (trials == DCT_MAX_TRIALS)
        $fatal(1, "dct_latency: broadcast not covered within %0d offsets", DCT_MAX_TRIALS);
      owned = sf_line(DCT_OWN_SET + trials, 5);
      dct_owned_line(owned);
      wait_quiet(20000);

      snp_fwd_seen      = -1;
      snp_multi_first   = -1;
      snp_multi_last    = -1;
      snp_multi_targets = '0;
      run(DCT_TRIGGER, CMD_READ_SHARED, sf_line(DCT_SET, next_tag));
      repeat (trials) @(posedge clk);
      run(DCT_READER, CMD_READ_SHARED, owned);
      wait_quiet(20000);

      trigger_at = latest_request(DCT_TRIGGER);
      request_at = latest_request(DCT_READER);
      if ($countones(snp_multi_targets) != num_clusters)
        $fatal(1, "dct_latency: offset %0d: back-invalidation snooped %0d clusters, expected %0d",
               trials, $countones(snp_multi_targets), num_clusters);
      if (snp_fwd_seen < request_at || request_at < 0)
        $fatal(1, "dct_latency: offset %0d: no forwarding snoop after the request", trials);
      latency = snp_fwd_seen - request_at;
      offset  = request_at - trigger_at;
      if (latency > worst) begin
        worst        = latency;
        worst_offset = offset;
        worst_first  = snp_multi_first - trigger_at;
        worst_last   = snp_multi_last - trigger_at;
      end
      swept = request_at > snp_multi_last;

      // the new line joins the set held by every cluster
      dct_share_all(sf_line(DCT_SET, next_tag));
      wait_quiet(50000);
      next_tag++;
      trials++;
    end

    $display("dct_latency: during a %0d-target back-invalidation, worst %0d cycles (target %0d) at offset %0d, broadcast %0d to %0d cycles after the trigger, %0d offsets",
             num_clusters, worst, DCT_TARGET, worst_offset, worst_first, worst_last, trials);
    if (alone > DCT_TARGET || worst > DCT_TARGET)
      finish_short("dct_target", $sformatf(
                   "alone %0d cycles, worst %0d cycles at offset %0d during the broadcast, target %0d",
                   alone, worst, worst_offset, DCT_TARGET));
    finish();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  bit   sf_check_enabled;
  bit   image_check_enabled;
  bit   test_started;
  int   tests_selected;
  event never_triggered;

  // Every test starts from an initial block of its own, and the blocks of the
  // tests not named by +TEST wait forever. Verilator inlines a test into the
  // process that calls it, and one process calling every test became a C++
  // function too large to optimize or to compile in a few gigabytes.
  task automatic select_test(string name);
    wait (test_started);
    if (name != test_name) @(never_triggered);
    tests_selected++;
  endtask

  initial begin
    sf_check_enabled    = $test$plusargs("SF_CHECK");
    image_check_enabled = $test$plusargs("IMAGE_CHECK");
    for (int c = 0; c < num_clusters; c++)
    for (int t = 0; t < txn_ids; t++) begin
      req_seen_at[c][t]  = -1;
      data_seen_at[c][t] = -1;
    end
    snp_fwd_seen = -1;
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    test_started = 1'b1;
    @(posedge clk);
    if (tests_selected == 0) $fatal(1, "unknown test %s", test_name);
    if (tests_selected > 1) $fatal(1, "%0d tests are named %s", tests_selected, test_name);
  end

  initial begin select_test("smoke");                test_smoke();                end
  initial begin select_test("rs_dmt");               test_rs_dmt();               end
  initial begin select_test("rs_owner_dct");         test_rs_owner_dct();         end
  initial begin select_test("rs_owner_evicted");     test_rs_owner_evicted();     end
  initial begin select_test("rs_sharers_slc_dirty"); test_rs_sharers_slc_dirty(); end
  initial begin select_test("rs_slc_hit");           test_rs_slc_hit();           end
  initial begin select_test("wu_dwt");               test_wu_dwt();               end
  initial begin select_test("wu_snoop");             test_wu_snoop();             end
  initial begin select_test("wu_slc");               test_wu_slc_clean_dirty();   end
  initial begin select_test("wb_race");              test_wb_race();              end
  initial begin select_test("bi_conflict");          test_bi_conflict();          end
  initial begin select_test("retry");                test_retry();                end
  initial begin select_test("nonclust");             test_nonclust();             end
  initial begin select_test("reset_mid");            test_reset_mid();            end
  initial begin select_test("reset_maint");          test_reset_maint();          end
  initial begin select_test("reset_release");        test_reset_release();        end
  initial begin select_test("rs_owner_no_dct");      test_rs_owner_no_dct();      end
  initial begin select_test("random_hot");           test_random(1'b0);           end
  initial begin select_test("random_wide");          test_random(1'b1);           end
  initial begin select_test("slc_hit_latency");      test_slc_hit_latency();      end
  initial begin select_test("err_single");           test_err_single();           end
  initial begin select_test("dct_latency");          test_dct_latency();          end
  initial begin select_test("ru_sharers");           test_ru_sharers();           end

  // ---------------------------------------------------------------------------
  // Test groups in their own files
  // ---------------------------------------------------------------------------

`include "th_tests_flow.svh"
`include "th_tests_model.svh"
`include "th_tests_feature.svh"
`include "th_tests_err.svh"
`include "th_tests_ingress.svh"
`include "th_tests_maint.svh"
`include "th_tests_mutant.svh"
`include "th_tests_regs.svh"
`include "th_tests_memmap.svh"
`include "th_tests_excl.svh"
`include "th_tests_selftest.svh"
`include "th_tests_route.svh"
`include "th_tests_c3.svh"
`include "th_tests_pipeline.svh"

endmodule
