// ============================================================================
// evn_reg_pkg.sv : register offsets and fields
// ============================================================================

package evn_reg_pkg;

  localparam int ADDR_W = 16;

  // ==========================================================================
  // Control block
  // ==========================================================================
  localparam logic [ADDR_W-1:0] REG_ID = 16'h0000;
  localparam logic [ADDR_W-1:0] REG_VERSION = 16'h0004;
  localparam logic [ADDR_W-1:0] REG_CTRL = 16'h0008;
  localparam logic [ADDR_W-1:0] REG_STATUS = 16'h000c;
  localparam logic [ADDR_W-1:0] REG_INT_STATUS = 16'h0010;
  localparam logic [ADDR_W-1:0] REG_INT_ENABLE = 16'h0014;
  localparam logic [ADDR_W-1:0] REG_ERROR = 16'h0018;
  localparam logic [ADDR_W-1:0] REG_BUILD = 16'h001c;

  localparam logic [ADDR_W-1:0] REG_RING_BASE_LO = 16'h0020;
  localparam logic [ADDR_W-1:0] REG_RING_BASE_HI = 16'h0024;
  localparam logic [ADDR_W-1:0] REG_RING_SIZE = 16'h0028;
  localparam logic [ADDR_W-1:0] REG_RING_HEAD = 16'h002c;
  localparam logic [ADDR_W-1:0] REG_RING_TAIL = 16'h0030;

  localparam logic [ADDR_W-1:0] REG_CQ_BASE_LO = 16'h0040;
  localparam logic [ADDR_W-1:0] REG_CQ_BASE_HI = 16'h0044;
  localparam logic [ADDR_W-1:0] REG_CQ_SIZE = 16'h0048;
  localparam logic [ADDR_W-1:0] REG_CQ_HEAD = 16'h004c;
  localparam logic [ADDR_W-1:0] REG_CQ_TAIL = 16'h0050;

  localparam logic [31:0] ID_VALUE = 32'h45564e31;
  localparam logic [31:0] VERSION_VALUE = 32'h00010000;

  // CTRL bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_INIT_START = 1;
  localparam int CTRL_ABORT = 2;
  localparam int CTRL_CLEAR = 3;

  // STATUS bits
  localparam int STATUS_INIT_DONE = 0;
  localparam int STATUS_BUSY = 1;
  localparam int STATUS_HALTED = 2;
  localparam int STATUS_ABORTING = 3;

  // INT_STATUS and INT_ENABLE bits
  localparam int INT_JOB_DONE = 0;
  localparam int INT_RING_ERROR = 1;
  localparam int INT_DRAM_ERROR = 2;

  // ERROR bits, sticky
  localparam int ERR_DESC_READ = 0;
  localparam int ERR_CQ_WRITE = 1;
  localparam int ERR_TAG = 2;
  localparam int ERR_LAG = 3;

  // ==========================================================================
  // Address map masks
  // ==========================================================================
  localparam logic [ADDR_W-1:0] REG_MASK_CH0 = 16'h0100;
  localparam logic [ADDR_W-1:0] REG_MASK_CH1 = 16'h0104;
  localparam logic [ADDR_W-1:0] REG_MASK_BG0 = 16'h0108;
  localparam logic [ADDR_W-1:0] REG_MASK_BG1 = 16'h010c;
  localparam logic [ADDR_W-1:0] REG_MASK_BA0 = 16'h0110;
  localparam logic [ADDR_W-1:0] REG_MASK_BA1 = 16'h0114;

  // ==========================================================================
  // Refresh and scheduler settings
  // ==========================================================================
  localparam logic [ADDR_W-1:0] REG_REF_CTRL = 16'h0200;
  localparam logic [ADDR_W-1:0] REG_REF_IDLE = 16'h0204;
  localparam logic [ADDR_W-1:0] REG_SCHED_AGE = 16'h0208;
  localparam logic [ADDR_W-1:0] REG_SCHED_WMARK = 16'h020c;
  localparam logic [ADDR_W-1:0] REG_HIST_CTRL = 16'h0210;
  localparam logic [ADDR_W-1:0] REG_REF_LIMITS = 16'h0214;

  localparam int REF_ENABLE_BIT = 0;
  localparam int REF_MODE_LSB = 1;
  localparam int REF_MODE_W = 2;
  localparam int REF_POSTPONE_LSB = 4;
  localparam int REF_PULLIN_LSB = 8;
  localparam int REF_FALLBACK_LSB = 12;
  localparam int REF_FALLBACK_W = 5;
  localparam int REF_SR_REQ_BIT = 24;

  localparam int REF_IDLE_PD_LSB = 0;
  localparam int REF_IDLE_SR_LSB = 16;
  localparam int REF_IDLE_W = 16;

  localparam int SCHED_AGE_W = 16;
  localparam int WMARK_HIGH_LSB = 0;
  localparam int WMARK_LOW_LSB = 8;
  localparam int WMARK_W = 7;

  // ==========================================================================
  // Timing table, init sequence, table descriptors, counters
  // ==========================================================================
  localparam logic [ADDR_W-1:0] REG_TIMING_BASE = 16'h0400;
  localparam logic [ADDR_W-1:0] REG_INIT_BASE = 16'h0800;
  localparam logic [ADDR_W-1:0] REG_INIT_LEN = 16'h0900;
  localparam logic [ADDR_W-1:0] REG_TABLE_BASE = 16'h1000;
  localparam logic [ADDR_W-1:0] REG_COUNT_BASE = 16'h2000;

  localparam int TABLE_STRIDE_BYTES = 16;
  localparam int TABLE_BASE_LO = 0;
  localparam int TABLE_BASE_HI = 4;
  localparam int TABLE_ROWS = 8;
  localparam int TABLE_GEOM = 12;
  localparam int GEOM_STRIDE_LSB = 16;
  localparam int GEOM_ECC_BIT = 31;

  localparam int INIT_STRIDE_BYTES = 8;
  localparam int INIT_CMD_LSB = 0;
  localparam int INIT_BG_LSB = 4;
  localparam int INIT_BA_LSB = 6;
  localparam int INIT_COL_LSB = 8;
  localparam int INIT_DELAY_LSB = 16;
  localparam int INIT_DELAY_W = 16;

  localparam logic [ADDR_W-1:0] REG_CYCLES_LO = 16'h2000;
  localparam logic [ADDR_W-1:0] REG_CYCLES_HI = 16'h2004;
  localparam logic [ADDR_W-1:0] REG_ECC_CORRECTED = 16'h2008;
  localparam logic [ADDR_W-1:0] REG_ECC_UNCORRECTED = 16'h200c;
  localparam logic [ADDR_W-1:0] REG_CHAN_BASE = 16'h2100;
  localparam int CHAN_STRIDE_BYTES = 'h0100;
  localparam int CNT_BURSTS = 'h00;
  localparam int CNT_POSTPONED = 'h04;
  localparam int CNT_FORCED = 'h08;
  localparam int CNT_REFAB = 'h0c;
  localparam int CNT_REFPB = 'h10;
  localparam int CNT_TAG_ERRORS = 'h14;
  localparam int CNT_MAX_LAG = 'h40;
  localparam int CNT_HIST = 'h80;
  localparam int HIST_BINS = 16;
  localparam int HIST_WIDTH_W = 4;
  localparam int HIST_WIDTH_RESET = 4;

endpackage
