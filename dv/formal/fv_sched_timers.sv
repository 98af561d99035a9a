// ============================================================================
// fv_sched_timers.sv : formal harness for the command timers
// ============================================================================

module fv_sched_timers
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 8,
    parameter int TRAFFIC   = 2,
    parameter int SLACK     = 0,
    parameter bit REFRESH   = 1'b1
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic     [1:0] i_issue_valid,
    input phy_cmd_t [1:0] i_issue
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = BANK_IDX_W - BG_W;
  localparam int CMD_KINDS = 1 << $bits(cmd_e);
  localparam int CNT_W = TIMER_W + 1;

  // ==========================================================================
  // Timing table
  // ==========================================================================
  // Small values in device clocks, odd and even, so that both slot
  // alignments of every span are reached.
  localparam int TRCD = 3;
  localparam int TRP = 3;
  localparam int TRAS = 5;
  localparam int TRC = 8;
  localparam int TRTP = 2;
  localparam int TWR = 3;
  localparam int TRRD = 2;
  localparam int TFAW = 7;
  localparam int TCCD_S = 2;
  localparam int TCCD_L = 3;
  localparam int TWTR_S = 2;
  localparam int TWTR_L = 3;
  localparam int TRTW = 3;
  localparam int TRFCAB = 9;
  localparam int TRFCPB = 6;
  localparam int TPBR2PBR = 2;
  localparam int TRPAB = 4;
  localparam int TXP = 2;
  localparam int TXSR = 9;
  localparam int TCKE = 2;
  localparam int TSR = 3;
  localparam int TMRW = 2;
  localparam int TREFI = 64;

  timing_table_t timing;

  always_comb begin
    timing            = '0;
    timing[T_RCD]     = REFI_W'(TRCD);
    timing[T_RP]      = REFI_W'(TRP);
    timing[T_RAS]     = REFI_W'(TRAS);
    timing[T_RC]      = REFI_W'(TRC);
    timing[T_RTP]     = REFI_W'(TRTP);
    timing[T_WR]      = REFI_W'(TWR);
    timing[T_RRD]     = REFI_W'(TRRD);
    timing[T_FAW]     = REFI_W'(TFAW);
    timing[T_CCD_S]   = REFI_W'(TCCD_S);
    timing[T_CCD_L]   = REFI_W'(TCCD_L);
    timing[T_WTR_S]   = REFI_W'(TWTR_S);
    timing[T_WTR_L]   = REFI_W'(TWTR_L);
    timing[T_RTW]     = REFI_W'(TRTW);
    timing[T_RFCAB]   = REFI_W'(TRFCAB);
    timing[T_RFCPB]   = REFI_W'(TRFCPB);
    timing[T_PBR2PBR] = REFI_W'(TPBR2PBR);
    timing[T_RPAB]    = REFI_W'(TRPAB);
    timing[T_XP]      = REFI_W'(TXP);
    timing[T_XSR]     = REFI_W'(TXSR);
    timing[T_CKE]     = REFI_W'(TCKE);
    timing[T_SR]      = REFI_W'(TSR);
    timing[T_MRW]     = REFI_W'(TMRW);
    timing[T_REFI]    = REFI_W'(TREFI);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic [          1:0][      CMD_KINDS-1:0] issue_kind;
  logic [          1:0][      NUM_BANKS-1:0] issue_bank;
  logic [          1:0][NUM_BANK_GROUPS-1:0] issue_group;
  logic [          1:0][      NUM_BANKS-1:0] legal_act;
  logic [          1:0][      NUM_BANKS-1:0] legal_pre;
  logic [          1:0][      NUM_BANKS-1:0] legal_rd;
  logic [          1:0][      NUM_BANKS-1:0] legal_wr;
  logic [          1:0][      NUM_BANKS-1:0] legal_refpb;
  logic [          1:0]                      legal_preab;
  logic [          1:0]                      legal_refab;
  logic [          1:0]                      legal_sre;
  logic [          1:0]                      legal_srx;
  logic [          1:0]                      legal_pde;
  logic [          1:0]                      legal_pdx;
  logic                                      act_pair;
  logic [NUM_BANKS-1:0]                      open;
  logic [          1:0][     BANK_IDX_W-1:0] bank;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      bank[s]        = {i_issue[s].bg, i_issue[s].ba[BA_USED_W-1:0]};
      issue_kind[s]  = i_issue_valid[s] ? CMD_KINDS'(1) << i_issue[s].cmd : '0;
      issue_bank[s]  = i_issue_valid[s] ? NUM_BANKS'(1) << bank[s] : '0;
      issue_group[s] = i_issue_valid[s] ? NUM_BANK_GROUPS'(1) << i_issue[s].bg : '0;
    end
  end

  evn_cmdarb_timers #(
      .NUM_BANKS(NUM_BANKS)
  ) u_timers (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_timing     (timing),
      .i_issue_valid(i_issue_valid),
      .i_issue      (i_issue),
      .i_issue_kind (issue_kind),
      .i_issue_bank (issue_bank),
      .i_issue_group(issue_group),
      .i_withdrawn  (1'b0),
      .o_legal_act  (legal_act),
      .o_legal_pre  (legal_pre),
      .o_legal_rd   (legal_rd),
      .o_legal_wr   (legal_wr),
      .o_legal_refpb(legal_refpb),
      .o_legal_preab(legal_preab),
      .o_legal_refab(legal_refab),
      .o_legal_sre  (legal_sre),
      .o_legal_srx  (legal_srx),
      .o_legal_pde  (legal_pde),
      .o_legal_pdx  (legal_pdx),
      .o_act_pair   (act_pair),
      .o_open       (open)
  );

  fv_sched_timers_sva #(
      .NUM_BANKS(NUM_BANKS),
      .SINCE_W  (4),
      .SLACK    (SLACK)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_timing     (timing),
      .i_issue_valid(i_issue_valid),
      .i_issue      (i_issue),
      .i_withdrawn  (1'b0),
      .o_legal_act  (legal_act),
      .o_legal_pre  (legal_pre),
      .o_legal_rd   (legal_rd),
      .o_legal_wr   (legal_wr),
      .o_open       (open)
  );

  // ==========================================================================
  // Arbiter model
  // ==========================================================================
  // Every command is legal in its slot, as the arbiter grants it. Two
  // commands of one cycle use different banks, all-bank commands go alone,
  // and two activates need the pair flag. Traffic goes to the first TRAFFIC
  // banks of group 0. Power, MRW and reset commands are left out, and so are
  // refresh commands without REFRESH.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
    if (!i_rst_n) begin
      assume (i_issue_valid == '0);
    end
    for (int s = 0; s < 2; s++) begin
      if (i_issue_valid[s]) begin
        assume (i_issue[s].bg == '0);
        assume (32'(i_issue[s].ba) < TRAFFIC);
        unique case (i_issue[s].cmd)
          CMD_ACT:   assume (legal_act[s][bank[s]]);
          CMD_PRE:   assume (legal_pre[s][bank[s]]);
          CMD_RD:    assume (legal_rd[s][bank[s]]);
          CMD_WR:    assume (legal_wr[s][bank[s]]);
          CMD_REFPB: assume (REFRESH && legal_refpb[s][bank[s]]);
          CMD_PREAB: assume (REFRESH && legal_preab[s]);
          CMD_REFAB: assume (REFRESH && legal_refab[s]);
          default:   assume (1'b0);
        endcase
      end
    end
    if (i_issue_valid == 2'b11) begin
      assume (bank[0] != bank[1]);
      assume (!(i_issue[0].cmd inside {CMD_PREAB, CMD_REFAB}));
      assume (!(i_issue[1].cmd inside {CMD_PREAB, CMD_REFAB}));
      assume (!(i_issue[0].cmd inside {CMD_ACT, CMD_REFPB})
              || !(i_issue[1].cmd inside {CMD_ACT, CMD_REFPB}) || act_pair);
    end
  end

  // ==========================================================================
  // Timer invariants
  // ==========================================================================
  // Spans are loaded from the constant table in the first cycle out of
  // reset, and no counter exceeds the longest span that can set it.
  localparam int PRE_SPAN = (TRAS > TWR) ? TRAS : TWR;
  localparam int ACT_SPAN = (TRC > PRE_SPAN + TRP) ? TRC : PRE_SPAN + TRP;
  localparam int ACT_MAX = (ACT_SPAN > TRFCAB) ? ACT_SPAN : TRFCAB;
  localparam int COL_MAX = 3;

  logic [1:0] warm_r;
  logic       spans_ok;
  logic       counts_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r <= '0;
    end else begin
      warm_r <= {warm_r[0], 1'b1};
    end
  end

  function automatic logic [CNT_W-1:0] lead(input int value, input int slot);
    return (value > 2 - slot) ? CNT_W'(value - 2 + slot) : '0;
  endfunction

  always_comb begin
    spans_ok = 1'b1;
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < TIMING_COUNT; p++) begin
        spans_ok &= u_timers.span_r[s][p] == lead(32'(timing[p][TIMER_W-1:0]), s);
      end
      spans_ok &= u_timers.rd_ap_span_r[s] == lead(TRTP + TRP, s);
      spans_ok &= u_timers.wr_ap_span_r[s] == lead(TWR + TRP, s);
    end
    spans_ok &= u_timers.trp_r == CNT_W'(TRP) && (u_timers.trp_prev_r == CNT_W'(TRP) || !warm_r[1]);
    spans_ok &= u_timers.rrd_short_r == (TRRD <= 1);

    counts_ok = u_timers.u_rank.pwr_r == 2'd0;
    for (int s = 0; s < 2; s++) begin
      counts_ok &= 32'(u_timers.act_span[s]) <= ACT_MAX;
      counts_ok &= 32'(u_timers.col_span[s]) <= TRCD;
      counts_ok &= 32'(u_timers.pre_span[s]) <= PRE_SPAN;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      counts_ok &= 32'(u_timers.act_wait_r[b]) <= ACT_MAX;
      counts_ok &= 32'(u_timers.col_wait_r[b]) <= TRCD;
      counts_ok &= 32'(u_timers.pre_wait_r[b]) <= PRE_SPAN;
    end
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      counts_ok &= 32'(u_timers.rd_wait_r[g]) <= COL_MAX;
      counts_ok &= 32'(u_timers.rd_limit_r[g]) <= COL_MAX;
      counts_ok &= 32'(u_timers.wr_wait_r[g]) <= COL_MAX;
      counts_ok &= 32'(u_timers.wr_limit_r[g]) <= COL_MAX;
    end
    counts_ok &= 32'(u_timers.u_rank.rrd_wait_r) <= TRRD;
    counts_ok &= 32'(u_timers.u_rank.pbr_wait_r) <= TPBR2PBR;
    counts_ok &= 32'(u_timers.u_rank.pb_end_r) <= TRFCPB;
    counts_ok &= 32'(u_timers.u_rank.any_wait_r) <= TRFCAB;
    counts_ok &= u_timers.u_rank.pwr_wait_r == '0;
    for (int i = 0; i < 4; i++) begin
      counts_ok &= 32'(u_timers.u_rank.faw_step_r[i]) <= TFAW;
    end
  end

  ap_spans :
  assert property (@(posedge i_clk) !i_rst_n || !warm_r[0] || spans_ok);
  ap_counts :
  assert property (@(posedge i_clk) !i_rst_n || counts_ok);

endmodule
