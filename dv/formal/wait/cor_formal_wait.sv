// Engine scheduler bounded-wait proof wrapper

module cor_formal_wait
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
    input logic i_tree_end_valid,
    input cor_tree_job_end_t i_tree_end,
    input logic [NUM_INST-1:0] i_write_busy,
    input logic [NUM_INST-1:0] i_reading_valid,
    input logic [BLOCK_W-1:0] i_reading_block[NUM_INST]
);

  logic [NUM_INST-1:0] kill;
  logic [NUM_INST-1:0] stream_bank;
  logic job_valid;
  logic job_tree;
  cor_dedisp_job_t job;
  cor_tree_job_t tree_job;
  logic [INST_W-1:0] job_inst;
  cor_inst_cfg_t block_cfg[NUM_INST];
  logic [NUM_INST-1:0] kill_held;
  logic [TIME_W-1:0] oldest_sample[NUM_INST];

  cor_dedisp_sched u_sched (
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
      .o_kill(kill),
      .o_kill_held(kill_held),
      .o_stream_bank(stream_bank),
      .i_job_ready(i_job_ready),
      .i_job_taken(job_valid && i_job_ready),
      .o_job_valid(job_valid),
      .o_job_tree(job_tree),
      .o_job(job),
      .o_tree_job(tree_job),
      .i_tree_end_valid(i_tree_end_valid),
      .i_tree_end(i_tree_end),
      .i_tree_busy_valid(1'b0),
      .i_tree_busy_inst('0),
      .i_tree_busy_block('0),
      .i_write_busy(i_write_busy),
      .o_block_cfg(block_cfg),
      .i_reading_valid(i_reading_valid),
      .i_reading_block(i_reading_block),
      .o_oldest_sample(oldest_sample)
  );

  // Start in reset
  logic started_r;
  logic live_r;

  cor_formal_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .o_started(started_r),
      .o_live(live_r)
  );

  // The scheduler's own view of which instances wait with a ready job and
  // credit that is not negative
  logic [NUM_INST-1:0] eligible;
  logic [NUM_INST-1:0] eligible_r;
  logic [NUM_INST-1:0] candidate_r;

  assign eligible = u_sched.eligible;

  // A grant shows as a new job on the fetcher port in the next clock
  logic job_valid_r;
  logic grant_seen;
  logic [NUM_INST-1:0] granted;

  assign job_inst = job_tree ? tree_job.inst : job.inst;
  assign grant_seen = job_valid && !job_valid_r;
  assign granted = grant_seen ? (NUM_INST'(1) << job_inst) : '0;

  // Record which instances were granted while each one waited
  logic [NUM_INST-1:0][NUM_INST-1:0] since_r;
  logic waiting_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_r <= 1'b0;
      eligible_r <= '0;
      candidate_r <= '0;
      waiting_r <= 1'b0;
      since_r <= '0;
    end else begin
      job_valid_r <= job_valid;
      eligible_r  <= eligible;
      candidate_r <= u_sched.candidate;
      waiting_r   <= (eligible != '0) && i_job_ready && !job_valid;
      for (int i = 0; i < NUM_INST; i++) begin
        for (int j = 0; j < NUM_INST; j++) begin
          if (!eligible[i] || granted[i]) begin
            since_r[i][j] <= 1'b0;
          end else if (granted[j] && eligible_r[i]) begin
            since_r[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // Check the bound and that a free fetcher is never left idle
  for (genvar i = 0; i < NUM_INST; i++) begin : g_wait
    for (genvar j = 0; j < NUM_INST; j++) begin : g_other
      always_ff @(posedge clk) begin
        if (rst_n && live_r && eligible_r[i] && granted[j]) begin
          c_bounded_wait : assert (!since_r[i][j]);
        end
      end
    end
    always_ff @(posedge clk) begin
      if (rst_n && live_r && granted[i]) begin
        c_grant_ready : assert (candidate_r[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && live_r && waiting_r) begin
      c_work_conserving : assert (grant_seen);
    end
  end

  // Check that every credit stays within one largest job
  for (genvar i = 0; i < NUM_INST; i++) begin : g_credit
    always_ff @(posedge clk) begin
      if (started_r) begin
        c_credit_range :
        assert (u_sched.credit_r[i] <= CREDIT_BITS'(CREDIT_LIMIT) &&
                u_sched.credit_r[i] >= -CREDIT_BITS'(CREDIT_LIMIT));
      end
    end
  end

endmodule
