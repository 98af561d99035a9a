// ============================================================================
// evn_fetch.sv : index fetcher and host read master
// ============================================================================

// Unused outputs of shared modules are left open on purpose
/* verilator lint_off PINCONNECTEMPTY */

module evn_fetch
  import evn_pkg::*;
  import evn_host_pkg::*;
#(
    parameter int OFFS_BEATS = 64,
    parameter int IDX_BEATS  = 128,
    parameter int WGT_BEATS  = 64,
    parameter int BAG_DEPTH  = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 read master
    output logic                   o_m_axi_arvalid,
    input  logic                   i_m_axi_arready,
    output logic [   AXI_ID_W-1:0] o_m_axi_arid,
    output logic [HOST_ADDR_W-1:0] o_m_axi_araddr,
    output logic [            7:0] o_m_axi_arlen,
    output logic [            2:0] o_m_axi_arsize,
    output logic [            1:0] o_m_axi_arburst,
    input  logic                   i_m_axi_rvalid,
    output logic                   o_m_axi_rready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [            1:0] i_m_axi_rresp,
    input  logic                   i_m_axi_rlast,

    // Descriptor reads for the ring
    input  logic                   i_desc_ar_valid,
    input  logic [HOST_ADDR_W-1:0] i_desc_ar_addr,
    output logic                   o_desc_ar_grant,
    output logic                   o_desc_r_valid,
    output logic [ AXI_DATA_W-1:0] o_desc_r_data,
    output logic                   o_desc_r_err,
    output logic                   o_desc_r_last,

    // Jobs, of which only some broadcast fields are used here
    input logic i_job_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_abort,

    // Check-stage stop of a job under the abort policy
    input logic              i_stop_valid,
    input logic [SLOT_W-1:0] i_stop_slot,

    // Tokens
    output logic   [1:0] o_tok_valid,
    output token_t [1:0] o_tok,
    input  logic         i_tok_ready,

    // Finished jobs, in ring order
    output logic     o_sum_valid,
    output summary_t o_sum,
    input  logic     i_sum_ready,

    output logic o_busy
);

  localparam int AR_W = AXI_ID_W + HOST_ADDR_W + 8;

  // Requester index, equal to the ARID of the stream
  localparam int REQ_DESC = int'(ARID_DESC);
  localparam int REQ_OFFS = int'(ARID_OFFS);
  localparam int REQ_IDX = int'(ARID_IDX);
  localparam int REQ_WGT = int'(ARID_WGT);
  localparam int TOK_W = 2 + 2 * $bits(token_t);

  // ==========================================================================
  // Job table
  // ==========================================================================
  logic [JOB_SLOTS-1:0][HOST_ADDR_W-1:0] offs_addr_r;
  logic [JOB_SLOTS-1:0][HOST_ADDR_W-1:0] idx_addr_r;
  logic [JOB_SLOTS-1:0][HOST_ADDR_W-1:0] wgt_addr_r;
  logic [JOB_SLOTS-1:0][           31:0] bags_r;
  logic [JOB_SLOTS-1:0][           31:0] rows_r;
  logic [JOB_SLOTS-1:0]                  weighted_r;
  logic [JOB_SLOTS-1:0]                  policy_r;
  logic [JOB_SLOTS-1:0]                  desc_err_r;
  logic [JOB_SLOTS-1:0][            2:0] idx_lane;
  logic [JOB_SLOTS-1:0][            3:0] wgt_lane;

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      offs_addr_r[i_job.slot] <= i_job.offsets_addr;
      idx_addr_r[i_job.slot]  <= i_job.indices_addr;
      wgt_addr_r[i_job.slot]  <= i_job.weights_addr;
      bags_r[i_job.slot]      <= i_job.num_bags;
      rows_r[i_job.slot]      <= i_job.table_rows;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weighted_r <= '0;
      policy_r   <= '0;
      desc_err_r <= '0;
    end else if (i_job_valid) begin
      weighted_r[i_job.slot] <= i_job.weighted;
      policy_r[i_job.slot]   <= i_job.abort_policy;
      desc_err_r[i_job.slot] <= i_job.desc_error;
    end
  end

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      idx_lane[s] = idx_addr_r[s][4:2];
      wgt_lane[s] = wgt_addr_r[s][4:1];
    end
  end

  // ==========================================================================
  // Slot state
  // ==========================================================================
  logic [JOB_SLOTS-1:0] live_r;
  logic [JOB_SLOTS-1:0] killed_r;
  logic [JOB_SLOTS-1:0] host_abort_r;
  logic [JOB_SLOTS-1:0] dispatch;
  logic [JOB_SLOTS-1:0] retire;
  logic [JOB_SLOTS-1:0] gen_kill;
  logic [JOB_SLOTS-1:0] stop_kill;
  logic [JOB_SLOTS-1:0] live_next;
  logic                 stop_valid_r;
  logic [   SLOT_W-1:0] stop_slot_r;

  assign live_next = (live_r | dispatch) & ~retire;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      dispatch[s] = i_job_valid && (i_job.slot == SLOT_W'(s));
    end
  end

  // The stop comes from the far side of the reorder buffer, so it is
  // registered first. It ends the job as a kill does and is dropped for a
  // slot that is not live, so that it cannot reach a later job.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_valid_r <= 1'b0;
      stop_slot_r  <= '0;
    end else begin
      stop_valid_r <= i_stop_valid;
      stop_slot_r  <= i_stop_slot;
    end
  end

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      stop_kill[s] = stop_valid_r && (stop_slot_r == SLOT_W'(s)) && live_r[s];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= '0;
      killed_r     <= '0;
      host_abort_r <= '0;
    end else begin
      live_r <= live_next;
      if (i_abort) begin
        killed_r     <= (killed_r & ~dispatch) | gen_kill | stop_kill | live_next;
        host_abort_r <= (host_abort_r & ~dispatch) | live_next;
      end else begin
        killed_r     <= (killed_r & ~dispatch) | gen_kill | stop_kill;
        host_abort_r <= host_abort_r & ~dispatch;
      end
    end
  end

  assign o_busy = |live_r;

  // ==========================================================================
  // Read data input stage
  // ==========================================================================
  logic                  r_valid_r;
  logic [  AXI_ID_W-1:0] r_id_r;
  logic [AXI_DATA_W-1:0] r_data_r;
  logic                  r_err_r;
  logic                  r_last_r;
  logic                  r_take;

  // Every read is issued with room reserved for its data, so R is never
  // stalled and RREADY is low only in reset.
  assign r_take = i_m_axi_rvalid && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= r_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_take) begin
      r_id_r   <= i_m_axi_rid;
      r_data_r <= i_m_axi_rdata;
      r_err_r  <= (i_m_axi_rresp != AXI_RESP_OKAY);
      r_last_r <= i_m_axi_rlast;
    end
  end

  assign o_m_axi_rready = i_rst_n;

  assign o_desc_r_valid = r_valid_r && (r_id_r == ARID_DESC);
  assign o_desc_r_data  = r_data_r;
  assign o_desc_r_err   = r_err_r;
  assign o_desc_r_last  = r_last_r;

  // ==========================================================================
  // Read address arbitration
  // ==========================================================================
  logic [            3:0]                  ar_req;
  logic [            3:0]                  ar_grant;
  logic [            1:0]                  ar_grant_idx;
  logic                                    ar_ready;
  logic [            3:0][HOST_ADDR_W-1:0] ar_addr;
  logic [            3:0][            7:0] ar_len;
  logic [       AR_W-1:0]                  ar_in;
  logic [       AR_W-1:0]                  ar_out;
  logic [            3:0]                  ar_take;

  logic                                    off_ar_valid;
  logic [HOST_ADDR_W-1:0]                  off_ar_addr;
  logic [            7:0]                  off_ar_len;
  logic                                    idx_ar_valid;
  logic [HOST_ADDR_W-1:0]                  idx_ar_addr;
  logic [            7:0]                  idx_ar_len;
  logic                                    wgt_ar_valid;
  logic [HOST_ADDR_W-1:0]                  wgt_ar_addr;
  logic [            7:0]                  wgt_ar_len;

  assign ar_req  = {wgt_ar_valid, idx_ar_valid, off_ar_valid, i_desc_ar_valid};
  assign ar_addr = {wgt_ar_addr, idx_ar_addr, off_ar_addr, i_desc_ar_addr};
  assign ar_len  = {wgt_ar_len, idx_ar_len, off_ar_len, 8'd1};
  assign ar_take = ar_grant & {4{ar_ready}};

  evn_rr_arb #(
      .N(4)
  ) u_ar_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (ar_req),
      .i_take     (ar_ready),
      .o_grant    (ar_grant),
      .o_grant_idx(ar_grant_idx)
  );

  // Stream index equals its ARID
  assign ar_in = {AXI_ID_W'(ar_grant_idx), ar_addr[ar_grant_idx], ar_len[ar_grant_idx]};

  evn_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid((|ar_req) && ar_ready),
      .o_ready(ar_ready),
      .i_data (ar_in),
      .o_valid(o_m_axi_arvalid),
      .i_ready(i_m_axi_arready),
      .o_data (ar_out)
  );

  assign o_m_axi_arid    = ar_out[AR_W-1-:AXI_ID_W];
  assign o_m_axi_araddr  = ar_out[8+:HOST_ADDR_W];
  assign o_m_axi_arlen   = ar_out[7:0];
  assign o_m_axi_arsize  = 3'd5;
  assign o_m_axi_arburst = AXI_BURST_INCR;
  assign o_desc_ar_grant = ar_take[REQ_DESC];

  // ==========================================================================
  // Offsets and bags
  // ==========================================================================
  logic                 stream_start;
  logic                 stream_limit;
  logic                 stream_close;
  logic [   SLOT_W-1:0] stream_slot;
  logic [         31:0] stream_pos;
  logic                 stream_weighted;
  logic                 idx_idle;
  logic                 wgt_idle;
  logic                 bag_valid;
  bag_t                 bag_head;
  logic                 bag_pop;
  logic [JOB_SLOTS-1:0] bags_busy;

  evn_fetch_bags #(
      .OFFS_BEATS(OFFS_BEATS),
      .BAG_DEPTH (BAG_DEPTH)
  ) u_bags (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dispatch       (dispatch),
      .i_offs_addr      (offs_addr_r),
      .i_bags           (bags_r),
      .i_weighted       (weighted_r),
      .i_desc_err       (desc_err_r),
      .i_killed         (killed_r),
      .o_ar_valid       (off_ar_valid),
      .o_ar_addr        (off_ar_addr),
      .o_ar_len         (off_ar_len),
      .i_ar_grant       (ar_take[REQ_OFFS]),
      .i_r_valid        (r_valid_r && (r_id_r == ARID_OFFS)),
      .i_r_data         (r_data_r),
      .i_r_err          (r_err_r),
      .i_r_last         (r_last_r),
      .o_stream_start   (stream_start),
      .o_stream_limit   (stream_limit),
      .o_stream_close   (stream_close),
      .o_stream_slot    (stream_slot),
      .o_stream_pos     (stream_pos),
      .o_stream_weighted(stream_weighted),
      .i_idx_idle       (idx_idle),
      .i_wgt_idle       (wgt_idle),
      .o_bag_valid      (bag_valid),
      .o_bag            (bag_head),
      .i_bag_pop        (bag_pop),
      .o_busy           (bags_busy)
  );

  // ==========================================================================
  // Index stream
  // ==========================================================================
  logic [AXI_DATA_W-1:0] idx_land_data;
  logic [    SLOT_W-1:0] idx_land_slot;
  logic [           7:0] idx_land_oor;
  logic                  idx_head_valid;
  logic [AXI_DATA_W-1:0] idx_head_data;
  logic [           7:0] idx_head_oor;
  logic                  idx_head_err;
  logic [    SLOT_W-1:0] idx_head_slot;
  logic                  idx_next_valid;
  logic [AXI_DATA_W-1:0] idx_next_data;
  logic [           7:0] idx_next_oor;
  logic                  idx_next_err;
  logic [    SLOT_W-1:0] idx_next_slot;
  logic                  idx_pop;
  logic [ JOB_SLOTS-1:0] idx_busy;

  // Range check as the beat lands, off the token path
  always_comb begin
    for (int k = 0; k < 8; k++) begin
      idx_land_oor[k] = (idx_land_data[k*32+:32] >= rows_r[idx_land_slot]);
    end
  end

  evn_fetch_stream #(
      .DEPTH     (IDX_BEATS),
      .BURSTS    (IDX_BEATS / 2),
      .EXTRA_W   (8),
      .ELEM_SHIFT(2)
  ) u_idx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (stream_start),
      .i_start_slot(stream_slot),
      .i_start_base(idx_addr_r[stream_slot]),
      .i_start_pos ({1'b0, stream_pos}),
      .i_limit     (stream_limit),
      .i_limit_pos ({1'b0, stream_pos}),
      .i_close     (stream_close),
      .o_idle      (idx_idle),
      .i_dead      (killed_r),
      .o_ar_valid  (idx_ar_valid),
      .o_ar_addr   (idx_ar_addr),
      .o_ar_len    (idx_ar_len),
      .i_ar_grant  (ar_take[REQ_IDX]),
      .i_r_valid   (r_valid_r && (r_id_r == ARID_IDX)),
      .i_r_data    (r_data_r),
      .i_r_err     (r_err_r),
      .i_r_last    (r_last_r),
      .o_land_data (idx_land_data),
      .o_land_slot (idx_land_slot),
      .i_land_extra(idx_land_oor),
      .o_head_valid(idx_head_valid),
      .o_head_data (idx_head_data),
      .o_head_extra(idx_head_oor),
      .o_head_err  (idx_head_err),
      .o_head_slot (idx_head_slot),
      .o_next_valid(idx_next_valid),
      .o_next_data (idx_next_data),
      .o_next_extra(idx_next_oor),
      .o_next_err  (idx_next_err),
      .o_next_slot (idx_next_slot),
      .i_pop       (idx_pop),
      .o_busy      (idx_busy)
  );

  // ==========================================================================
  // Weight stream
  // ==========================================================================
  logic                  wgt_head_valid;
  logic [AXI_DATA_W-1:0] wgt_head_data;
  logic                  wgt_head_err;
  logic [    SLOT_W-1:0] wgt_head_slot;
  logic                  wgt_next_valid;
  logic [AXI_DATA_W-1:0] wgt_next_data;
  logic                  wgt_next_err;
  logic [    SLOT_W-1:0] wgt_next_slot;
  logic                  wgt_pop;
  logic [ JOB_SLOTS-1:0] wgt_busy;

  evn_fetch_stream #(
      .DEPTH     (WGT_BEATS),
      .BURSTS    (WGT_BEATS / 2),
      .EXTRA_W   (1),
      .ELEM_SHIFT(1)
  ) u_wgt (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (stream_start && stream_weighted),
      .i_start_slot(stream_slot),
      .i_start_base(wgt_addr_r[stream_slot]),
      .i_start_pos ({1'b0, stream_pos}),
      .i_limit     (stream_limit && stream_weighted),
      .i_limit_pos ({1'b0, stream_pos}),
      .i_close     (stream_close && stream_weighted),
      .o_idle      (wgt_idle),
      .i_dead      (killed_r),
      .o_ar_valid  (wgt_ar_valid),
      .o_ar_addr   (wgt_ar_addr),
      .o_ar_len    (wgt_ar_len),
      .i_ar_grant  (ar_take[REQ_WGT]),
      .i_r_valid   (r_valid_r && (r_id_r == ARID_WGT)),
      .i_r_data    (r_data_r),
      .i_r_err     (r_err_r),
      .i_r_last    (r_last_r),
      .o_land_data (),
      .o_land_slot (),
      .i_land_extra(1'b0),
      .o_head_valid(wgt_head_valid),
      .o_head_data (wgt_head_data),
      .o_head_extra(),
      .o_head_err  (wgt_head_err),
      .o_head_slot (wgt_head_slot),
      .o_next_valid(wgt_next_valid),
      .o_next_data (wgt_next_data),
      .o_next_extra(),
      .o_next_err  (wgt_next_err),
      .o_next_slot (wgt_next_slot),
      .i_pop       (wgt_pop),
      .o_busy      (wgt_busy)
  );

  // ==========================================================================
  // Token generator
  // ==========================================================================
  logic     [       1:0] gen_tok_valid;
  token_t   [       1:0] gen_tok;
  logic                  tok_ready;
  logic                  kill;
  logic     [SLOT_W-1:0] kill_slot;
  logic                  done;
  summary_t              done_sum;
  logic                  done_ready;
  logic     [ TOK_W-1:0] tok_out;
  logic                  tok_out_valid;

  evn_fetch_gen u_gen (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bag_valid     (bag_valid),
      .i_bag           (bag_head),
      .o_bag_pop       (bag_pop),
      .i_idx_head_valid(idx_head_valid),
      .i_idx_head_data (idx_head_data),
      .i_idx_head_oor  (idx_head_oor),
      .i_idx_head_err  (idx_head_err),
      .i_idx_head_slot (idx_head_slot),
      .i_idx_next_valid(idx_next_valid),
      .i_idx_next_data (idx_next_data),
      .i_idx_next_oor  (idx_next_oor),
      .i_idx_next_err  (idx_next_err),
      .i_idx_next_slot (idx_next_slot),
      .o_idx_pop       (idx_pop),
      .i_wgt_head_valid(wgt_head_valid),
      .i_wgt_head_data (wgt_head_data),
      .i_wgt_head_err  (wgt_head_err),
      .i_wgt_head_slot (wgt_head_slot),
      .i_wgt_next_valid(wgt_next_valid),
      .i_wgt_next_data (wgt_next_data),
      .i_wgt_next_err  (wgt_next_err),
      .i_wgt_next_slot (wgt_next_slot),
      .o_wgt_pop       (wgt_pop),
      .i_weighted      (weighted_r),
      .i_policy        (policy_r),
      .i_killed        (killed_r),
      .i_host_abort    (host_abort_r),
      .i_idx_lane      (idx_lane),
      .i_wgt_lane      (wgt_lane),
      .o_tok_valid     (gen_tok_valid),
      .o_tok           (gen_tok),
      .i_tok_ready     (tok_ready),
      .o_kill          (kill),
      .o_kill_slot     (kill_slot),
      .o_done          (done),
      .o_done_sum      (done_sum),
      .i_done_ready    (done_ready)
  );

  always_comb begin
    gen_kill = '0;
    if (kill) begin
      gen_kill[kill_slot] = 1'b1;
    end
  end

  evn_skid #(
      .WIDTH(TOK_W)
  ) u_tok_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(gen_tok_valid[0]),
      .o_ready(tok_ready),
      .i_data ({gen_tok_valid, gen_tok}),
      .o_valid(tok_out_valid),
      .i_ready(i_tok_ready),
      .o_data (tok_out)
  );

  assign o_tok_valid = tok_out_valid ? tok_out[TOK_W-1-:2] : 2'b00;
  assign o_tok       = tok_out[TOK_W-3:0];

  // ==========================================================================
  // Retirement
  // ==========================================================================
  // A job leaves only when no read of it is left in any stream, so that its
  // slot can be reused without stale beats.
  logic                  ret_full;
  logic                  ret_empty;
  summary_t              ret_head;
  logic                  ret_drained;
  logic     [SLOT_W-1:0] ret_slot;

  assign ret_slot    = ret_head.slot;
  assign ret_drained = !bags_busy[ret_slot] && !idx_busy[ret_slot] && !wgt_busy[ret_slot];
  assign done_ready  = !ret_full;

  evn_fifo #(
      .WIDTH($bits(summary_t)),
      .DEPTH(JOB_SLOTS)
  ) u_retire (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (done),
      .i_push_data(done_sum),
      .o_full     (ret_full),
      .i_pop      (o_sum_valid && i_sum_ready),
      .o_pop_data (ret_head),
      .o_empty    (ret_empty),
      .o_count    ()
  );

  assign o_sum_valid = !ret_empty && ret_drained;
  assign o_sum       = ret_head;

  always_comb begin
    retire = '0;
    if (o_sum_valid && i_sum_ready) begin
      retire[ret_slot] = 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid && $stable(
      {o_m_axi_arid, o_m_axi_araddr, o_m_axi_arlen}
  ));
  a_ar_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_arvalid |-> ({1'b0, o_m_axi_araddr[11:5]} + {1'b0, o_m_axi_arlen} < 9'd128 + 9'd1));
  a_rid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> (r_id_r <= ARID_WGT));
  a_dispatch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !live_r[i_job.slot]);
  a_done_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done |-> live_r[done_sum.slot]);
  a_tok_lane1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tok_valid[1] |-> o_tok_valid[0]);
  a_tok_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|o_tok_valid) && !i_tok_ready |=> (o_tok_valid == $past(
      o_tok_valid
  )) && $stable(
      o_tok
  ));
  a_sum_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sum_valid && !i_sum_ready |=> o_sum_valid && $stable(
      o_sum
  ));
  a_stop_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_valid |-> live_r[i_stop_slot]);

  // Job ends sent per slot, one per job whether it was stopped or not
  logic [JOB_SLOTS-1:0] last_sent_r;
  logic [JOB_SLOTS-1:0] last_take;

  always_comb begin
    last_take = '0;
    for (int k = 0; k < 2; k++) begin
      if (o_tok_valid[k] && i_tok_ready && o_tok[k].job_last) begin
        last_take[o_tok[k].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_sent_r <= '0;
    end else begin
      last_sent_r <= (last_sent_r & ~dispatch) | last_take;
    end
  end

  a_one_job_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (last_take & last_sent_r) == '0);
  a_last_before_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sum_valid && i_sum_ready |-> last_sent_r[ret_slot]);
  a_token_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tok_valid[0] |-> live_r[o_tok[0].slot]);
`endif

endmodule

/* verilator lint_on PINCONNECTEMPTY */
