// ============================================================================
// evn_outwr.sv : pooled vector and completion record writer
// ============================================================================

// Unused outputs of shared modules are left open on purpose
/* verilator lint_off PINCONNECTEMPTY */

module evn_outwr
  import evn_pkg::*;
  import evn_host_pkg::*;
#(
    parameter int VEC_BURSTS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4 write master
    output logic                   o_m_axi_awvalid,
    input  logic                   i_m_axi_awready,
    output logic [   AXI_ID_W-1:0] o_m_axi_awid,
    output logic [HOST_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [            7:0] o_m_axi_awlen,
    output logic [            2:0] o_m_axi_awsize,
    output logic [            1:0] o_m_axi_awburst,
    output logic                   o_m_axi_wvalid,
    input  logic                   i_m_axi_wready,
    output logic [ AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                   o_m_axi_wlast,
    input  logic                   i_m_axi_bvalid,
    output logic                   o_m_axi_bready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [            1:0] i_m_axi_bresp,

    // Jobs, of which only some broadcast fields are used here
    input logic i_job_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic i_abort,

    // Pooled vectors
    input  logic      i_vec_valid,
    input  vec_beat_t i_vec,
    output logic      o_vec_ready,

    // Job summaries, in ring order
    input  logic     i_sum_valid,
    input  summary_t i_sum,
    output logic     o_sum_ready,

    // Check-stage summaries, final before the job's end beat
    input ecc_sum_t [JOB_SLOTS-1:0] i_ecc_sum,

    // Completion queue
    input  logic [HOST_ADDR_W-1:0] i_cq_base,
    input  logic [     RING_W-1:0] i_cq_size,
    input  logic [     RING_W-1:0] i_cq_head,
    output logic [     RING_W-1:0] o_cq_tail,

    // Events
    output logic o_slot_free,
    output logic o_job_done,
    output logic o_cq_error,
    output logic o_aborting
);

  localparam int AW_W = AXI_ID_W + HOST_ADDR_W + 8;
  localparam int W_W = AXI_DATA_W + 1;
  localparam int OUT_W = $clog2(VEC_BURSTS + 1);
  localparam logic [31:0] NO_POS = 32'hffff_ffff;

  // ==========================================================================
  // Job table
  // ==========================================================================
  logic      [JOB_SLOTS-1:0][HOST_ADDR_W-1:0] vec_addr_r;
  logic      [JOB_SLOTS-1:0][      DIM_W-1:0] dim_r;
  logic      [JOB_SLOTS-1:0][           31:0] tag_r;
  logic      [JOB_SLOTS-1:0][           31:0] ring_index_r;
  logic      [JOB_SLOTS-1:0]                  live_r;
  logic      [JOB_SLOTS-1:0]                  ended_r;
  logic      [JOB_SLOTS-1:0]                  verr_r;
  logic      [JOB_SLOTS-1:0]                  aborted_r;
  logic      [JOB_SLOTS-1:0][           31:0] bags_done_r;
  logic      [JOB_SLOTS-1:0][      OUT_W-1:0] owed_r;

  // ==========================================================================
  // Vector input
  // ==========================================================================
  logic                                       vin_valid;
  vec_beat_t                                  vin;
  logic                                       vin_pop;

  evn_skid #(
      .WIDTH($bits(vec_beat_t))
  ) u_vec_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_vec_valid),
      .o_ready(o_vec_ready),
      .i_data (i_vec),
      .o_valid(vin_valid),
      .i_ready(vin_pop),
      .o_data (vin)
  );

  // ==========================================================================
  // Write request sequencer
  // ==========================================================================
  logic                   aw_ready;
  logic                   aw_push;
  logic [       AW_W-1:0] aw_in;
  logic [       AW_W-1:0] aw_out;
  logic                   w_ready;
  logic                   w_push;
  logic [        W_W-1:0] w_in;
  logic [        W_W-1:0] w_out;
  logic                   vb_full;
  logic                   vb_push;
  logic                   rb_full;
  logic                   rb_push;

  logic                   in_vec_r;
  logic                   drop_vec_r;
  logic [            5:0] vec_left_r;
  logic [            5:0] burst_left_r;
  logic [BEAT_ADDR_W-1:0] beat_addr_r;

  logic                   vec_start;
  logic                   vec_drop;
  logic [            5:0] vec_beats;
  logic [BEAT_ADDR_W-1:0] beat_addr;
  logic [            5:0] vec_left;
  logic [            7:0] to_page;
  logic [            5:0] burst_len;
  logic                   burst_start;
  logic                   vec_step;
  logic                   rec_go;
  logic                   rec_ready;
  logic [     SLOT_W-1:0] vslot;
  logic [     SLOT_W-1:0] vslot_now;
  logic [     SLOT_W-1:0] cur_slot_r;
  logic [  JOB_SLOTS-1:0] issued_r;

  assign vslot = vin.slot;
  assign vslot_now = vec_start ? vslot : cur_slot_r;
  assign vec_start = vin_valid && !vin.job_end && !in_vec_r;
  assign vec_drop = vec_start ? aborted_r[vslot] : drop_vec_r;
  assign vec_beats = dim_r[vslot][9:4];
  assign beat_addr = vec_start ? vec_addr_r[vslot][HOST_ADDR_W-1:5] : beat_addr_r;
  assign vec_left = vec_start ? vec_beats : vec_left_r;
  assign to_page = 8'd128 - {1'b0, beat_addr[6:0]};
  assign burst_len = ({2'b0, vec_left} > to_page) ? to_page[5:0] : vec_left;
  assign burst_start = !vec_drop && (burst_left_r == '0);

  // Records go only between bursts, so W beats stay in AW order
  assign rec_go = rec_ready && (burst_left_r == '0) && !(in_vec_r && !drop_vec_r) &&
                  aw_ready && w_ready && !rb_full;

  always_comb begin
    vin_pop  = 1'b0;
    vec_step = 1'b0;
    aw_push  = 1'b0;
    w_push   = 1'b0;
    vb_push  = 1'b0;
    aw_in    = '0;
    w_in     = '0;
    if (rec_go) begin
      aw_push = 1'b1;
      w_push  = 1'b1;
    end else if (vin_valid && vin.job_end && !in_vec_r) begin
      vin_pop = 1'b1;
    end else if (vin_valid && vec_drop) begin
      vin_pop  = 1'b1;
      vec_step = 1'b1;
    end else if (vin_valid && w_ready && (!burst_start || (aw_ready && !vb_full))) begin
      vin_pop  = 1'b1;
      vec_step = 1'b1;
      w_push   = 1'b1;
      w_in     = {(burst_start ? (burst_len == 6'd1) : (burst_left_r == 6'd1)), vin.data};
      if (burst_start) begin
        aw_push = 1'b1;
        vb_push = 1'b1;
        aw_in   = {AWID_VEC, {beat_addr, 5'b0}, 8'(burst_len) - 8'd1};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_vec_r     <= 1'b0;
      drop_vec_r   <= 1'b0;
      vec_left_r   <= '0;
      burst_left_r <= '0;
    end else if (vec_step) begin
      in_vec_r   <= (vec_left != 6'd1);
      drop_vec_r <= vec_drop;
      vec_left_r <= vec_left - 6'd1;
      if (!vec_drop) begin
        burst_left_r <= (burst_start ? burst_len : burst_left_r) - 6'd1;
      end
    end
  end

  // Both next addresses are summed ahead of the start select
  logic [BEAT_ADDR_W-1:0] start_next;
  logic [BEAT_ADDR_W-1:0] beat_next;

  assign start_next = vec_addr_r[vslot][HOST_ADDR_W-1:5] + BEAT_ADDR_W'(1);
  assign beat_next  = beat_addr_r + BEAT_ADDR_W'(1);

  always_ff @(posedge i_clk) begin
    if (vec_step) begin
      beat_addr_r <= vec_start ? start_next : beat_next;
    end
  end

  // ==========================================================================
  // Completion record
  // ==========================================================================
  logic    [     RING_W-1:0] cq_wr_r;
  logic    [     RING_W-1:0] cq_wr_next;
  logic    [HOST_ADDR_W-1:0] cq_addr_r;
  logic                      cq_addr_ok_r;
  logic                      cq_full;
  logic    [     SLOT_W-1:0] rslot;
  logic    [           31:0] rec_status;
  status_e                   rec_code;
  logic                      rec_abort;
  logic    [ AXI_DATA_W-1:0] rec_data;
  logic                      merge_ok_r;

  assign rslot = i_sum.slot;
  assign cq_wr_next = ((cq_wr_r + RING_W'(1)) == i_cq_size) ? '0 : cq_wr_r + RING_W'(1);
  assign cq_full = (cq_wr_next == i_cq_head);
  assign rec_ready  = i_sum_valid && ended_r[rslot] && merge_ok_r && (owed_r[rslot] == '0) &&
                      !cq_full && cq_addr_ok_r;

  // Summary merge
  ecc_sum_t        ecc_head;
  logic            end_beat;
  logic            merge_take;
  logic            stage_ok_r;
  logic     [31:0] ecc_first_skip_r;
  logic     [31:0] ecc_abort_pos_r;
  logic     [31:0] ecc_skips_r;
  logic            ecc_aborted_r;
  logic     [31:0] ecc_first_skip;
  logic     [31:0] first_skip;
  logic     [31:0] merge_skips_r;
  logic     [31:0] merge_first_skip_r;
  logic            merge_skipped_r;
  logic            merge_ecc_skipped_r;
  status_e         merge_status_r;
  logic     [31:0] merge_abort_pos_r;

  assign ecc_head   = i_ecc_sum[rslot];
  assign end_beat   = vin_pop && vin.job_end && !in_vec_r && (vslot == rslot);

  // The merge takes two registered steps ahead of the record. The check
  // stage's summary is final once the job's end beat arrives, so a merge
  // started in the cycle of that beat or later, with the same summary at the
  // head throughout, is valid.
  assign merge_take = i_sum_valid && !rec_go && (ended_r[rslot] || end_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_ok_r <= 1'b0;
      merge_ok_r <= 1'b0;
    end else begin
      stage_ok_r <= merge_take;
      merge_ok_r <= stage_ok_r && i_sum_valid && !rec_go;
    end
  end

  // Check-stage positions count from the job's first index
  assign ecc_first_skip = (ecc_head.skip_count != '0) ? ecc_head.first_skip + i_sum.first_pos :
                                                         NO_POS;

  always_ff @(posedge i_clk) begin
    ecc_first_skip_r <= ecc_first_skip;
    ecc_abort_pos_r  <= ecc_head.abort_pos + i_sum.first_pos;
    ecc_skips_r      <= ecc_head.skip_count;
    ecc_aborted_r    <= ecc_head.aborted;
  end

  assign first_skip = (ecc_first_skip_r < i_sum.first_skip) ? ecc_first_skip_r : i_sum.first_skip;

  always_ff @(posedge i_clk) begin
    merge_skips_r       <= i_sum.skip_count + ecc_skips_r;
    merge_first_skip_r  <= first_skip;
    merge_skipped_r     <= (i_sum.skip_count != '0) || (ecc_skips_r != '0);
    merge_ecc_skipped_r <= (ecc_skips_r != '0);
    merge_status_r      <= ecc_aborted_r ? ST_ABORT_ECC : i_sum.status;
    merge_abort_pos_r   <= ecc_aborted_r ? ecc_abort_pos_r : i_sum.abort_pos;
  end

  // A host abort takes the status and position, but keeps the skips
  assign rec_abort = aborted_r[rslot];
  assign rec_code  = rec_abort ? ST_HOST_ABORT : merge_status_r;

  always_comb begin
    rec_status        = '0;
    rec_status[3:0]   = rec_code;
    rec_status[8]     = merge_skipped_r;
    rec_status[9]     = verr_r[rslot];
    rec_status[10]    = merge_ecc_skipped_r;
    rec_data          = '0;
    rec_data[31:0]    = rec_status;
    rec_data[63:32]   = tag_r[rslot];
    rec_data[95:64]   = bags_done_r[rslot];
    rec_data[127:96]  = merge_first_skip_r;
    rec_data[159:128] = merge_skips_r;
    rec_data[191:160] = rec_abort ? NO_POS : merge_abort_pos_r;
    rec_data[223:192] = ring_index_r[rslot];
  end

  assign o_sum_ready = rec_go;

  // The record address is one cycle behind the write pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cq_wr_r      <= '0;
      cq_addr_ok_r <= 1'b0;
    end else begin
      cq_addr_ok_r <= !rec_go;
      if (rec_go) begin
        cq_wr_r <= cq_wr_next;
      end
    end
  end

  logic [HOST_ADDR_W-1:0] cq_addr;

  evn_csel_add #(
      .WIDTH (HOST_ADDR_W),
      .PART_W(16)
  ) u_cq_addr (
      .i_a    (i_cq_base),
      .i_b    ({{(HOST_ADDR_W - RING_W - 5) {1'b0}}, cq_wr_r, 5'b0}),
      .i_carry(1'b0),
      .o_sum  (cq_addr),
      .o_carry()
  );

  always_ff @(posedge i_clk) begin
    cq_addr_r <= cq_addr;
  end

  // ==========================================================================
  // AW and W outputs
  // ==========================================================================
  logic [AW_W-1:0] aw_data;
  logic [ W_W-1:0] w_data;

  assign aw_data = rec_go ? {AWID_REC, cq_addr_r, 8'd0} : aw_in;
  assign w_data  = rec_go ? {1'b1, rec_data} : w_in;

  evn_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_push),
      .o_ready(aw_ready),
      .i_data (aw_data),
      .o_valid(o_m_axi_awvalid),
      .i_ready(i_m_axi_awready),
      .o_data (aw_out)
  );

  evn_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_push),
      .o_ready(w_ready),
      .i_data (w_data),
      .o_valid(o_m_axi_wvalid),
      .i_ready(i_m_axi_wready),
      .o_data (w_out)
  );

  assign o_m_axi_awid    = aw_out[AW_W-1-:AXI_ID_W];
  assign o_m_axi_awaddr  = aw_out[8+:HOST_ADDR_W];
  assign o_m_axi_awlen   = aw_out[7:0];
  assign o_m_axi_awsize  = 3'd5;
  assign o_m_axi_awburst = AXI_BURST_INCR;
  assign o_m_axi_wlast   = w_out[W_W-1];
  assign o_m_axi_wdata   = w_out[AXI_DATA_W-1:0];
  assign o_m_axi_wstrb   = '1;

  // ==========================================================================
  // Write responses
  // ==========================================================================
  logic                b_valid_r;
  logic [AXI_ID_W-1:0] b_id_r;
  logic                b_err_r;
  logic                b_take;
  logic                vb_empty;
  logic                rb_empty;
  logic [    SLOT_W:0] vb_head;
  logic [  SLOT_W-1:0] rb_head;
  logic                vec_resp;
  logic                rec_resp;
  logic [  SLOT_W-1:0] bslot;

  // Responses are always taken, so BREADY is low only in reset
  assign b_take = i_m_axi_bvalid && i_rst_n;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= b_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) begin
      b_id_r  <= i_m_axi_bid;
      b_err_r <= (i_m_axi_bresp != AXI_RESP_OKAY);
    end
  end

  assign o_m_axi_bready = i_rst_n;
  assign vec_resp = b_valid_r && (b_id_r == AWID_VEC);
  assign rec_resp = b_valid_r && (b_id_r == AWID_REC);
  assign bslot    = vb_head[SLOT_W-1:0];

  // Burst ledger: slot and whether the burst ends its vector
  evn_fifo #(
      .WIDTH(SLOT_W + 1),
      .DEPTH(VEC_BURSTS)
  ) u_vec_bursts (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (vb_push),
      .i_push_data({(burst_len == vec_left), vslot_now}),
      .o_full     (vb_full),
      .i_pop      (vec_resp),
      .o_pop_data (vb_head),
      .o_empty    (vb_empty),
      .o_count    ()
  );

  assign rb_push = rec_go;

  evn_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(JOB_SLOTS)
  ) u_rec_bursts (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rb_push),
      .i_push_data(rslot),
      .o_full     (rb_full),
      .i_pop      (rec_resp),
      .o_pop_data (rb_head),
      .o_empty    (rb_empty),
      .o_count    ()
  );

  // ==========================================================================
  // Per-slot bookkeeping
  // ==========================================================================
  logic [RING_W-1:0] cq_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_slot_r <= '0;
    end else if (vec_start) begin
      cur_slot_r <= vslot;
    end
  end

  // Next vector address of each slot
  logic [JOB_SLOTS-1:0][HOST_ADDR_W-1:0] vec_addr_next;

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_vec_addr
    evn_csel_add #(
        .WIDTH (HOST_ADDR_W),
        .PART_W(16)
    ) u_vec_addr (
        .i_a    (vec_addr_r[s]),
        .i_b    (HOST_ADDR_W'({dim_r[s], 1'b0})),
        .i_carry(1'b0),
        .o_sum  (vec_addr_next[s]),
        .o_carry()
    );
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (i_job_valid && (i_job.slot == SLOT_W'(s))) begin
        vec_addr_r[s]   <= i_job.output_addr;
        dim_r[s]        <= i_job.dim;
        tag_r[s]        <= i_job.job_tag;
        ring_index_r[s] <= i_job.ring_index;
      end else if (vec_step && vec_start && (vslot == SLOT_W'(s))) begin
        vec_addr_r[s] <= vec_addr_next[s];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r      <= '0;
      ended_r     <= '0;
      verr_r      <= '0;
      aborted_r   <= '0;
      bags_done_r <= '0;
      owed_r      <= '0;
      cq_tail_r   <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (i_job_valid && (i_job.slot == SLOT_W'(s))) begin
          live_r[s]      <= 1'b1;
          ended_r[s]     <= 1'b0;
          verr_r[s]      <= 1'b0;
          aborted_r[s]   <= i_abort;
          bags_done_r[s] <= '0;
        end else begin
          if (vin_pop && vin.job_end && !in_vec_r && (vslot == SLOT_W'(s))) begin
            ended_r[s] <= 1'b1;
          end
          if (vec_resp && (bslot == SLOT_W'(s))) begin
            if (b_err_r) begin
              verr_r[s] <= 1'b1;
            end
            if (vb_head[SLOT_W] && !aborted_r[s]) begin
              bags_done_r[s] <= bags_done_r[s] + 32'd1;
            end
          end
          if (i_abort && live_r[s] && !issued_r[s] && !(rec_go && (rslot == SLOT_W'(s)))) begin
            aborted_r[s] <= 1'b1;
          end
          if (rec_resp && (rb_head == SLOT_W'(s))) begin
            live_r[s]    <= 1'b0;
            aborted_r[s] <= 1'b0;
          end
        end
        owed_r[s] <= owed_r[s] + OUT_W'(vb_push && (vslot_now == SLOT_W'(s))) -
                     OUT_W'(vec_resp && (bslot == SLOT_W'(s)));
      end
      if (rec_resp) begin
        cq_tail_r <= ((cq_tail_r + RING_W'(1)) == i_cq_size) ? '0 : cq_tail_r + RING_W'(1);
      end
    end
  end

  // Records already issued are complete as far as an abort is concerned
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_r <= '0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (i_job_valid && (i_job.slot == SLOT_W'(s))) begin
          issued_r[s] <= 1'b0;
        end else if (rec_go && (rslot == SLOT_W'(s))) begin
          issued_r[s] <= 1'b1;
        end
      end
    end
  end

  assign o_cq_tail   = cq_tail_r;
  assign o_slot_free = rec_resp;
  assign o_job_done  = rec_resp && !b_err_r;
  assign o_cq_error  = rec_resp && b_err_r;
  assign o_aborting  = |(aborted_r & live_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      {o_m_axi_awid, o_m_axi_awaddr, o_m_axi_awlen}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
      {o_m_axi_wdata, o_m_axi_wlast}
  ));
  a_aw_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_axi_awvalid |-> ({1'b0, o_m_axi_awaddr[11:5]} + {1'b0, o_m_axi_awlen} < 9'd128 + 9'd1));
  a_vec_resp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_resp |-> !vb_empty);
  a_rec_resp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_resp |-> !rb_empty);
  a_bid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> (b_id_r <= AWID_REC));
  a_vec_first_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vec_start |-> vin.first);
  a_vec_last_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vec_step |-> (vin.last == (vec_left == 6'd1)));
  a_vec_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vin_pop |-> live_r[vslot]);
  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_go |-> live_r[rslot]);
  a_merge_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_go |-> (ecc_head == $past(
      ecc_head, 2
  )) && $stable(
      i_sum
  ));
  a_ecc_abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    merge_take && ecc_head.aborted |-> (ecc_head.skip_count == '0) && (i_sum.skip_count == '0));
`endif

endmodule

/* verilator lint_on PINCONNECTEMPTY */
