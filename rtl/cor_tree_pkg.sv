// Tree dedispersion types

package cor_tree_pkg;
  import cor_pkg::*;

  // A reduced build for proofs defines COR_TREE_TABLE_DEPTH, the entries of
  // the executor's table of unanswered row writes (a power of two)
`ifndef COR_TREE_TABLE_DEPTH
  `define COR_TREE_TABLE_DEPTH 16
`endif

  // Plan sizes
  localparam int ENTRY_BITS = 128;
  localparam int ENTRY_BYTES = ENTRY_BITS / 8;
  localparam int ENTRIES_PER_BEAT = AXI_DATA_W / ENTRY_BITS;
  localparam int ROW_OFFSET_W = 20;
  localparam int RING_LOG2_W = 3;
  localparam int RING_LOG2_MAX = 5;
  localparam int SHIFT_W = 12;
  localparam int LEAF_SHIFT_MAX = 768;
  localparam int TREE_SAMPLE_W = 16;
  localparam int TREE_ROW_SAMPLES = 256;
  localparam int ROW_SLOT_BYTES = TREE_ROW_SAMPLES * TREE_SAMPLE_W / 8;
  localparam int ROW_SLOT_BEATS = ROW_SLOT_BYTES * 8 / AXI_DATA_W;
  localparam int JOB_ENTRIES_MAX = 256;
  localparam int JOB_ROOTS_MAX = 64;

  // Saturated sums an instance reports per clock, at most one per lane
  localparam int SAT_INC_W = $clog2(NUM_LANES + 1);

  // Nominal charges in engine clocks
  localparam int K_ROW = 32;
  localparam int K_ROOT = 56;
  localparam int K_BLOCK = 4096;
  localparam int TIME_LIMIT_FACTOR = 4;

  // Source of an entry, leaf channel or state row
  typedef struct packed {
    logic [RING_LOG2_W-1:0] ring;
    logic [ROW_OFFSET_W-1:0] index;
    logic is_row;
  } cor_tree_src_t;

  // Plan entry as stored in memory, bit 0 first
  typedef struct packed {
    logic [ENTRY_BITS-88:0] reserved_hi;
    logic [RING_LOG2_W-1:0] dest_ring;
    logic [ROW_OFFSET_W-1:0] dest_row;
    logic [1:0] reserved_lo;
    logic root;
    logic halve;
    logic [SHIFT_W-1:0] shift;
    cor_tree_src_t src_b;
    cor_tree_src_t src_a;
  } cor_tree_entry_t;

  // Plan fault rules, in the order they are checked
  typedef enum logic [2:0] {
    PLAN_OK = 3'd0,
    PLAN_LEAF_CHAN = 3'd1,
    PLAN_LEAF_SHIFT = 3'd2,
    PLAN_ROW_SHIFT = 3'd3,
    PLAN_RING = 3'd4,
    PLAN_ROOT = 3'd5,
    PLAN_TIME = 3'd6
  } cor_plan_rule_e;

  // Executor sizes
  localparam int TREE_BLOCK_W = TIME_W - 8;
  localparam int JOB_ENTRIES_W = $clog2(JOB_ENTRIES_MAX + 1);
  localparam int JOB_ROOTS_W = $clog2(JOB_ROOTS_MAX + 1);
  localparam int CHARGE_W = 16;
  localparam int CBLOCK_IDX_W = CHAN_W - 5;
  localparam int SAT_COUNT_W = $clog2(NUM_LANES + 1);
  localparam int JOB_SEQ_W = 4;

  // One granted tree job with the block configuration it runs with, and the
  // clocks it waited from its grant to its take
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [TREE_BLOCK_W-1:0] block;
    logic [ENTRY_IDX_W-1:0] first_entry;
    logic [JOB_ENTRIES_W-1:0] entries;
    logic [JOB_ROOTS_W-1:0] roots;
    logic [DM_W-1:0] first_trial;
    logic first_of_block;
    logic last_of_block;
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_ADDR_W-1:0] plan_addr;
    logic [AXI_ADDR_W-1:0] state_addr;
    logic [CHAN_CNT_W-1:0] chans;
    logic [NDM_W-1:0] ndm;
    logic [ENTRY_IDX_W-1:0] plan_entries;
    logic [1:0] sk_code;
    logic [CHARGE_W-1:0] charge;
    logic [CHARGE_W+1:0] waited;
  } cor_tree_job_t;

  // End of a tree job, clocks counted from its start
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [CHARGE_W+1:0] clocks;
    logic limit;
  } cor_tree_job_end_t;

  // Plan fault of one entry, or of a job for the time limit
  typedef struct packed {
    logic [INST_W-1:0] inst;
    cor_plan_rule_e rule;
    logic [ENTRY_IDX_W-1:0] entry;
  } cor_tree_plan_fault_t;

  // Channel block load into one half of the window buffer. The half then
  // holds stream samples 256 block - 768 to 256 block + 255 of the block's
  // channels, placed as in direct mode, with flagged SK windows zeroed.
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [TREE_BLOCK_W-1:0] block;
    logic [CBLOCK_IDX_W-1:0] cblock;
    logic half;
    logic [AXI_ADDR_W-1:0] base;
    logic [CHAN_CNT_W-1:0] chans;
    logic [1:0] sk_code;
  } cor_tree_leaf_load_t;

  // Root row of 64 samples, sign-extended to the accumulator width
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic [TREE_BLOCK_W-1:0] block;
    logic [DM_W-1:0] trial;
    logic [1:0] row;
    logic [SWEEP_W-1:0] sweep;
    logic last_of_job;
    logic last_of_block;
    logic [JOB_SEQ_W-1:0] seq;
    logic stale;
    logic signed [NUM_LANES-1:0][ACC_W-1:0] sum;
  } cor_tree_root_t;

  // Executor storage
  localparam int SRC_SLOTS = 8;
  localparam int SRC_SLOT_W = $clog2(SRC_SLOTS);
  localparam int SRC_WORD_W = 4;
  localparam int SRC_A_WORDS = ROW_SLOT_BEATS;
  localparam int SRC_B_WORDS = 2 ** SRC_WORD_W;
  localparam int SRC_READ_WORDS = ROW_SLOT_BEATS + 1;
  localparam int SRC_PARTS_W = 3;
  localparam int TABLE_DEPTH = `COR_TREE_TABLE_DEPTH;
  localparam int TABLE_IDX_W = $clog2(TABLE_DEPTH);
  localparam int TABLE_COUNT_W = $clog2(TABLE_DEPTH + 1);
  localparam int SLOT_IDX_W = ROW_OFFSET_W + 1;
  localparam int ZERO_LIMIT_W = $clog2(TREE_ROW_SAMPLES + 1);
  localparam int WORD_SAMPLES = AXI_DATA_W / TREE_SAMPLE_W;
  localparam int WORD_OFFSET_W = $clog2(WORD_SAMPLES);
  localparam int LEAF_POS_W = 10;
  localparam int BURST_LEN_W = 4;

  // Entry that passed the plan checks, or the first one that failed
  typedef struct packed {
    cor_tree_entry_t entry;
    logic [ENTRY_IDX_W-1:0] index;
    logic [DM_W-1:0] trial;
    logic last_of_job;
    logic [JOB_SEQ_W-1:0] seq;
    cor_plan_rule_e rule;
  } cor_tree_checked_t;

  // Source read burst into a source buffer slot
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BURST_LEN_W-1:0] len;
    logic [SRC_SLOT_W-1:0] slot;
    logic side;
    logic [SRC_WORD_W-1:0] word;
    logic [INST_W-1:0] inst;
  } cor_tree_burst_t;

  // Leaf copy from a window buffer half into a source buffer slot
  typedef struct packed {
    logic [SRC_SLOT_W-1:0] slot;
    logic side;
    logic half;
    logic [CHAN_W-1:0] chan;
    logic [LEAF_POS_W-1:0] start;
  } cor_tree_leaf_copy_t;

  // Entry between its reads and its sums
  typedef struct packed {
    logic [INST_W-1:0] inst;
    logic root;
    logic halve;
    logic [WORD_OFFSET_W-1:0] offset;
    logic [ZERO_LIMIT_W-1:0] zero_limit;
    logic [AXI_ADDR_W-1:0] dest_addr;
    logic [TABLE_IDX_W-1:0] table_idx;
    logic [TREE_BLOCK_W-1:0] block;
    logic [DM_W-1:0] trial;
    logic [SWEEP_W-1:0] sweep;
    logic last_of_job;
    logic last_of_block;
    logic [JOB_SEQ_W-1:0] seq;
  } cor_tree_flight_t;

  // Row write burst
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [INST_W-1:0] inst;
    logic [TABLE_IDX_W-1:0] table_idx;
  } cor_tree_write_t;

  // Source reads of one entry, at most three bursts
  localparam int ENTRY_BURSTS = 3;

  typedef struct packed {
    logic [ENTRY_BURSTS-1:0] valid;
    cor_tree_burst_t [ENTRY_BURSTS-1:0] burst;
  } cor_tree_reads_t;

endpackage
