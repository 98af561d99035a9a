// ============================================================================
// tb_tests_exit.sv : self-refresh exit refresh and idle entry tests
// ============================================================================

// ==========================================================================
// Commands that follow each SRX
// ==========================================================================
typedef struct {
  longint unsigned srx_cycle;
  longint          srx_tck;
  cmd_e            next_cmd;
  longint unsigned next_cycle;
  longint          next_tck;
  bit              next_seen;
  longint unsigned act_cycle;
  longint          act_tck;
  int              debt_srx[MAX_BANKS];
  int unsigned     reads_queued;
  int unsigned     writes_queued;
} exit_t;

bit    exit_log_on;
exit_t exit_log   [NUM_CHANNELS] [$];

always @(posedge clk) begin
  if (!rst_n) exit_log_on = 1'b0;
end

for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_exit_probe
  always @(negedge clk) begin
    if (rst_n && exit_log_on) begin
      for (int slot = 0; slot < 2; slot++) begin
        if (device_cmd_valid[c][slot] && phy_cmd[c][slot].cmd != CMD_NOP) begin
          phy_cmd_t command;
          longint   now;
          int       last;
          command = phy_cmd[c][slot];
          now     = 2 * longint'(g_chan[c].u_ddr.cycle) + slot;
          last    = exit_log[c].size() - 1;
          if (last >= 0 && !exit_log[c][last].next_seen) begin
            exit_log[c][last].next_seen  = 1'b1;
            exit_log[c][last].next_cmd   = command.cmd;
            exit_log[c][last].next_cycle = cycle;
            exit_log[c][last].next_tck   = now;
          end
          if (last >= 0 && command.cmd == CMD_ACT && exit_log[c][last].act_cycle == 0) begin
            exit_log[c][last].act_cycle = cycle;
            exit_log[c][last].act_tck   = now;
          end
          if (command.cmd == CMD_SRX) begin
            exit_t e;
            e.srx_cycle     = cycle;
            e.srx_tck       = now;
            e.next_seen     = 1'b0;
            e.next_cmd      = CMD_NOP;
            e.next_cycle    = 0;
            e.next_tck      = 0;
            e.act_cycle     = 0;
            e.act_tck       = 0;
            e.reads_queued  = rule_rq_count[c];
            e.writes_queued = rule_wq_count[c];
            for (int b = 0; b < MAX_BANKS; b++)
            e.debt_srx[b] = (b < NUM_BANKS) ? g_chan[c].u_ddr.debt[b] : 0;
            exit_log[c].push_back(e);
          end
        end
      end
    end
  end
end

function automatic void exit_log_start();
  foreach (exit_log[c]) exit_log[c].delete();
  exit_log_on = 1'b1;
endfunction

// Every exit so far against the exit refresh rules: the first command after
// SRX is REFAB, in the earliest engine cycle that holds a slot tXSR after
// the SRX, and no ACT comes before it. Returns the exits that met queued
// reads.
function automatic int check_exits(string name, int unsigned channel);
  int with_reads;
  with_reads = 0;
  for (int i = 0; i < exit_log[channel].size(); i++) begin
    exit_t  e;
    longint earliest;
    int     high;
    e        = exit_log[channel][i];
    earliest = e.srx_tck + longint'(timing_now[T_XSR]);
    high     = e.debt_srx[0];
    for (int b = 1; b < NUM_BANKS; b++) if (e.debt_srx[b] > high) high = e.debt_srx[b];
    if (!e.next_seen) begin
      fail($sformatf(
           "%s: channel %0d SRX in cycle %0d is followed by no command", name, channel, e.srx_cycle
           ));
      continue;
    end
    $display(
        "%s: channel %0d SRX in cycle %0d with %0d reads and %0d writes queued, device owing at most %0d, then %s %0d tCK later, first ACT %0d tCK after the SRX",
        name, channel, e.srx_cycle, e.reads_queued, e.writes_queued, high, e.next_cmd.name(),
        e.next_tck - e.srx_tck, (e.act_cycle != 0) ? e.act_tck - e.srx_tck : -1);
    if (e.reads_queued > 0) with_reads++;
    if (e.next_cmd != CMD_REFAB) begin
      fail($sformatf(
           "%s: channel %0d SRX in cycle %0d is followed by %s in cycle %0d, not by the exit REFAB",
           name,
           channel,
           e.srx_cycle,
           e.next_cmd.name(),
           e.next_cycle
           ));
    end else if ((e.next_tck >> 1) != (earliest >> 1)) begin
      fail($sformatf(
           "%s: channel %0d exit REFAB at tCK %0d, %0d after the SRX, the first cycle with a legal slot holds tCK %0d",
           name,
           channel,
           e.next_tck,
           e.next_tck - e.srx_tck,
           earliest
           ));
    end
  end
  return with_reads;
endfunction

// ==========================================================================
// Self-refresh exit with work waiting
// ==========================================================================
// Work reaches every channel in self-refresh, by request and then by idle
// entry, and must wait for the exit refresh. The jobs are checked against
// the model as every job is.
localparam int unsigned EXIT_WAIT = 20_000;
localparam int unsigned EXIT_ROWS = 256;
localparam int unsigned EXIT_STAY = 600;
localparam int unsigned EXIT_SR_IDLE = 500;
localparam int unsigned EXIT_POSTPONE = 8;
localparam int unsigned EXIT_PULLIN = 2;

task automatic wait_work_everywhere(string name);
  longint unsigned start;
  bit              all;
  start = cycle;
  do begin
    wait_cycles(8);
    all = 1'b1;
    foreach (gap_first_work[c]) if (gap_first_work[c] == 0) all = 1'b0;
  end while (!all && cycle - start < EXIT_WAIT);
  if (!all) fail($sformatf("%s: some channel got no work in self-refresh", name));
endtask

task automatic srx_job_phase(ref_mode_e mode);
  string                  name;
  logic            [31:0] ref_value;
  longint unsigned        from;
  longint unsigned        to;
  longint unsigned        mark;
  bit                     seen;
  name      = $sformatf("self-refresh exit with a job waiting, %s", mode.name());
  ref_value = ref_ctrl_value(1'b1, mode, EXIT_POSTPONE, EXIT_PULLIN, 4);
  timing_set.delete();
  start_phase(ref_value);
  power_log(1'b1);
  exit_log_start();
  add_table(0, 34'h0010_0000, EXIT_ROWS, 128);
  enable_engine();
  run_jobs('{new_spec(0, 8, 8, 32, 1'b1)});
  wait_jobs();

  // By request, with a job posted inside the stay
  set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
  wait_every_channel(CMD_SRE, from, EXIT_WAIT, seen);
  if (!seen) fail($sformatf("%s: self-refresh not entered on every channel", name));
  gap_mark_work();
  run_jobs('{new_spec(0, 24, 16, 48, 1'b1)});
  wait_work_everywhere(name);
  wait_cycles(EXIT_STAY);
  set_ref_ctrl(ref_value, from, to);
  wait_every_channel(CMD_SRX, from, EXIT_WAIT, seen);
  if (!seen) fail($sformatf("%s: self-refresh not left on every channel", name));
  wait_jobs();

  // By idle time, left on new work
  reg_write(REG_REF_IDLE, 32'(EXIT_SR_IDLE) << 16);
  mark = cycle;
  wait_every_channel(CMD_SRE, mark, EXIT_WAIT, seen);
  if (!seen) fail($sformatf("%s: self-refresh not entered on idle on every channel", name));
  wait_cycles(EXIT_STAY);
  gap_mark_work();
  mark = cycle;
  run_jobs('{new_spec(0, 24, 16, 48, 1'b1)});
  wait_every_channel(CMD_SRX, mark, EXIT_WAIT, seen);
  if (!seen) fail($sformatf("%s: self-refresh not left for the new job on every channel", name));
  wait_jobs();
  reg_write(REG_REF_IDLE, 0);
  wait_cycles(400);

  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (exit_log[c].size() < 2)
      fail($sformatf("%s: channel %0d left self-refresh %0d times", name, c, exit_log[c].size()));
    if (check_exits(name, c) == 0)
      fail($sformatf("%s: channel %0d had no read queued at any SRX", name, c));
  end
  exit_log_on  = 1'b0;
  power_log_on = 1'b0;
  compare_refresh_counters();
endtask

task automatic test_srx_job();
  srx_job_phase(REF_PER_BANK);
  srx_job_phase(REF_ALL_BANK);
  srx_job_phase(REF_ROUND);
endtask

// ==========================================================================
// Self-refresh exit with banks at the postpone limit minus one
// ==========================================================================
// A bank that enters owing the limit minus two owes the limit minus one
// from the SRX. With pull-in 0 every bank enters owing at least 0, so every
// bank owes at least one after the exit, and at a postpone limit of 2 that is
// the limit minus one. A per-bank accrual inside tXSR brings its bank one
// higher. The largest-owed counters, cleared inside the stay, must show the
// exit debt of every bank and nothing above the limit. The last phase, in
// per-bank mode with a limit of 4, requests self-refresh under reads once
// the device owes the limit minus one, so some banks enter owing the limit
// minus two. Limits that leave too little room for the entry rule are
// checked for a refused request instead.
localparam int unsigned LIMIT_STAY = 2000;
localparam int unsigned LIMIT_REFUSE_INTERVALS = 4;

function automatic bit sr_request_served(ref_mode_e mode, int unsigned postpone,
                                         int unsigned pullin);
  return postpone + pullin >= ((mode == REF_ALL_BANK) ? 2 : 3);
endfunction

task automatic srx_limit_phase(ref_mode_e mode, int unsigned postpone, bit loaded,
                               int unsigned pullin = 0);
  string                  name;
  logic            [31:0] ref_value;
  logic            [31:0] owed      [NUM_CHANNELS] [MAX_BANKS];
  logic            [31:0] forced    [NUM_CHANNELS];
  longint unsigned        refab_base[NUM_CHANNELS];
  longint unsigned        refpb_base[NUM_CHANNELS];
  longint unsigned        from;
  longint unsigned        to;
  bit                     seen;
  bit                     ready;
  name = $sformatf(
      "self-refresh exit at the limit minus one, %s, postpone %0d, pull-in %0d%s",
      mode.name(),
      postpone,
      pullin,
      loaded ? ", under reads" : ""
  );
  ref_value = ref_ctrl_value(1'b1, mode, postpone, pullin, 4);
  timing_set.delete();
  if (loaded) timing_set[T_REFI] = SR_REFI;
  start_phase(ref_value);
  power_log(1'b1);
  exit_log_start();
  add_table(0, 34'h0010_0000, EXIT_ROWS, 128);
  enable_engine();
  if (loaded) begin
    sr_traffic();
    wait_device_debt(int'(postpone) - 1, SR_WAIT, ready);
    if (!ready)
      fail($sformatf("%s: the device debt never reached %0d on every channel", name, postpone - 1));
  end else begin
    run_jobs('{new_spec(0, 8, 8, 32, 1'b1)});
    wait_jobs();
  end

  if (!sr_request_served(mode, postpone, pullin)) begin
    sr_refused(name, ref_value, postpone);
    return;
  end

  // In, with the counters cleared inside the stay and a job posted
  set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
  wait_every_channel(CMD_SRE, from, SR_WAIT, seen);
  if (!seen) fail($sformatf("%s: self-refresh not entered on every channel", name));
  for (int c = 0; c < NUM_CHANNELS; c++) void'(check_sr_entry(c, postpone, mode, to, name));
  wait_cycles(16);
  foreach (refab_base[c]) begin
    refab_base[c] = ddr_refab[c];
    refpb_base[c] = ddr_refpb[c];
  end
  reg_write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_CLEAR));
  run_jobs('{new_spec(0, 16, 16, 48, 1'b1)});
  wait_cycles(LIMIT_STAY);

  // Out, and the largest owed count of every bank once the exit refresh ran
  set_ref_ctrl(ref_value, from, to);
  wait_every_channel(CMD_REFAB, from, EXIT_WAIT, seen);
  if (!seen) fail($sformatf("%s: no REFAB after the exit on every channel", name));
  wait_cycles(8);
  max_read_owed(owed);
  gap_read_counters(CNT_FORCED, forced);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int    at_limit_less_one;
    string text;
    at_limit_less_one = 0;
    text              = "";
    for (int b = 0; b < NUM_BANKS; b++) begin
      text = {text, $sformatf(" %0d", owed[c][b])};
      if (owed[c][b] >= postpone - 1) at_limit_less_one++;
      if (owed[c][b] > postpone)
        fail($sformatf(
             "%s: channel %0d bank %0d largest owed %0d after the exit, above the limit",
             name,
             c,
             b,
             owed[c][b]
             ));
      if (owed[c][b] < 1)
        fail($sformatf(
             "%s: channel %0d bank %0d largest owed %0d after the exit, so the exit debt was not booked",
             name,
             c,
             b,
             owed[c][b]
             ));
      if (!loaded && postpone == 2 && owed[c][b] < postpone - 1)
        fail($sformatf(
             "%s: channel %0d bank %0d largest owed %0d after the exit, below the limit minus one",
             name,
             c,
             b,
             owed[c][b]
             ));
    end
    $display("%s: channel %0d largest owed per bank since the stay:%s, %0d forced", name, c, text,
             forced[c]);
    if (at_limit_less_one == 0)
      fail($sformatf("%s: channel %0d left with no bank at the limit minus one", name, c));
  end
  wait_jobs(1_000_000);
  wait_cycles(200);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    void'(check_exits(name, c));
    if (mode != REF_ALL_BANK) check_one_exit_refab(name, c);
  end
  review_device_peaks(name);
  exit_log_on  = 1'b0;
  power_log_on = 1'b0;
  compare_refresh_since(refab_base, refpb_base);
endtask

// In per-bank modes the exit debt is paid by the exit REFAB alone, so the
// refreshes after each SRX are one REFAB and then REFPBs.
function automatic void check_one_exit_refab(string name, int unsigned channel);
  for (int i = 0; i < exit_log[channel].size(); i++) begin
    int index;
    int refab;
    index = find_event(channel, CMD_SRX, exit_log[channel][i].srx_cycle);
    refab = 0;
    if (index < 0) continue;
    for (int k = index + 1; k < power_events[channel].size(); k++) begin
      if (power_events[channel][k].cmd == CMD_REFPB || power_events[channel][k].cmd == CMD_SRE)
        break;
      if (power_events[channel][k].cmd == CMD_REFAB) refab++;
    end
    if (refab != 1)
      fail($sformatf(
           "%s: channel %0d SRX in cycle %0d is followed by %0d REFAB before its first REFPB, one expected",
           name,
           channel,
           exit_log[channel][i].srx_cycle,
           refab
           ));
  end
endfunction

// A request that the entry rule cannot serve. It is held for several
// intervals with a job posted, and the channel must go on as without it:
// no power command at the PHY, the job completes, refresh keeps every bank
// within the postpone limit, and the status, error and refresh counters
// agree with the device. The counters run from the reset of the phase.
task automatic sr_refused(string name, logic [31:0] ref_value, int unsigned postpone);
  logic            [31:0] owed        [NUM_CHANNELS] [MAX_BANKS];
  logic            [31:0] forced      [NUM_CHANNELS];
  logic            [31:0] status;
  longint unsigned        refab_base  [NUM_CHANNELS];
  longint unsigned        refpb_base  [NUM_CHANNELS];
  longint unsigned        from;
  longint unsigned        to;
  int unsigned            jobs_before;
  foreach (refab_base[c]) begin
    refab_base[c] = ddr_refab[c];
    refpb_base[c] = ddr_refpb[c];
  end
  set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
  jobs_before = jobs_checked;
  run_jobs('{new_spec(0, 16, 16, 48, 1'b1)});
  wait_cycles(LIMIT_REFUSE_INTERVALS * timing_now[T_REFI] / 2);

  if (jobs_checked == jobs_before)
    fail($sformatf("%s: the job posted with the request pending did not complete", name));
  reg_read(REG_STATUS, status);
  if (!status[STATUS_INIT_DONE]) fail($sformatf("%s: STATUS.INIT_DONE clear", name));
  if (status[STATUS_HALTED]) fail($sformatf("%s: STATUS.HALTED set", name));
  reg_expect(REG_ERROR, 0);
  max_read_owed(owed);
  gap_read_counters(CNT_FORCED, forced);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    string text;
    text = "";
    for (int i = 0; i < power_events[c].size(); i++) begin
      if (power_events[c][i].cycle >= from &&
          power_events[c][i].cmd inside {CMD_SRE, CMD_SRX, CMD_PDE, CMD_PDX})
        fail($sformatf(
             "%s: channel %0d issued %s in cycle %0d, %0d cycles after a request the entry rule refuses",
             name,
             c,
             power_events[c][i].cmd.name(),
             power_events[c][i].cycle,
             power_events[c][i].cycle - to
             ));
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      text = {text, $sformatf(" %0d", owed[c][b])};
      if (owed[c][b] > postpone)
        fail($sformatf(
             "%s: channel %0d bank %0d largest owed %0d with the request refused, above the limit",
             name,
             c,
             b,
             owed[c][b]
             ));
    end
    if (ddr_refpb[c] == refpb_base[c] && ddr_refab[c] == refab_base[c])
      fail($sformatf("%s: channel %0d issued no refresh with the request refused", name, c));
    $display(
        "%s: request refused on channel %0d, %0d REFPB and %0d REFAB in %0d intervals, %0d forced, largest owed per bank:%s",
        name, c, ddr_refpb[c] - refpb_base[c], ddr_refab[c] - refab_base[c],
        LIMIT_REFUSE_INTERVALS, forced[c], text);
  end
  compare_refresh_counters();

  // Withdrawn, with nothing to leave
  set_ref_ctrl(ref_value, from, to);
  wait_jobs(1_000_000);
  wait_cycles(timing_now[T_REFI] / 2);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (count_events(c, CMD_SRX, 0) != 0 || count_events(c, CMD_SRE, 0) != 0)
      fail($sformatf("%s: channel %0d entered or left self-refresh", name, c));
  end
  review_device_peaks(name);
  exit_log_on  = 1'b0;
  power_log_on = 1'b0;
endtask

// The engine's REFab and REFpb counters against the device's counts since
// a CTRL.CLEAR written while no refresh could be issued
task automatic compare_refresh_since(longint unsigned refab_base[NUM_CHANNELS],
                                     longint unsigned refpb_base[NUM_CHANNELS]);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    bit compared;
    compared = 1'b0;
    for (int attempt = 0; attempt < 8 && !compared; attempt++) begin
      longint unsigned        refab;
      longint unsigned        refpb;
      logic            [31:0] engine_refab;
      logic            [31:0] engine_refpb;
      refab = ddr_refab[c] - refab_base[c];
      refpb = ddr_refpb[c] - refpb_base[c];
      chan_read(c, CNT_REFAB, engine_refab);
      chan_read(c, CNT_REFPB, engine_refpb);
      wait_cycles(2);
      if (ddr_refab[c] - refab_base[c] != refab || ddr_refpb[c] - refpb_base[c] != refpb) continue;
      compared = 1'b1;
      if (engine_refab != 32'(refab) || engine_refpb != 32'(refpb)) begin
        fail($sformatf(
             "channel %0d counts %0d REFAB and %0d REFPB since the clear, the device saw %0d and %0d",
             c,
             engine_refab,
             engine_refpb,
             refab,
             refpb
             ));
      end
    end
    if (!compared) fail($sformatf("channel %0d refresh counters never read in a quiet spell", c));
  end
endtask

task automatic test_srx_limit();
  srx_limit_phase(REF_PER_BANK, 2, 1'b0);
  srx_limit_phase(REF_ALL_BANK, 2, 1'b0);
  srx_limit_phase(REF_ROUND, 2, 1'b0);
  srx_limit_phase(REF_PER_BANK, 3, 1'b0);
  srx_limit_phase(REF_ROUND, 3, 1'b0);
  srx_limit_phase(REF_PER_BANK, 4, 1'b1);
endtask

// ==========================================================================
// Idle self-refresh entry with refreshes owed
// ==========================================================================
// Reads without refresh room leave the device owing, and a short
// self-refresh idle time after the last job lets the channel enter before
// its idle refreshes pay every bank back. Pull-in is above zero, so idle
// banks would otherwise be refreshed ahead.
localparam int unsigned IDLE_OWED_POSTPONE = 8;
localparam int unsigned IDLE_OWED_PULLIN = 2;
localparam int unsigned IDLE_OWED_TIME = 64;
localparam int unsigned IDLE_OWED_HIGH = 3;

task automatic sr_idle_owed_phase(ref_mode_e mode);
  string                  name;
  logic            [31:0] ref_value;
  longint unsigned        mark;
  longint unsigned        sre_cycle [NUM_CHANNELS];
  bit                     owed;
  bit                     seen;
  int                     reached;
  name      = $sformatf("idle self-refresh with refreshes owed, %s", mode.name());
  ref_value = ref_ctrl_value(1'b1, mode, IDLE_OWED_POSTPONE, IDLE_OWED_PULLIN, 4);
  timing_set.delete();
  timing_set[T_REFI] = SR_REFI;
  start_phase(ref_value);
  power_log(1'b1);
  add_table(0, 34'h0010_0000, EXIT_ROWS, 128);
  enable_engine();
  sr_traffic();
  wait_device_debt(int'(IDLE_OWED_HIGH), SR_WAIT, owed);
  if (!owed)
    fail($sformatf(
         "%s: the device never owed %0d on every channel under reads", name, IDLE_OWED_HIGH));

  // Idle time set as the last job ends
  while (jobs.size() - jobs_checked > 1) wait_cycles(16);
  reg_write(REG_REF_IDLE, 32'(IDLE_OWED_TIME) << 16);
  gap_mark_work();
  mark = cycle;
  wait_jobs(1_000_000);
  wait_every_channel(CMD_SRE, mark, SR_WAIT, seen);
  if (!seen) fail($sformatf("%s: self-refresh not entered on idle on every channel", name));
  wait_cycles(SR_IDLE_LATE);
  reached = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int           index;
    int           ceiling;
    power_event_t e;
    sre_cycle[c] = 0;
    index = find_event(c, CMD_SRE, mark);
    if (index < 0) continue;
    e            = power_events[c][index];
    sre_cycle[c] = e.cycle;
    $display("%s: channel %0d SRE in cycle %0d, %0d cycles after its last work, debts%s", name, c,
             e.cycle, e.cycle - e.last_work, debt_text(e));
    check_idle_time(name, c, "SRE", e.cycle, e.last_work, IDLE_OWED_TIME);
    if (debt_high(e) > 0) reached++;
    ceiling = int'(IDLE_OWED_POSTPONE) - 2 + ((mode != REF_ALL_BANK || e.boundary_near) ? 1 : 0);
    check_entry_debt(name, c, "SRE", debt_high(e), ceiling);
  end
  if (reached == 0)
    fail($sformatf("%s: no channel entered owing a refresh, so the case was not reached", name));

  // New work wakes every channel, and the exit refresh comes first
  exit_log_start();
  gap_mark_work();
  run_jobs('{new_spec(0, 12, 8, 32, 1'b1)});
  wait_jobs();
  reg_write(REG_REF_IDLE, 0);
  sr_idle_wake(name, sre_cycle);
  for (int c = 0; c < NUM_CHANNELS; c++) void'(check_exits(name, c));
  exit_log_on  = 1'b0;
  power_log_on = 1'b0;
  compare_refresh_counters();
endtask

function automatic string debt_text(power_event_t e);
  string text;
  text = "";
  for (int b = 0; b < NUM_BANKS; b++) text = {text, $sformatf(" %0d", e.debt[b])};
  return text;
endfunction

task automatic test_sr_idle_owed();
  sr_idle_owed_phase(REF_ALL_BANK);
  sr_idle_owed_phase(REF_PER_BANK);
endtask
