// ============================================================================
// tb_tests.sv : top-level test scenarios
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
function automatic void write_record(table_info t, int unsigned row, logic [15:0] scale,
                                     logic [15:0] bias, logic [3:0] nibble);
  logic [255:0] data[$];
  logic [31:0] strb[$];
  byte unsigned bytes[];
  bytes    = new[t.bursts * 32];
  bytes[0] = scale[7:0];
  bytes[1] = scale[15:8];
  bytes[2] = bias[7:0];
  bytes[3] = bias[15:8];
  for (int i = 4; i < t.bursts * 32; i++) bytes[i] = {nibble, nibble};
  for (int k = 0; k < t.bursts; k++) begin
    logic [255:0] beat;
    for (int i = 0; i < 32; i++) beat[8*i+:8] = bytes[32*k+i];
    data.push_back(beat);
    strb.push_back('1);
  end
  void'(window_post(t.base + 32 * longint'(row) * t.stride, data, strb));
endfunction

function automatic job_spec bags_of(int unsigned table_id, int unsigned lengths[$],
                                    bit weighted = 1'b0);
  job_spec s;
  s          = new();
  s.table_id = table_id;
  s.weighted = weighted;
  s.bag_len  = lengths;
  return s;
endfunction

function automatic void save_old_vectors(job_info j);
  int unsigned bags;
  mirror_window();
  bags = evn_model_run_job(j.desc_addr, j.ring_index);
  j.old_vec.delete();
  for (int unsigned b = 0; b < j.num_bags; b++) begin
    for (int unsigned e = 0; e < j.dim; e++)
    j.old_vec.push_back(b < bags ? evn_model_vec(b, e) : 16'h0);
  end
  j.race = 1'b1;
endfunction

// ==========================================================================
// 1. One job of several bags through every unit
// ==========================================================================
task automatic test_smoke();
  bit                  ok;
  logic        [255:0] data[$];
  logic        [ 31:0] strb[$];
  window_burst         b;
  start_env();

  // Register port rules
  reg_expect(16'h0ffc, 32'h0);
  reg_write(REG_ID, 32'h0);
  reg_expect(REG_ID, ID_VALUE);

  // Window reads and malformed writes
  u_win.read_burst(4'h3, 34'h0000_0100, 8'd3, ok);
  data = '{256'h1, 256'h2};
  strb = '{'1, '1};
  b = window_post(34'h0001_0000, data, strb, 2'b00, 3'd5, RESP_SLVERR);
  b = window_post(34'h0001_0000, data, strb, 2'b01, 3'd4, RESP_SLVERR);
  u_win.wait_idle();

  add_table(0, 34'h0010_0000, 256, 128);
  start_monitor();
  enable_engine();
  run_jobs('{new_spec(0, 6, 1, 12, 1'b1)});
  wait_jobs();
  check_burst_counters();
endtask

// ==========================================================================
// 2. Empty bags mixed with normal ones
// ==========================================================================
task automatic test_empty();
  job_spec s;
  job_spec all_empty;
  job_spec no_bags;
  start_env();
  add_table(2, 34'h0020_0000, 300, 64);
  start_monitor();
  enable_engine();

  s = new_spec(2, 24, 1, 6, 1'b1);
  s.bag_len[0] = 0;
  s.bag_len[23] = 0;
  for (int b = 1; b < 23; b++) if ($urandom_range(99) < 40) s.bag_len[b] = 0;
  all_empty = bags_of(2, '{0, 0, 0, 0, 0});
  no_bags   = new_spec(2, 0, 0, 0);
  run_jobs('{s, no_bags, all_empty, new_spec(2, 8, 0, 3)});
  wait_jobs();
endtask

// ==========================================================================
// 3. A bag longer than the reorder buffer
// ==========================================================================
task automatic test_long_bag();
  int unsigned lines;
  lines = ROB_KBYTES * 1024 / 32;
  start_env();
  add_table(1, 34'h0040_0000, 4096, 128);
  $display("reorder buffer of %0d lines, bag of 3000 rows takes %0d lines", lines, 3000 * 3);
  start_monitor();
  enable_engine();
  run_jobs('{bags_of(1, '{5, 3000, 7}), bags_of(1, '{2000, 1}, 1'b1)});
  wait_jobs(2_000_000);
endtask

// ==========================================================================
// 4. Backpressure on every AXI port
// ==========================================================================
task automatic test_backpressure();
  job_spec     specs    [$];
  bit          ok;
  table_info   late;
  int unsigned every_row[$];
  timing_set[T_FAW] = 30;
  timing_set[T_RRD] = 6;
  timing_set[T_RCD] = 16;
  timing_set[T_RP]  = 16;
  start_env(1'b1, 1'b1);

  u_host.ar_ready_pct      = 40;
  u_host.aw_ready_pct      = 50;
  u_host.w_ready_pct       = 50;
  u_host.r_valid_pct       = 60;
  u_host.b_valid_pct       = 50;
  u_host.read_latency_min  = 1;
  u_host.read_latency_max  = 60;
  u_host.write_latency_min = 1;
  u_host.write_latency_max = 30;
  u_host.out_of_order      = 1'b1;
  u_host.interleave        = 1'b1;
  u_win.gap_pct            = 40;
  u_win.ready_pct          = 50;
  u_axil.gap_pct           = 30;
  u_axil.ready_pct         = 50;

  add_table(1, 34'h0080_0000, 400, 32, 1, 16, 3);
  add_table(2, 34'h00a0_0000, 160, 256, 6, 8, 1);
  add_table(3, 34'h00c0_0000, 64, 512, 9, 4, 2);
  start_monitor();
  enable_engine();

  specs.push_back(new_spec(1, 20, 0, 24, 1'b1));
  specs.push_back(new_spec(2, 10, 1, 16, 1'b0));
  specs.push_back(new_spec(3, 6, 1, 10, 1'b1));
  specs.push_back(new_spec(1, 40, 1, 8, 1'b0));
  specs.push_back(new_spec(2, 12, 0, 12, 1'b1));
  specs.push_back(new_spec(3, 4, 2, 6, 1'b0));
  // A table that no running job reads is loaded under the gathers
  late = new_table(4, 34'h00e0_0000, 96, 64);
  fork
    run_jobs(specs);
    begin
      wait_cycles(500);
      u_win.read_burst(4'ha, 34'h00a0_0040, 8'd7, ok);
      load_table(late, every_row, 4, 2, 1'b1);
    end
  join
  program_table(late);
  run_jobs('{new_spec(4, 8, 1, 12, 1'b1)});
  wait_jobs(2_000_000);
endtask

// ==========================================================================
// 5. Out-of-range index and AXI error response in one job
// ==========================================================================
task automatic test_errors();
  string       policy;
  bit          abort;
  job_spec     mixed;
  job_spec     offset_error;
  job_spec     weight_error;
  job_spec     write_error;
  job_spec     skips;
  int unsigned bad_pos;
  int unsigned read_pos;
  if (!$value$plusargs("POLICY=%s", policy)) policy = "skip";
  abort = (policy == "abort");
  $display("error policy %s", policy);
  start_env();
  add_table(0, 34'h0010_0000, 512, 64);
  start_monitor();
  enable_engine();

  // Bad index in bag 5, failed index beat in bag 20
  mixed = new_spec(0, 40, 8, 16, 1'b1);
  mixed.abort_policy = abort;
  bad_pos = 0;
  read_pos = 0;
  for (int b = 0; b < 5; b++) bad_pos += mixed.bag_len[b];
  for (int b = 0; b < 20; b++) read_pos += mixed.bag_len[b];
  bad_pos += 3;
  read_pos += 5;
  mixed.index_override[bad_pos] = 512 + 7;
  mixed.index_error_pos.push_back(read_pos);

  offset_error = new_spec(0, 24, 2, 6);
  offset_error.abort_policy = abort;
  offset_error.offset_error_bag.push_back(13);

  weight_error = new_spec(0, 16, 4, 8, 1'b1);
  weight_error.abort_policy = abort;
  weight_error.weight_error_pos.push_back(50);

  write_error = new_spec(0, 10, 2, 5);
  write_error.abort_policy = abort;
  write_error.write_error_bag.push_back(3);

  skips = new_spec(0, 12, 3, 6);
  skips.abort_policy = abort;
  skips.index_override[4] = 32'hffff_ffff;
  skips.index_override[20] = 512;

  run_jobs('{mixed, offset_error, weight_error, write_error, skips, new_spec(0, 5, 1, 4)});
  wait_jobs();
endtask

// ==========================================================================
// 6. Reset in mid-traffic, then an access on each port in the first cycle
// ==========================================================================
task automatic test_reset();
  int unsigned rows[$];

  start_env();
  add_table(0, 34'h0010_0000, 1024, 128);
  start_monitor();
  enable_engine();
  run_jobs('{new_spec(0, 32, 24, 40, 1'b1), new_spec(0, 32, 24, 40), new_spec(0, 32, 24, 40, 1'b1)
           });

  // Vectors on their way, then window writes still open at reset
  for (int r = 600; r < 700; r++) rows.push_back(r);
  while (u_host.write_bursts < 3) @(posedge clk);
  load_table(tables[0], rows, 4, 1, 1'b0);
  wait_cycles($urandom_range(12, 4));
  if (u_win.idle()) fail("window writes drained before reset, so none was cut off");
  monitor_run    = 1'b0;
  reset_expected = 1'b1;
  $display("reset at cycle %0d: %0d host reads and %0d writes outstanding, %0d window writes open",
           cycle, u_host.reads_outstanding, u_host.writes_outstanding,
           u_win.writes_posted - u_win.writes_done);
  assert_reset(8);
  evn_model_engine_reset();
  clear_env(1'b1);

  // First cycle after reset
  first_cycle_access(4'h6, 34'h0000_1000, 256'h5a5a);
  reg_expect(REG_RING_HEAD, 0, 32'hffff);
  reg_expect(REG_STATUS, 0, 32'hf);

  // Full bring-up again, then a job
  reg_write(REG_RING_TAIL, 0);
  bring_up();
  setup_ring();
  add_table(0, 34'h0010_0000, 1024, 128);
  monitor_run = 1'b1;
  enable_engine();
  run_jobs('{new_spec(0, 8, 4, 20, 1'b1)});
  wait_jobs();
endtask

// ==========================================================================
// 7. Fence behind few window writes, and gathers racing updates
// ==========================================================================
task automatic test_fence();
  job_spec     busy;
  job_spec     fenced;
  job_spec     racing;
  job_spec     after;
  job_info     race_job;
  int unsigned pool     [$];
  int unsigned updated  [$];
  int unsigned order    [$];
  int unsigned reversed [$];
  int unsigned old_bags;
  int unsigned new_bags;
  start_env();
  add_table(0, 34'h0010_0000, 256, 64);
  add_table(1, 34'h0030_0000, 512, 32, 1);
  start_monitor();
  enable_engine();

  // Busy job on rows 0 to 127 keeps the read queue full
  for (int r = 0; r < 128; r++) pool.push_back(r);
  busy = new_spec(0, 16, 48, 64);
  busy.row_pool = pool;
  run_jobs('{busy});
  wait_cycles(300);

  // Six two-burst updates, under the low watermark, answered before the fence
  for (int i = 0; i < 6; i++) updated.push_back(128 + 20 * i);
  load_table(tables[0], updated, 16, 1, 1'b1);
  mirror_window();
  fenced = bags_of(0, '{6, 6, 3});
  for (int p = 0; p < 15; p++) fenced.fixed_index.push_back(updated[p%6]);
  fenced.fence = 1'b1;
  run_jobs('{fenced});
  wait_jobs();

  // One-row bags racing single-burst updates of the same records
  for (int r = 0; r < 256; r++) order.push_back(r);
  order.shuffle();
  racing = new();
  racing.table_id    = 1;
  racing.fixed_index = order;
  for (int b = 0; b < 256; b++) racing.bag_len.push_back(1);
  race_job = build_job(racing);
  save_old_vectors(race_job);
  begin
    longint unsigned reads_before;
    reads_before = u_host.read_bursts;
    reg_write(REG_RING_TAIL, ring_tail);

    // Updates run from the far end of the gather's order once it has begun
    // its host reads, so the two meet part of the way through.
    while (u_host.read_bursts < reads_before + 3) @(posedge clk);
    reversed = order;
    reversed.reverse();
    load_table(tables[1], reversed, 1, 1, 1'b0);
  end

  // A fenced gather after every update answered sees them all
  u_win.wait_idle();
  mirror_window();
  after             = new();
  after.table_id    = 1;
  after.fence       = 1'b1;
  after.fixed_index = order;
  for (int b = 0; b < 256; b++) after.bag_len.push_back(1);
  run_jobs('{after});
  wait_jobs();

  // Split of the race, for the log
  void'(evn_model_run_job(race_job.desc_addr, race_job.ring_index));
  old_bags = 0;
  new_bags = 0;
  for (int unsigned b = 0; b < 256; b++) begin
    logic [15:0] value;
    value = host_read16(race_job.out_addr + 64 * b);
    if (value === evn_model_vec(b, 0)) new_bags++;
    else if (value === race_job.old_vec[b*32]) old_bags++;
  end
  $display("racing gather: %0d bags saw the update, %0d the old record", new_bags, old_bags);
endtask

// ==========================================================================
// 8. Nine rows whose sum cancels
// ==========================================================================
task automatic test_nine_row();
  table_info t;
  job_spec   s;
  start_env();
  t = new_table(3, 34'h0050_0000, 9, 32, 1);
  for (int r = 0; r < 9; r++) begin
    case (r)
      0:       write_record(t, r, 16'h7800, 16'h7800, 4'hf);
      4:       write_record(t, r, 16'h3c00, 16'h3c03, 4'h0);
      8:       write_record(t, r, 16'hf800, 16'hf800, 4'hf);
      default: write_record(t, r, 16'h0000, 16'h0000, 4'($urandom));
    endcase
  end
  u_win.wait_idle();
  program_table(t);
  start_monitor();
  enable_engine();
  s = bags_of(3, '{9, 9});
  s.fixed_index = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 8, 7, 6, 5, 4, 3, 2, 1, 0};
  run_jobs('{s});
  wait_jobs();

  // Independent figure: 2^19 + 1.0029296875 - 2^19 is exact in FP16
  void'(evn_model_run_job(jobs[0].desc_addr, jobs[0].ring_index));
  for (int e = 0; e < 32; e++) begin
    if (evn_model_vec(0, e) !== 16'h3c03 || evn_model_vec(1, e) !== 16'h3c03) begin
      fail($sformatf(
           "model gives 0x%04h for element %0d of the nine-row bag, expected 0x3c03",
           evn_model_vec(
               0, e
           ),
           e
           ));
    end
  end
endtask

// ==========================================================================
// 9. Decreasing offset mid-job and descriptor errors
// ==========================================================================
task automatic test_bag_error();
  job_spec   decreasing;
  job_spec   bad_table;
  job_spec   bad_out;
  job_spec   bad_offs;
  job_spec   bad_dim;
  job_spec   bad_stride;
  job_spec   bad_weights;
  table_info t;
  start_env();
  add_table(0, 34'h0010_0000, 256, 128);
  t = new_table(5, 34'h0060_0000, 64, 48, 3);
  program_table(t);
  t = new_table(6, 34'h0070_0000, 64, 128, 2);
  program_table(t);
  evn_model_set_table(7, 0, 0, 0, 0);
  start_monitor();
  enable_engine();

  decreasing                 = new_spec(0, 12, 4, 8);
  decreasing.decrease_at_bag = 5;
  bad_table                  = new_spec(7, 3, 1, 4);
  bad_out                    = new_spec(0, 3, 1, 4);
  bad_out.out_shift          = 16;
  bad_offs                   = new_spec(0, 3, 1, 4);
  bad_offs.offs_shift        = 2;
  bad_dim                    = new_spec(5, 3, 1, 4);
  bad_stride                 = new_spec(6, 3, 1, 4);
  bad_weights                = new_spec(0, 3, 1, 4, 1'b1);
  bad_weights.wgt_shift      = 1;
  run_jobs('{decreasing, bad_table, bad_out, bad_offs, bad_dim, bad_stride, bad_weights,
           new_spec(0, 4, 1, 6, 1'b1)});
  wait_jobs();
endtask

// ==========================================================================
// 10. Host abort with several jobs in flight
// ==========================================================================
task automatic test_host_abort();
  job_spec            specs      [$];
  logic        [31:0] value;
  int unsigned        head;
  int unsigned        polls;
  bit                 seen_abort;
  start_env();
  add_table(0, 34'h0010_0000, 1024, 128);
  start_monitor();
  enable_engine();
  for (int i = 0; i < 8; i++) specs.push_back(new_spec(0, 24, 30, 50, i[0]));
  foreach (specs[i]) void'(build_job(specs[i]));
  foreach (jobs[i]) jobs[i].abort_allowed = 1'b1;
  reg_write(REG_RING_TAIL, ring_tail);

  while (u_host.write_bursts < 40) @(posedge clk);
  reg_write(REG_CTRL, 32'(1) << CTRL_ABORT);
  reg_expect(REG_CTRL, 0, 32'(1) << CTRL_ENABLE);
  polls = 0;
  do begin
    reg_read(REG_STATUS, value);
    if (++polls > 5000) $fatal(1, "STATUS.ABORTING never cleared");
  end while (value[STATUS_ABORTING]);
  reg_read(REG_RING_HEAD, value);
  head = value[15:0];
  $display("abort at %0d jobs checked, RING_HEAD %0d", jobs_checked, head);
  if (head > jobs.size())
    fail($sformatf("RING_HEAD %0d after abort, only %0d posted", head, jobs.size()));

  // Every dispatched job has its record before fetching resumes
  polls = 0;
  while (jobs_checked < head) begin
    wait_cycles(16);
    if (++polls > 20000)
      $fatal(1, "%0d of %0d dispatched jobs have records after abort", jobs_checked, head);
  end
  wait_cycles(500);
  if (jobs_checked != head)
    fail($sformatf("%0d records after abort, RING_HEAD %0d", jobs_checked, head));
  if (host_aborts_seen == 0) fail("abort arrived with no job in flight, so nothing was aborted");
  seen_abort = 1'b0;
  for (int i = 0; i < head && i < jobs.size(); i++) begin
    if (jobs[i].status == ST_HOST_ABORT) seen_abort = 1'b1;
    else if (seen_abort)
      fail($sformatf("job %0d completed normally after an earlier HOST_ABORT", i));
  end

  // Fetching resumes at RING_HEAD
  for (int i = head; i < jobs.size(); i++) jobs[i].abort_allowed = 1'b0;
  enable_engine();
  wait_jobs();
endtask

// ==========================================================================
// 11. Data-bus utilization on random rows
// ==========================================================================
task automatic test_utilization();
  localparam longint unsigned TABLE_BYTES = 64'h4000_0000;
  int unsigned     table_rows;
  int unsigned     job_count;
  int unsigned     warmup;
  int unsigned     window;
  int unsigned     rows_needed  [$];
  bit              row_seen     [int unsigned];
  job_spec         specs        [$];
  table_info       t;
  longint unsigned busy_start;
  longint unsigned busy_end;
  longint unsigned cycle_start;
  real             utilization;
  bit              posting_done;

  if (!$value$plusargs("UTIL_JOBS=%d", job_count)) job_count = 6;
  if (!$value$plusargs("UTIL_WARMUP=%d", warmup)) warmup = 4000;
  if (!$value$plusargs("UTIL_WINDOW=%d", window)) window = 20000;
  table_rows = TABLE_BYTES / 96;
  start_env();
  t = new_table(0, 0, table_rows, 128, 3);

  // Indices drawn first, so only the rows they name are loaded
  for (int i = 0; i < job_count; i++) begin
    job_spec s;
    s = new_spec(0, 64, 64, 64);
    for (int p = 0; p < 64 * 64; p++) begin
      int unsigned row;
      row = $urandom_range(table_rows - 1);
      s.fixed_index.push_back(row);
      if (!row_seen.exists(row)) begin
        row_seen[row] = 1'b1;
        rows_needed.push_back(row);
      end
    end
    specs.push_back(s);
  end
  $display("table of %0d rows (1 GiB at 96 bytes), %0d jobs, %0d distinct rows loaded", table_rows,
           job_count, rows_needed.size());
  load_table(t, rows_needed, 3, 1);
  program_table(t);
  start_monitor();
  enable_engine();
  posting_done = 1'b0;
  fork
    begin
      run_jobs(specs);
      posting_done = 1'b1;
    end
  join_none

  wait_cycles(warmup);
  busy_start  = 0;
  cycle_start = cycle;
  for (int c = 0; c < NUM_CHANNELS; c++) busy_start += ddr_busy[c];
  wait_cycles(window);
  busy_end = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) busy_end += ddr_busy[c];
  if (jobs_checked == job_count) fail("the jobs ended inside the measurement window");
  utilization = 100.0 * real'(busy_end - busy_start) / real'(NUM_CHANNELS * (cycle - cycle_start));
  $display(
      "one-channel data-bus utilization: %0.1f%% (target 70%%, %s), %0d cycles after %0d of warm-up",
      utilization, (utilization >= 70.0) ? "met" : "not met", cycle - cycle_start, warmup);
  wait (posting_done);
  wait_jobs(1_000_000);
endtask

// ==========================================================================
// Refresh helpers
// ==========================================================================
localparam int unsigned LAG_OFF_TCK = 32'h4000_0000;
localparam int unsigned INIT_SLACK = 64;

bit phase_monitor;
bit updates_run;
longint unsigned update_bursts;

function automatic logic [31:0] ref_ctrl_value(bit enable, ref_mode_e mode, int unsigned postpone,
                                               int unsigned pullin, int unsigned fallback,
                                               bit self_refresh = 1'b0);
  return (32'(enable) << REF_ENABLE_BIT) | (32'(mode) << REF_MODE_LSB) |
           (32'(postpone) << REF_POSTPONE_LSB) | (32'(pullin) << REF_PULLIN_LSB) |
           (32'(fallback) << REF_FALLBACK_LSB) | (32'(self_refresh) << REF_SR_REQ_BIT);
endfunction

// Reset and bring-up with the refresh setting and the timing overrides in
// place before the init sequence. A later phase first lets every job end.
task automatic start_phase(logic [31:0] ref_value);
  if (phase_monitor) begin
    updates_run = 1'b0;
    u_win.wait_idle();
    wait_jobs(1_000_000);
    monitor_run = 1'b0;
    wait_cycles(600);
  end
  u_host.clear_contents();
  clear_env();
  clear_refresh_events();
  evn_model_reset();
  evn_model_set_build(NUM_CHANNELS, NUM_BANKS);
  assert_reset(12);
  release_reset();
  wait_cycles(2);
  reg_write(REG_REF_CTRL, ref_value);
  bring_up(1'b1);
  setup_ring();
  if (phase_monitor) monitor_run = 1'b1;
  else start_monitor();
  phase_monitor = 1'b1;
endtask

// Changes a device timing value without touching the engine's table.
task automatic device_timing(int unsigned index, int unsigned value);
  timing_index = index;
  timing_value = value;
  ->timing_event;
  #0;
endtask

function automatic longint unsigned sum_of(longint unsigned counts[NUM_CHANNELS]);
  longint unsigned sum;
  sum = 0;
  foreach (counts[c]) sum += counts[c];
  return sum;
endfunction

task automatic chan_read(int unsigned channel, int unsigned offset, output logic [31:0] value);
  reg_read(REG_CHAN_BASE + CHAN_STRIDE_BYTES * channel + offset, value);
endtask

// The engine's REFab and REFpb counters against the device's, taken when
// no refresh lands while the registers are read.
task automatic compare_refresh_counters();
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    bit compared;
    compared = 1'b0;
    for (int attempt = 0; attempt < 8 && !compared; attempt++) begin
      longint unsigned        refab;
      longint unsigned        refpb;
      logic            [31:0] engine_refab;
      logic            [31:0] engine_refpb;
      refab = ddr_refab[c];
      refpb = ddr_refpb[c];
      chan_read(c, CNT_REFAB, engine_refab);
      chan_read(c, CNT_REFPB, engine_refpb);
      wait_cycles(2);
      if (ddr_refab[c] != refab || ddr_refpb[c] != refpb) continue;
      compared = 1'b1;
      if (engine_refab != 32'(refab) || engine_refpb != 32'(refpb)) begin
        fail($sformatf(
             "channel %0d counts %0d REFAB and %0d REFPB, the device saw %0d and %0d",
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

// With pull-in 0 no REFAB comes before its interval boundary, and with
// postpone 1 each boundary forces one at once. So the count lies between the
// boundaries surely passed, less the one that may be in service, and every
// boundary since the init sequence.
function automatic void check_refab_rate(string when);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    longint unsigned elapsed;
    longint unsigned high;
    longint unsigned low;
    elapsed = ddr_tck[c] - longint'(ddr_mrw_tck[c]);
    high    = elapsed / timing_now[T_REFI];
    low     = (elapsed > INIT_SLACK) ? (elapsed - INIT_SLACK) / timing_now[T_REFI] : 0;
    low     = (low > 0) ? low - 1 : 0;
    $display(
        "channel %0d %s: %0d REFAB in %0d tCK since the init sequence, bound %0d to %0d at one per tREFI of %0d tCK",
        c, when, ddr_refab[c], elapsed, low, high, timing_now[T_REFI]);
    if (ddr_refab[c] < low || ddr_refab[c] > high) begin
      fail($sformatf(
           "channel %0d %s: %0d REFAB, outside %0d to %0d", c, when, ddr_refab[c], low, high));
    end
    if (ddr_refpb[c] != 0)
      fail($sformatf("channel %0d: %0d REFPB in all-bank mode", c, ddr_refpb[c]));
  end
endfunction

// Posts whole-record updates to rows that no job reads, paced so that they
// make up the given share of the bursts on the data bus. The window takes
// writes only as fast as the channels drain them, and reads past the age
// cap keep the bus while the read queue is full, so the host's index reads
// are held while the issued writes lag their share by UPDATE_LAG bursts a
// channel. Without the hold the share settles near 27%.
localparam int unsigned UPDATE_LAG = 64;

task automatic row_updates(table_info t, int unsigned rows[$], int unsigned percent);
  longint unsigned reads_start;
  longint unsigned writes_start;
  int unsigned     ar_ready_saved;
  byte unsigned    bytes          [];
  update_bursts  = 0;
  reads_start    = sum_of(ddr_reads);
  writes_start   = sum_of(ddr_writes);
  ar_ready_saved = u_host.ar_ready_pct;
  while (updates_run) begin
    longint unsigned reads;
    longint unsigned writes;
    reads  = sum_of(ddr_reads) - reads_start;
    writes = sum_of(ddr_writes) - writes_start;
    if ((writes + UPDATE_LAG * NUM_CHANNELS) * (100 - percent) < reads * percent) begin
      u_host.ar_ready_pct = 0;
    end else begin
      u_host.ar_ready_pct = ar_ready_saved;
    end
    if (update_bursts * (100 - percent) < reads * percent &&
          u_win.writes_posted - u_win.writes_done < 24) begin
      longint unsigned         addr[$];
      logic            [255:0] data[$];
      logic            [ 31:0] strb[$];
      int unsigned             row;
      row = rows[$urandom_range(rows.size()-1)];
      random_record(t.dim, bytes);
      for (int k = 0; k < t.bursts; k++) begin
        logic [255:0] beat;
        for (int i = 0; i < 32; i++) beat[8*i+:8] = bytes[32*k+i];
        addr.push_back(t.base + 32 * (longint'(row) * t.stride + k));
        data.push_back(beat);
        strb.push_back('1);
      end
      window_beats(addr, data, strb, t.bursts);
      update_bursts += t.bursts;
    end else begin
      wait_cycles(4);
    end
  end
  u_host.ar_ready_pct = ar_ready_saved;
endtask

// ==========================================================================
// Channel counters
// ==========================================================================
localparam int unsigned IDLE_POLLS = 200;
localparam int unsigned CYCLES_SLACK = 2;

// Counters are not cleared: CTRL.CLEAR is never written, so the engine's
// counts and the devices' counts both start at the last reset. Once the
// engine is idle and the window has no write open, CHAN[c] bursts equals
// the device's busy cycles, one RD or WR each. CYCLES advances with the
// clock between two reads.
task automatic check_burst_counters();
  logic            [31:0] status;
  logic            [31:0] bursts;
  logic            [31:0] cycles_first;
  logic            [31:0] cycles_second;
  longint unsigned        cycle_first;
  longint unsigned        cycle_second;
  int unsigned            polls;
  u_win.wait_idle();
  polls = 0;
  do begin
    wait_cycles(16);
    reg_read(REG_STATUS, status);
    polls++;
  end while (status[STATUS_BUSY] && polls < IDLE_POLLS);
  if (status[STATUS_BUSY]) fail("counters: STATUS.BUSY still set before the counters are read");
  wait_cycles(64);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    chan_read(c, CNT_BURSTS, bursts);
    $display("channel %0d: %0d bursts counted, device busy %0d cycles (%0d RD, %0d WR)", c, bursts,
             ddr_busy[c], ddr_reads[c], ddr_writes[c]);
    if (bursts != 32'(ddr_busy[c])) begin
      fail($sformatf(
           "channel %0d counts %0d bursts, the device was busy %0d cycles", c, bursts, ddr_busy[c]
           ));
    end
  end
  cycle_first = cycle;
  reg_read(REG_CYCLES_LO, cycles_first);
  wait_cycles(100);
  cycle_second = cycle;
  reg_read(REG_CYCLES_LO, cycles_second);
  $display("CYCLES advanced %0d over %0d clock cycles", cycles_second - cycles_first,
           cycle_second - cycle_first);
  if (cycles_second - cycles_first + CYCLES_SLACK < 32'(cycle_second - cycle_first)
        || cycles_second - cycles_first > 32'(cycle_second - cycle_first) + CYCLES_SLACK) begin
    fail($sformatf(
         "CYCLES advanced %0d over %0d clock cycles",
         cycles_second - cycles_first,
         cycle_second - cycle_first
         ));
  end
endtask

// ==========================================================================
// 12. All-bank refresh with postpone 1 and pull-in 0
// ==========================================================================
task automatic test_refresh_tight();
  longint unsigned start;
  start_phase(ref_ctrl_value(1'b1, REF_ALL_BANK, 1, 0, 4));
  add_table(0, 34'h0010_0000, 2048, 128);
  enable_engine();
  start = cycle;
  run_jobs('{new_spec(0, 24, 16, 40, 1'b1)});
  wait_jobs(200_000);
  $display("job of %0d rows took %0d cycles", jobs[0].rows, cycle - start);
  check_refab_rate("at the job's end");

  // Idle tail, so the count covers twenty intervals
  while (ddr_tck[0] - longint'(ddr_mrw_tck[0]) < 20 * timing_now[T_REFI]) wait_cycles(64);
  check_refab_rate("after the idle tail");
  compare_refresh_counters();
endtask

// ==========================================================================
// 13. Per-bank refresh at one half and one quarter of 350 ns
// ==========================================================================
task automatic per_bank_phase(int unsigned rfcpb);
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, 8, 8, 4));
  add_table(0, 34'h0010_0000, 1024, 128);
  enable_engine();
  run_jobs('{new_spec(0, 32, 24, 72, 1'b1), new_spec(0, 32, 24, 72)});
  wait_jobs(400_000);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    logic [31:0] forced;
    chan_read(c, CNT_FORCED, forced);
    $display(
        "tRFCpb %0d tCK, channel %0d: %0d REFPB, %0d REFAB, %0d forced, device debt %0d to %0d",
        rfcpb, c, ddr_refpb[c], ddr_refab[c], forced, ddr_debt_low[c], ddr_debt_high[c]);
    if (ddr_refpb[c] == 0) fail($sformatf("channel %0d: no REFPB in per-bank mode", c));
    if (ddr_refab[c] != 0 && forced == 0) begin
      fail($sformatf(
           "channel %0d: %0d REFAB in per-bank mode with no forced refresh to fall back from",
           c,
           ddr_refab[c]
           ));
    end
  end
  compare_refresh_counters();
endtask

task automatic test_refresh_per_bank();
  timing_set[T_RFCPB] = timing_reset[T_RFCAB] / 2;
  per_bank_phase(timing_set[T_RFCPB]);
  timing_set[T_RFCPB] = timing_reset[T_RFCAB] / 4;
  per_bank_phase(timing_set[T_RFCPB]);
endtask

// ==========================================================================
// 14. Forced refresh during a full write drain over every bank
// ==========================================================================
task automatic test_drain_force();
  table_info          t;
  int unsigned        every_row     [$];
  int unsigned        pool          [$];
  int unsigned        in_drain;
  logic        [31:0] forced_before;
  logic        [31:0] forced_after;
  job_spec            busy          [$];

  // Records of rows 16b to 16b + 15 lie in bank field b, DRAM row r / 256
  timing_set[T_REFI] = 1200;
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, 2, 1, 4));
  reg_write(REG_SCHED_WMARK, (32'(16) << 8) | 32'(WQ_DEPTH));
  t = new_table(0, 34'h0010_0000, 2048, 128, 4);
  load_table(t, every_row);
  program_table(t);
  enable_engine();

  // Reads over DRAM rows 2 to 7 of every bank
  for (int r = 512; r < 2048; r++) pool.push_back(r);
  for (int i = 0; i < 2; i++) begin
    busy.push_back(new_spec(0, 64, 32, 64));
    busy[i].row_pool = pool;
  end
  run_jobs(busy);
  while (ddr_reads[0] < 300) wait_cycles(16);
  chan_read(0, CNT_FORCED, forced_before);
  clear_refresh_events();
  phy_log_on = 1'b1;

  // Each round fills the queue with bank-interleaved records of DRAM row 0,
  // junk first and then the record under complementary strobes, and a
  // fenced job reads them back.
  for (int round = 0; round < 4; round++) begin
    int unsigned rows   [$];
    job_spec     fenced;
    for (int j = 0; j < 2; j++) begin
      for (int b = 0; b < 16; b++) rows.push_back(16 * b + 2 * round + j);
    end
    load_table(t, rows, 16, 3, 1'b1);
    mirror_window();
    fenced             = bags_of(0, '{4, 4, 4, 4, 4, 4, 4, 4});
    fenced.fixed_index = rows;
    fenced.fence       = 1'b1;
    run_jobs('{fenced});
    $display("cycle %0d: round %0d of updates answered, %0d WR so far", cycle, round,
             ddr_writes[0]);
  end
  wait_jobs(1_000_000);
  phy_log_on = 1'b0;
  chan_read(0, CNT_FORCED, forced_after);

  // A refresh inside a drain has eight WRs in the 32 cycles before it and
  // one in the 32 cycles after it.
  in_drain = 0;
  foreach (phy_ref_log[i]) begin
    int unsigned writes_before;
    bit          writes_after;
    writes_before = 0;
    writes_after  = 1'b0;
    foreach (phy_wr_log[k]) begin
      if (phy_wr_log[k] < phy_ref_log[i] && phy_wr_log[k] + 32 >= phy_ref_log[i]) writes_before++;
      if (phy_wr_log[k] > phy_ref_log[i] && phy_wr_log[k] <= phy_ref_log[i] + 32)
        writes_after = 1'b1;
    end
    if (writes_before >= 8 && writes_after) in_drain++;
  end
  $display("%0d WR and %0d refreshes logged, %0d refreshes inside a drain, %0d forced",
           phy_wr_log.size(), phy_ref_log.size(), in_drain, forced_after - forced_before);
  if (in_drain == 0) fail("no refresh was issued inside a write drain");
  if (forced_after == forced_before) fail("no refresh was forced during the updates");
endtask

// ==========================================================================
// 15. Fallback REFAB with banks at the pull-in floor
// ==========================================================================
task automatic heavy_reads(table_info t, bit cold_groups, int unsigned job_count);
  int unsigned pool [$];
  job_spec     specs[$];
  for (int unsigned r = 0; r < t.rows; r++) begin
    if ((((r >> 4) & 3) >= 2) == cold_groups) pool.push_back(r);
  end
  for (int i = 0; i < job_count; i++) begin
    specs.push_back(new_spec(0, 64, 48, 64, i[0]));
    specs[i].row_pool = pool;
  end
  run_jobs(specs);
  wait_jobs(1_000_000);
endtask

task automatic test_fallback_floor();
  table_info       t;
  int unsigned     every_row  [           $];
  longint unsigned refab_start[NUM_CHANNELS];
  timing_set[T_REFI] = timing_reset[T_REFI] / 2;
  // Threshold 0 lets the first forced refresh fall back to REFAB
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, 8, 8, 0));
  t = new_table(0, 34'h0010_0000, 2048, 128, 4);
  load_table(t, every_row);
  program_table(t);
  enable_engine();

  // Idle spell: pull-in takes every bank to the floor
  wait_cycles(12_000);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    $display("cycle %0d: channel %0d device debt %0d to %0d after the idle spell", cycle, c,
             ddr_debt_low[c], ddr_debt_high[c]);
    if (ddr_debt_high[c] > evn_ddr_pkg::DEBT_FLOOR + 1) begin
      fail($sformatf(
           "channel %0d: a bank owes %0d after the idle spell, above the floor of %0d",
           c,
           ddr_debt_high[c],
           evn_ddr_pkg::DEBT_FLOOR
           ));
    end
  end

  // Reads to bank groups 0 and 1 while 2 and 3 sit at the floor, then the
  // other way round, so banks hit by a fallback at the floor later climb to
  // their postpone limit.
  clear_refresh_events();
  foreach (refab_start[c]) refab_start[c] = ddr_refab[c];
  heavy_reads(t, 1'b0, 2);
  heavy_reads(t, 1'b1, 2);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    logic [31:0] forced;
    logic [31:0] postponed;
    logic [31:0] most_owed;
    chan_read(c, CNT_FORCED, forced);
    chan_read(c, CNT_POSTPONED, postponed);
    most_owed = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [31:0] owed;
      chan_read(c, CNT_MAX_LAG + 4 * b, owed);
      if (owed > most_owed) most_owed = owed;
    end
    $display(
        "channel %0d: %0d REFAB under heavy reads, %0d with a bank at the floor, %0d REFPB, %0d forced, %0d postponed, most owed %0d",
        c, ddr_refab[c] - refab_start[c], refab_at_floor[c], ddr_refpb[c], forced, postponed,
        most_owed);
    if (ddr_refab[c] == refab_start[c]) fail($sformatf("channel %0d: no fallback REFAB", c));
    else if (refab_at_floor[c] == 0)
      fail($sformatf("channel %0d: no fallback REFAB met a bank at the floor", c));
  end
  compare_refresh_counters();
endtask

// ==========================================================================
// 16. Self-refresh entry with refreshes owed
// ==========================================================================
task automatic test_self_refresh();
  localparam int unsigned POSTPONE = 8;
  logic            [31:0] ref_value;
  longint unsigned        start;
  bit                     entered;
  bit                     left;
  bit                     owed;

  // Per-bank mode without pull-in, so reads leave refreshes owed
  ref_value = ref_ctrl_value(1'b1, REF_PER_BANK, POSTPONE, 0, 4);
  start_phase(ref_value);
  add_table(0, 34'h0010_0000, 2048, 128);
  enable_engine();
  run_jobs('{new_spec(0, 64, 32, 64, 1'b1), new_spec(0, 64, 32, 64)});
  wait_device_debt(2, 40_000, owed);
  if (!owed)
    fail("no bank owed two refreshes under reads, so entry was not tried with refreshes owed");

  // Request under reads, with refreshes at the PHY counted from its write
  $display("cycle %0d: self-refresh requested, device debt %0d to %0d", cycle, ddr_debt_low[0],
           ddr_debt_high[0]);
  power_log(1'b1);
  reg_write(REG_REF_CTRL, ref_value | (32'(1) << REF_SR_REQ_BIT));
  start   = cycle;
  entered = 1'b0;
  while (!entered && cycle - start < 40_000) begin
    wait_cycles(8);
    entered = 1'b1;
    foreach (ddr_sre[c]) if (ddr_sre[c] == 0) entered = 1'b0;
  end
  if (!entered) begin
    fail($sformatf("self-refresh never entered in %0d cycles after the request", cycle - start));
  end else begin
    $display(
        "cycle %0d: every channel in self-refresh, %0d cycles after the request, %0d jobs completed",
        cycle, cycle - start, jobs_checked);
    // Banks owing up to the limit less two enter without being paid down
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (check_sr_entry(c, POSTPONE, REF_PER_BANK, start, "self-refresh entry") == 0) begin
        fail($sformatf(
             "channel %0d entered self-refresh with no bank owing 1 to %0d", c, POSTPONE - 2));
      end
    end
    power_log(1'b0);
    wait_cycles(4 * timing_now[T_REFI] / 2);
  end

  // Release and exit
  reg_write(REG_REF_CTRL, ref_value);
  start = cycle;
  left  = 1'b0;
  while (!left && cycle - start < 4000) begin
    wait_cycles(8);
    left = 1'b1;
    foreach (ddr_srx[c]) if (ddr_srx[c] != ddr_sre[c]) left = 1'b0;
  end
  if (!left) fail("self-refresh not left after the request was cleared");
  wait_jobs(400_000);
  run_jobs('{new_spec(0, 16, 8, 32, 1'b1)});
  wait_jobs();
  foreach (ddr_sre[c]) $display("channel %0d: %0d SRE, %0d SRX", c, ddr_sre[c], ddr_srx[c]);
endtask

// ==========================================================================
// 17. Throughput with refresh against refresh disabled
// ==========================================================================
task automatic ratio_phase(string name, logic [31:0] ref_value, int unsigned percent,
                           output real rate);
  localparam longint unsigned TABLE_BYTES = 64'h4000_0000;
  int unsigned     table_rows;
  int unsigned     job_count;
  int unsigned     warmup;
  int unsigned     window;
  int unsigned     rows_needed  [$];
  int unsigned     update_rows  [$];
  bit              row_seen     [int unsigned];
  job_spec         specs        [$];
  table_info       t;
  longint unsigned busy_start;
  longint unsigned reads_start;
  longint unsigned writes_start;
  longint unsigned cycle_start;
  longint unsigned reads;
  longint unsigned writes;

  if (!$value$plusargs("RATIO_JOBS=%d", job_count)) job_count = 3;
  if (!$value$plusargs("RATIO_WARMUP=%d", warmup)) warmup = 5000;
  if (!$value$plusargs("RATIO_WINDOW=%d", window)) window = 30000;
  table_rows = TABLE_BYTES / 96;
  start_phase(ref_value);
  if (!ref_value[REF_ENABLE_BIT]) device_timing(T_REFI, LAG_OFF_TCK);
  t = new_table(0, 0, table_rows, 128, 3);
  for (int i = 0; i < job_count; i++) begin
    job_spec s;
    s = new_spec(0, 64, 64, 64);
    for (int p = 0; p < 64 * 64; p++) begin
      int unsigned row;
      row = $urandom_range(table_rows - 1);
      s.fixed_index.push_back(row);
      if (!row_seen.exists(row)) begin
        row_seen[row] = 1'b1;
        rows_needed.push_back(row);
      end
    end
    specs.push_back(s);
  end
  while (update_rows.size() < 4096) begin
    int unsigned row;
    row = $urandom_range(table_rows - 1);
    if (!row_seen.exists(row)) update_rows.push_back(row);
  end
  load_table(t, rows_needed, 3, 1);
  program_table(t);
  enable_engine();
  if (percent > 0) begin
    updates_run = 1'b1;
    fork
      row_updates(t, update_rows, percent);
    join_none
  end
  run_jobs(specs);

  wait_cycles(warmup);
  busy_start   = sum_of(ddr_busy);
  reads_start  = sum_of(ddr_reads);
  writes_start = sum_of(ddr_writes);
  cycle_start  = cycle;
  wait_cycles(window);
  reads  = sum_of(ddr_reads) - reads_start;
  writes = sum_of(ddr_writes) - writes_start;
  rate   = real'(sum_of(ddr_busy) - busy_start) / real'(NUM_CHANNELS * (cycle - cycle_start));
  if (jobs_checked == jobs.size())
    fail($sformatf("%s: the jobs ended inside the measurement window", name));
  $display("%s: %0.4f bursts per cycle, %0d RD and %0d WR (%0.1f%% writes), %0d REFAB, %0d REFPB",
           name, rate, reads, writes, 100.0 * real'(writes) / real'(reads + writes), sum_of(
           ddr_refab), sum_of(ddr_refpb));
  updates_run = 1'b0;
  wait_jobs(1_000_000);
endtask

task automatic test_refresh_ratio();
  logic  [31:0] no_refresh;
  logic  [31:0] per_bank;
  logic  [31:0] all_bank;
  logic  [31:0] round_robin;
  real          base        [2];
  real          rate        [2]                                                     [3];
  string        label       [3] = '{"per-bank", "all-bank", "round-robin per-bank"};
  no_refresh  = ref_ctrl_value(1'b0, REF_ALL_BANK, 8, 8, 4);
  per_bank    = ref_ctrl_value(1'b1, REF_PER_BANK, 8, 8, 4);
  all_bank    = ref_ctrl_value(1'b1, REF_ALL_BANK, 8, 8, 4);
  round_robin = ref_ctrl_value(1'b1, REF_ROUND, 8, 8, 4);
  $display("tREFI %0d tCK, tRFCab %0d tCK, tRFCpb %0d tCK", timing_reset[T_REFI],
           timing_reset[T_RFCAB], timing_reset[T_RFCPB]);
  for (int writes = 0; writes < 2; writes++) begin
    int unsigned percent;
    string       traffic;
    percent = writes ? 30 : 0;
    traffic = writes ? "reads with 30% row updates" : "reads only";
    ratio_phase({traffic, ", refresh disabled"}, no_refresh, percent, base[writes]);
    ratio_phase({traffic, ", per-bank"}, per_bank, percent, rate[writes][0]);
    ratio_phase({traffic, ", all-bank"}, all_bank, percent, rate[writes][1]);
    ratio_phase({traffic, ", round-robin per-bank"}, round_robin, percent, rate[writes][2]);
  end
  for (int writes = 0; writes < 2; writes++) begin
    string traffic;
    traffic = writes ? "reads with 30% row updates" : "reads only";
    $display("refresh throughput ratio: %0.1f%% (target 95%%), %s, per-bank",
             100.0 * rate[writes][0] / base[writes], traffic);
    for (int m = 1; m < 3; m++) begin
      $display("%s throughput ratio, for information: %0.1f%%, %s", label[m],
               100.0 * rate[writes][m] / base[writes], traffic);
    end
  end
endtask

// ==========================================================================
// 19. Per-bank refresh rate on an idle channel
// ==========================================================================
// Per-bank mode, postpone 8, pull-in 0, tREFI of 1,562 tCK, which 8 and 16
// banks do not divide. T is the time in tCK from the last MRW of the init
// sequence. The engine's end of the sequence lies at most INIT_SLACK after
// it, and bank k accrues once per tREFI at its stagger, which lies anywhere
// in the interval. So bank k has between floor((T - INIT_SLACK) / tREFI) - 1
// and floor(T / tREFI) + 1 accruals by T. With pull-in 0 no REFPB comes
// before its accrual, and an idle channel pays each accrual within
// REFRESH_DELAY tCK, so the count lies between the accruals by T less
// REFRESH_DELAY and the accruals by T. T is taken half an interval past a
// boundary, so with INIT_SLACK + REFRESH_DELAY below tREFI / 2 each bank's
// REFPB count lies in [floor(T / tREFI) - 1, floor(T / tREFI) + 1].
localparam int unsigned RATE_REFI = 1562;
localparam int unsigned RATE_INTERVALS = 150;
localparam int unsigned REFRESH_DELAY = 200;

task automatic test_refresh_rate();
  longint unsigned elapsed;
  longint unsigned intervals;
  timing_set[T_REFI] = RATE_REFI;
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, 8, 0, 4));
  enable_engine();
  while (ddr_tck[0] - longint'(ddr_mrw_tck[0]) < RATE_INTERVALS * RATE_REFI + RATE_REFI / 2)
    wait_cycles(16);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    elapsed   = ddr_tck[c] - longint'(ddr_mrw_tck[c]);
    intervals = elapsed / timing_now[T_REFI];
    if (elapsed % timing_now[T_REFI] < INIT_SLACK + REFRESH_DELAY) begin
      fail($sformatf(
           "channel %0d: sample %0d tCK past a boundary, too close for the bound",
           c,
           elapsed % timing_now[T_REFI]
           ));
    end
    $display(
        "channel %0d: %0d tCK since the init sequence, %0d intervals of %0d tCK, %0d REFPB, %0d REFAB",
        c, elapsed, intervals, timing_now[T_REFI], ddr_refpb[c], ddr_refab[c]);
    if (ddr_refab[c] != 0)
      fail($sformatf("channel %0d: %0d REFAB on an idle channel in per-bank mode", c, ddr_refab[c]
           ));
    for (int b = 0; b < NUM_BANKS; b++) begin
      longint unsigned refpb;
      refpb = ddr_bank_refresh[c][b] - ddr_refab[c];
      if (refpb + 1 < intervals || refpb > intervals + 1) begin
        fail($sformatf(
             "channel %0d bank %0d: %0d REFPB in %0d tCK, outside %0d to %0d at one per tREFI of %0d tCK",
             c,
             b,
             refpb,
             elapsed,
             intervals - 1,
             intervals + 1,
             timing_now[T_REFI]
             ));
      end
    end
  end
  compare_refresh_counters();
endtask
