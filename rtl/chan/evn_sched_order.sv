// ============================================================================
// evn_sched_order.sv : queue age order and oldest entry per bank
// ============================================================================

module evn_sched_order
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int DEPTH      = 64,
    localparam int IDX_W      = $clog2(DEPTH),
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int BA_USED_W  = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_push,
    input  logic [    IDX_W-1:0]                 i_push_idx,
    input  logic [    DEPTH-1:0]                 i_valid,
    input  logic [    DEPTH-1:0][BANK_IDX_W-1:0] i_bank,
    input  logic [NUM_BANKS-1:0]                 i_head_ok,
    output logic [    DEPTH-1:0][     DEPTH-1:0] o_elder,
    output logic [    DEPTH-1:0][     DEPTH-1:0] o_same_group,
    output logic [    DEPTH-1:0]                 o_first,
    output logic [    DEPTH-1:0]                 o_head
);

  // ==========================================================================
  // Age matrix
  // ==========================================================================
  evn_sched_age #(
      .DEPTH(DEPTH)
  ) u_age (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (i_push),
      .i_push_idx(i_push_idx),
      .o_elder   (o_elder)
  );

  // ==========================================================================
  // Bank and bank-group relations
  // ==========================================================================
  logic [DEPTH-1:0][DEPTH-1:0] same_bank;

  // Each pair is compared once and mirrored
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      o_same_group[i][i] = 1'b1;
      same_bank[i][i]    = 1'b1;
      for (int j = i + 1; j < DEPTH; j++) begin
        o_same_group[i][j] = (BG_W'(i_bank[i] >> BA_USED_W) == BG_W'(i_bank[j] >> BA_USED_W));
        same_bank[i][j]    = (i_bank[i] == i_bank[j]);
        o_same_group[j][i] = o_same_group[i][j];
        same_bank[j][i]    = same_bank[i][j];
      end
    end
  end

  // ==========================================================================
  // Oldest per bank
  // ==========================================================================
  evn_sched_oldest #(
      .DEPTH(DEPTH)
  ) u_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_cand (i_valid),
      .i_elder(o_elder),
      .i_same (same_bank),
      .o_win  (o_first)
  );

  // The head is the oldest request of its bank across both queues
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      o_head[e] = o_first[e] && i_head_ok[i_bank[e]];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_head_is_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_head & ~o_first) == '0);
`endif

endmodule
