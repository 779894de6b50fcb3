// =============================================================================
// tb_th_dbuf.sv : th_dbuf against a byte-level line model
// =============================================================================

module tb_th_dbuf #(
    parameter int unsigned NUM_TRACKERS = 32,
    parameter int unsigned CYCLES       = 30000,
    parameter int unsigned ROUNDS       = 2400
);
  import th_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 12 * ROUNDS + 1000;
  localparam int unsigned HOT_LINES = 4;
  localparam int unsigned MODEL_LINES = 2 ** TRK_W;
  localparam int unsigned LINE_IDX_W = $clog2(NUM_TRACKERS);
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned POISON_BIT = LINE_BITS;
  localparam int unsigned PARITY_BIT = LINE_BITS + LINE_BYTES;
  localparam int unsigned RECEIVE = 0;
  localparam int unsigned SLC = 1;

  typedef enum int {
    SOURCE_NONE,
    SOURCE_RECEIVE,
    SOURCE_SLC,
    SOURCE_ZERO
  } source_e;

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
  logic         [             1:0] err_valid;
  trk_idx_t     [             1:0] err_trk;
  logic         [NUM_TRACKERS-1:0] alloc;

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
      .o_full       (full),
      .o_err_valid  (err_valid),
      .o_err_trk    (err_trk),
      .i_alloc      (alloc)
  );

  // ---------------------------------------------------------------------------
  // RAM access for bit flips
  // ---------------------------------------------------------------------------

  // One flip request, served by the block that owns the addressed array
  int unsigned flip_copy;
  int unsigned flip_plane;
  int unsigned flip_row;
  int unsigned flip_bit;
  event        flip_now;
  int unsigned flips_done = 0;
  int unsigned macro_collisions;

`ifdef TH_ASAP7_MACROS
  // The wrapper tiles 32 rows from 32x46 register files and 128 rows from
  // 128x64 ones, one tile row deep.
  localparam int unsigned TILE_W = (NUM_TRACKERS == 32) ? 46 : 64;
  localparam int unsigned TILE_COLS = (PARITY_BIT + LINE_BYTES + TILE_W - 1) / TILE_W;

  if (NUM_TRACKERS != 32 && NUM_TRACKERS != 128) begin : g_bad_size
    $error("tb_th_dbuf: macro builds cover 32 and 128 lines only");
  end

  int unsigned tile_collisions[2][2][TILE_COLS];

  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar p = 0; p < 2; p++) begin : g_plane
      for (genvar t = 0; t < TILE_COLS; t++) begin : g_tile
        if (NUM_TRACKERS == 32) begin : g_32
          always @(flip_now) begin
            if (flip_copy == c && flip_plane == p && flip_bit / TILE_W == t) begin
              u_dut.g_copy[c].g_plane[p].u_ram.g_macro.g_row[0].g_col[t].g_32x46.u_macro.flip(
                  flip_row, flip_bit % TILE_W);
              flips_done++;
            end
          end
          assign tile_collisions[c][p][t] =
              u_dut.g_copy[c].g_plane[p].u_ram.g_macro.g_row[0].g_col[t].g_32x46.u_macro.collisions;
        end else begin : g_128
          always @(flip_now) begin
            if (flip_copy == c && flip_plane == p && flip_bit / TILE_W == t) begin
              u_dut.g_copy[c].g_plane[p].u_ram.g_macro.g_row[0].g_col[t].g_128x64.u_macro.flip(
                  flip_row, flip_bit % TILE_W);
              flips_done++;
            end
          end
          assign tile_collisions[c][p][t] =
              u_dut.g_copy[c].g_plane[p].u_ram.g_macro.g_row[0].g_col[t].g_128x64.u_macro.collisions;
        end
      end
    end
  end

  always_comb begin
    macro_collisions = 0;
    for (int c = 0; c < 2; c++)
    for (int p = 0; p < 2; p++)
    for (int t = 0; t < TILE_COLS; t++) macro_collisions += tile_collisions[c][p][t];
  end
`else
  for (genvar c = 0; c < 2; c++) begin : g_copy
    for (genvar p = 0; p < 2; p++) begin : g_plane
      always @(flip_now) begin
        if (flip_copy == c && flip_plane == p) begin
          u_dut.g_copy[c].g_plane[p].u_ram.mem[flip_row][flip_bit] =
              ~u_dut.g_copy[c].g_plane[p].u_ram.mem[flip_row][flip_bit];
          flips_done++;
        end
      end
    end
  end

  assign macro_collisions = 0;
`endif

  // ---------------------------------------------------------------------------
  // Byte model
  // ---------------------------------------------------------------------------

  // Indexed by the whole tracker index, lines past NUM_TRACKERS stay unused.
  // A byte remembers the plane of the port that wrote it, and a flipped
  // array bit marks the byte in that copy and plane until the byte is
  // written again.
  logic        [7:0] model_data   [MODEL_LINES] [ LINE_BYTES];
  bit                model_valid  [MODEL_LINES] [ LINE_BYTES];
  rank_e             model_rank   [MODEL_LINES] [ LINE_BYTES];
  bit                model_poison [MODEL_LINES] [ LINE_BYTES];
  int unsigned       model_plane  [MODEL_LINES] [ LINE_BYTES];
  bit                model_zero   [MODEL_LINES] [ LINE_BYTES];
  bit                model_corrupt[          2] [          2] [MODEL_LINES][LINE_BYTES];
  source_e           model_source [MODEL_LINES];
  bit                model_alloc  [MODEL_LINES];
  int                last_write   [          2] [MODEL_LINES];
  int                last_read    [          2] [MODEL_LINES];

  typedef struct {
    bit           valid;
    trk_idx_t     line;
    line_data_t   data;
    line_be_t     be;
    line_poison_t poison;
    line_be_t     check_bytes;
    bit           error;
  } read_expect_t;

  read_expect_t expect_a             [READ_LATENCY];
  read_expect_t expect_b             [READ_LATENCY];

  // corners the checks rely on
  int unsigned  same_line_pairs = 0;
  int unsigned  port2_wins = 0;
  int unsigned  tie_pairs = 0;
  int unsigned  blocked_bytes = 0;
  int unsigned  cancelled_writes = 0;
  int unsigned  poisoned_reads = 0;
  int unsigned  full_reads = 0;
  int unsigned  zero_fills = 0;
  int unsigned  zero_reads = 0;
  int unsigned  clears = 0;
  int unsigned  allocations = 0;
  int unsigned  reads_checked = 0;
  int unsigned  read_meets_write = 0;
  int unsigned  parity_reads = 0;
  int unsigned  double_errors = 0;
  int unsigned  resets = 0;
  int unsigned  order_rounds = 0;
  int unsigned  orders_seen          [          24];
  int           model_cycles = 0;

  task automatic model_clear_line(int t);
    for (int b = 0; b < LINE_BYTES; b++) begin
      model_valid[t][b]  = 0;
      model_rank[t][b]   = RANK_MEM;
      model_poison[t][b] = 0;
      model_zero[t][b]   = 0;
    end
    model_source[t] = SOURCE_NONE;
  endtask

  task automatic model_reset();
    for (int t = 0; t < MODEL_LINES; t++) begin
      model_clear_line(t);
      model_alloc[t]   = 0;
      last_write[0][t] = -10;
      last_write[1][t] = -10;
      last_read[0][t]  = -10;
      last_read[1][t]  = -10;
      for (int b = 0; b < LINE_BYTES; b++) begin
        model_plane[t][b] = RECEIVE;
        for (int c = 0; c < 2; c++) begin
          model_corrupt[c][RECEIVE][t][b] = 0;
          model_corrupt[c][SLC][t][b] = 0;
        end
      end
    end
    for (int i = 0; i < READ_LATENCY; i++) begin
      expect_a[i].valid = 0;
      expect_b[i].valid = 0;
    end
  endtask

  // A source takes a byte where it is empty or the source rank is not lower
  task automatic model_write(dbuf_wr_t source, int unsigned plane);
    trk_idx_t t;
    t = source.trk;
    if (source.be != '0) last_write[plane][t] = model_cycles;
    if (source.rank == RANK_REQ && source.be != '0)
      model_source[t] = (plane == RECEIVE) ? SOURCE_RECEIVE : SOURCE_SLC;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (!source.be[b]) continue;
      if (model_valid[t][b] && source.rank < model_rank[t][b]) begin
        blocked_bytes++;
        continue;
      end
      model_data[t][b] = source.data[b*8+:8];
      model_valid[t][b] = 1;
      model_rank[t][b] = source.rank;
      model_poison[t][b] = source.poison[b/8];
      model_plane[t][b] = plane;
      model_zero[t][b] = 0;
      model_corrupt[0][plane][t][b] = 0;
      model_corrupt[1][plane][t][b] = 0;
    end
  endtask

  function automatic read_expect_t model_read(int unsigned copy, trk_idx_t line);
    read_expect_t result;
    result.valid       = 1;
    result.line        = line;
    result.data        = '0;
    result.be          = '0;
    result.poison      = '0;
    result.check_bytes = '0;
    result.error       = 0;
    for (int b = 0; b < LINE_BYTES; b++) begin
      result.data[b*8+:8] = model_data[line][b];
      result.be[b]        = model_valid[line][b];
      if (!model_valid[line][b]) continue;
      if (model_zero[line][b]) begin
        result.data[b*8+:8]   = 8'h00;
        result.check_bytes[b] = 1'b1;
        continue;
      end
      if (model_poison[line][b]) result.poison[b/8] = 1'b1;
      if (model_corrupt[copy][model_plane[line][b]][line][b]) begin
        result.poison[b/8] = 1'b1;
        result.error       = 1;
      end else begin
        result.check_bytes[b] = 1'b1;
      end
    end
    return result;
  endfunction

  function automatic bit model_full(trk_idx_t line);
    for (int b = 0; b < LINE_BYTES; b++) if (!model_valid[line][b]) return 0;
    return 1;
  endfunction

  // One cycle: this cycle's clear, zero fill and writes, then the reads of
  // this cycle, which see all of them. Port 2 is applied first so that port
  // 1, with the same rule, wins a tie and loses to a higher rank.
  task automatic model_cycle();
    model_cycles++;
    for (int i = READ_LATENCY - 1; i > 0; i--) begin
      expect_a[i] = expect_a[i-1];
      expect_b[i] = expect_b[i-1];
    end

    for (int t = 0; t < NUM_TRACKERS; t++) begin
      if (alloc[t]) begin
        model_alloc[t] = 1;
        allocations++;
      end
    end
    if (clear_valid) begin
      clears++;
      model_clear_line(clear_trk);
      model_alloc[clear_trk] = 0;
    end
    if (zero_valid) begin
      zero_fills++;
      model_source[zero_trk] = SOURCE_ZERO;
      for (int b = 0; b < LINE_BYTES; b++) begin
        model_valid[zero_trk][b]  = 1;
        model_rank[zero_trk][b]   = RANK_REQ;
        model_poison[zero_trk][b] = 0;
        model_zero[zero_trk][b]   = 1;
      end
    end

    if (wr1_valid && wr2_valid && wr1.trk == wr2.trk && (wr1.be & wr2.be) != '0) begin
      same_line_pairs++;
      if (wr2.rank > wr1.rank) port2_wins++;
      if (wr2.rank == wr1.rank) tie_pairs++;
    end
    if (wr1_valid && wr1.be == '0) cancelled_writes++;
    if (wr2_valid) model_write(wr2, SLC);
    if (wr1_valid) model_write(wr1, RECEIVE);

    if ((rda_valid && ((wr1_valid && wr1.trk == rda_trk && wr1.be != '0) ||
                       (wr2_valid && wr2.trk == rda_trk && wr2.be != '0))) ||
        (rdb_valid && ((wr1_valid && wr1.trk == rdb_trk && wr1.be != '0) ||
                       (wr2_valid && wr2.trk == rdb_trk && wr2.be != '0))))
      read_meets_write++;

    expect_a[0].valid = 0;
    expect_b[0].valid = 0;
    if (rda_valid) begin
      expect_a[0] = model_read(0, rda_trk);
      last_read[0][rda_trk] = model_cycles;
    end
    if (rdb_valid) begin
      expect_b[0] = model_read(1, rdb_trk);
      last_read[1][rdb_trk] = model_cycles;
    end
  endtask

  task automatic check_read(string port, read_expect_t expected, line_data_t data, line_be_t be,
                            line_poison_t poison);
    if (!expected.valid) return;
    reads_checked++;
    if (be !== expected.be)
      $fatal(
          1, "tb_th_dbuf: read %s line %0d be %h, model %h", port, expected.line, be, expected.be
      );
    if (poison !== expected.poison)
      $fatal(
          1,
          "tb_th_dbuf: read %s line %0d poison %h, model %h",
          port,
          expected.line,
          poison,
          expected.poison
      );
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (!expected.be[b] && data[b*8+:8] !== 8'h00)
        $fatal(
            1,
            "tb_th_dbuf: read %s line %0d empty byte %0d is %h",
            port,
            expected.line,
            b,
            data[b*8+:8]
        );
      if (expected.check_bytes[b] && data[b*8+:8] !== expected.data[b*8+:8])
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
    if (expected.error) parity_reads++;
  endtask

  task automatic check_error();
    read_expect_t expected[2];
    logic [1:0] want;
    expected[0] = expect_a[READ_LATENCY-1];
    expected[1] = expect_b[READ_LATENCY-1];
    for (int port = 0; port < 2; port++) want[port] = expected[port].valid && expected[port].error;
    if (err_valid !== want) $fatal(1, "tb_th_dbuf: error outputs %b, model %b", err_valid, want);
    for (int port = 0; port < 2; port++) begin
      if (want[port] && err_trk[port] !== expected[port].line)
        $fatal(1, "tb_th_dbuf: error on read %0d names line %0d", port, err_trk[port]);
    end
    if (&want) double_errors++;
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
      end else begin
        check_read("A", expect_a[READ_LATENCY-1], rda_data, rda_be, rda_poison);
        check_read("B", expect_b[READ_LATENCY-1], rdb_data, rdb_be, rdb_poison);
        check_error();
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
    alloc       = '0;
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

  // Port 1 carries memory, snoop and requester data, port 2 SLC data and
  // atomic results. Memory data is always a whole line.
  function automatic dbuf_wr_t random_write(int unsigned port, trk_idx_t line);
    dbuf_wr_t source;
    source.trk    = line;
    source.be     = random_be();
    source.poison = random_poison();
    source.data   = random_line();
    if (port == 1) begin
      case ($urandom_range(
          2
      ))
        0: source.rank = RANK_MEM;
        1: source.rank = RANK_SNOOP;
        default: source.rank = RANK_REQ;
      endcase
    end else begin
      source.rank = ($urandom_range(1) == 0) ? RANK_SLC : RANK_REQ;
    end
    if (source.rank == RANK_MEM) source.be = '1;
    return source;
  endfunction

  // Requester bytes of a line come from one source only
  function automatic bit source_allowed(trk_idx_t line, source_e wanted);
    return model_source[line] == SOURCE_NONE || model_source[line] == wanted;
  endfunction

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

  // Flip one bit of a valid byte in one copy and plane, on a line whose last
  // write to that plane has already reached the array and which is not being
  // read from that copy in this cycle. A byte is flipped once, as a second
  // flip could restore it.
  task automatic random_flip();
    trk_idx_t    line;
    int unsigned byte_index;
    int unsigned which;
    line = pick_line();
    byte_index = $urandom_range(LINE_BYTES - 1);
    if (!model_valid[line][byte_index] || model_zero[line][byte_index]) return;
    flip_plane = model_plane[line][byte_index];
    if (last_write[flip_plane][line] >= model_cycles) return;
    flip_copy = $urandom_range(1);
    if (last_read[flip_copy][line] >= model_cycles) return;
    if (model_corrupt[flip_copy][flip_plane][line][byte_index]) return;
    flip_row = line;
    which = $urandom_range(9);
    flip_bit  = (which < 8) ? byte_index * 8 + which :
        (which == 8) ? POISON_BIT + byte_index : PARITY_BIT + byte_index;
    ->flip_now;
    model_corrupt[flip_copy][flip_plane][line][byte_index] = 1;
  endtask

  task automatic random_cycle_inputs();
    idle_inputs();
    wr1_valid = ($urandom_range(9) < 6);
    wr1       = random_write(1, pick_line());
    wr2_valid = ($urandom_range(9) < 5);
    wr2       = random_write(2, ($urandom_range(3) == 0) ? wr1.trk : pick_line());

    if ($urandom_range(24) == 0) begin
      clear_valid = 1'b1;
      clear_trk   = pick_line();
    end
    if ($urandom_range(49) == 0) begin
      zero_valid = 1'b1;
      zero_trk   = pick_line();
    end
    rda_valid = ($urandom_range(1) == 1);
    rda_trk   = ($urandom_range(3) == 0) ? wr1.trk : pick_line();
    rdb_valid = ($urandom_range(1) == 1);
    rdb_trk   = ($urandom_range(3) == 0) ? wr2.trk : pick_line();

    // allocation of free lines
    for (int t = 0; t < NUM_TRACKERS; t++)
      if (!model_alloc[t] && $urandom_range(3) == 0) alloc[t] = 1'b1;

    // the rules of the ports
    if (clear_valid && ((wr1_valid && wr1.trk == clear_trk) || (wr2_valid && wr2.trk == clear_trk)
                        || (zero_valid && zero_trk == clear_trk) || alloc[clear_trk]))
      clear_valid = 1'b0;
    if (zero_valid && ((wr1_valid && wr1.trk == zero_trk) || (wr2_valid && wr2.trk == zero_trk)
                       || !source_allowed(
            zero_trk, SOURCE_ZERO
        )))
      zero_valid = 1'b0;
    if (zero_valid && !(model_alloc[zero_trk] || alloc[zero_trk])) zero_valid = 1'b0;
    if (wr1.rank == RANK_REQ && !source_allowed(wr1.trk, SOURCE_RECEIVE)) wr1.rank = RANK_SNOOP;
    if (wr2.rank == RANK_REQ && !source_allowed(wr2.trk, SOURCE_SLC)) wr2.rank = RANK_SLC;
    if (wr1_valid && wr2_valid && wr1.trk == wr2.trk && wr1.rank == RANK_REQ &&
        wr2.rank == RANK_REQ)
      wr2.rank = RANK_SLC;
    if (!(model_alloc[wr1.trk] || alloc[wr1.trk])) wr1_valid = 1'b0;
    if (!(model_alloc[wr2.trk] || alloc[wr2.trk])) wr2_valid = 1'b0;
    if (clear_valid && (rda_trk == clear_trk || rdb_trk == clear_trk)) clear_valid = 1'b0;
    if (zero_valid && ((rda_valid && rda_trk == zero_trk) || (rdb_valid && rdb_trk == zero_trk)))
      zero_valid = 1'b0;

    if (rst_n && !$test$plusargs("NOFLIP") && $urandom_range(49) == 0) random_flip();
  endtask

  // ---------------------------------------------------------------------------
  // Arrival order rounds
  // ---------------------------------------------------------------------------

  // Memory, SLC, snoop and requester data land on one line in each of the
  // 24 orders in turn, one or two per cycle, some of them left out. The
  // requester source is write data, an atomic result or a zero fill. Each
  // byte must end with the highest-ranked source that enabled it, and a
  // read in the cycle of the last write must see it.
  task automatic order_round(int unsigned round);
    trk_idx_t     line;
    dbuf_wr_t     sources        [         $];
    int unsigned  ports          [         $];
    rank_e        order          [         4];
    int unsigned  permutation;
    int unsigned  remaining;
    int unsigned  requester_kind;
    line_data_t   want_data;
    line_be_t     want_be;
    line_poison_t want_poison;
    int           best_rank      [LINE_BYTES];
    bit           zero_fill;

    line = trk_idx_t'($urandom_range(NUM_TRACKERS - 1));

    idle_inputs();
    if (model_alloc[line]) begin
      clear_valid = 1'b1;
      clear_trk   = line;
      step();
      idle_inputs();
    end
    alloc[LINE_IDX_W'(line)] = 1'b1;
    step();

    // the order is the round number in base 4, 3, 2, 1
    permutation = round % 24;
    order = '{RANK_MEM, RANK_SLC, RANK_SNOOP, RANK_REQ};
    remaining = permutation;
    for (int i = 0; i < 3; i++) begin
      rank_e       swap;
      int unsigned pick;
      pick = i + remaining % (4 - i);
      remaining = remaining / (4 - i);
      swap = order[i];
      order[i] = order[pick];
      order[pick] = swap;
    end
    orders_seen[permutation]++;

    requester_kind = $urandom_range(2);
    zero_fill = 0;
    for (int i = 0; i < 4; i++) begin
      dbuf_wr_t    source;
      int unsigned port;
      if ($urandom_range(4) == 0) continue;
      source      = random_write(1, line);
      source.rank = order[i];
      port        = 1;
      case (order[i])
        RANK_MEM:   source.be = '1;
        RANK_SLC:   port = 2;
        RANK_SNOOP: if ((round / 24) % 2 == 0) source.be = '1;
        default: begin
          if (requester_kind == 1) port = 2;
          if (requester_kind == 2) zero_fill = 1;
        end
      endcase
      if (source.rank == RANK_REQ && zero_fill) begin
        source.be     = '1;
        source.data   = '0;
        source.poison = '0;
      end
      sources.push_back(source);
      ports.push_back(zero_fill && source.rank == RANK_REQ ? 0 : port);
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

    // Port 0 stands for the zero fill, which goes alone
    while (sources.size() > 0) begin
      idle_inputs();
      for (int n = 0; n < 2 && sources.size() > 0; n++) begin
        int unsigned port;
        port = ports[0];
        if (n == 1 && (port == 0 || zero_valid || (port == 1 && wr1_valid) ||
                       (port == 2 && wr2_valid) || $urandom_range(
                1
            ) == 0))
          break;
        case (port)
          0: begin
            zero_valid = 1'b1;
            zero_trk   = line;
          end
          1: begin
            wr1_valid = 1'b1;
            wr1       = sources[0];
          end
          default: begin
            wr2_valid = 1'b1;
            wr2       = sources[0];
          end
        endcase
        void'(sources.pop_front());
        void'(ports.pop_front());
        if (port == 0) break;
      end
      if (sources.size() == 0 && !zero_valid) begin
        rda_valid = 1'b1;
        rda_trk   = line;
      end
      step();
    end

    idle_inputs();
    rda_valid = 1'b1;
    rda_trk   = line;
    rdb_valid = 1'b1;
    rdb_trk   = line;
    step();
    idle_inputs();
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

    for (int unsigned n = 0; n < ROUNDS; n++) order_round(n);

    idle_inputs();
    step();
    step();
    step();

    for (int i = 0; i < 24; i++)
    if (orders_seen[i] == 0) $fatal(1, "tb_th_dbuf: arrival order %0d never run", i);

    if (same_line_pairs < 100 || port2_wins < 20 || blocked_bytes < 1000 ||
        cancelled_writes < 100 || poisoned_reads < 100 || full_reads < 100 || zero_fills < 100 ||
        clears < 100 || resets < 2 || read_meets_write < 1000 || parity_reads < 50 ||
        flips_done < 100 || allocations < 100 || double_errors < 5)
      $fatal(
          1,
          "tb_th_dbuf: corners missed (pairs %0d, port 2 wins %0d, ties %0d, blocked %0d, %s",
          same_line_pairs,
          port2_wins,
          tie_pairs,
          blocked_bytes,
          $sformatf(
              "cancelled %0d, poisoned %0d, full %0d, zero %0d, clears %0d, resets %0d, %s",
              cancelled_writes,
              poisoned_reads,
              full_reads,
              zero_fills,
              clears,
              resets,
              $sformatf(
                  "meets %0d, parity reads %0d, flips %0d, allocations %0d, double errors %0d)",
                  read_meets_write,
                  parity_reads,
                  flips_done,
                  allocations,
                  double_errors
              )
          )
      );
`ifdef TH_ASAP7_MACROS
    if (macro_collisions < 1000)
      $fatal(1, "tb_th_dbuf: only %0d same-row collisions in the macro models", macro_collisions);
`endif

    $display("tb_th_dbuf: %0d lines, %0d reads checked, %0d order rounds, %0d same-line pairs",
             NUM_TRACKERS, reads_checked, order_rounds, same_line_pairs);
    $display("tb_th_dbuf: %0d reads met a write, %0d macro collisions, %0d flips, %0d parity reads",
             read_meets_write, macro_collisions, flips_done, parity_reads);
    $display("tb_th_dbuf: %0d cycles with a parity error on both reads", double_errors);
    $display("PASS tb_th_dbuf");
    $finish;
  end

endmodule
