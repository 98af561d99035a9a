// ============================================================================
// fv_bind_sched_bank.sv : binds the bank-state checker
// ============================================================================

bind evn_sched_bank fv_sched_bank_sva #(
    .NUM_BANKS(NUM_BANKS)
) u_fv_sched_bank (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_issue_valid(i_issue_valid),
    .i_issue      (i_issue),
    .o_act_valid  (o_act_valid),
    .o_act_bank   (o_act_bank),
    .o_act_row    (o_act_row),
    .o_close      (o_close),
    .o_open       (o_open),
    .o_open_nxt   (o_open_nxt),
    .o_row_nxt    (o_row_nxt),
    .o_touched    (o_touched),
    .i_row        (row_r)
);
