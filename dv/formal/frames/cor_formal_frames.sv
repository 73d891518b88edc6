// Ingest hop packing proof wrapper

module cor_formal_frames
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_adc_x_valid,
    input logic [ADC_DATA_W-1:0] i_adc_x_data,
    input logic [ADC_COUNT_W-1:0] i_adc_x_count,
    input logic i_adc_y_valid,
    input logic [ADC_DATA_W-1:0] i_adc_y_data,
    input logic [ADC_COUNT_W-1:0] i_adc_y_count,
    input logic i_switch_req,
    input cor_mode_e i_switch_mode,
    input logic i_tag,
    input logic [1:0] i_tag_sample
);

  localparam int BEAT_W = $clog2(MAX_CHANNELS / FFT_LANES);
  localparam int POS_W = BEAT_W + 2;
  localparam int ROW_W = 8;

  logic switch_ack;
  logic word_valid;
  cor_hop_word_t word;
  logic word_row_gap;
  logic gap_event;
  logic [ADC_COUNT_W-1:0] gap_exp;
  logic [ADC_COUNT_W-1:0] gap_seen;
  logic onepol_event;

  cor_ingest #(
      .RESET_MODE(MODE_256)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .i_adc_x_valid(i_adc_x_valid),
      .i_adc_x_data(i_adc_x_data),
      .i_adc_x_count(i_adc_x_count),
      .i_adc_y_valid(i_adc_y_valid),
      .i_adc_y_data(i_adc_y_data),
      .i_adc_y_count(i_adc_y_count),
      .i_switch_req(i_switch_req),
      .i_switch_mode(i_switch_mode),
      .o_switch_ack(switch_ack),
      .o_word_valid(word_valid),
      .o_word(word),
      .o_word_row_gap(word_row_gap),
      .o_gap_event(gap_event),
      .o_gap_exp(gap_exp),
      .o_gap_seen(gap_seen),
      .o_onepol_event(onepol_event)
  );

  // Start in reset
  logic started_r;
  logic live_r;

  cor_formal_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .o_started(started_r),
      .o_live(live_r)
  );

  // The filter holds a switch request and its mode until the ack, and may
  // drop it in the clock after
  logic req_r;
  logic ack_r;
  cor_mode_e req_mode_r;

  always_ff @(posedge clk) begin
    req_r <= i_switch_req && rst_n;
    ack_r <= switch_ack;
    req_mode_r <= i_switch_mode;
  end

  always_comb begin
    if (started_r && rst_n && req_r && !switch_ack && !ack_r) begin
      assume (i_switch_req && i_switch_mode == req_mode_r);
    end
    if (started_r && ack_r) begin
      assume (!i_switch_req);
    end
  end

  // Follow the ports one clock late, as the ingest registers them
  logic accept_r;
  logic onepol_r;
  logic broken_r;
  logic begun_r;
  logic [ADC_COUNT_W-1:0] expect_r;
  logic [ADC_COUNT_W-1:0] x_count_r;
  logic [ADC_COUNT_W-1:0] y_count_r;
  logic [ADC_DATA_W-1:0] x_data_r;
  logic [ADC_DATA_W-1:0] y_data_r;
  logic beat_gap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_r <= 1'b0;
      onepol_r <= 1'b0;
    end else begin
      accept_r <= i_adc_x_valid && i_adc_y_valid;
      onepol_r <= i_adc_x_valid ^ i_adc_y_valid;
    end
    x_count_r <= i_adc_x_count;
    y_count_r <= i_adc_y_count;
    x_data_r  <= i_adc_x_data;
    y_data_r  <= i_adc_y_data;
  end

  // A beat is a gap when its counts break the sequence or a one-sided beat
  // came before it
  assign beat_gap = accept_r && begun_r &&
      (broken_r || x_count_r != expect_r || y_count_r != expect_r);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      begun_r  <= 1'b0;
      broken_r <= 1'b0;
    end else if (accept_r) begin
      begun_r  <= 1'b1;
      broken_r <= 1'b0;
      expect_r <= x_count_r + ADC_COUNT_W'(ADC_SAMPLES);
    end else if (onepol_r) begin
      broken_r <= 1'b1;
    end
  end

  // Place each accepted beat in its mode's stream. The ack shows a switch in
  // the clock after the beat that ended the old mode, and the next beat is the
  // new mode's first.
  cor_mode_e mode_r;
  logic any_r;
  logic row_end_r;
  logic any_before_r;
  logic [BEAT_W-1:0] beat_r;
  logic [ROW_W-1:0] row_r;
  logic [ROW_W-1:0] row_now;
  logic [BEAT_W-1:0] last_beat;
  logic row_end;

  assign last_beat = BEAT_W'((mode_channels(mode_r) >> 2) - 1'b1);
  assign row_end   = accept_r && (beat_r == last_beat);
  assign row_now   = switch_ack ? '0 : row_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_r <= MODE_256;
      any_r <= 1'b0;
      row_end_r <= 1'b0;
      any_before_r <= 1'b0;
      beat_r <= '0;
      row_r <= '0;
    end else begin
      row_end_r <= row_end;
      any_before_r <= any_r;
      if (accept_r) begin
        any_r <= 1'b1;
      end
      if (switch_ack && any_before_r) begin
        any_r <= accept_r;
      end
      if (accept_r) begin
        beat_r <= row_end ? '0 : beat_r + 1'b1;
      end
      row_r <= row_now + ROW_W'(row_end);
      if (switch_ack) begin
        mode_r <= req_mode_r;
      end
    end
  end

  // Tag one sample of an accepted beat, chosen by the solver. Its word leaves
  // either with this beat or with the next word that leaves, since a beat
  // completes the word holding its earliest samples.
  logic tagged_r;
  logic seen_r;
  logic skip_r;
  logic [POS_W-1:0] tag_pos;
  logic [POS_W-1:0] tag_pos_r;
  logic [ROW_W-1:0] tag_row_r;
  logic [15:0] tag_x;
  logic [15:0] tag_y;
  logic [15:0] tag_x_r;
  logic [15:0] tag_y_r;
  logic tag_gap_r;
  logic tag_row_start_r;
  logic tag_first_r;
  logic [1:0] phase;
  logic tag_now;
  logic [ROW_W-1:0] out_row_r;
  logic [ROW_W-1:0] word_row;
  logic tag_here;

  assign phase = beat_r[1:0];
  assign tag_pos = POS_W'(beat_r) * POS_W'(ADC_SAMPLES) + POS_W'(i_tag_sample);
  assign tag_now = (phase != '0) && ((4'(phase) * 4'(ADC_SAMPLES) + 4'(i_tag_sample)) >> 2 == 4'(phase) - 1'b1);

  // Select the tagged sample of the beat
  always_comb begin
    unique case (i_tag_sample)
      2'd0: begin
        tag_x = x_data_r[15:0];
        tag_y = y_data_r[15:0];
      end
      2'd1: begin
        tag_x = x_data_r[31:16];
        tag_y = y_data_r[31:16];
      end
      default: begin
        tag_x = x_data_r[47:32];
        tag_y = y_data_r[47:32];
      end
    endcase
  end

  always_comb begin
    if (started_r) begin
      assume (i_tag_sample < 2'(ADC_SAMPLES));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tagged_r <= 1'b0;
      seen_r   <= 1'b0;
      skip_r   <= 1'b0;
    end else if (!tagged_r && accept_r && i_tag) begin
      tagged_r <= 1'b1;
      skip_r <= (phase != '0) && !tag_now;
      tag_pos_r <= tag_pos;
      tag_row_r <= row_now;
      tag_x_r <= tag_x;
      tag_y_r <= tag_y;
      tag_gap_r <= beat_gap;
      tag_row_start_r <= (beat_r == '0);
      tag_first_r <= (i_tag_sample == '0);
    end else if (tagged_r && !seen_r && word_valid) begin
      if (skip_r) begin
        skip_r <= 1'b0;
      end else begin
        seen_r <= 1'b1;
      end
    end
  end

  assign tag_here = tagged_r && !seen_r && !skip_r && word_valid;

  // Number the rows leaving the ingest from each mode start, modulo 2^ROW_W
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_row_r <= '0;
    end else if (word_valid) begin
      out_row_r <= word_row + ROW_W'(word.hop_last);
    end
  end

  assign word_row = word.mode_start ? '0 : out_row_r;

  // Follow the word order
  logic [HOP_WORD_W-1:0] next_word_r;
  logic next_start_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_word_r  <= '0;
      next_start_r <= 1'b1;
    end else if (word_valid) begin
      next_word_r  <= word.hop_last ? '0 : word.word + 1'b1;
      next_start_r <= word.hop_last;
    end
  end

  // Tie the wrapper's view to the ingest's state, so that induction closes.
  // The tagged sample waits in the carry until the beat that completes its
  // word, and the next word to leave belongs to the row being filled.
  logic [ROW_W-1:0] out_row_next;
  logic [HOP_WORD_W-1:0] word_expect;

  assign out_row_next = (u_ingest.first_row_r && u_ingest.word_r == '0) ? '0 :
      (word_valid ? word_row + ROW_W'(word.hop_last) : out_row_r);
  assign word_expect = HOP_WORD_W'((32'(beat_r) * ADC_SAMPLES) >> 2);

  always_comb begin
    if (rst_n && live_r) begin
      c_same_accept : assert (accept_r == (u_ingest.x_valid_r && u_ingest.y_valid_r));
      c_same_onepol : assert (onepol_r == (u_ingest.x_valid_r ^ u_ingest.y_valid_r));
      c_same_beat_data :
      assert (x_data_r == u_ingest.x_data_r && y_data_r == u_ingest.y_data_r &&
                                 x_count_r == u_ingest.x_count_r && y_count_r == u_ingest.y_count_r);
      c_same_check :
      assert (begun_r == u_ingest.started_r && broken_r == u_ingest.broken_r &&
                             (!begun_r || expect_r == u_ingest.expect_r));
      c_same_mode : assert ((switch_ack ? req_mode_r : mode_r) == u_ingest.mode_r);
      c_same_any : assert (((switch_ack && any_before_r) ? 1'b0 : any_r) == u_ingest.mode_any_r);
      c_same_beat : assert (beat_r == u_ingest.beat_r);
      c_empty_mode : assert (u_ingest.mode_any_r || (beat_r == '0 && row_now == '0));
      c_beat_in_row : assert (beat_r <= last_beat);
      c_word_from_beat : assert (u_ingest.word_r == word_expect);
      c_next_row : assert (out_row_next == row_now);
      c_next_start : assert (next_start_r == (next_word_r == '0));
      c_start_clean :
      assert (!(u_ingest.first_row_r && u_ingest.word_r == '0) ||
                              (word_valid ? word.hop_last : next_start_r));
      c_next_word :
      assert ((word_valid ? (word.hop_last ? '0 : word.word + 1'b1) : next_word_r) ==
                            u_ingest.word_r || (u_ingest.first_row_r && u_ingest.word_r == '0));
      c_skip_now : assert (!skip_r || (tagged_r && !seen_r && word_valid && !word.hop_last));
      c_seen_tagged : assert (!seen_r || tagged_r);
      c_tag_start : assert (!tagged_r || (tag_row_start_r == (32'(tag_pos_r) < ADC_SAMPLES)));
      c_tag_first : assert (!tagged_r || !tag_first_r || (32'(tag_pos_r) % ADC_SAMPLES == 0));
      if (tagged_r && !seen_r && !tag_here) begin
        c_tag_carry_x : assert (u_ingest.x_carry_r[tag_pos_r[1:0]] == tag_x_r);
        c_tag_carry_y : assert (u_ingest.y_carry_r[tag_pos_r[1:0]] == tag_y_r);
        c_tag_next_word : assert (u_ingest.word_r == HOP_WORD_W'(tag_pos_r >> 2));
        c_tag_next_row : assert (out_row_next == tag_row_r);
        c_tag_in_carry : assert (tag_pos_r[1:0] != 2'd3);
        c_tag_last_beat :
        assert (beat_r != '0 && 32'(tag_pos_r) < 32'(beat_r) * ADC_SAMPLES &&
                                  32'(tag_pos_r) >= (32'(beat_r) - 1) * ADC_SAMPLES);
        if (tag_gap_r && tag_first_r) begin
          c_tag_gap_held : assert (tag_row_start_r ? u_ingest.row_gap_pend_r : u_ingest.gap_pend_r);
        end
      end
    end
  end

  // Check the tagged sample's place and data, and the word order
  always_comb begin
    if (rst_n && live_r) begin
      if (tag_here) begin
        c_tag_row : assert (word_row == tag_row_r);
        c_tag_word : assert (word.word == HOP_WORD_W'(tag_pos_r >> 2));
        c_tag_x : assert (word.x[tag_pos_r[1:0]] == tag_x_r);
        c_tag_y : assert (word.y[tag_pos_r[1:0]] == tag_y_r);
        if (tag_gap_r && tag_first_r && !tag_row_start_r) begin
          c_tag_gap : assert (word.gap);
        end
        if (tag_gap_r && tag_first_r && tag_row_start_r) begin
          c_tag_row_gap : assert (word_row_gap);
        end
      end
      c_row_end_word : assert ((word_valid && word.hop_last) == row_end_r);
      if (switch_ack) begin
        c_switch_boundary : assert (req_r && (row_end_r || !any_before_r));
      end
      if (word_valid) begin
        c_word_order : assert (word.word == next_word_r || word.mode_start);
        c_mode_start_row : assert (!word.mode_start || (word.word == '0 && next_start_r));
      end
    end
  end

  // Cases the cover run must reach
  always_comb begin
    if (rst_n && live_r) begin
      v_gap_in_row : cover (tag_here && tag_gap_r && tag_first_r && !tag_row_start_r);
      v_gap_row_start : cover (tag_here && tag_gap_r && tag_first_r && tag_row_start_r);
      v_second_row : cover (tag_here && tag_row_r == ROW_W'(1));
      v_switch_row_end : cover (switch_ack && any_before_r);
      v_new_mode_word : cover (tag_here && word.mode_start && u_ingest.mode_r != MODE_256);
    end
  end

endmodule
