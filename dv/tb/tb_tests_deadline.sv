// ============================================================================
// tb_tests_deadline.sv : refresh deadline and wait bound tests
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
    if (first_tck < longint'(ddr_mrw_tck[c]) + INIT_WAIT_LONGEST)
      fail($sformatf(
           "%s: channel %0d issued %s %0d tCK after the last MRW, inside its delay of %0d, so the wait was not the longest",
           name,
           c,
           power_events[c][first].cmd.name(),
           first_tck - longint'(ddr_mrw_tck[c]),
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
