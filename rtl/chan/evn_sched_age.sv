// ============================================================================
// evn_sched_age.sv : queue age matrix
// ============================================================================

module evn_sched_age #(
    parameter  int DEPTH = 64,
    localparam int IDX_W = $clog2(DEPTH)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_push,
    input  logic [IDX_W-1:0]            i_push_idx,
    output logic [DEPTH-1:0][DEPTH-1:0] o_elder
);

  // ==========================================================================
  // Pair order
  // ==========================================================================
  // Only pairs a < b hold a flop: first_r is set when a was accepted before b.
  // o_elder[i][j] is set when entry j was accepted before entry i.
  for (genvar a = 0; a < DEPTH; a++) begin : g_row
    assign o_elder[a][a] = 1'b0;
    for (genvar b = a + 1; b < DEPTH; b++) begin : g_col
      logic first_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          first_r <= 1'b0;
        end else if (i_push && (i_push_idx == IDX_W'(b))) begin
          first_r <= 1'b1;
        end else if (i_push && (i_push_idx == IDX_W'(a))) begin
          first_r <= 1'b0;
        end
      end

      assign o_elder[b][a] = first_r;
      assign o_elder[a][b] = ~first_r;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_push_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(i_push_idx) < DEPTH));
`endif

endmodule
