// ============================================================================
// fv_sched_cause_sva.sv : other requests' commands in a phase of the oldest
// ============================================================================

module fv_sched_cause_sva
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int RQ_DEPTH   = 64,
    parameter  int WQ_DEPTH   = 64,
    parameter  int SETTLE     = 5,
    parameter  int CAUSE_MAX  = 2,
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int BA_USED_W  = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W,
    localparam int RQ_IDX_W   = $clog2(RQ_DEPTH),
    localparam int WQ_IDX_W   = $clog2(WQ_DEPTH),
    localparam int AGE_W      = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Commands issued and the offers they came from
    input logic     [          1:0] i_issue_valid,
    input phy_cmd_t [          1:0] i_issue,
    input logic                     o_col_valid,
    input phy_cmd_t                 o_col,
    input logic                     i_col_grant,
    input logic                     o_row_valid,
    input phy_cmd_t                 o_row,
    input logic                     i_row_grant,
    input logic     [NUM_BANKS-1:0] i_act_block,
    input logic     [NUM_BANKS-1:0] i_bank_force,

    // Bank state after the commands issued before this cycle
    input logic [NUM_BANKS-1:0]            i_open_nxt,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] i_row_nxt,

    // Queues
    input logic [RQ_DEPTH-1:0]                 i_rq_valid,
    input logic [RQ_DEPTH-1:0][BANK_IDX_W-1:0] i_rq_bank,
    input logic [RQ_DEPTH-1:0][     ROW_W-1:0] i_rq_row,
    input logic [RQ_DEPTH-1:0][     AGE_W-1:0] i_rq_age,
    input logic [RQ_DEPTH-1:0]                 i_rq_over,
    input logic [RQ_DEPTH-1:0]                 i_rq_started,
    input logic [RQ_DEPTH-1:0][  RQ_DEPTH-1:0] i_rq_elder,
    input logic                                i_rd_issue,
    input logic [RQ_IDX_W-1:0]                 i_rd_issue_idx,
    input logic                                i_reads_held,
    input logic [WQ_DEPTH-1:0]                 i_wq_valid,
    input logic [WQ_DEPTH-1:0][BANK_IDX_W-1:0] i_wq_bank,
    input logic [WQ_DEPTH-1:0][     ROW_W-1:0] i_wq_row,
    input logic [WQ_DEPTH-1:0][     AGE_W-1:0] i_wq_age,
    input logic [WQ_DEPTH-1:0]                 i_wq_over,
    input logic [WQ_DEPTH-1:0][  WQ_DEPTH-1:0] i_wq_elder,
    input logic                                i_wr_issue,
    input logic [WQ_IDX_W-1:0]                 i_wr_issue_idx
);

  localparam int ID_W = $clog2(RQ_DEPTH + WQ_DEPTH) + 1;
  localparam int COUNT_W = $clog2(CAUSE_MAX + 4);
  localparam int SETTLE_W = $clog2(SETTLE + 1);
  localparam int QUIET_CYCLES = 4;

  // ==========================================================================
  // Oldest request
  // ==========================================================================
  // Taken from the order matrices, a write ahead of a read of equal age
  logic [  RQ_DEPTH-1:0] rq_oldest;
  logic [  WQ_DEPTH-1:0] wq_oldest;
  logic [     AGE_W-1:0] rq_oldest_age;
  logic [     AGE_W-1:0] wq_oldest_age;
  logic                  old_valid;
  logic                  old_wr;
  logic [      ID_W-1:0] old_id;
  logic [BANK_IDX_W-1:0] old_bank;
  logic [     ROW_W-1:0] old_row;
  logic                  old_started;
  logic                  old_over;
  logic [     AGE_W-1:0] old_age;
  logic [  RQ_IDX_W-1:0] old_rd_idx;
  logic [  WQ_IDX_W-1:0] old_wr_idx;

  always_comb begin
    rq_oldest_age = '0;
    wq_oldest_age = '0;
    old_bank      = '0;
    old_row       = '0;
    old_started   = 1'b0;
    old_over      = 1'b0;
    old_id        = '0;
    old_rd_idx    = '0;
    old_wr_idx    = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq_oldest[e] = i_rq_valid[e] && !(|(i_rq_valid & i_rq_elder[e]));
      rq_oldest_age |= rq_oldest[e] ? i_rq_age[e] : '0;
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      wq_oldest[e] = i_wq_valid[e] && !(|(i_wq_valid & i_wq_elder[e]));
      wq_oldest_age |= wq_oldest[e] ? i_wq_age[e] : '0;
    end
    old_valid = (|rq_oldest) || (|wq_oldest);
    old_wr    = (|wq_oldest) && (!(|rq_oldest) || wq_oldest_age >= rq_oldest_age);
    old_age   = old_wr ? wq_oldest_age : rq_oldest_age;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (rq_oldest[e] && !old_wr) begin
        old_id      = ID_W'(e);
        old_rd_idx  = RQ_IDX_W'(e);
        old_bank    = i_rq_bank[e];
        old_row     = i_rq_row[e];
        old_started = i_rq_started[e];
        old_over    = i_rq_over[e];
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wq_oldest[e] && old_wr) begin
        old_id     = ID_W'(RQ_DEPTH + e);
        old_wr_idx = WQ_IDX_W'(e);
        old_bank   = i_wq_bank[e];
        old_row    = i_wq_row[e];
        old_over   = i_wq_over[e];
      end
    end
  end

  // ==========================================================================
  // Phase and causes
  // ==========================================================================
  // The phase follows the bank state left by the commands issued so far:
  // bank open on another row (0), closed (1), open on the request's row (2)
  // and piece started (3). A cause is a command of another request that the
  // timing table links to the oldest request's next command: an ACT, RD or
  // WR to its bank for a PRE, an ACT to any bank or a close of its bank for
  // an ACT, and an ACT to its bank or any RD or WR for a burst. Its own PRE
  // and ACT are those that move it on, whoever they were picked for.
  logic [1:0] phase;
  logic [1:0] own;
  logic [1:0] cause;
  logic       quiet;

  always_comb begin
    if (old_started) begin
      phase = 2'd3;
    end else if (!i_open_nxt[old_bank]) begin
      phase = 2'd1;
    end else if (i_row_nxt[old_bank] == old_row) begin
      phase = 2'd2;
    end else begin
      phase = 2'd0;
    end
    quiet = !(|i_act_block) && !(|i_bank_force);
    for (int s = 0; s < 2; s++) begin
      logic [BANK_IDX_W-1:0] bank;
      logic                  col;
      bank = BANK_IDX_W'({i_issue[s].bg, i_issue[s].ba[BA_USED_W-1:0]});
      col  = i_issue[s].cmd inside {CMD_RD, CMD_WR};
      if (i_issue_valid[s]
          && !(i_col_grant && o_col_valid && i_issue[s] == o_col)
          && !(i_row_grant && o_row_valid && i_issue[s] == o_row)) begin
        quiet = 1'b0;
      end
      own[s] = (col && i_col_grant && o_col_valid && i_issue[s] == o_col
                && (old_wr ? (i_wr_issue && i_wr_issue_idx == old_wr_idx)
                           : (i_rd_issue && i_rd_issue_idx == old_rd_idx)))
               || (bank == old_bank && phase == 2'd0 && i_issue[s].cmd == CMD_PRE)
               || (bank == old_bank && phase == 2'd1 && i_issue[s].cmd == CMD_ACT
                   && i_issue[s].row == old_row);
      unique case (phase)
        2'd0: cause[s] = bank == old_bank && (col || i_issue[s].cmd == CMD_ACT);
        2'd1:
        cause[s] = (i_issue[s].cmd == CMD_ACT)
                         || (bank == old_bank && (i_issue[s].cmd == CMD_PRE
                                                  || (col && i_issue[s].ap)));
        default: cause[s] = col || (bank == old_bank && i_issue[s].cmd == CMD_ACT);
      endcase
      cause[s] = cause[s] && i_issue_valid[s] && !own[s];
    end
  end

  // ==========================================================================
  // Count per phase
  // ==========================================================================
  // Causes are counted once the request has been the oldest past the cap
  // for SETTLE cycles, and afresh in each phase. Cycles in which a drain
  // holds the request back are counted with the drain hold, so the count
  // restarts after them. Refresh commands, blocks and forces restart it too,
  // once their effects have passed through the pipeline. Ages that have
  // stopped at 65,535 no longer order the requests, so such a request is
  // left out.
  logic                    old_valid_r;
  logic [        ID_W-1:0] old_id_r;
  logic [             1:0] phase_r;
  logic [    SETTLE_W-1:0] settle_r;
  logic [    SETTLE_W-1:0] settle_nxt;
  logic [     COUNT_W-1:0] count_r;
  logic [     COUNT_W-1:0] count_nxt;
  logic [QUIET_CYCLES-1:0] loud_r;
  logic                    same;
  logic                    held;
  logic                    counting;

  always_comb begin
    same       = quiet && (loud_r == '0) && old_valid && old_valid_r && (old_id == old_id_r)
                 && (old_age != '1);
    held = !old_wr && !old_started && i_reads_held;
    settle_nxt = (same && old_over) ? settle_r : '0;
    if (same && old_over && 32'(settle_nxt) < SETTLE) begin
      settle_nxt = settle_nxt + 1'b1;
    end
    counting  = same && old_over && 32'(settle_r) >= SETTLE && !held;
    count_nxt = (counting && phase == phase_r) ? count_r : '0;
    if (counting && count_nxt < COUNT_W'(CAUSE_MAX + 1)) begin
      count_nxt = count_nxt + COUNT_W'(cause[0]) + COUNT_W'(cause[1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_valid_r <= 1'b0;
      old_id_r    <= '0;
      phase_r     <= '0;
      settle_r    <= '0;
      count_r     <= '0;
      loud_r      <= '0;
    end else begin
      old_valid_r <= old_valid;
      old_id_r    <= old_id;
      phase_r     <= phase;
      settle_r    <= settle_nxt;
      count_r     <= count_nxt;
      loud_r      <= {loud_r[QUIET_CYCLES-2:0], !quiet};
    end
  end

`ifdef FORMAL
  ap_cause :
  assert property (@(posedge i_clk) !i_rst_n || 32'(count_r) <= CAUSE_MAX);
`else
  // few commands of other requests delay the oldest request in one phase
  a_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= CAUSE_MAX);
`endif

endmodule
