// Tree job time limit proof wrapper

module cor_formal_limit
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Granted jobs and the direct job before them
    input logic i_job_valid,
    input cor_tree_job_t i_job,
    input logic i_prior_busy,

    // Adder, kills, entry reads and the issue
    input logic i_last_done,
    input logic [JOB_SEQ_W-1:0] i_last_seq,
    input logic [NUM_INST-1:0] i_kill,
    input logic i_ent_req_ready,
    input logic i_ent_beat_valid,
    input logic [AXI_DATA_W-1:0] i_ent_beat,
    input logic [JOB_SEQ_W-1:0] i_ent_beat_seq,
    input logic i_ent_refuse,
    input logic [BURST_LEN_W-1:0] i_ent_refuse_len,
    input logic i_ent_drop,
    input logic [BURST_LEN_W-1:0] i_ent_drop_len,
    input logic i_entry_ready
);

  localparam int CLOCKS_W = CHARGE_W + 2;

  logic job_ready;
  logic job_ending_valid;
  cor_tree_job_end_t job_ending;
  logic job_end_valid;
  cor_tree_job_end_t job_end;
  logic plan_fault_valid;
  cor_tree_plan_fault_t plan_fault;

  cor_dedisp_tree_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .i_job_valid(i_job_valid),
      .o_job_ready(job_ready),
      .i_job(i_job),
      .i_prior_busy(i_prior_busy),
      .o_job_ending_valid(job_ending_valid),
      .o_job_ending(job_ending),
      .o_job_end_valid(job_end_valid),
      .o_job_end(job_end),
      .i_last_done(i_last_done),
      .i_last_seq(i_last_seq),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_job_active(),
      .o_job(),
      .o_job_seq(),
      .i_kill(i_kill),
      .o_ent_req_valid(),
      .i_ent_req_ready(i_ent_req_ready),
      .o_ent_req_addr(),
      .o_ent_req_len(),
      .o_ent_req_seq(),
      .o_ent_req_inst(),
      .i_ent_beat_valid(i_ent_beat_valid),
      .i_ent_beat(i_ent_beat),
      .i_ent_beat_seq(i_ent_beat_seq),
      .i_ent_refuse(i_ent_refuse),
      .i_ent_refuse_len(i_ent_refuse_len),
      .i_ent_drop(i_ent_drop),
      .i_ent_drop_len(i_ent_drop_len),
      .o_entry_valid(),
      .i_entry_ready(i_entry_ready),
      .o_entry(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_plan_fault_valid(plan_fault_valid),
      .o_plan_fault(plan_fault)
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

  // Scheduler contract: a tree job is taken within 4 K_block clocks of its
  // grant, as the engine takes it in the clock after the grant, and its
  // charge is not zero
  logic take;

  assign take = i_job_valid && job_ready;

  always_comb begin
    if (i_job_valid) begin
      assume (i_job.waited != '0 && 32'(i_job.waited) < TIME_LIMIT_FACTOR * K_BLOCK);
      assume (i_job.charge != '0);
    end
  end

  // Clocks of the taken job from its start, the later of its grant and the
  // first clock in which the direct job before it no longer holds the
  // engine, and its limit of four times the larger of its charge and K_block
  logic run_r;
  logic begun_r;
  logic [INST_W-1:0] run_inst_r;
  logic [CLOCKS_W-1:0] run_clocks_r;
  logic [CLOCKS_W-1:0] run_limit_r;
  logic [CLOCKS_W-1:0] end_clocks_r;
  logic after_prior_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_r   <= 1'b0;
      begun_r <= 1'b0;
    end else begin
      end_clocks_r <= run_clocks_r;
      if (take) begin
        run_r <= 1'b1;
        begun_r <= !i_prior_busy;
        after_prior_r <= i_prior_busy;
        run_inst_r <= i_job.inst;
        run_clocks_r <= i_prior_busy ? '0 : i_job.waited + 1'b1;
        run_limit_r <= CLOCKS_W'(TIME_LIMIT_FACTOR) * CLOCKS_W'((i_job.charge > CHARGE_W'(K_BLOCK)) ?
                                                                i_job.charge : CHARGE_W'(K_BLOCK));
      end else begin
        if (job_end_valid) begin
          run_r <= 1'b0;
        end
        if (begun_r) begin
          run_clocks_r <= run_clocks_r + 1'b1;
        end else if (!i_prior_busy) begin
          begun_r <= 1'b1;
          run_clocks_r <= CLOCKS_W'(1);
        end
      end
    end
  end

  // End that the scheduler takes, a clock ahead of the report
  logic ending_valid_r;
  cor_tree_job_end_t ending_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ending_valid_r <= 1'b0;
    end else begin
      ending_valid_r <= job_ending_valid;
    end
    ending_r <= job_ending;
  end

  always_ff @(posedge clk) begin
    if (rst_n && live_r) begin
      // The scheduler's end is the reported end a clock earlier
      c_end_ending : assert (job_end_valid == ending_valid_r && (!job_end_valid || job_end == ending_r));

      // A job holds the executor until its end is reported, and the end
      // names its instance and the clocks it ran
      if (run_r && !job_end_valid) begin
        c_one_job : assert (!job_ready);
      end
      if (job_end_valid) begin
        c_end_known : assert (run_r);
        c_end_report : assert (job_end.inst == run_inst_r && job_end.clocks == end_clocks_r);
      end

      // A job ends at the latest in the clock its time reaches the limit
      if (run_r && !job_end_valid) begin
        c_within_limit : assert (run_clocks_r <= run_limit_r);
      end

      // A job stopped by the limit faults its instance with a plan cause, the
      // time rule unless an entry's rule failed in the same clock
      if (job_end_valid && job_end.limit) begin
        c_limit_clocks : assert (job_end.clocks == run_limit_r);
        c_limit_fault :
        assert (plan_fault_valid && plan_fault.inst == run_inst_r && plan_fault.rule != PLAN_OK);
      end

      // Induction lemmas: the unit's count and limit are the wrapper's
      if (run_r && !job_end_valid) begin
        c_run_active : assert (u_plan.job_active_r && u_plan.job_r.inst == run_inst_r);
        c_run_begun : assert (u_plan.started_r == begun_r);
        c_run_clocks : assert (u_plan.clocks_r == run_clocks_r && u_plan.limit_r == run_limit_r);
      end
      if (!run_r) begin
        c_idle : assert (!u_plan.job_active_r);
      end
    end
  end

  // Cases the cover run must reach. A job that waited long after its grant
  // reaches its limit within a bounded search.
  always_comb begin
    if (rst_n && live_r) begin
      v_end_limit : cover (job_end_valid && job_end.limit);
      v_end_done : cover (job_end_valid && !job_end.limit && end_clocks_r > CLOCKS_W'(2));
      v_end_after_prior : cover (job_end_valid && after_prior_r && end_clocks_r > CLOCKS_W'(2));
    end
  end

endmodule
