// ============================================================================
// fv_sched_bank.sv : formal harness for the scheduler's bank state
// ============================================================================

module fv_sched_bank
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 2,
    localparam int BANK_IDX_W = $clog2(NUM_BANKS)
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic     [1:0] i_issue_valid,
    input phy_cmd_t [1:0] i_issue
);

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // Commands are free, legal or not, so the state follows any command stream.
  logic [          1:0]                 act_valid;
  logic [          1:0][BANK_IDX_W-1:0] act_bank;
  logic [          1:0][     ROW_W-1:0] act_row;
  logic [NUM_BANKS-1:0]                 close;
  logic [NUM_BANKS-1:0]                 open;
  logic [NUM_BANKS-1:0]                 open_nxt;
  logic [NUM_BANKS-1:0][     ROW_W-1:0] row_nxt;
  logic [NUM_BANKS-1:0]                 touched;

  evn_sched_bank #(
      .NUM_BANKS(NUM_BANKS)
  ) u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue_valid(i_issue_valid),
      .i_issue      (i_issue),
      .o_act_valid  (act_valid),
      .o_act_bank   (act_bank),
      .o_act_row    (act_row),
      .o_close      (close),
      .o_open       (open),
      .o_open_nxt   (open_nxt),
      .o_row_nxt    (row_nxt),
      .o_touched    (touched)
  );

  fv_sched_bank_sva #(
      .NUM_BANKS(NUM_BANKS)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_issue_valid(i_issue_valid),
      .i_issue      (i_issue),
      .o_act_valid  (act_valid),
      .o_act_bank   (act_bank),
      .o_act_row    (act_row),
      .o_close      (close),
      .o_open       (open),
      .o_open_nxt   (open_nxt),
      .o_row_nxt    (row_nxt),
      .o_touched    (touched),
      .i_row        (u_bank.row_r)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    assume (i_rst_n == started_r);
  end

endmodule
