// =============================================================================
// th_fv_hazard.sv : th_hazard chain order and record harness
// =============================================================================

module th_fv_hazard
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = 3,
    parameter int unsigned SF_SETS      = 4,
    parameter int unsigned SLC_SETS     = 2,
    parameter int unsigned WAKE_BOUND   = 4
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [63:0] i_stim,
    output logic [31:0] o_hits
);

  // One write-back entry, placed after the trackers in the hazard index
  localparam int unsigned WB_ENTRIES = 1;
  localparam int unsigned ENTRIES = NUM_TRACKERS + WB_ENTRIES;
  localparam int unsigned WB_ENTRY = NUM_TRACKERS;
  localparam int unsigned SF_SET_W = $clog2(SF_SETS);
  localparam int unsigned LINES = 4;

  typedef logic [1:0] line_t;
  typedef logic [1:0] entry_t;
  typedef logic [2:0] count_t;
  typedef logic [ENTRIES-1:0] entry_vec_t;

  if (ENTRIES > 4) begin : g_bad_entries
    $error("th_fv_hazard indexes at most four entries");
  end

  typedef enum logic [2:0] {
    TRK_IDLE   = 3'd0,
    TRK_PIPE   = 3'd1,
    TRK_WAITER = 3'd2,
    TRK_WOKEN  = 3'd3,
    TRK_OWNER  = 3'd4
  } trk_state_e;

  // ---------------------------------------------------------------------------
  // Lines
  // ---------------------------------------------------------------------------

  // Lines 0 and 1 share SF set 0. Line 2 is in SF set 2, which shares SLC set
  // 0 with them. Line 3 is alone in SLC set 1, so its passes overlap the
  // others in the pipeline. Lines 0 and 3 sit at the maintenance addresses of
  // their SLC sets, so a line compare on a maintenance pass would hit them.
  function automatic line_addr_t addr_of(line_t line);
    case (line)
      2'd0:    return line_addr_t'(0);
      2'd1:    return (line_addr_t'(2) << SF_SET_W) | line_addr_t'(0);
      2'd2:    return (line_addr_t'(1) << SF_SET_W) | line_addr_t'(2);
      default: return line_addr_t'(1);
    endcase
  endfunction

  function automatic logic same_sf_set(line_t a, line_t b);
    return (a == b) || ((a <= 2'd1) && (b <= 2'd1));
  endfunction

  function automatic logic same_slc_set(line_t a, line_t b);
    return (a == 2'd3) == (b == 2'd3);
  endfunction

  // Home ways, distinct within each set. They are fixed because drawing them
  // freely made the bounded check several times slower.
  way_t sf_home [LINES];
  way_t slc_home[LINES];

  assign sf_home[0]  = way_t'(5);
  assign sf_home[1]  = way_t'(10);
  assign sf_home[2]  = way_t'(5);
  assign sf_home[3]  = way_t'(15);
  assign slc_home[0] = way_t'(3);
  assign slc_home[1] = way_t'(12);
  assign slc_home[2] = way_t'(6);
  assign slc_home[3] = way_t'(3);

  // ---------------------------------------------------------------------------
  // Reference table
  // ---------------------------------------------------------------------------

  // Each line's entries form a queue in insertion order, owner first.
  // m_older[a][b] is set when entry a joined before entry b.
  logic       m_valid    [ENTRIES];
  line_t      m_line     [ENTRIES];
  entry_vec_t m_older    [ENTRIES];
  logic       m_sf_valid [ENTRIES];
  way_t       m_sf_way   [ENTRIES];
  logic       m_slc_valid[ENTRIES];
  way_t       m_slc_way  [ENTRIES];
  trk_state_e m_state    [NUM_TRACKERS];
  logic       m_seen     [NUM_TRACKERS];
  logic       m_due      [NUM_TRACKERS];
  logic [3:0] m_due_age  [NUM_TRACKERS];
  logic       m_wb_heir  [NUM_TRACKERS];

  logic       head_valid [LINES];
  entry_t     head       [LINES];
  entry_t     tail       [LINES];
  count_t     members    [LINES];

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      head_valid[l] = 1'b0;
      head[l]       = '0;
      tail[l]       = '0;
      members[l]    = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (m_valid[e] && (m_line[e] == line_t'(l))) begin
          logic first;
          logic last;
          first = 1'b1;
          last  = 1'b1;
          for (int f = 0; f < ENTRIES; f++) begin
            if (m_valid[f] && (f != e) && (m_line[f] == line_t'(l))) begin
              if (m_older[f][e]) first = 1'b0;
              if (m_older[e][f]) last = 1'b0;
            end
          end
          members[l] = members[l] + count_t'(1);
          if (first) begin
            head_valid[l] = 1'b1;
            head[l]       = entry_t'(e);
          end
          if (last) tail[l] = entry_t'(e);
        end
      end
    end
  end

  // Unit outputs
  logic                      hz_p2_match;
  hz_idx_t                   hz_p2_tail;
  logic                      hz_p2_own;
  logic       [ SF_WAYS-1:0] hz_p1_sf_lock;
  logic       [SLC_WAYS-1:0] hz_p1_slc_lock;
  logic                      hz_p1_own_sf_way_valid;
  way_t                      hz_p1_own_sf_way;
  logic                      hz_p2_own_sf_way_valid;
  way_t                      hz_p2_own_sf_way;
  logic                      hz_p2_own_slc_way_valid;
  way_t                      hz_p2_own_slc_way;
  logic       [ SF_WAYS-1:0] hz_p2_sf_lock;
  logic       [SLC_WAYS-1:0] hz_p2_slc_lock;
  logic                      hz_victim_waits;
  logic       [         1:0] hz_wake_valid;
  trk_idx_t   [         1:0] hz_wake_trk;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic p2_valid_r;
  entry_t p2_trk_r;
  line_t p2_line_r;
  logic p2_replay_r;
  logic p2_insert_r;
  logic p2_sf_valid_r;
  logic p2_slc_valid_r;
  logic p2_match_r;
  logic p2_own_r;
  entry_t p2_tail_r;
  logic p2_own_sf_valid_r;
  way_t p2_own_sf_way_r;
  logic p2_own_slc_valid_r;
  way_t p2_own_slc_way_r;
  logic [SF_WAYS-1:0] p2_sf_lock_r;
  logic [SLC_WAYS-1:0] p2_slc_lock_r;
  logic p2_wb_heir_r;
  logic p2_maint_r;
  logic p2_kept_lock_r;

  logic p3_valid_r;
  entry_t p3_trk_r;
  line_t p3_line_r;
  logic p3_replay_r;
  logic p3_insert_r;
  logic p3_match_r;
  logic p3_sf_valid_r;
  logic p3_slc_valid_r;
  logic p3_victim_r;
  line_t p3_victim_line_r;
  entry_t p3_victim_trk_r;
  logic p3_victim_slc_valid_r;
  logic p3_victim_chain_r;
  logic p3_maint_r;

  // A maintenance pass commits nothing of a tracker at P3
  logic p3_pass;
  assign p3_pass = p3_valid_r && !p3_maint_r;

  // Wakes seen this cycle
  logic wake_now[NUM_TRACKERS];
  logic wake_known;
  logic wake_distinct;

  always_comb begin
    for (int t = 0; t < NUM_TRACKERS; t++) wake_now[t] = 1'b0;
    wake_known = 1'b1;
    for (int w = 0; w < 2; w++) begin
      if (hz_wake_valid[w]) begin
        if (int'(hz_wake_trk[w]) < NUM_TRACKERS) begin
          if (!m_due[int'(hz_wake_trk[w])]) wake_known = 1'b0;
          wake_now[int'(hz_wake_trk[w])] = 1'b1;
        end else begin
          wake_known = 1'b0;
        end
      end
    end
    wake_distinct = !(hz_wake_valid[0] && hz_wake_valid[1] && (hz_wake_trk[0] == hz_wake_trk[1]));
  end

  // P1: the pass launched in the cycle before
  logic   launch;
  logic   launch_pass;
  logic   launch_maint;
  entry_t launch_trk;
  line_t  launch_line;
  logic   launch_replay;

  // P0 launch: a new pass of an idle tracker, the replay of a woken owner, or
  // a set/way maintenance pass. No pass enters while one of the same SF or SLC
  // set will be in P2 or P3 when it reaches P1, and a tracker launched in the
  // cycle before is not launched again.
  logic   launch0;
  logic   launch0_pass;
  logic   launch0_maint;
  entry_t launch0_trk;
  line_t  launch0_line;
  logic   launch0_replay;

  always_comb begin
    launch0_trk    = i_stim[4:3];
    launch0_replay = i_stim[5];
    launch0_maint  = i_stim[21];
    launch0        = 1'b0;
    launch0_line   = i_stim[2:1];

    // A maintenance pass names its SLC set through line 0 (set 0) or line 3
    // (set 1). It needs no tracker, so its tracker index is left free.
    if (launch0_maint) begin
      launch0        = i_stim[0];
      launch0_line   = i_stim[22] ? 2'd3 : 2'd0;
      launch0_replay = 1'b0;
    end else if (i_stim[0] && (int'(launch0_trk) < NUM_TRACKERS) &&
                 !(launch_pass && (launch_trk == launch0_trk))) begin
      if (launch0_replay) begin
        launch0 = (m_state[launch0_trk] == TRK_WOKEN) &&
            (m_seen[launch0_trk] || wake_now[launch0_trk]);
        launch0_line = m_line[launch0_trk];
      end else begin
        launch0 = (m_state[launch0_trk] == TRK_IDLE);
      end
    end
    if ((launch && same_slc_set(launch0_line, launch_line)) ||
        (p2_valid_r && same_slc_set(launch0_line, p2_line_r))) begin
      launch0 = 1'b0;
    end
    launch0_pass = launch0 && !launch0_maint;
  end

  // The P1 pass is the copy of the P0 inputs that th_hazard registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch       <= 1'b0;
      launch_maint <= 1'b0;
    end else begin
      launch       <= launch0;
      launch_maint <= launch0 && launch0_maint;
    end
    launch_trk    <= launch0_trk;
    launch_line   <= launch0_line;
    launch_replay <= launch0_replay;
  end

  assign launch_pass = launch && !launch_maint;

  // Maintenance address: SET in the SLC set bits, zero above
  function automatic line_addr_t maint_addr_of(line_t line);
    return (line == 2'd3) ? line_addr_t'(1) : line_addr_t'(0);
  endfunction

  // View of the launched pass at P1, expected at P2
  logic               view_match;
  logic               view_own;
  entry_t             view_tail;
  logic               view_own_sf_valid;
  way_t               view_own_sf_way;
  logic               view_own_slc_valid;
  way_t               view_own_slc_way;
  logic [SF_WAYS-1:0] view_sf_lock;
  logic [SLC_WAYS-1:0] view_slc_lock;
  logic               view_kept_lock;

  always_comb begin
    view_match         = 1'b0;
    view_own           = 1'b0;
    view_tail          = tail[launch_line];
    view_own_sf_valid  = 1'b0;
    view_own_sf_way    = '0;
    view_own_slc_valid = 1'b0;
    view_own_slc_way   = '0;
    if (head_valid[launch_line] && !launch_maint) begin
      if (head[launch_line] == launch_trk) begin
        view_own           = 1'b1;
        view_own_sf_valid  = m_sf_valid[launch_trk];
        view_own_sf_way    = m_sf_way[launch_trk];
        view_own_slc_valid = m_slc_valid[launch_trk];
        view_own_slc_way   = m_slc_way[launch_trk];
      end else begin
        view_match = 1'b1;
      end
    end
    view_sf_lock   = '0;
    view_slc_lock  = '0;
    view_kept_lock = 1'b0;
    // A maintenance pass has no line of its own, so every record of its SF
    // set and of its SLC set locks
    for (int l = 0; l < LINES; l++) begin
      if (((line_t'(l) != launch_line) || launch_maint) && head_valid[l]) begin
        if (same_sf_set(line_t'(l), launch_line) && m_sf_valid[head[l]]) begin
          view_sf_lock[m_sf_way[head[l]]] = 1'b1;
        end
        if (same_slc_set(line_t'(l), launch_line) && m_slc_valid[head[l]]) begin
          view_slc_lock[m_slc_way[head[l]]] = 1'b1;
          if (head[l] == WB_ENTRY) view_kept_lock = 1'b1;
        end
      end
    end
  end

  // P2 victim: the other line of SF set 0, while it is unlocked (no SF record
  // and no waiter), for an idle tracker not launched this cycle
  logic  victim;
  line_t victim_line;
  entry_t victim_trk;

  always_comb begin
    victim_line = p2_line_r ^ 2'd1;
    victim_trk  = i_stim[12:11];
    victim = p2_valid_r && (p2_insert_r || p2_replay_r) && i_stim[10] && (p2_line_r <= 2'd1) &&
        (int'(victim_trk) < NUM_TRACKERS) && (m_state[victim_trk] == TRK_IDLE) &&
        !(launch_pass && (launch_trk == victim_trk)) &&
        !(launch0_pass && (launch0_trk == victim_trk)) &&
        ((members[victim_line] == 0) ||
         ((members[victim_line] == 1) && !m_sf_valid[head[victim_line]]));
  end

  // P3 write-back entry: a line of the pass's SLC set with no chain, which
  // may be the pass's own SF victim
  logic  wb;
  line_t wb_line;
  logic  wb_found;
  logic  p3_waiter;
  logic  p3_slc_valid;

  always_comb begin
    wb_found = 1'b0;
    wb_line  = '0;
    if (p3_victim_r && i_stim[15] && (members[p3_victim_line_r] == 0)) begin
      wb_found = 1'b1;
      wb_line  = p3_victim_line_r;
    end
    for (int l = 0; l < LINES; l++) begin
      if (!wb_found && (line_t'(l) != p3_line_r) && same_slc_set(line_t'(l), p3_line_r) &&
          (members[l] == 0) && (i_stim[16] || (l >= 2))) begin
        wb_found = 1'b1;
        wb_line  = line_t'(l);
      end
    end
    wb = p3_pass && (p3_insert_r || p3_replay_r) && i_stim[14] && !m_valid[WB_ENTRY] && wb_found;

    // A pass waiting behind a lone write-back entry finds the line in the SLC
    // exactly when the entry kept its SLC way (set/way clean)
    p3_waiter    = p3_insert_r && p3_match_r;
    p3_slc_valid = p3_slc_valid_r;
    if (p3_waiter && (members[p3_line_r] == 1) && (head[p3_line_r] == WB_ENTRY)) begin
      p3_slc_valid = m_slc_valid[WB_ENTRY];
    end
  end

  // P3 maintenance write-back: WAY holds a dirty line of the pass's SLC set
  // with no chain, and the command cleans it. A clean keeps the line in WAY
  // and records the way; a clean and invalidate records none.
  logic  maint_wb;
  line_t maint_wb_line;
  logic  maint_wb_keep;

  always_comb begin
    maint_wb_line = i_stim[26:25];
    maint_wb_keep = i_stim[24];
    maint_wb = p3_valid_r && p3_maint_r && i_stim[23] && !m_valid[WB_ENTRY] &&
        same_slc_set(maint_wb_line, p3_line_r) && (members[maint_wb_line] == 0);
  end

  // Releases of an owner outside the pipeline and of the write-back entry
  logic trk_release;
  entry_t trk_release_idx;
  logic wb_release;

  always_comb begin
    trk_release_idx = i_stim[19:18];
    trk_release = i_stim[17] && (int'(trk_release_idx) < NUM_TRACKERS) &&
        (m_state[trk_release_idx] == TRK_OWNER) &&
        !(launch_pass && (launch_trk == trk_release_idx)) &&
        !(launch0_pass && (launch0_trk == trk_release_idx)) &&
        !(p2_valid_r && !p2_maint_r && (p2_trk_r == trk_release_idx)) &&
        !(p3_pass && (p3_trk_r == trk_release_idx));
    wb_release = i_stim[20] && m_valid[WB_ENTRY];
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  th_hazard #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .WB_ENTRIES  (WB_ENTRIES),
      .SF_SETS     (SF_SETS),
      .SLC_SETS    (SLC_SETS)
  ) u_hazard (
      .i_clk                    (i_clk),
      .i_rst_n                  (i_rst_n),
      .i_p0_valid               (launch0),
      .i_p0_addr                (launch0_maint ? maint_addr_of(launch0_line) : addr_of(launch0_line)),
      .i_p0_trk                 (trk_idx_t'(launch0_trk)),
      .i_p0_maint               (launch0_maint),
      .o_p1_sf_lock             (hz_p1_sf_lock),
      .o_p1_slc_lock            (hz_p1_slc_lock),
      .o_p1_own_sf_way_valid    (hz_p1_own_sf_way_valid),
      .o_p1_own_sf_way          (hz_p1_own_sf_way),
      .o_p2_match               (hz_p2_match),
      .o_p2_tail                (hz_p2_tail),
      .o_p2_own                 (hz_p2_own),
      .o_p2_own_slc_way_valid   (hz_p2_own_slc_way_valid),
      .o_p2_own_slc_way         (hz_p2_own_slc_way),
      .o_p2_slc_lock            (hz_p2_slc_lock),
      .i_p2_victim_valid        (victim),
      .i_p2_victim_addr         (addr_of(victim_line)),
      .i_p3_valid               (p3_pass),
      .i_p3_insert              (p3_insert_r),
      .i_p3_waiter              (p3_waiter),
      .i_p3_trk                 (trk_idx_t'(p3_trk_r)),
      .i_p3_addr                (addr_of(p3_line_r)),
      .i_p3_sf_way_valid        (p3_sf_valid_r),
      .i_p3_sf_way              (sf_home[p3_line_r]),
      .i_p3_slc_way_valid       (p3_slc_valid),
      .i_p3_slc_way             (slc_home[p3_line_r]),
      .i_p3_victim_valid        (p3_victim_r),
      .i_p3_victim_trk          (trk_idx_t'(p3_victim_trk_r)),
      .i_p3_victim_slc_way_valid(p3_victim_slc_valid_r),
      .i_p3_victim_slc_way      (slc_home[p3_victim_line_r]),
      .o_p3_victim_waits        (hz_victim_waits),
      .i_p3_wb_valid            (wb || maint_wb),
      .i_p3_wb                  (wb_idx_t'(0)),
      .i_p3_wb_addr             (addr_of(maint_wb ? maint_wb_line : wb_line)),
      .i_p3_wb_on_victim        ((maint_wb ? maint_wb_line : wb_line) == p3_victim_line_r),
      .i_p3_wb_slc_way_valid    (maint_wb && maint_wb_keep),
      .i_p3_wb_slc_way          (slc_home[maint_wb_line]),
      .i_trk_release_valid      (trk_release),
      .i_trk_release            (trk_idx_t'(trk_release_idx)),
      .i_wb_release_valid       (wb_release),
      .i_wb_release             (wb_idx_t'(0)),
      .o_wake_valid             (hz_wake_valid),
      .o_wake_trk               (hz_wake_trk)
  );

  // The SF masks and record leave th_hazard at P1 and are checked at P2
  always_ff @(posedge i_clk) begin
    hz_p2_sf_lock          <= hz_p1_sf_lock;
    hz_p2_own_sf_way_valid <= hz_p1_own_sf_way_valid;
    hz_p2_own_sf_way       <= hz_p1_own_sf_way;
  end

  // ---------------------------------------------------------------------------
  // Reference update
  // ---------------------------------------------------------------------------

  // Order within a cycle: wakes seen, releases, the P3 pass, the write-back
  // entry, the victim tracker
  logic       n_valid    [ENTRIES];
  line_t      n_line     [ENTRIES];
  entry_vec_t n_older    [ENTRIES];
  logic       n_sf_valid [ENTRIES];
  way_t       n_sf_way   [ENTRIES];
  logic       n_slc_valid[ENTRIES];
  way_t       n_slc_way  [ENTRIES];
  trk_state_e n_state    [NUM_TRACKERS];
  logic       n_seen     [NUM_TRACKERS];
  logic       n_due      [NUM_TRACKERS];
  logic       n_wb_heir  [NUM_TRACKERS];

  function automatic logic chain_empty(line_t line);
    logic empty;
    empty = 1'b1;
    for (int e = 0; e < ENTRIES; e++) if (n_valid[e] && (n_line[e] == line)) empty = 1'b0;
    return empty;
  endfunction

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      n_valid[e]     = m_valid[e];
      n_line[e]      = m_line[e];
      n_older[e]     = m_older[e];
      n_sf_valid[e]  = m_sf_valid[e];
      n_sf_way[e]    = m_sf_way[e];
      n_slc_valid[e] = m_slc_valid[e];
      n_slc_way[e]   = m_slc_way[e];
    end
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      n_state[t]   = m_state[t];
      n_seen[t]    = m_seen[t] || wake_now[t];
      n_due[t]     = m_due[t] && !wake_now[t];
      n_wb_heir[t] = m_wb_heir[t];
    end

    // Launches
    if (launch_pass) n_state[launch_trk] = TRK_PIPE;
    if (victim) n_state[victim_trk] = TRK_PIPE;

    // Releases, the oldest waiter inherits the record
    for (int r = 0; r < 2; r++) begin
      logic doit;
      int   gone;
      logic heir_found;
      int   heir;
      doit = (r == 0) ? trk_release : wb_release;
      gone = (r == 0) ? int'(trk_release_idx) : WB_ENTRY;
      if (doit) begin
        heir_found = 1'b0;
        heir = 0;
        for (int f = 0; f < ENTRIES; f++) begin
          if (n_valid[f] && (f != gone) && (n_line[f] == n_line[gone])) begin
            logic first;
            first = 1'b1;
            for (int g = 0; g < ENTRIES; g++) begin
              if (n_valid[g] && (g != gone) && (g != f) && (n_line[g] == n_line[gone]) &&
                  n_older[g][f]) begin
                first = 1'b0;
              end
            end
            if (first) begin
              heir_found = 1'b1;
              heir = f;
            end
          end
        end
        if (heir_found && (heir < NUM_TRACKERS)) begin
          n_sf_valid[heir]  = n_sf_valid[gone];
          n_sf_way[heir]    = n_sf_way[gone];
          n_slc_valid[heir] = n_slc_valid[gone];
          n_slc_way[heir]   = n_slc_way[gone];
          n_state[heir]     = TRK_WOKEN;
          n_seen[heir]      = 1'b0;
          n_due[heir]       = 1'b1;
          n_wb_heir[heir]   = (gone == WB_ENTRY);
        end
        n_valid[gone]     = 1'b0;
        n_sf_valid[gone]  = 1'b0;
        n_slc_valid[gone] = 1'b0;
        if (gone < NUM_TRACKERS) n_state[gone] = TRK_IDLE;
      end
    end

    // P3 pass
    if (p3_pass) begin
      if (p3_insert_r) begin
        if (p3_waiter && !chain_empty(p3_line_r)) begin
          if ((members[p3_line_r] == 1) && (head[p3_line_r] == WB_ENTRY) && n_valid[WB_ENTRY]) begin
            n_sf_valid[WB_ENTRY]  = p3_sf_valid_r;
            n_sf_way[WB_ENTRY]    = sf_home[p3_line_r];
            n_slc_valid[WB_ENTRY] = p3_slc_valid;
            n_slc_way[WB_ENTRY]   = slc_home[p3_line_r];
          end
          n_sf_valid[p3_trk_r]  = 1'b0;
          n_slc_valid[p3_trk_r] = 1'b0;
          n_state[p3_trk_r]     = TRK_WAITER;
        end else begin
          n_sf_valid[p3_trk_r]  = p3_sf_valid_r;
          n_sf_way[p3_trk_r]    = sf_home[p3_line_r];
          n_slc_valid[p3_trk_r] = p3_slc_valid;
          n_slc_way[p3_trk_r]   = slc_home[p3_line_r];
          n_state[p3_trk_r]     = TRK_OWNER;

          // Chain emptied since P1: the waiter is owner and replays
          if (p3_waiter) begin
            n_state[p3_trk_r] = TRK_WOKEN;
            n_seen[p3_trk_r]  = 1'b0;
            n_due[p3_trk_r]   = 1'b1;
          end
        end
        for (int f = 0; f < ENTRIES; f++) begin
          n_older[f][p3_trk_r] = 1'b1;
        end
        n_older[p3_trk_r]   = '0;
        n_valid[p3_trk_r]   = 1'b1;
        n_line[p3_trk_r]    = p3_line_r;
        n_wb_heir[p3_trk_r] = 1'b0;
      end else if (p3_replay_r) begin
        n_sf_valid[p3_trk_r]  = p3_sf_valid_r;
        n_sf_way[p3_trk_r]    = sf_home[p3_line_r];
        n_slc_valid[p3_trk_r] = p3_slc_valid;
        n_slc_way[p3_trk_r]   = slc_home[p3_line_r];
        n_state[p3_trk_r]     = TRK_OWNER;
        n_wb_heir[p3_trk_r]   = 1'b0;
      end else begin
        n_state[p3_trk_r] = TRK_IDLE;
      end
    end

    // Write-back entry, owner without a record unless a clean kept its way
    if (wb || maint_wb) begin
      for (int f = 0; f < ENTRIES; f++) n_older[f][WB_ENTRY] = 1'b1;
      n_older[WB_ENTRY]     = '0;
      n_valid[WB_ENTRY]     = 1'b1;
      n_line[WB_ENTRY]      = maint_wb ? maint_wb_line : wb_line;
      n_sf_valid[WB_ENTRY]  = 1'b0;
      n_slc_valid[WB_ENTRY] = maint_wb && maint_wb_keep;
      n_slc_way[WB_ENTRY]   = slc_home[maint_wb_line];
    end

    // Victim tracker, behind a write-back entry still holding its line
    if (p3_victim_r) begin
      if (!chain_empty(p3_victim_line_r)) begin
        n_sf_valid[p3_victim_trk_r]  = 1'b0;
        n_slc_valid[p3_victim_trk_r] = 1'b0;
        n_state[p3_victim_trk_r]     = TRK_WAITER;
      end else begin
        n_sf_valid[p3_victim_trk_r]  = 1'b0;
        n_slc_valid[p3_victim_trk_r] = p3_victim_slc_valid_r;
        n_slc_way[p3_victim_trk_r]   = slc_home[p3_victim_line_r];
        n_state[p3_victim_trk_r]     = TRK_OWNER;
        if (p3_victim_chain_r) begin
          n_state[p3_victim_trk_r] = TRK_WOKEN;
          n_seen[p3_victim_trk_r]  = 1'b0;
          n_due[p3_victim_trk_r]   = 1'b1;
        end
      end
      for (int f = 0; f < ENTRIES; f++) n_older[f][p3_victim_trk_r] = 1'b1;
      n_older[p3_victim_trk_r]   = '0;
      n_valid[p3_victim_trk_r]   = 1'b1;
      n_line[p3_victim_trk_r]    = p3_victim_line_r;
      n_wb_heir[p3_victim_trk_r] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        m_valid[e]     <= 1'b0;
        m_line[e]      <= '0;
        m_older[e]     <= '0;
        m_sf_valid[e]  <= 1'b0;
        m_sf_way[e]    <= '0;
        m_slc_valid[e] <= 1'b0;
        m_slc_way[e]   <= '0;
      end
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        m_state[t]   <= TRK_IDLE;
        m_seen[t]    <= 1'b0;
        m_due[t]     <= 1'b0;
        m_due_age[t] <= '0;
        m_wb_heir[t] <= 1'b0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        m_valid[e]     <= n_valid[e];
        m_line[e]      <= n_line[e];
        m_older[e]     <= n_older[e];
        m_sf_valid[e]  <= n_sf_valid[e];
        m_sf_way[e]    <= n_sf_way[e];
        m_slc_valid[e] <= n_slc_valid[e];
        m_slc_way[e]   <= n_slc_way[e];
      end
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        m_state[t]   <= n_state[t];
        m_seen[t]    <= n_seen[t];
        m_due[t]     <= n_due[t];
        m_due_age[t] <= (n_due[t] && m_due[t] && (m_due_age[t] != 4'hf)) ? m_due_age[t] + 4'd1 : '0;
        m_wb_heir[t] <= n_wb_heir[t];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r            <= 1'b0;
      p3_valid_r            <= 1'b0;
      p3_victim_r           <= 1'b0;
      p2_maint_r            <= 1'b0;
      p3_maint_r            <= 1'b0;
    end else begin
      p2_maint_r            <= launch && launch_maint;
      p3_maint_r            <= p2_maint_r;
      p2_valid_r            <= launch;
      p3_valid_r            <= p2_valid_r;
      p3_victim_r           <= victim;
    end
    p2_trk_r              <= launch_trk;
    p2_line_r             <= launch_line;
    p2_replay_r           <= launch_replay;
    p2_insert_r           <= !launch_maint && !launch_replay && (i_stim[6] || i_stim[7]);
    p2_sf_valid_r         <= i_stim[8];
    p2_slc_valid_r        <= i_stim[9];
    p2_match_r            <= view_match;
    p2_own_r              <= view_own;
    p2_tail_r             <= view_tail;
    p2_own_sf_valid_r     <= view_own_sf_valid;
    p2_own_sf_way_r       <= view_own_sf_way;
    p2_own_slc_valid_r    <= view_own_slc_valid;
    p2_own_slc_way_r      <= view_own_slc_way;
    p2_sf_lock_r          <= view_sf_lock;
    p2_slc_lock_r         <= view_slc_lock;
    p2_kept_lock_r        <= view_kept_lock;
    p2_wb_heir_r          <= !launch_maint && launch_replay && m_wb_heir[launch_trk];
    p3_trk_r              <= p2_trk_r;
    p3_line_r             <= p2_line_r;
    p3_replay_r           <= p2_replay_r;
    p3_insert_r           <= p2_insert_r;
    p3_match_r            <= p2_match_r;
    p3_sf_valid_r         <= p2_sf_valid_r;
    p3_slc_valid_r        <= p2_slc_valid_r;
    p3_victim_line_r      <= victim_line;
    p3_victim_trk_r       <= victim_trk;
    p3_victim_slc_valid_r <= i_stim[13];
    p3_victim_chain_r     <= members[victim_line] != 0;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // p_owner      match and own at P2 agree with the queue at P1, so a line
  //              never has a second owner
  // p_tail       a waiter links behind the last entry of its line
  // p_wake_order only the head of a queue that was handed the line is woken
  // p_wake_once  no tracker is woken twice or on both lanes
  // p_wake_bound a hand-over is woken within WAKE_BOUND cycles
  // p_record     own record and lock masks follow the queue's records,
  //              including the way a write-back entry takes from its first
  //              waiter and passes on
  // p_victim     a victim tracker waits exactly when its line has a chain
  // p_maint      a maintenance pass sees no match, no own record, and lock
  //              masks of every record in its SF set and in its SLC set, the
  //              way kept by a set/way clean included
  logic owner_ok;
  logic maint_ok;
  logic tail_ok;
  logic record_ok;
  logic wake_bound_ok;
  logic victim_ok;
  logic wb_handoff;

  assign owner_ok = !p2_valid_r || ((hz_p2_match == p2_match_r) && (hz_p2_own == p2_own_r));
  assign tail_ok = !p2_valid_r || !(p2_match_r || p2_own_r) || (hz_p2_tail == hz_idx_t'(p2_tail_r));
  assign record_ok = !p2_valid_r || p2_maint_r || (
      (hz_p2_own_sf_way_valid == p2_own_sf_valid_r) &&
      (hz_p2_own_slc_way_valid == p2_own_slc_valid_r) &&
      (!p2_own_sf_valid_r || (hz_p2_own_sf_way == p2_own_sf_way_r)) &&
      (!p2_own_slc_valid_r || (hz_p2_own_slc_way == p2_own_slc_way_r)) &&
      (hz_p2_sf_lock == p2_sf_lock_r) && (hz_p2_slc_lock == p2_slc_lock_r));
  assign maint_ok = !p2_valid_r || !p2_maint_r || (
      !hz_p2_match && !hz_p2_own && !hz_p2_own_sf_way_valid && !hz_p2_own_slc_way_valid &&
      (hz_p2_sf_lock == p2_sf_lock_r) && (hz_p2_slc_lock == p2_slc_lock_r));
  assign victim_ok = !p3_victim_r ||
      (hz_victim_waits == (p3_victim_chain_r || (wb && (wb_line == p3_victim_line_r))));

  always_comb begin
    wake_bound_ok = 1'b1;
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (m_due[t] && (int'(m_due_age[t]) >= WAKE_BOUND)) wake_bound_ok = 1'b0;
    end
  end

  assign wb_handoff = p2_valid_r && p2_wb_heir_r && p2_own_sf_valid_r;

  // A pass of another line locked out of the way that a set/way clean kept
  logic kept_lock;
  assign kept_lock = p2_valid_r && !p2_maint_r && p2_kept_lock_r;

  // A maintenance pass that finds an SF way of its set locked
  logic maint_sf_lock;
  assign maint_sf_lock = p2_valid_r && p2_maint_r && (p2_sf_lock_r != '0);

  logic [31:0] hits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hits_r <= '0;
    else if (wb_handoff || kept_lock) hits_r <= hits_r + 32'd1;
  end

  assign o_hits = hits_r;

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      p_owner : assert (owner_ok);
      p_tail : assert (tail_ok);
      p_wake_order : assert (wake_known);
      p_wake_once : assert (wake_distinct);
      p_wake_bound : assert (wake_bound_ok);
      p_record : assert (record_ok);
      p_victim : assert (victim_ok);
      p_maint : assert (maint_ok);
      c_wb_handoff : cover (wb_handoff);
      c_kept_lock : cover (kept_lock);
      c_maint_sf_lock : cover (maint_sf_lock);
    end
  end
`else
  a_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p2_valid_r |-> (hz_p2_match == p2_match_r) && (hz_p2_own == p2_own_r));
  a_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && (p2_match_r || p2_own_r)) |-> hz_p2_tail == hz_idx_t'(p2_tail_r));
  a_wake_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_known);
  a_wake_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_distinct);
  a_wake_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wake_bound_ok);
  a_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_ok);
  a_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p3_victim_r |-> hz_victim_waits == (p3_victim_chain_r || (wb && (wb_line == p3_victim_line_r))));
  a_maint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && p2_maint_r) |-> !hz_p2_match && !hz_p2_own && !hz_p2_own_sf_way_valid &&
      !hz_p2_own_slc_way_valid && (hz_p2_sf_lock == p2_sf_lock_r) &&
      (hz_p2_slc_lock == p2_slc_lock_r));
`endif

endmodule
