==============================================
Evora-NMP Interface Specification
==============================================

.. contents::
   :depth: 2

1. Design
=========

Evora-NMP gathers INT4 embedding rows from engine-private LPDDR-class memory
and pools them into FP16 vectors. The host posts jobs in a descriptor ring in
host memory. Each job names a table, an offsets array, an index array, an
optional weight array and an output buffer. The engine reads the indices over
its AXI4 master, maps every row to a channel, bank, row and column, reads the
row record out of order, restores index order in the reorder buffer, checks
and corrects the record of a table with ECC, dequantizes and accumulates it, and writes one FP16 vector per bag and one
completion record per job back to host memory. Tables are written into engine
memory through an AXI4 slave window.

The whole engine runs on one clock (``i_clk``, 400 MHz) with one synchronous
active-low reset (``i_rst_n``). The device command clock runs at twice the
engine clock, so the PHY interface carries two command slots per engine cycle
and every timing value is given in device clocks (tCK = 1.25 ns).

2. Build parameters
===================

The top module ``evn_top`` takes the parameters below.

============== ========= ================ =========================================
Parameter      Default   Tested values    Meaning
============== ========= ================ =========================================
NUM_CHANNELS   4         1, 2, 4          memory channels
NUM_BANKS      16        8, 16            banks per channel, always four bank groups
RQ_DEPTH       64        16, 32, 64       read-queue entries (pieces) per channel
WQ_DEPTH       64        16, 32, 64       write-queue entries (bursts) per channel
ROB_KBYTES     32        8, 32            reorder-buffer capacity in KB
DIM_LIMIT      512       512              largest table dimension D
============== ========= ================ =========================================

The reorder buffer holds ``ROB_KBYTES * 32`` lines of 32 bytes, split evenly
into one partition per channel.

3. Ports
========

3.1 Clock, reset and interrupt
------------------------------

The clock and reset ports are listed below.

============ ===== ==========================================================
Port         Dir   Description
============ ===== ==========================================================
i_clk        in    engine clock, 400 MHz
i_rst_n      in    synchronous reset, active low
o_irq        out   level interrupt, OR of INT_STATUS and INT_ENABLE
============ ===== ==========================================================

3.2 AXI4-Lite register slave
----------------------------

The register port ``i_s_axil_*``/``o_s_axil_*`` is AXI4-Lite with a 16-bit
address and 32-bit data. Only aligned 32-bit accesses are defined. WSTRB is
ignored, so every write sets all four bytes. Writes to read-only or unmapped
offsets are ignored and reads of unmapped offsets return zero, both with OKAY.
AWPROT and ARPROT are not present.

3.3 AXI4 host master
--------------------

The host master ``o_m_axi_*``/``i_m_axi_*`` has a 64-bit address, 256-bit
data and 4-bit IDs. Every burst is INCR with AWSIZE and ARSIZE of 5 (32
bytes), and no burst crosses a 4 KB boundary. Reads carry descriptors,
offsets, indices and weights. Writes carry pooled vectors and completion
records. Read data may return out of order between IDs and may interleave
beat by beat across IDs. The master accepts any
amount of backpressure on every channel and any response code on every beat.

3.4 AXI4 table load window
--------------------------

The window ``i_s_axi_*``/``o_s_axi_*`` is an AXI4 slave with a 34-bit
address, 256-bit data and 4-bit IDs onto engine memory. Window address bits
above the build's memory size are ignored.

* A write must be INCR with AWSIZE of 5. WSTRB is the byte mask of each beat,
  so a partial beat updates only the strobed bytes of its 32-byte burst. The
  address is aligned down to 32 bytes.
* The write response is sent only after every beat of the write is in a
  channel write queue. Responses are in order of acceptance across all IDs.
* A write with another burst type or size, and every write whose address is
  taken before STATUS.INIT_DONE is set, is consumed and answered with SLVERR
  without touching memory.
* Every read is answered with SLVERR, ARLEN + 1 beats of zero data and RLAST
  on the last beat, without touching memory.

3.5 Decoded PHY
---------------

Each channel has one decoded PHY interface. The two command slots of an engine
cycle are two device clocks. Slot 0 is the earlier one. A command in slot
``s`` of engine cycle ``n`` is at device clock ``2n + s``. Every PHY output
is driven from a register, so a command reaches the ports in the engine cycle
after its grant and its write data one cycle after that.

==================== ===== ===============================================================
Port (per channel)   Dir   Description
==================== ===== ===============================================================
o_phy_cmd_valid[2]   out   slot holds a command
o_phy_cmd[2]         out   ``phy_cmd_t``: cmd, bg, ba, row, col, ap, tag
o_phy_wr_valid       out   write data for the WR issued in the previous engine cycle
o_phy_wr_data        out   256-bit burst data, byte 0 in bits 7:0
o_phy_wr_mask        out   32 byte enables, 1 writes the byte
i_phy_rd_valid       in    read data return
i_phy_rd_tag         in    tag of the RD that this data answers
i_phy_rd_data        in    256-bit burst data
==================== ===== ===============================================================

Command codes are ``cmd_e`` in ``evn_pkg``: NOP, ACT, RD, WR, PRE, PREAB,
REFAB, REFPB, SRE, SRX, PDE, PDX, MRW and RESET. ACT carries bg, ba and row.
RD and WR carry bg, ba, col (burst within the 2 KB page) and ap (auto
precharge). RD also carries a 10-bit tag. PRE and REFPB carry bg and ba. MRW
carries its mode register address in row bits 15:8 and its operand in row bits
7:0. At most one RD or WR is issued per engine cycle. The device returns read
data in RD order, each burst in one engine cycle, with its tag, after a latency
that the engine does not depend on. A return with no RD outstanding, or with a
tag other than that of the oldest outstanding RD, is a tag error.

4. Registers
============

4.1 Register map
----------------

All registers are 32 bits. Fields not listed read as zero. W1P bits act once
when written with 1 and read as zero. The register map is listed below.

=========== ================= ====== ===========================================================
Offset      Name              Access Fields
=========== ================= ====== ===========================================================
0x0000      ID                RO     0x45564E31
0x0004      VERSION           RO     0x00010000
0x0008      CTRL              RW     0 ENABLE, 1 INIT_START (W1P), 2 ABORT (W1P), 3 CLEAR (W1P)
0x000C      STATUS            RO     0 INIT_DONE, 1 BUSY (a descriptor being fetched or
                                     waiting for dispatch, or a dispatched job not
                                     completed), 2 HALTED, 3 ABORTING
0x0010      INT_STATUS        W1C    0 JOB_DONE, 1 RING_ERROR, 2 DRAM_ERROR
0x0014      INT_ENABLE        RW     same bits as INT_STATUS
0x0018      ERROR             W1C    0 DESC_READ, 1 CQ_WRITE, 2 TAG, 3 LAG
0x001C      BUILD             RO     7:0 channels, 15:8 banks, 23:16 read-queue depth, 31:24 ROB KB
0x0020      RING_BASE_LO      RW     ring base bits 31:6 (bits 5:0 read as zero)
0x0024      RING_BASE_HI      RW     ring base bits 63:32
0x0028      RING_SIZE         RW     15:0 entries, 2 to 65,535
0x002C      RING_HEAD         RO     15:0 next entry the engine fetches
0x0030      RING_TAIL         RW     15:0 entry after the last one posted
0x0040      CQ_BASE_LO        RW     completion queue base bits 31:5
0x0044      CQ_BASE_HI        RW     completion queue base bits 63:32
0x0048      CQ_SIZE           RW     15:0 entries, 2 to 65,535
0x004C      CQ_HEAD           RW     15:0 next entry the host reads
0x0050      CQ_TAIL           RO     15:0 next entry the engine writes
0x0100      MASK_CH0..1       RW     16:0 row-bit mask of channel bits 0 and 1 (0x0100, 0x0104)
0x0108      MASK_BG0..1       RW     16:0 row-bit mask of bank-group bits 0 and 1
0x0110      MASK_BA0..1       RW     16:0 row-bit mask of bank bits 0 and 1
0x0200      REF_CTRL          RW     0 enable, 2:1 mode (0 all-bank, 1 per-bank, 2 round-robin
                                     per-bank, 3 reserved), 7:4 postpone, 11:8 pull-in,
                                     16:12 fallback threshold, 24 self-refresh request
0x0204      REF_IDLE          RW     15:0 power-down idle cycles, 31:16 self-refresh idle cycles
0x0208      SCHED_AGE         RW     15:0 age cap in engine cycles
0x020C      SCHED_WMARK       RW     6:0 high watermark, 14:8 low watermark
0x0210      HIST_CTRL         RW     3:0 latency bin width as log2 of engine cycles
0x0214      REF_LIMITS        RO     7:4 postpone, 11:8 pull-in, 16:12 fallback threshold in
                                     force: postpone 1 to 8, pull-in up to 8 and in per-bank
                                     mode at least 2 - postpone, threshold as written (7.4)
0x0400+4i   TIMING[i]         RW     15:0 value in tCK, at most 1,023 except tREFI,
                                     ``timing_e`` order
0x0800+8i   INIT[i] word 0    RW     3:0 cmd, 5:4 bg, 7:6 ba, 13:8 col, 31:16 delay in tCK
0x0804+8i   INIT[i] word 1    RW     16:0 row
0x0900      INIT_LEN          RW     5:0 entries, 0 to 32
0x1000+16t  TABLE[t].BASE_LO  RW     table base bits 31:5 in engine memory
0x1004+16t  TABLE[t].BASE_HI  RW     1:0 table base bits 33:32
0x1008+16t  TABLE[t].ROWS     RW     row count
0x100C+16t  TABLE[t].GEOM     RW     9:0 D, 25:16 stride in 32-byte units, 31 ECC record (5.5)
0x2000      CYCLES_LO, _HI    RO     64-bit cycle count since CLEAR or reset
0x2008      ECC_CORRECTED     RO     words corrected by the check stage (5.5)
0x200C      ECC_UNCORRECTED   RO     rows found uncorrectable by the check stage (5.5)
0x2100+256c CHAN[c] counters  RO     +0x00 bursts, +0x04 postponed, +0x08 forced,
                                     +0x0C REFab (init-table REFABs included), +0x10 REFpb,
                                     +0x14 tag errors (3.5), +0x40+4b largest owed count of
                                     bank b since reset or CLEAR (at least 0), +0x80+4i read
                                     latency histogram bin i (0 to 15)
=========== ================= ====== ===========================================================

4.2 Reset values
----------------

Every register resets to zero except those below. The timing table resets to
the device of section 7.3, so a test can skip programming it.

================== ==================================================================
Register           Reset value
================== ==================================================================
REF_CTRL           enable 1, all-bank mode, postpone 8, pull-in 8, fallback 4
REF_LIMITS         postpone 8, pull-in 8, fallback 4 (values in force of REF_CTRL)
REF_IDLE           0 (power-down and self-refresh on idle are off)
SCHED_AGE          256
SCHED_WMARK        high 48, low 16
HIST_CTRL          4 (bins of 16 cycles)
TIMING             section 7.3
================== ==================================================================

4.3 Counters
------------

Every counter is 32 bits, saturates at its maximum and is cleared by reset and
by CTRL.CLEAR. CTRL.CLEAR acts in the cycle in which BVALID of its write rises,
and a command that reaches the PHY ports from the second cycle after that cycle
is counted. The read latency histogram of a channel counts read pieces.
A piece's latency is the number of rising edges of ``i_clk`` after the edge at
which the channel accepts the piece into its read queue, up to and including
the edge at which ``i_phy_rd_valid`` returns the piece's last burst (tag of its
start line plus its burst count minus one). A latency ``L`` falls in bin ``min(L >> W, 15)``,
where ``W`` is HIST_CTRL's bin width, so bin 15 holds every latency of
``15 << W`` cycles or more. Latency is measured modulo 65,536 cycles, so a
piece held longer, for example by a self-refresh request that stays set, is
counted in the bin of its latency modulo 65,536. A piece is counted at the
return of its last burst, and it appears in the bins five cycles after that
return. A piece whose last burst returns after the cycle in which CTRL.CLEAR
acts is counted, even if it was accepted before. A change of HIST_CTRL applies
to pieces returned from the next cycle.

5. Data formats
===============

5.1 Table descriptor
--------------------

A table descriptor is four registers (section 4.1). D is 32 to 512 in steps
of 32. GEOM bit 31 selects the ECC record of section 5.5, and a table without
it holds the plain record of section 5.4. The stride is in 32-byte units and
must be at least the record's burst count, ``ceil((4 + D/2) / 32)`` for a
plain record and ``ceil((4 + D/2) / 28)`` for an ECC record. A table whose fields break these rules, or
whose row count is zero, gives a descriptor error to every job that names it.

5.2 Job descriptor
------------------

A ring entry is 64 bytes, little endian, at ``RING_BASE + 64 * entry``.

======== ====== ==================================================================
Bytes    Name   Description
======== ====== ==================================================================
0-3      CTRL   5:0 table id, 8 weighted, 9 abort policy (0 skip, 1 abort), 10 fence
4-7      BAGS   number of bags
8-15     OFFS   offsets array address, 4-byte aligned, BAGS + 1 entries of 32 bits
16-23    IDX    index array address, 4-byte aligned, 32-bit indices
24-31    WGT    weight array address, 2-byte aligned, one FP16 per index position
32-39    OUT    output address, 32-byte aligned
40-43    TAG    job tag, returned in the completion record
44-63    --     reserved, ignored
======== ====== ==================================================================

Bag ``b`` holds index positions ``OFFS[b]`` to ``OFFS[b+1] - 1``. The weight
of position ``p`` is ``WGT[p]`` in weighted mode and 1.0 otherwise. The weight
array is read only in weighted mode. The pooled vector of bag ``b`` is written
as D FP16 values at ``OUT + 2 * D * b``.

A descriptor error is reported, with nothing written, when the table id
names an invalid table (5.1) or when an address is misaligned. The weight
address is checked only in weighted mode. A job with zero bags and a valid
table completes at once with status OK.

5.3 Completion record
---------------------

A completion record is 32 bytes at ``CQ_BASE + 32 * entry``.

======== ============ =================================================================
Bytes    Name         Description
======== ============ =================================================================
0-3      STATUS       3:0 status code, 8 skipped indices present (SKIPS not zero),
                      9 vector write error, 10 uncorrectable rows skipped
4-7      TAG          job tag from the descriptor
8-11     BAGS         number of bags written, always a prefix 0 to BAGS - 1
12-15    FIRST_SKIP   position of the first skipped index, 0xFFFFFFFF if none
16-19    SKIPS        number of skipped indices
20-23    ABORT_POS    position of the failing index or bag (below), 0xFFFFFFFF if none
24-27    RING_INDEX   ring entry of the job
28-31    --           zero
======== ============ =================================================================

Status codes are listed below.

==== =============== ==========================================================
Code Name            Meaning and ABORT_POS
==== =============== ==========================================================
0    OK              every bag written
1    ABORT_INDEX     out-of-range index under the abort policy, index position
2    ABORT_READ      error response on an offset, index or weight read, the
                     first index position of the job (or bag, for an offset)
                     that the failed beat covers
3    ABORT_BAG       decreasing offset or a bag over 65,535 indices, bag number
4    DESC_ERROR      bad descriptor, nothing written, ABORT_POS 0xFFFFFFFF
5    HOST_ABORT      ended by CTRL.ABORT, ABORT_POS 0xFFFFFFFF
6    ABORT_ECC       uncorrectable row under the abort policy, index position
==== =============== ==========================================================

5.4 Row record
--------------

A row record holds the FP16 scale ``s`` in bytes 0 and 1, the FP16 bias ``b``
in bytes 2 and 3, and D unsigned 4-bit values from byte 4. Element 2i is the
low nibble and element 2i+1 the high nibble of byte 4 + i. The record of row
``r`` starts at burst address ``base + r * stride`` and takes
``ceil((4 + D/2) / 32)`` bursts. Padding is never read.

5.5 ECC row record
------------------

LPDDR-class channels carry no ECC pins, so a table with the ECC bit holds
check bits inline in each record. The record's 8-byte words each hold seven
bytes of the plain record of section 5.4 followed by one check byte, so plain
byte ``p`` is stored at byte ``p + floor(p / 7)`` of the record, and the
record takes ``ceil((4 + D/2) / 28)`` bursts (three at D = 128, five at
D = 224, ten at D = 512). Word ``w`` is checked when ``7w`` is below the
plain record length ``4 + D/2``. The data bytes of the last checked word at
or beyond that length are taken as zero by the code, whatever is stored, and
the words after it are padding and are never checked. Because every check
byte lies in its own word's burst, a window write of whole bursts changes
data and check bits together. Software writes the check bytes with the
record through the load window.

The code is a (64,56) Hsiao code. Data bit ``i`` of a word is bit ``i mod 8``
of its data byte ``floor(i / 8)``, and check bit ``j`` is bit ``j`` of the
word's byte 7. The column of data bit ``i`` is the ``i``-th 8-bit value of
weight three in increasing order (0x07, 0x0B, 0x0D, ... 0xE0), and the
column of check bit ``j`` has bit ``j`` alone. Check bit ``j`` is the even
parity of the data bits whose column holds bit ``j``, listed below.

========= ===============================================================
Check bit Data bits covered
========= ===============================================================
0         0 1 2 4 5 7 10 11 13 16 20 21 23 26 30 35 36 38 41 45 50
1         0 1 3 4 6 8 10 12 14 17 20 22 24 27 31 35 37 39 42 46 51
2         0 2 3 5 6 9 11 12 15 18 21 22 25 28 32 36 37 40 43 47 52
3         1 2 3 7 8 9 13 14 15 19 23 24 25 29 33 38 39 40 44 48 53
4         4 5 6 7 8 9 16 17 18 19 26 27 28 29 34 41 42 43 44 49 54
5         10 11 12 13 14 15 16 17 18 19 30 31 32 33 34 45 46 47 48 49 55
6         20 21 22 23 24 25 26 27 28 29 30 31 32 33 34 50 51 52 53 54 55
7         35 36 37 38 39 40 41 42 43 44 45 46 47 48 49 50 51 52 53 54 55
========= ===============================================================

The syndrome of a word is its stored check byte XOR the check byte computed
from its data. Its meaning is given below.

================= ================================================================
Syndrome          Meaning
================= ================================================================
zero              no error
weight one        error in the check bit, data used as stored, word corrected
weight three      error in the data bit with that column, which is flipped,
                  word corrected
weight 2, 4, 6, 8 uncorrectable (two bits, or more)
weight 5 or 7     uncorrectable (no column has that value)
================= ================================================================

A row is uncorrectable when any of its checked words is. A corrected word
changes nothing that the host sees except ECC_CORRECTED, which counts every
checked word with a syndrome of weight one or three, also in a row that
another word makes uncorrectable. An uncorrectable row
is handled by the job's error policy (section 8.3) and counted once in
ECC_UNCORRECTED. Both counters count the words and rows of every ECC row that
the check stage checks, that is every row of a job up to and including an
uncorrectable row that aborts it, and any row drained after a host abort. The
rows of a job still in flight after its uncorrectable row are read and
discarded unchecked. The counters are 32 bits, saturate, and are
cleared by reset and by CTRL.CLEAR.

6. Arithmetic
=============

For a row with weight ``w`` (1.0 in plain-sum mode) the engine forms
``a = w * s`` and ``c = w * b`` in FP32, where both are exact. Each element
contributes ``t = a * q + c``. Terms are added with no rounding into a
fixed-point accumulator with its least significant bit at 2^-48 and enough
integer bits for 65,535 terms. At the end of the bag the exact sum is rounded
once to FP16, round to nearest even, with subnormal results and overflow to
infinity. An exact zero gives +0.0, so an empty bag gives +0.0 in every
element. A sum that is not zero but rounds to zero keeps its sign, so a tiny
negative sum gives -0.0 (0x8000).

Special values follow IEEE rules through per-element flags. A term is NaN
when ``s``, ``b`` or ``w`` is NaN, when ``w * s`` or ``w * b`` multiplies an
infinity by zero, when ``a`` is infinite and ``q`` is 0, or when an infinite
``a * q`` meets an infinite ``c`` of the other sign. An
element whose terms include a NaN, or infinities of both signs, is the
canonical quiet NaN 0x7E00. Otherwise an element with infinite terms of one
sign is that infinity. Because nothing is rounded before the end, the result
does not depend on row order or on how rows are split between the pipes.

7. Memory channel
=================

7.1 Address map
---------------

A device address is a 32-byte burst address. Its fields from the least
significant bit are column (6 bits), channel (log2 NUM_CHANNELS), bank group
(2), bank within group (log2 of NUM_BANKS / 4) and row (17). Each channel,
bank-group and bank bit is XORed with the parity of the row bits selected by
its own mask register. Bits of a field that the build does not have are
ignored. The window and the gather path use the same mapping.

A record that crosses a 2 KB page is split into two pieces, each one channel,
bank and row with consecutive columns. The first piece ends at column 63, and
the second starts at column 0 of the next burst address.

7.2 Scheduling rules
--------------------

Every access to one DRAM row is performed in the order in which the channel
accepted it. A write burst and a read piece accepted in the same cycle are
taken as the write first. A read piece is never split by a write that was accepted after
it, and a read piece accepted after a write to its row returns the written
data. Accesses to different rows may be performed in any order. A request is past
the age cap once its age in engine cycles has reached SCHED_AGE, so a
SCHED_AGE of 65,535 still ages every request.

Write drain starts when the write queue reaches the high watermark and then
ends at the low watermark. A drain also starts when the read queue is empty,
when a queued read waits on an older write to its row, or when a fenced job is
waiting, and then runs until that condition has cleared, whatever the count.

A drain issues its writes without read-write turnarounds. Only two kinds of
read are issued during a drain: the remaining bursts of a piece in progress,
and a read that a queued write must wait for because the read was accepted
earlier and targets the write's row. Every other read waits for the drain to
end, including one older than the age cap. A drain holds reads past the age
cap back for at most the drain hold of 8 * WQ_DEPTH engine cycles (512 in
the default build). These cycles are counted while a drain is on and a read
past the age cap is queued. When the count reaches the drain hold, the reads
past the age cap at that moment are marked. Until every marked read has
issued, reads past the age cap are offered in a drain as outside it, ahead
of the drain's writes, and the count stays at zero. It then counts again
from zero. The count also restarts whenever no queued read is past the age
cap. It is not cleared when a drain ends, so it adds up over every drain
between two restarts. Reads that age later are younger than every marked read, so a read waits
for the drain hold at most once after it passes the age cap. A watermark
drain that meets a full queue of aged reads therefore issues its writes down
to the low watermark without a turnaround as long as the count has not
reached the drain hold. A drain fed with writes as fast as it issues them
delays aged reads by the drain hold at most.

A bank that the refresh manager forces, or that holds a read or write older
than the age cap for another row, completes only the piece in progress, whose
remaining bursts are offered ahead of every other column command. Every other
column command to that bank is held until it has been precharged. Where
several aged requests wait for different rows of one bank, the oldest is
served first. During a drain that holds reads back, the reads that it holds
take no part in this rule, except in a bank that also holds a read that a
write waits for, and in the bank of the oldest request of the channel when
that is a read. There the rule applies as outside a drain, and a row that the
oldest request hits is not closed, so the drain's writes to such a bank can
wait for the drain hold. A write older than the age cap is offered whether or
not a drain is on. A read piece is issued with auto-precharge on its last
burst unless another queued read or write hits the same row. A piece in
progress is never held by a drain.

A bank group carries one read piece in progress at a time. When the oldest
request of the channel is a read past the age cap, the remaining bursts of
the piece in progress in its bank group are also offered ahead of every other
column command. The read then waits for the bursts of that piece, not for
the commands of younger requests in other bank groups.

A read or write is issued (the last burst of a read piece) within B engine
cycles of its acceptance, not counting the cycles from SRE to SRX and from PDE
to PDX. Timing values are in tCK, two to an engine cycle, and divisions round
up unless stated otherwise::

    B      = SCHED_AGE + S + 8 * WQ_DEPTH + R + X
    S      = ((RQ_DEPTH + 1) * tPIECE + WQ_DEPTH * tWRITE) / 2 + 8
    tPIECE = max(tRC, tRP + max(tRAS, tRCD + (N - 1) * tCCD_L + tRTP))
    tWRITE = max(tRC, tRP + max(tRAS, tRCD + tWR))
    R      = (n * tREF + f * tREFab) / 2
    X      = s * tEXIT + d * (tXP / 2)
    a      = floor(2 * (B + D) / tREFI) + 1
    n      = a + P + Q
    f      = a + 1 when a < P + Q, otherwise 2 * a

B is the smallest value that meets these terms, so the refreshes that fall in
the cycles of every term, the power-state terms included, are counted.

The service term S covers the requests accepted ahead of the request once it
is past the age cap, each taken as a row miss in the request's own bank, and
one more piece for the row cycle in progress when it ages. N is the burst
count of the largest record of either format, ceil((4 + DIM_LIMIT / 2) / 28)
for the ECC record, which is 10. The 8 cycles cover the pick pipeline. The third term is the drain hold.

The refresh term R counts every refresh that covers the request's bank
within its wait. Each costs tREF, which is tREFab = tRPab + tRFCab for a
REFAB and tRP + tRFCpb for a REFPB. The bank accrues at most a refreshes in
the wait, and its owed count can fall by at most P + Q, the postpone limit
plus the pull-in limit in force (section 7.4), so n bounds the refreshes paid
from its ledger. In round-robin mode P + Q is replaced by one, for a refresh
that accrued just before the wait.

The term f counts the fallback REFABs of per-bank mode and is zero in the
other modes. A fallback REFAB that finds the bank at the pull-in floor is not
paid from its ledger, so these are counted apart, each at the REFAB cost, and
n is taken at the REFPB cost. Two counts hold, whatever the fallback
threshold. The bank forced for the last fallback in the wait owed at most P
when the wait began, and while a bank accrues fewer than P + Q times it
cannot rise from the floor to P, so when a is less than P + Q that bank was
paid by every earlier fallback, and at most a fallbacks precede the last one.
For any a, the first and the third of three successive fallbacks are at least
tREFI apart (section 7.4), so at most 2 * a fallbacks fall in the wait. The
second count rests on P + Q of two or more, which the limits in force of
per-bank mode always meet. The ledger does not count a REFAB at the floor
instead. A device credits at most eight pulled-in refreshes, the largest
pull-in limit, so at that limit a ledger taken below the floor would show one
refresh less than the device owes.

The term X covers the power states that the request is queued through, with
s SRX and d PDX in its wait. Each SRX adds tEXIT = (tRPab + tXSR + tRFCab) / 2
engine cycles for the PREAB ahead of SRE, the wait after SRX and the exit
refresh, and each PDX adds tXP / 2. With the reset timing table tEXIT is 293
cycles and a PDX adds 3. The ledger stops in self-refresh but runs in
power-down, so the D cycles from PDE to PDX in the wait count towards a,
although they are not part of B.

The bound holds for every value of REF_CTRL and SCHED_AGE and for every timing
table within the limits of section 7.3. It is finite on those tables on which
refresh leaves room for other commands (section 7.4), because R then grows
more slowly than B. The table below gives the terms for the reset timing table
(tPIECE = 72 tCK, tWRITE = 58 tCK), the reset SCHED_AGE of 256 and the reset
postpone and pull-in limits of 8, in engine cycles for the default build, for
a wait with no power state.

=================== ======= ======== ======= ======= ======= ==============
Refresh mode        S       Hold     n       f       R       B
=================== ======= ======== ======= ======= ======= ==============
All-bank            4,204   512      22      0       3,267   8,239
Per-bank            4,204   512      21      6       2,519   7,491
Round-robin         4,204   512      5       0       388     5,360
=================== ======= ======== ======= ======= ======= ==============

With the same settings, a wait through one or two self-refresh stays has the
bound below. Two stays in per-bank mode add an accrual to the wait, so n
becomes 22 and f becomes 7.

=================== =============== ===============
Refresh mode        B, one SRX      B, two SRX
=================== =============== ===============
All-bank            8,532           8,825
Per-bank            7,784           8,303
Round-robin         5,653           5,946
=================== =============== ===============

The age of a request stops at 65,535 engine cycles. While B is below that,
only a power state can hold a request so long (a self-refresh request that
stays set, for example). When requests at that age meet, the oldest read of
the read queue and the oldest write of the write queue go ahead of the
others, the write ahead of the read, and within one bank a write goes ahead
of a read. This order applies only among requests that may issue. A request
that waits on an older access to its row may not, so accesses to one DRAM row
keep their acceptance order at every age. The order is otherwise free.

7.3 Timing parameters
---------------------

Each timing value is the minimum number of device clocks between the two
commands named, both counted at their slots. The reset values are the test
device, with a page miss (tRP + tRCD + read latency) near 50 ns.

========= ======== ===================================================== =======
Index     Name     From, to                                              Reset
========= ======== ===================================================== =======
0         tRCD     ACT to RD or WR, same bank                            15
1         tRP      PRE to ACT or REFPB, same bank, and to REFAB          15
2         tRAS     ACT to PRE, same bank                                 34
3         tRC      ACT to ACT, same bank                                 48
4         tRTP     RD to PRE, same bank                                  6
5         tWR      WR to PRE, same bank (WR with ap likewise)            28
6         tRRD     ACT or REFPB to ACT or REFPB, any two banks           4
7         tFAW     window holding at most four ACT or REFPB              20
8         tCCD_S   RD to RD or WR to WR, different bank groups           2
9         tCCD_L   RD to RD or WR to WR, same bank group                 4
10        tWTR_S   WR to RD, different bank groups                       10
11        tWTR_L   WR to RD, same bank group                             16
12        tRTW     RD to WR, any bank                                    8
13        tRFCab   REFAB to any command but NOP                          280
14        tRFCpb   REFPB to ACT or REFPB, same bank                      140
15        tpbR2pbR REFPB to REFPB, different banks                       72
16        tRPab    PREAB to ACT, REFAB or REFPB                          17
17        tXP      PDX to any command                                    6
18        tXSR     SRX to any command                                    288
19        tCKE     PDE to PDX                                            6
20        tSR      SRE to SRX                                            12
21        tMRW     MRW to any command                                    8
22        tREFI    all-bank refresh interval                             3120
========= ======== ===================================================== =======

tRRD is at most 6 tCK, tFAW at most 30 tCK and tREFI at least 1,024 tCK.

An auto-precharge starts at the later of tRTP after the RD (tWR after the WR)
and tRAS after the bank's ACT, and the bank may be activated tRP after that.
A command to a bank in refresh, in power-down or in self-refresh, other than
the exit command, is illegal. ACT needs the bank closed, RD, WR and PRE need
it open (PRE to a closed bank is illegal), and REFPB and REFAB need the bank,
or every bank, closed.

7.4 Refresh
-----------

Every bank has a ledger of owed refreshes. A bank accrues one owed refresh per
tREFI. In all-bank mode every bank accrues at the end of each interval, and in
per-bank modes bank ``k`` accrues ``k * tREFI / NUM_BANKS`` after its start.
The first interval starts with the ledger (section 7.5). A REFPB pays one for
its bank and a REFAB pays one for every bank. All-bank mode refreshes with
REFAB only, so one REFAB per tREFI keeps the ledger level. The owed count
rises to at most the postpone limit and falls to at least minus the pull-in
limit, and saturates at that floor. When a bank reaches the postpone limit its
refresh is forced. In per-bank mode, when more banks are forced at once than
the fallback threshold, the manager falls back to PREAB and REFAB. A forced
bank is blocked for new activates, closed once its piece in progress ends, and
refreshed before any other command.

The manager works with the limits in force, which REF_LIMITS shows, while
REF_CTRL reads back the values written. Every rule of this specification that
names the postpone limit P, the pull-in limit Q or the fallback threshold means
its value in force. The values in force are formed from REF_CTRL as listed
below. The mode and the limits are changed only while refresh does not run
(before the init sequence starts it, or with the enable at 0), because a lower
pull-in floor would find banks below it.

=================== ================================================================
Limit               Value in force
=================== ================================================================
Postpone limit P    The value written, raised to 1 and capped at 8
Pull-in limit Q     The value written, capped at 8, and in per-bank mode (not in
                    round-robin mode) raised to 2 - P when it is below that
Fallback threshold  The value written
=================== ================================================================

A postpone limit of 0 would force a refresh that is not yet owed. Above 8 the
ledger could owe more than the device's debt limit, or hold more pulled-in
refreshes than the device credits. In per-bank mode P + Q is at least two, so a
fallback REFAB takes every bank that owed P - 1 to P - 2, and the next fallback
needs a further accrual of a bank that owed P at this one. Of three successive
fallbacks the first and the last are therefore at least tREFI apart, whatever
the threshold. With P + Q of one, as with a
postpone limit of 1 and a pull-in limit of 0, each REFAB would leave every
bank at the floor where it stood, every accrual (one per tREFI / NUM_BANKS) could force a
fallback, and the REFABs would follow each other with no room for an activate.

With these values the channel meets every refresh deadline and every read and
write issues within the wait bound of section 7.2, for every value of REF_CTRL
and SCHED_AGE and for every timing table within the limits of section 7.3 on
which refresh leaves room for other commands. That condition is tREFab <
tREFI / 2 in all-bank mode, tREFpb + 2 * tREFab < tREFI / 2 in per-bank mode
and tREFpb < tREFI / 2 in round-robin mode, with the refresh costs of section
7.2, and NUM_BANKS * tpbR2pbR < tREFI / 2 in both per-bank modes. The reset
timing table gives 297, 749 and 155 tCK, and 1,152 at 16 banks, against 1,560.

Round-robin mode is the strict bank-order refresh of a standard device, used
as the baseline in "Improving DRAM Performance by Parallelizing Refreshes with
Accesses" (its description of per-bank refresh). It refreshes the banks in
bank order, each as soon as its refresh accrues, and waits only for the
bank's piece in progress. It never postpones or falls back, and pulls in only
ahead of self-refresh.

The order names one bank. At a bank that owes a refresh it issues one REFPB
and then moves to the next bank. It waits at a bank that owes nothing only
while that bank is the next to accrue and no bank owes a refresh. At any
other bank that owes nothing it moves on by one bank per cycle, except in the
cycle of an accrual and the cycle after it. A forced refresh, a refresh ahead
of self-refresh and the exit refresh pay banks out of this order, and the
order then runs through the banks that still owe, in bank order, until it
stands at the next bank to accrue with no bank owing.

The device checks refresh lag independently of the ledger. From the last MRW
of the init sequence, each bank's debt rises by one at every tREFI boundary
and falls by one for each refresh that covers it, to at least -8. The debt
keeps rising in self-refresh, where the device refreshes every bank once for
each full tREFI since SRE, so a stay shorter than tREFI may hold no refresh. A
debt above 8 is a missed deadline. A table without an MRW starts the count
when the sequence ends.

Self-refresh and power-down follow the rules below. Power-down entry is
allowed only when every bank owes at most the postpone limit minus two and no
forced refresh is pending. Self-refresh entry has the same condition, except
that in per-bank modes a bank that has not yet accrued in the current interval
counts as owing one more. The interval starts at the accrual of bank 0, and
the device's tREFI boundary can fall before such a bank's own accrual, so the
device can owe it one more than the ledger shows. With 16 banks and a tREFI of
3120 tCK, for example, bank 15 counts one more from the accrual of bank 0 until
its own accrual 2925 tCK later. A self-refresh request takes precedence over
every refresh that is not forced, so the manager refreshes only the banks above
the entry level, counted in this way, and then enters, with the other banks
still owing what they owe. A request is not served when the postpone limit
plus the pull-in limit is less than two in all-bank mode or less than three in
per-bank modes.

The accrual timer stops from the cycle after SRE through the SRX cycle and
then resumes where it stood. The ledger therefore does not accrue in
self-refresh, and the next bank to accrue after SRX is the bank that was next
at SRE. Power-down is entered after REF_IDLE's idle time with no queued work,
once no refresh is left to pull in. It is left on new work, on a self-refresh
request, and as soon as any bank owes the postpone limit minus one. The
ledger and its timer keep running in power-down, so a bank that has not yet
accrued needs no extra count there.

An entry on the idle time (PDE, or SRE without a request) is placed on the PHY
interface in engine cycle t only when no read piece or write burst accepted at
the channel's queue inputs in cycle t - 1 or earlier is still waiting to
issue. An entry that such work meets is withdrawn. Work accepted in cycle t
itself arrives after the entry and is served after the exit.

Each self-refresh exit (SRX) adds one owed refresh to every bank, because the
device's own refresh timer is not visible and a short stay may hold no
refresh. Every bank is closed at the exit, so this debt is paid by one REFAB,
the exit refresh, in every refresh mode. The exit refresh is the first command
after SRX other than NOP. It is offered a few cycles after SRX and issued when
tXSR and the other timing rules allow. No ACT is issued to any bank from the
SRX until the exit refresh has been issued, and it is offered with the forced
flag. Queued work, a self-refresh request, a power-down and a forced refresh
of any bank all wait for it. The exit refresh pays one for every bank as any
REFAB does, so each bank owes what it owed at SRE plus the accruals since SRX.
A bank that reaches the postpone limit between SRX and the exit refresh (one
that had already accrued in its interval, entered at the limit minus two and
accrues again during tXSR) is forced, and it is paid by the exit refresh with
no REFPB or PREAB of its own. The exit refresh counts as a forced refresh only
when a bank is at the postpone limit as it is issued. In round-robin mode the
order then catches up in two rounds. In the first, it runs from the bank
where it stands and refreshes only the banks that owed a refresh at the exit
refresh, passing over every bank that accrues after that refresh. Once none
of those banks owes, the rule above applies, so the banks that accrued
meanwhile are refreshed in bank order and the order ends at the next bank to
accrue. The catch-up takes one REFPB for each bank owing at the exit refresh
and one for each accrual before it ends. On an idle channel the k-th REFPB of
the catch-up is issued within tRFCab + k * tpbR2pbR + 64 tCK of the exit
refresh, and every later accrual is met by its REFPB within 64 tCK. A channel
whose refresh is disabled owes no exit refresh.

7.5 Init sequence
-----------------

Writing CTRL.INIT_START runs the INIT_LEN entries of the init table on every
channel, in order, in slot 0. Each entry's command is issued and is followed
by that entry's delay in tCK before the next entry. A NOP entry issues nothing
and only waits its delay. STATUS.INIT_DONE is set when every channel has
finished. No ACT, RD or WR is issued before that.

Refresh starts at the last MRW of the table, because the device counts its
refresh debt from that command (section 7.4). The refresh ledger starts at
zero owed in the engine cycle in which that MRW is issued, and its intervals
run from there, so a wait of any length after the last MRW is refreshed as
idle time after the sequence would be. In every wait from the last MRW on,
that MRW's own delay included, the refresh manager issues PRE, PREAB, REFPB and REFAB
under the rules of section 7.4. Power-down and self-refresh are not entered
before the channel has finished the sequence, and until then a self-refresh
request holds back no refresh. An entry whose delay has passed
comes first. No refresh command is issued while it is due, and it is issued
no sooner than floor((m + 2) / 2) + 1 engine cycles after the last refresh
command, where m is the largest of tRP, tRPab, tRRD, tFAW, tRFCab, tRFCpb and
tpbR2pbR. Refresh can therefore lengthen the sequence. Refresh commands held
in the table are not paid into the ledger. A table without an MRW starts the
ledger when the sequence ends.

8. Jobs, ordering and errors
============================

8.1 Normal operation
--------------------

While CTRL.ENABLE is set the engine fetches ring entries from RING_HEAD up to
RING_TAIL. Up to four jobs are in flight. Jobs complete in ring order, and
each completion record is written at CQ_TAIL only after every vector write of
its job has its response. The engine never writes a completion record into an
entry the host has not consumed, so it waits while
``(CQ_TAIL + 1) mod CQ_SIZE == CQ_HEAD``. CQ_TAIL advances when the record's
write response arrives, and INT_STATUS.JOB_DONE is set when that response is
OKAY.

8.2 Outcomes where requests meet
--------------------------------

The outcomes below hold wherever two requests meet on one address or
resource.

* Row updates against gathers. A gather row read and a window write of the
  same DRAM row are performed in the order in which the channel accepted them.
  A row record that lies in one DRAM row is read either wholly before or
  wholly after any one write burst to it. On a table with ECC a gather that
  races a write of whole bursts therefore sees each burst old or new, with no
  false error. Which of two racing requests is
  accepted first is not defined. Software that needs a gather to see a
  whole update uses the fence.
* The fence. A job with the fence bit enqueues no row until every window
  burst pushed to a channel write queue before the job was dispatched has
  been issued to DRAM. A window write is answered only after all its bursts
  have been pushed, so a write whose response was sent before the descriptor
  was fetched is visible to the job.
* Two window writes to one burst. They are performed in acceptance order,
  and the later one wins the bytes both strobe.
* Concurrent jobs. Jobs only read engine memory, so they do not interact.
  Their vectors may be written in any interleaving, but each completion record
  follows every vector of its job and records follow ring order.
* Output buffers that overlap. Vector writes of one job are issued in bag
  order. The order of writes from different jobs is free.

8.3 Errors
----------

The errors below are handled as stated. An error that aborts a job stops it at
the failing bag, and only the bags before that bag are written, so BAGS in the
completion record says exactly which vectors are valid. A vector write error
does not abort the job. When an error response covers several positions,
ABORT_POS is the first position of the job that the failed beat covers. When
several errors fall in one bag, an offset-read error is taken first, then a
decreasing offset or an over-long bag, then the positions of the bag in order.
FIRST_SKIP and SKIPS count the skips before ABORT_POS, including those in the
aborted bag.

Every error is settled in index order, whether the fetcher finds it or the
check stage finds it at release, and the first error by index position wins.
The fetcher emits no row at or after its own error, so an uncorrectable row
always precedes the fetcher's error and its outcome replaces the fetcher's.
Under the skip policy an uncorrectable row adds to SKIPS and FIRST_SKIP as a
skipped index does and sets status bit 10. Under the abort policy the job
ends with ABORT_ECC at the row's position, and the fetcher is told to stop
the job to save bandwidth.

=========================================== =====================================================
Case                                        Outcome
=========================================== =====================================================
index not below the row count, skip policy  row contributes nothing, bag continues, FIRST_SKIP and
                                            SKIPS report it
index out of range, abort policy            ABORT_INDEX from the bag holding the index
error response on an offset or index read,  ABORT_READ from the first bag whose bounds or rows the
or on a weight read in weighted mode        failed beat covers, under either policy
uncorrectable ECC row, skip policy          row contributes nothing, bag continues, FIRST_SKIP,
                                            SKIPS and status bit 10 report it
uncorrectable ECC row, abort policy         ABORT_ECC from the bag holding the row, later jobs
                                            in flight are not affected
decreasing offset, bag over 65,535 indices  ABORT_BAG from that bag
bad table or misaligned address             DESC_ERROR, nothing written
error response on a vector write            job completes with status bit 9 set, later vectors
                                            of the job are still written, and BAGS counts
                                            every bag
error response on a descriptor read         the ring halts when the failed entry comes up for
                                            dispatch (STATUS.HALTED, ERROR.DESC_READ,
                                            RING_ERROR interrupt), and the jobs ahead of it
                                            still complete
error response on a completion write        ring halts (STATUS.HALTED, ERROR.CQ_WRITE,
                                            RING_ERROR interrupt), jobs in flight still
                                            complete, and the failed record still advances
                                            CQ_TAIL
host abort (CTRL.ABORT)                     see 8.4
=========================================== =====================================================

STATUS.HALTED is the OR of ERROR.DESC_READ and ERROR.CQ_WRITE. Clearing both
bits resumes fetching at RING_HEAD. Clearing CTRL.ENABLE stops dispatch, and
descriptors fetched but not yet dispatched are fetched again later. Clearing
CTRL.ENABLE, a halt or CTRL.ABORT stops new descriptor reads. A descriptor
read already requested can still be presented behind a read that waits for
ARREADY, and its data is discarded.

8.4 Host abort
--------------

CTRL.ABORT ends every dispatched job whose completion record write has not
started. New descriptor reads stop at once, as section 8.3 states, and
CTRL.ENABLE is cleared. Rows in flight drain through the channels and the
reorder buffer and are discarded. Every ended job gets its own completion
record with status HOST_ABORT, in ring order, with FIRST_SKIP, SKIPS and
status bit 9 as far as the job had gone, with BAGS counting the vectors whose
write responses arrived before the abort. A vector write in progress when the
abort arrives is completed but not counted, so memory beyond BAGS vectors may
hold that vector. RING_HEAD then names the first entry that was not
dispatched, and fetching resumes there when the host sets CTRL.ENABLE again.
STATUS.ABORTING is set until the last record of an ended job has its response.

8.5 Reset
---------

The engine has one reset. It shares that reset with its AXI interconnect, its
host memory and its PHY, so no response or read return is owed across it.
From the first rising edge of ``i_clk`` with ``i_rst_n`` low, and for as long
as it stays low, no port accepts a transfer and every valid and ready output
is low. Engine memory contents are lost, so firmware reruns the init sequence
and reloads tables after a reset. In the first cycle after reset every address
channel and the register port accept a transfer. Window write data is
accepted once its address has been taken.

9. Internal interfaces
======================

The units connect through the ``evn_pkg`` types below. Every valid/ready pair
follows the AXI rule: valid does not wait for ready and the payload is stable
while valid is high and ready is low. Credit pushes have no ready.

9.1 Job dispatch
----------------

``job_valid`` and ``job_t`` are broadcast once per job by the host side when
the job is dispatched into slot ``slot`` (0 to 3). Every consumer latches the
fields it needs by slot. ``ecc`` is the table's ECC bit. A slot is reused only after its completion record has
been written, by which time no token of the slot is left in any unit.

9.2 Tokens
----------

The fetcher emits ``token_t`` in index order, up to two per cycle. Lane 0 is
older and lane 1 is valid only with lane 0. ``tok_ready`` takes every valid
lane. A token with ``has_row`` carries a range-checked index and its weight. A
token without a row carries only flags: a skipped index, the end of an empty
bag (``bag_first`` and ``bag_last``), the end of a dropped bag (``bag_last``
and ``bag_drop``) or the end of a job with no further rows (``job_last``).
A skipped index has ``skip`` set, so each token with ``has_row`` or
``skip`` is one index position. Every job ends with exactly one token holding
``job_last``, including a job with a descriptor error or no bags. ``seq`` counts tokens modulo 2^16 across
jobs. In plain-sum mode the fetcher puts 1.0 (0x3C00) in the weight, and
pooling always uses the token's weight.

9.3 Reservation
---------------

The address map owns reorder-buffer allocation. Each partition allocates lines
in order, modulo its size, and the tag of burst ``k`` of a piece is its start
line plus ``k``, modulo 2^10. A piece may wrap past the end of its partition.
Partition sizes are powers of two, so the reorder buffer takes a tag modulo
its partition size and no other unit needs to know that size. ``order_t`` carries, for up to two pieces, the partition, the
start line and the burst count, with the token's weight and flags
(``skip`` included). The burst count of a row follows the table's record
format (section 5.1). The
reorder buffer accepts up to two order entries per cycle without
backpressure. It returns ``ord_free`` (entries released this cycle, 0 to 4)
and ``line_free[c]`` (lines released from partition ``c``, 0 to 4). The
address map starts with 512 order credits and ``ROB_LINES / NUM_CHANNELS``
line credits per partition.

9.4 Channel queues
------------------

The address map pushes at most one ``rd_piece_t`` per channel per cycle and
the load window at most one ``wr_burst_t``. A channel returns one credit pulse
per freed entry. The senders start with RQ_DEPTH and WQ_DEPTH credits.
``wr_enq_count[c]`` counts window bursts pushed to channel ``c``. The
channel numbers the bursts it accepts in that order, from zero at reset and
modulo 2^32, and ``wr_retired[c]`` gives the number of the oldest burst still
in its write queue, or the count of accepted bursts when the queue is empty.
Every burst numbered below ``wr_retired[c]`` has been issued to DRAM, whatever
order the scheduler issued them in. ``wr_retired[c]`` is registered and may
lag the queue by a few cycles, but it never exceeds the true value. The
address map takes ``wr_enq_count`` of every channel at a fenced job's
dispatch and holds the job's rows while ``wr_retired[c]`` is below that
snapshot, compared as a signed difference. ``fence_wait[c]`` is high while a
fenced job waits on channel ``c``, and the scheduler then drains writes.

9.5 Inside a channel
--------------------

Per-bank vectors are indexed by the flat bank number ``bg * (NUM_BANKS / 4)
+ ba``. The scheduler offers at most one column command (RD or WR) and one row
command (ACT or PRE) per cycle. The refresh manager offers one command
(PRE, PREAB, REFAB, REFPB, SRE, SRX, PDE or PDX) with a forced flag, and
its bank also as a one-hot select (``ref_bank``). The arbiter grants the
offers that are legal in a slot of this cycle, in priority order forced
refresh, column, row, other refresh, and places them in the two slots.
Offers granted in one cycle are checked against each other as well as against
the timers, so no column command is granted to a bank that is precharged or
refreshed in the same cycle. A grant means the command is issued in this
cycle.

The arbiter's ready bits (``rdy_act``, ``rdy_pre``, ``rdy_rd``, ``rdy_wr``,
``rdy_refpb`` per bank and ``rdy_refab``) are registered and include every
command issued up to the previous cycle. A set bit means that the command
alone would be legal in at least one slot of this cycle. ``issue_valid`` and
``issue`` show both slots in the cycle of the grant, as the PHY output
register takes them, and every unit keeps its bank state from them. Write data follows a WR grant by one cycle from the
scheduler's write-data RAM.

The refresh manager drives ``act_block`` (no new ACT to the bank) and
``bank_force`` (finish the piece in progress, then no column command to the
bank until it is precharged). Both are registered and apply from the cycle
after they rise, so a piece may still start on the bank in that cycle. The scheduler drives ``bank_busy`` (a piece has
issued some but not all of its bursts), ``rd_pending`` and ``wr_pending`` (the
bank has queued reads or writes) and ``drain``.

9.6 Release, check stage and pooling
------------------------------------

The reorder buffer releases up to four lanes of ``rob_rel_t`` per cycle in
index order, lanes valid as a prefix, and ``rel_ready`` takes every valid
lane. A lane holds one line, or for a token without a row a lane with
``has_line`` low and both ``row_first`` and ``row_last`` high. ``row_first``
and ``row_last`` mark the row's first and last lane, and every lane carries
its token's weight, flags, slot and sequence number.

The check stage ``evn_ecc`` takes these lanes and passes ``rel_t`` lanes, the
same fields without ``skip``, to pooling under the same rules. It latches the
table's ECC bit, D and the job's policy by slot at dispatch. The lines of a
row without ECC pass unchanged. The lines of an ECC row are checked and
corrected (section 5.5) and packed into the ``ceil((4 + D/2) / 32)`` lines of
the plain record, so pooling sees a plain record of the same D. An
uncorrectable row leaves as follows, with its token's weight and slot.

================================= =====================================================
Row                               Lanes passed to pooling
================================= =====================================================
skip policy                       one lane without a line and with the row's bag flags,
                                  as a skipped index
abort policy, first row of a bag  one lane with ``job_last`` only, passed later
abort policy, later row of a bag  one lane with ``bag_last`` and ``bag_drop``, then one
                                  with ``job_last`` only, passed later
================================= =====================================================

After an abort every later lane of the job is dropped, and the ``job_last``
lane of the table above is passed only when the job's own ``job_last`` lane
arrives from the reorder buffer, in its place. Pooling therefore ends the job
only after its last token has left the reorder buffer, so that no lane of the
job is left when its slot is dispatched again (section 9.1). The stage holds each row until
its last line has been checked, so no line of an uncorrectable row reaches
pooling. A row's first lane leaves the stage five cycles after the cycle in
which its last line entered it, the same for rows with and without ECC,
whenever pooling takes every lane and no earlier line is waiting. Rows of different jobs and tables
pass back to back at four lanes per cycle, and lanes are never reordered.

The stage counts index positions by slot (each ``row_first`` lane that holds a
line or has ``skip``) from zero at the job's first index, and keeps one
``ecc_sum_t`` per slot. Dispatch sets ``aborted`` and ``skip_count`` to zero
and ``abort_pos`` and ``first_skip`` to 0xFFFFFFFF (none), and a field is
written only by its event. Its positions are therefore
relative to ``OFFS[0]``, which the fetcher returns as ``first_pos`` in its
``summary_t``, and the completion writer adds it. Under the abort policy it records the first uncorrectable row's
position and pulses ``ecc_stop`` with the slot to the fetcher, which then ends
the job as it ends a killed one. Under the skip policy it counts the
uncorrectable rows and records the first one's position. A slot's summary is
final when the job's ``job_last`` lane leaves the stage, before pooling ends
the job, and the completion writer merges it with the fetcher's summary
(section 8.3). The stage also reports the corrected words (0 to 16) and the
uncorrectable rows (0 to 4) of each cycle to the counters.

Four lanes carry 1.33 rows per cycle at D = 128 and 0.44 at D = 512, so
pooling's own capacity of two and one half rows per cycle is measured with
the lanes full. The pool unit emits ``vec_beat_t`` of 16 FP16 elements,
``first`` and ``last`` marking a bag's vector, and a beat with ``job_end``
and no data after the last vector of each job.
