// ============================================================================
// fv_refresh.sv : formal harness for the refresh manager
// ============================================================================

module fv_refresh
  import evn_pkg::*;
#(
    parameter int NUM_BANKS    = 2,
    parameter int BUSY_MAX     = 3,
    parameter int GRANT_WAIT   = 2,
    parameter int READY_WAIT   = 3,
    parameter int TREFI        = 64,
    parameter int FORCE_BOUND  = 24,
    parameter int MODES        = 3'b111,
    parameter int FALLBACK_MAX = 31,
    parameter bit POWER        = 1'b0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input ref_cfg_t                 i_cfg,
    input logic                     i_init_done,
    input logic     [NUM_BANKS-1:0] i_rd_pending,
    input logic     [NUM_BANKS-1:0] i_wr_pending,
    input logic                     i_drain,
    input logic                     i_queue_push,
    input logic     [NUM_BANKS-1:0] i_bank_busy,
    input logic                     i_cmd_valid,
    input phy_cmd_t                 i_cmd,
    input logic     [NUM_BANKS-1:0] i_rdy_refpb,
    input logic                     i_rdy_refab,
    input logic                     i_ref_grant
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : 1;
  localparam int BANK_FULL_W = BG_W + BA_USED_W;
  localparam int WAIT_W = 4;
  localparam int IDLE_MAX_W = 3;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // Fields and banks that the proof holds constant are tied here, so that
  // the logic behind them drops out of the model.
  ref_cfg_t                 cfg;
  logic     [   REFI_W-1:0] trefi;
  logic     [NUM_BANKS-1:0] rd_pending;
  logic     [NUM_BANKS-1:0] wr_pending;
  logic     [NUM_BANKS-1:0] bank_busy;

  always_comb begin
    cfg            = i_cfg;
    cfg.enable     = 1'b1;
    cfg.pd_idle    = POWER ? 16'(i_cfg.pd_idle[IDLE_MAX_W-1:0]) : '0;
    cfg.sr_idle    = POWER ? 16'(i_cfg.sr_idle[IDLE_MAX_W-1:0]) : '0;
    cfg.sr_request = POWER && i_cfg.sr_request;
    trefi          = REFI_W'(TREFI);
    rd_pending     = i_rd_pending;
    wr_pending     = i_wr_pending;
    bank_busy      = i_bank_busy;
  end

  logic                                 ref_valid;
  phy_cmd_t                             ref_cmd;
  logic                                 ref_forced;
  logic                                 ref_withdraw;
  logic     [NUM_BANKS-1:0]             act_block;
  logic     [NUM_BANKS-1:0]             bank_force;
  logic                                 ev_postponed;
  logic                                 ev_forced;
  logic                                 ev_lag;
  logic     [NUM_BANKS-1:0][OWED_W-1:0] owed;
  logic     [          1:0]             issue_valid;
  phy_cmd_t [          1:0]             issue;

  evn_refresh #(
      .NUM_BANKS(NUM_BANKS)
  ) u_refresh (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_trefi       (trefi),
      .i_init_done   (i_init_done),
      .i_seq_done    (i_init_done),
      .i_rd_pending  (rd_pending),
      .i_wr_pending  (wr_pending),
      .i_drain       (i_drain),
      .i_queue_push  (i_queue_push),
      .i_bank_busy   (bank_busy),
      .i_issue_valid (issue_valid),
      .i_issue       (issue),
      .i_rdy_refpb   (i_rdy_refpb),
      .i_rdy_refab   (i_rdy_refab),
      .o_ref_valid   (ref_valid),
      .o_ref         (ref_cmd),
      .o_ref_forced  (ref_forced),
      .i_ref_grant   (i_ref_grant),
      .o_ref_withdraw(ref_withdraw),
      .o_act_block   (act_block),
      .o_bank_force  (bank_force),
      .o_ev_postponed(ev_postponed),
      .o_ev_forced   (ev_forced),
      .o_ev_lag      (ev_lag),
      .o_owed        (owed)
  );

  fv_refresh_sva #(
      .NUM_BANKS  (NUM_BANKS),
      .FORCE_BOUND(FORCE_BOUND)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_trefi      (trefi),
      .i_init_done  (i_init_done),
      .o_ref_valid  (ref_valid),
      .o_ref        (ref_cmd),
      .o_ref_forced (ref_forced),
      .i_ref_grant  (i_ref_grant),
      .i_issue_valid(issue_valid),
      .i_issue      (issue),
      .o_ev_lag     (ev_lag),
      .o_owed       (owed),
      .i_state      (u_refresh.state_r),
      .i_kind       (u_refresh.kind_r),
      .i_settle     (u_refresh.settle_r),
      .i_closing    (u_refresh.closing_r),
      .i_all        (u_refresh.all_r),
      .i_forced     (u_refresh.forced_r),
      .i_self       (u_refresh.self_r),
      .i_ledger_run (u_refresh.u_ledger.run_r),
      .i_due        (u_refresh.u_ledger.due_r),
      .i_round      (NUM_BANKS'(1) << u_refresh.round_r),
      .i_next       (u_refresh.next_accrue),
      .i_self_go    (u_refresh.self_go)
  );

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================
  // Without POWER, power-down and self-refresh are left off, so every cycle
  // counts toward the deadline. With it, the idle times are 0 to 7 cycles and
  // the self-refresh request is free, so both states are entered and left
  // as often as the proof allows.
  logic     started_r = 1'b0;
  ref_cfg_t cfg_r;
  logic     init_done_r;

  always_ff @(posedge i_clk) begin
    started_r   <= 1'b1;
    cfg_r       <= i_cfg;
    init_done_r <= i_init_done;
  end

  always_comb begin
    assume (i_rst_n == started_r);
    if (started_r) begin
      assume (i_cfg == cfg_r);
      assume (!init_done_r || i_init_done);
    end
    assume (i_cfg.mode != 2'd3);
    assume (MODES[i_cfg.mode]);
    assume (32'(i_cfg.fallback_threshold) <= FALLBACK_MAX);
    assume (i_cfg.postpone_limit <= 4'd8);
    assume (i_cfg.pullin_limit <= 4'd8);
  end

  // ==========================================================================
  // Bank model
  // ==========================================================================
  logic [ NUM_BANKS-1:0]             open_r;
  logic [ NUM_BANKS-1:0]             block_r;
  logic [ NUM_BANKS-1:0]             force_r;
  logic [ NUM_BANKS-1:0]             busy_r;
  logic [ NUM_BANKS-1:0][WAIT_W-1:0] busy_age_r;
  logic [ NUM_BANKS-1:0][WAIT_W-1:0] refpb_wait_r;
  logic [    WAIT_W-1:0]             refab_wait_r;
  logic [    WAIT_W-1:0]             grant_wait_r;
  logic [BANK_IDX_W-1:0]             cmd_bank;
  logic [BANK_IDX_W-1:0]             ref_bank;
  logic                              ref_all;
  logic [ NUM_BANKS-1:0]             open_nxt;
  logic                              down_r;
  logic                              self_r;
  logic [    WAIT_W-1:0]             exit_wait_r;
  logic                              power_cmd;
  logic                              exit_offer;

  assign power_cmd = i_ref_grant && ref_cmd.cmd inside {CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX};
  assign exit_offer = ref_valid && ref_cmd.cmd inside {CMD_PDX, CMD_SRX};

  assign cmd_bank = BANK_IDX_W'({i_cmd.bg, i_cmd.ba[BA_USED_W-1:0]});
  assign ref_bank = BANK_IDX_W'({ref_cmd.bg, ref_cmd.ba[BA_USED_W-1:0]});
  assign ref_all = ref_cmd.cmd inside {CMD_PREAB, CMD_REFAB};

  // slot 0 carries the scheduler, slot 1 the granted refresh command
  always_comb begin
    issue_valid[0] = i_cmd_valid;
    issue[0]       = i_cmd;
    issue_valid[1] = i_ref_grant;
    issue[1]       = ref_cmd;
  end

  always_comb begin
    open_nxt = open_r;
    if (i_cmd_valid) begin
      if (i_cmd.cmd == CMD_ACT) begin
        open_nxt[cmd_bank] = 1'b1;
      end else if (i_cmd.cmd == CMD_PRE || i_cmd.ap) begin
        open_nxt[cmd_bank] = 1'b0;
      end
    end
    if (i_ref_grant) begin
      if (ref_cmd.cmd == CMD_PREAB) begin
        open_nxt = '0;
      end else if (ref_cmd.cmd == CMD_PRE) begin
        open_nxt[ref_bank] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= '0;
      block_r      <= '0;
      force_r      <= '0;
      busy_r       <= '0;
      busy_age_r   <= '0;
      refpb_wait_r <= '0;
      refab_wait_r <= '0;
      grant_wait_r <= '0;
      down_r       <= 1'b0;
      self_r       <= 1'b0;
      exit_wait_r  <= '0;
    end else begin
      // a withdrawn entry leaves the device where it was
      if (i_ref_grant && !ref_withdraw) begin
        unique case (ref_cmd.cmd)
          CMD_PDE: down_r <= 1'b1;
          CMD_PDX: down_r <= 1'b0;
          CMD_SRE: self_r <= 1'b1;
          CMD_SRX: self_r <= 1'b0;
          default: begin
          end
        endcase
      end
      exit_wait_r <= (exit_offer && !i_ref_grant) ? exit_wait_r + 1'b1 : '0;
      open_r <= open_nxt;
      block_r <= act_block;
      force_r <= bank_force;
      busy_r <= bank_busy;
      for (int b = 0; b < NUM_BANKS; b++) begin
        busy_age_r[b]   <= bank_busy[b] ? busy_age_r[b] + 1'b1 : '0;
        refpb_wait_r[b] <= i_rdy_refpb[b] ? '0 : refpb_wait_r[b] + 1'b1;
      end
      refab_wait_r <= i_rdy_refab ? '0 : refab_wait_r + 1'b1;
      grant_wait_r <= (ref_valid && ref_forced && !i_ref_grant) ? grant_wait_r + 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Scheduler and arbiter rules
  // ==========================================================================
  always_comb begin
    // legal scheduler commands
    if (i_cmd_valid) begin
      assume (i_cmd.cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PRE});
      assume ({i_cmd.bg, i_cmd.ba} == {BG_W'(BANK_FULL_W'(cmd_bank) >> BA_USED_W),
                                       BA_W'(cmd_bank) & BA_W'((1 << BA_USED_W) - 1)});
      assume (32'(cmd_bank) < NUM_BANKS);
      if (i_cmd.cmd == CMD_ACT) begin
        assume (!open_r[cmd_bank]);
        assume (!act_block[cmd_bank] || !block_r[cmd_bank]);
        assume (!i_cmd.ap);
      end else begin
        assume (open_r[cmd_bank]);
      end
      if (i_cmd.cmd == CMD_PRE) begin
        assume (!i_cmd.ap);
      end
      if (i_ref_grant) begin
        assume (!ref_all);
        assume (ref_bank != cmd_bank);
      end
    end

    // a piece in progress holds an open bank and ends within BUSY_MAX cycles,
    // and no new piece starts on a forced bank
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_busy[b]) begin
        assume (open_r[b]);
        assume (32'(busy_age_r[b]) < BUSY_MAX);
        if (!busy_r[b]) begin
          assume (!force_r[b]);
        end
      end
      assume (32'(refpb_wait_r[b]) < READY_WAIT || i_rdy_refpb[b]);
    end
    assume (32'(refab_wait_r) < READY_WAIT || i_rdy_refab);

    // Grants answer offers. A forced refresh is offered only with its ready
    // bit and has the highest priority, so it is granted at once. A forced
    // precharge is offered before its timers are checked and is granted
    // within GRANT_WAIT cycles.
    if (i_ref_grant) begin
      assume (ref_valid);
    end
    if (ref_valid && ref_forced && ref_cmd.cmd inside {CMD_REFAB, CMD_REFPB}) begin
      assume (i_ref_grant);
    end
    if (ref_valid && ref_forced && 32'(grant_wait_r) >= GRANT_WAIT - 1) begin
      assume (i_ref_grant);
    end

    // In power-down and self-refresh the scheduler is silent and no piece is
    // in progress (section 7.3). An exit is granted within GRANT_WAIT cycles.
    if (down_r || self_r || power_cmd) begin
      assume (!i_cmd_valid);
    end
    if (down_r || self_r) begin
      assume (bank_busy == '0);
    end
    if (exit_offer && 32'(exit_wait_r) >= GRANT_WAIT - 1) begin
      assume (i_ref_grant);
    end
  end

  // ==========================================================================
  // Self-refresh entry level
  // ==========================================================================
  // In per-bank modes every bank but bank 0 is behind from the accrual of
  // bank 0 until its own, and counts one more at self-refresh entry. The
  // ledger is held in self-refresh, so the level holds for the whole stay.
  logic        [NUM_BANKS-1:0] behind_r;
  logic                        self_level_ok;
  logic signed [   OWED_W+1:0] self_level;

  assign self_level = $signed({2'b00, u_refresh.limits_r.postpone}) - 2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !(i_init_done && cfg.enable) || cfg.mode == REF_ALL_BANK) begin
      behind_r <= '0;
    end else if (u_refresh.accrue[0]) begin
      behind_r <= ~NUM_BANKS'(1);
    end else begin
      behind_r <= behind_r & ~u_refresh.accrue;
    end
  end

  always_comb begin
    self_level_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (u_refresh.self_r && $signed(owed[b]) + $signed({1'b0, behind_r[b]}) > self_level) begin
        self_level_ok = 1'b0;
      end
    end
  end

  ap_self_level :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || self_level_ok);

  // ==========================================================================
  // Idle entry window
  // ==========================================================================
  // Work pushed into the queues is free, so an idle entry (PDE, or SRE
  // without a request) can meet it in any grant. One that goes out meets
  // no queued work and none pushed in its grant cycle (section 7.4).
  logic entry_out;

  assign entry_out = i_ref_grant && !ref_withdraw
                     && (ref_cmd.cmd == CMD_PDE || (ref_cmd.cmd == CMD_SRE && !u_refresh.request));

  ap_entry_window :
  assert property (@(posedge i_clk)
    !i_rst_n || !entry_out || (!i_queue_push && rd_pending == '0 && wr_pending == '0));

  // ==========================================================================
  // Helper invariants
  // ==========================================================================
  // The checker carries the invariants of the unit's own state. The ones
  // below tie the unit to this harness: the configuration is constant, so
  // the checker's steady flag follows the ledger's start, the banks and
  // power states match the harness's view, and without POWER no power state
  // is entered.
  logic run;
  logic helper_ok;

  assign run = i_init_done && cfg.enable;

  always_comb begin
    helper_ok = 1'b1;
    if (!POWER && (u_refresh.state_r > 3'd3 || u_refresh.kind_r > 3'd3 || u_refresh.self_r)) begin
      helper_ok = 1'b0;
    end
    if ((u_refresh.state_r == 3'd6) != u_refresh.self_r || u_refresh.self_r != self_r
        || (u_refresh.state_r == 3'd5) != down_r) begin
      helper_ok = 1'b0;
    end
    if (u_refresh.u_ledger.run_r && !run) begin
      helper_ok = 1'b0;
    end
    if (u_check.steady_r != u_refresh.u_ledger.run_r || u_check.run_r != u_refresh.u_ledger.run_r) begin
      helper_ok = 1'b0;
    end
    if (!run && (owed != '0 || u_refresh.state_r != 3'd0)) begin
      helper_ok = 1'b0;
    end
    if (u_refresh.open_r != open_r) begin
      helper_ok = 1'b0;
    end
    if (u_refresh.exit_owed_r != u_check.exit_pending_r) begin
      helper_ok = 1'b0;
    end
    if (u_refresh.behind != behind_r) begin
      helper_ok = 1'b0;
    end
  end

  ah_reachable :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || helper_ok);

  // ==========================================================================
  // Covers
  // ==========================================================================
  logic per_bank;
  logic granted_forced;
  logic owed_any;

  assign per_bank       = cfg.mode == REF_PER_BANK;
  assign granted_forced = i_ref_grant && ref_forced;

  always_comb begin
    owed_any = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if ($signed(owed[b]) > 0) begin
        owed_any = 1'b1;
      end
    end
  end

  cp_forced_held :
  cover property (@(posedge i_clk) i_rst_n && per_bank && cfg.fallback_threshold != '0
                  && granted_forced && ref_cmd.cmd == CMD_REFPB);
  cp_forced_round :
  cover property (@(posedge i_clk) i_rst_n && cfg.mode == REF_ROUND
                  && granted_forced && ref_cmd.cmd == CMD_REFPB);
  cp_fallback :
  cover property (@(posedge i_clk) i_rst_n && per_bank && !u_check.exit_pending_r
                  && granted_forced && ref_cmd.cmd == CMD_REFAB);
  cp_both_forced :
  cover property (@(posedge i_clk) i_rst_n && per_bank && cfg.fallback_threshold > 5'd1
                  && u_refresh.forced_r == '1);

  if (POWER) begin : g_power_cover
    cp_down_entry :
    cover property (@(posedge i_clk) i_rst_n && i_ref_grant && ref_cmd.cmd == CMD_PDE);
    cp_down_withdrawn :
    cover property (@(posedge i_clk) i_rst_n && ref_withdraw && ref_cmd.cmd == CMD_PDE);
    cp_self_withdrawn :
    cover property (@(posedge i_clk) i_rst_n && ref_withdraw && ref_cmd.cmd == CMD_SRE);
    cp_down_exit :
    cover property (@(posedge i_clk) i_rst_n && i_ref_grant && ref_cmd.cmd == CMD_PDX);
    cp_self_owed :
    cover property (@(posedge i_clk) i_rst_n && i_ref_grant && ref_cmd.cmd == CMD_SRE && owed_any);
    cp_self_exit :
    cover property (@(posedge i_clk) i_rst_n && i_ref_grant && ref_cmd.cmd == CMD_SRX);
    cp_exit_paid :
    cover property (@(posedge i_clk) i_rst_n && u_check.exit_pending_r && i_ref_grant
                    && ref_cmd.cmd == CMD_REFAB);
  end

endmodule
