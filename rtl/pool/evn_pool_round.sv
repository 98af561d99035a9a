// ============================================================================
// evn_pool_round.sv : exact sum to FP16, round to nearest even
// ============================================================================

module evn_pool_round
  import evn_pkg::*;
  import evn_pool_pkg::*;
(
    input  logic              i_clk,
    input  acc_t              i_element,
    input  acc_t              i_bias,
    output logic [FP16_W-1:0] o_half
);

  localparam int MAG_W = 64;
  localparam int LZ_W = 7;
  localparam int SUB_LZ = 29;
  localparam int EXP_TOP = 30;

  localparam logic [FP16_W-1:0] HALF_NAN = 16'h7E00;
  localparam logic [FP16_W-1:0] HALF_PINF = 16'h7C00;
  localparam logic [FP16_W-1:0] HALF_NINF = 16'hFC00;

  typedef struct packed {
    logic nan;
    logic pinf;
    logic ninf;
  } flags_t;

  function automatic logic [ACC_W-1:0] carry_vector(input logic [SEGS-1:1] carry);
    logic [ACC_W-1:0] vector;
    vector = '0;
    for (int s = 1; s < SEGS; s++) begin
      vector[s*SEG_W] = carry[s];
    end
    return vector;
  endfunction

  // ==========================================================================
  // Stage 1: four operands to two, segments added apart
  // ==========================================================================
  logic   [SEGS-1:0][SEG_W-1:0] part_r;
  logic   [SEGS-1:0]            part_carry_r;
  flags_t                       flags_1_r;

  always_ff @(posedge i_clk) begin
    logic [ACC_W-1:0] a;
    logic [ACC_W-1:0] b;
    logic [ACC_W-1:0] c;
    logic [ACC_W-1:0] d;
    logic [ACC_W-1:0] s1;
    logic [ACC_W-1:0] c1;
    logic [ACC_W-1:0] x;
    logic [ACC_W-1:0] y;
    a  = i_element.value;
    b  = carry_vector(i_element.carry);
    c  = i_bias.value;
    d  = carry_vector(i_bias.carry);
    s1 = a ^ b ^ c;
    c1 = ((a & b) | (a & c) | (b & c)) << 1;
    x  = s1 ^ c1 ^ d;
    y  = ((s1 & c1) | (s1 & d) | (c1 & d)) << 1;
    for (int s = 0; s < SEGS; s++) begin
      logic [SEG_W:0] part;
      part = (SEG_W + 1)'(x[s*SEG_W+:SEG_W]) + (SEG_W + 1)'(y[s*SEG_W+:SEG_W]);
      part_r[s]       <= part[SEG_W-1:0];
      part_carry_r[s] <= part[SEG_W];
    end
    flags_1_r.nan  <= i_element.nan || i_bias.nan;
    flags_1_r.pinf <= i_element.pinf || i_bias.pinf;
    flags_1_r.ninf <= i_element.ninf || i_bias.ninf;
  end

  // ==========================================================================
  // Stage 2: segment carries
  // ==========================================================================
  // A carry passes a segment that is all ones, so each segment only adds the
  // carry that the segments below produce.
  logic   [ACC_W-1:0] total_r;
  flags_t             flags_2_r;

  always_ff @(posedge i_clk) begin
    logic carry;
    carry = 1'b0;
    for (int s = 0; s < SEGS; s++) begin
      total_r[s*SEG_W+:SEG_W] <= part_r[s] + SEG_W'(carry);
      carry = part_carry_r[s] || (carry && part_r[s] == '1);
    end
    flags_2_r <= flags_1_r;
  end

  // ==========================================================================
  // Stage 3: magnitude
  // ==========================================================================
  // Anything at 2^16 or above overflows FP16, so only the low 64 bits of the
  // magnitude are kept past this stage. The negation increments by segment,
  // and the increment passes a segment whose sum bits are all zero.
  logic               neg_3_r;
  logic               over_3_r;
  logic   [MAG_W-1:0] mag_3_r;
  flags_t             flags_3_r;

  always_ff @(posedge i_clk) begin
    logic [ACC_W-1:0] mag;
    logic             neg;
    logic             increment;
    neg       = total_r[ACC_W-1];
    increment = neg;
    for (int s = 0; s < SEGS; s++) begin
      logic [SEG_W-1:0] segment;
      segment = neg ? ~total_r[s*SEG_W+:SEG_W] : total_r[s*SEG_W+:SEG_W];
      mag[s*SEG_W+:SEG_W] = segment + SEG_W'(increment);
      increment = increment && (total_r[s*SEG_W+:SEG_W] == '0);
    end
    neg_3_r   <= neg;
    over_3_r  <= (mag[ACC_W-1:MAG_W] != '0);
    mag_3_r   <= mag[MAG_W-1:0];
    flags_3_r <= flags_2_r;
  end

  // ==========================================================================
  // Stage 4: leading zeros
  // ==========================================================================
  logic               neg_4_r;
  logic               over_4_r;
  logic   [MAG_W-1:0] mag_4_r;
  logic   [ LZ_W-1:0] lz_4_r;
  flags_t             flags_4_r;

  always_ff @(posedge i_clk) begin
    logic [LZ_W-1:0] lz;
    lz = LZ_W'(MAG_W);
    for (int b = 0; b < MAG_W; b++) begin
      if (mag_3_r[b]) begin
        lz = LZ_W'(MAG_W - 1 - b);
      end
    end
    neg_4_r   <= neg_3_r;
    over_4_r  <= over_3_r;
    mag_4_r   <= mag_3_r;
    lz_4_r    <= lz;
    flags_4_r <= flags_3_r;
  end

  // ==========================================================================
  // Stage 5: normalize, round and pack
  // ==========================================================================
  // Results below 2^-14 keep the subnormal scale, which is a shift of 29.
  always_ff @(posedge i_clk) begin
    logic [ LZ_W-1:0] shift;
    logic [      4:0] exponent;
    logic [MAG_W-2:0] norm;
    logic             guard;
    logic             sticky;
    logic [     14:0] body;
    logic             round_up;

    if (lz_4_r <= LZ_W'(SUB_LZ)) begin
      shift    = lz_4_r;
      exponent = 5'(LZ_W'(EXP_TOP) - lz_4_r);
    end else begin
      shift    = LZ_W'(SUB_LZ);
      exponent = '0;
    end
    norm     = (MAG_W - 1)'(mag_4_r << shift);
    guard    = norm[52];
    sticky   = (norm[51:0] != '0);
    round_up = guard && (sticky || norm[53]);
    body     = {exponent, norm[62:53]} + 15'(round_up);

    if (flags_4_r.nan || (flags_4_r.pinf && flags_4_r.ninf)) begin
      o_half <= HALF_NAN;
    end else if (flags_4_r.pinf) begin
      o_half <= HALF_PINF;
    end else if (flags_4_r.ninf) begin
      o_half <= HALF_NINF;
    end else if (over_4_r) begin
      o_half <= neg_4_r ? HALF_NINF : HALF_PINF;
    end else if (mag_4_r == '0) begin
      o_half <= '0;
    end else begin
      o_half <= {neg_4_r, body};
    end
  end

endmodule
