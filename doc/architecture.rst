=========================
Beaufort-HTM Architecture
=========================

1. Design
=========

Beaufort-HTM is built from eleven units around two caches. The L1 is a 64 KiB
8-way data cache in four banks that serves two loads and one store drain per
cycle. The L2 is a 1 MiB 16-way cache, inclusive of the L1, and is the single
point of order for every line inside the block. Transactions keep their
speculative stores only in the L1, marked by a write-set bit W per line, and
mark the lines they read with a read-set bit R. A read-set line that leaves
the L1 is remembered in the L2 as a tracked line. Conflicts are found when a
forward or invalidation from the directory meets one of these bits, and are
resolved by the conflict resolution unit with the chain-level requester-stalls
policy.

The diagram below shows the units and their main channels. Arrows point in
the direction of the request. The L2 MSHRs also pass received Nacks to the L1
MSHRs and the CRU, and the transaction state of the CRU goes to every unit.

.. code-block:: text

    load 0, load 1        store            command, restart             APB
         |                  |                     |                      |
         v                  v                     v                      v
   +--------------+  +--------------+     +---------------+      +--------------+
   | L1 pipeline  |<-| store buffer |     | core port     |      | APB register |
   | banks, tags  |  +--------------+     +---------------+      | block        |
   | state, R, W  |         |                |         |         +--------------+
   +--------------+         | ownership      v         v
     |    ^     ^           |           +-------+  +---------------+
     |    |     | probe     |           |  CRU  |<-| abort and     |
     v    |     |           |           +-------+  | commit engine |
   +----------+ |           |             ^        +---------------+
   | L1 MSHRs | |           |      decide |
   +----------+ |           |             |        +---------------+
     |    ^     |           |             |        | backoff and   |
     v    |fill |           v             |        | progress      |
   +-------------------------------+   +---------+ +---------------+
   | L2 pipeline                   |<--| snoop   |
   | tags, state, data, tracked    |   | handler |
   +-------------------------------+   +---------+
     |              ^                     ^     |
     v              |                     |     |
   +-------------------------------+      |     |
   | L2 MSHRs and writebacks       |      |     |
   +-------------------------------+      |     |
     | REQ          ^ DAT                 | SNP v RSP
     v              |                     |
   ======================= directory MESI fabric =======================

2. Units
========

The units are listed below. Each unit has its own file list, and a unit
larger than about 600 lines of logic is split into several modules.

=============================== ===================== ====================================================
Unit                            Top module            Job
=============================== ===================== ====================================================
Core port                       ``bft_core_port``     command channel, nesting depth, cause, restart
L1 pipeline                     ``bft_l1_pipe``       load queues, bank scheduler, banks, tags, line state,
                                                      R and W, fills, victims, push, probe port
Store buffer                    ``bft_store_buffer``  program-order stores, forwarding, drain, ownership
L1 MSHRs                        ``bft_l1_mshr``       16 miss entries, merging, Nack retry
L2 pipeline                     ``bft_l2_pipe``       inclusive tags, state, data, tracked lines, sweep,
                                                      fill queue to the L1, victim choice
L2 MSHRs and protocol engine    ``bft_l2_mshr``       32 fabric requests, 8 writebacks, REQ and DAT
Snoop handler                   ``bft_snoop``         SNP intake, conflict check, RSP answers, CompAck
Conflict resolution unit        ``bft_cru``           level register, rank compare, event order
Abort and commit engine         ``bft_abort_commit``  commit wait, abort sources, gang pulses, restart
Backoff and progress monitor    ``bft_backoff``       retry delay, stall and futile-stall cycles
APB register block              ``bft_apb_regs``      configuration, status and counters
=============================== ===================== ====================================================

The library in ``rtl/lib`` contains the RAM wrappers, a FIFO, the arbiters,
the reset synchronizer and an LFSR. Every shared struct is defined in
``bft_pkg``.

3. L1 Data Cache
================

3.1 Arrays
----------

The data array is split into four banks by address bits [4:3]. A line then
has two words in each bank, and one 256-bit beat is one word in every bank.
Each bank is a 1R1W RAM with a write mask and one row per pair (set, address
bit 5), holding that word for all eight ways. Loads and the data reads of
victims and pushes use the read ports. Store drains and fills use the write
ports, so a drain never takes a load's slot.

The tags are held in four 1R1W copies, one for each load pipeline, one for the
drain and one for probes, all written together by a fill. The line state (I,
S, E or M, relative to the L2), R and W of every line are flops, so commit and
abort act on all lines in one cycle. Replacement uses tree pseudo-LRU in
flops.

3.2 Load pipelines
------------------

Each load port feeds a four-entry load queue. A scheduler picks at most one
load per port per cycle, oldest first, so that the two picked loads use
different rows of the banks. Two loads of the same row share the read. Load
pipeline ``p`` serves port ``p``. Its stages are listed below.

===== ==========================================================================
Stage Work
===== ==========================================================================
L0    issue, tag copy read, bank read, store-buffer forwarding request
L1    way compare, state and set-bit read, forwarded byte merge, R set, miss hand-off
L2    response register
===== ==========================================================================

A load records the store buffer tail when it is accepted and forwards only
from stores older than that tail. The store buffer returns, in stage L1, the
youngest older byte for each byte position with a byte mask, and a load whose
mask is full is answered without the line. A load that misses is handed to
the L1 MSHRs in stage L1. If they cannot take it, the load goes back to its
queue. Answers from the L1 MSHRs are merged into the response of their port,
and issue on that port is held off while an answer waits.

3.3 Store drain
---------------

The drain takes one store per cycle from the store buffer in three stages:
D0 reads the tag copy, D1 checks permission, D2 writes the bank with the byte
mask and sets M, and W for a transactional store of the current transaction.
A line in S gives a miss with Upgrade, a line absent gives a miss with GetX.
Every drain is answered in order with done, miss, retry or drop. A drain that
missed is resent after the L1 MSHRs wake the store buffer.

A transactional store to an M line whose W bit is clear first pushes the line
to the L2 as a clean copy. The L2 takes the push only if it still owns the
line and the L1 still holds it when the push reaches its update stage, and a
probe cancels a pending push. After the push answer the store passes D1 again.
The L2 therefore holds the value before the transaction of every line with W
set, which is what an abort falls back on.

3.4 Fills and victims
---------------------

A fill arrives from the L2 as two beats. At the first beat the pipeline
chooses a way: an invalid way first, never a line with W set, a line with R
clear before one with R set, then pseudo-LRU. If all eight ways have W set the
transaction takes an L1 capacity abort, and the fill waits for the abort to
clear the W lines. A valid victim is handed to the L2 with its state, R of the
current transaction, the transaction's epoch and the data when M. It stays in
the L1, marked as leaving and visible to probes, until the L2 takes it. The
beats are then written, and tags and state with the last beat.

3.5 Probe port
--------------

The snoop handler uses the probe port for snoops and for L2 evictions. A look
locks the line and returns, one cycle later, hit, way, state, R and W. R
includes transactional loads of the line in stages L0 and L1. While a line is
locked, loads of it wait in their queues and drains of it wait before D1, and
a drain already past D1 finishes before the look reads the state. An act, in
look order, applies no change, an invalidation or a downgrade to the state at
act time, returns the data when the line is M, and unlocks. Up to four lines
can be locked at once.

3.6 L1 MSHRs
------------

Each of the 16 entries holds one line, its request type, the merged loads
with their forwarded bytes, an optional store drain and its retry state. Up to
three misses per cycle (two loads and the drain) are merged into an entry of
the same line or allocate a new one. Each entry sends one request to the L2
and receives two fill beats or a Nack. After the fill the entry answers its
loads, wakes the store buffer if it held a drain, and frees.

A Nacked entry keeps its slot, waits for the delay that the backoff unit gave
at the Nack, and sends its request again with the level held at that time. An
entry whose transaction has ended answers its transactional loads as aborted
and is retried only for the non-transactional loads or drain it still
holds. The entry also reports
whether any entry of the current transaction is outstanding, whether any fill
of an ended transaction is still due, and whether the transaction is stalled.

4. Store Buffer
===============

The store buffer holds 16 retired stores in program order. Its pointers have
a wrap bit, so the tail and head seen by the load pipelines also order
entries across the wrap. It drains the oldest entry that is not done, one per
cycle, and resends from the oldest entry that is not done after a miss or a
retry. When a store enters and no older live store of the same line has sent
one, the store buffer sends an ownership request to the L2. This only fetches
write permission early, and it may be skipped when the channel is busy.

A transactional store accepted outside a transaction is dropped and counted.
At an abort every transactional entry is dropped at once.

5. L2 Cache
===========

5.1 Pipeline
------------

Every change of a line's state inside the block passes the L2 update stage,
one per cycle. The stages are listed below.

===== ==========================================================================
Stage Work
===== ==========================================================================
P0    arbitration, tag and state read
P1    tag compare, state, hint and tracked read, victim choice
P2    state write, beat 0 data access, MSHR allocation, answers
P3    beat 1 data access
===== ==========================================================================

The arbitration order in P0 is snoop lookups first, then fabric fills, L1
victims and pushes, then L1 misses and ownership requests. At most one
operation of a set is in P1 and P2 at a time. Fills to the L1
leave through a fill queue outside the pipeline, so a stalled L1 fill never
stalls the pipeline.

5.2 State
---------

Tags, state, the L1-present hint and the tracked bit are in 1R1W RAMs. The
data is in two single-port RAMs, one for each beat, with one 256-bit row per
line. Beat 0 is accessed in P2 and beat 1 in P3. After reset a
sweep writes one set per cycle to clear the tags and state. The hint is set
when the L1 takes a line and cleared when the L1 evicts it or a probe finds it
absent. A hint left set by an abort costs only a probe.

A tracked bit counts only while the current flag of its set is set. The
flags are flops, one per set, and commit and abort clear all of them in one
cycle. The first tracked bit written into a set whose flag is clear also
clears the other tracked bits of that set. A victim of the L1 with R set
becomes tracked only if its epoch is still current.

5.3 Victims
-----------

The L2 victim choice skips lines whose hint is set, tracked lines and lines
with a request outstanding, then follows the recent-use bits. Each way has
one bit that is set when the way is used, and the other bits of the set are
cleared once every bit is set. If it must take a tracked
line, or a line present in the L1 with a set bit, the transaction takes an L2
capacity abort. A victim whose hint is set is first probed out of the L1. A
victim in M or E goes to the writeback buffer, and a victim in S is dropped.

5.4 MSHRs and writebacks
------------------------

The 32 request entries hold fabric requests, at most one per line, from L1
MSHRs or from ownership requests. Each request is stamped with the core ID,
the level at the time it is sent and its transactional flag. Data, Grant and
Nack are handed to the pipeline whole. After the pipeline has installed Data
or Grant, the entry sends CompAck through the snoop handler's RSP merge and
frees. A Nack of an L1 request is passed to its L1 MSHR, and also to the CRU
when the request is transactional. A Nack of an ownership request is dropped.

An Inv that meets a line with an Upgrade outstanding is answered Ack, and the
data is kept in a transient state that serves no load. Grant makes it M, Data
replaces it, and a Nack invalidates it before the entry frees.

The 8 writeback entries hold PutM and PutE until PutAck and keep their data
until then. A forward that meets one is answered from its data. A writeback
leaves on REQ before any later request for its line.

6. Snoop Handler
================

The snoop handler accepts one SNP message per cycle. It also takes the L2
evictions of lines present in the L1 and probes them out through the same
stages, so an eviction and a snoop of one line are ordered in one place. The
stages are listed below.

===== ===================================================================================
Stage Work
===== ===================================================================================
S0    accept
S1    lookup pass through the L2 pipeline, L1 probe look, MSHR and writeback lookup
S2    compare with the L1 state, R, W and the tracked bit
S3    conflict decision by the CRU
S4    L1 act in look order, answer or data read start, L2 update
S5    data beat 0
S6    data beat 1
===== ===================================================================================

A snoop whose line has an L1 fill in flight is parked outside the L2
pipeline until the fill has installed. Answers without data, and answers of
conflicting forwards, pass queued data answers at the next message boundary
on RSP. SNP is held while the answer queue is full and in a cycle in which
an L2 eviction enters. CompAck from the L2 MSHRs is merged into RSP at message
boundaries.

After a snoop-caused abort, the answer is sent right after the gang
invalidate. A line that had W set is answered from the L2 copy. Any other
line is answered as a forward without conflict, with the L1 data when the L1
holds it in M.

7. Transaction Control
======================

The conflict resolution unit holds the level register, the transaction's
active flag, epoch, stall state, and the policy and initial level latched at
BEGIN, and broadcasts them to every unit. It applies at most one event per
cycle from its five sources in a fixed order. The epoch advances by one at
every commit and abort, and work tagged with an older epoch sets no bit.

The abort and commit engine starts a commit once the store buffer holds no
transactional store and neither MSHR block has a request of the transaction
outstanding. It collects the other abort sources (explicit, nesting, L1 and L2
capacity). In the cycle a transaction ends it pulses the gang signals, which
act at the next clock edge:

- commit clears every R and W bit in the L1 and every current flag in the L2,
- abort also invalidates every L1 line with W set, drops every transactional
  store-buffer entry and cancels every L1 MSHR entry waiting to retry.

After an abort the engine raises the restart permission once no fill of the
aborted epoch is due.

The backoff unit draws each retry delay from an LFSR between the configured
bounds and counts stall and futile-stall cycles. The APB register block holds
the configuration and counts the events of the other units.

8. Ordering Inside the Block
============================

The rules below keep the block's behaviour equal to the Interface
Specification.

- The L2 update stage is the single order point of a line. Fills, evictions,
  pushes, probes and snoops of one line take effect in the order they pass it.
- A probe is atomic against loads and drains of its line from the look to the
  act.
- A snoop never overtakes the L1 fill of its line.
- A victim stays visible to probes until the L2 has taken it.
- A snoop decision uses the state of the cycle it is applied in, and the CRU's
  event order decides between a snoop and a commit.
- Work carries its epoch, and only work of the current epoch sets R, W or a
  tracked bit.

9. RAMs and Flops
=================

Arrays over 4,096 bits are RAMs behind ``bft_ram_1rw`` and ``bft_ram_1r1w``,
and smaller arrays are flops. The main arrays at full size are listed below.

======================== ========== ======== ======================================
Array                    Kind       Copies   Size of one copy
======================== ========== ======== ======================================
L1 data bank             1R1W, mask 4        256 rows of 8 x 64 bits
L1 tags                  1R1W       4        128 rows of 8 tags
L1 state, R, W           flops      1        4 bits per line (1,024 lines)
L1 pseudo-LRU            flops      1        7 bits per set
L2 tags and state        1R1W       1        1,024 rows of 16 ways
L2 data                  1RW        2        16,384 rows of 256 bits
L2 current flags         flops      1        1,024 bits
======================== ========== ======== ======================================

RAM contents are not reset and nothing reads them before they are written or
validated by reset state.

10. Clock and Reset
===================

The block runs on one clock near 400 MHz in ASAP7. ``rst_ni`` is asserted
asynchronously and released through a two-flop synchronizer. Control state is
reset, and RAM contents are not. During reset and the L2 sweep every ready
output is low.
