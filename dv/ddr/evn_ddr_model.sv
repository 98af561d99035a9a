// ============================================================================
// evn_ddr_model.sv : behavioral LPDDR-class device behind one channel
// ============================================================================

module evn_ddr_model
  import evn_pkg::*;
  import evn_ddr_pkg::*;
#(
    parameter int NUM_BANKS    = 16,
    parameter int READ_LATENCY = 12,
    parameter int CHANNEL      = 0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic     [           1:0] i_cmd_valid,
    input  phy_cmd_t [           1:0] i_cmd,
    input  logic                      i_wr_valid,
    input  logic     [    LINE_W-1:0] i_wr_data,
    input  logic     [LINE_BYTES-1:0] i_wr_mask,
    output logic                      o_rd_valid,
    output logic     [ROB_LINE_W-1:0] o_rd_tag,
    output logic     [    LINE_W-1:0] o_rd_data
);

  localparam int BANKS_PER_GROUP = NUM_BANKS / NUM_BANK_GROUPS;
  localparam int COMMAND_CODES = 16;
  localparam longint NEVER = -(longint'(1) <<< 40);

  // ==========================================================================
  // State
  // ==========================================================================
  typedef enum int {
    POWER_ACTIVE,
    POWER_DOWN,
    POWER_SELF_REFRESH
  } power_e;

  // A bank closed by auto-precharge keeps close_time, the clock at which its
  // precharge starts, so it still counts as open for refresh and self-refresh
  // entry until then.
  typedef struct {
    bit               open;
    logic [ROW_W-1:0] row;
    longint           act_time;
    longint           pre_time;
    longint           close_time;
    longint           rd_time;
    longint           wr_time;
    longint           refresh_time;
  } bank_t;

  typedef struct {
    longint unsigned       due;
    logic [ROB_LINE_W-1:0] tag;
    logic [LINE_W-1:0]     data;
  } read_t;

  bank_t                        banks                 [      NUM_BANKS];
  power_e                       power;
  longint                       act_window            [              $];
  longint                       last_act_time;
  longint                       rd_group_time         [NUM_BANK_GROUPS];
  longint                       wr_group_time         [NUM_BANK_GROUPS];
  longint                       last_rd_time;
  longint                       refab_time;
  longint                       preab_time;
  longint                       pde_time;
  longint                       pdx_time;
  longint                       sre_time;
  longint                       srx_time;
  longint                       mrw_time;
  int                           timing                [   TIMING_COUNT];
  longint unsigned              cycle;
  int                           column_commands;

  logic            [LINE_W-1:0] memory                [longint unsigned];
  read_t                        read_queue            [              $];
  bit                           write_owed;
  bit                           write_owed_next;
  bit                           write_target;
  longint unsigned              write_key;

  bit                           lag_armed;
  longint                       lag_boundary;
  longint                       self_refresh_due;
  int                           debt                  [      NUM_BANKS];
  bit                           lag_late              [      NUM_BANKS];

  // ==========================================================================
  // Counters read by testbenches
  // ==========================================================================
  longint unsigned              command_count         [  COMMAND_CODES];
  longint unsigned              refresh_count         [      NUM_BANKS];
  longint unsigned              self_refresh_count    [      NUM_BANKS];
  int                           max_debt              [      NUM_BANKS];
  longint unsigned              busy_count;
  int                           error_count;
  int                           rule_errors           [     RULE_COUNT];
  bit                           expect_errors;

  // ==========================================================================
  // Knobs
  // ==========================================================================
  // Each RD adds a latency drawn from this range to READ_LATENCY. Returns
  // stay in RD order, so a long draw also holds back the reads behind it.
  int unsigned                  extra_latency_min = 0;
  int unsigned                  extra_latency_max = 0;

  string                        instance_name;

  initial begin
    instance_name = $sformatf("%m");
    error_count   = 0;
    expect_errors = 1'b0;
    foreach (rule_errors[i]) rule_errors[i] = 0;
    clear_state();
  end

  // ==========================================================================
  // Testbench calls
  // ==========================================================================
  function automatic void set_timing(int index, int value);
    if (index < 0 || index >= TIMING_COUNT) begin
      $error("%s: timing index %0d out of range", instance_name, index);
      return;
    end
    timing[index] = value;
  endfunction

  // Starts the refresh-lag check now, for a testbench that runs no MRW.
  function automatic void init_done();
    arm_lag(2 * longint'(cycle));
  endfunction

  function automatic void set_expect_errors(bit on);
    expect_errors = on;
  endfunction

  function automatic logic [LINE_W-1:0] peek(logic [BG_W-1:0] bg, logic [BA_W-1:0] ba,
                                             logic [ROW_W-1:0] row, logic [COL_W-1:0] col);
    longint unsigned key;
    key = memory_key(flat_bank(bg, ba), row, col);
    return memory.exists(key) ? memory[key] : '0;
  endfunction

  function automatic void poke(logic [BG_W-1:0] bg, logic [BA_W-1:0] ba, logic [ROW_W-1:0] row,
                               logic [COL_W-1:0] col, logic [LINE_W-1:0] data);
    memory[memory_key(flat_bank(bg, ba), row, col)] = data;
  endfunction

  // Inverts the stored bits set in bits, for tests of the record check
  function automatic void flip(logic [BG_W-1:0] bg, logic [BA_W-1:0] ba, logic [ROW_W-1:0] row,
                               logic [COL_W-1:0] col, logic [LINE_W-1:0] bits);
    longint unsigned key;
    key = memory_key(flat_bank(bg, ba), row, col);
    memory[key] = (memory.exists(key) ? memory[key] : '0) ^ bits;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic void violation(rule_e rule, string detail);
    error_count++;
    rule_errors[rule]++;
    if (expect_errors) begin
      $display("%s: expected violation of %s: %s", instance_name, rule_name(rule), detail);
    end else begin
      $error("%s: %s violated: %s", instance_name, rule_name(rule), detail);
    end
  endfunction

  function automatic int flat_bank(logic [BG_W-1:0] bg, logic [BA_W-1:0] ba);
    return int'(bg) * BANKS_PER_GROUP + (int'(ba) % BANKS_PER_GROUP);
  endfunction

  function automatic longint unsigned memory_key(int bank, logic [ROW_W-1:0] row,
                                                 logic [COL_W-1:0] col);
    return (longint'(bank) << (ROW_W + COL_W)) | (longint'(row) << COL_W) | longint'(col);
  endfunction

  function automatic string bank_text(int bank);
    return $sformatf("bg %0d ba %0d", bank / BANKS_PER_GROUP, bank % BANKS_PER_GROUP);
  endfunction

  // Flags a command issued less than the rule's timing value after an earlier one.
  function automatic void check_gap(rule_e rule, longint from, longint now, string what);
    if (now - from < longint'(timing[rule])) begin
      violation(rule, $sformatf(
                "%s at tCK %0d is %0d tCK after tCK %0d, needs %0d",
                what,
                now,
                now - from,
                from,
                timing[rule]
                ));
    end
  endfunction

  function automatic bit bank_busy_open(int bank, longint now);
    return banks[bank].open || banks[bank].close_time > now;
  endfunction

  function automatic bit bank_in_refresh(int bank, longint now);
    return now - banks[bank].refresh_time < longint'(timing[T_RFCPB]);
  endfunction

  function automatic void clear_timers();
    foreach (banks[b]) begin
      banks[b].open         = 1'b0;
      banks[b].row          = '0;
      banks[b].act_time     = NEVER;
      banks[b].pre_time     = NEVER;
      banks[b].close_time   = NEVER;
      banks[b].rd_time      = NEVER;
      banks[b].wr_time      = NEVER;
      banks[b].refresh_time = NEVER;
    end
    foreach (rd_group_time[g]) begin
      rd_group_time[g] = NEVER;
      wr_group_time[g] = NEVER;
    end
    act_window.delete();
    power            = POWER_ACTIVE;
    last_act_time    = NEVER;
    last_rd_time     = NEVER;
    refab_time       = NEVER;
    preab_time       = NEVER;
    pde_time         = NEVER;
    pdx_time         = NEVER;
    sre_time         = NEVER;
    srx_time         = NEVER;
    mrw_time         = NEVER;
    lag_armed        = 1'b0;
    lag_boundary     = NEVER;
    self_refresh_due = NEVER;
    foreach (debt[b]) begin
      debt[b]     = 0;
      lag_late[b] = 1'b0;
    end
  endfunction

  // Reset empties the memory and the read pipe and returns the timing table
  // to its reset values, as the engine's own table does.
  function automatic void clear_state();
    clear_timers();
    memory.delete();
    read_queue.delete();
    write_owed      = 1'b0;
    write_owed_next = 1'b0;
    write_target    = 1'b0;
    write_key       = 0;
    cycle           = 0;
    busy_count      = 0;
    foreach (timing[i]) timing[i] = TIMING_RESET[i];
    foreach (command_count[i]) command_count[i] = 0;
    foreach (refresh_count[b]) begin
      refresh_count[b]      = 0;
      self_refresh_count[b] = 0;
      max_debt[b]           = 0;
    end
  endfunction

  // ==========================================================================
  // Refresh lag
  // ==========================================================================
  // The lag count starts at the last MRW of the init sequence, found when the
  // first ACT, RD, WR, refresh or power entry arrives.
  function automatic void arm_lag(longint now);
    if (lag_armed) return;
    lag_armed    = 1'b1;
    lag_boundary = (mrw_time != NEVER ? mrw_time : now) + longint'(timing[T_REFI]);
    foreach (debt[b]) begin
      debt[b]     = 0;
      lag_late[b] = 1'b0;
    end
  endfunction

  // Boundaries keep adding in self-refresh. The device's own refresh pays
  // every bank once per full tREFI since SRE, and at a tie it comes first.
  function automatic void advance_lag(longint now);
    longint step;
    if (!lag_armed) return;
    step = timing[T_REFI] > 0 ? longint'(timing[T_REFI]) : longint'(1);
    forever begin
      if (power == POWER_SELF_REFRESH && self_refresh_due <= now && self_refresh_due <= lag_boundary) begin
        foreach (debt[b]) begin
          self_refresh_count[b]++;
          if (debt[b] > DEBT_FLOOR) debt[b]--;
        end
        self_refresh_due += step;
      end else if (lag_boundary <= now) begin
        foreach (debt[b]) begin
          debt[b]++;
          if (debt[b] > max_debt[b]) max_debt[b] = debt[b];
        end
        lag_boundary += step;
      end else begin
        break;
      end
    end
  endfunction

  function automatic void pay_refresh(int bank);
    refresh_count[bank]++;
    if (lag_armed && debt[bank] > DEBT_FLOOR) debt[bank]--;
  endfunction

  // A bank is reported once per excursion above the limit.
  function automatic void check_lag(longint now);
    if (!lag_armed) return;
    foreach (debt[b]) begin
      if (debt[b] > DEBT_LIMIT && !lag_late[b]) begin
        lag_late[b] = 1'b1;
        violation(RULE_REFRESH_LAG, $sformatf(
                  "%s owes %0d refreshes at tCK %0d", bank_text(b), debt[b], now));
      end else if (debt[b] <= DEBT_LIMIT) begin
        lag_late[b] = 1'b0;
      end
    end
  endfunction

  // ==========================================================================
  // Command checks and effects
  // ==========================================================================
  function automatic void activate_window(longint now, string what);
    check_gap(RULE_TRRD, last_act_time, now, what);
    if (act_window.size() >= 4 && now - act_window[act_window.size() - 4] < longint'(timing[T_FAW])) begin
      violation(RULE_TFAW, $sformatf(
                "%s at tCK %0d is the fifth ACT or REFPB since tCK %0d, window %0d",
                what,
                now,
                act_window[act_window.size()-4],
                timing[T_FAW]
                ));
    end
    act_window.push_back(now);
    if (act_window.size() > 4) void'(act_window.pop_front());
    last_act_time = now;
  endfunction

  function automatic void precharge_checks(int bank, longint now, string what);
    check_gap(RULE_TRAS, banks[bank].act_time, now, what);
    check_gap(RULE_TRTP, banks[bank].rd_time, now, what);
    check_gap(RULE_TWR, banks[bank].wr_time, now, what);
  endfunction

  function automatic void column(phy_cmd_t command, int bank, longint now, string what);
    bit is_read;
    int group;
    column_commands++;
    is_read = (command.cmd == CMD_RD);
    group   = int'(command.bg);
    if (column_commands > 1) begin
      violation(RULE_COLUMN_RATE, $sformatf(
                "%s at tCK %0d is the second RD or WR of its cycle", what, now));
    end

    // Bank state
    if (bank_in_refresh(bank, now)) begin
      violation(RULE_BANK_REFRESH, $sformatf(
                "%s at tCK %0d during REFPB of tCK %0d", what, now, banks[bank].refresh_time));
    end else if (!banks[bank].open) begin
      violation(RULE_COLUMN_CLOSED, $sformatf("%s at tCK %0d", what, now));
    end else begin
      check_gap(RULE_TRCD, banks[bank].act_time, now, what);
    end

    // Column spacing
    for (int g = 0; g < NUM_BANK_GROUPS; g++) begin
      if (is_read) begin
        check_gap(g == group ? RULE_TCCD_L : RULE_TCCD_S, rd_group_time[g], now, what);
        check_gap(g == group ? RULE_TWTR_L : RULE_TWTR_S, wr_group_time[g], now, what);
      end else begin
        check_gap(g == group ? RULE_TCCD_L : RULE_TCCD_S, wr_group_time[g], now, what);
      end
    end
    if (!is_read) check_gap(RULE_TRTW, last_rd_time, now, what);

    // Data
    if (is_read) begin
      read_t           entry;
      longint unsigned key;
      key       = memory_key(bank, banks[bank].row, command.col);
      entry.due = cycle + longint'(READ_LATENCY) - 1;
      if (extra_latency_max > extra_latency_min) begin
        entry.due += longint'($urandom_range(extra_latency_max, extra_latency_min));
      end else begin
        entry.due += longint'(extra_latency_min);
      end
      entry.tag  = command.tag;
      entry.data = (banks[bank].open && memory.exists(key)) ? memory[key] : '0;
      read_queue.push_back(entry);
      banks[bank].rd_time = now;
      rd_group_time[group] = now;
      last_rd_time = now;
    end else begin
      write_owed_next      = 1'b1;
      write_target         = banks[bank].open;
      write_key            = memory_key(bank, banks[bank].row, command.col);
      banks[bank].wr_time  = now;
      wr_group_time[group] = now;
    end

    // Auto-precharge
    if (command.ap && banks[bank].open) begin
      longint start;
      start = now + (is_read ? longint'(timing[T_RTP]) : longint'(timing[T_WR]));
      if (banks[bank].act_time + longint'(timing[T_RAS]) > start) begin
        start = banks[bank].act_time + longint'(timing[T_RAS]);
      end
      banks[bank].open       = 1'b0;
      banks[bank].close_time = start;
      banks[bank].pre_time   = start;
    end
  endfunction

  function automatic void execute(phy_cmd_t command, longint now);
    int    bank;
    string what;
    bank = flat_bank(command.bg, command.ba);
    what = command.cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_REFPB} ?
        $sformatf("%s %s", command.cmd.name(), bank_text(bank)) : command.cmd.name();
    if (int'(command.cmd) < COMMAND_CODES) command_count[command.cmd]++;
    if (command.cmd == CMD_NOP) return;

    if ((command.cmd == CMD_ACT && $isunknown(
            command.row
        )) || (command.cmd inside {CMD_RD, CMD_WR} && $isunknown(
            {command.col, command.ap}
        )) || (command.cmd == CMD_RD && $isunknown(
            command.tag
        ))) begin
      violation(RULE_UNKNOWN, $sformatf(
                "%s at tCK %0d carries an unknown row, column or tag", what, now));
    end

    if (NUM_BANKS == 8 && command.ba[1] &&
        command.cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_REFPB}) begin
      violation(RULE_BANK_ADDRESS, $sformatf(
                "%s at tCK %0d has ba %0d in an 8-bank build", command.cmd.name(), now, command.ba
                ));
    end

    // Commands that hold off every other command
    check_gap(RULE_TRFCAB, refab_time, now, what);
    check_gap(RULE_TXP, pdx_time, now, what);
    check_gap(RULE_TXSR, srx_time, now, what);
    check_gap(RULE_TMRW, mrw_time, now, what);

    // Power state
    if (power == POWER_DOWN && command.cmd != CMD_PDX) begin
      violation(RULE_POWER_STATE, $sformatf("%s at tCK %0d in power-down", what, now));
    end else if (power == POWER_SELF_REFRESH && command.cmd != CMD_SRX) begin
      violation(RULE_POWER_STATE, $sformatf("%s at tCK %0d in self-refresh", what, now));
    end else if (power != POWER_DOWN && command.cmd == CMD_PDX) begin
      violation(RULE_POWER_STATE, $sformatf("PDX at tCK %0d outside power-down", now));
    end else if (power != POWER_SELF_REFRESH && command.cmd == CMD_SRX) begin
      violation(RULE_POWER_STATE, $sformatf("SRX at tCK %0d outside self-refresh", now));
    end

    case (command.cmd)
      CMD_ACT: begin
        if (banks[bank].open) violation(RULE_ACT_OPEN, $sformatf("%s at tCK %0d", what, now));
        check_gap(RULE_TRC, banks[bank].act_time, now, what);
        check_gap(RULE_TRP, banks[bank].pre_time, now, what);
        check_gap(RULE_TRPAB, preab_time, now, what);
        check_gap(RULE_TRFCPB, banks[bank].refresh_time, now, what);
        activate_window(now, what);
        banks[bank].open       = 1'b1;
        banks[bank].row        = command.row;
        banks[bank].act_time   = now;
        banks[bank].close_time = NEVER;
      end

      CMD_RD, CMD_WR: column(command, bank, now, what);

      CMD_PRE: begin
        if (bank_in_refresh(bank, now)) begin
          violation(RULE_BANK_REFRESH, $sformatf(
                    "%s at tCK %0d during REFPB of tCK %0d", what, now, banks[bank].refresh_time));
        end else if (!banks[bank].open) begin
          violation(RULE_PRE_CLOSED, $sformatf("%s at tCK %0d", what, now));
        end else begin
          precharge_checks(bank, now, what);
          banks[bank].open     = 1'b0;
          banks[bank].pre_time = now;
        end
      end

      CMD_PREAB: begin
        bit refreshing;
        refreshing = 1'b0;
        foreach (banks[b]) begin
          if (bank_in_refresh(b, now)) begin
            refreshing = 1'b1;
          end else if (banks[b].open) begin
            precharge_checks(b, now, $sformatf("PREAB closing %s", bank_text(b)));
          end
          banks[b].open = 1'b0;
        end
        if (refreshing)
          violation(RULE_BANK_REFRESH, $sformatf("PREAB at tCK %0d during a REFPB", now));
        preab_time = now;
      end

      CMD_REFAB: begin
        bit refreshing;
        bit any_open;
        refreshing = 1'b0;
        any_open   = 1'b0;
        foreach (banks[b]) begin
          if (bank_in_refresh(b, now)) refreshing = 1'b1;
          else if (bank_busy_open(b, now)) any_open = 1'b1;
        end
        if (refreshing)
          violation(RULE_BANK_REFRESH, $sformatf("REFAB at tCK %0d during a REFPB", now));
        if (any_open) violation(RULE_REFAB_OPEN, $sformatf("REFAB at tCK %0d", now));
        check_gap(RULE_TRPAB, preab_time, now, what);
        refab_time = now;
        foreach (banks[b]) pay_refresh(b);
      end

      CMD_REFPB: begin
        longint other_time;
        other_time = NEVER;
        if (bank_busy_open(bank, now))
          violation(RULE_REFPB_OPEN, $sformatf("%s at tCK %0d", what, now));
        check_gap(RULE_TRP, banks[bank].pre_time, now, what);
        check_gap(RULE_TRPAB, preab_time, now, what);
        check_gap(RULE_TRFCPB, banks[bank].refresh_time, now, what);
        foreach (banks[b]) begin
          if (b != bank && banks[b].refresh_time > other_time) other_time = banks[b].refresh_time;
        end
        check_gap(RULE_TPBR2PBR, other_time, now, what);
        activate_window(now, what);
        banks[bank].refresh_time = now;
        pay_refresh(bank);
      end

      CMD_SRE: begin
        bit any_open;
        bit refreshing;
        any_open   = 1'b0;
        refreshing = 1'b0;
        foreach (banks[b]) begin
          if (bank_in_refresh(b, now)) refreshing = 1'b1;
          else if (bank_busy_open(b, now)) any_open = 1'b1;
        end
        if (refreshing)
          violation(RULE_BANK_REFRESH, $sformatf("SRE at tCK %0d during a REFPB", now));
        if (any_open) violation(RULE_SRE_OPEN, $sformatf("SRE at tCK %0d", now));
        power            = POWER_SELF_REFRESH;
        sre_time         = now;
        self_refresh_due = now + (timing[T_REFI] > 0 ? longint'(timing[T_REFI]) : longint'(1));
      end

      CMD_SRX: begin
        check_gap(RULE_TSR, sre_time, now, what);
        power    = POWER_ACTIVE;
        srx_time = now;
      end

      CMD_PDE: begin
        power    = POWER_DOWN;
        pde_time = now;
      end

      CMD_PDX: begin
        check_gap(RULE_TCKE, pde_time, now, what);
        power    = POWER_ACTIVE;
        pdx_time = now;
      end

      CMD_MRW: mrw_time = now;

      // A device reset drops bank state and restarts the init sequence, but
      // the contents are kept to avoid masking a missing table load.
      CMD_RESET: clear_timers();

      default: violation(RULE_COMMAND_CODE, $sformatf("code %0d at tCK %0d", command.cmd, now));
    endcase
  endfunction

  // ==========================================================================
  // Write data
  // ==========================================================================
  function automatic void accept_write_data();
    if (i_wr_valid && !write_owed) begin
      violation(RULE_WRITE_DATA, $sformatf(
                "write data in cycle %0d without a WR in the cycle before", cycle));
    end else if (!i_wr_valid && write_owed) begin
      violation(RULE_WRITE_DATA, $sformatf(
                "no write data in cycle %0d for the WR of the cycle before", cycle));
    end else if (i_wr_valid && $isunknown(i_wr_mask)) begin
      violation(RULE_UNKNOWN, $sformatf("write mask unknown in cycle %0d", cycle));
    end else if (i_wr_valid && write_target) begin
      logic [LINE_W-1:0] line;
      line = memory.exists(write_key) ? memory[write_key] : '0;
      for (int i = 0; i < LINE_BYTES; i++) begin
        if (i_wr_mask[i]) line[8*i+:8] = i_wr_data[8*i+:8];
      end
      if ($isunknown(line)) begin
        violation(RULE_UNKNOWN, $sformatf(
                  "write data unknown in an enabled byte in cycle %0d", cycle));
      end
      memory[write_key] = line;
    end
    write_owed      = 1'b0;
    write_owed_next = 1'b0;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_state();
      o_rd_valid <= 1'b0;
      o_rd_tag   <= '0;
      o_rd_data  <= '0;
    end else begin
      column_commands = 0;

      if ($isunknown(i_wr_valid)) begin
        violation(RULE_UNKNOWN, $sformatf("write data valid unknown in cycle %0d", cycle));
      end else begin
        accept_write_data();
      end

      if ($isunknown(i_cmd_valid)) begin
        violation(RULE_UNKNOWN, $sformatf("command valid unknown in cycle %0d", cycle));
      end else begin
        for (int slot = 0; slot < 2; slot++) begin
          longint now;
          now = 2 * longint'(cycle) + longint'(slot);
          if (i_cmd_valid[slot] && $isunknown(
                  {i_cmd[slot].cmd, i_cmd[slot].bg, i_cmd[slot].ba}
              )) begin
            violation(RULE_UNKNOWN, $sformatf("command or bank unknown at tCK %0d", now));
          end else if (i_cmd_valid[slot]) begin
            if (i_cmd[slot].cmd inside {CMD_ACT, CMD_RD, CMD_WR, CMD_REFAB, CMD_REFPB, CMD_SRE,
                                        CMD_PDE}) begin
              arm_lag(now);
            end
            advance_lag(now);
            execute(i_cmd[slot], now);
          end else begin
            advance_lag(now);
          end
          check_lag(now);
        end
      end

      write_owed = write_owed_next;
      if (column_commands != 0) busy_count++;

      if (read_queue.size() != 0 && read_queue[0].due <= cycle) begin
        read_t entry;
        entry = read_queue.pop_front();
        o_rd_valid <= 1'b1;
        o_rd_tag   <= entry.tag;
        o_rd_data  <= entry.data;
      end else begin
        o_rd_valid <= 1'b0;
      end

      cycle++;
    end
  end

  final begin
    $display(
        "%s (CHANNEL %0d): %0d RD, %0d WR, %0d ACT, %0d REFAB, %0d REFPB, %0d busy cycles, %0d errors",
        instance_name, CHANNEL, command_count[CMD_RD], command_count[CMD_WR],
        command_count[CMD_ACT], command_count[CMD_REFAB], command_count[CMD_REFPB], busy_count,
        error_count);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  initial begin
    assert (NUM_BANKS == 8 || NUM_BANKS == 16)
    else $fatal(1, "ddr model: NUM_BANKS %0d is not 8 or 16", NUM_BANKS);
    assert (READ_LATENCY >= 1)
    else $fatal(1, "ddr model: READ_LATENCY %0d is below one cycle", READ_LATENCY);
  end

endmodule
