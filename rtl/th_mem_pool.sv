// =============================================================================
// th_mem_pool.sv : write-back pool for SLC victim lines
// =============================================================================

module th_mem_pool
  import th_pkg::*;
#(
    parameter int unsigned WB_ENTRIES = FULL_WB_ENTRIES
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input node_id_t i_home_nid,

    // free entry offered at P2, taken at P3 with the victim address
    output logic       o_avail,
    output wb_idx_t    o_idx,
    input  logic       i_take,
    input  line_addr_t i_addr,

    // victim data from the SLC data banks
    input logic         i_fill_valid,
    input wb_idx_t      i_fill,
    input line_data_t   i_fill_data,
    input line_poison_t i_fill_poison,

    // filled entry for the next write-back write, with its address
    output logic       o_pick_valid,
    output wb_idx_t    o_pick_idx,
    output line_addr_t o_pick_addr,
    input  logic       i_issue,

    // entry freed once its write is accepted and its data has left
    input logic    i_release_valid,
    input wb_idx_t i_release,

    // read port for th_dat_tx, data one cycle after the request
    input  logic         i_rd_valid,
    input  wb_idx_t      i_rd,
    output line_data_t   o_rd_data,
    output line_poison_t o_rd_poison,

    // corrected or uncorrectable pool read
    output err_evt_t o_err
);

  // ---------------------------------------------------------------------------
  // Parameters and types
  // ---------------------------------------------------------------------------

  localparam int unsigned ENTRY_W = $clog2(WB_ENTRIES);
  localparam int unsigned WORD_DATA_W = WORD_BITS + 1;
  localparam int unsigned WORD_CHECK_W = th_secded_pkg::check_width(WORD_DATA_W);
  localparam int unsigned WORD_CODE_W = WORD_DATA_W + WORD_CHECK_W;
  localparam int unsigned ROW_W = WORDS_PER_LINE * WORD_CODE_W;

  typedef enum logic [1:0] {
    WB_FREE   = 2'd0,
    WB_FILL   = 2'd1,
    WB_READY  = 2'd2,
    WB_ISSUED = 2'd3
  } wb_state_e;

  wb_state_e  [WB_ENTRIES-1:0] state_r;
  line_addr_t [WB_ENTRIES-1:0] addr_r;

  // ---------------------------------------------------------------------------
  // Free entry pick
  // ---------------------------------------------------------------------------

  // Free entry for the next P3 take. A P2 decision sees the pool available
  // only if an entry is left after a take in this cycle.
  logic       [WB_ENTRIES-1:0] free_req;
  logic       [WB_ENTRIES-1:0] free_gnt;
  logic       [   ENTRY_W-1:0] free_local;
  logic                        free_pick_valid;
  logic                        free_load;
  logic                        free_valid_r;
  logic                        free_more_r;
  wb_idx_t                     free_idx_r;

  always_comb begin
    for (int index = 0; index < WB_ENTRIES; index++) begin
      free_req[index] = state_r[index] == WB_FREE;
    end
    if (free_valid_r) free_req[free_idx_r[ENTRY_W-1:0]] = 1'b0;
  end

  assign free_load = !free_valid_r || i_take;

  th_rr_arb #(
      .N(WB_ENTRIES)
  ) u_free_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (free_req),
      .i_advance(free_load && free_pick_valid),
      .o_gnt    (free_gnt),
      .o_gnt_idx(free_local),
      .o_valid  (free_pick_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      free_more_r  <= 1'b0;
    end else if (free_load) begin
      free_valid_r <= free_pick_valid;
      free_more_r  <= (free_req & ~free_gnt) != '0;
    end else begin
      free_more_r <= free_req != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_load) free_idx_r <= wb_idx_t'(free_local);
  end

  assign o_avail = free_more_r || (free_valid_r && !i_take);
  assign o_idx   = free_idx_r;

  // ---------------------------------------------------------------------------
  // Write-back write pick
  // ---------------------------------------------------------------------------

  logic       [WB_ENTRIES-1:0] ready_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [WB_ENTRIES-1:0] ready_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   ENTRY_W-1:0] ready_local;
  logic                        ready_pick_valid;
  logic                        pick_load;
  logic                        pick_valid_r;
  wb_idx_t                     pick_idx_r;
  line_addr_t                  pick_addr_r;

  always_comb begin
    for (int index = 0; index < WB_ENTRIES; index++) begin
      ready_req[index] = state_r[index] == WB_READY;
    end
    if (pick_valid_r) ready_req[pick_idx_r[ENTRY_W-1:0]] = 1'b0;
  end

  assign pick_load = !pick_valid_r || i_issue;

  th_rr_arb #(
      .N(WB_ENTRIES)
  ) u_ready_pick (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (ready_req),
      .i_advance(pick_load && ready_pick_valid),
      .o_gnt    (ready_gnt),
      .o_gnt_idx(ready_local),
      .o_valid  (ready_pick_valid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) pick_valid_r <= 1'b0;
    else if (pick_load) pick_valid_r <= ready_pick_valid;
  end

  always_ff @(posedge i_clk) begin
    if (pick_load) begin
      pick_idx_r  <= wb_idx_t'(ready_local);
      pick_addr_r <= addr_r[ready_local];
    end
  end

  assign o_pick_valid = pick_valid_r;
  assign o_pick_idx   = pick_idx_r;
  assign o_pick_addr  = pick_addr_r;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  // Taken at P3, filled, issued, and freed once the subordinate has accepted
  // the write and its data has left
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: WB_FREE};
    end else begin
      if (i_fill_valid) state_r[i_fill] <= WB_READY;
      if (i_issue) state_r[pick_idx_r] <= WB_ISSUED;
      if (i_release_valid) state_r[i_release] <= WB_FREE;
      if (i_take) state_r[free_idx_r] <= WB_FILL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) addr_r[free_idx_r] <= i_addr;
  end

  // ---------------------------------------------------------------------------
  // Line storage
  // ---------------------------------------------------------------------------

  // Victim data is written straight from the SLC read, which cannot wait.
  // The pool has its own read port for th_dat_tx, and a row is never read
  // while it fills.
  logic [         ROW_W-1:0] fill_row;
  logic [         ROW_W-1:0] pool_row;
  logic [WORDS_PER_LINE-1:0] pool_double;
  logic [WORDS_PER_LINE-1:0] pool_single;

  // Each word's poison bit is coded with its data.
  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_word
    logic [ WORD_DATA_W-1:0] enc_data;
    logic [WORD_CHECK_W-1:0] enc_check;
    logic [ WORD_DATA_W-1:0] dec_data;
    logic [WORD_CHECK_W-1:0] dec_check_in;
    // the pool row is never written back, so the corrected check bits are unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_CHECK_W-1:0] dec_check;
    logic                    dec_error;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                    dec_single;
    logic                    dec_double;

    assign enc_data = {i_fill_poison[word], i_fill_data[word*WORD_BITS+:WORD_BITS]};

    th_secded_enc #(
        .DATA_W (WORD_DATA_W),
        .CHECK_W(WORD_CHECK_W)
    ) u_enc (
        .i_data (enc_data),
        .o_check(enc_check)
    );

    assign fill_row[word*WORD_CODE_W+:WORD_CODE_W] = {enc_check, enc_data};
    assign dec_check_in = pool_row[word*WORD_CODE_W+WORD_DATA_W+:WORD_CHECK_W];

    th_secded_dec #(
        .DATA_W (WORD_DATA_W),
        .CHECK_W(WORD_CHECK_W)
    ) u_dec (
        .i_data  (pool_row[word*WORD_CODE_W+:WORD_DATA_W]),
        .i_check (dec_check_in),
        .o_data  (dec_data),
        .o_check (dec_check),
        .o_error (dec_error),
        .o_single(dec_single),
        .o_double(dec_double)
    );

    assign o_rd_data[word*WORD_BITS+:WORD_BITS] = dec_data[WORD_BITS-1:0];
    assign o_rd_poison[word] = dec_data[WORD_BITS] || dec_double;
    assign pool_double[word] = dec_double;
    assign pool_single[word] = dec_single;
  end

  th_ram_1r1w #(
      .DEPTH(WB_ENTRIES),
      .WIDTH(ROW_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_fill_valid),
      .i_wr_addr(ENTRY_W'(i_fill)),
      .i_wr_mask('1),
      .i_wr_data(fill_row),
      .i_rd_en  (i_rd_valid),
      .i_rd_addr(ENTRY_W'(i_rd)),
      .o_rd_data(pool_row)
  );

  // ---------------------------------------------------------------------------
  // Error lane
  // ---------------------------------------------------------------------------

  logic       read_r;
  line_addr_t read_addr_r;
  logic       read_double;
  logic       read_single;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) read_r <= 1'b0;
    else read_r <= i_rd_valid;
  end

  // The entry may be taken again in the cycle after its read, so the address
  // is captured with the read.
  always_ff @(posedge i_clk) begin
    if (i_rd_valid) read_addr_r <= addr_r[i_rd];
  end

  assign read_double = read_r && (pool_double != '0);
  assign read_single = read_r && (pool_single != '0);

  // The report is registered because the decode of a macro read is too long
  // to reach th_regs in the same cycle.
  logic       err_valid_r;
  logic       err_double_r;
  line_addr_t err_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) err_valid_r <= 1'b0;
    else err_valid_r <= read_double || read_single;
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      err_double_r <= read_double;
      err_addr_r   <= read_addr_r;
    end
  end

  always_comb begin
    o_err        = '0;
    o_err.valid  = err_valid_r;
    o_err.code   = err_double_r ? ERR_WB_DATA_UE : ERR_SLC_DATA_CE;
    o_err.addr   = err_addr_r;
    o_err.src_id = i_home_nid;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_fill_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> state_r[i_fill] == WB_FILL);

  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> free_valid_r && (state_r[free_idx_r] == WB_FREE));

  a_issue_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> pick_valid_r);

  a_release_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_release_valid |-> state_r[i_release] == WB_ISSUED);

  a_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> state_r[i_rd] == WB_ISSUED);

  // The registered pick still names what it chose
  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pick_valid_r |-> state_r[pick_idx_r] == WB_READY);

  a_no_collide :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid && i_rd_valid |-> i_fill != i_rd);
`endif

endmodule
