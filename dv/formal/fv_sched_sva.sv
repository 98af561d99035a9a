// ============================================================================
// fv_sched_sva.sv : scheduler age-cap progress checker
// ============================================================================

module fv_sched_sva
  import evn_pkg::*;
#(
    parameter int NUM_BANKS   = 16,
    parameter int CAP_BOUND   = 64,
    parameter int TAG_ENTRIES = 1024,
    parameter int HOLD_SLACK  = 3,
    parameter int CAP_MAX     = 65535,
    parameter bit [2:0] CHECKS = 3'b111
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input sched_cfg_t i_cfg,
    input logic       i_rd_valid,
    input rd_piece_t  i_rd,
    input logic       i_wr_valid,
    input wr_burst_t  i_wr,
    input logic     [1:0] i_issue_valid,
    input phy_cmd_t [1:0] i_issue,
    input logic       o_col_valid,
    input phy_cmd_t   o_col,
    input logic       i_col_grant,
    input logic [LINE_W-1:0] o_wr_data,
    input logic [ROB_LINE_W-1:0] i_track_tag,
    input logic [7:0] i_track_data
);

  localparam int WAIT_W = $clog2(CAP_MAX + CAP_BOUND + 1) + 1;
  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = BANK_IDX_W - BG_W;
  localparam int ENTRY_W = $clog2(TAG_ENTRIES);

  // ==========================================================================
  // Tracked read piece
  // ==========================================================================
  // The piece whose start tag is i_track_tag is followed from its push to
  // its last burst. Its tags are unique while it is queued.
  logic                  rd_held_r;
  logic [ROB_LINE_W-1:0] rd_last_tag_r;
  logic [WAIT_W-1:0]     rd_wait_r;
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

  assign rd_late = rd_held_r && 32'(rd_wait_r) >= 32'(i_cfg.age_cap) + CAP_BOUND;

  // ==========================================================================
  // Tracked write burst
  // ==========================================================================
  // The burst whose data starts with i_track_data is done when that data
  // follows its WR grant.
  logic              wr_held_r;
  logic              wr_granted_r;
  logic [WAIT_W-1:0] wr_wait_r;
  logic              wr_push;
  logic              wr_done;
  logic              wr_late;

  assign wr_push = i_wr_valid && i_wr.data[7:0] == i_track_data;
  assign wr_done = wr_held_r && wr_granted_r && o_wr_data[7:0] == i_track_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_held_r    <= 1'b0;
      wr_granted_r <= 1'b0;
      wr_wait_r    <= '0;
    end else begin
      wr_granted_r <= i_col_grant && o_col_valid && o_col.cmd == CMD_WR;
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

  assign wr_late = wr_held_r && 32'(wr_wait_r) >= 32'(i_cfg.age_cap) + CAP_BOUND;

  // ==========================================================================
  // Hold rule for the tracked read
  // ==========================================================================
  // Once the tracked piece is past the age cap and its bank is open on
  // another row, the bank completes only pieces already in progress. A first
  // burst of a piece accepted after the tracked one breaks the rule.
  // HOLD_SLACK cycles are allowed for the two-stage pick.
  logic [NUM_BANKS-1:0]              open_r;
  logic [NUM_BANKS-1:0][ROW_W-1:0]   open_row_r;
  logic [TAG_ENTRIES-1:0]            first_r;
  logic [TAG_ENTRIES-1:0]            young_r;
  logic [BANK_IDX_W-1:0]             track_bank_r;
  logic [ROW_W-1:0]                  track_row_r;
  logic [BANK_IDX_W-1:0]             col_bank;
  logic [ENTRY_W-1:0]                col_entry;
  logic                              hold;
  logic                              hold_broken;

  assign col_bank  = {o_col.bg, o_col.ba[BA_USED_W-1:0]};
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
          bank = {i_issue[s].bg, i_issue[s].ba[BA_USED_W-1:0]};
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
        track_bank_r <= {i_rd.bg, i_rd.ba[BA_USED_W-1:0]};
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

  cp_read_old :
  cover property (@(posedge i_clk) i_rst_n && rd_done_old);
  cp_hold :
  cover property (@(posedge i_clk) i_rst_n && hold && o_col_valid && o_col.cmd == CMD_RD);
  cp_write_old :
  cover property (@(posedge i_clk) i_rst_n && wr_done_old);
`else
  // a request is granted within CAP_BOUND cycles of passing the age cap
  a_read_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_held_r |-> !rd_late);
  a_write_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_held_r |-> !wr_late);

  // a bank held for an old read takes no new piece until it is precharged
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hold && o_col_valid && i_col_grant && o_col.cmd == CMD_RD && col_bank == track_bank_r
    |-> !(first_r[col_entry] && young_r[col_entry]));

  c_read_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) rd_done_old);
  c_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hold && o_col_valid);
  c_write_old :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wr_done_old);
`endif

endmodule
