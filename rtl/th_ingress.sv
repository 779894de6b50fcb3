// =============================================================================
// th_ingress.sv : request intake, tracker allocation and retry
// =============================================================================

module th_ingress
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

    // rx_req link (the 8-deep receive buffer is inside this unit)
    input  logic      i_rx_req_flitv,
    input  req_flit_t i_rx_req_flit,
    output logic      o_rx_req_lcrdv,
    input  logic      i_link_en,       // tag sweep done, credits may be issued

    // only the reservations and the age limit are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // accepted request to P0 (ingress head candidate). o_req_valid never depends on i_req_ready.
    // The tracker index is set aside when the request is accepted and is the request's own
    // from the cycle i_req_ready is high. i_req_ready reaches only the queue pointers.
    output logic      o_req_valid,
    output trk_idx_t  o_req_trk,
    output req_flit_t o_req,
    input  logic      i_req_ready,

    // trackers returned to the free pool, at most one per cycle
    input logic     i_trk_free_valid,
    input trk_idx_t i_trk_free,

    // internal allocation at P2 (SF victim flows, maintenance). Internal flows may
    // take any free tracker that is not held for a granted retry.
    output logic     o_int_avail,
    output trk_idx_t o_int_trk,
    input  logic     i_int_take,

    // RetryAck, PCrdGrant and the error responder's NDERR responses to tx_rsp
    output logic      o_rsp_valid,
    output rsp_flit_t o_rsp,
    input  logic      i_rsp_ready,

    // write data addressed to ERR_DBID, taken and dropped
    input logic     i_err_dat_valid,
    input node_id_t i_err_dat_src,

    input  node_id_t i_home_nid,
    output err_evt_t o_err,
    output logic     o_cnt_accepted,
    output logic     o_cnt_retry
);

  localparam int unsigned CLASS_W = $clog2(NUM_QOS_CLASSES);
  // The wait starts when th_rsp_tx takes the CompDBIDResp, a cycle before it
  // is on tx_rsp, and data reaches the responder two cycles after it is on
  // rx_dat. The last count waited is therefore ERR_DATA_TIMEOUT_CYCLES + 2.
  localparam int unsigned WAIT_LAST = ERR_DATA_TIMEOUT_CYCLES + 2;
  localparam int unsigned WAIT_W = $clog2(WAIT_LAST + 1);
  localparam int unsigned OPEN_MARGIN = 4;

  typedef logic [CLASS_W-1:0] class_t;

  typedef enum logic [1:0] {
    RESPONDER_IDLE = 2'd0,
    RESPONDER_SEND = 2'd1,
    RESPONDER_SENT = 2'd2,
    RESPONDER_DATA = 2'd3
  } responder_state_e;

  // ---------------------------------------------------------------------------
  // Receive buffer
  // ---------------------------------------------------------------------------

  logic      head_valid;
  req_flit_t head;
  logic      head_pop;

  th_link_rx #(
      .WIDTH(REQ_FLIT_W),
      .DEPTH(LINK_RX_DEPTH)
  ) u_rx (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_link_en),
      .i_flitv (i_rx_req_flitv),
      .i_flit  (i_rx_req_flit),
      .o_lcrdv (o_rx_req_lcrdv),
      .o_valid (head_valid),
      .o_flit  (head),
      .i_pop   (head_pop)
  );

  // ---------------------------------------------------------------------------
  // Head checks
  // ---------------------------------------------------------------------------

  class_t   head_class;
  cluster_t head_cluster;
  logic     source_ok;
  logic     opcode_ok;
  logic     size_ok;
  logic     aligned;
  logic     half_aligned;
  logic     resend;

  assign head_class = head.qos[QOS_W-1-:CLASS_W];
  assign head_cluster = head.src_id[CLUSTER_W-1:0];
  assign source_ok = is_cluster(head.src_id);
  assign resend = !head.allow_retry;

  assign opcode_ok = head.opcode inside {
      [REQ_READ_NO_SNP : REQ_MAKE_READ_UNIQUE],
      [REQ_CLEAN_UNIQUE : REQ_STASH_ONCE_SHARED],
      [REQ_CLEAN_SHARED : REQ_MAKE_INVALID],
      [REQ_WRITE_NO_SNP_PTL : REQ_WRITE_UNIQUE_FULL_STASH],
      [REQ_WRITE_BACK_PTL : REQ_WRITE_EVICT_OR_EVICT],
      [REQ_WRITE_NO_SNP_FULL_CLEAN_SH : REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP],
      [REQ_ATOMIC_STORE_ADD : REQ_ATOMIC_COMPARE]};

  // Natural alignment
  always_comb begin
    case (head.size)
      SIZE_1:  aligned = 1'b1;
      SIZE_2:  aligned = head.addr[0] == 1'b0;
      SIZE_4:  aligned = head.addr[1:0] == '0;
      SIZE_8:  aligned = head.addr[2:0] == '0;
      SIZE_16: aligned = head.addr[3:0] == '0;
      SIZE_32: aligned = head.addr[4:0] == '0;
      SIZE_64: aligned = head.addr[5:0] == '0;
      default: aligned = 1'b0;
    endcase
  end

  // AtomicCompare is aligned to half its size, the compare half
  always_comb begin
    case (head.size)
      SIZE_4:  half_aligned = head.addr[0] == 1'b0;
      SIZE_8:  half_aligned = head.addr[1:0] == '0;
      SIZE_16: half_aligned = head.addr[2:0] == '0;
      SIZE_32: half_aligned = head.addr[3:0] == '0;
      default: half_aligned = 1'b1;
    endcase
  end

  always_comb begin
    if (head.opcode == REQ_ATOMIC_COMPARE) begin
      size_ok = half_aligned && (head.size inside {SIZE_2, SIZE_4, SIZE_8, SIZE_16, SIZE_32});
    end else if (is_atomic(head.opcode)) begin
      size_ok = aligned && (head.size inside {SIZE_1, SIZE_2, SIZE_4, SIZE_8});
    end else if (head.opcode inside {REQ_READ_NO_SNP, REQ_READ_ONCE,
                                     REQ_READ_ONCE_CLEAN_INVALID, REQ_READ_ONCE_MAKE_INVALID,
                                     REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL,
                                     REQ_WRITE_NO_SNP_PTL_CLEAN_SH,
                                     REQ_WRITE_NO_SNP_PTL_CLEAN_INV,
                                     REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
                                     REQ_WRITE_UNIQUE_PTL_CLEAN_SH,
                                     REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP}) begin
      size_ok = aligned && (head.size inside {[SIZE_1 : SIZE_64]});
    end else begin
      size_ok = aligned && (head.size == SIZE_64);
    end
  end

  // ---------------------------------------------------------------------------
  // Head decision
  // ---------------------------------------------------------------------------

  logic                                            stage_free;
  logic                                            rsp_valid_r;
  logic                                            rsp_free;
  responder_state_e                                responder_r;

  logic                                            fresh_avail;
  trk_idx_t                                        fresh_trk;
  logic             [NUM_QOS_CLASSES-1:0]          may_take;
  logic                                            held_avail;
  trk_idx_t                                        held_trk;
  logic                                            grant_req;
  cluster_t                                        grant_cluster;
  class_t                                          grant_class;
  logic                                            grant_fire;
  logic                                            query_granted;
  logic             [NUM_QOS_CLASSES-1:0]          class_waiting;
  logic             [NUM_QOS_CLASSES-1:0]          class_open_r;
  logic             [NUM_QOS_CLASSES-1:0]          in_reserve;
  logic             [NUM_QOS_CLASSES-1:0][TRK_W:0] room;
  logic             [            TRK_W:0]          spare;
  logic             [            TRK_W:0]          request_left;
  logic                                            reserve_open_r;
  logic                                            reserve_fit;
  logic                                            retry_waiting;
  logic                                            grant_due;

  logic                                            granted;
  logic                                            malformed;
  logic                                            to_error;
  logic                                            drop_grant;
  logic                                            new_ok;
  logic                                            error_fire;
  logic                                            resend_fire;
  logic                                            accept_fire;
  logic                                            retry_fire;
  logic                                            responder_send;

  assign rsp_free = !rsp_valid_r || i_rsp_ready;

  // The cluster index of a non-cluster source aliases a real cluster, so
  // every path that touches the retry state below requires source_ok.
  assign granted = query_granted;
  assign malformed = !opcode_ok || !size_ok;
  assign to_error = !source_ok || malformed || (resend && !granted);
  assign drop_grant = source_ok && malformed && resend && granted;

  // While any retry waits, a new request is accepted only if more than
  // OPEN_MARGIN trackers were free for its class in the previous cycle.
  // Room alone is not enough, because internal flows may hold every free
  // tracker while the reservations still show room. A request inside its own
  // class's reservation, with no retry of that class waiting, skips the room
  // check of its class. It keeps the margin on the spare trackers while a
  // waiting class may take a tracker, because that class's grant draws on
  // them, and needs no margin while none may. The margin on the pool is kept
  // only when the reservations add up to more than the pool, because only
  // then can its take use a place that another class could be granted.
  assign retry_waiting = |class_waiting;
  assign grant_due = |(class_waiting & may_take);
  assign new_ok = may_take[head_class] && (!retry_waiting || class_open_r[head_class] ||
      (in_reserve[head_class] && !class_waiting[head_class] && (reserve_open_r || !grant_due))) &&
      fresh_avail && !grant_fire;

  // The flags are one cycle old. Each cycle can remove two spare trackers (an
  // internal refill and a take), so a margin of four still leaves the fresh
  // candidate refilled for a grant in the cycle after an acceptance.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_open_r   <= '0;
      reserve_open_r <= 1'b0;
    end else begin
      for (int unsigned c = 0; c < NUM_QOS_CLASSES; c++) begin
        class_open_r[c] <= (room[c] > (TRK_W + 1)'(OPEN_MARGIN)) &&
            (spare > (TRK_W + 1)'(OPEN_MARGIN));
      end
      reserve_open_r <= (reserve_fit || (request_left > (TRK_W + 1)'(OPEN_MARGIN))) &&
          (spare > (TRK_W + 1)'(OPEN_MARGIN));
    end
  end

  // The grant acts on the choice registered in the previous cycle, and the
  // class is checked again because the last cycle's take may have used its room.
  assign grant_fire = grant_req && may_take[grant_class] && fresh_avail && rsp_free;
  assign responder_send = (responder_r == RESPONDER_SEND) && rsp_free && !grant_fire;

  assign error_fire = head_valid && to_error && (responder_r == RESPONDER_IDLE);
  assign resend_fire = head_valid && !to_error && resend && stage_free;
  assign accept_fire = head_valid && !to_error && !resend && new_ok && stage_free;
  assign retry_fire  = head_valid && !to_error && !resend && !new_ok && rsp_free &&
      !grant_fire && !responder_send;

  assign head_pop = error_fire || resend_fire || accept_fire || retry_fire;

  // ---------------------------------------------------------------------------
  // Tracker pool and retry queues
  // ---------------------------------------------------------------------------

  // Frees come from the tracker's completion logic and are registered here
  // before they touch the pool counts.
  logic     trk_free_valid_r;
  trk_idx_t trk_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) trk_free_valid_r <= 1'b0;
    else trk_free_valid_r <= i_trk_free_valid;
  end

  always_ff @(posedge i_clk) begin
    trk_free_r <= i_trk_free;
  end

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
      .i_reserve       (i_cfg.qos_reserve),
      .o_fresh_avail   (fresh_avail),
      .o_fresh_trk     (fresh_trk),
      .i_fresh_take    (grant_fire || accept_fire),
      .i_fresh_hold    (grant_fire),
      .i_fresh_class   (grant_fire ? grant_class : head_class),
      .o_may_take      (may_take),
      .o_in_reserve    (in_reserve),
      .o_room          (room),
      .o_spare         (spare),
      .o_request_left  (request_left),
      .o_reserve_fit   (reserve_fit),
      .i_held_class    (head_class),
      .o_held_avail    (held_avail),
      .o_held_trk      (held_trk),
      .i_held_take     (resend_fire),
      .i_held_drop     (error_fire && drop_grant),
      .o_int_avail     (o_int_avail),
      .o_int_trk       (o_int_trk),
      .i_int_take      (i_int_take),
      .i_trk_free_valid(trk_free_valid_r),
      .i_trk_free      (trk_free_r)
  );

  th_ingress_retry u_retry (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_age_limit    (i_cfg.retry_age_limit),
      .i_retry_valid  (retry_fire),
      .i_retry_cluster(head_cluster),
      .i_retry_class  (head_class),
      .i_may_take     (may_take),
      .o_grant_req    (grant_req),
      .o_grant_cluster(grant_cluster),
      .o_grant_class  (grant_class),
      .i_grant_fire   (grant_fire),
      .i_query_cluster(head_cluster),
      .i_query_class  (head_class),
      .o_query_granted(query_granted),
      .i_consume      (resend_fire || (error_fire && drop_grant)),
      .o_class_waiting(class_waiting)
  );

  // ---------------------------------------------------------------------------
  // Request to P0
  // ---------------------------------------------------------------------------

  // Accepted requests wait for P0 in a two-entry queue. Room is taken from the
  // registered count, so the P0 launch choice (i_req_ready) reaches only the
  // count and the read pointer, never the head decision or the pool.
  localparam int unsigned QUEUE_DEPTH = 2;

  typedef logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count_t;

  req_flit_t    queue_flit_r    [QUEUE_DEPTH];
  trk_idx_t     queue_trk_r     [QUEUE_DEPTH];
  logic         queue_head_r;
  queue_count_t queue_count_r;
  queue_count_t queue_count_nxt;
  logic         queue_push;
  logic         queue_pop;
  logic         queue_slot;

  assign stage_free      = queue_count_r != queue_count_t'(QUEUE_DEPTH);
  assign queue_push      = resend_fire || accept_fire;
  assign queue_pop       = o_req_valid && i_req_ready;
  assign queue_slot      = queue_head_r ^ (queue_count_r != '0);
  assign queue_count_nxt = queue_count_r + queue_count_t'(queue_push) - queue_count_t'(queue_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= 1'b0;
      queue_count_r <= '0;
    end else begin
      queue_head_r  <= queue_head_r ^ queue_pop;
      queue_count_r <= queue_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_flit_r[queue_slot] <= head;
      queue_trk_r[queue_slot]  <= resend_fire ? held_trk : fresh_trk;
    end
  end

  assign o_req_valid = queue_count_r != '0;
  assign o_req       = queue_flit_r[queue_head_r];
  assign o_req_trk   = queue_trk_r[queue_head_r];

  // ---------------------------------------------------------------------------
  // Error responder
  // ---------------------------------------------------------------------------

  responder_state_e              responder_nxt;
  node_id_t                      responder_src_r;
  txn_id_t                       responder_txn_r;
  qos_t                          responder_qos_r;
  logic                          responder_data_r;
  line_addr_t                    responder_addr_r;
  logic                          responder_data_in;
  logic             [WAIT_W-1:0] responder_wait_r;
  logic                          responder_timeout;

  // A node that never sends the write data it owes would hold rx_req, so the
  // responder gives up after ERR_DATA_TIMEOUT_CYCLES and logs the node.
  assign responder_data_in = i_err_dat_valid && (i_err_dat_src == responder_src_r);
  assign responder_timeout = (responder_r == RESPONDER_DATA) && !responder_data_in &&
      (responder_wait_r == WAIT_W'(WAIT_LAST));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) responder_wait_r <= '0;
    else if (responder_r != RESPONDER_DATA) responder_wait_r <= '0;
    else responder_wait_r <= responder_wait_r + WAIT_W'(1);
  end

  always_comb begin
    responder_nxt = responder_r;
    case (responder_r)
      RESPONDER_IDLE: if (error_fire) responder_nxt = RESPONDER_SEND;
      RESPONDER_SEND: begin
        if (responder_send) responder_nxt = responder_data_r ? RESPONDER_SENT : RESPONDER_IDLE;
      end

      // Nothing else is loaded while the CompDBIDResp waits in the response
      // register, so the first ready is its own.
      RESPONDER_SENT: if (rsp_valid_r && i_rsp_ready) responder_nxt = RESPONDER_DATA;
      RESPONDER_DATA: if (responder_data_in || responder_timeout) responder_nxt = RESPONDER_IDLE;
      default: responder_nxt = RESPONDER_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) responder_r <= RESPONDER_IDLE;
    else responder_r <= responder_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (error_fire) begin
      responder_src_r  <= head.src_id;
      responder_txn_r  <= head.txn_id;
      responder_qos_r  <= head.qos;
      responder_data_r <= has_write_data(head.opcode);
      responder_addr_r <= head.addr[PA_W-1:LINE_OFFSET_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  rsp_flit_t rsp_nxt;
  rsp_flit_t rsp_r;
  logic      rsp_load;

  assign rsp_load = grant_fire || responder_send || retry_fire;

  always_comb begin
    rsp_nxt        = '0;
    rsp_nxt.src_id = i_home_nid;
    if (grant_fire) begin
      rsp_nxt.tgt_id = node_id_t'(grant_cluster);
      rsp_nxt.opcode = RSP_PCRD_GRANT;
      rsp_nxt.qos    = {grant_class, {(QOS_W - CLASS_W) {1'b0}}};
    end else if (responder_send) begin
      rsp_nxt.tgt_id   = responder_src_r;
      rsp_nxt.txn_id   = responder_txn_r;
      rsp_nxt.opcode   = responder_data_r ? RSP_COMP_DBID_RESP : RSP_COMP;
      rsp_nxt.resp_err = RESP_ERR_NDERR;
      rsp_nxt.dbid     = ERR_DBID;
      rsp_nxt.qos      = responder_qos_r;
    end else begin
      rsp_nxt.tgt_id = head.src_id;
      rsp_nxt.txn_id = head.txn_id;
      rsp_nxt.opcode = RSP_RETRY_ACK;
      rsp_nxt.qos    = head.qos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rsp_valid_r <= 1'b0;
    else rsp_valid_r <= rsp_load || (rsp_valid_r && !i_rsp_ready);
  end

  always_ff @(posedge i_clk) begin
    if (rsp_load) rsp_r <= rsp_nxt;
  end

  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp       = rsp_r;

  // ---------------------------------------------------------------------------
  // Error log and counters
  // ---------------------------------------------------------------------------

  err_evt_t err_r;
  logic     cnt_accepted_r;
  logic     cnt_retry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r          <= '0;
      cnt_accepted_r <= 1'b0;
      cnt_retry_r    <= 1'b0;
    end else begin
      err_r.valid <= error_fire || responder_timeout;
      if (responder_timeout) begin
        err_r.code   <= ERR_DATA_TIMEOUT;
        err_r.addr   <= responder_addr_r;
        err_r.src_id <= responder_src_r;
      end else begin
        err_r.code   <= source_ok ? ERR_MALFORMED : ERR_BAD_SOURCE;
        err_r.addr   <= head.addr[PA_W-1:LINE_OFFSET_W];
        err_r.src_id <= head.src_id;
      end
      cnt_accepted_r <= queue_push;
      cnt_retry_r    <= retry_fire;
    end
  end

  assign o_err          = err_r;
  assign o_cnt_accepted = cnt_accepted_r;
  assign o_cnt_retry    = cnt_retry_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req_valid && !i_req_ready) |=> (o_req_valid && $stable(
      o_req_trk
  ) && $stable(
      o_req
  )))
  else $error("th_ingress: request to P0 changed while waiting");

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid && !i_rsp_ready) |=> (o_rsp_valid && $stable(
      o_rsp
  )))
  else $error("th_ingress: response changed while waiting");

  a_ready_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_ready |-> o_req_valid)
  else $error("th_ingress: P0 took a request that was not offered");

  a_one_head_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {error_fire, resend_fire, accept_fire, retry_fire}
  ))
  else $error("th_ingress: head taken by two actions");

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {grant_fire, responder_send, retry_fire}
  ))
  else $error("th_ingress: two responses in one cycle");

  // An acceptance past waiting retries leaves a tracker for the next grant
  a_open_keeps_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept_fire && retry_waiting && (grant_due || class_open_r[head_class])) |=> fresh_avail)
  else $error("th_ingress: new request took the tracker of the next grant");

  a_resend_has_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resend_fire |-> held_avail)
  else $error("th_ingress: granted retry has no held tracker");

  a_staged_not_internal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_req_valid && o_int_avail) |-> (o_req_trk != o_int_trk))
  else $error("th_ingress: tracker offered to P0 and to internal flows");

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queue_count_r) <= int'(QUEUE_DEPTH))
  else $error("th_ingress: P0 queue overflow");

  a_queue_trackers_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (queue_count_r == queue_count_t'(QUEUE_DEPTH)) |-> (queue_trk_r[0] != queue_trk_r[1]))
  else $error("th_ingress: one tracker queued twice for P0");

  a_responder_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((responder_r == RESPONDER_DATA) &&
      (responder_wait_r == WAIT_W'(WAIT_LAST))) |=> (responder_r == RESPONDER_IDLE))
  else $error("th_ingress: error responder waited past its time-out");

  a_responder_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (responder_r == RESPONDER_SENT) |-> (rsp_valid_r && (rsp_r.opcode == RSP_COMP_DBID_RESP)))
  else $error("th_ingress: error responder lost its CompDBIDResp before it was sent");

  a_staged_not_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_trk_free_valid && o_req_valid) |-> ((i_trk_free != o_req_trk || i_req_ready) &&
      ((queue_count_r != queue_count_t'(QUEUE_DEPTH)) || (i_trk_free != queue_trk_r[!queue_head_r]))))
  else $error("th_ingress: queued tracker freed before P0 took it");
`endif

endmodule
