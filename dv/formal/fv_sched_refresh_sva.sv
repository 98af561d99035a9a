// ============================================================================
// fv_sched_refresh_sva.sv : refresh holds on the scheduler
// ============================================================================

module fv_sched_refresh_sva
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    parameter int FORCE_BOUND = 512,
    parameter int FALLBACK_BOUND = 512,
    parameter int ENTRY_BOUND = 64,
    parameter int EXIT_BOUND = 64,
    parameter int COUNT_W = 10,
    parameter bit [3:0] CHECKS = 4'b1111
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic      [NUM_BANKS-1:0] i_rd_pending,
    input logic      [NUM_BANKS-1:0] i_wr_pending,
    input logic      [NUM_BANKS-1:0] o_bank_force,
    input logic      [          2:0] i_state,
    input logic      [          2:0] i_kind,
    input logic                      i_all,
    input ref_mode_e                 i_mode
);

  // Sequencer states and kinds, as the manager encodes them
  localparam logic [2:0] CLOSE = 3'd1;
  localparam logic [2:0] ISSUE = 3'd2;
  localparam logic [2:0] PD_ENTRY = 3'd4;
  localparam logic [2:0] PD = 3'd5;
  localparam logic [2:0] FORCED = 3'd2;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic count_t bump(input logic on, input count_t value);
    return on ? value + count_t'(value != '1) : '0;
  endfunction

  // ==========================================================================
  // Run lengths
  // ==========================================================================
  // Each count is the number of cycles a hold has been in force without a
  // break. The fallback is an all-bank forced sequence from CLOSE through
  // ISSUE.
  count_t [NUM_BANKS-1:0] force_r;
  count_t                 fallback_r;
  count_t                 entry_r;
  count_t                 exit_r;
  logic                   fallback;
  logic                   work;

  assign fallback = (i_state inside {CLOSE, ISSUE}) && i_all && i_kind == FORCED;
  assign work     = |(i_rd_pending | i_wr_pending);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_r    <= '0;
      fallback_r <= '0;
      entry_r    <= '0;
      exit_r     <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        force_r[b] <= bump(o_bank_force[b], force_r[b]);
      end
      fallback_r <= bump(fallback, fallback_r);
      entry_r    <= bump(i_state == PD_ENTRY, entry_r);
      exit_r     <= bump(i_state == PD && work, exit_r);
    end
  end

  logic force_ok;
  logic fallback_ok;
  logic entry_ok;
  logic exit_ok;

  always_comb begin
    force_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      force_ok &= 32'(force_r[b]) <= FORCE_BOUND;
    end
    fallback_ok = 32'(fallback_r) <= FALLBACK_BOUND;
    entry_ok    = 32'(entry_r) <= ENTRY_BOUND;
    exit_ok     = 32'(exit_r) <= EXIT_BOUND;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  // ==========================================================================
  // Sequence kinds
  // ==========================================================================
  // Round-robin sequences run only in round-robin mode, and outside all-bank
  // mode an all-bank sequence is a fallback, an exit refresh or a
  // self-refresh entry. The kind is chosen in the cycle a sequence leaves
  // IDLE and is kept through the power states, so it is checked against the
  // mode of that cycle.
  localparam logic [2:0] IDLE = 3'd0;
  localparam logic [2:0] ROUND = 3'd3;
  localparam logic [2:0] SELF = 3'd4;

  logic      [2:0] state_r;
  ref_mode_e       mode_r;
  ref_mode_e       kind_mode_r;
  ref_mode_e       kind_mode;
  logic            kind_ok;

  assign kind_mode = (state_r == IDLE && i_state == CLOSE) ? mode_r : kind_mode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= IDLE;
      mode_r      <= i_mode;
      kind_mode_r <= i_mode;
    end else begin
      state_r     <= i_state;
      mode_r      <= i_mode;
      kind_mode_r <= kind_mode;
    end
  end

  always_comb begin
    kind_ok = 1'b1;
    if (i_kind == ROUND) begin
      kind_ok &= (kind_mode == REF_ROUND) && !i_all;
    end
    if (i_all && kind_mode != REF_ALL_BANK) begin
      kind_ok &= i_kind inside {FORCED, SELF};
    end
  end

`ifdef FORMAL
  // CHECKS picks the properties of one run
  ap_kind :
  assert property (@(posedge i_clk) !i_rst_n || kind_ok);
  if (CHECKS[0]) begin : g_force
    ap_force_time :
    assert property (@(posedge i_clk) !i_rst_n || force_ok);
  end
  if (CHECKS[1]) begin : g_fallback
    ap_fallback_time :
    assert property (@(posedge i_clk) !i_rst_n || fallback_ok);
  end
  if (CHECKS[2]) begin : g_entry
    ap_entry_time :
    assert property (@(posedge i_clk) !i_rst_n || entry_ok);
  end
  if (CHECKS[3]) begin : g_exit
    ap_exit_time :
    assert property (@(posedge i_clk) !i_rst_n || exit_ok);
  end
`else
  // a bank is forced, so withheld from new pieces, for bounded runs only
  a_force_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) force_ok);

  // the all-bank fallback ends in bounded time
  a_fallback_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fallback_ok);

  // power-down entry ends in bounded time, and so does power-down with work
  a_entry_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_ok);
  a_exit_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_ok);
`endif

endmodule
