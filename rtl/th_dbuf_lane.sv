// =============================================================================
// th_dbuf_lane.sv : one 64-bit word of every line buffer
// =============================================================================

module th_dbuf_lane
  import th_pkg::*;
#(
    parameter  int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS,
    localparam int unsigned WORD_BYTES   = WORD_BITS / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     i_clear_valid,
    input trk_idx_t i_clear_trk,
    input logic     i_zero_valid,
    input trk_idx_t i_zero_trk,

    // write port 1
    input logic                      i_wr1_valid,
    input trk_idx_t                  i_wr1_trk,
    input rank_e                     i_wr1_rank,
    input logic     [WORD_BYTES-1:0] i_wr1_be,
    input logic                      i_wr1_poison,
    input logic     [ WORD_BITS-1:0] i_wr1_data,

    // write port 2
    input logic                      i_wr2_valid,
    input trk_idx_t                  i_wr2_trk,
    input rank_e                     i_wr2_rank,
    input logic     [WORD_BYTES-1:0] i_wr2_be,
    input logic                      i_wr2_poison,
    input logic     [ WORD_BITS-1:0] i_wr2_data,

    // read port A
    input  logic                      i_rda_valid,
    input  trk_idx_t                  i_rda_trk,
    output logic     [ WORD_BITS-1:0] o_rda_data,
    output logic     [WORD_BYTES-1:0] o_rda_be,
    output logic                      o_rda_poison,

    // read port B
    input  logic                      i_rdb_valid,
    input  trk_idx_t                  i_rdb_trk,
    output logic     [ WORD_BITS-1:0] o_rdb_data,
    output logic     [WORD_BYTES-1:0] o_rdb_be,
    output logic                      o_rdb_poison,

    // all bytes of the word valid, per line
    output logic [NUM_TRACKERS-1:0] o_full
);

  localparam int unsigned IDX_W = $clog2(NUM_TRACKERS);

  // ---------------------------------------------------------------------------
  // Byte merge per line
  // ---------------------------------------------------------------------------

  // per-line views for the read ports
  logic [ WORD_BITS-1:0] line_data     [NUM_TRACKERS];
  logic [WORD_BYTES-1:0] line_valid    [NUM_TRACKERS];
  logic                  line_poison   [NUM_TRACKERS];

  // Ranks are held as two bit planes, so every compare below works on all
  // bytes of the word at once.
  logic [WORD_BYTES-1:0] wr1_rank_high;
  logic [WORD_BYTES-1:0] wr1_rank_low;
  logic [WORD_BYTES-1:0] wr2_rank_high;
  logic [WORD_BYTES-1:0] wr2_rank_low;
  logic                  wr1_beats_wr2;

  assign wr1_rank_high = {WORD_BYTES{i_wr1_rank[1]}};
  assign wr1_rank_low  = {WORD_BYTES{i_wr1_rank[0]}};
  assign wr2_rank_high = {WORD_BYTES{i_wr2_rank[1]}};
  assign wr2_rank_low  = {WORD_BYTES{i_wr2_rank[0]}};
  assign wr1_beats_wr2 = i_wr1_rank >= i_wr2_rank;

  // Per byte, source rank at least the stored rank
  function automatic logic [WORD_BYTES-1:0] rank_at_least(
      logic [WORD_BYTES-1:0] source_high, logic [WORD_BYTES-1:0] source_low,
      logic [WORD_BYTES-1:0] stored_high, logic [WORD_BYTES-1:0] stored_low);
    logic [WORD_BYTES-1:0] high_equal;
    high_equal = ~(source_high ^ stored_high);
    return (source_high & ~stored_high) | (high_equal & (source_low | ~stored_low));
  endfunction

  function automatic logic [WORD_BITS-1:0] byte_mask(logic [WORD_BYTES-1:0] bytes);
    logic [WORD_BITS-1:0] mask;
    for (int b = 0; b < WORD_BYTES; b++) mask[b*8+:8] = {8{bytes[b]}};
    return mask;
  endfunction

  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_line
    localparam trk_idx_t LINE = trk_idx_t'(t);

    logic [ WORD_BITS-1:0] data_r;
    logic [ WORD_BITS-1:0] data_nxt;
    logic [WORD_BYTES-1:0] valid_r;
    logic [WORD_BYTES-1:0] valid_nxt;
    logic [WORD_BYTES-1:0] rank_high_r;
    logic [WORD_BYTES-1:0] rank_high_nxt;
    logic [WORD_BYTES-1:0] rank_low_r;
    logic [WORD_BYTES-1:0] rank_low_nxt;
    logic [WORD_BYTES-1:0] poison_r;
    logic [WORD_BYTES-1:0] poison_nxt;

    logic                  clear_hit;
    logic                  zero_hit;
    logic [WORD_BYTES-1:0] pass1;
    logic [WORD_BYTES-1:0] pass2;
    logic [WORD_BYTES-1:0] take1;
    logic [WORD_BYTES-1:0] take2;
    logic [WORD_BYTES-1:0] taken;
    logic [ WORD_BITS-1:0] take1_bits;
    logic [ WORD_BITS-1:0] take2_bits;

    assign clear_hit = i_clear_valid && (i_clear_trk == LINE);
    assign zero_hit = i_zero_valid && (i_zero_trk == LINE);

    // Each port passes where the byte is empty or its rank is not lower. Where
    // both pass, the higher rank wins and port 1 wins a tie.
    assign pass1 = {WORD_BYTES{i_wr1_valid && (i_wr1_trk == LINE)}} & i_wr1_be
                   & (~valid_r | rank_at_least(
        wr1_rank_high, wr1_rank_low, rank_high_r, rank_low_r
    ));
    assign pass2 = {WORD_BYTES{i_wr2_valid && (i_wr2_trk == LINE)}} & i_wr2_be
                   & (~valid_r | rank_at_least(
        wr2_rank_high, wr2_rank_low, rank_high_r, rank_low_r
    ));
    assign take2 = pass2 & ~(pass1 &{WORD_BYTES{wr1_beats_wr2}});
    assign take1 = pass1 & ~take2;
    assign taken = take1 | take2;
    assign take1_bits = byte_mask(take1);
    assign take2_bits = byte_mask(take2);

    always_comb begin
      if (clear_hit) begin
        valid_nxt     = '0;
        rank_high_nxt = '0;
        rank_low_nxt  = '0;
        poison_nxt    = '0;
      end else if (zero_hit) begin
        valid_nxt     = '1;
        rank_high_nxt = {WORD_BYTES{RANK_REQ[1]}};
        rank_low_nxt  = {WORD_BYTES{RANK_REQ[0]}};
        poison_nxt    = '0;
      end else begin
        valid_nxt = valid_r | taken;
        rank_high_nxt = (rank_high_r & ~taken) | (take1 & wr1_rank_high) | (take2 & wr2_rank_high);
        rank_low_nxt = (rank_low_r & ~taken) | (take1 & wr1_rank_low) | (take2 & wr2_rank_low);
        poison_nxt    = (poison_r & ~taken) | (take1 & {WORD_BYTES{i_wr1_poison}})
                        | (take2 & {WORD_BYTES{i_wr2_poison}});
      end
    end

    assign data_nxt = zero_hit ? '0 : (data_r & ~(take1_bits | take2_bits))
                      | (i_wr1_data & take1_bits) | (i_wr2_data & take2_bits);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r     <= '0;
        rank_high_r <= '0;
        rank_low_r  <= '0;
        poison_r    <= '0;
      end else begin
        valid_r     <= valid_nxt;
        rank_high_r <= rank_high_nxt;
        rank_low_r  <= rank_low_nxt;
        poison_r    <= poison_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      data_r <= data_nxt;
    end

    assign line_data[t]   = data_r;
    assign line_valid[t]  = valid_r;
    assign line_poison[t] = |poison_r;
    assign o_full[t]      = &valid_r;
  end

  // ---------------------------------------------------------------------------
  // Read ports
  // ---------------------------------------------------------------------------

  // A read returns the word as it stood before any write in the same cycle.
  logic [     IDX_W-1:0] rda_line;
  logic [     IDX_W-1:0] rdb_line;
  logic [ WORD_BITS-1:0] rda_data_r;
  logic [WORD_BYTES-1:0] rda_be_r;
  logic                  rda_poison_r;
  logic [ WORD_BITS-1:0] rdb_data_r;
  logic [WORD_BYTES-1:0] rdb_be_r;
  logic                  rdb_poison_r;

  assign rda_line = i_rda_trk[IDX_W-1:0];
  assign rdb_line = i_rdb_trk[IDX_W-1:0];

  // index bits above the line count are checked in th_dbuf
  logic unused_read_index;
  assign unused_read_index = ^{i_rda_trk, i_rdb_trk};

  always_ff @(posedge i_clk) begin
    if (i_rda_valid) begin
      rda_data_r   <= line_data[rda_line];
      rda_be_r     <= line_valid[rda_line];
      rda_poison_r <= line_poison[rda_line];
    end
    if (i_rdb_valid) begin
      rdb_data_r   <= line_data[rdb_line];
      rdb_be_r     <= line_valid[rdb_line];
      rdb_poison_r <= line_poison[rdb_line];
    end
  end

  assign o_rda_data   = rda_data_r;
  assign o_rda_be     = rda_be_r;
  assign o_rda_poison = rda_poison_r;
  assign o_rdb_data   = rdb_data_r;
  assign o_rdb_be     = rdb_be_r;
  assign o_rdb_poison = rdb_poison_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_TRACKERS; t++) begin : g_line_check
    a_invalid_byte_clean :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((g_line[t].poison_r & ~g_line[t].valid_r) == '0))
    else $error("th_dbuf_lane: poison flag on an invalid byte of line %0d", t);
  end
`endif

endmodule
