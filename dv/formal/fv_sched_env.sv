// ============================================================================
// fv_sched_env.sv : senders and queue facts for whole-scheduler proofs
// ============================================================================

module fv_sched_env
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 2,
    parameter  int RQ_DEPTH   = 4,
    parameter  int WQ_DEPTH   = 4,
    parameter  int CAP_MAX    = 4,
    parameter  int COUNT_MAX  = 2,
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int RQ_CNT_W   = $clog2(RQ_DEPTH + 1),
    localparam int WQ_CNT_W   = $clog2(WQ_DEPTH + 1),
    localparam int AGE_W      = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Free inputs and the values the scheduler takes
    input  sched_cfg_t i_cfg,
    input  logic       i_rd_valid,
    input  rd_piece_t  i_rd,
    input  logic       i_wr_valid,
    input  wr_burst_t  i_wr,
    output sched_cfg_t o_cfg,
    output rd_piece_t  o_rd,
    output wr_burst_t  o_wr,
    output logic       o_started,

    // Scheduler state
    input logic                                 i_rd_credit,
    input logic                                 i_wr_credit,
    input logic [ RQ_CNT_W-1:0]                 i_rq_count,
    input logic [ WQ_CNT_W-1:0]                 i_wq_count,
    input logic [NUM_BANKS-1:0][     ROW_W-1:0] i_open_row,
    input logic [ RQ_DEPTH-1:0]                 i_rq_valid,
    input logic [ RQ_DEPTH-1:0][BANK_IDX_W-1:0] i_rq_bank,
    input logic [ RQ_DEPTH-1:0][ NUM_BANKS-1:0] i_rq_bank_hot,
    input logic [ RQ_DEPTH-1:0][     ROW_W-1:0] i_rq_row,
    input logic [ RQ_DEPTH-1:0][  NBURST_W-1:0] i_rq_left,
    input logic [ RQ_DEPTH-1:0][     AGE_W-1:0] i_rq_age,
    input logic [ RQ_DEPTH-1:0][  RQ_DEPTH-1:0] i_rq_elder,
    input logic [ WQ_DEPTH-1:0]                 i_wq_valid,
    input logic [ WQ_DEPTH-1:0][BANK_IDX_W-1:0] i_wq_bank,
    input logic [ WQ_DEPTH-1:0][ NUM_BANKS-1:0] i_wq_bank_hot,
    input logic [ WQ_DEPTH-1:0][     ROW_W-1:0] i_wq_row,
    input logic [ WQ_DEPTH-1:0][     AGE_W-1:0] i_wq_age,
    input logic [ WQ_DEPTH-1:0][  WQ_DEPTH-1:0] i_wq_elder
);

  localparam int CAP_W = $clog2(CAP_MAX + 1);
  localparam int COUNT_W = $clog2(COUNT_MAX + 1);

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================
  logic       started_r = 1'b0;
  sched_cfg_t cfg_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    cfg_r     <= i_cfg;
  end

  assign o_started = started_r;

  always_comb begin
    o_cfg         = i_cfg;
    o_cfg.age_cap = 16'(i_cfg.age_cap[CAP_W-1:0]);
  end

  always_comb begin
    assume (i_rst_n == started_r);
    if (started_r) begin
      assume (i_cfg == cfg_r);
    end
    assume (32'(o_cfg.age_cap) <= CAP_MAX);
    assume (o_cfg.wq_low < o_cfg.wq_high);
    assume (32'(o_cfg.wq_high) <= WQ_DEPTH);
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
      rd_credits_r <= rd_credits_r - RQ_CNT_W'(i_rd_valid) + RQ_CNT_W'(i_rd_credit);
      wr_credits_r <= wr_credits_r - WQ_CNT_W'(i_wr_valid) + WQ_CNT_W'(i_wr_credit);
    end
  end

  always_comb begin
    o_rd       = i_rd;
    o_rd.bg    = '0;
    o_rd.ba    = BA_W'(i_rd.ba[0]);
    o_rd.row   = ROW_W'(i_rd.row[0]);
    o_rd.count = NBURST_W'(i_rd.count[COUNT_W-1:0]);
    o_rd.col   = '0;
    o_rd.tag   = '0;
    o_wr       = '0;
    o_wr.ba    = BA_W'(i_wr.ba[0]);
    o_wr.row   = ROW_W'(i_wr.row[0]);
  end

  always_comb begin
    if (i_rd_valid) begin
      assume (rd_credits_r != '0);
      assume (o_rd.count != '0 && 32'(o_rd.count) <= COUNT_MAX);
    end
    if (i_wr_valid) begin
      assume (wr_credits_r != '0);
    end
  end

  // ==========================================================================
  // Queue facts
  // ==========================================================================
  // Credits held, queued and in flight add up to the queue depth, the queue
  // counts match the valid entries, queue entries hold only the banks, rows
  // and burst counts pushed, and each entry's one-hot bank copy matches its
  // bank
  logic        env_ok;
  int unsigned rq_valid_count;
  int unsigned wq_valid_count;

  always_comb begin
    rq_valid_count = $countones(i_rq_valid);
    wq_valid_count = $countones(i_wq_valid);
    env_ok = (32'(rd_credits_r) + 32'(i_rq_count) + 32'(i_rd_credit) == RQ_DEPTH)
             && (32'(wr_credits_r) + 32'(i_wq_count) + 32'(i_wr_credit) == WQ_DEPTH)
             && (rq_valid_count == 32'(i_rq_count))
             && (wq_valid_count == 32'(i_wq_count));
    for (int b = 0; b < NUM_BANKS; b++) begin
      env_ok &= i_open_row[b] <= ROW_W'(1);
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      env_ok &= !i_rq_valid[e] || i_rq_row[e] <= ROW_W'(1);
      env_ok &= !i_rq_valid[e] || 32'(i_rq_left[e]) <= COUNT_MAX;
      env_ok &= !i_rq_valid[e] || i_rq_left[e] != '0;
      env_ok &= !i_rq_valid[e] || i_rq_bank_hot[e] == NUM_BANKS'(1) << i_rq_bank[e];
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      env_ok &= !i_wq_valid[e] || i_wq_row[e] <= ROW_W'(1);
      env_ok &= !i_wq_valid[e] || i_wq_bank_hot[e] == NUM_BANKS'(1) << i_wq_bank[e];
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
        if (i_rq_elder[i][j] && i_rq_valid[i] && i_rq_valid[j]) begin
          order_ok &= (i_rq_age[j] > i_rq_age[i]) || (i_rq_age[i] == '1 && i_rq_age[j] == '1);
        end
        for (int k = 0; k < RQ_DEPTH; k++) begin
          if (i_rq_elder[i][j] && i_rq_elder[j][k]) begin
            order_ok &= i_rq_elder[i][k];
          end
        end
      end
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      for (int j = 0; j < WQ_DEPTH; j++) begin
        if (i_wq_elder[i][j] && i_wq_valid[i] && i_wq_valid[j]) begin
          order_ok &= (i_wq_age[j] > i_wq_age[i]) || (i_wq_age[i] == '1 && i_wq_age[j] == '1);
        end
        for (int k = 0; k < WQ_DEPTH; k++) begin
          if (i_wq_elder[i][j] && i_wq_elder[j][k]) begin
            order_ok &= i_wq_elder[i][k];
          end
        end
      end
    end
  end

  ap_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);

endmodule
