// Boxcar stage types and constants

package cor_boxcar_pkg;
  import cor_pkg::*;

  localparam int NUM_WIDTHS = MAX_BOXCAR_LOG2 + 1;
  localparam int HIST_SAMPLES = 128;
  localparam int Y_W = 16;
  localparam int PREFIX_W = 24;
  localparam int HIST_BEAT_SAMPLES = AXI_DATA_W / Y_W;
  localparam int HIST_BEATS = HIST_SAMPLES / HIST_BEAT_SAMPLES;
  localparam int HIST_PASSES = HIST_SAMPLES / DRAIN_LANES;
  localparam int WINDOW_SAMPLES = HIST_SAMPLES + DRAIN_LANES;
  localparam int ROWS_PER_BLOCK = BLOCK_SAMPLES / ROW_SAMPLES;
  localparam int PARTS_PER_ROW = ROW_SAMPLES / DRAIN_LANES;

  // Running statistics, mean with 8 and variance with 16 fraction bits
  localparam int MEAN_W = 32;
  localparam int VAR_W = 56;
  localparam int SUM_W = 28;
  localparam int SQ_SUM_W = 48;
  localparam int RSQRT_W = 16;
  localparam int RSQRT_EXP_W = 6;
  localparam int RSQRT_INDEX_W = 8;
  localparam int STAT_LOG2 = 3;
  localparam int WB_RECORDS_W = 3;
  localparam int ROW_IDX_W = 6;
  localparam int EVENT_DEPTH = 32;
  localparam int EVENT_LEVEL_W = $clog2(EVENT_DEPTH + 1);

  // Warm-up blocks of a trial, W + ceil(sweep / 256), at most 15 + 32
  localparam int BLOCK_SAMPLES_LOG2 = $clog2(BLOCK_SAMPLES);
  localparam int SWEEP_BLOCKS_W = SWEEP_W - BLOCK_SAMPLES_LOG2 + 1;
  localparam int WARM_W = SWEEP_BLOCKS_W;

  // Width scores, A_w x 2^19 / sqrt(w)
  localparam int SCORE_W = 44;
  localparam int SCORE_SHIFT = 19;
  localparam int SQRT1_2_Q16 = 46341;
  localparam int PRODUCT_W = SCORE_W + RSQRT_W;

  // Statistics beat of a record
  typedef struct packed {
    logic [RSQRT_EXP_W-1:0] rsqrt_exp;
    logic [RSQRT_W-1:0] rsqrt;
    logic [VAR_W-1:0] variance;
    logic signed [MEAN_W-1:0] mean;
  } cor_box_stats_t;

  localparam int STATS_W = $bits(cor_box_stats_t);

  // Context that travels with every beat of the pipeline
  typedef struct packed {
    logic drop;
    logic cut;
    logic fresh;
    logic seed;
    logic pair;
    logic first;
    logic last;
    logic [INST_W-1:0] inst;
    logic [TIME_W-1:0] block;
    logic [DM_W-1:0] dm;
    logic [1:0] row;
    logic [1:0] part;
    logic last_of_block;
    logic peak_ok;
    logic [4:0] shift;
    logic [SNR_W-1:0] thresh;
    logic [RSQRT_W-1:0] rsqrt;
    logic [RSQRT_EXP_W-1:0] rsqrt_exp;
    logic [SWEEP_W-1:0] sweep;
  } cor_box_tag_t;

  // Mark a beat of an instance that restarts in this clock, its record is
  // then not written back while its events still go out
  function automatic cor_box_tag_t restart_mark(cor_box_tag_t tag, logic [NUM_INST-1:0] restart);
    cor_box_tag_t marked;
    marked = tag;
    marked.cut = tag.cut || restart[tag.inst];
    return marked;
  endfunction

  // Write-back beat with its record
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [DM_W-1:0] dm;
    logic drop;
    logic last;
    logic [AXI_DATA_W-1:0] data;
  } cor_box_wb_t;

  // Block settings, taken when the engine starts the block
  typedef struct packed {
    logic [NDM_W-1:0] ndm;
    logic [DM0_W-1:0] dm0;
    logic [DMSTEP_W-1:0] dm_step;
    logic [SNR_W-1:0] thresh;
    logic [4:0] shift;
    logic [3:0] warmup;
  } cor_box_block_cfg_t;

  // Blocks an instance can have started ahead of the boxcar's first row of
  // the oldest, at most 3 jobs in the engine
  localparam int BLOCK_SLOTS = 4;
  localparam int BLOCK_SLOT_W = $clog2(BLOCK_SLOTS);

  // Integer square root of a constant
  function automatic longint unsigned const_isqrt(longint unsigned value);
    longint unsigned root;
    longint unsigned bit_value;
    longint unsigned rest;
    root = 0;
    rest = value;
    bit_value = 64'd1 << 62;
    while (bit_value > value) bit_value = bit_value >> 2;
    while (bit_value != 0) begin
      if (rest >= root + bit_value) begin
        rest = rest - (root + bit_value);
        root = (root >> 1) + bit_value;
      end else begin
        root = root >> 1;
      end
      bit_value = bit_value >> 2;
    end
    return root;
  endfunction

  // Reciprocal square root table, entry {odd, f} = floor(2^16 / sqrt(x)) for
  // x = (1 + f / 128) x (odd ? 2 : 1), clamped to 16 bits
  typedef logic [RSQRT_W-1:0] cor_rsqrt_table_t[2**RSQRT_INDEX_W];

  function automatic cor_rsqrt_table_t rsqrt_table();
    cor_rsqrt_table_t table_value;
    for (int index = 0; index < 2 ** RSQRT_INDEX_W; index++) begin
      longint unsigned scaled;
      longint unsigned root;
      scaled = (64'd1 << 39) / ((64'd128 + 64'(index % 128)) * ((index >= 128) ? 64'd2 : 64'd1));
      root = const_isqrt(scaled);
      table_value[index] = (root > 64'hFFFF) ? 16'hFFFF : RSQRT_W'(root);
    end
    return table_value;
  endfunction

  localparam cor_rsqrt_table_t RSQRT_TABLE = rsqrt_table();

  // Record prefetch and write-back, deep enough for one record per 16 clocks
  // at a memory latency of 100 clocks
  localparam int LIST_DEPTH = 8;
  localparam int LIST_W = $clog2(LIST_DEPTH);
  localparam int TABLE_DEPTH = 16;
  localparam int TABLE_W = $clog2(TABLE_DEPTH);
  localparam int REC_BEAT_W = 3;
  localparam int RECORD_BYTES = RECORD_BEATS * BEAT_BYTES;
  localparam int PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int RECORDS_OFFSET_LOG2 = 14;

  // Blocks started by the engine and not yet reached by the prefetch
  localparam int ORDER_DEPTH = 16;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);
  localparam int ORDER_TAG_W = 4;

  // Record history loader
  localparam int LOAD_PASS_W = $clog2(HIST_PASSES);

  // Instance channels C = M / N_f, indexed by {size code, N_f}
  typedef logic [CHAN_CNT_W-1:0] cor_chan_table_t[8*(2**NF_W)];

  function automatic cor_chan_table_t chan_table();
    cor_chan_table_t table_value;
    for (int index = 0; index < 8 * (2 ** NF_W); index++) begin
      int mode;
      int nf;
      int channels;
      mode = index / (2 ** NF_W);
      nf   = index % (2 ** NF_W);
      case (mode)
        0: channels = 256;
        1: channels = 512;
        2: channels = 768;
        3: channels = 1024;
        4: channels = 1536;
        5: channels = 2048;
        6: channels = 3072;
        default: channels = 4096;
      endcase
      table_value[index] = (nf == 0) ? '0 : CHAN_CNT_W'(channels / nf);
    end
    return table_value;
  endfunction

  localparam cor_chan_table_t CHAN_TABLE = chan_table();

  // Byte address of a record, B + 16,384 C + 320 d
  function automatic logic [AXI_ADDR_W-1:0] record_addr(
      logic [AXI_ADDR_W-1:0] base, logic [CHAN_CNT_W-1:0] channels, logic [DM_W-1:0] dm);
    return base + (AXI_ADDR_W'(channels) << RECORDS_OFFSET_LOG2) + (AXI_ADDR_W'(dm) << 8) + (AXI_ADDR_W'(dm) << 6);
  endfunction

  // Beats of a record before the next 4 KB page, at most the whole record
  function automatic logic [REC_BEAT_W-1:0] record_first_beats(logic [DM_W-1:0] dm);
    logic [5:0] page_beat;
    logic [6:0] to_end;
    page_beat = 6'((DM_W + 3)'(dm) * (DM_W + 3)'(RECORD_BEATS));
    to_end = 7'(PAGE_BEATS) - 7'(page_beat);
    return (to_end < 7'(RECORD_BEATS)) ? REC_BEAT_W'(to_end) : REC_BEAT_W'(RECORD_BEATS);
  endfunction

endpackage
