// =============================================================================
// th_fv_fifo.sv : th_fifo ordering and count harness
// =============================================================================

module th_fv_fifo #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH = 3
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [WIDTH+2:0] i_stim,
    output logic [31:0]  o_hits
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  logic               push;
  logic               pop;
  logic               full;
  logic               empty;
  logic [WIDTH-1:0]   data_out;
  logic [COUNT_W-1:0] count;

  assign push = i_stim[0] && !full;
  assign pop  = i_stim[1] && !empty;

  th_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (i_stim[WIDTH+2:3]),
      .o_full (full),
      .i_pop  (pop),
      .o_data (data_out),
      .o_empty(empty),
      .o_count(count)
  );

  // ---------------------------------------------------------------------------
  // Reference count and one watched item
  // ---------------------------------------------------------------------------

  logic [COUNT_W-1:0] model_count_r;
  logic               watch_r;
  logic [WIDTH-1:0]   watch_data_r;
  logic [COUNT_W-1:0] ahead_r;
  logic               watch_start;
  logic               watch_out;
  logic [31:0]        hits_r;

  assign watch_start = push && i_stim[2] && !watch_r;
  assign watch_out   = watch_r && pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_count_r <= '0;
      watch_r       <= 1'b0;
      watch_data_r  <= '0;
      ahead_r       <= '0;
      hits_r        <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
      if (watch_start) begin
        watch_r      <= 1'b1;
        watch_data_r <= i_stim[WIDTH+2:3];
        ahead_r      <= model_count_r - COUNT_W'(pop);
      end else if (watch_out) begin
        watch_r <= 1'b0;
        hits_r  <= hits_r + 32'd1;
      end else if (watch_r && pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  assign o_hits = hits_r;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      p_count : assert (count == model_count_r);
      p_full : assert (full == (model_count_r == COUNT_W'(DEPTH)));
      p_empty : assert (empty == (model_count_r == '0));
      p_order : assert (!watch_out || (data_out == watch_data_r));
    end
  end
`else
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count == model_count_r);
  a_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full == (model_count_r == COUNT_W'(DEPTH)));
  a_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) empty == (model_count_r == '0));
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_out |-> data_out == watch_data_r);
`endif

endmodule
