// ============================================================================
// evn_host_pkg.sv : types shared by the host-side units
// ============================================================================

package evn_host_pkg;

  import evn_pkg::*;

  // ==========================================================================
  // AXI IDs of the host master
  // ==========================================================================
  localparam logic [AXI_ID_W-1:0] ARID_DESC = 4'd0;
  localparam logic [AXI_ID_W-1:0] ARID_OFFS = 4'd1;
  localparam logic [AXI_ID_W-1:0] ARID_IDX = 4'd2;
  localparam logic [AXI_ID_W-1:0] ARID_WGT = 4'd3;
  localparam logic [AXI_ID_W-1:0] AWID_VEC = 4'd0;
  localparam logic [AXI_ID_W-1:0] AWID_REC = 4'd1;

  localparam int BEAT_ADDR_W = HOST_ADDR_W - 5;
  localparam int POS_W = 33;
  localparam int RING_W = 16;

  // ==========================================================================
  // Bag stream from the bag former to the token generator
  // ==========================================================================
  typedef enum logic [1:0] {
    BAG_START = 2'd0,
    BAG_LEN   = 2'd1,
    BAG_END   = 2'd2
  } bag_kind_e;

  typedef enum logic [2:0] {
    END_OK         = 3'd0,
    END_DESC       = 3'd1,
    END_ABORT_BAG  = 3'd2,
    END_ABORT_READ = 3'd3,
    END_KILLED     = 3'd4
  } end_code_e;

  typedef struct packed {
    bag_kind_e         kind;
    logic [SLOT_W-1:0] slot;
    end_code_e         code;
    logic [31:0]       value;
  } bag_t;

  // ==========================================================================
  // Decoded ring entry
  // ==========================================================================
  typedef struct packed {
    logic [TABLE_ID_W-1:0]  table_id;
    logic                   weighted;
    logic                   abort_policy;
    logic                   fence;
    logic [31:0]            num_bags;
    logic [HOST_ADDR_W-1:0] offsets_addr;
    logic [HOST_ADDR_W-1:0] indices_addr;
    logic [HOST_ADDR_W-1:0] weights_addr;
    logic [HOST_ADDR_W-1:0] output_addr;
    logic [31:0]            job_tag;
    logic                   read_error;
  } desc_t;

  // ==========================================================================
  // Table descriptor as held by the register file
  // ==========================================================================
  typedef struct packed {
    logic [BURST_ADDR_W-1:0] base;
    logic [31:0]             rows;
    logic [DIM_W-1:0]        dim;
    logic [STRIDE_W-1:0]     stride;
    logic                    ecc;
  } table_t;

endpackage
