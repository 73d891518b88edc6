// Boxcar sums, S/N and running statistics

module cor_boxcar_core
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_drain_valid,
    output logic o_drain_ready,
    input cor_drain_beat_t i_drain,

    input cor_inst_cfg_t i_inst_cfg[NUM_INST],
    input logic [NUM_INST-1:0] i_inst_restart,
    input logic [NUM_INST-1:0] i_block_start,

    // Record beats from the prefetch
    input logic i_rec_valid,
    output logic o_rec_ready,
    input logic [AXI_DATA_W-1:0] i_rec_beat,
    input logic [INST_W-1:0] i_rec_inst,
    input logic [DM_W-1:0] i_rec_dm,
    output logic o_load_ready,
    output logic o_demand_valid,

    // Record held by the loader, and its checkout when a DM uses it
    output logic o_held_valid,
    output logic [INST_W-1:0] o_held_inst,
    output logic [DM_W-1:0] o_held_dm,
    output logic o_take,
    input logic i_table_full,

    // Record write-back
    output logic o_wb_valid,
    input logic i_wb_ready,
    output cor_box_wb_t o_wb,
    output logic [WB_RECORDS_W-1:0] o_wb_records,

    output logic o_event_valid,
    output cor_peak_t o_event
);

  localparam int WB_DEPTH = 20;
  localparam int WB_LEVEL_W = $clog2(WB_DEPTH + 1);
  localparam int X_SUM_W = ACC_W + 4;
  localparam int SQ_W = 2 * ACC_W;
  localparam int SQ_BEAT_W = SQ_W + 4;
  localparam int ROUND_W = ACC_W + 8 + 13;
  localparam int DROP_W = $clog2(ROUND_W);
  localparam logic signed [Y_W-1:0] Y_MAX = {1'b0, {(Y_W - 1) {1'b1}}};
  localparam logic signed [Y_W-1:0] Y_MIN = {1'b1, {(Y_W - 1) {1'b0}}};

  // Loaded record and sequencing
  logic loaded;
  cor_box_stats_t loaded_stats;
  logic use_record;
  logic cancel_record;
  logic [PREFIX_W-1:0] hist_window[HIST_SAMPLES];
  logic [PREFIX_W-1:0] history_end;
  logic signed [MEAN_W-1:0] pair_mean[2];
  logic [VAR_W-1:0] pair_var[2];
  logic [WB_LEVEL_W-1:0] wb_level;
  logic wb_record_done;
  logic [EVENT_LEVEL_W-1:0] event_level;
  logic [NUM_INST-1:0] inst_busy;
  logic [NUM_INST-1:0] snr_busy;
  logic [NUM_INST-1:0] pipe_busy;
  logic end_valid;
  logic [INST_W-1:0] end_inst;
  logic end_taken;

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

  // Record history loader
  cor_boxcar_hist u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .i_rec_valid(i_rec_valid),
      .o_rec_ready(o_rec_ready),
      .i_rec_beat(i_rec_beat),
      .i_rec_inst(i_rec_inst),
      .i_rec_dm(i_rec_dm),
      .o_load_ready(o_load_ready),
      .o_loaded(loaded),
      .o_loaded_inst(o_held_inst),
      .o_loaded_dm(o_held_dm),
      .o_loaded_stats(loaded_stats),
      .i_use(use_record),
      .i_cancel(cancel_record),
      .o_window(hist_window)
  );

  assign o_held_valid = loaded;
  assign o_take = use_record;

  // Drain sequencer and input register
  cor_boxcar_seq #(
      .WB_DEPTH  (WB_DEPTH),
      .WB_LEVEL_W(WB_LEVEL_W)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .i_drain_valid(i_drain_valid),
      .o_drain_ready(o_drain_ready),
      .i_drain(i_drain),
      .i_inst_cfg(i_inst_cfg),
      .i_inst_restart(i_inst_restart),
      .i_block_start(i_block_start),
      .i_loaded(loaded),
      .i_loaded_inst(o_held_inst),
      .i_loaded_dm(o_held_dm),
      .i_loaded_stats(loaded_stats),
      .o_use(use_record),
      .o_cancel(cancel_record),
      .o_demand_valid(o_demand_valid),
      .i_table_full(i_table_full),
      .i_wb_level(wb_level),
      .i_wb_record_done(wb_record_done),
      .i_event_level(event_level),
      .i_dm_out(s8_valid_r && s8_tag_r.last),
      .i_inst_busy(inst_busy),
      .o_end_valid(end_valid),
      .o_end_inst(end_inst),
      .i_end_taken(end_taken),
      .o_in_valid(in_valid_r),
      .o_in_tag(in_tag_r),
      .o_in_x(in_x_r),
      .o_in_mean(in_mean_r),
      .o_pair_mean(pair_mean),
      .o_pair_var(pair_var)
  );

  // Stage 1: subtract the mean, scale, round and saturate
  always_ff @(posedge clk) begin
    logic [DROP_W-1:0] half_bit;
    logic [DROP_W-1:0] drop_bits;
    s1_tag_r <= restart_mark(in_tag_r, i_inst_restart);
    half_bit  = DROP_W'(in_tag_r.shift) + DROP_W'(7);
    drop_bits = DROP_W'(in_tag_r.shift) + DROP_W'(8);
    for (int lane = 0; lane < DRAIN_LANES; lane++) begin
      logic signed [ROUND_W-1:0] centred;
      logic signed [ROUND_W-1:0] scaled;
      centred = (ROUND_W'(in_x_r[lane]) <<< 8) - ROUND_W'(in_mean_r);
      scaled  = (centred + (ROUND_W'(1) <<< half_bit)) >>> drop_bits;
      if (scaled > ROUND_W'(Y_MAX)) begin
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

  // Stage 4: running prefix modulo 2^24 and the sliding window, which a DM's
  // first beat takes from its loaded history
  assign history_end = s3b_tag_r.fresh ? '0 : hist_window[HIST_SAMPLES-1];

  always_ff @(posedge clk) begin
    if (s3b_valid_r) begin
      s4_tag_r <= restart_mark(s3b_tag_r, i_inst_restart);
      s4_x_r   <= s3b_x_r[0] + s3b_x_r[1];
      s4_sq_r  <= s3b_sq_r[0] + s3b_sq_r[1];
      for (int lane = 0; lane < DRAIN_LANES; lane++) begin
        prefix_r[lane] <= (s3b_tag_r.first ? history_end : prefix_r[DRAIN_LANES-1]) +
            PREFIX_W'(s3b_local_r[lane]);
      end
      for (int index = 0; index < HIST_SAMPLES; index++) begin
        if (s3b_tag_r.first) begin
          window_r[index] <= s3b_tag_r.fresh ? '0 : hist_window[index];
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
    first_data = (s4_tag_r.row == '0) && (s4_tag_r.part == '0);
    sum_nxt = (first_data ? '0 : sum_r) + SUM_W'(s4_x_r);
    sq_sum_nxt = (first_data ? '0 : sq_sum_r) + SQ_SUM_W'(s4_sq_r);
  end

  always_ff @(posedge clk) begin
    if (s4_valid_r) begin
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
    if (s7_valid_r) begin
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
      .i_end_valid(end_valid),
      .i_end_inst(end_inst),
      .o_end_taken(end_taken),
      .o_busy(snr_busy),
      .o_event_valid(o_event_valid),
      .o_event(o_event),
      .o_event_level(event_level)
  );

  // Instances with a beat anywhere in the pipeline
  always_comb begin
    pipe_busy = '0;
    if (in_valid_r) pipe_busy[in_tag_r.inst] = 1'b1;
    if (s1_valid_r) pipe_busy[s1_tag_r.inst] = 1'b1;
    if (s2_valid_r) pipe_busy[s2_tag_r.inst] = 1'b1;
    if (s3_valid_r) pipe_busy[s3_tag_r.inst] = 1'b1;
    if (s3b_valid_r) pipe_busy[s3b_tag_r.inst] = 1'b1;
    if (s4_valid_r) pipe_busy[s4_tag_r.inst] = 1'b1;
    if (s5_valid_r) pipe_busy[s5_tag_r.inst] = 1'b1;
    if (s6_valid_r) pipe_busy[s6_tag_r.inst] = 1'b1;
    if (s7_valid_r) pipe_busy[s7_tag_r.inst] = 1'b1;
    if (s8_valid_r) pipe_busy[s8_tag_r.inst] = 1'b1;
  end

  assign inst_busy = pipe_busy | snr_busy;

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
      s8_valid_r  <= s7_valid_r && (s7_tag_r.part == 2'd3);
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
      .i_mean(pair_mean[s4_tag_r.pair]),
      .i_var(pair_var[s4_tag_r.pair]),
      .i_prefix(prefix_r),
      .i_window(window_r),
      .o_wb_valid(o_wb_valid),
      .i_wb_ready(i_wb_ready),
      .o_wb(o_wb),
      .o_wb_records(o_wb_records),
      .o_wb_level(wb_level),
      .o_record_done(wb_record_done)
  );

`ifndef SYNTHESIS
  // A DM's first beat finds its loaded history whole, with no pass of the
  // next record yet written over it
  logic [2:0] copy_wait_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_wait_r <= '0;
    end else if (use_record) begin
      copy_wait_r <= 3'd5;
    end else if (copy_wait_r != '0) begin
      copy_wait_r <= copy_wait_r - 1'b1;
    end
  end

  a_copy_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      s3b_valid_r && s3b_tag_r.first |-> copy_wait_r == 3'd1);
`endif

endmodule
