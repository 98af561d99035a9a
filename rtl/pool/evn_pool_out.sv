// ============================================================================
// evn_pool_out.sv : bag rounding and output beats
// ============================================================================

module evn_pool_out
  import evn_pkg::*;
  import evn_pool_pkg::*;
#(
    parameter int BAG_DEPTH = 4
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_bag_valid,
    input  bag_t                                i_bag,
    output logic      [$clog2(CHUNK_BEATS)-1:0] o_drain_beat,
    output logic                                o_drain_pop,
    input  acc_t      [         BEAT_ELEMS-1:0] i_drain,
    output logic                                o_bag_free,
    output logic                                o_vec_valid,
    output vec_beat_t                           o_vec,
    input  logic                                i_vec_ready
);

  localparam int ROUND_STAGES = 5;
  localparam int STAGES = ROUND_STAGES + 3;
  localparam int OUT_DEPTH = STAGES + 2;
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int BEAT_SEL_W = $clog2(CHUNK_BEATS);

  typedef struct packed {
    logic              job_end;
    logic              first;
    logic              last;
    logic [SLOT_W-1:0] slot;
  } beat_meta_t;

  // ==========================================================================
  // Bag records
  // ==========================================================================
  bag_t                           bag;
  logic [$clog2(BAG_DEPTH+1)-1:0] bag_count;
  logic                           bag_empty;
  logic                           bag_full;
  logic                           bag_pop;

  evn_fifo #(
      .WIDTH($bits(bag_t)),
      .DEPTH(BAG_DEPTH)
  ) u_bags (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_bag_valid),
      .i_push_data(i_bag),
      .o_full     (bag_full),
      .i_pop      (bag_pop),
      .o_pop_data (bag),
      .o_empty    (bag_empty),
      .o_count    (bag_count)
  );

  // ==========================================================================
  // Beat feeder
  // ==========================================================================
  // A beat enters the rounders only when the output FIFO has room for it and
  // every beat ahead of it, so the rounders never stall.
  logic       [    BEATS_W:0] beat_r;
  logic       [   STAGES-1:0] stage_valid_r;
  beat_meta_t [   STAGES-1:0] stage_meta_r;
  logic       [OUT_CNT_W-1:0] out_count;
  logic                       issue;
  logic                       data_beat;
  logic                       last_beat;
  beat_meta_t                 issue_meta;

  always_comb begin
    logic [OUT_CNT_W+1:0] pending;
    pending = (OUT_CNT_W + 2)'(out_count);
    for (int s = 0; s < STAGES; s++) begin
      pending = pending + (OUT_CNT_W + 2)'(stage_valid_r[s]);
    end
    issue              = !bag_empty && (pending < (OUT_CNT_W + 2)'(OUT_DEPTH));
    data_beat          = bag.has_bag && (beat_r < bag.beats);
    last_beat          = (beat_r == bag.beats - (BEATS_W + 1)'(1));

    issue_meta.job_end = !data_beat;
    issue_meta.first   = data_beat && (beat_r == '0);
    issue_meta.last    = data_beat && last_beat;
    issue_meta.slot    = bag.slot;

    o_drain_pop        = issue && data_beat && (last_beat || beat_r[BEAT_SEL_W-1:0] == '1);
    bag_pop            = issue && (!data_beat || (last_beat && !bag.job_end));
  end

  assign o_drain_beat = beat_r[BEAT_SEL_W-1:0];
  assign o_bag_free   = bag_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (bag_pop) begin
      beat_r <= '0;
    end else if (issue) begin
      beat_r <= beat_r + (BEATS_W + 1)'(1);
    end
  end

  // ==========================================================================
  // Rounders
  // ==========================================================================
  // The accumulators register o_drain_beat and then the lanes it selects, so
  // the elements arrive two cycles after the issue. The bias sum waits two
  // cycles with them.
  acc_t [BEAT_ELEMS-1:0]             element_r;
  acc_t                              bias_issue_r;
  acc_t                              bias_wait_r;
  acc_t                              bias_r;
  logic [BEAT_ELEMS-1:0][FP16_W-1:0] half;

  always_ff @(posedge i_clk) begin
    if (issue) begin
      bias_issue_r <= bag.bias_sum;
    end
    if (stage_valid_r[0]) begin
      bias_wait_r <= bias_issue_r;
    end
    if (stage_valid_r[1]) begin
      element_r <= i_drain;
      bias_r    <= bias_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[STAGES-2:0], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_meta_r <= {stage_meta_r[STAGES-2:0], issue_meta};
  end

  for (genvar e = 0; e < BEAT_ELEMS; e++) begin : g_round
    evn_pool_round u_round (
        .i_clk    (i_clk),
        .i_element(element_r[e]),
        .i_bias   (bias_r),
        .o_half   (half[e])
    );
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================
  // The head is held in its own register, so that o_vec and o_vec_valid leave
  // this stage from flops and the pooling unit's vector port keeps its output
  // budget for the wires beyond it. A beat pushed while the rest of the FIFO
  // is empty and the head is free or popped goes straight to the head, so the
  // queue keeps the timing of a plain FIFO of OUT_DEPTH entries.
  vec_beat_t                 out_beat;
  logic                      out_full;
  logic                      out_push;
  logic                      head_valid_r;
  vec_beat_t                 head_r;
  logic                      head_free;
  logic                      rest_push;
  logic                      rest_pop;
  vec_beat_t                 rest_head;
  logic                      rest_empty;
  logic                      rest_full;
  logic      [OUT_CNT_W-1:0] rest_count;

  always_comb begin
    out_beat.job_end = stage_meta_r[STAGES-1].job_end;
    out_beat.first   = stage_meta_r[STAGES-1].first;
    out_beat.last    = stage_meta_r[STAGES-1].last;
    out_beat.slot    = stage_meta_r[STAGES-1].slot;
    out_beat.data    = stage_meta_r[STAGES-1].job_end ? '0 : half;
  end

  assign out_push  = stage_valid_r[STAGES-1];
  assign head_free = !head_valid_r || i_vec_ready;
  assign rest_pop  = head_free && !rest_empty;
  assign rest_push = out_push && !(head_free && rest_empty);

  evn_fifo #(
      .WIDTH($bits(vec_beat_t)),
      .DEPTH(OUT_DEPTH - 1)
  ) u_out (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (rest_push),
      .i_push_data(out_beat),
      .o_full     (rest_full),
      .i_pop      (rest_pop),
      .o_pop_data (rest_head),
      .o_empty    (rest_empty),
      .o_count    (rest_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (head_free) begin
      head_valid_r <= !rest_empty || out_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_free) begin
      head_r <= rest_empty ? out_beat : rest_head;
    end
  end

  assign out_count   = OUT_CNT_W'(head_valid_r) + rest_count;
  assign out_full    = (out_count == OUT_CNT_W'(OUT_DEPTH));
  assign o_vec_valid = head_valid_r;
  assign o_vec       = head_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_bag_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bag_valid |-> !bag_full);
  a_out_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stage_valid_r[STAGES-1] |-> !out_full || i_vec_ready);
  a_rest_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rest_push |-> !rest_full || rest_pop);
  a_vec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vec_valid && !i_vec_ready |=> o_vec_valid && $stable(
      o_vec
  ));
  a_bag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(bag_count) <= BAG_DEPTH);
  a_bag_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !bag_empty && bag.has_bag |-> bag.beats != '0);
`endif

endmodule
