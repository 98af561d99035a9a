// ============================================================================
// evn_pool_in.sv : release lanes into per-pipe row slots
// ============================================================================

module evn_pool_in
  import evn_pkg::*;
  import evn_pool_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  geom_t [JOB_SLOTS-1:0]                       i_geom,
    input  logic  [ROB_PORTS-1:0]                       i_rel_valid,
    input  rel_t  [ROB_PORTS-1:0]                       i_rel,
    output logic                                        o_rel_ready,
    output logic                                        o_pair_valid,
    output pair_t                                       o_pair,
    input  logic                                        i_pair_pop,
    output row_t  [    PIPES-1:0]                       o_row,
    input  logic  [    PIPES-1:0]                       i_row_pop,
    input  logic  [    PIPES-1:0][1:0][ SLOT_IDX_W-1:0] i_slot_raddr,
    output logic  [    PIPES-1:0][1:0][SLOT_DATA_W-1:0] o_slot_rdata,
    input  logic  [    PIPES-1:0][1:0]                  i_slot_free
);

  localparam int LANES = ROB_PORTS;
  localparam int PAIR_DEPTH = 16;
  localparam int PAIR_CNT_W = $clog2(PAIR_DEPTH + 1);
  localparam int ROW_CNT_W = $clog2(SLOTS + 1);
  localparam int IDX_W = 4;
  localparam int LO_W = SLOT_DATA_W - HEADER_W;

  // ==========================================================================
  // Lane walk
  // ==========================================================================
  // Lanes are taken in order. Line k of a row fills nibble bytes 32k-4 to
  // 32k+27, so it writes the head of slot k and the last word of slot k-1.
  logic  [     IDX_W-1:0]                 line_idx_r;
  logic                                   parity_r;
  logic                                   pair_open_r;
  logic                                   drop_r;
  logic                                   cur_pipe_r;
  logic  [SLOT_IDX_W-1:0]                 cur_start_r;
  logic  [    FP16_W-1:0]                 cur_scale_r;
  logic  [    FP16_W-1:0]                 cur_bias_r;
  logic  [     PIPES-1:0][SLOT_IDX_W-1:0] tail_r;
  logic  [     PIPES-1:0][ ROW_CNT_W-1:0] used_r;
  logic                                   ready_r;

  logic  [     IDX_W-1:0]                 line_idx_nxt;
  logic                                   parity_nxt;
  logic                                   pair_open_nxt;
  logic                                   drop_nxt;
  logic                                   cur_pipe_nxt;
  logic  [SLOT_IDX_W-1:0]                 cur_start_nxt;
  logic  [    FP16_W-1:0]                 cur_scale_nxt;
  logic  [    FP16_W-1:0]                 cur_bias_nxt;
  logic  [     PIPES-1:0][SLOT_IDX_W-1:0] tail_nxt;
  logic  [     PIPES-1:0][ ROW_CNT_W-1:0] alloc;

  logic  [     LANES-1:0]                 lane_pipe;
  logic  [     LANES-1:0]                 lo_en;
  logic  [     LANES-1:0][SLOT_IDX_W-1:0] lo_slot;
  logic  [     LANES-1:0]                 hi_en;
  logic  [     LANES-1:0][SLOT_IDX_W-1:0] hi_slot;
  logic  [     PIPES-1:0][     LANES-1:0] row_push;
  row_t  [     LANES-1:0]                 row_data;
  logic  [     LANES-1:0]                 pair_push;
  pair_t [     LANES-1:0]                 pair_data;

  always_comb begin
    line_idx_nxt  = line_idx_r;
    parity_nxt    = parity_r;
    pair_open_nxt = pair_open_r;
    drop_nxt      = drop_r;
    cur_pipe_nxt  = cur_pipe_r;
    cur_start_nxt = cur_start_r;
    cur_scale_nxt = cur_scale_r;
    cur_bias_nxt  = cur_bias_r;
    tail_nxt      = tail_r;
    alloc         = '0;
    lane_pipe     = '0;
    lo_en         = '0;
    lo_slot       = '0;
    hi_en         = '0;
    hi_slot       = '0;
    row_push      = '0;
    row_data      = '0;
    pair_push     = '0;
    pair_data     = '0;

    for (int j = 0; j < LANES; j++) begin
      // bag_last closes a bag, so bag_first and the sequence number are unused
      /* verilator lint_off UNUSEDSIGNAL */
      rel_t  rel;
      /* verilator lint_on UNUSEDSIGNAL */
      geom_t geom;
      rel  = i_rel[j];
      geom = i_geom[rel.slot];

      if (i_rel_valid[j] && ready_r) begin
        drop_nxt = drop_nxt || rel.bag_drop;

        if (rel.has_line) begin
          if (rel.row_first) begin
            line_idx_nxt  = '0;
            cur_pipe_nxt  = parity_nxt;
            cur_start_nxt = tail_nxt[parity_nxt];
          end
          if (line_idx_nxt == '0) begin
            cur_scale_nxt = rel.data[FP16_W-1:0];
            cur_bias_nxt  = rel.data[2*FP16_W-1:FP16_W];
          end

          lane_pipe[j] = cur_pipe_nxt;
          if ((SLOT_IDX_W + 1)'(line_idx_nxt) < geom.slots) begin
            lo_en[j]               = 1'b1;
            lo_slot[j]             = cur_start_nxt + SLOT_IDX_W'(line_idx_nxt);
            tail_nxt[cur_pipe_nxt] = tail_nxt[cur_pipe_nxt] + SLOT_IDX_W'(1);
            alloc[cur_pipe_nxt]    = alloc[cur_pipe_nxt] + ROW_CNT_W'(1);
          end
          if (line_idx_nxt != '0 && (SLOT_IDX_W + 1)'(line_idx_nxt - IDX_W'(1)) < geom.slots) begin
            hi_en[j]   = 1'b1;
            hi_slot[j] = cur_start_nxt + SLOT_IDX_W'(line_idx_nxt - IDX_W'(1));
          end

          if (rel.row_last) begin
            row_push[cur_pipe_nxt][j] = 1'b1;
            row_data[j].start         = cur_start_nxt;
            row_data[j].slots         = geom.slots;
            row_data[j].scale         = cur_scale_nxt;
            row_data[j].bias          = cur_bias_nxt;
            row_data[j].weight        = rel.weight;
            if (cur_pipe_nxt || rel.bag_last || rel.job_last) begin
              pair_push[j]          = 1'b1;
              pair_data[j].rows     = {cur_pipe_nxt, 1'b1};
              pair_data[j].bag_last = rel.bag_last;
              pair_data[j].bag_drop = drop_nxt;
              pair_data[j].job_last = rel.job_last;
              pair_data[j].slot     = rel.slot;
              pair_data[j].geom     = geom;
              pair_open_nxt         = 1'b0;
            end else begin
              pair_open_nxt = 1'b1;
            end
            parity_nxt = !rel.bag_last && !cur_pipe_nxt;
          end
          line_idx_nxt = line_idx_nxt + IDX_W'(1);

        end else if (rel.bag_last || rel.job_last) begin
          pair_push[j]          = 1'b1;
          pair_data[j].rows     = {1'b0, pair_open_nxt};
          pair_data[j].bag_last = rel.bag_last;
          pair_data[j].bag_drop = drop_nxt;
          pair_data[j].job_last = rel.job_last;
          pair_data[j].slot     = rel.slot;
          pair_data[j].geom     = geom;
          pair_open_nxt         = 1'b0;
          if (rel.bag_last) begin
            parity_nxt = 1'b0;
          end
        end

        if (rel.bag_last && (rel.row_last || !rel.has_line)) begin
          drop_nxt = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Walk state
  // ==========================================================================
  logic [PAIR_CNT_W-1:0]                pair_count;
  logic [     PIPES-1:0][ROW_CNT_W-1:0] used_nxt;
  logic [PAIR_CNT_W+1:0]                pair_count_nxt;
  logic                                 ready_nxt_w;

  always_comb begin
    logic room;
    pair_count_nxt = (PAIR_CNT_W + 2)'(pair_count) - (PAIR_CNT_W + 2)'(i_pair_pop);
    for (int j = 0; j < LANES; j++) begin
      pair_count_nxt = pair_count_nxt + (PAIR_CNT_W + 2)'(pair_push[j]);
    end
    room = (pair_count_nxt + (PAIR_CNT_W + 2)'(LANES) <= (PAIR_CNT_W + 2)'(PAIR_DEPTH));
    for (int p = 0; p < PIPES; p++) begin
      used_nxt[p] = used_r[p] + alloc[p] - ROW_CNT_W'(i_slot_free[p]);
      room        = room && (used_nxt[p] + ROW_CNT_W'(LANES) <= ROW_CNT_W'(SLOTS));
    end
    ready_nxt_w = room;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_idx_r  <= '0;
      parity_r    <= 1'b0;
      pair_open_r <= 1'b0;
      drop_r      <= 1'b0;
      cur_pipe_r  <= 1'b0;
      cur_start_r <= '0;
      cur_scale_r <= '0;
      cur_bias_r  <= '0;
      tail_r      <= '0;
      used_r      <= '0;
      ready_r     <= 1'b0;
    end else begin
      line_idx_r  <= line_idx_nxt;
      parity_r    <= parity_nxt;
      pair_open_r <= pair_open_nxt;
      drop_r      <= drop_nxt;
      cur_pipe_r  <= cur_pipe_nxt;
      cur_start_r <= cur_start_nxt;
      cur_scale_r <= cur_scale_nxt;
      cur_bias_r  <= cur_bias_nxt;
      tail_r      <= tail_nxt;
      used_r      <= used_nxt;
      ready_r     <= ready_nxt_w;
    end
  end

  assign o_rel_ready = ready_r;

  // ==========================================================================
  // Row slots
  // ==========================================================================
  logic [PIPES-1:0][ROW_CNT_W-1:0] row_count;
  logic [PIPES-1:0]                row_empty;

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    logic [SLOTS-1:0][SLOT_DATA_W-1:0] slot_r;

    always_ff @(posedge i_clk) begin
      for (int e = 0; e < SLOTS; e++) begin
        for (int j = 0; j < LANES; j++) begin
          if (lo_en[j] && lane_pipe[j] == 1'(p) && lo_slot[j] == SLOT_IDX_W'(e)) begin
            slot_r[e][LO_W-1:0] <= i_rel[j].data[SLOT_DATA_W-1:HEADER_W];
          end
          if (hi_en[j] && lane_pipe[j] == 1'(p) && hi_slot[j] == SLOT_IDX_W'(e)) begin
            slot_r[e][SLOT_DATA_W-1:LO_W] <= i_rel[j].data[HEADER_W-1:0];
          end
        end
      end
    end

    for (genvar r = 0; r < 2; r++) begin : g_read
      assign o_slot_rdata[p][r] = slot_r[i_slot_raddr[p][r]];
    end

    // rows never outnumber the slots they hold, so the row queue cannot fill
    evn_pool_queue #(
        .WIDTH($bits(row_t)),
        .DEPTH(SLOTS),
        .PUSH (LANES)
    ) u_rows (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_push     (row_push[p]),
        .i_push_data(row_data),
        .i_pop      (i_row_pop[p]),
        .o_head     (o_row[p]),
        .o_empty    (row_empty[p]),
        .o_count    (row_count[p])
    );
  end

  // ==========================================================================
  // Pair records
  // ==========================================================================
  logic pair_empty;

  evn_pool_queue #(
      .WIDTH($bits(pair_t)),
      .DEPTH(PAIR_DEPTH),
      .PUSH (LANES)
  ) u_pairs (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (pair_push),
      .i_push_data(pair_data),
      .i_pop      (i_pair_pop),
      .o_head     (o_pair),
      .o_empty    (pair_empty),
      .o_count    (pair_count)
  );

  assign o_pair_valid = !pair_empty;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_rel_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_rel_valid + 1'b1) & i_rel_valid) == '0);
  a_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|i_rel_valid) && !o_rel_ready |=> $stable(
      i_rel_valid
  ) && $stable(
      i_rel
  ));
  for (genvar p = 0; p < PIPES; p++) begin : g_slot_check
    a_slot_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r[p] <= ROW_CNT_W'(SLOTS));
    a_row_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) row_count[p] <= used_r[p]);
    a_row_pop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_row_pop[p] |-> !row_empty[p]);
    a_slot_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ROW_CNT_W'(i_slot_free[p]) <= used_r[p]);
  end
  a_row_lines :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) line_idx_r <= IDX_W'(MAX_REC_BURSTS));
`endif

endmodule
