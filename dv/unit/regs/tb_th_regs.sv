// =============================================================================
// tb_th_regs.sv : th_regs against a register map model
// =============================================================================

module tb_th_regs #(
    parameter int unsigned SLICE_ID     = 5,
    parameter int unsigned NUM_TRACKERS = 32,
    parameter int unsigned SLC_SETS     = 256
);

  import th_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n = 1'b0;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_regs: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                        psel = 1'b0;
  logic                        penable = 1'b0;
  logic                        pwrite = 1'b0;
  logic      [           11:0] paddr = '0;
  logic      [           31:0] pwdata = '0;
  logic      [            3:0] pstrb = '0;
  logic      [            2:0] pprot = '0;
  logic      [           31:0] prdata;
  logic                        pready;
  logic                        pslverr;
  cfg_t                        cfg;
  logic                        init_done = 1'b0;
  logic                        maint_valid;
  maint_op_e                   maint_op;
  logic      [           10:0] maint_set;
  way_t                        maint_way;
  logic                        maint_ready = 1'b0;
  logic                        maint_done = 1'b0;
  err_evt_t  [NUM_ERR_LANES-1:0] err = '0;
  logic      [    NUM_CNT-1:0] cnt = '0;
  logic                        irq;

  th_regs #(
      .SLICE_ID    (SLICE_ID),
      .NUM_TRACKERS(NUM_TRACKERS),
      .SLC_SETS    (SLC_SETS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_cfg        (cfg),
      .i_init_done  (init_done),
      .o_maint_valid(maint_valid),
      .o_maint_op   (maint_op),
      .o_maint_set  (maint_set),
      .o_maint_way  (maint_way),
      .i_maint_ready(maint_ready),
      .i_maint_done (maint_done),
      .i_err        (err),
      .i_cnt        (cnt),
      .o_irq        (irq)
  );

  // ---------------------------------------------------------------------------
  // Register map model
  // ---------------------------------------------------------------------------

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_SPECIAL
  } access_e;

  typedef struct {
    string           name;
    logic [11:0]     offset;
    logic [31:0]     reset;
    logic [31:0]     writable;
    access_e access;
  } reg_info_t;

  reg_info_t regmap[$];
  logic [31:0] model[logic [11:0]];

  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] BUILD = 12'h004;
  localparam logic [11:0] CTRL = 12'h010;
  localparam logic [11:0] ALLOC = 12'h014;
  localparam logic [11:0] PART_MASK0 = 12'h020;
  localparam logic [11:0] QOS_RESERVE = 12'h030;
  localparam logic [11:0] RETRY_AGE = 12'h034;
  localparam logic [11:0] DDR_INTERLEAVE = 12'h038;
  localparam logic [11:0] PMEM0_BASE_LO = 12'h040;
  localparam logic [11:0] MAINT = 12'h060;
  localparam logic [11:0] ERR_STATUS = 12'h080;
  localparam logic [11:0] ERR_ADDR_LO = 12'h084;
  localparam logic [11:0] ERR_ADDR_HI = 12'h088;
  localparam logic [11:0] ERR_SRC_NODE = 12'h08C;
  localparam logic [11:0] CE_COUNT = 12'h090;
  localparam logic [11:0] UE_COUNT = 12'h094;
  localparam logic [11:0] IRQ_ENABLE = 12'h0A0;
  localparam logic [11:0] IRQ_STATUS = 12'h0A4;
  localparam logic [11:0] PERF0 = 12'h100;

  function automatic void add(string name, logic [11:0] offset, logic [31:0] reset,
                              logic [31:0] writable, access_e access);
    regmap.push_back('{name, offset, reset, writable, access});
  endfunction

  function automatic void build_map();
    add("ID", ID, {16'h5448, 12'h000, 4'(SLICE_ID)}, '0, ACC_RO);
    add("BUILD", BUILD, 32'(SLC_SETS) << 8 | 32'(NUM_TRACKERS), '0, ACC_RO);
    add("CTRL", CTRL, 32'h7, 32'h7, ACC_RW);
    add("ALLOC", ALLOC, 32'h38, 32'hFF, ACC_RW);
    for (int g = 0; g < 4; g++)
    add($sformatf("PART_MASK%0d", g), PART_MASK0 + 12'(4 * g), 32'hFFFF, 32'hFFFF, ACC_RW);
    add("QOS_RESERVE", QOS_RESERVE, 32'h0402_0202, 32'hFFFF_FFFF, ACC_RW);
    add("RETRY_AGE", RETRY_AGE, 32'd400, 32'hFFF, ACC_RW);
    add("DDR_INTERLEAVE", DDR_INTERLEAVE, 32'h0, 32'h3, ACC_RW);
    // Region 0 from PA 0xF0_0000_0000 to the line below PA 0xF8_0000_0000,
    // region 1 from there to the last line
    add("PMEM0_BASE_LO", 12'h040, 32'hC000_0000, 32'hFFFF_FFFF, ACC_RW);
    add("PMEM0_BASE_HI", 12'h044, 32'h3, 32'h3FF, ACC_RW);
    add("PMEM0_LIMIT_LO", 12'h048, 32'hDFFF_FFFF, 32'hFFFF_FFFF, ACC_RW);
    add("PMEM0_LIMIT_HI", 12'h04C, 32'h3, 32'h3FF, ACC_RW);
    add("PMEM1_BASE_LO", 12'h050, 32'hE000_0000, 32'hFFFF_FFFF, ACC_RW);
    add("PMEM1_BASE_HI", 12'h054, 32'h3, 32'h3FF, ACC_RW);
    add("PMEM1_LIMIT_LO", 12'h058, 32'hFFFF_FFFF, 32'hFFFF_FFFF, ACC_RW);
    add("PMEM1_LIMIT_HI", 12'h05C, 32'h3FF, 32'h3FF, ACC_RW);
    add("MAINT", MAINT, 32'h0, 32'h0, ACC_SPECIAL);
    add("ERR_STATUS", ERR_STATUS, 32'h0, 32'h0, ACC_SPECIAL);
    add("ERR_ADDR_LO", ERR_ADDR_LO, 32'h0, 32'h0, ACC_RO);
    add("ERR_ADDR_HI", ERR_ADDR_HI, 32'h0, 32'h0, ACC_RO);
    add("ERR_SRC_NODE", ERR_SRC_NODE, 32'h0, 32'h0, ACC_RO);
    add("CE_COUNT", CE_COUNT, 32'h0, 32'hFFFF, ACC_RW);
    add("UE_COUNT", UE_COUNT, 32'h0, 32'hFFFF, ACC_RW);
    add("IRQ_ENABLE", IRQ_ENABLE, 32'h0, 32'hF, ACC_RW);
    add("IRQ_STATUS", IRQ_STATUS, 32'h0, 32'h0, ACC_SPECIAL);
    for (int c = 0; c < 8; c++)
    add($sformatf("PERF%0d", c), PERF0 + 12'(4 * c), 32'h0, 32'hFFFF_FFFF, ACC_RW);
  endfunction

  function automatic void model_reset();
    foreach (regmap[i]) model[regmap[i].offset] = regmap[i].reset;
  endfunction

  function automatic bit is_mapped(logic [11:0] offset);
    foreach (regmap[i]) if (regmap[i].offset == offset) return 1'b1;
    return 1'b0;
  endfunction

  function automatic reg_info_t info(logic [11:0] offset);
    foreach (regmap[i]) if (regmap[i].offset == offset) return regmap[i];
    $fatal(1, "tb_th_regs: no register at %h", offset);
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // ---------------------------------------------------------------------------
  // APB4 driver
  // ---------------------------------------------------------------------------

  int unsigned transfers = 0;

  // Setup then access phase. Zero wait states: PREADY must be high in the
  // access phase, and data and error are sampled there.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? data : 32'($urandom());
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) $fatal(1, "tb_th_regs: PREADY low in the access phase at %h", addr);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom());
    transfers++;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF,
                           bit expect_error = 1'b0);
    logic [31:0] unused;
    bit          error;
    apb(1'b1, addr, data, strobe, unused, error);
    if (error !== expect_error)
      $fatal(1, "tb_th_regs: write %h: PSLVERR %b, expected %b", addr, error, expect_error);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    bit error;
    apb(1'b0, addr, '0, '0, data, error);
    if (error !== expect_error)
      $fatal(1, "tb_th_regs: read %h: PSLVERR %b, expected %b", addr, error, expect_error);
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected, string what = "");
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== expected)
      $fatal(
          1,
          "tb_th_regs: %s %s (%h) reads %h, expected %h",
          what,
          info(
              addr
          ).name,
          addr,
          data,
          expected
      );
  endtask


  // ---------------------------------------------------------------------------
  // Configuration output
  // ---------------------------------------------------------------------------

  task automatic check_cfg();
    logic [41:0] base;
    logic [41:0] limit;
    if (cfg.dct_en !== model[CTRL][0] || cfg.dmt_en !== model[CTRL][1] ||
        cfg.dwt_en !== model[CTRL][2])
      $fatal(1, "tb_th_regs: cfg enables disagree with CTRL");
    if (cfg.alloc_en !== model[ALLOC][7:0]) $fatal(1, "tb_th_regs: cfg alloc_en disagrees");
    for (int g = 0; g < 4; g++)
      if (cfg.part_mask[g] !== model[PART_MASK0+12'(4*g)][15:0])
        $fatal(1, "tb_th_regs: cfg part_mask[%0d] disagrees", g);
    for (int c = 0; c < 4; c++)
      if (32'(cfg.qos_reserve[c]) !== ((model[QOS_RESERVE] >> (8 * c)) & 32'hFF))
        $fatal(1, "tb_th_regs: cfg qos_reserve[%0d] disagrees", c);
    if (cfg.retry_age_limit !== model[RETRY_AGE][11:0]) $fatal(1, "tb_th_regs: cfg retry age");
    if (cfg.ddr_interleave !== model[DDR_INTERLEAVE][1:0]) $fatal(1, "tb_th_regs: cfg interleave");
    for (int r = 0; r < 2; r++) begin
      base  = {model[PMEM0_BASE_LO+12'(16*r+4)][9:0], model[PMEM0_BASE_LO+12'(16*r)]};
      limit = {model[PMEM0_BASE_LO+12'(16*r+12)][9:0], model[PMEM0_BASE_LO+12'(16*r+8)]};
      if (cfg.pmem_base[r] !== base || cfg.pmem_limit[r] !== limit)
        $fatal(1, "tb_th_regs: cfg persistent region %0d disagrees", r);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Error log model
  // ---------------------------------------------------------------------------

  bit          log_valid;
  bit          log_overflow;
  logic [ 3:0] log_code;
  logic [ 2:0] log_source;
  logic [41:0] log_addr;
  logic [ 6:0] log_node;
  logic [15:0] ce_model;
  logic [15:0] ue_model;
  logic [ 3:0] irq_status_model;
  bit          maint_busy_model;
  bit          maint_err_model;
  logic [31:0] maint_fields_model;

  function automatic int class_of(err_code_e code);
    case (code)
      ERR_SF_TAG_CE, ERR_SLC_TAG_CE, ERR_SLC_DATA_CE: return 0;
      ERR_SF_TAG_UE, ERR_SLC_TAG_UE, ERR_TAG_HARD, ERR_SLC_DATA_UE, ERR_WB_DATA_UE: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic logic [15:0] saturate(int unsigned value);
    return (value > 16'hFFFF) ? 16'hFFFF : 16'(value);
  endfunction

  // One cycle of events. A W1C of VALID in the same cycle is applied first.
  function automatic void model_events(err_evt_t [NUM_ERR_LANES-1:0] events, bit clear_valid);
    int unsigned count;
    int unsigned ce;
    int unsigned ue;
    int          first;
    count = 0;
    ce    = 0;
    ue    = 0;
    first = -1;
    if (clear_valid) begin
      log_valid    = 1'b0;
      log_overflow = 1'b0;
    end

    // The lowest SOURCE is captured, lanes of one source in lane order
    for (int source = 0; source < NUM_ERR_SRC && first < 0; source++) begin
      for (int lane = 0; lane < NUM_ERR_LANES && first < 0; lane++) begin
        if (events[lane].valid && err_lane_source(lane) == source) first = lane;
      end
    end
    if (first >= 0) begin
      if (!log_valid) begin
        log_valid  = 1'b1;
        log_code   = events[first].code;
        log_source = 3'(err_lane_source(first));
        log_addr   = events[first].addr;
        log_node   = events[first].src_id;
      end else begin
        log_overflow = 1'b1;
      end
    end

    for (int s = 0; s < NUM_ERR_LANES; s++) begin
      if (!events[s].valid) continue;
      count++;
      if (s != first) log_overflow = 1'b1;
      case (class_of(
          events[s].code
      ))
        0: begin
          ce++;
          irq_status_model[0] = 1'b1;
        end
        1: begin
          ue++;
          irq_status_model[1] = 1'b1;
        end
        default: irq_status_model[2] = 1'b1;
      endcase
    end
    ce_model = saturate(32'(ce_model) + ce);
    ue_model = saturate(32'(ue_model) + ue);
  endfunction

  function automatic void model_log_reset();
    log_valid          = 1'b0;
    log_overflow       = 1'b0;
    log_code           = '0;
    log_source         = '0;
    log_addr           = '0;
    log_node           = '0;
    ce_model           = '0;
    ue_model           = '0;
    irq_status_model   = '0;
    maint_busy_model   = 1'b0;
    maint_err_model    = 1'b0;
    maint_fields_model = '0;
  endfunction

  task automatic check_log(string what);
    expect_reg(ERR_STATUS, {21'd0, log_source, log_code, 2'b00, log_overflow, log_valid}, what);
    expect_reg(ERR_ADDR_LO, log_addr[31:0], what);
    expect_reg(ERR_ADDR_HI, 32'(log_addr[41:32]), what);
    expect_reg(ERR_SRC_NODE, 32'(log_node), what);
    expect_reg(CE_COUNT, 32'(ce_model), what);
    expect_reg(UE_COUNT, 32'(ue_model), what);
    expect_reg(IRQ_STATUS, 32'(irq_status_model), what);
  endtask

  function automatic err_evt_t random_event(bit valid);
    err_evt_t event_value;
    event_value.valid  = valid;
    event_value.code   = err_code_e'($urandom_range(14, 1));
    event_value.addr   = line_addr_t'({$urandom(), $urandom()});
    event_value.src_id = node_id_t'($urandom());
    return event_value;
  endfunction

  task automatic inject(err_evt_t [NUM_ERR_LANES-1:0] events);
    err = events;
    model_events(events, 1'b0);
    @(negedge clk);
    err = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Event counter model
  // ---------------------------------------------------------------------------

  logic [31:0] perf_model        [NUM_CNT];
  bit          cnt_enable = 1'b0;

  initial begin
    forever begin
      @(negedge clk);
      cnt = cnt_enable ? NUM_CNT'($urandom()) : '0;
    end
  end

  // Events are registered on the way in, so a counter adds what was
  // reported in the cycle before.
  logic [NUM_CNT-1:0] cnt_held = '0;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) for (int c = 0; c < NUM_CNT; c++) perf_model[c] += 32'(cnt_held[c]);
      cnt_held = rst_n ? cnt : '0;
    end
  end

  task automatic check_perf(string what);
    for (int c = 0; c < NUM_CNT; c++) expect_reg(PERF0 + 12'(4 * c), perf_model[c], what);
  endtask

  // Counters come from their own models, the other registers from the map
  function automatic logic [31:0] expected_value(logic [11:0] offset);
    if (offset == CE_COUNT) return 32'(ce_model);
    if (offset == UE_COUNT) return 32'(ue_model);
    if (offset >= PERF0) return perf_model[3'((offset-PERF0)>>2)];
    return model[offset];
  endfunction

  task automatic check_all_plain(string what);
    foreach (regmap[i]) begin
      if (regmap[i].access != ACC_SPECIAL)
        expect_reg(regmap[i].offset, expected_value(regmap[i].offset), what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Maintenance monitor
  // ---------------------------------------------------------------------------

  int unsigned        maint_taken;
  maint_op_e          taken_op;
  logic        [10:0] taken_set;
  way_t               taken_way;

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && maint_valid && !init_done)
        $fatal(1, "tb_th_regs: maintenance presented before init");
      if (rst_n && maint_valid && maint_ready) begin
        maint_taken++;
        taken_op  = maint_op;
        taken_set = maint_set;
        taken_way = maint_way;
      end
    end
  end

  function automatic logic [31:0] maint_word(logic [1:0] op, logic [10:0] set, logic [3:0] way,
                                             bit go, bit clear_err = 1'b0);
    return {8'd0, way, 1'b0, set, 1'b0, clear_err, 1'b0, go, 2'b00, op};
  endfunction

  function automatic logic [31:0] maint_read_model();
    return maint_fields_model | (32'(maint_busy_model) << 5) | (32'(maint_err_model) << 6);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  task automatic hold_reset(int unsigned length);
    rst_n     = 1'b0;
    psel      = 1'b0;
    penable   = 1'b0;
    err       = '0;
    init_done = 1'b0;
    repeat (length) @(negedge clk);
    model_reset();
    model_log_reset();
    for (int c = 0; c < NUM_CNT; c++) perf_model[c] = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sections
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    check_all_plain("reset");
    expect_reg(MAINT, 32'h0, "reset");
    expect_reg(ERR_STATUS, 32'h0, "reset");
    expect_reg(IRQ_STATUS, 32'h0, "reset");
    check_cfg();
    if (irq !== 1'b0 || maint_valid !== 1'b0) $fatal(1, "tb_th_regs: outputs active after reset");
  endtask

  // Region of a line by the memory target rule: base <= line <= limit,
  // region 0 first, -1 for DDR
  function automatic int region_of(logic [41:0] line);
    for (int r = 0; r < 2; r++) if (line >= cfg.pmem_base[r] && line <= cfg.pmem_limit[r]) return r;
    return -1;
  endfunction

  task automatic expect_region(logic [41:0] line, int region, string what);
    if (region_of(line) != region)
      $fatal(1, "tb_th_regs: %s: line %h in region %0d, expected %0d", what, line,
             region_of(line), region);
  endtask

  task automatic write_model(logic [11:0] addr, logic [31:0] data);
    write_reg(addr, data);
    model[addr] = data;
  endtask

  // Both reset regions end on their last line, and a region can be set to
  // end on the last line of the address space or to hold only that line.
  task automatic test_pmem_windows();
    expect_region(42'h003_BFFF_FFFF, -1, "reset");
    expect_region(42'h003_C000_0000, 0, "reset");
    expect_region(42'h003_DFFF_FFFF, 0, "reset");
    expect_region(42'h003_E000_0000, 1, "reset");
    expect_region(42'h3FF_FFFF_FFFF, 1, "reset");

    write_model(12'h040, 32'hFFFF_FFFF);
    write_model(12'h044, 32'h3FF);
    write_model(12'h048, 32'hFFFF_FFFF);
    write_model(12'h04C, 32'h3FF);
    check_cfg();
    expect_region(42'h3FF_FFFF_FFFF, 0, "one-line region 0");
    expect_region(42'h3FF_FFFF_FFFE, 1, "one-line region 0");

    write_model(12'h050, 32'h0000_0010);
    write_model(12'h054, 32'h0);
    write_model(12'h058, 32'h0000_000F);
    write_model(12'h05C, 32'h0);
    write_model(12'h044, 32'h0);
    write_model(12'h040, 32'h0000_0000);
    write_model(12'h04C, 32'h3FF);
    check_cfg();
    expect_region(42'h000_0000_0010, 0, "empty region 1");
    expect_region(42'h3FF_FFFF_FFFF, 0, "region 0 to the top");

    write_model(12'h048, 32'h0000_0000);
    write_model(12'h04C, 32'h0);
    write_model(12'h040, 32'h0000_0001);
    check_cfg();
    expect_region(42'h000_0000_0000, -1, "empty region 0");
    expect_region(42'h000_0000_0001, -1, "empty region 0");
  endtask

  task automatic test_read_write();
    logic [31:0] data;
    logic [ 3:0] strobe;
    for (int pass = 0; pass < 40; pass++) begin
      foreach (regmap[i]) begin
        if (regmap[i].access != ACC_RW) continue;
        data   = $urandom();
        strobe = 4'($urandom());
        if (pass == 0) strobe = 4'hF;
        write_reg(regmap[i].offset, data, strobe);
        model[regmap[i].offset] =
            (model[regmap[i].offset] & ~(strobe_mask(strobe) & regmap[i].writable)) |
            (data & strobe_mask(strobe) & regmap[i].writable);
        if (regmap[i].offset == CE_COUNT) ce_model = model[CE_COUNT][15:0];
        if (regmap[i].offset == UE_COUNT) ue_model = model[UE_COUNT][15:0];
        if (regmap[i].offset >= PERF0)
          perf_model[3'((regmap[i].offset-PERF0)>>2)] = model[regmap[i].offset];
      end
      check_all_plain("read/write");
      check_cfg();
    end
  endtask

  task automatic test_errors_on_access();
    logic [31:0] data;
    logic [11:0] addr;

    // Writes to read-only registers fail and change nothing
    foreach (regmap[i]) begin
      if (regmap[i].access != ACC_RO) continue;
      write_reg(regmap[i].offset, $urandom(), 4'hF, 1'b1);
    end

    // Unmapped and misaligned addresses fail both ways
    for (int n = 0; n < 400; n++) begin
      addr = 12'($urandom());
      if (n < 4) addr = 12'h060 | 12'(n + 1);
      if (is_mapped(addr)) continue;
      read_reg(addr, data, 1'b1);
      if (data !== '0) $fatal(1, "tb_th_regs: failed read returned %h", data);
      write_reg(addr, $urandom(), 4'($urandom()), 1'b1);
    end
    check_all_plain("after failed accesses");
    check_cfg();
  endtask

  task automatic test_counters();
    // Free-running counters under random events
    cnt_enable = 1'b1;
    repeat (500) @(negedge clk);
    cnt_enable = 1'b0;
    repeat (2) @(negedge clk);
    check_perf("counting");

    // Wrap, then write zero to clear
    write_reg(PERF0 + 12'h8, 32'hFFFF_FFFE);
    perf_model[2] = 32'hFFFF_FFFE;
    cnt_enable = 1'b1;
    repeat (20) @(negedge clk);
    cnt_enable = 1'b0;
    repeat (2) @(negedge clk);
    check_perf("wrap");
    for (int c = 0; c < NUM_CNT; c++) begin
      write_reg(PERF0 + 12'(4 * c), 32'h0);
      perf_model[c] = '0;
    end
    check_perf("clear");
  endtask

  task automatic test_error_log();
    err_evt_t [NUM_ERR_LANES-1:0] events;

    // One error from each source alone, cleared between
    for (int s = 0; s < NUM_ERR_LANES; s++) begin
      events    = '0;
      events[s] = random_event(1'b1);
      inject(events);
      check_log($sformatf("single source %0d", s));
      write_reg(ERR_STATUS, 32'h1);
      model_events('0, 1'b1);
      check_log("cleared");
    end

    // Simultaneous sources: the lowest index is logged, all are counted
    events = '0;
    events[4] = random_event(1'b1);
    events[2] = random_event(1'b1);
    events[5] = random_event(1'b1);
    events[2].code = ERR_SLC_DATA_CE;
    events[4].code = ERR_SLC_DATA_UE;
    events[5].code = ERR_WB_DATA_UE;
    inject(events);
    check_log("simultaneous");
    if (!log_overflow || log_source != 3'd2) $fatal(1, "tb_th_regs: model lost the first error");

    // A second lane of a unit is logged under that unit's SOURCE, ahead of
    // higher sources on lower lanes
    write_reg(ERR_STATUS, 32'h1);
    model_events('0, 1'b1);
    events = '0;
    events[ERR_SRC_MEM] = random_event(1'b1);
    events[ERR_LANE_SLC_DATA] = random_event(1'b1);
    events[ERR_LANE_MEM_DAT] = random_event(1'b1);
    inject(events);
    check_log("second lanes");
    if (log_source != 3'(ERR_SRC_SLC) || log_addr != events[ERR_LANE_SLC_DATA].addr)
      $fatal(1, "tb_th_regs: model did not take the SLC data lane first");

    // A later error keeps the first and sets overflow
    write_reg(ERR_STATUS, 32'h1);
    model_events('0, 1'b1);
    events    = '0;
    events[3] = random_event(1'b1);
    inject(events);
    events    = '0;
    events[0] = random_event(1'b1);
    inject(events);
    check_log("overflow");

    // Writing zero to VALID, or with its byte unstrobed, keeps the record
    write_reg(ERR_STATUS, 32'h0);
    write_reg(ERR_STATUS, 32'hFFFF_FFFF, 4'hE);
    check_log("no clear");

    // A clear in the same cycle as a new error leaves the new error held
    events = '0;
    events[1] = random_event(1'b1);
    events[1].code = ERR_SF_TAG_CE;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = ERR_STATUS;
    pwdata  = 32'h1;
    pstrb   = 4'h1;
    @(negedge clk);
    penable = 1'b1;
    err     = events;
    #1;
    if (pslverr !== 1'b0 || pready !== 1'b1) $fatal(1, "tb_th_regs: ERR_STATUS write refused");
    model_events(events, 1'b1);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    err     = '0;
    check_log("clear with new error");

    // Random bursts of events with random clears
    for (int n = 0; n < 300; n++) begin
      events = '0;
      for (int s = 0; s < NUM_ERR_LANES; s++)
      if ($urandom_range(3) == 0) events[s] = random_event(1'b1);
      inject(events);
      if ($urandom_range(4) == 0) begin
        write_reg(ERR_STATUS, 32'h1, 4'h1);
        model_events('0, 1'b1);
      end
      if ($urandom_range(9) == 0) check_log("random events");
    end
    check_log("random events");

    // Saturation of both counters, then write zero to clear
    write_reg(CE_COUNT, 32'hFFFD);
    write_reg(UE_COUNT, 32'hFFFE);
    ce_model = 16'hFFFD;
    ue_model = 16'hFFFE;
    for (int n = 0; n < 3; n++) begin
      events = '0;
      for (int s = 0; s < NUM_ERR_LANES; s++) begin
        events[s]      = random_event(1'b1);
        events[s].code = (s % 2 == 0) ? ERR_SF_TAG_CE : ERR_TAG_HARD;
      end
      inject(events);
    end
    check_log("saturation");
    if (ce_model != 16'hFFFF || ue_model != 16'hFFFF) $fatal(1, "tb_th_regs: model not saturated");
    write_reg(CE_COUNT, 32'h0);
    write_reg(UE_COUNT, 32'h0);
    ce_model = '0;
    ue_model = '0;

    // Other codes are logged but counted in neither
    write_reg(ERR_STATUS, 32'h1);
    model_events('0, 1'b1);
    for (int code = 9; code <= 14; code++) begin
      events         = '0;
      events[0]      = random_event(1'b1);
      events[0].code = err_code_e'(code);
      inject(events);
    end
    check_log("other codes");
    if (ce_model != 0 || ue_model != 0) $fatal(1, "tb_th_regs: other codes were counted");
    write_reg(ERR_STATUS, 32'h1);
    model_events('0, 1'b1);
  endtask

  task automatic test_interrupt();
    err_evt_t [NUM_ERR_LANES-1:0] events;

    write_reg(IRQ_STATUS, 32'hF);
    irq_status_model = '0;
    write_reg(IRQ_ENABLE, 32'h0);
    model[IRQ_ENABLE] = 32'h0;
    repeat (2) @(negedge clk);
    if (irq !== 1'b0) $fatal(1, "tb_th_regs: interrupt with nothing pending");

    // Status without enable raises nothing
    events = '0;
    events[3] = random_event(1'b1);
    events[3].code = ERR_SLC_TAG_UE;
    inject(events);
    repeat (3) @(negedge clk);
    if (irq !== 1'b0) $fatal(1, "tb_th_regs: interrupt while disabled");
    expect_reg(IRQ_STATUS, 32'h2, "UE pending");

    // Enabling a pending bit raises the line, registered
    write_reg(IRQ_ENABLE, 32'h2);
    model[IRQ_ENABLE] = 32'h2;
    if (irq !== 1'b0) $fatal(1, "tb_th_regs: interrupt not registered");
    @(negedge clk);
    if (irq !== 1'b1) $fatal(1, "tb_th_regs: interrupt missing after enable");

    // W1C of another bit keeps it, W1C of the bit drops it
    write_reg(IRQ_STATUS, 32'h1);
    @(negedge clk);
    if (irq !== 1'b1) $fatal(1, "tb_th_regs: wrong bit cleared");
    write_reg(IRQ_STATUS, 32'h2);
    irq_status_model = '0;
    @(negedge clk);
    if (irq !== 1'b0) $fatal(1, "tb_th_regs: interrupt stuck after W1C");

    // Each class sets its own bit; the line follows three edges after the event
    write_reg(IRQ_ENABLE, 32'hF);
    model[IRQ_ENABLE] = 32'hF;
    for (int kind = 0; kind < 3; kind++) begin
      events = '0;
      events[5] = random_event(1'b1);
      events[5].code = (kind == 0) ? ERR_SF_TAG_CE : (kind == 1) ? ERR_WB_DATA_UE : ERR_MALFORMED;
      err = events;
      model_events(events, 1'b0);
      @(negedge clk);
      err = '0;
      if (irq !== 1'b0) $fatal(1, "tb_th_regs: interrupt one edge after the event");
      @(negedge clk);
      if (irq !== 1'b0) $fatal(1, "tb_th_regs: interrupt two edges after the event");
      @(negedge clk);
      if (irq !== 1'b1) $fatal(1, "tb_th_regs: interrupt missing three edges after the event");
      expect_reg(IRQ_STATUS, 32'(1 << kind), "class bit");
      write_reg(IRQ_STATUS, 32'hF);
      irq_status_model = '0;
      @(negedge clk);
      if (irq !== 1'b0) $fatal(1, "tb_th_regs: interrupt stuck");
    end
    write_reg(IRQ_ENABLE, 32'h0);
    model[IRQ_ENABLE] = 32'h0;
  endtask

  // Run one command through the P0 handshake and the done pulse
  task automatic finish_maint(int unsigned ready_delay);
    int unsigned taken_before;
    int unsigned waited;
    taken_before = maint_taken;
    waited = 0;
    while (!maint_valid) begin
      @(negedge clk);
      if (++waited > 100) $fatal(1, "tb_th_regs: maintenance never presented");
    end
    repeat (ready_delay) begin
      @(negedge clk);
      if (!maint_valid) $fatal(1, "tb_th_regs: maintenance withdrawn taken_before it was taken");
    end
    maint_ready = 1'b1;
    @(negedge clk);
    maint_ready = 1'b0;
    if (maint_valid) $fatal(1, "tb_th_regs: maintenance still valid after ready");
    if (maint_taken != taken_before + 1)
      $fatal(1, "tb_th_regs: maintenance taken %0d times", maint_taken - taken_before);
    repeat ($urandom_range(6, 1)) @(negedge clk);
    expect_reg(MAINT, maint_read_model(), "taken, busy");
    maint_done = 1'b1;
    @(negedge clk);
    maint_done          = 1'b0;
    maint_busy_model    = 1'b0;
    irq_status_model[3] = 1'b1;
    expect_reg(MAINT, maint_read_model(), "done");
    expect_reg(IRQ_STATUS, 32'(irq_status_model), "maintenance done");
  endtask

  task automatic test_maint();
    logic [ 1:0] op;
    logic [10:0] set;
    logic [ 3:0] way;

    for (int n = 0; n < 30; n++) begin
      op  = 2'($urandom_range(2));
      set = 11'($urandom_range(SLC_SETS - 1));
      way = 4'($urandom());
      write_reg(MAINT, maint_word(op, set, way, 1'b1));
      maint_fields_model = {8'd0, way, 1'b0, set, 6'd0, op};
      maint_busy_model   = 1'b1;
      expect_reg(MAINT, maint_read_model(), "busy");

      // GO while busy is refused and flags the error
      if (n % 3 == 0) begin
        write_reg(MAINT, maint_word(2'(~op), ~set, ~way, 1'b1));
        maint_err_model = 1'b1;
        expect_reg(MAINT, maint_read_model(), "GO while busy");
      end
      finish_maint($urandom_range(3));
      if (taken_op !== maint_op_e'(op) || taken_set !== set || taken_way !== way)
        $fatal(
            1,
            "tb_th_regs: maintenance command %0d/%0d/%0d, expected %0d/%0d/%0d",
            taken_op,
            taken_set,
            taken_way,
            op,
            set,
            way
        );
      if (maint_err_model) begin
        write_reg(MAINT, maint_word(2'd0, 11'd0, 4'd0, 1'b0, 1'b1), 4'h1);
        maint_err_model = 1'b0;
        maint_fields_model[1:0] = 2'd0;
        expect_reg(MAINT, maint_read_model(), "error cleared");
      end
    end

    // Illegal operation, and a set past the end of the SLC, are refused
    write_reg(MAINT, maint_word(2'd3, 11'd1, 4'd1, 1'b1));
    maint_fields_model = {8'd0, 4'd1, 1'b0, 11'd1, 6'd0, 2'd3};
    maint_err_model    = 1'b1;
    expect_reg(MAINT, maint_read_model(), "illegal op");
    if (SLC_SETS < 2048) begin
      write_reg(MAINT, maint_word(2'd1, 11'(SLC_SETS), 4'd2, 1'b1));
      maint_fields_model = {8'd0, 4'd2, 1'b0, 11'(SLC_SETS), 6'd0, 2'd1};
      expect_reg(MAINT, maint_read_model(), "set out of range");
    end
    repeat (5) @(negedge clk);
    if (maint_valid) $fatal(1, "tb_th_regs: refused command was presented");
    write_reg(MAINT, 32'h40, 4'h1);
    maint_err_model = 1'b0;
    maint_fields_model[1:0] = 2'd0;
    expect_reg(MAINT, maint_read_model(), "cleared");
  endtask

  // Reset, with the access phase of a GO in the first cycle after it while
  // the tag sweep is still running
  task automatic test_maint_after_reset();
    int unsigned sweep;
    int unsigned taken_before;
    taken_before = maint_taken;
    hold_reset(3);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = MAINT;
    pwdata  = maint_word(2'd2, 11'd77, 4'd9, 1'b1);
    pstrb   = 4'hF;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    #1;
    if (pready !== 1'b1 || pslverr !== 1'b0)
      $fatal(1, "tb_th_regs: access refused in the first cycle after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    maint_fields_model = {8'd0, 4'd9, 1'b0, 11'd77, 6'd0, 2'd2};
    maint_busy_model = 1'b1;
    expect_reg(MAINT, maint_read_model(), "written during init");

    // The sweep runs on, the command waits
    sweep = $urandom_range(60, 20);
    repeat (sweep) begin
      @(negedge clk);
      if (maint_valid) $fatal(1, "tb_th_regs: maintenance presented during init");
    end
    expect_reg(MAINT, maint_read_model(), "waiting");
    init_done = 1'b1;
    finish_maint(2);
    if (taken_op !== MAINT_CLEAN_INV || taken_set !== 11'd77 || taken_way !== 4'd9)
      $fatal(1, "tb_th_regs: command after init differs");
    if (maint_taken != taken_before + 1)
      $fatal(1, "tb_th_regs: command presented %0d times", maint_taken - taken_before);
  endtask

  // Reset in the middle of counting and error traffic
  task automatic test_mid_reset();
    err_evt_t [NUM_ERR_LANES-1:0] events;
    cnt_enable = 1'b1;
    for (int n = 0; n < 50; n++) begin
      events = '0;
      for (int s = 0; s < NUM_ERR_LANES; s++)
      if ($urandom_range(2) == 0) events[s] = random_event(1'b1);
      err = events;
      @(negedge clk);
    end
    cnt_enable = 1'b0;
    hold_reset(2);
    init_done = 1'b1;
    rst_n = 1'b1;
    test_reset_values();
    check_perf("after reset");
    check_log("after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    build_map();
    maint_taken = 0;
    @(negedge clk);
    hold_reset(3);
    rst_n = 1'b1;
    test_reset_values();
    init_done = 1'b1;
    test_pmem_windows();
    test_read_write();
    test_errors_on_access();
    test_counters();
    test_error_log();
    test_interrupt();
    test_maint();
    test_maint_after_reset();
    test_mid_reset();
    test_read_write();

    $display("tb_th_regs: %0d APB transfers, %0d maintenance commands", transfers, maint_taken);
    $display("PASS tb_th_regs");
    $finish;
  end

endmodule
