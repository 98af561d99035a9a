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
2   fv_sched-prove_read,          The scheduler's age-cap bound at two banks and four-entry queues is
    fv_sched-prove_write,         proved in pieces, not as a whole. Each piece is proved by k-induction
    fv_sched-prove_hold,          on the module that owns it: the pick stage's offers, the queues'
    fv_sched-prove_offer,         entries, order and candidates, the age order, the bank state, the
    fv_sched-prove_grants         drain, drain hold and bank holds, the command timers and the refresh
                                  holds (make formal, fv_sched_*). They compose into N = 562 cycles past
                                  the cap without refresh, but three links have no proof: the number of
                                  other requests' commands that delay the oldest request's ready bit in
                                  one phase, the arbiter's row grant by the next cycle, and that a piece
                                  in progress keeps its bank open. No bounded run of the whole
                                  scheduler reaches N. The deepest, on the whole-scheduler harness,
                                  passed 10 steps in 131 s.
                                  The five whole-scheduler runs listed here fail as before: their base
                                  cases pass, and their induction steps fail or are undecided from
                                  states not traced back to reset. Every piece runs as a concurrent
                                  assertion in make test.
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
=== ============================= =================================================================

1.2 Targets and sign-off steps
------------------------------

The items below are missed targets and steps that do not pass.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
4   400 MHz not met before        ``make synth`` builds against a clock 300 ps shorter than the
    layout                        specification's and reports against the 2,500 ps clock of the
                                  SDC. The one-channel build misses by 38.4 ps over 9 endpoints,
                                  all in the channel. The worst runs from the refresh manager's
                                  command kind register through a 92-load net into the refresh
                                  ledger's owed counts (-38.4 ps). The others run from a read
                                  queue's bank register, whose 38 loads take about 250 ps, into
                                  the arbiter's all-bank and self-refresh legality (-35.1 ps). No
                                  endpoint of the host, address map, reorder buffer, pooling or
                                  latency units fails, and the nearest is in the fetcher
                                  (+240.1 ps). The shipped build was last run before the refresh
                                  target copies, the scheduler changes and the latency change, and
                                  missed by 203.7 ps over 278 endpoints that all started at
                                  channel 0's refresh target register. It has not been run on
                                  the current RTL. The read capture path that failed the
                                  one-channel build by 170.4 ps (tag register, then the latency
                                  unit's line-index decode) is closed. The latency unit keeps each
                                  line index as two registered one-hot halves and clears a
                                  returned line's flag without reading it first. The channel
                                  events are registered ahead of the event counters, which took
                                  the counters off the command grant path.
5   Engine area                   The shipped build synthesizes to about 1.9 million cells and the
                                  one-channel build to about 1.12 million. The pooling
                                  accumulators and their drain buffer hold about 112,000 bits in
                                  flops, and each channel's scheduler takes about 220,000 cells.
6   Layout not on the shipped     ``make pnr`` lays out the one-channel build in 18 blocks. On the
    RTL, pooling unit not run     current RTL five blocks pass (pool_prep, pool_out, pool_in, sched
                                  and cmdarb: every net routed, no DRC fault, setup and hold met at
                                  WC and BC, routed netlist proved equal to the RTL). The refresh
                                  block passed on the RTL before the last refresh manager change
                                  (power requests held off in the init waits) and was not rerun. The accumulator stage (pool_acc, 316,645 cells after
                                  synthesis) placed and passed clock tree synthesis and global
                                  routing, and was stopped in detailed routing with 13,530 router
                                  violations after the second of up to 30 iterations, falling from
                                  83,013. Its layout resumes at that stage. The pooling unit
                                  (pool) is now laid out around its four stages as hard blocks,
                                  because laid out flat (about 470,000 cells) it ran out of memory
                                  in global placement. It needs the accumulator's abstract views
                                  and has not run. The stages route signals up to M7, which their
                                  LEF views block over each stage, so whether the parent's M6
                                  power straps reach the stages' M5 power pins is not yet known.
                                  The other blocks were laid out in earlier runs, of which 13
                                  passed, before the scheduler's write-drain changes and the
                                  refresh manager's last self-refresh entry change. The channel
                                  block, which holds the scheduler, refresh manager and arbiter,
                                  has not been laid out on the RTL that ships. The top level has
                                  no logic of its own at one channel (one AND gate of the init
                                  flags), so it has no block.
7   Coverage not in CI            ``make coverage`` is kept out of CI because the whole coverage list
                                  has never run through it. The top-level builds now take each test
                                  in a process of its own and short loop unrolling
                                  (``dv/coverage/README.rst``). Under Verilator top_race_old_4ch,
                                  top_reset, top_reset_4ch, top_reset_all_4ch_b8 and
                                  top_sr_idle_owed_4ch pass and hit the reset, self-refresh and
                                  racing-update cover points. Over those five tests 96.0% of lines
                                  and 90.9% of branches were hit, which are not suite figures. The
                                  last figures over a larger part of the list are from 37 tests at
                                  older settings (97.0% of lines, 91.8% of branches).
8   CI time                       The last complete clean-clone run took 4,083 s, bounded by the
                                  four-channel performance runs in the simulator of ``make test``.
                                  A later clean-clone run took 106 s for lint, 8 s for elab and
                                  1,153 s for mutants, where two rows (m01, m06) reached the
                                  600 s limit of a row before their tests ended, although both
                                  tests had already reported errors. The proofs passed beside the
                                  tests. Its performance runs reached 3 to 4 GB each, and one was
                                  killed for lack of memory while further simulations ran on the
                                  machine, so that run did not finish. Mutant runs now end at
                                  their first error with 900 s for a row, and CI runs at most six
                                  tests at once. The run with these settings has not been timed.
                                  The performance runs can move to Verilator
                                  (``PERF_VERILATOR=1``), but perf_reads_per_bank had not finished
                                  there after 18 minutes of CPU with its C++ at -O0, so they stay
                                  in the simulator. The 45-minute figure with coverage included
                                  is not met, and the run is past the half hour that the
                                  requirements aim at.
=== ============================= =================================================================

1.3 Limits and weaknesses
-------------------------

The items below are limits of the design or of its verification.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
9   Power states need room in     Self-refresh and power-down are not entered when the postpone
    the ledger                    and pull-in limits add up to less than two, because no bank can
                                  reach the postpone limit minus two. In per-bank modes a
                                  self-refresh request also needs three, because a bank that is
                                  behind its staggered accrual counts one more at entry.
10  Utilization with row updates  With 30% row-update writes and per-bank refresh the four channels
                                  reach 70.9% to 72.0% of peak, with 1.4 to 1.7 read-write
                                  turnarounds per watermark drain (``make test``,
                                  perf_ratio_updates). All-bank and round-robin refresh reach 64.8%
                                  to 65.6% and 68.6% to 69.7%. No target covers this traffic.
11  Pooling capacity not          Two rows per cycle at D up to 128 and 0.5 at D = 512 are the
    observable at the port        pool's capacity. Four release lanes carry only 1.33 and 0.44
                                  rows per cycle of such rows, so pool_rate checks the port limit
                                  at those sizes.
12  Fetcher rate on tiny bags     The token generator starts at most one bag per cycle, so bags of
                                  zero or one index run at one token per cycle.
13  One piece per channel per     The address map enqueues one piece per channel per cycle, so the
    cycle                         one-channel build splits about 1.1 rows per cycle.
14  Murphi pick model cut down    The pick model forces bank 0 only and sends writes to row 1 of
                                  bank 0 only, to stay within five minutes. It therefore never
                                  holds writes to two rows of one bank, and a drain that closes a
                                  row between its own writes is not model-checked. It found no
                                  error in 341,772 states in 52 s on a loaded machine, and every
                                  counterexample switch still gives its counterexample (``make
                                  model``).
15  Test stimulus gaps            The read queues' fill before reset is inferred from the device's
                                  owed reads. A histogram bin's saturation needs 2^32 pieces and is
                                  not reached, so the largest-owed counter's saturation stands in
                                  for it (top_owed_max_4ch). review_t1_srx_bank15 reaches review
                                  case T1 only when an SRE lands in a window of 83 tCK, so it
                                  aims up to ten requests by the entry times seen so far. In
                                  ``make test`` the second request landed there.
16  slang pedantic warnings       Lint runs slang at its default warnings with every warning an
                                  error. Its extra warning groups report about 350 findings that
                                  have not been reviewed.
17  Refresh proofs' environment   The refresh proofs hold for two banks, a tREFI of 64 and ready
                                  bits low for at most 3 cycles. Other timing values and bank
                                  counts are covered by simulation only, and the device's own
                                  refresh-debt check is not modelled in the proofs. The force and
                                  fallback times in every mode (fv_sched_refresh-fair) assume that
                                  every refresh offer is granted by its second offered cycle, which
                                  the arbiter does only while the scheduler leaves it a slot. That
                                  is not proved. The proofs start refresh and end the init
                                  sequence together, so refresh in the init waits is checked by
                                  top_init_wait_4ch alone.
18  Progress bound limits         The wait bound of section 7.2 counts the fallback REFABs of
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
19  Per-bank settings below the   With a postpone limit plus pull-in limit at or below
    supported range               floor(B / (tREFI / 2)) + 1 of section 7.2 (five with the reset
                                  timing table), per-bank fallbacks can follow each other with no
                                  room for an activate. With postpone 1, pull-in 0 and a fallback
                                  threshold of 0, every accrual forces its bank while each REFAB
                                  holds the channel for 140 cycles, so no ACT issues (design review
                                  case U4). Section 7.4 states the supported range, and the engine
                                  does not refuse other settings. No test runs below the range.
20  Power-state term of the wait  Section 7.2 adds the self-refresh and power-down exit terms
    bound                         outside the expression for B, but the ledger keeps accruing in
                                  those counted cycles, so n and f can each rise by one. With two
                                  self-refresh stays in per-bank mode the stated bound is 7,947
                                  cycles where the terms solved together give 8,173 (design review
                                  case U5). The scheduler checker applies the stated, smaller
                                  figure, and no test has exceeded it.
21  Drain held by the oldest read A watermark drain whose writes all fall in the bank of the
                                  channel's oldest read, when that read misses, can stay on for
                                  the whole drain hold of 512 cycles before its first WR, as the
                                  rules of section 7.2 allow. It is slow but bounded.
22  Simulator restarts under      Under memory pressure the simulator of ``make test`` can restart
    memory pressure               a run after an internal fault and print that the output before
                                  the restart is not to be trusted. The runs seen ended normally.
=== ============================= =================================================================
