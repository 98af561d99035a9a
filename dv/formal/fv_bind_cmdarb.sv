// ============================================================================
// fv_bind_cmdarb.sv : binds the arbiter grant checker
// ============================================================================

bind evn_cmdarb fv_cmdarb_sva #(
    .NUM_BANKS(NUM_BANKS)
) u_fv_cmdarb (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_col_valid  (i_col_valid),
    .i_col        (i_col),
    .o_col_grant  (o_col_grant),
    .i_row_valid  (i_row_valid),
    .i_row        (i_row),
    .o_row_grant  (o_row_grant),
    .i_ref_offer  (offer_valid[2]),
    .i_ref_forced (i_ref_forced),
    .i_ref_legal  (offer_legal[2]),
    .o_ref_grant  (o_ref_grant),
    .i_grant      (grant),
    .i_grant_slot (grant_slot),
    .i_offer_legal(offer_legal),
    .o_rdy_act    (o_rdy_act),
    .o_rdy_pre    (o_rdy_pre),
    .o_rdy_rd     (o_rdy_rd),
    .o_rdy_wr     (o_rdy_wr)
);
