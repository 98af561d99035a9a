// ============================================================================
// evn_sched_oldest.sv : oldest candidate per bank group
// ============================================================================

module evn_sched_oldest #(
    parameter int DEPTH = 64
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic [DEPTH-1:0]            i_cand,
    input  logic [DEPTH-1:0][DEPTH-1:0] i_elder,
    input  logic [DEPTH-1:0][DEPTH-1:0] i_same,
    output logic [DEPTH-1:0]            o_win
);

  // ==========================================================================
  // Age-matrix selection
  // ==========================================================================
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      o_win[i] = i_cand[i] && !(|(i_cand & i_same[i] & i_elder[i]));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [DEPTH-1:0] clash;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      clash[i] = o_win[i] && |(o_win & i_same[i] & ~(DEPTH'(1) << i));
    end
  end

  a_one_per_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clash == '0);
  a_win_from_cand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_win & ~i_cand) == '0);
  a_some_win :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_cand) |-> (|o_win));
`endif

endmodule
