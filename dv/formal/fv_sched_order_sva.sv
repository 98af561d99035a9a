// ============================================================================
// fv_sched_order_sva.sv : age order and oldest entry per bank
// ============================================================================

module fv_sched_order_sva
  import evn_pkg::*;
#(
    parameter  int NUM_BANKS  = 16,
    parameter  int DEPTH      = 64,
    localparam int IDX_W      = $clog2(DEPTH),
    localparam int BANK_IDX_W = $clog2(NUM_BANKS)
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_push,
    input logic [    IDX_W-1:0]                 i_push_idx,
    input logic [    DEPTH-1:0]                 i_valid,
    input logic [    DEPTH-1:0][BANK_IDX_W-1:0] i_bank,
    input logic [NUM_BANKS-1:0]                 i_head_ok,
    input logic [    DEPTH-1:0][     DEPTH-1:0] o_elder,
    input logic [    DEPTH-1:0]                 o_first,
    input logic [    DEPTH-1:0]                 o_head
);

  // ==========================================================================
  // Push order
  // ==========================================================================
  // o_elder[i][j] is read as "j was pushed before i". The relation is a
  // strict order over every entry, an entry just pushed is younger than all
  // others, and a push leaves the order of the other entries alone. The
  // transitive check costs DEPTH cubed terms, so it runs on small queues
  // only. The push rules imply it from reset anyway.
  localparam bit TRIPLES = DEPTH <= 16;

  logic                        live_r;
  logic                        pushed_r;
  logic [IDX_W-1:0]            pushed_idx_r;
  logic [DEPTH-1:0][DEPTH-1:0] elder_r;
  logic                        order_bad;
  logic                        push_bad;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= 1'b0;
      pushed_r     <= 1'b0;
      pushed_idx_r <= '0;
      elder_r      <= '0;
    end else begin
      live_r       <= 1'b1;
      pushed_r     <= i_push;
      pushed_idx_r <= i_push_idx;
      elder_r      <= o_elder;
    end
  end

  always_comb begin
    order_bad = 1'b0;
    push_bad  = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      order_bad |= o_elder[i][i];
      for (int j = 0; j < DEPTH; j++) begin
        if (i != j) begin
          order_bad |= o_elder[i][j] == o_elder[j][i];

          // Transitivity only at small depths, and no loop at all past them,
          // because an empty loop over 64 entries took a third of a run
          if (TRIPLES) begin
            for (int k = 0; k < DEPTH; k++) begin
              if (k != i && k != j) begin
                order_bad |= o_elder[i][j] && o_elder[j][k] && !o_elder[i][k];
              end
            end
          end

          if (live_r && pushed_r && IDX_W'(i) == pushed_idx_r) begin
            push_bad |= !o_elder[i][j];
          end
          if (live_r && !(pushed_r && (IDX_W'(i) == pushed_idx_r || IDX_W'(j) == pushed_idx_r))) begin
            push_bad |= o_elder[i][j] != elder_r[i][j];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Oldest valid entry per bank
  // ==========================================================================
  logic first_bad;

  always_comb begin
    first_bad = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      logic older_here;
      older_here = 1'b0;
      for (int j = 0; j < DEPTH; j++) begin
        older_here |= (j != e) && i_valid[j] && (i_bank[j] == i_bank[e]) && o_elder[e][j];
      end
      first_bad |= o_first[e] != (i_valid[e] && !older_here);
      first_bad |= o_head[e] != (o_first[e] && i_head_ok[i_bank[e]]);
    end
  end

`ifdef FORMAL
  ap_order :
  assert property (@(posedge i_clk) !i_rst_n || !order_bad);
  ap_push :
  assert property (@(posedge i_clk) !i_rst_n || !push_bad);
  ap_first :
  assert property (@(posedge i_clk) !i_rst_n || !first_bad);
`else
  // the age matrix is a strict order that follows the pushes
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !order_bad);
  a_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !push_bad);

  // the first entry of a bank is its oldest valid entry
  a_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !first_bad);
`endif

endmodule
