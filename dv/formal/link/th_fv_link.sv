// =============================================================================
// th_fv_link.sv : th_link_tx to th_link_rx delivery and credit harness
// =============================================================================

module th_fv_link #(
    parameter int unsigned WIDTH       = 4,
    parameter int unsigned DEPTH       = 2,
    parameter int unsigned MAX_CREDITS = 3
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [63:0] i_stim,
    output logic [31:0] o_hits
);

  localparam int unsigned CREDIT_W = $clog2(MAX_CREDITS + 1);
  localparam int unsigned COUNT_W  = $clog2(DEPTH + 1) + 1;

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  logic             send;
  logic             pop_request;
  logic             watch_request;
  logic             enable;
  logic [WIDTH-1:0] data_in;

  assign send          = i_stim[0];
  assign pop_request   = i_stim[1];
  assign watch_request = i_stim[2];
  assign enable        = i_stim[3];
  assign data_in       = i_stim[4+:WIDTH];

  // ---------------------------------------------------------------------------
  // Transmitter, wire and receiver
  // ---------------------------------------------------------------------------

  logic                ready;
  logic                flitv;
  logic [   WIDTH-1:0] flit;
  logic                lcrdv;
  logic [CREDIT_W-1:0] credits;
  logic                valid;
  logic [   WIDTH-1:0] data_out;
  logic                pop;
  logic                accept;

  assign accept = send && ready;
  assign pop    = pop_request && valid;

  th_link_tx #(
      .WIDTH      (WIDTH),
      .MAX_CREDITS(MAX_CREDITS)
  ) u_tx (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (send),
      .i_flit   (data_in),
      .o_ready  (ready),
      .o_flitv  (flitv),
      .o_flit   (flit),
      .i_lcrdv  (lcrdv),
      .o_credits(credits)
  );

  th_link_rx #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rx (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(enable),
      .i_flitv (flitv),
      .i_flit  (flit),
      .o_lcrdv (lcrdv),
      .o_valid (valid),
      .o_flit  (data_out),
      .i_pop   (pop)
  );

  // ---------------------------------------------------------------------------
  // Port-level counts
  // ---------------------------------------------------------------------------

  // A freed slot stays owed until its credit pulse has been counted by the
  // transmitter, so the pulse on the wire is still counted as owed.
  logic [COUNT_W-1:0] owed_r;
  logic [COUNT_W-1:0] buffered_r;
  logic [COUNT_W-1:0] in_link_r;
  logic               enable_r;
  logic               spare_owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r       <= COUNT_W'(DEPTH);
      buffered_r   <= '0;
      in_link_r    <= '0;
      enable_r     <= 1'b0;
      spare_owed_r <= 1'b0;
    end else begin
      owed_r       <= owed_r + COUNT_W'(pop) - COUNT_W'(lcrdv);
      buffered_r   <= buffered_r + COUNT_W'(flitv) - COUNT_W'(pop);
      in_link_r    <= in_link_r + COUNT_W'(accept) - COUNT_W'(pop);
      enable_r     <= enable;
      spare_owed_r <= owed_r > COUNT_W'(lcrdv);
    end
  end

  logic [COUNT_W+1:0] credit_sum;
  assign credit_sum = (COUNT_W + 2)'(credits) + (COUNT_W + 2)'(flitv) + (COUNT_W + 2)'(buffered_r) +
      (COUNT_W + 2)'(owed_r);

  // ---------------------------------------------------------------------------
  // One watched flit
  // ---------------------------------------------------------------------------

  logic             watch_r;
  logic [WIDTH-1:0] watch_data_r;
  logic [COUNT_W-1:0] ahead_r;
  logic             watch_start;
  logic             watch_out;
  logic [31:0]      hits_r;

  assign watch_start = accept && watch_request && !watch_r;
  assign watch_out   = watch_r && pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r      <= 1'b0;
      watch_data_r <= '0;
      ahead_r      <= '0;
      hits_r       <= '0;
    end else begin
      if (watch_start) begin
        watch_r      <= 1'b1;
        watch_data_r <= data_in;
        ahead_r      <= in_link_r - COUNT_W'(pop);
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

  // p_order       the watched flit leaves the receiver intact, after exactly
  //               the flits accepted before it
  // p_credits     credits, flit on the wire, buffered flits and owed slots
  //               add up to the receive depth
  // p_no_overflow the buffer never holds more than its depth
  // p_valid       the receiver shows a flit exactly when one is buffered
  // p_send        a transmitter holding a credit takes its flit
  // p_return      an owed credit is returned in the cycle after enable
`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      p_order : assert (!watch_out || (data_out == watch_data_r));
      p_credits : assert (credit_sum == (COUNT_W + 2)'(DEPTH));
      p_no_overflow : assert (buffered_r <= COUNT_W'(DEPTH));
      p_valid : assert (valid == (buffered_r != '0));
      p_send : assert (!(send && (credits != '0)) || ready);
      p_return : assert (!(enable_r && spare_owed_r) || lcrdv);
    end
  end
`else
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) watch_out |-> data_out == watch_data_r);
  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_sum == (COUNT_W + 2)'(DEPTH));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) buffered_r <= COUNT_W'(DEPTH));
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid == (buffered_r != '0));
  a_send :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (send && (credits != '0)) |-> ready);
  a_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (enable_r && spare_owed_r) |-> lcrdv);
`endif

endmodule
