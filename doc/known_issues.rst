=======================
Evora-NMP Known Issues
=======================

Release 1.0 with inline ECC has the open items below, each with its reason.

1. Failing tests and proofs
===========================

The proofs below fail and are kept. They stand in the known-failures list
(``dv/known_failures.txt``), so ``make test`` and ``make formal`` run them and
report them apart from new failures.

=== ============================= ========================================================================
No. Test or proof                 Reason
=== ============================= ========================================================================
1   fv_rob-prove                  The induction step is undecided at its 300 s limit.
                                  No failure in 22 steps of a steady stream (make formal, fv_rob-reuse_bmc).
2   fv_sched-prove_read,          Each induction step fails or is undecided from states not traced back
    fv_sched-prove_write,         to reset.
    fv_sched-prove_hold,          No failure in 11 steps from reset, short of N (make formal,
    fv_sched-prove_offer,         fv_sched-bmc_low, fv_sched-bmc_high).
    fv_sched-prove_grants
3   fv_sched_cause-prove          The bound of 3 delaying commands per phase has no induction proof, so
                                  the age-cap bound composed from the proved pieces (N = 714) is open. A
                                  pick-stage budget that makes the bound provable cut perf_ratio_updates
                                  to 91.6% to 93.9% against 95% and is not in the design.
                                  No failure in 16 steps from reset (make formal, fv_sched_cause-bmc),
                                  or in 46 steps through the end of a drain hold (make
                                  formal-fv_sched_cause-hold).
=== ============================= ========================================================================

2. Targets and sign-off steps
=============================

The targets and sign-off steps below are missed, not yet run, or met with
little margin.

=== ============================= ========================================================================
No. Item                          Reason
=== ============================= ========================================================================
4   400 MHz in synthesis margin   The shipped build meets the clock in synthesis with little margin, on
                                  paths into the reorder buffer's lane memory and, at one channel, into
                                  the accumulator slices' multiple registers.
                                  20.7 ps shipped and 17.7 ps at one channel (make synth).
5   Layout estimate               Synthesis's estimate of wires, clock tree and port buffers misses the
                                  clock in both builds, though every block meets it after layout.
                                  By 159 ps shipped and 13 ps at one channel (make synth).
6   Engine area                   The pooling accumulators and drain buffer hold about 112,000 bits in
                                  flops, each channel's scheduler takes about 220,000 cells, and the
                                  check stage about 180,000.
                                  The builds have 2.20 M and 1.33 M cells (make synth).
7   CI time                       The clean-clone run misses the specification's half hour and the 180
                                  CPU minutes aimed at: 1,911 s wall and 13,305 s CPU (222 minutes) on
                                  eight idle cores (.ci/run). The gated performance runs take about
                                  600 to 700 s of CPU each. The run on two cores was not measured.
=== ============================= ========================================================================

3. Limits and weaknesses
========================

The items below are limits of the design or of its verification. Sections
named are those of the Evora-NMP Interface Specification.

=== ============================= ========================================================================
No. Item                          Reason
=== ============================= ========================================================================
8   Power states need room in the No power state is entered when the limits in force add up to less than
    ledger                        two, and in per-bank modes a self-refresh request needs three.
9   Utilization with row updates  No target covers this traffic.
                                  Each channel reaches 68.0% to 71.6% of peak with per-bank refresh
                                  (make test, perf_ratio_updates).
10  Pooling capacity not          Four release lanes carry fewer rows than the pool's 2 per cycle at
    observable at the port        D = 128 and 0.5 at D = 512, so pool_rate checks the port limit there.
                                  The port carries 1.33 and 0.44 rows per cycle (make test, pool_rate).
11  Fetcher rate on tiny bags     The token generator starts at most one bag per cycle, so bags of zero
                                  or one index run at one token per cycle.
12  One piece per channel per     The address map enqueues one piece per channel per cycle, so the
    cycle                         one-channel build splits about 1.1 rows per cycle.
13  Murphi pick model cut down    It forces bank 0 only and writes row 1 of bank 0 only, to stay within
                                  five minutes, so a drain that closes a row between its writes is not
                                  model-checked.
                                  The model found no error in 341,772 states (make model).
14  Read queue fill before reset  The tests infer the read queues' fill from the device's owed reads.
15  Histogram bin saturation      A bin saturates only after 2^32 pieces, so the saturation of the
                                  largest-owed counter stands in for it (top_owed_max_4ch).
16  Review case T1 by timing      review_t1_srx_bank15 reaches the case only when an SRE lands in a
                                  window of 83 tCK, so it aims up to ten requests at it.
17  Entry-window tests narrow     top_entry_window_* send one request at a time on one channel at
                                  postpone 8 and pull-in 0, and fail when a measured offset is not hit.
18  slang pedantic warnings       Lint runs slang's default warnings only, and its extra groups report
                                  about 350 findings not yet reviewed.
19  Refresh proof sizes           The refresh proofs hold for two banks, a tREFI of 64 and ready bits low
                                  for at most 3 cycles, and simulation alone covers other values.
20  Device refresh check          The device's own refresh-debt check is not modelled in the proofs.
21  Refresh grant assumption      The force and fallback times assume every refresh offer is granted by
                                  its second offered cycle, which is not proved for PRE, PREAB and power
                                  commands.
                                  A forced PREAB waited 11 offered cycles (make test, top_refresh_tight).
22  Refresh in the init waits     The proofs end the init sequence as refresh starts, so only
                                  top_init_wait_4ch checks it.
23  Withdrawn idle entry          The timer proof ties the withdrawal off, so the arbiter's return to the
                                  active state is checked in simulation only.
24  Wait bound reasoned           The bound of section 7.2 is reasoned, not proved, and is checked in
                                  simulation only.
25  Scheduler checker bound loose The checker does not see REF_CTRL, so it takes the largest bound over
                                  every refresh mode and limit.
26  Drain held by the oldest read A drain whose writes all fall in the bank of a missing oldest read can
                                  hold for 512 cycles before its first WR, as section 7.2 allows.
27  Simulator restarts under      The simulator of make test can restart a run after an internal fault,
    memory pressure               though every run seen ended normally.
28  Refresh settings changed      Lowering the pull-in floor while refresh runs fires the ledger's floor
    while refresh runs            assertion. Section 7.4 excludes such a change, and no test makes one.
29  Scheduler bounded runs near   fv_sched-bmc_low and fv_sched-bmc_high took 212 s and 221 s of their
    their limit                   300 s at a load of 40 to 44, so a busier machine can time them out.
30  Assertions in no build        The three assertions of the RAM-backed FIFO variant and the one of the
                                  single-port RAM wrapper run in no test, because no build holds them.
31  Gated runs without coverage   The four gated performance runs use a Verilator build without
                                  coverage, so their lines are not counted (make coverage-report).
32  Sequence operator check       No property uses or, within or [->N], which Verilator accepts but does
                                  not check. This was found by a text search that CI does not repeat.
33  Mutant base runs              A mutant row runs in the simulator of make test, while its test's run
                                  on the unchanged RTL is in Verilator, so the two runs differ in
                                  simulator as well as in the fault.
34  Short bags in pooling         The accumulator slices register their inputs, which lengthens the
                                  pooling unit's drain and bag credit loops, so bags of one or two rows
                                  pool more slowly than long bags. No test gates the rate of short bags.
35  Two self-refresh stays        Design review case U5 is checked by the scheduler checker in every
                                  test, but no test is known to put two self-refresh stays in one wait.
36  Check-stage buffer in flops   The check stage keeps 64 release lanes in about 19,000 flops, because
                                  its registered input ready reserves two entries for every lane in
                                  flight. A tighter room count was not tried.
37  Mutant draw on the ECC lines  Rows m37 and m38 are equivalent faults and are waived, since the draw
                                  does not filter them, and the package's ECC functions belong to no
                                  unit, so no draw picks them.
38  ECC counters after host abort The model does not count rows drained after a host abort, so the ECC
                                  counters are compared only in tests without one.
39  Corrected word in a bad row   Section 5.5 counts a corrected word of an uncorrectable row, but no
                                  top-level test holds such a row.
40  ECC reset test from the ports top_ecc_reset resets a few cycles after a read return, with vectors
                                  already written, and does not observe rows inside the check stage.
41  Pooling row-length assertion  evn_pool_in checks at most MAX_REC_BURSTS (10) lines per row, though
                                  pooling sees plain records of at most 9. The pooling RTL was left as
                                  laid out.
42  Completion record spacing     The merge of the check stage's summary takes a registered step, so
                                  back-to-back completion records leave three cycles apart, not two.
43  Reorder-buffer rate margin    rob_4ch_32k gated at 3.92 lines per cycle measured 3.917 to 4.000
                                  across random streams, and its fixed seed gives 3.978.
44  Ten-line rows in the proof    fv_rob holds 8 lines, fewer than a ten-line ECC row, so such rows are
                                  checked in simulation only.
45  Fence test window             top_fence_order_2ch_b8 checks the bursts answered before the fenced
                                  job's descriptor read, so bursts pushed between that read and the
                                  dispatch are held by the fence but not checked by the test.
46  Fence in the order model      The Murphi order model still holds a fence on a count of issued
                                  writes, which is safe for ordering but weaker than section 8.2, so
                                  the retired count is checked in simulation only.
47  Register test scope           top_reg_fields checks every RW register of section 4.1 but not the W1C
                                  and RO registers, unmapped offsets, WSTRB or REF_LIMITS.
48  Queue registers out of range  The engine does not check RING_SIZE, CQ_SIZE, RING_TAIL or CQ_HEAD
                                  against their ranges, and section 4.1 does not define the outcome of
                                  a value outside them.
49  Reserved register values      REF_CTRL mode 3 runs as per-bank mode without the pull-in raise of
                                  section 7.4, INIT_LEN above 32 runs 32 entries, and init command
                                  codes 0xE and 0xF reach the init sequence as written. None is
                                  refused at the write, and no test runs them.
50  Host unit layout margin       The host unit meets WC setup with 0.6 ps after routing, so a small
                                  change in the frontend or fetcher can make it miss (make pnr
                                  PNR_BLOCKS=host).
51  Synthesis kept after a        A change to a block's parameters or hard blocks in the Makefile does not
    Makefile change               redo its synthesis in a build folder that already holds it, so such a
                                  change needs make clean. A clean checkout is not affected.
=== ============================= ========================================================================
