// ============================================================================
// evn_sched_bank.sv : per-bank open row from issued commands
// ============================================================================

module evn_sched_bank
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int BA_USED_W  = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic     [          1:0]                 i_issue_valid,
    input  phy_cmd_t [          1:0]                 i_issue,
    output logic     [          1:0]                 o_act_valid,
    output logic     [          1:0][BANK_IDX_W-1:0] o_act_bank,
    output logic     [          1:0][     ROW_W-1:0] o_act_row,
    output logic     [NUM_BANKS-1:0]                 o_close,
    output logic     [NUM_BANKS-1:0]                 o_open,
    output logic     [NUM_BANKS-1:0]                 o_open_nxt,
    output logic     [NUM_BANKS-1:0][     ROW_W-1:0] o_row_nxt,
    output logic     [NUM_BANKS-1:0]                 o_touched
);

  // ==========================================================================
  // Issued-command register
  // ==========================================================================
  // The broadcast is registered before use, so bank state lags the issue by
  // one cycle. The pick stage masks banks touched in the last two cycles.
  // The touched banks are decoded before the register, which keeps the
  // decode off the pick path.
  logic     [          1:0]            issue_valid_r;
  phy_cmd_t [          1:0]            issue_r;
  logic     [NUM_BANKS-1:0]            change;
  logic     [NUM_BANKS-1:0]            change_r;
  logic     [NUM_BANKS-1:0]            change_old_r;
  logic     [NUM_BANKS-1:0]            open_r;
  logic     [NUM_BANKS-1:0][ROW_W-1:0] row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= '0;
      issue_r       <= '0;
      change_r      <= '0;
      change_old_r  <= '0;
    end else begin
      issue_valid_r <= i_issue_valid;
      issue_r       <= i_issue;
      change_r      <= change;
      change_old_r  <= change_r;
    end
  end

  // ==========================================================================
  // Banks changed by this cycle's issue
  // ==========================================================================
  always_comb begin
    change = '0;
    for (int s = 0; s < 2; s++) begin
      logic [BANK_IDX_W-1:0] bank;
      bank = BANK_IDX_W'({i_issue[s].bg, i_issue[s].ba[BA_USED_W-1:0]});
      if (i_issue_valid[s]) begin
        case (i_issue[s].cmd)
          CMD_ACT, CMD_PRE, CMD_REFPB: begin
            change[bank] = 1'b1;
          end
          CMD_RD, CMD_WR: begin
            if (i_issue[s].ap) begin
              change[bank] = 1'b1;
            end
          end
          CMD_PREAB, CMD_REFAB: begin
            change = '1;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Slot decode
  // ==========================================================================
  logic [1:0][BANK_IDX_W-1:0] slot_bank;

  always_comb begin
    o_act_valid = '0;
    o_act_bank  = '0;
    o_act_row   = '0;
    o_close     = '0;
    for (int s = 0; s < 2; s++) begin
      slot_bank[s]  = BANK_IDX_W'({issue_r[s].bg, issue_r[s].ba[BA_USED_W-1:0]});
      o_act_bank[s] = slot_bank[s];
      o_act_row[s]  = issue_r[s].row;
      if (issue_valid_r[s]) begin
        case (issue_r[s].cmd)
          CMD_ACT: begin
            o_act_valid[s] = 1'b1;
          end
          CMD_PRE, CMD_REFPB: begin
            o_close[slot_bank[s]] = 1'b1;
          end
          CMD_RD, CMD_WR: begin
            if (issue_r[s].ap) begin
              o_close[slot_bank[s]] = 1'b1;
            end
          end
          CMD_PREAB, CMD_REFAB: begin
            o_close = '1;
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Open rows
  // ==========================================================================
  // An ACT takes precedence over a close of the same bank in one cycle; the
  // pair cannot be legal, so the choice only keeps the queues consistent.
  always_comb begin
    o_open_nxt = open_r & ~o_close;
    o_row_nxt  = row_r;
    for (int s = 0; s < 2; s++) begin
      if (o_act_valid[s]) begin
        o_open_nxt[o_act_bank[s]] = 1'b1;
        o_row_nxt[o_act_bank[s]]  = o_act_row[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      row_r  <= '0;
    end else begin
      open_r <= o_open_nxt;
      row_r  <= o_row_nxt;
    end
  end

  assign o_open    = open_r;
  assign o_touched = change_r | change_old_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [1:0] bad_act;
  logic [1:0] bad_col;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      bad_act[s] = issue_valid_r[s] && (issue_r[s].cmd == CMD_ACT) && open_r[slot_bank[s]];
      bad_col[s] = issue_valid_r[s] && (issue_r[s].cmd inside {CMD_RD, CMD_WR})
                   && !open_r[slot_bank[s]];
    end
  end

  a_act_closed_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_act == '0);
  a_col_open_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bad_col == '0);
`endif

endmodule
