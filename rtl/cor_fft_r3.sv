// Radix-3 decimation-in-frequency stage

module cor_fft_r3
  import cor_pkg::*;
  import cor_fft_pkg::*;
  import cor_fft_const_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_valid,
    input logic i_sof,
    input logic [POS_W-1:0] i_pos,
    input fft_word_t i_data,
    input logic [LOG2N_W-1:0] i_log2n,
    input logic i_radix3,
    input logic [1:0] i_scale,
    output logic o_valid,
    output logic o_sof,
    output logic [POS_W-1:0] o_pos,
    output logic [SUB_W-1:0] o_sub,
    output fft_word_t o_data,
    output logic o_sat
);

  localparam int LATENCY = 5;
  localparam int THIRD_MAX = MAX_CHANNELS / 4 / FFT_LANES;
  localparam int ADDR_W = $clog2(THIRD_MAX);
  localparam int DRAIN_W = ADDR_W + 1;
  localparam int SUM_W = 42;
  localparam int SPLIT = SQRT3_HALF_DIGITS / 2;

  typedef logic signed [FFT_W:0] sum_t;
  typedef logic signed [SUM_W-1:0] long_t;
  typedef struct packed {
    long_t q;
    long_t i;
  } long_iq_t;

  // Multiply by sqrt(3)/2 with shifts and adds, in units of 2^-CONST_FRAC
  function automatic long_t scale_digits(sum_t value, int first, int last);
    long_t total;
    total = '0;
    for (int digit = first; digit < last; digit++) begin
      if (SQRT3_HALF_NEG[digit]) begin
        total = total - (long_t'(value) <<< SQRT3_HALF_SHIFT[digit]);
      end else begin
        total = total + (long_t'(value) <<< SQRT3_HALF_SHIFT[digit]);
      end
    end
    return total;
  endfunction

  logic [1:0] third;
  logic [ADDR_W-1:0] column;
  logic [ADDR_W-1:0] last_column;
  logic butterfly_read;
  logic drain_r;
  logic [DRAIN_W-1:0] drain_count_r;
  logic drain_last;
  logic [ADDR_W-1:0] drain_column;
  logic drain_bank_b;
  logic read_a;
  logic read_b;
  logic [ADDR_W-1:0] read_addr_a;
  logic [ADDR_W-1:0] read_addr_b;
  fft_word_t bank_a_data;
  fft_word_t bank_b_data;

  logic [LATENCY-1:0] in_valid_r;
  logic [LATENCY-1:0][1:0] in_third_r;
  logic [LATENCY-1:0][ADDR_W-1:0] in_column_r;
  fft_word_t [LATENCY-1:0] in_data_r;
  logic write_a;
  logic write_b;
  fft_word_t write_data_a;
  fft_word_t write_data_b;

  logic [LATENCY-1:0] drain_valid_r;
  logic [LATENCY-1:0][DRAIN_W-1:0] drain_pos_r;
  fft_word_t [LATENCY-2:0] drain_data_r;

  cor_iq18_t [NUM_POL-1:0][FFT_LANES-1:0] a_r;
  sum_t [NUM_POL-1:0][FFT_LANES-1:0][1:0] t1_r;
  sum_t [NUM_POL-1:0][FFT_LANES-1:0][1:0] d_r;
  long_iq_t [NUM_POL-1:0][FFT_LANES-1:0] y0_r;
  long_iq_t [NUM_POL-1:0][FFT_LANES-1:0] t2_r;
  long_iq_t [NUM_POL-1:0][FFT_LANES-1:0][1:0] t3_part_r;
  long_t round_half;
  long_iq_t [NUM_POL-1:0][FFT_LANES-1:0] y0_wide_r;
  long_iq_t [NUM_POL-1:0][FFT_LANES-1:0] y1_wide_r;
  long_iq_t [NUM_POL-1:0][FFT_LANES-1:0] y2_wide_r;
  logic [5:0] shift;
  wide_t dropped_mask;
  fft_word_t y0_out;
  fft_word_t y1_out;
  fft_word_t y2_out;
  logic y_sat;
  fft_word_t y0_out_r;
  fft_word_t y1_out_r;
  fft_word_t y2_out_r;
  logic y_sat_r;

  // Locate the beat in its third
  assign third = 2'(i_pos >> (i_log2n - LOG2N_W'(2)));
  assign last_column = ADDR_W'((1 << (i_log2n - LOG2N_W'(2))) - 1);
  assign column = ADDR_W'(i_pos) & last_column;
  assign butterfly_read = i_radix3 && i_valid && (third == 2'd2);

  // Drain y1 then y2 after the last third
  assign drain_column = drain_count_r[ADDR_W-1:0] & last_column;
  assign drain_bank_b = (drain_count_r > DRAIN_W'(last_column));
  assign drain_last = drain_bank_b && (drain_column == last_column);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_r <= 1'b0;
      drain_count_r <= '0;
    end else if (butterfly_read && (column == last_column)) begin
      drain_r <= 1'b1;
      drain_count_r <= '0;
    end else if (drain_r) begin
      drain_r <= !drain_last;
      drain_count_r <= drain_count_r + 1'b1;
    end
  end

  // Read the banks
  assign read_a = butterfly_read || (drain_r && !drain_bank_b);
  assign read_b = butterfly_read || (drain_r && drain_bank_b);
  assign read_addr_a = butterfly_read ? column : drain_column;
  assign read_addr_b = butterfly_read ? column : drain_column;

  // Delay the arriving beats to the write time of the butterfly results. The
  // next frame's first thirds then land only after the drain has read y1 and y2
  // from the same rows.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_r <= '0;
      drain_valid_r <= '0;
    end else begin
      in_valid_r <= {in_valid_r[LATENCY-2:0], i_radix3 && i_valid};
      drain_valid_r <= {drain_valid_r[LATENCY-2:0], drain_r};
    end
  end

  always_ff @(posedge clk) begin
    in_third_r <= {in_third_r[LATENCY-2:0], third};
    in_column_r <= {in_column_r[LATENCY-2:0], column};
    in_data_r <= {in_data_r[LATENCY-2:0], i_data};
    drain_pos_r <= {drain_pos_r[LATENCY-2:0], drain_count_r};
    drain_data_r <= {
      drain_data_r[LATENCY-3:0],
      drain_valid_r[0] && drain_pos_r[0] > DRAIN_W'(last_column) ? bank_b_data : bank_a_data
    };
  end

  // Form the sum and difference of the later thirds
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        a_r[pol][lane] <= bank_a_data.smp[pol][lane];
        t1_r[pol][lane][0] <= sum_t'(bank_b_data.smp[pol][lane].i) + sum_t'(in_data_r[0].smp[pol][lane].i);
        t1_r[pol][lane][1] <= sum_t'(bank_b_data.smp[pol][lane].q) + sum_t'(in_data_r[0].smp[pol][lane].q);
        d_r[pol][lane][0] <= sum_t'(bank_b_data.smp[pol][lane].i) - sum_t'(in_data_r[0].smp[pol][lane].i);
        d_r[pol][lane][1] <= sum_t'(bank_b_data.smp[pol][lane].q) - sum_t'(in_data_r[0].smp[pol][lane].q);
      end
    end
  end

  // Form y0, 2a - t1 and the partial constant products
  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        y0_r[pol][lane].i <= long_t'(a_r[pol][lane].i) + long_t'(t1_r[pol][lane][0]);
        y0_r[pol][lane].q <= long_t'(a_r[pol][lane].q) + long_t'(t1_r[pol][lane][1]);
        t2_r[pol][lane].i <= 2 * long_t'(a_r[pol][lane].i) - long_t'(t1_r[pol][lane][0]);
        t2_r[pol][lane].q <= 2 * long_t'(a_r[pol][lane].q) - long_t'(t1_r[pol][lane][1]);
        t3_part_r[pol][lane][0].i <= scale_digits(d_r[pol][lane][0], 0, SPLIT);
        t3_part_r[pol][lane][1].i <= scale_digits(d_r[pol][lane][0], SPLIT, SQRT3_HALF_DIGITS);
        t3_part_r[pol][lane][0].q <= scale_digits(d_r[pol][lane][1], 0, SPLIT);
        t3_part_r[pol][lane][1].q <= scale_digits(d_r[pol][lane][1], SPLIT, SQRT3_HALF_DIGITS);
      end
    end
  end

  // Form y1 = t2 - j t3 and y2 = t2 + j t3, in units of 2^-CONST_FRAC, with
  // the rounding half already added so that the last step needs no adder
  assign round_half = long_t'(1) <<< (CONST_FRAC - 1 + int'(i_scale));

  always_ff @(posedge clk) begin
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        long_t t3_i;
        long_t t3_q;
        t3_i = t3_part_r[pol][lane][0].i + t3_part_r[pol][lane][1].i;
        t3_q = t3_part_r[pol][lane][0].q + t3_part_r[pol][lane][1].q;
        y0_wide_r[pol][lane].i <= (y0_r[pol][lane].i <<< CONST_FRAC) + round_half;
        y0_wide_r[pol][lane].q <= (y0_r[pol][lane].q <<< CONST_FRAC) + round_half;
        y1_wide_r[pol][lane].i <= (t2_r[pol][lane].i <<< (CONST_FRAC - 1)) + t3_q + round_half;
        y1_wide_r[pol][lane].q <= (t2_r[pol][lane].q <<< (CONST_FRAC - 1)) - t3_i + round_half;
        y2_wide_r[pol][lane].i <= (t2_r[pol][lane].i <<< (CONST_FRAC - 1)) - t3_q + round_half;
        y2_wide_r[pol][lane].q <= (t2_r[pol][lane].q <<< (CONST_FRAC - 1)) + t3_i + round_half;
      end
    end
  end

  // Scale, round half to even and clamp
  assign shift = 6'(CONST_FRAC) + 6'(i_scale);
  assign dropped_mask = (wide_t'(1) <<< shift) - wide_t'(1);

  function automatic logic [FFT_W:0] fit_part(long_t value, logic [5:0] amount, wide_t mask);
    wide_t extended;
    extended = wide_t'(value);
    return clamp(round_even_fix(extended >>> amount, (extended & mask) == '0));
  endfunction

  always_comb begin
    logic [FFT_W:0] fit;
    y_sat = 1'b0;
    for (int pol = 0; pol < NUM_POL; pol++) begin
      for (int lane = 0; lane < FFT_LANES; lane++) begin
        fit = fit_part(y0_wide_r[pol][lane].i, shift, dropped_mask);
        y0_out.smp[pol][lane].i = fit[FFT_W-1:0];
        y_sat = y_sat | fit[FFT_W];
        fit = fit_part(y0_wide_r[pol][lane].q, shift, dropped_mask);
        y0_out.smp[pol][lane].q = fit[FFT_W-1:0];
        y_sat = y_sat | fit[FFT_W];
        fit = fit_part(y1_wide_r[pol][lane].i, shift, dropped_mask);
        y1_out.smp[pol][lane].i = fit[FFT_W-1:0];
        y_sat = y_sat | fit[FFT_W];
        fit = fit_part(y1_wide_r[pol][lane].q, shift, dropped_mask);
        y1_out.smp[pol][lane].q = fit[FFT_W-1:0];
        y_sat = y_sat | fit[FFT_W];
        fit = fit_part(y2_wide_r[pol][lane].i, shift, dropped_mask);
        y2_out.smp[pol][lane].i = fit[FFT_W-1:0];
        y_sat = y_sat | fit[FFT_W];
        fit = fit_part(y2_wide_r[pol][lane].q, shift, dropped_mask);
        y2_out.smp[pol][lane].q = fit[FFT_W-1:0];
        y_sat = y_sat | fit[FFT_W];
      end
    end
    y0_out.sat = y_sat;
    y1_out.sat = y_sat;
    y2_out.sat = y_sat;
  end

  always_ff @(posedge clk) begin
    y0_out_r <= y0_out;
    y1_out_r <= y1_out;
    y2_out_r <= y2_out;
    y_sat_r  <= y_sat;
  end

  // Write thirds 0 and 1, then y1 and y2 in their place
  always_comb begin
    logic butterfly_write;
    butterfly_write = in_valid_r[LATENCY-1] && (in_third_r[LATENCY-1] == 2'd2);
    write_a = in_valid_r[LATENCY-1] && (in_third_r[LATENCY-1] == 2'd0 || butterfly_write);
    write_b = in_valid_r[LATENCY-1] && (in_third_r[LATENCY-1] == 2'd1 || butterfly_write);
    write_data_a = butterfly_write ? y1_out_r : in_data_r[LATENCY-1];
    write_data_b = butterfly_write ? y2_out_r : in_data_r[LATENCY-1];
  end

  cor_ram_1r1w #(
      .DEPTH(THIRD_MAX),
      .WIDTH(WORD_W)
  ) u_bank_a (
      .clk(clk),
      .i_wr_en(write_a),
      .i_wr_addr(in_column_r[LATENCY-1]),
      .i_wr_data(write_data_a),
      .i_rd_en(read_a),
      .i_rd_addr(read_addr_a),
      .o_rd_data(bank_a_data)
  );

  cor_ram_1r1w #(
      .DEPTH(THIRD_MAX),
      .WIDTH(WORD_W)
  ) u_bank_b (
      .clk(clk),
      .i_wr_en(write_b),
      .i_wr_addr(in_column_r[LATENCY-1]),
      .i_wr_data(write_data_b),
      .i_rd_en(read_b),
      .i_rd_addr(read_addr_b),
      .o_rd_data(bank_b_data)
  );

  // Output y0 as it is formed, then the drained y1 and y2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
      o_sof   <= 1'b0;
      o_sat   <= 1'b0;
    end else if (!i_radix3) begin
      o_valid <= i_valid;
      o_sof   <= i_sof;
      o_sat   <= 1'b0;
    end else begin
      o_valid <= (in_valid_r[LATENCY-1] && in_third_r[LATENCY-1] == 2'd2) || drain_valid_r[LATENCY-1];
      o_sof <= (in_valid_r[LATENCY-1] && in_third_r[LATENCY-1] == 2'd2 && in_column_r[LATENCY-1] == '0)
          || (drain_valid_r[LATENCY-1] && (drain_pos_r[LATENCY-1][ADDR_W-1:0] & last_column) == '0);
      o_sat <= in_valid_r[LATENCY-1] && in_third_r[LATENCY-1] == 2'd2 && y_sat_r;
    end
  end

  always_ff @(posedge clk) begin
    if (!i_radix3) begin
      o_pos  <= i_pos;
      o_sub  <= '0;
      o_data <= i_data;
    end else if (in_third_r[LATENCY-1] == 2'd2 && in_valid_r[LATENCY-1]) begin
      o_pos  <= POS_W'(in_column_r[LATENCY-1]);
      o_sub  <= 2'd0;
      o_data <= y0_out_r;
    end else begin
      o_pos  <= POS_W'(drain_pos_r[LATENCY-1][ADDR_W-1:0] & last_column);
      o_sub  <= (drain_pos_r[LATENCY-1] > DRAIN_W'(last_column)) ? 2'd2 : 2'd1;
      o_data <= drain_data_r[LATENCY-2];
    end
  end

`ifndef SYNTHESIS
  // Keep the drain apart from the next frame's butterfly reads
  a_no_read_clash :
  assert property (@(posedge clk) disable iff (!rst_n) !(butterfly_read && drain_r));

`endif

endmodule
