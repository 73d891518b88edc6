// Filter multiply and tap sum

module cor_pfb_mac
  import cor_pkg::*;
(
    input logic clk,

    // Tap samples and coefficients of one branch group
    input logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] i_hist_x,
    input logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] i_hist_y,
    input logic [NUM_TAPS-1:0][FFT_LANES-1:0][COEF_W-1:0] i_coef,
    input logic [PFB_SHIFT_W-1:0] i_shift,

    // Branch outputs, six clocks later
    output cor_iq18_t [FFT_LANES-1:0] o_x,
    output cor_iq18_t [FFT_LANES-1:0] o_y,
    output logic [NUM_POL*FFT_LANES-1:0] o_sat
);

  localparam int NUM_PARTS = 2;
  localparam int GROUP_TAPS = 3;
  localparam int NUM_GROUPS = NUM_TAPS / GROUP_TAPS;
  localparam int PROD_W = IQ_W + COEF_W;
  localparam int SUM1_W = PROD_W + 2;
  localparam int SUM2_W = SUM1_W + 1;
  localparam int SUM_W = PFB_ACC_W;
  localparam int NUM_SUMS = NUM_POL * FFT_LANES * NUM_PARTS;
  localparam logic signed [SUM_W-1:0] OUT_MAX = SUM_W'((1 << (FFT_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] OUT_MIN = -SUM_W'(1 << (FFT_W - 1));

  logic signed [IQ_W-1:0] sample[NUM_SUMS][NUM_TAPS];
  logic signed [PROD_W-1:0] prod_r[NUM_SUMS][NUM_TAPS];
  logic signed [SUM1_W-1:0] sum1_r[NUM_SUMS][NUM_GROUPS];
  logic signed [SUM2_W-1:0] sum2_r[NUM_SUMS][2];
  logic signed [SUM_W-1:0] acc_r[NUM_SUMS];
  logic signed [SUM_W-1:0] rnd_r[NUM_SUMS];
  logic signed [SUM_W-1:0] shifted[NUM_SUMS];
  logic [NUM_SUMS-1:0] clamp;
  logic signed [FFT_W-1:0] out[NUM_SUMS];
  logic signed [SUM_W-1:0] bias;

  // Unpack samples, index (pol, lane, part)
  always_comb begin
    for (int k = 0; k < NUM_TAPS; k++) begin
      for (int l = 0; l < FFT_LANES; l++) begin
        for (int part = 0; part < NUM_PARTS; part++) begin
          sample[(0*FFT_LANES+l)*NUM_PARTS+part][k] = i_hist_x[k][(l*NUM_PARTS+part)*IQ_W+:IQ_W];
          sample[(1*FFT_LANES+l)*NUM_PARTS+part][k] = i_hist_y[k][(l*NUM_PARTS+part)*IQ_W+:IQ_W];
        end
      end
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUMS; s++) begin
      for (int k = 0; k < NUM_TAPS; k++) begin
        prod_r[s][k] <= sample[s][k] * $signed(i_coef[k][(s/NUM_PARTS)%FFT_LANES]);
      end
    end
  end

  // Sum the taps in three stages
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUMS; s++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        sum1_r[s][g] <= SUM1_W'(prod_r[s][GROUP_TAPS*g]) + SUM1_W'(prod_r[s][GROUP_TAPS*g+1])
            + SUM1_W'(prod_r[s][GROUP_TAPS*g+2]);
      end
      sum2_r[s][0] <= SUM2_W'(sum1_r[s][0]) + SUM2_W'(sum1_r[s][1]);
      sum2_r[s][1] <= SUM2_W'(sum1_r[s][2]) + SUM2_W'(sum1_r[s][3]);
      acc_r[s] <= SUM_W'(sum2_r[s][0]) + SUM_W'(sum2_r[s][1]);
    end
  end

  // Add half an output step
  assign bias = (i_shift == '0) ? '0 : (SUM_W'(1) << (i_shift - 1'b1));

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SUMS; s++) begin
      rnd_r[s] <= acc_r[s] + bias;
    end
  end

  // Shift and saturate
  always_comb begin
    for (int s = 0; s < NUM_SUMS; s++) begin
      shifted[s] = rnd_r[s] >>> i_shift;
      clamp[s]   = (shifted[s] > OUT_MAX) || (shifted[s] < OUT_MIN);
      if (shifted[s] > OUT_MAX) begin
        out[s] = FFT_W'(OUT_MAX);
      end else if (shifted[s] < OUT_MIN) begin
        out[s] = FFT_W'(OUT_MIN);
      end else begin
        out[s] = FFT_W'(shifted[s]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < FFT_LANES; l++) begin
      o_x[l].i <= out[(0*FFT_LANES+l)*NUM_PARTS+0];
      o_x[l].q <= out[(0*FFT_LANES+l)*NUM_PARTS+1];
      o_y[l].i <= out[(1*FFT_LANES+l)*NUM_PARTS+0];
      o_y[l].q <= out[(1*FFT_LANES+l)*NUM_PARTS+1];
      o_sat[l] <= clamp[(0*FFT_LANES+l)*NUM_PARTS+0] | clamp[(0*FFT_LANES+l)*NUM_PARTS+1];
      o_sat[FFT_LANES+l] <= clamp[(1*FFT_LANES+l)*NUM_PARTS+0] | clamp[(1*FFT_LANES+l)*NUM_PARTS+1];
    end
  end

endmodule
