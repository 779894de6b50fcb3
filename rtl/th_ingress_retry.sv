// =============================================================================
// th_ingress_retry.sv : pending retries, age queues and credit grants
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
    output logic [               15-1:0] o_pending_total
);

  localparam int unsigned CLASSES = NUM_QOS_CLASSES;
  localparam int unsigned CLASS_W = $clog2(CLASSES);
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned STAMP_W = 12;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  // ---------------------------------------------------------------------------
  // Counts per class and cluster
  // ---------------------------------------------------------------------------

  // pending: RetryAck sent, no PCrdGrant yet. granted: PCrdGrant sent, the
  // re-sent request not yet taken.
  count_t [CLASSES-1:0][NUM_CLUSTERS-1:0] pending_r;
  count_t [CLASSES-1:0][NUM_CLUSTERS-1:0] pending_nxt;
  count_t [CLASSES-1:0][NUM_CLUSTERS-1:0] granted_r;
  count_t [CLASSES-1:0][NUM_CLUSTERS-1:0] granted_nxt;
  logic   [CLASSES-1:0][NUM_CLUSTERS-1:0] pending_nz_r;
  logic   [CLASSES-1:0][NUM_CLUSTERS-1:0] granted_nz_r;

  // Age of each cluster's current turn in its class queue
  stamp_t                                 now_r;
  stamp_t [CLASSES-1:0][NUM_CLUSTERS-1:0] stamp_r;
  logic   [CLASSES-1:0][NUM_CLUSTERS-1:0] aged_r;
  logic   [CLASSES-1:0][NUM_CLUSTERS-1:0] aged_nxt;

  logic   [CLASSES-1:0][NUM_CLUSTERS-1:0] retry_hit;
  logic   [CLASSES-1:0][NUM_CLUSTERS-1:0] grant_hit;
  logic   [CLASSES-1:0][NUM_CLUSTERS-1:0] consume_hit;
  logic   [CLASSES-1:0][NUM_CLUSTERS-1:0] requeue;
  logic   [CLASSES-1:0][NUM_CLUSTERS-1:0] leave;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      for (int unsigned k = 0; k < NUM_CLUSTERS; k++) begin
        retry_hit[c][k] = i_retry_valid && (i_retry_class == CLASS_W'(c)) &&
            (i_retry_cluster == cluster_t'(k));
        grant_hit[c][k] = i_grant_fire && (o_grant_class == CLASS_W'(c)) &&
            (o_grant_cluster == cluster_t'(k));
        consume_hit[c][k] = i_consume && (i_query_class == CLASS_W'(c)) &&
            (i_query_cluster == cluster_t'(k));

        // A cluster joins its class queue as youngest on its first pending
        // retry, and goes to the back again after each grant while more wait.
        requeue[c][k] = (retry_hit[c][k] && !pending_nz_r[c][k]) ||
            (grant_hit[c][k] && (pending_r[c][k] != count_t'(1)));
        leave[c][k] = grant_hit[c][k] && (pending_r[c][k] == count_t'(1));

        pending_nxt[c][k] = pending_r[c][k] + count_t'(retry_hit[c][k]) - count_t'(grant_hit[c][k]);
        granted_nxt[c][k] = granted_r[c][k] + count_t'(grant_hit[c][k]) -
            count_t'(consume_hit[c][k]);

        // Sticky once the turn reaches the limit, so stamp wrap cannot clear it
        aged_nxt[c][k] = !requeue[c][k] && !leave[c][k] && pending_nz_r[c][k] &&
            (aged_r[c][k] || ((now_r - stamp_r[c][k]) >= i_age_limit));
      end
    end
  end

  // Ungranted retries of every class and cluster
  localparam int unsigned TOTAL_W = COUNT_W + $clog2(CLASSES * NUM_CLUSTERS);

  if (TOTAL_W != 15) begin : g_bad_total
    $error("th_ingress_retry pending total width does not match its port");
  end

  logic [TOTAL_W-1:0] pending_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pending_total_r <= '0;
    else pending_total_r <= pending_total_r + TOTAL_W'(i_retry_valid) - TOTAL_W'(i_grant_fire);
  end

  assign o_pending_total = pending_total_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r        <= '0;
      pending_r    <= '0;
      granted_r    <= '0;
      pending_nz_r <= '0;
      granted_nz_r <= '0;
      aged_r       <= '0;
    end else begin
      now_r <= now_r + stamp_t'(1);
      pending_r <= pending_nxt;
      granted_r <= granted_nxt;
      aged_r <= aged_nxt;
      for (int unsigned c = 0; c < CLASSES; c++) begin
        for (int unsigned k = 0; k < NUM_CLUSTERS; k++) begin
          pending_nz_r[c][k] <= pending_nxt[c][k] != '0;
          granted_nz_r[c][k] <= granted_nxt[c][k] != '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      for (int unsigned k = 0; k < NUM_CLUSTERS; k++) begin
        if (requeue[c][k]) stamp_r[c][k] <= now_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Age queues
  // ---------------------------------------------------------------------------

  logic     [CLASSES-1:0][NUM_CLUSTERS-1:0] head_onehot;
  cluster_t [CLASSES-1:0]                   head_cluster;
  logic     [CLASSES-1:0]                   head_valid;
  logic     [CLASSES-1:0]                   head_aged;
  logic     [CLASSES-1:0][NUM_CLUSTERS-1:0] next_onehot;
  cluster_t [CLASSES-1:0]                   next_cluster;
  logic     [CLASSES-1:0]                   next_valid;
  logic     [CLASSES-1:0]                   next_aged;

  for (genvar c = 0; c < CLASSES; c++) begin : g_queue
    logic     set_valid;
    cluster_t set_idx;
    logic     clr_valid;
    cluster_t clr_idx;

    assign set_valid = |requeue[c];
    assign clr_valid = |leave[c];
    assign set_idx   = i_grant_fire ? o_grant_cluster : i_retry_cluster;
    assign clr_idx   = o_grant_cluster;

    th_age_arb #(
        .N       (NUM_CLUSTERS),
        .FLAT_MAX(NUM_CLUSTERS),
        .NEXT    (1'b1)
    ) u_age (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_set_valid (set_valid),
        .i_set_idx   (set_idx),
        .i_clr_valid (clr_valid),
        .i_clr_idx   (clr_idx),
        .i_req       (pending_nz_r[c]),
        .o_gnt       (head_onehot[c]),
        .o_gnt_idx   (head_cluster[c]),
        .o_valid     (head_valid[c]),
        .o_next_gnt  (next_onehot[c]),
        .o_next_idx  (next_cluster[c]),
        .o_next_valid(next_valid[c])
    );

    assign head_aged[c] = |(head_onehot[c] & aged_r[c]);
    assign next_aged[c] = |(next_onehot[c] & aged_r[c]);
  end

  // ---------------------------------------------------------------------------
  // Grant choice
  // ---------------------------------------------------------------------------

  // The choice is made one cycle and acted on the next. It is made twice, once
  // on the queues as they stand and once as they will stand if the choice of
  // the previous cycle is granted now, in which case that class offers its
  // next cluster. The late grant only selects between the two.
  //
  // Highest class that may use a tracker, unless a class head has waited past
  // the age limit, in which case the highest such class goes first.
  function automatic logic [CLASS_W:0] choose(logic [CLASSES-1:0] valid, logic [CLASSES-1:0] aged,
                                              logic [CLASSES-1:0] may_take);
    logic [CLASSES-1:0] eligible;
    logic [CLASSES-1:0] candidates;
    logic [CLASS_W-1:0] chosen;
    eligible   = valid & may_take;
    candidates = ((eligible & aged) != '0) ? (eligible & aged) : eligible;
    chosen     = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      if (candidates[c]) chosen = CLASS_W'(c);
    end
    return {eligible != '0, chosen};
  endfunction

  logic                   pick_valid_r;
  logic     [CLASS_W-1:0] pick_class_r;
  cluster_t               pick_cluster_r;

  logic     [CLASSES-1:0] taken_class;
  logic     [CLASSES-1:0] after_valid;
  logic     [CLASSES-1:0] after_aged;
  cluster_t [CLASSES-1:0] after_cluster;
  logic     [CLASS_W:0]   stand_choice;
  logic     [CLASS_W:0]   after_choice;
  logic                   pick_valid_nxt;
  logic     [CLASS_W-1:0] pick_class_nxt;
  cluster_t               pick_cluster_nxt;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      taken_class[c]   = pick_valid_r && (pick_class_r == CLASS_W'(c));
      after_valid[c]   = taken_class[c] ? next_valid[c] : head_valid[c];
      after_aged[c]    = taken_class[c] ? next_aged[c] : head_aged[c];
      after_cluster[c] = taken_class[c] ? next_cluster[c] : head_cluster[c];
    end
  end

  assign stand_choice = choose(head_valid, head_aged, i_may_take);
  assign after_choice = choose(after_valid, after_aged, i_may_take);

  always_comb begin
    if (i_grant_fire) begin
      pick_valid_nxt   = after_choice[CLASS_W];
      pick_class_nxt   = after_choice[CLASS_W-1:0];
      pick_cluster_nxt = after_cluster[after_choice[CLASS_W-1:0]];
    end else begin
      pick_valid_nxt   = stand_choice[CLASS_W];
      pick_class_nxt   = stand_choice[CLASS_W-1:0];
      pick_cluster_nxt = head_cluster[stand_choice[CLASS_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pick_valid_r <= 1'b0;
    else pick_valid_r <= pick_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    pick_class_r   <= pick_class_nxt;
    pick_cluster_r <= pick_cluster_nxt;
  end

  assign o_grant_req     = pick_valid_r;
  assign o_grant_class   = pick_class_r;
  assign o_grant_cluster = pick_cluster_r;
  assign o_query_granted = granted_nz_r[i_query_class][i_query_cluster];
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
      pick_valid_r |-> head_onehot[pick_class_r][pick_cluster_r])
  else $error("th_ingress_retry: chosen cluster is no longer the head of its class");

  a_consume_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_consume |-> o_query_granted)
  else $error("th_ingress_retry: re-sent request with no grant outstanding");

  for (genvar c = 0; c < CLASSES; c++) begin : g_check_class
    for (genvar k = 0; k < NUM_CLUSTERS; k++) begin : g_check_cluster
      a_pending_flag :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (pending_nz_r[c][k] == (pending_r[c][k] != '0)) &&
          (granted_nz_r[c][k] == (granted_r[c][k] != '0)))
      else $error("th_ingress_retry: count flag out of step");

      a_pending_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(retry_hit[c][k] && (pending_r[c][k] == '1)) &&
          !(grant_hit[c][k] && (granted_r[c][k] == '1)))
      else $error("th_ingress_retry: count overflow");
    end
  end

  // Every RetryAck is matched by at most one PCrdGrant
  longint retries_total;
  longint grants_total;
  longint pending_sum;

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
    pending_sum = 0;
    for (int c = 0; c < int'(CLASSES); c++) begin
      for (int k = 0; k < int'(NUM_CLUSTERS); k++) pending_sum += longint'(pending_r[c][k]);
    end
  end

  a_credits_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (retries_total - grants_total == pending_sum) && (longint'(pending_total_r) == pending_sum))
  else $error("th_ingress_retry: pending count disagrees with RetryAck and PCrdGrant");
`endif

endmodule
