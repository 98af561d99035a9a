// ============================================================================
// fv_sched_refresh.sv : formal harness for the refresh holds
// ============================================================================

module fv_sched_refresh
  import evn_pkg::*;
#(
    parameter int       NUM_BANKS      = 2,
    parameter int       MODES          = 3'b111,
    parameter bit       POWER          = 1'b0,
    parameter bit       FAIR           = 1'b0,
    parameter int       GRANT_WAIT     = 2,
    parameter bit [3:0] CHECKS         = 4'b1111,
    parameter int       FORCE_BOUND    = 32,
    parameter int       FALLBACK_BOUND = 24,
    parameter int       ENTRY_BOUND    = 8,
    parameter int       EXIT_BOUND     = 8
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

  // The refresh deadline harness supplies the unit, its environment and the
  // invariants of its state. Its own runs prove those invariants, so they
  // are taken here as assumptions.
  fv_refresh #(
      .NUM_BANKS(NUM_BANKS),
      .MODES    (MODES),
      .POWER    (POWER)
  ) u_env (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_init_done (i_init_done),
      .i_rd_pending(i_rd_pending),
      .i_wr_pending(i_wr_pending),
      .i_drain     (i_drain),
      .i_queue_push(i_queue_push),
      .i_bank_busy (i_bank_busy),
      .i_cmd_valid (i_cmd_valid),
      .i_cmd       (i_cmd),
      .i_rdy_refpb (i_rdy_refpb),
      .i_rdy_refab (i_rdy_refab),
      .i_ref_grant (i_ref_grant)
  );

  fv_sched_refresh_sva #(
      .NUM_BANKS     (NUM_BANKS),
      .FORCE_BOUND   (FORCE_BOUND),
      .FALLBACK_BOUND(FALLBACK_BOUND),
      .ENTRY_BOUND   (ENTRY_BOUND),
      .EXIT_BOUND    (EXIT_BOUND),
      .COUNT_W       (6),
      .CHECKS        (CHECKS)
  ) u_check (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_pending(i_rd_pending),
      .i_wr_pending(i_wr_pending),
      .o_bank_force(u_env.bank_force),
      .i_state     (u_env.u_refresh.state_r),
      .i_kind      (u_env.u_refresh.kind_r),
      .i_all       (u_env.u_refresh.all_r),
      .i_mode      (i_cfg.mode)
  );

  // ==========================================================================
  // Arbiter fairness
  // ==========================================================================
  // The deadline harness grants only forced offers and exits within
  // GRANT_WAIT cycles. With FAIR every refresh offer is, as the arbiter
  // does when the scheduler leaves it a slot. A ready bit may drop between
  // offers, so the offered cycles of a sequence are counted whether or not
  // they run on.
  localparam logic [2:0] STATE_IDLE = 3'd0;

  logic [3:0] offer_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_wait_r <= '0;
    end else if (i_ref_grant || u_env.u_refresh.state_r == STATE_IDLE) begin
      offer_wait_r <= '0;
    end else if (u_env.ref_valid && offer_wait_r != '1) begin
      offer_wait_r <= offer_wait_r + 1'b1;
    end
  end

  always_comb begin
    if (FAIR && u_env.ref_valid && 32'(offer_wait_r) >= GRANT_WAIT - 1) begin
      assume (i_ref_grant);
    end
  end

  // The checker's record of the mode is the configuration's
  ap_mode :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_check.mode_r == i_cfg.mode && u_check.kind_mode_r == i_cfg.mode));

endmodule
