// Filter history addressing proof wrapper

module cor_formal_hist
  import cor_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_word_valid,
    input cor_hop_word_t i_word,
    input logic i_word_row_gap,
    input logic i_switch_ack,
    input cor_chan_cfg_t i_chan_shadow,
    input logic i_chan_commit,
    input logic i_coef_wr_valid,
    input logic [COEF_ADDR_W-1:0] i_coef_wr_addr,
    input logic [COEF_W-1:0] i_coef_wr_data,
    input cor_mode_e i_coef_wr_mode,
    input logic i_fft_idle
);

  localparam int BANK_W = $clog2(NUM_HIST_BANKS);
  localparam int BEAT_W = $clog2(MAX_CHANNELS / FFT_LANES);
  localparam int UNIT_W = BEAT_W - 1;
  localparam int CLK_W = BEAT_W + 1;
  localparam int POS_W = 16;
  localparam int ROW_W = 5;
  localparam int FRAME_W = 4;

  logic switch_req;
  cor_mode_e switch_mode;
  logic chan_commit_done;
  logic chan_pending;
  cor_chan_active_t chan_active;
  logic [EPOCH_W-1:0] epoch;
  logic invalid_active;
  logic lane_valid;
  cor_lane_beat_t lane;
  logic [SAT_EVENT_W-1:0] sat_count;
  logic frame_event;

  cor_pfb #(
      .RESET_MODE(MODE_256)
  ) u_pfb (
      .clk(clk),
      .rst_n(rst_n),
      .i_word_valid(i_word_valid),
      .i_word(i_word),
      .i_word_row_gap(i_word_row_gap),
      .o_switch_req(switch_req),
      .o_switch_mode(switch_mode),
      .i_switch_ack(i_switch_ack),
      .i_chan_shadow(i_chan_shadow),
      .i_chan_commit(i_chan_commit),
      .o_chan_commit_done(chan_commit_done),
      .o_chan_pending(chan_pending),
      .o_chan_active(chan_active),
      .o_epoch(epoch),
      .o_invalid_active(invalid_active),
      .i_coef_wr_valid(i_coef_wr_valid),
      .i_coef_wr_addr(i_coef_wr_addr),
      .i_coef_wr_data(i_coef_wr_data),
      .i_coef_wr_mode(i_coef_wr_mode),
      .i_fft_idle(i_fft_idle),
      .o_lane_valid(lane_valid),
      .o_lane(lane),
      .o_pfb_sat_count(sat_count),
      .o_frame_event(frame_event)
  );

  // Start in reset
  logic started_r;

  cor_formal_start u_start (
      .clk(clk),
      .rst_n(rst_n),
      .o_started(started_r),
      .o_live()
  );

  // Units of M/16 of a mode
  function automatic logic [UNIT_W-1:0] mode_unit(cor_mode_e mode);
    return UNIT_W'(mode_channels(mode) >> 4);
  endfunction

  // Track the ingest's rows at its port. A row is M/4 beats of at most one
  // per clock, so a row's last word comes at least M/4 clocks after the last
  // word of the row before. A switch with no sample of the current mode may
  // take the clock of the new mode's first beat.
  cor_mode_e port_mode_r;
  logic [CLK_W-1:0] since_row_r;
  logic row_min_r;
  logic word_in_mode_r;
  logic row_end_in;

  assign row_end_in = i_word_valid && i_word.hop_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_mode_r <= MODE_256;
      since_row_r <= '0;
      row_min_r <= 1'b1;
      word_in_mode_r <= 1'b0;
    end else begin
      if (i_switch_ack) begin
        port_mode_r <= switch_mode;
      end
      if (row_end_in || i_switch_ack) begin
        since_row_r <= CLK_W'(1);
        row_min_r   <= !row_end_in;
      end else if (since_row_r != '1) begin
        since_row_r <= since_row_r + 1'b1;
      end
      if (i_switch_ack) begin
        word_in_mode_r <= 1'b0;
      end else if (i_word_valid) begin
        word_in_mode_r <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && i_switch_ack) begin
      assume (switch_req);
      assume (row_end_in || !word_in_mode_r);
    end
    if (rst_n && row_end_in) begin
      assume ({1'b0, since_row_r} + CLK_W'(row_min_r) >= {3'b0, mode_unit(port_mode_r)} << 2);
    end
  end

  // Follow the rows one clock late, as the filter registers its input
  logic word_r;
  logic row_end_r;
  logic ack_r;
  cor_mode_e fill_mode_r;
  logic [BANK_W-1:0] fill_bank_r;
  logic [ROW_W-1:0] rows_r;
  logic [1:0] phase_r;
  logic switched_r;
  logic begun_r;
  logic [FRAME_W-1:0] frames_r;
  logic expect_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_r <= 1'b0;
      row_end_r <= 1'b0;
      ack_r <= 1'b0;
    end else begin
      word_r <= i_word_valid;
      row_end_r <= row_end_in;
      ack_r <= i_switch_ack;
    end
  end

  // Frames start at row ends only: from row 15 of the first mode after reset,
  // and after a switch from the first row end at or after row 3 that finds
  // the pipeline drained, then at every row end until the next switch. The
  // row that ends with the switch starts none.
  always_comb begin
    expect_start = 1'b0;
    if (row_end_r && !ack_r) begin
      if (begun_r) begin
        expect_start = 1'b1;
      end else if (!switched_r) begin
        expect_start = rows_r >= ROW_W'(WINDOW_HOPS - 1);
      end else begin
        expect_start = (rows_r >= ROW_W'(3)) && u_pfb.drained;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_mode_r <= MODE_256;
      fill_bank_r <= '0;
      rows_r <= '0;
      phase_r <= '0;
      switched_r <= 1'b0;
      begun_r <= 1'b0;
      frames_r <= '0;
    end else begin
      if (row_end_r) begin
        fill_bank_r <= (fill_bank_r == BANK_W'(NUM_HIST_BANKS - 1)) ? '0 : fill_bank_r + 1'b1;
      end
      if (ack_r) begin
        fill_mode_r <= switch_mode;
        rows_r <= '0;
        phase_r <= '0;
        switched_r <= 1'b1;
        begun_r <= 1'b0;
        frames_r <= '0;
      end else begin
        if (row_end_r) begin
          phase_r <= phase_r + 1'b1;
          if (rows_r != '1) begin
            rows_r <= rows_r + 1'b1;
          end
        end
        if (expect_start) begin
          begun_r <= 1'b1;
          if (frames_r != '1) begin
            frames_r <= frames_r + 1'b1;
          end
        end
      end
    end
  end

  // Record each frame's first row bank, branch group and sweep length. Frame
  // m starts at the end of row m + 15, and its first branch group is
  // (m mod 4) M/16.
  logic sweep_r;
  logic [UNIT_W-1:0] unit_r;
  logic [BANK_W-1:0] first_bank_r;
  logic [BEAT_W-1:0] group_r;
  logic [BEAT_W-1:0] beat_r;
  logic invalid_r;
  cor_mode_e frame_mode_r;
  logic [UNIT_W-1:0] start_unit;
  logic [1:0] start_phase;
  logic [BANK_W:0] first_bank_sum;

  assign start_unit = mode_unit(fill_mode_r);
  assign start_phase = phase_r + 1'b1;
  assign first_bank_sum = {1'b0, fill_bank_r} + (BANK_W + 1)'(NUM_HIST_BANKS - WINDOW_HOPS + 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_r <= 1'b0;
    end else if (expect_start) begin
      sweep_r <= 1'b1;
    end else if (sweep_r && beat_r == BEAT_W'({unit_r, 2'b00} - 1'b1)) begin
      sweep_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (expect_start) begin
      unit_r <= start_unit;
      first_bank_r <= (first_bank_sum >= (BANK_W + 1)'(NUM_HIST_BANKS))
          ? BANK_W'(first_bank_sum - (BANK_W + 1)'(NUM_HIST_BANKS)) : BANK_W'(first_bank_sum);
      group_r <= BEAT_W'(start_phase * start_unit);
      beat_r <= '0;
      invalid_r <= switched_r && frames_r < FRAME_W'(INVALID_FRAMES);
      frame_mode_r <= fill_mode_r;
    end else if (sweep_r) begin
      beat_r  <= beat_r + 1'b1;
      group_r <= (group_r == BEAT_W'({unit_r, 2'b00} - 1'b1)) ? '0 : group_r + 1'b1;
    end
  end

  // Place each tap's read in the window: tap k of branch group b must read
  // word w of window row r with 3u r + w = 4u k + b, where u = M/16
  logic [NUM_TAPS-1:0][ BANK_W:0] tap_row;
  logic [NUM_TAPS-1:0][POS_W-1:0] tap_pos;
  logic [NUM_TAPS-1:0][POS_W-1:0] branch_pos;

  always_comb begin
    for (int k = 0; k < NUM_TAPS; k++) begin
      if (u_pfb.tap_bank_r[k] >= first_bank_r) begin
        tap_row[k] = (BANK_W + 1)'(u_pfb.tap_bank_r[k] - first_bank_r);
      end else begin
        tap_row[k] = (BANK_W + 1)'({1'b0, u_pfb.tap_bank_r[k]} + (BANK_W + 1)'(NUM_HIST_BANKS)
            - {1'b0, first_bank_r});
      end
      tap_pos[k] = POS_W'(3 * unit_r) * POS_W'(tap_row[k]) + POS_W'(u_pfb.tap_word_r[k]);
      branch_pos[k] = POS_W'({unit_r, 2'b00}) * POS_W'(k) + POS_W'(group_r);
    end
  end

  // Check the starts, the rows each tap reads and the banks
  always_comb begin
    if (started_r && rst_n) begin
      assert (u_pfb.start == expect_start);
      assert (u_pfb.sweep_active_r == sweep_r);
      assert (u_pfb.fill_mode_r == fill_mode_r);
      if (word_r) begin
        assert (u_pfb.cur_bank_r == fill_bank_r);
      end
      if (sweep_r) begin
        assert (u_pfb.info_sweep_r.invalid == invalid_r);
        assert (u_pfb.info_sweep_r.mode == frame_mode_r);
        for (int k = 0; k < NUM_TAPS; k++) begin
          assert (tap_row[k] < (BANK_W + 1)'(WINDOW_HOPS));
          assert (POS_W'(u_pfb.tap_word_r[k]) < POS_W'(3 * unit_r));
          assert (tap_pos[k] == branch_pos[k]);
          if (word_r) begin
            assert (u_pfb.tap_bank_r[k] != fill_bank_r);
          end
          for (int j = k + 1; j < NUM_TAPS; j++) begin
            assert (u_pfb.tap_bank_r[k] != u_pfb.tap_bank_r[j]);
          end
        end
      end
    end
  end

  // Induction lemmas, each itself checked
  logic [BANK_W:0] next_bank_sum;
  logic [BEAT_W:0] sweep_beats;

  assign next_bank_sum = {1'b0, fill_bank_r} + 1'b1;
  assign sweep_beats   = {unit_r, 2'b00};

  always_comb begin
    if (started_r && rst_n) begin
      assert (u_pfb.word_valid_r == word_r);
      assert (u_pfb.ack_r == ack_r);
      assert (u_pfb.hop_done == row_end_r);
      assert (u_pfb.cur_bank_r == fill_bank_r);
      assert (fill_bank_r < BANK_W'(NUM_HIST_BANKS));
      if (!ack_r) begin
        assert (port_mode_r == fill_mode_r);
      end
      assert (u_pfb.row_mod4_r == phase_r);
      if (rows_r >= ROW_W'(WINDOW_HOPS)) begin
        assert (u_pfb.row_idx_r == 5'(WINDOW_HOPS));
      end else begin
        assert (u_pfb.row_idx_r == 5'(rows_r));
      end
      if (begun_r) begin
        assert (u_pfb.state_r == 2'd1);
        assert (frames_r != '0);
      end else begin
        assert (u_pfb.state_r == (switched_r ? 2'd2 : 2'd0));
        assert (frames_r == '0);
      end
      if (!switched_r) begin
        assert (u_pfb.invalid_left_r == '0);
      end else if (begun_r) begin
        assert (u_pfb.invalid_left_r == ((frames_r < FRAME_W'(INVALID_FRAMES))
            ? 4'(INVALID_FRAMES - frames_r) : '0));
      end
      if (sweep_r) begin
        assert (unit_r == mode_unit(frame_mode_r));
        assert ({1'b0, beat_r} < sweep_beats);
        assert ({1'b0, group_r} < sweep_beats);
        assert (u_pfb.t_r == beat_r);
        assert (u_pfb.b_r == group_r);
        assert (u_pfb.unit_r == HOP_WORD_W'(unit_r));
        assert (u_pfb.last_t_r == BEAT_W'(sweep_beats - 1'b1));
        assert (u_pfb.row_last_r == HOP_WORD_W'(3 * unit_r - 1));
        assert (u_pfb.base_r == first_bank_r);
        assert (first_bank_r == ((next_bank_sum == (BANK_W + 1)'(NUM_HIST_BANKS))
            ? '0 : BANK_W'(next_bank_sum)));
        assert (u_pfb.info_sweep_r.invalid == invalid_r);
        if ({1'b0, beat_r} < sweep_beats - 1'b1) begin
          assert (port_mode_r == frame_mode_r);
          assert (word_in_mode_r);
          assert (!row_min_r);
          assert (since_row_r == CLK_W'(beat_r) + CLK_W'(2));
        end
      end
    end
  end

endmodule
