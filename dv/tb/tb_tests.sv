// ============================================================================
// tb_tests.sv : top-level test scenarios
// ============================================================================

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic void write_record(table_info t, int unsigned row, logic [15:0] scale,
                                       logic [15:0] bias, logic [3:0] nibble);
    logic [255:0] data[$];
    logic [31:0]  strb[$];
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
      for (int unsigned e = 0; e < j.dim; e++) j.old_vec.push_back(b < bags ? evn_model_vec(b, e) : 16'h0);
    end
    j.race = 1'b1;
  endfunction

  // ==========================================================================
  // 1. One job of several bags through every unit
  // ==========================================================================
  task automatic test_smoke();
    bit          ok;
    logic [255:0] data[$];
    logic [31:0]  strb[$];
    window_burst  b;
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
    s.bag_len[0]  = 0;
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
    job_spec     specs[$];
    bit          ok;
    table_info   late;
    int unsigned every_row[$];
    timing_now[T_FAW] = 30;
    timing_now[T_RRD] = 6;
    timing_now[T_RCD] = 16;
    timing_now[T_RP]  = 16;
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
    string   policy;
    bit      abort;
    job_spec mixed;
    job_spec offset_error;
    job_spec weight_error;
    job_spec write_error;
    job_spec skips;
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
    bad_pos  = 0;
    read_pos = 0;
    for (int b = 0; b < 5; b++) bad_pos += mixed.bag_len[b];
    for (int b = 0; b < 20; b++) read_pos += mixed.bag_len[b];
    bad_pos  += 3;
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
    skips.index_override[4]  = 32'hffff_ffff;
    skips.index_override[20] = 512;

    run_jobs('{mixed, offset_error, weight_error, write_error, skips, new_spec(0, 5, 1, 4)});
    wait_jobs();
  endtask

  // ==========================================================================
  // 6. Reset in mid-traffic, then an access on each port in the first cycle
  // ==========================================================================
  task automatic test_reset();
    logic [31:0]  id_value;
    bit           read_ok;
    bit           write_ok;
    window_burst  first_write;
    logic [255:0] data[$];
    logic [31:0]  strb[$];
    int unsigned  rows[$];

    start_env();
    add_table(0, 34'h0010_0000, 1024, 128);
    start_monitor();
    enable_engine();
    run_jobs('{new_spec(0, 32, 24, 40, 1'b1), new_spec(0, 32, 24, 40), new_spec(0, 32, 24, 40, 1'b1)});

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
    data        = '{256'h5a5a};
    strb        = '{'1};
    first_write = new();
    first_write.id          = 4'h6;
    first_write.addr        = 34'h0000_1000;
    first_write.len         = 0;
    first_write.size        = 3'd5;
    first_write.burst       = 2'b01;
    first_write.data        = data;
    first_write.strb        = strb;
    first_write.expect_resp = RESP_SLVERR;
    release_reset();
    u_win.post_now(first_write);
    fork
      u_axil.read(REG_ID, id_value, read_ok);
      u_axil.write(REG_RING_TAIL, 32'd1, write_ok);
      begin
        @(posedge clk);
        if (!(axil_arvalid && axil_arready)) fail("register read not accepted in the first cycle after reset");
        if (!(axil_awvalid && axil_awready && axil_wvalid && axil_wready)) begin
          fail("register write not accepted in the first cycle after reset");
        end
        if (!(s_awvalid && s_awready)) fail("window write address not accepted in the first cycle after reset");
        if (!(s_wvalid && s_wready)) $display("note: window write data waited for its address after reset");
      end
    join
    u_win.wait_done(first_write);
    reset_expected = 1'b0;
    if (!read_ok || id_value !== ID_VALUE) fail($sformatf("ID read after reset gave 0x%08h", id_value));
    if (!write_ok) fail("RING_TAIL write after reset not completed");
    reg_expect(REG_RING_TAIL, 1, 32'hffff);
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
    int unsigned pool[$];
    int unsigned updated[$];
    int unsigned order[$];
    int unsigned reversed[$];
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
    for (int p = 0; p < 15; p++) fenced.fixed_index.push_back(updated[p % 6]);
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
    after = new();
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
      else if (value === race_job.old_vec[b * 32]) old_bags++;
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
        fail($sformatf("model gives 0x%04h for element %0d of the nine-row bag, expected 0x3c03",
                       evn_model_vec(0, e), e));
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

    decreasing = new_spec(0, 12, 4, 8);
    decreasing.decrease_at_bag = 5;
    bad_table   = new_spec(7, 3, 1, 4);
    bad_out     = new_spec(0, 3, 1, 4);
    bad_out.out_shift = 16;
    bad_offs    = new_spec(0, 3, 1, 4);
    bad_offs.offs_shift = 2;
    bad_dim     = new_spec(5, 3, 1, 4);
    bad_stride  = new_spec(6, 3, 1, 4);
    bad_weights = new_spec(0, 3, 1, 4, 1'b1);
    bad_weights.wgt_shift = 1;
    run_jobs('{decreasing, bad_table, bad_out, bad_offs, bad_dim, bad_stride, bad_weights,
               new_spec(0, 4, 1, 6, 1'b1)});
    wait_jobs();
  endtask

  // ==========================================================================
  // 10. Host abort with several jobs in flight
  // ==========================================================================
  task automatic test_host_abort();
    job_spec     specs[$];
    logic [31:0] value;
    int unsigned head;
    int unsigned polls;
    bit          seen_abort;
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
    if (head > jobs.size()) fail($sformatf("RING_HEAD %0d after abort, only %0d posted", head, jobs.size()));

    // Every dispatched job has its record before fetching resumes
    polls = 0;
    while (jobs_checked < head) begin
      wait_cycles(16);
      if (++polls > 20000) $fatal(1, "%0d of %0d dispatched jobs have records after abort", jobs_checked, head);
    end
    wait_cycles(500);
    if (jobs_checked != head) fail($sformatf("%0d records after abort, RING_HEAD %0d", jobs_checked, head));
    if (host_aborts_seen == 0) fail("abort arrived with no job in flight, so nothing was aborted");
    seen_abort = 1'b0;
    for (int i = 0; i < head && i < jobs.size(); i++) begin
      if (jobs[i].status == ST_HOST_ABORT) seen_abort = 1'b1;
      else if (seen_abort) fail($sformatf("job %0d completed normally after an earlier HOST_ABORT", i));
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
    int unsigned     rows_needed[$];
    bit              row_seen[int unsigned];
    job_spec         specs[$];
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
    $display("one-channel data-bus utilization: %0.1f%% (target 70%%, %s), %0d cycles after %0d of warm-up",
             utilization, (utilization >= 70.0) ? "met" : "not met", cycle - cycle_start, warmup);
    wait (posting_done);
    wait_jobs(1_000_000);
  endtask
