// ============================================================================
// tb_ddr.sv : self-test of the behavioral LPDDR device model
// ============================================================================

module tb_ddr #(
    parameter int NUM_BANKS    = 16,
    parameter int READ_LATENCY = 12
);
  import evn_pkg::*;
  import evn_ddr_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int BANKS_PER_GROUP = NUM_BANKS / NUM_BANK_GROUPS;
  localparam longint WATCHDOG = 200_000;
  localparam int LONG_REFI = 1_000_000;
  localparam int LAG_REFI = 1_000;
  localparam int LAG_RFCAB = 10;
  localparam int DRAIN = 2 * READ_LATENCY + 20;
  localparam int RETURN_SLACK = 8;

  // Timing reset values of interface.rst 7.3, in tCK
  localparam int TRCD = 15;
  localparam int TRP = 15;
  localparam int TRAS = 34;
  localparam int TRC = 48;
  localparam int TRTP = 6;
  localparam int TWR = 28;
  localparam int TRRD = 4;
  localparam int TFAW = 20;
  localparam int TCCD_S = 2;
  localparam int TCCD_L = 4;
  localparam int TWTR_S = 10;
  localparam int TWTR_L = 16;
  localparam int TRTW = 8;
  localparam int TRFCAB = 280;
  localparam int TRFCPB = 140;
  localparam int TPBR2PBR = 72;
  localparam int TRPAB = 17;
  localparam int TXP = 6;
  localparam int TXSR = 288;
  localparam int TCKE = 6;
  localparam int TSR = 12;
  localparam int TMRW = 8;
  localparam int TREFI = 3120;

  // Refresh lag limits of interface.rst 7.4
  localparam int LAG_LIMIT = 8;
  localparam int LAG_FLOOR = -8;

  // Variants run for each timing rule, in timing_e order
  localparam int TIMING_VARIANTS[TIMING_COUNT] = '{
      2,
      5,
      2,
      1,
      2,
      2,
      3,
      2,
      2,
      3,
      1,
      1,
      2,
      2,
      2,
      1,
      3,
      2,
      2,
      1,
      1,
      2,
      0
  };

  typedef struct {
    phy_cmd_t          command;
    bit                check_data;
    bit                loose_time;
    logic [LINE_W-1:0] data;
  } planned_t;

  typedef struct {
    logic [LINE_W-1:0]     data;
    logic [LINE_BYTES-1:0] mask;
  } beat_t;

  typedef struct {
    logic [ROB_LINE_W-1:0] tag;
    longint                due;
    bit                    check_data;
    bit                    loose_time;
    logic [LINE_W-1:0]     data;
  } return_t;

  // ==========================================================================
  // Clock, reset and model
  // ==========================================================================
  // One time unit per device clock: an engine cycle holds slot 0 and slot 1.
  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic     [           1:0] cmd_valid = '0;
  phy_cmd_t [           1:0] cmd = '0;
  logic                      wr_valid = 1'b0;
  logic     [    LINE_W-1:0] wr_data = '0;
  logic     [LINE_BYTES-1:0] wr_mask = '0;
  logic                      rd_valid;
  logic     [ROB_LINE_W-1:0] rd_tag;
  logic     [    LINE_W-1:0] rd_data;

  always #1 clk = ~clk;

  evn_ddr_model #(
      .NUM_BANKS   (NUM_BANKS),
      .READ_LATENCY(READ_LATENCY)
  ) ddr (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_cmd_valid(cmd_valid),
      .i_cmd      (cmd),
      .i_wr_valid (wr_valid),
      .i_wr_data  (wr_data),
      .i_wr_mask  (wr_mask),
      .o_rd_valid (rd_valid),
      .o_rd_tag   (rd_tag),
      .o_rd_data  (rd_data)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  planned_t              plan            [longint];
  beat_t                 beats           [longint];
  return_t               returns         [         $];
  longint                cycle;
  longint                engine_cycles;
  int                    reset_edges;
  bit                    reset_noise;
  int                    next_tag;
  logic     [LINE_W-1:0] returned        [int];
  int                    last_tag;

  longint                seen_count      [        16];
  longint                seen_refresh    [ NUM_BANKS];
  longint                seen_busy;

  int                    errors;
  int                    checks;
  int                    cases;
  int                    planted;
  longint                returns_checked;
  int                    snap_rules      [RULE_COUNT];
  int                    snap_errors;

  initial begin
    cycle           = 0;
    engine_cycles   = 0;
    reset_edges     = 0;
    reset_noise     = 1'b0;
    next_tag        = 0;
    last_tag        = 0;
    errors          = 0;
    checks          = 0;
    cases           = 0;
    planted         = 0;
    returns_checked = 0;
    clear_seen();
  end

  // ==========================================================================
  // Check helpers
  // ==========================================================================
  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  function automatic void clear_seen();
    foreach (seen_count[i]) seen_count[i] = 0;
    foreach (seen_refresh[b]) seen_refresh[b] = 0;
    seen_busy = 0;
  endfunction

  function automatic void snap();
    foreach (snap_rules[i]) snap_rules[i] = ddr.rule_errors[i];
    snap_errors = ddr.error_count;
  endfunction

  // Expects exactly count violations of rule and none of any other rule.
  function automatic void expect_rule(string name, int rule, int count);
    int delta;
    int total;
    delta = ddr.rule_errors[rule] - snap_rules[rule];
    total = ddr.error_count - snap_errors;
    check(delta == count && total == count, $sformatf(
          "%s: %0d violations of %s and %0d in all, expected %0d and %0d",
          name,
          delta,
          rule_name(
              rule_e'(rule)
          ),
          total,
          count,
          count
          ));
    for (int i = 0; i < RULE_COUNT; i++) begin
      if (i != rule && ddr.rule_errors[i] != snap_rules[i]) begin
        $display("  %s: unexpected %0d of %s", name, ddr.rule_errors[i] - snap_rules[i], rule_name(
                 rule_e'(i)));
      end
    end
  endfunction

  function automatic void expect_silent(string name);
    int total;
    total = ddr.error_count - snap_errors;
    check(total == 0, $sformatf("%s: %0d violations, expected none", name, total));
    for (int i = 0; i < RULE_COUNT; i++) begin
      if (ddr.rule_errors[i] != snap_rules[i]) begin
        $display("  %s: unexpected %0d of %s", name, ddr.rule_errors[i] - snap_rules[i], rule_name(
                 rule_e'(i)));
      end
    end
  endfunction

  // ==========================================================================
  // Data helpers
  // ==========================================================================
  function automatic logic [LINE_W-1:0] random_line();
    logic [LINE_W-1:0] line;
    for (int i = 0; i < LINE_W / 32; i++) line[32*i+:32] = $urandom();
    return line;
  endfunction

  function automatic logic [LINE_BYTES-1:0] random_mask();
    logic [LINE_BYTES-1:0] mask;
    do mask = $urandom(); while (mask == '0 || mask == '1);
    return mask;
  endfunction

  function automatic logic [LINE_W-1:0] merge(
      logic [LINE_W-1:0] old_line, logic [LINE_W-1:0] new_line, logic [LINE_BYTES-1:0] mask);
    logic [LINE_W-1:0] line;
    line = old_line;
    for (int i = 0; i < LINE_BYTES; i++) begin
      if (mask[i]) line[8*i+:8] = new_line[8*i+:8];
    end
    return line;
  endfunction

  // ==========================================================================
  // Command plan
  // ==========================================================================
  function automatic phy_cmd_t make(cmd_e code, int bg = 0, int ba = 0, int row = 0, int col = 0,
                                    bit ap = 1'b0);
    phy_cmd_t command;
    command     = '0;
    command.cmd = code;
    command.bg  = bg;
    command.ba  = ba;
    command.row = row;
    command.col = col;
    command.ap  = ap;
    return command;
  endfunction

  function automatic void put(longint tck, phy_cmd_t command, bit check_data = 1'b0,
                              logic [LINE_W-1:0] data = '0, bit loose_time = 1'b0);
    planned_t entry;
    if (plan.exists(tck)) begin
      fail($sformatf("two commands planned at tCK %0d", tck));
      return;
    end
    if (rst_n && tck < 2 * (cycle + 1)) begin
      fail($sformatf("command planned at tCK %0d, already past", tck));
      return;
    end
    entry.command    = command;
    entry.check_data = check_data;
    entry.loose_time = loose_time;
    entry.data       = data;
    plan[tck]        = entry;
  endfunction

  function automatic void act(longint tck, int bg, int ba, int row);
    put(tck, make(CMD_ACT, bg, ba, row));
  endfunction

  function automatic void pre(longint tck, int bg, int ba);
    put(tck, make(CMD_PRE, bg, ba));
  endfunction

  function automatic void refpb(longint tck, int bg, int ba);
    put(tck, make(CMD_REFPB, bg, ba));
  endfunction

  function automatic void single(longint tck, cmd_e code);
    put(tck, make(code));
  endfunction

  function automatic void mrw(longint tck, int address, int operand);
    put(tck, make(CMD_MRW, 0, 0, (address << 8) | operand));
  endfunction

  function automatic void rd(longint tck, int bg, int ba, int col, bit ap = 1'b0,
                             bit check_data = 1'b0, logic [LINE_W-1:0] data = '0,
                             bit loose_time = 1'b0);
    phy_cmd_t command;
    command     = make(CMD_RD, bg, ba, 0, col, ap);
    command.tag = next_tag;
    last_tag    = next_tag;
    next_tag    = (next_tag + 1) % (1 << ROB_LINE_W);
    put(tck, command, check_data, data, loose_time);
  endfunction

  function automatic void beat(longint engine_cycle, logic [LINE_W-1:0] data,
                               logic [LINE_BYTES-1:0] mask = '1);
    if (beats.exists(engine_cycle))
      fail($sformatf("two write beats planned in cycle %0d", engine_cycle));
    beats[engine_cycle] = '{data: data, mask: mask};
  endfunction

  // Data follows the WR by one engine cycle unless with_data is clear.
  function automatic void wr(longint tck, int bg, int ba, int col, bit ap = 1'b0,
                             logic [LINE_W-1:0] data = '0, logic [LINE_BYTES-1:0] mask = '1,
                             bit with_data = 1'b1);
    put(tck, make(CMD_WR, bg, ba, 0, col, ap));
    if (with_data) beat(tck / 2 + 1, data, mask);
  endfunction

  // First tCK that a case may plan with margin.
  function automatic longint base();
    return 2 * (cycle + 2);
  endfunction

  // Waits until every slot up to tck has been executed.
  task automatic run_to(longint tck);
    while (2 * cycle <= tck) @(negedge clk);
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The command of the first cycle after reset may be planned between
  // reset_begin and reset_end.
  task automatic reset_begin();
    @(negedge clk);
    rst_n       = 1'b0;
    reset_noise = 1'b1;
    plan.delete();
    beats.delete();
    @(negedge clk);
    @(negedge clk);
    reset_noise = 1'b0;
  endtask

  task automatic reset_end(int refresh_interval = LONG_REFI);
    @(negedge clk);
    rst_n = 1'b1;
    if (refresh_interval > 0) ddr.set_timing(T_REFI, refresh_interval);
  endtask

  task automatic restart(int refresh_interval = LONG_REFI);
    reset_begin();
    reset_end(refresh_interval);
  endtask

  // ==========================================================================
  // Driver and monitor
  // ==========================================================================
  always @(posedge clk) begin
    longint next;

    engine_cycles++;
    if (engine_cycles > WATCHDOG) $fatal(1, "watchdog: %0d engine cycles", engine_cycles);

    // Monitor of the cycle the model runs now
    if (!rst_n) begin
      if (reset_edges > 0 && rd_valid !== 1'b0) fail("read data valid high during reset");
      reset_edges++;
      returns.delete();
      clear_seen();
    end else begin
      reset_edges = 0;
      for (int slot = 0; slot < 2; slot++) begin
        if (cmd_valid[slot]) begin
          seen_count[cmd[slot].cmd]++;
          if (cmd[slot].cmd == CMD_REFAB) foreach (seen_refresh[b]) seen_refresh[b]++;
          if (cmd[slot].cmd == CMD_REFPB) begin
            seen_refresh[int'(cmd[slot].bg)*BANKS_PER_GROUP+int'(cmd[slot].ba)%BANKS_PER_GROUP]++;
          end
        end
      end
      if ((cmd_valid[0] && cmd[0].cmd inside {CMD_RD, CMD_WR}) ||
          (cmd_valid[1] && cmd[1].cmd inside {CMD_RD, CMD_WR})) begin
        seen_busy++;
      end

      if (rd_valid === 1'b1) begin
        if (returns.size() == 0) begin
          fail($sformatf("read return with tag %0d in cycle %0d, no RD outstanding", rd_tag, cycle
               ));
        end else begin
          return_t expected;
          expected = returns.pop_front();
          returns_checked++;
          returned[int'(rd_tag)] = rd_data;
          check(rd_tag == expected.tag, $sformatf(
                "read return in cycle %0d has tag %0d, expected %0d", cycle, rd_tag, expected.tag));
          if (!expected.loose_time) begin
            check(cycle == expected.due, $sformatf(
                  "read return of tag %0d in cycle %0d, expected %0d",
                  expected.tag,
                  cycle,
                  expected.due
                  ));
          end
          if (expected.check_data) begin
            check(
                rd_data === expected.data, $sformatf(
                "read return of tag %0d: data %h, expected %h", expected.tag, rd_data, expected.data
                ));
          end
        end
      end else if (rd_valid !== 1'b0) begin
        fail($sformatf("read data valid unknown in cycle %0d", cycle));
      end else if (returns.size() != 0 &&
                   returns[0].due + (returns[0].loose_time ? RETURN_SLACK : 0) <= cycle) begin
        fail($sformatf("read return of tag %0d missing in cycle %0d", returns[0].tag, cycle));
        void'(returns.pop_front());
      end
    end

    // Driver of the next cycle
    next = rst_n ? cycle + 1 : 0;
    cycle <= next;
    if (!rst_n && reset_noise) begin
      phy_cmd_t noise;
      noise = make(CMD_ACT, 0, 0, 17'h1ABCD);
      cmd_valid <= 2'b11;
      cmd[0]    <= noise;
      cmd[1]    <= make(CMD_WR, 1, 0, 0, 1);
      wr_valid  <= 1'b1;
      wr_data   <= '1;
      wr_mask   <= '1;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        longint tck;
        tck = 2 * next + slot;
        if (plan.exists(tck)) begin
          cmd_valid[slot] <= 1'b1;
          cmd[slot]       <= plan[tck].command;
          if (plan[tck].command.cmd == CMD_RD) begin
            return_t entry;
            entry.tag        = plan[tck].command.tag;
            entry.due        = next + READ_LATENCY;
            entry.check_data = plan[tck].check_data;
            entry.loose_time = plan[tck].loose_time;
            entry.data       = plan[tck].data;
            returns.push_back(entry);
          end
          if (rst_n) plan.delete(tck);
        end else begin
          cmd_valid[slot] <= 1'b0;
          cmd[slot]       <= '0;
        end
      end
      if (beats.exists(next)) begin
        wr_valid <= 1'b1;
        wr_data  <= beats[next].data;
        wr_mask  <= beats[next].mask;
        if (rst_n) beats.delete(next);
      end else begin
        wr_valid <= 1'b0;
        wr_data  <= '0;
        wr_mask  <= '0;
      end
    end
  end

  // ==========================================================================
  // Legal traffic
  // ==========================================================================
  typedef struct {
    int                bg;
    int                ba;
    int                row;
    int                other_row;
    int                col;
    int                other_col;
    logic [LINE_W-1:0] merged;
    logic [LINE_W-1:0] second;
    logic [LINE_W-1:0] other_data;
  } bank_result_t;

  // One bank's sequence from t: masked writes, reads, auto-precharge, a
  // second row and a REFPB. Ends 224 tCK later.
  function automatic bank_result_t bank_block(longint t, int bank);
    bank_result_t                  result;
    logic         [    LINE_W-1:0] first;
    logic         [    LINE_W-1:0] masked;
    logic         [LINE_BYTES-1:0] mask;
    longint                        rd_ap_close;
    longint                        wr_ap_close;
    longint                        last_close;

    result.bg         = bank / BANKS_PER_GROUP;
    result.ba         = bank % BANKS_PER_GROUP;
    result.row        = 17'h00100 + 3 * bank;
    result.other_row  = result.row ^ 17'h10001;
    result.col        = bank % 2 ? 0 : 3;
    result.other_col  = 63 - bank;
    first             = random_line();
    masked            = random_line();
    mask              = random_mask();
    result.second     = random_line();
    result.other_data = random_line();
    result.merged     = merge(first, masked, mask);

    act(t, result.bg, result.ba, result.row);
    wr(t + TRCD, result.bg, result.ba, result.col, 1'b0, first);
    wr(t + TRCD + TCCD_L, result.bg, result.ba, result.other_col, 1'b0, result.second);
    wr(t + TRCD + 2 * TCCD_L, result.bg, result.ba, result.col, 1'b0, masked, mask);
    rd(t + TRCD + 2 * TCCD_L + TWTR_L, result.bg, result.ba, result.col, 1'b0, 1'b1, result.merged);
    rd(t + 43, result.bg, result.ba, result.other_col, 1'b1, 1'b1, result.second);

    // RD with auto-precharge: closes at the later of RD + tRTP and ACT + tRAS
    rd_ap_close = (t + 43 + TRTP > t + TRAS) ? t + 43 + TRTP : t + TRAS;
    act(rd_ap_close + TRP, result.bg, result.ba, result.other_row);
    wr(rd_ap_close + TRP + TRCD, result.bg, result.ba, result.col, 1'b1, result.other_data);

    // WR with auto-precharge: closes at the later of WR + tWR and ACT + tRAS
    wr_ap_close = rd_ap_close + TRP + TRCD + TWR;
    if (rd_ap_close + TRP + TRAS > wr_ap_close) wr_ap_close = rd_ap_close + TRP + TRAS;
    act(wr_ap_close + TRP, result.bg, result.ba, result.row);
    rd(wr_ap_close + TRP + TRCD, result.bg, result.ba, result.col, 1'b0, 1'b1, result.merged);
    rd(wr_ap_close + TRP + TRCD + TCCD_L, result.bg, result.ba, result.other_col, 1'b0, 1'b1,
       result.second);
    pre(wr_ap_close + TRP + TRAS, result.bg, result.ba);
    act(wr_ap_close + 2 * TRP + TRAS, result.bg, result.ba, result.other_row);
    rd(wr_ap_close + 2 * TRP + TRAS + TRCD, result.bg, result.ba, result.col, 1'b1, 1'b1,
       result.other_data);
    last_close = wr_ap_close + 2 * TRP + 2 * TRAS;
    refpb(last_close + TRP, result.bg, result.ba);
    if (last_close + TRP != t + 220)
      fail($sformatf("bank block ends at +%0d", last_close + TRP - t));
    return result;
  endfunction

  task automatic legal_traffic();
    bank_result_t              results      [      NUM_BANKS];
    longint                    t;
    longint                    init_end;
    longint                    stream;
    logic         [LINE_W-1:0] stream_data  [NUM_BANK_GROUPS];
    int                        count_rd;
    int                        count_wr;
    int                        count_act;
    longint                    last_refresh;

    $display("-- legal traffic, %0d banks, read latency %0d", NUM_BANKS, READ_LATENCY);
    restart(0);
    snap();
    ddr.set_expect_errors(1'b0);

    // Init: MRW entries in slot 0, tMRW apart
    t = base();
    mrw(t, 8'h01, 8'h34);
    mrw(t + TMRW, 8'h02, 8'h1B);
    mrw(t + 2 * TMRW, 8'h0B, 8'h00);
    init_end = t + 2 * TMRW;
    run_to(init_end);
    ddr.init_done();

    // Every bank of the build
    t = init_end + TMRW;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      results[bank] = bank_block(t, bank);
      t += 224;
    end

    // Streams: one WR and one RD per engine cycle across bank groups
    last_refresh = t - 4;
    for (int group = 0; group < NUM_BANK_GROUPS; group++) begin
      act(t + 6 * group, group, 0, 17'h00055);
      stream_data[group] = random_line();
    end
    stream = t + 6 * (NUM_BANK_GROUPS - 1) + TRCD + 1;
    for (int group = 0; group < NUM_BANK_GROUPS; group++) begin
      wr(stream + TCCD_S * group, group, 0, 7, 1'b0, stream_data[group]);
    end
    for (int k = 0; k < 2 * NUM_BANK_GROUPS; k++) begin
      rd(stream + TWTR_L + TCCD_S * k, k % NUM_BANK_GROUPS, 0, 7, 1'b0, 1'b1,
         stream_data[k%NUM_BANK_GROUPS]);
    end
    t = stream + TWTR_L + TCCD_S * (2 * NUM_BANK_GROUPS - 1) + TRTP;

    // PREAB of the four open banks once the last REFPB is over, then REFAB,
    // power-down and self-refresh
    if (t < last_refresh + TRFCPB) t = last_refresh + TRFCPB;
    single(t, CMD_PREAB);
    single(t + TRPAB, CMD_REFAB);
    t += TRPAB + TRFCAB;
    single(t, CMD_PDE);
    single(t + TCKE, CMD_PDX);
    act(t + TCKE + TXP, 0, 0, 17'h00077);
    t += TCKE + TXP;
    pre(t + TRAS, 0, 0);
    t += TRAS + TRP;
    single(t, CMD_SRE);
    single(t + TSR, CMD_SRX);
    t += TSR + TXSR;
    refpb(t, 0, 0);
    act(t + TRFCPB, 0, 0, 17'h00100);
    rd(t + TRFCPB + TRCD, 0, 0, results[0].col, 1'b1, 1'b1, results[0].merged);
    t += TRFCPB + TRCD;
    run_to(t + DRAIN);

    expect_silent("legal traffic");
    check(returns.size() == 0, $sformatf(
          "legal traffic: %0d read returns outstanding", returns.size()));

    // Contents seen through peek
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_result_t r;
      r = results[bank];
      check(ddr.peek(r.bg, r.ba, r.row, r.col) === r.merged, $sformatf(
            "peek bg %0d ba %0d row %h col %0d: masked write not merged", r.bg, r.ba, r.row, r.col
            ));
      check(ddr.peek(r.bg, r.ba, r.row, r.other_col) === r.second, $sformatf(
            "peek bg %0d ba %0d row %h col %0d", r.bg, r.ba, r.row, r.other_col));
      check(ddr.peek(r.bg, r.ba, r.other_row, r.col) === r.other_data, $sformatf(
            "peek bg %0d ba %0d row %h col %0d", r.bg, r.ba, r.other_row, r.col));
    end

    // Bit flips, then flipped back
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_result_t              r;
      logic         [LINE_W-1:0] bits;
      r    = results[bank];
      bits = {8{$urandom}};
      ddr.flip(r.bg, r.ba, r.row, r.col, bits);
      check(ddr.peek(r.bg, r.ba, r.row, r.col) === (r.merged ^ bits), $sformatf(
            "flip bg %0d ba %0d row %h col %0d: stored bits not inverted", r.bg, r.ba, r.row, r.col
            ));
      check(ddr.peek(r.bg, r.ba, r.row, r.other_col) === r.second, $sformatf(
            "flip bg %0d ba %0d row %h col %0d changed another burst", r.bg, r.ba, r.row, r.col));
      ddr.flip(r.bg, r.ba, r.row, r.col, bits);
      check(ddr.peek(r.bg, r.ba, r.row, r.col) === r.merged, $sformatf(
            "flip bg %0d ba %0d row %h col %0d: second flip did not restore it",
            r.bg,
            r.ba,
            r.row,
            r.col
            ));
    end

    // Counters against the commands on the pins
    count_act = 4 * NUM_BANKS + NUM_BANK_GROUPS + 2;
    count_rd  = 5 * NUM_BANKS + 2 * NUM_BANK_GROUPS + 1;
    count_wr  = 4 * NUM_BANKS + NUM_BANK_GROUPS;
    check(
        seen_count[CMD_ACT] == count_act && seen_count[CMD_RD] == count_rd &&
          seen_count[CMD_WR] == count_wr && seen_count[CMD_MRW] == 3,
        $sformatf(
        "legal traffic: %0d ACT %0d RD %0d WR %0d MRW on the pins",
        seen_count[CMD_ACT],
        seen_count[CMD_RD],
        seen_count[CMD_WR],
        seen_count[CMD_MRW]
        ));
    foreach (seen_count[code]) begin
      check(ddr.command_count[code] == seen_count[code], $sformatf(
            "command_count[%0d] is %0d, %0d issued", code, ddr.command_count[code], seen_count[code]
            ));
    end
    foreach (seen_refresh[b]) begin
      check(ddr.refresh_count[b] == seen_refresh[b] && seen_refresh[b] == (b == 0 ? 3 : 2),
            $sformatf(
            "refresh_count[%0d] is %0d, %0d issued", b, ddr.refresh_count[b], seen_refresh[b]));
    end
    check(ddr.busy_count == seen_busy && seen_busy == count_rd + count_wr, $sformatf(
          "busy_count is %0d, %0d cycles with a column command", ddr.busy_count, seen_busy));
    cases++;
  endtask

  // ==========================================================================
  // Timing rules, at the minimum and one tCK short
  // ==========================================================================
  task automatic timing_case(int rule, int variant, bit short_run);
    longint b;
    longint last;
    int     s;
    string  name;

    name = $sformatf(
        "%s variant %0d %s",
        rule_name(
            rule_e'(rule)
        ),
        variant,
        short_run ? "one tCK short" : "at the minimum"
    );
    restart();
    snap();
    ddr.set_expect_errors(short_run);
    s    = short_run ? 1 : 0;
    b    = base();
    last = -1;

    case (rule)
      T_RCD: begin
        act(b, 0, 0, 10);
        if (variant == 0) rd(b + TRCD - s, 0, 0, 1);
        else wr(b + TRCD - s, 0, 0, 1, 1'b0, random_line());
        last = b + TRCD;
      end

      T_RP: begin
        act(b, 0, 0, 10);
        case (variant)
          0: begin
            pre(b + TRAS, 0, 0);
            act(b + TRAS + TRP - s, 0, 0, 11);
            last = b + TRAS + TRP;
          end
          1: begin
            pre(b + TRAS, 0, 0);
            refpb(b + TRAS + TRP - s, 0, 0);
            last = b + TRAS + TRP;
          end
          // Auto-precharge bound by tRAS
          2: begin
            rd(b + TRCD, 0, 0, 2, 1'b1);
            act(b + TRAS + TRP - s, 0, 0, 11);
            last = b + TRAS + TRP;
          end
          // Auto-precharge bound by tWR
          3: begin
            wr(b + TRCD, 0, 0, 2, 1'b1, random_line());
            act(b + TRCD + TWR + TRP - s, 0, 0, 11);
            last = b + TRCD + TWR + TRP;
          end
          // Auto-precharge bound by tRTP
          default: begin
            rd(b + 40, 0, 0, 2, 1'b1);
            act(b + 40 + TRTP + TRP - s, 0, 0, 11);
            last = b + 40 + TRTP + TRP;
          end
        endcase
      end

      T_RAS: begin
        act(b, 0, 0, 10);
        if (variant == 0) pre(b + TRAS - s, 0, 0);
        else single(b + TRAS - s, CMD_PREAB);
        last = b + TRAS;
      end

      // tRC above tRAS + tRP so that tRP is met in the short run
      T_RC: begin
        ddr.set_timing(T_RC, TRAS + TRP + 11);
        act(b, 0, 0, 10);
        pre(b + TRAS, 0, 0);
        act(b + TRAS + TRP + 11 - s, 0, 0, 11);
        last = b + TRAS + TRP + 11;
      end

      T_RTP: begin
        act(b, 0, 0, 10);
        rd(b + 40, 0, 0, 1);
        if (variant == 0) pre(b + 40 + TRTP - s, 0, 0);
        else single(b + 40 + TRTP - s, CMD_PREAB);
        last = b + 40 + TRTP;
      end

      T_WR: begin
        act(b, 0, 0, 10);
        wr(b + TRCD, 0, 0, 1, 1'b0, random_line());
        if (variant == 0) pre(b + TRCD + TWR - s, 0, 0);
        else single(b + TRCD + TWR - s, CMD_PREAB);
        last = b + TRCD + TWR;
      end

      T_RRD: begin
        case (variant)
          0: begin
            act(b, 0, 0, 10);
            act(b + TRRD - s, 1, 0, 10);
          end
          1: begin
            act(b, 0, 0, 10);
            refpb(b + TRRD - s, 1, 0);
          end
          default: begin
            refpb(b, 0, 1);
            act(b + TRRD - s, 1, 0, 10);
          end
        endcase
        last = b + TRRD;
      end

      T_FAW: begin
        act(b, 0, 0, 10);
        act(b + 4, 1, 0, 10);
        act(b + 8, 2, 0, 10);
        act(b + 12, 3, 0, 10);
        if (variant == 0) act(b + TFAW - s, 0, 1, 10);
        else refpb(b + TFAW - s, 1, 1);
        last = b + TFAW;
      end

      T_CCD_S: begin
        act(b, 0, 0, 10);
        act(b + 4, 1, 0, 10);
        if (variant == 0) begin
          rd(b + 21, 0, 0, 1);
          rd(b + 21 + TCCD_S - s, 1, 0, 1);
        end else begin
          wr(b + 21, 0, 0, 1, 1'b0, random_line());
          wr(b + 21 + TCCD_S - s, 1, 0, 1, 1'b0, random_line());
        end
        last = b + 21 + TCCD_S;
      end

      T_CCD_L: begin
        act(b, 0, 0, 10);
        case (variant)
          0: begin
            rd(b + TRCD, 0, 0, 1);
            rd(b + TRCD + TCCD_L - s, 0, 0, 2);
            last = b + TRCD + TCCD_L;
          end
          1: begin
            wr(b + TRCD, 0, 0, 1, 1'b0, random_line());
            wr(b + TRCD + TCCD_L - s, 0, 0, 2, 1'b0, random_line());
            last = b + TRCD + TCCD_L;
          end
          default: begin
            act(b + 4, 0, 1, 10);
            rd(b + 19, 0, 0, 1);
            rd(b + 19 + TCCD_L - s, 0, 1, 1);
            last = b + 19 + TCCD_L;
          end
        endcase
      end

      T_WTR_S: begin
        act(b, 0, 0, 10);
        act(b + 4, 1, 0, 10);
        wr(b + 20, 0, 0, 1, 1'b0, random_line());
        rd(b + 20 + TWTR_S - s, 1, 0, 1);
        last = b + 20 + TWTR_S;
      end

      T_WTR_L: begin
        act(b, 0, 0, 10);
        wr(b + TRCD, 0, 0, 1, 1'b0, random_line());
        rd(b + TRCD + TWTR_L - s, 0, 0, 1);
        last = b + TRCD + TWTR_L;
      end

      T_RTW: begin
        act(b, 0, 0, 10);
        if (variant == 0) begin
          rd(b + TRCD, 0, 0, 1);
          wr(b + TRCD + TRTW - s, 0, 0, 2, 1'b0, random_line());
          last = b + TRCD + TRTW;
        end else begin
          act(b + 4, 1, 0, 10);
          rd(b + 21, 0, 0, 1);
          wr(b + 21 + TRTW - s, 1, 0, 2, 1'b0, random_line());
          last = b + 21 + TRTW;
        end
      end

      T_RFCAB: begin
        single(b, CMD_REFAB);
        if (variant == 0) act(b + TRFCAB - s, 0, 0, 10);
        else single(b + TRFCAB - s, CMD_PDE);
        last = b + TRFCAB;
      end

      T_RFCPB: begin
        refpb(b, 0, 0);
        if (variant == 0) act(b + TRFCPB - s, 0, 0, 10);
        else refpb(b + TRFCPB - s, 0, 0);
        last = b + TRFCPB;
      end

      T_PBR2PBR: begin
        refpb(b, 0, 0);
        refpb(b + TPBR2PBR - s, 1, 0);
        last = b + TPBR2PBR;
      end

      T_RPAB: begin
        act(b, 0, 0, 10);
        single(b + TRAS, CMD_PREAB);
        case (variant)
          0:       act(b + TRAS + TRPAB - s, 0, 0, 11);
          1:       single(b + TRAS + TRPAB - s, CMD_REFAB);
          default: refpb(b + TRAS + TRPAB - s, 0, 0);
        endcase
        last = b + TRAS + TRPAB;
      end

      T_XP: begin
        single(b, CMD_PDE);
        single(b + TCKE, CMD_PDX);
        if (variant == 0) act(b + TCKE + TXP - s, 0, 0, 10);
        else single(b + TCKE + TXP - s, CMD_REFAB);
        last = b + TCKE + TXP;
      end

      T_XSR: begin
        single(b, CMD_SRE);
        single(b + TSR, CMD_SRX);
        if (variant == 0) act(b + TSR + TXSR - s, 0, 0, 10);
        else refpb(b + TSR + TXSR - s, 2, 1);
        last = b + TSR + TXSR;
      end

      T_CKE: begin
        single(b, CMD_PDE);
        single(b + TCKE - s, CMD_PDX);
        last = b + TCKE;
      end

      T_SR: begin
        single(b, CMD_SRE);
        single(b + TSR - s, CMD_SRX);
        last = b + TSR;
      end

      T_MRW: begin
        mrw(b, 8'h01, 8'h34);
        if (variant == 0) act(b + TMRW - s, 0, 0, 10);
        else mrw(b + TMRW - s, 8'h02, 8'h1B);
        last = b + TMRW;
      end

      default: fail($sformatf("no timing case for rule %0d", rule));
    endcase

    run_to(last + DRAIN);
    expect_rule(name, rule, s);
    check(returns.size() == 0, $sformatf("%s: read returns outstanding", name));
    ddr.set_expect_errors(1'b0);
    planted += s;
    cases++;
  endtask

  // ==========================================================================
  // Bank-state rules
  // ==========================================================================
  task automatic state_case(int rule, int variant, int count);
    longint b;
    longint last;
    string  name;

    name = $sformatf("%s variant %0d", rule_name(rule_e'(rule)), variant);
    restart();
    snap();
    ddr.set_expect_errors(1'b1);
    b = base();

    case (rule)
      RULE_ACT_OPEN: begin
        act(b, 0, 0, 10);
        act(b + TRC, 0, 0, 11);
        last = b + TRC;
      end

      RULE_COLUMN_CLOSED: begin
        case (variant)
          0: begin
            rd(b, 0, 0, 1);
            last = b;
          end
          1: begin
            wr(b, 0, 0, 1, 1'b0, random_line());
            last = b;
          end
          // After an explicit PRE
          2: begin
            act(b, 0, 0, 10);
            pre(b + TRAS, 0, 0);
            rd(b + TRAS + TRP, 0, 0, 1);
            last = b + TRAS + TRP;
          end
          // After an auto-precharge
          default: begin
            act(b, 0, 0, 10);
            rd(b + TRCD, 0, 0, 1, 1'b1);
            rd(b + TRCD + TCCD_L, 0, 0, 2);
            last = b + TRCD + TCCD_L;
          end
        endcase
      end

      RULE_PRE_CLOSED: begin
        if (variant == 0) begin
          pre(b, 0, 0);
          last = b;
        end else begin
          act(b, 0, 0, 10);
          rd(b + TRCD, 0, 0, 1, 1'b1);
          pre(b + 50, 0, 0);
          last = b + 50;
        end
      end

      RULE_REFPB_OPEN: begin
        act(b, 0, 0, 10);
        refpb(b + TRC, 0, 0);
        last = b + TRC;
      end

      RULE_REFAB_OPEN: begin
        act(b, 0, 0, 10);
        if (variant == 0) begin
          single(b + TRC, CMD_REFAB);
          last = b + TRC;
        end else begin
          // Auto-precharge of the WR starts at tCK b + 43
          wr(b + TRCD, 0, 0, 1, 1'b1, random_line());
          single(b + TRCD + TWR - 3, CMD_REFAB);
          last = b + TRCD + TWR;
        end
      end

      RULE_BANK_REFRESH: begin
        refpb(b, 0, 0);
        case (variant)
          0:       single(b + 20, CMD_PREAB);
          1:       single(b + 20, CMD_REFAB);
          default: single(b + 20, CMD_SRE);
        endcase
        last = b + 20;
      end

      RULE_POWER_STATE: begin
        case (variant)
          0: begin
            single(b, CMD_PDE);
            act(b + 8, 0, 0, 10);
            last = b + 8;
          end
          1: begin
            single(b, CMD_SRE);
            act(b + 20, 0, 0, 10);
            last = b + 20;
          end
          2: begin
            single(b, CMD_PDX);
            last = b;
          end
          default: begin
            single(b, CMD_SRX);
            last = b;
          end
        endcase
      end

      // tCCD_S at one tCK so that only the rate rule applies
      RULE_COLUMN_RATE: begin
        ddr.set_timing(T_CCD_S, 1);
        act(b, 0, 0, 10);
        act(b + 4, 1, 0, 10);
        rd(b + 20, 0, 0, 1);
        rd(b + 21, 1, 0, 1, 1'b0, 1'b0, '0, 1'b1);
        last = b + 21;
      end

      RULE_WRITE_DATA: begin
        case (variant)
          0: begin
            act(b, 0, 0, 10);
            wr(b + TRCD, 0, 0, 1, 1'b0, '0, '1, 1'b0);
            last = b + TRCD;
          end
          1: begin
            beat(b / 2 + 2, random_line());
            last = b + 4;
          end
          // Data two cycles late: one missing beat and one stray
          default: begin
            act(b, 0, 0, 10);
            wr(b + TRCD, 0, 0, 1, 1'b0, '0, '1, 1'b0);
            beat((b + TRCD) / 2 + 2, random_line());
            last = b + TRCD + 4;
          end
        endcase
      end

      default: begin
        fail($sformatf("no bank-state case for rule %0d", rule));
        last = b;
      end
    endcase

    run_to(last + DRAIN);
    expect_rule(name, rule, count);
    check(returns.size() == 0, $sformatf("%s: read returns outstanding", name));
    ddr.set_expect_errors(1'b0);
    planted += count;
    cases++;
  endtask

  // ==========================================================================
  // Refresh lag
  // ==========================================================================
  task automatic lag_case();
    longint start;
    longint t;
    int     refreshes;

    $display("-- refresh lag, tREFI %0d tCK", LAG_REFI);
    restart(LAG_REFI);
    ddr.set_timing(T_RFCAB, LAG_RFCAB);
    snap();
    ddr.set_expect_errors(1'b0);

    // End of init: one MRW, then nothing but the clock
    start = base();
    mrw(start, 8'h01, 8'h34);
    run_to(start);
    ddr.init_done();

    // Eight missed intervals are tolerated
    run_to(start + LAG_LIMIT * LAG_REFI + LAG_REFI / 2);
    expect_silent("eight missed tREFI intervals");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      check(ddr.max_debt[bank] == LAG_LIMIT, $sformatf(
            "bank %0d: max_debt %0d after eight intervals, expected %0d",
            bank,
            ddr.max_debt[bank],
            LAG_LIMIT
            ));
    end

    // The ninth is a missed deadline for every bank
    ddr.set_expect_errors(1'b1);
    run_to(start + (LAG_LIMIT + 1) * LAG_REFI + LAG_REFI / 2);
    expect_rule("ninth missed tREFI interval", RULE_REFRESH_LAG, NUM_BANKS);
    planted += NUM_BANKS;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      check(ddr.max_debt[bank] == LAG_LIMIT + 1, $sformatf(
            "bank %0d: max_debt %0d after nine intervals, expected %0d",
            bank,
            ddr.max_debt[bank],
            LAG_LIMIT + 1
            ));
    end

    // Pay back the nine, then four beyond the floor
    snap();
    refreshes = (LAG_LIMIT + 1) - LAG_FLOOR + 4;
    t = base();
    for (int i = 0; i < refreshes; i++) single(t + i * LAG_RFCAB, CMD_REFAB);
    check(t + refreshes * LAG_RFCAB < start + (LAG_LIMIT + 2) * LAG_REFI,
          "refresh lag: REFAB burst crosses a tREFI boundary");
    run_to(t + refreshes * LAG_RFCAB);

    // From the floor, boundary 10 + j leaves a debt of floor + 1 + j, so the
    // first report is at boundary 10 + LAG_LIMIT - LAG_FLOOR.
    run_to(start + (9 + LAG_LIMIT - LAG_FLOOR) * LAG_REFI + LAG_REFI / 2);
    expect_silent("debt from the floor up to the limit");
    run_to(start + (10 + LAG_LIMIT - LAG_FLOOR) * LAG_REFI + LAG_REFI / 2);
    expect_rule("debt from the floor past the limit", RULE_REFRESH_LAG, NUM_BANKS);
    planted += NUM_BANKS;
    ddr.set_expect_errors(1'b0);
    cases++;
  endtask

  // ==========================================================================
  // Refresh lag in self-refresh
  // ==========================================================================
  function automatic void expect_debt(string name, int value, longint internal);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      check(ddr.debt[bank] == value, $sformatf(
            "%s: bank %0d owes %0d, expected %0d", name, bank, ddr.debt[bank], value));
      check(ddr.self_refresh_count[bank] == internal, $sformatf(
            "%s: bank %0d has %0d refreshes of its own, expected %0d",
            name,
            bank,
            ddr.self_refresh_count[bank],
            internal
            ));
    end
  endfunction

  // Boundaries fall at start + 1000 k. Every stay's expected debt counts the
  // boundaries up to SRX and one refresh per full tREFI from SRE to SRX.
  task automatic self_refresh_case();
    longint start;

    $display("-- refresh lag in self-refresh, tREFI %0d tCK", LAG_REFI);
    restart(LAG_REFI);
    ddr.set_timing(T_RFCAB, LAG_RFCAB);
    snap();
    ddr.set_expect_errors(1'b0);
    start = base();
    mrw(start, 8'h01, 8'h34);
    run_to(start);
    ddr.init_done();

    // Stays planned ahead: a short one over boundary 1, exactly two tREFI,
    // one tCK short of two tREFI, twelve tREFI from boundary 7, then short
    // ones over boundaries 20 to 24.
    single(start + 900, CMD_SRE);
    single(start + 1100, CMD_SRX);
    single(start + 1500, CMD_SRE);
    single(start + 3500, CMD_SRX);
    single(start + 4100, CMD_SRE);
    single(start + 6099, CMD_SRX);
    single(start + 7000, CMD_SRE);
    single(start + 19000, CMD_SRX);
    for (int k = 20; k < 25; k++) begin
      single(start + 1000 * k - 100, CMD_SRE);
      single(start + 1000 * k + 100, CMD_SRX);
    end

    run_to(start + 1400);
    expect_debt("stay of 200 tCK over a boundary", 1, 0);
    run_to(start + 3900);
    expect_debt("stay of exactly two tREFI", 1, 2);
    run_to(start + 6500);
    expect_debt("stay one tCK short of two tREFI", 3, 3);
    run_to(start + 19050);
    expect_debt("stay of twelve tREFI", 4, 15);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      check(ddr.max_debt[bank] == 4, $sformatf(
            "stay of twelve tREFI: bank %0d max_debt %0d, expected 4", bank, ddr.max_debt[bank]));
    end
    run_to(start + 23500);
    expect_debt("four short stays over boundaries", LAG_LIMIT, 15);
    expect_silent("self-refresh stays up to the limit");

    // One more is a missed deadline for every bank
    ddr.set_expect_errors(1'b1);
    run_to(start + 24500);
    expect_debt("fifth short stay", LAG_LIMIT + 1, 15);
    expect_rule("fifth short stay over a boundary", RULE_REFRESH_LAG, NUM_BANKS);
    planted += NUM_BANKS;
    ddr.set_expect_errors(1'b0);
    cases++;
  endtask

  // ==========================================================================
  // Reset in traffic
  // ==========================================================================
  task automatic reset_case();
    longint              t;
    logic   [LINE_W-1:0] old_first;
    logic   [LINE_W-1:0] old_second;
    logic   [LINE_W-1:0] fresh;
    logic   [LINE_W-1:0] lost;
    int                  tag;

    $display("-- reset in traffic");
    restart();
    snap();
    ddr.set_expect_errors(1'b0);
    old_first  = random_line();
    old_second = random_line();
    fresh      = random_line();

    // Writes, then reads still in flight when reset falls
    t          = base();
    act(t, 0, 0, 17'h00123);
    act(t + TRRD, 1, 0, 17'h00123);
    wr(t + TRCD, 0, 0, 5, 1'b0, old_first);
    wr(t + TRCD + TCCD_L, 0, 0, 6, 1'b0, old_second);
    rd(t + TRCD + TCCD_L + TWTR_L, 0, 0, 5, 1'b0, 1'b1, old_first);
    rd(t + TRCD + 2 * TCCD_L + TWTR_L, 0, 0, 6, 1'b0, 1'b1, old_second);
    rd(t + TRCD + 3 * TCCD_L + TWTR_L, 0, 0, 5, 1'b0, 1'b1, old_first);
    run_to(t + TRCD + 3 * TCCD_L + TWTR_L);
    check(ddr.peek(0, 0, 17'h00123, 5) === old_first, "peek before reset");

    // ACT to the bank left open, in the first cycle after reset
    reset_begin();
    act(0, 0, 0, 17'h00123);
    reset_end();
    t = 0;
    rd(t + TRCD, 0, 0, 6);
    tag = last_tag;
    returned.delete(tag);
    wr(t + TRCD + TRTW, 0, 0, 5, 1'b0, fresh);
    rd(t + TRCD + TRTW + TWTR_L, 0, 0, 5, 1'b0, 1'b1, fresh);
    run_to(t + TRCD + TRTW + TWTR_L + DRAIN);
    check(returned.exists(tag), "read after reset: no return");
    check(returned.exists(tag) && returned[tag] !== old_second,
          "read after reset returns the data written before it");
    check(ddr.peek(0, 0, 17'h00123, 6) !== old_second,
          "peek after reset shows the data written before it");
    check(returns.size() == 0, "reset case: read returns outstanding");
    expect_silent("reset with reads in flight, ACT in the first cycle");

    // A WR in the last cycle before reset owes no data after it
    t = base();
    lost = random_line();
    act(t, 1, 0, 17'h00200);
    wr(t + TRCD, 1, 0, 9, 1'b0, lost);
    run_to(t + TRCD);
    restart();
    run_to(base() + DRAIN);
    expect_silent("reset with write data owed");
    check(ddr.peek(1, 0, 17'h00200, 9) !== lost, "peek after reset: write of the last cycle kept");
    cases++;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int timing_cases;

    legal_traffic();

    $display("-- timing rules");
    timing_cases = 0;
    for (int rule = 0; rule < TIMING_COUNT; rule++) begin
      for (int variant = 0; variant < TIMING_VARIANTS[rule]; variant++) begin
        timing_case(rule, variant, 1'b0);
        timing_case(rule, variant, 1'b1);
        timing_cases += 2;
      end
    end

    $display("-- bank-state rules");
    state_case(RULE_ACT_OPEN, 0, 1);
    for (int variant = 0; variant < 4; variant++) state_case(RULE_COLUMN_CLOSED, variant, 1);
    state_case(RULE_PRE_CLOSED, 0, 1);
    state_case(RULE_PRE_CLOSED, 1, 1);
    state_case(RULE_REFPB_OPEN, 0, 1);
    state_case(RULE_REFAB_OPEN, 0, 1);
    state_case(RULE_REFAB_OPEN, 1, 1);
    state_case(RULE_BANK_REFRESH, 0, 1);
    state_case(RULE_BANK_REFRESH, 1, 1);
    state_case(RULE_BANK_REFRESH, 2, 1);
    for (int variant = 0; variant < 4; variant++) state_case(RULE_POWER_STATE, variant, 1);
    state_case(RULE_COLUMN_RATE, 0, 1);
    state_case(RULE_WRITE_DATA, 0, 1);
    state_case(RULE_WRITE_DATA, 1, 1);
    state_case(RULE_WRITE_DATA, 2, 2);

    lag_case();
    self_refresh_case();
    reset_case();

    // Summary
    check(timing_cases == 88, $sformatf("%0d timing runs, expected 88", timing_cases));
    check(ddr.error_count == planted, $sformatf(
          "model counted %0d violations, %0d planted", ddr.error_count, planted));
    check(returns_checked > 0, "no read return was checked");
    $display("summary: %0d cases, %0d checks, %0d read returns, %0d planted violations, %0d errors",
             cases, checks, returns_checked, planted, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d checks failed", errors);
    $finish;
  end

endmodule
