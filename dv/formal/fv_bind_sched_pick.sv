// ============================================================================
// fv_bind_sched_pick.sv : binds the pick-stage checker
// ============================================================================

bind evn_sched_pick fv_sched_pick_sva #(
    .NUM_BANKS(NUM_BANKS),
    .RQ_DEPTH (RQ_DEPTH),
    .WQ_DEPTH (WQ_DEPTH)
) u_fv_sched_pick (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_rd_valid     (i_rd_valid),
    .i_rd_idx       (i_rd_idx),
    .i_rd_bank      (i_rd_bank),
    .i_rd_left      (i_rd_left),
    .i_rd_started   (i_rd_started),
    .i_rd_age       (i_rd_age),
    .i_rd_over      (i_rd_over),
    .i_wr_valid     (i_wr_valid),
    .i_wr_idx       (i_wr_idx),
    .i_wr_bank      (i_wr_bank),
    .i_wr_age       (i_wr_age),
    .i_wr_over      (i_wr_over),
    .i_drain        (i_drain),
    .i_row_valid    (i_row_valid),
    .i_row_bank     (i_row_bank),
    .i_row_row      (i_row_row),
    .i_row_age      (i_row_age),
    .i_open         (i_open),
    .i_touched      (i_touched),
    .i_rdy_act      (i_rdy_act),
    .i_rdy_pre      (i_rdy_pre),
    .i_rdy_rd       (i_rdy_rd),
    .i_rdy_wr       (i_rdy_wr),
    .i_act_block    (i_act_block),
    .i_withhold     (i_withhold),
    .i_piece_busy   (i_piece_busy),
    .o_col_valid    (o_col_valid),
    .o_col          (o_col),
    .i_col_grant    (i_col_grant),
    .o_row_valid    (o_row_valid),
    .o_row          (o_row),
    .o_rd_issue     (o_rd_issue),
    .o_rd_issue_idx (o_rd_issue_idx),
    .o_rd_issue_last(o_rd_issue_last),
    .o_wr_read_idx  (o_wr_read_idx),
    .o_wr_issue     (o_wr_issue)
);
