// ============================================================================
// evn_pool.sv : dequantize and pool
// ============================================================================

module evn_pool
  import evn_pkg::*;
  import evn_pool_pkg::*;
#(
    parameter int DIM_LIMIT = 512
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_job_valid,
    // Only the slot and dimension of a job are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                      i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ROB_PORTS-1:0] i_rel_valid,
    input  rel_t      [ROB_PORTS-1:0] i_rel,
    output logic                      o_rel_ready,
    output logic                      o_vec_valid,
    output vec_beat_t                 o_vec,
    input  logic                      i_vec_ready
);

  // The two pipes work in lockstep on the same chunk of two rows, pipe 0 on
  // the row at an even position in the bag and pipe 1 on the next one, and
  // add both terms into one accumulator per element.

  localparam int MAX_CHUNKS = (DIM_LIMIT + CHUNK_ELEMS - 1) / CHUNK_ELEMS;
  localparam int BAG_DEPTH = 4;
  localparam int CREDIT_W = 4;
  localparam int DIM_GROUP_W = 5;
  localparam int GROUPS_MAX = DIM_LIMIT / 32;

  // ==========================================================================
  // Job geometry by slot
  // ==========================================================================
  geom_t [JOB_SLOTS-1:0] geom_r;

  function automatic geom_t geometry(input logic [DIM_W-1:0] dim);
    geom_t                 geom;
    logic  [DIM_GROUP_W:0] groups;
    groups = (DIM_GROUP_W + 1)'(dim >> 5);
    if (groups == '0) begin
      groups = (DIM_GROUP_W + 1)'(1);
    end else if (32'(groups) > GROUPS_MAX) begin
      groups = (DIM_GROUP_W + 1)'(GROUPS_MAX);
    end
    geom.dim    = DIM_W'(groups) << 5;
    geom.slots  = (SLOT_IDX_W + 1)'((groups + (DIM_GROUP_W + 1)'(1)) >> 1);
    geom.chunks = CHUNKS_W'((groups + (DIM_GROUP_W + 1)'(3)) >> 2);
    geom.beats  = (BEATS_W + 1)'(groups) << 1;
    return geom;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        geom_r[s] <= geometry(DIM_W'(DIM_LIMIT));
      end
    end else if (i_job_valid) begin
      geom_r[i_job.slot] <= geometry(i_job.dim);
    end
  end

  // ==========================================================================
  // Input
  // ==========================================================================
  logic                                        pair_valid;
  pair_t                                       pair;
  logic                                        pair_pop;
  row_t  [    PIPES-1:0]                       row_head;
  logic  [    PIPES-1:0]                       row_pop;
  logic  [    PIPES-1:0][1:0][ SLOT_IDX_W-1:0] slot_raddr;
  logic  [    PIPES-1:0][1:0][SLOT_DATA_W-1:0] slot_rdata;
  logic  [    PIPES-1:0][1:0]                  slot_free;

  // Releases are registered before the input stage. The stage walks its
  // lanes through about 1,500 ps of logic from these pins, which left no room
  // for the wiring and clock-to-output budget of the reorder buffer's side.
  logic                                        rel_any;
  logic                                        rel_staged;
  logic                                        rel_take;
  logic  [ROB_PORTS-1:0]                       rel_valid_staged;
  rel_t  [ROB_PORTS-1:0]                       rel_staged_data;
  logic  [ROB_PORTS-1:0]                       rel_valid_in;

  assign rel_any = |i_rel_valid;

  evn_skid #(
      .WIDTH(ROB_PORTS + ROB_PORTS * $bits(rel_t))
  ) u_rel_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rel_any),
      .o_ready(o_rel_ready),
      .i_data ({i_rel_valid, i_rel}),
      .o_valid(rel_staged),
      .i_ready(rel_take),
      .o_data ({rel_valid_staged, rel_staged_data})
  );

  assign rel_valid_in = rel_staged ? rel_valid_staged : '0;

  evn_pool_in u_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_geom      (geom_r),
      .i_rel_valid (rel_valid_in),
      .i_rel       (rel_staged_data),
      .o_rel_ready (rel_take),
      .o_pair_valid(pair_valid),
      .o_pair      (pair),
      .i_pair_pop  (pair_pop),
      .o_row       (row_head),
      .i_row_pop   (row_pop),
      .i_slot_raddr(slot_raddr),
      .o_slot_rdata(slot_rdata),
      .i_slot_free (slot_free)
  );

  // ==========================================================================
  // Pair scheduler
  // ==========================================================================
  // A pair takes one step per chunk. A closing pair reserves its drain chunks
  // and its bag record before its first step.
  typedef struct packed {
    logic                valid;
    logic [CHUNKS_W-1:0] chunk;
    logic                first;
    logic                last;
    logic                rotate;
    logic                close;
    logic                keep;
    logic                job_last;
    logic [SLOT_W-1:0]   slot;
    geom_t               geom;
    logic [PIPES-1:0]    present;
    row_t [PIPES-1:0]    row;
  } step_t;

  logic  [CHUNKS_W-1:0] chunk_r;
  logic  [CREDIT_W-1:0] chunk_credit_r;
  logic  [CREDIT_W-1:0] bag_credit_r;
  logic                 drain_pop;
  logic                 bag_free;
  step_t                step;

  always_comb begin
    logic                keep;
    logic                need_bag;
    logic [CHUNKS_W-1:0] need_chunks;
    logic [CHUNKS_W-1:0] steps;
    logic                go;

    keep = pair.bag_last && !pair.bag_drop;
    need_bag = keep || pair.job_last;
    need_chunks = keep ? pair.geom.chunks : '0;
    steps = ((|pair.rows) || pair.bag_last) ? pair.geom.chunks : CHUNKS_W'(1);
    go          = pair_valid
               && (chunk_r != '0
                   || (chunk_credit_r >= CREDIT_W'(need_chunks)
                       && bag_credit_r >= CREDIT_W'(need_bag)));

    step.valid = go;
    step.chunk = chunk_r;
    step.first = (chunk_r == '0);
    step.last = (chunk_r == steps - CHUNKS_W'(1));
    step.rotate = (|pair.rows) || pair.bag_last;
    step.close = pair.bag_last;
    step.keep = keep;
    step.job_last = pair.job_last;
    step.slot = pair.slot;
    step.geom = pair.geom;
    step.present = pair.rows;
    step.row = row_head;

    pair_pop = go && step.last;
    row_pop = (go && step.last) ? pair.rows : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_r        <= '0;
      chunk_credit_r <= CREDIT_W'(MAX_CHUNKS);
      bag_credit_r   <= CREDIT_W'(BAG_DEPTH);
    end else begin
      if (step.valid) begin
        chunk_r <= step.last ? '0 : chunk_r + CHUNKS_W'(1);
      end
      chunk_credit_r <= chunk_credit_r + CREDIT_W'(drain_pop)
                      - ((step.valid && step.first && step.keep) ? CREDIT_W'(pair.geom.chunks) : '0);
      bag_credit_r   <= bag_credit_r + CREDIT_W'(bag_free)
                      - CREDIT_W'(step.valid && step.first && (step.keep || step.job_last));
    end
  end

  // ==========================================================================
  // Step pipeline
  // ==========================================================================
  step_t step_1_r;
  step_t step_2_r;
  step_t step_3_r;
  // The step record travels whole; the last stage uses only part of it.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t step_4_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_1_r.valid <= 1'b0;
      step_2_r.valid <= 1'b0;
      step_3_r.valid <= 1'b0;
      step_4_r.valid <= 1'b0;
    end else begin
      step_1_r.valid <= step.valid;
      step_2_r.valid <= step_1_r.valid;
      step_3_r.valid <= step_2_r.valid;
      step_4_r.valid <= step_3_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    step_1_r[$bits(step_t)-2:0] <= step[$bits(step_t)-2:0];
    step_2_r[$bits(step_t)-2:0] <= step_1_r[$bits(step_t)-2:0];
    step_3_r[$bits(step_t)-2:0] <= step_2_r[$bits(step_t)-2:0];
    step_4_r[$bits(step_t)-2:0] <= step_3_r[$bits(step_t)-2:0];
  end

  // ==========================================================================
  // Row preparation
  // ==========================================================================
  logic  [PIPES-1:0][WINDOW_W-1:0] unit;
  prep_t [PIPES-1:0]               prep;

  // The preparation registers the row header itself, so it takes the step
  // one stage early and its products stay clear of its input wiring.
  for (genvar p = 0; p < PIPES; p++) begin : g_prep
    evn_pool_prep u_prep (
        .i_clk   (i_clk),
        .i_scale (step.row[p].scale),
        .i_bias  (step.row[p].bias),
        .i_weight(step.row[p].weight),
        .o_unit  (unit[p]),
        .o_prep  (prep[p])
    );
  end

  // ==========================================================================
  // Chunk read
  // ==========================================================================
  // Slots are freed in the cycle they are read. The input sees the space two
  // cycles later, so a slot is never overwritten before this read.
  logic [PIPES-1:0][CHUNK_ELEMS-1:0][NIBBLE_W-1:0] nibble_4_r;

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      logic [SLOT_IDX_W:0] first_slot;
      first_slot       = (SLOT_IDX_W + 1)'(step_3_r.chunk) << 1;
      slot_raddr[p][0] = step_3_r.row[p].start + SLOT_IDX_W'(first_slot);
      slot_raddr[p][1] = step_3_r.row[p].start + SLOT_IDX_W'(first_slot) + SLOT_IDX_W'(1);
      slot_free[p]     = '0;
      if (step_3_r.valid && step_3_r.present[p]) begin
        if (step_3_r.row[p].slots >= first_slot + (SLOT_IDX_W + 1)'(2)) begin
          slot_free[p] = 2'd2;
        end else if (step_3_r.row[p].slots > first_slot) begin
          slot_free[p] = 2'd1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PIPES; p++) begin
      logic [2*SLOT_DATA_W-1:0] chunk_bits;
      chunk_bits = {slot_rdata[p][1], slot_rdata[p][0]};
      for (int i = 0; i < CHUNK_ELEMS; i++) begin
        if (32'(step_3_r.chunk) * CHUNK_ELEMS + i < 32'(step_3_r.geom.dim)) begin
          nibble_4_r[p][i] <= chunk_bits[i*NIBBLE_W+:NIBBLE_W];
        end else begin
          nibble_4_r[p][i] <= '0;
        end
      end
    end
  end

  // ==========================================================================
  // Accumulate
  // ==========================================================================
  logic                           bag_valid;
  bag_t                           bag;
  logic [$clog2(CHUNK_BEATS)-1:0] drain_beat;
  acc_t [         BEAT_ELEMS-1:0] drain;

  evn_pool_acc #(
      .MAX_CHUNKS(MAX_CHUNKS)
  ) u_acc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_step      (step_4_r.valid),
      .i_rotate    (step_4_r.rotate),
      .i_first     (step_4_r.first),
      .i_last      (step_4_r.last),
      .i_close     (step_4_r.close),
      .i_keep      (step_4_r.keep),
      .i_job_last  (step_4_r.job_last),
      .i_slot      (step_4_r.slot),
      .i_chunks    (step_4_r.geom.chunks),
      .i_beats     (step_4_r.geom.beats),
      .i_present   (step_4_r.present),
      .i_q         (nibble_4_r),
      .i_unit      (unit),
      .i_prep      (prep),
      .o_bag_valid (bag_valid),
      .o_bag       (bag),
      .i_drain_beat(drain_beat),
      .i_drain_pop (drain_pop),
      .o_drain     (drain)
  );

  // ==========================================================================
  // Round and emit
  // ==========================================================================
  evn_pool_out #(
      .BAG_DEPTH(BAG_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bag_valid (bag_valid),
      .i_bag       (bag),
      .o_drain_beat(drain_beat),
      .o_drain_pop (drain_pop),
      .i_drain     (drain),
      .o_bag_free  (bag_free),
      .o_vec_valid (o_vec_valid),
      .o_vec       (o_vec),
      .i_vec_ready (i_vec_ready)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_chunk_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chunk_credit_r <= CREDIT_W'(MAX_CHUNKS));
  a_bag_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bag_credit_r <= CREDIT_W'(BAG_DEPTH));
  a_vec_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_vec_valid && !i_vec_ready |=> o_vec_valid && $stable(
      o_vec
  ));
  a_job_dim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid && !i_job.desc_error |-> i_job.dim[4:0] == '0 && i_job.dim != '0
      && 32'(i_job.dim) <= DIM_LIMIT);
`endif

endmodule
