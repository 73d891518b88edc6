// Tree sum cover points

module cor_cover_tree_add (
    input logic clk,
    input logic rst_n,
    input logic i_halved_sat
);

  // Halved sum clamped to 16 bits
  cover_tree_halved_sat :
  cover property (@(posedge clk) disable iff (!rst_n) i_halved_sat);

endmodule
