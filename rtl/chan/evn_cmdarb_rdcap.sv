// ============================================================================
// evn_cmdarb_rdcap.sv : read return capture and tag check
// ============================================================================

module evn_cmdarb_rdcap
  import evn_pkg::*;
#(
    parameter int INFLIGHT_DEPTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_rd_issue,
    input  logic    [ROB_LINE_W-1:0] i_rd_tag,
    output logic                     o_rd_space,
    input  logic                     i_phy_rd_valid,
    input  logic    [ROB_LINE_W-1:0] i_phy_rd_tag,
    input  logic    [    LINE_W-1:0] i_phy_rd_data,
    output logic                     o_rob_wr_valid,
    output rob_wr_t                  o_rob_wr,
    output logic                     o_tag_error
);

  localparam int COUNT_W = $clog2(INFLIGHT_DEPTH + 1);

  logic                     list_full;
  logic                     list_empty;
  logic    [ROB_LINE_W-1:0] list_head;
  logic    [   COUNT_W-1:0] list_count;
  logic                     list_pop;
  logic                     rob_valid_r;
  rob_wr_t                  rob_wr_r;
  logic                     tag_error_r;

  // ==========================================================================
  // In-flight read tags, issue order
  // ==========================================================================
  assign list_pop = i_phy_rd_valid && !list_empty;

  evn_fifo #(
      .WIDTH(ROB_LINE_W),
      .DEPTH(INFLIGHT_DEPTH)
  ) u_inflight (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_rd_issue),
      .i_push_data(i_rd_tag),
      .o_full     (list_full),
      .i_pop      (list_pop),
      .o_pop_data (list_head),
      .o_empty    (list_empty),
      .o_count    (list_count)
  );

  // Leave room for the RD that may issue in the cycle the bit is read.
  assign o_rd_space = (list_count < COUNT_W'(INFLIGHT_DEPTH - 1));

  // ==========================================================================
  // Return capture
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rob_valid_r <= 1'b0;
      tag_error_r <= 1'b0;
    end else begin
      rob_valid_r <= i_phy_rd_valid;
      tag_error_r <= i_phy_rd_valid && (list_empty || (list_head != i_phy_rd_tag));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_phy_rd_valid) begin
      rob_wr_r.line <= i_phy_rd_tag;
      rob_wr_r.data <= i_phy_rd_data;
    end
  end

  assign o_rob_wr_valid = rob_valid_r;
  assign o_rob_wr       = rob_wr_r;
  assign o_tag_error    = tag_error_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_issue |-> !list_full);
  a_error_pulse_has_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_error |-> o_rob_wr_valid);
`endif

endmodule
