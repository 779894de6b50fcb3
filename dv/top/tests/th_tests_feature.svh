// =============================================================================
// th_tests_feature.svh : feature tests, persistence and allocation classes
// =============================================================================

  import th_ref_feature_pkg::*;

  // ---------------------------------------------------------------------------
  // Port log
  // ---------------------------------------------------------------------------

  typedef struct {
    longint    cycle;
    req_flit_t flit;
  } feature_req_rec_t;

  typedef struct {
    longint    cycle;
    rsp_flit_t flit;
  } feature_rsp_rec_t;

  typedef struct {
    longint    cycle;
    snp_flit_t flit;
  } feature_snp_rec_t;

  typedef struct {
    longint    cycle;
    dat_flit_t flit;
  } feature_dat_rec_t;

  // Requests and responses of clusters, snoops, data both ways and downstream
  // requests, kept while a feature test runs.
  bit               feature_log_on = 1'b0;
  feature_req_rec_t log_rx_req      [$];
  feature_rsp_rec_t log_tx_rsp      [$];
  feature_rsp_rec_t log_rx_rsp      [$];
  feature_snp_rec_t log_tx_snp      [$];
  feature_dat_rec_t log_tx_dat      [$];
  feature_dat_rec_t log_rx_dat      [$];
  feature_req_rec_t log_tx_req      [$];

  always @(posedge clk) begin
    if (rst_n && feature_log_on) begin
      req_flit_t rq;
      req_flit_t tq;
      rsp_flit_t tr;
      rsp_flit_t rr;
      snp_flit_t sn;
      dat_flit_t td;
      dat_flit_t rd;
      rq = req_flit_t'(rx_req_flit);
      tq = req_flit_t'(tx_req_flit);
      tr = rsp_flit_t'(tx_rsp_flit);
      rr = rsp_flit_t'(rx_rsp_flit);
      sn = snp_flit_t'(tx_snp_flit);
      td = dat_flit_t'(tx_dat_flit);
      rd = dat_flit_t'(rx_dat_flit);
      if (rx_req_flitv && is_cluster(rq.src_id)) log_rx_req.push_back('{cycle, rq});
      if (tx_req_flitv) log_tx_req.push_back('{cycle, tq});
      if (tx_rsp_flitv && is_cluster(tr.tgt_id)) log_tx_rsp.push_back('{cycle, tr});
      if (rx_rsp_flitv && is_cluster(rr.src_id)) log_rx_rsp.push_back('{cycle, rr});
      if (tx_snp_flitv) log_tx_snp.push_back('{cycle, sn});
      if (tx_dat_flitv && is_cluster(td.tgt_id)) log_tx_dat.push_back('{cycle, td});
      if (rx_dat_flitv && is_cluster(rd.src_id)) log_rx_dat.push_back('{cycle, rd});
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // Every failed check is printed, and the test fails at its end.
  int feature_errors = 0;

  function automatic void feature_check(logic ok, string msg);
    if (!ok) begin
      feature_errors++;
      $display("ERROR %s at cycle %0d: %s", test_name, cycle, msg);
    end
  endfunction

  task automatic feature_start();
    feature_log_on = 1'b1;
    monitor_reset();
    wait_first_credit();
  endtask

  task automatic feature_finish();
    if (feature_errors != 0) $fatal(1, "%s: %0d feature check(s) failed", test_name, feature_errors);
    finish();
  endtask

  // Latest request of cluster c with this opcode and line since a cycle
  function automatic int find_request(int c, req_opcode_e opcode, line_addr_t x, longint since);
    int found;
    found = -1;
    foreach (log_rx_req[i])
    if (log_rx_req[i].cycle >= since && log_rx_req[i].flit.src_id == node_id_t'(c) &&
        log_rx_req[i].flit.opcode == opcode &&
        log_rx_req[i].flit.addr[PA_W-1:LINE_OFFSET_W] == x)
      found = i;
    return found;
  endfunction

  // Responses from the slice to cluster c for TxnID t since a cycle, without
  // RetryAck, which is followed by a re-send with the same TxnID.
  function automatic void responses_for(int c, txn_id_t t, longint since,
                                        ref feature_rsp_rec_t found[$]);
    found.delete();
    foreach (log_tx_rsp[i])
    if (log_tx_rsp[i].cycle >= since && log_tx_rsp[i].flit.tgt_id == node_id_t'(c) &&
        log_tx_rsp[i].flit.txn_id == t && log_tx_rsp[i].flit.opcode != RSP_RETRY_ACK &&
        log_tx_rsp[i].flit.opcode != RSP_PCRD_GRANT)
      found.push_back(log_tx_rsp[i]);
  endfunction

  function automatic void data_for(int c, txn_id_t t, longint since, ref feature_dat_rec_t found[$]);
    found.delete();
    foreach (log_tx_dat[i])
    if (log_tx_dat[i].cycle >= since && log_tx_dat[i].flit.tgt_id == node_id_t'(c) &&
        log_tx_dat[i].flit.txn_id == t)
      found.push_back(log_tx_dat[i]);
  endfunction

  function automatic void write_data_from(int c, txn_id_t dbid, longint since,
                                          ref feature_dat_rec_t found[$]);
    found.delete();
    foreach (log_rx_dat[i])
    if (log_rx_dat[i].cycle >= since && log_rx_dat[i].flit.src_id == node_id_t'(c) &&
        log_rx_dat[i].flit.txn_id == dbid &&
        log_rx_dat[i].flit.opcode inside {DAT_NON_COPY_BACK_WR_DATA, DAT_NCB_WR_DATA_COMP_ACK,
                                          DAT_WRITE_DATA_CANCEL})
      found.push_back(log_rx_dat[i]);
  endfunction

  // Clusters that got a snoop with this opcode to line x since a cycle
  function automatic presence_t snooped(snp_opcode_e opcode, line_addr_t x, longint since);
    presence_t targets;
    targets = '0;
    foreach (log_tx_snp[i])
    if (log_tx_snp[i].cycle >= since && log_tx_snp[i].flit.opcode == opcode &&
        log_tx_snp[i].flit.addr == x && is_cluster(log_tx_snp[i].flit.tgt_id))
      targets[log_tx_snp[i].flit.tgt_id] = 1'b1;
    return targets;
  endfunction

  function automatic int snoop_count(line_addr_t x, longint since);
    int count;
    count = 0;
    foreach (log_tx_snp[i]) if (log_tx_snp[i].cycle >= since && log_tx_snp[i].flit.addr == x) count++;
    return count;
  endfunction

  function automatic int comp_acks_from(int c, txn_id_t dbid, longint since, longint last_cycle);
    int count;
    count = 0;
    foreach (log_rx_rsp[i])
    if (log_rx_rsp[i].cycle >= since && log_rx_rsp[i].cycle <= last_cycle &&
        log_rx_rsp[i].flit.src_id == node_id_t'(c) &&
        log_rx_rsp[i].flit.opcode == RSP_COMP_ACK && log_rx_rsp[i].flit.txn_id == dbid)
      count++;
    return count;
  endfunction

  // Downstream requests to line x since a cycle
  function automatic int downstream_count(line_addr_t x, req_opcode_e opcode, longint since,
                                          output int dwt);
    int count;
    count = 0;
    dwt   = 0;
    foreach (log_tx_req[i])
    if (log_tx_req[i].cycle >= since && log_tx_req[i].flit.opcode == opcode &&
        log_tx_req[i].flit.addr[PA_W-1:LINE_OFFSET_W] == x) begin
      count++;
      if (log_tx_req[i].flit.do_dwt) dwt++;
    end
    return count;
  endfunction

  // Data flits from cluster c with this opcode to the slice since a cycle
  function automatic longint first_data_from(int c, dat_opcode_e opcode, longint since);
    foreach (log_rx_dat[i])
    if (log_rx_dat[i].cycle >= since && log_rx_dat[i].flit.src_id == node_id_t'(c) &&
        log_rx_dat[i].flit.opcode == opcode)
      return log_rx_dat[i].cycle;
    return -1;
  endfunction

  // SF presence of a line, zero when it has no entry
  function automatic presence_t sf_presence(line_addr_t x);
    presence_t presence;
    if (u_check.sf_way(x, presence) < 0) return '0;
    return presence;
  endfunction

  function automatic string mask_text(presence_t mask);
    string text;
    text = "";
    for (int c = 0; c < num_clusters; c++) if (mask[c]) text = {text, $sformatf(" %0d", c)};
    return (text == "") ? " none" : text;
  endfunction

  // Reads x into cluster r through the slice and compares with the expected
  // line.
  task automatic read_back(int r, line_addr_t x, line_t expected, string what);
    if (u_cluster.peek_state(r, x) != CS_I) run_wait(r, CMD_EVICT, x);
    run_wait(r, CMD_READ_SHARED, x);
    feature_check(u_cluster.peek_state(r, x) != CS_I,
                  $sformatf("%s: read-back of %h by cluster %0d got no data", what, x, r));
    feature_check(u_cluster.peek_image(r, x) == expected,
                  $sformatf("%s: line %h reads %h, expected %h", what, x, u_cluster.peek_image(r, x),
                            expected));
  endtask

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  function automatic cmd_t atomic_cmd(req_opcode_e opcode, line_addr_t x, req_size_e size,
                                      logic [5:0] offset,
                                      logic [8*MAX_COMPARE_BYTES-1:0] operand);
    cmd_t k;
    k                = request_command(opcode, x);
    k.size           = size;
    k.offset         = offset;
    k.atomic_op      = atomic_op(opcode);
    k.atomic_operand = operand;
    k.exp_comp_ack   = 1'b0;
    return k;
  endfunction

  function automatic cmd_t write_full_cmd(req_opcode_e opcode, line_addr_t x, line_t data);
    cmd_t k;
    k            = request_command(opcode, x);
    k.data_given = 1'b1;
    k.data       = data;
    k.byte_enable = '1;
    return k;
  endfunction

  function automatic cmd_t delay_cmd(int cycles);
    cmd_t k;
    k       = '0;
    k.kind  = CMD_DELAY;
    k.delay = cycles;
    return k;
  endfunction

  function automatic line_t random_line_value();
    line_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Atomic sequence check
  // ---------------------------------------------------------------------------

  // Cycles from the request at log index up to the next new request of the
  // same cluster with the same TxnID (-1 when none). A re-send after
  // RetryAck carries AllowRetry 0 and does not end the window.
  function automatic void request_window(int index, output longint opened, output longint closed);
    req_flit_t request;
    request = log_rx_req[index].flit;
    opened  = log_rx_req[index].cycle;
    closed  = -1;
    for (int i = index + 1; i < log_rx_req.size(); i++)
    if (log_rx_req[i].flit.src_id == request.src_id && log_rx_req[i].flit.txn_id == request.txn_id &&
        log_rx_req[i].flit.allow_retry) begin
      closed = log_rx_req[i].cycle;
      break;
    end
  endfunction

  function automatic logic in_window(longint at, longint opened, longint closed);
    return at >= opened && (closed < 0 || at < closed);
  endfunction

  // Responses and data from the slice to the request at log index
  function automatic void responses_of(int index, ref feature_rsp_rec_t found[$]);
    req_flit_t request;
    longint    opened;
    longint    closed;
    request = log_rx_req[index].flit;
    request_window(index, opened, closed);
    found.delete();
    foreach (log_tx_rsp[i])
    if (in_window(log_tx_rsp[i].cycle, opened, closed) &&
        log_tx_rsp[i].flit.tgt_id == request.src_id && log_tx_rsp[i].flit.txn_id == request.txn_id &&
        log_tx_rsp[i].flit.opcode != RSP_RETRY_ACK && log_tx_rsp[i].flit.opcode != RSP_PCRD_GRANT)
      found.push_back(log_tx_rsp[i]);
  endfunction

  function automatic void data_of(int index, ref feature_dat_rec_t found[$]);
    req_flit_t request;
    longint    opened;
    longint    closed;
    request = log_rx_req[index].flit;
    request_window(index, opened, closed);
    found.delete();
    foreach (log_tx_dat[i])
    if (in_window(log_tx_dat[i].cycle, opened, closed) &&
        log_tx_dat[i].flit.tgt_id == request.src_id && log_tx_dat[i].flit.txn_id == request.txn_id)
      found.push_back(log_tx_dat[i]);
  endfunction

  // Checks one atomic at the ports against section 4.10: DBIDResp, write data
  // on the outbound window only, SnpCleanInvalid to exactly the clusters
  // listed, CompData with the old value or Comp, Resp I, no CompAck.
  function automatic void check_atomic(int c, cmd_t k, line_t old_line, presence_t listed,
                                       longint since, string what);
    int               index;
    req_flit_t        request;
    feature_rsp_rec_t responses [$];
    feature_dat_rec_t data      [$];
    feature_dat_rec_t wdata     [$];
    txn_id_t          dbid;
    line_t            operand;
    window_t          outbound;
    string            old_error;
    presence_t        targets;
    longint           last_at;
    index = find_request(c, k.opcode, k.addr, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: request %0h from cluster %0d not seen", what, k.opcode, c));
      return;
    end
    request = log_rx_req[index].flit;
    feature_check(request.size == k.size && request.addr[5:0] == k.offset,
                  $sformatf("%s: request size %0d offset %h", what, request.size, request.addr[5:0]));
    feature_check(!request.exp_comp_ack, $sformatf("%s: atomic with ExpCompAck", what));

    responses_of(index, responses);
    data_of(index, data);
    if (responses.size() == 0) begin
      feature_check(1'b0, $sformatf("%s: no response", what));
      return;
    end
    last_at = responses[$].cycle;
    if (data.size() > 0 && data[$].cycle > last_at) last_at = data[$].cycle;
    feature_check(responses[0].flit.opcode == RSP_DBID_RESP,
                  $sformatf("%s: first response %0h, expected DBIDResp", what,
                            responses[0].flit.opcode));
    foreach (responses[i])
      feature_check(responses[i].flit.resp_err == RESP_ERR_OK,
                    $sformatf("%s: response %0h with RespErr %0d", what, responses[i].flit.opcode,
                              responses[i].flit.resp_err));
    dbid = responses[0].flit.dbid;

    if (atomic_returns_data(k.opcode)) begin
      feature_check(responses.size() == 1,
                    $sformatf("%s: %0d responses, expected DBIDResp only", what, responses.size()));
      feature_check(data.size() == 1, $sformatf("%s: %0d CompData, expected 1", what, data.size()));
      if (data.size() == 1) begin
        feature_check(data[0].flit.opcode == DAT_COMP_DATA && data[0].flit.src_id == HOME &&
                      data[0].flit.home_nid == HOME && data[0].flit.resp == RESP_I &&
                      data[0].flit.resp_err == RESP_ERR_OK && data[0].flit.dbid == dbid,
                      $sformatf("%s: CompData opcode %0h resp %0d err %0d dbid %h (DBIDResp %h)",
                                what, data[0].flit.opcode, data[0].flit.resp,
                                data[0].flit.resp_err, data[0].flit.dbid, dbid));
        feature_check(data[0].flit.poison == '0, $sformatf("%s: CompData poisoned", what));
        old_error = check_old_value(k.opcode, k.size, k.offset, old_line, data[0].flit.data,
                                    data[0].flit.be);
        feature_check(old_error == "", $sformatf("%s: old value: %s", what, old_error));
        feature_check(data[0].cycle > responses[0].cycle,
                      $sformatf("%s: CompData before DBIDResp", what));
      end
    end else begin
      feature_check(data.size() == 0, $sformatf("%s: CompData for an AtomicStore", what));
      feature_check(responses.size() == 2 && responses[1].flit.opcode == RSP_COMP &&
                    responses[1].flit.resp == RESP_I,
                    $sformatf("%s: AtomicStore completion missing or not Comp I", what));
    end

    // the DBID names a tracker, which a later request of the same cluster
    // may get again, so only flits inside this atomic's responses count
    write_data_from(c, dbid, responses[0].cycle, wdata);
    for (int i = wdata.size() - 1; i >= 0; i--) if (wdata[i].cycle > last_at) wdata.delete(i);
    outbound = outbound_window(k.opcode, k.size, k.offset);
    operand  = operand_line(k.opcode, k.size, k.offset, k.atomic_operand);
    feature_check(wdata.size() == 1 && wdata[0].flit.opcode == DAT_NON_COPY_BACK_WR_DATA,
                  $sformatf("%s: %0d write data flits to DBID %h", what, wdata.size(), dbid));
    if (wdata.size() == 1) begin
      feature_check(wdata[0].flit.be == window_be(outbound),
                    $sformatf("%s: operand BE %h, window %h", what, wdata[0].flit.be,
                              window_be(outbound)));
      feature_check((wdata[0].flit.data & be_mask(window_be(outbound))) == operand,
                    $sformatf("%s: operand %h, expected %h", what, wdata[0].flit.data, operand));
    end

    targets = snooped(SNP_CLEAN_INVALID, k.addr, since);
    feature_check(targets == listed,
                  $sformatf("%s: SnpCleanInvalid to%s, SF listed%s", what, mask_text(targets),
                            mask_text(listed)));
    feature_check(snoop_count(k.addr, since) == $countones(listed),
                  $sformatf("%s: %0d snoops for %0d listed clusters", what,
                            snoop_count(k.addr, since), $countones(listed)));
    feature_check(comp_acks_from(c, dbid, responses[0].cycle, last_at + 16) == 0,
                  $sformatf("%s: CompAck sent", what));
  endfunction

  function automatic line_t be_mask(line_be_t be);
    line_t mask;
    for (int b = 0; b < LINE_BYTES; b++) mask[8*b+:8] = {8{be[b]}};
    return mask;
  endfunction

  // After an atomic no cluster holds the line and the SF has no entry.
  function automatic void check_line_gone(line_addr_t x, string what);
    for (int c = 0; c < num_clusters; c++)
      feature_check(u_cluster.peek_state(c, x) == CS_I,
                    $sformatf("%s: cluster %0d still holds %h", what, c, x));
    feature_check(sf_presence(x) == '0,
                  $sformatf("%s: SF still lists%s for %h", what, mask_text(sf_presence(x)), x));
  endfunction

  // ---------------------------------------------------------------------------
  // Atomics
  // ---------------------------------------------------------------------------

  localparam line_addr_t FEATURE_BASE = 42'h0050_0000;

  typedef struct {
    cmd_t  command;
    int    cluster;
    line_t old_line;
  } atomic_case_t;

  // Writes every case's old line, runs the atomics together, then checks the
  // messages, the SF and a read-back of each line.
  task automatic run_atomic_batch(atomic_case_t cases[$], string what);
    longint since;
    foreach (cases[i]) begin
      u_cluster.push_cmd((cases[i].cluster + 1) % num_clusters,
                         write_full_cmd(REQ_WRITE_UNIQUE_FULL, cases[i].command.addr,
                                        cases[i].old_line));
    end
    wait_quiet(20000);
    since = cycle;
    foreach (cases[i]) u_cluster.push_cmd(cases[i].cluster, cases[i].command);
    wait_quiet(40000);
    foreach (cases[i]) begin
      cmd_t  k;
      string name;
      k    = cases[i].command;
      name = $sformatf("%s op %0h size %0d offset %h", what, k.opcode, 1 << k.size, k.offset);
      check_atomic(cases[i].cluster, k, cases[i].old_line, '0, since, name);
      check_line_gone(k.addr, name);
    end

    // read-backs only after every check, because they reuse clusters and
    // TxnIDs of the batch
    foreach (cases[i]) begin
      cmd_t  k;
      line_t operand;
      k       = cases[i].command;
      operand = operand_line(k.opcode, k.size, k.offset, k.atomic_operand);
      read_back((cases[i].cluster + 2) % num_clusters, k.addr,
                atomic_result(k.opcode, k.size, k.offset, cases[i].old_line, operand),
                $sformatf("%s op %0h size %0d offset %h", what, k.opcode, 1 << k.size, k.offset));
    end
  endtask

  // Value pairs: signed minimum against signed maximum, all ones against
  // one, random values, and zero against all ones.
  function automatic void extreme_pair(int pair, int bytes, output value_t old, output value_t operand);
    value_t mask;
    mask = value_mask(bytes);
    case (pair)
      0: begin
        old     = value_t'(1) << (8 * bytes - 1);
        operand = mask >> 1;
      end
      1: begin
        old     = mask;
        operand = value_t'(1);
      end
      2: begin
        old     = {$urandom(), $urandom()} & mask;
        operand = {$urandom(), $urandom()} & mask;
      end
      default: begin
        old     = '0;
        operand = mask;
      end
    endcase
  endfunction

  // Every operation of AtomicStore and AtomicLoad at 1, 2, 4 and 8 bytes on
  // four value pairs, AtomicSwap at every size and AtomicCompare at every
  // size passing and failing, eight lines at a time
  task automatic test_at_ops();
    atomic_case_t batch[$];
    int           count;
    int           batch_size;
    feature_start();
    count      = 0;
    batch_size = 8;
    for (int kind = 0; kind < 4; kind++)
    for (int op = 0; op < 8; op++)
    for (int size = 0; size < 6; size++)
    for (int pair = 0; pair < 4; pair++) begin
      atomic_case_t one;
      req_opcode_e  opcode;
      req_size_e    size_code;
      int           bytes;
      int           offset;
      value_t       old;
      value_t       operand;
      logic [255:0] operand_bytes;
      window_t      inbound;
      opcode    = atomic_opcode(atomic_kind_e'(kind), atomic_op_e'(op));
      size_code = req_size_e'(size);
      bytes     = size_bytes(size_code);
      if (kind >= int'(ATOMIC_KIND_SWAP) && op != 0) continue;
      if (kind == int'(ATOMIC_KIND_COMPARE) && (size == 0 || pair >= 2)) continue;
      if (kind != int'(ATOMIC_KIND_COMPARE) && size > 3) continue;
      offset = kind == int'(ATOMIC_KIND_COMPARE) ? (count * bytes / 2) % 64 : (count * bytes) % 64;
      one.cluster  = count % num_clusters;
      one.old_line = random_line_value();
      inbound      = inbound_window(opcode, size_code, 6'(offset));
      if (kind == int'(ATOMIC_KIND_COMPARE)) begin
        // compare value equal to memory on pair 0, one byte off on pair 1
        operand_bytes = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                         $urandom(), $urandom()};
        for (int b = 0; b < int'(inbound.count); b++)
          operand_bytes[8*b+:8] = one.old_line[8*(int'(inbound.first)+b)+:8];
        if (pair == 1) operand_bytes[8*(int'(inbound.count)-1)+:8] ^= 8'h01;
      end else begin
        extreme_pair(pair, bytes, old, operand);
        one.old_line  = put_value(one.old_line, int'(inbound.first), bytes, old);
        operand_bytes = 256'(operand);
      end
      one.command = atomic_cmd(opcode, FEATURE_BASE + 42'h100 + line_addr_t'(count), size_code,
                               6'(offset), operand_bytes);
      batch.push_back(one);
      count++;
      if (batch.size() == batch_size) begin
        run_atomic_batch(batch, "at_ops");
        batch.delete();
      end
    end
    if (batch.size() > 0) run_atomic_batch(batch, "at_ops");
    $display("%s: %0d atomics checked", test_name, count);
    feature_finish();
  endtask

  // AtomicCompare at 32 bytes, passing and failing, at both halves of the
  // line, and the 16-byte example of the specification at offset 0x28
  task automatic test_at_compare32();
    atomic_case_t batch[$];
    feature_start();
    for (int i = 0; i < 5; i++) begin
      atomic_case_t one;
      logic [255:0] operand_bytes;
      window_t      inbound;
      req_size_e    size_code;
      logic [5:0]   offset;
      size_code    = (i == 4) ? SIZE_16 : SIZE_32;
      offset       = (i == 4) ? 6'h28 : ((i % 2 == 0) ? 6'h00 : 6'h20);
      one.cluster  = 4 + i;
      one.old_line = random_line_value();
      inbound      = inbound_window(REQ_ATOMIC_COMPARE, size_code, offset);
      operand_bytes = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                       $urandom(), $urandom()};
      for (int b = 0; b < int'(inbound.count); b++)
        operand_bytes[8*b+:8] = one.old_line[8*(int'(inbound.first)+b)+:8];
      // cases 2 and 3 differ from memory in the last compared byte only
      if (i == 2 || i == 3) operand_bytes[8*(int'(inbound.count)-1)+:8] ^= 8'h80;
      one.command = atomic_cmd(REQ_ATOMIC_COMPARE, FEATURE_BASE + 42'h20 + line_addr_t'(i),
                               size_code, offset, operand_bytes);
      feature_check(compare_matches(size_code, offset, one.old_line,
                                    operand_line(REQ_ATOMIC_COMPARE, size_code, offset,
                                                 operand_bytes)) == !(i == 2 || i == 3),
                    $sformatf("case %0d does not aim at the intended outcome", i));
      batch.push_back(one);
    end
    run_atomic_batch(batch, "at_compare32");
    feature_finish();
  endtask

  // Atomics to lines held SD by one cluster and SC by two others: every copy
  // is snooped out and the owner's dirty data is the old value.
  task automatic at_shared_dirty_case(line_addr_t x, int owner, int requester, cmd_t k,
                                      string what);
    line_t     old_line;
    line_t     operand;
    presence_t listed;
    longint    since;
    run(owner, CMD_READ_UNIQUE, x);
    run(owner, CMD_STORE, x);
    wait_quiet(5000);
    run_wait(owner + 1, CMD_READ_SHARED, x);
    run_wait(owner + 2, CMD_READ_SHARED, x);
    feature_check(u_cluster.peek_state(owner, x) == CS_SD,
                  $sformatf("%s: owner holds %s, not SD", what,
                            cs_name(u_cluster.peek_state(owner, x))));
    old_line = u_cluster.peek_image(owner, x);
    listed   = sf_presence(x);
    if (k.opcode == REQ_ATOMIC_COMPARE) begin
      window_t inbound;
      inbound = inbound_window(k.opcode, k.size, k.offset);
      for (int b = 0; b < int'(inbound.count); b++)
        k.atomic_operand[8*b+:8] = old_line[8*(int'(inbound.first)+b)+:8];
    end
    feature_check(listed[owner] && listed[owner+1] && listed[owner+2],
                  $sformatf("%s: SF lists%s before the atomic", what, mask_text(listed)));
    since = cycle;
    u_cluster.push_cmd(requester, k);
    wait_quiet(20000);
    check_atomic(requester, k, old_line, listed, since, what);
    check_line_gone(x, what);
    operand = operand_line(k.opcode, k.size, k.offset, k.atomic_operand);
    read_back(requester, x, atomic_result(k.opcode, k.size, k.offset, old_line, operand), what);
  endtask

  task automatic test_at_sd_sharers();
    line_addr_t   x;
    line_addr_t   y;
    line_addr_t   z;
    logic [255:0] operand_bytes;
    feature_start();
    x = FEATURE_BASE + 42'h1000;
    y = FEATURE_BASE + 42'h1001;
    z = FEATURE_BASE + 42'h1002;
    at_shared_dirty_case(x, 1, 4, atomic_cmd(REQ_ATOMIC_LOAD_ADD, x, SIZE_8, 6'h10, 256'h1),
                         "AtomicLoad ADD over SD and SC");
    at_shared_dirty_case(y, 5, 8, atomic_cmd(REQ_ATOMIC_STORE_SMAX, y, SIZE_4, 6'h3C,
                                             256'h7FFF_FFFF), "AtomicStore SMAX over SD and SC");
    // the case sets the compare value to the owner's data, so the swap must
    // take place
    operand_bytes = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                     $urandom(), $urandom()};
    at_shared_dirty_case(z, 9, 12, atomic_cmd(REQ_ATOMIC_COMPARE, z, SIZE_32, 6'h20, operand_bytes),
                         "AtomicCompare 32 over SD and SC");
    feature_finish();
  endtask

  // Review finding R2: the owner's dirty data must be the old value whether
  // it arrives before or after the operand. The order at rx_dat is left to
  // the mesh delays, which the test list widens, and each trial reports the
  // order it reached.
  task automatic at_r2_case(line_addr_t x, int owner, int requester, output logic snoop_first);
    cmd_t   k;
    line_t  old_line;
    line_t  operand;
    longint since;
    longint operand_at;
    longint snoop_at;
    string  what;
    run(owner, CMD_READ_UNIQUE, x);
    run(owner, CMD_STORE, x);
    wait_quiet(5000);
    old_line = u_cluster.peek_image(owner, x);
    k        = atomic_cmd(REQ_ATOMIC_LOAD_ADD, x, SIZE_8, 6'h08, {$urandom(), $urandom()});
    since    = cycle;
    u_cluster.push_cmd(requester, k);
    wait_quiet(20000);
    operand_at  = first_data_from(requester, DAT_NON_COPY_BACK_WR_DATA, since);
    snoop_at    = first_data_from(owner, DAT_SNP_RESP_DATA, since);
    snoop_first = snoop_at >= 0 && operand_at >= 0 && snoop_at < operand_at;
    what        = $sformatf("R2 line %h, snoop data at %0d, operand at %0d", x, snoop_at,
                            operand_at);
    $display("%s: %s", test_name, what);
    feature_check(operand_at >= 0 && snoop_at >= 0, $sformatf("%s: data flit missing", what));
    check_atomic(requester, k, old_line, presence_t'(1) << owner, since, what);
    check_line_gone(x, what);
    operand = operand_line(k.opcode, k.size, k.offset, k.atomic_operand);
    read_back(requester, x, atomic_result(k.opcode, k.size, k.offset, old_line, operand), what);
  endtask

  task automatic test_at_r2_order();
    int   snoop_first_count;
    int   operand_first_count;
    int   trials;
    logic snoop_first;
    trials = 16;
    feature_start();
    snoop_first_count   = 0;
    operand_first_count = 0;
    for (int i = 0; i < trials; i++) begin
      at_r2_case(FEATURE_BASE + 42'h1100 + line_addr_t'(i), (2 * i) % num_clusters,
                 (2 * i + 1) % num_clusters, snoop_first);
      if (snoop_first) snoop_first_count++;
      else operand_first_count++;
    end
    $display("%s: %0d trials with snoop data first, %0d with the operand first", test_name,
             snoop_first_count, operand_first_count);
    feature_check(snoop_first_count > 0 && operand_first_count > 0,
                  "the mesh delays did not reach both arrival orders");
    feature_finish();
  endtask

  // More atomics in flight than the slice has atomic slots: passes that find
  // no slot park and wake, and every result is still right. The atomics take
  // the four QoS classes in turn, because one class alone can hold only 16
  // trackers of the reduced build's pool, no more than the slots.
  task automatic test_at_slots();
    atomic_case_t batch[$];
    int           peak;
    int           total;
    total = 48;
    feature_start();
    for (int i = 0; i < total; i++) begin
      atomic_case_t one;
      one.cluster     = i % num_clusters;
      one.old_line    = random_line_value();
      one.command     = atomic_cmd(i % 2 ? REQ_ATOMIC_LOAD_EOR : REQ_ATOMIC_SWAP,
                                   FEATURE_BASE + 42'h2000 + line_addr_t'(i * 3), SIZE_8,
                                   6'((i * 8) % 64), {$urandom(), $urandom()});
      one.command.qos = qos_t'((i % 4) << 2);
      batch.push_back(one);
    end
    run_atomic_batch(batch, "at_slots");
    peak = atomic_peak();
    $display("%s: %0d atomics, at most %0d accepted and open at once (%0d slots)", test_name,
             total, peak, ATOMIC_SLOTS);
    feature_check(peak > int'(ATOMIC_SLOTS),
                  $sformatf("only %0d atomics open at once, slots never exhausted", peak));
    feature_finish();
  endtask

  // Largest number of atomics accepted (not answered RetryAck) and not yet
  // given their last response, at any cycle of the log
  function automatic int atomic_peak();
    longint starts[$];
    longint ends  [$];
    int     peak;
    foreach (log_rx_req[i])
    if (is_atomic(log_rx_req[i].flit.opcode)) begin
      node_id_t source;
      txn_id_t  txn;
      longint   opened;
      longint   done;
      bit       first;
      bit       retried;
      source  = log_rx_req[i].flit.src_id;
      txn     = log_rx_req[i].flit.txn_id;
      opened  = log_rx_req[i].cycle;
      done    = -1;
      first   = 1'b1;
      retried = 1'b0;
      foreach (log_tx_rsp[j])
      if (done < 0 && !retried && log_tx_rsp[j].cycle > opened &&
          log_tx_rsp[j].flit.tgt_id == source && log_tx_rsp[j].flit.txn_id == txn) begin
        if (first && log_tx_rsp[j].flit.opcode == RSP_RETRY_ACK) retried = 1'b1;
        if (log_tx_rsp[j].flit.opcode == RSP_COMP) done = log_tx_rsp[j].cycle;
        first = 1'b0;
      end
      foreach (log_tx_dat[j])
      if (log_tx_dat[j].cycle > opened && log_tx_dat[j].flit.tgt_id == source &&
          log_tx_dat[j].flit.txn_id == txn && log_tx_dat[j].flit.src_id == HOME &&
          (done < 0 || log_tx_dat[j].cycle < done))
        done = log_tx_dat[j].cycle;
      if (!retried && done >= 0) begin
        starts.push_back(opened);
        ends.push_back(done);
      end
    end
    peak = 0;
    foreach (starts[i]) begin
      int open;
      open = 0;
      foreach (starts[j]) if (starts[j] <= starts[i] && ends[j] > starts[i]) open++;
      if (open > peak) peak = open;
    end
    return peak;
  endfunction

  // ---------------------------------------------------------------------------
  // Exclusives
  // ---------------------------------------------------------------------------

  function automatic cmd_t excl_cmd(req_opcode_e opcode, line_addr_t x, int lpid);
    cmd_t k;
    k      = request_command(opcode, x);
    k.excl = 1'b1;
    k.lpid = lpid_t'(lpid);
    return k;
  endfunction

  // RespErr of the last response or CompData from the slice for a request,
  // -1 when none was seen
  function automatic int last_resp_err(int c, req_opcode_e opcode, line_addr_t x, longint since,
                                       output rsp_opcode_e last_opcode);
    int               index;
    feature_rsp_rec_t responses [$];
    feature_dat_rec_t data      [$];
    index       = find_request(c, opcode, x, since);
    last_opcode = RSP_SNP_RESP;
    if (index < 0) return -1;
    responses_for(c, log_rx_req[index].flit.txn_id, since, responses);
    data_for(c, log_rx_req[index].flit.txn_id, since, data);
    if (data.size() > 0 && data[0].flit.src_id == HOME) return int'(data[$].flit.resp_err);
    if (responses.size() == 0) return -1;
    last_opcode = responses[$].flit.opcode;
    return int'(responses[$].flit.resp_err);
  endfunction

  // Grant of the CompData the slice sent for a request, I when none
  function automatic resp_state_e slice_grant(int c, req_opcode_e opcode, line_addr_t x,
                                              longint since);
    int               index;
    feature_dat_rec_t data [$];
    index = find_request(c, opcode, x, since);
    if (index < 0) return RESP_I;
    data_for(c, log_rx_req[index].flit.txn_id, since, data);
    if (data.size() == 0 || data[0].flit.src_id != HOME) return RESP_I;
    return data[0].flit.resp;
  endfunction

  // Two clusters holding a line SC race exclusive stores: the first to pass
  // removes the other from the SF, so exactly one answers EXOK. The
  // MakeReadUnique race runs with DCT and DMT off, so that every CompData
  // comes from the slice and carries its RespErr.
  task automatic ex_race_case(line_addr_t x, int first, int second, req_opcode_e opcode);
    longint      since;
    int          err_first;
    int          err_second;
    int          winner;
    int          loser;
    rsp_opcode_e last;
    string       what;
    logic        read_unique;
    read_unique = opcode == REQ_MAKE_READ_UNIQUE;
    what        = read_unique ? "MakeReadUnique race" : "CleanUnique race";
    if (read_unique) u_apb.write(CTRL_REG_ADDR, 32'h4);
    since = cycle;
    u_cluster.push_cmd(first, excl_cmd(REQ_READ_SHARED, x, first * 2));
    wait_quiet(5000);
    u_cluster.push_cmd(second, excl_cmd(REQ_READ_SHARED, x, second * 2 + 1));
    wait_quiet(5000);
    feature_check(last_resp_err(first, REQ_READ_SHARED, x, since, last) <= int'(RESP_ERR_OK),
                  $sformatf("%s: exclusive ReadShared not answered OK", what));
    feature_check(last_resp_err(second, REQ_READ_SHARED, x, since, last) <= int'(RESP_ERR_OK),
                  $sformatf("%s: exclusive ReadShared not answered OK", what));
    feature_check(u_cluster.peek_state(first, x) == CS_SC && u_cluster.peek_state(second, x) == CS_SC,
                  $sformatf("%s: loads left %s and %s, not SC", what,
                            cs_name(u_cluster.peek_state(first, x)),
                            cs_name(u_cluster.peek_state(second, x))));

    since = cycle;
    u_cluster.push_cmd(first, excl_cmd(opcode, x, first * 2));
    u_cluster.push_cmd(second, excl_cmd(opcode, x, second * 2 + 1));
    wait_quiet(10000);
    err_first  = last_resp_err(first, opcode, x, since, last);
    err_second = last_resp_err(second, opcode, x, since, last);
    $display("%s: %s RespErr %0d and %0d", test_name, what, err_first, err_second);
    feature_check((err_first == int'(RESP_ERR_EXOK)) != (err_second == int'(RESP_ERR_EXOK)),
                  $sformatf("%s: EXOK count is not one (RespErr %0d and %0d)", what, err_first,
                            err_second));
    feature_check(err_first inside {RESP_ERR_OK, RESP_ERR_EXOK} &&
                  err_second inside {RESP_ERR_OK, RESP_ERR_EXOK},
                  $sformatf("%s: RespErr %0d and %0d", what, err_first, err_second));
    winner = (err_first == int'(RESP_ERR_EXOK)) ? first : second;
    loser  = (winner == first) ? second : first;
    if (read_unique) begin
      // the loser runs as a ReadShared behind the winner's unique read
      feature_check(slice_grant(winner, opcode, x, since) inside {RESP_UC, RESP_UC_PD},
                    $sformatf("%s: winner granted %0d", what, slice_grant(winner, opcode, x, since)));
      feature_check(slice_grant(loser, opcode, x, since) == RESP_SC,
                    $sformatf("%s: loser granted %0d, expected SC", what,
                              slice_grant(loser, opcode, x, since)));
      feature_check(snooped(SNP_UNIQUE, x, since) == presence_t'(1) << loser,
                    $sformatf("%s: SnpUnique to%s", what, mask_text(snooped(SNP_UNIQUE, x, since))));
      u_apb.write(CTRL_REG_ADDR, 32'h7);
    end else begin
      feature_check(cs_unique(u_cluster.peek_state(winner, x)),
                    $sformatf("%s: winner holds %s", what,
                              cs_name(u_cluster.peek_state(winner, x))));
      feature_check(u_cluster.peek_state(loser, x) == CS_I,
                    $sformatf("%s: loser holds %s", what, cs_name(u_cluster.peek_state(loser, x))));
      feature_check(snooped(SNP_CLEAN_INVALID, x, since) == presence_t'(1) << loser,
                    $sformatf("%s: SnpCleanInvalid to%s", what,
                              mask_text(snooped(SNP_CLEAN_INVALID, x, since))));
    end
    read_back(first + 20, x, current_data(x), what);
  endtask

  task automatic test_ex_race();
    feature_start();
    ex_race_case(FEATURE_BASE + 42'h3000, 1, 2, REQ_CLEAN_UNIQUE);
    ex_race_case(FEATURE_BASE + 42'h3001, 3, 4, REQ_MAKE_READ_UNIQUE);
    feature_finish();
  endtask

  // Two LPIDs monitor one line and race non-snoopable exclusive stores: the
  // first store clears the other entry, so exactly one passes, and the line
  // holds the winner's data.
  task automatic test_ex_ns_race();
    line_addr_t   x;
    longint       since;
    int           err_first;
    int           err_second;
    rsp_opcode_e  last;
    cmd_t         store_first;
    cmd_t         store_second;
    x = FEATURE_BASE + 42'h3100;
    feature_start();
    since = cycle;
    u_cluster.push_cmd(6, excl_cmd(REQ_READ_NO_SNP, x, 12));
    u_cluster.push_cmd(7, excl_cmd(REQ_READ_NO_SNP, x, 15));
    wait_quiet(5000);
    feature_check(last_resp_err(6, REQ_READ_NO_SNP, x, since, last) == int'(RESP_ERR_EXOK),
                  "exclusive ReadNoSnp of LPID 12 not answered EXOK by the slice");
    feature_check(last_resp_err(7, REQ_READ_NO_SNP, x, since, last) == int'(RESP_ERR_EXOK),
                  "exclusive ReadNoSnp of LPID 15 not answered EXOK by the slice");

    store_first               = excl_cmd(REQ_WRITE_NO_SNP_FULL, x, 12);
    store_first.data_given    = 1'b1;
    store_first.data          = random_line_value();
    store_first.byte_enable   = '1;
    store_second              = excl_cmd(REQ_WRITE_NO_SNP_FULL, x, 15);
    store_second.data_given   = 1'b1;
    store_second.data         = random_line_value();
    store_second.byte_enable  = '1;
    since = cycle;
    u_cluster.push_cmd(6, store_first);
    u_cluster.push_cmd(7, store_second);
    wait_quiet(10000);
    err_first  = last_resp_err(6, REQ_WRITE_NO_SNP_FULL, x, since, last);
    err_second = last_resp_err(7, REQ_WRITE_NO_SNP_FULL, x, since, last);
    $display("%s: stores answered RespErr %0d and %0d", test_name, err_first, err_second);
    feature_check((err_first == int'(RESP_ERR_EXOK)) != (err_second == int'(RESP_ERR_EXOK)) &&
                  err_first inside {RESP_ERR_OK, RESP_ERR_EXOK} &&
                  err_second inside {RESP_ERR_OK, RESP_ERR_EXOK},
                  $sformatf("exclusive stores answered %0d and %0d, expected one EXOK and one OK",
                            err_first, err_second));
    read_back(10, x, (err_first == int'(RESP_ERR_EXOK)) ? store_first.data : store_second.data,
              "winner's data");
    feature_finish();
  endtask

  // An exclusive store whose copy is invalidated in flight fails: a
  // ReadUnique from another cluster passes first and removes the requester
  // from the SF.
  task automatic test_ex_inval();
    line_addr_t  x;
    longint      since;
    int          err;
    int          unique_at;
    int          store_at;
    rsp_opcode_e last;
    x = FEATURE_BASE + 42'h3200;
    feature_start();
    run(1, CMD_READ_SHARED, x);
    run(2, CMD_READ_SHARED, x);
    wait_quiet(5000);
    since = cycle;
    run(3, CMD_READ_UNIQUE, x);
    u_cluster.push_cmd(1, delay_cmd(4));
    u_cluster.push_cmd(1, excl_cmd(REQ_CLEAN_UNIQUE, x, 2));
    wait_quiet(10000);
    unique_at = find_request(3, REQ_READ_UNIQUE, x, since);
    store_at  = find_request(1, REQ_CLEAN_UNIQUE, x, since);
    feature_check(unique_at >= 0 && store_at >= 0 && unique_at < store_at,
                  "stimulus order not reached: the CleanUnique arrived before the ReadUnique");
    err = last_resp_err(1, REQ_CLEAN_UNIQUE, x, since, last);
    feature_check(err == int'(RESP_ERR_OK) && last == RSP_COMP,
                  $sformatf("CleanUnique with its copy invalidated answered %0h RespErr %0d, expected Comp OK",
                            last, err));
    feature_check(snooped(SNP_CLEAN_INVALID, x, since) == '0,
                  $sformatf("failing CleanUnique sent SnpCleanInvalid to%s",
                            mask_text(snooped(SNP_CLEAN_INVALID, x, since))));
    feature_check(cs_unique(u_cluster.peek_state(3, x)),
                  $sformatf("ReadUnique winner holds %s", cs_name(u_cluster.peek_state(3, x))));
    feature_check(u_cluster.peek_state(1, x) == CS_I, "failed exclusive store left a copy");
    read_back(4, x, current_data(x), "after the failed exclusive store");
    feature_finish();
  endtask

  // A non-snoopable exclusive pair broken by another cluster's write fails
  // and its data is dropped. An unbroken pair passes and writes.
  task automatic test_ex_ns_broken();
    line_addr_t  x;
    line_addr_t  y;
    longint      since;
    int          err;
    int          dwt;
    rsp_opcode_e last;
    cmd_t        store;
    cmd_t        other;
    x = FEATURE_BASE + 42'h3300;
    y = FEATURE_BASE + 42'h3301;
    feature_start();

    // broken pair
    since = cycle;
    u_cluster.push_cmd(8, excl_cmd(REQ_READ_NO_SNP, x, 16));
    wait_quiet(5000);
    feature_check(last_resp_err(8, REQ_READ_NO_SNP, x, since, last) == int'(RESP_ERR_EXOK),
                  "exclusive ReadNoSnp not answered EXOK by the slice");
    other = write_full_cmd(REQ_WRITE_UNIQUE_FULL, x, random_line_value());
    u_cluster.push_cmd(9, other);
    wait_quiet(5000);
    store             = excl_cmd(REQ_WRITE_NO_SNP_FULL, x, 16);
    store.data_given  = 1'b1;
    store.data        = random_line_value();
    store.byte_enable = '1;
    since             = cycle;
    u_cluster.push_cmd(8, store);
    wait_quiet(5000);
    err = last_resp_err(8, REQ_WRITE_NO_SNP_FULL, x, since, last);
    feature_check(err == int'(RESP_ERR_OK),
                  $sformatf("broken exclusive pair answered RespErr %0d, expected OK", err));
    read_back(10, x, other.data, "broken pair leaves the other write");

    // unbroken pair, written through the slice
    since = cycle;
    u_cluster.push_cmd(8, excl_cmd(REQ_READ_NO_SNP, y, 16));
    wait_quiet(5000);
    store.addr = y;
    store.data = random_line_value();
    u_cluster.push_cmd(8, store);
    wait_quiet(5000);
    err = last_resp_err(8, REQ_WRITE_NO_SNP_FULL, y, since, last);
    feature_check(err == int'(RESP_ERR_EXOK),
                  $sformatf("unbroken exclusive pair answered RespErr %0d, expected EXOK", err));
    void'(downstream_count(y, REQ_WRITE_NO_SNP_FULL, since, dwt));
    feature_check(dwt == 0, "passing exclusive store used DWT");
    feature_check(downstream_count(y, REQ_READ_NO_SNP_SEP, since, dwt) == 0,
                  "exclusive ReadNoSnp used ReadNoSnpSep");
    read_back(11, y, store.data, "unbroken pair writes");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Write Zero
  // ---------------------------------------------------------------------------

  // Checks the responses of a zero write: CompDBIDResp without snoops,
  // DBIDResp then Comp with snoops, and no data flit from the requester.
  function automatic void check_zero(int c, req_opcode_e opcode, line_addr_t x, logic snoops,
                                     longint since, string what);
    int               index;
    feature_rsp_rec_t responses [$];
    feature_dat_rec_t wdata     [$];
    int               dwt;
    index = find_request(c, opcode, x, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: request not seen", what));
      return;
    end
    responses_for(c, log_rx_req[index].flit.txn_id, since, responses);
    foreach (responses[i])
      feature_check(responses[i].flit.resp_err == RESP_ERR_OK,
                    $sformatf("%s: response %0h RespErr %0d", what, responses[i].flit.opcode,
                              responses[i].flit.resp_err));
    if (snoops)
      feature_check(responses.size() == 2 && responses[0].flit.opcode == RSP_DBID_RESP &&
                    responses[1].flit.opcode == RSP_COMP,
                    $sformatf("%s: expected DBIDResp then Comp", what));
    else
      feature_check(responses.size() == 1 && responses[0].flit.opcode == RSP_COMP_DBID_RESP,
                    $sformatf("%s: expected one CompDBIDResp", what));
    if (responses.size() > 0) begin
      write_data_from(c, responses[0].flit.dbid, since, wdata);
      feature_check(wdata.size() == 0, $sformatf("%s: requester sent a data flit", what));
    end
    void'(downstream_count(x, REQ_WRITE_NO_SNP_FULL, since, dwt));
    feature_check(dwt == 0, $sformatf("%s: DWT used for a zero write", what));
  endfunction

  // Zero write over a dirty owner and a sharer: zeros win over the snooped
  // dirty data
  task automatic test_wz_owner();
    line_addr_t x;
    longint     since;
    presence_t  listed;
    int         dwt;
    x = FEATURE_BASE + 42'h4000;
    feature_start();
    run(1, CMD_READ_UNIQUE, x);
    run(1, CMD_STORE, x);
    wait_quiet(5000);
    run_wait(2, CMD_READ_SHARED, x);
    listed = sf_presence(x);
    since  = cycle;
    u_cluster.push_cmd(3, request_command(REQ_WRITE_UNIQUE_ZERO, x));
    wait_quiet(10000);
    check_zero(3, REQ_WRITE_UNIQUE_ZERO, x, 1'b1, since, "WriteUniqueZero over SD owner");
    feature_check(snooped(SNP_CLEAN_INVALID, x, since) == listed,
                  $sformatf("SnpCleanInvalid to%s, SF listed%s",
                            mask_text(snooped(SNP_CLEAN_INVALID, x, since)), mask_text(listed)));
    feature_check(u_cluster.peek_state(1, x) == CS_I && u_cluster.peek_state(2, x) == CS_I,
                  "copies left after WriteUniqueZero");
    feature_check(downstream_count(x, REQ_WRITE_NO_SNP_FULL, since, dwt) == 1,
                  "zero line not written down as one WriteNoSnpFull");
    feature_check(u_sub.peek(x) == '0, $sformatf("memory holds %h, expected zeros", u_sub.peek(x)));
    read_back(4, x, zero_line(), "WriteUniqueZero over a dirty owner");
    feature_finish();
  endtask

  // Zero write to a line dirty in the SLC: the copy is updated in place
  task automatic test_wz_slc();
    line_addr_t   x;
    longint       since;
    int           way;
    logic         dirty;
    line_poison_t poison;
    int           dwt;
    x = FEATURE_BASE + 42'h4100;
    feature_start();
    make_slc_dirty(5, x);
    since = cycle;
    u_cluster.push_cmd(6, request_command(REQ_WRITE_UNIQUE_ZERO, x));
    wait_quiet(10000);
    check_zero(6, REQ_WRITE_UNIQUE_ZERO, x, 1'b0, since, "WriteUniqueZero over a dirty SLC copy");
    way = u_check.slc_way(x, dirty);
    feature_check(way >= 0 && dirty, "dirty SLC copy lost");
    if (way >= 0)
      feature_check(u_check.slc_line(x, way, poison) == '0, "SLC copy does not hold zeros");
    feature_check(downstream_count(x, REQ_WRITE_NO_SNP_FULL, since, dwt) == 0,
                  "zero write over a dirty SLC copy went down");
    read_back(7, x, zero_line(), "WriteUniqueZero over a dirty SLC copy");
    feature_finish();
  endtask

  // Zero writes to lines with no copies: the zero line goes down
  task automatic test_wz_none();
    line_addr_t x;
    line_addr_t y;
    longint     since;
    int         dwt;
    x = FEATURE_BASE + 42'h4200;
    y = FEATURE_BASE + 42'h4201;
    feature_start();
    since = cycle;
    u_cluster.push_cmd(8, request_command(REQ_WRITE_UNIQUE_ZERO, x));
    u_cluster.push_cmd(9, request_command(REQ_WRITE_NO_SNP_ZERO, y));
    wait_quiet(10000);
    check_zero(8, REQ_WRITE_UNIQUE_ZERO, x, 1'b0, since, "WriteUniqueZero, no copies");
    check_zero(9, REQ_WRITE_NO_SNP_ZERO, y, 1'b0, since, "WriteNoSnpZero, no copies");
    feature_check(downstream_count(x, REQ_WRITE_NO_SNP_FULL, since, dwt) == 1,
                  "WriteUniqueZero not written down as one WriteNoSnpFull");
    feature_check(downstream_count(y, REQ_WRITE_NO_SNP_FULL, since, dwt) == 1,
                  "WriteNoSnpZero not written down as one WriteNoSnpFull");
    feature_check(snoop_count(x, since) == 0 && snoop_count(y, since) == 0,
                  "snoop sent for a line with no copies");
    feature_check(u_sub.peek(x) == '0 && u_sub.peek(y) == '0, "memory does not hold zeros");
    read_back(10, x, zero_line(), "WriteUniqueZero, no copies");
    read_back(11, y, zero_line(), "WriteNoSnpZero, no copies");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Stash
  // ---------------------------------------------------------------------------

  function automatic cmd_t stash_cmd(req_opcode_e opcode, line_addr_t x, logic valid,
                                     node_id_t target);
    cmd_t k;
    k                 = request_command(opcode, x);
    k.stash_nid_valid = valid;
    k.stash_nid       = target;
    if (opcode == REQ_WRITE_UNIQUE_FULL_STASH) begin
      k.data_given  = 1'b1;
      k.data        = random_line_value();
      k.byte_enable = '1;
    end
    return k;
  endfunction

  // One stash request: the stash snoop goes only to a valid cluster other
  // than the requester, after Comp for WriteUniqueFullStash, and the target
  // keeps its state.
  task automatic stash_case(int c, cmd_t k, string what);
    longint           since;
    int               index;
    presence_t        targets;
    presence_t        expected;
    presence_t        prior;
    cstate_e          target_state;
    feature_rsp_rec_t responses [$];
    snp_opcode_e      opcode;
    opcode   = stash_snoop_opcode(k.opcode);
    expected = '0;
    if (stash_snoop_expected(k.opcode, k.stash_nid_valid, k.stash_nid, node_id_t'(c)))
      expected[k.stash_nid] = 1'b1;
    target_state = is_cluster(k.stash_nid) ? u_cluster.peek_state(int'(k.stash_nid), k.addr) : CS_I;
    prior = sf_presence(k.addr);
    since  = cycle;
    u_cluster.push_cmd(c, k);
    wait_quiet(10000);
    targets = snooped(opcode, k.addr, since);
    feature_check(targets == expected,
                  $sformatf("%s: %0h to%s, expected%s", what, opcode, mask_text(targets),
                            mask_text(expected)));
    index = find_request(c, k.opcode, k.addr, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: request not seen", what));
      return;
    end
    responses_for(c, log_rx_req[index].flit.txn_id, since, responses);
    feature_check(responses.size() > 0 && responses[$].flit.resp_err == RESP_ERR_OK,
                  $sformatf("%s: no response or an error", what));
    if (k.opcode == REQ_WRITE_UNIQUE_FULL_STASH) begin
      longint comp_at;
      comp_at = -1;
      foreach (responses[i])
      if (responses[i].flit.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP}) comp_at = responses[i].cycle;
      foreach (log_tx_snp[i])
      if (log_tx_snp[i].cycle >= since && log_tx_snp[i].flit.opcode == opcode &&
          log_tx_snp[i].flit.addr == k.addr)
        feature_check(comp_at >= 0 && log_tx_snp[i].cycle > comp_at,
                      $sformatf("%s: stash snoop at %0d before Comp at %0d", what,
                                log_tx_snp[i].cycle, comp_at));
      read_back((c + 5) % num_clusters, k.addr, k.data, what);
    end else begin
      feature_check(responses.size() == 1 && responses[0].flit.opcode == RSP_COMP &&
                    responses[0].flit.resp == RESP_I,
                    $sformatf("%s: expected one Comp I", what));
      feature_check(sf_presence(k.addr) == prior,
                    $sformatf("%s: SF changed from%s to%s", what, mask_text(prior),
                              mask_text(sf_presence(k.addr))));
    end
    if (is_cluster(k.stash_nid) && k.opcode != REQ_WRITE_UNIQUE_FULL_STASH)
      feature_check(u_cluster.peek_state(int'(k.stash_nid), k.addr) == target_state,
                    $sformatf("%s: stash target changed state", what));
  endtask

  task automatic stash_cases(req_opcode_e opcode, line_addr_t x);
    run_wait(14, CMD_READ_SHARED, x);
    stash_case(12, stash_cmd(opcode, x, 1'b1, node_id_t'(14)), "stash to a valid cluster");
    stash_case(12, stash_cmd(opcode, x, 1'b1, node_id_t'(13)), "stash to a cluster without a copy");
    stash_case(12, stash_cmd(opcode, x, 1'b1, node_id_t'(12)), "stash to the requester");
    stash_case(12, stash_cmd(opcode, x, 1'b1, node_id_t'(DEVICE_NODE)), "stash to a non-cluster");
    stash_case(12, stash_cmd(opcode, x, 1'b1, NODE_DDR_BASE), "stash to a subordinate");
    stash_case(12, stash_cmd(opcode, x, 1'b0, node_id_t'(14)), "StashNIDValid clear");
  endtask

  task automatic test_stash_once();
    feature_start();
    stash_cases(REQ_STASH_ONCE_UNIQUE, FEATURE_BASE + 42'h5000);
    stash_cases(REQ_STASH_ONCE_SHARED, FEATURE_BASE + 42'h5001);
    feature_finish();
  endtask

  task automatic test_wu_stash();
    feature_start();
    stash_cases(REQ_WRITE_UNIQUE_FULL_STASH, FEATURE_BASE + 42'h5100);
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Monitor entries and copy-backs
  // ---------------------------------------------------------------------------

  // Resp of the first CopyBackWrData from cluster c since a cycle
  function automatic int copy_back_state(int c, longint since);
    foreach (log_rx_dat[i])
    if (log_rx_dat[i].cycle >= since && log_rx_dat[i].flit.src_id == node_id_t'(c) &&
        log_rx_dat[i].flit.opcode == DAT_COPY_BACK_WR_DATA)
      return int'(log_rx_dat[i].flit.resp);
    return -1;
  endfunction

  // LPID 12 of cluster 6 monitors a line that cluster 1 holds as SF owner.
  // The owner's copy-back clears the entry only when its data is passed
  // dirty, so the exclusive store after it passes exactly when the owner
  // wrote nothing. With race set the store is issued with the copy-back.
  function automatic logic ex_request_seen(int c, line_addr_t x, longint since);
    foreach (log_rx_req[i])
    if (log_rx_req[i].cycle >= since && log_rx_req[i].flit.src_id == node_id_t'(c) &&
        log_rx_req[i].flit.addr[PA_W-1:LINE_OFFSET_W] == x)
      return 1'b1;
    return 1'b0;
  endfunction

  task automatic ex_cb_case(line_addr_t x, cmd_t copy_back, logic store, logic race, string what);
    longint      since;
    int          err;
    int          state;
    rsp_opcode_e last;
    cmd_t        excl_store;
    logic        passes;
    run_wait(1, CMD_READ_UNIQUE, x);
    since = cycle;
    u_cluster.push_cmd(6, excl_cmd(REQ_READ_NO_SNP, x, 12));
    wait_quiet(5000);
    feature_check(last_resp_err(6, REQ_READ_NO_SNP, x, since, last) == int'(RESP_ERR_EXOK),
                  $sformatf("%s: exclusive ReadNoSnp not answered EXOK", what));
    if (store) run(1, CMD_STORE, x);
    passes                 = !store;
    excl_store             = excl_cmd(REQ_WRITE_NO_SNP_FULL, x, 12);
    excl_store.data_given  = 1'b1;
    excl_store.data        = random_line_value();
    excl_store.byte_enable = '1;
    since                  = cycle;
    u_cluster.push_cmd(1, copy_back);
    if (race) begin
      // The store is sent once the copy-back request has reached the slice,
      // so it races the copy-back data only. A store passed first would be a
      // non-snoopable write under the clean copy being written back, which
      // leaves the stale copy-back data in the SLC.
      while (!ex_request_seen(1, x, since)) begin
        @(posedge clk);
        if (cycle - since > 2000) $fatal(1, "%s: %s: copy-back never reached the slice", test_name, what);
      end
      u_cluster.push_cmd(6, excl_store);
    end else begin
      wait_quiet(5000);
      if (u_cluster.peek_state(1, x) != CS_I) run_wait(1, CMD_EVICT, x);
      u_cluster.push_cmd(6, excl_store);
    end
    wait_quiet(10000);
    state = copy_back_state(1, since);
    feature_check(state == int'(store ? RESP_UC_PD : RESP_UC),
                  $sformatf("%s: copy-back data Resp %0d, expected %0d", what, state,
                            store ? RESP_UC_PD : RESP_UC));
    err = last_resp_err(6, REQ_WRITE_NO_SNP_FULL, x, since, last);
    feature_check(err == int'(exclusive_resp(passes)),
                  $sformatf("%s: exclusive store answered RespErr %0d, expected %0d", what, err,
                            exclusive_resp(passes)));
    if (u_cluster.peek_state(1, x) != CS_I) run_wait(1, CMD_EVICT, x);
    read_back(10, x, current_data(x), what);
  endtask

  task automatic test_ex_cb_owner();
    cmd_t write_clean;
    feature_start();
    // CMD_WRITE_BACK_FULL drops a clean line silently, so the clean
    // copy-backs are generic requests.
    write_clean = request_command(REQ_WRITE_CLEAN_FULL, FEATURE_BASE + 42'h3402);
    ex_cb_case(FEATURE_BASE + 42'h3400, request_command(REQ_WRITE_BACK_FULL, FEATURE_BASE + 42'h3400),
               1'b0, 1'b0, "clean WriteBackFull");
    ex_cb_case(FEATURE_BASE + 42'h3401, cmd(CMD_WRITE_BACK_FULL, FEATURE_BASE + 42'h3401), 1'b1,
               1'b0, "dirty WriteBackFull");
    ex_cb_case(FEATURE_BASE + 42'h3402, write_clean, 1'b1, 1'b0, "dirty WriteCleanFull");
    ex_cb_case(FEATURE_BASE + 42'h3403, cmd(CMD_WRITE_EVICT_FULL, FEATURE_BASE + 42'h3403), 1'b0,
               1'b0, "WriteEvictFull");
    for (int i = 0; i < 4; i++)
      ex_cb_case(FEATURE_BASE + 42'h3410 + line_addr_t'(i),
                 request_command(REQ_WRITE_BACK_FULL, FEATURE_BASE + 42'h3410 + line_addr_t'(i)),
                 1'b0, 1'b1,
                 $sformatf("clean WriteBackFull racing the store, trial %0d", i));
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Monitor entries of LPIDs that share a cluster
  // ---------------------------------------------------------------------------

  // Cluster 10 holds LPIDs 20 and 21, cluster 11 holds 22, and cluster 12
  // reads lines back.
  localparam int         LPID_CLUSTER       = 10;
  localparam int         LPID_OTHER_CLUSTER = 11;
  localparam int         LPID_READER        = 12;
  localparam int         LPID_A             = 20;
  localparam int         LPID_B             = 21;
  localparam int         LPID_OTHER         = 22;
  localparam line_addr_t LPID_BASE          = FEATURE_BASE + 42'h3500;

  task automatic lpid_load(int c, line_addr_t x, int lpid, string what);
    longint      since;
    rsp_opcode_e last;
    since = cycle;
    u_cluster.push_cmd(c, excl_cmd(REQ_READ_NO_SNP, x, lpid));
    wait_quiet(5000);
    feature_check(last_resp_err(c, REQ_READ_NO_SNP, x, since, last) == int'(RESP_ERR_EXOK),
                  $sformatf("%s: exclusive ReadNoSnp of LPID %0d not answered EXOK", what, lpid));
  endtask

  // The expected outcome comes from the test, and the cluster model also
  // compares the response with the reference model.
  task automatic lpid_store(int c, line_addr_t x, int lpid, logic passes, string what);
    longint      since;
    int          err;
    line_t       previous;
    rsp_opcode_e last;
    cmd_t        store;
    store             = excl_cmd(REQ_WRITE_NO_SNP_FULL, x, lpid);
    store.data_given  = 1'b1;
    store.data        = random_line_value();
    store.byte_enable = '1;
    previous          = current_data(x);
    since             = cycle;
    u_cluster.push_cmd(c, store);
    wait_quiet(5000);
    err = last_resp_err(c, REQ_WRITE_NO_SNP_FULL, x, since, last);
    feature_check(err == int'(exclusive_resp(passes)),
                  $sformatf("%s: exclusive store of LPID %0d answered RespErr %0d, expected %0d",
                            what, lpid, err, exclusive_resp(passes)));
    feature_check(current_data(x) == (passes ? store.data : previous),
                  $sformatf("%s: model line after the exclusive store is not the %s", what,
                            passes ? "store's data" : "line before it"));
  endtask

  // A plain request of the cluster's other LPID, or of another cluster,
  // between LPID A's exclusive load and store
  task automatic lpid_case(line_addr_t x, int c, cmd_t between, logic passes, string what);
    lpid_load(LPID_CLUSTER, x, LPID_A, what);
    u_cluster.push_cmd(c, between);
    wait_quiet(5000);
    lpid_store(LPID_CLUSTER, x, LPID_A, passes, what);
    read_back(LPID_READER, x, current_data(x), what);
  endtask

  function automatic cmd_t lpid_cmd(cmd_t k, int lpid);
    k.lpid = lpid_t'(lpid);
    return k;
  endfunction

  function automatic cmd_t lpid_write(req_opcode_e opcode, line_addr_t x, int lpid);
    cmd_t k;
    k              = request_command(opcode, x);
    k.data_given   = 1'b1;
    k.data         = random_line_value();
    k.lpid         = lpid_t'(lpid);
    k.exp_comp_ack = 1'b0;
    return k;
  endfunction

  // The cluster takes the line unique, stores to it when dirty is set and
  // writes it back under the given LPID, between LPID A's load and store.
  task automatic lpid_copy_back(line_addr_t x, int lpid, logic dirty, logic passes, string what);
    longint since;
    int     state;
    lpid_load(LPID_CLUSTER, x, LPID_A, what);
    run_wait(LPID_CLUSTER, CMD_READ_UNIQUE, x);
    if (dirty) run_wait(LPID_CLUSTER, CMD_STORE, x);
    since = cycle;
    u_cluster.push_cmd(LPID_CLUSTER, lpid_cmd(request_command(REQ_WRITE_BACK_FULL, x), lpid));
    wait_quiet(5000);
    state = copy_back_state(LPID_CLUSTER, since);
    feature_check(state == int'(dirty ? RESP_UC_PD : RESP_UC),
                  $sformatf("%s: copy-back data Resp %0d, expected %0d", what, state,
                            dirty ? RESP_UC_PD : RESP_UC));
    feature_check(u_cluster.peek_state(LPID_CLUSTER, x) == CS_I,
                  $sformatf("%s: cluster still holds the line", what));
    lpid_store(LPID_CLUSTER, x, LPID_A, passes, what);
    read_back(LPID_READER, x, current_data(x), what);
  endtask

  // Writes that clear LPID A's entry, each on a line of its own
  task automatic test_ex_lpid_clear();
    line_addr_t x;
    cmd_t       atomic;
    feature_start();
    x = LPID_BASE;

    // plain writes of the other LPID of the same cluster
    lpid_case(x, LPID_CLUSTER, lpid_write(REQ_WRITE_NO_SNP_FULL, x, LPID_B), 1'b0,
              "WriteNoSnpFull of the same cluster");
    x++;
    lpid_case(x, LPID_CLUSTER, lpid_write(REQ_WRITE_NO_SNP_PTL, x, LPID_B), 1'b0,
              "WriteNoSnpPtl of the same cluster");
    x++;
    lpid_case(x, LPID_CLUSTER, lpid_write(REQ_WRITE_UNIQUE_FULL, x, LPID_B), 1'b0,
              "WriteUniqueFull of the same cluster");
    x++;
    lpid_case(x, LPID_CLUSTER, lpid_write(REQ_WRITE_UNIQUE_PTL, x, LPID_B), 1'b0,
              "WriteUniquePtl of the same cluster");
    x++;
    lpid_case(x, LPID_CLUSTER, lpid_write(REQ_WRITE_NO_SNP_FULL_CLEAN_SH, x, LPID_B), 1'b0,
              "WriteNoSnpFullCleanSh of the same cluster");
    x++;
    lpid_case(x, LPID_CLUSTER, lpid_cmd(request_command(REQ_WRITE_NO_SNP_ZERO, x), LPID_B), 1'b0,
              "WriteNoSnpZero of the same cluster");
    x++;
    atomic = atomic_cmd(REQ_ATOMIC_STORE_ADD, x, SIZE_8, 6'h08, 256'h1);
    lpid_case(x, LPID_CLUSTER, lpid_cmd(atomic, LPID_B), 1'b0, "AtomicStore of the same cluster");
    x++;

    // a write of another cluster
    lpid_case(x, LPID_OTHER_CLUSTER, lpid_write(REQ_WRITE_NO_SNP_PTL, x, LPID_OTHER), 1'b0,
              "WriteNoSnpPtl of another cluster");
    x++;

    // copy-back data passed dirty under the other LPID
    lpid_copy_back(x, LPID_B, 1'b1, 1'b0, "dirty WriteBackFull of the same cluster");
    x++;

    // a passing exclusive store of the other LPID
    lpid_load(LPID_CLUSTER, x, LPID_A, "exclusive pair of the same cluster");
    lpid_load(LPID_CLUSTER, x, LPID_B, "exclusive pair of the same cluster");
    lpid_store(LPID_CLUSTER, x, LPID_B, 1'b1, "exclusive pair of the same cluster");
    lpid_store(LPID_CLUSTER, x, LPID_A, 1'b0, "exclusive pair of the same cluster");
    read_back(LPID_READER, x, current_data(x), "exclusive pair of the same cluster");
    x++;

    // a passing store clears its own entry
    lpid_load(LPID_CLUSTER, x, LPID_A, "second store");
    lpid_store(LPID_CLUSTER, x, LPID_A, 1'b1, "second store");
    lpid_store(LPID_CLUSTER, x, LPID_A, 1'b0, "second store");
    read_back(LPID_READER, x, current_data(x), "second store");
    x++;

    // one entry per LPID, so a load of another line moves it
    lpid_load(LPID_CLUSTER, x, LPID_A, "entry moved");
    lpid_load(LPID_CLUSTER, x + 1, LPID_A, "entry moved");
    lpid_store(LPID_CLUSTER, x, LPID_A, 1'b0, "entry moved");
    lpid_store(LPID_CLUSTER, x + 1, LPID_A, 1'b1, "entry moved");
    read_back(LPID_READER, x, current_data(x), "entry moved");
    read_back(LPID_READER, x + 1, current_data(x + 1), "entry moved");
    feature_finish();
  endtask

  // Requests that leave LPID A's entry in place
  task automatic test_ex_lpid_keep();
    line_addr_t x;
    cmd_t       atomic;
    feature_start();
    x = LPID_BASE + 42'h40;

    // writes of LPID A itself
    lpid_case(x, LPID_CLUSTER, lpid_write(REQ_WRITE_NO_SNP_FULL, x, LPID_A), 1'b1,
              "WriteNoSnpFull of the same LPID");
    x++;
    lpid_case(x, LPID_CLUSTER, lpid_write(REQ_WRITE_UNIQUE_PTL, x, LPID_A), 1'b1,
              "WriteUniquePtl of the same LPID");
    x++;
    atomic = atomic_cmd(REQ_ATOMIC_STORE_ADD, x, SIZE_8, 6'h08, 256'h1);
    lpid_case(x, LPID_CLUSTER, lpid_cmd(atomic, LPID_A), 1'b1, "AtomicStore of the same LPID");
    x++;
    lpid_copy_back(x, LPID_A, 1'b1, 1'b1, "dirty WriteBackFull of the same LPID");
    x++;

    // the other LPID writes another line, or fails its exclusive store
    lpid_case(x, LPID_CLUSTER, lpid_write(REQ_WRITE_NO_SNP_FULL, x + 1, LPID_B), 1'b1,
              "WriteNoSnpFull of the same cluster to another line");
    x += 2;
    lpid_load(LPID_CLUSTER, x, LPID_A, "failing store of the same cluster");
    lpid_load(LPID_CLUSTER, x + 1, LPID_B, "failing store of the same cluster");
    lpid_store(LPID_CLUSTER, x, LPID_B, 1'b0, "failing store of the same cluster");
    lpid_store(LPID_CLUSTER, x, LPID_A, 1'b1, "failing store of the same cluster");
    read_back(LPID_READER, x, current_data(x), "failing store of the same cluster");
    x += 2;

    // copy-back data in a clean state
    lpid_copy_back(x, LPID_B, 1'b0, 1'b1, "clean WriteBackFull of the same cluster");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Persistence and combined writes
  // ---------------------------------------------------------------------------

  localparam line_addr_t PMEM0_LINE = 42'h3_C000_1000;
  localparam line_addr_t PMEM1_LINE = 42'h3_E000_1000;
  localparam line_addr_t PERSIST_DDR_LINE = FEATURE_BASE + 42'h6000;

  // Checks the responses that end a persist CMO or a combined write against
  // sections 4.4 and 4.9, and returns the cycle at which the slice told R
  // that the line is persistent (-1 when it never did).
  function automatic longint check_ending(int index, string what);
    req_opcode_e      opcode;
    feature_rsp_rec_t responses     [$];
    int               comps;
    int               cmo_count;
    int               persists;
    int               comp_persists;
    longint           comp_at;
    longint           cmo_at;
    longint           persist_at;
    opcode        = log_rx_req[index].flit.opcode;
    comps         = 0;
    cmo_count          = 0;
    persists      = 0;
    comp_persists = 0;
    comp_at       = -1;
    cmo_at        = -1;
    persist_at    = -1;
    responses_of(index, responses);
    foreach (responses[i]) begin
      rsp_flit_t f;
      f = responses[i].flit;
      feature_check(f.resp_err == RESP_ERR_OK,
                    $sformatf("%s: response %0h with RespErr %0d", what, f.opcode, f.resp_err));
      if (f.opcode inside {RSP_COMP, RSP_COMP_CMO, RSP_PERSIST, RSP_COMP_PERSIST})
        feature_check(f.resp == RESP_I,
                      $sformatf("%s: response %0h with Resp %0d", what, f.opcode, f.resp));
      case (f.opcode)
        RSP_COMP, RSP_COMP_DBID_RESP: begin
          comps++;
          comp_at = responses[i].cycle;
        end
        RSP_COMP_CMO: begin
          cmo_count++;
          cmo_at = responses[i].cycle;
        end
        RSP_PERSIST: begin
          persists++;
          persist_at = responses[i].cycle;
        end
        RSP_COMP_PERSIST: begin
          comp_persists++;
          persist_at = responses[i].cycle;
        end
        RSP_DBID_RESP, RSP_DBID_RESP_ORD: ;
        default: feature_check(1'b0, $sformatf("%s: response %0h is not in the flow", what, f.opcode));
      endcase
    end

    if (opcode == REQ_CLEAN_SHARED_PERSIST) begin
      feature_check(comps == 1 && cmo_count == 0 && persists == 0 && comp_persists == 0,
                    $sformatf("%s: %0d Comp, %0d CompCMO, %0d Persist, %0d CompPersist, expected one Comp",
                              what, comps, cmo_count, persists, comp_persists));
      return comp_at;
    end
    if (opcode == REQ_CLEAN_SHARED_PERSIST_SEP) begin
      feature_check(cmo_count == 0 && ((comps == 1 && persists == 1 && comp_persists == 0 &&
                                   comp_at < persist_at) ||
                                  (comps == 0 && persists == 0 && comp_persists == 1)),
                    $sformatf("%s: %0d Comp, %0d Persist, %0d CompPersist, %0d CompCMO, expected Comp then Persist, or CompPersist",
                              what, comps, persists, comp_persists, cmo_count));
      return persist_at;
    end
    feature_check(comps == 1, $sformatf("%s: %0d Comp or CompDBIDResp, expected 1", what, comps));
    if (!combined_persist(opcode)) begin
      feature_check(cmo_count == 1 && persists == 0 && comp_persists == 0 && cmo_at > comp_at,
                    $sformatf("%s: %0d CompCMO, %0d Persist, %0d CompPersist, expected one CompCMO after Comp",
                              what, cmo_count, persists, comp_persists));
      return -1;
    end
    feature_check(((cmo_count == 1 && persists == 1 && comp_persists == 0 && comp_at < cmo_at &&
                    cmo_at < persist_at) ||
                   (cmo_count == 0 && persists == 0 && comp_persists == 1 && comp_at < persist_at)),
                  $sformatf("%s: %0d CompCMO, %0d Persist, %0d CompPersist, expected CompCMO then Persist, or CompPersist, after Comp",
                            what, cmo_count, persists, comp_persists));
    return persist_at;
  endfunction

  // Downstream requests of one opcode to line x since a cycle, with the
  // cycle of the last one
  function automatic int downstream_at(line_addr_t x, req_opcode_e opcode, longint since,
                                       output longint last);
    int count;
    count = 0;
    last  = -1;
    foreach (log_tx_req[i])
    if (log_tx_req[i].cycle >= since && log_tx_req[i].flit.opcode == opcode &&
        log_tx_req[i].flit.addr[PA_W-1:LINE_OFFSET_W] == x) begin
      count++;
      last = log_tx_req[i].cycle;
    end
    return count;
  endfunction

  // Persist CMO from requester r after the setup left the line in some
  // state: snoops to every other listed cluster, SF unchanged, SLC copy
  // gone, one CleanSharedPersistSep down after any write down, and the
  // persistent array holding the latest data once R is told.
  task automatic persist_cmo_case(int r, req_opcode_e opcode, line_addr_t x, string what);
    presence_t listed;
    presence_t others;
    longint    since;
    longint    persist_at;
    longint    cmo_down_at;
    longint    write_down_at;
    longint    partial_at;
    int        index;
    int        writes;
    int        way;
    logic      dirty;
    line_t     expected;
    listed = sf_presence(x);
    others = listed;
    others[r] = 1'b0;
    since  = cycle;
    u_cluster.push_cmd(r, request_command(opcode, x));
    wait_quiet(20000);
    expected = current_data(x);
    index    = find_request(r, opcode, x, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: request not seen", what));
      return;
    end
    persist_at = check_ending(index, what);
    feature_check(snooped(SNP_CLEAN_SHARED, x, since) == others,
                  $sformatf("%s: SnpCleanShared to%s, expected%s", what,
                            mask_text(snooped(SNP_CLEAN_SHARED, x, since)), mask_text(others)));
    feature_check(snoop_count(x, since) == $countones(others),
                  $sformatf("%s: %0d snoops, expected %0d", what, snoop_count(x, since),
                            $countones(others)));
    feature_check(sf_presence(x) == listed,
                  $sformatf("%s: SF changed from%s to%s", what, mask_text(listed),
                            mask_text(sf_presence(x))));
    way = u_check.slc_way(x, dirty);
    feature_check(way < 0, $sformatf("%s: SLC copy left in way %0d", what, way));
    feature_check(downstream_at(x, REQ_CLEAN_SHARED_PERSIST_SEP, since, cmo_down_at) == 1,
                  $sformatf("%s: CleanSharedPersistSep not sent down exactly once", what));
    writes = downstream_at(x, REQ_WRITE_NO_SNP_FULL, since, write_down_at) +
        downstream_at(x, REQ_WRITE_NO_SNP_PTL, since, partial_at);
    if (partial_at > write_down_at) write_down_at = partial_at;
    feature_check(writes <= 1, $sformatf("%s: %0d writes down", what, writes));
    if (writes == 1)
      feature_check(write_down_at < cmo_down_at,
                    $sformatf("%s: CleanSharedPersistSep down at %0d before the write at %0d", what,
                              cmo_down_at, write_down_at));
    feature_check(persist_at >= 0, $sformatf("%s: no Persist or CompPersist", what));
    feature_check(u_sub.persisted(x) == expected,
                  $sformatf("%s: persistent array holds %h, expected %h", what, u_sub.persisted(x),
                            expected));
    read_back(20, x, expected, what);
  endtask

  // A dirty owner and a clean sharer, a dirty SLC copy, and a line written
  // down but not yet persisted
  task automatic persist_cmo_test(req_opcode_e opcode);
    line_addr_t x;
    line_addr_t y;
    line_addr_t z;
    x = PMEM0_LINE + 42'h10 + line_addr_t'(opcode == REQ_CLEAN_SHARED_PERSIST_SEP);
    y = PMEM1_LINE + 42'h10 + line_addr_t'(opcode == REQ_CLEAN_SHARED_PERSIST_SEP);
    z = PMEM0_LINE + 42'h20 + line_addr_t'(opcode == REQ_CLEAN_SHARED_PERSIST_SEP);
    feature_start();
    run(1, CMD_READ_UNIQUE, x);
    run(1, CMD_STORE, x);
    wait_quiet(5000);
    run_wait(3, CMD_READ_SHARED, x);
    persist_cmo_case(3, opcode, x, "dirty owner, requester SC");
    make_slc_dirty(5, y);
    persist_cmo_case(6, opcode, y, "dirty SLC copy");
    u_cluster.push_cmd(7, write_full_cmd(REQ_WRITE_NO_SNP_FULL, z, random_line_value()));
    wait_quiet(5000);
    feature_check(u_sub.persist_pending(z) || u_sub.persisted(z) == current_data(z),
                  "written line neither pending nor persistent");
    persist_cmo_case(8, opcode, z, "written down, not persisted");
    feature_finish();
  endtask

  // One combined request from cluster 3: a WriteUnique form with a sharer,
  // a copy-back form from an SD owner with a sharer, a WriteNoSnp form with
  // no copies. The persist forms use a line in region 0, the others region 1.
  task automatic combined_test(req_opcode_e opcode);
    line_addr_t  x;
    req_opcode_e base;
    int          requester;
    int          sharer;
    cmd_t        k;
    line_be_t    be;
    line_t       expected;
    presence_t   listed;
    presence_t   others;
    presence_t   invalidated;
    longint      since;
    longint      last;
    int          index;
    int          way;
    logic        dirty;
    string       what;
    requester = 3;
    sharer    = 5;
    base      = combined_write(opcode);
    x         = (combined_persist(opcode) ? PMEM0_LINE : PMEM1_LINE) + 42'h100 +
        line_addr_t'(opcode);
    what      = opcode.name();
    feature_start();

    if (is_copy_back(opcode)) begin
      run(requester, CMD_READ_UNIQUE, x);
      run(requester, CMD_STORE, x);
      wait_quiet(5000);
      run_wait(sharer, CMD_READ_SHARED, x);
      feature_check(u_cluster.peek_state(requester, x) == CS_SD,
                    $sformatf("%s: requester holds %s, not SD", what,
                              cs_name(u_cluster.peek_state(requester, x))));
      k        = request_command(opcode, x);
      expected = u_cluster.peek_image(requester, x);
    end else begin
      if (base inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL})
        run_wait(sharer, CMD_READ_SHARED, x);
      k            = request_command(opcode, x);
      k.data_given = 1'b1;
      k.data       = random_line_value();
      if (opcode_line_only(opcode)) begin
        be = '1;
      end else begin
        k.size   = SIZE_32;
        k.offset = 6'h20;
        be       = request_window_be(6'h20, SIZE_32) & {LINE_BYTES / 4{4'b1011}};
      end
      k.byte_enable = be;
      expected      = merge_bytes(current_data(x), k.data, be);
    end
    listed = sf_presence(x);
    others = listed;
    others[requester] = 1'b0;

    since = cycle;
    u_cluster.push_cmd(requester, k);
    wait_quiet(20000);
    index = find_request(requester, opcode, x, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: request not seen", what));
      feature_finish();
      return;
    end
    void'(check_ending(index, what));

    // snoops and final SF entry
    invalidated = (base inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL} ||
                   opcode == REQ_WRITE_BACK_FULL_CLEAN_INV) ? others : '0;
    feature_check(snooped(SNP_CLEAN_INVALID, x, since) == invalidated &&
                  snoop_count(x, since) == $countones(invalidated),
                  $sformatf("%s: %0d snoops, SnpCleanInvalid to%s, expected to%s", what,
                            snoop_count(x, since), mask_text(snooped(SNP_CLEAN_INVALID, x, since)),
                            mask_text(invalidated)));
    if (invalidated != '0 || base inside {REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL})
      feature_check(sf_presence(x) == '0,
                    $sformatf("%s: SF lists%s, expected no entry", what, mask_text(sf_presence(x))));
    else if (base == REQ_WRITE_BACK_FULL)
      feature_check(sf_presence(x) == others,
                    $sformatf("%s: SF lists%s, expected%s", what, mask_text(sf_presence(x)),
                              mask_text(others)));
    else
      feature_check(sf_presence(x) == listed,
                    $sformatf("%s: SF lists%s, expected%s", what, mask_text(sf_presence(x)),
                              mask_text(listed)));

    // persist step, allocation and data
    feature_check(downstream_at(x, REQ_CLEAN_SHARED_PERSIST_SEP, since, last) ==
                  (combined_persist(opcode) ? 1 : 0),
                  $sformatf("%s: %0d CleanSharedPersistSep down", what,
                            downstream_at(x, REQ_CLEAN_SHARED_PERSIST_SEP, since, last)));
    way = u_check.slc_way(x, dirty);
    feature_check(way < 0, $sformatf("%s: SLC way %0d allocated with the CMO class off", what, way));
    if (combined_persist(opcode))
      feature_check(u_sub.persisted(x) == expected,
                    $sformatf("%s: persistent array holds %h, expected %h", what,
                              u_sub.persisted(x), expected));
    else
      feature_check(u_sub.peek(x) == expected,
                    $sformatf("%s: memory holds %h, expected %h", what, u_sub.peek(x), expected));
    if (u_cluster.peek_state(requester, x) != CS_I) run_wait(requester, CMD_EVICT, x);
    read_back(20, x, expected, what);
    feature_finish();
  endtask

  // Checks the persistent image of line x after the drop against a persist
  // acknowledged before it: the image must be the version that the request
  // made or found (position from), or a later one.
  function automatic void check_persisted(line_addr_t x, int from, string what);
    int held;
    held = version_holding(x, u_sub.image_at_drop(x));
    feature_check(held >= 0 && held >= from,
                  $sformatf("%s: line %h holds version %0d after the drop, persisted version %0d or later expected",
                            what, x, held, from));
  endfunction

  // Persist CMO racing a copy-back or a WriteUnique of the same line. The
  // CMO must persist whatever was serialized before it arrived.
  task automatic persist_race_case(line_addr_t x, logic write_unique, int delay, string what);
    cmd_t   cmo;
    cmd_t   other;
    longint since;
    longint persist_at;
    int     index;
    int     from;
    int     held;
    since = cycle;
    if (write_unique) begin
      u_cluster.push_cmd(7, write_full_cmd(REQ_WRITE_NO_SNP_FULL, x, random_line_value()));
      wait_quiet(5000);
      other = write_full_cmd(REQ_WRITE_UNIQUE_FULL, x, random_line_value());
      u_cluster.push_cmd(4, other);
    end else begin
      run(1, CMD_READ_UNIQUE, x);
      run(1, CMD_STORE, x);
      wait_quiet(5000);
      run(1, CMD_WRITE_BACK_FULL, x);
    end
    cmo = request_command(REQ_CLEAN_SHARED_PERSIST_SEP, x);
    if (delay > 0) u_cluster.push_cmd(5, delay_cmd(delay));
    u_cluster.push_cmd(5, cmo);
    wait_quiet(20000);
    index = find_request(5, REQ_CLEAN_SHARED_PERSIST_SEP, x, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: CMO not seen", what));
      return;
    end
    persist_at = check_ending(index, what);
    from = last_ordered_before(x, log_rx_req[index].cycle);
    held = version_holding(x, u_sub.persisted(x));
    $display("%s: %s: CMO at %0d, persisted version %0d of %0d", test_name, what,
             log_rx_req[index].cycle, held, from);
    feature_check(held >= 0 && held >= from,
                  $sformatf("%s: persistent array holds version %0d, version %0d or later expected",
                            what, held, from));
    if (!write_unique)
      feature_check(u_sub.persisted(x) == current_data(x),
                    $sformatf("%s: the owner's dirty data is not persistent", what));
    read_back(20, x, current_data(x), what);
  endtask

  task automatic test_ps_race_copy_back();
    feature_start();
    for (int i = 0; i < 8; i++)
      persist_race_case(PMEM0_LINE + 42'h200 + line_addr_t'(i), 1'b0, i * 3,
                        $sformatf("copy-back race, delay %0d", i * 3));
    feature_finish();
  endtask

  task automatic test_ps_race_write_unique();
    feature_start();
    for (int i = 0; i < 8; i++)
      persist_race_case(PMEM1_LINE + 42'h200 + line_addr_t'(i), 1'b1, i * 3,
                        $sformatf("WriteUnique race, delay %0d", i * 3));
    feature_finish();
  endtask

  // The subordinates' power failure: a write to a persistent region that
  // was never persisted is lost, and a DDR line keeps its data.
  task automatic test_ps_drop_unpersisted();
    line_addr_t x;
    line_addr_t y;
    cmd_t       persistent;
    cmd_t       volatile_write;
    x              = PMEM0_LINE + 42'h30;
    y              = PERSIST_DDR_LINE + 42'h30;
    persistent     = write_full_cmd(REQ_WRITE_NO_SNP_FULL, x, random_line_value());
    volatile_write = write_full_cmd(REQ_WRITE_NO_SNP_FULL, y, random_line_value());
    feature_start();
    u_cluster.push_cmd(1, persistent);
    u_cluster.push_cmd(2, volatile_write);
    wait_quiet(5000);
    feature_check(u_sub.peek(x) == persistent.data && u_sub.persist_pending(x),
                  "write to the persistent region not held unpersisted");
    u_sub.schedule_drop(cycle + 1);
    repeat (4) @(posedge clk);
    feature_check(u_sub.dropped() && u_sub.lines_lost == 1,
                  $sformatf("drop lost %0d lines, expected 1", u_sub.lines_lost));
    feature_check(u_sub.image_at_drop(x) == initial_line(x) && u_sub.peek(x) == initial_line(x),
                  "unpersisted write survived the drop");
    feature_check(u_sub.peek(y) == volatile_write.data, "DDR line changed at the drop");
    feature_finish();
  endtask

  // Random plain writes, combined writes and persist CMOs from 24 clusters,
  // each owning one line in each persistent region and one in DDR, so that
  // one request is open per line and the model's order is the issue order.
  // The subordinates drop all unpersisted data at a random cycle in the
  // middle of the traffic. Every line whose persist reached R before then
  // must hold the persisted version or a later one.
  localparam int PERSIST_MIX = 20;
  req_opcode_e persist_mix[PERSIST_MIX] = '{
      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL, REQ_WRITE_UNIQUE_FULL, REQ_WRITE_UNIQUE_PTL,
      REQ_WRITE_NO_SNP_FULL, REQ_WRITE_UNIQUE_FULL,
      REQ_CLEAN_SHARED_PERSIST, REQ_CLEAN_SHARED_PERSIST_SEP, REQ_CLEAN_SHARED_PERSIST_SEP,
      REQ_CLEAN_SHARED_PERSIST_SEP,
      REQ_WRITE_NO_SNP_FULL_CLEAN_SH, REQ_WRITE_NO_SNP_FULL_CLEAN_INV,
      REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP, REQ_WRITE_NO_SNP_PTL_CLEAN_SH,
      REQ_WRITE_NO_SNP_PTL_CLEAN_INV, REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP,
      REQ_WRITE_UNIQUE_FULL_CLEAN_SH, REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP,
      REQ_WRITE_UNIQUE_PTL_CLEAN_SH, REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP};

  function automatic cmd_t persist_random_cmd(line_addr_t x);
    cmd_t        k;
    req_opcode_e opcode;
    opcode = persist_mix[$urandom_range(PERSIST_MIX - 1, 0)];
    k      = request_command(opcode, x);
    if (has_write_data(opcode)) begin
      k.data_given = 1'b1;
      k.data       = random_line_value();
      if (opcode_line_only(opcode)) begin
        k.byte_enable = '1;
      end else begin
        k.size        = req_size_e'($urandom_range(6, 0));
        k.offset      = 6'($urandom());
        k.byte_enable = '0;
      end
    end
    return k;
  endfunction

  task automatic test_ps_random();
    line_addr_t       lines     [$];
    int               owner     [$];
    longint           requests;
    longint           issued;
    longint           drop_after;
    int               clusters;
    int               persisted_checked;
    int               pmem_lines;
    if (!$value$plusargs("REQUESTS=%d", requests)) requests = 1500;
    clusters = 24;
    feature_start();
    for (int c = 0; c < clusters; c++) begin
      lines.push_back(PMEM0_LINE + 42'h400 + line_addr_t'(c));
      lines.push_back(PMEM1_LINE + 42'h400 + line_addr_t'(c));
      lines.push_back(PERSIST_DDR_LINE + line_addr_t'(c));
      for (int k = 0; k < 3; k++) owner.push_back(c);
    end
    drop_after = $urandom_range(requests * 3 / 4, requests / 4);
    issued     = 0;
    while (issued < requests) begin
      int pick;
      pick = $urandom_range(lines.size() - 1, 0);
      if (u_cluster.cmd_q[owner[pick]].size() < 2) begin
        u_cluster.push_cmd(owner[pick], persist_random_cmd(lines[pick]));
        issued++;
        if (issued == drop_after && !u_sub.dropped() && u_sub.drop_cycle < 0)
          u_sub.schedule_drop(cycle + $urandom_range(40, 0));
      end
      @(posedge clk);
    end
    wait_quiet(100000);
    feature_check(u_sub.dropped(), "the persistent memory never dropped its data");
    $display("%s: %0d requests, drop at cycle %0d lost %0d lines", test_name, issued,
             u_sub.dropped_at, u_sub.lines_lost);

    // persists acknowledged before the drop
    persisted_checked = 0;
    foreach (log_rx_req[i]) begin
      req_opcode_e opcode;
      line_addr_t  x;
      longint      persist_at;
      int          from;
      opcode = log_rx_req[i].flit.opcode;
      x      = log_rx_req[i].flit.addr[PA_W-1:LINE_OFFSET_W];
      if (!(is_persist_cmo(opcode) || combined_persist(opcode))) continue;
      if (!log_rx_req[i].flit.allow_retry) continue;
      persist_at = check_ending(i, $sformatf("%s to %h at %0d", opcode.name(), x, log_rx_req[i].cycle));
      if (persist_at < 0 || persist_at >= u_sub.dropped_at) continue;
      if (u_sub.sub_of(x) < int'(NUM_DDR)) continue;
      from = is_persist_cmo(opcode) ? last_ordered_before(x, log_rx_req[i].cycle) :
          first_sent_from(x, log_rx_req[i].cycle);
      check_persisted(x, from, $sformatf("%s at %0d", opcode.name(), log_rx_req[i].cycle));
      persisted_checked++;
    end

    // every persistent line holds some version of itself, every DDR line
    // its latest one
    pmem_lines = 0;
    foreach (lines[i]) begin
      if (u_sub.sub_of(lines[i]) >= int'(NUM_DDR)) begin
        pmem_lines++;
        check_persisted(lines[i], 0, "after the drop");
      end else begin
        feature_check(u_sub.peek(lines[i]) == current_data(lines[i]),
                      $sformatf("DDR line %h holds %h, expected %h", lines[i], u_sub.peek(lines[i]),
                                current_data(lines[i])));
      end
    end
    $display("%s: %0d persists acknowledged before the drop checked, %0d persistent lines",
             test_name, persisted_checked, pmem_lines);
    feature_check(persisted_checked > 0, "no persist was acknowledged before the drop");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Allocation classes
  // ---------------------------------------------------------------------------

  localparam logic [11:0] ALLOC_REG_ADDR = 12'h014;

  task automatic set_alloc(int class_bit, logic enable);
    logic [31:0] value;
    value            = ALLOC_RESET;
    value[class_bit] = enable;
    u_apb.write(ALLOC_REG_ADDR, value);
    u_apb.read_check(ALLOC_REG_ADDR, value);
  endtask

  // Evicts every cached copy, so that a read is served by the slice alone
  function automatic void drop_copies(line_addr_t x);
    for (int c = 0; c < num_clusters; c++)
    if (u_cluster.peek_state(c, x) != CS_I) u_cluster.push_cmd(c, cmd(CMD_EVICT, x));
  endfunction

  // Either state of the SLC dirty bit is accepted. An X would not do here,
  // because the simulator turns it into 0 or 1 at random.
  localparam int DIRTY_EITHER = -1;

  // After a request on a miss: an allocation leaves an SLC way holding the
  // latest line (dirty when dirty is 1, either when DIRTY_EITHER), and a
  // later read from another cluster is an SLC hit with no downstream read.
  task automatic alloc_check(line_addr_t x, logic allocates, int dirty, longint since,
                             string what);
    int           way;
    logic         held_dirty;
    line_poison_t poison;
    longint       read_at;
    longint       last;
    drop_copies(x);
    wait_quiet(5000);
    way = u_check.slc_way(x, held_dirty);
    feature_check((way >= 0) == allocates,
                  $sformatf("%s: SLC way %0d, %0s", what, way,
                            allocates ? "allocation expected" : "no allocation expected"));
    if (way >= 0) begin
      if (allocates && dirty != DIRTY_EITHER)
        feature_check(int'(held_dirty) == dirty, $sformatf("%s: SLC copy dirty %0b, expected %0d",
                                                           what, held_dirty, dirty));
      feature_check(u_check.slc_line(x, way, poison) == current_data(x),
                    $sformatf("%s: SLC copy does not hold the latest line", what));
    end
    if (allocates && dirty == 1)
      feature_check(downstream_at(x, REQ_WRITE_NO_SNP_FULL, since, last) +
                    downstream_at(x, REQ_WRITE_NO_SNP_PTL, since, last) == 0,
                    $sformatf("%s: allocated dirty line also written down", what));
    read_at = cycle;
    read_back(21, x, current_data(x), what);
    if (allocates)
      feature_check(downstream_at(x, REQ_READ_NO_SNP, read_at, last) == 0,
                    $sformatf("%s: read after the allocation missed the SLC", what));
  endtask

  // One class, off then on, each on a fresh line
  task automatic alloc_case(int class_bit, cmd_t k, int requester, int dirty, string what);
    longint since;
    for (int enable = 0; enable < 2; enable++) begin
      cmd_t one;
      string name;
      one      = k;
      one.addr = k.addr + line_addr_t'(enable);
      name     = $sformatf("%s, class %0s", what, enable ? "on" : "off");
      set_alloc(class_bit, enable[0]);
      if (one.kind == CMD_WRITE_BACK_FULL) begin
        run(requester, CMD_READ_UNIQUE, one.addr);
        run(requester, CMD_STORE, one.addr);
      end else if (one.kind == CMD_WRITE_EVICT_FULL) begin
        run(requester, CMD_READ_SHARED, one.addr);
      end
      wait_quiet(5000);
      since = cycle;
      u_cluster.push_cmd(requester, one);
      wait_quiet(20000);
      alloc_check(one.addr, enable[0], dirty, since, name);
    end
    set_alloc(class_bit, alloc_class_reset(class_bit));
  endtask

  function automatic logic alloc_class_reset(int class_bit);
    return ALLOC_RESET[class_bit];
  endfunction

  function automatic cmd_t alloc_atomic_cmd(line_addr_t x);
    return atomic_cmd(REQ_ATOMIC_LOAD_ADD, x, SIZE_8, 6'h18, 256'h1234_5678_9ABC_DEF1);
  endfunction

  task automatic test_al_read();
    line_addr_t x;
    x = FEATURE_BASE + 42'h7000;
    feature_start();
    alloc_case(ALLOC_READ, cmd(CMD_READ_SHARED, x), 1, 1'b0, "ReadShared");
    alloc_case(ALLOC_READ, cmd(CMD_READ_UNIQUE, x + 42'h10), 2, 1'b0, "ReadUnique");
    alloc_case(ALLOC_READ, request_command(REQ_READ_CLEAN, x + 42'h20), 3, 1'b0, "ReadClean");
    feature_finish();
  endtask

  task automatic test_al_read_once();
    line_addr_t x;
    x = FEATURE_BASE + 42'h7100;
    feature_start();
    alloc_case(ALLOC_READ_ONCE, request_command(REQ_READ_ONCE, x), 1, 1'b0, "ReadOnce");
    alloc_case(ALLOC_READ_ONCE, request_command(REQ_READ_NO_SNP, x + 42'h10), 2, 1'b0, "ReadNoSnp");
    feature_finish();
  endtask

  task automatic test_al_write();
    line_addr_t x;
    cmd_t       partial;
    x = FEATURE_BASE + 42'h7200;
    feature_start();
    alloc_case(ALLOC_WRITE, write_full_cmd(REQ_WRITE_UNIQUE_FULL, x, random_line_value()), 1, 1'b1,
               "WriteUniqueFull");
    alloc_case(ALLOC_WRITE, write_full_cmd(REQ_WRITE_NO_SNP_FULL, x + 42'h10, random_line_value()),
               2, 1'b1, "WriteNoSnpFull");
    partial             = request_command(REQ_WRITE_UNIQUE_PTL, x + 42'h20);
    partial.size        = SIZE_16;
    partial.offset      = 6'h10;
    partial.data_given  = 1'b1;
    partial.data        = random_line_value();
    partial.byte_enable = request_window_be(6'h10, SIZE_16);
    alloc_case(ALLOC_WRITE, partial, 3, 1'b1, "WriteUniquePtl");
    alloc_case(ALLOC_WRITE, request_command(REQ_WRITE_NO_SNP_ZERO, x + 42'h30), 4, 1'b1,
               "WriteNoSnpZero");
    feature_finish();
  endtask

  task automatic test_al_stash();
    cmd_t k;
    feature_start();
    k = stash_cmd(REQ_WRITE_UNIQUE_FULL_STASH, FEATURE_BASE + 42'h7300, 1'b1, node_id_t'(14));
    alloc_case(ALLOC_STASH, k, 1, 1'b1, "WriteUniqueFullStash");
    feature_finish();
  endtask

  // The CMO class covers the CleanSh and CleanInv forms. The persist forms
  // never allocate, whatever the class.
  task automatic test_al_cmo();
    line_addr_t x;
    longint     since;
    cmd_t       k;
    x = PMEM1_LINE + 42'h7400;
    feature_start();
    alloc_case(ALLOC_CMO, write_full_cmd(REQ_WRITE_NO_SNP_FULL_CLEAN_SH, x, random_line_value()), 1,
               DIRTY_EITHER, "WriteNoSnpFullCleanSh");
    alloc_case(ALLOC_CMO, write_full_cmd(REQ_WRITE_UNIQUE_FULL_CLEAN_SH, x + 42'h10,
                                         random_line_value()), 2, DIRTY_EITHER, "WriteUniqueFullCleanSh");
    u_apb.write(ALLOC_REG_ADDR, 32'hFF);
    k     = write_full_cmd(REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP, x + 42'h20, random_line_value());
    since = cycle;
    u_cluster.push_cmd(3, k);
    wait_quiet(20000);
    alloc_check(k.addr, 1'b0, DIRTY_EITHER, since, "WriteUniqueFullCleanShPerSep, every class on");
    u_apb.write(ALLOC_REG_ADDR, ALLOC_RESET);
    feature_finish();
  endtask

  task automatic test_al_copy_back();
    feature_start();
    alloc_case(ALLOC_COPY_BACK, cmd(CMD_WRITE_BACK_FULL, FEATURE_BASE + 42'h7500), 1, 1'b1,
               "WriteBackFull");
    feature_finish();
  endtask

  task automatic test_al_write_evict();
    feature_start();
    alloc_case(ALLOC_WRITE_EVICT, cmd(CMD_WRITE_EVICT_FULL, FEATURE_BASE + 42'h7510), 2, 1'b0,
               "WriteEvictFull");
    feature_finish();
  endtask

  task automatic test_al_atomic();
    feature_start();
    alloc_case(ALLOC_ATOMIC, alloc_atomic_cmd(FEATURE_BASE + 42'h7520), 3, 1'b1, "AtomicLoad");
    feature_finish();
  endtask

  // Sixteen dirty lines fill one SLC set. An allocation of a seventeenth
  // line of the set evicts exactly one of them, which is written down with
  // its latest data.
  task automatic alloc_victim_test(int class_bit);
    line_addr_t   lines  [$];
    line_addr_t   x;
    line_addr_t   victim;
    int           set;
    int           gone;
    int           way;
    logic         dirty;
    longint       since;
    longint       last;
    string        what;
    set  = 37;
    what = class_bit == ALLOC_READ ? "ReadShared allocation" : "WriteBackFull allocation";
    feature_start();
    for (int t = 0; t < 16; t++) lines.push_back(slc_line(set, 16'h300 + t));
    foreach (lines[i]) make_slc_dirty(1 + i % 8, lines[i]);
    foreach (lines[i]) begin
      way = u_check.slc_way(lines[i], dirty);
      feature_check(way >= 0 && dirty, $sformatf("%s: line %h not dirty in the SLC before", what,
                                                 lines[i]));
    end
    x = slc_line(set, 16'h310);
    foreach (lines[i])
      feature_check(u_check.slc_set_of(lines[i]) == u_check.slc_set_of(x),
                    $sformatf("%s: line %h is not in SLC set %0d", what, lines[i],
                              u_check.slc_set_of(x)));
    set_alloc(class_bit, 1'b1);
    since = cycle;
    if (class_bit == ALLOC_READ) begin
      run_wait(20, CMD_READ_SHARED, x);
      run_wait(20, CMD_EVICT, x);
    end else begin
      make_slc_dirty(20, x);
    end
    wait_quiet(20000);
    way = u_check.slc_way(x, dirty);
    feature_check(way >= 0, $sformatf("%s: line %h not allocated", what, x));
    gone = 0;
    foreach (lines[i])
    if (u_check.slc_way(lines[i], dirty) < 0) begin
      gone++;
      victim = lines[i];
    end
    feature_check(gone == 1, $sformatf("%s: %0d lines left the set, expected 1", what, gone));
    if (gone == 1) begin
      feature_check(downstream_at(victim, REQ_WRITE_NO_SNP_FULL, since, last) == 1,
                    $sformatf("%s: victim %h not written down once", what, victim));
      feature_check(u_sub.peek(victim) == current_data(victim),
                    $sformatf("%s: victim %h holds %h in memory, expected %h", what, victim,
                              u_sub.peek(victim), current_data(victim)));
      read_back(21, victim, current_data(victim), what);
    end
    read_back(22, x, current_data(x), what);
    feature_finish();
  endtask

  // An allocating fill whose read returns DERR is written with every poison
  // bit set, so the next hit returns the memory line poisoned. The errored
  // request is raw, because the cluster model fails on error answers, and
  // the hit is an ordinary read checked against the model.
  function automatic int raw_request(int c, req_opcode_e opcode, line_addr_t x, req_size_e size,
                                     logic [5:0] offset, line_t data, line_be_t be);
    req_flit_t r;
    r           = u_cluster.make_req(c, 0, opcode, x, 4'h0, '0, 1'b0);
    r.size      = size;
    r.addr[5:0] = offset;
    return u_cluster.send_raw(c, r, data, be);
  endfunction

  task automatic fill_error_case(logic atomic, line_addr_t x, string what);
    longint           since;
    longint           hit_at;
    longint           last;
    int               index;
    int               already;
    feature_dat_rec_t data     [$];
    line_t            operand;
    line_be_t         be;
    set_alloc(atomic ? ALLOC_ATOMIC : ALLOC_READ_ONCE, 1'b1);
    u_sub.inject(u_sub.sub_of(x), 1, RESP_ERR_DERR);
    since = cycle;
    if (atomic) begin
      be      = window_be(make_window(8, 8));
      operand = line_t'(64'h1) << 64;
      void'(raw_request(1, REQ_ATOMIC_LOAD_ADD, x, SIZE_8, 6'h08, operand, be));
    end else begin
      void'(raw_request(1, REQ_READ_ONCE, x, SIZE_64, 6'h00, '0, '0));
    end
    wait_quiet(10000);
    errored_fill(x, cycle);

    // Errored fill
    index = find_request(1, atomic ? REQ_ATOMIC_LOAD_ADD : REQ_READ_ONCE, x, since);
    if (index >= 0) begin
      data_for(1, log_rx_req[index].flit.txn_id, since, data);
      feature_check(data.size() == 1 && data[0].flit.resp_err == RESP_ERR_DERR,
                    $sformatf("%s: errored fill answered with %0d data flits, RespErr %0d, poison %h, expected DERR",
                              what, data.size(), data.size() > 0 ? data[0].flit.resp_err : RESP_ERR_OK,
                              data.size() > 0 ? data[0].flit.poison : '0));
      if (!atomic && data.size() == 1)
        feature_check(data[0].flit.data == current_data(x),
                      $sformatf("%s: errored fill returned %h, expected the memory line %h", what,
                                data[0].flit.data, current_data(x)));
    end else begin
      feature_check(1'b0, $sformatf("%s: request not seen", what));
    end

    // Checked hit
    hit_at  = cycle;
    already = poisoned_reads_checked;
    u_cluster.push_cmd(2, request_command(REQ_READ_ONCE, x));
    wait_quiet(10000);
    feature_check(poisoned_reads_checked == already + 1,
                  $sformatf("%s: hit after the errored fill not checked as poisoned", what));
    feature_check(u_cluster.last_data_src[2] == HOME,
                  $sformatf("%s: hit after the errored fill answered by node %0d", what,
                            u_cluster.last_data_src[2]));
    feature_check(downstream_at(x, REQ_READ_NO_SNP, hit_at, last) +
                  downstream_at(x, REQ_READ_NO_SNP_SEP, hit_at, last) == 0,
                  $sformatf("%s: read after the errored fill missed the SLC", what));
    set_alloc(atomic ? ALLOC_ATOMIC : ALLOC_READ_ONCE, alloc_class_reset(atomic ? ALLOC_ATOMIC :
                                                                         ALLOC_READ_ONCE));
  endtask

  task automatic test_al_fill_error_read();
    feature_start();
    fill_error_case(1'b0, FEATURE_BASE + 42'h7600, "ReadOnce fill with DERR");
    feature_finish();
  endtask

  task automatic test_al_fill_error_atomic();
    feature_start();
    fill_error_case(1'b1, FEATURE_BASE + 42'h7610, "AtomicLoad fill with DERR");
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // WriteDataCancel
  // ---------------------------------------------------------------------------

  localparam logic [3:0] LOG_WRITE_CANCEL  = 4'hA;
  localparam logic [2:0] LOG_FROM_TRACKER  = 3'd4;

  // The cancel must be the record held for line x. The log is cleared after.
  task automatic cancel_logged(line_addr_t x, string what);
    logic [31:0] status;
    logic [31:0] logged_addr;
    u_apb.read(ERR_STATUS_ADDR, status);
    u_apb.read(ERR_ADDR_LO_ADDR, logged_addr);
    feature_check(status[0] && status[7:4] == LOG_WRITE_CANCEL &&
                  status[10:8] == LOG_FROM_TRACKER && logged_addr == x[31:0],
                  $sformatf("%s: log holds status %h address %h, expected code %h for %h", what,
                            status, logged_addr, LOG_WRITE_CANCEL, x[31:0]));
    u_apb.write(ERR_STATUS_ADDR, 32'h1);
  endtask

  // After the cancelled write the line must sit in the SLC with the value
  // it had before, nothing may have been written down, and a read from a
  // cluster that holds nothing must hit the SLC and return that value.
  task automatic cancel_after(line_addr_t x, line_t old_line, int dirty_expected, longint since,
                              string what);
    int           way;
    logic         dirty;
    line_poison_t poison;
    longint       read_at;
    longint       last;
    way = u_check.slc_way(x, dirty);
    feature_check(way >= 0, $sformatf("%s: line not in the SLC after the cancel", what));
    if (way >= 0) begin
      if (dirty_expected != DIRTY_EITHER)
        feature_check(int'(dirty) == dirty_expected, $sformatf("%s: SLC copy dirty %0b, expected %0d",
                                                               what, dirty, dirty_expected));
      feature_check(u_check.slc_line(x, way, poison) == old_line && poison == '0,
                    $sformatf("%s: SLC copy holds %h poison %h, expected %h", what,
                              u_check.slc_line(x, way, poison), poison, old_line));
    end
    feature_check(downstream_at(x, REQ_WRITE_NO_SNP_FULL, since, last) +
                  downstream_at(x, REQ_WRITE_NO_SNP_PTL, since, last) == 0,
                  $sformatf("%s: cancelled write reached memory", what));
    feature_check(current_data(x) == old_line, $sformatf("%s: model moved on after the cancel", what));

    read_at = cycle;
    read_back(21, x, old_line, what);
    feature_check(downstream_at(x, REQ_READ_NO_SNP, read_at, last) +
                  downstream_at(x, REQ_READ_NO_SNP_SEP, read_at, last) == 0,
                  $sformatf("%s: read after the cancel missed the SLC", what));
  endtask

  // A dirty SLC copy with no cluster copy takes a WriteUniqueFull through
  // the slice, with no snoops. Its data is replaced by WriteDataCancel.
  task automatic test_cancel_slc_dirty();
    line_addr_t x;
    line_t      old_line;
    longint     since;
    int         way;
    logic       dirty;
    string      what;
    x    = FEATURE_BASE + 42'h7700;
    what = "WriteUniqueFull cancelled over a dirty SLC copy";
    feature_start();
    make_slc_dirty(1, x);
    old_line = current_data(x);
    way    = u_check.slc_way(x, dirty);
    feature_check(way >= 0 && dirty, $sformatf("%s: line not dirty in the SLC before", what));
    feature_check(sf_presence(x) == '0, $sformatf("%s: SF lists%s before", what,
                                                  mask_text(sf_presence(x))));

    since = cycle;
    u_cluster.cancel_writes(2, 1);
    u_seq.expect_next(2, "no snoops, cancelled");
    u_cluster.push_cmd(2, write_full_cmd(REQ_WRITE_UNIQUE_FULL, x, random_line_value()));
    wait_quiet(10000);
    feature_check(find_request(2, REQ_WRITE_UNIQUE_FULL, x, since) >= 0,
                  $sformatf("%s: request not seen", what));
    cancel_logged(x, what);
    cancel_after(x, old_line, 1, since, what);
    feature_finish();
  endtask

  // With ALLOC.WRITE on, a WriteNoSnpFull that misses the SLC takes a way.
  // Its data is replaced by WriteDataCancel, so the way must be filled with
  // the memory line alone.
  task automatic test_cancel_alloc_write();
    line_addr_t x;
    line_t      old_line;
    longint     since;
    int         way;
    logic       dirty;
    string      what;
    x    = FEATURE_BASE + 42'h7710;
    what = "allocating WriteNoSnpFull cancelled";
    feature_start();
    old_line = current_data(x);
    way    = u_check.slc_way(x, dirty);
    feature_check(way < 0, $sformatf("%s: line in SLC way %0d before", what, way));
    set_alloc(ALLOC_WRITE, 1'b1);

    since = cycle;
    u_cluster.cancel_writes(2, 1);
    u_seq.expect_next(2, "no DWT, cancelled, allocated");
    u_cluster.push_cmd(2, write_full_cmd(REQ_WRITE_NO_SNP_FULL, x, random_line_value()));
    wait_quiet(10000);
    feature_check(find_request(2, REQ_WRITE_NO_SNP_FULL, x, since) >= 0,
                  $sformatf("%s: request not seen", what));
    cancel_logged(x, what);
    cancel_after(x, old_line, DIRTY_EITHER, since, what);
    feature_check(u_sub.peek(x) == old_line, $sformatf("%s: memory holds %h, expected %h", what,
                                                     u_sub.peek(x), old_line));
    set_alloc(ALLOC_WRITE, alloc_class_reset(ALLOC_WRITE));
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Fallback snoops, parked victims and persist over a clean SLC copy
  // ---------------------------------------------------------------------------

  // ReadClean and ReadNotSharedDirty to a line owned UD elsewhere, with DCT
  // off. The owner gets the plain snoop and the slice returns the data.
  task automatic test_rs_fallback_no_dct();
    req_opcode_e opcodes [2];
    snp_opcode_e snoops  [2];
    line_addr_t  x;
    presence_t   owner;
    presence_t   listed;
    longint      since;
    string       what;
    opcodes  = '{REQ_READ_CLEAN, REQ_READ_NOT_SHARED_DIRTY};
    snoops   = '{SNP_CLEAN, SNP_NOT_SHARED_DIRTY};
    owner    = '0;
    owner[1] = 1'b1;
    feature_start();
    u_apb.write(CTRL_REG_ADDR, 32'h6);
    u_apb.read_check(CTRL_REG_ADDR, 32'h6);

    foreach (opcodes[i]) begin
      x    = FEATURE_BASE + 42'h7800 + line_addr_t'(i);
      what = $sformatf("%s with DCT off", opcodes[i].name());
      run(1, CMD_READ_UNIQUE, x);
      run(1, CMD_STORE, x);
      wait_quiet(5000);
      feature_check(u_cluster.peek_state(1, x) == CS_UD,
                    $sformatf("%s: owner holds %s, not UD", what,
                              cs_name(u_cluster.peek_state(1, x))));

      since = cycle;
      u_cluster.push_cmd(2, request_command(opcodes[i], x));
      wait_quiet(10000);
      feature_check(find_request(2, opcodes[i], x, since) >= 0,
                    $sformatf("%s: request not seen", what));
      feature_check(snooped(snoops[i], x, since) == owner && snoop_count(x, since) == 1,
                    $sformatf("%s: %0d snoops, %s to%s, expected one to cluster 1", what,
                              snoop_count(x, since), snoops[i].name(),
                              mask_text(snooped(snoops[i], x, since))));
      feature_check(u_cluster.last_data_src[2] == HOME,
                    $sformatf("%s: CompData from node %0d, not the slice", what,
                              u_cluster.last_data_src[2]));
      feature_check(u_cluster.peek_state(2, x) == CS_SC,
                    $sformatf("%s: requester holds %s, expected SC", what,
                              cs_name(u_cluster.peek_state(2, x))));
      feature_check(u_cluster.peek_image(2, x) == current_data(x),
                    $sformatf("%s: requester reads %h, expected %h", what,
                              u_cluster.peek_image(2, x), current_data(x)));
      listed = sf_presence(x);
      feature_check(listed[2], $sformatf("%s: SF lists%s without the requester", what,
                                         mask_text(listed)));
      read_back(20 + i, x, current_data(x), what);
    end
    feature_check(u_cluster.forwards_sent == 0, "a forwarding snoop was answered with DCT off");

    u_apb.write(CTRL_REG_ADDR, 32'h7);
    repeat (1000) @(posedge clk);
    u_check.check_memory_image();
    feature_finish();
  endtask

  // Reads that each push a dirty owner out of a full SF set while snoops
  // take 300 to 400 cycles to arrive. There are more back-invalidations
  // than internal trackers, so later passes wait for a free one.
  task automatic test_bi_victim_park(int readers);
    int         set;
    int         held;
    int         back_invalidations;
    longint     since;
    line_addr_t line;
    set = 11;
    feature_start();
    for (int t = 0; t < sf_ways; t++) begin
      run(t, CMD_READ_UNIQUE, sf_line(set, 1 + t));
      run(t, CMD_STORE, sf_line(set, 1 + t));
    end
    wait_quiet(10000);

    since                = cycle;
    u_mesh_snp.delay_min = 300;
    u_mesh_snp.delay_max = 400;
    for (int t = 0; t < readers; t++) run(16 + t, CMD_READ_SHARED, sf_line(set, 100 + t));
    wait_quiet(60000);
    u_mesh_snp.delay_min = 2;
    u_mesh_snp.delay_max = 4;

    // results
    for (int t = 0; t < readers; t++) begin
      line = sf_line(set, 100 + t);
      feature_check(u_cluster.peek_state(16 + t, line) != CS_I,
                    $sformatf("reader %0d holds no copy of %h", 16 + t, line));
    end
    held               = 0;
    back_invalidations = 0;
    for (int t = 0; t < sf_ways; t++) begin
      line = sf_line(set, 1 + t);
      if (u_cluster.peek_state(t, line) != CS_I) held++;
      back_invalidations += snoop_count(line, since);
    end
    $display("%s: %0d of %0d owners kept their line, %0d back-invalidation snoops", test_name,
             held, sf_ways, back_invalidations);
    feature_check(held <= sf_ways - readers,
                  $sformatf("%0d owners still hold a line, at most %0d fit the set", held,
                            sf_ways - readers));
    feature_check(back_invalidations >= readers,
                  $sformatf("%0d back-invalidation snoops for %0d new lines", back_invalidations,
                            readers));
    // The ports fall quiet before the slice's last internal steps
    repeat (1000) @(posedge clk);
    u_check.check_sf_superset();
    u_check.check_memory_image();
    read_back_all();
    feature_finish();
  endtask

  // WriteBackFullCleanShPerSep from a UD owner over a clean SLC copy. The
  // copy is invalidated at the pass and the written line goes down ahead of
  // CleanSharedPersistSep.
  task automatic test_cw_persist_slc_clean();
    line_addr_t x;
    line_t      expected;
    longint     since;
    longint     last;
    int         index;
    int         way;
    logic       dirty;
    string      what;
    x    = PMEM0_LINE + 42'h300;
    what = "WriteBackFullCleanShPerSep over a clean SLC copy";
    feature_start();
    make_slc_clean(1, x);
    run(3, CMD_READ_SHARED, x);
    run(3, CMD_STORE, x);
    wait_quiet(5000);
    way = u_check.slc_way(x, dirty);
    feature_check(way >= 0 && !dirty, $sformatf("%s: line not clean in the SLC before", what));
    feature_check(u_cluster.peek_state(3, x) == CS_UD,
                  $sformatf("%s: requester holds %s, not UD", what,
                            cs_name(u_cluster.peek_state(3, x))));
    expected = u_cluster.peek_image(3, x);

    since = cycle;
    u_cluster.push_cmd(3, request_command(REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, x));
    wait_quiet(20000);
    index = find_request(3, REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP, x, since);
    if (index < 0) begin
      feature_check(1'b0, $sformatf("%s: request not seen", what));
      feature_finish();
      return;
    end
    void'(check_ending(index, what));
    feature_check(downstream_at(x, REQ_CLEAN_SHARED_PERSIST_SEP, since, last) == 1,
                  $sformatf("%s: %0d CleanSharedPersistSep down", what,
                            downstream_at(x, REQ_CLEAN_SHARED_PERSIST_SEP, since, last)));
    way = u_check.slc_way(x, dirty);
    feature_check(way < 0, $sformatf("%s: SLC copy left in way %0d", what, way));
    feature_check(u_sub.persisted(x) == expected,
                  $sformatf("%s: persistent array holds %h, expected %h", what,
                            u_sub.persisted(x), expected));
    if (u_cluster.peek_state(3, x) != CS_I) run_wait(3, CMD_EVICT, x);
    read_back(20, x, expected, what);
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Owner condition of the combined copy-backs
  // ---------------------------------------------------------------------------

  // Clusters snooped on line x since a cycle, whatever the opcode
  function automatic presence_t snoop_targets(line_addr_t x, longint since);
    presence_t targets;
    targets = '0;
    foreach (log_tx_snp[i])
    if (log_tx_snp[i].cycle >= since && log_tx_snp[i].flit.addr == x &&
        is_cluster(log_tx_snp[i].flit.tgt_id))
      targets[log_tx_snp[i].flit.tgt_id] = 1'b1;
    return targets;
  endfunction

  // Owner holds x SD and sharer holds it SC, from a line no one held
  task automatic owner_and_sharer(line_addr_t x, int owner, int sharer, string what);
    logic dirty;
    run(owner, CMD_READ_UNIQUE, x);
    run(owner, CMD_STORE, x);
    wait_quiet(5000);
    run_wait(sharer, CMD_READ_SHARED, x);
    if (u_cluster.peek_state(owner, x) != CS_SD || u_cluster.peek_state(sharer, x) != CS_SC ||
        u_check.slc_way(x, dirty) >= 0)
      $fatal(1, "%s: %s: set-up left %s at cluster %0d and %s at cluster %0d", test_name, what,
             cs_name(u_cluster.peek_state(owner, x)), owner,
             cs_name(u_cluster.peek_state(sharer, x)), sharer);
  endtask

  // A ReadShared from reader after the copy-back: the snoops it draws show
  // the owner field, and its data source shows whether the copy-back
  // allocated (slice) or not (subordinate by DMT).
  task automatic cb_owner_read(line_addr_t x, int reader, presence_t expected_snoops,
                               logic from_slc, string what);
    longint since;
    since = cycle;
    run_wait(reader, CMD_READ_SHARED, x);
    feature_check(snoop_targets(x, since) == expected_snoops,
                  $sformatf("%s: ReadShared from %0d snooped%s, expected%s", what, reader,
                            mask_text(snoop_targets(x, since)), mask_text(expected_snoops)));
    if (from_slc)
      feature_check(u_cluster.last_data_src[reader] == HOME,
                    $sformatf("%s: CompData from node %0d, expected the slice (SLC hit)", what,
                              u_cluster.last_data_src[reader]));
    else
      feature_check(is_subordinate(u_cluster.last_data_src[reader]),
                    $sformatf("%s: CompData from node %0d, expected a subordinate (no SLC copy)",
                              what, u_cluster.last_data_src[reader]));
  endtask

  // With the CMO class on, a combined copy-back allocates only when the SF
  // records no owner other than R (interface sections 4.8 and 4.9), and an
  // owner's copy-back clears the owner field with its presence bit.
  task automatic test_c7_copy_back_owner();
    line_addr_t x;
    line_addr_t y;
    line_addr_t z;
    longint     since;
    longint     last;
    presence_t  sharers;
    string      what;
    x = FEATURE_BASE + 42'h7800;
    y = FEATURE_BASE + 42'h7801;
    z = FEATURE_BASE + 42'h7802;
    feature_start();
    set_alloc(ALLOC_CMO, 1'b1);

    // Sharer's WriteBackFullCleanInv under an SD owner: the owner is
    // snooped, its dirty data is written down, nothing is allocated and
    // the SF entry is gone.
    what = "WriteBackFullCleanInv from a sharer";
    owner_and_sharer(x, 1, 2, what);
    since = cycle;
    u_cluster.push_cmd(2, request_command(REQ_WRITE_BACK_FULL_CLEAN_INV, x));
    wait_quiet(20000);
    feature_check(find_request(2, REQ_WRITE_BACK_FULL_CLEAN_INV, x, since) >= 0,
                  $sformatf("%s: request not seen", what));
    feature_check(snooped(SNP_CLEAN_INVALID, x, since) == presence_t'(1) << 1 &&
                  snoop_targets(x, since) == presence_t'(1) << 1,
                  $sformatf("%s: snooped%s, expected SnpCleanInvalid to 1", what,
                            mask_text(snoop_targets(x, since))));
    feature_check(downstream_at(x, REQ_WRITE_NO_SNP_FULL, since, last) +
                  downstream_at(x, REQ_WRITE_NO_SNP_PTL, since, last) == 1,
                  $sformatf("%s: %0d writes of the owner's dirty data sent down", what,
                            downstream_at(x, REQ_WRITE_NO_SNP_FULL, since, last) +
                            downstream_at(x, REQ_WRITE_NO_SNP_PTL, since, last)));
    cb_owner_read(x, 3, '0, 1'b0, what);

    // Owner's WriteBackFullCleanSh with a sharer: allocated dirty, nothing
    // written down, and the owner leaves the SF with its owner field.
    what = "WriteBackFullCleanSh from the SD owner";
    owner_and_sharer(y, 4, 5, what);
    since = cycle;
    u_cluster.push_cmd(4, request_command(REQ_WRITE_BACK_FULL_CLEAN_SH, y));
    wait_quiet(20000);
    feature_check(find_request(4, REQ_WRITE_BACK_FULL_CLEAN_SH, y, since) >= 0,
                  $sformatf("%s: request not seen", what));
    feature_check(snoop_count(y, since) == 0, $sformatf("%s: %0d snoops", what, snoop_count(y, since)));
    feature_check(downstream_at(y, REQ_WRITE_NO_SNP_FULL, since, last) +
                  downstream_at(y, REQ_WRITE_NO_SNP_PTL, since, last) == 0,
                  $sformatf("%s: owner's data written down, not allocated", what));
    cb_owner_read(y, 6, '0, 1'b1, what);

    // A unique read snoops the sharers left and never the old owner
    sharers = (presence_t'(1) << 5) | (presence_t'(1) << 6);
    since   = cycle;
    run_wait(7, CMD_READ_UNIQUE, y);
    feature_check(snoop_targets(y, since) == sharers,
                  $sformatf("%s: ReadUnique snooped%s, expected%s", what,
                            mask_text(snoop_targets(y, since)), mask_text(sharers)));

    // Plain WriteBackFull from the SD owner clears the field the same way
    what = "WriteBackFull from the SD owner";
    owner_and_sharer(z, 8, 9, what);
    since = cycle;
    run_wait(8, CMD_WRITE_BACK_FULL, z);
    feature_check(snoop_count(z, since) == 0, $sformatf("%s: %0d snoops", what, snoop_count(z, since)));
    cb_owner_read(z, 10, '0, 1'b1, what);

    set_alloc(ALLOC_CMO, 1'b0);
    read_back_all();
    feature_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatcher
  // ---------------------------------------------------------------------------

  initial begin select_test("at_ops");                      test_at_ops();                                         end
  initial begin select_test("at_compare32");                test_at_compare32();                                   end
  initial begin select_test("at_sd_sharers");               test_at_sd_sharers();                                  end
  initial begin select_test("at_r2_order");                 test_at_r2_order();                                    end
  initial begin select_test("at_slots");                    test_at_slots();                                       end
  initial begin select_test("ex_race");                     test_ex_race();                                        end
  initial begin select_test("ex_ns_race");                  test_ex_ns_race();                                     end
  initial begin select_test("ex_inval");                    test_ex_inval();                                       end
  initial begin select_test("ex_ns_broken");                test_ex_ns_broken();                                   end
  initial begin select_test("wz_owner");                    test_wz_owner();                                       end
  initial begin select_test("wz_slc");                      test_wz_slc();                                         end
  initial begin select_test("wz_none");                     test_wz_none();                                        end
  initial begin select_test("stash_once");                  test_stash_once();                                     end
  initial begin select_test("wu_stash");                    test_wu_stash();                                       end
  initial begin select_test("ex_cb_owner");                 test_ex_cb_owner();                                    end
  initial begin select_test("ex_lpid_clear");               test_ex_lpid_clear();                                  end
  initial begin select_test("ex_lpid_keep");                test_ex_lpid_keep();                                   end
  initial begin select_test("ps_clean_shared_persist");     persist_cmo_test(REQ_CLEAN_SHARED_PERSIST);            end
  initial begin select_test("ps_clean_shared_persist_sep"); persist_cmo_test(REQ_CLEAN_SHARED_PERSIST_SEP);        end
  initial begin select_test("ps_race_copy_back");           test_ps_race_copy_back();                              end
  initial begin select_test("ps_race_write_unique");        test_ps_race_write_unique();                           end
  initial begin select_test("ps_random");                   test_ps_random();                                      end
  initial begin select_test("ps_drop_unpersisted");         test_ps_drop_unpersisted();                            end
  initial begin select_test("cw_wns_full_clean_sh");        combined_test(REQ_WRITE_NO_SNP_FULL_CLEAN_SH);         end
  initial begin select_test("cw_wns_full_clean_inv");       combined_test(REQ_WRITE_NO_SNP_FULL_CLEAN_INV);        end
  initial begin select_test("cw_wns_full_persist");         combined_test(REQ_WRITE_NO_SNP_FULL_CLEAN_SH_PER_SEP); end
  initial begin select_test("cw_wns_ptl_clean_sh");         combined_test(REQ_WRITE_NO_SNP_PTL_CLEAN_SH);          end
  initial begin select_test("cw_wns_ptl_clean_inv");        combined_test(REQ_WRITE_NO_SNP_PTL_CLEAN_INV);         end
  initial begin select_test("cw_wns_ptl_persist");          combined_test(REQ_WRITE_NO_SNP_PTL_CLEAN_SH_PER_SEP);  end
  initial begin select_test("cw_wu_full_clean_sh");         combined_test(REQ_WRITE_UNIQUE_FULL_CLEAN_SH);         end
  initial begin select_test("cw_wu_full_persist");          combined_test(REQ_WRITE_UNIQUE_FULL_CLEAN_SH_PER_SEP); end
  initial begin select_test("cw_wu_ptl_clean_sh");          combined_test(REQ_WRITE_UNIQUE_PTL_CLEAN_SH);          end
  initial begin select_test("cw_wu_ptl_persist");           combined_test(REQ_WRITE_UNIQUE_PTL_CLEAN_SH_PER_SEP);  end
  initial begin select_test("cw_wb_full_clean_sh");         combined_test(REQ_WRITE_BACK_FULL_CLEAN_SH);           end
  initial begin select_test("cw_wb_full_clean_inv");        combined_test(REQ_WRITE_BACK_FULL_CLEAN_INV);          end
  initial begin select_test("cw_wb_full_persist");          combined_test(REQ_WRITE_BACK_FULL_CLEAN_SH_PER_SEP);   end
  initial begin select_test("cw_wc_full_clean_sh");         combined_test(REQ_WRITE_CLEAN_FULL_CLEAN_SH);          end
  initial begin select_test("cw_wc_full_persist");          combined_test(REQ_WRITE_CLEAN_FULL_CLEAN_SH_PER_SEP);  end
  initial begin select_test("al_read");                     test_al_read();                                        end
  initial begin select_test("al_read_once");                test_al_read_once();                                   end
  initial begin select_test("al_write");                    test_al_write();                                       end
  initial begin select_test("al_stash");                    test_al_stash();                                       end
  initial begin select_test("al_cmo");                      test_al_cmo();                                         end
  initial begin select_test("al_copy_back");                test_al_copy_back();                                   end
  initial begin select_test("al_write_evict");              test_al_write_evict();                                 end
  initial begin select_test("al_atomic");                   test_al_atomic();                                      end
  initial begin select_test("al_victim_read");              alloc_victim_test(ALLOC_READ);                         end
  initial begin select_test("al_victim_copy_back");         alloc_victim_test(ALLOC_COPY_BACK);                    end
  initial begin select_test("al_fill_error_read");          test_al_fill_error_read();                             end
  initial begin select_test("al_fill_error_atomic");        test_al_fill_error_atomic();                           end
  initial begin select_test("cancel_slc_dirty");            test_cancel_slc_dirty();                               end
  initial begin select_test("cancel_alloc_write");          test_cancel_alloc_write();                             end
  initial begin select_test("rs_fallback_no_dct");          test_rs_fallback_no_dct();                             end
  initial begin select_test("bi_victim_park");              test_bi_victim_park(12);                               end
  initial begin select_test("cw_persist_slc_clean");        test_cw_persist_slc_clean();                           end
  initial begin select_test("c7_copy_back_owner");          test_c7_copy_back_owner();                             end
