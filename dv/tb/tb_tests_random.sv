// ============================================================================
// tb_tests_random.sv : reset under traffic and random job tests
// ============================================================================

// ==========================================================================
// Device read latency and returns owed
// ==========================================================================
int unsigned phy_latency_min;
int unsigned phy_latency_max;
event phy_latency_event;
logic [NUM_CHANNELS-1:0][ROB_LINE_W-1:0] offered_tag;

task automatic set_phy_latency(int unsigned low, int unsigned high);
  phy_latency_min = low;
  phy_latency_max = high;
  ->phy_latency_event;
  #0;
endtask

// ==========================================================================
// Reset with transfers offered on every input
// ==========================================================================
// Every input valid is held high while reset is low, so that a ready which
// follows its valid would show.
task automatic offer_inputs();
  force axil_awvalid = 1'b1;
  force axil_wvalid = 1'b1;
  force axil_arvalid = 1'b1;
  force axil_bready = 1'b1;
  force axil_rready = 1'b1;
  force s_awvalid = 1'b1;
  force s_wvalid = 1'b1;
  force s_arvalid = 1'b1;
  force s_bready = 1'b1;
  force s_rready = 1'b1;
  force m_awready = 1'b1;
  force m_wready = 1'b1;
  force m_arready = 1'b1;
  force m_rvalid = 1'b1;
  force m_bvalid = 1'b1;
  force phy_rd_valid = '1;
  force phy_rd_tag = offered_tag;
endtask

task automatic withdraw_inputs();
  release axil_awvalid;
  release axil_wvalid;
  release axil_arvalid;
  release axil_bready;
  release axil_rready;
  release s_awvalid;
  release s_wvalid;
  release s_arvalid;
  release s_bready;
  release s_rready;
  release m_awready;
  release m_wready;
  release m_arready;
  release m_rvalid;
  release m_bvalid;
  release phy_rd_valid;
  release phy_rd_tag;
endtask

function automatic int unsigned check_quiet_outputs();
  string high;
  high = "";
  if (axil_awready !== 1'b0) high = {high, " register AWREADY"};
  if (axil_wready !== 1'b0) high = {high, " register WREADY"};
  if (axil_arready !== 1'b0) high = {high, " register ARREADY"};
  if (axil_bvalid !== 1'b0) high = {high, " register BVALID"};
  if (axil_rvalid !== 1'b0) high = {high, " register RVALID"};
  if (s_awready !== 1'b0) high = {high, " window AWREADY"};
  if (s_wready !== 1'b0) high = {high, " window WREADY"};
  if (s_arready !== 1'b0) high = {high, " window ARREADY"};
  if (s_bvalid !== 1'b0) high = {high, " window BVALID"};
  if (s_rvalid !== 1'b0) high = {high, " window RVALID"};
  if (m_awvalid !== 1'b0) high = {high, " host AWVALID"};
  if (m_wvalid !== 1'b0) high = {high, " host WVALID"};
  if (m_arvalid !== 1'b0) high = {high, " host ARVALID"};
  if (m_rready !== 1'b0) high = {high, " host RREADY"};
  if (m_bready !== 1'b0) high = {high, " host BREADY"};
  if (phy_cmd_valid !== '0) high = {high, " PHY command valid"};
  if (phy_wr_valid !== '0) high = {high, " PHY write valid"};
  if (irq !== 1'b0) high = {high, " interrupt"};
  if (high != "")
    fail($sformatf("cycle %0d, reset low with every input offered, not low:%s", cycle, high));
  return (high != "");
endfunction

// Outputs are checked at each falling edge after the first rising edge in
// reset. The read returns carry a fresh random tag every cycle.
task automatic reset_with_offers(int unsigned cycles);
  int unsigned bad;
  @(negedge clk);
  rst_n             = 1'b0;
  int_enable_shadow = 1'b0;
  offer_inputs();
  bad = 0;
  repeat (cycles) begin
    foreach (offered_tag[c]) offered_tag[c] = ROB_LINE_W'($urandom);
    @(negedge clk);
    bad += check_quiet_outputs();
  end
  withdraw_inputs();

  // Hold reset one more cycle so that every bus model drives its outputs
  // again. Verilator merges a forced net with the model's output variable,
  // and release leaves the forced value there until the model assigns it.
  @(negedge clk);
  $display("reset held %0d cycles with every input offered, %0d cycles with an output high",
           cycles, bad);
endtask

// ==========================================================================
// Reset values
// ==========================================================================
localparam logic [31:0] SCHED_AGE_RESET = 32'd256;
localparam logic [31:0] SCHED_WMARK_RESET = (32'd16 << 8) | 32'd48;
localparam logic [31:0] HIST_CTRL_RESET = 32'd4;

task automatic check_reset_values(int unsigned table_id);
  logic [31:0] value;
  reg_expect(REG_CTRL, 0);
  reg_expect(REG_STATUS, 0);
  reg_expect(REG_INT_STATUS, 0);
  reg_expect(REG_INT_ENABLE, 0);
  reg_expect(REG_ERROR, 0);
  reg_expect(REG_RING_BASE_LO, 0);
  reg_expect(REG_RING_SIZE, 0);
  reg_expect(REG_RING_HEAD, 0);
  reg_expect(REG_CQ_BASE_LO, 0);
  reg_expect(REG_CQ_SIZE, 0);
  reg_expect(REG_CQ_HEAD, 0);
  reg_expect(REG_CQ_TAIL, 0);
  for (int i = 0; i < 6; i++) reg_expect(REG_MASK_CH0 + 4 * i, 0);
  reg_expect(REG_REF_CTRL, ref_ctrl_value(1'b1, REF_ALL_BANK, 8, 8, 4));
  reg_expect(REG_REF_IDLE, 0);
  reg_expect(REG_SCHED_AGE, SCHED_AGE_RESET);
  reg_expect(REG_SCHED_WMARK, SCHED_WMARK_RESET);
  reg_expect(REG_HIST_CTRL, HIST_CTRL_RESET);
  for (int i = 0; i < TIMING_COUNT; i++) reg_expect(REG_TIMING_BASE + 4 * i, timing_reset[i]);
  reg_expect(REG_INIT_LEN, 0);
  for (int i = 0; i < 4; i++) reg_expect(REG_TABLE_BASE + TABLE_STRIDE_BYTES * table_id + 4 * i, 0);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int offset = 0; offset < CNT_HIST + 4 * HIST_BINS; offset += 4) begin
      if (offset >= CNT_TAG_ERRORS + 4 && offset < CNT_MAX_LAG) continue;
      if (offset >= CNT_MAX_LAG + 4 * NUM_BANKS && offset < CNT_HIST) continue;
      chan_read(c, offset, value);
      if (value !== 0) begin
        fail($sformatf("channel %0d counter +0x%02h reads %0d after reset", c, offset, value));
      end
    end
  end
endtask

// The values written ahead of the traffic read back, so the reset check
// that follows starts from registers that differ from their reset values.
task automatic check_moved_values(int unsigned table_id);
  reg_expect(REG_REF_CTRL, ref_ctrl_value(1'b1, REF_PER_BANK, 6, 4, 3));
  reg_expect(REG_REF_IDLE, 32'hfff0_fff0);
  reg_expect(REG_SCHED_AGE, 32'd900);
  reg_expect(REG_SCHED_WMARK, (32'd8 << 8) | 32'(WQ_DEPTH - 4));
  reg_expect(REG_HIST_CTRL, 32'd2);
  reg_expect(REG_TIMING_BASE + 4 * T_FAW, 30);
  reg_expect(REG_INT_ENABLE, 32'h7);
  reg_expect(REG_RING_SIZE, ring_size);
  reg_expect(REG_TABLE_BASE + TABLE_STRIDE_BYTES * table_id + TABLE_ROWS, tables[table_id].rows);
endtask

// ==========================================================================
// Reset with rows in flight on every channel
// ==========================================================================
task automatic test_reset_all();
  localparam int unsigned TABLE_ID = 9;
  logic            [31:0] cycles_value;
  longint unsigned        cycles_low;
  longint unsigned        cycles_high;
  int unsigned            rows         [$];
  int unsigned            reset_cycles;

  start_reset_traffic(TABLE_ID);
  run_jobs('{new_spec(TABLE_ID, 32, 24, 48, 1'b1), new_spec(TABLE_ID, 32, 24, 48),
           new_spec(TABLE_ID, 32, 24, 48, 1'b1), new_spec(TABLE_ID, 32, 24, 48)});

  // Window writes start once vectors are on their way
  for (int r = 600; r < 760; r++) rows.push_back(r);
  while (u_host.write_bursts < 3) @(posedge clk);
  load_table(tables[TABLE_ID], rows, 4, 1, 1'b0);

  // Every channel owes read returns, host reads and writes are open and
  // window writes are unanswered, all in one cycle
  wait_all_busy();
  monitor_run    = 1'b0;
  reset_expected = 1'b1;
  $display(
      "reset at cycle %0d: %0d of %0d jobs checked, %0d host reads and %0d writes open, %0d window writes open",
      cycle, jobs_checked, jobs.size(), u_host.reads_outstanding, u_host.writes_outstanding,
      u_win.writes_posted - u_win.writes_done);
  foreach (ddr_returns_owed[c]) begin
    $display("channel %0d: %0d read returns owed by the device, %0d RD so far", c,
             ddr_returns_owed[c], ddr_reads[c]);
  end
  reset_cycles = $urandom_range(12, 1);
  reset_with_offers(reset_cycles);
  evn_model_engine_reset();
  clear_env(1'b1);

  // First cycle after reset: register read and write, window write and read
  first_cycle_access(4'h6, 34'h0000_1000, {8{$urandom}}, 1'b1, 4'h9, 34'h0000_0200, 8'd1);

  // Every register back at its reset value and the engine quiet
  check_reset_values(TABLE_ID);
  cycles_low = cycle - release_cycle;
  reg_read(REG_CYCLES_LO, cycles_value);
  cycles_high = cycle - release_cycle;
  if (cycles_value + CYCLES_SLACK < 32'(cycles_low) || cycles_value > 32'(cycles_high + CYCLES_SLACK)) begin
    fail($sformatf(
         "CYCLES reads %0d in a read that started %0d and ended %0d cycles after reset",
         cycles_value,
         cycles_low,
         cycles_high
         ));
  end
  check_quiet_after_reset(release_host_reads, release_host_writes);

  // Full bring-up: init sequence, refresh setting and table reloaded
  reg_write(REG_RING_TAIL, 0);
  reg_write(REG_REF_CTRL, ref_ctrl_value(1'b1, REF_PER_BANK, 6, 4, 3));
  bring_up();
  setup_ring();
  add_table(TABLE_ID, 34'h1_2340_0000, 1024, 256);
  monitor_run = 1'b1;
  enable_engine();
  run_jobs('{new_spec(TABLE_ID, 12, 4, 40, 1'b1), new_spec(TABLE_ID, 6, 0, 30)});
  wait_jobs();
  check_burst_counters();
  compare_refresh_counters();
endtask

// ==========================================================================
// Random jobs, racing updates and errors
// ==========================================================================
localparam longint unsigned SLOT_BYTES = 64'h0100_0000;

table_info random_tables[$];
int unsigned unused_table_id;
job_info race_jobs[$];
int unsigned race_new_bags;
int unsigned race_old_bags;
longint unsigned scratch_base;
int unsigned random_postpone;

function automatic longint unsigned memory_bytes();
  return 64'd32 << (6 + $clog2(NUM_CHANNELS) + 2 + $clog2(NUM_BANKS / 4) + 17);
endfunction

// Rows whose records fill more than the whole reorder buffer
function automatic int unsigned rows_past_rob(table_info t);
  return (ROB_KBYTES * 1024 / 32) / t.bursts + 1;
endfunction

task automatic random_setup();
  int unsigned faw[4] = '{5, 10, 20, 30};
  int unsigned rrd[4] = '{1, 2, 4, 6};
  int unsigned pair;
  int unsigned pullin;
  int unsigned fallback;
  int unsigned high;
  int unsigned low;
  int unsigned age;

  // Device timing and refresh
  pair                = $urandom_range(3);
  timing_set[T_FAW]   = faw[pair];
  timing_set[T_RRD]   = rrd[pair];
  timing_set[T_REFI]  = $urandom_range(1) ? 3120 : 6240;
  timing_set[T_RFCPB] = $urandom_range(1) ? timing_reset[T_RFCAB] / 2 : timing_reset[T_RFCAB] / 4;
  random_postpone     = $urandom_range(8, 2);
  pullin              = $urandom_range(8);
  fallback            = $urandom_range(8, 1);
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, random_postpone, pullin, fallback));
  for (int i = 0; i < 6; i++) reg_write(REG_MASK_CH0 + 4 * i, $urandom & 32'h1ffff);
  high = $urandom_range(WQ_DEPTH, WQ_DEPTH / 2);
  low  = $urandom_range(high / 2);
  age  = $urandom_range(600, 32);
  reg_write(REG_SCHED_WMARK, (32'(low) << 8) | 32'(high));
  reg_write(REG_SCHED_AGE, age);
  setup_ring(16, $urandom_range(16, 3));
  $display(
      "tFAW/tRRD %0d/%0d, tREFI %0d, tRFCpb %0d, per-bank postpone %0d pull-in %0d fallback %0d",
      timing_now[T_FAW], timing_now[T_RRD], timing_now[T_REFI], timing_now[T_RFCPB],
      random_postpone, pullin, fallback);
  $display("watermarks %0d/%0d, age cap %0d, completion queue of %0d", high, low, age, cq_size);
endtask

// Backpressure and latency on every port
task automatic random_backpressure();
  u_host.ar_ready_pct      = $urandom_range(100, 30);
  u_host.aw_ready_pct      = $urandom_range(100, 30);
  u_host.w_ready_pct       = $urandom_range(100, 30);
  u_host.r_valid_pct       = $urandom_range(100, 30);
  u_host.b_valid_pct       = $urandom_range(100, 30);
  u_host.read_latency_min  = $urandom_range(10, 1);
  u_host.read_latency_max  = $urandom_range(80, u_host.read_latency_min);
  u_host.write_latency_min = $urandom_range(10, 1);
  u_host.write_latency_max = $urandom_range(60, u_host.write_latency_min);
  u_host.out_of_order      = $urandom_range(1);
  u_host.interleave        = $urandom_range(1);
  u_win.gap_pct            = $urandom_range(50);
  u_win.ready_pct          = $urandom_range(100, 30);
  u_axil.gap_pct           = $urandom_range(40);
  u_axil.ready_pct         = $urandom_range(100, 30);
  set_phy_latency($urandom_range(8), $urandom_range(48, 8));

  $display("device read latency plus %0d to %0d", phy_latency_min, phy_latency_max);
  $display(
      "host ready/valid %0d %0d %0d %0d %0d%%, latency %0d-%0d/%0d-%0d, out of order %0b, interleave %0b",
      u_host.ar_ready_pct, u_host.aw_ready_pct, u_host.w_ready_pct, u_host.r_valid_pct,
      u_host.b_valid_pct, u_host.read_latency_min, u_host.read_latency_max,
      u_host.write_latency_min, u_host.write_latency_max, u_host.out_of_order, u_host.interleave);
  $display("window gap %0d%% ready %0d%%, register gap %0d%% ready %0d%%", u_win.gap_pct,
           u_win.ready_pct, u_axil.gap_pct, u_axil.ready_pct);
endtask

// Tables of random geometry in separate 16 MB slots of engine memory, one
// more slot for scratch writes.
task automatic random_tables_load(int unsigned count);
  bit used_slot[int unsigned];
  bit used_id[int unsigned];
  int unsigned slots;
  slots = memory_bytes() / SLOT_BYTES;
  unused_table_id = $urandom_range(63);
  used_id[unused_table_id] = 1'b1;
  for (int i = 0; i <= count; i++) begin
    int unsigned slot;
    do slot = $urandom_range(slots - 1); while (used_slot.exists(slot));
    used_slot[slot] = 1'b1;
    if (i == count) begin
      scratch_base = SLOT_BYTES * slot;
    end else begin
      table_info   t;
      int unsigned every_row[$];
      int unsigned id;
      int unsigned dim;
      int unsigned rows;
      int unsigned bursts;
      int unsigned passes;
      do id = $urandom_range(63); while (used_id.exists(id));
      used_id[id] = 1'b1;
      dim = 32 * $urandom_range(DIM_LIMIT / 32, 1);
      rows = $urandom_range(400, 48);
      bursts = record_burst_count(dim);
      t = new_table(id, SLOT_BYTES * slot + 32 * $urandom_range(4096), rows, dim,
                    bursts + $urandom_range(3));
      passes = (rows * t.stride < 1200) ? $urandom_range(3, 1) : 1;
      load_table(t, every_row, $urandom_range(16, 1), passes);
      program_table(t);
      random_tables.push_back(t);
      $display("cycle %0d: table %0d at 0x%0h, %0d rows, D %0d, stride %0d, loaded in %0d passes",
               cycle, id, t.base, rows, dim, t.stride, passes);
    end
  end
endtask

function automatic int unsigned random_bag_length(table_info t, ref bit long_left);
  int unsigned draw;
  draw = $urandom_range(99);
  if (draw < 10) return 0;
  if (draw < 70) return $urandom_range(16, 1);
  if (draw < 97 || !long_left) return $urandom_range(96, 17);
  long_left = 1'b0;
  return rows_past_rob(t) + $urandom_range(32);
endfunction

// One error of a random kind, in range of the job's arrays
function automatic void add_random_error(job_spec s, table_info t, int unsigned total);
  int unsigned bags;
  bags = s.bag_len.size();
  case ($urandom_range(
      6
  ))
    0, 1: begin
      if (total > 0) begin
        s.index_override[$urandom_range(total-1)] = $urandom_range(1) ? 32'hffff_ffff :
            t.rows + $urandom_range(5000);
      end
    end
    2: if (total > 0) s.index_error_pos.push_back($urandom_range(total - 1));
    3: begin
      if (s.weighted && total > 0) s.weight_error_pos.push_back($urandom_range(total - 1));
      else s.offset_error_bag.push_back($urandom_range(bags));
    end
    4: if (bags > 0) s.write_error_bag.push_back($urandom_range(bags - 1));
    5: if (bags > 0) s.decrease_at_bag = $urandom_range(bags - 1);
    default: begin
      case ($urandom_range(
          3
      ))
        0:       s.out_shift = 2 * $urandom_range(15, 1);
        1:       s.offs_shift = $urandom_range(3, 1);
        2:       s.idx_shift = $urandom_range(3, 1);
        default: s.table_id = unused_table_id;
      endcase
    end
  endcase
endfunction

// A job on table t. Rows of the racing set appear at most once in a bag,
// so every bag sees either the old or the new record and nothing between.
function automatic job_spec random_spec(table_info t, int unsigned race_rows[$], bit is_race_table,
                                        bit must_long, ref bit long_left);
  job_spec     s;
  int unsigned bags;
  int unsigned total;
  int unsigned pool  [$];
  bit          racing[int unsigned];
  s              = new();
  s.table_id     = t.id;
  s.weighted     = $urandom_range(1);
  s.abort_policy = $urandom_range(1);
  s.fence        = ($urandom_range(4) == 0);
  bags           = ($urandom_range(19) == 0 && !must_long) ? 0 : $urandom_range(16, 1);
  total          = 0;
  for (int b = 0; b < bags; b++) begin
    s.bag_len.push_back(random_bag_length(t, long_left));
    if (must_long && b == 0) s.bag_len[b] = rows_past_rob(t) + $urandom_range(32);
    total += s.bag_len[b];
  end

  if (is_race_table) begin
    int unsigned position;
    foreach (race_rows[i]) racing[race_rows[i]] = 1'b1;
    for (int unsigned r = 0; r < t.rows; r++) if (!racing.exists(r)) pool.push_back(r);
    for (int p = 0; p < total; p++) s.fixed_index.push_back(pool[$urandom_range(pool.size()-1)]);
    position = 0;
    foreach (s.bag_len[b]) begin
      if (s.bag_len[b] > 0 && $urandom_range(1)) begin
        s.fixed_index[position+$urandom_range(s.bag_len[b]-1)] =
            race_rows[$urandom_range(race_rows.size()-1)];
      end
      position += s.bag_len[b];
    end
  end

  if (!must_long && $urandom_range(99) < 25) begin
    add_random_error(s, t, total);
    if ($urandom_range(99) < 30) add_random_error(s, t, total);
  end
  return s;
endfunction

// One burst of each racing record, then and now scratch bursts that share
// the channels' write queues with them.
task automatic racing_updates(table_info t, int unsigned race_rows[$]);
  byte unsigned bytes[];
  race_rows.shuffle();
  foreach (race_rows[i]) begin
    logic [255:0] data[$];
    logic [31:0] strb[$];
    int unsigned burst;
    wait_cycles($urandom_range(40));
    random_record(t.dim, bytes);
    burst = $urandom_range(t.bursts - 1);
    data.push_back('0);
    for (int k = 0; k < 32; k++) data[0][8*k+:8] = bytes[32*burst+k];
    strb.push_back($urandom_range(1) ? 32'hffff_ffff : $urandom);
    void'(window_post(t.base + 32 * (longint'(race_rows[i]) * t.stride + burst), data, strb));
    if ($urandom_range(1)) begin
      logic [255:0] junk[$];
      logic [31:0] mask[$];
      int unsigned beats;
      beats = $urandom_range(4, 1);
      for (int k = 0; k < beats; k++) begin
        junk.push_back(
            {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        mask.push_back($urandom);
      end
      void'(window_post(scratch_base + 32 * $urandom_range(8191) * 4, junk, mask));
    end
  end
endtask

task automatic random_round(int unsigned round, bit force_long);
  table_info       race_table;
  int unsigned     race_rows    [$];
  bit              chosen       [int unsigned];
  job_spec         specs        [$];
  int unsigned     tails        [$];
  int unsigned     count;
  int unsigned     wanted;
  bit              long_left;
  longint unsigned reads_before;
  job_spec         fenced;

  // Racing set on one table
  race_table = random_tables[$urandom_range(random_tables.size()-1)];
  wanted     = $urandom_range(24, 8);
  if (wanted > race_table.rows / 4) wanted = race_table.rows / 4;
  while (race_rows.size() < wanted) begin
    int unsigned row;
    row = $urandom_range(race_table.rows - 1);
    if (!chosen.exists(row)) begin
      chosen[row] = 1'b1;
      race_rows.push_back(row);
    end
  end

  // Jobs built and their old results taken before any update
  u_win.wait_idle();
  mirror_window();
  count     = $urandom_range(6, 3);
  long_left = $urandom_range(1);
  for (int i = 0; i < count; i++) begin
    table_info t;
    job_info   j;
    t = random_tables[$urandom_range(random_tables.size()-1)];
    specs.push_back(random_spec(t, race_rows, t.id == race_table.id, force_long && i == 0, long_left
                    ));
    j = build_job(specs[i]);
    if (t.id == race_table.id) begin
      save_old_vectors(j);
      race_jobs.push_back(j);
    end
    tails.push_back(ring_tail);
  end
  $display("cycle %0d: round %0d, %0d jobs, %0d racing rows of table %0d", cycle, round, count,
           race_rows.size(), race_table.id);

  // Posting and racing updates
  reads_before = u_host.read_bursts;
  fork
    foreach (tails[i]) begin
      reg_write(REG_RING_TAIL, tails[i]);
      wait_cycles($urandom_range(300));
    end
    begin
      while (u_host.read_bursts < reads_before + 2) @(posedge clk);
      racing_updates(race_table, race_rows);
    end
  join
  u_win.wait_idle();
  mirror_window();

  // A fenced job over the updated records sees every update
  fenced          = new();
  fenced.table_id = race_table.id;
  fenced.weighted = $urandom_range(1);
  fenced.fence    = 1'b1;
  for (int b = $urandom_range(4, 1); b > 0; b--) begin
    int unsigned length;
    length = $urandom_range(8, 1);
    fenced.bag_len.push_back(length);
    repeat (length) fenced.fixed_index.push_back(race_rows[$urandom_range(race_rows.size()-1)]);
  end
  run_jobs('{fenced});
  wait_jobs(1_500_000);
  count_race_outcomes();
endtask

// Bags whose racing row changed, split by the record they saw. The checks
// themselves ran in the scoreboard.
function automatic void count_race_outcomes();
  int unsigned saw_new;
  int unsigned saw_old;
  saw_new = 0;
  saw_old = 0;
  foreach (race_jobs[i]) begin
    job_info     j;
    int unsigned bags;
    j    = race_jobs[i];
    bags = evn_model_run_job(j.desc_addr, j.ring_index);
    for (int unsigned b = 0; b < j.bags_written && b < bags; b++) begin
      bit differs;
      bit is_new;
      bit is_old;
      differs = 1'b0;
      is_new  = 1'b1;
      is_old  = 1'b1;
      for (int unsigned e = 0; e < j.dim; e++) begin
        longint unsigned        addr;
        logic            [15:0] value;
        addr = j.out_addr + 2 * j.dim * b + 2 * e;
        if (in_write_error(addr)) continue;
        value = host_read16(addr);
        if (evn_model_vec(b, e) !== j.old_vec[b*j.dim+e]) differs = 1'b1;
        if (value !== evn_model_vec(b, e)) is_new = 1'b0;
        if (value !== j.old_vec[b*j.dim+e]) is_old = 1'b0;
      end
      if (differs && is_new) saw_new++;
      else if (differs && is_old) saw_old++;
    end
  end
  race_jobs.delete();
  race_new_bags += saw_new;
  race_old_bags += saw_old;
  $display("racing updates: %0d bags saw the new record, %0d the old one", saw_new, saw_old);
endfunction

task automatic check_refresh_owed();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [31:0] owed;
      chan_read(c, CNT_MAX_LAG + 4 * b, owed);
      if (int'(owed) > int'(random_postpone)) begin
        fail($sformatf(
             "channel %0d bank %0d: most owed %0d, above the postpone limit %0d",
             c,
             b,
             int'(owed),
             random_postpone
             ));
      end
    end
  end
endtask

task automatic test_random();
  int unsigned rounds;
  if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
  random_setup();
  random_tables_load($urandom_range(5, 3));
  random_backpressure();
  enable_engine();
  race_new_bags = 0;
  race_old_bags = 0;
  for (int round = 0; round < rounds; round++) random_round(round, round == 0);
  $display("racing updates over the test: %0d bags saw the new record, %0d the old one",
           race_new_bags, race_old_bags);

  // The cycle counter check times two register reads, so the register port
  // runs without gaps from here.
  u_axil.gap_pct   = 0;
  u_axil.ready_pct = 100;
  check_burst_counters();
  compare_refresh_counters();
  check_refresh_owed();
endtask
