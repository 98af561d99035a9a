// ============================================================================
// fv_bind_refresh.sv : binds the refresh checker
// ============================================================================

bind evn_refresh fv_refresh_sva #(
    .NUM_BANKS  (NUM_BANKS),
    .FORCE_BOUND(512)
) u_fv_refresh (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cfg        (i_cfg),
    .i_trefi      (i_trefi),
    .i_init_done  (i_init_done),
    .o_ref_valid  (o_ref_valid),
    .o_ref        (o_ref),
    .o_ref_forced (o_ref_forced),
    .i_ref_grant  (i_ref_grant),
    .i_issue_valid(i_issue_valid),
    .i_issue      (i_issue),
    .o_ev_lag     (o_ev_lag),
    .o_owed       (o_owed),
    .i_state      (state_r),
    .i_kind       (kind_r),
    .i_settle     (settle_r),
    .i_closing    (closing_r),
    .i_all        (all_r),
    .i_forced     (forced_r),
    .i_self       (self_r),
    .i_ledger_run (u_ledger.run_r),
    .i_due        (u_ledger.due_r),
    .i_round      (NUM_BANKS'(1) << round_r),
    .i_next       (next_accrue),
    .i_self_go    (self_go)
);
