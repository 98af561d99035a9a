// ============================================================================
// tb_tests_perf.sv : bus utilization and refresh cost measurements
// ============================================================================

// ==========================================================================
// Measurement settings
// ==========================================================================
localparam int unsigned PERF_WINDOW = 200_000;
localparam int unsigned PERF_SWEEP_WINDOW = 40_000;
localparam int unsigned PERF_WARMUP = 10_000;
localparam real PERF_UTIL_TARGET = 70.0;
localparam real PERF_SHARE_SLACK = 1.0;
localparam int unsigned PERF_JOBS_AHEAD = 3;
localparam int unsigned PERF_UPDATE_ROWS = 4096;
localparam int unsigned PERF_BAG_ROWS = 64;
localparam int unsigned PERF_BAGS = 64;
localparam int unsigned PERF_COUNTER_SLACK = 64;
localparam longint unsigned PERF_TABLE_BYTES = 64'h4000_0000;

// ==========================================================================
// Bursts at the PHY
// ==========================================================================
// Counted at the falling edge, where the commands are stable. The settled
// counts and the device's busy cycles are both taken there before the
// count moves on, so they cover the same commands.
longint unsigned phy_bursts[NUM_CHANNELS];
longint unsigned phy_writes[NUM_CHANNELS];
longint unsigned phy_settled[NUM_CHANNELS];
longint unsigned phy_settled_writes[NUM_CHANNELS];
longint unsigned device_busy[NUM_CHANNELS];

// ==========================================================================
// Backdoor table load
// ==========================================================================
// Rows go straight into the device models and the reference model, because
// a 1 GiB table read at random would otherwise take three window cycles per
// row. The lines use the address map of the masks' reset value (no XOR).
typedef struct {
  logic [BG_W-1:0]   bg;
  logic [BA_W-1:0]   ba;
  logic [ROW_W-1:0]  row;
  logic [COL_W-1:0]  col;
  logic [LINE_W-1:0] data;
} backdoor_line_t;

backdoor_line_t  backdoor_q          [NUM_CHANNELS][$];

// Window write stalls, for the update share
longint unsigned window_stall_cycles;

always @(posedge clk)
  if ((s_awvalid && !s_awready) || (s_wvalid && !s_wready))
    window_stall_cycles++;

function automatic void backdoor_write(longint unsigned addr, logic [LINE_W-1:0] data);
  backdoor_line_t  line;
  longint unsigned burst;
  int unsigned     channel;
  burst    = addr >> 5;
  line.col = burst[COL_W-1:0];
  burst    = burst >> COL_W;
  channel  = burst % NUM_CHANNELS;
  burst    = burst / NUM_CHANNELS;
  line.bg  = burst % NUM_BANK_GROUPS;
  burst    = burst / NUM_BANK_GROUPS;
  line.ba  = burst % (NUM_BANKS / NUM_BANK_GROUPS);
  burst    = burst / (NUM_BANKS / NUM_BANK_GROUPS);
  line.row = burst[ROW_W-1:0];
  line.data = data;
  backdoor_q[channel].push_back(line);
  evn_model_dev_write(addr, data, '1);
endfunction

function automatic void backdoor_record(table_info t, int unsigned row);
  logic         [15:0] scale;
  logic         [15:0] bias;
  byte unsigned        bytes [];
  if (t.ecc) begin
    random_record(t.dim, bytes, 11, 17, 1'b1);
    for (int k = 0; k < t.bursts; k++) begin
      logic [LINE_W-1:0] line;
      for (int i = 0; i < LINE_BYTES; i++) line[8*i+:8] = bytes[LINE_BYTES*k+i];
      backdoor_write(t.base + 32 * (longint'(row) * t.stride + k), line);
    end
    return;
  end
  scale = rand_fp16(11, 17);
  bias  = rand_fp16(11, 17);
  for (int k = 0; k < t.bursts; k++) begin
    logic [LINE_W-1:0] line;
    for (int w = 0; w < LINE_W / 32; w++) line[32*w+:32] = $urandom;
    if (k == 0) line[31:0] = {bias, scale};
    backdoor_write(t.base + 32 * (longint'(row) * t.stride + k), line);
  end
endfunction

// ==========================================================================
// Traffic
// ==========================================================================
// Bags of 64 uniform random rows over the whole table, less the update
// rows. Rows are loaded as a job first names them, so the load grows with
// the rows read.
// ==========================================================================
// One measured configuration
// ==========================================================================
// The engine's burst counter is read between two samples of the PHY count,
// so it must lie between them, less the bursts still in its pipeline.
task automatic bracket_counter(int unsigned channel, output longint unsigned engine,
                               output longint unsigned phy);
  longint unsigned        first_seen;
  logic            [31:0] value;
  first_seen = phy_bursts[channel];
  chan_read(channel, CNT_BURSTS, value);
  phy    = phy_bursts[channel];
  engine = value;
  if (engine + PERF_COUNTER_SLACK < first_seen || engine > phy) begin
    fail($sformatf(
         "channel %0d: burst counter reads %0d, the PHY saw %0d to %0d bursts",
         channel,
         engine,
         first_seen,
         phy
         ));
  end
endtask

task automatic test_perf();
  string                  refresh;
  string                  label;
  string                  gate_note;
  logic            [31:0] ref_value;
  int unsigned            percent;
  int unsigned            warmup;
  int unsigned            window;
  int unsigned            value;
  bit                     gate;
  bit                     sweep;
  bit                     ecc;
  table_info              t;
  int unsigned            update_rows  [           $];
  int unsigned            fewest_ahead;
  longint unsigned        cycle_start;
  longint unsigned        cycles;
  longint unsigned        bursts_start [NUM_CHANNELS];
  longint unsigned        writes_start [NUM_CHANNELS];
  longint unsigned        busy_start   [NUM_CHANNELS];
  longint unsigned        engine_start [NUM_CHANNELS];
  longint unsigned        engine_end   [NUM_CHANNELS];
  longint unsigned        phy_mark     [NUM_CHANNELS];
  longint unsigned        bursts       [NUM_CHANNELS];
  longint unsigned        writes       [NUM_CHANNELS];
  longint unsigned        total_bursts;
  longint unsigned        total_writes;
  longint unsigned        posted_start;
  longint unsigned        stall_start;
  real                    share;
  real                    lowest;

  // Configuration
  if (!$value$plusargs("PERF_REFRESH=%s", refresh)) refresh = "per_bank";
  if (!$value$plusargs("PERF_UPDATES=%d", percent)) percent = 0;
  gate  = $test$plusargs("PERF_GATE");
  sweep = $test$plusargs("PERF_SWEEP");
  ecc   = $test$plusargs("PERF_ECC");
  if (!$value$plusargs("PERF_WARMUP=%d", warmup)) warmup = PERF_WARMUP;
  window = sweep ? PERF_SWEEP_WINDOW : PERF_WINDOW;
  if ($value$plusargs("PERF_WINDOW=%d", value)) window = value;
  if ($value$plusargs("PERF_FAW=%d", value)) timing_set[T_FAW] = value;
  if ($value$plusargs("PERF_RRD=%d", value)) timing_set[T_RRD] = value;
  if ($value$plusargs("PERF_REFI=%d", value)) timing_set[T_REFI] = value;
  if ($value$plusargs("PERF_RFCPB=%d", value)) timing_set[T_RFCPB] = value;
  case (refresh)
    "per_bank":    ref_value = ref_ctrl_value(1'b1, REF_PER_BANK, 8, 8, 4);
    "all_bank":    ref_value = ref_ctrl_value(1'b1, REF_ALL_BANK, 8, 8, 4);
    "round_robin": ref_value = ref_ctrl_value(1'b1, REF_ROUND, 8, 8, 4);
    "off":         ref_value = ref_ctrl_value(1'b0, REF_ALL_BANK, 8, 8, 4);
    default:       $fatal(1, "unknown refresh setting %s", refresh);
  endcase
  if (gate && (sweep || window < PERF_WINDOW))
    $fatal(1, "a gated run measures %0d cycles", PERF_WINDOW);

  // The gated runs keep plain records. The row updates write plain records,
  // so they are not run on an ECC table.
  if (ecc && (gate || percent > 0))
    $fatal(1, "a run with ECC records is neither gated nor given row updates");
  label = $sformatf("refresh %s, %0d%% row updates", refresh, percent);
  if (ecc) label = {label, ", ECC records"};

  // Not a conditional between string literals, whose shorter arm Verilator
  // pads with spaces
  if (gate) gate_note = "";
  else gate_note = ", not gated here";

  start_phase(ref_value);
  if (!ref_value[REF_ENABLE_BIT]) device_timing(T_REFI, LAG_OFF_TCK);
  if ($value$plusargs("PERF_AGE=%d", value)) reg_write(REG_SCHED_AGE, value);
  $display(
      "perf setup: %s, tFAW %0d, tRRD %0d, tREFI %0d, tRFCab %0d, tRFCpb %0d tCK, warm-up %0d, window %0d cycles",
      label, timing_now[T_FAW], timing_now[T_RRD], timing_now[T_REFI], timing_now[T_RFCAB],
      timing_now[T_RFCPB], warmup, window);

  // Table, and update rows that no job reads
  t = new_table(0, 0, PERF_TABLE_BYTES / 96, 128, 3, ecc);
  program_table(t);
  perf_row_seen.delete();
  perf_update_row.delete();
  while (update_rows.size() < PERF_UPDATE_ROWS) begin
    int unsigned row;
    row = $urandom_range(t.rows - 1);
    if (!perf_row_seen.exists(row)) begin
      perf_row_seen[row]   = 1'b1;
      perf_update_row[row] = 1'b1;
      backdoor_record(t, row);
      update_rows.push_back(row);
    end
  end

  // Traffic
  start_jobs_ahead(t, ROWS_NOT_UPDATED, PERF_BAGS, PERF_BAG_ROWS, PERF_JOBS_AHEAD, 1'b0);
  if (percent > 0) begin
    updates_run = 1'b1;
    fork
      row_updates(t, update_rows, percent);
    join_none
  end

  // Window
  wait_cycles(warmup);
  for (int c = 0; c < NUM_CHANNELS; c++) bracket_counter(c, engine_start[c], phy_mark[c]);
  cycle_start  = cycle;
  posted_start = update_bursts;
  stall_start  = window_stall_cycles;
  foreach (bursts_start[c]) begin
    bursts_start[c] = phy_settled[c];
    writes_start[c] = phy_settled_writes[c];
    busy_start[c]   = device_busy[c];
  end
  drain_watch(1'b1);
  fewest_ahead = PERF_JOBS_AHEAD;
  while (cycle - cycle_start < window) begin
    wait_cycles(64);
    if (jobs.size() - jobs_checked < fewest_ahead) fewest_ahead = jobs.size() - jobs_checked;
  end
  cycles = cycle - cycle_start;
  foreach (bursts[c]) begin
    bursts[c] = phy_settled[c] - bursts_start[c];
    writes[c] = phy_settled_writes[c] - writes_start[c];
    if (device_busy[c] - busy_start[c] != bursts[c]) begin
      fail($sformatf(
           "channel %0d: %0d bursts at the PHY, the device was busy %0d cycles",
           c,
           bursts[c],
           device_busy[c] - busy_start[c]
           ));
    end
  end
  for (int c = 0; c < NUM_CHANNELS; c++) bracket_counter(c, engine_end[c], phy_mark[c]);
  drain_watch(1'b0);
  jobs_posting = 1'b0;
  updates_run  = 1'b0;

  // Figures
  total_bursts = 0;
  total_writes = 0;
  lowest       = 100.0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    real utilization;
    utilization = 100.0 * real'(bursts[c]) / real'(cycles);
    if (utilization < lowest) lowest = utilization;
    total_bursts += bursts[c];
    total_writes += writes[c];
    $display("perf result: channel %0d, %0d bursts, %0d writes, %0d cycles", c, bursts[c],
             writes[c], cycles);
    $display(
        "channel %0d utilization: %0.2f%% of peak (target %0.0f%%%s), %0d RD and %0d WR, engine counter %0d",
        c, utilization, PERF_UTIL_TARGET, gate_note, bursts[c] - writes[c], writes[c],
        engine_end[c] - engine_start[c]);
    begin
      int unsigned drains;
      int unsigned turnarounds;
      int unsigned drain_writes;
      drain_summary(label, c, cycle_start, drains, turnarounds, drain_writes);
      $display("perf drains: channel %0d, %0d watermark drains, %0d turnarounds, %0d writes", c,
               drains, turnarounds, drain_writes);
    end
    if (gate && utilization < PERF_UTIL_TARGET) begin
      fail($sformatf(
           "channel %0d utilization %0.2f%% is below the target of %0.0f%%",
           c,
           utilization,
           PERF_UTIL_TARGET
           ));
    end
  end
  share = 100.0 * real'(total_writes) / real'(total_bursts);
  $display(
      "%s: lowest channel %0.2f%%, %0.4f bursts per cycle over %0d channels, %0.2f%% writes, fewest jobs ahead %0d",
      label, lowest, real'(total_bursts) / real'(cycles), NUM_CHANNELS, share, fewest_ahead);
  if (percent > 0) begin
    $display("%0d update bursts posted in the window, window stalled %0d cycles",
             update_bursts - posted_start, window_stall_cycles - stall_start);
  end
  if (percent > 0 && (share < real'(percent) - PERF_SHARE_SLACK || share > real'(percent) + PERF_SHARE_SLACK)) begin
    fail($sformatf(
         "row updates are %0.2f%% of the bursts, not %0d%% within %0.0f point",
         share,
         percent,
         PERF_SHARE_SLACK
         ));
  end
  if (fewest_ahead < 2)
    fail("fewer than two jobs were posted ahead of the engine inside the window");

  // Totals since reset at rest
  u_win.wait_idle();
  wait_jobs(1_000_000);
  check_burst_counters();
  compare_refresh_counters();
  if (ecc) check_ecc_counters();
endtask
