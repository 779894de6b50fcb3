// =============================================================================
// th_ingress_retry.sv : pending retries, class queues and credit grants
// =============================================================================

module th_ingress_retry
  import th_pkg::*;
(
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

    output logic [NUM_QOS_CLASSES-1:0] o_class_waiting,
    output logic [             15-1:0] o_pending_total
);

  localparam int unsigned CLASSES = NUM_QOS_CLASSES;
  localparam int unsigned CLASS_W = $clog2(CLASSES);
  localparam int unsigned ENTRIES = CLASSES * NUM_CLUSTERS;
  localparam int unsigned ENTRY_W = CLASS_W + CLUSTER_W;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned STAMP_W = 12;
  localparam int unsigned QUEUE_PTR_W = CLUSTER_W;
  localparam int unsigned FILL_W = CLUSTER_W + 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [QUEUE_PTR_W-1:0] slot_t;
  typedef logic [FILL_W-1:0] fill_t;

  // ---------------------------------------------------------------------------
  // Counts per class and cluster
  // ---------------------------------------------------------------------------

  // pending: RetryAck sent, no PCrdGrant yet. granted: PCrdGrant sent, the
  // re-sent request not yet taken. Each count changes at one entry per event,
  // so one adder per event serves all of them.
  count_t [ENTRIES-1:0] pending_r;
  count_t [ENTRIES-1:0] granted_r;
  logic   [ENTRIES-1:0] pending_nz_r;
  logic   [ENTRIES-1:0] granted_nz_r;

  entry_t               retry_entry;
  entry_t               grant_entry;
  entry_t               query_entry;
  logic   [ENTRIES-1:0] retry_onehot;
  logic   [ENTRIES-1:0] grant_onehot;
  logic   [ENTRIES-1:0] query_onehot;
  count_t               retry_count;
  count_t               grant_count;
  count_t               granted_count;
  count_t               query_count;
  logic                 grant_leaves;
  logic                 granted_hold;

  assign retry_entry = {i_retry_class, i_retry_cluster};
  assign grant_entry = {o_grant_class, o_grant_cluster};
  assign query_entry = {i_query_class, i_query_cluster};

  // One-hot AND-OR reads of the three entries an event can touch
  always_comb begin
    retry_count   = '0;
    grant_count   = '0;
    granted_count = '0;
    query_count   = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      retry_onehot[e] = retry_entry == entry_t'(e);
      grant_onehot[e] = grant_entry == entry_t'(e);
      query_onehot[e] = query_entry == entry_t'(e);
      retry_count     = retry_count | (retry_onehot[e] ? pending_r[e] : '0);
      grant_count     = grant_count | (grant_onehot[e] ? pending_r[e] : '0);
      granted_count   = granted_count | (grant_onehot[e] ? granted_r[e] : '0);
      query_count     = query_count | (query_onehot[e] ? granted_r[e] : '0);
    end
  end

  // The sums are formed before the late grant decision, which only enables
  // the write.
  count_t retry_sum;
  count_t grant_sum;
  count_t granted_up;
  count_t granted_down;

  assign retry_sum    = retry_count + count_t'(1);
  assign grant_sum    = grant_count - count_t'(1);
  assign granted_up   = granted_count + count_t'(1);
  assign granted_down = query_count - count_t'(1);
  assign grant_leaves = grant_count == count_t'(1);

  // A grant and a re-send of one entry in one cycle cancel
  assign granted_hold = i_grant_fire && i_consume && (grant_entry == query_entry);

  // RetryAck and PCrdGrant never share a cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= '0;
      pending_nz_r <= '0;
    end else begin
      for (int unsigned e = 0; e < ENTRIES; e++) begin
        if (i_grant_fire && grant_onehot[e]) begin
          pending_r[e]    <= grant_sum;
          pending_nz_r[e] <= !grant_leaves;
        end else if (i_retry_valid && retry_onehot[e]) begin
          pending_r[e]    <= retry_sum;
          pending_nz_r[e] <= 1'b1;
        end
      end
    end
  end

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

  // Ungranted retries of every class and cluster
  localparam int unsigned TOTAL_W = COUNT_W + $clog2(ENTRIES);

  if (TOTAL_W != 15) begin : g_bad_total
    $error("th_ingress_retry pending total width does not match its port");
  end

  logic [TOTAL_W-1:0] pending_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_total_r <= '0;
    else pending_total_r <= pending_total_r + TOTAL_W'(i_retry_valid) - TOTAL_W'(i_grant_fire);
  end

  assign o_pending_total = pending_total_r;

  // ---------------------------------------------------------------------------
  // Class queues
  // ---------------------------------------------------------------------------

  // A cluster joins its class queue as youngest on its first pending retry,
  // and goes to the back again after each grant while more wait. Only the head
  // is ever granted, so each class queue is a FIFO of clusters, and the stamps
  // rise from head to tail because at most one entry joins any queue per cycle.
  // The entries past the age limit are therefore the first aged_count_r of each
  // queue, and only the entry after them is compared with the limit.
  stamp_t now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) now_r <= '0;
    else now_r <= now_r + stamp_t'(1);
  end

  logic     retry_joins;
  logic     grant_requeues;
  cluster_t join_cluster;

  assign retry_joins    = i_retry_valid && ((pending_nz_r & retry_onehot) == '0);
  assign grant_requeues = i_grant_fire && !grant_leaves;
  assign join_cluster   = i_grant_fire ? o_grant_cluster : i_retry_cluster;

  logic     [CLASSES-1:0] head_valid;
  cluster_t [CLASSES-1:0] head_cluster;
  stamp_t   [CLASSES-1:0] head_age;
  logic     [CLASSES-1:0] head_aged;
  logic     [CLASSES-1:0] next_valid;
  cluster_t [CLASSES-1:0] next_cluster;
  stamp_t   [CLASSES-1:0] next_age;
  logic     [CLASSES-1:0] next_aged;

  for (genvar c = 0; c < CLASSES; c++) begin : g_queue
    cluster_t slot_cluster_r   [NUM_CLUSTERS];
    stamp_t   slot_stamp_r     [NUM_CLUSTERS];
    slot_t    head_slot_r;
    fill_t    fill_r;
    fill_t    aged_count_r;
    fill_t    aged_count_nxt;

    logic     push;
    logic     pop;
    slot_t    tail_slot;
    slot_t    next_slot;
    slot_t    boundary_slot;
    logic     boundary_valid;
    logic     boundary_crosses;

    assign pop = i_grant_fire && (o_grant_class == CLASS_W'(c));
    assign push = (retry_joins && (i_retry_class == CLASS_W'(c))) || (grant_requeues && pop);

    assign tail_slot = head_slot_r + slot_t'(fill_r);
    assign next_slot = head_slot_r + slot_t'(1);
    assign boundary_slot = head_slot_r + slot_t'(aged_count_r);
    assign boundary_valid = aged_count_r != fill_r;
    assign boundary_crosses = boundary_valid &&
        ((now_r - slot_stamp_r[boundary_slot]) >= i_age_limit);

    // A popped head takes its aged mark with it. With no aged entry the
    // boundary is the head itself, so its crossing is dropped too.
    always_comb begin
      aged_count_nxt = aged_count_r + fill_t'(boundary_crosses);
      if (pop) aged_count_nxt = (aged_count_r == '0) ? '0 : aged_count_nxt - fill_t'(1);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        head_slot_r  <= '0;
        fill_r       <= '0;
        aged_count_r <= '0;
      end else begin
        head_slot_r  <= head_slot_r + slot_t'(pop);
        fill_r       <= fill_r + fill_t'(push) - fill_t'(pop);
        aged_count_r <= aged_count_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        slot_cluster_r[tail_slot] <= join_cluster;
        slot_stamp_r[tail_slot]   <= now_r;
      end
    end

    assign head_valid[c]   = fill_r != '0;
    assign head_cluster[c] = slot_cluster_r[head_slot_r];
    assign head_age[c]     = now_r - slot_stamp_r[head_slot_r];
    assign head_aged[c]    = aged_count_r != '0;
    assign next_valid[c]   = fill_r > fill_t'(1);
    assign next_cluster[c] = slot_cluster_r[next_slot];
    assign next_age[c]     = now_r - slot_stamp_r[next_slot];
    assign next_aged[c]    = aged_count_r > fill_t'(1);

`ifndef SYNTHESIS
    a_queue_bounds :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (int'(fill_r) <= int'(NUM_CLUSTERS)) && (aged_count_r <= fill_r) &&
        !(push && !pop && (int'(fill_r) == int'(NUM_CLUSTERS))))
    else $error("th_ingress_retry: class %0d queue overflow", c);

    // Each cluster is in its class queue exactly while it has pending retries
    logic [NUM_CLUSTERS-1:0] queued;

    always_comb begin
      queued = '0;
      for (int unsigned i = 0; i < NUM_CLUSTERS; i++) begin
        if (fill_t'(i) < fill_r) queued[slot_cluster_r[head_slot_r+slot_t'(i)]] = 1'b1;
      end
    end

    a_queue_matches_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (queued == pending_nz_r[c*NUM_CLUSTERS+:NUM_CLUSTERS]) &&
        ($countones(
        queued
    ) == int'(fill_r)))
    else $error("th_ingress_retry: class %0d queue disagrees with pending counts", c);
`endif
  end

  // ---------------------------------------------------------------------------
  // Grant choice
  // ---------------------------------------------------------------------------

  // The choice is made one cycle and acted on the next. It is made twice, once
  // on the queues as they stand and once as they will stand if the choice of
  // the previous cycle is granted now, in which case that class offers its
  // next cluster.
  //
  // Of the classes that may use a tracker, the oldest aged head goes first,
  // whatever its class, and otherwise the highest class. Ages past 4,095
  // cycles alias, which can reorder aged heads only among themselves.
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

  logic                   pick_valid;
  logic     [CLASS_W-1:0] pick_class;
  cluster_t               pick_cluster;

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
  assign o_class_waiting = head_valid;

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
      !(i_retry_valid && (pending_r[retry_entry] == '1)) &&
      !(i_grant_fire && ((pending_r[grant_entry] == '0) || (granted_r[grant_entry] == '1))))
  else $error("th_ingress_retry: count overflow");

  for (genvar e = 0; e < ENTRIES; e++) begin : g_check_entry
    a_count_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pending_nz_r[e] == (pending_r[e] != '0)) && (granted_nz_r[e] == (granted_r[e] != '0)))
    else $error("th_ingress_retry: count flag out of step");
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
    for (int e = 0; e < int'(ENTRIES); e++) pending_sum_check += longint'(pending_r[e]);
  end

  a_credits_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (retries_total - grants_total == pending_sum_check) &&
      (longint'(pending_total_r) == pending_sum_check))
  else $error("th_ingress_retry: pending count disagrees with RetryAck and PCrdGrant");
`endif

endmodule
