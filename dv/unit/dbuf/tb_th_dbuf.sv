// =============================================================================
// tb_th_dbuf.sv : th_dbuf against a byte-level line model
// =============================================================================

module tb_th_dbuf #(
    parameter int unsigned NUM_TRACKERS = 32,
    parameter int unsigned CYCLES       = 30000,
    parameter int unsigned ROUNDS       = 3000
);
  import th_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 12 * ROUNDS + 1000;
  localparam int unsigned HOT_LINES = 4;
  localparam int unsigned MODEL_LINES = 2 ** TRK_W;
  localparam int unsigned LINE_IDX_W = $clog2(NUM_TRACKERS);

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
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_th_dbuf: watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                            clear_valid;
  trk_idx_t                        clear_trk;
  logic                            zero_valid;
  trk_idx_t                        zero_trk;
  logic                            wr1_valid;
  dbuf_wr_t                        wr1;
  logic                            wr2_valid;
  dbuf_wr_t                        wr2;
  logic                            rda_valid;
  trk_idx_t                        rda_trk;
  line_data_t                      rda_data;
  line_be_t                        rda_be;
  line_poison_t                    rda_poison;
  logic                            rdb_valid;
  trk_idx_t                        rdb_trk;
  line_data_t                      rdb_data;
  line_be_t                        rdb_be;
  line_poison_t                    rdb_poison;
  logic         [NUM_TRACKERS-1:0] full;

  th_dbuf #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_clear_valid(clear_valid),
      .i_clear_trk  (clear_trk),
      .i_zero_valid (zero_valid),
      .i_zero_trk   (zero_trk),
      .i_wr1_valid  (wr1_valid),
      .i_wr1        (wr1),
      .i_wr2_valid  (wr2_valid),
      .i_wr2        (wr2),
      .i_rda_valid  (rda_valid),
      .i_rda_trk    (rda_trk),
      .o_rda_data   (rda_data),
      .o_rda_be     (rda_be),
      .o_rda_poison (rda_poison),
      .i_rdb_valid  (rdb_valid),
      .i_rdb_trk    (rdb_trk),
      .o_rdb_data   (rdb_data),
      .o_rdb_be     (rdb_be),
      .o_rdb_poison (rdb_poison),
      .o_full       (full)
  );

  // ---------------------------------------------------------------------------
  // Byte model
  // ---------------------------------------------------------------------------

  // indexed by the whole tracker index, lines past NUM_TRACKERS stay unused
  logic  [7:0] model_data  [MODEL_LINES][LINE_BYTES];
  bit          model_valid [MODEL_LINES][LINE_BYTES];
  rank_e       model_rank  [MODEL_LINES][LINE_BYTES];
  bit          model_poison[MODEL_LINES][LINE_BYTES];

  // Expected read results, captured when the read is issued
  typedef struct {
    bit           valid;
    trk_idx_t     line;
    line_data_t   data;
    line_be_t     be;
    line_poison_t poison;
  } read_expect_t;

  read_expect_t expect_a;
  read_expect_t expect_b;

  // coverage of the corners the checks rely on
  int unsigned  same_line_pairs = 0;
  int unsigned  port2_wins = 0;
  int unsigned  tie_pairs = 0;
  int unsigned  blocked_bytes = 0;
  int unsigned  cancelled_writes = 0;
  int unsigned  poisoned_reads = 0;
  int unsigned  full_reads = 0;
  int unsigned  zero_fills = 0;
  int unsigned  clears = 0;
  int unsigned  reads_checked = 0;
  int unsigned  resets = 0;
  int unsigned  order_rounds = 0;

  task automatic model_reset();
    for (int t = 0; t < MODEL_LINES; t++) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        model_valid[t][b]  = 0;
        model_rank[t][b]   = RANK_MEM;
        model_poison[t][b] = 0;
      end
    end
  endtask

  // A source writes a byte where it is empty or the source rank is not lower
  task automatic model_write(dbuf_wr_t source);
    trk_idx_t t;
    t = source.trk;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (!source.be[b]) continue;
      if (model_valid[t][b] && source.rank < model_rank[t][b]) begin
        blocked_bytes++;
        continue;
      end
      model_data[t][b]   = source.data[b*8+:8];
      model_valid[t][b]  = 1;
      model_rank[t][b]   = source.rank;
      model_poison[t][b] = source.poison[b/8];
    end
  endtask

  function automatic read_expect_t model_read(trk_idx_t line);
    read_expect_t result;
    result.valid  = 1;
    result.line   = line;
    result.data   = '0;
    result.be     = '0;
    result.poison = '0;
    for (int b = 0; b < LINE_BYTES; b++) begin
      result.data[b*8+:8] = model_data[line][b];
      result.be[b]        = model_valid[line][b];
      if (model_poison[line][b]) result.poison[b/8] = 1'b1;
    end
    return result;
  endfunction

  function automatic bit model_full(trk_idx_t line);
    for (int b = 0; b < LINE_BYTES; b++) if (!model_valid[line][b]) return 0;
    return 1;
  endfunction

  // One cycle: expectations from the state before the edge, then the model
  // takes this cycle's writes. Port 2 is applied first so that port 1, with
  // the same rule, wins a tie and loses to a higher rank.
  task automatic model_cycle();
    expect_a.valid = 0;
    expect_b.valid = 0;
    if (rda_valid) expect_a = model_read(rda_trk);
    if (rdb_valid) expect_b = model_read(rdb_trk);

    if (clear_valid) begin
      clears++;
      for (int b = 0; b < LINE_BYTES; b++) begin
        model_valid[clear_trk][b]  = 0;
        model_rank[clear_trk][b]   = RANK_MEM;
        model_poison[clear_trk][b] = 0;
      end
    end
    if (zero_valid) begin
      zero_fills++;
      for (int b = 0; b < LINE_BYTES; b++) begin
        model_data[zero_trk][b]   = 8'h00;
        model_valid[zero_trk][b]  = 1;
        model_rank[zero_trk][b]   = RANK_REQ;
        model_poison[zero_trk][b] = 0;
      end
    end

    if (wr1_valid && wr2_valid && wr1.trk == wr2.trk && (wr1.be & wr2.be) != '0) begin
      same_line_pairs++;
      if (wr2.rank > wr1.rank) port2_wins++;
      if (wr2.rank == wr1.rank) tie_pairs++;
    end
    if (wr1_valid && wr1.be == '0) cancelled_writes++;
    if (wr2_valid && wr2.be == '0) cancelled_writes++;
    if (wr2_valid) model_write(wr2);
    if (wr1_valid) model_write(wr1);
  endtask

  task automatic check_read(string port, read_expect_t expected, line_data_t data, line_be_t be,
                            line_poison_t poison);
    if (!expected.valid) return;
    reads_checked++;
    if (be != expected.be)
      $fatal(
          1, "tb_th_dbuf: read %s line %0d be %h, model %h", port, expected.line, be, expected.be
      );
    if (poison != expected.poison)
      $fatal(
          1,
          "tb_th_dbuf: read %s line %0d poison %h, model %h",
          port,
          expected.line,
          poison,
          expected.poison
      );
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (expected.be[b] && data[b*8+:8] !== expected.data[b*8+:8])
        $fatal(
            1,
            "tb_th_dbuf: read %s line %0d byte %0d is %h, model %h",
            port,
            expected.line,
            b,
            data[b*8+:8],
            expected.data[b*8+:8]
        );
    end
    if (expected.poison != '0) poisoned_reads++;
    if (&expected.be) full_reads++;
  endtask

  task automatic check_full();
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (full[t] !== model_full(trk_idx_t'(t)))
        $fatal(1, "tb_th_dbuf: o_full[%0d] is %b, model %b", t, full[t], model_full(trk_idx_t'(t)));
    end
  endtask

  // At each rising edge, and before the DUT updates, the outputs still show
  // the previous cycle: check them, then let the model take this cycle.
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        model_reset();
        expect_a.valid = 0;
        expect_b.valid = 0;
      end else begin
        check_read("A", expect_a, rda_data, rda_be, rda_poison);
        check_read("B", expect_b, rdb_data, rdb_be, rdb_poison);
        check_full();
        model_cycle();
      end
    end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  task automatic idle_inputs();
    clear_valid = 1'b0;
    clear_trk   = '0;
    zero_valid  = 1'b0;
    zero_trk    = '0;
    wr1_valid   = 1'b0;
    wr1         = '0;
    wr2_valid   = 1'b0;
    wr2         = '0;
    rda_valid   = 1'b0;
    rda_trk     = '0;
    rdb_valid   = 1'b0;
    rdb_trk     = '0;
  endtask

  function automatic trk_idx_t pick_line();
    if ($urandom_range(9) < 6) return trk_idx_t'($urandom_range(HOT_LINES - 1));
    return trk_idx_t'($urandom_range(NUM_TRACKERS - 1));
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < LINE_BITS / 32; w++) value[w*32+:32] = $urandom();
    return value;
  endfunction

  // full, random, one word, single byte, or none (a cancelled write)
  function automatic line_be_t random_be();
    line_be_t be;
    int unsigned kind;
    kind = $urandom_range(9);
    be   = '0;
    case (kind)
      0, 1, 2: be = '1;
      3, 4, 5: be = {$urandom(), $urandom()};
      6, 7: be[$urandom_range(WORDS_PER_LINE-1)*8+:8] = 8'($urandom());
      8: be[$urandom_range(LINE_BYTES-1)] = 1'b1;
      default: be = '0;
    endcase
    return be;
  endfunction

  function automatic line_poison_t random_poison();
    line_poison_t poison;
    for (int w = 0; w < WORDS_PER_LINE; w++) poison[w] = ($urandom_range(9) == 0);
    return poison;
  endfunction

  function automatic dbuf_wr_t random_write(trk_idx_t line);
    dbuf_wr_t source;
    source.trk    = line;
    source.rank   = rank_e'($urandom_range(3));
    source.be     = random_be();
    source.poison = random_poison();
    source.data   = random_line();
    return source;
  endfunction

  // Inputs change at the falling edge only.
  task automatic step();
    @(negedge clk);
  endtask

  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    // traffic keeps running through reset and must leave no trace
    for (int unsigned i = 0; i < length; i++) begin
      random_cycle_inputs();
      @(negedge clk);
    end
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic random_cycle_inputs();
    idle_inputs();
    wr1_valid = ($urandom_range(9) < 6);
    wr1       = random_write(pick_line());
    wr2_valid = ($urandom_range(9) < 5);
    wr2       = random_write(($urandom_range(3) == 0) ? wr1.trk : pick_line());

    if ($urandom_range(24) == 0) begin
      clear_valid = 1'b1;
      clear_trk   = pick_line();
    end
    if ($urandom_range(49) == 0) begin
      zero_valid = 1'b1;
      zero_trk   = pick_line();
    end
    // clear and zero fill never meet another operation on their line
    if (clear_valid && ((wr1_valid && wr1.trk == clear_trk) || (wr2_valid && wr2.trk == clear_trk)
                        || (zero_valid && zero_trk == clear_trk)))
      clear_valid = 1'b0;
    if (zero_valid && ((wr1_valid && wr1.trk == zero_trk) || (wr2_valid && wr2.trk == zero_trk)))
      zero_valid = 1'b0;

    rda_valid = ($urandom_range(1) == 1);
    rda_trk   = pick_line();
    rdb_valid = ($urandom_range(1) == 1);
    rdb_trk   = pick_line();
  endtask

  // ---------------------------------------------------------------------------
  // Order independence rounds
  // ---------------------------------------------------------------------------

  // Up to four sources of distinct rank land on one line in a random order,
  // one or two per cycle. Each byte must end with the highest-ranked source
  // that enabled it, whatever the order.
  task automatic order_round();
    trk_idx_t     line;
    dbuf_wr_t     sources     [         $];
    dbuf_wr_t     swap;
    line_data_t   want_data;
    line_be_t     want_be;
    line_poison_t want_poison;
    int           best_rank   [LINE_BYTES];
    int unsigned  pick;

    line = trk_idx_t'($urandom_range(NUM_TRACKERS - 1));

    idle_inputs();
    clear_valid = 1'b1;
    clear_trk   = line;
    step();

    for (int r = 0; r < 4; r++) begin
      if ($urandom_range(3) != 0) begin
        dbuf_wr_t source;
        source      = random_write(line);
        source.rank = rank_e'(r);
        sources.push_back(source);
      end
    end
    for (int i = sources.size() - 1; i > 0; i--) begin
      pick = $urandom_range(i);
      swap = sources[i];
      sources[i] = sources[pick];
      sources[pick] = swap;
    end

    want_data   = '0;
    want_be     = '0;
    want_poison = '0;
    for (int b = 0; b < LINE_BYTES; b++) best_rank[b] = -1;
    foreach (sources[i]) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        if (sources[i].be[b] && int'(sources[i].rank) > best_rank[b]) begin
          best_rank[b]      = int'(sources[i].rank);
          want_data[b*8+:8] = sources[i].data[b*8+:8];
          want_be[b]        = 1'b1;
        end
      end
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      foreach (sources[i]) begin
        if (int'(sources[i].rank) == best_rank[b] && sources[i].poison[b/8])
          want_poison[b/8] = 1'b1;
      end
    end

    while (sources.size() > 0) begin
      idle_inputs();
      if ($urandom_range(1) == 1) begin
        wr1_valid = 1'b1;
        wr1       = sources.pop_front();
        if (sources.size() > 0 && $urandom_range(1) == 1) begin
          wr2_valid = 1'b1;
          wr2       = sources.pop_front();
        end
      end else begin
        wr2_valid = 1'b1;
        wr2       = sources.pop_front();
        if (sources.size() > 0 && $urandom_range(1) == 1) begin
          wr1_valid = 1'b1;
          wr1       = sources.pop_front();
        end
      end
      step();
    end

    idle_inputs();
    rda_valid = 1'b1;
    rda_trk   = line;
    rdb_valid = 1'b1;
    rdb_trk   = line;
    step();
    if (rda_be !== want_be || rdb_be !== want_be)
      $fatal(
          1,
          "tb_th_dbuf: order round line %0d be %h / %h, expected %h",
          line,
          rda_be,
          rdb_be,
          want_be
      );
    if (rda_poison !== want_poison || rdb_poison !== want_poison)
      $fatal(
          1,
          "tb_th_dbuf: order round line %0d poison %h / %h, expected %h",
          line,
          rda_poison,
          rdb_poison,
          want_poison
      );
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (want_be[b] && (rda_data[b*8+:8] !== want_data[b*8+:8]
                         || rdb_data[b*8+:8] !== want_data[b*8+:8]))
        $fatal(
            1,
            "tb_th_dbuf: order round line %0d byte %0d is %h / %h, expected %h",
            line,
            b,
            rda_data[b*8+:8],
            rdb_data[b*8+:8],
            want_data[b*8+:8]
        );
    end
    if (full[LINE_IDX_W'(line)] !== (&want_be))
      $fatal(1, "tb_th_dbuf: order round line %0d o_full %b", line, full[LINE_IDX_W'(line)]);
    order_rounds++;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    resets++;

    for (int unsigned n = 0; n < CYCLES; n++) begin
      if (n == CYCLES / 2) apply_reset($urandom_range(3, 1));
      random_cycle_inputs();
      step();
    end

    for (int unsigned n = 0; n < ROUNDS; n++) order_round();

    idle_inputs();
    step();

    if (same_line_pairs < 100 || port2_wins < 20 || tie_pairs < 20 || blocked_bytes < 1000 ||
        cancelled_writes < 100 || poisoned_reads < 100 || full_reads < 100 || zero_fills < 100 ||
        clears < 100 || resets < 2)
      $fatal(
          1,
          "tb_th_dbuf: corners missed (pairs %0d, port 2 wins %0d, ties %0d, blocked %0d, %s",
          same_line_pairs,
          port2_wins,
          tie_pairs,
          blocked_bytes,
          $sformatf(
              "cancelled %0d, poisoned %0d, full %0d, zero %0d, clears %0d, resets %0d)",
              cancelled_writes,
              poisoned_reads,
              full_reads,
              zero_fills,
              clears,
              resets
          )
      );

    $display("tb_th_dbuf: %0d lines, %0d reads checked, %0d order rounds, %0d same-line pairs",
             NUM_TRACKERS, reads_checked, order_rounds, same_line_pairs);
    $display("PASS tb_th_dbuf");
    $finish;
  end

endmodule
