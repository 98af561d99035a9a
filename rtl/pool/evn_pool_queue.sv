// ============================================================================
// evn_pool_queue.sv : four-push, one-pop queue of flops
// ============================================================================

module evn_pool_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter int PUSH  = 4
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic [           PUSH-1:0]            i_push,
    input  logic [           PUSH-1:0][WIDTH-1:0] i_push_data,
    input  logic                                  i_pop,
    output logic [          WIDTH-1:0]            o_head,
    output logic                                  o_empty,
    output logic [$clog2(DEPTH+1)-1:0]            o_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic [  DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [  PTR_W-1:0]            head_r;
  logic [  PTR_W-1:0]            tail_r;
  logic [COUNT_W-1:0]            count_r;
  logic [   PUSH-1:0][PTR_W-1:0] rank;
  logic [COUNT_W-1:0]            push_count;

  // ==========================================================================
  // Compaction
  // ==========================================================================
  always_comb begin
    push_count = '0;
    for (int p = 0; p < PUSH; p++) begin
      rank[p]    = PTR_W'(push_count);
      push_count = push_count + COUNT_W'(i_push[p]);
    end
  end

  // ==========================================================================
  // Pointers and storage
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + PTR_W'(i_pop);
      tail_r  <= tail_r + PTR_W'(push_count);
      count_r <= count_r + push_count - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PUSH; p++) begin
      if (i_push[p]) begin
        mem_r[tail_r+rank[p]] <= i_push_data[p];
      end
    end
  end

  assign o_head  = mem_r[head_r];
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $fatal(1, "queue depth must be a power of two");
  end

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(count_r) + 32'(push_count) - 32'(i_pop) <= DEPTH);
`endif

endmodule
