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
the reset synchronizer and an LFSR. The FIFO drops a push made in the cycle
of a flush. The LFSR is a 16-bit Galois LFSR with taps 16, 14, 13 and 11
(toggle mask ``0xB400``) and a default seed of ``0xACE1``. No unit
instantiates the FIFO or the LFSR, and the retry delay has a generator of its
own (Section 7.4). Every shared struct is defined in ``bft_pkg``.

3. L1 Data Cache
================

3.1 Arrays
----------

The data array is split into four banks by address bits [4:3]. A line then
has two words in each bank, and one 256-bit beat is one word in every bank.
Each bank is a 1R1W RAM with a write mask and one row per pair (set, address
bit 5), holding that word for all eight ways. Loads and the data reads of
victims and pushes use the read ports. Store drains and fills use the write
ports, so a drain never takes a load's slot. A drain write goes ahead of a
fill beat. A beat that a drain write refuses lowers the drain ready for the
next cycle, so only the two drains already accepted can refuse it again, and
the beat waits at most three cycles. Each refusal comes from a drain accepted
two cycles earlier, so the drain ready is low for at most three cycles in a
row.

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
queue. Answers from the L1 MSHRs are merged into the response of their port.
An answer takes the response slot in a cycle when the port's L1 stage is
empty, and issue on that port is held off while an answer waits.

The port that picks first alternates every cycle, and within a port the
oldest ready load goes first. A load of a line whose fill has written its
first beat but not yet its tags waits in its queue instead of merging into
the miss. Loads and drain checks of a set also wait in the cycle a fill
chooses its victim there and in the cycle after the fill's tag write.
A load whose forwarded bytes were requested in the cycle of an abort is
issued again, since those bytes may come from transactional stores that the
abort drops.

3.3 Store drain
---------------

The drain takes one store per cycle from the store buffer in three stages:
D0 reads the tag copy, D1 checks permission, D2 writes the bank with the byte
mask and sets M, and W for a transactional store of the current transaction.
A line in S gives a miss with Upgrade, a line absent gives a miss with GetX.
A store whose ownership request is still open in the L2 is answered retry
instead of miss. Its miss would only wait in the L2 behind that request while
holding one of the 16 miss entries, which the load misses need to keep all 32
L2 request entries busy.
Every drain is answered in order with done, miss, retry or drop.

After a miss answer the store buffer sends nothing until the L1 MSHRs wake it,
so at most one missed drain waits at a time. The drain keeps its address,
mask, data and store buffer entry, and the install of the fill of that line
writes the store into the beat that holds its word. The line is installed in
M, with W set for a transactional store. No clean-copy push is needed first,
because the L2 still holds the data of the fill. One cycle later the drain reports the
entry written, the store buffer marks it done and steps over it when it
resumes, and the drain stops answering later drains retry. The CompAck of a
Data or Grant waits for this install (Section 6), so a snoop sent after it
finds the store in the line. The first fill of the line to end after the
miss ends the offer, installed or cancelled. If that fill brings S, a snoop
has cancelled it, or the transaction of a transactional store has ended, the
store is not written and the entry is resent after the wake. A
transactional store written into a beat before or with an abort leaves its
line in M for the install cycle only. The line is invalidated in the next
cycle, while loads, drains and looks of it still wait for the fill.

A transactional store to an M line whose W bit is clear first pushes the line
to the L2 as a clean copy. The L2 takes the push only if it still owns the
line and the L1 still holds it when the push reaches its update stage. A
probe act that takes or downgrades the line cancels the clean mark of a
pending push, while a Nack, capacity or redo act leaves the line and the mark
as they are. After the push answer the store passes D1 again.
The L2 therefore holds the value before the transaction of every line with W
set, which is what an abort falls back on. The L2 may answer a push in the
cycle it accepts it, and the pipeline takes that answer.

D1 treats a D2 write to the same way as already done. A non-transactional
store followed by a transactional store to an E line therefore sees the line
as M and pushes it first. Every drain is answered retry while a push is
outstanding. After a miss or retry answer for entry p, every later drain is
answered retry until p is sent again or leaves the live range of the store
buffer. The done answer is given one cycle after the bank write, because the
store buffer stops forwarding the entry from the cycle after done.

3.4 Fills and victims
---------------------

A fill arrives from the L2 as two beats. At the first beat the pipeline
chooses a way: an invalid way first, never a line with W set, a line with R
clear before one with R set, then pseudo-LRU, in which each install makes its
way the most recently used of its set. If all eight ways have W set the
transaction takes an L1 capacity abort, and the fill waits for the abort to
clear the W lines. A valid victim is handed to the L2 with its state, R of the
current transaction, the transaction's epoch and the data when M. It stays in
the L1, marked as leaving and visible to probes, until the L2 takes it. The
beats are then written, and tags and state with the second write. Both beats
are in before the first write, and the beat that holds a missed drain's store
is written second, so a first write into a held line leaves its data as it
was. The second write, which installs the line, waits while a probe lock
holds the line. The flag for this wait is registered from the locks and the
looks of the cycle before, so it stays set one cycle after the lock is freed.
The install also waits in a cycle in which a look of its set is taken
(Section 3.5).

The L1 takes the beats of one line at a time, beat 0 then beat 1, with no
other line between them. Beat 0 of the next line is taken in the cycle the
install is reported, so back-to-back fills without a victim are installed
every five cycles. Beat b holds words 4b to 4b+3 of the line, and word
w sits at bits ``[64*(w mod 4)+63:64*(w mod 4)]`` of the beat.

A probe act that takes a held line can cancel the fill of that line (Section
6). The cancel reaches a fill already in the L1 by its line, and a fill still
in the L2 fill queue by a flag on its beats. A cancelled fill writes no beat,
tag or state and merges no store. It steps through to its done with the
installed flag clear, and the L1 MSHR entry then answers its loads and wakes
its drain as after an install. The L1
capacity signal stays high until an abort or a commit clears the W bits. A
probe act on a leaving line changes its state, while the victim already
offered to the L2 keeps its payload, and the L2 orders the two.

3.5 Probe port
--------------

The snoop handler uses the probe port for snoops and for L2 evictions. A look
takes the lowest free one of eight line locks, one for each snoop entry, so no
look waits for a lock. It returns, one cycle later, hit, way, state, R, W and
the number of its lock. R includes transactional
loads of the line in stages L0 and L1. While a line is locked, loads of it
wait in their queues and drains of it wait before D1, and a drain already
past D1 finishes before the look reads the state. The victim choice of a fill
skips a way that a resolved lock holds. An act names its lock, so acts may
come in any order. It applies no change, an invalidation or a downgrade to
the state at act time and frees the lock. An act is not taken in the second
cycle of a line read. The act carries the line and way of its look, so the
line state is reached from the snoop handler's flops, and only the lock's hit
flag is read through the lock number, beside the set decode. An act may also
cancel the fill of its line.

An act on an M line that asks for data starts a line read in its own cycle
and is answered dirty two cycles later with beat 0, and beat 1 follows in the
next cycle on its own output. Any other act is answered in the next cycle.
Line reads start at most every other cycle, so the two answers never meet.
The victim read of a fill and the read of a clean-copy push do not start in a
cycle in which the snoop handler raises its read hold (Section 6).

A look takes the shared tag copy ahead of the fill, whose tag read then waits
a cycle. It also goes ahead of an install of its set, because the install
would write the tags of the set under the look's read, and the install waits
a cycle. A fill that waited for either raises a registered flag, which the
snoop handler uses to hold SNP, so the looks run out and the fill goes on
within a few cycles. The look ready is therefore low only while every lock is
held, which one lock for each snoop entry rules out. A look of a line with a
fill on its way is taken, because R and W are flops and the beats change only
data, and the install then waits for the lock. The ready outputs of the L1
rely on ``init_done`` being low during reset and are not reset on their own.

3.6 L1 MSHRs
------------

Each of the 16 entries holds one line, its request type, the merged loads
with their forwarded bytes, an optional store drain and its retry state. Up to
three misses per cycle (two loads and the drain) are merged into an entry of
the same line or allocate a new one. A load joins only a GetS entry, because
the fill of a drain's entry may be cancelled by a snoop and its data is then
older than the line. A load that meets a drain's entry is replayed until the
entry frees. Each entry sends one request to the L2
and receives two fill beats or a Nack. After the fill the entry answers its
loads, wakes the store buffer if it held a drain, and frees.

A Nacked entry keeps its slot, waits for the delay that the backoff unit gives
in the cycle the Nack reaches it, and sends its request again with the
level held at that time. Each entry counts its own Nacks from its allocation,
saturating at four, and reports the count of the Nacked entry to the backoff
unit as the growth step of the delay. An entry whose transaction has ended
answers its transactional loads as aborted and is retried only for the
non-transactional loads or drain it still holds. After an abort, an entry that still holds non-transactional work sends
its request again at once, without waiting for the rest of its delay. A
transactional load taken while no transaction is live is answered aborted,
even if a new transaction has begun under the same epoch before the answer.

The L1 MSHRs refuse a hand-off, and the L1 pipeline replays it, in these
cases:

- a load for an entry whose first fill beat has arrived,
- a merge in the cycle of the entry's Nack,
- a drain in the cycle of the entry's install,
- a drain while another entry holds a drain,
- a drain that meets a GetS entry of its line,
- a load that needs a new entry while an entry is kept for a drain,
- any hand-off to an entry in the cycle after its install.

The drain is the last of the three hand-offs and comes back once per retry
loop of the drain stages, while a refused load is offered again within a few
cycles. To keep a stream of load misses from taking every freed entry, a
drain that finds no entry free after the loads of its cycle have allocated
sets a keep flag (``drain_kept_q``). While the flag is set, loads still merge
into entries of their lines but allocate none, so the next entry to free
waits for the drain. Each drain offer sets the flag again if it finds no
entry free and clears it otherwise. The flag also clears after 16 cycles
without a drain offer, because the store has then been written or dropped
or waits for something other than an entry. The flag is a register and gates
only the allocation of the load hand-offs, so it adds no logic to the path
from the load request to the forward register of the store buffer.

The unit also reports whether any entry of the current transaction is
outstanding, whether any fill of an ended transaction is still due, and
whether the transaction is stalled. The first two leave out the gang pulse of
the same cycle, which would otherwise close a combinational loop through the
abort and commit engine. The fill count of an ended epoch starts in the cycle
after the abort pulse. A request of an ended transaction counts only from the
L2's report that it was given an MSHR, in the cycle after P2, until the cycle
after the L2 has taken the last DAT flit of its answer. A request that the L2
answers from its own copy, or hands back, never counts, however long it waits
for the L2 fill queue. The install of such a fill can therefore come after the
restart. It sets no bit, because the transactional work of an entry is marked
ended by flags at the gang pulse.

A request that the L2 hands back, or that the unit takes back from its output
register at a transaction end, returns its entry to the state before the
send. The entry sends again at once if it still holds live work and frees
otherwise, and no load or drain merges into it in the cycle of the return. A
request returned by the L2 is not counted again as a retry, and its Nack count
restarts.

The entries and load slots compare no stored epoch. A transactional load or
drain counts as live only if it was taken while its transaction was live, and
its live flag is cleared at the commit or abort pulse. Work of an earlier
transaction that waits across 256 epochs therefore never counts as current.

A load answer waits in a register until the L1 pipeline takes it and is held
unchanged meanwhile. When the transaction of a transactional load answered
``LdOk`` ends while its answer waits, or in the cycle it is taken, the unit
flags the answer and the pipeline passes it on as ``LdAborted`` with zero
data.

The unit is built from the modules below. ``bft_l1_mshr`` connects the others,
and the epoch test that they share is defined in ``bft_l1_mshr_pkg``.

======================= ==========================================================
Module                  Contents
======================= ==========================================================
``bft_l1_mshr``         entry state, backoff counts, release, drain keep, status
``bft_l1_mshr_merge``   hand-off merge and allocation, free entry picks
``bft_l1_mshr_req``     request register to the L2, withdraw at a transaction end
``bft_l1_mshr_load``    load slots, fill words, load answers
======================= ==========================================================

4. Store Buffer
===============

The store buffer holds 16 retired stores in program order. Its pointers have
a wrap bit, so the tail and head seen by the load pipelines also order
entries across the wrap. It drains the oldest entry that is not done, one per
cycle, and resends from the oldest entry that is not done after a miss or a
retry.

Each entry can ask the L2 once for ownership of its line. A store that enters
is marked as wanting ownership unless an older store of the same line in the
buffer has already sent a request or is still waiting to send one. Marked
entries send their requests oldest first, one each time the channel accepts.
A store that finds no marked entry and a free channel sends its request in the
cycle after its acceptance. A mark is cleared when the entry is written or
dropped before its request leaves, and a request is never skipped because the
channel is busy. The request carries the store's transactional flag and
epoch, so the L2 never counts a request of an ended transaction as pending
work of the next one. The request only fetches write permission early, and no
store depends on it.

An entry whose request has left stays marked open until the L2 reports the end
of a request for its line. The L2 reports a request it drops at its update
stage and one whose fill or Nack it has passed on, a cycle later, with the
line. A drain of an open entry is answered retry by the L1, and the store
buffer resends it only once the entry is no longer open, unless an abort has
made it dead. The open flag travels with the drain and is held while the
drain waits for ready. A report for a line that another entry asks for again
may close that entry early, which costs only a miss.

After a miss or retry answer for entry p the store buffer resends p first,
even if an abort has made it dead in the meantime. It resends only once every
drain in flight has been answered and every miss has had its wake. A wake
that arrives before the miss answer is kept. The empty flag for transactional
stores reflects a store from the cycle after its acceptance.

A transactional store is dropped at acceptance and counted when it is
accepted outside a transaction, with the abort pulse, or while the core port
signals the restart window. The window signal is high from the acceptance of
a command that asks for an abort, in the same cycle, to the restart
handshake, so a store of a transaction that is still active but bound to
abort is never written. The count pulse goes to the register block in the
acceptance cycle. At an abort every transactional entry is dropped at once.

The store buffer compares no stored epoch for work that waits in its
entries. A live transactional entry always belongs to the running
transaction, because an abort marks every transactional entry dead and a
commit waits until none is live. A dead entry that is sent again after a
failed drain carries a dead flag, and D1 drops it by that flag however many
epochs it has waited. The stored epoch is read only for drains and ownership
requests of live entries, and for the ownership status of the output
register that the restart waits on (Section 7.3).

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
victims and pushes, then L1 misses and ownership requests. P0 does not issue
an operation whose set is in P1, so at most one operation of a set is in P1
and P2 at a time. An operation other than a snoop pass keeps its set from
snoop lookups for two cycles, so P0 does not issue it while an SNP message of
its set is accepted in the same cycle or a snoop lookup of its set waits,
unless the lookup hold below is up. Each snoop therefore loses at most one
cycle to a set that is busy in the pipeline. An operation whose set is in P2 also waits, unless the P2
operation is a snoop pass and the lines differ. A snoop pass changes only
the entry of its own way, so the later operation reads the set in P0 as the
pass writes it in P2, and P1 takes the written set from a bypass register in
place of the RAM output. The bypass is selected from P0 and P2 registers, so
only the write data of the P2 decision feeds it. Other P2 operations keep the
stall because they can evict or install another line of the set, which the
writeback and lock checks in P0 do not yet see. Fills to the L1 leave
through a four-entry fill queue outside the pipeline, so a stalled L1 fill
never stalls the pipeline.

Under a stream of snoop lookups, the fixed order alone would keep every
other operation out of P0 for as long as the stream lasts, because each
lookup takes P0 and puts its set in P1 and a lock on one of its lines. The
arbiter therefore keeps one count for each of the other five channels (fabric
fill, L1 victim, push, L1 miss and ownership request) of the snoop passes
granted while its operation is valid and refused. A victim, push or
ownership request stays valid until it leaves P2, so its count restarts while
it is in P1 or P2. At 15 passes the arbiter raises a registered early flag,
which the snoop handler uses to hold SNP. At 16 passes it raises a
registered hold, and the snoop handler then offers update passes only, which
release the locks the waiting operation needs. An operation at 15 or more
passes also goes ahead of the other non-snoop candidates. Otherwise an L1
miss of its set that is refused in P2 and retried could keep it out, either
with SNP held and no snoop pass left to bring its count to 16, or while the
fill that the miss waits for needs an inclusion probe whose lookup the hold
stops.
The hold is dropped when the waiting operation is granted, and also while it
is not valid or while an L1 miss or ownership request has its line in the
writeback register, because those waits can depend on a snoop answer. The
count of such a request then starts again from zero. A
waiting operation is therefore passed by at most 25 snoop passes (16
lookups, one more in the first cycle of a resumed wait, and one update of
each of the 8 snoop entries).

The unit is made of the modules listed below, under ``bft_l2_pipe``, which
holds the stage registers, the P2 answers and the inclusion probes.

===================== =================================================================
Module                Work
===================== =================================================================
``bft_l2_arb``        P0 candidates, hazard and lock checks, arbitration
``bft_l2_lookup``     tag and recent-use arrays, sweep, current flags, bypass, P1 compare
``bft_l2_victim_sel`` victim choice in P1
``bft_l2_req_buf``    request buffer of L1 misses
``bft_l2_update``     P2 decision and state write
``bft_l2_data``       data arrays, beats and writeback register
``bft_l2_fill_queue`` fill queue to the L1
===================== =================================================================

The fill queue keeps each fill visible until the L1 reports its install. An
entry stays in the queue until its last beat is sent, and one sent register
then holds the line until the L1 reports the fill done, which follows the
install by a cycle. Each of these five marks carries its line, whether the
fill is a permission fill, and the set bits that its install would write. A
permission fill answers an L1 Upgrade, from the L2 copy or by a Grant. W is
set for a write request of a live transaction and cleared at every commit
and abort, and R is the L1 MSHR entry's flag for live transactional loads.
P1 compares the line of every operation with the five marks and P2 reports
the result with a snoop lookup, so the match adds no stage. No fill of a line
can be queued behind a lookup of it, because the lookup holds the line. A
snoop that takes a held line cancels its fill by line. The queue marks the
entry, the flag travels with the beats, and a cancelled mark no longer counts.

A snoop lookup locks its line in the L2 until the snoop's update pass has
been issued, and operations on that line wait at P0. A fabric fill waits
while any snoop holds a line of its set. Fabric fills, L1 victims, pushes and
ownership requests are made ready in P2, with one operation of each channel
in flight. L1 misses enter a four-entry request buffer. A miss whose line
already has an MSHR, or which finds MSHR allocation not ready, goes back to
that buffer. An allocation is offered only in a cycle in which the MSHRs are
ready.

Each buffer entry carries a live flag, set when a transactional request is
taken and cleared by every commit and abort pulse. A request whose flag is
clear is answered from the L2 when it hits, as any other. When it misses it
is handed back to its L1 MSHR in the cycle after P2 instead of allocating an
MSHR, so no request of an ended transaction reaches the fabric after the
pulse has been seen in P2. The L1 MSHRs take a transactional request back
from their output register when the transaction ends before the buffer has
accepted it, so the flag never needs an epoch compare.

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

The L2 victim is taken from the first non-empty class in the order free,
clean (neither hinted nor tracked), hinted, tracked. A way with a request
outstanding, or a line kept for a pending Upgrade (Section 5.4), is never a
victim. Within a class the recent-use bits decide. Each way has one bit, held
in a RAM, that is set when the way is used, and the other bits of the set are
cleared once every bit is set. If the victim is a tracked line, or a line
present in the L1 with a set bit, the transaction takes an L2 capacity abort.
The capacity signal is a level held until the gang clear or until no
transaction is active. A victim whose hint is set is first probed out of the
L1. A victim in S is overwritten without a message. A victim in E or M is
read into the writeback register, and the fill that needed it retries.

A GetS or GetX that allocates an MSHR sets aside room for its fill in P2. If
the victim choice of its set is a free way, another way of the set is neither
pinned nor kept, and no fill of the set waits in the L2 MSHRs or is held for
the pipeline, the request claims the free way by setting its in-flight bit. Such a pinned
free way is a victim only for a fill whose request claimed a way, and its
fill installs there or, on a Nack, clears the bit. Otherwise the request
reserves a writeback entry, which the L2 MSHRs grant while more writeback
entries are free than are reserved and the writeback register is empty. A
request that can do neither goes back to the request buffer, and an
ownership request is dropped. A reserved fill never takes a pinned way. The
claim is not made in a set with a waiting fill, because a held fill may just
have moved its victim into the writeback register and must find the freed way
on its retry. The L2 MSHRs show every entry whose answer has arrived whole and
waits for the pipeline, with its line, and the pipeline compares their sets
with the request's set in P1 and masks the result with the waiting flags in
P2.

An L1 victim whose hint is already clear is stale and is dropped. A victim
keeps the hint set if an L1 fill of its line is still queued.

Every L2 set keeps one way that a fill can take. An L1 Upgrade or an
ownership request for a line in the last way of its set that is not pinned by
a pending Upgrade or a kept line is sent to the fabric as GetX and pins
nothing. Without this rule, sixteen pending Upgrades in one set would leave a
fill of a seventeenth line with no victim, and the Grants queued behind that
fill would never arrive.

5.4 MSHRs and writebacks
------------------------

The 32 request entries hold fabric requests, at most one per line, from L1
MSHRs or from ownership requests. Each request is stamped with the core ID,
its transactional flag and the level. The flit is loaded into the REQ output
register a cycle before it is first offered, without its level. In the first
cycle of the offer the level is driven from the CRU's state of that cycle and
captured, and it is held from the register for the rest of the offer. It is
zero unless a transaction is active under the chain-level policy with a
valid level. The level that each request carried is kept per entry in the
message registers for its Nack report. Requests and Puts take turns on REQ when both wait, and a
request waits behind an unsent Put of its own line, also one allocated in the
same cycle. The wait ends in the cycle after the Put has left, so the send
pick reads a registered flag rather than the writeback phase.

DAT is accepted in every cycle after ``init_done``. Each request entry has a
512-bit line buffer, one row of a 32 x 512 RAM, written a beat at a time. A
DAT flit that completes a message in cycle t is offered to the pipeline in
cycle t+2. The entry index of an L1 request is reported to the L1 MSHRs in
cycle t+1, with a flag that marks Data or Grant apart from a Nack, and the
pipeline reports an L1 request that it has given an MSHR, or has handed back,
in the cycle after P2. The L1 MSHRs count the fills of an ended transaction
by these reports (Section 3.6) and end the stall of a retry answered with Data
or Grant (Section 7.1). While the pipeline holds the fill
back, its buffer row is read again in every cycle, so RAM read data is never
used later than the cycle after its read. Data, Grant and Nack are handed to the pipeline whole. After
the pipeline has installed Data or Grant, the entry sends CompAck through the
snoop handler's RSP merge, which holds it until the L1 install, and frees. A
Nack of an L1 request is passed to its
L1 MSHR. It is also passed to the CRU when the request came from the L1, is
transactional, and its epoch is current and active at DAT intake, together
with that epoch. The Nacked entry is held until the CRU has accepted the Nack,
and ``l2m_cru_nack_pending`` stays high until the pipeline has passed it on. A Nack of an ownership
request is dropped.

A snoop look-up matches a request entry from its allocation until the
pipeline reports the fill done. The pipeline's line match holds longer, until
the entry frees after its CompAck or after its Nack report. The pending flag
of the transaction counts transactional requests of the current epoch until
their fill is done. The fill status (``l2m_ac_fills_pending``) counts
transactional requests of the epoch that ended last, ownership requests
included, from their allocation until the cycle after the last DAT flit of
their Data, or after their Grant or Nack. An entry is marked at allocation
when its request carries the ended epoch, and at an epoch change when it
carried the epoch that ends. Up to its allocation an ownership request is
counted by the store buffer, whose output register holds it through its L2
pass (Section 7.3).

An Inv that meets a line with an Upgrade outstanding is answered Ack, and the
data is kept in a transient state that serves no load. Grant makes it M, Data
replaces it, and a Nack invalidates it before the entry frees.

The 8 writeback entries hold PutM and PutE until PutAck and keep their data
until then. A writeback leaves on REQ before any later request for its line.
The line address and the dirty flag of each entry are flops, and the line
data is an 8 x 512 1R1W RAM written whole when the pipeline hands a victim
over. The read port serves the snoop look-up first, because the look-up
result is not held. A PutM or PutE beat is read into a one-beat stage a
cycle before it is loaded into the REQ register, and the stage keeps the beat
after its read cycle. Beat 1 of a PutM is read in the cycle beat 0 leaves the
stage, so the two beats still leave back to back. Beat 0 is not loaded in a
cycle in which a look-up takes the read port.

A forward that meets a writeback entry is answered from its data without
waiting for the PutAck. The look-up matches the line in the cycle the L2
result arrives, and the line data reaches the snoop handler's answer slot one
cycle later, before the answer can be raised. The pipeline reads an owned
victim into its writeback register only for a fill whose request holds a
writeback entry (Section 5.3), so an entry is free, the register is handed
over within a few cycles, and no fill or CompAck waits for a PutAck. The
reservation flag of each request entry is a flop, set at allocation and
cleared when the pipeline reports the fill done.

Each request entry has a current flag, set at allocation when the entry's
epoch is the current one and cleared at the first epoch change. The pending
flag of the transaction, the Nack report to the CRU and
``l2m_cru_nack_pending`` use this flag instead of comparing epochs, so an
entry still open 256 epochs later cannot match again. An ended flag serves
the fill status in the same way. It is set at an epoch change for a
transactional entry that was current, or at allocation for a transactional
request stamped with the epoch before the current one, and cleared at the
next change. In the cycle of a change the status reads the current flag in
its place.

The unit is built from the modules below. ``bft_l2_mshr`` connects the others,
and their entry formats and index encoders are defined in ``bft_l2_mshr_pkg``.

======================= ==========================================================
Module                  Contents
======================= ==========================================================
``bft_l2_mshr``         request entries, allocation, line match, snoop look-up
``bft_l2_mshr_wb``      writeback entries, line data RAM, Put read stage
``bft_l2_mshr_msg``     REQ output register, CompAck and Nack report registers
``bft_l2_mshr_dat``     DAT intake, fill line buffer, fill hand-off
======================= ==========================================================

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
S4    L1 act, conflicting forwards first, answer or data read start, L2 update
S5    data beat 0
S6    data beat 1
===== ===================================================================================

The top module ``bft_snoop`` connects five modules. The entry table with S0
and the entry updates is held in ``bft_snoop_entry``, the S1 passes and the L1
look in ``bft_snoop_look``, the conflict decision and the L1 act in
``bft_snoop_decide``, the answer slots and the writeback look-up in
``bft_snoop_slot``, and the RSP answer order in ``bft_snoop_rsp``.

The L1 look and the L2 lookup pass are offered together, and only when both
are ready. The L1 takes every look once initialization is done (Section 3.5).
A look refused in two cycles running would move the lookup pick to the next
waiting entry. A pick refused only by the pipeline because its set is in P1
or P2 stays picked, as that refusal lasts one or two cycles. A snoop due in
the cycle after its acceptance goes ahead of such a pick for one cycle, and
SNP is then held until the pick passes. Under a stream of one set the
pipeline refuses every other pass, so without that hold each new due snoop
would take the one pass the older pick could get. Lookup passes go ahead of update
passes, because a lookup may be a conflicting forward. A stream of lookups of
one set can take every pass that the pipeline gives the set, so once 8 lookup
passes have gone while an update waits, the next pass goes to an update.
Waiting updates are taken in turn, so an update waits behind at most 7 other
update passes and 64 lookup passes. The conflict decision is made in the
cycle the L2 result arrives, and the CRU is called only on a conflict. Ack and
Nack may leave before the L1 act while the L1 line stays locked, and so may
the AckData of a forward whose L1 copy was not M at the look, or had W set
when the decision aborted the transaction, because its L2 data is then final.
An answer with L1 data may leave in the cycle after its beat 0 arrives,
because beat 1 is in its slot by then. The L2 update waits for beat 1. AckData
carries M when the line is dirty in the L1, M in the L2 or dirty in the
writeback buffer, and E otherwise.

The act is chosen a cycle ahead from the entries decided by then, including
those deciding in that cycle, and is offered from registers, so the L1 state
is reached from flops only. A conflicting forward is chosen first, and the
others in turn. In a cycle in which the L2 result of a forward arrives while a
transaction is active and its look found the line M, the handler raises a
read hold. Only a conflicting act is offered then, and the L1 starts no victim
or push read, so the act of a conflicting forward decided in that cycle finds
the line read free in the next. The choice is made again in every cycle, so an offer that the
L1 does not take may change. An abort decided in a cycle has ended its
transaction by the next one, when its act is offered.

A snoop waits outside the L2 pipeline while its line has a fill mark that is
not a permission fill (Section 5.1), or sits in the writeback register. The
last wait lasts a few cycles, because the register is loaded only while a
writeback entry is free (Section 5.4). An L2 eviction waits for every fill
mark of its line, so it sees the set bits that the fill installed. A snoop
passes a permission fill, because the L1 normally holds its line, and its
decision counts the fill's set bits with R and W of the L1 look. A Nack leaves
the fill, which installs once the act has freed the lock. Any other outcome
takes the line: the act applies the invalidation or downgrade at once and
cancels the fill in the L1 and in the fill queue. The store of a cancelled
drain fill is not written, and the drain is sent again after the wake. The
answer comes from the L2 copy, which is then final, and no lock is held
across an L1 install. A snoop whose look found the line absent from the L1
while a fill of it was reported is not decided. Its act frees the L1 lock
without a change, its L2 lock falls, and it looks up again once every fill
mark of its line is gone.

A CompAck waits while its line has a fill mark, so it follows the L1 install
of the Data or Grant. The home therefore sends the next snoop of the line
only after the install, which has written the store of a missed drain, and
readers cannot keep a plain store from landing. Only a drain miss answered
from the L2 copy can be cancelled, and its store then goes to the home.

At each message boundary on RSP the answers of conflicting forwards go
first, then answers without data, then the other data answers. RSP valid and
payload are driven from an output register. The next message is picked a
cycle ahead from the answers that will wait in the next cycle, including those
raised in the current one, and its first beat is taken from the slot contents
of the next cycle, so an answer leaves in the cycle after it is raised. A Nack
decided by the CRU in the cycle replaces that pick unless a conflicting answer
of a lower entry waits. No other data answer is loaded in the cycle before
the L1 data of a conflicting forward arrives, so that the conflicting answer
finds a boundary. Conflicting answers go in entry order. Two of them are
ready in one cycle only when a Nack has waited for the second beat of a data
answer while the next decision was taken, because the CRU takes one decision
per cycle and an abort ends the transaction before the aborting answer is
ready. The later one then waits a cycle. CompAck from the L2 MSHRs is loaded
at message boundaries and is taken from the MSHRs only when it leaves on
RSP.

The handler has 8 snoop entries and 4 data answer slots. A forward takes a
slot at its entry and frees it when the entry ends, while an Inv and an L2
eviction take none. The L1 data of an eviction is kept in a separate
eviction buffer, which feeds only the L2 update pass, so the RSP data path
reads the 4 slots alone. An eviction enters only while no other eviction is
in the table, which costs nothing because the L2 pipeline has one eviction
outstanding at a time. SNP is held while every entry is in use or every slot
is taken by a forward, and in a cycle in which an L2 eviction enters.

SNP is also held whenever a lookup pass of the next cycle is already lost, so
that every accepted snoop starts its lookup in the cycle after it is
accepted. With one SNP and one lookup pass per cycle there is no spare
lookup capacity, and without this hold every pass given to a held fill, an
L1 miss or a forced update pass would leave a waiting snoop for as long as
the stream lasted. The flags that hold SNP for this reason are listed below.
Each is a flop or a few gates from flops, so the ready output stays shallow.

=================== =====================================================================
Flag                Set when
=================== =====================================================================
lookup backlog      two or more lookups were left waiting at the end of the last cycle,
                    counting the snoop accepted then unless a live entry of its line holds
                    it back, or the snoop accepted then finds its set in P1 or P2 in its
                    first lookup cycle (registered in ``bft_snoop_entry``)
update due          an update waits and the lookup count since the last update pass is 7,
                    or the forced update pass is pending (``bft_snoop_look``)
lookup hold soon    a fill, L1 victim, push, L1 miss or ownership request has been passed by
                    15 or more snoop passes (registered in ``bft_l2_arb``, one pass ahead
                    of the lookup hold)
fill tag wait       an L1 fill waited for the tag copy because a look took it, or a look
                    of its set was taken while its install was due (registered in
                    ``bft_l1_pipe``)
=================== =====================================================================

The pipeline tells the handler in the cycle an SNP message is accepted whether
its set will be busy in the next cycle, because P0 grants a pass of that set
in this cycle, an operation other than a snoop pass holds it in P1 or a snoop
pass of its own line does. Such a snoop starts its lookup a cycle late, and
the backlog flag holds SNP for that cycle, so no snoop accepted behind it
competes for the pass. P0 keeps other operations off the set meanwhile, so the
lookup is not refused a second time. Such a late snoop has no cycle to spare,
so it is marked for the cycle between its acceptance and its lookup. In that
cycle it is picked and no snoop pass starts. A pass in that cycle could
otherwise force an update pass or raise the lookup hold in the late snoop's
lookup cycle, because the flags that hold SNP look only one pass ahead, or
take its set again when only a pass of its own line held it. The snoop or
eviction due in a cycle, accepted in the cycle before or late as above, is
picked ahead of every other waiting lookup, so a snoop freed by the end of an
earlier snoop of its line or of a fill never takes its pass. Otherwise a
lookup pick that did not pass stays picked in the next cycle, so the older
snoop goes ahead of the one accepted behind it, and a due snoop goes ahead of
it for that one cycle only.

The early hold flag leaves out the fill-queue credit and the inclusion probe
wait, so it is high in every cycle before the lookup hold rises. The count of
an L1 miss or ownership request starts again from zero while its line is in
the writeback register, because a request that waits on that register must not
hold SNP. Its Put may need REQ, and the home may hold REQ until its SNP is
taken.

After a snoop-caused abort, the answer is sent right after the gang
invalidate. A line that had W set is answered from the L2 copy. Any other
line is answered as a forward without conflict, with the L1 data when the L1
holds it in M.

The handler compares no epoch. Each entry has a live flag, which is set by
its lookup pass and cleared when the transaction's active flag falls. The R,
W and tracked bits of an entry's results count for a conflict only while its
flag is set and a transaction is active, so results that wait across any
number of commits and aborts, 256 among them, never match a later
transaction. An entry whose decision aborted the transaction proceeds once
the active flag has fallen.

7. Transaction Control
======================

7.1 Conflict resolution unit
----------------------------

The conflict resolution unit holds the level register, the transaction's
active flag, epoch, stall state, and the policy and initial level latched at
BEGIN, and broadcasts them to every unit. It applies at most one event per
cycle from its five sources in a fixed order. The epoch advances by one at
every commit and abort, and work tagged with an older epoch sets no bit. The
unit accepts no event during reset or in the first cycle after it.

The transaction is marked stalled while it is active and either the L2
MSHRs hold a Nack that has reached the CRU but not yet the L1 MSHRs
(``l2m_cru_nack_pending``), or the L1 MSHRs hold an entry between its Nack
and its grant. The pipeline passes a Nack to the L1 MSHRs in the same cycle as
its fill done, so the two marks overlap and the level cannot rise in between.
A retry answered by the fabric is granted by the L2 MSHRs' report of the last
DAT flit of its Data or Grant (Section 5.4), so the stall ends in the cycle
after that flit. The fill may then wait much longer for the L2 pipeline and
for the L1, behind other fills and their victims and behind snoop passes, and
the stall does not wait with it. A retry that the L2 answers from its own
copy is granted by its first fill beat, which comes before its loads are
answered.
The CRU acts on a received Nack only while a transaction is active and the
Nack's epoch (carried in ``nack_info_t``) is current. Any other Nack is
accepted and dropped without a level change, an abort or a count.

7.2 Core port
-------------

The core port answers BEGIN, COMMIT and ABORT, keeps the nesting depth and
runs the restart handshake. A command that needs a neighbour raises its
request in the acceptance cycle and holds it from flops until the transfer.
These requests are decided from flops only and leave out an abort notice of
the same cycle, because that notice can depend on them through the CRU. A
COMMIT or ABORT request that meets such a notice goes ahead, and the abort
and commit engine settles it. Commands answered by the core port itself do
see the notice and are answered ABORTED.

The restart window opens at an abort notice, or at the acceptance of a
command that asks for an abort. The second case is needed because an abort
of another cause can overtake the request, and the engine then drops it. The
core port passes the window to the store buffer, including the acceptance
cycle of such a command, for the drop of transactional stores.

7.3 Abort and commit engine
---------------------------

The abort and commit engine starts a commit once the store buffer holds no
transactional store and neither MSHR block has a request of the transaction
outstanding. The commit request reaches the CRU in the cycle the core port
accepts the COMMIT when nothing is pending, and once offered it stays valid
until taken. The engine answers the core port exactly one cycle after the
commit point, and the core port registers the response, so the COMMIT is
answered two cycles after the commit point.

The engine collects the other abort sources in the priority order core port,
L1 capacity, L2 capacity, and keeps at most one request waiting for the CRU.
A waiting request is withdrawn when another event ends the transaction, so it
can never reach the next one. Each capacity signal gives at most one abort
per episode of the signal and per transaction.

In the cycle a transaction ends the engine pulses the gang signals, which act
at the next clock edge:

- commit clears every R and W bit in the L1 and every current flag in the L2,
- abort also invalidates every L1 line with W set, drops every transactional
  store-buffer entry and cancels every L1 MSHR entry waiting to retry.

After an abort the engine waits two cycles for the L1 MSHRs to mark the
entries of the ended epoch, and then for the fill status of both MSHR blocks
and the ownership status of the store buffer to fall. The restart permission
is given at least 3 cycles after the abort point and in the cycle the last
status falls. The L1 MSHRs count the L1 misses, and the L2 MSHRs count every
transactional request of the ended epoch, ownership requests included. Each
of these falls a cycle after the last DAT flit of the requests it counts.
The store buffer reports a transactional ownership request of the ended epoch
while it waits in its output register. The register is held until the L2
pass of the request allocates an L2 MSHR entry or drops it at P2, and the
entry counts from the next cycle, so the request holds the restart from the
abort to its last DAT flit, or to its drop. L1 requests that the L2 answers
from its own copy or hands back are left out, however many fills wait in the
L2 fill queue, so with no fabric request outstanding the restart permission
is given 3 cycles after the abort point.

Both the store buffer and the L2 MSHRs find the aborted transaction's
requests by comparing their epoch with the current epoch less one. No
transaction begins while the restart waits, so the epoch does not advance
until every such request has been answered or dropped. A transactional
ownership request is loaded into the output register only with the epoch of
the running transaction.

The commit and the restart wait for the same requests, those with the
transactional flag and the epoch of the transaction. The commit waits until
their fill is done, and the restart only until their last DAT flit.

7.4 Backoff and progress monitor
--------------------------------

The retry delay is drawn from a 32-bit Galois LFSR that advances 16 steps per
cycle. Each of the four growth steps keeps its own offset over its own span,
the span between the bounds shifted right by three, two, one or no bits. A
draw is masked to the next power of two above the step's span, and a draw
above the span is rejected and the previous offset kept. Each draw is
accepted with a probability of at least one half, so every offset stays
uniform over its span. An offset held from before a bound change is folded
into the new span. The delay is the lower bound plus the offset of the step
that the L1 MSHRs report with the Nack. The bounds come straight from the
register block and apply from the cycle after a write. The register block
keeps the larger bound in a register of its own, written with either bound,
so the delay path has no compare of the two.

The stall count of a transaction includes the cycle of its end. The stall
and futile-stall pulses to the register block come one cycle after their
event. The APB register block holds the configuration and counts the events
of the other units.

8. Ordering Inside the Block
============================

The rules below keep the block's behaviour equal to the Interface
Specification.

- The L2 update stage is the single order point of a line. Fills, evictions,
  pushes, probes and snoops of one line take effect in the order they pass it.
- A probe is atomic against loads and drains of its line from the look to the
  act.
- A snoop never overtakes the L1 fill of a line that the L1 does not hold,
  and an L2 eviction never overtakes any L1 fill of its line. A snoop that
  passes a permission fill decides with the fill's set bits and cancels the
  fill unless it answers Nack.
- A victim stays visible to probes until the L2 has taken it.
- A snoop decision uses the state of the cycle it is applied in, and the CRU's
  event order decides between a snoop and a commit.
- Work carries its epoch, and only work of the current epoch sets R, W or a
  tracked bit.

9. RAMs and Flops
=================

Arrays over 4,096 bits are RAMs behind ``bft_ram_1rw`` and ``bft_ram_1r1w``,
and smaller arrays are flops. Every array of the design at full size is
listed below with its size at the default parameters, as declared in the
source. Each field array of an entry file counts on its own. The wrappers place an array of 4,096 bits or less in flops.

====================================== ============== ========= =============
Array                                  Unit           Bits      Kind
====================================== ============== ========= =============
L1 data banks (4 x 256 x 512)          L1 pipeline    524,288   1R1W, mask
L1 tag copies (4 x 128 x 280)          L1 pipeline    143,360   1R1W
L1 line state                          L1 pipeline    2,048     flops
L1 R bits                              L1 pipeline    1,024     flops
L1 W bits                              L1 pipeline    1,024     flops
L1 leaving bits                        L1 pipeline    1,024     flops
L1 pseudo-LRU                          L1 pipeline    896       flops
L1 load queues (2 x 4 entries)         L1 pipeline    520       flops
L1 fill line                           L1 pipeline    512       flops
L1 MSHR load slot data (32 x 64)       L1 MSHRs       2,048     flops
L1 MSHR slot masks, words              L1 MSHRs       384       flops
L1 MSHR entry fields (16 entries)      L1 MSHRs       482       flops
Store buffer addresses (16 x 45)       store buffer   720       flops
Store buffer data (16 x 64)            store buffer   1,024     flops
Store buffer masks, epochs, flags      store buffer   272       flops
L2 tags and state (1,024 x 608)        L2 pipeline    622,592   1R1W
L2 recent-use bits (1,024 x 16)        L2 pipeline    16,384    1R1W
L2 data (2 x 16,384 x 256)             L2 pipeline    8,388,608 1RW
L2 current flags                       L2 pipeline    1,024     flops
L2 request buffer (4 x 57)             L2 pipeline    228       flops
L2 fill queue data (4 x 512)           L2 pipeline    2,048     flops
L2 fill queue heads (4 x 49)           L2 pipeline    196       flops
L2 writeback register                  L2 pipeline    555       flops
L2 MSHR line buffers (32 x 512)        L2 MSHRs       16,384    1R1W, mask
L2 MSHR request entries (32 x 59)      L2 MSHRs       1,888     flops
L2 MSHR request status fields          L2 MSHRs       1,120     flops
Writeback line data (8 x 512)          L2 MSHRs       4,096     1R1W
Writeback lines and flags (8 x 45)     L2 MSHRs       360       flops
Put read stage beat                    L2 MSHRs       256       flops
Snoop answer slots (4 x 512)           snoop handler  2,048     flops
Snoop eviction buffer                  snoop handler  512       flops
Snoop entries (8 x 60)                 snoop handler  480       flops
Snoop entry fields and flags           snoop handler  184       flops
====================================== ============== ========= =============

No flop array is above the limit. The writeback line data is exactly at it,
so the wrapper keeps it in flops at this size. The four L1 line-state arrays
total 5,120 bits, but they are separate arrays and must stay flops, because
commit and abort change every line in one cycle.

RAM contents are not reset and nothing reads them before they are written or
validated by reset state.

For layout the wrappers map each RAM onto the ASAP7 macros with the smallest
footprint, counting a 2 um placement halo. Every 1R1W array goes on the
register-file macros, which have a bit mask and tile to any depth. The layout
build uses the 99 macros listed below.

A macro drives its read data only in the cycle after the read, and its output
is unknown in every later cycle. Each wrapper therefore keeps the data of its
last read in a hold register and gives it to readers that take it later. The
two L2 data arrays are built without one, because the fill queue, the snoop
handler and the writeback register each take a beat in the cycle after its
read. The macro simulation models drive unknown data in those cycles, and a
new random word in every cycle under Verilator.

========================= ====================== =====
Array                     Macro                  Count
========================= ====================== =====
L1 data banks             ``fakeregfile_64x64``  32
L1 tag copies             ``fakeregfile_32x46``  28
L2 tags and state         ``fakeregfile_128x64`` 11
L2 data                   ``fakeram7_256x256``   16
L2 MSHR line buffers      ``fakeregfile_32x46``  12
========================= ====================== =====


10. Clock and Reset
===================

The block runs on one clock near 400 MHz in ASAP7. ``rst_ni`` is asserted
asynchronously and released through a two-flop synchronizer. Control state is
reset, and RAM contents are not. During reset and the L2 sweep every ready
output is low.

11. Read-Set Signature
======================

11.1 Structure
--------------

The read-set signature keeps a transaction going when the L2 must evict one of
its read-set lines. It is a parallel Bloom filter of four banks of 512 bits
(``SigBanks`` and ``SigBankBits`` in ``bft_pkg``), 2,048 flops inside the L2
pipeline unit. Bank k is indexed by its own 9-bit H3 hash of the 42-bit line
address, each index bit being the parity of the address under a fixed mask.
The masks are a constant table in ``bft_pkg``, produced by a committed
generator that also writes the table of the Interface Specification. A line
hits when its bit is set in all four banks. Inserts and look-ups use no RAM,
so there is no array search.

The signature works only in a transaction that began with
``CTRL.sig_enable`` set. The CRU latches the enable at BEGIN with the policy
and broadcasts it. With the enable clear nothing is inserted, no Put carries
keep-sharer, and the victim order and capacity rule are those of Section 5.3.

11.2 Inserts
------------

An insert writes one bit in each bank in P2 of the pass that removes a line
from the L2 while the line is tracked in the current epoch. The victim line is
registered at the end of P1, and P2 computes its hash for the write. Only one
pass is in P2 per cycle, so there is at most one insert per cycle. Removal of
an S victim overwrites the way, and removal of an E or M victim moves it into
the writeback register. Both insert in the same way.

An inclusion eviction takes two passes. The probe's update pass removes the
line from the L1, and a later pass of the fill removes it from the L2,
possibly after choosing another victim in between. The probe's update pass
therefore writes the tracked bit of the L2 line when the probe found R set
by the live transaction, with R including transactional loads in stages L0
and L1, exactly as an L1 victim with R is marked. Without this the line
would sit in the L2 untracked between the two passes and would be dropped
without an insert. A snoop between the two passes finds it tracked.

A pass reads the signature in P1. P0 holds back an operation whose set is
in P1 or P2, and a removal pass is never a snoop pass, so every pass of the
removed line's set that follows the removal sees its insert. A snoop that
finds the line gone from the L2 always finds it in the signature.

The commit and abort pulses of the abort and commit engine clear all 2,048
bits in the cycle that clears the L2 current flags, and reset clears them
too. A snoop entry's live flag falls in the same cycle, so a hit taken
before the clear never counts afterwards.

11.3 Snoop look-up
------------------

Every snoop lookup pass reports a signature-hit flag beside the tracked
flag, from the same pass. The hash of the snoop's line is computed from the
SNP flit register before the pass, and the bank select and the AND of the
four banks are taken in P1 from flops, so no stage is added. The pass
reports the flag whether the line hits the L2, misses it or sits in a
writeback entry. The snoop handler counts the flag in S2 exactly as the
tracked bit, under the entry's live flag, so an Inv or FwdGetX conflicts
and a FwdGetS does not.

A conflict whose only cause is the signature flag, with no L1 R or W, no
fill set bit and no counted tracked bit, sends a pulse to the register block
for ``SIG_CONFLICTS`` with the decision. The insert in P2 sends the pulse for
``SIG_INSERTS``.

11.4 Keep-sharer Puts
---------------------

A Put of a line that the transaction still needs must keep the core listed
at the home. The pass that moves an E or M victim into the writeback
register looks the victim's line up in the signature in P2. The victim is
known only at the end of P1, when P1's look-up port already serves the pass
behind it, so P2 reads the four bits selected by the insert hash of the
victim before the insert writes them. The hit ORed with the victim's counted
tracked bit is the keep-sharer flag. It is written into the writeback
register with the line, travels with it into the writeback entry and is sent
in the ``tx`` bit of the PutM or PutE.

The look-up of the victim, and not the tracked bit alone, is needed for a
line that has left the L2 once, has been fetched again by a plain load of
the same transaction, and is installed untracked, possibly in E. Its second
Put would otherwise drop the core from the directory while the line is
still in the signature, and a write of another core would then take the
line without an Inv.

11.5 Victim choice
------------------

With the enable set, the L2 victim is taken from the first non-empty class
in the order free, clean (neither hinted nor tracked), tracked, hinted. A
tracked victim now costs only an insert, while a hinted line may have W set
in the L1 and cost an abort. The capacity abort is taken only when the probe
of a hinted victim finds W set, which includes W installed by a fill that
the probe waited for. A probe that finds only R marks the line tracked and
takes no abort.

11.6 Budgets
------------

Each index bit is an XOR tree of five levels over about 21 address bits,
followed by a 512-to-1 select in each bank and an AND of four, all from flops,
which fits the 2.5 ns cycle in P1. The victim path in P2 is the same tree and
select, followed by the OR with the tracked bit into the writeback register,
and the insert decode of the same hash drives the bank write enables. The L2
pipeline keeps one pass per cycle, and the conflicting-forward budget of 8
cycles, the load throughput and the commit and abort budgets are unchanged.
The signature adds about 2,100 flops with their reset, including the enable
and the two counters.