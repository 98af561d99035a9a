// ============================================================================
// evn_cmdarb_rank.sv : rank timers of the command arbiter
// ============================================================================

module evn_cmdarb_rank
  import evn_pkg::*;
#(
    parameter int CNT_W     = TIMER_W + 1,
    parameter int CMD_KINDS = 1 << $bits(cmd_e)
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic [1:0][TIMING_COUNT-1:0][CNT_W-1:0] i_span,
    input  logic [1:0][TIMING_COUNT-1:0][      1:0] i_span_ok,
    input  logic [1:0][   CMD_KINDS-1:0]            i_issue_kind,
    input  logic                                    i_withdrawn,
    output logic [1:0]                              o_rrd_reach,
    output logic [1:0]                              o_pbr_reach,
    output logic [1:0]                              o_pb_end_reach,
    output logic [1:0]                              o_any_reach,
    output logic [1:0]                              o_pwr_reach,
    output logic [1:0]                              o_faw_reach,
    output logic                                    o_faw_pair_reach,
    output logic                                    o_active,
    output logic                                    o_down,
    output logic                                    o_self
);

  localparam int FAW_ACTS = 4;

  typedef logic [CNT_W-1:0] cnt_t;

  typedef enum logic [1:0] {
    PWR_ACTIVE = 2'd0,
    PWR_DOWN   = 2'd1,
    PWR_SELF   = 2'd2
  } pwr_e;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic cnt_t step(input cnt_t value);
    return (value > cnt_t'(2)) ? value - cnt_t'(2) : '0;
  endfunction

  function automatic cnt_t maxc(input cnt_t a, input cnt_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [1:0] stepped_reach(input cnt_t value);
    return {value <= cnt_t'(3), value <= cnt_t'(2)};
  endfunction

  // ==========================================================================
  // Issued slots
  // ==========================================================================
  logic [1:0] slot_activate;
  logic [1:0] slot_refpb;
  logic [1:0] slot_refab;
  logic [1:0] slot_sre;
  logic [1:0] slot_srx;
  logic [1:0] slot_pde;
  logic [1:0] slot_pdx;
  logic [1:0] slot_mrw;
  logic [1:0] slot_reset;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_refpb[s]    = i_issue_kind[s][CMD_REFPB];
      slot_refab[s]    = i_issue_kind[s][CMD_REFAB];
      slot_sre[s]      = i_issue_kind[s][CMD_SRE];
      slot_srx[s]      = i_issue_kind[s][CMD_SRX];
      slot_pde[s]      = i_issue_kind[s][CMD_PDE];
      slot_pdx[s]      = i_issue_kind[s][CMD_PDX];
      slot_mrw[s]      = i_issue_kind[s][CMD_MRW];
      slot_reset[s]    = i_issue_kind[s][CMD_RESET];
      slot_activate[s] = i_issue_kind[s][CMD_ACT] || slot_refpb[s];
    end
  end

  // ==========================================================================
  // Rank timers
  // ==========================================================================
  cnt_t                rrd_wait_r;
  cnt_t                rrd_wait_nxt;
  cnt_t                pbr_wait_r;
  cnt_t                pbr_wait_nxt;
  cnt_t                pb_end_r;
  cnt_t                pb_end_nxt;
  cnt_t                any_wait_r;
  cnt_t                any_wait_nxt;
  cnt_t                pwr_wait_r;
  cnt_t                pwr_wait_nxt;
  cnt_t                pwr_wait_now;
  pwr_e                pwr_r;
  pwr_e                pwr_now;
  pwr_e                pwr_nxt;
  cnt_t [FAW_ACTS-1:0] faw_step_r;
  logic [         1:0] faw_act_r;
  cnt_t [FAW_ACTS-1:0] faw_now;

  // A withdrawn entry of the last cycle is taken back here
  assign pwr_now      = i_withdrawn ? PWR_ACTIVE : pwr_r;
  assign pwr_wait_now = i_withdrawn ? '0 : pwr_wait_r;

  always_comb begin
    rrd_wait_nxt = step(rrd_wait_r);
    pbr_wait_nxt = step(pbr_wait_r);
    pb_end_nxt   = step(pb_end_r);
    any_wait_nxt = step(any_wait_r);
    pwr_wait_nxt = step(pwr_wait_now);
    pwr_nxt      = pwr_now;

    for (int s = 0; s < 2; s++) begin
      if (slot_activate[s]) begin
        rrd_wait_nxt = maxc(step(rrd_wait_r), i_span[s][T_RRD]);
      end
      if (slot_refpb[s]) begin
        pbr_wait_nxt = maxc(step(pbr_wait_r), i_span[s][T_PBR2PBR]);
        pb_end_nxt   = maxc(step(pb_end_r), i_span[s][T_RFCPB]);
      end
      if (slot_refab[s]) begin
        any_wait_nxt = maxc(step(any_wait_r), i_span[s][T_RFCAB]);
      end
      if (slot_pdx[s]) begin
        any_wait_nxt = maxc(step(any_wait_r), i_span[s][T_XP]);
        pwr_nxt      = PWR_ACTIVE;
      end
      if (slot_srx[s]) begin
        any_wait_nxt = maxc(step(any_wait_r), i_span[s][T_XSR]);
        pwr_nxt      = PWR_ACTIVE;
      end
      if (slot_mrw[s]) begin
        any_wait_nxt = maxc(step(any_wait_r), i_span[s][T_MRW]);
      end
      if (slot_pde[s]) begin
        pwr_wait_nxt = maxc(step(pwr_wait_now), i_span[s][T_CKE]);
        pwr_nxt      = PWR_DOWN;
      end
      if (slot_sre[s]) begin
        pwr_wait_nxt = maxc(step(pwr_wait_now), i_span[s][T_SR]);
        pwr_nxt      = PWR_SELF;
      end
      if (slot_reset[s]) begin
        pwr_nxt = PWR_ACTIVE;
      end
    end
  end

  // Four-activate window, oldest first. Last cycle's activates are shifted in
  // here from their registered slots, so the grant only reaches two flops.
  always_comb begin
    faw_now = faw_step_r;
    if (faw_act_r[0] && faw_act_r[1]) begin
      faw_now[0] = faw_step_r[2];
      faw_now[1] = faw_step_r[3];
      faw_now[2] = i_span[0][T_FAW];
      faw_now[3] = i_span[1][T_FAW];
    end else if (faw_act_r[0] || faw_act_r[1]) begin
      for (int i = 0; i < FAW_ACTS - 1; i++) begin
        faw_now[i] = faw_step_r[i+1];
      end
      faw_now[FAW_ACTS-1] = faw_act_r[1] ? i_span[1][T_FAW] : i_span[0][T_FAW];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rrd_wait_r <= '0;
      pbr_wait_r <= '0;
      pb_end_r   <= '0;
      any_wait_r <= '0;
      pwr_wait_r <= '0;
      pwr_r      <= PWR_ACTIVE;
      faw_step_r <= '0;
      faw_act_r  <= '0;
    end else begin
      rrd_wait_r <= rrd_wait_nxt;
      pbr_wait_r <= pbr_wait_nxt;
      pb_end_r   <= pb_end_nxt;
      any_wait_r <= any_wait_nxt;
      pwr_wait_r <= pwr_wait_nxt;
      pwr_r      <= pwr_nxt;
      for (int i = 0; i < FAW_ACTS; i++) begin
        faw_step_r[i] <= step(faw_now[i]);
      end
      faw_act_r <= slot_activate;
    end
  end

  // ==========================================================================
  // Reach for the next cycle
  // ==========================================================================
  logic [FAW_ACTS-1:0][1:0] faw_slot;

  always_comb begin
    o_rrd_reach    = stepped_reach(rrd_wait_r);
    o_pbr_reach    = stepped_reach(pbr_wait_r);
    o_pb_end_reach = stepped_reach(pb_end_r);
    o_any_reach    = stepped_reach(any_wait_r);
    o_pwr_reach    = stepped_reach(pwr_wait_now);
    for (int s = 0; s < 2; s++) begin
      if (slot_activate[s]) begin
        o_rrd_reach &= i_span_ok[s][T_RRD];
      end
      if (slot_refpb[s]) begin
        o_pbr_reach &= i_span_ok[s][T_PBR2PBR];
        o_pb_end_reach &= i_span_ok[s][T_RFCPB];
      end
      if (slot_refab[s]) begin
        o_any_reach &= i_span_ok[s][T_RFCAB];
      end
      if (slot_pdx[s]) begin
        o_any_reach &= i_span_ok[s][T_XP];
      end
      if (slot_srx[s]) begin
        o_any_reach &= i_span_ok[s][T_XSR];
      end
      if (slot_mrw[s]) begin
        o_any_reach &= i_span_ok[s][T_MRW];
      end
      if (slot_pde[s]) begin
        o_pwr_reach &= i_span_ok[s][T_CKE];
      end
      if (slot_sre[s]) begin
        o_pwr_reach &= i_span_ok[s][T_SR];
      end
    end

    // Four-activate window after this cycle's activates
    for (int i = 0; i < FAW_ACTS; i++) begin
      faw_slot[i] = stepped_reach(faw_now[i]);
    end
    if (slot_activate[0] && slot_activate[1]) begin
      o_faw_reach      = faw_slot[2];
      o_faw_pair_reach = faw_slot[3][1];
    end else if (slot_activate[0] || slot_activate[1]) begin
      o_faw_reach      = faw_slot[1];
      o_faw_pair_reach = faw_slot[2][1];
    end else begin
      o_faw_reach      = faw_slot[0];
      o_faw_pair_reach = faw_slot[1][1];
    end
  end

  assign o_active = (pwr_nxt == PWR_ACTIVE);
  assign o_down   = (pwr_nxt == PWR_DOWN);
  assign o_self   = (pwr_nxt == PWR_SELF);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // one power state at a time
  a_power_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pwr_r inside {PWR_ACTIVE, PWR_DOWN, PWR_SELF});

  // only an entry taken in the cycle before is withdrawn
  logic entry_taken_r;

  always_ff @(posedge i_clk) begin
    entry_taken_r <= |(slot_pde | slot_sre);
  end

  a_withdrawn_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_withdrawn |-> entry_taken_r && pwr_r != PWR_ACTIVE);
`endif

endmodule
