// ============================================================================
// evn_rr_arb.sv : round-robin arbiter with combinational grant
// ============================================================================

module evn_rr_arb #(
    parameter int N = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic [        N-1:0] i_req,
    input  logic                 i_take,
    output logic [        N-1:0] o_grant,
    output logic [$clog2(N)-1:0] o_grant_idx
);

  localparam int IDX_W = (N > 1) ? $clog2(N) : 1;

  // Requesters at or above the pointer are served first, then the rest
  logic [    N-1:0] upper_mask_r;
  logic [    N-1:0] upper_req;
  logic [    N-1:0] pick_req;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic [    N-1:0] next_mask;

  assign upper_req = i_req & upper_mask_r;
  assign pick_req  = (|upper_req) ? upper_req : i_req;

  // ==========================================================================
  // Lowest set bit
  // ==========================================================================
  always_comb begin
    grant     = '0;
    grant_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick_req[i]) begin
        grant     = '0;
        grant[i]  = 1'b1;
        grant_idx = IDX_W'(i);
      end
    end
  end

  // Positions strictly above the granted one
  always_comb begin
    next_mask = '0;
    for (int i = 0; i < N; i++) begin
      next_mask[i] = (IDX_W'(i) > grant_idx);
    end
  end

  assign o_grant     = grant;
  assign o_grant_idx = grant_idx[$clog2(N)-1:0];

  // ==========================================================================
  // Pointer
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upper_mask_r <= '1;
    end else if (i_take && (|i_req)) begin
      upper_mask_r <= (|next_mask) ? next_mask : '1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);
  a_grant_when_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> (|o_grant));
  a_index_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_req) |-> o_grant[o_grant_idx]);
`endif

endmodule
