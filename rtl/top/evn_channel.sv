// ============================================================================
// evn_channel.sv : one memory channel controller
// ============================================================================

module evn_channel
  import evn_pkg::*;
#(
    parameter int NUM_BANKS  = 16,
    parameter int RQ_DEPTH   = 64,
    parameter int WQ_DEPTH   = 64,
    parameter int PART_LINES = 256
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  chan_cfg_t i_cfg,
    input  logic      i_init_start,
    output logic      o_init_done,

    // Queue inputs
    input  logic                      i_rd_valid,
    input  rd_piece_t                 i_rd,
    output logic                      o_rd_credit,
    input  logic                      i_wr_valid,
    input  wr_burst_t                 i_wr,
    output logic                      o_wr_credit,
    output logic      [COUNTER_W-1:0] o_wr_retired,
    input  logic                      i_fence_wait,

    // PHY
    output logic     [           1:0] o_phy_cmd_valid,
    output phy_cmd_t [           1:0] o_phy_cmd,
    output logic                      o_phy_wr_valid,
    output logic     [    LINE_W-1:0] o_phy_wr_data,
    output logic     [LINE_BYTES-1:0] o_phy_wr_mask,
    input  logic                      i_phy_rd_valid,
    input  logic     [ROB_LINE_W-1:0] i_phy_rd_tag,
    input  logic     [    LINE_W-1:0] i_phy_rd_data,

    // Reorder-buffer write
    output logic    o_rob_wr_valid,
    output rob_wr_t o_rob_wr,

    output chan_events_t o_events
);

  // ==========================================================================
  // Configuration register
  // ==========================================================================
  // The configuration is static while the channel runs, so it is registered
  // here and every unit starts its paths from a flop. The self-refresh
  // request toggles at run time and goes straight through to keep its
  // response time.
  chan_cfg_t cfg_r;
  chan_cfg_t cfg;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else begin
      cfg_r <= i_cfg;
    end
  end

  always_comb begin
    cfg                    = cfg_r;
    cfg.refresh.sr_request = i_cfg.refresh.sr_request;
  end

  // ==========================================================================
  // Scheduler to arbiter
  // ==========================================================================
  logic                                  col_valid;
  phy_cmd_t                              col_cmd;
  logic                                  col_grant;
  logic                                  row_valid;
  phy_cmd_t                              row_cmd;
  logic                                  row_grant;
  logic     [    LINE_W-1:0]             sched_wr_data;
  logic     [LINE_BYTES-1:0]             sched_wr_mask;

  // ==========================================================================
  // Ready bits and issued commands
  // ==========================================================================
  logic     [ NUM_BANKS-1:0]             rdy_act;
  logic     [ NUM_BANKS-1:0]             rdy_pre;
  logic     [ NUM_BANKS-1:0]             rdy_rd;
  logic     [ NUM_BANKS-1:0]             rdy_wr;
  logic     [ NUM_BANKS-1:0]             rdy_refpb;
  logic                                  rdy_refab;
  logic     [           1:0]             issue_valid;
  phy_cmd_t [           1:0]             issue;
  logic                                  arb_wr_valid;
  logic     [    LINE_W-1:0]             arb_wr_data;
  logic     [LINE_BYTES-1:0]             arb_wr_mask;

  // ==========================================================================
  // Refresh manager
  // ==========================================================================
  logic                                  ref_valid;
  phy_cmd_t                              ref_cmd;
  logic     [ NUM_BANKS-1:0]             ref_bank;
  logic                                  ref_forced;
  logic                                  ref_grant;
  logic                                  ref_withdraw;
  logic                                  queue_push;
  logic     [ NUM_BANKS-1:0]             act_block;
  logic     [ NUM_BANKS-1:0]             bank_force;
  logic     [ NUM_BANKS-1:0]             bank_busy;
  logic     [ NUM_BANKS-1:0]             rd_pending;
  logic     [ NUM_BANKS-1:0]             wr_pending;
  logic                                  drain;
  logic                                  ev_postponed;
  logic                                  ev_forced;
  logic                                  ev_lag;
  logic     [ NUM_BANKS-1:0][OWED_W-1:0] owed;
  logic                                  tag_error;
  logic                                  ref_run;

  evn_sched #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg.sched),
      .i_rd_valid   (i_rd_valid),
      .i_rd         (i_rd),
      .o_rd_credit  (o_rd_credit),
      .i_wr_valid   (i_wr_valid),
      .i_wr         (i_wr),
      .o_wr_credit  (o_wr_credit),
      .o_wr_retired (o_wr_retired),
      .i_fence_wait (i_fence_wait),
      .o_col_valid  (col_valid),
      .o_col        (col_cmd),
      .i_col_grant  (col_grant),
      .o_row_valid  (row_valid),
      .o_row        (row_cmd),
      .i_row_grant  (row_grant),
      .o_wr_data    (sched_wr_data),
      .o_wr_mask    (sched_wr_mask),
      .i_rdy_act    (rdy_act),
      .i_rdy_pre    (rdy_pre),
      .i_rdy_rd     (rdy_rd),
      .i_rdy_wr     (rdy_wr),
      .i_issue_valid(issue_valid),
      .i_issue      (issue),
      .i_act_block  (act_block),
      .i_bank_force (bank_force),
      .o_bank_busy  (bank_busy),
      .o_rd_pending (rd_pending),
      .o_wr_pending (wr_pending),
      .o_drain      (drain)
  );

  assign queue_push = i_rd_valid || i_wr_valid;

  evn_refresh #(
      .NUM_BANKS(NUM_BANKS)
  ) u_refresh (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg.refresh),
      .i_trefi       (cfg.timing[T_REFI]),
      .i_init_done   (ref_run),
      .i_seq_done    (o_init_done),
      .i_rd_pending  (rd_pending),
      .i_wr_pending  (wr_pending),
      .i_drain       (drain),
      .i_queue_push  (queue_push),
      .i_bank_busy   (bank_busy),
      .i_issue_valid (issue_valid),
      .i_issue       (issue),
      .i_rdy_refpb   (rdy_refpb),
      .i_rdy_refab   (rdy_refab),
      .o_ref_valid   (ref_valid),
      .o_ref         (ref_cmd),
      .o_ref_bank    (ref_bank),
      .o_ref_forced  (ref_forced),
      .i_ref_grant   (ref_grant),
      .o_ref_withdraw(ref_withdraw),
      .o_act_block   (act_block),
      .o_bank_force  (bank_force),
      .o_ev_postponed(ev_postponed),
      .o_ev_forced   (ev_forced),
      .o_ev_lag      (ev_lag),
      .o_owed        (owed)
  );

  evn_cmdarb #(
      .NUM_BANKS(NUM_BANKS)
  ) u_cmdarb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_timing      (cfg.timing),
      .i_init_start  (i_init_start),
      .i_init_len    (cfg.init_len),
      .i_init_seq    (cfg.init_seq),
      .o_init_done   (o_init_done),
      .o_ref_run     (ref_run),
      .i_col_valid   (col_valid),
      .i_col         (col_cmd),
      .o_col_grant   (col_grant),
      .i_row_valid   (row_valid),
      .i_row         (row_cmd),
      .o_row_grant   (row_grant),
      .i_ref_valid   (ref_valid),
      .i_ref         (ref_cmd),
      .i_ref_bank    (ref_bank),
      .i_ref_forced  (ref_forced),
      .o_ref_grant   (ref_grant),
      .i_ref_withdraw(ref_withdraw),
      .o_rdy_act     (rdy_act),
      .o_rdy_pre     (rdy_pre),
      .o_rdy_rd      (rdy_rd),
      .o_rdy_wr      (rdy_wr),
      .o_rdy_refpb   (rdy_refpb),
      .o_rdy_refab   (rdy_refab),
      .i_wr_data     (sched_wr_data),
      .i_wr_mask     (sched_wr_mask),
      .o_issue_valid (issue_valid),
      .o_issue       (issue),
      .o_phy_wr_valid(arb_wr_valid),
      .o_phy_wr_data (arb_wr_data),
      .o_phy_wr_mask (arb_wr_mask),
      .i_phy_rd_valid(i_phy_rd_valid),
      .i_phy_rd_tag  (i_phy_rd_tag),
      .i_phy_rd_data (i_phy_rd_data),
      .o_rob_wr_valid(o_rob_wr_valid),
      .o_rob_wr      (o_rob_wr),
      .o_tag_error   (tag_error)
  );

  // ==========================================================================
  // Read latency
  // ==========================================================================
  logic                 lat_valid;
  logic [LAT_BIN_W-1:0] lat_bin;

  evn_latency #(
      .PART_LINES(PART_LINES)
  ) u_latency (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_hist_width  (cfg.hist_width),
      .i_rd_valid    (i_rd_valid),
      .i_rd_tag      (i_rd.tag),
      .i_rd_count    (i_rd.count),
      .i_phy_rd_valid(i_phy_rd_valid),
      .i_phy_rd_tag  (i_phy_rd_tag),
      .o_lat_valid   (lat_valid),
      .o_lat_bin     (lat_bin)
  );

  // ==========================================================================
  // PHY output register
  // ==========================================================================
  // Commands and write data reach the PHY one cycle after the grant, all
  // alike, so their spacing is kept and the grant path ends at a flop. A
  // withdrawn idle entry is dropped here. It is a power command and goes
  // alone, so the whole cycle is cleared.

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_phy_cmd_valid <= '0;
      o_phy_cmd       <= '0;
      o_phy_wr_valid  <= 1'b0;
    end else begin
      o_phy_cmd_valid <= ref_withdraw ? '0 : issue_valid;
      o_phy_cmd       <= issue;
      o_phy_wr_valid  <= arb_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_phy_wr_data <= arb_wr_data;
    o_phy_wr_mask <= arb_wr_mask;
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  always_comb begin
    o_events               = '0;
    o_events.ref_postponed = ev_postponed;
    o_events.ref_forced    = ev_forced;
    o_events.tag_error     = tag_error;
    o_events.lag_error     = ev_lag;
    o_events.lat_valid     = lat_valid;
    o_events.lat_bin       = lat_bin;
    for (int slot = 0; slot < 2; slot++) begin
      if (issue_valid[slot]) begin
        if (issue[slot].cmd == CMD_RD || issue[slot].cmd == CMD_WR) begin
          o_events.burst = 1'b1;
        end
        if (issue[slot].cmd == CMD_REFAB) begin
          o_events.ref_ab = 1'b1;
        end
        if (issue[slot].cmd == CMD_REFPB) begin
          o_events.ref_pb = 1'b1;
        end
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_events.owed[bank] = owed[bank];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // one data burst per engine cycle
  a_one_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(issue_valid[0] && issue_valid[1]
      && (issue[0].cmd inside {CMD_RD, CMD_WR})
      && (issue[1].cmd inside {CMD_RD, CMD_WR})));
  // a counted piece follows a PHY return through the latency stages
  a_lat_after_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_events.lat_valid |-> $past(
      i_phy_rd_valid, LAT_STAGES
  ));

  // a withdrawn entry never reaches the PHY
  a_withdraw_phy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ref_withdraw |=> o_phy_cmd_valid == '0);

  // An idle entry on the PHY (PDE, or SRE without a request as the manager
  // saw it) meets no work pushed in the cycle before and none still queued
  // from earlier.
  logic       push_r;
  logic       queued_r;
  logic [1:0] request_r;

  always_ff @(posedge i_clk) begin
    push_r    <= queue_push;
    queued_r  <= (rd_pending != '0) || (wr_pending != '0);
    request_r <= {request_r[0], cfg.refresh.sr_request};
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_entry_check
    a_entry_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_phy_cmd_valid[slot]
        && (o_phy_cmd[slot].cmd == CMD_PDE || (o_phy_cmd[slot].cmd == CMD_SRE && !request_r[1]))
      |-> !push_r && !queued_r);
  end

  // The retired count stays within the bursts pushed, and reaches their
  // count once the write queue has been empty for two cycles.
  logic [COUNTER_W-1:0] pushed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_r <= '0;
    end else begin
      pushed_r <= pushed_r + COUNTER_W'(i_wr_valid);
    end
  end

  a_retired_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $signed(pushed_r - o_wr_retired) >= 0);
  a_retired_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((wr_pending == '0) && !i_wr_valid) [* 2] |=> (o_wr_retired == pushed_r));
`endif

endmodule
