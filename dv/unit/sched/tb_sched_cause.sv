// ============================================================================
// tb_sched_cause.sv : causes per phase in simulation, from reset
// ============================================================================

module tb_sched_cause;
  import evn_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int RAND_CYCLES = 2_000_000;
  localparam int TRIAL_CYCLES = 300;
  localparam int RESET_CYCLES = 2;
  localparam int AFTER_HOLD = 3;

  // ==========================================================================
  // Harness
  // ==========================================================================
  // The formal harness of the causes run, with its cause bound of 3. Its
  // assumptions are read by the prover only, so the stimulus below keeps to
  // them: credits, one or two bursts, banks 0 and 1, rows 0 and 1, a
  // constant configuration, and ready bits low only where the ready-bit
  // model allows.
  logic             clk = 1'b0;
  logic             rst_n;
  sched_cfg_t       cfg;
  logic             rd_valid;
  rd_piece_t        rd;
  logic             wr_valid;
  wr_burst_t        wr;
  logic             fence_wait;
  logic             row_deny;
  logic       [1:0] rdy_act;
  logic       [1:0] rdy_pre;
  logic       [1:0] rdy_rd;
  logic       [1:0] rdy_wr;

  fv_sched_cause u_harness (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_cfg       (cfg),
      .i_rd_valid  (rd_valid),
      .i_rd        (rd),
      .i_wr_valid  (wr_valid),
      .i_wr        (wr),
      .i_fence_wait(fence_wait),
      .i_row_deny  (row_deny),
      .i_rdy_act   (rdy_act),
      .i_rdy_pre   (rdy_pre),
      .i_rdy_rd    (rdy_rd),
      .i_rdy_wr    (rdy_wr)
  );

  always #1 clk = ~clk;

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int unsigned p_read;
  int unsigned p_write;
  int unsigned p_fence;
  int unsigned p_deny;
  int unsigned p_low;
  int          cycle;

  // Directed prefix of a hold trial
  bit          prefix;
  int          pick_cycle;
  int          pick_bank;
  int          pick_row;
  int          feed_stop;
  int          row_span;
  int          feed_options[6] = '{2, 4, 6, 8, 10, 12};
  int          span_options[3] = '{4, 8, 16};

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic draw_settings(bit directed);
    p_read  = 10 + $urandom % 60;
    p_write = 10 + $urandom % 60;
    p_fence = ($urandom % 2) ? 0 : $urandom % 20;
    p_deny  = $urandom % 60;
    p_low   = $urandom % 100;
    cfg     = '0;
    if (directed) begin
      cfg.age_cap = '0;
      cfg.wq_high = 7'd1;
      cfg.wq_low  = 7'd0;
    end else begin
      cfg.age_cap = 16'($urandom % 5);
      cfg.wq_high = 7'(1 + $urandom % 4);
      cfg.wq_low  = 7'($urandom % cfg.wq_high);
    end
  endtask

  // Ready bits, low only within the waits of the ready-bit model
  task automatic drive_ready();
    for (int b = 0; b < 2; b++) begin
      bit live;
      live = u_harness.u_ready.i_started;
      rdy_act[b] = 1'b1;
      rdy_pre[b] = 1'b1;
      rdy_rd[b] = 1'b1;
      rdy_wr[b] = 1'b1;
      if (!u_harness.u_ready.open_r[b]) begin
        if (u_harness.u_ready.act_since_r[b] < 3
            && (!live || !u_harness.u_ready.act_r[b] || u_harness.u_ready.act_cause_r[b])) begin
          rdy_act[b] = !chance(p_low);
        end
        rdy_pre[b] = chance(50);
        rdy_rd[b]  = chance(50);
        rdy_wr[b]  = chance(50);
      end else begin
        rdy_act[b] = chance(50);
        if (u_harness.u_ready.pre_since_r[b] < 2
            && (!live || !u_harness.u_ready.pre_r[b] || u_harness.u_ready.pre_cause_r[b])) begin
          rdy_pre[b] = !chance(p_low);
        end
        if (u_harness.u_ready.col_since_r[b] < 1
            && (!live || !u_harness.u_ready.rd_r[b] || u_harness.u_ready.col_cause_r[b])) begin
          rdy_rd[b] = !chance(p_low);
        end
        if (u_harness.u_ready.col_since_r[b] < 1
            && (!live || !u_harness.u_ready.wr_r[b] || u_harness.u_ready.col_cause_r[b])) begin
          rdy_wr[b] = !chance(p_low);
        end
      end
    end
  endtask

  // The hold prefix pushes a write and then a read to bank 0, row 1, so the
  // read hits once the write has opened the row. Writes to bank 1 then keep
  // a drain going with the read past the cap until the drain hold is spent.
  // A two-burst read and a write to its row, which must wait for it, arrive
  // near the end of the hold, so the read may be picked in its last cycle. In
  // bank 0, row 1, they repeat the layout of the four-cause induction trace,
  // where the write also waits for the older read.
  task automatic drive_prefix();
    logic wr_room;
    wr_room  = u_harness.u_env.wr_credits_r != '0;
    rd_valid = 1'b0;
    wr_valid = 1'b0;
    if (cycle == 1) begin
      wr_valid = 1'b1;
      wr.ba    = '0;
      wr.row   = ROW_W'(1);
    end
    if (cycle == 2) begin
      rd_valid = 1'b1;
      rd.ba    = '0;
      rd.row   = ROW_W'(1);
      rd.count = NBURST_W'(1);
    end
    if (cycle >= 3 && cycle < pick_cycle - feed_stop && wr_room) begin
      wr_valid = 1'b1;
      wr.ba    = BA_W'(1);
      wr.row   = ROW_W'((cycle / row_span) % 2);
    end
    if (cycle == pick_cycle - 1) begin
      rd_valid = 1'b1;
      rd.ba    = BA_W'(pick_bank);
      rd.row   = ROW_W'(pick_row);
      rd.count = NBURST_W'(2);
    end
    if (cycle == pick_cycle && wr_room) begin
      wr_valid = 1'b1;
      wr.ba    = BA_W'(pick_bank);
      wr.row   = ROW_W'(pick_row);
    end
  endtask

  task automatic drive();
    rd       = '0;
    wr       = '0;
    rd.ba    = BA_W'($urandom % 2);
    rd.row   = ROW_W'($urandom % 2);
    rd.count = NBURST_W'(1 + $urandom % 2);
    wr.ba    = BA_W'($urandom % 2);
    wr.row   = ROW_W'($urandom % 2);
    rd_valid = rst_n && (u_harness.u_env.rd_credits_r != '0) && chance(p_read);
    wr_valid = rst_n && (u_harness.u_env.wr_credits_r != '0) && chance(p_write);
    if (prefix && cycle <= pick_cycle) begin
      drive_prefix();
    end
    fence_wait = !(prefix && cycle <= pick_cycle) && chance(p_fence);
    row_deny   = !(prefix && cycle <= pick_cycle) && chance(p_deny);
    if (prefix && cycle <= pick_cycle) begin
      rdy_act = '1;
      rdy_pre = '1;
      rdy_rd  = '1;
      rdy_wr  = '1;
    end else begin
      drive_ready();
    end
    if (!rst_n) begin
      rd_valid = 1'b0;
      wr_valid = 1'b0;
    end
  endtask

  // ==========================================================================
  // Watch
  // ==========================================================================
  // Counts the ends of a drain hold with the oldest request an aged read, and
  // the causes counted within AFTER_HOLD cycles of such an end, so that the
  // test fails if the window it is meant for was never reached.
  int   hold_ends;
  int   late_causes;
  int   most_causes;
  int   since_hold;
  logic held_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_r     <= 1'b0;
      since_hold <= AFTER_HOLD + 1;
    end else begin
      held_r <= u_harness.u_sched.reads_held;
      if (u_harness.u_sched.reads_held) begin
        since_hold <= 0;
      end else if (since_hold <= AFTER_HOLD) begin
        since_hold <= since_hold + 1;
      end
      if (held_r && !u_harness.u_sched.reads_held && u_harness.u_cause.old_valid
          && !u_harness.u_cause.old_wr && u_harness.u_cause.old_over) begin
        hold_ends++;
      end
      if (since_hold < AFTER_HOLD && u_harness.u_cause.counting && (u_harness.u_cause.cause != '0)) begin
        late_causes++;
      end
      if (int'(u_harness.u_cause.count_r) > most_causes) begin
        most_causes = int'(u_harness.u_cause.count_r);
      end
    end
  end

  // ==========================================================================
  // Runs
  // ==========================================================================
  task automatic run(int cycles, bit directed);
    rst_n = 1'b0;
    cycle = 0;
    draw_settings(directed);
    drive();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) begin
      cycle++;
      drive();
      @(negedge clk);
    end
  endtask

  string test_name;
  int    trials;

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "cause_rand";
    hold_ends   = 0;
    late_causes = 0;
    most_causes = 0;
    trials      = 0;
    prefix      = 1'b0;
    rst_n       = 1'b0;
    @(negedge clk);
    if (test_name == "cause_rand") begin
      run(RAND_CYCLES, 1'b0);
      trials = 1;
    end else if (test_name == "cause_hold") begin
      prefix = 1'b1;
      foreach (feed_options[f]) begin
        for (int p = 26; p <= 42; p++) begin
          for (int b = 0; b < 4; b++) begin
            foreach (span_options[s]) begin
              feed_stop  = feed_options[f];
              pick_cycle = p;
              pick_bank  = b / 2;
              pick_row   = b % 2;
              row_span   = span_options[s];
              run(TRIAL_CYCLES, 1'b1);
              trials++;
            end
          end
        end
      end
    end else begin
      $error("unknown test %s", test_name);
    end
    $display(
        "causes: %0d trials, %0d hold ends with an aged oldest read, %0d causes within %0d cycles of one, most causes in a phase %0d",
        trials, hold_ends, late_causes, AFTER_HOLD, most_causes);
    if (hold_ends == 0 || late_causes == 0) begin
      $error("no cause was counted right after a drain hold");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
