// Trigger refusal cover points

module cor_cover_trig
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_INST-1:0] i_refused_event,
    input cor_trig_refuse_e i_refuse_reason[NUM_INST]
);

  // Refusal reasons of every instance
  covergroup cg_trig with function sample (cor_trig_refuse_e reason);
    cp_reason: coverpoint reason {
      bins ring_off = {TRIG_RING_OFF};
      bins inst_off = {TRIG_INST_OFF};
      bins busy = {TRIG_BUSY};
      bins quota = {TRIG_QUOTA};
      bins tokens = {TRIG_TOKENS};
      bins no_slot = {TRIG_NO_SLOT};
      bins fifo_full = {TRIG_FIFO_FULL};
    }
  endgroup

  cg_trig trig_cg = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_refused_event[inst]) begin
          trig_cg.sample(i_refuse_reason[inst]);
        end
      end
    end
  end

endmodule
