// VCT-truncated squarer

module cor_detect_square
  import cor_detect_pkg::*;
(
    input  logic [   MAG_W-1:0] i_magnitude,
    output logic [SQUARE_W-1:0] o_square
);

  // Sum the kept columns of the square's partial-product array. Bit a[i] sits
  // in column 2i and the pair a[i] a[j], i < j, in column i + j + 1. The
  // result is in units of 2^SQUARE_DROP_COLS.
  always_comb begin
    o_square = '0;
    for (int i = 0; i < MAG_W; i++) begin
      for (int j = i; j < MAG_W; j++) begin
        int   column;
        logic term;
        column = (i == j) ? 2 * i : i + j + 1;
        term   = i_magnitude[i] & i_magnitude[j];
        if (column >= SQUARE_DROP_COLS) begin
          o_square = o_square + (SQUARE_W'(term) << (column - SQUARE_DROP_COLS));
        end else if (column == SQUARE_DROP_COLS - 1) begin
          // First dropped column, doubled to stand in for the carries below
          o_square = o_square + SQUARE_W'(term);
        end
      end
    end
  end

endmodule
