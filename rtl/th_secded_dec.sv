// =============================================================================
// th_secded_dec.sv : Hsiao SECDED syndrome, correction and flags
// =============================================================================

module th_secded_dec #(
    parameter int unsigned DATA_W  = 64,
    parameter int unsigned CHECK_W = th_secded_pkg::check_width(DATA_W)
) (
    input  logic [ DATA_W-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [ DATA_W-1:0] o_data,
    output logic [CHECK_W-1:0] o_check,
    output logic               o_error,
    output logic               o_single,
    output logic               o_double
);

  if (CHECK_W != th_secded_pkg::check_width(DATA_W)) begin : g_bad_check_w
    $error("th_secded_dec CHECK_W does not match DATA_W");
  end

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------

  logic [CHECK_W-1:0] expected_check;
  logic [CHECK_W-1:0] syndrome;

  th_secded_enc #(
      .DATA_W (DATA_W),
      .CHECK_W(CHECK_W)
  ) u_encode (
      .i_data (i_data),
      .o_check(expected_check)
  );

  assign syndrome = expected_check ^ i_check;

  // ---------------------------------------------------------------------------
  // Column match and correction
  // ---------------------------------------------------------------------------

  logic [ DATA_W-1:0] data_flip;
  logic [CHECK_W-1:0] check_flip;

  for (genvar d = 0; d < DATA_W; d++) begin : g_data
    localparam logic [th_secded_pkg::MAX_CHECK_W-1:0] COLUMN = th_secded_pkg::column(CHECK_W, d);
    assign data_flip[d] = (syndrome == COLUMN[CHECK_W-1:0]);
  end

  for (genvar c = 0; c < CHECK_W; c++) begin : g_check
    assign check_flip[c] = (syndrome == CHECK_W'(1 << c));
  end

  assign o_data   = i_data ^ data_flip;
  assign o_check  = i_check ^ check_flip;

  // Flags
  assign o_error  = |syndrome;
  assign o_single = |{data_flip, check_flip};
  assign o_double = o_error && !o_single;

endmodule
