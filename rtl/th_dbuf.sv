// =============================================================================
// th_dbuf.sv : per-tracker line buffers on register-file macros
// =============================================================================

module th_dbuf
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // empty the line at release
    input logic     i_clear_valid,
    input trk_idx_t i_clear_trk,

    // zero fill at requester rank
    input logic     i_zero_valid,
    input trk_idx_t i_zero_trk,

    // write port 1: rx_dat (requester, snoop and memory data)
    input logic     i_wr1_valid,
    input dbuf_wr_t i_wr1,

    // write port 2: SLC read data or atomic result
    input logic     i_wr2_valid,
    input dbuf_wr_t i_wr2,

    // read port A (tx_dat), data two cycles after the request
    input  logic         i_rda_valid,
    input  trk_idx_t     i_rda_trk,
    output line_data_t   o_rda_data,
    output line_be_t     o_rda_be,
    output line_poison_t o_rda_poison,

    // read port B (SLC write data, atomic old line), same timing
    input  logic         i_rdb_valid,
    input  trk_idx_t     i_rdb_trk,
    output line_data_t   o_rdb_data,
    output line_be_t     o_rdb_be,
    output line_poison_t o_rdb_poison,

    // every byte of the line valid
    output logic [NUM_TRACKERS-1:0] o_full,

    // parity error per read port (0 read A, 1 read B), with the data it poisoned
    output logic     [1:0] o_err_valid,
    output trk_idx_t [1:0] o_err_trk,

    // lines allocated this cycle, for assertions only
    input logic [NUM_TRACKERS-1:0] i_alloc
);

  localparam int unsigned LINE_W = $clog2(NUM_TRACKERS);
  localparam int unsigned WORD_BYTES = WORD_BITS / 8;
  localparam int unsigned POISON_LANE = WORDS_PER_LINE;
  localparam int unsigned PARITY_LANE = WORDS_PER_LINE + 1;
  localparam int unsigned ROW_W = (WORDS_PER_LINE + 2) * WORD_BITS;
  localparam int unsigned PORTS = 2;
  localparam int unsigned PLANES = 2;
  localparam int unsigned PLANE_RECEIVE = 0;
  localparam int unsigned PLANE_SLC = 1;

  // Where the requester-rank bytes of a line came from
  typedef enum logic [1:0] {
    SOURCE_NONE    = 2'd0,
    SOURCE_RECEIVE = 2'd1,
    SOURCE_SLC     = 2'd2,
    SOURCE_ZERO    = 2'd3
  } source_e;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LINE_BYTES-1:0] bytes_t;
  typedef logic [NUM_TRACKERS-1:0] line_onehot_t;

  function automatic bytes_t rank_at_least(rank_e rank, bytes_t code_high_in, bytes_t code_low_in);
    bytes_t high;
    bytes_t low;
    high = {LINE_BYTES{rank[1]}};
    low  = {LINE_BYTES{rank[0]}};
    return (high & ~code_high_in) | (~(high ^ code_high_in) & (low | ~code_low_in));
  endfunction

  function automatic logic [LINE_BITS-1:0] spread_bytes(bytes_t bytes);
    logic [LINE_BITS-1:0] bits;
    for (int b = 0; b < LINE_BYTES; b++) bits[b*8+:8] = {8{bytes[b]}};
    return bits;
  endfunction

  function automatic bytes_t spread_words(line_poison_t words);
    bytes_t bytes;
    for (int b = 0; b < LINE_BYTES; b++) bytes[b] = words[b/WORD_BYTES];
    return bytes;
  endfunction

  // ---------------------------------------------------------------------------
  // Merge state
  // ---------------------------------------------------------------------------

  // Per byte a two-bit rank code, held as a high and a low plane per line
  bytes_t                     code_high[NUM_TRACKERS];
  bytes_t                     code_low [NUM_TRACKERS];
  logic    [NUM_TRACKERS-1:0] memory;
  source_e                    source   [NUM_TRACKERS];
  logic    [NUM_TRACKERS-1:0] full_r;

  assign o_full = full_r;

  // ---------------------------------------------------------------------------
  // W0: take masks and new codes
  // ---------------------------------------------------------------------------

  logic     [PORTS-1:0] wr_valid;
  dbuf_wr_t             wr            [PORTS];
  line_t                wr_line       [PORTS];
  bytes_t               stored_high   [PORTS];
  bytes_t               stored_low    [PORTS];
  logic     [PORTS-1:0] stored_memory;
  source_e              stored_source [PORTS];
  bytes_t               pass          [PORTS];
  bytes_t               take          [PORTS];
  logic                 same_line;
  logic                 port1_wins;

  assign wr_valid = {i_wr2_valid, i_wr1_valid};
  assign wr[0]    = i_wr1;
  assign wr[1]    = i_wr2;

  for (genvar p = 0; p < PORTS; p++) begin : g_select
    line_onehot_t onehot;
    bytes_t       select_high;
    bytes_t       select_low;
    logic         stored_zero;

    assign wr_line[p] = line_t'(wr[p].trk);
    assign onehot = line_onehot_t'(1) << wr_line[p];

    // The codes are selected by AND-OR on a one-hot line, which maps to far
    // fewer cells than a mux tree on the binary index.
    always_comb begin
      select_high = '0;
      select_low  = '0;
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        select_high = select_high | (code_high[t] & {LINE_BYTES{onehot[t]}});
        select_low  = select_low | (code_low[t] & {LINE_BYTES{onehot[t]}});
      end
    end

    // A zero-filled line stands for code 3 in every byte
    assign stored_source[p] = source[wr_line[p]];
    assign stored_zero = stored_source[p] == SOURCE_ZERO;
    assign stored_high[p] = select_high | {LINE_BYTES{stored_zero}};
    assign stored_low[p] = select_low | {LINE_BYTES{stored_zero}};
    assign stored_memory[p] = memory[wr_line[p]];
    assign pass[p] = {LINE_BYTES{wr_valid[p]}} & wr[p].be & rank_at_least(
        wr[p].rank, stored_high[p], stored_low[p]
    );
  end

  // On one line the higher rank takes a byte both ports pass, port 1 on a tie
  assign same_line  = &wr_valid && (wr_line[0] == wr_line[1]);
  assign port1_wins = wr[0].rank >= wr[1].rank;
  assign take[1]    = pass[1] & ~({LINE_BYTES{same_line && port1_wins}} & pass[0]);
  assign take[0]    = pass[0] & ~({LINE_BYTES{same_line}} & take[1]);

  // New state of each port's line, with the other port's bytes on a shared line
  bytes_t              new_high        [PORTS];
  bytes_t              new_low         [PORTS];
  logic    [PORTS-1:0] new_memory;
  source_e             new_source      [PORTS];
  logic    [PORTS-1:0] new_full;
  logic    [PORTS-1:0] memory_write;
  logic    [PORTS-1:0] requester_write;

  for (genvar p = 0; p < PORTS; p++) begin : g_new_state
    localparam int unsigned OTHER = 1 - p;
    bytes_t other_take;
    logic   other_memory;
    logic   other_requester;
    bytes_t stored_valid;
    bytes_t written;
    bytes_t other_written;

    assign memory_write[p] = wr_valid[p] && (wr[p].rank == RANK_MEM);
    assign requester_write[p] = wr_valid[p] && (wr[p].rank == RANK_REQ) && (wr[p].be != '0);

    assign other_take = same_line ? take[OTHER] : '0;
    assign other_memory = same_line && memory_write[OTHER];
    assign other_requester = same_line && requester_write[OTHER];

    assign new_high[p] = (stored_high[p] & ~(take[p] | other_take)) |
        (take[p] & {LINE_BYTES{wr[p].rank[1]}}) | (other_take & {LINE_BYTES{wr[OTHER].rank[1]}});
    assign new_low[p] = (stored_low[p] & ~(take[p] | other_take)) |
        (take[p] & {LINE_BYTES{wr[p].rank[0]}}) | (other_take & {LINE_BYTES{wr[OTHER].rank[0]}});
    assign new_memory[p] = stored_memory[p] || memory_write[p] || other_memory;

    always_comb begin
      new_source[p] = stored_source[p];
      if (requester_write[p]) new_source[p] = (p == 0) ? SOURCE_RECEIVE : SOURCE_SLC;
      else if (other_requester) new_source[p] = (OTHER == 0) ? SOURCE_RECEIVE : SOURCE_SLC;
    end

    // The full flag skips the take mask. A byte with its enable set at a rank
    // above memory is valid afterwards, whether it is taken or already holds
    // a higher rank, and memory data sets the flag by itself.
    assign stored_valid = stored_high[p] | stored_low[p];
    assign written = {LINE_BYTES{wr_valid[p] && (wr[p].rank != RANK_MEM)}} & wr[p].be;
    assign other_written = {LINE_BYTES{same_line && (wr[OTHER].rank != RANK_MEM)}} & wr[OTHER].be;
    assign new_full[p] = new_memory[p] || (&(stored_valid | written | other_written));
  end

  // ---------------------------------------------------------------------------
  // State update
  // ---------------------------------------------------------------------------

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_line
    localparam line_t LINE = line_t'(t);

    logic clear_hit;
    logic zero_hit;
    logic hit1;
    logic hit2;

    assign clear_hit = i_clear_valid && (line_t'(i_clear_trk) == LINE);
    assign zero_hit  = i_zero_valid && (line_t'(i_zero_trk) == LINE);
    assign hit1      = wr_valid[0] && (wr_line[0] == LINE);
    assign hit2      = wr_valid[1] && (wr_line[1] == LINE);

    bytes_t  code_high_r;
    bytes_t  code_low_r;
    logic    memory_r;
    source_e source_r;
    logic    code_keep;
    logic    code_take1;
    logic    code_take2;

    // Codes: reset and clear are folded into the select terms, which leaves
    // one AND-OR cell per code bit. A zero fill leaves the codes alone, since
    // the zero source stands for code 3 in every byte.
    assign code_keep  = i_rst_n && !clear_hit && !hit1 && !hit2;
    assign code_take1 = i_rst_n && hit1;
    assign code_take2 = i_rst_n && hit2 && !hit1;

    always_ff @(posedge i_clk) begin
      code_high_r <= (code_high_r & {LINE_BYTES{code_keep}}) |
          (new_high[0] & {LINE_BYTES{code_take1}}) | (new_high[1] & {LINE_BYTES{code_take2}});
      code_low_r <= (code_low_r & {LINE_BYTES{code_keep}}) |
          (new_low[0] & {LINE_BYTES{code_take1}}) | (new_low[1] & {LINE_BYTES{code_take2}});
    end

    // Line flags
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || clear_hit) begin
        memory_r  <= 1'b0;
        source_r  <= SOURCE_NONE;
        full_r[t] <= 1'b0;
      end else if (zero_hit) begin
        source_r  <= SOURCE_ZERO;
        full_r[t] <= 1'b1;
      end else if (hit1) begin
        memory_r  <= new_memory[0];
        source_r  <= new_source[0];
        full_r[t] <= new_full[0];
      end else if (hit2) begin
        memory_r  <= new_memory[1];
        source_r  <= new_source[1];
        full_r[t] <= new_full[1];
      end
    end

    assign code_high[t] = code_high_r;
    assign code_low[t]  = code_low_r;
    assign memory[t]    = memory_r;
    assign source[t]    = source_r;
  end

  // ---------------------------------------------------------------------------
  // W1: macro write, W2: bypass copy
  // ---------------------------------------------------------------------------

  logic       [PORTS-1:0] w1_valid_r;
  line_t                  w1_line_r  [PORTS];
  bytes_t                 w1_take_r  [PORTS];
  line_data_t             w1_data_r  [PORTS];
  bytes_t                 w1_poison_r[PORTS];
  logic       [ROW_W-1:0] w1_row     [PORTS];
  logic       [ROW_W-1:0] w1_mask    [PORTS];
  line_data_t             w2_data_r  [PORTS];
  bytes_t                 w2_poison_r[PORTS];

  for (genvar p = 0; p < PORTS; p++) begin : g_write
    bytes_t parity;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) w1_valid_r[p] <= 1'b0;
      else w1_valid_r[p] <= |take[p];
    end

    always_ff @(posedge i_clk) begin
      w1_line_r[p]   <= wr_line[p];
      w1_take_r[p]   <= take[p];
      w1_data_r[p]   <= wr[p].data;
      w1_poison_r[p] <= spread_words(wr[p].poison);
      w2_data_r[p]   <= w1_data_r[p];
      w2_poison_r[p] <= w1_poison_r[p];
    end

    // Parity covers each byte and its poison bit
    for (genvar b = 0; b < LINE_BYTES; b++) begin : g_parity
      assign parity[b] = ^{w1_data_r[p][b*8+:8], w1_poison_r[p][b]};
    end

    assign w1_row[p]  = {parity, w1_poison_r[p], w1_data_r[p]};
    assign w1_mask[p] = {w1_take_r[p], w1_take_r[p], spread_bytes(w1_take_r[p])};
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  logic         [PORTS-1:0] rd_valid;
  trk_idx_t                 rd_trk     [PORTS];
  line_data_t               rd_data    [PORTS];
  bytes_t                   rd_be      [PORTS];
  line_poison_t             rd_poison  [PORTS];
  logic         [PORTS-1:0] rd_error;
  line_t                    rd_err_line[PORTS];

  assign rd_valid     = {i_rdb_valid, i_rda_valid};
  assign rd_trk[0]    = i_rda_trk;
  assign rd_trk[1]    = i_rdb_trk;
  assign o_rda_data   = rd_data[0];
  assign o_rda_be     = rd_be[0];
  assign o_rda_poison = rd_poison[0];
  assign o_rdb_data   = rd_data[1];
  assign o_rdb_be     = rd_be[1];
  assign o_rdb_poison = rd_poison[1];

  for (genvar c = 0; c < PORTS; c++) begin : g_copy

    // R0: line index, binary for the macros and one-hot for the codes
    logic         r1_valid_r;
    line_t        r1_line_r;
    line_onehot_t r1_onehot_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) r1_valid_r <= 1'b0;
      else r1_valid_r <= rd_valid[c];
    end

    always_ff @(posedge i_clk) begin
      r1_line_r   <= line_t'(rd_trk[c]);
      r1_onehot_r <= line_onehot_t'(1) << line_t'(rd_trk[c]);
    end

    // R1: macro read and byte sources
    logic [ROW_W-1:0] plane_row[PLANES];

    for (genvar p = 0; p < PLANES; p++) begin : g_plane
      th_ram_1r1w #(
          .DEPTH(NUM_TRACKERS),
          .WIDTH(ROW_W)
      ) u_ram (
          .i_clk    (i_clk),
          .i_wr_en  (w1_valid_r[p]),
          .i_wr_addr(w1_line_r[p]),
          .i_wr_mask(w1_mask[p]),
          .i_wr_data(w1_row[p]),
          .i_rd_en  (r1_valid_r),
          .i_rd_addr(r1_line_r),
          .o_rd_data(plane_row[p])
      );
    end

    bytes_t              line_high;
    bytes_t              line_low;
    source_e             line_source;
    bytes_t              requester;
    bytes_t              byte_valid;
    bytes_t              byte_slc;
    bytes_t              byte_zero;
    bytes_t              byte_bypass;
    logic    [PORTS-1:0] meets_write;

    always_comb begin
      line_high = '0;
      line_low  = '0;
      for (int t = 0; t < NUM_TRACKERS; t++) begin
        line_high = line_high | (code_high[t] & {LINE_BYTES{r1_onehot_r[t]}});
        line_low  = line_low | (code_low[t] & {LINE_BYTES{r1_onehot_r[t]}});
      end
    end
    assign line_source = source[r1_line_r];
    assign requester = line_high & line_low;
    assign byte_zero = {LINE_BYTES{line_source == SOURCE_ZERO}};
    assign byte_valid = line_high | line_low | {LINE_BYTES{memory[r1_line_r]}} | byte_zero;
    assign byte_slc    = (~line_high & line_low) |
        (requester & {LINE_BYTES{line_source == SOURCE_SLC}});

    // A write landing in the macro row this cycle is taken from the W2 copy
    // next cycle, because the macro read of a row being written is unknown.
    for (genvar p = 0; p < PORTS; p++) begin : g_meet
      assign meets_write[p] = r1_valid_r && w1_valid_r[p] && (w1_line_r[p] == r1_line_r);
    end

    assign byte_bypass = (byte_slc & w1_take_r[PLANE_SLC] &
        {LINE_BYTES{meets_write[PLANE_SLC]}}) | (~byte_slc & w1_take_r[PLANE_RECEIVE] &
        {LINE_BYTES{meets_write[PLANE_RECEIVE]}});

    logic   r2_valid_r;
    line_t  r2_line_r;
    bytes_t r2_valid_bytes_r;
    bytes_t r2_slc_r;
    bytes_t r2_zero_r;
    bytes_t r2_bypass_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) r2_valid_r <= 1'b0;
      else r2_valid_r <= r1_valid_r;
    end

    always_ff @(posedge i_clk) begin
      r2_line_r        <= r1_line_r;
      r2_valid_bytes_r <= byte_valid;
      r2_slc_r         <= byte_slc;
      r2_zero_r        <= byte_zero;
      r2_bypass_r      <= byte_bypass;
    end

    // R2: byte select, parity check and poison
    bytes_t byte_poison;
    bytes_t byte_error;

    for (genvar b = 0; b < LINE_BYTES; b++) begin : g_byte
      localparam int unsigned WORD = b / WORD_BYTES;

      logic [7:0] macro_data;
      logic       macro_poison;
      logic       macro_parity;
      logic [7:0] bypass_data;
      logic       bypass_poison;
      logic       present;

      assign macro_data = r2_slc_r[b] ? plane_row[PLANE_SLC][b*8+:8] :
          plane_row[PLANE_RECEIVE][b*8+:8];
      assign macro_poison = r2_slc_r[b] ? plane_row[PLANE_SLC][POISON_LANE*WORD_BITS+b] :
          plane_row[PLANE_RECEIVE][POISON_LANE*WORD_BITS+b];
      assign macro_parity = r2_slc_r[b] ? plane_row[PLANE_SLC][PARITY_LANE*WORD_BITS+b] :
          plane_row[PLANE_RECEIVE][PARITY_LANE*WORD_BITS+b];
      assign bypass_data = r2_slc_r[b] ? w2_data_r[PLANE_SLC][b*8+:8] :
          w2_data_r[PLANE_RECEIVE][b*8+:8];
      assign bypass_poison = r2_slc_r[b] ? w2_poison_r[PLANE_SLC][b] :
          w2_poison_r[PLANE_RECEIVE][b];
      assign present = r2_valid_bytes_r[b] && !r2_zero_r[b];

      assign rd_data[c][b*8+:8] = !present ? 8'h00 : r2_bypass_r[b] ? bypass_data : macro_data;
      assign byte_poison[b] = present && (r2_bypass_r[b] ? bypass_poison : macro_poison);
      assign byte_error[b] = present && !r2_bypass_r[b] &&
          ((^{macro_data, macro_poison}) != macro_parity);

      if (b % WORD_BYTES == 0) begin : g_word
        assign rd_poison[c][WORD] = |(byte_poison[b+:WORD_BYTES] | byte_error[b+:WORD_BYTES]);
      end
    end

    assign rd_be[c]       = r2_valid_bytes_r;
    assign rd_error[c]    = r2_valid_r && (byte_error != '0);
    assign rd_err_line[c] = r2_line_r;

    // padding of the index beyond the line count is checked below
    logic unused_index;
    assign unused_index = ^rd_trk[c];
  end

  assign o_err_valid  = rd_error;
  assign o_err_trk[0] = trk_idx_t'(rd_err_line[0]);
  assign o_err_trk[1] = trk_idx_t'(rd_err_line[1]);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam trk_idx_t LAST_TRK = trk_idx_t'(NUM_TRACKERS - 1);

  logic [NUM_TRACKERS-1:0] allocated_r;
  logic [NUM_TRACKERS-1:0] allocated_now;

  assign allocated_now = allocated_r | i_alloc;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) allocated_r <= '0;
    else begin
      allocated_r <= allocated_r | i_alloc;
      if (i_clear_valid) allocated_r[line_t'(i_clear_trk)] <= 1'b0;
    end
  end

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid |-> !(i_wr1_valid && i_wr1.trk == i_clear_trk)
                     && !(i_wr2_valid && i_wr2.trk == i_clear_trk)
                     && !(i_zero_valid && i_zero_trk == i_clear_trk))
  else $error("th_dbuf: clear of line %0d meets another write", i_clear_trk);

  a_zero_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_zero_valid |-> !(i_wr1_valid && i_wr1.trk == i_zero_trk)
                    && !(i_wr2_valid && i_wr2.trk == i_zero_trk))
  else $error("th_dbuf: zero fill of line %0d meets a write", i_zero_trk);

  a_port_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_wr1_valid || i_wr1.rank != RANK_SLC) && (!i_wr2_valid || i_wr2.rank inside {RANK_SLC, RANK_REQ}))
  else $error("th_dbuf: rank %0d on port 1 or %0d on port 2", i_wr1.rank, i_wr2.rank);

  a_memory_whole_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr1_valid && i_wr1.rank == RANK_MEM) |-> (&i_wr1.be))
  else $error("th_dbuf: memory write to line %0d with partial byte enables", i_wr1.trk);

  a_one_requester_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(requester_write[0] && !(stored_source[0] inside {SOURCE_NONE, SOURCE_RECEIVE}))
      && !(requester_write[1] && !(stored_source[1] inside {SOURCE_NONE, SOURCE_SLC}))
      && !(same_line && &requester_write)
      && !(i_zero_valid && !(source[line_t'(i_zero_trk)] inside {SOURCE_NONE, SOURCE_ZERO})))
  else $error("th_dbuf: requester bytes from a second source");

  a_read_not_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rda_valid && ((i_clear_valid && i_clear_trk == i_rda_trk)
                        || (i_zero_valid && i_zero_trk == i_rda_trk)))
      && !(i_rdb_valid && ((i_clear_valid && i_clear_trk == i_rdb_trk)
                           || (i_zero_valid && i_zero_trk == i_rdb_trk))))
  else $error("th_dbuf: read meets a clear or zero fill of its line");

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_line_check
    a_alloc_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_alloc[t] |-> (g_line[t].clear_hit || (code_high[t] == '0 && code_low[t] == '0 &&
                        !memory[t] && source[t] == SOURCE_NONE)))
    else $error("th_dbuf: line %0d allocated while it holds bytes", t);
  end

  a_write_allocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_wr1_valid || allocated_now[line_t'(i_wr1.trk)])
      && (!i_wr2_valid || allocated_now[line_t'(i_wr2.trk)])
      && (!i_zero_valid || allocated_now[line_t'(i_zero_trk)]))
  else $error("th_dbuf: write or zero fill to a line that is not allocated");

  if (NUM_TRACKERS < 2 ** TRK_W) begin : g_range_check
    a_index_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_clear_valid || i_clear_trk <= LAST_TRK) && (!i_zero_valid || i_zero_trk <= LAST_TRK)
        && (!i_wr1_valid || i_wr1.trk <= LAST_TRK) && (!i_wr2_valid || i_wr2.trk <= LAST_TRK)
        && (!i_rda_valid || i_rda_trk <= LAST_TRK) && (!i_rdb_valid || i_rdb_trk <= LAST_TRK))
    else $error("th_dbuf: line index beyond NUM_TRACKERS");
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_full_check
    a_full_matches_codes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        wr_valid[p] |-> new_full[p] == (new_memory[p] || (&(new_high[p] | new_low[p]))))
    else $error("th_dbuf: full flag of line %0d differs from its codes", wr_line[p]);
  end

  c_read_meets_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (|g_copy[0].meets_write) || (|g_copy[1].meets_write));
`endif

endmodule
