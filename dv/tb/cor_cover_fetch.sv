// Window fetch cover points

module cor_cover_fetch (
    input logic clk,
    input logic rst_n,
    input logic i_delay_max
);

  // Largest delay
  cover_delay_4096 :
  cover property (@(posedge clk) disable iff (!rst_n) i_delay_max);

endmodule
