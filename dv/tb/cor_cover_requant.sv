// Requantizer cover points

module cor_cover_requant
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_sat,
    input logic i_frame_start,
    input logic i_admit,
    input logic i_fits_exactly,
    input logic i_drop_event
);

  // Saturation and output FIFO admission
  cover_req_sat :
  cover property (@(posedge clk) disable iff (!rst_n) i_sat);
  cover_frame_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) i_drop_event);
  cover_frame_just_fits :
  cover property (@(posedge clk) disable iff (!rst_n) i_frame_start && i_admit && i_fits_exactly);

endmodule
