// ============================================================================
// evn_sched.sv : channel scheduler
// ============================================================================

module evn_sched
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16,
    parameter int RQ_DEPTH  = 64,
    parameter int WQ_DEPTH  = 64
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  sched_cfg_t                  i_cfg,
    input  logic                        i_rd_valid,
    input  rd_piece_t                   i_rd,
    output logic                        o_rd_credit,
    input  logic                        i_wr_valid,
    input  wr_burst_t                   i_wr,
    output logic                        o_wr_credit,
    output logic       [ COUNTER_W-1:0] o_wr_retired,
    input  logic                        i_fence_wait,
    output logic                        o_col_valid,
    output phy_cmd_t                    o_col,
    input  logic                        i_col_grant,
    output logic                        o_row_valid,
    output phy_cmd_t                    o_row,
    input  logic                        i_row_grant,
    output logic       [    LINE_W-1:0] o_wr_data,
    output logic       [LINE_BYTES-1:0] o_wr_mask,
    input  logic       [ NUM_BANKS-1:0] i_rdy_act,
    input  logic       [ NUM_BANKS-1:0] i_rdy_pre,
    input  logic       [ NUM_BANKS-1:0] i_rdy_rd,
    input  logic       [ NUM_BANKS-1:0] i_rdy_wr,
    input  logic       [           1:0] i_issue_valid,
    input  phy_cmd_t   [           1:0] i_issue,
    input  logic       [ NUM_BANKS-1:0] i_act_block,
    input  logic       [ NUM_BANKS-1:0] i_bank_force,
    output logic       [ NUM_BANKS-1:0] o_bank_busy,
    output logic       [ NUM_BANKS-1:0] o_rd_pending,
    output logic       [ NUM_BANKS-1:0] o_wr_pending,
    output logic                        o_drain
);

  localparam int RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam int WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  // Builds below eight banks have a single bank group, group 0, which is the
  // small build of the proofs.
  localparam int BA_USED_W = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W;
  localparam int AGE_W = 16;
  localparam int RQ_COUNT_W = $clog2(RQ_DEPTH + 1);
  localparam int WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam int MARK_W = 7;

  // ==========================================================================
  // Bank state
  // ==========================================================================
  logic [          1:0]                 act_valid;
  logic [          1:0][BANK_IDX_W-1:0] act_bank;
  logic [          1:0][     ROW_W-1:0] act_row;
  logic [NUM_BANKS-1:0]                 close;
  logic [NUM_BANKS-1:0]                 open;
  logic [NUM_BANKS-1:0]                 open_nxt;
  logic [NUM_BANKS-1:0][     ROW_W-1:0] row_nxt;
  logic [NUM_BANKS-1:0]                 touched;

  evn_sched_bank #(
      .NUM_BANKS(NUM_BANKS)
  ) u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue_valid(i_issue_valid),
      .i_issue      (i_issue),
      .o_act_valid  (act_valid),
      .o_act_bank   (act_bank),
      .o_act_row    (act_row),
      .o_close      (close),
      .o_open       (open),
      .o_open_nxt   (open_nxt),
      .o_row_nxt    (row_nxt),
      .o_touched    (touched)
  );

  // ==========================================================================
  // Queue views
  // ==========================================================================
  logic                                  rq_credit;
  logic [RQ_COUNT_W-1:0]                 rq_count;
  logic [RQ_COUNT_W-1:0]                 rq_count_nxt;
  logic [  RQ_DEPTH-1:0]                 rq_valid;
  logic [  RQ_DEPTH-1:0]                 rq_started;
  logic [  RQ_DEPTH-1:0][BANK_IDX_W-1:0] rq_bank;
  logic [  RQ_DEPTH-1:0][     ROW_W-1:0] rq_row;
  logic [  RQ_DEPTH-1:0]                 rq_waiting;
  logic [  RQ_DEPTH-1:0][     AGE_W-1:0] rq_age;
  logic [  RQ_DEPTH-1:0]                 rq_blocking;
  logic [ NUM_BANKS-1:0]                 rq_pending;
  logic [ NUM_BANKS-1:0]                 rq_busy;
  logic [ NUM_BANKS-1:0]                 rq_hit_one;
  logic [ NUM_BANKS-1:0]                 rq_hit_two;
  logic [ NUM_BANKS-1:0]                 rq_over_miss;
  logic [ NUM_BANKS-1:0]                 rq_over_hit;
  logic [ NUM_BANKS-1:0]                 rq_hit_ready;
  logic [ NUM_BANKS-1:0][     AGE_W-1:0] rq_first_age;
  logic [ NUM_BANKS-1:0]                 rq_first_hit;
  logic [ NUM_BANKS-1:0]                 rq_bank_blocking;
  logic [ NUM_BANKS-1:0]                 rq_oldest_bank;
  logic [     AGE_W-1:0]                 rq_oldest_age;

  logic                                  wq_credit;
  logic [WQ_COUNT_W-1:0]                 wq_count;
  logic [WQ_COUNT_W-1:0]                 wq_count_nxt;
  logic [  WQ_IDX_W-1:0]                 wq_push_idx;
  logic [BANK_IDX_W-1:0]                 wq_push_bank;
  logic [  WQ_DEPTH-1:0]                 wq_valid;
  logic [  WQ_DEPTH-1:0][BANK_IDX_W-1:0] wq_bank;
  logic [  WQ_DEPTH-1:0][     ROW_W-1:0] wq_row;
  logic [ NUM_BANKS-1:0]                 wq_pending;
  logic [ NUM_BANKS-1:0]                 wq_hit_one;
  logic [ NUM_BANKS-1:0]                 wq_hit_two;
  logic [ NUM_BANKS-1:0]                 wq_over_miss;
  logic [ NUM_BANKS-1:0]                 wq_over_hit;
  logic [ NUM_BANKS-1:0]                 wq_hit_ready;
  logic [ NUM_BANKS-1:0][     AGE_W-1:0] wq_first_age;
  logic [ NUM_BANKS-1:0]                 wq_first_hit;
  logic [     AGE_W-1:0]                 wq_oldest_age;

  // First-stage candidates
  logic [           3:0]                 rd_col_valid;
  logic [           3:0][  RQ_IDX_W-1:0] rd_col_idx;
  logic [           3:0][BANK_IDX_W-1:0] rd_col_bank;
  logic [           3:0][     COL_W-1:0] rd_col_col;
  logic [           3:0][ROB_LINE_W-1:0] rd_col_tag;
  logic [           3:0][  NBURST_W-1:0] rd_col_left;
  logic [           3:0]                 rd_col_started;
  logic [           3:0][     AGE_W-1:0] rd_col_age;
  logic [           3:0]                 rd_col_over;
  logic [           3:0]                 rd_col_lead;
  logic [           3:0]                 rd_row_valid;
  logic [           3:0][BANK_IDX_W-1:0] rd_row_bank;
  logic [           3:0][     ROW_W-1:0] rd_row_row;
  logic [           3:0][     AGE_W-1:0] rd_row_age;
  logic [           3:0]                 rd_row_lead;
  logic [           3:0]                 wr_col_valid;
  logic [           3:0][  WQ_IDX_W-1:0] wr_col_idx;
  logic [           3:0][BANK_IDX_W-1:0] wr_col_bank;
  logic [           3:0][     COL_W-1:0] wr_col_col;
  logic [           3:0][     AGE_W-1:0] wr_col_age;
  logic [           3:0]                 wr_col_over;
  logic [           3:0]                 wr_col_lead;
  logic [           3:0]                 wr_row_valid;
  logic [           3:0][BANK_IDX_W-1:0] wr_row_bank;
  logic [           3:0][     ROW_W-1:0] wr_row_row;
  logic [           3:0][     AGE_W-1:0] wr_row_age;
  logic [           3:0]                 wr_row_lead;

  // Second-stage issue
  logic                                  rd_issue;
  logic [  RQ_IDX_W-1:0]                 rd_issue_idx;
  logic                                  rd_issue_last;
  logic [     COL_W-1:0]                 rd_issue_col;
  logic [ROB_LINE_W-1:0]                 rd_issue_tag;
  logic [  NBURST_W-1:0]                 rd_issue_left;
  logic                                  rd_finish;
  logic                                  wr_read;
  logic [  WQ_IDX_W-1:0]                 wr_read_idx;
  logic                                  wr_issue;

  assign rd_finish = rd_issue && rd_issue_last;

  // ==========================================================================
  // Write drain
  // ==========================================================================
  // A drain begun at the high watermark runs to the low watermark. The other
  // causes hold the drain only while they last, whatever the count. The state
  // is formed from the next queue counts, so it matches the count in the cycle
  // it is used.
  logic drain_r;
  logic drain_nxt;
  logic high_r;
  logic high_nxt;
  logic read_waits;

  assign read_waits = |(rq_valid & rq_waiting);
  assign high_nxt   = (wq_count_nxt != '0)
                      && ((MARK_W'(wq_count_nxt) >= i_cfg.wq_high)
                          || (high_r && (MARK_W'(wq_count_nxt) > i_cfg.wq_low)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r  <= 1'b0;
      drain_r <= 1'b0;
    end else begin
      high_r  <= high_nxt;
      drain_r <= drain_nxt;
    end
  end

  assign drain_nxt = (wq_count_nxt != '0)
                     && (high_nxt || (rq_count_nxt == '0) || read_waits || i_fence_wait);

  assign o_drain = drain_r;

  // ==========================================================================
  // Drain hold
  // ==========================================================================
  // Reads past the age cap wait for a drain until it has run HOLD_CYCLES
  // cycles with one of them queued. The reads aged at that moment are then
  // marked, and aged reads go ahead of the drain's writes until every marked
  // one has issued. The count restarts from zero after that. Reads that age
  // later are younger than the marked ones, so none waits for two holds.
  localparam int HOLD_CYCLES = 8 * WQ_DEPTH;
  localparam int HOLD_W = $clog2(HOLD_CYCLES + 1);

  logic [HOLD_W-1:0] drain_count_r;
  logic              drain_spent_r;
  logic              drain_spent_nxt;
  logic              drain_expire;
  logic              rd_aged;
  logic              rd_marked;
  logic              reads_held;
  logic              reads_held_nxt;

  assign rd_aged = |(rq_over_miss | rq_over_hit);
  assign reads_held = drain_r && !drain_spent_r;
  assign drain_expire = reads_held && rd_aged && (drain_count_r == HOLD_W'(HOLD_CYCLES - 1));
  assign drain_spent_nxt = drain_expire || (drain_spent_r && rd_marked);
  assign reads_held_nxt = drain_nxt && !drain_spent_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_count_r <= '0;
      drain_spent_r <= 1'b0;
    end else begin
      drain_spent_r <= drain_spent_nxt;
      if (!rd_aged || drain_spent_r) begin
        drain_count_r <= '0;
      end else if (reads_held) begin
        drain_count_r <= drain_count_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // First-stage bank controls
  // ==========================================================================
  // A bank is withheld from column commands, bar pieces in progress, while the
  // refresh manager forces it or its oldest request is past the age cap and
  // needs another row.
  logic [ NUM_BANKS-1:0] conflict_r;
  logic [ NUM_BANKS-1:0] hit_ready_r;
  logic [ NUM_BANKS-1:0] keep_open_r;
  logic [ NUM_BANKS-1:0] busy_r;
  logic [ NUM_BANKS-1:0] oldest_hit_r;
  logic [ NUM_BANKS-1:0] withhold;
  logic [ NUM_BANKS-1:0] rowable;

  // Aged order. While a bank holds a request past the cap for a row other
  // than the open one, only its head, the oldest request of the bank, may
  // start a piece, precharge or activate, so aged requests for different rows
  // are served in acceptance order and the row opened for the oldest stays
  // open until it is served. The queue holding the head is compared a cycle
  // early; a bank that lost an entry in the last cycle has no head until the
  // comparison has caught up. A closed bank with any aged request is held at
  // once, as its aged hits have just become misses.
  logic [ NUM_BANKS-1:0] aged_r;
  logic [ NUM_BANKS-1:0] aged_miss_r;
  logic [ NUM_BANKS-1:0] rd_head_r;
  logic [ NUM_BANKS-1:0] wr_head_r;
  logic [ NUM_BANKS-1:0] left_r;
  logic [ NUM_BANKS-1:0] left;
  logic [ NUM_BANKS-1:0] hold;
  logic [ NUM_BANKS-1:0] rd_head_ok;
  logic [ NUM_BANKS-1:0] wr_head_ok;
  logic [ NUM_BANKS-1:0] head_miss;
  logic [ NUM_BANKS-1:0] rd_seen;
  logic [ NUM_BANKS-1:0] rd_seen_r;
  logic [ NUM_BANKS-1:0] seen_flip;
  logic [ NUM_BANKS-1:0] rd_oldest;
  logic [BANK_IDX_W-1:0] col_bank;

  assign col_bank = BANK_IDX_W'({o_col.bg, o_col.ba[BA_USED_W-1:0]});

  always_comb begin
    left = '0;
    if (rd_finish || wr_issue) begin
      left[col_bank] = 1'b1;
    end
  end

  // Reads held back by a drain take no part in the bank holds, or a held read
  // at the head would stop the drain's writes to its bank. Two kinds of bank
  // keep their reads in: one with a read that holds back a write, and the
  // bank of the channel's oldest request when that is a read, so that request
  // still moves only forward to its issue. The holds are registered, so they
  // follow the drain state of the next cycle, the one the eligibility uses.
  assign rd_oldest = rq_oldest_bank
                     & {NUM_BANKS{(wq_count == '0) || (rq_oldest_age > wq_oldest_age)}};
  assign rd_seen = {NUM_BANKS{!reads_held_nxt}} | rq_bank_blocking | rd_oldest;
  assign seen_flip = rd_seen ^ rd_seen_r;

  // Ties are a read and a write pushed in one cycle, and the write is older
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aged_r      <= '0;
      aged_miss_r <= '0;
      rd_head_r   <= '0;
      wr_head_r   <= '0;
      left_r      <= '0;
      rd_seen_r   <= '1;
    end else begin
      aged_r      <= ((rq_over_miss | rq_over_hit) & rd_seen) | wq_over_miss | wq_over_hit;
      aged_miss_r <= (rq_over_miss & rd_seen) | wq_over_miss;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rd_head_r[b] <= rq_pending[b] && rd_seen[b]
                        && (!wq_pending[b] || (rq_first_age[b] > wq_first_age[b]));
        wr_head_r[b] <= wq_pending[b]
                        && (!(rq_pending[b] && rd_seen[b]) || (wq_first_age[b] >= rq_first_age[b]));
      end
      left_r    <= left;
      rd_seen_r <= rd_seen;
    end
  end

  assign hold = aged_miss_r | (aged_r & ~open);
  assign rd_head_ok = rd_head_r & ~left_r;
  assign wr_head_ok = wr_head_r & ~left_r;
  assign head_miss  = (rd_head_ok & rq_pending & ~rq_first_hit)
                      | (wr_head_ok & wq_pending & ~wq_first_hit);

  // Raised once the head is an aged miss, and held until the bank closes. The
  // head cannot change before then, as only the head may precharge, unless
  // a drain starts or stops holding reads. The bit is then dropped for a
  // cycle and raised again from the new head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      conflict_r   <= '0;
      hit_ready_r  <= '0;
      keep_open_r  <= '0;
      busy_r       <= '0;
      oldest_hit_r <= '0;
    end else begin
      conflict_r <= open_nxt & ~seen_flip
                    & (conflict_r | (open & ((rq_over_miss & rd_seen_r) | wq_over_miss) & head_miss));
      hit_ready_r <= rq_hit_ready | wq_hit_ready;
      keep_open_r <= rq_hit_two | wq_hit_two | (rq_hit_one & wq_hit_one);
      busy_r <= rq_busy;
      oldest_hit_r <= rd_oldest & rq_first_hit;
    end
  end

  // The second stage holds a forced bank from the cycle the force rises. The
  // first stage ran before the force, and a stale row hit would otherwise meet
  // the refresh manager's precharge in the same cycle.
  assign withhold = i_bank_force | conflict_r;

  // Bank group of the oldest aged read. The read cannot start before the
  // piece in progress in its group ends, so that piece is offered as the
  // oldest. At its own age it lost its slots to older pieces of the other
  // groups, and the read waited behind dozens of their bursts.
  logic [          3:0] aged_group;
  logic [NUM_BANKS-1:0] hurry_nxt;
  logic [NUM_BANKS-1:0] hurry_r;
  logic [NUM_BANKS-1:0] boost;

  always_comb begin
    aged_group = '0;
    // The index is unsigned because a size cast keeps the sign, and groups 2
    // and 3 would otherwise index below 0
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if (rd_oldest[b] && (rq_over_miss[b] || rq_over_hit[b])) begin
        aged_group[BG_W'(b>>BA_USED_W)] = 1'b1;
      end
    end
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      hurry_nxt[b] = aged_group[BG_W'(b>>BA_USED_W)];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hurry_r <= '0;
    end else begin
      hurry_r <= hurry_nxt;
    end
  end

  assign boost = withhold | hurry_r;

  // Busy is taken a cycle late for timing. The second stage masks a precharge
  // to the bank of either of the last two column grants to cover it. A forced
  // bank is left to the refresh manager, which issues its precharge. The row
  // of the channel's oldest request stays open while a drain holds it back.
  assign rowable = (open & ~busy_r & ~hit_ready_r & ~oldest_hit_r & ~i_bank_force & i_rdy_pre)
                   | (~open & i_rdy_act & ~i_act_block);

  // ==========================================================================
  // Read queue
  // ==========================================================================
  evn_sched_rdq #(
      .NUM_BANKS(NUM_BANKS),
      .DEPTH    (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_rdq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_age_cap      (i_cfg.age_cap),
      .i_drain        (drain_r),
      .i_aged_go      (drain_spent_r),
      .i_mark         (drain_expire),
      .o_marked       (rd_marked),
      .i_push         (i_rd_valid),
      .i_piece        (i_rd),
      .o_credit       (rq_credit),
      .o_count        (rq_count),
      .o_count_nxt    (rq_count_nxt),
      .i_open_nxt     (open_nxt),
      .i_row_nxt      (row_nxt),
      .i_act_valid    (act_valid),
      .i_act_bank     (act_bank),
      .i_act_row      (act_row),
      .i_close        (close),
      .i_wq_valid     (wq_valid),
      .i_wq_bank      (wq_bank),
      .i_wq_row       (wq_row),
      .i_wq_push      (i_wr_valid),
      .i_wq_push_idx  (wq_push_idx),
      .i_wq_push_bank (wq_push_bank),
      .i_wq_push_row  (i_wr.row),
      .i_wq_issue     (wr_issue),
      .i_wq_issue_idx (wr_read_idx),
      .i_blocking     (rq_blocking),
      .i_withhold     (withhold),
      .i_boost        (boost),
      .i_rowable      (rowable),
      .i_hold         (hold),
      .i_head_ok      (rd_head_ok),
      .o_col_valid    (rd_col_valid),
      .o_col_idx      (rd_col_idx),
      .o_col_bank     (rd_col_bank),
      .o_col_col      (rd_col_col),
      .o_col_tag      (rd_col_tag),
      .o_col_left     (rd_col_left),
      .o_col_started  (rd_col_started),
      .o_col_age      (rd_col_age),
      .o_col_over     (rd_col_over),
      .o_col_lead     (rd_col_lead),
      .o_row_valid    (rd_row_valid),
      .o_row_bank     (rd_row_bank),
      .o_row_row      (rd_row_row),
      .o_row_age      (rd_row_age),
      .o_row_lead     (rd_row_lead),
      .i_issue        (rd_issue),
      .i_issue_idx    (rd_issue_idx),
      .i_issue_last   (rd_issue_last),
      .i_issue_col    (rd_issue_col),
      .i_issue_tag    (rd_issue_tag),
      .i_issue_left   (rd_issue_left),
      .o_valid        (rq_valid),
      .o_started      (rq_started),
      .o_bank         (rq_bank),
      .o_row          (rq_row),
      .o_waiting      (rq_waiting),
      .o_age          (rq_age),
      .o_pending      (rq_pending),
      .o_busy         (rq_busy),
      .o_hit_one      (rq_hit_one),
      .o_hit_two      (rq_hit_two),
      .o_over_miss    (rq_over_miss),
      .o_over_hit     (rq_over_hit),
      .o_hit_ready    (rq_hit_ready),
      .o_first_age    (rq_first_age),
      .o_first_hit    (rq_first_hit),
      .o_bank_blocking(rq_bank_blocking),
      .o_oldest_bank  (rq_oldest_bank),
      .o_oldest_age   (rq_oldest_age)
  );

  // ==========================================================================
  // Write queue
  // ==========================================================================
  evn_sched_wrq #(
      .NUM_BANKS(NUM_BANKS),
      .DEPTH    (WQ_DEPTH),
      .RQ_DEPTH (RQ_DEPTH)
  ) u_wrq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_age_cap      (i_cfg.age_cap),
      .i_drain        (drain_r),
      .i_push         (i_wr_valid),
      .i_burst        (i_wr),
      .o_credit       (wq_credit),
      .o_count        (wq_count),
      .o_count_nxt    (wq_count_nxt),
      .o_push_idx     (wq_push_idx),
      .o_push_bank    (wq_push_bank),
      .o_retired      (o_wr_retired),
      .i_open_nxt     (open_nxt),
      .i_row_nxt      (row_nxt),
      .i_act_valid    (act_valid),
      .i_act_bank     (act_bank),
      .i_act_row      (act_row),
      .i_close        (close),
      .i_rq_valid     (rq_valid),
      .i_rq_bank      (rq_bank),
      .i_rq_row       (rq_row),
      .i_rq_finish    (rd_finish),
      .i_rq_finish_idx(rd_issue_idx),
      .o_blocking     (rq_blocking),
      .i_withhold     (withhold),
      .i_rowable      (rowable),
      .i_hold         (hold),
      .i_head_ok      (wr_head_ok),
      .o_col_valid    (wr_col_valid),
      .o_col_idx      (wr_col_idx),
      .o_col_bank     (wr_col_bank),
      .o_col_col      (wr_col_col),
      .o_col_age      (wr_col_age),
      .o_col_over     (wr_col_over),
      .o_col_lead     (wr_col_lead),
      .o_row_valid    (wr_row_valid),
      .o_row_bank     (wr_row_bank),
      .o_row_row      (wr_row_row),
      .o_row_age      (wr_row_age),
      .o_row_lead     (wr_row_lead),
      .i_data_read    (wr_read),
      .i_data_idx     (wr_read_idx),
      .i_issue        (wr_issue),
      .i_issue_idx    (wr_read_idx),
      .o_wr_data      (o_wr_data),
      .o_wr_mask      (o_wr_mask),
      .o_valid        (wq_valid),
      .o_bank         (wq_bank),
      .o_row          (wq_row),
      .o_pending      (wq_pending),
      .o_hit_one      (wq_hit_one),
      .o_hit_two      (wq_hit_two),
      .o_over_miss    (wq_over_miss),
      .o_over_hit     (wq_over_hit),
      .o_hit_ready    (wq_hit_ready),
      .o_first_age    (wq_first_age),
      .o_first_hit    (wq_first_hit),
      .o_oldest_age   (wq_oldest_age)
  );

  // ==========================================================================
  // Second pick stage
  // ==========================================================================
  evn_sched_pick #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_pick (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_valid     (rd_col_valid),
      .i_rd_idx       (rd_col_idx),
      .i_rd_bank      (rd_col_bank),
      .i_rd_col       (rd_col_col),
      .i_rd_tag       (rd_col_tag),
      .i_rd_left      (rd_col_left),
      .i_rd_started   (rd_col_started),
      .i_rd_age       (rd_col_age),
      .i_rd_over      (rd_col_over),
      .i_rd_lead      (rd_col_lead),
      .i_wr_valid     (wr_col_valid),
      .i_wr_idx       (wr_col_idx),
      .i_wr_bank      (wr_col_bank),
      .i_wr_col       (wr_col_col),
      .i_wr_age       (wr_col_age),
      .i_wr_over      (wr_col_over),
      .i_wr_lead      (wr_col_lead),
      .i_drain        (drain_r),
      .i_row_valid    ({rd_row_valid, wr_row_valid}),
      .i_row_bank     ({rd_row_bank, wr_row_bank}),
      .i_row_row      ({rd_row_row, wr_row_row}),
      .i_row_age      ({rd_row_age, wr_row_age}),
      .i_row_lead     ({rd_row_lead, wr_row_lead}),
      .i_open         (open),
      .i_touched      (touched),
      .i_keep_open    (keep_open_r),
      .i_rdy_act      (i_rdy_act),
      .i_rdy_pre      (i_rdy_pre),
      .i_rdy_rd       (i_rdy_rd),
      .i_rdy_wr       (i_rdy_wr),
      .i_act_block    (i_act_block),
      .i_withhold     (withhold),
      .i_piece_busy   (|busy_r),
      .o_col_valid    (o_col_valid),
      .o_col          (o_col),
      .i_col_grant    (i_col_grant),
      .o_row_valid    (o_row_valid),
      .o_row          (o_row),
      .i_row_grant    (i_row_grant),
      .o_rd_issue     (rd_issue),
      .o_rd_issue_idx (rd_issue_idx),
      .o_rd_issue_last(rd_issue_last),
      .o_rd_issue_col (rd_issue_col),
      .o_rd_issue_tag (rd_issue_tag),
      .o_rd_issue_left(rd_issue_left),
      .o_wr_read      (wr_read),
      .o_wr_read_idx  (wr_read_idx),
      .o_wr_issue     (wr_issue)
  );

  // ==========================================================================
  // Credits and bank status
  // ==========================================================================
  assign o_rd_credit  = rq_credit;
  assign o_wr_credit  = wq_credit;
  assign o_bank_busy  = rq_busy;
  assign o_rd_pending = rq_pending;
  assign o_wr_pending = wq_pending;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Sender credit models
  int rd_credits;
  int wr_credits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_credits <= RQ_DEPTH;
      wr_credits <= WQ_DEPTH;
    end else begin
      rd_credits <= rd_credits - int'(i_rd_valid) + int'(o_rd_credit);
      wr_credits <= wr_credits - int'(i_wr_valid) + int'(o_wr_credit);
    end
  end

  a_rd_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rd_credits + int'(rq_count) + int'(o_rd_credit) == RQ_DEPTH);
  a_wr_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_credits + int'(wq_count) + int'(o_wr_credit) == WQ_DEPTH);
  a_rd_push_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> rd_credits > 0);
  a_wr_push_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> wr_credits > 0);
  a_rq_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(rq_count) <= RQ_DEPTH);
  a_wq_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wq_count) <= WQ_DEPTH);

  // Acceptance order per row, kept apart from the dependency matrices. A read
  // and a write accepted in one cycle are ordered write first.
  longint unsigned seq_r;
  longint unsigned rd_seq       [RQ_DEPTH];
  longint unsigned wr_seq       [WQ_DEPTH];
  logic            rd_overtakes;
  logic            wr_overtakes;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= 0;
    end else begin
      seq_r <= seq_r + 2;
      if (i_wr_valid) begin
        wr_seq[wq_push_idx] <= seq_r;
      end
      if (i_rd_valid) begin
        rd_seq[u_rdq.alloc_idx] <= seq_r + 1;
      end
    end
  end

  always_comb begin
    rd_overtakes = 1'b0;
    wr_overtakes = 1'b0;
    for (int w = 0; w < WQ_DEPTH; w++) begin
      if (rd_issue && wq_valid[w] && (wq_bank[w] == rq_bank[rd_issue_idx])
          && (wq_row[w] == rq_row[rd_issue_idx]) && (wr_seq[w] < rd_seq[rd_issue_idx])) begin
        rd_overtakes = 1'b1;
      end
    end
    for (int r = 0; r < RQ_DEPTH; r++) begin
      if (wr_issue && rq_valid[r] && (rq_bank[r] == wq_bank[wr_read_idx])
          && (rq_row[r] == wq_row[wr_read_idx]) && (rd_seq[r] < wr_seq[wr_read_idx])) begin
        wr_overtakes = 1'b1;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rd_overtakes);
  a_write_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !wr_overtakes);

  // Age-cap progress: a column command never goes to a bank that is held for
  // an older request or a forced refresh, unless it continues a piece in
  // progress.
  a_withhold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_col_valid && withhold[BANK_IDX_W'({o_col.bg, o_col.ba[BA_USED_W-1:0]})])
    |-> (o_col.cmd == CMD_RD && rq_started[rd_issue_idx]));

  // Age-cap progress: the first stage never passes over an older ready read
  // past the cap in the same bank group, other than for a piece in progress.
  logic [3:0] cap_passed;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      cap_passed[g] = 1'b0;
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (u_rdq.col_valid_nxt[g] && u_rdq.col_cand[e] && u_rdq.over_r[e]
            && (BG_W'(rq_bank[e] >> BA_USED_W) == BG_W'(g))
            && (rq_age[e] > u_rdq.col_age_nxt[g])) begin
          cap_passed[g] = 1'b1;
        end
      end
    end
  end

  a_cap_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_passed == '0);

  // Oldest aged first: a new piece or write never starts on a bank that holds
  // an older request past the cap for another row. Requests that crossed the
  // cap in the last few cycles are left to the pipeline.
  localparam int CROSS_SLACK = 4;
  logic                 aged_passed;
  int                   col_age_sel;
  logic [CROSS_SLACK:0] held_hist_r;

  // Reads held by a drain, and for the pipeline's cycles after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_hist_r <= '0;
    end else begin
      held_hist_r <= {held_hist_r[CROSS_SLACK-1:0], reads_held};
    end
  end

  always_comb begin
    aged_passed = 1'b0;
    col_age_sel = (o_col.cmd == CMD_WR) ? int'(u_wrq.age_r[wr_read_idx])
                                        : int'(u_rdq.age_r[rd_issue_idx]);
    if (o_col_valid && !(o_col.cmd == CMD_RD && rq_started[rd_issue_idx])) begin
      for (int r = 0; r < RQ_DEPTH; r++) begin
        if (rq_valid[r] && !(reads_held || |held_hist_r)
            && (rq_bank[r] == col_bank) && (rq_row[r] != u_bank.row_r[col_bank])
            && (int'(rq_age[r]) > int'(i_cfg.age_cap) + CROSS_SLACK)
            && (int'(rq_age[r]) > col_age_sel)) begin
          aged_passed = 1'b1;
        end
      end
      for (int w = 0; w < WQ_DEPTH; w++) begin
        if (wq_valid[w] && (wq_bank[w] == col_bank) && (wq_row[w] != u_bank.row_r[col_bank])
            && (int'(u_wrq.age_r[w]) > int'(i_cfg.age_cap) + CROSS_SLACK)
            && (int'(u_wrq.age_r[w]) >= col_age_sel)) begin
          aged_passed = 1'b1;
        end
      end
    end
  end

  a_oldest_aged_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aged_passed);

  // Marked reads exist only while the drain hold is spent
  a_marks_spent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_marked |-> drain_spent_r);

  // Bank-busy report
  logic                  busy_check_r;
  logic [BANK_IDX_W-1:0] busy_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_check_r <= 1'b0;
      busy_bank_r  <= '0;
    end else begin
      busy_check_r <= rd_issue && !rd_issue_last;
      busy_bank_r  <= rq_bank[rd_issue_idx];
    end
  end

  a_busy_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_check_r |-> o_bank_busy[busy_bank_r]);
`endif

endmodule
