// ============================================================================
// fv_sched_open.sv : formal harness for open banks and bank heads
// ============================================================================

module fv_sched_open
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int RQ_DEPTH  = 4,
    parameter int WQ_DEPTH  = 4,
    parameter int CAP_MAX   = 4,
    parameter int COUNT_MAX = 2
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input sched_cfg_t                 i_cfg,
    input logic                       i_rd_valid,
    input rd_piece_t                  i_rd,
    input logic                       i_wr_valid,
    input wr_burst_t                  i_wr,
    input logic                       i_fence_wait,
    input logic                       i_col_grant,
    input logic                       i_row_grant,
    input logic       [NUM_BANKS-1:0] i_rdy_act,
    input logic       [NUM_BANKS-1:0] i_rdy_pre,
    input logic       [NUM_BANKS-1:0] i_rdy_rd,
    input logic       [NUM_BANKS-1:0] i_rdy_wr,
    input logic       [NUM_BANKS-1:0] i_act_block,
    input logic       [NUM_BANKS-1:0] i_bank_force
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic             rd_credit;
  logic             wr_credit;
  logic             col_valid;
  phy_cmd_t         col;
  logic             col_grant;
  logic             row_valid;
  phy_cmd_t         row;
  logic             row_grant;
  logic       [1:0] issue_valid;
  phy_cmd_t   [1:0] issue;
  sched_cfg_t       cfg;
  rd_piece_t        rd;
  wr_burst_t        wr;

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
      .o_wr_data    (),
      .o_wr_mask    (),
      .i_rdy_act    (i_rdy_act),
      .i_rdy_pre    (i_rdy_pre),
      .i_rdy_rd     (i_rdy_rd),
      .i_rdy_wr     (i_rdy_wr),
      .i_issue_valid(issue_valid),
      .i_issue      (issue),
      .i_act_block  (i_act_block),
      .i_bank_force (i_bank_force),
      .o_bank_busy  (),
      .o_rd_pending (),
      .o_wr_pending (),
      .o_drain      ()
  );

  fv_sched_open_sva #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rq_valid    (u_sched.rq_valid),
      .i_rq_started  (u_sched.rq_started),
      .i_rq_bank     (u_sched.rq_bank),
      .i_rq_row      (u_sched.rq_row),
      .i_rq_hit      (u_sched.u_rdq.hit_r),
      .i_rq_age      (u_sched.rq_age),
      .i_wq_valid    (u_sched.wq_valid),
      .i_wq_bank     (u_sched.wq_bank),
      .i_wq_age      (u_sched.u_wrq.age_r),
      .i_act_valid   (u_sched.act_valid),
      .i_act_bank    (u_sched.act_bank),
      .i_close       (u_sched.close),
      .i_open        (u_sched.open),
      .i_open_row    (u_sched.u_bank.row_r),
      .i_busy        (u_sched.busy_r),
      .i_last_valid  (u_sched.u_pick.last_valid_r),
      .i_last_wr     (u_sched.u_pick.last_wr_r),
      .i_last_idx    (u_sched.u_pick.last_idx_r),
      .i_last_bank   (u_sched.u_pick.last_bank_r),
      .i_rd_head     (u_sched.rd_head_r),
      .i_wr_head     (u_sched.wr_head_r),
      .i_left        (u_sched.left_r),
      .i_rd_seen     (u_sched.rd_seen_r),
      .i_reads_held  (u_sched.reads_held),
      .i_rq_pending  (u_sched.rq_pending),
      .i_wq_pending  (u_sched.wq_pending),
      .i_rq_first_age(u_sched.rq_first_age),
      .i_wq_first_age(u_sched.wq_first_age)
  );

  // ==========================================================================
  // Arbiter
  // ==========================================================================
  // Grants answer offers, and the granted commands are the only commands
  // issued. Refresh commands are left out, so the ready bits, act_block and
  // bank_force are free.
  assign col_grant = i_col_grant;
  assign row_grant = i_row_grant;

  always_comb begin
    issue_valid[0] = col_grant;
    issue[0]       = col;
    issue_valid[1] = row_grant;
    issue[1]       = row;
    assume (!i_col_grant || col_valid);
    assume (!i_row_grant || row_valid);
  end

  // ==========================================================================
  // Senders and queue facts
  // ==========================================================================
  fv_sched_env #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .CAP_MAX  (CAP_MAX),
      .COUNT_MAX(COUNT_MAX)
  ) u_env (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cfg     (i_cfg),
      .i_rd_valid(i_rd_valid),
      .i_rd      (i_rd),
      .i_wr_valid(i_wr_valid),
      .i_wr      (i_wr),
      .o_cfg     (cfg),
      .o_rd      (rd),
      .o_wr      (wr),
      .o_started ()
  );

endmodule
