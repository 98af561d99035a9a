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
                                  environment, which fill every line once, and fv_rob-reuse_bmc,
                                  no failure in 22 steps in a steady stream that reaches the
                                  second use of every line. The properties run as concurrent
                                  assertions in every test.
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
                                  request in one phase is checked from reset for 16 steps only
                                  (fv_sched_cause-bmc), and its 8-step induction
                                  (fv_sched_cause-prove) fails after eleven earlier attempts and
                                  twelve more that added facts of the present state to the queue,
                                  open-bank and causes harnesses. In the first cycle of the last
                                  failing step the oldest request's bank group has a younger
                                  candidate, formed from drain, conflict and head state of the
                                  cycle before that no such fact fixes, and the count does not
                                  hold the causes before the step. An induction trace shows 3 such
                                  commands, so the earlier 2 and N = 562 are withdrawn. A
                                  10-step induction trace from a state now excluded had four, from
                                  a piece picked in the last cycle of a drain hold, and whether
                                  another state leads there was not settled. No bounded
                                  run of the whole scheduler reaches N, and the deepest is that of
                                  16 steps. The five fv_sched runs fail as before: base
                                  cases pass, and induction steps fail or are undecided from states
                                  not traced back to reset. Every piece, the causes per phase
                                  included, runs as a concurrent assertion in every test of make
                                  test that contains the scheduler. fv_sched_cause-bmc checks the
                                  cause property alone and took 112 s at a load average of about
                                  40, so its limit is 300 s. fv_sched-bmc_low and fv_sched-bmc_high
                                  check the whole scheduler from reset for 11 steps, at an age cap
                                  of 0 or 1 and of 2 to 4, with ready bits of 3, 2 and 1 cycles for
                                  ACT, PRE and RD or WR. They took 212 s and 221 s at a load
                                  average of 40 to 44, and the undivided run was stopped at 300 s
                                  at a load of about 55, so these two may time out on a machine
                                  loaded beyond that. No request can pass the read, write or phase
                                  bounds within 11 steps, so they check only the order of the
                                  phases, the step count and the invariants, and they do not cover
                                  N.
3   top_pde_refpb_4ch             In its fourth trial, channel 3 issued PDE in cycle 5788 while a
                                  write had reached the channel in cycle 5787, and the write's WR
                                  followed the power-down exit in cycle 5802. The idle count that
                                  lets power-down in is cleared by work at the channel's input, but
                                  an entry already offered or granted when the work arrives still
                                  goes out, so the device enters power-down for a few cycles with
                                  work queued. Section 7.4 asks for no queued work at entry, and the
                                  test checks it without a pipeline allowance. The test passed
                                  before this release. Its random stimulus now differs from the
                                  first job on (72 indices against 52), after this release's
                                  testbench and checker changes, and so reached the one-cycle
                                  window. Which change moved the stimulus, and whether the rule or
                                  the manager is to change, was not settled, and no fix was tried.
=== ============================= =================================================================

1.2 Targets and sign-off steps
------------------------------

The items below are missed targets and steps that do not pass.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
4   400 MHz after layout,         ``make synth`` builds against a clock 300 ps shorter than the
    shipped build                 specification's and reports against the 2,500 ps clock of the
                                  SDC. On the RTL that ships, both builds meet it with ideal clocks
                                  and no failing endpoint: the shipped build with 54.7 ps to spare
                                  (2,018,746 cells, 798 s) and the one-channel build with 187.4 ps
                                  (1,151,379 cells). The worst path runs from a read queue's row
                                  age into the arbiter's PREAB legality. Synthesis also estimates
                                  the layout (wires, clock tree and port buffers), and by that
                                  estimate the shipped build misses the clock by 169 ps and the
                                  one-channel build by 24 ps. The shipped build is not laid out
                                  whole (item 6), so 400 MHz after layout is not shown. Before
                                  round-robin mode was taken out of the all-bank fallback (section
                                  7.4), the shipped build missed before layout by 122.3 ps over 153
                                  endpoints, every one from the refresh manager's all-bank or
                                  offer kind register through the arbiter's grant. That change is
                                  the only RTL difference between the two runs, and those paths no
                                  longer appear among the worst. Earlier attempts on the row-age path
                                  (the second pick stage's age compares registered a cycle ahead)
                                  made the one-channel build miss by 209.8 ps and were withdrawn.
5   Engine area                   The shipped build synthesizes to about 2.0 million cells and the
                                  one-channel build to about 1.15 million. The pooling accumulators
                                  and their drain buffer hold about 112,000 bits in flops, and each
                                  channel's scheduler takes about 220,000 cells.
6   Layout of four blocks         ``make pnr`` lays out the one-channel build in 18 blocks, and 14
                                  pass on the RTL that ships: every net routed, no DRC fault, setup
                                  and hold met at WC and BC, and the routed netlist proved equal to
                                  the RTL (README, section 4). The scheduler (sched) and the
                                  channel route and meet setup and hold at both corners, but their
                                  equivalence runs end with no answer (exit 2). Their queue
                                  entries' data fields take no reset, so they are compared after
                                  one edge of the reset, each unset register powering up equal to
                                  its partner in the other design and one without a partner
                                  required never to reach an output or macro pin. The scheduler's
                                  run ended with no answer after 1,584 s, with 68 compare points
                                  resting on RTL registers that have no partner in the netlist
                                  and so not compared in full. Two other settings were tried on
                                  it. With the unset values picked after the reset, which proves
                                  less, it was undecided after 1,092 s. From two independent
                                  power-ups with no unset register ever seen, it ended after 81 s
                                  with a difference of the RTL against itself, because in the
                                  reset cycle the registers still hold their power-up values and
                                  reach the write queue's RAM address. The channel's run with the
                                  paired setting ended with no answer after 1,381 s, with 444 RTL
                                  registers without a partner and 166 compare points not compared
                                  in full. The channel was laid out on the RTL before round-robin
                                  refresh left the all-bank fallback and was not laid out again.
                                  The pooling stages now route at M5 and below, so
                                  that the pooling unit's M6 straps can pass over them, and
                                  pool_prep, pool_in and pool_out pass with that limit. The
                                  accumulator stage (pool_acc, about 479,000 cells) was set to 35%
                                  utilization and 0.50 placement density and was stopped in its
                                  timing repair after clock tree synthesis, at +4.6 ps of WC setup
                                  slack against its repair margin of 30 ps, because its layout
                                  takes about an hour on an idle machine and ran at two to two and
                                  a half times that under load. The pooling unit around its stages
                                  (pool) has no view of that stage and was not laid out. Its
                                  synthesis against the stages' earlier views meets the clock with
                                  444.7 ps to spare (synthesis step of ``make pnr
                                  PNR_BLOCKS=pool``), because the releases are now registered ahead
                                  of the input stage. It had missed by 142.9 ps, since the 875 ps
                                  input budget of the port and the input stage's own 1,500 ps from
                                  its pins to its registers exceeded the clock. This was the second
                                  attempt at the pooling unit's layout, and the miss stands.
7   Coverage not in CI            ``make coverage`` is kept out of CI because the whole list has
                                  not run through it. In the last run, on a machine loaded to 25 to
                                  85 on eight cores, 35 of 92 tests passed under Verilator and none
                                  failed. The four-channel build and four other top-level builds
                                  were not finished, so 57 tests did not run. Over the 35 tests
                                  96.9% of lines, 91.7% of branches and 25 of 28 cover points were
                                  hit, which are not suite figures (``dv/coverage/README.rst``).
                                  The cover points missed there (idle self-refresh entry with
                                  refreshes owed, reset with rows in flight on every channel,
                                  round-robin refresh) belong to four-channel tests. The list is
                                  estimated at 3.5 to 4.5 hours of CPU, more than half of it in its
                                  21 builds, so it does not fit a 45-minute CI beside ``make
                                  test``. With ``-j``, make can give every job slot to builds that
                                  wait for a build slot, so no run starts until a build ends. A
                                  testbench fault that only Verilator showed, an error exit after
                                  ``$finish``, is fixed.
8   CI time                       A clean-clone run of ``.ci/run`` on eight cores took 3,844 s with
                                  no other work beside it (README, section 3). The tests and mutant
                                  rows took 3,671 s at eight jobs, bounded by the gated performance
                                  runs (1,503 to 1,817 s each in Verilator) and top_refresh_ratio
                                  (1,589 s in the simulator of ``make test``). An earlier run with
                                  synthesis and layout beside it took 4,415 s. The performance
                                  build's inner loops over queue entries are unrolled, which halved
                                  the CPU time of a gated run (1,162 s against 2,210 s, 189 cycles
                                  per CPU second), and the tests start in the order of an earlier
                                  run's times. The requirements' half hour and the 45 minutes aimed
                                  at with coverage in CI are not met after several attempts, and
                                  coverage is not in CI (item 7). The longest runs are single
                                  simulations of 200,000 cycles or more, so more cores do not
                                  shorten them.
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
                                  reach 68.2% to 71.1% of peak, with 1.4 to 1.9 read-write
                                  turnarounds per watermark drain (``make test``,
                                  perf_ratio_updates). All-bank and round-robin refresh reach 63.4%
                                  to 66.4% and 66.5% to 69.6% over 40,000 cycles (perf_updates_*).
                                  No target covers this traffic.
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
                                  every refresh offer is granted by its second offered cycle. The
                                  arbiter grants a legal forced refresh offer at once and any other
                                  legal offer in a cycle without a column or row grant
                                  (fv_cmdarb-prove). Two parts are not proved: that a PRE, PREAB or
                                  power command is legal by its second offered cycle (a forced
                                  PREAB waited 11 offered cycles at the reset timing table in
                                  top_refresh_tight), and that the scheduler leaves such a cycle.
                                  The proofs start refresh and end the init sequence together, so
                                  refresh in the init waits is checked by top_init_wait_4ch alone.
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
