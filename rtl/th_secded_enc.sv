// =============================================================================
// th_secded_enc.sv : Hsiao SECDED check bit generator
// =============================================================================

module th_secded_enc #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = th_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  if (CHECK_W != th_secded_pkg::check_width(DATA_W)) begin : g_bad_check_w
    $error("th_secded_enc CHECK_W does not match DATA_W");
  end

  // ---------------------------------------------------------------------------
  // Parity matrix rows
  // ---------------------------------------------------------------------------

  logic [DATA_W-1:0] row_mask[CHECK_W];

  for (genvar d = 0; d < DATA_W; d++) begin : g_column
    localparam logic [th_secded_pkg::MAX_CHECK_W-1:0] COLUMN = th_secded_pkg::column(CHECK_W, d);
    for (genvar c = 0; c < CHECK_W; c++) begin : g_bit
      assign row_mask[c][d] = COLUMN[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Check bits
  // ---------------------------------------------------------------------------

  for (genvar c = 0; c < CHECK_W; c++) begin : g_check
    assign o_check[c] = ^(i_data & row_mask[c]);
  end

endmodule
