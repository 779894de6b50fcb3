// =============================================================================
// th_ingress_retry.sv : pending retries, class queues and credit grants
// =============================================================================

module th_ingress_retry
  import th_pkg::*;
#(
    parameter int unsigned SLOTS = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [11:0] i_age_limit,

    // RetryAck sent
    input logic                                   i_retry_valid,
    input cluster_t                               i_retry_cluster,
    input logic     [$clog2(NUM_QOS_CLASSES)-1:0] i_retry_class,

    // grant choice, made one cycle ahead of the grant
    input  logic     [        NUM_QOS_CLASSES-1:0] i_may_take,
    output logic                                   o_grant_req,
    output cluster_t                               o_grant_cluster,
    output logic     [$clog2(NUM_QOS_CLASSES)-1:0] o_grant_class,
    input  logic                                   i_grant_fire,

    // outstanding grant of the request at the head
    input  cluster_t                               i_query_cluster,
    input  logic     [$clog2(NUM_QOS_CLASSES)-1:0] i_query_class,
    output logic                                   o_query_granted,
    input  logic                                   i_consume,

    output logic [NUM_QOS_CLASSES-1:0] o_class_waiting
);

  localparam int unsigned CLASSES = NUM_QOS_CLASSES;
  localparam int unsigned CLASS_W = $clog2(CLASSES);
  localparam int unsigned ENTRIES = CLASSES * NUM_CLUSTERS;
  localparam int unsigned ENTRY_W = CLASS_W + CLUSTER_W;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned OVERFLOW_W = 9;
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned STORE_W = $clog2(SLOTS);
  localparam int unsigned AHEAD = 3;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [OVERFLOW_W-1:0] overflow_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [STORE_W-1:0] store_slot_t;
  typedef logic [1:0] ahead_n_t;
  typedef logic [STORE_W:0] stored_n_t;

  typedef struct packed {
    cluster_t cluster;
    stamp_t   stamp;
  } retry_t;

  typedef struct packed {
    retry_t retry;
    store_slot_t next;
  } stored_t;

  localparam int unsigned STORED_W = $bits(stored_t);

  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS = SLOTS / GROUP;
  localparam int unsigned GROUPS_W = $clog2(GROUPS);

  if ((SLOTS % GROUP != 0) || (GROUPS < 2) || (GROUPS > GROUP)) begin : g_bad_slots
    $error("th_ingress_retry SLOTS must be 32 to 256 in steps of 16");
  end

  // ---------------------------------------------------------------------------
  // Granted counts per class and cluster
  // ---------------------------------------------------------------------------

  // PCrdGrant sent, the re-sent request not yet taken. Each count changes at
  // one entry per event, so one adder per event serves all of them.
  count_t [ENTRIES-1:0] granted_r;
  logic   [ENTRIES-1:0] granted_nz_r;

  entry_t               grant_entry;
  entry_t               query_entry;
  logic   [ENTRIES-1:0] grant_onehot;
  logic   [ENTRIES-1:0] query_onehot;
  count_t               granted_count;
  count_t               query_count;
  logic                 granted_hold;

  assign grant_entry = {o_grant_class, o_grant_cluster};
  assign query_entry = {i_query_class, i_query_cluster};

  // One-hot AND-OR reads of the two entries an event can touch
  always_comb begin
    granted_count = '0;
    query_count   = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      grant_onehot[e] = grant_entry == entry_t'(e);
      query_onehot[e] = query_entry == entry_t'(e);
      granted_count   = granted_count | (grant_onehot[e] ? granted_r[e] : '0);
      query_count     = query_count | (query_onehot[e] ? granted_r[e] : '0);
    end
  end

  // The sums are formed before the late grant decision, which only enables
  // the write.
  count_t granted_up;
  count_t granted_down;

  assign granted_up   = granted_count + count_t'(1);
  assign granted_down = query_count - count_t'(1);

  // A grant and a re-send of one entry in one cycle cancel
  assign granted_hold = i_grant_fire && i_consume && (grant_entry == query_entry);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      granted_r    <= '0;
      granted_nz_r <= '0;
    end else if (!granted_hold) begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (i_grant_fire && grant_onehot[e]) begin
          granted_r[e]    <= granted_up;
          granted_nz_r[e] <= 1'b1;
        end else if (i_consume && query_onehot[e]) begin
          granted_r[e]    <= granted_down;
          granted_nz_r[e] <= granted_down != '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retry store
  // ---------------------------------------------------------------------------

  // Each RetryAck is its own entry. The first AHEAD entries of a class sit in
  // flops and the rest in a linked list in a RAM that all classes share. Each
  // class keeps one empty row at its tail, so a push writes a single row.
  stamp_t                 now_r;
  logic                   pick_valid;
  logic     [CLASS_W-1:0] pick_class;
  cluster_t               pick_cluster;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) now_r <= '0;
    else now_r <= now_r + stamp_t'(1);
  end

  retry_t                               push_entry;
  logic                                 free_any;
  store_slot_t                          free_slot;
  logic        [  SLOTS-1:0]            free_r;
  logic        [  SLOTS-1:0]            free_nxt;

  retry_t      [CLASSES-1:0][AHEAD-1:0] ahead_r;
  retry_t      [CLASSES-1:0][AHEAD-1:0] ahead_nxt;
  ahead_n_t    [CLASSES-1:0]            ahead_count_r;
  ahead_n_t    [CLASSES-1:0]            ahead_count_nxt;
  stored_n_t   [CLASSES-1:0]            stored_count_r;
  stored_n_t   [CLASSES-1:0]            stored_count_nxt;
  store_slot_t [CLASSES-1:0]            stored_head_r;
  store_slot_t [CLASSES-1:0]            stored_head_nxt;
  store_slot_t [CLASSES-1:0]            stored_tail_r;
  store_slot_t [CLASSES-1:0]            stored_tail_nxt;

  logic                                 refill_r;
  logic        [CLASS_W-1:0]            refill_class_r;
  logic                                 refill_issue;
  stored_t                              refill_data;
  stored_t                              read_data;
  store_slot_t                          read_slot;
  logic                                 bypass_r;
  stored_t                              bypass_data_r;

  logic                                 write_r;
  logic                                 write_nxt;
  store_slot_t                          write_slot_r;
  store_slot_t                          write_slot_nxt;
  stored_t                              write_data_r;
  stored_t                              write_data_nxt;

  logic        [CLASSES-1:0]            queue_room;
  logic        [CLASSES-1:0]            class_overflow;
  logic                                 retry_overflow;
  logic                                 move_fire;
  logic        [CLASS_W-1:0]            move_class_r;
  cluster_t                             move_cluster_r;
  logic        [CLASSES-1:0]            queue_push;
  retry_t                               queue_entry;

  assign push_entry = '{cluster: i_retry_cluster, stamp: now_r};

  // Lowest free slot, picked in groups of 16 so that no carry runs across
  // the whole mask
  typedef logic [GROUP-1:0] group_mask_t;
  typedef logic [GROUP_W-1:0] group_idx_t;

  function automatic group_idx_t lowest_set(group_mask_t mask);
    group_mask_t lowest;
    group_idx_t  index;
    lowest = mask & (~mask + group_mask_t'(1));
    index  = '0;
    for (int b = 0; b < GROUP_W; b++) begin
      for (int i = 0; i < GROUP; i++) if (((i >> b) & 1) == 1) index[b] = index[b] | lowest[i];
    end
    return index;
  endfunction

  group_mask_t              group_any;
  group_idx_t  [GROUPS-1:0] group_low;
  group_idx_t               group_pick;

  always_comb begin
    group_any = '0;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |free_r[g*GROUP+:GROUP];
      group_low[g] = lowest_set(free_r[g*GROUP+:GROUP]);
    end
    group_pick = lowest_set(group_any);
  end

  assign free_any  = group_any != '0;
  assign free_slot = {group_pick[GROUPS_W-1:0], group_low[group_pick[GROUPS_W-1:0]]};

  // Room in a class queue, judged before this cycle's grant. A grant only
  // adds room, so the push below always finds the place promised here.
  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      queue_room[c] = free_any || ((stored_count_r[c] == '0) &&
          (int'(ahead_count_r[c]) + int'(refill_r && (refill_class_r == CLASS_W'(c))) < AHEAD));
    end
  end

  // A retry of a class with retries in overflow joins them, to keep the
  // class in RetryAck order as far as the counts allow.
  assign retry_overflow = class_overflow[i_retry_class] || !queue_room[i_retry_class];

  // A move never shares a cycle with a RetryAck, so one write port serves both
  assign queue_entry = move_fire ? '{cluster: move_cluster_r, stamp: now_r} : push_entry;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      queue_push[c] = (i_retry_valid && !retry_overflow && (i_retry_class == CLASS_W'(c))) ||
          (move_fire && (move_class_r == CLASS_W'(c)));
    end
  end

  // A row read in the cycle it is written comes from the write register
  assign refill_data = bypass_r ? bypass_data_r : read_data;

  // The read is made for the class chosen last cycle before it is known
  // whether the grant fires, because the late grant may only reach flops.
  assign read_slot = (refill_r && (refill_class_r == pick_class)) ? refill_data.next
                                                                  : stored_head_r[pick_class];
  assign refill_issue = i_grant_fire && (stored_count_r[o_grant_class] != '0);

  always_comb begin
    ahead_nxt        = ahead_r;
    ahead_count_nxt  = ahead_count_r;
    stored_count_nxt = stored_count_r;
    stored_head_nxt  = stored_head_r;
    stored_tail_nxt  = stored_tail_r;
    free_nxt         = free_r;
    write_nxt        = 1'b0;
    write_slot_nxt   = write_slot_r;
    write_data_nxt   = write_data_r;

    for (int c = 0; c < CLASSES; c++) begin
      logic     pop;
      logic     push;
      ahead_n_t count;

      pop   = i_grant_fire && (o_grant_class == CLASS_W'(c));
      push  = queue_push[c];
      count = ahead_count_r[c];

      // grant
      if (pop) begin
        for (int a = 0; a < AHEAD - 1; a++) ahead_nxt[c][a] = ahead_r[c][a+1];
        count = count - ahead_n_t'(1);
        if (stored_count_r[c] != '0) stored_count_nxt[c] = stored_count_r[c] - stored_n_t'(1);
      end

      // refill from the store
      if (refill_r && (refill_class_r == CLASS_W'(c))) begin
        ahead_nxt[c][count] = refill_data.retry;
        count               = count + ahead_n_t'(1);
        stored_head_nxt[c]  = refill_data.next;
      end

      // RetryAck or overflow move
      if (push) begin
        if ((stored_count_r[c] == '0) && (count < ahead_n_t'(AHEAD))) begin
          ahead_nxt[c][count] = queue_entry;
          count               = count + ahead_n_t'(1);
        end else begin
          write_nxt           = 1'b1;
          write_slot_nxt      = stored_tail_r[c];
          write_data_nxt      = '{retry: queue_entry, next: free_slot};
          stored_tail_nxt[c]  = free_slot;
          free_nxt[free_slot] = 1'b0;
          stored_count_nxt[c] = stored_count_nxt[c] + stored_n_t'(1);
        end
      end

      ahead_count_nxt[c] = count;
    end

    if (refill_issue) free_nxt[read_slot] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ahead_count_r  <= '0;
      stored_count_r <= '0;
      refill_r       <= 1'b0;
      refill_class_r <= '0;
      bypass_r       <= 1'b0;
      write_r        <= 1'b0;
      free_r         <= '1;
      for (int c = 0; c < CLASSES; c++) begin
        stored_head_r[c] <= store_slot_t'(c);
        stored_tail_r[c] <= store_slot_t'(c);
        free_r[c]        <= 1'b0;
      end
    end else begin
      ahead_count_r  <= ahead_count_nxt;
      stored_count_r <= stored_count_nxt;
      stored_head_r  <= stored_head_nxt;
      stored_tail_r  <= stored_tail_nxt;
      free_r         <= free_nxt;
      refill_r       <= refill_issue;
      refill_class_r <= o_grant_class;
      bypass_r       <= write_r && (write_slot_r == read_slot);
      write_r        <= write_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ahead_r       <= ahead_nxt;
    write_slot_r  <= write_slot_nxt;
    write_data_r  <= write_data_nxt;
    bypass_data_r <= write_data_r;
  end

  th_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(STORED_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_wr_en  (write_r),
      .i_wr_addr(write_slot_r),
      .i_wr_mask('1),
      .i_wr_data(write_data_r),
      .i_rd_en  (1'b1),
      .i_rd_addr(read_slot),
      .o_rd_data(read_data)
  );

  logic     [CLASSES-1:0] head_valid;
  cluster_t [CLASSES-1:0] head_cluster;
  stamp_t   [CLASSES-1:0] head_age;
  logic     [CLASSES-1:0] head_aged;
  logic     [CLASSES-1:0] next_valid;
  cluster_t [CLASSES-1:0] next_cluster;
  stamp_t   [CLASSES-1:0] next_age;
  logic     [CLASSES-1:0] next_aged;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      head_valid[c]   = ahead_count_r[c] != '0;
      head_cluster[c] = ahead_r[c][0].cluster;
      head_age[c]     = now_r - ahead_r[c][0].stamp;
      head_aged[c]    = head_age[c] >= stamp_t'(i_age_limit);
      next_valid[c]   = ahead_count_r[c] > ahead_n_t'(1);
      next_cluster[c] = ahead_r[c][1].cluster;
      next_age[c]     = now_r - ahead_r[c][1].stamp;
      next_aged[c]    = next_age[c] >= stamp_t'(i_age_limit);
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow counts per class and cluster
  // ---------------------------------------------------------------------------

  // Retries that found no room in their class queue. A grant names only a
  // class and a cluster, so a count loses nothing but the order between
  // clusters. 9 bits hold the 256 TxnIDs of one cluster.
  overflow_t [ENTRIES-1:0] overflow_r;
  logic      [ENTRIES-1:0] overflow_nz_r;

  entry_t                  retry_entry;
  entry_t                  move_entry;
  logic      [ENTRIES-1:0] retry_onehot;
  logic      [ENTRIES-1:0] move_onehot;
  overflow_t               retry_count;
  overflow_t               move_count;
  overflow_t               overflow_up;
  overflow_t               overflow_down;
  logic                    overflow_add;

  assign retry_entry  = {i_retry_class, i_retry_cluster};
  assign move_entry   = {move_class_r, move_cluster_r};
  assign overflow_add = i_retry_valid && retry_overflow;

  always_comb begin
    retry_count = '0;
    move_count  = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      retry_onehot[e] = retry_entry == entry_t'(e);
      move_onehot[e]  = move_entry == entry_t'(e);
      retry_count     = retry_count | (retry_onehot[e] ? overflow_r[e] : '0);
      move_count      = move_count | (move_onehot[e] ? overflow_r[e] : '0);
    end
  end

  assign overflow_up   = retry_count + overflow_t'(1);
  assign overflow_down = move_count - overflow_t'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r    <= '0;
      overflow_nz_r <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (overflow_add && retry_onehot[e]) begin
          overflow_r[e]    <= overflow_up;
          overflow_nz_r[e] <= 1'b1;
        end else if (move_fire && move_onehot[e]) begin
          overflow_r[e]    <= overflow_down;
          overflow_nz_r[e] <= overflow_down != '0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      class_overflow[c] = overflow_nz_r[c*NUM_CLUSTERS+:NUM_CLUSTERS] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Overflow moves
  // ---------------------------------------------------------------------------

  // The class and cluster to move are picked from flops and registered, and
  // the move fires in the next cycle if its class still has room and no
  // RetryAck is loaded. The pick made in the cycle of a move is stale, so at
  // most one move is made every second cycle.
  typedef logic [NUM_CLUSTERS-1:0] cluster_mask_t;
  typedef logic [CLASSES-1:0] class_mask_t;

  function automatic cluster_t next_cluster_after(cluster_mask_t mask, cluster_t last);
    cluster_mask_t above;
    cluster_t      pick;
    above = mask & ~((cluster_mask_t'(2) << last) - cluster_mask_t'(1));
    if (above == '0) above = mask;
    pick = '0;
    for (int i = NUM_CLUSTERS - 1; i >= 0; i--) if (above[i]) pick = cluster_t'(i);
    return pick;
  endfunction

  logic     [CLASSES-1:0] move_ready;
  logic     [CLASSES-1:0] move_above;
  logic     [CLASS_W-1:0] move_class;
  cluster_t [CLASSES-1:0] move_cluster;
  logic                   move_valid_r;
  logic     [CLASS_W-1:0] moved_class_r;
  cluster_t [CLASSES-1:0] moved_cluster_r;

  always_comb begin
    move_ready = class_overflow & queue_room;
    move_above = move_ready & ~((class_mask_t'(2) << moved_class_r) - class_mask_t'(1));
    if (move_above == '0) move_above = move_ready;
    move_class = '0;
    for (int c = CLASSES - 1; c >= 0; c--) if (move_above[c]) move_class = CLASS_W'(c);
    for (int c = 0; c < CLASSES; c++) begin
      move_cluster[c] =
          next_cluster_after(overflow_nz_r[c*NUM_CLUSTERS+:NUM_CLUSTERS], moved_cluster_r[c]);
    end
  end

  assign move_fire = move_valid_r && !i_retry_valid && queue_room[move_class_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_valid_r    <= 1'b0;
      moved_class_r   <= '0;
      moved_cluster_r <= '0;
    end else begin
      move_valid_r <= (move_ready != '0) && !move_fire;
      if (move_fire) begin
        moved_class_r                 <= move_class_r;
        moved_cluster_r[move_class_r] <= move_cluster_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    move_class_r   <= move_class;
    move_cluster_r <= move_cluster[move_class];
  end

  // ---------------------------------------------------------------------------
  // Grant choice
  // ---------------------------------------------------------------------------

  // The choice is made one cycle and acted on the next. It is made twice, once
  // on the queues as they stand and once as they will stand if the choice of
  // the previous cycle is granted now, in which case that class offers its
  // next entry.
  //
  // Of the classes that may use a tracker, the oldest aged head goes first,
  // whatever its class, and otherwise the highest class. An age past 65,535
  // cycles wraps, and such an entry counts as young again.
  function automatic logic [CLASS_W:0] choose(logic [CLASSES-1:0] valid, logic [CLASSES-1:0] aged,
                                              stamp_t [CLASSES-1:0] age,
                                              logic [CLASSES-1:0] may_take);
    logic [CLASSES-1:0] eligible;
    logic [CLASSES-1:0] aged_eligible;
    logic [CLASSES-1:0] oldest;
    logic [CLASS_W-1:0] chosen;
    eligible      = valid & may_take;
    aged_eligible = eligible & aged;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      oldest[c] = aged_eligible[c];
      for (int unsigned d = 0; d < CLASSES; d++) begin
        if (d != c && aged_eligible[d] && ((age[d] > age[c]) || ((age[d] == age[c]) && (d > c)))) begin
          oldest[c] = 1'b0;
        end
      end
    end
    chosen = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      if ((aged_eligible != '0) ? oldest[c] : eligible[c]) chosen = CLASS_W'(c);
    end
    return {eligible != '0, chosen};
  endfunction

  logic     [CLASSES-1:0] taken_class;
  logic     [CLASSES-1:0] after_valid;
  logic     [CLASSES-1:0] after_aged;
  stamp_t   [CLASSES-1:0] after_age;
  cluster_t [CLASSES-1:0] after_cluster;
  logic     [  CLASS_W:0] stand_choice;
  logic     [  CLASS_W:0] after_choice;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      taken_class[c]   = pick_valid && (pick_class == CLASS_W'(c));
      after_valid[c]   = taken_class[c] ? next_valid[c] : head_valid[c];
      after_aged[c]    = taken_class[c] ? next_aged[c] : head_aged[c];
      after_age[c]     = taken_class[c] ? next_age[c] : head_age[c];
      after_cluster[c] = taken_class[c] ? next_cluster[c] : head_cluster[c];
    end
  end

  assign stand_choice = choose(head_valid, head_aged, head_age, i_may_take);
  assign after_choice = choose(after_valid, after_aged, after_age, i_may_take);

  // Both choices are registered, and the grant of this cycle only picks
  // between them in the next. i_grant_fire comes from the response ready of
  // tx_rsp late in the cycle, so it must reach nothing but a flop here.
  logic                   stand_valid_r;
  logic     [CLASS_W-1:0] stand_class_r;
  cluster_t               stand_cluster_r;
  logic                   after_valid_r;
  logic     [CLASS_W-1:0] after_class_r;
  cluster_t               after_cluster_r;
  logic                   granted_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stand_valid_r  <= 1'b0;
      after_valid_r  <= 1'b0;
      granted_last_r <= 1'b0;
    end else begin
      stand_valid_r  <= stand_choice[CLASS_W];
      after_valid_r  <= after_choice[CLASS_W];
      granted_last_r <= i_grant_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    stand_class_r   <= stand_choice[CLASS_W-1:0];
    stand_cluster_r <= head_cluster[stand_choice[CLASS_W-1:0]];
    after_class_r   <= after_choice[CLASS_W-1:0];
    after_cluster_r <= after_cluster[after_choice[CLASS_W-1:0]];
  end

  assign pick_valid      = granted_last_r ? after_valid_r : stand_valid_r;
  assign pick_class      = granted_last_r ? after_class_r : stand_class_r;
  assign pick_cluster    = granted_last_r ? after_cluster_r : stand_cluster_r;

  assign o_grant_req     = pick_valid;
  assign o_grant_class   = pick_class;
  assign o_grant_cluster = pick_cluster;
  assign o_query_granted = |(granted_nz_r & query_onehot);
  assign o_class_waiting = head_valid | class_overflow;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_retry_or_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_retry_valid && i_grant_fire))
  else $error("th_ingress_retry: RetryAck and PCrdGrant in one cycle");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_fire |-> o_grant_req)
  else $error("th_ingress_retry: grant with no eligible retry");

  // The cluster chosen is still the head of its class when the grant is made
  a_pick_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid |-> (head_valid[pick_class] && (head_cluster[pick_class] == pick_cluster)))
  else $error("th_ingress_retry: chosen cluster is no longer the head of its class");

  a_consume_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> o_query_granted)
  else $error("th_ingress_retry: re-sent request with no grant outstanding");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_grant_fire && (granted_r[grant_entry] == '1)))
  else $error("th_ingress_retry: granted count overflow");

  a_overflow_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(overflow_add && (retry_count == '1)))
  else $error("th_ingress_retry: overflow count wrapped");

  a_move_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) move_fire |-> (move_count != '0))
  else $error("th_ingress_retry: overflow move from an empty count");

  a_store_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_nxt |-> free_any)
  else $error("th_ingress_retry: retry pushed with the store full");

  for (genvar e = 0; e < ENTRIES; e++) begin : g_check_entry
    a_count_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        granted_nz_r[e] == (granted_r[e] != '0))
    else $error("th_ingress_retry: count flag out of step");
  end

  // Stored entries only lie behind full flops, and nothing is read past the
  // end of a list
  for (genvar c = 0; c < CLASSES; c++) begin : g_check_class
    logic arriving;
    assign arriving = refill_r && (refill_class_r == CLASS_W'(c));

    a_ahead_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (stored_count_r[c] != '0) |-> (int'(ahead_count_r[c]) + int'(arriving) == AHEAD))
    else $error("th_ingress_retry: class %0d stores an entry with room ahead", c);

    a_ahead_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        int'(ahead_count_r[c]) + int'(arriving) <= AHEAD)
    else $error("th_ingress_retry: class %0d ahead overflow", c);

    a_empty_list :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (stored_count_r[c] == '0) && !arriving |-> stored_head_r[c] == stored_tail_r[c])
    else $error("th_ingress_retry: class %0d empty list with head apart from tail", c);
  end

  // Every RetryAck is matched by at most one PCrdGrant
  longint retries_total;
  longint grants_total;
  longint pending_sum_check;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retries_total <= 0;
      grants_total  <= 0;
    end else begin
      retries_total <= retries_total + longint'(i_retry_valid);
      grants_total  <= grants_total + longint'(i_grant_fire);
    end
  end

  always_comb begin
    pending_sum_check = 0;
    for (int c = 0; c < int'(CLASSES); c++) begin
      pending_sum_check += longint'(ahead_count_r[c]) + longint'(stored_count_r[c]);
      if (refill_r && (int'(refill_class_r) == c)) pending_sum_check += 1;
    end
    for (int e = 0; e < int'(ENTRIES); e++) pending_sum_check += longint'(overflow_r[e]);
  end

  a_credits_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retries_total - grants_total == pending_sum_check)
  else $error("th_ingress_retry: pending count disagrees with RetryAck and PCrdGrant");
`endif

endmodule
