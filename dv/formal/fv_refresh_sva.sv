// ============================================================================
// fv_refresh_sva.sv : refresh deadline and forced-refresh bound checker
// ============================================================================

module fv_refresh_sva
  import evn_pkg::*;
#(
    parameter int NUM_BANKS   = 16,
    parameter int FORCE_BOUND = 512
) (
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input ref_cfg_t                                i_cfg,
    input logic        [   REFI_W-1:0]             i_trefi,
    input logic                                    i_init_done,
    input logic                                    o_ref_valid,
    input phy_cmd_t                                o_ref,
    input logic                                    o_ref_forced,
    input logic                                    i_ref_grant,
    input logic        [          1:0]             i_issue_valid,
    input phy_cmd_t    [          1:0]             i_issue,
    input logic                                    o_ev_lag,
    input logic        [NUM_BANKS-1:0][OWED_W-1:0] o_owed,
    input logic        [          2:0]             i_state,
    input logic        [          2:0]             i_kind,
    input logic        [          1:0]             i_settle,
    input logic                                    i_closing,
    input logic                                    i_all,
    input logic        [NUM_BANKS-1:0]             i_forced,
    input logic                                    i_self,
    input logic                                    i_ledger_run,
    input logic signed [   REFI_W+1:0]             i_due,
    input logic        [NUM_BANKS-1:0]             i_round,
    input logic        [NUM_BANKS-1:0]             i_next,
    input logic                                    i_self_go
);

  localparam int LEVEL_W = OWED_W + 2;
  localparam int AGE_W = $clog2(FORCE_BOUND + 1);
  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int DUE_W = REFI_W + 2;

  localparam logic [2:0] STATE_IDLE = 3'd0;
  localparam logic [2:0] STATE_CLOSE = 3'd1;
  localparam logic [2:0] STATE_ISSUE = 3'd2;
  localparam logic [2:0] STATE_LAST = 3'd6;
  localparam logic [2:0] KIND_SELF = 3'd4;
  localparam logic [2:0] KIND_LAST = 3'd5;

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [OWED_W-1:0] owed_t;
  typedef logic signed [DUE_W-1:0] due_t;

  // ==========================================================================
  // Limits
  // ==========================================================================
  ref_limits_t                 limits;
  level_t                      force_level;
  level_t                      floor_level;
  level_t                      enter_level;
  logic                        run;
  logic        [NUM_BANKS-1:0] over;
  logic        [NUM_BANKS-1:0] at_limit;

  assign run = i_init_done && i_cfg.enable;
  assign limits = ref_limits(
      i_cfg.mode, i_cfg.postpone_limit, i_cfg.pullin_limit, i_cfg.fallback_threshold
  );
  assign force_level = level_t'({1'b0, limits.postpone});
  assign floor_level = -level_t'({1'b0, limits.pullin});
  assign enter_level = level_t'({1'b0, limits.postpone}) - level_t'(2);

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      over[b]     = level_t'(owed_t'(o_owed[b])) > force_level;
      at_limit[b] = level_t'(owed_t'(o_owed[b])) >= force_level;
    end
  end

  // ==========================================================================
  // Forced age
  // ==========================================================================
  // Cycles that each bank has spent at the postpone limit without a refresh.
  logic [NUM_BANKS-1:0][AGE_W-1:0] age_r;
  logic [NUM_BANKS-1:0]            late;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!i_rst_n || !run || !at_limit[b]) begin
        age_r[b] <= '0;
      end else if (int'(age_r[b]) < FORCE_BOUND) begin
        age_r[b] <= age_r[b] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      late[b] = int'(age_r[b]) >= FORCE_BOUND && run && at_limit[b];
    end
  end

  // ==========================================================================
  // Self-refresh exit
  // ==========================================================================
  // From a granted SRX until the next granted REFAB no activate is issued,
  // no other refresh or power command is granted, and the wait is bounded.
  logic             exit_pending_r;
  logic [AGE_W-1:0] exit_age_r;
  logic             exit_grant;
  logic             exit_paid;
  logic             act_issued;
  logic             exit_ok;

  assign exit_grant = i_ref_grant && o_ref.cmd == CMD_SRX;
  assign exit_paid  = i_ref_grant && o_ref.cmd == CMD_REFAB;

  always_comb begin
    act_issued = 1'b0;
    for (int s = 0; s < 2; s++) begin
      if (i_issue_valid[s] && i_issue[s].cmd == CMD_ACT) begin
        act_issued = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !run) begin
      exit_pending_r <= 1'b0;
      exit_age_r     <= '0;
    end else begin
      exit_pending_r <= exit_grant || (exit_pending_r && !exit_paid);
      if (exit_pending_r && !exit_paid && int'(exit_age_r) < FORCE_BOUND) begin
        exit_age_r <= exit_age_r + 1'b1;
      end else if (!exit_pending_r || exit_paid) begin
        exit_age_r <= '0;
      end
    end
  end

  always_comb begin
    exit_ok = 1'b1;
    if (exit_pending_r) begin
      if (act_issued || int'(exit_age_r) >= FORCE_BOUND) begin
        exit_ok = 1'b0;
      end
      if (i_ref_grant && !(o_ref.cmd inside {CMD_PREAB, CMD_REFAB})) begin
        exit_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Steady configuration
  // ==========================================================================
  // The state invariants hold from a ledger start for as long as the mode,
  // the limits and tREFI stay as they were at the start. A change while
  // refresh runs leaves them unchecked until the next start.
  logic                  run_r;
  logic                  steady_r;
  logic                  same;
  logic                  steady;
  ref_cfg_t              cfg_r;
  logic     [REFI_W-1:0] trefi_r;

  assign same = i_cfg.mode == cfg_r.mode && i_cfg.postpone_limit == cfg_r.postpone_limit
                && i_cfg.pullin_limit == cfg_r.pullin_limit && i_trefi == trefi_r;

  always_ff @(posedge i_clk) begin
    cfg_r   <= i_cfg;
    trefi_r <= i_trefi;
    if (!i_rst_n) begin
      run_r    <= 1'b0;
      steady_r <= 1'b0;
    end else begin
      run_r    <= run;
      steady_r <= run && (!run_r || (steady_r && same));
    end
  end

  assign steady = steady_r && run && same;

  // ==========================================================================
  // State invariants
  // ==========================================================================
  logic encoding_ok;
  logic timer_ok;
  logic sequence_ok;
  logic ledger_ok;
  logic idle_ok;

  always_comb begin
    encoding_ok = i_state <= STATE_LAST && i_kind <= KIND_LAST && i_settle <= 2'd2
                  && !(i_state == STATE_CLOSE && i_closing);

    timer_ok = i_ledger_run && i_due >= 0 && i_due <= due_t'(i_trefi);
    if (i_cfg.mode != REF_ALL_BANK && i_due > due_t'(i_trefi >> BANK_IDX_W) + due_t'(1)) begin
      timer_ok = 1'b0;
    end

    sequence_ok = !(i_cfg.mode == REF_ALL_BANK && i_state inside {STATE_CLOSE, STATE_ISSUE}
                    && !i_all);

    ledger_ok = 1'b1;
    idle_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_forced[b] && level_t'(owed_t'(o_owed[b])) < force_level - level_t'(1)) begin
        ledger_ok = 1'b0;
      end
      if (level_t'(owed_t'(o_owed[b])) < floor_level) begin
        ledger_ok = 1'b0;
      end
      if (i_cfg.mode == REF_ALL_BANK && o_owed[b] != o_owed[0]) begin
        ledger_ok = 1'b0;
      end
      if (i_self && level_t'(owed_t'(o_owed[b])) > enter_level) begin
        ledger_ok = 1'b0;
      end
      if (o_owed[b] != '0) begin
        idle_ok = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Round-robin order
  // ==========================================================================
  // The order (one-hot) stands still at an idle manager only at the next bank
  // to accrue and only while no bank owes. The check leaves out the cycles in
  // which something ranks ahead of the order or may just have changed the
  // ledger: a forced bank in this or the last cycle, the exit refresh, a
  // self-refresh request and an accrual in this or the last cycle.
  logic [NUM_BANKS-1:0] round_r;
  logic [NUM_BANKS-1:0] next_r;
  logic [NUM_BANKS-1:0] forced_r;
  logic                 wait_r;
  logic                 owed_now;
  logic                 quiet;
  logic                 round_ok;

  always_comb begin
    owed_now = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (level_t'(owed_t'(o_owed[b])) >= level_t'(1)) begin
        owed_now = 1'b1;
      end
    end
  end

  assign quiet = steady && i_cfg.mode == REF_ROUND && i_state == STATE_IDLE && !exit_pending_r
                 && !i_self_go && i_forced == '0 && forced_r == '0 && i_next == next_r;

  always_ff @(posedge i_clk) begin
    round_r  <= i_round;
    next_r   <= i_next;
    forced_r <= i_forced;
    if (!i_rst_n) begin
      wait_r <= 1'b0;
    end else begin
      wait_r <= quiet && (owed_now || (i_next & i_round) == '0);
    end
  end

  assign round_ok = !(wait_r && i_state == STATE_IDLE && i_round == round_r && i_next == next_r);

  // ==========================================================================
  // Round-robin sequences
  // ==========================================================================
  // Round-robin mode has no fallback, so its only all-bank sequences are the
  // exit refresh and self-refresh entry.
  logic round_all_ok;

  assign round_all_ok = !(i_cfg.mode == REF_ROUND && i_state inside {STATE_CLOSE, STATE_ISSUE}
                          && i_all && !exit_pending_r && i_kind != KIND_SELF);

  // ==========================================================================
  // Covers
  // ==========================================================================
  logic forced_refpb;
  logic forced_refab;
  logic limit_reached;

  assign forced_refpb  = i_ref_grant && o_ref_forced && o_ref.cmd == CMD_REFPB;
  assign forced_refab  = i_ref_grant && o_ref_forced && o_ref.cmd == CMD_REFAB;
  assign limit_reached = run && (at_limit != '0) && limits.postpone != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FORMAL
  ap_owed_limit :
  assert property (@(posedge i_clk) !i_rst_n || !run || over == '0);
  ap_no_lag :
  assert property (@(posedge i_clk) !i_rst_n || !o_ev_lag);
  ap_forced_bound :
  assert property (@(posedge i_clk) !i_rst_n || late == '0);
  ap_encoding :
  assert property (@(posedge i_clk) !i_rst_n || encoding_ok);
  ap_timer :
  assert property (@(posedge i_clk) !i_rst_n || !steady || timer_ok);
  ap_sequence :
  assert property (@(posedge i_clk) !i_rst_n || !steady || sequence_ok);
  ap_ledger :
  assert property (@(posedge i_clk) !i_rst_n || !steady || ledger_ok);
  ap_idle :
  assert property (@(posedge i_clk) !i_rst_n || run || run_r || idle_ok);
  ap_exit :
  assert property (@(posedge i_clk) !i_rst_n || !run || exit_ok);
  ap_round :
  assert property (@(posedge i_clk) !i_rst_n || round_ok);
  ap_round_all :
  assert property (@(posedge i_clk) !i_rst_n || !steady || round_all_ok);

  cp_forced_refpb :
  cover property (@(posedge i_clk) i_rst_n && forced_refpb);
  cp_forced_refab :
  cover property (@(posedge i_clk) i_rst_n && forced_refab);
  cp_limit :
  cover property (@(posedge i_clk) i_rst_n && limit_reached);
`else
  // the owed count never passes the postpone limit
  a_owed_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run |-> over == '0);
  a_no_lag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ev_lag);

  // a bank at the limit is refreshed within FORCE_BOUND cycles
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bound
    a_forced_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run && at_limit[b] [* FORCE_BOUND] |=> !(run && at_limit[b]));
  end

  // state invariants of the proofs
  a_encoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) encoding_ok);
  a_timer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steady |-> timer_ok);
  a_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steady |-> sequence_ok);
  a_ledger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steady |-> ledger_ok);
  a_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run && !run_r |-> idle_ok);

  // after SRX one REFAB comes first, ahead of any activate, within the bound
  a_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run |-> exit_ok);

  // the round-robin order waits only at the next bank to accrue, none owing
  a_round :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) round_ok);

  // round-robin mode runs no all-bank sequence but the exit refresh and SRE
  a_round_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) steady |-> round_all_ok);

  c_forced_refpb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) forced_refpb);
  c_forced_refab :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) forced_refab);
  c_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) limit_reached);
`endif

endmodule
