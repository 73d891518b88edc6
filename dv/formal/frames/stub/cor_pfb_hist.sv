// Filter history banks, address ports only

module cor_pfb_hist
  import cor_pkg::*;
#(
    localparam int BANK_W = $clog2(NUM_HIST_BANKS)
) (
    input logic clk,
    input logic rst_n,

    // Write of one word into the row being filled
    input logic i_wr_valid,
    input logic [BANK_W-1:0] i_wr_bank,
    input logic [HOP_WORD_W-1:0] i_wr_addr,
    input logic [HIST_WORD_W-1:0] i_wr_x,
    input logic [HIST_WORD_W-1:0] i_wr_y,

    // One read per tap, each from its own bank
    input logic i_rd_valid,
    input logic [NUM_TAPS-1:0][BANK_W-1:0] i_rd_bank,
    input logic [NUM_TAPS-1:0][HOP_WORD_W-1:0] i_rd_addr,

    // Read words, left at zero
    output logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] o_rd_x,
    output logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] o_rd_y
);

  assign o_rd_x = '0;
  assign o_rd_y = '0;

endmodule
