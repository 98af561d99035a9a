// ============================================================================
// fv_sched.sv : formal harness for the channel scheduler
// ============================================================================

module fv_sched
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int TRAFFIC = 2,
    parameter int RQ_DEPTH = 4,
    parameter int WQ_DEPTH = 4,
    parameter int CAP_MIN = 0,
    parameter int CAP_MAX = 4,
    parameter int COUNT_MAX = 2,
    parameter int ACT_WAIT = 3,
    parameter int PRE_WAIT = 2,
    parameter int COL_WAIT = 1,
    parameter int OPEN_BOUND = 16,
    parameter int SHUT_BOUND = 12,
    parameter int HIT_BOUND = 20,
    parameter int RUN_BOUND = 8,
    parameter int CAP_BOUND  = (RQ_DEPTH + WQ_DEPTH)
                               * (4 + OPEN_BOUND + SHUT_BOUND + HIT_BOUND + RUN_BOUND) + 2,
    parameter int TAGS = 16,
    parameter int OFFER_BOUND = 4,
    parameter bit [5:0] CHECKS = 6'b111111
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input sched_cfg_t                  i_cfg,
    input logic                        i_rd_valid,
    input rd_piece_t                   i_rd,
    input logic                        i_wr_valid,
    input wr_burst_t                   i_wr,
    input logic                        i_fence_wait,
    input logic                        i_row_deny,
    input logic       [ NUM_BANKS-1:0] i_rdy_act,
    input logic       [ NUM_BANKS-1:0] i_rdy_pre,
    input logic       [ NUM_BANKS-1:0] i_rdy_rd,
    input logic       [ NUM_BANKS-1:0] i_rdy_wr,
    input logic       [ROB_LINE_W-1:0] i_track_tag,
    input logic       [           7:0] i_track_data
);

  localparam int WAIT_W = 4;
  localparam int CAP_W = $clog2(CAP_MAX + 1);
  localparam int COUNT_W = $clog2(COUNT_MAX + 1);
  localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                        rd_credit;
  logic                        wr_credit;
  logic                        col_valid;
  phy_cmd_t                    col;
  logic                        col_grant;
  logic                        row_valid;
  phy_cmd_t                    row;
  logic                        row_grant;
  logic       [    LINE_W-1:0] wr_data;
  logic       [LINE_BYTES-1:0] wr_mask;
  logic       [           1:0] issue_valid;
  phy_cmd_t   [           1:0] issue;
  logic       [ NUM_BANKS-1:0] bank_busy;
  logic       [ NUM_BANKS-1:0] rd_pending;
  logic       [ NUM_BANKS-1:0] wr_pending;
  logic                        drain;
  sched_cfg_t                  cfg;
  rd_piece_t                   rd;
  wr_burst_t                   wr;
  logic       [ NUM_BANKS-1:0] rdy_act;
  logic       [ NUM_BANKS-1:0] rdy_pre;
  logic       [ NUM_BANKS-1:0] rdy_rd;
  logic       [ NUM_BANKS-1:0] rdy_wr;

  evn_sched #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_rd_valid   (i_rd_valid),
      .i_rd         (rd),
      .o_rd_credit  (rd_credit),
      .i_wr_valid   (i_wr_valid),
      .i_wr         (wr),
      .o_wr_credit  (wr_credit),
      .o_wr_retired (),
      .i_fence_wait (i_fence_wait),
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
      .i_act_block  ('0),
      .i_bank_force ('0),
      .o_bank_busy  (bank_busy),
      .o_rd_pending (rd_pending),
      .o_wr_pending (wr_pending),
      .o_drain      (drain)
  );

  fv_sched_sva #(
      .NUM_BANKS  (NUM_BANKS),
      .RQ_DEPTH   (RQ_DEPTH),
      .WQ_DEPTH   (WQ_DEPTH),
      .CAP_BOUND  (CAP_BOUND),
      .OPEN_BOUND (OPEN_BOUND),
      .SHUT_BOUND (SHUT_BOUND),
      .HIT_BOUND  (HIT_BOUND),
      .RUN_BOUND  (RUN_BOUND),
      .TAG_ENTRIES(TAGS),
      .HOLD_SLACK (3),
      .CAP_MAX    (CAP_MAX),
      .OFFER_BOUND(OFFER_BOUND),
      .BURSTS_MAX (COUNT_MAX),
      .CHECKS     (CHECKS)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_rd_valid    (i_rd_valid),
      .i_rd          (rd),
      .i_wr_valid    (i_wr_valid),
      .i_wr          (wr),
      .i_issue_valid (issue_valid),
      .i_issue       (issue),
      .o_col_valid   (col_valid),
      .o_col         (col),
      .i_col_grant   (col_grant),
      .o_wr_data     (wr_data),
      .i_track_tag   (i_track_tag),
      .i_track_data  (i_track_data),
      .o_row_valid   (row_valid),
      .o_row         (row),
      .i_row_grant   (row_grant),
      .i_act_block   ('0),
      .i_rq_push_idx (u_sched.u_rdq.alloc_idx),
      .i_wq_push_idx (u_sched.wq_push_idx),
      .i_wq_issue    (u_sched.wr_issue),
      .i_wq_issue_idx(u_sched.wr_read_idx),
      .i_bank_force  ('0),
      .i_open        (u_sched.open),
      .i_open_row    (u_sched.u_bank.row_r),
      .i_conflict    (u_sched.conflict_r),
      .i_rq_count    (u_sched.rq_count),
      .i_rq_valid    (u_sched.rq_valid),
      .i_rq_bank     (u_sched.rq_bank),
      .i_rq_row      (u_sched.rq_row),
      .i_rq_age      (u_sched.rq_age),
      .i_rq_tag      (u_sched.u_rdq.tag_r),
      .i_rq_left     (u_sched.u_rdq.left_r),
      .i_rq_started  (u_sched.rq_started),
      .i_reads_held  (u_sched.reads_held),
      .i_rq_over     (u_sched.u_rdq.over_r),
      .i_rq_hit      (u_sched.u_rdq.hit_r),
      .i_rq_dep      (u_sched.u_rdq.dep_r),
      .i_rq_elder    (u_sched.u_rdq.elder),
      .i_wq_count    (u_sched.wq_count),
      .i_wq_valid    (u_sched.wq_valid),
      .i_wq_bank     (u_sched.wq_bank),
      .i_wq_row      (u_sched.wq_row),
      .i_wq_age      (u_sched.u_wrq.age_r),
      .i_wq_over     (u_sched.u_wrq.over_r),
      .i_wq_hit      (u_sched.u_wrq.hit_r),
      .i_wq_dep      (u_sched.u_wrq.dep_r),
      .i_wq_elder    (u_sched.u_wrq.elder),
      .i_rq_issue_idx(u_sched.rd_issue_idx),
      .i_rdy_act     (rdy_act),
      .i_rdy_pre     (rdy_pre),
      .i_rdy_rd      (rdy_rd),
      .i_rdy_wr      (rdy_wr),
      .i_stalled     (~|(rdy_act | rdy_pre | rdy_rd | rdy_wr))
  );

  // ==========================================================================
  // Arbiter model
  // ==========================================================================
  // Column offers are always granted. A row offer may lose its slot to a
  // column command, but never in two cycles running.
  logic deny_r;

  assign col_grant = col_valid;
  assign row_grant = row_valid && !(i_row_deny && col_valid && !deny_r);

  always_comb begin
    issue_valid[0] = col_grant;
    issue[0]       = col;
    issue_valid[1] = row_grant;
    issue[1]       = row;
  end

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================
  // Fields that the proof holds constant are tied here rather than assumed,
  // so that the logic behind them drops out of the model.
  logic                        started_r = 1'b0;
  sched_cfg_t                  cfg_r;
  logic       [ROB_LINE_W-1:0] track_tag_r;
  logic       [           7:0] track_data_r;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    cfg_r        <= i_cfg;
    track_tag_r  <= i_track_tag;
    track_data_r <= i_track_data;
  end

  always_comb begin
    cfg         = i_cfg;
    cfg.age_cap = 16'(i_cfg.age_cap[CAP_W-1:0]);
  end

  always_comb begin
    assume (i_rst_n == started_r);
    if (started_r) begin
      assume (i_cfg == cfg_r);
      assume (i_track_tag == track_tag_r);
      assume (i_track_data == track_data_r);
    end
    assume (32'(cfg.age_cap) >= CAP_MIN && 32'(cfg.age_cap) <= CAP_MAX);
    assume (cfg.wq_low < cfg.wq_high);
    assume (32'(cfg.wq_high) <= WQ_DEPTH);
    if (!i_rst_n) begin
      assume (!i_rd_valid);
      assume (!i_wr_valid);
    end
  end

  // ==========================================================================
  // Senders
  // ==========================================================================
  // Credits as the senders hold them. Read tags step by two per piece and
  // write data by one per burst, so the tracked request is unique. Traffic
  // goes to banks 0 and 1 (bank group 0) and to rows 0 and 1.
  logic [  RQ_CNT_W-1:0] rd_credits_r;
  logic [  WQ_CNT_W-1:0] wr_credits_r;
  logic [ROB_LINE_W-2:0] rd_id_r;
  logic [           7:0] wr_id_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_credits_r <= RQ_CNT_W'(RQ_DEPTH);
      wr_credits_r <= WQ_CNT_W'(WQ_DEPTH);
      rd_id_r      <= '0;
      wr_id_r      <= '0;
    end else begin
      rd_credits_r <= rd_credits_r - RQ_CNT_W'(i_rd_valid) + RQ_CNT_W'(rd_credit);
      wr_credits_r <= wr_credits_r - WQ_CNT_W'(i_wr_valid) + WQ_CNT_W'(wr_credit);
      rd_id_r      <= rd_id_r + (ROB_LINE_W - 1)'(i_rd_valid);
      wr_id_r      <= wr_id_r + 8'(i_wr_valid);
    end
  end

  always_comb begin
    rd       = i_rd;
    rd.bg    = '0;
    rd.ba    = BA_W'(i_rd.ba[0]);
    rd.row   = ROW_W'(i_rd.row[0]);
    rd.count = NBURST_W'(i_rd.count[COUNT_W-1:0]);
    rd.tag   = {rd_id_r, 1'b0};
    wr       = i_wr;
    wr.bg    = '0;
    wr.ba    = BA_W'(i_wr.ba[0]);
    wr.row   = ROW_W'(i_wr.row[0]);
    wr.data  = LINE_W'(wr_id_r);
    wr.mask  = '0;
  end

  // No refresh acts on the banks here, so every tracked request is counted.
  // The offer runs need no such fact, because a count that restarts only
  // shortens a wait.
  if (CHECKS[3:0] != '0) begin : g_calm
    ap_calm :
    assert property (@(posedge i_clk)
      !i_rst_n || (u_check.loud_r == '0 && (u_check.rq_calm_r | ~u_sched.rq_valid) == '1
                   && (u_check.wq_calm_r | ~u_sched.wq_valid) == '1));
  end

  // Valid queue entries hold only the pieces, banks and rows that are pushed
  logic env_ok;

  always_comb begin
    env_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      env_ok &= u_sched.u_bank.row_r[b] <= ROW_W'(1);
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      env_ok &= !u_sched.rq_valid[e] || u_sched.rq_row[e] <= ROW_W'(1);
      env_ok &= !u_sched.rq_valid[e] || 32'(u_sched.u_rdq.left_r[e]) <= COUNT_MAX;
      env_ok &= !u_sched.rq_started[e] || 32'(u_sched.u_rdq.left_r[e]) < COUNT_MAX;
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      env_ok &= !u_sched.wq_valid[e] || u_sched.wq_row[e] <= ROW_W'(1);
    end
  end

  ap_env :
  assert property (@(posedge i_clk) !i_rst_n || env_ok);

  // Credits held, queued and in flight add up to the queue depth
  ap_rd_credits :
  assert property (@(posedge i_clk)
    !i_rst_n || 32'(rd_credits_r) + 32'(u_sched.rq_count) + 32'(rd_credit) == RQ_DEPTH);
  ap_wr_credits :
  assert property (@(posedge i_clk)
    !i_rst_n || 32'(wr_credits_r) + 32'(u_sched.wq_count) + 32'(wr_credit) == WQ_DEPTH);

  always_comb begin
    if (i_rd_valid) begin
      assume (rd_credits_r != '0);
      assume (rd.count != '0 && 32'(rd.count) <= COUNT_MAX);
      assume (7'(rd.col) + 7'(rd.count) <= 7'd64);
    end
    if (i_wr_valid) begin
      assume (wr_credits_r != '0);
    end
  end

  // ==========================================================================
  // Ready bits
  // ==========================================================================
  logic [TRAFFIC-1:0] open_prev;

  fv_sched_ready #(
      .NUM_BANKS(NUM_BANKS),
      .TRAFFIC  (TRAFFIC),
      .ACT_WAIT (ACT_WAIT),
      .PRE_WAIT (PRE_WAIT),
      .COL_WAIT (COL_WAIT)
  ) u_ready (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_started    (started_r),
      .i_issue_valid(issue_valid),
      .i_issue      (issue),
      .i_rdy_act    (i_rdy_act),
      .i_rdy_pre    (i_rdy_pre),
      .i_rdy_rd     (i_rdy_rd),
      .i_rdy_wr     (i_rdy_wr),
      .o_rdy_act    (rdy_act),
      .o_rdy_pre    (rdy_pre),
      .o_rdy_rd     (rdy_rd),
      .o_rdy_wr     (rdy_wr),
      .o_open_prev  (open_prev)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deny_r <= 1'b0;
    end else begin
      deny_r <= row_valid && !row_grant;
    end
  end

  // The timers see a command's bank state a cycle before the scheduler does
  ap_open_model :
  assert property (@(posedge i_clk) !i_rst_n || open_prev == u_sched.open[TRAFFIC-1:0]);

endmodule
