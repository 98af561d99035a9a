// ============================================================================
// evn_rob_queue.sv : four-port circular queue of flops
// ============================================================================

module evn_rob_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 8,
    parameter int PORTS = 4
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic [$clog2(PORTS+1)-1:0]            i_push_count,
    input  logic [          PORTS-1:0][WIDTH-1:0] i_push_data,
    input  logic [$clog2(PORTS+1)-1:0]            i_pop_count,
    output logic [          PORTS-1:0][WIDTH-1:0] o_head_data,
    output logic [          DEPTH-1:0][WIDTH-1:0] o_entries,
    output logic [          DEPTH-1:0]            o_occupied,
    output logic [  $clog2(DEPTH)-1:0]            o_head,
    output logic [$clog2(DEPTH+1)-1:0]            o_count
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PORT_W = $clog2(PORTS + 1);

  logic [  DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [  PTR_W-1:0]            head_r;
  logic [  PTR_W-1:0]            tail_r;
  logic [COUNT_W-1:0]            count_r;
  logic [  DEPTH-1:0]            occupied_r;

  // ==========================================================================
  // Pointers
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_r + PTR_W'(i_pop_count);
      tail_r  <= tail_r + PTR_W'(i_push_count);
      count_r <= count_r + COUNT_W'(i_push_count) - COUNT_W'(i_pop_count);
    end
  end

  // Entry occupancy
  // A slot popped and pushed in one cycle stays occupied, so pushes are applied
  // after pops.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (PORT_W'(p) < i_pop_count) begin
          occupied_r[head_r+PTR_W'(p)] <= 1'b0;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (PORT_W'(p) < i_push_count) begin
          occupied_r[tail_r+PTR_W'(p)] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (PORT_W'(p) < i_push_count) begin
        mem_r[tail_r+PTR_W'(p)] <= i_push_data[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      o_head_data[p] = mem_r[head_r+PTR_W'(p)];
    end
  end

  assign o_entries  = mem_r;
  assign o_occupied = occupied_r;
  assign o_head     = head_r;
  assign o_count    = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << PTR_W) && DEPTH >= PORTS)
    else $fatal(1, "queue depth must be a power of two of at least PORTS");
  end

  a_pop_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_W'(i_pop_count) <= count_r);
  a_push_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r - COUNT_W'(i_pop_count) + COUNT_W'(i_push_count) <= COUNT_W'(DEPTH));
  a_occupied_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(occupied_r) == int'(count_r));
  a_push_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_count <= PORT_W'(PORTS));
`endif

endmodule
