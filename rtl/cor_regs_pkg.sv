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
  localparam logic [7:0] INST_IRQ_STATUS = 8'hA0;
  localparam logic [7:0] INST_IRQ_ENABLE = 8'hA4;

  // Register values
  localparam logic [31:0] ID_VALUE = 32'h4346_5242;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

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

endpackage
