// Pin walk cover points

module cor_cover_walk
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_clipped,
    input logic i_cut,
    input logic [NUM_INST-1:0] i_walking,
    input logic [NUM_INST-1:0] i_ending,
    input logic [SLOT_SEQ_W-1:0] i_cursor[NUM_INST],
    input logic [SLOT_SEQ_W-1:0] i_closed_slots
);

  logic waiting;

  // Find a walk that has read every closed slot and waits for the writer
  always_comb begin
    waiting = 1'b0;
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (i_walking[inst] && !i_ending[inst] && (i_cursor[inst] == i_closed_slots)) begin
        waiting = 1'b1;
      end
    end
  end

  // Spans clipped, waiting and cut
  cover_span_clipped :
  cover property (@(posedge clk) disable iff (!rst_n) i_clipped);
  cover_span_waits_writer :
  cover property (@(posedge clk) disable iff (!rst_n) waiting);
  cover_span_cut :
  cover property (@(posedge clk) disable iff (!rst_n) i_cut);

endmodule
