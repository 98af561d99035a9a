// ============================================================================
// fv_sched_open_sva.sv : open banks of pieces in progress, bank heads
// ============================================================================

module fv_sched_open_sva
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int RQ_DEPTH   = 64,
    localparam int BANK_IDX_W = $clog2(NUM_BANKS),
    localparam int BA_USED_W  = (BANK_IDX_W > BG_W) ? BANK_IDX_W - BG_W : BANK_IDX_W,
    localparam int AGE_W      = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read queue entries
    input logic [RQ_DEPTH-1:0]                 i_rq_valid,
    input logic [RQ_DEPTH-1:0]                 i_rq_started,
    input logic [RQ_DEPTH-1:0][BANK_IDX_W-1:0] i_rq_bank,
    input logic [RQ_DEPTH-1:0][     ROW_W-1:0] i_rq_row,
    input logic [RQ_DEPTH-1:0]                 i_rq_hit,

    // Bank state as the queues see it
    input logic [          1:0]                 i_act_valid,
    input logic [          1:0][BANK_IDX_W-1:0] i_act_bank,
    input logic [NUM_BANKS-1:0]                 i_close,
    input logic [NUM_BANKS-1:0]                 i_open,
    input logic [NUM_BANKS-1:0][     ROW_W-1:0] i_open_row,

    // Head registers and the queue summaries they compare
    input logic [NUM_BANKS-1:0]            i_rd_head,
    input logic [NUM_BANKS-1:0]            i_wr_head,
    input logic [NUM_BANKS-1:0]            i_left,
    input logic [NUM_BANKS-1:0]            i_rd_seen,
    input logic [NUM_BANKS-1:0]            i_rq_pending,
    input logic [NUM_BANKS-1:0]            i_wq_pending,
    input logic [NUM_BANKS-1:0][AGE_W-1:0] i_rq_first_age,
    input logic [NUM_BANKS-1:0][AGE_W-1:0] i_wq_first_age
);

  // ==========================================================================
  // Pieces in progress
  // ==========================================================================
  // The bank of a piece in progress is neither closed nor activated until
  // its last burst has issued. A bank group holds one piece in progress, a
  // row hit, and every queued read's hit flag follows the bank state.
  logic [NUM_BANKS-1:0] act_bank;
  logic [          3:0] group_runs;
  logic                 open_bad;
  logic                 run_bad;
  logic                 hit_bad;

  always_comb begin
    act_bank = '0;
    for (int s = 0; s < 2; s++) begin
      if (i_act_valid[s]) begin
        act_bank[i_act_bank[s]] = 1'b1;
      end
    end
    open_bad   = 1'b0;
    run_bad    = 1'b0;
    hit_bad    = 1'b0;
    group_runs = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (i_rq_valid[e]) begin
        hit_bad |= i_rq_hit[e] != (i_open[i_rq_bank[e]]
                                   && (i_open_row[i_rq_bank[e]] == i_rq_row[e]));
      end
      if (i_rq_valid[e] && i_rq_started[e]) begin
        logic [BG_W-1:0] group;
        group = BG_W'(i_rq_bank[e] >> BA_USED_W);
        open_bad |= i_close[i_rq_bank[e]] || act_bank[i_rq_bank[e]];
        run_bad |= group_runs[group] || !i_rq_hit[e];
        group_runs[group] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Bank heads
  // ==========================================================================
  // The read head of a bank is set when its first read, if the drain lets it
  // take part, is older than its first write, and the write head when its
  // first write is at least as old, both as compared in the previous cycle.
  // Ages of queued requests rise together, so the comparison still holds in
  // the current cycle unless a request of the bank left in the last cycle,
  // the queue had no request of the bank in the last cycle, or the first
  // age has stopped at 65,535.
  logic [NUM_BANKS-1:0] rq_pending_r;
  logic [NUM_BANKS-1:0] wq_pending_r;
  logic [NUM_BANKS-1:0] rd_expect;
  logic [NUM_BANKS-1:0] wr_expect;
  logic                 live_r;
  logic                 head_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_pending_r <= '0;
      wq_pending_r <= '0;
      live_r       <= 1'b0;
    end else begin
      rq_pending_r <= i_rq_pending;
      wq_pending_r <= i_wq_pending;
      live_r       <= 1'b1;
    end
  end

  always_comb begin
    head_bad = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_expect[b] = i_rq_pending[b] && i_rd_seen[b]
                     && (!i_wq_pending[b] || (i_rq_first_age[b] > i_wq_first_age[b]));
      wr_expect[b] = i_wq_pending[b]
                     && (!(i_rq_pending[b] && i_rd_seen[b])
                         || (i_wq_first_age[b] >= i_rq_first_age[b]));
      head_bad |= (!rq_pending_r[b] && i_rd_head[b]) || (!wq_pending_r[b] && i_wr_head[b]);
      if (live_r && !i_left[b] && rq_pending_r[b] && (i_rq_first_age[b] != '1)) begin
        head_bad |= i_rd_head[b] != rd_expect[b];
      end
      if (live_r && !i_left[b] && wq_pending_r[b] && (i_wq_first_age[b] != '1)) begin
        head_bad |= i_wr_head[b] != wr_expect[b];
      end
    end
  end

`ifdef FORMAL
  ap_open :
  assert property (@(posedge i_clk) !i_rst_n || !open_bad);
  ap_run :
  assert property (@(posedge i_clk) !i_rst_n || !run_bad);
  ap_hit :
  assert property (@(posedge i_clk) !i_rst_n || !hit_bad);
  ap_head :
  assert property (@(posedge i_clk) !i_rst_n || !head_bad);
`else
  // a piece in progress keeps its bank open
  a_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_bad);

  // one piece in progress per bank group, a row hit
  a_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !run_bad);

  // read hit flags follow the bank state
  a_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hit_bad);

  // head registers name the older first entry of each bank
  a_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_bad);
`endif

endmodule
