// Dump stream cover points

module cor_cover_dump (
    input logic clk,
    input logic rst_n,
    input logic i_stall
);

  // Stall of the dump stream
  cover_dump_stall :
  cover property (@(posedge clk) disable iff (!rst_n) i_stall);

endmodule
