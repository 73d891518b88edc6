// Truncated complex twiddle multiplier

module cor_fft_cmul
  import cor_pkg::*;
  import cor_fft_pkg::*;
  import cor_fft_const_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input cor_iq18_t i_data,
    input logic signed [TW_W-1:0] i_tw_re,
    input logic signed [TW_W-1:0] i_tw_im,
    output logic o_valid,
    output cor_iq18_t o_data,
    output logic o_sat
);

  localparam int PROD_W = FFT_W + TW_W;
  localparam int GROUPS = 3;
  localparam int GROUP_ROWS = FFT_W / GROUPS;
  localparam int PRODUCTS = 4;
  localparam int SUM_W = PROD_W + 2;
  localparam logic [PROD_W-1:0] BW_CONSTANT = (PROD_W'(1) << (FFT_W - 1)) + (PROD_W'(1) << (TW_W - 1)) + (PROD_W'(1) << (PROD_W - 1));
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (TW_FRAC - 1);

  // Sum a group of Baugh-Wooley rows, dropping the low columns and adding the
  // first dropped column once more one place up, as in the variable-correction
  // truncation of the thesis chapter "Opérateurs matériels pour l'évaluation
  // de fonctions multiples", section 1.5.2
  function automatic logic [PROD_W-1:0] row_group(logic [FFT_W-1:0] multiplicand,
                                                  logic [TW_W-1:0] multiplier, int first_row);
    logic [PROD_W-1:0] total;
    logic [PROD_W-1:0] row;
    logic [PROD_W-1:0] correction;
    logic partial;
    total = '0;
    for (int row_index = first_row; row_index < first_row + GROUP_ROWS; row_index++) begin
      row = '0;
      correction = '0;
      for (int column = 0; column < TW_W; column++) begin
        partial = multiplicand[row_index] & multiplier[column];
        if ((row_index == FFT_W - 1) != (column == TW_W - 1)) begin
          partial = ~partial;
        end
        if (row_index + column >= MUL_DROP_COLS) begin
          row[row_index+column] = partial;
        end else if (row_index + column == MUL_DROP_COLS - 1) begin
          correction[MUL_DROP_COLS] = partial;
        end
      end
      // Add the correction bit on its own, because the row's kept bit of
      // the same column already sits in that place
      total = total + row + correction;
    end
    return total;
  endfunction

  logic [PRODUCTS-1:0][FFT_W-1:0] multiplicand;
  logic [PRODUCTS-1:0][TW_W-1:0] multiplier;
  logic [PRODUCTS-1:0][GROUPS-1:0][PROD_W-1:0] group_r;
  logic [PRODUCTS-1:0][PROD_W-1:0] product_r;
  logic signed [SUM_W-1:0] real_sum;
  logic signed [SUM_W-1:0] imag_sum;
  logic [FFT_W:0] real_fit;
  logic [FFT_W:0] imag_fit;
  logic [2:0] valid_r;

  // Pair the operands of re*re, im*im, re*im, im*re
  assign multiplicand = {i_data.q, i_data.i, i_data.q, i_data.i};
  assign multiplier   = {i_tw_re, i_tw_im, i_tw_im, i_tw_re};

  // Sum row groups
  always_ff @(posedge clk) begin
    for (int product = 0; product < PRODUCTS; product++) begin
      for (int group = 0; group < GROUPS; group++) begin
        group_r[product][group] <=
            row_group(multiplicand[product], multiplier[product], group * GROUP_ROWS);
      end
    end
  end

  // Add the groups and the array constant
  always_ff @(posedge clk) begin
    for (int product = 0; product < PRODUCTS; product++) begin
      product_r[product] <= group_r[product][0] + group_r[product][1] + group_r[product][2] + BW_CONSTANT;
    end
  end

  // Combine, round and clamp
  assign real_sum = SUM_W'(signed'(product_r[0])) - SUM_W'(signed'(product_r[1])) + ROUND_HALF;
  assign imag_sum = SUM_W'(signed'(product_r[2])) + SUM_W'(signed'(product_r[3])) + ROUND_HALF;
  assign real_fit = clamp(WIDE_W'(real_sum >>> TW_FRAC));
  assign imag_fit = clamp(WIDE_W'(imag_sum >>> TW_FRAC));

  always_ff @(posedge clk) begin
    o_data.i <= real_fit[FFT_W-1:0];
    o_data.q <= imag_fit[FFT_W-1:0];
    o_sat <= valid_r[1] && (real_fit[FFT_W] || imag_fit[FFT_W]);
  end

  // Track valid beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  assign o_valid = valid_r[2];

endmodule
