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
// pull-in limit (one in round-robin mode). fallback_tck is the cost of one
// fallback REFAB, zero outside per-bank mode.
function automatic longint unsigned wait_bound(
    int unsigned age, int unsigned refresh_tck, int unsigned ledger_room,
    int unsigned fallback_tck = 0, int unsigned max_bursts = 9);
  longint unsigned piece_tck;
  longint unsigned write_tck;
  longint unsigned service;
  longint unsigned half_refi;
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
  service   = ((RQ_DEPTH + 1) * piece_tck + WQ_DEPTH * write_tck + 1) / 2 + 8;
  half_refi = (timing_now[T_REFI] + 1) / 2;
  fixed     = age + service + 8 * WQ_DEPTH;
  bound     = fixed;
  forever begin
    longint unsigned refreshes;
    longint unsigned fallbacks;
    refreshes = bound / half_refi + 1 + ledger_room;
    fallbacks = (fallback_tck == 0) ? 0 : bound / half_refi + 2;
    next      = fixed + (refreshes * refresh_tck + fallbacks * fallback_tck + 1) / 2;
    if (next == bound) break;
    bound = next;
  end
  return bound;
endfunction

// Acceptance and last RD of every read piece on channel 0
typedef struct {
  longint unsigned accepted;
  longint unsigned issued;
  int              bank;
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
// after the grant, is held to B with every refresh costed as a REFAB.
localparam int unsigned FALLBACK_POSTPONE = 4;
localparam int unsigned FALLBACK_PULLIN = 2;
localparam int unsigned FALLBACK_AGE = 256;
localparam int unsigned FALLBACK_JOBS = 6;
localparam int unsigned FALLBACK_REFABS = 3;

task automatic test_fallback_age();
  string           name;
  table_info       t;
  job_spec         specs    [$];
  int unsigned     every_row[$];
  longint unsigned bound;
  longint unsigned worst;
  int              reached;
  int              at_floor;
  int              refabs;
  int              over;
  name = "fallback REFAB with a read past the age cap";
  timing_set.delete();
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, FALLBACK_POSTPONE, FALLBACK_PULLIN, 0));
  reg_write(REG_SCHED_AGE, FALLBACK_AGE);

  // The bound's terms against the figures of the reset settings
  if (wait_bound(
          256, timing_now[T_RPAB] + timing_now[T_RFCAB], 16
      ) != 8109 || wait_bound(
          256, timing_now[T_RP] + timing_now[T_RFCPB], 16, timing_now[T_RPAB] + timing_now[T_RFCAB]
      ) != 7361 || wait_bound(
          256, timing_now[T_RP] + timing_now[T_RFCPB], 1
      ) != 5230)
    fail($sformatf(
         "%s: the bound's terms give %0d, %0d and %0d at the reset settings, not 8109, 7361 and 5230",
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
         )
         ));
  // Per-bank B with its fallback term, which holds while a bank accrues
  // fewer than P + Q times within B
  bound = wait_bound(
      FALLBACK_AGE,
      timing_now[T_RP] + timing_now[T_RFCPB],
      FALLBACK_POSTPONE + FALLBACK_PULLIN,
      timing_now[T_RPAB] + timing_now[T_RFCAB]
  );
  if (bound / ((timing_now[T_REFI] + 1) / 2) + 1 >= FALLBACK_POSTPONE + FALLBACK_PULLIN)
    fail($sformatf("%s: B of %0d cycles is outside the range of its fallback term", name, bound));
  $display("%s: B is %0d cycles", name, bound);

  t = new_table(0, 34'h0010_0000, 4096, 128, 4);
  load_table(t, every_row);
  program_table(t);
  enable_engine();
  bound_pieces.delete();
  bound_open.delete();
  bound_log_on = 1'b1;
  clear_power_events();
  power_log_on = 1'b1;
  for (int i = 0; i < FALLBACK_JOBS; i++) specs.push_back(new_spec(0, 64, 48, 64, i[0]));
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
  foreach (bound_pieces[p]) begin
    longint unsigned elapsed;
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
      "%s: %0d pieces, %0d fallback REFAB, %0d reads past the age cap across one, %0d more with the bank near the floor, longest wait %0d cycles",
      name, bound_pieces.size(), refabs, reached, at_floor, worst - 1);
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
