// =============================================================================
// th_fifo.sv : synchronous FIFO with registered flags
// =============================================================================

module th_fifo #(
    parameter int unsigned WIDTH          = 32,
    parameter int unsigned DEPTH          = 4,
    parameter bit          REGISTER_SLOTS = 1'b0
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_push,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_full,
    input  logic                       i_pop,
    output logic [          WIDTH-1:0] o_data,
    output logic                       o_empty,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  if (DEPTH < 2) begin : g_bad_depth
    $error("th_fifo DEPTH must be at least 2");
  end

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  // ---------------------------------------------------------------------------
  // Pointers, count and flags
  // ---------------------------------------------------------------------------

  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               full_r;
  logic               full_nxt;
  logic               empty_r;
  logic               empty_nxt;

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;

    if (i_push) wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + PTR_W'(1);
    if (i_pop) rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + PTR_W'(1);

    count_nxt = count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    full_nxt  = (count_nxt == FULL_COUNT);
    empty_nxt = (count_nxt == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      full_r   <= 1'b0;
      empty_r  <= 1'b1;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      full_r   <= full_nxt;
      empty_r  <= empty_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  if (REGISTER_SLOTS) begin : g_slots
    logic [DEPTH-1:0][WIDTH-1:0] slots_r;

    for (genvar s = 0; s < DEPTH; s++) begin : g_slot
      always_ff @(posedge i_clk) begin
        if (i_push && (wr_ptr_r == PTR_W'(s))) slots_r[s] <= i_data;
      end
    end

    assign o_data = slots_r[rd_ptr_r];

  end else begin : g_array
    logic [WIDTH-1:0] entries_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_push) entries_r[wr_ptr_r] <= i_data;
    end

    assign o_data = entries_r[rd_ptr_r];
  end

  assign o_full  = full_r;
  assign o_empty = empty_r;
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_push && full_r) |-> i_pop)
  else $error("th_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !empty_r)
  else $error("th_fifo: pop while empty");

  if ((2 ** COUNT_W) != DEPTH + 1) begin : g_range_check
    a_count_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT)
    else $error("th_fifo: count above depth");
  end

  a_flags_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (full_r == (count_r == FULL_COUNT)) && (empty_r == (count_r == '0)))
  else $error("th_fifo: flags disagree with count");

  // Write pointer sits count entries past the read pointer, modulo depth
  logic [COUNT_W:0] pointer_distance;
  assign pointer_distance = (COUNT_W + 1)'(rd_ptr_r) + (COUNT_W + 1)'(count_r);

  a_pointers_match_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (COUNT_W + 1)'(wr_ptr_r) == ((pointer_distance >= (COUNT_W + 1)'(DEPTH)) ?
      pointer_distance - (COUNT_W + 1)'(DEPTH) : pointer_distance))
  else $error("th_fifo: pointers disagree with count");
`endif

endmodule
