// ============================================================================
// fv_sched_queue.sv : formal harness for one scheduler queue
// ============================================================================

module fv_sched_queue
  import evn_pkg::*;
#(
    parameter  bit WRITE       = 1'b0,
    parameter  int NUM_BANKS   = 2,
    parameter  int RQ_DEPTH    = 4,
    parameter  int WQ_DEPTH    = 4,
    parameter  int CAP_MAX     = 4,
    parameter  int COUNT_MAX   = 2,
    localparam int DEPTH       = WRITE ? WQ_DEPTH : RQ_DEPTH,
    localparam int OTHER_DEPTH = WRITE ? RQ_DEPTH : WQ_DEPTH,
    localparam int IDX_W       = $clog2(DEPTH),
    localparam int OTHER_IDX_W = $clog2(OTHER_DEPTH),
    localparam int BANK_IDX_W  = $clog2(NUM_BANKS),
    localparam int AGE_W       = 16,
    localparam int COUNT_W     = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [AGE_W-1:0] i_age_cap,
    input logic i_drain,
    input logic i_aged_go,
    input logic i_mark,

    // Sender
    input logic                  i_push,
    input logic [BANK_IDX_W-1:0] i_push_bank,
    input logic                  i_push_row,
    input logic [  NBURST_W-1:0] i_push_count,

    // Bank commands as the bank state reports them
    input logic [          1:0]                 i_act_valid,
    input logic [          1:0][BANK_IDX_W-1:0] i_act_bank,
    input logic [          1:0]                 i_act_row,
    input logic [NUM_BANKS-1:0]                 i_close,

    // The other queue
    input logic                   i_other_push,
    input logic [OTHER_IDX_W-1:0] i_other_push_idx,
    input logic [ BANK_IDX_W-1:0] i_other_push_bank,
    input logic                   i_other_push_row,
    input logic                   i_other_pop,
    input logic [OTHER_IDX_W-1:0] i_other_pop_idx,
    input logic [      DEPTH-1:0] i_blocking,

    // Bank controls
    input logic [NUM_BANKS-1:0] i_withhold,
    input logic [NUM_BANKS-1:0] i_boost,
    input logic [NUM_BANKS-1:0] i_rowable,
    input logic [NUM_BANKS-1:0] i_hold,
    input logic [NUM_BANKS-1:0] i_head_ok,

    // Second stage
    input logic             i_issue,
    input logic [IDX_W-1:0] i_issue_idx,
    input logic [      1:0] i_issue_group
);

  localparam int BA_USED_W = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W;
  localparam int CAP_W = $clog2(CAP_MAX + 1);

  // ==========================================================================
  // Reset and age cap
  // ==========================================================================
  logic             started_r = 1'b0;
  logic [AGE_W-1:0] cap_r;
  logic [AGE_W-1:0] cap;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    cap_r     <= i_age_cap;
  end

  assign cap = AGE_W'(i_age_cap[CAP_W-1:0]);

  always_comb begin
    assume (i_rst_n == started_r);
    assume (32'(cap) <= CAP_MAX);
    if (started_r) begin
      assume (i_age_cap == cap_r);
    end
  end

  // ==========================================================================
  // Bank state
  // ==========================================================================
  // The bank state's rule, proved with the bank piece: an ACT opens its bank
  // on its row and wins over a close in the same cycle, and a close shuts the
  // bank. Rows are 0 or 1.
  logic [          1:0][ROW_W-1:0] act_row;
  logic [NUM_BANKS-1:0]            open_r;
  logic [NUM_BANKS-1:0][ROW_W-1:0] row_r;
  logic [NUM_BANKS-1:0]            open_nxt;
  logic [NUM_BANKS-1:0][ROW_W-1:0] row_nxt;

  always_comb begin
    open_nxt = open_r & ~i_close;
    row_nxt  = row_r;
    for (int s = 0; s < 2; s++) begin
      act_row[s] = ROW_W'(i_act_row[s]);
      if (i_act_valid[s]) begin
        open_nxt[i_act_bank[s]] = 1'b1;
        row_nxt[i_act_bank[s]]  = act_row[s];
      end
    end
  end

  // An ACT goes to a closed bank, one per bank in a cycle (bank piece)
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      if (i_act_valid[s]) begin
        assume (!open_r[i_act_bank[s]]);
      end
    end
    if (i_act_valid == 2'b11) begin
      assume (i_act_bank[0] != i_act_bank[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      row_r  <= '0;
    end else begin
      open_r <= open_nxt;
      row_r  <= row_nxt;
    end
  end

  // ==========================================================================
  // The other queue's entries
  // ==========================================================================
  // Entries are pushed into free slots and leave once, as that queue's own
  // piece proves.
  logic [OTHER_DEPTH-1:0]                 other_valid_r;
  logic [OTHER_DEPTH-1:0][BANK_IDX_W-1:0] other_bank_r;
  logic [OTHER_DEPTH-1:0][     ROW_W-1:0] other_row_r;
  logic [OTHER_DEPTH-1:0][     AGE_W-1:0] other_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      other_valid_r <= '0;
      other_bank_r  <= '0;
      other_row_r   <= '0;
      other_age_r   <= '0;
    end else begin
      for (int o = 0; o < OTHER_DEPTH; o++) begin
        if (other_valid_r[o] && other_age_r[o] != '1) begin
          other_age_r[o] <= other_age_r[o] + 1'b1;
        end
      end
      if (i_other_pop) begin
        other_valid_r[i_other_pop_idx] <= 1'b0;
      end
      if (i_other_push) begin
        other_valid_r[i_other_push_idx] <= 1'b1;
        other_bank_r[i_other_push_idx]  <= i_other_push_bank;
        other_row_r[i_other_push_idx]   <= ROW_W'(i_other_push_row);
        other_age_r[i_other_push_idx]   <= '0;
      end
    end
  end

  always_comb begin
    if (i_other_push) begin
      assume (!other_valid_r[i_other_push_idx]);
      assume (!(i_other_pop && i_other_pop_idx == i_other_push_idx));
    end
    if (i_other_pop) begin
      assume (other_valid_r[i_other_pop_idx]);
    end
    if (!i_rst_n) begin
      assume (!i_other_push && !i_other_pop);
    end
  end

  // ==========================================================================
  // Sender credits
  // ==========================================================================
  localparam int CREDIT_W = $clog2(DEPTH + 1);

  logic                credit;
  logic [ COUNT_W-1:0] count;
  logic [CREDIT_W-1:0] credits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= CREDIT_W'(DEPTH);
    end else begin
      credits_r <= credits_r - CREDIT_W'(i_push) + CREDIT_W'(credit);
    end
  end

  always_comb begin
    if (i_push) begin
      assume (credits_r != '0);
      assume (i_push_count != '0 && 32'(i_push_count) <= COUNT_MAX);
    end
    if (!i_rst_n) begin
      assume (!i_push && !i_issue);
    end
  end

  ap_credits :
  assert property (@(posedge i_clk) !i_rst_n || 32'(credits_r) + 32'(count) + 32'(credit) == DEPTH);

  // ==========================================================================
  // Second stage
  // ==========================================================================
  // The pick piece proves that a burst issues only from a bank group's
  // candidate, with the right last flag, and that a bank group takes no
  // column command in the cycle after one.
  logic [3:0]                 col_valid;
  logic [3:0][     IDX_W-1:0] col_idx;
  logic [3:0][BANK_IDX_W-1:0] col_bank;
  logic [3:0][  NBURST_W-1:0] col_left;
  logic                       issue_r;
  logic [1:0]                 issue_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r       <= 1'b0;
      issue_group_r <= '0;
    end else begin
      issue_r       <= i_issue;
      issue_group_r <= i_issue_group;
    end
  end

  // A burst never goes to a bank that changes state in the same cycle or
  // the one before, because the pick masks banks touched in the last two
  // cycles.
  logic [NUM_BANKS-1:0] changed;
  logic [NUM_BANKS-1:0] changed_r;

  always_comb begin
    changed = i_close;
    for (int s = 0; s < 2; s++) begin
      if (i_act_valid[s]) begin
        changed[i_act_bank[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      changed_r <= '0;
    end else begin
      changed_r <= changed;
    end
  end

  always_comb begin
    if (i_issue) begin
      assume (col_valid[i_issue_group] && col_idx[i_issue_group] == i_issue_idx);
      assume (!(issue_r && issue_group_r == i_issue_group));
      assume (!changed[col_bank[i_issue_group]] && !changed_r[col_bank[i_issue_group]]);
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic [      3:0]                  col_started;
  logic [      3:0][      AGE_W-1:0] col_age;
  logic [      3:0]                  col_over;
  logic [      3:0]                  col_lead;
  logic [      3:0]                  row_lead;
  logic [      3:0]                  row_valid;
  logic [      3:0][ BANK_IDX_W-1:0] row_bank;
  logic [      3:0][      ROW_W-1:0] row_row;
  logic [      3:0][      AGE_W-1:0] row_age;
  logic [DEPTH-1:0]                  valid;
  logic [DEPTH-1:0]                  started;
  logic [DEPTH-1:0][   NBURST_W-1:0] left;
  logic [DEPTH-1:0][ BANK_IDX_W-1:0] bank;
  logic [DEPTH-1:0][      ROW_W-1:0] row;
  logic [DEPTH-1:0][      AGE_W-1:0] age;
  logic [DEPTH-1:0]                  over;
  logic [DEPTH-1:0]                  hit;
  logic [DEPTH-1:0][OTHER_DEPTH-1:0] dep;
  logic [DEPTH-1:0][      DEPTH-1:0] elder;

  if (!WRITE) begin : g_read
    rd_piece_t                piece;
    logic                     issue_last;
    logic      [WQ_DEPTH-1:0] blocking_out;

    always_comb begin
      piece       = '0;
      piece.ba    = BA_W'(i_push_bank);
      piece.row   = ROW_W'(i_push_row);
      piece.count = i_push_count;
      issue_last  = col_left[i_issue_group] == NBURST_W'(1);
    end

    evn_sched_rdq #(
        .NUM_BANKS(NUM_BANKS),
        .DEPTH    (RQ_DEPTH),
        .WQ_DEPTH (WQ_DEPTH)
    ) u_queue (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_age_cap      (cap),
        .i_drain        (i_drain),
        .i_aged_go      (i_aged_go),
        .i_mark         (i_mark),
        .o_marked       (),
        .i_push         (i_push),
        .i_piece        (piece),
        .o_credit       (credit),
        .o_count        (count),
        .o_count_nxt    (),
        .i_open_nxt     (open_nxt),
        .i_row_nxt      (row_nxt),
        .i_act_valid    (i_act_valid),
        .i_act_bank     (i_act_bank),
        .i_act_row      (act_row),
        .i_close        (i_close),
        .i_wq_valid     (other_valid_r),
        .i_wq_bank      (other_bank_r),
        .i_wq_row       (other_row_r),
        .i_wq_push      (i_other_push),
        .i_wq_push_idx  (i_other_push_idx),
        .i_wq_push_bank (i_other_push_bank),
        .i_wq_push_row  (ROW_W'(i_other_push_row)),
        .i_wq_issue     (i_other_pop),
        .i_wq_issue_idx (i_other_pop_idx),
        .i_blocking     (i_blocking),
        .i_withhold     (i_withhold),
        .i_boost        (i_boost),
        .i_rowable      (i_rowable),
        .i_hold         (i_hold),
        .i_head_ok      (i_head_ok),
        .o_col_valid    (col_valid),
        .o_col_idx      (col_idx),
        .o_col_bank     (col_bank),
        .o_col_col      (),
        .o_col_tag      (),
        .o_col_left     (col_left),
        .o_col_started  (col_started),
        .o_col_age      (col_age),
        .o_col_over     (col_over),
        .o_col_lead     (col_lead),
        .o_row_valid    (row_valid),
        .o_row_bank     (row_bank),
        .o_row_row      (row_row),
        .o_row_age      (row_age),
        .o_row_lead     (row_lead),
        .i_issue        (i_issue),
        .i_issue_idx    (i_issue_idx),
        .i_issue_last   (issue_last),
        .i_issue_col    ('0),
        .i_issue_tag    ('0),
        .i_issue_left   (col_left[i_issue_group] - 1'b1),
        .o_valid        (valid),
        .o_started      (started),
        .o_bank         (bank),
        .o_row          (row),
        .o_waiting      (),
        .o_age          (age),
        .o_pending      (),
        .o_busy         (),
        .o_hit_one      (),
        .o_hit_two      (),
        .o_over_miss    (),
        .o_over_hit     (),
        .o_hit_ready    (),
        .o_first_age    (),
        .o_first_hit    (),
        .o_bank_blocking(),
        .o_oldest_bank  (),
        .o_oldest_age   ()
    );

    assign left  = u_queue.left_r;
    assign over  = u_queue.over_r;
    assign hit   = u_queue.hit_r;
    assign dep   = u_queue.dep_r;
    assign elder = u_queue.elder;

    // The other pieces keep a piece in progress on an open bank: the pick
    // masks a precharge next to a column candidate and for two cycles after
    // a burst, and the refresh manager waits for the bank to go idle.
    always_comb begin
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (valid[e] && started[e]) begin
          assume (!i_close[bank[e]]);
          for (int s = 0; s < 2; s++) begin
            assume (!(i_act_valid[s] && i_act_bank[s] == bank[e]));
          end
        end
      end
    end
  end else begin : g_write
    wr_burst_t burst;

    always_comb begin
      burst     = '0;
      burst.ba  = BA_W'(i_push_bank);
      burst.row = ROW_W'(i_push_row);
    end

    evn_sched_wrq #(
        .NUM_BANKS(NUM_BANKS),
        .DEPTH    (WQ_DEPTH),
        .RQ_DEPTH (RQ_DEPTH)
    ) u_queue (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_age_cap      (cap),
        .i_drain        (i_drain),
        .i_push         (i_push),
        .i_burst        (burst),
        .o_credit       (credit),
        .o_count        (count),
        .o_count_nxt    (),
        .o_push_idx     (),
        .o_push_bank    (),
        .i_open_nxt     (open_nxt),
        .i_row_nxt      (row_nxt),
        .i_act_valid    (i_act_valid),
        .i_act_bank     (i_act_bank),
        .i_act_row      (act_row),
        .i_close        (i_close),
        .i_rq_valid     (other_valid_r),
        .i_rq_bank      (other_bank_r),
        .i_rq_row       (other_row_r),
        .i_rq_finish    (i_other_pop),
        .i_rq_finish_idx(i_other_pop_idx),
        .o_blocking     (),
        .i_withhold     (i_withhold),
        .i_rowable      (i_rowable),
        .i_hold         (i_hold),
        .i_head_ok      (i_head_ok),
        .o_col_valid    (col_valid),
        .o_col_idx      (col_idx),
        .o_col_bank     (col_bank),
        .o_col_col      (),
        .o_col_age      (col_age),
        .o_col_over     (col_over),
        .o_col_lead     (col_lead),
        .o_row_valid    (row_valid),
        .o_row_bank     (row_bank),
        .o_row_row      (row_row),
        .o_row_age      (row_age),
        .o_row_lead     (row_lead),
        .i_data_read    (1'b0),
        .i_data_idx     ('0),
        .i_issue        (i_issue),
        .i_issue_idx    (i_issue_idx),
        .o_wr_data      (),
        .o_wr_mask      (),
        .o_valid        (valid),
        .o_bank         (bank),
        .o_row          (row),
        .o_pending      (),
        .o_hit_one      (),
        .o_hit_two      (),
        .o_over_miss    (),
        .o_over_hit     (),
        .o_hit_ready    (),
        .o_first_age    (),
        .o_first_hit    (),
        .o_oldest_age   ()
    );

    assign col_left    = '0;
    assign col_started = '0;
    assign started     = '0;
    assign left        = '0;
    assign age         = u_queue.age_r;
    assign over        = u_queue.over_r;
    assign hit         = u_queue.hit_r;
    assign dep         = u_queue.dep_r;
    assign elder       = u_queue.elder;

  end

  // ==========================================================================
  // Checker
  // ==========================================================================
  fv_sched_queue_sva #(
      .WRITE      (WRITE),
      .NUM_BANKS  (NUM_BANKS),
      .DEPTH      (DEPTH),
      .OTHER_DEPTH(OTHER_DEPTH)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_age_cap    (cap),
      .i_drain      (i_drain),
      .i_aged_go    (i_aged_go),
      .i_open_nxt   (open_nxt),
      .i_row_nxt    (row_nxt),
      .i_other_valid(other_valid_r),
      .i_other_bank (other_bank_r),
      .i_other_row  (other_row_r),
      .i_other_age  (other_age_r),
      .i_blocking   (i_blocking),
      .i_withhold   (i_withhold),
      .i_boost      (WRITE ? '0 : i_boost),
      .i_rowable    (i_rowable),
      .i_hold       (i_hold),
      .i_head_ok    (i_head_ok),
      .i_count      (count),
      .i_valid      (valid),
      .i_bank       (bank),
      .i_row        (row),
      .i_left       (left),
      .i_started    (started),
      .i_age        (age),
      .i_over       (over),
      .i_hit        (hit),
      .i_dep        (dep),
      .i_elder      (elder),
      .i_issue      (i_issue),
      .i_issue_idx  (i_issue_idx),
      .o_col_valid  (col_valid),
      .o_col_idx    (col_idx),
      .o_col_bank   (col_bank),
      .o_col_left   (col_left),
      .o_col_started(col_started),
      .o_col_age    (col_age),
      .o_col_over   (col_over),
      .o_col_lead   (col_lead),
      .o_row_valid  (row_valid),
      .o_row_bank   (row_bank),
      .o_row_row    (row_row),
      .o_row_age    (row_age),
      .o_row_lead   (row_lead)
  );

  // The checker's bank state is the harness's
  ap_bank :
  assert property (@(posedge i_clk)
    !i_rst_n || (u_check.open_r == open_r && u_check.row_r == row_r));

endmodule
