// =============================================================================
// th_fv_rr_arb.sv : th_rr_arb grant order and progress harness
// =============================================================================

module th_fv_rr_arb #(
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
  // Requests and unit
  // ---------------------------------------------------------------------------

  // Each request bit toggles when its stimulus bit is set in a change cycle, so
  // random stimulus holds requests for several cycles.
  logic [    N-1:0] req_r;
  logic [    N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;
  logic             valid;
  logic             advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) req_r <= '0;
    else if (i_stim[63]) req_r <= req_r ^ i_stim[N-1:0];
  end

  assign advance = i_stim[62] && valid;

  th_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (req_r),
      .i_advance(advance),
      .o_gnt    (gnt),
      .o_gnt_idx(gnt_idx),
      .o_valid  (valid)
  );

  // ---------------------------------------------------------------------------
  // Reference pointer
  // ---------------------------------------------------------------------------

  // The search starts at the index after the last taken grant, from 0 after
  // reset, and wraps.
  logic [IDX_W-1:0] start_r;
  logic [    N-1:0] expected_gnt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) start_r <= '0;
    else if (advance) start_r <= (int'(gnt_idx) == N - 1) ? '0 : gnt_idx + 1'b1;
  end

  always_comb begin
    expected_gnt = '0;
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned candidate;
      candidate = (int'(start_r) + k) % N;
      if ((expected_gnt == '0) && req_r[candidate]) expected_gnt[candidate] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Waits of one watched requester
  // ---------------------------------------------------------------------------

  logic [ IDX_W-1:0] watch_idx_r;
  logic [WAIT_W-1:0] waits_r;
  logic [      31:0] hits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_idx_r <= IDX_W'(i_stim[IDX_W+7:8] % N);
      waits_r     <= '0;
      hits_r      <= '0;
    end else if (!req_r[watch_idx_r] || (advance && gnt[watch_idx_r])) begin
      waits_r <= '0;
      if (advance && gnt[watch_idx_r] && (waits_r != '0)) hits_r <= hits_r + 32'd1;
    end else if (advance) begin
      waits_r <= waits_r + 1'b1;
    end
  end

  assign o_hits = hits_r;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // p_onehot    at most one grant
  // p_requested every grant has a request
  // p_valid     a grant whenever any request is up
  // p_index     the index names the grant
  // p_order     the grant is the first requester at or after the pointer
  // p_progress  a held request is passed over by at most N-1 taken grants
  logic index_ok;
  assign index_ok = !valid || gnt[gnt_idx];

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      p_onehot : assert ((gnt & (gnt - 1'b1)) == '0);
      p_requested : assert ((gnt & ~req_r) == '0);
      p_valid : assert (valid == (req_r != '0));
      p_index : assert (index_ok);
      p_order : assert (gnt == expected_gnt);
      p_progress : assert (waits_r <= WAIT_W'(N - 1));
    end
  end
`else
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(gnt));
  a_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (gnt & ~req_r) == '0);
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (req_r != '0));
  a_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid |-> gnt[gnt_idx]);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gnt == expected_gnt);
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waits_r <= WAIT_W'(N - 1));
`endif

endmodule
