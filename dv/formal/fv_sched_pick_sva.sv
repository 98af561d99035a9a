// ============================================================================
// fv_sched_pick_sva.sv : offers of the second pick stage
// ============================================================================

module fv_sched_pick_sva
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int RQ_DEPTH   = 64,
    parameter  int WQ_DEPTH   = 64,
    localparam int RQ_IDX_W   = $clog2(RQ_DEPTH),
    localparam int WQ_IDX_W   = $clog2(WQ_DEPTH),
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int AGE_W      = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [3:0]                 i_rd_valid,
    input logic [3:0][  RQ_IDX_W-1:0] i_rd_idx,
    input logic [3:0][BANK_IDX_W-1:0] i_rd_bank,
    input logic [3:0][  NBURST_W-1:0] i_rd_left,
    input logic [3:0]                 i_rd_started,
    input logic [3:0][     AGE_W-1:0] i_rd_age,
    input logic [3:0]                 i_rd_over,
    input logic [3:0]                 i_wr_valid,
    input logic [3:0][  WQ_IDX_W-1:0] i_wr_idx,
    input logic [3:0][BANK_IDX_W-1:0] i_wr_bank,
    input logic [3:0][     AGE_W-1:0] i_wr_age,
    input logic [3:0]                 i_wr_over,
    input logic                       i_drain,

    input logic [7:0]                 i_row_valid,
    input logic [7:0][BANK_IDX_W-1:0] i_row_bank,
    input logic [7:0][     ROW_W-1:0] i_row_row,
    input logic [7:0][     AGE_W-1:0] i_row_age,

    input logic [NUM_BANKS-1:0] i_open,
    input logic [NUM_BANKS-1:0] i_touched,
    input logic [NUM_BANKS-1:0] i_rdy_act,
    input logic [NUM_BANKS-1:0] i_rdy_pre,
    input logic [NUM_BANKS-1:0] i_rdy_rd,
    input logic [NUM_BANKS-1:0] i_rdy_wr,
    input logic [NUM_BANKS-1:0] i_act_block,
    input logic [NUM_BANKS-1:0] i_withhold,
    input logic                 i_piece_busy,

    input logic     o_col_valid,
    input phy_cmd_t o_col,
    input logic     i_col_grant,
    input logic     o_row_valid,
    input phy_cmd_t o_row,

    input logic                o_rd_issue,
    input logic [RQ_IDX_W-1:0] o_rd_issue_idx,
    input logic                o_rd_issue_last,
    input logic [WQ_IDX_W-1:0] o_wr_read_idx,
    input logic                o_wr_issue
);

  localparam int BA_USED_W = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W;
  localparam int IDX_W = (RQ_IDX_W > WQ_IDX_W) ? RQ_IDX_W : WQ_IDX_W;

  function automatic logic [BG_W-1:0] group_of(input logic [BANK_IDX_W-1:0] bank);
    return BG_W'(bank >> BA_USED_W);
  endfunction

  function automatic logic [BANK_IDX_W-1:0] bank_of(input phy_cmd_t cmd);
    return BANK_IDX_W'({cmd.bg, cmd.ba[BA_USED_W-1:0]});
  endfunction

  // ==========================================================================
  // Last column grants
  // ==========================================================================
  logic                  grant_r;
  logic                  grant_wr_r;
  logic [     IDX_W-1:0] grant_idx_r;
  logic [BANK_IDX_W-1:0] grant_bank_r;
  logic                  grant_old_r;
  logic [BANK_IDX_W-1:0] grant_old_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_r          <= 1'b0;
      grant_wr_r       <= 1'b0;
      grant_idx_r      <= '0;
      grant_bank_r     <= '0;
      grant_old_r      <= 1'b0;
      grant_old_bank_r <= '0;
    end else begin
      grant_r          <= o_col_valid && i_col_grant;
      grant_wr_r       <= o_col.cmd == CMD_WR;
      grant_idx_r      <= (o_col.cmd == CMD_WR) ? IDX_W'(o_wr_read_idx) : IDX_W'(o_rd_issue_idx);
      grant_bank_r     <= bank_of(o_col);
      grant_old_r      <= grant_r;
      grant_old_bank_r <= grant_bank_r;
    end
  end

  // ==========================================================================
  // Column candidates
  // ==========================================================================
  // Slots 0 to 3 are the writes and 4 to 7 the reads of bank groups 0 to 3.
  // A candidate is clear when nothing but an older request can keep it from
  // being offered: its bank is not in the two-cycle touched window, a
  // withheld bank only takes the next burst of a piece in progress, writes
  // wait for pieces in progress, its ready bit is set, and it is neither the
  // entry nor the bank group of the last grant.
  logic [7:0]                 cand;
  logic [7:0]                 cand_wr;
  logic [7:0][     IDX_W-1:0] cand_idx;
  logic [7:0][BANK_IDX_W-1:0] cand_bank;
  logic [7:0][     AGE_W-1:0] cand_age;
  logic [7:0]                 cand_over;
  logic [7:0]                 cand_started;
  logic [7:0]                 live;
  logic [7:0]                 clear;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      cand[g]           = i_wr_valid[g];
      cand_wr[g]        = 1'b1;
      cand_idx[g]       = IDX_W'(i_wr_idx[g]);
      cand_bank[g]      = i_wr_bank[g];
      cand_age[g]       = i_wr_age[g];
      cand_over[g]      = i_wr_over[g];
      cand_started[g]   = 1'b0;
      cand[g+4]         = i_rd_valid[g];
      cand_wr[g+4]      = 1'b0;
      cand_idx[g+4]     = IDX_W'(i_rd_idx[g]);
      cand_bank[g+4]    = i_rd_bank[g];
      cand_age[g+4]     = i_rd_age[g];
      cand_over[g+4]    = i_rd_over[g];
      cand_started[g+4] = i_rd_started[g];
    end
    for (int k = 0; k < 8; k++) begin
      live[k] = cand[k] && !i_touched[cand_bank[k]]
                && (!i_withhold[cand_bank[k]] || cand_started[k])
                && !(grant_r && (grant_wr_r == cand_wr[k]) && (grant_idx_r == cand_idx[k]));
      clear[k] = live[k] && !(cand_wr[k] && i_piece_busy)
                 && (cand_wr[k] ? (i_drain || cand_over[k]) : 1'b1)
                 && (cand_wr[k] ? i_rdy_wr[cand_bank[k]] : i_rdy_rd[cand_bank[k]])
                 && !(grant_r && (group_of(grant_bank_r) == BG_W'(k % 4)));
    end
  end

  // The candidate behind the column offer
  logic [      7:0] offered;
  logic             offered_one;
  logic [AGE_W-1:0] offered_age;

  always_comb begin
    offered_age = '0;
    for (int k = 0; k < 8; k++) begin
      offered[k] = o_col_valid && cand[k] && (cand_bank[k] == bank_of(o_col)) &&
          ((o_col.cmd == CMD_WR) == cand_wr[k]) &&
          (cand_wr[k] ?
           (cand_idx[k] == IDX_W'(o_wr_read_idx)) : (cand_idx[k] == IDX_W'(o_rd_issue_idx)));
      offered_age |= offered[k] ? cand_age[k] : '0;
    end
    offered_one = (offered != '0) && ((offered & (offered - 1'b1)) == '0);
  end

  // Older in the pick's order: a higher age, or a write on a tie
  function automatic logic older(input int j, input int k, input logic [7:0][AGE_W-1:0] age);
    return (age[j] > age[k]) || ((age[j] == age[k]) && (j < k));
  endfunction

  // ==========================================================================
  // Column offer of the oldest aged candidate
  // ==========================================================================
  // A clear candidate past the age cap that no live candidate past the cap
  // is older than is offered, or an older candidate or a piece in progress
  // is offered in its place.
  logic [7:0] col_missed;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      logic passed;
      passed = 1'b0;
      for (int j = 0; j < 8; j++) begin
        if (j != k && live[j] && cand_over[j] && older(j, k, cand_age)) begin
          passed = 1'b1;
        end
      end
      col_missed[k] = clear[k] && cand_over[k] && !passed
                      && !(o_col_valid && offered_one && (offered_age >= cand_age[k]));
    end
  end

  // ==========================================================================
  // Row offer
  // ==========================================================================
  // A clear row candidate is offered, or an older one. A precharge also waits
  // while its bank has a column candidate and for two cycles after a column
  // grant to its bank.
  logic [7:0] row_clear;
  logic [7:0] row_match;
  logic [7:0] row_missed;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      logic col_here;
      logic [BANK_IDX_W-1:0] bank;
      bank = i_row_bank[k];
      col_here = 1'b0;
      for (int c = 0; c < 8; c++) begin
        col_here |= cand[c] && (cand_bank[c] == bank);
      end
      row_clear[k] = i_row_valid[k] && !i_touched[bank]
                     && (i_open[bank]
                         ? (i_rdy_pre[bank] && !col_here
                            && !(grant_r && (grant_bank_r == bank))
                            && !(grant_old_r && (grant_old_bank_r == bank)))
                         : (i_rdy_act[bank] && !i_act_block[bank]));
      row_match[k] = o_row_valid && row_clear[k] && (bank_of(o_row) == bank) &&
          (i_open[bank] ?
           (o_row.cmd == CMD_PRE) : (o_row.cmd == CMD_ACT && o_row.row == i_row_row[k]));
    end
    for (int k = 0; k < 8; k++) begin
      logic served;
      served = 1'b0;
      for (int j = 0; j < 8; j++) begin
        served |= row_match[j] && (i_row_age[j] >= i_row_age[k]);
      end
      row_missed[k] = row_clear[k] && !served;
    end
  end

  // ==========================================================================
  // Offers that the queues rely on
  // ==========================================================================
  // A burst issues only from a candidate, with the right last flag, writes
  // only under a drain or past the cap and never beside a piece in progress,
  // and no bank group takes column commands in two cycles running. Row
  // commands go only to untouched banks, an ACT to a closed one and a PRE to
  // an open one.
  logic row_bad;
  logic issue_bad;

  always_comb begin
    logic rd_from;
    logic wr_from;
    rd_from = 1'b0;
    wr_from = 1'b0;
    for (int g = 0; g < 4; g++) begin
      rd_from |= i_rd_valid[g] && (i_rd_idx[g] == o_rd_issue_idx) && (group_of(
          i_rd_bank[g]
      ) == BG_W'(g)) && (o_rd_issue_last == (i_rd_left[g] == NBURST_W'(1)));
      wr_from |= i_wr_valid[g] && (i_wr_idx[g] == o_wr_read_idx) && (group_of(
          i_wr_bank[g]
      ) == BG_W'(g)) && (i_drain || i_wr_over[g]);
    end
    row_bad = i_touched[bank_of(o_row)] || ((o_row.cmd == CMD_ACT) && i_open[bank_of(o_row)]) ||
        ((o_row.cmd == CMD_PRE) && !i_open[bank_of(o_row)]) ||
        !(o_row.cmd inside {CMD_ACT, CMD_PRE});
    issue_bad = (o_row_valid && row_bad)
                || (o_rd_issue && !rd_from)
                || (o_wr_issue && (!wr_from || i_piece_busy))
                || (o_col_valid && grant_r && (group_of(bank_of(o_col)) ==
        group_of(grant_bank_r))) || (o_col_valid && i_withhold[bank_of(o_col)] &&
                                     !(o_col.cmd == CMD_RD && |(offered & cand_started)));
  end

`ifdef FORMAL
  ap_col_offer :
  assert property (@(posedge i_clk) !i_rst_n || col_missed == '0);
  ap_row_offer :
  assert property (@(posedge i_clk) !i_rst_n || row_missed == '0);
  ap_issue :
  assert property (@(posedge i_clk) !i_rst_n || !issue_bad);
`else
  // the oldest clear candidate past the cap is offered, or an older one
  a_col_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_missed == '0);
  a_row_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_missed == '0);

  // bursts issue only from candidates, one bank group per two cycles
  a_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !issue_bad);
`endif

endmodule
