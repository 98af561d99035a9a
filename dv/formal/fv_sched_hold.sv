// ============================================================================
// fv_sched_hold.sv : formal harness for the scheduler's drain and bank holds
// ============================================================================

module fv_sched_hold
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int RQ_DEPTH  = 4,
    parameter int WQ_DEPTH  = 4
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
    input logic       [          1:0] i_issue_valid,
    input phy_cmd_t   [          1:0] i_issue,
    input logic       [NUM_BANKS-1:0] i_act_block,
    input logic       [NUM_BANKS-1:0] i_bank_force
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // The queues, the pick stage and the bank state are cut out when this
  // harness is read, so their outputs are free and only the scheduler's own
  // drain and bank-control logic remains. Their pieces prove what the
  // assumptions below take from them.
  evn_sched #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (i_cfg),
      .i_rd_valid   (i_rd_valid),
      .i_rd         (i_rd),
      .o_rd_credit  (),
      .i_wr_valid   (i_wr_valid),
      .i_wr         (i_wr),
      .o_wr_credit  (),
      .o_wr_retired (),
      .i_fence_wait (i_fence_wait),
      .o_col_valid  (),
      .o_col        (),
      .i_col_grant  (i_col_grant),
      .o_row_valid  (),
      .o_row        (),
      .i_row_grant  (i_row_grant),
      .o_wr_data    (),
      .o_wr_mask    (),
      .i_rdy_act    (i_rdy_act),
      .i_rdy_pre    (i_rdy_pre),
      .i_rdy_rd     (i_rdy_rd),
      .i_rdy_wr     (i_rdy_wr),
      .i_issue_valid(i_issue_valid),
      .i_issue      (i_issue),
      .i_act_block  (i_act_block),
      .i_bank_force (i_bank_force),
      .o_bank_busy  (),
      .o_rd_pending (),
      .o_wr_pending (),
      .o_drain      ()
  );

  fv_sched_hold_sva #(
      .NUM_BANKS(NUM_BANKS),
      .WQ_DEPTH (WQ_DEPTH),
      .RQ_DEPTH (RQ_DEPTH)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_fence_wait  (i_fence_wait),
      .i_wq_count_nxt(u_sched.wq_count_nxt),
      .i_rq_count_nxt(u_sched.rq_count_nxt),
      .i_read_waits  (u_sched.read_waits),
      .i_rd_aged     (u_sched.rd_aged),
      .i_rd_marked   (u_sched.rd_marked),
      .i_rd_over_miss(u_sched.rq_over_miss),
      .i_wr_over_miss(u_sched.wq_over_miss),
      .i_head_miss   (u_sched.head_miss),
      .i_rd_seen     (u_sched.rd_seen_r),
      .i_seen_flip   (u_sched.seen_flip),
      .o_drain       (u_sched.o_drain),
      .o_aged_go     (u_sched.drain_spent_r),
      .o_mark        (u_sched.drain_expire),
      .i_open        (u_sched.open),
      .i_open_nxt    (u_sched.open_nxt),
      .i_bank_force  (i_bank_force),
      .i_conflict    (u_sched.conflict_r),
      .o_withhold    (u_sched.withhold)
  );

  // ==========================================================================
  // Reset, configuration and the cut units
  // ==========================================================================
  // The bank state is its next value one cycle on (bank piece).
  logic                       started_r = 1'b0;
  sched_cfg_t                 cfg_r;
  logic       [NUM_BANKS-1:0] open_nxt_r;

  always_ff @(posedge i_clk) begin
    started_r  <= 1'b1;
    cfg_r      <= i_cfg;
    open_nxt_r <= u_sched.open_nxt;
  end

  always_comb begin
    assume (i_rst_n == started_r);
    if (started_r) begin
      assume (i_cfg == cfg_r);
      assume (u_sched.open == (i_rst_n ? open_nxt_r : '0));
    end
    assume (i_cfg.wq_low < i_cfg.wq_high);
    assume (32'(i_cfg.wq_high) <= WQ_DEPTH);
  end

  // The checker's count of held cycles is the scheduler's
  ap_held :
  assert property (@(posedge i_clk)
    !i_rst_n || (32'(u_check.held_r) == 32'(u_sched.drain_count_r)
                 && u_check.high_r == u_sched.high_r));

endmodule
