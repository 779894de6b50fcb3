// =============================================================================
// th_atomic_alu.sv : three-stage atomic operation pipeline
// =============================================================================

module th_atomic_alu
  import th_pkg::*;
#(
    localparam int unsigned QUARTER_BYTES = 16,
    localparam int unsigned QUARTER_W     = 8 * QUARTER_BYTES,
    localparam int unsigned HALF_W        = 2 * QUARTER_W,
    localparam int unsigned HALF_WORD_W   = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // stage 1: old line, operand and request attributes
    input logic                      i_valid,
    input trk_idx_t                  i_trk,
    input slot_t                     i_slot,
    input req_opcode_e               i_opcode,
    input req_size_e                 i_size,
    input logic         [       5:0] i_offset,
    input logic         [HALF_W-1:0] i_operand,    // flit half holding the operand
    input line_data_t                i_old_data,
    input line_poison_t              i_old_poison,

    // stage 3: result, one 16-byte quarter of the line
    output logic                         o_valid,
    output trk_idx_t                     o_trk,
    output slot_t                        o_slot,
    output logic                         o_write,
    output logic     [              1:0] o_quarter,
    output logic     [    QUARTER_W-1:0] o_data,
    output logic     [QUARTER_BYTES-1:0] o_be
);

  typedef logic [QUARTER_BYTES-1:0] quarter_be_t;
  typedef logic [QUARTER_W-1:0] quarter_data_t;

  // Bytes operated on, placed at bit 0. AtomicCompare writes half its size.
  function automatic quarter_be_t lane_mask(logic compare, req_size_e size);
    logic [3:0] log_bytes;
    log_bytes = compare ? 4'(size) - 4'd1 : 4'(size);
    return quarter_be_t'((17'd1 << (5'd1 << log_bytes)) - 17'd1);
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: quarter select and poison check
  // ---------------------------------------------------------------------------

  logic                s1_compare;
  logic                s1_swap;
  logic          [1:0] s1_touched_words;
  logic                s1_poisoned;
  quarter_data_t       s1_old;

  assign s1_compare = (i_opcode == REQ_ATOMIC_COMPARE);
  assign s1_swap = (i_opcode == REQ_ATOMIC_SWAP);
  assign s1_old = i_old_data[QUARTER_W*i_offset[5:4]+:QUARTER_W];

  // Only a 32-byte compare reads both words of its quarter.
  assign s1_touched_words = (s1_compare && (i_size == SIZE_32)) ? 2'b11 : (2'b01 << i_offset[3]);
  assign s1_poisoned = |(s1_touched_words & i_old_poison[2*i_offset[5:4]+:2]);

  logic                       s2_valid_r;
  trk_idx_t                   s2_trk_r;
  slot_t                      s2_slot_r;
  logic                       s2_compare_r;
  logic                       s2_swap_r;
  atomic_op_e                 s2_op_r;
  req_size_e                  s2_size_r;
  logic          [       5:0] s2_offset_r;
  logic                       s2_poisoned_r;
  quarter_data_t              s2_old_r;
  logic          [HALF_W-1:0] s2_operand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    s2_trk_r      <= i_trk;
    s2_slot_r     <= i_slot;
    s2_compare_r  <= s1_compare;
    s2_swap_r     <= s1_swap;
    s2_op_r       <= atomic_op_e'(i_opcode[2:0]);
    s2_size_r     <= i_size;
    s2_offset_r   <= i_offset;
    s2_poisoned_r <= s1_poisoned;
    s2_old_r      <= s1_old;
    s2_operand_r  <= i_operand;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: lane masks, 16-byte compare, operand alignment
  // ---------------------------------------------------------------------------

  quarter_be_t          s2_lanes;
  quarter_data_t        s2_value;  // operand quarter: compare value or arithmetic operand
  quarter_data_t        s2_swap_value;
  quarter_be_t          s2_byte_equal;
  logic                 s2_equal;

  logic          [63:0] s2_word_mask;
  logic          [63:0] s2_old_word;
  logic          [63:0] s2_operand_word;
  logic          [63:0] s2_sign_flip;
  logic                 s2_signed;

  assign s2_lanes = lane_mask(s2_compare_r, s2_size_r) << s2_offset_r[3:0];
  assign s2_value = s2_operand_r[QUARTER_W*s2_offset_r[4]+:QUARTER_W];

  for (genvar b = 0; b < QUARTER_BYTES; b++) begin : g_byte_compare
    assign s2_byte_equal[b] = (s2_old_r[8*b+:8] == s2_value[8*b+:8]);
  end

  assign s2_equal = &(s2_byte_equal | ~s2_lanes);

  // The swap value is the other half of the window. It sits above the
  // compare value when the address is the window's lower half and below it
  // otherwise, so it moves by the compared width into the compare lanes.
  always_comb begin
    case (s2_size_r)
      SIZE_2: s2_swap_value = s2_offset_r[0] ? (s2_value << 8) : (s2_value >> 8);
      SIZE_4: s2_swap_value = s2_offset_r[1] ? (s2_value << 16) : (s2_value >> 16);
      SIZE_8: s2_swap_value = s2_offset_r[2] ? (s2_value << 32) : (s2_value >> 32);
      SIZE_16: s2_swap_value = s2_offset_r[3] ? (s2_value << 64) : (s2_value >> 64);
      default:
      s2_swap_value = s2_offset_r[4] ? s2_operand_r[QUARTER_W-1:0] :
          s2_operand_r[HALF_W-1:QUARTER_W];
    endcase
  end

  for (genvar b = 0; b < 8; b++) begin : g_word_mask
    assign s2_word_mask[8*b+:8] = {8{s2_lanes[8*s2_offset_r[3]+b]}};
  end

  assign s2_old_word = s2_old_r[64*s2_offset_r[3]+:64] & s2_word_mask;
  assign s2_operand_word = s2_value[64*s2_offset_r[3]+:64] & s2_word_mask;

  // Inverting the lane's sign bit turns a signed compare into an unsigned one.
  assign s2_signed = s2_op_r inside {ATOMIC_SMAX, ATOMIC_SMIN};
  assign s2_sign_flip = s2_signed ? (s2_word_mask & ~(s2_word_mask >> 1)) : '0;

  logic                 s3_valid_r;
  trk_idx_t             s3_trk_r;
  slot_t                s3_slot_r;
  logic                 s3_compare_r;
  logic                 s3_swap_r;
  atomic_op_e           s3_op_r;
  logic                 s3_write_r;
  logic          [ 1:0] s3_quarter_r;
  quarter_be_t          s3_lanes_r;
  quarter_data_t        s3_swap_value_r;
  logic          [63:0] s3_old_r;
  logic          [63:0] s3_operand_r;
  logic          [63:0] s3_sign_flip_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s3_trk_r        <= s2_trk_r;
    s3_slot_r       <= s2_slot_r;
    s3_compare_r    <= s2_compare_r;
    s3_swap_r       <= s2_swap_r;
    s3_op_r         <= s2_op_r;
    s3_write_r      <= !s2_poisoned_r && (!s2_compare_r || s2_equal);
    s3_quarter_r    <= s2_offset_r[5:4];
    s3_lanes_r      <= s2_lanes;
    s3_swap_value_r <= s2_swap_value;
    s3_old_r        <= s2_old_word;
    s3_operand_r    <= s2_operand_word;
    s3_sign_flip_r  <= s2_sign_flip;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: arithmetic
  // ---------------------------------------------------------------------------

  // Operands are zero outside the lane, so carries and compares see only it.
  // The sum and the compare are split into 32-bit halves, the upper sum
  // selected by the lower carry, because a 64-bit carry chain misses the
  // clock before the result FIFO.
  logic [HALF_WORD_W-1:0] s3_old_low;
  logic [HALF_WORD_W-1:0] s3_old_high;
  logic [HALF_WORD_W-1:0] s3_operand_low;
  logic [HALF_WORD_W-1:0] s3_operand_high;
  logic [  HALF_WORD_W:0] s3_sum_low;
  logic [HALF_WORD_W-1:0] s3_sum_high;
  logic [HALF_WORD_W-1:0] s3_sum_high_carry;
  logic [           63:0] s3_sum;
  logic                   s3_less;
  logic [           63:0] s3_result;

  localparam logic [HALF_WORD_W-1:0] HALF_ONE = 1;

  assign s3_old_low = s3_old_r[HALF_WORD_W-1:0];
  assign s3_old_high = s3_old_r[63:HALF_WORD_W];
  assign s3_operand_low = s3_operand_r[HALF_WORD_W-1:0];
  assign s3_operand_high = s3_operand_r[63:HALF_WORD_W];

  assign s3_sum_low = {1'b0, s3_old_low} + {1'b0, s3_operand_low};
  assign s3_sum_high = s3_old_high + s3_operand_high;
  assign s3_sum_high_carry = s3_old_high + s3_operand_high + HALF_ONE;
  assign s3_sum = {
    s3_sum_low[HALF_WORD_W] ? s3_sum_high_carry : s3_sum_high, s3_sum_low[HALF_WORD_W-1:0]
  };

  // Signed compare by the flipped sign bit, high half first
  logic [HALF_WORD_W-1:0] s3_left_low;
  logic [HALF_WORD_W-1:0] s3_left_high;
  logic [HALF_WORD_W-1:0] s3_right_low;
  logic [HALF_WORD_W-1:0] s3_right_high;

  assign s3_left_low = s3_old_low ^ s3_sign_flip_r[HALF_WORD_W-1:0];
  assign s3_left_high = s3_old_high ^ s3_sign_flip_r[63:HALF_WORD_W];
  assign s3_right_low = s3_operand_low ^ s3_sign_flip_r[HALF_WORD_W-1:0];
  assign s3_right_high = s3_operand_high ^ s3_sign_flip_r[63:HALF_WORD_W];

  assign s3_less = (s3_left_high < s3_right_high) ||
      ((s3_left_high == s3_right_high) && (s3_left_low < s3_right_low));

  always_comb begin
    case (s3_op_r)
      ATOMIC_ADD:               s3_result = s3_sum;
      ATOMIC_CLR:               s3_result = s3_old_r & ~s3_operand_r;
      ATOMIC_EOR:               s3_result = s3_old_r ^ s3_operand_r;
      ATOMIC_SET:               s3_result = s3_old_r | s3_operand_r;
      ATOMIC_SMAX, ATOMIC_UMAX: s3_result = s3_less ? s3_operand_r : s3_old_r;
      default:                  s3_result = s3_less ? s3_old_r : s3_operand_r;
    endcase
    if (s3_swap_r) s3_result = s3_operand_r;
  end

  // The result word is repeated across the quarter and the byte enables pick
  // out the lane.
  assign o_valid   = s3_valid_r;
  assign o_trk     = s3_trk_r;
  assign o_slot    = s3_slot_r;
  assign o_write   = s3_write_r;
  assign o_quarter = s3_quarter_r;
  assign o_data    = s3_compare_r ? s3_swap_value_r : {2{s3_result}};
  assign o_be      = s3_write_r ? s3_lanes_r : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_size_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> ((i_opcode == REQ_ATOMIC_COMPARE) ? (i_size inside {[SIZE_2 : SIZE_32]}) :
      (i_size inside {[SIZE_1 : SIZE_8]})))
  else $error("th_atomic_alu: illegal size %0d for opcode %0h", i_size, i_opcode);

  a_opcode_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> is_atomic(i_opcode))
  else $error("th_atomic_alu: opcode %0h is not an atomic", i_opcode);

  // AtomicCompare is aligned to half its size, the compare value's size
  a_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> ((i_offset & (((6'd1 << i_size) >> (i_opcode == REQ_ATOMIC_COMPARE)) - 6'd1))
                   == '0))
  else $error("th_atomic_alu: offset %0d not aligned to size %0d", i_offset, i_size);

  a_lanes_in_quarter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> ((17'(lane_mask(
      s2_compare_r, s2_size_r
  )) << s2_offset_r[3:0]) < 17'h10000))
  else $error("th_atomic_alu: operated bytes leave their quarter");
`endif

endmodule
