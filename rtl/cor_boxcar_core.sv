// Boxcar sums, S/N and running statistics

module cor_boxcar_core
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_drain_valid,
    output logic o_drain_ready,
    // Job boundaries do not matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_drain_beat_t i_drain,
    /* verilator lint_on UNUSEDSIGNAL */

    // Only the DM grid, threshold, shift and warm-up are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_INST-1:0] i_inst_restart,
    input logic [NUM_INST-1:0] i_block_start,

    // Record of the DM at the drain head, beats 0 to 4
    output logic o_rec_wanted,
    input logic i_rec_valid,
    output logic o_rec_ready,
    input logic [AXI_DATA_W-1:0] i_rec_beat,

    // Record write-back
    output logic o_wb_valid,
    input logic i_wb_ready,
    output cor_box_wb_t o_wb,
    output logic [WB_RECORDS_W-1:0] o_wb_records,

    output logic o_event_valid,
    output cor_peak_t o_event
);

  localparam int WB_DEPTH = 16;
  localparam int WB_LEVEL_W = $clog2(WB_DEPTH + 1);
  localparam logic [WB_LEVEL_W-1:0] WB_START_LEVEL = WB_LEVEL_W'(WB_DEPTH - 2 * RECORD_BEATS);
  localparam logic [EVENT_LEVEL_W-1:0] EVENT_START_LEVEL = EVENT_LEVEL_W'(EVENT_DEPTH - 12);
  localparam int X_SUM_W = ACC_W + 4;
  localparam int SQ_W = 2 * ACC_W;
  localparam int SQ_BEAT_W = SQ_W + 4;
  localparam int ROUND_W = ACC_W + 8 + 13;
  localparam logic signed [Y_W-1:0] Y_MAX = {1'b0, {(Y_W - 1) {1'b1}}};
  localparam logic signed [Y_W-1:0] Y_MIN = {1'b1, {(Y_W - 1) {1'b0}}};

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_HIST,
    PHASE_STATS,
    PHASE_DATA
  } cor_box_phase_e;

  // Input sequencer
  logic [DRAIN_LANES-1:0][ACC_W-1:0] drain_sums;
  cor_box_phase_e phase_r;
  logic [2:0] pass_r;
  logic start;
  logic skip_stale;
  logic dm_dropped;
  logic [INST_W-1:0] head_inst;
  logic new_block;
  logic grid_change;
  cor_box_block_cfg_t block_cfg_r[NUM_INST];
  cor_box_block_cfg_t slot_cfg_r[NUM_INST][BLOCK_SLOTS];
  logic [BLOCK_SLOT_W-1:0] started_r[NUM_INST];
  cor_box_block_cfg_t current_cfg;
  // The DM tag reads only the threshold, shift and warm-up of the settings
  /* verilator lint_off UNUSEDSIGNAL */
  cor_box_block_cfg_t head_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TIME_W-1:0] block_r[NUM_INST];
  logic [NUM_INST-1:0] block_seen_r;
  logic [NUM_INST-1:0] fresh_r;
  logic [3:0] warm_r[NUM_INST];
  logic dm_fresh_r;
  cor_box_tag_t dm_tag_r;
  logic signed [MEAN_W-1:0] dm_mean_r;
  logic [VAR_W-1:0] dm_var_r;
  cor_box_stats_t rec_stats;
  logic take_hist;
  logic take_data;
  logic [WB_LEVEL_W-1:0] wb_level;
  logic [EVENT_LEVEL_W-1:0] event_level;

  // Stream ends after restarts
  logic [NUM_INST-1:0] end_pending_r;
  logic pipe_busy;
  logic snr_busy;
  logic end_push;
  logic [INST_W-1:0] end_inst;

  // Pipeline stages
  logic in_valid_r;
  cor_box_tag_t in_tag_r;
  logic signed [ACC_W-1:0] in_x_r[DRAIN_LANES];
  logic signed [MEAN_W-1:0] in_mean_r;
  logic s1_valid_r;
  cor_box_tag_t s1_tag_r;
  logic signed [Y_W-1:0] s1_y_r[DRAIN_LANES];
  logic signed [ACC_W-1:0] s1_x_r[DRAIN_LANES];
  logic [SQ_W-1:0] s1_sq_r[DRAIN_LANES];
  logic s2_valid_r;
  cor_box_tag_t s2_tag_r;
  logic signed [Y_W+2-1:0] s2_local_r[DRAIN_LANES];
  logic signed [X_SUM_W-1:0] s2_x_r[DRAIN_LANES/2];
  logic [SQ_BEAT_W-1:0] s2_sq_r[DRAIN_LANES/2];
  logic s3_valid_r;
  cor_box_tag_t s3_tag_r;
  logic signed [Y_W+2-1:0] s3_local_r[DRAIN_LANES];
  logic signed [Y_W+4-1:0] s3_offset_r[4];
  logic signed [X_SUM_W-1:0] s3_x_r[DRAIN_LANES/4];
  logic [SQ_BEAT_W-1:0] s3_sq_r[DRAIN_LANES/4];
  logic s3b_valid_r;
  cor_box_tag_t s3b_tag_r;
  logic signed [Y_W+4-1:0] s3b_local_r[DRAIN_LANES];
  logic signed [X_SUM_W-1:0] s3b_x_r[2];
  logic [SQ_BEAT_W-1:0] s3b_sq_r[2];
  logic s4_valid_r;
  cor_box_tag_t s4_tag_r;
  logic signed [X_SUM_W-1:0] s4_x_r;
  logic [SQ_BEAT_W-1:0] s4_sq_r;
  logic [PREFIX_W-1:0] prefix_r[DRAIN_LANES];
  logic [PREFIX_W-1:0] window_r[HIST_SAMPLES];
  logic signed [SUM_W-1:0] sum_r;
  logic [SQ_SUM_W-1:0] sq_sum_r;
  logic signed [SUM_W-1:0] sum_nxt;
  logic [SQ_SUM_W-1:0] sq_sum_nxt;
  logic s5_valid_r;
  cor_box_tag_t s5_tag_r;
  logic signed [PREFIX_W-1:0] box_r[NUM_WIDTHS][DRAIN_LANES];
  logic s6_valid_r;
  cor_box_tag_t s6_tag_r;
  logic signed [PREFIX_W-1:0] quad_max_r[NUM_WIDTHS][4];
  logic [3:0] quad_idx_r[NUM_WIDTHS][4];
  logic s7_valid_r;
  cor_box_tag_t s7_tag_r;
  logic signed [PREFIX_W-1:0] beat_max_r[NUM_WIDTHS];
  logic [3:0] beat_idx_r[NUM_WIDTHS];
  logic signed [PREFIX_W-1:0] row_max_r[NUM_WIDTHS];
  logic [ROW_IDX_W-1:0] row_idx_r[NUM_WIDTHS];
  logic signed [PREFIX_W-1:0] row_max_nxt[NUM_WIDTHS];
  logic [ROW_IDX_W-1:0] row_idx_nxt[NUM_WIDTHS];
  logic s8_valid_r;
  cor_box_tag_t s8_tag_r;
  logic signed [PREFIX_W-1:0] s8_max_r[NUM_WIDTHS];
  logic [ROW_IDX_W-1:0] s8_idx_r[NUM_WIDTHS];

  assign drain_sums = i_drain.sum;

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
        slot_cfg_r[inst][started_r[inst]].ndm <= i_inst_cfg[inst].ndm;
        slot_cfg_r[inst][started_r[inst]].dm0 <= i_inst_cfg[inst].dm0;
        slot_cfg_r[inst][started_r[inst]].dm_step <= i_inst_cfg[inst].dm_step;
        slot_cfg_r[inst][started_r[inst]].thresh <= i_inst_cfg[inst].snr_thresh;
        slot_cfg_r[inst][started_r[inst]].shift <= i_inst_cfg[inst].box_shift;
        slot_cfg_r[inst][started_r[inst]].warmup <= i_inst_cfg[inst].warmup;
      end
    end
  end

  // Start a DM when its record is at hand and its results have room. No DM
  // starts while a stream end waits for the pipeline to empty.
  assign head_inst = i_drain.inst;
  assign current_cfg = slot_cfg_r[head_inst][i_drain.block[BLOCK_SLOT_W-1:0]];
  assign new_block = !block_seen_r[head_inst] || (block_r[head_inst] != i_drain.block);
  assign grid_change = new_block && block_seen_r[head_inst] &&
      ({block_cfg_r[head_inst].ndm, block_cfg_r[head_inst].dm0, block_cfg_r[head_inst].dm_step} !=
       {current_cfg.ndm, current_cfg.dm0, current_cfg.dm_step});
  assign start = (phase_r == PHASE_IDLE) && i_drain_valid && !i_drain.stale && i_rec_valid &&
      (wb_level <= WB_START_LEVEL) && (event_level <= EVENT_START_LEVEL) && (end_pending_r == '0);
  assign take_hist = (phase_r == PHASE_HIST) && i_rec_valid;
  assign take_data = (phase_r == PHASE_DATA) && i_drain_valid;

  // Stale DMs pass straight through, with no record and no results
  assign skip_stale = (phase_r == PHASE_IDLE) && i_drain_valid && i_drain.stale;
  assign o_drain_ready = (phase_r == PHASE_DATA) || skip_stale;
  assign o_rec_wanted = (phase_r == PHASE_HIST) || (phase_r == PHASE_STATS) ||
      ((phase_r == PHASE_IDLE) && !i_drain.stale);

  // A DM turns stale with its first stale beat or a restart of its instance
  assign dm_dropped = dm_tag_r.drop || i_drain.stale || i_inst_restart[dm_tag_r.inst];

  // Thresholds, shift and warm-up hold for a whole block
  assign head_cfg = new_block ? current_cfg : block_cfg_r[head_inst];
  assign o_rec_ready = (take_hist && pass_r[0]) || ((phase_r == PHASE_STATS) && i_rec_valid);
  assign rec_stats = dm_fresh_r ? '0 : cor_box_stats_t'(i_rec_beat[STATS_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_r <= PHASE_IDLE;
      pass_r <= '0;
      block_seen_r <= '0;
      fresh_r <= '1;
      for (int inst = 0; inst < NUM_INST; inst++) begin
        warm_r[inst] <= '0;
      end
    end else begin
      unique case (phase_r)
        PHASE_IDLE: begin
          if (start) begin
            phase_r <= PHASE_HIST;
            pass_r  <= '0;
          end
        end
        PHASE_HIST: begin
          if (take_hist) begin
            pass_r <= pass_r + 1'b1;
            if (pass_r == 3'(HIST_PASSES - 1)) phase_r <= PHASE_STATS;
          end
        end
        PHASE_STATS: begin
          if (i_rec_valid) phase_r <= PHASE_DATA;
        end
        PHASE_DATA: begin
          if (take_data && i_drain.last_of_dm) phase_r <= PHASE_IDLE;
        end
        default: phase_r <= PHASE_IDLE;
      endcase

      // Track blocks, fresh history and warm-up per instance
      if (start && new_block) begin
        block_seen_r[head_inst] <= 1'b1;
        if (grid_change) begin
          fresh_r[head_inst] <= 1'b1;
          warm_r[head_inst]  <= '0;
        end
      end
      if (take_data && i_drain.last_of_block && !dm_dropped) begin
        fresh_r[i_drain.inst] <= 1'b0;
        if (warm_r[i_drain.inst] != '1) warm_r[i_drain.inst] <= warm_r[i_drain.inst] + 1'b1;
      end
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          fresh_r[inst] <= 1'b1;
          warm_r[inst] <= '0;
          block_seen_r[inst] <= 1'b0;
        end
      end
    end
  end

  // Latch the DM context
  always_ff @(posedge clk) begin
    if (start && new_block) begin
      block_r[head_inst] <= i_drain.block;
      block_cfg_r[head_inst] <= current_cfg;
    end
    if (start) begin
      dm_fresh_r <= fresh_r[head_inst] || grid_change;
      dm_tag_r <= '0;
      dm_tag_r.cut <= i_inst_restart[head_inst];
      dm_tag_r.fresh <= fresh_r[head_inst] || grid_change;
      dm_tag_r.inst <= head_inst;
      dm_tag_r.block <= i_drain.block;
      dm_tag_r.dm <= i_drain.dm;
      dm_tag_r.peak_ok <= !grid_change && (warm_r[head_inst] >= head_cfg.warmup);
      dm_tag_r.shift <= head_cfg.shift;
      dm_tag_r.thresh <= head_cfg.thresh;
    end else if (phase_r != PHASE_IDLE) begin
      // A beat taken in the clock of a restart counts as stale
      if (take_data && (i_drain.stale || i_inst_restart[dm_tag_r.inst])) dm_tag_r.drop <= 1'b1;
      if (i_inst_restart[dm_tag_r.inst]) dm_tag_r.cut <= 1'b1;
    end
    if ((phase_r == PHASE_STATS) && i_rec_valid) begin
      dm_mean_r <= rec_stats.mean;
      dm_var_r <= rec_stats.variance;
      dm_tag_r.rsqrt <= rec_stats.rsqrt;
      dm_tag_r.rsqrt_exp <= rec_stats.rsqrt_exp;
    end
  end

  // Input register, history passes then data beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= take_hist || take_data;
    end
  end

  always_ff @(posedge clk) begin
    in_tag_r <= dm_tag_r;
    in_tag_r.drop <= dm_tag_r.drop || (take_data && (i_drain.stale || i_inst_restart[dm_tag_r.inst]));
    in_tag_r.cut <= dm_tag_r.cut || i_inst_restart[dm_tag_r.inst];
    in_tag_r.hist <= take_hist;
    in_tag_r.first <= take_hist && (pass_r == '0);
    in_tag_r.last <= take_data && i_drain.last_of_dm;
    in_tag_r.row <= i_drain.row;
    in_tag_r.part <= i_drain.part;
    in_tag_r.last_of_block <= i_drain.last_of_block;
    in_mean_r <= dm_mean_r;
    for (int lane = 0; lane < DRAIN_LANES; lane++) begin
      if (take_hist) begin
        in_x_r[lane] <= dm_fresh_r ? '0 :
            ACC_W'($signed(i_rec_beat[(pass_r[0]*DRAIN_LANES+lane)*Y_W+:Y_W]));
      end else begin
        in_x_r[lane] <= drain_sums[lane];
      end
    end
  end

  // Stage 1: subtract the mean, scale, round and saturate
  always_ff @(posedge clk) begin
    s1_tag_r <= restart_mark(in_tag_r, i_inst_restart);
    for (int lane = 0; lane < DRAIN_LANES; lane++) begin
      logic signed [ROUND_W-1:0] centred;
      logic signed [ROUND_W-1:0] scaled;
      centred = (ROUND_W'(in_x_r[lane]) <<< 8) - ROUND_W'(in_mean_r);
      scaled  = (centred + (ROUND_W'(1) <<< (in_tag_r.shift + 5'd7))) >>> (in_tag_r.shift + 5'd8);
      if (in_tag_r.hist) begin
        s1_y_r[lane] <= Y_W'(in_x_r[lane]);
      end else if (scaled > ROUND_W'(Y_MAX)) begin
        s1_y_r[lane] <= Y_MAX;
      end else if (scaled < ROUND_W'(Y_MIN)) begin
        s1_y_r[lane] <= Y_MIN;
      end else begin
        s1_y_r[lane] <= Y_W'(scaled);
      end
      s1_x_r[lane]  <= in_x_r[lane];
      s1_sq_r[lane] <= SQ_W'(in_x_r[lane] * in_x_r[lane]);
    end
  end

  // Stage 2: prefix within groups of four, pairs of x and x^2
  always_ff @(posedge clk) begin
    s2_tag_r <= restart_mark(s1_tag_r, i_inst_restart);
    for (int group = 0; group < 4; group++) begin
      logic signed [Y_W+2-1:0] pair_low;
      logic signed [Y_W+2-1:0] pair_high;
      pair_low  = (Y_W + 2)'(s1_y_r[4*group]) + (Y_W + 2)'(s1_y_r[4*group+1]);
      pair_high = (Y_W + 2)'(s1_y_r[4*group+2]) + (Y_W + 2)'(s1_y_r[4*group+3]);
      s2_local_r[4*group]   <= (Y_W + 2)'(s1_y_r[4*group]);
      s2_local_r[4*group+1] <= pair_low;
      s2_local_r[4*group+2] <= pair_low + (Y_W + 2)'(s1_y_r[4*group+2]);
      s2_local_r[4*group+3] <= pair_low + pair_high;
    end
    for (int pair = 0; pair < DRAIN_LANES / 2; pair++) begin
      s2_x_r[pair]  <= X_SUM_W'(s1_x_r[2*pair]) + X_SUM_W'(s1_x_r[2*pair+1]);
      s2_sq_r[pair] <= SQ_BEAT_W'(s1_sq_r[2*pair]) + SQ_BEAT_W'(s1_sq_r[2*pair+1]);
    end
  end

  // Stage 3: offsets of the groups, quads of x and x^2
  always_ff @(posedge clk) begin
    logic signed [Y_W+4-1:0] first_two;
    s3_tag_r   <= restart_mark(s2_tag_r, i_inst_restart);
    s3_local_r <= s2_local_r;
    first_two = (Y_W + 4)'(s2_local_r[3]) + (Y_W + 4)'(s2_local_r[7]);
    s3_offset_r[0] <= '0;
    s3_offset_r[1] <= (Y_W + 4)'(s2_local_r[3]);
    s3_offset_r[2] <= first_two;
    s3_offset_r[3] <= first_two + (Y_W + 4)'(s2_local_r[11]);
    for (int quad = 0; quad < DRAIN_LANES / 4; quad++) begin
      s3_x_r[quad]  <= s2_x_r[2*quad] + s2_x_r[2*quad+1];
      s3_sq_r[quad] <= s2_sq_r[2*quad] + s2_sq_r[2*quad+1];
    end
  end

  // Stage 3b: prefix within the beat, halves of x and x^2
  always_ff @(posedge clk) begin
    s3b_tag_r <= restart_mark(s3_tag_r, i_inst_restart);
    for (int lane = 0; lane < DRAIN_LANES; lane++) begin
      s3b_local_r[lane] <= s3_offset_r[lane/4] + (Y_W + 4)'(s3_local_r[lane]);
    end
    for (int half = 0; half < 2; half++) begin
      s3b_x_r[half]  <= s3_x_r[2*half] + s3_x_r[2*half+1];
      s3b_sq_r[half] <= s3_sq_r[2*half] + s3_sq_r[2*half+1];
    end
  end

  // Stage 4: running prefix modulo 2^24 and the sliding window
  always_ff @(posedge clk) begin
    if (s3b_valid_r) begin
      s4_tag_r <= restart_mark(s3b_tag_r, i_inst_restart);
      s4_x_r   <= s3b_x_r[0] + s3b_x_r[1];
      s4_sq_r  <= s3b_sq_r[0] + s3b_sq_r[1];
      for (int lane = 0; lane < DRAIN_LANES; lane++) begin
        prefix_r[lane] <= (s3b_tag_r.first ? '0 : prefix_r[DRAIN_LANES-1]) + PREFIX_W'(s3b_local_r[lane]);
      end
      for (int index = 0; index < HIST_SAMPLES; index++) begin
        if (s3b_tag_r.first) begin
          window_r[index] <= '0;
        end else if (index < HIST_SAMPLES - DRAIN_LANES) begin
          window_r[index] <= window_r[index+DRAIN_LANES];
        end else begin
          window_r[index] <= prefix_r[index-(HIST_SAMPLES-DRAIN_LANES)];
        end
      end
    end
  end

  // Sums of x and x^2 over the DM's block
  always_comb begin
    logic first_data;
    first_data = !s4_tag_r.hist && (s4_tag_r.row == '0) && (s4_tag_r.part == '0);
    sum_nxt = (first_data ? '0 : sum_r) + SUM_W'(s4_x_r);
    sq_sum_nxt = (first_data ? '0 : sq_sum_r) + SQ_SUM_W'(s4_sq_r);
  end

  always_ff @(posedge clk) begin
    if (s4_valid_r && !s4_tag_r.hist) begin
      sum_r <= sum_nxt;
      sq_sum_r <= sq_sum_nxt;
    end
  end

  // Stage 5: boxcar sums as prefix differences
  always_ff @(posedge clk) begin
    s5_tag_r <= restart_mark(s4_tag_r, i_inst_restart);
    for (int width = 0; width < NUM_WIDTHS; width++) begin
      for (int lane = 0; lane < DRAIN_LANES; lane++) begin
        logic [PREFIX_W-1:0] older;
        if (lane >= (1 << width)) begin
          older = prefix_r[lane-(1<<width)];
        end else begin
          older = window_r[HIST_SAMPLES+lane-(1<<width)];
        end
        box_r[width][lane] <= $signed(prefix_r[lane] - older);
      end
    end
  end

  // Stage 6: largest of each group of four, the earliest on a tie
  always_ff @(posedge clk) begin
    s6_tag_r <= restart_mark(s5_tag_r, i_inst_restart);
    for (int width = 0; width < NUM_WIDTHS; width++) begin
      for (int group = 0; group < 4; group++) begin
        logic signed [PREFIX_W-1:0] best;
        logic [3:0] best_idx;
        best = box_r[width][4*group];
        best_idx = 4'(4 * group);
        for (int lane = 1; lane < 4; lane++) begin
          if (box_r[width][4*group+lane] > best) begin
            best = box_r[width][4*group+lane];
            best_idx = 4'(4 * group + lane);
          end
        end
        quad_max_r[width][group] <= best;
        quad_idx_r[width][group] <= best_idx;
      end
    end
  end

  // Stage 7: largest of the beat
  always_ff @(posedge clk) begin
    s7_tag_r <= restart_mark(s6_tag_r, i_inst_restart);
    for (int width = 0; width < NUM_WIDTHS; width++) begin
      logic signed [PREFIX_W-1:0] best;
      logic [3:0] best_idx;
      best = quad_max_r[width][0];
      best_idx = quad_idx_r[width][0];
      for (int group = 1; group < 4; group++) begin
        if (quad_max_r[width][group] > best) begin
          best = quad_max_r[width][group];
          best_idx = quad_idx_r[width][group];
        end
      end
      beat_max_r[width] <= best;
      beat_idx_r[width] <= best_idx;
    end
  end

  // Stage 8: largest of the row
  always_comb begin
    for (int width = 0; width < NUM_WIDTHS; width++) begin
      if (s7_tag_r.part == '0 || beat_max_r[width] > row_max_r[width]) begin
        row_max_nxt[width] = beat_max_r[width];
        row_idx_nxt[width] = {s7_tag_r.part, beat_idx_r[width]};
      end else begin
        row_max_nxt[width] = row_max_r[width];
        row_idx_nxt[width] = row_idx_r[width];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s7_valid_r && !s7_tag_r.hist) begin
      row_max_r <= row_max_nxt;
      row_idx_r <= row_idx_nxt;
    end
    s8_tag_r <= restart_mark(s7_tag_r, i_inst_restart);
    s8_max_r <= row_max_nxt;
    s8_idx_r <= row_idx_nxt;
  end

  // S/N, threshold and events
  cor_boxcar_snr u_snr (
      .clk(clk),
      .rst_n(rst_n),
      .i_inst_restart(i_inst_restart),
      .i_valid(s8_valid_r),
      .i_tag(s8_tag_r),
      .i_max(s8_max_r),
      .i_idx(s8_idx_r),
      .i_end_valid(end_push),
      .i_end_inst(end_inst),
      .o_busy(snr_busy),
      .o_event_valid(o_event_valid),
      .o_event(o_event),
      .o_event_level(event_level)
  );

  // Send a stream end once nothing of the old stream is left in the pipeline,
  // one instance a clock
  assign pipe_busy = in_valid_r || s1_valid_r || s2_valid_r || s3_valid_r || s3b_valid_r ||
      s4_valid_r || s5_valid_r || s6_valid_r || s7_valid_r || s8_valid_r || snr_busy;
  assign end_push = (end_pending_r != '0) && (phase_r == PHASE_IDLE) && !pipe_busy;

  always_comb begin
    end_inst = '0;
    for (int inst = NUM_INST - 1; inst >= 0; inst--) begin
      if (end_pending_r[inst]) end_inst = INST_W'(inst);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending_r <= '0;
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          end_pending_r[inst] <= 1'b1;
        end else if (end_push && (end_inst == INST_W'(inst))) begin
          end_pending_r[inst] <= 1'b0;
        end
      end
    end
  end

  // Valid bits of the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_r  <= 1'b0;
      s2_valid_r  <= 1'b0;
      s3_valid_r  <= 1'b0;
      s3b_valid_r <= 1'b0;
      s4_valid_r  <= 1'b0;
      s5_valid_r  <= 1'b0;
      s6_valid_r  <= 1'b0;
      s7_valid_r  <= 1'b0;
      s8_valid_r  <= 1'b0;
    end else begin
      s1_valid_r  <= in_valid_r;
      s2_valid_r  <= s1_valid_r;
      s3_valid_r  <= s2_valid_r;
      s3b_valid_r <= s3_valid_r;
      s4_valid_r  <= s3b_valid_r;
      s5_valid_r  <= s4_valid_r;
      s6_valid_r  <= s5_valid_r;
      s7_valid_r  <= s6_valid_r;
      s8_valid_r  <= s7_valid_r && !s7_tag_r.hist && (s7_tag_r.part == 2'd3);
    end
  end

  // Statistics update and record write-back
  cor_boxcar_core_stats #(
      .WB_DEPTH  (WB_DEPTH),
      .WB_LEVEL_W(WB_LEVEL_W)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .i_inst_restart(i_inst_restart),
      .i_last_valid(s4_valid_r && s4_tag_r.last),
      .i_tag(s4_tag_r),
      .i_sum(sum_nxt),
      .i_sq_sum(sq_sum_nxt),
      .i_mean(dm_mean_r),
      .i_var(dm_var_r),
      .i_prefix(prefix_r),
      .i_window(window_r),
      .o_wb_valid(o_wb_valid),
      .i_wb_ready(i_wb_ready),
      .o_wb(o_wb),
      .o_wb_records(o_wb_records),
      .o_wb_level(wb_level)
  );

`ifndef SYNTHESIS
  // Each slot holds the settings of the block that reads it, so the engine is
  // never a whole slot count of blocks ahead
  logic [TIME_W-1:0] started_block_r[NUM_INST];
  logic [TIME_W-1:0] slot_block_r[NUM_INST][BLOCK_SLOTS];
  logic [BLOCK_SLOTS-1:0] slot_written_r[NUM_INST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        started_block_r[inst] <= '0;
        slot_written_r[inst]  <= '0;
      end
    end else begin
      for (int inst = 0; inst < NUM_INST; inst++) begin
        if (i_inst_restart[inst]) begin
          started_block_r[inst] <= '0;
          slot_written_r[inst]  <= '0;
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
      start && new_block |-> slot_written_r[head_inst][i_drain.block[BLOCK_SLOT_W-1:0]] &&
      (slot_block_r[head_inst][i_drain.block[BLOCK_SLOT_W-1:0]] == i_drain.block));

  // Stale beats make no record demand
  a_stale_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !i_drain.stale);

  // A DM starts with its first row and part, stale beats pass one by one
  a_drain_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_r == PHASE_IDLE && i_drain_valid && !i_drain.stale |-> i_drain.row == '0 && i_drain.part == '0);

  // A stream end leaves only after every event of the old stream
  a_end_after_events :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> (phase_r == PHASE_IDLE) && !pipe_busy);

  // Drain beats of a DM arrive in row and part order
  a_drain_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_data |-> i_drain.inst == dm_tag_r.inst && i_drain.dm == dm_tag_r.dm);
`endif

endmodule
