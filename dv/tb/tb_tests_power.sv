// ============================================================================
// tb_tests_power.sv : latency histogram and power-state tests
// ============================================================================

// ==========================================================================
// Read latency of every piece
// ==========================================================================
// A piece starts at the edge where the channel's piece input is valid and
// ends at the PHY return of its last burst. Tags in flight on one channel
// are distinct, so the last burst's tag names the piece.
typedef struct {
  longint unsigned cycle;
  int unsigned     channel;
  int unsigned     latency;
  longint unsigned elapsed;
} latency_return_t;

localparam int unsigned LATENCY_MODULO = 65536;

longint unsigned piece_start[int unsigned];
latency_return_t latency_log[$];
longint unsigned pieces_accepted[NUM_CHANNELS];
longint unsigned last_accept_cycle[NUM_CHANNELS];
longint unsigned first_accept_since_pde[NUM_CHANNELS];

function automatic int unsigned piece_key(int unsigned channel, logic [ROB_LINE_W-1:0] tag);
  return channel * (1 << ROB_LINE_W) + int'(tag);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    piece_start.delete();
    foreach (pieces_accepted[c]) begin
      pieces_accepted[c]        = 0;
      last_accept_cycle[c]      = 0;
      first_accept_since_pde[c] = 0;
    end
  end
end

// ==========================================================================
// Refresh and power commands at the PHY
// ==========================================================================
// The device's debts are read at the falling edge, before the device
// executes the command, as tb_top does for its own refresh events.
typedef struct {
  longint unsigned cycle;
  cmd_e            cmd;
  int              bank;
  int              debt[MAX_BANKS];
  longint unsigned last_work;
  longint unsigned first_accept;
  bit              boundary_near;
} power_event_t;

localparam int unsigned BOUNDARY_NEAR_TCK = 2 * INIT_SLACK;

bit              power_log_on;
power_event_t    power_events     [NUM_CHANNELS] [        $];
longint unsigned last_column_cycle[NUM_CHANNELS];
longint unsigned own_refreshes    [NUM_CHANNELS];
int              most_debt        [NUM_CHANNELS];
int              bank_debt        [NUM_CHANNELS] [MAX_BANKS];

for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_power_probe
  always @(posedge clk) begin
    if (rst_n) begin
      if (phy_rd_valid[c] === 1'b1 && piece_start.exists(piece_key(c, phy_rd_tag[c]))) begin
        latency_return_t r;
        r.cycle   = cycle;
        r.channel = c;
        r.elapsed = cycle - piece_start[piece_key(c, phy_rd_tag[c])];
        r.latency = r.elapsed % LATENCY_MODULO;
        latency_log.push_back(r);
        piece_start.delete(piece_key(c, phy_rd_tag[c]));
      end
      // a netlist keeps no channel ports, so the gate run skips this probe
`ifndef EVN_GATES
      if (u_dut.g_channel[c].u_channel.i_rd_valid === 1'b1) begin
        rd_piece_t   piece;
        int unsigned key;
        piece = u_dut.g_channel[c].u_channel.i_rd;
        key   = piece_key(c, ROB_LINE_W'(piece.tag + piece.count - 1));
        if (piece_start.exists(key)) begin
          fail($sformatf(
               "channel %0d: piece with last tag %0d accepted in cycle %0d while another is in flight",
               c,
               key % (1 << ROB_LINE_W),
               cycle
               ));
        end
        piece_start[key] = cycle;
        pieces_accepted[c]++;
        last_accept_cycle[c] = cycle;
        if (first_accept_since_pde[c] == 0) first_accept_since_pde[c] = cycle;
      end
`endif
    end
  end

  always @(posedge clk) begin
    own_refreshes[c] = g_chan[c].u_ddr.self_refresh_count[0];
    most_debt[c]     = g_chan[c].u_ddr.max_debt[0];
    for (int b = 0; b < NUM_BANKS; b++) bank_debt[c][b] = g_chan[c].u_ddr.debt[b];
    for (int b = 1; b < NUM_BANKS; b++) begin
      if (g_chan[c].u_ddr.max_debt[b] > most_debt[c]) most_debt[c] = g_chan[c].u_ddr.max_debt[b];
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (device_cmd_valid[c][slot]) begin
          phy_cmd_t command;
          int       bank;
          command = phy_cmd[c][slot];
          bank    = int'(command.bg) * (NUM_BANKS / 4) + int'(command.ba) % (NUM_BANKS / 4);
          if (command.cmd inside {CMD_RD, CMD_WR, CMD_ACT}) last_column_cycle[c] = cycle;
          if (power_log_on && command.cmd inside {CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX, CMD_REFAB,
                                                    CMD_REFPB, CMD_PREAB}) begin
            power_event_t e;
            longint       now;
            now = 2 * longint'(g_chan[c].u_ddr.cycle) + slot;
            e.cycle = cycle;
            e.cmd = command.cmd;
            e.bank = bank;
            e.last_work     = (last_accept_cycle[c] > last_column_cycle[c]) ? last_accept_cycle[c] :
                                last_column_cycle[c];
            e.first_accept = first_accept_since_pde[c];
            e.boundary_near = g_chan[c].u_ddr.lag_armed &&
                                now - (g_chan[c].u_ddr.lag_boundary - longint'(timing_now[T_REFI])) <
                                longint'(BOUNDARY_NEAR_TCK);
            for (int b = 0; b < MAX_BANKS; b++)
            e.debt[b] = (b < NUM_BANKS) ? g_chan[c].u_ddr.debt[b] : 0;
            power_events[c].push_back(e);
          end
          if (command.cmd == CMD_PDE) first_accept_since_pde[c] = 0;
        end
      end
    end
  end
end

function automatic void clear_power_events();
  foreach (power_events[c]) power_events[c].delete();
endfunction

function automatic void power_log(bit on);
  if (on) clear_power_events();
  power_log_on = on;
endfunction

function automatic int debt_high(power_event_t e);
  int high;
  high = e.debt[0];
  for (int b = 1; b < NUM_BANKS; b++) if (e.debt[b] > high) high = e.debt[b];
  return high;
endfunction

function automatic int count_events(int unsigned channel, cmd_e code, longint unsigned from);
  int count;
  count = 0;
  for (int i = 0; i < power_events[channel].size(); i++) begin
    if (power_events[channel][i].cmd == code && power_events[channel][i].cycle >= from) count++;
  end
  return count;
endfunction

// Index of the first event of the code at or after the cycle, or -1
function automatic int find_event(int unsigned channel, cmd_e code, longint unsigned from);
  for (int i = 0; i < power_events[channel].size(); i++) begin
    if (power_events[channel][i].cmd == code && power_events[channel][i].cycle >= from) return i;
  end
  return -1;
endfunction

task automatic wait_every_channel(cmd_e code, longint unsigned from, int unsigned timeout,
                                  output bit seen);
  longint unsigned start;
  start = cycle;
  do begin
    wait_cycles(4);
    seen = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) if (find_event(c, code, from) < 0) seen = 1'b0;
  end while (!seen && cycle - start < timeout);
endtask

task automatic set_ref_ctrl(logic [31:0] value, output longint unsigned from,
                            output longint unsigned to);
  from = cycle;
  reg_write(REG_REF_CTRL, value);
  to = cycle;
endtask

// ==========================================================================
// Self-refresh entry with refreshes owed
// ==========================================================================
// At SRE every bank must owe at most the postpone limit minus two, and a
// request takes precedence over refreshes that are not forced, so a bank
// refreshed since the request still owes at least the limit minus two.
// In all-bank mode the ledger accrues just after the device's boundary, so
// the device is ahead by one only just after a boundary. In per-bank modes
// the section leaves open whether a bank's staggered accrual falls before
// or after the boundary, so the device may be one ahead or one behind.
// Refreshes are counted from a few cycles after the request's write
// response, so one already on its way to the PHY is not held against it.
// Returns the number of banks owing 1 to the limit minus two.
localparam int unsigned REQUEST_SETTLE = 4;

function automatic int check_sr_entry(int unsigned channel, int unsigned postpone, ref_mode_e mode,
                                      longint unsigned from, string name);
  int           index;
  int           owing;
  int           ceiling;
  int           floor;
  int           refab;
  int           refreshed   [MAX_BANKS];
  int           refresh_debt[MAX_BANKS];
  longint       refresh_at  [MAX_BANKS];
  power_event_t e;
  string        text;
  index = find_event(channel, CMD_SRE, from);
  if (index < 0) begin
    fail($sformatf("%s: channel %0d has no SRE after cycle %0d", name, channel, from));
    return 0;
  end
  e       = power_events[channel][index];
  owing   = 0;
  ceiling = int'(postpone) - 2 + ((mode != REF_ALL_BANK || e.boundary_near) ? 1 : 0);
  floor   = int'(postpone) - 2 - ((mode != REF_ALL_BANK) ? 1 : 0);
  text    = "";
  refab   = 0;
  foreach (refreshed[b]) begin
    refreshed[b]    = 0;
    refresh_debt[b] = 0;
    refresh_at[b]   = 0;
  end
  for (int i = 0; i < index; i++) begin
    if (power_events[channel][i].cycle >= from + REQUEST_SETTLE) begin
      if (power_events[channel][i].cmd == CMD_REFAB) begin
        refab++;
        foreach (refreshed[b]) refreshed[b]++;
      end else if (power_events[channel][i].cmd == CMD_REFPB) begin
        refreshed[power_events[channel][i].bank]++;
        refresh_debt[power_events[channel][i].bank] = power_events[channel][i].debt[power_events[channel][i].bank];
        refresh_at[power_events[channel][i].bank] = power_events[channel][i].cycle;
      end
    end
  end
  for (int b = 0; b < NUM_BANKS; b++) begin
    text = {text, $sformatf(" %0d/%0d", e.debt[b], refreshed[b])};
    if (e.debt[b] >= 1 && e.debt[b] <= int'(postpone) - 2) owing++;
    if (e.debt[b] > ceiling) begin
      fail($sformatf(
           "%s: channel %0d bank %0d owes %0d at SRE in cycle %0d, at most %0d allowed",
           name,
           channel,
           b,
           e.debt[b],
           e.cycle,
           ceiling
           ));
    end
    if (refreshed[b] > 0 && (mode == REF_ALL_BANK || refab == 0) && e.debt[b] < floor) begin
      fail($sformatf(
           "%s: channel %0d bank %0d had %0d refreshes after the request and owes %0d at SRE, below %0d (last REFPB in cycle %0d, %0d after the write response, device owing %0d before it)",
           name,
           channel,
           b,
           refreshed[b],
           e.debt[b],
           floor,
           refresh_at[b],
           refresh_at[b] - from,
           refresh_debt[b]
           ));
    end
  end
  $display(
      "%s: channel %0d SRE in cycle %0d, %0d cycles after the request, debt/refreshes per bank:%s",
      name, channel, e.cycle, e.cycle - from, text);
  return owing;
endfunction

// ==========================================================================
// 20. Read latency histogram on random traffic
// ==========================================================================
localparam int unsigned HIST_IDLE_POLLS = 400;
localparam int unsigned HOLD_WIDTH = 10;
localparam int unsigned HOLD_CYCLES = 70_000;

task automatic wait_engine_idle();
  logic [31:0] status;
  int unsigned polls;
  u_win.wait_idle();
  wait_jobs(1_000_000);
  polls = 0;
  do begin
    wait_cycles(16);
    reg_read(REG_STATUS, status);
    polls++;
  end while ((status[STATUS_BUSY] || piece_start.size() != 0) && polls < HIST_IDLE_POLLS);
  if (status[STATUS_BUSY]) fail("histogram: STATUS.BUSY still set before the bins are read");
  if (piece_start.size() != 0)
    fail($sformatf("histogram: %0d pieces never returned", piece_start.size()));
  wait_cycles(16);
endtask

task automatic read_bins(output logic [31:0] counts[NUM_CHANNELS][HIST_BINS]);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int i = 0; i < HIST_BINS; i++) chan_read(c, CNT_HIST + 4 * i, counts[c][i]);
  end
endtask

// The clear lands at one edge between from and to. Each such edge is
// tried, and the bins must match the testbench's latencies of the pieces
// returned from that edge on.
task automatic check_histogram(string name, int unsigned width, longint unsigned from,
                               longint unsigned to, output longint unsigned in_last_bin);
  logic            [31:0] counts     [NUM_CHANNELS] [HIST_BINS];
  longint unsigned        expect_bins[NUM_CHANNELS] [HIST_BINS];
  longint unsigned        returned   [NUM_CHANNELS];
  bit                     matched;
  longint unsigned        edge_used;
  read_bins(counts);
  matched   = 1'b0;
  edge_used = 0;
  for (longint unsigned clear_edge = from; clear_edge <= to + 1 && !matched; clear_edge++) begin
    foreach (expect_bins[c, i]) expect_bins[c][i] = 0;
    foreach (latency_log[k]) begin
      if (latency_log[k].cycle >= clear_edge) begin
        int unsigned bin;
        bin = latency_log[k].latency >> width;
        if (bin > HIST_BINS - 1) bin = HIST_BINS - 1;
        expect_bins[latency_log[k].channel][bin]++;
      end
    end
    matched = 1'b1;
    foreach (expect_bins[c, i]) if (32'(expect_bins[c][i]) != counts[c][i]) matched = 1'b0;
    edge_used = clear_edge;
  end
  in_last_bin = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    longint unsigned sum;
    string           text;
    sum  = 0;
    text = "";
    for (int i = 0; i < HIST_BINS; i++) begin
      sum += counts[c][i];
      text = {text, $sformatf(" %0d", counts[c][i])};
    end
    returned[c] = 0;
    foreach (latency_log[k])
    if (latency_log[k].channel == c && latency_log[k].cycle >= edge_used) returned[c]++;
    $display("%s: channel %0d bins%s, %0d in all, %0d pieces returned since the clear", name, c,
             text, sum, returned[c]);
    if (sum != returned[c]) begin
      fail($sformatf(
           "%s: channel %0d bins sum to %0d, %0d pieces were read", name, c, sum, returned[c]));
    end
    in_last_bin += counts[c][HIST_BINS-1];
    if (returned[c] == 0) fail($sformatf("%s: channel %0d read no piece", name, c));
  end
  if (!matched) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int i = 0; i < HIST_BINS; i++) begin
        if (32'(expect_bins[c][i]) != counts[c][i]) begin
          fail($sformatf(
               "%s: channel %0d bin %0d reads %0d, the testbench measured %0d (clear at cycle %0d)",
               name,
               c,
               i,
               counts[c][i],
               expect_bins[c][i],
               edge_used
               ));
        end
      end
    end
  end else begin
    $display("%s: every bin matches with the clear at cycle %0d (window %0d to %0d)", name,
             edge_used, from, to + 1);
  end
endtask

task automatic expect_bins_clear(string name);
  logic [31:0] counts[NUM_CHANNELS][HIST_BINS];
  read_bins(counts);
  foreach (counts[c, i]) begin
    if (counts[c][i] != 0)
      fail($sformatf("%s: channel %0d bin %0d reads %0d after CTRL.CLEAR", name, c, i, counts[c][i]
           ));
  end
endtask

task automatic clear_counters(output longint unsigned from, output longint unsigned to);
  from = cycle;
  reg_write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_CLEAR));
  to = cycle;
endtask

// Rows from UPDATE_FIRST of table 0 up are left to the row updates.
localparam int unsigned UPDATE_FIRST = 1536;

task automatic hist_jobs(int unsigned count, int unsigned min_len, int unsigned max_len);
  job_spec     specs[$];
  int unsigned pool [$];
  for (int r = 0; r < UPDATE_FIRST; r++) pool.push_back(r);
  for (int i = 0; i < count; i++) begin
    specs.push_back(new_spec(i % 3, $urandom_range(24, 8), min_len, max_len, i[0]));
    if (i % 3 == 0) specs[i].row_pool = pool;
  end
  run_jobs(specs);
endtask

task automatic test_hist();
  longint unsigned from;
  longint unsigned to;
  longint unsigned last_bin;
  longint unsigned pieces_before;
  int unsigned     rows          [$];
  start_env();
  reg_expect(REG_HIST_CTRL, HIST_WIDTH_RESET);

  // Records of 3, 5 and 9 bursts, some crossing a page
  add_table(0, 34'h0010_0000, 2048, 128);
  add_table(1, 34'h0040_0000, 1024, 256, 6);
  add_table(2, 34'h0080_0000, 512, 512);
  start_monitor();
  enable_engine();

  // Bins of 16 cycles from reset
  hist_jobs(4, 4, 40);
  wait_engine_idle();
  check_histogram("bins of 16 cycles", HIST_WIDTH_RESET, 0, 0, last_bin);

  // Clear, then bins of one cycle, so bin 15 holds most pieces
  clear_counters(from, to);
  expect_bins_clear("bins of 16 cycles");
  reg_write(REG_HIST_CTRL, 0);
  reg_expect(REG_HIST_CTRL, 0);
  pieces_before = sum_of(pieces_accepted);
  hist_jobs(5, 16, 64);
  wait_engine_idle();
  check_histogram("bins of one cycle", 0, from, to, last_bin);
  if (2 * last_bin < sum_of(pieces_accepted) - pieces_before) begin
    fail($sformatf(
         "bins of one cycle: only %0d of %0d pieces in bin 15",
         last_bin,
         sum_of(
             pieces_accepted
         ) - pieces_before
         ));
  end

  // Bins of 64 cycles under row updates, cleared while pieces are in flight
  reg_write(REG_HIST_CTRL, 6);
  reg_expect(REG_HIST_CTRL, 6);
  for (int r = UPDATE_FIRST; r < 2048; r++) rows.push_back(r);
  updates_run = 1'b1;
  fork
    row_updates(tables[0], rows, 30);
  join_none
  hist_jobs(5, 8, 64);
  while (latency_log.size() < 2000 || piece_start.size() < 8) wait_cycles(8);
  clear_counters(from, to);
  $display("cycle %0d: counters cleared with %0d pieces in flight", cycle, piece_start.size());
  wait_cycles(3000);
  updates_run = 1'b0;
  wait_engine_idle();
  check_histogram("bins of 64 cycles, cleared in traffic", 6, from, to, last_bin);
endtask

// ==========================================================================
// 21. Latency count past 65,536 cycles
// ==========================================================================
// Bins of 1,024 cycles, with pieces held past 65,536 cycles by a
// self-refresh request that stays set
task automatic test_hist_wrap();
  longint unsigned from;
  longint unsigned to;
  longint unsigned last_bin;
  longint unsigned hold_from;
  longint unsigned hold_to;
  int unsigned     held;
  start_env();
  add_table(0, 34'h0010_0000, 2048, 128);
  add_table(1, 34'h0040_0000, 1024, 256, 6);
  add_table(2, 34'h0080_0000, 512, 512);
  start_monitor();
  enable_engine();
  clear_counters(from, to);
  reg_write(REG_HIST_CTRL, HOLD_WIDTH);
  latency_log.delete();
  hist_jobs(2, 8, 32);
  while (piece_start.size() < 16) @(posedge clk);
  set_ref_ctrl(ref_ctrl_value(1'b1, REF_ALL_BANK, 8, 8, 4, 1'b1), hold_from, hold_to);
  $display("cycle %0d: self-refresh requested with %0d pieces in flight", cycle,
           piece_start.size());
  wait_cycles(HOLD_CYCLES);
  set_ref_ctrl(ref_ctrl_value(1'b1, REF_ALL_BANK, 8, 8, 4), hold_from, hold_to);
  wait_engine_idle();
  check_histogram("bins of 1024 cycles, pieces held", HOLD_WIDTH, from, to, last_bin);
  held = 0;
  foreach (latency_log[k]) if (latency_log[k].elapsed >= LATENCY_MODULO) held++;
  $display("%0d pieces held for 65,536 cycles or more", held);
  if (held == 0)
    fail("no piece was held for 65,536 cycles, so the wrap of the latency count was not reached");
endtask

// ==========================================================================
// 22. Power-down entry, exit on work and exit for refresh
// ==========================================================================
localparam int unsigned PD_IDLE = 200;
localparam int unsigned PD_POSTPONE = 4;
localparam int unsigned PD_ENTRY_SLACK = 1500;
localparam int unsigned PD_WAKE_SLACK = 64;
localparam int unsigned PD_EDGE_SLACK = 2;
localparam int unsigned PD_REFRESH_EXITS = 2;

// Every PDE follows the idle time after the channel's last work.
function automatic void check_pde_idle(string name, int unsigned idle);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int i = 0; i < power_events[c].size(); i++) begin
      power_event_t e;
      e = power_events[c][i];
      if (e.cmd == CMD_PDE && e.cycle + PD_EDGE_SLACK < e.last_work + idle) begin
        fail($sformatf(
             "%s: channel %0d PDE in cycle %0d, %0d cycles after its last work, idle time %0d",
             name,
             c,
             e.cycle,
             e.cycle - e.last_work,
             idle
             ));
      end
    end
  end
endfunction

task automatic power_down_phase(ref_mode_e mode, int unsigned idle);
  string           name;
  longint unsigned mark;
  job_spec         late;
  int              low_exit;
  name = $sformatf("power-down, %s, idle time %0d", mode.name(), idle);
  start_phase(ref_ctrl_value(1'b1, mode, PD_POSTPONE, 0, 4));
  reg_write(REG_REF_IDLE, idle);
  reg_expect(REG_REF_IDLE, idle);
  power_log(1'b1);
  add_table(0, 34'h0010_0000, 1024, 128);
  enable_engine();
  mark = cycle;
  run_jobs('{new_spec(0, 16, 8, 32, 1'b1)});
  wait_jobs();

  // Entry after the idle time that follows the job's last work
  wait_cycles(idle + PD_ENTRY_SLACK);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int           last;
    power_event_t e;
    last = power_events[c].size() - 1;
    if (last < 0 || power_events[c][last].cmd != CMD_PDE || power_events[c][last].last_work < mark) begin
      fail($sformatf(
           "%s: channel %0d not in power-down %0d cycles after its jobs",
           name,
           c,
           idle + PD_ENTRY_SLACK
           ));
    end else begin
      e = power_events[c][last];
      $display("%s: channel %0d PDE in cycle %0d, %0d cycles after its last work", name, c,
               e.cycle, e.cycle - e.last_work);
      if (e.cycle > e.last_work + idle + PD_ENTRY_SLACK) begin
        fail($sformatf(
             "%s: channel %0d PDE %0d cycles after its last work", name, c, e.cycle - e.last_work));
      end
    end
  end

  // A job that arrives in power-down
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int last;
    last = power_events[c].size() - 1;
    if (last < 0 || power_events[c][last].cmd != CMD_PDE) begin
      fail($sformatf("%s: channel %0d not in power-down when the job is posted", name, c));
    end
  end
  mark = cycle;
  late = new_spec(0, 12, 16, 32, 1'b1);
  run_jobs('{late});
  wait_jobs();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int index;
    index = find_event(c, CMD_PDX, mark);
    if (index < 0) begin
      fail($sformatf("%s: channel %0d never left power-down for the job", name, c));
    end else if (power_events[c][index].first_accept == 0 ||
                   power_events[c][index].first_accept < mark) begin
      fail($sformatf(
           "%s: channel %0d left power-down in cycle %0d with no new piece",
           name,
           c,
           power_events[c][index].cycle
           ));
    end else begin
      $display("%s: channel %0d PDX in cycle %0d, %0d cycles after the first new piece", name, c,
               power_events[c][index].cycle,
               power_events[c][index].cycle - power_events[c][index].first_accept);
      if (power_events[c][index].cycle > power_events[c][index].first_accept + PD_WAKE_SLACK) begin
        fail($sformatf(
             "%s: channel %0d PDX %0d cycles after new work",
             name,
             c,
             power_events[c][index].cycle - power_events[c][index].first_accept
             ));
      end
    end
  end

  // Idle stay: exit when a bank owes the limit minus one, then refresh.
  // The ledger accrues at the device's boundary in all-bank mode. In
  // per-bank modes the section does not fix whether the staggered accrual
  // comes before or after the boundary, so the device may be one behind.
  low_exit = int'(PD_POSTPONE) - ((mode == REF_ALL_BANK) ? 1 : 2);
  mark = cycle;
  for (int n = 0; n < PD_REFRESH_EXITS; n++) begin
    bit enough;
    longint unsigned start;
    start = cycle;
    do begin
      wait_cycles(64);
      enough = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++)
      if (count_events(c, CMD_PDX, mark) < n + 1) enough = 1'b0;
    end while (!enough && cycle - start < (PD_POSTPONE + 2) * timing_now[T_REFI] / 2);
    if (!enough)
      fail($sformatf("%s: no exit for refresh %0d within %0d cycles", name, n + 1, cycle - start));
  end
  wait_cycles(idle + PD_ENTRY_SLACK);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int exits;
    exits = 0;
    for (int i = 0; i < power_events[c].size(); i++) begin
      power_event_t e;
      int           high;
      bit           refreshed;
      e = power_events[c][i];
      if (e.cmd != CMD_PDX || e.cycle < mark) continue;
      exits++;
      high = debt_high(e);
      if (high < low_exit || high > int'(PD_POSTPONE)) begin
        fail($sformatf(
             "%s: channel %0d PDX in cycle %0d with the device owing at most %0d, expected %0d to %0d",
             name,
             c,
             e.cycle,
             high,
             low_exit,
             PD_POSTPONE
             ));
      end
      refreshed = 1'b0;
      for (
          int k = i + 1; k < power_events[c].size() && power_events[c][k].cmd != CMD_PDE; k++
      ) begin
        if (power_events[c][k].cmd inside {CMD_REFAB, CMD_REFPB}) refreshed = 1'b1;
      end
      if (!refreshed)
        fail($sformatf(
             "%s: channel %0d PDX in cycle %0d is followed by no refresh", name, c, e.cycle));
      $display("%s: channel %0d exit for refresh in cycle %0d, device owing %0d", name, c, e.cycle,
               high);
    end
    if (exits < PD_REFRESH_EXITS)
      fail($sformatf("%s: channel %0d left power-down %0d times when idle", name, c, exits));
  end
  check_pde_idle(name, idle);
  compare_refresh_counters();
  power_log_on = 1'b0;
endtask

task automatic test_power_down();
  power_down_phase(REF_ALL_BANK, PD_IDLE);
  power_down_phase(REF_PER_BANK, 3 * PD_IDLE);
  power_down_phase(REF_ROUND, 2 * PD_IDLE);
endtask

// ==========================================================================
// 23. Self-refresh entry with banks owing, and at the limit
// ==========================================================================
localparam int unsigned SR_POSTPONE = 8;
localparam int unsigned SR_LIMIT_POSTPONE = 4;
localparam int unsigned SR_WAIT = 40_000;
localparam int unsigned SR_OWING_BANKS = 2;
localparam int unsigned SR_OWED_HIGH = 3;
localparam int unsigned SR_ROUND_WAIT = 6000;

// Half the reset tREFI, so that reads build up debt sooner
localparam int unsigned SR_REFI = 1560;

task automatic sr_traffic();
  job_spec specs[$];
  for (int i = 0; i < 4; i++) specs.push_back(new_spec(0, 64, 32, 64, i[0]));
  run_jobs(specs);
endtask

task automatic sr_owed_phase(ref_mode_e mode);
  string                  name;
  logic            [31:0] ref_value;
  longint unsigned        from;
  longint unsigned        to;
  longint unsigned        start;
  bit                     owed;
  bit                     seen;
  int                     most_owing;
  name               = $sformatf("self-refresh with refreshes owed, %s", mode.name());
  ref_value          = ref_ctrl_value(1'b1, mode, SR_POSTPONE, 0, 4);
  timing_set[T_REFI] = SR_REFI;
  start_phase(ref_value);
  power_log(1'b1);
  add_table(0, 34'h0010_0000, 1024, 128);
  enable_engine();
  sr_traffic();

  // Reads leave refreshes owed, except in round-robin mode, which
  // refreshes in turn whatever the traffic
  start = cycle;
  do begin
    wait_cycles(16);
    owed = 1'b0;
    foreach (ddr_debt_high[c]) if (ddr_debt_high[c] >= int'(SR_OWED_HIGH)) owed = 1'b1;
  end while (!owed && cycle - start < ((mode == REF_ROUND) ? SR_ROUND_WAIT : SR_WAIT));
  if (!owed && mode != REF_ROUND)
    fail($sformatf("%s: no channel reached a debt of %0d under reads", name, SR_OWED_HIGH));

  set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
  wait_every_channel(CMD_SRE, from, SR_WAIT, seen);
  if (!seen)
    fail($sformatf("%s: self-refresh not entered on every channel in %0d cycles", name, SR_WAIT));
  most_owing = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int owing;
    owing = check_sr_entry(c, SR_POSTPONE, mode, to, name);
    if (owing > most_owing) most_owing = owing;
  end
  if (most_owing < SR_OWING_BANKS && mode != REF_ROUND) begin
    fail($sformatf(
         "%s: no channel entered with %0d banks owing 1 to %0d, so the case was not reached",
         name,
         SR_OWING_BANKS,
         SR_POSTPONE - 2
         ));
  end else if (most_owing < SR_OWING_BANKS) begin
    $display("%s: note: no channel entered with %0d banks owing, only the entry rules were checked",
             name, SR_OWING_BANKS);
  end

  // Three tREFI inside, then out and the jobs end
  wait_cycles(3 * timing_now[T_REFI] / 2);
  set_ref_ctrl(ref_value, from, to);
  wait_every_channel(CMD_SRX, from, 4000, seen);
  if (!seen) fail($sformatf("%s: self-refresh not left after the request was cleared", name));
  wait_jobs(1_000_000);
  power_log_on = 1'b0;
endtask

// Under reads without pull-in the ledger climbs to the limit, so a
// boundary forces refreshes. A request written as the device's debt
// reaches the limit meets a forced refresh, and every bank at the limit
// must be refreshed before SRE. Per-bank modes are not run here, because
// there the device's debt may be one behind the staggered ledger, and
// per-bank refresh of idle banks keeps the device below the limit under
// this traffic.
task automatic sr_limit_phase(ref_mode_e mode, int unsigned postpone);
  string                  name;
  logic            [31:0] ref_value;
  longint unsigned        from;
  longint unsigned        to;
  longint unsigned        start;
  bit                     seen;
  int                     met;
  name = $sformatf("self-refresh requested at the limit of %0d, %s", postpone, mode.name());
  ref_value = ref_ctrl_value(1'b1, mode, postpone, 0, 4);
  timing_set[T_REFI] = SR_REFI;
  start_phase(ref_value);
  power_log(1'b1);
  add_table(0, 34'h0010_0000, 1024, 128);
  enable_engine();
  sr_traffic();
  sr_traffic();

  met = 0;
  for (int attempt = 0; attempt < 4 && met == 0; attempt++) begin
    int at_request[NUM_CHANNELS][MAX_BANKS];
    start = cycle;
    while (ddr_debt_high[0] < int'(postpone) && cycle - start < 8 * timing_now[T_REFI])
    @(posedge clk);
    set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
    foreach (at_request[c, b]) at_request[c][b] = bank_debt[c][b];
    wait_every_channel(CMD_SRE, from, SR_WAIT, seen);
    if (!seen)
      fail($sformatf("%s: self-refresh not entered on every channel in %0d cycles", name, SR_WAIT));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int sre;
      int limit_banks;
      void'(check_sr_entry(c, postpone, mode, to, name));
      sre         = find_event(c, CMD_SRE, to);
      limit_banks = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bit refreshed;
        if (at_request[c][b] < int'(postpone)) continue;
        limit_banks++;
        refreshed = 1'b0;
        for (int i = 0; i < sre && i < power_events[c].size(); i++) begin
          if (power_events[c][i].cycle >= to &&
                (power_events[c][i].cmd == CMD_REFAB ||
                 (power_events[c][i].cmd == CMD_REFPB && power_events[c][i].bank == b)))
            refreshed = 1'b1;
        end
        if (!refreshed) begin
          fail($sformatf(
               "%s: channel %0d bank %0d owed %0d at the request and had no refresh before SRE",
               name,
               c,
               b,
               at_request[c][b]
               ));
        end
      end
      $display(
          "%s: attempt %0d, channel %0d had %0d banks at the limit when the request was written",
          name, attempt, c, limit_banks);
      if (limit_banks > 0) met++;
    end
    wait_cycles(timing_now[T_REFI] / 2);
    set_ref_ctrl(ref_value, from, to);
    wait_every_channel(CMD_SRX, from, 4000, seen);
    if (!seen) fail($sformatf("%s: self-refresh not left after the request was cleared", name));
    wait_cycles(400);
  end
  if (met == 0) fail($sformatf("%s: no request was written with a bank at the limit", name));
  wait_jobs(1_000_000);
  power_log_on = 1'b0;
endtask

task automatic test_sr_owed();
  if (!$test$plusargs("SR_LIMIT_ONLY")) begin
    sr_owed_phase(REF_PER_BANK);
    sr_owed_phase(REF_ROUND);
    sr_owed_phase(REF_ALL_BANK);
  end
  sr_limit_phase(REF_ALL_BANK, SR_LIMIT_POSTPONE);
endtask

// ==========================================================================
// 24. Short self-refresh stays over several tREFI
// ==========================================================================
// Stays of 2 us in and 2 us out (800 cycles each) are shorter than tREFI,
// so the device refreshes nothing of its own in them. Without pull-in the
// ledger stays near zero, so a ledger that missed the debt built up in
// about ten of the stays would let the device pass its limit. Power-down
// is on, so a request may arrive in power-down.
localparam int unsigned SHORT_STAY = 800;
localparam int unsigned SHORT_STAYS = 24;
localparam int unsigned SHORT_SLACK = 2;

task automatic sr_short_phase(ref_mode_e mode);
  string                  name;
  logic            [31:0] ref_value;
  longint unsigned        set_from  [SHORT_STAYS];
  longint unsigned        clear_to  [SHORT_STAYS];
  longint unsigned        from;
  longint unsigned        to;
  longint unsigned        first;
  name = $sformatf("short self-refresh stays, %s", mode.name());
  timing_set.delete();
  ref_value = ref_ctrl_value(1'b1, mode, 8, 0, 4);
  start_phase(ref_value);
  reg_write(REG_REF_IDLE, PD_IDLE);
  power_log(1'b1);
  add_table(0, 34'h0010_0000, 1024, 128);
  enable_engine();
  run_jobs('{new_spec(0, 24, 8, 32, 1'b1)});
  first = cycle;
  for (int n = 0; n < SHORT_STAYS; n++) begin
    set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), set_from[n], to);
    wait_cycles(SHORT_STAY);
    set_ref_ctrl(ref_value, from, clear_to[n]);
    wait_cycles(SHORT_STAY);
  end
  wait_jobs();
  $display("%s: %0d stays over %0d cycles, %0d tREFI", name, SHORT_STAYS, cycle - first,
           2 * (cycle - first) / timing_now[T_REFI]);

  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int sre;
    int srx;
    sre = count_events(c, CMD_SRE, first);
    srx = count_events(c, CMD_SRX, first);
    $display(
        "%s: channel %0d %0d SRE, %0d SRX, %0d PDE, %0d PDX, %0d REFAB, %0d REFPB, device debt at most %0d since reset, %0d own refreshes",
        name, c, sre, srx, count_events(c, CMD_PDE, first), count_events(c, CMD_PDX, first),
        count_events(c, CMD_REFAB, first), count_events(c, CMD_REFPB, first), most_debt[c],
        own_refreshes[c]);
    if (sre != srx) fail($sformatf("%s: channel %0d %0d SRE and %0d SRX", name, c, sre, srx));
    for (int n = 0; n < SHORT_STAYS; n++) begin
      int held;
      held = 0;
      for (int i = 0; i < power_events[c].size(); i++) begin
        if (power_events[c][i].cmd == CMD_SRE && power_events[c][i].cycle >= set_from[n] &&
              power_events[c][i].cycle <= clear_to[n] + SHORT_SLACK)
          held++;
      end
      if (held == 0)
        fail($sformatf(
             "%s: channel %0d request %0d of %0d cycles held no SRE", name, c, n, SHORT_STAY));
    end
    for (int i = 0; i < power_events[c].size(); i++) begin
      if (power_events[c][i].cmd == CMD_SRE && power_events[c][i].cycle >= first) begin
        bit in_window;
        int after;
        in_window = 1'b0;
        after     = -1;
        for (int n = 0; n < SHORT_STAYS; n++) begin
          if (power_events[c][i].cycle >= set_from[n] && power_events[c][i].cycle <= clear_to[n] + SHORT_SLACK)
            in_window = 1'b1;
          if (power_events[c][i].cycle > clear_to[n]) after = n;
        end
        if (!in_window) begin
          fail($sformatf(
               "%s: channel %0d SRE in cycle %0d with no request, %0d cycles after request %0d was cleared",
               name,
               c,
               power_events[c][i].cycle,
               (after >= 0) ? power_events[c][i].cycle - clear_to[after] : 0,
               after
               ));
        end
      end
    end
  end
  compare_refresh_counters();
  power_log_on = 1'b0;
endtask

task automatic test_sr_short();
  sr_short_phase(REF_ALL_BANK);
  sr_short_phase(REF_PER_BANK);
  sr_short_phase(REF_ROUND);
endtask
