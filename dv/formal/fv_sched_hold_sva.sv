// ============================================================================
// fv_sched_hold_sva.sv : write drain, drain hold and bank holds
// ============================================================================

module fv_sched_hold_sva
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int WQ_DEPTH   = 64,
    parameter  int RQ_DEPTH   = 64,
    localparam int WQ_COUNT_W = $clog2(WQ_DEPTH + 1),
    localparam int RQ_COUNT_W = $clog2(RQ_DEPTH + 1)
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input sched_cfg_t i_cfg,
    input logic       i_fence_wait,

    // Queue summaries
    input logic [WQ_COUNT_W-1:0] i_wq_count_nxt,
    input logic [RQ_COUNT_W-1:0] i_rq_count_nxt,
    input logic                  i_read_waits,
    input logic                  i_rd_aged,
    input logic                  i_rd_marked,
    input logic [ NUM_BANKS-1:0] i_rd_over_miss,
    input logic [ NUM_BANKS-1:0] i_wr_over_miss,
    input logic [ NUM_BANKS-1:0] i_head_miss,
    input logic [ NUM_BANKS-1:0] i_rd_seen,
    input logic [ NUM_BANKS-1:0] i_seen_flip,

    // Drain state as the queues see it
    input logic o_drain,
    input logic o_aged_go,
    input logic o_mark,

    // Bank controls
    input logic [NUM_BANKS-1:0] i_open,
    input logic [NUM_BANKS-1:0] i_open_nxt,
    input logic [NUM_BANKS-1:0] i_bank_force,
    input logic [NUM_BANKS-1:0] i_conflict,
    input logic [NUM_BANKS-1:0] o_withhold
);

  localparam int HOLD_CYCLES = 8 * WQ_DEPTH;
  localparam int HELD_W = $clog2(HOLD_CYCLES + 2);
  localparam int MARK_W = 7;

  // ==========================================================================
  // Drain start and end
  // ==========================================================================
  // A drain begun at the high watermark runs to the low watermark. An empty
  // read queue, a read waiting on a write or a fenced job hold a drain only
  // while they last. No drain runs with the write queue empty.
  logic high_r;
  logic high_nxt;
  logic drain_nxt;
  logic drain_r;
  logic drain_bad;

  assign high_nxt = (i_wq_count_nxt != '0)
                    && ((MARK_W'(i_wq_count_nxt) >= i_cfg.wq_high)
                        || (high_r && (MARK_W'(i_wq_count_nxt) > i_cfg.wq_low)));
  assign drain_nxt = (i_wq_count_nxt != '0)
                     && (high_nxt || (i_rq_count_nxt == '0) || i_read_waits || i_fence_wait);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      high_r  <= 1'b0;
      drain_r <= 1'b0;
    end else begin
      high_r  <= high_nxt;
      drain_r <= drain_nxt;
    end
  end

  assign drain_bad = o_drain != drain_r;

  // ==========================================================================
  // Drain hold
  // ==========================================================================
  // Cycles in which a drain holds reads back while one is past the age cap.
  // The count restarts when no read is past the cap and while the aged reads
  // go ahead of the drain. It never reaches the drain hold while reads are
  // held, the aged reads are marked in the cycle it is spent, and they go
  // ahead until every marked read has issued.
  logic [HELD_W-1:0] held_r;
  logic              spent_r;
  logic              marked_r;
  logic              mark_r;
  logic              hold_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r   <= '0;
      spent_r  <= 1'b0;
      marked_r <= 1'b0;
      mark_r   <= 1'b0;
    end else begin
      spent_r  <= o_aged_go;
      marked_r <= i_rd_marked;
      mark_r   <= o_mark;
      if (!i_rd_aged || o_aged_go) begin
        held_r <= '0;
      end else if (o_drain && held_r != '1) begin
        held_r <= held_r + 1'b1;
      end
    end
  end

  assign hold_bad = (o_drain && !o_aged_go && i_rd_aged && 32'(held_r) >= HOLD_CYCLES)
                    || (o_mark && !(o_drain && !o_aged_go && i_rd_aged))
                    || (spent_r && marked_r && !o_aged_go)
                    || (o_aged_go && !spent_r && !mark_r)
                    || (mark_r && !o_aged_go)
                    || (32'(held_r) >= HOLD_CYCLES && !o_aged_go);

  // ==========================================================================
  // Bank holds
  // ==========================================================================
  // A bank is withheld while the refresh manager forces it or its oldest
  // request is past the age cap and needs another row. The hold is raised
  // from the queue summaries of the last cycle and stays until the bank
  // closes, or until a drain starts or stops holding reads back, when it is
  // raised again from the new head.
  logic [NUM_BANKS-1:0] raise;
  logic [NUM_BANKS-1:0] conflict_exp;
  logic [NUM_BANKS-1:0] conflict_exp_r;
  logic                 live_r;
  logic                 bank_bad;

  always_comb begin
    raise        = i_open & ((i_rd_over_miss & i_rd_seen) | i_wr_over_miss) & i_head_miss;
    conflict_exp = i_open_nxt & ~i_seen_flip & (i_conflict | raise);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r         <= 1'b0;
      conflict_exp_r <= '0;
    end else begin
      live_r         <= 1'b1;
      conflict_exp_r <= conflict_exp;
    end
  end

  assign bank_bad = (live_r && (i_conflict != conflict_exp_r))
                    || ((i_conflict & ~i_open) != '0)
                    || (o_withhold != (i_bank_force | i_conflict));

`ifdef FORMAL
  ap_drain :
  assert property (@(posedge i_clk) !i_rst_n || !drain_bad);
  ap_hold :
  assert property (@(posedge i_clk) !i_rst_n || !hold_bad);
  ap_bank :
  assert property (@(posedge i_clk) !i_rst_n || !bank_bad);
`else
  // drains start and end at the watermarks and their other causes
  a_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drain_bad);

  // aged reads wait for a drain no longer than the drain hold
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hold_bad);

  // banks are withheld for a force or an aged miss until they close
  a_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_bad);
`endif

endmodule
