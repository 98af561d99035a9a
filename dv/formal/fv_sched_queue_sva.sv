// ============================================================================
// fv_sched_queue_sva.sv : queue entries, order and first-stage candidates
// ============================================================================

module fv_sched_queue_sva
  import evn_pkg::*;
#(
    parameter  bit WRITE       = 1'b0,
    parameter  int NUM_BANKS   = 16,
    parameter  int DEPTH       = 64,
    parameter  int OTHER_DEPTH = 64,
    localparam int IDX_W       = $clog2(DEPTH),
    localparam int BANK_IDX_W  = $clog2(NUM_BANKS),
    localparam int AGE_W       = 16,
    localparam int COUNT_W     = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [AGE_W-1:0] i_age_cap,
    input logic             i_drain,
    input logic             i_aged_go,

    // Bank state and the other queue
    input logic [  NUM_BANKS-1:0]                 i_open_nxt,
    input logic [  NUM_BANKS-1:0][     ROW_W-1:0] i_row_nxt,
    input logic [OTHER_DEPTH-1:0]                 i_other_valid,
    input logic [OTHER_DEPTH-1:0][BANK_IDX_W-1:0] i_other_bank,
    input logic [OTHER_DEPTH-1:0][     ROW_W-1:0] i_other_row,
    input logic [OTHER_DEPTH-1:0][     AGE_W-1:0] i_other_age,
    input logic [      DEPTH-1:0]                 i_blocking,

    // First pick stage controls
    input logic [NUM_BANKS-1:0] i_withhold,
    input logic [NUM_BANKS-1:0] i_boost,
    input logic [NUM_BANKS-1:0] i_rowable,
    input logic [NUM_BANKS-1:0] i_hold,
    input logic [NUM_BANKS-1:0] i_head_ok,

    // Entries
    input logic [COUNT_W-1:0]                  i_count,
    input logic [  DEPTH-1:0]                  i_valid,
    input logic [  DEPTH-1:0][ BANK_IDX_W-1:0] i_bank,
    input logic [  DEPTH-1:0][      ROW_W-1:0] i_row,
    input logic [  DEPTH-1:0][   NBURST_W-1:0] i_left,
    input logic [  DEPTH-1:0]                  i_started,
    input logic [  DEPTH-1:0][      AGE_W-1:0] i_age,
    input logic [  DEPTH-1:0]                  i_over,
    input logic [  DEPTH-1:0]                  i_hit,
    input logic [  DEPTH-1:0][OTHER_DEPTH-1:0] i_dep,
    input logic [  DEPTH-1:0][      DEPTH-1:0] i_elder,

    // Burst issued from a candidate
    input logic             i_issue,
    input logic [IDX_W-1:0] i_issue_idx,

    // Candidates
    input logic [3:0]                 o_col_valid,
    input logic [3:0][     IDX_W-1:0] o_col_idx,
    input logic [3:0][BANK_IDX_W-1:0] o_col_bank,
    input logic [3:0][  NBURST_W-1:0] o_col_left,
    input logic [3:0]                 o_col_started,
    input logic [3:0][     AGE_W-1:0] o_col_age,
    input logic [3:0]                 o_col_over,
    input logic [3:0]                 o_col_lead,
    input logic [3:0]                 o_row_valid,
    input logic [3:0][BANK_IDX_W-1:0] o_row_bank,
    input logic [3:0][     ROW_W-1:0] o_row_row,
    input logic [3:0][     AGE_W-1:0] o_row_age,
    input logic [3:0]                 o_row_lead
);

  localparam int BA_USED_W = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W;

  function automatic logic [BG_W-1:0] group_of(input logic [BANK_IDX_W-1:0] bank);
    return BG_W'(bank >> BA_USED_W);
  endfunction

  // ==========================================================================
  // Bank state and age cap since each push
  // ==========================================================================
  // The queue sees the next bank state, so the present state is that value
  // one cycle on. The aged flag is checked while the cap has held since the
  // entry was pushed.
  logic                            live_r;
  logic [NUM_BANKS-1:0]            open_r;
  logic [NUM_BANKS-1:0][ROW_W-1:0] row_r;
  logic [    AGE_W-1:0]            cap_r;
  logic [    DEPTH-1:0]            cap_moved_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= 1'b0;
      open_r      <= '0;
      row_r       <= '0;
      cap_r       <= i_age_cap;
      cap_moved_r <= '1;
    end else begin
      live_r <= 1'b1;
      open_r <= i_open_nxt;
      row_r  <= i_row_nxt;
      cap_r  <= i_age_cap;
      for (int e = 0; e < DEPTH; e++) begin
        if (!i_valid[e]) begin
          cap_moved_r[e] <= 1'b0;
        end else if (i_age_cap != cap_r) begin
          cap_moved_r[e] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Entry invariants
  // ==========================================================================
  // Valid entries are counted, a read has bursts left, the aged flag follows
  // the age, the hit flag follows the bank state, the dependencies name
  // exactly the older queued requests of the other queue to the same row (a
  // write pushed with a read counts as older), and entries are ordered by
  // age. A bank group holds at most one piece in progress, a row hit with no
  // dependency whose first burst went two cycles or more after its push.
  logic [COUNT_W-1:0] valid_count;
  logic               count_bad;
  logic [  DEPTH-1:0] entry_bad;
  logic [  DEPTH-1:0] order_bad;
  logic [  DEPTH-1:0] run_bad;
  logic [        3:0] busy_many;
  logic [        3:0] group_busy;

  always_comb begin
    valid_count = '0;
    for (int e = 0; e < DEPTH; e++) begin
      valid_count += COUNT_W'(i_valid[e]);
    end
    count_bad  = (valid_count != i_count) || (32'(i_count) > DEPTH);

    group_busy = '0;
    busy_many  = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (!WRITE && i_valid[e] && i_started[e]) begin
        busy_many[group_of(i_bank[e])] |= group_busy[group_of(i_bank[e])];
        group_busy[group_of(i_bank[e])] = 1'b1;
      end
    end

    for (int e = 0; e < DEPTH; e++) begin
      entry_bad[e] = 1'b0;
      order_bad[e] = 1'b0;
      run_bad[e] = !WRITE && i_valid[e] && i_started[e]
                   && (!i_hit[e] || (|i_dep[e]) || (i_age[e] < AGE_W'(2)));
      if (i_valid[e]) begin
        entry_bad[e] |= !WRITE && (i_left[e] == '0);
        entry_bad[e] |= !cap_moved_r[e] && (i_age_cap == cap_r)
                        && (i_over[e] != ((i_age[e] > i_age_cap) || (i_age_cap == '0)));
        entry_bad[e] |= (i_hit[e] != (open_r[i_bank[e]] && (row_r[i_bank[e]] == i_row[e])));
        for (int o = 0; o < OTHER_DEPTH; o++) begin
          entry_bad[e] |= i_dep[e][o]
                          && !(i_other_valid[o] && (i_other_bank[o] == i_bank[e])
                               && (i_other_row[o] == i_row[e]));
          entry_bad[e] |= i_dep[e][o]
                          && !(WRITE ? ((i_other_age[o] > i_age[e])
                                        || ((i_other_age[o] == '1) && (i_age[e] == '1)))
                                     : (i_other_age[o] >= i_age[e]));
          entry_bad[e] |= !i_dep[e][o] && i_other_valid[o] && (i_other_bank[o] == i_bank[e])
                          && (i_other_row[o] == i_row[e])
                          && ((i_other_age[o] > i_age[e])
                              || (!WRITE && (i_other_age[o] == i_age[e]) && (i_age[e] != '1)));
        end
        for (int j = 0; j < DEPTH; j++) begin
          if (j != e && i_valid[j] && i_elder[e][j]) begin
            order_bad[e] |= !((i_age[j] > i_age[e]) || ((i_age[e] == '1) && (i_age[j] == '1)));
          end
        end
      end
    end
  end

  // ==========================================================================
  // First-stage candidates
  // ==========================================================================
  // The column candidate of a bank group is its oldest entry that may take a
  // column command: eligible under the drain rules, a row hit, and on a bank
  // that is neither withheld nor held for another head, or the piece in
  // progress. The row candidate is the oldest eligible miss on a bank that
  // may take a row command. A piece in progress on a withheld bank is offered
  // at the top age.
  logic [DEPTH-1:0] head;
  logic [DEPTH-1:0] queue_first;
  logic [DEPTH-1:0] eligible;
  logic [DEPTH-1:0] col_ok;
  logic [DEPTH-1:0] row_ok;
  logic [DEPTH-1:0] col_top;
  logic [DEPTH-1:0] row_top;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      logic older_here;
      older_here = 1'b0;
      for (int j = 0; j < DEPTH; j++) begin
        older_here |= (j != e) && i_valid[j] && (i_bank[j] == i_bank[e]) && i_elder[e][j];
      end
      head[e] = i_valid[e] && !older_here && i_head_ok[i_bank[e]];
      queue_first[e] = i_valid[e];
      for (int j = 0; j < DEPTH; j++) begin
        queue_first[e] &= !((j != e) && i_valid[j] && i_elder[e][j]);
      end
      if (WRITE) begin
        eligible[e] = i_valid[e] && !(|i_dep[e]) && (i_drain || i_over[e]);
        col_ok[e] = eligible[e] && i_hit[e] && !i_withhold[i_bank[e]]
                    && (!i_hold[i_bank[e]] || head[e]);
      end else begin
        eligible[e] = i_valid[e] && !(|i_dep[e])
                      && (!i_drain || (i_over[e] && i_aged_go) || i_blocking[e] || i_started[e]);
        col_ok[e] = eligible[e] && i_hit[e]
                    && ((!i_withhold[i_bank[e]] && (!i_hold[i_bank[e]] || head[e])) || i_started[e])
                    && (i_started[e] || !group_busy[group_of(i_bank[e])]);
      end
      row_ok[e] = eligible[e] && !i_hit[e] && i_rowable[i_bank[e]]
                  && (!i_hold[i_bank[e]] || head[e]);
    end
    for (int e = 0; e < DEPTH; e++) begin
      col_top[e] = col_ok[e];
      row_top[e] = row_ok[e];
      for (int j = 0; j < DEPTH; j++) begin
        if (j != e && group_of(i_bank[j]) == group_of(i_bank[e]) && i_elder[e][j]) begin
          col_top[e] &= !col_ok[j];
          row_top[e] &= !row_ok[j];
        end
      end
    end
  end

  // Expected candidates, one cycle ahead of the registers
  logic [3:0]                 exp_col_valid;
  logic [3:0][     IDX_W-1:0] exp_col_idx;
  logic [3:0][BANK_IDX_W-1:0] exp_col_bank;
  logic [3:0][  NBURST_W-1:0] exp_col_left;
  logic [3:0]                 exp_col_started;
  logic [3:0][     AGE_W-1:0] exp_col_age;
  logic [3:0]                 exp_col_over;
  logic [3:0]                 exp_col_lead;
  logic [3:0]                 exp_row_lead;
  logic [3:0]                 exp_col_lead_r;
  logic [3:0]                 exp_row_lead_r;
  logic [3:0]                 exp_row_valid;
  logic [3:0][BANK_IDX_W-1:0] exp_row_bank;
  logic [3:0][     ROW_W-1:0] exp_row_row;
  logic [3:0][     AGE_W-1:0] exp_row_age;
  logic [3:0]                 exp_col_valid_r;
  logic [3:0][     IDX_W-1:0] exp_col_idx_r;
  logic [3:0][BANK_IDX_W-1:0] exp_col_bank_r;
  logic [3:0][  NBURST_W-1:0] exp_col_left_r;
  logic [3:0]                 exp_col_started_r;
  logic [3:0][     AGE_W-1:0] exp_col_age_r;
  logic [3:0]                 exp_col_over_r;
  logic [3:0]                 exp_row_valid_r;
  logic [3:0][BANK_IDX_W-1:0] exp_row_bank_r;
  logic [3:0][     ROW_W-1:0] exp_row_row_r;
  logic [3:0][     AGE_W-1:0] exp_row_age_r;

  always_comb begin
    exp_col_valid   = '0;
    exp_col_idx     = '0;
    exp_col_bank    = '0;
    exp_col_left    = '0;
    exp_col_started = '0;
    exp_col_age     = '0;
    exp_col_over    = '0;
    exp_col_lead    = '0;
    exp_row_lead    = '0;
    exp_row_valid   = '0;
    exp_row_bank    = '0;
    exp_row_row     = '0;
    exp_row_age     = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (col_top[e]) begin
        exp_col_valid[group_of(i_bank[e])] = 1'b1;
        exp_col_idx[group_of(i_bank[e])] = IDX_W'(e);
        exp_col_bank[group_of(i_bank[e])] = i_bank[e];
        exp_col_left[group_of(i_bank[e])] = WRITE ? '0 : i_left[e];
        exp_col_started[group_of(i_bank[e])] = !WRITE && i_started[e];
        exp_col_age[group_of(i_bank[e])] = (!WRITE && i_started[e] && i_boost[i_bank[e]]) ? '1 :
            i_age[e];
        exp_col_over[group_of(i_bank[e])] = i_over[e];
        exp_col_lead[group_of(i_bank[e])] = (!WRITE && i_started[e] && i_boost[i_bank[e]]) ||
            (queue_first[e] && i_age[e] == '1);
      end
      if (row_top[e]) begin
        exp_row_valid[group_of(i_bank[e])] = 1'b1;
        exp_row_bank[group_of(i_bank[e])]  = i_bank[e];
        exp_row_row[group_of(i_bank[e])]   = i_row[e];
        exp_row_age[group_of(i_bank[e])]   = i_age[e];
        exp_row_lead[group_of(i_bank[e])]  = queue_first[e] && i_age[e] == '1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    exp_col_valid_r   <= exp_col_valid;
    exp_col_idx_r     <= exp_col_idx;
    exp_col_bank_r    <= exp_col_bank;
    exp_col_left_r    <= exp_col_left;
    exp_col_started_r <= exp_col_started;
    exp_col_age_r     <= exp_col_age;
    exp_col_over_r    <= exp_col_over;
    exp_col_lead_r    <= exp_col_lead;
    exp_row_lead_r    <= exp_row_lead;
    exp_row_valid_r   <= exp_row_valid;
    exp_row_bank_r    <= exp_row_bank;
    exp_row_row_r     <= exp_row_row;
    exp_row_age_r     <= exp_row_age;
  end

  // ==========================================================================
  // Candidates against the entries
  // ==========================================================================
  // The candidate registers hold entries as they were a cycle ago. Each
  // still names its entry, one cycle older with the same bank and bursts,
  // unless its burst issued in that cycle, and a piece in progress is its
  // group's column candidate. Unlike cand, this holds in the state alone, so
  // an induction step cannot start from candidates no queue could form.
  logic             issue_r;
  logic [IDX_W-1:0] issue_idx_r;
  logic [      3:0] stale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r     <= 1'b0;
      issue_idx_r <= '0;
    end else begin
      issue_r     <= i_issue;
      issue_idx_r <= i_issue_idx;
    end
  end

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      logic [IDX_W-1:0] idx;
      logic             just;
      logic             row_found;
      idx = o_col_idx[g];
      just = issue_r && (issue_idx_r == idx);
      stale[g] = 1'b0;
      if (o_col_valid[g]) begin
        if (WRITE) begin
          stale[g] = just ? i_valid[idx] : !i_valid[idx];
        end else if (just) begin
          stale[g] = (o_col_left[g] == NBURST_W'(1)) ? i_valid[idx]
              : !(i_valid[idx] && i_started[idx] && (i_left[idx] == o_col_left[g] - 1'b1));
        end else begin
          stale[g] = !i_valid[idx] || (i_left[idx] != o_col_left[g])
                     || (i_started[idx] != o_col_started[g]);
        end
        if (i_valid[idx]) begin
          stale[g] |= i_bank[idx] != o_col_bank[g];
          stale[g] |= (o_col_age[g] != '1) ? (i_age[idx] != o_col_age[g] + 1'b1)
              : !((i_age[idx] == '1) || (!WRITE && o_col_started[g]));
          stale[g] |= (i_age_cap == cap_r) && (o_col_age[g] != '1)
                      && (o_col_over[g] != ((o_col_age[g] > i_age_cap) || (i_age_cap == '0)));
        end
      end
      row_found = 1'b0;
      for (int e = 0; e < DEPTH; e++) begin
        row_found |= (i_valid[e] || (issue_r && (issue_idx_r == IDX_W'(e))))
                     && (i_bank[e] == o_row_bank[g]) && (i_row[e] == o_row_row[g])
                     && ((o_row_age[g] != '1) ? (i_age[e] == o_row_age[g] + 1'b1)
                                              : (i_age[e] == '1));
      end
      stale[g] |= o_row_valid[g] && !row_found;
    end

    // A piece in progress is always its bank group's column candidate
    for (int e = 0; e < DEPTH; e++) begin
      logic [BG_W-1:0] group;
      group = group_of(i_bank[e]);
      if (!WRITE && i_valid[e] && i_started[e] && !(issue_r && (issue_idx_r == IDX_W'(e)))) begin
        stale[group] |= !o_col_valid[group] || (o_col_idx[group] != IDX_W'(e));
      end
    end
  end

  logic [3:0] cand_bad;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      logic col_wrong;
      logic row_wrong;
      col_wrong = (o_col_idx[g] != exp_col_idx_r[g]) || (o_col_bank[g] != exp_col_bank_r[g])
                  || (o_col_started[g] != exp_col_started_r[g])
                  || (o_col_age[g] != exp_col_age_r[g]) || (o_col_over[g] != exp_col_over_r[g])
                  || (!WRITE && (o_col_left[g] != exp_col_left_r[g]))
                  || (o_col_lead[g] != exp_col_lead_r[g]);
      row_wrong = (o_row_bank[g] != exp_row_bank_r[g]) || (o_row_row[g] != exp_row_row_r[g])
                  || (o_row_age[g] != exp_row_age_r[g]) || (o_row_lead[g] != exp_row_lead_r[g]);
      cand_bad[g] = (o_col_valid[g] && (group_of(o_col_bank[g]) != BG_W'(g))) ||
          (o_row_valid[g] && (group_of(o_row_bank[g]) != BG_W'(g)));
      if (live_r) begin
        cand_bad[g] |= (o_col_valid[g] != exp_col_valid_r[g])
                       || (o_row_valid[g] != exp_row_valid_r[g])
                       || (o_col_valid[g] && col_wrong) || (o_row_valid[g] && row_wrong);
      end
    end
  end

`ifdef FORMAL
  ap_count :
  assert property (@(posedge i_clk) !i_rst_n || !count_bad);
  ap_entry :
  assert property (@(posedge i_clk) !i_rst_n || entry_bad == '0);
  ap_run :
  assert property (@(posedge i_clk) !i_rst_n || (busy_many == '0 && run_bad == '0));
  ap_order :
  assert property (@(posedge i_clk) !i_rst_n || order_bad == '0);
  ap_cand :
  assert property (@(posedge i_clk) !i_rst_n || cand_bad == '0);
  ap_picked :
  assert property (@(posedge i_clk) !i_rst_n || stale == '0);
`else
  // entries are counted, flagged and ordered by age
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !count_bad);
  a_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_bad == '0);
  a_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_many == '0 && run_bad == '0);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_bad == '0);

  // each bank group's candidates are its oldest eligible entries
  a_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cand_bad == '0);

  // candidates still match their entries one cycle on
  a_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale == '0);
`endif

endmodule
