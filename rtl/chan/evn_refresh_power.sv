// ============================================================================
// evn_refresh_power.sv : power-down and self-refresh entry and exit conditions
// ============================================================================

module evn_refresh_power
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic        [  LIMIT_W-1:0]             i_postpone,
    input  logic        [  LIMIT_W-1:0]             i_pullin,
    input  logic        [         15:0]             i_pd_idle,
    input  logic        [         15:0]             i_sr_idle,
    input  logic                                    i_sr_request,
    input  logic                                    i_run,
    input  logic                                    i_seq_done,
    input  logic                                    i_mode_all,
    input  logic                                    i_work,
    input  logic                                    i_push,
    input  logic                                    i_forced_none,
    input  logic signed [NUM_BANKS-1:0][OWED_W-1:0] i_owed,
    input  logic        [NUM_BANKS-1:0]             i_behind,
    output logic        [NUM_BANKS-1:0]             o_high,
    output logic                                    o_self_ok,
    output logic                                    o_power_exit,
    output logic                                    o_self_req,
    output logic                                    o_request,
    output logic                                    o_self_go,
    output logic                                    o_want_down
);

  localparam int LEVEL_W = OWED_W + 2;
  localparam int IDLE_W = 16;

  typedef logic signed [LEVEL_W-1:0] level_t;

  // ==========================================================================
  // Entry and exit levels, registered
  // ==========================================================================
  level_t exit_level;
  level_t enter_level;
  logic   power_ok_r;

  assign exit_level  = level_t'({1'b0, i_postpone}) - level_t'(1);
  assign enter_level = level_t'({1'b0, i_postpone}) - level_t'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_high       <= '0;
      power_ok_r   <= 1'b0;
      o_self_ok    <= 1'b0;
      o_power_exit <= 1'b0;
    end else begin
      logic all_low;
      logic self_low;
      logic any_high;
      all_low  = 1'b1;
      self_low = 1'b1;
      any_high = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic at_entry;
        logic over_entry;
        at_entry   = level_t'($signed(i_owed[b])) >= enter_level;
        over_entry = level_t'($signed(i_owed[b])) > enter_level;
        o_high[b] <= i_run && (i_behind[b] ? at_entry : over_entry);
        all_low  = all_low && !over_entry;
        self_low = self_low && !(i_behind[b] ? at_entry : over_entry);
        any_high = any_high || (level_t'($signed(i_owed[b])) >= exit_level);
      end
      power_ok_r   <= i_run && all_low && i_forced_none;
      o_self_ok    <= i_run && self_low && i_forced_none;
      o_power_exit <= any_high;
    end
  end

  // ==========================================================================
  // Idle time and self-refresh request
  // ==========================================================================
  logic [IDLE_W-1:0] idle_r;
  logic              self_req;
  logic              self_reach;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
    end else if (i_work || i_push || !i_run) begin
      idle_r <= '0;
    end else if (idle_r != '1) begin
      idle_r <= idle_r + IDLE_W'(1);
    end
  end

  // Entry needs every bank at or below the postpone limit less two, and a
  // bank behind its accrual one lower, which the pull-in floor rules out when
  // the two limits add up to less than two, or three in per-bank modes. Such
  // a request is not served, so it must not hold refreshes back.
  assign self_req = i_sr_request || ((i_sr_idle != '0) && (idle_r >= i_sr_idle));
  assign self_reach = ({1'b0, i_postpone} + {1'b0, i_pullin})
                      >= (i_mode_all ? (LIMIT_W + 1)'(2) : (LIMIT_W + 1)'(3));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_self_req <= 1'b0;
      o_request  <= 1'b0;
      o_self_go  <= 1'b0;
    end else begin
      o_self_req <= self_req;
      o_request  <= i_sr_request;
      o_self_go  <= self_req && self_reach && i_seq_done;
    end
  end

  // Refresh runs in the waits of the init sequence, where no power command
  // can be issued. Both requests are held off until the sequence ends, so
  // that neither withholds a due refresh nor leaves an entry pending there.
  assign o_want_down = power_ok_r && !o_self_go && i_seq_done
                       && (i_pd_idle != '0) && (idle_r >= i_pd_idle);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // a request is served only where the limits leave room for it
  a_self_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_self_go |-> $past(self_reach));

  // work pushed into the queues restarts the idle time at once, so no entry
  // is started in the next cycle
  a_push_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |=> !o_want_down);
`endif

endmodule
