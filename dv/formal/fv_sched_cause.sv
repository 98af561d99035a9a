// ============================================================================
// fv_sched_cause.sv : formal harness for causes in a phase of the oldest
// ============================================================================

module fv_sched_cause
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int RQ_DEPTH  = 4,
    parameter int WQ_DEPTH  = 4,
    parameter int CAP_MAX   = 4,
    parameter int COUNT_MAX = 2,
    parameter int TRAFFIC   = 2,
    parameter int ACT_WAIT  = 3,
    parameter int PRE_WAIT  = 2,
    parameter int COL_WAIT  = 1,
    parameter int CAUSE_MAX = 3
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input sched_cfg_t                 i_cfg,
    input logic                       i_rd_valid,
    input rd_piece_t                  i_rd,
    input logic                       i_wr_valid,
    input wr_burst_t                  i_wr,
    input logic                       i_fence_wait,
    input logic                       i_row_deny,
    input logic       [NUM_BANKS-1:0] i_rdy_act,
    input logic       [NUM_BANKS-1:0] i_rdy_pre,
    input logic       [NUM_BANKS-1:0] i_rdy_rd,
    input logic       [NUM_BANKS-1:0] i_rdy_wr
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic                       rd_credit;
  logic                       wr_credit;
  logic                       col_valid;
  phy_cmd_t                   col;
  logic                       col_grant;
  logic                       row_valid;
  phy_cmd_t                   row;
  logic                       row_grant;
  logic       [          1:0] issue_valid;
  phy_cmd_t   [          1:0] issue;
  sched_cfg_t                 cfg;
  logic       [NUM_BANKS-1:0] rdy_act;
  logic       [NUM_BANKS-1:0] rdy_pre;
  logic       [NUM_BANKS-1:0] rdy_rd;
  logic       [NUM_BANKS-1:0] rdy_wr;
  rd_piece_t                  rd;
  wr_burst_t                  wr;
  logic                       started;

  evn_sched #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cfg        (cfg),
      .i_rd_valid   (i_rd_valid),
      .i_rd         (rd),
      .o_rd_credit  (rd_credit),
      .i_wr_valid   (i_wr_valid),
      .i_wr         (wr),
      .o_wr_credit  (wr_credit),
      .o_wr_retired (),
      .i_fence_wait (i_fence_wait),
      .o_col_valid  (col_valid),
      .o_col        (col),
      .i_col_grant  (col_grant),
      .o_row_valid  (row_valid),
      .o_row        (row),
      .i_row_grant  (row_grant),
      .o_wr_data    (),
      .o_wr_mask    (),
      .i_rdy_act    (rdy_act),
      .i_rdy_pre    (rdy_pre),
      .i_rdy_rd     (rdy_rd),
      .i_rdy_wr     (rdy_wr),
      .i_issue_valid(issue_valid),
      .i_issue      (issue),
      .i_act_block  ('0),
      .i_bank_force ('0),
      .o_bank_busy  (),
      .o_rd_pending (),
      .o_wr_pending (),
      .o_drain      ()
  );

  fv_sched_open_sva #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rq_valid    (u_sched.rq_valid),
      .i_rq_started  (u_sched.rq_started),
      .i_rq_bank     (u_sched.rq_bank),
      .i_rq_row      (u_sched.rq_row),
      .i_rq_hit      (u_sched.u_rdq.hit_r),
      .i_rq_age      (u_sched.rq_age),
      .i_wq_valid    (u_sched.wq_valid),
      .i_wq_bank     (u_sched.wq_bank),
      .i_wq_age      (u_sched.u_wrq.age_r),
      .i_act_valid   (u_sched.act_valid),
      .i_act_bank    (u_sched.act_bank),
      .i_close       (u_sched.close),
      .i_open        (u_sched.open),
      .i_open_row    (u_sched.u_bank.row_r),
      .i_busy        (u_sched.busy_r),
      .i_last_valid  (u_sched.u_pick.last_valid_r),
      .i_last_wr     (u_sched.u_pick.last_wr_r),
      .i_last_idx    (u_sched.u_pick.last_idx_r),
      .i_last_bank   (u_sched.u_pick.last_bank_r),
      .i_rd_head     (u_sched.rd_head_r),
      .i_wr_head     (u_sched.wr_head_r),
      .i_left        (u_sched.left_r),
      .i_rd_seen     (u_sched.rd_seen_r),
      .i_reads_held  (u_sched.reads_held),
      .i_rq_pending  (u_sched.rq_pending),
      .i_wq_pending  (u_sched.wq_pending),
      .i_rq_first_age(u_sched.rq_first_age),
      .i_wq_first_age(u_sched.wq_first_age)
  );

  fv_sched_cause_sva #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .CAUSE_MAX(CAUSE_MAX)
  ) u_cause (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_issue_valid (issue_valid),
      .i_issue       (issue),
      .o_col_valid   (col_valid),
      .o_col         (col),
      .i_col_grant   (col_grant),
      .o_row_valid   (row_valid),
      .o_row         (row),
      .i_row_grant   (row_grant),
      .i_act_block   ('0),
      .i_bank_force  ('0),
      .i_open_nxt    (u_sched.open_nxt),
      .i_row_nxt     (u_sched.row_nxt),
      .i_rq_valid    (u_sched.rq_valid),
      .i_rq_bank     (u_sched.rq_bank),
      .i_rq_row      (u_sched.rq_row),
      .i_rq_age      (u_sched.rq_age),
      .i_rq_over     (u_sched.u_rdq.over_r),
      .i_rq_started  (u_sched.rq_started),
      .i_rq_elder    (u_sched.u_rdq.elder),
      .i_rd_issue    (u_sched.rd_issue),
      .i_rd_issue_idx(u_sched.rd_issue_idx),
      .i_reads_held  (u_sched.reads_held),
      .i_wq_valid    (u_sched.wq_valid),
      .i_wq_bank     (u_sched.wq_bank),
      .i_wq_row      (u_sched.wq_row),
      .i_wq_age      (u_sched.u_wrq.age_r),
      .i_wq_over     (u_sched.u_wrq.over_r),
      .i_wq_elder    (u_sched.u_wrq.elder),
      .i_wr_issue    (u_sched.wr_issue),
      .i_wr_issue_idx(u_sched.wr_read_idx)
  );

  // Queue entries, order and candidates, as proved for each queue alone
  fv_sched_queue_sva #(
      .WRITE      (1'b0),
      .NUM_BANKS  (NUM_BANKS),
      .DEPTH      (RQ_DEPTH),
      .OTHER_DEPTH(WQ_DEPTH)
  ) u_rd_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_age_cap    (cfg.age_cap),
      .i_drain      (u_sched.drain_r),
      .i_aged_go    (u_sched.drain_spent_r),
      .i_open_nxt   (u_sched.open_nxt),
      .i_row_nxt    (u_sched.row_nxt),
      .i_other_valid(u_sched.u_wrq.valid_r),
      .i_other_bank (u_sched.u_wrq.bank_r),
      .i_other_row  (u_sched.u_wrq.row_r),
      .i_other_age  (u_sched.u_wrq.age_r),
      .i_blocking   (u_sched.rq_blocking),
      .i_withhold   (u_sched.withhold),
      .i_boost      (u_sched.boost),
      .i_rowable    (u_sched.rowable),
      .i_hold       (u_sched.hold),
      .i_head_ok    (u_sched.rd_head_ok),
      .i_count      (u_sched.u_rdq.count_r),
      .i_valid      (u_sched.u_rdq.valid_r),
      .i_bank       (u_sched.u_rdq.bank_r),
      .i_row        (u_sched.u_rdq.row_r),
      .i_left       (u_sched.u_rdq.left_r),
      .i_started    (u_sched.u_rdq.started_r),
      .i_age        (u_sched.u_rdq.age_r),
      .i_over       (u_sched.u_rdq.over_r),
      .i_hit        (u_sched.u_rdq.hit_r),
      .i_dep        (u_sched.u_rdq.dep_r),
      .i_elder      (u_sched.u_rdq.elder),
      .i_issue      (u_sched.rd_issue),
      .i_issue_idx  (u_sched.rd_issue_idx),
      .o_col_valid  (u_sched.u_rdq.o_col_valid),
      .o_col_idx    (u_sched.u_rdq.o_col_idx),
      .o_col_bank   (u_sched.u_rdq.o_col_bank),
      .o_col_left   (u_sched.u_rdq.o_col_left),
      .o_col_started(u_sched.u_rdq.o_col_started),
      .o_col_age    (u_sched.u_rdq.o_col_age),
      .o_col_over   (u_sched.u_rdq.o_col_over),
      .o_col_lead   (u_sched.u_rdq.o_col_lead),
      .o_row_valid  (u_sched.u_rdq.o_row_valid),
      .o_row_bank   (u_sched.u_rdq.o_row_bank),
      .o_row_row    (u_sched.u_rdq.o_row_row),
      .o_row_age    (u_sched.u_rdq.o_row_age),
      .o_row_lead   (u_sched.u_rdq.o_row_lead)
  );

  fv_sched_queue_sva #(
      .WRITE      (1'b1),
      .NUM_BANKS  (NUM_BANKS),
      .DEPTH      (WQ_DEPTH),
      .OTHER_DEPTH(RQ_DEPTH)
  ) u_wr_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_age_cap    (cfg.age_cap),
      .i_drain      (u_sched.drain_r),
      .i_aged_go    (1'b0),
      .i_open_nxt   (u_sched.open_nxt),
      .i_row_nxt    (u_sched.row_nxt),
      .i_other_valid(u_sched.u_rdq.valid_r),
      .i_other_bank (u_sched.u_rdq.bank_r),
      .i_other_row  (u_sched.u_rdq.row_r),
      .i_other_age  (u_sched.u_rdq.age_r),
      .i_blocking   ('0),
      .i_withhold   (u_sched.withhold),
      .i_boost      ('0),
      .i_rowable    (u_sched.rowable),
      .i_hold       (u_sched.hold),
      .i_head_ok    (u_sched.wr_head_ok),
      .i_count      (u_sched.u_wrq.count_r),
      .i_valid      (u_sched.u_wrq.valid_r),
      .i_bank       (u_sched.u_wrq.bank_r),
      .i_row        (u_sched.u_wrq.row_r),
      .i_left       ('0),
      .i_started    ('0),
      .i_age        (u_sched.u_wrq.age_r),
      .i_over       (u_sched.u_wrq.over_r),
      .i_hit        (u_sched.u_wrq.hit_r),
      .i_dep        (u_sched.u_wrq.dep_r),
      .i_elder      (u_sched.u_wrq.elder),
      .i_issue      (u_sched.wr_issue),
      .i_issue_idx  (u_sched.wr_read_idx),
      .o_col_valid  (u_sched.u_wrq.o_col_valid),
      .o_col_idx    (u_sched.u_wrq.o_col_idx),
      .o_col_bank   (u_sched.u_wrq.o_col_bank),
      .o_col_left   ('0),
      .o_col_started('0),
      .o_col_age    (u_sched.u_wrq.o_col_age),
      .o_col_over   (u_sched.u_wrq.o_col_over),
      .o_col_lead   (u_sched.u_wrq.o_col_lead),
      .o_row_valid  (u_sched.u_wrq.o_row_valid),
      .o_row_bank   (u_sched.u_wrq.o_row_bank),
      .o_row_row    (u_sched.u_wrq.o_row_row),
      .o_row_age    (u_sched.u_wrq.o_row_age),
      .o_row_lead   (u_sched.u_wrq.o_row_lead)
  );

  // ==========================================================================
  // Arbiter model
  // ==========================================================================
  // Column offers are always granted. A row offer may lose its slot to a
  // column command, but never in two cycles running. No refresh acts on the
  // banks.
  logic deny_r;

  assign col_grant = col_valid;
  assign row_grant = row_valid && !(i_row_deny && col_valid && !deny_r);

  always_comb begin
    issue_valid[0] = col_grant;
    issue[0]       = col;
    issue_valid[1] = row_grant;
    issue[1]       = row;
  end

  // ==========================================================================
  // Senders and queue facts
  // ==========================================================================
  fv_sched_env #(
      .NUM_BANKS(NUM_BANKS),
      .RQ_DEPTH (RQ_DEPTH),
      .WQ_DEPTH (WQ_DEPTH),
      .CAP_MAX  (CAP_MAX),
      .COUNT_MAX(COUNT_MAX)
  ) u_env (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_cfg     (i_cfg),
      .i_rd_valid(i_rd_valid),
      .i_rd      (i_rd),
      .i_wr_valid(i_wr_valid),
      .i_wr      (i_wr),
      .o_cfg     (cfg),
      .o_rd      (rd),
      .o_wr      (wr),
      .o_started (started)
  );

  // A piece in progress has one burst left
  logic run_ok;

  always_comb begin
    run_ok = 1'b1;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      run_ok &= !u_sched.rq_started[e] || 32'(u_sched.u_rdq.left_r[e]) < COUNT_MAX;
    end
  end

  ap_run :
  assert property (@(posedge i_clk) !i_rst_n || run_ok);

  // Dependencies name queued requests of the other queue to the same row,
  // older than the waiting one
  logic dep_ok;

  always_comb begin
    dep_ok = 1'b1;
    for (int r = 0; r < RQ_DEPTH; r++) begin
      for (int w = 0; w < WQ_DEPTH; w++) begin
        if (u_sched.rq_valid[r] && u_sched.u_rdq.dep_r[r][w]) begin
          dep_ok &= u_sched.wq_valid[w] && (u_sched.wq_bank[w] == u_sched.rq_bank[r])
                    && (u_sched.wq_row[w] == u_sched.rq_row[r])
                    && (u_sched.u_wrq.age_r[w] >= u_sched.rq_age[r]);
        end
        if (u_sched.wq_valid[w] && u_sched.u_wrq.dep_r[w][r]) begin
          dep_ok &= u_sched.rq_valid[r] && (u_sched.wq_bank[w] == u_sched.rq_bank[r])
                    && (u_sched.wq_row[w] == u_sched.rq_row[r])
                    && (u_sched.rq_age[r] > u_sched.u_wrq.age_r[w] || u_sched.rq_age[r] == '1);
        end
      end
    end
  end

  ap_dep :
  assert property (@(posedge i_clk) !i_rst_n || dep_ok);

  // A bank held for a conflict is open, and its head, the older of its first
  // read (if the drain lets reads take part) and its first write, misses the
  // open row
  logic conflict_ok;

  always_comb begin
    conflict_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic head_rd;
      head_rd = u_sched.rq_pending[b] && u_sched.rd_seen_r[b]
                && (!u_sched.wq_pending[b] || u_sched.rq_first_age[b] > u_sched.wq_first_age[b]);
      if (u_sched.conflict_r[b] && u_sched.rq_first_age[b] != '1
          && u_sched.wq_first_age[b] != '1) begin
        conflict_ok &= u_sched.open[b]
                       && (head_rd ? !u_sched.rq_first_hit[b]
                                   : (u_sched.wq_pending[b] && !u_sched.wq_first_hit[b]));
      end
    end
  end

  ap_conflict :
  assert property (@(posedge i_clk) !i_rst_n || conflict_ok);

  // The queue checkers' last issue is the pick stage's last grant
  logic last_ok;

  always_comb begin
    last_ok = (u_rd_queue.issue_r == (u_sched.u_pick.last_valid_r && !u_sched.u_pick.last_wr_r))
              && (u_wr_queue.issue_r == (u_sched.u_pick.last_valid_r && u_sched.u_pick.last_wr_r));
    if (u_rd_queue.issue_r) begin
      last_ok &= (u_sched.u_pick.last_idx_r == u_rd_queue.issue_idx_r)
                 && (u_sched.u_pick.last_bank_r == u_sched.rq_bank[u_rd_queue.issue_idx_r]);
    end
    if (u_wr_queue.issue_r) begin
      last_ok &= (u_sched.u_pick.last_idx_r == u_wr_queue.issue_idx_r)
                 && (u_sched.u_pick.last_bank_r == u_sched.wq_bank[u_wr_queue.issue_idx_r]);
    end
  end

  ap_last :
  assert property (@(posedge i_clk) !i_rst_n || last_ok);

  // The configuration is constant, so the queue checkers' copies of the age
  // cap never moved for a queued entry
  ap_cap :
  assert property (@(posedge i_clk) !i_rst_n
    || (u_rd_queue.cap_r == cfg.age_cap && (u_rd_queue.cap_moved_r & u_sched.rq_valid) == '0
        && u_wr_queue.cap_r == cfg.age_cap && (u_wr_queue.cap_moved_r & u_sched.wq_valid) == '0));

  // The checker's oldest request of the last cycle is still the oldest while
  // it is queued, and its phase of the last cycle follows from the bank
  // state that the queues saw then, which the bank state holds now. No
  // refresh acts, so no cycle is loud.
  logic       prev_ok;
  logic       prev_wr;
  logic [1:0] prev_idx;
  logic       prev_queued;
  logic       prev_started;
  logic       prev_bank;
  logic       prev_row;
  logic [1:0] prev_phase;

  always_comb begin
    prev_wr = u_cause.old_id_r >= RQ_DEPTH;
    prev_idx = 2'(u_cause.old_id_r);
    prev_queued  = u_cause.old_valid_r
                   && (prev_wr ? u_sched.wq_valid[prev_idx] : u_sched.rq_valid[prev_idx]);
    prev_started = !prev_wr && u_sched.rq_started[prev_idx]
                   && !(u_sched.u_pick.last_valid_r && !u_sched.u_pick.last_wr_r
                        && u_sched.u_pick.last_idx_r == prev_idx);
    prev_bank = prev_wr ? u_sched.wq_bank[prev_idx] : u_sched.rq_bank[prev_idx];
    prev_row = prev_wr ? u_sched.wq_row[prev_idx][0] : u_sched.rq_row[prev_idx][0];
    if (prev_started) begin
      prev_phase = 2'd3;
    end else if (!u_sched.u_bank.open_r[prev_bank]) begin
      prev_phase = 2'd1;
    end else if (u_sched.u_bank.row_r[prev_bank][0] == prev_row) begin
      prev_phase = 2'd2;
    end else begin
      prev_phase = 2'd0;
    end
    prev_ok = u_cause.loud_r == '0;
    if (prev_queued
        && (prev_wr ? u_sched.u_wrq.age_r[prev_idx] : u_sched.rq_age[prev_idx]) != '1) begin
      prev_ok &= u_cause.old_valid && (u_cause.old_id == u_cause.old_id_r)
                 && (u_cause.phase_r == prev_phase);
    end
  end

  ap_prev :
  assert property (@(posedge i_clk) !i_rst_n || prev_ok);

  // The checker's settle count stays within its bound
  ap_settle :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_cause.settle_r) <= u_cause.SETTLE);


  // ==========================================================================
  // Ready bits
  // ==========================================================================
  logic [TRAFFIC-1:0] open_prev;

  fv_sched_ready #(
      .NUM_BANKS(NUM_BANKS),
      .TRAFFIC  (TRAFFIC),
      .ACT_WAIT (ACT_WAIT),
      .PRE_WAIT (PRE_WAIT),
      .COL_WAIT (COL_WAIT)
  ) u_ready (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_started    (started),
      .i_issue_valid(issue_valid),
      .i_issue      (issue),
      .i_rdy_act    (i_rdy_act),
      .i_rdy_pre    (i_rdy_pre),
      .i_rdy_rd     (i_rdy_rd),
      .i_rdy_wr     (i_rdy_wr),
      .o_rdy_act    (rdy_act),
      .o_rdy_pre    (rdy_pre),
      .o_rdy_rd     (rdy_rd),
      .o_rdy_wr     (rdy_wr),
      .o_open_prev  (open_prev)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deny_r <= 1'b0;
    end else begin
      deny_r <= row_valid && !row_grant;
    end
  end

  // The timers see a command's bank state a cycle before the scheduler does
  ap_open_model :
  assert property (@(posedge i_clk) !i_rst_n || open_prev == u_sched.open[TRAFFIC-1:0]);

endmodule
