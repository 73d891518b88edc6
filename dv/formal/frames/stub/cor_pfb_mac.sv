// Filter multiply and tap sum, ports only

module cor_pfb_mac
  import cor_pkg::*;
(
    input logic clk,

    // Tap samples and coefficients of one branch group
    input logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] i_hist_x,
    input logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] i_hist_y,
    input logic [NUM_TAPS-1:0][FFT_LANES-1:0][COEF_W-1:0] i_coef,
    input logic [PFB_SHIFT_W-1:0] i_shift,

    // Branch outputs, left at zero
    output cor_iq18_t [FFT_LANES-1:0] o_x,
    output cor_iq18_t [FFT_LANES-1:0] o_y,
    output logic [NUM_POL*FFT_LANES-1:0] o_sat
);

  assign o_x   = '0;
  assign o_y   = '0;
  assign o_sat = '0;

endmodule
