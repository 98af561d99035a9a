// ============================================================================
// evn_load.sv : AXI4 table load window
// ============================================================================

module evn_load
  import evn_pkg::*;
#(
    parameter int NUM_CHANNELS = 4,
    parameter int NUM_BANKS    = 16,
    parameter int WQ_DEPTH     = 64
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  amap_cfg_t                                   i_cfg,
    input  logic                                        i_init_done,
    input  logic                                        i_s_axi_awvalid,
    output logic                                        o_s_axi_awready,
    input  logic      [    AXI_ID_W-1:0]                i_s_axi_awid,
    input  logic      [  DEV_ADDR_W-1:0]                i_s_axi_awaddr,
    input  logic      [             7:0]                i_s_axi_awlen,
    input  logic      [             2:0]                i_s_axi_awsize,
    input  logic      [             1:0]                i_s_axi_awburst,
    input  logic                                        i_s_axi_wvalid,
    output logic                                        o_s_axi_wready,
    input  logic      [  AXI_DATA_W-1:0]                i_s_axi_wdata,
    input  logic      [  AXI_STRB_W-1:0]                i_s_axi_wstrb,
    input  logic                                        i_s_axi_wlast,
    output logic                                        o_s_axi_bvalid,
    input  logic                                        i_s_axi_bready,
    output logic      [    AXI_ID_W-1:0]                o_s_axi_bid,
    output logic      [             1:0]                o_s_axi_bresp,
    input  logic                                        i_s_axi_arvalid,
    output logic                                        o_s_axi_arready,
    input  logic      [    AXI_ID_W-1:0]                i_s_axi_arid,
    input  logic      [  DEV_ADDR_W-1:0]                i_s_axi_araddr,
    input  logic      [             7:0]                i_s_axi_arlen,
    input  logic      [             2:0]                i_s_axi_arsize,
    input  logic      [             1:0]                i_s_axi_arburst,
    output logic                                        o_s_axi_rvalid,
    input  logic                                        i_s_axi_rready,
    output logic      [    AXI_ID_W-1:0]                o_s_axi_rid,
    output logic      [  AXI_DATA_W-1:0]                o_s_axi_rdata,
    output logic      [             1:0]                o_s_axi_rresp,
    output logic                                        o_s_axi_rlast,
    output logic      [NUM_CHANNELS-1:0]                o_wr_valid,
    output wr_burst_t [NUM_CHANNELS-1:0]                o_wr,
    input  logic      [NUM_CHANNELS-1:0]                i_wr_credit,
    output logic      [NUM_CHANNELS-1:0][COUNTER_W-1:0] o_wr_enq_count
);

  localparam int CREDIT_W = $clog2(WQ_DEPTH + 1);
  localparam int RESP_DEPTH = 4;
  localparam int RESP_OWED_W = $clog2(RESP_DEPTH + 1);
  localparam logic [2:0] BEAT_SIZE = 3'd5;
  localparam int AW_W = AXI_ID_W + BURST_ADDR_W + 8 + 1;
  localparam int AR_W = AXI_ID_W + 8;
  localparam int B_W = AXI_ID_W + 2;
  localparam int COUNT_HALF = COUNTER_W / 2;

  typedef struct packed {
    logic [AXI_ID_W-1:0]     id;
    logic [BURST_ADDR_W-1:0] addr;
    logic [7:0]              len;
    logic                    error;
  } aw_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [7:0]          len;
  } ar_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } b_entry_t;

  // ==========================================================================
  // Write address
  // ==========================================================================
  aw_entry_t aw_in;
  aw_entry_t aw_head;
  logic      aw_head_valid;
  logic      aw_pop;

  // Writes are refused at acceptance when memory is not yet initialized
  assign aw_in.id = i_s_axi_awid;
  assign aw_in.addr = i_s_axi_awaddr[DEV_ADDR_W-1:5];
  assign aw_in.len = i_s_axi_awlen;
  assign aw_in.error = !i_init_done
                     || (i_s_axi_awburst != AXI_BURST_INCR)
                     || (i_s_axi_awsize != BEAT_SIZE);

  evn_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_s_axi_awvalid),
      .o_ready(o_s_axi_awready),
      .i_data (aw_in),
      .o_valid(aw_head_valid),
      .i_ready(aw_pop),
      .o_data (aw_head)
  );

  // ==========================================================================
  // Current burst
  // ==========================================================================
  logic                    cur_valid_r;
  logic [BURST_ADDR_W-1:0] cur_addr_r;
  logic [             7:0] cur_left_r;
  logic                    cur_error_r;
  logic [    AXI_ID_W-1:0] cur_id_r;
  logic [        CH_W-1:0] cur_ch_r;
  logic [        BG_W-1:0] cur_bg_r;
  logic [        BA_W-1:0] cur_ba_r;
  logic [       ROW_W-1:0] cur_row_r;
  logic [       COL_W-1:0] cur_col_r;
  logic [ RESP_OWED_W-1:0] owed_r;
  logic [NUM_CHANNELS-1:0] credit_nz_r;
  logic                    credit_ok;
  logic                    w_take;
  logic                    last_take;
  logic                    burst_free;
  logic                    b_pop;
  logic [BURST_ADDR_W-1:0] map_addr;
  logic [        CH_W-1:0] map_ch;
  logic [        BG_W-1:0] map_bg;
  logic [        BA_W-1:0] map_ba;
  logic [       ROW_W-1:0] map_row;
  logic [       COL_W-1:0] map_col;

  assign o_s_axi_wready = i_rst_n && cur_valid_r && (cur_error_r || credit_ok);
  assign w_take         = i_s_axi_wvalid && o_s_axi_wready;
  assign last_take      = w_take && (cur_left_r == 8'd0);
  assign burst_free     = !cur_valid_r || last_take;
  assign aw_pop         = aw_head_valid && burst_free && (owed_r < RESP_OWED_W'(RESP_DEPTH));
  assign map_addr       = aw_pop ? aw_head.addr : cur_addr_r + BURST_ADDR_W'(1);

  always_comb begin
    credit_ok = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(cur_ch_r) == c) begin
        credit_ok = credit_nz_r[c];
      end
    end
  end

  evn_addr_map #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_BANKS   (NUM_BANKS)
  ) u_map (
      .i_cfg (i_cfg),
      .i_addr(map_addr),
      .o_ch  (map_ch),
      .o_bg  (map_bg),
      .o_ba  (map_ba),
      .o_row (map_row),
      .o_col (map_col)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r <= 1'b0;
    end else if (aw_pop) begin
      cur_valid_r <= 1'b1;
    end else if (last_take) begin
      cur_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_pop) begin
      cur_left_r  <= aw_head.len;
      cur_error_r <= aw_head.error;
      cur_id_r    <= aw_head.id;
    end else if (w_take) begin
      cur_left_r <= cur_left_r - 8'd1;
    end
    if (aw_pop || w_take) begin
      cur_addr_r <= map_addr;
      cur_ch_r   <= map_ch;
      cur_bg_r   <= map_bg;
      cur_ba_r   <= map_ba;
      cur_row_r  <= map_row;
      cur_col_r  <= map_col;
    end
  end

  // ==========================================================================
  // Channel push and credits
  // ==========================================================================
  logic      [NUM_CHANNELS-1:0]                push;
  logic      [NUM_CHANNELS-1:0]                wr_valid_r;
  wr_burst_t                                   wr_r;
  logic      [NUM_CHANNELS-1:0][ CREDIT_W-1:0] credit_r;
  logic      [NUM_CHANNELS-1:0][COUNTER_W-1:0] enq_count_r;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      push[c] = w_take && !cur_error_r && (int'(cur_ch_r) == c);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r  <= '0;
      credit_r    <= {NUM_CHANNELS{CREDIT_W'(WQ_DEPTH)}};
      credit_nz_r <= '1;
      enq_count_r <= '0;
    end else begin
      wr_valid_r <= push;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        credit_r[c]    <= credit_r[c] - CREDIT_W'(push[c]) + CREDIT_W'(i_wr_credit[c]);
        credit_nz_r[c] <= (credit_r[c] - CREDIT_W'(push[c]) + CREDIT_W'(i_wr_credit[c])) != '0;
        // The halves count apart, the high half when the low half is all ones
        if (wr_valid_r[c]) begin
          enq_count_r[c][COUNT_HALF-1:0] <= enq_count_r[c][COUNT_HALF-1:0] + COUNT_HALF'(1);
          enq_count_r[c][COUNTER_W-1:COUNT_HALF] <= enq_count_r[c][COUNTER_W-1:COUNT_HALF]
              + (COUNTER_W - COUNT_HALF)'(&enq_count_r[c][COUNT_HALF-1:0]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_take) begin
      wr_r.bg   <= cur_bg_r;
      wr_r.ba   <= cur_ba_r;
      wr_r.row  <= cur_row_r;
      wr_r.col  <= cur_col_r;
      wr_r.data <= i_s_axi_wdata;
      wr_r.mask <= i_s_axi_wstrb;
    end
  end

  assign o_wr_valid     = wr_valid_r & {NUM_CHANNELS{i_rst_n}};
  assign o_wr           = {NUM_CHANNELS{wr_r}};
  assign o_wr_enq_count = enq_count_r;

  // ==========================================================================
  // Write response
  // ==========================================================================
  // The response is queued one cycle after the last beat, when that beat is
  // already at the channel, so it never overtakes its data.
  logic                                b_push_r;
  b_entry_t                            b_push_data_r;
  b_entry_t                            b_head;
  logic                                b_empty;
  logic                                b_full;
  logic     [$clog2(RESP_DEPTH+1)-1:0] b_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_push_r <= 1'b0;
      owed_r   <= '0;
    end else begin
      b_push_r <= last_take;
      owed_r   <= owed_r + RESP_OWED_W'(aw_pop) - RESP_OWED_W'(b_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (last_take) begin
      b_push_data_r.id   <= cur_id_r;
      b_push_data_r.resp <= cur_error_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  evn_fifo #(
      .WIDTH(B_W),
      .DEPTH(RESP_DEPTH)
  ) u_b_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (b_push_r),
      .i_push_data(b_push_data_r),
      .o_full     (b_full),
      .i_pop      (b_pop),
      .o_pop_data (b_head),
      .o_empty    (b_empty),
      .o_count    (b_count)
  );

  assign o_s_axi_bvalid = i_rst_n && !b_empty;
  assign o_s_axi_bid    = b_head.id;
  assign o_s_axi_bresp  = b_head.resp;
  assign b_pop          = o_s_axi_bvalid && i_s_axi_bready;

  // ==========================================================================
  // Reads answer with SLVERR
  // ==========================================================================
  ar_entry_t                ar_in;
  ar_entry_t                ar_head;
  logic                     ar_head_valid;
  logic                     ar_pop;
  logic                     rd_active_r;
  logic      [         7:0] rd_left_r;
  logic      [AXI_ID_W-1:0] rd_id_r;
  logic                     r_take;

  assign ar_in.id  = i_s_axi_arid;
  assign ar_in.len = i_s_axi_arlen;

  evn_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_s_axi_arvalid),
      .o_ready(o_s_axi_arready),
      .i_data (ar_in),
      .o_valid(ar_head_valid),
      .i_ready(ar_pop),
      .o_data (ar_head)
  );

  assign o_s_axi_rvalid = i_rst_n && rd_active_r;
  assign o_s_axi_rid    = rd_id_r;
  assign o_s_axi_rdata  = '0;
  assign o_s_axi_rresp  = AXI_RESP_SLVERR;
  assign o_s_axi_rlast  = (rd_left_r == 8'd0);
  assign r_take         = o_s_axi_rvalid && i_s_axi_rready;
  assign ar_pop         = ar_head_valid && (!rd_active_r || (r_take && o_s_axi_rlast));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
    end else if (ar_pop) begin
      rd_active_r <= 1'b1;
    end else if (r_take && o_s_axi_rlast) begin
      rd_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_pop) begin
      rd_left_r <= ar_head.len;
      rd_id_r   <= ar_head.id;
    end else if (r_take) begin
      rd_left_r <= rd_left_r - 8'd1;
    end
  end

  // Address, size and burst type of a read do not change its answer, and
  // the byte offset of a write is aligned away.
  logic unused_inputs;
  assign unused_inputs = ^{i_s_axi_araddr, i_s_axi_arsize, i_s_axi_arburst, i_s_axi_awaddr[4:0],
                           b_full, b_count};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    a_credit_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r[c] <= CREDIT_W'(WQ_DEPTH));
    a_push_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) push[c] |-> credit_r[c] != '0);
    a_credit_nz :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_nz_r[c] == (credit_r[c] != '0));
  end
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_valid_r));
  a_owed_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(owed_r) <= RESP_DEPTH);
  a_b_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_push_r |-> !b_full);
  a_wlast_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_take |-> (i_s_axi_wlast == (cur_left_r == 8'd0)));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_bvalid && !i_s_axi_bready |=> o_s_axi_bvalid && $stable(
      {o_s_axi_bid, o_s_axi_bresp}
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_s_axi_rvalid && !i_s_axi_rready
    |=> o_s_axi_rvalid && $stable(
      {o_s_axi_rid, o_s_axi_rlast}
  ));
  a_reset_quiet :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !(o_s_axi_awready || o_s_axi_wready || o_s_axi_arready
                   || o_s_axi_bvalid || o_s_axi_rvalid || (|o_wr_valid)));
`endif

endmodule
