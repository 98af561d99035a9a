// ============================================================================
// fv_cmdarb.sv : formal harness for the arbiter's grant rules
// ============================================================================

module fv_cmdarb
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 8
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input timing_table_t                  i_timing,
    input logic                           i_init_start,
    input logic          [  INIT_IDX_W:0] i_init_len,
    input logic                           i_col_valid,
    input phy_cmd_t                       i_col,
    input logic                           i_row_valid,
    input phy_cmd_t                       i_row,
    input logic                           i_ref_valid,
    input phy_cmd_t                       i_ref,
    input logic          [ NUM_BANKS-1:0] i_ref_bank,
    input logic                           i_ref_forced,
    input logic                           i_phy_rd_valid,
    input logic          [ROB_LINE_W-1:0] i_phy_rd_tag
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // The timers, the init sequence and the read capture are cut out when this
  // harness is read, so the legality flags, the init state and the read
  // space are free and the rules hold for any timing state. A withdrawn
  // entry only reaches the timers, so the withdrawal is tied off.
  logic                 col_grant;
  logic                 row_grant;
  logic                 ref_grant;
  logic [NUM_BANKS-1:0] rdy_act;
  logic [NUM_BANKS-1:0] rdy_pre;
  logic [NUM_BANKS-1:0] rdy_rd;
  logic [NUM_BANKS-1:0] rdy_wr;

  evn_cmdarb #(
      .NUM_BANKS(NUM_BANKS)
  ) u_arb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_timing      (i_timing),
      .i_init_start  (i_init_start),
      .i_init_len    (i_init_len),
      .i_init_seq    ('0),
      .o_init_done   (),
      .o_ref_run     (),
      .i_col_valid   (i_col_valid),
      .i_col         (i_col),
      .o_col_grant   (col_grant),
      .i_row_valid   (i_row_valid),
      .i_row         (i_row),
      .o_row_grant   (row_grant),
      .i_ref_valid   (i_ref_valid),
      .i_ref         (i_ref),
      .i_ref_bank    (i_ref_bank),
      .i_ref_forced  (i_ref_forced),
      .o_ref_grant   (ref_grant),
      .i_ref_withdraw(1'b0),
      .o_rdy_act     (rdy_act),
      .o_rdy_pre     (rdy_pre),
      .o_rdy_rd      (rdy_rd),
      .o_rdy_wr      (rdy_wr),
      .o_rdy_refpb   (),
      .o_rdy_refab   (),
      .i_wr_data     ('0),
      .i_wr_mask     ('0),
      .o_issue_valid (),
      .o_issue       (),
      .o_phy_wr_valid(),
      .o_phy_wr_data (),
      .o_phy_wr_mask (),
      .i_phy_rd_valid(i_phy_rd_valid),
      .i_phy_rd_tag  (i_phy_rd_tag),
      .i_phy_rd_data ('0),
      .o_rob_wr_valid(),
      .o_rob_wr      (),
      .o_tag_error   ()
  );

  fv_cmdarb_sva #(
      .NUM_BANKS(NUM_BANKS)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_col_valid  (i_col_valid),
      .i_col        (i_col),
      .o_col_grant  (col_grant),
      .i_row_valid  (i_row_valid),
      .i_row        (i_row),
      .o_row_grant  (row_grant),
      .i_ref_offer  (u_arb.offer_valid[2]),
      .i_ref_forced (i_ref_forced),
      .i_ref_legal  (u_arb.offer_legal[2]),
      .o_ref_grant  (ref_grant),
      .i_grant      (u_arb.grant),
      .i_grant_slot (u_arb.grant_slot),
      .i_offer_legal(u_arb.offer_legal),
      .o_rdy_act    (rdy_act),
      .o_rdy_pre    (rdy_pre),
      .o_rdy_rd     (rdy_rd),
      .o_rdy_wr     (rdy_wr)
  );

  // ==========================================================================
  // Scheduler's offers
  // ==========================================================================
  // The scheduler of the two-bank build fills only bank group 0, and its
  // pick stage never offers a column command to the group of the column
  // grant in the cycle before (issue, proved on the pick stage). Row and
  // refresh offers are free.
  logic started_r = 1'b0;
  logic col_grant_r;
  logic [BG_W-1:0] col_group_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      col_grant_r <= 1'b0;
      col_group_r <= '0;
    end else begin
      col_grant_r <= col_grant;
      col_group_r <= i_col.bg;
    end
  end

  always_comb begin
    assume (i_rst_n == started_r);
    if (i_col_valid) begin
      assume (i_col.bg == '0);
      assume (!(col_grant_r && i_col.bg == col_group_r));
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  cp_row_second :
  cover property (@(posedge i_clk) i_rst_n && u_check.row_wait_r && row_grant);
  cp_ref_forced_late :
  cover property (@(posedge i_clk) i_rst_n && ref_grant && i_ref_forced && u_arb.grant_slot[2]
                  && col_grant);
  cp_ref_beside :
  cover property (@(posedge i_clk) i_rst_n && ref_grant && !i_ref_forced && row_grant);

endmodule
