// Dedispersion job scheduler

module cor_dedisp_sched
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
    input cor_mode_e i_mode,
    input logic i_delay_bank,
    input logic [TIME_W-1:0] i_ring_samples[NUM_INST],
    input logic [NUM_INST-1:0] i_fault,
    output logic [NUM_INST-1:0] o_kill,
    output logic [NUM_INST-1:0] o_kill_held,
    output logic [NUM_INST-1:0] o_stream_bank,

    // Jobs, granted when the engine can take one and handed on when taken
    input logic i_job_ready,
    input logic i_job_taken,
    output logic o_job_valid,
    output logic o_job_tree,
    output cor_dedisp_job_t o_job,
    output cor_tree_job_t o_tree_job,

    // Tree job ends in the executor's clock of the end, a clock ahead of its
    // report, the executor's job and its unanswered row writes
    input logic i_tree_ending_valid,
    input cor_tree_job_end_t i_tree_ending,
    input logic i_tree_busy_valid,
    input logic [INST_W-1:0] i_tree_busy_inst,
    input logic [BLOCK_W-1:0] i_tree_busy_block,
    input logic [NUM_INST-1:0] i_write_busy,

    // Configuration of each instance's latest started block
    output cor_inst_cfg_t o_block_cfg[NUM_INST],

    // Oldest block of each instance whose reads are not complete
    input  logic [NUM_INST-1:0] i_reading_valid,
    input  logic [ BLOCK_W-1:0] i_reading_block[NUM_INST],
    output logic [  TIME_W-1:0] o_oldest_sample[NUM_INST]
);

  localparam int J_W = 6;
  localparam int LEAF_BLOCKS = LEAF_SHIFT_MAX / BLOCK_SAMPLES;
  localparam int WAIT_W = CHARGE_W + 2;

  // Block descriptor of each instance
  logic [NUM_INST-1:0] prep_idle;
  logic [NUM_INST-1:0] desc_valid;
  logic [NUM_INST-1:0] desc_moved;
  logic [NUM_INST-1:0] desc_done;
  logic [NUM_INST-1:0] desc_clear;
  logic [NUM_INST-1:0] reload;
  cor_inst_cfg_t cfg_r[NUM_INST];
  logic [DMSTEP_W-1:0] step_r[NUM_INST];
  logic [CHAN_CNT_W-1:0] chans_r[NUM_INST];
  logic [AXI_ADDR_W-1:0] plan_addr_r[NUM_INST];
  logic [AXI_ADDR_W-1:0] state_addr_r[NUM_INST];
  logic [ENGINE_DELAY_W-1:0] dmax_r[NUM_INST];
  logic [J_W-1:0] jobs_r[NUM_INST];
  logic [TRIAL_W-1:0] quot_r[NUM_INST];
  logic [J_W-1:0] big_jobs_r[NUM_INST];
  logic [COST_W-1:0] cost_big_r[NUM_INST];
  logic [COST_W-1:0] cost_small_r[NUM_INST];
  logic [BDM_W-1:0] step_big_r[NUM_INST];
  logic [BDM_W-1:0] step_small_r[NUM_INST];
  cor_inst_cfg_t block_cfg_r[NUM_INST];
  // Whether a block's larger jobs are fetch-bound, for the cover points only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_INST-1:0] fetch_bound;
  /* verilator lint_on UNUSEDSIGNAL */

  // Tree jobs of each instance
  logic [NUM_INST-1:0] tree_r;
  logic [NUM_INST-1:0] tree_valid;
  logic [ENTRY_IDX_W-1:0] tree_first_entry[NUM_INST];
  logic [JOB_ENTRIES_W-1:0] tree_entries[NUM_INST];
  logic [JOB_ROOTS_W-1:0] tree_roots[NUM_INST];
  logic [DM_W-1:0] tree_first_trial[NUM_INST];
  logic [NUM_INST-1:0] tree_first;
  logic [NUM_INST-1:0] tree_last;
  logic [CHARGE_W-1:0] tree_charge[NUM_INST];
  logic [NUM_INST-1:0] tree_wait_r;
  logic [NUM_INST-1:0] first_job;
  logic [NUM_INST-1:0] last_job;

  // Late payments of tree jobs
  logic [CHARGE_W-1:0] flight_charge_r;
  logic [NUM_INST-1:0] late_due;
  logic [NUM_INST-1:0] late_pend_r;
  logic [COST_W-1:0] late_r[NUM_INST];

  // Progress of each instance
  logic [BLOCK_W-1:0] next_block_r[NUM_INST];
  logic [J_W-1:0] job_index_r[NUM_INST];
  logic [DM_W-1:0] dm_next_r[NUM_INST];
  logic [BDM_W-1:0] bdm_next_r[NUM_INST];
  logic [NUM_INST-1:0] fault_hold_r;
  cor_mode_e stream_mode_r[NUM_INST];
  logic [NUM_INST-1:0] stream_bank_r;
  logic [NUM_INST-1:0] ready_r;
  logic [NUM_INST-1:0] ring_wait_r;
  logic [NUM_INST-1:0] state_running_r;
  logic [NUM_INST-1:0] running;
  logic [NUM_INST-1:0] kill;

  // Credits in half engine clocks with a 23-bit fraction
  logic signed [CREDIT_BITS-1:0] credit_r[NUM_INST];
  logic [CREDIT_FRAC_W-1:0] frac_r[NUM_INST];
  logic [1:0] carry_r[NUM_INST];
  logic [COST_W-1:0] next_cost_r[NUM_INST];
  logic best_found_r;
  logic [INST_W-1:0] best_inst_r;
  logic [NUM_INST-1:0] eligible;
  logic [NUM_INST-1:0] candidate;
  logic rr_found;
  logic [INST_W-1:0] rr_inst;
  logic best_found;
  logic [INST_W-1:0] best_inst;
  logic [NUM_INST-1:0][NUM_INST-1:0] credit_above;
  logic [NUM_INST-1:0][NUM_INST-1:0] rr_before;
  logic [NUM_INST-1:0] best_onehot;
  logic [INST_W-1:0] last_r;
  logic grant;
  logic [INST_W-1:0] grant_inst;
  logic [NUM_INST-1:0] grant_onehot;
  logic job_valid_r;
  logic job_tree_r;
  logic [INST_W-1:0] job_inst_r;
  logic [WAIT_W-1:0] job_wait_r;
  cor_dedisp_job_t job_r;
  cor_tree_job_t tree_job_r;

  // Oldest block of a tree instance, two stages
  logic [BLOCK_W-1:0] tree_oldest_block_r[NUM_INST];
  logic [TIME_W-1:0] tree_oldest_r[NUM_INST];

  // Set when j was granted while i waited eligible
  logic [NUM_INST-1:0][NUM_INST-1:0] since_r;

  // Register the instance states for timing. A stop or an outside fault then
  // kills the jobs one clock later, as if it had come a clock later, and only
  // a restart reaches the drain's stale mark in its own clock.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_running_r <= '0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        state_running_r[i] <= (i_inst_state[i] == INST_RUNNING);
      end
    end
  end

  // Kill every job of an instance that restarts, faults or stops
  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      running[i] = state_running_r[i] && !fault_hold_r[i];
      kill[i] = i_inst_restart[i] || i_fault[i] || !running[i];
    end
  end

  assign o_kill = kill;
  assign o_kill_held = i_fault | ~running;

  // Descriptors and tree job splits
  for (genvar i = 0; i < NUM_INST; i++) begin : g_desc
    // Load again for a block not yet started, but never in the clock of its
    // first grant, which takes the descriptor as it stands
    assign reload[i] = prep_idle[i] && !(grant && grant_inst == INST_W'(i)) &&
        (!desc_valid[i] || (first_job[i] && desc_moved[i]));
    assign desc_clear[i] = (grant && grant_inst == INST_W'(i) && last_job[i]) || i_inst_restart[i];

    cor_dedisp_sched_desc u_desc (
        .clk(clk),
        .rst_n(rst_n),
        .i_cfg(i_inst_cfg[i]),
        .i_mode(i_mode),
        .i_reload(reload[i]),
        .i_clear(desc_clear[i]),
        .o_idle(prep_idle[i]),
        .o_valid(desc_valid[i]),
        .o_moved(desc_moved[i]),
        .o_done(desc_done[i]),
        .o_cfg(cfg_r[i]),
        .o_step(step_r[i]),
        .o_chans(chans_r[i]),
        .o_plan_addr(plan_addr_r[i]),
        .o_state_addr(state_addr_r[i]),
        .o_dmax(dmax_r[i]),
        .o_jobs(jobs_r[i]),
        .o_quot(quot_r[i]),
        .o_big_jobs(big_jobs_r[i]),
        .o_cost_big(cost_big_r[i]),
        .o_cost_small(cost_small_r[i]),
        .o_step_big(step_big_r[i]),
        .o_step_small(step_small_r[i]),
        .o_fetch_bound(fetch_bound[i])
    );

    assign tree_r[i] = cfg_r[i].tree.tree;

    cor_dedisp_sched_tree u_tree (
        .clk(clk),
        .rst_n(rst_n),
        .i_load(desc_done[i] && tree_r[i]),
        .i_entries(cfg_r[i].tree.entries),
        .i_ndm(cfg_r[i].ndm),
        .i_grant(grant && grant_inst == INST_W'(i) && tree_r[i]),
        .i_clear(i_inst_restart[i]),
        .o_valid(tree_valid[i]),
        .o_first_entry(tree_first_entry[i]),
        .o_entries(tree_entries[i]),
        .o_roots(tree_roots[i]),
        .o_first_trial(tree_first_trial[i]),
        .o_first(tree_first[i]),
        .o_last(tree_last[i]),
        .o_charge(tree_charge[i])
    );

    // A tree block ends with its last entry, a direct block with its last job
    assign first_job[i] = tree_r[i] ? tree_first[i] : (job_index_r[i] == '0);
    assign last_job[i]  = tree_r[i] ? tree_last[i] : (job_index_r[i] == jobs_r[i] - 1'b1);
  end

  // Block readiness and progress. A block of a stream whose channel mode has
  // gone is never started, because the restart that ends the stream reaches
  // the engine only after the detector has passed on the stream's last sample.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_hold_r <= '0;
      ready_r <= '0;
      for (int i = 0; i < NUM_INST; i++) begin
        stream_mode_r[i] <= cor_mode_e'('0);
        next_block_r[i] <= '0;
        job_index_r[i] <= '0;
        dm_next_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        // A tree block waits for no delay, for its next job's size, and after a
        // restart for the old stream's row writes to be answered
        ready_r[i] <= desc_valid[i] && !reload[i] && running[i] && !kill[i] && prep_idle[i] &&
            (stream_mode_r[i] == i_mode) && !ring_wait_r[i] &&
            (i_ring_samples[i] > ({next_block_r[i], 8'hFF} + (tree_r[i] ? '0 : TIME_W'(dmax_r[i])))) &&
            (!tree_r[i] || (tree_valid[i] && !tree_wait_r[i]));
        if (i_fault[i]) begin
          fault_hold_r[i] <= 1'b1;
        end
        if (grant && grant_inst == INST_W'(i)) begin
          ready_r[i] <= 1'b0;
          if (last_job[i]) begin
            job_index_r[i] <= '0;
            dm_next_r[i] <= '0;
            next_block_r[i] <= next_block_r[i] + 1'b1;
          end else begin
            job_index_r[i] <= job_index_r[i] + 1'b1;
            dm_next_r[i] <= dm_next_r[i] + DM_W'(quot_r[i]) + DM_W'(job_index_r[i] < big_jobs_r[i]);
          end
        end
        if (i_inst_restart[i]) begin
          stream_mode_r[i] <= i_mode;
          fault_hold_r[i] <= 1'b0;
          ready_r[i] <= 1'b0;
          next_block_r[i] <= '0;
          job_index_r[i] <= '0;
          dm_next_r[i] <= '0;
        end
      end
    end
  end

  // Ignore the ring count after a restart until it has started again from
  // zero. The normalizer restarts its ring some clocks after the engine, once
  // the old stream's last samples have passed its statistics and its last tile
  // is written, and until then the count is still the old stream's.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_wait_r <= '0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (i_inst_restart[i]) begin
          ring_wait_r[i] <= 1'b1;
        end else if (i_ring_samples[i] == '0) begin
          ring_wait_r[i] <= 1'b0;
        end
      end
    end
  end

  // Wait after a kill of a tree instance until its row writes are answered,
  // so that no write of an old stream lands after one of the new stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tree_wait_r <= '1;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (kill[i]) begin
          tree_wait_r[i] <= 1'b1;
        end else if (!i_write_busy[i]) begin
          tree_wait_r[i] <= 1'b0;
        end
      end
    end
  end

  // Delay of the next job's first trial
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (desc_done[i]) begin
        bdm_next_r[i] <= BDM_W'(cfg_r[i].dm0);
      end else if (grant && grant_inst == INST_W'(i)) begin
        bdm_next_r[i] <= bdm_next_r[i] + ((job_index_r[i] < big_jobs_r[i]) ? step_big_r[i] : step_small_r[i]);
      end
    end
  end

  // Pick an instance in round-robin order after the last grant among ready
  // instances whose credit is not negative, else the ready one with most credit.
  // The last granted instance comes last, so an eligible instance waits for at
  // most one grant of each other instance.
  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      // A tree job's late payment takes its instance's credit update for one
      // clock, in which the instance is not granted
      eligible[i]  = ready_r[i] && !kill[i] && !late_pend_r[i] && !credit_r[i][CREDIT_BITS-1];
      candidate[i] = ready_r[i] && !kill[i] && !late_pend_r[i];
    end
  end

  always_comb begin
    rr_found = 1'b0;
    rr_inst  = last_r;
    for (int k = 1; k <= NUM_INST; k++) begin
      if (!rr_found && eligible[INST_W'(last_r+INST_W'(k))]) begin
        rr_found = 1'b1;
        rr_inst  = INST_W'(last_r + INST_W'(k));
      end
    end
  end

  // Compare the credits pairwise in parallel for timing. The best candidate
  // has more credit than every candidate before it in round-robin order and no
  // less than every one after it, so a tie goes to the first in that order.
  always_comb begin
    for (int k = 0; k < NUM_INST; k++) begin
      for (int j = 0; j < NUM_INST; j++) begin
        credit_above[k][j] = credit_r[k] > credit_r[j];
        rr_before[j][k] = INST_W'(INST_W'(j) - last_r - 1'b1) < INST_W'(INST_W'(k) - last_r - 1'b1);
      end
    end
  end

  always_comb begin
    best_found = |candidate;
    best_inst  = last_r;
    for (int k = 0; k < NUM_INST; k++) begin
      best_onehot[k] = candidate[k];
      for (int j = 0; j < NUM_INST; j++) begin
        if (j != k && candidate[j]) begin
          if (rr_before[j][k] ? !credit_above[k][j] : credit_above[j][k]) begin
            best_onehot[k] = 1'b0;
          end
        end
      end
    end
    for (int k = 0; k < NUM_INST; k++) begin
      if (best_onehot[k]) begin
        best_inst = INST_W'(k);
      end
    end
  end

  // The fallback choice is registered for timing and rechecked against the
  // current candidates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best_found_r <= 1'b0;
      best_inst_r  <= '0;
    end else begin
      best_found_r <= best_found;
      best_inst_r  <= best_inst;
    end
  end

  assign grant_inst = rr_found ? rr_inst : best_inst_r;
  assign grant = (rr_found || (best_found_r && candidate[best_inst_r])) && i_job_ready && !job_valid_r;
  assign grant_onehot = grant ? (NUM_INST'(1) << grant_inst) : '0;

  // Held credit of an instance, clamped to one largest job
  function automatic logic signed [CREDIT_BITS-1:0] held_credit(
      logic signed [CREDIT_BITS-1:0] credit, logic ready);
    logic signed [CREDIT_BITS-1:0] held;
    held = credit;
    if (held > CREDIT_BITS'(CREDIT_LIMIT)) begin
      held = CREDIT_BITS'(CREDIT_LIMIT);
    end
    if (held < -CREDIT_BITS'(CREDIT_LIMIT)) begin
      held = -CREDIT_BITS'(CREDIT_LIMIT);
    end
    // An instance without a ready job banks no credit
    if (!ready && held > 0) begin
      held = '0;
    end
    return held;
  endfunction

  // A tree job that took E clocks from its start against its nominal charge N
  // pays E - N more when E exceeds N, in half clocks. The end is taken from
  // the executor a clock ahead of its report and registered, so the payment
  // enters the credit in the report clock, in which its instance is not
  // granted, and the credit add keeps a clock of its own. A job stopped at the
  // time limit pays nothing, because its fault returns the credit to zero.
  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      late_due[i] = i_tree_ending_valid && !i_tree_ending.limit && (i_tree_ending.inst == INST_W'(i)) &&
          (i_tree_ending.clocks > (CHARGE_W + 2)'(flight_charge_r));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_pend_r <= '0;
      flight_charge_r <= '0;
    end else begin
      late_pend_r <= late_due;
      if (grant && tree_r[grant_inst]) begin
        flight_charge_r <= tree_charge[grant_inst];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      late_r[i] <= COST_W'(i_tree_ending.clocks - (CHARGE_W + 2)'(flight_charge_r)) << 1;
    end
  end

  // Earn load every clock and pay for each granted job. Both outcomes are
  // formed before the grant is known, which then only selects one, for timing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_INST; i++) begin
        credit_r[i] <= '0;
        frac_r[i]   <= '0;
        carry_r[i]  <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        logic [CREDIT_FRAC_W+1:0] gained;
        logic signed [CREDIT_BITS-1:0] earned;
        logic signed [CREDIT_BITS-1:0] paid;
        gained = (CREDIT_FRAC_W + 2)'(frac_r[i]) + (CREDIT_FRAC_W + 2)'(i_inst_load[i]);
        earned = credit_r[i] + CREDIT_BITS'(carry_r[i]);
        paid   = earned - CREDIT_BITS'(late_pend_r[i] ? late_r[i] : next_cost_r[i]);
        // The carry into whole half clocks is registered for timing
        if (!running[i] || i_inst_restart[i]) begin
          credit_r[i] <= '0;
          frac_r[i]   <= '0;
          carry_r[i]  <= '0;
        end else begin
          credit_r[i] <= (grant_onehot[i] || late_pend_r[i]) ? held_credit(
              paid, ready_r[i]
          ) : held_credit(
              earned, ready_r[i]
          );
          frac_r[i] <= gained[CREDIT_FRAC_W-1:0];
          carry_r[i] <= gained[CREDIT_FRAC_W+1:CREDIT_FRAC_W];
        end
        next_cost_r[i] <= tree_r[i] ? COST_W'(tree_charge[i]) << 1 :
            (job_index_r[i] < big_jobs_r[i]) ? cost_big_r[i] : cost_small_r[i];
      end
    end
  end

  // Give each stream the delay bank that is active when it starts. A mode
  // change swaps the bank up to C/4 + 6 clocks before its restart arrives
  // here, and the old stream's jobs must keep reading the old bank until then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_bank_r <= '0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        if (i_inst_restart[i] || !running[i]) begin
          stream_bank_r[i] <= i_delay_bank;
        end
      end
    end
  end

  assign o_stream_bank = stream_bank_r;

  // Hold the granted job until the fetcher or the executor takes it, and
  // count the clocks it waits for a tree job's time from its grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_r <= 1'b0;
      job_tree_r <= 1'b0;
      job_inst_r <= '0;
      job_wait_r <= '0;
      last_r <= INST_W'(NUM_INST - 1);
    end else begin
      if (job_valid_r && job_wait_r != '1) begin
        job_wait_r <= job_wait_r + 1'b1;
      end
      if (grant) begin
        job_valid_r <= 1'b1;
        job_tree_r <= tree_r[grant_inst];
        job_inst_r <= grant_inst;
        job_wait_r <= WAIT_W'(1);
        last_r <= grant_inst;
      end else if (i_job_taken || kill[job_inst_r]) begin
        job_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      job_r.inst <= grant_inst;
      job_r.block <= next_block_r[grant_inst];
      job_r.dm_lo <= dm_next_r[grant_inst];
      job_r.trials <= (job_index_r[grant_inst] < big_jobs_r[grant_inst]) ?
          quot_r[grant_inst] + 1'b1 : quot_r[grant_inst];
      job_r.last_of_block <= last_job[grant_inst];
      job_r.bdm_lo <= bdm_next_r[grant_inst];
      job_r.dm_step <= step_r[grant_inst];
      job_r.chans <= chans_r[grant_inst];
      job_r.nf <= cfg_r[grant_inst].nf;
      job_r.sk_code <= cfg_r[grant_inst].sk_code;
      job_r.base <= cfg_r[grant_inst].window.base;
      job_r.delay_bank <= stream_bank_r[grant_inst];
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      tree_job_r <= '{
          inst: grant_inst,
          block: next_block_r[grant_inst],
          first_entry: tree_first_entry[grant_inst],
          entries: tree_entries[grant_inst],
          roots: tree_roots[grant_inst],
          first_trial: tree_first_trial[grant_inst],
          first_of_block: tree_first[grant_inst],
          last_of_block: tree_last[grant_inst],
          base: cfg_r[grant_inst].window.base,
          plan_addr: plan_addr_r[grant_inst],
          state_addr: state_addr_r[grant_inst],
          chans: chans_r[grant_inst],
          ndm: cfg_r[grant_inst].ndm,
          plan_entries: cfg_r[grant_inst].tree.entries,
          sk_code: cfg_r[grant_inst].sk_code,
          charge: tree_charge[grant_inst],
          waited: '0
      };
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job_tree = job_tree_r;
  assign o_job = job_r;

  always_comb begin
    o_tree_job = tree_job_r;
    o_tree_job.waited = job_wait_r;
  end

  // Hand on the configuration that the block's jobs were prepared from, so
  // that the boxcar stage and the sifter start the block with the same grid
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (grant && grant_inst == INST_W'(i) && first_job[i]) begin
        block_cfg_r[i] <= cfg_r[i];
      end
    end
  end

  assign o_block_cfg = block_cfg_r;

  // Oldest block of a tree instance, that of its job in the executor, of its
  // job waiting to be taken, or its next block, whose leaves reach back 768
  // samples. Two stages for timing, which only makes the report later.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (i_tree_busy_valid && i_tree_busy_inst == INST_W'(i)) begin
        tree_oldest_block_r[i] <= i_tree_busy_block;
      end else if (job_valid_r && job_tree_r && job_inst_r == INST_W'(i)) begin
        tree_oldest_block_r[i] <= tree_job_r.block;
      end else begin
        tree_oldest_block_r[i] <= next_block_r[i];
      end
      tree_oldest_r[i] <= (tree_oldest_block_r[i] >= BLOCK_W'(LEAF_BLOCKS)) ?
          {tree_oldest_block_r[i] - BLOCK_W'(LEAF_BLOCKS), 8'd0} : '0;
    end
  end

  // Oldest block whose reads have not completed
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (tree_r[i]) begin
        o_oldest_sample[i] <= tree_oldest_r[i];
      end else if (i_reading_valid[i]) begin
        o_oldest_sample[i] <= {i_reading_block[i], 8'd0};
      end else if (job_valid_r && job_r.inst == INST_W'(i)) begin
        o_oldest_sample[i] <= {job_r.block, 8'd0};
      end else begin
        o_oldest_sample[i] <= {next_block_r[i], 8'd0};
      end
    end
  end

  // Track waits for the bounded-wait property
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_r <= '0;
    end else begin
      for (int i = 0; i < NUM_INST; i++) begin
        for (int j = 0; j < NUM_INST; j++) begin
          if (!eligible[i] || grant_onehot[i]) begin
            since_r[i][j] <= 1'b0;
          end else if (grant_onehot[j]) begin
            since_r[i][j] <= 1'b1;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Immediate form for the proof
  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      for (int j = 0; j < NUM_INST; j++) begin
        if (rst_n && eligible[i] && grant_onehot[j]) begin
          assert (!since_r[i][j])
          else $error("bounded wait: instance %0d granted twice while %0d waited", j, i);
        end
      end
    end
  end

  for (genvar i = 0; i < NUM_INST; i++) begin : g_wait
    for (genvar j = 0; j < NUM_INST; j++) begin : g_other
      // An eligible instance is granted before any other is granted twice
      a_bounded_wait :
      assert property (@(posedge clk) disable iff (!rst_n) eligible[i] && grant_onehot[j] |-> !since_r[i][j]);
    end

    // Credits stay within one largest job
    a_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        credit_r[i] <= CREDIT_BITS'(CREDIT_LIMIT) && credit_r[i] >= -CREDIT_BITS'(CREDIT_LIMIT));

    // Grants go to ready instances only
    a_grant_ready :
    assert property (@(posedge clk) disable iff (!rst_n) grant_onehot[i] |-> ready_r[i]);

    // A job has its stream's channel count, and no block of an instance is
    // granted between its restart and the restart of its ring count
    a_grant_stream_mode :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_onehot[i] |-> chans_r[i] == inst_chans(
        stream_mode_r[i], cfg_r[i].nf
    ));

    // No grant to a tree instance whose old stream's row writes are unanswered
    a_grant_writes_answered :
    assert property (@(posedge clk) disable iff (!rst_n) grant_onehot[i] && tree_r[i] |-> !tree_wait_r[i]);
    a_tree_wait_set :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && kill[i] |=> tree_wait_r[i]);

    a_grant_ring_restarted :
    assert property (@(posedge clk) disable iff (!rst_n) grant_onehot[i] |-> !ring_wait_r[i]);
  end

  // One fallback choice at most, and one whenever an instance is a candidate
  a_best_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      best_onehot
  ) && (best_found == (best_onehot != '0)));

  // A stream keeps its delay bank from start to end. The past clock must be
  // out of reset too, because a reset of one clock clears the bank while
  // $past(running) still holds the value from before it.
  for (genvar i = 0; i < NUM_INST; i++) begin : g_bank
    a_stream_bank_kept :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n && running[i] && !i_inst_restart[i]
    ) |-> $stable(
        stream_bank_r[i]
    ));
  end

  // One job offered at a time
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_job_valid && !i_job_taken && !kill[job_inst_r] |=> o_job_valid && $stable(
      o_job
  ) && $stable(
      tree_job_r
  ) && $stable(
      job_tree_r
  ));

  // A tree job's sizes stay within the specification's limits
  a_tree_job_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_job_valid && o_job_tree |-> (o_tree_job.entries != '0) && (32'(o_tree_job.entries) <= JOB_ENTRIES_MAX) &&
      (32'(o_tree_job.roots) <= JOB_ROOTS_MAX));

  // An instance waits while it has a ready job and a credit that is not
  // negative. The clock of its own late payment does not end the wait, and
  // it sees at most one grant to each other instance meanwhile.
  localparam int WAIT_GRANTS = NUM_INST - 1;
  localparam int WAIT_COUNT_W = 3;

  logic [NUM_INST-1:0] waiting;
  logic [WAIT_COUNT_W-1:0] wait_grants_r[NUM_INST];

  always_comb begin
    for (int i = 0; i < NUM_INST; i++) begin
      waiting[i] = ready_r[i] && !kill[i] && !credit_r[i][CREDIT_BITS-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (!rst_n || !waiting[i] || grant_onehot[i]) begin
        wait_grants_r[i] <= '0;
      end else if (grant && wait_grants_r[i] != '1) begin
        wait_grants_r[i] <= wait_grants_r[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < NUM_INST; i++) begin : g_wait_grants
    a_wait_grants :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting[i] && grant && !grant_onehot[i] |-> 32'(wait_grants_r[i]) < WAIT_GRANTS);
  end

  // A late payment follows only a tree job's end
  a_late_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) late_pend_r != '0 |-> $past(
      i_tree_ending_valid
  ));

  // Charge of the tree job that the executor took, and the overrun of the
  // job that ended last
  localparam int CHARGE_MAX = JOB_ROOTS_MAX * K_ROOT + (JOB_ENTRIES_MAX - JOB_ROOTS_MAX) * K_ROW + K_BLOCK;
  localparam int LATE_MAX = (TIME_LIMIT_FACTOR - 1) * CHARGE_MAX;

  logic [CHARGE_W-1:0] taken_charge_r;
  logic late_due_r;
  logic [INST_W-1:0] late_inst_r;
  logic [WAIT_W-1:0] late_clocks_r;

  always_ff @(posedge clk) begin
    if (o_job_valid && o_job_tree && i_job_taken) begin
      taken_charge_r <= o_tree_job.charge;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_due_r <= 1'b0;
    end else begin
      late_due_r <= i_tree_ending_valid && !i_tree_ending.limit &&
          (i_tree_ending.clocks > WAIT_W'(taken_charge_r));
      late_inst_r <= i_tree_ending.inst;
      late_clocks_r <= i_tree_ending.clocks - WAIT_W'(taken_charge_r);
    end
  end

  for (genvar i = 0; i < NUM_INST; i++) begin : g_late
    // Exactly the instance of an overrun tree job pays, in full, in the
    // clock after its end, and its overrun stays within the specification's
    // bound of three largest charges
    a_late_own :
    assert property (@(posedge clk) disable iff (!rst_n)
        late_pend_r[i] == (late_due_r && late_inst_r == INST_W'(i)));
    a_late_amount :
    assert property (@(posedge clk) disable iff (!rst_n)
        late_pend_r[i] |-> late_r[i] == COST_W'(late_clocks_r) << 1);
    a_late_bound :
    assert property (@(posedge clk) disable iff (!rst_n) late_pend_r[i] |-> 32'(late_clocks_r) <= LATE_MAX);

    // No grant to an instance whose due late payment is not yet in its
    // credit, from the clock of the job's end to the clock of the payment
    a_grant_paid :
    assert property (@(posedge clk) disable iff (!rst_n)
        grant_onehot[i] |-> !(late_due_r && late_inst_r == INST_W'(i)) &&
        !(i_tree_ending_valid && !i_tree_ending.limit && i_tree_ending.inst == INST_W'(i) &&
        i_tree_ending.clocks > WAIT_W'(taken_charge_r)));
  end
`endif

endmodule
