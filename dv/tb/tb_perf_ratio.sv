// ============================================================================
// tb_perf_ratio.sv : throughput with refresh against refresh disabled
// ============================================================================

module tb_perf_ratio;

  localparam int MAX_CHANNELS = 4;
  localparam real RATIO_TARGET = 95.0;
  localparam longint unsigned GATED_WINDOW = 200_000;

  // ==========================================================================
  // Figures of one measured run
  // ==========================================================================
  typedef struct {
    string           path;
    bit              passed;
    bit              exited_clean;
    int              channels;
    longint unsigned bursts[MAX_CHANNELS];
    longint unsigned writes[MAX_CHANNELS];
    longint unsigned cycles[MAX_CHANNELS];
    longint unsigned drains[MAX_CHANNELS];
    longint unsigned turnarounds[MAX_CHANNELS];
    longint unsigned drain_writes[MAX_CHANNELS];
    int              drain_lines;
    string           setup;
  } run_t;

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // A run passes only when its log holds TEST PASSED and its status file
  // reads pass, which make writes only when the simulator exited with status
  // 0. A run that prints the line and then fails an assertion exits with 1.
  function automatic bit read_status(string path);
    int    file;
    string line;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open the status file %s", path);
    line = "";
    if ($fgets(line, file) == 0) $fatal(1, "status file %s is empty", path);
    $fclose(file);
    if (line != "pass\n" && line != "fail\n") $fatal(1, "status file %s reads %s", path, line);
    return line == "pass\n";
  endfunction

  function automatic run_t read_run(string plusarg, bit required);
    run_t  run;
    string pattern;
    string stem;
    int    file;
    string line;
    pattern = {plusarg, "=%s"};
    if (!$value$plusargs(pattern, stem)) $fatal(1, "no +%s given", plusarg);
    run.path         = {stem, ".log"};
    run.exited_clean = read_status({stem, ".status"});
    file             = $fopen(run.path, "r");
    if (file == 0) $fatal(1, "cannot open the log %s", run.path);
    run.channels    = 0;
    run.drain_lines = 0;
    run.passed      = 1'b0;
    while ($fgets(
        line, file
    ) > 0) begin
      int              channel;
      longint unsigned bursts;
      longint unsigned writes;
      longint unsigned cycles;
      longint unsigned drains;
      longint unsigned turnarounds;
      if ($sscanf(
              line,
              "perf drains: channel %d, %d watermark drains, %d turnarounds, %d writes",
              channel,
              drains,
              turnarounds,
              writes
          ) == 4) begin
        if (channel < 0 || channel >= MAX_CHANNELS) begin
          $fatal(1, "%s: drain line for channel %0d", run.path, channel);
        end
        run.drains[channel]       = drains;
        run.turnarounds[channel]  = turnarounds;
        run.drain_writes[channel] = writes;
        run.drain_lines++;
      end else if ($sscanf(
              line,
              "perf result: channel %d, %d bursts, %d writes, %d cycles",
              channel,
              bursts,
              writes,
              cycles
          ) == 4) begin
        if (channel < 0 || channel >= MAX_CHANNELS || channel != run.channels) begin
          $fatal(1, "%s: result line for channel %0d out of order", run.path, channel);
        end
        run.bursts[channel] = bursts;
        run.writes[channel] = writes;
        run.cycles[channel] = cycles;
        run.channels++;
      end else if (line.substr(0, 10) == "perf setup:") begin
        run.setup = line.substr(12, line.len() - 2);
      end else if (line == "TEST PASSED\n") begin
        run.passed = 1'b1;
      end
    end
    $fclose(file);
    if (run.channels == 0) $fatal(1, "%s holds no result lines", run.path);
    $display("%s: %s", run.path, run.setup);
    if (run.passed && !run.exited_clean)
      $display("%s printed TEST PASSED but its run failed", run.path);
    run.passed = run.passed && run.exited_clean;
    if (!run.passed && required)
      fail($sformatf("%s did not pass, so its figures are not compared", run.path));
    if (!run.passed && !required)
      $display("note: %s did not pass, its figures are printed only", run.path);
    return run;
  endfunction

  // A gated ratio compares two runs of the full window. The information
  // runs may measure a shorter window.
  function automatic void check_window(run_t run, string label);
    for (int c = 0; c < run.channels; c++) begin
      if (run.cycles[c] < GATED_WINDOW) begin
        fail($sformatf(
             "%s: channel %0d measured %0d cycles, a gated ratio needs %0d",
             label,
             c,
             run.cycles[c],
             GATED_WINDOW
             ));
      end
    end
  endfunction

  // Per-channel throughput of a run over that of the run without refresh
  function automatic void compare(run_t run, run_t base, bit gated, string label);
    if (run.channels != base.channels) begin
      fail($sformatf(
           "%s: %0d channels against %0d without refresh", label, run.channels, base.channels));
      return;
    end
    if (gated) begin
      check_window(base, "refresh off");
      check_window(run, label);
    end
    for (int c = 0; c < run.channels; c++) begin
      real ratio;
      ratio = 100.0 * (real'(run.bursts[c]) / real'(run.cycles[c])) /
              (real'(base.bursts[c]) / real'(base.cycles[c]));
      $display("channel %0d %s throughput ratio: %0.2f%% (%s)", c, label, ratio, gated ? $sformatf
               ("target %0.0f%%", RATIO_TARGET) : "for information, not gated");
      if (gated && ratio < RATIO_TARGET) begin
        fail($sformatf(
             "channel %0d %s throughput ratio %0.2f%% is below the target of %0.0f%%",
             c,
             label,
             ratio,
             RATIO_TARGET
             ));
      end
    end
  endfunction

  // Utilization and drains of each channel, for information
  function automatic void describe(run_t run, string label);
    if (run.drain_lines != run.channels) begin
      fail($sformatf(
           "%s: %0d drain lines for %0d channels in %s",
           label,
           run.drain_lines,
           run.channels,
           run.path
           ));
      return;
    end
    for (int c = 0; c < run.channels; c++) begin
      $display(
          "channel %0d %s: utilization %0.2f%% of peak over %0d cycles, %0d watermark drains, %0.2f turnarounds and %0.1f writes per drain (for information, not gated)",
          c, label, 100.0 * real'(run.bursts[c]) / real'(run.cycles[c]), run.cycles[c],
          run.drains[c],
          (run.drains[c] > 0) ? real'(run.turnarounds[c]) / real'(run.drains[c]) : 0.0,
          (run.drains[c] > 0) ? real'(run.drain_writes[c]) / real'(run.drains[c]) : 0.0);
    end
  endfunction

  // The all-bank and round-robin runs are read only when they are named,
  // because CI runs the gated pair alone and make perf adds them.
  initial begin
    run_t base;
    run_t per_bank;
    run_t all_bank;
    run_t round_robin;
    base     = read_run("RATIO_OFF", 1'b1);
    per_bank = read_run("RATIO_PER_BANK", 1'b1);
    describe(base, "refresh off");
    describe(per_bank, "per-bank");
    compare(per_bank, base, 1'b1, "per-bank");
    if ($test$plusargs("RATIO_ALL_BANK=")) begin
      all_bank = read_run("RATIO_ALL_BANK", 1'b0);
      describe(all_bank, "all-bank");
      compare(all_bank, base, 1'b0, "all-bank");
    end
    if ($test$plusargs("RATIO_ROUND_ROBIN=")) begin
      round_robin = read_run("RATIO_ROUND_ROBIN", 1'b0);
      describe(round_robin, "round-robin per-bank");
      compare(round_robin, base, 1'b0, "round-robin per-bank");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
