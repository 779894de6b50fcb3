// =============================================================================
// tb_th_dat_tx.sv : th_dat_tx against payload and link models
// =============================================================================

module tb_th_dat_tx #(
    parameter int unsigned REQUESTS = 12000
);
  import th_pkg::*;

  localparam int unsigned SOURCES = 2;
  localparam int unsigned SOURCE_TRK = 0;
  localparam int unsigned SOURCE_MEM = 1;
  localparam int unsigned BUFFER_LINES = 2 ** TRK_W;
  localparam int unsigned POOL_LINES = 2 ** WB_IDX_W;
  localparam int unsigned RATE_WINDOW = 600;
  localparam int unsigned WATCHDOG_CYCLES = 40 * REQUESTS + 20000;
  localparam node_id_t HOME_NID = 7'd37;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_dat_tx: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic         trk_valid;
  dat_hdr_t     trk_hdr;
  logic         trk_ready;
  logic         mem_valid;
  dat_hdr_t     mem_hdr;
  logic         mem_ready;
  logic         dbuf_rd_valid;
  trk_idx_t     dbuf_rd_trk;
  line_data_t   dbuf_rd_data;
  line_be_t     dbuf_rd_be;
  line_poison_t dbuf_rd_poison;
  logic         wb_rd_valid;
  wb_idx_t      wb_rd;
  line_data_t   wb_rd_data;
  line_poison_t wb_rd_poison;
  logic         sent_valid;
  logic         sent_mem;
  dat_hdr_t     sent_hdr;
  logic         flitv;
  dat_flit_t    flit;
  logic         lcrdv;

  th_dat_tx u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_home_nid      (HOME_NID),
      .i_trk_valid     (trk_valid),
      .i_trk_hdr       (trk_hdr),
      .o_trk_ready     (trk_ready),
      .i_mem_valid     (mem_valid),
      .i_mem_hdr       (mem_hdr),
      .o_mem_ready     (mem_ready),
      .o_dbuf_rd_valid (dbuf_rd_valid),
      .o_dbuf_rd_trk   (dbuf_rd_trk),
      .i_dbuf_rd_data  (dbuf_rd_data),
      .i_dbuf_rd_be    (dbuf_rd_be),
      .i_dbuf_rd_poison(dbuf_rd_poison),
      .o_wb_rd_valid   (wb_rd_valid),
      .o_wb_rd         (wb_rd),
      .i_wb_rd_data    (wb_rd_data),
      .i_wb_rd_poison  (wb_rd_poison),
      .o_sent_valid    (sent_valid),
      .o_sent_mem      (sent_mem),
      .o_sent_hdr      (sent_hdr),
      .o_tx_dat_flitv  (flitv),
      .o_tx_dat_flit   (flit),
      .i_tx_dat_lcrdv  (lcrdv)
  );

  // ---------------------------------------------------------------------------
  // Line buffer and write-back pool models
  // ---------------------------------------------------------------------------

  // Contents change at every falling edge, so a payload read at the wrong
  // cycle shows up as a data mismatch.
  line_data_t   buffer_data  [BUFFER_LINES];
  line_be_t     buffer_be    [BUFFER_LINES];
  line_poison_t buffer_poison[BUFFER_LINES];
  line_data_t   pool_data    [  POOL_LINES];
  line_poison_t pool_poison  [  POOL_LINES];

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  function automatic line_poison_t random_poison();
    line_poison_t poison;
    for (int w = 0; w < WORDS_PER_LINE; w++) poison[w] = ($urandom_range(7) == 0);
    return poison;
  endfunction

  task automatic rewrite_buffer(trk_idx_t line);
    buffer_data[line]   = random_line();
    buffer_be[line]     = ($urandom_range(1) == 1) ? line_be_t'('1) : {$urandom(), $urandom()};
    buffer_poison[line] = random_poison();
  endtask

  task automatic rewrite_pool(wb_idx_t entry);
    pool_data[entry]   = random_line();
    pool_poison[entry] = random_poison();
  endtask

  // Line buffer data two cycles after the request, pool data one cycle after
  line_data_t   buffer_stage_data;
  line_be_t     buffer_stage_be;
  line_poison_t buffer_stage_poison;
  bit           buffer_stage_valid;

  always @(posedge clk) begin
    if (buffer_stage_valid) begin
      dbuf_rd_data   <= buffer_stage_data;
      dbuf_rd_be     <= buffer_stage_be;
      dbuf_rd_poison <= buffer_stage_poison;
    end else begin
      dbuf_rd_data   <= random_line();
      dbuf_rd_be     <= {$urandom(), $urandom()};
      dbuf_rd_poison <= random_poison();
    end
    buffer_stage_valid <= dbuf_rd_valid;
    if (dbuf_rd_valid) begin
      buffer_stage_data   <= buffer_data[dbuf_rd_trk];
      buffer_stage_be     <= buffer_be[dbuf_rd_trk];
      buffer_stage_poison <= buffer_poison[dbuf_rd_trk];
    end
    if (wb_rd_valid) begin
      wb_rd_data   <= pool_data[wb_rd];
      wb_rd_poison <= pool_poison[wb_rd];
    end else begin
      wb_rd_data   <= random_line();
      wb_rd_poison <= random_poison();
    end
  end

  // ---------------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------------

  // Each header carries its serial number in txn_id and dbid, so order and
  // loss can be checked per source.
  int unsigned issued         [SOURCES];
  int unsigned received       [SOURCES];
  int unsigned request_rate   [SOURCES];
  bit          presenting     [SOURCES];
  dat_hdr_t    presented      [SOURCES];
  int unsigned generate_limit;

  function automatic dat_hdr_t random_header(int unsigned source, int unsigned serial);
    dat_hdr_t hdr;
    hdr        = '0;
    hdr.tgt_id = node_id_t'($urandom_range(127));
    hdr.txn_id = txn_id_t'(serial);
    hdr.dbid   = txn_id_t'(serial >> TXN_W);
    hdr.opcode = dat_opcode_e'(source == SOURCE_TRK ? DAT_COMP_DATA : DAT_NON_COPY_BACK_WR_DATA);
    if ($urandom_range(3) == 0) hdr.opcode = dat_opcode_e'($urandom_range(15));
    hdr.resp_err      = resp_err_e'($urandom_range(3));
    hdr.resp          = resp_state_e'($urandom_range(7));
    hdr.home_nid      = node_id_t'($urandom_range(127));
    hdr.qos           = qos_t'($urandom_range(15));
    hdr.trk           = trk_idx_t'($urandom_range(BUFFER_LINES - 1));
    hdr.wb            = wb_idx_t'($urandom_range(POOL_LINES - 1));
    hdr.from_wb       = (source == SOURCE_MEM) && ($urandom_range(1) == 1);
    hdr.use_buffer_be = !hdr.from_wb && ($urandom_range(2) == 0);
    return hdr;
  endfunction

  // serial number as carried in a header
  function automatic int unsigned header_serial(txn_id_t txn_id, txn_id_t dbid);
    return {16'h0000, dbid, txn_id};
  endfunction

  // ---------------------------------------------------------------------------
  // Link receiver
  // ---------------------------------------------------------------------------

  // Credits with the DUT, flits held in the receive buffer, and freed slots
  // whose credit has not been returned yet always add up to the link credits.
  int unsigned credits_out;
  int unsigned buffered;
  int unsigned to_return;
  int unsigned drain_rate;
  int unsigned return_rate;

  task automatic link_reset();
    credits_out = 0;
    buffered    = 0;
    to_return   = LINK_TX_CREDITS;
  endtask

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned source;
    dat_hdr_t    hdr;
    dat_flit_t   flit;
  } expect_t;

  expect_t     header_expect             [$];
  expect_t     sent_expect               [$];
  expect_t     flit_expect               [$];
  int unsigned rate_flits;
  bit          rate_window;
  int unsigned handshakes_both_ready = 0;
  int unsigned credit_stalls = 0;
  int unsigned resets = 0;
  int unsigned pool_flits = 0;
  int unsigned partial_flits = 0;

  function automatic dat_flit_t expected_flit(dat_hdr_t hdr);
    dat_flit_t value;
    value.tgt_id   = hdr.tgt_id;
    value.src_id   = HOME_NID;
    value.txn_id   = hdr.txn_id;
    value.home_nid = hdr.home_nid;
    value.opcode   = hdr.opcode;
    value.resp_err = hdr.resp_err;
    value.resp     = hdr.resp;
    value.dbid     = hdr.dbid;
    value.qos      = hdr.qos;
    if (hdr.from_wb) begin
      value.poison = pool_poison[hdr.wb];
      value.be     = '1;
      value.data   = pool_data[hdr.wb];
    end else begin
      value.poison = buffer_poison[hdr.trk];
      value.be     = hdr.use_buffer_be ? buffer_be[hdr.trk] : '1;
      value.data   = buffer_data[hdr.trk];
    end
    return value;
  endfunction

  // Sampled at the rising edge, before the DUT updates
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        header_expect.delete();
        sent_expect.delete();
        flit_expect.delete();
        continue;
      end

      if (trk_valid && trk_ready && mem_valid && mem_ready)
        $fatal(1, "tb_th_dat_tx: both sources taken in one cycle");
      if (trk_valid && mem_valid && (trk_ready || mem_ready)) handshakes_both_ready++;
      if ((trk_valid || mem_valid) && !trk_ready && !mem_ready) credit_stalls++;

      // A flit granted in the last cycle is in the header stage
      while (header_expect.size() > 0) sent_expect.push_back(header_expect.pop_front());

      for (int unsigned s = 0; s < SOURCES; s++) begin
        bit taken;
        expect_t entry;
        taken = (s == SOURCE_TRK) ? (trk_valid && trk_ready) : (mem_valid && mem_ready);
        if (!taken) continue;
        entry.source = s;
        entry.hdr    = presented[s];
        entry.flit   = expected_flit(presented[s]);
        header_expect.push_back(entry);
        presenting[s] = 0;
      end

      if (sent_valid) begin
        expect_t entry;
        if (sent_expect.size() == 0) $fatal(1, "tb_th_dat_tx: o_sent_valid with nothing taken");
        entry = sent_expect.pop_front();
        if (sent_hdr != entry.hdr || sent_mem != (entry.source == SOURCE_MEM))
          $fatal(
              1,
              "tb_th_dat_tx: sent header %h (mem %b), expected %h from source %0d",
              sent_hdr,
              sent_mem,
              entry.hdr,
              entry.source
          );
        flit_expect.push_back(entry);
      end

      if (flitv) begin
        expect_t entry;
        int unsigned serial;
        if (flit_expect.size() == 0) $fatal(1, "tb_th_dat_tx: flit with nothing sent");
        if (credits_out == 0) $fatal(1, "tb_th_dat_tx: flit sent without a credit");
        entry = flit_expect.pop_front();
        if (flit != entry.flit)
          $fatal(
              1,
              "tb_th_dat_tx: flit from source %0d serial %0d\n  got      %h\n  expected %h",
              entry.source,
              header_serial(
                  entry.hdr.txn_id, entry.hdr.dbid
              ),
              flit,
              entry.flit
          );
        serial = header_serial(entry.hdr.txn_id, entry.hdr.dbid);
        if (serial != received[entry.source])
          $fatal(
              1,
              "tb_th_dat_tx: source %0d sent serial %0d, expected %0d",
              entry.source,
              serial,
              received[entry.source]
          );
        received[entry.source]++;
        if (entry.hdr.from_wb) pool_flits++;
        if (entry.hdr.use_buffer_be && flit.be != '1) partial_flits++;
        credits_out--;
        buffered++;
        if (rate_window) rate_flits++;
      end
      if (lcrdv) credits_out++;
    end

  // ---------------------------------------------------------------------------
  // Stimulus at the falling edge
  // ---------------------------------------------------------------------------

  task automatic drive_cycle();
    // requesters present a new header once the previous one is taken
    for (int unsigned s = 0; s < SOURCES; s++) begin
      if (!presenting[s] && issued[s] < generate_limit && $urandom_range(
              99
          ) < request_rate[s]) begin
        presented[s]  = random_header(s, issued[s]);
        presenting[s] = 1;
        issued[s]++;
      end
    end
    trk_valid = presenting[SOURCE_TRK];
    trk_hdr   = presenting[SOURCE_TRK] ? presented[SOURCE_TRK] : random_header(SOURCE_TRK, 0);
    mem_valid = presenting[SOURCE_MEM];
    mem_hdr   = presenting[SOURCE_MEM] ? presented[SOURCE_MEM] : random_header(SOURCE_MEM, 0);

    // payload sources keep changing
    for (int unsigned i = 0; i < 4; i++) begin
      rewrite_buffer(trk_idx_t'($urandom_range(BUFFER_LINES - 1)));
      rewrite_pool(wb_idx_t'($urandom_range(POOL_LINES - 1)));
    end

    // link receiver drains and returns credits, and is held while in reset
    lcrdv = 1'b0;
    if (!rst_n) return;
    if (credits_out + buffered + to_return != LINK_TX_CREDITS)
      $fatal(
          1,
          "tb_th_dat_tx: link credit books off (%0d + %0d + %0d)",
          credits_out,
          buffered,
          to_return
      );
    if (buffered > 0 && $urandom_range(99) < drain_rate) begin
      buffered--;
      to_return++;
    end
    if (to_return > 0 && $urandom_range(99) < return_rate) begin
      lcrdv = 1'b1;
      to_return--;
    end
  endtask

  task automatic run_cycles(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      @(negedge clk);
      drive_cycle();
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) begin
      @(negedge clk);
      drive_cycle();
    end
    // everything in flight is dropped, and each source starts a new serial
    for (int unsigned s = 0; s < SOURCES; s++) begin
      presenting[s] = 0;
      issued[s]     = 0;
      received[s]   = 0;
    end
    link_reset();
    @(negedge clk);
    rst_n = 1'b1;
    drive_cycle();
    resets++;
  endtask

  task automatic set_mode(int unsigned trk_rate, int unsigned mem_rate, int unsigned drain,
                          int unsigned give_back);
    request_rate[SOURCE_TRK] = trk_rate;
    request_rate[SOURCE_MEM] = mem_rate;
    drain_rate               = drain;
    return_rate              = give_back;
  endtask

  task automatic wait_drained();
    int unsigned waited;
    waited = 0;
    while (received[SOURCE_TRK] != issued[SOURCE_TRK] || received[SOURCE_MEM] != issued[SOURCE_MEM]
           || presenting[SOURCE_TRK] || presenting[SOURCE_MEM]) begin
      run_cycles(1);
      waited++;
      if (waited > 2000) $fatal(1, "tb_th_dat_tx: requests never drained");
    end
  endtask

  initial begin
    for (int unsigned line = 0; line < BUFFER_LINES; line++) rewrite_buffer(trk_idx_t'(line));
    for (int unsigned entry = 0; entry < POOL_LINES; entry++) rewrite_pool(wb_idx_t'(entry));
    for (int unsigned s = 0; s < SOURCES; s++) begin
      issued[s]     = 0;
      received[s]   = 0;
      presenting[s] = 0;
    end
    rate_window = 0;
    rate_flits  = 0;
    link_reset();
    set_mode(0, 0, 100, 100);
    generate_limit = REQUESTS;
    trk_valid      = 1'b0;
    mem_valid      = 1'b0;
    trk_hdr        = '0;
    mem_hdr        = '0;
    lcrdv          = 1'b0;
    rst_n          = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    resets++;

    // A request in the first cycle after reset waits for the first credit
    set_mode(100, 100, 100, 100);
    run_cycles(40);

    // Full rate with plentiful credits: one flit every cycle
    set_mode(100, 100, 100, 100);
    run_cycles(40);
    rate_window = 1;
    run_cycles(RATE_WINDOW);
    rate_window = 0;
    if (rate_flits != RATE_WINDOW)
      $fatal(
          1, "tb_th_dat_tx: %0d flits in %0d cycles with plentiful credits", rate_flits, RATE_WINDOW
      );

    // Random mixes of request rate and credit return
    for (int unsigned phase = 0; phase < 24; phase++) begin
      set_mode($urandom_range(100, 5), $urandom_range(100, 5), $urandom_range(100, 5),
               $urandom_range(100, 10));
      if (phase % 4 == 0) set_mode(100, 100, $urandom_range(20, 2), $urandom_range(40, 5));
      run_cycles(REQUESTS / 8);
      if (phase == 12) apply_reset();
    end

    // Finish every request
    set_mode(0, 0, 100, 100);
    wait_drained();
    run_cycles(20);

    if (sent_expect.size() != 0 || flit_expect.size() != 0)
      $fatal(
          1,
          "tb_th_dat_tx: %0d taken and %0d sent flits never arrived",
          sent_expect.size(),
          flit_expect.size()
      );
    if (received[SOURCE_TRK] < 100 || received[SOURCE_MEM] < 100 || handshakes_both_ready < 100
        || credit_stalls < 100 || pool_flits < 100 || partial_flits < 100 || resets < 2)
      $fatal(
          1,
          "tb_th_dat_tx: corners missed (trk %0d, mem %0d, contended %0d, %s",
          received[SOURCE_TRK],
          received[SOURCE_MEM],
          handshakes_both_ready,
          $sformatf(
              "credit stalls %0d, pool %0d, partial %0d, resets %0d)",
              credit_stalls,
              pool_flits,
              partial_flits,
              resets
          )
      );

    $display("tb_th_dat_tx: %0d tracker and %0d th_mem flits after the last reset, %0d/%0d %s",
             received[SOURCE_TRK], received[SOURCE_MEM], rate_flits, RATE_WINDOW,
             "flits per cycle at full rate");
    $display("PASS tb_th_dat_tx");
    $finish;
  end

endmodule
