// Scheduler credit sign equivalence

module cor_equiv_sched_credit
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input cor_inst_state_e i_inst_state[NUM_INST],
    input logic [NUM_INST-1:0] i_inst_restart,
    input logic [LOAD_W-1:0] i_inst_load[NUM_INST],
    input cor_mode_e i_mode,
    input logic i_delay_bank,
    input logic [TIME_W-1:0] i_ring_samples[NUM_INST],
    input logic [NUM_INST-1:0] i_fault,
    input logic i_job_ready,
    input logic i_job_taken,
    input logic i_tree_ending_valid,
    input cor_tree_job_end_t i_tree_ending,
    input logic i_tree_busy_valid,
    input logic [INST_W-1:0] i_tree_busy_inst,
    input logic [BLOCK_W-1:0] i_tree_busy_block,
    input logic [NUM_INST-1:0] i_write_busy,
    input logic [NUM_INST-1:0] i_reading_valid,
    input logic [BLOCK_W-1:0] i_reading_block[NUM_INST]
);

  // Outputs of each copy
  typedef struct packed {
    logic [NUM_INST-1:0] kill;
    logic [NUM_INST-1:0] kill_held;
    logic [NUM_INST-1:0] stream_bank;
    logic job_valid;
    logic job_tree;
    cor_dedisp_job_t job;
    cor_tree_job_t tree_job;
  } ports_t;

  ports_t gold;
  ports_t gate;
  cor_inst_cfg_t gold_block_cfg[NUM_INST];
  cor_inst_cfg_t gate_block_cfg[NUM_INST];
  logic [TIME_W-1:0] gold_oldest[NUM_INST];
  logic [TIME_W-1:0] gate_oldest[NUM_INST];

  cor_dedisp_sched u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .i_inst_cfg(i_inst_cfg),
      .i_inst_state(i_inst_state),
      .i_inst_restart(i_inst_restart),
      .i_inst_load(i_inst_load),
      .i_mode(i_mode),
      .i_delay_bank(i_delay_bank),
      .i_ring_samples(i_ring_samples),
      .i_fault(i_fault),
      .o_kill(gold.kill),
      .o_kill_held(gold.kill_held),
      .o_stream_bank(gold.stream_bank),
      .i_job_ready(i_job_ready),
      .i_job_taken(i_job_taken),
      .o_job_valid(gold.job_valid),
      .o_job_tree(gold.job_tree),
      .o_job(gold.job),
      .o_tree_job(gold.tree_job),
      .i_tree_ending_valid(i_tree_ending_valid),
      .i_tree_ending(i_tree_ending),
      .i_tree_busy_valid(i_tree_busy_valid),
      .i_tree_busy_inst(i_tree_busy_inst),
      .i_tree_busy_block(i_tree_busy_block),
      .i_write_busy(i_write_busy),
      .o_block_cfg(gold_block_cfg),
      .i_reading_valid(i_reading_valid),
      .i_reading_block(i_reading_block),
      .o_oldest_sample(gold_oldest)
  );

  cor_dedisp_sched u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .i_inst_cfg(i_inst_cfg),
      .i_inst_state(i_inst_state),
      .i_inst_restart(i_inst_restart),
      .i_inst_load(i_inst_load),
      .i_mode(i_mode),
      .i_delay_bank(i_delay_bank),
      .i_ring_samples(i_ring_samples),
      .i_fault(i_fault),
      .o_kill(gate.kill),
      .o_kill_held(gate.kill_held),
      .o_stream_bank(gate.stream_bank),
      .i_job_ready(i_job_ready),
      .i_job_taken(i_job_taken),
      .o_job_valid(gate.job_valid),
      .o_job_tree(gate.job_tree),
      .o_job(gate.job),
      .o_tree_job(gate.tree_job),
      .i_tree_ending_valid(i_tree_ending_valid),
      .i_tree_ending(i_tree_ending),
      .i_tree_busy_valid(i_tree_busy_valid),
      .i_tree_busy_inst(i_tree_busy_inst),
      .i_tree_busy_block(i_tree_busy_block),
      .i_write_busy(i_write_busy),
      .o_block_cfg(gate_block_cfg),
      .i_reading_valid(i_reading_valid),
      .i_reading_block(i_reading_block),
      .o_oldest_sample(gate_oldest)
  );

  // Start in reset
  logic init;

  cor_equiv_init u_init (.o_init(init));

  always_comb begin
    if (init) begin
      assume (!rst_n);
    end
  end

  // Record the writes that make the free registers agree again. In the first
  // clock a credit may be out of range, so the copies can grant differently,
  // and the registers written by a grant or a block load then differ.
  logic job_granted_r;
  logic [NUM_INST-1:0] block_granted_r;
  logic [NUM_INST-1:0] prepared_r;
  logic [NUM_INST-1:0] loaded_r;

  always_ff @(posedge clk) begin
    if (init) begin
      job_granted_r <= 1'b0;
      block_granted_r <= '0;
      prepared_r <= '0;
      loaded_r <= '0;
    end else begin
      if (u_gold.grant) begin
        job_granted_r <= 1'b1;
      end
      for (int i = 0; i < NUM_INST; i++) begin
        if (u_gold.grant_onehot[i] && u_gold.first_job[i]) begin
          block_granted_r[i] <= 1'b1;
        end
        if (u_gold.desc_done[i]) begin
          prepared_r[i] <= 1'b1;
        end
        if (u_gold.desc_done[i] && u_gold.tree_r[i]) begin
          loaded_r[i] <= 1'b1;
        end
      end
    end
  end

  // Compare the outputs, each job and block configuration once it is written
  always_comb begin
    if (!init) begin
      assert (gold.kill == gate.kill);
      assert (gold.kill_held == gate.kill_held);
      assert (gold.stream_bank == gate.stream_bank);
      assert (gold.job_valid == gate.job_valid);
      assert (gold.job_tree == gate.job_tree);
      assert (gold_oldest == gate_oldest);
      if (gold.job_valid) begin
        assert (gold.job == gate.job);
      end
      if (gold.job_valid && gold.job_tree) begin
        assert (gold.tree_job == gate.tree_job);
      end
      for (int i = 0; i < NUM_INST; i++) begin
        if (block_granted_r[i]) begin
          assert (gold_block_cfg[i] == gate_block_cfg[i]);
        end
      end
    end
  end

  // Check the credit range and when the free registers agree
  always_comb begin
    if (!init) begin
      if (job_granted_r) begin
        assert (u_gold.job_r == u_gate.job_r);
      end
      if (job_granted_r && u_gold.job_tree_r) begin
        assert (u_gold.tree_job_r == u_gate.tree_job_r);
      end
      if (u_gold.job_valid_r) begin
        assert (job_granted_r);
      end
    end
  end

  for (genvar i = 0; i < NUM_INST; i++) begin : g_inst
    always_comb begin
      if (!init) begin
        assert (u_gold.credit_r[i] <= CREDIT_BITS'(CREDIT_LIMIT) &&
                u_gold.credit_r[i] >= -CREDIT_BITS'(CREDIT_LIMIT));
        if (block_granted_r[i]) begin
          assert (u_gold.block_cfg_r[i] == u_gate.block_cfg_r[i]);
        end
        if (prepared_r[i]) begin
          assert (u_gold.bdm_next_r[i] == u_gate.bdm_next_r[i]);
        end
        if (u_gold.desc_valid[i] || u_gold.ready_r[i]) begin
          assert (prepared_r[i]);
        end
        if (loaded_r[i]) begin
          assert (u_gold.g_desc[i].u_tree.start_r == u_gate.g_desc[i].u_tree.start_r);
          assert (u_gold.g_desc[i].u_tree.total_r == u_gate.g_desc[i].u_tree.total_r);
          assert (u_gold.g_desc[i].u_tree.root_start_r == u_gate.g_desc[i].u_tree.root_start_r);
        end
        if (u_gold.g_desc[i].u_tree.stage_r != '0 || u_gold.tree_valid[i] ||
            ((u_gold.desc_valid[i] || u_gold.ready_r[i]) && u_gold.tree_r[i])) begin
          assert (loaded_r[i]);
        end
      end
    end
  end

  `include "correspondence.svh"

endmodule
