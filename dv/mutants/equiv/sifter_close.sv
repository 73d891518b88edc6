// Sifter closing mask equivalence

module cor_equiv_sifter_close
  import cor_pkg::*;
  import cor_sifter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_event_valid,
    input cor_peak_t i_event,
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input logic [NUM_INST-1:0] i_inst_restart,
    input logic [NUM_INST-1:0] i_block_start,
    input logic [NUM_INST-1:0] i_cand_pop,
    input logic i_trig_ready
);

  // Outputs of each copy
  typedef struct packed {
    logic [NUM_INST-1:0] cand_event;
    logic [NUM_INST-1:0] quota_drop_event;
    logic [NUM_INST-1:0] queue_drop_event;
    logic trig_valid;
    cor_trig_t trig;
    logic [NUM_INST-1:0] trig_drop_event;
  } ports_t;

  ports_t gold;
  ports_t gate;
  logic [QUEUE_LEVEL_W-1:0] gold_level[NUM_INST];
  logic [QUEUE_LEVEL_W-1:0] gate_level[NUM_INST];
  cor_cand_t gold_head[NUM_INST];
  cor_cand_t gate_head[NUM_INST];

  cor_sifter u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .i_event_valid(i_event_valid),
      .i_event(i_event),
      .i_inst_cfg(i_inst_cfg),
      .i_inst_restart(i_inst_restart),
      .i_block_start(i_block_start),
      .o_cand_level(gold_level),
      .o_cand_head(gold_head),
      .i_cand_pop(i_cand_pop),
      .o_cand_event(gold.cand_event),
      .o_quota_drop_event(gold.quota_drop_event),
      .o_queue_drop_event(gold.queue_drop_event),
      .o_trig_valid(gold.trig_valid),
      .i_trig_ready(i_trig_ready),
      .o_trig(gold.trig),
      .o_trig_drop_event(gold.trig_drop_event)
  );

  cor_sifter u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .i_event_valid(i_event_valid),
      .i_event(i_event),
      .i_inst_cfg(i_inst_cfg),
      .i_inst_restart(i_inst_restart),
      .i_block_start(i_block_start),
      .o_cand_level(gate_level),
      .o_cand_head(gate_head),
      .i_cand_pop(i_cand_pop),
      .o_cand_event(gate.cand_event),
      .o_quota_drop_event(gate.quota_drop_event),
      .o_queue_drop_event(gate.queue_drop_event),
      .o_trig_valid(gate.trig_valid),
      .i_trig_ready(i_trig_ready),
      .o_trig(gate.trig),
      .o_trig_drop_event(gate.trig_drop_event)
  );

  // Start in reset
  logic init;

  cor_equiv_init u_init (.o_init(init));

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
  end

  // Encoding of the sifter's closing state, which a hierarchical name cannot
  // reach. A stale value leaves the mask unconstrained in the closing state,
  // so the induction then fails rather than passes.
  localparam logic [2:0] SIFT_CLOSE = 3'd4;

  // Compare the outputs. The closing mask may differ outside the closing
  // state, where nothing reads it, because the state is entered only from
  // the evaluation step, which loads the mask.
  always_comb begin
    if (!init) begin
      assert (gold == gate);
      assert (gold_level == gate_level);
      assert (gold_head == gate_head);
      if (u_gold.state_r == SIFT_CLOSE) begin
        assert (u_gold.close_r == u_gate.close_r);
      end
    end
  end

  `include "correspondence.svh"

endmodule
