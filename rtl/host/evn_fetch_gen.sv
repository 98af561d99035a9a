// ============================================================================
// evn_fetch_gen.sv : token generator, two index positions per cycle
// ============================================================================

module evn_fetch_gen
  import evn_pkg::*;
  import evn_host_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Bags
    input  logic i_bag_valid,
    input  bag_t i_bag,
    output logic o_bag_pop,

    // Index window
    input  logic                  i_idx_head_valid,
    input  logic [AXI_DATA_W-1:0] i_idx_head_data,
    input  logic [           7:0] i_idx_head_oor,
    input  logic                  i_idx_head_err,
    input  logic [    SLOT_W-1:0] i_idx_head_slot,
    input  logic                  i_idx_next_valid,
    input  logic [AXI_DATA_W-1:0] i_idx_next_data,
    input  logic [           7:0] i_idx_next_oor,
    input  logic                  i_idx_next_err,
    input  logic [    SLOT_W-1:0] i_idx_next_slot,
    output logic                  o_idx_pop,

    // Weight window
    input  logic                  i_wgt_head_valid,
    input  logic [AXI_DATA_W-1:0] i_wgt_head_data,
    input  logic                  i_wgt_head_err,
    input  logic [    SLOT_W-1:0] i_wgt_head_slot,
    input  logic                  i_wgt_next_valid,
    input  logic [AXI_DATA_W-1:0] i_wgt_next_data,
    input  logic                  i_wgt_next_err,
    input  logic [    SLOT_W-1:0] i_wgt_next_slot,
    output logic                  o_wgt_pop,

    // Per-slot job fields
    input logic [JOB_SLOTS-1:0]      i_weighted,
    input logic [JOB_SLOTS-1:0]      i_policy,
    input logic [JOB_SLOTS-1:0]      i_killed,
    input logic [JOB_SLOTS-1:0]      i_host_abort,
    input logic [JOB_SLOTS-1:0][2:0] i_idx_lane,
    input logic [JOB_SLOTS-1:0][3:0] i_wgt_lane,

    // Tokens
    output logic   [1:0] o_tok_valid,
    output token_t [1:0] o_tok,
    input  logic         i_tok_ready,

    // Job ended here, further reads unwanted
    output logic              o_kill,
    output logic [SLOT_W-1:0] o_kill_slot,

    // Job finished
    output logic     o_done,
    output summary_t o_done_sum,
    input  logic     i_done_ready
);

  localparam logic [FP16_W-1:0] FP16_ONE = 16'h3c00;
  localparam logic [31:0] NO_POS = 32'hffff_ffff;

  typedef enum logic [1:0] {
    G_IDLE  = 2'd0,
    G_RUN   = 2'd1,
    G_LAST  = 2'd2,
    G_DRAIN = 2'd3
  } gen_state_e;

  typedef enum logic [2:0] {
    L_NONE  = 3'd0,
    L_ROW   = 3'd1,
    L_EMPTY = 3'd2,
    L_LAST  = 3'd3,
    L_DROP  = 3'd4
  } lane_e;

  // ==========================================================================
  // State
  // ==========================================================================
  gen_state_e              state_r;
  logic       [SLOT_W-1:0] slot_r;
  logic                    weighted_r;
  logic                    policy_r;
  logic       [      31:0] pos_r;
  logic       [      15:0] rem_r;
  logic       [       2:0] il_r;
  logic       [       3:0] wl_r;
  logic                    iused_r;
  logic                    wused_r;
  logic                    skipped_r;
  logic       [      31:0] first_skip_r;
  logic       [      31:0] skips_r;
  status_e                 status_r;
  logic       [      31:0] abort_pos_r;
  logic       [      31:0] first_pos_r;
  logic       [ SEQ_W-1:0] seq_r;

  gen_state_e              state_n;
  logic       [      31:0] pos_n;
  logic       [      15:0] rem_n;
  logic       [       2:0] il_n;
  logic       [       3:0] wl_n;
  logic                    iused_n;
  logic                    wused_n;
  logic                    skipped_n;
  logic       [      31:0] first_skip_n;
  logic       [      31:0] skips_n;
  status_e                 status_n;
  logic       [      31:0] abort_pos_n;
  logic                    start_job;

  // ==========================================================================
  // Lane plan
  // ==========================================================================
  lane_e                   l0_kind;
  logic                    l0_first;
  logic                    l0_last;
  logic                    l0_pop;
  logic       [      15:0] rem0;
  lane_e                   l1_kind;
  logic                    l1_first;
  logic                    l1_last;
  logic                    l1_pop;
  logic       [      15:0] rem1;
  logic       [      15:0] bag_len;

  assign bag_len = i_bag.value[15:0];

  always_comb begin
    l0_kind  = L_NONE;
    l0_first = 1'b0;
    l0_last  = 1'b0;
    l0_pop   = 1'b0;
    rem0     = '0;
    if (rem_r != '0) begin
      l0_kind = L_ROW;
      l0_last = (rem_r == 16'd1);
      rem0    = rem_r - 16'd1;
    end else if (i_bag_valid && (i_bag.kind == BAG_LEN)) begin
      l0_pop   = 1'b1;
      l0_first = 1'b1;
      if (bag_len == '0) begin
        l0_kind = L_EMPTY;
        l0_last = 1'b1;
      end else begin
        l0_kind = L_ROW;
        l0_last = (bag_len == 16'd1);
        rem0    = bag_len - 16'd1;
      end
    end else if (i_bag_valid && (i_bag.kind == BAG_END)) begin
      l0_kind = L_LAST;
      l0_pop  = 1'b1;
    end
  end

  // A second bag may not start in the same cycle as the first
  always_comb begin
    l1_kind  = L_NONE;
    l1_first = 1'b0;
    l1_last  = 1'b0;
    l1_pop   = 1'b0;
    rem1     = rem0;
    if (l0_kind == L_ROW) begin
      if (rem0 != '0) begin
        l1_kind = L_ROW;
        l1_last = (rem0 == 16'd1);
        rem1    = rem0 - 16'd1;
      end else if (!l0_pop && i_bag_valid && (i_bag.kind == BAG_LEN)) begin
        l1_pop   = 1'b1;
        l1_first = 1'b1;
        if (bag_len == '0) begin
          l1_kind = L_EMPTY;
          l1_last = 1'b1;
        end else begin
          l1_kind = L_ROW;
          l1_last = (bag_len == 16'd1);
          rem1    = bag_len - 16'd1;
        end
      end else if (!l0_pop && i_bag_valid && (i_bag.kind == BAG_END)) begin
        l1_kind = L_LAST;
        l1_pop  = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Row data
  // ==========================================================================
  logic                  idx_ok0;
  logic                  idx_ok1;
  logic                  wgt_ok0;
  logic                  wgt_ok1;
  logic [           2:0] il1;
  logic [           3:0] wl1;
  logic                  idx1_next;
  logic                  wgt1_next;
  logic [          31:0] index0;
  logic [          31:0] index1;
  logic [    FP16_W-1:0] weight0;
  logic [    FP16_W-1:0] weight1;
  logic                  oor0;
  logic                  oor1;
  logic                  err0;
  logic                  err1;
  logic [AXI_DATA_W-1:0] idx1_data;
  logic [AXI_DATA_W-1:0] wgt1_data;

  assign il1 = il_r + 3'd1;
  assign wl1 = wl_r + 4'd1;
  assign idx1_next = (il_r == 3'd7);
  assign wgt1_next = (wl_r == 4'd15);

  assign idx_ok0 = i_idx_head_valid && (i_idx_head_slot == slot_r);
  assign idx_ok1 = idx1_next ? (i_idx_next_valid && (i_idx_next_slot == slot_r)) : idx_ok0;
  assign wgt_ok0 = !weighted_r || (i_wgt_head_valid && (i_wgt_head_slot == slot_r));
  assign wgt_ok1 = !weighted_r ||
                   (wgt1_next ? (i_wgt_next_valid && (i_wgt_next_slot == slot_r)) : wgt_ok0);

  assign idx1_data = idx1_next ? i_idx_next_data : i_idx_head_data;
  assign wgt1_data = wgt1_next ? i_wgt_next_data : i_wgt_head_data;

  assign index0 = i_idx_head_data[il_r*32+:32];
  assign index1 = idx1_data[il1*32+:32];
  assign oor0 = i_idx_head_oor[il_r];
  assign oor1 = idx1_next ? i_idx_next_oor[il1] : i_idx_head_oor[il1];
  assign err0 = i_idx_head_err || (weighted_r && i_wgt_head_err);
  assign err1    = (idx1_next ? i_idx_next_err : i_idx_head_err) ||
                   (weighted_r && (wgt1_next ? i_wgt_next_err : i_wgt_head_err));
  assign weight0 = weighted_r ? i_wgt_head_data[wl_r*16+:16] : FP16_ONE;
  assign weight1 = weighted_r ? wgt1_data[wl1*16+:16] : FP16_ONE;

  // ==========================================================================
  // Lane outcome
  // ==========================================================================
  logic ok0;
  logic ok1;
  logic row0;
  logic row1;
  logic abort0;
  logic abort1;
  logic skip0;
  logic skip1;
  logic go;

  assign go = i_tok_ready && i_done_ready;
  assign ok0 = (l0_kind != L_NONE) && ((l0_kind != L_ROW) || (idx_ok0 && wgt_ok0));
  assign ok1 = ok0 && (l1_kind != L_NONE) && ((l1_kind != L_ROW) || (idx_ok1 && wgt_ok1));
  assign row0 = ok0 && (l0_kind == L_ROW);
  assign row1 = ok1 && (l1_kind == L_ROW);

  assign abort0 = row0 && (err0 || (oor0 && policy_r));
  assign abort1 = row1 && !abort0 && (err1 || (oor1 && policy_r));
  assign skip0 = row0 && !err0 && oor0 && !policy_r;
  assign skip1 = row1 && !abort0 && !err1 && oor1 && !policy_r;

  function automatic token_t make_token(input lane_e kind, input logic first, input logic last,
                                        input logic skip, input logic [31:0] index,
                                        input logic [FP16_W-1:0] weight,
                                        input logic [SLOT_W-1:0] slot, input logic [SEQ_W-1:0] seq);
    token_t t;
    t        = '0;
    t.slot   = slot;
    t.seq    = seq;
    t.weight = weight;
    case (kind)
      L_ROW: begin
        t.has_row   = !skip;
        t.skip      = skip;
        t.index     = index;
        t.bag_first = first;
        t.bag_last  = last;
      end
      L_EMPTY: begin
        t.bag_first = 1'b1;
        t.bag_last  = 1'b1;
      end
      L_LAST: begin
        t.job_last = 1'b1;
      end
      L_DROP: begin
        t.bag_last = 1'b1;
        t.bag_drop = 1'b1;
      end
      default: begin
      end
    endcase
    return t;
  endfunction

  // ==========================================================================
  // Next state
  // ==========================================================================
  logic      [       1:0] tok_valid;
  token_t    [       1:0] tok;
  logic                   bag_pop;
  logic                   idx_pop;
  logic                   wgt_pop;
  logic                   kill;
  logic                   done;
  logic      [       1:0] n_rows;
  logic      [       3:0] il_sum;
  logic      [       4:0] wl_sum;
  logic                   job_end;
  lane_e                  k0;
  lane_e                  k1;
  end_code_e              end_code;
  logic      [SLOT_W-1:0] done_slot;

  // The sums of the position and skip count are formed ahead of the row
  // decode, which only selects among them.
  logic      [      31:0] pos_plus1;
  logic      [      31:0] pos_plus2;
  logic      [      31:0] skips_plus1;
  logic      [      31:0] skips_plus2;

  assign pos_plus1   = pos_r + 32'd1;
  assign pos_plus2   = pos_r + 32'd2;
  assign skips_plus1 = skips_r + 32'd1;
  assign skips_plus2 = skips_r + 32'd2;

  always_comb begin
    state_n      = state_r;
    pos_n        = pos_r;
    rem_n        = rem_r;
    il_n         = il_r;
    wl_n         = wl_r;
    iused_n      = iused_r;
    wused_n      = wused_r;
    skipped_n    = skipped_r;
    first_skip_n = first_skip_r;
    skips_n      = skips_r;
    status_n     = status_r;
    abort_pos_n  = abort_pos_r;
    start_job    = 1'b0;
    tok_valid    = '0;
    k0           = L_NONE;
    k1           = L_NONE;
    bag_pop      = 1'b0;
    idx_pop      = 1'b0;
    wgt_pop      = 1'b0;
    kill         = 1'b0;
    done         = 1'b0;
    job_end      = 1'b0;
    end_code     = i_bag.code;
    done_slot    = slot_r;
    n_rows       = '0;
    il_sum       = '0;
    wl_sum       = '0;

    case (state_r)
      G_IDLE: begin
        if (go && i_bag_valid) begin
          bag_pop = 1'b1;
          if (i_bag.kind == BAG_START) begin
            start_job = 1'b1;
            state_n   = G_RUN;
          end else begin
            // Job with no bags read
            k0           = L_LAST;
            tok_valid[0] = 1'b1;
            done         = 1'b1;
            done_slot    = i_bag.slot;
          end
        end
      end

      G_RUN: begin
        if (go && i_killed[slot_r]) begin
          k0           = (rem_r != '0) ? L_DROP : L_LAST;
          tok_valid[0] = 1'b1;
          rem_n        = '0;
          state_n      = (rem_r != '0) ? G_LAST : G_DRAIN;
          status_n     = ST_HOST_ABORT;
          abort_pos_n  = NO_POS;
        end else if (go && ok0) begin
          k0           = l0_kind;
          tok_valid[0] = 1'b1;
          bag_pop      = l0_pop;
          if (abort0) begin
            // Bad row ends the job, dropping its bag if any token of it left
            kill        = 1'b1;
            status_n    = err0 ? ST_ABORT_READ : ST_ABORT_INDEX;
            abort_pos_n = pos_r;
            rem_n       = '0;
            state_n     = G_DRAIN;
            if (l0_first) begin
              k0 = L_LAST;
            end else begin
              k0           = L_DROP;
              k1           = L_LAST;
              tok_valid[1] = 1'b1;
            end
          end else begin
            // Skips
            if (skip0 && skip1) begin
              skips_n = skips_plus2;
            end else if (skip0 || skip1) begin
              skips_n = skips_plus1;
            end
            if (!skipped_r && skip0) begin
              first_skip_n = pos_r;
            end else if (!skipped_r && skip1) begin
              first_skip_n = pos_plus1;
            end
            skipped_n = skipped_r || skip0 || skip1;

            if (ok1) begin
              k1           = l1_kind;
              tok_valid[1] = 1'b1;
              bag_pop      = l0_pop || l1_pop;
            end
            if (abort1) begin
              kill        = 1'b1;
              status_n    = err1 ? ST_ABORT_READ : ST_ABORT_INDEX;
              abort_pos_n = pos_plus1;
              rem_n       = '0;
              if (l1_first) begin
                k1      = L_LAST;
                state_n = G_DRAIN;
              end else begin
                k1      = L_DROP;
                state_n = G_LAST;
              end
            end else begin
              rem_n  = ok1 ? rem1 : rem0;
              n_rows = 2'(row0) + 2'(row1);
              if (n_rows == 2'd2) begin
                pos_n = pos_plus2;
              end else if (n_rows == 2'd1) begin
                pos_n = pos_plus1;
              end
              job_end = (l0_kind == L_LAST) || (ok1 && (l1_kind == L_LAST));

              // Index beats
              il_sum  = {1'b0, il_r} + 4'(n_rows);
              il_n    = il_sum[2:0];
              idx_pop = il_sum[3];
              // Lane 1 may already use the beat after the one popped
              iused_n = il_sum[3] ? (il_sum[2:0] != '0) : (iused_r || (n_rows != '0));

              // Weight beats
              if (weighted_r) begin
                wl_sum  = {1'b0, wl_r} + 5'(n_rows);
                wl_n    = wl_sum[3:0];
                wgt_pop = wl_sum[4];
                wused_n = wl_sum[4] ? (wl_sum[3:0] != '0) : (wused_r || (n_rows != '0));
              end

              if (job_end) begin
                // Last partial beats of the job go with the end
                idx_pop = idx_pop || iused_n;
                wgt_pop = wgt_pop || (weighted_r && wused_n);
                done    = 1'b1;
                state_n = G_IDLE;
                case (end_code)
                  END_ABORT_BAG: begin
                    status_n    = ST_ABORT_BAG;
                    abort_pos_n = i_bag.value;
                  end
                  END_ABORT_READ: begin
                    status_n    = ST_ABORT_READ;
                    abort_pos_n = i_bag.value;
                  end
                  default: begin
                  end
                endcase
              end
            end
          end
        end
      end

      G_LAST: begin
        if (go) begin
          k0           = L_LAST;
          tok_valid[0] = 1'b1;
          state_n      = G_DRAIN;
        end
      end

      default: begin
        if (go && i_bag_valid) begin
          bag_pop = 1'b1;
          if (i_bag.kind == BAG_END) begin
            done    = 1'b1;
            state_n = G_IDLE;
          end
        end
      end
    endcase
  end

  // ==========================================================================
  // Tokens
  // ==========================================================================
  always_comb begin
    tok[0] = make_token(
      k0,
      l0_first,
      l0_last,
      skip0,
      index0,
      weight0,
      (state_r == G_IDLE) ? i_bag.slot : slot_r,
      seq_r
    );
    tok[1] = make_token(k1, l1_first, l1_last, skip1, index1, weight1, slot_r, seq_r + SEQ_W'(1));
  end

  assign o_tok_valid = tok_valid;
  assign o_tok       = tok;
  assign o_bag_pop   = bag_pop;
  assign o_idx_pop   = idx_pop;
  assign o_wgt_pop   = wgt_pop;
  assign o_kill      = kill;
  assign o_kill_slot = slot_r;

  // ==========================================================================
  // Summary of the finished job
  // ==========================================================================
  always_comb begin
    o_done                = done;
    o_done_sum            = '0;
    o_done_sum.slot       = done_slot;
    o_done_sum.first_skip = NO_POS;
    o_done_sum.abort_pos  = NO_POS;
    o_done_sum.first_pos  = '0;
    if (state_r == G_IDLE) begin
      case (i_bag.code)
        END_DESC:   o_done_sum.status = ST_DESC_ERROR;
        END_KILLED: o_done_sum.status = ST_HOST_ABORT;
        END_ABORT_BAG: begin
          o_done_sum.status    = ST_ABORT_BAG;
          o_done_sum.abort_pos = i_bag.value;
        end
        END_ABORT_READ: begin
          o_done_sum.status    = ST_ABORT_READ;
          o_done_sum.abort_pos = i_bag.value;
        end
        default:    o_done_sum.status = ST_OK;
      endcase
    end else begin
      o_done_sum.status     = status_n;
      o_done_sum.abort_pos  = abort_pos_n;
      o_done_sum.first_skip = first_skip_n;
      o_done_sum.skip_count = skips_n;
      o_done_sum.first_pos  = first_pos_r;
    end
    if (i_host_abort[done_slot]) begin
      o_done_sum.status    = ST_HOST_ABORT;
      o_done_sum.abort_pos = NO_POS;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic [SLOT_W-1:0] start_slot;
  logic [      31:0] start_pos;

  assign start_slot = i_bag.slot;
  assign start_pos  = i_bag.value;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= G_IDLE;
      slot_r       <= '0;
      weighted_r   <= 1'b0;
      policy_r     <= 1'b0;
      pos_r        <= '0;
      rem_r        <= '0;
      il_r         <= '0;
      wl_r         <= '0;
      iused_r      <= 1'b0;
      wused_r      <= 1'b0;
      skipped_r    <= 1'b0;
      first_skip_r <= NO_POS;
      skips_r      <= '0;
      status_r     <= ST_OK;
      abort_pos_r  <= NO_POS;
      first_pos_r  <= '0;
      seq_r        <= '0;
    end else begin
      state_r <= state_n;
      seq_r   <= seq_r + SEQ_W'(tok_valid[0]) + SEQ_W'(tok_valid[1]);
      if (start_job) begin
        slot_r       <= start_slot;
        weighted_r   <= i_weighted[start_slot];
        policy_r     <= i_policy[start_slot];
        pos_r        <= start_pos;
        first_pos_r  <= start_pos;
        rem_r        <= '0;
        il_r         <= i_idx_lane[start_slot] + start_pos[2:0];
        wl_r         <= i_wgt_lane[start_slot] + start_pos[3:0];
        iused_r      <= 1'b0;
        wused_r      <= 1'b0;
        skipped_r    <= 1'b0;
        first_skip_r <= NO_POS;
        skips_r      <= '0;
        status_r     <= ST_OK;
        abort_pos_r  <= NO_POS;
      end else begin
        pos_r        <= pos_n;
        rem_r        <= rem_n;
        il_r         <= il_n;
        wl_r         <= wl_n;
        iused_r      <= iused_n;
        wused_r      <= wused_n;
        skipped_r    <= skipped_n;
        first_skip_r <= first_skip_n;
        skips_r      <= skips_n;
        status_r     <= status_n;
        abort_pos_r  <= abort_pos_n;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_lane1_with_lane0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tok_valid[1] |-> o_tok_valid[0]);
  a_tokens_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_tok_valid) |-> i_tok_ready);
  a_bag_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bag_pop && (state_r != G_IDLE) |-> (i_bag.slot == slot_r));
  a_no_start_inside_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bag_pop && (state_r != G_IDLE) |-> (i_bag.kind != BAG_START));
  a_no_bag_outside_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bag_pop && (state_r == G_IDLE) |-> (i_bag.kind != BAG_LEN));
  a_pop_has_bag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bag_pop |-> i_bag_valid);
  a_idx_pop_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idx_pop |-> i_idx_head_valid && (i_idx_head_slot == slot_r));
  a_wgt_pop_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wgt_pop |-> i_wgt_head_valid && (i_wgt_head_slot == slot_r));
  a_one_job_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_tok_valid[0] && o_tok_valid[1] && o_tok[0].job_last && o_tok[1].job_last));
  for (genvar k = 0; k < 2; k++) begin : g_skip_checks
    // A skip is one index position under the skip policy and nothing else
    a_skip_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tok_valid[k] && o_tok[k].skip |->
        !o_tok[k].has_row && !o_tok[k].job_last && !o_tok[k].bag_drop && !policy_r);
  end
`endif

endmodule
