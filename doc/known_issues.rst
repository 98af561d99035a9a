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
1   top_sr_short_4ch              With 800-cycle requests and 800-cycle gaps in per-bank mode, some
                                  requests end with no SRE. Each exit adds one owed refresh to
                                  every bank, and 16 REFPB at tpbR2pbR do not fit in the gap, so
                                  banks climb above the postpone limit minus two and must be paid
                                  before the next entry. No bank missed its deadline. The test's
                                  rule that every request holds an SRE is stricter than the
                                  specification, which sets no bound on entry time.
2   fv_rob-prove,                 In-order, lossless release through an 8-slot reorder buffer is
    fv_rob-track_prove,           not proved after two attempts. The induction run and a
    fv_rob-cover                  tracked-token run under property-directed reachability are
                                  undecided at their 300 s limits, and the cover of a released
                                  reused line is not reached within 14 steps. The bounded run
                                  (fv_rob-bmc) finds no failure in 10 steps, which covers every
                                  line filled once but no reuse. Each step past 8 costs about ten
                                  times the one before, in the unit's control logic. The same
                                  properties hold as concurrent assertions in every test.
3   fv_sched-prove_read,          The scheduler's age-cap bound (N = 482 cycles at two banks and
    fv_sched-prove_write,         four-entry queues, derived per request ahead from phase bounds
    fv_sched-prove_hold           that are estimated, not proved) is not proved. The read run was
                                  undecided at 300 s on a loaded machine and fails its induction
                                  step when it finishes, and the write and hold runs fail their
                                  induction step from states that meet the invariants but may not
                                  be reachable. The base cases pass to depth 10 and 6. The same
                                  properties run as concurrent assertions in ``make test``, with
                                  bounds of 4,096 cycles past the cap and 1,024 per phase, and
                                  hold in every test but top_hist_wrap_4ch (item 4). This was the
                                  second attempt at these proofs.
4   top_hist_wrap_4ch             The scheduler checker's queue invariant ``a_conflict`` (the
                                  queue's row-conflict bits against the bank state) fires on
                                  channel 0 after a self-refresh request with 24 pieces in
                                  flight. The invariant was added for the scheduler proofs, and
                                  the test's own result checks pass. Whether the invariant or the
                                  design is wrong was not found.
=== ============================= =================================================================

1.2 Targets and sign-off steps
------------------------------

The items below are missed targets and steps that do not pass.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
5   400 MHz not met before        ``make synth`` misses the 2,500 ps clock at the slow corner with
    layout                        ideal clocks after three rounds of RTL fixes. The one-channel
                                  build has a worst slack of -225.6 ps over 657 endpoints and the
                                  shipped build -279.4 ps over 1,728. The worst paths run from the
                                  reorder buffer's lane queue to its RAM macros' inputs, through
                                  the arbiter's all-bank legality from the refresh manager's
                                  state, and in the refresh ledger. Laid out unit by unit, every
                                  block but the channel meets timing (item 7).
6   Engine area                   The shipped build synthesizes to about 1.87 million cells and
                                  the one-channel build to about 1.11 million. The pooling
                                  accumulators and their drain buffer hold about 112,000 bits in
                                  flops, and each channel's scheduler takes about 220,000 cells.
7   Layout: channel misses by     ``make pnr`` lays out the one-channel build in 17 blocks. Sixteen
    7 ps, glue not laid out       route with no DRC fault, meet setup and hold at WC and BC, and
                                  are proved equal to their RTL. The channel, laid out whole at 8
                                  banks and 16-entry queues, misses setup at WC by 7 ps (TNS
                                  -7 ps) on a path from its configuration input, which is given 35%
                                  of the cycle as input delay, to the refresh ledger's accrual
                                  timer. This is the second layout attempt. The pooling
                                  accumulator is laid out at one chunk (D up to 128), and the glue
                                  logic of the top level and of the pooling unit is not laid out.
8   Coverage not measured in      ``make coverage`` builds the testbench in Verilator without
    full, not in CI               optimization (5 to 6 minutes for a one-channel top-level build,
                                  10 to 11 for four channels) and runs each test with its seed,
                                  but the runs take up to 21 minutes each. A run of the suite on
                                  the shared eight-core machine did not finish in about 90
                                  minutes, so coverage is not in CI. On the 37
                                  tests that passed in the last partial run (41 of 80 ran), 97.0%
                                  of lines and 91.8% of branches were hit. The channel units
                                  (89.0%), the host units (89.2%) and the macro models (83.3%) are
                                  below 90% of branches. The cover points of reset with rows in
                                  flight on every channel, reset with a window write open and an
                                  access in the first cycle come from reset tests that fail only
                                  under Verilator (item 9), and self-refresh entry with refreshes
                                  owed from a test that did not finish, so these four are not hit.
9   Tests that fail under         top_reset, top_reset_4ch and top_reset_all_4ch fail under
    Verilator                     Verilator with "register read not accepted in the first cycle
                                  after reset", where the simulator of ``make test`` passes them.
                                  The testbench releases reset at a falling edge and presents the
                                  read in the same step. Whether the testbench or the design is at
                                  fault was not found. sched_rand_age2000 fails under Verilator,
                                  whose random stimulus for the seed differs, with a forced refresh
                                  not issued within the testbench's bound of 37 cycles.
=== ============================= =================================================================

1.3 Limits and weaknesses
-------------------------

The items below are limits of the design or of its verification.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
10  Power states need two levels  Self-refresh and power-down are not entered when the postpone
    of room                       and pull-in limits add up to less than two, because no bank can
                                  reach the postpone limit minus two.
11  Utilization with row updates  With 30% row-update writes the four channels reach 60% to 67% of
                                  peak. A full read queue under the default age cap keeps aged
                                  reads ahead of a drain's writes, so drains issue a few writes at
                                  a time. No target covers this traffic.
12  Pooling capacity not          Two rows per cycle at D up to 128 and 0.5 at D = 512 are the
    observable at the port        pool's capacity. Four release lanes carry only 1.33 and 0.44
                                  rows per cycle of such rows, so pool_rate checks the port limit
                                  at those sizes.
13  Fetcher rate on tiny bags     The token generator starts at most one bag per cycle, so bags of
                                  zero or one index run at one token per cycle.
14  One piece per channel per     The address map enqueues one piece per channel per cycle, so the
    cycle                         one-channel build splits about 1.1 rows per cycle.
15  Murphi pick model cut down    Only bank 0 of the pick model is forced. With both banks forced
                                  the model passes but takes close to the five-minute limit. The
                                  pick model was not rerun after the scheduler's timing changes,
                                  which leave what the pick sees unchanged.
16  Test stimulus gaps            Row updates racing gathers mostly land before the gather (few
                                  old-record outcomes). The read queues' fill before reset is
                                  inferred from the device's owed reads. A histogram bin's
                                  saturation needs 2^32 pieces and is not reached, so the
                                  largest-owed counter's saturation stands in for it
                                  (top_owed_max_4ch). Idle self-refresh entry with refreshes owed
                                  is not reached, because the idle test runs with pull-in 0.
17  slang pedantic warnings       Lint runs slang at its default warnings with every warning an
                                  error. Its extra warning groups report about 350 findings that
                                  have not been reviewed.
18  Refresh proofs' environment   The refresh proofs hold for two banks, a tREFI of 64 and ready
                                  bits low for at most 3 cycles. Other timing values and bank
                                  counts are covered by simulation only, and the device's own
                                  refresh-debt check is not modelled in the proofs.
=== ============================= =================================================================
