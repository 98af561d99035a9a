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
    output logic       o_started
);

  localparam int CAP_W = $clog2(CAP_MAX + 1);
  localparam int COUNT_W = $clog2(COUNT_MAX + 1);

  // ==========================================================================
  // Scheduler state
  // ==========================================================================
  // Read from the harness's scheduler instance, which every harness that
  // takes this environment names u_sched
  logic                                 rd_credit;
  logic                                 wr_credit;
  logic [ RQ_CNT_W-1:0]                 rq_count;
  logic [ WQ_CNT_W-1:0]                 wq_count;
  logic [NUM_BANKS-1:0]                 open;
  logic [NUM_BANKS-1:0][     ROW_W-1:0] open_row;
  logic [ RQ_DEPTH-1:0]                 rq_valid;
  logic [ RQ_DEPTH-1:0][BANK_IDX_W-1:0] rq_bank;
  logic [ RQ_DEPTH-1:0][ NUM_BANKS-1:0] rq_bank_hot;
  logic [ RQ_DEPTH-1:0][     ROW_W-1:0] rq_row;
  logic [ RQ_DEPTH-1:0][  NBURST_W-1:0] rq_left;
  logic [ RQ_DEPTH-1:0][     AGE_W-1:0] rq_age;
  logic [ RQ_DEPTH-1:0][  RQ_DEPTH-1:0] rq_elder;
  logic [ WQ_DEPTH-1:0]                 wq_valid;
  logic [ WQ_DEPTH-1:0][BANK_IDX_W-1:0] wq_bank;
  logic [ WQ_DEPTH-1:0][ NUM_BANKS-1:0] wq_bank_hot;
  logic [ WQ_DEPTH-1:0][     ROW_W-1:0] wq_row;
  logic [ WQ_DEPTH-1:0]                 wq_hit;
  logic [ WQ_DEPTH-1:0][     AGE_W-1:0] wq_age;
  logic [ WQ_DEPTH-1:0][  WQ_DEPTH-1:0] wq_elder;

  assign rd_credit   = u_sched.o_rd_credit;
  assign wr_credit   = u_sched.o_wr_credit;
  assign rq_count    = u_sched.rq_count;
  assign wq_count    = u_sched.wq_count;
  assign open        = u_sched.open;
  assign open_row    = u_sched.u_bank.row_r;
  assign rq_valid    = u_sched.rq_valid;
  assign rq_bank     = u_sched.u_rdq.bank_r;
  assign rq_bank_hot = u_sched.u_rdq.bank_hot_r;
  assign rq_row      = u_sched.rq_row;
  assign rq_left     = u_sched.u_rdq.left_r;
  assign rq_age      = u_sched.rq_age;
  assign rq_elder    = u_sched.u_rdq.elder;
  assign wq_valid    = u_sched.wq_valid;
  assign wq_bank     = u_sched.u_wrq.bank_r;
  assign wq_bank_hot = u_sched.u_wrq.bank_hot_r;
  assign wq_row      = u_sched.wq_row;
  assign wq_hit      = u_sched.u_wrq.hit_r;
  assign wq_age      = u_sched.u_wrq.age_r;
  assign wq_elder    = u_sched.u_wrq.elder;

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

`ifdef FORMAL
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
`else
  // The simulator checks the same rules at the clock edge, where the inputs
  // have settled against the registers. A testbench may reset again, so the
  // configuration need only hold between resets.
  ap_cfg_in :
  assert property (@(posedge i_clk) !i_rst_n || !started_r
    || ((i_cfg == cfg_r) && (32'(o_cfg.age_cap) <= CAP_MAX) && (o_cfg.wq_low < o_cfg.wq_high)
        && (32'(o_cfg.wq_high) <= WQ_DEPTH)));
`endif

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

`ifdef FORMAL
  always_comb begin
    if (i_rd_valid) begin
      assume (rd_credits_r != '0);
      assume (o_rd.count != '0 && 32'(o_rd.count) <= COUNT_MAX);
    end
    if (i_wr_valid) begin
      assume (wr_credits_r != '0);
    end
  end
`else
  ap_send_in :
  assert property (@(posedge i_clk) !i_rst_n
    || ((!i_rd_valid || (rd_credits_r != '0 && o_rd.count != '0 && 32'(o_rd.count) <= COUNT_MAX))
        && (!i_wr_valid || wr_credits_r != '0)));
`endif

  // ==========================================================================
  // Queue facts
  // ==========================================================================
  // Credits held, queued and in flight add up to the queue depth, the queue
  // counts match the valid entries, queue entries hold only the banks, rows
  // and burst counts pushed, each entry's one-hot bank copy matches its
  // bank, and write hit flags follow the bank state
  logic        env_ok;
  int unsigned rq_valid_count;
  int unsigned wq_valid_count;

  always_comb begin
    rq_valid_count = $countones(rq_valid);
    wq_valid_count = $countones(wq_valid);
    env_ok = (32'(rd_credits_r) + 32'(rq_count) + 32'(rd_credit) == RQ_DEPTH)
             && (32'(wr_credits_r) + 32'(wq_count) + 32'(wr_credit) == WQ_DEPTH)
             && (rq_valid_count == 32'(rq_count))
             && (wq_valid_count == 32'(wq_count));
    for (int b = 0; b < NUM_BANKS; b++) begin
      env_ok &= open_row[b] <= ROW_W'(1);
    end
    for (int e = 0; e < RQ_DEPTH; e++) begin
      env_ok &= !rq_valid[e] || rq_row[e] <= ROW_W'(1);
      env_ok &= !rq_valid[e] || 32'(rq_left[e]) <= COUNT_MAX;
      env_ok &= !rq_valid[e] || rq_left[e] != '0;
      env_ok &= !rq_valid[e] || rq_bank_hot[e] == NUM_BANKS'(1) << rq_bank[e];
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      env_ok &= !wq_valid[e] || wq_row[e] <= ROW_W'(1);
      env_ok &= !wq_valid[e] || wq_hit[e] == (open[wq_bank[e]] && open_row[wq_bank[e]] == wq_row[e]);
      env_ok &= !wq_valid[e] || wq_bank_hot[e] == NUM_BANKS'(1) << wq_bank[e];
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
        if (rq_elder[i][j] && rq_valid[i] && rq_valid[j]) begin
          order_ok &= (rq_age[j] > rq_age[i]) || (rq_age[i] == '1 && rq_age[j] == '1);
        end
        for (int k = 0; k < RQ_DEPTH; k++) begin
          if (rq_elder[i][j] && rq_elder[j][k]) begin
            order_ok &= rq_elder[i][k];
          end
        end
      end
    end
    for (int i = 0; i < WQ_DEPTH; i++) begin
      for (int j = 0; j < WQ_DEPTH; j++) begin
        if (wq_elder[i][j] && wq_valid[i] && wq_valid[j]) begin
          order_ok &= (wq_age[j] > wq_age[i]) || (wq_age[i] == '1 && wq_age[j] == '1);
        end
        for (int k = 0; k < WQ_DEPTH; k++) begin
          if (wq_elder[i][j] && wq_elder[j][k]) begin
            order_ok &= wq_elder[i][k];
          end
        end
      end
    end
  end

  ap_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);

  // ==========================================================================
  // Commands of the last cycle
  // ==========================================================================
  // The bank state holds the last cycle's grants, the column command in slot
  // 0 and the row command in slot 1, until it applies them. The column
  // command went to an open bank and the row command was an ACT to a closed
  // bank or a PRE to an open one, never to the column command's bank. Slot 0
  // is the pick stage's last grant, and the touched mask holds both banks.
  logic                 issue_ok;
  logic [NUM_BANKS-1:0] change;

  always_comb begin
    issue_ok = 1'b1;
    change   = '0;
    for (int s = 0; s < 2; s++) begin
      phy_cmd_t                  cmd;
      logic     [BANK_IDX_W-1:0] bank;
      cmd  = u_sched.u_bank.issue_r[s];
      bank = u_sched.u_bank.slot_bank[s];
      if (u_sched.u_bank.issue_valid_r[s]) begin
        if (s == 0) begin
          issue_ok &= (cmd.cmd inside {CMD_RD, CMD_WR}) && u_sched.u_bank.open_r[bank];
        end else begin
          issue_ok &= (cmd.cmd == CMD_ACT) ? !u_sched.u_bank.open_r[bank]
              : ((cmd.cmd == CMD_PRE) && u_sched.u_bank.open_r[bank]);
        end
        if ((cmd.cmd inside {CMD_ACT, CMD_PRE}) || cmd.ap) begin
          change[bank] = 1'b1;
        end
      end
    end
    if (u_sched.u_bank.issue_valid_r == 2'b11) begin
      issue_ok &= u_sched.u_bank.slot_bank[0] != u_sched.u_bank.slot_bank[1];
    end
    issue_ok &= u_sched.u_bank.change_r == change;
    issue_ok &= u_sched.u_pick.last_valid_r == u_sched.u_bank.issue_valid_r[0];
    if (u_sched.u_pick.last_valid_r) begin
      issue_ok &= (u_sched.u_pick.last_bank_r == u_sched.u_bank.slot_bank[0])
                  && (u_sched.u_pick.last_wr_r == (u_sched.u_bank.issue_r[0].cmd == CMD_WR));
    end
  end

  ap_issue :
  assert property (@(posedge i_clk) !i_rst_n || issue_ok);

endmodule
