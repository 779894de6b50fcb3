// =============================================================================
// tb_th_ingress.sv : th_ingress against an allocation and retry model
// =============================================================================

module tb_th_ingress
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS      = RED_NUM_TRACKERS,
    parameter int unsigned INTERNAL_TRACKERS = RED_INTERNAL_TRACKERS,
    parameter int unsigned QOS_FLOOR_0       = 1,
    parameter int unsigned QOS_FLOOR_1       = 1,
    parameter int unsigned QOS_FLOOR_2       = 1,
    parameter int unsigned QOS_FLOOR_3       = 2,
    parameter int unsigned PHASE_CYCLES      = 20000,
    parameter bit          DUE_GRANTS_ONLY   = 0,
    parameter bit          PASS_GRANT_ONLY   = 0
);

  localparam int EXTERNAL = int'(NUM_TRACKERS - INTERNAL_TRACKERS);
  localparam int CLASSES = int'(NUM_QOS_CLASSES);
  localparam int CLUSTERS = int'(NUM_CLUSTERS);
  localparam int WATCHDOG_CYCLES = int'(PHASE_CYCLES) * 12 + 40000;
  localparam int MAX_OUTSTANDING = 6;
  localparam int HOLD_SCALE = int'(NUM_TRACKERS / RED_NUM_TRACKERS);
  localparam node_id_t HOME = 7'd37;
  localparam int DATA_TIMEOUT = 1024;
  // th_rsp_tx puts a flit on tx_rsp one cycle after it takes it, and write
  // data reaches the error responder two cycles after it is on rx_dat.
  localparam int TX_RSP_DELAY = 1;
  localparam int RX_DAT_DELAY = 2;
  localparam int DATA_LAST = DATA_TIMEOUT + TX_RSP_DELAY + RX_DAT_DELAY;
  // Each class queue holds three retries in registers and the queues share
  // 252 more places. Further retries are counted in overflow.
  localparam int QUEUE_REGISTERS = 3;
  localparam int QUEUE_SHARED = 252;
  // Cycles of plenty before the candidate registers are taken to be full.
  // A free reaches the pool two cycles after the model sees it, and a refill
  // takes one more.
  localparam int HISTORY = 6;
  // A new request passes waiting retries only while its class room and the
  // free trackers both exceed OPEN_MARGIN. The model also counts internal
  // candidates and frees not yet registered, so it settles well above that.
  localparam int OPEN_MARGIN = 4;
  localparam int SETTLED_FREE = OPEN_MARGIN + 6;
  // Free trackers kept for internal flows, which the spare count leaves out
  localparam int INTERNAL_SLOTS = 2;
  localparam int FLOORS[CLASSES] = '{
      int'(QOS_FLOOR_0),
      int'(QOS_FLOOR_1),
      int'(QOS_FLOOR_2),
      int'(QOS_FLOOR_3)
  };

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_ingress: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic      rx_flitv;
  req_flit_t rx_flit;
  logic      rx_lcrdv;
  logic      link_en;
  cfg_t      cfg;
  logic      req_valid;
  trk_idx_t  req_trk;
  req_flit_t req;
  logic      req_ready;
  logic      trk_free_valid;
  trk_idx_t  trk_free;
  logic      int_avail;
  trk_idx_t  int_trk;
  logic      int_take;
  logic      rsp_valid;
  rsp_flit_t rsp;
  logic      rsp_ready;
  logic      err_dat_valid;
  node_id_t  err_dat_src;
  err_evt_t  err;
  logic      cnt_accepted;
  logic      cnt_retry;

  th_ingress #(
      .NUM_TRACKERS     (NUM_TRACKERS),
      .INTERNAL_TRACKERS(INTERNAL_TRACKERS),
      .QOS_FLOOR_0      (QOS_FLOOR_0),
      .QOS_FLOOR_1      (QOS_FLOOR_1),
      .QOS_FLOOR_2      (QOS_FLOOR_2),
      .QOS_FLOOR_3      (QOS_FLOOR_3)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_rx_req_flitv  (rx_flitv),
      .i_rx_req_flit   (rx_flit),
      .o_rx_req_lcrdv  (rx_lcrdv),
      .i_link_en       (link_en),
      .i_cfg           (cfg),
      .o_req_valid     (req_valid),
      .o_req_trk       (req_trk),
      .o_req           (req),
      .i_req_ready     (req_ready),
      .i_trk_free_valid(trk_free_valid),
      .i_trk_free      (trk_free),
      .o_int_avail     (int_avail),
      .o_int_trk       (int_trk),
      .i_int_take      (int_take),
      .o_rsp_valid     (rsp_valid),
      .o_rsp           (rsp),
      .i_rsp_ready     (rsp_ready),
      .i_err_dat_valid (err_dat_valid),
      .i_err_dat_src   (err_dat_src),
      .i_home_nid      (HOME),
      .o_err           (err),
      .o_cnt_accepted  (cnt_accepted),
      .o_cnt_retry     (cnt_retry)
  );

  // ---------------------------------------------------------------------------
  // Request rules
  // ---------------------------------------------------------------------------

  req_opcode_e legal_ops[$];

  initial begin
    for (int op = 0; op < 128; op++) begin
      req_opcode_e value;
      value = req_opcode_e'(op);
      if (value.name() != "" && value != REQ_READ_NO_SNP_SEP) legal_ops.push_back(value);
    end
  end

  function automatic bit op_known(logic [6:0] op);
    foreach (legal_ops[i]) if (legal_ops[i] == req_opcode_e'(op)) return 1;
    return 0;
  endfunction

  function automatic bit op_any_size(req_opcode_e op);
    case (op)
      REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_ONCE_CLEAN_INVALID, REQ_READ_ONCE_MAKE_INVALID,
      REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_PTL, REQ_WRITE_NO_SNP_PTL_CLEAN_SH,
      REQ_WRITE_NO_SNP_PTL_CLEAN_INV, REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
      REQ_WRITE_UNIQUE_PTL_CLEAN_SH, REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP:
      return 1;
      default: return 0;
    endcase
  endfunction

  function automatic bit op_has_data(logic [6:0] op);
    int value;
    value = int'(op);
    if (!op_known(op)) return 0;
    if (value >= 'h40 && value <= 'h51) return 1;
    if (value >= 'h28 && value <= 'h2B) return 1;
    if (value >= 'h30 && value <= 'h3E) return 1;
    if (value >= 'h20 && value <= 'h26) return value != 'h24 && value != 'h25;
    return 0;
  endfunction

  // Size in bytes, alignment and opcode together
  function automatic bit request_legal(req_flit_t flit);
    int bytes;
    int offset;
    if (!op_known(flit.opcode)) return 0;
    if (flit.size == 3'd7) return 0;
    bytes  = 1 << int'(flit.size);
    offset = int'(flit.addr[5:0]);
    if (flit.opcode == REQ_ATOMIC_COMPARE) begin
      return bytes >= 2 && bytes <= 32 && (offset % (bytes / 2)) == 0;
    end
    if (int'(flit.opcode) >= 'h40 && int'(flit.opcode) <= 'h50) begin
      return bytes <= 8 && (offset % bytes) == 0;
    end
    if (op_any_size(flit.opcode)) return (offset % bytes) == 0;
    return bytes == 64 && offset == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  typedef struct {
    req_flit_t flit;
    int        sent;
  } sent_t;

  sent_t sent_q[$];

  // Requests accepted and not yet taken by P0, in order
  typedef struct {
    req_flit_t flit;
    int        class_index;
  } queued_t;

  queued_t p0_q[$];

  // A new request may pass waiting retries when, one cycle earlier, both its
  // class room and the free trackers exceeded OPEN_MARGIN. A request inside
  // its reservation with no retry of its class waiting needs only the free
  // trackers and the pool room left to requests above OPEN_MARGIN.
  bit open_prev[CLASSES];
  bit reserve_open_prev;
  int stat_open_accepts;
  int stat_reserve_passes;

  // Grant choice of the previous cycle, which a grant in this cycle must match
  bit pick_valid;
  bit pick_aged;
  bit pick_below;  // an older aged head of a lower class went first
  int pick_class;
  int pick_cluster;

  // Free driven in the previous cycle, counted by the pool one cycle late
  bit late_free_valid;
  trk_idx_t late_free;
  bit free_sent[NUM_TRACKERS];

  int reserve[CLASSES];
  int shared_cap;
  int used[CLASSES];
  int pending[CLASSES][CLUSTERS];
  int granted[CLASSES][CLUSTERS];
  int queue[CLASSES][$];
  int queue_stamp[CLASSES][$];
  bit queue_later[CLASSES][$];  // cluster had an earlier retry of the class waiting
  int age_limit;

  // trackers: 0 free, 1 request of class trk_class, 2 internal
  int trk_use[NUM_TRACKERS];
  int trk_class[NUM_TRACKERS];
  int free_due[NUM_TRACKERS];

  typedef enum int {
    RESPONDER_IDLE,
    RESPONDER_SEND,
    RESPONDER_SENT,
    RESPONDER_DATA
  } responder_e;

  // Overflow counts and the move registered one cycle ahead
  int         overflow             [CLASSES] [CLUSTERS];
  bit         move_valid;
  int         move_class;
  int         move_cluster;
  int         moved_class;
  int         moved_cluster        [CLASSES];

  responder_e responder;
  node_id_t   responder_src;
  rsp_flit_t  responder_rsp;
  line_addr_t responder_addr;
  int         responder_data_start;

  int         history_free         [HISTORY];
  int         history_used         [HISTORY];

  int         retries_sent         [CLASSES] [CLUSTERS];
  int         grants_sent          [CLASSES] [CLUSTERS];
  int         stat_accepted;
  int         stat_retries;
  int         stat_grants;
  int         stat_errors;
  int         stat_aged_grants;
  int         stat_later_aged;
  int         stat_oldest_picks;
  int         stat_resends;
  int         stat_reserve_hits;
  int         stat_timeouts;
  int         stat_overflows;
  int         stat_moves;
  int         stat_error_comps;
  int         most_waiting;

  function automatic int used_total();
    int total;
    total = 0;
    for (int c = 0; c < CLASSES; c++) total += used[c];
    return total;
  endfunction

  function automatic int shared_used();
    int total;
    total = 0;
    for (int c = 0; c < CLASSES; c++) if (used[c] > reserve[c]) total += used[c] - reserve[c];
    return total;
  endfunction

  function automatic bit may_take(int c);
    if (used_total() >= EXTERNAL) return 0;
    return used[c] < reserve[c] || shared_used() < shared_cap;
  endfunction

  // Trackers a class could still take, within the room left for requests
  function automatic int room(int c);
    int shared_left;
    int reserved_left;
    int request_left;
    request_left  = EXTERNAL - used_total();
    shared_left   = shared_cap > shared_used() ? shared_cap - shared_used() : 0;
    reserved_left = reserve[c] > used[c] ? reserve[c] - used[c] : 0;
    return shared_left + reserved_left < request_left ? shared_left + reserved_left : request_left;
  endfunction

  function automatic int pending_total();
    int total;
    total = 0;
    for (int c = 0; c < CLASSES; c++) for (int k = 0; k < CLUSTERS; k++) total += pending[c][k];
    return total;
  endfunction

  function automatic int free_count();
    int total;
    total = -int'(p0_q.size());
    for (int t = 0; t < int'(NUM_TRACKERS); t++) if (trk_use[t] == 0) total++;
    for (int c = 0; c < CLASSES; c++) for (int k = 0; k < CLUSTERS; k++) total -= granted[c][k];
    return total;
  endfunction

  // Enough trackers free for long enough that every candidate register is full
  function automatic bit settled();
    for (int i = 0; i < HISTORY; i++) begin
      if (history_free[i] < SETTLED_FREE || history_used[i] > EXTERNAL - 2) return 0;
    end
    return 1;
  endfunction

  function automatic bit class_overflow(int c);
    for (int k = 0; k < CLUSTERS; k++) if (overflow[c][k] != 0) return 1;
    return 0;
  endfunction

  function automatic bit queue_room(int c);
    int shared_used_places;
    shared_used_places = 0;
    for (int cc = 0; cc < CLASSES; cc++) begin
      if (queue[cc].size() > QUEUE_REGISTERS)
        shared_used_places += queue[cc].size() - QUEUE_REGISTERS;
    end
    return queue[c].size() < QUEUE_REGISTERS || shared_used_places < QUEUE_SHARED;
  endfunction

  function automatic bit class_waiting(int c);
    return queue[c].size() != 0 || class_overflow(c);
  endfunction

  function automatic bit retry_waiting();
    for (int c = 0; c < CLASSES; c++) if (class_waiting(c)) return 1;
    return 0;
  endfunction

  function automatic bit in_reserve(int c);
    return used[c] < reserve[c];
  endfunction

  // A waiting class that may take a tracker has a grant coming
  function automatic bit grant_due();
    for (int c = 0; c < CLASSES; c++) if (class_waiting(c) && may_take(c)) return 1;
    return 0;
  endfunction

  // Reservations within the pool leave the other classes' room untouched
  function automatic bit reserve_fit();
    int total;
    total = 0;
    for (int c = 0; c < CLASSES; c++) total += reserve[c];
    return total <= EXTERNAL;
  endfunction

  function automatic int request_left();
    return EXTERNAL - used_total();
  endfunction

  function automatic int highest_aged(bit candidates[CLASSES]);
    int result;
    result = -1;
    for (int c = 0; c < CLASSES; c++) if (candidates[c]) result = c;
    return result;
  endfunction

  function automatic bit aged(int stamp, int now);
    return now - stamp >= age_limit;
  endfunction

  function automatic void set_config(int reserve_0, int reserve_1, int reserve_2, int reserve_3,
                                     int limit);
    int programmed[CLASSES];
    int total;
    programmed[0] = reserve_0;
    programmed[1] = reserve_1;
    programmed[2] = reserve_2;
    programmed[3] = reserve_3;
    cfg = '0;
    total = 0;
    for (int c = 0; c < CLASSES; c++) begin
      cfg.qos_reserve[c] = (TRK_W + 1)'(programmed[c]);
      reserve[c] = programmed[c] > FLOORS[c] ? programmed[c] : FLOORS[c];
      total += reserve[c];
    end
    shared_cap = total < EXTERNAL ? EXTERNAL - total : 0;
    cfg.retry_age_limit = 12'(limit);
    age_limit = limit;
  endfunction

  // ---------------------------------------------------------------------------
  // Cluster and link models
  // ---------------------------------------------------------------------------

  // Nodes 0..31 are clusters, the rest are sources that are not clusters
  localparam int NODES = 36;
  localparam int ROGUE_NODES[4] = '{40, 33, 50, 127};

  req_flit_t send_q[NODES][$];
  req_flit_t retried[CLUSTERS][CLASSES][$];
  int outstanding[NODES];
  logic [7:0] next_txn[NODES];
  int credits;
  int send_pointer;

  int err_data_due;
  node_id_t err_data_src;
  int withhold_rate;  // percent of error-responder writes whose data never comes

  int new_rate;  // percent per node per cycle
  int max_outstanding = MAX_OUTSTANDING;  // requests a cluster keeps open
  int err_data_delay = -1;  // cycles from CompDBIDResp taken to error data, random if negative
  bit rsp_hold;  // tx_rsp takes nothing
  int malformed_rate;  // percent of new cluster requests
  int hold_min;
  int hold_max;
  int int_rate;
  bit traffic_on;
  bit frees_on;
  int class_bias;  // -1 any class, else the only class generated

  function automatic node_id_t node_id(int node);
    return node < CLUSTERS ? node_id_t'(node) : node_id_t'(ROGUE_NODES[node-CLUSTERS]);
  endfunction

  function automatic req_flit_t make_request(int node, bit malformed);
    req_flit_t flit;
    req_opcode_e op;
    int bytes;
    int class_pick;
    flit = '0;
    op = legal_ops[$urandom_range(legal_ops.size()-1)];
    flit.opcode = op;
    flit.size = SIZE_64;
    if (op == REQ_ATOMIC_COMPARE) flit.size = req_size_e'($urandom_range(5, 1));
    else if (int'(op) >= 'h40) flit.size = req_size_e'($urandom_range(3, 0));
    else if (op_any_size(op)) flit.size = req_size_e'($urandom_range(6, 0));
    bytes = 1 << int'(flit.size);
    flit.addr = PA_W'({$urandom(), $urandom()});
    flit.addr[5:0] = 6'(($urandom_range(63) / bytes) * bytes);
    if (op == REQ_ATOMIC_COMPARE && $urandom_range(1) == 1)
      flit.addr[5:0] = 6'(($urandom_range(63) / (bytes / 2)) * (bytes / 2));
    if (malformed) begin
      case ($urandom_range(
          4
      ))
        0: flit.opcode = ($urandom_range(1) == 1) ? REQ_READ_NO_SNP_SEP : req_opcode_e'(7'h7F);
        1: begin
          flit.opcode = REQ_READ_SHARED;
          flit.size   = SIZE_32;
        end
        2: begin
          flit.opcode  = REQ_ATOMIC_LOAD_ADD;
          flit.size    = SIZE_8;
          flit.addr[2] = 1'b1;
        end
        3: begin
          flit.size = SIZE_64;
          flit.addr[5:0] = 6'($urandom_range(63, 1));
        end
        default: begin
          flit.opcode = REQ_ATOMIC_COMPARE;
          flit.size   = SIZE_1;
        end
      endcase
    end
    class_pick = class_bias >= 0 ? class_bias : $urandom_range(CLASSES - 1);
    flit.qos = {2'(class_pick), 2'($urandom())};
    flit.tgt_id = HOME;
    flit.src_id = node_id(node);
    flit.txn_id = next_txn[node];
    next_txn[node] = next_txn[node] + 8'd1;
    flit.allow_retry = 1'b1;
    flit.lpid = lpid_t'($urandom());
    return flit;
  endfunction

  // ---------------------------------------------------------------------------
  // Response delivery to the nodes
  // ---------------------------------------------------------------------------

  task automatic deliver(rsp_flit_t flit);
    int node;
    int c;
    node = -1;
    if (flit.src_id != HOME) $fatal(1, "tb_th_ingress: response source %0d", flit.src_id);
    for (int n = 0; n < NODES; n++) if (node_id(n) == flit.tgt_id) node = n;
    if (node < 0) $fatal(1, "tb_th_ingress: response to unknown node %0d", flit.tgt_id);
    case (flit.opcode)
      RSP_RETRY_ACK: begin
        if (node >= CLUSTERS) $fatal(1, "tb_th_ingress: RetryAck to node %0d", flit.tgt_id);
      end
      RSP_PCRD_GRANT: begin
        req_flit_t again;
        c = int'(flit.qos[3:2]);
        if (node >= CLUSTERS || retried[node][c].size() == 0) begin
          $fatal(1, "tb_th_ingress: PCrdGrant to node %0d class %0d with no retried request",
                 flit.tgt_id, c);
        end
        again = retried[node][c].pop_front();
        again.allow_retry = 1'b0;
        // a re-send that arrives malformed still uses up its grant
        if ($urandom_range(99) < malformed_rate) again.opcode = req_opcode_e'(7'h7F);
        send_q[node].push_back(again);
      end
      RSP_COMP, RSP_COMP_DBID_RESP: begin
        if (flit.resp_err != RESP_ERR_NDERR || flit.dbid != ERR_DBID) begin
          $fatal(1, "tb_th_ingress: error response fields wrong");
        end
        outstanding[node]--;
        if (flit.opcode == RSP_COMP_DBID_RESP && $urandom_range(99) >= withhold_rate) begin
          err_data_due = cycle +
              (err_data_delay >= 0 ? err_data_delay : int'($urandom_range(12, 1)));
          err_data_src = flit.tgt_id;
        end
      end
      default: $fatal(1, "tb_th_ingress: unexpected response opcode %0d", flit.opcode);
    endcase
  endtask


  // ---------------------------------------------------------------------------
  // Model step for the previous cycle
  // ---------------------------------------------------------------------------

  // Inputs and outputs of the previous cycle
  logic      prev_req_valid;
  logic      prev_req_ready;
  req_flit_t prev_req;
  trk_idx_t  prev_req_trk;
  logic      prev_rsp_valid;
  logic      prev_rsp_ready;
  logic      prev_free_valid;
  trk_idx_t  prev_free;
  logic      prev_int_take;
  trk_idx_t  prev_int_trk;
  logic      prev_err_dat_valid;
  node_id_t  prev_err_dat_src;

  function automatic int node_of(node_id_t id);
    for (int n = 0; n < NODES; n++) if (node_id(n) == id) return n;
    return -1;
  endfunction

  task automatic model_step();
    int t;
    bit staged;
    bit rsp_loaded;
    bit rsp_free;
    bit stage_free;
    bit is_grant;
    bit is_retry;
    bit is_error_rsp;
    bit head_present;
    sent_t head;
    int c;
    int k;
    bit cluster_ok;
    bit legal;
    bit head_error;
    bit new_ok;
    bit eligible[CLASSES];
    bit eligible_aged[CLASSES];
    bit any_eligible;
    bit any_aged;
    bit found_aged;
    int oldest_stamp;
    int expect_class;
    int expect_cluster;
    int offered[CLASSES];
    int offered_stamp[CLASSES];
    bit open_now[CLASSES];
    bit reserve_open_now;
    int actions;
    responder_e responder_before;
    bit timeout_due;
    bit err_head;
    bit room_now[CLASSES];
    bit overflow_now[CLASSES];
    bit move_fire;
    bit move_ready_any;
    int next_move_class;
    int next_move_cluster;

    t = cycle - 1;
    responder_before = responder;
    staged = cnt_accepted;
    rsp_loaded = rsp_valid && (!prev_rsp_valid || prev_rsp_ready);
    rsp_free = !prev_rsp_valid || prev_rsp_ready;
    stage_free = p0_q.size() < 2;
    is_grant = rsp_loaded && rsp.opcode == RSP_PCRD_GRANT;
    is_retry = rsp_loaded && rsp.opcode == RSP_RETRY_ACK;
    is_error_rsp = rsp_loaded && (rsp.opcode == RSP_COMP || rsp.opcode == RSP_COMP_DBID_RESP);

    for (int i = HISTORY - 1; i > 0; i--) begin
      history_free[i] = history_free[i-1];
      history_used[i] = history_used[i-1];
    end
    history_free[0] = free_count();
    history_used[0] = used_total();
    for (int cc = 0; cc < CLASSES; cc++) begin
      open_now[cc] = room(cc) > OPEN_MARGIN && free_count() > OPEN_MARGIN;
      room_now[cc] = queue_room(cc);
      overflow_now[cc] = class_overflow(cc);
    end
    reserve_open_now = (reserve_fit() || request_left() > OPEN_MARGIN) &&
        free_count() > OPEN_MARGIN;

    // Overflow move: fires on the choice of the cycle before if its class
    // still has room and no RetryAck is loaded, then the next is chosen in
    // turn over the classes with room and over the clusters of the class.
    move_fire = move_valid && !is_retry && room_now[move_class];
    move_ready_any = 0;
    next_move_class = 0;
    next_move_cluster = 0;
    for (int i = 1; i <= CLASSES; i++) begin
      int cc;
      cc = (moved_class + i) % CLASSES;
      if (!move_ready_any && overflow_now[cc] && room_now[cc]) begin
        move_ready_any  = 1;
        next_move_class = cc;
      end
    end
    if (move_ready_any) begin
      for (int i = CLUSTERS; i >= 1; i--) begin
        int kk;
        kk = (moved_cluster[next_move_class] + i) % CLUSTERS;
        if (overflow[next_move_class][kk] != 0) next_move_cluster = kk;
      end
    end

    if (cnt_retry !== is_retry) $fatal(1, "tb_th_ingress: cycle %0d retry counter wrong", t);
    if (rsp_loaded && !(is_grant || is_retry || is_error_rsp)) begin
      $fatal(1, "tb_th_ingress: cycle %0d unknown response", t);
    end

    // Request at the head of the receive buffer during cycle t
    head_present = sent_q.size() != 0 && sent_q[0].sent <= t - 1;
    c = 0;
    k = 0;
    cluster_ok = 0;
    legal = 0;
    head_error = 0;
    new_ok = 0;
    if (head_present) begin
      head = sent_q[0];
      c = int'(head.flit.qos[3:2]);
      cluster_ok = int'(head.flit.src_id) < CLUSTERS;
      k = cluster_ok ? int'(head.flit.src_id) : 0;
      legal = request_legal(head.flit);
      head_error = !cluster_ok || !legal || (!head.flit.allow_retry && granted[c][k] == 0);
      new_ok = may_take(c) &&
          (!retry_waiting() || open_prev[c] ||
           (in_reserve(c) && !class_waiting(c) && (reserve_open_prev || !grant_due())));
    end

    // A grant carries the choice made one cycle earlier, which must still be
    // allowed to take a tracker
    expect_class   = pick_valid ? pick_class : -1;
    expect_cluster = pick_valid ? pick_cluster : -1;
    if (is_grant) begin
      if (!pick_valid) $fatal(1, "tb_th_ingress: cycle %0d PCrdGrant with no eligible retry", t);
      if (int'(rsp.tgt_id) != expect_cluster || int'(rsp.qos[3:2]) != expect_class ||
          rsp.pcrd_type != 1'b0) begin
        $fatal(1, "tb_th_ingress: cycle %0d PCrdGrant to %0d class %0d, expected %0d class %0d", t,
               rsp.tgt_id, rsp.qos[3:2], expect_cluster, expect_class);
      end
      if (!may_take(expect_class)) begin
        $fatal(1, "tb_th_ingress: cycle %0d PCrdGrant in class %0d without room", t, expect_class);
      end
      if (queue[expect_class].size() == 0 || queue[expect_class][0] != expect_cluster) begin
        $fatal(1, "tb_th_ingress: cycle %0d granted cluster is not the head of its class", t);
      end
    end else if (pick_valid && may_take(pick_class) && rsp_free && settled()) begin
      $fatal(1, "tb_th_ingress: cycle %0d PCrdGrant due to %0d class %0d not sent", t,
             expect_cluster, expect_class);
    end

    // Choice for the next cycle: the oldest aged head of any class, else the
    // highest class, on the queues as they stand once this cycle's grant is
    // taken out
    any_eligible = 0;
    any_aged = 0;
    found_aged = 0;
    for (int cc = 0; cc < CLASSES; cc++) begin
      int position;
      position = (is_grant && cc == expect_class) ? 1 : 0;
      offered[cc] = queue[cc].size() > position ? queue[cc][position] : -1;
      offered_stamp[cc] = queue[cc].size() > position ? queue_stamp[cc][position] : 0;
      eligible[cc] = offered[cc] >= 0 && may_take(cc);
      eligible_aged[cc] = eligible[cc] && aged(offered_stamp[cc], t);
      any_eligible |= eligible[cc];
      any_aged |= eligible_aged[cc];
    end
    if (is_grant && pick_aged) stat_aged_grants++;
    if (is_grant && pick_below) stat_oldest_picks++;
    pick_valid = any_eligible;
    pick_aged = any_aged;
    oldest_stamp = 0;
    for (int cc = 0; cc < CLASSES; cc++) begin
      if (any_aged) begin
        if (eligible_aged[cc] && (!found_aged || offered_stamp[cc] < oldest_stamp)) begin
          pick_class   = cc;
          oldest_stamp = offered_stamp[cc];
          found_aged   = 1;
        end
      end else if (eligible[cc]) begin
        pick_class = cc;
      end
    end
    pick_below   = any_aged && pick_class != highest_aged(eligible_aged);
    pick_cluster = pick_valid ? offered[pick_class] : -1;

    // Error responder
    if (is_error_rsp) begin
      if (responder != RESPONDER_SEND || rsp !== responder_rsp) begin
        $fatal(1, "tb_th_ingress: cycle %0d error response wrong", t);
      end
      responder = (rsp.opcode == RSP_COMP_DBID_RESP) ? RESPONDER_SENT : RESPONDER_IDLE;
      if (rsp.opcode == RSP_COMP) stat_error_comps++;
    end else if (responder == RESPONDER_SEND && rsp_free && !is_grant) begin
      $fatal(1, "tb_th_ingress: cycle %0d error response held back", t);
    end

    // The wait starts once the CompDBIDResp is taken for tx_rsp
    if (responder_before == RESPONDER_SENT && prev_rsp_valid && prev_rsp_ready) begin
      responder = RESPONDER_DATA;
      responder_data_start = t + 1;
    end

    // Write data owed to the responder that has not come in time. Data on
    // rx_dat in the DATA_TIMEOUT cycles after the one in which the
    // CompDBIDResp is on tx_rsp is taken.
    timeout_due = responder_before == RESPONDER_DATA &&
        !(prev_err_dat_valid && prev_err_dat_src == responder_src) &&
        t - responder_data_start == DATA_LAST - 1;
    if (timeout_due) begin
      if (!err.valid || err.code != ERR_DATA_TIMEOUT || err.src_id != responder_src ||
          err.addr != responder_addr) begin
        $fatal(1, "tb_th_ingress: cycle %0d responder time-out not logged", t);
      end
      stat_timeouts++;
    end
    err_head = err.valid && !timeout_due;

    // Head action
    actions  = int'(staged) + int'(is_retry) + int'(err_head);
    if (actions > 1) $fatal(1, "tb_th_ingress: cycle %0d head taken twice", t);
    if (actions == 1 && !head_present)
      $fatal(1, "tb_th_ingress: cycle %0d action on empty head", t);

    if (err_head) begin
      err_code_e expected_code;
      expected_code = cluster_ok ? ERR_MALFORMED : ERR_BAD_SOURCE;
      if (!head_error) $fatal(1, "tb_th_ingress: cycle %0d good request sent to the responder", t);
      if (responder_before != RESPONDER_IDLE) begin
        $fatal(1, "tb_th_ingress: cycle %0d responder was busy", t);
      end
      if (err.code != expected_code || err.src_id != head.flit.src_id ||
          err.addr != head.flit.addr[PA_W-1:LINE_OFFSET_W]) begin
        $fatal(1, "tb_th_ingress: cycle %0d error log wrong", t);
      end
      responder = RESPONDER_SEND;
      responder_src = head.flit.src_id;
      responder_addr = head.flit.addr[PA_W-1:LINE_OFFSET_W];
      responder_rsp = '0;
      responder_rsp.tgt_id = head.flit.src_id;
      responder_rsp.src_id = HOME;
      responder_rsp.txn_id = head.flit.txn_id;
      responder_rsp.opcode = op_has_data(head.flit.opcode) ? RSP_COMP_DBID_RESP : RSP_COMP;
      responder_rsp.resp_err = RESP_ERR_NDERR;
      responder_rsp.dbid = ERR_DBID;
      responder_rsp.qos = head.flit.qos;
      // a rejected re-send still uses up its grant
      if (cluster_ok && !head.flit.allow_retry && granted[c][k] != 0) begin
        granted[c][k]--;
        used[c]--;
      end
      stat_errors++;
      void'(sent_q.pop_front());
    end else if (staged) begin
      queued_t entry;
      if (head_error) $fatal(1, "tb_th_ingress: cycle %0d bad request accepted", t);
      if (!stage_free) $fatal(1, "tb_th_ingress: cycle %0d accepted with the P0 queue full", t);
      if (!head.flit.allow_retry) begin
        granted[c][k]--;
        stat_resends++;
      end else begin
        if (!new_ok || is_grant) begin
          $fatal(1, "tb_th_ingress: cycle %0d class %0d accepted without room", t, c);
        end
        if (used[c] < reserve[c] && shared_used() >= shared_cap) stat_reserve_hits++;
        if (retry_waiting()) stat_open_accepts++;
        if (retry_waiting() && !open_prev[c]) stat_reserve_passes++;
        used[c]++;
      end
      entry.flit = head.flit;
      entry.class_index = c;
      p0_q.push_back(entry);
      outstanding[node_of(head.flit.src_id)]--;
      stat_accepted++;
      void'(sent_q.pop_front());
    end else if (is_retry) begin
      if (head_error || !head.flit.allow_retry) begin
        $fatal(1, "tb_th_ingress: cycle %0d RetryAck for a request that may not be retried", t);
      end
      if (new_ok && settled() && !is_grant) begin
        $fatal(1, "tb_th_ingress: cycle %0d RetryAck although class %0d had room", t, c);
      end
      if (rsp.tgt_id != head.flit.src_id || rsp.txn_id != head.flit.txn_id ||
          rsp.qos != head.flit.qos || rsp.pcrd_type != 1'b0) begin
        $fatal(1, "tb_th_ingress: cycle %0d RetryAck fields wrong", t);
      end
      if (overflow_now[c] || !room_now[c]) begin
        overflow[c][k]++;
        stat_overflows++;
      end else begin
        queue[c].push_back(k);
        queue_stamp[c].push_back(t);
        queue_later[c].push_back(pending[c][k] != 0);
      end
      pending[c][k]++;
      retries_sent[c][k]++;
      retried[k][c].push_back(head.flit);
      stat_retries++;
      void'(sent_q.pop_front());
    end else if (head_present) begin
      if (head_error && responder_before == RESPONDER_IDLE) begin
        $fatal(1, "tb_th_ingress: cycle %0d bad request left waiting", t);
      end
      if (!head_error && !head.flit.allow_retry && stage_free) begin
        $fatal(1, "tb_th_ingress: cycle %0d granted re-send left waiting", t);
      end
      if (!head_error && head.flit.allow_retry) begin
        if (!new_ok && rsp_free && !is_grant && !is_error_rsp) begin
          $fatal(1, "tb_th_ingress: cycle %0d RetryAck due but not sent", t);
        end
        if (new_ok && settled() && stage_free && !is_grant) begin
          $fatal(1, "tb_th_ingress: cycle %0d request with room not accepted", t);
        end
      end
    end

    // Grant bookkeeping after every check of this cycle
    if (is_grant) begin
      int gc;
      int gk;
      gc = expect_class;
      gk = expect_cluster;
      if (pick_aged && queue_later[gc][0]) stat_later_aged++;
      void'(queue[gc].pop_front());
      void'(queue_stamp[gc].pop_front());
      void'(queue_later[gc].pop_front());
      if (used[gc] < reserve[gc] && shared_used() >= shared_cap) stat_reserve_hits++;
      pending[gc][gk]--;
      granted[gc][gk]++;
      used[gc]++;
      grants_sent[gc][gk]++;
      stat_grants++;
    end

    if (move_fire) begin
      if (overflow[move_class][move_cluster] == 0) begin
        $fatal(1, "tb_th_ingress: cycle %0d model moved an empty overflow count", t);
      end
      overflow[move_class][move_cluster]--;
      queue[move_class].push_back(move_cluster);
      queue_stamp[move_class].push_back(t);
      queue_later[move_class].push_back(0);
      moved_class = move_class;
      moved_cluster[move_class] = move_cluster;
      stat_moves++;
    end
    move_valid   = move_ready_any && !move_fire;
    move_class   = next_move_class;
    move_cluster = next_move_cluster;
    if (pending_total() > most_waiting) most_waiting = pending_total();

    // Handshake with P0, frees, internal takes, error data. An entry accepted
    // in this cycle sits behind any entry that P0 took in it.
    if (prev_req_valid && prev_req_ready) begin
      int trk;
      queued_t entry;
      trk = int'(prev_req_trk);
      if (p0_q.size() == 0 || (staged && p0_q.size() == 1)) begin
        $fatal(1, "tb_th_ingress: cycle %0d P0 took a request that was not accepted", t);
      end
      entry = p0_q.pop_front();
      if (prev_req !== entry.flit) begin
        $fatal(1, "tb_th_ingress: cycle %0d request to P0 out of order", t);
      end
      if (trk >= int'(NUM_TRACKERS) || trk_use[trk] != 0) begin
        $fatal(1, "tb_th_ingress: cycle %0d tracker %0d given twice", t, trk);
      end
      trk_use[trk]   = 1;
      trk_class[trk] = entry.class_index;
      free_due[trk]  = cycle + int'($urandom_range(hold_max, hold_min));
    end
    if (req_valid != (p0_q.size() != 0) || (req_valid && req !== p0_q[0].flit)) begin
      $fatal(1, "tb_th_ingress: cycle %0d request to P0 is not the oldest accepted", t);
    end
    if (late_free_valid) begin
      if (trk_use[late_free] == 1) used[trk_class[late_free]]--;
      trk_use[late_free]   = 0;
      free_sent[late_free] = 0;
    end
    late_free_valid   = prev_free_valid;
    late_free         = prev_free;
    open_prev         = open_now;
    reserve_open_prev = reserve_open_now;
    if (prev_int_take) begin
      if (trk_use[prev_int_trk] != 0) begin
        $fatal(1, "tb_th_ingress: cycle %0d internal tracker %0d in use", t, prev_int_trk);
      end
      trk_use[prev_int_trk]  = 2;
      free_due[prev_int_trk] = cycle + int'($urandom_range(hold_max, hold_min));
    end
    if (timeout_due) begin
      responder = RESPONDER_IDLE;
    end else if (prev_err_dat_valid && responder == RESPONDER_DATA &&
                 prev_err_dat_src == responder_src) begin
      responder = RESPONDER_IDLE;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus for the current cycle
  // ---------------------------------------------------------------------------

  int rogue_rate;  // per mille per cycle
  int rsp_ready_rate = 75;  // percent of cycles tx_rsp takes a flit
  int int_takes_left;  // internal takes owed to a directed case, whatever int_rate is
  bit rsp_alternate;  // tx_rsp takes a flit in every other cycle

  task automatic drive();
    // responses
    rsp_ready = rsp_hold ? 1'b0 : rsp_alternate ? cycle[0] : ($urandom_range(99) < rsp_ready_rate);
    if (rsp_valid && rsp_ready) deliver(rsp);

    req_ready = req_valid && ($urandom_range(99) < 80);

    trk_free_valid = 0;
    trk_free = '0;
    if (frees_on) begin
      int start;
      start = $urandom_range(NUM_TRACKERS - 1);
      for (int i = 0; i < int'(NUM_TRACKERS); i++) begin
        int tr;
        tr = (start + i) % int'(NUM_TRACKERS);
        if (!trk_free_valid && trk_use[tr] != 0 && !free_sent[tr] && free_due[tr] <= cycle) begin
          trk_free_valid = 1;
          trk_free = trk_idx_t'(tr);
          free_sent[tr] = 1;
        end
      end
    end

    int_take = int_avail && ($urandom_range(99) < int_rate || int_takes_left > 0) &&
        !(req_valid && req_trk == int_trk);
    if (int_take && int_takes_left > 0) int_takes_left--;

    err_dat_valid = 0;
    err_dat_src   = '0;
    if (err_data_due == cycle) begin
      err_dat_valid = 1;
      err_dat_src   = err_data_src;
    end

    // new requests
    if (traffic_on) begin
      for (int n = 0; n < CLUSTERS; n++) begin
        if (outstanding[n] < max_outstanding && $urandom_range(999) < new_rate) begin
          send_q[n].push_back(make_request(n, $urandom_range(99) < malformed_rate));
          outstanding[n]++;
        end
      end
      for (int n = CLUSTERS; n < NODES; n++) begin
        if (outstanding[n] < 2 && $urandom_range(999) < rogue_rate) begin
          send_q[n].push_back(make_request(n, 0));
          outstanding[n]++;
        end
      end
    end

    // link, one flit per credit, credits usable from the next cycle
    rx_flitv = 0;
    rx_flit  = '0;
    if (credits > 0) begin
      for (int i = 0; i < NODES; i++) begin
        int n;
        n = (send_pointer + i) % NODES;
        if (!rx_flitv && send_q[n].size() != 0) begin
          sent_t entry;
          rx_flitv = 1;
          rx_flit = send_q[n].pop_front();
          entry.flit = rx_flit;
          entry.sent = cycle;
          sent_q.push_back(entry);
          credits--;
          send_pointer = (n + 1) % NODES;
        end
      end
    end
    if (rx_lcrdv) credits++;
    if (!link_en && rx_lcrdv) $fatal(1, "tb_th_ingress: credit before the link was enabled");

    prev_req_valid = req_valid;
    prev_req_ready = req_ready;
    prev_req = req;
    prev_req_trk = req_trk;
    prev_rsp_valid = rsp_valid;
    prev_rsp_ready = rsp_ready;
    prev_free_valid = trk_free_valid;
    prev_free = trk_free;
    prev_int_take = int_take;
    prev_int_trk = int_trk;
    prev_err_dat_valid = err_dat_valid;
    prev_err_dat_src = err_dat_src;
  endtask

  // ---------------------------------------------------------------------------
  // Reset of the model and the nodes
  // ---------------------------------------------------------------------------

  task automatic clear_all();
    rx_flitv = 0;
    rx_flit = '0;
    req_ready = 0;
    trk_free_valid = 0;
    trk_free = '0;
    int_take = 0;
    int_takes_left = 0;
    rsp_ready = 0;
    rsp_alternate = 0;
    rsp_hold = 0;
    err_dat_valid = 0;
    err_dat_src = '0;
    sent_q.delete();
    for (int c = 0; c < CLASSES; c++) begin
      used[c] = 0;
      queue[c].delete();
      queue_stamp[c].delete();
      queue_later[c].delete();
      moved_cluster[c] = 0;
      for (int k = 0; k < CLUSTERS; k++) begin
        overflow[c][k] = 0;
        pending[c][k] = 0;
        granted[c][k] = 0;
        retries_sent[c][k] = 0;
        grants_sent[c][k] = 0;
        retried[k][c].delete();
      end
    end
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      trk_use[t]   = 0;
      free_due[t]  = 0;
      free_sent[t] = 0;
    end
    p0_q.delete();
    move_valid   = 0;
    move_class   = 0;
    move_cluster = 0;
    moved_class  = 0;
    for (int c = 0; c < CLASSES; c++) open_prev[c] = 0;
    reserve_open_prev = 0;
    pick_valid = 0;
    pick_aged = 0;
    pick_below = 0;
    late_free_valid = 0;
    for (int n = 0; n < NODES; n++) begin
      send_q[n].delete();
      outstanding[n] = 0;
    end
    for (int i = 0; i < HISTORY; i++) begin
      history_free[i] = 0;
      history_used[i] = EXTERNAL;
    end
    credits = 0;
    send_pointer = 0;
    responder = RESPONDER_IDLE;
    err_data_due = -1;
    prev_req_valid = 0;
    prev_req_ready = 0;
    prev_rsp_valid = 0;
    prev_rsp_ready = 0;
    prev_free_valid = 0;
    prev_int_take = 0;
    prev_err_dat_valid = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------

  int   reset_cycles;
  bit   first_after_reset;
  event stepped;  // model step and drive of the cycle are done

  initial begin
    rst_n = 0;
    link_en = 0;
    reset_cycles = 4;
    first_after_reset = 1;
    clear_all();
    forever begin
      @(negedge clk);
      if (reset_cycles > 0) begin
        rst_n = 0;
        reset_cycles--;
        clear_all();
        first_after_reset = 1;
      end else begin
        rst_n = 1;
        if (!first_after_reset) model_step();
        first_after_reset = 0;
        drive();
        ->stepped;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic bit drained();
    if (sent_q.size() != 0 || responder != RESPONDER_IDLE) return 0;
    for (int n = 0; n < NODES; n++) if (outstanding[n] != 0 || send_q[n].size() != 0) return 0;
    for (int c = 0; c < CLASSES; c++) begin
      if (queue[c].size() != 0 || class_overflow(c) || used[c] != 0) return 0;
    end
    for (int t = 0; t < int'(NUM_TRACKERS); t++) if (trk_use[t] != 0) return 0;
    return !req_valid && !rsp_valid;
  endfunction

  task automatic drain(string phase);
    int waited;
    traffic_on = 0;
    frees_on = 1;
    hold_min = 1;
    hold_max = 20;
    waited = 0;
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      if (trk_use[t] != 0 && free_due[t] > cycle + 50) begin
        free_due[t] = cycle + int'($urandom_range(50, 1));
      end
    end
    while (!drained() && waited < 20000) begin
      wait_cycles(1);
      waited++;
    end
    if (!drained()) $fatal(1, "tb_th_ingress: %s did not drain", phase);
    for (int c = 0; c < CLASSES; c++) begin
      for (int k = 0; k < CLUSTERS; k++) begin
        if (retries_sent[c][k] != grants_sent[c][k] || pending[c][k] != 0 ||
            granted[c][k] != 0 || retried[k][c].size() != 0) begin
          $fatal(1, "tb_th_ingress: %s cluster %0d class %0d retries %0d grants %0d", phase, k, c,
                 retries_sent[c][k], grants_sent[c][k]);
        end
      end
    end
    $display("tb_th_ingress: %s drained, %0d accepted, %0d retries, %0d grants (%0d aged)", phase,
             stat_accepted, stat_retries, stat_grants, stat_aged_grants);
    $display("tb_th_ingress: %s %0d re-sent, %0d errors, %0d by reservation, %0d time-outs", phase,
             stat_resends, stat_errors, stat_reserve_hits, stat_timeouts);
    $display("tb_th_ingress: %s %0d accepted past waiting retries, %0d by reservation alone",
             phase, stat_open_accepts, stat_reserve_passes);
    $display("tb_th_ingress: %s %0d aged grants went to a lower class with an older head", phase,
             stat_oldest_picks);
  endtask

  task automatic set_load(int rate, int bad_rate, int rogue, int min_hold, int max_hold,
                          int internal);
    new_rate = rate;
    malformed_rate = bad_rate;
    rogue_rate = rogue;
    hold_min = min_hold * HOLD_SCALE;
    hold_max = max_hold * HOLD_SCALE;
    int_rate = internal;
    traffic_on = 1;
    frees_on = 1;
  endtask

  // Trackers full and cluster 8 waiting, then a request from node 40
  task automatic full_with_bad_source();
    int before_pending[CLASSES];
    int before_retries;
    int before_errors;
    int before_grants;
    req_flit_t flit;
    set_load(40, 0, 0, 100000, 100000, 0);
    class_bias = 1;
    wait_cycles(600);
    traffic_on = 0;
    wait_cycles(100);
    if (may_take(1)) $fatal(1, "tb_th_ingress: trackers did not fill");
    // cluster 8 is retried in class 1
    flit = make_request(8, 0);
    send_q[8].push_back(flit);
    outstanding[8]++;
    wait_cycles(100);
    if (pending[1][8] == 0) $fatal(1, "tb_th_ingress: cluster 8 not retried");
    before_retries = stat_retries;
    before_errors  = stat_errors;
    before_grants  = grants_sent[1][8];
    for (int c = 0; c < CLASSES; c++) before_pending[c] = pending[c][8];
    // node 40 sends a write and a read, then a malformed request and a re-send with no grant
    flit = make_request(CLUSTERS, 0);
    flit.opcode = REQ_WRITE_UNIQUE_FULL;
    flit.size = SIZE_64;
    flit.qos = 4'h4;
    send_q[CLUSTERS].push_back(flit);
    flit = make_request(CLUSTERS, 0);
    flit.opcode = REQ_READ_SHARED;
    flit.size = SIZE_64;
    flit.qos = 4'h5;
    flit.allow_retry = 1'b0;
    send_q[CLUSTERS].push_back(flit);
    outstanding[CLUSTERS] += 2;
    flit = make_request(3, 1);
    send_q[3].push_back(flit);
    outstanding[3]++;
    flit = make_request(5, 0);
    flit.allow_retry = 1'b0;
    send_q[5].push_back(flit);
    outstanding[5]++;
    wait_cycles(300);
    if (stat_errors != before_errors + 4 || stat_retries != before_retries) begin
      $fatal(1, "tb_th_ingress: requests from bad sources were retried or lost");
    end
    for (int c = 0; c < CLASSES; c++) begin
      if (pending[c][8] != before_pending[c])
        $fatal(1, "tb_th_ingress: cluster 8 counts disturbed");
    end
    if (grants_sent[1][8] != before_grants) $fatal(1, "tb_th_ingress: cluster 8 granted early");
    if (outstanding[CLUSTERS] != 0) $fatal(1, "tb_th_ingress: node 40 not answered");
    class_bias = -1;
  endtask

  // ---------------------------------------------------------------------------
  // Due grants past a busy response register (R30)
  // ---------------------------------------------------------------------------

  // The release gap is odd, so frees fall on both phases of the response ready
  localparam int RELEASE_ROUNDS = 16;
  localparam int RELEASE_GAP = 41;
  localparam int ROUND_REQUESTS = 4;

  int next_sender;

  function automatic void send_new(int class_index);
    int node;
    for (int i = 0; i < CLUSTERS; i++) begin
      node = (next_sender + i) % CLUSTERS;
      if (outstanding[node] < max_outstanding) begin
        class_bias = class_index;
        send_q[node].push_back(make_request(node, 0));
        class_bias = -1;
        outstanding[node]++;
        next_sender = (node + 1) % CLUSTERS;
        return;
      end
    end
    $fatal(1, "tb_th_ingress: no cluster may send");
  endfunction

  function automatic int busy_tracker(int kind);
    int start;
    start = $urandom_range(NUM_TRACKERS - 1);
    for (int i = 0; i < int'(NUM_TRACKERS); i++) begin
      int t;
      t = (start + i) % int'(NUM_TRACKERS);
      if (trk_use[t] == kind && !free_sent[t]) return t;
    end
    return -1;
  endfunction

  function automatic int unused_trackers();
    int total;
    total = 0;
    for (int t = 0; t < int'(NUM_TRACKERS); t++) if (trk_use[t] == 0) total++;
    return total;
  endfunction

  // Internal flows hold every free tracker and tx_rsp is ready in every other
  // cycle. Each released tracker must then go to the PCrdGrant that is due,
  // although new requests of the waiting class find room in its reservation.
  task automatic due_grants_with_busy_responses();
    int grants_before;
    int open_before;
    set_config(0, 0, 0, 0, 600);
    set_load(0, 0, 0, 100000, 100000, 0);
    traffic_on  = 0;
    next_sender = 0;

    // a few requests, then internal flows take every tracker but the fresh one
    for (int i = 0; i < 4; i++) send_new(0);
    wait_cycles(40);
    int_rate = 100;
    wait_cycles(2 * int'(NUM_TRACKERS) + 20);
    send_new(0);
    wait_cycles(20);
    int_rate = 0;
    if (unused_trackers() != 0) $fatal(1, "tb_th_ingress: trackers left free before the case");

    // two internal trackers return and fill the internal candidates
    for (int i = 0; i < 2; i++) begin
      free_due[busy_tracker(2)] = cycle;
      wait_cycles(3);
    end

    // new requests are retried, as no tracker is free for them
    for (int i = 0; i < 4; i++) send_new(0);
    wait_cycles(40);
    if (pending_total() == 0) $fatal(1, "tb_th_ingress: no retry waiting before the case");

    rsp_alternate = 1;
    for (int r = 0; r < RELEASE_ROUNDS; r++) begin
      grants_before = stat_grants;
      open_before = stat_open_accepts;
      free_due[busy_tracker(1)] = cycle;
      for (int i = 0; i < ROUND_REQUESTS; i++) send_new(0);
      wait_cycles(RELEASE_GAP);
      if (stat_open_accepts != open_before) begin
        $fatal(1, "tb_th_ingress: round %0d freed tracker went to a new request", r);
      end
      if (stat_grants != grants_before + 1) begin
        $fatal(1, "tb_th_ingress: round %0d freed tracker gave %0d grants", r,
               stat_grants - grants_before);
      end
      if (pending_total() == 0) $fatal(1, "tb_th_ingress: round %0d no retry waiting", r);
    end
    rsp_alternate = 0;
    $display("tb_th_ingress: due grants, %0d released trackers each went to its grant",
             RELEASE_ROUNDS);
    due_grant_before_reserve();
  endtask

  // tx_rsp is held with a class-0 RetryAck in the response register, so no
  // grant can be loaded behind it
  task automatic hold_responses();
    rsp_hold = 1;
    wait_cycles(4);
    send_new(0);
    wait_cycles(20);
    if (!rsp_valid || rsp.opcode != RSP_RETRY_ACK) begin
      $fatal(1, "tb_th_ingress: no RetryAck held in the response register");
    end
  endtask

  // With tx_rsp held, one more tracker is released for the class-0 grant.
  // A class-3 request inside its reservation, with no class-3 retry waiting,
  // must not take it, because no more than OPEN_MARGIN trackers are free.
  task automatic due_grant_before_reserve();
    int accepted_start;
    int grants_start;
    int retries_start;
    bit built;
    hold_responses();
    free_due[busy_tracker(1)] = cycle;
    wait_cycles(10);
    built = class_waiting(0) && !class_waiting(3) && in_reserve(3) && may_take(0);
    if (!built || unused_trackers() > OPEN_MARGIN) begin
      $fatal(1, "tb_th_ingress: due grant case not built");
    end
    accepted_start = stat_accepted;
    grants_start   = stat_grants;
    retries_start  = class_retries(3);
    send_new(3);
    wait_cycles(30);
    if (stat_accepted != accepted_start) begin
      $fatal(1, "tb_th_ingress: class-3 request took the tracker of the due grant");
    end
    rsp_hold = 0;
    wait_cycles(40);
    if (stat_grants == grants_start || class_retries(3) != retries_start + 1) begin
      $fatal(1, "tb_th_ingress: %0d grants and %0d class-3 RetryAcks after tx_rsp resumed",
             stat_grants - grants_start, class_retries(3) - retries_start);
    end
    $display("tb_th_ingress: due grants, class-3 request in its reservation retried behind them");
  endtask

  // ---------------------------------------------------------------------------
  // Requests inside their reservation past other classes' retries
  // ---------------------------------------------------------------------------

  function automatic int class_retries(int c);
    int total;
    total = 0;
    for (int k = 0; k < CLUSTERS; k++) total += retries_sent[c][k];
    return total;
  endfunction

  // Class 0 takes every tracker it may and has retries waiting
  task automatic fill_class_zero(int count);
    set_load(0, 0, 0, 100000, 100000, 0);
    traffic_on  = 0;
    next_sender = 0;
    for (int i = 0; i < count; i++) begin
      send_new(0);
      wait_cycles(2);
    end
    wait_cycles(100);
    if (may_take(0) || !class_waiting(0) || class_waiting(3)) begin
      $fatal(1, "tb_th_ingress: class 0 did not fill its trackers");
    end
  endtask

  // Send one class-3 request and check the outcome the admission rule gives
  // for the state before it. Returns whether it was accepted.
  task automatic reserve_case(int wait_for, bit hold_rsp, output bit accepted);
    int accepted_start;
    int retries_start;
    int passes_start;
    bit expect_accept;
    bit expect_pass;
    bit by_room;
    bit by_reserve;
    by_room = room(3) > OPEN_MARGIN && free_count() > OPEN_MARGIN;
    by_reserve = in_reserve(3) && !class_waiting(3) && request_left() > OPEN_MARGIN &&
        free_count() > OPEN_MARGIN + INTERNAL_SLOTS;
    expect_accept = may_take(3) && (!retry_waiting() || by_room || by_reserve);
    expect_pass = expect_accept && retry_waiting() && !by_room;
    accepted_start = stat_accepted;
    retries_start = class_retries(3);
    passes_start = stat_reserve_passes;
    send_new(3);
    wait_cycles(wait_for);
    accepted = stat_accepted != accepted_start;
    if (accepted != expect_accept || (stat_reserve_passes - passes_start) != int'(expect_pass)) begin
      $fatal(1, "tb_th_ingress: class-3 request at %0d of %0d reserved, %0d left: accepted %0b",
             used[3], reserve[3], request_left(), accepted);
    end
    if (!hold_rsp && !accepted && class_retries(3) != retries_start + 1) begin
      $fatal(1, "tb_th_ingress: class-3 request neither accepted nor retried");
    end
  endtask

  // Class-3 requests sent one at a time while class-0 retries wait. Each is
  // accepted while class 3 is inside its reservation and more than
  // OPEN_MARGIN pool trackers are left, and the last ones of the
  // reservation pass by that rule alone.
  task automatic reserve_passes();
    int passes_start;
    int expected_passes;
    bit accepted;
    set_config(0, 0, 0, 0, 600);
    fill_class_zero(reserve[0] + shared_cap + 4);
    if (free_count() <= OPEN_MARGIN + INTERNAL_SLOTS)
      $fatal(1, "tb_th_ingress: too few trackers free");
    passes_start = stat_reserve_passes;
    expected_passes = 0;
    for (int i = 0; i < reserve[3] + 2; i++) begin
      if (in_reserve(3) && room(3) <= OPEN_MARGIN && request_left() > OPEN_MARGIN) begin
        expected_passes++;
      end
      reserve_case(20, 0, accepted);
    end
    if (stat_reserve_passes - passes_start != expected_passes || expected_passes == 0) begin
      $fatal(1, "tb_th_ingress: %0d requests passed by their reservation, expected %0d",
             stat_reserve_passes - passes_start, expected_passes);
    end
    $display("tb_th_ingress: reservation passes, %0d class-3 requests passed by reservation",
             expected_passes);
  endtask

  // Class 0 is given the whole pool, so the reservations exceed it and no
  // tracker is shared. With tx_rsp held, OPEN_MARGIN trackers are released
  // for class-0 grants, and a class-3 request inside its reservation must
  // wait. Two more releases leave room beyond the margin, and it is taken.
  task automatic oversubscribed_reserve();
    bit accepted;
    bit built;
    int accepted_start;
    set_config(EXTERNAL, 0, 0, 0, 600);
    fill_class_zero(EXTERNAL + 4);
    hold_responses();
    for (int i = 0; i < OPEN_MARGIN; i++) begin
      free_due[busy_tracker(1)] = cycle;
      wait_cycles(3);
    end
    wait_cycles(10);
    built = request_left() == OPEN_MARGIN && may_take(0) && in_reserve(3);
    if (!built || free_count() <= OPEN_MARGIN + INTERNAL_SLOTS) begin
      $fatal(1, "tb_th_ingress: oversubscribed case not built");
    end
    accepted_start = stat_accepted;
    reserve_case(30, 1, accepted);
    for (int i = 0; i < 2; i++) begin
      free_due[busy_tracker(1)] = cycle;
      wait_cycles(3);
    end
    wait_cycles(20);
    if (stat_accepted != accepted_start + 1 || sent_q.size() != 0 || used[3] != 1) begin
      $fatal(1, "tb_th_ingress: class-3 request not accepted with %0d pool trackers left",
             request_left());
    end
    rsp_hold = 0;
    $display("tb_th_ingress: oversubscribed reservations, class-3 request waited at %0d left",
             OPEN_MARGIN);
  endtask

  // ---------------------------------------------------------------------------
  // Reservation pass beside a free that refills an internal slot
  // ---------------------------------------------------------------------------

  // A free on i_trk_free is registered, counted by the pool in the next
  // cycle and placed in the fresh candidate in the one after, so the grant
  // it allows is loaded three cycles after the free.
  localparam int GRANT_DELAY = 3;
  localparam int PASS_AGE_LIMIT = 40;
  // Cycles after the pass at which the head internal slot is taken, an
  // internal tracker frees into the emptied slot, and one more frees
  localparam int SLOT_TAKE_AT = 20;
  localparam int SLOT_FREE_AT = 40;
  localparam int GRANT_FREE_AT = 100;

  function automatic int class_tracker(int class_index);
    for (int t = 0; t < int'(NUM_TRACKERS); t++) begin
      if (trk_use[t] == 1 && trk_class[t] == class_index && !free_sent[t]) return t;
    end
    return -1;
  endfunction

  function automatic int unused_other_than(int tracker);
    for (int t = 0; t < int'(NUM_TRACKERS); t++) if (trk_use[t] == 0 && t != tracker) return t;
    return -1;
  endfunction

  task automatic send_class(int class_index, int count);
    for (int i = 0; i < count; i++) send_new(class_index);
  endtask

  // Trackers that P0 took for the class-3 pass and for the re-send
  int pass_trk;
  int resend_trk;

  task automatic pass_step();
    @(stepped);
    if (prev_req_valid && prev_req_ready) begin
      if (prev_req.allow_retry && prev_req.qos[3:2] == 2'd3) pass_trk = int'(prev_req_trk);
      if (!prev_req.allow_retry) resend_trk = int'(prev_req_trk);
    end
  endtask

  function automatic int class_grants(int c);
    int total;
    total = 0;
    for (int k = 0; k < CLUSTERS; k++) total += grants_sent[c][k];
    return total;
  endfunction

  // Classes 0 to 2 hold their reservations and the shared part and have
  // retries waiting, so none of them may take a tracker. A class-3 request
  // passes them by its reservation and takes the fresh candidate while a
  // class-1 free, counted in the same cycle, refills the empty internal slot.
  // Class 0 is chosen next with no tracker left, and its grant must wait for
  // a free that the internal slots do not take.
  task automatic grant_behind_reserve_pass();
    int class3_held;
    int slot_tracker;
    int fresh_tracker;
    int shared_tracker;
    int refill_tracker;
    int grant_tracker;
    int flit_cycle;
    int pass_cycle;
    int take_cycle;
    int takes;
    int refill_free_cycle;
    int grant_free_cycle;
    int grant_cycle;
    int accepted_start;
    int passes_start;
    int grants_start;
    int class_grants_start;
    int retries_start;
    bit built;
    bit shown[2];

    set_config(0, 0, 0, 0, PASS_AGE_LIMIT);
    set_load(0, 0, 0, 100000, 100000, 0);
    traffic_on     = 0;
    rsp_ready_rate = 100;
    next_sender    = 0;
    class3_held    = reserve[3] * 5 / 8;

    // class 3 below its reservation, class 1 across the shared part
    send_class(3, class3_held);
    send_class(0, reserve[0]);
    send_class(2, reserve[2]);
    send_class(1, reserve[1] + shared_cap);
    wait_cycles(2 * EXTERNAL + 40);
    if (used[0] != reserve[0] || used[1] != reserve[1] + shared_cap || used[2] != reserve[2] ||
        used[3] != class3_held || retry_waiting()) begin
      $fatal(1, "tb_th_ingress: pass case requests not all accepted");
    end

    // internal flows take every tracker but the fresh one
    int_rate = 100;
    wait_cycles(2 * int'(NUM_TRACKERS) + 20);
    int_rate = 0;
    wait_cycles(10);
    if (unused_trackers() != 1) $fatal(1, "tb_th_ingress: pass case trackers left free");

    // both slots refilled, then a back-invalidation empties one
    for (int i = 0; i < 2; i++) begin
      free_due[busy_tracker(2)] = cycle;
      wait_cycles(3);
    end
    wait_cycles(10);
    int_takes_left = 1;
    wait_cycles(10);
    if (unused_trackers() != 2 || !int_avail || trk_use[int_trk] != 0) begin
      $fatal(1, "tb_th_ingress: pass case internal slots not built");
    end
    slot_tracker  = int'(int_trk);
    fresh_tracker = unused_other_than(slot_tracker);

    // retries in classes 0, 1 and 2, the oldest in class 0
    for (int c = 0; c < 3; c++) begin
      send_new(c);
      wait_cycles(4);
    end
    wait_cycles(PASS_AGE_LIMIT + 20);
    built = !grant_due() && !class_waiting(3) && in_reserve(3) && may_take(3);
    for (int c = 0; c < 3; c++) built &= class_waiting(c);
    if (!built) $fatal(1, "tb_th_ingress: pass case classes not built");

    // class-3 flit and class-1 free on the ports together
    shared_tracker     = class_tracker(1);
    accepted_start     = stat_accepted;
    passes_start       = stat_reserve_passes;
    grants_start       = stat_grants;
    class_grants_start = class_grants(0);
    retries_start      = stat_retries;
    pass_trk           = -1;
    resend_trk         = -1;
    @(stepped);
    send_new(3);
    free_due[shared_tracker] = cycle + 1;
    pass_step();
    flit_cycle = cycle;
    if (!rx_flitv || rx_flit.qos[3:2] != 2'd3 || sent_q.size() != 1 || !trk_free_valid ||
        int'(trk_free) != shared_tracker) begin
      $fatal(1, "tb_th_ingress: pass case flit and free not in one cycle");
    end

    // The request is decided one cycle after its flit, when the pool counts
    // the free. The model sees each cycle one step later.
    pass_step();
    if (stat_accepted != accepted_start || grant_due()) begin
      $fatal(1, "tb_th_ingress: pass case state before the pass wrong");
    end
    pass_step();
    pass_cycle = cycle - 1;
    if (pass_cycle != flit_cycle + 1 || stat_accepted != accepted_start + 1 ||
        stat_reserve_passes != passes_start + 1) begin
      $fatal(1, "tb_th_ingress: pass case request not accepted by its reservation");
    end
    pass_step();
    if (!may_take(0) || !pick_valid || pick_class != 0 || !pick_aged) begin
      $fatal(1, "tb_th_ingress: pass case aged class-0 head not chosen after the pass");
    end

    // Take the head slot, free an internal tracker into it, free one more
    // for the grant, and take the next slot once the grant is out. The slot
    // behind each take must hold the tracker freed into it.
    refill_tracker = -1;
    grant_tracker = -1;
    take_cycle = -1;
    takes = 0;
    refill_free_cycle = -1;
    grant_free_cycle = -1;
    grant_cycle = -1;
    shown = '{0, 0};
    while (cycle < pass_cycle + GRANT_FREE_AT + 60) begin
      pass_step();
      if (cycle == pass_cycle + SLOT_TAKE_AT || cycle == pass_cycle + GRANT_FREE_AT + 30) begin
        int_takes_left = 1;
      end
      if (cycle == pass_cycle + SLOT_FREE_AT) begin
        refill_tracker = busy_tracker(2);
        free_due[refill_tracker] = cycle + 1;
      end
      if (cycle == pass_cycle + GRANT_FREE_AT) begin
        grant_tracker = busy_tracker(2);
        free_due[grant_tracker] = cycle + 1;
      end

      if (prev_int_take) begin
        if (takes > 1 || int'(prev_int_trk) != (takes == 0 ? slot_tracker : shared_tracker)) begin
          $fatal(1, "tb_th_ingress: pass case internal take %0d of tracker %0d", takes,
                 prev_int_trk);
        end
        takes++;
        take_cycle = cycle;
      end
      if (takes > 0 && cycle > take_cycle && int_avail) begin
        if (int'(int_trk) == (takes == 1 ? shared_tracker : refill_tracker)) shown[takes-1] = 1;
      end
      if (trk_free_valid && int'(trk_free) == refill_tracker) refill_free_cycle = cycle;
      if (trk_free_valid && int'(trk_free) == grant_tracker) grant_free_cycle = cycle;
      if (stat_grants != grants_start && grant_cycle < 0) grant_cycle = cycle - 1;
    end

    if (!shown[0] || !shown[1] || refill_free_cycle < 0 || grant_free_cycle < 0) begin
      $fatal(1, "tb_th_ingress: pass case slots held %0b%0b, trackers %0d and %0d", shown[0],
             shown[1], shared_tracker, refill_tracker);
    end
    if (pass_trk != fresh_tracker) begin
      $fatal(1, "tb_th_ingress: pass took tracker %0d, fresh candidate was %0d", pass_trk,
             fresh_tracker);
    end
    if (grant_cycle <= grant_free_cycle || grant_cycle > grant_free_cycle + GRANT_DELAY) begin
      $fatal(1, "tb_th_ingress: pass case grant in cycle %0d, free for it in cycle %0d",
             grant_cycle - pass_cycle, grant_free_cycle - pass_cycle);
    end
    if (resend_trk != grant_tracker || stat_grants != grants_start + 1 || class_grants(
            0
        ) != class_grants_start + 1 || stat_retries != retries_start ||
            stat_accepted != accepted_start + 2) begin
      $fatal(1, "tb_th_ingress: pass case %0d grants, %0d retries, re-send on tracker %0d",
             stat_grants - grants_start, stat_retries - retries_start, resend_trk);
    end
    rsp_ready_rate = 75;
    $display("tb_th_ingress: pass on tracker %0d in cycle %0d, tracker %0d to the slot", pass_trk,
             pass_cycle, shared_tracker);
    $display("tb_th_ingress: grant %0d cycles after the choice, %0d after tracker %0d freed",
             grant_cycle - pass_cycle - 1, grant_cycle - grant_free_cycle, grant_tracker);
  endtask

  // ---------------------------------------------------------------------------
  // Directed error cases
  // ---------------------------------------------------------------------------

  function automatic void send_flit(int node, req_flit_t flit);
    send_q[node].push_back(flit);
    outstanding[node]++;
  endfunction

  // Every opcode with Size 6 and a nonzero offset, 8 for the line rows and 32
  // for the others
  task automatic size_six_offsets();
    int errors_before;
    int accepted_before_case;
    int sent;
    req_flit_t flit;
    set_load(0, 0, 0, 5, 40, 0);
    traffic_on = 0;
    errors_before = stat_errors;
    accepted_before_case = stat_accepted;
    sent = 0;
    foreach (legal_ops[i]) begin
      flit = make_request(i % CLUSTERS, 0);
      flit.opcode = legal_ops[i];
      flit.size = SIZE_64;
      flit.addr[5:0] = op_any_size(legal_ops[i]) ? 6'd32 : 6'd8;
      send_flit(i % CLUSTERS, flit);
      sent++;
      wait_cycles(4);
    end
    wait_cycles(1000);
    if (stat_errors != errors_before + sent || stat_accepted != accepted_before_case) begin
      $fatal(1, "tb_th_ingress: %0d of %0d Size 6 requests with an offset refused",
             stat_errors - errors_before, sent);
    end
  endtask

  // WriteEvictOrEvict, malformed from a cluster and from a node that is not
  // one, is answered Comp
  task automatic evict_or_evict_errors();
    int comps_before;
    req_flit_t flit;
    set_load(0, 0, 0, 5, 40, 0);
    traffic_on = 0;
    comps_before = stat_error_comps;
    flit = make_request(2, 0);
    flit.opcode = REQ_WRITE_EVICT_OR_EVICT;
    flit.size = SIZE_32;
    flit.addr[5:0] = '0;
    send_flit(2, flit);
    flit = make_request(CLUSTERS, 0);
    flit.opcode = REQ_WRITE_EVICT_OR_EVICT;
    flit.size = SIZE_64;
    flit.addr[5:0] = '0;
    send_flit(CLUSTERS, flit);
    wait_cycles(100);
    if (stat_error_comps != comps_before + 2 || responder != RESPONDER_IDLE) begin
      $fatal(1, "tb_th_ingress: WriteEvictOrEvict errors got %0d Comp",
             stat_error_comps - comps_before);
    end
  endtask

  // tx_rsp takes nothing for 1,500 cycles while a malformed write from
  // cluster 3 is answered, then its data comes in the last cycle of the
  // count, and on a second write one cycle later
  task automatic responder_timer();
    int timeouts_before;
    req_flit_t flit;
    set_load(0, 0, 0, 5, 40, 0);
    traffic_on = 0;
    for (int late = 0; late < 2; late++) begin
      timeouts_before = stat_timeouts;
      rsp_hold = 1;
      flit = make_request(3, 0);
      flit.opcode = REQ_WRITE_UNIQUE_FULL;
      flit.size = SIZE_32;
      flit.addr[5:0] = '0;
      send_flit(3, flit);
      wait_cycles(1500);
      if (responder != RESPONDER_SENT || stat_timeouts != timeouts_before) begin
        $fatal(1, "tb_th_ingress: responder counted while its CompDBIDResp was held");
      end
      err_data_delay = DATA_LAST + late;
      rsp_hold = 0;
      wait_cycles(DATA_LAST + 50);
      err_data_delay = -1;
      if (stat_timeouts != timeouts_before + late || responder != RESPONDER_IDLE) begin
        $fatal(1, "tb_th_ingress: data %0d cycles after the count, %0d time-outs", late,
               stat_timeouts - timeouts_before);
      end
    end
  endtask

  // Every cluster keeps 32 requests open, far more retries than the class
  // queues hold
  task automatic retry_overflow();
    set_config(0, 0, 0, 0, 600);
    max_outstanding = 32;
    set_load(40, 0, 0, 300, 1200, 2);
    wait_cycles(PHASE_CYCLES);
    max_outstanding = MAX_OUTSTANDING;
    drain("overflow");
    if (stat_moves == 0 || most_waiting <= QUEUE_SHARED + CLASSES * QUEUE_REGISTERS) begin
      $fatal(1, "tb_th_ingress: overflow not reached, at most %0d retries waited", most_waiting);
    end
    $display("tb_th_ingress: overflow, %0d retries counted, %0d moved, at most %0d waiting",
             stat_overflows, stat_moves, most_waiting);
  endtask

  int accepted_before;
  string only_phase;

  initial begin
    class_bias = -1;
    withhold_rate = 0;
    set_config(0, 0, 0, 0, 60);
    set_load(0, 0, 0, 10, 40, 0);
    traffic_on = 0;
    frees_on   = 1;
    wait_cycles(60);
    link_en = 1;

    // One directed phase alone
    if ($value$plusargs("PHASE=%s", only_phase)) begin
      case (only_phase)
        "size_six": size_six_offsets();
        "evict_or_evict": evict_or_evict_errors();
        "responder_timer": responder_timer();
        "overflow": retry_overflow();
        "reserve_passes": reserve_passes();
        "oversubscribed": oversubscribed_reserve();
        "pass_grant": grant_behind_reserve_pass();
        default: $fatal(1, "tb_th_ingress: unknown phase %s", only_phase);
      endcase
      drain(only_phase);
      $display("PASS tb_th_ingress");
      $finish;
    end

    if (PASS_GRANT_ONLY) begin
      grant_behind_reserve_pass();
      drain("pass grant");
      $display("PASS tb_th_ingress");
      $finish;
    end

    if (DUE_GRANTS_ONLY) begin
      due_grants_with_busy_responses();
      drain("due grants");
      $display("PASS tb_th_ingress");
      $finish;
    end

    // light load: no request is ever retried without cause
    set_load(2, 0, 0, 5, 40, 5);
    wait_cycles(PHASE_CYCLES);
    drain("light load");
    if (stat_retries != 0) $fatal(1, "tb_th_ingress: retries under light load");

    // saturation in every class with errors mixed in
    set_config(0, 0, 0, 0, 1500);
    set_load(8, 3, 2, 150, 700, 3);
    wait_cycles(PHASE_CYCLES * 3);
    drain("saturation");

    // short age limit so old retries overtake higher classes
    set_config(0, 0, 0, 0, 20);
    set_load(8, 0, 0, 100, 400, 2);
    wait_cycles(PHASE_CYCLES * 2);
    drain("age limit");
    if (stat_oldest_picks == 0) $fatal(1, "tb_th_ingress: no aged grant passed a higher class");
    if (stat_later_aged == 0) begin
      $fatal(1, "tb_th_ingress: no later retry of a cluster was granted as aged");
    end

    // a slow response channel holds grants back while trackers free, so new
    // requests pass waiting retries of their class
    set_config(0, 0, 0, 0, 600);
    set_load(6, 0, 0, 20, 250, 0);
    rsp_ready_rate = 25;
    wait_cycles(PHASE_CYCLES);
    rsp_ready_rate = 75;
    drain("slow responses");
    if (stat_open_accepts == 0) $fatal(1, "tb_th_ingress: no request passed waiting retries");
    if (stat_reserve_passes == 0) begin
      $fatal(1, "tb_th_ingress: no request passed waiting retries inside its reservation");
    end

    // programmed reservations above the floors
    set_config(0, FLOORS[1] + 1, 0, 2 * FLOORS[3], 400);
    set_load(10, 0, 0, 200, 900, 0);
    wait_cycles(PHASE_CYCLES * 2);
    drain("reservations");
    if (stat_reserve_hits == 0) $fatal(1, "tb_th_ingress: no request used its reservation");

    // R10: bad source while trackers are full
    set_config(0, 0, 0, 0, 60);
    full_with_bad_source();
    drain("bad source while full");

    // R30: a freed tracker goes to the due grant while tx_rsp is busy
    due_grants_with_busy_responses();
    drain("due grants");

    // requests inside their reservation past retries of another class
    reserve_passes();
    drain("reservation passes");
    oversubscribed_reserve();
    drain("oversubscribed reservations");

    // directed error cases
    size_six_offsets();
    drain("size 6 offsets");
    evict_or_evict_errors();
    drain("WriteEvictOrEvict errors");
    responder_timer();
    drain("responder timer");

    retry_overflow();

    // nodes that never send the write data the error responder asked for
    set_config(0, 0, 0, 0, 600);
    set_load(2, 3, 2, 5, 40, 5);
    withhold_rate = 15;
    wait_cycles(PHASE_CYCLES);
    withhold_rate = 0;
    drain("withheld error data");
    if (stat_timeouts < 3) $fatal(1, "tb_th_ingress: only %0d responder time-outs", stat_timeouts);

    // reset in mid-traffic, then the first credit is used at once
    set_load(8, 2, 1, 100, 500, 3);
    wait_cycles(3000);
    traffic_on   = 0;
    reset_cycles = 3;
    wait_cycles(3);
    accepted_before = stat_accepted;
    send_q[9].push_back(make_request(9, 0));
    outstanding[9]++;
    wait_cycles(6);
    if (stat_accepted != accepted_before + 1) begin
      $fatal(1, "tb_th_ingress: request after reset not accepted within six cycles");
    end
    drain("after reset");
    $display("PASS tb_th_ingress");
    $finish;
  end

endmodule
