// ============================================================================
// fv_bind_sched.sv : binds the scheduler checker
// ============================================================================

// The checker follows the piece with start tag 0 and the write whose data
// starts with byte 0. Tags and data repeat in a long test, so a later match
// restarts the count, which can only shorten it.

// Bound past the age cap from the scheduling rules, for the reset timing
// table (68 tCK a piece miss, 58 a write miss), the reset SCHED_AGE of 256
// and all-bank refresh with postpone and pull-in limits of 8 (297 tCK a
// REFAB, 1560 cycles a tREFI). The refresh count is iterated to its fixed
// point, which three steps reach for every tested build.
`define FV_SCHED_BASE (256 + ((RQ_DEPTH + 1) * 68 + WQ_DEPTH * 58 + 1) / 2 + 8 + 8 * WQ_DEPTH)
`define FV_SCHED_REFS(B) ((B) / 1560 + 1 + 16)
`define FV_SCHED_WITH(N) (`FV_SCHED_BASE + ((N) * 297 + 1) / 2)

bind evn_sched fv_sched_sva #(
    .NUM_BANKS(NUM_BANKS),
    .RQ_DEPTH(RQ_DEPTH),
    .WQ_DEPTH(WQ_DEPTH),
    .CAP_BOUND(
    `FV_SCHED_WITH(`FV_SCHED_REFS(
                   `FV_SCHED_WITH(`FV_SCHED_REFS(`FV_SCHED_WITH(`FV_SCHED_REFS(`FV_SCHED_BASE))))))
    - 256),
    .TAG_ENTRIES(1024),
    .HOLD_SLACK(3)
) u_fv_sched (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .i_rd_valid    (i_rd_valid),
    .i_rd          (i_rd),
    .i_wr_valid    (i_wr_valid),
    .i_wr          (i_wr),
    .i_issue_valid (i_issue_valid),
    .i_issue       (i_issue),
    .o_col_valid   (o_col_valid),
    .o_col         (o_col),
    .i_col_grant   (i_col_grant),
    .o_wr_data     (o_wr_data),
    .i_track_tag   ('0),
    .i_track_data  ('0),
    .o_row_valid   (o_row_valid),
    .o_row         (o_row),
    .i_row_grant   (i_row_grant),
    .i_act_block   (i_act_block),
    .i_rq_push_idx (u_rdq.alloc_idx),
    .i_wq_push_idx (wq_push_idx),
    .i_wq_issue    (wr_issue),
    .i_wq_issue_idx(wr_read_idx),
    .i_bank_force  (i_bank_force),
    .i_open        (open),
    .i_open_row    (u_bank.row_r),
    .i_conflict    (conflict_r),
    .i_rq_count    (rq_count),
    .i_rq_valid    (rq_valid),
    .i_rq_bank     (rq_bank),
    .i_rq_row      (rq_row),
    .i_rq_age      (rq_age),
    .i_rq_tag      (u_rdq.tag_r),
    .i_rq_left     (u_rdq.left_r),
    .i_rq_started  (rq_started),
    .i_reads_held  (reads_held),
    .i_rq_over     (u_rdq.over_r),
    .i_rq_hit      (u_rdq.hit_r),
    .i_rq_dep      (u_rdq.dep_r),
    .i_rq_elder    (u_rdq.elder),
    .i_wq_count    (wq_count),
    .i_wq_valid    (wq_valid),
    .i_wq_bank     (wq_bank),
    .i_wq_row      (wq_row),
    .i_wq_age      (u_wrq.age_r),
    .i_wq_over     (u_wrq.over_r),
    .i_wq_hit      (u_wrq.hit_r),
    .i_wq_dep      (u_wrq.dep_r),
    .i_wq_elder    (u_wrq.elder),
    .i_rq_issue_idx(rd_issue_idx),
    .i_rdy_act     (i_rdy_act),
    .i_rdy_pre     (i_rdy_pre),
    .i_rdy_rd      (i_rdy_rd),
    .i_rdy_wr      (i_rdy_wr),
    .i_stalled     (~|(i_rdy_act | i_rdy_pre | i_rdy_rd | i_rdy_wr))
);

`undef FV_SCHED_BASE
`undef FV_SCHED_REFS
`undef FV_SCHED_WITH
