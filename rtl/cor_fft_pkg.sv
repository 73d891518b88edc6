// FFT datapath types

package cor_fft_pkg;

  import cor_pkg::*;

  localparam int POS_W = 10;
  localparam int LOG2N_W = 4;
  localparam int WIDE_W = 48;
  localparam int R2_DELAY_STAGES = 10;
  localparam int SUB_W = 2;
  localparam int IQ18_W = 2 * FFT_W;

  typedef logic signed [WIDE_W-1:0] wide_t;

  // Both polarizations of one beat, pol 0 is X
  typedef cor_iq18_t [NUM_POL-1:0][FFT_LANES-1:0] fft_samples_t;

  // Beat inside the FFT with its saturation mark
  typedef struct packed {
    fft_samples_t smp;
    logic sat;
  } fft_word_t;

  localparam int WORD_W = $bits(fft_word_t);

  // Clamp to 18 bits, flag in the top bit
  function automatic logic [FFT_W:0] clamp(wide_t value);
    localparam wide_t MAX_VALUE = wide_t'((1 << (FFT_W - 1)) - 1);
    localparam wide_t MIN_VALUE = -wide_t'(1 << (FFT_W - 1));
    if (value > MAX_VALUE) begin
      return {1'b1, MAX_VALUE[FFT_W-1:0]};
    end
    if (value < MIN_VALUE) begin
      return {1'b1, MIN_VALUE[FFT_W-1:0]};
    end
    return {1'b0, value[FFT_W-1:0]};
  endfunction

  // Shift right with rounding half up
  function automatic wide_t round_shift(wide_t value, logic [5:0] shift);
    wide_t half;
    if (shift == '0) begin
      return value;
    end
    half = wide_t'(1) <<< (shift - 6'd1);
    return (value + half) >>> shift;
  endfunction

  // Halve with round half to even, adding bit 1 so that an odd value moves
  // toward the even neighbour
  function automatic logic signed [FFT_W+1:0] round_even_shift1(logic signed [FFT_W+1:0] value);
    logic signed [FFT_W+1:0] nudge;
    nudge = {{(FFT_W + 1) {1'b0}}, value[1]};
    return (value + nudge) >>> 1;
  endfunction

  // Clear the low bit of a value rounded half up when the dropped bits were
  // exactly one half, which turns the result into round half to even
  function automatic wide_t round_even_fix(wide_t shifted, logic tie);
    return {shifted[WIDE_W-1:1], shifted[0] & !tie};
  endfunction

  // Add or subtract two samples, then halve with round half to even or clamp
  function automatic logic [FFT_W:0] add_scaled(
      logic signed [FFT_W-1:0] first, logic signed [FFT_W-1:0] second, logic subtract, logic scale);
    localparam logic signed [FFT_W+1:0] HALVED_OVER = (FFT_W + 2)'((1 << FFT_W) - 1);
    logic signed [FFT_W+1:0] total;
    logic signed [FFT_W-1:0] halved;
    total = subtract ? (FFT_W + 2)'(first) - (FFT_W + 2)'(second) : (FFT_W + 2)'(first) + (FFT_W + 2)'(second);
    if (!scale) begin
      return clamp(wide_t'(total));
    end
    // Clamp the one halved value past the top, 2^17 from the difference of the
    // two extremes, with a compare on the sum to keep it off the rounding carry
    if (total == HALVED_OVER) begin
      return {1'b1, 1'b0, {(FFT_W - 1) {1'b1}}};
    end
    halved = FFT_W'(round_even_shift1(total));
    return {1'b0, halved};
  endfunction

  // Rotate by -j, clamping the negated part
  function automatic logic [IQ18_W:0] rotate_minus_j(cor_iq18_t value);
    logic [FFT_W:0] negated;
    negated = clamp(-wide_t'(value.i));
    return {negated[FFT_W], negated[FFT_W-1:0], value.q};
  endfunction

  // Reverse the low bits of an index
  function automatic logic [7:0] reverse_bits(logic [7:0] value, logic [3:0] width);
    logic [7:0] reversed;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      reversed[bit_index] = value[7-bit_index];
    end
    return reversed >> (4'd8 - width);
  endfunction

endpackage
