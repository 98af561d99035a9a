// ============================================================================
// evn_refresh_pick.sv : bank owing the most among candidates
// ============================================================================

module evn_refresh_pick
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input  logic [        NUM_BANKS-1:0]             i_candidate,
    input  logic [        NUM_BANKS-1:0][OWED_W-1:0] i_owed,
    output logic                                     o_valid,
    output logic [$clog2(NUM_BANKS)-1:0]             o_bank
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);

  typedef logic signed [OWED_W-1:0] owed_t;

  // ==========================================================================
  // Compare tree
  // ==========================================================================
  // Level l holds NUM_BANKS >> l entries. The winner of each pair is the
  // valid entry that owes more, the lower bank on a tie.
  logic                   tree_valid[BANK_IDX_W+1][NUM_BANKS];
  owed_t                  tree_owed [BANK_IDX_W+1][NUM_BANKS];
  logic  [BANK_IDX_W-1:0] tree_bank [BANK_IDX_W+1][NUM_BANKS];

  always_comb begin
    for (int l = 0; l <= BANK_IDX_W; l++) begin
      for (int i = 0; i < NUM_BANKS; i++) begin
        tree_valid[l][i] = 1'b0;
        tree_owed[l][i]  = '0;
        tree_bank[l][i]  = '0;
      end
    end

    for (int i = 0; i < NUM_BANKS; i++) begin
      tree_valid[0][i] = i_candidate[i];
      tree_owed[0][i]  = owed_t'(i_owed[i]);
      tree_bank[0][i]  = BANK_IDX_W'(i);
    end

    for (int l = 0; l < BANK_IDX_W; l++) begin
      for (int i = 0; i < (NUM_BANKS >> (l + 1)); i++) begin
        logic take_high;
        take_high = tree_valid[l][2*i+1]
                    && (!tree_valid[l][2*i] || (tree_owed[l][2*i+1] > tree_owed[l][2*i]));
        tree_valid[l+1][i] = tree_valid[l][2*i] || tree_valid[l][2*i+1];
        tree_owed[l+1][i] = take_high ? tree_owed[l][2*i+1] : tree_owed[l][2*i];
        tree_bank[l+1][i] = take_high ? tree_bank[l][2*i+1] : tree_bank[l][2*i];
      end
    end
  end

  assign o_valid = tree_valid[BANK_IDX_W][0];
  assign o_bank  = tree_bank[BANK_IDX_W][0];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // the pick is a candidate and none owes more
  always_comb begin
    if (o_valid) begin
      a_pick_candidate : assert (i_candidate[o_bank]);
      for (int i = 0; i < NUM_BANKS; i++) begin
        if (i_candidate[i]) begin
          a_pick_most : assert (owed_t'(i_owed[i]) <= owed_t'(i_owed[o_bank]));
        end
      end
    end
  end
`endif

endmodule
