// =============================================================================
// th_link_rx.sv : credited link receiver with flit buffer
// =============================================================================

module th_link_rx #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_enable,
    input  logic             i_flitv,
    input  logic [WIDTH-1:0] i_flit,
    output logic             o_lcrdv,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_flit,
    input  logic             i_pop
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Flit buffer
  // ---------------------------------------------------------------------------

  logic               buffer_full;
  logic               buffer_empty;
  logic [COUNT_W-1:0] buffer_count;

  // The slots are plain registers rather than an inferred memory. A link
  // buffer of eight flits is too shallow for a 32-row register file, and the
  // head flit is needed in the cycle it is popped, a cycle ahead of a macro read.
  th_fifo #(
      .WIDTH         (WIDTH),
      .DEPTH         (DEPTH),
      .REGISTER_SLOTS(1'b1)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_flitv),
      .i_data (i_flit),
      .o_full (buffer_full),
      .i_pop  (i_pop),
      .o_data (o_flit),
      .o_empty(buffer_empty),
      .o_count(buffer_count)
  );

  assign o_valid = !buffer_empty;

  // ---------------------------------------------------------------------------
  // Credit return
  // ---------------------------------------------------------------------------

  // Every slot starts owed and is paid out once i_enable is high
  logic [COUNT_W-1:0] owed_r;
  logic [COUNT_W-1:0] owed_nxt;
  logic               lcrdv_r;
  logic               lcrdv_nxt;

  assign lcrdv_nxt = i_enable && (owed_r != '0);
  assign owed_nxt  = owed_r - COUNT_W'(lcrdv_nxt) + COUNT_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r  <= COUNT_W'(DEPTH);
      lcrdv_r <= 1'b0;
    end else begin
      owed_r  <= owed_nxt;
      lcrdv_r <= lcrdv_nxt;
    end
  end

  assign o_lcrdv = lcrdv_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Credits seen by the partner and not yet used by a flit
  logic [COUNT_W-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) outstanding_r <= '0;
    else outstanding_r <= outstanding_r + COUNT_W'(lcrdv_r) - COUNT_W'(i_flitv);
  end

  a_flit_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flitv |-> (outstanding_r != '0))
  else $error("th_link_rx: flit arrived without a credit");

  a_pop_has_flit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("th_link_rx: pop with the buffer empty");

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flitv |-> (!buffer_full || i_pop))
  else $error("th_link_rx: flit arrived with the buffer full");

  // Every slot is exactly one of: owed, in the credit register, held by the
  // partner, or holding a flit
  a_credit_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((COUNT_W + 2)'(outstanding_r) + (COUNT_W + 2)'(lcrdv_r) + (COUNT_W + 2)'(buffer_count) +
      (COUNT_W + 2)'(owed_r)) == (COUNT_W + 2)'(DEPTH))
  else $error("th_link_rx: credits, flits and owed slots exceed depth");
`endif

endmodule
