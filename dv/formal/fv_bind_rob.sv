// ============================================================================
// fv_bind_rob.sv : binds the reorder-buffer checker
// ============================================================================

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
