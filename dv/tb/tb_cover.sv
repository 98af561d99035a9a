// ============================================================================
// tb_cover.sv : test-plan cover points of the top level
// ============================================================================

// ==========================================================================
// Register shadows from the register port
// ==========================================================================
logic [15:0] cover_aw_q[$];
logic [31:0] cover_w_q[$];
logic [31:0] cover_ref_ctrl = 32'h0000_4881;
logic [31:0] cover_wmark    = 32'h0000_1030;
logic [31:0] cover_ref_idle = 32'h0000_0000;

always @(posedge clk) begin
  if (!rst_n) begin
    cover_aw_q.delete();
    cover_w_q.delete();
    cover_ref_ctrl = 32'h0000_4881;
    cover_wmark    = 32'h0000_1030;
    cover_ref_idle = 32'h0000_0000;
  end else begin
    if (axil_awvalid && axil_awready) cover_aw_q.push_back(axil_awaddr);
    if (axil_wvalid && axil_wready) cover_w_q.push_back(axil_wdata);
    while (cover_aw_q.size() > 0 && cover_w_q.size() > 0) begin
      logic [15:0] addr;
      logic [31:0] data;
      addr = cover_aw_q.pop_front();
      data = cover_w_q.pop_front();
      if (addr == REG_REF_CTRL) cover_ref_ctrl = data;
      if (addr == REG_SCHED_WMARK) cover_wmark = data;
      if (addr == REG_REF_IDLE) cover_ref_idle = data;
    end
  end
end

function automatic ref_mode_e cover_mode();
  return ref_mode_e'(cover_ref_ctrl[REF_MODE_LSB+:2]);
endfunction

// ==========================================================================
// Completion records seen on the host write port
// ==========================================================================
localparam longint unsigned CQ_REGION = 64'h0000_0000_0020_0000;

longint unsigned       cover_host_aw_q           [$];
int unsigned           cover_host_beat;
bit              [7:0] cover_status_seen;
bit                    cover_skip_seen;
bit                    cover_write_error_seen;
bit                    cover_skip_and_read_error;

always @(posedge clk) begin
  cover_status_seen         = '0;
  cover_skip_seen           = 1'b0;
  cover_write_error_seen    = 1'b0;
  cover_skip_and_read_error = 1'b0;
  if (!rst_n) begin
    cover_host_aw_q.delete();
    cover_host_beat = 0;
  end else begin
    if (m_awvalid && m_awready) cover_host_aw_q.push_back(m_awaddr);
    // Write data never leads its address on this port, so one beat pairs
    // with the oldest open address.
    if (m_wvalid && m_wready && cover_host_aw_q.size() > 0) begin
      longint unsigned addr;
      addr = (cover_host_aw_q[0] & ~64'h1f) + 32 * cover_host_beat;
      if (addr >= CQ_ADDR && addr < CQ_ADDR + CQ_REGION && m_wstrb[3:0] == 4'hf) begin
        if (m_wdata[3:0] < 8) cover_status_seen[m_wdata[2:0]] = 1'b1;
        cover_skip_seen           = m_wdata[8];
        cover_write_error_seen    = m_wdata[9];
        cover_skip_and_read_error = m_wdata[8] && m_wdata[3:0] == ST_ABORT_READ;
      end
      cover_host_beat++;
      if (m_wlast) begin
        void'(cover_host_aw_q.pop_front());
        cover_host_beat = 0;
      end
    end
  end
end

c_status_ok :
cover property (@(posedge clk) cover_status_seen[ST_OK]);
c_status_abort_index :
cover property (@(posedge clk) cover_status_seen[ST_ABORT_INDEX]);
c_status_abort_read :
cover property (@(posedge clk) cover_status_seen[ST_ABORT_READ]);
c_status_abort_bag :
cover property (@(posedge clk) cover_status_seen[ST_ABORT_BAG]);
c_status_desc_error :
cover property (@(posedge clk) cover_status_seen[ST_DESC_ERROR]);
c_status_host_abort :
cover property (@(posedge clk) cover_status_seen[ST_HOST_ABORT]);
c_status_skips :
cover property (@(posedge clk) cover_skip_seen);
c_status_write_error :
cover property (@(posedge clk) cover_write_error_seen);
c_skip_and_read_error :
cover property (@(posedge clk) cover_skip_and_read_error);

// ==========================================================================
// Bags longer than the reorder buffer
// ==========================================================================
// Checked against the descriptor and offsets in host memory when the
// testbench takes a job's record, so only jobs that completed OK count.
localparam int unsigned ROB_LINE_COUNT = ROB_KBYTES * 1024 / 32;

int unsigned cover_jobs_seen;
bit          cover_long_bag;

function automatic int unsigned cover_read32(longint unsigned addr);
  int unsigned value;
  for (int i = 0; i < 4; i++) value[8*i+:8] = u_host.read8(addr + i);
  return value;
endfunction

function automatic longint unsigned cover_read64(longint unsigned addr);
  return {32'(cover_read32(addr + 4)), 32'(cover_read32(addr))};
endfunction

always @(posedge clk) begin
  cover_long_bag = 1'b0;
  if (jobs_checked < cover_jobs_seen) cover_jobs_seen = jobs_checked;
  while (cover_jobs_seen < jobs_checked && cover_jobs_seen < jobs.size()) begin
    job_info         j;
    longint unsigned offsets;
    int unsigned     longest;
    j       = jobs[cover_jobs_seen];
    offsets = cover_read64(j.desc_addr + 8);
    longest = 0;
    if (j.status == ST_OK) begin
      for (int unsigned b = 0; b < j.num_bags; b++) begin
        int unsigned first;
        int unsigned last;
        first = cover_read32(offsets + 4 * b);
        last  = cover_read32(offsets + 4 * (b + 1));
        if (last > first && last - first > longest) longest = last - first;
      end
    end
    if (longest * record_burst_count(j.dim) > ROB_LINE_COUNT) cover_long_bag = 1'b1;
    cover_jobs_seen++;
  end
end

c_bag_over_rob :
cover property (@(posedge clk) cover_long_bag);

// ==========================================================================
// Channel queues, drains and refresh
// ==========================================================================
// Queue occupancy is counted at the channel boundary from pushes and
// credit pulses. Writes per bank and DRAM row are counted from pushes and
// the WR commands at the PHY, whose row is the device's open row.
bit [NUM_CHANNELS-1:0] cover_rows_in_flight;
bit [NUM_CHANNELS-1:0] cover_forced_full_drain;
bit [NUM_CHANNELS-1:0] cover_drain_wmark;
bit [NUM_CHANNELS-1:0] cover_drain_empty_reads;
bit [NUM_CHANNELS-1:0] cover_drain_read_wait;
bit [NUM_CHANNELS-1:0] cover_drain_fence;
bit [NUM_CHANNELS-1:0] cover_fence_below_low;
bit [NUM_CHANNELS-1:0] cover_refab_all_bank;
bit [NUM_CHANNELS-1:0] cover_refpb_per_bank;
bit [NUM_CHANNELS-1:0] cover_refpb_round;
bit [NUM_CHANNELS-1:0] cover_fallback;
bit [NUM_CHANNELS-1:0] cover_fallback_floor;
bit [NUM_CHANNELS-1:0] cover_sre_owed;
bit [NUM_CHANNELS-1:0] cover_sre_idle_owed;
bit [NUM_CHANNELS-1:0] cover_column_groups;

// The queue model follows the channel's ports, which a netlist does not
// keep, so the gate run leaves these points unhit.
`ifndef EVN_GATES
for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_cover
  int unsigned rq_count;
  int unsigned wq_count;
  int unsigned wq_peak;
  bit          wmark_drain;
  int unsigned bank_writes       [MAX_BANKS];
  int unsigned row_writes        [longint unsigned];
  bit          row_read_wait     [longint unsigned];
  int          last_column_group;
  bit          last_column_read;

  always @(negedge clk) begin
    int unsigned high;
    int unsigned low;
    int unsigned holding;
    bit          forced_now;
    high                       = cover_wmark[6:0];
    low                        = cover_wmark[14:8];
    cover_forced_full_drain[c] = 1'b0;
    cover_drain_wmark[c]       = 1'b0;
    cover_drain_empty_reads[c] = 1'b0;
    cover_drain_read_wait[c]   = 1'b0;
    cover_drain_fence[c]       = 1'b0;
    cover_fence_below_low[c]   = 1'b0;
    cover_refab_all_bank[c]    = 1'b0;
    cover_refpb_per_bank[c]    = 1'b0;
    cover_refpb_round[c]       = 1'b0;
    cover_fallback[c]          = 1'b0;
    cover_fallback_floor[c]    = 1'b0;
    cover_sre_owed[c]          = 1'b0;
    cover_sre_idle_owed[c]     = 1'b0;
    cover_column_groups[c]     = 1'b0;

    cover_rows_in_flight[c]    = rq_count > 0 || g_chan[c].u_ddr.read_queue.size() > 0;

    if (!rst_n) begin
      rq_count          = 0;
      wq_count          = 0;
      wq_peak           = 0;
      wmark_drain       = 1'b0;
      last_column_group = -1;
      foreach (bank_writes[b]) bank_writes[b] = 0;
      row_writes.delete();
      row_read_wait.delete();
    end else begin
      // Queue pushes and credits
      if (u_dut.g_channel[c].u_channel.i_rd_valid) begin
        rd_piece_t piece;
        longint unsigned key;
        piece = u_dut.g_channel[c].u_channel.i_rd;
        key   = {piece.bg, piece.ba, piece.row};
        rq_count++;
        if (row_writes.exists(key) && row_writes[key] > 0) row_read_wait[key] = 1'b1;
      end
      if (u_dut.g_channel[c].u_channel.o_rd_credit && rq_count > 0) rq_count--;
      if (u_dut.g_channel[c].u_channel.i_wr_valid) begin
        wr_burst_t burst;
        longint unsigned key;
        burst = u_dut.g_channel[c].u_channel.i_wr;
        key   = {burst.bg, burst.ba, burst.row};
        wq_count++;
        bank_writes[burst.bg*(NUM_BANKS/NUM_BANK_GROUPS)+burst.ba]++;
        row_writes[key] = row_writes.exists(key) ? row_writes[key] + 1 : 1;
      end
      if (u_dut.g_channel[c].u_channel.o_wr_credit && wq_count > 0) wq_count--;
      if (wq_count >= high && high > 0) begin
        wmark_drain = 1'b1;
        if (wq_count > wq_peak) wq_peak = wq_count;
      end
      if (wq_count <= low) begin
        wmark_drain = 1'b0;
        wq_peak     = 0;
      end

      holding = 0;
      foreach (bank_writes[b]) if (b < NUM_BANKS && bank_writes[b] > 0) holding++;

      // Forced refresh in a write drain that filled the queue
      forced_now = u_dut.g_channel[c].u_channel.o_events.ref_forced;
      if (forced_now && wmark_drain && wq_peak >= WQ_DEPTH && holding == NUM_BANKS) begin
        cover_forced_full_drain[c] = 1'b1;
      end

      // Commands at the PHY
      for (int slot = 0; slot < 2; slot++) begin
        if (phy_cmd_valid[c][slot]) begin
          phy_cmd_t cmd;
          int       bank;
          cmd  = phy_cmd[c][slot];
          bank = cmd.bg * (NUM_BANKS / NUM_BANK_GROUPS) + cmd.ba;
          case (cmd.cmd)
            CMD_WR: begin
              longint unsigned key;
              key = {cmd.bg, cmd.ba, g_chan[c].u_ddr.banks[bank].row};
              if (bank_writes[bank] > 0) bank_writes[bank]--;
              if (wmark_drain) cover_drain_wmark[c] = 1'b1;
              else if (u_dut.g_channel[c].u_channel.i_fence_wait) cover_drain_fence[c] = 1'b1;
              else if (rq_count == 0) cover_drain_empty_reads[c] = 1'b1;
              if (u_dut.g_channel[c].u_channel.i_fence_wait && wq_count < low) begin
                cover_fence_below_low[c] = 1'b1;
              end
              if (row_read_wait.exists(key)) cover_drain_read_wait[c] = 1'b1;
              if (row_writes.exists(key)) begin
                if (row_writes[key] > 1) begin
                  row_writes[key]--;
                end else begin
                  row_writes.delete(key);
                  row_read_wait.delete(key);
                end
              end
            end
            CMD_RD: begin
              if (last_column_read && last_column_group >= 0 && last_column_group != cmd.bg) begin
                cover_column_groups[c] = 1'b1;
              end
            end
            CMD_REFAB: begin
              bit at_floor;
              at_floor = 1'b0;
              foreach (g_chan[c].u_ddr.debt[b]) begin
                if (g_chan[c].u_ddr.debt[b] <= evn_ddr_pkg::DEBT_FLOOR) at_floor = 1'b1;
              end
              if (cover_mode() == REF_ALL_BANK) cover_refab_all_bank[c] = 1'b1;
              else cover_fallback[c] = 1'b1;
              if (cover_mode() != REF_ALL_BANK && at_floor) cover_fallback_floor[c] = 1'b1;
            end
            CMD_REFPB: begin
              if (cover_mode() == REF_PER_BANK) cover_refpb_per_bank[c] = 1'b1;
              if (cover_mode() == REF_ROUND) cover_refpb_round[c] = 1'b1;
            end
            CMD_SRE: begin
              foreach (g_chan[c].u_ddr.debt[b])
              if (g_chan[c].u_ddr.debt[b] > 0) cover_sre_owed[c] = 1'b1;
              // Entry on the idle time alone, with no request written
              if (cover_sre_owed[c] && !cover_ref_ctrl[REF_SR_REQ_BIT] && cover_ref_idle[31:16] != 0)
                cover_sre_idle_owed[c] = 1'b1;
            end
            default: ;
          endcase
        end
      end

      // Column commands of consecutive cycles in different bank groups
      last_column_read = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        if (phy_cmd_valid[c][slot] && phy_cmd[c][slot].cmd == CMD_RD) begin
          last_column_read  = 1'b1;
          last_column_group = phy_cmd[c][slot].bg;
        end
      end
      if (!last_column_read) last_column_group = -1;
    end
  end
end
`endif

// ==========================================================================
// Reset under traffic
// ==========================================================================
// Both points are sampled at the first rising edge in reset, which sees
// the values of the falling edge that asserted it. The window count is
// cleared only from the first edge in reset on, so the order of this block
// and the one that drives reset at that falling edge does not matter.
int unsigned cover_window_open;

always @(negedge clk) begin
  if (reset_edges > 0) begin
    cover_window_open = 0;
  end else begin
    if (s_awvalid && s_awready) cover_window_open++;
    if (s_bvalid && s_bready && cover_window_open > 0) cover_window_open--;
  end
end

c_reset_rows_all_channels :
cover property (@(posedge clk) $fell(rst_n) && NUM_CHANNELS == 4 && (&cover_rows_in_flight));
c_reset_window_write_open :
cover property (@(posedge clk) $fell(rst_n) && cover_window_open > 0);

// Reset moves on the falling edge, so the first rising edge with reset high
// is the first cycle after it. A request accepted at that edge counts.
c_access_first_cycle :
cover property (@(posedge clk) $rose(
    rst_n
) && ((axil_awvalid && axil_awready) || (axil_arvalid && axil_arready) ||
      (s_awvalid && s_awready) || (s_arvalid && s_arready)));

// ==========================================================================
// Refresh, drain and scheduling points, any channel
// ==========================================================================
c_forced_in_full_drain :
cover property (@(posedge clk) |cover_forced_full_drain);
c_refresh_all_bank :
cover property (@(posedge clk) |cover_refab_all_bank);
c_refresh_per_bank :
cover property (@(posedge clk) |cover_refpb_per_bank);
c_refresh_round :
cover property (@(posedge clk) |cover_refpb_round);
c_fallback_refab :
cover property (@(posedge clk) |cover_fallback);
c_fallback_at_floor :
cover property (@(posedge clk) |cover_fallback_floor);
c_sre_with_owed :
cover property (@(posedge clk) |cover_sre_owed);
c_sre_idle_owed :
cover property (@(posedge clk) |cover_sre_idle_owed);
c_entry_withdrawn :
cover property (@(posedge clk) entry_withdrawn);
c_race_old_record :
cover property (@(posedge clk) |race_old_now);
c_drain_watermark :
cover property (@(posedge clk) |cover_drain_wmark);
c_drain_empty_reads :
cover property (@(posedge clk) |cover_drain_empty_reads);
c_drain_read_wait :
cover property (@(posedge clk) |cover_drain_read_wait);
c_drain_fence :
cover property (@(posedge clk) |cover_drain_fence);
c_fence_below_low_mark :
cover property (@(posedge clk) |cover_fence_below_low);
c_reads_two_groups :
cover property (@(posedge clk) |cover_column_groups);
