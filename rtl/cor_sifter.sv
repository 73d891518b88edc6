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

  typedef enum logic [1:0] {
    SIFT_IDLE,
    SIFT_APPLY,
    SIFT_CLOSE
  } cor_sift_state_e;

  // Event buffer
  logic event_ready;
  logic event_valid;
  logic [EVENT_BITS-1:0] event_data;
  logic [EVENT_LEVEL_W-1:0] event_level;
  logic event_pop;
  logic event_take;
  cor_peak_t event_head;

  // Block settings
  cor_sift_cfg_t slot_cfg_r[NUM_INST][BLOCK_SLOTS];
  logic [BLOCK_SLOT_W-1:0] started_r[NUM_INST];
  cor_sift_cfg_t sift_cfg_r[NUM_INST];
  cor_sift_cfg_t current_cfg;
  // The evaluation reads only the tolerances, the candidate stage only the
  // quota and the dump threshold
  /* verilator lint_off UNUSEDSIGNAL */
  cor_sift_cfg_t head_cfg;
  cor_sift_cfg_t cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_INST-1:0] block_seen_r;
  logic [TIME_W-1:0] block_r[NUM_INST];
  logic head_new_block;

  // Sequencer
  cor_sift_state_e state_r;
  cor_sift_state_e state_nxt;
  // The block number of the event in flight is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  cor_peak_t event_r;
  /* verilator lint_on UNUSEDSIGNAL */

  // Clusters of every instance
  logic [MAX_CLUSTERS-1:0] open_r[NUM_INST];
  cor_cluster_t cluster_r[NUM_INST][MAX_CLUSTERS];
  logic stream_end;

  // Evaluation of the head event against its instance's clusters
  logic [MAX_CLUSTERS-1:0] head_open;
  logic [MAX_CLUSTERS-1:0] match;
  logic [MAX_CLUSTERS-1:0] close;
  logic [MAX_CLUSTERS-1:0] match_r;
  logic [MAX_CLUSTERS-1:0] close_r;
  logic [MAX_CLUSTERS-1:0] close_nxt;
  logic [MAX_CLUSTERS-1:0] free_r;
  logic [CLUSTER_W-1:0] weakest;
  logic [CLUSTER_W-1:0] weakest_r;
  logic [CAND_TIME_W-1:0] head_start;
  logic [CAND_TIME_W-1:0] peak_start_r;
  logic [CLUSTER_W-1:0] match_index;
  logic [CLUSTER_W-1:0] free_index;
  logic [CLUSTER_W-1:0] close_index;

  // Apply step
  logic apply_peak;
  logic join_cluster;
  logic open_evict;
  logic [CLUSTER_W-1:0] target;
  cor_cluster_t target_old;
  cor_cluster_t target_new;

  // Candidate emission
  logic emit;
  cor_cluster_t emit_cluster;
  logic [INST_W-1:0] emit_inst;
  logic block_done;
  logic [QUOTA_W-1:0] quota_count_r[NUM_INST];
  logic quota_ok;
  logic cand_valid_r;
  logic [INST_W-1:0] cand_inst_r;
  cor_cand_t cand_r;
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
  assign head_open  = open_r[event_head.inst];

  assign event_take = (state_r == SIFT_IDLE) && event_valid;
  assign event_pop  = event_take;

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

  // Latch the settings of a block at its first event
  assign current_cfg = slot_cfg_r[event_head.inst][event_head.block[BLOCK_SLOT_W-1:0]];
  assign head_new_block = (event_head.kind != EVENT_STREAM_END) &&
      (!block_seen_r[event_head.inst] || (block_r[event_head.inst] != event_head.block));
  assign head_cfg = head_new_block ? current_cfg : sift_cfg_r[event_head.inst];
  assign cfg = sift_cfg_r[event_r.inst];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_seen_r <= '0;
    end else begin
      if (event_take && head_new_block) block_seen_r[event_head.inst] <= 1'b1;
      if (stream_end) block_seen_r[event_r.inst] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (event_take && head_new_block) begin
      block_r[event_head.inst] <= event_head.block;
      sift_cfg_r[event_head.inst] <= current_cfg;
    end
  end

  // Clamp the peak's first sample at the stream start
  always_comb begin
    logic [CAND_TIME_W-1:0] width;
    width = CAND_TIME_W'(1) << event_head.width_log2;
    head_start = (event_head.sample >= width) ? event_head.sample - width + 1'b1 : '0;
  end

  // Compare the head event with every open cluster of its instance
  always_comb begin
    for (int index = 0; index < MAX_CLUSTERS; index++) begin
      logic [DM_W-1:0] last_dm;
      logic [2:0] best_width;
      logic [DM_W:0] dm_gap;
      logic [SPAN_W-1:0] peak_first;
      logic [SPAN_W-1:0] peak_last;
      logic [SPAN_W-1:0] cluster_first;
      logic [SPAN_W-1:0] cluster_last;
      logic [3:0] width_gap;
      logic dm_near;
      logic time_near;
      logic width_near;

      last_dm = cluster_r[event_head.inst][index].last_dm;
      best_width = cluster_r[event_head.inst][index].best_width;

      // DM distance to the last peak
      dm_gap = (event_head.dm >= last_dm) ?
          (DM_W + 1)'(event_head.dm - last_dm) :
          (DM_W + 1)'(last_dm - event_head.dm);
      dm_near = dm_gap <= (DM_W + 1)'(head_cfg.dm_tol);

      // Widened peak against the cluster hull, both sides shifted up by the tolerance
      peak_first = SPAN_W'(head_start);
      peak_last = SPAN_W'(event_head.sample) + SPAN_W'(2 * head_cfg.time_tol);
      cluster_first = SPAN_W'(cluster_r[event_head.inst][index].lo);
      cluster_last = SPAN_W'(cluster_r[event_head.inst][index].hi) + SPAN_W'(head_cfg.time_tol);
      time_near = (peak_first <= cluster_last) &&
          (peak_last >= cluster_first + SPAN_W'(head_cfg.time_tol));

      // Width ratio to the best peak
      width_gap = (event_head.width_log2 >= best_width) ?
          4'(event_head.width_log2 - best_width) :
          4'(best_width - event_head.width_log2);
      width_near = width_gap <= 4'(head_cfg.width_tol);

      match[index] = head_open[index] && dm_near && time_near && width_near;

      // Clusters the sweep has passed
      close[index] = head_open[index] && ((event_head.kind == EVENT_BLOCK_END) ||
          (32'(last_dm) + 32'(head_cfg.dm_tol) <= 32'(event_head.dm)));
    end
  end

  // Pick the cluster with the lowest best S/N, the first one on a tie
  always_comb begin
    logic [SNR_W-1:0] lowest;
    weakest = '0;
    lowest  = cluster_r[event_head.inst][0].best_snr;
    for (int index = 1; index < MAX_CLUSTERS; index++) begin
      if (cluster_r[event_head.inst][index].best_snr < lowest) begin
        lowest  = cluster_r[event_head.inst][index].best_snr;
        weakest = CLUSTER_W'(index);
      end
    end
  end

  // Register the evaluation
  always_ff @(posedge clk) begin
    if (event_take) begin
      event_r <= event_head;
      peak_start_r <= head_start;
      match_r <= match;
      free_r <= ~head_open;
      weakest_r <= weakest;
    end
  end

  // First set bit of each mask
  always_comb begin
    match_index = '0;
    free_index  = '0;
    close_index = '0;
    for (int index = MAX_CLUSTERS - 1; index >= 0; index--) begin
      if (match_r[index]) match_index = CLUSTER_W'(index);
      if (free_r[index]) free_index = CLUSTER_W'(index);
      if (close_r[index]) close_index = CLUSTER_W'(index);
    end
  end

  // Join, open or evict for a peak
  assign apply_peak   = (state_r == SIFT_APPLY) && (event_r.kind == EVENT_PEAK);
  assign stream_end   = (state_r == SIFT_APPLY) && (event_r.kind == EVENT_STREAM_END);
  assign join_cluster = apply_peak && (match_r != '0);
  assign open_evict   = apply_peak && (match_r == '0) && (free_r == '0);

  always_comb begin
    if (match_r != '0) begin
      target = match_index;
    end else if (free_r != '0) begin
      target = free_index;
    end else begin
      target = weakest_r;
    end
  end

  assign target_old = cluster_r[event_r.inst][target];

  always_comb begin
    target_new = target_old;
    if (join_cluster) begin
      target_new.last_dm = event_r.dm;
      if (event_r.dm < target_old.min_dm) target_new.min_dm = event_r.dm;
      if (event_r.dm > target_old.max_dm) target_new.max_dm = event_r.dm;
      if (peak_start_r < target_old.lo) target_new.lo = peak_start_r;
      if (event_r.sample > target_old.hi) target_new.hi = event_r.sample;
      if (event_r.snr > target_old.best_snr) begin
        target_new.best_sample = event_r.sample;
        target_new.best_dm = event_r.dm;
        target_new.best_width = event_r.width_log2;
        target_new.best_snr = event_r.snr;
      end
      if (target_old.peaks != PEAK_COUNT_MAX) target_new.peaks = target_old.peaks + 1'b1;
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
      target_new.peaks = PEAK_COUNT_W'(1);
    end
  end

  // Sequence one event at a time, closings one per clock
  always_comb begin
    state_nxt = state_r;
    close_nxt = close_r;
    unique case (state_r)
      SIFT_IDLE: begin
        if (event_take) begin
          state_nxt = SIFT_APPLY;
          close_nxt = close;
        end
      end
      SIFT_APPLY: begin
        if (event_r.kind == EVENT_PEAK || event_r.kind == EVENT_STREAM_END || close_r == '0) begin
          state_nxt = SIFT_IDLE;
          close_nxt = '0;
        end else begin
          state_nxt = SIFT_CLOSE;
        end
      end
      SIFT_CLOSE: begin
        close_nxt = close_r & ~(MAX_CLUSTERS'(1) << close_index);
        if (close_nxt == '0) begin
          state_nxt = SIFT_IDLE;
          close_nxt = '0;
        end
      end
      default: begin
        state_nxt = SIFT_IDLE;
        close_nxt = '0;
      end
    endcase
  end

  // Emit an evicted or a closed cluster
  assign emit = open_evict || (state_r == SIFT_CLOSE);
  assign emit_cluster = (state_r == SIFT_CLOSE) ? cluster_r[event_r.inst][close_index] : target_old;
  assign emit_inst = event_r.inst;
  assign quota_ok = quota_count_r[emit_inst] < cfg.block_quota;

  // The block's last closing resets its quota
  assign block_done = (event_r.kind == EVENT_BLOCK_END) && (
      ((state_r == SIFT_APPLY) && (close_r == '0)) ||
      ((state_r == SIFT_CLOSE) && (state_nxt == SIFT_IDLE)));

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
        open_r[event_r.inst][close_index] <= 1'b0;
      end
      if (apply_peak) begin
        open_r[event_r.inst][target] <= 1'b1;
      end

      // Drop the clusters of a block cut by a restart
      if (stream_end) begin
        open_r[event_r.inst] <= '0;
        quota_count_r[event_r.inst] <= '0;
      end
    end
  end

  // Cluster contents
  always_ff @(posedge clk) begin
    if (apply_peak) begin
      cluster_r[event_r.inst][target] <= target_new;
    end
  end

  // Register the candidate
  always_ff @(posedge clk) begin
    if (emit) begin
      cand_inst_r <= emit_inst;
      cand_r <= cluster_cand(emit_cluster);
      dump_r <= emit_cluster.best_snr >= cfg.dump_thresh;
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
  assert property (@(posedge clk) disable iff (!rst_n) i_event_valid |-> event_ready);
  a_event_level :
  assert property (@(posedge clk) disable iff (!rst_n) event_level <= EVENT_LEVEL_W'(EVENT_FIFO_DEPTH));
  a_trig_level :
  assert property (@(posedge clk) disable iff (!rst_n) trig_level <= TRIG_LEVEL_W'(TRIG_FIFO_DEPTH));

  // A peak has a cluster to go to
  a_peak_target :
  assert property (@(posedge clk) disable iff (!rst_n) open_evict |-> open_r[event_r.inst] == '1);

  // Closings only take open clusters
  a_close_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r == SIFT_CLOSE |-> open_r[event_r.inst][close_index]);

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
      if (stream_end) check_r[event_r.inst] <= 1'b1;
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
      event_take && head_new_block && check_r[event_head.inst] |->
      slot_written_r[event_head.inst][event_head.block[BLOCK_SLOT_W-1:0]] &&
      (slot_block_r[event_head.inst][event_head.block[BLOCK_SLOT_W-1:0]] == event_head.block));

  // One candidate per clock, into its own queue only
  a_one_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_push));
  a_cand_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(o_cand_event | o_queue_drop_event));
`endif

endmodule
