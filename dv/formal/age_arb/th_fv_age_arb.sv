// =============================================================================
// th_fv_age_arb.sv : th_age_arb oldest-first and progress harness
// =============================================================================

module th_fv_age_arb #(
    parameter int unsigned N = 4
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [63:0] i_stim,
    output logic [31:0] o_hits
);

  localparam int unsigned IDX_W  = $clog2(N);
  localparam int unsigned WAIT_W = $clog2(N) + 1;

  // ---------------------------------------------------------------------------
  // Legal stimulus
  // ---------------------------------------------------------------------------

  // Requests come only from set entries, a clear names a set entry, and one
  // entry is never set and cleared in the same cycle.
  logic [    N-1:0] live_r;
  logic [    N-1:0] req_r;
  logic             set_valid;
  logic [IDX_W-1:0] set_idx;
  logic             clr_valid;
  logic [IDX_W-1:0] clr_idx;
  logic [    N-1:0] req;

  // Half the clears name the granted entry, so random stimulus also takes
  // grants.
  logic [IDX_W-1:0] gnt_idx;

  assign set_idx   = i_stim[IDX_W-1:0];
  assign clr_idx   = i_stim[34] ? gnt_idx : i_stim[IDX_W+15:16];
  assign set_valid = i_stim[32] && (int'(set_idx) < N);
  assign clr_valid = i_stim[33] && (int'(clr_idx) < N) && live_r[clr_idx] &&
      !(set_valid && (set_idx == clr_idx));
  assign req       = req_r & live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
      req_r  <= '0;
    end else begin
      for (int unsigned e = 0; e < N; e++) begin
        if (set_valid && (int'(set_idx) == e)) live_r[e] <= 1'b1;
        else if (clr_valid && (int'(clr_idx) == e)) live_r[e] <= 1'b0;
      end
      if (i_stim[63]) req_r <= req_r ^ i_stim[N+39:40];
    end
  end

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  logic [    N-1:0] gnt;
  logic             valid;

  th_age_arb #(
      .N(N)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_set_valid(set_valid),
      .i_set_idx  (set_idx),
      .i_clr_valid(clr_valid),
      .i_clr_idx  (clr_idx),
      .i_req      (req),
      .o_gnt      (gnt),
      .o_gnt_idx  (gnt_idx),
      .o_valid    (valid)
  );

  // ---------------------------------------------------------------------------
  // Reference age order
  // ---------------------------------------------------------------------------

  // older_r[a][b] is set when a was set before b. A set entry becomes younger
  // than every other.
  logic [N-1:0] older_r[N];
  logic [N-1:0] expected_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned a = 0; a < N; a++) older_r[a] <= '0;
    end else if (set_valid) begin
      for (int unsigned a = 0; a < N; a++) begin
        if (int'(set_idx) == a) older_r[a] <= '0;
        else older_r[a][set_idx] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < N; a++) begin
      logic beaten;
      beaten = 1'b0;
      for (int unsigned b = 0; b < N; b++) beaten = beaten | (req[b] && older_r[b][a]);
      expected_gnt[a] = req[a] && !beaten;
    end
  end

  // ---------------------------------------------------------------------------
  // Waits of one watched entry
  // ---------------------------------------------------------------------------

  // A wait is a grant to another entry that is taken, that is cleared in the
  // same cycle, while the watched entry requests.
  logic [ IDX_W-1:0] watch_idx_r;
  logic [WAIT_W-1:0] waits_r;
  logic [      31:0] hits_r;
  logic              taken;

  assign taken = valid && clr_valid && (clr_idx == gnt_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_idx_r <= IDX_W'(i_stim[IDX_W+7:8] % N);
      waits_r     <= '0;
      hits_r      <= '0;
    end else if (!req[watch_idx_r] || (set_valid && (set_idx == watch_idx_r)) ||
                 (taken && gnt[watch_idx_r])) begin
      waits_r <= '0;
      if (taken && gnt[watch_idx_r] && (waits_r != '0)) hits_r <= hits_r + 32'd1;
    end else if (taken) begin
      waits_r <= waits_r + 1'b1;
    end
  end

  assign o_hits = hits_r;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // p_onehot    at most one grant
  // p_valid     a grant whenever any request is up
  // p_index     the index names the grant
  // p_order     the grant is the requester set longest ago
  // p_progress  a held request waits for at most N-1 taken grants
  logic index_ok;
  assign index_ok = !valid || gnt[gnt_idx];

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      p_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
      p_valid : assert (valid == (req != '0));
      p_index : assert (index_ok);
      p_order : assert (gnt == expected_gnt);
      p_progress : assert (waits_r <= WAIT_W'(N - 1));
    end
  end
`else
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt));
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (req != '0));
  a_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> gnt[gnt_idx]);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt == expected_gnt);
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waits_r <= WAIT_W'(N - 1));
`endif

endmodule
