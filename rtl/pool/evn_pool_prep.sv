// ============================================================================
// evn_pool_prep.sv : row constants and the aligned unit of a
// ============================================================================

module evn_pool_prep
  import evn_pkg::*;
  import evn_pool_pkg::*;
(
    input  logic                 i_clk,
    input  logic  [  FP16_W-1:0] i_scale,
    input  logic  [  FP16_W-1:0] i_bias,
    input  logic  [  FP16_W-1:0] i_weight,
    output logic  [WINDOW_W-1:0] o_unit,
    output prep_t                o_prep
);

  localparam int EXP_W = 5;

  typedef struct packed {
    logic             neg;
    logic [EXP_W-1:0] exp;
    logic [SIG_W-1:0] sig;
    logic             zero;
    logic infinite;
    logic             nan;
  } half_t;

  function automatic half_t unpack_half(input logic [FP16_W-1:0] value);
    half_t h;
    h.neg = value[15];
    h.exp = (value[14:10] == '0) ? EXP_W'(1) : value[14:10];
    h.sig = {value[14:10] != '0, value[9:0]};
    h.zero = (value[14:0] == '0);
    h.infinite = (value[14:10] == '1) && (value[9:0] == '0);
    h.nan = (value[14:10] == '1) && (value[9:0] != '0);
    return h;
  endfunction

  // ==========================================================================
  // Stage 0: row header
  // ==========================================================================
  logic [FP16_W-1:0] scale_r;
  logic [FP16_W-1:0] bias_r;
  logic [FP16_W-1:0] weight_r;

  always_ff @(posedge i_clk) begin
    scale_r  <= i_scale;
    bias_r   <= i_bias;
    weight_r <= i_weight;
  end

  // ==========================================================================
  // Stage 1: products
  // ==========================================================================
  // An FP16 product has at most 22 significant bits, so w*s and w*b are exact
  // in FP32. They are kept as integer significand and shift from 2^-48.
  typedef struct packed {
    logic [PROD_W-1:0]  prod;
    logic [SHIFT_W-1:0] shift;
    logic               neg;
    logic infinite;
    logic               nan;
  } product_t;

  function automatic product_t multiply(input half_t x, input half_t y);
    product_t p;
    p.prod = PROD_W'(x.sig) * PROD_W'(y.sig);
    p.shift = SHIFT_W'(x.exp) + SHIFT_W'(y.exp) - SHIFT_W'(2);
    p.neg = x.neg ^ y.neg;
    p.nan = x.nan || y.nan || (x.infinite && y.zero) || (x.zero && y.infinite);
    p.infinite = !p.nan && (x.infinite || y.infinite);
    return p;
  endfunction

  product_t a_s2_r;
  product_t c_s2_r;

  always_ff @(posedge i_clk) begin
    a_s2_r <= multiply(unpack_half(weight_r), unpack_half(scale_r));
    c_s2_r <= multiply(unpack_half(weight_r), unpack_half(bias_r));
  end

  // ==========================================================================
  // Stage 2: the unit, alignment split and bias term
  // ==========================================================================
  // The unit is a aligned within its two segments, the window of nibble value
  // 1. It leaves here, a cycle ahead of the other row constants, because each
  // accumulator slice registers the multiples it forms from the unit before
  // they meet the row's nibbles. Only the unit fans out to the slices, so the
  // row constants carry one window per pipe instead of sixteen.
  logic [      1:0] segment_s3_r;
  logic             a_inf_s3_r;
  logic             a_neg_s3_r;
  logic             row_nan_s3_r;
  logic             c_inf_s3_r;
  logic             c_neg_s3_r;
  logic [ACC_W-1:0] bias_s3_r;

  always_ff @(posedge i_clk) begin
    logic signed [MULT_W-1:0] a;
    logic        [       4:0] offset;
    logic signed [ ACC_W-1:0] c;

    a = '0;
    if (!a_s2_r.infinite && !a_s2_r.nan) begin
      a = a_s2_r.neg ? -MULT_W'(a_s2_r.prod) : MULT_W'(a_s2_r.prod);
    end

    if (a_s2_r.shift >= SHIFT_W'(2 * SEG_W)) begin
      segment_s3_r <= 2'd2;
      offset = 5'(a_s2_r.shift - SHIFT_W'(2 * SEG_W));
    end else if (a_s2_r.shift >= SHIFT_W'(SEG_W)) begin
      segment_s3_r <= 2'd1;
      offset = 5'(a_s2_r.shift - SHIFT_W'(SEG_W));
    end else begin
      segment_s3_r <= 2'd0;
      offset = 5'(a_s2_r.shift);
    end
    o_unit <= WINDOW_W'(a) << offset;

    c = '0;
    if (!c_s2_r.infinite && !c_s2_r.nan) begin
      c = c_s2_r.neg ? -ACC_W'(c_s2_r.prod) : ACC_W'(c_s2_r.prod);
    end
    bias_s3_r    <= c <<< c_s2_r.shift;
    a_inf_s3_r   <= a_s2_r.infinite;
    a_neg_s3_r   <= a_s2_r.neg;
    row_nan_s3_r <= a_s2_r.nan || c_s2_r.nan;
    c_inf_s3_r   <= c_s2_r.infinite;
    c_neg_s3_r   <= c_s2_r.neg;
  end

  // ==========================================================================
  // Stage 3: row constants
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    o_prep.segment   <= segment_s3_r;
    o_prep.a_inf     <= a_inf_s3_r;
    o_prep.a_neg     <= a_neg_s3_r;
    o_prep.row_nan   <= row_nan_s3_r;
    o_prep.c_inf     <= c_inf_s3_r;
    o_prep.c_neg     <= c_neg_s3_r;
    o_prep.bias_term <= bias_s3_r;
  end

endmodule
