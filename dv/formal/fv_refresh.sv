// ============================================================================
// fv_refresh.sv : formal harness for the refresh manager
// ============================================================================

module fv_refresh
  import evn_pkg::*;
#(
    parameter int NUM_BANKS   = 8,
    parameter int TRAFFIC     = 2,
    parameter int BUSY_MAX    = 3,
    parameter int GRANT_WAIT  = 2,
    parameter int READY_WAIT  = 3,
    parameter int TREFI       = 0,
    parameter int TREFI_MIN   = 256,
    parameter int TREFI_MAX   = 1023,
    parameter int FORCE_BOUND = 32,
    parameter int MODES       = 3'b111,
    parameter int FALLBACK_MAX = 31,
    parameter bit POWER       = 1'b0
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input ref_cfg_t             i_cfg,
    input logic     [REFI_W-1:0] i_trefi,
    input logic                 i_init_done,
    input logic [NUM_BANKS-1:0] i_rd_pending,
    input logic [NUM_BANKS-1:0] i_wr_pending,
    input logic                 i_drain,
    input logic [NUM_BANKS-1:0] i_bank_busy,
    input logic                 i_cmd_valid,
    input phy_cmd_t             i_cmd,
    input logic [NUM_BANKS-1:0] i_rdy_refpb,
    input logic                 i_rdy_refab,
    input logic                 i_ref_grant
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = BANK_IDX_W - BG_W;
  localparam int WAIT_W = 4;
  localparam int IDLE_MAX_W = 3;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // Fields and banks that the proof holds constant are tied here, so that
  // the logic behind them drops out of the model.
  ref_cfg_t             cfg;
  logic [   REFI_W-1:0] trefi;
  logic [NUM_BANKS-1:0] rd_pending;
  logic [NUM_BANKS-1:0] wr_pending;
  logic [NUM_BANKS-1:0] bank_busy;

  always_comb begin
    cfg            = i_cfg;
    cfg.enable     = 1'b1;
    cfg.pd_idle    = POWER ? 16'(i_cfg.pd_idle[IDLE_MAX_W-1:0]) : '0;
    cfg.sr_idle    = POWER ? 16'(i_cfg.sr_idle[IDLE_MAX_W-1:0]) : '0;
    cfg.sr_request = POWER && i_cfg.sr_request;
    trefi          = (TREFI != 0) ? REFI_W'(TREFI) : i_trefi;
    rd_pending     = {{(NUM_BANKS - TRAFFIC) {1'b0}}, i_rd_pending[TRAFFIC-1:0]};
    wr_pending     = {{(NUM_BANKS - TRAFFIC) {1'b0}}, i_wr_pending[TRAFFIC-1:0]};
    bank_busy      = {{(NUM_BANKS - TRAFFIC) {1'b0}}, i_bank_busy[TRAFFIC-1:0]};
  end

  logic                              ref_valid;
  phy_cmd_t                          ref_cmd;
  logic                              ref_forced;
  logic     [NUM_BANKS-1:0]          act_block;
  logic     [NUM_BANKS-1:0]          bank_force;
  logic                              ev_postponed;
  logic                              ev_forced;
  logic                              ev_lag;
  logic     [NUM_BANKS-1:0][OWED_W-1:0] owed;
  logic     [          1:0]          issue_valid;
  phy_cmd_t [          1:0]          issue;

  evn_refresh #(
      .NUM_BANKS(NUM_BANKS)
  ) u_refresh (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (cfg),
      .i_trefi       (trefi),
      .i_init_done   (i_init_done),
      .i_rd_pending  (rd_pending),
      .i_wr_pending  (wr_pending),
      .i_drain       (i_drain),
      .i_bank_busy   (bank_busy),
      .i_issue_valid (issue_valid),
      .i_issue       (issue),
      .i_rdy_refpb   (i_rdy_refpb),
      .i_rdy_refab   (i_rdy_refab),
      .o_ref_valid   (ref_valid),
      .o_ref         (ref_cmd),
      .o_ref_forced  (ref_forced),
      .i_ref_grant   (i_ref_grant),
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
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (cfg),
      .i_init_done (i_init_done),
      .o_ref_valid (ref_valid),
      .o_ref       (ref_cmd),
      .o_ref_forced(ref_forced),
      .i_ref_grant (i_ref_grant),
      .o_ev_lag    (ev_lag),
      .o_owed      (owed)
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
  logic     [REFI_W-1:0] trefi_r;
  logic     init_done_r;

  always_ff @(posedge i_clk) begin
    started_r   <= 1'b1;
    cfg_r       <= i_cfg;
    trefi_r     <= i_trefi;
    init_done_r <= i_init_done;
  end

  always_comb begin
    assume (i_rst_n == started_r);
    if (started_r) begin
      assume (i_cfg == cfg_r);
      assume (i_trefi == trefi_r);
      assume (!init_done_r || i_init_done);
    end
    assume (i_cfg.mode != 2'd3);
    assume (MODES[i_cfg.mode]);
    assume (32'(i_cfg.fallback_threshold) <= FALLBACK_MAX);
    assume (i_cfg.postpone_limit <= 4'd8);
    assume (i_cfg.pullin_limit <= 4'd8);
    assume (32'(trefi) >= TREFI_MIN && 32'(trefi) <= TREFI_MAX);
  end

  // ==========================================================================
  // Bank model
  // ==========================================================================
  logic [NUM_BANKS-1:0]            open_r;
  logic [NUM_BANKS-1:0]            block_r;
  logic [NUM_BANKS-1:0]            force_r;
  logic [NUM_BANKS-1:0]            busy_r;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] busy_age_r;
  logic [NUM_BANKS-1:0][WAIT_W-1:0] refpb_wait_r;
  logic [   WAIT_W-1:0]            refab_wait_r;
  logic [   WAIT_W-1:0]            grant_wait_r;
  logic [BANK_IDX_W-1:0]           cmd_bank;
  logic [BANK_IDX_W-1:0]           ref_bank;
  logic                            ref_all;
  logic [NUM_BANKS-1:0]            open_nxt;
  logic                            down_r;
  logic                            self_r;
  logic [   WAIT_W-1:0]            exit_wait_r;
  logic                            power_cmd;
  logic                            exit_offer;

  assign power_cmd  = i_ref_grant && ref_cmd.cmd inside {CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX};
  assign exit_offer = ref_valid && ref_cmd.cmd inside {CMD_PDX, CMD_SRX};

  assign cmd_bank = {i_cmd.bg, i_cmd.ba[BA_USED_W-1:0]};
  assign ref_bank = {ref_cmd.bg, ref_cmd.ba[BA_USED_W-1:0]};
  assign ref_all  = ref_cmd.cmd inside {CMD_PREAB, CMD_REFAB};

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
      if (i_ref_grant) begin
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
      open_r  <= open_nxt;
      block_r <= act_block;
      force_r <= bank_force;
      busy_r  <= bank_busy;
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
      assume (32'(cmd_bank) < TRAFFIC);
      assume (i_cmd.ba[BA_W-1:BA_USED_W] == '0);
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
  // Helper invariants
  // ==========================================================================
  // Facts about the unit's own state that hold in every reachable state. They
  // are proved with the properties and let the induction step start only
  // from states that the unit can reach.
  localparam int SUM_W = OWED_W + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic run;
  logic helper_ok;

  assign run = i_init_done && cfg.enable;

  always_comb begin
    helper_ok = 1'b1;
    if (!POWER && (u_refresh.state_r > 3'd3 || u_refresh.kind_r > 3'd3 || u_refresh.self_r)) begin
      helper_ok = 1'b0;
    end
    if (u_refresh.settle_r > 2'd2) begin
      helper_ok = 1'b0;
    end
    if ((u_refresh.state_r == 3'd6) != u_refresh.self_r || u_refresh.self_r != self_r
        || (u_refresh.state_r == 3'd5) != down_r) begin
      helper_ok = 1'b0;
    end
    if (u_refresh.u_ledger.run_r && !run) begin
      helper_ok = 1'b0;
    end
    if (u_refresh.u_ledger.run_r
        && (u_refresh.u_ledger.due_r < 0
            || u_refresh.u_ledger.due_r > $signed({2'b00, trefi}))) begin
      helper_ok = 1'b0;
    end
    if (u_refresh.state_r == 3'd1 && u_refresh.closing_r) begin
      helper_ok = 1'b0;
    end
    if (u_refresh.open_r != open_r) begin
      helper_ok = 1'b0;
    end
    if (cfg.mode == REF_ALL_BANK && u_refresh.state_r inside {3'd1, 3'd2}
        && !u_refresh.all_r) begin
      helper_ok = 1'b0;
    end
    if (cfg.mode != REF_ALL_BANK && u_refresh.u_ledger.run_r
        && u_refresh.u_ledger.due_r > $signed({2'b00, (trefi >> BANK_IDX_W) + 1'b1})) begin
      helper_ok = 1'b0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (b >= TRAFFIC && open_r[b]) begin
        helper_ok = 1'b0;
      end
      if (u_refresh.u_ledger.run_r && u_refresh.forced_r[b]
          && sum_t'($signed(owed[b])) < sum_t'(u_refresh.force_level) - sum_t'(1)) begin
        helper_ok = 1'b0;
      end
      if (!run && owed[b] != '0) begin
        helper_ok = 1'b0;
      end
      if (sum_t'($signed(owed[b])) < -sum_t'({1'b0, cfg.pullin_limit})) begin
        helper_ok = 1'b0;
      end
      if (cfg.mode == REF_ALL_BANK && owed[b] != owed[0]) begin
        helper_ok = 1'b0;
      end
    end
  end

  ah_reachable :
  assert property (@(posedge i_clk) !i_rst_n || !started_r || helper_ok);

  // ==========================================================================
  // Power-state covers
  // ==========================================================================
  if (POWER) begin : g_power_cover
    cp_down_exit :
    cover property (@(posedge i_clk) i_rst_n && i_ref_grant && ref_cmd.cmd == CMD_PDX);
    cp_self_exit :
    cover property (@(posedge i_clk) i_rst_n && i_ref_grant && ref_cmd.cmd == CMD_SRX);
  end

endmodule
