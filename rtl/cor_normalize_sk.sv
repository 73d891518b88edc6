// Spectral kurtosis window sums

module cor_normalize_sk
  import cor_pkg::*;
  import cor_normalize_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_valid,
    input cor_pow_beat_t i_pow,
    input logic i_restart,
    input logic [SK_CODE_W-1:0] i_code,
    input logic [SK_BOUND_W-1:0] i_low,
    input logic [SK_BOUND_W-1:0] i_high,

    // Channel state two clocks after the beat
    input logic [FFT_LANES-1:0] i_live,
    input logic [FFT_LANES-1:0][POW_W-1:0] i_mean,

    // Closed window sums
    output logic o_close_wr_en,
    output logic [STATS_ADDR_W-1:0] o_close_wr_addr,
    output sk_close_t [FFT_LANES-1:0] o_close_wr_data,
    output logic o_close_start,
    output logic [SK_COUNT_W-1:0] o_close_count,
    output logic [CHAN_CNT_W-1:0] o_close_channels,
    output logic [SK_WINDOW_W-1:0] o_close_window,
    output logic [SK_BOUND_W-1:0] o_close_low,
    output logic [SK_BOUND_W-1:0] o_close_high
);

  localparam int STAGES = 7;
  localparam int POS_W = SK_LOG2_MIN + 2;

  typedef struct packed {
    logic [STATS_ADDR_W-1:0] group;
    logic eos;
    logic excise;
    logic first;
    logic last;
  } beat_t;

  logic [POS_W-1:0] position;
  logic [POS_W-1:0] last_position;
  beat_t beat_in;
  logic [STAGES-1:0] valid_r;
  beat_t beat_r[STAGES];
  sk_sums_t [FFT_LANES-1:0] sums_rd;
  sk_sums_t [FFT_LANES-1:0] sums2_r;
  sk_sums_t [FFT_LANES-1:0] sums3_r;
  sk_sums_t [FFT_LANES-1:0] sums4_r;
  logic [FFT_LANES-1:0][POW_W-1:0] x1_r;
  logic [FFT_LANES-1:0][POW_W-1:0] x2_r;
  logic [FFT_LANES-1:0][POW_W-1:0] x3_r;
  logic [FFT_LANES-1:0][POW_W-1:0] level3_r;
  logic [FFT_LANES-1:0][SK_SHIFT_W-1:0] fresh4_r;
  logic [FFT_LANES-1:0][POW_W-1:0] x4_r;
  logic [FFT_LANES-1:0][SK_SHIFT_W-1:0] shift5_r;
  logic [FFT_LANES-1:0][SK_X_W-1:0] x5_r;
  logic [FFT_LANES-1:0][SK_S1_W-1:0] s1_5_r;
  logic [FFT_LANES-1:0][SK_S2_W-1:0] s2_5_r;
  logic [FFT_LANES-1:0][SK_SHIFT_W-1:0] shift6_r;
  logic [FFT_LANES-1:0][SK_S1_W-1:0] s1_6_r;
  logic [FFT_LANES-1:0][2*SK_X_W-1:0] square6_r;
  logic [FFT_LANES-1:0][SK_S2_W-1:0] s2_6_r;
  logic write_en_r;
  logic close_en_r;
  logic close_start_r;
  logic [STATS_ADDR_W-1:0] write_addr_r;
  sk_sums_t [FFT_LANES-1:0] write_data_r;
  logic [SK_COUNT_W-1:0] count_r;
  logic [SK_BOUND_W-1:0] low_r;
  logic [SK_BOUND_W-1:0] high_r;
  logic [SK_WINDOW_W-1:0] window_r;
  logic [SK_COUNT_W-1:0] close_count_r;
  logic [CHAN_CNT_W-1:0] close_channels_r;
  logic [SK_WINDOW_W-1:0] close_window_r;
  logic [SK_BOUND_W-1:0] close_low_r;
  logic [SK_BOUND_W-1:0] close_high_r;

  // Place the sample in its window
  assign position = POS_W'(i_pow.sample & ((TIME_W'(1) << sk_log2(i_code)) - TIME_W'(1)));
  assign last_position = POS_W'((TIME_W'(1) << sk_log2(i_code)) - TIME_W'(1));

  assign beat_in.group = STATS_ADDR_W'(i_pow.chan >> 2);
  assign beat_in.eos = i_pow.eos;
  assign beat_in.excise = i_pow.excise;
  assign beat_in.first = (position == '0);
  assign beat_in.last = (position == last_position);

  // Drop the beats in flight at a restart, so an old window never closes late
  always_ff @(posedge clk) begin
    if (!rst_n || i_restart) begin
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

  // Count the samples of the window and keep its bounds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_r <= '0;
      low_r <= '0;
      high_r <= '0;
      window_r <= '0;
    end else if (i_valid && i_pow.sos) begin
      if (beat_in.first) begin
        count_r <= SK_COUNT_W'(!i_pow.excise);
        low_r <= i_low;
        high_r <= i_high;
        window_r <= SK_WINDOW_W'(i_pow.sample >> sk_log2(i_code));
      end else begin
        count_r <= count_r + SK_COUNT_W'(!i_pow.excise);
      end
    end
  end

  // Read the channel sums
  cor_ram_1r1w #(
      .DEPTH(STATS_DEPTH),
      .WIDTH(FFT_LANES * SK_SUMS_W)
  ) u_sums (
      .clk(clk),
      .i_wr_en(write_en_r),
      .i_wr_addr(write_addr_r),
      .i_wr_data(write_data_r),
      .i_rd_en(i_valid),
      .i_rd_addr(beat_in.group),
      .o_rd_data(sums_rd)
  );

  always_ff @(posedge clk) begin
    x1_r <= i_pow.power;
    x2_r <= x1_r;
    sums2_r <= sums_rd;
  end

  // Choose the level that sets a new window's shift
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      if (i_live[lane]) begin
        level3_r[lane] <= i_mean[lane];
      end else if (beat_r[1].excise) begin
        level3_r[lane] <= '0;
      end else begin
        level3_r[lane] <= x2_r[lane];
      end
    end
    x3_r <= x2_r;
    sums3_r <= sums2_r;
  end

  // Find the shift that leaves 12 bits of the level
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      logic [SK_SHIFT_W-1:0] msb;
      msb = '0;
      for (int bit_index = 1; bit_index < POW_W; bit_index++) begin
        if (level3_r[lane][bit_index]) begin
          msb = SK_SHIFT_W'(bit_index);
        end
      end
      fresh4_r[lane] <= (msb > SK_SHIFT_W'(SK_MEAN_MSB)) ? msb - SK_SHIFT_W'(SK_MEAN_MSB) : '0;
    end
    x4_r <= x3_r;
    sums4_r <= sums3_r;
  end

  // Shift and clip the power, and restart the sums at a window's first sample
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      logic [SK_SHIFT_W-1:0] shift;
      logic [POW_W-1:0] shifted;
      shift   = beat_r[3].first ? fresh4_r[lane] : sums4_r[lane].shift;
      shifted = x4_r[lane] >> shift;
      shift5_r[lane] <= shift;
      x5_r[lane] <= (shifted >> SK_X_W) != '0 ? '1 : SK_X_W'(shifted);
      s1_5_r[lane] <= beat_r[3].first ? '0 : sums4_r[lane].s1;
      s2_5_r[lane] <= beat_r[3].first ? '0 : sums4_r[lane].s2;
    end
  end

  // Square the clipped power
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      square6_r[lane] <= beat_r[4].excise ? '0 : x5_r[lane] * x5_r[lane];
      s1_6_r[lane] <= s1_5_r[lane] + (beat_r[4].excise ? '0 : SK_S1_W'(x5_r[lane]));
    end
    shift6_r <= shift5_r;
    s2_6_r   <= s2_5_r;
  end

  // Add the square and write the sums back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_en_r <= 1'b0;
      close_en_r <= 1'b0;
      close_start_r <= 1'b0;
    end else begin
      write_en_r <= valid_r[5] && !i_restart;
      close_en_r <= valid_r[5] && beat_r[5].last && !i_restart;
      close_start_r <= valid_r[5] && beat_r[5].last && beat_r[5].eos && !i_restart;
    end
  end

  always_ff @(posedge clk) begin
    write_addr_r <= beat_r[5].group;
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      write_data_r[lane].shift <= shift6_r[lane];
      write_data_r[lane].s1 <= s1_6_r[lane];
      write_data_r[lane].s2 <= s2_6_r[lane] + SK_S2_W'(square6_r[lane]);
    end
  end

  // Hand the window to the close test at the last beat of its last sample
  always_ff @(posedge clk) begin
    if (valid_r[0] && beat_r[0].last && beat_r[0].eos) begin
      close_count_r <= count_r;
      close_channels_r <= (CHAN_CNT_W'(beat_r[0].group) + CHAN_CNT_W'(1)) << 2;
      close_window_r <= window_r;
      close_low_r <= low_r;
      close_high_r <= high_r;
    end
  end

  assign o_close_wr_en   = close_en_r;
  assign o_close_wr_addr = write_addr_r;
  for (genvar lane = 0; lane < FFT_LANES; lane++) begin : g_close
    assign o_close_wr_data[lane].s1 = write_data_r[lane].s1;
    assign o_close_wr_data[lane].s2 = write_data_r[lane].s2;
  end
  assign o_close_start = close_start_r;
  assign o_close_count = close_count_r;
  assign o_close_channels = close_channels_r;
  assign o_close_window = close_window_r;
  assign o_close_low = close_low_r;
  assign o_close_high = close_high_r;

`ifndef SYNTHESIS
  // A channel word is written back before its next sample reads it
  a_sums_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_valid |-> !(|(valid_r[STAGES-1:0] & {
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
