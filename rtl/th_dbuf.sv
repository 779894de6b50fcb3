// =============================================================================
// th_dbuf.sv : per-tracker line buffers with byte rank merge
// =============================================================================

module th_dbuf
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // clear every byte's rank and valid bit (at allocation)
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

    // read port A (tx_dat), data one cycle after the request
    input  logic         i_rda_valid,
    input  trk_idx_t     i_rda_trk,
    output line_data_t   o_rda_data,
    output line_be_t     o_rda_be,     // bytes written since the clear
    output line_poison_t o_rda_poison,

    // read port B (SLC write data, atomic operand), data one cycle after the request
    input  logic         i_rdb_valid,
    input  trk_idx_t     i_rdb_trk,
    output line_data_t   o_rdb_data,
    output line_be_t     o_rdb_be,
    output line_poison_t o_rdb_poison,

    // every byte of the line has been written since the clear
    output logic [NUM_TRACKERS-1:0] o_full
);

  localparam int unsigned WORD_BYTES = WORD_BITS / 8;

  // ---------------------------------------------------------------------------
  // Word lanes
  // ---------------------------------------------------------------------------

  logic [NUM_TRACKERS-1:0] word_full[WORDS_PER_LINE];

  for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_lane
    th_dbuf_lane #(
        .NUM_TRACKERS(NUM_TRACKERS)
    ) u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_clear_valid(i_clear_valid),
        .i_clear_trk  (i_clear_trk),
        .i_zero_valid (i_zero_valid),
        .i_zero_trk   (i_zero_trk),
        .i_wr1_valid  (i_wr1_valid),
        .i_wr1_trk    (i_wr1.trk),
        .i_wr1_rank   (i_wr1.rank),
        .i_wr1_be     (i_wr1.be[w*WORD_BYTES+:WORD_BYTES]),
        .i_wr1_poison (i_wr1.poison[w]),
        .i_wr1_data   (i_wr1.data[w*WORD_BITS+:WORD_BITS]),
        .i_wr2_valid  (i_wr2_valid),
        .i_wr2_trk    (i_wr2.trk),
        .i_wr2_rank   (i_wr2.rank),
        .i_wr2_be     (i_wr2.be[w*WORD_BYTES+:WORD_BYTES]),
        .i_wr2_poison (i_wr2.poison[w]),
        .i_wr2_data   (i_wr2.data[w*WORD_BITS+:WORD_BITS]),
        .i_rda_valid  (i_rda_valid),
        .i_rda_trk    (i_rda_trk),
        .o_rda_data   (o_rda_data[w*WORD_BITS+:WORD_BITS]),
        .o_rda_be     (o_rda_be[w*WORD_BYTES+:WORD_BYTES]),
        .o_rda_poison (o_rda_poison[w]),
        .i_rdb_valid  (i_rdb_valid),
        .i_rdb_trk    (i_rdb_trk),
        .o_rdb_data   (o_rdb_data[w*WORD_BITS+:WORD_BITS]),
        .o_rdb_be     (o_rdb_be[w*WORD_BYTES+:WORD_BYTES]),
        .o_rdb_poison (o_rdb_poison[w]),
        .o_full       (word_full[w])
    );
  end

  always_comb begin
    o_full = '1;
    for (int w = 0; w < WORDS_PER_LINE; w++) o_full &= word_full[w];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam trk_idx_t LAST_TRK = trk_idx_t'(NUM_TRACKERS - 1);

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

  if (NUM_TRACKERS < 2 ** TRK_W) begin : g_range_check
    a_index_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (!i_clear_valid || i_clear_trk <= LAST_TRK) && (!i_zero_valid || i_zero_trk <= LAST_TRK)
        && (!i_wr1_valid || i_wr1.trk <= LAST_TRK) && (!i_wr2_valid || i_wr2.trk <= LAST_TRK)
        && (!i_rda_valid || i_rda_trk <= LAST_TRK) && (!i_rdb_valid || i_rdb_trk <= LAST_TRK))
    else $error("th_dbuf: line index beyond NUM_TRACKERS");
  end
`endif

endmodule
