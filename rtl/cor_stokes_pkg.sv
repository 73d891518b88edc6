// Stokes output types

package cor_stokes_pkg;
  import cor_pkg::*;

  // Widths
  localparam int STOKES_LANES = FFT_LANES;
  localparam int STOKES_COUNT_W = $clog2(STOKES_LANES + 1);
  localparam int STOKES_SUM_W = 38;
  localparam int STOKES_SHIFT_W = 5;
  localparam int STREAM_W = 8;
  localparam int STOKES_VALUE_W = 16;
  localparam int STOKES_VALUES = 4;
  localparam int STOKES_CHAN_W = STOKES_VALUES * STOKES_VALUE_W;
  localparam int BEAT_CHANNELS = 8;
  localparam int BEAT_SLOT_W = $clog2(BEAT_CHANNELS);
  localparam int STOKES_TDATA_W = BEAT_CHANNELS * STOKES_CHAN_W;
  localparam int STOKES_TUSER_W = 48;
  localparam int STOKES_TID_W = INST_W;

  // Saturated values of one context in one clock, 0 to 16
  localparam int SAT_COUNT_W = $clog2(STOKES_LANES * STOKES_VALUES + 1);

  // Scaled value before rounding, clamped to 18 bits
  localparam int SCALED_W = STOKES_VALUE_W + 2;
  localparam int ROUNDED_W = SCALED_W + 1;

  // Flow control
  localparam int MERGE_BEATS = 4;
  localparam int MERGE_COUNT_W = $clog2(MERGE_BEATS + 1);
  localparam int MERGE_SLOT_W = $clog2(MERGE_BEATS);
  localparam int FIFO_BEATS = 32;
  localparam int FIFO_LEVEL_W = $clog2(FIFO_BEATS + 1);
  localparam int RESERVED_PER_INST = 2;
  localparam int RESERVED_W = $clog2(RESERVED_PER_INST + 1);
  localparam int GENERAL_BEATS = FIFO_BEATS - NUM_INST * RESERVED_PER_INST;

  // Quiet clocks after a cut. A closing beat waits behind the beats of its
  // instance in the merge buffer and must leave before the first beat of the
  // next sample, which needs 2 N_f more clocks of channels.
  localparam int CUT_QUIET_CLOCKS = 16;
  localparam int CUT_QUIET_W = $clog2(CUT_QUIET_CLOCKS + 1);

  // Next slot of a merge buffer
  function automatic logic [MERGE_SLOT_W-1:0] merge_slot_step(logic [MERGE_SLOT_W-1:0] slot);
    return (slot == MERGE_SLOT_W'(MERGE_BEATS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Finished sums of one channel
  typedef struct packed {
    logic signed [STOKES_SUM_W-1:0] v;  // V sum
    logic signed [STOKES_SUM_W-1:0] u;  // U sum
    logic signed [STOKES_SUM_W-1:0] q;  // Q sum
    logic i_clamped;  // I held at clamp
    logic [POW_W-1:0] i;  // I sum
  } cor_stokes_sums_t;

  // Detector context to Stokes unit, one clock. Channels fill lanes 0 up, a
  // clock never holds channels of two samples, and a sample's channel count
  // is a multiple of 8. A context presents no channels in the
  // CUT_QUIET_CLOCKS clocks after a cut.
  typedef struct packed {
    cor_stokes_sums_t [STOKES_LANES-1:0] chan;  // channel sums
    logic [STOKES_COUNT_W-1:0] count;  // valid lanes
    logic first;  // lane 0 holds channel 0
    logic last;  // last valid lane holds channel C - 1
    logic cut;  // stop or fault, no lanes valid
    logic [TIME_W-1:0] sample;  // sample number, with first
    logic [STREAM_W-1:0] stream;  // stream count, with first
    logic [STOKES_SHIFT_W-1:0] shift;  // Stokes shift, with first
    cor_frame_flags_t flags;  // sample flags, with last or cut
  } cor_stokes_in_t;

  // Stream user field
  typedef struct packed {
    logic zero;  // bit 47
    logic truncated;  // packet shorter or cut
    logic stokes_sat;  // value saturated
    logic fft_sat;  // FFT saturation
    logic pfb_sat;  // filter saturation
    logic gap;  // sample gap
    logic invalid;  // invalid frame
    logic first;  // first beat
    logic [STREAM_W-1:0] stream;  // stream count
    logic [TIME_W-1:0] sample;  // sample number
  } cor_stokes_tuser_t;

  // Sample flags of a closing beat
  typedef struct packed {
    logic stokes_sat;
    logic fft_sat;
    logic pfb_sat;
    logic gap;
    logic invalid;
  } cor_stokes_close_t;

  // Formed beat, 8 channels of {V, U, Q, I}
  typedef struct packed {
    logic last;
    cor_stokes_tuser_t user;
    logic [STOKES_TDATA_W-1:0] data;
  } cor_stokes_beat_t;

  // FIFO word
  typedef struct packed {
    logic [STOKES_TID_W-1:0] tid;
    cor_stokes_beat_t beat;
  } cor_stokes_word_t;

  localparam int STOKES_WORD_W = $bits(cor_stokes_word_t);

  // Value after the shift, with the bit below it for rounding and the OR of
  // every bit below that
  typedef struct packed {
    logic signed [SCALED_W-1:0] value;
    logic round;
    logic sticky;
  } cor_stokes_scaled_t;

  // Shift right by s with the rounding and sticky bits kept. The floor is
  // clamped to 18 bits, which keeps a value that cannot fit in 16 bits out of
  // range after the rounding increment. The sticky mask is decoded from the
  // shift beside the shifter, so the stage is no deeper than the shift.
  function automatic cor_stokes_scaled_t stokes_scale(logic signed [STOKES_SUM_W-1:0] sum,
                                                      logic [STOKES_SHIFT_W-1:0] shift);
    logic signed [STOKES_SUM_W:0] extended;
    logic signed [STOKES_SUM_W:0] shifted;
    logic [STOKES_SUM_W:0] below_round;
    logic signed [STOKES_SUM_W-1:0] floor_value;
    logic [STOKES_SUM_W-SCALED_W:0] upper;
    cor_stokes_scaled_t result;
    extended = $signed({sum, 1'b0});
    shifted = extended >>> shift;
    below_round = ~({(STOKES_SUM_W + 1) {1'b1}} << shift);
    floor_value = shifted[STOKES_SUM_W:1];
    result.round = shifted[0];
    result.sticky = |(extended & below_round);
    upper = floor_value[STOKES_SUM_W-1:SCALED_W-1];
    if ((upper == '0) || (upper == '1)) begin
      result.value = floor_value[SCALED_W-1:0];
    end else if (floor_value[STOKES_SUM_W-1]) begin
      result.value = {1'b1, {(SCALED_W - 1) {1'b0}}};
    end else begin
      result.value = {1'b0, {(SCALED_W - 1) {1'b1}}};
    end
    return result;
  endfunction

  // Output ranges
  localparam logic signed [ROUNDED_W-1:0] SIGNED_MAX = ROUNDED_W'(32767);
  localparam logic signed [ROUNDED_W-1:0] SIGNED_MIN = -ROUNDED_W'(32768);
  localparam logic signed [ROUNDED_W-1:0] UNSIGNED_MAX = ROUNDED_W'(65535);

  // Round to nearest with ties away from zero. A negative value steps up only
  // when more than half is below it, which needs the sticky bit.
  function automatic logic signed [ROUNDED_W-1:0] stokes_round(cor_stokes_scaled_t scaled);
    logic signed [ROUNDED_W-1:0] widened;
    logic increment;
    widened   = {scaled.value[SCALED_W-1], scaled.value};
    increment = scaled.round && (!scaled.value[SCALED_W-1] || scaled.sticky);
    return widened + ROUNDED_W'(increment);
  endfunction

  // Round and saturate to 16 bits, {saturated, value}
  function automatic logic [STOKES_VALUE_W:0] stokes_round_signed(cor_stokes_scaled_t scaled);
    logic signed [ROUNDED_W-1:0] rounded;
    rounded = stokes_round(scaled);
    if (rounded > SIGNED_MAX) begin
      return {1'b1, 16'h7FFF};
    end else if (rounded < SIGNED_MIN) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, rounded[STOKES_VALUE_W-1:0]};
  endfunction

  // The I sum is never negative, so only its upper bound applies and ties
  // round up
  function automatic logic [STOKES_VALUE_W:0] stokes_round_unsigned(cor_stokes_scaled_t scaled);
    logic signed [ROUNDED_W-1:0] rounded;
    rounded = stokes_round(scaled);
    if (rounded > UNSIGNED_MAX) begin
      return {1'b1, 16'hFFFF};
    end
    return {1'b0, rounded[STOKES_VALUE_W-1:0]};
  endfunction

endpackage
