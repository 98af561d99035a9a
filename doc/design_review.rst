==============================
Evora-NMP Design Review Record
==============================

1. Method
=========

The architecture was reviewed before design work by reviewers who had no part
in it and worked only from the requirements and the plan. Each fault below was
shown with a concrete failing case and the plan was changed to remove it. A
second reading of the revised plan produced cases S1 to S4, each of which held
for the plan. The last column names the tests and model runs that cover each
case. Tests are entries of ``make test``, Murphi runs are part of ``make
model``, and the formal refresh proof is part of ``make formal``.

2. First review
===============

The faults of the first review are listed below.

==== ============================================ ======== ============================================ ==========================
Case Failing case                                 Severity Fix                                          Covered by
==== ============================================ ======== ============================================ ==========================
R1   Four channels at 70% utilization write every high     Each partition is four 1R1W banks            rob_4ch_32k, rob_4ch_8k,
     partition in most cycles. With single-port            interleaved by line, and release takes the   perf_reads_per_bank
     banks the write always wins, so release               next four lines of the stream across row and
     falls to about 2.4 lines per cycle against            partition boundaries.
     2.8 needed.
R2   Nine rows with terms of +2^19, 1.0029 and    high     Terms are added exactly into a fixed-point   pool_unit, top_nine_row,
     -2^19 give 0x3C00 with FP32 partial sums,             accumulator with its LSB at 2^-48 and        numpy_check
     three ulps from the float64 result 0x3C03.            rounded once to FP16 at the end of the bag.
R3   A pick formed before the previous issue      high     The first pick stage keeps the oldest        sched_r3, sched_r3_b8_q16
     names the same piece again, tCCD_L forbids            candidate per bank group, and the second
     it, and the bus carries two bursts in three           chooses with ready bits that include the
     cycles.                                               previous cycle's command.
R4   Ten writes below a low watermark of 16 and a high     Only a drain started at the high watermark   sched_r4_fence,
     fenced job: the drain ends in the cycle it            ends at the low watermark. A drain started   sched_r4_read_wait,
     starts and the fence never lifts.                     by an empty read queue, a waiting read or a  sched_r4_high, top_fence,
                                                           fence runs until that condition clears.      Murphi order
R5   A read piece issues burst 0, a later write   medium   Accesses to one DRAM row are performed in    sched_r5, top_fence,
     to the same record drains, and bursts 1 and           acceptance order, so no write splits a piece Murphi order
     2 return new data, a record that never                accepted before it.
     existed.
R6   Reset with reads and writes outstanding      medium   The engine shares its reset with the         top_reset,
     leaves responses owed to nobody after reset.          interconnect and the PHY. Window writes      top_reset_all_4ch
                                                           before the init sequence get SLVERR.
R7   Self-refresh requested while a bank waits on medium   Entry finishes forced refreshes and pays     top_self_refresh,
     its forced refresh at the postpone limit:             banks down first, and power-down exits one   top_sr_owed_4ch,
     the bank accrues once more during tXSR.               below the limit.                             top_power_down_4ch
R8   A fallback REFab takes a bank at the pull-in medium   The ledger saturates at minus the pull-in    top_fallback_floor, formal
     floor one lower, and the device credits only          limit.                                       refresh proof
     eight pulled-in refreshes.
R9   An error found mid-stream leaves the set of  medium   The completion record carries bags written,  top_errors_skip,
     written bags undefined.                               first skip, skip count and abort position.   top_errors_abort,
                                                                                                        top_bag_error
==== ============================================ ======== ============================================ ==========================

3. Second review
================

The cases of the second reading are listed below.

==== ============================================ ======== ============================================ ==========================
Case Failing case                                 Severity Fix                                          Covered by
==== ============================================ ======== ============================================ ==========================
S1   A table whose rows share one DRAM row keeps  high     A forced bank, or one with a request past    sched_force, sched_aged,
     a hit queued, so no RD carries auto-                  the age cap for another row, finishes only   Murphi pick
     precharge. Each RD restarts tRTP, PRE never           the piece in progress. Every other column
     becomes ready and the forced refresh misses           command to it waits until it has been
     its deadline.                                         precharged.
S2   Alternating 2 us of self-refresh with 2 us   high     Each self-refresh exit adds one owed refresh top_self_refresh,
     awake charges each bank about half its                to every bank, and entry needs every bank at top_sr_short_4ch
     refreshes, because the ledger stops in self-          most two below the postpone limit.
     refresh and a short stay may hold none.
S3   A host abort with jobs 4 to 6 fetched and 7  medium   An abort ends every dispatched job that has  top_host_abort
     fetching can end job 7 alone while rows of 4          not completed. Each gets its own record in
     to 6 are discarded, so they never complete            ring order with its bags written, and
     or complete with missing vectors.                     fetching resumes at the first entry not
                                                           dispatched.
S4   All-bank mode with postpone 1 and pull-in 0: high     In all-bank mode every bank accrues at the   top_refresh_tight, formal
     staggered accrual forces a REFab every 244            same time. Staggered accrual is kept for the refresh proof
     ns while each takes 350 ns, so no activate            per-bank modes.
     ever issues.
==== ============================================ ======== ============================================ ==========================
