// ============================================================================
// fv_bind_sched_timers.sv : binds the command-timer checker
// ============================================================================

bind evn_cmdarb_timers fv_sched_timers_sva #(
    .NUM_BANKS(NUM_BANKS)
) u_fv_sched_timers (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_timing     (i_timing),
    .i_issue_valid(i_issue_valid),
    .i_issue      (i_issue),
    .i_withdrawn  (i_withdrawn),
    .o_legal_act  (o_legal_act),
    .o_legal_pre  (o_legal_pre),
    .o_legal_rd   (o_legal_rd),
    .o_legal_wr   (o_legal_wr),
    .o_open       (o_open)
);
