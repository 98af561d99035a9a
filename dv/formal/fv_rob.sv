// ============================================================================
// fv_rob.sv : formal harness for the reorder buffer
// ============================================================================

module fv_rob
  import evn_pkg::*;
#(
    parameter int ROB_LINES     = 8,
    parameter int ORDER_CREDITS = 8,
    parameter int CHECK_W       = 8,
    parameter int TAG_W         = 5,
    parameter int STALL_BOUND   = 8,
    parameter bit STEADY        = 1'b0,
    parameter int TOKENS        = 32
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic    [1:0] i_ord_valid,
    input order_t  [1:0] i_ord,
    input logic    [0:0] i_wr_valid,
    input rob_wr_t [0:0] i_wr,
    input logic          i_rel_ready,
    input logic    [4:0] i_track_tag
);

  localparam int NUM_CHANNELS = 1;
  localparam int PART_W = $clog2(ROB_LINES);
  localparam int CREDIT_W = PART_W + 1;
  localparam int ORD_CNT_W = $clog2(ORDER_CREDITS + 1);
  localparam int ORDER_STORE = (ORDER_CREDITS < 8) ? 8 : ORDER_CREDITS;
  localparam int DATA_DEPTH = 16;
  localparam int DATA_W = $clog2(DATA_DEPTH);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic    [             2:0]      ord_free;
  logic    [NUM_CHANNELS-1:0][2:0] line_free;
  logic    [   ROB_PORTS-1:0]      rel_valid;
  rel_t    [   ROB_PORTS-1:0]      rel;
  order_t  [             1:0]      ord;
  rob_wr_t [             0:0]      wr;

  evn_rob #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .ROB_LINES    (ROB_LINES),
      .ORDER_ENTRIES(ORDER_STORE)
  ) u_rob (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ord_valid(i_ord_valid),
      .i_ord      (ord),
      .o_ord_free (ord_free),
      .o_line_free(line_free),
      .i_wr_valid (i_wr_valid),
      .i_wr       (wr),
      .o_rel_valid(rel_valid),
      .o_rel      (rel),
      .i_rel_ready(i_rel_ready)
  );

`ifndef FV_TRACK
  fv_rob_sva #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ROB_LINES   (ROB_LINES),
      .TOKENS      (TOKENS),
      .CHECK_W     (CHECK_W),
      .TAG_W       (TAG_W),
      .DATA_DEPTH  (DATA_DEPTH),
      .STALL_BOUND (STALL_BOUND)
  ) u_check (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ord_valid(i_ord_valid),
      .i_ord      (ord),
      .o_ord_free (ord_free),
      .o_line_free(line_free),
      .i_wr_valid (i_wr_valid),
      .i_wr       (wr),
      .o_rel_valid(rel_valid),
      .o_rel      (rel),
      .i_rel_ready(i_rel_ready)
  );
`endif

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

  // ==========================================================================
  // Address-map model
  // ==========================================================================
  // Lines are allocated in order, modulo the partition, and each reserved
  // line gets the next stream position. The pass-through fields of a token
  // are taken from its sequence number, so a field from the wrong token shows. A return writes the position of
  // its line as data, so a line read from the wrong place or twice shows.
  logic   [   PART_W-1:0]              alloc_r;
  logic   [   PART_W-1:0]              free_ptr_r;
  logic   [ CREDIT_W-1:0]              lines_out_r;
  logic   [ORD_CNT_W-1:0]              ord_out_r;
  logic   [    SEQ_W-1:0]              seq_r;
  logic   [  CHECK_W-1:0]              pos_r;
  logic   [ROB_LINES-1:0][CHECK_W-1:0] line_pos_r;
  logic   [ROB_LINES-1:0]              reserved_r;
  logic   [ROB_LINES-1:0]              written_r;
  logic   [          1:0]              push_count;
  order_t [          1:0]              push_ord;
  logic   [          1:0][ NBURST_W:0] need;
  logic   [ NBURST_W+1:0]              need_total;
  logic   [ROB_LINES-1:0]              reserve_now;
  logic   [ROB_LINES-1:0]              free_now;
  logic   [ROB_LINES-1:0][CHECK_W-1:0] pos_now;

  always_comb begin
    push_count  = 2'(i_ord_valid[0]) + 2'(i_ord_valid[1]);
    push_ord[0] = i_ord_valid[0] ? ord[0] : ord[1];
    push_ord[1] = ord[1];
    for (int p = 0; p < 2; p++) begin
      need[p] = '0;
      if (p < 32'(push_count) && push_ord[p].pieces != 2'd0) begin
        need[p] = (NBURST_W + 1)'(push_ord[p].count0);
        if (push_ord[p].pieces == 2'd2) begin
          need[p] = need[p] + (NBURST_W + 1)'(push_ord[p].count1);
        end
      end
    end
    need_total = (NBURST_W + 2)'(need[0]) + (NBURST_W + 2)'(need[1]);
  end

  // Order entries are built here from the free shape fields (pieces and
  // burst counts), so that the fields the proof fixes drop out of the model.
  always_comb begin
    logic [ SEQ_W-1:0] seq;
    logic [PART_W-1:0] line;
    seq  = seq_r;
    line = alloc_r;
    for (int p = 0; p < 2; p++) begin
      ord[p]           = '0;
      ord[p].pieces    = i_ord[p].pieces;
      ord[p].count0    = i_ord[p].count0;
      ord[p].count1    = i_ord[p].count1;
      ord[p].seq       = seq;
      ord[p].weight    = seq;
      ord[p].bag_first = seq[0];
      ord[p].bag_last  = seq[1];
      ord[p].bag_drop  = seq[2];
      ord[p].job_last  = seq[3];
      ord[p].slot      = seq[5:4];
      ord[p].line0     = ROB_LINE_W'(line);
      ord[p].line1     = ROB_LINE_W'(line + PART_W'(i_ord[p].count0));
      if (i_ord_valid[p]) begin
        seq = seq + 1'b1;
        if (i_ord[p].pieces != 2'd0) begin
          line = line + PART_W'(i_ord[p].count0);
          if (i_ord[p].pieces == 2'd2) begin
            line = line + PART_W'(i_ord[p].count1);
          end
        end
      end
    end
  end

  // token shape and reservation
  always_comb begin
    // a steady consumer and one order entry per cycle, for deeper runs
    if (STEADY) begin
      assume (i_rel_ready);
      assume (!i_ord_valid[1]);
    end
    if (!i_rst_n) begin
      assume (i_ord_valid == '0);
      assume (i_wr_valid == '0);
    end
    assume (32'(ord_out_r) + 32'(push_count) <= ORDER_CREDITS);
    assume (32'(lines_out_r) + 32'(need_total) <= ROB_LINES);
    for (int p = 0; p < 2; p++) begin
      if (i_ord_valid[p]) begin
        assume (ord[p].pieces != 2'd3);
        if (ord[p].pieces != 2'd0) begin
          assume (ord[p].count0 != '0);
        end
        if (ord[p].pieces == 2'd2) begin
          assume (ord[p].count1 != '0);
        end
      end
    end
  end

  always_comb begin
    reserve_now = '0;
    pos_now     = line_pos_r;
    for (int k = 0; k < ROB_LINES; k++) begin
      if (k < 32'(need_total)) begin
        reserve_now[alloc_r+PART_W'(k)] = 1'b1;
        pos_now[alloc_r+PART_W'(k)]     = pos_r + CHECK_W'(k);
      end
    end
    free_now = '0;
    for (int k = 0; k < ROB_PORTS; k++) begin
      if (k < 32'(line_free[0])) begin
        free_now[free_ptr_r+PART_W'(k)] = 1'b1;
      end
    end
  end

  // returns land on reserved, unwritten lines and carry their position
  always_comb begin
    wr[0]      = '0;
    wr[0].line = ROB_LINE_W'(i_wr[0].line[PART_W-1:0]);
    wr[0].data = LINE_W'(line_pos_r[i_wr[0].line[PART_W-1:0]]);
    if (i_wr_valid[0]) begin
      assume (reserved_r[PART_W'(wr[0].line)]);
      assume (!written_r[PART_W'(wr[0].line)]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r     <= '0;
      free_ptr_r  <= '0;
      lines_out_r <= '0;
      ord_out_r   <= '0;
      seq_r       <= '0;
      pos_r       <= '0;
      reserved_r  <= '0;
      written_r   <= '0;
    end else begin
      alloc_r     <= alloc_r + PART_W'(need_total);
      free_ptr_r  <= free_ptr_r + PART_W'(line_free[0]);
      lines_out_r <= lines_out_r + CREDIT_W'(need_total) - CREDIT_W'(line_free[0]);
      ord_out_r   <= ord_out_r + ORD_CNT_W'(push_count) - ORD_CNT_W'(ord_free);
      seq_r       <= seq_r + SEQ_W'(push_count);
      pos_r       <= pos_r + CHECK_W'(need_total);
      reserved_r  <= (reserved_r & ~free_now) | reserve_now;
      written_r   <= (written_r & ~free_now) | (ROB_LINES'(i_wr_valid[0]) << PART_W'(wr[0].line));
    end
  end

  always_ff @(posedge i_clk) begin
    line_pos_r <= pos_now;
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // These tie the unit's pipeline to the checker's shadow, so that the
  // induction step starts only from states that reset can reach. Each stage
  // holds a run of the token stream: the output FIFO, the read stage, the
  // lane queue, then the planner's head token at its cursor, the window, the
  // order reads in flight and the order store.
`ifdef FV_INVARIANTS
  localparam int LANES = ROB_PORTS;
  localparam int TOK_W = $clog2(TOKENS);
  localparam int LANE_COUNT_W = NBURST_W + 1;
  localparam int LIVE_MAX = 12 + ORDER_CREDITS;
  localparam int POS_W = 8;
  localparam int OUT_DEPTH = 3;
  localparam int LQ_DEPTH = 8;
  localparam int ORD_PTR_W = $clog2(ORDER_STORE) + 1;

  typedef struct packed {
    logic [1:0]              pieces;
    logic [CH_W-1:0]         ch0;
    logic [PART_W-1:0]       line0;
    logic [NBURST_W-1:0]     count0;
    logic [CH_W-1:0]         ch1;
    logic [PART_W-1:0]       line1;
    logic [LANE_COUNT_W-1:0] lanes;
    logic [FP16_W-1:0]       weight;
    logic                    bag_first;
    logic                    bag_last;
    logic                    bag_drop;
    logic                    job_last;
    logic [SLOT_W-1:0]       slot;
    logic [SEQ_W-1:0]        seq;
  } token_t;

  typedef struct packed {
    logic [FP16_W-1:0] weight;
    logic              bag_first;
    logic              bag_last;
    logic              bag_drop;
    logic              job_last;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
  } meta_t;

  typedef struct packed {
    logic              has_line;
    logic [CH_W-1:0]   ch;
    logic [PART_W-1:0] line;
    logic              row_first;
    logic              row_last;
    meta_t             meta;
  } lane_t;

  typedef struct packed {
    order_t                  ord;
    logic [LANE_COUNT_W-1:0] lanes;
  } window_t;

  typedef struct packed {
    logic [LANES-1:0] valid;
    rel_t [LANES-1:0] rel;
  } group_t;

  function automatic logic [LANE_COUNT_W-1:0] order_lanes(input order_t entry);
    logic [LANE_COUNT_W-1:0] total;
    total = LANE_COUNT_W'(entry.count0);
    if (entry.pieces == 2'd2) begin
      total = total + LANE_COUNT_W'(entry.count1);
    end
    if (entry.pieces == 2'd0 || total == '0) begin
      total = LANE_COUNT_W'(1);
    end
    return total;
  endfunction

  function automatic logic [LANE_COUNT_W-1:0] token_lines(input token_t token);
    return (token.pieces == 2'd0) ? '0 : token.lanes;
  endfunction

  function automatic logic order_match(input order_t entry, input token_t token);
    return entry.pieces == token.pieces && entry.ch0 == token.ch0
        && PART_W'(entry.line0) == token.line0 && entry.count0 == token.count0
        && entry.ch1 == token.ch1 && PART_W'(entry.line1) == token.line1
        && entry.weight == token.weight && entry.bag_first == token.bag_first
        && entry.bag_last == token.bag_last && entry.bag_drop == token.bag_drop
        && entry.job_last == token.job_last && entry.slot == token.slot
        && entry.seq == token.seq;
  endfunction

  function automatic lane_t make_lane(input token_t token, input logic [LANE_COUNT_W-1:0] index);
    lane_t lane;
    lane.has_line       = (token.pieces != 2'd0);
    lane.row_first      = (index == '0);
    lane.row_last       = (index == token.lanes - LANE_COUNT_W'(1));
    lane.meta.weight    = token.weight;
    lane.meta.bag_first = token.bag_first;
    lane.meta.bag_last  = token.bag_last;
    lane.meta.bag_drop  = token.bag_drop;
    lane.meta.job_last  = token.job_last;
    lane.meta.slot      = token.slot;
    lane.meta.seq       = token.seq;
    if (index < LANE_COUNT_W'(token.count0)) begin
      lane.ch   = token.ch0;
      lane.line = token.line0 + PART_W'(index);
    end else begin
      lane.ch   = token.ch1;
      lane.line = token.line1 + PART_W'(index - LANE_COUNT_W'(token.count0));
    end
    return lane;
  endfunction

  function automatic logic rel_match(input rel_t rel, input lane_t lane);
    return rel.has_line == lane.has_line && rel.row_first == lane.row_first
        && rel.row_last == lane.row_last && rel.weight == lane.meta.weight
        && rel.bag_first == lane.meta.bag_first && rel.bag_last == lane.meta.bag_last
        && rel.bag_drop == lane.meta.bag_drop && rel.job_last == lane.meta.job_last
        && rel.slot == lane.meta.slot && rel.seq == lane.meta.seq;
  endfunction

  function automatic logic [1:0] out_slot(input logic [1:0] base, input int offset);
    logic [2:0] slot;
    slot = 3'(base) + 3'(offset);
    return (slot >= 3'(OUT_DEPTH)) ? 2'(slot - 3'(OUT_DEPTH)) : 2'(slot);
  endfunction

  function automatic logic prefix_mask(input logic [LANES-1:0] mask);
    return ((mask + 1'b1) & mask) == '0;
  endfunction

  // shadow and unit state
  token_t [      TOKENS-1:0]                                          tok_mem;
  logic   [         TOK_W:0]                                          tok_wr;
  logic   [         TOK_W:0]                                          tok_rd;
  logic   [LANE_COUNT_W-1:0]                                          lane_index;
  logic   [   ROB_LINES-1:0]                                          check_reserved;
  logic   [   ROB_LINES-1:0]                                          check_written;
  logic   [   ROB_LINES-1:0][        CHECK_W-1:0]                     check_data;
  logic   [      PART_W-1:0]                                          check_free;
  logic   [   ROB_LINES-1:0]                                          line_valid;
  logic   [   OUT_DEPTH-1:0][ $bits(group_t)-1:0]                     out_mem;
  logic   [             1:0]                                          out_count;
  logic   [             1:0]                                          out_rd;
  logic   [             1:0]                                          out_wr;
  lane_t  [       LANES-1:0]                                          read_lane;
  logic   [    LQ_DEPTH-1:0][  $bits(lane_t)-1:0]                     lq_mem;
  logic   [             2:0]                                          lq_head;
  logic   [             2:0]                                          lq_tail;
  logic   [             3:0]                                          lq_count;
  logic   [    LQ_DEPTH-1:0]                                          lq_occupied;
  logic   [             7:0][$bits(window_t)-1:0]                     win_mem;
  logic   [             2:0]                                          win_head;
  logic   [             2:0]                                          win_tail;
  logic   [             3:0]                                          win_count;
  logic   [   ORD_PTR_W-1:0]                                          ord_wr;
  logic   [   ORD_PTR_W-1:0]                                          ord_rd;
  logic   [             2:0]                                          inflight;
  logic   [             1:0]                                          rot;
  logic   [             3:0][                1:0][$bits(order_t)-1:0] ord_mem;
  logic   [             3:0][ $bits(order_t)-1:0]                     ord_rdata;
  logic   [             3:0][                1:0][       CHECK_W-1:0] line_mem;
  logic   [             3:0][        CHECK_W-1:0]                     line_rdata;

  assign tok_mem        = u_check.token_mem_r;
  assign tok_wr         = u_check.token_wr_r;
  assign tok_rd         = u_check.token_rd_r;
  assign lane_index     = u_check.lane_index_r;
  assign check_reserved = u_check.reserved_r[0];
  assign check_written  = u_check.written_r[0];
  assign check_data     = u_check.line_data_r[0];
  assign check_free     = u_check.free_ptr_r[0];
  assign line_valid     = u_rob.line_valid_r[0];
  assign out_count      = u_rob.u_out.count_r;
  assign out_rd         = u_rob.u_out.g_flops.rd_ptr_r;
  assign out_wr         = u_rob.u_out.g_flops.wr_ptr_r;
  assign read_lane      = u_rob.read_lane_r;
  assign lq_mem         = u_rob.u_lanes.mem_r;
  assign lq_head        = u_rob.u_lanes.head_r;
  assign lq_tail        = u_rob.u_lanes.tail_r;
  assign lq_count       = u_rob.u_lanes.count_r;
  assign lq_occupied    = u_rob.u_lanes.occupied_r;
  assign win_mem        = u_rob.u_window.mem_r;
  assign win_head       = u_rob.u_window.head_r;
  assign win_tail       = u_rob.u_window.tail_r;
  assign win_count      = u_rob.u_window.count_r;
  assign ord_wr         = u_rob.ord_wr_ptr_r;
  assign ord_rd         = u_rob.ord_rd_ptr_r;
  assign inflight       = u_rob.ord_inflight_r;
  assign rot            = u_rob.ord_rd_rot_r;

  for (genvar i = 0; i < OUT_DEPTH; i++) begin : g_out_mem
    assign out_mem[i] = u_rob.u_out.g_flops.mem_r[i];
  end

  for (genvar b = 0; b < 4; b++) begin : g_bank_mem
    assign ord_mem[b][0]  = u_rob.g_ord_bank[b].u_ram.g_flops.mem_r[0];
    assign ord_mem[b][1]  = u_rob.g_ord_bank[b].u_ram.g_flops.mem_r[1];
    assign ord_rdata[b]   = u_rob.g_ord_bank[b].u_ram.g_flops.rdata_r;
    assign line_mem[b][0] = u_rob.g_part[0].g_bank[b].u_ram.g_flops.mem_r[0][CHECK_W-1:0];
    assign line_mem[b][1] = u_rob.g_part[0].g_bank[b].u_ram.g_flops.mem_r[1][CHECK_W-1:0];
    assign line_rdata[b]  = u_rob.g_part[0].g_bank[b].u_ram.g_flops.rdata_r[CHECK_W-1:0];
  end

  // Ghost stream positions. Every token records the stream position of its
  // first lane and the count of lines allocated before it, so a stage lane is
  // placed by its own sequence number and no position moves on release.
  logic [TOKENS-1:0][POS_W-1:0] start_r;
  logic [TOKENS-1:0][POS_W-1:0] first_line_r;
  logic [ POS_W-1:0]            lane_total_r;
  logic [ POS_W-1:0]            line_total_r;
  logic [       1:0][POS_W-1:0] push_lanes;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      push_lanes[p] = POS_W'(order_lanes(push_ord[p]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_total_r <= '0;
      line_total_r <= '0;
    end else begin
      lane_total_r <= lane_total_r + ((push_count != '0) ? push_lanes[0] : '0)
                    + ((push_count == 2'd2) ? push_lanes[1] : '0);
      line_total_r <= line_total_r + POS_W'(need_total);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_count != '0) begin
      start_r[TOK_W'(seq_r)]      <= lane_total_r;
      first_line_r[TOK_W'(seq_r)] <= line_total_r;
    end
    if (push_count == 2'd2) begin
      start_r[TOK_W'(seq_r+1'b1)]      <= lane_total_r + push_lanes[0];
      first_line_r[TOK_W'(seq_r+1'b1)] <= line_total_r + POS_W'(need[0]);
    end
  end

  // a token slot is live from its push to its last lane's release
  logic [TOKENS-1:0] slot_live;
  logic [   TOK_W:0] live;

  always_comb begin
    live = tok_wr - tok_rd;
    for (int t = 0; t < TOKENS; t++) begin
      slot_live[t] = (TOK_W'(TOK_W'(t) - TOK_W'(tok_rd)) < live) && (live != '0);
    end
  end

  function automatic logic lane_placed(input logic [SEQ_W-1:0] seq, input logic [POS_W-1:0] pos);
    logic [TOK_W-1:0] slot;
    slot = TOK_W'(seq);
    return slot_live[slot] && ((TOK_W + 1)'(seq) - tok_rd) < live
        && (pos - start_r[slot]) < POS_W'(tok_mem[slot].lanes);
  endfunction

  function automatic lane_t lane_at(input logic [SEQ_W-1:0] seq, input logic [POS_W-1:0] pos);
    logic [TOK_W-1:0] slot;
    slot = TOK_W'(seq);
    return make_lane(tok_mem[slot], LANE_COUNT_W'(pos - start_r[slot]));
  endfunction

  // stage sizes and the planner's head token
  logic [      4:0] fifo_lanes;
  logic [      4:0] read_lanes;
  logic [      4:0] flight_lanes;
  logic [  TOK_W:0] tok_head;
  logic [  TOK_W:0] tok_first_read;
  logic [POS_W-1:0] pos_release;
  logic [POS_W-1:0] pos_read;
  logic [      3:0] ord_stored;

  always_comb begin
    lane_t lq_first;
    lq_first   = lq_mem[lq_head];
    fifo_lanes = '0;
    for (int i = 0; i < OUT_DEPTH; i++) begin
      group_t group;
      group = out_mem[out_slot(out_rd, i)];
      if (i < 32'(out_count)) begin
        fifo_lanes = fifo_lanes + 5'($countones(group.valid));
      end
    end
    read_lanes = u_rob.read_valid_r ? 5'($countones(u_rob.read_mask_r)) : '0;
    flight_lanes = fifo_lanes + read_lanes + 5'(lq_count);
    ord_stored = 4'(ord_wr - ord_rd);
    tok_head = tok_wr - (TOK_W + 1)'(ord_stored) - (TOK_W + 1)'(inflight) - (TOK_W + 1)'(win_count);
    pos_release = (live == '0) ? lane_total_r : start_r[TOK_W'(tok_rd)] + POS_W'(lane_index);
    pos_read = pos_release + POS_W'(fifo_lanes);
    if (u_rob.read_valid_r) begin
      tok_first_read = (TOK_W + 1)'(read_lane[0].meta.seq);
    end else if (lq_count != '0) begin
      tok_first_read = (TOK_W + 1)'(lq_first.meta.seq);
    end else begin
      tok_first_read = tok_head;
    end
  end

  // output FIFO
  logic fifo_ok;
  logic data_ok;

  always_comb begin
    logic [POS_W-1:0] pos;
    logic [ DATA_W:0] data_seen;
    fifo_ok = (out_count <= 2'd3) && (out_rd <= 2'd2) && (out_wr == out_slot(out_rd, 32'(out_count))
        ) && (32'(out_count) + 32'(u_rob.read_valid_r) <= OUT_DEPTH);
    data_ok = 1'b1;
    pos = pos_release;
    data_seen = '0;
    for (int i = 0; i < OUT_DEPTH; i++) begin
      group_t group;
      group = out_mem[out_slot(out_rd, i)];
      if (i < 32'(out_count)) begin
        if (!group.valid[0] || !prefix_mask(group.valid)) begin
          fifo_ok = 1'b0;
        end
        for (int j = 0; j < LANES; j++) begin
          if (group.valid[j]) begin
            if (!lane_placed(
                    group.rel[j].seq, pos
                ) || !rel_match(
                    group.rel[j], lane_at(group.rel[j].seq, pos)
                )) begin
              fifo_ok = 1'b0;
            end
            if (group.rel[j].has_line) begin
              if (group.rel[j].data[CHECK_W-1:0]
                  != u_check.data_mem_r[DATA_W'(u_check.data_rd_r[0] + data_seen)][0]) begin
                data_ok = 1'b0;
              end
              data_seen = data_seen + 1'b1;
            end
            pos = pos + 1'b1;
          end
        end
      end
    end
    if (u_check.data_wr_r[0] - u_check.data_rd_r[0] != data_seen) begin
      data_ok = 1'b0;
    end
  end

  // read stage
  logic read_ok;

  always_comb begin
    logic [2:0] lines;
    logic [2:0] lasts;
    read_ok = (u_rob.read_valid_r == u_rob.read_mask_r[0]) && prefix_mask(u_rob.read_mask_r);
    lines   = '0;
    lasts   = '0;
    for (int j = 0; j < LANES; j++) begin
      if (u_rob.read_mask_r[j]) begin
        if (!lane_placed(
                read_lane[j].meta.seq, pos_read + POS_W'(j)
            ) || read_lane[j] != lane_at(
                read_lane[j].meta.seq, pos_read + POS_W'(j)
            )) begin
          read_ok = 1'b0;
        end
        if (read_lane[j].has_line) begin
          lines = lines + 1'b1;
          if (line_rdata[read_lane[j].line[1:0]] != check_data[read_lane[j].line]
              || !check_written[read_lane[j].line]) begin
            read_ok = 1'b0;
          end
        end
        if (read_lane[j].row_last) begin
          lasts = lasts + 1'b1;
        end
      end
    end
    if (line_free[0] != lines || ord_free != lasts) begin
      read_ok = 1'b0;
    end
  end

  // lane queue
  logic lq_ok;

  always_comb begin
    logic [POS_W-1:0] pos;
    pos   = pos_read + POS_W'(read_lanes);
    lq_ok = (lq_count <= 4'd8) && (lq_tail == lq_head + 3'(lq_count));
    for (int k = 0; k < LQ_DEPTH; k++) begin
      lane_t entry;
      entry = lq_mem[3'(k)+lq_head];
      if (lq_occupied[3'(k)+lq_head] != (k < 32'(lq_count))) begin
        lq_ok = 1'b0;
      end
      if (k < 32'(lq_count)) begin
        if (!lane_placed(
                entry.meta.seq, pos + POS_W'(k)
            ) || entry != lane_at(
                entry.meta.seq, pos + POS_W'(k)
            ) || (entry.has_line && !check_reserved[entry.line])) begin
          lq_ok = 1'b0;
        end
      end
    end
  end

  // planner, window, order reads in flight and order store
  logic order_ok;

  always_comb begin
    token_t head;
    head = tok_mem[TOK_W'(tok_head)];
    order_ok = (win_count <= 4'd8) && (win_tail == win_head + 3'(win_count))
            && (32'(win_count) + 32'(inflight) <= 8) && (inflight <= 3'd4)
            && (32'(ord_stored) <= ORDER_CREDITS) && (ord_wr == ORD_PTR_W'(tok_wr))
            && (rot == 2'(ord_rd - ORD_PTR_W'(inflight)))
            && ((tok_head - tok_rd) <= live);
    if (tok_head == tok_wr) begin
      if (pos_release + POS_W'(flight_lanes) != lane_total_r) begin
        order_ok = 1'b0;
      end
    end else if (start_r[TOK_W'(tok_head)] + POS_W'(u_rob.cursor_r)
                 != pos_release + POS_W'(flight_lanes)) begin
      order_ok = 1'b0;
    end
    if (win_count == '0) begin
      if (u_rob.cursor_r != '0) begin
        order_ok = 1'b0;
      end
    end else if (u_rob.cursor_r >= head.lanes) begin
      order_ok = 1'b0;
    end
    for (int k = 0; k < 8; k++) begin
      window_t entry;
      token_t  token;
      entry = win_mem[3'(k)+win_head];
      token = tok_mem[TOK_W'(tok_head+(TOK_W+1)'(k))];
      if (k < 32'(win_count) && (!order_match(
              entry.ord, token
          ) || entry.lanes != token.lanes)) begin
        order_ok = 1'b0;
      end
    end
    for (int p = 0; p < 4; p++) begin
      order_t entry;
      token_t token;
      entry = ord_rdata[2'(p)+rot];
      token = tok_mem[TOK_W'(tok_head+(TOK_W+1)'(win_count)+(TOK_W+1)'(p))];
      if (p < 32'(inflight) && (!order_match(
              entry, token
          ) || order_lanes(
              entry
          ) != token.lanes)) begin
        order_ok = 1'b0;
      end
    end
    for (int e = 0; e < ORDER_STORE; e++) begin
      logic   [ORD_PTR_W-1:0] ptr;
      order_t                 entry;
      token_t                 token;
      ptr   = ord_rd + ORD_PTR_W'(e);
      entry = ord_mem[ptr[1:0]][ptr[2]];
      token = tok_mem[TOK_W'(tok_head+(TOK_W+1)'(win_count)+(TOK_W+1)'(inflight)+(TOK_W+1)'(e))];
      if (e < 32'(ord_stored) && (!order_match(
              entry, token
          ) || order_lanes(
              entry
          ) != token.lanes)) begin
        order_ok = 1'b0;
      end
    end
  end

  // live tokens and credits
  logic token_ok;

  always_comb begin
    token_ok = (live <= (TOK_W + 1)'(LIVE_MAX))
            && (u_check.ord_out_r == (TOK_W + 1)'(tok_wr - tok_first_read))
            && ((tok_first_read - tok_rd) <= live)
            && (32'(ord_out_r) == 32'(u_check.ord_out_r))
            && (32'(u_check.ord_out_r) <= ORDER_CREDITS)
            && ((TOK_W + 1)'(seq_r) == tok_wr)
            && (alloc_r == PART_W'(line_total_r));
    if (live == '0) begin
      if (lane_index != '0) begin
        token_ok = 1'b0;
      end
    end else if (lane_index >= tok_mem[TOK_W'(tok_rd)].lanes) begin
      token_ok = 1'b0;
    end
    for (int t = 0; t < TOKENS; t++) begin
      token_t             token;
      logic   [TOK_W-1:0] next;
      token = tok_mem[t];
      next  = TOK_W'(t + 1);
      if (slot_live[t]) begin
        if (token.pieces == 2'd3 || token.ch0 != '0 || token.ch1 != '0
            || TOK_W'(token.seq) != TOK_W'(t) || ((TOK_W + 1)'(token.seq) - tok_rd) >= live
            || token.line1 != token.line0 + PART_W'(token.count0)
            || token.line0 != PART_W'(first_line_r[t])
            || (token.pieces == 2'd0 && token.lanes != LANE_COUNT_W'(1))
            || (token.pieces == 2'd1 && (token.count0 == '0
                || token.lanes != LANE_COUNT_W'(token.count0)))
            || (token.pieces == 2'd2 && (token.count0 == '0
                || token.lanes <= LANE_COUNT_W'(token.count0)))
            || token.lanes > LANE_COUNT_W'(ROB_LINES)) begin
          token_ok = 1'b0;
        end
        // the next slot holds the next token, or the totals if it is not live
        if (slot_live[next] && TOK_W'(next) != TOK_W'(tok_rd)) begin
          if (start_r[next] != start_r[t] + POS_W'(token.lanes)
              || first_line_r[next] != first_line_r[t] + POS_W'(token_lines(
                  token
              ))) begin
            token_ok = 1'b0;
          end
        end else if (lane_total_r != start_r[t] + POS_W'(token.lanes)
                     || line_total_r != first_line_r[t] + POS_W'(token_lines(
                token
            ))) begin
          token_ok = 1'b0;
        end
      end
    end
  end

  // lines
  logic             line_ok;
  logic [      7:0] line_check;
  logic [POS_W-1:0] next_line;

  always_comb begin
    token_t first;
    first = tok_mem[TOK_W'(tok_first_read)];
    if (tok_first_read == tok_wr) begin
      next_line = line_total_r;
    end else if (first.pieces == 2'd0) begin
      next_line = first_line_r[TOK_W'(tok_first_read)];
    end else begin
      next_line = first_line_r[TOK_W'(tok_first_read)] + pos_read - start_r[TOK_W'(tok_first_read)];
    end
    line_check[0] = (POS_W'(lines_out_r) == line_total_r - next_line);
    line_check[1] = (reserved_r == check_reserved) && (written_r == check_written);
    line_check[2] = (free_ptr_r == check_free) && (check_free == PART_W'(next_line));
    line_check[3] = (lines_out_r <= CREDIT_W'(ROB_LINES))
                 && (PART_W'(lines_out_r) == alloc_r - free_ptr_r)
                 && ((written_r & ~reserved_r) == '0);
    line_check[7:4] = '1;
    for (int l = 0; l < ROB_LINES; l++) begin
      logic [PART_W-1:0] offset;
      offset = PART_W'(l) - free_ptr_r;
      if (reserved_r[l] != (CREDIT_W'(offset) < lines_out_r)) begin
        line_check[4] = 1'b0;
      end
      if (line_valid[l] != (written_r[l] && !(3'(offset) < line_free[0]))) begin
        line_check[5] = 1'b0;
      end
      if (written_r[l] && line_mem[l%4][l/4] != check_data[l]) begin
        line_check[6] = 1'b0;
      end
    end
    line_ok = &line_check;
  end

  // A held token moves at least one stage nearer the port every cycle
  logic [2:0] front;
  logic       progress_ok;

  always_comb begin
    if (out_count != '0) begin
      front = 3'd0;
    end else if (u_rob.read_valid_r) begin
      front = 3'd1;
    end else if (lq_count != '0) begin
      front = 3'd2;
    end else if (win_count != '0) begin
      front = 3'd3;
    end else if (inflight != '0) begin
      front = 3'd4;
    end else begin
      front = 3'd5;
    end
    progress_ok = (tok_wr == tok_rd) || (32'(u_check.stall_r) + 32'(front) <= 5);
  end

  always_comb begin
    if (i_rst_n) begin
      ai_progress : assert (progress_ok);
      ai_fifo : assert (fifo_ok);
      ai_data : assert (data_ok);
      ai_read : assert (read_ok);
      ai_lanes : assert (lq_ok);
      ai_order : assert (order_ok);
      ai_tokens : assert (token_ok);
      ai_lines : assert (line_ok);
    end
  end
`endif

  // ==========================================================================
  // Tracked-token checker
  // ==========================================================================
  // Used in place of the full shadow by the property-directed run. Every
  // field of a token is derived from its sequence number and every line
  // carries its stream position, so the release stream is checked with
  // counters alone. The shape of one token, picked freely by the prover and
  // then held, is recorded to check its lane count and line flag, so every
  // token is covered.
`ifdef FV_TRACK
  localparam int TRACK_W = 5;
  localparam int INDEX_W = NBURST_W + 1;
  localparam int STALL_W = $clog2(STALL_BOUND + 1);

  logic [  TRACK_W-1:0] track_tag_r;
  logic                 track_line_r;
  logic [  INDEX_W-1:0] track_lanes_r;
  logic [    SEQ_W-1:0] rel_seq_r;
  logic [  INDEX_W-1:0] rel_index_r;
  logic [  CHECK_W-1:0] rel_pos_r;
  logic [    SEQ_W-1:0] rel_seq_nxt;
  logic [  INDEX_W-1:0] rel_index_nxt;
  logic [  CHECK_W-1:0] rel_pos_nxt;
  logic [ROB_PORTS-1:0] take;
  logic [ROB_PORTS-1:0] seq_bad;
  logic [ROB_PORTS-1:0] field_bad;
  logic [ROB_PORTS-1:0] shape_bad;
  logic [ROB_PORTS-1:0] data_bad;
  logic                 free_bad;
  logic                 ord_bad;
  logic                 held;
  logic [  STALL_W-1:0] stall_r;

  function automatic logic [INDEX_W-1:0] entry_lanes(input order_t entry);
    logic [INDEX_W-1:0] total;
    total = INDEX_W'(entry.count0);
    if (entry.pieces == 2'd2) begin
      total = total + INDEX_W'(entry.count1);
    end
    if (entry.pieces == 2'd0) begin
      total = INDEX_W'(1);
    end
    return total;
  endfunction

  always_ff @(posedge i_clk) begin
    track_tag_r <= i_track_tag;
  end

  always_comb begin
    if (started_r) begin
      assume (i_track_tag == track_tag_r);
    end
  end

  // tracked shape, recorded at its push
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      if (i_ord_valid[p] && ord[p].seq[TRACK_W-1:0] == track_tag_r) begin
        track_line_r  <= (ord[p].pieces != 2'd0);
        track_lanes_r <= entry_lanes(ord[p]);
      end
    end
  end

  // release stream walk
  always_comb begin
    logic [  SEQ_W-1:0] seq;
    logic [INDEX_W-1:0] index;
    logic [CHECK_W-1:0] pos;
    take          = i_rel_ready ? rel_valid : '0;
    seq           = rel_seq_r;
    index         = rel_index_r;
    pos           = rel_pos_r;
    rel_seq_nxt   = rel_seq_r;
    rel_index_nxt = rel_index_r;
    rel_pos_nxt   = rel_pos_r;
    seq_bad       = '0;
    field_bad     = '0;
    shape_bad     = '0;
    data_bad      = '0;
    for (int j = 0; j < ROB_PORTS; j++) begin
      if (rel_valid[j]) begin
        seq_bad[j] = (seq == seq_r) || (rel[j].seq[TRACK_W-1:0] != seq[TRACK_W-1:0])
                   || (rel[j].row_first != (index == '0));
        field_bad[j] = (rel[j].weight[TRACK_W-1:0] != rel[j].seq[TRACK_W-1:0])
                     || rel[j].bag_first != rel[j].seq[0] || rel[j].bag_last != rel[j].seq[1]
                     || rel[j].bag_drop != rel[j].seq[2] || rel[j].job_last != rel[j].seq[3]
                     || rel[j].slot != rel[j].seq[5:4];
        if (seq[TRACK_W-1:0] == track_tag_r) begin
          shape_bad[j] = (rel[j].has_line != track_line_r)
                       || (rel[j].row_last != (index == track_lanes_r - INDEX_W'(1)));
        end
        if (rel[j].has_line) begin
          data_bad[j] = (rel[j].data[CHECK_W-1:0] != pos);
          pos         = pos + 1'b1;
        end
        if (rel[j].row_last) begin
          seq   = seq + 1'b1;
          index = '0;
        end else begin
          index = index + 1'b1;
        end
        if (take[j]) begin
          rel_seq_nxt   = seq;
          rel_index_nxt = index;
          rel_pos_nxt   = pos;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_seq_r   <= '0;
      rel_index_r <= '0;
      rel_pos_r   <= '0;
    end else begin
      rel_seq_r   <= rel_seq_nxt;
      rel_index_r <= rel_index_nxt;
      rel_pos_r   <= rel_pos_nxt;
    end
  end

  // credits return only written lines and issued tokens
  always_comb begin
    free_bad = (line_free[0] > 3'(ROB_PORTS)) || (CREDIT_W'(line_free[0]) > lines_out_r);
    for (int k = 0; k < ROB_PORTS; k++) begin
      if (k < 32'(line_free[0]) && !written_r[free_ptr_r+PART_W'(k)]) begin
        free_bad = 1'b1;
      end
    end
    ord_bad = ORD_CNT_W'(ord_free) > ord_out_r;
  end

  // progress once every reserved line is written
  assign held = (rel_seq_r != seq_r) && ((reserved_r & ~written_r) == '0) && i_rel_ready
              && (rel_valid == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !held) begin
      stall_r <= '0;
    end else if (int'(stall_r) < STALL_BOUND) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      at_seq : assert (seq_bad == '0);
      at_fields : assert (field_bad == '0);
      at_shape : assert (shape_bad == '0);
      at_data : assert (data_bad == '0);
      at_free : assert (!free_bad);
      at_ord_free : assert (!ord_bad);
      at_progress : assert (int'(stall_r) < STALL_BOUND || !held);
    end
  end
`endif

endmodule
