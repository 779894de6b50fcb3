// =============================================================================
// tb_th_sf.sv : th_sf against a snoop filter contents model
// =============================================================================

module tb_th_sf;
  import th_pkg::*;

  localparam int unsigned SETS = RED_SF_SETS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ROWS = SETS / TAG_BANKS;
  localparam int unsigned TAG_W = tag_width(SETS);
  localparam int unsigned DATA_W = TAG_W + NUM_CLUSTERS + 1 + CLUSTER_W;
  localparam int unsigned CHECK_W = th_secded_pkg::check_width(DATA_W);
  localparam int unsigned ENTRY_W = DATA_W + CHECK_W;
  localparam int unsigned POOL_SETS = 32;
  localparam int unsigned SETS_PER_BANK = POOL_SETS / TAG_BANKS;
  localparam int unsigned POOL_TAGS = 40;
  localparam int unsigned RANDOM_PASSES = 30000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;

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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_sf: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                       init_done;
  logic                       p0_valid;
  line_addr_t                 p0_addr;
  logic       [TAG_BANKS-1:0] p0_bank_block;
  logic       [TAG_BANKS-1:0] wbuf_valid;
  line_addr_t [TAG_BANKS-1:0] wbuf_addr;
  logic                       p2_hit;
  way_t                       p2_hit_way;
  presence_t                  p2_presence;
  logic                       p2_owner_valid;
  cluster_t                   p2_owner;
  logic                       p2_err_single;
  logic                       p2_err_double;
  logic       [  SF_WAYS-1:0] p1_lock;
  logic                       p1_own_way_valid;
  way_t                       p1_own_way;
  logic                       p2_alloc_avail;
  way_t                       p2_alloc_way;
  logic                       p2_victim_valid;
  line_addr_t                 p2_victim_addr;
  presence_t                  p2_victim_presence;
  logic                       p2_victim_owner_valid;
  cluster_t                   p2_victim_owner;
  logic                       p3_valid;
  logic                       p3_write;
  logic                       p3_scrub;
  way_t                       p3_way;
  logic                       p3_entry_valid;
  presence_t                  p3_presence;
  logic                       p3_owner_valid;
  cluster_t                   p3_owner;
  err_evt_t                   err;

  th_sf #(
      .SF_SETS(SETS)
  ) u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .o_init_done            (init_done),
      .i_p0_valid             (p0_valid),
      .i_p0_addr              (p0_addr),
      .o_p0_bank_block        (p0_bank_block),
      .o_wbuf_valid           (wbuf_valid),
      .o_wbuf_addr            (wbuf_addr),
      .o_p2_hit               (p2_hit),
      .o_p2_hit_way           (p2_hit_way),
      .o_p2_presence          (p2_presence),
      .o_p2_owner_valid       (p2_owner_valid),
      .o_p2_owner             (p2_owner),
      .o_p2_err_single        (p2_err_single),
      .o_p2_err_double        (p2_err_double),
      .i_p1_lock              (p1_lock),
      .i_p1_own_way_valid     (p1_own_way_valid),
      .i_p1_own_way           (p1_own_way),
      .o_p2_alloc_avail       (p2_alloc_avail),
      .o_p2_alloc_way         (p2_alloc_way),
      .o_p2_victim_valid      (p2_victim_valid),
      .o_p2_victim_addr       (p2_victim_addr),
      .o_p2_victim_presence   (p2_victim_presence),
      .o_p2_victim_owner_valid(p2_victim_owner_valid),
      .o_p2_victim_owner      (p2_victim_owner),
      .i_p3_valid             (p3_valid),
      .i_p3_write             (p3_write),
      .i_p3_scrub             (p3_scrub),
      .i_p3_way               (p3_way),
      .i_p3_entry_valid       (p3_entry_valid),
      .i_p3_presence          (p3_presence),
      .i_p3_owner_valid       (p3_owner_valid),
      .i_p3_owner             (p3_owner),
      .o_err                  (err)
  );

  // ---------------------------------------------------------------------------
  // Contents model
  // ---------------------------------------------------------------------------

  typedef struct packed {
    tag_t      tag;
    presence_t presence;
    logic      owner_valid;
    cluster_t  owner;
  } entry_t;

  // Uncorrected bit flips per entry since its row was last written
  entry_t      model           [     SETS] [SF_WAYS];
  int unsigned flips           [     SETS] [SF_WAYS];

  // Bank write buffers as the contract describes them
  logic        wbuf_model_valid[TAG_BANKS];
  set_t        wbuf_model_set  [TAG_BANKS];

  function automatic logic way_valid(set_t set, int way);
    return (flips[set][way] < 2) && (model[set][way].presence != '0);
  endfunction

  function automatic line_addr_t line_of(tag_t tag, set_t set);
    return {tag, set};
  endfunction

  task automatic clear_model();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < SF_WAYS; w++) begin
        model[s][w] = '0;
        flips[s][w] = 0;
      end
    end
    for (int b = 0; b < TAG_BANKS; b++) begin
      wbuf_model_valid[b] = 1'b0;
      wbuf_model_set[b]   = '0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fault injection into the bank arrays
  // ---------------------------------------------------------------------------

  task automatic flip_bit(set_t set, int way, int bit_index);
    int unsigned row;
    int unsigned position;
    row      = int'(set) >> 2;
    position = way * ENTRY_W + bit_index;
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

  // ---------------------------------------------------------------------------
  // Pass pipeline driver
  // ---------------------------------------------------------------------------

  typedef struct {
    logic                   valid;
    line_addr_t             addr;
    logic                   commit;
    logic                   write;
    logic                   scrub;
    way_t                   way;
    logic                   entry_valid;
    entry_t                 entry;
    logic     [SF_WAYS-1:0] lock;
    logic                   own_way_valid;
    way_t                   own_way;
  } pass_t;

  // Locked ways and inherited record of the pass in P2, given to the unit at P1
  logic [SF_WAYS-1:0] p2_lock;
  logic               p2_own_way_valid;
  way_t               p2_own_way;

  pass_t                     stage1;
  pass_t                     stage2;
  pass_t                     stage3;
  pass_t                     launch;

  set_t                      pool_set           [POOL_SETS];
  int unsigned               hits = 0;
  int unsigned               misses = 0;
  int unsigned               victims = 0;
  int unsigned               random_picks = 0;
  int unsigned               scrubs = 0;
  int unsigned               single_errors = 0;
  int unsigned               double_errors = 0;
  int unsigned               blocked_cycles = 0;
  int unsigned               no_alloc = 0;
  int unsigned               inherited = 0;
  int unsigned               err_events = 0;
  logic        [SF_WAYS-1:0] picked_ways = '0;

  // Address mode for the launcher
  typedef enum {
    MODE_POOL,
    MODE_ONE_BANK,
    MODE_SWEEP
  } mode_e;

  mode_e       mode;
  int unsigned sweep_next;
  logic        p3_commit_now;

  function automatic pass_t empty_pass();
    pass_t pass;
    pass.valid       = 1'b0;
    pass.addr        = '0;
    pass.commit      = 1'b0;
    pass.write       = 1'b0;
    pass.scrub       = 1'b0;
    pass.way         = '0;
    pass.entry_valid = 1'b0;
    pass.entry       = '0;
    pass.lock          = '0;
    pass.own_way_valid = 1'b0;
    pass.own_way       = '0;
    return pass;
  endfunction

  function automatic entry_t random_entry(tag_t tag);
    entry_t   entry;
    cluster_t owner;
    entry.tag         = tag;
    entry.presence    = presence_t'($urandom());
    owner             = cluster_t'($urandom_range(NUM_CLUSTERS - 1));
    entry.owner_valid = $urandom_range(1) == 1;
    if (entry.owner_valid || entry.presence == '0) entry.presence[owner] = 1'b1;
    entry.owner = entry.owner_valid ? owner : '0;
    return entry;
  endfunction

  function automatic logic set_busy(set_t set);
    logic busy;
    busy = 1'b0;
    if (stage1.valid && stage1.addr[SET_W-1:0] == set) busy = 1'b1;
    if (stage2.valid && stage2.addr[SET_W-1:0] == set) busy = 1'b1;
    if (stage3.valid && stage3.addr[SET_W-1:0] == set) busy = 1'b1;
    if (wbuf_model_valid[set[1:0]] && wbuf_model_set[set[1:0]] == set) busy = 1'b1;
    return busy;
  endfunction

  // P2 checks against the model, then the tracker-like decision
  task automatic check_p2(ref pass_t pass, input logic decide_freely);
    set_t               set;
    tag_t               tag;
    logic               exp_hit;
    int                 exp_way;
    logic               exp_single;
    logic               exp_double;
    logic               exp_avail;
    logic [SF_WAYS-1:0] free_mask;
    int                 way;
    int                 lowest_free;
    logic               exp_victim;
    err_evt_t           exp_err;

    set        = pass.addr[SET_W-1:0];
    tag        = pass.addr[LINE_ADDR_W-1:SET_W];
    exp_hit    = 1'b0;
    exp_way    = 0;
    exp_single = 1'b0;
    exp_double = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (flips[set][w] == 1) exp_single = 1'b1;
      if (flips[set][w] >= 2) exp_double = 1'b1;
      if (way_valid(set, w) && model[set][w].tag == tag) begin
        exp_hit = 1'b1;
        exp_way = w;
      end
    end

    if ($test$plusargs("debug"))
      $display(
          "%0d P2 set %0d hit %b way %0d own %b %0d lock %h alloc %0d victim %b",
          cycle,
          set,
          p2_hit,
          p2_hit_way,
          p2_own_way_valid,
          p2_own_way,
          p2_lock,
          p2_alloc_way,
          p2_victim_valid
      );
    if (p2_hit !== exp_hit || p2_err_single !== exp_single || p2_err_double !== exp_double)
      $fatal(
          1,
          "tb_th_sf: set %0d hit %b single %b double %b, model %b %b %b",
          set,
          p2_hit,
          p2_err_single,
          p2_err_double,
          exp_hit,
          exp_single,
          exp_double
      );
    if (exp_hit) begin
      if (p2_hit_way !== way_t'(exp_way) || p2_presence !== model[set][exp_way].presence ||
          p2_owner_valid !== model[set][exp_way].owner_valid ||
          (model[set][exp_way].owner_valid && p2_owner !== model[set][exp_way].owner))
        $fatal(
            1,
            "tb_th_sf: set %0d hit way %0d fields differ from model way %0d",
            set,
            p2_hit_way,
            exp_way
        );
      hits++;
    end else begin
      misses++;
    end

    // Error log at P2
    // The SF does not know the requester, so its events carry source 0.
    exp_err       = '0;
    exp_err.valid = exp_single || exp_double;
    exp_err.code  = exp_double ? ERR_SF_TAG_UE : ERR_SF_TAG_CE;
    exp_err.addr  = pass.addr;
    if (err.valid !== exp_err.valid)
      $fatal(1, "tb_th_sf: error event %b, model %b", err.valid, exp_err.valid);
    if (err.valid) begin
      if (err !== exp_err)
        $fatal(
            1,
            "tb_th_sf: error event code %0d addr %h source %0d, model %0d %h %0d",
            err.code,
            err.addr,
            err.src_id,
            exp_err.code,
            exp_err.addr,
            exp_err.src_id
        );
      err_events++;
    end

    // Allocation
    exp_avail = p2_own_way_valid || (p2_lock != '1);
    free_mask = '0;
    for (int w = 0; w < SF_WAYS; w++) free_mask[w] = !p2_lock[w] && !way_valid(set, w);
    if (p2_alloc_avail !== exp_avail)
      $fatal(1, "tb_th_sf: alloc avail %b, model %b", p2_alloc_avail, exp_avail);
    if (exp_avail) begin
      way = int'(p2_alloc_way);
      if (p2_own_way_valid) begin
        if (way != int'(p2_own_way)) $fatal(1, "tb_th_sf: inherited way %0d not used", p2_own_way);
      end else if (free_mask != '0) begin
        for (int w = SF_WAYS - 1; w >= 0; w--) if (free_mask[w]) lowest_free = w;
        if (way != lowest_free)
          $fatal(1, "tb_th_sf: alloc way %0d, lowest free %0d", way, lowest_free);
      end else begin
        if (p2_lock[way] || !way_valid(set, way))
          $fatal(1, "tb_th_sf: random victim way %0d locked or invalid", way);
        random_picks++;
        picked_ways[way] = 1'b1;
      end
      exp_victim = !exp_hit && way_valid(set, way);
      if (p2_victim_valid !== exp_victim)
        $fatal(1, "tb_th_sf: victim valid %b, model %b", p2_victim_valid, exp_victim);
      if (exp_victim) begin
        if (p2_victim_addr !== line_of(
                model[set][way].tag, set
            ) || p2_victim_presence !== model[set][way].presence || p2_victim_owner_valid !==
                model[set][way].owner_valid || p2_victim_owner !== model[set][way].owner)
          $fatal(1, "tb_th_sf: victim fields of set %0d way %0d differ", set, way);
        victims++;
      end
    end else begin
      way = 0;
      no_alloc++;
      if (p2_victim_valid !== 1'b0) $fatal(1, "tb_th_sf: victim without allocation");
    end

    // Decision
    pass.commit = 1'b0;
    pass.write  = 1'b0;
    pass.scrub  = 1'b0;
    if (!decide_freely) return;
    if ((exp_single || exp_double) && $urandom_range(3) != 0) begin
      pass.commit = 1'b1;
      pass.scrub  = 1'b1;
      scrubs++;
    end else if (exp_hit) begin
      case ($urandom_range(
          4
      ))
        0, 1: begin
          pass.commit      = 1'b1;
          pass.write       = 1'b1;
          pass.way         = way_t'(exp_way);
          pass.entry_valid = 1'b1;
          pass.entry       = random_entry(tag);
        end
        2: begin
          pass.commit      = 1'b1;
          pass.write       = 1'b1;
          pass.way         = way_t'(exp_way);
          pass.entry_valid = 1'b0;
        end
        default: ;
      endcase
    end else if (exp_avail && $urandom_range(9) < 7) begin
      pass.commit      = 1'b1;
      pass.write       = 1'b1;
      pass.way         = way_t'(way);
      pass.entry_valid = 1'b1;
      pass.entry       = random_entry(tag);
    end
    // Sometimes a committing pass holds i_p3_valid with nothing to do
    if (!pass.commit && $urandom_range(1) == 0) pass.commit = 1'b1;
  endtask

  // Model update for the write that the pass in P3 commits at the next edge
  task automatic apply_p3(const ref pass_t pass);
    set_t set;
    set = pass.addr[SET_W-1:0];
    if (!(pass.write || pass.scrub)) return;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (flips[set][w] >= 2) model[set][w] = '0;
      flips[set][w] = 0;
    end
    if (pass.write) model[set][pass.way] = pass.entry_valid ? pass.entry : '0;
  endtask

  function automatic line_addr_t pick_address();
    set_t set;
    int   first;
    case (mode)
      MODE_ONE_BANK: begin
        // first set of bank 0 that the interlock allows, from a random start
        first = $urandom_range(SETS_PER_BANK - 1);
        set   = pool_set[first];
        for (int i = SETS_PER_BANK - 1; i >= 0; i--) begin
          if (!set_busy(pool_set[(first+i)%SETS_PER_BANK])) set = pool_set[(first+i)%SETS_PER_BANK];
        end
      end
      MODE_SWEEP: set = set_t'(sweep_next);
      default:    set = pool_set[$urandom_range(POOL_SETS - 1)];
    endcase
    return line_of(tag_t'($urandom_range(POOL_TAGS - 1) * 977 + 5), set);
  endfunction

  // One clock cycle of the pass pipeline, driven at the falling edge
  task automatic step(input logic allow_launch, input logic decide_freely);
    logic       [TAG_BANKS-1:0] exp_block;
    logic       [TAG_BANKS-1:0] bank_read;
    line_addr_t                 addr;

    @(negedge clk);
    stage3 = stage2;
    stage2 = stage1;
    stage1 = launch;
    launch = empty_pass();

    // Write buffers seen by this cycle
    for (int b = 0; b < TAG_BANKS; b++) begin
      if (wbuf_valid[b] !== wbuf_model_valid[b] ||
          (wbuf_model_valid[b] && wbuf_addr[b] !== line_addr_t'(wbuf_model_set[b])))
        $fatal(
            1,
            "tb_th_sf: bank %0d write buffer %b %h, model %b %h",
            b,
            wbuf_valid[b],
            wbuf_addr[b],
            wbuf_model_valid[b],
            wbuf_model_set[b]
        );
      exp_block[b] = wbuf_model_valid[b] && stage3.valid && (stage3.addr[1:0] == 2'(b));
    end
    if (p0_bank_block !== exp_block)
      $fatal(1, "tb_th_sf: bank block %b, model %b", p0_bank_block, exp_block);

    // P3
    p3_valid       = stage3.valid && stage3.commit;
    p3_write       = stage3.write;
    p3_scrub       = stage3.scrub;
    p3_way         = stage3.way;
    p3_entry_valid = stage3.entry_valid;
    p3_presence    = stage3.entry.presence;
    p3_owner_valid = stage3.entry.owner_valid;
    p3_owner       = stage3.entry.owner;
    if (stage3.valid) apply_p3(stage3);
    if ($test$plusargs("debug") && p3_valid)
      $display(
          "%0d P3 set %0d w%0b s%0b way %0d ev %b tag %h",
          cycle,
          stage3.addr[SET_W-1:0],
          p3_write,
          p3_scrub,
          p3_way,
          p3_entry_valid,
          stage3.addr[LINE_ADDR_W-1:SET_W]
      );
    p3_commit_now    = stage3.valid && (stage3.write || stage3.scrub);

    // P2, with the locked ways and record given at P1
    p2_lock          = stage2.lock;
    p2_own_way_valid = stage2.own_way_valid;
    p2_own_way       = stage2.own_way;

    // P1
    if (stage1.valid) begin
      case ($urandom_range(
          19
      ))
        0:       stage1.lock = '1;
        1, 2, 3: stage1.lock = SF_WAYS'($urandom()) | SF_WAYS'($urandom());
        4, 5, 6: stage1.lock = SF_WAYS'($urandom()) & SF_WAYS'($urandom());
        default: stage1.lock = '0;
      endcase
      if ($urandom_range(9) == 0) begin
        stage1.own_way_valid = 1'b1;
        stage1.own_way       = way_t'($urandom_range(SF_WAYS - 1));
        inherited++;
      end
    end
    p1_lock          = stage1.lock;
    p1_own_way_valid = stage1.own_way_valid;
    p1_own_way       = stage1.own_way;
    #1;
    if (stage2.valid) check_p2(stage2, decide_freely);
    else if (err.valid !== 1'b0) $fatal(1, "tb_th_sf: error event without a pass");

    // P0
    p0_valid = 1'b0;
    p0_addr  = line_addr_t'($urandom());
    if (allow_launch) begin
      if (!init_done) $fatal(1, "tb_th_sf: launch attempted before init");
      addr = pick_address();
      if (!set_busy(addr[SET_W-1:0]) && !p0_bank_block[addr[1:0]]) begin
        launch.valid = 1'b1;
        launch.addr  = addr;
        p0_valid     = 1'b1;
        p0_addr      = addr;
        if ($test$plusargs("debug"))
          $display("%0d P0 set %0d tag %h", cycle, addr[SET_W-1:0], addr[LINE_ADDR_W-1:SET_W]);
        if (mode == MODE_SWEEP) sweep_next++;
      end else if (p0_bank_block[addr[1:0]]) begin
        blocked_cycles++;
      end
    end

    // Write buffer model at the coming edge: drain when the bank is not read,
    // then take the P3 commit.
    bank_read = '0;
    if (p0_valid) bank_read[p0_addr[1:0]] = 1'b1;
    for (int b = 0; b < TAG_BANKS; b++) begin
      if (wbuf_model_valid[b] && !bank_read[b]) wbuf_model_valid[b] = 1'b0;
    end
    if (p3_commit_now && p3_valid) begin
      if (wbuf_model_valid[stage3.addr[1:0]])
        $fatal(1, "tb_th_sf: commit to bank %0d with a full write buffer", stage3.addr[1:0]);
      wbuf_model_valid[stage3.addr[1:0]] = 1'b1;
      wbuf_model_set[stage3.addr[1:0]]   = stage3.addr[SET_W-1:0];
    end
  endtask

  task automatic drain_pipeline();
    int unsigned guard;
    guard = 0;
    while (stage1.valid || stage2.valid || stage3.valid || launch.valid ||
           wbuf_model_valid[0] || wbuf_model_valid[1] || wbuf_model_valid[2] ||
           wbuf_model_valid[3]) begin
      step(1'b0, 1'b1);
      guard++;
      if (guard > 20) $fatal(1, "tb_th_sf: pipeline did not drain");
    end
    // the last drain happens at the edge after this cycle
    step(1'b0, 1'b1);
  endtask

  // Read every way of a set back through the victim port: a scrub pass
  // first, then a miss with the inherited way forced to each way in turn.
  function automatic logic victim_matches(set_t set, int way);
    if (p2_victim_valid !== way_valid(set, way)) return 1'b0;
    if (!way_valid(set, way)) return 1'b1;
    return p2_victim_addr === line_of(
        model[set][way].tag, set
    ) && p2_victim_presence === model[set][way].presence && p2_victim_owner_valid ===
        model[set][way].owner_valid && p2_victim_owner === model[set][way].owner;
  endfunction

  task automatic read_back_set(set_t set);
    logic  exp_single;
    logic  exp_double;
    pass_t scrub_pass;

    exp_single = 1'b0;
    exp_double = 1'b0;
    for (int w = 0; w < SF_WAYS; w++) begin
      if (flips[set][w] == 1) exp_single = 1'b1;
      if (flips[set][w] >= 2) exp_double = 1'b1;
    end

    for (int pass = 0; pass <= SF_WAYS; pass++) begin
      @(negedge clk);
      if (p0_bank_block != '0 || wbuf_valid != '0) $fatal(1, "tb_th_sf: read-back not idle");
      p0_valid = 1'b1;
      p0_addr  = line_of('1, set);
      @(negedge clk);
      p0_valid         = 1'b0;
      p1_lock          = '1;
      p1_own_way_valid = pass > 0;
      p1_own_way       = way_t'(pass - 1);
      @(negedge clk);
      p1_lock          = '0;
      p1_own_way_valid = 1'b0;
      p2_lock          = '1;
      p2_own_way_valid = pass > 0;
      p2_own_way       = way_t'(pass - 1);
      #1;
      if (p2_hit || p2_err_single !== exp_single || p2_err_double !== exp_double)
        $fatal(
            1,
            "tb_th_sf: read-back of set %0d hit %b errors %b %b, model %b %b",
            set,
            p2_hit,
            p2_err_single,
            p2_err_double,
            exp_single,
            exp_double
        );
      if (pass > 0 && !victim_matches(set, pass - 1))
        $fatal(1, "tb_th_sf: read-back of set %0d way %0d differs from model", set, pass - 1);
      p2_lock          = '0;
      p2_own_way_valid = 1'b0;
      @(negedge clk);
      if (pass == 0) begin
        scrub_pass       = empty_pass();
        scrub_pass.valid = 1'b1;
        scrub_pass.addr  = line_of('1, set);
        scrub_pass.scrub = 1'b1;
        apply_p3(scrub_pass);
        exp_single = 1'b0;
        exp_double = 1'b0;
        p3_valid   = 1'b1;
        p3_scrub   = 1'b1;
        p3_write   = 1'b0;
      end
      @(negedge clk);
      p3_valid = 1'b0;
      p3_scrub = 1'b0;
    end
  endtask

  // Returns in the first cycle with init done, before its falling edge
  task automatic wait_init(int unsigned expected_cycles);
    int unsigned waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > expected_cycles + 4) $fatal(1, "tb_th_sf: init sweep did not finish");
    end
    if (waited < expected_cycles)
      $fatal(1, "tb_th_sf: init done after %0d cycles, %0d rows per bank", waited, expected_cycles);
  endtask

  task automatic inject_errors(int unsigned count);
    set_t set;
    int   way;
    int   first;
    int   second;
    for (int i = 0; i < count; i++) begin
      set = pool_set[$urandom_range(POOL_SETS-1)];
      way = $urandom_range(SF_WAYS - 1);
      if (flips[set][way] != 0) continue;
      first = $urandom_range(ENTRY_W - 1);
      if ($test$plusargs("debug"))
        $display("%0d inject set %0d way %0d bit %0d", cycle, set, way, first);
      flip_bit(set, way, first);
      flips[set][way] = 1;
      if ($urandom_range(2) == 0) begin
        second = (first + 1 + $urandom_range(ENTRY_W - 2)) % ENTRY_W;
        flip_bit(set, way, second);
        flips[set][way] = 2;
        double_errors++;
      end else begin
        single_errors++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned launched_before;
    int unsigned cycles_before;
    int unsigned burst_launches;
    int unsigned burst_cycles;
    int unsigned commits_in_burst;

    rst_n            = 1'b0;
    p0_valid         = 1'b0;
    p0_addr          = '0;
    p1_lock          = '0;
    p1_own_way_valid = 1'b0;
    p1_own_way       = '0;
    p2_lock          = '0;
    p2_own_way_valid = 1'b0;
    p2_own_way       = '0;
    p3_valid         = 1'b0;
    p3_write         = 1'b0;
    p3_scrub         = 1'b0;
    p3_way           = '0;
    p3_entry_valid   = 1'b0;
    p3_presence      = '0;
    p3_owner_valid   = 1'b0;
    p3_owner         = '0;
    stage1           = empty_pass();
    stage2           = empty_pass();
    stage3           = empty_pass();
    launch           = empty_pass();
    mode             = MODE_POOL;
    sweep_next       = 0;
    clear_model();

    // Pool sets, grouped by bank, on distinct rows
    for (int i = 0; i < POOL_SETS; i++) begin
      pool_set[i] = set_t'((((i % SETS_PER_BANK) * (ROWS / SETS_PER_BANK) +
                             $urandom_range(ROWS / SETS_PER_BANK - 1)) << 2) | (i / SETS_PER_BANK));
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Init sweep from random contents, then every set reads back invalid
    wait_init(ROWS);
    mode       = MODE_SWEEP;
    sweep_next = 0;
    step(1'b1, 1'b0);
    if (sweep_next != 1) $fatal(1, "tb_th_sf: no launch in the first cycle after the sweep");
    while (sweep_next < SETS) step(1'b1, 1'b0);
    drain_pipeline();
    if (misses != SETS || hits != 0) $fatal(1, "tb_th_sf: sweep saw %0d hits", hits);
    $display("tb_th_sf: init sweep clean over %0d sets", SETS);

    // Random traffic on the pool with error injection
    mode = MODE_POOL;
    for (int unsigned pass = 0; pass < RANDOM_PASSES; pass++) begin
      step($urandom_range(7) != 0, 1'b1);
      if (pass % 2000 == 1999) begin
        drain_pipeline();
        inject_errors(6);
      end
    end
    drain_pipeline();

    // Back-to-back reads of one bank, most passes writing. A buffered write
    // blocks its bank for at most one cycle, so each commit costs at most one
    // launch slot.
    mode             = MODE_ONE_BANK;
    launched_before  = hits + misses;
    cycles_before    = cycle;
    commits_in_burst = 0;
    for (int i = 0; i < 2000; i++) begin
      step(1'b1, 1'b1);
      if (p3_valid && (p3_write || p3_scrub)) commits_in_burst++;
    end
    drain_pipeline();
    burst_launches = hits + misses - launched_before;
    burst_cycles   = cycle - cycles_before;
    if (burst_launches + commits_in_burst + 16 < 2000 || commits_in_burst < 200)
      $fatal(
          1,
          "tb_th_sf: one-bank burst launched %0d passes in 2000 cycles (%0d commits)",
          burst_launches,
          commits_in_burst
      );
    $display("tb_th_sf: one-bank burst, %0d passes and %0d commits in %0d cycles", burst_launches,
             commits_in_burst, burst_cycles);

    for (int i = 0; i < POOL_SETS; i++) read_back_set(pool_set[i]);

    // Reset in mid-traffic, then a pass in the first cycle after the sweep
    mode = MODE_POOL;
    for (int i = 0; i < 50; i++) step(1'b1, 1'b1);
    @(negedge clk);
    rst_n    = 1'b0;
    p0_valid = 1'b0;
    p3_valid = 1'b0;
    stage1   = empty_pass();
    stage2   = empty_pass();
    stage3   = empty_pass();
    launch   = empty_pass();
    clear_model();
    @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (init_done !== 1'b0) $fatal(1, "tb_th_sf: init done held through reset");
    wait_init(ROWS - 1);
    step(1'b1, 1'b1);
    if (p0_valid !== 1'b1) $fatal(1, "tb_th_sf: no launch in the first cycle after reset");
    for (int i = 0; i < 200; i++) step(1'b1, 1'b1);
    drain_pipeline();
    for (int i = 0; i < POOL_SETS; i++) read_back_set(pool_set[i]);

    if (victims < 500 || random_picks < 200 || $countones(
            picked_ways
        ) < SF_WAYS / 2 || scrubs == 0 || double_errors == 0 || single_errors == 0 ||
            no_alloc == 0 || inherited == 0 || blocked_cycles == 0 || hits < 2000)
      $fatal(
          1,
          "tb_th_sf: weak coverage (%0d victims, %0d picks over %0d ways, %0d scrubs)",
          victims,
          random_picks,
          $countones(
              picked_ways
          ),
          scrubs
      );

    $display(
        "tb_th_sf: %0d hits, %0d misses, %0d victims, %0d random picks over %0d ways, %0d blocked",
        hits, misses, victims, random_picks, $countones(picked_ways), blocked_cycles);
    $display("tb_th_sf: %0d single and %0d double flips, %0d scrubs, %0d error events",
             single_errors, double_errors, scrubs, err_events);
    $display("PASS tb_th_sf");
    $finish;
  end

endmodule
