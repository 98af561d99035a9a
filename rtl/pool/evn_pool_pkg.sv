// ============================================================================
// evn_pool_pkg.sv : pooling datapath types and sizes
// ============================================================================

package evn_pool_pkg;

  import evn_pkg::*;

  // ==========================================================================
  // Datapath sizes
  // ==========================================================================
  localparam int PIPES = 2;
  localparam int CHUNK_ELEMS = 128;
  localparam int NIBBLE_W = 4;
  localparam int MULTIPLES = 16;
  localparam int SEG_W = 26;
  localparam int SEGS = 4;
  localparam int ACC_W = SEG_W * SEGS;
  localparam int WINDOW_W = 2 * SEG_W;
  localparam int SIG_W = 11;
  localparam int PROD_W = 2 * SIG_W;
  localparam int MULT_W = PROD_W + NIBBLE_W + 1;
  localparam int SHIFT_W = 6;
  localparam int SLOTS = 32;
  localparam int SLOT_IDX_W = 5;
  localparam int SLOT_DATA_W = LINE_W;
  localparam int BEAT_ELEMS = 16;
  localparam int CHUNK_BEATS = CHUNK_ELEMS / BEAT_ELEMS;
  localparam int CHUNKS_W = 3;
  localparam int BEATS_W = 6;
  localparam int HEADER_W = 32;

  // ==========================================================================
  // Exact accumulator of one element, carries pending into segments 1 to 3
  // ==========================================================================
  typedef struct packed {
    logic [ACC_W-1:0] value;
    logic [SEGS-1:1]  carry;
    logic             nan;
    logic             pinf;
    logic             ninf;
  } acc_t;

  // ==========================================================================
  // Per-job geometry
  // ==========================================================================
  typedef struct packed {
    logic [DIM_W-1:0]    dim;
    logic [SLOT_IDX_W:0] slots;
    logic [CHUNKS_W-1:0] chunks;
    logic [BEATS_W:0]    beats;
  } geom_t;

  // ==========================================================================
  // Row held in a pipe, and the pair record that schedules two rows
  // ==========================================================================
  typedef struct packed {
    logic [SLOT_IDX_W-1:0] start;
    logic [SLOT_IDX_W:0]   slots;
    logic [FP16_W-1:0]     scale;
    logic [FP16_W-1:0]     bias;
    logic [FP16_W-1:0]     weight;
  } row_t;

  typedef struct packed {
    logic [PIPES-1:0]  rows;
    logic              bag_last;
    logic              bag_drop;
    logic              job_last;
    logic [SLOT_W-1:0] slot;
    geom_t             geom;
  } pair_t;

  // ==========================================================================
  // Bag record handed from accumulation to rounding
  // ==========================================================================
  typedef struct packed {
    logic              has_bag;
    logic              job_end;
    logic [SLOT_W-1:0] slot;
    logic [BEATS_W:0]  beats;
    acc_t              bias_sum;
  } bag_t;

  // ==========================================================================
  // Row constants after preparation
  // ==========================================================================
  typedef struct packed {
    logic [1:0]       segment;
    logic             a_inf;
    logic             a_neg;
    logic             row_nan;
    logic             c_inf;
    logic             c_neg;
    logic [ACC_W-1:0] bias_term;
  } prep_t;

  // ==========================================================================
  // Row constants seen by the element lanes
  // ==========================================================================
  typedef struct packed {
    logic [1:0] segment;
    logic       a_inf;
    logic       a_neg;
  } lane_prep_t;

  // ==========================================================================
  // Segmented add
  // ==========================================================================
  // Three operands are compressed, then each 26-bit segment adds on its own
  // with the carry that the segment below produced in the previous update.
  // The upper half of a segment is added for both carries from the lower
  // half, so the segment add takes one half's carry chain and a select.
  localparam int HALF_W = SEG_W / 2;
  localparam int UPPER_W = SEG_W - HALF_W;

  function automatic acc_t accumulate(input acc_t acc, input logic [ACC_W-1:0] term0,
                                      input logic [ACC_W-1:0] term1);
    logic [ACC_W-1:0] sum_bits;
    logic [ACC_W-1:0] carry_bits;
    acc_t             result;
    sum_bits   = acc.value ^ term0 ^ term1;
    carry_bits = ((acc.value & term0) | (acc.value & term1) | (term0 & term1)) << 1;
    result     = acc;
    for (int s = 0; s < SEGS; s++) begin
      logic [  SEG_W:0] seg;
      logic [ HALF_W:0] lower;
      logic [UPPER_W:0] upper0;
      logic [UPPER_W:0] upper1;
      logic             carry_in;
      carry_in = (s == 0) ? 1'b0 : acc.carry[s];
      lower = (HALF_W + 1)'(sum_bits[s*SEG_W+:HALF_W]) + (HALF_W + 1)'(carry_bits[s*SEG_W+:HALF_W])
            + (HALF_W + 1)'(carry_in);
      upper0 = (UPPER_W + 1)'(sum_bits[s*SEG_W+HALF_W+:UPPER_W])
             + (UPPER_W + 1)'(carry_bits[s*SEG_W+HALF_W+:UPPER_W]);
      upper1 = (UPPER_W + 1)'(sum_bits[s*SEG_W+HALF_W+:UPPER_W])
             + (UPPER_W + 1)'(carry_bits[s*SEG_W+HALF_W+:UPPER_W]) + (UPPER_W + 1)'(1);
      seg = {lower[HALF_W] ? upper1 : upper0, lower[HALF_W-1:0]};
      result.value[s*SEG_W+:SEG_W] = seg[SEG_W-1:0];
      if (s < SEGS - 1) begin
        result.carry[s+1] = seg[SEG_W];
      end
    end
    return result;
  endfunction

  // place a two-segment window at segment k, sign filled above
  function automatic logic [ACC_W-1:0] place(input logic [WINDOW_W-1:0] window,
                                             input logic [1:0] segment);
    logic [ACC_W-1:0] term;
    for (int s = 0; s < SEGS; s++) begin
      if (s < 32'(segment)) begin
        term[s*SEG_W+:SEG_W] = '0;
      end else if (s == 32'(segment)) begin
        term[s*SEG_W+:SEG_W] = window[SEG_W-1:0];
      end else if (s == 32'(segment) + 1) begin
        term[s*SEG_W+:SEG_W] = window[WINDOW_W-1:SEG_W];
      end else begin
        term[s*SEG_W+:SEG_W] = {SEG_W{window[WINDOW_W-1]}};
      end
    end
    return term;
  endfunction

endpackage
