// =============================================================================
// tb_th_slc.sv : th_slc tags and data against an SLC model
// =============================================================================

module tb_th_slc;
  import th_pkg::*;

  localparam int unsigned SETS = RED_SLC_SETS;
  localparam int unsigned TRACKERS = RED_NUM_TRACKERS;
  localparam int unsigned WB_SLOTS = RED_WB_ENTRIES;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ROWS = SETS / TAG_BANKS;
  localparam int unsigned TAG_W = tag_width(SETS);
  localparam int unsigned DATA_W = TAG_W + 2;
  localparam int unsigned CHECK_W = th_secded_pkg::check_width(DATA_W);
  localparam int unsigned ENTRY_W = DATA_W + CHECK_W;
  localparam int unsigned PLRU_BASE = SLC_WAYS * ENTRY_W;
  localparam int unsigned DWORD_W = WORD_BITS + 1 + th_secded_pkg::check_width(WORD_BITS + 1);
  localparam int unsigned POOL_SETS = 16;
  localparam int unsigned SETS_PER_BANK = POOL_SETS / TAG_BANKS;
  localparam int unsigned POOL_TAGS = 40;
  localparam int unsigned DATA_SETS = 8;
  localparam int unsigned ERR_QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_TAG_PASSES = 6;
  localparam int unsigned QUEUE_READS = 8;
  localparam int unsigned PRESS_WAYS = 2;
  localparam int unsigned PRESS_CYCLES = 6000;
  localparam int unsigned PRESS_MIN_BLOCKS = 200;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [SLC_WAYS-1:0] way_mask_t;
  typedef logic [SLC_WAYS-2:0] plru_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_slc: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                          init_done;
  cfg_t                          cfg;
  logic                          p0_valid;
  line_addr_t                    p0_addr;
  logic          [TAG_BANKS-1:0] p0_bank_block;
  logic          [TAG_BANKS-1:0] wbuf_valid;
  line_addr_t    [TAG_BANKS-1:0] wbuf_addr;
  logic                          wbuf_spare_valid;
  line_addr_t                    wbuf_spare_addr;
  logic                          p0_data_block;
  logic                          p2_hit;
  way_t                          p2_hit_way;
  logic                          p2_hit_dirty;
  logic                          p2_err_single;
  logic                          p2_err_double;
  way_mask_t                     p1_lock;
  pgroup_t                       p1_pgroup;
  logic                          p2_alloc_avail;
  way_t                          p2_alloc_way;
  logic                          p2_victim_valid;
  logic                          p2_victim_dirty;
  line_addr_t                    p2_victim_addr;
  logic                          p2_sfv_valid;
  line_addr_t                    p2_sfv_addr;
  logic                          p3_sfv_hit;
  way_t                          p3_sfv_way;
  logic                          p3_sfv_dirty;
  logic                          p3_valid;
  logic                          p3_fill;
  logic                          p3_set_dirty;
  logic                          p3_invalidate;
  logic                          p3_touch;
  logic                          p3_scrub;
  way_t                          p3_way;
  logic                          p3_dirty;
  logic                          p3_sfv_set_dirty;
  logic                          p3_data_valid;
  slc_data_cmd_t                 p3_data_cmd;
  logic                          sched_data_valid;
  slc_data_cmd_t                 sched_data_cmd;
  line_addr_t                    sched_data_addr;
  logic                          sched_data_ready;
  logic                          dbuf_rd_valid;
  trk_idx_t                      dbuf_rd_trk;
  line_data_t                    dbuf_rd_data;
  line_poison_t                  dbuf_rd_poison;
  logic                          rd_valid;
  logic                          rd_to_wb;
  trk_idx_t                      rd_trk;
  wb_idx_t                       rd_wb;
  line_data_t                    rd_data;
  line_poison_t                  rd_poison;
  logic                          wr_done_valid;
  trk_idx_t                      wr_done_trk;
  err_evt_t                      err;
  err_evt_t                      err_data;

  th_slc #(
      .SLC_SETS    (SETS),
      .NUM_TRACKERS(TRACKERS),
      .WB_ENTRIES  (WB_SLOTS)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .o_init_done       (init_done),
      .i_cfg             (cfg),
      .i_p0_valid        (p0_valid),
      .i_p0_addr         (p0_addr),
      .o_p0_bank_block   (p0_bank_block),
      .o_wbuf_valid      (wbuf_valid),
      .o_wbuf_addr       (wbuf_addr),
      .o_wbuf_spare_valid(wbuf_spare_valid),
      .o_wbuf_spare_addr (wbuf_spare_addr),
      .o_p0_data_block   (p0_data_block),
      .o_p2_hit          (p2_hit),
      .o_p2_hit_way      (p2_hit_way),
      .o_p2_hit_dirty    (p2_hit_dirty),
      .o_p2_err_single   (p2_err_single),
      .o_p2_err_double   (p2_err_double),
      .i_p1_lock         (p1_lock),
      .i_p1_pgroup       (p1_pgroup),
      .o_p2_alloc_avail  (p2_alloc_avail),
      .o_p2_alloc_way    (p2_alloc_way),
      .o_p2_victim_valid (p2_victim_valid),
      .o_p2_victim_dirty (p2_victim_dirty),
      .o_p2_victim_addr  (p2_victim_addr),
      .i_p2_sfv_valid    (p2_sfv_valid),
      .i_p2_sfv_addr     (p2_sfv_addr),
      .o_p3_sfv_hit      (p3_sfv_hit),
      .o_p3_sfv_way      (p3_sfv_way),
      .o_p3_sfv_dirty    (p3_sfv_dirty),
      .i_p2_read_way     ('0),
      .o_p2_read_valid   (),
      .o_p2_read_dirty   (),
      .o_p2_read_addr    (),
      .i_p3_valid        (p3_valid),
      .i_p3_fill         (p3_fill),
      .i_p3_set_dirty    (p3_set_dirty),
      .i_p3_invalidate   (p3_invalidate),
      .i_p3_touch        (p3_touch),
      .i_p3_scrub        (p3_scrub),
      .i_p3_way          (p3_way),
      .i_p3_dirty        (p3_dirty),
      .i_p3_sfv_set_dirty(p3_sfv_set_dirty),
      .i_p3_clean        (1'b0),
      .i_p3_data_valid   (p3_data_valid),
      .i_p3_data_cmd     (p3_data_cmd),
      .i_sched_data_valid(sched_data_valid),
      .i_sched_data_cmd  (sched_data_cmd),
      .i_sched_data_addr (sched_data_addr),
      .o_sched_data_ready(sched_data_ready),
      .o_dbuf_rd_valid   (dbuf_rd_valid),
      .o_dbuf_rd_trk     (dbuf_rd_trk),
      .i_dbuf_rd_data    (dbuf_rd_data),
      .i_dbuf_rd_poison  (dbuf_rd_poison),
      .o_rd_valid        (rd_valid),
      .o_rd_to_wb        (rd_to_wb),
      .o_rd_trk          (rd_trk),
      .o_rd_wb           (rd_wb),
      .o_rd_data         (rd_data),
      .o_rd_poison       (rd_poison),
      .o_wr_done_valid   (wr_done_valid),
      .o_wr_done_trk     (wr_done_trk),
      .o_err             (err),
      .o_err_data        (err_data)
  );

  // ---------------------------------------------------------------------------
  // Tag model
  // ---------------------------------------------------------------------------

  typedef struct packed {
    tag_t tag;
    logic valid;
    logic dirty;
  } entry_t;

  entry_t      model           [     SETS] [SLC_WAYS];
  int unsigned flips           [     SETS] [SLC_WAYS];
  plru_t       plru_model      [     SETS];
  logic        wbuf_model_valid[TAG_BANKS];
  set_t        wbuf_model_set  [TAG_BANKS];
  logic        spare_model_valid;
  set_t        spare_model_set;

  function automatic logic way_valid(set_t set, int way);
    return (flips[set][way] < 2) && model[set][way].valid;
  endfunction

  function automatic logic way_dirty(set_t set, int way);
    return way_valid(set, way) && model[set][way].dirty;
  endfunction

  // Tree walk from the root, a node bit of 1 leading to the upper half. A
  // half without an allowed way is never entered.
  function automatic int plru_victim(plru_t bits, way_mask_t allowed);
    int   node;
    int   low;
    int   size;
    logic lower_any;
    logic upper_any;
    node = 0;
    low  = 0;
    size = SLC_WAYS;
    while (size > 1) begin
      lower_any = 1'b0;
      upper_any = 1'b0;
      for (int w = 0; w < size / 2; w++) begin
        lower_any |= allowed[low+w];
        upper_any |= allowed[low+size/2+w];
      end
      if (bits[node] ? upper_any : !lower_any) begin
        low  = low + size / 2;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
      size = size / 2;
    end
    return low;
  endfunction

  function automatic plru_t plru_update(plru_t bits, int way);
    int node;
    int low;
    int size;
    node = 0;
    low  = 0;
    size = SLC_WAYS;
    while (size > 1) begin
      if (way >= low + size / 2) begin
        bits[node] = 1'b0;
        low        = low + size / 2;
        node       = 2 * node + 2;
      end else begin
        bits[node] = 1'b1;
        node       = 2 * node + 1;
      end
      size = size / 2;
    end
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Data model and line buffers
  // ---------------------------------------------------------------------------

  line_data_t   data_model  [    SETS] [SLC_WAYS];
  line_poison_t poison_model[    SETS] [SLC_WAYS];
  logic         data_written[    SETS] [SLC_WAYS];
  int unsigned  data_flips  [    SETS] [SLC_WAYS] [WORDS_PER_LINE];

  line_data_t   dbuf_data   [TRACKERS];
  line_poison_t dbuf_poison [TRACKERS];
  logic         trk_busy    [      ];
  logic         wb_busy     [      ];

  typedef struct {
    logic         to_wb;
    trk_idx_t     trk;
    wb_idx_t      wb;
    line_data_t   data;
    line_poison_t poison;
    line_poison_t data_unknown;
    set_t         set;
    way_t         way;
    line_addr_t   line;
    logic         err;
    logic         err_double;
  } read_exp_t;

  read_exp_t   read_queue  [$];
  int unsigned p3_read_errors = 0;
  trk_idx_t    done_queue  [$];

  // Error events, expected and seen, as code and address keys
  int unsigned err_expected[string];
  int unsigned err_seen    [string];

  function automatic string err_key(err_code_e code, line_addr_t addr);
    return $sformatf("%0d:%h", code, addr);
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int i = 0; i < LINE_BITS / 32; i++) line[i*32+:32] = $urandom();
    return line;
  endfunction

  // ---------------------------------------------------------------------------
  // Fault injection into the bank arrays
  // ---------------------------------------------------------------------------

  task automatic flip_tag_bit(set_t set, int position);
    int unsigned row;
    row = int'(set) >> 2;
    case (set[1:0])
      2'd0:
      u_dut.u_array.g_bank[0].u_ram.mem[row][position] = ~u_dut.u_array.g_bank[0].u_ram.mem[row][position];
      2'd1:
      u_dut.u_array.g_bank[1].u_ram.mem[row][position] = ~u_dut.u_array.g_bank[1].u_ram.mem[row][position];
      2'd2:
      u_dut.u_array.g_bank[2].u_ram.mem[row][position] = ~u_dut.u_array.g_bank[2].u_ram.mem[row][position];
      default:
      u_dut.u_array.g_bank[3].u_ram.mem[row][position] = ~u_dut.u_array.g_bank[3].u_ram.mem[row][position];
    endcase
  endtask

  task automatic flip_data_bit(set_t set, int way, int word, int bit_index);
    int unsigned row;
    int unsigned position;
    row      = ((int'(set) / DATA_BANKS) * SLC_WAYS) | way;
    position = word * DWORD_W + bit_index;
    case (int'(set) % DATA_BANKS)
      0:
      u_dut.u_data.g_bank[0].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[0].u_ram.mem[row][position];
      1:
      u_dut.u_data.g_bank[1].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[1].u_ram.mem[row][position];
      2:
      u_dut.u_data.g_bank[2].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[2].u_ram.mem[row][position];
      3:
      u_dut.u_data.g_bank[3].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[3].u_ram.mem[row][position];
      4:
      u_dut.u_data.g_bank[4].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[4].u_ram.mem[row][position];
      5:
      u_dut.u_data.g_bank[5].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[5].u_ram.mem[row][position];
      6:
      u_dut.u_data.g_bank[6].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[6].u_ram.mem[row][position];
      7:
      u_dut.u_data.g_bank[7].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[7].u_ram.mem[row][position];
      8:
      u_dut.u_data.g_bank[8].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[8].u_ram.mem[row][position];
      9:
      u_dut.u_data.g_bank[9].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[9].u_ram.mem[row][position];
      10:
      u_dut.u_data.g_bank[10].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[10].u_ram.mem[row][position];
      11:
      u_dut.u_data.g_bank[11].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[11].u_ram.mem[row][position];
      12:
      u_dut.u_data.g_bank[12].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[12].u_ram.mem[row][position];
      13:
      u_dut.u_data.g_bank[13].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[13].u_ram.mem[row][position];
      14:
      u_dut.u_data.g_bank[14].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[14].u_ram.mem[row][position];
      default:
      u_dut.u_data.g_bank[15].u_ram.mem[row][position] = ~u_dut.u_data.g_bank[15].u_ram.mem[row][position];
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Pass pipeline driver
  // ---------------------------------------------------------------------------

  typedef struct {
    logic       valid;
    line_addr_t addr;
    logic       commit;
    logic       fill;
    logic       set_dirty;
    logic       invalidate;
    logic       touch;
    logic       scrub;
    way_t       way;
    logic       dirty;
    logic       sfv_valid;
    logic       exp_sfv_hit;
    way_t       exp_sfv_way;
    logic       exp_sfv_dirty;
    logic       sfv_set_dirty;
    way_mask_t  lock;
    way_mask_t  group_mask;
  } pass_t;

  // Locked ways and partition mask of the pass in P2, as the unit registered
  // them at P1
  way_mask_t p2_lock;
  way_mask_t p2_group_mask;

  pass_t       stage1;
  pass_t       stage2;
  pass_t       stage3;
  pass_t       launch;
  set_t        pool_set           [POOL_SETS];

  // Traffic switches
  logic        tag_traffic;
  logic        data_traffic;
  logic        read_stream;
  logic        queue_press;
  logic        press_read_back;
  set_t        press_set;
  int          press_way;
  int unsigned stream_reads;
  int unsigned fill_next;

  // Coverage counts
  int unsigned hits = 0;
  int unsigned misses = 0;
  int unsigned fills = 0;
  int unsigned victims = 0;
  int unsigned dirty_victims = 0;
  int unsigned plru_picks = 0;
  int unsigned masked_out = 0;
  int unsigned empty_group_passes = 0;
  int unsigned hits_outside_mask = 0;
  int unsigned sfv_hits = 0;
  int unsigned sfv_dirty_sets = 0;
  int unsigned scrubs = 0;
  int unsigned tag_single = 0;
  int unsigned tag_double = 0;
  int unsigned data_reads = 0;
  int unsigned data_writes = 0;
  int unsigned data_ce = 0;
  int unsigned data_ue = 0;
  int unsigned poison_flips = 0;
  int unsigned stored_poison = 0;
  int unsigned pair_issues = 0;
  int unsigned data_blocks = 0;
  int unsigned press_blocks = 0;

  logic        dbuf_pending;
  trk_idx_t    dbuf_pending_trk;
  logic        dbuf_late;
  trk_idx_t    dbuf_late_trk;

  function automatic pass_t empty_pass();
    pass_t pass;
    pass = '{default: '0};
    return pass;
  endfunction

  function automatic line_addr_t line_of(tag_t tag, set_t set);
    return {tag, set};
  endfunction

  function automatic logic set_busy(set_t set);
    logic busy;
    busy = 1'b0;
    if (stage1.valid && stage1.addr[SET_W-1:0] == set) busy = 1'b1;
    if (stage2.valid && stage2.addr[SET_W-1:0] == set) busy = 1'b1;
    if (stage3.valid && stage3.addr[SET_W-1:0] == set) busy = 1'b1;
    if (wbuf_model_valid[set[1:0]] && wbuf_model_set[set[1:0]] == set) busy = 1'b1;
    if (spare_model_valid && spare_model_set == set) busy = 1'b1;
    return busy;
  endfunction

  // P2 checks against the model, then the tracker-like decision
  task automatic check_p2(ref pass_t pass);
    set_t      set;
    tag_t      tag;
    logic      exp_hit;
    int        hit_way;
    logic      exp_single;
    logic      exp_double;
    way_mask_t allowed;
    way_mask_t free_ways;
    int        exp_way;
    logic      exp_victim;

    set        = pass.addr[SET_W-1:0];
    tag        = pass.addr[LINE_ADDR_W-1:SET_W];
    exp_hit    = 1'b0;
    hit_way    = 0;
    exp_single = 1'b0;
    exp_double = 1'b0;
    for (int w = 0; w < SLC_WAYS; w++) begin
      if (flips[set][w] == 1) exp_single = 1'b1;
      if (flips[set][w] >= 2) exp_double = 1'b1;
      if (way_valid(set, w) && model[set][w].tag == tag) begin
        exp_hit = 1'b1;
        hit_way = w;
      end
    end
    if (p2_hit !== exp_hit || p2_err_single !== exp_single || p2_err_double !== exp_double)
      $fatal(
          1,
          "tb_th_slc: set %0d hit %b single %b double %b, model %b %b %b",
          set,
          p2_hit,
          p2_err_single,
          p2_err_double,
          exp_hit,
          exp_single,
          exp_double
      );
    if (exp_hit && (p2_hit_way !== way_t'(hit_way) || p2_hit_dirty !== way_dirty(set, hit_way)))
      $fatal(
          1,
          "tb_th_slc: set %0d hit way %0d dirty %b, model %0d %b",
          set,
          p2_hit_way,
          p2_hit_dirty,
          hit_way,
          way_dirty(
              set, hit_way
          )
      );
    if (exp_hit) hits++;
    else misses++;
    if (exp_single || exp_double)
      err_expected[err_key(exp_double?ERR_SLC_TAG_UE : ERR_SLC_TAG_CE, pass.addr)]++;

    // Allocation within the group's mask, unlocked
    allowed   = p2_group_mask & ~p2_lock;
    free_ways = '0;
    for (int w = 0; w < SLC_WAYS; w++) free_ways[w] = allowed[w] && !way_valid(set, w);
    if (p2_alloc_avail !== (allowed != '0))
      $fatal(1, "tb_th_slc: alloc avail %b with allowed %h", p2_alloc_avail, allowed);
    if (p2_group_mask == '0) empty_group_passes++;
    if (exp_hit && !p2_group_mask[hit_way]) hits_outside_mask++;
    exp_way = 0;
    if (allowed == '0) begin
      masked_out++;
    end else if (free_ways != '0) begin
      for (int w = SLC_WAYS - 1; w >= 0; w--) if (free_ways[w]) exp_way = w;
    end else begin
      exp_way = plru_victim(plru_model[set], allowed);
      plru_picks++;
    end
    if (allowed != '0 && p2_alloc_way !== way_t'(exp_way))
      $fatal(
          1,
          "tb_th_slc: set %0d alloc way %0d, model %0d (allowed %h plru %h)",
          set,
          p2_alloc_way,
          exp_way,
          allowed,
          plru_model[set]
      );
    exp_victim = (allowed != '0) && !exp_hit && way_valid(set, exp_way);
    if (p2_victim_valid !== exp_victim)
      $fatal(1, "tb_th_slc: victim valid %b, model %b", p2_victim_valid, exp_victim);
    if (exp_victim) begin
      if (p2_victim_dirty !== way_dirty(
              set, exp_way
          ) || p2_victim_addr !== line_of(
              model[set][exp_way].tag, set
          ))
        $fatal(1, "tb_th_slc: victim of set %0d way %0d differs", set, exp_way);
      victims++;
      if (way_dirty(set, exp_way)) dirty_victims++;
    end

    // SF victim copy, registered into P3
    pass.exp_sfv_hit   = 1'b0;
    pass.exp_sfv_way   = '0;
    pass.exp_sfv_dirty = 1'b0;
    if (pass.sfv_valid) begin
      for (int w = 0; w < SLC_WAYS; w++) begin
        if (way_valid(set, w) && model[set][w].tag == p2_sfv_addr[LINE_ADDR_W-1:SET_W]) begin
          pass.exp_sfv_hit   = 1'b1;
          pass.exp_sfv_way   = way_t'(w);
          pass.exp_sfv_dirty = way_dirty(set, w);
        end
      end
    end

    // Decision
    pass.commit        = 1'b1;
    pass.fill          = 1'b0;
    pass.set_dirty     = 1'b0;
    pass.invalidate    = 1'b0;
    pass.touch         = 1'b0;
    pass.scrub         = 1'b0;
    pass.sfv_set_dirty = 1'b0;
    pass.way           = '0;
    pass.dirty         = 1'b0;
    if ((exp_single || exp_double) && $urandom_range(3) != 0) begin
      pass.scrub = 1'b1;
      scrubs++;
    end else if (exp_hit) begin
      pass.way = way_t'(hit_way);
      case ($urandom_range(
          5
      ))
        0, 1:    pass.touch = 1'b1;
        2: begin
          pass.touch     = 1'b1;
          pass.set_dirty = 1'b1;
        end
        3:       pass.invalidate = 1'b1;
        default: ;
      endcase
    end else if (allowed != '0 && $urandom_range(9) < 7) begin
      pass.way   = way_t'(exp_way);
      pass.fill  = 1'b1;
      pass.touch = $urandom_range(3) != 0;
      pass.dirty = $urandom_range(1) == 1;
      fills++;
    end
    if (pass.exp_sfv_hit && !pass.scrub && $urandom_range(
            1
        ) == 0 && !((pass.fill || pass.invalidate) && pass.way == pass.exp_sfv_way)) begin
      pass.sfv_set_dirty = 1'b1;
      sfv_dirty_sets++;
    end
    if ($urandom_range(9) == 0) pass.commit = 1'b0;

    // No tag writes under queue pressure, so no bank block stops a launch
    if (queue_press) pass.commit = 1'b0;
  endtask

  // Model update for the row that the pass in P3 commits at the next edge
  function automatic logic pass_writes(const ref pass_t pass);
    return pass.commit && (pass.fill || pass.set_dirty || pass.invalidate || pass.touch ||
                           pass.scrub || pass.sfv_set_dirty);
  endfunction

  task automatic apply_p3(const ref pass_t pass);
    set_t set;
    set = pass.addr[SET_W-1:0];
    if (!pass_writes(pass)) return;
    for (int w = 0; w < SLC_WAYS; w++) begin
      if (flips[set][w] >= 2) model[set][w] = '0;
      flips[set][w] = 0;
    end
    if (pass.sfv_set_dirty) model[set][pass.exp_sfv_way].dirty = 1'b1;
    if (pass.invalidate) model[set][pass.way] = '0;
    if (pass.fill)
      model[set][pass.way] = '{
          tag: pass.addr[LINE_ADDR_W-1:SET_W],
          valid: 1'b1,
          dirty: pass.dirty
      };
    if (pass.set_dirty) model[set][pass.way].dirty = 1'b1;
    if (pass.touch) plru_model[set] = plru_update(plru_model[set], int'(pass.way));
  endtask

  // ---------------------------------------------------------------------------
  // Data command generation and checking
  // ---------------------------------------------------------------------------

  // Consecutive indices fall in consecutive banks
  function automatic set_t data_set(int index);
    return pool_set[(index%TAG_BANKS)*SETS_PER_BANK+(index/TAG_BANKS)%SETS_PER_BANK];
  endfunction

  function automatic int free_slot(const ref logic busy[], input int size);
    int start;
    start = $urandom_range(size - 1);
    for (int i = 0; i < size; i++) begin
      if (!busy[(start+i)%size]) return (start + i) % size;
    end
    return -1;
  endfunction

  // Builds a command and applies it to the model in issue order
  // A scheduler command names an arbitrary line made from its fields. A P3
  // command names the line its way held when the pass read the row.
  function automatic line_addr_t sched_line(slc_data_cmd_t c);
    return {tag_t'({c.trk, c.wb, c.way} * 32'h9E37), c.set[SET_W-1:0]};
  endfunction

  assign sched_data_addr = sched_line(sched_data_cmd);

  function automatic logic make_command(output slc_data_cmd_t cmd, input logic force_write,
                                        input logic force_read, input set_t set, input int way,
                                        input logic at_p3 = 1'b0, input line_addr_t p3_line = '0);
    int        trk;
    int        wb;
    read_exp_t expected;
    logic      write;

    cmd   = '0;
    write = force_write || (!force_read && ($urandom_range(2) == 0 || !data_written[set][way]));
    if (!write && !data_written[set][way]) return 1'b0;
    trk = free_slot(trk_busy, TRACKERS);
    if (trk < 0) return 1'b0;
    cmd.write = write;
    cmd.set   = 11'(set);
    cmd.way   = way_t'(way);
    cmd.trk   = trk_idx_t'(trk);
    if (write) begin
      trk_busy[trk]    = 1'b1;
      dbuf_data[trk]   = random_line();
      dbuf_poison[trk] = '0;
      if ($urandom_range(7) == 0) begin
        dbuf_poison[trk][$urandom_range(WORDS_PER_LINE-1)] = 1'b1;
        stored_poison++;
      end
      data_model[set][way]   = dbuf_data[trk];
      poison_model[set][way] = dbuf_poison[trk];
      data_written[set][way] = 1'b1;
      for (int w = 0; w < WORDS_PER_LINE; w++) data_flips[set][way][w] = 0;
      done_queue.push_back(trk_idx_t'(trk));
      data_writes++;
    end else begin
      cmd.to_wb = $urandom_range(3) == 0;
      if (cmd.to_wb) begin
        wb = free_slot(wb_busy, WB_SLOTS);
        if (wb < 0) return 1'b0;
        wb_busy[wb] = 1'b1;
        cmd.wb      = wb_idx_t'(wb);
        cmd.trk     = '0;
      end else begin
        trk_busy[trk] = 1'b1;
      end
      expected.to_wb        = cmd.to_wb;
      expected.trk          = cmd.trk;
      expected.wb           = cmd.wb;
      expected.data         = data_model[set][way];
      expected.poison       = poison_model[set][way];
      expected.data_unknown = '0;
      expected.set          = set;
      expected.way          = way_t'(way);
      expected.line         = at_p3 ? p3_line : sched_line(cmd);
      expected.err          = 1'b0;
      expected.err_double   = 1'b0;
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        if (data_flips[set][way][w] == 1) expected.err = 1'b1;
        if (data_flips[set][way][w] >= 2) begin
          expected.err             = 1'b1;
          expected.err_double      = 1'b1;
          expected.poison[w]       = 1'b1;
          expected.data_unknown[w] = 1'b1;
        end
      end
      if (expected.err && at_p3) p3_read_errors++;
      if (expected.err)
        err_expected[err_key(
            expected.err_double?ERR_SLC_DATA_UE : ERR_SLC_DATA_CE,
            expected.line
        )]++;
      read_queue.push_back(expected);
      data_reads++;
    end
    return 1'b1;
  endfunction

  task automatic check_data_outputs();
    read_exp_t expected;
    trk_idx_t  trk;
    if (rd_valid) begin
      if (read_queue.size() == 0) $fatal(1, "tb_th_slc: unexpected read data");
      expected = read_queue.pop_front();
      if (rd_to_wb !== expected.to_wb || (expected.to_wb ? rd_wb !== expected.wb : rd_trk !== expected.trk))
        $fatal(
            1,
            "tb_th_slc: read destination %b %0d %0d, model %b %0d %0d",
            rd_to_wb,
            rd_trk,
            rd_wb,
            expected.to_wb,
            expected.trk,
            expected.wb
        );
      if (rd_poison !== expected.poison)
        $fatal(
            1,
            "tb_th_slc: read of set %0d way %0d poison %b, model %b",
            expected.set,
            expected.way,
            rd_poison,
            expected.poison
        );
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        if (!expected.data_unknown[w] &&
            rd_data[w*WORD_BITS+:WORD_BITS] !== expected.data[w*WORD_BITS+:WORD_BITS])
          $fatal(
              1,
              "tb_th_slc: read of set %0d way %0d word %0d %h, model %h",
              expected.set,
              expected.way,
              w,
              rd_data[w*WORD_BITS+:WORD_BITS],
              expected.data[w*WORD_BITS+:WORD_BITS]
          );
      end
      if (expected.to_wb) wb_busy[expected.wb] = 1'b0;
      else trk_busy[expected.trk] = 1'b0;
    end
    if (wr_done_valid) begin
      if (done_queue.size() == 0) $fatal(1, "tb_th_slc: unexpected write done");
      trk = done_queue.pop_front();
      if (wr_done_trk !== trk) $fatal(1, "tb_th_slc: write done %0d, model %0d", wr_done_trk, trk);
      trk_busy[trk] = 1'b0;
    end
    if (err.valid) err_seen[err_key(err.code, err.addr)]++;
    if (err_data.valid) err_seen[err_key(err_data.code, err_data.addr)]++;
  endtask

  // ---------------------------------------------------------------------------
  // One clock cycle, driven at the falling edge
  // ---------------------------------------------------------------------------

  task automatic step(input logic allow_launch);
    logic          [TAG_BANKS-1:0] exp_block;
    logic          [TAG_BANKS-1:0] bank_read;
    line_addr_t                    addr;
    slc_data_cmd_t                 cmd;
    set_t                          set;
    tag_t                          p3_tags       [SLC_WAYS];
    int                            p3_data_way;

    @(negedge clk);
    stage3 = stage2;
    stage2 = stage1;
    stage1 = launch;
    launch = empty_pass();

    dbuf_drive();

    check_data_outputs();

    for (int b = 0; b < TAG_BANKS; b++) begin
      if (wbuf_valid[b] !== wbuf_model_valid[b] ||
          (wbuf_model_valid[b] && wbuf_addr[b] !== line_addr_t'(wbuf_model_set[b])))
        $fatal(
            1,
            "tb_th_slc: bank %0d write buffer %b, model %b",
            b,
            wbuf_valid[b],
            wbuf_model_valid[b]
        );
      exp_block[b] = wbuf_model_valid[b] && spare_model_valid && (spare_model_set[1:0] == 2'(b)) &&
          stage3.valid && (stage3.addr[1:0] == 2'(b));
    end
    if (wbuf_spare_valid !== spare_model_valid ||
        (spare_model_valid && wbuf_spare_addr !== line_addr_t'(spare_model_set)))
      $fatal(1, "tb_th_slc: spare row %b, model %b", wbuf_spare_valid, spare_model_valid);
    if (p0_bank_block !== exp_block)
      $fatal(1, "tb_th_slc: bank block %b, model %b", p0_bank_block, exp_block);
    if (sched_data_ready !== !p0_data_block)
      $fatal(1, "tb_th_slc: scheduler ready and data block disagree");
    if (queue_press && p0_data_block && stage1.valid && stage2.valid) press_blocks++;

    // P3
    if (p3_sfv_hit !== (stage3.valid && stage3.exp_sfv_hit) ||
        (stage3.exp_sfv_hit && (p3_sfv_way !== stage3.exp_sfv_way ||
                                p3_sfv_dirty !== stage3.exp_sfv_dirty)))
      $fatal(
          1,
          "tb_th_slc: SF victim copy %b way %0d dirty %b, model %b %0d %b",
          p3_sfv_hit,
          p3_sfv_way,
          p3_sfv_dirty,
          stage3.exp_sfv_hit,
          stage3.exp_sfv_way,
          stage3.exp_sfv_dirty
      );
    if (stage3.valid && stage3.exp_sfv_hit) sfv_hits++;
    p3_valid         = stage3.valid && stage3.commit;
    p3_fill          = stage3.fill;
    p3_set_dirty     = stage3.set_dirty;
    p3_invalidate    = stage3.invalidate;
    p3_touch         = stage3.touch;
    p3_scrub         = stage3.scrub;
    p3_way           = stage3.way;
    p3_dirty         = stage3.dirty;
    p3_sfv_set_dirty = stage3.sfv_set_dirty;
    set              = stage3.addr[SET_W-1:0];
    for (int w = 0; w < SLC_WAYS; w++) p3_tags[w] = (flips[set][w] >= 2) ? '0 : model[set][w].tag;
    if (stage3.valid) apply_p3(stage3);

    // Data commands: P3 first, then the scheduler
    p3_data_valid    = 1'b0;
    p3_data_cmd      = slc_data_cmd_t'({$urandom(), $urandom()});
    sched_data_valid = 1'b0;
    sched_data_cmd   = slc_data_cmd_t'({$urandom(), $urandom()});
    if (stage3.valid && (queue_press || (data_traffic && $urandom_range(1) == 0))) begin
      p3_data_way = queue_press ? $urandom_range(PRESS_WAYS - 1) : $urandom_range(SLC_WAYS - 1);
      if (make_command(cmd, 1'b0, 1'b0, set, p3_data_way, 1'b1,
                       line_of(p3_tags[p3_data_way], set))) begin
        p3_data_valid = 1'b1;
        p3_data_cmd   = cmd;
      end
    end
    if (fill_next < DATA_SETS * SLC_WAYS) begin
      set = data_set(fill_next / SLC_WAYS);
      if (!sched_data_ready) $fatal(1, "tb_th_slc: queue not ready for the fill");
      if (make_command(cmd, 1'b1, 1'b0, set, fill_next % SLC_WAYS)) begin
        sched_data_valid = 1'b1;
        sched_data_cmd   = cmd;
        fill_next++;
      end
    end else if (read_stream && stream_reads > 0) begin
      // one read per cycle, banks in rotation
      set = data_set(stream_reads % DATA_SETS);
      if (sched_data_ready && make_command(
              cmd, 1'b0, 1'b1, set, $urandom_range(SLC_WAYS - 1)
          )) begin
        sched_data_valid = 1'b1;
        sched_data_cmd   = cmd;
        stream_reads--;
      end else if (!sched_data_ready) begin
        $fatal(1, "tb_th_slc: read stream stalled by the queue");
      end
    end else if (queue_press) begin
      // write a line, then read it straight back
      if (!sched_data_ready) begin
        data_blocks++;
      end else if (press_read_back) begin
        if (make_command(cmd, 1'b0, 1'b1, press_set, press_way)) begin
          sched_data_valid = 1'b1;
          sched_data_cmd   = cmd;
          press_read_back  = 1'b0;
        end
      end else begin
        press_set = data_set($urandom_range(DATA_SETS - 1));
        press_way = $urandom_range(PRESS_WAYS - 1);
        if (make_command(cmd, 1'b1, 1'b0, press_set, press_way)) begin
          sched_data_valid = 1'b1;
          sched_data_cmd   = cmd;
          press_read_back  = 1'b1;
        end
      end
    end else if (data_traffic && $urandom_range(2) != 0) begin
      set = data_set($urandom_range(DATA_SETS - 1));
      if (!sched_data_ready) begin
        // held but not taken, so it never reaches the model
        sched_data_valid   = $urandom_range(1) == 0;
        sched_data_cmd     = '0;
        sched_data_cmd.set = 11'(set);
        data_blocks++;
      end else if (make_command(cmd, 1'b0, 1'b0, set, $urandom_range(SLC_WAYS - 1))) begin
        sched_data_valid = 1'b1;
        sched_data_cmd   = cmd;
      end
    end

    // P1: locked ways and partition group, and the group's mask as the unit
    // registers it
    p1_lock   = '0;
    p1_pgroup = pgroup_t'($urandom());
    if (stage1.valid) begin
      case ($urandom_range(
          9
      ))
        0:       p1_lock = '1;
        1, 2:    p1_lock = way_mask_t'($urandom()) | way_mask_t'($urandom());
        3, 4, 5: p1_lock = way_mask_t'($urandom()) & way_mask_t'($urandom());
        default: p1_lock = '0;
      endcase
      stage1.lock       = p1_lock;
      stage1.group_mask = cfg.part_mask[p1_pgroup];
    end

    // P2
    p2_lock       = stage2.lock;
    p2_group_mask = stage2.group_mask;
    p2_sfv_valid  = 1'b0;
    p2_sfv_addr   = line_addr_t'({$urandom(), $urandom()});
    if (stage2.valid) begin
      if ($urandom_range(2) == 0) begin
        set              = stage2.addr[SET_W-1:0];
        stage2.sfv_valid = 1'b1;
        p2_sfv_valid     = 1'b1;
        if ($urandom_range(2) != 0) begin
          p2_sfv_addr = line_of(model[set][$urandom_range(SLC_WAYS-1)].tag, set);
        end else begin
          p2_sfv_addr = line_of(tag_t'($urandom_range(POOL_TAGS - 1) * 977 + 3), set);
        end
      end
    end
    #1;
    if (stage2.valid) check_p2(stage2);
    if (dbuf_rd_valid && window_pair()) pair_issues++;
    dbuf_advance();

    // P0
    p0_valid         = 1'b0;
    p0_addr          = line_addr_t'({$urandom(), $urandom()});
    if (allow_launch && tag_traffic && !p0_data_block) begin
      addr = line_of(tag_t'($urandom_range(POOL_TAGS - 1) * 977 + 3),
                     queue_press ? data_set($urandom_range(DATA_SETS - 1)) :
                                   pool_set[$urandom_range(POOL_SETS-1)]);
      if (!set_busy(addr[SET_W-1:0]) && !p0_bank_block[addr[1:0]]) begin
        launch.valid = 1'b1;
        launch.addr  = addr;
        p0_valid     = 1'b1;
        p0_addr      = addr;
      end
    end

    // Write buffer model at the coming edge
    bank_read = '0;
    if (p0_valid) bank_read[p0_addr[1:0]] = 1'b1;
    // Each bank writes one buffered row when it is not read. A bank holds
    // at most two rows, the second in the shared spare.
    for (int b = 0; b < TAG_BANKS; b++) begin
      if (bank_read[b]) continue;
      if (spare_model_valid && spare_model_set[1:0] == 2'(b)) spare_model_valid = 1'b0;
      else if (wbuf_model_valid[b]) wbuf_model_valid[b] = 1'b0;
    end
    if (stage3.valid && pass_writes(stage3)) begin
      if (!wbuf_model_valid[stage3.addr[1:0]]) begin
        wbuf_model_valid[stage3.addr[1:0]] = 1'b1;
        wbuf_model_set[stage3.addr[1:0]]   = stage3.addr[SET_W-1:0];
      end else if (!spare_model_valid) begin
        spare_model_valid = 1'b1;
        spare_model_set   = stage3.addr[SET_W-1:0];
      end else begin
        $fatal(1, "tb_th_slc: commit to bank %0d with a full write buffer", stage3.addr[1:0]);
      end
    end
  endtask

  // Line buffer read port B answers two cycles after the request
  task automatic dbuf_advance();
    dbuf_late        = dbuf_pending;
    dbuf_late_trk    = dbuf_pending_trk;
    dbuf_pending     = dbuf_rd_valid;
    dbuf_pending_trk = dbuf_rd_trk;
  endtask

  task automatic dbuf_drive();
    if (dbuf_late) begin
      dbuf_rd_data   = dbuf_data[int'(dbuf_late_trk)];
      dbuf_rd_poison = dbuf_poison[int'(dbuf_late_trk)];
    end else begin
      dbuf_rd_data   = random_line();
      dbuf_rd_poison = line_poison_t'($urandom());
    end
  endtask

  // A read and a write issued in one cycle
  function automatic logic window_pair();
    return u_dut.u_data.window_issue == 2'b11;
  endfunction

  task automatic drain_all();
    int unsigned guard;
    logic        saved_tag;
    logic        saved_data;
    saved_tag    = tag_traffic;
    saved_data   = data_traffic;
    tag_traffic  = 1'b0;
    data_traffic = 1'b0;
    guard        = 0;
    while (stage1.valid || stage2.valid || stage3.valid || launch.valid ||
           wbuf_model_valid[0] || wbuf_model_valid[1] || wbuf_model_valid[2] ||
           wbuf_model_valid[3] || spare_model_valid || read_queue.size() != 0 || done_queue.size() != 0) begin
      step(1'b0);
      guard++;
      if (guard > 200) $fatal(1, "tb_th_slc: pipeline did not drain");
    end
    step(1'b0);
    step(1'b0);
    tag_traffic  = saved_tag;
    data_traffic = saved_data;
  endtask

  task automatic compare_errors(string phase);
    foreach (err_expected[key]) begin
      if (!err_seen.exists(key) || err_seen[key] != err_expected[key])
        $fatal(
            1,
            "tb_th_slc: %s error %s expected %0d times, seen %0d",
            phase,
            key,
            err_expected[key],
            err_seen.exists(
                key
            ) ? err_seen[key] : 0
        );
    end
    foreach (err_seen[key]) begin
      if (!err_expected.exists(key))
        $fatal(1, "tb_th_slc: %s unexpected error event %s", phase, key);
    end
    err_expected.delete();
    err_seen.delete();
  endtask

  task automatic clear_models();
    for (int s = 0; s < SETS; s++) begin
      plru_model[s] = '0;
      for (int w = 0; w < SLC_WAYS; w++) begin
        model[s][w]        = '0;
        flips[s][w]        = 0;
        data_written[s][w] = 1'b0;
      end
    end
    for (int b = 0; b < TAG_BANKS; b++) wbuf_model_valid[b] = 1'b0;
    spare_model_valid = 1'b0;
    trk_busy = new[TRACKERS];
    wb_busy  = new[WB_SLOTS];
    for (int t = 0; t < TRACKERS; t++) trk_busy[t] = 1'b0;
    for (int t = 0; t < WB_SLOTS; t++) wb_busy[t] = 1'b0;
    read_queue.delete();
    done_queue.delete();
    stage1       = empty_pass();
    stage2       = empty_pass();
    stage3       = empty_pass();
    launch       = empty_pass();
    dbuf_pending = 1'b0;
    dbuf_late    = 1'b0;
  endtask

  // Returns in the first cycle with init done, before its falling edge
  task automatic wait_init(int unsigned expected_cycles);
    int unsigned waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > expected_cycles + 4) $fatal(1, "tb_th_slc: init sweep did not finish");
    end
    if (waited < expected_cycles)
      $fatal(
          1, "tb_th_slc: init done after %0d cycles, %0d rows per bank", waited, expected_cycles
      );
  endtask

  task automatic inject_tag_errors(int unsigned count);
    set_t set;
    int   way;
    int   first;
    int   second;
    for (int i = 0; i < count; i++) begin
      set = pool_set[$urandom_range(POOL_SETS-1)];
      if ($urandom_range(3) == 0) begin
        // PLRU bits carry no code, so the flip silently moves the victim
        first = $urandom_range(SLC_WAYS - 2);
        flip_tag_bit(set, PLRU_BASE + first);
        plru_model[set][first] = ~plru_model[set][first];
        continue;
      end
      way = $urandom_range(SLC_WAYS - 1);
      if (flips[set][way] != 0) continue;
      first = $urandom_range(ENTRY_W - 1);
      flip_tag_bit(set, way * ENTRY_W + first);
      flips[set][way] = 1;
      if ($urandom_range(2) == 0) begin
        second = (first + 1 + $urandom_range(ENTRY_W - 2)) % ENTRY_W;
        flip_tag_bit(set, way * ENTRY_W + second);
        flips[set][way] = 2;
        tag_double++;
      end else begin
        tag_single++;
      end
    end
  endtask

  task automatic inject_data_errors(int unsigned count);
    set_t set;
    int   way;
    int   word;
    int   first;
    int   second;
    for (int i = 0; i < count; i++) begin
      set  = data_set($urandom_range(DATA_SETS - 1));
      way  = $urandom_range(SLC_WAYS - 1);
      word = $urandom_range(WORDS_PER_LINE - 1);
      if (!data_written[set][way] || data_flips[set][way][word] != 0) continue;
      // one in four flips hits the poison bit
      first = ($urandom_range(3) == 0) ? WORD_BITS : $urandom_range(DWORD_W - 1);
      if (first == WORD_BITS) poison_flips++;
      flip_data_bit(set, way, word, first);
      data_flips[set][way][word] = 1;
      if ($urandom_range(2) == 0) begin
        second = (first + 1 + $urandom_range(DWORD_W - 2)) % DWORD_W;
        flip_data_bit(set, way, word, second);
        data_flips[set][way][word] = 2;
        data_ue++;
      end else begin
        data_ce++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Directed data ordering cases
  // ---------------------------------------------------------------------------

  // A P3 read and a scheduler write of the same way in one cycle: the read
  // returns the old line. Then a write followed at once by a read of the same
  // way returns the new line.
  task automatic same_way_order();
    slc_data_cmd_t cmd;
    set_t          set;
    int            way;
    int            guard;
    set = data_set(0);
    way = 5;
    if (!data_written[set][way]) $fatal(1, "tb_th_slc: ordering line not written");

    // launch a pass so that P3 may carry a command
    @(negedge clk);
    if (p0_bank_block != '0 || p0_data_block)
      $fatal(1, "tb_th_slc: not idle for the ordering case");
    p2_sfv_valid = 1'b0;
    p1_lock      = '0;
    p0_valid     = 1'b1;
    p0_addr      = line_of(tag_t'(7), set);
    @(negedge clk);
    p0_valid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (!make_command(cmd, 1'b0, 1'b1, set, way, 1'b1, line_of(model[set][way].tag, set)))
      $fatal(1, "tb_th_slc: no tracker for the read");
    p3_valid      = 1'b0;
    p3_data_valid = 1'b1;
    p3_data_cmd   = cmd;
    if (!make_command(cmd, 1'b1, 1'b0, set, way)) $fatal(1, "tb_th_slc: no tracker for the write");
    if (!sched_data_ready) $fatal(1, "tb_th_slc: queue not ready when idle");
    sched_data_valid = 1'b1;
    sched_data_cmd   = cmd;
    #1;
    dbuf_advance();
    @(negedge clk);
    p3_data_valid    = 1'b0;
    sched_data_valid = 1'b0;

    // read latency from an idle queue is three cycles
    guard = 0;
    while (read_queue.size() != 0 || done_queue.size() != 0) begin
      dbuf_drive();
      if (guard == 2 && !rd_valid) $fatal(1, "tb_th_slc: P3 read took more than three cycles");
      check_data_outputs();
      #1;
      dbuf_advance();
      if (guard == 0 && dbuf_pending)
        $fatal(1, "tb_th_slc: write issued beside a read of its own bank");
      @(negedge clk);
      guard++;
      if (guard > 20) $fatal(1, "tb_th_slc: ordering case did not finish");
    end

    // write then read at once, through the scheduler
    if (!make_command(cmd, 1'b1, 1'b0, set, way)) $fatal(1, "tb_th_slc: no tracker for the write");
    sched_data_valid = 1'b1;
    sched_data_cmd   = cmd;
    #1;
    dbuf_advance();
    @(negedge clk);
    dbuf_drive();
    if (!make_command(cmd, 1'b0, 1'b1, set, way)) $fatal(1, "tb_th_slc: no tracker for the read");
    sched_data_cmd = cmd;
    #1;
    dbuf_advance();
    @(negedge clk);
    sched_data_valid = 1'b0;
    guard            = 0;
    while (read_queue.size() != 0 || done_queue.size() != 0) begin
      dbuf_drive();
      check_data_outputs();
      #1;
      dbuf_advance();
      @(negedge clk);
      guard++;
      if (guard > 20) $fatal(1, "tb_th_slc: ordering case did not finish");
    end
  endtask

  // Tag and data error events in the same cycles, twice in a row: passes to
  // two sets with flipped tag bits beside reads of two lines with flipped
  // data bits. Every event must reach the port.
  task automatic error_collision();
    slc_data_cmd_t cmd;
    set_t          tag_set  [2];
    set_t          line_set [2];
    int            way      [2];
    int            tag_way  [2];
    err_code_e     tag_code;

    for (int i = 0; i < 2; i++) begin
      tag_set[i]  = pool_set[8+i];
      line_set[i] = data_set(i);
      way[i]      = 9 + i;
      tag_way[i]  = -1;
      for (int w = SLC_WAYS - 1; w >= 0; w--) if (flips[tag_set[i]][w] == 0) tag_way[i] = w;
      if (tag_way[i] < 0 || !data_written[line_set[i]][way[i]])
        $fatal(1, "tb_th_slc: collision case needs a clean entry and a written line");
      for (int w = 0; w < WORDS_PER_LINE; w++)
      if (data_flips[line_set[i]][way[i]][w] != 0)
        $fatal(1, "tb_th_slc: collision line already has a flip");
      flip_tag_bit(tag_set[i], tag_way[i] * ENTRY_W + 2);
      flips[tag_set[i]][tag_way[i]] = 1;
      tag_single++;
      flip_data_bit(line_set[i], way[i], 4, 10);
      data_flips[line_set[i]][way[i]][4] = 1;
      if (i == 1) begin
        flip_data_bit(line_set[i], way[i], 4, 20);
        data_flips[line_set[i]][way[i]][4] = 2;
      end
    end

    p2_sfv_valid = 1'b0;
    p1_lock      = '0;
    for (int c = 0; c < 10; c++) begin
      @(negedge clk);
      check_data_outputs();
      p0_valid         = 1'b0;
      sched_data_valid = 1'b0;
      if (c < 2) begin
        if (p0_bank_block != '0 || !sched_data_ready)
          $fatal(1, "tb_th_slc: collision case not idle");
        p0_valid = 1'b1;
        p0_addr  = line_of(tag_t'(11), tag_set[c]);
        tag_code = ERR_SLC_TAG_CE;
        for (int w = 0; w < SLC_WAYS; w++) if (flips[tag_set[c]][w] >= 2) tag_code = ERR_SLC_TAG_UE;
        err_expected[err_key(tag_code, p0_addr)]++;
        if (!make_command(cmd, 1'b0, 1'b1, line_set[c], way[c]))
          $fatal(1, "tb_th_slc: no tracker for the collision read");
        sched_data_valid = 1'b1;
        sched_data_cmd   = cmd;
      end
    end
    if (read_queue.size() != 0) $fatal(1, "tb_th_slc: collision reads did not return");
  endtask

  // A run of tag error passes meets data errors returning back to back. Tag
  // errors leave on o_err two cycles after launch and data errors on o_err_data
  // with their read data, so both lanes are compared every cycle and must
  // report together in the cycles where they meet.
  task automatic error_queue_fill();
    slc_data_cmd_t cmd;
    set_t          tag_set;
    set_t          line_set;
    int            tag_way;
    int            line_way;
    int            word;
    err_evt_t      tag_event   [QUEUE_TAG_PASSES];
    err_evt_t      tag_pipe    [2];
    err_evt_t      launched;
    err_evt_t      expected;
    err_evt_t      expected_data;
    int            both_lanes;
    int            read_start;

    // Tag rows of the passes
    for (int i = 0; i < QUEUE_TAG_PASSES; i++) begin
      tag_set = data_set(i);
      tag_way = -1;
      for (int w = SLC_WAYS - 1; w >= 0; w--) if (flips[tag_set][w] == 0) tag_way = w;
      if (tag_way < 0) $fatal(1, "tb_th_slc: error queue case needs a clean tag entry");
      flip_tag_bit(tag_set, tag_way * ENTRY_W + 1 + i);
      flips[tag_set][tag_way] = 1;
      tag_single++;
      tag_event[i]       = '0;
      tag_event[i].valid = 1'b1;
      tag_event[i].code  = ERR_SLC_TAG_CE;
      tag_event[i].addr  = line_of(tag_t'(13), tag_set);
      for (int w = 0; w < SLC_WAYS; w++)
      if (flips[tag_set][w] >= 2) tag_event[i].code = ERR_SLC_TAG_UE;
    end

    // Data lines, one per bank in turn, two of them uncorrectable
    line_way = 12;
    for (int i = 0; i < QUEUE_READS; i++) begin
      line_set = data_set(i);
      word     = i % WORDS_PER_LINE;
      if (!data_written[line_set][line_way])
        $fatal(1, "tb_th_slc: error queue case needs a written line");
      for (int w = 0; w < WORDS_PER_LINE; w++)
      if (data_flips[line_set][line_way][w] != 0)
        $fatal(1, "tb_th_slc: error queue line already has a flip");
      flip_data_bit(line_set, line_way, word, 3 + i);
      data_flips[line_set][line_way][word] = 1;
      if (i == 3 || i == 6) begin
        flip_data_bit(line_set, line_way, word, 30 + i);
        data_flips[line_set][line_way][word] = 2;
        data_ue++;
      end else begin
        data_ce++;
      end
    end

    // Reads return two cycles after issue and a pass reaches P2 two cycles
    // after launch, so the queue is full when the last tag pass leaves P2.
    read_start       = QUEUE_TAG_PASSES - ERR_QUEUE_DEPTH;
    tag_pipe[0]      = '0;
    tag_pipe[1]      = '0;
    both_lanes       = 0;
    p2_sfv_valid     = 1'b0;
    p1_lock          = '0;
    p3_valid         = 1'b0;
    p3_data_valid    = 1'b0;
    dbuf_pending     = 1'b0;
    dbuf_late        = 1'b0;
    for (int c = 0; c < QUEUE_TAG_PASSES + QUEUE_READS + ERR_QUEUE_DEPTH + 6; c++) begin
      @(negedge clk);

      // Tag lane two cycles after launch, data lane with the read data
      expected      = tag_pipe[1];
      expected_data = '0;
      if (rd_valid && read_queue.size() != 0 && read_queue[0].err) begin
        expected_data.valid = 1'b1;
        expected_data.code  = read_queue[0].err_double ? ERR_SLC_DATA_UE : ERR_SLC_DATA_CE;
        expected_data.addr  = read_queue[0].line;
      end
      if (err.valid !== expected.valid || (expected.valid && err !== expected))
        $fatal(1, "tb_th_slc: cycle %0d of the error lane case, tag event %b code %0d addr %h, model %b %0d %h",
               c, err.valid, err.code, err.addr, expected.valid, expected.code, expected.addr);
      if (err_data.valid !== expected_data.valid
          || (expected_data.valid && err_data !== expected_data))
        $fatal(1, "tb_th_slc: cycle %0d of the error lane case, data event %b code %0d addr %h, model %b %0d %h",
               c, err_data.valid, err_data.code, err_data.addr, expected_data.valid,
               expected_data.code, expected_data.addr);
      if (expected.valid && expected_data.valid) both_lanes++;
      check_data_outputs();

      // Tag passes, back to back with no commit
      launched = '0;
      p0_valid = 1'b0;
      p0_addr  = line_addr_t'({$urandom(), $urandom()});
      if (c < QUEUE_TAG_PASSES) begin
        if (p0_bank_block != '0 || p0_data_block)
          $fatal(1, "tb_th_slc: error queue case not idle");
        p0_valid = 1'b1;
        p0_addr  = tag_event[c].addr;
        launched = tag_event[c];
        err_expected[err_key(launched.code, launched.addr)]++;
      end
      tag_pipe[1] = tag_pipe[0];
      tag_pipe[0] = launched;

      // Reads of the flipped lines, back to back
      sched_data_valid = 1'b0;
      sched_data_cmd   = slc_data_cmd_t'({$urandom(), $urandom()});
      if (c >= read_start && c < read_start + QUEUE_READS) begin
        if (!sched_data_ready) $fatal(1, "tb_th_slc: error queue reads stalled");
        if (!make_command(cmd, 1'b0, 1'b1, data_set(c - read_start), line_way))
          $fatal(1, "tb_th_slc: no tracker for the error queue read");
        sched_data_valid = 1'b1;
        sched_data_cmd   = cmd;
      end
    end
    p0_valid         = 1'b0;
    sched_data_valid = 1'b0;

    if (read_queue.size() != 0) $fatal(1, "tb_th_slc: error lane case did not drain");
    if (both_lanes < 2)
      $fatal(1, "tb_th_slc: tag and data errors met in only %0d cycles of the lane case", both_lanes);
  endtask

  // Masks change under traffic, between passes: group 1 empties, the others
  // move to new ways. Allocation must follow the mask of the pass's group at
  // P2, a group with an empty mask never allocates, and lines cached under
  // the old masks keep hitting from every group.
  task automatic partition_change();
    int unsigned empty_before;
    int unsigned outside_before;
    empty_before   = empty_group_passes;
    outside_before = hits_outside_mask;
    for (int i = 0; i < 8000; i++) begin
      // masks change at a clock edge, as th_regs drives them
      if (i == 0 || i == 4000) begin
        @(posedge clk);
        #1;
      end
      if (i == 0) begin
        cfg.part_mask[1] = '0;
        cfg.part_mask[2] = 16'h00F0;
        cfg.part_mask[3] = 16'hF000;
      end
      if (i == 4000) begin
        cfg.part_mask[1] = 16'h0003;
        cfg.part_mask[2] = '0;
        cfg.part_mask[3] = 16'h0F00;
      end
      step($urandom_range(7) != 0);
    end
    drain_all();
    compare_errors("partition change");
    if (empty_group_passes - empty_before < 1000 || hits_outside_mask - outside_before < 100)
      $fatal(1, "tb_th_slc: partition change saw %0d empty-group passes and %0d hits outside the mask",
             empty_group_passes - empty_before, hits_outside_mask - outside_before);
    cfg.part_mask[0] = '1;
    for (int g = 1; g < NUM_PGROUPS; g++) cfg.part_mask[g] = way_mask_t'($urandom()) | (1 << g);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned start_cycle;
    int unsigned stream_cycles;

    rst_n            = 1'b0;
    cfg              = '0;
    p0_valid         = 1'b0;
    p0_addr          = '0;
    p1_lock          = '0;
    p1_pgroup        = '0;
    p2_lock          = '0;
    p2_group_mask    = '0;
    p2_sfv_valid     = 1'b0;
    p2_sfv_addr      = '0;
    p3_valid         = 1'b0;
    p3_fill          = 1'b0;
    p3_set_dirty     = 1'b0;
    p3_invalidate    = 1'b0;
    p3_touch         = 1'b0;
    p3_scrub         = 1'b0;
    p3_way           = '0;
    p3_dirty         = 1'b0;
    p3_sfv_set_dirty = 1'b0;
    p3_data_valid    = 1'b0;
    p3_data_cmd      = '0;
    sched_data_valid = 1'b0;
    sched_data_cmd   = '0;
    dbuf_rd_data     = '0;
    dbuf_rd_poison   = '0;
    tag_traffic      = 1'b0;
    data_traffic     = 1'b0;
    read_stream      = 1'b0;
    queue_press      = 1'b0;
    press_read_back  = 1'b0;
    press_set        = '0;
    press_way        = 0;
    stream_reads     = 0;
    fill_next        = DATA_SETS * SLC_WAYS;
    clear_models();

    for (int i = 0; i < POOL_SETS; i++) begin
      pool_set[i] = set_t'((((i % SETS_PER_BANK) * (ROWS / SETS_PER_BANK) +
                             $urandom_range(ROWS / SETS_PER_BANK - 1)) << 2) | (i / SETS_PER_BANK));
    end

    // Partition masks: group 0 all ways, the others random and overlapping
    cfg.part_mask[0] = '1;
    for (int g = 1; g < NUM_PGROUPS; g++) cfg.part_mask[g] = way_mask_t'($urandom()) | (1 << g);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    wait_init(ROWS);

    // Tag traffic with error injection, PLRU flips included
    tag_traffic = 1'b1;
    step(1'b1);
    if (!p0_valid) $fatal(1, "tb_th_slc: no launch in the first cycle after the sweep");
    for (int i = 0; i < 30000; i++) begin
      step($urandom_range(7) != 0);
      if (i % 1500 == 1499) begin
        drain_all();
        inject_tag_errors(6);
      end
    end
    drain_all();
    compare_errors("tag phase");
    partition_change();
    $display("tb_th_slc: tags: %0d hits, %0d misses, %0d fills, %0d victims (%0d dirty)", hits,
             misses, fills, victims, dirty_victims);

    // Fill every data line of the pool, then mixed tag and data traffic
    tag_traffic = 1'b0;
    fill_next   = 0;
    while (fill_next < DATA_SETS * SLC_WAYS) step(1'b0);
    drain_all();
    same_way_order();
    drain_all();
    error_collision();
    drain_all();
    compare_errors("collision");
    error_queue_fill();
    drain_all();
    compare_errors("error queue");

    tag_traffic  = 1'b1;
    data_traffic = 1'b1;
    for (int i = 0; i < 20000; i++) begin
      step($urandom_range(3) != 0);
      if (i % 1000 == 999) begin
        drain_all();
        inject_data_errors(8);
        if (i % 3000 == 2999) inject_tag_errors(4);
      end
    end
    drain_all();
    compare_errors("data phase");

    // Data queue held full with passes in flight
    tag_traffic  = 1'b1;
    data_traffic = 1'b0;
    queue_press  = 1'b1;
    for (int i = 0; i < PRESS_CYCLES; i++) step(1'b1);
    queue_press     = 1'b0;
    press_read_back = 1'b0;
    drain_all();
    compare_errors("queue press");
    if (press_blocks < PRESS_MIN_BLOCKS)
      $fatal(1, "tb_th_slc: data block with two passes in flight in %0d cycles", press_blocks);
    $display("tb_th_slc: queue press: data block with two passes in flight in %0d cycles",
             press_blocks);

    // Read stream, one read per cycle across the banks, no tag traffic
    tag_traffic  = 1'b0;
    data_traffic = 1'b0;
    read_stream  = 1'b1;
    stream_reads = 400;
    start_cycle  = cycle;
    while (stream_reads > 0) step(1'b0);
    drain_all();
    stream_cycles = cycle - start_cycle;
    read_stream   = 1'b0;
    if (stream_cycles > 400 + 8) $fatal(1, "tb_th_slc: 400 reads took %0d cycles", stream_cycles);
    compare_errors("read stream");

    // Reset in mid-traffic, then traffic from the first cycle
    tag_traffic  = 1'b1;
    data_traffic = 1'b1;
    for (int i = 0; i < 60; i++) step(1'b1);
    @(negedge clk);
    rst_n            = 1'b0;
    p0_valid         = 1'b0;
    p3_valid         = 1'b0;
    p3_data_valid    = 1'b0;
    sched_data_valid = 1'b0;
    clear_models();
    err_expected.delete();
    err_seen.delete();
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (init_done !== 1'b0 || rd_valid !== 1'b0 || wr_done_valid !== 1'b0)
      $fatal(1, "tb_th_slc: state survived reset");
    wait_init(ROWS - 1);
    data_traffic = 1'b0;
    step(1'b1);
    if (!p0_valid) $fatal(1, "tb_th_slc: no launch in the first cycle after reset");
    for (int i = 0; i < 3000; i++) step(1'b1);
    drain_all();
    compare_errors("after reset");

    if (victims < 1000 || dirty_victims < 100 || plru_picks < 1000 || masked_out < 100 ||
        sfv_hits < 500 || sfv_dirty_sets < 200 || scrubs == 0 || tag_single == 0 ||
        tag_double == 0 || data_ce == 0 || data_ue == 0 || poison_flips == 0 ||
        stored_poison == 0 || pair_issues == 0 || data_reads < 2000 || data_writes < 1000)
      $fatal(
          1,
          "tb_th_slc: weak coverage (%0d victims, %0d PLRU, %0d sfv, %0d pairs)",
          victims,
          plru_picks,
          sfv_hits,
          pair_issues
      );

    $display(
        "tb_th_slc: %0d PLRU picks, %0d no-allocation passes, %0d SF victim copies (%0d dirtied)",
        plru_picks, masked_out, sfv_hits, sfv_dirty_sets);
    $display("tb_th_slc: tag flips %0d single %0d double, %0d scrubs", tag_single, tag_double,
             scrubs);
    $display("tb_th_slc: %0d passes with an empty group mask, %0d hits outside the group mask",
             empty_group_passes, hits_outside_mask);
    $display(
        "tb_th_slc: data %0d reads, %0d writes, %0d read-write pairs, %0d flips (%0d double, %0d poison bit), %0d poisoned writes",
        data_reads, data_writes, pair_issues, data_ce + data_ue, data_ue, poison_flips,
        stored_poison);
    if (p3_read_errors == 0) $fatal(1, "tb_th_slc: no data error on a P3 read");
    $display("tb_th_slc: 400 stream reads in %0d cycles, %0d P3 read errors", stream_cycles,
             p3_read_errors);
    $display("PASS tb_th_slc");
    $finish;
  end

endmodule
