// Polyphase filter and mode sequencer

module cor_pfb
  import cor_pkg::*;
#(
    parameter cor_mode_e RESET_MODE = MODE_4096
) (
    input logic clk,
    input logic rst_n,

    // History words from the ingest
    input logic i_word_valid,
    input cor_hop_word_t i_word,
    input logic i_word_row_gap,

    // Mode switch handshake with the ingest
    output logic o_switch_req,
    output cor_mode_e o_switch_mode,
    input logic i_switch_ack,

    // Mode change
    input cor_chan_cfg_t i_chan_shadow,
    input logic i_chan_commit,
    output logic o_chan_commit_done,
    output logic o_chan_pending,
    output cor_chan_active_t o_chan_active,
    output logic [EPOCH_W-1:0] o_epoch,
    output logic o_invalid_active,

    // Coefficient load port
    input logic i_coef_wr_valid,
    input logic [COEF_ADDR_W-1:0] i_coef_wr_addr,
    input logic [COEF_W-1:0] i_coef_wr_data,
    input cor_mode_e i_coef_wr_mode,

    // Lane stream to the FFT
    input logic i_fft_idle,
    output logic o_lane_valid,
    output cor_lane_beat_t o_lane,
    output logic [SAT_EVENT_W-1:0] o_pfb_sat_count,
    output logic o_frame_event
);

  localparam int BANK_W = $clog2(NUM_HIST_BANKS);
  localparam int BEAT_W = $clog2(MAX_CHANNELS / FFT_LANES);
  localparam int COEF_WORDS = MAX_CHANNELS / 8;
  localparam int COEF_WORD_W = $clog2(COEF_WORDS);
  localparam int ROW_W = $clog2(WINDOW_HOPS + 1);
  localparam int INVALID_W = $clog2(INVALID_FRAMES);
  localparam int MIN_NEW_HOP = 3;
  localparam int READ_LATENCY = 2;
  localparam int MAC_LATENCY = 6;
  localparam int DELAY = READ_LATENCY + MAC_LATENCY;
  localparam int NUM_SAMPLES = NUM_POL * FFT_LANES;

  typedef enum logic [1:0] {
    SEQ_FILL = 2'd0,
    SEQ_RUN  = 2'd1,
    SEQ_WAIT = 2'd2
  } seq_state_e;

  typedef struct packed {
    logic [FRAME_W-1:0] frame;
    logic [EPOCH_W-1:0] epoch;
    cor_mode_e mode;
    logic invalid;
    logic gap;
    logic first;
    logic last_invalid;
  } frame_info_t;

  // Word input stage
  logic word_valid_r;
  cor_hop_word_t word_r;
  logic row_gap_r;
  logic ack_r;

  // Row state
  logic [BANK_W-1:0] cur_bank_r;
  logic [BANK_W-1:0] next_bank;
  logic [BANK_W-1:0] base_bank;
  logic [ROW_W-1:0] row_idx_r;
  logic [1:0] row_mod4_r;
  logic [NUM_HIST_BANKS-1:0] gap_mid_r;
  logic [NUM_HIST_BANKS-1:0] gap_start_r;
  logic [NUM_HIST_BANKS-1:0] gap_mid_nxt;
  logic [NUM_HIST_BANKS-1:0] gap_start_nxt;
  logic [NUM_HIST_BANKS-1:0] gap_window;
  logic [NUM_HIST_BANKS-1:0] cur_mask;
  logic [NUM_HIST_BANKS-1:0] next_mask;
  logic [NUM_HIST_BANKS-1:0] base_mask;
  logic hop_done;
  cor_mode_e fill_mode_r;

  // Sequencer state
  seq_state_e state_r;
  logic start;
  logic first_new;
  logic drained;
  logic pipe_busy;
  logic [FRAME_W-1:0] frame_cnt_r;
  logic [INVALID_W-1:0] invalid_left_r;
  frame_info_t info_sweep_r;
  frame_info_t info_hold_r;
  frame_info_t info_out;
  logic inv_active_r;

  // Mode change state
  logic pending_r;
  logic acked_r;
  cor_chan_cfg_t pend_cfg_r;
  cor_chan_active_t next_active_r;
  cor_chan_active_t active_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic [PFB_SHIFT_W-1:0] filt_shift_r;
  logic commit_done;

  // Sweep state
  logic sweep_active_r;
  logic [BEAT_W-1:0] t_r;
  logic [BEAT_W-1:0] b_r;
  logic [BEAT_W-1:0] last_t_r;
  logic [BEAT_W-1:0] half_r;
  logic [HOP_WORD_W-1:0] unit_r;
  logic [HOP_WORD_W-1:0] row_last_r;
  logic [BANK_W-1:0] base_r;
  logic [NUM_TAPS-1:0][BANK_W-1:0] tap_bank_r;
  logic [NUM_TAPS-1:0][HOP_WORD_W-1:0] tap_word_r;
  logic [NUM_TAPS-1:0][BANK_W-1:0] start_bank;
  logic [NUM_TAPS-1:0][HOP_WORD_W-1:0] start_word;
  logic [NUM_TAPS-1:0][BANK_W-1:0] wrap_bank;
  logic [NUM_TAPS-1:0][HOP_WORD_W-1:0] wrap_word;
  logic [CHAN_CNT_W-1:0] fill_channels;
  logic [HOP_WORD_W-1:0] fill_unit;
  logic [1:0] start_phase;
  logic [BEAT_W-1:0] start_group;
  logic [COEF_WORD_W-1:0] coef_addr;
  logic coef_mirror;

  // Datapath
  logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] hist_x;
  logic [NUM_TAPS-1:0][HIST_WORD_W-1:0] hist_y;
  logic [NUM_TAPS-1:0][FFT_LANES-1:0][COEF_W-1:0] coef;
  cor_iq18_t [FFT_LANES-1:0] mac_x;
  cor_iq18_t [FFT_LANES-1:0] mac_y;
  logic [NUM_SAMPLES-1:0] mac_sat;

  // Output stage
  logic [DELAY-1:0] valid_d_r;
  logic [DELAY-1:0] sof_d_r;
  logic [DELAY-1:0] eof_d_r;
  logic valid_d;
  logic sof_d;
  logic eof_d;
  logic sat_sticky_r;
  logic lane_valid_tail_r;
  logic [SAT_EVENT_W-1:0] sat_count;

  // Add modulo the bank count
  function automatic logic [BANK_W-1:0] bank_add(logic [BANK_W-1:0] bank,
                                                 logic [BANK_W-1:0] offset);
    logic [BANK_W:0] sum;
    sum = {1'b0, bank} + {1'b0, offset};
    if (sum >= (BANK_W + 1)'(NUM_HIST_BANKS)) begin
      sum = sum - (BANK_W + 1)'(NUM_HIST_BANKS);
    end
    return sum[BANK_W-1:0];
  endfunction

  // Register the word stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_valid_r <= 1'b0;
      ack_r <= 1'b0;
    end else begin
      word_valid_r <= i_word_valid;
      ack_r <= i_switch_ack;
    end
  end

  always_ff @(posedge clk) begin
    word_r <= i_word;
    row_gap_r <= i_word_row_gap;
  end

  assign hop_done  = word_valid_r & word_r.hop_last;
  assign next_bank = bank_add(cur_bank_r, BANK_W'(1));
  assign base_bank = bank_add(cur_bank_r, BANK_W'(2));

  // Track rows and their gap marks
  assign cur_mask  = NUM_HIST_BANKS'(1) << cur_bank_r;
  assign next_mask = NUM_HIST_BANKS'(1) << next_bank;
  assign base_mask = NUM_HIST_BANKS'(1) << base_bank;

  always_comb begin
    gap_mid_nxt   = gap_mid_r;
    gap_start_nxt = gap_start_r;
    if (word_valid_r) begin
      if (word_r.word == '0) begin
        gap_mid_nxt   = (gap_mid_r & ~cur_mask) | (word_r.gap ? cur_mask : '0);
        gap_start_nxt = (gap_start_r & ~cur_mask) | (row_gap_r ? cur_mask : '0);
      end else begin
        gap_mid_nxt = gap_mid_r | (word_r.gap ? cur_mask : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_bank_r  <= '0;
      row_idx_r   <= '0;
      row_mod4_r  <= '0;
      gap_mid_r   <= '0;
      gap_start_r <= '0;
      fill_mode_r <= RESET_MODE;
    end else begin
      if (hop_done) begin
        cur_bank_r <= next_bank;
      end

      // Clear the marks at a switch, because gaps count within one mode stream
      if (ack_r) begin
        row_idx_r   <= '0;
        row_mod4_r  <= '0;
        gap_mid_r   <= '0;
        gap_start_r <= '0;
        fill_mode_r <= pend_cfg_r.mode;
      end else begin
        gap_mid_r   <= gap_mid_nxt;
        gap_start_r <= gap_start_nxt;
        if (hop_done) begin
          row_mod4_r <= row_mod4_r + 1'b1;
          if (row_idx_r != ROW_W'(WINDOW_HOPS)) begin
            row_idx_r <= row_idx_r + 1'b1;
          end
        end
      end
    end
  end

  // Decide frame starts at row ends
  assign pipe_busy = sweep_active_r | (|valid_d_r) | o_lane_valid | lane_valid_tail_r;
  assign drained   = i_fft_idle & !pipe_busy;

  always_comb begin
    start = 1'b0;
    if (hop_done && !ack_r) begin
      unique case (state_r)
        SEQ_FILL: start = row_idx_r >= ROW_W'(WINDOW_HOPS - 1);
        SEQ_RUN:  start = 1'b1;
        SEQ_WAIT: start = (row_idx_r >= ROW_W'(MIN_NEW_HOP)) && drained;
        default:  start = 1'b0;
      endcase
    end
  end

  assign first_new = start && (state_r == SEQ_WAIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= SEQ_FILL;
    end else if (ack_r) begin
      state_r <= SEQ_WAIT;
    end else if (start) begin
      state_r <= SEQ_RUN;
    end
  end

  // Flag frames whose window holds both sides of a gap
  assign gap_window = (gap_mid_nxt | (gap_start_nxt & ~base_mask)) & ~next_mask;

  // Frame bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_cnt_r <= '0;
      invalid_left_r <= '0;
      filt_shift_r <= '0;
    end else if (start) begin
      frame_cnt_r <= frame_cnt_r + 1'b1;
      if (first_new) begin
        invalid_left_r <= INVALID_W'(INVALID_FRAMES - 1);
        filt_shift_r   <= next_active_r.pfb_shift;
      end else if (invalid_left_r != '0) begin
        invalid_left_r <= invalid_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      info_sweep_r.frame <= frame_cnt_r;
      info_sweep_r.epoch <= first_new ? epoch_r + 1'b1 : epoch_r;
      info_sweep_r.mode <= fill_mode_r;
      info_sweep_r.invalid <= first_new || (invalid_left_r != '0);
      info_sweep_r.gap <= |gap_window;
      info_sweep_r.first <= first_new;
      info_sweep_r.last_invalid <= first_new ? (INVALID_FRAMES == 1)
                                             : (invalid_left_r == INVALID_W'(1));
    end
  end

  // Capture the commit and ask the ingest to switch
  assign o_switch_req  = pending_r & !acked_r;
  assign o_switch_mode = pend_cfg_r.mode;
  assign commit_done   = pending_r & acked_r & !ack_r & !sweep_active_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_r <= 1'b0;
      acked_r <= 1'b0;
      o_chan_commit_done <= 1'b0;
      next_active_r <= '{mode: RESET_MODE, default: '0};
    end else begin
      o_chan_commit_done <= commit_done;
      if (i_chan_commit && !pending_r) begin
        pending_r <= 1'b1;
        acked_r   <= 1'b0;
      end else if (commit_done) begin
        pending_r <= 1'b0;
        acked_r   <= 1'b0;
      end else if (i_switch_ack) begin
        acked_r <= 1'b1;
      end

      // Swap the banks for the next mode once the last old frame has read them
      if (commit_done) begin
        next_active_r.mode <= pend_cfg_r.mode;
        next_active_r.fft_scale <= pend_cfg_r.fft_scale;
        next_active_r.pfb_shift <= pend_cfg_r.pfb_shift;
        next_active_r.req_shift <= pend_cfg_r.req_shift;
        next_active_r.coef_bank <= next_active_r.coef_bank ^ pend_cfg_r.swap_coef;
        next_active_r.gain_bank <= next_active_r.gain_bank ^ pend_cfg_r.swap_gain;
        next_active_r.delay_bank <= next_active_r.delay_bank ^ pend_cfg_r.swap_delay;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_chan_commit && !pending_r) begin
      pend_cfg_r <= i_chan_shadow;
    end
  end

  assign o_chan_pending = pending_r;

  // Tap start points for branch group c*M/16, c = m mod 4
  assign fill_channels = mode_channels(fill_mode_r);
  assign fill_unit = HOP_WORD_W'(fill_channels >> 4);
  assign start_phase = row_mod4_r + 1'b1;

  always_comb begin
    unique case (start_phase)
      2'd0: start_group = '0;
      2'd1: start_group = BEAT_W'(fill_unit);
      2'd2: start_group = BEAT_W'(fill_unit << 1);
      default: start_group = BEAT_W'((fill_unit << 1) + fill_unit);
    endcase
  end

  for (genvar k = 0; k < NUM_TAPS; k++) begin : g_tap_start
    localparam int Row0 = (4 * k) / 3;
    localparam int Row1 = (4 * k + 1) / 3;
    localparam int Row2 = (4 * k + 2) / 3;
    localparam int Row3 = (4 * k + 3) / 3;
    localparam int Part0 = (4 * k) % 3;
    localparam int Part1 = (4 * k + 1) % 3;
    localparam int Part2 = (4 * k + 2) % 3;
    localparam int Part3 = (4 * k + 3) % 3;

    logic [BANK_W-1:0] row;
    logic [1:0] part;

    always_comb begin
      unique case (start_phase)
        2'd0: begin
          row  = BANK_W'(Row0);
          part = 2'(Part0);
        end
        2'd1: begin
          row  = BANK_W'(Row1);
          part = 2'(Part1);
        end
        2'd2: begin
          row  = BANK_W'(Row2);
          part = 2'(Part2);
        end
        default: begin
          row  = BANK_W'(Row3);
          part = 2'(Part3);
        end
      endcase
    end

    assign start_bank[k] = bank_add(base_bank, row);
    assign start_word[k] = (part == 2'd0) ? '0 : (part == 2'd1) ? fill_unit : (fill_unit << 1);
    assign wrap_bank[k]  = bank_add(base_r, BANK_W'(Row0));
    assign wrap_word[k]  = (Part0 == 0) ? '0 : (Part0 == 1) ? unit_r : (unit_r << 1);
  end

  // Sweep the branch groups, M/4 clocks per frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active_r <= 1'b0;
    end else if (start) begin
      sweep_active_r <= 1'b1;
    end else if (sweep_active_r && (t_r == last_t_r)) begin
      sweep_active_r <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      t_r <= '0;
      b_r <= start_group;
      last_t_r <= BEAT_W'((fill_channels >> 2) - 1'b1);
      half_r <= BEAT_W'(fill_channels >> 3);
      unit_r <= fill_unit;
      row_last_r <= (fill_unit << 1) + fill_unit - 1'b1;
      base_r <= base_bank;
      tap_bank_r <= start_bank;
      tap_word_r <= start_word;
    end else if (sweep_active_r) begin
      t_r <= t_r + 1'b1;
      if (b_r == last_t_r) begin
        b_r <= '0;
        tap_bank_r <= wrap_bank;
        tap_word_r <= wrap_word;
      end else begin
        b_r <= b_r + 1'b1;
        for (int k = 0; k < NUM_TAPS; k++) begin
          if (tap_word_r[k] == row_last_r) begin
            tap_word_r[k] <= '0;
            tap_bank_r[k] <= bank_add(tap_bank_r[k], BANK_W'(1));
          end else begin
            tap_word_r[k] <= tap_word_r[k] + 1'b1;
          end
        end
      end
    end
  end

  // Upper half of the branches reads the mirrored coefficient word
  assign coef_mirror = b_r >= half_r;
  assign coef_addr   = COEF_WORD_W'(coef_mirror ? (last_t_r - b_r) : b_r);

  // History banks
  cor_pfb_hist u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .i_wr_valid(word_valid_r),
      .i_wr_bank(cur_bank_r),
      .i_wr_addr(word_r.word),
      .i_wr_x(word_r.x),
      .i_wr_y(word_r.y),
      .i_rd_valid(sweep_active_r),
      .i_rd_bank(tap_bank_r),
      .i_rd_addr(tap_word_r),
      .o_rd_x(hist_x),
      .o_rd_y(hist_y)
  );

  // Coefficients, loaded into the bank the next mode will not read
  cor_pfb_coef u_coef (
      .clk(clk),
      .rst_n(rst_n),
      .i_wr_valid(i_coef_wr_valid),
      .i_wr_addr(i_coef_wr_addr),
      .i_wr_data(i_coef_wr_data),
      .i_wr_mode(i_coef_wr_mode),
      .i_wr_bank(!next_active_r.coef_bank),
      .i_rd_valid(sweep_active_r),
      .i_rd_bank(next_active_r.coef_bank),
      .i_rd_addr(coef_addr),
      .i_rd_mirror(coef_mirror),
      .o_coef(coef)
  );

  // Multiply and sum
  cor_pfb_mac u_mac (
      .clk(clk),
      .i_hist_x(hist_x),
      .i_hist_y(hist_y),
      .i_coef(coef),
      .i_shift(filt_shift_r),
      .o_x(mac_x),
      .o_y(mac_y),
      .o_sat(mac_sat)
  );

  // Delay the beat markers to the filter output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_d_r <= '0;
    end else begin
      valid_d_r <= {valid_d_r[DELAY-2:0], sweep_active_r};
    end
  end

  always_ff @(posedge clk) begin
    sof_d_r <= {sof_d_r[DELAY-2:0], t_r == '0};
    eof_d_r <= {eof_d_r[DELAY-2:0], t_r == last_t_r};
  end

  assign valid_d = valid_d_r[DELAY-1];
  assign sof_d = sof_d_r[DELAY-1];
  assign eof_d = eof_d_r[DELAY-1];
  assign info_out = sof_d ? info_sweep_r : info_hold_r;

  always_comb begin
    sat_count = '0;
    for (int s = 0; s < NUM_SAMPLES; s++) begin
      sat_count = sat_count + SAT_EVENT_W'(mac_sat[s]);
    end
  end

  // Lane output and the active configuration switch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_lane_valid <= 1'b0;
      lane_valid_tail_r <= 1'b0;
      o_pfb_sat_count <= '0;
      o_frame_event <= 1'b0;
      sat_sticky_r <= 1'b0;
      active_r <= '{mode: RESET_MODE, default: '0};
      epoch_r <= '0;
      inv_active_r <= 1'b0;
    end else begin
      o_lane_valid <= valid_d;
      lane_valid_tail_r <= o_lane_valid;
      o_pfb_sat_count <= valid_d ? sat_count : '0;
      o_frame_event <= valid_d & eof_d;
      if (valid_d) begin
        sat_sticky_r <= (sat_sticky_r & !sof_d) | (|mac_sat);
      end
      if (valid_d && sof_d && info_out.first) begin
        active_r <= next_active_r;
        epoch_r  <= epoch_r + 1'b1;
      end
      if (ack_r) begin
        inv_active_r <= 1'b1;
      end else if (valid_d && eof_d && info_out.last_invalid && (state_r == SEQ_RUN)) begin
        inv_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_d && sof_d) begin
      info_hold_r <= info_sweep_r;
    end
    o_lane.x <= mac_x;
    o_lane.y <= mac_y;
    o_lane.sof <= sof_d;
    o_lane.eof <= eof_d;
    o_lane.frame <= info_out.frame;
    o_lane.epoch <= info_out.epoch;
    o_lane.mode <= info_out.mode;
    o_lane.flags.invalid <= info_out.invalid;
    o_lane.flags.gap <= info_out.gap;
    o_lane.flags.pfb_sat <= (sat_sticky_r & !sof_d) | (|mac_sat);
    o_lane.flags.fft_sat <= 1'b0;
  end

  assign o_chan_active = active_r;
  assign o_epoch = epoch_r;
  assign o_invalid_active = inv_active_r;

`ifndef SYNTHESIS
  // A frame starts only after the previous sweep has issued its last read
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (!sweep_active_r || (t_r == last_t_r)));

  // Frames stay longer than the pipeline, so one held frame record suffices
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ((fill_channels >> 2) > CHAN_CNT_W'(DELAY + 2)));

  // A mode stream begins with its first row
  assert property (@(posedge clk) disable iff (!rst_n)
      (word_valid_r && (word_r.word == '0)) |-> (word_r.mode_start == (row_idx_r == '0)));

  // No frame starts at the switch boundary
  assert property (@(posedge clk) disable iff (!rst_n) ack_r |-> !start);

  // The switch ack answers a request
  assert property (@(posedge clk) disable iff (!rst_n) i_switch_ack |-> o_switch_req);

  // Beats of a frame are contiguous
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (o_lane_valid && !o_lane.eof) |=> o_lane_valid && !o_lane.sof);

  // The active configuration follows the first frame of a new mode
  assert property (@(posedge clk) disable iff (!rst_n)
      (o_lane_valid && o_lane.sof) |-> (o_chan_active.mode == o_lane.mode));

  // Commit done only while pending
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> pending_r);

  // Tap k of branch group b reads word w of window row r with 3u r + w = 4u k + b
  for (genvar k = 0; k < NUM_TAPS; k++) begin : g_tap_row_check
    localparam int POS_W = 32;
    logic [POS_W-1:0] tap_row;
    logic [POS_W-1:0] tap_pos;
    logic [POS_W-1:0] branch_pos;

    assign tap_row = (tap_bank_r[k] >= base_r) ? POS_W'(tap_bank_r[k]) - POS_W'(base_r)
                                               : POS_W'(tap_bank_r[k]) + NUM_HIST_BANKS - POS_W'(base_r);
    assign tap_pos = 3 * POS_W'(unit_r) * tap_row + POS_W'(tap_word_r[k]);
    assign branch_pos = 4 * k * POS_W'(unit_r) + POS_W'(b_r);

    assert property (@(posedge clk) disable iff (!rst_n)
        sweep_active_r |-> (tap_row < WINDOW_HOPS) && (POS_W'(tap_word_r[k]) < 3 * POS_W'(unit_r))
        && (tap_pos == branch_pos));
  end
`endif

endmodule
