==============================================
Evora-NMP Model Checking
==============================================

.. contents::
   :depth: 2

1. Design
=========

Two Murphi models check the channel's ordering rules and the scheduler's
pick-and-issue pipeline before the scheduler RTL is finalised. Both are
written from the interface specification (sections 7.2, 7.4, 8.2 and 9.4 to
9.5) and the architecture plan (section 6). Neither reads the RTL.

``order.m`` is a message model of one channel. The host writes bursts through
the load window, the gather path pushes read pieces, a fenced job waits on its
fence, and the channel accepts both kinds into one acceptance-ordered queue
and issues them to a device under the drain rules. Every agent takes messages
one at a time, and a message that its state does not expect is an error.

``pick.m`` is a cycle model of the scheduler of one channel. One rule is one
engine cycle. Stage 1 forms the candidate tables from queue state at the start
of the cycle, stage 2 chooses from the tables formed in the cycle before with
ready bits that include the previous cycle's commands, and the timing state
is kept per slot at device-clock resolution. The refresh manager's forced
refresh, the write drain and the age cap act on the same cycle.

Both models are run by ``make model``, outside CI. A model that fails, does
not build or does not finish fails the target.

2. Sizes and run times
======================

The models run at the smallest size at which requests collide. Idle fields
are undefined. The sizes and the last measured run of ``make model`` are
listed below. It ran on eight threads of a machine that other runs loaded to
a load average of about 55 on eight cores, so the times vary with that load.
``pick.m`` took 55 s on two threads under the same load.

========== =========================================================== ============ ========
Model      Size                                                        States       Time
========== =========================================================== ============ ========
order      2 rows of 2 bursts, 2 read and 2 write entries, 1 window    466,589      15 s
           burst, high watermark 2, low watermark 1
pick       2 banks in 2 bank groups, 2 rows in bank 0 and 1 in bank 1, 341,772      52 s
           3 entries, reads of 2 bursts, writes of 1 to row 1 of bank
           0, age cap 3 cycles
========== =========================================================== ============ ========

The timing values of ``pick.m`` are scaled down so that the state space stays
small while every relation that matters is kept. They are listed below in
tCK.

======== ===== ================================================================
Name     Value Relation kept
======== ===== ================================================================
tCCD_S   2     one column command per engine cycle across bank groups
tCCD_L   4     two engine cycles within a bank group
tRTP     5     above tCCD_L, so same-bank reads restart the PRE wait
tWR      4
tRCD     2
tRP      2
tRFCpb   4
======== ===== ================================================================

3. What each model leaves out
=============================

``order.m`` has one bank, so row conflicts do not arise, and it abstracts
timing away. Data is checked through acceptance order: every read burst must
find no older queued write to its burst, and no write may issue past an older
read of its row, which is the condition under which a read returns exactly
the data its acceptance position allows. The window holds one burst, so the
push pipeline is one stage. Credit returns are immediate. The age cap is a
free choice of the oldest write outside a drain.

``pick.m`` has no tRAS, tRC, tRRD, tFAW, tWTR or tRTW, no all-bank refresh or
power states. Only bank 0, which holds every row conflict, is forced. It
checks a wait of at most 24 cycles for the oldest request and at most 8
cycles for a forced bank to be precharged. Both bounds hold for the scaled
timing only. A bank is not forced twice within one wait of the oldest
request, which holds in the device because forced refreshes of one bank are
a tREFI apart. Writes are one burst and reads two. Age is kept only for the
oldest entry, which is the first to reach the cap. The drain follows the same
rules as in ``order.m`` with watermarks of 2 and 1, and an aged read is held
for at most 4 drain cycles.

Writes go to row 1 of bank 0 only, so the model never holds two writes to
different rows of one bank, and a drain that must close a row between its
own writes is not checked. Reads go to both rows, and every rule switch still
gives its counterexample. With writes to both rows of bank 0 the model had
920,322 states and took 156 s on two threads in the run above and 608 s in
an earlier run on a more heavily loaded machine, past the five-minute limit.

4. Decisions made in writing the models
=======================================

The specification leaves the points below open. The models take the choice
given, and each is raised in section 7.

* A read piece and a window write accepted by the channel in the same cycle
  need an acceptance order. The models accept messages one at a time, so
  either order occurs. The RTL must fix one, and the reference model must use
  the same one.
* The fence count (``wr_enq_count``) is compared with ``wr_issued``. Because
  writes to different rows issue out of order, the count can be reached while
  an older burst is still queued. That burst is already in the channel and is
  therefore ordered before the fenced reads, so the rule is safe for bursts
  that have been pushed. ``order.m`` checks this. The RTL compares the count
  with ``wr_retired`` instead, the number of the oldest burst still queued, so
  the fence also meets the wording of section 8.2 when writes issue out of
  order.
* Commands granted in one cycle must be checked against each other, not only
  against the registered ready bits. The model takes that as the arbiter's
  job (finding 4).
* "Older than the age cap" applies to the oldest entry only. A younger entry
  cannot reach the cap first because the age is counted from acceptance.
* A PRE for a row miss waits while any request hits the open row, unless the
  miss is older than the age cap. The plan does not say when a miss may close
  a row that still has hits.
* A piece in progress and a request older than the age cap are offered in a
  drain as well as outside it (findings 6 and 7). The plan names only the
  reads that a write waits on.

5. Results
==========

The results of the last runs are listed below. Each switch named in the
model turns one rule off and must reproduce its counterexample. The runs
with all fixed rules and every counterexample were run again by ``make
model`` on the models as they stand. The three runs that found no error with
a rule changed (the ``order`` drain ending at the low watermark and the two
``pick`` runs with both banks forced) are from earlier runs, the ``pick``
ones on the larger model with writes to both rows, and were not repeated.

========== ====================================== ============================================
Model      Rules                                  Result
========== ====================================== ============================================
order      all fixed rules                        no error, no deadlock, channel can always
                                                  empty (466,589 states)
order      fence counted at push                  counterexample, finding 1
order      write may pass an older read           counterexample, finding 2
order      drain ends at low watermark only       no error, the write age cap hides it
order      drain at low watermark, no write age   liveness counterexample, finding 3
pick       all fixed rules                        no error (341,772 states)
pick       all fixed rules, tCCD_L of 3 tCK       no error, run with both banks forced
                                                  (1,613,632 states)
pick       forced bank takes new pieces           counterexample, finding 8
pick       no masks, tCCD_L of 4 tCK              no error, the ready bits cover the masks
                                                  (run with both banks forced)
pick       no masks, tCCD_L of 3 tCK              counterexample, finding 9
pick       no same-cycle check                    counterexample, finding 4
pick       age-cap hold for reads only            counterexample, finding 5
pick       aged reads held in a drain             counterexample, finding 6
pick       piece in progress held in a drain      counterexample, finding 7
========== ====================================== ============================================

6. Findings
===========

Each finding is given as a rule for the specification and a directed test.

6.1 Fence counts window bursts at acceptance
--------------------------------------------

Counterexample (``order.m``, fence counted at push): the window takes a write
to row 0 from the host. A fenced job for row 0 is dispatched before the burst
is pushed, so the fence owes nothing and lifts at once. The job's read is
accepted ahead of the burst and returns the old data, although the burst was
accepted before the job was dispatched.

Rule: the fence count must include every burst that the window has accepted
from the host, not only those pushed to a channel, or the window must not
accept a beat until it can push it in the same cycle.

Test: fill a channel's write queue and stall it, write one burst through the
window, post a fenced job that gathers that row, then release the queue. The
job must see the new data.

6.2 A write waits for every older read of its row
-------------------------------------------------

Counterexample (``order.m``, rule off): a gather read of row 0 is accepted,
then a window write to row 0. A fenced job starts a drain, and the write
issues before the read, which then returns data newer than its acceptance
position.

Rule: as interface section 7.2 states. No change.

Test: the row-update race test, with the write accepted after the read and a
drain forced by a fenced job before the read issues.

6.3 A condition-started drain must not end at the low watermark
---------------------------------------------------------------

Counterexample (``order.m``, drain ends at low watermark and writes have no
age cap): one write is queued and a fenced job waits. The drain starts and
ends in the same cycle because one write is not above the low watermark, and
the fence never lifts.

With the write age cap in place the same fault does not hang the channel. It
only delays the fence by the age cap, so a top-level test passes even with
the fault.

Rule: as interface section 7.2 states. No change.

Test: a fenced job behind one queued write with SCHED_AGE at its maximum
(65,535), which must complete in far fewer cycles than the age cap.

6.4 Same-cycle grants are checked against each other
----------------------------------------------------

Counterexample (``pick.m``, same-cycle check off): stage 1 keeps a row hit to
bank 0 in cycle n. The refresh manager forces bank 0 at the end of cycle n.
In cycle n+1 no piece is in progress, so the forced PRE is granted in slot 0,
and stage 2 grants the stale RD to bank 0 in slot 1, a read to a closed bank.
The ready bits cannot prevent it because they include only the previous
cycle's commands.

A second form appears when the age-cap hold is missing (finding 5). Stage 2
grants a RD to bank 0 in slot 0 and the row pick's PRE for an aged miss to
bank 0 in slot 1, because both were ready on the registered bits. The PRE
ends the piece that the RD has just started and breaks tRTP. When the RD is
the last burst of its piece and carries auto-precharge, the PRE goes to a
closed bank instead. Which of the two the search meets first depends on the
search order.

Rule: the arbiter checks each grant against the commands granted before it
in the same cycle. It grants no column command to a bank that it precharges or
refreshes in that cycle, and no PRE to a bank that gets a column command in
it. Interface section 9.5 should state this.

Test: a scheduler unit test that asserts ``bank_force`` on an open, idle bank
in the cycle after a row hit to it was queued.

6.5 The age-cap hold covers writes
----------------------------------

Counterexample (``pick.m``, hold for reads only): a write to row 1 of bank 0
passes the age cap while pieces to the open row 0 keep arriving. Each piece
restarts tRTP and a new piece starts as soon as one ends, so the PRE for the
write is never legal, and the write waits without bound.

Rule: interface section 7.2 should read "a bank that holds a request older
than the age cap for another row", covering writes as well as reads.

Test: a write to another row of a bank while back-to-back reads hit the open
row, checking that the write issues within the age cap plus a page miss.

6.6 A request older than the age cap issues during a drain
----------------------------------------------------------

Counterexample (``pick.m``, drain withholds aged reads): the queue holds a
read of row 0 (oldest), a write to row 1 and a read of row 1, all to bank 0,
with row 0 open. The second read waits on the write, so a drain starts. In
the drain the oldest read may not issue because no write waits on it, and
the write's PRE may not issue because a request hits the open row. Nothing
issues again.

Rule: a request older than the age cap is offered whatever the drain state,
as the first FR-FCFS rule of the architecture says.

Test: the three-request sequence above as a directed scheduler test.

6.7 A piece in progress continues during a drain
-------------------------------------------------

Counterexample (``pick.m``, piece held in a drain): a read of row 0 of bank 0
has issued its first burst. A write to row 1 and a read of row 1 arrive, the
read waits on the write, and a drain starts. The piece may not continue in
the drain because no write waits on it, and the write may not precharge the
bank because the piece is in progress. The refresh manager then forces bank
0, and it is never precharged.

Rule: the remaining bursts of a piece in progress are offered whatever the
drain state. Interface section 7.2 should say so next to the drain rules.

Test: start a two-burst read piece, then enqueue a write and a read to
another row of the same bank in the next cycle, and check that the piece
completes.

6.8 A forced bank takes no new piece
-------------------------------------

Counterexample (``pick.m``, forced bank takes new pieces): bank 0 is forced
while pieces to its open row keep arriving. Each RD restarts tRTP and the
next piece starts before tRTP has passed, so the forced PRE never becomes
legal. This is the steady row-hit case of the plan's review.

Rule: as interface section 7.2 states. No change.

Test: keep a steady stream of row hits to one bank, force its refresh, and
check that the PRE issues within the piece in progress plus tRTP.

6.9 Stage 2 masks the entry just issued
---------------------------------------

Counterexample (``pick.m``, no masks, tCCD_L of 3 tCK): a write issues from
entry 0 and a new read to another row arrives into entry 0 in the same cycle.
In the next cycle stage 2 still holds entry 0 as the bank group's candidate
and issues the new read to a row that is not open. Depending on what
arrives, the same stale pick shows as a burst out of order, a read to a
closed bank or a read that passes an older write to its row. With tCCD_L of 4 tCK the
bank group is never ready in the next cycle, so the masks change nothing,
but the timing table allows smaller values.

Rule: as architecture section 6 states. The masks must stay even though the
reset timing makes them redundant.

Test: a scheduler unit test with TIMING[tCCD_L] set to 3 that frees an entry
and refills it in the same cycle.

7. Questions for the specification
==================================

The points below need a decision in the interface specification.

* Which of a read piece and a write accepted in the same cycle is older
  (section 4). The reference model must use the same order.
* Section 7.2 names reads only in the age-cap hold (finding 5) and says
  nothing about a piece in progress or an aged request during a drain
  (findings 6 and 7).
* Section 9.4 counts window bursts at the push (finding 1), which does not
  give the fence of section 8.2.
* Section 9.5 should require same-cycle grants to be checked against each
  other (finding 4).
