// ============================================================================
// evn_fifo_2lane.sv : flop FIFO with two push and two pop lanes
// ============================================================================

module evn_fifo_2lane #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 8
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic [                1:0]            i_push,
    input  logic [                1:0][WIDTH-1:0] i_push_data,
    input  logic [                1:0]            i_pop,
    output logic [                1:0]            o_valid,
    output logic [                1:0][WIDTH-1:0] o_pop_data,
    output logic [$clog2(DEPTH+1)-1:0]            o_count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PTR_W = $clog2(DEPTH);

  logic [  WIDTH-1:0] mem_r      [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [        1:0] push_count;
  logic [        1:0] pop_count;
  logic [  PTR_W-1:0] wr_slot;

  // Lane 1 is used only together with lane 0
  assign push_count = 2'(i_push[0]) + 2'(i_push[1]);
  assign pop_count  = 2'(i_pop[0]) + 2'(i_pop[1]);
  assign wr_slot    = wr_ptr_r + PTR_W'(i_push[0]);

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(push_count);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop_count);
      count_r  <= count_r + COUNT_W'(push_count) - COUNT_W'(pop_count);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (i_push[0]) begin
      mem_r[wr_ptr_r] <= i_push_data[0];
    end
    if (i_push[1]) begin
      mem_r[wr_slot] <= i_push_data[1];
    end
  end

  assign o_pop_data[0] = mem_r[rd_ptr_r];
  assign o_pop_data[1] = mem_r[rd_ptr_r+PTR_W'(1)];
  assign o_valid[0]    = (count_r != '0);
  assign o_valid[1]    = (count_r > COUNT_W'(1));
  assign o_count       = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_depth_pow2 :
  assert property (@(posedge i_clk) (DEPTH & (DEPTH - 1)) == 0);
  a_push_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push[1] |-> i_push[0]);
  a_pop_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop[1] |-> i_pop[0]);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(count_r) + int'(push_count) - int'(pop_count) <= DEPTH);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_pop & ~o_valid) == 2'b00);
`endif

endmodule
