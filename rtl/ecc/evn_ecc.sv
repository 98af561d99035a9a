// ============================================================================
// evn_ecc.sv : inline ECC check stage on the release lanes
// ============================================================================

module evn_ecc
  import evn_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_job_valid,
    // Only the slot, policy, dimension and ECC bit of a job are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t                     i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [ROB_PORTS-1:0] i_rel_valid,
    input  rob_rel_t [ROB_PORTS-1:0] i_rel,
    output logic                     o_rel_ready,
    output logic     [ROB_PORTS-1:0] o_rel_valid,
    output rel_t     [ROB_PORTS-1:0] o_rel,
    input  logic                     i_rel_ready,
    output logic                     o_stop_valid,
    output logic     [   SLOT_W-1:0] o_stop_slot,
    output ecc_sum_t [JOB_SLOTS-1:0] o_sum,
    output logic     [          4:0] o_corrected,
    output logic     [          2:0] o_uncorrected
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int LANES = ROB_PORTS;
  localparam int SLOTS = JOB_SLOTS;
  localparam int WORDS = ECC_WORDS;
  localparam int LINE_DATA_W = 8 * ECC_LINE_DATA;
  localparam int OUTS = 2 * LANES;
  localparam int OUT_W = $clog2(OUTS + 1);
  localparam int DEPTH = 64;
  localparam int BANKS = 8;
  localparam int BANK_ROWS = DEPTH / BANKS;
  localparam int BANK_SEL_W = $clog2(BANKS);
  localparam int ROW_SEL_W = $clog2(BANK_ROWS);
  localparam int PTR_W = $clog2(DEPTH) + 1;
  localparam int REM_W = 5;
  localparam int LEN_W = DIM_W;
  localparam int SHIFT_W = 5;
  localparam int WINDOW_W = 2 * LINE_DATA_W + (1 << SHIFT_W) * 32;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  // Plain lines complete once the ECC line after their last byte is in,
  // which is line k + 1 up to k = 6 and line k + 2 from there.
  function automatic logic [NBURST_W-1:0] lines_done(input logic [NBURST_W-1:0] line);
    return (line <= NBURST_W'(7)) ? line : line - NBURST_W'(1);
  endfunction

  function automatic logic [NBURST_W-1:0] min_lines(input logic [NBURST_W-1:0] a,
                                                    input logic [NBURST_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rel_t strip_skip(input rob_rel_t lane);
    /* verilator lint_on UNUSEDSIGNAL */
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
  // Slot state latched at dispatch
  // ==========================================================================
  logic     [        SLOTS-1:0]                    cfg_ecc_r;
  logic     [        SLOTS-1:0]                    cfg_abort_r;
  logic     [        SLOTS-1:0][     NBURST_W-1:0] cfg_plain_r;
  logic     [        SLOTS-1:0][ECC_LINE_DATA-1:0] cfg_kept_r;
  logic     [        SLOTS-1:0]                    dead_r;
  logic     [        SLOTS-1:0]                    dead_nxt;
  logic     [        SLOTS-1:0][             31:0] count_r;
  logic     [        SLOTS-1:0][             31:0] count_nxt;
  ecc_sum_t [        SLOTS-1:0]                    sum_r;
  ecc_sum_t [        SLOTS-1:0]                    sum_nxt;
  logic     [        SLOTS-1:0]                    stop_pending_r;
  logic     [        SLOTS-1:0]                    stop_pending_nxt;
  logic     [        SLOTS-1:0]                    kill_slot;

  logic     [     NBURST_W-1:0]                    job_lines;
  logic     [        LEN_W-1:0]                    job_length;
  logic     [        REM_W-1:0]                    job_rem;
  logic     [ECC_LINE_DATA-1:0]                    job_kept;

  assign job_lines  = record_bursts_ecc(i_job.dim);
  assign job_length = LEN_W'(4) + LEN_W'(i_job.dim >> 1);
  assign job_rem    = REM_W'(job_length - LEN_W'(ECC_LINE_DATA) * LEN_W'(job_lines - 1));

  // Data bytes of a row's last line that the code reads, kept by slot so
  // that the check stage starts with a table look-up and not a compare
  always_comb begin
    for (int byte_index = 0; byte_index < ECC_LINE_DATA; byte_index++) begin
      job_kept[byte_index] = REM_W'(byte_index) < job_rem;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_ecc_r   <= '0;
      cfg_abort_r <= '0;
      cfg_plain_r <= '0;
      cfg_kept_r  <= '0;
    end else if (i_job_valid) begin
      cfg_ecc_r[i_job.slot]   <= i_job.ecc;
      cfg_abort_r[i_job.slot] <= i_job.abort_policy;
      cfg_plain_r[i_job.slot] <= record_bursts(i_job.dim);
      cfg_kept_r[i_job.slot]  <= job_kept;
    end
  end

  // ==========================================================================
  // Input register
  // ==========================================================================
  logic                 rel_ready_r;
  logic     [LANES-1:0] in_valid_r;
  rob_rel_t [LANES-1:0] in_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
    end else begin
      in_valid_r <= i_rel_valid & {LANES{rel_ready_r}};
    end
  end

  always_ff @(posedge i_clk) begin
    in_lane_r <= i_rel;
  end

  // ==========================================================================
  // Check and correct
  // ==========================================================================
  logic [LANES-1:0][        WORDS-1:0][ ECC_DATA_W-1:0] dec_in;
  logic [LANES-1:0][        WORDS-1:0][ECC_CHECK_W-1:0] dec_check;
  logic [LANES-1:0][        WORDS-1:0][ ECC_DATA_W-1:0] dec_out;
  logic [LANES-1:0][        WORDS-1:0]                  dec_corrected;
  logic [LANES-1:0][        WORDS-1:0]                  dec_uncorrectable;
  logic [LANES-1:0][ECC_LINE_DATA-1:0]                  byte_kept;
  logic [LANES-1:0][        WORDS-1:0]                  word_checked;
  logic [LANES-1:0]                                     lane_ecc;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_ecc[lane] = cfg_ecc_r[in_lane_r[lane].slot] && in_lane_r[lane].has_line;
      for (int word = 0; word < WORDS; word++) begin
        word_checked[lane][word] = !in_lane_r[lane].row_last
            || cfg_kept_r[in_lane_r[lane].slot][ECC_WORD_DATA*word];
        dec_check[lane][word] = in_lane_r[lane].data[64*word+ECC_DATA_W+:ECC_CHECK_W];
        for (int byte_index = 0; byte_index < ECC_WORD_DATA; byte_index++) begin
          byte_kept[lane][ECC_WORD_DATA*word+byte_index] = !in_lane_r[lane].row_last
              || cfg_kept_r[in_lane_r[lane].slot][ECC_WORD_DATA*word+byte_index];
          dec_in[lane][word][8*byte_index+:8] =
              byte_kept[lane][ECC_WORD_DATA*word+byte_index]
              ? in_lane_r[lane].data[64*word+8*byte_index+:8] : 8'h00;
        end
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar word = 0; word < WORDS; word++) begin : g_word
      evn_ecc_dec u_dec (
          .i_data         (dec_in[lane][word]),
          .i_check        (dec_check[lane][word]),
          .o_data         (dec_out[lane][word]),
          .o_corrected    (dec_corrected[lane][word]),
          .o_uncorrectable(dec_uncorrectable[lane][word])
      );
    end
  end

  // Line index within the row
  logic [NBURST_W-1:0]               line_carry_r;
  logic [NBURST_W-1:0]               line_carry_nxt;
  logic [   LANES-1:0][NBURST_W-1:0] in_line;
  logic [   LANES-1:0][  LINE_W-1:0] checked_data;
  logic [   LANES-1:0][   WORDS-1:0] word_corrected;
  logic [   LANES-1:0]               lane_bad;

  always_comb begin
    logic [NBURST_W-1:0] line_next;
    line_next      = line_carry_r;
    line_carry_nxt = line_carry_r;
    for (int lane = 0; lane < LANES; lane++) begin
      in_line[lane] = in_lane_r[lane].row_first ? '0 : line_next;
      line_next     = in_line[lane] + NBURST_W'(1);
      if (in_valid_r[lane]) begin
        line_carry_nxt = line_next;
      end

      checked_data[lane] = in_lane_r[lane].data;
      if (lane_ecc[lane]) begin
        checked_data[lane] = '0;
        for (int word = 0; word < WORDS; word++) begin
          for (int byte_index = 0; byte_index < ECC_WORD_DATA; byte_index++) begin
            if (byte_kept[lane][ECC_WORD_DATA*word+byte_index]) begin
              checked_data[lane][8*(ECC_WORD_DATA*word+byte_index)+:8] =
                  dec_out[lane][word][8*byte_index+:8];
            end
          end
        end
      end

      word_corrected[lane] = dec_corrected[lane] & word_checked[lane] & {WORDS{lane_ecc[lane]}};
      lane_bad[lane] = |(dec_uncorrectable[lane] & word_checked[lane]) && lane_ecc[lane];
    end
  end

  logic     [LANES-1:0]               a_valid_r;
  rob_rel_t [LANES-1:0]               a_lane_r;
  logic     [LANES-1:0]               a_ecc_r;
  logic     [LANES-1:0][NBURST_W-1:0] a_line_r;
  logic     [LANES-1:0][   WORDS-1:0] a_corrected_r;
  logic     [LANES-1:0]               a_bad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r     <= '0;
      a_ecc_r       <= '0;
      a_corrected_r <= '0;
      a_bad_r       <= '0;
      line_carry_r  <= '0;
    end else begin
      a_valid_r     <= in_valid_r;
      a_ecc_r       <= lane_ecc & in_valid_r;
      a_corrected_r <= word_corrected;
      a_bad_r       <= lane_bad & in_valid_r;
      line_carry_r  <= line_carry_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    a_line_r <= in_line;
    for (int lane = 0; lane < LANES; lane++) begin
      a_lane_r[lane]      <= in_lane_r[lane];
      a_lane_r[lane].data <= checked_data[lane];
    end
  end

  // ==========================================================================
  // Row outcome, packing and positions
  // ==========================================================================
  logic [LINE_DATA_W-1:0]            prev_data_r;
  logic [LINE_DATA_W-1:0]            prev_data_nxt;
  logic                              bad_carry_r;
  logic                              bad_carry_nxt;
  logic [           31:0]            row_pos_r;
  logic [           31:0]            row_pos_nxt;

  logic [      LANES-1:0]            live;
  logic [      LANES-1:0]            end_pass;
  logic [      LANES-1:0]            row_bad;
  logic [      LANES-1:0]            ends_bad;
  logic [      LANES-1:0]            bad_end;
  logic [      LANES-1:0]            is_position;
  logic [      LANES-1:0][     31:0] row_pos;
  logic [      LANES-1:0][      1:0] out_count;
  logic [      LANES-1:0][OUT_W-1:0] out_rel;
  rel_t [      LANES-1:0][      1:0] out_lane;
  logic [      OUT_W-1:0]            out_total;
  logic                              row_end;
  logic [      OUT_W-1:0]            commit_rel;
  logic                              rollback;
  logic [            4:0]            corrected_nxt;
  logic [            2:0]            uncorrected_nxt;

  // Dead slots, row status and positions, oldest lane first
  always_comb begin
    logic        bad_running;
    logic        bad_following;
    logic [31:0] pos_running;
    bad_running   = bad_carry_r;
    pos_running   = row_pos_r;
    dead_nxt      = dead_r;
    kill_slot     = '0;
    count_nxt     = count_r;
    bad_carry_nxt = bad_carry_r;
    row_pos_nxt   = row_pos_r;
    for (int lane = 0; lane < LANES; lane++) begin
      live[lane] = a_valid_r[lane] && !dead_nxt[a_lane_r[lane].slot];
      end_pass[lane] = a_valid_r[lane] && dead_nxt[a_lane_r[lane].slot]
          && a_lane_r[lane].row_last && a_lane_r[lane].job_last;
      row_bad[lane] = (live[lane] && a_bad_r[lane]) || (!a_lane_r[lane].row_first && bad_running);
      bad_running = row_bad[lane];
      bad_end[lane] = live[lane] && a_lane_r[lane].row_last && row_bad[lane];
      if (bad_end[lane] && cfg_abort_r[a_lane_r[lane].slot]) begin
        dead_nxt[a_lane_r[lane].slot]  = 1'b1;
        kill_slot[a_lane_r[lane].slot] = 1'b1;
      end
      is_position[lane] = live[lane] && a_lane_r[lane].row_first
          && (a_lane_r[lane].has_line || a_lane_r[lane].skip);
    end

    for (int lane = 0; lane < LANES; lane++) begin
      if (a_lane_r[lane].row_first) begin
        pos_running = count_r[a_lane_r[lane].slot];
        for (int older = 0; older < lane; older++) begin
          if (is_position[older] && a_lane_r[older].slot == a_lane_r[lane].slot) begin
            pos_running = pos_running + 32'd1;
          end
        end
      end
      row_pos[lane] = pos_running;
      if (is_position[lane]) begin
        count_nxt[a_lane_r[lane].slot] = count_nxt[a_lane_r[lane].slot] + 32'd1;
      end
      if (a_valid_r[lane]) begin
        bad_carry_nxt = row_bad[lane];
        row_pos_nxt   = row_pos[lane];
      end
    end

    // A row that ends in this window and is bad leaves only its flag lanes
    bad_following = 1'b0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (a_lane_r[lane].row_last) begin
        ends_bad[lane] = row_bad[lane];
      end else if (lane < LANES - 1 && a_valid_r[lane+1] && !a_lane_r[lane+1].row_first) begin
        ends_bad[lane] = bad_following;
      end else begin
        ends_bad[lane] = 1'b0;
      end
      bad_following = ends_bad[lane];
    end
  end

  // Lanes out of each lane
  always_comb begin
    logic [NBURST_W-1:0] done_before;
    logic [NBURST_W-1:0] done_after;
    logic [NBURST_W-1:0] plain;
    logic [ SHIFT_W-1:0] shift;
    logic [ SHIFT_W-1:0] shift_next;
    logic [WINDOW_W-1:0] window;
    rel_t                base;
    rel_t                flag;

    prev_data_nxt = prev_data_r;
    for (int lane = 0; lane < LANES; lane++) begin
      plain = cfg_plain_r[a_lane_r[lane].slot];
      done_before = (a_line_r[lane] == '0) ? '0 :
          min_lines(lines_done(a_line_r[lane] - NBURST_W'(1)), plain);
      done_after = a_lane_r[lane].row_last ? plain : min_lines(lines_done(a_line_r[lane]), plain);
      shift = SHIFT_W'(8 * int'(done_before) - 7 * int'(a_line_r[lane]) + 7);
      shift_next = shift + SHIFT_W'(8);
      window = {
        {(WINDOW_W - 2 * LINE_DATA_W) {1'b0}},
        a_lane_r[lane].data[LINE_DATA_W-1:0],
        (lane == 0) ? prev_data_r : a_lane_r[lane-1].data[LINE_DATA_W-1:0]
      };
      if (a_valid_r[lane]) begin
        prev_data_nxt = a_lane_r[lane].data[LINE_DATA_W-1:0];
      end

      base           = strip_skip(a_lane_r[lane]);
      out_lane[lane] = {base, base};
      if (a_ecc_r[lane]) begin
        out_lane[lane][0].data      = window[32*shift+:LINE_W];
        out_lane[lane][0].row_first = done_before == '0;
        out_lane[lane][0].row_last  = done_before == plain - NBURST_W'(1);
        out_lane[lane][1].data      = window[32*shift_next+:LINE_W];
        out_lane[lane][1].row_first = 1'b0;
        out_lane[lane][1].row_last  = done_before + NBURST_W'(1) == plain - NBURST_W'(1);
      end

      flag           = base;
      flag.has_line  = 1'b0;
      flag.row_first = 1'b1;
      flag.row_last  = 1'b1;
      flag.data      = '0;
      // An aborted job ends only with its own last lane, so that none of its
      // rows is still on the way when the slot is dispatched again.
      if (end_pass[lane]) begin
        out_count[lane]             = 2'd1;
        out_lane[lane]              = {flag, flag};
        out_lane[lane][0].bag_first = 1'b0;
        out_lane[lane][0].bag_last  = 1'b0;
        out_lane[lane][0].bag_drop  = 1'b0;
        out_lane[lane][0].job_last  = 1'b1;
      end else if (!live[lane]) begin
        out_count[lane] = 2'd0;
      end else if (ends_bad[lane] && !a_lane_r[lane].row_last) begin
        out_count[lane] = 2'd0;
      end else if (ends_bad[lane]) begin
        out_lane[lane] = {flag, flag};
        if (!cfg_abort_r[a_lane_r[lane].slot]) begin
          out_count[lane] = 2'd1;
        end else if (a_lane_r[lane].bag_first) begin
          out_count[lane]             = a_lane_r[lane].job_last ? 2'd1 : 2'd0;
          out_lane[lane][0].bag_first = 1'b0;
          out_lane[lane][0].bag_last  = 1'b0;
          out_lane[lane][0].bag_drop  = 1'b0;
          out_lane[lane][0].job_last  = 1'b1;
        end else begin
          out_count[lane]             = a_lane_r[lane].job_last ? 2'd2 : 2'd1;
          out_lane[lane][0].bag_first = 1'b0;
          out_lane[lane][0].bag_last  = 1'b1;
          out_lane[lane][0].bag_drop  = 1'b1;
          out_lane[lane][0].job_last  = 1'b0;
          out_lane[lane][1].bag_first = 1'b0;
          out_lane[lane][1].bag_last  = 1'b0;
          out_lane[lane][1].bag_drop  = 1'b0;
          out_lane[lane][1].job_last  = 1'b1;
        end
      end else if (a_ecc_r[lane]) begin
        out_count[lane] = 2'(done_after - done_before);
      end else begin
        out_count[lane] = 2'd1;
      end
    end
  end

  // Window totals for the buffer
  always_comb begin
    out_total       = '0;
    row_end         = 1'b0;
    commit_rel      = '0;
    corrected_nxt   = '0;
    uncorrected_nxt = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      out_rel[lane] = out_total;
      out_total     = out_total + OUT_W'(out_count[lane]);
      if (a_valid_r[lane] && a_lane_r[lane].row_last) begin
        row_end    = 1'b1;
        commit_rel = out_total;
      end
      if (live[lane]) begin
        corrected_nxt = corrected_nxt + 5'($countones(a_corrected_r[lane]));
      end
      uncorrected_nxt = uncorrected_nxt + 3'(bad_end[lane]);
    end
    rollback = a_valid_r[0] && !a_lane_r[0].row_first && live[0] && ends_bad[0];
  end

  // Summaries
  always_comb begin
    sum_nxt = sum_r;
    for (int lane = 0; lane < LANES; lane++) begin
      if (bad_end[lane]) begin
        if (cfg_abort_r[a_lane_r[lane].slot]) begin
          if (!sum_nxt[a_lane_r[lane].slot].aborted) begin
            sum_nxt[a_lane_r[lane].slot].aborted   = 1'b1;
            sum_nxt[a_lane_r[lane].slot].abort_pos = row_pos[lane];
          end
        end else begin
          if (sum_nxt[a_lane_r[lane].slot].skip_count == '0) begin
            sum_nxt[a_lane_r[lane].slot].first_skip = row_pos[lane];
          end
          sum_nxt[a_lane_r[lane].slot].skip_count = sum_nxt[a_lane_r[lane].slot].skip_count + 32'd1;
        end
      end
    end
  end

  // Stop requests, one slot a cycle
  logic              stop_valid_r;
  logic [SLOT_W-1:0] stop_slot_r;
  logic              stop_valid_nxt;
  logic [SLOT_W-1:0] stop_slot_nxt;

  always_comb begin
    stop_valid_nxt   = 1'b0;
    stop_slot_nxt    = stop_slot_r;
    stop_pending_nxt = stop_pending_r;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (stop_pending_r[slot]) begin
        stop_valid_nxt = 1'b1;
        stop_slot_nxt  = SLOT_W'(slot);
      end
    end
    if (stop_valid_nxt) begin
      stop_pending_nxt[stop_slot_nxt] = 1'b0;
    end
    stop_pending_nxt = stop_pending_nxt | kill_slot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dead_r         <= '0;
      count_r        <= '0;
      stop_pending_r <= '0;
      stop_valid_r   <= 1'b0;
      stop_slot_r    <= '0;
      bad_carry_r    <= 1'b0;
      row_pos_r      <= '0;
      o_corrected    <= '0;
      o_uncorrected  <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        sum_r[slot].aborted    <= 1'b0;
        sum_r[slot].abort_pos  <= '1;
        sum_r[slot].first_skip <= '1;
        sum_r[slot].skip_count <= '0;
      end
    end else begin
      dead_r         <= dead_nxt;
      count_r        <= count_nxt;
      sum_r          <= sum_nxt;
      stop_pending_r <= stop_pending_nxt;
      stop_valid_r   <= stop_valid_nxt;
      stop_slot_r    <= stop_slot_nxt;
      bad_carry_r    <= bad_carry_nxt;
      row_pos_r      <= row_pos_nxt;
      o_corrected    <= corrected_nxt;
      o_uncorrected  <= uncorrected_nxt;
      if (i_job_valid) begin
        dead_r[i_job.slot]           <= 1'b0;
        count_r[i_job.slot]          <= '0;
        stop_pending_r[i_job.slot]   <= 1'b0;
        sum_r[i_job.slot].aborted    <= 1'b0;
        sum_r[i_job.slot].abort_pos  <= '1;
        sum_r[i_job.slot].first_skip <= '1;
        sum_r[i_job.slot].skip_count <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    prev_data_r <= prev_data_nxt;
  end

  assign o_sum        = sum_r;
  assign o_stop_valid = stop_valid_r;
  assign o_stop_slot  = stop_slot_r;

  logic                        b_valid_r;
  logic [LANES-1:0][      1:0] b_count_r;
  logic [LANES-1:0][OUT_W-1:0] b_rel_r;
  rel_t [LANES-1:0][      1:0] b_lane_r;
  logic [OUT_W-1:0]            b_total_r;
  logic                        b_end_r;
  logic [OUT_W-1:0]            b_commit_rel_r;
  logic                        b_rollback_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r      <= 1'b0;
      b_count_r      <= '0;
      b_rel_r        <= '0;
      b_total_r      <= '0;
      b_end_r        <= 1'b0;
      b_commit_rel_r <= '0;
      b_rollback_r   <= 1'b0;
    end else begin
      b_valid_r      <= |a_valid_r;
      b_count_r      <= out_count;
      b_rel_r        <= out_rel;
      b_total_r      <= (|a_valid_r) ? out_total : '0;
      b_end_r        <= row_end;
      b_commit_rel_r <= commit_rel;
      b_rollback_r   <= rollback;
    end
  end

  always_ff @(posedge i_clk) begin
    b_lane_r <= out_lane;
  end

  // ==========================================================================
  // Lane buffer
  // ==========================================================================
  // Entries past the commit pointer belong to the row still open. A row
  // found bad is written again from the commit pointer with its flag lanes.
  // The buffer is packed so that synthesis builds it from flops, because it
  // takes eight writes and four reads a cycle, which no RAM macro can do.
  rel_t [BANKS-1:0][BANK_ROWS-1:0] buffer_r;
  logic [PTR_W-1:0]                head_r;
  logic [PTR_W-1:0]                head_nxt;
  logic [PTR_W-1:0]                commit_r;
  logic [PTR_W-1:0]                commit_nxt;
  logic [PTR_W-1:0]                tail_r;
  logic [PTR_W-1:0]                tail_nxt;
  logic [PTR_W-1:0]                write_base;
  rel_t [ OUTS-1:0]                packed_lane;
  logic [BANKS-1:0]                bank_write;
  logic [BANKS-1:0][ROW_SEL_W-1:0] bank_row;
  rel_t [BANKS-1:0]                bank_lane;

  // Compaction by position
  always_comb begin
    packed_lane = '0;
    for (int slot = 0; slot < OUTS; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (b_count_r[lane] != 2'd0 && b_rel_r[lane] == OUT_W'(slot)) begin
          packed_lane[slot] = b_lane_r[lane][0];
        end
        if (b_count_r[lane] == 2'd2 && b_rel_r[lane] + OUT_W'(1) == OUT_W'(slot)) begin
          packed_lane[slot] = b_lane_r[lane][1];
        end
      end
    end
  end

  // Rotation onto the banks
  always_comb begin
    logic [BANK_SEL_W-1:0] offset;
    write_base = b_rollback_r ? commit_r : tail_r;
    for (int bank = 0; bank < BANKS; bank++) begin
      offset = BANK_SEL_W'(bank) - write_base[BANK_SEL_W-1:0];
      bank_write[bank] = b_valid_r && (OUT_W'(offset) < b_total_r);
      bank_row[bank]   = write_base[BANK_SEL_W+:ROW_SEL_W]
          + ROW_SEL_W'(32'(write_base[BANK_SEL_W-1:0]) + 32'(offset) >= BANKS);
      bank_lane[bank] = packed_lane[offset];
    end
    tail_nxt   = b_valid_r ? write_base + PTR_W'(b_total_r) : tail_r;
    commit_nxt = (b_valid_r && b_end_r) ? write_base + PTR_W'(b_commit_rel_r) : commit_r;
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_write[bank]) begin
        buffer_r[bank][bank_row[bank]] <= bank_lane[bank];
      end
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  logic [LANES-1:0] out_valid_r;
  logic [LANES-1:0] out_valid_nxt;
  rel_t [LANES-1:0] out_lane_r;
  rel_t [LANES-1:0] out_lane_nxt;
  logic [PTR_W-1:0] available;
  logic [PTR_W-1:0] read_count;
  logic             out_take;

  always_comb begin
    logic [BANK_SEL_W+ROW_SEL_W-1:0] entry;
    available     = commit_r - head_r;
    out_take      = !out_valid_r[0] || i_rel_ready;
    read_count    = '0;
    out_valid_nxt = out_valid_r;
    out_lane_nxt  = out_lane_r;
    if (out_take) begin
      read_count = (available < PTR_W'(LANES)) ? available : PTR_W'(LANES);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      entry = head_r[BANK_SEL_W+ROW_SEL_W-1:0] + (BANK_SEL_W + ROW_SEL_W)'(lane);
      if (out_take) begin
        out_valid_nxt[lane] = PTR_W'(lane) < read_count;
        out_lane_nxt[lane]  = buffer_r[entry[BANK_SEL_W-1:0]][entry[BANK_SEL_W+:ROW_SEL_W]];
      end
    end
    head_nxt = head_r + read_count;
  end

  // Room for every lane that may still arrive, at two entries a lane
  logic [PTR_W+1:0] committed_room;

  always_comb begin
    logic [PTR_W-1:0] occupancy;
    occupancy = tail_nxt - head_nxt;
    committed_room = (PTR_W + 2)'(occupancy) +
        (PTR_W + 2)'(2 * $countones(i_rel_valid & {LANES{rel_ready_r}})) +
        (PTR_W + 2)'(2 * $countones(in_valid_r)) + (PTR_W + 2)'((|a_valid_r) ? out_total : '0) +
        (PTR_W + 2)'(2 * LANES);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r      <= '0;
      commit_r    <= '0;
      tail_r      <= '0;
      out_valid_r <= '0;
      rel_ready_r <= 1'b0;
    end else begin
      head_r      <= head_nxt;
      commit_r    <= commit_nxt;
      tail_r      <= tail_nxt;
      out_valid_r <= out_valid_nxt;
      rel_ready_r <= committed_room <= (PTR_W + 2)'(DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    out_lane_r <= out_lane_nxt;
  end

  assign o_rel_ready = rel_ready_r;
  assign o_rel_valid = out_valid_r;
  assign o_rel       = out_lane_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [SLOTS-1:0] job_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_done_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (o_rel_valid[lane] && i_rel_ready && o_rel[lane].job_last && o_rel[lane].row_last) begin
          job_done_r[o_rel[lane].slot] <= 1'b1;
        end
      end
      if (i_job_valid) begin
        job_done_r[i_job.slot] <= 1'b0;
      end
    end
  end

  // lanes arrive and leave as a prefix
  a_in_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_rel_valid + 1'b1) & i_rel_valid) == '0);
  a_out_prefix :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_rel_valid + 1'b1) & o_rel_valid) == '0);

  // payload holds while stalled
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|o_rel_valid) && !i_rel_ready |=> $stable(
      o_rel_valid
  ) && $stable(
      o_rel
  ));

  // the buffer never overflows and commits only written entries
  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(tail_r - head_r) <= PTR_W'(DEPTH));
  a_commit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(commit_r - head_r) <= PTR_W'(tail_r - head_r));

  // no lane of a slot follows the last lane of its job_last row
  for (genvar lane = 0; lane < LANES; lane++) begin : g_out_check
    a_no_lane_after_end :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid[lane] |-> !job_done_r[o_rel[lane].slot]);
    a_line_flags :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rel_valid[lane] && !o_rel[lane].has_line |-> o_rel[lane].row_first
        && o_rel[lane].row_last);
  end

  // dead slots pass nothing, and stops name abort-policy jobs
  for (genvar lane = 0; lane < LANES; lane++) begin : g_dead_check
    a_dead_quiet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_count[lane] != 2'd0) |-> live[lane] || end_pass[lane]);
  end
  a_stop_policy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_stop_valid |-> cfg_abort_r[o_stop_slot] && dead_r[o_stop_slot]);
  a_count_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_corrected <= 5'd16 && o_uncorrected <= 3'd4);
`endif

endmodule
