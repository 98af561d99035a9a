// ============================================================================
// evn_axi_host_mem.sv : AXI4 host memory slave with sparse contents
// ============================================================================

module evn_axi_host_mem
  import evn_bfm_pkg::*;
#(
    parameter int ID_W   = 4,
    parameter int ADDR_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // ==========================================================================
    // Write address, data and response
    // ==========================================================================
    input  logic              i_awvalid,
    output logic              o_awready,
    input  logic [  ID_W-1:0] i_awid,
    input  logic [ADDR_W-1:0] i_awaddr,
    input  logic [       7:0] i_awlen,
    input  logic [       2:0] i_awsize,
    input  logic [       1:0] i_awburst,
    input  logic              i_wvalid,
    output logic              o_wready,
    input  logic [     255:0] i_wdata,
    input  logic [      31:0] i_wstrb,
    input  logic              i_wlast,
    output logic              o_bvalid,
    input  logic              i_bready,
    output logic [  ID_W-1:0] o_bid,
    output logic [       1:0] o_bresp,

    // ==========================================================================
    // Read address and data
    // ==========================================================================
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [  ID_W-1:0] i_arid,
    input  logic [ADDR_W-1:0] i_araddr,
    input  logic [       7:0] i_arlen,
    input  logic [       2:0] i_arsize,
    input  logic [       1:0] i_arburst,
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [  ID_W-1:0] o_rid,
    output logic [     255:0] o_rdata,
    output logic [       1:0] o_rresp,
    output logic              o_rlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Contents, error map and write log
  // ==========================================================================
  byte unsigned            mem                   [longint unsigned];
  bit                      read_error            [longint unsigned];
  bit                      write_error           [longint unsigned];
  host_write_beat          write_log             [$];

  // ==========================================================================
  // Knobs
  // ==========================================================================
  int unsigned             ar_ready_pct = 100;
  int unsigned             aw_ready_pct = 100;
  int unsigned             w_ready_pct = 100;
  int unsigned             r_valid_pct = 100;
  int unsigned             b_valid_pct = 100;
  int unsigned             read_latency_min = 4;
  int unsigned             read_latency_max = 4;
  int unsigned             write_latency_min = 2;
  int unsigned             write_latency_max = 2;
  bit                      out_of_order = 1'b0;
  bit                      interleave = 1'b0;

  // ==========================================================================
  // Statistics
  // ==========================================================================
  longint unsigned         cycle;
  longint unsigned         read_bursts;
  longint unsigned         read_beats;
  longint unsigned         write_bursts;
  longint unsigned         write_beats;
  int unsigned             reads_outstanding;
  int unsigned             writes_outstanding;

  // ==========================================================================
  // Channel state
  // ==========================================================================
  host_burst               read_q                [$];
  host_burst               read_cur;
  host_burst               aw_q                  [$];
  logic            [255:0] w_data_q              [$];
  logic            [ 31:0] w_strb_q              [$];
  logic                    w_last_q              [$];
  host_burst               resp_q                [$];
  host_burst               resp_cur;

  logic                    awready_r;
  logic                    wready_r;
  logic                    arready_r;

  // Readies are held high through reset and gated by it, so the first cycle
  // after reset can accept.
  assign o_awready = awready_r & i_rst_n;
  assign o_wready  = wready_r & i_rst_n;
  assign o_arready = arready_r & i_rst_n;

  // ==========================================================================
  // Backdoor access
  // ==========================================================================
  function automatic void write8(longint unsigned addr, byte unsigned value);
    mem[addr] = value;
  endfunction

  function automatic byte unsigned read8(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  function automatic bit written(longint unsigned addr);
    return mem.exists(addr);
  endfunction

  function automatic void set_read_error(longint unsigned addr);
    read_error[addr&~64'h1f] = 1'b1;
  endfunction

  function automatic void set_write_error(longint unsigned addr);
    write_error[addr&~64'h1f] = 1'b1;
  endfunction

  function automatic void clear_contents();
    mem.delete();
    read_error.delete();
    write_error.delete();
    write_log.delete();
  endfunction

  function automatic logic [255:0] read_beat(longint unsigned addr);
    logic [255:0] data;
    for (int i = 0; i < 32; i++) begin
      data[8*i+:8] = read8(addr + i);
    end
    return data;
  endfunction

  function automatic int unsigned draw_latency(int unsigned low, int unsigned high);
    return (high > low) ? $urandom_range(high, low) : low;
  endfunction

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic bit chance(int unsigned pct);
    return (pct >= 100) || ($urandom_range(99) < pct);
  endfunction

  // ==========================================================================
  // Burst rules
  // ==========================================================================
  function automatic void check_burst(string kind, longint unsigned addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    longint unsigned first;
    longint unsigned last;
    first = addr & ~64'h1f;
    last  = first + 32 * len;
    if (size != 3'd5) fail($sformatf("host %s: size %0d, expected 5", kind, size));
    if (burst != 2'b01) fail($sformatf("host %s: burst type %0d, expected INCR", kind, burst));
    if ((first >> 12) != (last >> 12)) begin
      fail($sformatf(
           "host %s: burst at 0x%0h, %0d beats, crosses a 4 KB boundary", kind, addr, len + 1));
    end
  endfunction

  // ==========================================================================
  // Oldest burst of each ID that is ready, picked at random
  // ==========================================================================
  function automatic int pick(ref host_burst q[$], input bit any_id);
    int        choices[$];
    bit [15:0] seen;
    seen = '0;
    for (int i = 0; i < q.size(); i++) begin
      if (!seen[q[i].id]) begin
        seen[q[i].id] = 1'b1;
        if (q[i].ready_cycle <= cycle) choices.push_back(i);
      end
      if (!any_id) break;
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic void remove(ref host_burst q[$], input host_burst item);
    for (int i = 0; i < q.size(); i++) begin
      if (q[i] == item) begin
        q.delete(i);
        return;
      end
    end
  endfunction

  // ==========================================================================
  // Joining write addresses with their beats
  // ==========================================================================
  function automatic void commit_writes();
    while (aw_q.size() > 0) begin
      host_burst b;
      int        beats;
      bit        error;
      b     = aw_q[0];
      beats = b.len + 1;
      for (int i = 0; i < w_last_q.size() && i < beats - 1; i++) begin
        if (w_last_q[i])
          fail($sformatf(
               "host write id %0h at 0x%0h: WLAST on beat %0d of %0d", b.id, b.addr, i, beats));
      end
      if (w_data_q.size() < beats) break;
      if (!w_last_q[beats-1])
        fail($sformatf("host write id %0h at 0x%0h: no WLAST on beat %0d", b.id, b.addr, beats - 1
             ));
      error = 1'b0;
      for (int i = 0; i < beats; i++) begin
        if (write_error.exists((b.addr & ~64'h1f) + 32 * i)) error = 1'b1;
      end
      for (int i = 0; i < beats; i++) begin
        host_write_beat entry;
        entry       = new();
        entry.addr  = (b.addr & ~64'h1f) + 32 * i;
        entry.data  = w_data_q[i];
        entry.strb  = w_strb_q[i];
        entry.resp  = error ? RESP_SLVERR : RESP_OKAY;
        entry.cycle = cycle;

        // An error burst still stores its other beats.
        if (!write_error.exists(entry.addr)) begin
          for (int k = 0; k < 32; k++) begin
            if (entry.strb[k]) mem[entry.addr+k] = entry.data[8*k+:8];
          end
        end
        write_log.push_back(entry);
      end
      repeat (beats) begin
        void'(w_data_q.pop_front());
        void'(w_strb_q.pop_front());
        void'(w_last_q.pop_front());
      end
      write_beats += beats;
      b.resp        = error ? RESP_SLVERR : RESP_OKAY;
      b.ready_cycle = cycle + draw_latency(write_latency_min, write_latency_max);
      resp_q.push_back(b);
      void'(aw_q.pop_front());
    end
  endfunction

  // ==========================================================================
  // Cycle process
  // ==========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_q.delete();
      aw_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      resp_q.delete();
      read_cur           = null;
      resp_cur           = null;
      reads_outstanding  = 0;
      writes_outstanding = 0;
      awready_r <= 1'b1;
      wready_r  <= 1'b1;
      arready_r <= 1'b1;
      o_rvalid  <= 1'b0;
      o_rid     <= '0;
      o_rdata   <= '0;
      o_rresp   <= '0;
      o_rlast   <= 1'b0;
      o_bvalid  <= 1'b0;
      o_bid     <= '0;
      o_bresp   <= '0;
    end else begin
      cycle++;

      // Read address
      if (i_arvalid && o_arready) begin
        host_burst b;
        check_burst("read", i_araddr, i_arlen, i_arsize, i_arburst);
        b             = new();
        b.id          = i_arid;
        b.addr        = i_araddr;
        b.len         = i_arlen;
        b.beat        = 0;
        b.ready_cycle = cycle + draw_latency(read_latency_min, read_latency_max);
        read_q.push_back(b);
        read_bursts++;
        reads_outstanding++;
      end

      // Write address and data
      if (i_awvalid && o_awready) begin
        host_burst b;
        check_burst("write", i_awaddr, i_awlen, i_awsize, i_awburst);
        b      = new();
        b.id   = i_awid;
        b.addr = i_awaddr;
        b.len  = i_awlen;
        aw_q.push_back(b);
        write_bursts++;
        writes_outstanding++;
      end
      if (i_wvalid && o_wready) begin
        w_data_q.push_back(i_wdata);
        w_strb_q.push_back(i_wstrb);
        w_last_q.push_back(i_wlast);
      end
      commit_writes();

      // Read data
      if (o_rvalid && i_rready) begin
        read_beats++;
        read_cur.beat++;
        if (read_cur.beat > read_cur.len) begin
          remove(read_q, read_cur);
          reads_outstanding--;
          read_cur = null;
        end
      end
      if (!(o_rvalid && !i_rready)) begin
        host_burst next;
        next = null;
        if (read_cur != null && !interleave) begin
          next = read_cur;
        end else begin
          int idx;
          idx = pick(read_q, out_of_order);
          if (idx >= 0) next = read_q[idx];
        end
        if (next != null && chance(r_valid_pct)) begin
          longint unsigned beat_addr;
          beat_addr = (next.addr & ~64'h1f) + 32 * next.beat;
          read_cur  = next;
          o_rvalid <= 1'b1;
          o_rid    <= next.id;
          o_rdata  <= read_beat(beat_addr);
          o_rresp  <= read_error.exists(beat_addr) ? RESP_SLVERR : RESP_OKAY;
          o_rlast  <= (next.beat == next.len);
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // Write response
      if (o_bvalid && i_bready) begin
        remove(resp_q, resp_cur);
        writes_outstanding--;
        resp_cur = null;
      end
      if (!(o_bvalid && !i_bready)) begin
        int idx;
        idx = pick(resp_q, out_of_order);
        if (idx >= 0 && chance(b_valid_pct)) begin
          resp_cur = resp_q[idx];
          o_bvalid <= 1'b1;
          o_bid    <= resp_cur.id;
          o_bresp  <= resp_cur.resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // Ready draws for the next cycle
      awready_r <= chance(aw_ready_pct);
      wready_r  <= chance(w_ready_pct);
      arready_r <= chance(ar_ready_pct);
    end
  end

  // Edges seen in reset; outputs are checked from the second one on, because
  // the first edge is the one that resets the engine's flops.
  int unsigned reset_edges = 0;

  always @(posedge i_clk) reset_edges <= i_rst_n ? 0 : reset_edges + 1;

  // ==========================================================================
  // Assertions on the engine side
  // ==========================================================================
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(
      {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}
  ))
  else fail("host AR changed or dropped before ARREADY");

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable(
      {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}
  ))
  else fail("host AW changed or dropped before AWREADY");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(
      {i_wdata, i_wstrb, i_wlast}
  ))
  else fail("host W changed or dropped before WREADY");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_arvalid, i_awvalid, i_wvalid, i_rready, i_bready}
  ))
  else fail("host master handshake signal unknown");

  a_reset_quiet :
  assert property (@(posedge i_clk)
    reset_edges > 0 && !i_rst_n |-> !i_arvalid && !i_awvalid && !i_wvalid && !i_rready && !i_bready)
  else fail("host master valid or ready high during reset");

endmodule
