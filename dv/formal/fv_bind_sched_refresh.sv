// ============================================================================
// fv_bind_sched_refresh.sv : binds the refresh hold checker
// ============================================================================

// Bounds are in engine cycles for the shipped timing table, where a forced
// bank can wait behind a REFAB and its tRFCab before its own refresh.
bind evn_refresh fv_sched_refresh_sva #(
    .NUM_BANKS     (NUM_BANKS),
    .FORCE_BOUND   (2048),
    .FALLBACK_BOUND(2048),
    .ENTRY_BOUND   (256),
    .EXIT_BOUND    (256),
    .COUNT_W       (12)
) u_fv_sched_refresh (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rd_pending(i_rd_pending),
    .i_wr_pending(i_wr_pending),
    .o_bank_force(o_bank_force),
    .i_state     (state_r),
    .i_kind      (kind_r),
    .i_all       (all_r),
    .i_mode      (i_cfg.mode)
);
