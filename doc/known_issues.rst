=======================
Evora-NMP Known Issues
=======================

1. Open items
=============

Every failing test, missed target, unbuilt step and weakness known at this
point is listed below with its reason. Tests named here also stand in the
test suite's list of known failures (``dv/known_failures.txt``), so they run
in every regression and are reported apart from new failures.

1.1 Failing tests and proofs
----------------------------

The tests and proofs below fail and are kept. ``make test`` and ``make
formal`` report them apart from new failures.

=== ============================= =================================================================
No. Test or proof                 Reason and state
=== ============================= =================================================================
1   fv_rob-prove                  In-order, lossless release through an 8-slot reorder buffer is
                                  not proved for every reachable state after two attempts, the
                                  second with local invariants on every pipeline stage. The
                                  induction step is undecided at its 300 s limit. The bounded
                                  results are fv_rob-bmc, no failure in 10 steps in the free
                                  environment, which fill every line once, and fv_rob-reuse_bmc, no
                                  failure in 22 steps in a steady stream that reaches the second
                                  use of every line. The properties run as concurrent assertions in
                                  every test.
2   fv_sched-prove_read,          The scheduler's age-cap bound at two banks and four-entry queues
    fv_sched-prove_write,         is proved in pieces, not as a whole. Each piece is proved by
    fv_sched-prove_hold,          k-induction on the module that owns it: the pick stage's offers,
    fv_sched-prove_offer,         the queues' entries, order and candidates, the age order, the
    fv_sched-prove_grants,        bank state, the drain, drain hold and bank holds, the command
    fv_sched_cause-prove          timers, the refresh holds, the arbiter's grants (a column offer
                                  at once, a row offer by the next cycle, at one bank group) and,
                                  on the whole scheduler, that a piece in progress keeps its bank
                                  open and that the bank heads name the older first entry (make
                                  formal, fv_sched_* and fv_cmdarb). They compose into N = 714
                                  cycles past the cap without refresh, but one link has no proof.
                                  The bound of 3 commands of other requests that delay the oldest
                                  request in one phase has no induction proof. Its 8-step induction
                                  (fv_sched_cause-prove) fails from states not traced back to
                                  reset, or is undecided at its 300 s limit under load, and 9 and
                                  10 steps were undecided after 16 to 20 minutes. It is checked
                                  from reset only: 16 steps with every input free
                                  (fv_sched_cause-bmc), 46 steps with a fixed 28-step prefix that
                                  ends a drain hold and free inputs after it (fv_sched_cause-hold,
                                  outside make formal), and in simulation (sched_cause_rand,
                                  sched_cause_hold), where no phase took more than 2. The four
                                  causes of an earlier 10-step induction trace after a drain hold
                                  start from a write without its dependency on an older read to its
                                  row, which the queue invariant entry excludes, so that trace
                                  cannot be reached. No bounded run of the whole scheduler reaches
                                  N. A simpler rule of section 7.2 that would bound the link by
                                  registered state of the pick or the queue was not tried, because
                                  its effect on the gated performance runs could not be measured in
                                  time. The five fv_sched runs fail as before: base cases pass, and
                                  induction steps fail or are undecided from states not traced back
                                  to reset. Every piece, the causes per phase included, runs as a
                                  concurrent assertion in every test of make test that contains the
                                  scheduler. fv_sched_cause-bmc checks the cause property alone and
                                  took 112 s at a load average of about 40, so its limit is 300 s.
                                  fv_sched-bmc_low and fv_sched-bmc_high check the whole scheduler
                                  from reset for 11 steps, at an age cap of 0 or 1 and of 2 to 4,
                                  with ready bits of 3, 2 and 1 cycles for ACT, PRE and RD or WR.
                                  They took 212 s and 221 s at a load average of 40 to 44, and the
                                  undivided run was stopped at 300 s at a load of about 55, so
                                  these two may time out on a machine loaded beyond that. No
                                  request can pass the read, write or phase bounds within 11 steps,
                                  so they check only the order of the phases, the step count and
                                  the invariants, and they do not cover N.
=== ============================= =================================================================

1.2 Targets and sign-off steps
------------------------------

The items below are missed targets and steps that do not pass.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
3   400 MHz after layout, shipped ``make synth`` builds against a clock 300 ps shorter than the
    build                         specification's and reports against the 2,500 ps clock of the
                                  SDC. On the RTL before this release's changes, both builds met it
                                  with ideal clocks and no failing endpoint: the shipped build with
                                  54.7 ps to spare (2,018,746 cells, 798 s) and the one-channel
                                  build with 187.4 ps (1,151,379 cells). The worst path runs from a
                                  read queue's row age into the arbiter's PREAB legality. Synthesis
                                  also estimates the layout (wires, clock tree and port buffers),
                                  and by that estimate the shipped build misses the clock by 169 ps
                                  and the one-channel build by 24 ps. The shipped build is not laid
                                  out whole (item 5), so 400 MHz after layout is not shown. Before
                                  round-robin mode was taken out of the all-bank fallback (section
                                  7.4), the shipped build missed before layout by 122.3 ps over 153
                                  endpoints, every one from the refresh manager's all-bank or offer
                                  kind register through the arbiter's grant. That change is the
                                  only RTL difference between the two runs, and those paths no
                                  longer appear among the worst. Earlier attempts on the row-age
                                  path (the second pick stage's age compares registered a cycle
                                  ahead) made the one-channel build miss by 209.8 ps and were
                                  withdrawn. These figures are of the RTL before this release's
                                  withdrawal of idle power entries, refresh limits in force and
                                  scheduler bank-group index fix, and make synth was not run again
                                  on the RTL that ships. The withdrawal adds about two gates
                                  between the arbiter's grant and the channel's PHY command
                                  register.
4   Engine area                   The shipped build synthesizes to about 2.0 million cells and the
                                  one-channel build to about 1.15 million. The pooling accumulators
                                  and their drain buffer hold about 112,000 bits in flops, and each
                                  channel's scheduler takes about 220,000 cells.
5   Layout not complete           make pnr lays out the one-channel build in 19 blocks (README,
                                  section 4). On the RTL that ships, 15 pass with every net routed,
                                  no DRC fault, setup and hold met at WC and BC and the routed
                                  netlist proved equal to the RTL: rob, amap, load, latency, fetch,
                                  outwr, stats, sched, refresh, cmdarb, frontend, channel,
                                  pool_prep, pool_out and pool_acc_slice. The scheduler and the
                                  channel are synthesized with constant and equal registers kept,
                                  and their comparisons are guided by the stages of that synthesis.
                                  Without the kept registers the scheduler's comparison found no
                                  relation between the registers within 1,340 s. Its 68 registers
                                  without a partner were 34 unread bits of the bank state's issue
                                  register and 16 bank bits of the queues' registered offers,
                                  removed by synthesis, the odd bits of the hurry register merged
                                  with the even ones, and the hurry bits of bank groups 2 and 3,
                                  which synthesis had removed as constant because a signed loop
                                  index read them out of range. That index is fixed in the RTL. The
                                  host unit contains the frontend, which changed in this release
                                  (the REF_LIMITS register), and passes on the RTL before that
                                  change. pool_in passes on its unchanged RTL but was not laid out
                                  again after the pooling package gained the accumulator's add
                                  functions. The accumulator stage is split into eight identical
                                  slices of 16 lanes, and one slice passes. The stage laid out
                                  alone around eight placed slices (pool_acc) misses: its own 8,438
                                  cells meet the clock in synthesis with 38.2 ps to spare, but
                                  after clock tree synthesis the worst WC setup slack was -895.3
                                  ps, from the bias term registers through the bias sum to the bag
                                  record's output, which leaves the stage after a 104-bit add with
                                  no register. 1,895 endpoints missed, and global routing was short
                                  of tracks on 687,872 gcell edges after 8 extra iterations, when
                                  the run was stopped after about 30 minutes. That output must be
                                  registered in the RTL without changing the stage's cycle timing,
                                  and the 1,680 row-constant inputs of each slice call for a
                                  planned floorplan or wider slices. The pooling unit (pool), which
                                  places the eight slices beside its other stages, was not laid
                                  out. The block synthesis script now keeps registers for the
                                  scheduler and the channel, and the rob, amap, load, latency,
                                  fetch, outwr, stats and pooling blocks were not synthesized again
                                  to show that their netlists are unchanged.
6   Coverage not in CI            make coverage runs the tests of make test under Verilator with
                                  line, branch and cover-point coverage and is kept out of CI,
                                  because with it the suite would run twice. Its last figures in
                                  this repository are 96.9% of lines, 91.7% of branches and 25 of
                                  28 cover points over 35 tests, which are not suite figures
                                  (Evora-NMP Coverage, in dv/coverage/). A flow in which each test
                                  runs once, most of them in Verilator with coverage, one build per
                                  parameter set holding every test, was built and measured and was
                                  not adopted. From per-test CPU times measured under load its CPU
                                  was estimated at about 265 minutes on an idle machine (builds
                                  2,554 s, four gated runs about 5,300 s, other Verilator tests
                                  about 9,900 s), more than the present flow and the 180 minutes
                                  aimed at, and its clean-clone run did not finish. Over 65 of its
                                  78 Verilator tests it gave 99.0% of lines, 96.2% of branches and
                                  all 28 cover points. It also showed that top_reset_quiet_4ch
                                  fails under Verilator (item 21). This was the third attempt, and
                                  the miss stands.
7   CI time                       A clean-clone run of .ci/run on eight cores with no other work
                                  beside it took 3,562 s of wall time and 26,058 s of CPU (README,
                                  section 3). The tests and mutant rows took 3,347 s at eight jobs
                                  and 23,576 s of CPU, bounded by the gated performance runs (1,801
                                  to 2,390 s each in Verilator) and top_refresh_ratio (2,544 s in
                                  the simulator of make test). The printed all-bank, round-robin
                                  and sweep runs left CI for make perf, and CI prints the CPU of
                                  each stage. The requirements' half hour, the 45 minutes aimed at
                                  with coverage in CI and the 180 minutes of CPU are not met, so on
                                  two cores the run would exceed CI's 120-minute limit. The longest
                                  runs are single simulations of 200,000 cycles or more, so more
                                  cores do not shorten them.
=== ============================= =================================================================

1.3 Limits and weaknesses
-------------------------

The items below are limits of the design or of its verification.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
8   Power states need room in the Self-refresh and power-down are not entered when the postpone and
    ledger                        pull-in limits in force add up to less than two, because no bank
                                  can reach the postpone limit minus two. Only all-bank and
                                  round-robin modes at postpone 0 or 1 with pull-in 0 are such
                                  settings, since per-bank mode raises its pull-in limit (section
                                  7.4). In per-bank modes a self-refresh request also needs three,
                                  because a bank that is behind its staggered accrual counts one
                                  more. Per-bank mode at postpone 1 therefore enters power-down but
                                  serves no self-refresh request.
9   Utilization with row updates  With 30% row-update writes and per-bank refresh the four channels
                                  reach 68.2% to 71.1% of peak, with 1.4 to 1.9 read-write
                                  turnarounds per watermark drain (``make test``,
                                  perf_ratio_updates). All-bank and round-robin refresh reach 63.4%
                                  to 66.4% and 66.5% to 69.6% over 40,000 cycles (perf_updates_*).
                                  No target covers this traffic.
10  Pooling capacity not          Two rows per cycle at D up to 128 and 0.5 at D = 512 are the
    observable at the port        pool's capacity. Four release lanes carry only 1.33 and 0.44 rows
                                  per cycle of such rows, so pool_rate checks the port limit at
                                  those sizes.
11  Fetcher rate on tiny bags     The token generator starts at most one bag per cycle, so bags of
                                  zero or one index run at one token per cycle.
12  One piece per channel per     The address map enqueues one piece per channel per cycle, so the
    cycle                         one-channel build splits about 1.1 rows per cycle.
13  Murphi pick model cut down    The pick model forces bank 0 only and sends writes to row 1 of
                                  bank 0 only, to stay within five minutes. It therefore never
                                  holds writes to two rows of one bank, and a drain that closes a
                                  row between its own writes is not model-checked. It found no
                                  error in 341,772 states in 52 s on a loaded machine, and every
                                  counterexample switch still gives its counterexample (``make
                                  model``).
14  Test stimulus gaps            The read queues' fill before reset is inferred from the device's
                                  owed reads. A histogram bin's saturation needs 2^32 pieces and is
                                  not reached, so the largest-owed counter's saturation stands in
                                  for it (top_owed_max_4ch). review_t1_srx_bank15 reaches review
                                  case T1 only when an SRE lands in a window of 83 tCK, so it aims
                                  up to ten requests by the entry times seen so far. In ``make
                                  test`` the second request landed there. The entry-window tests
                                  (top_entry_window_*) run channel 0 of the one-channel build with
                                  one request at a time, at postpone 8 and pull-in 0, and the
                                  window write is a single beat. They aim each request by the delay
                                  measured in a reference run and fail when an offset is not hit.
15  slang pedantic warnings       Lint runs slang at its default warnings with every warning an
                                  error. Its extra warning groups report about 350 findings that
                                  have not been reviewed.
16  Refresh proofs' environment   The refresh proofs hold for two banks, a tREFI of 64 and ready
                                  bits low for at most 3 cycles. Other timing values and bank
                                  counts are covered by simulation only, and the device's own
                                  refresh-debt check is not modelled in the proofs. The force and
                                  fallback times in every mode (fv_sched_refresh-fair) assume that
                                  every refresh offer is granted by its second offered cycle. The
                                  arbiter grants a legal forced refresh offer at once and any other
                                  legal offer in a cycle without a column or row grant
                                  (fv_cmdarb-prove). Two parts are not proved: that a PRE, PREAB or
                                  power command is legal by its second offered cycle (a forced
                                  PREAB waited 11 offered cycles at the reset timing table in
                                  top_refresh_tight), and that the scheduler leaves such a cycle.
                                  The proofs start refresh and end the init sequence together, so
                                  refresh in the init waits is checked by top_init_wait_4ch alone.
                                  The arbiter's return to the active state after a withdrawn idle
                                  entry is checked in simulation only, because the timer proof ties
                                  the withdrawal off.
17  Progress bound limits         The wait bound of section 7.2 is reasoned, not proved. Its
                                  fallback term rests on two counts: a + 1 while a bank accrues
                                  fewer than P + Q times within the bound, and 2 * a otherwise,
                                  from the spacing of fallbacks that P + Q of at least two gives
                                  (section 7.4). The scheduler checker solves B for each tracked
                                  request from its age cap and its self-refresh and power-down
                                  stays. It does not see REF_CTRL, so it takes the largest B over
                                  every refresh mode and limit in force, which is looser than the
                                  bound of a test's own setting. It takes the timing table and the
                                  exit times of a power state from the reset timing table. The 8
                                  cycles of the pick pipeline are an allowance. top_fallback_age
                                  holds reads to the per-bank B at limits of 4 and 2, in the range
                                  of the a + 1 count. top_fallback_low_limits and
                                  top_low_limits_per_bank hold reads to B at limits in force of 1
                                  and 1 (the 2 * a count), and top_fallback_low_limits checks that
                                  the first and third of any three fallback REFABs are a tREFI
                                  apart.
18  Drain held by the oldest read A watermark drain whose writes all fall in the bank of the
                                  channel's oldest read, when that read misses, can stay on for the
                                  whole drain hold of 512 cycles before its first WR, as the rules
                                  of section 7.2 allow. It is slow but bounded.
19  Simulator restarts under      Under memory pressure the simulator of ``make test`` can restart
    memory pressure               a run after an internal fault and print that the output before
                                  the restart is not to be trusted. The runs seen ended normally.
20  Refresh settings changed      Section 7.4 asks for the refresh mode and limits to be changed
    while refresh runs            only while refresh does not run. A write that lowers the pull-in
                                  floor in force while refresh runs, including a change out of
                                  per-bank mode at postpone 1 and pull-in 0, leaves a bank below
                                  the new floor until it accrues, and the ledger's floor assertion
                                  fires in simulation. The limits in force also follow a mode
                                  change one cycle late. No test makes such a change.
21  RAM collision check in reset  The collision assertion of the 1R1W RAM wrapper is not disabled
                                  during reset. Under Verilator's random start it fires at the
                                  first clock edge of top_reset_quiet_4ch, whose run in the
                                  simulator of make test passes.
=== ============================= =================================================================
