// Eighth-turn rotator with borrow-save constants

module cor_fft_rot8
  import cor_pkg::*;
  import cor_fft_pkg::*;
  import cor_fft_const_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input cor_iq18_t i_data,
    input logic [1:0] i_eighths,
    output logic o_valid,
    output cor_iq18_t o_data,
    output logic o_sat
);

  localparam int SPLIT = SQRT_HALF_DIGITS / 2;

  // Multiply by sqrt(1/2) with shifts and adds, in units of 2^-CONST_FRAC
  function automatic wide_t scale_digits(wide_t value, int first, int last);
    wide_t total;
    total = '0;
    for (int digit = first; digit < last; digit++) begin
      if (SQRT_HALF_NEG[digit]) begin
        total = total - (value <<< SQRT_HALF_SHIFT[digit]);
      end else begin
        total = total + (value <<< SQRT_HALF_SHIFT[digit]);
      end
    end
    return total;
  endfunction

  wide_t sum_r;
  wide_t diff_r;
  logic [1:0] eighths_r;
  logic [1:0] quarter_r[2];
  wide_t [1:0] real_part_r;
  wide_t [1:0] imag_part_r;
  logic odd_r;
  cor_iq18_t rotated_r;
  logic rotated_sat_r;
  cor_iq18_t quarter_data;
  logic quarter_sat;
  logic [3:0] valid_r;

  // Form x + y and y - x for the odd eighths
  always_ff @(posedge clk) begin
    if (i_eighths[0]) begin
      sum_r  <= wide_t'(i_data.i) + wide_t'(i_data.q);
      diff_r <= wide_t'(i_data.q) - wide_t'(i_data.i);
    end else begin
      sum_r  <= wide_t'(i_data.i);
      diff_r <= wide_t'(i_data.q);
    end
    eighths_r <= i_eighths;
  end

  // Add the digits in two groups
  always_ff @(posedge clk) begin
    if (eighths_r[0]) begin
      real_part_r[0] <= scale_digits(sum_r, 0, SPLIT);
      real_part_r[1] <= scale_digits(sum_r, SPLIT, SQRT_HALF_DIGITS);
      imag_part_r[0] <= scale_digits(diff_r, 0, SPLIT);
      imag_part_r[1] <= scale_digits(diff_r, SPLIT, SQRT_HALF_DIGITS);
    end else begin
      real_part_r[0] <= sum_r <<< CONST_FRAC;
      real_part_r[1] <= '0;
      imag_part_r[0] <= diff_r <<< CONST_FRAC;
      imag_part_r[1] <= '0;
    end
    odd_r <= eighths_r[0];
    quarter_r[0] <= eighths_r;
  end

  // Round and clamp
  always_ff @(posedge clk) begin
    logic [FFT_W:0] real_fit;
    logic [FFT_W:0] imag_fit;
    real_fit = clamp(round_shift(real_part_r[0] + real_part_r[1], 6'(CONST_FRAC)));
    imag_fit = clamp(round_shift(imag_part_r[0] + imag_part_r[1], 6'(CONST_FRAC)));
    rotated_r.i   <= real_fit[FFT_W-1:0];
    rotated_r.q   <= imag_fit[FFT_W-1:0];
    rotated_sat_r <= odd_r && (real_fit[FFT_W] || imag_fit[FFT_W]);
    quarter_r[1]  <= quarter_r[0];
  end

  // Turn a quarter more for eighths 2 and 3
  always_comb begin
    logic [IQ18_W:0] turned;
    turned = rotate_minus_j(rotated_r);
    quarter_data = rotated_r;
    quarter_sat = 1'b0;
    if (quarter_r[1][1]) begin
      quarter_data = turned[IQ18_W-1:0];
      quarter_sat  = turned[IQ18_W];
    end
  end

  always_ff @(posedge clk) begin
    o_data <= quarter_data;
    o_sat  <= valid_r[2] && (rotated_sat_r || quarter_sat);
  end

  // Track valid beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:0], i_valid};
    end
  end

  assign o_valid = valid_r[3];

endmodule
