// Candidate sifter

module cor_sifter
  import cor_pkg::*;
  import cor_sifter_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_event_valid,
    input cor_peak_t i_event,

    // Only the tolerances, the quota and the dump threshold are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_INST-1:0] i_inst_restart,
    input logic [NUM_INST-1:0] i_block_start,

    output logic [QUEUE_LEVEL_W-1:0] o_cand_level[NUM_INST],
    output cor_cand_t o_cand_head[NUM_INST],
    input logic [NUM_INST-1:0] i_cand_pop,

    output logic [NUM_INST-1:0] o_cand_event,
    output logic [NUM_INST-1:0] o_quota_drop_event,
    output logic [NUM_INST-1:0] o_queue_drop_event,

    output logic o_trig_valid,
    input logic i_trig_ready,
    output cor_trig_t o_trig,
    output logic [NUM_INST-1:0] o_trig_drop_event
);

  localparam int EVENT_BITS = $bits(cor_peak_t);
  localparam int TRIG_BITS = $bits(cor_trig_t);
  localparam int EVENT_LEVEL_W = $clog2(EVENT_FIFO_DEPTH + 1);
  localparam int TRIG_LEVEL_W = $clog2(TRIG_FIFO_DEPTH + 1);
  localparam logic [PEAK_COUNT_W-1:0] PEAK_COUNT_MAX = '1;

  typedef enum logic [2:0] {
    SIFT_IDLE,
    SIFT_EVAL,
    SIFT_SELECT,
    SIFT_APPLY,
    SIFT_CLOSE
  } cor_sift_state_e;

  // Event buffer
  logic event_ready;
  logic event_valid;
  logic [EVENT_BITS-1:0] event_data;
  logic [EVENT_LEVEL_W-1:0] event_level;
  logic event_pop;
  cor_peak_t event_head;

  // Block settings
  cor_sift_cfg_t slot_cfg_r[NUM_INST][BLOCK_SLOTS];
  logic [BLOCK_SLOT_W-1:0] started_r[NUM_INST];
  cor_sift_cfg_t sift_cfg_r[NUM_INST];
  cor_sift_cfg_t current_cfg;
  cor_sift_cfg_t head_cfg;
  logic [NUM_INST-1:0] block_seen_r;
  logic [TIME_W-1:0] block_r[NUM_INST];
  logic head_new_block;

  // Staged head event, whose block number is not needed
  logic staged_valid_r;
  /* verilator lint_off UNUSEDSIGNAL */
  cor_peak_t staged_r;
  /* verilator lint_on UNUSEDSIGNAL */
  cor_sift_cfg_t staged_cfg_r;
  logic [WIDTH_MASK_W-1:0] head_mask;
  logic [WIDTH_MASK_W-1:0] staged_mask_r;
  logic [REACH_W-1:0] staged_reach_r;
  logic staged_early;
  logic [CAND_TIME_W:0] staged_start;
  logic event_take;
  logic take_slot;

  // Sequencer
  cor_sift_state_e state_r;
  cor_sift_state_e state_nxt;
  // The block number of the event in flight is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  cor_peak_t event_r;
  /* verilator lint_on UNUSEDSIGNAL */
  // The candidate stage reads only the quota and the dump threshold
  /* verilator lint_off UNUSEDSIGNAL */
  cor_sift_cfg_t cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  cor_sift_probe_t probe_r;
  logic [CAND_TIME_W-1:0] peak_start_r;

  // Clusters of every instance
  logic [MAX_CLUSTERS-1:0] open_r[NUM_INST];
  cor_cluster_t cluster[NUM_INST][MAX_CLUSTERS];
  cor_cluster_t inst_cluster[MAX_CLUSTERS];
  logic [NUM_INST-1:0] slot_inst_r[MAX_CLUSTERS];
  logic [MAX_CLUSTERS-1:0] inst_open;
  logic [MAX_CLUSTERS-1:0] cluster_load[NUM_INST];
  logic stream_end;

  // Evaluation against the instance's clusters
  logic [MAX_CLUSTERS-1:0] match;
  logic [MAX_CLUSTERS-1:0] close;
  logic [MAX_CLUSTERS-1:0] weakest;
  logic [MAX_CLUSTERS-1:0] match_r;
  logic [MAX_CLUSTERS-1:0] free_r;
  logic [MAX_CLUSTERS-1:0] weakest_r;
  logic [MAX_CLUSTERS-1:0] close_r;
  logic [MAX_CLUSTERS-1:0] close_nxt;
  logic [MAX_CLUSTERS-1:0] close_first;
  logic close_last;

  // Target selection and apply step
  logic [MAX_CLUSTERS-1:0] target;
  cor_cluster_t target_old;
  logic [MAX_CLUSTERS-1:0] target_r;
  cor_cluster_t target_old_r;
  logic join_r;
  logic evict_r;
  logic apply_peak;
  logic open_evict;
  cor_cluster_t target_new;

  // Candidate emission
  logic emit;
  cor_cluster_t close_cluster;
  cor_cluster_t emit_cluster;
  logic [INST_W-1:0] emit_inst;
  logic block_done;
  logic [QUOTA_W-1:0] quota_count_r[NUM_INST];
  logic quota_ok;
  logic cand_valid_r;
  logic [INST_W-1:0] cand_inst_r;
  cor_cand_t cand_r;
  logic [SWEEP_W-1:0] cand_sweep_r;
  logic dump_r;
  logic [NUM_INST-1:0] queue_full;
  logic [NUM_INST-1:0] queue_push;
  logic trig_ready;
  logic [TRIG_BITS-1:0] trig_data;
  logic [TRIG_LEVEL_W-1:0] trig_level;
  cor_trig_t trig_in;

  // Buffer events, the boxcar never waits
  cor_fifo #(
      .WIDTH(EVENT_BITS),
      .DEPTH(EVENT_FIFO_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(i_event_valid),
      .o_ready(event_ready),
      .i_data(i_event),
      .o_valid(event_valid),
      .i_ready(event_pop),
      .o_data(event_data),
      .o_level(event_level)
  );

  assign event_head = cor_peak_t'(event_data);
  assign event_pop  = event_valid && (!staged_valid_r || event_take);

  // Take each block's settings when the engine starts it, one slot per block
  // number modulo the slot count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        started_r[inst] <= '0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          started_r[inst] <= '0;
        end else if (i_block_start[inst]) begin
          started_r[inst] <= started_r[inst] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int inst = 0; inst < NUM_INST; inst++) begin
      if (i_block_start[inst] && !i_inst_restart[inst]) begin
        slot_cfg_r[inst][started_r[inst]].dm_tol <= i_inst_cfg[inst].dm_tol;
        slot_cfg_r[inst][started_r[inst]].time_tol <= i_inst_cfg[inst].time_tol;
        slot_cfg_r[inst][started_r[inst]].width_tol <= i_inst_cfg[inst].width_tol;
        slot_cfg_r[inst][started_r[inst]].block_quota <= i_inst_cfg[inst].block_quota;
        slot_cfg_r[inst][started_r[inst]].dump_thresh <= i_inst_cfg[inst].dump_thresh;
      end
    end
  end

  // Latch the settings of a block at its first event. The settings travel
  // with each event from here on, because the next block's first event can
  // be staged while the last closings of the previous block still emit.
  assign current_cfg = slot_cfg_r[event_head.inst][event_head.block[BLOCK_SLOT_W-1:0]];
  assign head_new_block = (event_head.kind != EVENT_STREAM_END) &&
      (!block_seen_r[event_head.inst] || (block_r[event_head.inst] != event_head.block));
  assign head_cfg = head_new_block ? current_cfg : sift_cfg_r[event_head.inst];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_seen_r <= '0;
    end else if (event_pop) begin
      if (head_new_block) block_seen_r[event_head.inst] <= 1'b1;
      if (event_head.kind == EVENT_STREAM_END) block_seen_r[event_head.inst] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (event_pop && head_new_block) begin
      block_r[event_head.inst] <= event_head.block;
      sift_cfg_r[event_head.inst] <= current_cfg;
    end
  end

  // Stage the head event ahead of the sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staged_valid_r <= 1'b0;
    end else if (event_pop) begin
      staged_valid_r <= 1'b1;
    end else if (event_take) begin
      staged_valid_r <= 1'b0;
    end
  end

  // The peak's width less one, and that plus the time tolerance, are summed
  // here, so that the clock that takes the event has one wide subtraction
  assign head_mask = (WIDTH_MASK_W'(1) << event_head.width_log2) - 1'b1;

  always_ff @(posedge clk) begin
    if (event_pop) begin
      staged_r <= event_head;
      staged_cfg_r <= head_cfg;
      staged_mask_r <= head_mask;
      staged_reach_r <= REACH_W'(head_mask) + REACH_W'(head_cfg.time_tol);
    end
  end

  // Take the staged event when the sequencer is about to be free
  assign take_slot = (state_r == SIFT_IDLE) || (state_r == SIFT_APPLY) ||
      ((state_r == SIFT_CLOSE) && close_last);
  assign event_take = staged_valid_r && take_slot;

  // Reach of the staged peak. Its first sample is clamped at the stream
  // start, and the time tolerance widens both ends.
  assign staged_early = staged_r.sample <= CAND_TIME_W'(staged_mask_r);
  assign staged_start = (CAND_TIME_W + 1)'(staged_r.sample) - (CAND_TIME_W + 1)'(staged_mask_r);

  always_ff @(posedge clk) begin
    if (event_take) begin
      event_r <= staged_r;
      cfg_r <= staged_cfg_r;
      peak_start_r <= staged_start[CAND_TIME_W] ? '0 : staged_start[CAND_TIME_W-1:0];
      probe_r.dm_lo <= DM_SPAN_W'(staged_r.dm) - DM_SPAN_W'(staged_cfg_r.dm_tol);
      probe_r.dm_hi <= DM_SPAN_W'(staged_r.dm) + DM_SPAN_W'(staged_cfg_r.dm_tol);
      probe_r.first <= staged_early ? -SPAN_W'(staged_cfg_r.time_tol) :
          SPAN_W'(staged_r.sample) - SPAN_W'(staged_reach_r);
      probe_r.last <= SPAN_W'(staged_r.sample) + SPAN_W'(staged_cfg_r.time_tol);
      probe_r.width_log2 <= staged_r.width_log2;
      probe_r.width_tol <= staged_cfg_r.width_tol;
      probe_r.block_end <= staged_r.kind == EVENT_BLOCK_END;
    end
  end

  // Cluster registers, each with its own load enable, so that they stay
  // flops and are never taken for a memory
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_inst
    assign cluster_load[inst] = (apply_peak && (event_r.inst == INST_W'(inst))) ? target_r : '0;

    for (genvar slot = 0; slot < MAX_CLUSTERS; slot++) begin : g_slot
      cor_cluster_t cluster_r;

      always_ff @(posedge clk) begin
        if (cluster_load[inst][slot]) begin
          cluster_r <= target_new;
        end
      end

      assign cluster[inst][slot] = cluster_r;
    end
  end

  // Select the clusters of the event's instance. Each slot has its own copy
  // of the one-hot instance select, because a single select would drive the
  // whole cluster array and be buffered into the critical path.
  always_ff @(posedge clk) begin
    if (event_take) begin
      for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
        slot_inst_r[slot] <= NUM_INST'(1) << staged_r.inst;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      inst_cluster[slot] = '0;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (slot_inst_r[slot][inst]) inst_cluster[slot] = inst_cluster[slot] | cluster[inst][slot];
      end
    end
  end
  assign inst_open = open_r[event_r.inst];

  // Compare the event with every open cluster of its instance
  cor_sifter_match u_match (
      .i_cluster(inst_cluster),
      .i_open(inst_open),
      .i_probe(probe_r),
      .o_match(match),
      .o_close(close),
      .o_weakest(weakest)
  );

  always_ff @(posedge clk) begin
    if (state_r == SIFT_EVAL) begin
      match_r <= match;
      free_r <= ~inst_open;
      weakest_r <= weakest;
    end
  end

  // First matching slot, else first free slot, else the weakest
  always_comb begin
    if (match_r != '0) begin
      target = lowest_one(match_r);
    end else if (free_r != '0) begin
      target = lowest_one(free_r);
    end else begin
      target = weakest_r;
    end
  end

  always_comb begin
    target_old = '0;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      if (target[slot]) target_old = target_old | inst_cluster[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (state_r == SIFT_SELECT) begin
      target_r <= target;
      target_old_r <= target_old;
      join_r <= match_r != '0;
      evict_r <= (match_r == '0) && (free_r == '0);
    end
  end

  // Join, open or evict for a peak
  assign apply_peak = state_r == SIFT_APPLY;
  assign stream_end = (state_r == SIFT_EVAL) && (event_r.kind == EVENT_STREAM_END);
  assign open_evict = apply_peak && evict_r;

  always_comb begin
    target_new = target_old_r;
    if (join_r) begin
      target_new.last_dm = event_r.dm;
      if (event_r.dm < target_old_r.min_dm) target_new.min_dm = event_r.dm;
      if (event_r.dm > target_old_r.max_dm) target_new.max_dm = event_r.dm;
      if (peak_start_r < target_old_r.lo) target_new.lo = peak_start_r;
      if (event_r.sample > target_old_r.hi) target_new.hi = event_r.sample;
      if (event_r.snr > target_old_r.best_snr) begin
        target_new.best_sample = event_r.sample;
        target_new.best_dm = event_r.dm;
        target_new.best_width = event_r.width_log2;
        target_new.best_snr = event_r.snr;
        target_new.best_sweep = event_r.sweep;
      end
      if (target_old_r.peaks != PEAK_COUNT_MAX) target_new.peaks = target_old_r.peaks + 1'b1;
    end else begin
      target_new.last_dm = event_r.dm;
      target_new.min_dm = event_r.dm;
      target_new.max_dm = event_r.dm;
      target_new.lo = peak_start_r;
      target_new.hi = event_r.sample;
      target_new.best_sample = event_r.sample;
      target_new.best_dm = event_r.dm;
      target_new.best_width = event_r.width_log2;
      target_new.best_snr = event_r.snr;
      target_new.best_sweep = event_r.sweep;
      target_new.peaks = PEAK_COUNT_W'(1);
    end
  end

  // Close the clusters the event has passed, one per clock
  assign close_first = lowest_one(close_r);
  assign close_last  = (close_r & ~close_first) == '0;

  always_comb begin
    close_cluster = '0;
    for (int slot = 0; slot < MAX_CLUSTERS; slot++) begin
      if (close_first[slot]) close_cluster = close_cluster | inst_cluster[slot];
    end
  end

  // Sequence one event at a time: a peak is evaluated, placed and applied in
  // three clocks, and the next event is taken in the last clock of the one
  // before, so the evaluation always sees the applied clusters
  always_comb begin
    state_nxt = state_r;
    close_nxt = close_r;
    unique case (state_r)
      SIFT_IDLE:   state_nxt = SIFT_IDLE;
      SIFT_EVAL: begin
        if (event_r.kind == EVENT_PEAK) begin
          state_nxt = SIFT_SELECT;
        end else if (event_r.kind == EVENT_STREAM_END || close == '0) begin
          state_nxt = SIFT_IDLE;
        end else begin
          state_nxt = SIFT_CLOSE;
          close_nxt = close;
        end
      end
      SIFT_SELECT: state_nxt = SIFT_APPLY;
      SIFT_APPLY:  state_nxt = SIFT_IDLE;
      SIFT_CLOSE: begin
        close_nxt = close_r & ~close_first;
        if (close_last) begin
          state_nxt = SIFT_IDLE;
        end
      end
      default: begin
        state_nxt = SIFT_IDLE;
        close_nxt = '0;
      end
    endcase
    if (event_take) begin
      state_nxt = SIFT_EVAL;
    end
  end

  // Emit an evicted or a closed cluster
  assign emit = open_evict || (state_r == SIFT_CLOSE);
  assign emit_cluster = (state_r == SIFT_CLOSE) ? close_cluster : target_old_r;
  assign emit_inst = event_r.inst;
  assign quota_ok = quota_count_r[emit_inst] < cfg_r.block_quota;

  // The block's last closing resets its quota
  assign block_done = (event_r.kind == EVENT_BLOCK_END) &&
      (((state_r == SIFT_EVAL) && (close == '0)) || ((state_r == SIFT_CLOSE) && close_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= SIFT_IDLE;
      close_r <= '0;
      cand_valid_r <= 1'b0;
      o_quota_drop_event <= '0;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        open_r[inst] <= '0;
        quota_count_r[inst] <= '0;
      end
    end else begin
      state_r <= state_nxt;
      close_r <= close_nxt;
      cand_valid_r <= emit && quota_ok;
      o_quota_drop_event <= '0;

      if (emit && quota_ok) begin
        quota_count_r[emit_inst] <= quota_count_r[emit_inst] + 1'b1;
      end
      if (emit && !quota_ok) begin
        o_quota_drop_event[emit_inst] <= 1'b1;
      end
      if (block_done) begin
        quota_count_r[event_r.inst] <= '0;
      end

      if (state_r == SIFT_CLOSE) begin
        open_r[event_r.inst] <= open_r[event_r.inst] & ~close_first;
      end
      if (apply_peak) begin
        open_r[event_r.inst] <= open_r[event_r.inst] | target_r;
      end

      // Drop the clusters of a block cut by a restart
      if (stream_end) begin
        open_r[event_r.inst] <= '0;
        quota_count_r[event_r.inst] <= '0;
      end
    end
  end

  // Register the candidate
  always_ff @(posedge clk) begin
    if (emit) begin
      cand_inst_r <= emit_inst;
      cand_r <= cluster_cand(emit_cluster);
      cand_sweep_r <= emit_cluster.best_sweep;
      dump_r <= emit_cluster.best_snr >= cfg_r.dump_thresh;
    end
  end

  // Queues
  for (genvar inst = 0; inst < NUM_INST; inst++) begin : g_queue
    assign queue_push[inst] = cand_valid_r && (cand_inst_r == INST_W'(inst));

    cor_sifter_queue u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .i_push(queue_push[inst]),
        .i_cand(cand_r),
        .o_full(queue_full[inst]),
        .o_level(o_cand_level[inst]),
        .o_head(o_cand_head[inst]),
        .i_pop(i_cand_pop[inst])
    );
  end

  assign o_cand_event = queue_push & ~queue_full;
  assign o_queue_drop_event = queue_push & queue_full;

  // Trigger requests
  assign trig_in.inst = cand_inst_r;
  assign trig_in.cand = cand_r;
  assign trig_in.sweep = cand_sweep_r;

  cor_fifo #(
      .WIDTH(TRIG_BITS),
      .DEPTH(TRIG_FIFO_DEPTH)
  ) u_trig_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(cand_valid_r && dump_r),
      .o_ready(trig_ready),
      .i_data(trig_in),
      .o_valid(o_trig_valid),
      .i_ready(i_trig_ready),
      .o_data(trig_data),
      .o_level(trig_level)
  );

  assign o_trig = cor_trig_t'(trig_data);

  always_comb begin
    o_trig_drop_event = '0;
    if (cand_valid_r && dump_r && !trig_ready) begin
      o_trig_drop_event[cand_inst_r] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Event buffer never overflows
  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && i_event_valid |-> event_ready);
  a_event_level :
  assert property (@(posedge clk) disable iff (!rst_n) event_level <= EVENT_LEVEL_W'(EVENT_FIFO_DEPTH));
  a_trig_level :
  assert property (@(posedge clk) disable iff (!rst_n) trig_level <= TRIG_LEVEL_W'(TRIG_FIFO_DEPTH));

  // A peak has a cluster to go to
  a_peak_target :
  assert property (@(posedge clk) disable iff (!rst_n) open_evict |-> open_r[event_r.inst] == '1);

  // Closings take one open cluster per clock
  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n) state_r == SIFT_CLOSE |-> $onehot(
      close_first
  ) && ((open_r[event_r.inst] & close_first) != '0));

  // A peak joins an open cluster or takes exactly one slot
  a_target_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) apply_peak |-> $onehot(target_r));
  a_join_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_peak && join_r |-> (open_r[event_r.inst] & target_r) != '0);
  a_open_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_peak && !join_r && !evict_r |-> (open_r[event_r.inst] & target_r) == '0);

  // Every slot's instance select follows the event in flight
  a_slot_inst :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r != SIFT_IDLE |-> slot_inst_r[MAX_CLUSTERS-1] == (NUM_INST'(1) << event_r.inst) &&
      slot_inst_r[0] == (NUM_INST'(1) << event_r.inst));

  // A peak is placed in three clocks
  a_peak_clocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && state_r == SIFT_EVAL && event_r.kind == EVENT_PEAK |=>
      state_r == SIFT_SELECT ##1 state_r == SIFT_APPLY);

  // The weakest slot is the one a scan in slot order keeps. Only a full set
  // of open clusters has defined values in every slot.
  logic [MAX_CLUSTERS-1:0] scan_weakest;

  always_comb begin
    logic [SNR_W-1:0] lowest;
    int pick;
    pick   = 0;
    lowest = inst_cluster[0].best_snr;
    for (int slot = 1; slot < MAX_CLUSTERS; slot++) begin
      if (inst_cluster[slot].best_snr < lowest) begin
        lowest = inst_cluster[slot].best_snr;
        pick   = slot;
      end
    end
    scan_weakest = MAX_CLUSTERS'(1) << pick;
  end

  a_weakest :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r == SIFT_EVAL && inst_open == '1 |-> weakest == scan_weakest);

  // Each slot holds the settings of the block that reads it. Events of the
  // old stream may still read slots after a restart, so the check waits for
  // the stream end.
  logic [TIME_W-1:0] started_block_r[NUM_INST];
  logic [NUM_INST-1:0] check_r;
  logic [TIME_W-1:0] slot_block_r[NUM_INST][BLOCK_SLOTS];
  logic [BLOCK_SLOTS-1:0] slot_written_r[NUM_INST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_r <= '1;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        started_block_r[inst] <= '0;
        slot_written_r[inst]  <= '0;
      end
    end else begin
      if (event_pop && (event_head.kind == EVENT_STREAM_END)) check_r[event_head.inst] <= 1'b1;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          started_block_r[inst] <= '0;
          slot_written_r[inst] <= '0;
          check_r[inst] <= 1'b0;
        end else if (i_block_start[inst]) begin
          started_block_r[inst] <= started_block_r[inst] + 1'b1;
          slot_block_r[inst][started_r[inst]] <= started_block_r[inst];
          slot_written_r[inst][started_r[inst]] <= 1'b1;
        end
      end
    end
  end

  a_slot_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_pop && head_new_block && check_r[event_head.inst] |->
      slot_written_r[event_head.inst][event_head.block[BLOCK_SLOT_W-1:0]] &&
      (slot_block_r[event_head.inst][event_head.block[BLOCK_SLOT_W-1:0]] == event_head.block));

  // One candidate per clock, into its own queue only
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_push));
  a_cand_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_cand_event | o_queue_drop_event));
`endif

endmodule
