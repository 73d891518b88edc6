// Last two radix-2 stages across the lanes

module cor_fft_r4
  import cor_pkg::*;
  import cor_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input logic i_sof,
    input logic [POS_W-1:0] i_pos,
    input logic [SUB_W-1:0] i_sub,
    input fft_word_t i_data,
    input logic [1:0] i_scale,
    output logic o_valid,
    output logic o_sof,
    output logic [POS_W-1:0] o_pos,
    output logic [SUB_W-1:0] o_sub,
    output fft_word_t o_data,
    output logic [1:0] o_sat
);

  localparam int LATENCY = 3;
  localparam int MID_W = FFT_W + 2;
  localparam int SUM_W = FFT_W + 3;

  // Stage 10 results in units of half an LSB, so that the pair of stages
  // rounds once, with room for the -j negation
  typedef logic signed [MID_W-1:0] mid_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    mid_t q;
    mid_t i;
  } mid_iq_t;

  typedef mid_iq_t [NUM_POL-1:0][FFT_LANES-1:0] mid_samples_t;

  // Keep a stage 10 sum whole when it is halved, or clamp it when it is not
  function automatic logic [MID_W:0] half_units(mid_t total, logic scale);
    logic [FFT_W:0] fit;
    if (scale) begin
      return {1'b0, total};
    end
    fit = clamp(wide_t'(total));
    return {fit[FFT_W], mid_t'(signed'(fit[FFT_W-1:0])) <<< 1};
  endfunction

  // Drop the half-LSB bit and the stage 11 shift, the rounding half being
  // already added, then round half to even and clamp
  function automatic logic [FFT_W:0] final_fit(sum_t total, logic scale);
    wide_t extended;
    logic  tie;
    extended = wide_t'(total);
    tie = scale ? (extended[1:0] == 2'b00) : !extended[0];
    return clamp(round_even_fix(extended >>> (scale ? 2 : 1), tie));
  endfunction

  mid_samples_t first;
  logic first_sat;
  mid_samples_t first_r;
  logic first_sat_r;
  logic first_mark_r;
  mid_samples_t turned_r;
  logic turned_mark_r;
  mid_t round_half;
  fft_word_t second;
  logic second_sat;
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] sof_r;
  logic [LATENCY-1:0][POS_W-1:0] pos_r;
  logic [LATENCY-1:0][SUB_W-1:0] sub_r;

  // Run stage 10, span 2
  always_comb begin
    logic [MID_W:0] part;
    first = '0;
    first_sat = 1'b0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < 2; lane++) begin
        part = half_units(mid_t'(i_data.smp[pol][lane].i) + mid_t'(i_data.smp[pol][lane+2].i),
                          i_scale[0]);
        first[pol][lane].i = part[MID_W-1:0];
        first_sat = first_sat | part[MID_W];
        part = half_units(mid_t'(i_data.smp[pol][lane].q) + mid_t'(i_data.smp[pol][lane+2].q),
                          i_scale[0]);
        first[pol][lane].q = part[MID_W-1:0];
        first_sat = first_sat | part[MID_W];
        part = half_units(mid_t'(i_data.smp[pol][lane].i) - mid_t'(i_data.smp[pol][lane+2].i),
                          i_scale[0]);
        first[pol][lane+2].i = part[MID_W-1:0];
        first_sat = first_sat | part[MID_W];
        part = half_units(mid_t'(i_data.smp[pol][lane].q) - mid_t'(i_data.smp[pol][lane+2].q),
                          i_scale[0]);
        first[pol][lane+2].q = part[MID_W-1:0];
        first_sat = first_sat | part[MID_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    first_r <= first;
    first_sat_r <= first_sat;
    first_mark_r <= i_data.sat | first_sat;
  end

  // Rotate lane 3 by -j and add the rounding half to lanes 0 and 2, which
  // enter both outputs of their stage 11 butterfly with a plus sign
  assign round_half = i_scale[1] ? mid_t'(2) : mid_t'(1);

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      turned_r[pol][0].i <= first_r[pol][0].i + round_half;
      turned_r[pol][0].q <= first_r[pol][0].q + round_half;
      turned_r[pol][1]   <= first_r[pol][1];
      turned_r[pol][2].i <= first_r[pol][2].i + round_half;
      turned_r[pol][2].q <= first_r[pol][2].q + round_half;
      turned_r[pol][3].i <= first_r[pol][3].q;
      turned_r[pol][3].q <= -first_r[pol][3].i;
    end
    turned_mark_r <= first_mark_r;
  end

  // Run stage 11, span 1
  always_comb begin
    logic [FFT_W:0] fit;
    second = '0;
    second_sat = 1'b0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < FFT_LANES; lane += 2) begin
        fit =
            final_fit(sum_t'(turned_r[pol][lane].i) + sum_t'(turned_r[pol][lane+1].i), i_scale[1]);
        second.smp[pol][lane].i = fit[FFT_W-1:0];
        second_sat = second_sat | fit[FFT_W];
        fit =
            final_fit(sum_t'(turned_r[pol][lane].q) + sum_t'(turned_r[pol][lane+1].q), i_scale[1]);
        second.smp[pol][lane].q = fit[FFT_W-1:0];
        second_sat = second_sat | fit[FFT_W];
        fit =
            final_fit(sum_t'(turned_r[pol][lane].i) - sum_t'(turned_r[pol][lane+1].i), i_scale[1]);
        second.smp[pol][lane+1].i = fit[FFT_W-1:0];
        second_sat = second_sat | fit[FFT_W];
        fit =
            final_fit(sum_t'(turned_r[pol][lane].q) - sum_t'(turned_r[pol][lane+1].q), i_scale[1]);
        second.smp[pol][lane+1].q = fit[FFT_W-1:0];
        second_sat = second_sat | fit[FFT_W];
      end
    end
    second.sat = turned_mark_r | second_sat;
  end

  always_ff @(posedge clk) begin
    o_data <= second;
  end

  // Report saturation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_sat <= '0;
    end else begin
      o_sat[0] <= valid_r[0] && first_sat_r;
      o_sat[1] <= valid_r[1] && second_sat;
    end
  end

  // Delay the frame tags by the fixed latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
      sof_r   <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
      sof_r   <= {sof_r[LATENCY-2:0], i_sof};
    end
  end

  always_ff @(posedge clk) begin
    pos_r <= {pos_r[LATENCY-2:0], i_pos};
    sub_r <= {sub_r[LATENCY-2:0], i_sub};
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_sof   = sof_r[LATENCY-1];
  assign o_pos   = pos_r[LATENCY-1];
  assign o_sub   = sub_r[LATENCY-1];

endmodule
