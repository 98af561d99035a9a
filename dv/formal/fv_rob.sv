// ============================================================================
// fv_rob.sv : formal harness for the reorder buffer
// ============================================================================

module fv_rob
  import evn_pkg::*;
#(
    parameter int ROB_LINES     = 8,
    parameter int ORDER_CREDITS = 8,
    parameter int CHECK_W       = 4,
    parameter int TAG_W         = 5,
    parameter int STALL_BOUND   = 8,
    parameter int TOKENS        = 32
) (
    input logic          i_clk,
    input logic          i_rst_n,
    input logic    [1:0] i_ord_valid,
    input order_t  [1:0] i_ord,
    input logic    [0:0] i_wr_valid,
    input rob_wr_t [0:0] i_wr,
    input logic          i_rel_ready,
    input logic    [1:0] i_track_pick
);

  localparam int NUM_CHANNELS = 1;
  localparam int PART_W = $clog2(ROB_LINES);
  localparam int CREDIT_W = PART_W + 1;
  localparam int ORD_CNT_W = $clog2(ORDER_CREDITS + 1);
  localparam int ORDER_STORE = (ORDER_CREDITS < 8) ? 8 : ORDER_CREDITS;
  localparam int DATA_DEPTH = 16;
  localparam int DATA_W = $clog2(DATA_DEPTH);
  localparam int POS_W = 8;
  localparam int MARK = FP16_W - 1;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic     [             2:0]      ord_free;
  logic     [NUM_CHANNELS-1:0][2:0] line_free;
  logic     [   ROB_PORTS-1:0]      rel_valid;
  rob_rel_t [   ROB_PORTS-1:0]      rel;
  order_t   [             1:0]      ord;
  rob_wr_t  [             0:0]      wr;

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
  // are taken from its sequence number, so a field from the wrong token
  // shows. A return writes the position of its line as data, so a line read
  // from the wrong place or twice shows.
  logic   [   PART_W-1:0]              alloc_r;
  logic   [   PART_W-1:0]              free_ptr_r;
  logic   [ CREDIT_W-1:0]              lines_out_r;
  logic   [ORD_CNT_W-1:0]              ord_out_r;
  logic   [    SEQ_W-1:0]              seq_r;
  logic   [    POS_W-1:0]              pos_r;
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
      ord[p]              = '0;
      ord[p].pieces       = i_ord[p].pieces;
      ord[p].count0       = i_ord[p].count0;
      ord[p].count1       = i_ord[p].count1;
      ord[p].seq          = seq;
      ord[p].weight       = seq;
      ord[p].weight[MARK] = i_track_pick[p];
      ord[p].skip         = !seq[0];
      ord[p].bag_first    = seq[0];
      ord[p].bag_last     = seq[1];
      ord[p].bag_drop     = seq[2];
      ord[p].job_last     = seq[3];
      ord[p].slot         = seq[4:3];
      ord[p].line0        = ROB_LINE_W'(line);
      ord[p].line1        = ROB_LINE_W'(line + PART_W'(i_ord[p].count0));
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
        pos_now[alloc_r+PART_W'(k)]     = CHECK_W'(pos_r + POS_W'(k));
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
      pos_r       <= pos_r + POS_W'(need_total);
      reserved_r  <= (reserved_r & ~free_now) | reserve_now;
      written_r   <= (written_r & ~free_now) | (ROB_LINES'(i_wr_valid[0]) << PART_W'(wr[0].line));
    end
  end

  always_ff @(posedge i_clk) begin
    line_pos_r <= pos_now;
  end

  // A steady stream of four-line tokens, returned in line order and released
  // at once, for the cover of line reuse. It leaves the search one path.
`ifdef FV_REUSE
  logic [PART_W-1:0] reuse_wr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reuse_wr_r <= '0;
    end else if (i_wr_valid[0]) begin
      reuse_wr_r <= reuse_wr_r + 1'b1;
    end
  end

  always_comb begin
    assume (i_rel_ready);
    assume (!i_ord_valid[1]);
    assume (i_ord[0].pieces == 2'd1 && i_ord[0].count0 == NBURST_W'(4));
    if (i_rst_n) begin
      assume (i_ord_valid[0] == (32'(lines_out_r) + 4 <= ROB_LINES && ord_out_r < ORD_CNT_W'(ORDER_CREDITS)));
      assume (i_wr_valid[0] == (reserved_r[reuse_wr_r] && !written_r[reuse_wr_r]));
      assume (PART_W'(i_wr[0].line) == reuse_wr_r);
    end
  end
`endif

  // ==========================================================================
  // Tracked-token checker
  // ==========================================================================
  // Used in place of the full shadow by the induction and reuse runs. Every
  // field of a token is derived from its sequence number and every line
  // carries its stream position, so the release stream is checked with
  // counters alone. The shape of one token, marked freely by the prover, is
  // recorded to check its lane count and line flag, so every token is
  // covered. Sequence numbers are compared on their low TAG_W bits, which
  // tell apart the at most 20 tokens that can be live at once.
`ifdef FV_TRACK
  localparam int INDEX_W = NBURST_W;
  localparam int LANES_W = NBURST_W + 1;
  localparam int STALL_W = $clog2(STALL_BOUND + 1);

  typedef struct packed {
    logic               ok;
    logic [TAG_W-1:0]   seq;
    logic               start;
    logic               mark;
    logic [INDEX_W-1:0] index;
    logic [POS_W-1:0]   pos;
    logic               has_line;
  } walk_t;

  logic                  picked_r;
  logic  [    TAG_W-1:0] tokens_out_r;
  logic  [    TAG_W-1:0] tokens_done;
  logic                  track_line_r;
  logic  [  LANES_W-1:0] track_lanes_r;
  logic  [   PART_W-1:0] track_line0_r;
  walk_t                 rel_walk_r;
  walk_t                 rel_walk_nxt;
  logic  [ROB_PORTS-1:0] take;
  logic  [ROB_PORTS-1:0] seq_bad;
  logic  [ROB_PORTS-1:0] field_bad;
  logic  [ROB_PORTS-1:0] shape_bad;
  logic  [ROB_PORTS-1:0] data_bad;
  logic                  free_bad;
  logic                  ord_bad;
  logic                  outstanding;
  logic                  held;
  logic  [  STALL_W-1:0] stall_r;

  function automatic logic [LANES_W-1:0] entry_lanes(input order_t entry);
    logic [LANES_W-1:0] total;
    total = LANES_W'(entry.count0);
    if (entry.pieces == 2'd2) begin
      total = total + LANES_W'(entry.count1);
    end
    if (entry.pieces == 2'd0 || total == '0) begin
      total = LANES_W'(1);
    end
    return total;
  endfunction

  // pass-through fields follow the sequence number
  function automatic logic fields_match(input logic [TAG_W-1:0] seq, input logic [TAG_W-1:0] weight,
                                        input logic skip, input logic bag_first,
                                        input logic bag_last, input logic bag_drop,
                                        input logic job_last, input logic [SLOT_W-1:0] slot);
    return weight == seq && skip == !seq[0] && bag_first == seq[0] && bag_last == seq[1]
        && bag_drop == seq[2] && job_last == seq[3] && slot == seq[4:3];
  endfunction

  // The prover marks one token of its choice in the top bit of its weight,
  // which the unit carries untouched, and that mark picks out its lanes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r <= 1'b0;
    end else if ((i_track_pick & i_ord_valid) != '0) begin
      picked_r <= 1'b1;
    end
  end

  always_comb begin
    assume ((i_track_pick & ~i_ord_valid) == '0);
    assume (i_track_pick != 2'b11);
    if (picked_r || !i_rst_n) begin
      assume (i_track_pick == '0);
    end
  end

  // tracked shape, recorded at its push
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_line_r  <= 1'b0;
      track_lanes_r <= LANES_W'(1);
      track_line0_r <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (i_track_pick[p]) begin
          track_line_r  <= (ord[p].pieces != 2'd0);
          track_lanes_r <= entry_lanes(ord[p]);
          track_line0_r <= PART_W'(ord[p].line0);
        end
      end
    end
  end

  // release stream walk
  always_comb begin
    walk_t             walk;
    logic  [TAG_W-1:0] done;
    done         = '0;
    tokens_done  = '0;
    take         = i_rel_ready ? rel_valid : '0;
    walk         = rel_walk_r;
    rel_walk_nxt = rel_walk_r;
    seq_bad      = '0;
    field_bad    = '0;
    shape_bad    = '0;
    data_bad     = '0;
    for (int j = 0; j < ROB_PORTS; j++) begin
      if (rel_valid[j]) begin
        seq_bad[j] = (tokens_out_r == done) || (rel[j].seq[TAG_W-1:0] != walk.seq)
                   || (rel[j].row_first != walk.start);
        field_bad[j] = !fields_match(
          rel[j].seq[TAG_W-1:0],
          rel[j].weight[TAG_W-1:0],
          rel[j].skip,
          rel[j].bag_first,
          rel[j].bag_last,
          rel[j].bag_drop,
          rel[j].job_last,
          rel[j].slot
        );
        if (rel[j].weight[MARK]) begin
          shape_bad[j] = (rel[j].has_line != track_line_r)
                       || (rel[j].row_last != (LANES_W'(walk.index) == track_lanes_r - 1'b1));
        end
        if (rel[j].has_line) begin
          data_bad[j] = (rel[j].data[CHECK_W-1:0] != walk.pos[CHECK_W-1:0]);
          walk.pos    = walk.pos + 1'b1;
        end
        walk.has_line = rel[j].has_line;
        walk.mark     = rel[j].weight[MARK];
        walk.start    = rel[j].row_last;
        if (rel[j].row_last) begin
          walk.seq   = walk.seq + 1'b1;
          walk.index = '0;
          done       = done + 1'b1;
        end else begin
          walk.index = walk.index + 1'b1;
        end
        if (take[j]) begin
          rel_walk_nxt = walk;
          tokens_done  = done;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_walk_r       <= '0;
      rel_walk_r.start <= 1'b1;
      tokens_out_r     <= '0;
    end else begin
      rel_walk_r   <= rel_walk_nxt;
      tokens_out_r <= tokens_out_r + TAG_W'(push_count) - tokens_done;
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
  assign outstanding = (tokens_out_r != '0);
  assign held = outstanding && ((reserved_r & ~written_r) == '0) && i_rel_ready
              && (rel_valid == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !held) begin
      stall_r <= '0;
    end else if (int'(stall_r) < STALL_BOUND) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  // lines released, for the cover of line reuse
  logic [7:0] lines_released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lines_released_r <= '0;
    end else if (lines_released_r != '1) begin
      lines_released_r <= lines_released_r + 8'(
          $countones(take & {rel[3].has_line, rel[2].has_line, rel[1].has_line, rel[0].has_line}));
    end
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      ct_reuse : cover (32'(lines_released_r) >= 2 * ROB_LINES);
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
`ifndef FV_SAFETY
      at_progress : assert (int'(stall_r) < STALL_BOUND || !held);
`endif
    end
  end

  // ==========================================================================
  // Invariants
  // ==========================================================================
  // The unit holds one run of the lane stream, stage after stage: the output
  // FIFO, the read stage, the fetch stage, the lane queue, the planner's head
  // token from its cursor, the window, the order reads in flight and the
  // order store. The invariants walk that run from the release point and
  // check every lane and entry against the walk, so that the induction step
  // starts only from states that reset can reach. Only the signals under
  // Probes are read inside the unit.
`ifdef FV_INVARIANTS
  localparam int LANES = ROB_PORTS;
  localparam int OUT_DEPTH = 3;
  localparam int LQ_DEPTH = 8;
  localparam int WIN_DEPTH = 8;
  localparam int ORD_PTR_W = $clog2(ORDER_STORE) + 1;

  typedef struct packed {
    logic [FP16_W-1:0] weight;
    logic              skip;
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
    order_t             ord;
    logic [LANES_W-1:0] lanes;
  } window_t;

  typedef struct packed {
    logic [LANES-1:0]     valid;
    rob_rel_t [LANES-1:0] rel;
  } group_t;

  function automatic logic prefix_mask(input logic [LANES-1:0] mask);
    return ((mask + 1'b1) & mask) == '0;
  endfunction

  function automatic logic [1:0] out_slot(input logic [1:0] base, input int offset);
    logic [2:0] slot;
    slot = 3'(base) + 3'(offset);
    return (slot >= 3'(OUT_DEPTH)) ? 2'(slot - 3'(OUT_DEPTH)) : 2'(slot);
  endfunction

  // one lane of the stream, its line or data at the walk position
  function automatic walk_t lane_step(
      input walk_t walk, input logic has_line, input logic row_first, input logic row_last,
      input logic [TAG_W-1:0] seq, input logic fields_ok, input logic place_ok, input logic marked,
      input logic tag_line, input logic [LANES_W-1:0] tag_lanes, input logic tag_picked);
    walk_t next;
    next = walk;
    if (seq != walk.seq || row_first != walk.start || !fields_ok) begin
      next.ok = 1'b0;
    end
    if (!walk.start && (has_line != walk.has_line || marked != walk.mark)) begin
      next.ok = 1'b0;
    end
    if (!has_line && !row_last) begin
      next.ok = 1'b0;
    end
    if (marked && (!tag_picked || has_line != tag_line
        || row_last != (LANES_W'(walk.index) == tag_lanes - 1'b1))) begin
      next.ok = 1'b0;
    end
    if (has_line) begin
      if (!place_ok) begin
        next.ok = 1'b0;
      end
      next.pos = walk.pos + 1'b1;
    end
    next.has_line = has_line;
    next.mark     = marked;
    next.start    = row_last;
    if (row_last) begin
      next.seq   = walk.seq + 1'b1;
      next.index = '0;
    end else begin
      next.index = walk.index + 1'b1;
    end
    return next;
  endfunction

  // --------------------------------------------------------------------------
  // Probes
  // --------------------------------------------------------------------------
  logic  [          1:0]                                          out_count;
  logic  [          1:0]                                          out_rd;
  logic  [          1:0]                                          out_wr;
  logic  [OUT_DEPTH-1:0][ $bits(group_t)-1:0]                     out_mem;
  logic                                                           read_valid;
  logic  [    LANES-1:0]                                          read_mask;
  lane_t [    LANES-1:0]                                          read_lane;
  logic                                                           fetch_valid;
  logic  [    LANES-1:0]                                          fetch_mask;
  lane_t [    LANES-1:0]                                          fetch_lane;
  logic  [          3:0]                                          line_ren;
  logic  [          3:0][         PART_W-3:0]                     line_raddr;
  logic  [          3:0][        CHECK_W-1:0]                     line_rdata;
  logic  [          3:0][                1:0][       CHECK_W-1:0] line_mem;
  logic  [ROB_LINES-1:0]                                          line_valid;
  logic  [ LQ_DEPTH-1:0][  $bits(lane_t)-1:0]                     lq_mem;
  logic  [          2:0]                                          lq_head;
  logic  [          2:0]                                          lq_tail;
  logic  [          3:0]                                          lq_count;
  logic  [ LQ_DEPTH-1:0]                                          lq_occupied;
  logic  [  LANES_W-1:0]                                          cursor;
  logic  [WIN_DEPTH-1:0][$bits(window_t)-1:0]                     win_mem;
  logic  [          2:0]                                          win_head;
  logic  [          2:0]                                          win_tail;
  logic  [          3:0]                                          win_count;
  logic  [ORD_PTR_W-1:0]                                          ord_wr;
  logic  [ORD_PTR_W-1:0]                                          ord_rd;
  logic  [          2:0]                                          inflight;
  logic  [          1:0]                                          rot;
  logic  [          3:0][ $bits(order_t)-1:0]                     ord_rdata;
  logic  [          3:0][                1:0][$bits(order_t)-1:0] ord_mem;

  assign out_count   = u_rob.u_out.count_r;
  assign out_rd      = u_rob.u_out.g_flops.rd_ptr_r;
  assign out_wr      = u_rob.u_out.g_flops.wr_ptr_r;
  assign read_valid  = u_rob.read_valid_r;
  assign read_mask   = u_rob.read_mask_r;
  assign read_lane   = u_rob.read_lane_r;
  assign fetch_valid = u_rob.fetch_valid_r;
  assign fetch_mask  = u_rob.fetch_mask_r;
  assign fetch_lane  = u_rob.fetch_lane_r;
  assign line_ren    = u_rob.line_ren_r[0];
  assign line_raddr  = u_rob.line_raddr_r[0];
  assign line_valid  = u_rob.line_valid_r[0];
  assign lq_mem      = u_rob.u_lanes.mem_r;
  assign lq_head     = u_rob.u_lanes.head_r;
  assign lq_tail     = u_rob.u_lanes.tail_r;
  assign lq_count    = u_rob.u_lanes.count_r;
  assign lq_occupied = u_rob.u_lanes.occupied_r;
  assign cursor      = u_rob.cursor_r;
  assign win_mem     = u_rob.u_window.mem_r;
  assign win_head    = u_rob.u_window.head_r;
  assign win_tail    = u_rob.u_window.tail_r;
  assign win_count   = u_rob.u_window.count_r;
  assign ord_wr      = u_rob.ord_wr_ptr_r;
  assign ord_rd      = u_rob.ord_rd_ptr_r;
  assign inflight    = u_rob.ord_inflight_r;
  assign rot         = u_rob.ord_rd_rot_r;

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

  // --------------------------------------------------------------------------
  // Output FIFO
  // --------------------------------------------------------------------------
  // The FIFO is walked lane by lane from the release point, as the release
  // check does. Later stages are tied lane to lane and token to token, and
  // each stage to the next through its last element, so that no check
  // depends on how many lanes come before it.
  walk_t                walk_out;
  walk_t                walk_read;
  logic                 fifo_ok;

  // The planner's head token can have lanes in every stage before it. Its
  // first lane is the one on its first line, so that the lanes already
  // planned agree with the cursor.
  logic                 head_valid;
  logic    [ TAG_W-1:0] head_seq;
  logic    [PART_W-1:0] head_line0;

  window_t              head_entry;

  always_comb begin
    head_entry = win_mem[win_head];
    head_valid = (win_count != '0) && (head_entry.ord.pieces != 2'd0);
    head_seq   = head_entry.ord.seq[TAG_W-1:0];
    head_line0 = PART_W'(head_entry.ord.line0);
  end

  function automatic logic head_first(input logic valid, input logic [TAG_W-1:0] seq,
                                      input logic [PART_W-1:0] line0,
                                      input logic [TAG_W-1:0] lane_seq, input logic has_line,
                                      input logic row_first, input logic [PART_W-1:0] line);
    return !valid || lane_seq != seq || !has_line || row_first == (line == line0);
  endfunction

  always_comb begin
    walk_t walk;
    walk = rel_walk_r;
    walk.ok = 1'b1;
    fifo_ok = (out_count <= 2'd3) && (out_rd <= 2'd2) && (out_wr == out_slot(out_rd, 32'(out_count))
        ) && (32'(out_count) + 32'(read_valid) + 32'(fetch_valid) <= OUT_DEPTH) &&
        (!head_valid || rel_walk_r.seq != head_seq || rel_walk_r.start ||
         PART_W'(rel_walk_r.pos) != head_line0);
    for (int i = 0; i < OUT_DEPTH; i++) begin
      group_t group;
      group = out_mem[out_slot(out_rd, i)];
      if (i < 32'(out_count)) begin
        if (!group.valid[0] || !prefix_mask(group.valid)) begin
          fifo_ok = 1'b0;
        end
        for (int j = 0; j < LANES; j++) begin
          logic fields;
          logic placed;
          fields = fields_match(
            group.rel[j].seq[TAG_W-1:0],
            group.rel[j].weight[TAG_W-1:0],
            group.rel[j].skip,
            group.rel[j].bag_first,
            group.rel[j].bag_last,
            group.rel[j].bag_drop,
            group.rel[j].job_last,
            group.rel[j].slot
          );
          placed = (group.rel[j].data[CHECK_W-1:0] == walk.pos[CHECK_W-1:0]) && head_first(
            head_valid,
            head_seq,
            head_line0,
            group.rel[j].seq[TAG_W-1:0],
            group.rel[j].has_line,
            group.rel[j].row_first,
            PART_W'(walk.pos)
          );
          if (group.valid[j]) begin
            walk = lane_step(
              walk,
              group.rel[j].has_line,
              group.rel[j].row_first,
              group.rel[j].row_last,
              group.rel[j].seq[TAG_W-1:0],
              fields,
              placed,
              group.rel[j].weight[MARK],
              track_line_r,
              track_lanes_r,
              picked_r
            );
          end
        end
      end
    end
    fifo_ok  = fifo_ok && walk.ok;
    walk_out = walk;
  end

  // Read stage, its line data at the bank outputs. Its credits went back
  // with the fetch stage, so its lines are checked against the walk position
  // alone, because they can be reserved again in this cycle.
  logic       read_ok;
  logic [2:0] read_lasts;

  always_comb begin
    walk_t walk;
    walk       = walk_out;
    walk.ok    = 1'b1;
    read_ok    = (read_valid == read_mask[0]) && prefix_mask(read_mask);
    read_lasts = '0;
    for (int j = 0; j < LANES; j++) begin
      lane_t lane;
      logic  fields;
      logic  placed;
      lane = read_lane[j];
      fields = fields_match(
        lane.meta.seq[TAG_W-1:0],
        lane.meta.weight[TAG_W-1:0],
        lane.meta.skip,
        lane.meta.bag_first,
        lane.meta.bag_last,
        lane.meta.bag_drop,
        lane.meta.job_last,
        lane.meta.slot
      );
      placed = (lane.line == PART_W'(walk.pos))
            && (line_rdata[lane.line[1:0]] == walk.pos[CHECK_W-1:0]) && head_first(
        head_valid,
        head_seq,
        head_line0,
        lane.meta.seq[TAG_W-1:0],
        lane.has_line,
        lane.row_first,
        lane.line
      );
      if (read_mask[j]) begin
        if (lane.ch != '0) begin
          read_ok = 1'b0;
        end
        walk = lane_step(
          walk,
          lane.has_line,
          lane.row_first,
          lane.row_last,
          lane.meta.seq[TAG_W-1:0],
          fields,
          placed,
          lane.meta.weight[MARK],
          track_line_r,
          track_lanes_r,
          picked_r
        );
        read_lasts = read_lasts + 3'(lane.row_last);
      end
    end
    read_ok   = read_ok && walk.ok;
    walk_read = walk;
  end

  // tokens ending in the FIFO, counted over its occupied slots
  logic [3:0] fifo_lasts;

  always_comb begin
    fifo_lasts = '0;
    for (int i = 0; i < OUT_DEPTH; i++) begin
      group_t       group;
      logic   [1:0] offset;
      group  = out_mem[i];
      offset = (2'(i) >= out_rd) ? 2'(i) - out_rd : 2'(i) + 2'(OUT_DEPTH) - out_rd;
      if (offset < out_count) begin
        for (int j = 0; j < LANES; j++) begin
          fifo_lasts = fifo_lasts + 4'(group.valid[j] && group.rel[j].row_last);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lanes of the read stage and the lane queue
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [TAG_W-1:0]  seq;
    logic              start;
    logic [PART_W-1:0] line;
    logic              has_line;
    logic              mark;
  } link_t;

  // a lane on its own
  function automatic logic lane_alone(input lane_t lane, input logic tag_picked,
                                      input logic tag_line, input logic [LANES_W-1:0] tag_lanes,
                                      input logic [PART_W-1:0] tag_line0);
    logic ok;
    logic fields;
    fields = fields_match(
        lane.meta.seq[TAG_W-1:0],
        lane.meta.weight[TAG_W-1:0],
        lane.meta.skip,
        lane.meta.bag_first,
        lane.meta.bag_last,
        lane.meta.bag_drop,
        lane.meta.job_last,
        lane.meta.slot
    );
    ok = lane.ch == '0 && (lane.has_line || (lane.row_first && lane.row_last)) && fields;
    if (lane.meta.weight[MARK]) begin
      if (!tag_picked || lane.has_line != tag_line) begin
        ok = 1'b0;
      end
      if ((lane.has_line || lane.row_first) && lane.row_first != (lane.line == tag_line0)) begin
        ok = 1'b0;
      end
      if (lane.has_line && lane.row_last != (lane.line == tag_line0 + PART_W'(tag_lanes) - 1'b1)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // the stream point just after a lane
  function automatic link_t lane_end(input lane_t lane);
    link_t link;
    link.seq      = lane.meta.seq[TAG_W-1:0] + TAG_W'(lane.row_last);
    link.start    = lane.row_last;
    link.line     = lane.line + PART_W'(lane.has_line);
    link.has_line = lane.has_line;
    link.mark     = lane.meta.weight[MARK];
    return link;
  endfunction

  // a lane at a stream point
  function automatic logic lane_at(input link_t link, input lane_t lane);
    return lane.meta.seq[TAG_W-1:0] == link.seq && lane.row_first == link.start
        && lane.line == link.line
        && (link.start || (lane.has_line == link.has_line && lane.meta.weight[MARK] == link.mark));
  endfunction

  link_t       link_fetch;
  link_t       link_queue;
  link_t       link_plan;
  logic        fetch_ok;
  logic        queue_ok;
  logic  [2:0] fetch_lines;
  logic  [2:0] fetch_lasts;
  logic  [3:0] queue_lines;
  logic  [3:0] queue_lasts;

  always_comb begin
    link_fetch.seq      = walk_read.seq;
    link_fetch.start    = walk_read.start;
    link_fetch.line     = PART_W'(walk_read.pos);
    link_fetch.has_line = walk_read.has_line;
    link_fetch.mark     = walk_read.mark;
  end

  // fetch stage, with its bank selects and its credits
  always_comb begin
    fetch_ok    = (fetch_valid == fetch_mask[0]) && prefix_mask(fetch_mask);
    fetch_lines = '0;
    fetch_lasts = '0;
    link_queue  = link_fetch;
    for (int j = 0; j < LANES; j++) begin
      lane_t lane;
      lane = fetch_lane[j];
      if (fetch_mask[j]) begin
        if (!lane_alone(
                lane, picked_r, track_line_r, track_lanes_r, track_line0_r
            ) || !lane_at(
                link_queue, lane
            ) || !head_first(
                head_valid,
                head_seq,
                head_line0,
                lane.meta.seq[TAG_W-1:0],
                lane.has_line,
                lane.row_first,
                lane.line
            )) begin
          fetch_ok = 1'b0;
        end
        if (lane.has_line && (!written_r[lane.line] || !line_ren[lane.line[1:0]]
            || line_raddr[lane.line[1:0]] != lane.line[PART_W-1:2])) begin
          fetch_ok = 1'b0;
        end
        fetch_lines = fetch_lines + 3'(lane.has_line);
        fetch_lasts = fetch_lasts + 3'(lane.row_last);
        link_queue  = lane_end(lane);
      end
    end
    if (line_free[0] != fetch_lines || ord_free != fetch_lasts) begin
      fetch_ok = 1'b0;
    end
  end

  // lane queue, counted over its occupied entries
  always_comb begin
    queue_ok    = (lq_count <= 4'd8) && (lq_tail == lq_head + 3'(lq_count));
    queue_lines = '0;
    queue_lasts = '0;
    for (int k = 0; k < LQ_DEPTH; k++) begin
      lane_t lane;
      lane_t next;
      link_t after;
      lane  = lq_mem[k];
      next  = lq_mem[(k+1)%LQ_DEPTH];
      after = lane_end(lane);
      if (lq_occupied[k] != (4'(3'(3'(k) - lq_head)) < lq_count)) begin
        queue_ok = 1'b0;
      end
      if (lq_occupied[k]) begin
        if (!lane_alone(
                lane, picked_r, track_line_r, track_lanes_r, track_line0_r
            ) || !head_first(
                head_valid,
                head_seq,
                head_line0,
                lane.meta.seq[TAG_W-1:0],
                lane.has_line,
                lane.row_first,
                lane.line
            )) begin
          queue_ok = 1'b0;
        end
        if (3'((k + 1) % LQ_DEPTH) != lq_tail && !lane_at(after, next)) begin
          queue_ok = 1'b0;
        end
        queue_lines = queue_lines + 4'(lane.has_line);
        queue_lasts = queue_lasts + 4'(lane.row_last);
      end
    end
    if (lq_count != '0) begin
      if (!lane_at(link_queue, lq_mem[lq_head])) begin
        queue_ok = 1'b0;
      end
      link_plan = lane_end(lq_mem[lq_tail-1'b1]);
    end else begin
      link_plan = link_queue;
    end
  end

  // --------------------------------------------------------------------------
  // Tokens of the window, the order reads in flight and the order store
  // --------------------------------------------------------------------------
  // a token on its own
  function automatic logic token_alone(input order_t entry, input logic [LANES_W-1:0] lanes,
                                       input logic tag_picked, input logic tag_line,
                                       input logic [LANES_W-1:0] tag_lanes,
                                       input logic [PART_W-1:0] tag_line0);
    logic               ok;
    logic [LANES_W-1:0] expected;
    expected = entry_lanes(entry);
    ok = fields_match(
        entry.seq[TAG_W-1:0],
        entry.weight[TAG_W-1:0],
        entry.skip,
        entry.bag_first,
        entry.bag_last,
        entry.bag_drop,
        entry.job_last,
        entry.slot
    );
    if (entry.pieces == 2'd3 || (entry.pieces != 2'd0 && entry.count0 == '0)
        || (entry.pieces == 2'd2 && entry.count1 == '0) || entry.ch0 != '0 || entry.ch1 != '0
        || PART_W'(entry.line1) != PART_W'(entry.line0) + PART_W'(entry.count0)
        || lanes != expected || lanes > LANES_W'(ROB_LINES)) begin
      ok = 1'b0;
    end
    if (entry.weight[MARK] && (!tag_picked || (entry.pieces != 2'd0) != tag_line || lanes != tag_lanes
        || PART_W'(entry.line0) != tag_line0)) begin
      ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic logic [LANES_W-1:0] token_lines(input order_t entry,
                                                     input logic [LANES_W-1:0] lanes);
    return (entry.pieces == 2'd0) ? '0 : lanes;
  endfunction

  // the stream point just after a token
  function automatic link_t token_end(input order_t entry, input logic [LANES_W-1:0] lanes);
    link_t               link;
    logic  [LANES_W-1:0] lines;
    lines         = token_lines(entry, lanes);
    link.seq      = entry.seq[TAG_W-1:0] + 1'b1;
    link.start    = 1'b1;
    link.line     = PART_W'(entry.line0) + PART_W'(lines);
    link.has_line = (entry.pieces != 2'd0);
    link.mark     = entry.weight[MARK];
    return link;
  endfunction

  // a whole token at a stream point
  function automatic logic token_at(input link_t link, input order_t entry);
    return entry.seq[TAG_W-1:0] == link.seq && link.start && PART_W'(entry.line0) == link.line;
  endfunction

  window_t [  WIN_DEPTH-1:0] win_entry;
  order_t  [            3:0] flight_entry;
  order_t  [ORDER_STORE-1:0] store_entry;
  link_t                     link_flight;
  link_t                     link_store;
  link_t                     link_end;
  logic                      order_ok;
  logic    [            3:0] ord_stored;
  logic    [            4:0] order_tokens;
  logic    [            6:0] order_lines;

  always_comb begin
    ord_stored = 4'(ord_wr - ord_rd);
    for (int k = 0; k < WIN_DEPTH; k++) begin
      win_entry[k] = win_mem[3'(k)+win_head];
    end
    for (int p = 0; p < 4; p++) begin
      flight_entry[p] = ord_rdata[2'(p)+rot];
    end
    for (int e = 0; e < ORDER_STORE; e++) begin
      logic [ORD_PTR_W-1:0] ptr;
      ptr            = ord_rd + ORD_PTR_W'(e);
      store_entry[e] = ord_mem[ptr[1:0]][ptr[2]];
    end
  end

  always_comb begin
    order_ok = (win_count <= 4'd8) && (win_tail == win_head + 3'(win_count))
            && (32'(win_count) + 32'(inflight) <= WIN_DEPTH) && (inflight <= 3'd4)
            && (32'(ord_stored) <= ORDER_STORE) && (rot == 2'(ord_rd - ORD_PTR_W'(inflight)));
    order_tokens = 5'(win_count) + 5'(inflight) + 5'(ord_stored);
    order_lines = '0;

    // head token from the planner's cursor
    if (win_count == '0) begin
      if (cursor != '0 || !link_plan.start) begin
        order_ok = 1'b0;
      end
      link_flight = link_plan;
    end else begin
      window_t head;
      head = win_entry[0];
      if (head.ord.seq[TAG_W-1:0] != link_plan.seq || (cursor == '0) != link_plan.start
          || cursor >= head.lanes
          || PART_W'(head.ord.line0) + PART_W'(cursor) != link_plan.line
          || (cursor != '0 && ((head.ord.pieces != 2'd0) != link_plan.has_line
              || head.ord.weight[MARK] != link_plan.mark))) begin
        order_ok = 1'b0;
      end
      order_lines = (head.ord.pieces != 2'd0) ? -7'(cursor) : '0;
      link_flight = token_end(win_entry[win_count-1'b1].ord, win_entry[win_count-1'b1].lanes);
    end
    for (int k = 0; k < WIN_DEPTH; k++) begin
      link_t               after;
      logic  [LANES_W-1:0] lines;
      after = token_end(win_entry[k].ord, win_entry[k].lanes);
      lines = token_lines(win_entry[k].ord, win_entry[k].lanes);
      if (k < 32'(win_count)) begin
        if (!token_alone(
                win_entry[k].ord,
                win_entry[k].lanes,
                picked_r,
                track_line_r,
                track_lanes_r,
                track_line0_r
            )) begin
          order_ok = 1'b0;
        end
        if (k + 1 < 32'(win_count) && !token_at(after, win_entry[(k+1)%WIN_DEPTH].ord)) begin
          order_ok = 1'b0;
        end
        order_lines = order_lines + 7'(lines);
      end
    end

    // order reads in flight
    link_store = link_flight;
    for (int p = 0; p < 4; p++) begin
      order_t               entry;
      logic   [LANES_W-1:0] lanes;
      logic   [LANES_W-1:0] lines;
      logic                 alone;
      logic                 placed;
      link_t                after;
      entry  = flight_entry[p];
      lanes  = entry_lanes(entry);
      lines  = token_lines(entry, lanes);
      alone  = token_alone(entry, lanes, picked_r, track_line_r, track_lanes_r, track_line0_r);
      placed = token_at(link_store, entry);
      after  = token_end(entry, lanes);
      if (p < 32'(inflight)) begin
        if (!alone || !placed) begin
          order_ok = 1'b0;
        end
        order_lines = order_lines + 7'(lines);
        link_store  = after;
      end
    end

    // order store
    link_end = link_store;
    for (int e = 0; e < ORDER_STORE; e++) begin
      order_t               entry;
      logic   [LANES_W-1:0] lanes;
      logic   [LANES_W-1:0] lines;
      logic                 alone;
      logic                 placed;
      link_t                after;
      entry  = store_entry[e];
      lanes  = entry_lanes(entry);
      lines  = token_lines(entry, lanes);
      alone  = token_alone(entry, lanes, picked_r, track_line_r, track_lanes_r, track_line0_r);
      placed = token_at(link_end, entry);
      after  = token_end(entry, lanes);
      if (e < 32'(ord_stored)) begin
        if (!alone || !placed) begin
          order_ok = 1'b0;
        end
        order_lines = order_lines + 7'(lines);
        link_end    = after;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credits and lines
  // --------------------------------------------------------------------------
  // walk_read sits at the oldest line not yet freed and the oldest token
  // whose order credit has not returned.
  logic       stream_ok;
  logic [5:0] line_check;

  always_comb begin
    stream_ok = link_end.start && link_end.seq == TAG_W'(seq_r) && link_end.line == alloc_r
             && (32'(ord_out_r) <= ORDER_CREDITS)
             && (32'(ord_out_r) == 32'(fetch_lasts) + 32'(queue_lasts) + 32'(order_tokens))
             && (tokens_out_r == TAG_W'(fifo_lasts) + TAG_W'(read_lasts) + TAG_W'(ord_out_r))
             && (track_line_r || track_lanes_r == LANES_W'(1)) && (track_lanes_r != '0)
             && (track_lanes_r <= LANES_W'(ROB_LINES))
             && (!rel_walk_r.start || rel_walk_r.index == '0)
             && (!walk_read.start || walk_read.index == '0)
             && (rel_walk_r.start || !rel_walk_r.mark || (picked_r
                 && LANES_W'(rel_walk_r.index) < track_lanes_r))
             && (walk_read.start || !walk_read.mark || (LANES_W'(walk_read.index) < track_lanes_r
                 && PART_W'(walk_read.pos) == track_line0_r + PART_W'(walk_read.index)));
    line_check[0] = (lines_out_r <= CREDIT_W'(ROB_LINES))
                 && (POS_W'(lines_out_r) == pos_r - walk_read.pos)
                 && (32'(lines_out_r) == 32'(fetch_lines) + 32'(queue_lines) + 32'(order_lines));
    line_check[1] = (alloc_r == PART_W'(pos_r)) && (free_ptr_r == PART_W'(walk_read.pos));
    line_check[2] = ((written_r & ~reserved_r) == '0);
    line_check[5:3] = '1;
    for (int l = 0; l < ROB_LINES; l++) begin
      logic [PART_W-1:0] offset;
      offset = PART_W'(l) - free_ptr_r;
      if (reserved_r[l] != (CREDIT_W'(offset) < lines_out_r)
          || (reserved_r[l] && line_pos_r[l] != CHECK_W'(walk_read.pos + POS_W'(offset)))) begin
        line_check[3] = 1'b0;
      end
      if (line_valid[l] != (written_r[l] && !(3'(offset) < line_free[0]))) begin
        line_check[4] = 1'b0;
      end
      if (written_r[l] && line_mem[l%4][l/4] != line_pos_r[l]) begin
        line_check[5] = 1'b0;
      end
    end
  end

  // A held token moves at least one stage nearer the port every cycle
  logic [2:0] front;
  logic       progress_ok;

  always_comb begin
    if (out_count != '0) begin
      front = 3'd0;
    end else if (read_valid) begin
      front = 3'd1;
    end else if (fetch_valid) begin
      front = 3'd2;
    end else if (lq_count != '0) begin
      front = 3'd3;
    end else if (win_count != '0) begin
      front = 3'd4;
    end else if (inflight != '0) begin
      front = 3'd5;
    end else begin
      front = 3'd6;
    end
    progress_ok = !outstanding || (32'(stall_r) + 32'(front) <= 6);
  end

  always_comb begin
    if (i_rst_n && started_r) begin
      ai_fifo : assert (fifo_ok);
      ai_read : assert (read_ok);
      ai_fetch : assert (fetch_ok);
      ai_queue : assert (queue_ok);
      ai_order : assert (order_ok);
      ai_stream : assert (stream_ok);
      ai_lines : assert (&line_check);
`ifndef FV_SAFETY
      ai_progress : assert (progress_ok);
`endif
    end
  end
`endif
`endif

endmodule
