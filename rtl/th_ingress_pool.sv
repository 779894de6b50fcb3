// =============================================================================
// th_ingress_pool.sv : tracker free pool and QoS reservations
// =============================================================================

module th_ingress_pool
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS      = FULL_NUM_TRACKERS,
    parameter int unsigned INTERNAL_TRACKERS = FULL_INTERNAL_TRACKERS,
    parameter int unsigned QOS_FLOOR_0       = 2,
    parameter int unsigned QOS_FLOOR_1       = 2,
    parameter int unsigned QOS_FLOOR_2       = 2,
    parameter int unsigned QOS_FLOOR_3       = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_QOS_CLASSES-1:0][TRK_W:0] i_reserve,

    // fresh tracker for a new request or a granted retry
    output logic                                            o_fresh_avail,
    output trk_idx_t                                        o_fresh_trk,
    input  logic                                            i_fresh_take,
    input  logic                                            i_fresh_hold,
    input  logic     [$clog2(NUM_QOS_CLASSES)-1:0]          i_fresh_class,
    output logic     [        NUM_QOS_CLASSES-1:0]          o_may_take,
    output logic     [        NUM_QOS_CLASSES-1:0]          o_in_reserve,
    output logic     [        NUM_QOS_CLASSES-1:0][TRK_W:0] o_room,
    output logic     [                    TRK_W:0]          o_spare,
    output logic     [                    TRK_W:0]          o_request_left,
    output logic                                            o_reserve_fit,

    // trackers held for granted retries, per class
    input  logic     [$clog2(NUM_QOS_CLASSES)-1:0] i_held_class,
    output logic                                   o_held_avail,
    output trk_idx_t                               o_held_trk,
    input  logic                                   i_held_take,
    input  logic                                   i_held_drop,

    // internal flows
    output logic     o_int_avail,
    output trk_idx_t o_int_trk,
    input  logic     i_int_take,

    input logic     i_trk_free_valid,
    input trk_idx_t i_trk_free
);

  localparam int unsigned CLASSES = NUM_QOS_CLASSES;
  localparam int unsigned CLASS_W = $clog2(CLASSES);
  localparam int unsigned COUNT_W = TRK_W + 1;
  localparam int unsigned EXTERNAL_TRACKERS = NUM_TRACKERS - INTERNAL_TRACKERS;
  localparam int unsigned POOL_IDX_W = $clog2(NUM_TRACKERS);
  localparam logic [CLASSES-1:0][COUNT_W-1:0] FLOORS = {
    COUNT_W'(QOS_FLOOR_3), COUNT_W'(QOS_FLOOR_2), COUNT_W'(QOS_FLOOR_1), COUNT_W'(QOS_FLOOR_0)
  };

  if (INTERNAL_TRACKERS < 1 || INTERNAL_TRACKERS >= NUM_TRACKERS) begin : g_bad_internal
    $error("th_ingress_pool INTERNAL_TRACKERS must leave trackers on both sides");
  end

  if (QOS_FLOOR_0 + QOS_FLOOR_1 + QOS_FLOOR_2 + QOS_FLOOR_3 > EXTERNAL_TRACKERS) begin : g_bad_floor
    $error("th_ingress_pool floors exceed the trackers open to requests");
  end

  typedef logic [NUM_TRACKERS-1:0] pool_vec_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Inclusive prefix OR towards the top index, in log2 levels
  function automatic pool_vec_t prefix_up(pool_vec_t value);
    pool_vec_t result;
    result = value;
    for (int unsigned level = 0; (1 << level) < NUM_TRACKERS; level++) begin
      result = result | (result << (1 << level));
    end
    return result;
  endfunction

  // Inclusive prefix OR towards index zero
  function automatic pool_vec_t prefix_down(pool_vec_t value);
    pool_vec_t result;
    result = value;
    for (int unsigned level = 0; (1 << level) < NUM_TRACKERS; level++) begin
      result = result | (result >> (1 << level));
    end
    return result;
  endfunction

  function automatic trk_idx_t encode(pool_vec_t onehot);
    trk_idx_t result;
    result = '0;
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      result = result | (onehot[i] ? trk_idx_t'(i) : '0);
    end
    return result;
  endfunction

  function automatic pool_vec_t decode(logic valid, trk_idx_t index);
    return valid ? (pool_vec_t'(1) << index) : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Reservation limits
  // ---------------------------------------------------------------------------

  count_t [CLASSES-1:0] reserve_r;
  count_t [CLASSES-1:0] reserve_nxt;
  count_t               shared_cap_r;
  count_t               shared_cap_nxt;
  logic                 reserve_fit_r;
  logic                 reserve_fit_nxt;

  always_comb begin
    logic [COUNT_W+1:0] reserve_sum;
    reserve_sum = '0;
    for (int unsigned c = 0; c < CLASSES; c++) begin
      reserve_nxt[c] = (i_reserve[c] > FLOORS[c]) ? i_reserve[c] : FLOORS[c];
      reserve_sum    = reserve_sum + (COUNT_W + 2)'(reserve_nxt[c]);
    end
    shared_cap_nxt = (reserve_sum < (COUNT_W + 2)'(EXTERNAL_TRACKERS)) ?
        COUNT_W'((COUNT_W + 2)'(EXTERNAL_TRACKERS) - reserve_sum) : '0;
    reserve_fit_nxt = reserve_sum <= (COUNT_W + 2)'(EXTERNAL_TRACKERS);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserve_r     <= FLOORS;
      shared_cap_r  <= '0;
      reserve_fit_r <= 1'b0;
    end else begin
      reserve_r     <= reserve_nxt;
      shared_cap_r  <= shared_cap_nxt;
      reserve_fit_r <= reserve_fit_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Usage counts
  // ---------------------------------------------------------------------------

  // A class fills its reservation before the shared pool and returns shared
  // trackers first, so reserved_used stays min(used, reservation) while the
  // configuration is steady. A take and a return of one class in the same
  // cycle cancel, which keeps that split exact.
  count_t [CLASSES-1:0] reserved_used_r;
  count_t [CLASSES-1:0] reserved_used_nxt;
  count_t [CLASSES-1:0] shared_used_r;
  count_t [CLASSES-1:0] shared_used_nxt;
  count_t               shared_total_r;
  count_t               shared_total_nxt;
  count_t               request_total_r;
  count_t               request_total_nxt;

  logic   [CLASSES-1:0] class_free;

  logic                 free_is_request;
  logic   [CLASS_W-1:0] free_class;

  // The fresh take and the held drop both come late from the head decision,
  // so the counts are formed for all four outcomes and the two only select.
  // Outcome bit 0 is the take and bit 1 the drop.
  localparam int unsigned OUTCOMES = 4;

  count_t [OUTCOMES-1:0][CLASSES-1:0] reserved_used_out;
  count_t [OUTCOMES-1:0][CLASSES-1:0] shared_used_out;
  count_t [OUTCOMES-1:0]              shared_total_out;
  count_t [OUTCOMES-1:0]              request_total_out;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      class_free[c] = i_trk_free_valid && free_is_request && (free_class == CLASS_W'(c));
    end

    for (int unsigned o = 0; o < OUTCOMES; o++) begin
      shared_total_out[o]  = shared_total_r;
      request_total_out[o] = request_total_r;
      for (int unsigned c = 0; c < CLASSES; c++) begin
        logic       take;
        logic       drop;
        logic [1:0] returned;
        logic [1:0] net_returned;
        logic [1:0] from_shared;
        logic [1:0] from_reserved;
        logic       net_take;
        logic       to_reserved;

        take = o[0] && (i_fresh_class == CLASS_W'(c));
        drop = o[1] && (i_held_class == CLASS_W'(c));

        returned = 2'(class_free[c]) + 2'(drop);
        net_take = take && (returned == 2'd0);
        net_returned = returned - 2'(take && (returned != 2'd0));
        if (shared_used_r[c] >= count_t'(net_returned)) from_shared = net_returned;
        else from_shared = shared_used_r[c][1:0];
        from_reserved = net_returned - from_shared;
        to_reserved = reserved_used_r[c] < reserve_r[c];

        reserved_used_out[o][c] = reserved_used_r[c] - count_t'(from_reserved) +
            count_t'(net_take && to_reserved);
        shared_used_out[o][c] = shared_used_r[c] - count_t'(from_shared) +
            count_t'(net_take && !to_reserved);
        shared_total_out[o] = shared_total_out[o] - count_t'(from_shared) +
            count_t'(net_take && !to_reserved);
        request_total_out[o] = request_total_out[o] - count_t'(returned) + count_t'(take);
      end
    end
  end

  logic [1:0] outcome;

  assign outcome           = {i_held_drop, i_fresh_take};
  assign reserved_used_nxt = reserved_used_out[outcome];
  assign shared_used_nxt   = shared_used_out[outcome];
  assign shared_total_nxt  = shared_total_out[outcome];
  assign request_total_nxt = request_total_out[outcome];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_used_r <= '0;
      shared_used_r   <= '0;
      shared_total_r  <= '0;
      request_total_r <= '0;
    end else begin
      reserved_used_r <= reserved_used_nxt;
      shared_used_r   <= shared_used_nxt;
      shared_total_r  <= shared_total_nxt;
      request_total_r <= request_total_nxt;
    end
  end

  logic request_room;

  assign request_room = request_total_r < count_t'(EXTERNAL_TRACKERS);

  for (genvar c = 0; c < CLASSES; c++) begin : g_may_take
    assign o_in_reserve[c] = reserved_used_r[c] < reserve_r[c];
    assign o_may_take[c]   = request_room && (o_in_reserve[c] || (shared_total_r < shared_cap_r));
  end

  // Trackers each class could still take: what is left of its reservation and
  // of the shared part, within the room left for requests
  count_t request_left;
  count_t shared_left;

  assign request_left   = count_t'(EXTERNAL_TRACKERS) - request_total_r;
  assign shared_left    = (shared_total_r < shared_cap_r) ? (shared_cap_r - shared_total_r) : '0;
  assign o_request_left = request_left;
  assign o_reserve_fit  = reserve_fit_r;

  always_comb begin
    for (int unsigned c = 0; c < CLASSES; c++) begin
      logic [COUNT_W:0] class_left;
      class_left = (COUNT_W + 1)'(shared_left);
      if (reserved_used_r[c] < reserve_r[c]) begin
        class_left = class_left + (COUNT_W + 1)'(reserve_r[c] - reserved_used_r[c]);
      end
      o_room[c] = (class_left < (COUNT_W + 1)'(request_left)) ? count_t'(class_left) : request_left;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker states
  // ---------------------------------------------------------------------------

  // Every tracker is in exactly one of: free, a candidate register, held for a
  // granted retry, taken by an internal flow in the previous cycle, or busy
  // (given to a request or to an internal flow).
  pool_vec_t               free_r;
  pool_vec_t               free_nxt;
  pool_vec_t               held_r;
  pool_vec_t               held_nxt;
  pool_vec_t               busy_r;
  pool_vec_t               busy_nxt;
  pool_vec_t               request_r;
  pool_vec_t               request_nxt;
  logic      [CLASS_W-1:0] class_r         [NUM_TRACKERS];

  logic                    fresh_valid_r;
  logic                    fresh_valid_nxt;
  trk_idx_t                fresh_trk_r;
  trk_idx_t                fresh_trk_nxt;
  logic      [        1:0] int_valid_r;
  logic      [        1:0] int_valid_nxt;
  trk_idx_t                int_trk_r       [           2];
  logic                    int_head_r;
  logic                    int_taken_r;
  trk_idx_t                int_taken_trk_r;

  assign free_is_request = request_r[i_trk_free[POOL_IDX_W-1:0]];
  assign free_class      = class_r[i_trk_free[POOL_IDX_W-1:0]];

  // ---------------------------------------------------------------------------
  // Candidate refill
  // ---------------------------------------------------------------------------

  // The internal candidate takes the lowest free tracker and the fresh one the
  // highest, so they never collide. With one tracker left, internal flows win
  // because requests can never hold more than EXTERNAL_TRACKERS.
  pool_vec_t first_onehot;
  pool_vec_t last_onehot;
  trk_idx_t  first_trk;
  trk_idx_t  last_trk;
  logic      any_free;
  logic      two_free;

  assign first_onehot = free_r & ~(prefix_up(free_r) << 1);
  assign last_onehot  = free_r & ~(prefix_down(free_r) >> 1);
  assign first_trk    = encode(first_onehot);
  assign last_trk     = encode(last_onehot);
  assign any_free     = |free_r;
  assign two_free     = any_free && (first_onehot != last_onehot);

  logic int_need;
  logic int_fill;
  logic fresh_need;
  logic fresh_fill;
  logic fresh_release;

  // Internal candidates sit in two slots, so a take from P2 only clears the
  // head slot and moves the head, and the other slot is offered at once. The
  // refill looks at the slots as registered and never at i_int_take.
  logic int_fill_slot;

  assign int_need      = !int_valid_r[0] || !int_valid_r[1];
  assign int_fill      = int_need && any_free;
  assign int_fill_slot = int_valid_r[int_head_r] ? !int_head_r : int_head_r;
  assign fresh_need    = (!fresh_valid_r || i_fresh_take) && request_room;
  assign fresh_fill    = fresh_need && (int_fill ? two_free : any_free);
  assign fresh_release = fresh_valid_r && !i_fresh_take && !request_room;

  always_comb begin
    int_valid_nxt = int_valid_r;
    if (i_int_take) int_valid_nxt[int_head_r] = 1'b0;
    if (int_fill) int_valid_nxt[int_fill_slot] = 1'b1;
  end

  assign fresh_valid_nxt = fresh_fill || (fresh_valid_r && !i_fresh_take && !fresh_release);
  assign fresh_trk_nxt   = fresh_fill ? last_trk : fresh_trk_r;

  assign o_int_avail     = int_valid_r[int_head_r];
  assign o_int_trk       = int_trk_r[int_head_r];
  assign o_fresh_avail   = fresh_valid_r;
  assign o_fresh_trk     = fresh_trk_r;

  // ---------------------------------------------------------------------------
  // Held trackers of one class
  // ---------------------------------------------------------------------------

  pool_vec_t held_of_class;
  pool_vec_t held_onehot;

  always_comb begin
    for (int unsigned i = 0; i < NUM_TRACKERS; i++) begin
      held_of_class[i] = held_r[i] && (class_r[i] == i_held_class);
    end
  end

  assign held_onehot  = held_of_class & ~(prefix_up(held_of_class) << 1);
  assign o_held_avail = |held_of_class;
  assign o_held_trk   = encode(held_onehot);

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------

  pool_vec_t fresh_onehot;
  pool_vec_t int_onehot;
  pool_vec_t freed_onehot;
  pool_vec_t fill_onehot;

  assign fresh_onehot = decode(1'b1, fresh_trk_r);
  assign int_onehot   = decode(int_taken_r, int_taken_trk_r);
  assign freed_onehot = decode(i_trk_free_valid, i_trk_free);
  assign fill_onehot  = (int_fill ? first_onehot : '0) | (fresh_fill ? last_onehot : '0);

  always_comb begin
    free_nxt = (free_r & ~fill_onehot) | freed_onehot;
    if (fresh_release) free_nxt = free_nxt | fresh_onehot;
    if (i_held_drop) free_nxt = free_nxt | held_onehot;

    held_nxt = held_r;
    if (i_held_take || i_held_drop) held_nxt = held_nxt & ~held_onehot;
    if (i_fresh_take && i_fresh_hold) held_nxt = held_nxt | fresh_onehot;

    busy_nxt = busy_r & ~freed_onehot;
    if (i_held_take) busy_nxt = busy_nxt | held_onehot;
    if (i_fresh_take && !i_fresh_hold) busy_nxt = busy_nxt | fresh_onehot;
    busy_nxt = busy_nxt | int_onehot;

    request_nxt = request_r & ~freed_onehot;
    if (i_held_drop) request_nxt = request_nxt & ~held_onehot;
    if (i_fresh_take) request_nxt = request_nxt | fresh_onehot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r        <= '1;
      held_r        <= '0;
      busy_r        <= '0;
      request_r     <= '0;
      fresh_valid_r <= 1'b0;
      int_valid_r   <= '0;
      int_head_r    <= 1'b0;
      int_taken_r   <= 1'b0;
    end else begin
      free_r        <= free_nxt;
      held_r        <= held_nxt;
      busy_r        <= busy_nxt;
      request_r     <= request_nxt;
      fresh_valid_r <= fresh_valid_nxt;
      int_valid_r   <= int_valid_nxt;
      int_head_r    <= int_head_r ^ i_int_take;
      int_taken_r   <= i_int_take;
    end
  end

  always_ff @(posedge i_clk) begin
    fresh_trk_r <= fresh_trk_nxt;
    if (int_fill) int_trk_r[int_fill_slot] <= first_trk;
    if (i_int_take) int_taken_trk_r <= o_int_trk;
    if (i_fresh_take) class_r[fresh_trk_r[POOL_IDX_W-1:0]] <= i_fresh_class;
  end

  // ---------------------------------------------------------------------------
  // Spare trackers
  // ---------------------------------------------------------------------------

  // Free trackers not offered to internal flows, the fresh candidate included.
  // A refill of the fresh candidate moves a tracker without changing the count.
  count_t spare_r;
  count_t spare_kept;
  count_t spare_taken;
  count_t spare_nxt;

  // The take arrives late from the ingress head, so both sums are formed
  // ahead of it and the take only selects one.
  assign spare_kept = spare_r + count_t'(i_trk_free_valid) + count_t'(i_held_drop) -
      count_t'(int_fill);
  assign spare_taken = spare_kept - count_t'(1);
  assign spare_nxt = i_fresh_take ? spare_taken : spare_kept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) spare_r <= count_t'(NUM_TRACKERS);
    else spare_r <= spare_nxt;
  end

  assign o_spare = spare_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  pool_vec_t fresh_slot;
  pool_vec_t int_slot;
  pool_vec_t int_taken_slot;
  logic      states_exclusive;
  logic      states_cover;
  logic      class_counts_match;
  int        request_count;

  assign fresh_slot = fresh_valid_r ? fresh_onehot : '0;
  assign int_slot = (int_valid_r[0] ? decode(
      1'b1, int_trk_r[0]
  ) : '0) | (int_valid_r[1] ? decode(
      1'b1, int_trk_r[1]
  ) : '0);
  assign int_taken_slot = int_onehot;

  always_comb begin
    int class_count[CLASSES];
    states_exclusive = ((free_r & held_r) | (free_r & busy_r) | (held_r & busy_r) |
                        ((free_r | held_r | busy_r) & (fresh_slot | int_slot | int_taken_slot)) |
                        (fresh_slot & (int_slot | int_taken_slot)) | (int_slot & int_taken_slot))
        == '0;
    states_cover = (free_r | held_r | busy_r | fresh_slot | int_slot | int_taken_slot) == '1;
    request_count = 0;
    for (int c = 0; c < int'(CLASSES); c++) class_count[c] = 0;
    for (int i = 0; i < int'(NUM_TRACKERS); i++) begin
      if (held_r[i] || (busy_r[i] && request_r[i])) begin
        request_count++;
        class_count[class_r[i]]++;
      end
    end
    class_counts_match = 1'b1;
    for (int c = 0; c < int'(CLASSES); c++) begin
      if (class_count[c] != int'(reserved_used_r[c]) + int'(shared_used_r[c])) begin
        class_counts_match = 1'b0;
      end
    end
  end

  a_states_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) states_exclusive && states_cover)
  else $error("th_ingress_pool: tracker in two states or in none");

  a_request_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (request_count == int'(request_total_r)) && class_counts_match)
  else $error("th_ingress_pool: usage counts disagree with tracker states");

  a_request_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(request_total_r) <= int'(EXTERNAL_TRACKERS))
  else $error("th_ingress_pool: requests hold internal trackers");

  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_trk_free_valid |-> ((int'(i_trk_free) < int'(NUM_TRACKERS)) &&
      busy_r[i_trk_free[POOL_IDX_W-1:0]]))
  else $error("th_ingress_pool: free of tracker %0d that is not busy", i_trk_free);

  a_fresh_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fresh_take |-> (fresh_valid_r && o_may_take[i_fresh_class]))
  else $error("th_ingress_pool: tracker taken that may not be given");

  a_held_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_held_take || i_held_drop) |-> o_held_avail)
  else $error("th_ingress_pool: no tracker held for the class");

  a_held_one_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_held_take && i_held_drop))
  else $error("th_ingress_pool: held tracker taken and dropped at once");

  a_int_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_int_take |-> o_int_avail)
  else $error("th_ingress_pool: internal take without a candidate");

  // The head slot is empty only when both are
  a_int_head_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int_valid_r[!int_head_r] |-> int_valid_r[int_head_r])
  else $error("th_ingress_pool: internal candidate behind an empty head");

  a_int_slots_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int_valid_r == 2'b11) |-> (int_trk_r[0] != int_trk_r[1]))
  else $error("th_ingress_pool: one tracker in both internal slots");

  a_returns_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_trk_free_valid && free_is_request) |->
      ((reserved_used_r[free_class] + shared_used_r[free_class]) != '0))
  else $error("th_ingress_pool: class count would go negative");

  a_spare_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(spare_r) == $countones(
      free_r
  ) + int'(fresh_valid_r))
  else $error("th_ingress_pool: spare count disagrees with the free trackers");

  count_t shared_sum;

  always_comb begin
    shared_sum = '0;
    for (int unsigned c = 0; c < CLASSES; c++) shared_sum = shared_sum + shared_used_r[c];
  end

  a_shared_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_total_r == shared_sum)
  else $error("th_ingress_pool: shared total disagrees with class counts");
`endif

endmodule
