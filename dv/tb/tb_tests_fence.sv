// ============================================================================
// tb_tests_fence.sv : fence order against out-of-order write issue
// ============================================================================

// ==========================================================================
// Window bursts seen at the ports
// ==========================================================================
// Every burst the window accepts while the watch is on, with the cycle of
// its write's response and of its WR at the PHY. Bursts of one write are
// answered together, and responses follow acceptance order.
class fence_burst;
  longint unsigned addr;
  int unsigned     channel;
  flip_line_t      place;
  bit              last;
  bit              answered;
  longint unsigned answer_cycle;
  bit              written;
  longint unsigned write_cycle;
endclass

bit                          fence_watch;
fence_burst                  fence_bursts            [           $];
fence_burst                  fence_unanswered        [           $];

// Descriptor of the fenced job, its fetch and its data return
longint unsigned             fence_desc_addr;
bit                          fence_desc_fetched;
longint unsigned             fence_desc_fetch_cycle;
bit                          fence_desc_returned;
longint unsigned             fence_desc_return_cycle;
bit                          fence_ar_is_desc        [          16]     [        $];

// DRAM rows that only the fenced job reads, keyed by channel, bank and row
bit                          fence_job_rows          [longint unsigned];
int unsigned                 fence_job_reads;
longint unsigned             fence_first_read_cycle;
int unsigned                 fence_violations;
logic            [ROW_W-1:0] fence_open_row          [NUM_CHANNELS]     [MAX_BANKS];

function automatic longint unsigned fence_row_key(int unsigned channel, int unsigned bank,
                                                  int unsigned row);
  return (longint'(channel * MAX_BANKS + bank) << ROW_W) | row;
endfunction

function automatic void fence_clear();
  fence_bursts.delete();
  fence_unanswered.delete();
  fence_desc_addr     = 0;
  fence_desc_fetched  = 1'b0;
  fence_desc_returned = 1'b0;
  foreach (fence_ar_is_desc[id]) fence_ar_is_desc[id].delete();
  fence_job_rows.delete();
  fence_job_reads  = 0;
  fence_violations = 0;
endfunction

// Window and host read ports
always @(posedge clk) begin
  if (!rst_n) begin
    fence_unanswered.delete();
    foreach (fence_ar_is_desc[id]) fence_ar_is_desc[id].delete();
  end else if (fence_watch) begin
    if (s_awvalid && s_awready) begin
      for (int i = 0; i <= int'(s_awlen); i++) begin
        fence_burst  b;
        int unsigned channel;
        flip_line_t  place;
        b      = new();
        b.addr = (longint'(s_awaddr) & ~64'h1f) + 32 * i;
        b.last = (i == int'(s_awlen));
        flip_place(b.addr, channel, place);
        b.channel = channel;
        b.place   = place;
        fence_bursts.push_back(b);
        fence_unanswered.push_back(b);
      end
    end
    if (s_bvalid && s_bready) begin
      bit done;
      done = 1'b0;
      while (!done && fence_unanswered.size() > 0) begin
        fence_burst b;
        b              = fence_unanswered.pop_front();
        b.answered     = 1'b1;
        b.answer_cycle = cycle;
        done           = b.last;
      end
    end

    if (m_arvalid && m_arready) begin
      bit is_desc;
      is_desc = fence_desc_addr != 0 && !fence_desc_fetched && fence_desc_addr >= m_araddr &&
          fence_desc_addr < m_araddr + 32 * (longint'(m_arlen) + 1);
      if (is_desc) begin
        fence_desc_fetched     = 1'b1;
        fence_desc_fetch_cycle = cycle;
      end
      fence_ar_is_desc[m_arid].push_back(is_desc);
    end
    if (m_rvalid && m_rready && m_rlast && fence_ar_is_desc[m_rid].size() > 0) begin
      if (fence_ar_is_desc[m_rid].pop_front()) begin
        fence_desc_returned     = 1'b1;
        fence_desc_return_cycle = cycle;
      end
    end
  end
end

// A burst counts for the fence when its response was sent before the
// descriptor's read address was taken. That is before the job's dispatch,
// so such a burst must have its WR ahead of every RD of the job.
function automatic bit fence_owed(fence_burst b);
  return fence_desc_fetched && b.answered && b.answer_cycle < fence_desc_fetch_cycle;
endfunction

function automatic string fence_burst_text(fence_burst b);
  return $sformatf(
      "window burst 0x%0h (channel %0d bg %0d ba %0d row %0d col %0d) answered in cycle %0d",
      b.addr,
      b.channel,
      b.place.bg,
      b.place.ba,
      b.place.row,
      b.place.col,
      b.answer_cycle
  );
endfunction

function automatic void fence_command(int unsigned channel, phy_cmd_t command);
  int unsigned bank;
  bank = int'(command.bg) * (NUM_BANKS / NUM_BANK_GROUPS) + int'(command.ba);
  case (command.cmd)
    CMD_ACT: fence_open_row[channel][bank] = command.row;

    CMD_WR: begin
      foreach (fence_bursts[i]) begin
        fence_burst b;
        b = fence_bursts[i];
        if (!b.written && b.channel == channel && b.place.bg == command.bg &&
            b.place.ba == command.ba && b.place.row == fence_open_row[channel][bank] &&
            b.place.col == command.col) begin
          b.written     = 1'b1;
          b.write_cycle = cycle;
          break;
        end
      end
    end

    CMD_RD: begin
      if (fence_job_rows.exists(fence_row_key(channel, bank, fence_open_row[channel][bank]))) begin
        if (fence_job_reads++ == 0) fence_first_read_cycle = cycle;
        foreach (fence_bursts[i]) begin
          if (fence_owed(fence_bursts[i]) && !fence_bursts[i].written) begin
            if (fence_violations++ < 8) begin
              fail($sformatf(
                   "fence order: cycle %0d channel %0d RD bg %0d ba %0d row %0d col %0d of the fenced job issued while %s, before the descriptor fetch in cycle %0d, is not yet written",
                   cycle,
                   channel,
                   command.bg,
                   command.ba,
                   fence_open_row[channel][bank],
                   command.col,
                   fence_burst_text(
                       fence_bursts[i]
                   ),
                   fence_desc_fetch_cycle
                   ));
            end
          end
        end
      end
    end

    default: ;
  endcase
endfunction

// PHY commands, stable at the falling edge
always @(negedge clk) begin
  if (rst_n && fence_watch) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (phy_cmd_valid[c][slot]) fence_command(c, phy_cmd[c][slot]);
      end
    end
  end
end

// ==========================================================================
// Fenced job behind row misses queued in one bank
// ==========================================================================
// Gathers of one-burst records keep the read queues of every channel busy
// in bank group 0. The age cap is raised so that window bursts stay queued
// until the fence drains them. Before the fenced job is posted, one channel
// takes a burst to row FENCE_HIT_ROW of a bank in group 1, two updates of
// the fenced job's own records in group 3, and one burst to each of several
// rows of a bank in group 2, which issue one row cycle apart. Once the
// descriptor has returned, bursts to further columns of FENCE_HIT_ROW are
// pushed behind them. They hit an open row, so the scheduler may issue
// them ahead of the row misses, and the fenced job's reads must still wait
// for every row miss. A second gather job keeps reads queued after the
// fenced job, so a write left behind by an early release is not drained.
localparam int unsigned FENCE_CHANNEL = NUM_CHANNELS - 1;
localparam int unsigned FENCE_AGE = 20_000;
localparam int unsigned FENCE_WARMUP = 600;
localparam int unsigned FENCE_DISPATCH_WAIT = 64;
localparam int unsigned FENCE_GATHER_BAGS = 8;
localparam int unsigned FENCE_GATHER_ROWS = 64;
localparam int unsigned FENCE_MISSES = 9;
localparam int unsigned FENCE_UPDATES = 2;
localparam int unsigned FENCE_LATER = 4;
localparam int unsigned FENCE_JOB_ROWS = 8;
localparam int unsigned FENCE_MISS_ROW = 3000;
localparam int unsigned FENCE_HIT_ROW = 3100;
localparam int unsigned FENCE_JOB_ROW = 3200;

function automatic void fence_post_burst(longint unsigned burst);
  logic         [255:0] data [ $];
  logic         [ 31:0] strb [ $];
  byte unsigned         bytes[];
  logic         [255:0] beat;
  random_record(32, bytes);
  for (int i = 0; i < 32; i++) beat[8*i+:8] = bytes[i];
  data.push_back(beat);
  strb.push_back('1);
  void'(window_post(32 * burst, data, strb));
endfunction

task automatic test_fence_order();
  string           name;
  table_info       gather;
  job_spec         first;
  job_spec         fenced;
  job_spec         second;
  job_info         fenced_job;
  int unsigned     job_rows         [$];
  int unsigned     bank_hit;
  int unsigned     bank_miss;
  int unsigned     owed;
  int unsigned     pending_at_fetch;
  int unsigned     later_ahead;
  longint unsigned last_owed_write;
  longint unsigned start;
  name = "fence order";

  start_env();
  fence_clear();
  reg_write(REG_SCHED_AGE, FENCE_AGE);
  gather = new_table(0, 0, FULL_ROWS, 32, 1);
  program_table(gather);
  full_banks = NUM_BANKS / NUM_BANK_GROUPS;
  perf_row_seen.delete();

  // Fenced job's rows, in bank group 3 of the channel
  for (int i = 0; i < FENCE_JOB_ROWS; i++) begin
    int unsigned bank;
    int unsigned row;
    bank = 3 * GAP_BANKS_PER_GROUP + i % GAP_BANKS_PER_GROUP;
    row  = FENCE_JOB_ROW + (i / GAP_BANKS_PER_GROUP) % 2;
    job_rows.push_back(int'(gap_burst_addr(FENCE_CHANNEL, bank, row, i)));
    fence_job_rows[fence_row_key(FENCE_CHANNEL, bank, row)] = 1'b1;
    backdoor_record(gather, job_rows[i]);
  end
  start_monitor();
  enable_engine();
  fence_watch = 1'b1;

  // Gathers ahead of the fenced job
  first = backdoor_job(gather, ROWS_LOW_BANKS, FENCE_GATHER_BAGS, FENCE_GATHER_ROWS);
  run_jobs('{first});
  wait_cycles(FENCE_WARMUP);

  // Bursts owed to the fence
  bank_hit  = GAP_BANKS_PER_GROUP;
  bank_miss = 2 * GAP_BANKS_PER_GROUP;
  fence_post_burst(gap_burst_addr(FENCE_CHANNEL, bank_hit, FENCE_HIT_ROW, 0));
  for (int i = 0; i < FENCE_UPDATES; i++) fence_post_burst(job_rows[i]);
  for (int i = 0; i < FENCE_MISSES; i++) begin
    fence_post_burst(gap_burst_addr(FENCE_CHANNEL, bank_miss, FENCE_MISS_ROW + i, 0));
  end
  u_win.wait_idle();
  mirror_window();

  // Fenced job
  fenced             = new();
  fenced.table_id    = gather.id;
  fenced.weighted    = 1'b1;
  fenced.fence       = 1'b1;
  fenced.fixed_index = job_rows;
  fenced.bag_len     = '{FENCE_JOB_ROWS / 2, FENCE_JOB_ROWS / 2};
  fenced_job         = build_job(fenced);
  fence_desc_addr    = fenced_job.desc_addr;
  reg_write(REG_RING_TAIL, ring_tail);
  start = cycle;
  while (!fence_desc_returned && cycle - start < 20_000) @(posedge clk);
  if (!fence_desc_returned) $fatal(1, "%s: the fenced job's descriptor was never read", name);
  pending_at_fetch = 0;
  foreach (fence_bursts[i]) begin
    if (fence_owed(
            fence_bursts[i]
        ) && (!fence_bursts[i].written || fence_bursts[i].write_cycle >= fence_desc_fetch_cycle))
      pending_at_fetch++;
  end
  wait_cycles(FENCE_DISPATCH_WAIT);

  // Row hits pushed after the dispatch
  for (int i = 0; i < FENCE_LATER; i++) begin
    fence_post_burst(gap_burst_addr(FENCE_CHANNEL, bank_hit, FENCE_HIT_ROW, 1 + i));
  end
  second = backdoor_job(gather, ROWS_LOW_BANKS, FENCE_GATHER_BAGS, FENCE_GATHER_ROWS);
  run_jobs('{second});
  u_win.wait_idle();
  mirror_window();
  wait_jobs();

  // Every owed burst written, and the scenario held
  owed            = 0;
  last_owed_write = 0;
  foreach (fence_bursts[i]) begin
    fence_burst b;
    b = fence_bursts[i];
    if (!fence_owed(b)) continue;
    owed++;
    if (!b.written) fail($sformatf("%s: %s was never written", name, fence_burst_text(b)));
    else if (b.write_cycle > last_owed_write) last_owed_write = b.write_cycle;
  end
  later_ahead = 0;
  foreach (fence_bursts[i]) begin
    if (fence_bursts[i].answered && !fence_owed(
            fence_bursts[i]
        ) && fence_bursts[i].written && fence_bursts[i].write_cycle < last_owed_write)
      later_ahead++;
  end
  $display(
      "%s: descriptor read in cycle %0d, %0d bursts owed, %0d of them unwritten at the fetch, last written in cycle %0d, %0d later bursts written ahead of it, first fenced RD in cycle %0d",
      name, fence_desc_fetch_cycle, owed, pending_at_fetch, last_owed_write, later_ahead,
      fence_first_read_cycle);
  if (owed != 1 + FENCE_UPDATES + FENCE_MISSES)
    fail($sformatf("%s: %0d bursts owed, %0d posted", name, owed, 1 + FENCE_UPDATES + FENCE_MISSES
         ));
  if (pending_at_fetch == 0)
    fail($sformatf("%s: every owed burst was written before the descriptor fetch", name));
  if (fence_job_reads != FENCE_JOB_ROWS)
    fail($sformatf(
         "%s: %0d RDs seen on the fenced job's rows, %0d expected",
         name,
         fence_job_reads,
         FENCE_JOB_ROWS
         ));
  if (fence_violations > 0)
    fail($sformatf("%s: %0d fenced RDs ahead of an owed WR", name, fence_violations));
  fence_watch = 1'b0;
endtask
