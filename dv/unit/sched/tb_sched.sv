// ============================================================================
// tb_sched.sv : unit testbench of the channel scheduler
// ============================================================================

module tb_sched #(
    parameter int NUM_BANKS = 16,
    parameter int RQ_DEPTH  = 64,
    parameter int WQ_DEPTH  = 64
);
  import evn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int BANKS_PER_GROUP = NUM_BANKS / NUM_BANK_GROUPS;
  localparam int TAG_SPACE = 1 << ROB_LINE_W;
  localparam int NEVER = -1_000_000;
  localparam int WATCHDOG = 400_000;
  localparam int AGE_SLACK = 4;
  localparam int AGE_TOP = 65_535;
  localparam int STABLE_CYCLES = 4;
  localparam int ALL_REF_BOUND = 400;
  localparam int DRAIN_HOLD = 8 * WQ_DEPTH;
  localparam int MAX_ERRORS = 20;

  // Cycles that o_wr_retired may trail the true retired number, and the
  // depth of the history kept to measure the lag
  localparam int RETIRE_LAG = 4;
  localparam int RETIRE_HISTORY = 32;

  // Device timing in tCK, the reset values of the timing table
  localparam int T_RCD_CK = 15;
  localparam int T_RP_CK = 15;
  localparam int T_RAS_CK = 34;
  localparam int T_RC_CK = 48;
  localparam int T_RTP_CK = 6;
  localparam int T_WR_CK = 28;
  localparam int T_RRD_CK = 4;
  localparam int T_FAW_CK = 20;
  localparam int T_CCDS_CK = 2;
  localparam int T_CCDL_CK = 4;
  localparam int T_WTRS_CK = 10;
  localparam int T_WTRL_CK = 16;
  localparam int T_RTW_CK = 8;
  localparam int T_RFCAB_CK = 280;
  localparam int T_RFCPB_CK = 140;
  localparam int T_PBR_CK = 72;
  localparam int T_RPAB_CK = 17;

  // Column spacing of the timing model, +TCCD_S and +TCCD_L, at most the
  // reset values above, which the wait bounds below assume
  int t_ccds = T_CCDS_CK;
  int t_ccdl = T_CCDL_CK;

  // Worst cost in engine cycles of one request ahead of an aged one: write
  // recovery, precharge, activate, a piece of the largest record at tCCD_L
  // and a bus turnaround.
  localparam int REQUEST_COST = (T_WR_CK + T_RP_CK + T_RCD_CK + MAX_REC_BURSTS * T_CCDL_CK
                                 + T_WTRL_CK) / 2;

  // Forced bank to REFPB in tCK from the force cycle: a piece started one
  // cycle late ends its bursts at tCCD_L, the bank precharges at the latest
  // of tRTP after that RD, tWR after a WR and tRAS after an ACT in the force
  // cycle, the REFPB follows tRP later, and ACTs of other banks hold it at
  // most tFAW - 3 tRRD more. The stand-in's own refreshes are taken per
  // force (bank_ref_bound), refused offers to the bank as they happen.
  localparam int FORCE_LAST_COL_CK = 3 + (MAX_REC_BURSTS - 1) * T_CCDL_CK;
  localparam int FORCE_PRE_RD_CK = FORCE_LAST_COL_CK + T_RTP_CK;
  localparam int FORCE_PRE_WR_CK = 3 + T_WR_CK;
  localparam int FORCE_PRE_ACT_CK = 1 + T_RAS_CK;
  localparam int FORCE_PRE_CK      = FORCE_PRE_RD_CK > FORCE_PRE_WR_CK
                                     ? (FORCE_PRE_RD_CK > FORCE_PRE_ACT_CK ? FORCE_PRE_RD_CK : FORCE_PRE_ACT_CK)
                                     : (FORCE_PRE_WR_CK > FORCE_PRE_ACT_CK ? FORCE_PRE_WR_CK : FORCE_PRE_ACT_CK);
  localparam int BANK_NEED_CK = FORCE_PRE_CK + T_RP_CK + T_FAW_CK - 3 * T_RRD_CK;
  // margin: two cycles for the stand-in to see the bank closed and offer
  // the REFPB, one for slot rounding
  localparam int BANK_REF_MARGIN = 3;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef struct {
    int act[MAX_BANKS];
    int pre[MAX_BANKS];
    int rd[MAX_BANKS];
    int wr[MAX_BANKS];
    int refpb[MAX_BANKS];
    bit open[MAX_BANKS];
    int row[MAX_BANKS];
    int rd_bg[NUM_BANK_GROUPS];
    int wr_bg[NUM_BANK_GROUPS];
    int rd_any;
    int wr_any;
    int actref;
    int faw[4];
    int refpb_any;
    int refpb_bank;
    int preab;
    int refab;
  } timing_state_t;

  typedef struct {
    bit                    write;
    int                    bank;
    int                    row;
    int                    col;
    int                    count;
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] mask;
  } stim_t;

  typedef struct {
    bit                    write;
    int                    bank;
    int                    row;
    int                    col;
    int                    count;
    int                    tag;
    longint                order;
    int                    accepted;
    int                    number;
    int                    issued;
    int                    older;
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] mask;
    logic [LINE_W-1:0]     expect_data[16];
    bit                    expect_changed[16];
  } request_t;

  typedef struct {
    int unsigned number;
    int          bank;
    int          row;
    int          col;
  } queued_write_t;

  typedef enum int {
    SRC_COL = 0,
    SRC_ROW = 1,
    SRC_REF = 2
  } source_e;

  typedef enum int {
    RF_IDLE,
    RF_CLOSE,
    RF_REFRESH
  } refresh_state_e;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                        clk = 1'b0;
  logic                        rst_n;
  sched_cfg_t                  cfg;
  logic                        rd_valid;
  rd_piece_t                   rd;
  logic                        rd_credit;
  logic                        wr_valid;
  wr_burst_t                   wr;
  logic                        wr_credit;
  logic       [ COUNTER_W-1:0] wr_retired;
  logic                        fence_wait;
  logic                        col_valid;
  phy_cmd_t                    col;
  logic                        col_grant;
  logic                        row_valid;
  phy_cmd_t                    row;
  logic                        row_grant;
  logic       [    LINE_W-1:0] wr_data;
  logic       [LINE_BYTES-1:0] wr_mask;
  logic       [ NUM_BANKS-1:0] rdy_act;
  logic       [ NUM_BANKS-1:0] rdy_pre;
  logic       [ NUM_BANKS-1:0] rdy_rd;
  logic       [ NUM_BANKS-1:0] rdy_wr;
  logic       [           1:0] issue_valid;
  phy_cmd_t   [           1:0] issue;
  logic       [ NUM_BANKS-1:0] act_block;
  logic       [ NUM_BANKS-1:0] bank_force;
  logic       [ NUM_BANKS-1:0] bank_busy;
  logic       [ NUM_BANKS-1:0] rd_pending;
  logic       [ NUM_BANKS-1:0] wr_pending;
  logic                        drain;

  always #5 clk = ~clk;

  evn_sched #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_rd_valid   (rd_valid),
      .i_rd         (rd),
      .o_rd_credit  (rd_credit),
      .i_wr_valid   (wr_valid),
      .i_wr         (wr),
      .o_wr_credit  (wr_credit),
      .o_wr_retired (wr_retired),
      .i_fence_wait (fence_wait),
      .o_col_valid  (col_valid),
      .o_col        (col),
      .i_col_grant  (col_grant),
      .o_row_valid  (row_valid),
      .o_row        (row),
      .i_row_grant  (row_grant),
      .o_wr_data    (wr_data),
      .o_wr_mask    (wr_mask),
      .i_rdy_act    (rdy_act),
      .i_rdy_pre    (rdy_pre),
      .i_rdy_rd     (rdy_rd),
      .i_rdy_wr     (rdy_wr),
      .i_issue_valid(issue_valid),
      .i_issue      (issue),
      .i_act_block  (act_block),
      .i_bank_force (bank_force),
      .o_bank_busy  (bank_busy),
      .o_rd_pending (rd_pending),
      .o_wr_pending (wr_pending),
      .o_drain      (drain)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  int                             cyc = 0;
  timing_state_t                  ts;
  bit                             refuse_col;
  bit                             refuse_row;
  logic                           ref_valid;
  phy_cmd_t                       ref_cmd;
  logic                           ref_grant;
  logic           [NUM_BANKS-1:0] act_block_q;
  phy_cmd_t                       slot_cmd           [              2];
  int                             slot_src           [              2];

  // scoreboard
  request_t                       reqs               [int];
  int                             pending            [              $];
  int                             tag_owner          [      TAG_SPACE];
  logic           [   LINE_W-1:0] dev_mem            [longint];
  logic           [   LINE_W-1:0] ref_mem            [longint];
  stim_t                          stim_q             [              $];
  int                             next_id;
  int                             tag_next;
  longint                         order_next;
  int                             drv_rd_id;
  int                             drv_wr_id;
  int                             rd_credits;
  int                             wr_credits;
  int                             rd_accepted;
  int                             wr_accepted;
  int                             rd_done;
  int                             wr_done;
  int                             rd_credit_total;
  int                             wr_credit_total;
  int                             wr_due_id;
  longint                         wr_due_key;
  int                             errors;
  int                             aged_order_count;
  string                          aged_order_first;
  bit                             trace;

  // stimulus controls
  bit                             stim_go;
  bit                             grant_go;
  bit                             stay_on;
  int                             stay_end;
  cmd_e                           stay_cmd;
  bit                             stream_on;
  int                             stream_bank_lo;
  int                             stream_bank_hi;
  int                             stream_bursts;
  int                             refuse_pct;
  bit                             gen_on;
  int                             gen_left;
  int                             gen_rate;
  int                             gen_write_pct;
  int                             gen_rows;
  int                             gen_bank_mask;
  int                             gen_col_span;
  int                             gen_force_period;
  int                             gen_allbank_period;
  int                             gen_fence_period;

  // refresh stand-in
  refresh_state_e                 rf_state;
  int                             rf_bank;
  logic           [NUM_BANKS-1:0] rf_banks;
  bit                             rf_all;
  int                             rf_start;
  int                             rf_bound;
  bit                             rf_request;
  int                             rf_request_bank;
  bit                             rf_request_all;
  int                             rf_count;
  int                             force_since        [      MAX_BANKS];

  // fence stand-in
  int                             fence_target;
  int                             fence_start;
  bit                             fence_request;
  int                             fence_count;
  int                             fence_max;

  // drain and output tracking
  int                             empty_run;
  int                             fence_run;
  int                             wait_run;
  int                             high_run;
  bit                             drain_q;
  bit                             drain_by_high;
  int                             drain_ends         [              $];
  int                             drain_end_counts   [              $];
  int                             drain_starts;
  int                             hold_count;
  int                             hold_count_late;
  bit                             hold_spent;
  bit                             hold_spent_late;
  int                             hold_round;
  int                             hold_round_late;
  int                             hold_restart;
  int                             hold_marks         [              $];
  int                             hold_marks_late    [              $];
  int                             held_since;
  int                             drain_reads;
  int                             drain_aged_reads;
  int                             drain_late_reads;
  int                             drain_rd_bursts;
  bit                             tb_rd_pend_q       [      MAX_BANKS];
  bit                             tb_wr_pend_q       [      MAX_BANKS];
  bit                             tb_busy_q          [      MAX_BANKS];
  int                             rd_pend_run        [      MAX_BANKS];
  int                             wr_pend_run        [      MAX_BANKS];
  int                             busy_run           [      MAX_BANKS];

  // statistics
  int                             col_cycles;
  int                             first_accept;
  int                             last_done;
  int                             max_wait;
  int                             ap_count;
  int                             longest_pieces;
  int                             changed_reads;
  bit                             col_at             [int];
  int                             first_rd_bank      [      MAX_BANKS];
  int                             done_cycle         [int];

  // retired write count
  queued_write_t                  unretired          [              $];
  int unsigned                    retire_accepted;
  int unsigned                    retire_issued;
  int unsigned                    retire_true;
  logic           [COUNTER_W-1:0] retire_last;
  int unsigned                    retire_history     [ RETIRE_HISTORY];
  int                             retire_lag_max;
  int                             behind_cycles;
  int                             retire_gap_max;

  // row-hit priority tracking
  int                             group_cmd_at       [NUM_BANK_GROUPS];
  int                             drain_run;
  int                             pre_hit_checks;
  int                             hit_choice_checks;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic int bank_of(logic [BG_W-1:0] bg, logic [BA_W-1:0] ba);
    return int'(bg) * BANKS_PER_GROUP + (int'(ba) % BANKS_PER_GROUP);
  endfunction

  function automatic int group_of_bank(int bank);
    return bank / BANKS_PER_GROUP;
  endfunction

  function automatic longint addr_key(int bank, int row_index, int column);
    return (longint'(bank) << 23) | (longint'(row_index) << 6) | longint'(column);
  endfunction

  function automatic logic [LINE_W-1:0] initial_data(longint key);
    logic [LINE_W-1:0] value;
    for (int word = 0; word < LINE_W / 32; word++) begin
      value[word*32 +: 32] = 32'(key * 64'h9E37_79B1 + longint'(word) * 64'h85EB_CA6B) ^ 32'h5A5A_0000;
    end
    return value;
  endfunction

  function automatic logic [LINE_W-1:0] merge(
      logic [LINE_W-1:0] old_value, logic [LINE_W-1:0] new_value, logic [LINE_BYTES-1:0] mask);
    logic [LINE_W-1:0] value;
    value = old_value;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (mask[byte_index]) value[byte_index*8+:8] = new_value[byte_index*8+:8];
    end
    return value;
  endfunction

  function automatic phy_cmd_t make_cmd(cmd_e code, int bank);
    phy_cmd_t c;
    c     = '0;
    c.cmd = code;
    c.bg  = BG_W'(bank / BANKS_PER_GROUP);
    c.ba  = BA_W'(bank % BANKS_PER_GROUP);
    return c;
  endfunction

  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] value;
    for (int word = 0; word < LINE_W / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // ==========================================================================
  // Timing engine
  // ==========================================================================
  function automatic timing_state_t timing_reset();
    timing_state_t s;
    for (int b = 0; b < MAX_BANKS; b++) begin
      s.act[b]   = NEVER;
      s.pre[b]   = NEVER;
      s.rd[b]    = NEVER;
      s.wr[b]    = NEVER;
      s.refpb[b] = NEVER;
      s.open[b]  = 1'b0;
      s.row[b]   = 0;
    end
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      s.rd_bg[g] = NEVER;
      s.wr_bg[g] = NEVER;
    end
    for (int i = 0; i < 4; i++) s.faw[i] = NEVER;
    s.rd_any     = NEVER;
    s.wr_any     = NEVER;
    s.actref     = NEVER;
    s.refpb_any  = NEVER;
    s.refpb_bank = -1;
    s.preab      = NEVER;
    s.refab      = NEVER;
    return s;
  endfunction

  function automatic bit pre_ok(timing_state_t s, int b, int t);
    return s.open[b] && t - s.act[b] >= T_RAS_CK && t - s.rd[b] >= T_RTP_CK
        && t - s.wr[b] >= T_WR_CK;
  endfunction

  function automatic bit cmd_legal(timing_state_t s, phy_cmd_t c, int t);
    int b;
    int g;
    b = bank_of(c.bg, c.ba);
    g = int'(c.bg);
    if (t - s.refab < T_RFCAB_CK) return 1'b0;
    case (c.cmd)
      CMD_ACT:
      return !s.open[b] && t - s.act[b] >= T_RC_CK && t - s.pre[b] >= T_RP_CK
            && t - s.refpb[b] >= T_RFCPB_CK && t - s.actref >= T_RRD_CK
            && t - s.faw[3] >= T_FAW_CK && t - s.preab >= T_RPAB_CK;
      CMD_RD:
      return s.open[b] && t - s.act[b] >= T_RCD_CK && t - s.rd_bg[g] >= t_ccdl
            && t - s.rd_any >= t_ccds && t - s.wr_bg[g] >= T_WTRL_CK
            && t - s.wr_any >= T_WTRS_CK;
      CMD_WR:
      return s.open[b] && t - s.act[b] >= T_RCD_CK && t - s.wr_bg[g] >= t_ccdl
            && t - s.wr_any >= t_ccds && t - s.rd_any >= T_RTW_CK;
      CMD_PRE: return pre_ok(s, b, t);
      CMD_PREAB: begin
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (s.open[k] && !pre_ok(s, k, t)) return 1'b0;
        end
        return 1'b1;
      end
      CMD_REFPB:
      return !s.open[b] && t - s.pre[b] >= T_RP_CK && t - s.preab >= T_RPAB_CK
            && t - s.refpb[b] >= T_RFCPB_CK && t - s.actref >= T_RRD_CK
            && t - s.faw[3] >= T_FAW_CK
            && (s.refpb_bank == b || t - s.refpb_any >= T_PBR_CK);
      CMD_REFAB: begin
        if (t - s.preab < T_RPAB_CK) return 1'b0;
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (s.open[k] || t - s.pre[k] < T_RP_CK || t - s.refpb[k] < T_RFCPB_CK) return 1'b0;
        end
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic timing_state_t cmd_apply(timing_state_t s, phy_cmd_t c, int t);
    int b;
    int g;
    b = bank_of(c.bg, c.ba);
    g = int'(c.bg);
    case (c.cmd)
      CMD_ACT: begin
        s.open[b] = 1'b1;
        s.row[b]  = int'(c.row);
        s.act[b]  = t;
        s.actref  = t;
        s.faw[3]  = s.faw[2];
        s.faw[2]  = s.faw[1];
        s.faw[1]  = s.faw[0];
        s.faw[0]  = t;
      end
      CMD_RD: begin
        s.rd[b]    = t;
        s.rd_bg[g] = t;
        s.rd_any   = t;
        if (c.ap) begin
          s.open[b] = 1'b0;
          s.pre[b]  = t + T_RTP_CK;
        end
      end
      CMD_WR: begin
        s.wr[b]    = t;
        s.wr_bg[g] = t;
        s.wr_any   = t;
        if (c.ap) begin
          s.open[b] = 1'b0;
          s.pre[b]  = t + T_WR_CK;
        end
      end
      CMD_PRE: begin
        s.open[b] = 1'b0;
        s.pre[b]  = t;
      end
      CMD_PREAB: begin
        for (int k = 0; k < NUM_BANKS; k++) begin
          if (s.open[k]) s.pre[k] = t;
          s.open[k] = 1'b0;
        end
        s.preab = t;
      end
      CMD_REFPB: begin
        s.refpb[b]   = t;
        s.actref     = t;
        s.refpb_any  = t;
        s.refpb_bank = b;
        s.faw[3]     = s.faw[2];
        s.faw[2]     = s.faw[1];
        s.faw[1]     = s.faw[0];
        s.faw[0]     = t;
      end
      CMD_REFAB: s.refab = t;
      default:   ;
    endcase
    return s;
  endfunction

  function automatic bit pair_legal(timing_state_t s, int cycle, phy_cmd_t first, bit first_valid,
                                    phy_cmd_t second, bit second_valid);
    if (first_valid) begin
      if (!cmd_legal(s, first, 2 * cycle)) return 1'b0;
      s = cmd_apply(s, first, 2 * cycle);
    end
    if (second_valid && !cmd_legal(s, second, 2 * cycle + 1)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit legal_in_cycle(timing_state_t s, phy_cmd_t c, int cycle);
    return cmd_legal(s, c, 2 * cycle) || cmd_legal(s, c, 2 * cycle + 1);
  endfunction

  // ==========================================================================
  // Command arbiter stand-in
  // ==========================================================================
  // Grants every legal offer in priority order forced refresh, column, row,
  // other refresh, each in the earliest slot that keeps both slots legal.
  always_comb begin
    phy_cmd_t cand_cmd;
    bit       cand_valid;
    int       source;
    bit       placed;
    bit       slot_used  [2];
    bit       fits;

    slot_used[0] = 1'b0;
    slot_used[1] = 1'b0;
    slot_cmd[0]  = '0;
    slot_cmd[1]  = '0;
    slot_src[0]  = -1;
    slot_src[1]  = -1;
    col_grant    = 1'b0;
    row_grant    = 1'b0;
    ref_grant    = 1'b0;

    for (int i = 0; i < 3; i++) begin
      if (ref_valid && ref_cmd.cmd != CMD_NOP) source = (i == 0) ? SRC_REF : i - 1;
      else source = i;
      cand_valid = 1'b0;
      cand_cmd   = '0;
      case (source)
        SRC_COL: begin
          cand_valid = rst_n && grant_go && col_valid && !refuse_col;
          cand_cmd   = col;
        end
        SRC_ROW: begin
          cand_valid = rst_n && grant_go && row_valid && !refuse_row;
          cand_cmd   = row;
        end
        default: begin
          cand_valid = rst_n && ref_valid;
          cand_cmd   = ref_cmd;
        end
      endcase
      placed = 1'b0;
      if (cand_valid) begin
        for (int s = 0; s < 2; s++) begin
          if (!placed && !slot_used[s]) begin
            if (s == 0) fits = pair_legal(ts, cyc, cand_cmd, 1'b1, slot_cmd[1], slot_used[1]);
            else fits = pair_legal(ts, cyc, slot_cmd[0], slot_used[0], cand_cmd, 1'b1);
            if (fits) begin
              slot_used[s] = 1'b1;
              slot_cmd[s]  = cand_cmd;
              slot_src[s]  = source;
              placed       = 1'b1;
            end
          end
        end
      end
      if (placed) begin
        case (source)
          SRC_COL: col_grant = 1'b1;
          SRC_ROW: row_grant = 1'b1;
          default: ref_grant = 1'b1;
        endcase
      end
    end

    issue_valid[0] = slot_used[0];
    issue_valid[1] = slot_used[1];
    issue[0]       = slot_cmd[0];
    issue[1]       = slot_cmd[1];

    // SRE and SRX of the stay stand-in, for the scheduler checker's bound
    if (stay_cmd != CMD_NOP && !slot_used[1]) begin
      issue_valid[1] = 1'b1;
      issue[1]       = '0;
      issue[1].cmd   = stay_cmd;
    end
  end

  // ==========================================================================
  // Scoreboard helpers
  // ==========================================================================
  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", cyc, message);
    if (errors >= MAX_ERRORS) $fatal(1, "too many errors");
  endtask

  function automatic logic [LINE_W-1:0] dev_read(longint key);
    if (dev_mem.exists(key)) return dev_mem[key];
    return initial_data(key);
  endfunction

  function automatic logic [LINE_W-1:0] ref_read(longint key);
    if (ref_mem.exists(key)) return ref_mem[key];
    return initial_data(key);
  endfunction

  function automatic bit in_progress(int bank);
    foreach (pending[i]) begin
      if (!reqs[pending[i]].write && reqs[pending[i]].bank == bank && reqs[pending[i]].issued > 0)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_in_progress();
    foreach (pending[i]) begin
      if (!reqs[pending[i]].write && reqs[pending[i]].issued > 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int pending_count(bit write);
    int n;
    n = 0;
    foreach (pending[i]) if (reqs[pending[i]].write == write) n++;
    return n;
  endfunction

  function automatic bit read_waits_on_write();
    foreach (pending[i]) begin
      if (!reqs[pending[i]].write) begin
        for (int j = 0; j < i; j++) begin
          if (reqs[pending[j]].write && reqs[pending[j]].bank == reqs[pending[i]].bank
              && reqs[pending[j]].row == reqs[pending[i]].row)
            return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A queued hit, other than the piece itself, accepted at least three
  // cycles ago so that the scheduler has seen it.
  function automatic bit queued_hit(int id, int bank, int row_index, int min_age);
    foreach (pending[i]) begin
      if (pending[i] != id && reqs[pending[i]].bank == bank && reqs[pending[i]].row == row_index
          && cyc - reqs[pending[i]].accepted >= min_age)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit bank_exempt(int bank, int row_index);
    if (bank_force[bank] || force_since[bank] != NEVER) return 1'b1;
    foreach (pending[i]) begin
      if (!reqs[pending[i]].write && reqs[pending[i]].bank == bank && reqs[pending[i]].row != row_index
          && cyc - reqs[pending[i]].accepted > int'(cfg.age_cap) - AGE_SLACK)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic dump_queue();
    foreach (pending[i]) begin
      if (reqs[pending[i]].write || reqs[pending[i]].issued > 0) begin
        $display("  %s %0d bank %0d row %0d col %0d accepted %0d issued %0d of %0d",
                 reqs[pending[i]].write ? "write" : "read ", pending[i], reqs[pending[i]].bank,
                 reqs[pending[i]].row, reqs[pending[i]].col, reqs[pending[i]].accepted,
                 reqs[pending[i]].issued, reqs[pending[i]].count);
      end
      if (reqs[pending[i]].write) begin
        for (int j = 0; j < i; j++) begin
          if (!reqs[pending[j]].write && reqs[pending[j]].bank == reqs[pending[i]].bank
              && reqs[pending[j]].row == reqs[pending[i]].row) begin
            $display("    behind read %0d accepted %0d issued %0d of %0d", pending[j],
                     reqs[pending[j]].accepted, reqs[pending[j]].issued, reqs[pending[j]].count);
          end
        end
      end
    end
    $display("  open rows:");
    for (int b = 0; b < NUM_BANKS; b++)
      if (ts.open[b]) $display("    bank %0d row %0d", b, ts.row[b]);
  endtask

  // Number of the oldest queued write, or the count accepted when none is
  // queued. The pending list is kept in acceptance order.
  function automatic int oldest_write();
    foreach (pending[i]) if (reqs[pending[i]].write) return reqs[pending[i]].number;
    return wr_accepted;
  endfunction

  task automatic complete(int id);
    int index[$];
    index = pending.find_first_index(x) with (x == id);
    if (index.size() != 0) pending.delete(index[0]);
    if (reqs[id].write) wr_done++;
    else rd_done++;
    last_done      = cyc;
    done_cycle[id] = cyc;
    if (cyc - reqs[id].accepted > max_wait) max_wait = cyc - reqs[id].accepted;
  endtask

  // A new piece may not start on a forced bank, nor on a bank that holds an
  // older request past the age cap for another row. Once ages have stopped
  // at the top, a write counts as older than a read.
  task automatic check_new_piece(int id, int bank, int row_index);
    string message;
    if (force_since[bank] != NEVER && cyc > force_since[bank] + 1) begin
      fail($sformatf(
           "new %s to forced bank %0d (forced since cycle %0d)",
           reqs[id].write ? "WR" : "read piece",
           bank,
           force_since[bank]
           ));
    end
    foreach (pending[i]) begin
      if (!reqs[pending[i]].write && reqs[pending[i]].bank == bank && reqs[pending[i]].row != row_index
          && reqs[pending[i]].order < reqs[id].order && !drain_holds(
              pending[i]
          ) && cyc - reqs[pending[i]].accepted > int'(cfg.age_cap) + AGE_SLACK &&
              !(reqs[id].write && cyc - reqs[id].accepted > AGE_TOP + AGE_SLACK)) begin
        message = $sformatf(
            "bank %0d starts row %0d request %0d (%0d cycles old) while read %0d for row %0d is %0d cycles old (age cap %0d)",
            bank,
            row_index,
            id,
            cyc - reqs[id].accepted,
            pending[i],
            reqs[pending[i]].row,
            cyc - reqs[pending[i]].accepted,
            cfg.age_cap
        );
        if (cyc - reqs[id].accepted > int'(cfg.age_cap)) begin
          // both past the cap: counted, reported once at the end
          if (aged_order_count == 0) aged_order_first = message;
          aged_order_count++;
        end else begin
          fail(message);
        end
        break;
      end
    end
  endtask

  // A drain starts no read piece that holds back no write while the drain
  // hold lasts, aged or not. A drain that has just started may still take a
  // piece picked before it.
  task automatic check_drain_read(int id);
    if (!drain) return;
    drain_reads++;
    if (cyc - reqs[id].accepted > int'(cfg.age_cap)) drain_aged_reads++;
    if (drain_run >= STABLE_CYCLES) drain_late_reads++;
    if (drain_run >= STABLE_CYCLES && hold_sure() && !holds_back_write(id)) begin
      fail($sformatf(
           "read piece %0d (%0d cycles old) started in a drain %0d cycles into the drain hold of %0d",
           id,
           cyc - reqs[id].accepted,
           hold_count,
           DRAIN_HOLD
           ));
    end
  endtask

  // ==========================================================================
  // Issued commands
  // ==========================================================================
  task automatic observe_read(phy_cmd_t c, timing_state_t s);
    int       b;
    int       id;
    int       k;
    longint   key;
    request_t r;
    bit       last;

    b  = bank_of(c.bg, c.ba);
    id = tag_owner[int'(c.tag)];
    if (id < 0) begin
      fail($sformatf("RD bank %0d col %0d tag %0d matches no queued burst", b, c.col, c.tag));
      return;
    end
    r = reqs[id];
    k = (int'(c.tag) - r.tag + TAG_SPACE) % TAG_SPACE;
    if (r.accepted < 0)
      fail($sformatf("RD tag %0d of piece %0d issued before acceptance", c.tag, id));
    if (k != r.issued)
      fail($sformatf("piece %0d burst %0d issued after %0d bursts", id, k, r.issued));
    if (r.bank != b) fail($sformatf("piece %0d of bank %0d read from bank %0d", id, r.bank, b));
    if (s.row[b] != r.row)
      fail($sformatf("piece %0d of row %0d read while row %0d is open", id, r.row, s.row[b]));
    if (int'(c.col) != r.col + k)
      fail($sformatf("piece %0d burst %0d at col %0d, expected %0d", id, k, c.col, r.col + k));

    foreach (pending[i]) begin
      if (reqs[pending[i]].write && reqs[pending[i]].bank == b && reqs[pending[i]].row == r.row
          && reqs[pending[i]].order < r.order) begin
        fail($sformatf("piece %0d read before older write %0d to its row", id, pending[i]));
        break;
      end
    end

    key = addr_key(b, s.row[b], int'(c.col));
    if (k < r.count && dev_read(key) !== r.expect_data[k]) begin
      fail($sformatf(
           "piece %0d burst %0d (bank %0d row %0d col %0d) reads data that differs from acceptance order",
           id,
           k,
           b,
           s.row[b],
           c.col
           ));
    end
    if (k < r.count && r.expect_changed[k]) changed_reads++;

    if (k == 0) check_new_piece(id, b, r.row);
    if (k == 0) check_drain_read(id);
    if (drain) drain_rd_bursts++;

    last = (k == r.count - 1);
    if (c.ap) ap_count++;
    if (c.ap && !last)
      fail($sformatf("piece %0d burst %0d of %0d carries auto-precharge", id, k, r.count));
    if (last && c.ap && queued_hit(id, b, r.row, 3) && !bank_exempt(b, r.row)) begin
      fail($sformatf("piece %0d closes row %0d of bank %0d with a queued hit", id, r.row, b));
    end
    if (last && !c.ap && !queued_hit(id, b, r.row, 0)) begin
      fail($sformatf(
           "piece %0d ends without auto-precharge and no queued hit on row %0d of bank %0d",
           id,
           r.row,
           b
           ));
    end

    tag_owner[int'(c.tag)] = -1;
    r.issued++;
    reqs[id] = r;
    if (first_rd_bank[b] == NEVER) first_rd_bank[b] = cyc;
    if (r.issued == r.count) complete(id);
  endtask

  task automatic observe_write(phy_cmd_t c, timing_state_t s);
    int     b;
    int     id;
    longint key;

    b  = bank_of(c.bg, c.ba);
    id = -1;
    foreach (pending[i]) begin
      if (reqs[pending[i]].write && reqs[pending[i]].bank == b && reqs[pending[i]].row == s.row[b]
          && reqs[pending[i]].col == int'(c.col)) begin
        id = pending[i];
        break;
      end
    end
    if (id < 0) begin
      fail($sformatf("WR bank %0d row %0d col %0d matches no queued write", b, s.row[b], c.col));
      return;
    end

    foreach (pending[i]) begin
      if (!reqs[pending[i]].write && reqs[pending[i]].bank == b && reqs[pending[i]].row == s.row[b]
          && reqs[pending[i]].order < reqs[id].order) begin
        fail($sformatf(
             "write %0d to row %0d of bank %0d issued before older read piece %0d (%0d of %0d bursts issued)",
             id,
             s.row[b],
             b,
             pending[i],
             reqs[pending[i]].issued,
             reqs[pending[i]].count
             ));
        break;
      end
    end

    check_new_piece(id, b, s.row[b]);
    key             = addr_key(b, s.row[b], int'(c.col));
    wr_due_id       = id;
    wr_due_key      = key;
    reqs[id].issued = 1;
    complete(id);
  endtask

  task automatic observe_act(phy_cmd_t c);
    int b;
    bit wanted;
    b = bank_of(c.bg, c.ba);
    wanted = 1'b0;
    foreach (pending[i]) begin
      if (reqs[pending[i]].bank == b && reqs[pending[i]].row == int'(c.row)) wanted = 1'b1;
    end
    if (!wanted)
      fail($sformatf("ACT bank %0d row %0d with no queued request to the row", b, c.row));
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic bit tags_free(int count);
    for (int k = 0; k < count; k++) begin
      if (tag_owner[(tag_next+k)%TAG_SPACE] != -1) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic start_read(stim_t item);
    request_t r;
    int       id;
    id         = next_id++;
    r.write    = 1'b0;
    r.bank     = item.bank;
    r.row      = item.row;
    r.col      = item.col;
    r.count    = item.count;
    r.tag      = tag_next;
    r.order    = -1;
    r.accepted = -1;
    r.issued   = 0;
    r.older    = 0;
    r.data     = '0;
    r.mask     = '0;
    for (int k = 0; k < item.count; k++) tag_owner[(tag_next+k)%TAG_SPACE] = id;
    tag_next  = (tag_next + item.count) % TAG_SPACE;
    reqs[id]  = r;
    drv_rd_id = id;
    if (item.count == MAX_REC_BURSTS) longest_pieces++;
    rd_credits--;
    rd_valid <= 1'b1;
    rd <= '{
        bg: BG_W'(item.bank / BANKS_PER_GROUP),
        ba: BA_W'(item.bank % BANKS_PER_GROUP),
        row: ROW_W'(item.row),
        col: COL_W'(item.col),
        count: NBURST_W'(item.count),
        tag: ROB_LINE_W'(r.tag)
    };
  endtask

  task automatic start_write(stim_t item);
    request_t r;
    int       id;
    id         = next_id++;
    r.write    = 1'b1;
    r.bank     = item.bank;
    r.row      = item.row;
    r.col      = item.col;
    r.count    = 1;
    r.tag      = -1;
    r.order    = -1;
    r.accepted = -1;
    r.issued   = 0;
    r.older    = 0;
    r.data     = item.data;
    r.mask     = item.mask;
    reqs[id]   = r;
    drv_wr_id  = id;
    wr_credits--;
    wr_valid <= 1'b1;
    wr <= '{
        bg: BG_W'(item.bank / BANKS_PER_GROUP),
        ba: BA_W'(item.bank % BANKS_PER_GROUP),
        row: ROW_W'(item.row),
        col: COL_W'(item.col),
        data: item.data,
        mask: item.mask
    };
  endtask

  function automatic stim_t random_item(bit write);
    stim_t item;
    int    banks [$];
    for (int b = 0; b < NUM_BANKS; b++) if (gen_bank_mask[b]) banks.push_back(b);
    item.write = write;
    item.bank  = banks[$urandom_range(0, banks.size()-1)];
    item.row   = $urandom_range(0, gen_rows - 1);
    if (write) begin
      item.count = 1;
      item.col   = $urandom_range(0, gen_col_span - 1);
      item.data  = random_line();
      item.mask  = ($urandom_range(0, 3) == 0) ? LINE_BYTES'({$urandom}) : '1;
    end else begin
      item.count = ($urandom_range(0, 9) == 0) ? $urandom_range(5, MAX_REC_BURSTS) :
          $urandom_range(1, 4);
      if (item.count > gen_col_span) item.count = gen_col_span;
      item.col  = $urandom_range(0, gen_col_span - item.count);
      item.data = '0;
      item.mask = '0;
    end
    return item;
  endfunction

  task automatic schedule_pushes();
    stim_t item;
    bit    took_rd;
    bit    took_wr;

    took_rd = 1'b0;
    took_wr = 1'b0;
    rd_valid <= 1'b0;
    wr_valid <= 1'b0;
    drv_rd_id = -1;
    drv_wr_id = -1;

    for (int pass = 0; pass < 2; pass++) begin
      if (!stim_go || stim_q.size() == 0) break;
      item = stim_q[0];
      if (item.write) begin
        if (took_wr || wr_credits == 0) break;
        start_write(item);
        took_wr = 1'b1;
      end else begin
        if (took_rd || rd_credits == 0 || !tags_free(item.count)) break;
        start_read(item);
        took_rd = 1'b1;
      end
      void'(stim_q.pop_front());
    end

    if (stim_go && stream_on && !took_rd && rd_credits > 0 && tags_free(stream_bursts)) begin
      item.write = 1'b0;
      item.bank  = $urandom_range(stream_bank_lo, stream_bank_hi);
      item.row   = $urandom_range(0, 3);
      item.count = stream_bursts;
      item.col   = stream_bursts * $urandom_range(0, 64 / stream_bursts - 1);
      item.data  = '0;
      item.mask  = '0;
      start_read(item);
    end
  endtask

  // A write and a read accepted in the same cycle are taken as the write
  // first: the write gets the older order, the earlier queue place and its
  // data in the reference before the read samples it.
  task automatic accept_pushes();
    request_t r;
    longint   key;
    if (wr_valid && drv_wr_id >= 0) begin
      r               = reqs[drv_wr_id];
      r.accepted      = cyc;
      r.order         = order_next++;
      r.older         = pending.size();
      r.number        = wr_accepted;
      key             = addr_key(r.bank, r.row, r.col);
      ref_mem[key]    = merge(ref_read(key), r.data, r.mask);
      reqs[drv_wr_id] = r;
      pending.push_back(drv_wr_id);
      wr_accepted++;
      if (first_accept == NEVER) first_accept = cyc;
    end
    if (rd_valid && drv_rd_id >= 0) begin
      r          = reqs[drv_rd_id];
      r.accepted = cyc;
      r.order    = order_next++;
      r.older    = pending.size();
      for (int k = 0; k < r.count; k++) begin
        key = addr_key(r.bank, r.row, r.col + k);
        r.expect_data[k]    = ref_read(key);
        r.expect_changed[k] = ref_mem.exists(key);
      end
      reqs[drv_rd_id] = r;
      pending.push_back(drv_rd_id);
      rd_accepted++;
      if (first_accept == NEVER) first_accept = cyc;
    end
  endtask

  // ==========================================================================
  // Refresh manager stand-in
  // ==========================================================================
  // Cycles from a bank's force to its REFPB: the later of what the bank
  // needs and the end of the stand-in's own refreshes that hold the REFPB.
  // A REFAB or a REFPB of the same bank leaves the bank closed and a REFPB
  // of another bank runs beside the bank's close, so the two overlap.
  function automatic int bank_ref_bound(int bank, int start);
    int t0;
    int held;
    t0   = 2 * start;
    held = 0;
    if (ts.refab + T_RFCAB_CK - t0 > held) held = ts.refab + T_RFCAB_CK - t0;
    if (ts.preab + T_RPAB_CK - t0 > held) held = ts.preab + T_RPAB_CK - t0;
    if (ts.refpb[bank] + T_RFCPB_CK - t0 > held) held = ts.refpb[bank] + T_RFCPB_CK - t0;
    if (ts.refpb_bank != bank && ts.refpb_any + T_PBR_CK - t0 > held)
      held = ts.refpb_any + T_PBR_CK - t0;
    if (BANK_NEED_CK > held) held = BANK_NEED_CK;
    return (held + 1) / 2 + BANK_REF_MARGIN;
  endfunction

  task automatic refresh_step(bit granted);
    phy_cmd_t next_cmd;
    bit       close_done;

    // The bank masks are written whole. Verilator kept only the last of the
    // nonblocking bit writes of a loop to act_block, which the test process
    // also writes, so an all-bank force blocked one bank.

    next_cmd = '0;
    case (rf_state)
      RF_IDLE: begin
        if (rf_request) begin
          rf_request = 1'b0;
          rf_all     = rf_request_all;
          rf_bank    = rf_request_bank;
          rf_start   = cyc + 1;
          rf_state   = RF_CLOSE;
          rf_bound   = rf_all ? ALL_REF_BOUND : bank_ref_bound(rf_bank, rf_start);
          rf_banks   = '0;
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (rf_all || b == rf_bank) begin
              force_since[b] = cyc + 1;
              rf_banks[b]    = 1'b1;
            end
          end
          act_block  <= act_block | rf_banks;
          bank_force <= bank_force | rf_banks;
        end
      end
      RF_CLOSE: begin
        if (granted) begin
          rf_state = RF_REFRESH;
        end else if (rf_all) begin
          close_done = 1'b1;
          for (int b = 0; b < NUM_BANKS; b++) if (ts.open[b]) close_done = 1'b0;
          if (close_done) rf_state = RF_REFRESH;
          else if (!any_in_progress()) next_cmd = make_cmd(CMD_PREAB, 0);
        end else begin
          if (!ts.open[rf_bank]) rf_state = RF_REFRESH;
          else if (!in_progress(rf_bank)) next_cmd = make_cmd(CMD_PRE, rf_bank);
        end
      end
      RF_REFRESH: begin
        if (granted) begin
          rf_state = RF_IDLE;
          rf_count++;
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (rf_all || b == rf_bank) force_since[b] = NEVER;
          end
          act_block  <= act_block & ~rf_banks;
          bank_force <= bank_force & ~rf_banks;
        end
      end
      default: ;
    endcase

    if (rf_state == RF_REFRESH && !granted) begin
      next_cmd = rf_all ? make_cmd(CMD_REFAB, 0) : make_cmd(CMD_REFPB, rf_bank);
    end
    if (rf_state != RF_IDLE) begin
      // a refused offer to the forced bank delays it by one cycle
      if (!rf_all && ((refuse_col && col_valid && !col_grant && bank_of(
              col.bg, col.ba
          ) == rf_bank) || (refuse_row && row_valid && !row_grant && bank_of(
              row.bg, row.ba
          ) == rf_bank))) begin
        rf_bound++;
      end
      if (cyc - rf_start == rf_bound) begin
        fail($sformatf(
             "refresh of %s not issued %0d cycles after its force",
             rf_all ? "all banks" : $sformatf(
                 "bank %0d", rf_bank
             ),
             rf_bound
             ));
        if (trace) dump_queue();
      end
    end
    ref_valid <= next_cmd.cmd != CMD_NOP;
    ref_cmd   <= next_cmd;
  endtask

  // ==========================================================================
  // Per-cycle checks
  // ==========================================================================
  task automatic check_drain();
    int rq_n;
    int wq_n;
    bit held;
    bit holding;
    rq_n      = pending_count(1'b0);
    wq_n      = pending_count(1'b1);

    empty_run = (wq_n > 0 && rq_n == 0) ? empty_run + 1 : 0;
    fence_run = (wq_n > 0 && fence_wait) ? fence_run + 1 : 0;
    wait_run  = (wq_n > 0 && read_waits_on_write()) ? wait_run + 1 : 0;
    high_run  = (wq_n >= int'(cfg.wq_high)) ? high_run + 1 : 0;
    held      = empty_run > STABLE_CYCLES || fence_run > STABLE_CYCLES || wait_run > STABLE_CYCLES;
    holding   = empty_run > 2 || fence_run > 2 || wait_run > 2;

    if (held && !drain) begin
      fail($sformatf(
           "no drain while its condition holds (reads %0d, writes %0d, fence %0b)",
           rq_n,
           wq_n,
           fence_wait
           ));
    end
    if (high_run > STABLE_CYCLES && !drain) begin
      fail($sformatf("no drain with %0d writes queued (high watermark %0d)", wq_n, cfg.wq_high));
    end

    if (drain && !drain_q) begin
      drain_starts++;
      drain_by_high = wq_n >= int'(cfg.wq_high) - 2 && empty_run == 0 && fence_run == 0 && wait_run == 0;
    end
    if (!drain && drain_q) begin
      drain_ends.push_back(cyc);
      drain_end_counts.push_back(wq_n);
      if (holding)
        fail($sformatf("drain ended while its condition held (reads %0d, writes %0d)", rq_n, wq_n));
      if (drain_by_high && wq_n > int'(cfg.wq_low) + 1 && !holding) begin
        fail($sformatf(
             "high-watermark drain ended with %0d writes queued (low watermark %0d)",
             wq_n,
             cfg.wq_low
             ));
      end
    end
    drain_q = drain;
  endtask

  task automatic check_bank_outputs();
    bit view_rd;
    bit view_wr;
    bit view_busy;
    for (int b = 0; b < NUM_BANKS; b++) begin
      view_rd   = 1'b0;
      view_wr   = 1'b0;
      view_busy = 1'b0;
      foreach (pending[i]) begin
        if (reqs[pending[i]].bank == b) begin
          if (reqs[pending[i]].write) view_wr = 1'b1;
          else view_rd = 1'b1;
          if (!reqs[pending[i]].write && reqs[pending[i]].issued > 0) view_busy = 1'b1;
        end
      end
      rd_pend_run[b] = (view_rd == tb_rd_pend_q[b]) ? rd_pend_run[b] + 1 : 0;
      wr_pend_run[b] = (view_wr == tb_wr_pend_q[b]) ? wr_pend_run[b] + 1 : 0;
      busy_run[b]    = (view_busy == tb_busy_q[b]) ? busy_run[b] + 1 : 0;
      tb_rd_pend_q[b] = view_rd;
      tb_wr_pend_q[b] = view_wr;
      tb_busy_q[b]    = view_busy;
      if (rd_pend_run[b] > STABLE_CYCLES && rd_pending[b] !== view_rd) begin
        fail($sformatf(
             "o_rd_pending[%0d] is %0b, queue holds %0s reads for the bank",
             b,
             rd_pending[b],
             view_rd ? "" : "no"
             ));
        rd_pend_run[b] = 0;
      end
      if (wr_pend_run[b] > STABLE_CYCLES && wr_pending[b] !== view_wr) begin
        fail($sformatf(
             "o_wr_pending[%0d] is %0b, queue holds %0s writes for the bank",
             b,
             wr_pending[b],
             view_wr ? "" : "no"
             ));
        wr_pend_run[b] = 0;
      end
      if (busy_run[b] > STABLE_CYCLES && bank_busy[b] !== view_busy) begin
        fail($sformatf("o_bank_busy[%0d] is %0b, piece in progress %0b", b, bank_busy[b], view_busy
             ));
        busy_run[b] = 0;
      end
    end
  endtask

  // Every request issues within the age cap plus the worst cost of every
  // request that was queued ahead of it at acceptance, plus one in-progress
  // piece, a full write batch, the drain hold and one all-bank refresh.
  function automatic int wait_bound(request_t r);
    return int'(cfg.age_cap) + REQUEST_COST * (r.older + 1) + 2 * WQ_DEPTH + DRAIN_HOLD
           + ALL_REF_BOUND;
  endfunction

  // Drain hold as the specification counts it: drain cycles with a read past
  // the age cap queued, restarted once no queued read is past the cap. At
  // expiry the aged reads are marked, and the count stays at zero until every
  // marked read has issued. Two counts bracket the scheduler's. The first
  // counts reads as aged AGE_SLACK cycles early and marks only those aged
  // AGE_SLACK cycles late, so it expires and restarts no later than the
  // scheduler. The second does the opposite and expires and restarts no
  // earlier. A read is surely held while both count in the same round, and
  // may be held unless both are spent in the same round.
  function automatic bit read_aged_queued(int slack);
    foreach (pending[i]) begin
      if (!reqs[pending[i]].write && cyc - reqs[pending[i]].accepted > int'(cfg.age_cap) + slack)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit marks_left(int marks[$]);
    foreach (marks[i]) begin
      if (!done_cycle.exists(marks[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic hold_step(int count_slack, int mark_slack, ref int count, ref bit spent,
                           ref int round, ref int marks[$]);
    if (spent) begin
      if (!marks_left(marks)) begin
        spent = 1'b0;
        count = 0;
        round++;
        hold_restart = cyc;
      end
    end else if (!read_aged_queued(count_slack)) begin
      count = 0;
    end else if (drain) begin
      count++;
      if (count >= DRAIN_HOLD) begin
        spent = 1'b1;
        marks.delete();
        foreach (pending[i]) begin
          if (!reqs[pending[i]].write
              && cyc - reqs[pending[i]].accepted > int'(cfg.age_cap) + mark_slack)
            marks.push_back(pending[i]);
        end
      end
    end
  endtask

  task automatic track_drain_hold();
    hold_step(-AGE_SLACK, AGE_SLACK, hold_count, hold_spent, hold_round, hold_marks);
    hold_step(AGE_SLACK, -AGE_SLACK, hold_count_late, hold_spent_late, hold_round_late,
              hold_marks_late);
    if (drain && !(hold_spent && hold_spent_late && hold_round == hold_round_late))
      held_since = cyc;
  endtask

  // Both counts run in one round, short of the drain hold, and the last
  // restart is past the pipeline
  function automatic bit hold_sure();
    return !hold_spent && !hold_spent_late && hold_round == hold_round_late
           && hold_count < DRAIN_HOLD - AGE_SLACK && cyc - hold_restart > STABLE_CYCLES;
  endfunction

  // A queued write to the row of read id that was accepted after it
  function automatic bit holds_back_write(int id);
    foreach (pending[i]) begin
      if (reqs[pending[i]].write && reqs[pending[i]].bank == reqs[id].bank
          && reqs[pending[i]].row == reqs[id].row && reqs[pending[i]].order > reqs[id].order)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The drain may hold read id back: not started, and the drain hold not
  // spent. The last held cycle is kept for the pipeline.
  function automatic bit drain_holds(int id);
    return !reqs[id].write && reqs[id].issued == 0 && cyc - held_since <= STABLE_CYCLES;
  endfunction

  // The bound of a request queued through a stay counts from its end
  task automatic check_progress();
    if (stay_on) return;
    foreach (pending[i]) begin
      int from;
      from = (reqs[pending[i]].accepted > stay_end) ? reqs[pending[i]].accepted : stay_end;
      if (cyc - from == wait_bound(reqs[pending[i]])) begin
        fail($sformatf(
             "%s %0d (bank %0d row %0d) not issued %0d cycles after acceptance",
             reqs[pending[i]].write ? "write" : "read piece",
             pending[i],
             reqs[pending[i]].bank,
             reqs[pending[i]].row,
             wait_bound(
                 reqs[pending[i]]
             )
             ));
      end
    end
  endtask

  // A request to a row other than the open row of its bank that is past the
  // age cap, less the slack, exempts the bank from the row-hit rules.
  function automatic bit aged_other_row(int bank);
    foreach (pending[i]) begin
      if (reqs[pending[i]].bank == bank && !(ts.open[bank] && reqs[pending[i]].row == ts.row[bank])
          && cyc - reqs[pending[i]].accepted > int'(cfg.age_cap) - AGE_SLACK)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit any_aged();
    foreach (pending[i]) begin
      if (cyc - reqs[pending[i]].accepted > int'(cfg.age_cap) - AGE_SLACK) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit hit_ready(int id);
    return reqs[id].write ? rdy_wr[reqs[id].bank] : rdy_rd[reqs[id].bank];
  endfunction

  // Queued ahead of the request: an access of the other kind to its row
  function automatic bit held_by_order(int id);
    foreach (pending[i]) begin
      if (reqs[pending[i]].order < reqs[id].order && reqs[pending[i]].write != reqs[id].write
          && reqs[pending[i]].bank == reqs[id].bank && reqs[pending[i]].row == reqs[id].row)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A queued request may issue now: accepted at least three cycles ago, so
  // the scheduler has seen it, with the drain state unchanged for three
  // cycles, a read outside a drain or a piece in progress, a write in a
  // drain, and no older access of the other kind to its row.
  function automatic bit may_issue(int id);
    if (cyc - reqs[id].accepted < 3 || drain_run < 3) return 1'b0;
    if (reqs[id].write ? !drain : (drain && reqs[id].issued == 0)) return 1'b0;
    return !held_by_order(id);
  endfunction

  // Row hit priority, from the offers and queue state at the start of the cycle.
  // PRE rule: a PRE offered to bank b, which is not forced and holds no
  // request past the age cap for another row, is an error while a queued
  // read or write that may issue hits b's open row and its column ready bit
  // (rdy_rd, rdy_wr) is set in the cycle of the offer. An issued PRE is
  // offered in its cycle, so the rule covers it.
  // Choice rule: with no request past the age cap and no refresh under way,
  // take the oldest request of bank group g that hits an open row and was
  // accepted at least three cycles ago. If it may issue, its column ready
  // bit is set and no command went to g in the two cycles before, then an
  // ACT or PRE offered to g for a row miss while the column slot offers
  // nothing is an error.
  task automatic check_row_hits();
    int b;
    int g;
    int oldest;
    bit any_hit;
    if (!row_valid || !(row.cmd inside {CMD_ACT, CMD_PRE})) return;
    b = bank_of(row.bg, row.ba);
    g = group_of_bank(b);

    if (row.cmd == CMD_PRE && ts.open[b] && !bank_force[b] && force_since[b] == NEVER
        && !aged_other_row(
            b
        )) begin
      any_hit = 1'b0;
      foreach (pending[i]) begin
        if (reqs[pending[i]].bank == b && reqs[pending[i]].row == ts.row[b] && may_issue(
                pending[i]
            )) begin
          any_hit = 1'b1;
          if (hit_ready(pending[i])) begin
            fail($sformatf(
                 "PRE offered to bank %0d while %s %0d hits its open row %0d and is ready",
                 b,
                 reqs[pending[i]].write ? "write" : "read piece",
                 pending[i],
                 ts.row[b]
                 ));
            if (trace) dump_queue();
            break;
          end
        end
      end
      if (any_hit) pre_hit_checks++;
    end

    if (col_valid || any_aged() || rf_state != RF_IDLE || rf_request || bank_force != '0
        || cyc - group_cmd_at[g] <= 2)
      return;
    if (row.cmd == CMD_PRE && ts.open[b] && !aged_other_row(b)) begin
      // a PRE to a bank whose open row has a hit is the rule above
      foreach (pending[i])
      if (reqs[pending[i]].bank == b && reqs[pending[i]].row == ts.row[b]) return;
    end
    oldest = -1;
    foreach (pending[i]) begin
      if (group_of_bank(
              reqs[pending[i]].bank
          ) == g && ts.open[reqs[pending[i]].bank] && ts.row[reqs[pending[i]].bank] ==
              reqs[pending[i]].row && cyc - reqs[pending[i]].accepted >= 3) begin
        oldest = pending[i];
        break;
      end
    end
    if (oldest < 0 || !may_issue(oldest)) return;
    hit_choice_checks++;
    if (hit_ready(oldest)) begin
      fail($sformatf(
           "%s offered to bank %0d of bank group %0d for a row miss while %s %0d (bank %0d row %0d) hits and is ready",
           row.cmd.name(),
           b,
           g,
           reqs[oldest].write ? "write" : "read piece",
           oldest,
           reqs[oldest].bank,
           reqs[oldest].row
           ));
      if (trace) dump_queue();
    end
  endtask

  // ==========================================================================
  // Retired write count
  // ==========================================================================
  // Writes are numbered as they are pushed. A WR grant retires the oldest
  // queued write with its bank, open row and column, because writes to one
  // row issue in acceptance order. The true value is the number of the
  // oldest write still queued, or the count pushed when none is.
  function automatic int serial_diff(int unsigned a, int unsigned b);
    return int'(a - b);
  endfunction

  task automatic retire_write(int bank, int column);
    int found;
    found = -1;
    foreach (unretired[i]) begin
      if (unretired[i].bank == bank && unretired[i].row == ts.row[bank] && unretired[i].col == column)
      begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "retire count: WR bank %0d row %0d col %0d matches no numbered write",
           bank,
           ts.row[bank],
           column
           ));
      return;
    end
    unretired.delete(found);
    retire_issued++;
  endtask

  task automatic check_retired();
    int lag;
    if ($isunknown(wr_retired)) begin
      fail("o_wr_retired is unknown");
      return;
    end

    if (serial_diff(wr_retired, retire_true) > 0) begin
      fail($sformatf(
           "o_wr_retired %0d is ahead of the oldest queued write %0d (%0d writes pushed, %0d issued)",
           wr_retired,
           retire_true,
           retire_accepted,
           retire_issued
           ));
    end
    if (serial_diff(wr_retired, retire_last) < 0) begin
      fail($sformatf("o_wr_retired fell from %0d to %0d", retire_last, wr_retired));
    end
    if (serial_diff(wr_retired, retire_history[RETIRE_LAG]) < 0) begin
      fail($sformatf(
           "o_wr_retired %0d still below %0d, the true value %0d cycles ago",
           wr_retired,
           retire_history[RETIRE_LAG],
           RETIRE_LAG
           ));
    end

    lag = RETIRE_HISTORY;
    for (int k = 0; k < RETIRE_HISTORY; k++) begin
      if (serial_diff(wr_retired, retire_history[k]) >= 0) begin
        lag = k;
        break;
      end
    end
    if (lag > retire_lag_max) retire_lag_max = lag;
    retire_last = wr_retired;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      unretired.delete();
      retire_accepted = 0;
      retire_issued   = 0;
      retire_true     = 0;
      retire_last     = '0;
      foreach (retire_history[k]) retire_history[k] = 0;
    end else begin
      // true value at the start of this cycle first
      for (int k = RETIRE_HISTORY - 1; k > 0; k--) retire_history[k] = retire_history[k-1];
      retire_history[0] = retire_true;
      check_retired();

      if (col_valid && col_grant && col.cmd == CMD_WR)
        retire_write(bank_of(col.bg, col.ba), int'(col.col));

      if (wr_valid) begin
        unretired.push_back('{number: retire_accepted, bank: bank_of(wr.bg, wr.ba),
                            row: int'(wr.row), col: int'(wr.col)});
        retire_accepted++;
      end

      retire_true = (unretired.size() != 0) ? unretired[0].number : retire_accepted;
      if (serial_diff(retire_issued, retire_true) > 0) begin
        behind_cycles++;
        if (serial_diff(retire_issued, retire_true) > retire_gap_max)
          retire_gap_max = serial_diff(retire_issued, retire_true);
      end
    end
  end

  // ==========================================================================
  // Main cycle
  // ==========================================================================
  always @(posedge clk) begin
    timing_state_t                 s;
    bit                            ref_granted;
    bit                            col_issued;
    logic          [NUM_BANKS-1:0] next_act;
    logic          [NUM_BANKS-1:0] next_pre;
    logic          [NUM_BANKS-1:0] next_rd;
    logic          [NUM_BANKS-1:0] next_wr;

    cyc <= cyc + 1;
    if (cyc > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cyc);

    if (!rst_n) begin
      ts          <= timing_reset();
      rdy_act     <= '0;
      rdy_pre     <= '0;
      rdy_rd      <= '0;
      rdy_wr      <= '0;
      rd_valid    <= 1'b0;
      wr_valid    <= 1'b0;
      ref_valid   <= 1'b0;
      ref_cmd     <= '0;
      refuse_col  <= 1'b0;
      refuse_row  <= 1'b0;
      act_block_q <= '0;
      act_block   <= '0;
      bank_force  <= '0;
      fence_wait  <= 1'b0;
      rd          <= '0;
      wr          <= '0;
    end else begin
      // write data of the previous cycle's WR
      if (wr_due_id >= 0) begin
        if (wr_mask !== reqs[wr_due_id].mask || merge(
                '0, wr_data, wr_mask
            ) !== merge(
                '0, reqs[wr_due_id].data, reqs[wr_due_id].mask
            )) begin
          fail($sformatf("write data of write %0d differs from the queued burst", wr_due_id));
        end
        dev_mem[wr_due_key] = merge(dev_read(wr_due_key), wr_data, wr_mask);
        wr_due_id = -1;
      end

      // row-hit priority, before this cycle's commands
      drain_run = (drain == drain_q) ? drain_run + 1 : 0;
      check_row_hits();

      // issued commands in slot order
      s           = ts;
      ref_granted = 1'b0;
      col_issued  = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        if (issue_valid[slot]) begin
          if (!(issue[slot].cmd inside {CMD_PREAB, CMD_REFAB}))
            group_cmd_at[int'(issue[slot].bg)] = cyc;
          case (slot_src[slot])
            SRC_COL: begin
              col_issued = 1'b1;
              if (issue[slot].cmd == CMD_RD) observe_read(issue[slot], s);
              else observe_write(issue[slot], s);
            end
            SRC_ROW: if (issue[slot].cmd == CMD_ACT) observe_act(issue[slot]);
            default: ref_granted = 1'b1;
          endcase
          s = cmd_apply(s, issue[slot], 2 * cyc + slot);
        end
      end
      if (trace) begin
        for (int slot = 0; slot < 2; slot++) begin
          if (issue_valid[slot]) begin
            $display("%0d.%0d %s bank %0d row %0d col %0d ap %0b tag %0d src %0d", cyc, slot,
                     issue[slot].cmd.name(), bank_of(issue[slot].bg, issue[slot].ba),
                     issue[slot].row, issue[slot].col, issue[slot].ap, issue[slot].tag,
                     slot_src[slot]);
          end
        end
        if (col_valid && !col_grant)
          $display("%0d   refused col %s bank %0d", cyc, col.cmd.name(), bank_of(col.bg, col.ba));
        if (row_valid && !row_grant)
          $display("%0d   refused row %s bank %0d", cyc, row.cmd.name(), bank_of(row.bg, row.ba));
        if (rd_valid)
          $display(
              "%0d   push read %0d bank %0d row %0d col %0d count %0d",
              cyc,
              drv_rd_id,
              bank_of(
                  rd.bg, rd.ba
              ),
              rd.row,
              rd.col,
              rd.count
          );
        if (wr_valid)
          $display(
              "%0d   push write %0d bank %0d row %0d col %0d",
              cyc,
              drv_wr_id,
              bank_of(
                  wr.bg, wr.ba
              ),
              wr.row,
              wr.col
          );
        $display("%0d   drain %0b reads %0d writes %0d", cyc, drain, pending_count(1'b0),
                 pending_count(1'b1));
      end
      if (col_issued) begin
        col_cycles++;
        col_at[cyc] = 1'b1;
      end

      // credits
      if (rd_credit) begin
        rd_credit_total++;
        rd_credits++;
        if (rd_credit_total > rd_done)
          fail($sformatf(
               "read credit %0d returned with %0d pieces finished", rd_credit_total, rd_done));
        if (rd_credits > RQ_DEPTH) fail("read credits exceed the queue depth");
      end
      if (wr_credit) begin
        wr_credit_total++;
        wr_credits++;
        if (wr_credit_total > wr_done)
          fail($sformatf(
               "write credit %0d returned with %0d writes issued", wr_credit_total, wr_done));
        if (wr_credits > WQ_DEPTH) fail("write credits exceed the queue depth");
      end

      accept_pushes();
      check_drain();
      track_drain_hold();
      check_bank_outputs();
      check_progress();

      // fence stand-in
      if (fence_wait && oldest_write() >= fence_target) begin
        fence_wait <= 1'b0;
        fence_count++;
        if (cyc - fence_start > fence_max) fence_max = cyc - fence_start;
      end else if (!fence_wait && fence_request) begin
        fence_request = 1'b0;
        fence_target  = wr_accepted + (wr_valid ? 1 : 0);
        fence_start   = cyc;
        fence_wait <= 1'b1;
      end

      // random traffic, refresh and fences
      if (gen_on) begin
        if (gen_left > 0 && stim_q.size() < 4 && $urandom_range(0, 99) < gen_rate) begin
          stim_q.push_back(random_item($urandom_range(0, 99) < gen_write_pct));
          gen_left--;
        end
        if (gen_force_period > 0 && rf_state == RF_IDLE && !rf_request && $urandom_range(
                0, gen_force_period - 1
            ) == 0) begin
          rf_request = 1'b1;
          rf_request_all = gen_allbank_period > 0 && $urandom_range(0, gen_allbank_period - 1) == 0;
          rf_request_bank = $urandom_range(0, NUM_BANKS - 1);
        end
        if (gen_fence_period > 0 && !fence_wait && !fence_request && $urandom_range(
                0, gen_fence_period - 1
            ) == 0) begin
          fence_request = 1'b1;
        end
      end

      refresh_step(ref_granted);
      schedule_pushes();

      refuse_col  <= $urandom_range(0, 99) < refuse_pct;
      refuse_row  <= $urandom_range(0, 99) < refuse_pct;
      act_block_q <= act_block;

      // ready bits for the next cycle
      for (int b = 0; b < NUM_BANKS; b++) begin
        next_act[b] = legal_in_cycle(s, make_cmd(CMD_ACT, b), cyc + 1);
        next_pre[b] = legal_in_cycle(s, make_cmd(CMD_PRE, b), cyc + 1);
        next_rd[b]  = legal_in_cycle(s, make_cmd(CMD_RD, b), cyc + 1);
        next_wr[b]  = legal_in_cycle(s, make_cmd(CMD_WR, b), cyc + 1);
      end
      // A power-state stand-in clears every ready bit and blocks every bank
      if (stay_on) begin
        next_act = '0;
        next_pre = '0;
        next_rd  = '0;
        next_wr  = '0;
      end
      rdy_act <= next_act;
      rdy_pre <= next_pre;
      rdy_rd  <= next_rd;
      rdy_wr  <= next_wr;
      ts      <= s;
    end
  end

  // ==========================================================================
  // Test sequences
  // ==========================================================================
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic push_read(int bank, int row_index, int column, int count);
    stim_t item;
    item.write = 1'b0;
    item.bank  = bank;
    item.row   = row_index;
    item.col   = column;
    item.count = count;
    item.data  = '0;
    item.mask  = '0;
    stim_q.push_back(item);
  endtask

  task automatic push_write(int bank, int row_index, int column);
    stim_t item;
    item.write = 1'b1;
    item.bank  = bank;
    item.row   = row_index;
    item.col   = column;
    item.count = 1;
    item.data  = random_line();
    item.mask  = '1;
    stim_q.push_back(item);
  endtask

  task automatic wait_until_done(string what, int limit);
    int start;
    start = cyc;
    while (stim_q.size() != 0 || pending.size() != 0 || rd_valid || wr_valid
           || (gen_on && gen_left > 0)) begin
      @(posedge clk);
      if (cyc - start > limit) begin
        fail($sformatf("%s: %0d requests still queued after %0d cycles", what, pending.size(), limit
             ));
        break;
      end
    end
  endtask

  task automatic wait_request(int id, string what, int limit);
    int start;
    start = cyc;
    while (!done_cycle.exists(
        id
    )) begin
      @(posedge clk);
      if (cyc - start > limit) begin
        fail($sformatf("%s: request %0d not issued after %0d cycles", what, id, limit));
        break;
      end
    end
  endtask

  // R3: two open rows in two bank groups keep the column slot busy
  task automatic test_r3();
    int bank_a;
    int bank_b;
    int t_start;
    int gaps;
    int pieces;
    bank_a   = 0;
    bank_b   = BANKS_PER_GROUP;
    grant_go = 1'b0;
    pieces   = (RQ_DEPTH / 2 < 12) ? RQ_DEPTH / 2 : 12;
    for (int i = 0; i < pieces; i++) begin
      push_read(bank_a, 5, 4 * i, 4);
      push_read(bank_b, 9, 4 * i, 4);
    end
    while (stim_q.size() != 0 || rd_valid) @(posedge clk);
    wait_cycles(3);
    grant_go = 1'b1;
    wait_until_done("R3", 2000);
    t_start = first_rd_bank[bank_b] > first_rd_bank[bank_a] ? first_rd_bank[bank_b] : first_rd_bank[bank_a];
    gaps = 0;
    for (int c = t_start; c < t_start + 40; c++) if (!col_at.exists(c)) gaps++;
    $display(
        "R3: first RD bank %0d at cycle %0d, bank %0d at cycle %0d, %0d idle column slots in the 40 cycles after both rows opened",
        bank_a, first_rd_bank[bank_a], bank_b, first_rd_bank[bank_b], gaps);
    if (gaps != 0) fail($sformatf("R3: %0d of 40 cycles without a column command", gaps));
  endtask

  // R4: a fenced wait behind fewer writes than the low watermark
  task automatic test_r4_fence();
    int start;
    stream_on      = 1'b1;
    stream_bank_lo = 0;
    stream_bank_hi = NUM_BANKS / 2 - 1;
    wait_cycles(100);
    for (int i = 0; i < 5; i++) push_write(NUM_BANKS / 2 + i % (NUM_BANKS / 2), 20 + i, i);
    wait_cycles(200);
    if (pending_count(1'b1) != 5)
      $display("R4 fence: %0d of 5 writes still queued before the fence", pending_count(1'b1));
    fence_request = 1'b1;
    start = cyc;
    while (fence_request || fence_wait) begin
      @(posedge clk);
      if (cyc - start > 300) begin
        fail("R4 fence: fence wait not cleared 300 cycles after it was raised");
        break;
      end
    end
    $display("R4 fence: fence cleared after %0d cycles", cyc - start);
    wait_cycles(10);
    if (drain) fail("R4 fence: drain still active 10 cycles after the fence cleared");
    stream_on = 1'b0;
    wait_until_done("R4 fence", 3000);
  endtask

  // R4: a read behind a single queued write to its row
  task automatic test_r4_read_wait();
    int id;
    stream_on      = 1'b1;
    stream_bank_lo = 0;
    stream_bank_hi = NUM_BANKS / 2 - 1;
    wait_cycles(100);
    push_write(NUM_BANKS - 1, 7, 5);
    wait_cycles(2);
    push_read(NUM_BANKS - 1, 7, 4, 3);
    while (stim_q.size() != 0) @(posedge clk);
    wait_cycles(2);
    id = -1;
    foreach (pending[i])
      if (!reqs[pending[i]].write && reqs[pending[i]].bank == NUM_BANKS - 1) id = pending[i];
    if (id < 0) fail("R4 read wait: read piece not found");
    else wait_request(id, "R4 read wait", 300);
    if (id >= 0 && done_cycle.exists(id)) begin
      $display("R4 read wait: read finished %0d cycles after acceptance",
               done_cycle[id] - reqs[id].accepted);
    end
    stream_on = 1'b0;
    wait_until_done("R4 read wait", 3000);
  endtask

  // R4: a drain started at the high watermark ends at the low watermark
  task automatic test_r4_high();
    int n;
    stream_on      = 1'b1;
    stream_bank_lo = 0;
    stream_bank_hi = NUM_BANKS / 2 - 1;
    wait_cycles(100);
    n = 0;
    while (!drain && n < WQ_DEPTH) begin
      if (stim_q.size() < 2) begin
        push_write(NUM_BANKS / 2 + n % (NUM_BANKS / 2), 40 + n / (NUM_BANKS / 2), n % 64);
        n++;
      end
      @(posedge clk);
    end
    stim_q.delete();
    if (!drain) wait_cycles(STABLE_CYCLES + 2);
    if (!drain) fail("R4 high: no drain at the high watermark");
    while (drain) @(posedge clk);
    wait_cycles(1);
    if (drain_end_counts.size() == 0) begin
      fail("R4 high: drain never ended");
    end else begin
      $display(
          "R4 high: %0d writes pushed, drain ended with %0d writes queued (watermarks %0d and %0d)",
          n, drain_end_counts[0], cfg.wq_high, cfg.wq_low);
      if (drain_end_counts[0] > int'(cfg.wq_low) || drain_end_counts[0] < int'(cfg.wq_low) - 2) begin
        fail($sformatf(
             "R4 high: drain ended with %0d writes queued, low watermark %0d",
             drain_end_counts[0],
             cfg.wq_low
             ));
      end
    end
    wait_cycles(50);
    if (pending_count(1'b1) < int'(cfg.wq_low) - 2) begin
      fail($sformatf(
           "R4 high: only %0d writes left 50 cycles after the drain ended", pending_count(1'b1)));
    end
    stream_on = 1'b0;
    wait_until_done("R4 high", 3000);
  endtask

  // a lone write outside any drain still obeys the age cap
  task automatic test_write_age();
    int id;
    stream_on      = 1'b1;
    stream_bank_lo = 0;
    stream_bank_hi = NUM_BANKS / 2 - 1;
    wait_cycles(100);
    push_write(NUM_BANKS - 2, 11, 17);
    while (stim_q.size() != 0) @(posedge clk);
    wait_cycles(2);
    id = -1;
    foreach (pending[i]) if (reqs[pending[i]].write) id = pending[i];
    if (id < 0) begin
      $display("write age: write already issued");
    end else begin
      wait_request(id, "write age", int'(cfg.age_cap) + REQUEST_COST * 2);
      if (done_cycle.exists(id)) begin
        $display("write age: write issued %0d cycles after acceptance (age cap %0d)",
                 done_cycle[id] - reqs[id].accepted, cfg.age_cap);
      end
    end
    stream_on = 1'b0;
    wait_until_done("write age", 3000);
  endtask

  // S1: a forced bank with steady row hits finishes the piece in progress
  task automatic test_force();
    int bank;
    int start;
    bank = 1;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 40; i++) begin
        if (i == 20) begin
          rf_request      = 1'b1;
          rf_request_bank = bank;
          rf_request_all  = 1'b0;
        end
        push_read(bank, 3, (2 * i) % 62, 2);
        if (i % 4 == 0) push_read(BANKS_PER_GROUP + 2 % BANKS_PER_GROUP, 2, i, 2);
        wait_cycles(3);
      end
      start = cyc;
      while (rf_state != RF_IDLE || rf_request) begin
        @(posedge clk);
        if (cyc - start > 1000) break;
      end
      wait_until_done("force", 3000);
    end
    if (rf_count != 3) fail($sformatf("force: %0d of 3 refreshes completed", rf_count));
    $display("force: %0d bank refreshes completed", rf_count);
  endtask

  // S1: an aged request for another row gets its precharge
  task automatic test_aged();
    int bank;
    int id;
    bank = 2;
    for (int i = 0; i < 20; i++) begin
      push_read(bank, 6, (2 * i) % 62, 2);
      wait_cycles(3);
    end
    push_read(bank, 13, 0, MAX_REC_BURSTS);
    while (stim_q.size() != 0) @(posedge clk);
    wait_cycles(1);
    id = -1;
    foreach (pending[i]) if (reqs[pending[i]].row == 13) id = pending[i];
    for (int i = 0; i < 80; i++) begin
      push_read(bank, 6, (2 * i) % 62, 2);
      wait_cycles(3);
    end
    if (id >= 0) wait_request(id, "aged", 1000);
    if (id >= 0 && done_cycle.exists(id)) begin
      $display("aged: row-miss piece finished %0d cycles after acceptance (age cap %0d)",
               done_cycle[id] - reqs[id].accepted, cfg.age_cap);
      if (done_cycle[id] - reqs[id].accepted > int'(cfg.age_cap) + REQUEST_COST) begin
        fail($sformatf(
             "aged: row-miss piece took %0d cycles, bound %0d",
             done_cycle[id] - reqs[id].accepted,
             int'(cfg.age_cap) + REQUEST_COST
             ));
      end
    end
    wait_until_done("aged", 3000);
  endtask

  // A high-watermark drain meets a full queue of aged reads
  task automatic test_drain_aged();
    int n;
    int reads_before;
    int writes_before;
    int writes;
    grant_go = 1'b0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      push_read(i % (NUM_BANKS / 2), 60 + i % 3, 2 * (i % 32), 2);
    end
    while (stim_q.size() != 0 || rd_valid) @(posedge clk);
    wait_cycles(int'(cfg.age_cap) + 2 * AGE_SLACK);

    n = 0;
    while (!drain && n < WQ_DEPTH) begin
      if (stim_q.size() < 2) begin
        push_write(NUM_BANKS / 2 + n % (NUM_BANKS / 2), 40, n % 64);
        n++;
      end
      @(posedge clk);
    end
    stim_q.delete();
    wait_cycles(STABLE_CYCLES + 2);
    if (!drain) fail("drain aged: no drain at the high watermark");

    reads_before  = drain_rd_bursts;
    writes_before = wr_done;
    grant_go      = 1'b1;
    while (drain) @(posedge clk);
    writes = wr_done - writes_before;
    $display(
        "drain aged: %0d aged pieces queued, %0d writes pushed, %0d written in the drain with %0d RD bursts, ended with %0d queued (watermarks %0d and %0d)",
        RQ_DEPTH, n, writes, drain_rd_bursts - reads_before, pending_count(1'b1), cfg.wq_high,
        cfg.wq_low);
    if (drain_rd_bursts != reads_before) begin
      fail($sformatf("drain aged: %0d RD bursts inside the drain", drain_rd_bursts - reads_before));
    end
    if (writes < int'(cfg.wq_high) - int'(cfg.wq_low)) begin
      fail($sformatf(
           "drain aged: %0d writes in the drain, %0d expected down to the low watermark",
           writes,
           int'(cfg.wq_high) - int'(cfg.wq_low)
           ));
    end
    wait_until_done("drain aged", 6000);
  endtask

  // Writes as fast as the drain issues them keep it on, and aged reads wait
  // for the drain hold only
  task automatic test_drain_stream(int count);
    int n;
    int bound;
    stream_on      = 1'b1;
    stream_bank_lo = 0;
    stream_bank_hi = NUM_BANKS / 2 - 1;
    n              = 0;
    while (n < count) begin
      if (stim_q.size() < 2) begin
        push_write(NUM_BANKS / 2 + $urandom_range(0, NUM_BANKS / 2 - 1), $urandom_range(0, 7),
                   $urandom_range(0, 63));
        n++;
      end
      @(posedge clk);
    end
    stream_on = 1'b0;
    wait_until_done("drain stream", 20000);
    bound = int'(cfg.age_cap) + 4096 + DRAIN_HOLD;
    $display(
        "drain stream: %0d writes, %0d drains, %0d pieces started in drains, %0d of them past the age cap, longest wait %0d cycles, bound %0d",
        n, drain_starts, drain_reads, drain_aged_reads, max_wait, bound);
    if (max_wait > bound) fail($sformatf("drain stream: a request waited %0d cycles", max_wait));
    if (drain_aged_reads == 0) fail("drain stream: the drain hold was never spent");
  endtask

  // Watermark drains under a read queue kept full of aged reads. The reads go
  // to one bank with row misses, so they age while queued. After the first
  // hold expiry the marked reads issue, the count restarts, and the drains
  // that follow start no read piece once past the pipeline.
  task automatic test_drain_repeat(int count);
    int t_piece;
    int t_write;
    int bound;
    int first_expiry;
    int rd_at_start;
    int rounds_at_start;
    bit spent_seen;
    int clean_after;
    int cut_after;
    int drains;
    bit last_drain;
    t_piece = T_RP_CK + ((T_RAS_CK > T_RCD_CK + (MAX_REC_BURSTS - 1) * T_CCDL_CK + T_RTP_CK) ?
                         T_RAS_CK : T_RCD_CK + (MAX_REC_BURSTS - 1) * T_CCDL_CK + T_RTP_CK);
    if (t_piece < T_RC_CK) t_piece = T_RC_CK;
    t_write = T_RP_CK + ((T_RAS_CK > T_RCD_CK + T_WR_CK) ? T_RAS_CK : T_RCD_CK + T_WR_CK);
    if (t_write < T_RC_CK) t_write = T_RC_CK;
    bound = int'(cfg.age_cap) + ((RQ_DEPTH + 1) * t_piece + WQ_DEPTH * t_write + 1) / 2 + 8
            + DRAIN_HOLD;

    stream_on = 1'b1;
    stream_bank_lo = 0;
    stream_bank_hi = 0;
    wait_cycles(int'(cfg.age_cap) + 2 * AGE_SLACK);

    first_expiry = 0;
    clean_after  = 0;
    cut_after    = 0;
    drains       = 0;
    last_drain   = drain;
    spent_seen   = 1'b0;
    while (drains < count) begin
      if (stim_q.size() < 2 && cyc % 2 == 0) begin
        push_write(NUM_BANKS / 2 + $urandom_range(0, NUM_BANKS / 2 - 1), 40, $urandom_range(0, 63));
      end
      @(posedge clk);
      if (drain && !last_drain) begin
        rd_at_start     = drain_late_reads;
        rounds_at_start = hold_round_late;
        spent_seen      = hold_spent || hold_spent_late;
      end
      if (drain) spent_seen |= hold_spent || hold_spent_late;
      if (!drain && last_drain) begin
        drains++;
        if (spent_seen && first_expiry == 0) first_expiry = drains;
        if (first_expiry != 0 && drains > first_expiry && hold_round >= 1 && hold_round_late >= 1
            && !spent_seen && rounds_at_start == hold_round_late) begin
          if (drain_late_reads == rd_at_start) clean_after++;
          else cut_after++;
        end
      end
      last_drain = drain;
    end
    stream_on = 1'b0;
    wait_until_done("drain repeat", 40000);
    $display(
        "drain repeat: %0d drains, first hold expiry in drain %0d, %0d hold rounds, %0d drains after it inside a restarted hold, %0d of them starting reads, longest wait %0d cycles, bound %0d",
        drains, first_expiry, hold_round, clean_after + cut_after, cut_after, max_wait, bound);
    if (first_expiry == 0) fail("drain repeat: the drain hold never expired");
    if (clean_after < 2) begin
      fail($sformatf(
           "drain repeat: %0d drains without a read after the first hold expiry, at least 2 expected",
           clean_after
           ));
    end
    if (cut_after != 0) fail($sformatf("drain repeat: %0d held drains started reads", cut_after));
    if (max_wait > bound) fail($sformatf("drain repeat: a request waited %0d cycles", max_wait));
  endtask

  // Requests queued through a stay longer than the ages count. Once they
  // have stopped at the top age, the scheduler checker's offer check needs
  // the oldest read and the oldest write of the channel to go first.
  localparam int STAY_CYCLES = 70_000;

  task automatic stay_power(cmd_e cmd);
    stay_cmd = cmd;
    @(posedge clk);
    stay_cmd = CMD_NOP;
  endtask

  task automatic test_stay();
    int start;
    int last;
    stay_on = 1'b1;
    act_block <= '1;
    // The oldest read goes to the last bank group, and row hits in the first
    // two groups can fill the column slot for a hundred cycles after the stay
    push_read(NUM_BANKS - 1, 30, 0, 3);
    for (int i = 0; i < RQ_DEPTH - 5; i++) begin
      push_read(i % (2 * BANKS_PER_GROUP), 20, (3 * (i / (2 * BANKS_PER_GROUP))) % 60, 3);
    end
    for (int i = 0; i < 4; i++)
      push_write(2 * BANKS_PER_GROUP + i % BANKS_PER_GROUP, 40 + i, 8 * i);
    while (stim_q.size() != 0 || rd_valid || wr_valid) @(posedge clk);
    stay_power(CMD_SRE);
    wait_cycles(STAY_CYCLES);
    stay_power(CMD_SRX);
    stay_on  = 1'b0;
    stay_end = cyc;
    act_block <= '0;
    start = cyc;
    wait_until_done("stay", 4000);
    last = 0;
    foreach (done_cycle[id]) if (done_cycle[id] > last) last = done_cycle[id];
    $display("stay: %0d requests held %0d cycles, all issued %0d cycles after the stay", RQ_DEPTH,
             STAY_CYCLES, last - start);
  endtask

  // Writes to a bank held closed by act_block stay queued while later writes
  // to a row opened by a read issue, so o_wr_retired must stay at the first
  // held write, below a fence taken after the held writes were pushed
  task automatic check_held(string what, int unsigned first_held, int unsigned fence_point,
                            int held);
    if (serial_diff(wr_retired, first_held) > 0) begin
      fail($sformatf(
           "%s: o_wr_retired %0d passed the first held write %0d", what, wr_retired, first_held));
    end
    if (serial_diff(wr_retired, fence_point) >= 0) begin
      fail($sformatf(
           "%s: o_wr_retired %0d would release a fence at %0d with %0d writes queued",
           what,
           wr_retired,
           fence_point,
           held
           ));
    end
  endtask

  // Later writes past what the queue holds wait in the stimulus queue and are
  // pushed as the passing writes issue. They move to a new row of the open
  // bank every 56 columns to keep every queued address distinct.
  task automatic retire_hold(string what, int passing);
    int          closed_bank;
    int          open_bank;
    int          held;
    int          late;
    int          limit;
    int unsigned first_held;
    int unsigned fence_point;
    int unsigned pushed;
    int          held_queued;
    int          issued;
    int          start;
    closed_bank = NUM_BANKS - 1;
    open_bank   = 0;
    held        = 4;
    late        = (passing > WQ_DEPTH - held) ? passing - (WQ_DEPTH - held) : 0;
    limit       = 1000 * (1 + passing / WQ_DEPTH);
    first_held  = retire_accepted;
    fence_point = retire_accepted + held;
    pushed      = retire_accepted + held + passing;

    grant_go    = 1'b0;
    act_block <= act_block | (NUM_BANKS'(1) << closed_bank);
    push_read(open_bank, 20, 0, 2);
    for (int i = 0; i < held; i++) push_write(closed_bank, 30, 2 * i);
    for (int i = 0; i < passing; i++) push_write(open_bank, 20 + i / 56, 8 + i % 56);
    while (stim_q.size() > late || rd_valid || wr_valid) @(posedge clk);
    wait_cycles(3);
    grant_go = 1'b1;

    // later writes issue, the held ones stay queued
    start = cyc;
    issued = 0;
    while (issued < passing && cyc - start <= limit) begin
      @(posedge clk);
      check_held(what, first_held, fence_point, held);
      issued = serial_diff(retire_issued, first_held);
    end
    held_queued = 0;
    foreach (unretired[i]) if (unretired[i].bank == closed_bank) held_queued++;
    $display(
        "%s: %0d writes issued past %0d held writes, true retired number %0d, o_wr_retired %0d, fence point %0d",
        what, issued, held_queued, retire_true, wr_retired, fence_point);
    if (issued < passing || held_queued != held || retire_true != first_held) begin
      fail($sformatf(
           "%s: %0d of %0d later writes issued with %0d of %0d held writes queued",
           what,
           issued,
           passing,
           held_queued,
           held
           ));
    end
    for (int i = 0; i < 40; i++) begin
      @(posedge clk);
      check_held(what, first_held, fence_point, held);
    end

    act_block <= act_block & ~(NUM_BANKS'(1) << closed_bank);
    wait_until_done(what, 2000);
    wait_cycles(RETIRE_LAG + 2);
    if (wr_retired != COUNTER_W'(pushed)) begin
      fail($sformatf("%s: o_wr_retired %0d with all %0d writes issued", what, wr_retired, pushed));
    end
  endtask

  // R5 and random traffic share the generator
  task automatic run_random(int count, int limit);
    gen_left = count;
    gen_on   = 1'b1;
    wait_until_done("random", limit);
    gen_on = 1'b0;
  endtask

  // ==========================================================================
  // Test control
  // ==========================================================================
  initial begin
    string test_name;
    int    age_cap;
    int    count;
    int    window;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("AGE=%d", age_cap)) age_cap = 256;
    if (!$value$plusargs("COUNT=%d", count)) count = 3000;
    if (!$value$plusargs("REFUSE=%d", refuse_pct)) refuse_pct = 0;
    if (!$value$plusargs("STREAM_BURSTS=%d", stream_bursts)) stream_bursts = 2;
    if (stream_bursts < 1 || stream_bursts > MAX_REC_BURSTS) begin
      $fatal(1, "stream pieces of %0d bursts, outside 1 to %0d", stream_bursts, MAX_REC_BURSTS);
    end
    trace = $test$plusargs("TRACE");
    if ($value$plusargs("TCCD_S=%d", t_ccds)) $display("timing: tCCD_S %0d tCK", t_ccds);
    if ($value$plusargs("TCCD_L=%d", t_ccdl)) $display("timing: tCCD_L %0d tCK", t_ccdl);
    if (t_ccds < 1 || t_ccds > t_ccdl || t_ccdl > T_CCDL_CK) begin
      $fatal(1, "tCCD_S %0d and tCCD_L %0d outside 1 <= tCCD_S <= tCCD_L <= %0d", t_ccds, t_ccdl,
             T_CCDL_CK);
    end

    cfg.age_cap = 16'(age_cap);
    cfg.wq_high = 7'(WQ_DEPTH * 3 / 4);
    cfg.wq_low = 7'(WQ_DEPTH / 4);

    rst_n = 1'b0;
    for (int t = 0; t < TAG_SPACE; t++) tag_owner[t] = -1;
    for (int g = 0; g < NUM_BANK_GROUPS; g++) group_cmd_at[g] = NEVER;
    drain_run = 0;
    hold_count = 0;
    hold_count_late = 0;
    hold_spent = 1'b0;
    hold_spent_late = 1'b0;
    hold_round = 0;
    hold_round_late = 0;
    hold_restart = NEVER;
    held_since = NEVER;
    drain_reads = 0;
    drain_aged_reads = 0;
    drain_late_reads = 0;
    drain_rd_bursts = 0;
    pre_hit_checks = 0;
    hit_choice_checks = 0;
    retire_lag_max = 0;
    behind_cycles = 0;
    retire_gap_max = 0;
    for (int b = 0; b < MAX_BANKS; b++) begin
      force_since[b]   = NEVER;
      first_rd_bank[b] = NEVER;
      tb_rd_pend_q[b]  = 1'b0;
      tb_wr_pend_q[b]  = 1'b0;
      tb_busy_q[b]     = 1'b0;
      rd_pend_run[b]   = 0;
      wr_pend_run[b]   = 0;
      busy_run[b]      = 0;
    end
    next_id = 0;
    longest_pieces = 0;
    tag_next = 0;
    order_next = 0;
    drv_rd_id = -1;
    drv_wr_id = -1;
    rd_credits = RQ_DEPTH;
    wr_credits = WQ_DEPTH;
    wr_due_id = -1;
    stim_go = 1'b1;
    grant_go = 1'b1;
    stay_on = 1'b0;
    stay_end = 0;
    stay_cmd = CMD_NOP;
    stream_on = 1'b0;
    gen_on = 1'b0;
    gen_rate = 100;
    gen_write_pct = 30;
    gen_rows = 4;
    gen_bank_mask = (1 << NUM_BANKS) - 1;
    gen_col_span = 64;
    gen_force_period = 0;
    gen_allbank_period = 0;
    gen_fence_period = 0;
    rf_state = RF_IDLE;
    rf_request = 1'b0;
    fence_request = 1'b0;
    fence_target = 0;
    first_accept = NEVER;
    last_done = 0;

    repeat (6) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case (test_name)
      "r3":           test_r3();
      "r4_fence":     test_r4_fence();
      "r4_read_wait": test_r4_read_wait();
      "r4_high":      test_r4_high();
      "write_age":    test_write_age();
      "force":        test_force();
      "aged":         test_aged();
      "drain_aged":   test_drain_aged();
      "drain_stream": test_drain_stream(count);
      "drain_repeat": test_drain_repeat(count);
      "stay":         test_stay();
      "retire_held":  retire_hold("retire held", WQ_DEPTH / 4);
      "retire_long":  retire_hold("retire long", count);
      "r5": begin
        gen_bank_mask = (1 << 0) | (1 << BANKS_PER_GROUP);
        gen_rows      = 2;
        gen_col_span  = 8;
        gen_write_pct = 50;
        gen_rate      = 60;
        run_random(count, 200_000);
        $display("R5: %0d read bursts returned data of an earlier accepted write", changed_reads);
        if (changed_reads == 0) fail("R5: no read overlapped an accepted write");
      end
      "two_groups": begin
        // two banks in each of two bank groups, two rows each: mostly row hits
        gen_bank_mask      = (3 << 0) | (3 << BANKS_PER_GROUP);
        gen_rows           = 2;
        gen_force_period   = 400;
        gen_allbank_period = 8;
        gen_fence_period   = 3000;
        run_random(count, 300_000);
        if (longest_pieces == 0) fail($sformatf("no piece of %0d bursts issued", MAX_REC_BURSTS));
      end
      "random": begin
        gen_force_period   = 400;
        gen_allbank_period = 8;
        gen_fence_period   = 3000;
        run_random(count, 300_000);
        if (longest_pieces == 0) fail($sformatf("no piece of %0d bursts issued", MAX_REC_BURSTS));
      end
      default:        $fatal(1, "unknown test %s", test_name);
    endcase

    wait_cycles(30);
    if (pending.size() != 0) fail($sformatf("%0d requests never issued", pending.size()));
    if (int'(wr_retired) != wr_accepted)
      fail($sformatf("retired count %0d after %0d writes", wr_retired, wr_accepted));
    if (rd_credit_total != rd_accepted)
      fail($sformatf("%0d read credits for %0d pieces", rd_credit_total, rd_accepted));
    if (wr_credit_total != wr_accepted)
      fail($sformatf("%0d write credits for %0d writes", wr_credit_total, wr_accepted));
    if (rd_done != rd_accepted || wr_done != wr_accepted) begin
      fail($sformatf(
           "finished %0d of %0d pieces and %0d of %0d writes",
           rd_done,
           rd_accepted,
           wr_done,
           wr_accepted
           ));
    end

    window = last_done - first_accept + 1;
    $display(
        "%s: %0d pieces, %0d writes, %0d drains, %0d refreshes, %0d fences (longest %0d cycles), %0d auto-precharges",
        test_name, rd_accepted, wr_accepted, drain_starts, rf_count, fence_count, fence_max,
        ap_count);
    $display("%s: longest wait %0d cycles, age cap %0d, %0d pieces of %0d bursts", test_name,
             max_wait, cfg.age_cap, longest_pieces, MAX_REC_BURSTS);
    $display("%s: row-hit rules checked on %0d PRE offers and %0d row-miss offers", test_name,
             pre_hit_checks, hit_choice_checks);
    $display(
        "%s: o_wr_retired trailed by at most %0d cycles (bound %0d), true value behind the issued count in %0d cycles, by up to %0d writes",
        test_name, retire_lag_max, RETIRE_LAG, behind_cycles, retire_gap_max);
    if (window > 0) begin
      $display("%s: data-bus utilization %0.1f%% (%0d bursts in %0d cycles)", test_name,
               100.0 * real'(col_cycles) / real'(window), col_cycles, window);
    end

    if (aged_order_count != 0) begin
      fail($sformatf(
           "%0d pieces started past an older aged read for another row of their bank, first: %s",
           aged_order_count,
           aged_order_first
           ));
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_col_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_valid |-> col.cmd inside {CMD_RD, CMD_WR});

  a_row_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid |-> row.cmd inside {CMD_ACT, CMD_PRE});

  a_rd_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_valid && col.cmd == CMD_RD |-> rdy_rd[bank_of(
      col.bg, col.ba
  )]);

  a_wr_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    col_valid && col.cmd == CMD_WR |-> rdy_wr[bank_of(
      col.bg, col.ba
  )]);

  a_act_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && row.cmd == CMD_ACT |-> rdy_act[bank_of(
      row.bg, row.ba
  )]);

  a_pre_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && row.cmd == CMD_PRE |-> rdy_pre[bank_of(
      row.bg, row.ba
  )]);

  a_act_blocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    row_valid && row.cmd == CMD_ACT |-> !(act_block[bank_of(
      row.bg, row.ba
  )] && act_block_q[bank_of(
      row.bg, row.ba
  )]));

  a_grant_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (col_grant |-> col_valid) and (row_grant |-> row_valid));

  // Edges seen in reset. The quiet check starts at the second one, because
  // $past has no defined value before the first edge and Verilator's random
  // start state fills it.
  int unsigned reset_edges = 0;

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_quiet_in_reset :
  assert property (@(posedge clk)
    reset_edges > 0 && !rst_n |-> !col_valid && !row_valid && !rd_credit && !wr_credit);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {col_valid, row_valid, rd_credit, wr_credit, drain}
  ));

endmodule
