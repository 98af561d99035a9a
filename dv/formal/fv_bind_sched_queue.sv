// ============================================================================
// fv_bind_sched_queue.sv : binds the queue and age-order checkers
// ============================================================================

bind evn_sched_rdq fv_sched_queue_sva #(
    .WRITE      (1'b0),
    .NUM_BANKS  (NUM_BANKS),
    .DEPTH      (DEPTH),
    .OTHER_DEPTH(WQ_DEPTH)
) u_fv_sched_queue (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_age_cap    (i_age_cap),
    .i_drain      (i_drain),
    .i_aged_go    (i_aged_go),
    .i_open_nxt   (i_open_nxt),
    .i_row_nxt    (i_row_nxt),
    .i_other_valid(i_wq_valid),
    .i_other_bank (i_wq_bank),
    .i_other_row  (i_wq_row),
    .i_blocking   (i_blocking),
    .i_withhold   (i_withhold),
    .i_rowable    (i_rowable),
    .i_hold       (i_hold),
    .i_head_ok    (i_head_ok),
    .i_count      (count_r),
    .i_valid      (valid_r),
    .i_bank       (bank_r),
    .i_row        (row_r),
    .i_left       (left_r),
    .i_started    (started_r),
    .i_age        (age_r),
    .i_over       (over_r),
    .i_hit        (hit_r),
    .i_dep        (dep_r),
    .i_elder      (elder),
    .o_col_valid  (o_col_valid),
    .o_col_idx    (o_col_idx),
    .o_col_bank   (o_col_bank),
    .o_col_left   (o_col_left),
    .o_col_started(o_col_started),
    .o_col_age    (o_col_age),
    .o_col_over   (o_col_over),
    .o_row_valid  (o_row_valid),
    .o_row_bank   (o_row_bank),
    .o_row_row    (o_row_row),
    .o_row_age    (o_row_age)
);

bind evn_sched_wrq fv_sched_queue_sva #(
    .WRITE      (1'b1),
    .NUM_BANKS  (NUM_BANKS),
    .DEPTH      (DEPTH),
    .OTHER_DEPTH(RQ_DEPTH)
) u_fv_sched_queue (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_age_cap    (i_age_cap),
    .i_drain      (i_drain),
    .i_aged_go    (1'b0),
    .i_open_nxt   (i_open_nxt),
    .i_row_nxt    (i_row_nxt),
    .i_other_valid(i_rq_valid),
    .i_other_bank (i_rq_bank),
    .i_other_row  (i_rq_row),
    .i_blocking   ('0),
    .i_withhold   (i_withhold),
    .i_rowable    (i_rowable),
    .i_hold       (i_hold),
    .i_head_ok    (i_head_ok),
    .i_count      (count_r),
    .i_valid      (valid_r),
    .i_bank       (bank_r),
    .i_row        (row_r),
    .i_left       ('0),
    .i_started    ('0),
    .i_age        (age_r),
    .i_over       (over_r),
    .i_hit        (hit_r),
    .i_dep        (dep_r),
    .i_elder      (elder),
    .o_col_valid  (o_col_valid),
    .o_col_idx    (o_col_idx),
    .o_col_bank   (o_col_bank),
    .o_col_left   ('0),
    .o_col_started('0),
    .o_col_age    (o_col_age),
    .o_col_over   (o_col_over),
    .o_row_valid  (o_row_valid),
    .o_row_bank   (o_row_bank),
    .o_row_row    (o_row_row),
    .o_row_age    (o_row_age)
);

bind evn_sched_order fv_sched_order_sva #(
    .NUM_BANKS(NUM_BANKS),
    .DEPTH    (DEPTH)
) u_fv_sched_order (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_push    (i_push),
    .i_push_idx(i_push_idx),
    .i_valid   (i_valid),
    .i_bank    (i_bank),
    .i_head_ok (i_head_ok),
    .o_elder   (o_elder),
    .o_first   (o_first),
    .o_head    (o_head)
);
