// ============================================================================
// evn_axi_window_master.sv : AXI4 master for the table load window
// ============================================================================

module evn_axi_window_master
  import evn_bfm_pkg::*;
#(
    parameter int ID_W   = 4,
    parameter int ADDR_W = 34
) (
    input logic i_clk,
    input logic i_rst_n,

    // ==========================================================================
    // Write address, data and response
    // ==========================================================================
    output logic              o_awvalid,
    input  logic              i_awready,
    output logic [  ID_W-1:0] o_awid,
    output logic [ADDR_W-1:0] o_awaddr,
    output logic [       7:0] o_awlen,
    output logic [       2:0] o_awsize,
    output logic [       1:0] o_awburst,
    output logic              o_wvalid,
    input  logic              i_wready,
    output logic [     255:0] o_wdata,
    output logic [      31:0] o_wstrb,
    output logic              o_wlast,
    input  logic              i_bvalid,
    output logic              o_bready,
    input  logic [  ID_W-1:0] i_bid,
    input  logic [       1:0] i_bresp,

    // ==========================================================================
    // Read address and data
    // ==========================================================================
    output logic              o_arvalid,
    input  logic              i_arready,
    output logic [  ID_W-1:0] o_arid,
    output logic [ADDR_W-1:0] o_araddr,
    output logic [       7:0] o_arlen,
    output logic [       2:0] o_arsize,
    output logic [       1:0] o_arburst,
    input  logic              i_rvalid,
    output logic              o_rready,
    input  logic [  ID_W-1:0] i_rid,
    input  logic [     255:0] i_rdata,
    input  logic [       1:0] i_rresp,
    input  logic              i_rlast
);

  // ==========================================================================
  // Knobs and state
  // ==========================================================================
  int unsigned     gap_pct = 0;
  int unsigned     ready_pct = 100;

  window_burst     aw_q               [$];
  window_burst     w_q                [$];
  window_burst     resp_q             [$];
  window_burst     completed          [$];
  int unsigned     w_beat;
  int unsigned     w_bursts_sent;
  int unsigned     writes_posted;
  int unsigned     writes_done;
  int unsigned     reads_open;
  longint unsigned cycle;

  semaphore        read_lock = new(1);

  initial begin
    o_awvalid = 1'b0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
    o_awid    = '0;
    o_awaddr  = '0;
    o_awlen   = '0;
    o_awsize  = '0;
    o_awburst = '0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_wlast   = 1'b0;
    o_arid    = '0;
    o_araddr  = '0;
    o_arlen   = '0;
    o_arsize  = '0;
    o_arburst = '0;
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
  // Posting writes
  // ==========================================================================
  function automatic void post(window_burst b);
    if (b.data.size() != b.len + 1 || b.strb.size() != b.len + 1) begin
      $fatal(1, "window burst at 0x%0h: %0d beats for AWLEN %0d", b.addr, b.data.size(), b.len);
    end
    b.done = 1'b0;
    aw_q.push_back(b);
    w_q.push_back(b);
    writes_posted++;
  endfunction

  // Presents the address and first beat at once, for an access in the first
  // cycle after reset. Both write channels must be idle.
  function automatic void post_now(window_burst b);
    if (aw_q.size() != 0 || w_q.size() != 0) fail("window post_now with writes queued");
    post(b);
    o_awvalid <= 1'b1;
    o_awid    <= b.id;
    o_awaddr  <= b.addr;
    o_awlen   <= b.len;
    o_awsize  <= b.size;
    o_awburst <= b.burst;
    o_wvalid  <= 1'b1;
    o_wdata   <= b.data[0];
    o_wstrb   <= b.strb[0];
    o_wlast   <= (b.len == 0);
  endfunction

  task automatic wait_done(window_burst b);
    while (!b.done) @(posedge i_clk);
  endtask

  task automatic wait_idle();
    while (writes_done != writes_posted) @(posedge i_clk);
  endtask

  function automatic bit idle();
    return writes_done == writes_posted;
  endfunction

  // ==========================================================================
  // Write channels
  // ==========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (resp_q[i]) resp_q[i].done = 1'b1;
      foreach (aw_q[i]) aw_q[i].done = 1'b1;
      foreach (w_q[i]) w_q[i].done = 1'b1;
      aw_q.delete();
      w_q.delete();
      resp_q.delete();
      completed.delete();
      w_beat        = 0;
      w_bursts_sent = 0;
      writes_done   = writes_posted;
      o_awvalid <= 1'b0;
      o_wvalid  <= 1'b0;
      o_wlast   <= 1'b0;
      o_bready  <= 1'b0;
    end else begin
      cycle++;

      // Address handshake
      if (o_awvalid && i_awready) begin
        window_burst b;
        b              = aw_q.pop_front();
        b.accept_cycle = cycle;
        resp_q.push_back(b);
      end
      if (!(o_awvalid && !i_awready)) begin
        if (aw_q.size() > 0 && !(gap_pct > 0 && chance(gap_pct))) begin
          o_awvalid <= 1'b1;
          o_awid    <= aw_q[0].id;
          o_awaddr  <= aw_q[0].addr;
          o_awlen   <= aw_q[0].len;
          o_awsize  <= aw_q[0].size;
          o_awburst <= aw_q[0].burst;
        end else begin
          o_awvalid <= 1'b0;
        end
      end

      // Data handshake
      if (o_wvalid && i_wready) begin
        w_beat++;
        if (w_beat > w_q[0].len) begin
          void'(w_q.pop_front());
          w_beat = 0;
          w_bursts_sent++;
        end
      end
      if (!(o_wvalid && !i_wready)) begin
        if (w_q.size() > 0 && !(gap_pct > 0 && chance(gap_pct))) begin
          o_wvalid <= 1'b1;
          o_wdata  <= w_q[0].data[w_beat];
          o_wstrb  <= w_q[0].strb[w_beat];
          o_wlast  <= (w_beat == w_q[0].len);
        end else begin
          o_wvalid <= 1'b0;
        end
      end

      // Response, in order of address acceptance
      if (i_bvalid && o_bready) begin
        if (resp_q.size() == 0) begin
          fail($sformatf("window write response id %0h with no write outstanding", i_bid));
        end else begin
          window_burst b;
          b = resp_q.pop_front();
          if (w_bursts_sent == 0) begin
            fail($sformatf("window write response id %0h before the last beat of its burst", i_bid
                 ));
          end else begin
            w_bursts_sent--;
          end
          if (i_bid !== b.id) begin
            fail($sformatf(
                 "window write response id %0h, expected id %0h (burst at 0x%0h)",
                 i_bid,
                 b.id,
                 b.addr
                 ));
          end
          if (i_bresp !== b.expect_resp) begin
            fail($sformatf(
                 "window write at 0x%0h id %0h: BRESP %0d, expected %0d",
                 b.addr,
                 b.id,
                 i_bresp,
                 b.expect_resp
                 ));
          end
          b.resp = i_bresp;
          b.done = 1'b1;
          completed.push_back(b);
          writes_done++;
        end
      end
      o_bready <= chance(ready_pct);
    end
  end

  // ==========================================================================
  // Read, answered with SLVERR and zero data
  // ==========================================================================
  task automatic read_burst(input logic [ID_W-1:0] id, input logic [ADDR_W-1:0] addr,
                            input logic [7:0] len, output bit ok);
    int unsigned beat;
    read_lock.get(1);
    ok = 1'b0;
    if (!i_rst_n) begin
      read_lock.put(1);
      return;
    end
    o_arvalid <= 1'b1;
    o_arid    <= id;
    o_araddr  <= addr;
    o_arlen   <= len;
    o_arsize  <= 3'd5;
    o_arburst <= 2'b01;
    do begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        o_arvalid <= 1'b0;
        read_lock.put(1);
        return;
      end
    end while (!i_arready);
    o_arvalid <= 1'b0;
    reads_open++;
    beat = 0;
    o_rready <= chance(ready_pct);
    while (beat <= len) begin
      @(posedge i_clk);
      if (!i_rst_n) begin
        o_rready <= 1'b0;
        reads_open = 0;
        read_lock.put(1);
        return;
      end
      if (i_rvalid && o_rready) begin
        if (i_rid !== id)
          fail($sformatf("window read beat %0d: RID %0h, expected %0h", beat, i_rid, id));
        if (i_rresp !== 2'b10)
          fail($sformatf("window read beat %0d: RRESP %0d, expected SLVERR", beat, i_rresp));
        if (i_rdata !== '0) fail($sformatf("window read beat %0d: data not zero", beat));
        if (i_rlast !== (beat == len)) begin
          fail($sformatf("window read beat %0d of %0d: RLAST %0b", beat, len + 1, i_rlast));
        end
        beat++;
      end
      o_rready <= chance(ready_pct);
    end
    o_rready <= 1'b0;
    reads_open--;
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
      {i_bid, i_bresp}
  ))
  else fail("window B changed or dropped before BREADY");

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && !o_rready |=> i_rvalid && $stable(
      {i_rid, i_rdata, i_rresp, i_rlast}
  ))
  else fail("window R changed or dropped before RREADY");

  a_r_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> reads_open > 0)
  else fail("window read data with no read outstanding");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_awready, i_wready, i_bvalid, i_arready, i_rvalid}
  ))
  else fail("window slave handshake signal unknown");

  a_reset_quiet :
  assert property (@(posedge i_clk)
    reset_edges > 0 && !i_rst_n |-> !i_awready && !i_wready && !i_bvalid && !i_arready && !i_rvalid)
  else fail("window slave valid or ready high during reset");

endmodule
