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
    input logic i_tree_ending_valid,
    input cor_tree_job_end_t i_tree_ending,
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
      .i_tree_ending_valid(i_tree_ending_valid),
      .i_tree_ending(i_tree_ending),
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

  // Longest wait of an instance with a ready job and a credit that is not
  // negative, in grants to other instances
  localparam int WAIT_GRANTS = NUM_INST - 1;
  localparam int WAIT_COUNT_W = 3;

  // Longest overrun a tree job can pay, 4 max(N, K_block) - N for the
  // largest charge N of 64 roots and 192 rows with K_block, 41,472 clocks
  localparam int CHARGE_MAX = JOB_ROOTS_MAX * K_ROOT + (JOB_ENTRIES_MAX - JOB_ROOTS_MAX) * K_ROW + K_BLOCK;
  localparam int LATE_MAX = (TIME_LIMIT_FACTOR - 1) * CHARGE_MAX;

  // An instance waits while it has a ready job and a credit that is not
  // negative. The clock of its own late payment, in which the scheduler does
  // not grant it, does not end the wait. A late payment that takes the
  // credit below zero does.
  logic [NUM_INST-1:0] eligible;
  logic [NUM_INST-1:0] eligible_r;
  logic [NUM_INST-1:0] candidate_r;
  logic [NUM_INST-1:0] waiting;

  assign eligible = u_sched.eligible;

  for (genvar i = 0; i < NUM_INST; i++) begin : g_waiting
    assign waiting[i] = u_sched.ready_r[i] && !kill[i] && !u_sched.credit_r[i][CREDIT_BITS-1];
  end

  // Executor contract. A taken tree job holds the executor, which takes no
  // job and lets no job be decided up to and including the clock in which
  // the job ends. The end names the job's instance and comes at the latest
  // when the job has run four times the larger of its charge and K_block.
  logic job_taken;
  logic tree_run_r;
  logic [INST_W-1:0] run_inst_r;
  logic [CHARGE_W-1:0] run_charge_r;
  logic [CHARGE_W+1:0] run_limit;

  assign job_taken = job_valid && i_job_ready;
  assign run_limit = (CHARGE_W + 2)'(TIME_LIMIT_FACTOR) *
      ((run_charge_r > CHARGE_W'(K_BLOCK)) ? (CHARGE_W + 2)'(run_charge_r) : (CHARGE_W + 2)'(K_BLOCK));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tree_run_r <= 1'b0;
    end else if (job_taken && job_tree) begin
      tree_run_r   <= 1'b1;
      run_inst_r   <= tree_job.inst;
      run_charge_r <= tree_job.charge;
    end else if (i_tree_ending_valid) begin
      tree_run_r <= 1'b0;
    end
  end

  always_comb begin
    if (i_tree_ending_valid) begin
      assume (tree_run_r && i_tree_ending.inst == run_inst_r && i_tree_ending.clocks <= run_limit);
    end
    if (tree_run_r) begin
      assume (!i_job_ready);
    end
  end

  // Overrun of the tree job that ended, due in the next clock, the first in
  // which a job can be decided, and in the credit a clock after that
  logic late_due_r;
  logic [INST_W-1:0] late_inst_r;
  logic [CHARGE_W+1:0] late_clocks_r;
  logic [NUM_INST-1:0] late_unpaid;
  logic [NUM_INST-1:0] late_unpaid_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_due_r <= 1'b0;
      late_unpaid_r <= '0;
    end else begin
      late_due_r <= i_tree_ending_valid && !i_tree_ending.limit &&
          (i_tree_ending.clocks > (CHARGE_W + 2)'(run_charge_r));
      late_inst_r <= i_tree_ending.inst;
      late_clocks_r <= i_tree_ending.clocks - (CHARGE_W + 2)'(run_charge_r);
      late_unpaid_r <= late_unpaid;
    end
  end

  for (genvar i = 0; i < NUM_INST; i++) begin : g_unpaid
    assign late_unpaid[i] = late_due_r && late_inst_r == INST_W'(i);
  end

  // A grant shows as a new job on the fetcher port in the next clock
  logic job_valid_r;
  logic grant_seen;
  logic [NUM_INST-1:0] granted;

  assign job_inst = job_tree ? tree_job.inst : job.inst;
  assign grant_seen = job_valid && !job_valid_r;
  assign granted = grant_seen ? (NUM_INST'(1) << job_inst) : '0;

  // Record which instances were granted while each one waited, and how many
  // grants to others it has seen
  logic [NUM_INST-1:0][NUM_INST-1:0] since_r;
  logic [WAIT_COUNT_W-1:0] others_r[NUM_INST];
  logic [NUM_INST-1:0] waiting_r;
  logic idle_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_r <= 1'b0;
      eligible_r <= '0;
      candidate_r <= '0;
      waiting_r <= '0;
      idle_r <= 1'b0;
      since_r <= '0;
      for (int i = 0; i < NUM_INST; i++) begin
        others_r[i] <= '0;
      end
    end else begin
      job_valid_r <= job_valid;
      eligible_r  <= eligible;
      candidate_r <= u_sched.candidate;
      waiting_r   <= waiting;
      idle_r      <= (eligible != '0) && i_job_ready && !job_valid;
      for (int i = 0; i < NUM_INST; i++) begin
        if (!waiting[i] || granted[i]) begin
          others_r[i] <= '0;
        end else if (granted != '0 && waiting_r[i] && others_r[i] != '1) begin
          others_r[i] <= others_r[i] + 1'b1;
        end
        for (int j = 0; j < NUM_INST; j++) begin
          if (!waiting[i] || granted[i]) begin
            since_r[i][j] <= 1'b0;
          end else if (granted[j] && waiting_r[i]) begin
            since_r[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // Check the bound, that a free fetcher is never left idle, that a tree
  // job's overrun is paid by its own instance in full, and that no grant
  // sees a credit without a payment that is due
  for (genvar i = 0; i < NUM_INST; i++) begin : g_wait
    for (genvar j = 0; j < NUM_INST; j++) begin : g_other
      always_ff @(posedge clk) begin
        if (rst_n && live_r && waiting_r[i] && granted[j]) begin
          c_bounded_wait : assert (!since_r[i][j]);
        end
      end
    end
    always_ff @(posedge clk) begin
      if (rst_n && live_r && waiting_r[i] && granted != '0 && !granted[i]) begin
        c_wait_grants : assert (32'(others_r[i]) < WAIT_GRANTS);
      end
      if (rst_n && live_r && granted[i]) begin
        c_grant_ready : assert (candidate_r[i]);
      end
      if (rst_n && live_r) begin
        c_late_own : assert (u_sched.late_pend_r[i] == (late_due_r && late_inst_r == INST_W'(i)));
      end
      if (rst_n && live_r && late_due_r && late_inst_r == INST_W'(i)) begin
        c_late_amount : assert (u_sched.late_r[i] == COST_W'(late_clocks_r) << 1);
        c_late_bound : assert (32'(late_clocks_r) <= LATE_MAX);
      end
      if (rst_n && live_r && granted[i]) begin
        c_grant_paid : assert (!late_unpaid_r[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && live_r && idle_r) begin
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
