// =============================================================================
// th_regs.sv : APB4 register block, error log and interrupt
// =============================================================================

module th_regs
  import th_pkg::*;
#(
    parameter int unsigned SLICE_ID     = 0,
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS,
    parameter int unsigned SLC_SETS     = FULL_SLC_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are accepted but every register is open to every access.
    input  logic [ 2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,

    output cfg_t o_cfg,
    input  logic i_init_done,

    // set/way maintenance, one command at a time behind the busy bit
    output logic             o_maint_valid,
    output maint_op_e        o_maint_op,
    output logic      [10:0] o_maint_set,
    output way_t             o_maint_way,
    input  logic             i_maint_ready,  // taken by P0
    input  logic             i_maint_done,   // flow finished, busy clears

    // error events and counted events
    input err_evt_t [NUM_ERR_LANES-1:0] i_err,
    input logic     [      NUM_CNT-1:0] i_cnt,

    output logic o_irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h010;
  localparam logic [11:0] ADDR_ALLOC = 12'h014;
  localparam logic [11:0] ADDR_PART_MASK0 = 12'h020;
  localparam logic [11:0] ADDR_PART_MASK1 = 12'h024;
  localparam logic [11:0] ADDR_PART_MASK2 = 12'h028;
  localparam logic [11:0] ADDR_PART_MASK3 = 12'h02C;
  localparam logic [11:0] ADDR_QOS_RESERVE = 12'h030;
  localparam logic [11:0] ADDR_RETRY_AGE = 12'h034;
  localparam logic [11:0] ADDR_DDR_INTERLEAVE = 12'h038;
  localparam logic [11:0] ADDR_PMEM0_BASE_LO = 12'h040;
  localparam logic [11:0] ADDR_PMEM0_BASE_HI = 12'h044;
  localparam logic [11:0] ADDR_PMEM0_LIMIT_LO = 12'h048;
  localparam logic [11:0] ADDR_PMEM0_LIMIT_HI = 12'h04C;
  localparam logic [11:0] ADDR_PMEM1_BASE_LO = 12'h050;
  localparam logic [11:0] ADDR_PMEM1_BASE_HI = 12'h054;
  localparam logic [11:0] ADDR_PMEM1_LIMIT_LO = 12'h058;
  localparam logic [11:0] ADDR_PMEM1_LIMIT_HI = 12'h05C;
  localparam logic [11:0] ADDR_MAINT = 12'h060;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h080;
  localparam logic [11:0] ADDR_ERR_ADDR_LO = 12'h084;
  localparam logic [11:0] ADDR_ERR_ADDR_HI = 12'h088;
  localparam logic [11:0] ADDR_ERR_SRC_NODE = 12'h08C;
  localparam logic [11:0] ADDR_CE_COUNT = 12'h090;
  localparam logic [11:0] ADDR_UE_COUNT = 12'h094;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h0A0;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h0A4;
  localparam logic [11:0] ADDR_PERF0 = 12'h100;

  localparam logic [15:0] DEVICE_ID = 16'h5448;
  localparam int unsigned ADDR_HI_W = LINE_ADDR_W - 32;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned SET_W = 11;
  localparam int unsigned SRC_IDX_W = $clog2(NUM_ERR_SRC);
  localparam int unsigned LANE_IDX_W = $clog2(NUM_ERR_LANES);
  localparam int unsigned EVT_COUNT_W = $clog2(NUM_ERR_LANES + 1);

  // Reset values
  localparam logic [7:0] ALLOC_RESET = 8'h38;
  localparam logic [31:0] QOS_RESERVE_RESET = 32'h0402_0202;
  localparam logic [11:0] RETRY_AGE_RESET = 12'd400;
  localparam line_addr_t PMEM0_BASE_RESET = 42'h003_C000_0000;
  localparam line_addr_t PMEM0_LIMIT_RESET = 42'h003_DFFF_FFFF;
  localparam line_addr_t PMEM1_BASE_RESET = 42'h003_E000_0000;
  localparam line_addr_t PMEM1_LIMIT_RESET = 42'h3FF_FFFF_FFFF;

  // MAINT fields
  localparam int unsigned MAINT_OP_LSB = 0;
  localparam int unsigned MAINT_GO_BIT = 4;
  localparam int unsigned MAINT_BUSY_BIT = 5;
  localparam int unsigned MAINT_ERR_BIT = 6;
  localparam int unsigned MAINT_SET_LSB = 8;
  localparam int unsigned MAINT_WAY_LSB = 20;

  // ERR_STATUS fields
  localparam int unsigned ERR_VALID_BIT = 0;
  localparam int unsigned ERR_OVERFLOW_BIT = 1;
  localparam int unsigned ERR_CODE_LSB = 4;
  localparam int unsigned ERR_SOURCE_LSB = 8;

  // IRQ bits
  localparam int unsigned IRQ_CE = 0;
  localparam int unsigned IRQ_UE = 1;
  localparam int unsigned IRQ_OTHER = 2;
  localparam int unsigned IRQ_MAINT = 3;
  localparam int unsigned IRQ_W = 4;

  if (NUM_TRACKERS > 255 || SLC_SETS > 4095) begin : g_bad_build
    $error("th_regs BUILD fields are too narrow for this build");
  end

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [31:0] mask);
    return (old_value & ~mask) | (data & mask);
  endfunction

  function automatic logic is_ce(err_code_e code);
    return code inside {ERR_SF_TAG_CE, ERR_SLC_TAG_CE, ERR_SLC_DATA_CE};
  endfunction

  function automatic logic is_ue(err_code_e code);
    return code inside {ERR_SF_TAG_UE, ERR_SLC_TAG_UE, ERR_TAG_HARD, ERR_SLC_DATA_UE,
                        ERR_WB_DATA_UE};
  endfunction

  // ---------------------------------------------------------------------------
  // Inputs from the core
  // ---------------------------------------------------------------------------

  // Every input from the core is registered here, so no path from another
  // unit goes on into the log, counter or maintenance logic in its own cycle.
  err_evt_t [NUM_ERR_LANES-1:0] err_r;
  logic     [      NUM_CNT-1:0] cnt_r;
  logic                         init_done_r;
  logic                         maint_taken_r;
  logic                         maint_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r         <= '0;
      cnt_r         <= '0;
      init_done_r   <= 1'b0;
      maint_taken_r <= 1'b0;
      maint_done_r  <= 1'b0;
    end else begin
      err_r         <= i_err;
      cnt_r         <= i_cnt;
      init_done_r   <= i_init_done;
      maint_taken_r <= i_maint_ready;
      maint_done_r  <= i_maint_done;
    end
  end

  // ---------------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------------

  logic        access;
  logic        mapped;
  logic        read_only;
  logic        write_en;
  logic [31:0] wmask;
  logic [31:0] rdata;
  logic [31:0] merged;

  assign access = i_psel && i_penable;

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    case (i_paddr)
      ADDR_ID, ADDR_BUILD, ADDR_ERR_ADDR_LO, ADDR_ERR_ADDR_HI, ADDR_ERR_SRC_NODE: read_only = 1'b1;
      ADDR_CTRL, ADDR_ALLOC, ADDR_PART_MASK0, ADDR_PART_MASK1, ADDR_PART_MASK2, ADDR_PART_MASK3,
      ADDR_QOS_RESERVE, ADDR_RETRY_AGE, ADDR_DDR_INTERLEAVE, ADDR_PMEM0_BASE_LO,
      ADDR_PMEM0_BASE_HI, ADDR_PMEM0_LIMIT_LO, ADDR_PMEM0_LIMIT_HI, ADDR_PMEM1_BASE_LO,
      ADDR_PMEM1_BASE_HI, ADDR_PMEM1_LIMIT_LO, ADDR_PMEM1_LIMIT_HI, ADDR_MAINT, ADDR_ERR_STATUS,
      ADDR_CE_COUNT, ADDR_UE_COUNT, ADDR_IRQ_ENABLE, ADDR_IRQ_STATUS:
      ;
      default: mapped = (i_paddr[11:5] == ADDR_PERF0[11:5]) && (i_paddr[1:0] == 2'b00);
    endcase
  end

  // Zero wait states once out of reset. The address is stable from the setup
  // phase, so it is taken into flops there and the read mux and the error
  // run from them, which keeps the APB port free of paths through the mux.
  // The capture is not reset, because an access in the first cycle after
  // reset has its setup phase inside reset.
  logic        setup;
  logic        slverr_r;
  logic [11:0] paddr_r;

  assign setup = i_psel && !i_penable;

  always_ff @(posedge i_clk) begin
    if (setup) begin
      paddr_r  <= i_paddr;
      slverr_r <= !mapped || (i_pwrite && read_only);
    end
  end

  assign o_pready = i_rst_n;
  assign o_pslverr = access && slverr_r;
  assign write_en = access && i_pwrite && !slverr_r;

  // Written value with unstrobed bytes kept
  assign merged = merge(rdata, i_pwdata, wmask);

  for (genvar b = 0; b < 4; b++) begin : g_wmask
    assign wmask[8*b+:8] = {8{i_pstrb[b]}};
  end

  function automatic logic write_to(logic [11:0] addr);
    return write_en && (i_paddr == addr);
  endfunction

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------

  logic       [            2:0]               ctrl_r;
  logic       [            7:0]               alloc_r;
  logic       [NUM_PGROUPS-1:0][SLC_WAYS-1:0] part_mask_r;
  logic       [           31:0]               qos_reserve_r;
  logic       [           11:0]               retry_age_r;
  logic       [            1:0]               ddr_interleave_r;
  line_addr_t [   NUM_PMEM-1:0]               pmem_base_r;
  line_addr_t [   NUM_PMEM-1:0]               pmem_limit_r;

  logic       [            2:0]               ctrl_nxt;
  logic       [            7:0]               alloc_nxt;
  logic       [NUM_PGROUPS-1:0][SLC_WAYS-1:0] part_mask_nxt;
  logic       [           31:0]               qos_reserve_nxt;
  logic       [           11:0]               retry_age_nxt;
  logic       [            1:0]               ddr_interleave_nxt;
  line_addr_t [   NUM_PMEM-1:0]               pmem_base_nxt;
  line_addr_t [   NUM_PMEM-1:0]               pmem_limit_nxt;

  always_comb begin
    ctrl_nxt           = ctrl_r;
    alloc_nxt          = alloc_r;
    part_mask_nxt      = part_mask_r;
    qos_reserve_nxt    = qos_reserve_r;
    retry_age_nxt      = retry_age_r;
    ddr_interleave_nxt = ddr_interleave_r;
    pmem_base_nxt      = pmem_base_r;
    pmem_limit_nxt     = pmem_limit_r;

    if (write_to(ADDR_CTRL)) ctrl_nxt = merged[2:0];
    if (write_to(ADDR_ALLOC)) alloc_nxt = merged[7:0];
    if (write_to(ADDR_PART_MASK0)) part_mask_nxt[0] = merged[15:0];
    if (write_to(ADDR_PART_MASK1)) part_mask_nxt[1] = merged[15:0];
    if (write_to(ADDR_PART_MASK2)) part_mask_nxt[2] = merged[15:0];
    if (write_to(ADDR_PART_MASK3)) part_mask_nxt[3] = merged[15:0];
    if (write_to(ADDR_QOS_RESERVE)) qos_reserve_nxt = merged;
    if (write_to(ADDR_RETRY_AGE)) retry_age_nxt = merged[11:0];
    if (write_to(ADDR_DDR_INTERLEAVE)) ddr_interleave_nxt = merged[1:0];
    if (write_to(ADDR_PMEM0_BASE_LO)) pmem_base_nxt[0][31:0] = merged;
    if (write_to(ADDR_PMEM0_BASE_HI)) pmem_base_nxt[0][LINE_ADDR_W-1:32] = merged[ADDR_HI_W-1:0];
    if (write_to(ADDR_PMEM0_LIMIT_LO)) pmem_limit_nxt[0][31:0] = merged;
    if (write_to(ADDR_PMEM0_LIMIT_HI)) pmem_limit_nxt[0][LINE_ADDR_W-1:32] = merged[ADDR_HI_W-1:0];
    if (write_to(ADDR_PMEM1_BASE_LO)) pmem_base_nxt[1][31:0] = merged;
    if (write_to(ADDR_PMEM1_BASE_HI)) pmem_base_nxt[1][LINE_ADDR_W-1:32] = merged[ADDR_HI_W-1:0];
    if (write_to(ADDR_PMEM1_LIMIT_LO)) pmem_limit_nxt[1][31:0] = merged;
    if (write_to(ADDR_PMEM1_LIMIT_HI)) pmem_limit_nxt[1][LINE_ADDR_W-1:32] = merged[ADDR_HI_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r           <= 3'b111;
      alloc_r          <= ALLOC_RESET;
      part_mask_r      <= '1;
      qos_reserve_r    <= QOS_RESERVE_RESET;
      retry_age_r      <= RETRY_AGE_RESET;
      ddr_interleave_r <= 2'd0;
      pmem_base_r[0]   <= PMEM0_BASE_RESET;
      pmem_limit_r[0]  <= PMEM0_LIMIT_RESET;
      pmem_base_r[1]   <= PMEM1_BASE_RESET;
      pmem_limit_r[1]  <= PMEM1_LIMIT_RESET;
    end else begin
      ctrl_r           <= ctrl_nxt;
      alloc_r          <= alloc_nxt;
      part_mask_r      <= part_mask_nxt;
      qos_reserve_r    <= qos_reserve_nxt;
      retry_age_r      <= retry_age_nxt;
      ddr_interleave_r <= ddr_interleave_nxt;
      pmem_base_r      <= pmem_base_nxt;
      pmem_limit_r     <= pmem_limit_nxt;
    end
  end

  always_comb begin
    o_cfg                 = '0;
    o_cfg.part_mask       = part_mask_r;
    o_cfg.alloc_en        = alloc_r;
    o_cfg.dct_en          = ctrl_r[0];
    o_cfg.dmt_en          = ctrl_r[1];
    o_cfg.dwt_en          = ctrl_r[2];
    o_cfg.retry_age_limit = retry_age_r;
    o_cfg.pmem_base       = pmem_base_r;
    o_cfg.pmem_limit      = pmem_limit_r;
    o_cfg.ddr_interleave  = ddr_interleave_r;
    for (int c = 0; c < NUM_QOS_CLASSES; c++) begin
      o_cfg.qos_reserve[c] = qos_reserve_r[8*c+:8];
    end
  end

  // ---------------------------------------------------------------------------
  // Set/way maintenance
  // ---------------------------------------------------------------------------

  maint_op_e             maint_op_r;
  logic      [SET_W-1:0] maint_set_r;
  way_t                  maint_way_r;
  logic                  maint_busy_r;
  logic                  maint_pending_r;
  logic                  maint_err_r;

  maint_op_e             maint_op_nxt;
  logic      [SET_W-1:0] maint_set_nxt;
  way_t                  maint_way_nxt;
  logic                  maint_busy_nxt;
  logic                  maint_pending_nxt;
  logic                  maint_err_nxt;

  always_comb begin
    logic go;
    logic bad_command;

    maint_op_nxt = maint_op_r;
    maint_set_nxt = maint_set_r;
    maint_way_nxt = maint_way_r;
    maint_busy_nxt = maint_busy_r;
    maint_pending_nxt = maint_pending_r;
    maint_err_nxt = maint_err_r;
    go = i_pstrb[0] && i_pwdata[MAINT_GO_BIT];
    bad_command       = (merged[MAINT_OP_LSB+:2] == 2'd3) ||
        (32'(merged[MAINT_SET_LSB+:SET_W]) >= SLC_SETS);

    if (maint_taken_r) maint_pending_nxt = 1'b0;
    if (maint_done_r) maint_busy_nxt = 1'b0;

    if (write_to(ADDR_MAINT)) begin
      if (i_pstrb[0] && i_pwdata[MAINT_ERR_BIT]) maint_err_nxt = 1'b0;

      // Fields hold the command being run, so they stay put while busy.
      if (maint_busy_r) begin
        if (go) maint_err_nxt = 1'b1;
      end else begin
        maint_op_nxt  = maint_op_e'(merged[MAINT_OP_LSB+:2]);
        maint_set_nxt = merged[MAINT_SET_LSB+:SET_W];
        maint_way_nxt = merged[MAINT_WAY_LSB+:WAY_W];
        if (go && bad_command) begin
          maint_err_nxt = 1'b1;
        end else if (go) begin
          maint_busy_nxt    = 1'b1;
          maint_pending_nxt = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_op_r      <= MAINT_CLEAN;
      maint_set_r     <= '0;
      maint_way_r     <= '0;
      maint_busy_r    <= 1'b0;
      maint_pending_r <= 1'b0;
      maint_err_r     <= 1'b0;
    end else begin
      maint_op_r      <= maint_op_nxt;
      maint_set_r     <= maint_set_nxt;
      maint_way_r     <= maint_way_nxt;
      maint_busy_r    <= maint_busy_nxt;
      maint_pending_r <= maint_pending_nxt;
      maint_err_r     <= maint_err_nxt;
    end
  end

  // A command written during the tag sweep is held until the sweep ends. The
  // command drops in the cycle after P0 takes it, while pending clears.
  assign o_maint_valid = maint_pending_r && init_done_r && !maint_taken_r;
  assign o_maint_op    = maint_op_r;
  assign o_maint_set   = maint_set_r;
  assign o_maint_way   = maint_way_r;

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  logic       [NUM_ERR_LANES-1:0] err_event;
  logic       [NUM_ERR_LANES-1:0] ce_event;
  logic       [NUM_ERR_LANES-1:0] ue_event;
  logic       [NUM_ERR_LANES-1:0] other_event;
  logic       [  EVT_COUNT_W-1:0] ce_events;
  logic       [  EVT_COUNT_W-1:0] ue_events;
  logic       [  EVT_COUNT_W-1:0] err_events;
  logic       [   LANE_IDX_W-1:0] first_lane;

  logic                           err_valid_r;
  logic                           err_overflow_r;
  err_code_e                      err_code_r;
  logic       [    SRC_IDX_W-1:0] err_source_r;
  line_addr_t                     err_addr_r;
  node_id_t                       err_node_r;
  logic       [      COUNT_W-1:0] ce_count_r;
  logic       [      COUNT_W-1:0] ue_count_r;

  logic                           err_valid_nxt;
  logic                           err_overflow_nxt;
  logic                           err_capture;
  logic       [      COUNT_W-1:0] ce_count_nxt;
  logic       [      COUNT_W-1:0] ue_count_nxt;

  always_comb begin
    ce_events  = '0;
    ue_events  = '0;
    err_events = '0;
    for (int lane = 0; lane < NUM_ERR_LANES; lane++) begin
      err_event[lane]   = err_r[lane].valid;
      ce_event[lane]    = err_r[lane].valid && is_ce(err_r[lane].code);
      ue_event[lane]    = err_r[lane].valid && is_ue(err_r[lane].code);
      other_event[lane] = err_r[lane].valid && !ce_event[lane] && !ue_event[lane];
      ce_events         = ce_events + EVT_COUNT_W'(ce_event[lane]);
      ue_events         = ue_events + EVT_COUNT_W'(ue_event[lane]);
      err_events        = err_events + EVT_COUNT_W'(err_event[lane]);
    end
  end

  // Lowest SOURCE first, then lowest lane
  always_comb begin
    first_lane = '0;
    for (int source = NUM_ERR_SRC - 1; source >= 0; source--) begin
      for (int lane = NUM_ERR_LANES - 1; lane >= 0; lane--) begin
        if (err_event[lane] && (err_lane_source(lane) == source)) first_lane = LANE_IDX_W'(lane);
      end
    end
  end

  function automatic logic [COUNT_W-1:0] saturating_add(logic [COUNT_W-1:0] count,
                                                        logic [EVT_COUNT_W-1:0] events);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(events);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // A clear and a new error in one cycle leave the new error held.
  always_comb begin
    logic err_clear;
    logic still_held;

    err_clear        = write_to(ADDR_ERR_STATUS) && i_pstrb[0] && i_pwdata[ERR_VALID_BIT];
    still_held       = err_valid_r && !err_clear;
    err_capture      = (err_events != '0) && !still_held;
    err_valid_nxt    = still_held || err_capture;
    err_overflow_nxt = still_held ? (err_overflow_r || (err_events != '0)) : (err_events > 1);

    ce_count_nxt     = saturating_add(ce_count_r, ce_events);
    ue_count_nxt     = saturating_add(ue_count_r, ue_events);
    if (write_to(ADDR_CE_COUNT)) ce_count_nxt = merged[COUNT_W-1:0];
    if (write_to(ADDR_UE_COUNT)) ue_count_nxt = merged[COUNT_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r    <= 1'b0;
      err_overflow_r <= 1'b0;
      err_code_r     <= ERR_NONE;
      err_source_r   <= '0;
      err_addr_r     <= '0;
      err_node_r     <= '0;
      ce_count_r     <= '0;
      ue_count_r     <= '0;
    end else begin
      err_valid_r    <= err_valid_nxt;
      err_overflow_r <= err_overflow_nxt;
      ce_count_r     <= ce_count_nxt;
      ue_count_r     <= ue_count_nxt;
      if (err_capture) begin
        err_code_r   <= err_r[first_lane].code;
        err_source_r <= SRC_IDX_W'(err_lane_source(32'(first_lane)));
        err_addr_r   <= err_r[first_lane].addr;
        err_node_r   <= err_r[first_lane].src_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------

  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic             irq_r;
  logic [IRQ_W-1:0] irq_enable_nxt;
  logic [IRQ_W-1:0] irq_status_nxt;
  logic [IRQ_W-1:0] irq_set;

  always_comb begin
    irq_set            = '0;
    irq_set[IRQ_CE]    = |ce_event;
    irq_set[IRQ_UE]    = |ue_event;
    irq_set[IRQ_OTHER] = |other_event;
    irq_set[IRQ_MAINT] = maint_done_r;

    irq_enable_nxt     = irq_enable_r;
    irq_status_nxt     = irq_status_r;
    if (write_to(ADDR_IRQ_ENABLE)) irq_enable_nxt = merged[IRQ_W-1:0];
    if (write_to(ADDR_IRQ_STATUS))
      irq_status_nxt = irq_status_r & ~(i_pwdata[IRQ_W-1:0] & wmask[IRQ_W-1:0]);
    irq_status_nxt = irq_status_nxt | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r <= '0;
      irq_status_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_enable_r <= irq_enable_nxt;
      irq_status_r <= irq_status_nxt;
      irq_r        <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------

  logic [NUM_CNT-1:0][31:0] perf_r;
  logic [NUM_CNT-1:0][31:0] perf_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CNT; c++) begin
      perf_nxt[c] = perf_r[c] + 32'(cnt_r[c]);
      if (write_to(ADDR_PERF0 + 12'(4 * c))) perf_nxt[c] = merged;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) perf_r <= '0;
    else perf_r <= perf_nxt;
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  always_comb begin
    rdata = '0;
    case (paddr_r)
      ADDR_ID:             rdata = {DEVICE_ID, 12'd0, 4'(SLICE_ID)};
      ADDR_BUILD:          rdata = {12'd0, 12'(SLC_SETS), 8'(NUM_TRACKERS)};
      ADDR_CTRL:           rdata[2:0] = ctrl_r;
      ADDR_ALLOC:          rdata[7:0] = alloc_r;
      ADDR_PART_MASK0:     rdata[15:0] = part_mask_r[0];
      ADDR_PART_MASK1:     rdata[15:0] = part_mask_r[1];
      ADDR_PART_MASK2:     rdata[15:0] = part_mask_r[2];
      ADDR_PART_MASK3:     rdata[15:0] = part_mask_r[3];
      ADDR_QOS_RESERVE:    rdata = qos_reserve_r;
      ADDR_RETRY_AGE:      rdata[11:0] = retry_age_r;
      ADDR_DDR_INTERLEAVE: rdata[1:0] = ddr_interleave_r;
      ADDR_PMEM0_BASE_LO:  rdata = pmem_base_r[0][31:0];
      ADDR_PMEM0_BASE_HI:  rdata[ADDR_HI_W-1:0] = pmem_base_r[0][LINE_ADDR_W-1:32];
      ADDR_PMEM0_LIMIT_LO: rdata = pmem_limit_r[0][31:0];
      ADDR_PMEM0_LIMIT_HI: rdata[ADDR_HI_W-1:0] = pmem_limit_r[0][LINE_ADDR_W-1:32];
      ADDR_PMEM1_BASE_LO:  rdata = pmem_base_r[1][31:0];
      ADDR_PMEM1_BASE_HI:  rdata[ADDR_HI_W-1:0] = pmem_base_r[1][LINE_ADDR_W-1:32];
      ADDR_PMEM1_LIMIT_LO: rdata = pmem_limit_r[1][31:0];
      ADDR_PMEM1_LIMIT_HI: rdata[ADDR_HI_W-1:0] = pmem_limit_r[1][LINE_ADDR_W-1:32];
      ADDR_MAINT: begin
        rdata[MAINT_OP_LSB+:2]      = maint_op_r;
        rdata[MAINT_BUSY_BIT]       = maint_busy_r;
        rdata[MAINT_ERR_BIT]        = maint_err_r;
        rdata[MAINT_SET_LSB+:SET_W] = maint_set_r;
        rdata[MAINT_WAY_LSB+:WAY_W] = maint_way_r;
      end
      ADDR_ERR_STATUS: begin
        rdata[ERR_VALID_BIT]             = err_valid_r;
        rdata[ERR_OVERFLOW_BIT]          = err_overflow_r;
        rdata[ERR_CODE_LSB+:4]           = err_code_r;
        rdata[ERR_SOURCE_LSB+:SRC_IDX_W] = err_source_r;
      end
      ADDR_ERR_ADDR_LO:    rdata = err_addr_r[31:0];
      ADDR_ERR_ADDR_HI:    rdata[ADDR_HI_W-1:0] = err_addr_r[LINE_ADDR_W-1:32];
      ADDR_ERR_SRC_NODE:   rdata[NODE_W-1:0] = err_node_r;
      ADDR_CE_COUNT:       rdata[COUNT_W-1:0] = ce_count_r;
      ADDR_UE_COUNT:       rdata[COUNT_W-1:0] = ue_count_r;
      ADDR_IRQ_ENABLE:     rdata[IRQ_W-1:0] = irq_enable_r;
      ADDR_IRQ_STATUS:     rdata[IRQ_W-1:0] = irq_status_r;
      default: begin
        if (paddr_r[11:5] == ADDR_PERF0[11:5]) rdata = perf_r[paddr_r[4:2]];
      end
    endcase
  end

  assign o_prdata = (access && !i_pwrite && !slverr_r) ? rdata : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_apb_setup_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_psel && !i_penable) |=> (i_psel && i_penable))
  else $error("th_regs: APB setup phase not followed by an access phase");

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_psel && !i_penable) |=> ($stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && (!i_pwrite || ($stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  )))))
  else $error("th_regs: APB request changed between setup and access");

  a_maint_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_maint_valid && !i_maint_ready) |=> o_maint_valid && $stable(
      o_maint_op
  ) && $stable(
      o_maint_set
  ) && $stable(
      o_maint_way
  ))
  else $error("th_regs: maintenance command dropped before it was taken");

  a_maint_pending_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_pending_r |-> maint_busy_r)
  else $error("th_regs: maintenance pending without busy");

  a_maint_ready_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_ready |-> o_maint_valid)
  else $error("th_regs: maintenance taken while not presented");

  a_maint_done_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      maint_done_r |-> (maint_busy_r && !maint_pending_r))
  else $error("th_regs: maintenance done without a command taken");

  a_maint_waits_for_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_valid |-> init_done_r)
  else $error("th_regs: maintenance presented during initialization");

  a_err_code_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_valid_r |-> (err_code_r != ERR_NONE))
  else $error("th_regs: error logged with no code");

  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == $past(
      |(irq_status_r & irq_enable_r)
  ))
  else $error("th_regs: interrupt disagrees with status and enable");
`endif

endmodule
