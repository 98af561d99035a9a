// ============================================================================
// tb_tests_ecc_policy.sv : ECC error policies, races and wait bound
// ============================================================================

// ==========================================================================
// Host bus probe
// ==========================================================================
// First cycle of every read and write address seen on the host master, so
// a test can tell which job was fetching while another completed.
bit              policy_probe_on;
longint unsigned policy_read_at  [longint unsigned];
longint unsigned policy_write_at [longint unsigned];

always @(posedge clk) begin
  if (rst_n && policy_probe_on) begin
    if (m_arvalid && m_arready && !policy_read_at.exists(m_araddr))
      policy_read_at[m_araddr] = cycle;
    if (m_awvalid && m_awready && !policy_write_at.exists(m_awaddr))
      policy_write_at[m_awaddr] = cycle;
  end
end

function automatic void policy_probe_start();
  policy_read_at.delete();
  policy_write_at.delete();
  policy_probe_on = 1'b1;
endfunction

// First read of a job's index array, 0 if none
function automatic longint unsigned policy_first_index_read(job_info j);
  longint unsigned first;
  longint unsigned low;
  longint unsigned high;
  low = 0;
  for (int i = 7; i >= 0; i--) low = (low << 8) | u_host.read8(j.desc_addr + 16 + i);
  high  = low + 4 * j.rows;
  first = 0;
  foreach (policy_read_at[addr]) begin
    if (addr + 32 > low && addr < high && (first == 0 || policy_read_at[addr] < first))
      first = policy_read_at[addr];
  end
  return first;
endfunction

// Write of a job's completion record, 0 if none
function automatic longint unsigned policy_record_write(job_info j);
  longint unsigned addr;
  addr = CQ_ADDR + 32 * (j.seq % cq_size);
  return policy_write_at.exists(addr) ? policy_write_at[addr] : 0;
endfunction

// ==========================================================================
// Intended outcomes
// ==========================================================================
// The model's record of a finished job against the outcome the test was
// built for, so that a job placed wrongly cannot pass as a clean run. The
// model, not this table, gives the expected record of the engine.
typedef struct {
  job_info     job;
  status_e     status;
  bit          ecc_skip;
  int          position;
  int unsigned skips;
} policy_intent_t;

policy_intent_t policy_intents[$];

function automatic void policy_intend(job_info j, status_e status, bit ecc_skip, int position,
                                      int unsigned skips);
  policy_intent_t intent;
  intent.job      = j;
  intent.status   = status;
  intent.ecc_skip = ecc_skip;
  intent.position = position;
  intent.skips    = skips;
  policy_intents.push_back(intent);
endfunction

function automatic void policy_check_intents(string name);
  foreach (policy_intents[i]) begin
    policy_intent_t        intent;
    logic           [31:0] status_word;
    logic           [31:0] position;
    intent = policy_intents[i];
    void'(evn_model_run_job(intent.job.desc_addr, intent.job.ring_index));
    status_word = evn_model_cpl(0);
    position    = (intent.status inside {ST_OK}) ? evn_model_cpl(3) : evn_model_cpl(5);
    if (status_word[3:0] != 4'(intent.status) || status_word[10] != intent.ecc_skip ||
        (intent.position >= 0 && position != 32'(intent.position)) ||
        evn_model_cpl(
            4
        ) != intent.skips) begin
      fail($sformatf(
           "%s: job %0d, the model gives status 0x%08h, position %0d, %0d skips, the test was built for %s%s at %0d with %0d skips",
           name,
           intent.job.seq,
           status_word,
           position,
           evn_model_cpl(
               4
           ),
           intent.status.name(),
           intent.ecc_skip ? " and bit 10" : "",
           intent.position,
           intent.skips
           ));
    end
  end
  policy_intents.delete();
endfunction

// Status of the engine's record, as check_record kept it
function automatic void policy_expect_status(string name, job_info j, status_e status);
  if (j.status != int'(status))
    fail($sformatf(
         "%s: job %0d completed with status %0d, %s expected", name, j.seq, j.status, status.name()
         ));
endfunction

// A job over the given rows with an index out of range at each position
// of out_of_range
function automatic job_spec policy_spec(table_info t, int unsigned rows[$], int unsigned bag_rows,
                                        bit abort_policy, int unsigned out_of_range[$] = '{});
  job_spec s;
  s = ecc_spec(t, rows, bag_rows, abort_policy, abort_policy);
  foreach (out_of_range[i]) s.index_override[out_of_range[i]] = t.rows + 7 * i + 3;
  return s;
endfunction

// Clean rows with the given rows placed at the given positions
function automatic void policy_rows(table_info t, ref int unsigned rows[$],
                                    input int unsigned count, ref bit excluded[int unsigned],
                                    input int unsigned place_rows[$],
                                    input int unsigned place_at[$]);
  rows.delete();
  ecc_fill_rows(t, rows, count, excluded);
  foreach (place_at[i]) rows[place_at[i]] = place_rows[i];
endfunction

// ==========================================================================
// Uncorrectable rows with later jobs in flight
// ==========================================================================
// Rows 0 to 7 of the D = 128 table are uncorrectable and rows 8 to 23 hold
// one corrected word each. Under the abort policy the bad row sits near the
// end of a long job, so the fetcher has moved on to the next jobs, and the
// corrected rows behind it must be discarded unchecked and uncounted. A
// plain table and a D = 512 ECC table share the ring. Every record and
// vector is compared with the model, and each later job must have read its
// indices before the aborted job's record was written.
localparam int unsigned INFLIGHT_ROWS = 1024;
localparam int unsigned INFLIGHT_BAD = 8;
localparam int unsigned INFLIGHT_SINGLE = 16;

task automatic test_ecc_policy_inflight();
  string       name;
  table_info   ecc_table;
  table_info   plain_table;
  table_info   wide_table;
  int unsigned rows        [$];
  bit          marked      [int unsigned];
  job_info     aborted     [$];
  job_info     j;
  int unsigned overtaken;
  name = "uncorrectable rows with later jobs in flight";
  start_env();
  add_table(0, 34'h0010_0000, INFLIGHT_ROWS, 128, 0, 16, 1, 1'b1);
  add_table(1, 34'h0040_0000, 512, 64);
  add_table(2, 34'h0080_0000, 96, 512, 0, 16, 1, 1'b1);
  wait_window_landed();
  ecc_table   = tables[0];
  plain_table = tables[1];
  wide_table  = tables[2];

  // Bad and corrected rows
  for (int unsigned r = 0; r < INFLIGHT_BAD; r++) begin
    ecc_flip_double(ecc_table, r);
    ecc_expect_outcome(ecc_table, r, 1'b1, 0);
    marked[r] = 1'b1;
  end
  for (int unsigned r = INFLIGHT_BAD; r < INFLIGHT_BAD + INFLIGHT_SINGLE; r++) begin
    ecc_flip_single(ecc_table, r);
    ecc_expect_outcome(ecc_table, r, 1'b0, 1);
    marked[r] = 1'b1;
  end
  for (int unsigned r = 0; r < 4; r++) begin
    ecc_flip_double(wide_table, r);
    ecc_expect_outcome(wide_table, r, 1'b1, 0);
  end
  start_monitor();
  enable_engine();
  policy_probe_start();

  // Abort near the end of a long job, corrected rows before and after it
  policy_rows(ecc_table, rows, 240, marked, '{8, 9, 0, 10, 1, 11}, '{20, 100, 215, 220, 230, 239});
  j = build_job(policy_spec(ecc_table, rows, 40, 1'b1));
  policy_intend(j, ST_ABORT_ECC, 1'b0, 215, 0);
  aborted.push_back(j);

  // Later jobs: plain, skip policy with two bad rows, and ECC at D = 512
  j = build_job(new_spec(1, 4, 20, 30, 1'b1));
  policy_rows(ecc_table, rows, 120, marked, '{12, 2, 3, 13}, '{5, 30, 31, 119});
  j = build_job(policy_spec(ecc_table, rows, 30, 1'b0));
  policy_intend(j, ST_OK, 1'b1, 30, 2);
  rows.delete();
  for (int unsigned i = 0; i < 60; i++) rows.push_back(4 + $urandom_range(wide_table.rows - 5));
  rows[45] = 0;
  j = build_job(policy_spec(wide_table, rows, 15, 1'b0));
  policy_intend(j, ST_OK, 1'b1, 45, 1);
  reg_write(REG_RING_TAIL, ring_tail);

  // Abort at position 3 of a job of 400 rows, with a plain job behind it
  policy_rows(ecc_table, rows, 400, marked, '{14, 4, 15}, '{1, 3, 200});
  j = build_job(policy_spec(ecc_table, rows, 50, 1'b1));
  policy_intend(j, ST_ABORT_ECC, 1'b0, 3, 0);
  aborted.push_back(j);
  j = build_job(new_spec(1, 6, 10, 40, 1'b0));

  // Abort at the first row of bag 2 of a D = 512 job, then the last row of
  // a D = 128 job
  rows.delete();
  for (int unsigned i = 0; i < 48; i++) rows.push_back(4 + $urandom_range(wide_table.rows - 5));
  rows[24] = 1;
  j = build_job(policy_spec(wide_table, rows, 12, 1'b1));
  policy_intend(j, ST_ABORT_ECC, 1'b0, 24, 0);
  aborted.push_back(j);
  policy_rows(ecc_table, rows, 90, marked, '{16, 5}, '{10, 89});
  j = build_job(policy_spec(ecc_table, rows, 30, 1'b1));
  policy_intend(j, ST_ABORT_ECC, 1'b0, 89, 0);
  aborted.push_back(j);
  policy_rows(ecc_table, rows, 100, marked, '{17, 6}, '{0, 64});
  j = build_job(policy_spec(ecc_table, rows, 16, 1'b0));
  policy_intend(j, ST_OK, 1'b1, 64, 1);
  reg_write(REG_RING_TAIL, ring_tail);

  // Outcomes. The model runs each job again for the intents, which moves
  // its counters, so the counters are compared first.
  ecc_finish(7, 8);
  policy_check_intents(name);
  overtaken = 0;
  foreach (aborted[i]) begin
    longint unsigned index_read;
    longint unsigned record;
    policy_expect_status(name, aborted[i], ST_ABORT_ECC);
    if (aborted[i].seq + 1 >= jobs.size()) continue;
    index_read = policy_first_index_read(jobs[aborted[i].seq+1]);
    record     = policy_record_write(aborted[i]);
    $display(
        "%s: job %0d read its indices in cycle %0d, aborted job %0d wrote its record in cycle %0d",
        name, aborted[i].seq + 1, index_read, aborted[i].seq, record);
    if (index_read != 0 && record != 0 && index_read < record) overtaken++;
  end
  if (overtaken == 0)
    fail($sformatf(
         "%s: no later job read its indices before the aborted job ahead of it completed, so no job was in flight",
         name
         ));
  policy_probe_on = 1'b0;
endtask

// ==========================================================================
// Uncorrectable row ahead of a fetch error
// ==========================================================================
// Design review case E2 at a smaller size: bags of 32, the bad row at
// position 50 (bag 1) and a fetch error later in the job, which the
// fetcher finds long before the row reaches the check stage. Each job runs
// under both policies. Two jobs put the fetch error first, so the bad row
// is never released and never counted.
localparam int unsigned FIRST_ERROR_BAGS = 6;
localparam int unsigned FIRST_ERROR_BAG_ROWS = 32;
localparam int unsigned FIRST_ERROR_BAD_AT = 50;

task automatic test_ecc_first_error();
  string       name;
  table_info   t;
  int unsigned rows    [$];
  bit          marked  [int unsigned];
  job_spec     s;
  job_info     j;
  int unsigned bad_row;
  int unsigned length;
  name   = "uncorrectable row ahead of a fetch error";
  length = FIRST_ERROR_BAGS * FIRST_ERROR_BAG_ROWS;
  start_env();
  add_table(0, 34'h0010_0000, 1024, 128, 0, 16, 1, 1'b1);
  wait_window_landed();
  t = tables[0];
  for (int unsigned r = 0; r < 16; r++) begin
    ecc_flip_double(t, r);
    ecc_expect_outcome(t, r, 1'b1, 0);
    marked[r] = 1'b1;
  end
  start_monitor();
  enable_engine();

  bad_row = 0;
  for (int policy = 1; policy >= 0; policy--) begin
    bit abort_policy;
    abort_policy = policy[0];

    // A later index out of range
    policy_rows(t, rows, length, marked, '{bad_row}, '{FIRST_ERROR_BAD_AT});
    s = policy_spec(t, rows, FIRST_ERROR_BAG_ROWS, abort_policy, '{150});
    j = build_job(s);
    if (abort_policy) policy_intend(j, ST_ABORT_ECC, 1'b0, FIRST_ERROR_BAD_AT, 0);
    else policy_intend(j, ST_OK, 1'b1, FIRST_ERROR_BAD_AT, 2);
    bad_row++;

    // A later error response on an index read
    policy_rows(t, rows, length, marked, '{bad_row}, '{FIRST_ERROR_BAD_AT});
    s = policy_spec(t, rows, FIRST_ERROR_BAG_ROWS, abort_policy);
    s.index_error_pos.push_back(130);
    j = build_job(s);
    if (abort_policy) policy_intend(j, ST_ABORT_ECC, 1'b0, FIRST_ERROR_BAD_AT, 0);
    else policy_intend(j, ST_ABORT_READ, 1'b1, -1, 1);
    bad_row++;

    // A later decreasing offset, at bag 4
    policy_rows(t, rows, length, marked, '{bad_row}, '{FIRST_ERROR_BAD_AT});
    s = policy_spec(t, rows, FIRST_ERROR_BAG_ROWS, abort_policy);
    s.decrease_at_bag = 4;
    j = build_job(s);
    if (abort_policy) policy_intend(j, ST_ABORT_ECC, 1'b0, FIRST_ERROR_BAD_AT, 0);
    else policy_intend(j, ST_ABORT_BAG, 1'b1, 4, 1);
    bad_row++;

    // All three, in index order behind the bad row
    policy_rows(t, rows, length, marked, '{bad_row}, '{FIRST_ERROR_BAD_AT});
    s = policy_spec(t, rows, FIRST_ERROR_BAG_ROWS, abort_policy, '{100});
    s.index_error_pos.push_back(140);
    s.decrease_at_bag = 5;
    j = build_job(s);
    if (abort_policy) policy_intend(j, ST_ABORT_ECC, 1'b0, FIRST_ERROR_BAD_AT, 0);
    else policy_intend(j, ST_ABORT_READ, 1'b1, -1, 2);
    bad_row++;
    reg_write(REG_RING_TAIL, ring_tail);

    // A read error ahead of the bad row, which is then never released
    policy_rows(t, rows, length, marked, '{bad_row}, '{FIRST_ERROR_BAD_AT});
    s = policy_spec(t, rows, FIRST_ERROR_BAG_ROWS, abort_policy);
    s.index_error_pos.push_back(20);
    j = build_job(s);
    policy_intend(j, ST_ABORT_READ, 1'b0, -1, 0);
    bad_row++;

    // An index out of range ahead of the bad row
    policy_rows(t, rows, length, marked, '{bad_row}, '{FIRST_ERROR_BAD_AT});
    s = policy_spec(t, rows, FIRST_ERROR_BAG_ROWS, abort_policy, '{20});
    j = build_job(s);
    if (abort_policy) policy_intend(j, ST_ABORT_INDEX, 1'b0, 20, 0);
    else policy_intend(j, ST_OK, 1'b1, 20, 2);
    bad_row++;
    reg_write(REG_RING_TAIL, ring_tail);
    wait_jobs();
  end

  // Bad rows released: four under the abort policy, five under skip. The
  // model runs each job again for the intents, so the counters go first.
  ecc_finish(0, 9);
  policy_check_intents(name);
endtask

// ==========================================================================
// Row updates racing gathers on an ECC table
// ==========================================================================
// As for plain tables, a self-refresh request holds every channel so that
// the test sets which of a row's read piece and its update the queue takes
// first. Early rows are updated before the job is posted and late rows once
// every piece of the job is queued. Half of the late rows get a whole new
// record, the other half one new burst with its check bytes. The stride of
// four bursts keeps each record in one page. Each bag must match the old or
// the new record as the acceptance order of its own bursts says, and no
// row may be corrected or found uncorrectable.
// Pieces and update bursts must each fit the queues of the one channel,
// which issue nothing in self-refresh.
localparam int unsigned ECC_RACE_ROWS = 60;
localparam int unsigned ECC_RACE_EARLY = 8;
localparam int unsigned ECC_RACE_LATE = 16;
localparam int unsigned ECC_RACE_STRIDE = 4;

// New bursts first to first + count - 1 of a row, from a fresh record
function automatic void ecc_race_update(table_info t, int unsigned row, int unsigned first,
                                        int unsigned count);
  byte unsigned         bytes[];
  logic         [255:0] data [$ ];
  logic         [ 31:0] strb [$ ];
  random_record(t.dim, bytes, 11, 17, 1'b1);
  for (int unsigned k = first; k < first + count; k++) begin
    logic [255:0] beat;
    for (int i = 0; i < 32; i++) beat[8*i+:8] = bytes[32*k+i];
    data.push_back(beat);
    strb.push_back('1);
  end
  void'(window_post(t.base + 32 * (longint'(row) * t.stride + first), data, strb));
endfunction

// Cycle of the first logged access to a burst, and whether there was one
function automatic bit ecc_race_accepted(access_t log[$], longint unsigned key,
                                         output longint unsigned at);
  at = 0;
  foreach (log[i]) begin
    if (log[i].key == key) begin
      at = log[i].cycle;
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

task automatic test_ecc_race();
  string                  name;
  logic            [31:0] ref_value;
  table_info              t;
  job_spec                racing;
  job_info                j;
  int unsigned            order     [$];
  int unsigned            burst_of  [int unsigned];
  longint unsigned        from;
  longint unsigned        to;
  longint unsigned        start;
  bit                     seen;
  int unsigned            old_bags;
  int unsigned            new_bags;
  int unsigned            same_bags;
  name      = "gathers racing updates on an ECC table";
  ref_value = ref_ctrl_value(1'b1, REF_PER_BANK, 8, 2, 4);
  start_phase(ref_value);
  power_log(1'b1);
  add_table(0, 34'h0030_0000, 1024, 128, ECC_RACE_STRIDE, 16, 1, 1'b1);
  t = tables[0];
  wait_window_landed();
  enable_engine();
  for (int r = 0; r < t.rows; r++) order.push_back(r);
  order.shuffle();
  order = order[0:ECC_RACE_ROWS-1];

  // Hold every channel in self-refresh
  set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
  wait_every_channel(CMD_SRE, from, RACE_WAIT, seen);
  if (!seen) fail($sformatf("%s: self-refresh not entered on every channel", name));

  // The job of one-row bags, its vectors before any update kept
  racing = new();
  racing.table_id = t.id;
  racing.weighted = 1'b1;
  for (int i = 0; i < ECC_RACE_ROWS; i++) begin
    racing.fixed_index.push_back(order[i]);
    racing.bag_len.push_back(1);
  end
  j = build_job(racing);
  save_old_vectors(j);
  foreach (read_accepts[c]) begin
    read_accepts[c].delete();
    write_accepts[c].delete();
  end
  access_log_on = 1'b1;

  // Early updates, then the job, then the late updates
  for (int i = 0; i < ECC_RACE_EARLY; i++) ecc_race_update(t, order[i], 0, t.bursts);
  u_win.wait_idle();
  reg_write(REG_RING_TAIL, ring_tail);
  start = cycle;
  while (reads_logged() < ECC_RACE_ROWS * t.bursts && cycle - start < RACE_WAIT) wait_cycles(8);
  if (reads_logged() < ECC_RACE_ROWS * t.bursts)
    fail($sformatf(
         "%s: %0d of %0d read bursts queued in self-refresh",
         name,
         reads_logged(),
         ECC_RACE_ROWS * t.bursts
         ));
  for (int i = ECC_RACE_EARLY; i < ECC_RACE_EARLY + ECC_RACE_LATE; i++) begin
    if (i % 2 == 0) begin
      ecc_race_update(t, order[i], 0, t.bursts);
    end else begin
      burst_of[i] = $urandom_range(t.bursts - 1);
      ecc_race_update(t, order[i], burst_of[i], 1);
    end
  end
  u_win.wait_idle();
  wait_cycles(200);
  set_ref_ctrl(ref_value, from, to);
  wait_jobs();
  access_log_on = 1'b0;

  // Each bag against the acceptance order of its row's bursts
  void'(evn_model_run_job(j.desc_addr, j.ring_index));
  old_bags  = 0;
  new_bags  = 0;
  same_bags = 0;
  for (int b = 0; b < ECC_RACE_ROWS; b++) begin
    bit expect_old;
    bit updated;
    bit agrees;
    expect_old = 1'b0;
    updated    = 1'b0;
    for (int unsigned k = 0; k < t.bursts; k++) begin
      int unsigned     channel;
      longint unsigned key;
      longint unsigned read_at;
      longint unsigned write_at;
      decode_burst(t.base + 32 * (longint'(order[b]) * t.stride + k), channel, key);
      if (!ecc_race_accepted(read_accepts[channel], key, read_at)) begin
        fail(
            $sformatf(
            "%s: bag %0d, row %0d, burst %0d not read on channel %0d", name, b, order[b], k, channel
            ));
        continue;
      end
      if (!ecc_race_accepted(write_accepts[channel], key, write_at)) continue;
      updated = 1'b1;
      // A write and a read accepted in one cycle count as the write first.
      if (read_at < write_at) expect_old = 1'b1;
      if ((b < ECC_RACE_EARLY) == (read_at < write_at))
        fail($sformatf(
             "%s: bag %0d, row %0d, burst %0d, %s update accepted in cycle %0d, read in cycle %0d",
             name,
             b,
             order[b],
             k,
             (b < ECC_RACE_EARLY) ? "early" : "late",
             write_at,
             read_at
             ));
    end
    agrees = 1'b1;
    for (int e = 0; e < t.dim; e++) begin
      logic [15:0] value;
      logic [15:0] expect_value;
      value        = host_read16(j.out_addr + 2 * t.dim * b + 2 * e);
      expect_value = expect_old ? j.old_vec[b*t.dim+e] : evn_model_vec(b, e);
      if (value !== expect_value) agrees = 1'b0;
    end
    if (!agrees)
      fail($sformatf(
           "%s: bag %0d, row %0d, vector is not the %s record's",
           name,
           b,
           order[b],
           expect_old ? "old" : "new"
           ));
    if (!updated) same_bags++;
    else if (expect_old) old_bags++;
    else new_bags++;
  end
  $display("%s: %0d bags read the old record, %0d the new one, %0d rows not updated", name,
           old_bags, new_bags, same_bags);
  if (old_bags == 0 || new_bags == 0)
    fail($sformatf("%s: the updates did not fall on both sides of the reads", name));
  power_log_on = 1'b0;
  ecc_finish(0, 0);
  if (evn_model_ecc_corrected() != 0 || evn_model_ecc_uncorrected() != 0)
    fail($sformatf(
         "%s: the model counts %0d corrected words and %0d bad rows, the updates hold none",
         name,
         evn_model_ecc_corrected(),
         evn_model_ecc_uncorrected()
         ));
endtask

// ==========================================================================
// Worst-case wait with ten-burst pieces
// ==========================================================================
// The fallback test of the wait bound on a D = 512 ECC table, whose records
// are the largest of either format. A stride of 16 bursts keeps every
// record in one page, so every piece has ten bursts.
localparam int unsigned WAIT_WORST_ROWS = 1024;
localparam int unsigned WAIT_WORST_STRIDE = 16;
localparam int unsigned WAIT_WORST_JOBS = 1;

task automatic test_ecc_wait_worst();
  if (record_burst_count(DIM_LIMIT, 1'b1) != MAX_REC_BURSTS)
    fail($sformatf(
         "the ECC record of D %0d takes %0d bursts, the largest record %0d",
         DIM_LIMIT,
         record_burst_count(
             DIM_LIMIT, 1'b1
         ),
         MAX_REC_BURSTS
         ));
  fallback_age_run("fallback REFAB with a ten-burst read past the age cap", DIM_LIMIT, 1'b1,
                   WAIT_WORST_ROWS, WAIT_WORST_STRIDE, WAIT_WORST_JOBS);
  check_ecc_counters();
endtask
