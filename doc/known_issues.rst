=======================
Evora-NMP Known Issues
=======================

1. Open items
=============

Every failing test, missed target, unbuilt feature and weakness known at this
release is listed below with its reason. Tests listed here also appear in the
test suite's list of known failures, so they run in every regression and are
reported separately from new failures.

The items are listed below.

=== ===================================== ==============================================================
No. Item                                  Reason and state
=== ===================================== ==============================================================
1   Utilization target measured under     The specification asks for 70% per channel on the four-channel
    reduced conditions                    build with per-bank refresh over 200,000 cycles. top_utilization
                                          measures one channel with all-bank refresh over 100,000 cycles
                                          after 10,000 of warm-up, to keep CI short. The four-channel
                                          figure has not been measured.
2   Refresh-ratio run is short            top_refresh_ratio uses a 30,000-cycle window per setting. Its
                                          row updates reach about 27% of the bursts, not 30%, and the
                                          cause has not been found.
3   Pooling capacity not observable at    Two rows per cycle at D up to 128 and 0.5 at D = 512 are the
    the port                              pool's capacity. Four release lanes carry only 1.33 and 0.44
                                          rows per cycle of such rows, so pool_rate checks the port
                                          limit at those sizes.
4   Formal proofs incomplete, not in CI   ``make formal`` does not pass. The refresh deadline is proved
                                          by induction in all-bank mode and in per-bank mode with
                                          fallback at the first forced bank (8 banks). Reorder-buffer
                                          release is bounded to depth 10, which does not reach the reuse
                                          of a line. The scheduler progress proof did not finish. The
                                          per-bank forced REFPB path is not proved.
5   No coverage measurement               The 90% line and branch target is not measured. The testbench
                                          has not been run under Verilator.
6   No synthesis, layout or equivalence   ``make synth`` and ``make pnr`` do not exist yet, and no
    targets                               constraint files have been written. Timing at 400 MHz is
                                          unconfirmed, and the scheduler's flop queues with pairwise
                                          dependency bits are expected to be large. No gate-level test
                                          has been run.
7   Row-latency histograms not built      The other counters of the specification are built.
8   Self-refresh entry with refreshes     top_self_refresh requests self-refresh while refreshes are
    owed only partly exercised            owed, but the engine pays every bank down before it enters,
                                          so the device never sees an entry with refreshes owed.
                                          Power-down has no top-level test.
9   CI longer than its aim                CI runs lint, the elaboration check, the 30 mutants and the test
                                          suite in about 13 minutes on eight cores, against an aim of ten.
10  Murphi pick model cut down            Only bank 0 of the pick model is forced. With both banks
                                          forced the model passes but takes close to the five-minute
                                          limit.
11  Fetcher rate on tiny bags             The token generator starts at most one bag per cycle, so bags
                                          of zero or one index run at one token per cycle.
12  One piece per channel per cycle       The address map enqueues one piece per channel per cycle, so
                                          the one-channel build splits about 1.1 rows per cycle.
13  slang pedantic warnings               Lint runs slang at its default warnings with every warning an
                                          error. Its extra warning groups (sign comparisons, casts and
                                          similar) report about 350 findings that have not been reviewed.
14  Source formatting                     Not every file has been run through the Verible formatter.
=== ===================================== ==============================================================
