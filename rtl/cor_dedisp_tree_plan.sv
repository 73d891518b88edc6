// Tree job control and plan entry checks

module cor_dedisp_tree_plan
  import cor_pkg::*;
  import cor_tree_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Granted jobs
    input logic i_job_valid,
    output logic o_job_ready,
    input cor_tree_job_t i_job,

    // A direct job before the tree job still holds the window buffer
    input logic i_prior_busy,

    // Job ends, in their own clock and reported a clock later
    output logic o_job_ending_valid,
    output cor_tree_job_end_t o_job_ending,
    output logic o_job_end_valid,
    output cor_tree_job_end_t o_job_end,
    input logic i_last_done,
    input logic [JOB_SEQ_W-1:0] i_last_seq,

    // Current job
    output logic o_job_active,
    output cor_tree_job_t o_job,
    output logic [JOB_SEQ_W-1:0] o_job_seq,

    // Kills, external and from the executor's own faults
    input logic [NUM_INST-1:0] i_kill,

    // Entry reads
    output logic o_ent_req_valid,
    input logic i_ent_req_ready,
    output logic [AXI_ADDR_W-1:0] o_ent_req_addr,
    output logic [BURST_LEN_W-1:0] o_ent_req_len,
    output logic [JOB_SEQ_W-1:0] o_ent_req_seq,
    output logic [INST_W-1:0] o_ent_req_inst,
    input logic i_ent_beat_valid,
    input logic [AXI_DATA_W-1:0] i_ent_beat,
    input logic [JOB_SEQ_W-1:0] i_ent_beat_seq,
    input logic i_ent_refuse,
    input logic [BURST_LEN_W-1:0] i_ent_refuse_len,
    input logic i_ent_drop,
    input logic [BURST_LEN_W-1:0] i_ent_drop_len,

    // Checked entries
    output logic o_entry_valid,
    input logic i_entry_ready,
    output cor_tree_checked_t o_entry,

    // Plan faults
    output logic o_plan_fault_valid,
    output cor_tree_plan_fault_t o_plan_fault
);

  localparam int FIFO_BEATS = 16;
  localparam int FIFO_LEVEL_W = $clog2(FIFO_BEATS + 1);
  localparam int MAX_BURST = 8;
  localparam int PAGE_BEATS_W = 6;
  localparam int PLAN_BEAT_W = ENTRY_IDX_W - 2;
  localparam int BEAT_WORD_W = AXI_DATA_W + JOB_SEQ_W;
  localparam int CLOCKS_W = CHARGE_W + 2;

  // Job state
  logic alive_r;
  logic job_active_r;
  logic job_stale_r;
  logic started_r;
  cor_tree_job_t job_r;
  logic [JOB_SEQ_W-1:0] seq_r;
  logic [CLOCKS_W-1:0] clocks_r;
  logic [CLOCKS_W-1:0] limit_r;
  logic [ENTRY_IDX_W-1:0] root_start_r;
  logic job_take;
  logic job_killed;
  logic job_limit;
  logic job_end;
  logic job_done;
  logic [CLOCKS_W-1:0] limit_base;

  // Entry reads
  logic [AXI_ADDR_W-1:0] read_addr_r;
  logic [PLAN_BEAT_W:0] beats_left_r;
  logic [FIFO_LEVEL_W:0] reserved_r;
  logic [FIFO_LEVEL_W:0] reserved_nxt;
  logic req_valid_r;
  logic [PAGE_BEATS_W:0] page_beats;
  logic [PLAN_BEAT_W:0] burst_beats;
  logic req_load;
  logic req_withdraw;

  // Entry beats
  logic fifo_in_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [BEAT_WORD_W-1:0] fifo_data;
  logic [AXI_DATA_W-1:0] head_beat;
  logic [JOB_SEQ_W-1:0] head_seq;
  logic head_current;

  // Decode stages
  logic [ENTRY_IDX_W-1:0] next_index_r;
  logic [JOB_ENTRIES_W-1:0] left_r;
  logic decode;
  logic d1_valid_r;
  cor_tree_entry_t d1_entry_r;
  logic [ENTRY_IDX_W-1:0] d1_index_r;
  logic d1_last_r;
  logic [JOB_SEQ_W-1:0] d1_seq_r;
  logic d1_ready;
  logic d2_valid_r;
  cor_tree_checked_t d2_r;
  logic d2_ready;
  logic d2_live;
  cor_plan_rule_e d1_rule;
  logic fault_now;

  // Hold ready low in the first clock after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alive_r <= 1'b0;
    end else begin
      alive_r <= 1'b1;
    end
  end

  // Take a job once the last one has ended
  assign o_job_ready = alive_r && !job_active_r;
  assign job_take = i_job_valid && o_job_ready;
  assign job_killed = job_active_r && (i_kill[job_r.inst] || job_stale_r);
  assign job_limit = job_active_r && !job_stale_r && (clocks_r == limit_r);
  assign job_done = i_last_done && (i_last_seq == seq_r);
  assign job_end = job_active_r && (job_done || job_killed || job_limit);

  // Hand the end to the scheduler in its own clock for the late payment
  assign o_job_ending_valid = job_end;
  assign o_job_ending = '{inst: job_r.inst, clocks: clocks_r, limit: job_limit && !job_done};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active_r <= 1'b0;
      job_stale_r <= 1'b0;
      started_r <= 1'b0;
      seq_r <= '0;
      clocks_r <= '0;
      o_job_end_valid <= 1'b0;
      o_plan_fault_valid <= 1'b0;
    end else begin
      o_job_end_valid <= 1'b0;
      o_plan_fault_valid <= 1'b0;
      clocks_r <= clocks_r + 1'b1;

      // Count from the end of the direct job before, if that is later than
      // the grant
      if (!started_r) begin
        started_r <= !i_prior_busy;
        clocks_r  <= CLOCKS_W'(!i_prior_busy);
      end

      // Take a job, stale at once if its instance is being killed
      if (job_take) begin
        job_active_r <= 1'b1;
        job_stale_r <= i_kill[i_job.inst];
        started_r <= !i_prior_busy;
        seq_r <= seq_r + 1'b1;
        clocks_r <= i_prior_busy ? '0 : i_job.waited + 1'b1;
      end

      // End at the last sums, a kill or the time limit
      if (job_end) begin
        job_active_r <= 1'b0;
        o_job_end_valid <= 1'b1;
        o_job_end.inst <= job_r.inst;
        o_job_end.clocks <= clocks_r;
        o_job_end.limit <= job_limit && !job_done;
      end

      // Report the first failed entry, or the time limit
      if (fault_now) begin
        job_stale_r <= 1'b1;
        o_plan_fault_valid <= 1'b1;
        o_plan_fault <= '{inst: job_r.inst, rule: d2_r.rule, entry: d2_r.index};
      end else if (job_limit && !job_done) begin
        o_plan_fault_valid <= 1'b1;
        o_plan_fault <= '{inst: job_r.inst, rule: PLAN_TIME, entry: job_r.first_entry};
      end
    end
  end

  // Four times the larger of the charge and K_block
  assign limit_base = (i_job.charge > CHARGE_W'(K_BLOCK)) ? CLOCKS_W'(i_job.charge) : CLOCKS_W'(K_BLOCK);

  always_ff @(posedge clk) begin
    if (job_take) begin
      job_r <= i_job;
      limit_r <= limit_base * CLOCKS_W'(TIME_LIMIT_FACTOR);
      root_start_r <= i_job.plan_entries - ENTRY_IDX_W'(i_job.ndm);
    end
  end

  assign o_job_active = job_active_r;
  assign o_job = job_r;
  assign o_job_seq = seq_r;

  // Read the job's entry beats ahead, within the room of the beat FIFO
  assign page_beats = (PAGE_BEATS_W + 1)'(64) - (PAGE_BEATS_W + 1)'(read_addr_r[11:6]);

  always_comb begin
    burst_beats = (PLAN_BEAT_W + 1)'(MAX_BURST);
    if (beats_left_r < burst_beats) begin
      burst_beats = beats_left_r;
    end
    if ((PLAN_BEAT_W + 1)'(page_beats) < burst_beats) begin
      burst_beats = (PLAN_BEAT_W + 1)'(page_beats);
    end
  end

  assign req_load = job_active_r && !job_killed && (beats_left_r != '0) &&
      (!req_valid_r || i_ent_req_ready) &&
      (32'(reserved_r) + 32'(burst_beats) <= FIFO_BEATS);

  // Withdraw a request that is still waiting when its job has ended early.
  // The reads refuse it from the clock of the kill on, so the withdrawal can
  // wait for the registered end of the job.
  assign req_withdraw = req_valid_r && !i_ent_req_ready && !job_active_r;

  always_comb begin
    reserved_nxt = reserved_r;
    if (req_load) begin
      reserved_nxt = reserved_nxt + (FIFO_LEVEL_W + 1)'(burst_beats);
    end
    if (fifo_pop) begin
      reserved_nxt = reserved_nxt - 1'b1;
    end
    if (i_ent_refuse) begin
      reserved_nxt = reserved_nxt - (FIFO_LEVEL_W + 1)'(i_ent_refuse_len) - 1'b1;
    end
    if (i_ent_drop) begin
      reserved_nxt = reserved_nxt - (FIFO_LEVEL_W + 1)'(i_ent_drop_len) - 1'b1;
    end
    if (req_withdraw) begin
      reserved_nxt = reserved_nxt - (FIFO_LEVEL_W + 1)'(o_ent_req_len) - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_r  <= 1'b0;
      beats_left_r <= '0;
      reserved_r   <= '0;
    end else begin
      reserved_r <= reserved_nxt;
      if (job_take) begin
        beats_left_r <= (PLAN_BEAT_W + 1)'(((32'(i_job.first_entry) + 32'(i_job.entries) - 1) >> 2) -
                                           (32'(i_job.first_entry) >> 2) + 1);
      end else if (job_killed) begin
        beats_left_r <= '0;
      end else if (req_load) begin
        beats_left_r <= beats_left_r - burst_beats;
      end
      if (req_load) begin
        req_valid_r <= 1'b1;
      end else if (i_ent_req_ready || req_withdraw) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      read_addr_r <= i_job.plan_addr + (AXI_ADDR_W'(i_job.first_entry >> 2) << 6);
    end else if (req_load) begin
      read_addr_r <= read_addr_r + (AXI_ADDR_W'(burst_beats) << 6);
    end
    if (req_load) begin
      o_ent_req_addr <= read_addr_r;
      o_ent_req_len  <= BURST_LEN_W'(burst_beats - 1'b1);
      o_ent_req_seq  <= seq_r;
      o_ent_req_inst <= job_r.inst;
    end
  end

  assign o_ent_req_valid = req_valid_r;

  // Entry beats, tagged with their job
  cor_fifo #(
      .WIDTH(BEAT_WORD_W),
      .DEPTH(FIFO_BEATS)
  ) u_beats (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_ent_beat_valid),
      .o_ready(fifo_in_ready),
      .i_data({i_ent_beat_seq, i_ent_beat}),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data(fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_level()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign head_beat = fifo_data[AXI_DATA_W-1:0];
  assign head_seq = fifo_data[BEAT_WORD_W-1:AXI_DATA_W];
  assign head_current = job_active_r && !job_killed && (head_seq == seq_r);

  // Split each beat into its four entries, dropping beats of ended jobs
  assign decode = fifo_valid && head_current && (left_r != '0) && d1_ready;
  assign fifo_pop = fifo_valid && (!head_current ||
      (decode && ((next_index_r[1:0] == 2'd3) || (left_r == JOB_ENTRIES_W'(1)))));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_r <= '0;
      d1_valid_r <= 1'b0;
    end else begin
      if (job_take) begin
        left_r <= i_job.entries;
      end else if (job_killed) begin
        left_r <= '0;
      end else if (decode) begin
        left_r <= left_r - 1'b1;
      end
      if (d1_ready) begin
        d1_valid_r <= decode;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      next_index_r <= i_job.first_entry;
    end else if (decode) begin
      next_index_r <= next_index_r + 1'b1;
    end
    if (decode) begin
      d1_entry_r <= head_beat[32'(next_index_r[1:0])*ENTRY_BITS+:ENTRY_BITS];
      d1_index_r <= next_index_r;
      d1_last_r  <= (left_r == JOB_ENTRIES_W'(1));
      d1_seq_r   <= seq_r;
    end
  end

  // Check the rules, the lowest broken one first
  always_comb begin
    logic [SHIFT_W+RING_LOG2_MAX:0] row_reach;
    logic is_root_place;
    row_reach = ((SHIFT_W + RING_LOG2_MAX + 1)'(256) << d1_entry_r.src_b.ring) - (SHIFT_W + RING_LOG2_MAX + 1)'(256);
    is_root_place = (d1_index_r >= root_start_r);
    d1_rule = PLAN_OK;
    if (d1_entry_r.root != is_root_place) begin
      d1_rule = PLAN_ROOT;
    end
    if ((d1_entry_r.src_a.is_row && d1_entry_r.src_a.ring > RING_LOG2_W'(RING_LOG2_MAX)) ||
        (d1_entry_r.src_b.is_row && d1_entry_r.src_b.ring > RING_LOG2_W'(RING_LOG2_MAX)) ||
        (!d1_entry_r.root && d1_entry_r.dest_ring > RING_LOG2_W'(RING_LOG2_MAX))) begin
      d1_rule = PLAN_RING;
    end
    if (d1_entry_r.src_b.is_row && ((SHIFT_W + RING_LOG2_MAX + 1)'(d1_entry_r.shift) > row_reach)) begin
      d1_rule = PLAN_ROW_SHIFT;
    end
    if (!d1_entry_r.src_b.is_row && (d1_entry_r.shift > SHIFT_W'(LEAF_SHIFT_MAX))) begin
      d1_rule = PLAN_LEAF_SHIFT;
    end
    if ((!d1_entry_r.src_a.is_row && (CHAN_CNT_W'(d1_entry_r.src_a.index) >= job_r.chans)) ||
        (!d1_entry_r.src_b.is_row && (CHAN_CNT_W'(d1_entry_r.src_b.index) >= job_r.chans))) begin
      d1_rule = PLAN_LEAF_CHAN;
    end
  end

  // Output stage, held until the issue takes it. A failed entry is reported
  // here in plan order and never leaves.
  assign d2_live   = job_active_r && !job_killed && (d2_r.seq == seq_r);
  assign fault_now = d2_valid_r && d2_live && (d2_r.rule != PLAN_OK);
  assign d2_ready  = !d2_valid_r || !d2_live || fault_now || i_entry_ready;
  assign d1_ready  = !d1_valid_r || d2_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_valid_r <= 1'b0;
    end else if (d2_ready) begin
      d2_valid_r <= d1_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_ready && d1_valid_r) begin
      d2_r <= '{
          entry: d1_entry_r,
          index: d1_index_r,
          trial: DM_W'(d1_index_r - root_start_r),
          last_of_job: d1_last_r,
          seq: d1_seq_r,
          rule: d1_rule
      };
    end
  end

  assign o_entry_valid = d2_valid_r && d2_live && (d2_r.rule == PLAN_OK);
  assign o_entry = d2_r;

`ifndef SYNTHESIS
  // Job limits of the specification
  a_job_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_take |-> (i_job.entries != '0) && (32'(i_job.entries) <= JOB_ENTRIES_MAX));
  a_job_roots :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_take |-> (32'(i_job.roots) <= JOB_ROOTS_MAX) && (32'(i_job.roots) <= 32'(i_job.entries)));
  a_job_charge :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> i_job.charge != '0);

  // Entry beats always find room
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_ent_beat_valid |-> fifo_in_ready);
  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved_r) <= FIFO_BEATS);

  // Handshakes
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_ent_req_valid && !i_ent_req_ready && !req_withdraw |=> o_ent_req_valid && $stable(
      o_ent_req_addr
  ) && $stable(
      o_ent_req_len
  ));
  // Entry held until taken, unless a kill or the time limit ends the job
  a_entry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_entry_valid && !i_entry_ready && !i_kill[job_r.inst] && !job_limit |=> job_killed || (o_entry_valid && $stable(
      o_entry
  )));

  // Entry bursts never cross a 4 KB page
  a_req_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_ent_req_valid |-> 32'(o_ent_req_addr[11:6]) + 32'(o_ent_req_len) < 64);

  // The time limit stops a job at four times its charge, at least four K_block
  a_limit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) job_active_r |-> clocks_r <= limit_r);
  a_wait_uncounted :
  assert property (@(posedge clk) disable iff (!rst_n) job_active_r && !started_r |-> clocks_r == '0);
  a_limit_floor :
  assert property (@(posedge clk) disable iff (!rst_n) job_active_r |-> 32'(limit_r) >= TIME_LIMIT_FACTOR * K_BLOCK);
  a_limit_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_active_r |-> 32'(limit_r) == TIME_LIMIT_FACTOR * ((32'(job_r.charge) > K_BLOCK) ? 32'(job_r.charge) : K_BLOCK));

  // A job stopped by the limit faults its instance with a plan cause, the
  // time rule unless an entry fails in the same clock
  a_limit_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && job_limit && !job_done |=> o_job_end_valid && o_job_end.limit && o_plan_fault_valid &&
      (o_plan_fault.inst == $past(
      job_r.inst
  )) && (o_plan_fault.rule != PLAN_OK));

  // An entry read of an ended job is withdrawn in the clock after the end
  a_read_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && o_ent_req_valid && !i_ent_req_ready && !job_active_r |=> !o_ent_req_valid);

  // Every end is reported unchanged in the clock after it. A reset in the
  // clock of the end clears the report instead.
  a_end_reported :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> o_job_end_valid == $past(
      o_job_ending_valid
  ) && (!o_job_end_valid || o_job_end == $past(
      o_job_ending
  )));
`endif

endmodule
