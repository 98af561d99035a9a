// ============================================================================
// evn_cmdarb_timers.sv : bank and bank-group command timers
// ============================================================================

module evn_cmdarb_timers
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    parameter int CMD_KINDS = 1 << $bits(cmd_e)
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  timing_table_t                                      i_timing,
    input  logic          [          1:0]                      i_issue_valid,
    input  phy_cmd_t      [          1:0]                      i_issue,
    input  logic          [          1:0][      CMD_KINDS-1:0] i_issue_kind,
    input  logic          [          1:0][      NUM_BANKS-1:0] i_issue_bank,
    input  logic          [          1:0][NUM_BANK_GROUPS-1:0] i_issue_group,
    input  logic                                               i_withdrawn,
    output logic          [          1:0][      NUM_BANKS-1:0] o_legal_act,
    output logic          [          1:0][      NUM_BANKS-1:0] o_legal_pre,
    output logic          [          1:0][      NUM_BANKS-1:0] o_legal_rd,
    output logic          [          1:0][      NUM_BANKS-1:0] o_legal_wr,
    output logic          [          1:0][      NUM_BANKS-1:0] o_legal_refpb,
    output logic          [          1:0]                      o_legal_preab,
    output logic          [          1:0]                      o_legal_refab,
    output logic          [          1:0]                      o_legal_sre,
    output logic          [          1:0]                      o_legal_srx,
    output logic          [          1:0]                      o_legal_pde,
    output logic          [          1:0]                      o_legal_pdx,
    output logic                                               o_act_pair,
    output logic          [NUM_BANKS-1:0]                      o_open
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = BANK_IDX_W - BG_W;
  localparam int CNT_W = TIMER_W + 1;

  typedef logic [CNT_W-1:0] cnt_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Every counter holds the device clocks from slot 0 of the current cycle
  // until the command it guards becomes legal, so a value of 0 allows slot 0
  // and a value of 1 allows slot 1.
  function automatic cnt_t step(input cnt_t value);
    return (value > cnt_t'(2)) ? value - cnt_t'(2) : '0;
  endfunction

  function automatic cnt_t maxc(input cnt_t a, input cnt_t b);
    return (a > b) ? a : b;
  endfunction

  // Reached in slot 0 and slot 1, of a counter and of its stepped value
  function automatic logic [1:0] reach_of(input cnt_t value);
    return {value <= cnt_t'(1), value == '0};
  endfunction

  function automatic logic [1:0] stepped_reach(input cnt_t value);
    return {value <= cnt_t'(3), value <= cnt_t'(2)};
  endfunction

  // ==========================================================================
  // Spans from the timing table
  // ==========================================================================
  // span_r[s][p] is parameter p seen from the next cycle's slot 0 for a
  // command issued in slot s, which keeps adders off the grant path.
  logic [1:0][TIMING_COUNT-1:0][CNT_W-1:0] span_r;
  logic [1:0][       CNT_W-1:0]            rd_ap_span_r;
  logic [1:0][       CNT_W-1:0]            wr_ap_span_r;
  cnt_t                                    trp_r;
  logic                                    rrd_short_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_r       <= '0;
      rd_ap_span_r <= '0;
      wr_ap_span_r <= '0;
      trp_r        <= '0;
      rrd_short_r  <= 1'b0;
    end else begin
      for (int p = 0; p < TIMING_COUNT; p++) begin
        for (int s = 0; s < 2; s++) begin
          span_r[s][p] <= sat_span(cnt_t'(i_timing[p][TIMER_W-1:0]), s);
        end
      end
      for (int s = 0; s < 2; s++) begin
        rd_ap_span_r[s] <= sat_span(
            cnt_t'(i_timing[T_RTP][TIMER_W-1:0]) + cnt_t'(i_timing[T_RP][TIMER_W-1:0]), s
        );
        wr_ap_span_r[s] <= sat_span(
            cnt_t'(i_timing[T_WR][TIMER_W-1:0]) + cnt_t'(i_timing[T_RP][TIMER_W-1:0]), s
        );
      end
      trp_r       <= cnt_t'(i_timing[T_RP][TIMER_W-1:0]);
      rrd_short_r <= (i_timing[T_RRD][TIMER_W-1:0] <= TIMER_W'(1));
    end
  end

  function automatic cnt_t sat_span(input cnt_t value, input int slot);
    cnt_t lead;
    lead = cnt_t'(2 - slot);
    return (value > lead) ? value - lead : '0;
  endfunction

  // ==========================================================================
  // Issued slots
  // ==========================================================================
  logic [1:0]                 slot_act;
  logic [1:0]                 slot_pre;
  logic [1:0]                 slot_rd;
  logic [1:0]                 slot_wr;
  logic [1:0]                 slot_refpb;
  logic [1:0]                 slot_preab;
  logic [1:0]                 slot_refab;
  logic [1:0]                 slot_reset;
  logic [1:0][BANK_IDX_W-1:0] slot_bank;

  // The arbiter decodes each offer before the grant, so a slot's command and
  // bank arrive here as one-hot selects rather than fields to compare.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      slot_act[s]   = i_issue_kind[s][CMD_ACT];
      slot_pre[s]   = i_issue_kind[s][CMD_PRE];
      slot_rd[s]    = i_issue_kind[s][CMD_RD];
      slot_wr[s]    = i_issue_kind[s][CMD_WR];
      slot_refpb[s] = i_issue_kind[s][CMD_REFPB];
      slot_preab[s] = i_issue_kind[s][CMD_PREAB];
      slot_refab[s] = i_issue_kind[s][CMD_REFAB];
      slot_reset[s] = i_issue_kind[s][CMD_RESET];
      slot_bank[s]  = {i_issue[s].bg, i_issue[s].ba[BA_USED_W-1:0]};
    end
  end

  // ==========================================================================
  // Per-bank timers
  // ==========================================================================
  // A counter takes at most one new limit per cycle, because two commands
  // never share a bank, a bank group column slot or a rank timer in one
  // cycle (all-bank and power commands go alone, and of two activates the
  // later one sets the larger limit). The bank counters register the limits
  // of each slot with its bank and apply them in the next cycle, taking the
  // larger of the limit and the stepped count, so the issued commands only
  // select a limit per slot and reach no bank decode or compare.
  cnt_t [NUM_BANKS-1:0]                 act_wait_r;
  cnt_t [NUM_BANKS-1:0]                 act_limit;
  cnt_t [NUM_BANKS-1:0]                 act_now;
  cnt_t [NUM_BANKS-1:0]                 col_wait_r;
  cnt_t [NUM_BANKS-1:0]                 col_limit;
  cnt_t [NUM_BANKS-1:0]                 col_now;
  cnt_t [NUM_BANKS-1:0]                 pre_wait_r;
  cnt_t [NUM_BANKS-1:0]                 pre_limit;
  cnt_t [NUM_BANKS-1:0]                 pre_now;
  logic [NUM_BANKS-1:0]                 open_r;
  logic [NUM_BANKS-1:0]                 open_nxt;
  cnt_t                                 trp_prev_r;

  // Limits of each slot
  logic [          1:0]                 act_set;
  logic [          1:0]                 act_set_r;
  logic [          1:0]                 all_set;
  logic [          1:0]                 all_set_r;
  logic [          1:0]                 ap_set;
  logic [          1:0]                 ap_set_r;
  logic [          1:0]                 col_set;
  logic [          1:0]                 col_set_r;
  logic [          1:0]                 pre_set;
  logic [          1:0]                 pre_set_r;
  logic [          1:0][BANK_IDX_W-1:0] set_bank_r;
  logic [          1:0][ CMD_KINDS-1:0] kind_r;
  cnt_t [          1:0]                 act_span;
  cnt_t [          1:0]                 col_span;
  cnt_t [          1:0]                 pre_span;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic ap;
      ap = i_issue[s].ap;
      act_set[s] = slot_act[s] || slot_pre[s] || slot_refpb[s]
                   || ((slot_rd[s] || slot_wr[s]) && ap);
      all_set[s] = slot_preab[s] || slot_refab[s];
      ap_set[s] = (slot_rd[s] || slot_wr[s]) && ap;
      col_set[s] = slot_act[s];
      pre_set[s] = slot_act[s] || slot_rd[s] || slot_wr[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_set_r  <= '0;
      all_set_r  <= '0;
      ap_set_r   <= '0;
      col_set_r  <= '0;
      pre_set_r  <= '0;
      set_bank_r <= '0;
      kind_r     <= '0;
      trp_prev_r <= '0;
    end else begin
      act_set_r  <= act_set;
      all_set_r  <= all_set;
      ap_set_r   <= ap_set;
      col_set_r  <= col_set;
      pre_set_r  <= pre_set;
      set_bank_r <= slot_bank;
      kind_r     <= i_issue_kind;
      trp_prev_r <= trp_r;
    end
  end

  // Each slot's limits are chosen from its registered command kind, so the
  // grant only reaches the kind flops. The spans are configuration and are
  // taken as they stand in the cycle the limit is applied.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      act_span[s] = '0;
      if (kind_r[s][CMD_ACT]) begin
        act_span[s] = span_r[s][T_RC];
      end
      if (kind_r[s][CMD_PRE]) begin
        act_span[s] = span_r[s][T_RP];
      end
      if (kind_r[s][CMD_RD]) begin
        act_span[s] = rd_ap_span_r[s];
      end
      if (kind_r[s][CMD_WR]) begin
        act_span[s] = wr_ap_span_r[s];
      end
      if (kind_r[s][CMD_REFPB]) begin
        act_span[s] = span_r[s][T_RFCPB];
      end
      if (kind_r[s][CMD_PREAB]) begin
        act_span[s] = span_r[s][T_RPAB];
      end
      if (kind_r[s][CMD_REFAB]) begin
        act_span[s] = span_r[s][T_RFCAB];
      end

      col_span[s] = span_r[s][T_RCD];

      pre_span[s] = span_r[s][T_RAS];
      if (kind_r[s][CMD_RD]) begin
        pre_span[s] = span_r[s][T_RTP];
      end
      if (kind_r[s][CMD_WR]) begin
        pre_span[s] = span_r[s][T_WR];
      end
    end
  end

  // Last cycle's limits by bank, and the counter values of this cycle
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_limit[b] = '0;
      col_limit[b] = '0;
      pre_limit[b] = '0;
      for (int s = 0; s < 2; s++) begin
        if ((act_set_r[s] && (set_bank_r[s] == BANK_IDX_W'(b))) || all_set_r[s]) begin
          // The auto-precharge waited for every PRE limit of the bank that
          // was known when it issued, which the stepped count now holds.
          act_limit[b] = ap_set_r[s] ? maxc(act_span[s], pre_wait_r[b] + trp_prev_r) : act_span[s];
        end
        if (col_set_r[s] && (set_bank_r[s] == BANK_IDX_W'(b))) begin
          col_limit[b] = col_span[s];
        end
        if (pre_set_r[s] && (set_bank_r[s] == BANK_IDX_W'(b))) begin
          pre_limit[b] = pre_span[s];
        end
      end

      act_now[b] = maxc(act_wait_r[b], act_limit[b]);
      col_now[b] = maxc(col_wait_r[b], col_limit[b]);
      pre_now[b] = maxc(pre_wait_r[b], pre_limit[b]);
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      open_nxt[b] = open_r[b];
      for (int s = 0; s < 2; s++) begin
        if (i_issue_bank[s][b]) begin
          if (slot_act[s]) begin
            open_nxt[b] = 1'b1;
          end
          if (slot_pre[s] || ((slot_rd[s] || slot_wr[s]) && i_issue[s].ap)) begin
            open_nxt[b] = 1'b0;
          end
        end
        if (slot_preab[s] || slot_reset[s]) begin
          open_nxt[b] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Per-bank-group column timers
  // ==========================================================================
  cnt_t [NUM_BANK_GROUPS-1:0] rd_wait_r;
  cnt_t [NUM_BANK_GROUPS-1:0] rd_limit_r;
  cnt_t [NUM_BANK_GROUPS-1:0] rd_limit_nxt;
  cnt_t [NUM_BANK_GROUPS-1:0] wr_wait_r;
  cnt_t [NUM_BANK_GROUPS-1:0] wr_limit_r;
  cnt_t [NUM_BANK_GROUPS-1:0] wr_limit_nxt;

  always_comb begin
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      rd_limit_nxt[g] = '0;
      wr_limit_nxt[g] = '0;
      for (int s = 0; s < 2; s++) begin
        if (slot_rd[s]) begin
          rd_limit_nxt[g] = i_issue_group[s][g] ? span_r[s][T_CCD_L] : span_r[s][T_CCD_S];
          wr_limit_nxt[g] = span_r[s][T_RTW];
        end
        if (slot_wr[s]) begin
          wr_limit_nxt[g] = i_issue_group[s][g] ? span_r[s][T_CCD_L] : span_r[s][T_CCD_S];
          rd_limit_nxt[g] = i_issue_group[s][g] ? span_r[s][T_WTR_L] : span_r[s][T_WTR_S];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_wait_r <= '0;
      col_wait_r <= '0;
      pre_wait_r <= '0;
      open_r     <= '0;
      rd_wait_r  <= '0;
      rd_limit_r <= '0;
      wr_wait_r  <= '0;
      wr_limit_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        act_wait_r[b] <= step(act_now[b]);
        col_wait_r[b] <= step(col_now[b]);
        pre_wait_r[b] <= step(pre_now[b]);
      end
      open_r <= open_nxt;
      for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
        rd_wait_r[g] <= step(maxc(rd_wait_r[g], rd_limit_r[g]));
        wr_wait_r[g] <= step(maxc(wr_wait_r[g], wr_limit_r[g]));
      end
      rd_limit_r <= rd_limit_nxt;
      wr_limit_r <= wr_limit_nxt;
    end
  end

  // ==========================================================================
  // Reach of the registered counters and limits
  // ==========================================================================
  // A counter is reached when its stepped value and the limit set last cycle
  // both are, because the count takes the larger of the two. Splitting the
  // compare this way keeps the bank match, the larger-of select and the
  // auto-precharge sum off the legality flops.
  logic [NUM_BANKS-1:0][1:0] act_base_reach;
  logic [NUM_BANKS-1:0][1:0] col_base_reach;
  logic [NUM_BANKS-1:0][1:0] pre_base_reach;
  logic [NUM_BANKS-1:0][1:0] ap_base_reach;

  always_comb begin
    logic [1:0][1:0] act_span_reach;
    logic [1:0][1:0] col_span_reach;
    logic [1:0][1:0] pre_span_reach;
    logic [1:0][1:0] ap_span_reach;
    for (int s = 0; s < 2; s++) begin
      act_span_reach[s] = stepped_reach(act_span[s]);
      col_span_reach[s] = stepped_reach(col_span[s]);
      pre_span_reach[s] = stepped_reach(pre_span[s]);
      ap_span_reach[s]  = reach_of(step(pre_span[s]) + trp_r);
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      act_base_reach[b] = stepped_reach(act_wait_r[b]);
      col_base_reach[b] = stepped_reach(col_wait_r[b]);
      pre_base_reach[b] = stepped_reach(pre_wait_r[b]);
      // Auto-precharge starts once every earlier PRE limit of the bank is met
      ap_base_reach[b]  = reach_of(step(pre_wait_r[b]) + trp_r);
      for (int s = 0; s < 2; s++) begin
        logic bank_hit;
        bank_hit = (set_bank_r[s] == BANK_IDX_W'(b));
        if ((act_set_r[s] && bank_hit) || all_set_r[s]) begin
          act_base_reach[b] &= act_span_reach[s];
          if (ap_set_r[s]) begin
            act_base_reach[b] &= stepped_reach(pre_wait_r[b] + trp_prev_r);
          end
        end
        if (col_set_r[s] && bank_hit) begin
          col_base_reach[b] &= col_span_reach[s];
        end
        if (pre_set_r[s] && bank_hit) begin
          pre_base_reach[b] &= pre_span_reach[s];
          ap_base_reach[b] &= ap_span_reach[s];
        end
      end
    end
  end

  // ==========================================================================
  // Legality for the next cycle
  // ==========================================================================
  // Legality is formed for the next cycle and registered, so the grant path
  // reads one flop per bank and slot. A counter takes the larger of its
  // stepped value and the limits set this cycle, so it is reached when each
  // of them is. Those terms come from registers, and the issued commands only
  // select and AND them, which keeps the compares off the issue path.
  // Limits and stepped counters by slot
  logic [                1:0][TIMING_COUNT-1:0][1:0] span_ok;
  logic [                1:0][             1:0]      rd_ap_ok;
  logic [                1:0][             1:0]      wr_ap_ok;
  logic [      NUM_BANKS-1:0][             1:0]      act_reach;
  logic [      NUM_BANKS-1:0][             1:0]      col_reach;
  logic [      NUM_BANKS-1:0][             1:0]      pre_reach;
  logic [NUM_BANK_GROUPS-1:0][             1:0]      rd_reach;
  logic [NUM_BANK_GROUPS-1:0][             1:0]      wr_reach;

  // Rank timers
  logic [                1:0]                        rrd_reach;
  logic [                1:0]                        pbr_reach;
  logic [                1:0]                        pb_end_reach;
  logic [                1:0]                        any_reach;
  logic [                1:0]                        pwr_reach;
  logic [                1:0]                        faw_reach;
  logic                                              faw_pair_reach;
  logic                                              rank_active;
  logic                                              rank_down;
  logic                                              rank_self;

  evn_cmdarb_rank #(
      .CNT_W    (CNT_W),
      .CMD_KINDS(CMD_KINDS)
  ) u_rank (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_span          (span_r),
      .i_span_ok       (span_ok),
      .i_issue_kind    (i_issue_kind),
      .i_withdrawn     (i_withdrawn),
      .o_rrd_reach     (rrd_reach),
      .o_pbr_reach     (pbr_reach),
      .o_pb_end_reach  (pb_end_reach),
      .o_any_reach     (any_reach),
      .o_pwr_reach     (pwr_reach),
      .o_faw_reach     (faw_reach),
      .o_faw_pair_reach(faw_pair_reach),
      .o_active        (rank_active),
      .o_down          (rank_down),
      .o_self          (rank_self)
  );

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      for (int p = 0; p < TIMING_COUNT; p++) begin
        span_ok[s][p] = reach_of(span_r[s][p]);
      end
      rd_ap_ok[s] = reach_of(rd_ap_span_r[s]);
      wr_ap_ok[s] = reach_of(wr_ap_span_r[s]);
    end

    // Per bank
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [1:0] ap_ok;
      ap_ok        = ap_base_reach[b];
      act_reach[b] = act_base_reach[b];
      col_reach[b] = col_base_reach[b];
      pre_reach[b] = pre_base_reach[b];
      for (int s = 0; s < 2; s++) begin
        if (i_issue_bank[s][b]) begin
          if (slot_act[s]) begin
            act_reach[b] &= span_ok[s][T_RC];
            col_reach[b] &= span_ok[s][T_RCD];
            pre_reach[b] &= span_ok[s][T_RAS];
          end
          if (slot_pre[s]) begin
            act_reach[b] &= span_ok[s][T_RP];
          end
          if (slot_rd[s]) begin
            pre_reach[b] &= span_ok[s][T_RTP];
            if (i_issue[s].ap) begin
              act_reach[b] &= rd_ap_ok[s] & ap_ok;
            end
          end
          if (slot_wr[s]) begin
            pre_reach[b] &= span_ok[s][T_WR];
            if (i_issue[s].ap) begin
              act_reach[b] &= wr_ap_ok[s] & ap_ok;
            end
          end
          if (slot_refpb[s]) begin
            act_reach[b] &= span_ok[s][T_RFCPB];
          end
        end
        if (slot_preab[s]) begin
          act_reach[b] &= span_ok[s][T_RPAB];
        end
        if (slot_refab[s]) begin
          act_reach[b] &= span_ok[s][T_RFCAB];
        end
      end
    end

    // Per bank group
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      rd_reach[g] = stepped_reach(rd_wait_r[g]) & stepped_reach(rd_limit_r[g]);
      wr_reach[g] = stepped_reach(wr_wait_r[g]) & stepped_reach(wr_limit_r[g]);
      for (int s = 0; s < 2; s++) begin
        if (slot_rd[s]) begin
          rd_reach[g] &= i_issue_group[s][g] ? span_ok[s][T_CCD_L] : span_ok[s][T_CCD_S];
          wr_reach[g] &= span_ok[s][T_RTW];
        end
        if (slot_wr[s]) begin
          wr_reach[g] &= i_issue_group[s][g] ? span_ok[s][T_CCD_L] : span_ok[s][T_CCD_S];
          rd_reach[g] &= i_issue_group[s][g] ? span_ok[s][T_WTR_L] : span_ok[s][T_WTR_S];
        end
      end
    end
  end

  logic [1:0][NUM_BANKS-1:0] legal_act_nxt;
  logic [1:0][NUM_BANKS-1:0] legal_pre_nxt;
  logic [1:0][NUM_BANKS-1:0] legal_rd_nxt;
  logic [1:0][NUM_BANKS-1:0] legal_wr_nxt;
  logic [1:0][NUM_BANKS-1:0] legal_refpb_nxt;
  logic [1:0]                legal_preab_nxt;
  logic [1:0]                legal_refab_nxt;
  logic [1:0]                legal_sre_nxt;
  logic [1:0]                legal_srx_nxt;
  logic [1:0]                legal_pde_nxt;
  logic [1:0]                legal_pdx_nxt;
  logic                      act_pair_nxt;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic common;
      logic activate;
      logic all_closed;
      logic all_pre;
      common   = rank_active && any_reach[s];
      activate = rrd_reach[s] && faw_reach[s];
      all_closed = 1'b1;
      all_pre    = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        logic [BG_W-1:0] group;
        group = BG_W'(b >> BA_USED_W);
        legal_act_nxt[s][b] = common && !open_nxt[b] && act_reach[b][s] && activate;
        legal_refpb_nxt[s][b] = common && !open_nxt[b] && act_reach[b][s] && activate
                                && pbr_reach[s];
        legal_pre_nxt[s][b] = common && open_nxt[b] && pre_reach[b][s];
        legal_rd_nxt[s][b] = common && open_nxt[b] && col_reach[b][s] && rd_reach[group][s];
        legal_wr_nxt[s][b] = common && open_nxt[b] && col_reach[b][s] && wr_reach[group][s];
        all_closed = all_closed && !open_nxt[b] && act_reach[b][s];
        all_pre = all_pre && (!open_nxt[b] || pre_reach[b][s]);
      end
      legal_preab_nxt[s] = common && pb_end_reach[s] && all_pre;
      legal_refab_nxt[s] = common && all_closed;
      legal_sre_nxt[s]   = common && all_closed && pb_end_reach[s];
      legal_pde_nxt[s]   = common && pb_end_reach[s];
      legal_pdx_nxt[s]   = rank_down && pwr_reach[s];
      legal_srx_nxt[s]   = rank_self && pwr_reach[s];
    end

    // A second activate in slot 1 behind one in slot 0
    act_pair_nxt = rrd_short_r && faw_pair_reach;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_legal_act   <= '0;
      o_legal_pre   <= '0;
      o_legal_rd    <= '0;
      o_legal_wr    <= '0;
      o_legal_refpb <= '0;
      o_legal_preab <= '0;
      o_legal_refab <= '0;
      o_legal_sre   <= '0;
      o_legal_srx   <= '0;
      o_legal_pde   <= '0;
      o_legal_pdx   <= '0;
      o_act_pair    <= 1'b0;
    end else begin
      o_legal_act   <= legal_act_nxt;
      o_legal_pre   <= legal_pre_nxt;
      o_legal_rd    <= legal_rd_nxt;
      o_legal_wr    <= legal_wr_nxt;
      o_legal_refpb <= legal_refpb_nxt;
      o_legal_preab <= legal_preab_nxt;
      o_legal_refab <= legal_refab_nxt;
      o_legal_sre   <= legal_sre_nxt;
      o_legal_srx   <= legal_srx_nxt;
      o_legal_pde   <= legal_pde_nxt;
      o_legal_pdx   <= legal_pdx_nxt;
      o_act_pair    <= act_pair_nxt;
    end
  end

  assign o_open = open_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // the one-hot selects match the issued fields
  for (genvar s = 0; s < 2; s++) begin : g_select_check
    a_kind_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_kind[s] == (i_issue_valid[s] ? CMD_KINDS'(1) << i_issue[s].cmd : '0));
    a_bank_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_valid[s] |-> (i_issue_bank[s] == NUM_BANKS'(1) << slot_bank[s])
        && (i_issue_group[s] == NUM_BANK_GROUPS'(1) << i_issue[s].bg));
  end

  // one bank command per bank and cycle
  a_one_per_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue_valid == 2'b11) |-> (slot_bank[0] != slot_bank[1])
      || !((slot_act[0] || slot_pre[0] || slot_rd[0] || slot_wr[0] || slot_refpb[0])
        && (slot_act[1] || slot_pre[1] || slot_rd[1] || slot_wr[1] || slot_refpb[1])));

  // legal in slot 0 implies legal in slot 1
  a_slot_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_legal_act[0] & ~o_legal_act[1]) == '0)
      && ((o_legal_rd[0] & ~o_legal_rd[1]) == '0)
      && ((o_legal_wr[0] & ~o_legal_wr[1]) == '0)
      && ((o_legal_pre[0] & ~o_legal_pre[1]) == '0));

  // open state follows the issued commands
  a_act_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_act[0] |=> open_r[$past(
      slot_bank[0]
  )]);
`endif

endmodule
