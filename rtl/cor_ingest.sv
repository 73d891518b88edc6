// Sample ingest and hop packing

module cor_ingest
  import cor_pkg::*;
#(
    parameter cor_mode_e RESET_MODE = MODE_4096
) (
    input logic clk,
    input logic rst_n,

    // ADC beats
    input logic i_adc_x_valid,
    input logic [ADC_DATA_W-1:0] i_adc_x_data,
    input logic [ADC_COUNT_W-1:0] i_adc_x_count,
    input logic i_adc_y_valid,
    input logic [ADC_DATA_W-1:0] i_adc_y_data,
    input logic [ADC_COUNT_W-1:0] i_adc_y_count,

    // Mode switch
    input logic i_switch_req,
    input cor_mode_e i_switch_mode,
    output logic o_switch_ack,

    // History words
    output logic o_word_valid,
    output cor_hop_word_t o_word,
    output logic o_word_row_gap,

    // Events
    output logic o_gap_event,
    output logic [ADC_COUNT_W-1:0] o_gap_exp,
    output logic [ADC_COUNT_W-1:0] o_gap_seen,
    output logic o_onepol_event
);

  localparam int BEAT_W = $clog2(MAX_CHANNELS / FFT_LANES);
  localparam int PHASE_W = 2;
  localparam int CARRY_SAMPLES = ADC_SAMPLES;

  typedef cor_iq8_t [ADC_SAMPLES-1:0] beat_samples_t;
  typedef cor_iq8_t [CARRY_SAMPLES-1:0] carry_t;
  typedef cor_iq8_t [HIST_WORD_SAMPLES-1:0] word_samples_t;

  // Registered inputs
  logic x_valid_r;
  logic y_valid_r;
  beat_samples_t x_data_r;
  beat_samples_t y_data_r;
  logic [ADC_COUNT_W-1:0] x_count_r;
  logic [ADC_COUNT_W-1:0] y_count_r;

  // Count check state
  logic started_r;
  logic broken_r;
  logic [ADC_COUNT_W-1:0] expect_r;

  // Hop position state
  cor_mode_e mode_r;
  cor_mode_e mode_nxt;
  logic mode_any_r;
  logic first_row_r;
  logic [BEAT_W-1:0] beat_r;
  logic [HOP_WORD_W-1:0] word_r;
  logic gap_pend_r;
  logic row_gap_pend_r;
  carry_t x_carry_r;
  carry_t y_carry_r;

  logic accept;
  logic onepol;
  logic count_ok;
  logic gap;
  logic switch_now;
  logic switch_at_end;
  logic row_end;
  logic [BEAT_W-1:0] last_beat;
  logic [CHAN_CNT_W-1:0] chan_nxt;
  logic [PHASE_W-1:0] phase;
  logic word_out;
  word_samples_t x_word;
  word_samples_t y_word;
  carry_t x_carry_nxt;
  carry_t y_carry_nxt;
  logic word_gap;

  // Register the ADC ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_valid_r <= 1'b0;
      y_valid_r <= 1'b0;
    end else begin
      x_valid_r <= i_adc_x_valid;
      y_valid_r <= i_adc_y_valid;
    end
  end

  always_ff @(posedge clk) begin
    x_data_r  <= i_adc_x_data;
    y_data_r  <= i_adc_y_data;
    x_count_r <= i_adc_x_count;
    y_count_r <= i_adc_y_count;
  end

  // Classify the beat
  assign accept = x_valid_r & y_valid_r;
  assign onepol = x_valid_r ^ y_valid_r;
  assign count_ok = (x_count_r == expect_r) && (y_count_r == expect_r);
  assign gap = accept & started_r & (broken_r | !count_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_r <= 1'b0;
      broken_r  <= 1'b0;
    end else if (accept) begin
      started_r <= 1'b1;
      broken_r  <= 1'b0;
    end else if (onepol) begin
      broken_r <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      expect_r <= x_count_r + ADC_COUNT_W'(ADC_SAMPLES);
    end
  end

  // Switch at once when the mode has no sample, else after the row's last beat.
  // A request seen together with the ack is ignored, because the filter drops
  // it one clock later.
  assign switch_now = i_switch_req & !o_switch_ack & !mode_any_r;
  assign mode_nxt = switch_now ? i_switch_mode : mode_r;
  assign chan_nxt = mode_channels(mode_nxt);
  assign last_beat = BEAT_W'((chan_nxt >> 2) - 1'b1);
  assign row_end = accept && (beat_r == last_beat);
  assign switch_at_end = i_switch_req & !o_switch_ack & mode_any_r & row_end;
  assign phase = beat_r[PHASE_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_r <= RESET_MODE;
      mode_any_r <= 1'b0;
      first_row_r <= 1'b1;
      beat_r <= '0;
      word_r <= '0;
      gap_pend_r <= 1'b0;
      row_gap_pend_r <= 1'b0;
    end else begin
      if (switch_at_end) begin
        mode_r <= i_switch_mode;
        mode_any_r <= 1'b0;
        first_row_r <= 1'b1;
      end else begin
        mode_r <= mode_nxt;
        if (accept) begin
          mode_any_r <= 1'b1;
        end
        if (row_end) begin
          first_row_r <= 1'b0;
        end
      end

      if (accept) begin
        beat_r <= row_end ? '0 : beat_r + 1'b1;
        if (word_out) begin
          word_r <= row_end ? '0 : word_r + 1'b1;
        end
        gap_pend_r <= gap && (phase == 2'd0) && (beat_r != '0);
        row_gap_pend_r <= gap && (beat_r == '0);
      end
    end
  end

  // Pack three samples per beat into four-sample words
  always_comb begin
    x_word = '0;
    y_word = '0;
    x_carry_nxt = x_carry_r;
    y_carry_nxt = y_carry_r;
    word_out = 1'b0;
    word_gap = 1'b0;
    unique case (phase)
      2'd0: begin
        x_carry_nxt = x_data_r;
        y_carry_nxt = y_data_r;
      end
      2'd1: begin
        x_word = {x_data_r[0], x_carry_r[2], x_carry_r[1], x_carry_r[0]};
        y_word = {y_data_r[0], y_carry_r[2], y_carry_r[1], y_carry_r[0]};
        x_carry_nxt[0] = x_data_r[1];
        x_carry_nxt[1] = x_data_r[2];
        y_carry_nxt[0] = y_data_r[1];
        y_carry_nxt[1] = y_data_r[2];
        word_out = 1'b1;
        word_gap = gap | gap_pend_r;
      end
      2'd2: begin
        x_word = {x_data_r[1], x_data_r[0], x_carry_r[1], x_carry_r[0]};
        y_word = {y_data_r[1], y_data_r[0], y_carry_r[1], y_carry_r[0]};
        x_carry_nxt[0] = x_data_r[2];
        y_carry_nxt[0] = y_data_r[2];
        word_out = 1'b1;
        word_gap = gap;
      end
      default: begin
        x_word   = {x_data_r[2], x_data_r[1], x_data_r[0], x_carry_r[0]};
        y_word   = {y_data_r[2], y_data_r[1], y_data_r[0], y_carry_r[0]};
        word_out = 1'b1;
        word_gap = gap;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      x_carry_r <= x_carry_nxt;
      y_carry_r <= y_carry_nxt;
    end
  end

  // Word and event outputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_word_valid <= 1'b0;
      o_switch_ack <= 1'b0;
      o_gap_event <= 1'b0;
      o_onepol_event <= 1'b0;
    end else begin
      o_word_valid <= accept & word_out;
      o_switch_ack <= switch_now | switch_at_end;
      o_gap_event <= gap;
      o_onepol_event <= onepol;
    end
  end

  always_ff @(posedge clk) begin
    o_word.x <= x_word;
    o_word.y <= y_word;
    o_word.word <= word_r;
    o_word.hop_last <= row_end;
    o_word.mode_start <= first_row_r && (word_r == '0);
    o_word.gap <= word_gap;
    o_word_row_gap <= row_gap_pend_r && (phase == 2'd1);
    o_gap_exp <= expect_r;
    o_gap_seen <= x_count_r;
  end


`ifndef SYNTHESIS
  logic [CHAN_CNT_W-1:0] chan_now;
  logic [HOP_WORD_W-1:0] unit_now;
  logic [HOP_WORD_W-1:0] hop_words_now;

  assign chan_now = mode_channels(mode_r);
  assign unit_now = HOP_WORD_W'(chan_now >> 4);
  assign hop_words_now = (unit_now << 1) + unit_now;

  // Rows hold whole four-beat groups
  assert property (@(posedge clk) disable iff (!rst_n) row_end |-> (phase == 2'd3));

  // A switch acknowledges a pending request only
  assert property (@(posedge clk) disable iff (!rst_n) (switch_now | switch_at_end) |-> i_switch_req);

  // Words stay inside the hop row
  assert property (@(posedge clk) disable iff (!rst_n)
      o_word_valid |-> (o_word.word < hop_words_now)
                       || o_switch_ack);

  // A mid-row switch never happens
  assert property (@(posedge clk) disable iff (!rst_n) switch_now |-> (beat_r == '0));

  // Follow the word order of each row
  logic [HOP_WORD_W-1:0] next_word_r;
  logic next_start_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_word_r  <= '0;
      next_start_r <= 1'b1;
    end else if (o_word_valid) begin
      next_word_r  <= o_word.hop_last ? '0 : o_word.word + 1'b1;
      next_start_r <= o_word.hop_last;
    end
  end

  // Every word of a row leaves once and in order, and a mode starts on a row
  a_word_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_word_valid |-> (o_word.word == next_word_r) || o_word.mode_start);
  a_mode_start_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_word_valid && o_word.mode_start |-> (o_word.word == '0) && next_start_r);
`endif

endmodule
