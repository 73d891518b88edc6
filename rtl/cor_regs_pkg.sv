// Coriander-FRB register map

package cor_regs_pkg;

  localparam int REG_ADDR_W = 16;

  // Global registers
  localparam logic [REG_ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] REG_CAPS = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] REG_SCRATCH = 16'h000C;

  // Channelizer shadow mode and commit
  localparam logic [REG_ADDR_W-1:0] REG_CHAN_MODE = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] REG_CHAN_SCALE = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] REG_CHAN_SHIFT = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] REG_CHAN_COMMIT = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] REG_CHAN_STATUS = 16'h0020;
  localparam logic [REG_ADDR_W-1:0] REG_CHAN_ACTIVE = 16'h0024;

  // Table load ports into the shadow banks
  localparam logic [REG_ADDR_W-1:0] REG_COEF_ADDR = 16'h0030;
  localparam logic [REG_ADDR_W-1:0] REG_COEF_DATA = 16'h0034;
  localparam logic [REG_ADDR_W-1:0] REG_GAIN_ADDR = 16'h0038;
  localparam logic [REG_ADDR_W-1:0] REG_GAIN_DATA = 16'h003C;
  localparam logic [REG_ADDR_W-1:0] REG_DELAY_ADDR = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] REG_DELAY_DATA = 16'h0044;

  // Voltage ring
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_LO = 16'h0050;
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_HI = 16'h0054;
  localparam logic [REG_ADDR_W-1:0] REG_RING_SEG = 16'h0058;
  localparam logic [REG_ADDR_W-1:0] REG_RING_CTRL = 16'h005C;
  localparam logic [REG_ADDR_W-1:0] REG_RING_STATUS = 16'h0060;
  localparam logic [REG_ADDR_W-1:0] REG_RING_SLOT = 16'h0064;

  // Global counters and logs
  localparam logic [REG_ADDR_W-1:0] REG_GAP_COUNT = 16'h0080;
  localparam logic [REG_ADDR_W-1:0] REG_ONEPOL_COUNT = 16'h0084;
  localparam logic [REG_ADDR_W-1:0] REG_GAP_EXP_LO = 16'h0088;
  localparam logic [REG_ADDR_W-1:0] REG_GAP_EXP_HI = 16'h008C;
  localparam logic [REG_ADDR_W-1:0] REG_GAP_SEEN_LO = 16'h0090;
  localparam logic [REG_ADDR_W-1:0] REG_GAP_SEEN_HI = 16'h0094;
  localparam logic [REG_ADDR_W-1:0] REG_PFB_SAT_COUNT = 16'h0098;
  localparam logic [REG_ADDR_W-1:0] REG_FFT_SAT_FLAGS = 16'h009C;
  localparam logic [REG_ADDR_W-1:0] REG_REQ_SAT_COUNT = 16'h00A0;
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_DROP_COUNT = 16'h00A4;
  localparam logic [REG_ADDR_W-1:0] REG_FRAME_COUNT = 16'h00A8;
  localparam logic [REG_ADDR_W-1:0] REG_RING_DROP_COUNT = 16'h00AC;

  // Global interrupts
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 16'h00C0;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 16'h00C4;

  // Per-instance groups
  localparam logic [REG_ADDR_W-1:0] INST_BASE = 16'h1000;
  localparam logic [REG_ADDR_W-1:0] INST_STRIDE = 16'h0100;

  localparam logic [7:0] INST_CMD = 8'h00;
  localparam logic [7:0] INST_STATE = 8'h04;
  localparam logic [7:0] INST_NDM = 8'h08;
  localparam logic [7:0] INST_DM0 = 8'h0C;
  localparam logic [7:0] INST_DMSTEP = 8'h10;
  localparam logic [7:0] INST_INTEG = 8'h14;
  localparam logic [7:0] INST_NORM = 8'h18;
  localparam logic [7:0] INST_SK_LOW = 8'h1C;
  localparam logic [7:0] INST_SK_HIGH = 8'h20;
  localparam logic [7:0] INST_THRESH = 8'h24;
  localparam logic [7:0] INST_BOXCAR = 8'h28;
  localparam logic [7:0] INST_SIFT = 8'h2C;
  localparam logic [7:0] INST_WIN_BASE_LO = 8'h30;
  localparam logic [7:0] INST_WIN_BASE_HI = 8'h34;
  localparam logic [7:0] INST_WIN_SIZE_LO = 8'h38;
  localparam logic [7:0] INST_WIN_SIZE_HI = 8'h3C;
  localparam logic [7:0] INST_PIN_QUOTA = 8'h40;
  localparam logic [7:0] INST_TOKEN = 8'h44;
  localparam logic [7:0] INST_DUMP_SPAN = 8'h48;
  localparam logic [7:0] INST_LOAD = 8'h4C;
  localparam logic [7:0] INST_START_FRAME = 8'h50;
  localparam logic [7:0] INST_CAND_LEVEL = 8'h60;
  localparam logic [7:0] INST_CAND_HEAD0 = 8'h64;
  localparam logic [7:0] INST_CAND_HEAD1 = 8'h68;
  localparam logic [7:0] INST_CAND_HEAD2 = 8'h6C;
  localparam logic [7:0] INST_CAND_HEAD3 = 8'h70;
  localparam logic [7:0] INST_CAND_POP = 8'h74;
  localparam logic [7:0] INST_EXCISED_COUNT = 8'h80;
  localparam logic [7:0] INST_QUOTA_DROP_COUNT = 8'h84;
  localparam logic [7:0] INST_QUEUE_DROP_COUNT = 8'h88;
  localparam logic [7:0] INST_TRIG_REFUSED_COUNT = 8'h8C;
  localparam logic [7:0] INST_BLOCK_COUNT = 8'h90;
  localparam logic [7:0] INST_DUMP_COUNT = 8'h94;
  localparam logic [7:0] INST_TRIG_STATUS = 8'h98;
  localparam logic [7:0] INST_TOKEN_LEVEL = 8'h9C;
  localparam logic [7:0] INST_IRQ_STATUS = 8'hA0;
  localparam logic [7:0] INST_IRQ_ENABLE = 8'hA4;
  localparam logic [7:0] INST_SK_FLAG_COUNT = 8'hA8;
  localparam logic [7:0] INST_TREE_SAT_COUNT = 8'hAC;
  localparam logic [7:0] INST_TREE_MODE = 8'hB0;
  localparam logic [7:0] INST_TREE_ENTRIES = 8'hB4;
  localparam logic [7:0] INST_TREE_PLAN = 8'hB8;
  localparam logic [7:0] INST_TREE_STATE = 8'hBC;
  localparam logic [7:0] INST_TREE_FAULT = 8'hC0;

  // Register values
  localparam logic [31:0] ID_VALUE = 32'h4346_5242;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0001;

  // Channelizer commit status bits
  localparam int CHAN_STATUS_PENDING = 0;
  localparam int CHAN_STATUS_REFUSED = 1;
  localparam int CHAN_STATUS_INVALID = 2;

  // Instance command bits
  localparam int CMD_COMMIT = 0;
  localparam int CMD_STOP = 1;
  localparam int CMD_CLEAR = 2;

  // Global interrupt bits
  localparam int IRQ_GAP = 0;
  localparam int IRQ_ONEPOL = 1;
  localparam int IRQ_FFT_SAT = 2;
  localparam int IRQ_FRAME_DROP = 3;
  localparam int IRQ_RING_FAULT = 4;
  localparam int IRQ_CHAN_DONE = 5;
  localparam int IRQ_CHAN_REFUSED = 6;
  localparam int IRQ_RING_DROP = 7;
  localparam int GLOBAL_IRQ_W = 8;

  // Instance interrupt bits
  localparam int IRQ_CAND = 0;
  localparam int IRQ_FAULT = 1;
  localparam int IRQ_QUEUE_DROP = 2;
  localparam int IRQ_COMMIT_DONE = 3;
  localparam int IRQ_COMMIT_REFUSED = 4;
  localparam int IRQ_DUMP_DONE = 5;
  localparam int INST_IRQ_W = 6;

  // Global field positions
  localparam int CAPS_CHAN_LOG2_LSB = 0;
  localparam int CAPS_CHAN_LOG2_W = 4;
  localparam int CAPS_INST_LSB = 4;
  localparam int CAPS_INST_W = 4;
  localparam int CAPS_LANES_LSB = 8;
  localparam int CAPS_LANES_W = 8;
  localparam int CAPS_SEGMENTS_LSB = 16;
  localparam int CAPS_SEGMENTS_W = 11;
  localparam int CHAN_MODE_SIZE_LSB = 0;
  localparam int CHAN_MODE_SIZE_W = 3;
  localparam int CHAN_MODE_SWAP_COEF_LSB = 8;
  localparam int CHAN_MODE_SWAP_COEF_W = 1;
  localparam int CHAN_MODE_SWAP_GAIN_LSB = 9;
  localparam int CHAN_MODE_SWAP_GAIN_W = 1;
  localparam int CHAN_MODE_SWAP_DELAY_LSB = 10;
  localparam int CHAN_MODE_SWAP_DELAY_W = 1;
  localparam int CHAN_SCALE_R3_LSB = 0;
  localparam int CHAN_SCALE_R3_W = 2;
  localparam int CHAN_SCALE_R2_LSB = 2;
  localparam int CHAN_SCALE_R2_W = 12;
  localparam int CHAN_SHIFT_PFB_LSB = 0;
  localparam int CHAN_SHIFT_PFB_W = 4;
  localparam int CHAN_SHIFT_REQ_LSB = 8;
  localparam int CHAN_SHIFT_REQ_W = 4;
  localparam int CHAN_COMMIT_GO_LSB = 0;
  localparam int CHAN_COMMIT_GO_W = 1;
  localparam int CHAN_STATUS_REASON_LSB = 4;
  localparam int CHAN_STATUS_REASON_W = 4;
  localparam int CHAN_STATUS_EPOCH_LSB = 8;
  localparam int CHAN_STATUS_EPOCH_W = 8;
  localparam int CHAN_ACTIVE_SIZE_LSB = 0;
  localparam int CHAN_ACTIVE_SIZE_W = 3;
  localparam int CHAN_ACTIVE_COEF_BANK_LSB = 8;
  localparam int CHAN_ACTIVE_COEF_BANK_W = 1;
  localparam int CHAN_ACTIVE_GAIN_BANK_LSB = 9;
  localparam int CHAN_ACTIVE_GAIN_BANK_W = 1;
  localparam int CHAN_ACTIVE_DELAY_BANK_LSB = 10;
  localparam int CHAN_ACTIVE_DELAY_BANK_W = 1;
  localparam int CHAN_ACTIVE_R3_LSB = 16;
  localparam int CHAN_ACTIVE_R3_W = 2;
  localparam int COEF_INDEX_LSB = 0;
  localparam int COEF_INDEX_W = 15;
  localparam int COEF_VALUE_LSB = 0;
  localparam int COEF_VALUE_W = 18;
  localparam int GAIN_INDEX_LSB = 0;
  localparam int GAIN_INDEX_W = 12;
  localparam int GAIN_VALUE_LSB = 0;
  localparam int GAIN_VALUE_W = 16;
  localparam int DELAY_INDEX_LSB = 0;
  localparam int DELAY_INDEX_W = 12;
  localparam int DELAY_VALUE_LSB = 0;
  localparam int DELAY_VALUE_W = 16;
  localparam int RING_BASE_LO_ADDR_LSB = 16;
  localparam int RING_BASE_LO_ADDR_W = 16;
  localparam int RING_BASE_HI_ADDR_LSB = 0;
  localparam int RING_BASE_HI_ADDR_W = 8;
  localparam int RING_SEG_LOG2_LSB = 0;
  localparam int RING_SEG_LOG2_W = 5;
  localparam int RING_SEG_NSEG_LSB = 16;
  localparam int RING_SEG_NSEG_W = 11;
  localparam int RING_CTRL_ENABLE_LSB = 0;
  localparam int RING_CTRL_ENABLE_W = 1;
  localparam int RING_STATUS_RUNNING_LSB = 0;
  localparam int RING_STATUS_RUNNING_W = 1;
  localparam int RING_STATUS_REFUSED_LSB = 1;
  localparam int RING_STATUS_REFUSED_W = 1;
  localparam int RING_STATUS_FAULT_LSB = 2;
  localparam int RING_STATUS_FAULT_W = 1;
  localparam int RING_STATUS_SEGMENT_LSB = 16;
  localparam int RING_STATUS_SEGMENT_W = 10;
  localparam int FFT_SAT_R3_LSB = 0;
  localparam int FFT_SAT_R3_W = 1;
  localparam int FFT_SAT_R2_LSB = 1;
  localparam int FFT_SAT_R2_W = 12;

  // Instance field positions
  localparam int STATE_CODE_LSB = 0;
  localparam int STATE_CODE_W = 2;
  localparam int STATE_FAULT_LSB = 4;
  localparam int STATE_FAULT_W = 3;
  localparam int STATE_RESULT_LSB = 8;
  localparam int STATE_RESULT_W = 4;
  localparam int STATE_PENDING_LSB = 12;
  localparam int STATE_PENDING_W = 1;
  localparam int NDM_COUNT_LSB = 0;
  localparam int NDM_COUNT_W = 12;
  localparam int DM0_VALUE_LSB = 0;
  localparam int DM0_VALUE_W = 20;
  localparam int DMSTEP_VALUE_LSB = 0;
  localparam int DMSTEP_VALUE_W = 12;
  localparam int INTEG_NT_LSB = 0;
  localparam int INTEG_NT_W = 9;
  localparam int INTEG_NF_LSB = 16;
  localparam int INTEG_NF_W = 5;
  localparam int NORM_LOG2_LSB = 0;
  localparam int NORM_LOG2_W = 4;
  localparam int NORM_SK_CODE_LSB = 4;
  localparam int NORM_SK_CODE_W = 2;
  localparam int NORM_SK_ENABLE_LSB = 8;
  localparam int NORM_SK_ENABLE_W = 1;
  localparam int NORM_ZERO_DM_LSB = 9;
  localparam int NORM_ZERO_DM_W = 1;
  localparam int SK_BOUND_LSB = 0;
  localparam int SK_BOUND_W = 16;
  localparam int THRESH_SNR_LSB = 0;
  localparam int THRESH_SNR_W = 16;
  localparam int THRESH_DUMP_LSB = 16;
  localparam int THRESH_DUMP_W = 16;
  localparam int BOXCAR_SHIFT_LSB = 0;
  localparam int BOXCAR_SHIFT_W = 5;
  localparam int BOXCAR_WARMUP_LSB = 8;
  localparam int BOXCAR_WARMUP_W = 4;
  localparam int SIFT_DM_TOL_LSB = 0;
  localparam int SIFT_DM_TOL_W = 8;
  localparam int SIFT_TIME_TOL_LSB = 8;
  localparam int SIFT_TIME_TOL_W = 8;
  localparam int SIFT_WIDTH_TOL_LSB = 16;
  localparam int SIFT_WIDTH_TOL_W = 2;
  localparam int SIFT_QUOTA_LSB = 24;
  localparam int SIFT_QUOTA_W = 8;
  localparam int WIN_HI_LSB = 0;
  localparam int WIN_HI_W = 8;
  localparam int PIN_QUOTA_VALUE_LSB = 0;
  localparam int PIN_QUOTA_VALUE_W = 11;
  localparam int TOKEN_RATE_LSB = 0;
  localparam int TOKEN_RATE_W = 16;
  localparam int TOKEN_DEPTH_LSB = 16;
  localparam int TOKEN_DEPTH_W = 11;
  localparam int DUMP_SPAN_PRE_LSB = 0;
  localparam int DUMP_SPAN_PRE_W = 16;
  localparam int DUMP_SPAN_POST_LSB = 16;
  localparam int DUMP_SPAN_POST_W = 16;
  localparam int CAND_LEVEL_VALUE_LSB = 0;
  localparam int CAND_LEVEL_VALUE_W = 9;
  localparam int CAND_HEAD1_TIME_LSB = 0;
  localparam int CAND_HEAD1_TIME_W = 16;
  localparam int CAND_HEAD2_DM_LSB = 0;
  localparam int CAND_HEAD2_DM_W = 11;
  localparam int CAND_HEAD2_WIDTH_LSB = 11;
  localparam int CAND_HEAD2_WIDTH_W = 3;
  localparam int CAND_HEAD2_SNR_LSB = 16;
  localparam int CAND_HEAD2_SNR_W = 16;
  localparam int CAND_HEAD3_PEAKS_LSB = 0;
  localparam int CAND_HEAD3_PEAKS_W = 16;
  localparam int CAND_HEAD3_EXTENT_LSB = 16;
  localparam int CAND_HEAD3_EXTENT_W = 16;
  localparam int CAND_POP_HEAD_LSB = 0;
  localparam int CAND_POP_HEAD_W = 1;
  localparam int TRIG_STATUS_REASON_LSB = 0;
  localparam int TRIG_STATUS_REASON_W = 3;
  localparam int TRIG_STATUS_HELD_LSB = 4;
  localparam int TRIG_STATUS_HELD_W = 1;
  localparam int TRIG_STATUS_PINNED_LSB = 16;
  localparam int TRIG_STATUS_PINNED_W = 11;
  localparam int TOKEN_LEVEL_VALUE_LSB = 0;
  localparam int TOKEN_LEVEL_VALUE_W = 11;
  localparam int TREE_MODE_ENABLE_LSB = 0;
  localparam int TREE_MODE_ENABLE_W = 1;
  localparam int TREE_MODE_CHANS_LSB = 16;
  localparam int TREE_MODE_CHANS_W = 13;
  localparam int TREE_ENTRIES_COUNT_LSB = 0;
  localparam int TREE_ENTRIES_COUNT_W = 17;
  localparam int TREE_PLAN_OFFSET_LSB = 6;
  localparam int TREE_PLAN_OFFSET_W = 26;
  localparam int TREE_STATE_OFFSET_LSB = 12;
  localparam int TREE_STATE_OFFSET_W = 20;
  localparam int TREE_FAULT_ENTRY_LSB = 0;
  localparam int TREE_FAULT_ENTRY_W = 17;
  localparam int TREE_FAULT_RULE_LSB = 24;
  localparam int TREE_FAULT_RULE_W = 3;

endpackage
