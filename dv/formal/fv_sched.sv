// ============================================================================
// fv_sched.sv : formal harness for the channel scheduler
// ============================================================================

module fv_sched
  import evn_pkg::*;
#(
    parameter int NUM_BANKS  = 8,
    parameter int TRAFFIC    = 2,
    parameter int RQ_DEPTH   = 4,
    parameter int WQ_DEPTH   = 4,
    parameter int CAP_MIN    = 0,
    parameter int CAP_MAX    = 4,
    parameter int COUNT_MAX  = 2,
    parameter int READY_WAIT = 2,
    parameter int CAP_BOUND  = 64
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input sched_cfg_t            i_cfg,
    input logic                  i_rd_valid,
    input rd_piece_t             i_rd,
    input logic                  i_wr_valid,
    input wr_burst_t             i_wr,
    input logic                  i_fence_wait,
    input logic                  i_row_deny,
    input logic [NUM_BANKS-1:0]  i_rdy_act,
    input logic [NUM_BANKS-1:0]  i_rdy_pre,
    input logic [NUM_BANKS-1:0]  i_rdy_rd,
    input logic [NUM_BANKS-1:0]  i_rdy_wr,
    input logic [ROB_LINE_W-1:0] i_track_tag,
    input logic [7:0]            i_track_data
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = BANK_IDX_W - BG_W;
  localparam int WAIT_W = 4;
  localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                         rd_credit;
  logic                         wr_credit;
  logic                         col_valid;
  phy_cmd_t                     col;
  logic                         col_grant;
  logic                         row_valid;
  phy_cmd_t                     row;
  logic                         row_grant;
  logic     [     LINE_W-1:0]   wr_data;
  logic     [ LINE_BYTES-1:0]   wr_mask;
  logic     [            1:0]   issue_valid;
  phy_cmd_t [            1:0]   issue;
  logic     [  NUM_BANKS-1:0]   bank_busy;
  logic     [  NUM_BANKS-1:0]   rd_pending;
  logic     [  NUM_BANKS-1:0]   wr_pending;
  logic                         drain;

  evn_sched #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_rd_valid  (i_rd_valid),
      .i_rd        (i_rd),
      .o_rd_credit (rd_credit),
      .i_wr_valid  (i_wr_valid),
      .i_wr        (i_wr),
      .o_wr_credit (wr_credit),
      .i_fence_wait(i_fence_wait),
      .o_col_valid (col_valid),
      .o_col       (col),
      .i_col_grant (col_grant),
      .o_row_valid (row_valid),
      .o_row       (row),
      .i_row_grant (row_grant),
      .o_wr_data   (wr_data),
      .o_wr_mask   (wr_mask),
      .i_rdy_act   (i_rdy_act),
      .i_rdy_pre   (i_rdy_pre),
      .i_rdy_rd    (i_rdy_rd),
      .i_rdy_wr    (i_rdy_wr),
      .i_issue_valid(issue_valid),
      .i_issue     (issue),
      .i_act_block ('0),
      .i_bank_force('0),
      .o_bank_busy (bank_busy),
      .o_rd_pending(rd_pending),
      .o_wr_pending(wr_pending),
      .o_drain     (drain)
  );

  fv_sched_sva #(
      .NUM_BANKS  (NUM_BANKS),
      .CAP_BOUND  (CAP_BOUND),
      .TAG_ENTRIES(64),
      .HOLD_SLACK (3)
  ) u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_rd_valid  (i_rd_valid),
      .i_rd        (i_rd),
      .i_wr_valid  (i_wr_valid),
      .i_wr        (i_wr),
      .i_issue_valid(issue_valid),
      .i_issue     (issue),
      .o_col_valid (col_valid),
      .o_col       (col),
      .i_col_grant (col_grant),
      .o_wr_data   (wr_data),
      .i_track_tag (i_track_tag),
      .i_track_data(i_track_data)
  );

  // ==========================================================================
  // Arbiter model
  // ==========================================================================
  // Column offers are always granted. A row offer may lose its slot to a
  // column command, but never in two cycles running.
  logic deny_r;

  assign col_grant = col_valid;
  assign row_grant = row_valid && !(i_row_deny && col_valid && !deny_r);

  always_comb begin
    issue_valid[0] = col_grant;
    issue[0]       = col;
    issue_valid[1] = row_grant;
    issue[1]       = row;
  end

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================
  logic                  started_r = 1'b0;
  sched_cfg_t            cfg_r;
  logic [ROB_LINE_W-1:0] track_tag_r;
  logic [           7:0] track_data_r;

  always_ff @(posedge i_clk) begin
    started_r    <= 1'b1;
    cfg_r        <= i_cfg;
    track_tag_r  <= i_track_tag;
    track_data_r <= i_track_data;
  end

  always_comb begin
    assume (i_rst_n == started_r);
    if (started_r) begin
      assume (i_cfg == cfg_r);
      assume (i_track_tag == track_tag_r);
      assume (i_track_data == track_data_r);
    end
    assume (32'(i_cfg.age_cap) >= CAP_MIN && 32'(i_cfg.age_cap) <= CAP_MAX);
    assume (i_cfg.wq_low < i_cfg.wq_high);
    assume (32'(i_cfg.wq_high) <= WQ_DEPTH);
    if (!i_rst_n) begin
      assume (!i_rd_valid);
      assume (!i_wr_valid);
    end
  end

  // ==========================================================================
  // Senders
  // ==========================================================================
  // Credits as the senders hold them. Read tags step by two per piece and
  // write data by one per burst, so the tracked request is unique.
  logic [RQ_CNT_W-1:0]   rd_credits_r;
  logic [WQ_CNT_W-1:0]   wr_credits_r;
  logic [ROB_LINE_W-2:0] rd_id_r;
  logic [           7:0] wr_id_r;
  logic [BANK_IDX_W-1:0] rd_bank;
  logic [BANK_IDX_W-1:0] wr_bank;

  assign rd_bank = {i_rd.bg, i_rd.ba[BA_USED_W-1:0]};
  assign wr_bank = {i_wr.bg, i_wr.ba[BA_USED_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_credits_r <= RQ_CNT_W'(RQ_DEPTH);
      wr_credits_r <= WQ_CNT_W'(WQ_DEPTH);
      rd_id_r      <= '0;
      wr_id_r      <= '0;
    end else begin
      rd_credits_r <= rd_credits_r - RQ_CNT_W'(i_rd_valid) + RQ_CNT_W'(rd_credit);
      wr_credits_r <= wr_credits_r - WQ_CNT_W'(i_wr_valid) + WQ_CNT_W'(wr_credit);
      rd_id_r      <= rd_id_r + (ROB_LINE_W - 1)'(i_rd_valid);
      wr_id_r      <= wr_id_r + 8'(i_wr_valid);
    end
  end

  always_comb begin
    if (i_rd_valid) begin
      assume (rd_credits_r != '0);
      assume (i_rd.tag == {rd_id_r, 1'b0});
      assume (32'(rd_bank) < TRAFFIC);
      assume (i_rd.ba[BA_W-1:BA_USED_W] == '0);
      assume (i_rd.row[ROW_W-1:1] == '0);
      assume (i_rd.count != '0 && 32'(i_rd.count) <= COUNT_MAX);
      assume (7'(i_rd.col) + 7'(i_rd.count) <= 7'd64);
    end
    if (i_wr_valid) begin
      assume (wr_credits_r != '0);
      assume (i_wr.data[7:0] == wr_id_r);
      assume (32'(wr_bank) < TRAFFIC);
      assume (i_wr.ba[BA_W-1:BA_USED_W] == '0);
      assume (i_wr.row[ROW_W-1:1] == '0);
    end
  end

  // ==========================================================================
  // Ready bits
  // ==========================================================================
  // A ready bit is set within READY_WAIT cycles and, like a timer, falls only
  // after a command has been issued.
  logic                             issued_r;
  logic [NUM_BANKS-1:0]             act_r;
  logic [NUM_BANKS-1:0]             pre_r;
  logic [NUM_BANKS-1:0]             rd_r;
  logic [NUM_BANKS-1:0]             wr_r;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] act_wait_r;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] pre_wait_r;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] rd_wait_r;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] wr_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r   <= 1'b0;
      act_r      <= '0;
      pre_r      <= '0;
      rd_r       <= '0;
      wr_r       <= '0;
      act_wait_r <= '0;
      pre_wait_r <= '0;
      rd_wait_r  <= '0;
      wr_wait_r  <= '0;
      deny_r     <= 1'b0;
    end else begin
      issued_r <= |issue_valid;
      act_r    <= i_rdy_act;
      pre_r    <= i_rdy_pre;
      rd_r     <= i_rdy_rd;
      wr_r     <= i_rdy_wr;
      deny_r   <= row_valid && !row_grant;
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_wait_r[b] <= i_rdy_act[b] ? '0 : act_wait_r[b] + 1'b1;
        pre_wait_r[b] <= i_rdy_pre[b] ? '0 : pre_wait_r[b] + 1'b1;
        rd_wait_r[b]  <= i_rdy_rd[b] ? '0 : rd_wait_r[b] + 1'b1;
        wr_wait_r[b]  <= i_rdy_wr[b] ? '0 : wr_wait_r[b] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      assume (i_rdy_act[b] || 32'(act_wait_r[b]) < READY_WAIT);
      assume (i_rdy_pre[b] || 32'(pre_wait_r[b]) < READY_WAIT);
      assume (i_rdy_rd[b] || 32'(rd_wait_r[b]) < READY_WAIT);
      assume (i_rdy_wr[b] || 32'(wr_wait_r[b]) < READY_WAIT);
      if (started_r && !issued_r) begin
        assume (i_rdy_act[b] || !act_r[b]);
        assume (i_rdy_pre[b] || !pre_r[b]);
        assume (i_rdy_rd[b] || !rd_r[b]);
        assume (i_rdy_wr[b] || !wr_r[b]);
      end
    end
  end

endmodule
