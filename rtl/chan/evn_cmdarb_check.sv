// ============================================================================
// evn_cmdarb_check.sv : timestamp self-check of issued commands
// ============================================================================

module evn_cmdarb_check
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  timing_table_t       i_timing,
    input  logic                i_checked,
    input  logic          [1:0] i_issue_valid,
    input  phy_cmd_t      [1:0] i_issue,
    output logic                o_violation
);

`ifndef SYNTHESIS
  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = BANK_IDX_W - BG_W;
  localparam longint NEVER = -64'sd100000;

  // ==========================================================================
  // Command history in device clocks
  // ==========================================================================
  typedef struct {
    longint act[NUM_BANKS];
    longint pre[NUM_BANKS];
    longint rd[NUM_BANKS];
    longint wr[NUM_BANKS];
    longint refpb[NUM_BANKS];
    longint ap_ready[NUM_BANKS];
    bit     open[NUM_BANKS];
    longint activate[4];
    longint rd_group[NUM_BANK_GROUPS];
    longint wr_group[NUM_BANK_GROUPS];
    longint rd_any;
    longint refpb_any;
    longint preab;
    longint refab;
    longint pdx;
    longint srx;
    longint mrw;
    longint pde;
    longint sre;
    bit     power_down;
    bit     self_refresh;
  } history_t;

  history_t       history_r;
  history_t       history_nxt;
  longint         cycle_r;
  logic           violation;
  logic     [1:0] bad_slot;

  function automatic longint tv(input timing_e index);
    return longint'(i_timing[index][TIMER_W-1:0]);
  endfunction

  function automatic void clear(ref history_t h);
    for (int b = 0; b < NUM_BANKS; b++) begin
      h.act[b]      = NEVER;
      h.pre[b]      = NEVER;
      h.rd[b]       = NEVER;
      h.wr[b]       = NEVER;
      h.refpb[b]    = NEVER;
      h.ap_ready[b] = NEVER;
      h.open[b]     = 1'b0;
    end
    for (int i = 0; i < 4; i++) begin
      h.activate[i] = NEVER;
    end
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      h.rd_group[g] = NEVER;
      h.wr_group[g] = NEVER;
    end
    h.rd_any       = NEVER;
    h.refpb_any    = NEVER;
    h.preab        = NEVER;
    h.refab        = NEVER;
    h.pdx          = NEVER;
    h.srx          = NEVER;
    h.mrw          = NEVER;
    h.pde          = NEVER;
    h.sre          = NEVER;
    h.power_down   = 1'b0;
    h.self_refresh = 1'b0;
  endfunction

  // ==========================================================================
  // Check and record, slot 0 first
  // ==========================================================================
  always_comb begin
    longint                  t;
    cmd_e                    cmd;
    logic                    ap;
    logic   [BANK_IDX_W-1:0] b;
    logic   [      BG_W-1:0] g;
    bit                      bad;

    history_nxt = history_r;
    bad_slot    = '0;
    t           = 0;
    cmd         = CMD_NOP;
    ap          = 1'b0;
    b           = '0;
    g           = '0;
    bad         = 1'b0;

    for (int s = 0; s < 2; s++) begin
      if (i_issue_valid[s]) begin
        t   = 2 * cycle_r + longint'(s);
        cmd = i_issue[s].cmd;
        ap  = i_issue[s].ap;
        b   = {i_issue[s].bg, i_issue[s].ba[BA_USED_W-1:0]};
        g   = i_issue[s].bg;
        bad = 1'b0;

        // Rank-wide spacing
        if (t - history_nxt.refab < tv(T_RFCAB)) bad = 1'b1;
        if (t - history_nxt.pdx < tv(T_XP)) bad = 1'b1;
        if (t - history_nxt.srx < tv(T_XSR)) bad = 1'b1;
        if (t - history_nxt.mrw < tv(T_MRW)) bad = 1'b1;
        if (history_nxt.power_down && cmd != CMD_PDX) bad = 1'b1;
        if (history_nxt.self_refresh && cmd != CMD_SRX) bad = 1'b1;

        unique case (cmd)
          CMD_ACT, CMD_REFPB: begin
            if (history_nxt.open[b]) bad = 1'b1;
            if (t - history_nxt.pre[b] < tv(T_RP)) bad = 1'b1;
            if (t - history_nxt.preab < tv(T_RPAB)) bad = 1'b1;
            if (t < history_nxt.ap_ready[b]) bad = 1'b1;
            if (t - history_nxt.refpb[b] < tv(T_RFCPB)) bad = 1'b1;
            if (t - history_nxt.activate[3] < tv(T_RRD)) bad = 1'b1;
            if (t - history_nxt.activate[0] < tv(T_FAW)) bad = 1'b1;
            if (cmd == CMD_ACT && t - history_nxt.act[b] < tv(T_RC)) bad = 1'b1;
            if (cmd == CMD_REFPB && t - history_nxt.refpb_any < tv(T_PBR2PBR)) bad = 1'b1;
            for (int i = 0; i < 3; i++) begin
              history_nxt.activate[i] = history_nxt.activate[i+1];
            end
            history_nxt.activate[3] = t;
            if (cmd == CMD_ACT) begin
              history_nxt.act[b]  = t;
              history_nxt.open[b] = 1'b1;
            end else begin
              history_nxt.refpb[b]  = t;
              history_nxt.refpb_any = t;
            end
          end
          CMD_RD, CMD_WR: begin
            if (!history_nxt.open[b]) bad = 1'b1;
            if (t - history_nxt.act[b] < tv(T_RCD)) bad = 1'b1;
            for (int k = 0; k < NUM_BANK_GROUPS; k++) begin
              if (cmd == CMD_RD) begin
                if (t - history_nxt.rd_group[k] < tv((BG_W'(k) == g) ? T_CCD_L : T_CCD_S))
                  bad = 1'b1;
                if (t - history_nxt.wr_group[k] < tv((BG_W'(k) == g) ? T_WTR_L : T_WTR_S))
                  bad = 1'b1;
              end else begin
                if (t - history_nxt.wr_group[k] < tv((BG_W'(k) == g) ? T_CCD_L : T_CCD_S))
                  bad = 1'b1;
              end
            end
            if (cmd == CMD_WR && t - history_nxt.rd_any < tv(T_RTW)) bad = 1'b1;
            if (cmd == CMD_RD) begin
              history_nxt.rd[b]       = t;
              history_nxt.rd_group[g] = t;
              history_nxt.rd_any      = t;
              if (ap) begin
                history_nxt.ap_ready[b] = t + tv(T_RTP) + tv(T_RP);
                history_nxt.open[b]     = 1'b0;
              end
            end else begin
              history_nxt.wr[b]       = t;
              history_nxt.wr_group[g] = t;
              if (ap) begin
                history_nxt.ap_ready[b] = t + tv(T_WR) + tv(T_RP);
                history_nxt.open[b]     = 1'b0;
              end
            end
          end
          CMD_PRE: begin
            if (!history_nxt.open[b]) bad = 1'b1;
            if (t - history_nxt.act[b] < tv(T_RAS)) bad = 1'b1;
            if (t - history_nxt.rd[b] < tv(T_RTP)) bad = 1'b1;
            if (t - history_nxt.wr[b] < tv(T_WR)) bad = 1'b1;
            history_nxt.pre[b]  = t;
            history_nxt.open[b] = 1'b0;
          end
          CMD_PREAB: begin
            for (int k = 0; k < NUM_BANKS; k++) begin
              if (history_nxt.open[k]) begin
                if (t - history_nxt.act[k] < tv(T_RAS)) bad = 1'b1;
                if (t - history_nxt.rd[k] < tv(T_RTP)) bad = 1'b1;
                if (t - history_nxt.wr[k] < tv(T_WR)) bad = 1'b1;
              end
              if (t - history_nxt.refpb[k] < tv(T_RFCPB)) bad = 1'b1;
              history_nxt.open[k] = 1'b0;
            end
            history_nxt.preab = t;
          end
          CMD_REFAB, CMD_SRE: begin
            for (int k = 0; k < NUM_BANKS; k++) begin
              if (history_nxt.open[k]) bad = 1'b1;
              if (t - history_nxt.pre[k] < tv(T_RP)) bad = 1'b1;
              if (t < history_nxt.ap_ready[k]) bad = 1'b1;
              if (t - history_nxt.refpb[k] < tv(T_RFCPB)) bad = 1'b1;
            end
            if (t - history_nxt.preab < tv(T_RPAB)) bad = 1'b1;
            if (cmd == CMD_REFAB) begin
              history_nxt.refab = t;
            end else begin
              history_nxt.sre          = t;
              history_nxt.self_refresh = 1'b1;
            end
          end
          CMD_SRX: begin
            if (!history_nxt.self_refresh) bad = 1'b1;
            if (t - history_nxt.sre < tv(T_SR)) bad = 1'b1;
            history_nxt.srx          = t;
            history_nxt.self_refresh = 1'b0;
          end
          CMD_PDE: begin
            history_nxt.pde        = t;
            history_nxt.power_down = 1'b1;
          end
          CMD_PDX: begin
            if (!history_nxt.power_down) bad = 1'b1;
            if (t - history_nxt.pde < tv(T_CKE)) bad = 1'b1;
            history_nxt.pdx        = t;
            history_nxt.power_down = 1'b0;
          end
          CMD_MRW: begin
            history_nxt.mrw = t;
          end
          CMD_RESET: begin
            for (int k = 0; k < NUM_BANKS; k++) begin
              history_nxt.open[k] = 1'b0;
            end
          end
          default: begin
          end
        endcase

        bad_slot[s] = bad && i_checked;
      end
    end
  end

  assign violation = |bad_slot;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < 2; s++) begin
      if (i_rst_n && bad_slot[s]) begin
        $error("timer broken by %s in slot %0d, bg %0d ba %0d, device clock %0d",
               i_issue[s].cmd.name(), s, i_issue[s].bg, i_issue[s].ba, 2 * cycle_r + longint'(s));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= 0;
      clear(history_r);
    end else begin
      cycle_r   <= cycle_r + 1;
      history_r <= history_nxt;
    end
  end

  assign o_violation = violation;
`else
  assign o_violation = 1'b0;
`endif

endmodule
