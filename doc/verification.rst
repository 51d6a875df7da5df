==============================
Beaufort-HTM Verification Plan
==============================

1. Approach
===========

The block is tested against the Interface Specification alone. The
reference model, the home node, the network and the core models are written
from it without reference to the RTL, and where the specification and the RTL
disagree the specification decides which one is fixed. Expected values
come from the model or from an independent implementation, never from the
design.

The top-level testbench ``tb_top`` instantiates 16 subsystems at the
testbench size (4 L1 sets, 16 L2 sets) with core IDs 0 to 15, one behavioural
home node and a network that keeps each channel first-in first-out per core
and adds random delay and backpressure. Each subsystem is driven by a core
model that runs transactions from a workload, retries aborted ones and falls
back to a lock after a fixed number of aborts. The hardest units also have a
testbench of their own. Every test runs under Verilator and under the
simulator, with assertions on, from fixed seeds.

2. Reference Model
==================

2.1 Scope
---------

The transaction-level model (``dv/model``) follows every core port, fabric
channel and register of each subsystem and predicts the outcomes listed
below.

===================== ======================================================================
Area                  Prediction
===================== ======================================================================
Commands              status and depth of every command response, the restart window, the
                      cause and code of every restart
Loads                 status of every response, and the value of every non-transactional
                      load against the coherence order of its word (Section 2.2)
Stores                drops outside a transaction, ``DROPPED_STORES``
Fabric                every message of the block against Section 6 of the specification, the
                      field values, the beat order, one request per line
Home node             the directory state and every error listed for the home model
Conflicts             for every SNP message that meets a read-set or write-set line, the
                      answer (Ack, AckData, or Nack with its level), whether the receiver
                      aborts and its cause, and its level afterwards. For every relayed
                      Nack, the requester's new level or its abort and cause (Section 2.3).
                      Counters of the conflict resolution unit at the end of every test.
Registers             every register value after reset, every counter at quiescence, and the
                      response of every APB transfer
Timing                the reset window, and in every test the restart after every abort and
                      the answer to every conflicting forward whose line the ports show in
                      the L1
===================== ======================================================================

Where the specification states that an order is free, the model accepts
every allowed outcome. The model does not predict which cycle an internal
event takes, so a counter is compared only when the block is quiescent.

2.2 Memory order and serializability
------------------------------------

A serializability checker keeps flat memory. At each commit point it replays
the committed transaction's stores in commit order, and it checks that every
transactional load of the transaction returned the value that flat memory held
at the commit point, taking the transaction's own stores into account.
A transaction that aborts is checked only for not leaking its stores, which
no other core may read.

Non-transactional loads are checked against the coherence order of their
word, which the home model records as it grants ownership. Period 0 of a line
is the memory at the last reset. Each grant of E or M opens a period, and the
owner's release closes it with the line's data (AckData or PutM, or the
memory for PutE). Inside a period the order holds the owner's stores in
program order. Each byte of a load is placed at every position of the order
that holds its value, and the load fails in these cases:

- no position holds the value,
- every position lies before the release of a period that closed before the
  load was accepted,
- every position lies before a position that the same core read with a load
  answered before this one was accepted,
- every position lies before the earliest position of the youngest older
  non-transactional store of the loading core to that byte,
- that store cannot be placed in any period yet.

A byte equal to the youngest older store of the loading core passes, because
the store buffer may still forward it. A store is placed in a period of its
core only when it was accepted before that period's release and after the
core's previous period began, so a store held in the store buffer across two
periods of its core would not be placed. A store that cannot be placed has
not been written into the L1, because its core has not owned the line since,
so the load must take its value from the store buffer. Committed stores are
logged at the COMMIT response, which can follow a release of the line, and
they are left out of the last two cases. The earlier check, which accepts the
value of any store of another core made at any time, is kept for a line whose
order is lost. That happens only when one subsystem is reset alone
(Interface Specification, Section 11), as in the ``reset_one_`` tests of
Section 3.2. The ports do not show which stores of the reset core had reached
memory, so every line that it had stored to loses its order for the rest of
the test, and its earlier stores count as those of another core, also for its
own later loads. In the final memory check each byte of such a line may hold
any store of any core or the memory at reset.
A load accepted after its core gave up its copy and answered before a new
copy arrived also fails. ``tb_top`` checks the own-store case a second time
at the load port of each core, from its own record of the stores that each
core had accepted, and prints how many load bytes it ordered that way.

The random tests and the workloads end with a check of the memory. Every
core first commits a transaction of one store to a private word. Its commit
point follows the write of that store into the L1, and stores become visible
in program order, so the commit shows every older store of the core visible.
Every word that a store wrote is then loaded once, without retries, by a
plain load spread over the cores. A word written by a committed transaction
must hold the value of the replay, and each byte of any other word must be
the youngest store of some core to it. The conserved total of a workload is
summed from these loads. The check was seen to fire on copies of the
testbench, not committed, in which the final loads were given a flipped bit
(888 of 889 words refused) or every load returned the value from before its
own core's stores.

2.3 Conflict model
------------------

The conflict model (``dv/model/bft_conflict_pkg.sv``) follows each subsystem
from its ports alone. It keeps the transaction, the policy and initial level
latched at BEGIN, the level with its valid bit, the stall state, and the
read-set and write-set lines. Port events do not show when the block applies
them, so the model keeps every state that the specification allows, as
listed below.

=================== =========================================================================
Item                How the model knows it
=================== =========================================================================
Start               between the acceptance of the outermost BEGIN and its OK response
Commit point        exactly 2 cycles before the OK response of the outermost COMMIT
Abort point         after its port event (Interface Specification, Section 4.5) and by the
                    restart
Read set            certain from the ``LdOk`` response of a transactional load, possible
                    from its acceptance
Write set           possible from the acceptance of a transactional store. The drain is not
                    seen at the ports, so a line is certain only after a Nack of a FwdGetS
                    of it, which only W set gives.
Level               a set of possible levels. A level seen in a REQ or a Nack on RSP keeps
                    only that level. For 16 cycles after a relayed Nack or a Nack on RSP a
                    REQ or Nack may still show the earlier level, because answers to SNP
                    messages of two lines can leave in the other order, and a Nack that
                    shows only that earlier level keeps the current one. A REQ may show
                    the level that the decision on a SNP message not yet answered gives.
Stall               from the Nack to the grant of its miss, within the window of Section
                    10.3 of the specification
Relayed Nack        applied for certain to a GetS of the active transaction, in a cycle
                    up to 8 cycles after its DAT flit. A Nacked GetX or Upgrade may be an
                    ownership request, whose Nack changes nothing, so both results are
                    kept.
=================== =========================================================================

For each answer to a SNP message the model forms every outcome of Section 8.3
over the possible activity, membership, levels and stall states, and the
answer must be one of them. A Nack must carry one of the predicted levels. An
Ack or AckData where a conflict was certain ends the transaction: its restart
must then give the conflict cause, or a capacity cause, which may come first.
A transaction so ended that commits fails. A capacity abort is predicted where
it is certain before the commit point, with more lines of transactional stores
in one L1 set than the L1 has ways, or more lines of such stores and of
transactional loads answered ``LdOk`` in one L2 set than the L2 has ways. A
commit of such a transaction fails as well. A relayed Nack is run through the requester rules of Section
8.4 for every possible level, and an abort that every level gives is required.
A SNP decision may be applied before a Nack received up to 8 cycles earlier,
so the levels that unanswered decisions can give, and the level of each Nack
answer, are also run through the rules of that Nack, and the aborts they give
are allowed.
A decision on a SNP message accepted before the previous transaction ended may
belong to either transaction and is counted as unchecked. Every test prints
the number of checked and unchecked answers.

``NACKS_SENT`` is predicted exactly. ``NACKS_RECEIVED``, ``RETRIES``,
``STALL_CYCLES`` and ``FUTILE_STALL_CYCLES`` are predicted as a range, whose
low end counts only the certain events and the certain part of each stall
window, and they are read over APB at the end of every test. A Nack or a retry
is certain only once the transaction is seen active after it (a transactional
load answered ``LdOk`` 8 cycles after the Nack, or the commit), because an
abort that the ports do not show, or show later, may come first.

The model also times, in every test, the restart of every abort. It is timed
from the later of its port event and the last DAT flit against the 30-cycle
limit of Section 4.5. The port event is the acceptance of the ABORT or BEGIN
command or of the DAT flit of the aborting Nack. A capacity abort is not
timed, because its fill may be answered by the L2 or wait for a store drain,
and the ports bound neither. A lost conflict is timed from its
answer instead, which the block sends after the abort point, against the 24
cycles that Section 4.5 gives from that point, because the snoop may wait for
the L1 fill of its line before its decision.

The first RSP flit of a conflicting forward is timed against the 8-cycle
limit of Section 12 whenever the ports show its line in the L1 in the cycle
its SNP message is accepted. Cycles in which RSP is held by backpressure are
not counted. Every Nack is a conflict. Any other answer is one when the
transaction is certainly active and the line a certain member, and it then
belongs to an abort. Answers to Inv are not timed, because the target covers
forwards only. A line held in the L1 while a granted fill of it waits for its
install counts as held, and no time is allowed after a fill, because Section
6.6 decides such a snoop at once.

The ports do not show the L1 install of a fill. It may follow the CompAck and
the answers of the loads that the fill serves, and an L1 fill that the L2
answers is not seen at all. A snoop of a line that the L1 does not hold waits
for that install, so the model takes a line to be in the L1 only from one of
the events listed below, and only until an event that may remove it.

============================== ===================================================================
Event                          Line afterwards
============================== ===================================================================
Commit point                   in the L1, for every line of a transactional load answered
                               ``LdOk`` and of a transactional store of the transaction, because
                               Section 5.2 of the specification commits only once every request
                               is done and every store written. A load that the store buffer may
                               have answered alone is left out.
Nack of a FwdGetS              in the L1, with W set until the transaction ends
Nack of a FwdGetX or an Inv    in the L1, unless a transactional load of the line was unanswered
                               at the acceptance of the SNP message or later, because a load in
                               the L1 pipeline counts as R before a fill of its line is on its way
Ack or AckData of a FwdGetX    removed
or an Inv
PutM or PutE of the line       removed
Nack on DAT of a GetX or an    removed, because a Nack of an Upgrade of a lost line invalidates
Upgrade                        it
Restart after an abort         removed, for every line with a transactional store of the
                               transaction
============================== ===================================================================

Lines enter an L1 set only through the loads and stores of its own core, and
a fill evicts a line only from a full set. An L1 set that has seen at most
eight lines of its core since reset therefore evicts nothing, and a line shown
there stays. In a set that has seen more, a read-set line can move to the L2
as a tracked line and be Nacked from there, so only a line with W shown by a
Nack counts as held. A forward Nack whose line is not shown in the L1 is not
timed. Every test prints the number of forward Nacks and how many of them were
timed. Every L1 set of the ``random`` tests sees more than eight lines, so
their Nacks are timed only on such a write-set line.

Committed transactions are replayed in the order of their COMMIT responses.
The response follows the commit point by a fixed delay, and a transaction
that accesses a line written by another can reach it only after that other
transaction's commit point, so the response order is a valid commit order.
Transactions answered in the same cycle do not conflict and are replayed in
core ID order.

3. Test Plan
============

3.1 Unit tests
--------------

The unit testbenches are listed below. Each line of a ``tests.list`` is one
test, and every test runs under both simulators. There are 83 unit tests.

=================== ================================ ==================================================
Testbench           Tests                            Checks
=================== ================================ ==================================================
``tb_core_port``    ``core_port_random``,            command table, restart window and handshake,
                    ``core_port_seed7``              nesting overflow, software codes, against a
                                                     command model
``tb_abort_commit`` ``abort_commit_seed1``,          commit latency, commit against a snoop decision,
                    ``abort_commit_seed5``           abort with fills outstanding, nesting, capacity,
                                                     withdrawn aborts
``tb_cru_smoke``    ``cru_smoke``                    each receiver case and requester rule, directed
``tb_cru``          ``cru_rules_seed1``,             random decisions and Nacks against a model of the
                    ``cru_rules_seed4``              six cases, the requester rules and the event order,
                                                     every pair of events offered in one cycle
``tb_backoff``      ``backoff_bounds_counters``      retry delay of each growth step within its
                                                     range and uniform over it, steps changed every
                                                     cycle, stall and futile-stall counts
``tb_apb_regs``     ``apb_regs_seed1``,              reset values, access, unmapped errors, counter
                    ``apb_regs_seed9``               saturation and clearing
``tb_store_buffer`` ``sb_random``,                   program order, byte forwarding across the wrap,
                    ``sb_forward_wrap``,             drain resend, abort drops, miss wake, ownership
                                                     requests with the flag and epoch of their store,
                    ``sb_forward_bytes``,            ownership requests sent in age order while their
                    ``sb_abort_mix``,                channel is ready in 10 % or 5 % of the cycles,
                    ``sb_miss_wake``,                the latter with aborts
                    ``sb_own_backlog``,
                    ``sb_own_abort``
``tb_l1_pipe``      ``l1_pipe_basic``,               hits, misses, forwarding, drains, clean-copy push,
                    ``l1_pipe_random``,              probes against loads, drains and fills, capacity,
                    ``l1_pipe_random_tx``,           gang operations, a drain squashed by an abort,
                    ``l1_pipe_probe_random``,        stalls, reset in traffic, throughput
                    ``l1_pipe_stall``,
                    ``l1_pipe_reset``,
                    ``l1_pipe_push``,
                    ``l1_pipe_probe_load``,
                    ``l1_pipe_probe_drain``,
                    ``l1_pipe_probe_fill``,
                    ``l1_pipe_capacity``,
                    ``l1_pipe_gang``,
                    ``l1_pipe_squash_abort``,
                    ``l1_pipe_throughput``
``tb_l1_sb``        ``l1sb_basic``, ``l1sb_banks``,  the L1 pipeline with the real store buffer
                    ``l1sb_forward``, ``l1sb_push``, beside it, against models of the L1 MSHRs
                    ``l1sb_probe_load``,             and the L2 and a model of the L1 contents:
                    ``l1sb_probe_fill``,             hit latency, merging, bank conflicts,
                    ``l1sb_probe_drain``,            byte-exact forwarding from the youngest older
                    ``l1sb_victim``,                 store, victim choice and the pseudo-LRU order
                    ``l1sb_capacity``,               of installs, capacity abort, set bits, gang
                    ``l1sb_gang``,                   clear and invalidate, push and its second
                    ``l1sb_commit_load``,            permission check, probes against loads, drains
                    ``l1sb_reset_first``,            and fills, every look against the model,
                    ``l1sb_throughput``,             backpressure, reset in traffic and accesses
                    ``l1sb_random``,                 held from before the end of initialization
                    ``l1sb_random_stall``,
                    ``l1sb_random_dense``,
                    ``l1sb_probe_random``,
                    ``l1sb_probe_random_tx``,
                    ``l1sb_probe_random_tx_seed8``,
                    ``l1sb_probe_random_tx_seed29``,
                    ``l1sb_probe_victim``,
                    ``l1sb_reset``
``tb_l1_mshr``      ``l1m_random``, ``l1m_full``,    merging, full table, fills, Nack backoff, abort
                    ``l1m_merge``,                   with retries pending, drain wake, backpressure,
                    ``l1m_nack_backoff``,            growth step of every Nack and a retry never
                    ``l1m_abort_retry``,             before its delay (at exactly its delay in
                    ``l1m_drain_wake``,              ``l1m_backoff_growth``), a drain taken by an
                    ``l1m_backpressure``,            entry of its line that asks for write
                    ``l1m_backoff_growth``,          permission (``l1m_drain_merge``), requests of
                    ``l1m_drain_merge``,             ended transactions handed back by the L2 or
                    ``l1m_drain_kept``               taken back from the request register, the
                                                     fill status of an ended transaction, and at
                                                     least 20 drains that take an entry kept for
                                                     them while loads fill the table
                                                     (``l1m_drain_kept``)
``tb_l2_snoop``     ``l2_random``, ``l2_random_tx``, L2 pipeline and snoop handler, transactional
                    ``l2_random_reset``,             snoops, reset in traffic from a random state,
                    ``l2_random_pressure``,          traffic on one set, the design review cases
                    ``l2_directed``                  DR-1 to DR-10 at unit level, one SNP per cycle,
                                                     a conflicting forward behind a look the L1
                                                     refuses, an L1 look answered 256 epochs late
``tb_l2_mshr``      ``l2m_mixed``, ``l2m_sparse``,   request and writeback entries, REQ fields, Nacks,
                    ``l2m_contended``,               stale Puts, DAT stalls, random initial state
                    ``l2m_nack_heavy``,
                    ``l2m_random_init``
``tb_l2_sys``       ``l2s_random``,                  the whole L2 side against the home node model:
                    ``l2s_random_tx``,               data of every fill, answer and writeback, one
                    ``l2s_reset``,                   request per line, CompAck after the update
                    ``l2s_pressure``,                stage, Nack hand-off, missed or spurious
                    ``l2s_beat_gaps``,               conflict decisions, stale hints, full request
                    ``l2s_directed``                 and writeback entries, victim order, the L2
                                                     races of the Design Review, Section 3
library             ``fifo_random``,                 the shared cells
                    ``arb_random``,
                    ``lfsr_period``,
                    ``rst_sync_timing``,
                    ``ram_views``
=================== ================================ ==================================================

The L1 pipeline hands over every load miss as GetS, so in the product a drain
never meets an entry of its line that asks for write permission without
holding a drain. ``l1m_drain_merge`` gives half of its load misses the GetX
type to reach the merge rule of such an entry at the unit's ports.

3.1.1 L2 system testbench
~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_l2_sys`` connects the L2 pipeline, the L2 MSHRs and the snoop handler
as in ``bft_top`` to the network and home node models of ``dv/lib``. The
block is core 0 of the home, and cores 1 to 15 are agents that send GetS and
GetX, write lines they own, evict them with PutM or PutE, and answer snoops
with Ack, AckData or Nack. The L1 side is modelled from the channel structs:
L1 MSHR misses, ownership requests, victims, clean-copy pushes and probe
answers, with transactions, commits, aborts and a conflict decision model.
The testbench keeps the latest value of every line, and every fill to the L1,
every answer with data and every writeback must carry it. REQ, RSP and DAT
of the block are held at random, DAT only at message boundaries except in
``l2s_beat_gaps``. ``l2s_reset`` resets the block, the home and the agents
in mid-traffic from a random MSHR state. After every reset an L1 request
offered from the release must be taken between 16 and 30 cycles later.

The directed test ``l2s_directed`` resets before each step and checks exact
counts. With DAT held, 16 misses and 24 ownership requests leave exactly 32
requests open. With REQ held after 16 owned lines of one set, nine fills leave
exactly 8 writebacks, and forwards and an Inv meet them. An Upgrade ends with
Grant, with Data after an Inv, and with a Nack after an Inv. A Nacked
ownership request of a transaction reaches neither the L1 nor the CRU. A tracked line
and a plain line are snooped in consecutive cycles. With the L1 fill held,
spaced L2 hits fill the four-entry fill queue and the four-entry request
buffer and no more. A fill into a full set of clean lines must not take a
line used since the recent-use bits were last cleared, and a line given back
by the L1 while another line's fill waits must not be probed at eviction.
Two sharers Nack one transactional GetX, first at different levels and then
at one level, so the home ranks the Nackers once by level and once by core ID.

3.2 Top-level tests
-------------------

The top-level tests run ``tb_top`` with the plusarg ``+test=<name>`` and a
fixed ``+seed``. The 72 lines of ``dv/top/tests.list`` are listed below. The
five tests from ``contention`` to ``snoop_latency`` measure the targets of the
specification.

==================== =========================================================================
Test                 Checks
==================== =========================================================================
``smoke``            non-transactional loads and stores end to end on one core
``random_seed1`` to  random plain traffic on 16 cores, with short transactions on word 7 of the
``random_seed3``     shared lines, which plain traffic leaves alone, and their serializability
``randinit``         the random test from a random initial state of every flop
``reset_seed1``,     reset in mid-traffic after the configuration registers are written,
``reset_seed2``      with both load ports, the store port and an APB read waiting from the
                     first cycle after it, then the registers and the serializability of
                     the transactions that follow
``reset_one_sharer`` subsystem 5 holds four lines in S beside cores 1 to 3 and four in E,
                     and is reset alone while the home holds an Inv or a FwdGetS of each
                     line for it with requests queued behind, then again at a random point
                     of an unheld burst. Checks that every waiting request completes, the
                     data of every store on every core, and the first access of the reset
                     core (Section 11 of the specification)
``reset_one_owner``  subsystem 5 holds four lines in M and is reset while a forward of each
                     waits on it, with loads, stores and a transaction of other cores queued
                     behind, its own GetS queued behind another core and its own GetX in
                     service. Checks that all of them complete, the lost-order rule on the
                     M lines, that its buffered store is gone, and the data of every store
                     made after the reset
``reset_one_random`` a short random test on 16 cores in which subsystem 5 is reset alone two
                     or three times, then serializability, the final memory and the counters
``registers``        register map, reset values, errors and a clearing write
``restart_window``   commands and transactional accesses between abort and restart
``unused_op``        command op value 3 inside and outside a transaction
``store_forwarding`` own stores seen by the next load on every core, each value taken from a
                     single load: a store behind a miss, two masked stores merged, a store
                     waiting for its Upgrade, a transaction's own stores, and the plain data
                     of a dirty line kept across the abort of a transaction that wrote it
``bank_transfer``    bank transfer workload, conserved total, serializability
``hot_counter``      hot counter workload, final count
``hot_counter_rw``   hot counter workload under the requester-wins policy (``+policy=0``)
``zipf_mix``         Zipf-skewed key mix, serializability
``contention``       hot counter on 16 cores, a commit in every 4,000-cycle window
``throughput``       load throughput target on a resident hit stream, half transactional,
                     counting only loads answered ``LdOk`` and with the COMMIT answered OK
``commit_latency``   commit response latency for write sets from 0 lines to the whole L1
``abort_latency``    restart latency after explicit aborts with a read and write set and no
                     fill outstanding
``snoop_latency``    first RSP flit of a conflicting forward answered with a Nack within 8
                     cycles in mixed streams
``level_saturate``   case 4 at the top of the range with ``INIT_LEVEL`` at 63, where a receiver
                     at 63 Nacks a requester at 63 and stays at 63, and a receiver at 62 with
                     ``INIT_LEVEL`` 62 rises to 63. Checks the level of every Nack and
                     request on the ports, ``STATUS`` of six cores inside their transactions,
                     ``NACKS_RECEIVED`` and ``RETRIES`` exactly, and every commit
``level_underflow``  both underflow rows of the requester rules, a requester with
                     ``INIT_LEVEL`` 0 Nacked at 32 and one with 32 Nacked at level 0. Checks
                     the Nack levels, one request without a level and no retry, the restart
                     cause, ``LAST_ABORT``, ``ABORTS_5`` and a commit after the abort
``ownership_nack``   a transactional store whose ownership request is Nacked at level 0,
                     which the requester rules would turn into an abort, and a younger store
                     to a line no other core holds. The home holds every DAT flit to the
                     core until the Nacker has committed, so the stores may drain in either
                     order. Checks that the core does not abort, that the drain of the line
                     asks once, within ``BACKOFF_MIN`` (200) of the Nack and so before any
                     retry, and is granted, that no other request of the line follows, the
                     commit, and ``NACKS_RECEIVED`` at 0
``random_levels``    a short random test on eight lines, half of its operations
                     transactions, with ``INIT_LEVEL`` at 1 on every core (``+init_level=1``)
``put_fwdgets_m``    core 2 writes 16 lines of one L2 set and a 17th load evicts one with a
                     PutM, which the home holds. A FwdGetS from core 6 and then an Inv from
                     core 11 must be answered before the PutAck, with AckData M of the
                     evicted line and with Ack. Then a single Put carrying the line, its
                     PutAck, the line loaded on two cores, and the final memory
``put_fwdgetx_m``    the same with a FwdGetX from a store of core 6 in place of both
``put_fwdgets_e``    ``put_fwdgets_m`` with 16 loaded lines, a PutE and AckData E
``put_fwdgetx_e``    ``put_fwdgetx_m`` with 16 loaded lines, a PutE and AckData E
``put_offer_gets_m`` ``put_fwdgets_m`` with REQ of core 2 held, so the PutM has not left the
                     port when the forward arrives
``put_offer_getx_e`` ``put_fwdgetx_e`` with REQ of core 2 held in the same way
``backoff_narrow``   the requesters' reads of the write set of core 0 Nacked until its commit,
                     with ``BACKOFF_MIN`` 48, ``BACKOFF_MAX`` 52 and REQ always ready, and
                     every GetS retry timed against both bounds
``backoff_reversed`` the same with ``BACKOFF_MIN`` 40 and ``BACKOFF_MAX`` 12, taken as 40
``backoff_wide``     the same with ``BACKOFF_MIN`` 3 and ``BACKOFF_MAX`` 400, and at least one
                     quiet retry later than the 96 cycles that the reset bounds allow
``backoff_random``   one round of those Nacks, then short random traffic, with the bounds of
                     ``+backoff_min=16`` and ``+backoff_max=160``
``apb_edges``        reads and writes at offsets 1 to 3 of every register and at 20 unmapped
                     or aliased addresses on 4 cores with counters away from zero, each
                     answered in its first access cycle with an error and zero data, then
                     every register and counter read back unchanged
``layout_smoke``     ``smoke`` at the layout size (``tb_top_layout.f``)
``layout_random``    ``random`` at the layout size
``capacity_l1``      one core commits transactional stores to eight lines of one L1 set, then
                     stores to those and a ninth line of the set and must abort with
                     ``CauseL1Capacity``: COMMIT answered ABORTED, one restart of that cause,
                     ``LAST_ABORT`` inside the restart window and after it, ``ABORTS_3`` and
                     ``COMMITS``, and plain loads of two cores that see none of the aborted
                     stores. ``ABORTS_3``, read back to back, bounds the abort point, and the
                     restart must follow within 24 cycles of the later of that bound and the
                     last DAT flit. A third transaction commits again.
``capacity_l2``      the same for ``CauseL2Capacity`` and ``ABORTS_4``, with transactional loads
                     of sixteen lines of one L2 set that commit, then those loads and a
                     transactional store to a seventeenth line of the set. Its third
                     transaction has no access.
``capacity_l2_sure`` transactional loads of twelve lines of one L2 set, each answered
                     ``LdOk``, then stores to four more lines and a seventeenth, so the
                     conflict model must predict the ``CauseL2Capacity`` abort. Checks that
                     prediction and the rest as ``capacity_l2``, then a commit of the sixteen
                     lines after the restart and the final memory
``capacity_l1_busy`` ``capacity_l1`` on core 0 while cores 3 to 5 run plain loads and stores
                     of 16 pool lines, with the prediction of the conflict model, at least
                     one REQ or DAT flit of those cores between the aborted BEGIN and its
                     restart, a commit after the restart of eight lines of the set (one of
                     them the ninth) and two reads of another set, and the final memory
``put_several``      core 2 writes 16 lines of one L2 set, begins a transaction on three of
                     its lines in other sets and loads three more lines of the set, whose
                     fills the home holds on DAT until all three GetS have left. The three
                     Puts are held as in ``put_fwdgets_m``. A FwdGetS from core 6 and then
                     an Inv from core 11, a FwdGetX from core 7 and a FwdGetS from core 8
                     must each be answered from the buffered line before its PutAck, and the
                     transaction must commit while the Puts wait. Then a single Put of each
                     line, its PutAck, the lines loaded on two cores, and the final memory
``status_fields``    ``STATUS`` of core 2, at the initial level after it Nacks a FwdGetS, and of
                     core 3, one level below and stalled by those Nacks, before and after the
                     commits of both
``case_levels``      cases 1 (Nack), 2, 3, 3b and 6 (both outcomes) of Section 8.3 of the
                     specification in one chain of levels on five cores
``case_ties``        case 1 with the receiver aborting, and case 4 both ways by core ID,
                     also with a stalled receiver that Nacks without rising
``case_low_ties``    case 5 both ways at level 31, with the requester's ``CauseNackOrder``
                     abort and the receiver's abort
``policy_rules``     ``INIT_LEVEL`` and ``CTRL.policy`` written inside a transaction taking
                     effect at the next BEGIN, and a requester-wins core Nacked by a
                     chain-level core (no level, stall, ``NACKS_RECEIVED``, retry after
                     ``BACKOFF_MIN``)
``counter_clear``    a clearing write to ``STALL_CYCLES`` inside a stall, read there as
                     r - w, and writes of any value clearing counters that are not zero
``full_smoke``       ``smoke`` at the full size (``tb_top_full.f``)
``full_random``      ``random`` at the full size, on a pool that puts lines of every L2 set of
                     one L1 set beside the victims of one L2 set (Section 3.2.1)
==================== =========================================================================

In the four capacity tests and ``status_fields`` every ``STATUS``
read is checked field by field. With no transaction active it must be zero.
Otherwise the active bit and the depth must match the command responses, and
the level and the stalled bit must be among those the conflict model allows,
or the whole register zero where the model allows an abort not yet shown.
``capacity_l1`` also reads it at depth 2, and the capacity tests read it in the
restart window.

``store_forwarding_sim2`` runs ``store_forwarding`` with the simulator's
seed 2. The remaining 17 lines keep a test and seed of a sweep with its simulator's
seed (``sim_seed=N``), as described below: ``random_seed12``,
``random_seed2_sim2``, ``random_seed4_sim4``, ``random_seed6_sim6``,
``randinit_seed12``, ``randinit_seed2_sim2``, ``randinit_seed4_sim4``,
``randinit_seed6_sim6``, ``bank_transfer_seed2``, ``bank_transfer_seed3``,
``bank_transfer_seed5``, ``bank_transfer_seed6``, ``bank_transfer_seed12``,
``bank_transfer_seed13``, ``zipf_mix_seed2``, ``zipf_mix_seed3`` and
``layout_random_seed13``.

The five tests from ``case_levels`` to ``counter_clear`` give every level by
earlier conflicts or by ``INIT_LEVEL``, and every retry delay a fixed value
(``BACKOFF_MAX`` equal to ``BACKOFF_MIN``), so each decision is certain. They
compare as values the Nack and its level on RSP and DAT, the restart cause and
``LAST_ABORT`` of each abort, ``STATUS`` with its level and stall bit, the
level of each request and retry, the data of each load and the counters,
where the conflict model accepts a set of outcomes. Each expected level is
derived in a comment from the case table and is also run through the
decision and requester functions of the conflict model. A write-set line
counts as written 40 cycles after the CompAck of its fill, because the
specification bounds neither the drain of a store after an ownership request
nor any other store wait. A Nack whose application aborts its requester
comes in the cycle of the abort point, which Section 10.3 does not place
before it, so ``NACKS_RECEIVED`` of that requester may read 1 or 2. Counter saturation at ``0xFFFFFFFF`` is not reached by any test.

Every top-level test drives random backpressure on REQ and RSP and random
delays on SNP and DAT. The meeting cases of Section 9 of the specification
and the corner cases of Section 3.4 are run in ``tb_directed`` instead, and a
forward that meets a waiting Put is also run by the ``put_`` tests. The
reference model and the conflict model run in every top-level test, which
ends with the counters of every subsystem read over APB against them.

Every top-level test also checks the handshake rule of Section 3.2 of the
specification in every subsystem. Once a valid is high without its ready,
the valid and its payload must stay unchanged until the transfer. This is
checked on the block's REQ, RSP and restart outputs and on the SNP, DAT,
load, store, command and APB requests that the testbench drives. The load
and command responses have no ready and are not checked. After cycle
``L2Sets + 16`` every APB access phase must find ``apb_pready_o`` high. Each
run prints the cycles it saw held on each channel.

The ``reset_one_`` tests hold ``rst_ni`` of subsystem 5 low for 4 to 24
cycles while the other subsystems run, asserting and releasing it at a falling
clock edge. At the assertion the network discards every flit in flight to and
from the core, and its core model drops its requests in flight and its
program. The home carries out the clean-up of Section 11 of the
specification. The core leaves every sharer set and owner field, its queued
requests are dropped, and a transaction that waits on its answer goes on as
if it had answered Ack, so a GetS whose owner was reset is served E from
memory. A request of the core itself that is in service ends without an
answer, once the other cores have answered its SNP messages. A period of the
coherence order that the core held closes with the memory data. Its conflict
model, register model and counters start again from their reset values. No
ready or valid of the core may be high in its reset and in cycles 0 to 16
after the release. In ``reset_one_sharer`` and ``reset_one_owner`` its two
loads and a store wait from cycle 0 and must be accepted by cycle 32, with DAT
ready by then. The home holds the SNP messages of a core on request, as a home
may delay its own flits, which keeps a forward or an Inv waiting on the core
at the assertion. The reset is applied only while no command of the core is in
flight, because a commit point whose response the reset drops would not be
seen by the models. In ``reset_one_random`` the reset core stores only to
words 0 to 6 of pool lines 0 to 7 and to its own lines, and its transactions
are plain BEGIN and COMMIT without the fallback lock, so the transactions of
the other cores on word 7 keep their values across its resets.

In the first four ``put_`` tests the home holds the Put, and every later REQ
message of core 2, until the forwards have been answered, as a home may delay REQ
acceptance. The ``put_offer_`` tests instead hold REQ ready low at the port
from the departure of the 17th line's GetS. The answer data, the final
memory and the loads of the line come from the memory at reset and the logged
stores of every core. Each test fails if its case is not reached, which
includes a victim outside the set, a Put of the wrong kind, and a Put that
left the port too early or never reached the home.
Every top-level test also times the retry of each Nacked GetS at the REQ port
from the acceptance of its Nack on DAT, as Section 6.5 of the specification
gives it. The retry must leave at least ``BACKOFF_MIN`` cycles after the Nack,
and, when REQ was ready and the core had no other transfer at any port in
between, at most the effective ``BACKOFF_MAX`` plus 32 cycles. The bounds are
taken from the APB writes seen at the port, over the 8 cycles in which the
Nack can be applied. A retry with a restart raised since its request was sent is not
timed, because the abort may have cancelled it. Nacked GetX and Upgrade requests are
not timed, because the ports cannot tell an ownership request, which is not
retried, from a drain miss. Every test prints these counts, and every APB
transfer is checked for an answer in its first access cycle and for the error
and zero data of an address outside the map.

Seed sweeps run outside ``make test`` with ``dv/top/sweep_seeds.py``, so no
make target measured the sweep figures below. The script gives each seed both
as ``+seed``, the stimulus of the random tests, and as the simulator's seed,
which sets the delays of the network and the core models. The runner gives
every test the simulator's seed 1 unless its line of ``tests.list`` names
another with ``sim_seed=N``, so a failing test and seed of a sweep is kept as
a line with both ``+seed=N`` and ``sim_seed=N``.

One sweep was run, under the simulator only, on seeds 2 and 3 of
``random_seed1``, ``bank_transfer`` and ``zipf_mix`` (6 runs, two at a
time). ``zipf_mix`` passed on both. ``random_seed1`` failed on both with the
read-set fault then listed in the known issues, and seed 3 is kept as
``random_seed3``.
``bank_transfer`` failed on both with ``RETRIES`` below the model's low bound.
The model counted the GetS of a new transaction after a Nack in the one
before as a certain retry, although the abort cancels the retry. After that
fix both seeds of ``bank_transfer`` pass under the simulator.

A second sweep was run on revision a083384 (RTL as in dbd0a1b), with Verilator
models built without coverage, three runs at a time on the shared machine.
It covered the ten tests below, each with ``+seed=N`` and the simulator's seed
``N``. Seed 1 was left out, because it is the line of ``tests.list`` run by
``make test``. The sweep was stopped after about two hours, so the 20 seeds
were not reached. The seeds run are given in the next table.

=================== ===================== ================ ==================================
Test                Simulator seeds       Verilator seeds  Failing (seed, simulator)
=================== ===================== ================ ==================================
``random_seed1``    2, 3, 4, 12           2, 3             (4, sim.), (12, sim.), (2, Ver.)
``reset_seed1``     2, 3, 4, 12           2, 3             none
``randinit``        2, 3, 4, 12           2, 3             (4, sim.), (12, sim.), (2, Ver.)
``bank_transfer``   2, 3, 4               2, 3             (3, sim.)
``hot_counter``     2, 3, 4               2, 3             none
``zipf_mix``        2, 3, 4               2, 3             (2, Ver.), (3, Ver.)
``contention``      2, 3, 4               2, 3             none
``throughput``      2, 3, 4               2, 3             none
``hot_counter_rw``  2, 3, 4               2                none
``layout_random``   2, 3, 4               2 to 7           none
=================== ===================== ================ ==================================

Of the 56 runs, 9 failed. Each failing test and seed is kept as a line of
``dv/top/tests.list``, and each was listed in the known issues until its fault
was fixed: three restarts later
than the 24 cycles of Section 4.5 of the specification (``random`` and
``randinit`` at seeds 2, 4 and 12), a conflicting forward answered with a Nack
after 10 cycles (``bank_transfer`` at seed 3), the fallback lock-word fault
(``zipf_mix`` at seed 2) and a restart cause that the conflict model did not
allow (``zipf_mix`` at seed 3). ``randinit`` failed exactly where ``random``
did, under both simulators. The latency tests, whose stimulus is fixed and
whose delays follow the simulator's seed, were not swept.

No ``RETRIES`` failure was seen in this sweep.

The first sweep over all 20 seeds was started on revision 669f995, with the
ten tests of the table above on seeds 1 to 20 under both simulators, 400 runs
in all. No other top-level test draws random stimulus (``smoke``,
``registers``, ``restart_window``, ``unused_op``, ``layout_smoke`` and the
three latency tests are directed). Seed 1 is included, so its runs repeat
lines of ``make test``. The runs were made from a copy of that revision, so
that the testbench changes made during the sweep did not reach them. The
Verilator models were built without coverage with one make job. At most three
runs or builds went at a time on the shared machine, whose load average
stayed between 28 and 45. A run took 75 to 690 s under the simulator and 7 to
110 s under Verilator, and the ``tb_top.f`` model took 90 minutes to build.
The runner's build limit of one hour was too short at that load, so that
model was built outside the runner and run with ``--reuse``, and the limit is
now the ``--build-timeout`` option of ``sweep_seeds.py``. The runs that
finished are given in the next table.

=================== ===================== ================ ==================================
Test                Simulator seeds       Verilator seeds  Failing (seed, simulator)
=================== ===================== ================ ==================================
``random_seed1``    1 to 4                1 to 6           (6, Ver.)
``reset_seed1``     1 to 4                1 to 6           none
``randinit``        1 to 4                1 to 6           (6, Ver.)
``bank_transfer``   1 to 4                1 to 6           (1, sim.), (2, sim.), (1, Ver.), (2, Ver.), (3, Ver.), (6, Ver.)
``hot_counter``     1 to 4                1 to 6           none
``zipf_mix``        1 to 4                1 to 6           (2, Ver.)
``contention``      1 to 4                1 to 6           none
``throughput``      1 to 4                1 to 6           none
``hot_counter_rw``  1 to 4                1 to 6           none
``layout_random``   1 to 3                none             none
=================== ===================== ================ ==================================

Of these 93 runs, 9 failed.

- ``bank_transfer`` at seed 1 failed under both simulators with the late
  Nacks and the ``CauseNackOrder`` restart that the known issues then listed
  for its own line of ``tests.list``, at the same cycles.
- ``bank_transfer`` at seed 2 failed under the simulator because
  ``NACKS_RECEIVED`` of core 12 read 1 where the conflict model allowed 2 to
  7. The trace showed a Nack taken one cycle after an Inv that the core lost,
  and the levels showed that the block applied the snoop decision first. The
  model had counted that Nack as certain. It was a testbench fault, fixed as
  described in Section 2.3, after which the run passes under the simulator.
  It is kept as the line ``bank_transfer_seed2``.
- ``bank_transfer`` at seed 2 failed under Verilator on a conflicting forward
  of a write-set line answered with a Nack after 15 cycles, with nothing at
  the ports to excuse it. It was listed in the known issues.
- ``bank_transfer`` at seed 3 failed under Verilator as its line
  ``bank_transfer_seed3`` does, on a conflicting forward answered after 13
  cycles.
- ``random_seed1`` and ``randinit`` at seed 6 failed under Verilator on a
  conflicting forward answered after 15 cycles, and ``bank_transfer`` at seed
  6 on the ``NACKS_RECEIVED`` bound of the model before its fix. The three are
  kept as lines of ``tests.list`` and were listed in the known issues.
- ``zipf_mix`` at seed 2 failed under Verilator as its line
  ``zipf_mix_seed2`` does, on the ``NACKS_RECEIVED`` bound. Its trace shows
  the same Nack pattern as ``bank_transfer`` at seed 2, but the Verilator
  model was not rebuilt to confirm the fix.

The sweep was stopped after these 93 runs, because the design had changed
under it. A second copy of the same revision ran under the simulator alone on
two otherwise idle cores: all ten tests on seeds 12 and 13 and
``random_seed1`` on seed 14, 21 runs, of which 3 failed. ``bank_transfer`` at
seed 12 answered a conflicting FwdGetS with a Nack after 9 cycles,
``layout_random`` at seed 13 one after 12 cycles, and ``bank_transfer`` at
seed 13 failed on the ``NACKS_RECEIVED`` bound of the model before its fix.
They are kept as the lines ``bank_transfer_seed12``,
``bank_transfer_seed13`` and ``layout_random_seed13``. On the RTL of
revision 0ba3876 all three passed under the simulator, and under Verilator
``bank_transfer_seed13`` failed on a conflicting forward answered after 9
cycles, which was listed in the known issues. The other 286 runs of the 400
were not made on 669f995.

A sweep of the RTL of revision 0ba3876 was then started under the
simulator alone, on two cores, seed by seed from seed 1. It was stopped
after 62 runs, all ten tests on seeds 1 to 6 and two on seed 7. Every run
passed except ``bank_transfer`` at seeds 2 and 5, which answered a
conflicting forward with a Nack after 9 and 10 cycles. They are the lines
``bank_transfer_seed2`` and ``bank_transfer_seed5``, which were listed in
the known issues, and both passed under Verilator. The 20 seeds under both
simulators were therefore not completed on any one revision.

The conflict model was then changed to time every conflicting forward whose
line the ports show in the L1, with no window after a fill (Section 2.3). It
was run on the RTL of revision b4098af, under the simulator on the tests of
the following table and under Verilator on those that use ``tb_top.f``, with
a model built without coverage. ``layout_random`` needs a Verilator model of
its own and was not run under Verilator. No make target is recorded for these
runs. The last column gives the forward Nacks that the model timed and those
it saw, under the simulator.

========================= ========= ========= ================
Test                      Simulator Verilator Nacks timed
========================= ========= ========= ================
``smoke``                 pass      pass      0 of 0
``random_seed1``          pass      pass      0 of 5
``random_seed2``          pass      pass      0 of 3
``bank_transfer``         fail      fail      29 of 43
``bank_transfer_seed2``   fail      pass      28 of 35
``bank_transfer_seed3``   pass      fail      28 of 34
``bank_transfer_seed5``   fail      fail      36 of 48
``bank_transfer_seed6``   pass      fail      18 of 25
``bank_transfer_seed12``  fail      fail      25 of 28
``bank_transfer_seed13``  pass      fail      38 of 46
``zipf_mix``              fail      fail      17 of 23
``zipf_mix_seed2``        pass      fail      11 of 18
``zipf_mix_seed3``        fail      fail      13 of 15
``hot_counter``           pass      pass      0 of 2
``contention``            pass      pass      0 of 2
``snoop_latency``         pass      pass      161 of 169
``layout_random``         pass      not run   0 of 1
========================= ========= ========= ================

Every failure is a Nack later than 8 cycles to a forward of a line held in
the L1, accepted 11 to 42 cycles after the Grant of an Upgrade of that line,
and each failing test was listed in the known issues. A Verilator run stops at
its first error, so only the first late Nack of each test is known there.
The other 19 lines of ``tests.list`` that use ``tb_top.f`` were run under
Verilator on the same model and all passed. They were not run under the
simulator, and ``layout_smoke`` and ``layout_random_seed13`` were not run.
On the RTL of revision 9969934, which splits the units into modules,
``bank_transfer``, ``zipf_mix`` and ``snoop_latency`` were run again under
the simulator and gave the same late Nacks and counts.

After the change that decides a snoop of a held line without waiting for its
granted fill (RTL of revision 4003d2f), the ten failing tests of the table
passed under both simulators, with the worst Nack after 6 cycles, each run on
its own through the test runner.

A 20-seed sweep of the ten default tests of ``sweep_seeds.py`` under both
simulators was started on that RTL. It was stopped after two runs, to leave
the machine to the last check of the revision before it landed. Both runs
(``random_seed1`` and ``reset_seed1`` at seed 1, under the simulator)
passed. A second sweep of the same RTL, under the simulator alone with three
runs at a time, was stopped after 34 runs: all ten tests on seeds 1 to 3, and
``random_seed1``, ``reset_seed1``, ``bank_transfer`` and ``randinit`` on seed
4. Every run passed. The 20 seeds under both simulators are therefore still
not completed on any one revision, and no seed was swept under Verilator.

The next sweep was run with the RTL of revision 5648d7d, which is also the RTL
of this revision, and the testbench of revision 21ae4da, from a copy of that
revision. That testbench is older than the own-store check at the load ports,
the memory check at the end of the random tests and workloads and the
register writes of the reset test (Section 2.2), so none of those ran in the
sweep, and ``store_forwarding`` did not exist yet. No make target runs a
sweep, and the command was ``dv/top/sweep_seeds.py`` with the ten default
tests. A first attempt under both simulators, eight runs at a time with the
simulator on its default thread count, was stopped after 18 runs under the
simulator (seeds 1 and 2), all passed, because the runs of many threads each
left the machine with a load average near 75. The simulator half was then run
with one thread for each run (``--threads 1`` added to the run command), six
runs at a time. The Verilator models were built without coverage, in 76 and
61 minutes at that load, and the Verilator runs went three and two at a
time, from seed 1 and from seed 11. Runs took 41 to 971 s under the
simulator and 25 to 1,277 s under Verilator. The sweep was stopped after 2.5
hours, to leave the machine to the last check of this revision before it
landed, so it is cut short. The seeds run are given in the next table.

=================== ===================== ======================
Test                Simulator seeds       Verilator seeds
=================== ===================== ======================
``random_seed1``    1 to 17               1 to 6, 11, 12
``reset_seed1``     1 to 17               1 to 6, 11, 12
``randinit``        1 to 17               1 to 6, 11, 12
``bank_transfer``   1 to 17               1 to 6, 11, 12
``hot_counter``     1 to 17               1 to 5, 11, 12
``zipf_mix``        1 to 17               1 to 5, 11, 12
``contention``      1 to 17               1 to 5, 11, 12
``throughput``      1 to 17               1 to 5, 11, 12
``hot_counter_rw``  1 to 15               1 to 4, 11
``layout_random``   1 to 16               1 to 6
=================== ===================== ======================

Of these 238 runs, 237 passed, 167 under the simulator and 70 under
Verilator, and none failed a check. ``hot_counter_rw`` at seed 11 under Verilator ran into the
runner's wall-clock limit of 1,800 s with no error printed, at a load average
near 40, where that test had taken 382 to 1,277 s at seeds 1 to 4.
It was run again alone from the same model, while the check of this
revision ran beside it at a load average near 35, and passed in 1,502 s. The
first run is counted as a time-out, not as a pass or a failure of the design,
and no fixed-seed line was added for it, because ``make test`` gives a run 900
s. The 20 seeds under both simulators are therefore
still not completed on one revision.

The 20 seeds were then completed on revision 4ec05c5, whose RTL is that of
5648d7d, from a copy of that revision. Its testbench holds the checks of
Section 2.2 named above, but not the tests and checks added after it (the
capacity, level, case, backoff, waiting-Put and full-size tests, the hold and
APB checks and the retry timing), and its RTL is older than the fill
reservation and the kept push mark of revision b448277, so the final RTL has
not been swept. The command was ``dv/top/sweep_seeds.py`` with the ten default
tests, one simulator thread for each run (``--threads 1``), three simulator
runs at a time for seeds 1 to 14 and three more for seeds 15 to 20. The two
Verilator models were built without coverage in 2,523 s and 2,621 s (1,421 s
and 1,528 s of CPU), and the Verilator runs went four at a time from seed 1
and four from seed 11. The load average of the shared machine lay between 11
and 130. Passing runs took 23 to 824 s under the simulator and 9 to 2,128 s
under Verilator. Runs of seeds 11 to 20 that the first Verilator process
started after its seed 10 were stopped at once and are not counted, because
the second process ran those seeds. Every one of the 400 runs of the next
table was made.

=================== ===================== ====================== ==========================
Test                Simulator seeds       Verilator seeds        Failing (seed, simulator)
=================== ===================== ====================== ==========================
``random_seed1``    1 to 20               1 to 20                none
``reset_seed1``     1 to 20               1 to 20                none
``randinit``        1 to 20               1 to 20                none
``bank_transfer``   1 to 20               1 to 20                none
``hot_counter``     1 to 20               1 to 20                none
``zipf_mix``        1 to 20               1 to 20                (17, Ver.)
``contention``      1 to 20               1 to 20                none
``throughput``      1 to 20               1 to 20                none
``hot_counter_rw``  1 to 20               1 to 20                none
``layout_random``   1 to 20               1 to 20                none
=================== ===================== ====================== ==========================

Of the 400 runs, 399 passed. ``hot_counter_rw`` under Verilator ran into the
wall-clock limit of 1,800 s at seeds 5, 11 and 12, with no error printed, at
load averages of 110 to 130, and passed when run again alone from the same
model with a limit of 7,200 s, in 2,128 s, 1,370 s and 1,565 s. These are
counted as passes of the second run, and no fixed-seed line was added for
them, because ``make test`` gives a run 900 s. ``zipf_mix`` at seed 17 failed
under Verilator in cycle 684, and again when run alone. Core 0 answered an Inv
of the fallback lock line from core 13 with a Nack at level 33, where the
conflict model allowed only 34. The design was right by Section 8 of the
specification: core 0 decided that Inv at level 33 and then an Inv of another
line at a tie of level 33, which raised it to 34, and the two Nacks left RSP in
the other order, which Section 6.5 allows. The model kept only the level of the
last Nack on RSP, so its fix keeps the earlier level allowed for 16 cycles
(Section 2.3). The failing triple is kept as ``zipf_mix_seed17``. The same seed
passed under the simulator, whose delays differ.

The top-level tests added since were swept on revision 5185d73, whose RTL is
that of revision b448277, under the simulator alone. ``registers`` and ``unused_op``
were not swept, because they drive only APB and command transfers, which the
core models send without a random draw, and their traces with ``+verbose``
were the same at seeds 2 and 3. The full-size tests and the lines that repeat
a test at a fixed seed were not run. Each of the other 30 tests takes the
delays and backpressure of the network and the stalls of the core models from
the simulator's seed. ``random_levels`` and ``backoff_random`` also draw their
operations and addresses from ``+seed``, and the ``put_``, ``backoff_`` and
``apb_edges`` tests their store data. ``snoop_latency`` was swept, but it turns
every stall and delay off and retries no transaction, so its fabric trace with
``+verbose`` was the same at seeds 2 and 3 and its results at all 19 seeds.
It has since been left out of the ``newer`` group of ``sweep_seeds.py``, which
holds the other 29.

The command was ``dv/top/sweep_seeds.py --tests newer --sim simulator --jobs 2
--timeout 1800``, on seeds 2 to 4 and then on seeds 5 to 20, with the
simulator given one thread for the run and one for its build. The one-minute
load average of the shared machine lay between 5 and 35. The 570 runs took 70
minutes, and every one passed, as the next table gives. Over all of them the
worst conflicting forward was answered with a Nack after 7 cycles (limit 8),
and the worst restart that the conflict model timed came 6 cycles after its
event (limit 24 or 30 by cause, Section 2.3).
``commit_latency`` measured 2 cycles (target 3) and ``abort_latency`` 4 cycles
at every seed.

===================== ================ ================
Test                  Runs passed      Seconds per run
===================== ================ ================
``smoke``             19 of 19         3.6 to 36.5
``layout_smoke``      19 of 19         5.2 to 40.2
``restart_window``    19 of 19         2.8 to 20.9
``store_forwarding``  19 of 19         4.2 to 40.3
``abort_latency``     19 of 19         3.2 to 19.8
``commit_latency``    19 of 19         10.2 to 80.5
``snoop_latency``     19 of 19         6.2 to 66.9
``capacity_l2``       19 of 19         4.2 to 19.6
``status_fields``     19 of 19         2.5 to 15.2
``capacity_l1``       19 of 19         9.6 to 47.6
``level_saturate``    19 of 19         3.0 to 18.2
``level_underflow``   19 of 19         2.6 to 11.7
``ownership_nack``    19 of 19         2.6 to 15.8
``random_levels``     19 of 19         6.3 to 68.9
``case_levels``       19 of 19         4.8 to 31.4
``case_low_ties``     19 of 19         2.4 to 17.5
``policy_rules``      19 of 19         3.2 to 15.6
``case_ties``         19 of 19         6.8 to 52.5
``counter_clear``     19 of 19         3.8 to 24.6
``put_fwdgets_m``     19 of 19         5.8 to 20.1
``put_fwdgetx_m``     19 of 19         4.4 to 22.9
``put_fwdgetx_e``     19 of 19         3.0 to 13.2
``put_fwdgets_e``     19 of 19         3.4 to 16.4
``put_offer_getx_e``  19 of 19         2.4 to 23.6
``put_offer_gets_m``  19 of 19         4.0 to 21.9
``backoff_narrow``    19 of 19         5.8 to 29.6
``backoff_reversed``  19 of 19         5.0 to 26.1
``backoff_wide``      19 of 19         8.8 to 113.9
``apb_edges``         19 of 19         5.3 to 55.4
``backoff_random``    19 of 19         21.9 to 224.1
===================== ================ ================

The RTL then changed five times: the snoop handler buffers the L1 data of an
L2 eviction outside its answer slots, an L1 fill beat waits at most three
cycles for drain writes, the L1 MSHRs keep a freed entry for a starved drain
miss, the snoop handler bounds the wait of an update pass, and the L2 arbiter
holds snoop lookups behind a starved fill or L1 request (revision 15c87a3, the
final RTL). The ten default tests were run on revision ffaccfb, which holds
the first four changes but not the last, under the simulator alone, with the
command ``dv/top/sweep_seeds.py --tests default --sim simulator --jobs 2
--timeout 2400``. Seeds 1 and 2 of all ten and seed 3 of ``random_seed1`` and
``reset_seed1`` passed, 22 runs of 21 to 496 s, and the sweep was then stopped
to leave the machine to the check of the final RTL. On the final RTL the same
command ran seeds 3 and 4 of the ten tests, and all 20 runs passed, in 10 to
119 s each. The final RTL has not been run under Verilator at other seeds.

3.2.1 Build sizes
~~~~~~~~~~~~~~~~~

The top-level tests run at the testbench size unless their file list names
another. ``tb_top_layout.f`` and ``tb_top_full.f`` build ``tb_top`` at the
layout and full sizes, both on the simulation models of the RAM macros, as
synthesis builds those sizes. The full size is the only one with eight L2
sets to each L1 set, where the other two have four, so ``full_smoke`` and
``full_random`` are the only tests that run the logic that depends on this
ratio. The checks of the reset in ``tb_top`` follow ``L2Sets``, so at the
full size every ready and valid output must stay low through the sweep of
all 1,024 L2 sets, and DAT ready must be high from cycle N of Section 11 of
the Interface Specification. The reset tests are not run at the full size, so
the rule that every port with its valid held from cycle 0 accepts by cycle N
is not checked there.

At the full size the shared pool of ``tb_top`` is laid out as in the
following table, where ``n`` is the pool index and the addresses are line
addresses. The private lines of each core are the same at every size.

========== ================================== ======== ===========================
Pool lines Line address                       L1 set   L2 sets
========== ================================== ======== ===========================
0 to 31    ``'h1000 + n % 4 + 128 * (n / 4)`` 0 to 3   the eight of its L1 set,
                                                       one line in each
32 to 55   ``'h8003 + 1024 * (n - 32)``       3        3
========== ================================== ======== ===========================

L1 set 3 therefore holds 32 pool lines from all eight of its L2 sets, and
L2 set 3 holds 25 of them, against 8 L1 ways and 16 L2 ways, so both caches
must choose victims, and an L2 victim of set 3 takes an L1 line from a set
that also holds lines of the seven other L2 sets. The lines of L2 set 3
start at ``'h8003`` because a stride of 1,024 lines from ``'h2003``, the
start at the other sizes, meets the private lines of core 0.

A run of ``full_random`` with the fabric trace (``+verbose``) showed both
kinds of victim at the ports. It sent 49 PutM and PutE messages, all for
lines of L2 set 3, and 8 GetS requests for lines of that set that the core
had been sent and never lost to a snoop or a Put, which the L2 had therefore
evicted in S without a message. In L1 sets 0 to 2, whose L2 sets were sent at
most three lines of any core and so never evict, a single core held 9 or 10
lines of one set at the same time, from up to eight L2 sets, against 8 L1
ways. At least one of them was therefore an L1 victim kept in the L2. This
relies on every fill of the trace having been installed in the L1, which the
ports do not show. The trace was read by a script that is not part of the
repository.

Both tests were run under the simulator with one thread, not through a make
target, on the shared 8-core machine at a load average near 48.
``full_smoke`` took 63 s of wall time and 73 s of CPU with at most 1.9 GB of
memory, and ``full_random`` took 284 s and 263 s with at most 2.1 GB. No
Verilator model of ``tb_top_full.f`` has been built, so neither test has run
under Verilator.

3.3 Directed tests
------------------

The directed testbench ``tb_directed`` drives one subsystem through a scripted
fabric agent and core and APB drivers, so a race can be set up cycle by cycle.
Each design review case has a scenario there, named after its row (for
instance ``dr1_committed_increment`` for DR-1). Most scenarios sweep the
offset between the two racing events over several cycles. The 97 tests of
``dv/directed/tests.list`` are listed below.

================================================ ==================================================
Tests                                            Case
================================================ ==================================================
``dr1_committed_increment``                      DR-1
``dr2_capacity_abort_forward``                   DR-2, also with REQ and RSP stalls of 30 %
``dr3_push_vs_fwdgets``                          DR-3
``dr4_commit_vs_snoop``                          DR-4, also with stalls
``dr5_rset_victim_abort``                        DR-5
``dr6_upgrade_grant``, ``dr6_upgrade_data``      DR-6, the data variant also with stalls
``dr6_upgrade_nack``                             SR-2
``dr7_txload_vs_inv``, ``dr7_l2_fill_vs_inv``    DR-7, load in the pipeline and L2 fill in flight
``dr8_outstanding_peak``,                        DR-8, loads and stores started together, and
``dr8_outstanding_loads_first``                  loads first
``dr10_conflict_latency``                        DR-10
``sr1_drain_vs_fwdgetx``                         SR-1, also with stalls
``sr3_snoop_waits_fill``                         SR-3, also with stalls
``sr4_nested_begin_abort``                       SR-4
``sr5_conflict_data_latency``                    SR-5
``sr5_conflict_l1_data_latency``                 SR-5 with the answer from the L1, behind eight
                                                 forwards of lines held M
``sr5_two_conflict_nack``                        SR-5 with two conflicting forwards back to back
                                                 after forwards of E or M lines and Invs, both
                                                 Nacked, both answers waiting for RSP in one
                                                 cycle at least once
``sr5_two_conflict_abort``                       the same with the second answered from the L2
                                                 copy after the abort
``corner_nack_underflow`` and four more          the corner cases of Section 3.4
``reset_mid_traffic``, ``reset_first_access``    reset in traffic, first access after the sweep
``reset_every_channel``                          reset with every core and fabric channel valid in
                                                 the cycle before
``reset_inputs_held``                            reset with a transfer offered on every input from
                                                 the assertion on, below
``reset_inputs_held_randinit``                   the same from a random initial state, with REQ
                                                 and RSP stalls of 30 %
``l2_snoop_meets_pute``, ``l2_snoop_meets_putm`` WR-1, the PutM variant also with stalls
``l2_stale_request_epoch_wrap``                  WR-2
``l1_own_after_abort``                           WR-4, an ownership request that reaches the L2
                                                 after its transaction aborted, at three gaps
                                                 between the store and the ABORT
``l2_grant_after_abort``                         WR-8
``l1_drain_after_grant``                         WR-14, a reader's FwdGetS 0 to 6 cycles after the
                                                 CompAck of each request of a missed drain
``l1_drain_behind_loads``                        a plain store whose line a reader's FwdGetS took,
                                                 with every L1 miss entry taken by load misses,
                                                 whose Upgrade must leave within 48 cycles of the
                                                 answer to the FwdGetS while the loads go on
``abort_conflict_tx`` and seven more             restart latency of each abort cause, Section 3.5
``abort_conflict_tx_late_fill``                  the same with the fills 12 cycles after the SNP
``abort_l1_capacity_fill_in_flight``             the capacity tests with the fills a few cycles
``abort_l2_capacity_fill_in_flight``             after the trigger
``abort_many_fills``                             restart after an ABORT with eight fills answered
                                                 back to back, faster than the L1 installs them
``abort_many_fills_victims``                     the same with a dirty L1 victim for every fill
``abort_hits_behind_fills``                      restart after an ABORT with five L2 hits of the
                                                 transaction waiting behind a full L2 fill queue
                                                 whose fills each evict an M line from the L1
``abort_misses_behind_fills``                    the same with L2 misses, which must not reach
                                                 REQ after the abort
``snoop_random_seed1`` and seven more            random SNP streams, Section 3.6, also SR-5
``snp_hold_eviction_slot``                       SNP offered while an L2 eviction probe is in the
                                                 snoop handler and three forward answers wait for
                                                 RSP, held at most in the cycle the probe enters
``snoop_update_behind_stream``                   an Inv whose L2 update waits while Nacked Invs of
                                                 its L2 set arrive one every two cycles, whose
                                                 update pass must follow within 32 cycles, and a
                                                 load of its line that must be answered within
                                                 140 cycles while the stream goes on
``fill_upgrade_fwdgetx``, ``fill_upgrade_inv``   FwdGetX and Inv of a read-set line after the Grant
                                                 of its Upgrade, Section 3.7
``fill_drain_fwdgets``                           FwdGetS of a line after the Grant of its
                                                 transactional drain miss
``fill_abort_no_leak``                           the aborting FwdGetS of the same, then the line
                                                 without the store and without permission
``fill_four_locks``                              conflicting forward behind three forwards and
                                                 four Invs
``fr1_plain_store_kept`` to                      FR-1 to FR-5
``fr5_forward_fill_beats``
``fill_drain_rounds_plain``,                     a drain miss answered from the L2 copy and taken
``fill_drain_rounds_tx``                         by a snoop, Section 3.7
``xstart``                                       handshake outputs known from the first reset,
                                                 Section 3.8
``live_push_nack_stream``                        a transactional store that must push its line
                                                 while Nacked FwdGetX of the line keep arriving,
                                                 and the push marked clean
``live_compack_waits_putack``                    a fill of a line with free L2 ways while the
                                                 PutAcks of all writeback entries are held
``progress_fill_behind_drains``                  a Nacked transactional load retried while plain
                                                 stores that hit an M line arrive one per cycle,
                                                 whose stall must end within 32 cycles of its
                                                 last DAT flit (Section 10.3 of the Interface
                                                 Specification)
``progress_port1_behind_port0``                  load misses of port 1 while port 0 keeps
                                                 missing, each sent on REQ behind at most 16
                                                 misses of port 0
================================================ ==================================================

A case marked "also with stalls" has a second line with the suffix
``_backpressure``, which holds REQ and RSP in 30 % of the cycles. Every test
from ``fill_upgrade_fwdgetx`` to ``fill_drain_rounds_tx`` has a second line
with the suffix ``_wins``, which runs it under the requester-wins policy
(Section 3.7).

The WR-1 tests fill one L2 set with sixteen owned lines and hold the PutAck
of every Put, so ten later misses of the set fill the eight writeback
entries, and the misses that find no writeback entry to reserve wait before
REQ. Every owned line not yet put
must then be answered within 300 cycles, and a FwdGetS, an Inv and a FwdGetX
of lines whose Put waits must be answered from the writeback entries, with
the Put's data and state. The WR-2 test holds the ownership request of a
transactional store, runs 256 aborted transactions and then requires the
commit of a new transaction. All three failed on the design before the fixes
of WR-1 and WR-2, the first two with no answer for the line in the writeback
register and the third with the COMMIT never answered.

The two ``live_`` tests check forward progress under home traffic that the
Interface Specification allows. In ``live_push_nack_stream`` the transaction
reads a line held M with W clear and then stores to it, while the home sends
a transactional FwdGetX of the line from a lower-ranked requester 2 cycles
after each Nack (``+snoop_gap`` sets the gap, and ``+random_gap`` draws it
from 0 to that value). The COMMIT must be answered OK within 4,000 cycles. ``live_compack_waits_putack`` starts as the WR-1 tests,
answers a FwdGetX of every Put line from the writeback entries and keeps the
PutAcks held, as a blocking home does while other cores hold those lines.
A load of a line in another L2 set must then be answered and its CompAck
sent within 2,000 cycles. Both failed with the hang check before the push
kept its clean mark through an act that leaves the line unchanged and before
each new L2 line pinned a free way or reserved a writeback entry at its
request. The checker of the L1 pipeline asserts that the clean mark of a push
survives every act that leaves its line unchanged and is cleared by one that
takes or downgrades it. The checker of the L2 pipeline asserts that a fill
with an owned victim never finds the writeback entries full, that a fill
whose request claimed a way finds a pinned free way, and that every GetS or
GetX allocation either claims a way or reserves an entry.

The core, the APB master and the home are not reset by ``rst_ni``, so
``reset_inputs_held`` keeps a transfer offered on every input while the block
alone is in reset. Its first round resets a transaction at depth 2 that holds
a read-set and a write-set line, and its second an abort whose restart the
core has not taken. The second round asserts the reset again for three cycles
in cycle 8 of the sweep, with the APB read then in its access phase. Before
each reset the configuration registers are written, ``COMMITS``, ``ABORTS_8``,
``DROPPED_STORES`` and ``LAST_ABORT`` are raised, and a GetS and an Ack are
held valid by backpressure on REQ and RSP. From the assertion on, the core
offers two plain loads, a plain store and a COMMIT and holds the restart
ready, the APB master holds a read of ``CTRL`` in its setup phase, and the
home offers a transactional Inv of the write-set line and a Data flit, which
is dropped at the release as a flit in flight to a core reset alone. Every
ready output, every valid output, ``apb_prdata_o`` and ``apb_pslverr_o`` must
be low one time unit after the assertion and at both clock edges up to the end
of cycle ``L2Sets``. Each held transfer must be taken between cycles
``L2Sets + 1`` and ``L2Sets + 16`` after the last release. The COMMIT must
then be answered ERROR with depth 0, the Inv with Ack, the loads with the
home's data and the ``CTRL`` read with 0x1. Every other register must read its
reset value, and an unmapped read, a misaligned read and an unmapped write
must end with ``apb_pslverr_o`` high. A transaction after the reset must
commit, and the write-set line must be read without the speculative store.

3.4 Corner cases
----------------

The corner cases are listed below with their directed tests.

=================================================================== ===========================
Case                                                                Test
=================================================================== ===========================
A Nack whose level underflows, with the Nacker at level 0 and with  ``corner_nack_underflow``
``INIT_LEVEL`` at 0
A request in flight that carries a stale level after its sender's   ``corner_stale_level``
level changed
Two stalled transactions at equal level, both orders of core ID     ``corner_equal_level``
An abort while one L1 MSHR entry waits to retry and another has a   ``corner_abort_retry_fill``
fill arriving
An L2 capacity eviction of a read-set line during a stall           ``corner_l2_evict_rset``
=================================================================== ===========================

3.5 Abort latency
-----------------

Each abort cause has one directed test, listed below. Every test aborts a
transaction that holds R and W lines, with one transactional and one plain
load miss waiting at the home and one transactional and one plain L2 hit
issued in the cycle of the trigger. The Data of the held misses follows the
trigger at once, so the fills are in flight at the abort point.

======================== =================================================================
Test                     Trigger
======================== =================================================================
``abort_conflict_tx``    FwdGetX from a transactional requester that wins case 1, to an
                         R and W line
``abort_fallback_lock``  plain Inv to the S lock line that the transaction read
``abort_nack_underflow`` Nack of a transactional miss with ``INIT_LEVEL`` at 0
``abort_nack_order``     Nack at level 20 of a miss sent without a level, after a case 1
                         Nack gave this core level 32
``abort_l1_capacity``    L2 hit of a ninth line in an L1 set of eight W lines
``abort_l2_capacity``    fabric miss of a seventeenth line in an L2 set of sixteen read-set
                         lines pushed out of the L1
``abort_nesting``        BEGIN at depth 15
``abort_explicit``       ABORT with a software code
======================== =================================================================

The abort point is bounded from the ports. Back-to-back APB reads of
``ABORTS_c``, one every two cycles, place it within two cycles by the counter
rule of the Interface Specification. Each test first checks the method on a
commit, whose commit point is given exactly by its COMMIT response. For the
capacity causes the Data is sent once the counter shows the abort, and the
``_fill_in_flight`` variants send it a few cycles after the trigger instead.
The test fails when the restart is raised more than 24 cycles after the later
of that bound and the last DAT flit, when
it is raised before the last fill has drained, and, for the causes with a port
event, when the abort point lies more than 6 cycles after that event. It also
checks the restart cause and code, ``LAST_ABORT``, ``ABORTS_c`` and
``STATUS``, the answers of the loads (``LdAborted`` for the transactional
fills, ``LdOk`` with the memory value for the plain ones), and that loads and
forwards after the abort return the committed values of every written line.

3.6 Random snoop streams
------------------------

``snoop_random_seed1`` to ``snoop_random_seed8`` run the scenario
``snoop_random`` with seeds 1 to 8. Each runs 12 rounds on 16 fresh lines
each, held S, E or M. A round is plain, a Nack round or an abort round. In the
last two a transaction sets R and W on random lines and may first gain a level
of 32 to 35 by case 1 and case 4 Nacks. SNP is then offered at one per cycle
in random order: Inv to the S lines, FwdGetS or FwdGetX to the others, with
``fab_rsp_ready_i`` high. In a Nack round every conflict loses to this core
without changing its level, and in an abort round exactly one conflict wins
and no other snoop conflicts, so the expected answers do not depend on the
order of the decisions. Every answer's message, data, state, level and core ID
is checked against Section 6.6 of the Interface Specification, the level
against ``STATUS`` and every line by loads at the end of the round. Each
conflicting forward is timed from SNP acceptance to its first RSP flit against
the 8-cycle limit. The stream comes from the test's own generator, so a seed
gives the same stream under both simulators.

3.7 Snoops of lines with a granted fill
---------------------------------------

These tests cover Section 4 of the design review. Each runs under the
chain-level policy, and its ``_wins`` line sets ``CTRL.policy`` to 0 over APB
before the first BEGIN. The requesters of each round are listed below. The
expected decision of each comes from the receiver rules of the conflict model
(``dv/model/bft_conflict_pkg.sv``), for a receiver without a level.

=================== ================================== =================================
Requester           Chain-level policy                 Requester-wins policy
=================== ================================== =================================
core 9, tx          Nack at level 32 (case 1)          abort, ``CauseConflictTx``
core 2, tx          abort, ``CauseConflictTx``         not used
core 9, plain       abort, ``CauseConflictNtx``        abort, ``CauseConflictNtx``
=================== ================================== =================================

In ``fill_upgrade_fwdgetx``, ``fill_upgrade_inv``, ``fill_drain_fwdgets``,
``fill_abort_no_leak`` and ``fr1_plain_store_kept`` a round takes a fresh line
in S and starts a transaction. The transaction reads the line first, except in
the two FwdGetS tests, and then stores to it, transactionally except in
``fr1_plain_store_kept``, so the block sends an Upgrade, which the test
answers with Grant. The snoop follows the CompAck, as a blocking home sends
it, 2 to 22 cycles later, so the rounds cover a snoop before the drain has
looked the line up, while its fill is queued, and after its install. Every
conflicting forward is timed from its SNP acceptance to its first RSP flit
against the 8-cycle limit, and every answer must be one that Sections 6.6 and
9 of the Interface Specification allow for one of those three times. A Nack
leaves the fill, so the COMMIT must be answered OK and the line must then hold
the store. In ``fr1_plain_store_kept`` the FwdGetX that pulls the line may
still find the fill of the plain drain queued and cancel it. Its answer then
holds the L2 copy without the store, and the block must send a plain GetX or
Upgrade for the line, which the test serves as the home. A second pull after
its CompAck must find the store. Any other answer to a forward must be AckData
M with the L2 copy, which never holds a transactional store, and an Inv is
answered Ack. A plain store must then be in the answer or be sent again, and
reach the home. After an abort, plain loads must return the value the home
holds, and in ``fill_abort_no_leak`` a plain store to the line must send a new
request and a forward in the next transaction must find no conflict and no
speculative data. A FwdGetS that finds no W yet is answered without a
conflict, and the store must then ask for permission again before its COMMIT
is answered OK.

The other tests are listed below.

=========================== ==========================================================================
Test                        Stimulus
=========================== ==========================================================================
``fr2_tx_load_inv``         an Inv of a line whose transactional load fill is on its way, 2 to 10
                            cycles after the CompAck of a home fill, and for an L2 fill from 3
                            cycles before the load to 16 cycles after it. An Inv answered Ack with
                            no abort must leave the load with the writer's value
``fr3_fwdgets_victim``      a plain FwdGetS of X 2 to 8 cycles after the CompAck of its plain store,
                            with the Data of line Z sent from 6 cycles before to 2 cycles after the
                            Grant and seven W lines in the set, 63 rounds. Every answer, load and
                            store must complete
``fr4_l2_evict_capacity``   a Data of line Y 14 to 44 cycles after the release of an older store that
                            holds back the transactional drain of X, in steps of one cycle, 31 rounds.
                            X is held S in the L1. The other fifteen lines of its full L2 set were
                            read by the transaction and pushed out of the L1, so the L2 tracks them
                            and may evict only X before a tracked line. The L2 answers the drain from
                            its own copy with a permission fill. A round whose eviction probe of X
                            meets that fill queued, as the testbench reads it from the fill marks of
                            the L2, must take ``CauseL2Capacity``, and the test fails if no round
                            does. No Put may carry the speculative store
``fr5_forward_fill_beats``  a FwdGetX accepted from 2 cycles before to 23 cycles after the first DAT
                            flit of the Grant or Data that answers the Upgrade of a held read-set line
``fill_four_locks``         three forwards of lines held M or E and an Inv, of a shared line or of a
                            line whose fill is on its way, at one per cycle in each order, after none
                            or two other forwards, then three Invs of shared lines and the conflicting
                            forward, 64 rounds
``fill_drain_rounds_plain`` a plain store to shared line X waits behind an older store whose GetX the
                            home holds, while the ownership request of X is granted into the L2. A
                            FwdGetS, FwdGetX or Inv of X from each requester is sent 20 to 56 cycles
                            after the Data of the older store, around the drain miss of X that the
                            L2 answers from its M copy, with a plain load of X. 333 rounds, 222 under
                            requester-wins
``fill_drain_rounds_tx``    the same with a transactional store, whose line has R clear
=========================== ==========================================================================

The ports show the same answer and the same new request whether the snoop of
a ``fill_drain_rounds`` round cancels the queued fill or takes the line
before the drain has looked it up. Each round therefore reads the cancel from
the act that the snoop handler offers to the L1 (``cancel_fill``) through the
hierarchy, and the test fails when no round has one. All other checks use the
ports. A fill that was cancelled must not have been answered with a Nack or
with the store. A cancelled plain store must be sent again as a plain GetX or
Upgrade, which the test serves as the home, and a FwdGetS of the next reader
offered at once after its CompAck must carry the store. One store may take at
most two GetX or Upgrade requests, the ownership request and the one after
the snoop. That bound follows from Sections 6.5, 6.6 and 9 of the Interface
Specification while the home answers the new request with Data or Grant,
because the CompAck waits for the install of the store. The specification
does not bound the Nacked retries of that request, and the test sends no
Nack. A transactional fill may be cancelled only by a decision that aborts the
transaction. The answer must then hold the L2 copy, and the dropped store must
send no request and must not reach the home. A Nack must leave the store for
the COMMIT, and a snoop without a conflict must make the transactional store
ask for permission again before its COMMIT. The plain load must be answered
``LdOk`` with the unwritten word, and every line is loaded again at the end of
its round. A plain store that an Inv finds installed is answered Ack without
its data, since a home sends an Inv only to a sharer. Such a round is taken
as landed when no request follows within 300 cycles, and its value is not
checked.

Every test ran on the RTL before the change under both simulators, with the
same passes and failures, both before and after the units were split into
submodules, with the same figures. Verilator stops a test at its first failed
check, so its figures are those of the first late answer.
``fill_upgrade_fwdgetx``, ``fill_drain_fwdgets``, ``fill_abort_no_leak``,
``fr1_plain_store_kept`` and ``fr5_forward_fill_beats``, with their ``_wins``
lines, fail there on the 8-cycle limit alone, with answers after up to 16
cycles for forwards accepted while the fill waited for its L1 install.
``fill_upgrade_inv``, ``fill_four_locks`` in its earlier form without the
three Invs, ``fr2_tx_load_inv`` and ``fr3_fwdgets_victim`` pass under both
policies.

The earlier form of ``fr4_l2_evict_capacity`` failed there and after the
change, because the L2 evicted X only before its drain had looked it up. In
that form X had left the L1, so the drain missed with a GetX, whose fill every
snoop waits for, and the L2 held X in M without an L1 copy and took it first.
Once the drain had looked X up, X was one of sixteen lines that the L1 held
and the one most recently used, and the victim choice passes over such a line.
The present form was run on the RTL after the change only, that of revision
c98ef42.

On that RTL ``fr4_l2_evict_capacity`` and its ``_wins`` line pass under both
simulators (test runner of ``make test``, ``--filter '^fr4_'``, Verilator
model built with ``--no-coverage``). Under each policy and each simulator the
eviction probe of X met its drain fill on its way in 10 rounds, those in which
the first DAT flit of Y was accepted 22 to 31 cycles after that of the older
store. The gaps of these rounds are 23 to 32 under the simulator and 22 to 31
under Verilator, whose testbench accepts the older store's Data one cycle
earlier. The probe came after the install in 12 rounds and before the drain's
lookup in 9 under the simulator, and in 13 and 8 under Verilator. Every round
after the lookup took ``CauseL2Capacity`` with no Put of X.

A copy of the RTL whose eviction probe does not wait for a queued fill fails
the run on the snoop checker (``no_probe_over_fill``) alone, because the probe
still counts the W bit of the queued fill of a held line and takes the
capacity abort. A copy whose probe also leaves out the set bits of the fill,
with that assertion removed, fails the test's own checks in the 7 rounds with
gaps of 23 to 29 cycles, in which the probe looked X up before the install. X
is then written back with no abort and the committed store is lost. In the
other three rounds the install came first. Both copies were run under the
simulator only, under each policy.

The four ``fill_drain_rounds`` lines were added after the change and pass
under both simulators on the RTL of revision c98ef42, before the L1 drain
change of revision 5648d7d, run by the test runner of ``make test`` filtered
to them. Both simulators gave the same cycles in every round.
For each snoop and requester the fill was cancelled at 7 to 11 of the
offsets, all between 28 and 44, and earlier snoops took the line before the
drain had looked it up, so the sweep reaches both sides of the window. A
snoop that causes no abort cancels nothing in the transactional tests, so
their rounds from core 9 under the chain-level policy, which are Nacked once
the drain has looked the line up, cancel no fill. The counts are listed
below. A round with neither the cancel nor an early snoop landed its store
before the snoop, kept it after a Nack, or dropped it with an abort.

================================= ====== ========= ================= =================
Test                              Rounds Fill      Line taken before Worst conflicting
                                         cancelled the drain look-up forward (cycles)
================================= ====== ========= ================= =================
``fill_drain_rounds_plain``       333    72        140               no conflict
``fill_drain_rounds_plain_wins``  222    48        90                no conflict
``fill_drain_rounds_tx``          333    42        144               8
``fill_drain_rounds_tx_wins``     222    48        90                8
================================= ====== ========= ================= =================

Every cancelled plain store was sent again with one request and was carried
by the FwdGetS that followed its CompAck, so no store took more than two
requests. Every cancelled transactional fill came with the abort of its
transaction, and its store never reached the home.

In the other tests of this section, too, the ports show the same answers
whether a snoop met the queued fill of its line, came before the drain had
looked the line up or came after the install. ``fill_upgrade_fwdgetx``,
``fill_upgrade_inv``, ``fill_drain_fwdgets``, ``fill_abort_no_leak``,
``fr1_plain_store_kept``, ``fr3_fwdgets_victim`` and
``fr5_forward_fill_beats``, with their ``_wins`` lines, therefore read the
snoop handler through the hierarchy as well. A round meets the fill when the
handler decides its snoop while the L1 holds the line and the L2 lookup has
reported a granted fill of it not yet installed. The round cancels the fill
when the act that follows carries ``cancel_fill``. Each test prints both
counts and fails when no round met the fill, and ``fill_abort_no_leak`` also
fails when no round cancelled it.

``fill_four_locks`` counts the rounds in which four or more probe locks of
other snoops, one or more of them a forward's, are held in the cycle the
conflicting forward is looked up, and fails when there is none. A block with
four probe locks would hold back that look. A lock is held from the look to
the act, and the act of a forward of an M line starts a line read whose second
cycle takes no act, so locks build up only behind M lines. The four answer
slots admit three forwards besides the conflicting one. The test therefore
adds three Invs of shared lines, which take no slot, and the stream then fills
all eight snoop entries. Core loads cannot delay the acts, because a line read
takes the bank read ports ahead of every load, and RSP stays ready, as the
8-cycle target requires. The rounds that reach the case are those of M lines
without lead forwards. With two lead forwards the answer slots are full, SNP
is held, and the earlier locks are released before the conflicting forward
arrives.

The counts of one run of every line are listed in the table below. They were
printed by the test runner of ``make test``, run as ``python3
dv/run_tests.py --sim both --filter '^(fill_.*|fr[1-5].*)$' --jobs 2 --build
build/reach --no-coverage`` on the RTL of revision 5648d7d. Every line passed
under both simulators, and both printed the same counts.

=================================== ====== ========= =========
Test                                Rounds Fill met  Fill
                                                     cancelled
=================================== ====== ========= =========
``fill_upgrade_fwdgetx``            63     21        14
``fill_upgrade_fwdgetx_wins``       42     14        14
``fill_upgrade_inv``                63     21        14
``fill_upgrade_inv_wins``           42     14        14
``fill_drain_fwdgets``              63     21        14
``fill_drain_fwdgets_wins``         42     14        14
``fill_abort_no_leak``              42     14        14
``fill_abort_no_leak_wins``         42     14        14
``fr1_plain_store_kept``            63     21        14
``fr1_plain_store_kept_wins``       42     14        14
``fr3_fwdgets_victim``              63     12        12
``fr3_fwdgets_victim_wins``         63     12        12
``fr5_forward_fill_beats``          112    28        14
``fr5_forward_fill_beats_wins``     56     14        14
=================================== ====== ========= =========

``fill_four_locks`` and its ``_wins`` line held four or five other probe
locks, one of them a forward's, in 16 of their 64 rounds, all of M lines
without lead forwards, and three in each of the other rounds. The conflicting
forward took 7 cycles at worst.

3.8 Gate-level simulation
-------------------------

The layout build (32 L1 sets, 128 L2 sets) is also simulated as the netlist
that synthesis writes, with the simulation models of the RAM macros and the
RVT cell models of the ASAP7 kit, without delays. No initial value is given,
so every register and RAM word starts unknown and leaves that state only
through reset or a write. The netlist keeps no internal names of the RTL, so
the testbenches read it at its ports alone. The directed tests that read
internal registers therefore fail on it by design. They are
``abort_hits_behind_fills`` and ``abort_misses_behind_fills`` (the L2 request
buffer), ``l2_snoop_meets_pute``, ``l2_snoop_meets_putm`` and its
``_backpressure`` line (the store buffer pointers), ``sr5_two_conflict_nack``
(the RSP answer order), ``fr4_l2_evict_capacity`` and its ``_wins`` line (the
eviction probe and the fill marks) and the four ``fill_drain_rounds`` lines
(the snoop act). The make targets below run the netlist outside CI, and each
runs the same test on the RTL at layout size first.

============ ==================================== ===========================================
Target       Testbench and test                   Pass condition
============ ==================================== ===========================================
``gls``      ``tb_directed``,                     the test passes on the RTL and on the
             ``dr1_committed_increment``          netlist, and every REQ and RSP message of
                                                  the netlist comes in the cycle of the RTL
``gls-x``    ``tb_directed``, ``xstart``          the same, and no handshake output is
                                                  unknown in any cycle from the first reset
``gls-top``  ``tb_top`` with sixteen netlists,    the test passes on the RTL and on the
             ``hot_counter`` (``GLS_TOP_TEST``)   netlists
============ ==================================== ===========================================

DR-1 carries ``make gls`` because in some 300 cycles it has a transactional
load that misses and is filled by DAT, a store and a COMMIT, a FwdGetX
answered with the committed data, the conflict abort and its restart, and a
second fill and commit. The sixteen-subsystem testbench is several times
slower with sixteen netlists in ``make gls-top``: its ``smoke`` test (917
cycles, no transaction) took 135 s against 27 s on the RTL, and
``hot_counter``, whose 16 cores increment one counter in transactions, took
103 to 123 s against 41 to 52 s on the RTL on revision 5648d7d. It therefore
runs in ``make gls-top`` alone. The netlist run of ``hot_counter`` peaks at
about 4.2 GB of memory.

On the final RTL (revision 15c87a3, run from revision 51df1fe, whose testbench
writes out the bound of ``snoop_update_behind_stream`` so that the netlist build,
which has no RTL package, can compile it) ``make gls``, ``make gls-x`` and
``make gls-top`` passed. The netlist runs took 2 s, 2 s and 73 s as the targets
print them, the DR-1 and ``xstart`` netlist runs matched the messages of the
RTL run, ``xstart`` found no unknown output in 440 checked cycles, and
``hot_counter`` committed 61 transactions on the sixteen netlists. On revision
b448277 the three targets had passed with netlist runs of 41 s, 43 s and 701 s
on a machine loaded by other runs. The first run on revision 475a92d stopped in
``make gls`` before the netlist run, because the test file named a constant of
an RTL package.

The ``xstart`` test asserts reset at time 0 and releases it after four
cycles. At every falling clock edge from the first one, the testbench checks
that no bit of the handshake outputs, 14 bits of 12 ports, is unknown (``core_ld_ready_o``,
``core_ld_rsp_valid_o``, ``core_st_ready_o``, ``core_cmd_ready_o``,
``core_cmd_rsp_valid_o``, ``core_restart_valid_o``, ``apb_pready_o``,
``apb_pslverr_o``, ``fab_req_valid_o``, ``fab_snp_ready_o``,
``fab_rsp_valid_o`` and ``fab_dat_ready_o``). The test idles until cycle 300,
well past the L2 sweep, then reads and writes ``INIT_LEVEL``, runs DR-1 and
reads ``COMMITS``, which must have grown by two. The first unknown cycle of
each output is reported, and the test fails if fewer than 300 cycles were
checked. The plusarg ``+known`` adds the same check to any directed test.
``xstart`` is also part of ``make test`` at the testbench size, where the
simulator checks the RTL in four states and Verilator, with two states, checks
only the test's own results.

The results of the last runs are listed below. Revision b529ca5 holds the
snoop handler that decides a held line without waiting for its granted fill,
and revision 5648d7d the compare of the ``push_clean_q`` clear described
below. The cycle counts are those of the testbench at the end of the test.
The run times are wall-clock times on the shared 8-core machine, for the
netlist run alone, and do not include synthesis (1 to 2 minutes at layout
size).

========================== ========== ========================================= =============
Run                        Revision   Result                                    Time
========================== ========== ========================================= =============
``gls``, DR-1              5648d7d    passed in 267 cycles, 5 fabric messages   7 s
                                      as on the RTL
``gls-x``, ``xstart``      5648d7d    passed in 434 cycles, no unknown output   4 s
                                      in 440 checked cycles
``gls-top``, hot_counter   5648d7d    passed in 8,553 cycles, as on the RTL     122 s
``gls-top``, hot_counter   b529ca5    passed                                    81 s
``gls-top``, hot_counter   0329ed9    failed in cycle 3315                      8 min
``gls-top``, ``smoke``     e93035a    passed                                    135 s
========================== ========== ========================================= =============

On revisions e93035a and 0329ed9 the clear of ``push_clean_q`` in the L1
drain compared a probe action with ``push_set_q`` and ``push_way_q``, which
have no reset, also while no push was held, and in the cycle that started a
push it compared with the previous push's set and way. In cycle 3300 the
first push of subsystem 5 started (set 0, way 1) beside an action on set 0,
way 0. The netlist's ``push_clean_q`` became unknown where the RTL, which
takes the unknown condition of its ``if`` as false, has 1. The unknown value
reached the L1 line state of set 0 at the push answer (cycle 3309) and the
L1 MSHRs, and ``core_st_ready_o``, ``core_cmd_ready_o`` and
``core_cmd_rsp_valid_o`` were unknown from cycle 3315 and ``fab_req_valid_o``
from cycle 3317, where 0 or 1 was expected. The run went on until the
testbench stopped it for 20,000 cycles without progress (cycle 23,812), which
took most of its time. ``hot_counter`` failed in the same way on e93035a.

Since revision 5648d7d a probe action in the cycle that starts a push is
compared with the set and way of the new push, taken from the D1 look, and
no action is compared while no push is held. The ``make gls-top`` run of
that revision passed. The cycle counts of the table and the state of the
drain were read in further runs of the same commands, with a module bound
into the testbench and into each ``bft_l1_pipe`` of the netlist, because the
tests do not print them. In all sixteen netlists the register of
``push_clean_q`` was known in each of the 8,544 cycles after reset, while
``push_set_q[0]`` stayed unknown until the first push of its subsystem. Of
the sixteen subsystems, 14 started a push, the first in cycle 231 and the
last in cycle 8104, so each of those first pushes started while the held set
was still unknown.

A first ``make gls-top`` run on revision 5648d7d was stopped by the kernel
for lack of memory, while other work on the machine held most of its 23 GB,
after 75 s of its netlist run. It is not a result of the design, and the
run was repeated. ``gls`` and ``gls-x`` also passed on revisions e93035a and
0329ed9, in 10 to 23 s each on a more loaded machine. ``smoke`` was run on
e93035a alone.

4. Coverage
===========

4.1 Line and branch coverage
----------------------------

Every Verilator model that ``make test`` builds carries line and branch
coverage of the files counted below (Section 9) and the cover groups of
Section 4.2, and each Verilator run leaves its coverage data with the digest
of its sources. ``make coverage`` merges
the data of every unit, directed and top-level test and fails if a test left
none or if its sources changed since it ran, so no test is run twice. It
counts the lines and branches of ``rtl/`` except the bound checkers
(``*_chk.sv``) and the macro models (``rtl/lib/macros``). A branch is each arm
of an ``if``, each case item and each side of a conditional operator. Every
other exclusion is a line of ``dv/cover/waivers.txt`` with its reason. The
target fails below 90 % of the lines or below 90 % of the branches, and
reports both per unit.

The last ``make coverage`` ran over the data of the ``make test`` of revision
b529ca5, whose RTL is that of revision c98ef42, before the L1 drain change of
revision 5648d7d. It passed with 2,909 of 2,910 lines (99.97 %), 1,219 of
1,223 branches (99.7 %), and every cover bin of Section 4.2 that is not
waived was hit. This plan does not give the figures of each unit or the points missed in
that run.

The figures of each unit below come from an earlier ``make coverage``, on the
RTL of revision 57f6f1c, in which every test left data except
``hot_counter_rw`` and ``bank_transfer_seed3`` under Verilator, which then
failed.

============== =============== ========== =============== ==========
Unit           Lines           Line %     Branches        Branch %
============== =============== ========== =============== ==========
abort_commit   101 of 101      100.0      50 of 50        100.0
apb_regs       85 of 86        98.8       43 of 45        95.6
backoff        42 of 42        100.0      21 of 21        100.0
core_port      90 of 90        100.0      48 of 48        100.0
cru            114 of 114      100.0      47 of 47        100.0
l1_mshr        303 of 303      100.0      128 of 128      100.0
l1_pipe        603 of 605      99.7       253 of 255      99.2
l2_mshr        283 of 283      100.0      125 of 125      100.0
l2_pipe        490 of 490      100.0      185 of 187      98.9
lib            67 of 67        100.0      55 of 55        100.0
snoop          368 of 368      100.0      135 of 135      100.0
store_buffer   160 of 160      100.0      64 of 64        100.0
top            12 of 12        100.0      0 of 0          none
Total          2,718 of 2,721  99.9       1,154 of 1,160  99.5
============== =============== ========== =============== ==========

In that run the points missed were an L1 fill that finds its line locked by
a probe and a fill of a leaving line, the choice of a tracked L2 victim and
its capacity abort, the reset value of the backoff bound when its maximum is
below its minimum, and counter saturation in the register block.

4.2 Cover groups
----------------

The cover points are SystemVerilog cover groups with plain crosses in
``dv/cover``. A cover module is bound to each unit by the testbenches, and
every module samples one shared instance of each group, because the coverage
file keeps the counts of only one instance per group. The groups are
collected under Verilator's user coverage, and ``make coverage`` reads the
hit count of every bin from the merged coverage file. Every bin must be hit
by the regression or be waived with its reason. The groups are listed below.

``make coverage`` over the ``make test`` of revision b529ca5 found every one
of the 171 bins that are not waived hit, with 17 bins waived. Before that run
the coverage script with ``--filter`` had found them all hit by the Verilator
runs of the unit and directed tests alone.

==================== ======================================================== ==========
Group                Bins                                                     Plan point
==================== ======================================================== ==========
``command_cg``       each row of the command table of Section 4.4 of the      CP-1, CP-2
                     Interface Specification, the restart window row          (COMMIT and
                     included                                                 ABORT at
                                                                              depth 0)
``resolution_cg``    receiver case 1, 2, 3, 3b, 4, 5 and 6 crossed with the   CP-4, CP-5
                     policy and with the receiver stalled or running, and
                     crossed with the outcome (Nack or abort)
``requester_cg``     each requester rule row, the two underflow rows apart    CP-6
``abort_cg``         abort causes 1 to 8                                      CP-3, CP-15
``order_cg``         each pair of CRU events ready in one cycle               CP-7
``snoop_cg``         FwdGetS, FwdGetX and Inv crossed with the L1 state, and  CP-9
                     crossed with the R and W bits of the line
``fabric_cg``        each message sent on REQ and RSP and each message        CP-10
                     received on SNP and DAT
``reset_cg``         each core and fabric channel busy in the cycle before a  CP-20
                     reset
``event_cg``         level saturated at 63, the five corner cases of Section  CP-2 (BEGIN
                     3.4, depth 15, nesting overflow, all 16 L1 MSHRs, all    at depth 15),
                     32 L2 MSHRs, all 8 writeback entries, a full store       CP-5, CP-11
                     buffer and a full load queue, and the events of CP-11    to CP-14,
                     to CP-14, CP-17 to CP-19, CP-21 and CP-22 listed below   CP-16 to
                                                                              CP-19, CP-21,
                                                                              CP-22
``race_cg``          the races DR-1 to DR-8, DR-10 and SR-1 to SR-5 of the    CP-8, CP-9
                     design review
==================== ======================================================== ==========

A command row is taken when the command is accepted, from the depth and the
restart window of that cycle, and the two rows of the outermost COMMIT are
taken when its commit is done. A pair of ``order_cg`` is taken when both of
its events are valid at the CRU in a cycle in which it runs. A reset is taken
in its first cycle, from the valid signals of the cycle before, because the
block's own valid outputs drop as soon as the reset is asserted. Each group is
one shared instance, so the added cost in the 16-subsystem model is one
sampling block per bound cover module and no new instance of a group.

The events of ``event_cg`` and ``race_cg`` are taken as below. A case is
taken from the levels of the receiver and the requester in the cycle of the
decision, under either policy.

======================= ===================================================================
Bin                     Taken when
======================= ===================================================================
``level_saturated``     a case 4 Nack by a running receiver at level 63
``stale_level``         a Nack applied to a requester whose level differs from the level
                        its request carried
``equal_stalled``       a case 5 decision by a stalled receiver
``abort_retry_fill``    an abort while an L1 MSHR entry waits for its retry and a fill beat
                        is taken
``evict_read_stalled``  an L2 capacity abort while the transaction is stalled
``dr1``                 a conflict decision aborts a transaction whose L1 copy is M without
                        W set
``dr2``                 a snoop finds the L2's L1-present hint set and the L1 copy gone
``dr3``                 a probe acts on a line whose clean-copy push is pending
``dr4``                 a conflict decision in the cycle a commit is ready
``dr5``                 an L1 victim with R set reaches the L2 after its transaction ended
``dr6``                 an Inv meets an outstanding Upgrade of its line
``dr7``                 a probe look counts a load in the L1 pipeline as R set
``dr8``                 all 32 L2 MSHRs busy
``dr10``                a Nack answer leaves ahead of a queued data answer
``sr1``                 a drain is held at its permission check by a probe or a fill
``sr2``                 a Nack reaches an Upgrade whose line was kept after an Inv
``sr3``                 a snoop waits outside the L2 pipeline for an L1 fill of its line
``sr4``                 a BEGIN accepted inside the restart window
``sr5``                 a conflicting data answer leaves ahead of a queued plain data answer
``upgrade_data``        Data arrives for an Upgrade, which the home served as a GetX
``upgrade_grant_kept``  a Grant reaches the L2 update stage for a line kept after an Inv
``forward_putm``        a forward finds its line in the writeback buffer after a PutM, so the
                        PutM then comes from a non-owner
``forward_pute``        the same after a PutE
``nackers_level``       the home model takes a second Nack of one round, with a level that
                        differs from the first one's
``nackers_core_id``     the same with an equal level, so the core IDs decide the rank
``snoop_held``          an SNP flit waits because every data answer slot is busy
``tx_load_outside``     a transactional load is accepted while no transaction is active
``tx_store_outside``    a transactional store is accepted while no transaction is active
``plain_store_write``   a plain store drains into a line with W set
``counter_saturated``   the sum of a counter and its increment carries out
``counter_clear_hit``   a clearing write meets an event of the same counter
``apb_unmapped``        an APB access to an aligned address outside the map
``apb_misaligned``      an APB access with address bits [1:0] not zero
======================= ===================================================================

The plan's cover points are listed below. Every point has a group. CP-15 is
taken only by the capacity causes of ``abort_cg``, which do not tell a tracked
L2 victim from one that the L1 holds with a set bit.

====== =====================================================================================
ID     Event
====== =====================================================================================
CP-1   each command row of the command table, including the restart window row
CP-2   BEGIN at depth 15, COMMIT and ABORT at depth 0
CP-3   each abort cause 1 to 8
CP-4   each receiver case 1, 2, 3, 3b, 4, 5 and 6, with both outcomes where there are two
CP-5   case 4 at level 63, and case 4 by a stalled receiver
CP-6   each requester rule row, including both underflow rows
CP-7   each pair of same-cycle CRU events in the fixed order
CP-8   snoop decision in the cycle of a commit, before and after the commit point
CP-9   each meeting case of Section 9 of the specification
CP-10  every fabric message, sent and received
CP-11  Upgrade served as GetX, Upgrade granted after an acknowledged Inv
CP-12  PutM and PutE from a non-owner
CP-13  Nack relay with two or more Nackers of different rank
CP-14  forward answered from the writeback buffer
CP-15  L1 capacity abort with all eight ways W, L2 capacity abort of a tracked line
CP-16  load queue full, store buffer full, all 16 L1 MSHRs and all 32 L2 MSHRs busy
CP-17  SNP held because the data answer queue is full
CP-18  transactional load and store outside a transaction
CP-19  non-transactional store into a W line
CP-20  reset while every channel has traffic
CP-21  a counter saturating, and a counter cleared in the cycle of an event
CP-22  APB access to an unmapped and to a misaligned address
====== =====================================================================================

5. Workloads
============

The workloads are generated by the project at small sizes into
``dv/tests/cases`` and read by the core models. Each is generated from a fixed
seed so the files do not change between runs.

============== =========================================================================
Workload       Content
============== =========================================================================
Bank transfer  64 accounts spread over 16 lines. Each transaction reads one source
               account and moves an amount to between one and four destination accounts
               (the fan-out). The sum of all balances is conserved and checked at the end.
Hot counter    one counter word that every transaction increments. The final value must
               equal the number of committed increments.
Zipf key mix   256 keys whose access frequency follows a Zipf law with exponent 1. Each
               transaction reads four keys and writes two.
============== =========================================================================

Every transaction first reads the fallback lock word, so a core that takes the
lock non-transactionally aborts every running transaction with
``CauseConflictNtx``. A core model takes the lock after four failed attempts,
in a short transaction, and waits a random time before each new acquire. That
window starts at 16 cycles and doubles with each lost acquire up to 1,024
cycles, because under requester-wins the acquires of many cores can otherwise
abort one another without end (``hot_counter_rw``).

6. Formal Properties
====================

The properties below are proved by SymbiYosys on reduced controllers and
each is also written as concurrent SVA in the bound checker module of its
unit, so simulation checks it too. A bounded proof states its depth. The
status is that of ``make formal``.

============================================ ============================== ==============================
Property                                     Harness                        Status
============================================ ============================== ==============================
Nack edges point from lower to higher rank   CRU                            proved, abc pdr
A stalled level never rises                  CRU                            proved, abc pdr
At most one CRU event per cycle              CRU                            proved, abc pdr
No wait-for cycle of two or three cores      three CRUs on one fabric       proved, abc pdr, with the L1
                                                                            MSHR stall lagging its Nack
                                                                            by any number of cycles
No core reads a write-set line before commit snoop handler, one-line L1     bounded, depth 18, passes
No lookup of an ended transaction is decided snoop handler, one-line L1     bounded, depth 18, passes
SNP is held only under the fabric rules      snoop handler, one-line L1     bounded, depth 18, passes
No Nacked request is lost or duplicated      two L1 MSHR entries with an L2 proved, abc pdr
                                             and pipeline environment
A drain refused for want of an entry takes   two L1 MSHR entries with an L2 proved, abc pdr
the first entry that frees, within 16 cycles and pipeline environment
An abort leaves no speculative data visible  abort engine, reduced L1       proved, abc pdr
============================================ ============================== ==============================

The snoop harness moves the epoch by a free amount at each commit or abort,
so a transaction can run under the epoch value of an earlier one. With the
entries' live flags replaced by the former compare of stored 8-bit epochs,
the decision property fails at step 6. With the RTL before the eviction
buffer, in which an L2 eviction took a data answer slot, the hold property
fails at step 7.

The wait-for proof leaves the delay from a Nack to the L1 MSHRs' stall free.
It relies on the L2 MSHRs' pending mark, which holds the stall from the
Nack's intake on DAT until the pipeline has passed the Nack on. With that mark
tied low the proof fails at step 8.

The drain proof leaves the offers of the drain free. A gap of more than 16
cycles between two offers ends the wait that it bounds, because the keep flag
of the L1 MSHRs lapses then. With the load hand-offs allowed to allocate
while the flag is set, the proof fails at step 4.

6.1 Unit splits
---------------

A split of a unit into submodules must keep its logic, so each unit after its
split is proved equal to the same unit at revision 092c0c7, with the unit as
the top module. ``bft_snoop``, ``bft_l2_mshr`` and ``bft_l1_mshr`` were proved
by the equivalence checker (``make eq-unit``) from a reset of two clock
cycles, with the registers not paired one to one. On ``bft_l1_pipe`` and
``bft_l2_pipe`` the equivalence checker ended without an answer when its
30-minute budget ran out. It found no relation between the registers, because
the moved registers have new hierarchical names (662 and 4,042 registers
without a partner). eqy stands in for it on these two units
(``make eq-split``, jobs in ``formal/eq``). The split revision 9969934 is
not in the history of this repository (Section 8), so these runs can't be
repeated here.

The eqy jobs read the old and the present tree with the slang front end of
Yosys at the layout size (``L1Sets=32``, and ``L2Sets=128`` for the L2), with
``BFT_ASAP7_MACROS`` defined. The ``fakeram*`` and ``fakeregfile*`` macros are
black boxes, compared at their pins, and the unit is flattened. Unpacked
arrays are read as registers rather than memories, which keeps a name for
each word (the L2 recent-use array, 128 words of 16 bits at this size, is
below the macro threshold and is built from flops). Names are paired as they
stand first, then with the prefix of the new instance (``u_load`` and
``u_bank_ports`` in the L1, ``u_lookup`` and ``u_arb`` in the L2). Every
register of both designs is paired, by its own name or by the net that its
port drives. The L2 tag macros, which moved into ``u_lookup``, are paired by
the same rule. Each partition is proved with abc pdr for every value of the
paired registers, so the proof needs no reset and is not bounded. Only a run
in which every partition passes is a proof.

Two rules apply to the L2 alone. The lookup and the arbitration each decode
their own copy of ``p2_snoop``. The gold net is left unpaired, because paired
with one copy it would be a free input beside the other. A partition
that pdr does not finish within 120 s is proved by k-induction (SymbiYosys
smtbmc with Bitwuzla, depth 2), which is a full proof when it passes. This
applies to the tag write data and to the recent-use flops.

The eqy jobs were run with ``eqy`` on the files of ``formal/eq``, two
partitions at a time. The L2 run was continued once with its finished
partitions kept, to add the k-induction step for the two partitions that pdr
had not finished. A run of ``make eq-split`` from an empty build folder has
not been made.

The runs are listed below. Sizes are register bits after elaboration by
Yosys, macros excluded. Run times are wall times of the whole run on the
shared 8-core machine, at a load average near 20.

================ ======================== ============ ========= ==========================
Unit             Checker                  Result       Run time  Size
================ ======================== ============ ========= ==========================
``bft_snoop``    equivalence checker      equivalent   16 min    default parameters,
                                                                 2,997 bits
``bft_l1_mshr``  equivalence checker      equivalent   6.3 min   default parameters,
                                                                 4,128 bits
``bft_l2_mshr``  equivalence checker      equivalent   12.7 min  default parameters,
                                                                 9,372 bits
``bft_l1_pipe``  eqy, abc pdr             proved       12.4 min  ``L1Sets=32``, 8,776 bits,
                                                                 800 partitions
``bft_l2_pipe``  eqy, abc pdr and         proved       14.1 min  ``L1Sets=32``,
                 k-induction                                     ``L2Sets=128``, 8,956 bits,
                                                                 332 partitions
================ ======================== ============ ========= ==========================

7. Protocol Models
==================

Two Rumur models check the protocol before and beside the RTL. They are run
by ``make model`` outside CI. A model that runs past five minutes is cut down,
and what it leaves out is stated here.

The message model (``model/protocol.m``) follows the specification's message
set with Nacks and levels, for three cores and two lines, with levels reduced
to 0 to 3 and an initial level of 2. A message that a state does not expect is
an error. It checks a single writer per line, that every readable copy holds
the last committed value, that write-set lines are exclusive, that every
wait-for edge points to a higher rank, that a stalled level never changes,
and that the system does not deadlock. ``make model`` runs two
configurations: two transactional cores and one non-transactional core with
evictions, and three transactional cores without evictions, with two data
values and queues of two messages. Data values are counted modulo their
number, and each transaction makes two accesses. The model's home serves the
REQ queue of each core in order, so a request for a busy line holds back that
core's later requests for other lines, which the Interface Specification
allows to pass.

The model also covers the race of a snoop with a Put. A core answers a
forward that meets its waiting Put from the Put's data and an Inv with Ack,
and the home answers a Put from a core that is no longer the owner with
PutAck and drops its data. An invariant checks that a Put whose sender the
home still lists as owner carries the last committed value. Three cover
properties require a forward and an Inv that meet a waiting Put and a Put
served after its sender answered a forward, and Rumur reports a cover that
is not hit as an error. They hold trivially in the configuration without
evictions, which has no Puts. The model lets a core access a line only after
the PutAck of its Put, so a request that follows its own Put on REQ is not
modelled.

Both configurations were run by ``make model`` with no error found. In the
last run the mixed configuration explored 3,213,693 states in 127 s of CPU,
with the forward, Inv and Put covers hit 93,674, 50,238 and 582,756 times, and
the configuration of three transactional cores 4,008,539 states in 148 s. The
model was also run on copies with deliberate faults. A Nack that leaves a kept
Upgrade copy readable (SR-2 of the design review) broke the single-writer
invariant. A staller whose level still rises while it is stalled was not
caught: the freeze rule matters only for a chain of four transactions, which
three cores with one transaction each cannot form. That rule is proved instead
by the formal harnesses of the conflict resolution unit (Section 6).

A second model (``model/pipeline.m``) follows the L2 and snoop pipelines
cycle by cycle, with the L1 probe, drain and fill paths and one L1 set of one
or two ways. The L2 has one to three sets, and line l is placed in set l modulo
their number. The ways of all sets are held in one pool, and a set takes a free way
only while it holds fewer lines than its number of ways. Lookup passes go
ahead of update passes. The lookup offered in a cycle is a free choice among
the waiting entries, which includes every order that the design's pick,
moving on in every cycle, can give, so a look refused for its line never
holds the lookups of other lines. P0 waits while the set is in P1 or P2,
except behind a snoop pass of another line in P2, whose write P1 then reads.

The store of a missed drain is written by the L1 install of the fill that
answers its miss, with W set for a transactional store, and the store buffer
entry is then done. A fill that brings S, or a transactional store whose
transaction has ended, leaves the store to be sent again, and so does a fill
that a snoop has cancelled. A look of a held line with a permission fill on
its way is decided at once with the fill's set bits, while a look of a line
that the L1 does not hold waits for the install. A
transactional miss of an ended transaction that misses in the L2 is handed
back at P2 and never reaches REQ. Its entry is sent again only for a
non-transactional load or drain merged into it. A fill of an ended
transaction is installed without set bits whenever it arrives.

A snoop meets a fill on its way as given in Section 6.6 of the Interface
Specification. A forward or Inv of a line that the L1 holds is looked up at
once, also while a permission fill of that line (a Grant, or a drain miss
answered from the L2 copy) is queued or waits in the fill unit. The look
records the set bits that the fill will install, W for a transactional drain
store of the active transaction and R for a transactional load waiting for
the fill, and the conflict check counts them. A Nack leaves the fill, which
installs after the act. Any other outcome takes the fill out of the queue or
the fill unit, frees its L1 MSHR and returns the drain store to the store
buffer, which sends it again. The answer is then taken from the L2 copy, and
the act applies to the L1 line. An install waits while a probe lock is held
on its own line, and the victim choice skips a way with a probe lock, so no
probe waits for an install while it holds a lock. A snoop of a line that the
L1 does not hold, and every L2 eviction probe, wait until a fill of that line
has installed.

Each GetS or GetX sets aside room for its fill in P2, as Section 6.5 of the
Interface Specification requires. A free way of its set is pinned for the fill
when the set keeps another way that a fill can take and no fill of the set
waits to enter the L2. The pinned way names the line of its request, counts
against the ways of its set and is the only free way that the claimed fill
can take. A Nack frees it. Otherwise the request reserves the writeback
entry. The model has one writeback entry beside one writeback register, so
the entry is reserved only while it is free, not reserved and the register
is empty. It is given back when the fill is done. A request that finds neither
stays in its L1 MSHR and is offered again. An Upgrade pins its own way only
while the set keeps another way for fills, and is otherwise sent as GetX,
which then needs room like any other request. A request also waits at P0
while its line is in the writeback register, so the Put leaves on REQ first.

With ``OwnRequests`` set, a store that enters the store buffer loads an
ownership request into a register of one entry if the register is empty. The
L2 takes it after the L1 misses and drops it when the L2 holds the line
owned, when the line has an L2 MSHR or when there is no room for its fill.
Otherwise it sends GetX, or Upgrade under the rule above. Its fill is
installed in the L2 only, its CompAck follows at once, and its Nack changes
nothing. A drain miss that meets it waits and then looks up the L2 again.

With ``HoldPutAcks`` set, the home holds the PutAck of every Put until every
request that has left on REQ is done, except a request of the Put's own line,
which the home serves after the Put. A Rumur liveness property requires the
release to be reachable from every state, so a fill or a CompAck that can
only go ahead after a PutAck is an error. The deadlock check alone would not
show it, because a fill that waits for its victim passes from P0 to P2 again
and again.

Probe acts name the lock of their entry. The act of the next cycle is picked
from the entries decided by then, including those deciding in that cycle, and
the pick is a free choice among them, limited to entries with a conflicting
decision when there is one, so every act order that the Interface
Specification allows is explored. The L1 takes no act in the second cycle of
a line read. An act without data is answered in the next cycle. An act on an
M line that asks for data starts a line read and is answered with beat 0 two
cycles later and beat 1 in the cycle after. A data answer leaves RSP as two
beats, the second read from the answer slot in its own cycle, and the home
checks both. A forward whose L1 copy was not M at the look, or had W set when
its decision aborted the transaction, is answered from the L2 copy before its
act.

The properties that the model checks are listed below. Every one is checked
in every state or at the step named. Rumur's deadlock check is also on, so a
state from which no rule leads to another state is an error.

=============================================== ===========================================================
Property                                        Checked
=============================================== ===========================================================
Single owner                                    an L1 or L2 copy in E or M, and a queued L1 fill in E or M,
                                                only while the home lists this core as owner or a snoop of
                                                the line is in flight
No store lost                                   a store is written into the L1, by the drain or by a fill,
                                                only while the home lists this core as owner
Last committed value                            every readable L1 copy, L2 copy, queued L1 fill, writeback of
                                                an owned line, AckData beat and PutM of the owner holds it
No committed read of a stale value              every load answered ``LdOk`` returns the last committed value
                                                or this core's own speculative one, and no read-set line is
                                                given to a writer while the transaction is active
Write set                                       a line with W set stays in the L1 in M until the transaction
                                                ends, its L2 copy holds the value before the transaction, and
                                                no write-set line is given to another core while active
Inclusion                                       every L1 copy has an L2 way
Read set and tracking                           R and counted tracked bits only for lines of the active
                                                read set
Probe lock                                      an act names a held lock whose look has answered, and a held
                                                lock keeps its line out of the drain write
Room for fills                                  a claimed fill finds its pinned way, a fill whose victim is
                                                owned holds the reservation and finds the writeback register
                                                and entry free, the register never waits for a PutAck, and a
                                                pinned free way belongs to a claimed request of its line
No fill waits for a PutAck                      liveness, with ``HoldPutAcks``: a held PutAck can always be
                                                released
Progress                                        Rumur's deadlock check
=============================================== ===========================================================

``make model`` runs the pipeline model in the configurations below, each with
one transaction per round except ``pipeline_three``, which has none. Each run
counts states and the CPU time of the verifier on one core, and fourteen
covers must be hit: acts due for two entries at once, a missed drain written
with the install of its fill, a look waiting for that install, a miss of an
ended transaction handed back, an operation waiting behind a snoop pass of
another line, dirty L1 data answered by beat, a forward answered from the L2
before its act, a snoop of a held line decided and not Nacked while its
granted fill is queued, a Nack that leaves a granted fill with a
transactional store, a fill that takes the way pinned by its request, a
request without room waiting before REQ, an ownership request dropped
without room, an owned victim written back with the reserved entry, and a
fill of another line pending while a PutAck is held. A cover that a
configuration cannot reach holds trivially there.

=================== ============================================== ============ ========
Configuration       Size                                           States       CPU
=================== ============================================== ============ ========
``pipeline_two``    two lines, one L1 way, one L2 set of two ways,   415,756    191 s
                    two accesses, one other request, ownership
                    requests
``pipeline_evict``  three lines, one L1 way, one L2 set of two       698,778    227 s
                    ways, three accesses, no other request, no
                    ownership request
``pipeline_hold``   three lines, one L1 way, one L2 set of one       596,081    181 s
                    way, three accesses, no other request, no
                    ownership request, every PutAck held
``pipeline_acts``   two lines, two L1 ways, two L2 sets of one       890,379    272 s
                    way, two accesses, two transactional other
                    requests, ownership requests
``pipeline_three``  three lines, two L1 ways, three L2 sets of one   758,437    273 s
                    way, three accesses with one store, two other
                    writes, no transaction, ownership requests
=================== ============================================== ============ ========

The figures come from one ``make model`` run of every configuration on the
model with the room for fills, one configuration at a time, with the user CPU
time of the verifier. Rumur's own figure is wall time. Every configuration
found no error and hit every cover that it can reach. The two message model
configurations passed in the same run. A tie between L2 victims is taken
only with more than one way per set, because free ways are alike.
``pipeline_acts`` and ``pipeline_three`` used 91 % of the limit on a machine
loaded by other work. If either runs past it, the ownership requests are the
part to cut, which ``pipeline_two`` keeps.

The room for fills and the ownership requests made the configurations
larger. ``pipeline_evict`` with ownership requests, and with the home free to
hold the PutAck of each Put or not, ran past five minutes of CPU. Without
the ownership requests it still did, and both runs were stopped by the limit
after more than 450,000 states. It was therefore cut to run without ownership
requests, and held PutAcks got a configuration of their own in which the home
holds every PutAck. Two sizes were run with held PutAcks before it and
passed: that of ``pipeline_evict`` (696,482 states in 162 s) and two lines in
one L2 way with ownership requests and one other request (392,860 states in
106 s). With two ways, or with two lines, a round of three accesses has at
most one writeback that a fill of another line could wait behind, so
``pipeline_hold`` has three lines in an L2 set of one way.

A copy of ``pipeline_hold`` with the rule of the design before revision
b448277 shows that the liveness property can fail. In the copy every request
reserves the entry, a fill whose victim is owned waits until the entry is
free, and the checks of the reservation are taken out. The property failed
after 745,481 states in 297 s of CPU. A load of line 0 and a store to line 1
miss together, and the fill of line 1 evicts line 0, whose PutE is held. A
store to line 2 then misses, and its fill chooses line 1, now M, as its
victim. The fill waits for the entry, so its CompAck is never sent and the
held PutAck is never released. With the rule in place the store to line 2
waits before REQ until the PutAck. The same copy with two lines in one L2
way and three accesses passed (132,079 states), because there the third
fill is of the line whose Put is held, and the home serves it after the Put.

``pipeline_acts`` is the configuration with two probes in flight. Its two
lines are in different L2 sets, so the second lookup enters P0 in the cycle
after the first and is decided one cycle after it. Its L1 set of two ways
holds both lines, so both probes can hit in the L1, and a forward that hits
a clean copy is answered from the L2 before its act. With two lines in two
ways no fill needs an L1 victim, which the other configurations cover.
Its L2 sets of one way never choose an L2 victim, which ``pipeline_evict``
covers. With requests of other cores of both kinds an earlier revision ran
past five minutes of CPU, so the other cores make only transactional
requests there, and each conflict is decided either way.

``pipeline_three`` reaches two acts due at once, which takes three lines and
an L1 set of two ways. The first act is taken in the cycle that the second
probe is decided unless a line read that started in the cycle before holds
it. A dirty act of either probe comes too late, and the victim choice skips
the ways of looks made before it, so the read is a push of a third line or
the victim read of an M line looked up in the cycle of the choice. The
shortest case is the second. The L1 holds line 0 in E and line 1 in M, and
the fill of line 2 chooses line 1 as its victim in the cycle that a FwdGetX
of line 1 is looked up, one cycle after a FwdGetX of line 0. The victim read
then holds the act of line 0 in the cycle that line 1 is decided. The two
probed lines are in different L2 sets, as in ``pipeline_acts``, so they are
decided one cycle apart.

To finish within five minutes, ``pipeline_three`` leaves out the following:

- transactions of this core, so it has no conflict, abort, Nack or set bit,
  and the act of a conflicting decision is never picked first while two acts
  are due,
- reads of other cores, so every other request is a FwdGetX or an Inv, and
  all of them are transactional,
- the start with other cores as sharers of every line,
- a second store in a round (at most one of the three accesses is a store),
- L2 victims, because each line has an L2 set of its own.

The other configurations cover these parts with two lines, or with three
lines and one L1 way. The Nack cover holds trivially without transactions.

The configurations below were tried before ``pipeline_three``. Each had
three lines, two L1 ways, three L2 sets of one way, three accesses and two
transactional requests of other cores, and each row names what was cut from
that size. A run stopped by the limit used 300 s of CPU, and its count is the
last one it printed.

=================================================== ==========================================
Cut                                                 Result
=================================================== ==========================================
none (one transaction, reads of other cores,        stopped after more than 900,000 states
shared start, up to three stores)
no transaction                                      stopped after more than 900,000 states
no transaction, no shared start                     stopped after more than 1,090,000 states
no transaction, no shared start, a store only as    stopped after more than 910,000 states
the first access
no transaction, no shared start, no reads of        1,032,448 states in 295 s, too close to
other cores                                         the limit
one transaction, no shared start, no reads of       stopped after more than 1,130,000 states
other cores, a store only as the first access
no transaction, no shared start, no reads of        377,674 states in 113 s
other cores, a store only as the first access
no transaction, no reads of other cores, one        stopped after more than 1,030,000 states
store
no transaction, no shared start, no reads of        528,145 states in 177 s
other cores, one store
=================================================== ==========================================

Every row but the first two also had two data values, an SNP queue of one
message and a REQ queue of two. ``pipeline_three`` is the last row with three
values and the queues of the other configurations, which add less than 1 % to
its count. Every finished run hit two acts due at once.

Four faults of the rule for snoops and fills on their way were planted, one
at a time, in copies that are not kept of the model as it was before its L1
set could have two ways. Each copy was run in the configuration listed with
it, and Rumur stops at the first error.

================================================ ============================ ===================================================
Planted fault                                    Configuration                Result
================================================ ============================ ===================================================
A decision that is not a Nack leaves the         ``pipeline_two``             caught at 209,456 states: the answer to FwdGetS
granted fill in place                                                         carried the L2 copy, and the fill then wrote the
                                                                              non-transactional drain store (stale answer)
A snoop of a line not held does not wait for     ``pipeline_two``             caught: Inv answered Ack while the fill waited for
its fill                                                                      its L1 victim, and the load then returned the
                                                                              value before the other core's write (180,686
                                                                              states)
A snoop holds its probe lock until the install   ``pipeline_two``             caught as a deadlock, because the install waits
of its line                                                                   for the lock (206,011 states)
The same, with the install going ahead under     ``pipeline_two`` with three  caught at 1,665,692 states as a lost store: the
the lock                                         accesses                     snoop looked before the install and answered from
                                                                              the L2 copy after it. The deadlock with a fill of
                                                                              another line choosing the locked way lies deeper
                                                                              and was not reached first
An L2 eviction probe does not wait for a fill    two lines, one L2 way, three not caught (122,145 states, no error)
of a held line                                   accesses, no other request
================================================ ============================ ===================================================

The last fault cannot occur in that configuration. A granted fill with no
fill ahead of it is installed in the fourth cycle after its L2 write, and the
fill that picks its line as the L2 victim passes P1 only after the granted
fill has left P2, because the way is in flight until then, so the eviction
probe is looked up after the install. A longer wait needs a fill ahead of
it, which takes a third line. A Nacked snoop of the line holds the fill only
until its act, and an eviction probe of the same line waits for that snoop
to finish, which comes after the install, as read from the model and not
run.
The invariants that it would break (write-set lines stay in the L1, inclusion
and the value of writebacks) are checked, and the rule is left to the
directed tests.

The model has failed on faults of its own, which were corrected. An Inv that
met a copy kept for a pending Upgrade by an earlier Inv round dropped it,
where the snoop handler keeps it, and the Grant then found no copy. With two
L2 sets, a fill in P1 took the pool way that a fill of the other set was
taking in P2 in the same cycle, and the L1 then held a line that the L2 did
not. P1 now leaves that way out. In ``pipeline_evict``, the fill of a line
whose transactional drain miss had been dropped by an abort met a later
missed drain of another line, because the store mark of the MSHR entry
outlived the dropped store. A fill now takes only a missed drain of its own
line.

The model has given four cases, written up in ``dv/tests/cases``. In the
first, a clean-copy push answered in the cycle the L2 takes it was lost by the
drain. The RTL takes that answer, so the model was corrected to match, and
``l1_pipe_push`` and ``dr3_push_vs_fwdgets`` cover it. In the second, a fill
victim is chosen in the cycle a transactional store passes D1, which the
design avoids by holding the drains of that set. Two deliberate faults were
caught by the model: the probe lock dropped against the drain, and a tracked
bit set without the epoch check. A copy of an earlier model that picked the
first waiting lookup, as the snoop handler then did, showed a forward held
after a missed drain's fill holding back a forward of another line. The
design has since dropped that hold and moves its pick on in every cycle, and
the model follows both.
The other two come from the planted faults above and guard the rule for
snoops and fills on their way: a FwdGetS of a held line whose Upgrade is
granted but not installed (``model_snoop_granted_fill``), and an Inv of a line
not held while its fill waits for an L1 victim (``model_inv_queued_fill``).

The room for fills is held with one writeback entry, so at most one request
holds a reservation, and neither several reserved entries nor all 32 request
entries in use are explored. A claim needs a second way in the set, so it is
made only in ``pipeline_two`` and ``pipeline_evict``. With L2 sets of one way
every GetS or GetX reserves the entry and every drain of an S line is sent as
GetX, so ``pipeline_hold``, ``pipeline_acts`` and ``pipeline_three`` have no
Upgrade, no Grant and no kept copy. Writebacks occur only in
``pipeline_evict`` and ``pipeline_hold``, which have no request of another
core. A snoop therefore never meets a waiting Put in the pipeline model, and
a request of another core that waits for this core's CompAck while a PutAck
is held is not explored. The model counts every fill of the set that waits
to enter the L2 against a claim, as the Interface Specification words the
rule, where the design looks only at the fill held for the pipeline. The
message model has no L2 and no fill victim, because its cores evict lines by
choice, and it was left as it was.

The pipeline model leaves out the queue of ownership requests (a store that
finds the register full sends none), the second load port and the depths of
the load queue and store buffer (one load and one store are in flight), all
but one L1 MSHR per line, all but one writeback entry, the limit of 32
request entries, the L1 and L2 recent-use bits (a tie between victims goes either way), the
CRU levels (a decision is Nack or abort by free choice), backoff timing,
restart, reset and the sweep. It also leaves out the cycle between the
install of a missed drain's store and its report to the store buffer, the L1
MSHRs taking a request back from their output register (the hand-back at P2
stands for both), the four answer slots, the rule that starts no other data
answer in the cycle before the L1 data of a conflicting forward, and the
beats of L2 data, which reach the snoop entry whole one cycle after P2, so an
answer from the L2 is raised in the same cycle as in the design. The fill
unit takes a queued fill as soon as it is ready and never stalls it for
another cause, so a fill waits only for the fill ahead of it, its victim and
a probe lock. The set bits of a granted fill are taken at the look, which is
exact because the lock keeps the fill from installing before the act. Other
cores are abstract, and each round runs one transaction from a cold start.

8. Status
=========

The state of each part of the plan is listed below.

=============================== ====================================================
Part                            State
=============================== ====================================================
Unit tests                      84 tests, every one passing under both
                                simulators in the ``make test`` of the
                                ``.ci/run`` of revision 475a92d (final RTL)
Reference model and home model  written (``dv/model``, ``dv/lib``), used by
                                ``tb_top``, with the conflict model and the
                                coherence order of Section 2 in every test,
                                and the home's clean-up of a core reset alone
Directed tests                  97 tests, every one passing under both
                                simulators in the same ``make test``
Top-level tests                 ``tb_top`` with 72 lines, every one passing in
                                the same ``make test`` except ``randinit`` and
                                ``randinit_seed4_sim4`` under Verilator, whose
                                fault of the testbench reset is fixed in
                                revision 0f4a4f0 (both runs passed under
                                Verilator when run by hand). The two
                                full-size lines run under the simulator only. The 20-seed sweep was
                                completed on revision 4ec05c5, the newer tests
                                were swept on revision 5185d73, and the final
                                RTL ran seeds 3 and 4 of the ten default tests
                                under the simulator (Section 3.2)
Workload cases                  generated (``dv/tests/gen_workloads.py``)
Formal proofs                   every job of ``make formal`` passed in the
                                ``.ci/run`` of revision 475a92d, the snoop job
                                bounded at depth 18 with the lookup hold of the
                                L2 arbiter tied low
Message model                   both configurations pass (``make model``)
Pipeline model                  every configuration passes (``make model``).
                                Two acts due at once are reached only in a
                                configuration without transactions (Section 7).
                                It holds the room for L2 fills of revision
                                b448277 with one writeback entry
Mutation runs                   table of 30 rows, all run by ``make mutants`` in
                                the ``.ci/run`` of revision 475a92d and all
                                killed
Gate-level simulation           ``make gls``, ``make gls-x`` and ``hot_counter``
                                on sixteen netlists pass on the layout netlist of
                                the final RTL (revision 15c87a3, Section 3.8)
Coverage                        ``make coverage`` passes in the ``.ci/run`` of
                                revision 475a92d with 99.9 % of lines, 99.6 % of
                                branches and every cover bin
                                hit that is not waived (Section 4)
=============================== ====================================================

Revisions b529ca5, 4003d2f, b4098af, 9969934, 871de20, 0329ed9 and e93035a,
named in this plan, are not in the history of this repository. Their work
reached it in the commits c98ef42 (RTL, with the unit splits and the change to
snoops of held lines together), 68d623c (tests), 024a4e7 (layout settings)
and fc9c2ae (documents). The RTL of b529ca5 was recorded as that of its
last state, which is the RTL of c98ef42. The other six are states of
the same work, so their figures are kept as history and cannot be repeated
from a revision here. This holds for the split proofs of Section 6.1, which
compared the units of 9969934, split but not yet changed, with those of
092c0c7.

9. Run Time
===========

The test runner builds one Verilator model for each file list and top, and
every test of that list runs on it. Work is started longest path first. A
build is ranked by its own time and that of the longest run that waits for it,
a run by its own time, and ties go to the larger sum of work. The times are
those of the last run in the same build folder, kept in its ``times.json``.
With no time recorded, a top-level build counts as 15 minutes and its runs as
10 minutes each, any other build as 1.2 seconds for each kilobyte of its
sources and its runs as 30 seconds. A fresh build folder, as in CI, therefore
starts the ``tb_top.f`` model first, then the ``tb_top_layout.f`` model and
the directed testbench, and fills the other jobs with the top-level runs of
the simulator. Earlier the largest sources were built first, which put the
directed testbench and the layout model ahead of ``tb_top.f``, and every build
was started before any run. A build compiles its C++ in half the runner's
jobs, and in at least two. The runner and the mutant runs take one job for
each core that they may use, and ``make`` passes ``nproc`` as ``JOBS``.

The unit testbenches are compiled as one C++ file. In separate files, each of
some 90 files loaded the model's precompiled headers (about 100 MB each for
fast and slow code in ``tb_l2_sys``), and as one file the same model built in
half the CPU time. Where ccache is installed, the unit and directed models are
compiled through it, with its cache in ``build/ccache``, and the copies of the
mutant runs use the same cache. The Verilator run-time library is then
compiled once for each set of flags instead of once for each model and
mutant. The top-level models are compiled without it, because nothing of
theirs is reused within a run and each of their files would hash the 146 MB
precompiled header. Through ccache the ``tb_top.f`` model took 1,564.9 s of
CPU on 8 cores at a load average near 40, against 1,411.8 s without it in the
2-core run of ``.ci/run`` below. ``.ci/run`` installs ccache, and CI starts each run with an empty
cache, so its figures include the first compile of everything.

The C++ of the 16-subsystem model holds the logic of each subsystem once per
instance, because Verilator gives the functions it inlines into an instance
temporaries of that instance, so the code of the 16 instances is not shared.
Its size is therefore kept down in two ways. Loops of more than four passes
are not unrolled in the top-level builds (``--unroll-count 4``), and line and
branch coverage is built only into the files that ``make coverage`` counts,
as ``dv/coverage_scope.vlt`` turns it off for the testbenches, the bound
checkers and the macro models. The cover properties of the checkers and the
cover groups of ``dv/cover`` keep their user coverage. Hierarchical
Verilation of ``bft_top`` was tried and not used, as Verilator 5.052 kept
the flat subsystem in the top-level model.

The layout build keeps its coverage. Of its line and branch points, eight in
the macro views of the RAM wrappers are not elaborated at testbench size
(``ram_views`` elaborates them), and its runs were not compared hit for hit
with the testbench-size runs, so dropping its data could lose hits.

Formal jobs run side by side, up to ``JOBS`` at a time, and the prove and
cover tasks of a job share the make job slots.

The figures below were measured on the shared 8-core machine at a load
average of 25 to 40 from other work, so wall-clock times are long against
CPU times. The model build and the runs were made by ``python3
dv/run_tests.py --jobs 2 --sim verilator --filter '^(smoke|hot_counter_rw)$'``
and the formal jobs by ``make formal JOBS=1``. The figures before the change
are those of the conversion with the earlier settings and of the last full
run.

================================== ================= ==================== ======================
Step                               Before            After                Measured by
================================== ================= ==================== ======================
C++ of the ``tb_top.f`` model      235 MB            119 MB               Verilator conversion
with coverage
C++ of the ``tb_top_layout.f``     not measured      164 MB               Verilator conversion
model with coverage
Task code of ``tb_top``, one file  8.0 MB, 83 s CPU  2.3 MB, 25 s CPU     gcc at -O1, alone
``tb_top.f`` model build           about 12 minutes  2,132 s wall, about  runner, 2 jobs
                                   of C++, 4 jobs    1,400 s CPU
``hot_counter_rw`` under Verilator about 10 minutes  539 s wall, 529 s    model binary run
                                                     CPU                  alone
Formal jobs, one after another     not measured      1,355 s wall, 486 s  ``make formal JOBS=1``
                                                     CPU
Longest formal task                not measured      819 s wall, 295 s    ``make formal JOBS=1``
(``l1_mshr_retry`` cover)                            CPU
================================== ================= ==================== ======================

With the jobs side by side, ``make formal`` takes about as long as its longest
task. In the runner, beside the build of another model, ``hot_counter_rw`` was
stopped by the 900 s limit after 355 s of CPU. Run alone on the same model it
reached the failure then listed in the known issues at the same cycle as
before (176142), so keeping loops rolled did not change its simulation. On a
unit testbench (``tb_l2_sys``, not built so by the runner) the same option
took the C++ build from 166 s to 115 s of CPU and made three runs 6 to 25 %
slower.

A run of ``.ci/run`` on a fresh clone of the revision before the present work
order and unit build settings, held to two cores of this machine, shows where
the CPU time goes on a 2-core machine. Its ``make test`` step built the 21
models in 4,944 s of CPU, of which 1,412 s went to ``tb_top.f``, 1,616 s to
``tb_top_layout.f``, 564 s to the directed testbench and 1,353 s to the 18
unit testbenches. The five smallest unit models took 23 to 42 s each, which is
about what the run-time library and the precompiled headers cost alone. Its
344 runs took 4,054 s of CPU (2,544 s under the simulator and 1,510 s under
Verilator), the longest being ``random_seed2_sim2`` under the simulator
(214.5 s). The whole run took 6,642 s (110.7 minutes) and 12,511 s of CPU,
of which ``make test`` took 80 minutes, ``make elab`` 4 s, ``make formal``
3.4 minutes, ``make mutants`` 26.4 minutes for its 30 rows and ``make
coverage`` 4 s. It passed, 9 minutes inside CI's limit.

The table below compares the present build settings with the earlier ones.
The figures are CPU seconds of the build or run as the runner reports them.
"2 cores" marks the run of ``.ci/run`` above, and "8 cores" a run of the
runner (``dv/run_tests.py``, as ``make test`` calls it, with ``--filter``) on
the shared 8-core machine at a load average of 35 to 45 from other work.

================================== ==================== ==================== ======================
Build or run                       Before               After                Measured by
================================== ==================== ==================== ======================
``tb_l2_sys.f`` model              149.7 s, separate    76.3 s, one file     runner, 8 cores
                                   files
``tb_l1_mshr.f`` model             104.5 s              36.6 s, library in   before: ``.ci/run``, 2
                                                        the cache            cores, after: runner,
                                                                             8 cores
``tb_cru.f`` model                 89.0 s               17.6 s, library in   as above
                                                        the cache
``tb_store_buffer.f`` model        90.5 s               19.1 s, library in   as above
                                                        the cache
``tb_arb.f`` model                 23.7 s               4.1 s, library in    as above
                                                        the cache
The 18 unit models                 1,353 s              421 s, one file,     before: ``.ci/run``, 2
                                                        library in the cache cores, after: runner,
                                                                             8 cores
``make mutants`` of the ``cru``    502 s, the builds    127.8 s, all of      before: ``.ci/run``, 2
and ``l2_mshr`` rows (5 rows)      of the two models    ``make mutants``     cores, after: ``make
                                                                             mutants JOBS=1``, 8
                                                                             cores
Mutant M01 (``tb_l2_sys.f``)       149.7 s, full build  52.7 s, one file,    mutant copy, runner, 8
                                                        library in the cache cores
Same, separate files               149.7 s, full build  71.9 s, unchanged    mutant copy, runner, 8
                                                        files in the cache   cores
Directed testbench, one file       563.5 s, separate    521.0 s, one file    before: ``.ci/run``, 2
(not used)                         files                                     cores, after: runner,
                                                                             8 cores
``tb_top_layout.f`` model at -O0   1,615.7 s at -O1     703.5 s at -O0       before: ``.ci/run``, 2
(not used)                                                                   cores, after: Verilator
                                                                             alone, 8 cores
``layout_smoke`` at -O0            3.1 s at -O1         17.1 s at -O0        model binary, 8 cores
``layout_random`` at -O0           92.9 s at -O1        stopped after 232 s  model binary, 8 cores
================================== ==================== ==================== ======================

The 502 s before the change for the five mutant rows are two builds of
``tb_cru.f`` and three of ``tb_l2_mshr.f`` at the figures of the 2-core run,
and the 127.8 s after it cover the whole ``make mutants`` call, with the
copies, the runs and the first compile of the library without coverage. All
five rows were killed. The 421 s of the unit models count the first compile of
each model. Six of them (``tb_l1_mshr.f``, ``tb_cru.f``, ``tb_store_buffer.f``,
``tb_arb.f``, ``tb_fifo.f`` and ``tb_lfsr.f``) had been left whole in the
cache by earlier runs of the same form, and their earlier figures are used,
those of ``tb_fifo.f`` and ``tb_lfsr.f`` with the library compiled in them. In
the same run all 83 unit tests passed under Verilator, in 171 s of CPU.

The directed testbench keeps separate files and the layout model stays at
-O1. As one file the directed testbench saved 7 % of its CPU time but took
3.7 GB in a single compiler process, which also runs alone for its whole
compile. At -O0 the layout model built in 912 s less CPU, but its
``layout_random`` ran more than 2.5 times as long and would become the longest
single run (the longest of the 2-core run took 214.5 s), so the net saving was
below 760 s and was not measured to the end. Through
ccache with an empty cache the ``tb_l2_sys.f`` model took 153.2 s against
149.7 s without it, so a cold cache costs about nothing.
