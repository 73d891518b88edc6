// Zero-DM mean of each instance sample

module cor_normalize_zero_dm
  import cor_pkg::*;
  import cor_normalize_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic i_enable,
    input logic i_valid,
    input logic [FFT_LANES-1:0][SAMPLE_W-1:0] i_sample,
    input logic [4:0] i_time,
    input logic [STATS_ADDR_W-1:0] i_group,
    input logic i_eos,

    // Means of the tile half being read
    input logic i_read_half,
    output logic signed [TILE_SAMPLES-1:0][ZDM_QUOTIENT_W:0] o_mean
);

  localparam int GROUP_CNT_W = STATS_ADDR_W + 1;
  localparam int SHIFT_W = $clog2(GROUP_CNT_W + 3);
  localparam int NUM_W = ZDM_SUM_W + 1;
  localparam int SCALED_W = ZDM_QUOTIENT_W + ZDM_THIRD_SHIFT;

  logic signed [ZDM_SUM_W-1:0] sum_r;
  logic signed [ZDM_SUM_W-1:0] sum_nxt;
  logic total_valid_r;
  logic signed [ZDM_SUM_W-1:0] total_r;
  logic [GROUP_CNT_W-1:0] groups_r;
  logic [4:0] time1_r;
  logic num_valid_r;
  logic [NUM_W-1:0] num_r;
  logic [SHIFT_W-1:0] shift_r;
  logic third2_r;
  logic negative2_r;
  logic [4:0] time2_r;
  logic quotient_valid_r;
  logic [ZDM_QUOTIENT_W-1:0] ratio_r;
  logic third3_r;
  logic negative3_r;
  logic [4:0] time3_r;
  logic mean_valid_r;
  logic [ZDM_QUOTIENT_W-1:0] magnitude_r;
  logic negative4_r;
  logic [4:0] time4_r;
  logic signed [1:0][TILE_SAMPLES-1:0][ZDM_QUOTIENT_W:0] table_r;

  // Sum the sample over its channels as it enters the corner turn
  always_comb begin
    sum_nxt = (i_group == '0) ? '0 : sum_r;
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      sum_nxt = sum_nxt + ZDM_SUM_W'($signed(i_sample[lane]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_valid_r <= 1'b0;
    end else begin
      total_valid_r <= i_valid && i_eos;
    end
  end

  always_ff @(posedge clk) begin
    if (i_valid) begin
      sum_r <= sum_nxt;
    end
    total_r  <= sum_nxt;
    groups_r <= GROUP_CNT_W'(i_group) + GROUP_CNT_W'(1);
    time1_r  <= i_time;
  end

  // Round half away from zero, 2 |S| + C over 2 C, the power of two first.
  // C is 4 G, and G is a power of two or three times one.
  always_ff @(posedge clk) begin
    logic [SHIFT_W-1:0] zeros;
    logic signed [NUM_W:0] twice;
    logic signed [NUM_W:0] channels;
    zeros = '0;
    for (int bit_index = GROUP_CNT_W - 1; bit_index >= 0; bit_index--) begin
      if (groups_r[bit_index]) begin
        zeros = SHIFT_W'(bit_index);
      end
    end
    twice = (NUM_W + 1)'(total_r) <<< 1;
    channels = (NUM_W + 1)'(groups_r) <<< 2;
    num_r <= total_r[ZDM_SUM_W-1] ? NUM_W'(channels - twice) : NUM_W'(channels + twice);
    shift_r <= zeros + SHIFT_W'(3);
    third2_r <= (groups_r >> zeros) != GROUP_CNT_W'(1);
    negative2_r <= total_r[ZDM_SUM_W-1];
    time2_r <= time1_r;
  end

  always_ff @(posedge clk) begin
    ratio_r <= ZDM_QUOTIENT_W'(num_r >> shift_r);
    third3_r <= third2_r;
    negative3_r <= negative2_r;
    time3_r <= time2_r;
  end

  // Divide by three with the reciprocal
  always_ff @(posedge clk) begin
    logic [SCALED_W-1:0] scaled;
    scaled = SCALED_W'(ratio_r) * SCALED_W'(ZDM_THIRD);
    magnitude_r <= third3_r ? ZDM_QUOTIENT_W'(scaled >> ZDM_THIRD_SHIFT) : ratio_r;
    negative4_r <= negative3_r;
    time4_r <= time3_r;
  end

  // Keep one mean per sample of both tile halves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      num_valid_r <= 1'b0;
      quotient_valid_r <= 1'b0;
      mean_valid_r <= 1'b0;
    end else begin
      num_valid_r <= total_valid_r;
      quotient_valid_r <= num_valid_r;
      mean_valid_r <= quotient_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    if (mean_valid_r) begin
      if (!i_enable) begin
        table_r[time4_r[4]][time4_r[3:0]] <= '0;
      end else if (negative4_r) begin
        table_r[time4_r[4]][time4_r[3:0]] <= -$signed({1'b0, magnitude_r});
      end else begin
        table_r[time4_r[4]][time4_r[3:0]] <= $signed({1'b0, magnitude_r});
      end
    end
  end

  assign o_mean = table_r[i_read_half];

`ifndef SYNTHESIS
  // The instance channel count is a power of two or three times one
  a_channel_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      total_valid_r |-> ((groups_r & (groups_r - 1'b1)) == '0) ||
      ((groups_r % 3 == 0) && (((groups_r / 3) & (groups_r / 3 - 1'b1)) == '0)));

  // The reciprocal of three is exact only below 512
  a_third_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      quotient_valid_r && third3_r |-> ratio_r < ZDM_QUOTIENT_W'(385 + 1));
`endif

endmodule
