// Detector widths and squarer truncation

package cor_detect_pkg;
  import cor_pkg::*;

  // Magnitude of an 18-bit sample, 18 bits because -2^17 has magnitude 2^17
  localparam int MAG_W = FFT_W;

  // Squarer truncation. The partial-product array of a 36-bit square keeps
  // columns 8 to 35 and adds column 7 doubled. The error of one square lies in
  // -233 to +199 (over every magnitude 0 to 2^17), so the four squares of a
  // channel err by less than 932, below a quarter of the 2^12 power LSB.
  localparam int SQUARE_DROP_COLS = 8;
  localparam int SQUARE_W = 2 * MAG_W - SQUARE_DROP_COLS - 1;

  // Channel power after the 2^-DETECT_SHIFT scale, at most 2^24
  localparam int POWER_SHIFT = DETECT_SHIFT - SQUARE_DROP_COLS;
  localparam int POWER_SUM_W = SQUARE_W + 2;
  localparam int POWER_W = POWER_SUM_W - POWER_SHIFT;

  // Sum of up to 4 lanes, and of up to MAX_NF channels
  localparam int PART_W = POWER_W + 2;
  localparam int GROUP_W = POWER_W + $clog2(MAX_NF);

  // Integrator memory, one word of 4 instance channels
  localparam int ACC_DEPTH = MAX_CHANNELS / FFT_LANES;
  localparam int ACC_ADDR_W = $clog2(ACC_DEPTH);
  localparam int ACC_WORD_W = FFT_LANES * POW_W;

  // Position of a lane inside a group of MAX_NF beats
  localparam int POS_W = $clog2(FFT_LANES * MAX_NF);
  localparam int GROUP_BEAT_W = $clog2(MAX_NF);

endpackage
