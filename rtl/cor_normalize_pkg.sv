// Normalizer widths and constants

package cor_normalize_pkg;
  import cor_pkg::*;

  // Running statistics of one channel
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

endpackage
