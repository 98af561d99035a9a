// ============================================================================
// evn_pool_acc.sv : exact accumulators and drain buffer
// ============================================================================

module evn_pool_acc
  import evn_pkg::*;
  import evn_pool_pkg::*;
#(
    parameter int MAX_CHUNKS = 4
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
    input  prep_t [              PIPES-1:0]                                i_prep,
    output logic                                                           o_bag_valid,
    output bag_t                                                           o_bag,
    input  logic  [$clog2(CHUNK_BEATS)-1:0]                                i_drain_beat,
    input  logic                                                           i_drain_pop,
    output acc_t  [         BEAT_ELEMS-1:0]                                o_drain
);

  localparam int DRAIN_DEPTH = MAX_CHUNKS;
  localparam int DRAIN_PTR_W = (DRAIN_DEPTH > 1) ? $clog2(DRAIN_DEPTH) : 1;
  localparam int DRAIN_CNT_W = $clog2(DRAIN_DEPTH + 1);

  // ==========================================================================
  // Segmented add
  // ==========================================================================
  // Three operands are compressed, then each 26-bit segment adds on its own
  // with the carry that the segment below produced in the previous update.
  // The upper half of a segment is added for both carries from the lower
  // half, so the segment add takes one half's carry chain and a select.
  localparam int HALF_W = SEG_W / 2;
  localparam int UPPER_W = SEG_W - HALF_W;

  function automatic acc_t accumulate(input acc_t acc, input logic [ACC_W-1:0] term0,
                                      input logic [ACC_W-1:0] term1);
    logic [ACC_W-1:0] sum_bits;
    logic [ACC_W-1:0] carry_bits;
    acc_t             result;
    sum_bits   = acc.value ^ term0 ^ term1;
    carry_bits = ((acc.value & term0) | (acc.value & term1) | (term0 & term1)) << 1;
    result     = acc;
    for (int s = 0; s < SEGS; s++) begin
      logic [  SEG_W:0] seg;
      logic [ HALF_W:0] lower;
      logic [UPPER_W:0] upper0;
      logic [UPPER_W:0] upper1;
      logic             carry_in;
      carry_in = (s == 0) ? 1'b0 : acc.carry[s];
      lower = (HALF_W + 1)'(sum_bits[s*SEG_W+:HALF_W]) + (HALF_W + 1)'(carry_bits[s*SEG_W+:HALF_W])
            + (HALF_W + 1)'(carry_in);
      upper0 = (UPPER_W + 1)'(sum_bits[s*SEG_W+HALF_W+:UPPER_W])
             + (UPPER_W + 1)'(carry_bits[s*SEG_W+HALF_W+:UPPER_W]);
      upper1 = (UPPER_W + 1)'(sum_bits[s*SEG_W+HALF_W+:UPPER_W])
             + (UPPER_W + 1)'(carry_bits[s*SEG_W+HALF_W+:UPPER_W]) + (UPPER_W + 1)'(1);
      seg = {lower[HALF_W] ? upper1 : upper0, lower[HALF_W-1:0]};
      result.value[s*SEG_W+:SEG_W] = seg[SEG_W-1:0];
      if (s < SEGS - 1) begin
        result.carry[s+1] = seg[SEG_W];
      end
    end
    return result;
  endfunction

  // place a two-segment window at segment k, sign filled above
  function automatic logic [ACC_W-1:0] place(input logic [WINDOW_W-1:0] window,
                                             input logic [1:0] segment);
    logic [ACC_W-1:0] term;
    for (int s = 0; s < SEGS; s++) begin
      if (s < 32'(segment)) begin
        term[s*SEG_W+:SEG_W] = '0;
      end else if (s == 32'(segment)) begin
        term[s*SEG_W+:SEG_W] = window[SEG_W-1:0];
      end else if (s == 32'(segment) + 1) begin
        term[s*SEG_W+:SEG_W] = window[WINDOW_W-1:SEG_W];
      end else begin
        term[s*SEG_W+:SEG_W] = {SEG_W{window[WINDOW_W-1]}};
      end
    end
    return term;
  endfunction

  // ==========================================================================
  // Term stage
  // ==========================================================================
  // The multiple selected by each nibble is registered ahead of the add, and
  // the step controls are delayed with it. An absent row selects a zero window.
  // Every element keeps its own copy of the segments, because one register
  // would drive the placement of all 128 elements.
  typedef struct packed {
    logic                step;
    logic                rotate;
    logic                first;
    logic                last;
    logic                close;
    logic                keep;
    logic                job_last;
    logic [SLOT_W-1:0]   slot;
    logic [CHUNKS_W-1:0] chunks;
    logic [BEATS_W:0]    beats;
  } control_t;

  typedef struct packed {
    logic nan;
    logic pinf;
    logic ninf;
  } flags_t;

  control_t                                                  ctrl_r;
  logic     [      PIPES-1:0][CHUNK_ELEMS-1:0][WINDOW_W-1:0] window_r;
  logic     [      PIPES-1:0][CHUNK_ELEMS-1:0][         1:0] segment_r;
  flags_t   [CHUNK_ELEMS-1:0]                                flags_r;
  logic     [      PIPES-1:0][      ACC_W-1:0]               bias_term_r;
  flags_t                                                    bias_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r.step <= 1'b0;
    end else begin
      ctrl_r.step <= i_step;
    end
  end

  always_ff @(posedge i_clk) begin
    ctrl_r.rotate   <= i_rotate;
    ctrl_r.first    <= i_first;
    ctrl_r.last     <= i_last;
    ctrl_r.close    <= i_close;
    ctrl_r.keep     <= i_keep;
    ctrl_r.job_last <= i_job_last;
    ctrl_r.slot     <= i_slot;
    ctrl_r.chunks   <= i_chunks;
    ctrl_r.beats    <= i_beats;
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PIPES; p++) begin
      bias_term_r[p] <= i_present[p] ? i_prep[p].bias_term : '0;
      for (int i = 0; i < CHUNK_ELEMS; i++) begin
        window_r[p][i]  <= i_present[p] ? i_prep[p].multiple[i_q[p][i]] : '0;
        segment_r[p][i] <= i_prep[p].segment;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    flags_t bias_flags;
    for (int i = 0; i < CHUNK_ELEMS; i++) begin
      flags_t flags;
      flags = '0;
      for (int p = 0; p < PIPES; p++) begin
        if (i_present[p] && i_prep[p].a_inf) begin
          if (i_q[p][i] == '0) begin
            flags.nan = 1'b1;
          end else if (i_prep[p].a_neg) begin
            flags.ninf = 1'b1;
          end else begin
            flags.pinf = 1'b1;
          end
        end
      end
      flags_r[i] <= flags;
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
  // Element accumulators
  // ==========================================================================
  // Chunk 0 of the row pair is always in work_r[0]. After each update the
  // chunks rotate, so a row takes the chunks in order with no read mux. A
  // fresh chunk reads as zero, which clears it without a write at bag end.
  acc_t [ MAX_CHUNKS-1:0][CHUNK_ELEMS-1:0] work_r;
  logic [ MAX_CHUNKS-1:0]                  fresh_r;
  acc_t [CHUNK_ELEMS-1:0]                  updated;

  always_comb begin
    for (int i = 0; i < CHUNK_ELEMS; i++) begin
      acc_t             acc;
      logic [ACC_W-1:0] term0;
      logic [ACC_W-1:0] term1;
      acc             = fresh_r[0] ? '0 : work_r[0][i];
      term0           = place(window_r[0][i], segment_r[0][i]);
      term1           = place(window_r[1][i], segment_r[1][i]);
      updated[i]      = accumulate(acc, term0, term1);
      updated[i].nan  = updated[i].nan || flags_r[i].nan;
      updated[i].pinf = updated[i].pinf || flags_r[i].pinf;
      updated[i].ninf = updated[i].ninf || flags_r[i].ninf;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl_r.step && ctrl_r.rotate) begin
      for (int c = 0; c < MAX_CHUNKS; c++) begin
        if (c == 32'(ctrl_r.chunks) - 1) begin
          work_r[c] <= updated;
        end else if (c + 1 < MAX_CHUNKS && c < 32'(ctrl_r.chunks) - 1) begin
          work_r[c] <= work_r[c+1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '1;
    end else if (ctrl_r.step && ctrl_r.rotate) begin
      for (int c = 0; c < MAX_CHUNKS; c++) begin
        if (c == 32'(ctrl_r.chunks) - 1) begin
          fresh_r[c] <= ctrl_r.close;
        end else if (c + 1 < MAX_CHUNKS && c < 32'(ctrl_r.chunks) - 1) begin
          fresh_r[c] <= fresh_r[c+1];
        end
      end
    end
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

  assign o_bag_valid    = ctrl_r.step && ctrl_r.last && (ctrl_r.keep || ctrl_r.job_last);
  assign o_bag.has_bag  = ctrl_r.keep;
  assign o_bag.job_end  = ctrl_r.job_last;
  assign o_bag.slot     = ctrl_r.slot;
  assign o_bag.beats    = ctrl_r.beats;
  assign o_bag.bias_sum = bias_nxt;

  // ==========================================================================
  // Drain buffer
  // ==========================================================================
  // Space is reserved by the scheduler before a closing pair starts.
  acc_t [DRAIN_DEPTH-1:0][CHUNK_ELEMS-1:0] drain_r;
  logic [DRAIN_PTR_W-1:0]                  drain_wr_r;
  logic [DRAIN_PTR_W-1:0]                  drain_rd_r;
  logic [DRAIN_CNT_W-1:0]                  drain_count_r;
  logic                                    drain_push;

  assign drain_push = ctrl_r.step && ctrl_r.rotate && ctrl_r.close && ctrl_r.keep;

  function automatic logic [DRAIN_PTR_W-1:0] drain_next(input logic [DRAIN_PTR_W-1:0] ptr);
    return (32'(ptr) == DRAIN_DEPTH - 1) ? '0 : ptr + DRAIN_PTR_W'(1);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_wr_r    <= '0;
      drain_rd_r    <= '0;
      drain_count_r <= '0;
    end else begin
      if (drain_push) begin
        drain_wr_r <= drain_next(drain_wr_r);
      end
      if (i_drain_pop) begin
        drain_rd_r <= drain_next(drain_rd_r);
      end
      drain_count_r <= drain_count_r + DRAIN_CNT_W'(drain_push) - DRAIN_CNT_W'(i_drain_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_push) begin
      drain_r[drain_wr_r] <= updated;
    end
  end

  always_comb begin
    for (int e = 0; e < BEAT_ELEMS; e++) begin
      o_drain[e] = drain_r[drain_rd_r][32'(i_drain_beat)*BEAT_ELEMS+e];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_drain_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_push |-> drain_count_r < DRAIN_CNT_W'(DRAIN_DEPTH) || i_drain_pop);
  a_drain_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_pop |-> drain_count_r != '0);
  a_chunks_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctrl_r.step && ctrl_r.rotate |-> ctrl_r.chunks != '0 && 32'(ctrl_r.chunks) <= MAX_CHUNKS);
`endif

endmodule
