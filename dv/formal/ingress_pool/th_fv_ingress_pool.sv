// =============================================================================
// th_fv_ingress_pool.sv : th_ingress_pool ownership and reservation harness
// =============================================================================

module th_fv_ingress_pool
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS      = 6,
    parameter int unsigned INTERNAL_TRACKERS = 1,
    parameter int unsigned QOS_FLOOR_0       = 1,
    parameter int unsigned QOS_FLOOR_1       = 1,
    parameter int unsigned QOS_FLOOR_2       = 1,
    parameter int unsigned QOS_FLOOR_3       = 1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [63:0] i_stim,
    output logic [31:0] o_hits
);

  localparam int unsigned CLASSES = NUM_QOS_CLASSES;
  localparam int unsigned CLASS_W = $clog2(CLASSES);
  localparam int unsigned EXTERNAL = NUM_TRACKERS - INTERNAL_TRACKERS;
  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);
  localparam int unsigned USE_W = IDX_W + 2;
  localparam int unsigned SHARED = EXTERNAL - QOS_FLOOR_0 - QOS_FLOOR_1 - QOS_FLOOR_2 - QOS_FLOOR_3;
  localparam logic [CLASSES-1:0][USE_W-1:0] FLOORS = {
    USE_W'(QOS_FLOOR_3), USE_W'(QOS_FLOOR_2), USE_W'(QOS_FLOOR_1), USE_W'(QOS_FLOOR_0)
  };

  typedef enum logic [1:0] {
    TRACKER_FREE = 2'd0,
    TRACKER_HELD = 2'd1,
    TRACKER_BUSY = 2'd2,
    TRACKER_INTERNAL = 2'd3
  } tracker_state_e;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  logic                            fresh_avail;
  trk_idx_t                        fresh_trk;
  logic                            fresh_take;
  logic                            fresh_hold;
  logic     [CLASS_W-1:0]          fresh_class;
  logic     [CLASSES-1:0]          may_take;
  logic     [CLASSES-1:0]          in_reserve;
  logic     [    TRK_W:0]          request_left;
  logic                            reserve_fit;
  logic     [CLASS_W-1:0]          held_class;
  logic                            held_avail;
  trk_idx_t                        held_trk;
  logic                            held_take;
  logic                            held_drop;
  logic                            int_avail;
  trk_idx_t                        int_trk;
  logic                            int_take;
  logic                            free_valid;
  trk_idx_t                        free_trk;
  logic     [CLASSES-1:0][TRK_W:0] reserve;

  assign reserve = '0;

  th_ingress_pool #(
      .NUM_TRACKERS     (NUM_TRACKERS),
      .INTERNAL_TRACKERS(INTERNAL_TRACKERS),
      .QOS_FLOOR_0      (QOS_FLOOR_0),
      .QOS_FLOOR_1      (QOS_FLOOR_1),
      .QOS_FLOOR_2      (QOS_FLOOR_2),
      .QOS_FLOOR_3      (QOS_FLOOR_3)
  ) u_pool (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reserve       (reserve),
      .o_fresh_avail   (fresh_avail),
      .o_fresh_trk     (fresh_trk),
      .i_fresh_take    (fresh_take),
      .i_fresh_hold    (fresh_hold),
      .i_fresh_class   (fresh_class),
      .o_may_take      (may_take),
      .o_in_reserve    (in_reserve),
      .o_request_left  (request_left),
      .o_reserve_fit   (reserve_fit),
      .i_held_class    (held_class),
      .o_held_avail    (held_avail),
      .o_held_trk      (held_trk),
      .i_held_take     (held_take),
      .i_held_drop     (held_drop),
      .o_int_avail     (int_avail),
      .o_int_trk       (int_trk),
      .i_int_take      (int_take),
      .i_trk_free_valid(free_valid),
      .i_trk_free      (free_trk)
  );

  // ---------------------------------------------------------------------------
  // Reference tracker states
  // ---------------------------------------------------------------------------

  tracker_state_e               state_r       [NUM_TRACKERS];
  logic           [CLASS_W-1:0] class_r       [NUM_TRACKERS];
  logic           [  USE_W-1:0] used          [     CLASSES];
  logic           [  USE_W-1:0] internal_used;

  // Legal stimulus: takes only of offered trackers, frees only of busy ones. A
  // fresh take with hold set keeps the tracker for a granted retry.
  logic                         fresh_use;
  logic                         int_taken_r   [NUM_TRACKERS];
  assign fresh_class = i_stim[1:0];
  assign fresh_use = i_stim[2] && fresh_avail && may_take[fresh_class];
  assign fresh_take = fresh_use;
  assign fresh_hold = fresh_use && i_stim[3];
  assign held_class = i_stim[5:4];
  assign held_take = i_stim[6] && held_avail;
  assign held_drop = i_stim[7] && held_avail && !i_stim[6];
  assign int_take = i_stim[8] && int_avail;
  assign free_trk = TRK_W'(i_stim[16+:IDX_W]);

  // An internal tracker is never freed in the cycle after its take. It is
  // taken at P2 and commits at P3, and th_ingress registers every free at its
  // boundary, so the pool sees the free two cycles after the take at the
  // earliest.
  assign free_valid  = i_stim[9] && (int'(free_trk) < NUM_TRACKERS) &&
      ((state_r[free_trk[IDX_W-1:0]] == TRACKER_BUSY) ||
       (state_r[free_trk[IDX_W-1:0]] == TRACKER_INTERNAL)) &&
      !int_taken_r[free_trk[IDX_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
        state_r[t]     <= TRACKER_FREE;
        class_r[t]     <= '0;
        int_taken_r[t] <= 1'b0;
      end
    end else begin
      for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
        int_taken_r[t] <= int_take && (int'(int_trk) == t);
      end
      for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
        if (fresh_use && (int'(fresh_trk) == t)) begin
          state_r[t] <= fresh_hold ? TRACKER_HELD : TRACKER_BUSY;
          class_r[t] <= fresh_class;
        end else if (held_take && (int'(held_trk) == t)) begin
          state_r[t] <= TRACKER_BUSY;
        end else if (held_drop && (int'(held_trk) == t)) begin
          state_r[t] <= TRACKER_FREE;
        end else if (int_take && (int'(int_trk) == t)) begin
          state_r[t] <= TRACKER_INTERNAL;
        end else if (free_valid && (int'(free_trk) == t)) begin
          state_r[t] <= TRACKER_FREE;
        end
      end
    end
  end

  always_comb begin
    internal_used = '0;
    for (int unsigned c = 0; c < CLASSES; c++) used[c] = '0;
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      if (state_r[t] == TRACKER_INTERNAL) internal_used = internal_used + 1'b1;
      else if (state_r[t] != TRACKER_FREE) used[class_r[t]] = used[class_r[t]] + 1'b1;
    end
  end

  // The reservation limits are registered, so the first cycles after reset
  // offer nothing to any class.
  logic [1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) settle_r <= '0;
    else if (settle_r != 2'd3) settle_r <= settle_r + 2'd1;
  end

  // Trackers that requests hold, each class counted at no less than its floor
  logic [USE_W+1:0] claimed;
  logic [USE_W+1:0] external_used;
  logic             below_floor_denied;
  logic             reserve_ok;

  always_comb begin
    claimed            = '0;
    external_used      = '0;
    below_floor_denied = 1'b0;
    reserve_ok         = 1'b1;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      claimed       = claimed + (USE_W + 2)'((used[c] > FLOORS[c]) ? used[c] : FLOORS[c]);
      external_used = external_used + (USE_W + 2)'(used[c]);
      if ((used[c] < FLOORS[c]) && !may_take[c] && (settle_r == 2'd3)) below_floor_denied = 1'b1;
      if (in_reserve[c] != (used[c] < FLOORS[c])) reserve_ok = 1'b0;
    end
  end

  // Trackers left to requests, as th_ingress reads them for its margins
  logic request_left_ok;
  logic fit_ok;

  // The floors fit in the pool, and the register inputs stay at zero
  assign fit_ok = (settle_r != 2'd3) || reserve_fit;

  assign request_left_ok = (USE_W + 2)'(request_left) == (USE_W + 2)'(EXTERNAL) - external_used;

  // ---------------------------------------------------------------------------
  // Offered trackers
  // ---------------------------------------------------------------------------

  logic fresh_ok;
  logic int_ok;
  logic held_ok;
  logic distinct_ok;

  assign fresh_ok = !fresh_avail ||
      ((int'(fresh_trk) < NUM_TRACKERS) && (state_r[fresh_trk[IDX_W-1:0]] == TRACKER_FREE));
  assign int_ok = !int_avail ||
      ((int'(int_trk) < NUM_TRACKERS) && (state_r[int_trk[IDX_W-1:0]] == TRACKER_FREE));
  assign held_ok = !held_avail ||
      ((int'(held_trk) < NUM_TRACKERS) && (state_r[held_trk[IDX_W-1:0]] == TRACKER_HELD) &&
       (class_r[held_trk[IDX_W-1:0]] == held_class));
  assign distinct_ok = !(fresh_avail && int_avail) || (fresh_trk != int_trk);

  logic [31:0] hits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hits_r <= '0;
    else if (held_take && (claimed == (USE_W + 2)'(EXTERNAL))) hits_r <= hits_r + 32'd1;
  end

  assign o_hits = hits_r;

  // ---------------------------------------------------------------------------
  // Pool bookkeeping
  // ---------------------------------------------------------------------------

  // The unit's own registers follow the reference, so the properties above
  // are inductive. A candidate register holds a tracker that the reference
  // still counts as free, and a tracker taken by an internal flow is busy
  // from the cycle after its take.
  logic [NUM_TRACKERS-1:0] pool_slot;
  logic [NUM_TRACKERS-1:0] pool_taken;
  logic                    pool_states_ok;
  logic                    pool_classes_ok;
  logic                    pool_counts_ok;
  logic                    pool_slots_ok;

  always_comb begin
    pool_states_ok  = 1'b1;
    pool_classes_ok = 1'b1;
    for (int unsigned t = 0; t < NUM_TRACKERS; t++) begin
      logic [2:0] places;
      pool_slot[t] = (u_pool.fresh_valid_r && (int'(u_pool.fresh_trk_r) == t)) ||
          (u_pool.int_valid_r[0] && (int'(u_pool.int_trk_r[0]) == t)) ||
          (u_pool.int_valid_r[1] && (int'(u_pool.int_trk_r[1]) == t));
      pool_taken[t] = u_pool.int_taken_r && (int'(u_pool.int_taken_trk_r) == t);
      places = 3'(u_pool.free_r[t]) + 3'(u_pool.held_r[t]) + 3'(u_pool.busy_r[t]) +
          3'(u_pool.fresh_valid_r && (int'(u_pool.fresh_trk_r) == t)) +
          3'(u_pool.int_valid_r[0] && (int'(u_pool.int_trk_r[0]) == t)) +
          3'(u_pool.int_valid_r[1] && (int'(u_pool.int_trk_r[1]) == t)) + 3'(pool_taken[t]);
      if (places != 3'd1) pool_states_ok = 1'b0;
      if ((state_r[t] == TRACKER_FREE) != (u_pool.free_r[t] || pool_slot[t])) pool_states_ok = 1'b0;
      if ((state_r[t] == TRACKER_HELD) != u_pool.held_r[t]) pool_states_ok = 1'b0;
      if ((state_r[t] == TRACKER_BUSY) != (u_pool.busy_r[t] && u_pool.request_r[t])) begin
        pool_states_ok = 1'b0;
      end
      if ((state_r[t] == TRACKER_INTERNAL) !=
          (pool_taken[t] || (u_pool.busy_r[t] && !u_pool.request_r[t]))) begin
        pool_states_ok = 1'b0;
      end
      if (int_taken_r[t] != pool_taken[t]) pool_states_ok = 1'b0;
      if (u_pool.request_r[t] && !u_pool.held_r[t] && !u_pool.busy_r[t]) pool_states_ok = 1'b0;
      if (u_pool.held_r[t] && !u_pool.request_r[t]) pool_states_ok = 1'b0;
      if (u_pool.request_r[t] && (u_pool.class_r[t] != class_r[t])) pool_classes_ok = 1'b0;
    end
  end

  // Candidates name trackers of the pool, and the head internal slot is
  // empty only when both are
  assign pool_slots_ok =
      (!u_pool.fresh_valid_r || (int'(u_pool.fresh_trk_r) < NUM_TRACKERS)) &&
      (!u_pool.int_valid_r[0] || (int'(u_pool.int_trk_r[0]) < NUM_TRACKERS)) &&
      (!u_pool.int_valid_r[1] || (int'(u_pool.int_trk_r[1]) < NUM_TRACKERS)) &&
      (!u_pool.int_taken_r || (int'(u_pool.int_taken_trk_r) < NUM_TRACKERS)) &&
      (!u_pool.int_valid_r[!u_pool.int_head_r] || u_pool.int_valid_r[u_pool.int_head_r]);

  // Each class fills its reservation first, so the reserved count is the
  // smaller of its use and its floor, and the shared counts hold the rest
  always_comb begin
    int shared_sum;
    pool_counts_ok = (int'(u_pool.request_total_r) == int'(external_used)) &&
        ((int'(u_pool.shared_cap_r) == 0) || (int'(u_pool.shared_cap_r) == SHARED)) &&
        (u_pool.shared_total_r <= u_pool.shared_cap_r);
    shared_sum = 0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      int reserved;
      reserved = (used[c] < FLOORS[c]) ? int'(used[c]) : int'(FLOORS[c]);
      if (int'(u_pool.reserve_r[c]) != int'(FLOORS[c])) pool_counts_ok = 1'b0;
      if (int'(u_pool.reserved_used_r[c]) != reserved) pool_counts_ok = 1'b0;
      if (int'(u_pool.shared_used_r[c]) != int'(used[c]) - reserved) pool_counts_ok = 1'b0;
      shared_sum += int'(u_pool.shared_used_r[c]);
    end
    if (int'(u_pool.shared_total_r) != shared_sum) pool_counts_ok = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // p_fresh     a fresh tracker offered is free
  // p_internal  an internal tracker offered is free
  // p_held      a held tracker offered is held for the class asked
  // p_distinct  the fresh and the internal offer never name one tracker
  // p_floor     the classes together never claim more than the pool, each
  //             counted at no less than its floor
  // p_external  requests never hold more than the pool
  // p_may_take  a class below its floor may always take, from the third
  //             cycle after reset
  // p_reserve   a class is inside its reservation exactly while it holds
  //             fewer trackers than its floor
  // p_left      the pool room left to requests is the pool less what
  //             requests hold
  // p_fit       reservations at their floors are flagged as fitting the pool
  // p_states    every tracker sits in exactly one place of the pool, the
  //             place that its reference state names
  // p_classes   a tracker held or given to a request keeps its class
  // p_slots     candidates name trackers of the pool, head slot first
  // p_counts    usage counts, reservations and the shared cap agree with the
  //             reference
`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      p_fresh : assert (fresh_ok);
      p_internal : assert (int_ok);
      p_held : assert (held_ok);
      p_distinct : assert (distinct_ok);
      p_floor : assert (claimed <= (USE_W + 2)'(EXTERNAL));
      p_external : assert (external_used <= (USE_W + 2)'(EXTERNAL));
      p_may_take : assert (!below_floor_denied);
      p_reserve : assert (reserve_ok);
      p_left : assert (request_left_ok);
      p_fit : assert (fit_ok);
      p_states : assert (pool_states_ok);
      p_classes : assert (pool_classes_ok);
      p_slots : assert (pool_slots_ok);
      p_counts : assert (pool_counts_ok);
    end
  end
`else
  a_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fresh_ok);
  a_internal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int_ok);
  a_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_ok);
  a_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) distinct_ok);
  a_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claimed <= (USE_W + 2)'(EXTERNAL));
  a_external :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) external_used <= (USE_W + 2)'(EXTERNAL));
  a_may_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !below_floor_denied);
  a_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserve_ok);
  a_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_left_ok);
  a_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fit_ok);
  a_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_states_ok);
  a_classes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_classes_ok);
  a_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_slots_ok);
  a_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_counts_ok);
`endif

endmodule
