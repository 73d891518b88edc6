// Boxcar S/N, threshold and events

module cor_boxcar_snr
  import cor_pkg::*;
  import cor_boxcar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_INST-1:0] i_inst_restart,

    // Largest boxcar sum of every width over a row
    input logic i_valid,
    // The position flags are not needed past the row maxima
    /* verilator lint_off UNUSEDSIGNAL */
    input cor_box_tag_t i_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [PREFIX_W-1:0] i_max[NUM_WIDTHS],
    input logic [ROW_IDX_W-1:0] i_idx[NUM_WIDTHS],

    // Stream end of a restarted instance, taken in a clock with no other event
    input logic i_end_valid,
    input logic [INST_W-1:0] i_end_inst,
    output logic o_end_taken,
    output logic [NUM_INST-1:0] o_busy,

    output logic o_event_valid,
    output cor_peak_t o_event,
    output logic [EVENT_LEVEL_W-1:0] o_event_level
);

  localparam int EVENT_BITS = $bits(cor_peak_t);
  localparam int HALF_W = SCORE_W / 2;
  localparam int PACE_CLOCKS = 4;

  logic s9_valid_r;
  cor_box_tag_t s9_tag_r;
  logic [SCORE_W-1:0] score_r[NUM_WIDTHS];
  logic [ROW_IDX_W-1:0] s9_idx_r[NUM_WIDTHS];
  logic s10_valid_r;
  cor_box_tag_t s10_tag_r;
  logic [SCORE_W-1:0] best_score_r;
  logic [2:0] best_width_r;
  logic [ROW_IDX_W-1:0] best_idx_r;
  logic s11_valid_r;
  cor_box_tag_t s11_tag_r;
  logic [HALF_W+RSQRT_W-1:0] product_lo_r;
  logic [HALF_W+RSQRT_W-1:0] product_hi_r;
  logic s11_positive_r;
  logic [2:0] s11_width_r;
  logic [ROW_IDX_W-1:0] s11_idx_r;
  logic s12_valid_r;
  // The last stage reads only the fields it reports
  /* verilator lint_off UNUSEDSIGNAL */
  cor_box_tag_t s12_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product_r;
  logic s12_positive_r;
  logic [2:0] s12_width_r;
  logic [CAND_TIME_W-1:0] s12_sample_r;
  logic [SNR_W-1:0] snr;
  logic peak_push;
  cor_peak_t peak_event;
  logic dm_end_r;
  logic block_end_r;
  cor_peak_t marker_r;
  logic block_marker_pending_r;
  logic event_push;
  cor_peak_t event_in;
  logic event_ready;
  logic event_fifo_valid;
  logic [EVENT_BITS-1:0] event_fifo_data;
  logic event_pop;
  logic [2:0] pace_r;
  cor_peak_t end_event;


  // Stage 9: scale each width by w^-1/2, with 1/sqrt(2) as signed digits
  always_ff @(posedge clk) begin
    s9_tag_r <= restart_mark(i_tag, i_inst_restart);
    s9_idx_r <= i_idx;
    for (int width = 0; width < NUM_WIDTHS; width++) begin
      logic [SCORE_W-1:0] sum;
      logic [SCORE_W-1:0] digits;
      sum = (i_max[width] > 0) ? SCORE_W'(i_max[width]) : '0;
      if (width % 2 == 0) begin
        digits = sum << 16;
      end else begin
        digits = (sum << 16) - (sum << 14) - (sum << 12) + (sum << 10) + (sum << 8) + (sum << 2) + sum;
      end
      score_r[width] <= digits << (3 - width / 2);
    end
  end

  // Stage 10: best width, the smaller one on a tie
  always_ff @(posedge clk) begin
    logic [SCORE_W-1:0] best;
    logic [2:0] best_width;
    s10_tag_r <= restart_mark(s9_tag_r, i_inst_restart);
    best = score_r[0];
    best_width = '0;
    for (int width = 1; width < NUM_WIDTHS; width++) begin
      if (score_r[width] > best) begin
        best = score_r[width];
        best_width = 3'(width);
      end
    end
    best_score_r <= best;
    best_width_r <= best_width;
    best_idx_r   <= s9_idx_r[best_width];
  end

  // Stages 11 and 12: multiply by rsqrt of the variance in two halves
  always_ff @(posedge clk) begin
    s11_tag_r <= restart_mark(s10_tag_r, i_inst_restart);
    product_lo_r <= (HALF_W + RSQRT_W)'(best_score_r[HALF_W-1:0]) * (HALF_W + RSQRT_W)'(s10_tag_r.rsqrt);
    product_hi_r <= (HALF_W + RSQRT_W)'(best_score_r[SCORE_W-1:HALF_W]) * (HALF_W + RSQRT_W)'(s10_tag_r.rsqrt);
    s11_positive_r <= best_score_r != '0;
    s11_width_r <= best_width_r;
    s11_idx_r <= best_idx_r;
    s12_tag_r <= restart_mark(s11_tag_r, i_inst_restart);
    product_r <= (PRODUCT_W'(product_hi_r) << HALF_W) + PRODUCT_W'(product_lo_r);
    s12_positive_r <= s11_positive_r;
    s12_width_r <= s11_width_r;
    s12_sample_r <= CAND_TIME_W'({s11_tag_r.block, s11_tag_r.row, s11_idx_r}) - CAND_TIME_W'(s11_tag_r.sweep);
  end

  // Stage 13: S/N = product x 2^(shift - 11 - exp), saturating
  always_comb begin
    logic signed [7:0] right;
    logic [PRODUCT_W-1:0] shifted;
    right = 8'(SCORE_SHIFT - SNR_FRAC_BITS) + 8'(s12_tag_r.rsqrt_exp) - 8'(s12_tag_r.shift);
    snr = '0;
    shifted = '0;
    if (right >= 0) begin
      shifted = product_r >> right;
      snr = (shifted > PRODUCT_W'({SNR_W{1'b1}})) ? '1 : SNR_W'(shifted);
    end else if (product_r != '0) begin
      shifted = product_r << (-right);
      snr = ((shifted >> (-right)) != product_r || shifted > PRODUCT_W'({SNR_W{1'b1}})) ? '1 : SNR_W'(shifted);
    end
  end

  assign peak_push = s12_valid_r && (s12_tag_r.part == 2'd3) && s12_tag_r.peak_ok &&
      !s12_tag_r.drop && s12_positive_r && (snr >= s12_tag_r.thresh) && (snr != '0);

  always_comb begin
    peak_event = '0;
    peak_event.kind = EVENT_PEAK;
    peak_event.inst = s12_tag_r.inst;
    peak_event.block = s12_tag_r.block;
    peak_event.dm = s12_tag_r.dm;
    peak_event.sample = s12_sample_r;
    peak_event.width_log2 = s12_width_r;
    peak_event.snr = snr;
    peak_event.sweep = s12_tag_r.sweep;
  end

  // DM and block markers follow the last row's peak one clock apart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dm_end_r <= 1'b0;
      block_end_r <= 1'b0;
      block_marker_pending_r <= 1'b0;
    end else begin
      dm_end_r <= s12_valid_r && s12_tag_r.last && !s12_tag_r.drop;
      block_marker_pending_r <= s12_valid_r && s12_tag_r.last && s12_tag_r.last_of_block && !s12_tag_r.drop;
      block_end_r <= block_marker_pending_r;
    end
  end

  always_ff @(posedge clk) begin
    if (s12_valid_r && s12_tag_r.last) begin
      marker_r <= '0;
      marker_r.kind <= EVENT_DM_END;
      marker_r.inst <= s12_tag_r.inst;
      marker_r.block <= s12_tag_r.block;
      marker_r.dm <= s12_tag_r.dm;
    end else if (dm_end_r) begin
      marker_r.kind <= EVENT_BLOCK_END;
    end
  end

  always_comb begin
    end_event = '0;
    end_event.kind = EVENT_STREAM_END;
    end_event.inst = i_end_inst;
  end

  assign o_end_taken = i_end_valid && !s12_valid_r && !dm_end_r && !block_end_r;
  assign event_push = peak_push || dm_end_r || block_end_r || o_end_taken;
  assign event_in = peak_push ? peak_event : o_end_taken ? end_event : marker_r;

  // Instances with a row or a marker still on its way to the buffer
  always_comb begin
    o_busy = '0;
    if (s9_valid_r) o_busy[s9_tag_r.inst] = 1'b1;
    if (s10_valid_r) o_busy[s10_tag_r.inst] = 1'b1;
    if (s11_valid_r) o_busy[s11_tag_r.inst] = 1'b1;
    if (s12_valid_r) o_busy[s12_tag_r.inst] = 1'b1;
    if (dm_end_r || block_marker_pending_r || block_end_r) o_busy[marker_r.inst] = 1'b1;
  end

  cor_fifo #(
      .WIDTH(EVENT_BITS),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .i_valid(event_push),
      .o_ready(event_ready),
      .i_data(event_in),
      .o_valid(event_fifo_valid),
      .i_ready(event_pop),
      .o_data(event_fifo_data),
      .o_level(o_event_level)
  );

  // Space events at least four clocks apart
  assign event_pop = event_fifo_valid && (pace_r == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pace_r <= '0;
      o_event_valid <= 1'b0;
    end else begin
      o_event_valid <= event_pop;
      if (event_pop) begin
        pace_r <= 3'(PACE_CLOCKS - 1);
      end else if (pace_r != '0) begin
        pace_r <= pace_r - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (event_pop) o_event <= cor_peak_t'(event_fifo_data);
  end

  // Valid bits of the pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s9_valid_r  <= 1'b0;
      s10_valid_r <= 1'b0;
      s11_valid_r <= 1'b0;
      s12_valid_r <= 1'b0;
    end else begin
      s9_valid_r  <= i_valid;
      s10_valid_r <= s9_valid_r;
      s11_valid_r <= s10_valid_r;
      s12_valid_r <= s11_valid_r;
    end
  end

`ifndef SYNTHESIS
  // The event buffer never overflows, because a DM starts only with room for
  // every DM in flight
  a_event_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && event_push |-> event_ready);

  // Peaks and markers never meet in one clock
  a_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {peak_push, dm_end_r, block_end_r, o_end_taken}
  ));

  // A peak's time less its trial's sweep is never negative, because the
  // trial's warm-up covers the sweep
  a_peak_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      peak_push |-> s12_sample_r <= CAND_TIME_W'({s12_tag_r.block, s12_tag_r.row, {ROW_IDX_W{1'b1}}}));

  // Events leave at most one per four clocks
  a_event_pace :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && o_event_valid |=> !o_event_valid [* 3]);
`endif

endmodule
