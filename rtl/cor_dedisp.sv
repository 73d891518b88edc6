// Dedispersion engine

module cor_dedisp
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Instances
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input cor_inst_state_e i_inst_state[NUM_INST],
    input logic [NUM_INST-1:0] i_inst_restart,
    input logic [LOAD_W-1:0] i_inst_load[NUM_INST],
    // Only the mode and the delay bank are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_chan_active_t i_chan_active,
    /* verilator lint_on UNUSEDSIGNAL */

    // Delay table writes into the shadow bank, held while a stream reads it
    input logic i_delay_wr_valid,
    input logic [CHAN_W-1:0] i_delay_wr_addr,
    input logic [UFRAC_W-1:0] i_delay_wr_data,
    output logic o_delay_hold,

    // Filterbank rings
    input  logic [TIME_W-1:0] i_ring_samples [NUM_INST],
    output logic [TIME_W-1:0] o_oldest_sample[NUM_INST],

    // Window fetch
    output logic o_rd_req_valid,
    input logic i_rd_req_ready,
    output cor_mem_req_t o_rd_req,
    input logic i_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_rd_data,
    input logic i_rd_last,
    input logic i_rd_err,
    input logic i_rd_req_fault,
    input logic i_rd_req_pass,

    // Tree executor's entry and state row reads
    output logic o_tree_rd_req_valid,
    input logic i_tree_rd_req_ready,
    output cor_mem_req_t o_tree_rd_req,
    input logic i_tree_rd_data_valid,
    input logic [AXI_DATA_W-1:0] i_tree_rd_data,
    input logic i_tree_rd_last,
    input logic i_tree_rd_err,
    input logic i_tree_rd_req_fault,
    input logic i_tree_rd_req_pass,

    // Tree executor's row writes
    output logic o_tree_wr_req_valid,
    input logic i_tree_wr_req_ready,
    output cor_mem_req_t o_tree_wr_req,
    output logic o_tree_wr_data_valid,
    input logic i_tree_wr_data_ready,
    output logic [AXI_DATA_W-1:0] o_tree_wr_data,
    input logic i_tree_wr_resp_valid,
    input logic i_tree_wr_resp_err,
    input logic i_tree_wr_req_fault,
    input logic i_tree_wr_req_pass,

    // Plan faults and saturated tree sums
    output logic o_plan_fault_valid,
    output cor_tree_plan_fault_t o_plan_fault,
    output logic o_tree_sat_valid,
    output logic [INST_W-1:0] o_tree_sat_inst,
    output logic [SAT_COUNT_W-1:0] o_tree_sat_count,

    // Spectral kurtosis flags
    output logic o_sk_req_valid,
    output cor_sk_req_t o_sk_req,
    input logic [SK_WORD_CHANNELS-1:0] i_sk_flags,

    // Drained rows
    output logic o_drain_valid,
    input logic i_drain_ready,
    output cor_drain_beat_t o_drain,
    output logic [NUM_INST-1:0] o_block_done,
    output logic [NUM_INST-1:0] o_fetch_busy,
    output logic [NUM_INST-1:0] o_block_start,
    output cor_inst_cfg_t o_block_cfg[NUM_INST]
);

  logic [NUM_INST-1:0] kill;
  logic [NUM_INST-1:0] kill_held;
  logic [NUM_INST-1:0] stream_bank;
  logic [NUM_INST-1:0] shadow_reader;
  logic delay_hold_r;
  logic [NUM_INST-1:0] fault;
  logic [NUM_INST-1:0] fetch_fault;
  logic [NUM_INST-1:0] tree_fault;
  logic [NUM_INST-1:0] plan_fault;
  logic job_valid;
  logic job_tree;
  logic job_ready;
  logic job_taken;
  cor_dedisp_job_t job;
  cor_tree_job_t tree_job;
  logic fetch_job_valid;
  logic fetch_job_ready;
  logic direct_idle;
  logic leaf_take;
  logic tree_job_valid;
  logic tree_job_ready;
  logic tree_idle;
  logic tree_ending_valid;
  cor_tree_job_end_t tree_ending;
  // The end report serves the testbenches' event logs only
  /* verilator lint_off UNUSEDSIGNAL */
  logic tree_end_valid;
  cor_tree_job_end_t tree_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_INST-1:0] write_busy;
  logic tree_busy_valid;
  logic [INST_W-1:0] tree_busy_inst;
  logic [TREE_BLOCK_W-1:0] tree_busy_block;
  logic leaf_valid;
  logic leaf_ready;
  cor_tree_leaf_load_t leaf;
  logic [1:0] leaf_loaded;
  logic [1:0] leaf_release;
  logic root_valid;
  logic root_ready;
  cor_tree_root_t root;
  logic [NUM_INST-1:0] reading_valid;
  logic [BLOCK_W-1:0] reading_block[NUM_INST];
  logic job_seen_r;

  logic beat_en;
  logic beat_half;
  logic [WIN_BANK_W-1:0] beat_bank;
  logic [WIN_DEPTH_W-1:0] beat_addr;
  logic [FFT_LANES-1:0] beat_lane_en;
  logic [GROUP_W-1:0] beat_group;
  logic [AXI_DATA_W-1:0] beat_data;
  logic win_wr_en;
  logic win_wr_half;
  logic [WIN_BANK_W-1:0] win_wr_bank;
  logic [WIN_DEPTH_W-1:0] win_wr_addr;
  logic [FFT_LANES-1:0] win_wr_lane_en;
  logic [AXI_DATA_W-1:0] win_wr_data;
  logic win_rd_en;
  logic win_rd_half;
  logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] win_rd_addr;
  logic [1:0] win_rd_lane;
  logic acc_rd_en;
  logic acc_rd_half;
  logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] acc_rd_addr;
  logic [1:0] acc_rd_lane;
  logic leaf_rd_en;
  logic leaf_rd_half;
  logic [WIN_BANKS-1:0][WIN_DEPTH_W-1:0] leaf_rd_addr;
  logic [1:0] leaf_rd_lane;
  logic [WIN_BANKS-1:0][UNIT_BITS-1:0] win_rd_data;

  logic [1:0] task_valid;
  cor_dedisp_task_t tasks[2];
  logic [1:0] task_stale;
  logic [1:0][BLOCK_CHANS-1:0][UFRAC_W-1:0] task_ufrac;
  logic [1:0] half_release;

  logic done_valid;
  cor_dedisp_done_t done;
  logic done_stale;
  logic [NUM_ACC_BANKS-1:0] bank_release;
  logic drain_rd_en;
  logic [ACC_BANK_W-1:0] drain_rd_bank;
  logic drain_rd_half;
  logic [ACC_ADDR_W-1:0] drain_rd_addr;
  logic [ACC_ROW_W-1:0] drain_rd_data;
  logic [SWEEP_W-1:0] drain_rd_sweep;

  cor_inst_cfg_t inst_cfg_r[NUM_INST];
  logic [LOAD_W-1:0] inst_load_r[NUM_INST];
  logic [NUM_INST-1:0] cfg_moved;
  logic cfg_moved_r;
  logic sched_job_ready;

  // Register the configurations and loads at the boundary, so that the
  // scheduler's wide cones start at registers and the port paths stay short
  // enough to take hold buffers. The restarts, states and channel mode stay
  // unregistered, because kills and a stream's mode and delay bank are taken
  // in the clock in which they arrive.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      inst_cfg_r[i]  <= i_inst_cfg[i];
      inst_load_r[i] <= i_inst_load[i];
    end
  end

  // Flag a configuration that changes at the ports
  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      cfg_moved[i] = i_inst_cfg[i] != inst_cfg_r[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_moved_r <= 1'b0;
    end else begin
      cfg_moved_r <= |cfg_moved;
    end
  end

  // Grant nothing in the clock in which a changed configuration reaches the
  // scheduler. A commit that arrives in the clock before a block's first
  // grant then still makes the block be prepared again, as it did without
  // the register, and one that arrives in the grant's own clock does not. A
  // job already offered keeps its handshake.
  assign sched_job_ready = job_ready && !cfg_moved_r;

  // Decide the next job once the fetcher has issued the reads of the last
  // one and the executor has ended its job. A direct job then waits until
  // the executor has given back the window buffer and its root rows. A tree
  // job starts at once, but its leaf loads wait until no half holds a direct
  // job's window, so the two never share a half or the buffer's read port.
  assign job_ready = fetch_job_ready && tree_job_ready;
  assign fetch_job_valid = job_valid && !job_tree && tree_idle;
  assign tree_job_valid = job_valid && job_tree;
  assign leaf_take = leaf_valid && leaf_ready && direct_idle;
  assign job_taken = (fetch_job_valid && fetch_job_ready) || (tree_job_valid && tree_job_ready);

  // Faults that kill an instance's work here
  always_comb begin
    plan_fault = '0;
    if (o_plan_fault_valid) begin
      plan_fault[o_plan_fault.inst] = 1'b1;
    end
  end

  assign fault = fetch_fault | tree_fault | plan_fault;

  // Scheduler
  cor_dedisp_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .i_inst_cfg(inst_cfg_r),
      .i_inst_state(i_inst_state),
      .i_inst_restart(i_inst_restart),
      .i_inst_load(inst_load_r),
      .i_mode(i_chan_active.mode),
      .i_delay_bank(i_chan_active.delay_bank),
      .i_ring_samples(i_ring_samples),
      .i_fault(fault),
      .o_kill(kill),
      .o_kill_held(kill_held),
      .o_stream_bank(stream_bank),
      .i_job_ready(sched_job_ready),
      .i_job_taken(job_taken),
      .o_job_valid(job_valid),
      .o_job_tree(job_tree),
      .o_job(job),
      .o_tree_job(tree_job),
      .i_tree_ending_valid(tree_ending_valid),
      .i_tree_ending(tree_ending),
      .i_tree_busy_valid(tree_busy_valid),
      .i_tree_busy_inst(tree_busy_inst),
      .i_tree_busy_block(tree_busy_block),
      .i_write_busy(write_busy),
      .o_block_cfg(o_block_cfg),
      .i_reading_valid(reading_valid),
      .i_reading_block(reading_block),
      .o_oldest_sample(o_oldest_sample)
  );

  // Window fetch
  cor_dedisp_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .i_job_valid(fetch_job_valid),
      .o_job_ready(fetch_job_ready),
      .i_job(job),
      .i_kill(kill),
      .i_leaf_valid(leaf_valid && direct_idle),
      .o_leaf_ready(leaf_ready),
      .i_leaf(leaf),
      .o_leaf_loaded(leaf_loaded),
      .i_leaf_release(leaf_release),
      .o_direct_idle(direct_idle),
      .i_delay_wr_valid(i_delay_wr_valid),
      .i_delay_wr_addr(i_delay_wr_addr),
      .i_delay_wr_data(i_delay_wr_data),
      .i_delay_bank(i_chan_active.delay_bank),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req(o_rd_req),
      .i_rd_data_valid(i_rd_data_valid),
      .i_rd_data(i_rd_data),
      .i_rd_last(i_rd_last),
      .i_rd_err(i_rd_err),
      .i_rd_req_fault(i_rd_req_fault),
      .i_rd_req_pass(i_rd_req_pass),
      .o_win_wr_en(beat_en),
      .o_win_wr_half(beat_half),
      .o_win_wr_bank(beat_bank),
      .o_win_wr_addr(beat_addr),
      .o_win_wr_lane_en(beat_lane_en),
      .o_win_wr_group(beat_group),
      .o_win_wr_data(beat_data),
      .o_sk_req_valid(o_sk_req_valid),
      .o_sk_req(o_sk_req),
      .o_task_valid(task_valid),
      .o_task(tasks),
      .o_task_stale(task_stale),
      .o_task_ufrac(task_ufrac),
      .i_half_release(half_release),
      .o_reading_valid(reading_valid),
      .o_reading_block(reading_block),
      .o_reading_stale(o_fetch_busy),
      .o_fault(fetch_fault)
  );

  // Tree executor
  cor_dedisp_tree u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .i_job_valid(tree_job_valid),
      .o_job_ready(tree_job_ready),
      .i_prior_busy(!direct_idle),
      .i_job(tree_job),
      .o_job_ending_valid(tree_ending_valid),
      .o_job_ending(tree_ending),
      .o_job_end_valid(tree_end_valid),
      .o_job_end(tree_end),
      .i_kill(kill),
      .o_write_busy(write_busy),
      .o_idle(tree_idle),
      .o_busy_valid(tree_busy_valid),
      .o_busy_inst(tree_busy_inst),
      .o_busy_block(tree_busy_block),
      .o_plan_fault_valid(o_plan_fault_valid),
      .o_plan_fault(o_plan_fault),
      .o_fault(tree_fault),
      .o_sat_valid(o_tree_sat_valid),
      .o_sat_inst(o_tree_sat_inst),
      .o_sat_count(o_tree_sat_count),
      .o_rd_req_valid(o_tree_rd_req_valid),
      .i_rd_req_ready(i_tree_rd_req_ready),
      .o_rd_req(o_tree_rd_req),
      .i_rd_data_valid(i_tree_rd_data_valid),
      .i_rd_data(i_tree_rd_data),
      .i_rd_last(i_tree_rd_last),
      .i_rd_err(i_tree_rd_err),
      .i_rd_req_fault(i_tree_rd_req_fault),
      .i_rd_req_pass(i_tree_rd_req_pass),
      .o_wr_req_valid(o_tree_wr_req_valid),
      .i_wr_req_ready(i_tree_wr_req_ready),
      .o_wr_req(o_tree_wr_req),
      .o_wr_data_valid(o_tree_wr_data_valid),
      .i_wr_data_ready(i_tree_wr_data_ready),
      .o_wr_data(o_tree_wr_data),
      .i_wr_resp_valid(i_tree_wr_resp_valid),
      .i_wr_resp_err(i_tree_wr_resp_err),
      .i_wr_req_fault(i_tree_wr_req_fault),
      .i_wr_req_pass(i_tree_wr_req_pass),
      .o_leaf_load_valid(leaf_valid),
      .i_leaf_load_ready(leaf_ready && direct_idle),
      .o_leaf_load(leaf),
      .i_leaf_loaded(leaf_loaded),
      .o_leaf_release(leaf_release),
      .o_win_rd_en(leaf_rd_en),
      .o_win_rd_half(leaf_rd_half),
      .o_win_rd_addr(leaf_rd_addr),
      .o_win_rd_lane(leaf_rd_lane),
      .i_win_rd_data(win_rd_data),
      .o_root_valid(root_valid),
      .i_root_ready(root_ready),
      .o_root(root)
  );

  // SK zeroing
  cor_dedisp_sk u_sk (
      .clk(clk),
      .rst_n(rst_n),
      .i_wr_en(beat_en),
      .i_wr_half(beat_half),
      .i_wr_bank(beat_bank),
      .i_wr_addr(beat_addr),
      .i_wr_lane_en(beat_lane_en),
      .i_wr_group(beat_group),
      .i_wr_data(beat_data),
      .i_sk_flags(i_sk_flags),
      .o_win_wr_en(win_wr_en),
      .o_win_wr_half(win_wr_half),
      .o_win_wr_bank(win_wr_bank),
      .o_win_wr_addr(win_wr_addr),
      .o_win_wr_lane_en(win_wr_lane_en),
      .o_win_wr_data(win_wr_data)
  );

  // Share the window buffer's read port. The accumulator and the executor
  // never read in one clock, because a tree job starts only once both halves
  // are free and a direct job only once the executor is idle.
  assign win_rd_en   = acc_rd_en || leaf_rd_en;
  assign win_rd_half = leaf_rd_en ? leaf_rd_half : acc_rd_half;
  assign win_rd_addr = leaf_rd_en ? leaf_rd_addr : acc_rd_addr;
  assign win_rd_lane = leaf_rd_en ? leaf_rd_lane : acc_rd_lane;

  // Window buffer
  cor_dedisp_window u_window (
      .clk(clk),
      .rst_n(rst_n),
      .i_wr_en(win_wr_en),
      .i_wr_half(win_wr_half),
      .i_wr_bank(win_wr_bank),
      .i_wr_addr(win_wr_addr),
      .i_wr_lane_en(win_wr_lane_en),
      .i_wr_data(win_wr_data),
      .i_rd_en(win_rd_en),
      .i_rd_half(win_rd_half),
      .i_rd_addr(win_rd_addr),
      .i_rd_lane(win_rd_lane),
      .o_rd_data(win_rd_data)
  );

  // Accumulator
  cor_dedisp_accum u_accum (
      .clk(clk),
      .rst_n(rst_n),
      .i_task_valid(task_valid),
      .i_task(tasks),
      .i_task_stale(task_stale),
      .i_task_ufrac(task_ufrac),
      .o_half_release(half_release),
      .i_kill(kill),
      .i_root_valid(root_valid),
      .o_root_ready(root_ready),
      .i_root(root),
      .o_win_rd_en(acc_rd_en),
      .o_win_rd_half(acc_rd_half),
      .o_win_rd_addr(acc_rd_addr),
      .o_win_rd_lane(acc_rd_lane),
      .i_win_rd_data(win_rd_data),
      .o_done_valid(done_valid),
      .o_done(done),
      .o_done_stale(done_stale),
      .i_bank_release(bank_release),
      .i_drain_rd_en(drain_rd_en),
      .i_drain_rd_bank(drain_rd_bank),
      .i_drain_rd_half(drain_rd_half),
      .i_drain_rd_addr(drain_rd_addr),
      .o_drain_rd_data(drain_rd_data),
      .o_drain_rd_sweep(drain_rd_sweep)
  );

  // Drain
  cor_dedisp_drain u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .i_done_valid(done_valid),
      .i_done(done),
      .i_done_stale(done_stale),
      .i_kill(kill),
      .i_kill_held(kill_held),
      .i_restart(i_inst_restart),
      .o_bank_release(bank_release),
      .o_rd_en(drain_rd_en),
      .o_rd_bank(drain_rd_bank),
      .o_rd_half(drain_rd_half),
      .o_rd_addr(drain_rd_addr),
      .i_rd_data(drain_rd_data),
      .i_rd_sweep(drain_rd_sweep),
      .o_drain_valid(o_drain_valid),
      .i_drain_ready(i_drain_ready),
      .o_drain(o_drain),
      .o_block_done(o_block_done)
  );

  // Hold delay writes while a live stream still reads the shadow bank, which
  // the old streams do from a mode change's bank swap until their restarts
  // arrive here
  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      shadow_reader[i] = !kill[i] && (stream_bank[i] != i_chan_active.delay_bank);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_hold_r <= 1'b0;
    end else begin
      delay_hold_r <= |shadow_reader;
    end
  end

  assign o_delay_hold = delay_hold_r;

  // Mark a block's start in the clock after the grant of its first job, when
  // the block's configuration is presented. A grant needs the previous job
  // taken, so the job valid falls between jobs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_seen_r <= 1'b0;
    end else begin
      job_seen_r <= job_valid;
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      o_block_start[i] = job_valid && !job_seen_r &&
          (job_tree ? tree_job.first_of_block && (tree_job.inst == INST_W'(i)) :
          (job.dm_lo == '0) && (job.inst == INST_W'(i)));
    end
  end

`ifndef SYNTHESIS
  // The accumulator and the executor never share the window read port, and
  // a half never serves both
  a_read_port_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_rd_en && leaf_rd_en));
  a_leaf_half_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (leaf_loaded & task_valid) == '0);
  a_leaves_alone :
  assert property (@(posedge clk) disable iff (!rst_n) leaf_take |-> task_valid == '0 && !acc_rd_en);
  a_direct_alone :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_job_valid && fetch_job_ready |-> tree_idle);

  // No job is granted as a changed configuration reaches the scheduler
  a_no_grant_on_move :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && cfg_moved_r && !job_valid |=> !job_valid);

  // A kill is a restart or a held kill
  a_kill_parts :
  assert property (@(posedge clk) disable iff (!rst_n) kill == (kill_held | i_inst_restart));

  // Reads go to an instance window, never the ring's
  a_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_rd_req_valid |-> int'(o_rd_req.owner) < NUM_INST);

  // A killed tree instance gets no job while a row write of its old stream
  // is unanswered
  logic [NUM_INST-1:0] old_writes_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_writes_r <= '0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (kill[i]) begin
          old_writes_r[i] <= 1'b1;
        end else if (!write_busy[i]) begin
          old_writes_r[i] <= 1'b0;
        end
      end
    end
  end

  a_no_job_while_writing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_job_valid && tree_job_ready |-> !old_writes_r[tree_job.inst]);

  // A tree job is taken in the clock after its grant, well before its time
  // limit, as the time limit proof assumes
  a_tree_taken_at_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      tree_job_valid |-> tree_job_ready && tree_job.waited == (CHARGE_W + 2)'(1));

  // A mode change's restarts reach the engine at most C/4 + 6 clocks after
  // its bank swap, so delay writes are held for at most C/4 + 8
  int unsigned hold_clocks_r;

  always_ff @(posedge clk) begin
    if (!rst_n || !delay_hold_r) begin
      hold_clocks_r <= 0;
    end else begin
      hold_clocks_r <= hold_clocks_r + 1;
    end
  end

  a_delay_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hold_clocks_r <= MAX_CHANNELS / 4 + 8);

  // A live job's rows are computed with the delay bank its stream started with
  for (genvar h = 0; h < 2; h++) begin : g_task_bank
    a_task_stream_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        task_valid[h] && !task_stale[h] && !kill[tasks[h].job.inst] |->
        tasks[h].job.delay_bank == stream_bank[tasks[h].job.inst]);
  end

  a_job_stream_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !kill[job.inst] |-> job.delay_bank == stream_bank[job.inst]);

  // No delay write lands in a bank that a live stream reads
  a_delay_write_unread :
  assert property (@(posedge clk) disable iff (!rst_n) i_delay_wr_valid |-> shadow_reader == '0);
`endif

endmodule
