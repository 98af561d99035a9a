// ============================================================================
// evn_amap_lane.sv : record address, page split and mapping
// ============================================================================

module evn_amap_lane
  import evn_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_BANKS    = 16
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  amap_cfg_t                                  i_cfg,
    input  logic                                       i_valid,
    input  token_t                                     i_tok,
    input  logic      [BURST_ADDR_W-1:0]               i_base,
    input  logic      [    STRIDE_W-1:0]               i_stride,
    input  logic      [    NBURST_W-1:0]               i_bursts,
    output logic                                       o_valid,
    output token_t                                     o_tok,
    output logic                                       o_split,
    output logic      [             1:0][    CH_W-1:0] o_ch,
    output logic      [             1:0][    BG_W-1:0] o_bg,
    output logic      [             1:0][    BA_W-1:0] o_ba,
    output logic      [             1:0][   ROW_W-1:0] o_row,
    output logic      [             1:0][   COL_W-1:0] o_col,
    output logic      [             1:0][NBURST_W-1:0] o_count
);

  localparam int PAGE_W = BURST_ADDR_W - COL_W;
  localparam int ROOM_W = COL_W + 1;
  localparam int PAGE_SIZE = 1 << COL_W;
  localparam int STRIDE_PARTS = 4;
  localparam int STRIDE_PART_W = (STRIDE_W + STRIDE_PARTS - 1) / STRIDE_PARTS;
  localparam int STRIDE_FULL_W = STRIDE_PARTS * STRIDE_PART_W;

  // ==========================================================================
  // Stage 1: index times stride
  // ==========================================================================
  // The product is kept modulo the burst address space, whose upper bits the
  // address map ignores. Each part of the stride makes its own partial
  // product, and the parts are added with the base in stage 2.
  logic                                         valid1_r;
  token_t                                       tok1_r;
  logic   [ STRIDE_PARTS-1:0][BURST_ADDR_W-1:0] product1_r;
  logic   [ BURST_ADDR_W-1:0]                   base1_r;
  logic   [STRIDE_FULL_W-1:0]                   stride_full;
  logic   [     NBURST_W-1:0]                   bursts1_r;

  assign stride_full = STRIDE_FULL_W'(i_stride);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tok1_r <= i_tok;
      for (int part = 0; part < STRIDE_PARTS; part++) begin
        product1_r[part] <= BURST_ADDR_W'(
            i_tok.index[BURST_ADDR_W-1:0]
            * BURST_ADDR_W'(stride_full[part*STRIDE_PART_W+:STRIDE_PART_W])
        ) << (part * STRIDE_PART_W);
      end
      base1_r   <= i_base;
      bursts1_r <= i_bursts;
    end
  end

  // ==========================================================================
  // Stage 2: add table base
  // ==========================================================================
  logic                      valid2_r;
  token_t                    tok2_r;
  logic   [BURST_ADDR_W-1:0] addr2_r;
  logic   [    NBURST_W-1:0] bursts2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid2_r <= 1'b0;
    end else begin
      valid2_r <= valid1_r;
    end
  end

  logic [BURST_ADDR_W-1:0] addr1;

  always_comb begin
    addr1 = base1_r;
    for (int part = 0; part < STRIDE_PARTS; part++) begin
      addr1 = addr1 + product1_r[part];
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      tok2_r    <= tok1_r;
      addr2_r   <= addr1;
      bursts2_r <= bursts1_r;
    end
  end

  // ==========================================================================
  // Stage 3: page split and address map
  // ==========================================================================
  logic [      ROOM_W-1:0]                   room;
  logic                                      split;
  logic [    NBURST_W-1:0]                   count0;
  logic [    NBURST_W-1:0]                   count1;
  logic [BURST_ADDR_W-1:0]                   next_page;
  logic [             1:0][        CH_W-1:0] map_ch;
  logic [             1:0][        BG_W-1:0] map_bg;
  logic [             1:0][        BA_W-1:0] map_ba;
  logic [             1:0][       ROW_W-1:0] map_row;
  logic [             1:0][       COL_W-1:0] map_col;
  logic [             1:0][BURST_ADDR_W-1:0] map_addr;

  assign room      = ROOM_W'(PAGE_SIZE) - ROOM_W'(addr2_r[COL_W-1:0]);
  assign split     = tok2_r.has_row && (ROOM_W'(bursts2_r) > room);
  assign count0    = split ? NBURST_W'(room) : bursts2_r;
  assign count1    = bursts2_r - count0;
  assign next_page = {addr2_r[BURST_ADDR_W-1:COL_W] + PAGE_W'(1), COL_W'(0)};
  assign map_addr  = {next_page, addr2_r};

  for (genvar p = 0; p < 2; p++) begin : g_map
    evn_addr_map #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .NUM_BANKS   (NUM_BANKS)
    ) u_map (
        .i_cfg (i_cfg),
        .i_addr(map_addr[p]),
        .o_ch  (map_ch[p]),
        .o_bg  (map_bg[p]),
        .o_ba  (map_ba[p]),
        .o_row (map_row[p]),
        .o_col (map_col[p])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid2_r) begin
      o_tok      <= tok2_r;
      o_split    <= split;
      o_ch       <= map_ch;
      o_bg       <= map_bg;
      o_ba       <= map_ba;
      o_row      <= map_row;
      o_col      <= map_col;
      o_count[0] <= count0;
      o_count[1] <= count1;
    end
  end

  // Indices are range-checked upstream and wrap within the address space
  logic unused_index;
  assign unused_index = ^i_tok.index[31:BURST_ADDR_W];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_bursts_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_tok.has_row |-> (i_bursts != '0) && (int'(i_bursts) <= MAX_REC_BURSTS));
  a_split_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid2_r && split |-> (count0 != '0) && (count1 != '0)
                          && (int'(addr2_r[COL_W-1:0]) + int'(count0) == PAGE_SIZE));
`endif

endmodule
