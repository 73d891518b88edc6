// Segment table cover points

module cor_cover_seq (
    input logic clk,
    input logic rst_n,
    input logic i_meets_reservation,
    input logic i_shared_pin
);

  // Pins against the writer and another instance
  cover_pin_meets_reservation :
  cover property (@(posedge clk) disable iff (!rst_n) i_meets_reservation);
  cover_pin_shared :
  cover property (@(posedge clk) disable iff (!rst_n) i_shared_pin);

endmodule
