// ============================================================================
// evn_amap.sv : address map, splitter and channel enqueue
// ============================================================================

module evn_amap
  import evn_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_BANKS    = 16,
    parameter int RQ_DEPTH     = 64,
    parameter int ROB_LINES    = 1024
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  amap_cfg_t                                   i_cfg,
    input  logic                                        i_job_valid,
    input  job_t                                        i_job,
    input  logic      [             1:0]                i_tok_valid,
    input  token_t    [             1:0]                i_tok,
    output logic                                        o_tok_ready,
    output logic      [             1:0]                o_ord_valid,
    output order_t    [             1:0]                o_ord,
    input  logic      [             2:0]                i_ord_free,
    input  logic      [NUM_CHANNELS-1:0][          2:0] i_line_free,
    output logic      [NUM_CHANNELS-1:0]                o_rd_valid,
    output rd_piece_t [NUM_CHANNELS-1:0]                o_rd,
    input  logic      [NUM_CHANNELS-1:0]                i_rd_credit,
    output logic      [NUM_CHANNELS-1:0]                o_fence_wait,
    input  logic      [NUM_CHANNELS-1:0][COUNTER_W-1:0] i_wr_enq_count,
    input  logic      [NUM_CHANNELS-1:0][COUNTER_W-1:0] i_wr_retired
);

  localparam int PART_LINES = ROB_LINES / NUM_CHANNELS;
  localparam int PART_W = $clog2(PART_LINES);
  localparam int LINE_CREDIT_W = PART_W + 1;
  localparam int ORD_CREDIT_W = $clog2(ORDER_DEPTH + 1);
  localparam int RQ_CREDIT_W = $clog2(RQ_DEPTH + 1);
  localparam int QUEUE_DEPTH = 16;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int PIECE_DEPTH = 4;
  localparam int PIECE_COUNT_W = $clog2(PIECE_DEPTH + 1);
  localparam int SLOTS = JOB_SLOTS;

  typedef struct packed {
    logic [CH_W-1:0]     ch;
    logic [BG_W-1:0]     bg;
    logic [BA_W-1:0]     ba;
    logic [ROW_W-1:0]    row;
    logic [COL_W-1:0]    col;
    logic [NBURST_W-1:0] count;
  } piece_t;

  typedef struct packed {
    token_t                                tok;
    logic                                  split;
    piece_t [1:0]                          piece;
    logic [NUM_CHANNELS-1:0][NBURST_W-1:0] need;
    logic [NUM_CHANNELS-1:0][1:0]          pushes;
  } entry_t;

  // ==========================================================================
  // Job slots
  // ==========================================================================
  logic [   SLOTS-1:0][BURST_ADDR_W-1:0] slot_base_r;
  logic [   SLOTS-1:0][    STRIDE_W-1:0] slot_stride_r;
  logic [   SLOTS-1:0][    NBURST_W-1:0] slot_bursts_r;

  logic [NBURST_W-1:0]                   job_bursts;

  assign job_bursts = table_bursts(i_job.dim, i_job.ecc);

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      slot_base_r[i_job.slot]   <= i_job.table_base;
      slot_stride_r[i_job.slot] <= i_job.stride;
      slot_bursts_r[i_job.slot] <= job_bursts;
    end
  end

  // Only the table geometry, record format and fence bit of a job are used here
  logic unused_job;
  assign unused_job = ^i_job;

  // ==========================================================================
  // Fence
  // ==========================================================================
  // A fenced slot waits until the number of each channel's oldest queued
  // burst has reached the count of pushed bursts taken at dispatch. Both
  // counts wrap, so the difference is tested as a signed value. The retired
  // count is registered here because it comes from the channel, and the extra
  // cycle of lag can only hold a fence longer.
  logic [NUM_CHANNELS-1:0][   COUNTER_W-1:0]                wr_retired_r;
  logic [       SLOTS-1:0][NUM_CHANNELS-1:0][COUNTER_W-1:0] snap_r;
  logic [       SLOTS-1:0][NUM_CHANNELS-1:0]                reached_r;
  logic [       SLOTS-1:0]                                  fence_r;
  logic [NUM_CHANNELS-1:0]                                  fence_wait_r;
  logic [NUM_CHANNELS-1:0]                                  fence_wait_nxt;
  logic [       SLOTS-1:0][NUM_CHANNELS-1:0][COUNTER_W-1:0] distance;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        distance[s][c] = wr_retired_r[c] - snap_r[s][c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_retired_r <= '0;
      fence_r      <= '0;
      reached_r    <= '1;
      fence_wait_r <= '0;
    end else begin
      wr_retired_r <= i_wr_retired;
      for (int s = 0; s < SLOTS; s++) begin
        if (i_job_valid && (int'(i_job.slot) == s)) begin
          fence_r[s]   <= i_job.fence;
          reached_r[s] <= '0;
        end else begin
          if (&reached_r[s]) begin
            fence_r[s] <= 1'b0;
          end
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            reached_r[s][c] <= !distance[s][c][COUNTER_W-1];
          end
        end
      end
      fence_wait_r <= fence_wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      snap_r[i_job.slot] <= i_wr_enq_count;
    end
  end

  always_comb begin
    fence_wait_nxt = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (fence_r[s] && !reached_r[s][c]) begin
          fence_wait_nxt[c] = 1'b1;
        end
      end
    end
  end

  assign o_fence_wait = fence_wait_r;

  // ==========================================================================
  // Token capture
  // ==========================================================================
  logic   [QUEUE_COUNT_W-1:0] occupancy_r;
  logic                       tok_ready_r;
  logic   [              1:0] accept;
  logic   [              1:0] s0_valid_r;
  token_t [              1:0] s0_tok_r;
  logic   [              1:0] take;

  assign o_tok_ready = tok_ready_r && i_rst_n;
  assign accept      = i_tok_valid & {2{o_tok_ready}};

  // Every token from capture to allocation holds a queue place, so the queue
  // never overflows and the ready flop looks at one counter.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r <= '0;
      tok_ready_r <= 1'b1;
      s0_valid_r  <= '0;
    end else begin
      occupancy_r <= occupancy_r + QUEUE_COUNT_W'(accept[0]) + QUEUE_COUNT_W'(accept[1])
                   - QUEUE_COUNT_W'(take[0]) - QUEUE_COUNT_W'(take[1]);
      tok_ready_r <= (occupancy_r + QUEUE_COUNT_W'(accept[0]) + QUEUE_COUNT_W'(accept[1])
                   - QUEUE_COUNT_W'(take[0]) - QUEUE_COUNT_W'(take[1]))
                   <= QUEUE_COUNT_W'(QUEUE_DEPTH - 2);
      s0_valid_r <= accept;
    end
  end

  // The slot geometry is looked up at capture, so the lane's product starts
  // from flops. A job written in the capture cycle is taken from its port.
  logic [1:0][BURST_ADDR_W-1:0] s0_base_r;
  logic [1:0][    STRIDE_W-1:0] s0_stride_r;
  logic [1:0][    NBURST_W-1:0] s0_bursts_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (accept[l]) begin
        s0_tok_r[l] <= i_tok[l];
        if (i_job_valid && (i_job.slot == i_tok[l].slot)) begin
          s0_base_r[l]   <= i_job.table_base;
          s0_stride_r[l] <= i_job.stride;
          s0_bursts_r[l] <= job_bursts;
        end else begin
          s0_base_r[l]   <= slot_base_r[i_tok[l].slot];
          s0_stride_r[l] <= slot_stride_r[i_tok[l].slot];
          s0_bursts_r[l] <= slot_bursts_r[i_tok[l].slot];
        end
      end
    end
  end

  // ==========================================================================
  // Address lanes
  // ==========================================================================
  logic   [1:0]                    lane_valid;
  token_t [1:0]                    lane_tok;
  logic   [1:0]                    lane_split;
  logic   [1:0][1:0][    CH_W-1:0] lane_ch;
  logic   [1:0][1:0][    BG_W-1:0] lane_bg;
  logic   [1:0][1:0][    BA_W-1:0] lane_ba;
  logic   [1:0][1:0][   ROW_W-1:0] lane_row;
  logic   [1:0][1:0][   COL_W-1:0] lane_col;
  logic   [1:0][1:0][NBURST_W-1:0] lane_count;

  for (genvar l = 0; l < 2; l++) begin : g_lane
    evn_amap_lane #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .NUM_BANKS   (NUM_BANKS)
    ) u_lane (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_cfg   (i_cfg),
        .i_valid (s0_valid_r[l]),
        .i_tok   (s0_tok_r[l]),
        .i_base  (s0_base_r[l]),
        .i_stride(s0_stride_r[l]),
        .i_bursts(s0_bursts_r[l]),
        .o_valid (lane_valid[l]),
        .o_tok   (lane_tok[l]),
        .o_split (lane_split[l]),
        .o_ch    (lane_ch[l]),
        .o_bg    (lane_bg[l]),
        .o_ba    (lane_ba[l]),
        .o_row   (lane_row[l]),
        .o_col   (lane_col[l]),
        .o_count (lane_count[l])
    );
  end

  // ==========================================================================
  // Token queue
  // ==========================================================================
  entry_t [              1:0] queue_in;
  entry_t [              1:0] head;
  logic   [              1:0] head_valid;
  logic   [QUEUE_COUNT_W-1:0] queue_count;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      queue_in[l].tok   = lane_tok[l];
      queue_in[l].split = lane_split[l];
      for (int p = 0; p < 2; p++) begin
        queue_in[l].piece[p].ch    = lane_ch[l][p];
        queue_in[l].piece[p].bg    = lane_bg[l][p];
        queue_in[l].piece[p].ba    = lane_ba[l][p];
        queue_in[l].piece[p].row   = lane_row[l][p];
        queue_in[l].piece[p].col   = lane_col[l][p];
        queue_in[l].piece[p].count = lane_count[l][p];
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        queue_in[l].need[c]   = '0;
        queue_in[l].pushes[c] = '0;
        if (lane_tok[l].has_row && (int'(lane_ch[l][0]) == c)) begin
          queue_in[l].need[c]   = queue_in[l].need[c] + lane_count[l][0];
          queue_in[l].pushes[c] = queue_in[l].pushes[c] + 2'd1;
        end
        if (lane_split[l] && (int'(lane_ch[l][1]) == c)) begin
          queue_in[l].need[c]   = queue_in[l].need[c] + lane_count[l][1];
          queue_in[l].pushes[c] = queue_in[l].pushes[c] + 2'd1;
        end
      end
    end
  end

  evn_fifo_2lane #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (lane_valid),
      .i_push_data(queue_in),
      .i_pop      (take),
      .o_valid    (head_valid),
      .o_pop_data (head),
      .o_count    (queue_count)
  );

  // ==========================================================================
  // Allocation
  // ==========================================================================
  logic [ORD_CREDIT_W-1:0]                                ord_credit_r;
  logic [NUM_CHANNELS-1:0][LINE_CREDIT_W-1:0]             line_credit_r;
  logic [NUM_CHANNELS-1:0][       PART_W-1:0]             line_ptr_r;
  logic [NUM_CHANNELS-1:0][PIECE_COUNT_W-1:0]             piece_count;
  logic [NUM_CHANNELS-1:0][       NBURST_W:0]             need_both;
  logic [NUM_CHANNELS-1:0][              2:0]             pushes_both;
  logic [NUM_CHANNELS-1:0][       PART_W-1:0]             lane1_base;
  logic [             1:0]                                fits;
  logic [             1:0]                                held;
  logic [             1:0][              1:0][PART_W-1:0] start_line;

  always_comb begin
    fits[0] = head_valid[0] && (ord_credit_r != '0);
    fits[1] = head_valid[1] && (ord_credit_r > ORD_CREDIT_W'(1));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      need_both[c]   = (NBURST_W + 1)'(head[0].need[c]) + (NBURST_W + 1)'(head[1].need[c]);
      pushes_both[c] = 3'(head[0].pushes[c]) + 3'(head[1].pushes[c]);
      if (LINE_CREDIT_W'(head[0].need[c]) > line_credit_r[c]
          || PIECE_COUNT_W'(piece_count[c]) + PIECE_COUNT_W'(head[0].pushes[c])
             > PIECE_COUNT_W'(PIECE_DEPTH)) begin
        fits[0] = 1'b0;
      end
      if (LINE_CREDIT_W'(need_both[c]) > line_credit_r[c]
          || pushes_both[c] > 3'd2
          || PIECE_COUNT_W'(piece_count[c]) + PIECE_COUNT_W'(pushes_both[c])
             > PIECE_COUNT_W'(PIECE_DEPTH)) begin
        fits[1] = 1'b0;
      end
    end
    held[0] = fence_r[head[0].tok.slot];
    held[1] = fence_r[head[1].tok.slot];
    take[0] = fits[0] && !held[0];
    take[1] = take[0] && fits[1] && !held[1];
  end

  // Lane 1 allocates behind everything lane 0 takes in the same partition
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      lane1_base[c] = line_ptr_r[c] + PART_W'(head[0].need[c]);
    end
    for (int l = 0; l < 2; l++) begin
      start_line[l][0] = '0;
      start_line[l][1] = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (int'(head[l].piece[0].ch) == c) begin
          start_line[l][0] = (l == 0) ? line_ptr_r[c] : lane1_base[c];
        end
        if (int'(head[l].piece[1].ch) == c) begin
          start_line[l][1] = (l == 0) ? line_ptr_r[c] : lane1_base[c];
        end
      end
      if (head[l].piece[1].ch == head[l].piece[0].ch) begin
        start_line[l][1] = start_line[l][1] + PART_W'(head[l].piece[0].count);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ord_credit_r  <= ORD_CREDIT_W'(ORDER_DEPTH);
      line_credit_r <= {NUM_CHANNELS{LINE_CREDIT_W'(PART_LINES)}};
      line_ptr_r    <= '0;
    end else begin
      ord_credit_r <= ord_credit_r - ORD_CREDIT_W'(take[0]) - ORD_CREDIT_W'(take[1])
                    + ORD_CREDIT_W'(i_ord_free);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        line_credit_r[c] <= line_credit_r[c]
                          - (take[0] ? LINE_CREDIT_W'(head[0].need[c]) : '0)
                          - (take[1] ? LINE_CREDIT_W'(head[1].need[c]) : '0)
                          + LINE_CREDIT_W'(i_line_free[c]);
        line_ptr_r[c] <= line_ptr_r[c]
                       + (take[0] ? PART_W'(head[0].need[c]) : '0)
                       + (take[1] ? PART_W'(head[1].need[c]) : '0);
      end
    end
  end

  // ==========================================================================
  // Order entries
  // ==========================================================================
  logic   [1:0] ord_valid_r;
  order_t [1:0] ord_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ord_valid_r <= '0;
    end else begin
      ord_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < 2; l++) begin
      if (take[l]) begin
        ord_r[l].pieces    <= !head[l].tok.has_row ? 2'd0 : head[l].split ? 2'd2 : 2'd1;
        ord_r[l].ch0       <= head[l].piece[0].ch;
        ord_r[l].line0     <= ROB_LINE_W'(start_line[l][0]);
        ord_r[l].count0    <= head[l].piece[0].count;
        ord_r[l].ch1       <= head[l].piece[1].ch;
        ord_r[l].line1     <= ROB_LINE_W'(start_line[l][1]);
        ord_r[l].count1    <= head[l].piece[1].count;
        ord_r[l].weight    <= head[l].tok.weight;
        ord_r[l].skip      <= head[l].tok.skip;
        ord_r[l].bag_first <= head[l].tok.bag_first;
        ord_r[l].bag_last  <= head[l].tok.bag_last;
        ord_r[l].bag_drop  <= head[l].tok.bag_drop;
        ord_r[l].job_last  <= head[l].tok.job_last;
        ord_r[l].slot      <= head[l].tok.slot;
        ord_r[l].seq       <= head[l].tok.seq;
      end
    end
  end

  assign o_ord_valid = ord_valid_r;
  assign o_ord       = ord_r;

  // ==========================================================================
  // Piece queues and channel enqueue
  // ==========================================================================
  logic      [NUM_CHANNELS-1:0][            1:0] piece_push;
  rd_piece_t [NUM_CHANNELS-1:0][            1:0] piece_in;
  rd_piece_t [NUM_CHANNELS-1:0][            1:0] piece_head;
  logic      [NUM_CHANNELS-1:0][            1:0] piece_valid;
  logic      [NUM_CHANNELS-1:0]                  piece_pop;
  logic      [NUM_CHANNELS-1:0][RQ_CREDIT_W-1:0] rd_credit_r;
  logic      [NUM_CHANNELS-1:0]                  rd_valid_r;
  rd_piece_t [NUM_CHANNELS-1:0]                  rd_r;
  logic      [             3:0]                  cand_take;
  rd_piece_t [             3:0]                  cand_piece;
  logic      [             3:0][       CH_W-1:0] cand_ch;

  // Pieces in sequence order: lane 0 first, lower page first
  always_comb begin
    for (int k = 0; k < 4; k++) begin
      cand_take[k]        = take[k/2] && head[k/2].tok.has_row && ((k % 2 == 0) || head[k/2].split);
      cand_ch[k]          = head[k/2].piece[k%2].ch;
      cand_piece[k].bg    = head[k/2].piece[k%2].bg;
      cand_piece[k].ba    = head[k/2].piece[k%2].ba;
      cand_piece[k].row   = head[k/2].piece[k%2].row;
      cand_piece[k].col   = head[k/2].piece[k%2].col;
      cand_piece[k].count = head[k/2].piece[k%2].count;
      cand_piece[k].tag   = ROB_LINE_W'(start_line[k/2][k%2]);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      piece_push[c] = '0;
      piece_in[c]   = '0;
      for (int k = 3; k >= 0; k--) begin
        if (cand_take[k] && (int'(cand_ch[k]) == c)) begin
          piece_in[c][1] = piece_in[c][0];
          piece_in[c][0] = cand_piece[k];
          piece_push[c]  = {piece_push[c][0], 1'b1};
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    evn_fifo_2lane #(
        .WIDTH($bits(rd_piece_t)),
        .DEPTH(PIECE_DEPTH)
    ) u_pieces (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (piece_push[c]),
        .i_push_data(piece_in[c]),
        .i_pop      ({1'b0, piece_pop[c]}),
        .o_valid    (piece_valid[c]),
        .o_pop_data (piece_head[c]),
        .o_count    (piece_count[c])
    );

    assign piece_pop[c] = piece_valid[c][0] && (rd_credit_r[c] != '0);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_valid_r[c]  <= 1'b0;
        rd_credit_r[c] <= RQ_CREDIT_W'(RQ_DEPTH);
      end else begin
        rd_valid_r[c] <= piece_pop[c];
        rd_credit_r[c] <= rd_credit_r[c] - RQ_CREDIT_W'(piece_pop[c])
                        + RQ_CREDIT_W'(i_rd_credit[c]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (piece_pop[c]) begin
        rd_r[c] <= piece_head[c][0];
      end
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd       = rd_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_job_dim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && !i_job.desc_error |-> i_job.dim[4:0] == '0);
  a_tok_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tok_valid[1] |-> i_tok_valid[0]);
  a_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(occupancy_r) <= QUEUE_DEPTH && queue_count <= occupancy_r);
  a_ord_credit_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ord_credit_r) <= ORDER_DEPTH);
  a_ord_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ord_valid[1] |-> o_ord_valid[0]);
  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ord_free <= 3'd4);
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    a_line_credit_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(line_credit_r[c]) <= PART_LINES);
    a_rd_credit_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(rd_credit_r[c]) <= RQ_DEPTH);
    a_push_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) piece_pop[c] |-> rd_credit_r[c] != '0);
    a_line_free_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line_free[c] <= 3'd4);
    a_piece_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(piece_count[c]) <= PIECE_DEPTH);
    a_retired_not_ahead :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $signed(
        i_wr_enq_count[c] - wr_retired_r[c]
    ) >= 0);
  end
  a_depths_pow2 :
  assert property (@(posedge i_clk)
    ((PART_LINES & (PART_LINES - 1)) == 0) && (PART_W <= ROB_LINE_W));
`endif

endmodule
