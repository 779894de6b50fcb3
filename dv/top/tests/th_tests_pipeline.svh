// =============================================================================
// th_tests_pipeline.svh : tracker list cases of the pipeline model
// =============================================================================

// ---------------------------------------------------------------------------
// Port activity and tracker list probes
// ---------------------------------------------------------------------------

longint pipe_last_flit = 0;
bit     pipe_probe_on = 1'b0;
int     pipe_list_peak = 0;
int     pipe_rsv_peak = 0;
longint pipe_rsv_parked = 0;
int     pipe_retries = 0;

typedef struct {
  longint at;
  int     parked;
  int     reserved;
} pipe_step_t;

pipe_step_t pipe_steps[$];

always @(posedge clk) begin
  if (rst_n) begin
    rsp_flit_t a;
    a = rsp_flit_t'(tx_rsp_flit);
    if (rx_req_flitv || tx_req_flitv || tx_snp_flitv || rx_rsp_flitv || tx_rsp_flitv ||
          rx_dat_flitv || tx_dat_flitv)
      pipe_last_flit = cycle;
    if (pipe_probe_on && tx_rsp_flitv && a.opcode == RSP_RETRY_ACK) pipe_retries++;
  end
end

function automatic int pipe_list_count();
  return int'(u_dut.u_tracker.u_table.tracker_list_count);
endfunction

function automatic int pipe_reserved();
  return $countones(u_dut.u_tracker.u_table.rsv_valid_r);
endfunction

function automatic int pipe_busy();
  return $countones(u_dut.u_ingress.u_pool.busy_r);
endfunction

// Probes of the tracker list, read only to show which conditions were met
always @(negedge clk) begin
  if (rst_n && pipe_probe_on) begin
    if (pipe_list_count() > pipe_list_peak) pipe_list_peak = pipe_list_count();
    if (pipe_reserved() > pipe_rsv_peak) pipe_rsv_peak = pipe_reserved();
    if (pipe_list_count() > 0 && pipe_reserved() > 0) pipe_rsv_parked++;
    if (pipe_steps.size() == 0 || pipe_steps[$].parked != pipe_list_count() ||
          pipe_steps[$].reserved != pipe_reserved())
      pipe_steps.push_back('{at: cycle, parked: pipe_list_count(), reserved: pipe_reserved()});
  end
end

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------

function automatic int pipe_plusarg(string name, int fallback);
  int value;
  if (!$value$plusargs({name, "=%d"}, value)) value = fallback;
  return value;
endfunction

// Fill an SF set with lines that clusters keep
task automatic pipe_fill_sf(int set, int first_tag, int first_cluster);
  for (int t = 0; t < sf_ways; t++)
    run((first_cluster + t) % num_clusters, CMD_READ_SHARED, sf_line(set, first_tag + t));
  wait_quiet(20000);
  for (int t = 0; t < sf_ways; t++) begin
    presence_t listed;
    if (u_check.sf_way(sf_line(set, first_tag + t), listed) < 0)
      case_fail($sformatf("SF set %0d not full after its fill", set));
  end
endtask

function automatic void pipe_show_steps(longint from);
  foreach (pipe_steps[i])
  if (pipe_steps[i].at >= from)
    $display(
        "%s: cycle %0d: %0d passes parked on trackers, %0d trackers reserved",
        test_name,
        pipe_steps[i].at,
        pipe_steps[i].parked,
        pipe_steps[i].reserved
    );
endfunction

// Reads of lines in an SF set with free ways need no victim tracker, so
// each frees its request tracker to the head of the list. They are sent one
// at a time until no pass is parked on trackers. Returns how many were sent.
task automatic pipe_release(int set, int limit, output int sent);
  sent = 0;
  while (pipe_list_count() > 0 && sent < limit) begin
    longint start;
    run(0, CMD_READ_SHARED, sf_line(set, 1 + sent));
    sent++;
    start = cycle;
    forever begin
      @(posedge clk);
      if (u_cluster.idle(0)) break;
      if (cycle - start > 2000) case_fail($sformatf("release read %0d did not complete", sent));
    end
    repeat (20) @(posedge clk);
  end
endtask

// ---------------------------------------------------------------------------
// Reservation held behind a parked owner
// ---------------------------------------------------------------------------

localparam int PIPE_SET = 20;
localparam int PIPE_TAKER_SET = 30;
localparam int PIPE_WRITER = 30;
localparam int PIPE_OWNER = 31;
localparam int PIPE_FIRST_TAKER = 24;
localparam int PIPE_RELEASE_SET = 60;

// Line L is dirty in the SLC, least recently used in its full SLC set and
// absent from its full SF set. Takers into other full SF sets start the
// list of passes parked on trackers, and readers of L park behind them.
// A copy-back into L's SLC set then sends L to the write-back pool, and
// the owner's read of L waits behind that entry. Each reader woken with a
// reserved tracker finds L held and waits behind the owner with it. When
// the entry drains, the owner needs a victim tracker and parks behind the
// readers still parked. Every later free goes to a reader that keeps it,
// so the owner can be woken only when the trackers in flight outnumber
// the readers.
task automatic test_pipe_reserved_owner();
  int         takers;
  int         readers;
  int         taker_hold;
  int         wb_hold;
  int         snoop_delay;
  int         owner_gap;
  int         parked;
  int         wb_writes;
  int         stopped_open;
  int         stopped_parked;
  int         stopped_reserved;
  int         released;
  bit         stuck;
  longint     stopped_flit;
  line_addr_t line;
  line_addr_t writer_line;
  line_addr_t taken            [$];
  longint     sent_at;
  longint     bound;
  logic       dirty;

  takers      = pipe_plusarg("PIPE_TAKERS", 3);
  readers     = pipe_plusarg("PIPE_READERS", 8);
  taker_hold  = pipe_plusarg("PIPE_TAKER_HOLD", 1500);
  wb_hold     = pipe_plusarg("PIPE_WB_HOLD", 200);
  snoop_delay = pipe_plusarg("PIPE_SNOOP_DELAY", 300);
  owner_gap   = pipe_plusarg("PIPE_OWNER_GAP", 3);
  if (readers > PIPE_FIRST_TAKER - 1 || takers > PIPE_WRITER - PIPE_FIRST_TAKER)
    case_fail($sformatf("%0d readers and %0d takers do not fit the clusters", readers, takers));
  line        = sf_line(PIPE_SET, 1);
  writer_line = slc_only_line(PIPE_SET, 50);
  wait_first_credit();

  // L dirty and least recently used in its SLC set
  make_slc_dirty(0, line);
  model_fill_slc(PIPE_SET, slc_ways_of() - 1, 10);
  run(PIPE_WRITER, CMD_READ_SHARED, writer_line);
  run(PIPE_WRITER, CMD_STORE, writer_line);
  wait_quiet(5000);
  if (u_check.slc_way(line, dirty) < 0 || !dirty) case_fail("L is not dirty in the SLC");

  // full SF sets
  pipe_fill_sf(PIPE_SET, 100, 1);
  for (int i = 0; i < takers; i++) begin
    pipe_fill_sf(PIPE_TAKER_SET + i, 100, 1 + 7 * (i + 1));
    taken.push_back(sf_line(PIPE_TAKER_SET + i, 200));
  end
  if (u_check.slc_way(line, dirty) < 0) case_fail("L left the SLC during the fills");

  // takers, then readers of L
  u_sub.record_arrivals(1'b1);
  u_mesh_snp.delay_min = snoop_delay;
  u_mesh_snp.delay_max = snoop_delay + 100;
  foreach (taken[i]) u_sub.hold_line(taken[i], taker_hold);
  pipe_probe_on = 1'b1;
  foreach (taken[i]) run(PIPE_FIRST_TAKER + i, CMD_READ_SHARED, taken[i]);
  repeat (8) @(posedge clk);
  for (int r = 0; r < readers; r++) run(1 + r, CMD_READ_SHARED, line, 4'hC);
  repeat (20 + 6 * readers) @(posedge clk);
  parked = pipe_list_count();
  $display("%s: %0d passes parked on trackers after %0d takers and %0d readers of L", test_name,
           parked, takers, readers);
  if (parked < readers)
    case_fail($sformatf("%0d passes parked, fewer than the %0d readers of L", parked, readers));

  // write-back of L with the owner's read behind it
  u_sub.hold_line(line, wb_hold);
  run(PIPE_WRITER, CMD_WRITE_BACK_FULL, writer_line, 4'h4);
  if (owner_gap > 0) model_delay(PIPE_OWNER, owner_gap);
  run(PIPE_OWNER, CMD_READ_SHARED, line, 4'h4);
  sent_at = cycle;

  // Each pass parked on trackers waits for at most one back-invalidation of
  // every pass ahead of it, and none takes longer than its snoops plus 300.
  bound   = longint'(taker_hold + wb_hold) +
        longint'(takers + readers + 2) * longint'(snoop_delay + 300);
  $display("%s: every request must complete within %0d cycles of cycle %0d", test_name, bound,
           sent_at);

  stuck = 1'b0;
  while (!quiet() && !stuck) begin
    @(posedge clk);
    stuck = cycle - sent_at > bound;
  end
  wb_writes = u_sub.arrivals_of(line, REQ_WRITE_NO_SNP_FULL, 0, -1);
  $display(
      "%s: %0d writes of L reached the subordinate, at most %0d passes parked, at most %0d trackers reserved, %0d cycles with both",
      test_name, wb_writes, pipe_list_peak, pipe_rsv_peak, pipe_rsv_parked);
  if (wb_writes == 0) case_fail("L never went to the write-back pool");
  if (pipe_retries != 0) case_fail($sformatf("%0d RetryAcks", pipe_retries));
  u_mesh_snp.delay_min = 2;
  u_mesh_snp.delay_max = 4;

  // stopped slice, woken by other traffic
  if (stuck) begin
    stopped_open     = u_cluster.open_requests();
    stopped_flit     = pipe_last_flit;
    stopped_parked   = pipe_list_count();
    stopped_reserved = pipe_reserved();
    $display(
        "%s: %0d requests open %0d cycles after the last request, no flit at any slice port after cycle %0d",
        test_name, stopped_open, cycle - sent_at, stopped_flit);
    $display("%s: %0d passes parked on trackers, %0d trackers reserved, %0d trackers busy",
             test_name, stopped_parked, stopped_reserved, pipe_busy());
    pipe_show_steps(sent_at - 100);
    if (stopped_open != readers + 1 || stopped_parked == 0 || stopped_reserved == 0)
      case_fail("the slice stopped in another state than a parked owner with reserved waiters");
    pipe_release(PIPE_RELEASE_SET, readers + 4, released);
    wait_quiet(20000);
    $display("%s: the open requests completed after %0d reads of other lines", test_name, released);
  end else begin
    $display("%s: every request completed %0d cycles after the last request", test_name,
             cycle - sent_at);
  end
  pipe_probe_on = 1'b0;

  // outcome
  for (int r = 0; r < readers; r++)
    if (u_cluster.peek_state(1 + r, line) == CS_I)
      case_fail($sformatf("reader %0d of L left no copy", 1 + r));
  if (u_cluster.peek_state(PIPE_OWNER, line) == CS_I) case_fail("the owner's read left no copy");
  repeat (1000) @(posedge clk);
  park_expect_idle("after the reads of L");
  u_check.check_sf_superset();
  u_check.check_memory_image();
  if (!stuck) finish();
  finish_short("reserved_owner_hang", $sformatf(
               "%0d requests stopped with %0d passes parked and %0d trackers reserved, no flit after cycle %0d, %0d other reads to wake them",
               stopped_open,
               stopped_parked,
               stopped_reserved,
               stopped_flit,
               released
               ));
endtask

initial begin
  select_test("pipe_reserved_owner");
  test_pipe_reserved_owner();
end
