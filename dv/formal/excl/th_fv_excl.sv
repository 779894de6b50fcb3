// =============================================================================
// th_fv_excl.sv : th_excl non-snoopable monitor harness
// =============================================================================

module th_fv_excl
  import th_pkg::*;
#(
    parameter int unsigned LPIDS = 3,
    parameter int unsigned LINES = 2
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [63:0] i_stim,
    output logic [31:0] o_hits
);

  typedef enum logic [1:0] {
    PASS_OTHER      = 2'd0,
    PASS_EXCL_LOAD  = 2'd1,
    PASS_EXCL_STORE = 2'd2,
    PASS_WRITE      = 2'd3
  } pass_kind_e;

  // ---------------------------------------------------------------------------
  // Pass pipeline
  // ---------------------------------------------------------------------------

  // One pass may enter P1 per cycle. A pass never enters while an earlier pass
  // to its line is in P2 or P3, as at P0 of the slice.
  logic       p1_valid;
  line_addr_t p1_addr;
  lpid_t      p1_lpid;
  pass_kind_e p1_kind;
  logic       p2_valid_r;
  line_addr_t p2_addr_r;
  lpid_t      p2_lpid_r;
  pass_kind_e p2_kind_r;
  logic       p3_valid_r;
  line_addr_t p3_addr_r;
  lpid_t      p3_lpid_r;
  pass_kind_e p3_kind_r;
  logic       p3_passed_r;
  logic       pass;

  assign p1_addr  = line_addr_t'(i_stim[7:0] % LINES);
  assign p1_lpid  = lpid_t'(i_stim[15:8] % LPIDS);
  assign p1_kind  = pass_kind_e'(i_stim[17:16]);
  assign p1_valid = i_stim[18] &&
      !(p2_valid_r && (p2_addr_r == p1_addr)) && !(p3_valid_r && (p3_addr_r == p1_addr));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r  <= 1'b0;
      p3_valid_r  <= 1'b0;
      p2_addr_r   <= '0;
      p2_lpid_r   <= '0;
      p2_kind_r   <= PASS_OTHER;
      p3_addr_r   <= '0;
      p3_lpid_r   <= '0;
      p3_kind_r   <= PASS_OTHER;
      p3_passed_r <= 1'b0;
    end else begin
      p2_valid_r  <= p1_valid;
      p2_addr_r   <= p1_addr;
      p2_lpid_r   <= p1_lpid;
      p2_kind_r   <= p1_kind;
      p3_valid_r  <= p2_valid_r;
      p3_addr_r   <= p2_addr_r;
      p3_lpid_r   <= p2_lpid_r;
      p3_kind_r   <= p2_kind_r;
      p3_passed_r <= pass;
    end
  end

  logic p2_excl;
  logic p2_excl_store;
  logic p3_write;

  assign p2_excl       = p2_valid_r && ((p2_kind_r == PASS_EXCL_LOAD) || (p2_kind_r == PASS_EXCL_STORE));
  assign p2_excl_store = p2_valid_r && (p2_kind_r == PASS_EXCL_STORE);
  assign p3_write = p3_valid_r &&
      ((p3_kind_r == PASS_WRITE) || ((p3_kind_r == PASS_EXCL_STORE) && p3_passed_r));

  th_excl u_excl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_p1_valid    (p1_valid),
      .i_p1_addr     (p1_addr),
      .i_p1_src      ('0),
      .i_p1_lpid     (p1_lpid),
      .i_p2_excl     (p2_excl),
      .i_p2_snoopable(1'b0),
      .i_p2_sf_hit   (1'b0),
      .i_p2_presence ('0),
      .o_p2_pass     (pass),
      .i_p3_valid    (p3_valid_r),
      .i_p3_excl_load(p3_valid_r && (p3_kind_r == PASS_EXCL_LOAD)),
      .i_p3_write    (p3_write),
      .i_p3_addr     (p3_addr_r),
      .i_p3_lpid     (p3_lpid_r),
      .i_p3_copy_back(1'b0),
      .i_p3_trk      ('0),
      .i_cb_valid    (1'b0),
      .i_cb_trk      ('0),
      .i_cb_dirty    (1'b0)
  );

  // ---------------------------------------------------------------------------
  // Reference monitor
  // ---------------------------------------------------------------------------

  // An exclusive load sets its LPID's entry. A write, or a passing exclusive
  // store, clears the other LPIDs' entries on its line, and the store also
  // clears its own. The pass in P3 is older than the pass in P2, so P2 is
  // judged on the entries after the P3 update.
  logic       entry_valid_r  [LPIDS];
  line_addr_t entry_addr_r   [LPIDS];
  logic       entry_valid_nxt[LPIDS];
  line_addr_t entry_addr_nxt [LPIDS];
  logic       expected_pass;

  always_comb begin
    for (int unsigned l = 0; l < LPIDS; l++) begin
      entry_valid_nxt[l] = entry_valid_r[l];
      entry_addr_nxt[l]  = entry_addr_r[l];
      if (p3_valid_r && (p3_kind_r == PASS_EXCL_LOAD)) begin
        if (int'(p3_lpid_r) == l) begin
          entry_valid_nxt[l] = 1'b1;
          entry_addr_nxt[l]  = p3_addr_r;
        end
      end else if (p3_write && (entry_addr_r[l] == p3_addr_r)) begin
        if ((int'(p3_lpid_r) != l) || (p3_kind_r == PASS_EXCL_STORE)) entry_valid_nxt[l] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned l = 0; l < LPIDS; l++) begin
        entry_valid_r[l] <= 1'b0;
        entry_addr_r[l]  <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < LPIDS; l++) begin
        entry_valid_r[l] <= entry_valid_nxt[l];
        entry_addr_r[l]  <= entry_addr_nxt[l];
      end
    end
  end

  assign expected_pass = entry_valid_nxt[p2_lpid_r] && (entry_addr_nxt[p2_lpid_r] == p2_addr_r);

  // Passing stores per line since the line's last exclusive load
  logic [1:0] passes_r[LINES];
  logic [31:0] hits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned a = 0; a < LINES; a++) passes_r[a] <= '0;
      hits_r <= '0;
    end else begin
      for (int unsigned a = 0; a < LINES; a++) begin
        if (p3_valid_r && (int'(p3_addr_r) == a) && (p3_kind_r == PASS_EXCL_LOAD)) passes_r[a] <= '0;
        else if (p3_valid_r && (int'(p3_addr_r) == a) && (p3_kind_r == PASS_EXCL_STORE) &&
                 p3_passed_r && (passes_r[a] != 2'd3))
          passes_r[a] <= passes_r[a] + 2'd1;
      end
      if (p2_excl_store && pass) hits_r <= hits_r + 32'd1;
    end
  end

  assign o_hits = hits_r;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // p_monitor  an exclusive store passes exactly when its LPID's entry holds
  //            its line
  // p_race     between two exclusive loads to a line, at most one exclusive
  //            store to it passes
  logic monitor_ok;
  logic race_ok;

  assign monitor_ok = !p2_excl_store || (pass == expected_pass);
  always_comb begin
    race_ok = 1'b1;
    for (int unsigned a = 0; a < LINES; a++) if (passes_r[a] > 2'd1) race_ok = 1'b0;
  end

`ifdef FORMAL
  logic init_r = 1'b1;
  always_ff @(posedge i_clk) init_r <= 1'b0;
  always_comb if (init_r) assume (!i_rst_n);

  always_ff @(posedge i_clk) begin
    if (i_rst_n && !init_r) begin
      p_monitor : assert (monitor_ok);
      p_race : assert (race_ok);
    end
  end
`else
  a_monitor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_excl_store |-> pass == expected_pass);
  a_race :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) race_ok);
`endif

endmodule
