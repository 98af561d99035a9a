// ============================================================================
// evn_sched_wrq.sv : scheduler write queue and first pick stage
// ============================================================================

module evn_sched_wrq
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int DEPTH      = 64,
    parameter  int RQ_DEPTH   = 64,
    localparam int IDX_W      = $clog2(DEPTH),
    localparam int RQ_IDX_W   = $clog2(RQ_DEPTH),
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int BA_USED_W  = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W,
    localparam int AGE_W      = 16,
    localparam int COUNT_W    = $clog2(DEPTH + 1),
    localparam int DATA_W     = LINE_W + LINE_BYTES
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [AGE_W-1:0] i_age_cap,
    input logic             i_drain,

    // Push and credit
    input  logic                       i_push,
    input  wr_burst_t                  i_burst,
    output logic                       o_credit,
    output logic      [   COUNT_W-1:0] o_count,
    output logic      [   COUNT_W-1:0] o_count_nxt,
    output logic      [     IDX_W-1:0] o_push_idx,
    output logic      [BANK_IDX_W-1:0] o_push_bank,
    output logic      [ COUNTER_W-1:0] o_retired,

    // Bank state
    input logic [NUM_BANKS-1:0]                 i_open_nxt,
    input logic [NUM_BANKS-1:0][     ROW_W-1:0] i_row_nxt,
    input logic [          1:0]                 i_act_valid,
    input logic [          1:0][BANK_IDX_W-1:0] i_act_bank,
    input logic [          1:0][     ROW_W-1:0] i_act_row,
    input logic [NUM_BANKS-1:0]                 i_close,

    // Read queue view
    input  logic [RQ_DEPTH-1:0]                 i_rq_valid,
    input  logic [RQ_DEPTH-1:0][BANK_IDX_W-1:0] i_rq_bank,
    input  logic [RQ_DEPTH-1:0][     ROW_W-1:0] i_rq_row,
    input  logic                                i_rq_finish,
    input  logic [RQ_IDX_W-1:0]                 i_rq_finish_idx,
    output logic [RQ_DEPTH-1:0]                 o_blocking,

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
    output logic [3:0][     AGE_W-1:0] o_col_age,
    output logic [3:0]                 o_col_over,
    output logic [3:0]                 o_col_lead,

    // Row candidates per bank group
    output logic [3:0]                 o_row_valid,
    output logic [3:0][BANK_IDX_W-1:0] o_row_bank,
    output logic [3:0][     ROW_W-1:0] o_row_row,
    output logic [3:0][     AGE_W-1:0] o_row_age,
    output logic [3:0]                 o_row_lead,

    // Burst issued by the second stage
    input  logic                  i_data_read,
    input  logic [     IDX_W-1:0] i_data_idx,
    input  logic                  i_issue,
    input  logic [     IDX_W-1:0] i_issue_idx,
    output logic [    LINE_W-1:0] o_wr_data,
    output logic [LINE_BYTES-1:0] o_wr_mask,

    // Entry view
    output logic [DEPTH-1:0]                 o_valid,
    output logic [DEPTH-1:0][BANK_IDX_W-1:0] o_bank,
    output logic [DEPTH-1:0][     ROW_W-1:0] o_row,

    // Per-bank summaries
    output logic [NUM_BANKS-1:0]            o_pending,
    output logic [NUM_BANKS-1:0]            o_hit_one,
    output logic [NUM_BANKS-1:0]            o_hit_two,
    output logic [NUM_BANKS-1:0]            o_over_miss,
    output logic [NUM_BANKS-1:0]            o_over_hit,
    output logic [NUM_BANKS-1:0]            o_hit_ready,
    output logic [NUM_BANKS-1:0][AGE_W-1:0] o_first_age,
    output logic [NUM_BANKS-1:0]            o_first_hit,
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
  logic [     DEPTH-1:0][     AGE_W-1:0] age_r;
  logic [     DEPTH-1:0]                 over_r;
  logic [     DEPTH-1:0]                 hit_r;
  logic [     DEPTH-1:0][  RQ_DEPTH-1:0] dep_r;
  logic [     DEPTH-1:0][ COUNTER_W-1:0] number_r;
  logic [   COUNT_W-1:0]                 count_r;
  logic [ COUNTER_W-1:0]                 accepted_r;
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

  assign push_bank   = BANK_IDX_W'({i_burst.bg, i_burst.ba[BA_USED_W-1:0]});
  assign push_hit    = i_open_nxt[push_bank] && (i_row_nxt[push_bank] == i_burst.row);
  assign o_push_idx  = alloc_idx;
  assign o_push_bank = push_bank;

  // ==========================================================================
  // Older reads to the same row
  // ==========================================================================
  // A read pushed in the same cycle counts as younger than the write.
  logic [RQ_DEPTH-1:0] push_dep;

  always_comb begin
    for (int r = 0; r < RQ_DEPTH; r++) begin
      push_dep[r] = i_rq_valid[r]
                    && !(i_rq_finish && (i_rq_finish_idx == RQ_IDX_W'(r)))
                    && (i_rq_bank[r] == push_bank)
                    && (i_rq_row[r] == i_burst.row);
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
      valid_r <= '0;
      over_r  <= '0;
      hit_r   <= '0;
    end else begin
      for (int e = 0; e < DEPTH; e++) begin
        over_r[e] <= valid_r[e] && (age_r[e] >= i_age_cap);
        hit_r[e]  <= hit_nxt[e];

        // Burst issued
        if (i_issue && (i_issue_idx == IDX_W'(e))) begin
          valid_r[e] <= 1'b0;
        end

        // Push
        if (i_push && (alloc_idx == IDX_W'(e))) begin
          valid_r[e] <= 1'b1;
          over_r[e]  <= (i_age_cap == '0);
          hit_r[e]   <= push_hit;
        end
      end
    end
  end

  // Entry fields
  // Every reader of these fields is gated by the valid bit, so they take no
  // reset. In the shipped build the reset of the dependency flags alone
  // loaded the reset input with 4,096 flops per queue and missed the clock.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      // Age
      if (valid_r[e] && (age_r[e] != '1)) begin
        age_r[e] <= age_r[e] + 1'b1;
      end

      // Read piece finished
      for (int r = 0; r < RQ_DEPTH; r++) begin
        if (i_rq_finish && (i_rq_finish_idx == RQ_IDX_W'(r))) begin
          dep_r[e][r] <= 1'b0;
        end
      end

      // Push
      if (i_push && (alloc_idx == IDX_W'(e))) begin
        bank_r[e]     <= push_bank;
        bank_hot_r[e] <= NUM_BANKS'(1) << push_bank;
        row_r[e]      <= i_burst.row;
        col_r[e]      <= i_burst.col;
        age_r[e]      <= '0;
        dep_r[e]      <= push_dep;
        number_r[e]   <= accepted_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      accepted_r <= '0;
      credit_r   <= 1'b0;
    end else begin
      count_r    <= o_count_nxt;
      accepted_r <= accepted_r + COUNTER_W'(i_push);
      credit_r   <= i_issue;
    end
  end

  assign o_count_nxt = count_r + COUNT_W'(i_push) - COUNT_W'(i_issue);
  assign o_credit    = credit_r;
  assign o_count  = count_r;
  assign o_valid  = valid_r;
  assign o_bank   = bank_r;
  assign o_row    = row_r;

  // ==========================================================================
  // Write data
  // ==========================================================================
  // The RAM is read for the offered entry in the offer cycle, so the data is
  // ready one cycle after a grant. An offered entry is never the one pushed.
  logic [DATA_W-1:0] rdata;

  evn_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_wen  (i_push),
      .i_waddr(alloc_idx),
      .i_wdata({i_burst.mask, i_burst.data}),
      .i_ren  (i_data_read),
      .i_raddr(i_data_idx),
      .o_rdata(rdata)
  );

  assign o_wr_data = rdata[LINE_W-1:0];
  assign o_wr_mask = rdata[DATA_W-1:LINE_W];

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

  // ==========================================================================
  // Eligibility
  // ==========================================================================
  // Outside a drain only writes past the age cap may go. A held bank takes a
  // write, a precharge or an activate only for its head.
  logic [DEPTH-1:0] waiting;
  logic [DEPTH-1:0] eligible;
  logic [DEPTH-1:0] col_ok;
  logic [DEPTH-1:0] row_ok;

  always_comb begin
    o_blocking = '0;
    for (int e = 0; e < DEPTH; e++) begin
      waiting[e] = |dep_r[e];
      eligible[e] = valid_r[e] && !waiting[e] && (i_drain || over_r[e]);
      col_ok[e]   = eligible[e] && hit_r[e] && !i_withhold[bank_r[e]]
                    && (!i_hold[bank_r[e]] || head[e]);
      row_ok[e]   = eligible[e] && !hit_r[e] && i_rowable[bank_r[e]]
                    && (!i_hold[bank_r[e]] || head[e]);
      if (valid_r[e]) begin
        o_blocking |= dep_r[e];
      end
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
      .i_cand (col_ok),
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

  // Oldest write of the channel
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
  // Candidate registers
  // ==========================================================================
  logic [3:0]                 col_valid_nxt;
  logic [3:0][     IDX_W-1:0] col_idx_nxt;
  logic [3:0][BANK_IDX_W-1:0] col_bank_nxt;
  logic [3:0][     COL_W-1:0] col_col_nxt;
  logic [3:0][     AGE_W-1:0] col_age_nxt;
  logic [3:0]                 col_over_nxt;
  logic [3:0]                 col_lead_nxt;
  logic [3:0]                 row_valid_nxt;
  logic [3:0][BANK_IDX_W-1:0] row_bank_nxt;
  logic [3:0][     ROW_W-1:0] row_row_nxt;
  logic [3:0][     AGE_W-1:0] row_age_nxt;
  logic [3:0]                 row_lead_nxt;

  always_comb begin
    col_valid_nxt = '0;
    col_idx_nxt   = '0;
    col_bank_nxt  = '0;
    col_col_nxt   = '0;
    col_age_nxt   = '0;
    col_over_nxt  = '0;
    col_lead_nxt  = '0;
    row_valid_nxt = '0;
    row_bank_nxt  = '0;
    row_row_nxt   = '0;
    row_age_nxt   = '0;
    row_lead_nxt  = '0;
    for (int g = 0; g < 4; g++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (col_win[e] && (BG_W'(bank_r[e] >> BA_USED_W) == BG_W'(g))) begin
          col_valid_nxt[g] = 1'b1;
          col_idx_nxt[g] |= IDX_W'(e);
          col_bank_nxt[g] |= bank_r[e];
          col_col_nxt[g] |= col_r[e];
          col_age_nxt[g] |= age_r[e];
          col_over_nxt[g] |= over_r[e];
          col_lead_nxt[g] |= oldest[e] && (age_r[e] == '1);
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
      o_col_valid <= '0;
      o_col_idx   <= '0;
      o_col_bank  <= '0;
      o_col_col   <= '0;
      o_col_age   <= '0;
      o_col_over  <= '0;
      o_col_lead  <= '0;
      o_row_valid <= '0;
      o_row_bank  <= '0;
      o_row_row   <= '0;
      o_row_age   <= '0;
      o_row_lead  <= '0;
    end else begin
      o_col_valid <= col_valid_nxt;
      o_col_idx   <= col_idx_nxt;
      o_col_bank  <= col_bank_nxt;
      o_col_col   <= col_col_nxt;
      o_col_age   <= col_age_nxt;
      o_col_over  <= col_over_nxt;
      o_col_lead  <= col_lead_nxt;
      o_row_valid <= row_valid_nxt;
      o_row_bank  <= row_bank_nxt;
      o_row_row   <= row_row_nxt;
      o_row_age   <= row_age_nxt;
      o_row_lead  <= row_lead_nxt;
    end
  end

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
      bank_hits[b]   = in_bank[b] & hit_r;
      o_pending[b]   = |in_bank[b];
      o_over_miss[b] = |(in_bank[b] & over_r & ~hit_r);
      o_over_hit[b]  = |(bank_hits[b] & over_r);
      o_hit_ready[b] = |(in_bank[b] & col_ok);
      o_hit_one[b]   = |bank_hits[b];
      o_hit_two[b]   = |(bank_hits[b] & (bank_hits[b] - 1'b1));
      o_first_hit[b] = |(bank_hits[b] & first);
      o_first_age[b] = '0;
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
  // Retired count
  // ==========================================================================
  // Each entry keeps its whole acceptance number. A write can stay queued
  // while any number of later writes issue, so no narrower field is exact.
  logic [COUNTER_W-1:0] oldest_number;
  logic [COUNTER_W-1:0] retired_r;

  always_comb begin
    oldest_number = '0;
    for (int e = 0; e < DEPTH; e++) begin
      oldest_number |= oldest[e] ? number_r[e] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r <= '0;
    end else begin
      retired_r <= (count_r == '0) ? accepted_r : oldest_number;
    end
  end

  assign o_retired = retired_r;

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
  a_issue_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> valid_r[i_issue_idx]);
  a_issue_not_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !waiting[i_issue_idx]);
  a_data_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_read |-> valid_r[i_data_idx]);
  a_issue_was_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue |-> (i_data_read && (i_data_idx == i_issue_idx)));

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

  // retired count against the smallest queued number
  logic [COUNTER_W-1:0] check_retired;

  always_comb begin
    check_retired = accepted_r;
    for (int e = 0; e < DEPTH; e++) begin
      if (valid_r[e] && ($signed(number_r[e] - check_retired) < 0)) begin
        check_retired = number_r[e];
      end
    end
  end

  a_retired_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $signed(check_retired - retired_r) >= 0);
  a_retired_below_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $signed(accepted_r - retired_r) >= 0);
  a_retired_catches_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((count_r == '0) && !i_push) [* 2] |=> (retired_r == accepted_r));
`endif

endmodule
