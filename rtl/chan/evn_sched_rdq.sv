// ============================================================================
// evn_sched_rdq.sv : scheduler read queue and first pick stage
// ============================================================================

module evn_sched_rdq
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int DEPTH      = 64,
    parameter  int WQ_DEPTH   = 64,
    localparam int IDX_W      = $clog2(DEPTH),
    localparam int WQ_IDX_W   = $clog2(WQ_DEPTH),
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int BA_USED_W  = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W,
    localparam int AGE_W      = 16,
    localparam int COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [AGE_W-1:0] i_age_cap,
    input  logic             i_drain,
    input  logic             i_aged_go,
    input  logic             i_mark,
    output logic             o_marked,

    // Push and credit
    input  logic                    i_push,
    input  rd_piece_t               i_piece,
    output logic                    o_credit,
    output logic      [COUNT_W-1:0] o_count,
    output logic      [COUNT_W-1:0] o_count_nxt,

    // Bank state
    input logic [NUM_BANKS-1:0]                 i_open_nxt,
    input logic [NUM_BANKS-1:0][     ROW_W-1:0] i_row_nxt,
    input logic [          1:0]                 i_act_valid,
    input logic [          1:0][BANK_IDX_W-1:0] i_act_bank,
    input logic [          1:0][     ROW_W-1:0] i_act_row,
    input logic [NUM_BANKS-1:0]                 i_close,

    // Write queue view
    input logic [  WQ_DEPTH-1:0]                 i_wq_valid,
    input logic [  WQ_DEPTH-1:0][BANK_IDX_W-1:0] i_wq_bank,
    input logic [  WQ_DEPTH-1:0][     ROW_W-1:0] i_wq_row,
    input logic                                  i_wq_push,
    input logic [  WQ_IDX_W-1:0]                 i_wq_push_idx,
    input logic [BANK_IDX_W-1:0]                 i_wq_push_bank,
    input logic [     ROW_W-1:0]                 i_wq_push_row,
    input logic                                  i_wq_issue,
    input logic [  WQ_IDX_W-1:0]                 i_wq_issue_idx,
    input logic [     DEPTH-1:0]                 i_blocking,

    // First pick stage controls
    input logic [NUM_BANKS-1:0] i_withhold,
    input logic [NUM_BANKS-1:0] i_rowable,
    input logic [NUM_BANKS-1:0] i_hold,
    input logic [NUM_BANKS-1:0] i_head_ok,

    // Column candidates per bank group
    output logic [3:0]                 o_col_valid,
    output logic [3:0][     IDX_W-1:0] o_col_idx,
    output logic [3:0][BANK_IDX_W-1:0] o_col_bank,
    output logic [3:0][     COL_W-1:0] o_col_col,
    output logic [3:0][ROB_LINE_W-1:0] o_col_tag,
    output logic [3:0][  NBURST_W-1:0] o_col_left,
    output logic [3:0]                 o_col_started,
    output logic [3:0][     AGE_W-1:0] o_col_age,
    output logic [3:0]                 o_col_over,
    output logic [3:0]                 o_col_lead,
    output logic [3:0][     AGE_W-1:0] o_col_age_nxt,

    // Row candidates per bank group
    output logic [3:0]                 o_row_valid,
    output logic [3:0][BANK_IDX_W-1:0] o_row_bank,
    output logic [3:0][     ROW_W-1:0] o_row_row,
    output logic [3:0][     AGE_W-1:0] o_row_age,
    output logic [3:0]                 o_row_lead,
    output logic [3:0][     AGE_W-1:0] o_row_age_nxt,

    // Burst issued by the second stage
    input logic                  i_issue,
    input logic [     IDX_W-1:0] i_issue_idx,
    input logic                  i_issue_last,
    input logic [     COL_W-1:0] i_issue_col,
    input logic [ROB_LINE_W-1:0] i_issue_tag,
    input logic [  NBURST_W-1:0] i_issue_left,

    // Entry view
    output logic [DEPTH-1:0]                 o_valid,
    output logic [DEPTH-1:0]                 o_started,
    output logic [DEPTH-1:0][BANK_IDX_W-1:0] o_bank,
    output logic [DEPTH-1:0][     ROW_W-1:0] o_row,
    output logic [DEPTH-1:0]                 o_waiting,
    output logic [DEPTH-1:0][     AGE_W-1:0] o_age,

    // Per-bank summaries
    output logic [NUM_BANKS-1:0]            o_pending,
    output logic [NUM_BANKS-1:0]            o_busy,
    output logic [NUM_BANKS-1:0]            o_hit_one,
    output logic [NUM_BANKS-1:0]            o_hit_two,
    output logic [NUM_BANKS-1:0]            o_over_miss,
    output logic [NUM_BANKS-1:0]            o_over_hit,
    output logic [NUM_BANKS-1:0]            o_hit_ready,
    output logic [NUM_BANKS-1:0][AGE_W-1:0] o_first_age,
    output logic [NUM_BANKS-1:0]            o_first_hit,
    output logic [NUM_BANKS-1:0]            o_bank_blocking,
    output logic [NUM_BANKS-1:0]            o_oldest_bank,
    output logic [    AGE_W-1:0]            o_oldest_age
);

  // ==========================================================================
  // Entries
  // ==========================================================================
  logic [     DEPTH-1:0]                 valid_r;
  logic [     DEPTH-1:0][BANK_IDX_W-1:0] bank_r;
  logic [     DEPTH-1:0][ NUM_BANKS-1:0] bank_hot_r;
  logic [     DEPTH-1:0][     ROW_W-1:0] row_r;
  logic [     DEPTH-1:0][     COL_W-1:0] col_r;
  logic [     DEPTH-1:0][ROB_LINE_W-1:0] tag_r;
  logic [     DEPTH-1:0][  NBURST_W-1:0] left_r;
  logic [     DEPTH-1:0]                 started_r;
  logic [     DEPTH-1:0][     AGE_W-1:0] age_r;
  logic [     DEPTH-1:0]                 over_r;
  logic [     DEPTH-1:0]                 mark_r;
  logic [     DEPTH-1:0]                 hit_r;
  logic [     DEPTH-1:0][  WQ_DEPTH-1:0] dep_r;
  logic [   COUNT_W-1:0]                 count_r;
  logic                                  credit_r;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  logic [     IDX_W-1:0]                 alloc_idx;
  logic [BANK_IDX_W-1:0]                 push_bank;
  logic                                  push_hit;

  // Lowest free entry, isolated with a carry so the search is not a chain
  logic [     DEPTH-1:0]                 free_first;

  assign free_first = ~valid_r & (valid_r + 1'b1);

  always_comb begin
    alloc_idx = '0;
    for (int e = 0; e < DEPTH; e++) begin
      alloc_idx |= free_first[e] ? IDX_W'(e) : '0;
    end
  end

  assign push_bank = BANK_IDX_W'({i_piece.bg, i_piece.ba[BA_USED_W-1:0]});
  assign push_hit  = i_open_nxt[push_bank] && (i_row_nxt[push_bank] == i_piece.row);

  // ==========================================================================
  // Older writes to the same row
  // ==========================================================================
  logic [WQ_DEPTH-1:0] push_dep;

  always_comb begin
    for (int w = 0; w < WQ_DEPTH; w++) begin
      push_dep[w] = (i_wq_valid[w]
                     && !(i_wq_issue && (i_wq_issue_idx == WQ_IDX_W'(w)))
                     && (i_wq_bank[w] == push_bank)
                     && (i_wq_row[w] == i_piece.row))
                    || (i_wq_push
                        && (i_wq_push_idx == WQ_IDX_W'(w))
                        && (i_wq_push_bank == push_bank)
                        && (i_wq_push_row == i_piece.row));
    end
  end

  // ==========================================================================
  // Entry update
  // ==========================================================================
  logic [DEPTH-1:0] hit_nxt;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      hit_nxt[e] = hit_r[e];
      if (i_close[bank_r[e]]) begin
        hit_nxt[e] = 1'b0;
      end
      for (int s = 0; s < 2; s++) begin
        if (i_act_valid[s] && (i_act_bank[s] == bank_r[e])) begin
          hit_nxt[e] = (i_act_row[s] == row_r[e]);
        end
      end
    end
  end

  // Entry flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      started_r <= '0;
      over_r    <= '0;
      mark_r    <= '0;
      hit_r     <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        over_r[e] <= valid_r[e] && (age_r[e] >= i_age_cap);
        hit_r[e]  <= hit_nxt[e];

        // Drain hold expiry
        if (i_mark) begin
          mark_r[e] <= valid_r[e] && over_r[e];
        end

        // Burst issued
        if (i_issue && (i_issue_idx == IDX_W'(e))) begin
          if (i_issue_last) begin
            valid_r[e] <= 1'b0;
            mark_r[e]  <= 1'b0;
          end
          started_r[e] <= 1'b1;
        end

        // Push
        if (i_push && (alloc_idx == IDX_W'(e))) begin
          valid_r[e]   <= 1'b1;
          started_r[e] <= 1'b0;
          over_r[e]    <= (i_age_cap == '0);
          hit_r[e]     <= push_hit;
        end
      end
    end
  end

  // Entry fields
  // Every reader of these fields is gated by the valid bit, so they take no
  // reset. Their reset loaded the reset input with thousands of flops per
  // queue and missed the clock in the shipped build.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      // Age
      if (valid_r[e] && (age_r[e] != '1)) begin
        age_r[e] <= age_r[e] + 1'b1;
      end

      // Write issued
      for (int w = 0; w < WQ_DEPTH; w++) begin
        if (i_wq_issue && (i_wq_issue_idx == WQ_IDX_W'(w))) begin
          dep_r[e][w] <= 1'b0;
        end
      end

      // Burst issued
      if (i_issue && (i_issue_idx == IDX_W'(e))) begin
        col_r[e]  <= i_issue_col;
        tag_r[e]  <= i_issue_tag;
        left_r[e] <= i_issue_left;
      end

      // Push
      if (i_push && (alloc_idx == IDX_W'(e))) begin
        bank_r[e]     <= push_bank;
        bank_hot_r[e] <= NUM_BANKS'(1) << push_bank;
        row_r[e]      <= i_piece.row;
        col_r[e]      <= i_piece.col;
        tag_r[e]      <= i_piece.tag;
        left_r[e]     <= i_piece.count;
        age_r[e]      <= '0;
        dep_r[e]      <= push_dep;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      credit_r <= 1'b0;
    end else begin
      count_r  <= o_count_nxt;
      credit_r <= i_issue && i_issue_last;
    end
  end

  assign o_count_nxt = count_r + COUNT_W'(i_push) - COUNT_W'(i_issue && i_issue_last);
  assign o_credit    = credit_r;
  assign o_count     = count_r;
  assign o_valid     = valid_r;
  assign o_started   = started_r;
  assign o_bank      = bank_r;
  assign o_row       = row_r;
  assign o_age       = age_r;
  assign o_marked    = |mark_r;

  // ==========================================================================
  // Oldest per bank
  // ==========================================================================
  logic [DEPTH-1:0][DEPTH-1:0] elder;
  logic [DEPTH-1:0][DEPTH-1:0] same_group;
  logic [DEPTH-1:0]            first;
  logic [DEPTH-1:0]            head;

  evn_sched_order #(
      .NUM_BANKS(NUM_BANKS),
      .DEPTH    (DEPTH)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_push_idx  (alloc_idx),
      .i_valid     (valid_r),
      .i_bank      (bank_r),
      .i_head_ok   (i_head_ok),
      .o_elder     (elder),
      .o_same_group(same_group),
      .o_first     (first),
      .o_head      (head)
  );

  // Oldest read of the channel
  logic [DEPTH-1:0][DEPTH-1:0] any_pair;
  logic [DEPTH-1:0]            oldest;

  assign any_pair = '1;

  evn_sched_oldest #(
      .DEPTH(DEPTH)
  ) u_oldest (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cand (valid_r),
      .i_elder(elder),
      .i_same (any_pair),
      .o_win  (oldest)
  );

  // ==========================================================================
  // Eligibility
  // ==========================================================================
  // Outside a drain every read may go. During a drain only pieces in progress
  // and reads that hold back a write may go, and reads past the age cap once
  // the drain hold is spent. A held bank starts a piece, precharges or
  // activates only for its head. A piece in progress is the only column
  // candidate of its bank group, since the second stage holds writes until it
  // ends.
  logic [DEPTH-1:0] eligible;
  logic [DEPTH-1:0] col_ok;
  logic [DEPTH-1:0] col_cand;
  logic [DEPTH-1:0] row_ok;
  logic [      3:0] group_busy;

  always_comb begin
    group_busy = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (valid_r[e] && started_r[e]) begin
        group_busy[BG_W'(bank_r[e]>>BA_USED_W)] = 1'b1;
      end
    end
    for (int e = 0; e < DEPTH; e++) begin
      o_waiting[e] = |dep_r[e];
      eligible[e]  = valid_r[e] && !o_waiting[e]
                     && (!i_drain || (over_r[e] && i_aged_go) || i_blocking[e] || started_r[e]);
      col_ok[e] = eligible[e] && hit_r[e]
                  && ((!i_withhold[bank_r[e]] && (!i_hold[bank_r[e]] || head[e])) || started_r[e]);
      row_ok[e] = eligible[e] && !hit_r[e] && i_rowable[bank_r[e]]
                  && (!i_hold[bank_r[e]] || head[e]);
      col_cand[e] = col_ok[e] && (started_r[e] || !group_busy[BG_W'(bank_r[e]>>BA_USED_W)]);
    end
  end

  // ==========================================================================
  // Oldest per bank group
  // ==========================================================================
  logic [DEPTH-1:0] col_win;
  logic [DEPTH-1:0] row_win;

  evn_sched_oldest #(
      .DEPTH(DEPTH)
  ) u_col_oldest (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cand (col_cand),
      .i_elder(elder),
      .i_same (same_group),
      .o_win  (col_win)
  );

  evn_sched_oldest #(
      .DEPTH(DEPTH)
  ) u_row_oldest (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cand (row_ok),
      .i_elder(elder),
      .i_same (same_group),
      .o_win  (row_win)
  );

  // ==========================================================================
  // Candidate registers
  // ==========================================================================
  // A piece in progress on a forced or held bank is offered as the oldest, so
  // the bank closes after its bursts at tCCD_L whatever older pieces other
  // bank groups hold.
  logic [DEPTH-1:0] boost;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      boost[e] = started_r[e] && i_withhold[bank_r[e]];
    end
  end

  logic [3:0]                 col_valid_nxt;
  logic [3:0][     IDX_W-1:0] col_idx_nxt;
  logic [3:0][BANK_IDX_W-1:0] col_bank_nxt;
  logic [3:0][     COL_W-1:0] col_col_nxt;
  logic [3:0][ROB_LINE_W-1:0] col_tag_nxt;
  logic [3:0][  NBURST_W-1:0] col_left_nxt;
  logic [3:0]                 col_started_nxt;
  logic [3:0][     AGE_W-1:0] col_age_nxt;
  logic [3:0]                 col_over_nxt;
  logic [3:0]                 col_lead_nxt;
  logic [3:0]                 row_valid_nxt;
  logic [3:0][BANK_IDX_W-1:0] row_bank_nxt;
  logic [3:0][     ROW_W-1:0] row_row_nxt;
  logic [3:0][     AGE_W-1:0] row_age_nxt;
  logic [3:0]                 row_lead_nxt;

  always_comb begin
    col_valid_nxt   = '0;
    col_idx_nxt     = '0;
    col_bank_nxt    = '0;
    col_col_nxt     = '0;
    col_tag_nxt     = '0;
    col_left_nxt    = '0;
    col_started_nxt = '0;
    col_age_nxt     = '0;
    col_over_nxt    = '0;
    col_lead_nxt    = '0;
    row_valid_nxt   = '0;
    row_bank_nxt    = '0;
    row_row_nxt     = '0;
    row_age_nxt     = '0;
    row_lead_nxt    = '0;
    for (int g = 0; g < 4; g++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (col_win[e] && (BG_W'(bank_r[e] >> BA_USED_W) == BG_W'(g))) begin
          col_valid_nxt[g] = 1'b1;
          col_idx_nxt[g] |= IDX_W'(e);
          col_bank_nxt[g] |= bank_r[e];
          col_col_nxt[g] |= col_r[e];
          col_tag_nxt[g] |= tag_r[e];
          col_left_nxt[g] |= left_r[e];
          col_started_nxt[g] |= started_r[e];
          col_age_nxt[g] |= boost[e] ? '1 : age_r[e];
          col_over_nxt[g] |= over_r[e];
          col_lead_nxt[g] |= boost[e] || (oldest[e] && (age_r[e] == '1));
        end
        if (row_win[e] && (BG_W'(bank_r[e] >> BA_USED_W) == BG_W'(g))) begin
          row_valid_nxt[g] = 1'b1;
          row_bank_nxt[g] |= bank_r[e];
          row_row_nxt[g] |= row_r[e];
          row_age_nxt[g] |= age_r[e];
          row_lead_nxt[g] |= oldest[e] && (age_r[e] == '1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_col_valid   <= '0;
      o_col_idx     <= '0;
      o_col_bank    <= '0;
      o_col_col     <= '0;
      o_col_tag     <= '0;
      o_col_left    <= '0;
      o_col_started <= '0;
      o_col_age     <= '0;
      o_col_over    <= '0;
      o_col_lead    <= '0;
      o_row_valid   <= '0;
      o_row_bank    <= '0;
      o_row_row     <= '0;
      o_row_age     <= '0;
      o_row_lead    <= '0;
    end else begin
      o_col_valid   <= col_valid_nxt;
      o_col_idx     <= col_idx_nxt;
      o_col_bank    <= col_bank_nxt;
      o_col_col     <= col_col_nxt;
      o_col_tag     <= col_tag_nxt;
      o_col_left    <= col_left_nxt;
      o_col_started <= col_started_nxt;
      o_col_age     <= col_age_nxt;
      o_col_over    <= col_over_nxt;
      o_col_lead    <= col_lead_nxt;
      o_row_valid   <= row_valid_nxt;
      o_row_bank    <= row_bank_nxt;
      o_row_row     <= row_row_nxt;
      o_row_age     <= row_age_nxt;
      o_row_lead    <= row_lead_nxt;
    end
  end

  // The second stage compares next cycle's ages ahead of its registers
  assign o_col_age_nxt = col_age_nxt;
  assign o_row_age_nxt = row_age_nxt;

  // ==========================================================================
  // Per-bank summaries
  // ==========================================================================
  logic [NUM_BANKS-1:0][DEPTH-1:0] in_bank;
  logic [NUM_BANKS-1:0][DEPTH-1:0] bank_hits;

  // The summaries read a one-hot copy of each entry's bank. The encoded
  // field drove 38 loads here, on the path through the refresh offer and
  // the arbiter's grant into the timers, and missed the clock.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < DEPTH; e++) begin
        in_bank[b][e] = valid_r[e] && bank_hot_r[e][b];
      end
      bank_hits[b]       = in_bank[b] & hit_r;
      o_pending[b]       = |in_bank[b];
      o_busy[b]          = |(in_bank[b] & started_r);
      o_over_miss[b]     = |(in_bank[b] & over_r & ~hit_r);
      o_over_hit[b]      = |(bank_hits[b] & over_r);
      o_hit_ready[b]     = |(in_bank[b] & col_ok);
      o_hit_one[b]       = |bank_hits[b];
      o_hit_two[b]       = |(bank_hits[b] & (bank_hits[b] - 1'b1));
      o_first_hit[b]     = |(bank_hits[b] & first);
      o_bank_blocking[b] = |(in_bank[b] & i_blocking);
      o_oldest_bank[b]   = |(in_bank[b] & oldest);
      o_first_age[b]     = '0;
      for (int e = 0; e < DEPTH; e++) begin
        o_first_age[b] |= (in_bank[b][e] && first[e]) ? age_r[e] : '0;
      end
    end
  end

  always_comb begin
    o_oldest_age = '0;
    for (int e = 0; e < DEPTH; e++) begin
      o_oldest_age |= oldest[e] ? age_r[e] : '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] valid_count;

  always_comb begin
    valid_count = '0;
    for (int e = 0; e < DEPTH; e++) begin
      valid_count += COUNT_W'(valid_r[e]);
    end
  end

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_count == count_r);
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);
  a_push_has_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !valid_r[alloc_idx]);
  a_push_has_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (i_piece.count != '0));
  a_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> valid_r[i_issue_idx]);
  a_issue_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !o_waiting[i_issue_idx]);
  a_issue_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> (i_issue_last == (left_r[i_issue_idx] == NBURST_W'(1))));
  a_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_push && i_issue && i_issue_last && (i_issue_idx == alloc_idx)));

  // the one-hot copy of each bank field agrees
  logic bank_copies_agree;

  always_comb begin
    bank_copies_agree = 1'b1;
    for (int e = 0; e < DEPTH; e++) begin
      if (valid_r[e] && bank_hot_r[e] != NUM_BANKS'(1) << bank_r[e]) begin
        bank_copies_agree = 1'b0;
      end
    end
  end

  a_bank_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_copies_agree);
`endif

endmodule
