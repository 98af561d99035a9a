// ============================================================================
// fv_sched_ready.sv : bound-only ready bits for the scheduler harnesses
// ============================================================================

module fv_sched_ready
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int TRAFFIC   = 2,
    parameter int ACT_WAIT  = 3,
    parameter int PRE_WAIT  = 2,
    parameter int COL_WAIT  = 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_started,
    input  logic     [          1:0] i_issue_valid,
    input  phy_cmd_t [          1:0] i_issue,
    input  logic     [NUM_BANKS-1:0] i_rdy_act,
    input  logic     [NUM_BANKS-1:0] i_rdy_pre,
    input  logic     [NUM_BANKS-1:0] i_rdy_rd,
    input  logic     [NUM_BANKS-1:0] i_rdy_wr,
    output logic     [NUM_BANKS-1:0] o_rdy_act,
    output logic     [NUM_BANKS-1:0] o_rdy_pre,
    output logic     [NUM_BANKS-1:0] o_rdy_rd,
    output logic     [NUM_BANKS-1:0] o_rdy_wr,
    output logic     [  TRAFFIC-1:0] o_open_prev
);

  // Ready bits follow the command-timer proof. While the bank state allows
  // a command, its ready bit is set once ACT_WAIT, PRE_WAIT or COL_WAIT
  // cycles have passed since the last command that the timing table links
  // to it, and it falls only in the cycle after such a command: an ACT to
  // any bank, or a PRE or auto-precharge to the bank, for ACT; an ACT, RD or
  // WR to the bank for PRE; an ACT to the bank or any RD or WR for RD and WR.
  // Banks without traffic stay ready.
  localparam int SINCE_W = 3;

  logic [TRAFFIC-1:0]              act_r;
  logic [TRAFFIC-1:0]              pre_r;
  logic [TRAFFIC-1:0]              rd_r;
  logic [TRAFFIC-1:0]              wr_r;
  logic [TRAFFIC-1:0]              act_cause;
  logic [TRAFFIC-1:0]              pre_cause;
  logic [TRAFFIC-1:0]              col_cause;
  logic [TRAFFIC-1:0]              act_cause_r;
  logic [TRAFFIC-1:0]              pre_cause_r;
  logic [TRAFFIC-1:0]              col_cause_r;
  logic [TRAFFIC-1:0][SINCE_W-1:0] act_since_r;
  logic [TRAFFIC-1:0][SINCE_W-1:0] pre_since_r;
  logic [TRAFFIC-1:0][SINCE_W-1:0] col_since_r;
  logic [TRAFFIC-1:0]              open_r;

  always_comb begin
    o_rdy_act = '1;
    o_rdy_pre = '1;
    o_rdy_rd = '1;
    o_rdy_wr = '1;
    o_rdy_act[TRAFFIC-1:0] = i_rdy_act[TRAFFIC-1:0];
    o_rdy_pre[TRAFFIC-1:0] = i_rdy_pre[TRAFFIC-1:0];
    o_rdy_rd[TRAFFIC-1:0] = i_rdy_rd[TRAFFIC-1:0];
    o_rdy_wr[TRAFFIC-1:0] = i_rdy_wr[TRAFFIC-1:0];
  end

  always_comb begin
    act_cause = '0;
    pre_cause = '0;
    col_cause = '0;
    for (int s = 0; s < 2; s++) begin
      if (i_issue_valid[s]) begin
        for (int b = 0; b < TRAFFIC; b++) begin
          logic same;
          same = (i_issue[s].bg == '0) && (32'(i_issue[s].ba) == b);
          unique case (i_issue[s].cmd)
            CMD_ACT: begin
              act_cause[b] = 1'b1;
              if (same) begin
                pre_cause[b] = 1'b1;
                col_cause[b] = 1'b1;
              end
            end
            CMD_PRE: begin
              if (same) begin
                act_cause[b] = 1'b1;
              end
            end
            CMD_RD, CMD_WR: begin
              col_cause[b] = 1'b1;
              if (same) begin
                pre_cause[b] = 1'b1;
                if (i_issue[s].ap) begin
                  act_cause[b] = 1'b1;
                end
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r       <= '0;
      pre_r       <= '0;
      rd_r        <= '0;
      wr_r        <= '0;
      act_cause_r <= '0;
      pre_cause_r <= '0;
      col_cause_r <= '0;
      act_since_r <= '0;
      pre_since_r <= '0;
      col_since_r <= '0;
      open_r      <= '0;
      o_open_prev <= '0;
    end else begin
      act_r       <= o_rdy_act[TRAFFIC-1:0];
      pre_r       <= o_rdy_pre[TRAFFIC-1:0];
      rd_r        <= o_rdy_rd[TRAFFIC-1:0];
      wr_r        <= o_rdy_wr[TRAFFIC-1:0];
      act_cause_r <= act_cause;
      pre_cause_r <= pre_cause;
      col_cause_r <= col_cause;
      o_open_prev <= open_r;
      for (int b = 0; b < TRAFFIC; b++) begin
        act_since_r[b] <= act_cause[b] ? '0 : act_since_r[b] + SINCE_W'(act_since_r[b] != '1);
        pre_since_r[b] <= pre_cause[b] ? '0 : pre_since_r[b] + SINCE_W'(pre_since_r[b] != '1);
        col_since_r[b] <= col_cause[b] ? '0 : col_since_r[b] + SINCE_W'(col_since_r[b] != '1);
      end
      for (int s = 0; s < 2; s++) begin
        if (i_issue_valid[s] && i_issue[s].bg == '0 && 32'(i_issue[s].ba) < TRAFFIC) begin
          if (i_issue[s].cmd == CMD_ACT) begin
            open_r[i_issue[s].ba[0]] <= 1'b1;
          end
          if (i_issue[s].cmd == CMD_PRE || (i_issue[s].cmd inside {CMD_RD, CMD_WR} && i_issue[s].ap)) begin
            open_r[i_issue[s].ba[0]] <= 1'b0;
          end
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    for (int b = 0; b < TRAFFIC; b++) begin
      if (!open_r[b]) begin
        assume (o_rdy_act[b] || 32'(act_since_r[b]) < ACT_WAIT);
        if (i_started) begin
          assume (o_rdy_act[b] || !act_r[b] || act_cause_r[b]);
        end
      end else begin
        assume (o_rdy_pre[b] || 32'(pre_since_r[b]) < PRE_WAIT);
        assume (o_rdy_rd[b] || 32'(col_since_r[b]) < COL_WAIT);
        assume (o_rdy_wr[b] || 32'(col_since_r[b]) < COL_WAIT);
        if (i_started) begin
          assume (o_rdy_pre[b] || !pre_r[b] || pre_cause_r[b]);
          assume (o_rdy_rd[b] || !rd_r[b] || col_cause_r[b]);
          assume (o_rdy_wr[b] || !wr_r[b] || col_cause_r[b]);
        end
      end
    end
  end
`else
  // The simulator checks the same waits at the clock edge, where the ready
  // bits have settled against the registers
  logic ready_ok;

  always_comb begin
    ready_ok = 1'b1;
    for (int b = 0; b < TRAFFIC; b++) begin
      if (!open_r[b]) begin
        ready_ok &= o_rdy_act[b] || (32'(act_since_r[b]) < ACT_WAIT
                                     && (!i_started || !act_r[b] || act_cause_r[b]));
      end else begin
        ready_ok &= o_rdy_pre[b] || (32'(pre_since_r[b]) < PRE_WAIT
                                     && (!i_started || !pre_r[b] || pre_cause_r[b]));
        ready_ok &= o_rdy_rd[b] || (32'(col_since_r[b]) < COL_WAIT
                                    && (!i_started || !rd_r[b] || col_cause_r[b]));
        ready_ok &= o_rdy_wr[b] || (32'(col_since_r[b]) < COL_WAIT
                                    && (!i_started || !wr_r[b] || col_cause_r[b]));
      end
    end
  end

  ap_ready_in :
  assert property (@(posedge i_clk) !i_rst_n || ready_ok);
`endif

endmodule
