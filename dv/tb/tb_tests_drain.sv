// ============================================================================
// tb_tests_drain.sv : write drains, read waits and racing updates
// ============================================================================

// ==========================================================================
// Queue and drain probes
// ==========================================================================
// Pieces and bursts are taken at the channel's queue inputs, and column
// commands at the PHY. A write leaves the count when its WR reaches the PHY,
// one cycle after the grant that frees its entry, so the count may stand one
// above the queue's own for a cycle.
typedef struct {
  longint unsigned start;
  longint unsigned finish;
  int unsigned     queued_reads;
  longint unsigned oldest_age;
  int unsigned     writes;
  int unsigned     reads_in_progress;
  int unsigned     reads_holding;
  int unsigned     reads_new;
  int unsigned     turnarounds;
  longint unsigned first_new;
} drain_t;

typedef struct {
  longint unsigned cycle;
  longint unsigned key;
} access_t;

// A piece picked in the cycle the queue reaches the high watermark can
// still reach the PHY a few cycles later, through the pick, grant and PHY
// registers, so pieces begun that early count as in progress.
localparam int unsigned DRAIN_REACT = 4;

bit              [NUM_CHANNELS-1:0] race_old_now;
int unsigned                        drain_high = 48;
int unsigned                        drain_low = 16;
bit                                 drain_log_on;
drain_t                             drain_log       [NUM_CHANNELS] [$];
int unsigned                        rule_rq_count   [NUM_CHANNELS];
int unsigned                        rule_wq_count   [NUM_CHANNELS];
longint unsigned                    race_old_reads  [NUM_CHANNELS];
bit                                 access_log_on;
longint unsigned                    read_wait_max   [NUM_CHANNELS];
longint unsigned                    write_wait_max  [NUM_CHANNELS];
longint unsigned                    reads_issued    [NUM_CHANNELS];
longint unsigned                    writes_issued   [NUM_CHANNELS];
access_t                            read_accepts    [NUM_CHANNELS] [$];
access_t                            write_accepts   [NUM_CHANNELS] [$];

function automatic longint unsigned row_key(logic [BG_W-1:0] bg, logic [BA_W-1:0] ba,
                                            logic [ROW_W-1:0] row);
  return {bg, ba, row};
endfunction

function automatic longint unsigned burst_key(logic [BG_W-1:0] bg, logic [BA_W-1:0] ba,
                                              logic [ROW_W-1:0] row, logic [COL_W-1:0] col);
  return {bg, ba, row, col};
endfunction

always @(posedge clk) begin
  if (!rst_n) foreach (race_old_reads[c]) race_old_reads[c] = 0;
end

`ifndef EVN_GATES
for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_drain_probe
  longint unsigned piece_accept  [int unsigned];
  longint unsigned piece_begun   [int unsigned];
  longint unsigned piece_row     [int unsigned];
  int unsigned     piece_left    [int unsigned];
  int unsigned     tag_piece     [int unsigned];
  int unsigned     row_pending   [longint unsigned];
  longint unsigned row_last_write[longint unsigned];
  longint unsigned row_writes    [longint unsigned] [$];
  bit              in_drain;
  bit              last_write;
  bit              last_valid;
  drain_t          current;

  always @(negedge clk) begin
    race_old_now[c] = 1'b0;
    if (!rst_n) begin
      piece_accept.delete();
      piece_begun.delete();
      piece_row.delete();
      piece_left.delete();
      tag_piece.delete();
      row_pending.delete();
      row_last_write.delete();
      row_writes.delete();
      rule_rq_count[c] = 0;
      rule_wq_count[c] = 0;
      in_drain         = 1'b0;
      last_valid       = 1'b0;
    end else begin
      // Queue inputs
      if (u_dut.g_channel[c].u_channel.i_rd_valid === 1'b1) begin
        rd_piece_t   piece;
        int unsigned start;
        piece = u_dut.g_channel[c].u_channel.i_rd;
        start = int'(piece.tag);
        piece_accept[start] = cycle;
        piece_row[start]    = row_key(piece.bg, piece.ba, piece.row);
        piece_left[start]   = piece.count;
        for (int k = 0; k < piece.count; k++) tag_piece[(start+k)%(1<<ROB_LINE_W)] = start;
        rule_rq_count[c]++;
        if (access_log_on) begin
          for (int k = 0; k < piece.count; k++) begin
            access_t a;
            a.cycle = cycle;
            a.key   = burst_key(piece.bg, piece.ba, piece.row, COL_W'(piece.col + k));
            read_accepts[c].push_back(a);
          end
        end
      end
      if (u_dut.g_channel[c].u_channel.o_rd_credit === 1'b1 && rule_rq_count[c] > 0)
        rule_rq_count[c]--;
      if (u_dut.g_channel[c].u_channel.i_wr_valid === 1'b1) begin
        wr_burst_t       burst;
        longint unsigned key;
        burst = u_dut.g_channel[c].u_channel.i_wr;
        key   = row_key(burst.bg, burst.ba, burst.row);
        row_pending[key]    = row_pending.exists(key) ? row_pending[key] + 1 : 1;
        row_last_write[key] = cycle;
        row_writes[key].push_back(cycle);
        rule_wq_count[c]++;
        if (access_log_on) begin
          access_t a;
          a.cycle = cycle;
          a.key   = burst_key(burst.bg, burst.ba, burst.row, burst.col);
          write_accepts[c].push_back(a);
        end
      end

      // Drain start at the high watermark
      if (!in_drain && drain_high > 0 && rule_wq_count[c] >= drain_high) begin
        in_drain                  = 1'b1;
        current.start             = cycle;
        current.finish            = 0;
        current.queued_reads      = rule_rq_count[c];
        current.oldest_age        = 0;
        current.writes            = 0;
        current.reads_in_progress = 0;
        current.reads_holding     = 0;
        current.reads_new         = 0;
        current.turnarounds       = 0;
        current.first_new         = 0;
        foreach (piece_accept[s]) begin
          if (!piece_begun.exists(s) && cycle - piece_accept[s] > current.oldest_age)
            current.oldest_age = cycle - piece_accept[s];
        end
      end

      // Column commands at the PHY
      for (int slot = 0; slot < 2; slot++) begin
        if (device_cmd_valid[c][slot] && phy_cmd[c][slot].cmd inside {CMD_RD, CMD_WR}) begin
          phy_cmd_t command;
          int       bank;
          command = phy_cmd[c][slot];
          bank    = int'(command.bg) * (NUM_BANKS / NUM_BANK_GROUPS) + int'(command.ba);
          if (command.cmd == CMD_WR) begin
            longint unsigned key;
            key = row_key(command.bg, command.ba, g_chan[c].u_ddr.banks[bank].row);
            if (row_pending.exists(key)) begin
              if (row_pending[key] > 1) row_pending[key]--;
              else row_pending.delete(key);
            end
            if (row_writes.exists(key) && row_writes[key].size() > 0) begin
              longint unsigned accepted;
              accepted = row_writes[key].pop_front();
              if (cycle - accepted > write_wait_max[c]) write_wait_max[c] = cycle - accepted;
              writes_issued[c]++;
              if (row_writes[key].size() == 0) row_writes.delete(key);
            end
            if (rule_wq_count[c] > 0) rule_wq_count[c]--;
            if (in_drain) begin
              current.writes++;
              if (last_valid && !last_write) current.turnarounds++;
            end
            last_write = 1'b1;
          end else begin
            int unsigned     start;
            bit              holding;
            bit              begun_before;
            longint unsigned key;
            start = tag_piece.exists(int'(command.tag)) ? tag_piece[int'(command.tag)] : 0;
            if (!piece_begun.exists(start)) piece_begun[start] = cycle;
            key = piece_row.exists(start) ? piece_row[start] : 0;
            holding = row_pending.exists(key) && piece_accept.exists(start) &&
                row_last_write[key] > piece_accept[start];
            if (holding) begin
              race_old_now[c] = 1'b1;
              race_old_reads[c]++;
            end
            if (in_drain) begin
              begun_before = piece_begun[start] < current.start + DRAIN_REACT;
              if (begun_before) current.reads_in_progress++;
              else if (holding) current.reads_holding++;
              else begin
                current.reads_new++;
                if (current.first_new == 0) current.first_new = cycle;
              end
              if (last_valid && last_write) current.turnarounds++;
            end
            last_write = 1'b0;
            if (piece_left.exists(start)) begin
              if (piece_left[start] > 1) begin
                piece_left[start]--;
              end else begin
                if (cycle - piece_accept[start] > read_wait_max[c])
                  read_wait_max[c] = cycle - piece_accept[start];
                reads_issued[c]++;
                piece_left.delete(start);
                piece_accept.delete(start);
                piece_begun.delete(start);
                piece_row.delete(start);
              end
            end
          end
          last_valid = 1'b1;
        end
      end

      // Drain end at the low watermark
      if (in_drain && rule_wq_count[c] <= drain_low) begin
        in_drain       = 1'b0;
        current.finish = cycle;
        if (drain_log_on) drain_log[c].push_back(current);
      end
    end
  end
end
`endif

function automatic void clear_drain_log();
  foreach (drain_log[c]) begin
    drain_log[c].delete();
    read_wait_max[c]  = 0;
    write_wait_max[c] = 0;
    reads_issued[c]   = 0;
    writes_issued[c]  = 0;
  end
endfunction

function automatic void drain_watch(bit on);
  if (on) clear_drain_log();
  drain_log_on = on;
endfunction

task automatic set_watermarks(int unsigned high, int unsigned low);
  reg_write(REG_SCHED_WMARK, (32'(low) << 8) | 32'(high));
  drain_high = high;
  drain_low  = low;
endtask

// Channel and burst key of an engine-memory byte address, every hashing
// mask at zero
function automatic void decode_burst(longint unsigned addr, output int unsigned channel,
                                     output longint unsigned key);
  longint unsigned burst;
  logic [COL_W-1:0] col;
  logic [BG_W-1:0] bg;
  logic [BA_W-1:0] ba;
  logic [ROW_W-1:0] row;
  burst   = addr >> 5;
  col     = burst[COL_W-1:0];
  burst   = burst >> COL_W;
  channel = burst % NUM_CHANNELS;
  burst   = burst / NUM_CHANNELS;
  bg      = burst % NUM_BANK_GROUPS;
  burst   = burst / NUM_BANK_GROUPS;
  ba      = burst % (NUM_BANKS / NUM_BANK_GROUPS);
  burst   = burst / (NUM_BANKS / NUM_BANK_GROUPS);
  row     = burst[ROW_W-1:0];
  key     = burst_key(bg, ba, row, col);
endfunction

// Totals of the drains started inside a window, for the logs
function automatic void drain_summary(string name, int unsigned channel, longint unsigned from,
                                      output int unsigned drains, output int unsigned turnarounds,
                                      output int unsigned writes);
  drains      = 0;
  turnarounds = 0;
  writes      = 0;
  for (int i = 0; i < drain_log[channel].size(); i++) begin
    if (drain_log[channel][i].start < from) continue;
    drains++;
    turnarounds += drain_log[channel][i].turnarounds;
    writes += drain_log[channel][i].writes;
  end
endfunction

// ==========================================================================
// Gather traffic that keeps every read queue full
// ==========================================================================
// Table rows are loaded through the device backdoor as a job first names
// them, as the performance runs do. Rows can be kept to the first banks of
// the channel, whose row misses then keep the queue full.
function automatic int unsigned flat_bank_of(longint unsigned addr);
  longint unsigned burst;
  burst = (addr >> 5) >> COL_W;
  burst = burst / NUM_CHANNELS;
  return (burst % NUM_BANK_GROUPS) * (NUM_BANKS / NUM_BANK_GROUPS) +
      (burst / NUM_BANK_GROUPS) % (NUM_BANKS / NUM_BANK_GROUPS);
endfunction

task automatic wait_queues_full(string name, int unsigned slack);
  longint unsigned start;
  bit              full;
  start = cycle;
  do begin
    wait_cycles(4);
    full = 1'b1;
    foreach (rule_rq_count[c]) if (rule_rq_count[c] + slack < RQ_DEPTH) full = 1'b0;
  end while (!full && cycle - start < 20_000);
  if (!full) fail($sformatf("%s: the read queues never filled", name));
endtask

// ==========================================================================
// Write table
// ==========================================================================
localparam int unsigned PAGE_BURSTS = 1 << COL_W;

// First row of the n-th page of a channel in the write table
function automatic int unsigned page_row(int unsigned channel, int unsigned page);
  return (page * NUM_CHANNELS + channel) * PAGE_BURSTS;
endfunction

// Posts one burst of whole records to consecutive rows and returns it.
function automatic window_burst post_rows(table_info t, int unsigned first, int unsigned count);
  logic [255:0] data[$];
  logic [ 31:0] strb[$];
  for (int i = 0; i < count; i++) begin
    byte unsigned bytes[];
    logic [255:0] beat;
    random_record(t.dim, bytes);
    for (int k = 0; k < 32; k++) beat[8*k+:8] = bytes[k];
    data.push_back(beat);
    strb.push_back('1);
  end
  return window_post(t.base + 32 * longint'(first), data, strb);
endfunction

// A fenced job reads back the given rows, in bags of 16.
task automatic read_back(table_info t, int unsigned rows[$]);
  job_spec s;
  u_win.wait_idle();
  mirror_window();
  s             = new();
  s.table_id    = t.id;
  s.weighted    = 1'b1;
  s.fence       = 1'b1;
  s.fixed_index = rows;
  for (int i = 0; i < rows.size(); i += 16)
    s.bag_len.push_back((rows.size() - i < 16) ? rows.size() - i : 16);
  run_jobs('{s});
endtask

// ==========================================================================
// Watermark drains against a full queue of aged reads
// ==========================================================================
// Reads to the four banks of bank group 0 keep the read queue full of reads
// past an age cap of 96 cycles. The writes go to the last bank of each
// channel, which no read touches, so no read holds back a write and the
// channel's oldest read never holds the drain's bank. Each burst of 56 writes to one page arrives within the cap
// and takes its queue past the high watermark of 48. Every drain must issue
// its writes down to the low watermark of 16 with no read but the bursts of
// pieces already in progress, well inside the drain hold. The address map
// stalls every channel behind one with a full queue, so not every queue is
// full at its drain, and at least one drain must meet a full queue.
localparam int unsigned AGED_CAP = 96;
localparam int unsigned AGED_ROUNDS = 4;
localparam int unsigned AGED_BURST = 56;
localparam int unsigned AGED_FULL_SLACK = 4;

// Pages of one channel step through the bank bits first, so every
// sixteenth page is in the last bank.
localparam int unsigned AGED_PAGE_STEP = NUM_BANKS;

task automatic test_drain_aged();
  string           name;
  table_info       target;
  int unsigned     written [           $];
  int unsigned     drains  [NUM_CHANNELS];
  int unsigned     reached;
  longint unsigned mark;
  name = "watermark drain against aged reads";
  start_phase(ref_ctrl_value(1'b1, REF_PER_BANK, 8, 8, 4));
  reg_write(REG_SCHED_AGE, AGED_CAP);
  set_watermarks(48, 16);
  start_full_queues(name, target);
  mark = cycle;

  for (int round = 0; round < AGED_ROUNDS; round++) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int unsigned first;
      first = page_row(c, AGED_PAGE_STEP * round + AGED_PAGE_STEP - 1);
      void'(post_rows(target, first, AGED_BURST));
      for (int i = 0; i < AGED_BURST; i++) written.push_back(first + i);
    end
    u_win.wait_idle();
    wait_cycles(400);
  end
  jobs_posting = 1'b0;
  full_banks = NUM_BANKS;
  drain_log_on = 1'b0;

  // Each drain against the rule
  reached = 0;
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    drains[c] = 0;
    for (int i = 0; i < drain_log[c].size(); i++) begin
      drain_t d;
      d = drain_log[c][i];
      drains[c]++;
      $display(
          "%s: channel %0d drain from cycle %0d to %0d, %0d reads queued, oldest %0d cycles, %0d WR, %0d RD in progress, %0d RD holding a write, %0d RD of new pieces, %0d turnarounds",
          name, c, d.start, d.finish, d.queued_reads, d.oldest_age, d.writes, d.reads_in_progress,
          d.reads_holding, d.reads_new, d.turnarounds);
      if (d.queued_reads + AGED_FULL_SLACK >= RQ_DEPTH && d.oldest_age > AGED_CAP) reached++;
      if (d.reads_new != 0) begin
        fail($sformatf(
             "%s: channel %0d drain from cycle %0d issued %0d RD of pieces begun inside it, the first in cycle %0d, before the queue fell to the low watermark",
             name,
             c,
             d.start,
             d.reads_new,
             d.first_new
             ));
      end
      if (d.reads_holding != 0) begin
        fail($sformatf(
             "%s: channel %0d drain from cycle %0d issued %0d RD that hold back a write, with no read and write sharing a row",
             name,
             c,
             d.start,
             d.reads_holding
             ));
      end
    end
    if (drains[c] < AGED_ROUNDS)
      fail($sformatf("%s: channel %0d saw %0d drains, %0d expected", name, c, drains[c], AGED_ROUNDS
           ));
  end

  $display("%s: %0d drains met a full queue with reads past the age cap", name, reached);
  if (reached == 0)
    fail($sformatf("%s: no drain met a full queue of reads past the age cap", name));

  // The written rows read back
  wait_jobs(1_000_000);
  read_back(target, written);
  wait_jobs();
endtask

// ==========================================================================
// Writes at the full window rate against queued reads
// ==========================================================================
// Bursts of 64 writes follow one another through the window with no gap,
// all to channel 0, once gathers to bank group 0 hold every read queue at
// least half full. Channel 0's
// drain is fed as fast as it issues, so only the drain hold lets its aged
// reads through. Refresh is off, because the specification's bound on the
// wait from acceptance to issue holds with no refresh acting. A wait is
// counted to the cycle in which the command reaches the PHY, one above its
// grant.
localparam int unsigned RATE_WINDOW = 12_000;
localparam int unsigned RATE_AGE = 256;
localparam int unsigned RATE_SERVICE = 4096;
localparam int unsigned RATE_HOLD_PER_ENTRY = 8;

task automatic test_drain_rate();
  string           name;
  table_info       target;
  int unsigned     written       [$];
  int unsigned     page;
  int unsigned     bound;
  longint unsigned mark;
  longint unsigned window_posted;
  name  = "writes at the full window rate";
  bound = RATE_AGE + RATE_SERVICE + RATE_HOLD_PER_ENTRY * WQ_DEPTH;
  start_phase(ref_ctrl_value(1'b0, REF_ALL_BANK, 8, 8, 4));
  device_timing(T_REFI, LAG_OFF_TCK);
  reg_write(REG_SCHED_AGE, RATE_AGE);
  start_full_queues(name, target);
  mark          = cycle;

  // Back-to-back bursts, kept four deep in the window model
  page          = 0;
  window_posted = u_win.writes_posted;
  while (cycle - mark < RATE_WINDOW) begin
    if (u_win.writes_posted - u_win.writes_done < 4) begin
      void'(post_rows(
          target, page_row(0, page % (WRITE_ROWS / PAGE_BURSTS / NUM_CHANNELS)), PAGE_BURSTS
      ));
      if (page < 64) for (int i = 0; i < 4; i++) written.push_back(page_row(0, page) + i);
      page++;
    end else begin
      @(posedge clk);
    end
  end
  $display("%s: %0d bursts of %0d writes over %0d cycles, %0.3f writes per cycle", name,
           u_win.writes_posted - window_posted, PAGE_BURSTS, cycle - mark,
           real'(PAGE_BURSTS * (u_win.writes_posted - window_posted)) / real'(cycle - mark));
  jobs_posting = 1'b0;
  full_banks   = NUM_BANKS;
  u_win.wait_idle();
  wait_jobs(1_000_000);
  drain_log_on = 1'b0;

  // Longest waits against the bound
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    int unsigned drains;
    int unsigned turnarounds;
    int unsigned writes;
    drain_summary(name, c, mark, drains, turnarounds, writes);
    $display(
        "%s: channel %0d, %0d pieces issued, longest read wait %0d cycles, %0d writes, longest write wait %0d cycles (bound %0d), %0d watermark drains, %0d writes in them, %0d turnarounds",
        name, c, reads_issued[c], read_wait_max[c], writes_issued[c], write_wait_max[c], bound,
        drains, writes, turnarounds);
    if (reads_issued[c] == 0) fail($sformatf("%s: channel %0d issued no piece", name, c));
    if (read_wait_max[c] > bound)
      fail($sformatf(
           "%s: channel %0d read piece issued %0d cycles after acceptance, past the bound of %0d",
           name,
           c,
           read_wait_max[c],
           bound
           ));
    if (write_wait_max[c] > bound)
      fail($sformatf(
           "%s: channel %0d write issued %0d cycles after acceptance, past the bound of %0d",
           name,
           c,
           write_wait_max[c],
           bound
           ));
  end
  if (drain_log[0].size() == 0)
    fail($sformatf("%s: channel 0 never drained at the watermark", name));
  read_back(target, written);
  wait_jobs();
endtask

// ==========================================================================
// Gathers racing row updates, with the old record read first
// ==========================================================================
// A self-refresh request holds every channel, so the order in which the
// queues accept a row's read piece and its update is set by the test. Rows
// of the early set are updated before the job is posted, so their pieces
// come after the write and return the new record. Rows of the late set are
// updated once every piece of the job is queued, so the read comes first
// and returns the old record. The acceptance order seen at the queue inputs
// decides each bag's expected vector.
localparam int unsigned RACE_ROWS = 160;
localparam int unsigned RACE_EARLY = 40;
localparam int unsigned RACE_LATE = 80;
localparam int unsigned RACE_WAIT = 20_000;

task automatic test_race_old();
  string                  name;
  logic            [31:0] ref_value;
  table_info              t;
  job_spec                racing;
  job_info                j;
  int unsigned            order     [$];
  int unsigned            early     [$];
  int unsigned            late      [$];
  longint unsigned        from;
  longint unsigned        to;
  longint unsigned        start;
  bit                     seen;
  int unsigned            old_bags;
  int unsigned            new_bags;
  int unsigned            same_bags;
  name      = "gather racing updates";
  ref_value = ref_ctrl_value(1'b1, REF_PER_BANK, 8, 2, 4);
  start_phase(ref_value);
  power_log(1'b1);
  add_table(0, 34'h0030_0000, 1024, 32, 1);
  t = tables[0];
  enable_engine();
  for (int r = 0; r < t.rows; r++) order.push_back(r);
  order.shuffle();
  for (int i = 0; i < RACE_ROWS; i++) begin
    if (i < RACE_EARLY) early.push_back(order[i]);
    else if (i < RACE_EARLY + RACE_LATE) late.push_back(order[i]);
  end

  // Hold every channel in self-refresh
  set_ref_ctrl(ref_value | (32'(1) << REF_SR_REQ_BIT), from, to);
  wait_every_channel(CMD_SRE, from, RACE_WAIT, seen);
  if (!seen) fail($sformatf("%s: self-refresh not entered on every channel", name));

  // The job of one-row bags, its vectors before any update kept
  racing = new();
  racing.table_id = t.id;
  racing.weighted = 1'b1;
  for (int i = 0; i < RACE_ROWS; i++) begin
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
  foreach (early[i]) void'(post_rows(t, early[i], 1));
  u_win.wait_idle();
  reg_write(REG_RING_TAIL, ring_tail);
  start = cycle;
  while (reads_logged() < RACE_ROWS && cycle - start < RACE_WAIT) wait_cycles(8);
  if (reads_logged() < RACE_ROWS)
    fail($sformatf("%s: %0d of %0d pieces queued in self-refresh", name, reads_logged(), RACE_ROWS
         ));
  foreach (late[i]) void'(post_rows(t, late[i], 1));
  u_win.wait_idle();
  wait_cycles(200);
  set_ref_ctrl(ref_value, from, to);
  wait_jobs();
  access_log_on = 1'b0;

  // Each bag against the acceptance order of its row's read and update
  void'(evn_model_run_job(j.desc_addr, j.ring_index));
  old_bags  = 0;
  new_bags  = 0;
  same_bags = 0;
  for (int b = 0; b < RACE_ROWS; b++) begin
    int unsigned     channel;
    longint unsigned key;
    longint unsigned read_at;
    longint unsigned write_at;
    bit              read_seen;
    bit              write_seen;
    bit              expect_old;
    bit              agrees;
    decode_burst(t.base + 32 * longint'(order[b]), channel, key);
    read_seen  = 1'b0;
    write_seen = 1'b0;
    read_at    = 0;
    write_at   = 0;
    for (int i = 0; i < read_accepts[channel].size(); i++) begin
      if (read_accepts[channel][i].key == key && !read_seen) begin
        read_seen = 1'b1;
        read_at   = read_accepts[channel][i].cycle;
      end
    end
    for (int i = 0; i < write_accepts[channel].size(); i++) begin
      if (write_accepts[channel][i].key == key && !write_seen) begin
        write_seen = 1'b1;
        write_at   = write_accepts[channel][i].cycle;
      end
    end
    if (!read_seen) begin
      fail($sformatf(
           "%s: bag %0d, row %0d, no read piece seen on channel %0d", name, b, order[b], channel));
      continue;
    end
    // A write and a read accepted in one cycle count as the write first.
    expect_old = write_seen && read_at < write_at;
    if (b >= RACE_EARLY && b < RACE_EARLY + RACE_LATE && !expect_old)
      fail($sformatf(
           "%s: bag %0d, row %0d, late update accepted in cycle %0d, before its read in cycle %0d",
           name,
           b,
           order[b],
           write_at,
           read_at
           ));
    if (b < RACE_EARLY && expect_old)
      fail($sformatf(
           "%s: bag %0d, row %0d, early update accepted in cycle %0d, after its read in cycle %0d",
           name,
           b,
           order[b],
           write_at,
           read_at
           ));
    agrees = 1'b1;
    for (int e = 0; e < t.dim; e++) begin
      logic [15:0] value;
      logic [15:0] expect_value;
      value        = host_read16(j.out_addr + 2 * t.dim * b + 2 * e);
      expect_value = expect_old ? j.old_vec[b*t.dim+e] : evn_model_vec(b, e);
      if (value !== expect_value) agrees = 1'b0;
    end
    if (!agrees) begin
      fail($sformatf(
           "%s: bag %0d, row %0d, read accepted in cycle %0d, update %s, vector is not the %s record's",
           name,
           b,
           order[b],
           read_at,
           write_seen ? $sformatf(
               "in cycle %0d", write_at
           ) : "none",
           expect_old ? "old" : "new"
           ));
    end
    if (!write_seen) same_bags++;
    else if (expect_old) old_bags++;
    else new_bags++;
  end
  $display("%s: %0d bags read the old record, %0d the new one, %0d rows not updated", name,
           old_bags, new_bags, same_bags);
  if (old_bags == 0) fail($sformatf("%s: no bag read the old record", name));
  power_log_on = 1'b0;
endtask

function automatic int unsigned reads_logged();
  int unsigned sum;
  sum = 0;
  foreach (read_accepts[c]) sum += read_accepts[c].size();
  return sum;
endfunction
