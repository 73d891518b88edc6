// Scheduler descriptor valid flag equivalence

module cor_equiv_sched_desc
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

  // Record what each instance has seen since reset
  logic [NUM_INST-1:0] restarted_r;
  logic [NUM_INST-1:0] worked_r;
  logic [NUM_INST-1:0] loaded_r;
  logic [1:0] quiet_r[NUM_INST];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (!rst_n) begin
        restarted_r[i] <= 1'b0;
        worked_r[i] <= 1'b0;
      end else begin
        if (i_inst_restart[i]) begin
          restarted_r[i] <= 1'b1;
        end
        if (u_gold.grant_onehot[i]) begin
          worked_r[i] <= 1'b1;
        end
      end

      if (!rst_n || i_inst_restart[i]) begin
        loaded_r[i] <= 1'b0;
      end else if (u_gold.desc_done[i] && u_gold.tree_r[i]) begin
        loaded_r[i] <= 1'b1;
      end

      if (init || worked_r[i]) begin
        quiet_r[i] <= '0;
      end else if (quiet_r[i] < 2'd2) begin
        quiet_r[i] <= quiet_r[i] + 1'b1;
      end
    end
  end

  // Take the rest of the block's behaviour as given. The engine sees no whole
  // block in an instance's ring before the instance's first restart since
  // reset, because the normalizer starts the ring only after that restart.
  // The fetcher and the tree executor report work of an instance only for a
  // job granted to it since reset, because a reset empties both.
  always_comb begin
    if (!init) begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (rst_n && !restarted_r[i]) begin
          assume (i_ring_samples[i] < TIME_W'(BLOCK_SAMPLES));
        end
        if (!worked_r[i]) begin
          assume (!i_reading_valid[i]);
          assume (!(i_tree_busy_valid && i_tree_busy_inst == INST_W'(i)));
        end
      end
    end
  end

  // Compare the outputs, and a tree job whenever one is offered
  always_comb begin
    if (!init) begin
      assert (gold.kill == gate.kill);
      assert (gold.kill_held == gate.kill_held);
      assert (gold.stream_bank == gate.stream_bank);
      assert (gold.job_valid == gate.job_valid);
      assert (gold.job_tree == gate.job_tree);
      assert (gold.job == gate.job);
      assert (gold_block_cfg == gate_block_cfg);
      assert (gold_oldest == gate_oldest);
      if (gold.job_valid && gold.job_tree) begin
        assert (gold.tree_job == gate.tree_job);
      end
      if (u_gold.job_valid_r) begin
        assert (u_gold.job_r.inst == u_gold.job_inst_r);
      end
      if (u_gold.job_valid_r && u_gold.job_tree_r) begin
        assert (u_gold.tree_job_r == u_gate.tree_job_r);
      end
    end
  end

  // Encoding of the descriptor's preparation steps, which a hierarchical name
  // cannot reach. A stale value leaves registers unconstrained, so the
  // induction then fails rather than passes.
  localparam logic [3:0] PREP_IDLE = 4'd0;
  localparam logic [3:0] PREP_SPAN = 4'd2;
  localparam logic [3:0] PREP_SIZE = 4'd3;
  localparam logic [3:0] PREP_DIVIDE = 4'd4;
  localparam logic [3:0] PREP_WORK = 4'd5;
  localparam logic [3:0] PREP_COST = 4'd6;
  localparam logic [3:0] PREP_SCALE = 4'd7;
  localparam logic [3:0] PREP_EXTRA = 4'd8;
  localparam logic [2:0] DIVIDE_FIRST = 3'd6;

  // Widths of the descriptor's products
  localparam int SPAN_W = DM_CNT_W + DMSTEP_W;
  localparam int WORK_W = 14;
  localparam int TILES_W = 10;

  // The faulty copy may keep an unprepared descriptor that it marks valid
  // from reset until the instance's first restart. Until then the instance
  // is never ready, no job of it is granted and its oldest-sample report is
  // 0 in both copies, so the descriptor is never read. A restart clears it,
  // after which each preparation step writes the same values in both.
  for (genvar i = 0; i < NUM_INST; i++) begin : g_inst
    logic [3:0] prep;
    logic valid;
    logic [3:0] stage;
    logic tree_valid;
    logic prepared;

    assign prep = u_gold.g_desc[i].u_desc.prep_r;
    assign valid = u_gold.g_desc[i].u_desc.desc_valid_r;
    assign stage = u_gold.g_desc[i].u_tree.stage_r;
    assign tree_valid = u_gold.g_desc[i].u_tree.valid_r;
    assign prepared = worked_r[i] || valid;

    // Tell the solver that equal operands give equal products, which holds
    // for any function, because it cannot find that through two multipliers.
    // Each product is written as in the descriptor, so that it names the same
    // term, and a product written otherwise only leaves the proof harder.
    logic [NDM_W-1:0] gold_ndm;
    logic [NDM_W-1:0] gate_ndm;
    logic [DMSTEP_W-1:0] gold_step;
    logic [DMSTEP_W-1:0] gate_step;
    logic [CHAN_CNT_W-1:0] gold_chans;
    logic [CHAN_CNT_W-1:0] gate_chans;
    logic [WORK_W-1:0] gold_work_big;
    logic [WORK_W-1:0] gate_work_big;
    logic [WORK_W-1:0] gold_work_small;
    logic [WORK_W-1:0] gate_work_small;
    logic [TRIAL_W-1:0] gold_quot;
    logic [TRIAL_W-1:0] gate_quot;
    logic [TILES_W-1:0] gold_tiles;
    logic [TILES_W-1:0] gate_tiles;

    assign gold_ndm = u_gold.g_desc[i].u_desc.ndm_r;
    assign gate_ndm = u_gate.g_desc[i].u_desc.ndm_r;
    assign gold_step = u_gold.g_desc[i].u_desc.step_r;
    assign gate_step = u_gate.g_desc[i].u_desc.step_r;
    assign gold_chans = u_gold.g_desc[i].u_desc.chans_r;
    assign gate_chans = u_gate.g_desc[i].u_desc.chans_r;
    assign gold_work_big = u_gold.g_desc[i].u_desc.work_big_r;
    assign gate_work_big = u_gate.g_desc[i].u_desc.work_big_r;
    assign gold_work_small = u_gold.g_desc[i].u_desc.work_small_r;
    assign gate_work_small = u_gate.g_desc[i].u_desc.work_small_r;
    assign gold_quot = u_gold.g_desc[i].u_desc.quot_r;
    assign gate_quot = u_gate.g_desc[i].u_desc.quot_r;
    assign gold_tiles = u_gold.g_desc[i].u_desc.tiles_r;
    assign gate_tiles = u_gate.g_desc[i].u_desc.tiles_r;

    always_comb begin
      if (gold_ndm == gate_ndm && gold_step == gate_step) begin
        assume (BDM_W'(SPAN_W'(gold_ndm - 1'b1) * SPAN_W'(gold_step)) ==
                BDM_W'(SPAN_W'(gate_ndm - 1'b1) * SPAN_W'(gate_step)));
      end
      if (gold_chans == gate_chans && gold_work_big == gate_work_big) begin
        assume (COST_W'(gold_chans >> 4) * COST_W'(gold_work_big) ==
                COST_W'(gate_chans >> 4) * COST_W'(gate_work_big));
      end
      if (gold_chans == gate_chans && gold_work_small == gate_work_small) begin
        assume (COST_W'(gold_chans >> 4) * COST_W'(gold_work_small) ==
                COST_W'(gate_chans >> 4) * COST_W'(gate_work_small));
      end
      if (gold_quot == gate_quot && gold_step == gate_step) begin
        assume (BDM_W'(gold_quot + 1'b1) * BDM_W'(gold_step) ==
                BDM_W'(gate_quot + 1'b1) * BDM_W'(gate_step));
        assume (BDM_W'(gold_quot) * BDM_W'(gold_step) == BDM_W'(gate_quot) * BDM_W'(gate_step));
      end
      if (gold_tiles == gate_tiles) begin
        assume (WORK_W'(gold_tiles) * WORK_W'(9) == WORK_W'(gate_tiles) * WORK_W'(9));
      end
    end

    always_comb begin
      if (!init) begin
        assert (quiet_r[i] <= 2'd2);
        assert (prep <= PREP_EXTRA);
        assert (u_gate.g_desc[i].u_desc.prep_r <= PREP_EXTRA);
        if (valid) begin
          assert (prep == PREP_IDLE);
        end
        if (u_gate.g_desc[i].u_desc.desc_valid_r) begin
          assert (u_gate.g_desc[i].u_desc.prep_r == PREP_IDLE);
        end

        // Before the first grant since reset
        if (u_gold.ready_r[i] || worked_r[i]) begin
          assert (restarted_r[i]);
        end
        if (u_gold.ready_r[i]) begin
          assert (valid && prep == PREP_IDLE);
        end
        if (u_gold.ready_r[i] && u_gold.tree_r[i]) begin
          assert (tree_valid);
        end
        if (!worked_r[i]) begin
          assert (u_gold.next_block_r[i] == '0);
          assert (u_gold.job_index_r[i] == '0);
          assert (u_gold.dm_next_r[i] == '0);
          assert (!(u_gold.job_valid_r && u_gold.job_inst_r == INST_W'(i)));
        end
        if (!worked_r[i] && quiet_r[i] != 2'd0) begin
          assert (u_gold.tree_oldest_block_r[i] == '0);
        end
        if (!worked_r[i] && quiet_r[i] >= 2'd2) begin
          assert (u_gold.tree_oldest_r[i] == '0);
        end

        // Where the copies may differ
        if (u_gold.tree_r[i] != u_gate.tree_r[i]) begin
          assert (!worked_r[i] && quiet_r[i] >= 2'd2 && !u_gold.ready_r[i]);
        end
        if (u_gold.g_desc[i].u_desc.prep_r != u_gate.g_desc[i].u_desc.prep_r) begin
          assert (!restarted_r[i] && !worked_r[i] && quiet_r[i] != 2'd0);
        end
        if (u_gold.g_desc[i].u_desc.desc_valid_r != u_gate.g_desc[i].u_desc.desc_valid_r) begin
          assert (!restarted_r[i] && !worked_r[i]);
        end

        // After a restart, step by step
        if (restarted_r[i]) begin
          assert (u_gold.g_desc[i].u_desc.prep_r == u_gate.g_desc[i].u_desc.prep_r);
          assert (u_gold.g_desc[i].u_desc.desc_valid_r == u_gate.g_desc[i].u_desc.desc_valid_r);
          assert (u_gold.g_desc[i].u_tree.stage_r == u_gate.g_desc[i].u_tree.stage_r);
          assert (u_gold.g_desc[i].u_tree.valid_r == u_gate.g_desc[i].u_tree.valid_r);
          if (prep >= PREP_SPAN || prepared) begin
            assert (u_gold.g_desc[i].u_desc.cfg_r == u_gate.g_desc[i].u_desc.cfg_r);
            assert (u_gold.g_desc[i].u_desc.ndm_r == u_gate.g_desc[i].u_desc.ndm_r);
            assert (u_gold.g_desc[i].u_desc.dm0_r == u_gate.g_desc[i].u_desc.dm0_r);
            assert (u_gold.g_desc[i].u_desc.step_r == u_gate.g_desc[i].u_desc.step_r);
            assert (u_gold.g_desc[i].u_desc.chans_r == u_gate.g_desc[i].u_desc.chans_r);
          end
          if (prep >= PREP_SIZE || prepared) begin
            assert (u_gold.g_desc[i].u_desc.span_r == u_gate.g_desc[i].u_desc.span_r);
            assert (u_gold.g_desc[i].u_desc.jobs_r == u_gate.g_desc[i].u_desc.jobs_r);
            assert (u_gold.g_desc[i].u_desc.plan_addr_r == u_gate.g_desc[i].u_desc.plan_addr_r);
            assert (u_gold.g_desc[i].u_desc.state_addr_r == u_gate.g_desc[i].u_desc.state_addr_r);
          end
          if (prep >= PREP_DIVIDE || prepared) begin
            assert (u_gold.g_desc[i].u_desc.bmax_r == u_gate.g_desc[i].u_desc.bmax_r);
            assert (u_gold.g_desc[i].u_desc.quot_acc_r == u_gate.g_desc[i].u_desc.quot_acc_r);
            assert (u_gold.g_desc[i].u_desc.quot_r == u_gate.g_desc[i].u_desc.quot_r);
            assert (u_gold.g_desc[i].u_desc.div_bit_r == u_gate.g_desc[i].u_desc.div_bit_r);
          end
          if ((prep == PREP_DIVIDE && u_gold.g_desc[i].u_desc.div_bit_r != DIVIDE_FIRST) ||
              prep >= PREP_WORK || prepared) begin
            assert (u_gold.g_desc[i].u_desc.dmax_r == u_gate.g_desc[i].u_desc.dmax_r);
          end
          if ((prep == PREP_DIVIDE && u_gold.g_desc[i].u_desc.div_bit_r < DIVIDE_FIRST - 1'b1) ||
              prep >= PREP_WORK || prepared) begin
            assert (u_gold.g_desc[i].u_desc.tiles_r == u_gate.g_desc[i].u_desc.tiles_r);
          end
          if (prep >= PREP_COST || prepared) begin
            assert (u_gold.g_desc[i].u_desc.work_big_r == u_gate.g_desc[i].u_desc.work_big_r);
            assert (u_gold.g_desc[i].u_desc.work_small_r == u_gate.g_desc[i].u_desc.work_small_r);
            assert (u_gold.g_desc[i].u_desc.shorter_big_r == u_gate.g_desc[i].u_desc.shorter_big_r);
            assert (u_gold.g_desc[i].u_desc.shorter_small_r ==
                    u_gate.g_desc[i].u_desc.shorter_small_r);
          end
          if (prep >= PREP_SCALE || prepared) begin
            assert (u_gold.g_desc[i].u_desc.big_jobs_r == u_gate.g_desc[i].u_desc.big_jobs_r);
            assert (u_gold.g_desc[i].u_desc.cost_big_r == u_gate.g_desc[i].u_desc.cost_big_r);
            assert (u_gold.g_desc[i].u_desc.cost_small_r == u_gate.g_desc[i].u_desc.cost_small_r);
            assert (u_gold.g_desc[i].u_desc.step_big_r == u_gate.g_desc[i].u_desc.step_big_r);
            assert (u_gold.g_desc[i].u_desc.step_small_r == u_gate.g_desc[i].u_desc.step_small_r);
            assert (u_gold.g_desc[i].u_desc.extra_big_r == u_gate.g_desc[i].u_desc.extra_big_r);
            assert (u_gold.g_desc[i].u_desc.extra_small_r == u_gate.g_desc[i].u_desc.extra_small_r);
          end
          if (prep == PREP_EXTRA || prepared) begin
            assert (u_gold.g_desc[i].u_desc.scaled_big_r == u_gate.g_desc[i].u_desc.scaled_big_r);
            assert (u_gold.g_desc[i].u_desc.scaled_small_r ==
                    u_gate.g_desc[i].u_desc.scaled_small_r);
          end
          if (valid) begin
            assert (u_gold.bdm_next_r[i] == u_gate.bdm_next_r[i]);
          end
          if (u_gold.ready_r[i]) begin
            assert (u_gold.next_cost_r[i] == u_gate.next_cost_r[i]);
          end

          // Tree job split, from its block load on
          if (stage != '0 || tree_valid || (valid && u_gold.tree_r[i])) begin
            assert (loaded_r[i]);
          end
          if (loaded_r[i]) begin
            assert (u_gold.g_desc[i].u_tree.start_r == u_gate.g_desc[i].u_tree.start_r);
            assert (u_gold.g_desc[i].u_tree.total_r == u_gate.g_desc[i].u_tree.total_r);
            assert (u_gold.g_desc[i].u_tree.root_start_r == u_gate.g_desc[i].u_tree.root_start_r);
          end
          if (loaded_r[i] && (stage[3:1] != '0 || tree_valid)) begin
            assert (u_gold.g_desc[i].u_tree.nonroot_r == u_gate.g_desc[i].u_tree.nonroot_r);
            assert (u_gold.g_desc[i].u_tree.rest_r == u_gate.g_desc[i].u_tree.rest_r);
            assert (u_gold.g_desc[i].u_tree.past_r == u_gate.g_desc[i].u_tree.past_r);
          end
          if (loaded_r[i] && (stage[3:2] != '0 || tree_valid)) begin
            assert (u_gold.g_desc[i].u_tree.entries_r == u_gate.g_desc[i].u_tree.entries_r);
            assert (u_gold.g_desc[i].u_tree.last_r == u_gate.g_desc[i].u_tree.last_r);
            assert (u_gold.g_desc[i].u_tree.first_r == u_gate.g_desc[i].u_tree.first_r);
          end
          if (loaded_r[i] && (stage[3] || tree_valid)) begin
            assert (u_gold.g_desc[i].u_tree.roots_r == u_gate.g_desc[i].u_tree.roots_r);
          end
          if (loaded_r[i] && tree_valid) begin
            assert (u_gold.g_desc[i].u_tree.charge_r == u_gate.g_desc[i].u_tree.charge_r);
          end
        end
      end
    end
  end

  `include "correspondence.svh"

endmodule
