// Dedispersion job scheduler

module cor_dedisp_sched
  import cor_pkg::*;
  import cor_dedisp_pkg::*;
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

    // Jobs to the fetcher
    input logic i_job_ready,
    output logic o_job_valid,
    output cor_dedisp_job_t o_job,

    // Configuration of each instance's latest started block
    output cor_inst_cfg_t o_block_cfg[NUM_INST],

    // Oldest block of each instance whose reads are not complete
    input  logic [NUM_INST-1:0] i_reading_valid,
    input  logic [ BLOCK_W-1:0] i_reading_block[NUM_INST],
    output logic [  TIME_W-1:0] o_oldest_sample[NUM_INST]
);

  localparam int J_W = 6;
  localparam int SPAN_W = DM_CNT_W + DMSTEP_W;
  localparam int TILES_W = 10;
  localparam int WORK_W = 14;
  localparam int DIV_STEPS = TRIAL_W;
  localparam int EXTRA_W = 12;
  // Compute clocks of the shortest channel block, 16 channels of one trial
  localparam int SHORTEST_BLOCK = 64;

  typedef enum logic [3:0] {
    PREP_IDLE,
    PREP_LOAD,
    PREP_SPAN,
    PREP_SIZE,
    PREP_DIVIDE,
    PREP_WORK,
    PREP_COST,
    PREP_SCALE,
    PREP_EXTRA
  } prep_e;

  // Block descriptor of each instance
  prep_e prep_r[NUM_INST];
  logic [NUM_INST-1:0] desc_valid_r;
  logic [NUM_INST-1:0] reload;
  cor_inst_cfg_t cfg_r[NUM_INST];
  cor_inst_cfg_t block_cfg_r[NUM_INST];
  logic [NDM_W-1:0] ndm_r[NUM_INST];
  logic [DM0_W-1:0] dm0_r[NUM_INST];
  logic [DMSTEP_W-1:0] step_r[NUM_INST];
  logic [NF_W-1:0] nf_r[NUM_INST];
  logic [1:0] sk_code_r[NUM_INST];
  logic [AXI_ADDR_W-1:0] base_r[NUM_INST];
  logic [CHAN_CNT_W-1:0] chans_r[NUM_INST];
  logic [SPAN_W-1:0] span_r[NUM_INST];
  logic [BDM_W-1:0] bmax_r[NUM_INST];
  logic [ENGINE_DELAY_W-1:0] dmax_r[NUM_INST];
  logic [TILES_W-1:0] tiles_r[NUM_INST];
  logic [J_W-1:0] jobs_r[NUM_INST];
  logic [TRIAL_W-1:0] quot_r[NUM_INST];
  logic [NDM_W-1:0] quot_acc_r[NUM_INST];
  logic [2:0] div_bit_r[NUM_INST];
  logic [J_W-1:0] big_jobs_r[NUM_INST];
  logic [WORK_W-1:0] work_big_r[NUM_INST];
  logic [WORK_W-1:0] work_small_r[NUM_INST];
  logic [COST_W-1:0] cost_big_r[NUM_INST];
  logic [COST_W-1:0] cost_small_r[NUM_INST];
  logic [WORK_W-1:0] shorter_big_r[NUM_INST];
  logic [WORK_W-1:0] shorter_small_r[NUM_INST];
  logic [EXTRA_W-1:0] extra_big_r[NUM_INST];
  logic [EXTRA_W-1:0] extra_small_r[NUM_INST];
  logic [COST_W-1:0] scaled_big_r[NUM_INST];
  logic [COST_W-1:0] scaled_small_r[NUM_INST];
  logic [BDM_W-1:0] step_big_r[NUM_INST];
  logic [BDM_W-1:0] step_small_r[NUM_INST];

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
  cor_dedisp_job_t job_r;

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

  // Channels of an instance from M and N_f
  function automatic logic [CHAN_CNT_W-1:0] inst_chans(cor_mode_e mode, logic [NF_W-1:0] nf);
    logic [CHAN_CNT_W-1:0] channels;
    logic [CHAN_CNT_W-1:0] third;
    third = CHAN_CNT_W'(1) << mode_log2(mode);
    channels = mode_channels(mode);
    unique case (nf)
      5'd1: return channels;
      5'd2: return channels >> 1;
      5'd3: return third;
      5'd4: return channels >> 2;
      5'd6: return third >> 1;
      5'd8: return channels >> 3;
      5'd12: return third >> 2;
      5'd16: return channels >> 4;
      default: return channels;
    endcase
  endfunction

  // Extra charge of a job in half clocks, E x M/256 engine clocks, which keeps
  // the admitted load independent of M
  function automatic logic [COST_W-1:0] extra_half_clocks(logic [EXTRA_W-1:0] extra,
                                                          cor_mode_e mode);
    logic [COST_W-1:0] scaled;
    scaled = COST_W'(extra) << (mode_log2(mode) - 4'd7);
    return mode_radix3(mode) ? scaled + (scaled << 1) : scaled;
  endfunction

  // Prepare the descriptor of the next block
  for (genvar i = 0; i < NUM_INST; i++) begin : g_desc
    logic [NDM_W:0] div_try;
    logic [WORK_W-1:0] work_big;
    logic [WORK_W-1:0] work_small;
    logic [WORK_W-1:0] work_fetch;
    logic [WORK_W-1:0] overlap_big;
    logic [WORK_W-1:0] overlap_small;
    logic config_moved;

    assign div_try = (NDM_W + 1)'(quot_acc_r[i]) + ((NDM_W + 1)'(jobs_r[i]) << div_bit_r[i]);
    assign work_fetch = WORK_W'(tiles_r[i]) * WORK_W'(9);
    assign work_big = (WORK_W'(quot_r[i] + 1'b1) << 7) > work_fetch ?
        (WORK_W'(quot_r[i] + 1'b1) << 7) : work_fetch;
    assign work_small = (WORK_W'(quot_r[i]) << 7) > work_fetch ? (WORK_W'(quot_r[i]) << 7) : work_fetch;
    // The first window of a job loads while the job before computes its last
    // channel block, which can take as little as 64 clocks
    assign overlap_big = (WORK_W'(quot_r[i] + 1'b1) << 7) < work_fetch ?
        (WORK_W'(quot_r[i] + 1'b1) << 7) : work_fetch;
    assign overlap_small = (WORK_W'(quot_r[i]) << 7) < work_fetch ? (WORK_W'(quot_r[i]) << 7) : work_fetch;
    // Any field counts, because the block start hands the whole copy on
    assign config_moved = (cfg_r[i] != i_inst_cfg[i]) || (chans_r[i] != inst_chans(
        i_mode, i_inst_cfg[i].nf
    ));

    // Load again for a block not yet started, but never in the clock of its
    // first grant, which takes the descriptor as it stands
    assign reload[i] = (prep_r[i] == PREP_IDLE) && !(grant && grant_inst == INST_W'(i)) &&
        (!desc_valid_r[i] || (job_index_r[i] == '0 && config_moved));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        prep_r[i] <= PREP_IDLE;
        desc_valid_r[i] <= 1'b0;
      end else begin
        unique case (prep_r[i])
          PREP_IDLE: begin
            // A block not yet started follows a configuration change
            if (reload[i]) begin
              desc_valid_r[i] <= 1'b0;
              prep_r[i] <= PREP_LOAD;
            end
          end
          PREP_LOAD: begin
            cfg_r[i] <= i_inst_cfg[i];
            ndm_r[i] <= i_inst_cfg[i].ndm;
            dm0_r[i] <= i_inst_cfg[i].dm0;
            step_r[i] <= i_inst_cfg[i].dm_step;
            nf_r[i] <= i_inst_cfg[i].nf;
            sk_code_r[i] <= i_inst_cfg[i].sk_code;
            base_r[i] <= i_inst_cfg[i].window.base;
            chans_r[i] <= inst_chans(i_mode, i_inst_cfg[i].nf);
            prep_r[i] <= PREP_SPAN;
          end
          PREP_SPAN: begin
            span_r[i] <= SPAN_W'(ndm_r[i] - 1'b1) * SPAN_W'(step_r[i]);
            jobs_r[i] <= J_W'((32'(ndm_r[i]) + NUM_LANES - 1) >> 6);
            prep_r[i] <= PREP_SIZE;
          end
          PREP_SIZE: begin
            bmax_r[i] <= BDM_W'(dm0_r[i]) + BDM_W'(span_r[i]);
            quot_acc_r[i] <= '0;
            quot_r[i] <= '0;
            div_bit_r[i] <= 3'(DIV_STEPS - 1);
            prep_r[i] <= PREP_DIVIDE;
          end
          PREP_DIVIDE: begin
            // Trials per job by restoring division, one quotient bit a clock
            if (div_try <= (NDM_W + 1)'(ndm_r[i])) begin
              quot_acc_r[i] <= NDM_W'(div_try);
              quot_r[i][div_bit_r[i]] <= 1'b1;
            end
            div_bit_r[i] <= div_bit_r[i] - 1'b1;
            dmax_r[i] <= ENGINE_DELAY_W'((32'(bmax_r[i]) + 255) >> DELAY_FRAC_BITS);
            tiles_r[i] <= TILES_W'(((32'(dmax_r[i]) + BLOCK_SAMPLES + TILE_SAMPLES - 1) >> 4) + 1);
            if (div_bit_r[i] == '0) begin
              prep_r[i] <= PREP_WORK;
            end
          end
          PREP_WORK: begin
            work_big_r[i] <= work_big;
            work_small_r[i] <= work_small;
            shorter_big_r[i] <= overlap_big;
            shorter_small_r[i] <= overlap_small;
            prep_r[i] <= PREP_COST;
          end
          PREP_COST: begin
            big_jobs_r[i] <= J_W'(ndm_r[i] - quot_acc_r[i]);
            cost_big_r[i] <= COST_W'(chans_r[i] >> 4) * COST_W'(work_big_r[i]);
            cost_small_r[i] <= COST_W'(chans_r[i] >> 4) * COST_W'(work_small_r[i]);
            step_big_r[i] <= BDM_W'(quot_r[i] + 1'b1) * BDM_W'(step_r[i]);
            step_small_r[i] <= BDM_W'(quot_r[i]) * BDM_W'(step_r[i]);
            extra_big_r[i] <= (shorter_big_r[i] > WORK_W'(SHORTEST_BLOCK)) ?
                EXTRA_W'(shorter_big_r[i] - WORK_W'(SHORTEST_BLOCK)) : '0;
            extra_small_r[i] <= (shorter_small_r[i] > WORK_W'(SHORTEST_BLOCK)) ?
                EXTRA_W'(shorter_small_r[i] - WORK_W'(SHORTEST_BLOCK)) : '0;
            prep_r[i] <= PREP_SCALE;
          end
          PREP_SCALE: begin
            scaled_big_r[i] <= extra_half_clocks(extra_big_r[i], i_mode);
            scaled_small_r[i] <= extra_half_clocks(extra_small_r[i], i_mode);
            prep_r[i] <= PREP_EXTRA;
          end
          PREP_EXTRA: begin
            cost_big_r[i] <= cost_big_r[i] + scaled_big_r[i];
            cost_small_r[i] <= cost_small_r[i] + scaled_small_r[i];
            desc_valid_r[i] <= 1'b1;
            prep_r[i] <= PREP_IDLE;
          end
          default: prep_r[i] <= PREP_IDLE;
        endcase

        // Take the next block after its last job, or start again
        if (grant && grant_inst == INST_W'(i) && job_index_r[i] == jobs_r[i] - 1'b1) begin
          desc_valid_r[i] <= 1'b0;
          prep_r[i] <= PREP_IDLE;
        end
        if (i_inst_restart[i]) begin
          desc_valid_r[i] <= 1'b0;
          prep_r[i] <= PREP_IDLE;
        end
      end
    end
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
        ready_r[i] <= desc_valid_r[i] && !reload[i] && running[i] && !kill[i] && prep_r[i] == PREP_IDLE &&
            (stream_mode_r[i] == i_mode) && !ring_wait_r[i] &&
            (i_ring_samples[i] > ({next_block_r[i], 8'hFF} + TIME_W'(dmax_r[i])));
        if (i_fault[i]) begin
          fault_hold_r[i] <= 1'b1;
        end
        if (grant && grant_inst == INST_W'(i)) begin
          ready_r[i] <= 1'b0;
          if (job_index_r[i] == jobs_r[i] - 1'b1) begin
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

  // Delay of the next job's first trial
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (prep_r[i] == PREP_COST) begin
        bdm_next_r[i] <= BDM_W'(dm0_r[i]);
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
      eligible[i]  = ready_r[i] && !kill[i] && !credit_r[i][CREDIT_BITS-1];
      candidate[i] = ready_r[i] && !kill[i];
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
        paid   = earned - CREDIT_BITS'(next_cost_r[i]);
        // The carry into whole half clocks is registered for timing
        if (!running[i] || i_inst_restart[i]) begin
          credit_r[i] <= '0;
          frac_r[i]   <= '0;
          carry_r[i]  <= '0;
        end else begin
          credit_r[i] <= grant_onehot[i] ? held_credit(
              paid, ready_r[i]
          ) : held_credit(
              earned, ready_r[i]
          );
          frac_r[i] <= gained[CREDIT_FRAC_W-1:0];
          carry_r[i] <= gained[CREDIT_FRAC_W+1:CREDIT_FRAC_W];
        end
        next_cost_r[i] <= (job_index_r[i] < big_jobs_r[i]) ? cost_big_r[i] : cost_small_r[i];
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

  // Hold the granted job until the fetcher takes it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid_r <= 1'b0;
      last_r <= INST_W'(NUM_INST - 1);
    end else begin
      if (grant) begin
        job_valid_r <= 1'b1;
        last_r <= grant_inst;
      end else if (i_job_ready || kill[job_r.inst]) begin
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
      job_r.last_of_block <= (job_index_r[grant_inst] == jobs_r[grant_inst] - 1'b1);
      job_r.bdm_lo <= bdm_next_r[grant_inst];
      job_r.dm_step <= step_r[grant_inst];
      job_r.chans <= chans_r[grant_inst];
      job_r.nf <= nf_r[grant_inst];
      job_r.sk_code <= sk_code_r[grant_inst];
      job_r.base <= base_r[grant_inst];
      job_r.delay_bank <= stream_bank_r[grant_inst];
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job = job_r;

  // Hand on the configuration that the block's jobs were prepared from, so
  // that the boxcar stage and the sifter start the block with the same grid
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (grant && grant_inst == INST_W'(i) && job_index_r[i] == '0) begin
        block_cfg_r[i] <= cfg_r[i];
      end
    end
  end

  assign o_block_cfg = block_cfg_r;

  // Oldest block whose reads have not completed
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_INST; i++) begin
      if (i_reading_valid[i]) begin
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
        stream_mode_r[i], nf_r[i]
    ));

    a_grant_ring_restarted :
    assert property (@(posedge clk) disable iff (!rst_n) grant_onehot[i] |-> !ring_wait_r[i]);
  end

  // One fallback choice at most, and one whenever an instance is a candidate
  a_best_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      best_onehot
  ) && (best_found == (best_onehot != '0)));

  // A stream keeps its delay bank from start to end
  for (genvar i = 0; i < NUM_INST; i++) begin : g_bank
    a_stream_bank_kept :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        running[i] && !i_inst_restart[i]
    ) |-> $stable(
        stream_bank_r[i]
    ));
  end

  // One job offered at a time
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_job_valid && !i_job_ready && !kill[o_job.inst] |=> o_job_valid && $stable(
      o_job
  ));
`endif

endmodule
