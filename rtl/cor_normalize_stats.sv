// Normalizer running statistics

module cor_normalize_stats
  import cor_pkg::*;
  import cor_normalize_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_valid,
    // The start-of-sample flag is not needed, the channel index carries the position
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_pow_beat_t i_pow,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LOG2_W-1:0] i_log2,

    output logic o_valid,
    output logic [FFT_LANES-1:0][SAMPLE_W-1:0] o_sample,
    output logic [4:0] o_time,
    output logic [STATS_ADDR_W-1:0] o_group,
    output logic o_eos,

    // Channel state of the beat two clocks after it arrives
    output logic [FFT_LANES-1:0] o_live,
    output logic [FFT_LANES-1:0][POW_W-1:0] o_mean
);

  localparam int STAGES = STATS_STAGES;
  localparam int HALF_W = POW_W / 2;
  localparam int PROD_W = POW_W + RSQRT_W;
  localparam int SHIFT_W = 6;
  localparam int CLAMP_W = SAMPLE_W + 1;
  localparam int ROUND_W = CLAMP_W + 1;
  localparam logic signed [ROUND_W:0] OUT_MAX = (ROUND_W + 1)'(127);
  localparam logic signed [ROUND_W:0] OUT_MIN = -(ROUND_W + 1)'(128);

  // Beat fields carried down the pipeline
  typedef struct packed {
    logic [4:0] time_index;
    logic [STATS_ADDR_W-1:0] group;
    logic eos;
    logic excise;
    logic first;
    logic warm;
    logic [LOG2_W-1:0] log2;
  } beat_t;

  logic [STAGES-1:0] valid_r;
  beat_t beat_r[STAGES];
  beat_t beat_in;

  // Per-channel stage registers
  logic [FFT_LANES-1:0][POW_W-1:0] x1_r;
  logic [FFT_LANES-1:0][POW_W-1:0] x2_r;
  stats_t [FFT_LANES-1:0] stats_rd;
  stats_t [FFT_LANES-1:0] stats2_r;
  logic [FFT_LANES-1:0] live3_r;
  logic [FFT_LANES-1:0] neg3_r;
  logic [FFT_LANES-1:0][POW_W-1:0] mag3_r;
  logic [FFT_LANES-1:0][MEAN_W:0] mean_diff3_r;
  logic [FFT_LANES-1:0][POW_W-1:0] x3_r;
  stats_t [FFT_LANES-1:0] stats3_r;
  logic [FFT_LANES-1:0][2*HALF_W-1:0] high4_r;
  logic [FFT_LANES-1:0][2*HALF_W-1:0] cross4_r;
  logic [FFT_LANES-1:0][2*HALF_W-1:0] low4_r;
  logic [FFT_LANES-1:0][MEAN_W-1:0] mean4_r;
  logic [FFT_LANES-1:0][POW_W-1:0] mag4_r;
  logic [FFT_LANES-1:0][VAR_W-1:0] square5_r;
  logic [FFT_LANES-1:0][POW_W-1:0] mag5_r;
  logic [FFT_LANES-1:0][VAR_W:0] var_diff6_r;
  logic [FFT_LANES-1:0][HALF_W+RSQRT_W-1:0] prod_high6_r;
  logic [FFT_LANES-1:0][HALF_W+RSQRT_W-1:0] prod_low6_r;
  logic [FFT_LANES-1:0][EXP_W-1:0] exponent6_r;
  logic [FFT_LANES-1:0] zero6_r;
  logic [FFT_LANES-1:0][VAR_W-1:0] variance7_r;
  logic [FFT_LANES-1:0][PROD_W-1:0] prod7_r;
  logic [FFT_LANES-1:0][SHIFT_W-1:0] shift7_r;
  logic [FFT_LANES-1:0] zero7_r;
  logic [FFT_LANES-1:0][CLAMP_W-1:0] scaled8_r;
  logic [FFT_LANES-1:0] zero8_r;
  logic [FFT_LANES-1:0][SAMPLE_W-1:0] out9_r;
  logic [FFT_LANES-1:0] neg_r[3:7];
  logic [FFT_LANES-1:0] live_r[4:7];
  logic [FFT_LANES-1:0][MEAN_W-1:0] mean_r[5:7];
  logic [FFT_LANES-1:0][VAR_W-1:0] var_r[4:6];
  logic [FFT_LANES-1:0][POW_W-1:0] x_r[4:7];
  logic [FFT_LANES-1:0][RSQRT_W-1:0] mantissa;
  logic [FFT_LANES-1:0][EXP_W-1:0] exponent;
  logic [FFT_LANES-1:0] var_zero;
  logic write_en_r;
  logic [STATS_ADDR_W-1:0] write_addr_r;
  stats_t [FFT_LANES-1:0] write_data_r;

  // Label the incoming beat
  assign beat_in.time_index = i_pow.sample[4:0];
  assign beat_in.group = STATS_ADDR_W'(i_pow.chan >> 2);
  assign beat_in.eos = i_pow.eos;
  assign beat_in.excise = i_pow.excise;
  assign beat_in.first = (i_pow.sample == '0);
  assign beat_in.warm = (i_pow.sample >> i_log2) == '0;
  assign beat_in.log2 = i_log2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge clk) begin
    beat_r[0] <= beat_in;
    for (int stage = 1; stage < STAGES; stage++) begin
      beat_r[stage] <= beat_r[stage-1];
    end
  end

  // Read the channel state
  cor_ram_1r1w #(
      .DEPTH(STATS_DEPTH),
      .WIDTH(FFT_LANES * STATS_W)
  ) u_state (
      .clk(clk),
      .i_wr_en(write_en_r),
      .i_wr_addr(write_addr_r),
      .i_wr_data(write_data_r),
      .i_rd_en(i_valid),
      .i_rd_addr(beat_in.group),
      .o_rd_data(stats_rd)
  );

  always_ff @(posedge clk) begin
    x1_r <= i_pow.power;
    x2_r <= x1_r;
    stats2_r <= stats_rd;
  end

  // Subtract the old mean
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      logic signed [DIFF_W-1:0] diff;
      diff = DIFF_W'(x2_r[lane]) - DIFF_W'(stats2_r[lane].mean >> MEAN_FRAC);
      live3_r[lane] <= !beat_r[1].first && stats2_r[lane].valid;
      neg3_r[lane] <= diff[DIFF_W-1];
      mag3_r[lane] <= POW_W'(diff[DIFF_W-1] ? -diff : diff);
      mean_diff3_r[lane] <= $signed(
          {1'b0, x2_r[lane], MEAN_FRAC'(0)}
      ) - $signed(
          {1'b0, stats2_r[lane].mean}
      );
      x3_r[lane] <= x2_r[lane];
      stats3_r[lane] <= stats2_r[lane];
    end
  end

  // Reciprocal square root of the old variance, ready three clocks later
  for (genvar lane = 0; lane < FFT_LANES; lane++) begin : g_rsqrt
    cor_normalize_rsqrt u_rsqrt (
        .clk(clk),
        .rst_n(rst_n),
        .i_variance(stats2_r[lane].variance),
        .o_mantissa(mantissa[lane]),
        .o_exponent(exponent[lane]),
        .o_zero(var_zero[lane])
    );
  end

  // Square the difference in 16-bit pieces and move the mean
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      logic [HALF_W-1:0] high;
      logic [HALF_W-1:0] low;
      high = mag3_r[lane][POW_W-1:HALF_W];
      low  = mag3_r[lane][HALF_W-1:0];
      high4_r[lane] <= high * high;
      cross4_r[lane] <= high * low;
      low4_r[lane] <= low * low;
      mean4_r[lane] <= MEAN_W'($signed(
          {1'b0, stats3_r[lane].mean}
      ) + ($signed(
          mean_diff3_r[lane]
      ) >>> beat_r[2].log2));
      mag4_r[lane] <= mag3_r[lane];
    end
    neg_r[3]  <= neg3_r;
    live_r[4] <= live3_r;
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      var_r[4][lane] <= stats3_r[lane].variance;
      x_r[4][lane]   <= x3_r[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      square5_r[lane] <= (VAR_W'(high4_r[lane]) << POW_W) +
          (VAR_W'(cross4_r[lane]) << (HALF_W + 1)) + VAR_W'(low4_r[lane]);
    end
    mag5_r <= mag4_r;
    mean_r[5] <= mean4_r;
    var_r[5] <= var_r[4];
    neg_r[4] <= neg_r[3];
    live_r[5] <= live_r[4];
    x_r[5] <= x_r[4];
  end

  // Scale the difference by the reciprocal deviation
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      var_diff6_r[lane]  <= $signed({1'b0, square5_r[lane]}) - $signed({1'b0, var_r[5][lane]});
      prod_high6_r[lane] <= mag5_r[lane][POW_W-1:HALF_W] * mantissa[lane];
      prod_low6_r[lane]  <= mag5_r[lane][HALF_W-1:0] * mantissa[lane];
    end
    exponent6_r <= exponent;
    zero6_r <= var_zero;
    mean_r[6] <= mean_r[5];
    var_r[6] <= var_r[5];
    neg_r[5] <= neg_r[4];
    live_r[6] <= live_r[5];
    x_r[6] <= x_r[5];
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      variance7_r[lane] <= VAR_W'($signed(
          {1'b0, var_r[6][lane]}
      ) + ($signed(
          var_diff6_r[lane]
      ) >>> beat_r[5].log2));
      prod7_r[lane] <= (PROD_W'(prod_high6_r[lane]) << HALF_W) + PROD_W'(prod_low6_r[lane]);
    end
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      shift7_r[lane] <= SHIFT_W'(OUT_SHIFT - 1) + SHIFT_W'(exponent6_r[lane]);
    end
    zero7_r <= zero6_r;
    mean_r[7] <= mean_r[6];
    neg_r[6] <= neg_r[5];
    live_r[7] <= live_r[6];
    x_r[7] <= x_r[6];
  end

  // Write the new state back. An excised sample leaves it unchanged, except
  // that at t = 0 it clears the valid bit left by an earlier stream.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_en_r <= 1'b0;
    end else begin
      write_en_r <= valid_r[6] && (!beat_r[6].excise || beat_r[6].first);
    end
  end

  always_ff @(posedge clk) begin
    write_addr_r <= beat_r[6].group;
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      write_data_r[lane].valid <= !beat_r[6].excise;
      if (live_r[7][lane]) begin
        write_data_r[lane].mean <= mean_r[7][lane];
        write_data_r[lane].variance <= variance7_r[lane];
      end else begin
        write_data_r[lane].mean <= MEAN_W'(x_r[7][lane]) << MEAN_FRAC;
        write_data_r[lane].variance <= '0;
      end
    end
  end

  // Shift down to one bit above the rounding point. Every value of CLAMP_W
  // bits or more saturates, so wider ones are clamped here and the rounding
  // add of the next clock stays narrow.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      logic [PROD_W-1:0] scaled;
      scaled = prod7_r[lane] >> shift7_r[lane];
      scaled8_r[lane] <= (|scaled[PROD_W-1:CLAMP_W]) ? '1 : scaled[CLAMP_W-1:0];
      zero8_r[lane]   <= zero7_r[lane] || !live_r[7][lane];
    end
    neg_r[7] <= neg_r[6];
  end

  // Round half up, apply the sign and saturate
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      logic [ROUND_W-1:0] rounded;
      logic signed [ROUND_W:0] value;
      rounded = (ROUND_W'(scaled8_r[lane]) + 1'b1) >> 1;
      value   = neg_r[7][lane] ? -$signed({1'b0, rounded}) : $signed({1'b0, rounded});
      if (zero8_r[lane] || beat_r[7].excise || beat_r[7].warm) begin
        out9_r[lane] <= '0;
      end else if (value > OUT_MAX) begin
        out9_r[lane] <= SAMPLE_W'(127);
      end else if (value < OUT_MIN) begin
        out9_r[lane] <= SAMPLE_W'(-128);
      end else begin
        out9_r[lane] <= SAMPLE_W'(value);
      end
    end
  end

  for (genvar lane = 0; lane < FFT_LANES; lane++) begin : g_tap
    assign o_live[lane] = !beat_r[1].first && stats2_r[lane].valid;
    assign o_mean[lane] = POW_W'(stats2_r[lane].mean >> MEAN_FRAC);
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_sample = out9_r;
  assign o_time = beat_r[STAGES-1].time_index;
  assign o_group = beat_r[STAGES-1].group;
  assign o_eos = beat_r[STAGES-1].eos;

`ifndef SYNTHESIS
  // A channel word is written back before its next sample reads it. The write
  // lands at the end of the eighth clock after the read, so a read of the same
  // word in that clock still returns the old state.
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid |-> !(|(valid_r[7:0] & {
    beat_r[7].group == beat_in.group,
    beat_r[6].group == beat_in.group,
    beat_r[5].group == beat_in.group,
    beat_r[4].group == beat_in.group,
    beat_r[3].group == beat_in.group,
    beat_r[2].group == beat_in.group,
    beat_r[1].group == beat_in.group,
    beat_r[0].group == beat_in.group
  })));
`endif

endmodule
