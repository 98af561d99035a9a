// ============================================================================
// evn_csel_add.sv : carry-select adder
// ============================================================================

module evn_csel_add #(
    parameter int WIDTH  = 64,
    parameter int PART_W = 16
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [WIDTH-1:0] o_sum,
    output logic             o_carry
);

  // Every part adds with both carries in, and the carries ripple through a
  // chain of selects only, so the delay is one part's add plus one select
  // per part.
  localparam int PARTS = (WIDTH + PART_W - 1) / PART_W;
  localparam int FULL_W = PARTS * PART_W;

  logic [FULL_W-1:0]           a_full;
  logic [FULL_W-1:0]           b_full;
  logic [ PARTS-1:0][PART_W:0] sum0;
  logic [ PARTS-1:0][PART_W:0] sum1;
  logic [  FULL_W:0]           sum_full;

  assign a_full = FULL_W'(i_a);
  assign b_full = FULL_W'(i_b);

  // ==========================================================================
  // Part sums
  // ==========================================================================
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    assign sum0[p] = (PART_W + 1)'(a_full[p*PART_W+:PART_W])
                   + (PART_W + 1)'(b_full[p*PART_W+:PART_W]);
    assign sum1[p] = (PART_W + 1)'(a_full[p*PART_W+:PART_W])
                   + (PART_W + 1)'(b_full[p*PART_W+:PART_W]) + (PART_W + 1)'(1);
  end

  // ==========================================================================
  // Carry selects
  // ==========================================================================
  always_comb begin
    logic carry;
    carry = i_carry;
    for (int p = 0; p < PARTS; p++) begin
      sum_full[p*PART_W+:PART_W] = carry ? sum1[p][PART_W-1:0] : sum0[p][PART_W-1:0];
      carry = carry ? sum1[p][PART_W] : sum0[p][PART_W];
    end
    sum_full[FULL_W] = carry;
  end

  assign o_sum   = sum_full[WIDTH-1:0];
  assign o_carry = sum_full[WIDTH];

endmodule
