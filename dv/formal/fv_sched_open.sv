// ============================================================================
// fv_sched_open.sv : formal harness for open banks and bank heads
// ============================================================================

module fv_sched_open
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int RQ_DEPTH  = 4,
    parameter int WQ_DEPTH  = 4,
    parameter int CAP_MAX   = 4,
    parameter int COUNT_MAX = 2
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input sched_cfg_t                 i_cfg,
    input logic                       i_rd_valid,
    input rd_piece_t                  i_rd,
    input logic                       i_wr_valid,
    input wr_burst_t                  i_wr,
    input logic                       i_fence_wait,
    input logic                       i_col_grant,
    input logic                       i_row_grant,
    input logic       [NUM_BANKS-1:0] i_rdy_act,
    input logic       [NUM_BANKS-1:0] i_rdy_pre,
    input logic       [NUM_BANKS-1:0] i_rdy_rd,
    input logic       [NUM_BANKS-1:0] i_rdy_wr,
    input logic       [NUM_BANKS-1:0] i_act_block,
    input logic       [NUM_BANKS-1:0] i_bank_force
);

  localparam int CAP_W = $clog2(CAP_MAX + 1);
  localparam int COUNT_W = $clog2(COUNT_MAX + 1);
  localparam int RQ_CNT_W = $clog2(RQ_DEPTH + 1);
  localparam int WQ_CNT_W = $clog2(WQ_DEPTH + 1);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic             rd_credit;
  logic             wr_credit;
  logic             col_valid;
  phy_cmd_t         col;
  logic             col_grant;
  logic             row_valid;
  phy_cmd_t         row;
  logic             row_grant;
  logic       [1:0] issue_valid;
  phy_cmd_t   [1:0] issue;
  sched_cfg_t       cfg;
  rd_piece_t        rd;
  wr_burst_t        wr;

  evn_sched #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_rd_valid   (i_rd_valid),
      .i_rd         (rd),
      .o_rd_credit  (rd_credit),
      .i_wr_valid   (i_wr_valid),
      .i_wr         (wr),
      .o_wr_credit  (wr_credit),
      .i_fence_wait (i_fence_wait),
      .o_col_valid  (col_valid),
      .o_col        (col),
      .i_col_grant  (col_grant),
      .o_row_valid  (row_valid),
      .o_row        (row),
      .i_row_grant  (row_grant),
      .o_wr_data    (),
      .o_wr_mask    (),
      .i_rdy_act    (i_rdy_act),
      .i_rdy_pre    (i_rdy_pre),
      .i_rdy_rd     (i_rdy_rd),
      .i_rdy_wr     (i_rdy_wr),
      .i_issue_valid(issue_valid),
      .i_issue      (issue),
      .i_act_block  (i_act_block),
      .i_bank_force (i_bank_force),
      .o_bank_busy  (),
      .o_rd_pending (),
      .o_wr_pending (),
      .o_drain      ()
  );

  fv_sched_open_sva #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rq_valid    (u_sched.rq_valid),
      .i_rq_started  (u_sched.rq_started),
      .i_rq_bank     (u_sched.rq_bank),
      .i_rq_row      (u_sched.rq_row),
      .i_rq_hit      (u_sched.u_rdq.hit_r),
      .i_act_valid   (u_sched.act_valid),
      .i_act_bank    (u_sched.act_bank),
      .i_close       (u_sched.close),
      .i_open        (u_sched.open),
      .i_open_row    (u_sched.u_bank.row_r),
      .i_rd_head     (u_sched.rd_head_r),
      .i_wr_head     (u_sched.wr_head_r),
      .i_left        (u_sched.left_r),
      .i_rd_seen     (u_sched.rd_seen_r),
      .i_rq_pending  (u_sched.rq_pending),
      .i_wq_pending  (u_sched.wq_pending),
      .i_rq_first_age(u_sched.rq_first_age),
      .i_wq_first_age(u_sched.wq_first_age)
  );

  // ==========================================================================
  // Arbiter
  // ==========================================================================
  // Grants answer offers, and the granted commands are the only commands
  // issued. Refresh commands are left out, so the ready bits, act_block and
  // bank_force are free.
  assign col_grant = i_col_grant;
  assign row_grant = i_row_grant;

  always_comb begin
    issue_valid[0] = col_grant;
    issue[0]       = col;
    issue_valid[1] = row_grant;
    issue[1]       = row;
    assume (!i_col_grant || col_valid);
    assume (!i_row_grant || row_valid);
  end

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================
  logic       started_r = 1'b0;
  sched_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    cfg_r     <= i_cfg;
  end

  always_comb begin
    cfg         = i_cfg;
    cfg.age_cap = 16'(i_cfg.age_cap[CAP_W-1:0]);
  end

  always_comb begin
    assume (i_rst_n == started_r);
    if (started_r) begin
      assume (i_cfg == cfg_r);
    end
    assume (32'(cfg.age_cap) <= CAP_MAX);
    assume (cfg.wq_low < cfg.wq_high);
    assume (32'(cfg.wq_high) <= WQ_DEPTH);
    if (!i_rst_n) begin
      assume (!i_rd_valid && !i_wr_valid);
    end
  end

  // ==========================================================================
  // Senders
  // ==========================================================================
  // Traffic goes to banks 0 and 1 of bank group 0, rows 0 and 1, pieces of
  // one or two bursts.
  logic [RQ_CNT_W-1:0] rd_credits_r;
  logic [WQ_CNT_W-1:0] wr_credits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_credits_r <= RQ_CNT_W'(RQ_DEPTH);
      wr_credits_r <= WQ_CNT_W'(WQ_DEPTH);
    end else begin
      rd_credits_r <= rd_credits_r - RQ_CNT_W'(i_rd_valid) + RQ_CNT_W'(rd_credit);
      wr_credits_r <= wr_credits_r - WQ_CNT_W'(i_wr_valid) + WQ_CNT_W'(wr_credit);
    end
  end

  always_comb begin
    rd       = i_rd;
    rd.bg    = '0;
    rd.ba    = BA_W'(i_rd.ba[0]);
    rd.row   = ROW_W'(i_rd.row[0]);
    rd.count = NBURST_W'(i_rd.count[COUNT_W-1:0]);
    rd.col   = '0;
    rd.tag   = '0;
    wr       = '0;
    wr.ba    = BA_W'(i_wr.ba[0]);
    wr.row   = ROW_W'(i_wr.row[0]);
  end

  always_comb begin
    if (i_rd_valid) begin
      assume (rd_credits_r != '0);
      assume (rd.count != '0 && 32'(rd.count) <= COUNT_MAX);
    end
    if (i_wr_valid) begin
      assume (wr_credits_r != '0);
    end
  end

  // Credits held, queued and in flight add up to the queue depth, the queue
  // counts match the valid entries, and queue entries hold only the banks,
  // rows and burst counts pushed
  logic        env_ok;
  int unsigned rq_valid_count;
  int unsigned wq_valid_count;

  always_comb begin
    rq_valid_count = $countones(u_sched.rq_valid);
    wq_valid_count = $countones(u_sched.wq_valid);
    env_ok = (32'(rd_credits_r) + 32'(u_sched.rq_count) + 32'(rd_credit) == RQ_DEPTH)
             && (32'(wr_credits_r) + 32'(u_sched.wq_count) + 32'(wr_credit) == WQ_DEPTH)
             && (rq_valid_count == 32'(u_sched.rq_count))
             && (wq_valid_count == 32'(u_sched.wq_count));
    for (int b = 0; b < NUM_BANKS; b++) begin
      env_ok &= u_sched.u_bank.row_r[b] <= ROW_W'(1);
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      env_ok &= !u_sched.rq_valid[e] || u_sched.rq_row[e] <= ROW_W'(1);
      env_ok &= !u_sched.rq_valid[e] || 32'(u_sched.u_rdq.left_r[e]) <= COUNT_MAX;
      env_ok &= !u_sched.rq_valid[e] || u_sched.u_rdq.left_r[e] != '0;
      env_ok &= !u_sched.rq_valid[e]
                || u_sched.u_rdq.bank_hot_r[e] == NUM_BANKS'(1) << u_sched.u_rdq.bank_r[e];
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      env_ok &= !u_sched.wq_valid[e] || u_sched.wq_row[e] <= ROW_W'(1);
      env_ok &= !u_sched.wq_valid[e]
                || u_sched.u_wrq.bank_hot_r[e] == NUM_BANKS'(1) << u_sched.u_wrq.bank_r[e];
    end
  end

  ap_env :
  assert property (@(posedge i_clk) !i_rst_n || env_ok);

  // Each age matrix is a strict order, and it puts an entry ahead of another
  // only with the greater age, unless both ages have stopped at 65,535
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      for (int j = 0; j < RQ_DEPTH; j++) begin
        if (u_sched.u_rdq.elder[i][j] && u_sched.rq_valid[i] && u_sched.rq_valid[j]) begin
          order_ok &= (u_sched.rq_age[j] > u_sched.rq_age[i])
                      || (u_sched.rq_age[i] == '1 && u_sched.rq_age[j] == '1);
        end
        for (int k = 0; k < RQ_DEPTH; k++) begin
          if (u_sched.u_rdq.elder[i][j] && u_sched.u_rdq.elder[j][k]) begin
            order_ok &= u_sched.u_rdq.elder[i][k];
          end
        end
      end
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      for (int j = 0; j < WQ_DEPTH; j++) begin
        if (u_sched.u_wrq.elder[i][j] && u_sched.wq_valid[i] && u_sched.wq_valid[j]) begin
          order_ok &= (u_sched.u_wrq.age_r[j] > u_sched.u_wrq.age_r[i])
                      || (u_sched.u_wrq.age_r[i] == '1 && u_sched.u_wrq.age_r[j] == '1);
        end
        for (int k = 0; k < WQ_DEPTH; k++) begin
          if (u_sched.u_wrq.elder[i][j] && u_sched.u_wrq.elder[j][k]) begin
            order_ok &= u_sched.u_wrq.elder[i][k];
          end
        end
      end
    end
  end

  ap_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);

endmodule
