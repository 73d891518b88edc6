// Filterbank ring cover points

module cor_cover_overrun (
    input logic clk,
    input logic rst_n,
    input logic i_overrun
);

  // Overrun fault
  cover_normalize_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) i_overrun);

endmodule
