// ============================================================================
// fv_cmdarb_sva.sv : grant rules of the command arbiter
// ============================================================================

module fv_cmdarb_sva
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_col_valid,
    input phy_cmd_t                      i_col,
    input logic                          o_col_grant,
    input logic                          i_row_valid,
    input phy_cmd_t                      i_row,
    input logic                          o_row_grant,
    input logic                          i_ref_offer,
    input logic                          i_ref_forced,
    input logic     [          1:0]      i_ref_legal,
    input logic                          o_ref_grant,
    input logic     [          2:0]      i_grant,
    input logic     [          2:0]      i_grant_slot,
    input logic     [          2:0][1:0] i_offer_legal,
    input logic     [NUM_BANKS-1:0]      o_rdy_act,
    input logic     [NUM_BANKS-1:0]      o_rdy_pre,
    input logic     [NUM_BANKS-1:0]      o_rdy_rd,
    input logic     [NUM_BANKS-1:0]      o_rdy_wr
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int BA_USED_W = BANK_IDX_W - BG_W;

  function automatic logic [BANK_IDX_W-1:0] bank_of(input phy_cmd_t cmd);
    return {cmd.bg, cmd.ba[BA_USED_W-1:0]};
  endfunction

  // ==========================================================================
  // Offers with their ready bits
  // ==========================================================================
  // The ready bits are the slot 1 legality that the scheduler sees, zero
  // until the init sequence is done.
  logic col_ready;
  logic row_ready;
  logic forced_grant;

  always_comb begin
    unique case (i_col.cmd)
      CMD_RD:  col_ready = i_col_valid && o_rdy_rd[bank_of(i_col)];
      CMD_WR:  col_ready = i_col_valid && o_rdy_wr[bank_of(i_col)];
      default: col_ready = 1'b0;
    endcase
    unique case (i_row.cmd)
      CMD_ACT: row_ready = i_row_valid && o_rdy_act[bank_of(i_row)];
      CMD_PRE: row_ready = i_row_valid && o_rdy_pre[bank_of(i_row)];
      default: row_ready = 1'b0;
    endcase
  end

  assign forced_grant = o_ref_grant && i_ref_forced;

  // ==========================================================================
  // Row offer held over
  // ==========================================================================
  // A column offer from a bank group other than that of the last column
  // grant can take the slot again, so the row rule leaves it out. Below
  // eight banks there is no other group, and the pick stage never offers to
  // the group granted in the cycle before.
  logic            row_wait_r;
  logic            col_grant_r;
  logic [BG_W-1:0] col_group_r;
  logic            other_group;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_wait_r  <= 1'b0;
      col_grant_r <= 1'b0;
      col_group_r <= '0;
    end else begin
      row_wait_r  <= row_ready && !o_row_grant && !forced_grant;
      col_grant_r <= o_col_grant;
      col_group_r <= i_col.bg;
    end
  end

  assign other_group = i_col_valid && !(col_grant_r && i_col.bg == col_group_r);

  // ==========================================================================
  // Rules
  // ==========================================================================
  logic col_ok;
  logic row_ok;
  logic row_next_ok;
  logic ref_forced_ok;
  logic ref_slot_ok;
  logic place_ok;

  always_comb begin
    col_ok        = !(col_ready && !forced_grant) || o_col_grant;
    row_ok        = !(row_ready && !o_col_grant && !forced_grant) || o_row_grant;
    row_next_ok   = !(row_wait_r && row_ready && !forced_grant && !other_group) || o_row_grant;
    ref_forced_ok = !(i_ref_offer && i_ref_forced && (i_ref_legal != '0)) || o_ref_grant;
    ref_slot_ok   = !(i_ref_offer && i_ref_legal[1] && !o_col_grant && !o_row_grant) || o_ref_grant;

    place_ok      = 1'b1;
    for (int k = 0; k < 3; k++) begin
      if (i_grant[k] && !i_offer_legal[k][i_grant_slot[k]]) begin
        place_ok = 1'b0;
      end
      for (int j = 0; j < k; j++) begin
        if (i_grant[k] && i_grant[j] && i_grant_slot[k] == i_grant_slot[j]) begin
          place_ok = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FORMAL
  ap_col :
  assert property (@(posedge i_clk) !i_rst_n || col_ok);
  ap_row :
  assert property (@(posedge i_clk) !i_rst_n || row_ok);
  ap_row_next :
  assert property (@(posedge i_clk) !i_rst_n || row_next_ok);
  ap_ref_forced :
  assert property (@(posedge i_clk) !i_rst_n || ref_forced_ok);
  ap_ref_slot :
  assert property (@(posedge i_clk) !i_rst_n || ref_slot_ok);
  ap_place :
  assert property (@(posedge i_clk) !i_rst_n || place_ok);
`else
  // a ready column offer is granted at once
  a_col :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_ready && !forced_grant |-> o_col_grant);

  // a ready row offer loses only to a column or forced refresh grant
  a_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_ready && !o_col_grant && !forced_grant |-> o_row_grant);

  // and is granted in the next cycle
  a_row_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    row_wait_r && row_ready && !forced_grant && !other_group |-> o_row_grant);

  // a legal forced refresh goes out at once, any other in a free cycle
  a_ref_forced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_offer && i_ref_forced && (i_ref_legal != '0) |-> o_ref_grant);
  a_ref_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_offer && i_ref_legal[1] && !o_col_grant && !o_row_grant |-> o_ref_grant);

  // every grant takes a slot of its own in which it is legal
  a_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place_ok);
`endif

endmodule
