// ============================================================================
// fv_bind_sched_open.sv : binds the open-bank and bank-head checker
// ============================================================================

bind evn_sched fv_sched_open_sva #(
    .NUM_BANKS(NUM_BANKS),
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH)
) u_fv_sched_open (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_rq_valid    (rq_valid),
    .i_rq_started  (rq_started),
    .i_rq_bank     (rq_bank),
    .i_rq_row      (rq_row),
    .i_rq_hit      (u_rdq.hit_r),
    .i_rq_age      (rq_age),
    .i_wq_valid    (wq_valid),
    .i_wq_bank     (wq_bank),
    .i_wq_age      (u_wrq.age_r),
    .i_act_valid   (act_valid),
    .i_act_bank    (act_bank),
    .i_close       (close),
    .i_open        (open),
    .i_open_row    (u_bank.row_r),
    .i_busy        (busy_r),
    .i_last_valid  (u_pick.last_valid_r),
    .i_last_wr     (u_pick.last_wr_r),
    .i_last_idx    (RQ_IDX_W'(u_pick.last_idx_r)),
    .i_last_bank   (u_pick.last_bank_r),
    .i_rd_head     (rd_head_r),
    .i_wr_head     (wr_head_r),
    .i_left        (left_r),
    .i_rd_seen     (rd_seen_r),
    .i_reads_held  (reads_held),
    .i_rq_pending  (rq_pending),
    .i_wq_pending  (wq_pending),
    .i_rq_first_age(rq_first_age),
    .i_wq_first_age(wq_first_age)
);
