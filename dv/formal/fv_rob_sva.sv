// ============================================================================
// fv_rob_sva.sv : reorder-buffer release order and loss checker
// ============================================================================

module fv_rob_sva
  import evn_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int ROB_LINES    = 1024,
    parameter int TOKENS       = 1024,
    parameter int CHECK_W      = LINE_W,
    parameter int TAG_W        = SEQ_W,
    parameter int DATA_DEPTH   = 32,
    parameter int STALL_BOUND  = 16
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input logic     [             1:0]      i_ord_valid,
    input order_t   [             1:0]      i_ord,
    input logic     [             2:0]      o_ord_free,
    input logic     [NUM_CHANNELS-1:0][2:0] o_line_free,
    input logic     [NUM_CHANNELS-1:0]      i_wr_valid,
    input rob_wr_t  [NUM_CHANNELS-1:0]      i_wr,
    input logic     [   ROB_PORTS-1:0]      o_rel_valid,
    input rob_rel_t [   ROB_PORTS-1:0]      o_rel,
    input logic                             i_rel_ready
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================
  localparam int LANES = ROB_PORTS;
  localparam int PART_LINES = ROB_LINES / NUM_CHANNELS;
  localparam int PART_W = $clog2(PART_LINES);
  localparam int TOK_W = $clog2(TOKENS);
  localparam int DATA_W = $clog2(DATA_DEPTH);
  localparam int LANE_COUNT_W = NBURST_W + 1;

  typedef struct packed {
    logic [1:0]              pieces;
    logic [CH_W-1:0]         ch0;
    logic [PART_W-1:0]       line0;
    logic [NBURST_W-1:0]     count0;
    logic [CH_W-1:0]         ch1;
    logic [PART_W-1:0]       line1;
    logic [LANE_COUNT_W-1:0] lanes;
    logic [FP16_W-1:0]       weight;
    logic                    skip;
    logic                    bag_first;
    logic                    bag_last;
    logic                    bag_drop;
    logic                    job_last;
    logic [SLOT_W-1:0]       slot;
    logic [SEQ_W-1:0]        seq;
  } token_t;

  typedef struct packed {
    logic              has_line;
    logic              row_first;
    logic              row_last;
    logic              split;
    logic [CH_W-1:0]   ch;
    logic [PART_W-1:0] line;
    logic [FP16_W-1:0] weight;
    logic              skip;
    logic              bag_first;
    logic              bag_last;
    logic              bag_drop;
    logic              job_last;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
  } lane_t;

  function automatic token_t make_token(input order_t ord);
    token_t                    token;
    logic   [LANE_COUNT_W-1:0] total;
    total = LANE_COUNT_W'(ord.count0);
    if (ord.pieces == 2'd2) begin
      total = total + LANE_COUNT_W'(ord.count1);
    end
    if (ord.pieces == 2'd0 || total == '0) begin
      total = LANE_COUNT_W'(1);
    end
    token.pieces    = ord.pieces;
    token.ch0       = ord.ch0;
    token.line0     = PART_W'(ord.line0);
    token.count0    = ord.count0;
    token.ch1       = ord.ch1;
    token.line1     = PART_W'(ord.line1);
    token.lanes     = total;
    token.weight    = ord.weight;
    token.skip      = ord.skip;
    token.bag_first = ord.bag_first;
    token.bag_last  = ord.bag_last;
    token.bag_drop  = ord.bag_drop;
    token.job_last  = ord.job_last;
    token.slot      = ord.slot;
    token.seq       = ord.seq;
    return token;
  endfunction

  // ==========================================================================
  // Started flag
  // ==========================================================================
  // Checks wait one cycle past reset so that the shadow state is defined.
  logic live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Token shadow
  // ==========================================================================
  token_t [      TOKENS-1:0] token_mem_r;
  logic   [         TOK_W:0] token_wr_r;
  logic   [         TOK_W:0] token_rd_r;
  logic   [LANE_COUNT_W-1:0] lane_index_r;
  logic   [         TOK_W:0] token_rd_nxt;
  logic   [LANE_COUNT_W-1:0] lane_index_nxt;
  logic   [             1:0] push_count;
  order_t [             1:0] push_ord;
  lane_t  [       LANES-1:0] expect_lane;
  logic   [       LANES-1:0] expect_known;
  logic   [       LANES-1:0] take;

  always_comb begin
    push_count  = 2'(i_ord_valid[0]) + 2'(i_ord_valid[1]);
    push_ord[0] = i_ord_valid[0] ? i_ord[0] : i_ord[1];
    push_ord[1] = i_ord[1];
    take        = i_rel_ready ? o_rel_valid : '0;
  end

  // expected lanes at the release port, walked across token boundaries
  always_comb begin
    logic   [         TOK_W:0] slot_ptr;
    logic   [LANE_COUNT_W-1:0] index;
    token_t                    token;
    lane_t                     lane;
    slot_ptr = token_rd_r;
    index    = lane_index_r;
    token_rd_nxt   = token_rd_r;
    lane_index_nxt = lane_index_r;
    for (int j = 0; j < LANES; j++) begin
      token           = token_mem_r[TOK_W'(slot_ptr)];
      expect_known[j] = (slot_ptr != token_wr_r);
      lane.has_line   = (token.pieces != 2'd0);
      lane.row_first  = (index == '0);
      lane.row_last   = (index == token.lanes - LANE_COUNT_W'(1));
      lane.split      = (token.pieces == 2'd2);
      lane.weight     = token.weight;
      lane.skip       = token.skip;
      lane.bag_first  = token.bag_first;
      lane.bag_last   = token.bag_last;
      lane.bag_drop   = token.bag_drop;
      lane.job_last   = token.job_last;
      lane.slot       = token.slot;
      lane.seq        = token.seq;
      if (index < LANE_COUNT_W'(token.count0)) begin
        lane.ch   = token.ch0;
        lane.line = token.line0 + PART_W'(index);
      end else begin
        lane.ch   = token.ch1;
        lane.line = token.line1 + PART_W'(index - LANE_COUNT_W'(token.count0));
      end
      expect_lane[j] = lane;
      if (o_rel_valid[j]) begin
        if (lane.row_last) begin
          slot_ptr = slot_ptr + 1'b1;
          index    = '0;
        end else begin
          index = index + LANE_COUNT_W'(1);
        end
        if (take[j]) begin
          token_rd_nxt   = slot_ptr;
          lane_index_nxt = index;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_wr_r   <= '0;
      token_rd_r   <= '0;
      lane_index_r <= '0;
    end else begin
      token_wr_r   <= token_wr_r + (TOK_W + 1)'(push_count);
      token_rd_r   <= token_rd_nxt;
      lane_index_r <= lane_index_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < 2; p++) begin
      if (p < 32'(push_count)) begin
        token_mem_r[TOK_W'(token_wr_r+(TOK_W+1)'(p))] <= make_token(push_ord[p]);
      end
    end
  end

  // ==========================================================================
  // Line shadow
  // ==========================================================================
  // A line is reserved when its order entry is pushed, written by a return
  // and freed by the line credit. Credits free lines in allocation order, so
  // the data of each freed line is queued for the lane that releases it.
  logic [NUM_CHANNELS-1:0][PART_LINES-1:0]              reserved_r;
  logic [NUM_CHANNELS-1:0][PART_LINES-1:0]              written_r;
  logic [NUM_CHANNELS-1:0][PART_LINES-1:0][CHECK_W-1:0] line_data_r;
  logic [NUM_CHANNELS-1:0][    PART_W-1:0]              free_ptr_r;
  logic [NUM_CHANNELS-1:0][PART_LINES-1:0]              reserve_now;
  logic [NUM_CHANNELS-1:0][PART_LINES-1:0]              free_now;
  logic [NUM_CHANNELS-1:0]                              reserve_clash;
  logic [NUM_CHANNELS-1:0]                              free_bad;
  logic [NUM_CHANNELS-1:0]                              write_bad;

  always_comb begin
    reserve_now   = '0;
    reserve_clash = '0;
    for (int p = 0; p < 2; p++) begin
      if (p < 32'(push_count) && push_ord[p].pieces != 2'd0) begin
        for (int k = 0; k < MAX_REC_BURSTS; k++) begin
          if (k < 32'(push_ord[p].count0)) begin
            if (reserved_r[push_ord[p].ch0][PART_W'(push_ord[p].line0)+PART_W'(k)]
                || reserve_now[push_ord[p].ch0][PART_W'(push_ord[p].line0)+PART_W'(k)]) begin
              reserve_clash[push_ord[p].ch0] = 1'b1;
            end
            reserve_now[push_ord[p].ch0][PART_W'(push_ord[p].line0)+PART_W'(k)] = 1'b1;
          end
          if (push_ord[p].pieces == 2'd2 && k < 32'(push_ord[p].count1)) begin
            if (reserved_r[push_ord[p].ch1][PART_W'(push_ord[p].line1)+PART_W'(k)]
                || reserve_now[push_ord[p].ch1][PART_W'(push_ord[p].line1)+PART_W'(k)]) begin
              reserve_clash[push_ord[p].ch1] = 1'b1;
            end
            reserve_now[push_ord[p].ch1][PART_W'(push_ord[p].line1)+PART_W'(k)] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    free_now  = '0;
    free_bad  = '0;
    write_bad = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < LANES; k++) begin
        if (k < 32'(o_line_free[c])) begin
          free_now[c][free_ptr_r[c]+PART_W'(k)] = 1'b1;
          if (!written_r[c][free_ptr_r[c]+PART_W'(k)]) begin
            free_bad[c] = 1'b1;
          end
        end
      end
      if (o_line_free[c] > 3'(LANES)) begin
        free_bad[c] = 1'b1;
      end
      if (i_wr_valid[c] && (!reserved_r[c][PART_W'(i_wr[c].line)]
                            || written_r[c][PART_W'(i_wr[c].line)])) begin
        write_bad[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      written_r  <= '0;
      free_ptr_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        reserved_r[c] <= (reserved_r[c] & ~free_now[c]) | reserve_now[c];
        written_r[c]  <= written_r[c] & ~free_now[c];
        if (i_wr_valid[c]) begin
          written_r[c][PART_W'(i_wr[c].line)] <= 1'b1;
        end
        free_ptr_r[c] <= free_ptr_r[c] + PART_W'(o_line_free[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_wr_valid[c]) begin
        line_data_r[c][PART_W'(i_wr[c].line)] <= i_wr[c].data[CHECK_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Freed-line data queues
  // ==========================================================================
  logic [NUM_CHANNELS-1:0][CHECK_W-1:0] data_mem_r  [DATA_DEPTH];
  logic [NUM_CHANNELS-1:0][   DATA_W:0] data_wr_r;
  logic [NUM_CHANNELS-1:0][   DATA_W:0] data_rd_r;
  logic [NUM_CHANNELS-1:0][   DATA_W:0] data_rd_nxt;
  logic [       LANES-1:0]              data_bad;
  logic [       LANES-1:0]              lane_bad;
  logic [NUM_CHANNELS-1:0]              data_short;

  always_comb begin
    logic [NUM_CHANNELS-1:0][DATA_W:0] ptr;
    ptr         = data_rd_r;
    data_rd_nxt = data_rd_r;
    data_bad    = '0;
    lane_bad    = '0;
    data_short  = '0;
    for (int j = 0; j < LANES; j++) begin
      if (o_rel_valid[j]) begin
        if (!expect_known[j]
            || o_rel[j].has_line != expect_lane[j].has_line
            || o_rel[j].row_first != expect_lane[j].row_first
            || o_rel[j].row_last != expect_lane[j].row_last
            || o_rel[j].weight[TAG_W-1:0] != expect_lane[j].weight[TAG_W-1:0]
            || o_rel[j].skip != expect_lane[j].skip
            || o_rel[j].bag_first != expect_lane[j].bag_first
            || o_rel[j].bag_last != expect_lane[j].bag_last
            || o_rel[j].bag_drop != expect_lane[j].bag_drop
            || o_rel[j].job_last != expect_lane[j].job_last
            || o_rel[j].slot != expect_lane[j].slot
            || o_rel[j].seq[TAG_W-1:0] != expect_lane[j].seq[TAG_W-1:0]) begin
          lane_bad[j] = 1'b1;
        end
        if (expect_lane[j].has_line) begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if (expect_lane[j].ch == CH_W'(c)) begin
              if (ptr[c] == data_wr_r[c]) begin
                data_short[c] = 1'b1;
              end else if (o_rel[j].data[CHECK_W-1:0] != data_mem_r[DATA_W'(ptr[c])][c]) begin
                data_bad[j] = 1'b1;
              end
              ptr[c] = ptr[c] + 1'b1;
            end
          end
        end
      end
      if (take[j]) begin
        data_rd_nxt = ptr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_wr_r <= '0;
      data_rd_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        data_wr_r[c] <= data_wr_r[c] + (DATA_W + 1)'(o_line_free[c]);
      end
      data_rd_r <= data_rd_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < LANES; k++) begin
        if (k < 32'(o_line_free[c])) begin
          data_mem_r[DATA_W'(data_wr_r[c]+(DATA_W+1)'(k))][c]
            <= line_data_r[c][free_ptr_r[c]+PART_W'(k)];
        end
      end
    end
  end

  // ==========================================================================
  // Order credits
  // ==========================================================================
  logic [TOK_W:0] ord_out_r;
  logic           ord_free_bad;

  assign ord_free_bad = (TOK_W + 1)'(o_ord_free) > ord_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ord_out_r <= '0;
    end else begin
      ord_out_r <= ord_out_r + (TOK_W + 1)'(push_count) - (TOK_W + 1)'(o_ord_free);
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================
  // Once every reserved line has been written and the consumer is ready,
  // a token still held must be released within STALL_BOUND cycles.
  logic [$clog2(STALL_BOUND+1)-1:0] stall_r;
  logic                             all_written;
  logic                             held;

  assign all_written = (reserved_r & ~written_r) == '0;
  assign held = (token_rd_r != token_wr_r) && all_written && i_rel_ready && (o_rel_valid == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !held) begin
      stall_r <= '0;
    end else if (int'(stall_r) < STALL_BOUND) begin
      stall_r <= stall_r + 1'b1;
    end
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  logic split_out;
  logic four_out;
  logic empty_out;

  always_comb begin
    split_out = 1'b0;
    empty_out = 1'b0;
    for (int j = 0; j < LANES; j++) begin
      if (take[j] && expect_known[j] && expect_lane[j].split && o_rel[j].row_last) begin
        split_out = 1'b1;
      end
      if (take[j] && !o_rel[j].has_line) begin
        empty_out = 1'b1;
      end
    end
    four_out = &take;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifdef FORMAL
  // each property once as a single clocked expression
  ap_lane_order :
  assert property (@(posedge i_clk) !(i_rst_n && live_r) || lane_bad == '0);
  ap_lane_data :
  assert property (@(posedge i_clk) !(i_rst_n && live_r) || data_bad == '0);
  ap_data_count :
  assert property (@(posedge i_clk) !(i_rst_n && live_r) || data_short == '0);
  ap_free_written :
  assert property (@(posedge i_clk) !(i_rst_n && live_r) || free_bad == '0);
  ap_ord_free :
  assert property (@(posedge i_clk) !(i_rst_n && live_r) || !ord_free_bad);
  ap_progress :
  assert property (@(posedge i_clk) !(i_rst_n && live_r) || int'(stall_r) < STALL_BOUND || !held);

  cp_split :
  cover property (@(posedge i_clk) i_rst_n && live_r && split_out);
  cp_empty :
  cover property (@(posedge i_clk) i_rst_n && live_r && empty_out);
  cp_four :
  cover property (@(posedge i_clk) i_rst_n && live_r && four_out);
`else
  // environment rules, checked in simulation
  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r |-> reserve_clash == '0);
  a_write_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r |-> write_bad == '0);

  // release in order, lossless, none before written
  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r && (o_rel_valid != '0)
    |-> lane_bad == '0);
  a_lane_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r && (o_rel_valid != '0)
    |-> data_bad == '0 && data_short == '0);
  a_free_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r && (o_line_free != '0)
    |-> free_bad == '0);
  a_ord_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r |-> !ord_free_bad);
  a_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held [* STALL_BOUND] |=> !held);

  c_split :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_out);
  c_empty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) empty_out);
  c_four :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) four_out);
`endif

endmodule
