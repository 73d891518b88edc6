// VCT-truncated cross multiplier

module cor_detect_cross
  import cor_pkg::*;
  import cor_detect_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_valid,
    input logic signed [FFT_W-1:0] i_multiplicand,
    input logic signed [FFT_W-1:0] i_multiplier,

    output logic o_valid,
    output logic signed [CROSS_PRODUCT_W-1:0] o_product
);

  // Rows of the array: one per multiplicand bit, one per bit of the doubled
  // column, and one of constants
  localparam int DOUBLED_ROWS = CROSS_KEEP_COL;
  localparam int ROWS = FFT_W + DOUBLED_ROWS + 1;

  // Baugh-Wooley constant, 2^17 for each inverted edge and 2^35 for the
  // sign, with the correction, cut to the product's columns
  localparam logic [CROSS_FULL_W-1:0] CONSTANT = (CROSS_FULL_W'(1) << FFT_W) +
      (CROSS_FULL_W'(1) << (CROSS_FULL_W - 1)) + CROSS_FULL_W'(CROSS_CORRECTION);
  localparam cross_row_t CONSTANT_ROW = CONSTANT[CROSS_FULL_W-1:CROSS_LSB];

  // Count the rows left after some levels of 3:2 compression
  function automatic int rows_after(int levels);
    int count;
    count = ROWS;
    for (int level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  // Count the levels that bring the array down to two rows
  function automatic int levels_to_two();
    int levels;
    levels = 0;
    for (int level = 0; level < ROWS; level++) begin
      if (rows_after(level) > 2) levels = level + 1;
    end
    return levels;
  endfunction

  localparam int LEVELS = levels_to_two();

  // Take one Baugh-Wooley partial product, inverted where exactly one
  // operand bit is a sign bit
  function automatic logic partial(logic [FFT_W-1:0] multiplicand, logic [FFT_W-1:0] multiplier,
                                   int row, int multiplier_bit);
    logic term;
    term = multiplicand[row] & multiplier[multiplier_bit];
    if ((row == FFT_W - 1) != (multiplier_bit == FFT_W - 1)) term = ~term;
    return term;
  endfunction

  cross_row_t array_rows[ROWS];
  // Split per row, because each level reads the level above it
  cross_row_t heap[LEVELS+1][ROWS]  /* verilator split_var */;
  cross_row_t sum_r;
  cross_row_t carry_r;
  cross_row_t product_r;
  logic [CROSS_STAGES-1:0] valid_r;

  // Form the kept columns
  always_comb begin
    for (int row = 0; row < FFT_W; row++) begin
      array_rows[row] = '0;
      for (int multiplier_bit = 0; multiplier_bit < FFT_W; multiplier_bit++) begin
        if (row + multiplier_bit >= CROSS_KEEP_COL) begin
          array_rows[row][row+multiplier_bit-CROSS_LSB] =
              partial(i_multiplicand, i_multiplier, row, multiplier_bit);
        end
      end
    end

    // Count the first dropped column one place up, standing in for the
    // carries of the columns below it
    for (int row = 0; row < DOUBLED_ROWS; row++) begin
      array_rows[FFT_W+row] = '0;
      array_rows[FFT_W+row][CROSS_KEEP_COL-CROSS_LSB] =
          partial(i_multiplicand, i_multiplier, row, CROSS_KEEP_COL - 1 - row);
    end

    array_rows[ROWS-1] = CONSTANT_ROW;
  end

  // Compress the rows three into two per level
  assign heap[0] = array_rows;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int IN_ROWS = rows_after(level);
    localparam int TRIPLES = IN_ROWS / 3;
    localparam int OUT_ROWS = rows_after(level + 1);

    for (genvar triple = 0; triple < TRIPLES; triple++) begin : g_triple
      cross_row_t first;
      cross_row_t second;
      cross_row_t third;
      assign first = heap[level][3*triple];
      assign second = heap[level][3*triple+1];
      assign third = heap[level][3*triple+2];
      assign heap[level+1][2*triple] = first ^ second ^ third;
      assign heap[level+1][2*triple+1] =
          ((first & second) | (first & third) | (second & third)) << 1;
    end

    for (genvar row = 3 * TRIPLES; row < IN_ROWS; row++) begin : g_pass
      assign heap[level+1][row-TRIPLES] = heap[level][row];
    end

    for (genvar row = OUT_ROWS; row < ROWS; row++) begin : g_spare
      assign heap[level+1][row] = '0;
    end
  end

  // Register the carry-save pair
  always_ff @(posedge clk) begin
    sum_r   <= heap[LEVELS][0];
    carry_r <= heap[LEVELS][1];
  end

  // Resolve the carries
  always_ff @(posedge clk) begin
    product_r <= sum_r + carry_r;
  end

  // Track valid beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[CROSS_STAGES-2:0], i_valid};
    end
  end

  assign o_valid   = valid_r[CROSS_STAGES-1];
  assign o_product = product_r;

`ifndef SYNTHESIS
  // Check a product against the exact one and the array's error bound
  function automatic bit within_bound(logic signed [CROSS_PRODUCT_W-1:0] product,
                                      logic signed [FFT_W-1:0] multiplicand,
                                      logic signed [FFT_W-1:0] multiplier);
    longint error;
    error = (longint'(product) <<< CROSS_LSB) - longint'(multiplicand) * longint'(multiplier);
    return error >= longint'(CROSS_ERROR_MIN) && error <= longint'(CROSS_ERROR_MAX);
  endfunction

  // The array reduces to two rows in the first stage, and the correction
  // has no bit below the product's LSB
  initial begin
    assert (rows_after(LEVELS) == 2)
    else $error("cor_detect_cross: %0d rows left after %0d levels", rows_after(LEVELS), LEVELS);
    assert (CROSS_LSB <= CROSS_KEEP_COL && CROSS_CORRECTION % (1 << CROSS_LSB) == 0)
    else $error("cor_detect_cross: correction %0d below column %0d", CROSS_CORRECTION, CROSS_LSB);
  end

  // Every beat leaves exactly CROSS_STAGES clocks after it entered
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_valid |-> ##CROSS_STAGES o_valid);

  a_gap_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !i_valid |-> ##CROSS_STAGES !o_valid);

  // The truncated product stays within the array's error bound
  a_error_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_valid |-> within_bound(
      o_product, $past(i_multiplicand, CROSS_STAGES), $past(i_multiplier, CROSS_STAGES)
  ));
`endif

endmodule
