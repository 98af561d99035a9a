// ============================================================================
// evn_sched_pick.sv : second pick stage and command offers
// ============================================================================

module evn_sched_pick
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int RQ_DEPTH   = 64,
    parameter  int WQ_DEPTH   = 64,
    localparam int RQ_IDX_W   = $clog2(RQ_DEPTH),
    localparam int WQ_IDX_W   = $clog2(WQ_DEPTH),
    localparam int IDX_W      = (RQ_IDX_W > WQ_IDX_W) ? RQ_IDX_W : WQ_IDX_W,
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int BA_USED_W  = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W,
    localparam int AGE_W      = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read column candidates
    input logic [3:0]                 i_rd_valid,
    input logic [3:0][  RQ_IDX_W-1:0] i_rd_idx,
    input logic [3:0][BANK_IDX_W-1:0] i_rd_bank,
    input logic [3:0][     COL_W-1:0] i_rd_col,
    input logic [3:0][ROB_LINE_W-1:0] i_rd_tag,
    input logic [3:0][  NBURST_W-1:0] i_rd_left,
    input logic [3:0]                 i_rd_started,
    input logic [3:0][     AGE_W-1:0] i_rd_age,
    input logic [3:0]                 i_rd_over,
    input logic [3:0]                 i_rd_lead,

    // Write column candidates
    input logic [3:0]                 i_wr_valid,
    input logic [3:0][  WQ_IDX_W-1:0] i_wr_idx,
    input logic [3:0][BANK_IDX_W-1:0] i_wr_bank,
    input logic [3:0][     COL_W-1:0] i_wr_col,
    input logic [3:0][     AGE_W-1:0] i_wr_age,
    input logic [3:0]                 i_wr_over,
    input logic [3:0]                 i_wr_lead,
    input logic                       i_drain,

    // Row candidates, writes in 0 to 3 and reads in 4 to 7
    input logic [7:0]                 i_row_valid,
    input logic [7:0][BANK_IDX_W-1:0] i_row_bank,
    input logic [7:0][     ROW_W-1:0] i_row_row,
    input logic [7:0][     AGE_W-1:0] i_row_age,
    input logic [7:0]                 i_row_lead,

    // Next cycle's candidate ages, writes in 0 to 3 and reads in 4 to 7
    input logic [7:0][AGE_W-1:0] i_col_age_nxt,
    input logic [7:0][AGE_W-1:0] i_row_age_nxt,

    // Bank state and arbiter
    input logic [NUM_BANKS-1:0] i_open,
    input logic [NUM_BANKS-1:0] i_touched,
    input logic [NUM_BANKS-1:0] i_keep_open,
    input logic [NUM_BANKS-1:0] i_rdy_act,
    input logic [NUM_BANKS-1:0] i_rdy_pre,
    input logic [NUM_BANKS-1:0] i_rdy_rd,
    input logic [NUM_BANKS-1:0] i_rdy_wr,
    input logic [NUM_BANKS-1:0] i_act_block,
    input logic [NUM_BANKS-1:0] i_withhold,
    input logic                 i_piece_busy,

    // Offers
    output logic     o_col_valid,
    output phy_cmd_t o_col,
    input  logic     i_col_grant,
    output logic     o_row_valid,
    output phy_cmd_t o_row,
    input  logic     i_row_grant,

    // Queue updates
    output logic                  o_rd_issue,
    output logic [  RQ_IDX_W-1:0] o_rd_issue_idx,
    output logic                  o_rd_issue_last,
    output logic [     COL_W-1:0] o_rd_issue_col,
    output logic [ROB_LINE_W-1:0] o_rd_issue_tag,
    output logic [  NBURST_W-1:0] o_rd_issue_left,
    output logic                  o_wr_read,
    output logic [  WQ_IDX_W-1:0] o_wr_read_idx,
    output logic                  o_wr_issue
);

  // ==========================================================================
  // Last column grant
  // ==========================================================================
  // The first stage did not see the burst granted in the previous cycle, so
  // its entry, its bank group and a precharge of its bank are masked here. The
  // first stage sees busy banks one cycle later still, hence the second grant.
  logic                  last_valid_r;
  logic                  last_wr_r;
  logic [     IDX_W-1:0] last_idx_r;
  logic [BANK_IDX_W-1:0] last_bank_r;
  logic                  prev_valid_r;
  logic [BANK_IDX_W-1:0] prev_bank_r;
  logic [      BG_W-1:0] last_bg;

  assign last_bg = BG_W'(last_bank_r >> BA_USED_W);

  // ==========================================================================
  // Age compares
  // ==========================================================================
  // Each pair of candidate ages is compared a cycle ahead, on the ages that
  // the first stage is about to register. The compare sat on the path from
  // the candidate registers through the grant into the refresh ledger and the
  // arbiter's legality, and missed the clock there.
  logic [7:0][7:0] col_gt_r;
  logic [7:0][7:0] row_gt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_gt_r <= '0;
      row_gt_r <= '0;
    end else begin
      for (int k = 0; k < 8; k++) begin
        for (int j = 0; j < 8; j++) begin
          col_gt_r[k][j] <= (i_col_age_nxt[k] > i_col_age_nxt[j]);
          row_gt_r[k][j] <= (i_row_age_nxt[k] > i_row_age_nxt[j]);
        end
      end
    end
  end

  // ==========================================================================
  // Column readiness
  // ==========================================================================
  // A withheld bank takes only the next burst of a piece in progress. A write
  // picked under a drain that has since ended is dropped, so a watermark drain
  // stops exactly at the low watermark. While a request past the age cap is
  // waiting for its ready bit, younger ones are held back, or a read stream
  // would keep restarting the turnaround that holds an old write. Pieces in
  // progress are never held: no write is offered while one is open, since
  // every write restarts the turnaround the piece waits on, and a write past
  // the cap waits for them instead of holding them.
  // Candidates 0 to 3 are writes and 4 to 7 reads, one per bank group.
  logic [7:0]                 col_live;
  logic [7:0]                 col_over;
  logic [7:0]                 col_ok;
  logic [7:0]                 col_cont;
  logic [7:0][     AGE_W-1:0] col_age;
  logic [7:0][BANK_IDX_W-1:0] col_bank;
  logic                       over_live;
  logic [7:0]                 behind_wr;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      col_bank[g] = i_wr_bank[g];
      col_bank[g+4] = i_rd_bank[g];
      col_age[g] = i_wr_age[g];
      col_age[g+4] = i_rd_age[g];
      col_over[g] = i_wr_over[g];
      col_over[g+4] = i_rd_over[g];
      col_cont[g] = 1'b0;
      col_cont[g+4] = i_rd_started[g];
      col_live[g] = i_wr_valid[g]
                    && (i_drain || i_wr_over[g])
                    && !i_touched[i_wr_bank[g]]
                    && !i_withhold[i_wr_bank[g]]
                    && !(last_valid_r && last_wr_r && (last_idx_r == IDX_W'(i_wr_idx[g])));
      col_live[g + 4] = i_rd_valid[g]
                        && !i_touched[i_rd_bank[g]]
                        && (!i_withhold[i_rd_bank[g]] || i_rd_started[g])
                        && !(last_valid_r && !last_wr_r && (last_idx_r == IDX_W'(i_rd_idx[g])));
    end
    over_live = |(col_live & col_over);
    // A new read piece younger than a live write past the cap waits for it
    for (int k = 0; k < 8; k++) begin
      behind_wr[k] = 1'b0;
      if (k >= 4) begin
        for (int j = 0; j < 4; j++) begin
          behind_wr[k] |= col_live[j] && col_over[j] && !col_gt_r[k][j];
        end
      end
    end
    for (int k = 0; k < 8; k++) begin
      col_ok[k] = col_live[k]
                  && (col_cont[k] || ((!over_live || col_over[k]) && !behind_wr[k]))
                  && !((k < 4) && i_piece_busy)
                  && ((k < 4) ? i_rdy_wr[col_bank[k]] : i_rdy_rd[col_bank[k]])
                  && !(last_valid_r && (last_bg == BG_W'(k % 4)));
    end
  end

  // ==========================================================================
  // Row readiness
  // ==========================================================================
  logic [7:0] row_ok;
  logic [7:0] row_act;
  logic [7:0] row_col_clash;

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      row_col_clash[k] = 1'b0;
      for (int c = 0; c < 8; c++) begin
        if ((c < 4) ? i_wr_valid[c%4] : i_rd_valid[c%4]) begin
          row_col_clash[k] |= (col_bank[c] == i_row_bank[k]);
        end
      end
      row_act[k] = !i_open[i_row_bank[k]];
      row_ok[k]  = i_row_valid[k]
                   && !i_touched[i_row_bank[k]]
                   && (row_act[k]
                       ? (i_rdy_act[i_row_bank[k]] && !i_act_block[i_row_bank[k]])
                       : (i_rdy_pre[i_row_bank[k]]
                          && !row_col_clash[k]
                          && !(last_valid_r && (last_bank_r == i_row_bank[k]))
                          && !(prev_valid_r && (prev_bank_r == i_row_bank[k]))));
    end
  end

  // ==========================================================================
  // Oldest ready candidate
  // ==========================================================================
  // Ages tie for a read and a write pushed in one cycle, where the write
  // counts as older, and once ages have stopped at 65,535 cycles, as after a
  // long self-refresh stay. For the second case the first stage marks the
  // oldest entry of each queue and a piece boosted on a held bank, and a
  // mark wins the tie. The marks are registered and sit beside the age
  // compare, off the path through ok.
  // Ages are equal where neither is greater.
  function automatic logic [7:0] oldest(input logic [7:0] ok, input logic [7:0][7:0] gt,
                                        input logic [7:0] lead);
    logic [7:0] win;
    for (int k = 0; k < 8; k++) begin
      win[k] = ok[k];
      for (int j = 0; j < 8; j++) begin
        if (j != k) begin
          if (ok[j] && !(gt[k][j] || (!gt[j][k]
                                      && ((lead[k] && !lead[j])
                                          || ((lead[k] == lead[j]) && (k < j)))))) begin
            win[k] = 1'b0;
          end
        end
      end
    end
    return win;
  endfunction

  logic [7:0] col_win;
  logic [7:0] row_win;
  logic [7:0] col_lead;

  assign col_lead = {i_rd_lead, i_wr_lead};
  assign col_win  = oldest(col_ok, col_gt_r, col_lead);
  assign row_win  = oldest(row_ok, row_gt_r, i_row_lead);

  // ==========================================================================
  // Column offer
  // ==========================================================================
  logic                  col_is_wr;
  logic [BANK_IDX_W-1:0] col_sel_bank;
  logic [  RQ_IDX_W-1:0] rd_sel_idx;
  logic [  WQ_IDX_W-1:0] wr_sel_idx;
  logic [     COL_W-1:0] sel_col;
  logic [ROB_LINE_W-1:0] rd_sel_tag;
  logic [  NBURST_W-1:0] rd_sel_left;

  always_comb begin
    col_is_wr    = |col_win[3:0];
    col_sel_bank = '0;
    rd_sel_idx   = '0;
    wr_sel_idx   = '0;
    sel_col      = '0;
    rd_sel_tag   = '0;
    rd_sel_left  = '0;
    for (int g = 0; g < 4; g++) begin
      if (col_win[g]) begin
        col_sel_bank |= i_wr_bank[g];
        wr_sel_idx |= i_wr_idx[g];
        sel_col |= i_wr_col[g];
      end
      if (col_win[g+4]) begin
        col_sel_bank |= i_rd_bank[g];
        rd_sel_idx |= i_rd_idx[g];
        sel_col |= i_rd_col[g];
        rd_sel_tag |= i_rd_tag[g];
        rd_sel_left |= i_rd_left[g];
      end
    end
  end

  always_comb begin
    o_col_valid = |col_win;
    o_col       = '0;
    o_col.cmd   = col_is_wr ? CMD_WR : CMD_RD;
    o_col.bg    = BG_W'(col_sel_bank >> BA_USED_W);
    o_col.ba    = BA_W'(col_sel_bank[BA_USED_W-1:0]);
    o_col.col   = sel_col;
    o_col.ap    = (col_is_wr || (rd_sel_left == NBURST_W'(1))) && !i_keep_open[col_sel_bank];
    o_col.tag   = col_is_wr ? '0 : rd_sel_tag;
  end

  assign o_rd_issue      = i_col_grant && o_col_valid && !col_is_wr;
  assign o_rd_issue_idx  = rd_sel_idx;
  assign o_rd_issue_last = (rd_sel_left == NBURST_W'(1));
  assign o_rd_issue_col  = sel_col + 1'b1;
  assign o_rd_issue_tag  = rd_sel_tag + 1'b1;
  assign o_rd_issue_left = rd_sel_left - 1'b1;
  assign o_wr_read       = o_col_valid && col_is_wr;
  assign o_wr_read_idx   = wr_sel_idx;
  assign o_wr_issue      = i_col_grant && o_col_valid && col_is_wr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
      last_wr_r    <= 1'b0;
      last_idx_r   <= '0;
      last_bank_r  <= '0;
      prev_valid_r <= 1'b0;
      prev_bank_r  <= '0;
    end else begin
      last_valid_r <= i_col_grant && o_col_valid;
      last_wr_r    <= col_is_wr;
      last_idx_r   <= col_is_wr ? IDX_W'(wr_sel_idx) : IDX_W'(rd_sel_idx);
      last_bank_r  <= col_sel_bank;
      prev_valid_r <= last_valid_r;
      prev_bank_r  <= last_bank_r;
    end
  end

  // ==========================================================================
  // Row offer
  // ==========================================================================
  logic [BANK_IDX_W-1:0] row_sel_bank;
  logic [     ROW_W-1:0] row_sel_row;
  logic                  row_sel_act;

  always_comb begin
    row_sel_bank = '0;
    row_sel_row  = '0;
    row_sel_act  = 1'b0;
    for (int k = 0; k < 8; k++) begin
      if (row_win[k]) begin
        row_sel_bank |= i_row_bank[k];
        row_sel_row |= i_row_row[k];
        row_sel_act |= row_act[k];
      end
    end
  end

  always_comb begin
    o_row_valid = |row_win;
    o_row       = '0;
    o_row.cmd   = row_sel_act ? CMD_ACT : CMD_PRE;
    o_row.bg    = BG_W'(row_sel_bank >> BA_USED_W);
    o_row.ba    = BA_W'(row_sel_bank[BA_USED_W-1:0]);
    o_row.row   = row_sel_act ? row_sel_row : '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic ages_agree;

  always_comb begin
    ages_agree = 1'b1;
    for (int k = 0; k < 8; k++) begin
      for (int j = 0; j < 8; j++) begin
        if ((col_gt_r[k][j] != (col_age[k] > col_age[j]))
            || (row_gt_r[k][j] != (i_row_age[k] > i_row_age[j]))) begin
          ages_agree = 1'b0;
        end
      end
    end
  end

  // the early compares match the registered ages
  a_ages_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ages_agree);
  a_col_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(col_win));
  a_row_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(row_win));
  a_col_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_valid |-> (col_is_wr ? i_rdy_wr[col_sel_bank] : i_rdy_rd[col_sel_bank]));
  a_row_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_valid |-> (row_sel_act ? i_rdy_act[row_sel_bank] : i_rdy_pre[row_sel_bank]));
  a_act_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_row_valid && row_sel_act) |-> !i_act_block[row_sel_bank]);
  a_force_withheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_col_valid && i_withhold[col_sel_bank]) |-> (!col_is_wr && |(col_win[7:4] & i_rd_started)));
  a_col_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_grant |-> o_col_valid);
  a_row_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_grant |-> o_row_valid);
  a_no_same_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_col_valid && last_valid_r) |-> (o_col.bg != last_bg));
`endif

endmodule
