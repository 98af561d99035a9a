// ============================================================================
// fv_sched_order.sv : formal harness for the queue age order
// ============================================================================

module fv_sched_order
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 2,
    parameter  int DEPTH      = 4,
    localparam int IDX_W      = $clog2(DEPTH),
    localparam int BANK_IDX_W = $clog2(NUM_BANKS)
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_push,
    input logic [    IDX_W-1:0]                 i_push_idx,
    input logic [    DEPTH-1:0]                 i_valid,
    input logic [    DEPTH-1:0][BANK_IDX_W-1:0] i_bank,
    input logic [NUM_BANKS-1:0]                 i_head_ok
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // Pushes go to any entry, valid or not, so the order holds whatever the
  // queue's allocation does.
  logic [DEPTH-1:0][DEPTH-1:0] elder;
  logic [DEPTH-1:0][DEPTH-1:0] same_group;
  logic [DEPTH-1:0]            first;
  logic [DEPTH-1:0]            head;

  evn_sched_order #(
      .NUM_BANKS(NUM_BANKS),
      .DEPTH    (DEPTH)
  ) u_order (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_push),
      .i_push_idx  (i_push_idx),
      .i_valid     (i_valid),
      .i_bank      (i_bank),
      .i_head_ok   (i_head_ok),
      .o_elder     (elder),
      .o_same_group(same_group),
      .o_first     (first),
      .o_head      (head)
  );

  fv_sched_order_sva #(
      .NUM_BANKS(NUM_BANKS),
      .DEPTH    (DEPTH)
  ) u_check (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (i_push),
      .i_push_idx(i_push_idx),
      .i_valid   (i_valid),
      .i_bank    (i_bank),
      .i_head_ok (i_head_ok),
      .o_elder   (elder),
      .o_first   (first),
      .o_head    (head)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

endmodule
