// ============================================================================
// tb_tests_deadline.sv : refresh deadline, wait bound and forced refresh tests
// ============================================================================

// ==========================================================================
// Refresh deadline after the longest init wait
// ==========================================================================
// The last MRW of the init table carries the largest delay its field holds,
// and self-refresh is requested before the sequence runs, so the channel
// enters as soon as the sequence ends. The device counts refresh lag from
// that MRW, and its lag check flags every bank that misses its deadline.
localparam int unsigned INIT_WAIT_LONGEST = 16'hffff;
localparam int unsigned INIT_WAIT_ENTRIES = 4;
localparam int unsigned INIT_WAIT_SOON_INTERVALS = 4;
localparam int unsigned INIT_WAIT_INTERVALS = 4;

task automatic init_wait_phase(ref_mode_e mode);
  string                  name;
  logic            [31:0] ref_value;
  logic            [31:0] entry;
  longint unsigned        from;
  longint unsigned        to;
  bit                     seen;
  name      = $sformatf("refresh deadline after the longest init wait, %s", mode.name());
  ref_value = ref_ctrl_value(1'b1, mode, 8, 8, 4);
  timing_set.delete();
  power_log(1'b1);
  exit_log_start();
  init_last_delay = INIT_WAIT_LONGEST;
  start_phase(ref_value | (32'(1) << REF_SR_REQ_BIT));
  init_last_delay = 0;

  // The table held the longest delay after its last MRW
  reg_read(REG_INIT_BASE + 8 * (INIT_WAIT_ENTRIES - 1), entry);
  if (entry[3:0] != 4'(CMD_MRW) || entry[31:16] != 16'(INIT_WAIT_LONGEST))
    fail($sformatf(
         "%s: last init entry reads 0x%08h, not an MRW with a delay of %0d tCK",
         name,
         entry,
         INIT_WAIT_LONGEST
         ));

  // Entry soon after the sequence, and not before the wait ran out
  wait_every_channel(CMD_SRE, release_cycle, INIT_WAIT_SOON_INTERVALS * timing_now[T_REFI] / 2,
                     seen);
  if (!seen)
    fail($sformatf(
         "%s: self-refresh not entered on every channel within %0d intervals of the init sequence, so the case was not reached",
         name,
         INIT_WAIT_SOON_INTERVALS
         ));
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int              first;
    int              index;
    longint unsigned first_tck;
    longint unsigned sre_tck;
    first = -1;
    for (int i = 0; i < power_events[c].size() && first < 0; i++)
    if (power_events[c][i].cycle >= release_cycle) first = i;
    index = find_event(c, CMD_SRE, release_cycle);
    if (first < 0 || index < 0) continue;
    sre_tck   = ddr_tck[c] - 2 * (cycle - power_events[c][index].cycle);
    first_tck = ddr_tck[c] - 2 * (cycle - power_events[c][first].cycle);
    $display(
        "%s: channel %0d first refresh or power command %s at %0d tCK after the last MRW, SRE at %0d tCK",
        name, c, power_events[c][first].cmd.name(), first_tck - longint'(ddr_mrw_tck[c]),
        sre_tck - longint'(ddr_mrw_tck[c]));
    // Refresh may issue inside the wait, self-refresh only after the sequence
    if (sre_tck < longint'(ddr_mrw_tck[c]) + INIT_WAIT_LONGEST)
      fail($sformatf(
           "%s: channel %0d entered self-refresh %0d tCK after the last MRW, inside its delay of %0d, so the wait was not the longest",
           name,
           c,
           sre_tck - longint'(ddr_mrw_tck[c]),
           INIT_WAIT_LONGEST
           ));
  end

  // Stay one interval, leave, then reads over several intervals
  wait_cycles(timing_now[T_REFI] / 2);
  set_ref_ctrl(ref_value, from, to);
  wait_every_channel(CMD_SRX, from, EXIT_WAIT, seen);
  if (!seen) fail($sformatf("%s: self-refresh not left on every channel", name));
  add_table(0, 34'h0010_0000, EXIT_ROWS, 128);
  enable_engine();
  run_jobs('{new_spec(0, 16, 16, 48, 1'b1)});
  wait_jobs();
  wait_cycles(INIT_WAIT_INTERVALS * timing_now[T_REFI] / 2);
  for (int c = 0; c < NUM_CHANNELS; c++) void'(check_exits(name, c));
  review_device_peaks(name);
  exit_log_on  = 1'b0;
  power_log_on = 1'b0;
endtask

task automatic test_init_wait();
  init_wait_phase(REF_ALL_BANK);
  init_wait_phase(REF_PER_BANK);
endtask

// ==========================================================================
// Wait bound of the scheduling rules
// ==========================================================================
// B of the scheduling rules in engine cycles, the smallest value that meets
// its terms, from the programmed timing table. refresh_tck is the cost of
// one refresh paid from the ledger and ledger_room is the postpone plus
// pull-in limit in force (one in round-robin mode). fallback_tck is the cost
// of one fallback REFAB, zero outside per-bank mode. power_cycles is the sum
// of the exit terms of the power states in the wait, and power_down the
// cycles spent in power-down, in which the ledger still accrues. N, the
// burst count of the largest record of either format, is MAX_REC_BURSTS.
function automatic longint unsigned wait_bound(
    int unsigned age, int unsigned refresh_tck, int unsigned ledger_room,
    int unsigned fallback_tck = 0, int unsigned max_bursts = MAX_REC_BURSTS,
    longint unsigned power_cycles = 0, longint unsigned power_down = 0);
  longint unsigned piece_tck;
  longint unsigned write_tck;
  longint unsigned service;
  longint unsigned fixed;
  longint unsigned bound;
  longint unsigned next;
  piece_tck = timing_now[T_RCD] + (max_bursts - 1) * timing_now[T_CCD_L] + timing_now[T_RTP];
  if (piece_tck < timing_now[T_RAS]) piece_tck = timing_now[T_RAS];
  piece_tck += timing_now[T_RP];
  if (piece_tck < timing_now[T_RC]) piece_tck = timing_now[T_RC];
  write_tck = timing_now[T_RCD] + timing_now[T_WR];
  if (write_tck < timing_now[T_RAS]) write_tck = timing_now[T_RAS];
  write_tck += timing_now[T_RP];
  if (write_tck < timing_now[T_RC]) write_tck = timing_now[T_RC];
  service = ((RQ_DEPTH + 1) * piece_tck + WQ_DEPTH * write_tck + 1) / 2 + 8;
  fixed   = age + service + 8 * WQ_DEPTH + power_cycles;
  bound   = fixed;
  forever begin
    longint unsigned accruals;
    longint unsigned refreshes;
    longint unsigned fallbacks;
    accruals  = 2 * (bound + power_down) / timing_now[T_REFI] + 1;
    refreshes = accruals + ledger_room;
    fallbacks = (fallback_tck == 0) ? 0 : (accruals < ledger_room) ? accruals + 1 : 2 * accruals;
    next      = fixed + (refreshes * refresh_tck + fallbacks * fallback_tck + 1) / 2;
    if (next == bound) break;
    bound = next;
  end
  return bound;
endfunction

// B of the scheduling rules' table for the default build, which the terms
// above must give at the reset settings
localparam longint unsigned WAIT_BOUND_ALL_BANK = 8239;
localparam longint unsigned WAIT_BOUND_PER_BANK = 7491;
localparam longint unsigned WAIT_BOUND_ROUND = 5360;

// Acceptance and last RD of every read piece on channel 0
typedef struct {
  longint unsigned accepted;
  longint unsigned issued;
  int              bank;
  int              bursts;
} bound_piece_t;

bit           bound_log_on;
bound_piece_t bound_pieces [$];
int           bound_open   [int unsigned];

`ifndef EVN_GATES
always @(posedge clk) begin
  if (rst_n && bound_log_on && u_dut.g_channel[0].u_channel.i_rd_valid === 1'b1) begin
    rd_piece_t    piece;
    bound_piece_t entry;
    piece                                                  = u_dut.g_channel[0].u_channel.i_rd;
    entry.accepted                                         = cycle;
    entry.issued                                           = 0;
    entry.bank                                             = -1;
    entry.bursts                                           = int'(piece.count);
    bound_open[int'(ROB_LINE_W'(piece.tag+piece.count-1))] = bound_pieces.size();
    bound_pieces.push_back(entry);
  end
end
`endif

always @(negedge clk) begin
  if (rst_n && bound_log_on) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (device_cmd_valid[0][slot] && phy_cmd[0][slot].cmd == CMD_RD && bound_open.exists(
              int'(phy_cmd[0][slot].tag)
          )) begin
        int index;
        index = bound_open[int'(phy_cmd[0][slot].tag)];
        bound_pieces[index].issued = cycle;
        bound_pieces[index].bank = int'(phy_cmd[0][slot].bg) * (NUM_BANKS / 4) +
            int'(phy_cmd[0][slot].ba) % (NUM_BANKS / 4);
        bound_open.delete(int'(phy_cmd[0][slot].tag));
      end
    end
  end
end

// ==========================================================================
// Fallback REFAB with a read past the age cap
// ==========================================================================
// Per-bank mode with a fallback threshold of 0, so every forced refresh
// falls back to PREAB and REFAB, under reads that keep every bank busy. A
// read counts when it is past the age cap and not yet issued as the REFAB
// issues, and its bank owes at least two above the device floor of the
// pull-in limit, so the ledger is above its floor and pays the REFAB. Its
// wait from acceptance to the PHY cycle of its last RD, which is one cycle
// after the grant, is held to B with every refresh costed as a REFAB. The
// stride keeps every record inside one page, so each row is one piece of
// the record's full burst count.
localparam int unsigned FALLBACK_POSTPONE = 4;
localparam int unsigned FALLBACK_PULLIN = 2;
localparam int unsigned FALLBACK_AGE = 256;
localparam int unsigned FALLBACK_JOBS = 6;
localparam int unsigned FALLBACK_REFABS = 3;

task automatic test_fallback_age();
  fallback_age_run("fallback REFAB with a read past the age cap", 128, 1'b0, 4096, 4,
                   FALLBACK_JOBS);
endtask

task automatic fallback_age_run(string name, int unsigned dim, bit ecc, int unsigned rows,
                                int unsigned stride, int unsigned job_count);
  table_info       t;
  job_spec         specs    [$];
  int unsigned     every_row[$];
  longint unsigned bound;
  longint unsigned worst;
  int              reached;
  int              at_floor;
  int              refabs;
  int              over;
  int              longest;
  timing_set.delete();
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, FALLBACK_POSTPONE, FALLBACK_PULLIN, 0));
  reg_write(REG_SCHED_AGE, FALLBACK_AGE);

  // The bound's terms against the figures of the reset settings
  if (wait_bound(
          256, timing_now[T_RPAB] + timing_now[T_RFCAB], 16
      ) != WAIT_BOUND_ALL_BANK || wait_bound(
          256, timing_now[T_RP] + timing_now[T_RFCPB], 16, timing_now[T_RPAB] + timing_now[T_RFCAB]
      ) != WAIT_BOUND_PER_BANK || wait_bound(
          256, timing_now[T_RP] + timing_now[T_RFCPB], 1
      ) != WAIT_BOUND_ROUND)
    fail($sformatf(
         "%s: the bound's terms give %0d, %0d and %0d at the reset settings, not %0d, %0d and %0d",
         name,
         wait_bound(
             256, timing_now[T_RPAB] + timing_now[T_RFCAB], 16
         ),
         wait_bound(
             256,
             timing_now[T_RP] + timing_now[T_RFCPB],
             16,
             timing_now[T_RPAB] + timing_now[T_RFCAB]
         ),
         wait_bound(
             256, timing_now[T_RP] + timing_now[T_RFCPB], 1
         ),
         WAIT_BOUND_ALL_BANK,
         WAIT_BOUND_PER_BANK,
         WAIT_BOUND_ROUND
         ));
  // Per-bank B with the fallback term of a bank that accrues fewer than
  // P + Q times within B, which this test is to reach
  bound = wait_bound(
      FALLBACK_AGE,
      timing_now[T_RP] + timing_now[T_RFCPB],
      FALLBACK_POSTPONE + FALLBACK_PULLIN,
      timing_now[T_RPAB] + timing_now[T_RFCAB]
  );
  if (bound / ((timing_now[T_REFI] + 1) / 2) + 1 >= FALLBACK_POSTPONE + FALLBACK_PULLIN)
    fail($sformatf("%s: B of %0d cycles is outside the range of its fallback term", name, bound));
  $display("%s: B is %0d cycles", name, bound);

  t = new_table(0, 34'h0010_0000, rows, dim, stride, ecc);
  load_table(t, every_row);
  program_table(t);
  enable_engine();
  bound_pieces.delete();
  bound_open.delete();
  bound_log_on = 1'b1;
  clear_power_events();
  power_log_on = 1'b1;
  for (int i = 0; i < job_count; i++) specs.push_back(new_spec(0, 64, 48, 64, i[0]));
  run_jobs(specs);
  wait_jobs(1_000_000);
  wait_cycles(64);
  bound_log_on = 1'b0;
  power_log_on = 1'b0;

  // Reads that wait past the age cap across a fallback REFAB
  reached      = 0;
  at_floor     = 0;
  refabs       = 0;
  over         = 0;
  worst        = 0;
  longest      = 0;
  foreach (bound_pieces[p]) begin
    longint unsigned elapsed;
    if (bound_pieces[p].bursts == int'(t.bursts)) longest++;
    if (bound_pieces[p].issued == 0) begin
      fail($sformatf(
           "%s: piece accepted in cycle %0d has no RD at the PHY", name, bound_pieces[p].accepted));
      continue;
    end
    elapsed = bound_pieces[p].issued - bound_pieces[p].accepted;
    if (elapsed > worst) worst = elapsed;
  end
  for (int i = 0; i < power_events[0].size(); i++) begin
    power_event_t e;
    e = power_events[0][i];
    if (e.cmd != CMD_REFAB) continue;
    refabs++;
    foreach (bound_pieces[p]) begin
      longint unsigned elapsed;
      if (bound_pieces[p].issued == 0 || bound_pieces[p].accepted + FALLBACK_AGE > e.cycle ||
          bound_pieces[p].issued <= e.cycle)
        continue;
      if (e.debt[bound_pieces[p].bank] < 2 - int'(FALLBACK_PULLIN)) begin
        at_floor++;
        continue;
      end
      reached++;
      elapsed = bound_pieces[p].issued - bound_pieces[p].accepted;
      if (elapsed > bound + 1) begin
        over++;
        if (over <= 4)
          fail($sformatf(
               "%s: read to bank %0d accepted in cycle %0d, past the age cap at the REFAB in cycle %0d, issued after %0d cycles, B is %0d",
               name,
               bound_pieces[p].bank,
               bound_pieces[p].accepted,
               e.cycle,
               elapsed - 1,
               bound
               ));
      end
    end
  end
  $display(
      "%s: %0d pieces, %0d of %0d bursts, %0d fallback REFAB, %0d reads past the age cap across one, %0d more with the bank near the floor, longest wait %0d cycles",
      name, bound_pieces.size(), longest, t.bursts, refabs, reached, at_floor, worst - 1);
  if (longest != bound_pieces.size())
    fail($sformatf(
         "%s: %0d of %0d pieces carry the record's %0d bursts",
         name,
         longest,
         bound_pieces.size(),
         t.bursts
         ));
  if (refabs < int'(FALLBACK_REFABS))
    fail($sformatf(
         "%s: %0d fallback REFAB, %0d needed, so the case was not reached",
         name,
         refabs,
         FALLBACK_REFABS
         ));
  if (reached == 0)
    fail($sformatf(
         "%s: no read was past the age cap at a fallback REFAB, so the case was not reached", name
         ));
  if (worst > bound + 1)
    fail($sformatf("%s: a read waited %0d cycles, B is %0d", name, worst - 1, bound));
  compare_refresh_counters();
endtask

// ==========================================================================
// Forced refresh in round-robin mode
// ==========================================================================
// Channel 0's ledger is kept here from the rules of the refresh section.
// Bank k accrues k * tREFI / NUM_BANKS into every tREFI counted from the
// last MRW of the init sequence, so bank 0 first accrues at that MRW. A
// REFPB pays its bank and a REFAB every bank, and the owed count stays
// between minus the pull-in limit and the postpone limit. A bank at the
// postpone limit is forced. The MRW and every refresh are taken at the PHY,
// a cycle after their grants, so the ledger runs one cycle behind the
// engine's.
//
// A state with more banks forced than the fallback threshold counts once it
// has held for LEDGER_SETTLE cycles, because an accrual can fall in either
// of the two device clocks of an engine cycle. A REFPB up to
// LEDGER_EARLY_TCK ahead of its bank's accrual is taken as paying it, for
// the same reason.
localparam int unsigned LEDGER_SETTLE = 2;
localparam int unsigned LEDGER_EARLY_TCK = 4;

typedef struct {
  longint unsigned cycle;
  cmd_e            cmd;
  int              bank;
  int              forced;
  int              owed[MAX_BANKS];
} ledger_event_t;

bit              ledger_on;
bit              ledger_armed;
int unsigned     ledger_postpone;
int unsigned     ledger_pullin;
int unsigned     ledger_threshold;
int              ledger_owed          [MAX_BANKS];
int              ledger_most_owed     [MAX_BANKS];
longint          ledger_next          [MAX_BANKS];
int unsigned     ledger_run;
int unsigned     ledger_pair_run;
int unsigned     ledger_states;
int unsigned     ledger_pair_states;
int              ledger_most;
longint unsigned ledger_forced_cycles;
longint unsigned ledger_refpb;
ledger_event_t   ledger_events        [        $];

function automatic void ledger_clear(int unsigned postpone, int unsigned pullin,
                                     int unsigned threshold);
  ledger_armed         = 1'b0;
  ledger_postpone      = postpone;
  ledger_pullin        = pullin;
  ledger_threshold     = threshold;
  ledger_run           = 0;
  ledger_pair_run      = 0;
  ledger_states        = 0;
  ledger_pair_states   = 0;
  ledger_most          = 0;
  ledger_forced_cycles = 0;
  ledger_refpb         = 0;
  ledger_events.delete();
  foreach (ledger_most_owed[b]) ledger_most_owed[b] = 0;
endfunction

function automatic int ledger_forced();
  int count;
  count = 0;
  for (int b = 0; b < NUM_BANKS; b++) if (ledger_owed[b] >= int'(ledger_postpone)) count++;
  return count;
endfunction

function automatic void ledger_raise(int bank);
  if (ledger_owed[bank] < int'(ledger_postpone)) ledger_owed[bank]++;
  if (ledger_owed[bank] > ledger_most_owed[bank]) ledger_most_owed[bank] = ledger_owed[bank];
  ledger_next[bank] += longint'(timing_now[T_REFI]);
endfunction

function automatic void ledger_pay(int bank);
  if (ledger_owed[bank] > -int'(ledger_pullin)) ledger_owed[bank]--;
endfunction

function automatic void ledger_log(cmd_e code, int bank, int early);
  ledger_event_t e;
  e.cycle  = cycle;
  e.cmd    = code;
  e.bank   = bank;
  e.forced = (early != 0) ? -1 : ledger_forced();
  for (int b = 0; b < MAX_BANKS; b++) e.owed[b] = (b < NUM_BANKS) ? ledger_owed[b] : 0;
  ledger_events.push_back(e);
endfunction

// One command at the PHY, at device clock now
function automatic void ledger_command(phy_cmd_t command, longint now);
  int bank;
  bank = int'(command.bg) * (NUM_BANKS / 4) + int'(command.ba) % (NUM_BANKS / 4);
  if (command.cmd == CMD_MRW) begin
    ledger_armed = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      ledger_owed[b] = 0;
      ledger_next[b] = now + longint'(b) * longint'(timing_now[T_REFI]) / NUM_BANKS;
    end
    return;
  end
  if (!ledger_armed) return;
  case (command.cmd)
    CMD_REFPB: begin
      if (ledger_owed[bank] <= 0 && ledger_next[bank] <= now + longint'(LEDGER_EARLY_TCK))
        ledger_raise(bank);
      if (ledger_owed[bank] <= 0) ledger_log(CMD_REFPB, bank, 1);
      ledger_pay(bank);
      ledger_refpb++;
    end
    CMD_REFAB: begin
      ledger_log(CMD_REFAB, -1, 0);
      for (int b = 0; b < NUM_BANKS; b++) ledger_pay(b);
    end
    CMD_PREAB, CMD_SRE, CMD_SRX: ledger_log(command.cmd, -1, 0);
    default: ;
  endcase
endfunction

always @(negedge clk) begin
  if (!rst_n) begin
    ledger_armed = 1'b0;
  end else if (ledger_on) begin
    int forced;
    for (int slot = 0; slot < 2; slot++) begin
      longint now;
      now = 2 * longint'(g_chan[0].u_ddr.cycle) + slot;
      if (ledger_armed) begin
        for (int b = 0; b < NUM_BANKS; b++) while (ledger_next[b] <= now) ledger_raise(b);
      end
      if (device_cmd_valid[0][slot]) ledger_command(phy_cmd[0][slot], now);
    end

    // Forced states that hold
    forced          = ledger_armed ? ledger_forced() : 0;
    ledger_run      = (forced > int'(ledger_threshold)) ? ledger_run + 1 : 0;
    ledger_pair_run = (forced > 1) ? ledger_pair_run + 1 : 0;
    if (ledger_run == LEDGER_SETTLE) ledger_states++;
    if (ledger_pair_run == LEDGER_SETTLE) ledger_pair_states++;
    if (ledger_run >= LEDGER_SETTLE) begin
      ledger_forced_cycles++;
      if (forced > ledger_most) ledger_most = forced;
    end
  end
end

function automatic string ledger_text(ledger_event_t e);
  string text;
  text = "";
  for (int b = 0; b < NUM_BANKS; b++) text = {text, $sformatf(" %0d", e.owed[b])};
  return text;
endfunction

// ==========================================================================
// Reads under a postpone limit of one
// ==========================================================================
// With a postpone limit of 1 every accrual forces its bank at once, so with
// a fallback threshold of 0 every accrual is a state with more banks forced
// than the threshold. Round-robin mode must still pay each by REFPB, with no
// REFAB or PREAB. No self-refresh is requested and REF_IDLE is 0, so neither
// the exit refresh nor the refreshes ahead of self-refresh can occur. Reads
// of random rows keep banks open when they accrue, which holds the forced
// state until the bank is closed. The shorter tREFI and the 9-burst records
// of the second round-robin phase can bring the next bank's accrual ahead
// of the REFPB of the last, so two banks are forced at once, which is
// counted apart. The per-bank phase runs the first stimulus and must fall
// back to PREAB and REFAB. Its pull-in limit of 5 keeps it within the
// supported per-bank range.
localparam int unsigned LEDGER_POSTPONE = 1;
localparam int unsigned LEDGER_PULLIN = 5;
localparam int unsigned LEDGER_THRESHOLD = 0;
localparam int unsigned LEDGER_ROWS = 1 << 20;
localparam int unsigned LEDGER_BAGS = 8;
localparam int unsigned LEDGER_BAG_ROWS = 64;
localparam int unsigned LEDGER_AHEAD = 2;
localparam int unsigned LEDGER_INTERVALS = 4;
localparam int unsigned LEDGER_SHORT_REFI = 1568;

task automatic ledger_phase(ref_mode_e mode, int unsigned refi, int unsigned dim);
  string            name;
  table_info        t;
  logic      [31:0] forced_count;
  logic      [31:0] engine_most;
  int               refab;
  int               preab;
  int               early;
  int               reported;
  int               lag_errors;
  name = $sformatf("forced refresh, %s, tREFI %0d tCK, D %0d", mode.name(), refi, dim);
  timing_set.delete();
  if (refi != timing_reset[T_REFI]) timing_set[T_REFI] = refi;
  ledger_clear(LEDGER_POSTPONE, LEDGER_PULLIN, LEDGER_THRESHOLD);
  ledger_on = 1'b1;
  start_phase(ref_ctrl_value(1'b1, mode, LEDGER_POSTPONE, LEDGER_PULLIN, LEDGER_THRESHOLD));
  if (!ledger_armed)
    fail($sformatf("%s: no MRW seen at the PHY, so the ledger never started", name));

  // Reads over a whole number of intervals
  t = new_table(0, 0, LEDGER_ROWS, dim);
  start_jobs_ahead(t, ROWS_NOT_UPDATED, LEDGER_BAGS, LEDGER_BAG_ROWS, LEDGER_AHEAD);
  wait_cycles(LEDGER_INTERVALS * refi / 2);
  jobs_posting = 1'b0;
  wait_cycles(64);
  wait_jobs(1_000_000);
  wait_cycles(refi / 2);
  ledger_on = 1'b0;

  // Forced states of the ledger
  chan_read(0, CNT_FORCED, forced_count);
  $display(
      "%s: %0d REFPB, %0d states with more than %0d banks forced, %0d with two or more, %0d forced at most, %0d cycles in all, %0d forced refreshes counted by the engine",
      name, ledger_refpb, ledger_states, LEDGER_THRESHOLD, ledger_pair_states, ledger_most,
      ledger_forced_cycles, forced_count);
  if (ledger_states == 0)
    fail($sformatf(
         "%s: no state with more than %0d banks forced, so the case was not reached",
         name,
         LEDGER_THRESHOLD
         ));

  // Largest owed count of every bank against the engine's
  for (int b = 0; b < NUM_BANKS; b++) begin
    chan_read(0, CNT_MAX_LAG + 4 * b, engine_most);
    if (int'(engine_most) != ledger_most_owed[b])
      fail($sformatf(
           "%s: bank %0d owed %0d at most by the engine's count, %0d by the ledger",
           name,
           b,
           engine_most,
           ledger_most_owed[b]
           ));
  end

  // Commands other than REFPB, and REFPBs ahead of their accrual
  refab    = 0;
  preab    = 0;
  early    = 0;
  reported = 0;
  foreach (ledger_events[i]) begin
    ledger_event_t e;
    bit            wrong;
    string         command;
    string         what;
    e = ledger_events[i];
    case (e.cmd)
      CMD_REFAB: refab++;
      CMD_PREAB: preab++;
      CMD_REFPB: early++;
      default:   ;
    endcase
    command = e.cmd.name();
    command = command.substr(4, command.len() - 1);
    wrong   = 1'b1;
    if (e.cmd inside {CMD_SRE, CMD_SRX})
      what = $sformatf("%s with no self-refresh request", command);
    else if (mode == REF_ROUND && e.cmd == CMD_REFPB)
      what = $sformatf("REFPB to bank %0d, which owed nothing, in round-robin mode", e.bank);
    else if (mode == REF_ROUND)
      what = $sformatf("%s in round-robin mode with %0d forced in the ledger", command, e.forced);
    else if (e.cmd == CMD_REFAB && e.forced <= int'(LEDGER_THRESHOLD))
      what = $sformatf("fallback REFAB with %0d forced in the ledger", e.forced);
    else wrong = 1'b0;
    if (wrong && ++reported <= 4)
      fail($sformatf("%s: cycle %0d, %s, owed per bank:%s", name, e.cycle, what, ledger_text(e)));
  end
  $display("%s: %0d REFAB, %0d PREAB, %0d REFPB ahead of their accrual", name, refab, preab, early);
  if (reported > 4) fail($sformatf("%s: %0d wrong refresh commands in all", name, reported));
  if (mode == REF_PER_BANK && refab == 0)
    fail($sformatf("%s: no fallback REFAB, so the stimulus did not reach the condition", name));

  // Deadlines at the device
  lag_errors = g_chan[0].u_ddr.rule_errors[evn_ddr_pkg::RULE_REFRESH_LAG];
  if (lag_errors != 0)
    fail($sformatf("%s: the device flagged %0d missed refresh deadlines", name, lag_errors));
  review_device_peaks(name);
  compare_refresh_counters();
endtask

task automatic test_forced_round_robin();
  ledger_phase(REF_ROUND, timing_reset[T_REFI], 128);
  ledger_phase(REF_ROUND, LEDGER_SHORT_REFI, 512);
endtask

task automatic test_forced_per_bank();
  ledger_phase(REF_PER_BANK, timing_reset[T_REFI], 128);
endtask
