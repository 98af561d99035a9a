// ============================================================================
// tb_tests_ecc.sv : inline ECC record tests
// ============================================================================

// ==========================================================================
// Helpers
// ==========================================================================
// Words of a record that the code checks, and the stored record's words
function automatic int unsigned ecc_checked_words(int unsigned dim);
  return (4 + dim / 2 + 6) / 7;
endfunction

function automatic int unsigned ecc_stored_words(int unsigned dim);
  return 4 * record_burst_count(dim, 1'b1);
endfunction

// A job over the given rows in order, cut into bags of bag_rows
function automatic job_spec ecc_spec(table_info t, int unsigned rows[$], int unsigned bag_rows,
                                     bit abort_policy = 1'b0, bit weighted = 1'b0);
  job_spec     s;
  int unsigned left;
  s              = new();
  s.table_id     = t.id;
  s.abort_policy = abort_policy;
  s.weighted     = weighted;
  s.fixed_index  = rows;
  left           = rows.size();
  while (left > 0) begin
    s.bag_len.push_back(left < bag_rows ? left : bag_rows);
    left -= s.bag_len[$];
  end
  return s;
endfunction

// Random rows of a table, none of them in the excluded set
function automatic void ecc_fill_rows(table_info t, ref int unsigned rows[$],
                                      input int unsigned count, ref bit excluded[int unsigned]);
  repeat (count) begin
    int unsigned row;
    do row = $urandom_range(t.rows - 1); while (excluded.exists(row));
    rows.push_back(row);
  end
endfunction

// Row list with the flipped rows spread among clean ones
function automatic void ecc_shuffle(ref int unsigned rows[$]);
  rows.shuffle();
endfunction

// A random bit of a checked word that the code covers: a data bit of a
// byte below the record length, or a check bit
function automatic int unsigned ecc_covered_bit(table_info t, int unsigned word);
  int unsigned used;
  int unsigned pick;
  used = 4 + t.dim / 2 - 7 * word;
  if (used > 7) used = 7;
  pick = $urandom_range(8 * used + 7);
  return (pick < 8 * used) ? pick : 56 + pick - 8 * used;
endfunction

task automatic ecc_flip_single(table_info t, int unsigned row);
  int unsigned word;
  word = $urandom_range(ecc_checked_words(t.dim) - 1);
  flip_word_bit(t, row, word, ecc_covered_bit(t, word));
endtask

task automatic ecc_expect_outcome(table_info t, int unsigned row, bit uncorrectable,
                                  int unsigned corrected);
  if (row_uncorrectable(
          t, row
      ) != uncorrectable || (!uncorrectable && row_corrected_words(
          t, row
      ) != corrected)) begin
    fail($sformatf(
         "table %0d row %0d: model outcome 0x%08h after the flips, expected %s %0d",
         t.id,
         row,
         evn_model_row_outcome(
             t.id, row
         ),
         uncorrectable ? "uncorrectable" : "corrected words",
         corrected
         ));
  end
endtask

// The counters must have moved as far as the test meant them to, so that a
// flip placed wrongly cannot pass as a clean run.
task automatic ecc_finish(int unsigned min_corrected, int unsigned min_uncorrectable);
  wait_jobs();
  check_ecc_counters();
  if (evn_model_ecc_corrected() < min_corrected)
    fail($sformatf(
         "model counts %0d corrected words, the test meant at least %0d",
         evn_model_ecc_corrected(),
         min_corrected
         ));
  if (evn_model_ecc_uncorrected() < min_uncorrectable)
    fail($sformatf(
         "model counts %0d uncorrectable rows, the test meant at least %0d",
         evn_model_ecc_uncorrected(),
         min_uncorrectable
         ));
endtask

// ==========================================================================
// Single-bit errors at every bit of a word
// ==========================================================================
// D = 128 checks words 0 to 9. Rows 0 to 63 take bit k of the header word
// (scale, bias and the first three nibble bytes), rows 64 to 127 bit k of
// nibble word 4, 56 to 63 being the check byte. Rows 128 to 135 take one
// flip in each of two to nine words. Every flipped row is read once under
// each policy.
task automatic test_ecc_single_bit();
  table_info   t;
  int unsigned rows  [$];
  bit          marked[int unsigned];
  start_env();
  add_table(0, 34'h0010_0000, 512, 128, 0, 16, 1, 1'b1);
  wait_window_landed();
  t = tables[0];
  for (int unsigned k = 0; k < 64; k++) begin
    flip_word_bit(t, k, 0, k);
    flip_word_bit(t, 64 + k, 4, k);
  end
  for (int unsigned r = 128; r < 136; r++) begin
    for (int unsigned w = 0; w < r - 126; w++) begin
      int unsigned word;
      word = (w * 3 + r) % 10;
      flip_word_bit(t, r, word, ecc_covered_bit(t, word));
    end
  end
  for (int unsigned r = 0; r < 136; r++) begin
    marked[r] = 1'b1;
    ecc_expect_outcome(t, r, 1'b0, r < 128 ? 1 : r - 126);
  end
  for (int unsigned r = 0; r < 136; r++) rows.push_back(r);
  ecc_fill_rows(t, rows, 40, marked);
  ecc_shuffle(rows);

  start_monitor();
  enable_engine();
  run_jobs('{ecc_spec(t, rows, 22, 1'b0, 1'b1), ecc_spec(t, rows, 17, 1'b1, 1'b0)});
  ecc_finish(2 * 128 + 2 * 44, 0);
endtask

// ==========================================================================
// Double-bit errors, skip and abort policies
// ==========================================================================
// Two flips in one checked word give an even syndrome. Five and seven
// flips in the check byte give the unused odd weights. The abort jobs put
// the bad row at the first position of a bag, inside a bag, at the last
// position of the job and at position 0, with later jobs in flight. Four
// more jobs start at OFFS[0] = 37 with the bad row at position 13, under
// each policy, with and without an index read error at position 22.
task automatic ecc_flip_double(table_info t, int unsigned row);
  int unsigned word;
  int unsigned first;
  int unsigned second;
  word  = $urandom_range(ecc_checked_words(t.dim) - 1);
  first = ecc_covered_bit(t, word);
  do second = ecc_covered_bit(t, word); while (second == first);
  flip_word_bit(t, row, word, first);
  flip_word_bit(t, row, word, second);
endtask

task automatic test_ecc_double_bit();
  table_info   t;
  int unsigned rows      [$];
  int unsigned bad       [$];
  bit          marked    [int unsigned];
  job_spec     specs     [$];
  job_spec     kept      [$];
  int unsigned keep_mask;
  start_env();
  add_table(0, 34'h0010_0000, 1024, 128, 0, 16, 1, 1'b1);
  add_table(1, 34'h0040_0000, 256, 224, 0, 16, 1, 1'b1);
  wait_window_landed();
  t = tables[0];

  // Bad rows: 0 to 11 two bits, 12 and 13 five and seven check bits
  for (int unsigned r = 0; r < 12; r++) ecc_flip_double(t, r);
  for (int unsigned k = 0; k < 5; k++) flip_word_bit(t, 12, 3, 56 + k);
  for (int unsigned k = 0; k < 7; k++) flip_word_bit(t, 13, 7, 56 + k);
  for (int unsigned r = 0; r < 14; r++) begin
    marked[r] = 1'b1;
    ecc_expect_outcome(t, r, 1'b1, 0);
  end
  for (int unsigned r = 0; r < 6; r++) ecc_flip_double(tables[1], r);

  // Skip policy, every bad row twice, weighted and not
  for (int unsigned r = 0; r < 14; r++) rows.push_back(r);
  ecc_fill_rows(t, rows, 60, marked);
  ecc_shuffle(rows);
  specs.push_back(ecc_spec(t, rows, 16, 1'b0, 1'b1));
  specs.push_back(ecc_spec(t, rows, 25, 1'b0, 1'b0));

  // Abort at the first row of bag 2
  rows.delete();
  ecc_fill_rows(t, rows, 60, marked);
  rows.insert(24, 3);
  specs.push_back(ecc_spec(t, rows, 12, 1'b1, 1'b1));

  // Abort inside bag 1, a clean job behind it
  rows.delete();
  ecc_fill_rows(t, rows, 40, marked);
  rows.insert(17, 12);
  specs.push_back(ecc_spec(t, rows, 10, 1'b1, 1'b0));
  rows.delete();
  ecc_fill_rows(t, rows, 40, marked);
  specs.push_back(ecc_spec(t, rows, 10, 1'b1, 1'b0));

  // Abort at the last position of the job, then at position 0
  rows.delete();
  ecc_fill_rows(t, rows, 30, marked);
  rows.push_back(13);
  specs.push_back(ecc_spec(t, rows, 8, 1'b1, 1'b0));
  rows.delete();
  ecc_fill_rows(t, rows, 30, marked);
  rows.push_front(5);
  specs.push_back(ecc_spec(t, rows, 8, 1'b1, 1'b1));

  // D = 224, skip and abort
  bad.delete();
  for (int unsigned r = 0; r < 6; r++) bad.push_back(r);
  for (int unsigned r = 6; r < 30; r++) bad.push_back(r);
  bad.shuffle();
  specs.push_back(ecc_spec(tables[1], bad, 7, 1'b0, 1'b0));
  specs.push_back(ecc_spec(tables[1], bad, 7, 1'b1, 1'b0));

  // OFFS[0] = 37, each policy with and without a later index read error
  for (int i = 0; i < 4; i++) begin
    job_spec s;
    rows.delete();
    ecc_fill_rows(t, rows, 30, marked);
    rows.insert(13, 2 + i);
    s                = ecc_spec(t, rows, 8, i >= 2, i == 1);
    s.first_position = 37;
    if (i % 2 == 1) s.index_error_pos.push_back(22);
    specs.push_back(s);
  end

  // +ECC_JOBS=mask (hex) keeps only the chosen jobs, to narrow a failure
  if ($value$plusargs("ECC_JOBS=%h", keep_mask)) begin
    foreach (specs[i]) if (keep_mask[i]) kept.push_back(specs[i]);
    specs = kept;
  end

  start_monitor();
  enable_engine();
  run_jobs(specs);
  ecc_finish(0, kept.size() == 0 ? 2 * 14 + 6 + 4 : 0);

  // The OFFS[0] jobs must end as built, so that a misplaced array cannot pass
  if (kept.size() == 0) begin
    logic [3:0] meant[4] = '{ST_OK, ST_ABORT_READ, ST_ABORT_ECC, ST_ABORT_ECC};
    foreach (meant[i]) begin
      job_info j;
      j = jobs[jobs.size()-4+i];
      if (j.status != meant[i] || j.bags_written != (i == 0 ? 4 : i == 1 ? 2 : 1))
        fail($sformatf(
             "OFFS[0] job %0d ends with status %0d and %0d bags, the test meant status %0d",
             j.seq,
             j.status,
             j.bags_written,
             meant[i]
             ));
    end
  end
endtask

// ==========================================================================
// Flips in unused bytes and padding words
// ==========================================================================
// Bytes of the last checked word at or beyond the record length are taken
// as zero by the code, and padding words are never checked, so every flip
// here must leave the row clean. D = 32 and 128 leave one and two unused
// bytes and one and two padding words, D = 224 three of each.
task automatic test_ecc_unused_bytes();
  int unsigned dims [3] = '{32, 128, 224};
  job_spec     specs[$];
  start_env();
  foreach (dims[n]) begin
    table_info   t;
    int unsigned length;
    add_table(n, 34'h0010_0000 + 34'h0010_0000 * n, 128, dims[n], 0, 16, 1, 1'b1);
    t      = tables[n];
    length = 4 + t.dim / 2;
    if (length % 7 == 0) fail($sformatf("D %0d leaves no unused byte", t.dim));
    if (ecc_stored_words(t.dim) == ecc_checked_words(t.dim))
      fail($sformatf("D %0d leaves no padding word", t.dim));
  end
  wait_window_landed();

  foreach (dims[n]) begin
    table_info   t;
    int unsigned length;
    int unsigned last;
    int unsigned rows   [$];
    bit          marked [int unsigned];
    t      = tables[n];
    length = 4 + t.dim / 2;
    last   = ecc_checked_words(t.dim) - 1;
    for (int unsigned r = 0; r < 24; r++) begin
      int unsigned flips;
      flips = $urandom_range(3, 1);
      repeat (flips) begin
        int unsigned used;
        int unsigned word;
        if (r % 2 == 0) begin
          // A data bit of an unused byte of the last checked word
          used = length - 7 * last;
          flip_word_bit(t, r, last, 8 * $urandom_range(6, used) + $urandom_range(7));
        end else begin
          // Any bit of a padding word, check byte included
          word = $urandom_range(ecc_stored_words(t.dim) - 1, last + 1);
          flip_word_bit(t, r, word, $urandom_range(63));
        end
      end
      marked[r] = 1'b1;
      ecc_expect_outcome(t, r, 1'b0, 0);
      rows.push_back(r);
    end
    ecc_fill_rows(t, rows, 16, marked);
    ecc_shuffle(rows);
    specs.push_back(ecc_spec(t, rows, 8, n % 2, 1'b1));
  end

  start_monitor();
  enable_engine();
  run_jobs(specs);
  ecc_finish(0, 0);
  if (evn_model_ecc_corrected() != 0 || evn_model_ecc_uncorrected() != 0)
    fail("the model counts errors for flips outside the checked bytes");
endtask

// ==========================================================================
// ECC and plain tables in back-to-back jobs
// ==========================================================================
// Jobs alternate between ECC and plain tables of several D and are posted
// together, so rows of different tables meet in the check stage. The ECC
// rows carry single flips, and one ECC job has a double error under the
// skip policy. CTRL.CLEAR then zeroes the ECC counters, and one more job
// counts from zero.
task automatic test_ecc_mixed_tables();
  int unsigned dims  [6] = '{32, 32, 128, 128, 64, 256};
  bit          ecc   [6] = '{1'b1, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
  job_spec     specs [$];
  int unsigned order [$];
  int unsigned flips;
  start_env();
  foreach (dims[n]) begin
    int unsigned stride;
    stride = (n == 4) ? 3 : 0;
    add_table(n, 34'h0010_0000 + 34'h0010_0000 * n, 256, dims[n], stride, 16, 1, ecc[n]);
  end
  add_table(6, 34'h0080_0000, 128, 256, 0, 16, 1, 1'b1);
  wait_window_landed();

  flips = 0;
  foreach (tables[n]) begin
    if (!tables[n].ecc) continue;
    for (int unsigned r = 0; r < 32; r++) begin
      ecc_flip_single(tables[n], r);
      flips++;
    end
  end
  ecc_flip_double(tables[2], 40);

  // Twelve jobs, ECC and plain in turn
  order = '{0, 1, 2, 3, 4, 5, 6, 1, 2, 3, 0, 5};
  foreach (order[i]) begin
    table_info   t;
    int unsigned rows  [$];
    bit          marked[int unsigned];
    t = tables[order[i]];
    for (int unsigned r = 0; r < 32; r++) if ($urandom_range(1)) rows.push_back(r);
    if (order[i] == 2) rows.push_back(40);
    for (int unsigned r = 0; r < 32; r++) marked[r] = 1'b1;
    marked[40] = 1'b1;
    ecc_fill_rows(t, rows, 20, marked);
    ecc_shuffle(rows);
    specs.push_back(ecc_spec(t, rows, $urandom_range(12, 4), 1'b0, i % 3 == 0));
  end

  start_monitor();
  enable_engine();
  run_jobs(specs);
  ecc_finish(flips / 4, 2);

  // Clear the counters, then count again from zero
  reg_write(REG_CTRL, (32'(1) << CTRL_ENABLE) | (32'(1) << CTRL_CLEAR));
  check_ecc_counters();
  begin
    int unsigned rows  [$];
    bit          marked[int unsigned];
    for (int unsigned r = 0; r < 8; r++) rows.push_back(r);
    rows.push_back(40);
    marked[40] = 1'b1;
    ecc_fill_rows(tables[2], rows, 16, marked);
    ecc_shuffle(rows);
    run_jobs('{ecc_spec(tables[2], rows, 6, 1'b0, 1'b0)});
  end
  ecc_finish(8, 1);
endtask

// ==========================================================================
// Dimensions from 32 to 512
// ==========================================================================
// D = 224 takes five bursts against four of its plain record, and D = 512
// ten, so its records cross pages. Every row of the jobs carries a single
// flip somewhere in its checked words. Random address masks make the flips
// follow the XOR of the address map.
task automatic test_ecc_dims();
  int unsigned dims  [4] = '{32, 128, 224, 512};
  job_spec     specs [$];
  int unsigned flips;
  start_env(1'b0, 1'b1);
  foreach (dims[n]) add_table(n, 34'h0010_0000 + 34'h0040_0000 * n, 96, dims[n], 0, 16, 1, 1'b1);
  wait_window_landed();

  flips = 0;
  foreach (dims[n]) begin
    table_info   t;
    int unsigned rows[$];
    t = tables[n];
    for (int unsigned r = 0; r < 48; r++) begin
      ecc_flip_single(t, r);
      rows.push_back(r);
      flips++;
    end
    for (int unsigned r = 0; r < 48; r++) ecc_expect_outcome(t, r, 1'b0, 1);
    ecc_shuffle(rows);
    specs.push_back(ecc_spec(t, rows, 10, 1'b0, 1'b1));
    ecc_shuffle(rows);
    specs.push_back(ecc_spec(t, rows, 16, 1'b1, 1'b0));
  end

  start_monitor();
  enable_engine();
  run_jobs(specs);
  ecc_finish(2 * flips, 0);
endtask

// ==========================================================================
// Bags longer than the reorder buffer
// ==========================================================================
// With the 8 KB build a partition holds 256 lines, 85 rows at D = 128 and
// 25 at D = 512. The bags hold a few hundred rows with single flips, and
// one D = 128 bag an uncorrectable row near its end under each policy.
task automatic test_ecc_long_bag();
  table_info   t;
  table_info   wide;
  int unsigned rows [$];
  job_spec     specs[$];
  bit          none [int unsigned];
  start_env();
  add_table(0, 34'h0010_0000, 1024, 128, 0, 16, 1, 1'b1);
  add_table(1, 34'h0080_0000, 256, 512, 0, 16, 1, 1'b1);
  wait_window_landed();
  t    = tables[0];
  wide = tables[1];
  for (int unsigned r = 0; r < 64; r++) begin
    ecc_flip_single(t, r);
    ecc_flip_single(wide, r);
  end
  ecc_flip_double(t, 1000);

  // D = 128, one bag of 600 rows, skip then abort
  for (int unsigned r = 0; r < 64; r++) rows.push_back(r);
  ecc_fill_rows(t, rows, 536, none);
  ecc_shuffle(rows);
  rows[590] = 1000;
  specs.push_back(ecc_spec(t, rows, 600, 1'b0, 1'b1));
  specs.push_back(ecc_spec(t, rows, 600, 1'b1, 1'b0));

  // D = 512, bags of 150 rows
  rows.delete();
  for (int unsigned r = 0; r < 64; r++) rows.push_back(r);
  ecc_fill_rows(wide, rows, 236, none);
  ecc_shuffle(rows);
  specs.push_back(ecc_spec(wide, rows, 150, 1'b0, 1'b0));

  start_monitor();
  enable_engine();
  run_jobs(specs);
  ecc_finish(64, 2);
endtask

// ==========================================================================
// Reset with rows in the check stage
// ==========================================================================
// Reset comes a few cycles after a read return, once the first vectors
// have been written, so rows are on their way from the reorder buffer to
// pooling. Only the ports show this, the check stage itself is not probed.
// The counters must then read zero, and a job after a full bring-up must
// match the model.
task automatic test_ecc_reset();
  table_info   t;
  int unsigned rows [$];
  bit          none [int unsigned];
  job_spec     specs[$];
  start_env();
  add_table(0, 34'h0010_0000, 512, 128, 0, 16, 1, 1'b1);
  wait_window_landed();
  t = tables[0];
  for (int unsigned r = 0; r < 128; r++) ecc_flip_single(t, r);
  ecc_flip_double(t, 200);
  for (int i = 0; i < 3; i++) begin
    rows.delete();
    ecc_fill_rows(t, rows, 300, none);
    rows[150] = 200;
    specs.push_back(ecc_spec(t, rows, 30, i == 1, 1'b1));
  end
  start_monitor();
  enable_engine();
  run_jobs(specs);

  while (u_host.write_bursts < 6) @(posedge clk);
  do @(posedge clk); while (phy_rd_valid == '0);
  wait_cycles($urandom_range(12, 2));
  if (jobs_checked != 0) fail("a job completed before the reset, so the stage may have drained");
  monitor_run    = 1'b0;
  reset_expected = 1'b1;
  $display("reset at cycle %0d with %0d vector beats written", cycle, u_host.write_bursts);
  assert_reset(8);
  evn_model_engine_reset();
  clear_env(1'b1);
  release_reset();
  reset_expected = 1'b0;
  wait_cycles(2);

  reg_expect(REG_ECC_CORRECTED, 0);
  reg_expect(REG_ECC_UNCORRECTED, 0);
  bring_up();
  setup_ring();
  add_table(0, 34'h0010_0000, 512, 128, 0, 16, 1, 1'b1);
  wait_window_landed();
  for (int unsigned r = 0; r < 16; r++) ecc_flip_single(tables[0], r);
  rows.delete();
  for (int unsigned r = 0; r < 16; r++) rows.push_back(r);
  ecc_fill_rows(tables[0], rows, 48, none);
  ecc_shuffle(rows);
  monitor_run = 1'b1;
  enable_engine();
  run_jobs('{ecc_spec(tables[0], rows, 16, 1'b0, 1'b1)});
  ecc_finish(16, 0);
endtask
