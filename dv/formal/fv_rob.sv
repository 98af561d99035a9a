// ============================================================================
// fv_rob.sv : formal harness for the reorder buffer
// ============================================================================

module fv_rob
  import evn_pkg::*;
#(
    parameter int ROB_LINES     = 8,
    parameter int ORDER_CREDITS = 8,
    parameter int CHECK_W       = 8,
    parameter int STALL_BOUND   = 8,
    parameter bit STEADY        = 1'b0
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic    [     1:0] i_ord_valid,
    input order_t  [     1:0] i_ord,
    input logic    [     0:0] i_wr_valid,
    input rob_wr_t [     0:0] i_wr,
    input logic               i_rel_ready
);

  localparam int NUM_CHANNELS = 1;
  localparam int PART_W = $clog2(ROB_LINES);
  localparam int CREDIT_W = PART_W + 1;
  localparam int ORD_CNT_W = $clog2(ORDER_CREDITS + 1);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  logic [             2:0]      ord_free;
  logic [NUM_CHANNELS-1:0][2:0] line_free;
  logic [   ROB_PORTS-1:0]      rel_valid;
  rel_t [   ROB_PORTS-1:0]      rel;
  order_t  [             1:0]   ord;
  rob_wr_t [             0:0]   wr;

  evn_rob #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ROB_LINES   (ROB_LINES)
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

  fv_rob_sva #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ROB_LINES   (ROB_LINES),
      .TOKENS      (16),
      .CHECK_W     (CHECK_W),
      .DATA_DEPTH  (16),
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
  logic   [   PART_W-1:0]               alloc_r;
  logic   [   PART_W-1:0]               free_ptr_r;
  logic   [  CREDIT_W-1:0]              lines_out_r;
  logic   [ ORD_CNT_W-1:0]              ord_out_r;
  logic   [    SEQ_W-1:0]               seq_r;
  logic   [  CHECK_W-1:0]               pos_r;
  logic   [ROB_LINES-1:0][CHECK_W-1:0]  line_pos_r;
  logic   [ROB_LINES-1:0]               reserved_r;
  logic   [ROB_LINES-1:0]               written_r;
  logic   [          1:0]               push_count;
  order_t [          1:0]               push_ord;
  logic   [          1:0][NBURST_W:0]   need;
  logic   [  CREDIT_W:0]                need_total;
  logic   [ROB_LINES-1:0]               reserve_now;
  logic   [ROB_LINES-1:0]               free_now;
  logic   [ROB_LINES-1:0][CHECK_W-1:0]  pos_now;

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
    need_total = (CREDIT_W + 1)'(need[0]) + (CREDIT_W + 1)'(need[1]);
  end

  // Order entries are built here from the free shape fields (pieces and
  // burst counts), so that the fields the proof fixes drop out of the model.
  always_comb begin
    logic [SEQ_W-1:0]  seq;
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
        seq  = seq + 1'b1;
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

endmodule
