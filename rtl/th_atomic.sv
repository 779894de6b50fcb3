// =============================================================================
// th_atomic.sv : atomic operand store and pipelined ALU
// =============================================================================

module th_atomic
  import th_pkg::*;
#(
    parameter int unsigned NUM_TRACKERS = FULL_NUM_TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot offered at P2, taken at P3
    output logic              o_slot_avail,
    input  logic              i_alloc_valid,
    input  trk_idx_t          i_alloc_trk,
    input  req_opcode_e       i_alloc_opcode,
    input  req_size_e         i_alloc_size,    // operand size (AtomicCompare: both halves)
    input  logic        [5:0] i_alloc_offset,  // byte offset of the request address in the line

    // trackers holding a slot, so rx_dat write data goes to the operand store
    output logic [NUM_TRACKERS-1:0] o_trk_atomic,

    // operand write data from rx_dat
    input logic       i_opnd_valid,
    input trk_idx_t   i_opnd_trk,
    input line_data_t i_opnd_data,
    input line_be_t   i_opnd_be,

    // execute once the old line is assembled in the line buffer
    input  logic     i_exec_valid,
    input  trk_idx_t i_exec_trk,
    output logic     o_exec_ready,

    // old line from line buffer read port B two cycles after the grant (shared,
    // the SLC has priority)
    output logic         o_dbuf_rd_valid,
    output trk_idx_t     o_dbuf_rd_trk,
    input  logic         i_dbuf_rd_gnt,
    input  line_data_t   i_dbuf_rd_data,
    input  line_poison_t i_dbuf_rd_poison,

    // result to line buffer write port 2 at requester rank (shared, the SLC has priority)
    output logic     o_wr_valid,
    output dbuf_wr_t o_wr,
    input  logic     i_wr_gnt,

    // finished: result written (no bytes for a failed compare), slot freed
    output logic     o_done_valid,
    output trk_idx_t o_done_trk
);

  localparam int unsigned TRK_IDX_W = $clog2(NUM_TRACKERS);

  localparam int unsigned SLOTS = ATOMIC_SLOTS;
  localparam int unsigned SLOT_COUNT_W = $clog2(SLOTS + 1);
  localparam int unsigned HALF_W = LINE_BITS / 2;
  localparam int unsigned QUARTER_BYTES = LINE_BYTES / 4;
  localparam int unsigned QUARTER_W = LINE_BITS / 4;

  // Results wait here for write port 2. A read is only issued with room
  // reserved, so the pipeline never stalls. The six cycles from read grant
  // to write grant need seven entries at one execute per cycle, and the
  // queue is rounded up to eight.
  localparam int unsigned RESULT_DEPTH = 8;
  localparam int unsigned RESULT_COUNT_W = $clog2(RESULT_DEPTH + 1);

  typedef struct packed {
    trk_idx_t trk;
    slot_t    slot;
  } exec_entry_t;

  typedef struct packed {
    trk_idx_t                 trk;
    slot_t                    slot;
    logic                     write;
    logic [1:0]               quarter;
    logic [QUARTER_BYTES-1:0] be;
    logic [QUARTER_W-1:0]     data;
  } result_entry_t;

  localparam int unsigned EXEC_ENTRY_W = $bits(exec_entry_t);
  localparam int unsigned RESULT_ENTRY_W = $bits(result_entry_t);

  // ---------------------------------------------------------------------------
  // Slots and tracker map
  // ---------------------------------------------------------------------------

  logic          [       SLOTS-1:0] slot_busy_r;
  logic          [       SLOTS-1:0] slot_operand_r;
  logic          [       SLOTS-1:0] slot_exec_r;
  logic          [SLOT_COUNT_W-1:0] free_count_r;
  logic          [NUM_TRACKERS-1:0] trk_atomic_r;

  req_opcode_e                      slot_opcode_r    [       SLOTS];
  req_size_e                        slot_size_r      [       SLOTS];
  logic          [             5:0] slot_offset_r    [       SLOTS];
  logic          [      HALF_W-1:0] slot_data_r      [       SLOTS];
  slot_t                            trk_slot_r       [NUM_TRACKERS];

  logic          [       SLOTS-1:0] slot_busy_nxt;
  logic          [       SLOTS-1:0] slot_operand_nxt;
  logic          [       SLOTS-1:0] slot_exec_nxt;
  logic          [SLOT_COUNT_W-1:0] free_count_nxt;
  logic          [NUM_TRACKERS-1:0] trk_atomic_nxt;

  slot_t                            alloc_slot;
  logic                             release_valid;
  result_entry_t                    result_head;

  // Lowest free slot
  always_comb begin
    alloc_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_r[s]) alloc_slot = slot_t'(s);
    end
  end

  // A P2 offer must hold at P3, so the allocation now in P3 is counted.
  assign o_slot_avail = (free_count_r > SLOT_COUNT_W'(1)) ||
      ((free_count_r == SLOT_COUNT_W'(1)) && !i_alloc_valid);

  assign o_trk_atomic = trk_atomic_r;

  // ---------------------------------------------------------------------------
  // Operand capture
  // ---------------------------------------------------------------------------

  // The flit half that holds the operand is kept. Bytes without an enable
  // read as zero.
  logic                 opnd_valid_r;
  slot_t                opnd_slot_r;
  logic  [  HALF_W-1:0] opnd_data_r;

  slot_t                opnd_slot;
  logic                 opnd_upper;
  logic  [  HALF_W-1:0] opnd_half;
  logic  [HALF_W/8-1:0] opnd_half_be;
  logic  [  HALF_W-1:0] opnd_masked;

  assign opnd_slot = trk_slot_r[i_opnd_trk[TRK_IDX_W-1:0]];
  assign opnd_upper = slot_offset_r[opnd_slot][5];
  assign opnd_half = opnd_upper ? i_opnd_data[LINE_BITS-1:HALF_W] : i_opnd_data[HALF_W-1:0];
  assign opnd_half_be = opnd_upper ? i_opnd_be[LINE_BYTES-1:LINE_BYTES/2] :
      i_opnd_be[LINE_BYTES/2-1:0];

  for (genvar b = 0; b < HALF_W / 8; b++) begin : g_operand_mask
    assign opnd_masked[8*b+:8] = opnd_half[8*b+:8] & {8{opnd_half_be[b]}};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) opnd_valid_r <= 1'b0;
    else opnd_valid_r <= i_opnd_valid;
  end

  always_ff @(posedge i_clk) begin
    opnd_slot_r <= opnd_slot;
    opnd_data_r <= opnd_masked;
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  exec_entry_t exec_push_entry;
  logic        exec_push;

  always_comb begin
    slot_busy_nxt    = slot_busy_r;
    slot_operand_nxt = slot_operand_r;
    slot_exec_nxt    = slot_exec_r;
    trk_atomic_nxt   = trk_atomic_r;
    free_count_nxt   = free_count_r;

    if (release_valid) begin
      slot_busy_nxt[result_head.slot]    = 1'b0;
      slot_operand_nxt[result_head.slot] = 1'b0;
      slot_exec_nxt[result_head.slot]    = 1'b0;
      trk_atomic_nxt[result_head.trk[TRK_IDX_W-1:0]]    = 1'b0;
    end
    if (opnd_valid_r) slot_operand_nxt[opnd_slot_r] = 1'b1;
    if (exec_push) slot_exec_nxt[exec_push_entry.slot] = 1'b1;
    if (i_alloc_valid) begin
      slot_busy_nxt[alloc_slot] = 1'b1;
      trk_atomic_nxt[i_alloc_trk[TRK_IDX_W-1:0]] = 1'b1;
    end

    free_count_nxt = free_count_r + SLOT_COUNT_W'(release_valid) - SLOT_COUNT_W'(i_alloc_valid);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r    <= '0;
      slot_operand_r <= '0;
      slot_exec_r    <= '0;
      trk_atomic_r   <= '0;
      free_count_r   <= SLOT_COUNT_W'(SLOTS);
    end else begin
      slot_busy_r    <= slot_busy_nxt;
      slot_operand_r <= slot_operand_nxt;
      slot_exec_r    <= slot_exec_nxt;
      trk_atomic_r   <= trk_atomic_nxt;
      free_count_r   <= free_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      slot_opcode_r[alloc_slot] <= i_alloc_opcode;
      slot_size_r[alloc_slot] <= i_alloc_size;
      slot_offset_r[alloc_slot] <= i_alloc_offset;
      trk_slot_r[i_alloc_trk[TRK_IDX_W-1:0]] <= alloc_slot;
    end
    if (opnd_valid_r) slot_data_r[opnd_slot_r] <= opnd_data_r;
  end

  // ---------------------------------------------------------------------------
  // Execute queue and old line read
  // ---------------------------------------------------------------------------

  logic                             exec_full;
  logic                             exec_empty;
  exec_entry_t                      exec_head;
  logic                             read_fire;
  logic        [RESULT_COUNT_W-1:0] outstanding_r;
  logic        [RESULT_COUNT_W-1:0] outstanding_nxt;
  logic                             result_pop;

  assign o_exec_ready = !exec_full;
  assign exec_push = i_exec_valid && !exec_full;
  assign exec_push_entry = '{trk: i_exec_trk, slot: trk_slot_r[i_exec_trk[TRK_IDX_W-1:0]]};

  th_fifo #(
      .WIDTH(EXEC_ENTRY_W),
      .DEPTH(2)
  ) u_exec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (exec_push),
      .i_data (exec_push_entry),
      .o_full (exec_full),
      .i_pop  (read_fire),
      .o_data (exec_head),
      .o_empty(exec_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Two entries need no count, the registered flags say it all.
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The request is held until granted. Room it needs is counted from the
  // grant until its result leaves the result queue.
  assign o_dbuf_rd_valid = !exec_empty && (outstanding_r < RESULT_COUNT_W'(RESULT_DEPTH));
  assign o_dbuf_rd_trk = exec_head.trk;
  assign read_fire = o_dbuf_rd_valid && i_dbuf_rd_gnt;

  assign outstanding_nxt = outstanding_r + RESULT_COUNT_W'(read_fire) - RESULT_COUNT_W'(result_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= '0;
    else outstanding_r <= outstanding_nxt;
  end

  // ---------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------

  // The old line arrives two cycles after the grant
  logic        alu_wait_valid_r;
  exec_entry_t alu_wait_r;
  logic        alu_in_valid_r;
  exec_entry_t alu_in_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alu_wait_valid_r <= 1'b0;
      alu_in_valid_r   <= 1'b0;
    end else begin
      alu_wait_valid_r <= read_fire;
      alu_in_valid_r   <= alu_wait_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    alu_wait_r <= exec_head;
    alu_in_r   <= alu_wait_r;
  end

  result_entry_t alu_out;
  logic          alu_out_valid;

  th_atomic_alu u_alu (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (alu_in_valid_r),
      .i_trk       (alu_in_r.trk),
      .i_slot      (alu_in_r.slot),
      .i_opcode    (slot_opcode_r[alu_in_r.slot]),
      .i_size      (slot_size_r[alu_in_r.slot]),
      .i_offset    (slot_offset_r[alu_in_r.slot]),
      .i_operand   (slot_data_r[alu_in_r.slot]),
      .i_old_data  (i_dbuf_rd_data),
      .i_old_poison(i_dbuf_rd_poison),
      .o_valid     (alu_out_valid),
      .o_trk       (alu_out.trk),
      .o_slot      (alu_out.slot),
      .o_write     (alu_out.write),
      .o_quarter   (alu_out.quarter),
      .o_data      (alu_out.data),
      .o_be        (alu_out.be)
  );

  // ---------------------------------------------------------------------------
  // Result queue and write port
  // ---------------------------------------------------------------------------

  logic result_full;
  logic result_empty;

  th_fifo #(
      .WIDTH(RESULT_ENTRY_W),
      .DEPTH(RESULT_DEPTH)
  ) u_result_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (alu_out_valid),
      .i_data (alu_out),
      .o_full (result_full),
      .i_pop  (result_pop),
      .o_data (result_head),
      .o_empty(result_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is tracked by the outstanding count, which also covers the ALU.
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A failed compare or a poisoned old word leaves without a write.
  assign o_wr_valid = !result_empty && result_head.write;
  assign result_pop = !result_empty && (!result_head.write || i_wr_gnt);
  assign release_valid = result_pop;

  always_comb begin
    o_wr        = '0;
    o_wr.trk    = result_head.trk;
    o_wr.rank   = RANK_REQ;
    o_wr.be     = line_be_t'(result_head.be) << (QUARTER_BYTES * result_head.quarter);
    o_wr.poison = '0;
    o_wr.data   = {4{result_head.data}};
  end

  logic     done_valid_r;
  trk_idx_t done_trk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) done_valid_r <= 1'b0;
    else done_valid_r <= result_pop;
  end

  always_ff @(posedge i_clk) begin
    done_trk_r <= result_head.trk;
  end

  assign o_done_valid = done_valid_r;
  assign o_done_trk   = done_trk_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_alloc_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> (free_count_r != '0))
  else $error("th_atomic: allocation with no free slot");

  a_alloc_new_tracker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !trk_atomic_r[i_alloc_trk[TRK_IDX_W-1:0]])
  else $error("th_atomic: tracker %0d already holds a slot", i_alloc_trk);

  a_alloc_is_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> is_atomic(
      i_alloc_opcode
  ))
  else $error("th_atomic: allocation for opcode %0h", i_alloc_opcode);

  a_operand_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_opnd_valid |-> trk_atomic_r[i_opnd_trk[TRK_IDX_W-1:0]])
  else $error("th_atomic: operand for tracker %0d without a slot", i_opnd_trk);

  a_operand_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      opnd_valid_r |-> !slot_operand_r[opnd_slot_r])
  else $error("th_atomic: second operand for slot %0d", opnd_slot_r);

  a_exec_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exec_push |-> (trk_atomic_r[i_exec_trk[TRK_IDX_W-1:0]] && !slot_exec_r[exec_push_entry.slot]))
  else $error("th_atomic: execute for tracker %0d without a slot or twice", i_exec_trk);

  a_operand_before_alu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alu_in_valid_r |-> slot_operand_r[alu_in_r.slot])
  else $error("th_atomic: execute of slot %0d before its operand", alu_in_r.slot);

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count_r == SLOT_COUNT_W'(SLOTS - $countones(
      slot_busy_r
  )))
  else $error("th_atomic: free count disagrees with the slots");

  a_map_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      trk_atomic_r
  ) == $countones(
      slot_busy_r
  ))
  else $error("th_atomic: tracker map disagrees with the slots");

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r <= RESULT_COUNT_W'(RESULT_DEPTH))
  else $error("th_atomic: outstanding count above the result queue depth");

  a_result_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alu_out_valid |-> !result_full)
  else $error("th_atomic: result queue overflow");

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dbuf_rd_valid && !i_dbuf_rd_gnt) |=> (o_dbuf_rd_valid && $stable(
      o_dbuf_rd_trk
  )))
  else $error("th_atomic: read request dropped before its grant");

  a_write_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_valid && !i_wr_gnt) |=> (o_wr_valid && $stable(
      o_wr
  )))
  else $error("th_atomic: write request changed before its grant");

  a_release_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_valid |-> (slot_busy_r[result_head.slot] && slot_exec_r[result_head.slot] &&
      trk_atomic_r[result_head.trk[TRK_IDX_W-1:0]] && (trk_slot_r[result_head.trk[TRK_IDX_W-1:0]] == result_head.slot)))
  else $error("th_atomic: release of a slot that is not executing");
`endif

endmodule
