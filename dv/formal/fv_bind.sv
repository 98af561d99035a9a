// ============================================================================
// fv_bind.sv : binds the formal properties into simulation
// ============================================================================

// The scheduler checker follows the piece with start tag 0 and the write
// whose data starts with byte 0. Tags and data repeat in a long test, so a
// later match restarts the count, which can only shorten it.
bind evn_rob fv_rob_sva #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .ROB_LINES   (ROB_LINES),
    .TOKENS      (1024),
    .CHECK_W     (evn_pkg::LINE_W),
    .DATA_DEPTH  (32),
    .STALL_BOUND (16)
) u_fv_rob (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_ord_valid(i_ord_valid),
    .i_ord      (i_ord),
    .o_ord_free (o_ord_free),
    .o_line_free(o_line_free),
    .i_wr_valid (i_wr_valid),
    .i_wr       (i_wr),
    .o_rel_valid(o_rel_valid),
    .o_rel      (o_rel),
    .i_rel_ready(i_rel_ready)
);

bind evn_refresh fv_refresh_sva #(
    .NUM_BANKS  (NUM_BANKS),
    .FORCE_BOUND(512)
) u_fv_refresh (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (i_cfg),
    .i_init_done (i_init_done),
    .o_ref_valid (o_ref_valid),
    .o_ref       (o_ref),
    .o_ref_forced(o_ref_forced),
    .i_ref_grant (i_ref_grant),
    .o_ev_lag    (o_ev_lag),
    .o_owed      (o_owed)
);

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
