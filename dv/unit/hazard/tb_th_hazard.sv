// =============================================================================
// tb_th_hazard.sv : th_hazard against a per-line queue model
// =============================================================================

module tb_th_hazard
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS  = RED_NUM_TRACKERS,
    parameter int unsigned WB_ENTRIES    = RED_WB_ENTRIES,
    parameter int unsigned SF_SETS       = RED_SF_SETS,
    parameter int unsigned SLC_SETS      = RED_SLC_SETS,
    parameter int unsigned RANDOM_CYCLES = 60000
);

  localparam int unsigned ENTRIES = NUM_TRACKERS + WB_ENTRIES;
  localparam int unsigned SF_SET_W = $clog2(SF_SETS);
  localparam int unsigned SLC_SET_W = $clog2(SLC_SETS);
  localparam int unsigned WATCHDOG_CYCLES = RANDOM_CYCLES + 20000;
  localparam int unsigned WAKE_BOUND = 16;

  // Four SF sets over two SLC sets, three tags each
  localparam int NUM_LINES = 12;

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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_hazard: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                      p0_valid;
  line_addr_t                p0_addr;
  trk_idx_t                  p0_trk;
  logic       [ SF_WAYS-1:0] p1_sf_lock;
  logic       [SLC_WAYS-1:0] p1_slc_lock;
  logic                      p1_own_sf_way_valid;
  way_t                      p1_own_sf_way;
  logic                      p2_match;
  hz_idx_t                   p2_tail;
  logic                      p2_own;
  logic                      p2_own_slc_way_valid;
  way_t                      p2_own_slc_way;
  logic       [SLC_WAYS-1:0] p2_slc_lock;
  logic                      p2_victim_valid;
  line_addr_t                p2_victim_addr;
  logic                      p3_valid;
  logic                      p3_insert;
  logic                      p3_waiter;
  trk_idx_t                  p3_trk;
  line_addr_t                p3_addr;
  logic                      p3_sf_way_valid;
  way_t                      p3_sf_way;
  logic                      p3_slc_way_valid;
  way_t                      p3_slc_way;
  logic                      p3_victim_valid;
  trk_idx_t                  p3_victim_trk;
  logic                      p3_victim_slc_way_valid;
  way_t                      p3_victim_slc_way;
  logic                      p3_victim_waits;
  logic                      p3_wb_valid;
  wb_idx_t                   p3_wb;
  line_addr_t                p3_wb_addr;
  logic                      p3_wb_on_victim;
  logic                      trk_release_valid;
  trk_idx_t                  trk_release;
  logic                      wb_release_valid;
  wb_idx_t                   wb_release;
  logic       [         1:0] wake_valid;
  trk_idx_t   [         1:0] wake_trk;

  th_hazard #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES),
      .SF_SETS     (SF_SETS),
      .SLC_SETS    (SLC_SETS)
  ) u_dut (
      .i_clk                    (clk),
      .i_rst_n                  (rst_n),
      .i_p0_valid               (p0_valid),
      .i_p0_addr                (p0_addr),
      .i_p0_trk                 (p0_trk),
      .i_p0_maint               (1'b0),
      .o_p1_sf_lock             (p1_sf_lock),
      .o_p1_slc_lock            (p1_slc_lock),
      .o_p1_own_sf_way_valid    (p1_own_sf_way_valid),
      .o_p1_own_sf_way          (p1_own_sf_way),
      .o_p2_match               (p2_match),
      .o_p2_tail                (p2_tail),
      .o_p2_own                 (p2_own),
      .o_p2_own_slc_way_valid   (p2_own_slc_way_valid),
      .o_p2_own_slc_way         (p2_own_slc_way),
      .o_p2_slc_lock            (p2_slc_lock),
      .i_p2_victim_valid        (p2_victim_valid),
      .i_p2_victim_addr         (p2_victim_addr),
      .i_p3_valid               (p3_valid),
      .i_p3_insert              (p3_insert),
      .i_p3_waiter              (p3_waiter),
      .i_p3_trk                 (p3_trk),
      .i_p3_addr                (p3_addr),
      .i_p3_sf_way_valid        (p3_sf_way_valid),
      .i_p3_sf_way              (p3_sf_way),
      .i_p3_slc_way_valid       (p3_slc_way_valid),
      .i_p3_slc_way             (p3_slc_way),
      .i_p3_victim_valid        (p3_victim_valid),
      .i_p3_victim_trk          (p3_victim_trk),
      .i_p3_victim_slc_way_valid(p3_victim_slc_way_valid),
      .i_p3_victim_slc_way      (p3_victim_slc_way),
      .o_p3_victim_waits        (p3_victim_waits),
      .i_p3_wb_valid            (p3_wb_valid),
      .i_p3_wb                  (p3_wb),
      .i_p3_wb_addr             (p3_wb_addr),
      .i_p3_wb_on_victim        (p3_wb_on_victim),
      .i_p3_wb_slc_way_valid    (1'b0),
      .i_p3_wb_slc_way          ('0),
      .i_trk_release_valid      (trk_release_valid),
      .i_trk_release            (trk_release),
      .i_wb_release_valid       (wb_release_valid),
      .i_wb_release             (wb_release),
      .o_wake_valid             (wake_valid),
      .o_wake_trk               (wake_trk)
  );

  // The SF masks and record leave the unit at P1 for th_sf to register, so
  // they are registered here and checked with the P2 results.
  logic [SF_WAYS-1:0] p2_sf_lock;
  logic               p2_own_sf_way_valid;
  way_t               p2_own_sf_way;

  always_ff @(posedge clk) begin
    p2_sf_lock          <= p1_sf_lock;
    p2_own_sf_way_valid <= p1_own_sf_way_valid;
    p2_own_sf_way       <= p1_own_sf_way;
  end

  // ---------------------------------------------------------------------------
  // Lines
  // ---------------------------------------------------------------------------

  line_addr_t line_addr[NUM_LINES];

  // Random traffic records one SF way and one SLC way per line, distinct
  // within each set, because the design never records one way for two lines
  int sf_home[NUM_LINES];
  int slc_home[NUM_LINES];

  function automatic int sf_set_of(int line);
    return int'(line_addr[line][SF_SET_W-1:0]);
  endfunction

  function automatic int slc_set_of(int line);
    return int'(line_addr[line][SLC_SET_W-1:0]);
  endfunction

  initial begin
    int sf_sets[4];
    sf_sets[0] = 3;
    sf_sets[1] = 3 + int'(SLC_SETS);
    sf_sets[2] = 7;
    sf_sets[3] = 7 + int'(SLC_SETS);
    for (int s = 0; s < 4; s++) begin
      for (int t = 0; t < 3; t++) begin
        line_addr[s*3+t] = (line_addr_t'(unsigned'(t + 1)) << SF_SET_W) |
            line_addr_t'(unsigned'(sf_sets[s]));
      end
    end

    // SF sets 0 and 1 share one SLC set, as do SF sets 2 and 3
    for (int pair = 0; pair < 2; pair++) begin
      int ways[$];
      ways.delete();
      for (int w = 0; w < int'(SLC_WAYS); w++) ways.push_back(w);
      ways.shuffle();
      for (int i = 0; i < 6; i++) slc_home[pair*6+i] = ways[i];
      ways.shuffle();
      for (int i = 0; i < 6; i++) sf_home[pair*6+i] = ways[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------

  // Each line is an ordered queue of entries, owner first
  int chain[NUM_LINES][$];
  int entry_line[ENTRIES];
  bit rec_sf_valid[ENTRIES];
  int rec_sf_way[ENTRIES];
  bit rec_slc_valid[ENTRIES];
  int rec_slc_way[ENTRIES];

  typedef enum int {
    TRK_IDLE,
    TRK_PIPE,
    TRK_WAITER,
    TRK_WOKEN,
    TRK_OWNER
  } trk_state_e;

  trk_state_e trk_state[NUM_TRACKERS];
  bit wake_seen[NUM_TRACKERS];
  int wake_due[int];  // tracker -> cycle the wake became expected

  int handovers = 0;
  int emptied_wakes = 0;
  int victim_waits_seen = 0;
  int dual_wakes = 0;
  int passes_done = 0;

  function automatic void model_reset();
    for (int l = 0; l < NUM_LINES; l++) chain[l].delete();
    for (int e = 0; e < int'(ENTRIES); e++) begin
      entry_line[e] = -1;
      rec_sf_valid[e] = 0;
      rec_slc_valid[e] = 0;
    end
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      trk_state[t] = TRK_IDLE;
      wake_seen[t] = 0;
    end
    wake_due.delete();
  endfunction

  function automatic void expect_wake(int trk);
    if (wake_due.exists(trk)) $fatal(1, "tb_th_hazard: tracker %0d woken twice", trk);
    wake_due[trk]  = int'(cycle);
    trk_state[trk] = TRK_WOKEN;
    wake_seen[trk] = 0;
  endfunction

  function automatic void make_owner(int e, int line, bit sf_v, int sf_w, bit slc_v, int slc_w);
    chain[line].push_back(e);
    entry_line[e] = line;
    rec_sf_valid[e] = sf_v;
    rec_sf_way[e] = sf_w;
    rec_slc_valid[e] = slc_v;
    rec_slc_way[e] = slc_w;
  endfunction

  function automatic void make_waiter(int e, int line);
    chain[line].push_back(e);
    entry_line[e] = line;
    rec_sf_valid[e] = 0;
    rec_slc_valid[e] = 0;
  endfunction

  // The first pass to wait behind a write-back entry gives it the ways it read
  int wb_records = 0;

  function automatic void link_pass(int e, int line, bit sf_v, int sf_w, bit slc_v, int slc_w);
    int owner;
    if (chain[line].size() == 1 && chain[line][0] >= int'(NUM_TRACKERS)) begin
      owner = chain[line][0];
      rec_sf_valid[owner] = sf_v;
      rec_sf_way[owner] = sf_w;
      rec_slc_valid[owner] = slc_v;
      rec_slc_way[owner] = slc_w;
      if (sf_v) wb_records++;
    end
    make_waiter(e, line);
  endfunction

  function automatic void model_release(int e);
    int line;
    int heir;
    line = entry_line[e];
    if (line < 0 || chain[line].size() == 0 || chain[line][0] != e) begin
      $fatal(1, "tb_th_hazard: model release of entry %0d that is not an owner", e);
    end
    void'(chain[line].pop_front());
    entry_line[e] = -1;
    if (chain[line].size() != 0) begin
      heir = chain[line][0];
      rec_sf_valid[heir] = rec_sf_valid[e];
      rec_sf_way[heir] = rec_sf_way[e];
      rec_slc_valid[heir] = rec_slc_valid[e];
      rec_slc_way[heir] = rec_slc_way[e];
      expect_wake(heir);
      handovers++;
    end
    rec_sf_valid[e]  = 0;
    rec_slc_valid[e] = 0;
    if (e < int'(NUM_TRACKERS)) trk_state[e] = TRK_IDLE;
  endfunction

  // ---------------------------------------------------------------------------
  // Passes
  // ---------------------------------------------------------------------------

  typedef struct {
    bit valid;
    int trk;
    int line;
    bit replay;
    bit insert;
    bit sf_v;
    int sf_way;
    bit slc_v;
    int slc_way;
    bit victim;
    int victim_line;
    int victim_trk;
    bit victim_slc_v;
    int victim_slc_way;
    bit wb;
    int wb_line;
    int wb_idx;
    int release_stage;  // release release_entry while the pass is at this stage
    int release_entry;
    // expected at P2, from the model at P1
    bit exp_match;
    bit exp_own;
    int exp_tail;
    bit exp_own_sf_v;
    int exp_own_sf_way;
    bit exp_own_slc_v;
    int exp_own_slc_way;
    logic [SF_WAYS-1:0] exp_sf_lock;
    logic [SLC_WAYS-1:0] exp_slc_lock;
    bit victim_chain_at_p2;
  } pass_t;

  pass_t stage0, stage1, stage2, stage3;
  pass_t launch_q[$];

  // Releases requested by directed tests, issued as soon as legal
  int forced_trk_release[$];
  int forced_wb_release[$];

  function automatic pass_t empty_pass();
    pass_t p;
    p               = '{default: 0};
    p.victim_line   = -1;
    p.wb_line       = -1;
    p.release_entry = -1;
    return p;
  endfunction

  function automatic bit sets_clash(int line, pass_t other);
    if (!other.valid) return 0;
    return (sf_set_of(
        line
    ) == sf_set_of(
        other.line
    )) || (slc_set_of(
        line
    ) == slc_set_of(
        other.line
    ));
  endfunction

  // Expected P2 view of a pass, from the model ahead of this cycle's updates
  function automatic void compute_p1_view(ref pass_t p);
    int line;
    line = p.line;
    p.exp_match = 0;
    p.exp_own = 0;
    p.exp_tail = -1;
    p.exp_own_sf_v = 0;
    p.exp_own_slc_v = 0;
    p.exp_own_sf_way = 0;
    p.exp_own_slc_way = 0;
    if (chain[line].size() != 0) begin
      if (chain[line][0] == p.trk) begin
        p.exp_own = 1;
        p.exp_own_sf_v = rec_sf_valid[p.trk];
        p.exp_own_sf_way = rec_sf_way[p.trk];
        p.exp_own_slc_v = rec_slc_valid[p.trk];
        p.exp_own_slc_way = rec_slc_way[p.trk];
      end else begin
        p.exp_match = 1;
      end
      p.exp_tail = chain[line][$];
    end
    p.exp_sf_lock  = '0;
    p.exp_slc_lock = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (l != line && chain[l].size() != 0) begin
        int owner;
        owner = chain[l][0];
        if (sf_set_of(l) == sf_set_of(line) && rec_sf_valid[owner]) begin
          p.exp_sf_lock[rec_sf_way[owner]] = 1'b1;
        end
        if (slc_set_of(l) == slc_set_of(line) && rec_slc_valid[owner]) begin
          p.exp_slc_lock[rec_slc_way[owner]] = 1'b1;
        end
      end
    end
  endfunction

  task automatic check_p2(pass_t p);
    if (p2_match !== p.exp_match || p2_own !== p.exp_own) begin
      $fatal(1, "tb_th_hazard: cycle %0d trk %0d line %0d match %0b own %0b, expected %0b %0b",
             cycle, p.trk, p.line, p2_match, p2_own, p.exp_match, p.exp_own);
    end
    if (p.exp_tail >= 0 && int'(p2_tail) != p.exp_tail) begin
      $fatal(1, "tb_th_hazard: cycle %0d trk %0d tail %0d, expected %0d", cycle, p.trk, p2_tail,
             p.exp_tail);
    end
    if (p2_sf_lock !== p.exp_sf_lock || p2_slc_lock !== p.exp_slc_lock) begin
      $fatal(1, "tb_th_hazard: cycle %0d trk %0d locks sf %h slc %h, expected %h %h", cycle, p.trk,
             p2_sf_lock, p2_slc_lock, p.exp_sf_lock, p.exp_slc_lock);
    end
    if (p2_own_sf_way_valid !== p.exp_own_sf_v || p2_own_slc_way_valid !== p.exp_own_slc_v ||
        (p.exp_own_sf_v && int'(p2_own_sf_way) != p.exp_own_sf_way) ||
        (p.exp_own_slc_v && int'(p2_own_slc_way) != p.exp_own_slc_way)) begin
      $fatal(1, "tb_th_hazard: cycle %0d trk %0d own record wrong", cycle, p.trk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Table check against the model
  // ---------------------------------------------------------------------------

  task automatic check_table();
    for (int e = 0; e < int'(ENTRIES); e++) begin
      bit valid;
      valid = u_dut.entry_valid_r[e];
      if (valid != (entry_line[e] >= 0)) begin
        $fatal(1, "tb_th_hazard: cycle %0d entry %0d valid %0b, expected %0b", cycle, e, valid,
               entry_line[e] >= 0);
      end
    end
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int i = 0; i < chain[l].size(); i++) begin
        int e;
        e = chain[l][i];
        if (u_dut.entry_addr_r[e] != line_addr[l] || u_dut.entry_owner_r[e] != (i == 0) ||
            u_dut.entry_tail_r[e] != (i == chain[l].size() - 1)) begin
          $fatal(1, "tb_th_hazard: cycle %0d line %0d position %0d entry %0d state wrong", cycle,
                 l, i, e);
        end
        if (i != chain[l].size() - 1 && int'(u_dut.entry_next_r[e]) != chain[l][i+1]) begin
          $fatal(1, "tb_th_hazard: cycle %0d line %0d entry %0d next %0d, expected %0d", cycle, l,
                 e, u_dut.entry_next_r[e], chain[l][i+1]);
        end
        if (i == 0) begin
          if (u_dut.entry_sf_valid_r[e] != rec_sf_valid[e] ||
              u_dut.entry_slc_valid_r[e] != rec_slc_valid[e] ||
              (rec_sf_valid[e] && int'(u_dut.entry_sf_way_r[e]) != rec_sf_way[e]) ||
              (rec_slc_valid[e] && int'(u_dut.entry_slc_way_r[e]) != rec_slc_way[e])) begin
            $fatal(1, "tb_th_hazard: cycle %0d line %0d owner %0d record wrong", cycle, l, e);
          end
        end
      end
    end
  endtask

  task automatic check_wakes();
    int seen[2];
    for (int w = 0; w < 2; w++) begin
      seen[w] = -1;
      if (wake_valid[w]) begin
        int trk;
        trk = int'(wake_trk[w]);
        if (!wake_due.exists(trk)) begin
          $fatal(1, "tb_th_hazard: cycle %0d unexpected wake of tracker %0d", cycle, trk);
        end
        wake_due.delete(trk);
        wake_seen[trk] = 1;
        seen[w] = trk;
      end
    end
    if (wake_valid[0] && wake_valid[1]) begin
      dual_wakes++;
      if (seen[0] == seen[1]) $fatal(1, "tb_th_hazard: same tracker on both wake lanes");
    end
    foreach (wake_due[trk]) begin
      if (int'(cycle) - wake_due[trk] > int'(WAKE_BOUND)) begin
        $fatal(1, "tb_th_hazard: wake of tracker %0d missing since cycle %0d", trk, wake_due[trk]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random choices
  // ---------------------------------------------------------------------------

  bit random_mode = 0;

  function automatic int pick_idle_tracker();
    int candidates[$];
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      if (trk_state[t] == TRK_IDLE) candidates.push_back(t);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_free_wb();
    int candidates[$];
    for (int w = 0; w < int'(WB_ENTRIES); w++) begin
      if (entry_line[NUM_TRACKERS+w] < 0) candidates.push_back(w);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic pass_t random_pass();
    pass_t p;
    int woken[$];
    p = empty_pass();
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      if (trk_state[t] == TRK_WOKEN && wake_seen[t]) woken.push_back(t);
    end
    if (woken.size() != 0 && $urandom_range(1) == 1) begin
      p.trk = woken[$urandom_range(woken.size()-1)];
      p.line = entry_line[p.trk];
      p.replay = 1;
    end else begin
      p.trk = pick_idle_tracker();
      if (p.trk < 0) return p;
      p.line   = $urandom_range(NUM_LINES - 1);
      p.insert = ($urandom_range(9) != 0);
    end
    p.valid = 1;
    p.sf_v = $urandom_range(3) != 0;
    p.sf_way = sf_home[p.line];
    p.slc_v = $urandom_range(2) != 0;
    p.slc_way = slc_home[p.line];
    p.victim = (p.insert || p.replay) && ($urandom_range(3) == 0);
    p.wb = (p.insert || p.replay) && ($urandom_range(3) == 0);
    p.victim_trk = -1;
    p.wb_idx = -1;
    p.victim_slc_v = 1'($urandom_range(1));
    return p;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle
  // ---------------------------------------------------------------------------

  task automatic idle_inputs();
    p0_valid = 0;
    p0_addr = '0;
    p0_trk = '0;
    p2_victim_valid = 0;
    p2_victim_addr = '0;
    p3_valid = 0;
    p3_insert = 0;
    p3_waiter = 0;
    p3_trk = '0;
    p3_addr = '0;
    p3_sf_way_valid = 0;
    p3_sf_way = '0;
    p3_slc_way_valid = 0;
    p3_slc_way = '0;
    p3_victim_valid = 0;
    p3_victim_trk = '0;
    p3_victim_slc_way_valid = 0;
    p3_victim_slc_way = '0;
    p3_wb_valid = 0;
    p3_wb = '0;
    p3_wb_addr = '0;
    p3_wb_on_victim = 0;
    trk_release_valid = 0;
    trk_release = '0;
    wb_release_valid = 0;
    wb_release = '0;
  endtask

  function automatic bit releasable_trk(int t);
    if (trk_state[t] != TRK_OWNER) return 0;
    if ((stage0.valid && stage0.trk == t) || (stage1.valid && stage1.trk == t) ||
        (stage2.valid && stage2.trk == t) ||
        (stage3.valid && stage3.trk == t))
      return 0;
    return 1;
  endfunction

  // One process runs every cycle, so the cycle body is built once. Sequences
  // wait on cycle_done.
  bit   driving = 0;
  event cycle_done;

  initial begin
    forever begin
      @(negedge clk);
      #1;
      if (driving) begin
        cycle_body();
        ->cycle_done;
      end
    end
  end

  task automatic run_cycle();
    @(cycle_done);
  endtask

  task automatic cycle_body();
    pass_t next0;
    int rel_trk;
    int rel_wb;

    check_table();
    check_wakes();
    if (stage1.valid) check_p2(stage1);
    idle_inputs();

    // shift the pipeline
    stage3 = stage2;
    stage2 = stage1;
    stage1 = stage0;
    stage0 = empty_pass();
    if (stage1.valid) compute_p1_view(stage1);

    // launch at P0 under the same-set interlock with the passes that will
    // be in P2 and P3 when this one is in P1
    next0 = empty_pass();
    if (launch_q.size() != 0) begin
      if (!sets_clash(launch_q[0].line, stage1) && !sets_clash(launch_q[0].line, stage2)) begin
        next0 = launch_q.pop_front();
        next0.valid = 1;
      end
    end else if (random_mode && $urandom_range(3) != 0) begin
      next0 = random_pass();
      if (next0.valid && (sets_clash(next0.line, stage1) || sets_clash(next0.line, stage2))) begin
        next0.valid = 0;
      end
    end
    if (next0.valid) begin
      stage0 = next0;
      trk_state[stage0.trk] = TRK_PIPE;
      p0_valid = 1;
      p0_addr  = line_addr[stage0.line];
      p0_trk   = trk_idx_t'(stage0.trk);
    end

    // P2: victim choice and its compare. A victim line is unlocked: it holds
    // no SF record and has no waiter.
    if (stage2.valid && stage2.victim) begin
      if (stage2.victim_line < 0) begin
        int options[$];
        for (int l = 0; l < NUM_LINES; l++) begin
          if (l != stage2.line && sf_set_of(l) == sf_set_of(stage2.line) &&
              (chain[l].size() == 0 || (chain[l].size() == 1 && !rec_sf_valid[chain[l][0]]))) begin
            options.push_back(l);
          end
        end
        if (options.size() == 0) stage2.victim = 0;
        else stage2.victim_line = options[$urandom_range(options.size()-1)];
        stage2.victim_slc_way = slc_home[stage2.victim_line];
      end
      if (stage2.victim && stage2.victim_trk < 0) stage2.victim_trk = pick_idle_tracker();
      if (stage2.victim_trk < 0) begin
        stage2.victim = 0;
      end else begin
        trk_state[stage2.victim_trk] = TRK_PIPE;
        stage2.victim_chain_at_p2 = chain[stage2.victim_line].size() != 0;
        p2_victim_valid = 1;
        p2_victim_addr = line_addr[stage2.victim_line];
      end
    end

    // P3 commit inputs. A pass that waits behind a write-back entry finds its
    // line gone from the SLC.
    if (stage3.valid) begin
      if (stage3.insert && stage3.exp_match && chain[stage3.line].size() == 1 &&
          chain[stage3.line][0] >= int'(NUM_TRACKERS)) begin
        stage3.slc_v = 0;
      end
      p3_valid = 1;
      p3_trk = trk_idx_t'(stage3.trk);
      p3_addr = line_addr[stage3.line];
      p3_insert = stage3.insert;
      p3_waiter = stage3.insert && stage3.exp_match;
      p3_sf_way_valid = stage3.sf_v;
      p3_sf_way = way_t'(stage3.sf_way);
      p3_slc_way_valid = stage3.slc_v;
      p3_slc_way = way_t'(stage3.slc_way);
      if (stage3.victim) begin
        p3_victim_valid = 1;
        p3_victim_trk = trk_idx_t'(stage3.victim_trk);
        p3_victim_slc_way_valid = stage3.victim_slc_v;
        p3_victim_slc_way = way_t'(stage3.victim_slc_way);
      end
      if (stage3.wb) begin
        if (random_mode) begin
          int options[$];
          stage3.wb_idx = pick_free_wb();
          for (int l = 0; l < NUM_LINES; l++) begin
            if (l != stage3.line && slc_set_of(
                    l
                ) == slc_set_of(
                    stage3.line
                ) && chain[l].size() == 0)
              options.push_back(l);
          end
          if (stage3.victim && $urandom_range(
                  1
              ) == 1 && slc_set_of(
                  stage3.victim_line
              ) == slc_set_of(
                  stage3.line
              ) && chain[stage3.victim_line].size() == 0) begin
            stage3.wb_line = stage3.victim_line;
          end else if (options.size() != 0) begin
            stage3.wb_line = options[$urandom_range(options.size()-1)];
          end else begin
            stage3.wb_line = -1;
          end
        end
        if (stage3.wb_idx >= 0 && stage3.wb_line >= 0) begin
          p3_wb_valid = 1;
          p3_wb = wb_idx_t'(stage3.wb_idx);
          p3_wb_addr = line_addr[stage3.wb_line];
          p3_wb_on_victim = stage3.victim && (stage3.wb_line == stage3.victim_line);
        end else begin
          stage3.wb = 0;
        end
      end
    end

    // releases: forced ones first, then random
    rel_trk = -1;
    rel_wb  = -1;
    if (stage1.valid && stage1.release_stage == 1) rel_trk = stage1.release_entry;
    if (stage2.valid && stage2.release_stage == 2) rel_trk = stage2.release_entry;
    if (stage3.valid && stage3.release_stage == 3) rel_trk = stage3.release_entry;
    if (rel_trk >= int'(NUM_TRACKERS)) begin
      rel_wb  = rel_trk - int'(NUM_TRACKERS);
      rel_trk = -1;
    end
    if (rel_trk < 0 && forced_trk_release.size() != 0) begin
      if (releasable_trk(forced_trk_release[0])) rel_trk = forced_trk_release.pop_front();
    end
    if (rel_wb < 0 && forced_wb_release.size() != 0) begin
      if (entry_line[NUM_TRACKERS+forced_wb_release[0]] >= 0)
        rel_wb = forced_wb_release.pop_front();
    end
    if (random_mode && rel_trk < 0 && $urandom_range(3) == 0) begin
      int options[$];
      for (int t = 0; t < int'(NUM_TRACKERS); t++) if (releasable_trk(t)) options.push_back(t);
      if (options.size() != 0) rel_trk = options[$urandom_range(options.size()-1)];
    end
    if (random_mode && rel_wb < 0 && $urandom_range(4) == 0) begin
      int options[$];
      for (int w = 0; w < int'(WB_ENTRIES); w++) begin
        if (entry_line[NUM_TRACKERS+w] >= 0 && !(p3_wb_valid && int'(p3_wb) == w)) begin
          options.push_back(w);
        end
      end
      if (options.size() != 0) rel_wb = options[$urandom_range(options.size()-1)];
    end
    if (rel_trk >= 0) begin
      trk_release_valid = 1;
      trk_release = trk_idx_t'(rel_trk);
    end
    if (rel_wb >= 0) begin
      wb_release_valid = 1;
      wb_release = wb_idx_t'(rel_wb);
    end

    // victim waits is known in P3 from the P2 compare and the write-back line
    #1;

    if (stage3.valid && stage3.victim) begin
      bit expected;
      expected = stage3.victim_chain_at_p2 || (stage3.wb && stage3.wb_line == stage3.victim_line);
      if (p3_victim_waits !== expected) begin
        $fatal(1, "tb_th_hazard: cycle %0d victim waits %0b, expected %0b", cycle, p3_victim_waits,
               expected);
      end
      if (expected) victim_waits_seen++;
    end

    // model update for the coming edge: releases, then inserts
    if (rel_trk >= 0) model_release(rel_trk);
    if (rel_wb >= 0) model_release(int'(NUM_TRACKERS) + rel_wb);

    if (stage3.valid) begin
      int t;
      t = stage3.trk;
      passes_done++;
      if (stage3.insert) begin
        if (!stage3.exp_match) begin
          if (chain[stage3.line].size() != 0) $fatal(1, "tb_th_hazard: owner insert on busy line");
          make_owner(t, stage3.line, stage3.sf_v, stage3.sf_way, stage3.slc_v, stage3.slc_way);
          trk_state[t] = TRK_OWNER;
        end else if (chain[stage3.line].size() == 0) begin
          make_owner(t, stage3.line, stage3.sf_v, stage3.sf_way, stage3.slc_v, stage3.slc_way);
          expect_wake(t);
          emptied_wakes++;
        end else begin
          link_pass(t, stage3.line, stage3.sf_v, stage3.sf_way, stage3.slc_v, stage3.slc_way);
          trk_state[t] = TRK_WAITER;
        end
      end else if (stage3.replay) begin
        rec_sf_valid[t] = stage3.sf_v;
        rec_sf_way[t] = stage3.sf_way;
        rec_slc_valid[t] = stage3.slc_v;
        rec_slc_way[t] = stage3.slc_way;
        trk_state[t] = TRK_OWNER;
      end else begin
        trk_state[t] = TRK_IDLE;
      end
      if (stage3.wb) make_owner(int'(NUM_TRACKERS) + stage3.wb_idx, stage3.wb_line, 0, 0, 0, 0);
      if (stage3.victim) begin
        int v;
        v = stage3.victim_trk;
        if (chain[stage3.victim_line].size() != 0) begin
          make_waiter(v, stage3.victim_line);
          trk_state[v] = TRK_WAITER;
        end else begin
          make_owner(v, stage3.victim_line, 0, 0, stage3.victim_slc_v, stage3.victim_slc_way);
          if (stage3.victim_chain_at_p2) begin
            expect_wake(v);
            emptied_wakes++;
          end else begin
            trk_state[v] = TRK_OWNER;
          end
        end
      end
    end
  endtask

  task automatic run_until_quiet(int limit);
    int waited;
    waited = 0;
    while ((launch_q.size() != 0 || stage0.valid || stage1.valid || stage2.valid || stage3.valid ||
            forced_trk_release.size() != 0 || forced_wb_release.size() != 0 ||
            wake_due.size() != 0) && waited < limit) begin
      run_cycle();
      waited++;
    end
    if (waited >= limit) $fatal(1, "tb_th_hazard: directed sequence did not finish");
    repeat (3) run_cycle();
  endtask

  task automatic apply_reset();
    driving = 0;
    rst_n = 0;
    idle_inputs();
    stage0 = empty_pass();
    stage1 = empty_pass();
    stage2 = empty_pass();
    stage3 = empty_pass();
    launch_q.delete();
    forced_trk_release.delete();
    forced_wb_release.delete();
    model_reset();
    repeat (4) @(negedge clk);
    rst_n   = 1;
    driving = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed sequences
  // ---------------------------------------------------------------------------

  function automatic pass_t new_pass(int trk, int line, bit sf_v, int sf_way, bit slc_v,
                                     int slc_way);
    pass_t p;
    p = empty_pass();
    p.trk = trk;
    p.line = line;
    p.insert = 1;
    p.sf_v = sf_v;
    p.sf_way = sf_way;
    p.slc_v = slc_v;
    p.slc_way = slc_way;
    p.victim_trk = -1;
    p.wb_idx = -1;
    return p;
  endfunction

  function automatic pass_t replay_pass(int trk, bit sf_v, int sf_way, bit slc_v, int slc_way);
    pass_t p;
    p = new_pass(trk, entry_line[trk], sf_v, sf_way, slc_v, slc_way);
    p.insert = 0;
    p.replay = 1;
    return p;
  endfunction

  // Long chain, hand-over under new arrivals, locks following the record
  task automatic directed_chain();
    pass_t probe;
    // owner of line 0 with SF way 5 and SLC way 9, then ten waiters
    launch_q.push_back(new_pass(0, 0, 1, 5, 1, 9));
    for (int t = 1; t <= 10; t++) launch_q.push_back(new_pass(t, 0, 1, t, 0, 0));
    // line 1 shares both sets: its passes see line 0's ways locked
    launch_q.push_back(new_pass(20, 1, 1, 6, 1, 2));
    run_until_quiet(200);
    if (chain[0].size() != 11) $fatal(1, "tb_th_hazard: chain of eleven not built");

    // hand over five times while new waiters keep arriving
    for (int k = 0; k < 5; k++) begin
      forced_trk_release.push_back(chain[0][0]);
      launch_q.push_back(new_pass(11 + k, 0, 0, 0, 0, 0));
      run_until_quiet(100);
      // the woken owner replays without changing the record
      launch_q.push_back(replay_pass(chain[0][0], 1, 5, 1, 9));
      run_until_quiet(100);
    end
    if (chain[0].size() != 11 || chain[0][$] != 15) $fatal(1, "tb_th_hazard: arrivals not queued");

    // a woken owner sees its own ways unlocked and line 1's ways locked
    probe = replay_pass(chain[0][0], 1, 5, 1, 9);
    launch_q.push_back(probe);
    run_until_quiet(100);

    // drain the chain; the lock stays until the last owner leaves
    while (chain[0].size() != 0) begin
      int owner;
      owner = chain[0][0];
      forced_trk_release.push_back(owner);
      run_until_quiet(100);
      if (chain[0].size() != 0) begin
        launch_q.push_back(replay_pass(chain[0][0], 1, 5, 1, 9));
        run_until_quiet(100);
      end
      launch_q.push_back(new_pass(21, 1, 0, 0, 0, 0));  // probe on line 1, not inserted
      launch_q[$].insert = 0;
      run_until_quiet(100);
    end
    forced_trk_release.push_back(20);
    run_until_quiet(100);
  endtask

  // Owner released while the next pass is at P1, P2 or P3
  task automatic directed_emptied();
    for (int stage = 1; stage <= 3; stage++) begin
      pass_t p;
      launch_q.push_back(new_pass(2, 4, 1, 3, 1, 4));
      run_until_quiet(100);
      p = new_pass(3, 4, 1, 7, 1, 8);
      p.release_stage = stage;
      p.release_entry = 2;
      launch_q.push_back(p);
      run_until_quiet(100);
      if (chain[4].size() != 1 || chain[4][0] != 3) $fatal(1, "tb_th_hazard: emptied chain lost");
      launch_q.push_back(replay_pass(3, 1, 7, 1, 8));
      run_until_quiet(100);
      forced_trk_release.push_back(3);
      run_until_quiet(100);
    end
  endtask

  // Write-back entries with victim trackers behind them
  task automatic directed_writeback();
    pass_t p;
    // a pass on line 6 evicts line 7 (same SLC set) into write-back entry 2
    p = new_pass(4, 6, 1, 1, 1, 1);
    p.wb = 1;
    p.wb_line = 7;
    p.wb_idx = 2;
    launch_q.push_back(p);
    run_until_quiet(100);
    // a pass on line 8 picks line 7 as SF victim: the victim tracker waits
    p = new_pass(5, 8, 1, 2, 0, 0);
    p.victim = 1;
    p.victim_line = 7;
    p.victim_trk = 6;
    p.victim_slc_v = 1;
    p.victim_slc_way = 12;
    launch_q.push_back(p);
    run_until_quiet(100);
    if (trk_state[6] != TRK_WAITER) $fatal(1, "tb_th_hazard: victim tracker did not wait");
    forced_wb_release.push_back(2);
    run_until_quiet(100);
    launch_q.push_back(replay_pass(6, 0, 0, 1, 12));
    run_until_quiet(100);
    // SF and SLC victim are the same line in one pass
    p = new_pass(7, 9, 1, 3, 1, 3);
    p.victim = 1;
    p.victim_line = 10;
    p.victim_trk = 8;
    p.wb = 1;
    p.wb_line = 10;
    p.wb_idx = 5;
    launch_q.push_back(p);
    run_until_quiet(100);
    if (trk_state[8] != TRK_WAITER)
      $fatal(1, "tb_th_hazard: victim did not queue behind write-back");
    // the write-back leaves and the victim tracker takes the line over
    p = new_pass(9, 11, 0, 0, 0, 0);
    launch_q.push_back(p);
    forced_wb_release.push_back(5);
    run_until_quiet(100);
    launch_q.push_back(replay_pass(8, 0, 0, 0, 0));
    forced_trk_release.push_back(4);
    forced_trk_release.push_back(5);
    forced_trk_release.push_back(6);
    forced_trk_release.push_back(7);
    forced_trk_release.push_back(8);
    forced_trk_release.push_back(9);
    run_until_quiet(200);
  endtask

  // Write-back entry record, taken from the first waiter and handed on
  task automatic expect_record(int e, bit sf_v, int sf_way);
    if (u_dut.entry_sf_valid_r[e] !== sf_v || (sf_v && int'(u_dut.entry_sf_way_r[e]) != sf_way))
    begin
      $fatal(1, "tb_th_hazard: cycle %0d entry %0d SF record %0b way %0d, expected %0b way %0d",
             cycle, e, u_dut.entry_sf_valid_r[e], u_dut.entry_sf_way_r[e], sf_v, sf_way);
    end
  endtask

  task automatic probe_lock(int line, bit locked, int way);
    pass_t p;
    p = new_pass(16, line, 0, 0, 0, 0);
    p.insert = 0;
    launch_q.push_back(p);
    run_cycle();
    run_cycle();
    if (!stage1.valid || stage1.trk != 16) $fatal(1, "tb_th_hazard: probe not launched");
    @(posedge clk);
    #1;
    if (p2_sf_lock[way] !== locked) begin
      $fatal(1, "tb_th_hazard: cycle %0d SF way %0d lock %0b, expected %0b", cycle, way,
             p2_sf_lock[way], locked);
    end
    run_until_quiet(20);
  endtask

  task automatic directed_wb_record();
    pass_t p;
    int wb;
    $display("tb_th_hazard: cycle %0d write-back record sequences", cycle);
    wb = int'(NUM_TRACKERS) + 9;

    // Line 3 evicts dirty line 0 from their shared SLC set. Line 0 sits in
    // another SF set, so the entry starts without a record.
    p = new_pass(13, 3, 1, 2, 1, 6);
    p.wb = 1;
    p.wb_line = 0;
    p.wb_idx = 9;
    launch_q.push_back(p);
    run_until_quiet(100);
    expect_record(wb, 0, 0);
    probe_lock(1, 0, 7);

    // the first waiter read line 0 in SF way 7 and locks it for the chain
    launch_q.push_back(new_pass(14, 0, 1, 7, 0, 0));
    run_until_quiet(100);
    expect_record(wb, 1, 7);
    probe_lock(1, 1, 7);
    probe_lock(2, 1, 7);

    // a second waiter leaves the record as it is
    launch_q.push_back(new_pass(15, 0, 1, 3, 0, 0));
    run_until_quiet(100);
    expect_record(wb, 1, 7);

    // the entry drains and its first waiter takes the record over
    forced_wb_release.push_back(9);
    run_until_quiet(100);
    expect_record(14, 1, 7);
    if (chain[0].size() != 2 || chain[0][0] != 14) $fatal(1, "tb_th_hazard: no hand-over");
    probe_lock(1, 1, 7);
    launch_q.push_back(replay_pass(14, 1, 7, 0, 0));
    run_until_quiet(100);

    // and on down the chain until it empties
    forced_trk_release.push_back(14);
    run_until_quiet(100);
    expect_record(15, 1, 7);
    probe_lock(1, 1, 7);
    launch_q.push_back(replay_pass(15, 1, 7, 0, 0));
    run_until_quiet(100);
    forced_trk_release.push_back(15);
    forced_trk_release.push_back(13);
    run_until_quiet(100);
    probe_lock(1, 0, 7);

    // A waiter that misses in the SF gives the entry no record, so the way
    // stays free
    p = new_pass(13, 4, 1, 2, 1, 6);
    p.wb = 1;
    p.wb_line = 1;
    p.wb_idx = 9;
    launch_q.push_back(p);
    launch_q.push_back(new_pass(14, 1, 0, 0, 0, 0));
    run_until_quiet(100);
    expect_record(wb, 0, 0);
    forced_wb_release.push_back(9);
    run_until_quiet(100);
    expect_record(14, 0, 0);
    launch_q.push_back(replay_pass(14, 1, 9, 0, 0));
    run_until_quiet(100);
    forced_trk_release.push_back(14);
    forced_trk_release.push_back(13);
    run_until_quiet(100);

    // The entry drains while its first waiter is at P1, P2 or P3. The waiter
    // becomes owner with its own record.
    for (int stage = 1; stage <= 3; stage++) begin
      p = new_pass(13, 5, 1, 2, 1, 6);
      p.wb = 1;
      p.wb_line = 2;
      p.wb_idx = 9;
      launch_q.push_back(p);
      run_until_quiet(100);
      p = new_pass(14, 2, 1, 11, 0, 0);
      p.release_stage = stage;
      p.release_entry = wb;
      launch_q.push_back(p);
      run_until_quiet(100);
      if (chain[2].size() != 1 || chain[2][0] != 14) $fatal(1, "tb_th_hazard: waiter lost");
      expect_record(14, 1, 11);
      launch_q.push_back(replay_pass(14, 1, 11, 0, 0));
      run_until_quiet(100);
      forced_trk_release.push_back(14);
      forced_trk_release.push_back(13);
      run_until_quiet(100);
    end
  endtask

  // Two releases and two wakes in one cycle
  task automatic directed_dual_release();
    pass_t p;
    int dual_count;
    p = new_pass(10, 0, 1, 4, 1, 4);
    p.wb = 1;
    p.wb_line = 2;
    p.wb_idx = 7;
    launch_q.push_back(p);
    launch_q.push_back(new_pass(11, 0, 0, 0, 0, 0));
    launch_q.push_back(new_pass(12, 2, 0, 0, 0, 0));
    run_until_quiet(100);
    dual_count = dual_wakes;
    forced_trk_release.push_back(10);
    forced_wb_release.push_back(7);
    run_until_quiet(100);
    if (dual_wakes == dual_count) $fatal(1, "tb_th_hazard: two wakes not reported together");
    launch_q.push_back(replay_pass(11, 0, 0, 0, 0));
    launch_q.push_back(replay_pass(12, 0, 0, 0, 0));
    run_until_quiet(100);
    forced_trk_release.push_back(11);
    forced_trk_release.push_back(12);
    run_until_quiet(100);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    apply_reset();
    directed_chain();
    directed_emptied();
    directed_writeback();
    directed_dual_release();
    directed_wb_record();
    for (int l = 0; l < NUM_LINES; l++) begin
      if (chain[l].size() != 0) $fatal(1, "tb_th_hazard: line %0d not drained", l);
    end

    $display("tb_th_hazard: cycle %0d random traffic", cycle);
    random_mode = 1;
    repeat (RANDOM_CYCLES) run_cycle();
    $display("tb_th_hazard: %0d passes, %0d hand-overs, %0d emptied-chain wakes", passes_done,
             handovers, emptied_wakes);
    $display("tb_th_hazard: %0d victim waits, %0d dual wakes, %0d write-back records",
             victim_waits_seen, dual_wakes, wb_records);
    if (handovers < 100 || emptied_wakes < 5 || victim_waits_seen < 20 || dual_wakes < 5 ||
        wb_records < 20) begin
      $fatal(1, "tb_th_hazard: random traffic too thin");
    end

    // reset in mid-traffic, then a pass in the first cycle after reset
    driving = 0;
    rst_n   = 0;
    @(negedge clk);
    apply_reset();
    random_mode = 0;
    launch_q.push_back(new_pass(1, 0, 1, 1, 1, 1));
    run_until_quiet(50);
    if (chain[0].size() != 1) $fatal(1, "tb_th_hazard: pass after reset lost");
    $display("PASS tb_th_hazard");
    $finish;
  end

endmodule
