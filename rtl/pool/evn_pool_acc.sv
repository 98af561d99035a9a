// ============================================================================
// evn_pool_acc.sv : exact accumulators and drain buffer
// ============================================================================

module evn_pool_acc
  import evn_pkg::*;
  import evn_pool_pkg::*;
#(
    parameter int MAX_CHUNKS  = 4,
    parameter int SLICE_LANES = 16
) (
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  logic                                                           i_step,
    input  logic                                                           i_rotate,
    input  logic                                                           i_first,
    input  logic                                                           i_last,
    input  logic                                                           i_close,
    input  logic                                                           i_keep,
    input  logic                                                           i_job_last,
    input  logic  [             SLOT_W-1:0]                                i_slot,
    input  logic  [           CHUNKS_W-1:0]                                i_chunks,
    input  logic  [              BEATS_W:0]                                i_beats,
    input  logic  [              PIPES-1:0]                                i_present,
    input  logic  [              PIPES-1:0][CHUNK_ELEMS-1:0][NIBBLE_W-1:0] i_q,
    input  logic  [              PIPES-1:0][   WINDOW_W-1:0]               i_unit,
    input  prep_t [              PIPES-1:0]                                i_prep,
    output logic                                                           o_bag_valid,
    output bag_t                                                           o_bag,
    input  logic  [$clog2(CHUNK_BEATS)-1:0]                                i_drain_beat,
    input  logic                                                           i_drain_pop,
    output acc_t  [         BEAT_ELEMS-1:0]                                o_drain
);

  localparam int SLICES = CHUNK_ELEMS / SLICE_LANES;
  localparam int BEAT_LANES = SLICE_LANES / CHUNK_BEATS;

  // ==========================================================================
  // Element slices
  // ==========================================================================
  // The elements are split into identical slices of SLICE_LANES lanes, so
  // that the layout places one slice many times. Each drain beat takes
  // BEAT_LANES adjacent elements from every slice: element
  // BEAT_ELEMS * b + BEAT_LANES * g + h is lane BEAT_LANES * b + h of slice g.
  // The beat select thus stays inside each slice, and no wide mux gathers the
  // slices' outputs.
  lane_prep_t [PIPES-1:0] lane_prep;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      lane_prep[p].segment = i_prep[p].segment;
      lane_prep[p].a_inf   = i_prep[p].a_inf;
      lane_prep[p].a_neg   = i_prep[p].a_neg;
    end
  end

  for (genvar g = 0; g < SLICES; g++) begin : g_slice
    logic [PIPES-1:0][SLICE_LANES-1:0][NIBBLE_W-1:0] q;

    always_comb begin
      for (int p = 0; p < PIPES; p++) begin
        for (int i = 0; i < SLICE_LANES; i++) begin
          q[p][i] = i_q[p][(i/BEAT_LANES)*BEAT_ELEMS+g*BEAT_LANES+i%BEAT_LANES];
        end
      end
    end

    evn_pool_acc_slice #(
        .MAX_CHUNKS(MAX_CHUNKS),
        .LANES     (SLICE_LANES)
    ) u_slice (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_step      (i_step),
        .i_rotate    (i_rotate),
        .i_close     (i_close),
        .i_keep      (i_keep),
        .i_chunks    (i_chunks),
        .i_present   (i_present),
        .i_q         (q),
        .i_unit      (i_unit),
        .i_prep      (lane_prep),
        .i_drain_beat(i_drain_beat),
        .i_drain_pop (i_drain_pop),
        .o_drain     (o_drain[g*BEAT_LANES+:BEAT_LANES])
    );
  end

  // ==========================================================================
  // Bias stage
  // ==========================================================================
  typedef struct packed {
    logic              step;
    logic              first;
    logic              last;
    logic              close;
    logic              keep;
    logic              job_last;
    logic [SLOT_W-1:0] slot;
    logic [BEATS_W:0]  beats;
  } control_t;

  typedef struct packed {
    logic nan;
    logic pinf;
    logic ninf;
  } flags_t;

  control_t                        ctrl_r;
  logic     [PIPES-1:0][ACC_W-1:0] bias_term_r;
  flags_t                          bias_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r.step <= 1'b0;
    end else begin
      ctrl_r.step <= i_step;
    end
  end

  always_ff @(posedge i_clk) begin
    ctrl_r.first    <= i_first;
    ctrl_r.last     <= i_last;
    ctrl_r.close    <= i_close;
    ctrl_r.keep     <= i_keep;
    ctrl_r.job_last <= i_job_last;
    ctrl_r.slot     <= i_slot;
    ctrl_r.beats    <= i_beats;
  end

  always_ff @(posedge i_clk) begin
    flags_t bias_flags;
    for (int p = 0; p < PIPES; p++) begin
      bias_term_r[p] <= i_present[p] ? i_prep[p].bias_term : '0;
    end

    bias_flags = '0;
    for (int p = 0; p < PIPES; p++) begin
      if (i_present[p]) begin
        bias_flags.nan  = bias_flags.nan || i_prep[p].row_nan;
        bias_flags.pinf = bias_flags.pinf || (i_prep[p].c_inf && !i_prep[p].c_neg);
        bias_flags.ninf = bias_flags.ninf || (i_prep[p].c_inf && i_prep[p].c_neg);
      end
    end
    bias_flags_r <= bias_flags;
  end

  // ==========================================================================
  // Bias sum and bag flags
  // ==========================================================================
  acc_t bias_r;
  acc_t bias_nxt;

  always_comb begin
    bias_nxt = bias_r;
    if (ctrl_r.step && ctrl_r.first) begin
      bias_nxt      = accumulate(bias_r, bias_term_r[0], bias_term_r[1]);
      bias_nxt.nan  = bias_nxt.nan || bias_flags_r.nan;
      bias_nxt.pinf = bias_nxt.pinf || bias_flags_r.pinf;
      bias_nxt.ninf = bias_nxt.ninf || bias_flags_r.ninf;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bias_r <= '0;
    end else if (ctrl_r.step && ctrl_r.last && ctrl_r.close) begin
      bias_r <= '0;
    end else begin
      bias_r <= bias_nxt;
    end
  end

  // ==========================================================================
  // Bag record
  // ==========================================================================
  // The record is registered. The reader's queue then takes it at the edge
  // that writes the bag's last drain chunk, because the slices' input stage
  // delays their update by the same cycle.
  logic bag_valid_r;
  bag_t bag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bag_valid_r <= 1'b0;
    end else begin
      bag_valid_r <= ctrl_r.step && ctrl_r.last && (ctrl_r.keep || ctrl_r.job_last);
    end
  end

  always_ff @(posedge i_clk) begin
    bag_r.has_bag  <= ctrl_r.keep;
    bag_r.job_end  <= ctrl_r.job_last;
    bag_r.slot     <= ctrl_r.slot;
    bag_r.beats    <= ctrl_r.beats;
    bag_r.bias_sum <= bias_nxt;
  end

  assign o_bag_valid = bag_valid_r;
  assign o_bag       = bag_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  if (CHUNK_ELEMS % SLICE_LANES != 0 || SLICE_LANES % CHUNK_BEATS != 0) begin : g_bad_slice
    $error("evn_pool_acc: SLICE_LANES must divide CHUNK_ELEMS and be a multiple of CHUNK_BEATS");
  end
`endif

endmodule
