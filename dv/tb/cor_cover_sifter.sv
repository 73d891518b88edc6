// Sifter cover points

module cor_cover_sifter
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_INST-1:0] i_quota_drop_event,
    input logic [NUM_INST-1:0] i_queue_drop_event
);

  // Candidate drops
  cover_quota_drop :
  cover property (@(posedge clk) disable iff (!rst_n) i_quota_drop_event != '0);
  cover_queue_drop :
  cover property (@(posedge clk) disable iff (!rst_n) i_queue_drop_event != '0);

endmodule
