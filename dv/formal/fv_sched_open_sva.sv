// ============================================================================
// fv_sched_open_sva.sv : open banks of pieces in progress, bank heads
// ============================================================================

module fv_sched_open_sva
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int RQ_DEPTH   = 64,
    parameter  int WQ_DEPTH   = 64,
    localparam int RQ_IDX_W   = $clog2(RQ_DEPTH),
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
    input logic [RQ_DEPTH-1:0][     AGE_W-1:0] i_rq_age,

    // Write queue entries
    input logic [WQ_DEPTH-1:0]                 i_wq_valid,
    input logic [WQ_DEPTH-1:0][BANK_IDX_W-1:0] i_wq_bank,
    input logic [WQ_DEPTH-1:0][     AGE_W-1:0] i_wq_age,

    // Bank state as the queues see it
    input logic [          1:0]                 i_act_valid,
    input logic [          1:0][BANK_IDX_W-1:0] i_act_bank,
    input logic [NUM_BANKS-1:0]                 i_close,
    input logic [NUM_BANKS-1:0]                 i_open,
    input logic [NUM_BANKS-1:0][     ROW_W-1:0] i_open_row,

    // Busy banks and the last column grant
    input logic [ NUM_BANKS-1:0] i_busy,
    input logic                  i_last_valid,
    input logic                  i_last_wr,
    input logic [  RQ_IDX_W-1:0] i_last_idx,
    input logic [BANK_IDX_W-1:0] i_last_bank,

    // Head registers and the queue summaries they compare
    input logic [NUM_BANKS-1:0]            i_rd_head,
    input logic [NUM_BANKS-1:0]            i_wr_head,
    input logic [NUM_BANKS-1:0]            i_left,
    input logic [NUM_BANKS-1:0]            i_rd_seen,
    input logic                            i_reads_held,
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
  // row hit, and every queued read's hit flag follows the bank state. The
  // busy register, a cycle behind the queue, is set for the bank of every
  // piece that did not start in the last cycle, and only for banks that
  // still hold a piece or lost one in the last cycle.
  logic [NUM_BANKS-1:0] act_bank;
  logic [NUM_BANKS-1:0] runs;
  logic [          3:0] group_runs;
  logic                 open_bad;
  logic                 run_bad;
  logic                 hit_bad;
  logic                 busy_bad;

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
    busy_bad   = 1'b0;
    runs       = '0;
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
        busy_bad |= !i_busy[i_rq_bank[e]]
                    && !(i_last_valid && !i_last_wr && (i_last_idx == RQ_IDX_W'(e)));
        group_runs[group]  = 1'b1;
        runs[i_rq_bank[e]] = 1'b1;
      end
    end
    busy_bad |= (i_busy & ~runs & ~i_left) != '0;
  end

  // ==========================================================================
  // Bank heads
  // ==========================================================================
  // The read head of a bank is set when its first read, if the drain lets it
  // take part, is older than its first write, and the write head when its
  // first write is at least as old, both as compared in the previous cycle.
  // An entry younger than a cycle was pushed after that comparison, and the
  // ages of queued requests rise together, so the comparison still holds in
  // the current cycle for a bank that held such requests then, unless a
  // request of the bank left in the last cycle or the first age has stopped
  // at 65,535. The bank that a request left is that of the last column
  // grant, a write or a last burst. These hold in the state alone, so no
  // induction step starts from heads that the queues could not have formed.
  logic [ NUM_BANKS-1:0] rq_old;
  logic [ NUM_BANKS-1:0] wq_old;
  logic [ NUM_BANKS-1:0] rd_expect;
  logic [ NUM_BANKS-1:0] wr_expect;
  logic [ NUM_BANKS-1:0] left_expect;
  logic [     AGE_W-1:0] rq_top_age;
  logic [BANK_IDX_W-1:0] rq_top_bank;
  logic [     AGE_W-1:0] wq_top_age;
  logic                  head_bad;

  always_comb begin
    rq_old      = '0;
    wq_old      = '0;
    rq_top_age  = '0;
    rq_top_bank = '0;
    wq_top_age  = '0;
    for (int e = 0; e < RQ_DEPTH; e++) begin
      if (i_rq_valid[e] && (i_rq_age[e] != '0)) begin
        rq_old[i_rq_bank[e]] = 1'b1;
      end
      if (i_rq_valid[e] && (i_rq_age[e] > rq_top_age)) begin
        rq_top_age  = i_rq_age[e];
        rq_top_bank = i_rq_bank[e];
      end
    end
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (i_wq_valid[e] && (i_wq_age[e] != '0)) begin
        wq_old[i_wq_bank[e]] = 1'b1;
      end
      if (i_wq_valid[e] && (i_wq_age[e] > wq_top_age)) begin
        wq_top_age = i_wq_age[e];
      end
    end
    left_expect = '0;
    if (i_last_valid && (i_last_wr || !i_rq_valid[i_last_idx])) begin
      left_expect[i_last_bank] = 1'b1;
    end
    head_bad = i_left != left_expect;

    // Every bank's reads take part unless a drain holds reads back, and the
    // bank of the oldest request, a read, takes part always
    head_bad |= !i_reads_held && (i_rd_seen != '1);
    if ((i_left == '0) && (rq_top_age != '0) && (rq_top_age != '1)
        && (rq_top_age > wq_top_age)) begin
      head_bad |= !i_rd_seen[rq_top_bank];
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_expect[b] = i_rq_pending[b] && i_rd_seen[b]
                     && (!i_wq_pending[b] || (i_rq_first_age[b] > i_wq_first_age[b]));
      wr_expect[b] = i_wq_pending[b]
                     && (!(i_rq_pending[b] && i_rd_seen[b])
                         || (i_wq_first_age[b] >= i_rq_first_age[b]));
      head_bad |= i_rd_head[b] && (i_wr_head[b] || !i_rd_seen[b]);
      if (!i_left[b]) begin
        head_bad |= (i_rd_head[b] && !rq_old[b]) || (i_wr_head[b] && !wq_old[b]);
        if (rq_old[b] && (i_rq_first_age[b] != '1)) begin
          head_bad |= i_rd_head[b] != rd_expect[b];
        end
        if (wq_old[b] && (i_wq_first_age[b] != '1)) begin
          head_bad |= i_wr_head[b] != wr_expect[b];
        end
      end
    end
  end

`ifdef FORMAL
  ap_open :
  assert property (@(posedge i_clk) !i_rst_n || !open_bad);
  ap_run :
  assert property (@(posedge i_clk) !i_rst_n || !run_bad);
  ap_busy :
  assert property (@(posedge i_clk) !i_rst_n || !busy_bad);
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

  // the busy register follows the pieces in progress
  a_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_bad);

  // read hit flags follow the bank state
  a_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !hit_bad);

  // head registers name the older first entry of each bank
  a_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_bad);
`endif

endmodule
