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
                                  induction step is undecided at 300 s. The bounded results are
                                  fv_rob-bmc, no failure in 10 steps in the free environment, which
                                  fill every line once, and fv_rob-reuse_bmc, no failure in 22
                                  steps in a steady stream that reaches the second use of every
                                  line. The properties run as concurrent assertions in every test.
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
                                  request in one phase is checked from reset for 11 steps only
                                  (fv_sched_cause-bmc), and its 8-step induction
                                  (fv_sched_cause-prove) fails from candidate registers that no
                                  earlier step constrains, after eleven attempts with invariants
                                  added from each counterexample. An induction trace shows 3 such
                                  commands, so the earlier 2 and N = 562 are withdrawn. No bounded
                                  run of the whole scheduler reaches N, and the deepest passed 12
                                  steps in 5 minutes. The five fv_sched runs fail as before: base
                                  cases pass, and induction steps fail or are undecided from states
                                  not traced back to reset. Every piece runs as a concurrent
                                  assertion in make test, the causes per phase only in
                                  top_fallback_age_cause (item 4).
3   review_t5_rr_behind           Design review case T5 with the order at the next bank to accrue.
                                  Round-robin mode, postpone 3, pull-in 0, power-down entered after
                                  the REFPB of bank 11 and self-refresh requested just after bank 8
                                  accrues in the next interval. The entry pays banks 12 to 15, and
                                  at the exit refresh banks 0 to 11 owe one each while the order
                                  stands at bank 12, the next bank to accrue. The rule of section
                                  7.4 stops the order there, so the first of the owing banks gets
                                  its REFPB 672 tCK after the exit refresh (at most 416 expected
                                  for refreshes one tpbR2pbR apart) and the last 1,464 tCK after
                                  it, and 20 of 24 later accruals have no REFPB within 64 tCK, the
                                  phase lag of case T5 in every interval. No bank owed the device
                                  more than one. The section's stated aim that each bank is again
                                  refreshed as soon as its refresh accrues does not follow from its
                                  rule here. review_t5_rr_catch_up, where the order stands at a
                                  paid bank ahead of the next bank to accrue, passes.
4   top_fallback_age_cause        The causes-per-phase checker of the age-cap proof
                                  (fv_sched_cause_sva), bound into top_fallback_age in the
                                  simulator with a loose bound of 64 commands of other requests in
                                  one phase of the oldest request past the cap, fired near cycle
                                  84,350 of that run, in a stretch between refresh commands, blocks
                                  and forces, which restart its count. The same run without the
                                  checker passes, and every read there met the wait bound of
                                  section 7.2 with the fallback term (longest wait 517 cycles).
                                  Whether the checker, whose proof holds for the small timing table
                                  without refresh, or the scheduler is at fault has not been found,
                                  so the checker is bound only in this test (define
                                  EVN_CAUSE_CHECK).
=== ============================= =================================================================

1.2 Targets and sign-off steps
------------------------------

The items below are missed targets and steps that do not pass.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
5   400 MHz not met before        ``make synth`` builds against a clock 300 ps shorter than the
    layout                        specification's and reports against the 2,500 ps clock of the
                                  SDC. On the RTL before the changes below, the one-channel build
                                  met it with 69.0 ps to spare and the shipped build missed by 12.7
                                  ps over 65 endpoints. 64 of them ran from the reset input, which
                                  the SDC budgets at 875 ps, through nets of up to 66 loads that
                                  synthesis leaves unbuffered, into the read dependency flags of
                                  one write queue entry of channel 2. The other ran from a write
                                  queue's row age into the arbiter's self-refresh legality (-10.6
                                  ps). The scheduler queues' entry fields (dependency flags, bank,
                                  row, column, tag, burst count and age), which only a valid
                                  entry's readers see, no longer take the reset, so some 16,600
                                  flops per channel leave the reset net, and the second pick stage
                                  registers every pairwise compare of its candidates' ages a cycle
                                  ahead. On this RTL the one-channel build misses by 209.8 ps over
                                  634 endpoints (``make synth``, one_channel build, 1,146,547
                                  cells). Every one of them starts at the refresh manager's offer
                                  kind register, and the worst runs 56 cells deep through the
                                  arbiter's grant into its self-refresh legality. Others end in the
                                  refresh ledger, the read capture's in-flight memory and the
                                  scheduler. The cause has not been found. The RTL of that cone is
                                  no deeper than before, so the next step is a synthesis of the
                                  channel on the earlier RTL, to tell whether the changes moved
                                  synthesis onto this path. The shipped build has not been
                                  synthesized on this RTL.
6   Engine area                   The shipped build synthesizes to about 2.0 million cells and the
                                  one-channel build to about 1.14 million. The pooling accumulators
                                  and their drain buffer hold about 112,000 bits in flops, and each
                                  channel's scheduler takes about 220,000 cells.
7   Layout of the pooling unit    ``make pnr`` lays out the one-channel build in 18 blocks. Sixteen
    not finished                  pass on the RTL that ships: every net routed, no DRC fault, setup
                                  and hold met at WC and BC, and the routed netlist proved equal to
                                  the RTL. The pooling stages now route at M5 and below, because
                                  with routing up to M7 their abstract views blocked M6 over each
                                  stage and the parent's straps could not reach the stages' M5
                                  power pins, and the parent's power grid stopped. The input,
                                  preparation and output stages pass with that limit. The channel
                                  block, whose synthesis misses by 92.2 ps before layout with ideal
                                  clocks and unbuffered nets, meets both corners after layout. The
                                  accumulator stage (pool_acc, 479,336 cells) is placed at 35%
                                  utilization and 0.50 density, because its layout up to M7 put
                                  over a quarter of its routing demand on M6 and M7. Its run was
                                  stopped unfinished in the timing repair after clock tree
                                  synthesis, 68 minutes in, on a machine loaded to 40 to 67. Its
                                  placement reached 38.9% utilization with a routing estimate of
                                  1.11 of capacity in the worst 1% of the die (1.09 in its layout
                                  up to M7), and the repair stood at 4.6 ps of WC setup slack
                                  against its margin of 30 ps. Without that stage's views the
                                  pooling unit around its stages (pool, 3,872 cells of its own
                                  logic before this change) was neither synthesized nor laid out.
                                  Its 16 release paths, which missed by up to 142.9 ps in its
                                  synthesis with ideal clocks, are now registered ahead of the
                                  input stage, and its synthesis against the stages' earlier
                                  abstract views meets the clock with 444.7 ps to spare (synthesis
                                  step of ``make pnr PNR_BLOCKS=pool``). The
                                  accumulator's earlier layout up to M7 passed with 23.1 ps of WC
                                  setup slack in 3,354 s. The top level has no logic of its own at
                                  one channel (one AND gate of the init flags), so it has no block.
8   Coverage not in CI            ``make coverage`` is kept out of CI because the whole coverage
                                  list has not finished through it. In the last run, on a machine
                                  loaded to 35 to 48 on eight cores, 24 of 91 tests passed and the
                                  others were stopped or not run. Over those 24 tests 93.5% of
                                  lines and 86.2% of branches were hit, and 13 of 28 cover points,
                                  which are not suite figures (``dv/coverage/README.rst``). The
                                  coverage builds now compile at -O1. top_sr_idle_owed_4ch had not
                                  ended after 23 minutes of CPU under Verilator, where it once
                                  passed in 399 s, and needs a run of its own. One scheduler
                                  testbench fault that only Verilator showed (bit writes to a bank
                                  mask) is fixed.
9   CI time                       The last complete clean-clone run of the earlier settings passed
                                  in 7,130 s, just inside the 7,200 s limit, bounded by the
                                  four-channel performance runs in the simulator of ``make test``
                                  (about 2,480 s each). The performance runs now run in one
                                  Verilator build at -O1, made before the tests beside lint (142 s
                                  in a clean-clone run), at 117 cycles per CPU second against 31 in
                                  the simulator with its two-state random start, and in 0.9 GB
                                  against 4 GB (perf_reads_per_bank, 1,884 s of CPU). The all-bank
                                  and round-robin runs, which feed only information figures,
                                  measure 40,000 cycles. Mutant rows are jobs of ``make test`` and
                                  reuse its runs on the unchanged RTL. A forced rule for each
                                  build's defines had kept a parallel make from starting the
                                  performance runs until most other tests had started, and the
                                  defines are now written while the makefiles are read. The whole
                                  run with these settings is estimated at 70 to 80 minutes on eight
                                  idle cores with coverage and has not been timed to its end, so
                                  the 45-minute aim with coverage included and the half hour of the
                                  requirements are not met. The performance runs are started first,
                                  so the other tests of the simulator share only the remaining job
                                  slots while they run.
=== ============================= =================================================================

1.3 Limits and weaknesses
-------------------------

The items below are limits of the design or of its verification.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
10  Power states need room in     Self-refresh and power-down are not entered when the postpone
    the ledger                    and pull-in limits add up to less than two, because no bank can
                                  reach the postpone limit minus two. In per-bank modes a
                                  self-refresh request also needs three, because a bank that is
                                  behind its staggered accrual counts one more at entry.
11  Utilization with row updates  With 30% row-update writes and per-bank refresh the four channels
                                  reach 70.9% to 72.0% of peak, with 1.4 to 1.7 read-write
                                  turnarounds per watermark drain (``make test``,
                                  perf_ratio_updates). All-bank and round-robin refresh reach 62.3%
                                  to 66.8% and 64.8% to 69.0% over 40,000 cycles (perf_updates_*).
                                  No target covers this traffic.
12  Pooling capacity not          Two rows per cycle at D up to 128 and 0.5 at D = 512 are the
    observable at the port        pool's capacity. Four release lanes carry only 1.33 and 0.44
                                  rows per cycle of such rows, so pool_rate checks the port limit
                                  at those sizes.
13  Fetcher rate on tiny bags     The token generator starts at most one bag per cycle, so bags of
                                  zero or one index run at one token per cycle.
14  One piece per channel per     The address map enqueues one piece per channel per cycle, so the
    cycle                         one-channel build splits about 1.1 rows per cycle.
15  Murphi pick model cut down    The pick model forces bank 0 only and sends writes to row 1 of
                                  bank 0 only, to stay within five minutes. It therefore never
                                  holds writes to two rows of one bank, and a drain that closes a
                                  row between its own writes is not model-checked. It found no
                                  error in 341,772 states in 52 s on a loaded machine, and every
                                  counterexample switch still gives its counterexample (``make
                                  model``).
16  Test stimulus gaps            The read queues' fill before reset is inferred from the device's
                                  owed reads. A histogram bin's saturation needs 2^32 pieces and is
                                  not reached, so the largest-owed counter's saturation stands in
                                  for it (top_owed_max_4ch). review_t1_srx_bank15 reaches review
                                  case T1 only when an SRE lands in a window of 83 tCK, so it
                                  aims up to ten requests by the entry times seen so far. In
                                  ``make test`` the second request landed there.
17  slang pedantic warnings       Lint runs slang at its default warnings with every warning an
                                  error. Its extra warning groups report about 350 findings that
                                  have not been reviewed.
18  Refresh proofs' environment   The refresh proofs hold for two banks, a tREFI of 64 and ready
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
19  Progress bound limits         The wait bound of section 7.2 counts the fallback REFABs of
                                  per-bank mode apart, by an argument that holds while a bank
                                  accrues fewer than P + Q times within the bound. The reset
                                  settings meet it, and the term is reasoned, not proved. The
                                  scheduler checker applies the all-bank figure for the reset
                                  settings to every test, which is looser than the per-bank and
                                  round-robin bounds and stricter than the bound for a longer age
                                  cap. It also takes the exit times of a power state from the reset
                                  timing table. The 8 cycles of the pick pipeline are an allowance.
                                  top_fallback_age holds every read to the per-bank B with its
                                  fallback term at its limits of 4 and 2, and checks that B lies in
                                  the range where that term holds. In an earlier run against a
                                  bound with every refresh costed as a REFAB, 25 reads were past the
                                  age cap across one of 24 fallbacks and the longest wait of any
                                  read was 528 cycles.
20  Per-bank settings below the   With a postpone limit plus pull-in limit at or below
    supported range               floor(B / (tREFI / 2)) + 1 of section 7.2 (five with the reset
                                  timing table), per-bank fallbacks can follow each other with no
                                  room for an activate. With postpone 1, pull-in 0 and a fallback
                                  threshold of 0, every accrual forces its bank while each REFAB
                                  holds the channel for 140 cycles, so no ACT issues (design review
                                  case U4). Section 7.4 states the supported range, and the engine
                                  does not refuse other settings. No test runs below the range.
21  Power-state term of the wait  Section 7.2 adds the self-refresh and power-down exit terms
    bound                         outside the expression for B, but the ledger keeps accruing in
                                  those counted cycles, so n and f can each rise by one. With two
                                  self-refresh stays in per-bank mode the stated bound is 7,947
                                  cycles where the terms solved together give 8,173 (design review
                                  case U5). The scheduler checker applies the stated, smaller
                                  figure, and no test has exceeded it.
22  Drain held by the oldest read A watermark drain whose writes all fall in the bank of the
                                  channel's oldest read, when that read misses, can stay on for
                                  the whole drain hold of 512 cycles before its first WR, as the
                                  rules of section 7.2 allow. It is slow but bounded.
23  Simulator restarts under      Under memory pressure the simulator of ``make test`` can restart
    memory pressure               a run after an internal fault and print that the output before
                                  the restart is not to be trusted. The runs seen ended normally.
=== ============================= =================================================================
