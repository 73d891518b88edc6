// Candidate queue cover points

module cor_cover_queue (
    input logic clk,
    input logic rst_n,
    input logic i_push,
    input logic i_pop,
    input logic i_empty,
    input logic i_full
);

  // Queue edges
  cover_queue_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) i_push && i_pop && !i_empty);
  cover_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) i_full && i_push);

endmodule
