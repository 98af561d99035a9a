// ============================================================================
// fv_bind_sched_cause.sv : binds the checker of causes per phase
// ============================================================================

// The proof's bound holds for its small timing table. With the channel's own
// table a ready bit can stay low for many cycles, so the simulator checks a
// loose bound that only a starved request breaks.
bind evn_sched fv_sched_cause_sva #(
    .NUM_BANKS(NUM_BANKS),
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH),
    .CAUSE_MAX(64)
) u_fv_sched_cause (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_issue_valid (i_issue_valid),
    .i_issue       (i_issue),
    .o_col_valid   (o_col_valid),
    .o_col         (o_col),
    .i_col_grant   (i_col_grant),
    .o_row_valid   (o_row_valid),
    .o_row         (o_row),
    .i_row_grant   (i_row_grant),
    .i_act_block   (i_act_block),
    .i_bank_force  (i_bank_force),
    .i_open_nxt    (open_nxt),
    .i_row_nxt     (row_nxt),
    .i_rq_valid    (rq_valid),
    .i_rq_bank     (rq_bank),
    .i_rq_row      (rq_row),
    .i_rq_age      (rq_age),
    .i_rq_over     (u_rdq.over_r),
    .i_rq_started  (rq_started),
    .i_rq_elder    (u_rdq.elder),
    .i_rd_issue    (rd_issue),
    .i_rd_issue_idx(rd_issue_idx),
    .i_reads_held  (reads_held),
    .i_wq_valid    (wq_valid),
    .i_wq_bank     (wq_bank),
    .i_wq_row      (wq_row),
    .i_wq_age      (u_wrq.age_r),
    .i_wq_over     (u_wrq.over_r),
    .i_wq_elder    (u_wrq.elder),
    .i_wr_issue    (wr_issue),
    .i_wr_issue_idx(wr_read_idx)
);
