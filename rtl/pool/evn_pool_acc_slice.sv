// ============================================================================
// evn_pool_acc_slice.sv : element accumulators of a group of lanes
// ============================================================================

module evn_pool_acc_slice
  import evn_pool_pkg::*;
#(
    parameter  int MAX_CHUNKS = 4,
    parameter  int LANES      = 16,
    localparam int BEAT_LANES = LANES / CHUNK_BEATS,
    localparam int BEAT_SEL_W = $clog2(CHUNK_BEATS)
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_step,
    input  logic                                                    i_rotate,
    input  logic                                                    i_close,
    input  logic                                                    i_keep,
    input  logic       [  CHUNKS_W-1:0]                             i_chunks,
    input  logic       [     PIPES-1:0]                             i_present,
    input  logic       [     PIPES-1:0][   LANES-1:0][NIBBLE_W-1:0] i_q,
    input  logic       [     PIPES-1:0][WINDOW_W-1:0]               i_unit,
    input  lane_prep_t [     PIPES-1:0]                             i_prep,
    input  logic       [BEAT_SEL_W-1:0]                             i_drain_beat,
    input  logic                                                    i_drain_pop,
    output acc_t       [BEAT_LANES-1:0]                             o_drain
);

  localparam int DRAIN_DEPTH = MAX_CHUNKS;
  localparam int DRAIN_PTR_W = (DRAIN_DEPTH > 1) ? $clog2(DRAIN_DEPTH) : 1;
  localparam int DRAIN_CNT_W = $clog2(DRAIN_DEPTH + 1);

  typedef struct packed {
    logic                step;
    logic                rotate;
    logic                close;
    logic                keep;
    logic [CHUNKS_W-1:0] chunks;
  } control_t;

  typedef struct packed {
    logic nan;
    logic pinf;
    logic ninf;
  } flags_t;

  // ==========================================================================
  // Input stage
  // ==========================================================================
  // Every input is registered here, the row constants and the drain controls
  // included. Each slice thus keeps its own copy of the row constants, and the
  // nets from the stage's ports end at one flop per slice instead of at every
  // lane's select. The unit arrives a cycle ahead of the rest of its row.
  control_t                                                ctrl_in_r;
  logic       [     PIPES-1:0]                             present_r;
  logic       [     PIPES-1:0][   LANES-1:0][NIBBLE_W-1:0] q_r;
  logic       [     PIPES-1:0][WINDOW_W-1:0]               unit_r;
  lane_prep_t [     PIPES-1:0]                             prep_r;
  logic       [BEAT_SEL_W-1:0]                             drain_beat_r;
  logic                                                    drain_pop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_in_r.step <= 1'b0;
      drain_pop_r    <= 1'b0;
    end else begin
      ctrl_in_r.step <= i_step;
      drain_pop_r    <= i_drain_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    ctrl_in_r.rotate <= i_rotate;
    ctrl_in_r.close  <= i_close;
    ctrl_in_r.keep   <= i_keep;
    ctrl_in_r.chunks <= i_chunks;
    present_r        <= i_present;
    q_r              <= i_q;
    unit_r           <= i_unit;
    prep_r           <= i_prep;
    drain_beat_r     <= i_drain_beat;
  end

  // ==========================================================================
  // Multiples of the unit
  // ==========================================================================
  // The sixteen windows a nibble selects are formed here from the unit, the
  // window of nibble value 1, modulo 2^WINDOW_W. The unit is the exact product
  // a aligned by a shift, and the multiples of a fit in MULT_W bits, so each
  // multiple equals the aligned exact multiple. The odd ones are registered
  // in step with the row's nibbles, and the even ones are shifts of them.
  logic [PIPES-1:0][MULTIPLES/2-1:0][WINDOW_W-1:0] odd_r;
  logic [PIPES-1:0][  MULTIPLES-1:0][WINDOW_W-1:0] multiple;

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PIPES; p++) begin
      logic [WINDOW_W-1:0] a1;
      a1 = unit_r[p];
      odd_r[p][0] <= a1;
      odd_r[p][1] <= a1 + (a1 << 1);
      odd_r[p][2] <= a1 + (a1 << 2);
      odd_r[p][3] <= (a1 << 3) - a1;
      odd_r[p][4] <= (a1 << 3) + a1;
      odd_r[p][5] <= (a1 << 3) + (a1 << 1) + a1;
      odd_r[p][6] <= (a1 << 3) + (a1 << 2) + a1;
      odd_r[p][7] <= (a1 << 4) - a1;
    end
  end

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      multiple[p][0]  = '0;
      multiple[p][1]  = odd_r[p][0];
      multiple[p][2]  = odd_r[p][0] << 1;
      multiple[p][3]  = odd_r[p][1];
      multiple[p][4]  = odd_r[p][0] << 2;
      multiple[p][5]  = odd_r[p][2];
      multiple[p][6]  = odd_r[p][1] << 1;
      multiple[p][7]  = odd_r[p][3];
      multiple[p][8]  = odd_r[p][0] << 3;
      multiple[p][9]  = odd_r[p][4];
      multiple[p][10] = odd_r[p][2] << 1;
      multiple[p][11] = odd_r[p][5];
      multiple[p][12] = odd_r[p][1] << 2;
      multiple[p][13] = odd_r[p][6];
      multiple[p][14] = odd_r[p][3] << 1;
      multiple[p][15] = odd_r[p][7];
    end
  end

  // ==========================================================================
  // Term stage
  // ==========================================================================
  // The multiple selected by each nibble is registered ahead of the add, and
  // the step controls are delayed with it. An absent row selects a zero window.
  // Every lane keeps its own copy of the segments, because one register would
  // drive the placement of every lane.
  control_t                                      ctrl_r;
  logic     [PIPES-1:0][LANES-1:0][WINDOW_W-1:0] window_r;
  logic     [PIPES-1:0][LANES-1:0][         1:0] segment_r;
  flags_t   [LANES-1:0]                          flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r.step <= 1'b0;
    end else begin
      ctrl_r.step <= ctrl_in_r.step;
    end
  end

  always_ff @(posedge i_clk) begin
    ctrl_r.rotate <= ctrl_in_r.rotate;
    ctrl_r.close  <= ctrl_in_r.close;
    ctrl_r.keep   <= ctrl_in_r.keep;
    ctrl_r.chunks <= ctrl_in_r.chunks;
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PIPES; p++) begin
      for (int i = 0; i < LANES; i++) begin
        window_r[p][i]  <= present_r[p] ? multiple[p][q_r[p][i]] : '0;
        segment_r[p][i] <= prep_r[p].segment;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      flags_t flags;
      flags = '0;
      for (int p = 0; p < PIPES; p++) begin
        if (present_r[p] && prep_r[p].a_inf) begin
          if (q_r[p][i] == '0) begin
            flags.nan = 1'b1;
          end else if (prep_r[p].a_neg) begin
            flags.ninf = 1'b1;
          end else begin
            flags.pinf = 1'b1;
          end
        end
      end
      flags_r[i] <= flags;
    end
  end

  // ==========================================================================
  // Element accumulators
  // ==========================================================================
  // Chunk 0 of the row pair is always in work_r[0]. After each update the
  // chunks rotate, so a row takes the chunks in order with no read mux. A
  // fresh chunk reads as zero, which clears it without a write at bag end.
  acc_t [MAX_CHUNKS-1:0][LANES-1:0] work_r;
  logic [MAX_CHUNKS-1:0]            fresh_r;
  acc_t [     LANES-1:0]            updated;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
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
  // Drain buffer
  // ==========================================================================
  // Space is reserved by the scheduler before a closing pair starts. The pop
  // is counted a cycle after the reader issues it, but a chunk of credit it
  // returns takes the scheduler's step pipeline and this slice's two input
  // stages before it can push again, so the count has dropped by then.
  acc_t [DRAIN_DEPTH-1:0][LANES-1:0] drain_r;
  logic [DRAIN_PTR_W-1:0]            drain_wr_r;
  logic [DRAIN_PTR_W-1:0]            drain_rd_r;
  logic [DRAIN_CNT_W-1:0]            drain_count_r;
  logic                              drain_push;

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
      if (drain_pop_r) begin
        drain_rd_r <= drain_next(drain_rd_r);
      end
      drain_count_r <= drain_count_r + DRAIN_CNT_W'(drain_push) - DRAIN_CNT_W'(drain_pop_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_push) begin
      drain_r[drain_wr_r] <= updated;
    end
  end

  // ==========================================================================
  // Drain read
  // ==========================================================================
  // Lanes are held in beat order, so a beat takes the same lanes of every
  // slice and its select stays inside the slice. The beat is registered at
  // the input and the selected lanes at the output, so the reader takes them
  // two cycles after it issues the beat.
  acc_t [BEAT_LANES-1:0] drain_out_r;

  always_ff @(posedge i_clk) begin
    drain_out_r <= drain_r[drain_rd_r][32'(drain_beat_r)*BEAT_LANES+:BEAT_LANES];
  end

  assign o_drain = drain_out_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  if (LANES % CHUNK_BEATS != 0) begin : g_bad_lanes
    $error("evn_pool_acc_slice: LANES must be a multiple of CHUNK_BEATS");
  end

  a_drain_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    drain_push |-> drain_count_r < DRAIN_CNT_W'(DRAIN_DEPTH) || drain_pop_r);
  a_drain_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_pop_r |-> drain_count_r != '0);
  a_chunks_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctrl_r.step && ctrl_r.rotate |-> ctrl_r.chunks != '0 && 32'(ctrl_r.chunks) <= MAX_CHUNKS);
`endif

endmodule
