// ============================================================================
// evn_refresh_ledger.sv : owed-refresh ledger and accrual timer
// ============================================================================

module evn_refresh_ledger
  import evn_pkg::*;
#(
    parameter int NUM_BANKS = 16
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_run,
    input  logic                                    i_hold,
    input  logic                                    i_all_bank,
    input  logic        [   REFI_W-1:0]             i_trefi,
    input  logic        [  LIMIT_W-1:0]             i_postpone,
    input  logic        [  LIMIT_W-1:0]             i_pullin,
    input  logic        [NUM_BANKS-1:0]             i_paid,
    input  logic                                    i_exit_self,
    output logic        [NUM_BANKS-1:0]             o_accrue,
    output logic signed [NUM_BANKS-1:0][OWED_W-1:0] o_owed,
    output logic                                    o_lag
);

  localparam int BANK_IDX_W = $clog2(NUM_BANKS);
  localparam int DUE_W = REFI_W + 2;
  localparam int SUM_W = OWED_W + 2;

  typedef logic signed [OWED_W-1:0] owed_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [DUE_W-1:0] due_t;

  localparam sum_t OWED_MAX = sum_t'((1 << (OWED_W - 1)) - 1);

  // ==========================================================================
  // Accrual timer
  // ==========================================================================
  // Accrual event e falls at device clock floor(e * tREFI / NUM_BANKS) after
  // the start in per-bank modes and names bank e mod NUM_BANKS. The interval
  // is kept as an integer part and a BANK_IDX_W-bit fraction, so no divide
  // is needed. In all-bank mode every bank accrues at each tREFI boundary.
  logic                  run_r;
  due_t                  due_r;
  due_t                  due_nxt;
  logic [BANK_IDX_W-1:0] frac_r;
  logic [BANK_IDX_W-1:0] frac_nxt;
  logic [BANK_IDX_W-1:0] next_bank_r;
  logic [BANK_IDX_W-1:0] next_bank_nxt;
  logic                  event_now;
  logic [  BANK_IDX_W:0] frac_sum;
  due_t                  gap;

  assign event_now = run_r && i_run && !i_hold && (due_r < due_t'(2));
  assign frac_sum  = {1'b0, frac_r} + {1'b0, i_trefi[BANK_IDX_W-1:0]};

  always_comb begin
    if (i_all_bank) begin
      gap = due_t'(i_trefi);
    end else begin
      gap = due_t'(i_trefi[REFI_W-1:BANK_IDX_W]) + due_t'(frac_sum[BANK_IDX_W]);
    end
  end

  always_comb begin
    due_nxt       = due_r;
    frac_nxt      = frac_r;
    next_bank_nxt = next_bank_r;
    if (i_run && !run_r) begin
      due_nxt       = i_all_bank ? due_t'(i_trefi) : '0;
      frac_nxt      = '0;
      next_bank_nxt = '0;
    end else if (run_r && !i_hold) begin
      if (event_now) begin
        due_nxt = due_r - due_t'(2) + gap;
        if (!i_all_bank) begin
          frac_nxt      = frac_sum[BANK_IDX_W-1:0];
          next_bank_nxt = next_bank_r + BANK_IDX_W'(1);
        end
      end else begin
        due_nxt = due_r - due_t'(2);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r       <= 1'b0;
      due_r       <= '0;
      frac_r      <= '0;
      next_bank_r <= '0;
    end else begin
      run_r       <= i_run;
      due_r       <= due_nxt;
      frac_r      <= frac_nxt;
      next_bank_r <= next_bank_nxt;
    end
  end

  always_comb begin
    o_accrue = '0;
    if (event_now) begin
      if (i_all_bank) begin
        o_accrue = '1;
      end else begin
        o_accrue[next_bank_r] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Ledger
  // ==========================================================================
  owed_t [NUM_BANKS-1:0] owed_r;
  owed_t [NUM_BANKS-1:0] owed_nxt;
  logic  [NUM_BANKS-1:0] over;
  sum_t                  floor_level;
  sum_t                  force_level;

  assign floor_level = -sum_t'({1'b0, i_pullin});
  assign force_level = (i_postpone == '0) ? sum_t'(1) : sum_t'({1'b0, i_postpone});

  // The paid and exit inputs follow the issued commands late in the cycle.
  // Every outcome is formed ahead from registers, and those inputs only
  // select one.
  function automatic logic [OWED_W:0] settle(input owed_t held, input logic accrue,
                                             input logic exit_self, input logic paid,
                                             input sum_t floor_at, input sum_t force_at);
    sum_t level;
    level = sum_t'(held) + sum_t'(accrue) + sum_t'(exit_self) - sum_t'(paid);
    if (paid && level < floor_at) begin
      level = (sum_t'(held) < floor_at) ? sum_t'(held) : floor_at;
    end
    if (level > OWED_MAX) begin
      level = OWED_MAX;
    end
    return {(accrue || exit_self) && (level > force_at), owed_t'(level)};
  endfunction

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [3:0][OWED_W:0] outcome;
      for (int c = 0; c < 4; c++) begin
        outcome[c] = settle(owed_r[b], o_accrue[b], c[1], c[0], floor_level, force_level);
      end
      {over[b], owed_nxt[b]} = outcome[{i_exit_self, i_paid[b]}];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      o_lag  <= 1'b0;
    end else if (!i_run) begin
      owed_r <= '0;
      o_lag  <= 1'b0;
    end else begin
      owed_r <= owed_nxt;
      o_lag  <= |over;
    end
  end

  assign o_owed = owed_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // one bank accrues per cycle in per-bank modes
  a_one_accrual :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_all_bank |-> $countones(
      o_accrue
  ) <= 1);

  // accrual events are never missed
  a_due_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r && i_run |-> due_r >= 0);

  // intervals that the fraction scheme can follow
  a_trefi_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run |-> int'(i_trefi) >= 4 * NUM_BANKS);

  // paid refreshes never take a bank below the floor
  logic below_floor;

  always_comb begin
    below_floor = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (sum_t'(owed_r[b]) < floor_level) begin
        below_floor = 1'b1;
      end
    end
  end

  a_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !below_floor);
`endif

endmodule
