// =============================================================================
// th_reset_pipe.sv : reset register, per-unit reset copies, port hold
// =============================================================================

module th_reset_pipe #(
    parameter int unsigned COPIES       = 17,
    parameter int unsigned CREDIT_PORTS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic [COPIES-1:0] o_rst_n,
    output logic              o_ports_open,

    input  logic [CREDIT_PORTS-1:0] i_credit,
    output logic [CREDIT_PORTS-1:0] o_credit
);

  // A partner may return a credit in each of the two cycles that the units
  // spend in reset after the port has left it.
  localparam int unsigned HELD_MAX = 2;
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 1);

  logic              port_rst_n_r;
  logic [COPIES-1:0] copy_rst_n_r;
  logic              gate_rst_n_r;
  logic              units_open;

  // Port register
  always_ff @(posedge i_clk) port_rst_n_r <= i_rst_n;

  // Per-unit copies
  // Every copy is kept as a flop of its own, so that synthesis does not merge
  // them back into one net that spans the block.
  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    (* keep *)
    always_ff @(posedge i_clk) copy_rst_n_r[copy] <= port_rst_n_r;
  end

  (* keep *)
  always_ff @(posedge i_clk) gate_rst_n_r <= port_rst_n_r;

  assign o_rst_n    = copy_rst_n_r;
  assign units_open = port_rst_n_r && gate_rst_n_r;

  // Output gate
  // The handshake outputs are gated by i_rst_n itself and by both register
  // stages, so they stay low from the first cycle i_rst_n is low until every
  // unit has taken its reset, however short the pulse. The path from i_rst_n
  // is port to port and is timed in the block netlist within the 20% of the
  // period that the two 40% port budgets leave.
  assign o_ports_open = i_rst_n && units_open;

  // ---------------------------------------------------------------------------
  // Transmit credit hold
  // ---------------------------------------------------------------------------

  // A credit that arrives while the units are still in reset, or about to
  // enter it, is counted here and passed on once they are out.
  logic [CREDIT_PORTS-1:0][HELD_W-1:0] held_r;
  logic [CREDIT_PORTS-1:0][HELD_W-1:0] held_nxt;

  for (genvar port = 0; port < CREDIT_PORTS; port++) begin : g_credit
    always_comb begin
      held_nxt[port] = held_r[port];
      if (!units_open) held_nxt[port] = held_r[port] + HELD_W'(i_credit[port]);
      else if (!i_credit[port] && (held_r[port] != '0)) held_nxt[port] = held_r[port] - 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) held_r[port] <= '0;
      else held_r[port] <= held_nxt[port];
    end

    assign o_credit[port] = units_open && (i_credit[port] || (held_r[port] != '0));
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_copies_follow_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ({copy_rst_n_r, gate_rst_n_r} == {(COPIES + 1) {$past(
      port_rst_n_r
  )}}))
  else $error("th_reset_pipe: a reset copy differs from the port register a cycle earlier");

  a_units_out_of_reset_when_open :
  assert property (@(posedge i_clk) o_ports_open |-> (&copy_rst_n_r))
  else $error("th_reset_pipe: ports open while a unit is in reset");

  for (genvar port = 0; port < CREDIT_PORTS; port++) begin : g_held_bound
    a_held_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) held_r[port] <= HELD_W'(HELD_MAX))
    else $error("th_reset_pipe: %0d credits held on port %0d", held_r[port], port);
  end
`endif

endmodule
