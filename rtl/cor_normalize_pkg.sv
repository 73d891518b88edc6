// Normalizer widths and constants

package cor_normalize_pkg;
  import cor_pkg::*;

  // Running statistics of one channel
  localparam int STATS_STAGES = 9;
  localparam int MEAN_FRAC = 8;
  localparam int MEAN_W = POW_W + MEAN_FRAC;
  localparam int VAR_W = 2 * POW_W;
  localparam int DIFF_W = POW_W + 1;
  localparam int LOG2_W = 4;

  typedef struct packed {
    logic valid;
    logic [MEAN_W-1:0] mean;
    logic [VAR_W-1:0] variance;
  } stats_t;

  localparam int STATS_W = $bits(stats_t);
  localparam int STATS_DEPTH = MAX_CHANNELS / FFT_LANES;
  localparam int STATS_ADDR_W = $clog2(STATS_DEPTH);

  // Reciprocal square root, 2^16 / sqrt(f) for f in [1, 4) by 1/64 steps
  localparam int RSQRT_W = 16;
  localparam int RSQRT_INDEX_W = 8;
  localparam int RSQRT_FIRST = 64;
  localparam int RSQRT_ENTRIES = 256 - RSQRT_FIRST;
  localparam int EXP_W = 5;
  localparam int OUT_SHIFT = RSQRT_W - $clog2(NORM_SCALE);

  // Table entry i holds round(2^16 / sqrt((i + 64.5) / 64))
  function automatic logic [RSQRT_W-1:0] rsqrt_entry(int index);
    real fraction;
    fraction = (real'(index + RSQRT_FIRST) + 0.5) / 64.0;
    return RSQRT_W'($rtoi(65536.0 / $sqrt(fraction) + 0.5));
  endfunction

  // Corner turn and ring
  localparam int TURN_DEPTH = 2 * STATS_DEPTH;
  localparam int TURN_ADDR_W = $clog2(TURN_DEPTH);
  localparam int TURN_WORD_W = FFT_LANES * SAMPLE_W;
  localparam int BURST_MAX_BEATS = 64;
  localparam int TILE_W = TIME_W - 4;
  localparam int OUTSTANDING_MAX = 16;

  // Spectral kurtosis sums of one channel
  localparam int SK_X_W = 16;
  localparam int SK_SHIFT_W = 5;
  localparam int SK_MEAN_MSB = 11;
  localparam int SK_CODE_W = 2;
  localparam int SK_LOG2_MIN = 8;
  localparam int SK_COUNT_W = SK_LOG2_MIN + 3;
  localparam int SK_S1_W = SK_X_W + SK_LOG2_MIN + 2;
  localparam int SK_S2_W = 2 * SK_X_W + SK_LOG2_MIN + 2;
  localparam int SK_BOUND_W = 16;
  localparam int SK_FRAC = 12;
  localparam int SK_ND_W = NT_W + NF_W;
  localparam int SK_LOG2_W = 4;

  // log2 of the window length of an N_sk code
  function automatic logic [SK_LOG2_W-1:0] sk_log2(logic [SK_CODE_W-1:0] code);
    return SK_LOG2_W'(SK_LOG2_MIN) + SK_LOG2_W'(code);
  endfunction

  typedef struct packed {
    logic [SK_SHIFT_W-1:0] shift;
    logic [SK_S1_W-1:0] s1;
    logic [SK_S2_W-1:0] s2;
  } sk_sums_t;

  typedef struct packed {
    logic [SK_S1_W-1:0] s1;
    logic [SK_S2_W-1:0] s2;
  } sk_close_t;

  localparam int SK_SUMS_W = $bits(sk_sums_t);
  localparam int SK_CLOSE_W = $bits(sk_close_t);

  // Window close test, on 26-bit limbs
  localparam int MUL_W = 26;
  localparam int SK_FLAG_WORD_W = 64;
  localparam int SK_FLAG_DEPTH = SK_WINDOWS * MAX_CHANNELS / SK_FLAG_WORD_W;
  localparam int SK_FLAG_ADDR_W = $clog2(SK_FLAG_DEPTH);

  // Zero-DM mean, floor(v / 3) = (v x 171) >> 9 exactly for v below 512
  localparam int ZDM_SUM_W = SAMPLE_W + CHAN_W + 1;
  localparam int ZDM_THIRD = 171;
  localparam int ZDM_THIRD_SHIFT = 9;
  localparam int ZDM_QUOTIENT_W = 9;

endpackage
