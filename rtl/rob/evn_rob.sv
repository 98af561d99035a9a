// ============================================================================
// evn_rob.sv : reorder buffer
// ============================================================================

// Unused outputs of shared modules are left open on purpose
/* verilator lint_off PINCONNECTEMPTY */

module evn_rob
  import evn_pkg::*;
#(
    parameter int NUM_CHANNELS  = 4,
    parameter int ROB_LINES     = 1024,
    parameter int ORDER_ENTRIES = ORDER_DEPTH
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic     [             1:0]      i_ord_valid,
    input  order_t   [             1:0]      i_ord,
    output logic     [             2:0]      o_ord_free,
    output logic     [NUM_CHANNELS-1:0][2:0] o_line_free,
    input  logic     [NUM_CHANNELS-1:0]      i_wr_valid,
    input  rob_wr_t  [NUM_CHANNELS-1:0]      i_wr,
    output logic     [   ROB_PORTS-1:0]      o_rel_valid,
    output rob_rel_t [   ROB_PORTS-1:0]      o_rel,
    input  logic                             i_rel_ready
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int LANES = ROB_PORTS;
  localparam int LANE_CNT_W = $clog2(LANES + 1);
  localparam int BANKS = 4;
  localparam int BANK_SEL_W = 2;
  localparam int PART_LINES = ROB_LINES / NUM_CHANNELS;
  localparam int PART_W = $clog2(PART_LINES);
  localparam int BANK_DEPTH = PART_LINES / BANKS;
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int ORD_BANKS = 4;
  localparam int ORD_DEPTH = ORDER_ENTRIES / ORD_BANKS;
  localparam int ORD_AW = $clog2(ORD_DEPTH);
  localparam int ORD_PTR_W = $clog2(ORDER_ENTRIES) + 1;
  localparam int ORD_CNT_W = $clog2(ORDER_ENTRIES + 1);
  localparam int WIN_DEPTH = 8;
  localparam int WIN_CNT_W = $clog2(WIN_DEPTH + 1);
  localparam int LQ_DEPTH = 8;
  localparam int LQ_CNT_W = $clog2(LQ_DEPTH + 1);
  localparam int LQ_PTR_W = $clog2(LQ_DEPTH);
  localparam int OUT_DEPTH = 3;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int TOK_LANES_W = NBURST_W + 1;
  localparam int SPAN_W = TOK_LANES_W + 2;
  localparam int PLAN_COUNTS = 1 << LANE_CNT_W;

  // ==========================================================================
  // Types
  // ==========================================================================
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
    order_t                 ord;
    logic [TOK_LANES_W-1:0] lanes;
  } window_t;

  typedef struct packed {
    logic              has_line;
    logic [CH_W-1:0]   ch;
    logic [PART_W-1:0] line;
    logic              row_first;
    logic              row_last;
    meta_t             meta;
  } lane_t;

  typedef struct packed {
    logic [LANES-1:0]     valid;
    rob_rel_t [LANES-1:0] rel;
  } group_t;

  localparam int ORD_W = $bits(order_t);
  localparam int WINDOW_W = $bits(window_t);
  localparam int LANE_W = $bits(lane_t);
  localparam int GROUP_W = $bits(group_t);

  function automatic logic [TOK_LANES_W-1:0] token_lanes(input logic [1:0] pieces,
                                                         input logic [NBURST_W-1:0] count0,
                                                         input logic [NBURST_W-1:0] count1);
    logic [TOK_LANES_W-1:0] total;
    total = TOK_LANES_W'(count0);
    if (pieces == 2'd2) begin
      total = total + TOK_LANES_W'(count1);
    end
    if (pieces == 2'd0 || total == '0) begin
      total = TOK_LANES_W'(1);
    end
    return total;
  endfunction

  // ==========================================================================
  // Order store
  // ==========================================================================
  // Four banks interleaved by entry, so two pushes and four prefetch reads
  // of consecutive entries never meet in one bank.
  logic   [ ORD_PTR_W-1:0]             ord_wr_ptr_r;
  logic   [ ORD_PTR_W-1:0]             ord_rd_ptr_r;
  logic   [           1:0]             ord_push_count;
  order_t [           1:0]             ord_push;
  logic   [ ORD_BANKS-1:0]             ord_wen;
  logic   [ ORD_BANKS-1:0][ORD_AW-1:0] ord_waddr;
  logic   [ ORD_BANKS-1:0][ ORD_W-1:0] ord_wdata;
  logic   [ ORD_BANKS-1:0]             ord_ren;
  logic   [ ORD_BANKS-1:0][ORD_AW-1:0] ord_raddr;
  logic   [ ORD_BANKS-1:0][ ORD_W-1:0] ord_rdata;
  logic   [ ORD_CNT_W-1:0]             ord_stored;
  logic   [LANE_CNT_W-1:0]             ord_rd_count;
  logic   [LANE_CNT_W-1:0]             ord_inflight_r;
  logic   [           1:0]             ord_rd_rot_r;
  logic   [ WIN_CNT_W-1:0]             win_count;

  always_comb begin
    ord_push_count = 2'(i_ord_valid[0]) + 2'(i_ord_valid[1]);
    ord_push[0]    = i_ord_valid[0] ? i_ord[0] : i_ord[1];
    ord_push[1]    = i_ord[1];
  end

  always_comb begin
    for (int b = 0; b < ORD_BANKS; b++) begin
      logic [ORD_PTR_W-2:0] entry;
      ord_wen[b]   = 1'b0;
      ord_waddr[b] = '0;
      ord_wdata[b] = '0;
      for (int p = 0; p < 2; p++) begin
        entry = ord_wr_ptr_r[ORD_PTR_W-2:0] + (ORD_PTR_W - 1)'(p);
        if (p < 32'(ord_push_count) && entry[1:0] == 2'(b)) begin
          ord_wen[b]   = 1'b1;
          ord_waddr[b] = entry[ORD_PTR_W-2:2];
          ord_wdata[b] = ord_push[p];
        end
      end
    end
  end

  // prefetch into the window, counting reads still in flight as taken
  always_comb begin
    logic [WIN_CNT_W:0] room;
    ord_stored = ord_wr_ptr_r - ord_rd_ptr_r;
    room         = (WIN_CNT_W + 1)'(WIN_DEPTH) - (WIN_CNT_W + 1)'(win_count)
                 - (WIN_CNT_W + 1)'(ord_inflight_r);
    ord_rd_count = LANE_CNT_W'(LANES);
    if (ORD_CNT_W'(ord_rd_count) > ord_stored) begin
      ord_rd_count = LANE_CNT_W'(ord_stored);
    end
    if ((WIN_CNT_W + 1)'(ord_rd_count) > room) begin
      ord_rd_count = LANE_CNT_W'(room);
    end
  end

  always_comb begin
    for (int b = 0; b < ORD_BANKS; b++) begin
      logic [1:0] offset;
      offset       = 2'(b) - ord_rd_ptr_r[1:0];
      ord_ren[b]   = (LANE_CNT_W'(offset) < ord_rd_count);
      ord_raddr[b] = ORD_AW'((ord_rd_ptr_r + ORD_PTR_W'(offset)) >> 2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ord_wr_ptr_r   <= '0;
      ord_rd_ptr_r   <= '0;
      ord_inflight_r <= '0;
      ord_rd_rot_r   <= '0;
    end else begin
      ord_wr_ptr_r   <= ord_wr_ptr_r + ORD_PTR_W'(ord_push_count);
      ord_rd_ptr_r   <= ord_rd_ptr_r + ORD_PTR_W'(ord_rd_count);
      ord_inflight_r <= ord_rd_count;
      ord_rd_rot_r   <= ord_rd_ptr_r[1:0];
    end
  end

  for (genvar b = 0; b < ORD_BANKS; b++) begin : g_ord_bank
    evn_ram_1r1w #(
        .WIDTH(ORD_W),
        .DEPTH(ORD_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_wen  (ord_wen[b]),
        .i_waddr(ord_waddr[b]),
        .i_wdata(ord_wdata[b]),
        .i_ren  (ord_ren[b]),
        .i_raddr(ord_raddr[b]),
        .o_rdata(ord_rdata[b])
    );
  end

  // ==========================================================================
  // Token window
  // ==========================================================================
  logic    [     LANES-1:0][WINDOW_W-1:0] win_push;
  logic    [     LANES-1:0][WINDOW_W-1:0] win_head_raw;
  window_t [     LANES-1:0]               win_head;
  logic    [LANE_CNT_W-1:0]               win_pop_count;

  always_comb begin
    for (int p = 0; p < LANES; p++) begin
      window_t entry;
      entry.ord   = ord_rdata[2'(p)+ord_rd_rot_r];
      entry.lanes = token_lanes(entry.ord.pieces, entry.ord.count0, entry.ord.count1);
      win_push[p] = entry;
      win_head[p] = win_head_raw[p];
    end
  end

  evn_rob_queue #(
      .WIDTH(WINDOW_W),
      .DEPTH(WIN_DEPTH),
      .PORTS(LANES)
  ) u_window (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_count(ord_inflight_r),
      .i_push_data (win_push),
      .i_pop_count (win_pop_count),
      .o_head_data (win_head_raw),
      .o_entries   (),
      .o_occupied  (),
      .o_head      (),
      .o_count     (win_count)
  );

  // ==========================================================================
  // Lane planner
  // ==========================================================================
  // Expands the head tokens into the next four lanes of the in-order stream.
  // cursor_r counts the lanes of the head token already planned.
  logic [TOK_LANES_W-1:0]             cursor_r;
  logic [TOK_LANES_W-1:0]             cursor_nxt;
  logic [   LQ_CNT_W-1:0]             lq_count;
  logic [ LANE_CNT_W-1:0]             plan_count;
  logic [      LANES-1:0][LANE_W-1:0] plan_lane;

  // Every lane is formed from every head token in parallel with the choice
  // of its owner, and the cursor and pop count are formed for every plan
  // count, so the span sums reach the lane queue and the cursor through
  // selects only.
  always_comb begin
    logic [        LANES:0][     SPAN_W-1:0]             span_end;
    logic [      LANES-1:0]                              entry_valid;
    logic [      LANES-1:0][TOK_LANES_W-1:0]             entry_lanes;
    logic [     SPAN_W-1:0]                              run;
    logic [     SPAN_W-1:0]                              avail;
    logic [     LQ_CNT_W:0]                              space;
    logic [      LANES-1:0][      LANES-1:0][LANE_W-1:0] lane_of;
    logic [PLAN_COUNTS-1:0][ LANE_CNT_W-1:0]             pops_for;
    logic [PLAN_COUNTS-1:0][TOK_LANES_W-1:0]             cursor_for;

    // Entries past the window count were never written, or were popped, so
    // their lane counts are masked to zero before any compare. An unknown
    // value there must not reach the cursor or the counts.
    for (int e = 0; e < LANES; e++) begin
      entry_valid[e] = (WIN_CNT_W'(e) < win_count);
      entry_lanes[e] = entry_valid[e] ? win_head[e].lanes : '0;
    end

    // span_end[e] is the stream position just past token e
    run         = SPAN_W'(entry_lanes[0]) - SPAN_W'(cursor_r);
    span_end[0] = '0;
    span_end[1] = run;
    for (int e = 1; e < LANES; e++) begin
      run           = run + SPAN_W'(entry_lanes[e]);
      span_end[e+1] = run;
    end

    avail      = entry_valid[0] ? span_end[LANES] : '0;

    space      = (LQ_CNT_W + 1)'(LQ_DEPTH) - (LQ_CNT_W + 1)'(lq_count);
    plan_count = LANE_CNT_W'(LANES);
    if (SPAN_W'(plan_count) > avail) begin
      plan_count = LANE_CNT_W'(avail);
    end
    if ((LQ_CNT_W + 1)'(plan_count) > space) begin
      plan_count = LANE_CNT_W'(space);
    end

    // Lane j as taken from token e
    for (int e = 0; e < LANES; e++) begin
      for (int j = 0; j < LANES; j++) begin
        window_t                   head;
        logic    [TOK_LANES_W-1:0] index;
        lane_t                     lane;

        head = win_head[e];
        if (e == 0) begin
          index = cursor_r + TOK_LANES_W'(j);
        end else begin
          index = TOK_LANES_W'(SPAN_W'(j) - span_end[e]);
        end

        lane.has_line       = (head.ord.pieces != 2'd0);
        lane.row_first      = (index == '0);
        lane.row_last       = (index == head.lanes - TOK_LANES_W'(1));
        lane.meta.weight    = head.ord.weight;
        lane.meta.skip      = head.ord.skip;
        lane.meta.bag_first = head.ord.bag_first;
        lane.meta.bag_last  = head.ord.bag_last;
        lane.meta.bag_drop  = head.ord.bag_drop;
        lane.meta.job_last  = head.ord.job_last;
        lane.meta.slot      = head.ord.slot;
        lane.meta.seq       = head.ord.seq;
        if (index < TOK_LANES_W'(head.ord.count0)) begin
          lane.ch   = head.ord.ch0;
          lane.line = PART_W'(head.ord.line0) + PART_W'(index);
        end else begin
          lane.ch   = head.ord.ch1;
          lane.line = PART_W'(head.ord.line1) + PART_W'(index - TOK_LANES_W'(head.ord.count0));
        end
        lane_of[e][j] = lane;
      end
    end

    // Owner of each lane
    for (int j = 0; j < LANES; j++) begin
      plan_lane[j] = lane_of[0][j];
      for (int e = 1; e < LANES; e++) begin
        if (entry_valid[e] && SPAN_W'(j) >= span_end[e]) begin
          plan_lane[j] = lane_of[e][j];
        end
      end
    end

    // Pops and cursor for each plan count, the codes past four included so
    // that the select reads a defined entry
    for (int count = 0; count < PLAN_COUNTS; count++) begin
      pops_for[count] = '0;
      for (int e = 0; e < LANES; e++) begin
        if (entry_valid[e] && span_end[e+1] <= SPAN_W'(count)) begin
          pops_for[count] = LANE_CNT_W'(e + 1);
        end
      end
      cursor_for[count] = cursor_r + TOK_LANES_W'(count);
      for (int e = 1; e <= LANES; e++) begin
        if (pops_for[count] == LANE_CNT_W'(e)) begin
          cursor_for[count] = TOK_LANES_W'(SPAN_W'(count) - span_end[e]);
        end
      end
    end

    win_pop_count = pops_for[plan_count];
    cursor_nxt    = cursor_for[plan_count];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cursor_r <= '0;
    end else begin
      cursor_r <= cursor_nxt;
    end
  end

  // ==========================================================================
  // Lane queue
  // ==========================================================================
  logic  [     LANES-1:0][LANE_W-1:0] lq_head_raw;
  lane_t [     LANES-1:0]             lq_head;
  logic  [  LQ_DEPTH-1:0][LANE_W-1:0] lq_entries_raw;
  logic  [  LQ_DEPTH-1:0]             lq_occupied;
  logic  [  LQ_PTR_W-1:0]             lq_head_ptr;
  logic  [LANE_CNT_W-1:0]             issue_count;

  evn_rob_queue #(
      .WIDTH(LANE_W),
      .DEPTH(LQ_DEPTH),
      .PORTS(LANES)
  ) u_lanes (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_count(plan_count),
      .i_push_data (plan_lane),
      .i_pop_count (issue_count),
      .o_head_data (lq_head_raw),
      .o_entries   (lq_entries_raw),
      .o_occupied  (lq_occupied),
      .o_head      (lq_head_ptr),
      .o_count     (lq_count)
  );

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lq_head[j] = lq_head_raw[j];
    end
  end

  // ==========================================================================
  // Line valid bits
  // ==========================================================================
  logic [NUM_CHANNELS-1:0][PART_LINES-1:0] line_valid_r;
  logic [       LANES-1:0]                 lane_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_wr_valid[c]) begin
          line_valid_r[c][PART_W'(i_wr[c].line)] <= 1'b1;
        end
        for (int j = 0; j < LANES; j++) begin
          if (lane_issue[j] && lq_head[j].has_line && lq_head[j].ch == CH_W'(c)) begin
            line_valid_r[c][lq_head[j].line] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  // A lane issues once every lane ahead of it has issued and its line is
  // valid. The output queue has room for every group in flight, so nothing
  // read from the banks is ever held back.
  logic                                             fetch_valid_r;
  logic  [       LANES-1:0]                         fetch_mask_r;
  lane_t [       LANES-1:0]                         fetch_lane_r;
  logic                                             read_valid_r;
  logic  [       LANES-1:0]                         read_mask_r;
  lane_t [       LANES-1:0]                         read_lane_r;
  logic  [   OUT_CNT_W-1:0]                         out_count;
  logic                                             out_room;
  logic  [       LANES-1:0]                         lane_ready;
  logic  [NUM_CHANNELS-1:0][BANKS-1:0]              line_ren;
  logic  [NUM_CHANNELS-1:0][BANKS-1:0][BANK_AW-1:0] line_raddr;
  logic  [NUM_CHANNELS-1:0][      2:0]              line_free_nxt;
  logic  [             2:0]                         ord_free_nxt;

  // Two groups can be on their way to the output, one reading the banks and
  // one about to
  assign out_room = ((OUT_CNT_W + 1)'(out_count) + (OUT_CNT_W + 1)'(read_valid_r)
                     + (OUT_CNT_W + 1)'(fetch_valid_r) < (OUT_CNT_W + 1)'(OUT_DEPTH));

  // Every queue entry looks up its line, so the head pointer only selects
  // one bit per lane and stays out of the line valid lookup. Free entries are
  // masked by their occupancy bit, so their unwritten fields never reach issue.
  logic [LQ_DEPTH-1:0] entry_ok;

  always_comb begin
    for (int k = 0; k < LQ_DEPTH; k++) begin
      // Only the line fields of an entry are read here
      /* verilator lint_off UNUSEDSIGNAL */
      lane_t entry;
      /* verilator lint_on UNUSEDSIGNAL */
      logic  line_ok;
      entry   = lq_entries_raw[k];
      line_ok = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (entry.ch == CH_W'(c)) begin
          line_ok = line_valid_r[c][entry.line];
        end
      end
      entry_ok[k] = lq_occupied[k] && (!entry.has_line || line_ok);
    end
  end

  always_comb begin
    logic ahead;
    ahead = out_room;
    for (int j = 0; j < LANES; j++) begin
      lane_ready[j] = (LQ_CNT_W'(j) < lq_count) && entry_ok[lq_head_ptr+LQ_PTR_W'(j)];
      ahead         = ahead && lane_ready[j];
      lane_issue[j] = ahead;
    end

    issue_count = '0;
    for (int j = 0; j < LANES; j++) begin
      issue_count = issue_count + LANE_CNT_W'(lane_issue[j]);
    end
  end

  always_comb begin
    line_ren      = '0;
    line_raddr    = '0;
    line_free_nxt = '0;
    ord_free_nxt  = '0;
    for (int j = 0; j < LANES; j++) begin
      if (lane_issue[j] && lq_head[j].row_last) begin
        ord_free_nxt = ord_free_nxt + 3'd1;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (lane_issue[j] && lq_head[j].has_line && lq_head[j].ch == CH_W'(c)) begin
          line_free_nxt[c] = line_free_nxt[c] + 3'd1;
          for (int b = 0; b < BANKS; b++) begin
            if (lq_head[j].line[BANK_SEL_W-1:0] == BANK_SEL_W'(b)) begin
              line_ren[c][b]   = 1'b1;
              line_raddr[c][b] = lq_head[j].line[PART_W-1:BANK_SEL_W];
            end
          end
        end
      end
    end
  end

  // Bank read selects are registered, so every macro input is driven from a
  // flop and the issue decision does not reach the macro pins.
  logic [NUM_CHANNELS-1:0][BANKS-1:0]              line_ren_r;
  logic [NUM_CHANNELS-1:0][BANKS-1:0][BANK_AW-1:0] line_raddr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      fetch_mask_r  <= '0;
      line_ren_r    <= '0;
      read_valid_r  <= 1'b0;
      read_mask_r   <= '0;
      o_line_free   <= '0;
      o_ord_free    <= '0;
    end else begin
      fetch_valid_r <= lane_issue[0];
      fetch_mask_r  <= lane_issue;
      line_ren_r    <= line_ren;
      read_valid_r  <= fetch_valid_r;
      read_mask_r   <= fetch_mask_r;
      o_line_free   <= line_free_nxt;
      o_ord_free    <= ord_free_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    line_raddr_r <= line_raddr;
    if (lane_issue[0]) begin
      fetch_lane_r <= lq_head;
    end
    if (fetch_valid_r) begin
      read_lane_r <= fetch_lane_r;
    end
  end

  // ==========================================================================
  // Line banks
  // ==========================================================================
  logic [NUM_CHANNELS-1:0][BANKS-1:0][LINE_W-1:0] line_rdata;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_part
    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic wen;
      assign wen = i_wr_valid[c] && (i_wr[c].line[BANK_SEL_W-1:0] == BANK_SEL_W'(b));

      evn_ram_1r1w #(
          .WIDTH(LINE_W),
          .DEPTH(BANK_DEPTH)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_wen  (wen),
          .i_waddr(i_wr[c].line[PART_W-1:BANK_SEL_W]),
          .i_wdata(i_wr[c].data),
          .i_ren  (line_ren_r[c][b]),
          .i_raddr(line_raddr_r[c][b]),
          .o_rdata(line_rdata[c][b])
      );
    end
  end

  // ==========================================================================
  // Release output
  // ==========================================================================
  group_t group_in;
  group_t group_out;
  logic   out_empty;
  logic   out_full;
  logic   out_push;
  logic   out_pop;

  always_comb begin
    group_in.valid = read_mask_r;
    for (int j = 0; j < LANES; j++) begin
      lane_t    lane;
      rob_rel_t rel;
      lane          = read_lane_r[j];
      rel.has_line  = lane.has_line;
      rel.row_first = lane.row_first;
      rel.row_last  = lane.row_last;
      rel.weight    = lane.meta.weight;
      rel.skip      = lane.meta.skip;
      rel.bag_first = lane.meta.bag_first;
      rel.bag_last  = lane.meta.bag_last;
      rel.bag_drop  = lane.meta.bag_drop;
      rel.job_last  = lane.meta.job_last;
      rel.slot      = lane.meta.slot;
      rel.seq       = lane.meta.seq;
      rel.data      = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (lane.has_line && lane.ch == CH_W'(c)) begin
          rel.data = line_rdata[c][lane.line[BANK_SEL_W-1:0]];
        end
      end
      group_in.rel[j] = rel;
    end
  end

  evn_fifo #(
      .WIDTH(GROUP_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (out_push),
      .i_push_data(group_in),
      .o_full     (out_full),
      .i_pop      (out_pop),
      .o_pop_data (group_out),
      .o_empty    (out_empty),
      .o_count    (out_count)
  );

  // A group read from the banks goes straight out when the queue is empty,
  // which gives back the cycle of the registered bank selects. It is queued
  // only when it is not taken at once.
  assign out_push    = read_valid_r && !(out_empty && i_rel_ready);
  assign out_pop     = !out_empty && i_rel_ready;
  assign o_rel_valid = !out_empty ? group_out.valid : read_valid_r ? group_in.valid : '0;
  assign o_rel       = !out_empty ? group_out.rel : group_in.rel;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic               seq_seen_r;
  logic [  SEQ_W-1:0] seq_last_r;
  logic [ORD_CNT_W:0] tokens_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_seen_r <= 1'b0;
      seq_last_r <= '0;
      tokens_r   <= '0;
    end else begin
      tokens_r <= tokens_r + (ORD_CNT_W + 1)'(ord_push_count) - (ORD_CNT_W + 1)'(ord_free_nxt);
      for (int j = 0; j < LANES; j++) begin
        if (o_rel_valid[j] && i_rel_ready && o_rel[j].row_first) begin
          seq_seen_r <= 1'b1;
          seq_last_r <= o_rel[j].seq;
        end
      end
    end
  end

  initial begin
    assert (PART_LINES >= BANKS && PART_LINES == (1 << PART_W))
    else $fatal(1, "partition size must be a power of two of at least four lines");
    assert (ORDER_ENTRIES >= 2 * ORD_BANKS && ORDER_ENTRIES == (1 << (ORD_PTR_W - 1)))
    else $fatal(1, "order store must hold a power of two of at least eight entries");
  end

  // order entries outstanding never pass the order capacity
  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tokens_r <= (ORD_CNT_W + 1)'(ORDER_ENTRIES));
  for (genvar p = 0; p < 2; p++) begin : g_order_check_in
    a_order_pieces :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ord_valid[p] |-> i_ord[p].pieces != 2'd3);
  end
  a_window_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(win_count) + 32'(ord_inflight_r) <= WIN_DEPTH);

  // a returning line lands on a reserved, not yet valid line
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_wr_check
    a_write_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid[c] |-> !line_valid_r[c][PART_W'(i_wr[c].line)]);
    a_free_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_line_free[c] <= 3'd4);
  end

  // issued lanes hold lines written and not yet released, in distinct banks
  for (genvar j = 0; j < LANES; j++) begin : g_issue_check
    a_issue_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_issue[j] && lq_head[j].has_line |-> lane_ready[j]);
    for (genvar k = 0; k < j; k++) begin : g_pair
      a_issue_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_issue[j] && lq_head[j].has_line && lq_head[k].has_line
          && lq_head[j].ch == lq_head[k].ch
        |-> lq_head[j].line[BANK_SEL_W-1:0] != lq_head[k].line[BANK_SEL_W-1:0]);
    end
  end

  // release is a prefix, stable while stalled, and in token order
  a_rel_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_rel_valid + 1'b1) & o_rel_valid) == '0);
  a_rel_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|o_rel_valid) && !i_rel_ready |=> $stable(
      o_rel_valid
  ) && $stable(
      o_rel
  ));
  a_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_full || out_pop);
  a_ord_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ord_free <= 3'd4);

  for (genvar j = 0; j < LANES; j++) begin : g_order_check
    logic             expect_known;
    logic [SEQ_W-1:0] expect_seq;
    always_comb begin
      expect_known = seq_seen_r;
      expect_seq   = seq_last_r + SEQ_W'(1);
      for (int k = 0; k < j; k++) begin
        if (o_rel_valid[k] && o_rel[k].row_first) begin
          expect_known = 1'b1;
          expect_seq   = o_rel[k].seq + SEQ_W'(1);
        end
      end
    end
    a_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid[j] && o_rel[j].row_first && expect_known |-> o_rel[j].seq == expect_seq);
  end
`endif

endmodule

/* verilator lint_on PINCONNECTEMPTY */
