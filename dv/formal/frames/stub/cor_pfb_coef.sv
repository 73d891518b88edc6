// Filter coefficient store, ports only

module cor_pfb_coef
  import cor_pkg::*;
#(
    localparam int COEF_WORDS  = MAX_CHANNELS / 8,
    localparam int COEF_WORD_W = $clog2(COEF_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Load port
    input logic i_wr_valid,
    input logic [COEF_ADDR_W-1:0] i_wr_addr,
    input logic [COEF_W-1:0] i_wr_data,
    input cor_mode_e i_wr_mode,
    input logic i_wr_bank,

    // Read of one branch group for all taps
    input logic i_rd_valid,
    input logic i_rd_bank,
    input logic [COEF_WORD_W-1:0] i_rd_addr,
    input logic i_rd_mirror,

    // Coefficients, left at zero
    output logic [NUM_TAPS-1:0][FFT_LANES-1:0][COEF_W-1:0] o_coef
);

  assign o_coef = '0;

endmodule
