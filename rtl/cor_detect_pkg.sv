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

  // Cross products for full Stokes. The Baugh-Wooley array of a signed
  // 18 x 18 product keeps columns 7 to 35, counts column 6 twice and adds
  // -32, which centres the error of every product in -167 to +167. The
  // constant reaches down to column 5, so products are in units of 2^5 and
  // their two low bits are always set.
  localparam int CROSS_FULL_W = 2 * FFT_W;
  localparam int CROSS_KEEP_COL = 7;
  localparam int CROSS_CORRECTION = -32;
  localparam int CROSS_LSB = 5;
  localparam int CROSS_PRODUCT_W = CROSS_FULL_W - CROSS_LSB;
  localparam int CROSS_ERROR_MIN = -167;
  localparam int CROSS_ERROR_MAX = 167;
  localparam int CROSS_STAGES = 2;

  // Stokes terms of one channel at the power LSB. U and V are twice a sum of
  // two products, so they shift by one place less than the power.
  localparam int STOKES_W = POWER_W + 1;
  localparam int STOKES_SUM_W = CROSS_PRODUCT_W + 1;
  localparam int STOKES_CROSS_SHIFT = DETECT_SHIFT - 1 - CROSS_LSB;
  localparam int STOKES_Q_SUM_W = SQUARE_W + 2;
  localparam int STOKES_STAGES = CROSS_STAGES + 3;

  typedef logic [CROSS_PRODUCT_W-1:0] cross_row_t;

endpackage
