// ============================================================================
// fv_bind_sched.sv : binds the scheduler checker
// ============================================================================

// The checker follows the piece with start tag 0 and the write whose data
// starts with byte 0. Tags and data repeat in a long test, so a later match
// restarts the count, which can only shorten it.
bind evn_sched fv_sched_sva #(
    .NUM_BANKS  (NUM_BANKS),
    .CAP_BOUND  (4096),
    .TAG_ENTRIES(1024),
    .HOLD_SLACK (3)
) u_fv_sched (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (i_cfg),
    .i_rd_valid  (i_rd_valid),
    .i_rd        (i_rd),
    .i_wr_valid  (i_wr_valid),
    .i_wr        (i_wr),
    .i_issue_valid(i_issue_valid),
    .i_issue     (i_issue),
    .o_col_valid (o_col_valid),
    .o_col       (o_col),
    .i_col_grant (i_col_grant),
    .o_wr_data   (o_wr_data),
    .i_track_tag ('0),
    .i_track_data('0)
);
