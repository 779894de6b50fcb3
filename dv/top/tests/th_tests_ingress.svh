// =============================================================================
// th_tests_ingress.svh : intake checks, retry overflow and error responder
// =============================================================================

  // ---------------------------------------------------------------------------
  // Port monitors
  // ---------------------------------------------------------------------------

  typedef struct {
    longint    cycle;
    rsp_flit_t flit;
  } timed_answer_t;

  typedef struct {
    longint    cycle;
    dat_flit_t flit;
  } timed_data_t;

  typedef struct {
    int cluster;
    bit queued;
  } port_retry_t;

  longint        ingress_snoops = 0;
  longint        ingress_down = 0;
  longint        ingress_req_at[int];
  timed_answer_t ingress_err_answers[$];
  timed_data_t   ingress_err_data[$];
  longint        ingress_irq_rise[$];
  logic          ingress_irq_last = 1'b0;

  // Retries at the ports, per class in RetryAck order. A retry is known to
  // have entered its class queue when fewer than 255 were waiting, because
  // a class queue is full only when its own three places and all 252 shared
  // places are taken. The margin covers RetryAcks not yet on tx_rsp.
  localparam int unsigned OVERFLOW_FLOOR = 255;
  localparam int unsigned OVERFLOW_MARGIN = 8;
  localparam int unsigned RETRY_STORE = 264;

  port_retry_t   ingress_retries[NUM_QOS_CLASSES][$];
  int            ingress_unqueued[NUM_QOS_CLASSES];
  int            ingress_waiting = 0;
  int            ingress_waiting_peak = 0;
  longint        ingress_order_checked = 0;
  longint        ingress_order_errors = 0;
  longint        ingress_progress_at = 0;

  initial foreach (ingress_unqueued[k]) ingress_unqueued[k] = 0;

  function automatic int ingress_key(node_id_t node, txn_id_t txn_id);
    return (int'(node) << 8) | int'(txn_id);
  endfunction

  function automatic void ingress_on_retry(int c, int k);
    port_retry_t entry;
    entry.cluster = c;
    entry.queued  = ingress_waiting < int'(OVERFLOW_FLOOR - OVERFLOW_MARGIN) &&
        ingress_unqueued[k] == 0;
    if (!entry.queued) ingress_unqueued[k]++;
    ingress_retries[k].push_back(entry);
    ingress_waiting++;
    if (ingress_waiting > ingress_waiting_peak) ingress_waiting_peak = ingress_waiting;
  endfunction

  // A grant takes the oldest retry of its cluster and class. While the
  // oldest retry of the class went straight into the queue, it is the
  // queue head and must be the one granted.
  function automatic void ingress_on_grant(int c, int k);
    int found;
    if (ingress_retries[k].size() == 0) return;
    if (ingress_retries[k][0].queued) begin
      ingress_order_checked++;
      if (ingress_retries[k][0].cluster != c) begin
        ingress_order_errors++;
        $display("ERROR %s at cycle %0d: class %0d PCrdGrant to cluster %0d, oldest retry is of cluster %0d",
                 test_name, cycle, k, c, ingress_retries[k][0].cluster);
      end
    end
    found = -1;
    foreach (ingress_retries[k][i])
    if (ingress_retries[k][i].cluster == c) begin
      found = i;
      break;
    end
    if (found < 0) return;
    if (!ingress_retries[k][found].queued) ingress_unqueued[k]--;
    ingress_retries[k].delete(found);
    ingress_waiting--;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      req_flit_t rq;
      rsp_flit_t tr;
      dat_flit_t rd;
      rq = req_flit_t'(rx_req_flit);
      tr = rsp_flit_t'(tx_rsp_flit);
      rd = dat_flit_t'(rx_dat_flit);
      if (tx_snp_flitv) ingress_snoops++;
      if (tx_req_flitv) ingress_down++;
      if (rx_req_flitv) ingress_req_at[ingress_key(rq.src_id, rq.txn_id)] = cycle;
      if (tx_rsp_flitv) begin
        if (tr.resp_err == RESP_ERR_NDERR) ingress_err_answers.push_back('{cycle, tr});
        if (tr.opcode == RSP_RETRY_ACK && is_cluster(tr.tgt_id))
          ingress_on_retry(int'(tr.tgt_id), int'(tr.qos[3:2]));
        if (tr.opcode == RSP_PCRD_GRANT && is_cluster(tr.tgt_id))
          ingress_on_grant(int'(tr.tgt_id), int'(tr.qos[3:2]));
        if (tr.opcode inside {RSP_RETRY_ACK, RSP_PCRD_GRANT}) ingress_progress_at = cycle;
      end
      if (rx_dat_flitv && rd.txn_id == ERR_DBID) ingress_err_data.push_back('{cycle, rd});
      if (irq && !ingress_irq_last) ingress_irq_rise.push_back(cycle);
      ingress_irq_last = irq;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic req_flit_t ingress_req(int node, req_opcode_e opcode, line_addr_t x,
                                            logic [5:0] offset, req_size_e size);
    req_flit_t r;
    r              = '0;
    r.tgt_id       = HOME;
    r.src_id       = node_id_t'(node);
    r.opcode       = opcode;
    r.size         = size;
    r.addr         = {x, offset};
    r.allow_retry  = 1'b1;
    r.exp_comp_ack = opcode_needs_comp_ack(opcode);
    r.lpid         = lpid_t'(2 * (node % 32));
    return r;
  endfunction

  // Copy-back data to the error responder carries Resp I and no byte.
  task automatic ingress_send(int c, req_flit_t r, output int txn);
    line_be_t be;
    be  = is_copy_back(r.opcode) ? '0 : '1;
    txn = u_cluster.send_raw(c, r, {16{32'hE770_0000 | 32'(r.opcode)}}, be);
    if (txn < 0) $fatal(1, "%s: cluster %0d has no free TxnID", test_name, c);
  endtask

  // The answer of the error responder to one request, found on tx_rsp from
  // a given cycle on. Returns its index, or -1.
  function automatic int ingress_answer(int node, int txn, longint since);
    foreach (ingress_err_answers[i])
    if (ingress_err_answers[i].cycle >= since &&
        int'(ingress_err_answers[i].flit.tgt_id) == node &&
        int'(ingress_err_answers[i].flit.txn_id) == txn)
      return i;
    return -1;
  endfunction

  task automatic ingress_wait_answer(int node, int txn, longint since, longint bound,
                                     output int index);
    longint start;
    start = cycle;
    index = ingress_answer(node, txn, since);
    while (index < 0) begin
      @(posedge clk);
      if (cycle - start > bound)
        $fatal(1, "%s: no error responder answer to node %0d TxnID %0h within %0d cycles",
               test_name, node, txn, bound);
      index = ingress_answer(node, txn, since);
    end
  endtask

  // The answer that section 3.1 gives for the opcode
  function automatic void ingress_check_answer(int index, req_opcode_e opcode, string what);
    rsp_flit_t a;
    rsp_opcode_e expected;
    a        = ingress_err_answers[index].flit;
    expected = carries_write_data(opcode) ? RSP_COMP_DBID_RESP : RSP_COMP;
    err_check(a.opcode == expected,
              $sformatf("%s: answered %s, expected %s", what, a.opcode.name(), expected.name()));
    err_check(a.resp_err == RESP_ERR_NDERR, $sformatf("%s: RespErr %0d", what, a.resp_err));
    err_check(a.resp == RESP_I, $sformatf("%s: Resp %0d", what, a.resp));
    err_check(a.dbid == ERR_DBID, $sformatf("%s: DBID %h", what, a.dbid));
  endfunction

  function automatic int ingress_answers_to(int node, int txn, longint since);
    int count;
    count = 0;
    foreach (ingress_err_answers[i])
    if (ingress_err_answers[i].cycle >= since &&
        int'(ingress_err_answers[i].flit.tgt_id) == node &&
        int'(ingress_err_answers[i].flit.txn_id) == txn)
      count++;
    return count;
  endfunction

  function automatic int raw_answers_since(int c, int txn, int first);
    int count;
    count = 0;
    for (int i = first; i < u_cluster.raw_answers.size(); i++)
    if (u_cluster.raw_answers[i].cluster == c && int'(u_cluster.raw_answers[i].txn_id) == txn)
      count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // retry_store_overflow: more retries than the class queues hold
  // ---------------------------------------------------------------------------

  // Every cluster keeps OPEN_PER_CLUSTER ReadShared open to lines of its own,
  // QoS class drawn per request, while the subordinates answer no read until
  // RELEASE_AT cycles after the first request. The pool fills, and the
  // RetryAcks outrun the PCrdGrants by more than the 264 retries that the
  // class queues hold, so the overflow counts are used.
  localparam longint INGRESS_STALL_WINDOW = 3000;

  task automatic test_retry_store_overflow();
    int     per_cluster;
    int     release_after;
    longint start;
    longint released;
    longint done_before;
    longint last_done;
    if (!$value$plusargs("OPEN_PER_CLUSTER=%d", per_cluster)) per_cluster = 32;
    if (!$value$plusargs("RELEASE_AT=%d", release_after)) release_after = 2600;
    u_cluster.max_outstanding = per_cluster;
    u_cluster.cache_lines     = 2 * per_cluster;
    wait_first_credit();

    start    = cycle;
    released = start + release_after;
    u_sub.hold_reads_until(released);
    for (int c = 0; c < num_clusters; c++)
    for (int i = 0; i < per_cluster; i++)
      run(c, CMD_READ_SHARED, BASE + 42'h20000 + line_addr_t'(c * 64 + i),
          qos_t'($urandom_range(3, 0) << 2));

    // Progress is a RetryAck, a PCrdGrant or a completion. Before the
    // release nothing can complete, so the window starts there.
    ingress_progress_at = released;
    last_done = u_cluster.requests_done;
    while (u_cluster.open_requests() > 0 || u_cluster.requests_sent < num_clusters * per_cluster) begin
      @(posedge clk);
      if (u_cluster.requests_done != last_done) begin
        last_done           = u_cluster.requests_done;
        ingress_progress_at = cycle;
      end
      if (cycle - (ingress_progress_at > released ? ingress_progress_at : released) >
          INGRESS_STALL_WINDOW)
        $fatal(1, "%s: hang, no RetryAck, PCrdGrant or completion for %0d cycles at cycle %0d, %0d of %0d requests open, %0d RetryAcks, %0d PCrdGrants, %0d retries waiting",
               test_name, INGRESS_STALL_WINDOW, cycle, u_cluster.open_requests(),
               num_clusters * per_cluster, u_cluster.retries_seen, u_cluster.grants_seen,
               ingress_waiting);
    end
    $display("%s: %0d requests done by cycle %0d (%0d after the release), %0d RetryAcks", test_name,
             u_cluster.requests_done, cycle, cycle - released, u_cluster.retries_seen);
    $display("%s: at most %0d retries waited (the store holds %0d), %0d grants checked against RetryAck order",
             test_name, ingress_waiting_peak, RETRY_STORE, ingress_order_checked);
    // More waiting at the ports than the store holds, beyond the grants that
    // may have left the store but not yet reached tx_rsp, proves the overflow.
    err_check(ingress_waiting_peak > int'(RETRY_STORE + OVERFLOW_MARGIN),
              $sformatf("only %0d retries waited at once, so the overflow was never used",
                        ingress_waiting_peak));
    err_check(ingress_order_checked > 0, "no grant was checked against RetryAck order");
    err_check(ingress_order_errors == 0,
              $sformatf("%0d grants out of RetryAck order", ingress_order_errors));
    err_check(ingress_waiting == 0, $sformatf("%0d retries never granted", ingress_waiting));
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // p5_overflow_no_head: grant rule 2 with a class left in overflow
  // ---------------------------------------------------------------------------

  // Class 0 fills the retry store, class 3 queues three retries and counts the
  // rest in overflow, and the reads are then released together, so that
  // trackers free faster than overflow retries can be moved. Only classes 0
  // and 3 send, so the reservations of classes 1 and 2 stay free and the pool
  // is never full. Four class-0 reads hold back their CompAck, so that class 0
  // keeps its reservation through the release. A class-0 grant while class 0 holds at least its own
  // reservation therefore comes from the shared part, which class 3 may use
  // as well. With no retry aged, such a grant is legal only while class 3 has
  // no queue head.
  localparam int unsigned P5_LOW = 0;
  localparam int unsigned P5_HIGH = 3;
  localparam int unsigned P5_LOW_PER_CLUSTER = 12;
  localparam int unsigned P5_CLASS_PLACES = 3;
  localparam int unsigned P5_SHARED_PLACES = 252;
  localparam int unsigned P5_AGE_LIMIT = 4095;
  localparam int unsigned P5_AGE_SLACK = 16;
  localparam int unsigned P5_HIGH_PER_CLUSTER = 2;
  localparam int unsigned P5_ANCHORS = 4;
  localparam int unsigned P5_ANCHOR_HOLD = 2000;

  typedef struct {
    int     cluster;
    longint at;
    bit     queued;
    bit     overflow;
  } p5_retry_t;

  bit        p5_active = 1'b0;
  p5_retry_t p5_retries[NUM_QOS_CLASSES][$];
  int        p5_retry_acks[NUM_QOS_CLASSES];
  int        p5_grants[NUM_QOS_CLASSES];
  int        p5_first_sends[NUM_QOS_CLASSES];
  int        p5_comp_acks[NUM_QOS_CLASSES];
  int        p5_high_queued = 0;
  int        p5_high_overflow = 0;
  int        p5_passed_over = 0;
  int        p5_against = 0;
  int        p5_unjudged = 0;
  int        p5_high_first = 0;

  initial
    foreach (p5_retry_acks[k]) begin
      p5_retry_acks[k]  = 0;
      p5_grants[k]      = 0;
      p5_first_sends[k] = 0;
      p5_comp_acks[k]   = 0;
    end

  function automatic int p5_low_floor();
    return NUM_TRACKERS == FULL_NUM_TRACKERS ? 8 : 2;
  endfunction

  // Trackers class 0 holds at least. Every first send is decided before the
  // release, a granted tracker is held for its re-send, and a tracker of a
  // read is not released before its CompAck.
  function automatic int p5_low_held();
    return p5_first_sends[P5_LOW] - p5_retry_acks[P5_LOW] + p5_grants[P5_LOW] -
        p5_comp_acks[P5_LOW];
  endfunction

  function automatic int p5_count(int k, bit want_queued);
    int count;
    count = 0;
    foreach (p5_retries[k][i])
    if (want_queued ? p5_retries[k][i].queued : p5_retries[k][i].overflow) count++;
    return count;
  endfunction

  function automatic bit p5_any_aged();
    foreach (p5_retries[k])
    foreach (p5_retries[k][i])
    if (cycle - p5_retries[k][i].at + P5_AGE_SLACK >= P5_AGE_LIMIT) return 1'b1;
    return 1'b0;
  endfunction

  // The store is full of class-0 retries while class 0 has been granted
  // nothing and has more retries than its own places and every shared place.
  function automatic bit p5_store_full();
    return p5_grants[P5_LOW] == 0 &&
        p5_retry_acks[P5_LOW] >= int'(P5_CLASS_PLACES + P5_SHARED_PLACES);
  endfunction

  function automatic void p5_on_retry(int c, int k);
    p5_retry_t entry;
    int        queued_ahead;
    queued_ahead   = p5_count(k, 1'b1);
    entry.cluster  = c;
    entry.at       = cycle;
    entry.queued   = p5_retries[k].size() < int'(P5_CLASS_PLACES) &&
        queued_ahead == p5_retries[k].size();
    entry.overflow = !entry.queued && p5_store_full() && queued_ahead >= int'(P5_CLASS_PLACES);
    if (k == int'(P5_HIGH) && entry.queued) p5_high_queued++;
    if (k == int'(P5_HIGH) && entry.overflow) p5_high_overflow++;
    p5_retries[k].push_back(entry);
    p5_retry_acks[k]++;
  endfunction

  function automatic void p5_on_grant(int c, int k);
    int high_waiting;
    int high_queued;
    int high_overflow;

    // Judge a class-0 grant against class 3
    high_waiting  = p5_retries[P5_HIGH].size();
    high_queued   = p5_count(P5_HIGH, 1'b1);
    high_overflow = p5_count(P5_HIGH, 1'b0);
    if (k == int'(P5_HIGH) && p5_count(P5_LOW, 1'b1) > 0) p5_high_first++;
    if (k == int'(P5_LOW) && high_waiting > 0) begin
      if (p5_any_aged() || p5_low_held() < p5_low_floor()) begin
        p5_unjudged++;
      end else if (high_queued > 0) begin
        p5_against++;
        $display("ERROR %s at cycle %0d: class-0 PCrdGrant to cluster %0d while class 3 has a queued retry of cluster %0d (%0d class-3 retries waiting)",
                 test_name, cycle, c, p5_retries[P5_HIGH][0].cluster, high_waiting);
      end else if (high_overflow == high_waiting) begin
        p5_passed_over++;
      end else begin
        p5_unjudged++;
      end
    end

    // The grant takes the oldest retry of its cluster and class
    foreach (p5_retries[k][i])
    if (p5_retries[k][i].cluster == c) begin
      p5_retries[k].delete(i);
      break;
    end
    p5_grants[k]++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && p5_active) begin
      req_flit_t rq;
      rsp_flit_t rr;
      rsp_flit_t tr;
      rq = req_flit_t'(rx_req_flit);
      rr = rsp_flit_t'(rx_rsp_flit);
      tr = rsp_flit_t'(tx_rsp_flit);
      if (rx_req_flitv && is_cluster(rq.src_id) && rq.allow_retry) p5_first_sends[rq.qos[3:2]]++;
      if (rx_rsp_flitv && rr.opcode == RSP_COMP_ACK && is_cluster(rr.src_id))
        p5_comp_acks[rr.qos[3:2]]++;
      if (tx_rsp_flitv && is_cluster(tr.tgt_id)) begin
        if (tr.opcode == RSP_RETRY_ACK) p5_on_retry(int'(tr.tgt_id), int'(tr.qos[3:2]));
        if (tr.opcode == RSP_PCRD_GRANT) p5_on_grant(int'(tr.tgt_id), int'(tr.qos[3:2]));
      end
    end
  end

  task automatic p5_wait_requests(int count, string what);
    longint start;
    int     calm;
    start = cycle;
    calm  = 0;
    while (calm < 50) begin
      @(posedge clk);
      calm = (u_cluster.requests_sent >= count && u_mesh_req.queued() == 0 && !rx_req_flitv) ?
          calm + 1 : 0;
      if (cycle - start > 10000) $fatal(1, "%s: %s not all decided", test_name, what);
    end
  endtask

  task automatic test_p5_overflow_no_head();
    int low_count;
    u_cluster.max_outstanding = P5_LOW_PER_CLUSTER + P5_HIGH_PER_CLUSTER + 1;
    u_cluster.cache_lines     = 2 * (P5_LOW_PER_CLUSTER + P5_HIGH_PER_CLUSTER + 1);
    wait_first_credit();
    err_write(RETRY_AGE_ADDR, 32'(P5_AGE_LIMIT));
    p5_active = 1'b1;

    // Class-0 anchors, accepted while the pool is empty
    u_sub.hold_reads_until(cycle + 1000000);
    for (int c = 0; c < int'(P5_ANCHORS); c++) begin
      u_cluster.hold_comp_ack(c, BASE + 42'h26000 + line_addr_t'(c), P5_ANCHOR_HOLD);
      run(c, CMD_READ_SHARED, BASE + 42'h26000 + line_addr_t'(c), 4'h0);
    end
    p5_wait_requests(P5_ANCHORS, "class-0 anchors");
    if (p5_retry_acks[P5_LOW] != 0) $fatal(1, "%s: a class-0 anchor was retried", test_name);

    // Class 0 fills the store
    low_count = int'(P5_ANCHORS) + num_clusters * int'(P5_LOW_PER_CLUSTER);
    for (int c = 0; c < num_clusters; c++)
    for (int i = 0; i < int'(P5_LOW_PER_CLUSTER); i++)
      run(c, CMD_READ_SHARED, BASE + 42'h25000 + line_addr_t'(c * 32 + i), 4'h0);
    p5_wait_requests(low_count, "class-0 requests");
    if (!p5_store_full())
      $fatal(1, "%s: %0d class-0 retries do not fill the store", test_name,
             p5_retry_acks[P5_LOW]);

    // Class-3 requests
    for (int c = 0; c < num_clusters; c++)
    for (int i = 0; i < int'(P5_HIGH_PER_CLUSTER); i++)
      run(c, CMD_READ_SHARED, BASE + 42'h25000 + line_addr_t'(c * 32 + 31 - i), 4'hC);
    p5_wait_requests(low_count + num_clusters * int'(P5_HIGH_PER_CLUSTER), "class-3 requests");
    $display("%s: %0d class-0 and %0d class-3 RetryAcks before the release, %0d class-3 grants, %0d class-3 retries queued and %0d in overflow",
             test_name, p5_retry_acks[P5_LOW], p5_retry_acks[P5_HIGH], p5_grants[P5_HIGH],
             p5_high_queued, p5_high_overflow);

    u_sub.hold_reads_until(cycle);
    wait_quiet(30000);
    $display("%s: class 0 granted %0d times while class 3 waited only in overflow, %0d class-0 grants not judged, %0d class-3 grants made ahead of a class-0 queue head",
             test_name, p5_passed_over, p5_unjudged, p5_high_first);
    err_check(p5_high_overflow > 0, "no class-3 retry was counted in overflow");
    err_check(p5_against == 0,
              $sformatf("%0d class-0 grants while class 3 had a queue head", p5_against));
    err_check(p5_passed_over > 0,
              "class 0 was never granted while class 3 waited only in overflow");
    err_check(ingress_order_errors == 0,
              $sformatf("%0d grants out of RetryAck order", ingress_order_errors));
    err_check(ingress_waiting == 0, $sformatf("%0d retries never granted", ingress_waiting));
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // malformed_size6_offset: Size 6 with a nonzero offset
  // ---------------------------------------------------------------------------

  // Every opcode of the table of request opcodes with Size 6 and an offset
  // that breaks its row: 8 for line opcodes and 32 for the others. Atomics
  // allow no Size 6 at all and are sent with offset 32 as well. Cluster 2
  // holds each line first, so a request that is served would snoop it.
  task automatic malformed_case(req_opcode_e opcode, line_addr_t x, logic [5:0] offset);
    req_flit_t r;
    int        txn;
    int        index;
    int        first_raw;
    longint    since;
    longint    snoops;
    longint    down;
    presence_t listed_before;
    presence_t listed_after;
    int        sf_before;
    int        slc_before;
    logic      dirty_before;
    logic      dirty_after;
    string     what;
    what = $sformatf("%s Size 6 offset %0d", opcode.name(), offset);

    run_wait(2, CMD_READ_SHARED, x);
    sf_before  = u_check.sf_way(x, listed_before);
    slc_before = u_check.slc_way(x, dirty_before);
    snoops     = ingress_snoops;
    down       = ingress_down;
    since      = cycle;
    first_raw  = u_cluster.raw_answers.size();

    r = ingress_req(5, opcode, x, offset, SIZE_64);
    ingress_send(5, r, txn);
    ingress_wait_answer(5, txn, since, 3000, index);
    wait_quiet(5000);
    ingress_check_answer(index, opcode, what);
    err_check(raw_answers_since(5, txn, first_raw) == 1,
              $sformatf("%s: %0d messages to the requester", what,
                        raw_answers_since(5, txn, first_raw)));
    err_check(ingress_snoops == snoops, $sformatf("%s: %0d snoops sent", what, ingress_snoops - snoops));
    err_check(ingress_down == down,
              $sformatf("%s: %0d downstream requests sent", what, ingress_down - down));
    err_check(u_check.sf_way(x, listed_after) == sf_before && listed_after == listed_before,
              $sformatf("%s: SF entry changed", what));
    err_check(u_check.slc_way(x, dirty_after) == slc_before && dirty_after == dirty_before,
              $sformatf("%s: SLC way changed", what));
    err_check(u_cluster.peek_state(2, x) != CS_I, $sformatf("%s: holder lost the line", what));
    err_expect(CODE_MALFORMED, SOURCE_INGRESS, x, 1'b0, what, 5);
  endtask

  task automatic test_malformed_size6_offset();
    req_opcode_e opcodes[$];
    wait_first_credit();
    opcodes = '{REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_ONCE_CLEAN_INVALID,
                REQ_READ_ONCE_MAKE_INVALID, REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY,
                REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_PREFER_UNIQUE, REQ_MAKE_READ_UNIQUE,
                REQ_CLEAN_UNIQUE, REQ_MAKE_UNIQUE, REQ_EVICT, REQ_STASH_ONCE_UNIQUE,
                REQ_STASH_ONCE_SHARED, REQ_CLEAN_SHARED, REQ_CLEAN_SHARED_PERSIST,
                REQ_CLEAN_SHARED_PERSIST_SEP, REQ_CLEAN_INVALID, REQ_MAKE_INVALID,
                REQ_WRITE_NO_SNP_PTL, REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_PTL,
                REQ_WRITE_UNIQUE_FULL, REQ_WRITE_NO_SNP_ZERO, REQ_WRITE_UNIQUE_ZERO,
                REQ_WRITE_UNIQUE_FULL_STASH, REQ_WRITE_BACK_PTL, REQ_WRITE_BACK_FULL,
                REQ_WRITE_CLEAN_FULL, REQ_WRITE_EVICT_FULL, REQ_WRITE_EVICT_OR_EVICT,
                REQ_WRITE_NO_SNP_FULL_CLEAN_SH, REQ_WRITE_NO_SNP_FULL_CLEAN_INV,
                REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_NO_SNP_PTL_CLEAN_SH,
                REQ_WRITE_NO_SNP_PTL_CLEAN_INV, REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
                REQ_WRITE_UNIQUE_FULL_CLEAN_SH, REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP,
                REQ_WRITE_UNIQUE_PTL_CLEAN_SH, REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP,
                REQ_WRITE_BACK_FULL_CLEAN_SH, REQ_WRITE_BACK_FULL_CLEAN_INV,
                REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_CLEAN_FULL_CLEAN_SH,
                REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP, REQ_ATOMIC_STORE_ADD,
                REQ_ATOMIC_LOAD_UMAX, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE};
    foreach (opcodes[i])
      malformed_case(opcodes[i], BASE + 42'h21000 + line_addr_t'(i),
                     opcode_line_only(opcodes[i]) ? 6'd8 : 6'd32);
    $display("%s: %0d opcodes sent with Size 6 and an offset", test_name, opcodes.size());
    err_expect_clear("after every malformed request");
    read_back_all();
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // malformed_weoe: WriteEvictOrEvict refused or malformed
  // ---------------------------------------------------------------------------

  // WriteEvictOrEvict owes no data, so its answer is Comp and the next
  // refused request behind it is answered at once. Nothing is logged after
  // the two requests, in particular no data time-out.
  localparam longint INGRESS_PROMPT = 100;

  task automatic weoe_follow_up(int node, int txn, longint since, string what);
    int     index;
    longint arrived;
    ingress_wait_answer(node, txn, since, 3000, index);
    arrived = ingress_req_at[ingress_key(node_id_t'(node), txn_id_t'(txn))];
    $display("%s: %s: next refused request answered %0d cycles after it arrived", test_name, what,
             ingress_err_answers[index].cycle - arrived);
    err_check(ingress_err_answers[index].cycle - arrived < INGRESS_PROMPT,
              $sformatf("%s: next refused request answered %0d cycles after it arrived", what,
                        ingress_err_answers[index].cycle - arrived));
  endtask

  task automatic test_malformed_weoe();
    req_flit_t r;
    line_addr_t x;
    line_addr_t y;
    int        txn;
    int        next_txn;
    int        index;
    longint    since;
    int        data_before;
    wait_first_credit();

    // Size 5 from cluster 2, with a malformed ReadShared right behind it
    x           = BASE + 42'h22000;
    y           = BASE + 42'h22001;
    since       = cycle;
    data_before = ingress_err_data.size();
    ingress_send(2, ingress_req(2, REQ_WRITE_EVICT_OR_EVICT, x, 6'd0, SIZE_32), txn);
    ingress_send(2, ingress_req(2, REQ_READ_SHARED, y, 6'd0, SIZE_32), next_txn);
    ingress_wait_answer(2, txn, since, 3000, index);
    ingress_check_answer(index, REQ_WRITE_EVICT_OR_EVICT, "malformed WriteEvictOrEvict");
    weoe_follow_up(2, next_txn, since, "cluster 2");
    wait_quiet(5000);
    err_check(ingress_err_data.size() == data_before, "data sent to DBID 0xFF");
    err_expect(CODE_MALFORMED, SOURCE_INGRESS, x, 1'b1, "malformed WriteEvictOrEvict", 2);
    repeat (1200) @(posedge clk);
    err_expect_clear("1,200 cycles after the malformed WriteEvictOrEvict");

    // A line-sized one from node 90, with a refused ReadShared behind it
    x     = BASE + 42'h22002;
    y     = BASE + 42'h22003;
    since = cycle;
    r     = ingress_req(SPARE_NODE, REQ_WRITE_EVICT_OR_EVICT, x, 6'd0, SIZE_64);
    r.txn_id = 8'h31;
    dev_req_q.push_back(r);
    r        = ingress_req(SPARE_NODE, REQ_READ_SHARED, y, 6'd0, SIZE_64);
    r.txn_id = 8'h32;
    dev_req_q.push_back(r);
    ingress_wait_answer(SPARE_NODE, 8'h31, since, 3000, index);
    ingress_check_answer(index, REQ_WRITE_EVICT_OR_EVICT, "WriteEvictOrEvict from node 90");
    weoe_follow_up(SPARE_NODE, 8'h32, since, "node 90");
    wait_quiet(5000);
    err_check(ingress_answers_to(SPARE_NODE, 8'h31, since) == 1 &&
              ingress_answers_to(SPARE_NODE, 8'h32, since) == 1,
              "node 90 did not get exactly one answer per request");
    err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, x, 1'b1, "WriteEvictOrEvict from node 90",
               SPARE_NODE);
    repeat (1200) @(posedge clk);
    err_expect_clear("1,200 cycles after the WriteEvictOrEvict from node 90");
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // err_timeout_from_send: the data time-out counts from tx_rsp
  // ---------------------------------------------------------------------------

  // The window is the 1,024 cycles after the CompDBIDResp is on tx_rsp
  // (cycle T), so data on rx_dat at T + 1024 is taken and at T + 1025 is
  // late. A time-out cannot be reported before T + 1024, and o_irq follows
  // a report by three cycles. TIMEOUT_SLACK is this testbench's allowance
  // for the report after the window ends.
  localparam longint ERR_WINDOW = 1024;
  localparam longint IRQ_DELAY = 3;
  localparam longint TIMEOUT_SLACK = 8;
  localparam longint CREDIT_HOLD = 1500;

  int timeout_cluster = 3;

  // Cycle of the first error responder answer to the cluster from a given
  // cycle on
  task automatic timeout_answer_at(longint since, output longint at, output int txn);
    int index;
    longint start;
    start = cycle;
    index = -1;
    while (index < 0) begin
      foreach (ingress_err_answers[i])
      if (ingress_err_answers[i].cycle >= since &&
          int'(ingress_err_answers[i].flit.tgt_id) == timeout_cluster) begin
        index = i;
        break;
      end
      if (index < 0) @(posedge clk);
      if (cycle - start > 5000) $fatal(1, "%s: no error responder answer", test_name);
    end
    at  = ingress_err_answers[index].cycle;
    txn = int'(ingress_err_answers[index].flit.txn_id);
    err_check(ingress_err_answers[index].flit.opcode == RSP_COMP_DBID_RESP,
              $sformatf("malformed WriteUniqueFull answered %s",
                        ingress_err_answers[index].flit.opcode.name()));
  endtask

  function automatic longint timeout_data_at(longint since);
    foreach (ingress_err_data[i])
    if (ingress_err_data[i].cycle >= since &&
        int'(ingress_err_data[i].flit.src_id) == timeout_cluster)
      return ingress_err_data[i].cycle;
    return -1;
  endfunction

  // A malformed WriteUniqueFull whose data reaches rx_dat at T + offset,
  // or never when offset is negative. Latency is the number of cycles from
  // a release of the cluster's held data to its flit on rx_dat. With a
  // latency below zero the data is released at T + 100 and the latency
  // measured.
  task automatic timeout_case(line_addr_t x, int offset, inout longint latency);
    longint t;
    longint release_at;
    longint data_at;
    longint late_irq;
    int     txn;
    int     rise_before;
    string  what;
    what = offset < 0 ? "data never sent" : $sformatf("data at T + %0d", offset);
    err_write(ERR_STATUS_ADDR, 32'h1);
    err_write(IRQ_STATUS_ADDR, 32'h4);
    u_cluster.set_raw_data(timeout_cluster, offset < 0 ? RAW_DATA_DROP :
                                                         RAW_DATA_HOLD);
    ingress_send(timeout_cluster, ingress_req(timeout_cluster, REQ_WRITE_UNIQUE_FULL, x, 6'd0,
                                              SIZE_32), txn);
    timeout_answer_at(cycle, t, txn);

    // The malformed request is logged by now, and the record and interrupt
    // are cleared so that a time-out shows on its own.
    repeat (20) @(posedge clk);
    err_expect(CODE_MALFORMED, SOURCE_INGRESS, x, 1'b0, what, timeout_cluster);
    err_write(IRQ_STATUS_ADDR, 32'h4);
    repeat (IRQ_DELAY + 1) @(posedge clk);
    rise_before = ingress_irq_rise.size();

    if (offset >= 0) begin
      release_at = (latency < 0) ? t + 100 : t + offset - latency;
      if (cycle >= release_at) $fatal(1, "%s: %s: release cycle already passed", test_name, what);
      while (cycle < release_at) @(posedge clk);
      u_cluster.release_raw_data(timeout_cluster);
      repeat (20) @(posedge clk);
      data_at = timeout_data_at(t);
      if (data_at < 0) $fatal(1, "%s: %s: data not seen on rx_dat", test_name, what);
      if (latency < 0) begin
        latency = data_at - release_at;
        $display("%s: data reaches rx_dat %0d cycles after its release", test_name, latency);
      end else if (data_at != t + offset) begin
        $fatal(1, "%s: %s: data placed at T + %0d", test_name, what, data_at - t);
      end
    end

    while (cycle < t + ERR_WINDOW + IRQ_DELAY + TIMEOUT_SLACK + 4) @(posedge clk);
    late_irq = ingress_irq_rise.size() > rise_before ? ingress_irq_rise[rise_before] : -1;
    if (offset >= 0 && offset <= int'(ERR_WINDOW)) begin
      err_check(late_irq < 0, $sformatf("%s: interrupt at T + %0d", what, late_irq - t));
      err_expect_clear(what);
    end else begin
      $display("%s: %s: interrupt at T + %0d", test_name, what, late_irq - t);
      err_check(late_irq >= t + ERR_WINDOW + IRQ_DELAY &&
                late_irq <= t + ERR_WINDOW + IRQ_DELAY + TIMEOUT_SLACK,
                $sformatf("%s: time-out interrupt at T + %0d, expected T + %0d to T + %0d", what,
                          late_irq - t, ERR_WINDOW + IRQ_DELAY,
                          ERR_WINDOW + IRQ_DELAY + TIMEOUT_SLACK));
      err_expect(CODE_DATA_TIMEOUT, SOURCE_INGRESS, x, 1'b0, what, timeout_cluster);
    end
    wait_quiet(5000);
  endtask

  task automatic test_err_timeout_from_send();
    longint held_at;
    longint t;
    longint data_at;
    longint latency;
    int     txn;
    line_addr_t x;
    wait_first_credit();
    err_write(IRQ_ENABLE_ADDR, 32'h4);

    // tx_rsp partner returns no credit, and fifteen CleanShared spend those
    // the slice holds
    repeat (32) @(posedge clk);
    u_mesh_rsp.hold_tx_credits_until_release(1'b1);
    err_check(u_mesh_rsp.slice_tx_credits() == int'(LINK_TX_CREDITS),
              $sformatf("slice holds %0d tx_rsp credits, expected 15", u_mesh_rsp.slice_tx_credits()));
    for (int i = 0; i < int'(LINK_TX_CREDITS); i++)
      u_cluster.run_cmd(8 + i, request_command(REQ_CLEAN_SHARED, BASE + 42'h23000 + line_addr_t'(i)));
    held_at = cycle;
    while (u_mesh_rsp.slice_tx_credits() > 0) begin
      @(posedge clk);
      if (cycle - held_at > 3000) $fatal(1, "%s: tx_rsp credits not spent", test_name);
    end
    wait_quiet(5000);

    // The CompDBIDResp waits 1,500 cycles for a credit, then the data
    // follows it at once and is taken.
    x = BASE + 42'h23100;
    ingress_send(timeout_cluster, ingress_req(timeout_cluster, REQ_WRITE_UNIQUE_FULL, x, 6'd0,
                                              SIZE_32), txn);
    held_at = cycle;
    repeat (CREDIT_HOLD) @(posedge clk);
    u_mesh_rsp.hold_tx_credits_until_release(1'b0);
    timeout_answer_at(held_at, t, txn);
    $display("%s: CompDBIDResp on tx_rsp %0d cycles after the request was sent", test_name,
             t - held_at);
    err_check(t - held_at >= CREDIT_HOLD, "CompDBIDResp left without a credit");
    wait_quiet(5000);
    data_at = timeout_data_at(t);
    err_check(data_at >= 0, "data after the held CompDBIDResp not seen on rx_dat");
    $display("%s: data on rx_dat at T + %0d", test_name, data_at - t);
    while (cycle < t + ERR_WINDOW + IRQ_DELAY + TIMEOUT_SLACK + 4) @(posedge clk);
    err_expect(CODE_MALFORMED, SOURCE_INGRESS, x, 1'b0, "CompDBIDResp held by credits",
               timeout_cluster);

    // tx_rsp free, the data placed at chosen cycles on rx_dat by a fixed
    // transit time
    u_mesh_dat.delay_min = 2;
    u_mesh_dat.delay_max = 2;
    latency = -1;
    timeout_case(BASE + 42'h23200, 100, latency);
    timeout_case(BASE + 42'h23201, 1020, latency);
    timeout_case(BASE + 42'h23202, int'(ERR_WINDOW), latency);
    timeout_case(BASE + 42'h23203, int'(ERR_WINDOW) + 1, latency);
    timeout_case(BASE + 42'h23204, -1, latency);
    u_mesh_dat.delay_min = 2;
    u_mesh_dat.delay_max = 4;
    u_cluster.set_raw_data(timeout_cluster, RAW_DATA_SEND);
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  initial begin select_test("retry_store_overflow");   test_retry_store_overflow();   end
  initial begin select_test("p5_overflow_no_head");    test_p5_overflow_no_head();    end
  initial begin select_test("malformed_size6_offset"); test_malformed_size6_offset(); end
  initial begin select_test("malformed_weoe");         test_malformed_weoe();         end
  initial begin select_test("err_timeout_from_send");  test_err_timeout_from_send();  end
