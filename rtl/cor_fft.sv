// Channelizer FFT

module cor_fft
  import cor_pkg::*;
  import cor_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input cor_lane_beat_t i_beat,
    input logic [FFT_SCALE_W-1:0] i_scale,
    output logic o_valid,
    output cor_lane_beat_t o_beat,
    output logic [NUM_SAT_STAGES-1:0] o_sat_stage,
    output logic o_idle
);

  localparam int PAIRS = R2_DELAY_STAGES / 2;
  localparam int INSIDE_W = 4;
  localparam int META_DEPTH = 4;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [EPOCH_W-1:0] epoch;
    cor_mode_e mode;
    cor_frame_flags_t flags;
  } meta_t;

  localparam int META_W = $bits(meta_t);

  logic [$clog2(META_DEPTH + 1)-1:0] unused_meta_level;
  cor_mode_e mode_r;
  logic [LOG2N_W-1:0] log2n_r;
  logic radix3_r;
  logic [POS_W-1:0] in_pos_r;
  logic [POS_W-1:0] in_pos;
  meta_t in_meta_r;
  meta_t in_meta;
  logic meta_push;
  logic meta_ready;
  logic meta_valid;
  meta_t meta_head;
  logic [INSIDE_W-1:0] inside_r;
  meta_t [1:0] buf_meta_r;

  logic in_valid_r;
  logic in_sof_r;
  logic [POS_W-1:0] in_at_r;
  fft_word_t in_word_r;

  logic r3_valid;
  logic r3_sof;
  logic [POS_W-1:0] r3_pos;
  logic [SUB_W-1:0] r3_sub;
  fft_word_t r3_data;
  logic r3_sat;
  logic tw3_valid;
  logic tw3_sof;
  logic [POS_W-1:0] tw3_pos;
  fft_word_t tw3_data;
  logic tw3_sat;

  logic [PAIRS:0] stage_valid;
  logic [PAIRS:0] stage_sof;
  logic [PAIRS:0][POS_W-1:0] stage_pos;
  fft_word_t [PAIRS:0] stage_data;
  logic [R2_DELAY_STAGES-1:0] sdf_sat;
  logic [PAIRS-1:0] tw_sat;
  logic [1:0] r4_sat;

  logic r4_valid;
  logic r4_sof;
  logic [POS_W-1:0] r4_pos;
  fft_word_t r4_data;

  logic done;
  logic done_buf;
  logic done_sat;
  logic out_valid;
  logic out_sof;
  logic out_eof;
  logic out_buf;
  fft_samples_t out_samples;
  logic [NUM_SAT_STAGES-1:0] sat_stage;

  // Take the size of the frames inside at each frame start, decoded ahead so
  // that the stages see registered size controls
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_r   <= MODE_256;
      log2n_r  <= mode_log2(MODE_256);
      radix3_r <= 1'b0;
    end else if (i_valid && i_beat.sof) begin
      mode_r   <= i_beat.mode;
      log2n_r  <= mode_log2(i_beat.mode);
      radix3_r <= mode_radix3(i_beat.mode);
    end
  end

  // Count input beats and gather frame tags
  assign in_pos = i_beat.sof ? '0 : in_pos_r;

  always_comb begin
    in_meta = in_meta_r;
    if (i_beat.sof) begin
      in_meta.frame = i_beat.frame;
      in_meta.epoch = i_beat.epoch;
      in_meta.mode  = i_beat.mode;
      in_meta.flags = i_beat.flags;
    end else begin
      in_meta.flags = in_meta_r.flags | i_beat.flags;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_pos_r  <= '0;
      in_meta_r <= '0;
    end else if (i_valid) begin
      in_pos_r  <= in_pos + 1'b1;
      in_meta_r <= in_meta;
    end
  end

  assign meta_push = i_valid && i_beat.eof;

  cor_fifo #(
      .WIDTH(META_W),
      .DEPTH(META_DEPTH)
  ) u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(meta_push),
      .o_ready(meta_ready),
      .i_data(in_meta),
      .o_valid(meta_valid),
      .i_ready(done),
      .o_data(meta_head),
      .o_level(unused_meta_level)
  );

  // Register the input lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_r <= 1'b0;
      in_sof_r   <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_sof_r   <= i_valid && i_beat.sof;
    end
  end

  always_ff @(posedge clk) begin
    in_at_r <= in_pos;
    in_word_r.smp[0] <= i_beat.x;
    in_word_r.smp[1] <= i_beat.y;
    in_word_r.sat <= 1'b0;
  end

  // Apply the radix-3 stage and its twiddles
  cor_fft_r3 u_r3 (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(in_valid_r),
      .i_sof(in_sof_r),
      .i_pos(in_at_r),
      .i_data(in_word_r),
      .i_log2n(log2n_r),
      .i_radix3(radix3_r),
      .i_scale(i_scale[1:0]),
      .o_valid(r3_valid),
      .o_sof(r3_sof),
      .o_pos(r3_pos),
      .o_sub(r3_sub),
      .o_data(r3_data),
      .o_sat(r3_sat)
  );

  logic [SUB_W-1:0] unused_tw3_sub;

  cor_fft_twstage #(
      .PAIR  (0),
      .RADIX3(1'b1)
  ) u_tw3 (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(r3_valid),
      .i_sof(r3_sof),
      .i_pos(r3_pos),
      .i_sub(r3_sub),
      .i_data(r3_data),
      .i_log2n(log2n_r),
      .o_valid(tw3_valid),
      .o_sof(tw3_sof),
      .o_pos(tw3_pos),
      .o_sub(unused_tw3_sub),
      .o_data(tw3_data),
      .o_sat(tw3_sat)
  );

  assign stage_valid[0] = tw3_valid;
  assign stage_sof[0]   = tw3_sof;
  assign stage_pos[0]   = tw3_pos;
  assign stage_data[0]  = tw3_data;

  // Run the radix-2 delay stages in pairs, each pair followed by its twiddles
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    logic mid_valid;
    logic mid_sof;
    logic [POS_W-1:0] mid_pos;
    fft_word_t mid_data;
    logic odd_valid;
    logic odd_sof;
    logic [POS_W-1:0] odd_pos;
    fft_word_t odd_data;
    logic [SUB_W-1:0] unused_sub;

    cor_fft_sdf #(
        .STAGE(2 * pair)
    ) u_even (
        .clk(clk),
        .rst_n(rst_n),
        .i_valid(stage_valid[pair]),
        .i_sof(stage_sof[pair]),
        .i_pos(stage_pos[pair]),
        .i_data(stage_data[pair]),
        .i_log2n(log2n_r),
        .i_scale(i_scale[2+2*pair]),
        .o_valid(mid_valid),
        .o_sof(mid_sof),
        .o_pos(mid_pos),
        .o_data(mid_data),
        .o_sat(sdf_sat[2*pair])
    );

    cor_fft_sdf #(
        .STAGE(2 * pair + 1)
    ) u_odd (
        .clk(clk),
        .rst_n(rst_n),
        .i_valid(mid_valid),
        .i_sof(mid_sof),
        .i_pos(mid_pos),
        .i_data(mid_data),
        .i_log2n(log2n_r),
        .i_scale(i_scale[3+2*pair]),
        .o_valid(odd_valid),
        .o_sof(odd_sof),
        .o_pos(odd_pos),
        .o_data(odd_data),
        .o_sat(sdf_sat[2*pair+1])
    );

    cor_fft_twstage #(
        .PAIR  (pair),
        .RADIX3(1'b0)
    ) u_twiddle (
        .clk(clk),
        .rst_n(rst_n),
        .i_valid(odd_valid),
        .i_sof(odd_sof),
        .i_pos(odd_pos),
        .i_sub('0),
        .i_data(odd_data),
        .i_log2n(log2n_r),
        .o_valid(stage_valid[pair+1]),
        .o_sof(stage_sof[pair+1]),
        .o_pos(stage_pos[pair+1]),
        .o_sub(unused_sub),
        .o_data(stage_data[pair+1]),
        .o_sat(tw_sat[pair])
    );
  end

  // Finish with the two stages across the lanes
  logic [SUB_W-1:0] unused_r4_sub;

  cor_fft_r4 u_r4 (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(stage_valid[PAIRS]),
      .i_sof(stage_sof[PAIRS]),
      .i_pos(stage_pos[PAIRS]),
      .i_sub('0),
      .i_data(stage_data[PAIRS]),
      .i_scale(i_scale[FFT_SCALE_W-1:FFT_SCALE_W-2]),
      .o_valid(r4_valid),
      .o_sof(r4_sof),
      .o_pos(r4_pos),
      .o_sub(unused_r4_sub),
      .o_data(r4_data),
      .o_sat(r4_sat)
  );

  // Reorder to natural channel order
  cor_fft_reorder u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(r4_valid),
      .i_sof(r4_sof),
      .i_pos(r4_pos),
      .i_data(r4_data),
      .i_log2n(log2n_r),
      .i_radix3(radix3_r),
      .o_done(done),
      .o_done_buf(done_buf),
      .o_done_sat(done_sat),
      .o_valid(out_valid),
      .o_sof(out_sof),
      .o_eof(out_eof),
      .o_buf(out_buf),
      .o_samples(out_samples)
  );

  // Keep the tags of each reorder buffer
  always_ff @(posedge clk) begin
    if (done) begin
      buf_meta_r[done_buf] <= meta_head;
      buf_meta_r[done_buf].flags.fft_sat <= meta_head.flags.fft_sat | done_sat;
    end
  end

  always_comb begin
    meta_t meta;
    meta = buf_meta_r[out_buf];
    o_valid = out_valid;
    o_beat.x = out_samples[0];
    o_beat.y = out_samples[1];
    o_beat.sof = out_sof;
    o_beat.eof = out_eof;
    o_beat.frame = meta.frame;
    o_beat.epoch = meta.epoch;
    o_beat.mode = meta.mode;
    o_beat.flags = meta.flags;
  end

  // Collect stage saturation pulses
  always_comb begin
    sat_stage = '0;
    sat_stage[0] = r3_sat || tw3_sat;
    for (int stage = 0; stage < R2_DELAY_STAGES; stage++) begin
      sat_stage[1+stage] = sdf_sat[stage];
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      sat_stage[2+2*pair] = sat_stage[2+2*pair] || tw_sat[pair];
    end
    sat_stage[1+R2_DELAY_STAGES] = r4_sat[0];
    sat_stage[2+R2_DELAY_STAGES] = r4_sat[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_sat_stage <= '0;
    end else begin
      o_sat_stage <= sat_stage;
    end
  end

  // Count frames inside
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inside_r <= '0;
    end else begin
      inside_r <= inside_r + INSIDE_W'(i_valid && i_beat.sof) - INSIDE_W'(out_valid && out_eof);
    end
  end

  assign o_idle = (inside_r == '0);

`ifndef SYNTHESIS
  // Check input framing on the registered beat
  logic [POS_W-1:0] in_last;
  logic in_eof_r;
  logic [POS_W-1:0] in_last_r;
  logic expect_sof_r;
  logic mode_switch_r;
  logic idle_r;

  assign in_last = POS_W'((mode_channels(i_beat.sof ? i_beat.mode : mode_r) >> 2) - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_eof_r <= 1'b0;
      in_last_r <= '0;
      expect_sof_r <= 1'b1;
      mode_switch_r <= 1'b0;
      idle_r <= 1'b1;
    end else begin
      in_eof_r  <= i_valid && i_beat.eof;
      in_last_r <= in_last;
      if (in_valid_r) begin
        expect_sof_r <= in_eof_r;
      end
      mode_switch_r <= i_valid && i_beat.sof && (i_beat.mode != mode_r);
      idle_r <= o_idle;
    end
  end

  // Require whole frames of their mode's length
  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_r |-> in_eof_r == (in_at_r == in_last_r));

  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_r |-> in_sof_r == expect_sof_r);

  a_frame_whole :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && in_valid_r && !in_eof_r |=> in_valid_r);

  // Change the size only with the FFT empty
  a_mode_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mode_switch_r |-> idle_r);

  // Find the frame tags when a frame completes
  a_meta_push :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && meta_push |-> meta_ready);

  a_meta_pop :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> meta_valid);

  a_out_counted :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_eof |-> inside_r != '0);

  a_inside_bound :
  assert property (@(posedge clk) disable iff (!rst_n) inside_r != '1);
`endif

endmodule
