// ============================================================================
// fv_sched_bank_sva.sv : open rows and touched banks of the bank state
// ============================================================================

module fv_sched_bank_sva
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    localparam int BANK_IDX_W = $clog2(NUM_BANKS)
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic     [          1:0]                 i_issue_valid,
    input phy_cmd_t [          1:0]                 i_issue,
    input logic     [          1:0]                 o_act_valid,
    input logic     [          1:0][BANK_IDX_W-1:0] o_act_bank,
    input logic     [          1:0][     ROW_W-1:0] o_act_row,
    input logic     [NUM_BANKS-1:0]                 o_close,
    input logic     [NUM_BANKS-1:0]                 o_open,
    input logic     [NUM_BANKS-1:0]                 o_open_nxt,
    input logic     [NUM_BANKS-1:0][     ROW_W-1:0] o_row_nxt,
    input logic     [NUM_BANKS-1:0]                 o_touched,
    input logic     [NUM_BANKS-1:0][     ROW_W-1:0] i_row
);

  localparam int BA_USED_W = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W;

  // ==========================================================================
  // Banks from the issued commands
  // ==========================================================================
  // Every command is seen one cycle after its issue. An ACT opens its bank
  // on its row, and a PRE, REFPB or auto-precharge closes its bank, PREAB
  // and REFAB every bank.
  logic [NUM_BANKS-1:0]            open_r;
  logic [NUM_BANKS-1:0][ROW_W-1:0] row_r;
  logic [NUM_BANKS-1:0]            open_old_r;
  logic [NUM_BANKS-1:0][ROW_W-1:0] row_old_r;
  logic [NUM_BANKS-1:0]            change;
  logic [NUM_BANKS-1:0]            change_r;
  logic [NUM_BANKS-1:0]            change_old_r;
  logic [NUM_BANKS-1:0]            moved;
  logic [NUM_BANKS-1:0]            moved_r;
  logic [NUM_BANKS-1:0]            shut;
  logic [NUM_BANKS-1:0]            opened;
  logic [NUM_BANKS-1:0][ROW_W-1:0] opened_row;

  always_comb begin
    shut       = '0;
    opened     = '0;
    opened_row = '0;
    for (int s = 0; s < 2; s++) begin
      logic [BANK_IDX_W-1:0] bank;
      bank = BANK_IDX_W'({i_issue[s].bg, i_issue[s].ba[BA_USED_W-1:0]});
      if (i_issue_valid[s]) begin
        if (i_issue[s].cmd == CMD_ACT) begin
          opened[bank]     = 1'b1;
          opened_row[bank] = i_issue[s].row;
        end
        if (i_issue[s].cmd inside {CMD_PRE, CMD_REFPB}
            || (i_issue[s].cmd inside {CMD_RD, CMD_WR} && i_issue[s].ap)) begin
          shut[bank] = 1'b1;
        end
        if (i_issue[s].cmd inside {CMD_PREAB, CMD_REFAB}) begin
          shut = '1;
        end
      end
    end
    change = shut | opened;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= '0;
      row_r        <= '0;
      open_old_r   <= '0;
      row_old_r    <= '0;
      change_r     <= '0;
      change_old_r <= '0;
      moved_r      <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (opened[b]) begin
          open_r[b] <= 1'b1;
          row_r[b]  <= opened_row[b];
        end else if (shut[b]) begin
          open_r[b] <= 1'b0;
        end
      end
      open_old_r   <= open_r;
      row_old_r    <= row_r;
      change_r     <= change;
      change_old_r <= change_r;
      moved_r      <= moved;
    end
  end

  // The state and its next value follow the commands, and the reported
  // ACTs and closes are those of the last cycle
  logic state_bad;
  logic next_bad;
  logic touch_bad;

  always_comb begin
    logic [NUM_BANKS-1:0] acts;
    acts = '0;
    for (int s = 0; s < 2; s++) begin
      if (o_act_valid[s]) begin
        acts[o_act_bank[s]] = 1'b1;
      end
    end
    moved     = o_close | acts;
    state_bad = 1'b0;
    next_bad  = (o_open_nxt != ((o_open & ~o_close) | acts));
    for (int b = 0; b < NUM_BANKS; b++) begin
      state_bad |= o_open[b] != open_old_r[b];
      state_bad |= o_open[b] && (i_row[b] != row_old_r[b]);
      next_bad |= o_open_nxt[b] != open_r[b];
      next_bad |= o_open_nxt[b] && (o_row_nxt[b] != row_r[b]);
      next_bad |= !acts[b] && (o_row_nxt[b] != i_row[b]);
    end
    for (int s = 0; s < 2; s++) begin
      next_bad |= o_act_valid[s] && (o_row_nxt[o_act_bank[s]] != o_act_row[s])
                  && !(o_act_valid[1-s] && o_act_bank[1-s] == o_act_bank[s]);
    end

    // A bank is touched while a change of it is on its way or has just
    // landed, so a column command never meets a close or ACT of its bank in
    // the cycle it issues or the next
    touch_bad = (((change_r | change_old_r) & ~o_touched) != '0)
                || (((moved | moved_r) & ~o_touched) != '0);
  end

`ifdef FORMAL
  ap_state :
  assert property (@(posedge i_clk) !i_rst_n || !state_bad);
  ap_next :
  assert property (@(posedge i_clk) !i_rst_n || !next_bad);
  ap_touched :
  assert property (@(posedge i_clk) !i_rst_n || !touch_bad);
`else
  // open banks and rows follow the issued commands
  a_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !state_bad);
  a_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !next_bad);

  // every bank changed in the last two cycles is touched
  a_touched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !touch_bad);
`endif

endmodule
