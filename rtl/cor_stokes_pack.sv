// Stokes scaling and beat packing of one context

module cor_stokes_pack
  import cor_pkg::*;
  import cor_stokes_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Finished channel sums
    input cor_stokes_in_t i_sums,

    // Formed beats, in the clock in which their last channel is packed
    output logic o_beat_valid,
    output cor_stokes_beat_t o_beat,

    // Close of a packet cut after its first beat, with the sample's flags
    output logic o_close,
    output cor_stokes_close_t o_close_flags,

    // Saturated values this clock
    output logic [SAT_COUNT_W-1:0] o_sat_count
);

  // Markers that travel with the channels
  typedef struct packed {
    logic [STOKES_COUNT_W-1:0] count;
    logic first;
    logic last;
    logic cut;
  } ctrl_t;

  // Side information that travels with the channels
  typedef struct packed {
    logic [TIME_W-1:0] sample;
    logic [STREAM_W-1:0] stream;
    cor_frame_flags_t flags;
  } side_t;

  // One channel after the shift
  typedef struct packed {
    cor_stokes_scaled_t v;
    cor_stokes_scaled_t u;
    cor_stokes_scaled_t q;
    logic i_clamped;
    cor_stokes_scaled_t i;
  } scaled_chan_t;

  ctrl_t in_ctrl;
  ctrl_t in_ctrl_r;
  side_t in_side_r;
  cor_stokes_sums_t [STOKES_LANES-1:0] in_chan_r;
  logic [STOKES_SHIFT_W-1:0] in_shift_r;
  logic [STOKES_SHIFT_W-1:0] held_shift_r;

  ctrl_t scale_ctrl_r;
  side_t scale_side_r;
  scaled_chan_t [STOKES_LANES-1:0] scaled_r;

  ctrl_t round_ctrl_r;
  side_t round_side_r;
  logic [STOKES_LANES-1:0][STOKES_CHAN_W-1:0] rounded_r;
  logic [STOKES_LANES-1:0][STOKES_VALUES-1:0] sat_r;

  logic [BEAT_CHANNELS-1:0][STOKES_CHAN_W-1:0] assembly_r;
  logic [BEAT_SLOT_W-1:0] fill_r;
  logic open_r;
  logic no_beat_r;
  logic sat_seen_r;
  logic [TIME_W-1:0] first_sample_r;
  logic [STREAM_W-1:0] first_stream_r;
  logic [SAT_COUNT_W-1:0] sat_count_r;

  logic [BEAT_SLOT_W:0] fill_sum;
  logic beat_full;
  logic closing;
  logic discard;
  logic sat_now;
  logic [SAT_COUNT_W-1:0] sat_total;
  logic [BEAT_CHANNELS-1:0] slot_written;
  logic [BEAT_CHANNELS-1:0][STOKES_COUNT_W-1:0] slot_lane;
  logic [BEAT_CHANNELS-1:0][STOKES_CHAN_W-1:0] beat_data;
  cor_stokes_tuser_t beat_user;

  // Register the sums, with the shift of the sample they belong to
  assign in_ctrl = '{
          count: i_sums.count,
          first: i_sums.first,
          last: i_sums.last,
          cut: i_sums.cut
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_ctrl_r    <= '0;
      held_shift_r <= '0;
    end else begin
      in_ctrl_r <= in_ctrl;
      if (i_sums.first) begin
        held_shift_r <= i_sums.shift;
      end
    end
  end

  always_ff @(posedge clk) begin
    in_chan_r  <= i_sums.chan;
    in_side_r  <= '{sample : i_sums.sample, stream: i_sums.stream, flags: i_sums.flags};
    in_shift_r <= i_sums.first ? i_sums.shift : held_shift_r;
  end

  // Shift every value, keeping the rounding bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_ctrl_r <= '0;
    end else begin
      scale_ctrl_r <= in_ctrl_r;
    end
  end

  always_ff @(posedge clk) begin
    scale_side_r <= in_side_r;
    for (int lane = 0; lane < STOKES_LANES; lane++) begin
      scaled_r[lane].i <= stokes_scale(STOKES_SUM_W'(in_chan_r[lane].i), in_shift_r);
      scaled_r[lane].i_clamped <= in_chan_r[lane].i_clamped;
      scaled_r[lane].q <= stokes_scale(in_chan_r[lane].q, in_shift_r);
      scaled_r[lane].u <= stokes_scale(in_chan_r[lane].u, in_shift_r);
      scaled_r[lane].v <= stokes_scale(in_chan_r[lane].v, in_shift_r);
    end
  end

  // Round, saturate and mark saturated values of valid lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_ctrl_r <= '0;
    end else begin
      round_ctrl_r <= scale_ctrl_r;
    end
  end

  always_ff @(posedge clk) begin
    round_side_r <= scale_side_r;
    for (int lane = 0; lane < STOKES_LANES; lane++) begin
      logic [STOKES_VALUE_W:0] i_out;
      logic [STOKES_VALUE_W:0] q_out;
      logic [STOKES_VALUE_W:0] u_out;
      logic [STOKES_VALUE_W:0] v_out;
      logic lane_valid;
      i_out = stokes_round_unsigned(scaled_r[lane].i);
      q_out = stokes_round_signed(scaled_r[lane].q);
      u_out = stokes_round_signed(scaled_r[lane].u);
      v_out = stokes_round_signed(scaled_r[lane].v);
      lane_valid = STOKES_COUNT_W'(lane) < scale_ctrl_r.count;
      rounded_r[lane] <= {
        v_out[STOKES_VALUE_W-1:0],
        u_out[STOKES_VALUE_W-1:0],
        q_out[STOKES_VALUE_W-1:0],
        i_out[STOKES_VALUE_W-1:0]
      };
      sat_r[lane] <= {
        v_out[STOKES_VALUE_W],
        u_out[STOKES_VALUE_W],
        q_out[STOKES_VALUE_W],
        i_out[STOKES_VALUE_W] || scaled_r[lane].i_clamped
      } & {STOKES_VALUES{lane_valid}};
    end
  end

  // Count saturated values
  always_comb begin
    sat_total = '0;
    for (int lane = 0; lane < STOKES_LANES; lane++) begin
      for (int value = 0; value < STOKES_VALUES; value++) begin
        sat_total = sat_total + SAT_COUNT_W'(sat_r[lane][value]);
      end
    end
  end

  assign sat_now   = sat_r != '0;

  // Place the channels from the fill position on. Slot k takes lane
  // (k - fill) mod 8, and the slots past the beat's end wrap into the next.
  assign fill_sum  = {1'b0, fill_r} + (BEAT_SLOT_W + 1)'(round_ctrl_r.count);
  assign beat_full = fill_sum[BEAT_SLOT_W];

  always_comb begin
    for (int slot = 0; slot < BEAT_CHANNELS; slot++) begin
      logic [BEAT_SLOT_W-1:0] lane;
      lane = BEAT_SLOT_W'(slot) - fill_r;
      slot_lane[slot] = STOKES_COUNT_W'(lane);
      slot_written[slot] = (32'(lane) < STOKES_LANES) && (STOKES_COUNT_W'(lane) < round_ctrl_r.count);
    end
  end

  always_comb begin
    for (int slot = 0; slot < BEAT_CHANNELS; slot++) begin
      beat_data[slot] = assembly_r[slot];
      if (slot_written[slot] && (BEAT_SLOT_W'(slot) >= fill_r)) begin
        beat_data[slot] = rounded_r[slot_lane[slot][BEAT_SLOT_W-2:0]];
      end
    end
  end

  // Close a started packet at a cut, and drop a sample cut before its first beat
  assign closing = round_ctrl_r.cut && open_r && !no_beat_r;
  assign discard = round_ctrl_r.cut && open_r && no_beat_r;

  // Fill the user field
  always_comb begin
    beat_user = '0;
    if (no_beat_r) begin
      beat_user.first  = 1'b1;
      beat_user.sample = first_sample_r;
      beat_user.stream = first_stream_r;
    end
    if (round_ctrl_r.last) begin
      beat_user.stokes_sat = sat_seen_r || sat_now;
      beat_user.invalid = round_side_r.flags.invalid;
      beat_user.gap = round_side_r.flags.gap;
      beat_user.pfb_sat = round_side_r.flags.pfb_sat;
      beat_user.fft_sat = round_side_r.flags.fft_sat;
    end
  end

  assign o_beat_valid = beat_full;
  assign o_beat = '{last: round_ctrl_r.last, user: beat_user, data: beat_data};
  assign o_sat_count = sat_count_r;

  // Pass the close to the merge, which forms the closing beat behind the
  // beats already formed
  assign o_close = closing;
  assign o_close_flags = '{
          stokes_sat: sat_seen_r,
          fft_sat: round_side_r.flags.fft_sat,
          pfb_sat: round_side_r.flags.pfb_sat,
          gap: round_side_r.flags.gap,
          invalid: round_side_r.flags.invalid
      };

  // Track the sample being packed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_r <= '0;
      open_r <= 1'b0;
      no_beat_r <= 1'b0;
      sat_seen_r <= 1'b0;
      sat_count_r <= '0;
    end else begin
      sat_count_r <= sat_total;
      if (round_ctrl_r.cut) begin
        fill_r <= '0;
        open_r <= 1'b0;
      end else begin
        fill_r <= fill_sum[BEAT_SLOT_W-1:0];
        if (round_ctrl_r.first) begin
          open_r <= 1'b1;
          no_beat_r <= 1'b1;
          sat_seen_r <= sat_now;
        end else begin
          sat_seen_r <= sat_seen_r || sat_now;
        end
        if (beat_full) begin
          no_beat_r <= 1'b0;
          if (round_ctrl_r.last) begin
            open_r <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (round_ctrl_r.first) begin
      first_sample_r <= round_side_r.sample;
      first_stream_r <= round_side_r.stream;
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < BEAT_CHANNELS; slot++) begin
      if (slot_written[slot]) begin
        assembly_r[slot] <= rounded_r[slot_lane[slot][BEAT_SLOT_W-2:0]];
      end
    end
  end

`ifndef SYNTHESIS
  logic [CUT_QUIET_W-1:0] quiet_r;

  // Count the quiet clocks owed after a cut
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_r <= '0;
    end else if (i_sums.cut) begin
      quiet_r <= CUT_QUIET_W'(CUT_QUIET_CLOCKS);
    end else if (quiet_r != '0) begin
      quiet_r <= quiet_r - 1'b1;
    end
  end

  // Input order from the detector
  a_cut_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_r != '0 |-> i_sums.count == '0 && !i_sums.first);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) round_ctrl_r.count <= STOKES_COUNT_W'(STOKES_LANES));
  a_first_closed :
  assert property (@(posedge clk) disable iff (!rst_n) round_ctrl_r.first |-> !open_r && fill_r == '0);
  a_channels_in_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_ctrl_r.count != '0 |-> open_r || round_ctrl_r.first);
  a_last_fills_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_ctrl_r.last |-> round_ctrl_r.count != '0 && fill_sum == (BEAT_SLOT_W + 1)'(BEAT_CHANNELS));
  a_cut_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_ctrl_r.cut |-> round_ctrl_r.count == '0 && !round_ctrl_r.first && !round_ctrl_r.last);

  // A beat holds one sample, and a packet opens with its first beat
  a_beat_open :
  assert property (@(posedge clk) disable iff (!rst_n) o_beat_valid |-> open_r);
  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n) o_close |-> !o_beat_valid);
  a_first_beat_not_last :
  assert property (@(posedge clk) disable iff (!rst_n) o_beat_valid |-> !(o_beat.user.first && o_beat.last));
  a_discard_partial :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !o_beat_valid);
  a_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(sat_total) <= STOKES_VALUES * 32'(round_ctrl_r.count));

  // Nothing formed in reset or in the first clock after it
  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !o_beat_valid && !o_close && o_sat_count == '0);
`endif

endmodule
