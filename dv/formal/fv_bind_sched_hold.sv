// ============================================================================
// fv_bind_sched_hold.sv : binds the drain and bank-hold checker
// ============================================================================

bind evn_sched fv_sched_hold_sva #(
    .NUM_BANKS(NUM_BANKS),
    .WQ_DEPTH (WQ_DEPTH),
    .RQ_DEPTH (RQ_DEPTH)
) u_fv_sched_hold (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .i_fence_wait  (i_fence_wait),
    .i_wq_count_nxt(wq_count_nxt),
    .i_rq_count_nxt(rq_count_nxt),
    .i_read_waits  (read_waits),
    .i_rd_aged     (rd_aged),
    .i_rd_marked   (rd_marked),
    .i_rd_over_miss(rq_over_miss),
    .i_wr_over_miss(wq_over_miss),
    .i_head_miss   (head_miss),
    .i_rd_seen     (rd_seen_r),
    .i_seen_flip   (seen_flip),
    .o_drain       (o_drain),
    .o_aged_go     (drain_spent_r),
    .o_mark        (drain_expire),
    .i_open        (open),
    .i_open_nxt    (open_nxt),
    .i_bank_force  (i_bank_force),
    .i_conflict    (conflict_r),
    .o_withhold    (withhold)
);
