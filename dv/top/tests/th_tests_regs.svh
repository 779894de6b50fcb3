// =============================================================================
// th_tests_regs.svh : register field effects seen at the ports
// =============================================================================

  // ---------------------------------------------------------------------------
  // Addresses and values
  // ---------------------------------------------------------------------------

  localparam logic [11:0] BUILD_REG_ADDR       = 12'h004;
  localparam logic [11:0] QOS_RESERVE_ADDR     = 12'h030;
  localparam logic [11:0] RETRY_AGE_ADDR       = 12'h034;
  localparam logic [11:0] PERF_BASE_ADDR       = 12'h100;
  localparam logic [11:0] UNLISTED_ADDR        = 12'h00C;
  localparam logic [11:0] MISALIGNED_ADDR      = 12'h011;

  localparam logic [31:0] CTRL_RESET           = 32'h0000_0007;
  localparam logic [31:0] QOS_RESERVE_RESET    = 32'h0402_0202;
  localparam logic [31:0] RETRY_AGE_RESET      = 32'h0000_0190;
  localparam logic [31:0] RETRY_AGE_MAX        = 32'h0000_0FFF;

  localparam int unsigned PERF_COUNTERS        = 8;
  localparam int unsigned PERF_ACCEPTED        = 0;
  localparam int unsigned PERF_RETRY_ACK       = 1;
  localparam int unsigned PERF_SLC_HIT         = 2;
  localparam int unsigned PERF_SLC_MISS        = 3;
  localparam int unsigned PERF_SNOOP           = 4;
  localparam int unsigned PERF_SF_VICTIM       = 5;
  localparam int unsigned PERF_DOWN_READ       = 6;
  localparam int unsigned PERF_DOWN_WRITE      = 7;

  localparam int unsigned IRQ_CE               = 0;
  localparam int unsigned IRQ_UE               = 1;
  localparam int unsigned IRQ_OTHER            = 2;
  localparam int unsigned IRQ_MAINT_BIT        = 3;

  localparam line_addr_t  REG_BASE             = 42'h0070_0000;

  // Reservation floors of interface section 7.1, which scale with the build
  localparam int unsigned FLOOR_LOW            = NUM_TRACKERS / 16;
  localparam int unsigned FLOOR_TOP            = NUM_TRACKERS / 4;

  function automatic int reserve_floor(int qos_class);
    return (qos_class == 3) ? int'(FLOOR_TOP) : int'(FLOOR_LOW);
  endfunction

  // ---------------------------------------------------------------------------
  // Port counts
  // ---------------------------------------------------------------------------

  // Events counted at the ports, to compare with the PERF counters
  longint reg_requests_in   = 0;
  longint reg_retry_acks    = 0;
  longint reg_snoops_out    = 0;
  longint reg_reads_down    = 0;
  longint reg_writes_down   = 0;
  longint reg_grant_cycle   [NUM_CLUSTERS];

  always @(posedge clk) begin
    if (rst_n) begin
      req_flit_t rq;
      req_flit_t tq;
      rsp_flit_t tr;
      rq = req_flit_t'(rx_req_flit);
      tq = req_flit_t'(tx_req_flit);
      tr = rsp_flit_t'(tx_rsp_flit);
      if (rx_req_flitv && is_cluster(rq.src_id)) reg_requests_in++;
      if (tx_rsp_flitv && tr.opcode == RSP_RETRY_ACK) reg_retry_acks++;
      if (tx_rsp_flitv && tr.opcode == RSP_PCRD_GRANT && is_cluster(tr.tgt_id) &&
          reg_grant_cycle[tr.tgt_id] < 0)
        reg_grant_cycle[tr.tgt_id] = cycle;
      if (tx_snp_flitv) reg_snoops_out++;
      if (tx_req_flitv && tq.opcode inside {REQ_READ_NO_SNP, REQ_READ_NO_SNP_SEP}) reg_reads_down++;
      if (tx_req_flitv && tq.opcode inside {REQ_WRITE_NO_SNP_FULL, REQ_WRITE_NO_SNP_PTL})
        reg_writes_down++;
    end
  end

  function automatic void reg_clear_grants();
    for (int c = 0; c < num_clusters; c++) reg_grant_cycle[c] = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Access helpers
  // ---------------------------------------------------------------------------

  task automatic reg_read(logic [11:0] addr, output logic [31:0] value);
    u_apb.read(addr, value);
  endtask

  task automatic reg_expect(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask,
                            string what);
    logic [31:0] value;
    u_apb.read(addr, value);
    err_check((value & mask) == (expected & mask),
              $sformatf("%s: register %h reads %h, expected %h under mask %h", what, addr, value,
                        expected, mask));
  endtask

  function automatic req_flit_t reg_device_request(line_addr_t x, txn_id_t txn);
    req_flit_t r;
    r        = err_req(REQ_READ_SHARED, x);
    r.tgt_id = HOME;
    r.src_id = node_id_t'(DEVICE_NODE);
    r.txn_id = txn;
    return r;
  endfunction

  // One error of each class, each on a line of its own
  int reg_line_next = 0;

  function automatic line_addr_t reg_fresh_line();
    reg_line_next++;
    return REG_BASE + line_addr_t'(reg_line_next);
  endfunction

  task automatic reg_corrected_event(int reader, output line_addr_t x);
    x = reg_fresh_line();
    make_slc_clean(1, x);
    repeat (50) @(posedge clk);
    inject_ok(u_check.flip_data_bit(x, 4, 21), "data bit");
    run_wait(reader, CMD_READ_SHARED, x);
    expect_source(reader, HOME, "SLC hit after a single data flip");
  endtask

  // The poisoned read goes out raw, so the model never takes the line.
  task automatic reg_uncorrectable_event(int reader, output line_addr_t x);
    int txn;
    x = reg_fresh_line();
    make_slc_clean(1, x);
    repeat (50) @(posedge clk);
    inject_ok(u_check.flip_data_bit(x, 1, 5), "data bit");
    inject_ok(u_check.flip_data_bit(x, 1, 33), "data bit");
    err_raw(reader, REQ_READ_SHARED, x, txn);
  endtask

  task automatic reg_other_event(output line_addr_t x);
    x = reg_fresh_line();
    dev_req_q.push_back(reg_device_request(x, txn_id_t'(8'h40 + reg_line_next[5:0])));
    wait_quiet(5000);
  endtask

  task automatic reg_maint_event();
    logic [31:0] value;
    longint      start;
    maint_start(MAINT_CLEAN, 44, 9);
    start = cycle;
    do begin
      u_apb.read(MAINT_REG_ADDR, value);
      if (cycle - start > MAINT_BOUND)
        $fatal(1, "%s: maintenance command still busy after %0d cycles", test_name, cycle - start);
    end while ((value & MAINT_BUSY) != 0);
  endtask

  // ---------------------------------------------------------------------------
  // ID and BUILD
  // ---------------------------------------------------------------------------

  task automatic reg_id_build();
    logic [31:0] value;
    reg_expect(ID_REG_ADDR, ID_VALUE, '1, "ID");
    reg_read(BUILD_REG_ADDR, value);
    $display("%s: BUILD reads %h", test_name, value);
    err_check(value[7:0] == 8'(NUM_TRACKERS),
              $sformatf("BUILD.TRACKERS %0d, expected %0d", value[7:0], NUM_TRACKERS));
    err_check(value[19:8] == 12'(SLC_SETS),
              $sformatf("BUILD.SLC_SETS %0d, expected %0d", value[19:8], SLC_SETS));
    err_check(value[31:20] == '0, $sformatf("BUILD reserved bits %h", value[31:20]));

    // Registers with only RO fields refuse writes and keep their value
    u_apb.write(ID_REG_ADDR, 32'hFFFF_FFFF, 4'hF, 1'b1);
    @(posedge clk);
    u_apb.write(BUILD_REG_ADDR, 32'h0, 4'hF, 1'b1);
    @(posedge clk);
    reg_expect(ID_REG_ADDR, ID_VALUE, '1, "ID after a refused write");
    reg_expect(BUILD_REG_ADDR, value, '1, "BUILD after a refused write");
  endtask

  // ---------------------------------------------------------------------------
  // APB rules: unlisted addresses, strobes, reserved bits
  // ---------------------------------------------------------------------------

  task automatic reg_access_rules();
    logic [31:0] value;
    u_apb.read(UNLISTED_ADDR, value, 1'b1);
    err_check(value == 32'h0, $sformatf("failed read of %h returned %h", UNLISTED_ADDR, value));
    u_apb.read(MISALIGNED_ADDR, value, 1'b1);
    err_check(value == 32'h0, $sformatf("failed read of %h returned %h", MISALIGNED_ADDR, value));
    u_apb.write(MISALIGNED_ADDR, 32'h0, 4'hF, 1'b1);
    @(posedge clk);
    reg_expect(CTRL_REG_ADDR, CTRL_RESET, '1, "CTRL after a misaligned write");

    // Unstrobed bytes keep their value
    u_apb.write(QOS_RESERVE_ADDR, 32'h1122_3344, 4'b0100);
    @(posedge clk);
    reg_expect(QOS_RESERVE_ADDR, 32'h0422_0202, '1, "QOS_RESERVE after a byte 2 write");
    u_apb.write(CTRL_REG_ADDR, 32'h0, 4'b0000);
    @(posedge clk);
    reg_expect(CTRL_REG_ADDR, CTRL_RESET, '1, "CTRL after a write with no strobe");
    err_write(QOS_RESERVE_ADDR, QOS_RESERVE_RESET);

    // Reserved bits read as zero
    err_write(CTRL_REG_ADDR, 32'hFFFF_FFFF);
    reg_expect(CTRL_REG_ADDR, CTRL_RESET, '1, "CTRL after writing every bit");
    err_write(RETRY_AGE_ADDR, 32'hFFFF_FFFF);
    reg_expect(RETRY_AGE_ADDR, RETRY_AGE_MAX, '1, "RETRY_AGE after writing every bit");
    err_write(RETRY_AGE_ADDR, RETRY_AGE_RESET);
  endtask

  // ---------------------------------------------------------------------------
  // ERR_STATUS, ERR_ADDR_LO and _HI, ERR_SRC_NODE
  // ---------------------------------------------------------------------------

  // The first error is held with a line address above bit 31, a second one
  // only sets OVERFLOW, and VALID is cleared only through a strobed byte 0.
  task automatic reg_err_record();
    line_addr_t  first;
    line_addr_t  second;
    line_addr_t  third;
    logic [31:0] value;
    first  = 42'h1_2345_6789;
    second = 42'h0_0000_4321;
    third  = 42'h2_0000_0005;
    err_expect_clear("before the record test");

    dev_req_q.push_back(reg_device_request(first, 8'h51));
    wait_quiet(5000);
    reg_read(ERR_STATUS_ADDR, value);
    err_check(value[1:0] == 2'b01, $sformatf("one error: ERR_STATUS %h", value));
    dev_req_q.push_back(reg_device_request(second, 8'h52));
    wait_quiet(5000);
    reg_read(ERR_STATUS_ADDR, value);
    err_check(value[1:0] == 2'b11, $sformatf("second error: ERR_STATUS %h, OVERFLOW clear", value));

    // OVERFLOW is RO, and a W1C of VALID needs byte 0
    u_apb.write(ERR_STATUS_ADDR, 32'h2);
    @(posedge clk);
    u_apb.write(ERR_STATUS_ADDR, 32'h1, 4'b1110);
    @(posedge clk);
    u_apb.write(ERR_ADDR_LO_ADDR, 32'h0, 4'hF, 1'b1);
    @(posedge clk);
    u_apb.write(ERR_NODE_ADDR, 32'h0, 4'hF, 1'b1);
    @(posedge clk);
    reg_read(ERR_STATUS_ADDR, value);
    err_check(value[1:0] == 2'b11,
              $sformatf("writes without a strobed VALID changed ERR_STATUS to %h", value));
    err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, first, 1'b1, "first of two errors",
               int'(DEVICE_NODE));
    err_expect_clear("after clearing VALID");

    // A new error is captured again
    dev_req_q.push_back(reg_device_request(third, 8'h53));
    wait_quiet(5000);
    err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, third, 1'b0, "error after a clear",
               int'(DEVICE_NODE));
  endtask

  // ---------------------------------------------------------------------------
  // CE_COUNT and UE_COUNT
  // ---------------------------------------------------------------------------

  // A write replaces the count, each event adds one and the count stops at
  // 0xFFFF.
  task automatic reg_error_counts();
    line_addr_t  x;
    logic [31:0] value;
    err_write(CE_COUNT_ADDR, 32'h0000_FFFD);
    err_write(UE_COUNT_ADDR, 32'h0000_0010);
    for (int i = 0; i < 3; i++) begin
      reg_corrected_event(2 + i, x);
      err_expect(CODE_DATA_CE, SOURCE_SLC, x, 1'b0, "corrected error for the count", 0);
      reg_read(CE_COUNT_ADDR, value);
      err_check(value == ((i < 2) ? 32'hFFFE + 32'(i) : 32'hFFFF),
                $sformatf("CE_COUNT %h after %0d events from 0xFFFD", value, i + 1));
    end
    reg_expect(UE_COUNT_ADDR, 32'h10, '1, "UE_COUNT after corrected errors only");

    reg_uncorrectable_event(6, x);
    err_expect(CODE_DATA_UE, SOURCE_SLC, x, 1'b0, "uncorrectable error for the count", 0);
    reg_expect(UE_COUNT_ADDR, 32'h11, '1, "UE_COUNT after one event from 0x10");
    err_write(UE_COUNT_ADDR, 32'hFFFF);
    reg_uncorrectable_event(7, x);
    err_expect(CODE_DATA_UE, SOURCE_SLC, x, 1'b0, "uncorrectable error at the limit", 0);
    reg_expect(UE_COUNT_ADDR, 32'hFFFF, '1, "UE_COUNT at its limit");
    reg_expect(CE_COUNT_ADDR, 32'hFFFF, '1, "CE_COUNT after uncorrectable errors only");

    // Other errors are never counted
    reg_other_event(x);
    err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, x, 1'b0, "error of class other",
               int'(DEVICE_NODE));
    err_write(CE_COUNT_ADDR, 32'h0);
    err_write(UE_COUNT_ADDR, 32'h0);
    reg_other_event(x);
    err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, x, 1'b0, "second error of class other",
               int'(DEVICE_NODE));
    err_expect_counts(0, 0, "after errors of class other");
  endtask

  // ---------------------------------------------------------------------------
  // IRQ_ENABLE and IRQ_STATUS
  // ---------------------------------------------------------------------------

  // Each kind of event sets its status bit while its enable is clear, with
  // o_irq low. Its enable alone raises o_irq, the other enables do not, and
  // a W1C clears the bit only through a strobed byte 0.
  task automatic reg_irq_case(int kind, string what);
    line_addr_t  x;
    logic [31:0] bit_mask;
    logic [31:0] value;
    bit_mask = 32'h1 << kind;
    err_write(IRQ_ENABLE_ADDR, 32'h0);
    err_write(IRQ_STATUS_ADDR, 32'hF);
    reg_expect(IRQ_STATUS_ADDR, 32'h0, 32'hF, $sformatf("%s: status before the event", what));

    case (kind)
      IRQ_CE: begin
        reg_corrected_event(8, x);
        err_expect(CODE_DATA_CE, SOURCE_SLC, x, 1'b0, what, 0);
      end
      IRQ_UE: begin
        reg_uncorrectable_event(9, x);
        err_expect(CODE_DATA_UE, SOURCE_SLC, x, 1'b0, what, 0);
      end
      IRQ_OTHER: begin
        reg_other_event(x);
        err_expect(CODE_BAD_SOURCE, SOURCE_INGRESS, x, 1'b0, what, int'(DEVICE_NODE));
      end
      default: reg_maint_event();
    endcase

    reg_read(IRQ_STATUS_ADDR, value);
    err_check(value[3:0] == bit_mask[3:0],
              $sformatf("%s: IRQ_STATUS %h, expected %h", what, value, bit_mask));
    repeat (4) @(posedge clk);
    err_check(irq == 1'b0, $sformatf("%s: o_irq high with every enable clear", what));
    err_write(IRQ_ENABLE_ADDR, ~bit_mask & 32'hF);
    repeat (3) @(posedge clk);
    err_check(irq == 1'b0, $sformatf("%s: o_irq high with only the other enables set", what));
    err_write(IRQ_ENABLE_ADDR, bit_mask);
    repeat (2) @(posedge clk);
    err_check(irq == 1'b1, $sformatf("%s: o_irq low with its enable set", what));

    u_apb.write(IRQ_STATUS_ADDR, bit_mask, 4'b1110);
    repeat (3) @(posedge clk);
    err_check(irq == 1'b1, $sformatf("%s: status cleared by a write without byte 0", what));
    err_write(IRQ_STATUS_ADDR, bit_mask);
    repeat (2) @(posedge clk);
    err_check(irq == 1'b0, $sformatf("%s: o_irq high after the W1C", what));
    reg_expect(IRQ_STATUS_ADDR, 32'h0, 32'hF, $sformatf("%s: status after the W1C", what));
    err_write(IRQ_ENABLE_ADDR, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // PERF0..7
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [31:0] count        [PERF_COUNTERS];
    longint      requests_in;
    longint      retry_acks;
    longint      snoops_out;
    longint      reads_down;
    longint      writes_down;
  } reg_perf_snap_t;

  task automatic reg_perf_snap(output reg_perf_snap_t snap);
    wait_quiet(20000);
    repeat (10) @(posedge clk);
    snap.requests_in = reg_requests_in;
    snap.retry_acks  = reg_retry_acks;
    snap.snoops_out  = reg_snoops_out;
    snap.reads_down  = reg_reads_down;
    snap.writes_down = reg_writes_down;
    for (int n = 0; n < int'(PERF_COUNTERS); n++)
      u_apb.read(PERF_BASE_ADDR + 12'(4 * n), snap.count[n]);
  endtask

  // Counters 0, 1, 4, 6 and 7 must move by what the ports saw. Counters 2,
  // 3 and 5 are checked where the stimulus fixes them (-1 skips one).
  function automatic void reg_perf_compare(reg_perf_snap_t earlier, reg_perf_snap_t later,
                                           int hits, int misses, int victims, string what);
    longint expected [PERF_COUNTERS];
    expected[PERF_ACCEPTED]   = (later.requests_in - earlier.requests_in) -
                                (later.retry_acks - earlier.retry_acks);
    expected[PERF_RETRY_ACK]  = later.retry_acks - earlier.retry_acks;
    expected[PERF_SLC_HIT]    = hits;
    expected[PERF_SLC_MISS]   = misses;
    expected[PERF_SNOOP]      = later.snoops_out - earlier.snoops_out;
    expected[PERF_SF_VICTIM]  = victims;
    expected[PERF_DOWN_READ]  = later.reads_down - earlier.reads_down;
    expected[PERF_DOWN_WRITE] = later.writes_down - earlier.writes_down;
    for (int n = 0; n < int'(PERF_COUNTERS); n++) begin
      logic [31:0] moved;
      moved = later.count[n] - earlier.count[n];
      if (expected[n] < 0) continue;
      err_check(moved == 32'(expected[n]),
                $sformatf("%s: PERF%0d moved by %0d, expected %0d", what, n, moved, expected[n]));
    end
    $display("%s: %s: PERF moved by %0d %0d %0d %0d %0d %0d %0d %0d", test_name, what,
             later.count[0] - earlier.count[0], later.count[1] - earlier.count[1],
             later.count[2] - earlier.count[2], later.count[3] - earlier.count[3],
             later.count[4] - earlier.count[4], later.count[5] - earlier.count[5],
             later.count[6] - earlier.count[6], later.count[7] - earlier.count[7]);
  endfunction

  task automatic reg_perf_counters();
    reg_perf_snap_t earlier;
    reg_perf_snap_t later;
    line_addr_t     read_line;
    line_addr_t     write_line;
    line_addr_t     hit_line;
    int             victim_set;
    read_line  = reg_fresh_line();
    write_line = reg_fresh_line();
    hit_line   = reg_fresh_line();
    victim_set = 77;

    // Read miss by DMT, then a DCT snoop of its owner
    reg_perf_snap(earlier);
    run_wait(10, CMD_READ_SHARED, read_line);
    reg_perf_snap(later);
    err_check(later.reads_down - earlier.reads_down == 1, "read miss: no downstream read");
    reg_perf_compare(earlier, later, 0, 1, 0, "read miss");
    earlier = later;
    run_wait(11, CMD_READ_SHARED, read_line);
    reg_perf_snap(later);
    err_check(later.snoops_out - earlier.snoops_out >= 1, "read of an owned line: no snoop");
    reg_perf_compare(earlier, later, 0, 1, 0, "read of an owned line");

    // Full write through the slice to a line in no cache, then an SLC hit
    err_write(CTRL_REG_ADDR, 32'h3);
    reg_perf_snap(earlier);
    run_wait(12, CMD_WRITE_UNIQUE_FULL, write_line);
    reg_perf_snap(later);
    err_check(later.writes_down - earlier.writes_down == 1, "write: no downstream write");
    reg_perf_compare(earlier, later, 0, 1, 0, "write to an uncached line");
    err_write(CTRL_REG_ADDR, CTRL_RESET);
    make_slc_clean(13, hit_line);
    reg_perf_snap(earlier);
    run_wait(14, CMD_READ_SHARED, hit_line);
    reg_perf_snap(later);
    reg_perf_compare(earlier, later, 1, 0, 0, "SLC hit");

    // One SF victim: a set filled past its ways, one line per cluster
    earlier = later;
    for (int t = 0; t <= sf_ways; t++) run_wait(t % num_clusters, CMD_READ_SHARED,
                                               sf_line(victim_set, 2000 + t));
    reg_perf_snap(later);
    reg_perf_compare(earlier, later, -1, -1, 1, "SF set filled past its ways");

    // Saturation, so that requests are retried. The lines are held at the
    // subordinate, because on the full build the pool would otherwise free
    // trackers as fast as rx_req brings requests.
    earlier = later;
    for (int c = 0; c < num_clusters; c++)
      for (int i = 0; i < 8; i++) begin
        line_addr_t y;
        y = REG_BASE + 42'h3000 + line_addr_t'(c * 64 + i);
        u_sub.hold_line(y, 600);
        run(c, CMD_READ_SHARED, y, qos_t'((i % 4) << 2));
      end
    wait_quiet(60000);
    reg_perf_snap(later);
    err_check(later.retry_acks > earlier.retry_acks, "saturation: no RetryAck");
    reg_perf_compare(earlier, later, -1, -1, -1, "saturation");

    // A write replaces the count, and the count wraps at 2^32
    for (int n = 0; n < int'(PERF_COUNTERS); n++)
      err_write(PERF_BASE_ADDR + 12'(4 * n), 32'hFFFF_FFFF - 32'(n));
    reg_perf_snap(earlier);
    for (int n = 0; n < int'(PERF_COUNTERS); n++)
      err_check(earlier.count[n] == 32'hFFFF_FFFF - 32'(n),
                $sformatf("PERF%0d reads %h after the write", n, earlier.count[n]));
    run_wait(15, CMD_READ_SHARED, reg_fresh_line());
    reg_perf_snap(later);
    err_check(later.count[PERF_ACCEPTED] == 32'h0,
              $sformatf("PERF0 reads %h one request after 0xFFFFFFFF", later.count[PERF_ACCEPTED]));
    reg_perf_compare(earlier, later, 0, 1, 0, "read miss after the counters were written");
  endtask

  // ---------------------------------------------------------------------------
  // reg_fields_effect
  // ---------------------------------------------------------------------------

  task automatic test_reg_fields_effect();
    wait_first_credit();
    reg_id_build();
    reg_access_rules();
    reg_err_record();
    reg_error_counts();
    reg_irq_case(IRQ_CE, "IRQ CE");
    reg_irq_case(IRQ_UE, "IRQ UE");
    reg_irq_case(IRQ_OTHER, "IRQ OTHER");
    reg_irq_case(IRQ_MAINT_BIT, "IRQ MAINT");
    reg_perf_counters();
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // reg_perf_dwt: a DWT write is a downstream write
  // ---------------------------------------------------------------------------

  task automatic test_reg_perf_dwt();
    reg_perf_snap_t earlier;
    reg_perf_snap_t later;
    longint         dwt_before;
    wait_first_credit();
    reg_perf_snap(earlier);
    dwt_before = u_sub.dwt_writes;
    run_wait(12, CMD_WRITE_UNIQUE_FULL, reg_fresh_line());
    reg_perf_snap(later);
    err_check(u_sub.dwt_writes == dwt_before + 1, "the write did not use DWT");
    err_check(later.writes_down - earlier.writes_down == 1, "DWT write: no downstream write");
    reg_perf_compare(earlier, later, 0, 1, 0, "DWT write to an uncached line");
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // reg_qos_reserve
  // ---------------------------------------------------------------------------

  // One class is given every tracker that the floors of the other three
  // leave, and their fields are written zero. The shared part is then
  // empty, so a burst of extra requests of the next class is held to that
  // class's floor and exactly the excess is retried. With the reset values
  // the same burst fits in the shared part and nothing is retried.
  localparam int unsigned QOS_EXCESS    = 4;
  localparam int          QOS_HOLD      = 1500;

  task automatic reg_qos_burst(int qos_class, int tag_base, int expected_retries, string what);
    longint retries_before;
    int     count;
    count          = reserve_floor(qos_class) + int'(QOS_EXCESS);
    retries_before = u_cluster.retries_seen;
    for (int c = 0; c < count; c++) begin
      line_addr_t y;
      y = REG_BASE + 42'h1000 + line_addr_t'(tag_base + c);
      u_sub.hold_line(y, QOS_HOLD);
      run(c % num_clusters, CMD_READ_SHARED, y, qos_t'(qos_class << 2));
    end
    wait_quiet(40000);
    $display("%s: %s: %0d requests of class %0d, %0d retried", test_name, what, count, qos_class,
             u_cluster.retries_seen - retries_before);
    err_check(u_cluster.retries_seen - retries_before == longint'(expected_retries),
              $sformatf("%s: %0d of %0d class %0d requests retried, expected %0d", what,
                        u_cluster.retries_seen - retries_before, count, qos_class,
                        expected_retries));
  endtask

  task automatic test_reg_qos_reserve();
    int pool;
    pool = int'(INGRESS_POOL);
    wait_first_credit();
    reg_qos_burst(1, 0, 0, "reset reservations");
    for (int owner = 0; owner < 4; owner++) begin
      logic [31:0] value;
      int          others;
      int          burst_class;
      others = 0;
      for (int k = 0; k < 4; k++) if (k != owner) others += reserve_floor(k);
      value = 32'(pool - others) << (8 * owner);
      err_write(QOS_RESERVE_ADDR, value);
      reg_expect(QOS_RESERVE_ADDR, value, '1, "QOS_RESERVE");
      burst_class = (owner + 1) % 4;
      reg_qos_burst(burst_class, 100 * (owner + 1), int'(QOS_EXCESS),
                    $sformatf("CLASS%0d given %0d trackers", owner, pool - others));
    end
    err_write(QOS_RESERVE_ADDR, QOS_RESERVE_RESET);
    reg_qos_burst(2, 600, 0, "reset reservations again");
    read_back_all();
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // reg_retry_age
  // ---------------------------------------------------------------------------

  // The pool is filled at the floors, with class 2 in the shared part on
  // lines that finish first. A class-0 request is retried, then a class-1
  // request 300 cycles later. The first shared tracker that frees is granted
  // to class 1 while neither retry is aged, and to the older class-0 retry
  // once both are aged.
  localparam int AGE_FILL_SHORT = 900;
  localparam int AGE_FILL_LONG  = 3000;
  localparam int AGE_GAP        = 300;

  task automatic reg_age_round(int limit, int tag_base, logic older_first, string what);
    int     pool;
    int     index;
    int     older;
    int     younger;
    longint start;
    longint retries_before;
    pool    = int'(INGRESS_POOL);
    older   = 30;
    younger = 31;
    err_write(RETRY_AGE_ADDR, 32'(limit));
    reg_expect(RETRY_AGE_ADDR, 32'(limit), '1, "RETRY_AGE");
    reg_clear_grants();

    // Fill: every class to its floor, then class 2 over the shared part
    retries_before = u_cluster.retries_seen;
    index = 0;
    for (int k = 0; k < 4; k++) begin
      int count;
      count = reserve_floor(k);
      if (k == 2) count = pool - reserve_floor(0) - reserve_floor(1) - reserve_floor(3);
      for (int i = 0; i < count; i++) begin
        line_addr_t y;
        y = REG_BASE + 42'h2000 + line_addr_t'(tag_base + index);
        u_sub.hold_line(y, (k == 2) ? AGE_FILL_SHORT : AGE_FILL_LONG);
        run(index % 30, CMD_READ_SHARED, y, qos_t'(k << 2));
        index++;
      end
    end
    repeat (200) @(posedge clk);
    err_check(u_cluster.retries_seen == retries_before,
              $sformatf("%s: %0d fill requests retried", what, u_cluster.retries_seen - retries_before));
    start = cycle;
    run(older, CMD_READ_SHARED, REG_BASE + 42'h2000 + line_addr_t'(tag_base + index), 4'h0);
    repeat (AGE_GAP) @(posedge clk);
    run(younger, CMD_READ_SHARED, REG_BASE + 42'h2000 + line_addr_t'(tag_base + index + 1), 4'h4);
    wait_quiet(40000);

    $display("%s: %s: limit %0d, grants at %0d (class 0) and %0d (class 1) after the first retry",
             test_name, what, limit, reg_grant_cycle[older] - start,
             reg_grant_cycle[younger] - start);
    err_check(reg_grant_cycle[older] >= 0 && reg_grant_cycle[younger] >= 0,
              $sformatf("%s: a retry was never granted", what));
    err_check(reg_grant_cycle[older] - start < longint'(AGE_FILL_SHORT + 400),
              $sformatf("%s: the fill lasted past the class-2 lines", what));
    if (older_first)
      err_check(reg_grant_cycle[older] < reg_grant_cycle[younger],
                $sformatf("%s: aged class-0 retry granted after the class-1 retry", what));
    else
      err_check(reg_grant_cycle[younger] < reg_grant_cycle[older],
                $sformatf("%s: class-0 retry granted first while not aged", what));
  endtask

  task automatic test_reg_retry_age();
    wait_first_credit();
    err_write(QOS_RESERVE_ADDR, 32'h0);
    reg_age_round(int'(RETRY_AGE_MAX), 0, 1'b0, "limit above the wait");
    reg_age_round(100, 1000, 1'b1, "limit below the wait");
    err_write(RETRY_AGE_ADDR, RETRY_AGE_RESET);
    err_write(QOS_RESERVE_ADDR, QOS_RESERVE_RESET);
    read_back_all();
    err_finish();
  endtask

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  initial begin select_test("reg_fields_effect"); test_reg_fields_effect(); end
  initial begin select_test("reg_perf_dwt");      test_reg_perf_dwt();      end
  initial begin select_test("reg_qos_reserve");   test_reg_qos_reserve();   end
  initial begin select_test("reg_retry_age");     test_reg_retry_age();     end
