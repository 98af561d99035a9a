// ============================================================================
// tb_tests_entry.sv : idle-entry window and low refresh-limit tests
// ============================================================================

// ==========================================================================
// Requests and commands of channel 0
// ==========================================================================
// Every read piece and write burst that channel 0 accepts is kept until its
// last RD or its WR reaches the PHY. A read is matched by the tag of its
// last burst, a write by bank, row and column, the row being that of the
// bank's last ACT. Slots are taken in order, so a RD in slot 0 issues ahead
// of an entry in slot 1 of the same cycle.
localparam int unsigned ENTRY_INIT_MRWS = 4;

typedef struct {
  bit                    write;
  longint unsigned       accepted;
  longint unsigned       issued;
  int                    bank;
  logic [ROW_W-1:0]      row;
  logic [COL_W-1:0]      col;
  logic [ROB_LINE_W-1:0] first_tag;
  logic [ROB_LINE_W-1:0] last_tag;
  logic [7:0]            first_byte;
} entry_request_t;

typedef struct {
  longint unsigned cycle;
  int              slot;
  cmd_e            cmd;
} entry_command_t;

bit                          entry_log_on;
bit                          entry_withdrawn;
int unsigned                 entry_mrws;
longint unsigned             entry_anchor;
longint unsigned             entry_first;
int unsigned                 entry_faults;
entry_request_t              entry_requests  [        $];
entry_command_t              entry_commands  [        $];
logic            [ROW_W-1:0] entry_open_row  [MAX_BANKS];

function automatic int entry_bank(logic [BG_W-1:0] bg, logic [BA_W-1:0] ba);
  return int'(bg) * GAP_BANKS_PER_GROUP + int'(ba) % GAP_BANKS_PER_GROUP;
endfunction

function automatic string entry_request_text(entry_request_t r);
  return $sformatf("%s to bank %0d accepted in cycle %0d", r.write ? "write" : "read", r.bank,
                   r.accepted);
endfunction

// An idle entry in cycle at must find no request accepted before that
// cycle still waiting to issue.
function automatic void entry_check(longint unsigned at, cmd_e code);
  foreach (entry_requests[i]) begin
    if (entry_requests[i].issued == 0 && entry_requests[i].accepted < at) begin
      string request;
      request = entry_request_text(entry_requests[i]);
      entry_faults++;
      fail($sformatf("%s in cycle %0d with the %s still waiting to issue", code.name(), at, request
           ));
    end
  end
endfunction

`ifndef EVN_GATES
always @(posedge clk) begin
  if (!rst_n) begin
    entry_requests.delete();
  end else if (entry_log_on) begin
    if (u_dut.g_channel[0].u_channel.i_wr_valid === 1'b1) begin
      wr_burst_t      burst;
      entry_request_t r;
      burst        = u_dut.g_channel[0].u_channel.i_wr;
      r.write      = 1'b1;
      r.accepted   = cycle;
      r.issued     = 0;
      r.bank       = entry_bank(burst.bg, burst.ba);
      r.row        = burst.row;
      r.col        = burst.col;
      r.first_tag  = '0;
      r.last_tag   = '0;
      r.first_byte = burst.data[7:0];
      entry_requests.push_back(r);
    end
    if (u_dut.g_channel[0].u_channel.i_rd_valid === 1'b1) begin
      rd_piece_t      piece;
      entry_request_t r;
      piece        = u_dut.g_channel[0].u_channel.i_rd;
      r.write      = 1'b0;
      r.accepted   = cycle;
      r.issued     = 0;
      r.bank       = entry_bank(piece.bg, piece.ba);
      r.row        = piece.row;
      r.col        = piece.col;
      r.first_tag  = piece.tag;
      r.last_tag   = ROB_LINE_W'(piece.tag + piece.count - 1);
      r.first_byte = '0;
      entry_requests.push_back(r);
    end
  end
end
`endif

always @(negedge clk) begin
  if (!rst_n) begin
    entry_mrws  = 0;
    entry_first = 0;
    entry_commands.delete();
  end else if (entry_log_on) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (phy_cmd_valid[0][slot] === 1'b1) begin
        phy_cmd_t command;
        int       bank;
        command = phy_cmd[0][slot];
        bank    = entry_bank(command.bg, command.ba);
        entry_commands.push_back('{cycle, slot, command.cmd});
        case (command.cmd)
          CMD_MRW: begin
            entry_mrws++;
            entry_anchor = cycle;
          end
          CMD_ACT: entry_open_row[bank] = command.row;
          CMD_RD: begin
            foreach (entry_requests[i]) begin
              if (!entry_requests[i].write && entry_requests[i].issued == 0 &&
                  entry_requests[i].last_tag == command.tag) begin
                entry_requests[i].issued = cycle;
                break;
              end
            end
          end
          CMD_WR: begin
            foreach (entry_requests[i]) begin
              if (entry_requests[i].write && entry_requests[i].issued == 0 &&
                  entry_requests[i].bank == bank && entry_requests[i].col == command.col &&
                  entry_requests[i].row == entry_open_row[bank]) begin
                entry_requests[i].issued = cycle;
                break;
              end
            end
          end
          CMD_PDE, CMD_SRE: begin
            entry_check(cycle, command.cmd);
            if (entry_first == 0 && entry_mrws >= ENTRY_INIT_MRWS) entry_first = cycle;
          end
          default: ;
        endcase
      end
    end
  end
end

// ==========================================================================
// Wait of one request against B
// ==========================================================================
// The cycles of a stay from SRE to SRX or from PDE to PDX are left out of
// the wait, and each exit adds its own term, as the scheduling rules give
// them. The PHY shows a command one cycle after its grant.
function automatic longint unsigned entry_exit_cycles(cmd_e code);
  if (code == CMD_SRX)
    return (timing_now[T_RPAB] + timing_now[T_XSR] + timing_now[T_RFCAB] + 1) / 2;
  return (timing_now[T_XP] + 1) / 2;
endfunction

function automatic longint unsigned entry_wait(entry_request_t r);
  longint unsigned stay_start;
  longint unsigned elapsed;
  longint unsigned asleep;
  longint unsigned exits;
  stay_start = 0;
  asleep     = 0;
  exits      = 0;
  foreach (entry_commands[i]) begin
    entry_command_t c;
    c = entry_commands[i];
    if (c.cmd inside {CMD_SRE, CMD_PDE}) stay_start = c.cycle;
    if (c.cmd inside {CMD_SRX, CMD_PDX} && stay_start != 0) begin
      longint unsigned from;
      longint unsigned to;
      from = (stay_start > r.accepted) ? stay_start : r.accepted;
      to   = (c.cycle < r.issued) ? c.cycle : r.issued;
      if (to > from) asleep += to - from;
      if (c.cycle > r.accepted && c.cycle <= r.issued) exits += entry_exit_cycles(c.cmd);
      stay_start = 0;
    end
  end
  elapsed = r.issued - r.accepted;
  return elapsed - asleep + exits;
endfunction

function automatic void entry_bound_check(string name, entry_request_t r, longint unsigned bound);
  longint unsigned counted;
  string           request;
  request = entry_request_text(r);
  if (r.issued == 0) begin
    fail($sformatf("%s: the %s never issued", name, request));
    return;
  end
  counted = entry_wait(r);
  if (counted > bound + 1) begin
    fail($sformatf(
         "%s: the %s issued in cycle %0d, a wait of %0d cycles counted against B of %0d",
         name,
         request,
         r.issued,
         counted - 1,
         bound
         ));
  end
endfunction

// ==========================================================================
// Idle entry against work arriving at the channel
// ==========================================================================
// Each run resets the engine and replays one sequence: a one-row table, a
// read job whose host data is held back, or nothing, then the init sequence
// with fixed delays. The last MRW anchors every cycle below, because
// the refresh ledger and the idle time run from there. A reference run lets
// the channel enter on its idle time and releases the request ENTRY_LATE
// cycles later, which gives the entry cycle t0 and the delay from release
// to arrival. Each later run releases the request so that it arrives at t0
// + d and checks where it arrived and that the PHY commands up to then
// match the reference. The test thread is reseeded at every run, so job
// addresses and init delays repeat.
localparam int unsigned ENTRY_IDLE = 64;
localparam int unsigned ENTRY_POSTPONE = 8;
localparam int unsigned ENTRY_REACH = 4;
localparam int unsigned ENTRY_TRIES = 3;
localparam int unsigned ENTRY_LATE = 16;
localparam int unsigned ENTRY_MRW_DELAY = 16;
localparam int unsigned ENTRY_WAIT = 3000;
localparam int unsigned ENTRY_ARRIVAL_WAIT = 400;
localparam int unsigned ENTRY_SETTLE = 64;
localparam int unsigned ENTRY_JOB_WAIT = 20_000;
localparam int unsigned ENTRY_SEED = 1234;
localparam int unsigned ENTRY_DIM = 32;
localparam int unsigned ENTRY_BANK = 6;
localparam int unsigned ENTRY_PAGE = 5;
localparam int unsigned ENTRY_ROWS = 8192;

typedef enum int {
  ENTRY_READ,
  ENTRY_WRITE
} entry_kind_e;

typedef struct {
  longint unsigned anchor;
  longint unsigned entry;
  longint unsigned release_at;
  longint unsigned arrival;
  longint unsigned issued;
} entry_run_t;

// B of one refresh mode at the postpone and pull-in limits in force, for a
// wait with no power state
function automatic longint unsigned entry_bound(ref_mode_e mode, int unsigned postpone,
                                                int unsigned pullin, int unsigned age = 256);
  if (mode == REF_ALL_BANK)
    return wait_bound(age, timing_now[T_RPAB] + timing_now[T_RFCAB], postpone + pullin);
  if (mode == REF_ROUND) return wait_bound(age, timing_now[T_RP] + timing_now[T_RFCPB], 1);
  return wait_bound(
      age,
      timing_now[T_RP] + timing_now[T_RFCPB],
      postpone + pullin,
      timing_now[T_RPAB] + timing_now[T_RFCAB]
  );
endfunction

function automatic job_spec entry_spec(int unsigned row, bit weighted);
  job_spec s;
  s             = new();
  s.table_id    = 0;
  s.weighted    = weighted;
  s.fixed_index = '{row};
  s.bag_len     = '{1};
  return s;
endfunction

// The init sequence of four MRWs with fixed delays, started with the
// engine enabled so that a job posted ahead of it is fetched at once
task automatic entry_init();
  logic [31:0] status;
  int unsigned polls;
  for (int i = 0; i < ENTRY_INIT_MRWS; i++) begin
    reg_write(REG_INIT_BASE + 8 * i, (ENTRY_MRW_DELAY << 16) | 32'(CMD_MRW));
    reg_write(REG_INIT_BASE + 8 * i + 4, 32'(i + 1) << 8);
  end
  reg_write(REG_INIT_LEN, ENTRY_INIT_MRWS);
  reg_write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_INIT_START));
  polls = 0;
  do begin
    wait_cycles(16);
    reg_read(REG_STATUS, status);
    polls++;
    if (polls > 200) $fatal(1, "STATUS.INIT_DONE not set after the init sequence");
  end while (!status[STATUS_INIT_DONE]);
  init_done_cycle = cycle;
endtask

// Lets the previous run's jobs and window writes end, then resets. The
// completion monitor keeps running from one reset to the next.
task automatic entry_quiet_reset();
  u_win.wait_idle();
  wait_jobs(ENTRY_JOB_WAIT);
  monitor_run = 1'b0;
  wait_cycles(ENTRY_SETTLE);
  u_host.clear_contents();
  u_host.r_valid_pct = 100;
  clear_env();
  clear_refresh_events();
  evn_model_reset();
  evn_model_set_build(NUM_CHANNELS, NUM_BANKS);
  assert_reset(12);
  release_reset();
  wait_cycles(2);
endtask

task automatic entry_start_monitor();
  setup_ring();
  if (phase_monitor) monitor_run = 1'b1;
  else start_monitor();
  phase_monitor = 1'b1;
endtask

// Reset with the refresh and idle settings in place before the init
// sequence
task automatic entry_reset(logic [31:0] ref_value, logic [31:0] idle_value);
  entry_quiet_reset();
  reg_write(REG_REF_CTRL, ref_value);
  reg_write(REG_REF_IDLE, idle_value);
  entry_start_monitor();
endtask

// Releases the request at the anchor plus aim, or ENTRY_LATE cycles after
// the first idle entry when aim is negative. Knobs and posts change at the
// falling edge, so the bus models see them at the next rising edge.
task automatic entry_release(entry_kind_e kind, int aim, int unsigned row, ref entry_run_t run);
  while (entry_mrws < ENTRY_INIT_MRWS) @(negedge clk);
  run.anchor = entry_anchor;
  if (aim >= 0) begin
    while (cycle < run.anchor + aim) @(negedge clk);
  end else begin
    while (entry_first == 0 && cycle < run.anchor + ENTRY_WAIT) @(negedge clk);
    repeat (ENTRY_LATE) @(negedge clk);
  end
  run.release_at = cycle;
  if (kind == ENTRY_READ) begin
    u_host.r_valid_pct = 100;
  end else begin
    logic         [255:0] data [ $];
    logic         [ 31:0] strb [ $];
    byte unsigned         bytes[];
    logic         [255:0] beat;
    random_record(ENTRY_DIM, bytes);
    for (int i = 0; i < 32; i++) beat[8*i+:8] = bytes[i];
    // Byte 0 of zero makes the write the one that the scheduler checker
    // follows.
    beat[7:0] = 8'h00;
    data.push_back(beat);
    strb.push_back('1);
    void'(window_post(32 * longint'(row), data, strb));
  end
endtask

task automatic entry_run(string name, logic [31:0] ref_value, logic [31:0] idle_value,
                         entry_kind_e kind, int aim, longint unsigned bound,
                         output entry_run_t run);
  process          thread;
  table_info       t;
  int unsigned     row;
  longint unsigned give_up;
  thread = process::self();
  entry_reset(ref_value, idle_value);
  thread.srandom(ENTRY_SEED);
  run = '{default: 0};

  // One-row table and, for a read, a job whose host reads wait
  t   = new_table(0, 0, ENTRY_ROWS, ENTRY_DIM, 1);
  row = int'(gap_burst_addr(0, ENTRY_BANK, ENTRY_PAGE, 0));
  program_table(t);
  if (kind == ENTRY_READ) begin
    backdoor_record(t, row);
    u_host.r_valid_pct = 0;
    run_jobs('{entry_spec(row, 1'b0)});
  end
  fork
    entry_init();
    entry_release(kind, aim, row, run);
  join

  // Arrival
  while (entry_requests.size() == 0 && cycle < run.release_at + ENTRY_ARRIVAL_WAIT) @(posedge clk);
  if (entry_requests.size() == 0) begin
    fail($sformatf(
         "%s: the request released in cycle %0d never reached the channel", name, run.release_at));
    return;
  end
  // Issue, given up at twice B and two exits
  run.arrival = entry_requests[0].accepted;
  give_up     = run.arrival + 2 * (bound + entry_exit_cycles(CMD_SRX));
  while (entry_requests[0].issued == 0 && cycle < give_up) @(posedge clk);
  run.issued = entry_requests[0].issued;
  if (kind == ENTRY_READ && entry_requests[0].first_tag != '0)
    fail($sformatf(
         "%s: the read has start tag %0d, so the scheduler checker does not follow it",
         name,
         entry_requests[0].first_tag
         ));
  if (kind == ENTRY_WRITE && entry_requests[0].first_byte != 8'h00)
    fail($sformatf(
         "%s: the write does not start with byte 0, so the scheduler checker does not follow it",
         name
         ));

  // Pooled result of the read, or of the written row read back
  if (kind == ENTRY_WRITE) begin
    u_win.wait_idle();
    mirror_window();
    run_jobs('{entry_spec(row, 1'b1)});
  end
  wait_jobs(ENTRY_JOB_WAIT);
  run.entry = entry_first;
  foreach (entry_requests[i]) entry_bound_check(name, entry_requests[i], bound);
endtask

// Commands from the anchor up to the cycle before the arrival, as cycles
// after the anchor
function automatic bit entry_same_start(entry_command_t reference[$],
                                        longint unsigned reference_anchor, entry_run_t run);
  entry_command_t  expected[$];
  entry_command_t  seen    [$];
  longint unsigned span;
  span = run.arrival - run.anchor;
  foreach (reference[i]) begin
    if (reference[i].cycle >= reference_anchor && reference[i].cycle - reference_anchor < span) begin
      entry_command_t c;
      c = reference[i];
      c.cycle -= reference_anchor;
      expected.push_back(c);
    end
  end
  foreach (entry_commands[i]) begin
    if (entry_commands[i].cycle >= run.anchor && entry_commands[i].cycle - run.anchor < span) begin
      entry_command_t c;
      c = entry_commands[i];
      c.cycle -= run.anchor;
      seen.push_back(c);
    end
  end
  if (expected.size() != seen.size()) return 1'b0;
  foreach (expected[i]) begin
    if (expected[i].cycle != seen[i].cycle || expected[i].slot != seen[i].slot ||
        expected[i].cmd != seen[i].cmd)
      return 1'b0;
  end
  return 1'b1;
endfunction

task automatic entry_sweep(ref_mode_e mode, cmd_e entry, entry_kind_e kind);
  string                  name;
  logic            [31:0] ref_value;
  logic            [31:0] idle_value;
  longint unsigned        bound;
  entry_run_t             reference;
  entry_command_t         reference_commands[$];
  longint unsigned        entry_at;
  longint unsigned        delay;
  int                     hits;
  bit                     withdrawn;
  name = $sformatf(
      "%s entry window, %s, %s",
      entry.name(),
      mode.name(),
      (kind == ENTRY_READ) ? "read" : "window write"
  );
  ref_value = ref_ctrl_value(1'b1, mode, ENTRY_POSTPONE, 0, 4);
  idle_value = (entry == CMD_SRE) ? (32'(ENTRY_IDLE) << 16) : 32'(ENTRY_IDLE);
  bound = entry_bound(mode, ENTRY_POSTPONE, 0);
  entry_log_on = 1'b1;

  // Reference run
  entry_run(name, ref_value, idle_value, kind, -1, bound, reference);
  if (reference.entry == 0) begin
    fail($sformatf(
         "%s: no %s within %0d cycles of the init sequence, so the case was not reached",
         name,
         entry.name(),
         ENTRY_WAIT
         ));
    return;
  end
  if (reference.arrival == 0) return;
  reference_commands = entry_commands;
  entry_at = reference.entry - reference.anchor;
  delay = reference.arrival - reference.release_at;
  $display(
      "%s: B %0d, %s %0d cycles after the last MRW, request arrives %0d cycles after its release",
      name, bound, entry.name(), entry_at, delay);

  // One run per offset, aimed again when it lands elsewhere
  hits      = 0;
  withdrawn = 1'b0;
  for (int d = -int'(ENTRY_REACH); d <= int'(ENTRY_REACH); d++) begin
    longint aim;
    bit     hit;
    aim = longint'(entry_at) + d - longint'(delay);
    hit = 1'b0;
    for (int attempt = 0; attempt < ENTRY_TRIES && !hit; attempt++) begin
      entry_run_t run;
      longint     offset;
      bit         same;
      string      placed;
      if (aim < 0) begin
        fail($sformatf("%s: offset %0d needs a release before the last MRW", name, d));
        break;
      end
      entry_run($sformatf("%s, offset %0d", name, d), ref_value, idle_value, kind, int'(aim), bound,
                run);
      if (run.arrival == 0) break;
      offset = longint'(run.arrival) - longint'(run.anchor) - longint'(entry_at);
      same   = entry_same_start(reference_commands, reference.anchor, run);
      placed = "none";
      if (run.entry != 0)
        placed = $sformatf(
            "at %0d", longint'(run.entry) - longint'(run.anchor) - longint'(entry_at)
        );
      $display(
          "%s: aimed at %0d, arrived at %0d from the reference entry, issued %0d cycles later, %s %s, commands before it %s",
          name, d, offset, run.issued - run.arrival, entry.name(), placed,
          same ? "as in the reference" : "differ from the reference");
      if (offset == d && same) begin
        hit = 1'b1;
        hits++;
        if (d == -1 && run.entry != run.anchor + entry_at) begin
          withdrawn       = 1'b1;
          entry_withdrawn = 1'b1;
          @(posedge clk);
          entry_withdrawn = 1'b0;
        end
      end else begin
        aim += d - offset;
      end
    end
    if (!hit) fail($sformatf("%s: offset %0d from the entry never hit", name, d));
  end
  $display("%s: %0d of %0d offsets hit, %0d entries found work waiting, entry %s at offset -1",
           name, hits, 2 * ENTRY_REACH + 1, entry_faults,
           withdrawn ? "withdrawn" : "not withdrawn");
endtask

task automatic test_entry_window();
  string     entry_text;
  string     mode_text;
  cmd_e      entry;
  ref_mode_e mode;
  if (!$value$plusargs("ENTRY=%s", entry_text)) entry_text = "pde";
  if (!$value$plusargs("MODE=%s", mode_text)) mode_text = "all_bank";
  entry = (entry_text == "sre") ? CMD_SRE : CMD_PDE;
  mode = (mode_text == "per_bank") ? REF_PER_BANK : REF_ALL_BANK;
  entry_faults = 0;
  clear_env();
  entry_sweep(mode, entry, ENTRY_READ);
  entry_sweep(mode, entry, ENTRY_WRITE);
  entry_log_on = 1'b0;
  compare_refresh_counters();
endtask

// ==========================================================================
// Lowest refresh limits under reads to every bank
// ==========================================================================
// REF_CTRL is written with postpone 1, pull-in 0 and a fallback threshold of
// 0, and reads go to random rows of every bank. Every piece must issue its
// last RD within B taken at the limits in force, and the device flags any
// missed refresh deadline. In per-bank mode every forced bank falls back to
// REFAB, so ACTs must issue between every two REFABs and the first and third
// of any three REFABs must be a tREFI apart. Before the init sequence,
// REF_LIMITS is read after every write of a sweep over the postpone and
// pull-in fields in each mode. A coarser sweep follows the reads with
// refresh disabled, the other state in which the limits may be changed.
localparam int unsigned LIMITS_POSTPONE = 1;
localparam int unsigned LIMITS_PULLIN = 0;
localparam int unsigned LIMITS_THRESHOLD = 0;
localparam int unsigned LIMITS_JOBS = 4;
localparam int unsigned LIMITS_BAGS = 32;
localparam int unsigned LIMITS_BAG_ROWS = 48;
localparam int unsigned LIMITS_ROWS = 4096;
localparam int unsigned LIMITS_AGE = 256;
localparam int unsigned LIMITS_STEP = 256;
localparam int unsigned LIMITS_FIELD_VALUES = 16;
localparam int unsigned LIMITS_REFABS = 6;
localparam logic [31:0] REF_CTRL_FIELDS = 32'h0101_fff7;

// Limits in force formed from the written REF_CTRL fields, in the layout of
// REF_LIMITS
function automatic logic [31:0] limits_in_force(ref_mode_e mode, int unsigned postpone,
                                                int unsigned pullin, int unsigned threshold);
  int unsigned force_postpone;
  int unsigned force_pullin;
  force_postpone = (postpone < 1) ? 1 : (postpone > 8) ? 8 : postpone;
  force_pullin   = (pullin > 8) ? 8 : pullin;
  if (mode == REF_PER_BANK && force_pullin + force_postpone < 2) force_pullin = 2 - force_postpone;
  return (32'(force_postpone) << REF_POSTPONE_LSB) | (32'(force_pullin) << REF_PULLIN_LSB) |
      (32'(threshold) << REF_FALLBACK_LSB);
endfunction

// ACTs at the PHY of channel 0
bit              act_log_on;
longint unsigned act_cycles [$];

always @(negedge clk) begin
  if (rst_n && act_log_on) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (device_cmd_valid[0][slot] && phy_cmd[0][slot].cmd == CMD_ACT) act_cycles.push_back(cycle);
    end
  end
end

// REF_LIMITS after every REF_CTRL write of the sweep, and REF_CTRL read back
// as written
task automatic limits_sweep(string name);
  ref_mode_e   modes   [3] = '{REF_ALL_BANK, REF_PER_BANK, REF_ROUND};
  int unsigned checked;
  int unsigned wrong;
  checked = 0;
  wrong   = 0;
  reg_expect(REG_REF_LIMITS, limits_in_force(REF_ALL_BANK, 8, 8, 4));
  foreach (modes[m]) begin
    for (int unsigned postpone = 0; postpone < LIMITS_FIELD_VALUES; postpone++) begin
      for (int unsigned pullin = 0; pullin < LIMITS_FIELD_VALUES; pullin++) begin
        logic [31:0] written;
        logic [31:0] value;
        logic [31:0] expected;
        int unsigned threshold;
        threshold = (postpone * LIMITS_FIELD_VALUES + pullin + m) % 32;
        written   = ref_ctrl_value(postpone[0], modes[m], postpone, pullin, threshold);
        expected  = limits_in_force(modes[m], postpone, pullin, threshold);
        reg_write(REG_REF_CTRL, written);
        reg_expect(REG_REF_CTRL, written, REF_CTRL_FIELDS);
        reg_read(REG_REF_LIMITS, value);
        checked++;
        if (value !== expected) begin
          wrong++;
          if (wrong <= 4)
            fail($sformatf(
                 "%s: REF_CTRL written 0x%08h (%s, postpone %0d, pull-in %0d, threshold %0d), REF_LIMITS reads 0x%08h, expected 0x%08h",
                 name,
                 written,
                 modes[m].name(),
                 postpone,
                 pullin,
                 threshold,
                 value,
                 expected
                 ));
        end
      end
    end
  end
  $display("%s: REF_LIMITS read after %0d writes of REF_CTRL, %0d wrong", name, checked, wrong);
  if (wrong > 4) fail($sformatf("%s: %0d more REF_LIMITS values wrong", name, wrong - 4));
endtask

task automatic test_low_limits();
  string                  name;
  string                  mode_text;
  ref_mode_e              mode;
  logic            [31:0] ref_value;
  logic            [31:0] limits;
  logic            [31:0] value;
  longint unsigned        bound;
  longint unsigned        worst;
  table_info              t;
  job_spec                specs       [        $];
  bit                     bank_seen   [MAX_BANKS];
  int                     banks;
  int                     over;
  int                     device_most;
  longint unsigned        refab_at    [        $];
  longint unsigned        closest;
  int                     fewest;
  int                     next_act;
  ref_mode_e              modes       [        3] = '{REF_ALL_BANK, REF_PER_BANK, REF_ROUND};
  if (!$value$plusargs("MODE=%s", mode_text)) mode_text = "per_bank";
  mode = (mode_text == "round_robin") ? REF_ROUND : REF_PER_BANK;
  name = $sformatf("lowest refresh limits, %s", mode.name());
  ref_value = ref_ctrl_value(1'b1, mode, LIMITS_POSTPONE, LIMITS_PULLIN, LIMITS_THRESHOLD);
  limits = limits_in_force(mode, LIMITS_POSTPONE, LIMITS_PULLIN, LIMITS_THRESHOLD);

  // Register sweep ahead of the init sequence, then the settings under test
  timing_set.delete();
  clear_env();
  entry_quiet_reset();
  limits_sweep(name);
  reg_write(REG_REF_CTRL, ref_value);
  reg_read(REG_REF_LIMITS, value);
  if (value !== limits)
    fail($sformatf("%s: REF_LIMITS reads 0x%08h, expected 0x%08h", name, value, limits));
  entry_start_monitor();
  bring_up(1'b1);
  reg_write(REG_SCHED_AGE, LIMITS_AGE);

  // B against the figures of the reset settings, then at the limits in force
  if (entry_bound(
          REF_ALL_BANK, 8, 8
      ) != WAIT_BOUND_ALL_BANK || entry_bound(
          REF_PER_BANK, 8, 8
      ) != WAIT_BOUND_PER_BANK || entry_bound(
          REF_ROUND, 8, 8
      ) != WAIT_BOUND_ROUND)
    fail($sformatf(
         "%s: the bound's terms do not give %0d, %0d and %0d at the reset settings",
         name,
         WAIT_BOUND_ALL_BANK,
         WAIT_BOUND_PER_BANK,
         WAIT_BOUND_ROUND
         ));
  bound = entry_bound(mode, limits[REF_POSTPONE_LSB+:4], limits[REF_PULLIN_LSB+:4], LIMITS_AGE);
  $display("%s: limits in force 0x%08h, B is %0d cycles", name, limits, bound);

  // Reads to random rows of every bank
  t = new_table(0, 34'h0010_0000, LIMITS_ROWS, 128, 4);
  program_table(t);
  enable_engine();
  perf_row_seen.delete();
  bound_pieces.delete();
  bound_open.delete();
  act_cycles.delete();
  bound_log_on = 1'b1;
  act_log_on   = 1'b1;
  power_log(1'b1);
  for (int i = 0; i < LIMITS_JOBS; i++) begin
    job_spec s;
    s          = backdoor_job(t, ROWS_NOT_UPDATED, LIMITS_BAGS, LIMITS_BAG_ROWS);
    s.weighted = i[0];
    specs.push_back(s);
  end
  run_jobs(specs);

  // Every piece still queued is held to B while the jobs run, so a channel
  // that stops issuing fails within B rather than at the job timeout.
  over = 0;
  while (jobs_checked < jobs.size() && over == 0) begin
    wait_cycles(LIMITS_STEP);
    foreach (bound_pieces[p]) begin
      if (bound_pieces[p].issued == 0 && cycle - bound_pieces[p].accepted > bound + 1) begin
        over++;
        fail($sformatf(
             "%s: piece accepted in cycle %0d has not issued after %0d cycles, B is %0d",
             name,
             bound_pieces[p].accepted,
             cycle - bound_pieces[p].accepted,
             bound
             ));
        break;
      end
    end
  end
  if (over > 0)
    $fatal(1, "%s: a read is past B with %0d jobs open", name, jobs.size() - jobs_checked);
  wait_cycles(64);
  bound_log_on = 1'b0;
  act_log_on   = 1'b0;
  power_log(1'b0);

  // Waits and banks
  worst = 0;
  foreach (bank_seen[b]) bank_seen[b] = 1'b0;
  foreach (bound_pieces[p]) begin
    longint unsigned elapsed;
    if (bound_pieces[p].issued == 0) begin
      fail($sformatf(
           "%s: piece accepted in cycle %0d has no RD at the PHY", name, bound_pieces[p].accepted));
      continue;
    end
    bank_seen[bound_pieces[p].bank] = 1'b1;
    elapsed = bound_pieces[p].issued - bound_pieces[p].accepted;
    if (elapsed > worst) worst = elapsed;
    if (elapsed > bound + 1 && over++ < 4)
      fail($sformatf(
           "%s: read to bank %0d accepted in cycle %0d issued after %0d cycles, B is %0d",
           name,
           bound_pieces[p].bank,
           bound_pieces[p].accepted,
           elapsed - 1,
           bound
           ));
  end
  banks = 0;
  for (int b = 0; b < NUM_BANKS; b++) if (bank_seen[b]) banks++;
  device_most = gap_device_max[0][0];
  for (int b = 1; b < NUM_BANKS; b++)
    if (gap_device_max[0][b] > device_most) device_most = gap_device_max[0][b];
  $display(
      "%s: %0d pieces over %0d banks, longest wait %0d cycles against B of %0d, %0d REFAB and %0d REFPB, device debt up to %0d",
      name, bound_pieces.size(), banks, worst - 1, bound, ddr_refab[0], ddr_refpb[0], device_most);
  if (banks < NUM_BANKS)
    fail($sformatf("%s: reads reached %0d of %0d banks", name, banks, NUM_BANKS));

  // REFAB spacing and the ACTs between them
  for (int i = 0; i < power_events[0].size(); i++)
    if (power_events[0][i].cmd == CMD_REFAB) refab_at.push_back(power_events[0][i].cycle);
  closest  = '1;
  fewest   = -1;
  next_act = 0;
  for (int i = 0; i < refab_at.size(); i++) begin
    int acts;
    if (i >= 2 && refab_at[i] - refab_at[i-2] < closest) closest = refab_at[i] - refab_at[i-2];
    if (i == 0) continue;
    acts = 0;
    while (next_act < act_cycles.size() && act_cycles[next_act] <= refab_at[i]) begin
      if (act_cycles[next_act] > refab_at[i-1]) acts++;
      next_act++;
    end
    if (fewest < 0 || acts < fewest) fewest = acts;
  end
  if (mode == REF_PER_BANK) begin
    $display(
        "%s: %0d ACT and %0d REFAB while the reads ran, fewest ACT between two REFABs %0d, closest first and third of three REFABs %0d cycles",
        name, act_cycles.size(), refab_at.size(), fewest, closest);
    if (refab_at.size() < LIMITS_REFABS)
      fail($sformatf(
           "%s: %0d fallback REFAB, %0d needed, so the case was not reached",
           name,
           refab_at.size(),
           LIMITS_REFABS
           ));
    if (fewest == 0) fail($sformatf("%s: two REFABs with no ACT between them", name));
    if (refab_at.size() >= 3 && 2 * closest < timing_now[T_REFI])
      fail($sformatf(
           "%s: three REFABs within %0d cycles, less than a tREFI of %0d tCK",
           name,
           closest,
           timing_now[T_REFI]
           ));
  end
  compare_refresh_counters();

  // REF_LIMITS with refresh disabled after it has run, then the settings
  // under test again
  foreach (modes[m]) begin
    for (int unsigned postpone = 0; postpone < LIMITS_FIELD_VALUES; postpone += 3) begin
      for (int unsigned pullin = 0; pullin < LIMITS_FIELD_VALUES; pullin += 5) begin
        logic        [31:0] written;
        logic        [31:0] expected;
        int unsigned        threshold;
        threshold = (postpone * 7 + pullin) % 32;
        written   = ref_ctrl_value(1'b0, modes[m], postpone, pullin, threshold);
        expected  = limits_in_force(modes[m], postpone, pullin, threshold);
        reg_write(REG_REF_CTRL, written);
        reg_expect(REG_REF_CTRL, written, REF_CTRL_FIELDS);
        reg_read(REG_REF_LIMITS, value);
        if (value !== expected)
          fail($sformatf(
               "%s: REF_LIMITS reads 0x%08h after REF_CTRL 0x%08h with refresh disabled, expected 0x%08h",
               name,
               value,
               written,
               expected
               ));
      end
    end
  end
  reg_write(REG_REF_CTRL, ref_value & ~(32'(1) << REF_ENABLE_BIT));
  reg_write(REG_REF_CTRL, ref_value);
endtask
