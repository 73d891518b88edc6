// Ring writer cover points

module cor_cover_ring (
    input logic clk,
    input logic rst_n,
    input logic i_drop_event,
    input logic i_epoch_close,
    input logic i_stop_close,
    input logic i_wrap
);

  // Segments and frames
  cover_ring_drop :
  cover property (@(posedge clk) disable iff (!rst_n) i_drop_event);
  cover_ring_close_early :
  cover property (@(posedge clk) disable iff (!rst_n) i_epoch_close);
  cover_ring_close_stop :
  cover property (@(posedge clk) disable iff (!rst_n) i_stop_close);
  cover_ring_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) i_wrap);

endmodule
