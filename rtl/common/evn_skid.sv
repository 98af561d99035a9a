// ============================================================================
// evn_skid.sv : registered two-entry skid buffer
// ============================================================================

module evn_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             main_valid_r;
  logic [WIDTH-1:0] main_data_r;
  logic             skid_valid_r;
  logic [WIDTH-1:0] skid_data_r;
  logic             accept;
  logic             drain;

  // The ready flop is the skid-empty state. It is gated with the reset so
  // that no transfer is taken while the reset is asserted.
  assign o_ready = !skid_valid_r && i_rst_n;
  assign o_valid = main_valid_r;
  assign o_data  = main_data_r;

  assign accept  = i_valid && o_ready;
  assign drain   = main_valid_r && i_ready;

  // ==========================================================================
  // Control
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      main_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (skid_valid_r) begin
        if (drain) begin
          skid_valid_r <= 1'b0;
        end
      end else if (accept && main_valid_r && !i_ready) begin
        skid_valid_r <= 1'b1;
      end

      if (drain || !main_valid_r) begin
        main_valid_r <= skid_valid_r || accept;
      end
    end
  end

  // ==========================================================================
  // Data
  // ==========================================================================
  always_ff @(posedge i_clk) begin
    if (accept && main_valid_r && !i_ready) begin
      skid_data_r <= i_data;
    end
    if (drain || !main_valid_r) begin
      main_data_r <= skid_valid_r ? skid_data_r : i_data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_skid_only_when_main :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> main_valid_r);
  a_in_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));
`endif

endmodule
