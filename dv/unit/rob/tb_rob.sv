// ============================================================================
// tb_rob.sv : unit testbench of the reorder buffer
// ============================================================================

module tb_rob #(
    parameter int NUM_CHANNELS = 4,
    parameter int ROB_LINES    = 1024
);
  import evn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int PART_LINES = ROB_LINES / NUM_CHANNELS;
  localparam int WATCHDOG = 2_000_000;
  localparam int STALL_LIMIT = 5_000;
  localparam int STRESS_CYCLES = 20_000;
  localparam int RATE_WARMUP = 500;
  localparam int RATE_WINDOW = 4_000;
  localparam int RATE_REORDER = 16;
  localparam real RATE_MARGIN = 0.98;

  typedef struct {
    order_t entry;
    bit     has_line;
    bit     row_first;
    bit     row_last;
    int     channel;
    int     line;
  } lane_t;

  typedef struct {
    int     line;
    longint ready_cycle;
  } pending_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                             clk = 1'b0;
  logic                             rst_n;
  logic     [             1:0]      ord_valid;
  order_t   [             1:0]      ord;
  logic     [             2:0]      ord_free;
  logic     [NUM_CHANNELS-1:0][2:0] line_free;
  logic     [NUM_CHANNELS-1:0]      wr_valid;
  rob_wr_t  [NUM_CHANNELS-1:0]      wr;
  logic     [   ROB_PORTS-1:0]      rel_valid;
  rob_rel_t [   ROB_PORTS-1:0]      rel;
  logic                             rel_ready;

  always #5 clk = ~clk;

  evn_rob #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .ROB_LINES   (ROB_LINES)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_ord_valid(ord_valid),
      .i_ord      (ord),
      .o_ord_free (ord_free),
      .o_line_free(line_free),
      .i_wr_valid (wr_valid),
      .i_wr       (wr),
      .o_rel_valid(rel_valid),
      .o_rel      (rel),
      .i_rel_ready(rel_ready)
  );

  // ==========================================================================
  // Testbench state
  // ==========================================================================
  lane_t                    expect_q          [           $];
  pending_t                 pending           [NUM_CHANNELS] [         $];
  logic        [LINE_W-1:0] line_data         [NUM_CHANNELS] [PART_LINES] [$];
  int                       alloc_ptr         [NUM_CHANNELS];
  int                       line_credits      [NUM_CHANNELS];
  int                       order_credits;
  int unsigned              seq_counter;
  int unsigned              write_counter;
  int                       rate_channel;
  order_t                   planned;
  bit                       planned_valid;

  bit                       generate_on;
  bit                       rate_shape;
  int                       reorder_window;
  int                       max_delay;
  int                       write_pct;
  int                       ready_pct;
  int                       push_pct;

  longint                   cycle;
  longint                   last_progress;
  int                       errors;
  longint                   lanes_checked;
  longint                   entries_pushed;
  longint                   longest_rows;
  int                       skip_seed;

  bit                       measuring;
  longint                   lanes_released;
  longint                   lines_released;
  longint                   first_release;
  longint                   last_release;
  longint                   full_write_cycles;
  longint                   measured_cycles;
  int                       release_lanes     [           $];
  longint                   release_cycles    [           $];

  // ==========================================================================
  // Entry planning
  // ==========================================================================
  function automatic order_t plan_entry();
    order_t entry;
    int     total;
    int     kind;

    entry           = '0;
    entry.weight    = 16'($urandom);
    // The skip bit draws from a stream of its own, so that the other fields
    // and the write order stay as they were before it was added.
    entry.skip      = ($random(skip_seed) % 4 == 0);
    entry.bag_first = 1'($urandom_range(0, 1));
    entry.bag_last  = 1'($urandom_range(0, 1));
    entry.bag_drop  = ($urandom_range(0, 9) == 0);
    entry.job_last  = ($urandom_range(0, 9) == 0);
    entry.slot      = SLOT_W'($urandom_range(0, JOB_SLOTS - 1));

    if (rate_shape) begin
      entry.pieces = 2'd1;
      entry.ch0    = CH_W'(rate_channel);
      entry.count0 = NBURST_W'(3);
      rate_channel = (rate_channel + 1) % NUM_CHANNELS;
      return entry;
    end

    kind = $urandom_range(0, 99);
    if (kind < 15) begin
      entry.pieces = 2'd0;
    end else if (kind < 80) begin
      entry.pieces = 2'd1;
      entry.ch0    = CH_W'($urandom_range(0, NUM_CHANNELS - 1));
      entry.count0 = NBURST_W'($urandom_range(1, MAX_REC_BURSTS));
    end else begin
      total        = $urandom_range(2, MAX_REC_BURSTS);
      entry.pieces = 2'd2;
      entry.ch0    = CH_W'($urandom_range(0, NUM_CHANNELS - 1));
      entry.ch1    = CH_W'($urandom_range(0, NUM_CHANNELS - 1));
      entry.count0 = NBURST_W'($urandom_range(1, total - 1));
      entry.count1 = NBURST_W'(total - int'(entry.count0));
    end
    return entry;
  endfunction

  // Credits for the entry, then its lines and lanes
  function automatic bit try_push(inout order_t entry);
    int need[NUM_CHANNELS];
    int piece_channel;
    int piece_count;
    int first_line;
    int total;
    int lane_index;
    lane_t lane;

    foreach (need[c]) need[c] = 0;
    if (entry.pieces > 0) need[entry.ch0] += int'(entry.count0);
    if (entry.pieces > 1) need[entry.ch1] += int'(entry.count1);
    if (order_credits < 1) return 1'b0;
    foreach (need[c]) if (line_credits[c] < need[c]) return 1'b0;

    order_credits--;
    foreach (need[c]) line_credits[c] -= need[c];
    entries_pushed++;
    entry.seq = SEQ_W'(seq_counter);
    seq_counter++;

    total = int'(entry.count0) + (entry.pieces > 1 ? int'(entry.count1) : 0);
    if (entry.pieces != 0 && total == MAX_REC_BURSTS) longest_rows++;
    if (entry.pieces == 0) begin
      lane = '{
          entry: entry,
          has_line: 1'b0,
          row_first: 1'b1,
          row_last: 1'b1,
          channel: 0,
          line: 0
      };
      expect_q.push_back(lane);
      return 1'b1;
    end

    lane_index = 0;
    for (int p = 0; p < int'(entry.pieces); p++) begin
      piece_channel = (p == 0) ? int'(entry.ch0) : int'(entry.ch1);
      piece_count   = (p == 0) ? int'(entry.count0) : int'(entry.count1);
      first_line    = alloc_ptr[piece_channel];
      alloc_ptr[piece_channel] = (first_line + piece_count) % PART_LINES;
      if (p == 0) entry.line0 = ROB_LINE_W'(first_line);
      else entry.line1 = ROB_LINE_W'(first_line);
      for (int k = 0; k < piece_count; k++) begin
        lane.has_line  = 1'b1;
        lane.row_first = (lane_index == 0);
        lane.row_last  = (lane_index == total - 1);
        lane.channel   = piece_channel;
        lane.line      = (first_line + k) % PART_LINES;
        expect_q.push_back(lane);
        pending[piece_channel].push_back('{line: lane.line,
                                         ready_cycle: cycle + 1 + $urandom_range(0, max_delay)});
        lane_index++;
      end
    end
    for (int i = expect_q.size() - total; i < expect_q.size(); i++) expect_q[i].entry = entry;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Release check
  // ==========================================================================
  function automatic void check_lane(rob_rel_t seen);
    lane_t              expected;
    logic  [LINE_W-1:0] data;

    if (expect_q.size() == 0) begin
      errors++;
      $error("lane released with nothing outstanding");
      return;
    end
    expected = expect_q.pop_front();
    lanes_checked++;

    if (seen.has_line !== expected.has_line || seen.weight !== expected.entry.weight ||
        seen.skip !== expected.entry.skip ||
        seen.bag_first !== expected.entry.bag_first || seen.bag_last !== expected.entry.bag_last ||
        seen.bag_drop !== expected.entry.bag_drop || seen.job_last !== expected.entry.job_last ||
        seen.slot !== expected.entry.slot || seen.seq !== expected.entry.seq ||
        (expected.has_line && (seen.row_first !== expected.row_first ||
                               seen.row_last !== expected.row_last))) begin
      errors++;
      $error(
          "lane %0d (seq %0d): seen has_line %0b first %0b last %0b seq %0d flags %b%b%b%b%b, expected %0b %0b %0b %0d %b%b%b%b%b",
          lanes_checked, expected.entry.seq, seen.has_line, seen.row_first, seen.row_last,
          seen.seq, seen.skip, seen.bag_first, seen.bag_last, seen.bag_drop, seen.job_last,
          expected.has_line, expected.row_first, expected.row_last, expected.entry.seq,
          expected.entry.skip, expected.entry.bag_first, expected.entry.bag_last,
          expected.entry.bag_drop, expected.entry.job_last);
    end

    if (expected.has_line) begin
      if (line_data[expected.channel][expected.line].size() == 0) begin
        errors++;
        $error("lane %0d: partition %0d line %0d released before it was written", lanes_checked,
               expected.channel, expected.line);
      end else begin
        data = line_data[expected.channel][expected.line].pop_front();
        if (seen.data !== data) begin
          errors++;
          $error("lane %0d: partition %0d line %0d data %h, expected %h", lanes_checked,
                 expected.channel, expected.line, seen.data[63:0], data[63:0]);
        end
      end
    end
    if (errors >= 10) $fatal(1, "too many mismatches");
  endfunction

  // ==========================================================================
  // Driver and monitor
  // ==========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      ord_valid <= '0;
      wr_valid  <= '0;
      rel_ready <= 1'($urandom_range(0, 1));
      last_progress = cycle;
    end else begin
      int pushed;
      bit all_written;
      int pick;

      // Release
      if ((|rel_valid) && rel_ready) begin
        for (int i = 0; i < ROB_PORTS; i++) begin
          if (rel_valid[i]) begin
            check_lane(rel[i]);
            if (measuring) begin
              lanes_released++;
              if (rel[i].has_line) lines_released++;
            end
          end
        end
        if (measuring) begin
          release_lanes.push_back($countones(rel_valid));
          release_cycles.push_back(cycle);
          if (first_release < 0) first_release = cycle;
          last_release = cycle;
        end
        last_progress = cycle;
      end

      // Credits returned
      order_credits += int'(ord_free);
      if (order_credits > ORDER_DEPTH) begin
        errors++;
        $error("order credits returned beyond %0d", ORDER_DEPTH);
        order_credits = ORDER_DEPTH;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        line_credits[c] += int'(line_free[c]);
        if (line_credits[c] > PART_LINES) begin
          errors++;
          $error("partition %0d line credits returned beyond %0d", c, PART_LINES);
          line_credits[c] = PART_LINES;
        end
      end

      // Order entries, at most two, lane 1 only with lane 0
      pushed = 0;
      for (int i = 0; i < 2; i++) begin
        if (generate_on && pushed == i && $urandom_range(0, 99) < push_pct) begin
          if (!planned_valid) begin
            planned       = plan_entry();
            planned_valid = 1'b1;
          end
          if (try_push(planned)) begin
            ord[i] <= planned;
            planned_valid = 1'b0;
            pushed++;
          end
        end
      end
      for (int i = 0; i < 2; i++) ord_valid[i] <= (i < pushed);

      // Line writes, one per partition, in random order
      all_written = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        rob_wr_t write;
        bit      do_write;
        do_write = 1'b0;
        if (pending[c].size() > 0 && $urandom_range(0, 99) < write_pct) begin
          pick = $urandom_range(
              0, (pending[c].size() < reorder_window ? pending[c].size() : reorder_window) - 1);
          if (pending[c][pick].ready_cycle > cycle) pick = 0;
          if (pending[c][pick].ready_cycle <= cycle) begin
            do_write   = 1'b1;
            write.line = ROB_LINE_W'(pending[c][pick].line);
            for (int j = 0; j < LINE_W / 32; j++) write.data[32*j+:32] = $urandom;
            write.data[31:0]  = write_counter;
            write.data[47:32] = 16'(pending[c][pick].line);
            write.data[55:48] = 8'(c);
            write_counter++;
            line_data[c][pending[c][pick].line].push_back(write.data);
            pending[c].delete(pick);
            wr[c] <= write;
          end
        end
        wr_valid[c] <= do_write;
        if (!do_write) all_written = 1'b0;
      end
      if (measuring) begin
        measured_cycles++;
        if (all_written) full_write_cycles++;
      end

      rel_ready <= ($urandom_range(0, 99) < ready_pct);

      if ((expect_q.size() > 0) && (cycle - last_progress > STALL_LIMIT))
        $fatal(
            1, "no release for %0d cycles with %0d lanes outstanding", STALL_LIMIT, expect_q.size()
        );
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic clear_state();
    expect_q.delete();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      pending[c].delete();
      for (int l = 0; l < PART_LINES; l++) line_data[c][l].delete();
      alloc_ptr[c]    = 0;
      line_credits[c] = PART_LINES;
    end
    order_credits = ORDER_DEPTH;
    planned_valid = 1'b0;
  endtask

  task automatic set_mode(bit shape, int window, int delay, int writes, int ready, int push);
    rate_shape     = shape;
    reorder_window = window;
    max_delay      = delay;
    write_pct      = writes;
    ready_pct      = ready;
    push_pct       = push;
  endtask

  // Everything released, then every credit must be back
  task automatic drain();
    int pending_lines;
    generate_on = 1'b0;
    do begin
      @(negedge clk);
      pending_lines = 0;
      foreach (pending[c]) pending_lines += pending[c].size();
    end while (expect_q.size() > 0 || pending_lines > 0);
    repeat (40) @(negedge clk);
    if (rel_valid !== '0) begin
      errors++;
      $error("lanes released after every expected lane");
    end
    if (order_credits != ORDER_DEPTH) begin
      errors++;
      $error("order credits %0d after drain, expected %0d", order_credits, ORDER_DEPTH);
    end
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (line_credits[c] != PART_LINES) begin
        errors++;
        $error("partition %0d line credits %0d after drain, expected %0d", c, line_credits[c],
               PART_LINES);
      end
    planned_valid = 1'b0;
  endtask

  // The lanes offered while stalled are held and the release pipeline then
  // refills, so the rate is taken from the fourth release cycle on. The last
  // cycle holds what is left of the backlog, up to three lanes, and is left
  // out too, because a backlog of a few hundred lines would otherwise miss
  // the margin by that remainder alone.
  task automatic backlog_rate();
    real    rate;
    longint quiet;
    int     lanes;
    set_mode(1'b0, PART_LINES, 0, 100, 0, 100);
    generate_on = 1'b1;
    quiet = 0;
    while (quiet < 100) begin
      @(negedge clk);
      quiet = (ord_valid == '0 && wr_valid == '0) ? quiet + 1 : 0;
    end
    generate_on    = 1'b0;
    lanes_released = 0;
    lines_released = 0;
    first_release  = -1;
    last_release   = -1;
    release_lanes.delete();
    release_cycles.delete();
    measuring = 1'b1;
    ready_pct = 100;
    while (expect_q.size() > 0) @(negedge clk);
    measuring = 1'b0;
    if (release_lanes.size() < 5) begin
      errors++;
      $error("backlog release took %0d cycles", release_lanes.size());
    end else begin
      lanes = 0;
      for (int i = 3; i < release_lanes.size() - 1; i++) lanes += release_lanes[i];
      rate = real'(lanes) / real'(release_cycles[release_lanes.size()-2] - release_cycles[3] + 1);
      $display(
          "backlog release: %0d lanes (%0d lines) in %0d cycles, first three cycles %0d, %0d and %0d lanes, then %.3f lanes per cycle up to the last",
          lanes_released, lines_released, last_release - first_release + 1, release_lanes[0],
          release_lanes[1], release_lanes[2], rate);
      if (rate < ROB_PORTS * RATE_MARGIN) begin
        errors++;
        $error("backlog release %.3f lanes per cycle is below %0d", rate, ROB_PORTS);
      end
    end
    drain();
  endtask

  task automatic streaming_rate();
    real rate;
    real write_share;
    real target;
    set_mode(1'b1, RATE_REORDER, 0, 100, 100, 100);
    generate_on = 1'b1;
    repeat (RATE_WARMUP) @(negedge clk);
    lanes_released    = 0;
    lines_released    = 0;
    first_release     = -1;
    last_release      = -1;
    measured_cycles   = 0;
    full_write_cycles = 0;
    measuring         = 1'b1;
    repeat (RATE_WINDOW) @(negedge clk);
    measuring   = 1'b0;
    rate        = real'(lines_released) / real'(measured_cycles);
    write_share = real'(full_write_cycles) / real'(measured_cycles);
    target      = (NUM_CHANNELS < ROB_PORTS) ? real'(NUM_CHANNELS) : real'(ROB_PORTS);
    $display(
        "streaming release: %0d lines in %0d cycles, %.3f lines per cycle, every partition written in %.1f%% of cycles, target %.1f",
        lines_released, measured_cycles, rate, 100.0 * write_share, target);
    if (write_share < RATE_MARGIN) begin
      errors++;
      $error("partitions were written in only %.1f%% of cycles", 100.0 * write_share);
    end
    if (rate < target * RATE_MARGIN) begin
      errors++;
      $error("streaming release %.3f lines per cycle is below %.1f", rate, target);
    end
    drain();
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    rst_n          = 1'b0;
    ord_valid      = '0;
    ord            = '0;
    wr_valid       = '0;
    wr             = '0;
    rel_ready      = 1'b0;
    cycle          = 0;
    last_progress  = 0;
    errors         = 0;
    lanes_checked  = 0;
    entries_pushed = 0;
    longest_rows   = 0;
    skip_seed      = 1;
    seq_counter    = 0;
    write_counter  = 0;
    rate_channel   = 0;
    measuring      = 1'b0;
    generate_on    = 1'b0;
    clear_state();

    // Random order and backpressure from the first cycle after reset
    set_mode(1'b0, PART_LINES, 40, 90, 60, 80);
    repeat (8) @(negedge clk);
    rst_n       = 1'b1;
    generate_on = 1'b1;
    repeat (STRESS_CYCLES / 2) @(negedge clk);
    set_mode(1'b0, PART_LINES, 10, 100, 95, 100);
    repeat (STRESS_CYCLES / 2) @(negedge clk);
    drain();
    $display("random: %0d entries (%0d of them %0d lines long), %0d lanes checked", entries_pushed,
             longest_rows, MAX_REC_BURSTS, lanes_checked);
    if (longest_rows == 0) begin
      errors++;
      $error("no entry of %0d lines was released", MAX_REC_BURSTS);
    end

    // Reset with lines in flight, then entries in the first cycle after it
    set_mode(1'b0, PART_LINES, 40, 90, 60, 80);
    generate_on = 1'b1;
    repeat ($urandom_range(200, 800)) @(negedge clk);
    rst_n = 1'b0;
    generate_on = 1'b0;
    repeat (4) @(negedge clk);
    clear_state();
    @(negedge clk);
    rst_n       = 1'b1;
    generate_on = 1'b1;
    repeat (2000) @(negedge clk);
    drain();
    $display("reset in traffic: %0d lanes checked", lanes_checked);

    // Release rates
    backlog_rate();
    streaming_rate();

    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else $error("release lanes not valid as a prefix: %b", rel_valid);

  assert property (@(posedge clk) disable iff (!rst_n) (|rel_valid) && !rel_ready |=>
                   rel_valid == $past(
      rel_valid
  ) && rel == $past(
      rel
  ))
  else $error("release lanes changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) ord_free <= 3'd4)
  else $error("o_ord_free above four");

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_line_free
    assert property (@(posedge clk) disable iff (!rst_n) line_free[c] <= 3'd4)
    else $error("o_line_free[%0d] above four", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rel_valid, ord_free, line_free}
  ))
  else $error("release valid or credit output unknown");

  // Edges seen in reset. The quiet check starts at the second one, because
  // $past has no defined value before the first edge and Verilator's random
  // start state fills it.
  int unsigned reset_edges = 0;

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  assert property (@(posedge clk) reset_edges > 0 && !rst_n |->
                   rel_valid == '0 && ord_free == '0 && line_free == '0)
  else $error("release valid or credits during reset");

endmodule
