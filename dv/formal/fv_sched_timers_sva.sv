// ============================================================================
// fv_sched_timers_sva.sv : ready-bit bounds of the command timers
// ============================================================================

module fv_sched_timers_sva
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    parameter int SINCE_W   = 10,
    parameter int SLACK     = 0
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input timing_table_t                                i_timing,
    input logic          [          1:0]                i_issue_valid,
    input phy_cmd_t      [          1:0]                i_issue,
    input logic                                         i_withdrawn,
    input logic          [          1:0][NUM_BANKS-1:0] o_legal_act,
    input logic          [          1:0][NUM_BANKS-1:0] o_legal_pre,
    input logic          [          1:0][NUM_BANKS-1:0] o_legal_rd,
    input logic          [          1:0][NUM_BANKS-1:0] o_legal_wr,
    input logic          [NUM_BANKS-1:0]                o_open
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = BANK_IDX_W - BG_W;

  typedef logic [SINCE_W-1:0] since_t;

  function automatic int tck(input timing_table_t timing, input timing_e p);
    return 32'(timing[p][TIMER_W-1:0]);
  endfunction

  function automatic int max2(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // Cycles after the one that follows the cause. A span counts device
  // clocks from the command's slot, and the ready bit is slot 1 legality.
  function automatic int cycles(input int span);
    return ((span > 0) ? (span - 1) >> 1 : 0) + SLACK;
  endfunction

  // ==========================================================================
  // Bounds from the timing table
  // ==========================================================================
  // Bank commands and rank-wide commands (all-bank, power, MRW) have bounds
  // of their own, so a long rank span does not loosen the bank bounds.
  int rank_span;
  int rank_act_span;
  int act_span;
  int pre_span;
  int rd_span;
  int wr_span;
  int rank_bound;
  int rank_act_bound;
  int act_bound;
  int pre_bound;
  int rd_bound;
  int wr_bound;

  always_comb begin
    rank_span = max2(
      max2(
        tck(i_timing, T_RFCAB), tck(i_timing, T_XP)
      ),
      max2(
        tck(i_timing, T_XSR), tck(i_timing, T_MRW))
    );
    rank_act_span = max2(rank_span, tck(i_timing, T_RPAB));
    pre_span = max2(tck(i_timing, T_RAS), max2(tck(i_timing, T_RTP), tck(i_timing, T_WR)));
    act_span = max2(tck(i_timing, T_RC), pre_span + tck(i_timing, T_RP));
    act_span = max2(act_span, max2(tck(i_timing, T_RRD), tck(i_timing, T_FAW)));
    act_span = max2(act_span, tck(i_timing, T_RFCPB));
    rd_span = max2(tck(i_timing, T_RCD), max2(tck(i_timing, T_CCD_L), tck(i_timing, T_CCD_S)));
    wr_span = max2(rd_span, tck(i_timing, T_RTW));
    rd_span = max2(rd_span, max2(tck(i_timing, T_WTR_L), tck(i_timing, T_WTR_S)));
    rank_bound = cycles(rank_span);
    rank_act_bound = cycles(rank_act_span);
    act_bound = cycles(act_span);
    pre_bound = cycles(pre_span);
    rd_bound = cycles(rd_span);
    wr_bound = cycles(wr_span);
  end

  // ==========================================================================
  // Commands that set each timer
  // ==========================================================================
  logic          [NUM_BANKS-1:0] act_cause;
  logic          [NUM_BANKS-1:0] pre_cause;
  logic          [NUM_BANKS-1:0] col_cause;
  logic                          rank_cause;
  logic                          sleep_nxt;
  logic                          sleep_r;
  timing_table_t                 timing_r;

  // The bounds follow the timing table, and the timers take a written value
  // a cycle later, so a write restarts every count like a rank-wide command.
  always_ff @(posedge i_clk) begin
    timing_r <= i_timing;
  end

  always_comb begin
    act_cause  = '0;
    pre_cause  = '0;
    col_cause  = '0;
    rank_cause = (i_timing != timing_r);
    // a withdrawn entry never reached the device
    sleep_nxt  = sleep_r && !i_withdrawn;
    for (int s = 0; s < 2; s++) begin
      if (i_issue_valid[s]) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          logic same;
          same = ({i_issue[s].bg, i_issue[s].ba[BA_USED_W-1:0]} == BANK_IDX_W'(b));
          unique case (i_issue[s].cmd)
            CMD_ACT: begin
              act_cause[b] = 1'b1;
              pre_cause[b] |= same;
              col_cause[b] |= same;
            end
            CMD_REFPB: act_cause[b] = 1'b1;
            CMD_PRE:   act_cause[b] |= same;
            CMD_RD, CMD_WR: begin
              col_cause[b] = 1'b1;
              pre_cause[b] |= same;
              act_cause[b] |= same && i_issue[s].ap;
            end
            default: begin
            end
          endcase
        end
        if (!(i_issue[s].cmd inside {CMD_ACT, CMD_PRE, CMD_RD, CMD_WR, CMD_REFPB})) begin
          rank_cause = 1'b1;
        end
        if (i_issue[s].cmd inside {CMD_PDE, CMD_SRE}) begin
          sleep_nxt = 1'b1;
        end
        if (i_issue[s].cmd inside {CMD_PDX, CMD_SRX, CMD_RESET}) begin
          sleep_nxt = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Cycles since the last cause
  // ==========================================================================
  since_t [NUM_BANKS-1:0] act_since_r;
  since_t [NUM_BANKS-1:0] pre_since_r;
  since_t [NUM_BANKS-1:0] col_since_r;
  logic   [NUM_BANKS-1:0] act_cause_r;
  logic   [NUM_BANKS-1:0] pre_cause_r;
  logic   [NUM_BANKS-1:0] col_cause_r;
  logic   [NUM_BANKS-1:0] act_r;
  logic   [NUM_BANKS-1:0] pre_r;
  logic   [NUM_BANKS-1:0] rd_r;
  logic   [NUM_BANKS-1:0] wr_r;
  since_t                 rank_since_r;
  logic                   rank_cause_r;
  logic                   live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_since_r  <= '0;
      pre_since_r  <= '0;
      col_since_r  <= '0;
      act_cause_r  <= '1;
      pre_cause_r  <= '1;
      col_cause_r  <= '1;
      act_r        <= '0;
      pre_r        <= '0;
      rd_r         <= '0;
      wr_r         <= '0;
      sleep_r      <= 1'b0;
      live_r       <= 1'b0;
      rank_since_r <= '0;
      rank_cause_r <= 1'b1;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_since_r[b] <= act_cause[b] ? '0 : act_since_r[b] + since_t'(act_since_r[b] != '1);
        pre_since_r[b] <= pre_cause[b] ? '0 : pre_since_r[b] + since_t'(pre_since_r[b] != '1);
        col_since_r[b] <= col_cause[b] ? '0 : col_since_r[b] + since_t'(col_since_r[b] != '1);
      end
      act_cause_r  <= act_cause;
      pre_cause_r  <= pre_cause;
      col_cause_r  <= col_cause;
      act_r        <= o_legal_act[1];
      pre_r        <= o_legal_pre[1];
      rd_r         <= o_legal_rd[1];
      wr_r         <= o_legal_wr[1];
      sleep_r      <= sleep_nxt;
      live_r       <= 1'b1;
      rank_since_r <= rank_cause ? '0 : rank_since_r + since_t'(rank_since_r != '1);
      rank_cause_r <= rank_cause;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  // While the bank state allows a command, its ready bit (slot 1 legality)
  // is set within its bound of the last bank cause and the last rank-wide
  // command, and falls only after one of them. The first cycle after reset is
  // left out, because the channel's registered timing table is still zero.
  logic [NUM_BANKS-1:0] act_late;
  logic [NUM_BANKS-1:0] pre_late;
  logic [NUM_BANKS-1:0] rd_late;
  logic [NUM_BANKS-1:0] wr_late;
  logic [NUM_BANKS-1:0] drop_bad;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_late[b] = live_r && !sleep_r && !o_open[b] && 32'(act_since_r[b]) >= act_bound
                    && 32'(rank_since_r) >= rank_act_bound && !o_legal_act[1][b];
      pre_late[b] = live_r && !sleep_r && o_open[b] && 32'(pre_since_r[b]) >= pre_bound
                    && 32'(rank_since_r) >= rank_bound && !o_legal_pre[1][b];
      rd_late[b] = live_r && !sleep_r && o_open[b] && 32'(col_since_r[b]) >= rd_bound
                   && 32'(rank_since_r) >= rank_bound && !o_legal_rd[1][b];
      wr_late[b] = live_r && !sleep_r && o_open[b] && 32'(col_since_r[b]) >= wr_bound
                   && 32'(rank_since_r) >= rank_bound && !o_legal_wr[1][b];
      drop_bad[b] = live_r && !rank_cause_r
                    && ((act_r[b] && !o_legal_act[1][b] && !act_cause_r[b] && !o_open[b])
                        || (pre_r[b] && !o_legal_pre[1][b] && !pre_cause_r[b] && o_open[b])
                        || (rd_r[b] && !o_legal_rd[1][b] && !col_cause_r[b] && o_open[b])
                        || (wr_r[b] && !o_legal_wr[1][b] && !col_cause_r[b] && o_open[b]));
    end
  end

`ifdef FORMAL
  ap_act_ready :
  assert property (@(posedge i_clk) !i_rst_n || act_late == '0);
  ap_pre_ready :
  assert property (@(posedge i_clk) !i_rst_n || pre_late == '0);
  ap_rd_ready :
  assert property (@(posedge i_clk) !i_rst_n || rd_late == '0);
  ap_wr_ready :
  assert property (@(posedge i_clk) !i_rst_n || wr_late == '0);
  ap_drop :
  assert property (@(posedge i_clk) !i_rst_n || drop_bad == '0);
`else
  // ready bits rise within the timing bound of their last cause
  a_act_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_late == '0);
  a_pre_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pre_late == '0);
  a_rd_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_late == '0);
  a_wr_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_late == '0);

  // ready bits fall only in the cycle after a cause
  a_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_bad == '0);
`endif

endmodule
