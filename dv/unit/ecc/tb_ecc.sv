// ============================================================================
// tb_ecc.sv : unit testbench of the ECC check stage
// ============================================================================

module tb_ecc;
  import evn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int LANES = ROB_PORTS;
  localparam int WATCHDOG = 400_000;
  localparam int RANDOM_JOBS = 600;
  localparam int QUEUE_LOW = 24;
  localparam int REUSE_GAP = 12;
  localparam int RATE_ROWS = 240;
  localparam int RATE_WARMUP = 16;
  localparam int LATENCY_ROWS = 40;
  localparam int RESET_JOBS = 60;

  typedef struct {
    bit       active;
    bit       draining;
    bit       end_seen;
    int       dim;
    bit       ecc;
    bit       abort_policy;
    int       bags_left;
    int       entries_left;
    bit       bag_open;
    bit       bag_start;
    int       lanes_waiting;
    longint   last_accept;
    bit       dead;
    int       position;
    ecc_sum_t expected_sum;
    int       stops;
  } slot_t;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================
  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     job_valid;
  job_t                     job;
  logic     [    LANES-1:0] in_valid;
  rob_rel_t [    LANES-1:0] in_lane;
  logic                     in_ready;
  logic     [    LANES-1:0] out_valid;
  rel_t     [    LANES-1:0] out_lane;
  logic                     out_ready;
  logic                     stop_valid;
  logic     [   SLOT_W-1:0] stop_slot;
  ecc_sum_t [JOB_SLOTS-1:0] summaries;
  logic     [          4:0] corrected;
  logic     [          2:0] uncorrected;

  always #5 clk = ~clk;

  evn_ecc dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_job_valid  (job_valid),
      .i_job        (job),
      .i_rel_valid  (in_valid),
      .i_rel        (in_lane),
      .o_rel_ready  (in_ready),
      .o_rel_valid  (out_valid),
      .o_rel        (out_lane),
      .i_rel_ready  (out_ready),
      .o_stop_valid (stop_valid),
      .o_stop_slot  (stop_slot),
      .o_sum        (summaries),
      .o_corrected  (corrected),
      .o_uncorrected(uncorrected)
  );

  // ==========================================================================
  // State
  // ==========================================================================
  longint   cycle;
  int       errors;
  bit       job_pending;
  job_t     job_next;
  slot_t    slots                [JOB_SLOTS];
  rob_rel_t lane_queue           [        $];
  rel_t     expect_queue         [        $];
  int       seq_counter;
  longint   corrected_expected;
  longint   corrected_seen;
  longint   uncorrected_expected;
  longint   uncorrected_seen;
  longint   lanes_checked;
  int       jobs_started;
  int       jobs_done;
  int       job_limit;

  // Stimulus controls
  bit       random_on;
  int       gap_pct;
  int       ready_pct;
  int       error_pct;
  bit       full_lanes;

  // Rate and latency records
  longint   accepted_lanes;
  longint   stalled_cycles;
  longint   measure_start;
  bit       measuring;
  longint   accept_cycle         [int];
  int       latency_seen         [int];

  // ==========================================================================
  // Reference code
  // ==========================================================================
  // Data bits covered by each check bit, as listed in the specification
  function automatic logic [ECC_DATA_W-1:0] cover_mask(int check_bit);
    int                    bits [$];
    logic [ECC_DATA_W-1:0] mask;
    case (check_bit)
      0: bits = '{0, 1, 2, 4, 5, 7, 10, 11, 13, 16, 20, 21, 23, 26, 30, 35, 36, 38, 41, 45, 50};
      1: bits = '{0, 1, 3, 4, 6, 8, 10, 12, 14, 17, 20, 22, 24, 27, 31, 35, 37, 39, 42, 46, 51};
      2: bits = '{0, 2, 3, 5, 6, 9, 11, 12, 15, 18, 21, 22, 25, 28, 32, 36, 37, 40, 43, 47, 52};
      3: bits = '{1, 2, 3, 7, 8, 9, 13, 14, 15, 19, 23, 24, 25, 29, 33, 38, 39, 40, 44, 48, 53};
      4: bits = '{4, 5, 6, 7, 8, 9, 16, 17, 18, 19, 26, 27, 28, 29, 34, 41, 42, 43, 44, 49, 54};
      5:
      bits = '{10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 30, 31, 32, 33, 34, 45, 46, 47, 48, 49, 55};
      6:
      bits = '{20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 50, 51, 52, 53, 54, 55};
      default:
      bits = '{35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49, 50, 51, 52, 53, 54, 55};
    endcase
    mask = '0;
    foreach (bits[i]) mask[bits[i]] = 1'b1;
    return mask;
  endfunction

  function automatic logic [7:0] encode(logic [ECC_DATA_W-1:0] data);
    logic [7:0] check;
    for (int j = 0; j < 8; j++) check[j] = ^(data & cover_mask(j));
    return check;
  endfunction

  function automatic int plain_lines(int dim);
    return (4 + dim / 2 + 31) / 32;
  endfunction

  function automatic int ecc_lines(int dim);
    return (4 + dim / 2 + 27) / 28;
  endfunction

  function automatic rel_t to_rel(rob_rel_t lane);
    rel_t out;
    out.has_line  = lane.has_line;
    out.row_first = lane.row_first;
    out.row_last  = lane.row_last;
    out.weight    = lane.weight;
    out.bag_first = lane.bag_first;
    out.bag_last  = lane.bag_last;
    out.bag_drop  = lane.bag_drop;
    out.job_last  = lane.job_last;
    out.slot      = lane.slot;
    out.seq       = lane.seq;
    out.data      = lane.data;
    return out;
  endfunction

  // ==========================================================================
  // Token stream and expected lanes
  // ==========================================================================
  function automatic rob_rel_t token_lane(int slot, bit bag_first, bit bag_last, bit job_last,
                                          bit skip);
    rob_rel_t lane;
    lane           = '0;
    lane.row_first = 1'b1;
    lane.row_last  = 1'b1;
    lane.weight    = 16'($urandom);
    lane.skip      = skip;
    lane.bag_first = bag_first;
    lane.bag_last  = bag_last;
    lane.job_last  = job_last;
    lane.slot      = SLOT_W'(slot);
    lane.seq       = SEQ_W'(seq_counter);
    for (int i = 0; i < LINE_W / 32; i++) lane.data[32*i+:32] = $urandom;
    seq_counter++;
    return lane;
  endfunction

  // A token without a row passes as it is, unless its job has been aborted
  function automatic void add_flag_token(int slot, bit bag_first, bit bag_last, bit job_last,
                                         bit skip);
    rob_rel_t lane;
    lane = token_lane(slot, bag_first, bag_last, job_last, skip);
    lane_queue.push_back(lane);
    slots[slot].lanes_waiting++;
    if (slots[slot].dead) return;
    if (skip) slots[slot].position++;
    expect_queue.push_back(to_rel(lane));
  endfunction

  // kind: 0 clean, 1 one flip, 2 one flip in each of two words,
  // 3 two flips in one word, 4 flips where the code ignores them
  function automatic void add_row(int slot, bit bag_first, bit bag_last, bit job_last, int kind);
    rob_rel_t       head;
    rob_rel_t       lane;
    int             dim;
    int             length;
    int             lines;
    int             plain;
    logic     [7:0] record   [];
    logic     [7:0] source   [];
    int             flips    [$ ];
    int             effect   [];
    int             words;
    int             checked;
    bit             bad;
    int             fixed;
    int             position;

    dim    = slots[slot].dim;
    length = 4 + dim / 2;
    plain  = plain_lines(dim);
    head   = token_lane(slot, bag_first, bag_last, job_last, 1'b0);
    head.has_line = 1'b1;
    position = slots[slot].position;
    if (!slots[slot].dead) slots[slot].position++;

    // Plain table: the lines pass unchanged
    if (!slots[slot].ecc) begin
      for (int k = 0; k < plain; k++) begin
        lane           = head;
        lane.row_first = (k == 0);
        lane.row_last  = (k == plain - 1);
        for (int i = 0; i < LINE_W / 32; i++) lane.data[32*i+:32] = $urandom;
        lane_queue.push_back(lane);
        slots[slot].lanes_waiting++;
        if (!slots[slot].dead) expect_queue.push_back(to_rel(lane));
      end
      return;
    end

    // ECC record with random bytes where the code ignores them
    lines   = ecc_lines(dim);
    words   = 4 * lines;
    checked = (length + 6) / 7;
    source  = new[length];
    record  = new[32 * lines];
    foreach (source[p]) source[p] = 8'($urandom);
    foreach (record[r]) record[r] = 8'($urandom);
    foreach (source[p]) record[p+p/7] = source[p];
    for (int w = 0; w < checked; w++) begin
      logic [ECC_DATA_W-1:0] data;
      for (int b = 0; b < 7; b++) begin
        data[8*b+:8] = (7 * w + b < length) ? record[8*w+b] : 8'h00;
      end
      record[8*w+7] = encode(data);
    end

    // Bit flips, as word * 64 + bit
    case (kind)
      1:       flips.push_back($urandom_range(0, 64 * checked - 1));
      2: begin
        int first_word;
        int second_word;
        first_word  = $urandom_range(0, checked - 1);
        second_word = $urandom_range(0, checked - 1);
        if (second_word == first_word) second_word = (first_word + 1) % words;
        flips.push_back(64 * first_word + $urandom_range(0, 63));
        flips.push_back(64 * second_word + $urandom_range(0, 63));
      end
      3: begin
        int word;
        int first_bit;
        int second_bit;
        word       = $urandom_range(0, checked - 1);
        first_bit  = $urandom_range(0, 63);
        second_bit = (first_bit + $urandom_range(1, 63)) % 64;
        flips.push_back(64 * word + first_bit);
        flips.push_back(64 * word + second_bit);
      end
      4: begin
        // unused data bytes of the last checked word, or padding words
        for (int w = checked - 1; w < words; w++) begin
          for (int b = 0; b < 64; b++) begin
            if ((w >= checked || (b < 56 && 7 * w + b / 8 >= length)) && $urandom_range(0, 7) == 0)
              flips.push_back(64 * w + b);
          end
        end
      end
      default: ;
    endcase
    effect = new[words];
    foreach (flips[i]) begin
      int w;
      int b;
      w = flips[i] / 64;
      b = flips[i] % 64;
      record[8*w+b/8][b%8] = !record[8*w+b/8][b%8];
      if (w < checked && (b >= 56 || 7 * w + b / 8 < length)) effect[w]++;
    end
    bad   = 1'b0;
    fixed = 0;
    foreach (effect[w]) begin
      if (effect[w] == 1) fixed++;
      if (effect[w] >= 2) bad = 1'b1;
    end

    // Record lines in
    for (int j = 0; j < lines; j++) begin
      lane           = head;
      lane.row_first = (j == 0);
      lane.row_last  = (j == lines - 1);
      for (int r = 0; r < 32; r++) lane.data[8*r+:8] = record[32*j+r];
      lane_queue.push_back(lane);
      slots[slot].lanes_waiting++;
    end
    if (slots[slot].dead) return;

    corrected_expected += fixed;
    if (!bad) begin
      for (int k = 0; k < plain; k++) begin
        rel_t out;
        out           = to_rel(head);
        out.row_first = (k == 0);
        out.row_last  = (k == plain - 1);
        for (int r = 0; r < 32; r++) begin
          out.data[8*r+:8] = (32 * k + r < length) ? source[32*k+r] : 8'h00;
        end
        expect_queue.push_back(out);
      end
      return;
    end

    // Uncorrectable row
    uncorrected_expected++;
    begin
      rel_t flag;
      flag           = to_rel(head);
      flag.has_line  = 1'b0;
      flag.row_first = 1'b1;
      flag.row_last  = 1'b1;
      flag.data      = '0;
      if (!slots[slot].abort_policy) begin
        if (slots[slot].expected_sum.skip_count == 0)
          slots[slot].expected_sum.first_skip = position;
        slots[slot].expected_sum.skip_count++;
        expect_queue.push_back(flag);
      end else begin
        slots[slot].expected_sum.aborted   = 1'b1;
        slots[slot].expected_sum.abort_pos = position;
        slots[slot].dead                   = 1'b1;
        slots[slot].stops++;
        flag.bag_first = 1'b0;
        flag.bag_drop  = 1'b0;
        if (!bag_first) begin
          flag.bag_last = 1'b1;
          flag.bag_drop = 1'b1;
          flag.job_last = 1'b0;
          expect_queue.push_back(flag);
          flag.bag_drop = 1'b0;
        end
        flag.bag_last = 1'b0;
        flag.job_last = 1'b1;
        expect_queue.push_back(flag);
      end
    end
  endfunction

  function automatic int pick_kind();
    int roll;
    roll = $urandom_range(0, 99);
    if (roll >= error_pct) return 0;
    return $urandom_range(1, 4);
  endfunction

  // Next token of a job: bags of zero to four entries, then the end
  function automatic void next_token(int slot);
    if (!slots[slot].bag_open) begin
      if (slots[slot].bags_left == 0) begin
        add_flag_token(slot, 1'b0, 1'b0, 1'b1, 1'b0);
        slots[slot].active   = 1'b0;
        slots[slot].draining = 1'b1;
        return;
      end
      slots[slot].bags_left--;
      slots[slot].entries_left = $urandom_range(0, 4);
      if (slots[slot].entries_left == 0) begin
        add_flag_token(slot, 1'b1, 1'b1, 1'b0, 1'b0);
        return;
      end
      slots[slot].bag_open  = 1'b1;
      slots[slot].bag_start = 1'b1;
    end
    begin
      bit first;
      bit last;
      bit ends;
      first = slots[slot].bag_start;
      last = slots[slot].entries_left == 1;
      ends = last && slots[slot].bags_left == 0 && $urandom_range(0, 1) == 1;
      slots[slot].bag_start = 1'b0;
      slots[slot].entries_left--;
      if (last) slots[slot].bag_open = 1'b0;
      if (!ends && $urandom_range(0, 6) == 0) begin
        add_flag_token(slot, first, last, 1'b0, 1'b1);
      end else begin
        add_row(slot, first, last, ends, pick_kind());
        if (ends) begin
          slots[slot].active   = 1'b0;
          slots[slot].draining = 1'b1;
        end
      end
    end
  endfunction

  function automatic void start_job(int slot, int dim, bit ecc, bit abort_policy, int bags);
    job_next                            = '0;
    job_next.slot                       = SLOT_W'(slot);
    job_next.dim                        = DIM_W'(dim);
    job_next.ecc                        = ecc;
    job_next.abort_policy               = abort_policy;
    job_pending                         = 1'b1;
    slots[slot]                         = '{default: 0};
    slots[slot].active                  = 1'b1;
    slots[slot].dim                     = dim;
    slots[slot].ecc                     = ecc;
    slots[slot].abort_policy            = abort_policy;
    slots[slot].bags_left               = bags;
    slots[slot].expected_sum.aborted    = 1'b0;
    slots[slot].expected_sum.abort_pos  = '1;
    slots[slot].expected_sum.first_skip = '1;
    slots[slot].expected_sum.skip_count = '0;
    jobs_started++;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void check_lane(rel_t seen);
    rel_t expected;
    bit   same;
    if (expect_queue.size() == 0) begin
      errors++;
      $error("lane out with none expected: slot %0d seq %0d", seen.slot, seen.seq);
      return;
    end
    expected = expect_queue.pop_front();
    lanes_checked++;
    same = seen.has_line == expected.has_line && seen.row_first == expected.row_first
        && seen.row_last == expected.row_last && seen.weight == expected.weight
        && seen.bag_first == expected.bag_first && seen.bag_last == expected.bag_last
        && seen.bag_drop == expected.bag_drop && seen.job_last == expected.job_last
        && seen.slot == expected.slot && seen.seq == expected.seq
        && (!expected.has_line || seen.data == expected.data);
    if (!same) begin
      errors++;
      $error("lane %0d: seen slot %0d seq %0d line %b first %b last %b flags %b%b%b%b data %h",
             lanes_checked, seen.slot, seen.seq, seen.has_line, seen.row_first, seen.row_last,
             seen.bag_first, seen.bag_last, seen.bag_drop, seen.job_last, seen.data[63:0]);
      $error("lane %0d: expected slot %0d seq %0d line %b first %b last %b flags %b%b%b%b data %h",
             lanes_checked, expected.slot, expected.seq, expected.has_line, expected.row_first,
             expected.row_last, expected.bag_first, expected.bag_last, expected.bag_drop,
             expected.job_last, expected.data[63:0]);
    end
    if (seen.job_last) begin
      int slot;
      slot = int'(seen.slot);
      slots[slot].end_seen = 1'b1;
      if (summaries[slot] != slots[slot].expected_sum) begin
        errors++;
        $error(
            "slot %0d summary: seen aborted %0d pos %0d first skip %0d skips %0d, expected %0d %0d %0d %0d",
            slot, summaries[slot].aborted, summaries[slot].abort_pos, summaries[slot].first_skip,
            summaries[slot].skip_count, slots[slot].expected_sum.aborted,
            slots[slot].expected_sum.abort_pos, slots[slot].expected_sum.first_skip,
            slots[slot].expected_sum.skip_count);
      end
    end
    if (errors >= 10) $fatal(1, "too many mismatches");
  endfunction

  // ==========================================================================
  // Driver and monitor
  // ==========================================================================
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG)
      $fatal(
          1,
          "watchdog: %0d cycles, %0d jobs started, %0d ended, %0d lanes checked",
          cycle,
          jobs_started,
          jobs_done,
          lanes_checked
      );
    job_valid <= job_pending;
    job       <= job_next;
    job_pending = 1'b0;
    if (!rst_n) begin
      in_valid  <= '0;
      out_ready <= 1'b0;
    end else begin
      int count;

      // Output lanes, summaries, stops and counts
      if (out_ready) begin
        for (int i = 0; i < LANES; i++) begin
          if (out_valid[i]) begin
            if (out_lane[i].row_first && accept_cycle.exists(int'(out_lane[i].seq))) begin
              latency_seen[int'(out_lane[i].seq)] = int'(cycle - accept_cycle[int'(out_lane[i].seq)]);
              accept_cycle.delete(int'(out_lane[i].seq));
            end
            check_lane(out_lane[i]);
          end
        end
      end
      if (stop_valid) begin
        if (slots[stop_slot].stops == 0) begin
          errors++;
          $error("stop for slot %0d not expected", stop_slot);
        end else begin
          slots[stop_slot].stops--;
        end
      end
      corrected_seen += corrected;
      uncorrected_seen += uncorrected;

      // Input lanes taken
      if (in_ready && (|in_valid)) begin
        for (int i = 0; i < LANES; i++) begin
          if (in_valid[i]) begin
            rob_rel_t lane;
            lane = lane_queue.pop_front();
            slots[lane.slot].lanes_waiting--;
            slots[lane.slot].last_accept = cycle;
            if (lane.row_last) accept_cycle[int'(lane.seq)] = int'(cycle);
            accepted_lanes++;
          end
        end
      end else if (|in_valid) begin
        if (measuring && cycle > measure_start + RATE_WARMUP) stalled_cycles++;
      end

      // Slots free again
      for (int slot = 0; slot < JOB_SLOTS; slot++) begin
        if (slots[slot].draining && slots[slot].end_seen && slots[slot].lanes_waiting == 0
            && cycle - slots[slot].last_accept > REUSE_GAP && slots[slot].stops == 0) begin
          slots[slot].draining = 1'b0;
          jobs_done++;
        end
      end

      // New jobs and tokens
      if (random_on) begin
        int slot;
        slot = $urandom_range(0, JOB_SLOTS - 1);
        if (!slots[slot].active && !slots[slot].draining && jobs_started < job_limit
            && $urandom_range(
                0, 3
            ) == 0) begin
          int dims[4] = '{32, 128, 224, 512};
          int dim;
          dim = ($urandom_range(0, 1) == 0) ? dims[$urandom_range(0, 3)] :
              32 * $urandom_range(1, 16);
          start_job(slot, dim, $urandom_range(0, 3) != 0, $urandom_range(0, 1), $urandom_range(0, 6
                    ));
        end
        while (lane_queue.size() < QUEUE_LOW) begin
          int pick;
          int tries;
          pick  = $urandom_range(0, JOB_SLOTS - 1);
          tries = 0;
          while (!slots[pick].active && tries < JOB_SLOTS) begin
            pick = (pick + 1) % JOB_SLOTS;
            tries++;
          end
          if (!slots[pick].active) break;
          // no token of a job before its dispatch
          if (job_pending && int'(job_next.slot) == pick) break;
          next_token(pick);
        end
      end

      // Lanes offered, held until taken
      if (!(|in_valid) || in_ready) begin
        count = (lane_queue.size() < LANES) ? lane_queue.size() : LANES;
        if (!full_lanes) begin
          if ($urandom_range(0, 99) < gap_pct) count = 0;
          else count = $urandom_range(0, count);
        end
        for (int i = 0; i < LANES; i++) begin
          in_valid[i] <= (i < count);
          in_lane[i]  <= (i < count) ? lane_queue[i] : '0;
        end
      end
      out_ready <= ($urandom_range(0, 99) < ready_pct);
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic drain();
    int waited;
    waited = 0;
    while ((lane_queue.size() != 0 || expect_queue.size() != 0 || |in_valid || |out_valid)
           && waited < 20_000) begin
      @(negedge clk);
      waited++;
    end
    repeat (REUSE_GAP + 4) @(negedge clk);
    if (lane_queue.size() != 0 || expect_queue.size() != 0) begin
      errors++;
      $error("drain: %0d lanes not taken, %0d lanes expected not seen", lane_queue.size(),
             expect_queue.size());
    end
    for (int slot = 0; slot < JOB_SLOTS; slot++) begin
      if (slots[slot].stops != 0) begin
        errors++;
        $error("slot %0d: %0d stops expected not seen", slot, slots[slot].stops);
      end
      slots[slot].draining = 1'b0;
      slots[slot].active   = 1'b0;
    end
  endtask

  // Reset with rows in the stage, then jobs from the first cycle after it
  task automatic reset_in_traffic();
    random_on = 1'b1;
    gap_pct   = 20;
    ready_pct = 80;
    job_limit = jobs_started + RESET_JOBS;
    repeat ($urandom_range(100, 400)) @(negedge clk);
    random_on = 1'b0;
    rst_n     = 1'b0;
    repeat (4) @(negedge clk);
    lane_queue.delete();
    expect_queue.delete();
    accept_cycle.delete();
    foreach (slots[slot]) slots[slot] = '{default: 0};
    job_pending          = 1'b0;
    jobs_done            = jobs_started;
    corrected_expected   = 0;
    corrected_seen       = 0;
    uncorrected_expected = 0;
    uncorrected_seen     = 0;
    @(negedge clk);
    rst_n     = 1'b1;
    random_on = 1'b1;
    while (jobs_started < job_limit) @(negedge clk);
    while (jobs_done < jobs_started && cycle < WATCHDOG - 30_000) @(negedge clk);
    random_on = 1'b0;
    drain();
    $display("reset in traffic: %0d jobs and %0d lanes checked in all", jobs_done, lanes_checked);
    if (jobs_done != jobs_started) begin
      errors++;
      $error("%0d jobs started, %0d ended", jobs_started, jobs_done);
    end
  endtask

  // Four lanes a cycle in, every lane taken out
  task automatic rate_run(string name, int dims[JOB_SLOTS], bit eccs[JOB_SLOTS], int used);
    int  rows;
    real rate;
    random_on  = 1'b0;
    full_lanes = 1'b1;
    ready_pct  = 100;
    error_pct  = 0;
    @(negedge clk);
    for (int slot = 0; slot < used; slot++) begin
      start_job(slot, dims[slot], eccs[slot], 1'b0, 1_000_000);
      @(negedge clk);
    end
    @(negedge clk);
    for (rows = 0; rows < RATE_ROWS; rows++) begin
      int slot;
      slot = $urandom_range(0, used - 1);
      add_row(slot, rows % 4 == 0, rows % 4 == 3, 1'b0, 0);
    end
    for (int slot = 0; slot < used; slot++) begin
      add_flag_token(slot, 1'b0, 1'b0, 1'b1, 1'b0);
      slots[slot].active   = 1'b0;
      slots[slot].draining = 1'b1;
    end
    accepted_lanes = 0;
    stalled_cycles = 0;
    measure_start  = cycle;
    measuring      = 1'b1;
    while (lane_queue.size() >= LANES) @(negedge clk);
    measuring = 1'b0;
    rate      = real'(accepted_lanes) / real'(cycle - measure_start);
    $display("rate %s: %0d lanes in %0d cycles, %.2f lanes a cycle, %0d stalled cycles", name,
             accepted_lanes, cycle - measure_start, rate, stalled_cycles);
    if (stalled_cycles != 0) begin
      errors++;
      $error("rate %s: input stalled in %0d cycles", name, stalled_cycles);
    end
    drain();
    full_lanes = 1'b0;
  endtask

  // One row at a time, every lane taken out
  task automatic latency_run();
    int first_latency;
    first_latency = -1;
    random_on     = 1'b0;
    ready_pct     = 100;
    error_pct     = 0;
    full_lanes    = 1'b0;
    gap_pct       = 0;
    latency_seen.delete();
    accept_cycle.delete();
    for (int row = 0; row < LATENCY_ROWS; row++) begin
      int dims[4] = '{32, 128, 224, 512};
      start_job(0, dims[row%4], row % 8 < 4, 1'b0, 0);
      @(negedge clk);
      @(negedge clk);
      add_row(0, 1'b1, 1'b1, 1'b1, 0);
      slots[0].active   = 1'b0;
      slots[0].draining = 1'b1;
      drain();
    end
    foreach (latency_seen[seq]) begin
      if (first_latency < 0) first_latency = latency_seen[seq];
      if (latency_seen[seq] != first_latency) begin
        errors++;
        $error("latency of row %0d is %0d cycles, first row %0d", seq, latency_seen[seq],
               first_latency);
      end
    end
    if (latency_seen.num() != LATENCY_ROWS) begin
      errors++;
      $error("latency: %0d rows measured of %0d", latency_seen.num(), LATENCY_ROWS);
    end
    $display("latency: %0d rows, last line in to row out %0d cycles", latency_seen.num(),
             first_latency);
  endtask

  // ==========================================================================
  // Main sequence
  // ==========================================================================
  initial begin
    rst_n                = 1'b0;
    job_valid            = 1'b0;
    job                  = '0;
    job_next             = '0;
    job_pending          = 1'b0;
    in_valid             = '0;
    in_lane              = '0;
    out_ready            = 1'b0;
    cycle                = 0;
    errors               = 0;
    seq_counter          = 0;
    corrected_expected   = 0;
    corrected_seen       = 0;
    uncorrected_expected = 0;
    uncorrected_seen     = 0;
    lanes_checked        = 0;
    jobs_started         = 0;
    jobs_done            = 0;
    job_limit            = RANDOM_JOBS;
    random_on            = 1'b0;
    gap_pct              = 30;
    ready_pct            = 70;
    error_pct            = 25;
    full_lanes           = 1'b0;
    measuring            = 1'b0;
    foreach (slots[slot]) slots[slot] = '{default: 0};

    repeat (8) @(negedge clk);
    rst_n = 1'b1;

    if ($test$plusargs("rate")) begin
      int dims[JOB_SLOTS];
      bit eccs[JOB_SLOTS];
      int sizes[4] = '{32, 128, 224, 512};
      for (int size = 0; size < 4; size++) begin
        for (int ecc = 0; ecc < 2; ecc++) begin
          dims[0] = sizes[size];
          eccs[0] = ecc[0];
          rate_run($sformatf("D=%0d ecc=%0d", sizes[size], ecc), dims, eccs, 1);
        end
      end
      dims = '{32, 128, 224, 512};
      eccs = '{1'b1, 1'b0, 1'b1, 1'b1};
      rate_run("mixed", dims, eccs, 4);
      latency_run();
    end else begin
      // Random jobs, errors, gaps and backpressure
      random_on = 1'b1;
      while (jobs_started < RANDOM_JOBS / 2) @(negedge clk);
      gap_pct   = 5;
      ready_pct = 95;
      while (jobs_started < RANDOM_JOBS) @(negedge clk);
      while (jobs_done < jobs_started && cycle < WATCHDOG - 30_000) @(negedge clk);
      random_on = 1'b0;
      drain();
      $display("random: %0d jobs, %0d lanes checked, %0d words corrected, %0d rows uncorrectable",
               jobs_done, lanes_checked, corrected_seen, uncorrected_seen);
      if (jobs_done != jobs_started) begin
        errors++;
        $error("%0d jobs started, %0d ended", jobs_started, jobs_done);
      end
      reset_in_traffic();
    end

    if (corrected_seen != corrected_expected || uncorrected_seen != uncorrected_expected) begin
      errors++;
      $error("counts: %0d corrected and %0d uncorrectable seen, %0d and %0d expected",
             corrected_seen, uncorrected_seen, corrected_expected, uncorrected_expected);
    end
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else $error("output lanes not valid as a prefix: %b", out_valid);

  assert property (@(posedge clk) disable iff (!rst_n) (|out_valid) && !out_ready |=>
                   out_valid == $past(
      out_valid
  ) && out_lane == $past(
      out_lane
  ))
  else $error("output lanes changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) corrected <= 5'd16 && uncorrected <= 3'd4)
  else $error("counts out of range: %0d %0d", corrected, uncorrected);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {in_ready, out_valid, stop_valid}
  ))
  else $error("ready or valid output unknown");

  int unsigned reset_edges = 0;

  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  assert property (@(posedge clk) reset_edges > 0 && !rst_n |->
                   out_valid == '0 && !in_ready && !stop_valid)
  else $error("valid or ready output during reset");

endmodule
