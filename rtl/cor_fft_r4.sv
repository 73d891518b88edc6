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

  typedef logic [$bits(fft_word_t):0] marked_word_t;

  // Pair lanes at a fixed distance, sum to the lower lane
  function automatic marked_word_t butterfly(fft_word_t value, int distance, logic scale);
    fft_word_t result;
    logic saturated;
    logic [FFT_W:0] fit;
    int upper;
    saturated = 1'b0;
    result = value;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        if ((lane & distance) == 0) begin
          upper = lane + distance;
          fit = add_scaled(value.smp[pol][lane].i, value.smp[pol][upper].i, 1'b0, scale);
          result.smp[pol][lane].i = fit[FFT_W-1:0];
          saturated = saturated | fit[FFT_W];
          fit = add_scaled(value.smp[pol][lane].q, value.smp[pol][upper].q, 1'b0, scale);
          result.smp[pol][lane].q = fit[FFT_W-1:0];
          saturated = saturated | fit[FFT_W];
          fit = add_scaled(value.smp[pol][lane].i, value.smp[pol][upper].i, 1'b1, scale);
          result.smp[pol][upper].i = fit[FFT_W-1:0];
          saturated = saturated | fit[FFT_W];
          fit = add_scaled(value.smp[pol][lane].q, value.smp[pol][upper].q, 1'b1, scale);
          result.smp[pol][upper].q = fit[FFT_W-1:0];
          saturated = saturated | fit[FFT_W];
        end
      end
    end
    result.sat = value.sat | saturated;
    return {saturated, result};
  endfunction

  marked_word_t first;
  marked_word_t second;
  fft_word_t first_r;
  logic first_sat_r;
  fft_word_t turned_r;
  logic turned_sat_r;
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] sof_r;
  logic [LATENCY-1:0][POS_W-1:0] pos_r;
  logic [LATENCY-1:0][SUB_W-1:0] sub_r;

  // Run stage 10, span 2
  assign first = butterfly(i_data, 2, i_scale[0]);

  always_ff @(posedge clk) begin
    first_r <= first[$bits(fft_word_t)-1:0];
    first_sat_r <= first[$bits(fft_word_t)];
  end

  // Rotate lane 3 by -j
  always_ff @(posedge clk) begin
    logic [IQ18_W:0] rotated;
    logic saturated;
    turned_r <= first_r;
    saturated = 1'b0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      rotated = rotate_minus_j(first_r.smp[pol][3]);
      turned_r.smp[pol][3] <= rotated[IQ18_W-1:0];
      saturated = saturated | rotated[IQ18_W];
    end
    turned_r.sat <= first_r.sat | saturated;
    turned_sat_r <= saturated;
  end

  // Run stage 11, span 1
  assign second = butterfly(turned_r, 1, i_scale[1]);

  always_ff @(posedge clk) begin
    o_data <= second[$bits(fft_word_t)-1:0];
  end

  // Report saturation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_sat <= '0;
    end else begin
      o_sat[0] <= valid_r[0] && first_sat_r;
      o_sat[1] <= valid_r[1] && (turned_sat_r || second[$bits(fft_word_t)]);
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
