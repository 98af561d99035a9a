// ============================================================================
// tb_tests_gaps.sv : refresh, power-state, counter and quiet-reset tests
// ============================================================================

// ==========================================================================
// Address map and work probes
// ==========================================================================
localparam int unsigned GAP_BANKS_PER_GROUP = NUM_BANKS / NUM_BANK_GROUPS;

// Burst address of a channel, flat bank, DRAM row and column, with every
// hashing mask at its reset value of zero
function automatic longint unsigned gap_burst_addr(int unsigned channel, int unsigned bank,
                                                   int unsigned row, int unsigned col);
  longint unsigned addr;
  addr = row;
  addr = addr * GAP_BANKS_PER_GROUP + bank % GAP_BANKS_PER_GROUP;
  addr = addr * NUM_BANK_GROUPS + bank / GAP_BANKS_PER_GROUP;
  addr = addr * NUM_CHANNELS + channel;
  addr = addr * (1 << COL_W) + col;
  return addr;
endfunction

function automatic int unsigned gap_bank_group(longint unsigned burst);
  return ((burst >> COL_W) / NUM_CHANNELS) % NUM_BANK_GROUPS;
endfunction

// First read piece or write burst that reaches each channel from its mark
// on, and the first WR that the channel issues after it
longint unsigned gap_work_mark[NUM_CHANNELS];
longint unsigned gap_first_work[NUM_CHANNELS];
longint unsigned gap_first_write[NUM_CHANNELS];
int gap_device_max[NUM_CHANNELS][MAX_BANKS];

function automatic void gap_mark_channel(int unsigned channel);
  gap_work_mark[channel]   = cycle;
  gap_first_work[channel]  = 0;
  gap_first_write[channel] = 0;
endfunction

function automatic void gap_mark_work();
  for (int c = 0; c < NUM_CHANNELS; c++) gap_mark_channel(c);
endfunction

// Index of the last refresh event of the code issued at or before the
// cycle, or -1
function automatic int gap_last_event(int unsigned channel, cmd_e code, longint unsigned latest);
  int found;
  found = -1;
  for (int i = 0; i < power_events[channel].size(); i++) begin
    if (power_events[channel][i].cycle > latest) break;
    if (power_events[channel][i].cmd == code) found = i;
  end
  return found;
endfunction

// A REFPB issued at or before the cycle whose tRFCpb has not run out there
function automatic bit gap_in_refresh(int unsigned channel, longint unsigned at, output int index);
  index = gap_last_event(channel, CMD_REFPB, at);
  if (index < 0) return 1'b0;
  return 2 * (at - power_events[channel][index].cycle) < longint'(timing_now[T_RFCPB]);
endfunction

task automatic gap_read_counters(int unsigned offset, output logic [31:0] values[NUM_CHANNELS]);
  for (int c = 0; c < NUM_CHANNELS; c++) chan_read(c, offset, values[c]);
endtask

// ==========================================================================
// Reads to bank group 0
// ==========================================================================
// Records of D = 128 at a stride of four bursts from address 0, so every
// burst of a record lies in one bank. Rows are drawn among those of bank
// group 0 and loaded as a job first names them.
localparam int unsigned GROUP_ROWS = 65536;
localparam int unsigned GROUP_BAGS = 32;
localparam int unsigned GROUP_BAG_ROWS = 32;
localparam int unsigned GROUP_AHEAD = 3;


// ==========================================================================
// Round-robin refresh in bank order under reads
// ==========================================================================
// Two kinds of reads at tFAW/tRRD of 30/6, where activates are the binding
// limit: uniform random rows over a 1 GiB table, and rows of bank group 0
// only, whose banks then always hold queued reads. Round-robin mode
// refreshes each bank as soon as its refresh accrues, so over a window of W
// tCK each bank gets between floor(W / tREFI) - 1 and ceil(W / tREFI) + 1
// refreshes, the extra one on each side covering the staggered accrual.
// The device never owes more than one refresh, and nothing is postponed or
// forced, even with a postpone limit of 6.
localparam int unsigned ROUND_POSTPONE = 6;
localparam int unsigned ROUND_WARMUP = 3000;
localparam int unsigned ROUND_INTERVALS = 12;
localparam int unsigned ROUND_PAY = 3;

task automatic round_phase(bit grouped);
  table_info              t;
  longint unsigned        start_count    [NUM_CHANNELS] [MAX_BANKS];
  longint unsigned        start_tck      [NUM_CHANNELS];
  longint unsigned        refab_start    [NUM_CHANNELS];
  longint unsigned        refpb_start    [NUM_CHANNELS];
  logic            [31:0] postponed_start[NUM_CHANNELS];
  logic            [31:0] postponed_end  [NUM_CHANNELS];
  logic            [31:0] forced_start   [NUM_CHANNELS];
  logic            [31:0] forced_end     [NUM_CHANNELS];
  int                     peak           [NUM_CHANNELS];
  longint unsigned        end_cycle;
  string                  name;
  name = grouped ? "round-robin refresh, reads to bank group 0" : "round-robin refresh, uniform reads";

  timing_set.delete();
  timing_set[T_FAW] = 30;
  timing_set[T_RRD] = 6;
  start_phase(ref_ctrl_value(1'b1, REF_ROUND, ROUND_POSTPONE, 0, 4));
  if (grouped) begin
    t = new_table(0, 0, GROUP_ROWS, 128, 4);
    start_jobs_ahead(t, ROWS_GROUP_ZERO, GROUP_BAGS, GROUP_BAG_ROWS, GROUP_AHEAD);
  end else begin
    t = new_table(0, 0, PERF_TABLE_BYTES / 96, 128, 3);
    start_jobs_ahead(t, ROWS_NOT_UPDATED, PERF_BAGS, PERF_BAG_ROWS, PERF_JOBS_AHEAD);
  end
  wait_cycles(ROUND_WARMUP);

  // Window start
  gap_read_counters(CNT_POSTPONED, postponed_start);
  gap_read_counters(CNT_FORCED, forced_start);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    start_tck[c]   = ddr_tck[c];
    refab_start[c] = ddr_refab[c];
    refpb_start[c] = ddr_refpb[c];
    peak[c]        = ddr_debt_high[c];
    for (int b = 0; b < NUM_BANKS; b++) start_count[c][b] = ddr_bank_refresh[c][b];
  end
  end_cycle = cycle + ROUND_INTERVALS * timing_now[T_REFI] / 2;
  while (cycle < end_cycle) begin
    @(posedge clk);
    foreach (peak[c]) if (ddr_debt_high[c] > peak[c]) peak[c] = ddr_debt_high[c];
  end
  if (jobs_checked == jobs.size()) fail($sformatf("%s: the reads ended inside the window", name));

  // Refreshes of every bank against tREFI
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    longint unsigned elapsed;
    longint          low;
    longint          high;
    string           text;
    elapsed = ddr_tck[c] - start_tck[c];
    low     = longint'(elapsed / timing_now[T_REFI]) - 1;
    high    = longint'((elapsed + timing_now[T_REFI] - 1) / timing_now[T_REFI]) + 1;
    text    = "";
    for (int b = 0; b < NUM_BANKS; b++) begin
      longint count;
      count = longint'(ddr_bank_refresh[c][b] - start_count[c][b]);
      text  = {text, $sformatf(" %0d", count)};
      if (count < low || count > high) begin
        fail($sformatf(
             "%s: channel %0d bank %0d refreshed %0d times in %0d tCK, outside %0d to %0d at tREFI %0d",
             name,
             c,
             b,
             count,
             elapsed,
             low,
             high,
             timing_now[T_REFI]
             ));
      end
    end
    $display("%s: channel %0d, %0d tCK (%0d tREFI), refreshes per bank:%s", name, c, elapsed,
             elapsed / timing_now[T_REFI], text);
  end

  // Nothing owed, postponed or forced under the reads
  gap_read_counters(CNT_POSTPONED, postponed_end);
  gap_read_counters(CNT_FORCED, forced_end);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    $display(
        "%s: channel %0d, %0d REFPB, %0d REFAB, %0d postponed, %0d forced, device owed at most %0d",
        name, c, ddr_refpb[c] - refpb_start[c], ddr_refab[c] - refab_start[c],
        postponed_end[c] - postponed_start[c], forced_end[c] - forced_start[c], peak[c]);
    if (peak[c] > 1) begin
      fail($sformatf(
           "%s: channel %0d owed %0d refreshes at the device, at most 1 expected", name, c, peak[c]
           ));
    end
    if (postponed_end[c] != postponed_start[c] || forced_end[c] != forced_start[c]) begin
      fail($sformatf(
           "%s: channel %0d counted %0d postponed and %0d forced refreshes, none expected",
           name,
           c,
           postponed_end[c] - postponed_start[c],
           forced_end[c] - forced_start[c]
           ));
    end
    if (ddr_refab[c] != refab_start[c]) begin
      fail($sformatf("%s: channel %0d issued REFAB in round-robin mode", name, c));
    end
  end

  // Paid once the reads end
  jobs_posting = 1'b0;
  wait_cycles(64);
  wait_jobs(1_000_000);
  wait_cycles(ROUND_PAY * timing_now[T_REFI] / 2);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    $display("%s: channel %0d device owes %0d to %0d, %0d tREFI after the reads", name, c,
             ddr_debt_low[c], ddr_debt_high[c], ROUND_PAY);
    if (ddr_debt_high[c] > 1) begin
      fail($sformatf(
           "%s: channel %0d still owes %0d refreshes %0d tREFI after the reads ended",
           name,
           c,
           ddr_debt_high[c],
           ROUND_PAY
           ));
    end
  end
  compare_refresh_counters();
endtask

task automatic test_round_owed();
  round_phase(1'b0);
  round_phase(1'b1);
endtask

// ==========================================================================
// Self-refresh entered by the idle timer
// ==========================================================================
// The idle time counts from the channel's last work, as for power-down.
// Entry may wait for a REFPB in progress (tRFCpb, 70 cycles) and the PRE
// before it, so it is allowed SR_IDLE_LATE cycles past the idle time. With
// pull-in 0 an idle channel owes at most one refresh, so nothing is paid
// down before entry.
localparam int unsigned SR_IDLE_TIME = 1000;
localparam int unsigned SR_IDLE_PD = 250;
localparam int unsigned SR_IDLE_POSTPONE = 8;
localparam int unsigned SR_IDLE_LATE = 128;
localparam int unsigned SR_IDLE_WAKE = 64;
localparam int unsigned SR_IDLE_ROUNDS = 2;
localparam int unsigned SR_IDLE_STAY = 3;

function automatic void sr_idle_entry(string name, ref_mode_e mode, longint unsigned mark,
                                      int unsigned pd_idle, int unsigned sr_idle,
                                      ref longint unsigned sre_cycle[NUM_CHANNELS]);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int           index;
    int           pde;
    int           pdx;
    int           ceiling;
    power_event_t e;
    sre_cycle[c] = 0;
    index = find_event(c, CMD_SRE, mark);
    if (index < 0) begin
      fail($sformatf(
           "%s: channel %0d not in self-refresh %0d cycles after its work",
           name,
           c,
           sr_idle + SR_IDLE_LATE
           ));
      continue;
    end
    e            = power_events[c][index];
    sre_cycle[c] = e.cycle;
    $display(
        "%s: channel %0d SRE in cycle %0d, %0d cycles after its last work, device owing at most %0d",
        name, c, e.cycle, e.cycle - e.last_work, debt_high(e));
    if (e.last_work < mark) fail($sformatf("%s: channel %0d had no work before its SRE", name, c));
    check_idle_time(name, c, "SRE", e.cycle, e.last_work, sr_idle);
    if (e.cycle > e.last_work + sr_idle + SR_IDLE_LATE) begin
      fail($sformatf(
           "%s: channel %0d SRE %0d cycles after its last work, %0d allowed",
           name,
           c,
           e.cycle - e.last_work,
           sr_idle + SR_IDLE_LATE
           ));
    end
    if (count_events(c, CMD_SRE, mark) != 1) begin
      fail($sformatf(
           "%s: channel %0d entered self-refresh %0d times", name, c, count_events(c, CMD_SRE, mark)
           ));
    end
    ceiling = int'(SR_IDLE_POSTPONE) - 2 + ((mode != REF_ALL_BANK) ? 1 : 0);
    check_entry_debt(name, c, "SRE", debt_high(e), ceiling);

    // Power-down first when its idle time is shorter
    pde = find_event(c, CMD_PDE, mark);
    if (pd_idle == 0) begin
      if (pde >= 0) fail($sformatf("%s: channel %0d PDE with power-down on idle off", name, c));
    end else if (pde < 0 || power_events[c][pde].cycle > e.cycle) begin
      fail($sformatf("%s: channel %0d no PDE before its SRE", name, c));
    end else begin
      pdx = find_event(c, CMD_PDX, power_events[c][pde].cycle);
      check_idle_time(name, c, "PDE", power_events[c][pde].cycle, e.last_work, pd_idle);
      if (pdx < 0 || power_events[c][pdx].cycle > e.cycle) begin
        fail($sformatf("%s: channel %0d no PDX between its PDE and SRE", name, c));
      end
    end
  end
endfunction

function automatic void sr_idle_wake(string name, longint unsigned sre_cycle[NUM_CHANNELS]);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int index;
    if (sre_cycle[c] == 0) continue;
    index = find_event(c, CMD_SRX, sre_cycle[c]);
    if (index < 0) begin
      fail($sformatf("%s: channel %0d never left self-refresh for the new job", name, c));
    end else if (gap_first_work[c] == 0) begin
      fail($sformatf(
           "%s: channel %0d left self-refresh in cycle %0d and got no new work",
           name,
           c,
           power_events[c][index].cycle
           ));
    end else begin
      $display("%s: channel %0d SRX in cycle %0d, %0d cycles after its first new work", name, c,
               power_events[c][index].cycle,
               longint'(power_events[c][index].cycle) - longint'(gap_first_work[c]));
      if (power_events[c][index].cycle < gap_first_work[c]) begin
        fail($sformatf(
             "%s: channel %0d SRX in cycle %0d, before its new work in cycle %0d",
             name,
             c,
             power_events[c][index].cycle,
             gap_first_work[c]
             ));
      end else if (power_events[c][index].cycle > gap_first_work[c] + SR_IDLE_WAKE) begin
        fail($sformatf(
             "%s: channel %0d SRX %0d cycles after new work",
             name,
             c,
             power_events[c][index].cycle - gap_first_work[c]
             ));
      end
    end
  end
endfunction

task automatic sr_idle_phase(ref_mode_e mode, int unsigned pd_idle, int unsigned sr_idle);
  string                  name;
  logic            [31:0] idle_value;
  longint unsigned        mark;
  longint unsigned        start;
  longint unsigned        sre_cycle  [NUM_CHANNELS];
  bit                     seen;
  name =
      $sformatf("self-refresh on idle, %s, idle times %0d and %0d", mode.name(), pd_idle, sr_idle);
  timing_set.delete();
  start_phase(ref_ctrl_value(1'b1, mode, SR_IDLE_POSTPONE, 0, 4));
  idle_value = (32'(sr_idle) << 16) | 32'(pd_idle);
  reg_write(REG_REF_IDLE, idle_value);
  reg_expect(REG_REF_IDLE, idle_value);
  power_log(1'b1);
  add_table(0, 34'h0010_0000, 1024, 128);
  enable_engine();
  foreach (sre_cycle[c]) sre_cycle[c] = 0;

  for (int round = 0; round <= SR_IDLE_ROUNDS; round++) begin
    gap_mark_work();
    mark = cycle;
    run_jobs('{new_spec(0, 12, 8, 32, 1'b1)});
    wait_jobs();
    if (round > 0) sr_idle_wake(name, sre_cycle);
    if (round == SR_IDLE_ROUNDS) break;

    // Entry after the idle time
    start = cycle;
    do begin
      wait_cycles(16);
      seen = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) if (find_event(c, CMD_SRE, mark) < 0) seen = 1'b0;
    end while (!seen && cycle - start < sr_idle + SR_IDLE_LATE + 64);
    wait_cycles(SR_IDLE_LATE);
    sr_idle_entry(name, mode, mark, pd_idle, sr_idle, sre_cycle);

    // A stay of several tREFI with no work
    wait_cycles(SR_IDLE_STAY * timing_now[T_REFI] / 2);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (sre_cycle[c] != 0 && find_event(c, CMD_SRX, sre_cycle[c]) >= 0) begin
        fail($sformatf(
             "%s: channel %0d left self-refresh in cycle %0d with no new work",
             name,
             c,
             power_events[c][find_event(
                 c, CMD_SRX, sre_cycle[c]
             )].cycle
             ));
      end
    end
  end
  power_log_on = 1'b0;
  compare_refresh_counters();
endtask

task automatic test_sr_idle();
  sr_idle_phase(REF_PER_BANK, 0, SR_IDLE_TIME);
  sr_idle_phase(REF_ALL_BANK, SR_IDLE_PD, SR_IDLE_TIME);
  sr_idle_phase(REF_ROUND, 0, SR_IDLE_TIME / 2);
endtask

// ==========================================================================
// Power-down entry while a REFPB is in progress
// ==========================================================================
// Per-bank mode with pull-in 0, so an idle channel issues one REFPB at each
// bank's accrual, every tREFI / NUM_BANKS, and each stays in progress for
// tRFCpb. Trials of varied idle time let the idle time run out during a
// REFPB. Power-down is not a command to a bank, so PDE may be issued while
// the REFPB runs or once it ends, and every command after PDX must still
// meet tRFCpb and tpbR2pbR from it (the device checks both). In odd trials
// a write to the bank in refresh is posted as the idle time runs out, so
// new work meets the pending entry, and no PDE may fall between its arrival
// at the channel and its WR. A fenced job reads the writes back.
localparam int unsigned PDE_POSTPONE = 4;
localparam int unsigned PDE_TRIALS = 8;
localparam int unsigned PDE_IDLE = 300;
localparam int unsigned PDE_IDLE_STEP = 29;
localparam int unsigned PDE_WAIT = 1500;
localparam int unsigned PDE_WAKE_ROW = 3;
localparam int unsigned PDE_DIM = 32;

// Posts one record to the bank of a REFPB on the channel, DRAM row
// PDE_WAKE_ROW, and returns its burst address.
function automatic int unsigned pde_wake_write(int unsigned channel, int unsigned bank,
                                               int unsigned col);
  logic            [255:0] data  [ $];
  logic            [ 31:0] strb  [ $];
  byte unsigned            bytes [];
  longint unsigned         burst;
  logic            [255:0] beat;
  burst = gap_burst_addr(channel, bank, PDE_WAKE_ROW, col);
  random_record(PDE_DIM, bytes);
  for (int i = 0; i < 32; i++) beat[8*i+:8] = bytes[i];
  data.push_back(beat);
  strb.push_back('1);
  void'(window_post(32 * burst, data, strb));
  return int'(burst);
endfunction

task automatic test_pde_refpb();
  string       name;
  table_info   wake_table;
  int unsigned wake_rows          [$];
  int unsigned expired_in_refresh;
  int unsigned pde_in_refresh;
  int unsigned pde_count;
  int unsigned wakes;
  int unsigned met_refresh;
  job_spec     readback;
  name = "power-down entry during REFPB";

  timing_set.delete();
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, PDE_POSTPONE, 0, 4));
  power_log(1'b1);
  add_table(0, 34'h0010_0000, 1024, 128);

  // Records of D = 32 take one burst, so with stride 1 and base 0 the row
  // index is the burst address.
  wake_table = new_table(
      1,
      0,
      (PDE_WAKE_ROW + 1) * (1 << (COL_W + $clog2(
          NUM_CHANNELS
      ) + 2 + $clog2(
          GAP_BANKS_PER_GROUP
      ))),
      PDE_DIM,
      1
  );
  program_table(wake_table);
  enable_engine();

  expired_in_refresh = 0;
  pde_in_refresh     = 0;
  pde_count          = 0;
  wakes              = 0;
  met_refresh        = 0;
  for (int trial = 0; trial < PDE_TRIALS; trial++) begin
    int unsigned     idle;
    longint unsigned mark;
    longint unsigned start;
    bit              handled   [NUM_CHANNELS];
    bit              woken     [NUM_CHANNELS];
    int              scan      [NUM_CHANNELS];
    int              wake_refpb[NUM_CHANNELS];
    idle = PDE_IDLE + PDE_IDLE_STEP * trial;
    reg_write(REG_REF_IDLE, idle);
    clear_power_events();
    mark = cycle;
    run_jobs('{new_spec(0, 6, 4, 16, 1'b1)});
    wait_jobs();
    foreach (handled[c]) begin
      handled[c]    = 1'b0;
      woken[c]      = 1'b0;
      scan[c]       = 0;
      wake_refpb[c] = -1;
    end

    // Each channel's first PDE after this trial's work
    start = cycle;
    while (cycle - start < idle + PDE_WAIT) begin
      bit all_seen;
      @(posedge clk);
      all_seen = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int              index;
        int              refpb;
        longint unsigned last_work;
        longint unsigned expiry;
        power_event_t    e;
        if (handled[c]) continue;

        // Work for the bank in refresh as the idle time runs out
        last_work = (last_accept_cycle[c] > last_column_cycle[c]) ? last_accept_cycle[c] :
                      last_column_cycle[c];
        if (trial % 2 == 1 && !woken[c] && last_work >= mark && cycle == last_work + idle &&
              gap_in_refresh(
                c, cycle, refpb
            )) begin
          gap_mark_channel(c);
          wake_rows.push_back(pde_wake_write(c, power_events[c][refpb].bank, trial));
          woken[c]      = 1'b1;
          wake_refpb[c] = refpb;
          wakes++;
          $display(
              "%s: trial %0d channel %0d idle time ran out in cycle %0d, %0d cycles into the REFPB of bank %0d, write posted to that bank",
              name, trial, c, cycle, cycle - power_events[c][refpb].cycle,
              power_events[c][refpb].bank);
        end

        index = -1;
        while (scan[c] < power_events[c].size() && index < 0) begin
          if (power_events[c][scan[c]].cmd == CMD_PDE && power_events[c][scan[c]].cycle >= mark &&
                power_events[c][scan[c]].last_work >= mark)
            index = scan[c];
          scan[c]++;
        end
        if (index < 0) begin
          all_seen = 1'b0;
          continue;
        end
        handled[c] = 1'b1;
        e          = power_events[c][index];
        expiry     = e.last_work + idle;
        pde_count++;
        if (gap_in_refresh(c, expiry, refpb)) expired_in_refresh++;
        check_idle_time(name, c, "PDE", e.cycle, e.last_work, idle);
        check_entry_debt(name, c, "PDE", debt_high(e), int'(PDE_POSTPONE) - 1);
        if (gap_in_refresh(c, e.cycle, refpb)) begin
          pde_in_refresh++;
          $display(
              "%s: trial %0d channel %0d PDE in cycle %0d, %0d cycles into the REFPB of bank %0d, %0d after the idle time",
              name, trial, c, e.cycle, e.cycle - power_events[c][refpb].cycle,
              power_events[c][refpb].bank, longint'(e.cycle) - longint'(expiry));
        end else begin
          $display(
              "%s: trial %0d channel %0d PDE in cycle %0d, no REFPB in progress, %0d after the idle time",
              name, trial, c, e.cycle, longint'(e.cycle) - longint'(expiry));
        end
      end
      if (all_seen) break;
    end
    foreach (handled[c]) begin
      if (!handled[c])
        fail($sformatf(
             "%s: trial %0d channel %0d not in power-down %0d cycles after its work",
             name,
             trial,
             c,
             idle + PDE_WAIT
             ));
    end

    // No entry with the write queued
    u_win.wait_idle();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      longint unsigned refresh_at;
      if (!woken[c]) continue;
      refresh_at = power_events[c][wake_refpb[c]].cycle;
      if (gap_first_work[c] == 0 || gap_first_write[c] == 0) begin
        fail($sformatf(
             "%s: trial %0d channel %0d write to the bank in refresh never reached its WR",
             name,
             trial,
             c
             ));
        continue;
      end
      $display(
          "%s: trial %0d channel %0d write reached the channel %0d cycles and its WR issued %0d cycles after the REFPB",
          name, trial, c, gap_first_work[c] - refresh_at, gap_first_write[c] - refresh_at);
      if (2 * (gap_first_work[c] - refresh_at) < timing_now[T_RFCPB]) met_refresh++;
      // A write that reaches the channel while its PDE is on the PHY arrives
      // after the entry, so only a PDE in a later cycle has it queued.
      for (int i = 0; i < power_events[c].size(); i++) begin
        if (power_events[c][i].cmd == CMD_PDE && power_events[c][i].cycle > gap_first_work[c] &&
              power_events[c][i].cycle <= gap_first_write[c]) begin
          fail($sformatf(
               "%s: trial %0d channel %0d PDE in cycle %0d with a write queued from cycle %0d until its WR in cycle %0d",
               name,
               trial,
               c,
               power_events[c][i].cycle,
               gap_first_work[c],
               gap_first_write[c]
               ));
        end
      end
    end
  end

  $display(
      "%s: %0d PDE, idle time ran out during a REFPB %0d times, PDE inside a REFPB %0d times, %0d writes to the bank in refresh, %0d reached the channel inside its tRFCpb",
      name, pde_count, expired_in_refresh, pde_in_refresh, wakes, met_refresh);
  if (expired_in_refresh == 0)
    fail($sformatf("%s: the idle time never ran out during a REFPB", name));
  if (met_refresh == 0) fail($sformatf("%s: no write reached its bank while the REFPB ran", name));
  if (pde_in_refresh == 0)
    $display("%s: every PDE came after the REFPB in progress had ended", name);

  // The writes read back
  power_log_on = 1'b0;
  if (wake_rows.size() > 0) begin
    u_win.wait_idle();
    mirror_window();
    readback             = new();
    readback.table_id    = wake_table.id;
    readback.weighted    = 1'b1;
    readback.fence       = 1'b1;
    readback.fixed_index = wake_rows;
    for (int i = 0; i < wake_rows.size(); i++) readback.bag_len.push_back(1);
    readback.bag_len.push_back(wake_rows.size());
    for (int i = 0; i < wake_rows.size(); i++) readback.fixed_index.push_back(wake_rows[i]);
    run_jobs('{readback});
    wait_jobs();
  end
  compare_refresh_counters();
endtask

// ==========================================================================
// Saturation of the largest-owed counter
// ==========================================================================
// A histogram bin saturates at 2^32 - 1 pieces, which no simulation of a
// few minutes reaches. The largest owed count of a bank is the counter that
// reaches its maximum here: the ledger stops at the postpone limit, so the
// value must climb to it, stay there while the bank is forced again and
// again, and never pass it. Reads go to bank group 0 only, so its banks
// always hold queued reads and their refreshes wait until forced, while the
// other banks are refreshed at accrual. The device's own largest debt is
// the independent figure, one away at most in per-bank mode.
localparam int unsigned MAX_POSTPONE = 3;
localparam int unsigned MAX_TIMEOUT = 12;

// Waits until every channel has forced more refreshes than the baseline.
task automatic max_wait_forced(string name, logic [31:0] baseline[NUM_CHANNELS],
                               output logic [31:0] forced[NUM_CHANNELS]);
  longint unsigned start;
  bit              all;
  start = cycle;
  do begin
    wait_cycles(256);
    gap_read_counters(CNT_FORCED, forced);
    all = 1'b1;
    foreach (forced[c]) if (forced[c] <= baseline[c]) all = 1'b0;
  end while (!all && cycle - start < MAX_TIMEOUT * timing_now[T_REFI] / 2);
  foreach (forced[c]) begin
    if (forced[c] <= baseline[c]) begin
      fail($sformatf("%s: channel %0d forced no refresh in %0d tREFI of reads", name, c, MAX_TIMEOUT
           ));
    end
  end
endtask

task automatic max_read_owed(output logic [31:0] owed[NUM_CHANNELS][MAX_BANKS]);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int b = 0; b < MAX_BANKS; b++) begin
      owed[c][b] = 0;
      if (b < NUM_BANKS) chan_read(c, CNT_MAX_LAG + 4 * b, owed[c][b]);
    end
  end
endtask

// Every bank at most the limit, and at least one bank of each channel at it
function automatic void max_check_ceiling(string name, string when,
                                          logic [31:0] owed[NUM_CHANNELS][MAX_BANKS]);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int    at_limit;
    string text;
    at_limit = 0;
    text     = "";
    for (int b = 0; b < NUM_BANKS; b++) begin
      text = {text, $sformatf(" %0d", owed[c][b])};
      if (owed[c][b] > MAX_POSTPONE) begin
        fail($sformatf(
             "%s, %s: channel %0d bank %0d largest owed reads %0d, above the postpone limit %0d",
             name,
             when,
             c,
             b,
             owed[c][b],
             MAX_POSTPONE
             ));
      end
      if (owed[c][b] == MAX_POSTPONE) at_limit++;
    end
    $display("%s, %s: channel %0d largest owed per bank:%s", name, when, c, text);
    if (at_limit == 0)
      fail($sformatf("%s, %s: channel %0d has no bank at the postpone limit", name, when, c));
  end
endfunction

task automatic test_owed_max();
  string                  name;
  table_info              t;
  logic            [31:0] first           [NUM_CHANNELS] [MAX_BANKS];
  logic            [31:0] second          [NUM_CHANNELS] [MAX_BANKS];
  logic            [31:0] third           [NUM_CHANNELS] [MAX_BANKS];
  logic            [31:0] forced_first    [NUM_CHANNELS];
  logic            [31:0] forced_second   [NUM_CHANNELS];
  logic            [31:0] postponed_first [NUM_CHANNELS];
  logic            [31:0] postponed_second[NUM_CHANNELS];
  logic            [31:0] forced_now      [NUM_CHANNELS];
  logic            [31:0] none            [NUM_CHANNELS];
  logic            [31:0] value;
  longint unsigned        from;
  longint unsigned        to;
  name = "largest owed count";
  foreach (none[c]) none[c] = 0;

  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, MAX_POSTPONE, 0, 4));
  t = new_table(0, 0, GROUP_ROWS, 128, 4);
  start_jobs_ahead(t, ROWS_GROUP_ZERO, GROUP_BAGS, GROUP_BAG_ROWS, GROUP_AHEAD);

  // Climb to the limit, against the device's largest debt
  max_wait_forced(name, none, forced_now);
  wait_cycles(timing_now[T_REFI] / 2);
  max_read_owed(first);
  gap_read_counters(CNT_FORCED, forced_first);
  gap_read_counters(CNT_POSTPONED, postponed_first);
  max_check_ceiling(name, "first reading", first);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      int device;
      int expect_low;
      device     = gap_device_max[c][b];
      expect_low = (device > int'(MAX_POSTPONE)) ? int'(MAX_POSTPONE) - 1 : device - 1;
      if (int'(first[c][b]) < expect_low || int'(first[c][b]) > device + 1) begin
        fail($sformatf(
             "%s: channel %0d bank %0d largest owed reads %0d, the device owed at most %0d",
             name,
             c,
             b,
             first[c][b],
             device
             ));
      end
    end
  end

  // Forced again on every channel, the value stays at the limit
  max_wait_forced(name, forced_first, forced_now);
  wait_cycles(timing_now[T_REFI] / 2);
  if (jobs_checked == jobs.size())
    fail($sformatf("%s: the reads ended before the second reading", name));
  max_read_owed(second);
  gap_read_counters(CNT_FORCED, forced_second);
  gap_read_counters(CNT_POSTPONED, postponed_second);
  max_check_ceiling(name, "second reading", second);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    $display("%s: channel %0d forced %0d then %0d, postponed %0d then %0d", name, c,
             forced_first[c], forced_second[c], postponed_first[c], postponed_second[c]);
    if (forced_second[c] <= forced_first[c]) begin
      fail($sformatf("%s: channel %0d forced no refresh between the readings", name, c));
    end
    if (postponed_second[c] < postponed_first[c]) begin
      fail($sformatf(
           "%s: channel %0d postponed count fell from %0d to %0d",
           name,
           c,
           postponed_first[c],
           postponed_second[c]
           ));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (first[c][b] == MAX_POSTPONE && second[c][b] != MAX_POSTPONE) begin
        fail($sformatf(
             "%s: channel %0d bank %0d largest owed went from the limit %0d to %0d",
             name,
             c,
             b,
             MAX_POSTPONE,
             second[c][b]
             ));
      end
    end
  end
  jobs_posting = 1'b0;
  wait_cycles(64);
  wait_jobs(1_000_000);
  compare_refresh_counters();

  // Cleared on an idle channel, where no bank owes more than one
  wait_cycles(2 * timing_now[T_REFI] / 2);
  clear_counters(from, to);
  wait_cycles(16);
  max_read_owed(third);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (third[c][b] > 1)
        fail($sformatf(
             "%s: channel %0d bank %0d largest owed reads %0d after CTRL.CLEAR",
             name,
             c,
             b,
             third[c][b]
             ));
    end
    chan_read(c, CNT_FORCED, value);
    if (value != 0)
      fail($sformatf("%s: channel %0d forced count %0d after CTRL.CLEAR", name, c, value));
    chan_read(c, CNT_BURSTS, value);
    if (value != 0)
      fail($sformatf("%s: channel %0d burst count %0d after CTRL.CLEAR", name, c, value));
  end

  // Back at the limit under reads
  start_jobs_ahead(t, ROWS_GROUP_ZERO, GROUP_BAGS, GROUP_BAG_ROWS, GROUP_AHEAD, 1'b0, 1'b0);
  max_wait_forced(name, none, forced_now);
  wait_cycles(timing_now[T_REFI] / 2);
  max_read_owed(third);
  max_check_ceiling(name, "after CTRL.CLEAR", third);
  jobs_posting = 1'b0;
  wait_cycles(64);
  wait_jobs(1_000_000);
endtask

// ==========================================================================
// Reset with input valids low, then every port in the first cycle
// ==========================================================================
// The bus models drop their valids at the first edge of reset and hold them
// low, as AXI requires, and the readies of the host memory follow reset.
// Nothing is owed across a reset, so the host read and write responses and
// the PHY read returns have nothing to present after it.
localparam int unsigned QUIET_TABLE = 11;
localparam int unsigned QUIET_RESETS = 2;

task automatic reset_valids_low(int unsigned cycles);
  int unsigned bad;
  @(negedge clk);
  rst_n             = 1'b0;
  int_enable_shadow = 1'b0;
  bad               = 0;
  repeat (cycles) begin
    string high;
    @(negedge clk);
    high = "";
    if (axil_awvalid !== 1'b0 || axil_wvalid !== 1'b0 || axil_arvalid !== 1'b0)
      high = {high, " register valid"};
    if (s_awvalid !== 1'b0 || s_wvalid !== 1'b0 || s_arvalid !== 1'b0)
      high = {high, " window valid"};
    if (m_rvalid !== 1'b0 || m_bvalid !== 1'b0) high = {high, " host response valid"};
    if (phy_rd_valid !== '0) high = {high, " PHY read return"};
    if (high != "") fail($sformatf("cycle %0d, reset low, testbench input high:%s", cycle, high));
    high = "";
    if (axil_awready !== 1'b0 || axil_wready !== 1'b0 || axil_arready !== 1'b0)
      high = {high, " register ready"};
    if (axil_bvalid !== 1'b0 || axil_rvalid !== 1'b0) high = {high, " register response"};
    if (s_awready !== 1'b0 || s_wready !== 1'b0 || s_arready !== 1'b0)
      high = {high, " window ready"};
    if (s_bvalid !== 1'b0 || s_rvalid !== 1'b0) high = {high, " window response"};
    if (m_awvalid !== 1'b0 || m_wvalid !== 1'b0 || m_arvalid !== 1'b0)
      high = {high, " host request"};
    if (m_rready !== 1'b0 || m_bready !== 1'b0) high = {high, " host ready"};
    if (phy_cmd_valid !== '0 || phy_wr_valid !== '0) high = {high, " PHY valid"};
    if (irq !== 1'b0) high = {high, " interrupt"};
    if (high != "") begin
      bad++;
      fail($sformatf("cycle %0d, reset low with input valids low, not low:%s", cycle, high));
    end
  end
  $display("reset held %0d cycles with input valids low, %0d cycles with an output high", cycles,
           bad);
endtask

task automatic quiet_traffic();
  int unsigned     rows        [$];
  longint unsigned host_writes;
  host_writes = u_host.write_bursts;
  run_jobs('{new_spec(QUIET_TABLE, 32, 24, 48, 1'b1), new_spec(QUIET_TABLE, 32, 24, 48),
           new_spec(QUIET_TABLE, 32, 24, 48, 1'b1), new_spec(QUIET_TABLE, 32, 24, 48)});
  for (int r = 600; r < 760; r++) rows.push_back(r);

  // Hold the updates until these jobs write output. The host burst count
  // runs on across resets, so it is taken relative to its value here.
  while (u_host.write_bursts < host_writes + 3) @(posedge clk);
  load_table(tables[QUIET_TABLE], rows, 4, 1, 1'b0);
endtask

task automatic test_reset_quiet();
  longint unsigned host_reads;
  longint unsigned host_writes;

  start_reset_traffic(QUIET_TABLE);

  for (int n = 0; n < QUIET_RESETS; n++) begin
    int unsigned reset_cycles;
    quiet_traffic();

    // Rows in flight on every channel, host and window transfers open
    wait_all_busy();
    monitor_run    = 1'b0;
    reset_expected = 1'b1;
    reset_cycles   = (n == 0) ? 1 : $urandom_range(12, 2);
    $display(
        "reset %0d at cycle %0d for %0d cycles: %0d of %0d jobs checked, %0d host reads and %0d writes open, %0d window writes open",
        n, cycle, reset_cycles, jobs_checked, jobs.size(), u_host.reads_outstanding,
        u_host.writes_outstanding, u_win.writes_posted - u_win.writes_done);
    reset_valids_low(reset_cycles);
    evn_model_engine_reset();
    clear_env(1'b1);
    host_reads  = u_host.read_bursts;
    host_writes = u_host.write_bursts;
    first_cycle_access(4'h5, 34'h0000_3000, {8{$urandom}}, 1'b1, 4'h7, 34'h0000_0400, 8'd2);
    reset_expected = 1'b0;

    // Registers at reset values and the engine quiet
    check_reset_values(QUIET_TABLE);
    check_quiet_after_reset(host_reads, host_writes);

    // Full bring-up again
    reg_write(REG_RING_TAIL, 0);
    reg_write(REG_REF_CTRL, ref_ctrl_value(1'b1, REF_PER_BANK, 6, 4, 3));
    bring_up();
    setup_ring();
    set_moved_values();
    add_table(QUIET_TABLE, 34'h1_2340_0000, 1024, 256);
    check_moved_values(QUIET_TABLE);
    monitor_run = 1'b1;
    enable_engine();
  end

  run_jobs('{new_spec(QUIET_TABLE, 12, 4, 40, 1'b1), new_spec(QUIET_TABLE, 6, 0, 30)});
  wait_jobs();
  check_burst_counters();
  compare_refresh_counters();
endtask
