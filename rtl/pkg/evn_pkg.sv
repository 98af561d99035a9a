// ============================================================================
// evn_pkg.sv : engine-wide types, widths and encodings
// ============================================================================

package evn_pkg;

  // ==========================================================================
  // Build limits
  // ==========================================================================
  localparam int MAX_CHANNELS = 4;
  localparam int MAX_BANKS = 16;
  localparam int NUM_BANK_GROUPS = 4;
  localparam int CH_W = 2;
  localparam int BG_W = 2;
  localparam int BA_W = 2;
  localparam int BANK_W = BG_W + BA_W;
  localparam int ROW_W = 17;
  localparam int COL_W = 6;
  localparam int BURST_ADDR_W = COL_W + CH_W + BG_W + BA_W + ROW_W;
  localparam int DEV_ADDR_W = BURST_ADDR_W + 5;
  localparam int LINE_W = 256;
  localparam int LINE_BYTES = LINE_W / 8;
  localparam int ROB_LINE_W = 10;
  localparam int ROB_PORTS = 4;
  localparam int JOB_SLOTS = 4;
  localparam int SLOT_W = 2;
  localparam int TABLE_COUNT = 64;
  localparam int TABLE_ID_W = 6;
  localparam int DIM_W = 10;
  localparam int DIM_MAX = 512;
  localparam int STRIDE_W = 10;
  localparam int NBURST_W = 4;
  localparam int MAX_REC_BURSTS = 10;
  localparam int MAX_PLAIN_BURSTS = 9;
  localparam int SEQ_W = 16;
  localparam int HOST_ADDR_W = 64;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int ORDER_DEPTH = 512;
  localparam int ORDER_W = 9;
  localparam int TIMER_W = 10;
  localparam int REFI_W = 16;
  localparam int OWED_W = 5;
  localparam int LIMIT_W = 4;
  localparam int INIT_DEPTH = 32;
  localparam int INIT_IDX_W = 5;
  localparam int FP16_W = 16;
  localparam int COUNTER_W = 32;
  localparam int BAG_LEN_MAX = 65535;
  localparam int LAT_W = 16;
  localparam int LAT_BIN_W = 4;
  localparam int LAT_SHIFT_W = 4;
  localparam int LAT_STAGES = 4;

  // ==========================================================================
  // AXI responses
  // ==========================================================================
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // ==========================================================================
  // Decoded PHY commands
  // ==========================================================================
  typedef enum logic [3:0] {
    CMD_NOP   = 4'h0,
    CMD_ACT   = 4'h1,
    CMD_RD    = 4'h2,
    CMD_WR    = 4'h3,
    CMD_PRE   = 4'h4,
    CMD_PREAB = 4'h5,
    CMD_REFAB = 4'h6,
    CMD_REFPB = 4'h7,
    CMD_SRE   = 4'h8,
    CMD_SRX   = 4'h9,
    CMD_PDE   = 4'ha,
    CMD_PDX   = 4'hb,
    CMD_MRW   = 4'hc,
    CMD_RESET = 4'hd
  } cmd_e;

  typedef struct packed {
    cmd_e                  cmd;
    logic [BG_W-1:0]       bg;
    logic [BA_W-1:0]       ba;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    logic                  ap;
    logic [ROB_LINE_W-1:0] tag;
  } phy_cmd_t;

  // ==========================================================================
  // Timing register table, values in device clocks (tCK)
  // ==========================================================================
  typedef enum logic [4:0] {
    T_RCD     = 5'd0,
    T_RP      = 5'd1,
    T_RAS     = 5'd2,
    T_RC      = 5'd3,
    T_RTP     = 5'd4,
    T_WR      = 5'd5,
    T_RRD     = 5'd6,
    T_FAW     = 5'd7,
    T_CCD_S   = 5'd8,
    T_CCD_L   = 5'd9,
    T_WTR_S   = 5'd10,
    T_WTR_L   = 5'd11,
    T_RTW     = 5'd12,
    T_RFCAB   = 5'd13,
    T_RFCPB   = 5'd14,
    T_PBR2PBR = 5'd15,
    T_RPAB    = 5'd16,
    T_XP      = 5'd17,
    T_XSR     = 5'd18,
    T_CKE     = 5'd19,
    T_SR      = 5'd20,
    T_MRW     = 5'd21,
    T_REFI    = 5'd22
  } timing_e;

  localparam int TIMING_COUNT = 23;

  typedef logic [TIMING_COUNT-1:0][REFI_W-1:0] timing_table_t;

  // ==========================================================================
  // Init sequence entry
  // ==========================================================================
  typedef struct packed {
    cmd_e             cmd;
    logic [BG_W-1:0]  bg;
    logic [BA_W-1:0]  ba;
    logic [ROW_W-1:0] row;
    logic [COL_W-1:0] col;
    logic [15:0]      delay;
  } init_entry_t;

  // ==========================================================================
  // Channel configuration
  // ==========================================================================
  typedef enum logic [1:0] {
    REF_ALL_BANK = 2'd0,
    REF_PER_BANK = 2'd1,
    REF_ROUND    = 2'd2
  } ref_mode_e;

  typedef struct packed {
    logic               enable;
    ref_mode_e          mode;
    logic [LIMIT_W-1:0] postpone_limit;
    logic [LIMIT_W-1:0] pullin_limit;
    logic [4:0]         fallback_threshold;
    logic [15:0]        pd_idle;
    logic [15:0]        sr_idle;
    logic               sr_request;
  } ref_cfg_t;

  typedef struct packed {
    logic [LIMIT_W-1:0] postpone;
    logic [LIMIT_W-1:0] pullin;
    logic [4:0]         fallback;
  } ref_limits_t;

  typedef struct packed {
    logic [15:0] age_cap;
    logic [6:0]  wq_high;
    logic [6:0]  wq_low;
  } sched_cfg_t;

  typedef struct packed {
    logic [1:0][ROW_W-1:0] ch_mask;
    logic [1:0][ROW_W-1:0] bg_mask;
    logic [1:0][ROW_W-1:0] ba_mask;
  } amap_cfg_t;

  typedef struct packed {
    timing_table_t                timing;
    ref_cfg_t                     refresh;
    sched_cfg_t                   sched;
    logic [INIT_IDX_W:0]          init_len;
    init_entry_t [INIT_DEPTH-1:0] init_seq;
    logic [LAT_SHIFT_W-1:0]       hist_width;
  } chan_cfg_t;

  // ==========================================================================
  // Job dispatch, one broadcast per job
  // ==========================================================================
  typedef struct packed {
    logic [SLOT_W-1:0]       slot;
    logic [31:0]             ring_index;
    logic [31:0]             job_tag;
    logic [TABLE_ID_W-1:0]   table_id;
    logic                    weighted;
    logic                    abort_policy;
    logic                    fence;
    logic [31:0]             num_bags;
    logic [HOST_ADDR_W-1:0]  offsets_addr;
    logic [HOST_ADDR_W-1:0]  indices_addr;
    logic [HOST_ADDR_W-1:0]  weights_addr;
    logic [HOST_ADDR_W-1:0]  output_addr;
    logic [BURST_ADDR_W-1:0] table_base;
    logic [31:0]             table_rows;
    logic [DIM_W-1:0]        dim;
    logic [STRIDE_W-1:0]     stride;
    logic                    ecc;
    logic                    desc_error;
  } job_t;

  // ==========================================================================
  // Row tokens from the fetcher, in index order
  // ==========================================================================
  typedef struct packed {
    logic              has_row;
    logic              skip;
    logic [31:0]       index;
    logic [FP16_W-1:0] weight;
    logic              bag_first;
    logic              bag_last;
    logic              bag_drop;
    logic              job_last;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
  } token_t;

  // ==========================================================================
  // Reorder-buffer order entry, one per token
  // ==========================================================================
  typedef struct packed {
    logic [1:0]            pieces;
    logic [CH_W-1:0]       ch0;
    logic [ROB_LINE_W-1:0] line0;
    logic [NBURST_W-1:0]   count0;
    logic [CH_W-1:0]       ch1;
    logic [ROB_LINE_W-1:0] line1;
    logic [NBURST_W-1:0]   count1;
    logic [FP16_W-1:0]     weight;
    logic                  skip;
    logic                  bag_first;
    logic                  bag_last;
    logic                  bag_drop;
    logic                  job_last;
    logic [SLOT_W-1:0]     slot;
    logic [SEQ_W-1:0]      seq;
  } order_t;

  // ==========================================================================
  // Channel queue entries
  // ==========================================================================
  typedef struct packed {
    logic [BG_W-1:0]       bg;
    logic [BA_W-1:0]       ba;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    logic [NBURST_W-1:0]   count;
    logic [ROB_LINE_W-1:0] tag;
  } rd_piece_t;

  typedef struct packed {
    logic [BG_W-1:0]       bg;
    logic [BA_W-1:0]       ba;
    logic [ROW_W-1:0]      row;
    logic [COL_W-1:0]      col;
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] mask;
  } wr_burst_t;

  // ==========================================================================
  // Read return into the reorder buffer
  // ==========================================================================
  typedef struct packed {
    logic [ROB_LINE_W-1:0] line;
    logic [LINE_W-1:0]     data;
  } rob_wr_t;

  // ==========================================================================
  // Release lanes: reorder buffer to check stage, check stage to pooling
  // ==========================================================================
  typedef struct packed {
    logic              has_line;
    logic              row_first;
    logic              row_last;
    logic [FP16_W-1:0] weight;
    logic              skip;
    logic              bag_first;
    logic              bag_last;
    logic              bag_drop;
    logic              job_last;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
    logic [LINE_W-1:0] data;
  } rob_rel_t;

  typedef struct packed {
    logic              has_line;
    logic              row_first;
    logic              row_last;
    logic [FP16_W-1:0] weight;
    logic              bag_first;
    logic              bag_last;
    logic              bag_drop;
    logic              job_last;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
    logic [LINE_W-1:0] data;
  } rel_t;

  // ==========================================================================
  // Pooled output beats
  // ==========================================================================
  typedef struct packed {
    logic              job_end;
    logic              first;
    logic              last;
    logic [SLOT_W-1:0] slot;
    logic [LINE_W-1:0] data;
  } vec_beat_t;

  // ==========================================================================
  // Completion status
  // ==========================================================================
  typedef enum logic [3:0] {
    ST_OK          = 4'd0,
    ST_ABORT_INDEX = 4'd1,
    ST_ABORT_READ  = 4'd2,
    ST_ABORT_BAG   = 4'd3,
    ST_DESC_ERROR  = 4'd4,
    ST_HOST_ABORT  = 4'd5,
    ST_ABORT_ECC   = 4'd6
  } status_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    status_e           status;
    logic [31:0]       first_skip;
    logic [31:0]       skip_count;
    logic [31:0]       abort_pos;
    logic [31:0]       first_pos;
  } summary_t;

  // Check-stage outcome of one job, positions counted from its first index
  typedef struct packed {
    logic        aborted;
    logic [31:0] abort_pos;
    logic [31:0] first_skip;
    logic [31:0] skip_count;
  } ecc_sum_t;

  // ==========================================================================
  // Per-channel events for the counters
  // ==========================================================================
  typedef struct packed {
    logic                             burst;
    logic                             ref_postponed;
    logic                             ref_forced;
    logic                             ref_ab;
    logic                             ref_pb;
    logic                             tag_error;
    logic                             lag_error;
    logic                             lat_valid;
    logic [LAT_BIN_W-1:0]             lat_bin;
    logic [MAX_BANKS-1:0][OWED_W-1:0] owed;
  } chan_events_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic [NBURST_W-1:0] record_bursts(input logic [DIM_W-1:0] dim);
    logic [DIM_W+1:0] bytes;
    bytes = {2'b00, dim >> 1} + (DIM_W + 2)'(4 + 31);
    return NBURST_W'(bytes >> 5);
  endfunction

  // ECC record: seven data bytes and one check byte per 8-byte word
  localparam int ECC_WORD_DATA = 7;
  localparam int ECC_DATA_W = 8 * ECC_WORD_DATA;
  localparam int ECC_CHECK_W = 8;
  localparam int ECC_WORDS = LINE_BYTES / 8;
  localparam int ECC_LINE_DATA = ECC_WORDS * ECC_WORD_DATA;

  // Table over D / 32, since D is a multiple of 32 for every table with rows.
  // Entry k is ceil((4 + 16k) / 28).
  function automatic logic [NBURST_W-1:0] record_bursts_ecc(input logic [DIM_W-1:0] dim);
    logic [NBURST_W-1:0] bursts;
    case (dim[DIM_W-1:5])
      5'd0, 5'd1:   bursts = NBURST_W'(1);
      5'd2, 5'd3:   bursts = NBURST_W'(2);
      5'd4, 5'd5:   bursts = NBURST_W'(3);
      5'd6:         bursts = NBURST_W'(4);
      5'd7, 5'd8:   bursts = NBURST_W'(5);
      5'd9, 5'd10:  bursts = NBURST_W'(6);
      5'd11, 5'd12: bursts = NBURST_W'(7);
      5'd13:        bursts = NBURST_W'(8);
      5'd14, 5'd15: bursts = NBURST_W'(9);
      default:      bursts = NBURST_W'(10);
    endcase
    return bursts;
  endfunction

  function automatic logic [NBURST_W-1:0] table_bursts(input logic [DIM_W-1:0] dim,
                                                       input logic ecc);
    return ecc ? record_bursts_ecc(dim) : record_bursts(dim);
  endfunction

  // Hsiao (64,56) columns: data bit i takes the i-th byte of weight three in
  // increasing order, and check bit j has the column with bit j alone.
  typedef logic [ECC_DATA_W-1:0][ECC_CHECK_W-1:0] ecc_columns_t;

  function automatic ecc_columns_t ecc_columns();
    ecc_columns_t columns;
    int           count;
    columns = '0;
    count   = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value[ECC_CHECK_W-1:0]) == 3) begin
        columns[count] = value[ECC_CHECK_W-1:0];
        count++;
      end
    end
    return columns;
  endfunction

  localparam ecc_columns_t ECC_COLUMNS = ecc_columns();

  function automatic logic [ECC_CHECK_W-1:0] ecc_check(input logic [ECC_DATA_W-1:0] data);
    logic [ECC_CHECK_W-1:0] check;
    check = '0;
    for (int bit_index = 0; bit_index < ECC_DATA_W; bit_index++) begin
      if (data[bit_index]) begin
        check = check ^ ECC_COLUMNS[bit_index];
      end
    end
    return check;
  endfunction

  // Refresh limits in force. The manager and the REF_LIMITS read both take
  // their values from here.
  localparam int LIMIT_MAX = 8;

  function automatic ref_limits_t ref_limits(
      input ref_mode_e mode, input logic [LIMIT_W-1:0] postpone, input logic [LIMIT_W-1:0] pullin,
      input logic [4:0] fallback);
    ref_limits_t limits;
    limits.postpone = (postpone == '0) ? LIMIT_W'(1) : postpone;
    limits.pullin   = pullin;
    limits.fallback = fallback;
    if (postpone > LIMIT_W'(LIMIT_MAX)) begin
      limits.postpone = LIMIT_W'(LIMIT_MAX);
    end
    if (pullin > LIMIT_W'(LIMIT_MAX)) begin
      limits.pullin = LIMIT_W'(LIMIT_MAX);
    end

    // A fallback REFAB must pay ahead a bank that owes one less than the
    // postpone limit, or fallbacks could follow every accrual.
    if (mode == REF_PER_BANK && limits.postpone == LIMIT_W'(1) && pullin == '0) begin
      limits.pullin = LIMIT_W'(1);
    end
    return limits;
  endfunction

endpackage
