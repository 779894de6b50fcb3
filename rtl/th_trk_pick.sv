// =============================================================================
// th_trk_pick.sv : registered round-robin pick over tracker entries
// =============================================================================

module th_trk_pick #(
    parameter int unsigned N               = 4,
    parameter int unsigned WIDTH           = 1,
    parameter bit          DATA_REGISTERED = 1'b0
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_ready,
    input  logic                 i_take,
    output logic                 o_valid,
    output logic [$clog2(N)-1:0] o_idx,
    output logic [$clog2(N)-1:0] o_read_idx,
    input  logic [    WIDTH-1:0] i_read_data,
    output logic [    WIDTH-1:0] o_data,
    output logic [    WIDTH-1:0] o_data_next
);

  localparam int unsigned IDX_W = $clog2(N);

  logic             valid_r;
  logic [IDX_W-1:0] idx_r;
  logic [    N-1:0] held_r;
  logic [    N-1:0] request;
  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             gnt_valid;
  logic             load;
  logic             load_r;
  logic             advance;
  logic [WIDTH-1:0] data_r;

  // ---------------------------------------------------------------------------
  // Pick
  // ---------------------------------------------------------------------------

  // The held entry is kept out of the pick, so the entry taken in this cycle
  // cannot be chosen again before its step clears at the next edge. Its mask
  // is the registered one-hot grant, which keeps an index decoder off the
  // path into the store's read address.
  assign request = i_ready & ~held_r;

  th_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request),
      .i_advance(advance),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_valid  (gnt_valid)
  );

  // ---------------------------------------------------------------------------
  // Held index
  // ---------------------------------------------------------------------------

  // An entry whose step stopped being ready while it was held (a cancelled
  // write drops its write steps) is dropped without issue. With
  // DATA_REGISTERED the entry is offered only once its fields sit in data_r,
  // a cycle after the load, so no user logic hangs on the store's read. The
  // ready bit of the held entry is read through the one-hot mask, because an
  // index multiplexer here sat on the path from the replay pick to the P0
  // choice and the tag addresses.
  logic held_valid;

  assign held_valid = |(i_ready & held_r);
  assign o_valid    = held_valid && (!DATA_REGISTERED || !load_r);
  assign o_idx      = idx_r;
  assign load       = !held_valid || i_take;

  // The pick loads in every idle cycle, but the pointer moves only past an
  // entry it actually granted.
  assign advance    = load && gnt_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      idx_r   <= '0;
      held_r  <= '0;
      load_r  <= 1'b0;
    end else begin
      load_r <= load;
      if (load) begin
        valid_r <= gnt_valid;
        idx_r   <= gnt_idx;
        held_r  <= gnt_valid ? gnt : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry fields
  // ---------------------------------------------------------------------------

  // The store is read at every pick, whether or not it is loaded, so the late
  // take reaches only flops here and never the store's address. The fields
  // read in a load cycle are kept while the entry is held.
  logic [WIDTH-1:0] read_data;

  assign o_read_idx  = gnt_idx;
  assign read_data   = load_r ? i_read_data : data_r;
  assign o_data      = DATA_REGISTERED ? data_r : read_data;
  assign o_data_next = read_data;

  always_ff @(posedge i_clk) begin
    data_r <= read_data;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("th_trk_pick: take without a valid pick");

  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |=> !(valid_r && (idx_r == $past(
      idx_r
  ))))
  else $error("th_trk_pick: entry %0d picked again after its take", $past(idx_r));

  a_held_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r == (valid_r ? ({{(N - 1) {1'b0}}, 1'b1} << idx_r) : '0))
  else $error("th_trk_pick: held mask does not match the held index");

  a_held_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> int'(idx_r) < int'(N))
  else $error("th_trk_pick: held index %0d out of range", idx_r);
`endif

endmodule
