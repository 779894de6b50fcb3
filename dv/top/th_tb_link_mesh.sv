// =============================================================================
// th_tb_link_mesh.sv : one mesh channel with credited links to the slice
// =============================================================================

module th_tb_link_mesh
  import th_pkg::*;
#(
    parameter int unsigned W         = REQ_FLIT_W,
    parameter int unsigned NODES     = 128,
    parameter int unsigned HOME_NODE = 32,
    parameter bit          HOME_RX   = 1'b1,
    parameter bit          HOME_TX   = 1'b1,
    parameter string       NAME      = "req"
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input longint             i_cycle,
    input logic   [NODES-1:0] i_node_present,

    // testbench nodes
    input  logic           i_node_valid[NODES],
    input  logic   [W-1:0] i_node_flit [NODES],
    output logic           o_node_valid[NODES],
    output logic   [W-1:0] o_node_flit [NODES],
    output longint         o_node_time [NODES],

    // slice receive channel
    output logic         o_rx_flitv,
    output logic [W-1:0] o_rx_flit,
    input  logic         i_rx_lcrdv,

    // slice transmit channel
    input  logic         i_tx_flitv,
    input  logic [W-1:0] i_tx_flit,
    output logic         o_tx_lcrdv
);

  localparam int unsigned TGT_MSB = W - 1;
  localparam int unsigned SRC_MSB = W - 1 - NODE_W;

  typedef struct {
    logic [W-1:0] flit;
    longint       sent;
    longint       due;
  } entry_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  entry_t to_node                                                 [NODES] [$];
  entry_t to_home                                                 [    $];
  int     stall_pct;
  int     delay_min;
  int     delay_max;
  longint last_due                                                [NODES];
  longint last_home_due                                           [NODES];
  int     rx_credits;  // credits the slice has given and not used
  int     tx_credits;  // credits given to the slice and not used
  int     rx_credits_max;
  int     tx_credits_max;
  longint rx_flits;
  longint tx_flits;
  longint first_rx_credit;
  longint deliveries;
  int     reset_edges = 0;
  bit     tx_credit_hold = 1'b0;

  // transmit credit limit and hold window, and a source held on the way in
  int     tx_credit_limit;
  longint tx_hold_from = -1;
  longint tx_hold_until = -1;
  int     held_source = -1;
  longint held_source_until = -1;

  initial begin
    if (!$value$plusargs("STALL_PCT=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("MESH_DELAY_MIN=%d", delay_min)) delay_min = 2;
    if (!$value$plusargs("MESH_DELAY_MAX=%d", delay_max)) delay_max = 4;
    if (!$value$plusargs({"TX_CREDITS_", NAME.toupper(), "=%d"}, tx_credit_limit))
      tx_credit_limit = int'(LINK_TX_CREDITS);
  end

  function automatic logic stall();
    return ($urandom_range(99) < stall_pct);
  endfunction

  function automatic longint transit_due(longint sent);
    return sent + longint'($urandom_range(delay_max, delay_min)) - 1;
  endfunction

  // Each flit gets its own transit time, but never overtakes an earlier flit
  // to the same target.
  function automatic void push_node(entry_t entry);
    node_id_t tgt;
    tgt       = target_of(entry.flit);
    entry.due = transit_due(entry.sent);
    if (entry.due < last_due[tgt]) entry.due = last_due[tgt];
    last_due[tgt] = entry.due;
    to_node[tgt].push_back(entry);
  endfunction

  // Flits to the slice keep their order per source only, so flits of
  // different sources can pass each other in transit.
  function automatic void push_home(entry_t entry, int source);
    entry.due = transit_due(entry.sent);
    if (entry.due < last_home_due[source]) entry.due = last_home_due[source];
    last_home_due[source] = entry.due;
    to_home.push_back(entry);
  endfunction

  // First flit to the slice whose transit has ended, or -1. An earlier flit
  // of the same source is never due later, so it is always taken first.
  function automatic int home_ready(longint now);
    foreach (to_home[i])
    if (to_home[i].due <= now && !source_held(source_of(to_home[i].flit), now)) return i;
    return -1;
  endfunction

  function automatic logic source_held(node_id_t source, longint now);
    return int'(source) == held_source && now < held_source_until;
  endfunction

  function automatic logic tx_held(longint now);
    return now >= tx_hold_from && now < tx_hold_until;
  endfunction

  function automatic node_id_t target_of(logic [W-1:0] flit);
    return flit[TGT_MSB-:NODE_W];
  endfunction

  function automatic node_id_t source_of(logic [W-1:0] flit);
    return flit[SRC_MSB-:NODE_W];
  endfunction

  // ---------------------------------------------------------------------------
  // Routing, credits and delivery
  // ---------------------------------------------------------------------------

  int num_nodes;
  initial num_nodes = NODES;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (to_node[n]) to_node[n].delete();
      foreach (last_due[n]) last_due[n] = 0;
      foreach (last_home_due[n]) last_home_due[n] = 0;
      to_home.delete();
      rx_credits      = 0;
      tx_credits      = 0;
      rx_credits_max  = 0;
      tx_credits_max  = 0;
      rx_flits        = 0;
      tx_flits        = 0;
      deliveries      = 0;
      first_rx_credit = -1;
      o_rx_flitv <= 1'b0;
      o_rx_flit  <= '0;
      o_tx_lcrdv <= 1'b0;
      for (int n = 0; n < num_nodes; n++) begin
        o_node_valid[n] <= 1'b0;
        o_node_flit[n]  <= '0;
        o_node_time[n]  <= 0;
      end
      // The reset is synchronous, so outputs are checked from the second edge.
      if (reset_edges > 0 && i_tx_flitv) $fatal(1, "mesh %s: slice sent a flit during reset", NAME);
      if (reset_edges > 0 && i_rx_lcrdv)
        $fatal(1, "mesh %s: slice returned a credit during reset", NAME);
      reset_edges++;
    end else begin
      entry_t entry;
      int     ready;
      reset_edges = 0;

      // flits from testbench nodes
      for (int n = 0; n < num_nodes; n++) begin
        if (i_node_valid[n]) begin
          entry.flit = i_node_flit[n];
          entry.sent = i_cycle;
          if (source_of(entry.flit) != node_id_t'(n))
            $fatal(
                1, "mesh %s: node %0d sent a flit with source %0d", NAME, n, source_of(entry.flit)
            );
          if (target_of(entry.flit) == node_id_t'(HOME_NODE)) begin
            if (!HOME_RX)
              $fatal(1, "mesh %s: node %0d sent to the slice, which has no receiver", NAME, n);
            push_home(entry, n);
          end else begin
            if (!i_node_present[target_of(entry.flit)])
              $fatal(
                  1, "mesh %s: node %0d sent to absent node %0d", NAME, n, target_of(entry.flit)
              );
            push_node(entry);
          end
        end
      end

      // slice transmit side
      if (i_tx_flitv) begin
        if (!HOME_TX) $fatal(1, "mesh %s: unexpected flit from the slice", NAME);
        if (tx_credits == 0) $fatal(1, "mesh %s: slice sent a flit without a credit", NAME);
        tx_credits--;
        tx_flits++;
        entry.flit = i_tx_flit;
        entry.sent = i_cycle;
        if (source_of(entry.flit) != node_id_t'(HOME_NODE))
          $fatal(1, "mesh %s: slice flit carries source %0d", NAME, source_of(entry.flit));
        if (!i_node_present[target_of(entry.flit)])
          $fatal(1, "mesh %s: slice sent to absent node %0d", NAME, target_of(entry.flit));
        push_node(entry);
      end
      if (HOME_TX && tx_credits < tx_credit_limit && !tx_credit_hold && !tx_held(i_cycle) &&
          !stall()) begin
        o_tx_lcrdv <= 1'b1;
        tx_credits++;
        if (tx_credits > tx_credits_max) tx_credits_max = tx_credits;
      end else begin
        o_tx_lcrdv <= 1'b0;
      end

      // slice receive side
      if (i_rx_lcrdv) begin
        if (!HOME_RX) $fatal(1, "mesh %s: unexpected credit from the slice", NAME);
        if (first_rx_credit < 0) first_rx_credit = i_cycle;
        rx_credits++;
        if (rx_credits > rx_credits_max) rx_credits_max = rx_credits;
        if (rx_credits > int'(LINK_RX_DEPTH))
          $fatal(
              1,
              "mesh %s: slice returned %0d credits for a %0d-flit buffer",
              NAME,
              rx_credits,
              LINK_RX_DEPTH
          );
      end
      ready = home_ready(i_cycle);
      if (ready >= 0 && rx_credits > 0 && !stall()) begin
        entry = to_home[ready];
        to_home.delete(ready);
        o_rx_flitv <= 1'b1;
        o_rx_flit  <= entry.flit;
        rx_credits--;
        rx_flits++;
      end else begin
        o_rx_flitv <= 1'b0;
      end

      // delivery to testbench nodes, one flit per node per cycle
      for (int n = 0; n < num_nodes; n++) begin
        if (to_node[n].size() > 0 && to_node[n][0].due <= i_cycle && !stall()) begin
          entry = to_node[n].pop_front();
          o_node_valid[n] <= 1'b1;
          o_node_flit[n]  <= entry.flit;
          o_node_time[n]  <= entry.sent;
          deliveries++;
        end else begin
          o_node_valid[n] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queries for tests
  // ---------------------------------------------------------------------------

  function automatic int queued();
    int count = to_home.size();
    foreach (to_node[n]) count += to_node[n].size();
    return count;
  endfunction

  function automatic int home_credits();
    return rx_credits;
  endfunction

  // Flits from one source wait in the mesh for a number of cycles
  function automatic void hold_source(int source, longint now, int cycles);
    held_source       = source;
    held_source_until = now + longint'(cycles);
  endfunction

  // No transmit credit is returned to the slice in this window
  function automatic void hold_tx_credits(longint from, int cycles);
    tx_hold_from  = from;
    tx_hold_until = from + longint'(cycles);
  endfunction

  // Credits the slice holds on its transmit side
  function automatic int slice_tx_credits();
    return tx_credits;
  endfunction

  // While held, no transmit credit is returned to the slice
  function automatic void hold_tx_credits_until_release(bit on);
    tx_credit_hold = on;
  endfunction

endmodule
