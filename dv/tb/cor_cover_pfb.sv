// Filter cover points

module cor_cover_pfb
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_sat
);

  // Saturation in the filter
  cover_pfb_sat :
  cover property (@(posedge clk) disable iff (!rst_n) i_sat);

endmodule
