// =============================================================================
// th_secded_pkg.sv : SECDED code width and parity matrix columns
// =============================================================================

package th_secded_pkg;

  // Widest check field the column search covers
  localparam int unsigned MAX_CHECK_W = 16;

  // Hamming bits r with 2**r >= data_w + r + 1, plus overall parity
  function automatic int unsigned check_width(int unsigned data_w);
    int unsigned hamming_bits;
    hamming_bits = 1;
    for (int unsigned r = MAX_CHECK_W - 1; r >= 1; r--) begin
      if ((2 ** r) >= data_w + r + 1) hamming_bits = r;
    end
    return hamming_bits + 1;
  endfunction

  // Hsiao column of one data bit. Columns are the odd-weight values of weight
  // three or more, taken lowest weight first and then in increasing value, so
  // every row stays close to the same fan-in.
  function automatic logic [MAX_CHECK_W-1:0] column(int unsigned check_w, int unsigned index);
    logic        [MAX_CHECK_W-1:0] result;
    int unsigned                   found;
    result = '0;
    found  = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (2 ** check_w); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) result = MAX_CHECK_W'(value);
          found++;
        end
      end
    end
    return result;
  endfunction

endpackage
