// ============================================================================
// evn_axil_master.sv : AXI4-Lite register master
// ============================================================================

module evn_axil_master #(
    parameter int ADDR_W = 16
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_awvalid,
    input  logic              i_awready,
    output logic [ADDR_W-1:0] o_awaddr,
    output logic              o_wvalid,
    input  logic              i_wready,
    output logic [      31:0] o_wdata,
    output logic [       3:0] o_wstrb,
    input  logic              i_bvalid,
    output logic              o_bready,
    input  logic [       1:0] i_bresp,
    output logic              o_arvalid,
    input  logic              i_arready,
    output logic [ADDR_W-1:0] o_araddr,
    input  logic              i_rvalid,
    output logic              o_rready,
    input  logic [      31:0] i_rdata,
    input  logic [       1:0] i_rresp
);

  // ==========================================================================
  // Knobs and state
  // ==========================================================================
  int unsigned gap_pct = 0;
  int unsigned ready_pct = 100;
  int unsigned writes_open = 0;
  int unsigned reads_open = 0;
  bit          aborted = 1'b0;

  semaphore    write_lock = new(1);
  semaphore    read_lock = new(1);

  initial begin
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
    o_awaddr  = '0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_araddr  = '0;
  end

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic bit chance(int unsigned pct);
    return (pct >= 100) || ($urandom_range(99) < pct);
  endfunction

  // ==========================================================================
  // Reset drops every request and releases waiting tasks
  // ==========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_bready  <= 1'b0;
      o_arvalid <= 1'b0;
      o_rready  <= 1'b0;
      writes_open = 0;
      reads_open  = 0;
    end
  end

  // ==========================================================================
  // Register write
  // ==========================================================================
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data, output bit ok);
    bit aw_done;
    bit w_done;
    write_lock.get(1);
    ok = 1'b0;
    while (gap_pct > 0 && chance(gap_pct)) @(posedge i_clk);
    if (!i_rst_n) begin
      write_lock.put(1);
      return;
    end
    o_awvalid <= 1'b1;
    o_awaddr  <= addr;
    o_wvalid  <= 1'b1;
    o_wdata   <= data;
    o_wstrb   <= 4'hf;
    aw_done = 1'b0;
    w_done  = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        write_lock.put(1);
        return;
      end
      if (o_awvalid && i_awready) begin
        aw_done = 1'b1;
        o_awvalid <= 1'b0;
      end
      if (o_wvalid && i_wready) begin
        w_done = 1'b1;
        o_wvalid <= 1'b0;
      end
    end
    writes_open++;
    o_bready <= chance(ready_pct);
    forever begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        write_lock.put(1);
        return;
      end
      if (i_bvalid && o_bready) break;
      o_bready <= chance(ready_pct);
    end
    o_bready <= 1'b0;
    writes_open--;
    if (i_bresp != 2'b00) fail($sformatf("register write 0x%04h: BRESP %0d", addr, i_bresp));
    ok = 1'b1;
    write_lock.put(1);
  endtask

  // ==========================================================================
  // Register read
  // ==========================================================================
  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data, output bit ok);
    read_lock.get(1);
    ok   = 1'b0;
    data = 'x;
    while (gap_pct > 0 && chance(gap_pct)) @(posedge i_clk);
    if (!i_rst_n) begin
      read_lock.put(1);
      return;
    end
    o_arvalid <= 1'b1;
    o_araddr  <= addr;
    do begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        read_lock.put(1);
        return;
      end
    end while (!i_arready);
    reads_open++;
    o_arvalid <= 1'b0;
    o_rready  <= chance(ready_pct);
    forever begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        read_lock.put(1);
        return;
      end
      if (i_rvalid && o_rready) break;
      o_rready <= chance(ready_pct);
    end
    o_rready <= 1'b0;
    reads_open--;
    data = i_rdata;
    if (i_rresp != 2'b00) fail($sformatf("register read 0x%04h: RRESP %0d", addr, i_rresp));
    ok = 1'b1;
    read_lock.put(1);
  endtask

  // Edges seen in reset; outputs are checked from the second one on, because
  // the first edge is the one that resets the engine's flops.
  int unsigned reset_edges = 0;

  always @(posedge i_clk) reset_edges <= i_rst_n ? 0 : reset_edges + 1;

  // ==========================================================================
  // Assertions on the engine side
  // ==========================================================================
  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && !o_bready |=> i_bvalid && $stable(
      i_bresp
  ))
  else fail("register B changed or dropped before BREADY");

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && !o_rready |=> i_rvalid && $stable(
      {i_rdata, i_rresp}
  ))
  else fail("register R changed or dropped before RREADY");

  a_b_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> writes_open > 0)
  else fail("register write response without a write");

  a_r_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> reads_open > 0)
  else fail("register read data without a read");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_awready, i_wready, i_bvalid, i_arready, i_rvalid}
  ))
  else fail("register slave handshake signal unknown");

  a_reset_quiet :
  assert property (@(posedge i_clk)
    reset_edges > 0 && !i_rst_n |-> !i_awready && !i_wready && !i_bvalid && !i_arready && !i_rvalid)
  else fail("register slave valid or ready high during reset");

endmodule
