// ============================================================================
// evn_addr_map.sv : burst address to DRAM coordinates
// ============================================================================

module evn_addr_map
  import evn_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_BANKS    = 16
) (
    input  amap_cfg_t                    i_cfg,
    input  logic      [BURST_ADDR_W-1:0] i_addr,
    output logic      [        CH_W-1:0] o_ch,
    output logic      [        BG_W-1:0] o_bg,
    output logic      [        BA_W-1:0] o_ba,
    output logic      [       ROW_W-1:0] o_row,
    output logic      [       COL_W-1:0] o_col
);

  // ==========================================================================
  // Field positions
  // ==========================================================================
  localparam int CH_BITS = $clog2(NUM_CHANNELS);
  localparam int BA_BITS = $clog2(NUM_BANKS / NUM_BANK_GROUPS);
  localparam int CH_LSB = COL_W;
  localparam int BG_LSB = CH_LSB + CH_BITS;
  localparam int BA_LSB = BG_LSB + BG_W;
  localparam int ROW_LSB = BA_LSB + BA_BITS;

  logic [ROW_W-1:0] row;
  logic [ CH_W-1:0] ch_raw;
  logic [ BA_W-1:0] ba_raw;
  logic [ BG_W-1:0] bg_raw;

  assign row    = i_addr[ROW_LSB+:ROW_W];
  assign bg_raw = i_addr[BG_LSB+:BG_W];

  if (CH_BITS > 0) begin : g_ch_field
    assign ch_raw = CH_W'(i_addr[CH_LSB+:CH_BITS]);
  end else begin : g_no_ch_field
    assign ch_raw = '0;
  end

  assign ba_raw = BA_W'(i_addr[BA_LSB+:BA_BITS]);

  // Address bits above the build's memory size are ignored
  if (ROW_LSB + ROW_W < BURST_ADDR_W) begin : g_upper
    logic unused_upper;
    assign unused_upper = ^i_addr[BURST_ADDR_W-1:ROW_LSB+ROW_W];
  end

  // ==========================================================================
  // XOR hashing
  // ==========================================================================
  always_comb begin
    for (int i = 0; i < CH_W; i++) begin
      o_ch[i] = (i < CH_BITS) ? (ch_raw[i] ^ (^(row & i_cfg.ch_mask[i]))) : 1'b0;
    end
    for (int i = 0; i < BG_W; i++) begin
      o_bg[i] = bg_raw[i] ^ (^(row & i_cfg.bg_mask[i]));
    end
    for (int i = 0; i < BA_W; i++) begin
      o_ba[i] = (i < BA_BITS) ? (ba_raw[i] ^ (^(row & i_cfg.ba_mask[i]))) : 1'b0;
    end
  end

  assign o_row = row;
  assign o_col = i_addr[COL_W-1:0];

  // ==========================================================================
  // Build checks
  // ==========================================================================
  if (!(NUM_CHANNELS inside {1, 2, 4}) || !(NUM_BANKS inside {8, 16})) begin : g_bad_build
    $error("evn_addr_map: unsupported NUM_CHANNELS or NUM_BANKS");
  end

endmodule
