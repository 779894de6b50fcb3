// =============================================================================
// th_slc_data.sv : SLC data banks with in-order command queue
// =============================================================================

module th_slc_data
  import th_pkg::*;
#(
    parameter int unsigned SLC_SETS     = FULL_SLC_SETS,
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS,
    parameter int unsigned WB_ENTRIES   = FULL_WB_ENTRIES,
    parameter int unsigned QUEUE_DEPTH  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // tag passes in P1..P3, each of which may issue one command at P3
    input  logic [1:0] i_passes_in_flight,
    output logic       o_p0_data_block,

    input  logic          i_p3_data_valid,
    input  slc_data_cmd_t i_p3_data_cmd,
    input  line_addr_t    i_p3_data_addr,
    input  logic          i_sched_data_valid,
    input  slc_data_cmd_t i_sched_data_cmd,
    input  line_addr_t    i_sched_data_addr,
    output logic          o_sched_data_ready,

    output logic         o_dbuf_rd_valid,
    output trk_idx_t     o_dbuf_rd_trk,
    input  line_data_t   i_dbuf_rd_data,
    input  line_poison_t i_dbuf_rd_poison,

    output logic         o_rd_valid,
    output logic         o_rd_to_wb,
    output trk_idx_t     o_rd_trk,
    output wb_idx_t      o_rd_wb,
    output line_data_t   o_rd_data,
    output line_poison_t o_rd_poison,

    output logic     o_wr_done_valid,
    output trk_idx_t o_wr_done_trk,

    output err_evt_t o_err
);

  localparam int unsigned SET_W = $clog2(SLC_SETS);
  localparam int unsigned BANK_W = $clog2(DATA_BANKS);
  localparam int unsigned ROWS = SLC_SETS / DATA_BANKS * SLC_WAYS;
  localparam int unsigned ROW_IDX_W = $clog2(ROWS);
  localparam int unsigned WORD_DATA_W = WORD_BITS + 1;
  localparam int unsigned CHECK_W = th_secded_pkg::check_width(WORD_DATA_W);
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  if ((2 ** PTR_W) != QUEUE_DEPTH || QUEUE_DEPTH < 4) begin : g_bad_depth
    $error("th_slc_data QUEUE_DEPTH must be a power of two of at least 4");
  end

  if (SLC_SETS < DATA_BANKS) begin : g_bad_sets
    $error("th_slc_data SLC_SETS must be at least DATA_BANKS");
  end

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_IDX_W-1:0] row_idx_t;

  // Poison is coded with its word, so a flipped poison bit is corrected
  typedef struct packed {
    logic [CHECK_W-1:0]   check;
    logic                 poison;
    logic [WORD_BITS-1:0] data;
  } word_t;

  typedef word_t [WORDS_PER_LINE-1:0] row_t;

  localparam int unsigned ROW_W = $bits(row_t);

  // ---------------------------------------------------------------------------
  // Command queue and issue window
  // ---------------------------------------------------------------------------

  slc_data_cmd_t               queue_r      [QUEUE_DEPTH];
  line_addr_t                  queue_addr_r [QUEUE_DEPTH];
  logic          [  PTR_W-1:0] head_r;
  logic          [  PTR_W-1:0] head_nxt;
  logic          [COUNT_W-1:0] count_r;
  logic          [COUNT_W-1:0] count_nxt;
  logic          [  PTR_W-1:0] tail;

  logic                        sched_take;
  logic          [        1:0] in_count;
  slc_data_cmd_t [        1:0] in_cmd;
  line_addr_t    [        1:0] in_addr;
  logic          [        1:0] window_valid;
  slc_data_cmd_t [        1:0] window_cmd;
  line_addr_t    [        1:0] window_addr;
  logic          [        1:0] window_issue;
  logic          [        1:0] issued;

  logic                        wr0_valid_r;
  bank_t                       wr0_bank_r;
  row_idx_t                    wr0_row_r;
  logic                        wr1_valid_r;
  bank_t                       wr1_bank_r;
  row_idx_t                    wr1_row_r;
  logic                        wr2_valid_r;
  bank_t                       wr2_bank_r;

  // Space for one launch and one scheduler command beyond every pass that
  // may still issue at P3, so a P3 command never finds the queue full.
  logic          [COUNT_W+1:0] committed;
  logic                        space;

  assign committed          = (COUNT_W + 2)'(count_r) + (COUNT_W + 2)'(i_passes_in_flight);
  assign space              = (committed + (COUNT_W + 2)'(2)) <= (COUNT_W + 2)'(QUEUE_DEPTH);
  assign o_sched_data_ready = space;
  assign o_p0_data_block    = !space;

  // Arrivals, P3 first
  assign sched_take         = i_sched_data_valid && space;
  assign in_count           = 2'(i_p3_data_valid) + 2'(sched_take);
  assign in_cmd[0]          = i_p3_data_valid ? i_p3_data_cmd : i_sched_data_cmd;
  assign in_cmd[1]          = i_sched_data_cmd;
  assign in_addr[0]         = i_p3_data_valid ? i_p3_data_addr : i_sched_data_addr;
  assign in_addr[1]         = i_sched_data_addr;
  assign tail               = head_r + PTR_W'(count_r);

  // Every command is queued before it can issue. A command from the tracker
  // is only written into a flop in its arrival cycle, so no tracker path
  // reaches a bank macro, th_dbuf or th_atomic in the same cycle.
  always_comb begin
    window_valid[0] = count_r >= COUNT_W'(1);
    window_valid[1] = count_r >= COUNT_W'(2);
    window_cmd[0]   = queue_r[head_r];
    window_cmd[1]   = queue_r[head_r+PTR_W'(1)];
    window_addr[0]  = queue_addr_r[head_r];
    window_addr[1]  = queue_addr_r[head_r+PTR_W'(1)];
  end

  // Writes reach the RAM three cycles after issue and always issue in order.
  // A read waits while an earlier write to its set and way has not landed,
  // or while its bank is being written.
  bank_t    [1:0] window_bank;
  row_idx_t [1:0] window_row;
  logic     [1:0] window_ready;

  for (genvar i = 0; i < 2; i++) begin : g_window
    assign window_bank[i] = window_cmd[i].set[BANK_W-1:0];
    assign window_row[i] = {window_cmd[i].set[SET_W-1:BANK_W], window_cmd[i].way};
    assign window_ready[i] = window_cmd[i].write ||
        !((wr0_valid_r && (wr0_bank_r == window_bank[i]) && (wr0_row_r == window_row[i])) ||
          (wr1_valid_r && (wr1_bank_r == window_bank[i]) && (wr1_row_r == window_row[i])) ||
          (wr2_valid_r && (wr2_bank_r == window_bank[i])));
  end

  assign window_issue[0] = window_valid[0] && window_ready[0];
  assign window_issue[1] = window_issue[0] && window_valid[1] && window_ready[1] &&
      (window_cmd[1].write != window_cmd[0].write) && (window_bank[1] != window_bank[0]);

  assign issued = 2'(window_issue[0]) + 2'(window_issue[1]);
  assign head_nxt = head_r + PTR_W'(issued);
  assign count_nxt = count_r + COUNT_W'(in_count) - COUNT_W'(issued);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_count != 2'd0) queue_r[tail] <= in_cmd[0];
    if (in_count == 2'd2) queue_r[tail+PTR_W'(1)] <= in_cmd[1];
    if (in_count != 2'd0) queue_addr_r[tail] <= in_addr[0];
    if (in_count == 2'd2) queue_addr_r[tail+PTR_W'(1)] <= in_addr[1];
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // each side keeps only the fields its pipeline needs
  logic          read_issue;
  slc_data_cmd_t read_cmd;
  line_addr_t    read_addr;
  logic          write_issue;
  slc_data_cmd_t write_cmd;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    read_issue  = 1'b0;
    write_issue = 1'b0;
    read_cmd    = window_cmd[0];
    read_addr   = window_addr[0];
    write_cmd   = window_cmd[0];
    for (int i = 0; i < 2; i++) begin
      if (window_issue[i] && window_cmd[i].write) begin
        write_issue = 1'b1;
        write_cmd   = window_cmd[i];
      end
      if (window_issue[i] && !window_cmd[i].write) begin
        read_issue = 1'b1;
        read_cmd   = window_cmd[i];
        read_addr  = window_addr[i];
      end
    end
  end

  assign o_dbuf_rd_valid = write_issue;
  assign o_dbuf_rd_trk   = write_cmd.trk;

  // ---------------------------------------------------------------------------
  // Write pipeline: line buffer read, line buffer data, encode, RAM write
  // ---------------------------------------------------------------------------

  trk_idx_t wr0_trk_r;
  trk_idx_t wr1_trk_r;
  trk_idx_t wr2_trk_r;
  row_idx_t wr2_row_r;
  row_t     wr2_data_r;
  row_t     wr1_encoded;
  logic     wr_done_r;
  trk_idx_t wr_done_trk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr0_valid_r <= 1'b0;
      wr1_valid_r <= 1'b0;
      wr2_valid_r <= 1'b0;
      wr_done_r   <= 1'b0;
    end else begin
      wr0_valid_r <= write_issue;
      wr1_valid_r <= wr0_valid_r;
      wr2_valid_r <= wr1_valid_r;
      wr_done_r   <= wr2_valid_r;
    end
  end

  for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_encode
    assign wr1_encoded[w].data   = i_dbuf_rd_data[w*WORD_BITS+:WORD_BITS];
    assign wr1_encoded[w].poison = i_dbuf_rd_poison[w];

    th_secded_enc #(
        .DATA_W (WORD_DATA_W),
        .CHECK_W(CHECK_W)
    ) u_enc (
        .i_data ({wr1_encoded[w].poison, wr1_encoded[w].data}),
        .o_check(wr1_encoded[w].check)
    );
  end

  always_ff @(posedge i_clk) begin
    wr0_bank_r    <= write_cmd.set[BANK_W-1:0];
    wr0_row_r     <= {write_cmd.set[SET_W-1:BANK_W], write_cmd.way};
    wr0_trk_r     <= write_cmd.trk;
    wr1_bank_r    <= wr0_bank_r;
    wr1_row_r     <= wr0_row_r;
    wr1_trk_r     <= wr0_trk_r;
    wr2_bank_r    <= wr1_bank_r;
    wr2_row_r     <= wr1_row_r;
    wr2_trk_r     <= wr1_trk_r;
    wr2_data_r    <= wr1_encoded;
    wr_done_trk_r <= wr2_trk_r;
  end

  assign o_wr_done_valid = wr_done_r;
  assign o_wr_done_trk   = wr_done_trk_r;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  row_t [DATA_BANKS-1:0] bank_rdata;
  logic [DATA_BANKS-1:0] bank_read;
  logic [DATA_BANKS-1:0] rd1_bank_r;

  for (genvar b = 0; b < DATA_BANKS; b++) begin : g_bank
    logic     bank_write;
    row_idx_t ram_addr;

    assign bank_read[b] = read_issue && (read_cmd.set[BANK_W-1:0] == BANK_W'(b));
    assign bank_write   = wr2_valid_r && (wr2_bank_r == BANK_W'(b));
    assign ram_addr     = bank_read[b] ? {read_cmd.set[SET_W-1:BANK_W], read_cmd.way} : wr2_row_r;

    th_ram_sp #(
        .DEPTH(ROWS),
        .WIDTH(ROW_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_read[b] || bank_write),
        .i_we   (bank_write),
        .i_addr (ram_addr),
        .i_wdata(wr2_data_r),
        .o_rdata(bank_rdata[b])
    );
  end

  // ---------------------------------------------------------------------------
  // Read pipeline: correct, poison, register
  // ---------------------------------------------------------------------------

  logic                              rd1_valid_r;
  logic                              rd1_to_wb_r;
  trk_idx_t                          rd1_trk_r;
  wb_idx_t                           rd1_wb_r;
  line_addr_t                        rd1_addr_r;
  row_t                              rd1_row;
  line_data_t                        rd1_data;
  line_poison_t                      rd1_poison;
  logic         [WORDS_PER_LINE-1:0] rd1_single;
  logic         [WORDS_PER_LINE-1:0] rd1_double;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rd1_valid_r <= 1'b0;
    else rd1_valid_r <= read_issue;
  end

  always_ff @(posedge i_clk) begin
    if (read_issue) begin
      rd1_bank_r  <= bank_read;
      rd1_to_wb_r <= read_cmd.to_wb;
      rd1_trk_r   <= read_cmd.trk;
      rd1_wb_r    <= read_cmd.wb;
      rd1_addr_r  <= read_addr;
    end
  end

  // One-hot AND-OR select, since a macro holds its last read on its output
  always_comb begin
    rd1_row = '0;
    for (int b = 0; b < DATA_BANKS; b++) begin
      rd1_row |= bank_rdata[b] & {ROW_W{rd1_bank_r[b]}};
    end
  end

  for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_decode
    logic [WORD_DATA_W-1:0] corrected;
    /* verilator lint_off UNUSEDSIGNAL */
    // corrected check bits and the error flag are not needed on a read
    logic [    CHECK_W-1:0] corrected_check;
    logic                   error;
    /* verilator lint_on UNUSEDSIGNAL */

    th_secded_dec #(
        .DATA_W (WORD_DATA_W),
        .CHECK_W(CHECK_W)
    ) u_dec (
        .i_data  ({rd1_row[w].poison, rd1_row[w].data}),
        .i_check (rd1_row[w].check),
        .o_data  (corrected),
        .o_check (corrected_check),
        .o_error (error),
        .o_single(rd1_single[w]),
        .o_double(rd1_double[w])
    );

    assign rd1_data[w*WORD_BITS+:WORD_BITS] = corrected[WORD_BITS-1:0];
    assign rd1_poison[w]                    = corrected[WORD_BITS] || rd1_double[w];
  end

  logic         rd_valid_r;
  logic         rd_to_wb_r;
  trk_idx_t     rd_trk_r;
  wb_idx_t      rd_wb_r;
  line_data_t   rd_data_r;
  line_poison_t rd_poison_r;
  logic         err_valid_r;
  err_code_e    err_code_r;
  line_addr_t   err_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      err_valid_r <= 1'b0;
    end else begin
      rd_valid_r  <= rd1_valid_r;
      err_valid_r <= rd1_valid_r && (|rd1_single || |rd1_double);
    end
  end

  always_ff @(posedge i_clk) begin
    rd_to_wb_r  <= rd1_to_wb_r;
    rd_trk_r    <= rd1_trk_r;
    rd_wb_r     <= rd1_wb_r;
    rd_data_r   <= rd1_data;
    rd_poison_r <= rd1_poison;
    err_code_r  <= (|rd1_double) ? ERR_SLC_DATA_UE : ERR_SLC_DATA_CE;
    err_addr_r  <= rd1_addr_r;
  end

  assign o_rd_valid  = rd_valid_r;
  assign o_rd_to_wb  = rd_to_wb_r;
  assign o_rd_trk    = rd_trk_r;
  assign o_rd_wb     = rd_wb_r;
  assign o_rd_data   = rd_data_r;
  assign o_rd_poison = rd_poison_r;
  always_comb begin
    o_err       = '0;
    o_err.valid = err_valid_r;
    o_err.code  = err_code_r;
    o_err.addr  = err_addr_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_p3_always_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_p3_data_valid |-> (count_r + COUNT_W'(in_count) - COUNT_W'(issued) <= COUNT_W'(QUEUE_DEPTH)))
  else $error("th_slc_data: P3 command found the queue full");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(QUEUE_DEPTH))
  else $error("th_slc_data: queue count above depth");

  a_read_write_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (read_issue && wr2_valid_r) |-> (read_cmd.set[BANK_W-1:0] != wr2_bank_r))
  else $error("th_slc_data: read and write on one bank in one cycle");

  a_issue_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_issue[1] |-> window_issue[0])
  else $error("th_slc_data: second command issued ahead of the first");

  // Set in range, index in range for its destination, writes from a line buffer
  function automatic logic cmd_ok(logic write, logic to_wb, trk_idx_t trk, wb_idx_t wb,
                                  logic [10:0] set);
    logic index_ok;
    index_ok = to_wb ? (int'(wb) < WB_ENTRIES) : (int'(trk) < NUM_TRACKERS);
    return (int'(set) < SLC_SETS) && index_ok && !(write && to_wb);
  endfunction

  a_p3_cmd_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p3_data_valid |-> cmd_ok(
      i_p3_data_cmd.write,
      i_p3_data_cmd.to_wb,
      i_p3_data_cmd.trk,
      i_p3_data_cmd.wb,
      i_p3_data_cmd.set
  ))
  else $error("th_slc_data: malformed P3 data command");

  a_sched_cmd_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sched_data_valid |-> cmd_ok(
      i_sched_data_cmd.write,
      i_sched_data_cmd.to_wb,
      i_sched_data_cmd.trk,
      i_sched_data_cmd.wb,
      i_sched_data_cmd.set
  ))
  else $error("th_slc_data: malformed scheduler data command");
`endif

endmodule
