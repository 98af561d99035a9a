==============================
Evora-NMP Design Review Record
==============================

1. Method
=========

The architecture was reviewed before design work by reviewers who had no part
in it and worked only from the requirements and the plan. Each fault below was
shown with a concrete failing case and the plan was changed to remove it. A
second reading of the revised plan produced cases S1 to S4, each of which held
for the plan. The later change to write drains and to the self-refresh exit
was reviewed in the same way, which gave cases T1 to T12, and the later
changes to the init sequence, the wait bound and the order of requests at the
age limit gave cases U1 to U7. Case V1 was found by a failing test rather
than by a review, and case W1 by composing the age-cap bound, and both are
recorded in the same form. The inline ECC plan was reviewed before its design
work in the same way, which gave cases E1 to E3. The last column names the
tests and model runs that cover each case. Tests are entries of ``make
test``, Murphi runs are part of ``make model``, and the formal refresh proof
is part of ``make formal``.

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
     refreshes, because the ledger stops in self-          most two below the postpone limit. The exit
     refresh and a short stay may hold none.               debt is paid by one REFAB (case T1).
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

4. Review of the drain and exit-refresh rules
=============================================

The drain rule (a drain issues its writes without read turnarounds, and reads
past the age cap wait for at most the drain hold) and the exit-refresh rule
(one REFAB pays the self-refresh exit debt of every bank) were reviewed
against the reset timing table, with tREFI of 1,560 engine cycles, tXSR of
144, tRFCab of 140, a postpone limit of 8 and a drain hold of 512. The cases
are listed below.

==== ============================================ ======== ============================================ ==========================
Case Failing case                                 Severity Fix                                          Covered by
==== ============================================ ======== ============================================ ==========================
T1   Per-bank mode, 16 banks: SRE at 2,915 tCK    high     In per-bank modes the entry check counts a   formal refresh proof
     into an interval finds bank 15 past the               bank whose device boundary has passed and    (self_level),
     device boundary but before its own accrual,           whose staggered accrual has not as owing     review_t1_srx_bank15
     at ledger 6 and device debt 7. A 3,110 tCK            one more.
     stay refreshes nothing, the device debt
     reaches 9 at SRX + 215 tCK and no command
     may issue before tXSR at 288 tCK.
T2   The drain hold restarts only when no read is medium   When the hold expires the reads past the age sched_drain_repeat,
     past the age cap. A full read queue keeps             cap are marked, and the hold restarts once   review_t2_drain_repeat
     one aged read nearly always, so the hold is           the marked reads have issued.
     spent once and later drains are cut up by
     aged reads again.
T3   The stated progress bound excludes refresh,  medium   The bound carries a term for the REFAB and   scheduler checker in
     and a REFPB issues about every 98 cycles in           REFPB commands that can fall in its window.  every test,
     per-bank mode, so it covers almost no read.                                                        top_fallback_age
T4   The fixed service term of 4,096 cycles holds low      The service term is stated from the timing   scheduler checker in
     at the reset timing table only (about 4,059           table.                                       every test
     cycles in the worst case). A tRCD of 17
     tCK raises it to about 4,187.
T5   Round-robin mode after a self-refresh stay   low      The order waits only at the next bank to     review_t5_rr_exit,
     of 700 cycles leaves the order at bank 5,             accrue with no bank owing. After the exit    review_t5_rr_catch_up,
     so bank 12 waits 877 cycles past its                  refresh it refreshes the banks owing there   review_t5_rr_behind,
     accrual in every interval.                            first, then those that accrued since.        formal refresh proof
                                                                                                        (round)
T6   A drain fed at the full write rate, started  held     A read's hold count cannot restart while it  sched_drain_stream,
     by the high watermark, a fence, an empty              is aged, so it waits at most the age cap     top_drain_rate_4ch
     read queue or a read on an older write.               and the hold plus service.
T7   The oldest request is a read hit and the     held     The oldest read ages after 256 cycles, the   sched_drain_aged,
     only write, to another row of its bank, is            hold expires after 512 more and it issues.   top_drain_aged_4ch
     waited on by a read.
T8   R4, S1, a forced refresh during a 64-deep    held     Drains that a condition starts end when it   top_drain_force,
     drain, read-after-write order and refresh             clears. The S1 hold applies again once the   sched_force
     postponement during drains.                           drain hold expires.
T9   All-bank mode with a bank at the postpone    held     The device never runs ahead of the ledger,   top_sr_short_4ch,
     limit minus two at SRE and accrual during             so its debt peaks at 8 and the exit REFAB    top_srx_limit_4ch
     tXSR.                                                 brings it to 7.
T10  SRX with a job waiting, a fence pending, a   held     Every other command waits at most 144 + 140  top_srx_job_4ch,
     new self-refresh request or idle timers.              cycles for the exit refresh.                 top_sr_short_4ch
T11  Refresh disabled, and reset during tXSR or   held     No exit refresh is owed with refresh off,    top_reset_all_4ch
     the exit refresh.                                     and the ledger restarts after init.
T12  Refreshes postponed during read bursts and   held     The exit REFAB falls inside tXSR, where no   perf_ratio_reads,
     taken during drains, and the 95% target.              activate can issue.                          perf_ratio_updates
==== ============================================ ======== ============================================ ==========================

5. Review of the init, fallback and age-limit rules
===================================================

The changes to the init sequence (refresh from the last MRW), the per-bank
wait bound (the fallback term f), the order of requests at age 65,535, the
power-state terms of the wait bound and the drain hold count were reviewed
against the reset timing table, with tREFI of 1,560 engine cycles, a per-bank
accrual step of 97.5 cycles, tRFCab of 140 cycles and tXSR of 144. The fix
column gives the change made to the specification, or says that the case is
open. The cases are listed below.

==== ============================================ ======== ============================================ ==========================
Case Failing case                                 Severity Fix                                          Covered by
==== ============================================ ======== ============================================ ==========================
U1   Two window writes to one burst of bank 0 row high     Section 7.2 now applies the order at age      none yet
     5 and a later gather read of that row are             65,535 only among requests that may issue,
     held by a self-refresh request until all              so one row keeps acceptance order at every
     three reach age 65,535, with an older write           age, as the queues already did.
     to another row at the head of the write
     queue. The rule for that age leaves their
     order free, so the second write can issue
     first. The read, behind both writes in its
     bank, then returns the first write's data,
     older than an accepted write.
U2   A read accepted before a write to its row,   medium   As U1.                                       none yet
     both at age 65,535 and each the oldest of
     its queue. The rule for that age issues the
     write first and the read returns the new
     data, while section 7.2 keeps one row in
     acceptance order and makes the write wait
     for the read.
U3   SCHED_AGE of 65,535 with refresh disabled.   medium   Section 7.2 now says a request is past the   none yet
     An age that stops at 65,535 is never older            cap once its age reaches SCHED_AGE, which
     than the cap, so no request ages. A read to           is the queues' compare.
     row 1 of bank 0 behind a steady stream of
     hits to the open row 2 of that bank waits
     forever.
U4   Per-bank mode, 16 banks, postpone 1, pull-in high     The manager works with limits in force,      top_low_limits_per_bank,
     0, fallback threshold 0. Every accrual takes          shown in REF_LIMITS. Postpone is raised to   top_low_limits_round_robin,
     its bank to the postpone limit, and a bank            1, both limits are capped at 8, and in       fv_refresh-prove_per_bank
     accrues every 97.5 cycles while each REFAB            per-bank mode pull-in is raised so that
     holds the channel for 140. A bank is forced           P + Q is at least two. A fallback REFAB
     as every REFAB ends, so fallbacks run back            then pays ahead, and the first and third of
     to back and no ACT issues. The condition              three fallbacks are a tREFI apart (section
     stated for f fails (5 against 1), but the             7.4). The f term of section 7.2 now also
     settings are legal.                                   holds at any a, as 2 * a.
U5   Per-bank mode with two self-refresh stays in medium   The power-state terms are inside the         scheduler checker
     a request's wait. The stated bound adds 2 *           expression for B, and the power-down cycles  (fv_sched_sva, every test
     293 to 7,361, giving 7,947 counted cycles,            of the wait count towards the accruals.      of make test),
     in which the ledger accrues six times,                Section 7.2 gives B with one and two         top_low_limits_per_bank
     against the five behind n = 21 and f = 6.             self-refresh stays. The checker solves B
     Solved with the power terms inside B, n = 22          for each tracked request from its age cap
     and f = 7 give 8,173. In all-bank mode five           and power states, over every refresh mode
     stays give 9,723 against 9,574.                       and limit in force.
U6   The last MRW carries a delay of 65,535 tCK.  medium   Section 7.5 now states that an entry's delay top_init_wait_4ch
     Read as following its own command, that               follows its command and that refresh is
     delay is not a wait of an entry that follows          issued in every wait from the last MRW on,
     the last MRW, so no refresh is issued in it.          that MRW's own delay included.
     21 tREFI boundaries pass and the device debt
     reaches 21, past its limit of 8.
U7   INIT_LEN of 0, or a table holding a RESET    low      Section 7.4 now starts the device's count    none yet
     alone. The ledger starts when the sequence            at the end of a sequence with no MRW.
     ends, but the device of section 7.4 counts
     from the last MRW, which does not exist, so
     the deadline check has no start point.
==== ============================================ ======== ============================================ ==========================

The following were worked through and held: the drain hold count that adds up
over drains, the figures of the wait-bound table of the interface
specification (section 7.2), the count of f fallbacks at the reset limits, the
ledger that stays saturated at the pull-in floor, tEXIT of 293 cycles and the
PDX term of 3, the entry hold of 142 cycles after a refresh command in the init
sequence, and refresh commands of the table that are not paid into the ledger.

6. Idle entry against arriving work
===================================

The case below came from a test that failed on the shipped RTL. Section 7.4
now states in which cycles work that reaches a channel stops an idle entry,
and the refresh manager follows it.

==== ============================================ ======== ============================================ ==========================
Case Failing case                                 Severity Fix                                          Covered by
==== ============================================ ======== ============================================ ==========================
V1   Per-bank mode, four channels. A write        high     An idle entry (PDE, or SRE without a         top_pde_refpb_4ch,
     reaches channel 3 in the cycle in which its           request) granted in the cycle that work      top_entry_window_*
     power-down entry on the idle time is                  reaches the queue inputs is withdrawn. The
     granted. PDE is placed on the PHY in the              channel drops it at its PHY register, the
     next cycle with the write queued, and the             manager returns to idle and the arbiter's
     write's WR waits for the exit 14 cycles               rank leaves the power state a cycle later.
     later. An idle SRE has the same one-cycle             Work queued earlier already held the offer
     window.                                               back.
==== ============================================ ======== ============================================ ==========================

7. Age-cap link
===============

The case below is the one link of the age-cap bound of section 7.2 that has
no proof. It was found when the bound was composed from its proved pieces.

==== ============================================ ======== ============================================ ==========================
Case Failing case                                 Severity Fix                                          Covered by
==== ============================================ ======== ============================================ ==========================
W1   Two banks, four-entry queues. Once the       medium   None in the design. A registered budget in   fv_sched_cause-bmc,
     oldest request is past the age cap, more              the second pick stage that holds further     fv_sched_cause-hold,
     than three commands of other requests                 such commands makes the link provable by     sched_cause_rand,
     delay it in one of its phases, so the                 a small induction, but it cut the refresh    sched_cause_hold, the
     wait exceeds N. No such trace is known from           ratio with row updates below its 95%         causes checker in every
     reset, and the induction over the whole               target, so the count is checked from         test with the scheduler
     scheduler does not close.                             reset only (known-issues list).
==== ============================================ ======== ============================================ ==========================

8. Review of inline ECC
=======================

The cases below were found in the plan for check bits stored inline in each
row record, before its design work.

==== ============================================ ======== ============================================ ==========================
Case Failing case                                 Severity Fix                                          Covered by
==== ============================================ ======== ============================================ ==========================
E1   D = 128 with every check byte in a trailer   high     Each 8-byte word holds seven data bytes and  top_ecc_race
     in burst 2. An update of the scale touches            its own check byte of a (64,56) Hsiao code,
     burst 0 and a check byte in burst 2, two              so every burst is self-contained and an
     window bursts. A gather accepted between              update of whole bursts stays atomic. The
     them sees new data with an old check byte             check stage packs the data back into the
     and reports a double error that no memory             plain layout, and D = 128 still takes three
     bit holds.                                            bursts.
E2   Abort policy, bags of 64. Row 100 is         medium   STATUS, BAGS, ABORT_POS, FIRST_SKIP and      top_ecc_first_error
     uncorrectable and index 300 is out of                 SKIPS are settled in index order after the
     range. The fetcher, some 340 rows ahead of            check stage. The fetcher emits no row past
     release, ends the job with ABORT_INDEX at             its own error, so an uncorrectable row
     300, then pooling writes only bag 0, and              always wins, and stopping the fetcher only
     the record pairs BAGS = 1 with a position             saves bandwidth.
     in bag 4.
E3   An ECC table at D = 512 issues ten-burst     low      N is the burst count of the largest record   top_ecc_wait_worst
     pieces, so tPIECE grows from 68 to 72 tCK             of either format. tPIECE, the B tables and
     and B by 130 cycles in every mode, and a              every burst-count field are sized for ten.
     worst-case wait can pass the stated bound.
==== ============================================ ======== ============================================ ==========================

9. Fence after release
======================

The case below was found in the released RTL by a long random mix, and the
fence was changed to the retired count of section 9.4.

==== ============================================ ======== ============================================ ==========================
Case Failing case                                 Severity Fix                                          Covered by
==== ============================================ ======== ============================================ ==========================
F1   Two channels, 13 window bursts queued on     medium   The write queue numbers the bursts it        top_fence_order_2ch_b8,
     channel 1 when a fenced job is dispatched,            accepts and reports the number of its        sched_retire_held,
     four more pushed after it to open rows.               oldest queued burst. The fence waits for     sched_retire_long
     The scheduler issues the later ones first,            that number to reach the count of bursts
     the count of issued WRs reaches the                   pushed at dispatch, whatever order the
     snapshot, and a row of the job is read                writes issue in. Each entry keeps the
                                                           whole number, because any count of later
                                                           writes can pass a queued one.
     while an earlier burst is still queued.
     Rows differ, so data stays correct, but the
     rule of section 8.2 is broken.
==== ============================================ ======== ============================================ ==========================
