// ============================================================================
// fv_refresh_sva.sv : refresh deadline and forced-refresh bound checker
// ============================================================================

module fv_refresh_sva
  import evn_pkg::*;
#(
    parameter int NUM_BANKS   = 16,
    parameter int FORCE_BOUND = 512
) (
    input logic                            i_clk,
    input logic                            i_rst_n,
    input ref_cfg_t                        i_cfg,
    input logic                            i_init_done,
    input logic                            o_ref_valid,
    input phy_cmd_t                        o_ref,
    input logic                            o_ref_forced,
    input logic                            i_ref_grant,
    input logic                            o_ev_lag,
    input logic     [NUM_BANKS-1:0][OWED_W-1:0] o_owed
);

  localparam int LEVEL_W = OWED_W + 2;
  localparam int AGE_W = $clog2(FORCE_BOUND + 1);

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef logic signed [OWED_W-1:0] owed_t;

  // ==========================================================================
  // Limits
  // ==========================================================================
  // A postpone limit of zero still lets one refresh be owed before it is
  // forced, as in the ledger.
  level_t               force_level;
  logic                 run;
  logic [NUM_BANKS-1:0] over;
  logic [NUM_BANKS-1:0] at_limit;

  assign run         = i_init_done && i_cfg.enable;
  assign force_level = (i_cfg.postpone_limit == '0) ? level_t'(1)
                       : level_t'({1'b0, i_cfg.postpone_limit});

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
  // Covers
  // ==========================================================================
  logic forced_refpb;
  logic forced_refab;
  logic limit_reached;

  assign forced_refpb  = i_ref_grant && o_ref_forced && o_ref.cmd == CMD_REFPB;
  assign forced_refab  = i_ref_grant && o_ref_forced && o_ref.cmd == CMD_REFAB;
  assign limit_reached = run && (at_limit != '0) && i_cfg.postpone_limit != '0;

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

  c_forced_refpb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) forced_refpb);
  c_forced_refab :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) forced_refab);
  c_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) limit_reached);
`endif

endmodule
