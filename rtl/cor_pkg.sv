// Coriander-FRB shared types

package cor_pkg;

  // Build sizes
  //
  // A reduced build for layout or proofs defines COR_MAX_SEGMENTS,
  // COR_QUEUE_DEPTH or COR_MAX_CLUSTERS (powers of two), and the widths
  // follow. The channel count stays at 4,096, because every mode up to
  // 4,096 channels is accepted by the registers and the units reset into it.
`ifndef COR_MAX_SEGMENTS
  `define COR_MAX_SEGMENTS 1024
`endif
`ifndef COR_QUEUE_DEPTH
  `define COR_QUEUE_DEPTH 256
`endif
`ifndef COR_MAX_CLUSTERS
  `define COR_MAX_CLUSTERS 16
`endif
  localparam int MAX_CHANNELS = 4096;
  localparam int MIN_CHANNELS = 256;
  localparam int CHAN_W = $clog2(MAX_CHANNELS);
  localparam int CHAN_CNT_W = CHAN_W + 1;
  localparam int NUM_INST = 4;
  localparam int INST_W = 2;
  localparam int QUEUE_DEPTH = `COR_QUEUE_DEPTH;
  localparam int MAX_SEGMENTS = `COR_MAX_SEGMENTS;
  localparam int SEG_W = $clog2(MAX_SEGMENTS);
  localparam int SEG_CNT_W = SEG_W + 1;
  localparam int NUM_LANES = 64;
  localparam int MAX_DM = 2048;
  localparam int DM_W = 11;
  localparam int DM_CNT_W = DM_W + 1;
  localparam int MAX_DELAY = 4096;
  localparam int DELAY_W = 12;
  localparam int BLOCK_SAMPLES = 256;
  localparam int ROW_SAMPLES = 64;
  localparam int TILE_SAMPLES = 16;
  localparam int RING_SAMPLES = 16384;
  localparam int RING_TILES = RING_SAMPLES / TILE_SAMPLES;
  localparam int MAX_NT = 256;
  localparam int MAX_NF = 16;
  localparam int MAX_CLUSTERS = `COR_MAX_CLUSTERS;
  localparam int MAX_BOXCAR_LOG2 = 7;

  // Channelizer
  localparam int NUM_POL = 2;
  localparam int NUM_TAPS = 12;
  localparam int NUM_HIST_BANKS = 17;
  localparam int WINDOW_HOPS = 16;
  localparam int INVALID_FRAMES = 12;
  localparam int ADC_SAMPLES = 3;
  localparam int FFT_LANES = 4;
  localparam int IQ_W = 8;
  localparam int ADC_DATA_W = ADC_SAMPLES * 2 * IQ_W;
  localparam int ADC_COUNT_W = 64;
  localparam int HIST_WORD_SAMPLES = 4;
  localparam int HIST_WORD_W = HIST_WORD_SAMPLES * 2 * IQ_W;
  localparam int MAX_HOP_WORDS = 3 * MAX_CHANNELS / 16;
  localparam int HOP_WORD_W = $clog2(MAX_HOP_WORDS);
  localparam int COEF_W = 18;
  localparam int COEF_ADDR_W = $clog2(6 * MAX_CHANNELS);
  localparam int PFB_ACC_W = 30;
  localparam int PFB_SHIFT_W = 4;
  localparam int FFT_W = 18;
  localparam int NUM_R2_STAGES = 12;
  localparam int FFT_SCALE_W = NUM_R2_STAGES + 2;
  localparam int GAIN_W = 16;
  localparam int REQ_SHIFT_W = 4;
  localparam int FRAME_W = 32;
  localparam int FRAME_TAG_W = 8;
  localparam int EPOCH_W = 8;

  // Ports
  localparam int CHAN_TDATA_W = FFT_LANES * NUM_POL * 2 * IQ_W;
  localparam int CHAN_TUSER_W = 16;
  localparam int DUMP_TDATA_W = 512;
  localparam int DUMP_TKEEP_W = DUMP_TDATA_W / 8;
  localparam int DUMP_TUSER_W = 4;
  localparam int DUMP_TID_W = INST_W;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam int MAX_READS = 16;
  localparam int MAX_WRITES = 8;
  localparam int FETCH_MAX_READS = 14;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;

  // Ring writer
  localparam int RING_BURST_BEATS = 16;
  localparam int SEG_LOG2_MIN = 16;
  localparam int SEG_LOG2_MAX = 26;
  localparam int SEG_LOG2_W = 5;
  localparam int SEG_BYTES_W = SEG_LOG2_MAX + 1;
  localparam int SLOT_SEQ_W = 32;

  // Search path
  localparam int NDM_W = DM_CNT_W;
  localparam int DM0_W = 20;
  localparam int DMSTEP_W = 12;
  localparam int DELAY_FRAC_BITS = 8;
  localparam int UFRAC_W = 16;
  localparam int NT_W = 9;
  localparam int NF_W = 5;
  localparam int LOAD_W = 24;
  localparam int LOAD_LIMIT = 15099494;
  localparam int CREDIT_W = 28;
  localparam int SNR_W = 16;
  localparam int SNR_FRAC_BITS = 8;
  localparam int RECORD_BEATS = 5;
  localparam int SAMPLE_W = 8;
  localparam int ACC_W = 20;
  localparam int TIME_W = 32;
  localparam int CAND_TIME_W = 48;

  // Channel count codes, in increasing M
  typedef enum logic [2:0] {
    MODE_256  = 3'd0,
    MODE_512  = 3'd1,
    MODE_768  = 3'd2,
    MODE_1024 = 3'd3,
    MODE_1536 = 3'd4,
    MODE_2048 = 3'd5,
    MODE_3072 = 3'd6,
    MODE_4096 = 3'd7
  } cor_mode_e;

  // Channel count of a size code
  function automatic logic [CHAN_CNT_W-1:0] mode_channels(cor_mode_e mode);
    unique case (mode)
      MODE_256:  return CHAN_CNT_W'(256);
      MODE_512:  return CHAN_CNT_W'(512);
      MODE_768:  return CHAN_CNT_W'(768);
      MODE_1024: return CHAN_CNT_W'(1024);
      MODE_1536: return CHAN_CNT_W'(1536);
      MODE_2048: return CHAN_CNT_W'(2048);
      MODE_3072: return CHAN_CNT_W'(3072);
      default:   return CHAN_CNT_W'(4096);
    endcase
  endfunction

  // Radix-3 stage in use
  function automatic logic mode_radix3(cor_mode_e mode);
    return mode inside {MODE_768, MODE_1536, MODE_3072};
  endfunction

  // log2 of the power-of-two factor of M
  function automatic logic [3:0] mode_log2(cor_mode_e mode);
    unique case (mode)
      MODE_256, MODE_768: return 4'd8;
      MODE_512, MODE_1536: return 4'd9;
      MODE_1024, MODE_3072: return 4'd10;
      MODE_2048: return 4'd11;
      default: return 4'd12;
    endcase
  endfunction

  // Channelizer configuration, shadow and active
  typedef struct packed {
    cor_mode_e mode;
    logic [FFT_SCALE_W-1:0] fft_scale;
    logic [PFB_SHIFT_W-1:0] pfb_shift;
    logic [REQ_SHIFT_W-1:0] req_shift;
    logic swap_coef;
    logic swap_gain;
    logic swap_delay;
  } cor_chan_cfg_t;

  // Configuration in force for the frames entering the FFT
  typedef struct packed {
    cor_mode_e mode;
    logic [FFT_SCALE_W-1:0] fft_scale;
    logic [PFB_SHIFT_W-1:0] pfb_shift;
    logic [REQ_SHIFT_W-1:0] req_shift;
    logic coef_bank;
    logic gain_bank;
    logic delay_bank;
  } cor_chan_active_t;

  // Memory client counts
  localparam int NUM_WR_CLIENTS = 7;
  localparam int NUM_RD_CLIENTS = 4;
  localparam int NUM_OWNERS = NUM_INST + 1;
  localparam int WR_RING = 0;
  localparam int WR_HIST = 5;
  localparam int WR_TREE = 6;
  localparam int RD_FETCH = 0;
  localparam int RD_HIST = 1;
  localparam int RD_DUMP = 2;
  localparam int RD_TREE = 3;
  localparam int OWNER_RING_IDX = NUM_INST;
  localparam int SAT_EVENT_W = 4;
  localparam int NUM_SAT_STAGES = NUM_R2_STAGES + 1;

  // Complex sample types
  typedef struct packed {
    logic signed [IQ_W-1:0] q;
    logic signed [IQ_W-1:0] i;
  } cor_iq8_t;

  typedef struct packed {
    logic signed [FFT_W-1:0] q;
    logic signed [FFT_W-1:0] i;
  } cor_iq18_t;

  // Frame flags carried with every frame
  typedef struct packed {
    logic invalid;
    logic gap;
    logic pfb_sat;
    logic fft_sat;
  } cor_frame_flags_t;

  // Ingest to filter: one 4-sample history word of both polarizations
  typedef struct packed {
    cor_iq8_t [HIST_WORD_SAMPLES-1:0] x;
    cor_iq8_t [HIST_WORD_SAMPLES-1:0] y;
    logic [HOP_WORD_W-1:0] word;
    logic hop_last;
    logic mode_start;
    logic gap;
  } cor_hop_word_t;

  // Filter to FFT and FFT to detector and requantizer: 4 lanes of both polarizations
  typedef struct packed {
    cor_iq18_t [FFT_LANES-1:0] x;
    cor_iq18_t [FFT_LANES-1:0] y;
    logic sof;
    logic eof;
    logic [FRAME_W-1:0] frame;
    logic [EPOCH_W-1:0] epoch;
    cor_mode_e mode;
    cor_frame_flags_t flags;
  } cor_lane_beat_t;

  // Requantizer to output FIFO and ring writer
  typedef struct packed {
    logic [CHAN_TDATA_W-1:0] data;
    logic sof;
    logic eof;
    logic [FRAME_W-1:0] frame;
    logic [EPOCH_W-1:0] epoch;
    cor_frame_flags_t flags;
    logic req_sat;
  } cor_req_beat_t;

  // Inversion stream user field
  typedef struct packed {
    logic [1:0] reserved;
    logic req_sat;
    logic fft_sat;
    logic pfb_sat;
    logic gap;
    logic invalid;
    logic sof;
    logic [FRAME_TAG_W-1:0] frame;
  } cor_chan_tuser_t;

  // Memory clients
  typedef enum logic [AXI_ID_W-1:0] {
    CLIENT_RING = 4'd0,
    CLIENT_FB0 = 4'd1,
    CLIENT_FB1 = 4'd2,
    CLIENT_FB2 = 4'd3,
    CLIENT_FB3 = 4'd4,
    CLIENT_HIST_WR = 4'd5,
    CLIENT_TREE_WR = 4'd6,
    CLIENT_FETCH = 4'd8,
    CLIENT_HIST_RD = 4'd9,
    CLIENT_DUMP = 4'd10,
    CLIENT_TREE_RD = 4'd11
  } cor_client_e;

  // Window owners
  typedef enum logic [2:0] {
    OWNER_INST0 = 3'd0,
    OWNER_INST1 = 3'd1,
    OWNER_INST2 = 3'd2,
    OWNER_INST3 = 3'd3,
    OWNER_RING  = 3'd4
  } cor_owner_e;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_ADDR_W-1:0] size;
  } cor_window_t;

  // Burst request from a client, len is beats minus one
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0] len;
    cor_owner_e owner;
  } cor_mem_req_t;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } cor_axi_resp_e;

  // Segment table entry
  typedef struct packed {
    logic [SLOT_SEQ_W-1:0] seq;
    logic [FRAME_W-1:0] head_frame;
    logic [FRAME_W-1:0] tail_frame;
    logic tail_done;
    logic [FRAME_W-1:0] first_frame;
    logic [SEG_BYTES_W-1:0] frame_offset;
    logic [SEG_BYTES_W-1:0] valid_bytes;
    logic [EPOCH_W-1:0] epoch;
    logic written;
    logic dropped;
    logic [NUM_INST-1:0] pins;
  } cor_seg_entry_t;

  // Instance states and faults
  typedef enum logic [1:0] {
    INST_IDLE = 2'd0,
    INST_RUNNING = 2'd1,
    INST_FAULTED = 2'd2
  } cor_inst_state_e;

  typedef enum logic [2:0] {
    FAULT_NONE = 3'd0,
    FAULT_WINDOW = 3'd1,
    FAULT_AXI_RESP = 3'd2,
    FAULT_OVERRUN = 3'd3,
    FAULT_PLAN = 3'd4
  } cor_fault_e;

  // Commit results
  typedef enum logic [3:0] {
    COMMIT_OK = 4'd0,
    COMMIT_RANGE = 4'd1,
    COMMIT_LOAD = 4'd2,
    COMMIT_DELAY = 4'd3,
    COMMIT_STEP = 4'd4,
    COMMIT_NF = 4'd5,
    COMMIT_WINDOW_SIZE = 4'd6,
    COMMIT_WINDOW_OVERLAP = 4'd7,
    COMMIT_QUOTA = 4'd8,
    COMMIT_BUSY = 4'd9,
    COMMIT_FETCH = 4'd10,
    COMMIT_PLAN = 4'd11
  } cor_commit_e;

  // Tree dedispersion configuration of an instance
  localparam int ENTRY_IDX_W = 17;
  localparam int PLAN_CHAN_W = 13;
  localparam int OFFSET_W = 32;
  localparam int PLAN_OFFSET_LSB = 6;
  localparam int STATE_OFFSET_LSB = 12;

  typedef struct packed {
    logic tree;
    logic [PLAN_CHAN_W-1:0] chans;
    logic [ENTRY_IDX_W-1:0] entries;
    logic [OFFSET_W-1:PLAN_OFFSET_LSB] plan_offset;
    logic [OFFSET_W-1:STATE_OFFSET_LSB] state_offset;
  } cor_tree_cfg_t;

  // Per-instance search configuration
  typedef struct packed {
    logic [NDM_W-1:0] ndm;
    logic [DM0_W-1:0] dm0;
    logic [DMSTEP_W-1:0] dm_step;
    logic [NT_W-1:0] nt;
    logic [NF_W-1:0] nf;
    logic [3:0] norm_log2;
    logic [1:0] sk_code;
    logic sk_enable;
    logic zero_dm;
    logic [15:0] sk_low;
    logic [15:0] sk_high;
    logic [SNR_W-1:0] snr_thresh;
    logic [SNR_W-1:0] dump_thresh;
    logic [4:0] box_shift;
    logic [3:0] warmup;
    logic [7:0] dm_tol;
    logic [7:0] time_tol;
    logic [1:0] width_tol;
    logic [7:0] block_quota;
    cor_window_t window;
    logic [SEG_CNT_W-1:0] pin_quota;
    logic [15:0] token_rate;
    logic [SEG_CNT_W-1:0] token_depth;
    logic [15:0] dump_pre;
    logic [15:0] dump_post;
    cor_tree_cfg_t tree;
  } cor_inst_cfg_t;

  // Candidate record, four register words
  typedef struct packed {
    logic [15:0] dm_extent;
    logic [15:0] peaks;
    logic [SNR_W-1:0] snr;
    logic [1:0] reserved_lo;
    logic [2:0] width_log2;
    logic [DM_W-1:0] dm;
    logic [15:0] reserved_hi;
    logic [CAND_TIME_W-1:0] sample;
  } cor_cand_t;

  // Search path stream types
  localparam int POW_W = 32;
  localparam int DETECT_SHIFT = 12;
  localparam int NORM_SCALE = 16;
  localparam int QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int DRAIN_LANES = 16;
  // Sweep of a tree trial from the top to the bottom of the band, in samples
  localparam int SWEEP_W = 13;

  // Detector to normalizer, 4 adjacent instance channels
  typedef struct packed {
    logic [FFT_LANES-1:0][POW_W-1:0] power;
    logic [CHAN_W-1:0] chan;
    logic [TIME_W-1:0] sample;
    logic sos;
    logic eos;
    logic excise;
  } cor_pow_beat_t;

  // Engine to boxcar, 16 samples of one DM row
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [TIME_W-1:0] block;
    logic [DM_W-1:0] dm;
    logic [1:0] row;
    logic [1:0] part;
    logic last_of_dm;
    logic last_of_job;
    logic last_of_block;
    logic stale;
    logic [SWEEP_W-1:0] sweep;
    logic signed [DRAIN_LANES-1:0][ACC_W-1:0] sum;
  } cor_drain_beat_t;

  typedef enum logic [1:0] {
    EVENT_PEAK = 2'd0,
    EVENT_DM_END = 2'd1,
    EVENT_BLOCK_END = 2'd2,
    EVENT_STREAM_END = 2'd3
  } cor_event_e;

  // Boxcar to sifter
  typedef struct packed {
    cor_event_e kind;
    logic [INST_W-1:0] inst;
    logic [TIME_W-1:0] block;
    logic [DM_W-1:0] dm;
    logic [CAND_TIME_W-1:0] sample;
    logic [2:0] width_log2;
    logic [SNR_W-1:0] snr;
    logic [SWEEP_W-1:0] sweep;
  } cor_peak_t;

  // Sifter to ring, trigger request
  typedef struct packed {
    logic [INST_W-1:0] inst;
    cor_cand_t cand;
    logic [SWEEP_W-1:0] sweep;
  } cor_trig_t;

  // Trigger request outcome, in the order the checks are made
  typedef enum logic [2:0] {
    TRIG_OK = 3'd0,
    TRIG_RING_OFF = 3'd1,
    TRIG_INST_OFF = 3'd2,
    TRIG_BUSY = 3'd3,
    TRIG_QUOTA = 3'd4,
    TRIG_TOKENS = 3'd5,
    TRIG_NO_SLOT = 3'd6,
    TRIG_FIFO_FULL = 3'd7
  } cor_trig_refuse_e;

  // Spectral kurtosis flag lookup, one word of 32 instance channels of one window
  localparam int SK_WINDOWS = 64;
  localparam int SK_WINDOW_W = 6;
  localparam int SK_WORD_CHANNELS = 32;
  localparam int SK_WORD_W = CHAN_W - 5;
  localparam int SK_LOOKUP_LATENCY = 2;

  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [SK_WINDOW_W-1:0] window;
    logic [SK_WORD_W-1:0] word;
  } cor_sk_req_t;

  // Dedispersion job
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [TIME_W-1:0] block;
    logic [DM_W-1:0] dm_lo;
    logic [6:0] trials;
  } cor_job_t;

endpackage
