// ============================================================================
// tb_tests_review.sv : self-refresh exit and drain repeat tests
// ============================================================================

// ==========================================================================
// Device time
// ==========================================================================
// Position of a device clock within the device's tREFI, counted from the
// last MRW of the init sequence as the device model counts.
function automatic longint unsigned review_interval_pos(longint unsigned tck);
  return (tck - longint'(ddr_mrw_tck[0])) % timing_now[T_REFI];
endfunction

// Device clock of a testbench cycle, from the device's present count
function automatic longint unsigned review_tck_of(longint unsigned at);
  return ddr_tck[0] - 2 * (cycle - at);
endfunction

task automatic review_wait_pos(longint unsigned pos);
  while (review_interval_pos(
      ddr_tck[0]
  ) < pos || review_interval_pos(
      ddr_tck[0]
  ) >= pos + 8)
    @(posedge clk);
endtask

task automatic review_wait_tck(longint unsigned tck);
  while (ddr_tck[0] < tck) @(posedge clk);
endtask

task automatic review_device_peaks(string name);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    string text;
    text = "";
    for (int b = 0; b < NUM_BANKS; b++) begin
      text = {text, $sformatf(" %0d", gap_device_max[c][b])};
      if (gap_device_max[c][b] > evn_ddr_pkg::DEBT_LIMIT) begin
        fail($sformatf(
             "%s: channel %0d bank %0d reached a device debt of %0d, above %0d",
             name,
             c,
             b,
             gap_device_max[c][b],
             evn_ddr_pkg::DEBT_LIMIT
             ));
      end
    end
    $display("%s: channel %0d largest device debt per bank:%s, %0d device errors", name, c, text,
             ddr_errors[c]);
  end
endtask

// ==========================================================================
// Channel 0 log of column commands and watermark drains
// ==========================================================================
// Every read piece accepted by channel 0 is kept with its accept cycle and
// the PHY cycles of its first and last RD, and every RD and WR at the PHY
// names its piece. The write queue is counted from the channel's write input
// and the WRs at the PHY. A WR reaches the PHY a cycle after its grant, so
// the count of a cycle is taken at the next falling edge, and the watermark
// drain of section 7.2 is formed from it.
typedef struct {
  longint unsigned       cycle;
  cmd_e                  cmd;
  logic [ROB_LINE_W-1:0] tag;
  int                    piece;
} review_column_t;

typedef struct {
  longint unsigned accepted;
  longint unsigned first_rd;
  longint unsigned last_rd;
  int unsigned     bursts;
  int unsigned     issued;
} review_piece_t;

typedef struct {
  longint unsigned start;
  longint unsigned stop;
} review_drain_t;

bit              review_track_on;
bit              review_log_on;
longint unsigned review_wmark_high = 48;
longint unsigned review_wmark_low = 16;
review_column_t  review_columns         [$];
review_piece_t   review_pieces          [$];
int              review_tag_piece       [int unsigned];
review_drain_t   review_drains          [$];
longint unsigned review_wq;
bit              review_push_r;
bit              review_drain_r;
bit              review_high_r;

`ifndef EVN_GATES
always @(negedge clk) begin
  if (review_track_on && !rst_n) begin
    review_columns.delete();
    review_pieces.delete();
    review_tag_piece.delete();
    review_drains.delete();
    review_wq      = 0;
    review_push_r  = 1'b0;
    review_drain_r = 1'b0;
    review_high_r  = 1'b0;
  end else if (review_track_on) begin
    longint unsigned count_nxt;
    bit              high_nxt;
    // Write queue at the end of the last cycle, with that cycle's push and grant
    for (int slot = 0; slot < 2; slot++) begin
      if (device_cmd_valid[0][slot] && phy_cmd[0][slot].cmd == CMD_WR && review_wq != 0)
        review_wq--;
    end
    review_wq += longint'(review_push_r);
    count_nxt = review_wq;
    high_nxt = count_nxt != 0 &&
        (count_nxt >= review_wmark_high || (review_high_r && count_nxt > review_wmark_low));
    review_high_r = high_nxt;
    if (high_nxt && !review_drain_r) begin
      review_drain_t d;
      d.start = cycle;
      d.stop  = 0;
      review_drains.push_back(d);
    end
    if (review_drain_r && !high_nxt) review_drains[$].stop = cycle - 1;
    review_drain_r = high_nxt;
    review_push_r  = u_dut.g_channel[0].u_channel.i_wr_valid === 1'b1;

    // Pieces accepted in this cycle
    if (u_dut.g_channel[0].u_channel.i_rd_valid === 1'b1) begin
      rd_piece_t     piece;
      review_piece_t entry;
      piece          = u_dut.g_channel[0].u_channel.i_rd;
      entry.accepted = cycle;
      entry.first_rd = 0;
      entry.last_rd  = 0;
      entry.bursts   = piece.count;
      entry.issued   = 0;
      for (int k = 0; k < int'(piece.count); k++) begin
        review_tag_piece[int'(ROB_LINE_W'(piece.tag+k))] = review_pieces.size();
      end
      review_pieces.push_back(entry);
    end

    // Column commands of this cycle
    for (int slot = 0; slot < 2; slot++) begin
      if (device_cmd_valid[0][slot] && phy_cmd[0][slot].cmd inside {CMD_RD, CMD_WR}) begin
        review_column_t entry;
        entry.cycle = cycle;
        entry.cmd   = phy_cmd[0][slot].cmd;
        entry.tag   = phy_cmd[0][slot].tag;
        entry.piece = -1;
        if (entry.cmd == CMD_RD && review_tag_piece.exists(int'(entry.tag))) begin
          entry.piece = review_tag_piece[int'(entry.tag)];
          if (review_pieces[entry.piece].issued == 0) review_pieces[entry.piece].first_rd = cycle;
          review_pieces[entry.piece].issued++;
          if (review_pieces[entry.piece].issued == review_pieces[entry.piece].bursts)
            review_pieces[entry.piece].last_rd = cycle;
        end
        if (review_log_on) review_columns.push_back(entry);
      end
    end
  end
end
`endif

// ==========================================================================
// T1. Self-refresh entry just before bank 15's staggered accrual
// ==========================================================================
// Reads aimed at bank 15 keep its refresh postponed until it is forced, so
// the bank owes the entry limit or more at the device. The case is reached
// when a request written before bank 15's own accrual, with the device
// owing the postpone limit minus one or more, is served by an SRE that lands
// where a 3110 tCK stay ends just before the next device boundary but one,
// so the boundary after that falls inside tXSR. Bank 15 then stands at the
// entry level in the ledger and one above it at the device, and the entry
// rule must pay it once more, so it enters owing at most the limit minus two
// at the device. Each attempt aims the request at the middle of that window
// by the mean entry time of the attempts before it.
localparam int unsigned REVIEW_T1_POSTPONE = 8;
localparam int unsigned REVIEW_T1_STAY_TCK = 3110;
localparam int unsigned REVIEW_T1_ENTRY_TCK = 400;
localparam int unsigned REVIEW_T1_ATTEMPTS = 10;
localparam int unsigned REVIEW_T1_INTERVALS = 14;

task automatic test_review_t1_srx_bank15();
  string                  name;
  logic            [31:0] ref_value;
  longint unsigned        from;
  longint unsigned        to;
  longint unsigned        request_pos;
  longint unsigned        window_low;
  longint unsigned        window_high;
  longint unsigned        target;
  longint unsigned        entry_sum;
  int                     last_bank;
  int unsigned            bank_rows   [$];
  int                     reached;
  int                     primed;
  int                     served;
  name      = "review T1, self-refresh exit near bank 15's accrual";
  last_bank = NUM_BANKS - 1;
  timing_set.delete();
  ref_value = ref_ctrl_value(1'b1, REF_PER_BANK, REVIEW_T1_POSTPONE, 0, 4);
  start_phase(ref_value);
  power_log(1'b1);
  add_table(0, 34'h0010_0000, 1024, 128);
  enable_engine();

  // Rows whose every burst lies in bank 15 of the section 7.1 map, masks zero
  for (int unsigned r = 0; r < 1024; r++) begin
    longint unsigned first_burst;
    first_burst = (34'h0010_0000 >> 5) + 3 * r;
    if (((first_burst >> 6) % NUM_BANKS) == last_bank &&
          (((first_burst + 2) >> 6) % NUM_BANKS) == last_bank)
      bank_rows.push_back(r);
  end
  $display("%s: %0d rows in bank %0d", name, bank_rows.size(), last_bank);

  // Entries in this window leave bank 15 owing one more at the device than
  // in the ledger, and the next boundary falls inside tXSR after the exit.
  window_low  = 2 * timing_now[T_REFI] - timing_now[T_XSR] - REVIEW_T1_STAY_TCK;
  window_high = longint'(last_bank) * timing_now[T_REFI] / NUM_BANKS;
  target      = (window_low + window_high) / 2;
  request_pos = target - REVIEW_T1_ENTRY_TCK;
  entry_sum   = 0;
  reached     = 0;
  primed      = 0;
  served      = 0;

  for (int attempt = 0; attempt < REVIEW_T1_ATTEMPTS && reached == 0; attempt++) begin
    longint unsigned start;
    longint unsigned sre_tck;
    longint unsigned srx_tck;
    longint unsigned request_tck;
    longint unsigned sre_count;
    int              debt_at_request;
    int              debt_at_sre;
    int              index;
    bit              seen;
    bit              in_window;

    // Wait for an interval where bank 15 owes the entry limit plus one at the device
    if (jobs_checked == jobs.size()) begin
      job_spec busy;
      busy          = new_spec(0, 40, 16, 32, 1'b1);
      busy.row_pool = bank_rows;
      run_jobs('{busy});
    end
    start = cycle;
    do begin
      review_wait_pos(request_pos);
      debt_at_request = bank_debt[0][last_bank];
      if (debt_at_request < int'(REVIEW_T1_POSTPONE) - 1) wait_cycles(64);
    end while (debt_at_request < int'(REVIEW_T1_POSTPONE) - 1 &&
               cycle - start < REVIEW_T1_INTERVALS * timing_now[T_REFI] / 2);

    if (debt_at_request >= int'(REVIEW_T1_POSTPONE) - 1) primed++;
    sre_count = ddr_sre[0];
    set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
    request_tck = review_tck_of(to);
    start = cycle;
    while (ddr_sre[0] == sre_count && cycle - start < 2 * timing_now[T_REFI]) @(posedge clk);
    if (ddr_sre[0] == sre_count) begin
      fail($sformatf(
           "%s: attempt %0d, request written at %0d tCK into the interval was not served in %0d cycles",
           name,
           attempt,
           request_pos,
           cycle - start
           ));
      set_ref_ctrl(ref_value, from, to);
      continue;
    end
    served++;
    index = find_event(0, CMD_SRE, from);
    sre_tck = review_tck_of(power_events[0][index].cycle);
    debt_at_sre = power_events[0][index].debt[last_bank];
    in_window = review_interval_pos(sre_tck) > window_low && review_interval_pos(sre_tck) <
        window_high && review_interval_pos(request_tck) < review_interval_pos(sre_tck);
    $display(
        "%s: attempt %0d, request at %0d tCK into the interval with bank %0d owing %0d, SRE at %0d tCK into the interval, %0d cycles later, bank %0d owing %0d",
        name, attempt, review_interval_pos(request_tck), last_bank, debt_at_request,
        review_interval_pos(sre_tck), power_events[0][index].cycle - to, last_bank, debt_at_sre);
    if (in_window && debt_at_request >= int'(REVIEW_T1_POSTPONE) - 1) begin
      reached++;
      if (debt_at_sre > int'(REVIEW_T1_POSTPONE) - 2)
        fail($sformatf(
             "%s: attempt %0d, SRE at %0d tCK into the interval, before bank %0d accrues, with the device owing %0d on it, above the limit minus two",
             name,
             attempt,
             review_interval_pos(
                 sre_tck
             ),
             last_bank,
             debt_at_sre
             ));
    end

    // Stay, exit, and let the channel run past two boundaries
    review_wait_tck(sre_tck + REVIEW_T1_STAY_TCK);
    set_ref_ctrl(ref_value, from, to);
    wait_every_channel(CMD_SRX, from, 4000, seen);
    if (!seen) fail($sformatf("%s: attempt %0d, self-refresh not left", name, attempt));
    srx_tck = ddr_tck[0];
    $display("%s: attempt %0d, stay of %0d tCK, bank %0d owing %0d after SRX", name, attempt,
             srx_tck - sre_tck, last_bank, bank_debt[0][last_bank]);
    review_wait_tck(srx_tck + 2 * timing_now[T_REFI]);

    // The next request goes earlier than the target by the mean entry time
    entry_sum += sre_tck - request_tck;
    begin
      longint unsigned lead;
      lead = entry_sum / served;
      request_pos = (lead < target) ? target - lead : 0;
    end
  end

  $display(
      "%s: %0d of %0d requests served, %0d entries between %0d and %0d tCK with bank %0d owing %0d at the request",
      name, served, REVIEW_T1_ATTEMPTS, reached, window_low, window_high, last_bank,
      REVIEW_T1_POSTPONE - 1);
  wait_jobs(1_000_000);
  review_device_peaks(name);
  if (primed == 0) begin
    fail($sformatf(
         "%s: bank %0d never owed %0d at the device when a request was written, so the case was not reached",
         name,
         last_bank,
         REVIEW_T1_POSTPONE - 1
         ));
  end
  if (reached == 0) begin
    fail($sformatf(
         "%s: no entry landed between %0d and %0d tCK after a request with bank %0d owing %0d, so the case was not reached",
         name,
         window_low,
         window_high,
         last_bank,
         REVIEW_T1_POSTPONE - 1
         ));
  end
  power_log_on = 1'b0;
endtask

// ==========================================================================
// T5. Round-robin refresh after a self-refresh stay
// ==========================================================================
// Idle channel, so every refresh should come right at its bank's staggered
// accrual. The ledger's interval starts at the end of the init sequence,
// which lies up to INIT_SLACK after the device's own count starts, and the
// accrual timer stands still from SRE to SRX.
localparam int unsigned REVIEW_T5_SRE_TCK = 800;
localparam int unsigned REVIEW_T5_STAY = 700;
localparam int unsigned REVIEW_T5_SLACK_TCK = 2 * INIT_SLACK + 64;
localparam int unsigned REVIEW_T5_INTERVALS = 3;

task automatic test_review_t5_rr_exit();
  string                  name;
  logic            [31:0] ref_value;
  logic            [31:0] postponed;
  logic            [31:0] forced;
  logic            [31:0] owed;
  longint unsigned        from;
  longint unsigned        to;
  longint unsigned        sre_cycle;
  longint unsigned        sre_tck;
  longint unsigned        srx_tck;
  longint unsigned        refab_tck;
  int                     exit_refab;
  longint unsigned        check_from;
  longint unsigned        check_to;
  longint unsigned        sre_count;
  int                     late;
  int                     checked;
  bit                     seen;
  name = "review T5, round-robin order after self-refresh";
  timing_set.delete();
  ref_value = ref_ctrl_value(1'b1, REF_ROUND, 8, 0, 4);
  start_phase(ref_value);
  power_log(1'b1);
  add_table(0, 34'h0010_0000, 1024, 128);
  enable_engine();
  run_jobs('{new_spec(0, 8, 8, 16, 1'b1)});
  wait_jobs();
  wait_cycles(timing_now[T_REFI] / 2);

  // Counters from here, then the request with banks 0 to 4 refreshed
  reg_write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_CLEAR));
  review_wait_pos(REVIEW_T5_SRE_TCK);
  sre_count = ddr_sre[0];
  set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
  while (ddr_sre[0] == sre_count && cycle - to < timing_now[T_REFI]) @(posedge clk);
  if (ddr_sre[0] == sre_count) fail($sformatf("%s: request not served", name));
  sre_cycle = cycle;
  $display("%s: SRE at %0d tCK into the interval", name, review_interval_pos(ddr_tck[0]));
  wait_cycles(REVIEW_T5_STAY);
  set_ref_ctrl(ref_value, from, to);
  wait_every_channel(CMD_SRX, from, 4000, seen);
  if (!seen) fail($sformatf("%s: self-refresh not left", name));
  sre_tck = review_tck_of(power_events[0][find_event(0, CMD_SRE, sre_cycle-8)].cycle);
  srx_tck = review_tck_of(power_events[0][find_event(0, CMD_SRX, from)].cycle);
  $display("%s: SRX at %0d tCK into the interval, %0d tCK after SRE", name, review_interval_pos(
           srx_tck), srx_tck - sre_tck);

  // Every accrual after the exit refresh is met by its REFPB
  check_from = srx_tck + timing_now[T_XSR] + timing_now[T_RFCAB] + REVIEW_T5_SLACK_TCK;
  check_to   = srx_tck + REVIEW_T5_INTERVALS * timing_now[T_REFI];
  review_wait_tck(check_to + REVIEW_T5_SLACK_TCK);
  late    = 0;
  checked = 0;
  for (longint unsigned n = 0; n < 64; n++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      longint unsigned accrual;
      bit              met;
      accrual = longint'(ddr_mrw_tck[0]) + n * timing_now[T_REFI] +
          longint'(b) * timing_now[T_REFI] / NUM_BANKS;
      if (accrual <= sre_tck) continue;
      accrual += srx_tck - sre_tck;
      if (accrual < check_from || accrual > check_to) continue;
      checked++;
      met = 1'b0;
      for (int i = 0; i < power_events[0].size(); i++) begin
        longint unsigned at;
        at = review_tck_of(power_events[0][i].cycle);
        if (power_events[0][i].cmd == CMD_REFPB && power_events[0][i].bank == b &&
              at + 8 >= accrual && at <= accrual + REVIEW_T5_SLACK_TCK)
          met = 1'b1;
      end
      if (!met) begin
        int next;
        next = -1;
        for (int i = 0; i < power_events[0].size(); i++) begin
          if (next < 0 && power_events[0][i].cmd == CMD_REFPB && power_events[0][i].bank == b &&
                review_tck_of(
                  power_events[0][i].cycle
              ) + 8 >= accrual)
            next = i;
        end
        late++;
        fail($sformatf(
             "%s: bank %0d accrues at %0d tCK after SRX and its REFPB came %0d tCK later",
             name,
             b,
             accrual - srx_tck,
             (next < 0) ? -1 : longint'(review_tck_of(
                 power_events[0][next].cycle
             )) - longint'(accrual)
             ));
      end
    end
  end
  $display("%s: %0d accruals checked, %0d without a REFPB within %0d tCK", name, checked, late,
           REVIEW_T5_SLACK_TCK);
  if (checked == 0) fail($sformatf("%s: no accrual in the checked span", name));

  // Counters since the clear
  chan_read(0, CNT_POSTPONED, postponed);
  chan_read(0, CNT_FORCED, forced);
  $display("%s: %0d postponed, %0d forced since the clear", name, postponed, forced);
  if (postponed != 0) fail($sformatf("%s: %0d refreshes postponed", name, postponed));
  if (forced != 0) fail($sformatf("%s: %0d refreshes forced", name, forced));
  // A bank that accrues between SRX and the exit refresh owes two there
  exit_refab = find_event(
      0,
      CMD_REFAB,
      find_event(
          0, CMD_SRX, from
      ) >= 0 ? power_events[0][find_event(
          0, CMD_SRX, from)].cycle : cycle
  );
  refab_tck = (exit_refab >= 0) ? review_tck_of(power_events[0][exit_refab].cycle) : srx_tck;
  if (exit_refab < 0) fail($sformatf("%s: no exit refresh after SRX", name));
  for (int b = 0; b < NUM_BANKS; b++) begin
    int allowed;
    allowed = 1;
    for (longint unsigned n = 0; n < 64; n++) begin
      longint unsigned accrual;
      accrual = longint'(ddr_mrw_tck[0]) + n * timing_now[T_REFI] +
          longint'(b) * timing_now[T_REFI] / NUM_BANKS;
      if (accrual <= sre_tck) continue;
      accrual += srx_tck - sre_tck;
      if (accrual + 8 >= srx_tck && accrual <= refab_tck + REVIEW_T5_SLACK_TCK) allowed++;
    end
    chan_read(0, CNT_MAX_LAG + 4 * b, owed);
    if (owed > 32'(allowed)) begin
      fail($sformatf("%s: bank %0d owed %0d at most, above %0d", name, b, owed, allowed));
    end
  end
  review_device_peaks(name);
  run_jobs('{new_spec(0, 4, 8, 16, 1'b1)});
  wait_jobs();
  power_log_on = 1'b0;
endtask

// ==========================================================================
// T5. Round-robin order catching up after a self-refresh exit
// ==========================================================================
// Round-robin mode, postpone 3 and pull-in 0, idle channel. Power-down is
// allowed late in an interval. The order then stands at the bank after the
// last REFPB before PDE, and the ledger runs on, so the banks from there to
// bank 15 and then bank 0 accrue with no refresh. Self-refresh is requested
// just after bank 0 accrues again. The banks from the order's position up
// have not accrued in the new interval and count one more, so the entry
// pays them, while bank 0 enters owing one. At the exit refresh the order
// stands at a bank that owes nothing and is not the next to accrue, so it
// must move past the paid banks to bank 0. The REFPBs after the exit
// refresh must then go to bank 0 and up in bank order, the banks owing at
// the exit one tpbR2pbR apart, and every later accrual is met by its REFPB.
// When behind, the order stands at the next bank to accrue with every bank
// before it owing. The banks owing at the exit refresh still go first, from
// bank 0, and the banks that accrue after it follow in the next round.
// Accrual times are those of the REFPBs before PDE, moved on by the stay.
localparam int unsigned REVIEW_T5_PD_BANK = 11;
localparam int unsigned REVIEW_T5_PD_IDLE = 8;
localparam int unsigned REVIEW_T5_ORDER_LOW = 6;
localparam int unsigned REVIEW_T5_BEHIND = 4;
localparam int unsigned REVIEW_T5_CATCH_SLACK_TCK = 64;

task automatic review_t5_order_phase(bit behind);
  string                  name;
  logic            [31:0] ref_value;
  logic            [31:0] owed;
  longint unsigned        from;
  longint unsigned        to;
  longint unsigned        mark;
  longint unsigned        refpb_tck     [MAX_BANKS];
  longint unsigned        stagger;
  longint unsigned        sre_tck;
  longint unsigned        srx_tck;
  longint unsigned        refab_tck;
  longint unsigned        request_tck;
  longint unsigned        queue_end;
  longint unsigned        counted;
  int                     pending;
  int                     index;
  int                     pde;
  int                     sre;
  int                     srx;
  int                     refab;
  int                     position;
  int                     expect_bank;
  int                     owing_at_exit;
  int                     served;
  int                     late;
  int                     checked;
  int                     paid          [MAX_BANKS];
  longint unsigned        first_refpb   [        $];
  bit                     seen;
  bit                     reached;
  name = behind ? "review T5, round-robin order behind owing banks after self-refresh" :
      "review T5, round-robin order catching up after self-refresh";
  timing_set.delete();
  ref_value = ref_ctrl_value(1'b1, REF_ROUND, 3, 0, 4);
  start_phase(ref_value);
  power_log(1'b1);
  add_table(0, 34'h0010_0000, 1024, 128);
  enable_engine();
  run_jobs('{new_spec(0, 8, 8, 16, 1'b1)});
  wait_jobs();
  wait_cycles(timing_now[T_REFI]);
  stagger = timing_now[T_REFI] / NUM_BANKS;

  // Power-down allowed from the REFPB of the chosen bank on
  mark = cycle;
  do begin
    index = find_event(0, CMD_REFPB, mark);
    if (index >= 0 && power_events[0][index].bank != int'(REVIEW_T5_PD_BANK)) begin
      mark  = power_events[0][index].cycle + 1;
      index = -1;
    end
    if (index < 0) wait_cycles(1);
  end while (index < 0 && cycle - mark < timing_now[T_REFI]);
  if (index < 0) fail($sformatf("%s: no REFPB of bank %0d", name, REVIEW_T5_PD_BANK));
  reg_write(REG_REF_IDLE, REVIEW_T5_PD_IDLE);
  wait_every_channel(CMD_PDE, mark, timing_now[T_REFI], seen);
  pde = find_event(0, CMD_PDE, mark);
  if (pde < 0) begin
    fail($sformatf("%s: power-down not entered", name));
    return;
  end

  // The order's position and the accrual times, from the REFPBs before PDE
  position = -1;
  for (int b = 0; b < NUM_BANKS; b++) begin
    int last;
    last = -1;
    for (int i = 0; i < pde; i++)
    if (power_events[0][i].cmd == CMD_REFPB && power_events[0][i].bank == b) last = i;
    refpb_tck[b] = (last >= 0) ? review_tck_of(power_events[0][last].cycle) : 0;
  end
  for (int i = pde; i >= 0 && position < 0; i--)
    if (power_events[0][i].cmd == CMD_REFPB) position = (power_events[0][i].bank + 1) % NUM_BANKS;

  // Banks from the position up accrue in power-down, one interval on
  for (int b = position; b < NUM_BANKS && b > 0; b++) refpb_tck[b] += timing_now[T_REFI];
  $display("%s: PDE in cycle %0d with the order at bank %0d", name, power_events[0][pde].cycle,
           position);

  // The request just after bank 0 accrues in the next interval, or late
  // enough that the order's bank accrues again before the exit refresh
  if (position < int'(REVIEW_T5_ORDER_LOW)) begin
    fail($sformatf("%s: PDE with the order at bank %0d, so the case was not reached", name, position
         ));
    return;
  end
  review_wait_tck(
      refpb_tck[behind?position-REVIEW_T5_BEHIND : 0] + timing_now[T_REFI] + stagger / 2);
  if (count_events(
          0, CMD_PDX, power_events[0][pde].cycle
      ) != 0 || count_events(
          0, CMD_REFPB, power_events[0][pde].cycle
      ) != 0)
    fail($sformatf("%s: the channel left power-down or refreshed before the request", name));
  set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
  reg_write(REG_REF_IDLE, 0);
  request_tck = review_tck_of(to);
  wait_every_channel(CMD_SRE, from, timing_now[T_REFI], seen);
  sre = find_event(0, CMD_SRE, from);
  if (sre < 0) begin
    fail($sformatf("%s: request not served", name));
    return;
  end
  sre_tck = review_tck_of(power_events[0][sre].cycle);
  foreach (paid[b]) paid[b] = 0;
  for (int i = pde; i < sre; i++)
    if (power_events[0][i].cmd == CMD_REFPB) paid[power_events[0][i].bank]++;
  $display(
      "%s: request %0d tCK after bank 0 accrued, SRE %0d tCK later, REFPBs for the entry per bank:%s",
      name, request_tck - refpb_tck[0] - timing_now[T_REFI], sre_tck - request_tck, paid_text(paid
      ));

  // Stay, exit, and two intervals of round-robin refresh
  wait_cycles(REVIEW_T5_STAY);
  set_ref_ctrl(ref_value, from, to);
  wait_every_channel(CMD_SRX, from, 4000, seen);
  srx = find_event(0, CMD_SRX, from);
  if (srx < 0) begin
    fail($sformatf("%s: self-refresh not left", name));
    return;
  end
  srx_tck = review_tck_of(power_events[0][srx].cycle);
  review_wait_tck(srx_tck + 2 * timing_now[T_REFI]);
  refab = find_event(0, CMD_REFAB, power_events[0][srx].cycle);
  if (refab < 0) begin
    fail($sformatf("%s: no exit refresh", name));
    return;
  end
  refab_tck = review_tck_of(power_events[0][refab].cycle);

  // Banks owing at the exit and their first REFPB after it
  owing_at_exit = 0;
  first_refpb.delete();
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (refpb_tck[b] + timing_now[T_REFI] < sre_tck ||
        refpb_tck[b] + timing_now[T_REFI] + srx_tck - sre_tck <= refab_tck) begin
      int first;
      first = -1;
      owing_at_exit++;
      for (int i = refab + 1; i < power_events[0].size() && first < 0; i++)
      if (power_events[0][i].cmd == CMD_REFPB && power_events[0][i].bank == b) first = i;
      first_refpb.push_back((first < 0) ? ddr_tck[0] : review_tck_of(power_events[0][first].cycle));
    end
  end

  // The case: at the exit refresh the order stands at a paid bank, and
  // bank 0 owes. Ahead of the order's bank's accrual the order must move
  // past the paid banks. When behind, every bank before the order's bank
  // owes, and the order stands at the next bank to accrue.
  reached = paid[0] == 0;
  for (int b = position; b < NUM_BANKS; b++) if (paid[b] == 0) reached = 1'b0;
  if (behind ? owing_at_exit < position :
      refpb_tck[position] + timing_now[T_REFI] + srx_tck - sre_tck <= refab_tck)
    reached = 1'b0;
  if (!reached)
    fail($sformatf(
         "%s: at the exit refresh the order stands at bank %0d with %0d banks owing, so the case was not reached",
         name,
         position,
         owing_at_exit
         ));

  // Every bank owing at the exit refreshed at once, one tpbR2pbR apart
  first_refpb.sort();
  foreach (first_refpb[k]) begin
    if (first_refpb[k] > refab_tck + timing_now[T_RFCAB] + (k + 1) * timing_now[T_PBR2PBR] +
        REVIEW_T5_CATCH_SLACK_TCK)
      fail($sformatf(
           "%s: of %0d banks owing at the exit refresh, number %0d was refreshed %0d tCK after it, more than %0d",
           name,
           owing_at_exit,
           k + 1,
           first_refpb[k] - refab_tck,
           timing_now[T_RFCAB] + (k + 1) * timing_now[T_PBR2PBR] + REVIEW_T5_CATCH_SLACK_TCK
           ));
  end

  // Order: bank 0 and up, one bank after another
  expect_bank = 0;
  served      = 0;
  for (int i = refab + 1; i < power_events[0].size() && served < 2 * NUM_BANKS; i++) begin
    if (power_events[0][i].cmd != CMD_REFPB) continue;
    if (power_events[0][i].bank != expect_bank) begin
      fail($sformatf(
           "%s: REFPB %0d after the exit refresh went to bank %0d, bank %0d expected",
           name,
           served,
           power_events[0][i].bank,
           expect_bank
           ));
      break;
    end
    served++;
    expect_bank = (expect_bank + 1) % NUM_BANKS;
  end
  if (served < 2 * NUM_BANKS)
    fail($sformatf(
         "%s: %0d REFPBs in bank order after the exit refresh, %0d expected",
         name,
         served,
         2 * NUM_BANKS
         ));

  // Lag: every accrual after the catch-up met by its REFPB. The catch-up
  // takes one tpbR2pbR for each bank owing at the exit refresh and for each
  // accrual after that refresh until it ends.
  pending   = owing_at_exit;
  queue_end = refab_tck + timing_now[T_RFCAB];
  counted   = refab_tck;
  while (pending > 0) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int n = 1; n < 6; n++) begin
        longint unsigned accrual;
        accrual = refpb_tck[b] + n * timing_now[T_REFI];
        if (accrual > sre_tck) accrual += srx_tck - sre_tck;
        if (accrual > counted && accrual <= queue_end) pending++;
      end
    end
    counted = queue_end;
    pending--;
    queue_end += timing_now[T_PBR2PBR];
  end
  $display("%s: catch-up expected to end %0d tCK after the exit refresh", name,
           queue_end - refab_tck);
  queue_end += stagger;
  late    = 0;
  checked = 0;
  for (int b = 0; b < NUM_BANKS; b++) begin
    for (int n = 1; n < 6; n++) begin
      longint unsigned accrual;
      bit              met;
      accrual = refpb_tck[b] + n * timing_now[T_REFI];
      if (accrual > sre_tck) accrual += srx_tck - sre_tck;
      if (accrual < queue_end || accrual + REVIEW_T5_CATCH_SLACK_TCK > ddr_tck[0]) continue;
      checked++;
      met = 1'b0;
      for (int i = refab + 1; i < power_events[0].size(); i++) begin
        longint unsigned at;
        at = review_tck_of(power_events[0][i].cycle);
        if (power_events[0][i].cmd == CMD_REFPB && power_events[0][i].bank == b &&
            at + REVIEW_T5_CATCH_SLACK_TCK >= accrual && at <= accrual + REVIEW_T5_CATCH_SLACK_TCK)
          met = 1'b1;
      end
      if (!met) begin
        late++;
        if (late <= 4)
          fail($sformatf(
               "%s: bank %0d accrues %0d tCK after the exit refresh with no REFPB within %0d tCK",
               name,
               b,
               accrual - refab_tck,
               REVIEW_T5_CATCH_SLACK_TCK
               ));
      end
    end
  end
  $display(
      "%s: %0d banks owing at the exit refresh, %0d REFPBs in order from bank 0, %0d later accruals checked, %0d late",
      name, owing_at_exit, served, checked, late);
  if (late > 4) fail($sformatf("%s: %0d accruals late in all", name, late));
  if (checked == 0) fail($sformatf("%s: no accrual in the checked span", name));
  for (int b = 0; b < NUM_BANKS; b++) begin
    chan_read(0, CNT_MAX_LAG + 4 * b, owed);
    if (owed > 3) fail($sformatf("%s: bank %0d owed %0d at most, above the limit", name, b, owed));
  end
  review_device_peaks(name);
  run_jobs('{new_spec(0, 4, 8, 16, 1'b1)});
  wait_jobs();
  power_log_on = 1'b0;
endtask

task automatic test_review_t5_rr_catch_up();
  review_t5_order_phase(1'b0);
endtask

task automatic test_review_t5_rr_behind();
  review_t5_order_phase(1'b1);
endtask

function automatic string paid_text(int paid[MAX_BANKS]);
  string text;
  text = "";
  for (int b = 0; b < NUM_BANKS; b++) text = {text, $sformatf(" %0d", paid[b])};
  return text;
endfunction

// ==========================================================================
// T2. Watermark drains against a read queue past the age cap
// ==========================================================================
// Refresh is off, so the scheduling bound applies to every read, and the
// device's lag check is off with it. Updates go to rows 1024 and up, whose
// DRAM rows no job reads, so no read waits on a write and every drain is a
// watermark drain. Each round pushes writes until the write queue reaches
// the high watermark and then waits for the drain to end.
//
// Section 7.2 lets a drain start a read piece only once the drain hold has
// expired, and then only pieces past the age cap until every marked piece
// has issued. Pieces in progress go on in any case. The hold count runs only
// in drain cycles and restarts after the last marked piece, so the drain
// cycles since then bound it from above. The first piece after an expiry
// starts at least three cycles after it and at most REVIEW_T2_EXPIRY_LEAD.
// Pieces queued and past the age cap within that span may be marked, and
// those past it at its start and queued through it are.
localparam int unsigned REVIEW_T2_ROUNDS = 24;
localparam int unsigned REVIEW_T2_JUDGED = 5;
localparam int unsigned REVIEW_T2_ROUND_WAIT = 20_000;
localparam int unsigned REVIEW_T2_TOP_UPS = 4;
localparam int unsigned REVIEW_T2_PIECE_BURSTS = MAX_REC_BURSTS;
localparam int unsigned REVIEW_T2_RETURN = 16;
localparam int unsigned REVIEW_T2_HIGH = 48;
localparam int unsigned REVIEW_T2_LOW = 16;
localparam int unsigned REVIEW_T2_AGE_CAP = 256;
localparam int unsigned REVIEW_T2_EXPIRY_LEAD = 64;
localparam int unsigned REVIEW_T2_EXPIRY_LAG = 3;

// Drain cycles from cycle from to cycle to, both included
function automatic longint unsigned review_drain_cycles(longint unsigned from, longint unsigned to);
  longint unsigned total;
  total = 0;
  foreach (review_drains[i]) begin
    longint unsigned first;
    longint unsigned last;
    first = (review_drains[i].start > from) ? review_drains[i].start : from;
    last  = (review_drains[i].stop == 0 || review_drains[i].stop > to) ? to : review_drains[i].stop;
    if (last >= first) total += last - first + 1;
  end
  return total;
endfunction

// Drain whose cycles hold the grant of a command seen at the PHY in cycle
// at, with the pick of the cycle before also made under the drain
function automatic int review_drain_of(longint unsigned at);
  foreach (review_drains[i]) begin
    if (at >= review_drains[i].start + 2 &&
        (review_drains[i].stop == 0 || at <= review_drains[i].stop + 1))
      return i;
  end
  return -1;
endfunction

task automatic review_t2_push(table_info t, int unsigned bursts, ref int unsigned next_row);
  longint unsigned addr [$];
  logic    [255:0] data [$];
  logic    [ 31:0] strb [$];
  byte unsigned    bytes[];
  while (addr.size() < bursts) begin
    random_record(t.dim, bytes);
    for (int k = 0; k < t.bursts && addr.size() < bursts; k++) begin
      logic [255:0] beat;
      for (int i = 0; i < 32; i++) beat[8*i+:8] = bytes[32*k+i];
      addr.push_back(t.base + 32 * (longint'(next_row) * t.stride + k));
      data.push_back(beat);
      strb.push_back('1);
    end
    next_row = (next_row == t.rows - 1) ? 1024 : next_row + 1;
  end
  window_beats(addr, data, strb, t.bursts);
  u_win.wait_idle();
endtask

task automatic test_review_t2_drain_repeat();
  string           name;
  table_info       t;
  int unsigned     pool         [ $];
  job_spec         specs        [ $];
  longint unsigned hold;
  longint unsigned piece_tck;
  longint unsigned write_tck;
  longint unsigned service;
  longint unsigned bound;
  longint unsigned log_start;
  longint unsigned restart_low;
  longint unsigned marks_end;
  longint unsigned first_drain;
  int unsigned     next_row;
  longint unsigned first_expiry;
  int              expiries;
  int              judged;
  int              broken;
  int              aged;
  int              over;
  int              returned;
  int              drain_pieces [];
  int              drain_writes [];
  name = "review T2, repeated watermark drains against aged reads";
  timing_set.delete();
  review_track_on = 1'b1;
  start_phase(ref_ctrl_value(1'b0, REF_ALL_BANK, 8, 8, 4));
  device_timing(T_REFI, LAG_OFF_TCK);
  reg_write(REG_SCHED_WMARK, (32'(REVIEW_T2_LOW) << 8) | 32'(REVIEW_T2_HIGH));
  review_wmark_high = REVIEW_T2_HIGH;
  review_wmark_low  = REVIEW_T2_LOW;
  add_table(0, 34'h0010_0000, 2048, 128);
  t = tables[0];
  enable_engine();
  for (int r = 0; r < 1024; r++) pool.push_back(r);
  for (int i = 0; i < 2; i++) begin
    specs.push_back(new_spec(0, 64, 24, 48, i[0]));
    specs[i].row_pool = pool;
  end
  run_jobs(specs);
  while (ddr_reads[0] < 2000) wait_cycles(16);

  hold = 8 * WQ_DEPTH;
  // Wait bound with refresh off, so its refresh term is zero
  piece_tck = timing_now[T_RCD] + (REVIEW_T2_PIECE_BURSTS - 1) * timing_now[T_CCD_L] +
      timing_now[T_RTP];
  piece_tck = (piece_tck > timing_now[T_RAS]) ? piece_tck : timing_now[T_RAS];
  piece_tck += timing_now[T_RP];
  piece_tck = (piece_tck > timing_now[T_RC]) ? piece_tck : timing_now[T_RC];
  write_tck = timing_now[T_RCD] + timing_now[T_WR];
  write_tck = (write_tck > timing_now[T_RAS]) ? write_tck : timing_now[T_RAS];
  write_tck += timing_now[T_RP];
  write_tck = (write_tck > timing_now[T_RC]) ? write_tck : timing_now[T_RC];
  service = ((RQ_DEPTH + 1) * piece_tck + WQ_DEPTH * write_tck + 1) / 2 + 8;
  bound = REVIEW_T2_AGE_CAP + service + hold;
  $display("%s: piece miss %0d tCK, write miss %0d tCK, service %0d, wait bound %0d cycles", name,
           piece_tck, write_tck, service, bound);
  next_row  = 1024;
  log_start = latency_log.size();
  review_columns.delete();
  review_log_on = 1'b1;
  first_drain   = review_drains.size();

  // Rounds
  for (int round = 0; round < REVIEW_T2_ROUNDS; round++) begin
    int              drains;
    longint unsigned start;
    if (jobs_checked == jobs.size()) begin
      fail($sformatf("%s: the jobs ended before round %0d", name, round));
      break;
    end
    drains = review_drains.size();
    for (int n = 0; n < int'(REVIEW_T2_TOP_UPS) && review_drains.size() == drains; n++) begin
      review_t2_push(t, (review_wq < REVIEW_T2_HIGH) ? REVIEW_T2_HIGH - review_wq : 1, next_row);
      wait_cycles(2);
    end
    if (review_drains.size() == drains) begin
      fail($sformatf("%s: round %0d, the write queue never reached the high watermark", name, round
           ));
      break;
    end
    start = cycle;
    while (review_drain_r && cycle - start < REVIEW_T2_ROUND_WAIT) @(posedge clk);
    if (review_drain_r) begin
      fail($sformatf(
           "%s: round %0d, the drain did not end in %0d cycles", name, round, REVIEW_T2_ROUND_WAIT
           ));
      break;
    end
  end
  wait_cycles(4);
  review_log_on = 1'b0;

  // Every read issued in a drain, against the drain hold
  drain_pieces  = new[review_drains.size()];
  drain_writes  = new[review_drains.size()];
  foreach (drain_pieces[d]) begin
    drain_pieces[d] = 0;
    drain_writes[d] = 0;
  end
  // No read is past the age cap, and the count stays at zero, until the
  // first piece has waited that long
  restart_low = (review_pieces.size() != 0) ? review_pieces[0].accepted + REVIEW_T2_AGE_CAP : 0;
  marks_end   = 0;
  first_expiry = 0;
  expiries    = 0;
  foreach (review_columns[i]) begin
    review_column_t  c;
    review_piece_t   p;
    int              d;
    longint unsigned counted;
    longint unsigned early;
    longint unsigned late;
    c = review_columns[i];
    d = review_drain_of(c.cycle);
    if (d < 0) continue;
    if (c.cmd == CMD_WR) begin
      drain_writes[d]++;
      continue;
    end
    if (c.piece < 0) begin
      fail($sformatf(
           "%s: RD with tag %0d in cycle %0d names no accepted piece", name, c.tag, c.cycle));
      continue;
    end
    // A piece in progress is never held, so only the first RD of a piece counts
    p = review_pieces[c.piece];
    if (p.first_rd != c.cycle) continue;
    drain_pieces[d]++;
    if (c.cycle - p.accepted <= REVIEW_T2_AGE_CAP) begin
      fail($sformatf(
           "%s: drain from cycle %0d started a piece in cycle %0d only %0d cycles after its acceptance",
           name,
           review_drains[d].start,
           c.cycle,
           c.cycle - p.accepted
           ));
    end
    // marks_end is all ones while a marked piece is still queued at the end
    // of the log, so the lag is taken from the cycle to avoid an overflow
    if (c.cycle - REVIEW_T2_EXPIRY_LAG <= marks_end) continue;

    // A new expiry, so the count must have reached the drain hold
    counted = review_drain_cycles(restart_low, c.cycle - REVIEW_T2_EXPIRY_LAG);
    if (counted < hold) begin
      fail($sformatf(
           "%s: drain from cycle %0d started a piece in cycle %0d after %0d drain cycles since the hold count restarted, below the drain hold of %0d",
           name,
           review_drains[d].start,
           c.cycle,
           counted,
           hold
           ));
    end
    expiries++;
    if (first_expiry == 0) first_expiry = c.cycle;

    // Pieces that may be marked, and the restart after those that must be
    early       = c.cycle - REVIEW_T2_EXPIRY_LEAD;
    late        = c.cycle - REVIEW_T2_EXPIRY_LAG;
    marks_end   = c.cycle;
    restart_low = early;
    foreach (review_pieces[k]) begin
      review_piece_t q;
      q = review_pieces[k];
      if (q.accepted + REVIEW_T2_AGE_CAP > late || (q.last_rd != 0 && q.last_rd < early)) continue;
      marks_end = (q.last_rd == 0) ? '1 : (q.last_rd > marks_end) ? q.last_rd : marks_end;
      if (q.accepted + REVIEW_T2_AGE_CAP + 2 <= early && q.last_rd > late + 2 &&
          q.last_rd - 2 > restart_low)
        restart_low = q.last_rd - 2;
    end
  end

  judged = 0;
  broken = 0;
  for (int d = int'(first_drain); d < review_drains.size(); d++) begin
    $display("%s: drain from cycle %0d to %0d, %0d WRs, %0d pieces started", name,
             review_drains[d].start, review_drains[d].stop, drain_writes[d], drain_pieces[d]);
    if (first_expiry != 0 && review_drains[d].start > first_expiry) judged++;
    if (drain_pieces[d] != 0) broken++;
  end
  $display("%s: %0d drains, %0d after the first expiry, %0d starting pieces, %0d expiries", name,
           review_drains.size() - first_drain, judged, broken, expiries);
  if (expiries == 0)
    fail($sformatf("%s: the drain hold never expired, so the case was not reached", name));
  if (judged < int'(REVIEW_T2_JUDGED))
    fail($sformatf(
         "%s: only %0d drains after the hold's expiry, %0d needed", name, judged, REVIEW_T2_JUDGED
         ));

  // Read waits over the rounds, against the scheduling bound
  wait_jobs(2_000_000);
  aged     = 0;
  over     = 0;
  returned = 0;
  for (int i = int'(log_start); i < latency_log.size(); i++) begin
    if (latency_log[i].channel != 0) continue;
    returned++;
    if (latency_log[i].elapsed > REVIEW_T2_AGE_CAP + REVIEW_T2_RETURN) aged++;
    if (latency_log[i].elapsed > bound + REVIEW_T2_RETURN) begin
      over++;
      if (over <= 4) begin
        fail($sformatf(
             "%s: piece returned in cycle %0d after %0d cycles, bound %0d plus %0d for the return",
             name,
             latency_log[i].cycle,
             latency_log[i].elapsed,
             bound,
             REVIEW_T2_RETURN
             ));
      end
    end
  end
  review_track_on = 1'b0;
  $display("%s: %0d pieces returned, %0d past the age cap, %0d past the bound of %0d", name,
           returned, aged, over, bound);
  if (over > 4) fail($sformatf("%s: %0d pieces past the bound in all", name, over));
  if (aged == 0)
    fail($sformatf("%s: no piece waited past the age cap, so the case was not reached", name));
endtask

// ==========================================================================
// Selection
// ==========================================================================
task automatic run_review_test(string name);
  case (name)
    "review_t1_srx_bank15":   test_review_t1_srx_bank15();
    "review_t5_rr_exit":      test_review_t5_rr_exit();
    "review_t5_rr_catch_up":  test_review_t5_rr_catch_up();
    "review_t5_rr_behind":    test_review_t5_rr_behind();
    "review_t2_drain_repeat": test_review_t2_drain_repeat();
    "init_wait":              test_init_wait();
    "fallback_age":           test_fallback_age();
    "forced_round_robin":     test_forced_round_robin();
    "forced_per_bank":        test_forced_per_bank();
    default:                  $fatal(1, "unknown test %s", name);
  endcase
endtask
