// Twiddle rotation after a stage pair or the radix-3 stage

module cor_fft_twstage
  import cor_pkg::*;
  import cor_fft_pkg::*;
  import cor_fft_const_pkg::*;
#(
    parameter int PAIR   = 0,
    parameter bit RADIX3 = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input logic i_sof,
    input logic [POS_W-1:0] i_pos,
    input logic [SUB_W-1:0] i_sub,
    input fft_word_t i_data,
    input logic [LOG2N_W-1:0] i_log2n,
    output logic o_valid,
    output logic o_sof,
    output logic [POS_W-1:0] o_pos,
    output logic [SUB_W-1:0] o_sub,
    output fft_word_t o_data,
    output logic o_sat
);

  localparam int LATENCY = 6;
  localparam int INDEX_W = 12;
  localparam int SPAN_LOG2 = 10 - 2 * PAIR;
  localparam bit LAST_PAIR = !RADIX3 && (PAIR == 4);
  localparam logic [POS_W+1:0] SPAN_MASK = (POS_W + 2)'((1 << SPAN_LOG2) - 1);

  // Lane 0 of the last pair needs no index, and lane 2 only its eighth-turn bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FFT_LANES-1:0][INDEX_W-1:0] index;
  logic [FFT_LANES-1:0][INDEX_W-1:0] index_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] sof_r;
  logic [LATENCY-1:0][POS_W-1:0] pos_r;
  logic [LATENCY-1:0][SUB_W-1:0] sub_r;
  logic [LATENCY-1:0] mark_r;
  fft_samples_t data_d1_r;
  fft_samples_t data_d2_r;
  fft_samples_t data_d3_r;
  logic [NUM_POL-1:0][FFT_LANES-1:0] lane_sat;
  fft_samples_t rotated;

  // Find the twiddle exponent of each lane
  always_comb begin
    for (int lane = 0; lane < FFT_LANES; lane++) begin
      logic [  POS_W+1:0] sample;
      logic [INDEX_W-1:0] inner;
      logic [INDEX_W-1:0] exponent;
      sample = {i_pos, 2'(lane)};
      if (RADIX3) begin
        inner = INDEX_W'(sample);
        unique case (i_sub)
          2'd1: exponent = inner;
          2'd2: exponent = inner << 1;
          default: exponent = '0;
        endcase
        index[lane] = exponent << (LOG2N_W'(10) - i_log2n);
      end else begin
        inner = INDEX_W'(sample & SPAN_MASK);
        exponent = '0;
        if (sample[SPAN_LOG2+1]) begin
          exponent = exponent + inner;
        end
        if (sample[SPAN_LOG2]) begin
          exponent = exponent + (inner << 1);
        end
        index[lane] = exponent << (2 * PAIR);
      end
    end
  end

  // Align the data with the twiddle lookup
  always_ff @(posedge clk) begin
    index_r   <= index;
    data_d1_r <= i_data.smp;
    data_d2_r <= data_d1_r;
    data_d3_r <= data_d2_r;
  end

  for (genvar lane = 0; lane < FFT_LANES; lane++) begin : g_lane
    if (LAST_PAIR && lane == 0) begin : g_unit
      cor_iq18_t [NUM_POL-1:0][LATENCY-4:0] hold_r;
      always_ff @(posedge clk) begin
        for (int pol = 0; pol < NUM_POL; pol++) begin
          hold_r[pol] <= {hold_r[pol][LATENCY-5:0], data_d3_r[pol][lane]};
        end
      end
      for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
        assign rotated[pol][lane]  = hold_r[pol][LATENCY-4];
        assign lane_sat[pol][lane] = 1'b0;
      end
    end else if (LAST_PAIR && lane == 2) begin : g_eighth
      logic [1:0] eighths_r;

      always_ff @(posedge clk) begin
        eighths_r <= index_r[lane][INDEX_W-2:INDEX_W-3];
      end

      for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
        logic unused_valid;
        cor_fft_rot8 u_rot8 (
            .clk(clk),
            .rst_n(rst_n),
            .i_valid(valid_r[1]),
            .i_data(data_d2_r[pol][lane]),
            .i_eighths(eighths_r),
            .o_valid(unused_valid),
            .o_data(rotated[pol][lane]),
            .o_sat(lane_sat[pol][lane])
        );
      end
    end else begin : g_general
      logic signed [TW_W-1:0] tw_re;
      logic signed [TW_W-1:0] tw_im;

      cor_fft_twgen #(
          .RADIX3(RADIX3)
      ) u_twgen (
          .clk(clk),
          .rst_n(rst_n),
          .i_index(index_r[lane]),
          .o_re(tw_re),
          .o_im(tw_im)
      );

      for (genvar pol = 0; pol < NUM_POL; pol++) begin : g_pol
        logic unused_valid;
        cor_fft_cmul u_cmul (
            .clk(clk),
            .rst_n(rst_n),
            .i_valid(valid_r[2]),
            .i_data(data_d3_r[pol][lane]),
            .i_tw_re(tw_re),
            .i_tw_im(tw_im),
            .o_valid(unused_valid),
            .o_data(rotated[pol][lane]),
            .o_sat(lane_sat[pol][lane])
        );
      end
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
    pos_r  <= {pos_r[LATENCY-2:0], i_pos};
    sub_r  <= {sub_r[LATENCY-2:0], i_sub};
    mark_r <= {mark_r[LATENCY-2:0], i_data.sat};
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_sof = sof_r[LATENCY-1];
  assign o_pos = pos_r[LATENCY-1];
  assign o_sub = sub_r[LATENCY-1];
  assign o_sat = o_valid && (|lane_sat);
  assign o_data.smp = rotated;
  assign o_data.sat = mark_r[LATENCY-1] | (|lane_sat);

endmodule
