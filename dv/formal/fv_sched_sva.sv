// ============================================================================
// fv_sched_sva.sv : scheduler age-cap progress checker
// ============================================================================

module fv_sched_sva
  import evn_pkg::*;
#(
    parameter int       NUM_BANKS    = 16,
    parameter int       RQ_DEPTH     = 64,
    parameter int       WQ_DEPTH     = 64,
    parameter int       CAP_BOUND    = 64,
    parameter bit       RESET_TIMING = 1'b0,
    parameter int       TAG_ENTRIES  = 1024,
    parameter int       HOLD_SLACK   = 3,
    parameter int       OPEN_BOUND   = 1024,
    parameter int       SHUT_BOUND   = 1024,
    parameter int       HIT_BOUND    = 1024,
    parameter int       RUN_BOUND    = 1024,
    parameter int       CAP_MAX      = 65535,
    parameter int       OFFER_BOUND  = 4,
    parameter int       SR_EXIT      = 293,
    parameter int       PD_EXIT      = 3,
    parameter int       BURSTS_MAX   = MAX_REC_BURSTS,
    parameter bit [5:0] CHECKS       = 6'b111111
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input sched_cfg_t                        i_cfg,
    input logic                              i_rd_valid,
    input rd_piece_t                         i_rd,
    input logic                              i_wr_valid,
    input wr_burst_t                         i_wr,
    input logic       [                 1:0] i_issue_valid,
    input phy_cmd_t   [                 1:0] i_issue,
    input logic                              o_col_valid,
    input phy_cmd_t                          o_col,
    input logic                              i_col_grant,
    input logic       [          LINE_W-1:0] o_wr_data,
    input logic       [      ROB_LINE_W-1:0] i_track_tag,
    input logic       [                 7:0] i_track_data,
    input logic                              o_row_valid,
    input phy_cmd_t                          o_row,
    input logic                              i_row_grant,
    input logic       [       NUM_BANKS-1:0] i_act_block,
    input logic       [       NUM_BANKS-1:0] i_bank_force,
    input logic       [$clog2(RQ_DEPTH)-1:0] i_rq_push_idx,
    input logic       [$clog2(WQ_DEPTH)-1:0] i_wq_push_idx,
    input logic                              i_wq_issue,
    input logic       [$clog2(WQ_DEPTH)-1:0] i_wq_issue_idx,

    // Scheduler state for the invariants
    input logic [         NUM_BANKS-1:0]                        i_open,
    input logic [         NUM_BANKS-1:0][            ROW_W-1:0] i_open_row,
    input logic [         NUM_BANKS-1:0]                        i_conflict,
    input logic [$clog2(RQ_DEPTH+1)-1:0]                        i_rq_count,
    input logic [          RQ_DEPTH-1:0]                        i_rq_valid,
    input logic [          RQ_DEPTH-1:0][$clog2(NUM_BANKS)-1:0] i_rq_bank,
    input logic [          RQ_DEPTH-1:0][            ROW_W-1:0] i_rq_row,
    input logic [          RQ_DEPTH-1:0][                 15:0] i_rq_age,
    input logic [          RQ_DEPTH-1:0][       ROB_LINE_W-1:0] i_rq_tag,
    input logic [          RQ_DEPTH-1:0][         NBURST_W-1:0] i_rq_left,
    input logic [          RQ_DEPTH-1:0]                        i_rq_started,
    input logic                                                 i_reads_held,
    input logic [          RQ_DEPTH-1:0]                        i_rq_over,
    input logic [          RQ_DEPTH-1:0]                        i_rq_hit,
    input logic [          RQ_DEPTH-1:0][         WQ_DEPTH-1:0] i_rq_dep,
    input logic [          RQ_DEPTH-1:0][         RQ_DEPTH-1:0] i_rq_elder,
    input logic [$clog2(WQ_DEPTH+1)-1:0]                        i_wq_count,
    input logic [          WQ_DEPTH-1:0]                        i_wq_valid,
    input logic [          WQ_DEPTH-1:0][$clog2(NUM_BANKS)-1:0] i_wq_bank,
    input logic [          WQ_DEPTH-1:0][            ROW_W-1:0] i_wq_row,
    input logic [          WQ_DEPTH-1:0][                 15:0] i_wq_age,
    input logic [          WQ_DEPTH-1:0]                        i_wq_over,
    input logic [          WQ_DEPTH-1:0]                        i_wq_hit,
    input logic [          WQ_DEPTH-1:0][         RQ_DEPTH-1:0] i_wq_dep,
    input logic [          WQ_DEPTH-1:0][         WQ_DEPTH-1:0] i_wq_elder,
    input logic [  $clog2(RQ_DEPTH)-1:0]                        i_rq_issue_idx,
    input logic [         NUM_BANKS-1:0]                        i_rdy_act,
    input logic [         NUM_BANKS-1:0]                        i_rdy_pre,
    input logic [         NUM_BANKS-1:0]                        i_rdy_rd,
    input logic [         NUM_BANKS-1:0]                        i_rdy_wr,
    input logic                                                 i_stalled
);

  // ==========================================================================
  // Wait bound
  // ==========================================================================
  // With RESET_TIMING the bound is B of the scheduling rules at the reset
  // timing table (a piece miss of BURSTS_MAX bursts, a write miss, 297 tCK a
  // REFAB, 155 a REFPB, a tREFI of 3120, 293 cycles an SRX and 3 a PDX), for
  // the age cap in use and the power states and power-down cycles of the
  // wait. The
  // refresh settings are not seen here, so the largest B over the three modes
  // and every postpone plus pull-in limit in force is taken. All-bank mode
  // is largest at a room of 16, while per-bank mode's fallback term is not
  // monotonic in the room, so every room is tried.
`ifndef FORMAL
  localparam int RCD_TCK = 15;
  localparam int RP_TCK = 15;
  localparam int RAS_TCK = 34;
  localparam int RC_TCK = 48;
  localparam int RTP_TCK = 6;
  localparam int WR_TCK = 28;
  localparam int CCD_L_TCK = 4;
  localparam int REFAB_TCK = 297;
  localparam int REFPB_TCK = 155;
  localparam int REFI_TCK = 3120;

  // Row misses of a piece and of a write, tPIECE and tWRITE
  localparam int PIECE_OPEN_TCK = RCD_TCK + (BURSTS_MAX - 1) * CCD_L_TCK + RTP_TCK;
  localparam int PIECE_MISS_TCK = (RP_TCK + (PIECE_OPEN_TCK > RAS_TCK ? PIECE_OPEN_TCK : RAS_TCK)
                                   > RC_TCK) ?
                                  RP_TCK + (PIECE_OPEN_TCK > RAS_TCK ? PIECE_OPEN_TCK : RAS_TCK) :
                                  RC_TCK;
  localparam int WRITE_OPEN_TCK = RCD_TCK + WR_TCK;
  localparam int WRITE_MISS_TCK = (RP_TCK + (WRITE_OPEN_TCK > RAS_TCK ? WRITE_OPEN_TCK : RAS_TCK)
                                   > RC_TCK) ?
                                  RP_TCK + (WRITE_OPEN_TCK > RAS_TCK ? WRITE_OPEN_TCK : RAS_TCK) :
                                  RC_TCK;

  // B of the scheduling rules' tables for the default build, with no power
  // state and with two self-refresh stays, in all-bank mode
  localparam int BOUND_ALL_BANK = 8239;
  localparam int BOUND_TWO_SRX = 8825;

  function automatic int unsigned reset_wait_bound(input int unsigned age, input int unsigned srx,
                                                   input int unsigned pdx, input int unsigned down);
    int unsigned fixed;
    int unsigned worst;
    fixed = age + ((RQ_DEPTH + 1) * PIECE_MISS_TCK + WQ_DEPTH * WRITE_MISS_TCK + 1) / 2 + 8
            + 8 * WQ_DEPTH + srx * SR_EXIT + pdx * PD_EXIT;
    worst = 0;
    for (int mode = 0; mode < 3; mode++) begin
      for (int room = 1; room <= 16; room++) begin
        int unsigned bound;
        int unsigned last;
        int unsigned accruals;
        int unsigned fallbacks;
        if ((mode == 0 && room != 16) || (mode == 1 && room < 2) || (mode == 2 && room != 1)) begin
          continue;
        end
        bound = fixed;
        do begin
          last      = bound;
          accruals  = 2 * (last + down) / REFI_TCK + 1;
          fallbacks = (accruals < room) ? accruals + 1 : 2 * accruals;
          unique case (mode)
            0: bound = fixed + ((accruals + room) * REFAB_TCK + 1) / 2;
            1: bound = fixed + ((accruals + room) * REFPB_TCK + fallbacks * REFAB_TCK + 1) / 2;
            default: bound = fixed + ((accruals + 1) * REFPB_TCK + 1) / 2;
          endcase
        end while (bound != last);
        if (bound > worst) begin
          worst = bound;
        end
      end
    end
    return worst;
  endfunction
`endif

  localparam int WAIT_W = RESET_TIMING ? 20 : $clog2(CAP_MAX + CAP_BOUND + 1) + 1;
  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W;
  localparam int ENTRY_W = $clog2(TAG_ENTRIES);
  localparam int RQ_IDX_W = $clog2(RQ_DEPTH);
  localparam int WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam int GROUP_SHIFT = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W;

  // ==========================================================================
  // Power states
  // ==========================================================================
  // The wait bound leaves out the cycles from SRE to SRX and from PDE to PDX,
  // and each SRX or PDX adds its exit time. SR_EXIT and PD_EXIT are the
  // scheduling rules' figures for the reset timing table. The ledger runs
  // in power-down, so those cycles are also counted apart.
  logic              stay_r;
  logic              stay_down_r;
  logic              stay_start;
  logic              stay_end;
  logic              stay_srx;
  logic              stay_pdx;
  logic [WAIT_W-1:0] stay_extra;

  always_comb begin
    stay_start = 1'b0;
    stay_end   = 1'b0;
    stay_srx   = 1'b0;
    stay_pdx   = 1'b0;
    stay_extra = '0;
    for (int s = 0; s < 2; s++) begin
      if (i_issue_valid[s]) begin
        if (i_issue[s].cmd inside {CMD_SRE, CMD_PDE}) begin
          stay_start = 1'b1;
        end
        if (i_issue[s].cmd == CMD_SRX) begin
          stay_end   = 1'b1;
          stay_srx   = 1'b1;
          stay_extra = WAIT_W'(SR_EXIT);
        end
        if (i_issue[s].cmd == CMD_PDX) begin
          stay_end   = 1'b1;
          stay_pdx   = 1'b1;
          stay_extra = WAIT_W'(PD_EXIT);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stay_r      <= 1'b0;
      stay_down_r <= 1'b0;
    end else if (stay_start) begin
      stay_r <= 1'b1;
      stay_down_r <= i_issue_valid[0] && i_issue[0].cmd == CMD_PDE
                     || i_issue_valid[1] && i_issue[1].cmd == CMD_PDE;
    end else if (stay_end) begin
      stay_r      <= 1'b0;
      stay_down_r <= 1'b0;
    end
  end

  function automatic logic [WAIT_W-1:0] add_sat(input logic [WAIT_W-1:0] a,
                                                input logic [WAIT_W-1:0] b);
    logic [WAIT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[WAIT_W] ? '1 : sum[WAIT_W-1:0];
  endfunction

  // ==========================================================================
  // Tracked read piece
  // ==========================================================================
  // The piece whose start tag is i_track_tag is followed from its push to
  // its last burst. Its tags are unique while it is queued.
  logic                  rd_held_r;
  logic [ROB_LINE_W-1:0] rd_last_tag_r;
  logic [    WAIT_W-1:0] rd_wait_r;
  logic [    WAIT_W-1:0] rd_awake_r;
  logic [    WAIT_W-1:0] rd_allow_r;
  logic [          15:0] rd_srx_r;
  logic [          15:0] rd_pdx_r;
  logic [    WAIT_W-1:0] rd_down_r;
  logic [          31:0] rd_limit;
  logic                  rd_push;
  logic                  rd_done;
  logic                  rd_late;

  assign rd_push = i_rd_valid && i_rd.tag == i_track_tag && i_rd.count != '0;
  assign rd_done = rd_held_r && i_col_grant && o_col_valid && o_col.cmd == CMD_RD
                   && o_col.tag == rd_last_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_held_r     <= 1'b0;
      rd_last_tag_r <= '0;
      rd_wait_r     <= '0;
    end else if (rd_push) begin
      rd_held_r     <= 1'b1;
      rd_last_tag_r <= i_rd.tag + ROB_LINE_W'(i_rd.count) - ROB_LINE_W'(1);
      rd_wait_r     <= '0;
    end else if (rd_done) begin
      rd_held_r <= 1'b0;
    end else if (rd_held_r && rd_wait_r != '1) begin
      rd_wait_r <= rd_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || rd_push) begin
      rd_awake_r <= '0;
      rd_allow_r <= '0;
      rd_srx_r   <= '0;
      rd_pdx_r   <= '0;
      rd_down_r  <= '0;
    end else if (rd_held_r) begin
      rd_awake_r <= add_sat(rd_awake_r, WAIT_W'(!stay_r));
      rd_allow_r <= add_sat(rd_allow_r, stay_extra);
      rd_srx_r   <= rd_srx_r + 16'(stay_srx && rd_srx_r != '1);
      rd_pdx_r   <= rd_pdx_r + 16'(stay_pdx && rd_pdx_r != '1);
      rd_down_r  <= add_sat(rd_down_r, WAIT_W'(stay_r && stay_down_r));
    end
  end

  assign rd_late = rd_held_r && 32'(rd_awake_r) >= rd_limit;

  // ==========================================================================
  // Tracked write burst
  // ==========================================================================
  // The burst whose data starts with i_track_data is followed by the queue
  // entry it was written to, and is done when that entry's WR is granted.
  // The data that follows the grant is checked apart.
  logic                        wr_held_r;
  logic [          WAIT_W-1:0] wr_wait_r;
  logic [          WAIT_W-1:0] wr_awake_r;
  logic [          WAIT_W-1:0] wr_allow_r;
  logic [                15:0] wr_srx_r;
  logic [                15:0] wr_pdx_r;
  logic [          WAIT_W-1:0] wr_down_r;
  logic [                31:0] wr_limit;
  logic                        wr_push;
  logic                        wr_done;
  logic                        wr_late;
  logic                        wr_sent_r;
  logic [$clog2(WQ_DEPTH)-1:0] wr_entry_r;

  assign wr_push = i_wr_valid && i_wr.data[7:0] == i_track_data;
  assign wr_done = wr_held_r && i_wq_issue && i_wq_issue_idx == wr_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_held_r <= 1'b0;
      wr_wait_r <= '0;
    end else begin
      if (wr_push) begin
        wr_held_r <= 1'b1;
        wr_wait_r <= '0;
      end else if (wr_done) begin
        wr_held_r <= 1'b0;
      end else if (wr_held_r && wr_wait_r != '1) begin
        wr_wait_r <= wr_wait_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || wr_push) begin
      wr_awake_r <= '0;
      wr_allow_r <= '0;
      wr_srx_r   <= '0;
      wr_pdx_r   <= '0;
      wr_down_r  <= '0;
    end else if (wr_held_r) begin
      wr_awake_r <= add_sat(wr_awake_r, WAIT_W'(!stay_r));
      wr_allow_r <= add_sat(wr_allow_r, stay_extra);
      wr_srx_r   <= wr_srx_r + 16'(stay_srx && wr_srx_r != '1);
      wr_pdx_r   <= wr_pdx_r + 16'(stay_pdx && wr_pdx_r != '1);
      wr_down_r  <= add_sat(wr_down_r, WAIT_W'(stay_r && stay_down_r));
    end
  end

  assign wr_late = wr_held_r && 32'(wr_awake_r) >= wr_limit;

  // ==========================================================================
  // Limits of the tracked requests
  // ==========================================================================
`ifdef FORMAL
  assign rd_limit = 32'(i_cfg.age_cap) + CAP_BOUND + 32'(rd_allow_r);
  assign wr_limit = 32'(i_cfg.age_cap) + CAP_BOUND + 32'(wr_allow_r);
`else
  if (RESET_TIMING) begin : g_reset_limit
    always_comb begin
      rd_limit = reset_wait_bound(i_cfg.age_cap, rd_srx_r, rd_pdx_r, rd_down_r);
      wr_limit = reset_wait_bound(i_cfg.age_cap, wr_srx_r, wr_pdx_r, wr_down_r);
    end

    // The bound's terms against the figures of the scheduling rules for the
    // default build, with no power state and with two self-refresh stays
    initial begin
      if (RQ_DEPTH == 64 && WQ_DEPTH == 64 && BURSTS_MAX == MAX_REC_BURSTS && (reset_wait_bound(
              256, 0, 0, 0
          ) != BOUND_ALL_BANK || reset_wait_bound(
              256, 2, 0, 0
          ) != BOUND_TWO_SRX)) begin
        $error("wait bound of %0d and %0d cycles at the reset settings, not %0d and %0d",
               reset_wait_bound(256, 0, 0, 0), reset_wait_bound(256, 2, 0, 0), BOUND_ALL_BANK,
               BOUND_TWO_SRX);
      end
    end

    // the bound stays below the saturation of the wait counts
    a_limit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_limit < (32'(1) << WAIT_W) - 1 && wr_limit < (32'(1) << WAIT_W) - 1);
  end else begin : g_cap_limit
    assign rd_limit = 32'(i_cfg.age_cap) + CAP_BOUND + 32'(rd_allow_r);
    assign wr_limit = 32'(i_cfg.age_cap) + CAP_BOUND + 32'(wr_allow_r);
  end
`endif

  // ==========================================================================
  // Hold rule for the tracked read
  // ==========================================================================
  // Once the tracked piece is past the age cap and its bank is open on
  // another row, the bank completes only pieces already in progress. A first
  // burst of a piece accepted after the tracked one breaks the rule.
  // HOLD_SLACK cycles are allowed for the two-stage pick.
  logic [  NUM_BANKS-1:0]            open_r;
  logic [  NUM_BANKS-1:0][ROW_W-1:0] open_row_r;
  logic [TAG_ENTRIES-1:0]            first_r;
  logic [TAG_ENTRIES-1:0]            young_r;
  logic [ BANK_IDX_W-1:0]            track_bank_r;
  logic [      ROW_W-1:0]            track_row_r;
  logic [ BANK_IDX_W-1:0]            col_bank;
  logic [    ENTRY_W-1:0]            col_entry;
  logic                              hold;
  logic                              hold_broken;

  assign col_bank = BANK_IDX_W'({o_col.bg, o_col.ba[BA_USED_W-1:0]});
  assign col_entry = ENTRY_W'(o_col.tag);
  assign hold      = rd_held_r && 32'(rd_wait_r) >= 32'(i_cfg.age_cap) + HOLD_SLACK
                     && open_r[track_bank_r] && open_row_r[track_bank_r] != track_row_r;
  assign hold_broken = hold && o_col_valid && i_col_grant && o_col.cmd == CMD_RD
                       && col_bank == track_bank_r && first_r[col_entry] && young_r[col_entry];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= '0;
      open_row_r   <= '0;
      track_bank_r <= '0;
      track_row_r  <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (i_issue_valid[s]) begin
          logic [BANK_IDX_W-1:0] bank;
          bank = BANK_IDX_W'({i_issue[s].bg, i_issue[s].ba[BA_USED_W-1:0]});
          unique case (i_issue[s].cmd)
            CMD_ACT: begin
              open_r[bank]     <= 1'b1;
              open_row_r[bank] <= i_issue[s].row;
            end
            CMD_PRE: open_r[bank] <= 1'b0;
            CMD_RD, CMD_WR: begin
              if (i_issue[s].ap) begin
                open_r[bank] <= 1'b0;
              end
            end
            CMD_PREAB, CMD_RESET: open_r <= '0;
            default: begin
            end
          endcase
        end
      end
      if (rd_push) begin
        track_bank_r <= BANK_IDX_W'({i_rd.bg, i_rd.ba[BA_USED_W-1:0]});
        track_row_r  <= i_rd.row;
      end
    end
  end

  // A new tracked piece makes every piece still queued older than it, so the
  // marks of the previous tracked piece are dropped.
  always_ff @(posedge i_clk) begin
    if (rd_push) begin
      young_r <= '0;
    end
    if (i_rd_valid) begin
      for (int k = 0; k < MAX_REC_BURSTS; k++) begin
        if (k < 32'(i_rd.count)) begin
          first_r[ENTRY_W'(i_rd.tag+ROB_LINE_W'(k))] <= (k == 0);
          young_r[ENTRY_W'(i_rd.tag+ROB_LINE_W'(k))] <= rd_held_r && !rd_push;
        end
      end
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // Queue entries agree with the bank state, with each other and with the
  // tracked piece. The proofs need them as induction hypotheses.
  logic [ RQ_DEPTH-1:0] rq_entry_ok;
  logic [ WQ_DEPTH-1:0] wq_entry_ok;
  logic [ RQ_DEPTH-1:0] rq_order_ok;
  logic [ WQ_DEPTH-1:0] wq_order_ok;
  logic [ RQ_DEPTH-1:0] rq_track;
  logic [NUM_BANKS-1:0] conflict_ok;
  logic                 rq_count_ok;
  logic                 wq_count_ok;
  logic                 track_ok;
  logic [         31:0] rd_age;

  function automatic logic over_cap(input logic [15:0] age, input logic [15:0] cap);
    return (cap == '0) || (age > cap);
  endfunction

  always_comb begin
    logic [$clog2(RQ_DEPTH+1)-1:0] rq_sum;
    logic [$clog2(WQ_DEPTH+1)-1:0] wq_sum;
    rq_sum = '0;
    wq_sum = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq_sum += $bits(rq_sum)'(i_rq_valid[e]);
      rq_entry_ok[e] = 1'b1;
      rq_order_ok[e] = 1'b1;
      if (i_rq_valid[e]) begin
        rq_entry_ok[e] = (i_rq_left[e] != '0)
                         && (!i_rq_started[e] || (i_rq_hit[e] && i_rq_dep[e] == '0))
                         && (i_rq_hit[e] == (i_open[i_rq_bank[e]]
                                             && i_open_row[i_rq_bank[e]] == i_rq_row[e]))
                         && (i_rq_over[e] == over_cap(i_rq_age[e], i_cfg.age_cap));
        for (int w = 0; w < WQ_DEPTH; w++) begin
          if (i_rq_dep[e][w] && !(i_wq_valid[w] && i_wq_bank[w] == i_rq_bank[e]
                                   && i_wq_row[w] == i_rq_row[e]
                                   && i_wq_age[w] >= i_rq_age[e])) begin
            rq_entry_ok[e] = 1'b0;
          end
        end
        for (int j = 0; j < RQ_DEPTH; j++) begin
          // One piece in progress per bank group
          if (j != e && i_rq_valid[j] && i_rq_started[e] && i_rq_started[j]
              && BG_W'(i_rq_bank[e] >> GROUP_SHIFT) == BG_W'(i_rq_bank[j] >> GROUP_SHIFT)) begin
            rq_entry_ok[e] = 1'b0;
          end
          if (j != e && i_rq_valid[j]
              && ((i_rq_age[j] > i_rq_age[e] && !i_rq_elder[e][j])
                  || (i_rq_age[j] < i_rq_age[e] && i_rq_elder[e][j])
                  || (i_rq_age[j] == i_rq_age[e] && i_rq_age[e] != '1))) begin
            rq_order_ok[e] = 1'b0;
          end
        end
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      wq_sum += $bits(wq_sum)'(i_wq_valid[e]);
      wq_entry_ok[e] = 1'b1;
      wq_order_ok[e] = 1'b1;
      if (i_wq_valid[e]) begin
        wq_entry_ok[e] = (i_wq_hit[e] == (i_open[i_wq_bank[e]]
                                          && i_open_row[i_wq_bank[e]] == i_wq_row[e]))
                         && (i_wq_over[e] == over_cap(i_wq_age[e], i_cfg.age_cap));
        for (int r = 0; r < RQ_DEPTH; r++) begin
          if (i_wq_dep[e][r] && (i_rq_dep[r][e] || !(i_rq_valid[r] && i_rq_bank[r] == i_wq_bank[e]
                                   && i_rq_row[r] == i_wq_row[e]
                                   && (i_rq_age[r] > i_wq_age[e] || i_rq_age[r] == '1)))) begin
            wq_entry_ok[e] = 1'b0;
          end
        end
        for (int j = 0; j < WQ_DEPTH; j++) begin
          if (j != e && i_wq_valid[j]
              && ((i_wq_age[j] > i_wq_age[e] && !i_wq_elder[e][j])
                  || (i_wq_age[j] < i_wq_age[e] && i_wq_elder[e][j])
                  || (i_wq_age[j] == i_wq_age[e] && i_wq_age[e] != '1))) begin
            wq_order_ok[e] = 1'b0;
          end
        end
      end
    end
    rq_count_ok = (rq_sum == i_rq_count);
    wq_count_ok = (wq_sum == i_wq_count);

    // A withheld bank is open, and its oldest request is aged and needs
    // another row. The oldest of each queue is taken from its order matrix,
    // as ages stop at 65,535 cycles and a request can wait longer. A drain
    // that holds reads back leaves them out of the bank holds, so the oldest
    // write may then be the one withheld for.
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic        rd_any;
      logic        wr_any;
      logic        rd_miss;
      logic        wr_miss;
      logic [15:0] rd_first_age;
      logic [15:0] wr_first_age;
      rd_any       = 1'b0;
      wr_any       = 1'b0;
      rd_miss      = 1'b0;
      wr_miss      = 1'b0;
      rd_first_age = '0;
      wr_first_age = '0;
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (i_rq_valid[e] && 32'(i_rq_bank[e]) == b) begin
          logic first;
          rd_any = 1'b1;
          first  = 1'b1;
          for (int j = 0; j < RQ_DEPTH; j++) begin
            if (i_rq_valid[j] && i_rq_bank[j] == i_rq_bank[e] && i_rq_elder[e][j]) begin
              first = 1'b0;
            end
          end
          if (first) begin
            rd_first_age = i_rq_age[e];
            rd_miss      = i_rq_over[e] && !i_rq_hit[e];
          end
        end
      end
      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (i_wq_valid[e] && 32'(i_wq_bank[e]) == b) begin
          logic first;
          wr_any = 1'b1;
          first  = 1'b1;
          for (int j = 0; j < WQ_DEPTH; j++) begin
            if (i_wq_valid[j] && i_wq_bank[j] == i_wq_bank[e] && i_wq_elder[e][j]) begin
              first = 1'b0;
            end
          end
          if (first) begin
            wr_first_age = i_wq_age[e];
            wr_miss      = i_wq_over[e] && !i_wq_hit[e];
          end
        end
      end
      conflict_ok[b] = !i_conflict[b]
                       || (i_open[b]
                           && (((wr_any && (!rd_any || wr_first_age >= rd_first_age)) ? wr_miss
                                                                                     : rd_any && rd_miss)
                               || (wr_any && wr_miss)));
    end

    // The tracked piece is queued, with the age the checker counts. Both
    // counts stop at their top values.
    rd_age = (32'(rd_wait_r) > 32'hffff) ? 32'hffff : 32'(rd_wait_r);
    for (int e = 0; e < RQ_DEPTH; e++) begin
      rq_track[e] = i_rq_valid[e]
                    && (i_rq_tag[e] + ROB_LINE_W'(i_rq_left[e]) - ROB_LINE_W'(1) == rd_last_tag_r)
                    && ((rd_wait_r == '1) ? (32'(i_rq_age[e]) >= rd_age)
                                          : (32'(i_rq_age[e]) == rd_age));
    end
    track_ok = !rd_held_r || (|rq_track);
  end

  // ==========================================================================
  // Oldest request
  // ==========================================================================
  // The oldest queued request is past the cap whenever the tracked one is.
  // Its aged cycles are counted per phase: bank open on another row, bank
  // closed, row open and, for a read, piece started. The phases of the oldest
  // request never go back, so each count is bounded on its own and their sum
  // bounds the time until the next request in acceptance order is served.
  localparam int PHASES = 4;
  localparam int SETTLE = 4;
  localparam int QUIET_CYCLES = 4;
  localparam int SLEEP_CYCLES = 64;
  localparam int ACC_W = 12;
  localparam int STEP_BOUND = SETTLE + OPEN_BOUND + SHUT_BOUND + HIT_BOUND + RUN_BOUND;
  localparam int AHEAD_MAX = RQ_DEPTH + WQ_DEPTH - 1;
  localparam int ID_W = $clog2(RQ_DEPTH + WQ_DEPTH) + 1;

  logic [         RQ_DEPTH-1:0]            rq_oldest;
  logic [         WQ_DEPTH-1:0]            wq_oldest;
  logic [                 15:0]            rq_oldest_age;
  logic [                 15:0]            wq_oldest_age;
  logic                                    old_valid;
  logic                                    old_wr;
  logic [             ID_W-1:0]            old_id;
  logic [$clog2(NUM_BANKS)-1:0]            old_bank;
  logic [            ROW_W-1:0]            old_row;
  logic [                 15:0]            old_age;
  logic                                    old_started;
  logic                                    old_aged;
  logic [                  1:0]            old_phase;
  logic                                    old_same;
  logic                                    old_valid_r;
  logic [             ID_W-1:0]            old_id_r;
  logic [           PHASES-1:0][ACC_W-1:0] acc_r;
  logic [           PHASES-1:0][ACC_W-1:0] acc_nxt;
  logic [                  2:0]            settle_r;
  logic [                  2:0]            settle_nxt;
  logic [           PHASES-1:0]            acc_ok;
  logic                                    phase_ok;
  logic                                    quiet;
  logic [     QUIET_CYCLES-1:0]            loud_r;
  logic [                  7:0]            stalled_r;
  logic                                    calm;

  // The phase counts assume that no refresh command, block or force acts on
  // the banks, as in the proofs. A refresh in simulation starts the counts
  // again once its effects have passed through the pipeline. Every ready
  // bit low for SLEEP_CYCLES marks self-refresh or power-down, which the
  // proofs leave out as well.
  always_comb begin
    quiet = !(|i_act_block) && !(|i_bank_force) && (32'(stalled_r) < SLEEP_CYCLES);
    for (int s = 0; s < 2; s++) begin
      if (i_issue_valid[s]
          && !(i_col_grant && o_col_valid && i_issue[s] == o_col)
          && !(i_row_grant && o_row_valid && i_issue[s] == o_row)) begin
        quiet = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loud_r    <= '0;
      stalled_r <= '0;
    end else begin
      loud_r <= {loud_r[QUIET_CYCLES-2:0], !quiet};
      if (!i_stalled) begin
        stalled_r <= '0;
      end else if (stalled_r != '1) begin
        stalled_r <= stalled_r + 1'b1;
      end
    end
  end

  assign calm = quiet && loud_r == '0;

  always_comb begin
    rq_oldest_age = '0;
    wq_oldest_age = '0;
    old_bank      = '0;
    old_row       = '0;
    old_started   = 1'b0;
    old_id        = '0;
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
        old_bank    = i_rq_bank[e];
        old_row     = i_rq_row[e];
        old_started = i_rq_started[e];
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (wq_oldest[e] && old_wr) begin
        old_id   = ID_W'(RQ_DEPTH + e);
        old_bank = i_wq_bank[e];
        old_row  = i_wq_row[e];
      end
    end
    old_aged = old_valid && over_cap(old_age, i_cfg.age_cap);
    if (old_started) begin
      old_phase = 2'd3;
    end else if (!i_open[old_bank]) begin
      old_phase = 2'd1;
    end else if (i_open_row[old_bank] == old_row) begin
      old_phase = 2'd2;
    end else begin
      old_phase = 2'd0;
    end
    old_same   = calm && old_valid && old_valid_r && old_id == old_id_r;
    // Commands picked before the request became the oldest past the cap can
    // still change its bank for a few cycles, so those cycles are counted
    // apart and the phases start after them.
    settle_nxt = old_same ? settle_r : '0;
    for (int p = 0; p < PHASES; p++) begin
      acc_nxt[p] = old_same ? acc_r[p] : '0;
      if (old_aged && 32'(settle_nxt) >= SETTLE && 32'(old_phase) == p && acc_nxt[p] != '1) begin
        acc_nxt[p] = acc_nxt[p] + 1'b1;
      end
    end
    if (old_aged && 32'(settle_nxt) < SETTLE) begin
      settle_nxt = settle_nxt + 1'b1;
    end
    acc_ok[0] = 32'(acc_r[0]) <= OPEN_BOUND;
    acc_ok[1] = 32'(acc_r[1]) <= SHUT_BOUND;
    acc_ok[2] = 32'(acc_r[2]) <= HIT_BOUND;
    acc_ok[3] = 32'(acc_r[3]) <= RUN_BOUND;
    // No count of a later phase while the request is in an earlier one
    phase_ok  = 32'(settle_r) <= SETTLE;
    for (int p = 0; p < PHASES; p++) begin
      if (old_same && p > 32'(old_phase) && acc_r[p] != '0) begin
        phase_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      old_valid_r <= 1'b0;
      old_id_r    <= '0;
      acc_r       <= '0;
      settle_r    <= '0;
    end else begin
      settle_r    <= settle_nxt;
      old_valid_r <= old_valid;
      old_id_r    <= old_id;
      acc_r       <= acc_nxt;
    end
  end

  // ==========================================================================
  // Every request behind the oldest
  // ==========================================================================
  // Requests accepted before a request are served one at a time as the
  // oldest. Each change of the oldest while the request is aged is counted,
  // so its wait past the cap is bounded by the requests that were ahead of it
  // and the phase bounds of the request being served.
  logic [        31:0]           acc_sum;
  logic [RQ_DEPTH-1:0][ID_W-1:0] rq_served_r;
  logic [WQ_DEPTH-1:0][ID_W-1:0] wq_served_r;
  logic [RQ_DEPTH-1:0]           rq_calm_r;
  logic [WQ_DEPTH-1:0]           wq_calm_r;
  logic [RQ_DEPTH-1:0]           rq_step_ok;
  logic [WQ_DEPTH-1:0]           wq_step_ok;
  logic                          wr_queued;
  logic [        31:0]           wr_age;
  logic                          wr_track_ok;
  logic                          wr_data_ok;

  function automatic logic step_ok(input logic [15:0] age, input logic [ID_W-1:0] served,
                                   input logic [ID_W-1:0] ahead, input logic [15:0] cap,
                                   input logic [31:0] acc);
    return (32'(age) <= 32'(cap) + 1 + 32'(served) * STEP_BOUND + acc)
           && (32'(served) + 32'(ahead) <= AHEAD_MAX);
  endfunction

  always_comb begin
    acc_sum = 32'(settle_r) + 32'(acc_r[0]) + 32'(acc_r[1]) + 32'(acc_r[2]) + 32'(acc_r[3]);
    for (int e = 0; e < RQ_DEPTH; e++) begin
      logic [ID_W-1:0] ahead;
      ahead = '0;
      for (int j = 0; j < RQ_DEPTH; j++) begin
        ahead += ID_W'(i_rq_valid[j] && i_rq_age[j] > i_rq_age[e]);
      end
      for (int j = 0; j < WQ_DEPTH; j++) begin
        ahead += ID_W'(i_wq_valid[j] && i_wq_age[j] >= i_rq_age[e]);
      end
      rq_step_ok[e] = !i_rq_valid[e] || !rq_calm_r[e] ||
          step_ok(i_rq_age[e], rq_served_r[e], ahead, i_cfg.age_cap, acc_sum);
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      logic [ID_W-1:0] ahead;
      ahead = '0;
      for (int j = 0; j < RQ_DEPTH; j++) begin
        ahead += ID_W'(i_rq_valid[j] && i_rq_age[j] > i_wq_age[e]);
      end
      for (int j = 0; j < WQ_DEPTH; j++) begin
        ahead += ID_W'(i_wq_valid[j] && i_wq_age[j] > i_wq_age[e]);
      end
      wq_step_ok[e] = !i_wq_valid[e] || !wq_calm_r[e] ||
          step_ok(i_wq_age[e], wq_served_r[e], ahead, i_cfg.age_cap, acc_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_served_r <= '0;
      wq_served_r <= '0;
      rq_calm_r   <= '0;
      wq_calm_r   <= '0;
    end else begin
      for (int e = 0; e < RQ_DEPTH; e++) begin
        if (i_rd_valid && i_rq_push_idx == $bits(i_rq_push_idx)'(e)) begin
          rq_served_r[e] <= '0;
          rq_calm_r[e]   <= calm;
        end else begin
          if (i_rq_valid[e] && over_cap(
                  i_rq_age[e], i_cfg.age_cap
              ) && !old_same && rq_served_r[e] != '1) begin
            rq_served_r[e] <= rq_served_r[e] + 1'b1;
          end
          if (!calm) begin
            rq_calm_r[e] <= 1'b0;
          end
        end
      end
      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (i_wr_valid && i_wq_push_idx == $bits(i_wq_push_idx)'(e)) begin
          wq_served_r[e] <= '0;
          wq_calm_r[e]   <= calm;
        end else begin
          if (i_wq_valid[e] && over_cap(
                  i_wq_age[e], i_cfg.age_cap
              ) && !old_same && wq_served_r[e] != '1) begin
            wq_served_r[e] <= wq_served_r[e] + 1'b1;
          end
          if (!calm) begin
            wq_calm_r[e] <= 1'b0;
          end
        end
      end
    end
  end

  // The tracked write is followed by its queue entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_entry_r <= '0;
      wr_sent_r  <= 1'b0;
    end else if (wr_push) begin
      wr_entry_r <= i_wq_push_idx;
      wr_sent_r  <= 1'b0;
    end else begin
      wr_sent_r <= wr_done;
    end
  end

  always_comb begin
    wr_queued = wr_held_r && i_wq_valid[wr_entry_r];
    wr_age = (32'(wr_wait_r) > 32'hffff) ? 32'hffff : 32'(wr_wait_r);
    wr_track_ok = !wr_held_r
                  || (wr_queued && ((wr_wait_r == '1) ? (32'(i_wq_age[wr_entry_r]) >= wr_age)
                                                       : (32'(i_wq_age[wr_entry_r]) == wr_age)));
    wr_data_ok = !wr_sent_r || o_wr_data[7:0] == i_track_data;
  end

  // ==========================================================================
  // Offers to the oldest request
  // ==========================================================================
  // Once settled past the cap, the oldest request is offered by the time
  // the ready bit of its next command has been set for OFFER_BOUND cycles
  // running, unless a piece in progress of another request holds its bank
  // group. Its granted commands and the commands it still needs never add
  // up to more than a precharge, an activate and its bursts, so its phases
  // never go back and it is served within that many grants.
  localparam int OFFERS_MAX = 2 + BURSTS_MAX;
  localparam int OFFER_W = $clog2(OFFER_BOUND + 2);

  logic                old_need;
  logic                old_offer;
  logic                old_grant;
  logic                old_piece;
  logic [NBURST_W-1:0] old_left;
  logic [    ID_W-1:0] old_entry;
  logic [ OFFER_W-1:0] offer_wait_r;
  logic [      ID_W:0] grants_r;
  logic [    ID_W+1:0] owed;
  logic                offer_ok;
  logic                grants_ok;
  logic                grant_seen_r;
  logic [         1:0] old_phase_r;

  always_comb begin
    logic [BANK_IDX_W-1:0] row_bank;
    row_bank  = BANK_IDX_W'({o_row.bg, o_row.ba[BA_USED_W-1:0]});
    old_entry = old_wr ? old_id - ID_W'(RQ_DEPTH) : old_id;
    old_left  = old_wr ? NBURST_W'(1) : i_rq_left[RQ_IDX_W'(old_id)];
    unique case (old_phase)
      2'd0: old_need = i_rdy_pre[old_bank];
      2'd1: old_need = i_rdy_act[old_bank];
      default: old_need = old_wr ? i_rdy_wr[old_bank] : i_rdy_rd[old_bank];
    endcase
    unique case (old_phase)
      2'd0: old_offer = o_row_valid && o_row.cmd == CMD_PRE && row_bank == old_bank;
      2'd1:
      old_offer = o_row_valid && o_row.cmd == CMD_ACT && row_bank == old_bank
                  && o_row.row == old_row;
      default:
      old_offer = o_col_valid
                  && (old_wr ? (o_col.cmd == CMD_WR && i_wq_issue_idx == WQ_IDX_W'(old_entry))
                             : (o_col.cmd == CMD_RD && i_rq_issue_idx == RQ_IDX_W'(old_entry)));
    endcase
    old_grant = old_offer && ((old_phase < 2'd2) ? i_row_grant : i_col_grant);
    // A piece in progress of another request holds the column slot of its
    // bank group and a precharge of its bank
    old_piece = 1'b0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (i_rq_valid[e] && i_rq_started[e] && !(rq_oldest[e] && !old_wr)
          && BG_W'(i_rq_bank[e] >> GROUP_SHIFT) == BG_W'(old_bank >> GROUP_SHIFT)
          && (old_phase != 2'd0 || i_rq_bank[e] == old_bank)) begin
        old_piece = 1'b1;
      end
    end
    if (old_phase == 2'd1) begin
      old_piece = 1'b0;
    end
    // Commands still needed by the phase, which the grants so far must leave room for
    owed = (ID_W + 2)'(old_left) + ((old_phase == 2'd0) ? (ID_W + 2)'(2)
                                   : (old_phase == 2'd1) ? (ID_W + 2)'(1) : '0);
    offer_ok = 32'(offer_wait_r) <= OFFER_BOUND && (32'(settle_r) >= SETTLE || offer_wait_r == '0);
    grants_ok = !(old_same && old_aged) || 32'(grants_r) + 32'(owed) <= OFFERS_MAX;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_wait_r <= '0;
      grants_r     <= '0;
      grant_seen_r <= 1'b0;
      old_phase_r  <= '0;
    end else begin
      old_phase_r <= old_phase;
      // A read held back by a drain is bounded by the drain hold instead
      if (!(old_same && old_aged) || old_offer || old_phase != old_phase_r || old_piece || !old_need
          || (!old_wr && i_reads_held)) begin
        offer_wait_r <= '0;
      end else if (32'(settle_r) >= SETTLE && offer_wait_r != '1) begin
        offer_wait_r <= offer_wait_r + 1'b1;
      end
      // The scheduler's bank state is two cycles behind a row grant, so a
      // grant is counted a cycle late, with the phase it leaves
      grant_seen_r <= old_same && old_aged && old_grant;
      if (!(old_same && old_aged)) begin
        grants_r <= '0;
      end else if (grant_seen_r && grants_r != '1) begin
        grants_r <= grants_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  logic rd_done_old;
  logic wr_done_old;

  assign rd_done_old = rd_done && 32'(rd_wait_r) > 32'(i_cfg.age_cap) && i_cfg.age_cap != '0;
  assign wr_done_old = wr_done && 32'(wr_wait_r) > 32'(i_cfg.age_cap) && i_cfg.age_cap != '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FORMAL
  // CHECKS picks the properties of one run, so each is proved on its own
  if (CHECKS[0]) begin : g_read_bound
    ap_read_bound :
    assert property (@(posedge i_clk) !i_rst_n || !rd_late);
  end
  if (CHECKS[1]) begin : g_write_bound
    ap_write_bound :
    assert property (@(posedge i_clk) !i_rst_n || !wr_late);
  end
  if (CHECKS[2]) begin : g_hold
    ap_hold :
    assert property (@(posedge i_clk) !i_rst_n || !hold_broken);
  end

  ap_rq_entry :
  assert property (@(posedge i_clk) !i_rst_n || &rq_entry_ok);
  ap_wq_entry :
  assert property (@(posedge i_clk) !i_rst_n || &wq_entry_ok);
  ap_rq_order :
  assert property (@(posedge i_clk) !i_rst_n || &rq_order_ok);
  ap_wq_order :
  assert property (@(posedge i_clk) !i_rst_n || &wq_order_ok);
  ap_count :
  assert property (@(posedge i_clk) !i_rst_n || (rq_count_ok && wq_count_ok));
  ap_conflict :
  assert property (@(posedge i_clk) !i_rst_n || &conflict_ok);
  ap_track :
  assert property (@(posedge i_clk) !i_rst_n || track_ok);
  if (CHECKS[3]) begin : g_progress
    ap_phase :
    assert property (@(posedge i_clk) !i_rst_n || phase_ok);
    ap_open_time :
    assert property (@(posedge i_clk) !i_rst_n || acc_ok[0]);
    ap_shut_time :
    assert property (@(posedge i_clk) !i_rst_n || acc_ok[1]);
    ap_hit_time :
    assert property (@(posedge i_clk) !i_rst_n || acc_ok[2]);
    ap_run_time :
    assert property (@(posedge i_clk) !i_rst_n || acc_ok[3]);
    ap_step :
    assert property (@(posedge i_clk) !i_rst_n || (&rq_step_ok && &wq_step_ok));
  end
  ap_wr_track :
  assert property (@(posedge i_clk) !i_rst_n || wr_track_ok);
  ap_settle :
  assert property (@(posedge i_clk) !i_rst_n || 32'(settle_r) <= SETTLE);
  if (CHECKS[4]) begin : g_offer
    ap_offer :
    assert property (@(posedge i_clk) !i_rst_n || offer_ok);
  end
  if (CHECKS[5]) begin : g_grants
    ap_grants :
    assert property (@(posedge i_clk) !i_rst_n || grants_ok);
  end

  cp_read_old :
  cover property (@(posedge i_clk) i_rst_n && rd_done_old);
  cp_hold :
  cover property (@(posedge i_clk) i_rst_n && hold && o_col_valid && o_col.cmd == CMD_RD);
  cp_write_old :
  cover property (@(posedge i_clk) i_rst_n && wr_done_old);
`else
  // a request is granted within BOUND cycles of passing the age cap
  a_read_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_held_r |-> !rd_late);
  a_write_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_held_r |-> !wr_late);

  // a bank held for an old read takes no new piece until it is precharged
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold && o_col_valid && i_col_grant && o_col.cmd == CMD_RD && col_bank == track_bank_r
    |-> !(first_r[col_entry] && young_r[col_entry]));

  // queue state agrees with the bank state and the tracked piece
  a_rq_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &rq_entry_ok);
  a_wq_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &wq_entry_ok);
  a_rq_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &rq_order_ok);
  a_wq_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &wq_order_ok);
  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_count_ok && wq_count_ok);
  a_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &conflict_ok);
  a_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_ok);

  // the oldest request moves through its phases in order, each in bounded time
  a_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_ok);
  a_phase_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &acc_ok);
  a_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &rq_step_ok && &wq_step_ok);
  a_wr_track :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_track_ok);

  // the oldest aged request is offered soon after its command is ready, and
  // is served within a precharge, an activate and its bursts
  a_offer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offer_ok);
  a_grants :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grants_ok);
  a_wr_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_data_ok);

  c_read_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_done_old);
  c_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold && o_col_valid);
  c_write_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_done_old);
`endif

endmodule
