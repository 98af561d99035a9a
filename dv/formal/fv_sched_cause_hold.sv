// ============================================================================
// fv_sched_cause_hold.sv : causes harness led to the end of a drain hold
// ============================================================================

module fv_sched_cause_hold
  import evn_pkg::*;
#(
    parameter int FREE_FROM = 28
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input sched_cfg_t       i_cfg,
    input logic             i_rd_valid,
    input rd_piece_t        i_rd,
    input logic             i_wr_valid,
    input wr_burst_t        i_wr,
    input logic             i_fence_wait,
    input logic             i_row_deny,
    input logic       [1:0] i_rdy_act,
    input logic       [1:0] i_rdy_pre,
    input logic       [1:0] i_rdy_rd,
    input logic       [1:0] i_rdy_wr
);

  fv_sched_cause u_harness (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_rd_valid  (i_rd_valid),
      .i_rd        (i_rd),
      .i_wr_valid  (i_wr_valid),
      .i_wr        (i_wr),
      .i_fence_wait(i_fence_wait),
      .i_row_deny  (i_row_deny),
      .i_rdy_act   (i_rdy_act),
      .i_rdy_pre   (i_rdy_pre),
      .i_rdy_rd    (i_rdy_rd),
      .i_rdy_wr    (i_rdy_wr)
  );

  // ==========================================================================
  // Fixed prefix
  // ==========================================================================
  // A write and then a read to bank 0, row 1, so that the read hits once the
  // write has opened the row, then writes to bank 1 whenever a credit is
  // free. With an age cap of 0 and a high watermark of 1 the drain holds the
  // read past the cap until the drain hold is spent, a few steps after the
  // inputs are set free.
  logic [7:0] step_r = '0;

  always_ff @(posedge i_clk) begin
    step_r <= step_r + 8'(step_r != '1);
  end

  always_comb begin
    assume (i_cfg.age_cap[2:0] == 3'd0 && i_cfg.wq_high == 7'd1 && i_cfg.wq_low == 7'd0);
    if (32'(step_r) < FREE_FROM) begin
      assume (!i_fence_wait && !i_row_deny);
      assume (i_rdy_act == '1 && i_rdy_pre == '1 && i_rdy_rd == '1 && i_rdy_wr == '1);
      assume (i_rd_valid == (step_r == 8'd2));
      if (i_rd_valid) begin
        assume (i_rd.ba[0] == 1'b0 && i_rd.row[0] == 1'b1 && i_rd.count[1:0] == 2'd1);
      end
      assume (i_wr_valid == ((step_r == 8'd1)
                             || (step_r >= 8'd3 && u_harness.u_env.wr_credits_r != '0)));
      if (step_r == 8'd1) begin
        assume (i_wr.ba[0] == 1'b0 && i_wr.row[0] == 1'b1);
      end
      if (step_r >= 8'd3 && i_wr_valid) begin
        assume (i_wr.ba[0] == 1'b1 && i_wr.row[0] == step_r[3]);
      end
    end
  end

  // The prefix reaches the end of the drain hold with the read past the cap
  cp_spent :
  cover property (@(posedge i_clk) i_rst_n && u_harness.u_sched.drain_expire
    && !u_harness.u_cause.old_wr);

endmodule
