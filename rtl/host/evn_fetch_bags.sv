// ============================================================================
// evn_fetch_bags.sv : offset stream and bag former
// ============================================================================

// Unused outputs of shared modules are left open on purpose
/* verilator lint_off PINCONNECTEMPTY */

module evn_fetch_bags
  import evn_pkg::*;
  import evn_host_pkg::*;
#(
    parameter int OFFS_BEATS = 64,
    parameter int BAG_DEPTH  = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Jobs
    input logic [JOB_SLOTS-1:0]                  i_dispatch,
    input logic [JOB_SLOTS-1:0][HOST_ADDR_W-1:0] i_offs_addr,
    input logic [JOB_SLOTS-1:0][           31:0] i_bags,
    input logic [JOB_SLOTS-1:0]                  i_weighted,
    input logic [JOB_SLOTS-1:0]                  i_desc_err,
    input logic [JOB_SLOTS-1:0]                  i_killed,

    // Offset reads
    output logic                   o_ar_valid,
    output logic [HOST_ADDR_W-1:0] o_ar_addr,
    output logic [            7:0] o_ar_len,
    input  logic                   i_ar_grant,
    input  logic                   i_r_valid,
    input  logic [ AXI_DATA_W-1:0] i_r_data,
    input  logic                   i_r_err,
    input  logic                   i_r_last,

    // Index and weight stream control
    output logic              o_stream_start,
    output logic              o_stream_limit,
    output logic              o_stream_close,
    output logic [SLOT_W-1:0] o_stream_slot,
    output logic [      31:0] o_stream_pos,
    output logic              o_stream_weighted,
    input  logic              i_idx_idle,
    input  logic              i_wgt_idle,

    // Bags
    output logic o_bag_valid,
    output bag_t o_bag,
    input  logic i_bag_pop,

    output logic [JOB_SLOTS-1:0] o_busy
);

  // ==========================================================================
  // Slot state
  // ==========================================================================
  logic [JOB_SLOTS-1:0] bf_abort_r;
  logic [JOB_SLOTS-1:0] off_pending_r;
  logic [JOB_SLOTS-1:0] bf_pending_r;
  logic [JOB_SLOTS-1:0] off_dead;
  logic [JOB_SLOTS-1:0] bf_abort_set;
  logic [JOB_SLOTS-1:0] off_take;
  logic [JOB_SLOTS-1:0] bf_take;

  assign off_dead = i_killed | bf_abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bf_abort_r    <= '0;
      off_pending_r <= '0;
      bf_pending_r  <= '0;
    end else begin
      off_pending_r <= (off_pending_r & ~off_take) | i_dispatch;
      bf_pending_r  <= (bf_pending_r & ~bf_take) | i_dispatch;
      bf_abort_r    <= (bf_abort_r & ~i_dispatch) | bf_abort_set;
    end
  end

  // ==========================================================================
  // Offset stream
  // ==========================================================================
  logic                  off_start;
  logic [    SLOT_W-1:0] off_next_r;
  logic                  off_idle;
  logic                  off_head_valid;
  logic [AXI_DATA_W-1:0] off_head_data;
  logic                  off_head_err;
  logic [    SLOT_W-1:0] off_head_slot;
  logic                  off_pop;
  logic [ JOB_SLOTS-1:0] off_busy;
  logic                  off_needed;

  assign off_needed = !i_desc_err[off_next_r] && (i_bags[off_next_r] != '0) &&
                      !i_killed[off_next_r];
  assign off_start = off_pending_r[off_next_r] && off_idle && off_needed;

  always_comb begin
    off_take = '0;
    if (off_pending_r[off_next_r] && (off_idle || !off_needed)) begin
      off_take[off_next_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_next_r <= '0;
    end else if (|off_take) begin
      off_next_r <= off_next_r + SLOT_W'(1);
    end
  end

  evn_fetch_stream #(
      .DEPTH     (OFFS_BEATS),
      .BURSTS    (OFFS_BEATS / 2),
      .EXTRA_W   (1),
      .ELEM_SHIFT(2)
  ) u_offs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (off_start),
      .i_start_slot(off_next_r),
      .i_start_base(i_offs_addr[off_next_r]),
      .i_start_pos ('0),
      .i_limit     (off_start),
      .i_limit_pos ({1'b0, i_bags[off_next_r]} + POS_W'(1)),
      .i_close     (off_start),
      .o_idle      (off_idle),
      .i_dead      (off_dead),
      .o_ar_valid  (o_ar_valid),
      .o_ar_addr   (o_ar_addr),
      .o_ar_len    (o_ar_len),
      .i_ar_grant  (i_ar_grant),
      .i_r_valid   (i_r_valid),
      .i_r_data    (i_r_data),
      .i_r_err     (i_r_err),
      .i_r_last    (i_r_last),
      .o_land_data (),
      .o_land_slot (),
      .i_land_extra(1'b0),
      .o_head_valid(off_head_valid),
      .o_head_data (off_head_data),
      .o_head_extra(),
      .o_head_err  (off_head_err),
      .o_head_slot (off_head_slot),
      .o_next_valid(),
      .o_next_data (),
      .o_next_extra(),
      .o_next_err  (),
      .o_next_slot (),
      .i_pop       (off_pop),
      .o_busy      (off_busy)
  );

  // ==========================================================================
  // Bag former
  // ==========================================================================
  typedef enum logic [1:0] {
    BF_IDLE   = 2'd0,
    BF_FIRST  = 2'd1,
    BF_BAGS   = 2'd2,
    BF_FINISH = 2'd3
  } bf_state_e;

  bf_state_e              bf_state_r;
  logic      [SLOT_W-1:0] bf_next_r;
  logic      [SLOT_W-1:0] bf_slot_r;
  logic      [       2:0] bf_lane_r;
  logic      [      31:0] bf_prev_r;
  logic      [      31:0] bf_bag_r;
  logic      [      31:0] bf_rem_r;
  logic                   bf_weighted_r;

  bf_state_e              bf_state_n;
  logic                   bag_push;
  bag_t                   bag_in;
  logic                   bag_full;
  logic                   bag_empty;
  bag_t                   bag_head;
  logic                   bf_off_ok;
  logic      [      31:0] bf_off;
  logic      [      32:0] bf_diff;
  logic                   stream_start;
  logic                   stream_limit;
  logic                   stream_close;
  logic                   bf_advance;

  assign bf_off_ok = off_head_valid && (off_head_slot == bf_slot_r);
  assign bf_off    = off_head_data[bf_lane_r*32+:32];

  // The bag length check sits in front of the offset pop, so the difference
  // is taken by a carry-select adder
  evn_csel_add #(
      .WIDTH (33),
      .PART_W(8)
  ) u_bf_diff (
      .i_a    ({1'b0, bf_off}),
      .i_b    (~{1'b0, bf_prev_r}),
      .i_carry(1'b1),
      .o_sum  (bf_diff),
      .o_carry()
  );

  always_comb begin
    bf_state_n   = bf_state_r;
    bag_push     = 1'b0;
    bag_in       = '0;
    bag_in.slot  = bf_slot_r;
    bf_take      = '0;
    bf_abort_set = '0;
    off_pop      = 1'b0;
    stream_start = 1'b0;
    stream_limit = 1'b0;
    stream_close = 1'b0;
    bf_advance   = 1'b0;

    case (bf_state_r)
      BF_IDLE: begin
        if (bf_pending_r[bf_next_r] && !bag_full) begin
          bf_take[bf_next_r] = 1'b1;
          bag_in.slot        = bf_next_r;
          bag_in.kind        = BAG_END;
          if (i_desc_err[bf_next_r]) begin
            bag_push    = 1'b1;
            bag_in.code = END_DESC;
          end else if (i_killed[bf_next_r]) begin
            bag_push    = 1'b1;
            bag_in.code = END_KILLED;
          end else if (i_bags[bf_next_r] == '0) begin
            bag_push    = 1'b1;
            bag_in.code = END_OK;
          end else begin
            bf_state_n = BF_FIRST;
          end
        end
      end

      BF_FIRST: begin
        if (i_killed[bf_slot_r]) begin
          if (!bag_full) begin
            bag_push    = 1'b1;
            bag_in.kind = BAG_END;
            bag_in.code = END_KILLED;
            bf_state_n  = BF_IDLE;
          end
        end else if (bf_off_ok && !bag_full && i_idx_idle && (!bf_weighted_r || i_wgt_idle)) begin
          bag_push = 1'b1;
          if (off_head_err) begin
            bag_in.kind             = BAG_END;
            bag_in.code             = END_ABORT_READ;
            bag_in.value            = '0;
            bf_abort_set[bf_slot_r] = 1'b1;
            bf_state_n              = BF_IDLE;
          end else begin
            bag_in.kind  = BAG_START;
            bag_in.value = bf_off;
            stream_start = 1'b1;
            bf_advance   = 1'b1;
            off_pop      = (bf_lane_r == 3'd7);
            bf_state_n   = BF_BAGS;
          end
        end
      end

      BF_BAGS: begin
        if (i_killed[bf_slot_r]) begin
          if (!bag_full) begin
            bag_push     = 1'b1;
            bag_in.kind  = BAG_END;
            bag_in.code  = END_KILLED;
            stream_close = 1'b1;
            bf_state_n   = BF_IDLE;
          end
        end else if (bf_off_ok && !bag_full) begin
          bag_push     = 1'b1;
          bag_in.value = bf_bag_r;
          bag_in.kind  = BAG_END;
          if (off_head_err) begin
            bag_in.code = END_ABORT_READ;
          end else begin
            bag_in.code = END_ABORT_BAG;
          end
          if (off_head_err || bf_diff[32] || (bf_diff[31:16] != '0)) begin
            bf_abort_set[bf_slot_r] = 1'b1;
            stream_close            = 1'b1;
            bf_state_n              = BF_IDLE;
          end else begin
            bag_in.kind  = BAG_LEN;
            bag_in.code  = END_OK;
            bag_in.value = {16'd0, bf_diff[15:0]};
            stream_limit = 1'b1;
            bf_advance   = 1'b1;
            off_pop      = (bf_lane_r == 3'd7) || (bf_rem_r == 32'd1);
            if (bf_rem_r == 32'd1) begin
              bf_state_n = BF_FINISH;
            end
          end
        end
      end

      default: begin
        if (!bag_full) begin
          bag_push     = 1'b1;
          bag_in.kind  = BAG_END;
          bag_in.code  = END_OK;
          stream_close = 1'b1;
          bf_state_n   = BF_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bf_state_r    <= BF_IDLE;
      bf_next_r     <= '0;
      bf_slot_r     <= '0;
      bf_lane_r     <= '0;
      bf_prev_r     <= '0;
      bf_bag_r      <= '0;
      bf_rem_r      <= '0;
      bf_weighted_r <= 1'b0;
    end else begin
      bf_state_r <= bf_state_n;
      if (|bf_take) begin
        bf_next_r     <= bf_next_r + SLOT_W'(1);
        bf_slot_r     <= bf_next_r;
        bf_lane_r     <= i_offs_addr[bf_next_r][4:2];
        bf_bag_r      <= '0;
        bf_rem_r      <= i_bags[bf_next_r];
        bf_weighted_r <= i_weighted[bf_next_r];
      end
      if (bf_advance) begin
        bf_lane_r <= bf_lane_r + 3'd1;
        bf_prev_r <= bf_off;
        if (bf_state_r == BF_BAGS) begin
          bf_bag_r <= bf_bag_r + 32'd1;
          bf_rem_r <= bf_rem_r - 32'd1;
        end
      end
    end
  end

  evn_fifo #(
      .WIDTH($bits(bag_t)),
      .DEPTH(BAG_DEPTH)
  ) u_bags (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (bag_push),
      .i_push_data(bag_in),
      .o_full     (bag_full),
      .i_pop      (i_bag_pop),
      .o_pop_data (bag_head),
      .o_empty    (bag_empty),
      .o_count    ()
  );


  assign o_bag_valid       = !bag_empty;
  assign o_bag             = bag_head;
  assign o_stream_start    = stream_start;
  assign o_stream_limit    = stream_limit;
  assign o_stream_close    = stream_close;
  assign o_stream_slot     = bf_slot_r;
  assign o_stream_pos      = bf_off;
  assign o_stream_weighted = bf_weighted_r;

  always_comb begin
    for (int s = 0; s < JOB_SLOTS; s++) begin
      o_busy[s] = off_busy[s] || off_pending_r[s] || bf_pending_r[s] ||
                  ((bf_state_r != BF_IDLE) && (bf_slot_r == SLOT_W'(s)));
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_bag_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bag_push |-> !bag_full);
  a_off_pop_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) off_pop |-> bf_off_ok);
  a_start_streams_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stream_start |-> i_idx_idle && (!bf_weighted_r || i_wgt_idle));
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(bf_take) && $onehot0(off_take));
`endif

endmodule

/* verilator lint_on PINCONNECTEMPTY */
