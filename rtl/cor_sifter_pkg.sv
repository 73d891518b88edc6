// Candidate sifter types

package cor_sifter_pkg;
  import cor_pkg::*;

  localparam int CLUSTER_W = $clog2(MAX_CLUSTERS);
  localparam int EVENT_FIFO_DEPTH = 32;
  localparam int TRIG_FIFO_DEPTH = 4;
  localparam int PEAK_COUNT_W = 16;
  localparam int QUOTA_W = 8;
  localparam int SPAN_W = CAND_TIME_W + 2;
  localparam int DM_SPAN_W = DM_W + 2;
  localparam int WIDTH_MASK_W = 8;
  localparam int REACH_W = WIDTH_MASK_W + 1;

  // Open cluster, samples lo to hi are the hull of its peaks
  typedef struct packed {
    logic [DM_W-1:0] last_dm;
    logic [DM_W-1:0] min_dm;
    logic [DM_W-1:0] max_dm;
    logic [CAND_TIME_W-1:0] lo;
    logic [CAND_TIME_W-1:0] hi;
    logic [CAND_TIME_W-1:0] best_sample;
    logic [DM_W-1:0] best_dm;
    logic [2:0] best_width;
    logic [SNR_W-1:0] best_snr;
    logic [SWEEP_W-1:0] best_sweep;
    logic [PEAK_COUNT_W-1:0] peaks;
  } cor_cluster_t;

  // Blocks an instance can have started ahead of the sifter's first event of
  // the oldest, the engine's 3 jobs and the events still in the boxcar
  localparam int BLOCK_SLOTS = 8;
  localparam int BLOCK_SLOT_W = $clog2(BLOCK_SLOTS);

  // Tolerances, quota and dump threshold, taken when the engine starts a block
  typedef struct packed {
    logic [7:0] dm_tol;
    logic [7:0] time_tol;
    logic [1:0] width_tol;
    logic [7:0] block_quota;
    logic [SNR_W-1:0] dump_thresh;
  } cor_sift_cfg_t;

  // Peak reach for the cluster match, taken from the event and its block's
  // tolerances one clock ahead. The DM range and the first sample are two's
  // complement, because the tolerance can take them below zero.
  typedef struct packed {
    logic [DM_SPAN_W-1:0] dm_lo;
    logic [DM_SPAN_W-1:0] dm_hi;
    logic [SPAN_W-1:0] first;
    logic [SPAN_W-1:0] last;
    logic [2:0] width_log2;
    logic [1:0] width_tol;
    logic block_end;
  } cor_sift_probe_t;

  // Lowest set bit of a cluster mask
  function automatic logic [MAX_CLUSTERS-1:0] lowest_one(logic [MAX_CLUSTERS-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  // Candidate of a closed cluster, which leaves the hull, the last DM and the
  // sweep behind
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cor_cand_t cluster_cand(cor_cluster_t cluster);
    /* verilator lint_on UNUSEDSIGNAL */
    cor_cand_t cand;
    cand = '0;
    cand.sample = cluster.best_sample;
    cand.dm = cluster.best_dm;
    cand.width_log2 = cluster.best_width;
    cand.snr = cluster.best_snr;
    cand.peaks = cluster.peaks;
    cand.dm_extent = 16'(cluster.max_dm - cluster.min_dm);
    return cand;
  endfunction

endpackage
