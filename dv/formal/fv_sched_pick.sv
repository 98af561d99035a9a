// ============================================================================
// fv_sched_pick.sv : formal harness for the second pick stage
// ============================================================================

module fv_sched_pick
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 2,
    parameter  int RQ_DEPTH   = 4,
    parameter  int WQ_DEPTH   = 4,
    localparam int RQ_IDX_W   = $clog2(RQ_DEPTH),
    localparam int WQ_IDX_W   = $clog2(WQ_DEPTH),
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int AGE_W      = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [  RQ_IDX_W-1:0] i_rd_idx,
    input logic [BANK_IDX_W-1:0] i_rd_bank,
    input logic [  NBURST_W-1:0] i_rd_left,
    input logic                  i_rd_valid,
    input logic                  i_rd_started,
    input logic [     AGE_W-1:0] i_rd_age,
    input logic                  i_rd_over,
    input logic                  i_rd_lead,
    input logic                  i_wr_valid,
    input logic [  WQ_IDX_W-1:0] i_wr_idx,
    input logic [BANK_IDX_W-1:0] i_wr_bank,
    input logic [     AGE_W-1:0] i_wr_age,
    input logic                  i_wr_over,
    input logic                  i_wr_lead,
    input logic                  i_drain,

    input logic [7:0]                 i_row_valid,
    input logic [7:0][BANK_IDX_W-1:0] i_row_bank,
    input logic [7:0][     ROW_W-1:0] i_row_row,
    input logic [7:0][     AGE_W-1:0] i_row_age,
    input logic [7:0]                 i_row_lead,

    input logic [NUM_BANKS-1:0] i_open,
    input logic [NUM_BANKS-1:0] i_touched,
    input logic [NUM_BANKS-1:0] i_keep_open,
    input logic [NUM_BANKS-1:0] i_rdy_act,
    input logic [NUM_BANKS-1:0] i_rdy_pre,
    input logic [NUM_BANKS-1:0] i_rdy_rd,
    input logic [NUM_BANKS-1:0] i_rdy_wr,
    input logic [NUM_BANKS-1:0] i_act_block,
    input logic [NUM_BANKS-1:0] i_withhold,
    input logic                 i_piece_busy,
    input logic                 i_col_accept,
    input logic                 i_row_accept
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // Below eight banks every bank is in group 0, so the queues fill only the
  // candidates of group 0 and the others are tied off.
  logic [      3:0]                 rd_valid;
  logic [      3:0][  RQ_IDX_W-1:0] rd_idx;
  logic [      3:0][BANK_IDX_W-1:0] rd_bank;
  logic [      3:0][  NBURST_W-1:0] rd_left;
  logic [      3:0]                 rd_started;
  logic [      3:0][     AGE_W-1:0] rd_age;
  logic [      3:0]                 rd_over;
  logic [      3:0]                 rd_lead;
  logic [      3:0]                 wr_valid;
  logic [      3:0][  WQ_IDX_W-1:0] wr_idx;
  logic [      3:0][BANK_IDX_W-1:0] wr_bank;
  logic [      3:0][     AGE_W-1:0] wr_age;
  logic [      3:0]                 wr_over;
  logic [      3:0]                 wr_lead;
  logic [      7:0][     AGE_W-1:0] col_age_nxt;

  // The first stage registers its candidates' ages, so the free ages are
  // next cycle's and the unit sees them a cycle later
  logic [AGE_W-1:0]                 rd_age_r;
  logic [AGE_W-1:0]                 wr_age_r;
  logic [      7:0][     AGE_W-1:0] row_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_age_r  <= '0;
      wr_age_r  <= '0;
      row_age_r <= '0;
    end else begin
      rd_age_r  <= i_rd_age;
      wr_age_r  <= i_wr_age;
      row_age_r <= i_row_age;
    end
  end

  always_comb begin
    col_age_nxt    = '0;
    col_age_nxt[0] = i_wr_age;
    col_age_nxt[4] = i_rd_age;
  end

  always_comb begin
    rd_valid      = '0;
    rd_idx        = '0;
    rd_bank       = '0;
    rd_left       = '0;
    rd_started    = '0;
    rd_age        = '0;
    rd_over       = '0;
    rd_lead       = '0;
    wr_valid      = '0;
    wr_idx        = '0;
    wr_bank       = '0;
    wr_age        = '0;
    wr_over       = '0;
    wr_lead       = '0;
    rd_valid[0]   = i_rd_valid;
    rd_idx[0]     = i_rd_idx;
    rd_bank[0]    = i_rd_bank;
    rd_left[0]    = i_rd_left;
    rd_started[0] = i_rd_started;
    rd_age[0]     = rd_age_r;
    rd_over[0]    = i_rd_over;
    rd_lead[0]    = i_rd_lead;
    wr_valid[0]   = i_wr_valid;
    wr_idx[0]     = i_wr_idx;
    wr_bank[0]    = i_wr_bank;
    wr_age[0]     = wr_age_r;
    wr_over[0]    = i_wr_over;
    wr_lead[0]    = i_wr_lead;
  end

  logic                      col_valid;
  phy_cmd_t                  col;
  logic                      col_grant;
  logic                      row_valid;
  phy_cmd_t                  row;
  logic                      row_grant;
  logic                      rd_issue;
  logic     [  RQ_IDX_W-1:0] rd_issue_idx;
  logic                      rd_issue_last;
  logic     [     COL_W-1:0] rd_issue_col;
  logic     [ROB_LINE_W-1:0] rd_issue_tag;
  logic     [  NBURST_W-1:0] rd_issue_left;
  logic                      wr_read;
  logic     [  WQ_IDX_W-1:0] wr_read_idx;
  logic                      wr_issue;

  // The arbiter grants only what is offered
  assign col_grant = col_valid && i_col_accept;
  assign row_grant = row_valid && i_row_accept;

  evn_sched_pick #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_pick (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_valid     (rd_valid),
      .i_rd_idx       (rd_idx),
      .i_rd_bank      (rd_bank),
      .i_rd_col       ('0),
      .i_rd_tag       ('0),
      .i_rd_left      (rd_left),
      .i_rd_started   (rd_started),
      .i_rd_age       (rd_age),
      .i_rd_over      (rd_over),
      .i_rd_lead      (rd_lead),
      .i_wr_valid     (wr_valid),
      .i_wr_idx       (wr_idx),
      .i_wr_bank      (wr_bank),
      .i_wr_col       ('0),
      .i_wr_age       (wr_age),
      .i_wr_over      (wr_over),
      .i_wr_lead      (wr_lead),
      .i_drain        (i_drain),
      .i_row_valid    (i_row_valid),
      .i_row_bank     (i_row_bank),
      .i_row_row      (i_row_row),
      .i_row_age      (row_age_r),
      .i_row_lead     (i_row_lead),
      .i_col_age_nxt  (col_age_nxt),
      .i_row_age_nxt  (i_row_age),
      .i_open         (i_open),
      .i_touched      (i_touched),
      .i_keep_open    (i_keep_open),
      .i_rdy_act      (i_rdy_act),
      .i_rdy_pre      (i_rdy_pre),
      .i_rdy_rd       (i_rdy_rd),
      .i_rdy_wr       (i_rdy_wr),
      .i_act_block    (i_act_block),
      .i_withhold     (i_withhold),
      .i_piece_busy   (i_piece_busy),
      .o_col_valid    (col_valid),
      .o_col          (col),
      .i_col_grant    (col_grant),
      .o_row_valid    (row_valid),
      .o_row          (row),
      .i_row_grant    (row_grant),
      .o_rd_issue     (rd_issue),
      .o_rd_issue_idx (rd_issue_idx),
      .o_rd_issue_last(rd_issue_last),
      .o_rd_issue_col (rd_issue_col),
      .o_rd_issue_tag (rd_issue_tag),
      .o_rd_issue_left(rd_issue_left),
      .o_wr_read      (wr_read),
      .o_wr_read_idx  (wr_read_idx),
      .o_wr_issue     (wr_issue)
  );

  fv_sched_pick_sva #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_valid     (rd_valid),
      .i_rd_idx       (rd_idx),
      .i_rd_bank      (rd_bank),
      .i_rd_left      (rd_left),
      .i_rd_started   (rd_started),
      .i_rd_age       (rd_age),
      .i_rd_over      (rd_over),
      .i_wr_valid     (wr_valid),
      .i_wr_idx       (wr_idx),
      .i_wr_bank      (wr_bank),
      .i_wr_age       (wr_age),
      .i_wr_over      (wr_over),
      .i_drain        (i_drain),
      .i_row_valid    (i_row_valid),
      .i_row_bank     (i_row_bank),
      .i_row_row      (i_row_row),
      .i_row_age      (row_age_r),
      .i_open         (i_open),
      .i_touched      (i_touched),
      .i_rdy_act      (i_rdy_act),
      .i_rdy_pre      (i_rdy_pre),
      .i_rdy_rd       (i_rdy_rd),
      .i_rdy_wr       (i_rdy_wr),
      .i_act_block    (i_act_block),
      .i_withhold     (i_withhold),
      .i_piece_busy   (i_piece_busy),
      .o_col_valid    (col_valid),
      .o_col          (col),
      .i_col_grant    (col_grant),
      .o_row_valid    (row_valid),
      .o_row          (row),
      .o_rd_issue     (rd_issue),
      .o_rd_issue_idx (rd_issue_idx),
      .o_rd_issue_last(rd_issue_last),
      .o_wr_read_idx  (wr_read_idx),
      .o_wr_issue     (wr_issue)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

endmodule
