// ============================================================================
// evn_cmdarb.sv : command arbiter and timing engine
// ============================================================================

module evn_cmdarb
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  timing_table_t                  i_timing,
    input  logic                           i_init_start,
    input  logic          [  INIT_IDX_W:0] i_init_len,
    input  init_entry_t   [INIT_DEPTH-1:0] i_init_seq,
    output logic                           o_init_done,
    output logic                           o_ref_run,
    input  logic                           i_col_valid,
    input  phy_cmd_t                       i_col,
    output logic                           o_col_grant,
    input  logic                           i_row_valid,
    input  phy_cmd_t                       i_row,
    output logic                           o_row_grant,
    input  logic                           i_ref_valid,
    input  phy_cmd_t                       i_ref,
    input  logic          [ NUM_BANKS-1:0] i_ref_bank,
    input  logic                           i_ref_forced,
    output logic                           o_ref_grant,
    input  logic                           i_ref_withdraw,
    output logic          [ NUM_BANKS-1:0] o_rdy_act,
    output logic          [ NUM_BANKS-1:0] o_rdy_pre,
    output logic          [ NUM_BANKS-1:0] o_rdy_rd,
    output logic          [ NUM_BANKS-1:0] o_rdy_wr,
    output logic          [ NUM_BANKS-1:0] o_rdy_refpb,
    output logic                           o_rdy_refab,
    input  logic          [    LINE_W-1:0] i_wr_data,
    input  logic          [LINE_BYTES-1:0] i_wr_mask,
    output logic          [           1:0] o_issue_valid,
    output phy_cmd_t      [           1:0] o_issue,
    output logic                           o_phy_wr_valid,
    output logic          [    LINE_W-1:0] o_phy_wr_data,
    output logic          [LINE_BYTES-1:0] o_phy_wr_mask,
    input  logic                           i_phy_rd_valid,
    input  logic          [ROB_LINE_W-1:0] i_phy_rd_tag,
    input  logic          [    LINE_W-1:0] i_phy_rd_data,
    output logic                           o_rob_wr_valid,
    output rob_wr_t                        o_rob_wr,
    output logic                           o_tag_error
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = BANK_IDX_W - BG_W;
  localparam int INFLIGHT_DEPTH = 64;
  localparam int OFFERS = 3;
  localparam int OFFER_COL = 0;
  localparam int OFFER_ROW = 1;
  localparam int OFFER_REF = 2;
  localparam int CMD_KINDS = 1 << $bits(cmd_e);

  // ==========================================================================
  // Timers and legality
  // ==========================================================================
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
  logic [NUM_BANKS-1:0]                      bank_open;
  logic [          1:0][      CMD_KINDS-1:0] issue_kind;
  logic [          1:0][      NUM_BANKS-1:0] issue_bank;
  logic [          1:0][NUM_BANK_GROUPS-1:0] issue_group;
  logic                                      withdrawn_r;

  // A withdrawn idle entry never reaches the PHY. The rank takes it back a
  // cycle later from this register, so that the channel's queue inputs stay
  // off the legality flops. In that cycle the legality still shows the power
  // state, which holds every other command back for one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      withdrawn_r <= 1'b0;
    end else begin
      withdrawn_r <= i_ref_withdraw;
    end
  end

  evn_cmdarb_timers #(
      .NUM_BANKS(NUM_BANKS)
  ) u_timers (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_timing     (i_timing),
      .i_issue_valid(o_issue_valid),
      .i_issue      (o_issue),
      .i_issue_kind (issue_kind),
      .i_issue_bank (issue_bank),
      .i_issue_group(issue_group),
      .i_withdrawn  (withdrawn_r),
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
      .o_open       (bank_open)
  );

  // ==========================================================================
  // Init sequence
  // ==========================================================================
  logic     init_valid;
  phy_cmd_t init_cmd;
  logic     init_running;
  logic     init_done;
  logic     init_ref_open;
  logic     init_ref_issued;
  logic     ref_allowed;

  // Refresh in the rest of the init sequence waits out the longest timer
  // that a refresh command starts before the next entry. The maximum is
  // taken as a tree of pairs, since seven compares in a row missed the clock.
  localparam timing_e HOLD_TIMERS[7] = '{T_RP, T_RPAB, T_RRD, T_FAW, T_RFCAB, T_RFCPB, T_PBR2PBR};

  logic [        7:0][TIMER_W-1:0] span_leaf;
  logic [        3:0][TIMER_W-1:0] span_pair;
  logic [        1:0][TIMER_W-1:0] span_quad;
  logic [TIMER_W-1:0]              hold_span;
  logic [TIMER_W-1:0]              hold_r;

  always_comb begin
    span_leaf = '0;
    for (int t = 0; t < 7; t++) begin
      span_leaf[t] = i_timing[HOLD_TIMERS[t]][TIMER_W-1:0];
    end
    for (int n = 0; n < 4; n++) begin
      span_pair[n] = (span_leaf[2*n] > span_leaf[2*n+1]) ? span_leaf[2*n] : span_leaf[2*n+1];
    end
    for (int n = 0; n < 2; n++) begin
      span_quad[n] = (span_pair[2*n] > span_pair[2*n+1]) ? span_pair[2*n] : span_pair[2*n+1];
    end
    hold_span = (span_quad[0] > span_quad[1]) ? span_quad[0] : span_quad[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      hold_r <= TIMER_W'(({1'b0, hold_span} + (TIMER_W + 1)'(2)) >> 1);
    end
  end

  evn_cmdarb_init u_init (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (i_init_start),
      .i_len        (i_init_len),
      .i_seq        (i_init_seq),
      .i_hold       (hold_r),
      .i_ref_issued (init_ref_issued),
      .o_issue_valid(init_valid),
      .o_issue      (init_cmd),
      .o_running    (init_running),
      .o_ref_run    (o_ref_run),
      .o_ref_open   (init_ref_open),
      .o_done       (init_done)
  );

  assign o_init_done = init_done;
  assign ref_allowed = init_done || init_ref_open;

  // ==========================================================================
  // Read capture
  // ==========================================================================
  logic rd_space;
  logic rd_issue;

  evn_cmdarb_rdcap #(
      .INFLIGHT_DEPTH(INFLIGHT_DEPTH)
  ) u_rdcap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rd_issue    (rd_issue),
      .i_rd_tag      (i_col.tag),
      .o_rd_space    (rd_space),
      .i_phy_rd_valid(i_phy_rd_valid),
      .i_phy_rd_tag  (i_phy_rd_tag),
      .i_phy_rd_data (i_phy_rd_data),
      .o_rob_wr_valid(o_rob_wr_valid),
      .o_rob_wr      (o_rob_wr),
      .o_tag_error   (o_tag_error)
  );

  // ==========================================================================
  // Offer legality, each command alone
  // ==========================================================================
  phy_cmd_t [OFFERS-1:0]                 offer;
  logic     [OFFERS-1:0]                 offer_valid;
  logic     [OFFERS-1:0][BANK_IDX_W-1:0] offer_bank;
  logic     [OFFERS-1:0]                 offer_solo;
  logic     [OFFERS-1:0]                 offer_activate;
  logic     [OFFERS-1:0][           1:0] offer_legal;

  assign offer[OFFER_COL] = i_col;
  assign offer[OFFER_ROW] = i_row;
  assign offer[OFFER_REF] = i_ref;
  assign offer_valid[OFFER_COL] = i_col_valid && init_done;
  assign offer_valid[OFFER_ROW] = i_row_valid && init_done;
  assign offer_valid[OFFER_REF] = i_ref_valid
                                  && (init_done || (init_ref_open
                                      && (i_ref.cmd inside {CMD_PRE, CMD_PREAB, CMD_REFAB, CMD_REFPB})));

  always_comb begin
    for (int k = 0; k < OFFERS; k++) begin
      offer_bank[k]     = {offer[k].bg, offer[k].ba[BA_USED_W-1:0]};
      offer_solo[k]     = !(offer[k].cmd inside {CMD_ACT, CMD_PRE, CMD_RD, CMD_WR, CMD_REFPB});
      offer_activate[k] = offer[k].cmd inside {CMD_ACT, CMD_REFPB};
    end

    for (int s = 0; s < 2; s++) begin
      // Column offer: RD or WR only
      unique case (i_col.cmd)
        CMD_RD:  offer_legal[OFFER_COL][s] = legal_rd[s][offer_bank[OFFER_COL]] && rd_space;
        CMD_WR:  offer_legal[OFFER_COL][s] = legal_wr[s][offer_bank[OFFER_COL]];
        default: offer_legal[OFFER_COL][s] = 1'b0;
      endcase

      // Row offer: ACT or PRE only
      unique case (i_row.cmd)
        CMD_ACT: offer_legal[OFFER_ROW][s] = legal_act[s][offer_bank[OFFER_ROW]];
        CMD_PRE: offer_legal[OFFER_ROW][s] = legal_pre[s][offer_bank[OFFER_ROW]];
        default: offer_legal[OFFER_ROW][s] = 1'b0;
      endcase

      // Refresh offer
      unique case (i_ref.cmd)
        CMD_PRE:   offer_legal[OFFER_REF][s] = |(legal_pre[s] & i_ref_bank);
        CMD_PREAB: offer_legal[OFFER_REF][s] = legal_preab[s];
        CMD_REFAB: offer_legal[OFFER_REF][s] = legal_refab[s];
        CMD_REFPB: offer_legal[OFFER_REF][s] = |(legal_refpb[s] & i_ref_bank);
        CMD_SRE:   offer_legal[OFFER_REF][s] = legal_sre[s];
        CMD_SRX:   offer_legal[OFFER_REF][s] = legal_srx[s];
        CMD_PDE:   offer_legal[OFFER_REF][s] = legal_pde[s];
        CMD_PDX:   offer_legal[OFFER_REF][s] = legal_pdx[s];
        default:   offer_legal[OFFER_REF][s] = 1'b0;
      endcase
    end
  end

  // Each offer's command, bank and bank group are decoded ahead of the grant,
  // and the grant only steers the decoded selects to the timers. The refresh
  // manager sends its bank one-hot from a register of its own. This keeps
  // the field compares off the path from the offers to the legality flops.
  logic [OFFERS-1:0][      CMD_KINDS-1:0] offer_kind;
  logic [OFFERS-1:0][      NUM_BANKS-1:0] offer_bank_hit;
  logic [OFFERS-1:0][NUM_BANK_GROUPS-1:0] offer_group_hit;

  always_comb begin
    for (int k = 0; k < OFFERS; k++) begin
      offer_kind[k]      = CMD_KINDS'(1) << offer[k].cmd;
      offer_bank_hit[k]  = (k == OFFER_REF) ? i_ref_bank : NUM_BANKS'(1) << offer_bank[k];
      offer_group_hit[k] = NUM_BANK_GROUPS'(1) << offer[k].bg;
    end
  end

  // ==========================================================================
  // Pairs within the cycle
  // ==========================================================================
  // pair_ok[a][b] allows offer a in slot 0 and offer b in slot 1. Two
  // commands never share a bank in one cycle and all-bank and power commands
  // go alone, so the only timer left between the slots is the activate
  // spacing.
  logic [OFFERS-1:0][OFFERS-1:0] pair_ok;

  always_comb begin
    for (int a = 0; a < OFFERS; a++) begin
      for (int b = 0; b < OFFERS; b++) begin
        pair_ok[a][b] = (a != b) && !offer_solo[a] && !offer_solo[b]
                        && ((offer_bank_hit[a] & offer_bank_hit[b]) == '0)
                        && (!(offer_activate[a] && offer_activate[b]) || act_pair);
      end
    end
  end

  // ==========================================================================
  // Grant and slot placement
  // ==========================================================================
  // Offers are taken in priority order and each takes its earliest slot that
  // is legal alone and against the commands already placed.
  logic [OFFERS-1:0][1:0] rank_of;
  logic [OFFERS-1:0]      grant;
  logic [OFFERS-1:0]      grant_slot;

  always_comb begin
    logic [1:0] taken;
    logic [1:0][1:0] holder;

    if (i_ref_forced) begin
      rank_of[0] = 2'(OFFER_REF);
      rank_of[1] = 2'(OFFER_COL);
      rank_of[2] = 2'(OFFER_ROW);
    end else begin
      rank_of[0] = 2'(OFFER_COL);
      rank_of[1] = 2'(OFFER_ROW);
      rank_of[2] = 2'(OFFER_REF);
    end

    grant      = '0;
    grant_slot = '0;
    taken      = '0;
    holder     = '0;
    for (int r = 0; r < OFFERS; r++) begin
      logic [1:0] k;
      logic       fit0;
      logic       fit1;
      k = rank_of[r];
      fit0 = offer_valid[k] && offer_legal[k][0] && !taken[0]
             && (!taken[1] || pair_ok[k][holder[1]]);
      fit1 = offer_valid[k] && offer_legal[k][1] && !taken[1]
             && (!taken[0] || pair_ok[holder[0]][k]);
      if (fit0) begin
        grant[k]      = 1'b1;
        grant_slot[k] = 1'b0;
        taken[0]      = 1'b1;
        holder[0]     = k;
      end else if (fit1) begin
        grant[k]      = 1'b1;
        grant_slot[k] = 1'b1;
        taken[1]      = 1'b1;
        holder[1]     = k;
      end
    end
  end

  assign o_col_grant = grant[OFFER_COL];
  assign o_row_grant = grant[OFFER_ROW];
  assign o_ref_grant = grant[OFFER_REF];
  assign rd_issue    = grant[OFFER_COL] && (i_col.cmd == CMD_RD);
  assign init_ref_issued = grant[OFFER_REF] && !init_done;

  // ==========================================================================
  // Slots to the PHY
  // ==========================================================================
  always_comb begin
    o_issue_valid = '0;
    o_issue       = '0;
    for (int k = 0; k < OFFERS; k++) begin
      if (grant[k]) begin
        o_issue_valid[grant_slot[k]] = 1'b1;
        o_issue[grant_slot[k]]       = offer[k];
      end
    end
    if (init_valid) begin
      o_issue_valid[0] = 1'b1;
      o_issue[0]       = init_cmd;
    end
  end

  always_comb begin
    issue_kind  = '0;
    issue_bank  = '0;
    issue_group = '0;
    for (int s = 0; s < 2; s++) begin
      for (int k = 0; k < OFFERS; k++) begin
        if (grant[k] && (grant_slot[k] == 1'(s))) begin
          issue_kind[s] |= offer_kind[k];
          issue_bank[s] |= offer_bank_hit[k];
          issue_group[s] |= offer_group_hit[k];
        end
      end
    end
    if (init_valid) begin
      issue_kind[0]  = CMD_KINDS'(1) << init_cmd.cmd;
      issue_bank[0]  = NUM_BANKS'(1) << {init_cmd.bg, init_cmd.ba[BA_USED_W-1:0]};
      issue_group[0] = NUM_BANK_GROUPS'(1) << init_cmd.bg;
    end
  end

  // ==========================================================================
  // Write data, one cycle behind its WR
  // ==========================================================================
  logic wr_issued_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_issued_r <= 1'b0;
    end else begin
      wr_issued_r <= grant[OFFER_COL] && (i_col.cmd == CMD_WR);
    end
  end

  assign o_phy_wr_valid = wr_issued_r;
  assign o_phy_wr_data  = i_wr_data;
  assign o_phy_wr_mask  = i_wr_mask;

  // ==========================================================================
  // Ready bits
  // ==========================================================================
  // The legality flags are already registered and include this cycle's
  // issue, so slot 1 legality is the ready bit.
  always_comb begin
    o_rdy_act   = init_done ? legal_act[1] : '0;
    o_rdy_pre   = init_done ? legal_pre[1] : '0;
    o_rdy_rd    = (init_done && rd_space) ? legal_rd[1] : '0;
    o_rdy_wr    = init_done ? legal_wr[1] : '0;
    o_rdy_refpb = ref_allowed ? legal_refpb[1] : '0;
    o_rdy_refab = ref_allowed && legal_refab[1];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic timer_violation;

  // The check follows the device, which never sees a withdrawn entry
  evn_cmdarb_check #(
      .NUM_BANKS(NUM_BANKS)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_timing     (i_timing),
      .i_checked    (o_ref_run),
      .i_issue_valid(i_ref_withdraw ? '0 : o_issue_valid),
      .i_issue      (o_issue),
      .o_violation  (timer_violation)
  );

  // every issued command meets every timer
  a_timers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !timer_violation);

  // one data burst per cycle
  a_one_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_issue_valid[0] && o_issue_valid[1]
      && (o_issue[0].cmd inside {CMD_RD, CMD_WR})
      && (o_issue[1].cmd inside {CMD_RD, CMD_WR})));

  // grants need offers and two grants need two slots
  a_grant_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_col_grant |-> i_col_valid) and (o_row_grant |-> i_row_valid)
      and (o_ref_grant |-> i_ref_valid));
  a_grant_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(grant) <= 2);
  a_grant_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_col_grant |-> i_col.cmd inside {CMD_RD, CMD_WR})
      and (o_row_grant |-> i_row.cmd inside {CMD_ACT, CMD_PRE}));

  // nothing but the init sequence before it is done
  a_init_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !init_done |-> !o_col_grant && !o_row_grant && (o_rdy_act == '0)
      && (!o_ref_grant || init_ref_open));
  a_init_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    init_valid || (init_running && !init_ref_open) |-> (grant == '0));

  // column commands go to open banks
  a_col_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_grant |-> bank_open[offer_bank[OFFER_COL]]);

  // the refresh bank select matches the offer's fields
  a_ref_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_valid && (i_ref.cmd inside {CMD_PRE, CMD_REFPB})
      |-> i_ref_bank == NUM_BANKS'(1) << offer_bank[OFFER_REF]);

  // a forced refresh that is legal in slot 0 goes out at once
  a_forced_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    offer_valid[OFFER_REF] && i_ref_forced && offer_legal[OFFER_REF][0]
      |-> o_ref_grant);

  // write data follows its WR
  a_wr_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_col_grant && i_col.cmd == CMD_WR) |=> o_phy_wr_valid);

  // only a granted entry, alone in its cycle, is withdrawn
  a_withdraw_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_withdraw |-> o_ref_grant && (i_ref.cmd inside {CMD_PDE, CMD_SRE})
      && (o_issue_valid inside {2'b01, 2'b10}));

  // the cycle after a withdrawal holds the scheduler's commands back
  a_withdraw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    withdrawn_r |-> !o_col_grant && !o_row_grant);
`endif

endmodule
