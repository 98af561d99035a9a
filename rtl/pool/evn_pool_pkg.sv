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
    logic [MULTIPLES-1:0][WINDOW_W-1:0] multiple;
    logic [1:0]                         segment;
    logic                               a_inf;
    logic                               a_neg;
    logic                               row_nan;
    logic                               c_inf;
    logic                               c_neg;
    logic [ACC_W-1:0]                   bias_term;
  } prep_t;

endpackage
