// Dedispersion engine types

package cor_dedisp_pkg;
  import cor_pkg::*;

  // Engine sizes
  localparam int BLOCK_CHANS = 32;
  localparam int BLOCK_GROUPS = BLOCK_CHANS / FFT_LANES;
  localparam int BLOCK_CHAN_W = $clog2(BLOCK_CHANS);
  localparam int GROUP_W = $clog2(BLOCK_GROUPS);
  localparam int CBLOCK_W = CHAN_W - BLOCK_CHAN_W + 1;
  localparam int TRIAL_W = 7;
  localparam int TRIAL_IDX_W = 6;
  localparam int JOB_IDX_W = 6;
  localparam int BLOCK_W = TIME_W - 8;
  localparam int BDM_W = DM0_W + 1;

  // A rounded delay can reach MAX_DELAY itself, one past the range of DELAY_W
  localparam int ENGINE_DELAY_W = $clog2(MAX_DELAY + 1);
  localparam int WIN_SAMPLES = 1024;
  localparam int WIN_ADDR_W = $clog2(WIN_SAMPLES);
  localparam int WIN_UNITS = WIN_SAMPLES / TILE_SAMPLES;
  localparam int UNIT_W = $clog2(WIN_UNITS);
  localparam int WIN_BANKS = 8;
  localparam int WIN_BANK_W = $clog2(WIN_BANKS);
  localparam int WIN_DEPTH = BLOCK_GROUPS * WIN_UNITS / WIN_BANKS;
  localparam int WIN_DEPTH_W = $clog2(WIN_DEPTH);
  localparam int UNIT_BITS = TILE_SAMPLES * SAMPLE_W;
  localparam int ROW_UNITS = ROW_SAMPLES / TILE_SAMPLES + 1;
  localparam int REL_TILE_W = 10;
  localparam int NUM_ACC_BANKS = 3;
  localparam int ACC_BANK_W = 2;
  localparam int ACC_DEPTH = NUM_LANES * 2;
  localparam int ACC_ADDR_W = $clog2(ACC_DEPTH);
  localparam int ACC_ROW_W = NUM_LANES * ACC_W;
  localparam int DRAIN_PARTS = NUM_LANES / DRAIN_LANES;
  localparam int RUN_BEATS = 16;
  localparam int RUN_W = $clog2(RUN_BEATS + 1);

  // Credit in half engine clocks, held within plus and minus the largest job
  localparam int CREDIT_FRAC_W = 23;
  localparam int COST_W = 22;
  localparam int CREDIT_BITS = COST_W + 2;
  localparam int CREDIT_LIMIT = 1 << 21;

  // Channels of an instance from M and N_f
  function automatic logic [CHAN_CNT_W-1:0] inst_chans(cor_mode_e mode, logic [NF_W-1:0] nf);
    logic [CHAN_CNT_W-1:0] channels;
    logic [CHAN_CNT_W-1:0] third;
    third = CHAN_CNT_W'(1) << mode_log2(mode);
    channels = mode_channels(mode);
    unique case (nf)
      5'd1: return channels;
      5'd2: return channels >> 1;
      5'd3: return third;
      5'd4: return channels >> 2;
      5'd6: return third >> 1;
      5'd8: return channels >> 3;
      5'd12: return third >> 2;
      5'd16: return channels >> 4;
      default: return channels;
    endcase
  endfunction

  // One granted job with the block configuration it runs with
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [BLOCK_W-1:0] block;
    logic [DM_W-1:0] dm_lo;
    logic [TRIAL_W-1:0] trials;
    logic last_of_block;
    logic [BDM_W-1:0] bdm_lo;
    logic [DMSTEP_W-1:0] dm_step;
    logic [CHAN_CNT_W-1:0] chans;
    logic [NF_W-1:0] nf;
    logic [1:0] sk_code;
    logic [AXI_ADDR_W-1:0] base;
    logic delay_bank;
  } cor_dedisp_job_t;

  // Channel block loaded into one half of the window buffer, for a direct
  // job or as a tree job's leaves
  typedef struct packed {
    cor_dedisp_job_t job;
    logic [CBLOCK_W-1:0] cblock;
    logic [BLOCK_CHAN_W:0] nchan;
    logic first_of_job;
    logic last_of_job;
    logic leaf;
  } cor_dedisp_task_t;

  // Window place of one issued read
  typedef struct packed {
    logic half;
    logic [REL_TILE_W-1:0] tile;
    logic [GROUP_W-1:0] group;
  } cor_dedisp_read_t;

  // Job fields that the drain needs, and whether its rows are tree roots
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [BLOCK_W-1:0] block;
    logic [DM_W-1:0] dm_lo;
    logic [TRIAL_W-1:0] trials;
    logic last_of_block;
    logic tree;
  } cor_dedisp_tag_t;

  // Full accumulator bank waiting for the drain
  typedef struct packed {
    cor_dedisp_tag_t job;
    logic [ACC_BANK_W-1:0] bank;
  } cor_dedisp_done_t;

endpackage
