// ============================================================================
// evn_latency.sv : read piece latency stamps and histogram bin
// ============================================================================

module evn_latency
  import evn_pkg::*;
#(
    parameter int PART_LINES = 256
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [LAT_SHIFT_W-1:0] i_hist_width,

    // Read queue push
    input logic                  i_rd_valid,
    input logic [ROB_LINE_W-1:0] i_rd_tag,
    input logic [  NBURST_W-1:0] i_rd_count,

    // PHY read return
    input logic                  i_phy_rd_valid,
    // Tag bits above the partition index go unused, because the partition
    // size is a power of two and divides the tag range.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ROB_LINE_W-1:0] i_phy_rd_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    // Counted piece
    output logic                 o_lat_valid,
    output logic [LAT_BIN_W-1:0] o_lat_bin
);

  localparam int LINE_IDX_W = $clog2(PART_LINES);
  localparam int LAT_BINS = 1 << LAT_BIN_W;

  // ==========================================================================
  // Time base
  // ==========================================================================
  logic [LAT_W-1:0] now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + LAT_W'(1);
    end
  end

  // ==========================================================================
  // Acceptance stage
  // ==========================================================================
  // The stamp and the flag land one cycle after the push. That is safe
  // because no burst of a piece returns before the piece is issued from the
  // queue, which takes several cycles.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROB_LINE_W-1:0] last_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  acc_valid_r;
  logic [LINE_IDX_W-1:0] acc_line_r;
  logic [     LAT_W-1:0] acc_stamp_r;

  assign last_tag = i_rd_tag + ROB_LINE_W'(i_rd_count) - ROB_LINE_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= 1'b0;
    end else begin
      acc_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      acc_line_r  <= last_tag[LINE_IDX_W-1:0];
      acc_stamp_r <= now_r;
    end
  end

  // ==========================================================================
  // Return stage
  // ==========================================================================
  logic                   ret_valid_r;
  logic [ LINE_IDX_W-1:0] ret_line_r;
  logic [      LAT_W-1:0] ret_time_r;
  logic [LAT_SHIFT_W-1:0] ret_width_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= 1'b0;
    end else begin
      ret_valid_r <= i_phy_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_phy_rd_valid) begin
      ret_line_r  <= i_phy_rd_tag[LINE_IDX_W-1:0];
      ret_time_r  <= now_r;
      ret_width_r <= i_hist_width;
    end
  end

  // ==========================================================================
  // Last-line flags
  // ==========================================================================
  // A flag is set when a piece ending on the line is pushed and cleared when
  // that line returns, so a middle line of a later piece never reads a stale
  // flag. CTRL.CLEAR leaves the flags alone because a piece in flight across
  // it is still counted.
  logic [PART_LINES-1:0] last_r;
  logic                  ret_last;

  assign ret_last = ret_valid_r && last_r[ret_line_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= '0;
    end else begin
      if (ret_last) begin
        last_r[ret_line_r] <= 1'b0;
      end
      if (acc_valid_r) begin
        last_r[acc_line_r] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Stamp table
  // ==========================================================================
  // Every return reads its line, so the flag lookup stays off the RAM's
  // enable. Only a read whose flag was set goes on to the latency stage.
  logic [LAT_W-1:0] stamp;

  evn_ram_1r1w #(
      .WIDTH(LAT_W),
      .DEPTH(PART_LINES)
  ) u_stamps (
      .i_clk  (i_clk),
      .i_wen  (acc_valid_r),
      .i_waddr(acc_line_r),
      .i_wdata(acc_stamp_r),
      .i_ren  (ret_valid_r),
      .i_raddr(ret_line_r),
      .o_rdata(stamp)
  );

  // ==========================================================================
  // Latency
  // ==========================================================================
  logic                   read_valid_r;
  logic [      LAT_W-1:0] read_time_r;
  logic [LAT_SHIFT_W-1:0] read_width_r;
  logic                   lat_valid_r;
  logic [      LAT_W-1:0] lat_r;
  logic [LAT_SHIFT_W-1:0] lat_width_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      lat_valid_r  <= 1'b0;
    end else begin
      read_valid_r <= ret_last;
      lat_valid_r  <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ret_valid_r) begin
      read_time_r  <= ret_time_r;
      read_width_r <= ret_width_r;
    end
    if (read_valid_r) begin
      lat_r       <= read_time_r - stamp;
      lat_width_r <= read_width_r;
    end
  end

  // ==========================================================================
  // Bin select
  // ==========================================================================
  logic [    LAT_W-1:0] scaled;
  logic [LAT_BIN_W-1:0] bin_nxt;
  logic                 bin_valid_r;
  logic [LAT_BIN_W-1:0] bin_r;

  assign scaled  = lat_r >> lat_width_r;
  assign bin_nxt = (|scaled[LAT_W-1:LAT_BIN_W]) ? LAT_BIN_W'(LAT_BINS - 1) : scaled[LAT_BIN_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_valid_r <= 1'b0;
      bin_r       <= '0;
    end else begin
      bin_valid_r <= lat_valid_r;
      if (lat_valid_r) begin
        bin_r <= bin_nxt;
      end
    end
  end

  assign o_lat_valid = bin_valid_r;
  assign o_lat_bin   = bin_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [LINE_IDX_W:0] open_pieces_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_pieces_r <= '0;
    end else begin
      open_pieces_r <= open_pieces_r + (LINE_IDX_W + 1)'(acc_valid_r) - (LINE_IDX_W + 1)'(ret_last);
    end
  end

  a_part_pow2 :
  assert property (@(posedge i_clk)
    ((PART_LINES & (PART_LINES - 1)) == 0) && (LINE_IDX_W <= ROB_LINE_W));
  a_piece_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_count != '0);
  // a pushed piece ends on a line that no piece in flight ends on
  a_line_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_valid_r |-> !last_r[acc_line_r]);
  // a line never returns in the cycle its flag is being set
  a_no_early_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    acc_valid_r && ret_valid_r |-> acc_line_r != ret_line_r);
  // every flagged line holds the stamp of exactly one piece in flight
  a_flags_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      last_r
  ) == int'(open_pieces_r));
  // the latency lies within the bounds of its bin, and bin 15 has no top
  a_bin_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lat_valid_r |->
    (int'(lat_r) >= (int'(bin_nxt) << lat_width_r))
    && ((int'(bin_nxt) == LAT_BINS - 1) || (int'(lat_r) < ((int'(bin_nxt) + 1) << lat_width_r))));
  a_bin_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lat_valid |-> !$isunknown(o_lat_bin));
`endif

endmodule
