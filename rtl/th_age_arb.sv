// =============================================================================
// th_age_arb.sv : oldest-first arbiter over an age matrix
// =============================================================================

module th_age_arb #(
    parameter int unsigned N        = 4,
    parameter int unsigned FLAT_MAX = 16,
    parameter bit          NEXT     = 1'b0
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_set_valid,
    input  logic [$clog2(N)-1:0] i_set_idx,
    input  logic                 i_clr_valid,
    input  logic [$clog2(N)-1:0] i_clr_idx,
    input  logic [        N-1:0] i_req,
    output logic [        N-1:0] o_gnt,
    output logic [$clog2(N)-1:0] o_gnt_idx,
    output logic                 o_valid,
    output logic [        N-1:0] o_next_gnt,
    output logic [$clog2(N)-1:0] o_next_idx,
    output logic                 o_next_valid
);

  if (N < 2) begin : g_bad_n
    $error("th_age_arb N must be at least 2");
  end

  localparam int unsigned IDX_W = $clog2(N);

  // Past FLAT_MAX entries the pick runs in two levels of GROUP entries
  localparam int unsigned GROUP = 16;

  // Constant mask of the indices above one entry
  function automatic logic [N-1:0] above_mask(int unsigned index);
    logic [N-1:0] result;
    for (int unsigned i = 0; i < N; i++) result[i] = (i > index);
    return result;
  endfunction

  // Constant mask of the indices that have one index bit set
  function automatic logic [N-1:0] index_bit_mask(int unsigned index_bit);
    logic [N-1:0] result;
    for (int unsigned i = 0; i < N; i++) result[i] = ((i >> index_bit) & 1) == 1;
    return result;
  endfunction

  // OR of N vectors as a balanced tree of log2(N) levels
  function automatic logic [N-1:0] or_tree(logic [N-1:0] terms[N]);
    logic [N-1:0] partial[N];
    partial = terms;
    for (int unsigned stride = 1; stride < N; stride = stride * 2) begin
      for (int unsigned k = 0; k + stride < N; k += 2 * stride) begin
        partial[k] = partial[k] | partial[k+stride];
      end
    end
    return partial[0];
  endfunction

  // ---------------------------------------------------------------------------
  // Age matrix
  // ---------------------------------------------------------------------------

  // older_r[a][b] for b > a is set when entry a is older than entry b. Only the
  // upper triangle is stored, and the bits at and below the diagonal are tied
  // to zero. Reset orders the entries by index, which is a valid total order.
  logic [N-1:0] older_r   [N];
  logic [N-1:0] older_nxt [N];
  logic [N-1:0] set_onehot;

  assign set_onehot = i_set_valid ? ({{(N - 1) {1'b0}}, 1'b1} << i_set_idx) : '0;

  // A set entry becomes younger than every other
  for (genvar a = 0; a < N; a++) begin : g_older
    localparam logic [N-1:0] ABOVE = above_mask(a);

    assign older_nxt[a] = (set_onehot[a] ? '0 : (older_r[a] | set_onehot)) & ABOVE;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) older_r[a] <= ABOVE;
      else older_r[a] <= older_nxt[a];
    end
  end

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  if (N <= FLAT_MAX) begin : g_flat

    // An entry loses to a lower-index requester that is older, found by
    // column, or to a higher-index requester that is older, found along its
    // own row.
    logic [N-1:0] lower_terms      [N];
    logic [N-1:0] older_lower_req;
    logic [N-1:0] older_higher_req;

    for (genvar a = 0; a < N; a++) begin : g_blocked
      localparam logic [N-1:0] ABOVE = above_mask(a);

      assign lower_terms[a]      = i_req[a] ? older_r[a] : '0;
      assign older_higher_req[a] = |(i_req & ~older_r[a] & ABOVE);
    end

    assign older_lower_req = or_tree(lower_terms);
    assign o_gnt = i_req & ~older_lower_req & ~older_higher_req;

    for (genvar b = 0; b < IDX_W; b++) begin : g_index
      localparam logic [N-1:0] INDEX_BIT_MASK = index_bit_mask(b);
      assign o_gnt_idx[b] = |(o_gnt & INDEX_BIT_MASK);
    end

  end else begin : g_two_level

    // Each entry checks the requesters of every group, its own included, as
    // one term per group, and the terms are ANDed. No step waits for another
    // group's winner.
    localparam int unsigned GROUPS = (N + GROUP - 1) / GROUP;
    localparam int unsigned PADDED = GROUPS * GROUP;

    typedef logic [GROUP-1:0] slot_vec_t;

    logic      [PADDED-1:0] request;
    logic      [PADDED-1:0] older_pad [PADDED];
    slot_vec_t              slot_grant[GROUPS];

    if (PADDED > N) begin : g_request_pad
      assign request = {{(PADDED - N) {1'b0}}, i_req};
    end else begin : g_request_exact
      assign request = i_req;
    end

    // The matrix widened to whole groups, with no age beyond N
    for (genvar a = 0; a < PADDED; a++) begin : g_pad
      if (a < N && PADDED > N) begin : g_row
        assign older_pad[a] = {{(PADDED - N) {1'b0}}, older_r[a]};
      end else if (a < N) begin : g_row_exact
        assign older_pad[a] = older_r[a];
      end else begin : g_none
        assign older_pad[a] = '0;
      end
    end

    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      for (genvar i = 0; i < GROUP; i++) begin : g_slot
        logic [GROUPS-1:0] group_clear;

        for (genvar h = 0; h < GROUPS; h++) begin : g_other_group
          slot_vec_t older;

          for (genvar j = 0; j < GROUP; j++) begin : g_other
            if (h * GROUP + j < g * GROUP + i) begin : g_below
              assign older[j] = older_pad[h*GROUP+j][g*GROUP+i];
            end else if (h * GROUP + j > g * GROUP + i) begin : g_above
              assign older[j] = !older_pad[g*GROUP+i][h*GROUP+j];
            end else begin : g_self
              assign older[j] = 1'b0;
            end
          end

          assign group_clear[h] = !(|(request[h*GROUP+:GROUP] & older));
        end

        assign slot_grant[g][i] = request[g*GROUP+i] && (&group_clear);
      end
    end

    for (genvar i = 0; i < N; i++) begin : g_grant
      assign o_gnt[i] = slot_grant[i/GROUP][i%GROUP];
    end

    for (genvar b = 0; b < IDX_W; b++) begin : g_index
      localparam logic [N-1:0] INDEX_BIT_MASK = index_bit_mask(b);
      assign o_gnt_idx[b] = |(o_gnt & INDEX_BIT_MASK);
    end

  end

  // The matrix is a total order, so any request is granted
  assign o_valid = |i_req;

  // ---------------------------------------------------------------------------
  // Next oldest requester
  // ---------------------------------------------------------------------------

  // The requester with exactly one older requester, which is the grant once
  // the current grant is taken away. Every entry sees its older requesters at
  // once, so this runs beside the grant rather than after it.
  if (NEXT) begin : g_next
    logic [N-1:0] older_request[N];

    // Two flags per node of a balanced tree: any bit set, more than one set
    function automatic logic exactly_one(logic [N-1:0] value);
      logic [N-1:0] any;
      logic [N-1:0] many;
      any  = value;
      many = '0;
      for (int unsigned stride = 1; stride < N; stride = stride * 2) begin
        for (int unsigned k = 0; k + stride < N; k += 2 * stride) begin
          many[k] = many[k] | many[k+stride] | (any[k] & any[k+stride]);
          any[k]  = any[k] | any[k+stride];
        end
      end
      return any[0] && !many[0];
    endfunction

    for (genvar a = 0; a < N; a++) begin : g_entry
      for (genvar b = 0; b < N; b++) begin : g_other
        if (b < a) begin : g_below
          assign older_request[a][b] = i_req[b] && older_r[b][a];
        end else if (b > a) begin : g_above
          assign older_request[a][b] = i_req[b] && !older_r[a][b];
        end else begin : g_self
          assign older_request[a][b] = 1'b0;
        end
      end

      assign o_next_gnt[a] = i_req[a] && exactly_one(older_request[a]);
    end

    for (genvar b = 0; b < IDX_W; b++) begin : g_next_index
      localparam logic [N-1:0] INDEX_BIT_MASK = index_bit_mask(b);
      assign o_next_idx[b] = |(o_next_gnt & INDEX_BIT_MASK);
    end

    assign o_next_valid = |o_next_gnt;

  end else begin : g_no_next
    assign o_next_gnt   = '0;
    assign o_next_idx   = '0;
    assign o_next_valid = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Entries set and not yet cleared
  logic [N-1:0] live_r;
  logic [N-1:0] clr_onehot;

  assign clr_onehot = i_clr_valid ? ({{(N - 1) {1'b0}}, 1'b1} << i_clr_idx) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) live_r <= '0;
    else live_r <= (live_r & ~clr_onehot) | set_onehot;
  end

  a_request_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req & ~live_r) == '0)
  else $error("th_age_arb: request from an entry that is not set");

  a_clear_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clr_valid |-> live_r[i_clr_idx])
  else $error("th_age_arb: clear of an entry that is not set");

  a_set_clear_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_set_valid && i_clr_valid) |-> (i_set_idx != i_clr_idx))
  else $error("th_age_arb: set and clear of one entry in one cycle");

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_set_valid || (int'(i_set_idx) < N)) && (!i_clr_valid || (int'(i_clr_idx) < N)))
  else $error("th_age_arb: index out of range");

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_gnt))
  else $error("th_age_arb: grant not one-hot");

  // An empty grant under requests means the matrix lost its total order
  a_next_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_next_gnt))
  else $error("th_age_arb: next grant not one-hot");

  a_next_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_next_gnt & o_gnt) == '0)
  else $error("th_age_arb: next grant equals the grant");

  a_next_when_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) NEXT |-> (o_next_valid == ($countones(
      i_req
  ) > 1)))
  else $error("th_age_arb: two requests but no next grant");

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (i_req != '0))
  else $error("th_age_arb: requests but no grant");
`endif

endmodule
