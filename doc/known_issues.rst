=======================
Evora-NMP Known Issues
=======================

1. Open items
=============

Every failing test, missed target, unbuilt step and weakness known at this
point is listed below with its reason. Tests named here also stand in the
test suite's list of known failures (``dv/known_failures.txt``), so they run
in every regression and are reported apart from new failures.

1.1 Failing tests
-----------------

The test below fails and is kept in the suite.

=== ============================= =================================================================
No. Test                          Reason and state
=== ============================= =================================================================
1   top_sr_short_4ch              With 800-cycle requests and 800-cycle gaps in per-bank mode, some
                                  requests end with no SRE. Each exit adds one owed refresh to
                                  every bank, and 16 REFPB at tpbR2pbR do not fit in the gap, so
                                  banks climb above the postpone limit minus two and must be paid
                                  before the next entry. No bank missed its deadline. The test's
                                  rule that every request holds an SRE is stricter than the
                                  specification, which sets no bound on entry time.
=== ============================= =================================================================

1.2 Targets and sign-off steps
------------------------------

The items below are missed targets and steps that do not pass.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
2   400 MHz not met before        ``make synth`` misses the 2,500 ps clock at the slow corner with
    layout                        ideal clocks. After two rounds of RTL fixes the one-channel build
                                  has a worst slack of -253 ps (from -440 ps) over 896 endpoints,
                                  in the arbiter's legality bits and the refresh ledger (from the
                                  refresh manager's state through the grant), the reorder buffer's
                                  lane queue and macro inputs, the address map's lane product and
                                  the index fetcher. The shipped build was last synthesized before
                                  these fixes (-521 ps). Hold is not timed before layout.
3   Engine area                   The shipped build synthesizes to about 1.8 million cells and the
                                  one-channel build to about 1.1 million. The pooling accumulators
                                  and their drain buffer hold about 112,000 bits in flops, and each
                                  channel's scheduler takes about 220,000 cells. A RAM accumulator
                                  saves area only with a deeper drain or narrower terms.
4   Layout by unit, pooling not   ``make pnr`` lays out the one-channel build unit by unit. The
    laid out                      pooling input, accumulator and output stages exceed 40,000 cells
                                  and are not laid out, and neither is the glue logic of the top,
                                  channel and host levels. The reorder buffer routes clean, but its
                                  equivalence check gets no answer after the one reset edge that
                                  the specification requires (it is proved after two). The layout
                                  was run before the last timing changes.
5   Formal proofs fail            ``make formal`` does not pass and is not in CI. The all-bank
                                  refresh deadline is proved by induction. Per-bank, round-robin
                                  and power-state refresh runs reach their time limit, forced
                                  per-bank refresh above a fallback threshold of zero is not
                                  proved, the scheduler's bounds are undecided (bounded runs show
                                  a wait of at least 24 cycles past a cap of zero), and reorder-
                                  buffer release is bounded to 10 steps, short of line reuse. The
                                  refresh and scheduler proofs run at 8 banks with traffic on two,
                                  because neither unit builds below 8 banks.
6   Coverage not measured in full ``make coverage`` runs the testbench under Verilator, but it has
                                  run 21 of the tests only (96.9% of lines and 91.0% of branches
                                  on those). The scheduler unit tests and the four-channel builds
                                  have not run under it, five cover points were not hit, and it is
                                  not in CI because its builds take over an hour on this machine.
7   Netlist from X                ``make gates`` passes top_smoke on the one-channel netlist and
                                  the reset check from X. Started from X instead of random values,
                                  the netlist hangs: the reorder buffer's lane planner compares
                                  window entries that were never written, and the unknown value
                                  reaches its control state. The RTL gives the same result for any
                                  real contents of those entries.
8   Coverage and proofs not in    CI runs lint, the elaboration check, the 30 mutants and 81 tests
    CI                            in 25 minutes on eight cores. Coverage and the proofs, which the
                                  specification adds to CI once every unit runs at the top level,
                                  are not in it (items 5 and 6).
=== ============================= =================================================================

1.3 Limits and weaknesses
-------------------------

The items below are limits of the design or of its verification.

=== ============================= =================================================================
No. Item                          Reason and state
=== ============================= =================================================================
9   Power states need two levels  Self-refresh and power-down are not entered when the postpone
    of room                       and pull-in limits add up to less than two, because no bank can
                                  reach the postpone limit minus two.
10  Utilization with row updates  With 30% row-update writes the four channels reach 60% to 67% of
                                  peak. A full read queue under the default age cap keeps aged
                                  reads ahead of a drain's writes, so drains issue a few writes at
                                  a time. No target covers this traffic.
11  Pooling capacity not          Two rows per cycle at D up to 128 and 0.5 at D = 512 are the
    observable at the port        pool's capacity. Four release lanes carry only 1.33 and 0.44
                                  rows per cycle of such rows, so pool_rate checks the port limit
                                  at those sizes.
12  Fetcher rate on tiny bags     The token generator starts at most one bag per cycle, so bags of
                                  zero or one index run at one token per cycle.
13  One piece per channel per     The address map enqueues one piece per channel per cycle, so the
    cycle                         one-channel build splits about 1.1 rows per cycle.
14  Murphi pick model cut down    Only bank 0 of the pick model is forced. With both banks forced
                                  the model passes but takes close to the five-minute limit. The
                                  pick model was not rerun after the scheduler's timing changes,
                                  which leave what the pick sees unchanged.
15  Test stimulus gaps            Row updates racing gathers mostly land before the gather (few
                                  old-record outcomes). The read queues' fill before reset is
                                  inferred from the device's owed reads. Round-robin mode never
                                  builds up owed refreshes under reads. The self-refresh idle
                                  timer, PDE during a REFPB and saturation of the histogram bins
                                  are not tested. The reset test holds input valids high during
                                  reset, which AXI does not require, to see that no ready follows.
16  Ratio tests read run logs     perf_ratio_reads and perf_ratio_updates take a run as passed from
                                  its TEST PASSED line. A run that prints it and then fails on a
                                  concurrent assertion still counts, although make test reports
                                  that run as failed.
17  slang pedantic warnings       Lint runs slang at its default warnings with every warning an
                                  error. Its extra warning groups report about 350 findings that
                                  have not been reviewed.
18  Source formatting             Not every file has been run through the Verible formatter, and
                                  lint does not check formatting.
=== ============================= =================================================================
