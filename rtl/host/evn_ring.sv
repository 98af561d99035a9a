// ============================================================================
// evn_ring.sv : descriptor ring fetch, checks and job dispatch
// ============================================================================

// Unused outputs of shared modules are left open on purpose
/* verilator lint_off PINCONNECTEMPTY */

module evn_ring
  import evn_pkg::*;
  import evn_host_pkg::*;
#(
    parameter int DIM_LIMIT  = 512,
    parameter int DESC_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring registers
    input  logic                   i_enable,
    input  logic                   i_halted,
    input  logic [HOST_ADDR_W-1:0] i_ring_base,
    input  logic [     RING_W-1:0] i_ring_size,
    input  logic [     RING_W-1:0] i_ring_tail,
    output logic [     RING_W-1:0] o_ring_head,
    input  logic                   i_abort,
    input  logic                   i_aborting,

    // Descriptor reads
    output logic                   o_desc_ar_valid,
    output logic [HOST_ADDR_W-1:0] o_desc_ar_addr,
    input  logic                   i_desc_ar_grant,
    input  logic                   i_desc_r_valid,
    input  logic [ AXI_DATA_W-1:0] i_desc_r_data,
    input  logic                   i_desc_r_err,
    input  logic                   i_desc_r_last,

    // Table lookup, data one cycle after the request
    output logic                    o_tbl_rd,
    output logic   [TABLE_ID_W-1:0] o_tbl_id,
    input  table_t                  i_tbl,

    // Slots
    input logic i_slot_free,

    // Dispatch
    output logic o_job_valid,
    output job_t o_job,
    output logic o_desc_error,
    output logic o_busy
);

  localparam int CNT_W = $clog2(DESC_DEPTH + 1);
  localparam int PTR_W = $clog2(DESC_DEPTH);

  // ==========================================================================
  // Ring pointers
  // ==========================================================================
  logic [     RING_W-1:0] fetch_ptr_r;
  logic [     RING_W-1:0] head_r;
  logic [HOST_ADDR_W-1:0] desc_addr_r;
  logic                   addr_ok_r;
  logic [      CNT_W-1:0] pending_r;
  logic [      CNT_W-1:0] discard_r;
  logic                   enable_r;
  logic                   flush;
  logic                   flush_ext;
  logic                   grant;
  logic                   complete;
  logic                   halt;
  logic [      CNT_W-1:0] buf_count_r;

  assign flush_ext = i_abort || (enable_r && !i_enable);
  assign flush = flush_ext || halt;
  assign grant = o_desc_ar_valid && i_desc_ar_grant;

  assign o_desc_ar_valid = i_enable && !i_halted && !flush && addr_ok_r &&
                           (fetch_ptr_r != i_ring_tail) &&
                           ((pending_r + buf_count_r) < CNT_W'(DESC_DEPTH));
  assign o_desc_ar_addr = desc_addr_r;
  assign o_ring_head = head_r;

  // The address register trails the fetch pointer by a cycle
  logic [HOST_ADDR_W-1:0] desc_addr;

  evn_csel_add #(
      .WIDTH (HOST_ADDR_W),
      .PART_W(16)
  ) u_desc_addr (
      .i_a    (i_ring_base),
      .i_b    ({{(HOST_ADDR_W - RING_W - 6) {1'b0}}, fetch_ptr_r, 6'b0}),
      .i_carry(1'b0),
      .o_sum  (desc_addr),
      .o_carry()
  );

  always_ff @(posedge i_clk) begin
    desc_addr_r <= desc_addr;
  end

  // ==========================================================================
  // Descriptor assembly
  // ==========================================================================
  // Reserved descriptor bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [AXI_DATA_W-1:0] beat0_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   beat0_err_r;
  logic                   have_beat0_r;
  desc_t                  desc_in;
  logic                   buf_push;

  assign complete = i_desc_r_valid && i_desc_r_last;
  assign buf_push = complete && (discard_r == '0) && !flush;

  always_comb begin
    desc_in              = '0;
    desc_in.table_id     = beat0_r[TABLE_ID_W-1:0];
    desc_in.weighted     = beat0_r[8];
    desc_in.abort_policy = beat0_r[9];
    desc_in.fence        = beat0_r[10];
    desc_in.num_bags     = beat0_r[63:32];
    desc_in.offsets_addr = beat0_r[127:64];
    desc_in.indices_addr = beat0_r[191:128];
    desc_in.weights_addr = beat0_r[255:192];
    desc_in.output_addr  = i_desc_r_data[63:0];
    desc_in.job_tag      = i_desc_r_data[95:64];
    desc_in.read_error   = beat0_err_r || i_desc_r_err || !have_beat0_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_beat0_r <= 1'b0;
    end else if (i_desc_r_valid) begin
      have_beat0_r <= !i_desc_r_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_desc_r_valid && !i_desc_r_last) begin
      beat0_r     <= i_desc_r_data;
      beat0_err_r <= i_desc_r_err;
    end
  end

  // ==========================================================================
  // Descriptor buffer
  // ==========================================================================
  desc_t [DESC_DEPTH-1:0] buf_r;
  logic  [     PTR_W-1:0] buf_wr_r;
  logic  [     PTR_W-1:0] buf_rd_r;
  logic                   buf_pop;
  desc_t                  head_desc;

  assign head_desc = buf_r[buf_rd_r];

  always_ff @(posedge i_clk) begin
    if (buf_push) begin
      buf_r[buf_wr_r] <= desc_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_r    <= '0;
      buf_rd_r    <= '0;
      buf_count_r <= '0;
    end else if (flush) begin
      buf_wr_r    <= '0;
      buf_rd_r    <= '0;
      buf_count_r <= '0;
    end else begin
      if (buf_push) begin
        buf_wr_r <= buf_wr_r + PTR_W'(1);
      end
      if (buf_pop) begin
        buf_rd_r <= buf_rd_r + PTR_W'(1);
      end
      buf_count_r <= buf_count_r + CNT_W'(buf_push) - CNT_W'(buf_pop);
    end
  end

  // ==========================================================================
  // Fetch bookkeeping
  // ==========================================================================
  // A flush sends the fetch pointer back to the first entry not dispatched.
  // Reads still in flight then land and are dropped.
  logic [RING_W-1:0] fetch_next;

  assign fetch_next = ((fetch_ptr_r + RING_W'(1)) == i_ring_size) ? '0 : fetch_ptr_r + RING_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r <= '0;
      pending_r   <= '0;
      discard_r   <= '0;
      addr_ok_r   <= 1'b0;
      enable_r    <= 1'b0;
    end else begin
      enable_r  <= i_enable;
      addr_ok_r <= !grant && !flush;
      pending_r <= pending_r + CNT_W'(grant) - CNT_W'(complete);
      if (flush) begin
        fetch_ptr_r <= head_r;
        discard_r   <= pending_r - CNT_W'(complete);
      end else begin
        if (grant) begin
          fetch_ptr_r <= fetch_next;
        end
        if (complete && (discard_r != '0)) begin
          discard_r <= discard_r - CNT_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Dispatch
  // ==========================================================================
  typedef enum logic [1:0] {
    D_IDLE  = 2'd0,
    D_CHECK = 2'd1
  } disp_state_e;

  disp_state_e                state_r;
  logic        [         2:0] inflight_r;
  logic        [  SLOT_W-1:0] slot_r;
  logic                       job_valid_r;
  job_t                       job_r;
  logic                       desc_error_r;
  logic                       start;
  logic                       send;
  logic                       table_ok;
  logic                       align_ok;
  logic        [NBURST_W-1:0] bursts;
  logic        [  RING_W-1:0] head_inc;

  assign head_inc = ((head_r + RING_W'(1)) == i_ring_size) ? '0 : head_r + RING_W'(1);
  assign start    = (state_r == D_IDLE) && (buf_count_r != '0) && !flush_ext && i_enable &&
                    !i_halted && !i_aborting && (inflight_r < 3'(JOB_SLOTS)) && !job_valid_r;
  assign halt = start && head_desc.read_error;
  assign send = (state_r == D_CHECK) && !flush_ext;
  assign buf_pop = send;
  assign o_tbl_rd = start && !head_desc.read_error;
  assign o_tbl_id = head_desc.table_id;

  // Only multiples of 32 pass the check, so the burst count is taken from
  // the upper bits alone and stays a small table after the RAM read.
  assign bursts = table_bursts({i_tbl.dim[DIM_W-1:5], 5'd0}, i_tbl.ecc);
  assign table_ok = (i_tbl.dim[4:0] == 5'd0) && (i_tbl.dim >= DIM_W'(32)) &&
                    (int'(i_tbl.dim) <= DIM_LIMIT) &&
                    (i_tbl.stride >= STRIDE_W'(bursts)) && (i_tbl.rows != '0);
  assign align_ok = (head_desc.offsets_addr[1:0] == 2'b00) &&
                    (head_desc.indices_addr[1:0] == 2'b00) &&
                    (!head_desc.weighted || !head_desc.weights_addr[0]) &&
                    (head_desc.output_addr[4:0] == 5'd0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= D_IDLE;
      inflight_r   <= '0;
      slot_r       <= '0;
      head_r       <= '0;
      job_valid_r  <= 1'b0;
      desc_error_r <= 1'b0;
    end else begin
      job_valid_r  <= send;
      desc_error_r <= halt;
      inflight_r   <= inflight_r + 3'(send) - 3'(i_slot_free);
      case (state_r)
        D_IDLE: begin
          if (o_tbl_rd) begin
            state_r <= D_CHECK;
          end
        end
        default: begin
          state_r <= D_IDLE;
          if (send) begin
            slot_r <= slot_r + SLOT_W'(1);
            head_r <= head_inc;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (send) begin
      job_r.slot         <= slot_r;
      job_r.ring_index   <= 32'(head_r);
      job_r.job_tag      <= head_desc.job_tag;
      job_r.table_id     <= head_desc.table_id;
      job_r.weighted     <= head_desc.weighted;
      job_r.abort_policy <= head_desc.abort_policy;
      job_r.fence        <= head_desc.fence;
      job_r.num_bags     <= head_desc.num_bags;
      job_r.offsets_addr <= head_desc.offsets_addr;
      job_r.indices_addr <= head_desc.indices_addr;
      job_r.weights_addr <= head_desc.weights_addr;
      job_r.output_addr  <= head_desc.output_addr;
      job_r.table_base   <= i_tbl.base;
      job_r.table_rows   <= i_tbl.rows;
      job_r.dim          <= i_tbl.dim;
      job_r.stride       <= i_tbl.stride;
      job_r.ecc          <= i_tbl.ecc;
      job_r.desc_error   <= !(table_ok && align_ok);
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job = job_r;
  assign o_desc_error = desc_error_r;
  assign o_busy       = (inflight_r != '0) || (pending_r != '0) || (buf_count_r != '0) ||
                        (state_r != D_IDLE) || job_valid_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_slots_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r <= 3'(JOB_SLOTS));
  a_free_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot_free |-> (inflight_r != '0) || job_valid_r);
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pending_r + buf_count_r) <= CNT_W'(DESC_DEPTH));
  a_discard_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard_r <= pending_r);
  a_completion_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete |-> (pending_r != '0));
  a_job_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid |=> !o_job_valid);
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_desc_ar_valid |-> (o_desc_ar_addr[5:0] == 6'd0));
`endif

endmodule

/* verilator lint_on PINCONNECTEMPTY */
