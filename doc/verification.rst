==============================
Beaufort-HTM Verification Plan
==============================

1. Approach
===========

The block is verified against the Interface Specification alone. The
reference model, the home node, the network and the core models are written
from it without reference to the RTL, and where the specification and the RTL
disagree the specification decides which one is fixed. Expected values come
from the models or from an independent implementation, never from the design.

The top-level testbench ``tb_top`` instantiates 16 subsystems at the
testbench size (4 L1 sets, 16 L2 sets) with core IDs 0 to 15, one behavioural
home node and a network that keeps each channel first-in first-out per core
and adds random delay and backpressure. Each subsystem is driven by a core
model that runs transactions from a program or a workload, retries aborted
ones and falls back to a lock after a fixed number of aborts. The units with
the most state also have testbenches of their own, and the directed
testbench ``tb_directed`` drives one subsystem through races set up cycle by
cycle. A checker module (``*_chk.sv``) is bound into every unit and asserts
its internal rules in every simulation.

Every test runs under Verilator and under the simulator, with assertions on,
from fixed seeds. A run passes only when it exits with status 0 and prints
``TEST PASSED``. Formal proofs of the conflict resolution, the snoop handler,
the L1 MSHRs and the abort engine, two Rumur models of the protocol and a
table of deliberate faults complete the plan.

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
Fabric                every message of the block against Section 6 of the Interface
                      Specification, the field values, the beat order, one request per line
Home node             the directory state and every error of Section 7.4 of the Interface
                      Specification
Conflicts             for every SNP message that meets a read-set or write-set line, the
                      answer (Ack, AckData, or Nack with its level), whether the receiver
                      aborts and its cause, and its level afterwards. For every relayed
                      Nack, the requester's new level or its abort and cause (Section 2.3).
                      The counters of the conflict resolution unit at the end of every test.
Registers             every register value after reset, every counter at quiescence, and the
                      response of every APB transfer
Timing                the reset window, and in every test the restart after every abort and
                      the answer to every conflicting forward whose line the ports show in
                      the L1
===================== ======================================================================

Where the specification leaves an order free, the model accepts every allowed
outcome. The model does not predict the cycle of an internal event, so a
counter is compared only when the block is quiescent.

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
periods of its core is not placed. A store that cannot be placed has not been
written into the L1, because its core has not owned the line since, and the
load must then take its value from the store buffer. Committed stores are
logged at the COMMIT response, which can follow a release of the line, and
they are left out of the last two cases. A load accepted after its core gave
up its copy and answered before a new copy arrived also fails.

A line whose order is lost falls back to a weaker check, which accepts the
value of any store of another core made at any time. The order is lost only
when one subsystem is reset alone (Section 11 of the Interface
Specification), as in the ``reset_one_`` tests of Section 3.2. The ports do
not show which stores of the reset core had reached memory, so every line that
it had stored to loses its order for the rest of the test, and its earlier
stores count as those of another core, also for its own later loads. In the
final memory check each byte of such a line may hold any store of any core or
the memory at reset.

``tb_top`` checks the own-store case a second time at the load port of each
core, from its own record of the stores that each core had accepted, and
prints how many load bytes it ordered that way.

The random tests and the workloads end with a check of the memory. Every
core first commits a transaction of one store to a private word. Its commit
point follows the write of that store into the L1, and stores become visible
in program order, so the commit shows every older store of the core visible.
Every word that a store wrote is then loaded once, without retries, by a
plain load spread over the cores. A word written by a committed transaction
must hold the value of the replay, and each byte of any other word must be
the youngest store of some core to it. The conserved total of a workload is
summed from these loads.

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
Abort point         after its port event (Section 4.5 of the Interface Specification) and
                    by the restart
Read set            certain from the ``LdOk`` response of a transactional load, possible
                    from its acceptance
Write set           possible from the acceptance of a transactional store. The drain is not
                    seen at the ports, so a line is certain only after a Nack of a FwdGetS
                    of it, which only a set W bit gives.
Level               a set of possible levels. A level seen in a REQ or a Nack on RSP keeps
                    only that level. For 16 cycles after a relayed Nack or a Nack on RSP a
                    REQ or Nack may still show the earlier level, because answers to SNP
                    messages of two lines can leave in the other order, and a Nack that
                    shows only that earlier level keeps the current one. A REQ may show
                    the level that the decision on a SNP message not yet answered gives.
Stall               from the Nack to the grant of its miss, within the window of Section
                    10.3 of the Interface Specification
Relayed Nack        applied for certain to a GetS of the active transaction, in a cycle
                    up to 8 cycles after its DAT flit. A Nacked GetX or Upgrade may be an
                    ownership request, whose Nack changes nothing, so both results are
                    kept.
=================== =========================================================================

For each answer to a SNP message the model forms every outcome of Section 8.3
of the Interface Specification over the possible activity, membership,
levels and stall states, and the answer must be one of them. A Nack must
carry one of the predicted levels. An Ack or AckData where a conflict was
certain ends the transaction, and its restart must then give the conflict
cause or a capacity cause, which may come first. A transaction so ended that
commits fails.

A capacity abort is predicted where it is certain before the commit point,
with more lines of transactional stores in one L1 set than the L1 has ways,
or more lines of such stores and of transactional loads answered ``LdOk`` in
one L2 set than the L2 has ways. A commit of such a transaction fails as
well.

A relayed Nack is run through the requester rules of Section 8.4 of the
Interface Specification for every possible level, and an abort that every
level gives is required. A SNP decision may be applied before a Nack received
up to 8 cycles earlier, so the levels that unanswered decisions can give, and
the level of each Nack answer, are also run through the rules of that Nack,
and the aborts they give are allowed. A decision on a SNP message accepted
before the previous transaction ended may belong to either transaction and is
counted as unchecked. Every test prints the number of checked and unchecked
answers.

``NACKS_SENT`` is predicted exactly. ``NACKS_RECEIVED``, ``RETRIES``,
``STALL_CYCLES`` and ``FUTILE_STALL_CYCLES`` are predicted as a range, whose
low end counts only the certain events and the certain part of each stall
window, and they are read over APB at the end of every test. A Nack or a retry
is certain only once the transaction is seen active after it (a transactional
load answered ``LdOk`` 8 cycles after the Nack, or the commit), because an
abort that the ports do not show, or show later, may come first.

The model times the restart of every abort in every test. It is timed from
the later of its port event and the last DAT flit against the 30-cycle limit
of Section 4.5 of the Interface Specification. The port event is the
acceptance of the ABORT or BEGIN command or of the DAT flit of the aborting
Nack. A capacity abort is not timed, because its fill may be answered by the
L2 or wait for a store drain, and the ports bound neither. A lost conflict is
timed from its answer instead, which the block sends after the abort point,
against the 24 cycles that Section 4.5 gives from that point, because the
snoop may wait for the L1 fill of its line before its decision.

The first RSP flit of a conflicting forward is timed against the 8-cycle
limit of Section 12 of the Interface Specification whenever the ports show
its line in the L1 in the cycle its SNP message is accepted. Cycles in which
RSP is held by backpressure are not counted. Every Nack is a conflict. Any
other answer is one when the transaction is certainly active and the line a
certain member, and it then belongs to an abort. Answers to Inv are not timed,
because the target covers forwards only. A line held in the L1 while a
granted fill of it waits for its install counts as held, and no time is
allowed after a fill, because Section 6.6 of the Interface Specification
decides such a snoop at once.

The ports do not show the L1 install of a fill. It may follow the CompAck and
the answers of the loads that the fill serves, and an L1 fill that the L2
answers is not seen at all. A snoop of a line that the L1 does not hold waits
for that install, so the model takes a line to be in the L1 only from one of
the events listed below, and only until an event that may remove it.

====================================== ============================================================
Event                                  Line afterwards
====================================== ============================================================
Commit point                           in the L1, for every line of a transactional load answered
                                       ``LdOk`` and of a transactional store of the transaction,
                                       because Section 5.2 of the Interface Specification commits
                                       only once every request is done and every store written. A
                                       load that the store buffer may have answered alone is left
                                       out.
Nack of a FwdGetS                      in the L1, with W set until the transaction ends
Nack of a FwdGetX or an Inv            in the L1, unless a transactional load of the line was
                                       unanswered at the acceptance of the SNP message or later,
                                       because a load in the L1 pipeline counts as R before a fill
                                       of its line is on its way
Ack or AckData of a FwdGetX or an Inv  removed
PutM or PutE of the line               removed
Nack on DAT of a GetX or an Upgrade    removed, because a Nack of an Upgrade of a lost line
                                       invalidates it
Restart after an abort                 removed, for every line with a transactional store of the
                                       transaction
====================================== ============================================================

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

2.4 Home node, network and core models
--------------------------------------

The home node (``dv/lib/bft_tb_home.sv``) is the blocking directory of
Section 7 of the Interface Specification. It keeps the memory data, the
sharers, the owner and a request queue of every line, reports every error of
Section 7.4, relays the Nack of the lowest-ranked Nacker of an Inv round and
records the coherence order of Section 2.2 as it grants and releases
ownership. A test can make it hold the SNP messages of a core, hold REQ
acceptance from a core, or hold DAT flits to a core, as a home may delay its
own flits. When one subsystem is reset alone it carries out the clean-up of
Section 11 of the Interface Specification (Section 3.2).

The network (``dv/lib/bft_tb_net.sv`` and ``dv/lib/bft_tb_chan.sv``) carries
the four channels of each core, first-in first-out per channel and core. Each
channel adds a random delay of up to 3 cycles and holds its ready low in 20 %
of the cycles. The plusargs ``+delay_net`` and ``+stall_net`` change these
values.

The core model (``dv/lib/bft_tb_core.sv``) drives the load, store, command
and APB ports of one subsystem from a program or a workload. It holds its own
requests back in 10 % of the cycles (``+stall_core``), retries an aborted
transaction, and takes the fallback lock after four aborts (``+retries``,
Section 5). At the assertion of a reset it drops every valid, its requests in
flight and its program.

A top-level run stops with an error after 20,000 cycles without progress.
The stimulus of the random tests follows ``+seed``, and the delays of the
network and the core models follow the simulator's seed.

3. Test Plan
============

3.1 Unit tests
--------------

The unit testbenches are listed below. Each line of a ``tests.list`` is one
test, and every test runs under both simulators. There are 88 unit tests.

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
                    ``sb_forward_bytes``,            requests with the flag and epoch of their store,
                    ``sb_abort_mix``,                ownership requests sent in age order while their
                    ``sb_miss_wake``,                channel is ready in 10 % or 5 % of the cycles,
                    ``sb_own_backlog``,              the latter with aborts
                    ``sb_own_abort``
``tb_l1_pipe``      ``l1_pipe_basic``,               hits, misses, forwarding, drains, clean-copy push,
                    ``l1_pipe_random``,              probes against loads, drains and fills, capacity,
                    ``l1_pipe_random_tx``,           gang operations, a drain squashed by an abort,
                    ``l1_pipe_probe_random``,        stalls, reset in traffic, and a load
                    ``l1_pipe_stall``,               throughput of at least 1.9 per cycle on a
                    ``l1_pipe_reset``,               resident hit stream (``l1_pipe_throughput``)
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
                    ``l2_random_pressure``,          traffic on one set, the Design Review cases
                    ``l2_directed``                  DR-1 to DR-10 at unit level, one SNP per cycle,
                                                     a conflicting forward behind a look the L1
                                                     refuses, an L1 look answered 256 epochs late
``tb_l2_mshr``      ``l2m_mixed``, ``l2m_sparse``,   request and writeback entries, REQ fields, Nacks,
                    ``l2m_contended``,               stale Puts, DAT stalls, random initial state,
                    ``l2m_nack_heavy``,              the pending flag and the fill status of the
                    ``l2m_random_init``              ended epoch in every cycle
``tb_l2_sys``       ``l2s_random``,                  the whole L2 side against the home node model:
                    ``l2s_random_tx``,               data of every fill, answer and writeback, one
                    ``l2s_reset``,                   request per line, CompAck after the update
                    ``l2s_pressure``,                stage, Nack hand-off, missed or spurious
                    ``l2s_beat_gaps``,               conflict decisions, stale hints, full request
                    ``l2s_directed``,                and writeback entries, victim order, and the
                    ``l2s_pinned``                   L2 races of Section 3 of the Design Review.
                                                     ``l2s_pinned`` holds a fill in the hand-off
                                                     register with a fill of another set queued
                                                     behind it and checks that a request of the
                                                     queued fill's set pins no way
``tb_fifo``         ``fifo_random``                  the FIFO of ``rtl/lib``
``tb_arb``          ``arb_random``                   the arbiters
``tb_lfsr``         ``lfsr_period``                  the period of the LFSR
``tb_rst_sync``     ``rst_sync_timing``              the timing of the reset synchronizer
``tb_ram``          ``ram_views``                    the RAM wrappers with their macro views, which
                                                     the testbench size does not elaborate
``tb_l2_signature`` ``l2_signature_random``,         the read-set signature filter against a filter
                    ``l2_signature_random_seed2``,   model with its own hash: every inserted line
                    ``l2_signature_random_init``     hits, other lines hit exactly when the model's
                                                     filter does, inserts are seen from the next
                                                     cycle, a clear wins over an insert, reset in
                                                     traffic and from a random state, and false
                                                     positives built from the null space of the masks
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
ownership request of a transaction reaches neither the L1 nor the CRU. A
tracked line and a plain line are snooped in consecutive cycles. With the L1
fill held, spaced L2 hits fill the four-entry fill queue and the four-entry
request buffer and no more. A fill into a full set of clean lines must not
take a line used since the recent-use bits were last cleared, and a line given
back by the L1 while another line's fill waits must not be probed at eviction.
Two sharers Nack one transactional GetX, first at different levels and then
at one level, so the home ranks the Nackers once by level and once by core ID.

3.2 Top-level tests
-------------------

The top-level tests run ``tb_top`` with the plusarg ``+test=<name>`` and a
fixed ``+seed``. The 77 lines of ``dv/top/tests.list`` are the 59 listed below
and 18 lines that repeat a random or workload test at a fixed seed. The five
tests from ``contention`` to ``snoop_latency`` measure the targets of Section
12 of the Interface Specification.

============================= ========================================================================
Test                          Checks
============================= ========================================================================
``smoke``                     non-transactional loads and stores end to end on one core
``random_seed1``              random plain traffic on 16 cores, with short transactions on word 7 of
                              the shared lines, which plain traffic leaves alone, and their
                              serializability
``random_seed2``              ``random_seed1`` at seed 2
``random_seed3``              ``random_seed1`` at seed 3
``randinit``                  the random test from a random initial state of every flop
``reset_seed1``               reset in mid-traffic after the configuration registers are written, with
                              both load ports, the store port and an APB read waiting from the first
                              cycle after it, then the registers and the serializability of the
                              transactions that follow
``reset_seed2``               ``reset_seed1`` at seed 2
``reset_one_sharer``          subsystem 5 holds four lines in S beside cores 1 to 3 and four in E, and
                              is reset alone while the home holds an Inv or a FwdGetS of each line for
                              it with requests queued behind, then again at a random point of an
                              unheld burst. Checks that every waiting request completes, the data of
                              every store on every core, and the first access of the reset core
                              (Section 11 of the Interface Specification).
``reset_one_owner``           subsystem 5 holds four lines in M and is reset while a forward of each
                              waits on it, with loads, stores and a transaction of other cores queued
                              behind, its own GetS queued behind another core and its own GetX in
                              service. Checks that all of them complete, the lost-order rule on the M
                              lines, that its buffered store is gone, and the data of every store made
                              after the reset.
``reset_one_random``          a short random test on 16 cores in which subsystem 5 is reset alone two
                              or three times, then serializability, the final memory and the counters
``registers``                 register map, reset values, errors and a clearing write
``restart_window``            commands and transactional accesses between abort and restart
``unused_op``                 command op value 3 inside and outside a transaction
``store_forwarding``          own stores seen by the next load on every core, each value taken from a
                              single load: a store behind a miss, two masked stores merged, a store
                              waiting for its Upgrade, a transaction's own stores, and the plain data
                              of a dirty line kept across the abort of a transaction that wrote it
``store_forwarding_sim2``     ``store_forwarding`` with ``+seed=2`` and the simulator's seed 2
``bank_transfer``             bank transfer workload, conserved total, serializability
``hot_counter``               hot counter workload, final count
``hot_counter_rw``            hot counter workload under the requester-wins policy (``+policy=0``)
``zipf_mix``                  Zipf-skewed key mix, serializability
``random_stall_reads_seed1``  ``random_seed1`` with ``+stall_reads``, under which every core reads
                              ``STALL_CYCLES`` and ``FUTILE_STALL_CYCLES`` after each attempt of a
                              transaction, described below
``random_stall_reads_seed2``  the same at seed 2
``bank_transfer_stall_reads`` ``bank_transfer`` at seed 1 with ``+stall_reads``
``hot_counter_stall_reads``   ``hot_counter`` at seed 1 with ``+stall_reads``
``zipf_mix_stall_reads``      ``zipf_mix`` at seed 1 with ``+stall_reads``
``contention``                hot counter on 16 cores, a commit in every 4,000-cycle window
``throughput``                load throughput target on a resident hit stream, half transactional,
                              counting only loads answered ``LdOk`` and with the COMMIT answered OK
``commit_latency``            commit response latency for write sets from 0 lines to the whole L1
``abort_latency``             restart latency after explicit aborts with a read and write set and no
                              fill outstanding
``snoop_latency``             first RSP flit of a conflicting forward answered with a Nack within 8
                              cycles in mixed streams
``level_saturate``            case 4 at the top of the range with ``INIT_LEVEL`` at 63, where a
                              receiver at 63 Nacks a requester at 63 and stays at 63, and a receiver
                              at 62 with ``INIT_LEVEL`` 62 rises to 63. Checks the level of every Nack
                              and request on the ports, ``STATUS`` of six cores inside their
                              transactions, ``NACKS_RECEIVED`` and ``RETRIES`` exactly, and every
                              commit.
``level_underflow``           both underflow rows of the requester rules, a requester with
                              ``INIT_LEVEL`` 0 Nacked at 32 and one with 32 Nacked at level 0. Checks
                              the Nack levels, one request without a level and no retry, the restart
                              cause, ``LAST_ABORT``, ``ABORTS_5`` and a commit after the abort.
``ownership_nack``            a transactional store whose ownership request is Nacked at level 0,
                              which the requester rules would turn into an abort, and a younger store
                              to a line no other core holds. The home holds every DAT flit to the core
                              until the Nacker has committed, so the stores may drain in either order.
                              Checks that the core does not abort, that the drain of the line asks
                              once, within ``BACKOFF_MIN`` (200) of the Nack and so before any retry,
                              and is granted, that no other request of the line follows, the commit,
                              and ``NACKS_RECEIVED`` at 0.
``random_levels``             a short random test on eight lines, half of its operations transactions,
                              with ``INIT_LEVEL`` at 1 on every core (``+init_level=1``)
``put_fwdgets_m``             core 2 writes 16 lines of one L2 set and a 17th load evicts one with a
                              PutM, which the home holds. A FwdGetS from core 6 and then an Inv from
                              core 11 must be answered before the PutAck, with AckData M of the
                              evicted line and with Ack. Then a single Put carrying the line, its
                              PutAck, the line loaded on two cores, and the final memory.
``put_fwdgetx_m``             the same with a FwdGetX from a store of core 6 in place of both
``put_fwdgets_e``             ``put_fwdgets_m`` with 16 loaded lines, a PutE and AckData E
``put_fwdgetx_e``             ``put_fwdgetx_m`` with 16 loaded lines, a PutE and AckData E
``put_offer_gets_m``          ``put_fwdgets_m`` with REQ of core 2 held, so the PutM has not left the
                              port when the forward arrives
``put_offer_getx_e``          ``put_fwdgetx_e`` with REQ of core 2 held in the same way
``put_several``               core 2 writes 16 lines of one L2 set, begins a transaction on three of
                              its lines in other sets and loads three more lines of the set, whose
                              fills the home holds on DAT until all three GetS have left. The three
                              Puts are held as in ``put_fwdgets_m``. A FwdGetS from core 6 and then an
                              Inv from core 11, a FwdGetX from core 7 and a FwdGetS from core 8 must
                              each be answered from the buffered line before its PutAck, and the
                              transaction must commit while the Puts wait. Then a single Put of each
                              line, its PutAck, the lines loaded on two cores, and the final memory.
``backoff_narrow``            the requesters' reads of the write set of core 0 Nacked until its
                              commit, with ``BACKOFF_MIN`` 48, ``BACKOFF_MAX`` 52 and REQ always
                              ready, and every GetS retry timed against both bounds
``backoff_reversed``          the same with ``BACKOFF_MIN`` 40 and ``BACKOFF_MAX`` 12, taken as 40
``backoff_wide``              the same with ``BACKOFF_MIN`` 3 and ``BACKOFF_MAX`` 400, and at least
                              one quiet retry later than the 96 cycles that the reset bounds allow
``backoff_random``            one round of those Nacks, then short random traffic, with the bounds of
                              ``+backoff_min=16`` and ``+backoff_max=160``
``apb_edges``                 reads and writes at offsets 1 to 3 of every register and at 20 unmapped
                              or aliased addresses on 4 cores with counters away from zero, each
                              answered in its first access cycle with an error and zero data, then
                              every register and counter read back unchanged
``layout_smoke``              ``smoke`` at the layout size (``tb_top_layout.f``)
``layout_random``             ``random`` at the layout size
``full_smoke``                ``smoke`` at the full size (``tb_top_full.f``), under the simulator only
``full_random``               ``random`` at the full size, under the simulator only, on a pool that
                              puts lines of every L2 set of one L1 set beside the victims of one L2
                              set (Section 3.2.1)
``capacity_l1``               one core commits transactional stores to eight lines of one L1 set, then
                              stores to those and a ninth line of the set and must abort with
                              ``CauseL1Capacity``. Checks the COMMIT answered ABORTED, one restart of
                              that cause, ``LAST_ABORT`` inside the restart window and after it,
                              ``ABORTS_3`` and ``COMMITS``, and plain loads of two cores that see none
                              of the aborted stores. ``ABORTS_3``, read back to back, bounds the abort
                              point, and the restart must follow within 24 cycles of the later of that
                              bound and the last DAT flit. A third transaction commits again.
``capacity_l2``               the same for ``CauseL2Capacity`` and ``ABORTS_4``, with transactional
                              loads of sixteen lines of one L2 set that commit, then those loads and a
                              transactional store to a seventeenth line of the set. Its third
                              transaction has no access.
``capacity_l2_sure``          transactional loads of twelve lines of one L2 set, each answered
                              ``LdOk``, then stores to four more lines and a seventeenth, so the
                              conflict model must predict the ``CauseL2Capacity`` abort. Checks that
                              prediction and the rest as ``capacity_l2``, then a commit of the sixteen
                              lines after the restart and the final memory.
``capacity_l1_busy``          ``capacity_l1`` on core 0 while cores 3 to 5 run plain loads and stores
                              of 16 pool lines, with the prediction of the conflict model, at least
                              one REQ or DAT flit of those cores between the aborted BEGIN and its
                              restart, a commit after the restart of eight lines of the set (one of
                              them the ninth) and two reads of another set, and the final memory
``status_fields``             ``STATUS`` of core 2, at the initial level after it Nacks a FwdGetS, and
                              of core 3, one level below and stalled by those Nacks, before and after
                              the commits of both
``case_levels``               cases 1 (Nack), 2, 3, 3b and 6 (both outcomes) of Section 8.3 of the
                              Interface Specification in one chain of levels on five cores
``case_ties``                 case 1 with the receiver aborting, and case 4 both ways by core ID, also
                              with a stalled receiver that Nacks without rising
``case_low_ties``             case 5 both ways at level 31, with the requester's ``CauseNackOrder``
                              abort and the receiver's abort
``policy_rules``              ``INIT_LEVEL`` and ``CTRL.policy`` written inside a transaction taking
                              effect at the next BEGIN, and a requester-wins core Nacked by a
                              chain-level core (no level, stall, ``NACKS_RECEIVED``, retry after
                              ``BACKOFF_MIN``)
``counter_clear``             a clearing write to ``STALL_CYCLES`` inside a stall, read there as r -
                              w, and writes of any value clearing counters that are not zero
============================= ========================================================================

The 18 fixed-seed lines each keep a test and seed of a sweep (Section 3.2.2)
with the simulator's seed of the same number (``sim_seed=N``). They are
``random_seed12``, ``random_seed2_sim2``, ``random_seed4_sim4``,
``random_seed6_sim6``, ``randinit_seed12``, ``randinit_seed2_sim2``,
``randinit_seed4_sim4``, ``randinit_seed6_sim6``, ``bank_transfer_seed2``,
``bank_transfer_seed3``, ``bank_transfer_seed5``, ``bank_transfer_seed6``,
``bank_transfer_seed12``, ``bank_transfer_seed13``, ``zipf_mix_seed2``,
``zipf_mix_seed3``, ``zipf_mix_seed17`` and ``layout_random_seed13``.

With ``+stall_reads`` the core model reads ``STALL_CYCLES`` and
``FUTILE_STALL_CYCLES`` over APB after every attempt of a transaction, whether
it commits or aborts, including the attempts that take the fallback lock. Each
value must lie in the range that the conflict model predicts (Section 2.3).
For a miss Nacked in cycle n and granted in cycle d, its low end counts cycles
n+8 to d when the Nack certainly applies, and its high end counts cycles n+1
to d+32. A stall ends at the latest with its transaction (Sections 8.2 and
10.3 of the Interface Specification). A read taken while the core has no
transaction and no stall open becomes the exact base of the next read, so each
read holds the stalls of one attempt. Every run prints for each core the
number of reads, those in which the model allows a stall, and the least margin
to the upper end of the range.

Every top-level test makes the checks listed below, in every subsystem.

======================== =====================================================================
Check                    Rule
======================== =====================================================================
Reference model          every response, fabric message and register value of Section 2.1
Serializability          every committed transaction and every plain load, Section 2.2
Conflicts                every SNP answer, abort, level and counter range, Section 2.3
Latency limits           every restart, and every conflicting forward whose line the ports
                         show in the L1, against the limits of Sections 4.5 and 12 of the
                         Interface Specification
Home node                every error of Section 7.4 of the Interface Specification
Handshakes               once a valid is high without its ready, the valid and its payload
                         stay unchanged until the transfer (Section 3.2 of the Interface
                         Specification). This is checked on the block's REQ, RSP and restart
                         outputs and on the SNP, DAT, load, store, command and APB requests
                         that the testbench drives. The load and command responses have no
                         ready and are not checked.
APB                      after cycle ``L2Sets + 16`` every access phase finds ``apb_pready_o``
                         high, every transfer is answered in its first access cycle, and an
                         address outside the map gives an error and zero data
Retry timing             each Nacked GetS is retried at least ``BACKOFF_MIN`` cycles after its
                         Nack was accepted on DAT, and at most the effective ``BACKOFF_MAX``
                         plus 32 cycles after it when REQ was ready and the core had no other
                         transfer at any port in between
Counters                 every counter of every subsystem, read over APB at the end against
                         the models
Final memory             every written word in the random tests and the workloads, Section 2.2
======================== =====================================================================

The retry bounds are taken from the APB writes seen at the port, over the 8
cycles in which the Nack can be applied. A retry with a restart raised since
its request was sent is not timed, because the abort may have cancelled it.
Nacked GetX and Upgrade requests are not timed, because the ports cannot tell
an ownership request, which is not retried, from a drain miss. Every run
prints the cycles it saw held on each channel and the counts of timed
retries.

Every top-level test drives random backpressure on REQ and RSP and random
delays on SNP and DAT. The meeting cases of Section 9 of the Interface
Specification and the corner cases of Section 3.4 are run in ``tb_directed``,
and a forward that meets a waiting Put is also run by the ``put_`` tests.

In the four capacity tests and ``status_fields`` every ``STATUS`` read is
checked field by field. With no transaction active it must be zero.
Otherwise the active bit and the depth must match the command responses, and
the level and the stalled bit must be among those the conflict model allows,
or the whole register zero where the model allows an abort not yet shown.
``capacity_l1`` also reads it at depth 2, and the capacity tests read it in
the restart window.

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
comes in the cycle of the abort point, which Section 10.3 of the Interface
Specification does not place before it, so ``NACKS_RECEIVED`` of that
requester may read 1 or 2. No test reaches counter saturation at
``0xFFFFFFFF``.

The ``reset_one_`` tests hold ``rst_ni`` of subsystem 5 low for 4 to 24
cycles while the other subsystems run, asserting and releasing it at a falling
clock edge. At the assertion the network discards every flit in flight to and
from the core, and its core model drops its requests in flight and its
program. The home carries out the clean-up of Section 11 of the Interface
Specification. The core leaves every sharer set and owner field, its queued
requests are dropped, and a transaction that waits on its answer goes on as
if it had answered Ack, so a GetS whose owner was reset is served E from
memory. A request of the core itself that is in service ends without an
answer, once the other cores have answered its SNP messages. A period of the
coherence order that the core held closes with the memory data. Its conflict
model, register model and counters start again from their reset values. No
ready or valid of the core may be high in its reset and in cycles 0 to 16
after the release. In ``reset_one_sharer`` and ``reset_one_owner`` its two
loads and a store wait from cycle 0 and must be accepted by cycle 32, with DAT
ready by then. The home holds the SNP messages of the core on request, which
keeps a forward or an Inv waiting on the core at the assertion. The reset is
applied only while no command of the core is in flight, because a commit point
whose response the reset drops would not be seen by the models. In
``reset_one_random`` the reset core stores only to words 0 to 6 of pool lines
0 to 7 and to its own lines, and its transactions are plain BEGIN and COMMIT
without the fallback lock, so the transactions of the other cores on word 7
keep their values across its resets.

In the first four ``put_`` tests the home holds the Put, and every later REQ
message of core 2, until the forwards have been answered, as a home may delay
REQ acceptance. The ``put_offer_`` tests instead hold REQ ready low at the
port from the departure of the 17th line's GetS. The answer data, the final
memory and the loads of the line come from the memory at reset and the logged
stores of every core. Each test fails if its case is not reached, which
includes a victim outside the set, a Put of the wrong kind, and a Put that
left the port too early or never reached the home.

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
is not checked there. The full-size lines run under the simulator only
(``only=simulator``), and no Verilator model of ``tb_top_full.f`` is built.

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

3.2.2 Seed sweep
~~~~~~~~~~~~~~~~

Seed sweeps run outside ``make test`` with ``dv/top/sweep_seeds.py``, and no
make target runs them. The script gives each seed both as ``+seed``, the
stimulus of the random tests, and as the simulator's seed, which sets the
delays of the network and the core models. It runs seed by seed, every test
and simulator of a seed before the next seed, with Verilator models built
without coverage and a wall-clock limit of 1,800 s per run. The group
``default`` holds the ten random and workload tests ``random_seed1``,
``reset_seed1``, ``randinit``, ``bank_transfer``, ``hot_counter``,
``zipf_mix``, ``contention``, ``throughput``, ``hot_counter_rw`` and
``layout_random``. The group ``random`` adds to them ``random_levels`` and
``backoff_random``, the two other tests whose stimulus draws from
``+seed``, and is the release sweep. The group ``newer`` holds the 29 directed and measuring
top-level tests whose delays follow the simulator's seed. A failing test and
seed is kept as a line of ``dv/top/tests.list`` with both ``+seed=N`` and
``sim_seed=N``.

The sweeps are listed below. An older RTL is one that precedes the RTL of the
release, and each sweep used the testbench of its own revision.

=========== ============== ========== =============== ===============================================
Test group  Seeds          Simulators Revision        Result
=========== ============== ========== =============== ===============================================
``default`` 1 to 20        both       an older RTL    399 of 400 passed. ``zipf_mix`` at seed 17
                                                      failed under Verilator on a fault of the
                                                      conflict model, which is fixed and kept as
                                                      ``zipf_mix_seed17``. Three ``hot_counter_rw``
                                                      runs under Verilator passed only with a
                                                      wall-clock limit of 7,200 s.
``newer``   2 to 20        simulator  an older RTL    570 of 570 passed (the 29 tests of the group
                                                      and ``snoop_latency``)
``default`` 1 and 2, and 3 simulator  an older RTL    22 of 22 passed
            for two tests
``default`` 3 and 4        simulator  an older RTL    20 of 20 passed
``random``  1 to 20        both       7f095cf         480 of 480 passed, 240 under each simulator
full size   1 to 20        simulator  7f095cf         20 of 20 runs of ``full_random`` passed
=========== ============== ========== =============== ===============================================

The release sweep ran ``dv/top/sweep_seeds.py --tests random`` and, for the
full size, ``--tests full_random --sim simulator``, from a copy of the release
revision, with the Verilator models built without coverage and one simulator
thread for each run. No run reached its wall-clock limit. ``full_random``
runs under the simulator only, as its ``tests.list`` line does.
``registers`` and ``unused_op`` are not swept, because their core models send
APB and command transfers without a random draw, and ``snoop_latency`` is not
in the ``newer`` group, because it turns every stall and delay off and retries
no transaction. ``capacity_l2_sure``, ``capacity_l1_busy``, ``put_several``,
the ``reset_one_`` tests and ``full_smoke`` are in no group and have not been
swept. The tests of the ``newer`` group have not been swept on the release
RTL, and none of them has run under Verilator at another seed.

3.3 Directed tests
------------------

The directed testbench ``tb_directed`` drives one subsystem through a scripted
fabric agent and core and APB drivers, so a race can be set up cycle by cycle.
Each Design Review case has a scenario there, named after its row (for
instance ``dr1_committed_increment`` for DR-1). Most scenarios sweep the
offset between the two racing events over several cycles. The 212 tests of
``dv/directed/tests.list`` are listed below.

============================================ ======================================================
Test                                         Case or stimulus
============================================ ======================================================
``dr1_committed_increment``                  DR-1
``dr2_capacity_abort_forward``               DR-2
``dr2_capacity_abort_forward_backpressure``  the same with REQ and RSP held in 30 % of the cycles
``dr3_push_vs_fwdgets``                      DR-3
``dr4_commit_vs_snoop``                      DR-4
``dr4_commit_vs_snoop_backpressure``         the same with REQ and RSP held in 30 % of the cycles
``dr5_rset_victim_abort``                    DR-5
``dr6_upgrade_grant``                        DR-6, the Upgrade answered by Grant
``dr6_upgrade_data``                         DR-6, the Upgrade answered by Data
``dr6_upgrade_data_backpressure``            the same with REQ and RSP held in 30 % of the cycles
``dr6_upgrade_nack``                         SR-2
``dr7_txload_vs_inv``                        DR-7, a load in the pipeline
``dr7_l2_fill_vs_inv``                       DR-7, an L2 fill in flight
``dr8_outstanding_peak``                     DR-8, loads and stores started together
``dr8_outstanding_loads_first``              DR-8, loads first
``dr10_conflict_latency``                    DR-10
``sr1_drain_vs_fwdgetx``                     SR-1
``sr1_drain_vs_fwdgetx_backpressure``        the same with REQ and RSP held in 30 % of the cycles
``sr3_snoop_waits_fill``                     SR-3
``sr3_snoop_waits_fill_backpressure``        the same with REQ and RSP held in 30 % of the cycles
``sr4_nested_begin_abort``                   SR-4
``sr5_conflict_data_latency``                SR-5
``sr5_conflict_l1_data_latency``             SR-5 with the answer from the L1, behind eight
                                             forwards of lines held M
``sr5_two_conflict_nack``                    SR-5 with two conflicting forwards back to back after
                                             forwards of E or M lines and Invs, both Nacked, both
                                             answers waiting for RSP in one cycle at least once
``sr5_two_conflict_abort``                   the same with the second answered from the L2 copy
                                             after the abort
``corner_nack_underflow``                    corner case, Section 3.4
``corner_stale_level``                       corner case, Section 3.4
``corner_equal_level``                       corner case, Section 3.4
``corner_abort_retry_fill``                  corner case, Section 3.4
``corner_l2_evict_rset``                     corner case, Section 3.4
``reset_mid_traffic``                        reset in traffic
``reset_first_access``                       first access after the sweep
``reset_every_channel``                      reset with every core and fabric channel valid in the
                                             cycle before
``reset_inputs_held``                        reset with a transfer offered on every input from the
                                             assertion on, described below
``reset_inputs_held_randinit``               the same from a random initial state, with REQ and RSP
                                             held in 30 % of the cycles
``l2_snoop_meets_pute``                      WR-1 with PutE
``l2_snoop_meets_putm``                      WR-1 with PutM
``l2_snoop_meets_putm_backpressure``         the same with REQ and RSP held in 30 % of the cycles
``l2_stale_request_epoch_wrap``              WR-2
``l1_own_after_abort``                       WR-4, an ownership request that reaches the L2 after
                                             its transaction aborted, at three gaps between the
                                             store and the ABORT, answered before the restart
                                             when the restart waits for it
``l2_grant_after_abort``                     WR-8
``l1_drain_after_grant``                     WR-14, a reader's FwdGetS 0 to 6 cycles after the
                                             CompAck of each request of a missed drain
``l1_drain_behind_loads``                    a plain store whose line a reader's FwdGetS took, with
                                             every L1 miss entry taken by load misses, whose
                                             Upgrade must leave within 48 cycles of the answer to
                                             the FwdGetS while the loads go on
``abort_conflict_tx``                        restart latency of a lost conflict, Section 3.5
``abort_fallback_lock``                      restart latency of a non-transactional conflict,
                                             Section 3.5
``abort_l1_capacity``                        restart latency of an L1 capacity abort, Section 3.5
``abort_l2_capacity``                        restart latency of an L2 capacity abort, Section 3.5
``abort_nack_underflow``                     restart latency of an underflow abort, Section 3.5
``abort_nack_order``                         restart latency of a Nack-order abort, Section 3.5
``abort_nesting``                            restart latency of a nesting abort, Section 3.5
``abort_explicit``                           restart latency of an explicit abort, Section 3.5
``abort_conflict_tx_late_fill``              ``abort_conflict_tx`` with the fills 12 cycles after
                                             the SNP (``+fill_delay=12``)
``abort_l1_capacity_fill_in_flight``         ``abort_l1_capacity`` with the fills 6 cycles after
                                             the trigger
``abort_l2_capacity_fill_in_flight``         ``abort_l2_capacity`` with the fills 2 cycles after
                                             the trigger
``abort_many_fills``                         restart after an ABORT with eight fills answered back
                                             to back, faster than the L1 installs them
``abort_many_fills_victims``                 the same with a dirty L1 victim for every fill
``abort_hits_behind_fills``                  restart after an ABORT with five L2 hits of the
                                             transaction waiting behind a full L2 fill queue whose
                                             fills each evict an M line from the L1
``abort_misses_behind_fills``                the same with L2 misses, which must not reach REQ
                                             after the abort
``snoop_random_seed1``                       random SNP stream at seed 1, Section 3.6, also SR-5
``snoop_random_seed2``                       random SNP stream at seed 2, Section 3.6, also SR-5
``snoop_random_seed3``                       random SNP stream at seed 3, Section 3.6, also SR-5
``snoop_random_seed4``                       random SNP stream at seed 4, Section 3.6, also SR-5
``snoop_random_seed5``                       random SNP stream at seed 5, Section 3.6, also SR-5
``snoop_random_seed6``                       random SNP stream at seed 6, Section 3.6, also SR-5
``snoop_random_seed7``                       random SNP stream at seed 7, Section 3.6, also SR-5
``snoop_random_seed8``                       random SNP stream at seed 8, Section 3.6, also SR-5
``snp_hold_eviction_slot``                   SNP offered while an L2 eviction probe is in the snoop
                                             handler and three forward answers wait for RSP, held
                                             at most in the cycle the probe enters
``snoop_update_behind_stream``               an Inv whose L2 update waits while Nacked Invs of its
                                             L2 set arrive one every two cycles, whose update pass
                                             must follow within 32 cycles, and a load of its line
                                             that must be answered within 140 cycles while the
                                             stream goes on
``fwd_hold_latency_chain``                   one SNP per cycle of conflicting forwards of held
                                             read-set and write-set lines under the chain-level
                                             policy, with victim snoops and reload misses that
                                             raise the snoop-lookup hold of the L2 arbiter and
                                             the forced update pass, checking that each hold was
                                             raised with forwards in flight, that every answer
                                             is a Nack at level 32, and that every conflicting
                                             forward is answered within 8 cycles
``fwd_hold_latency_wins``                    80 transactions under the requester-wins policy,
                                             each with a burst of conflicting forwards at a
                                             swept offset behind a load miss or an Inv that
                                             takes an update pass, checking the holds, the
                                             abort answers and restart cause, and that the
                                             first forward is answered within 8 cycles
``fill_upgrade_fwdgetx``                     FwdGetX of a read-set line after the Grant of its
                                             Upgrade, Section 3.7
``fill_upgrade_fwdgetx_wins``                the same under the requester-wins policy
``fill_upgrade_inv``                         Inv of a read-set line after the Grant of its Upgrade,
                                             Section 3.7
``fill_upgrade_inv_wins``                    the same under the requester-wins policy
``fill_drain_fwdgets``                       FwdGetS of a line after the Grant of its transactional
                                             drain miss, Section 3.7
``fill_drain_fwdgets_wins``                  the same under the requester-wins policy
``fill_abort_no_leak``                       the aborting FwdGetS of the same, then the line
                                             without the store and without permission
``fill_abort_no_leak_wins``                  the same under the requester-wins policy
``fill_four_locks``                          a conflicting forward behind three forwards and four
                                             Invs, Section 3.7
``fill_four_locks_wins``                     the same under the requester-wins policy
``fr1_plain_store_kept``                     FR-1, Section 3.7
``fr1_plain_store_kept_wins``                the same under the requester-wins policy
``fr2_tx_load_inv``                          FR-2, Section 3.7
``fr2_tx_load_inv_wins``                     the same under the requester-wins policy
``fr3_fwdgets_victim``                       FR-3, Section 3.7
``fr3_fwdgets_victim_wins``                  the same under the requester-wins policy
``fr4_l2_evict_capacity``                    FR-4, Section 3.7
``fr4_l2_evict_capacity_wins``               the same under the requester-wins policy
``fr5_forward_fill_beats``                   FR-5, Section 3.7
``fr5_forward_fill_beats_wins``              the same under the requester-wins policy
``fill_drain_rounds_plain``                  a plain drain miss answered from the L2 copy and taken
                                             by a snoop, Section 3.7
``fill_drain_rounds_plain_wins``             the same under the requester-wins policy
``fill_drain_rounds_tx``                     the same with a transactional drain miss
``fill_drain_rounds_tx_wins``                the same under the requester-wins policy
``xstart``                                   handshake outputs known from the first reset, Section
                                             3.8
``live_push_nack_stream``                    a transactional store that must push its line while
                                             Nacked FwdGetX of the line keep arriving, and the push
                                             marked clean
``live_compack_waits_putack``                a fill of a line with free L2 ways while the PutAcks
                                             of all writeback entries are held
``progress_fill_behind_drains``              a Nacked transactional load retried while plain stores
                                             that hit an M line arrive one per cycle, whose stall
                                             must end within 32 cycles of its last DAT flit
                                             (Section 10.3 of the Interface Specification)
``progress_port1_behind_port0``              load misses of port 1 while port 0 keeps missing, each
                                             sent on REQ behind at most 16 misses of port 0
``txr_restart_upgrade_data``                 restart after an abort by a plain Inv while the
                                             Upgrade of a transactional store waits 300 cycles at
                                             the home and is then answered with Data, raised after
                                             its last DAT flit and within 24 cycles of it
``txr_restart_upgrade_nack``                 the same with the Upgrade answered by a Nack
``txr_restart_getx_data``                    the same with the GetX of a transactional store to a
                                             line not held, answered after 400 cycles with Data,
                                             and the Inv of another read-set line
``txr_restart_getx_nack``                    the same with the GetX answered by a Nack
``txr_restart_load_data``                    the same with a transactional load miss in place of
                                             the store
``txr_restart_load_nack``                    the same with the load miss answered by a Nack
``txr_level_after_commit``                   level 32 from a case 1 Nack, then a plain GetS first
                                             offered 3 cycles before to 5 cycles after the commit
                                             point, whose level must be zero after that point
``txr_level_after_abort``                    the same around an ABORT, with the abort point
                                             bounded by reads of ``ABORTS_8`` on both cycle phases
``txr_level_after_nesting``                  the same around a BEGIN at depth 15
``txr_level_on_change``                      plain GetS first offered around a case 1 decision and
                                             around a relayed Nack, which must carry the new level
                                             once the change is bound to have been applied
``txr_dropped_abort``                        a transactional store accepted 0 to 5 cycles after an
                                             ABORT, each counted once in ``DROPPED_STORES``, and a
                                             store of the next transaction not counted
``txr_dropped_nesting``                      the same with a BEGIN at depth 15
``own_late_restart``                         a transactional store to a line not held while a
                                             stream of Invs keeps the L2 busy, and an abort by a
                                             plain Inv of a read-set line 0 to 23 cycles later,
                                             so the ownership request is still in the block at
                                             the abort. The home answers the GetX 300 cycles
                                             later, and the restart must follow its last DAT
                                             flit within 24 cycles
``snoop_stream_victim_dirty``                a plain load of a ninth line of an L1 set whose eight
                                             lines were loaded and written, while the home offers
                                             an Inv of a line not held in every cycle. The GetS
                                             must leave within 65 cycles, and the CompAck and the
                                             load answer within 115, with the stream still going
``snoop_stream_victim_stored``               the same with the eight lines written by store misses
``snoop_stream_victim_clean``                the same with the eight lines loaded and left clean
``snoop_stream_push``                        a transactional store to a line held M with W clear,
                                             then COMMIT, under the same stream. The COMMIT must be
                                             answered within 65 cycles
``snoop_stream_ownership``                   a transactional store to a line not held, then COMMIT,
                                             under the same stream. The GetX must leave within 65
                                             cycles and the COMMIT be answered within 115
``snoop_stream_*_gap``                       the four cases above with an Inv in nine cycles of ten
``snoop_stream_conflict_latency_seed1`` to   eight rounds of 20 plain forwards of M lines with one
``snoop_stream_conflict_latency_seed8``      plain FwdGetX of a read-set line among them, back to
                                             back, while loads of new lines keep 6 to 15 L1 fills
                                             in flight and one fill of the L2 set of the forward
                                             ahead arrives with it. The first AckData flit of the
                                             aborting answer must leave within 8 cycles
``stall_end_fills_ahead_0`` to               a transactional load miss Nacked once under the
``stall_end_fills_ahead_8``                  requester-wins policy, whose retry is answered
                                             behind 0 to 8 plain fills into full L1 sets. The
                                             stall must keep to the window of Section 10.3 of
                                             the Interface Specification, as described below
``stall_end_fills_ahead_backpressure``       the same with 8 fills and REQ and RSP held in 40 %
                                             of the cycles
``stall_end_backpressure_seed2``             the same with 3 fills and REQ and RSP held in 50 %
                                             of the cycles, at seed 2
``stall_end_backpressure_seed3``             the same with 6 fills, REQ held in 30 % and RSP in
                                             60 % of the cycles, at seed 3
``stall_end_chain_0``                        ``stall_end_fills_ahead_0`` under the chain-level
                                             policy, whose retry must carry level 31
``stall_end_chain_4``                        the same with 4 fills
``stall_end_chain_8``                        the same with 8 fills
``stall_end_renack_0``                       ``stall_end_fills_ahead_0`` with the miss Nacked
                                             three times, the stall timed from the first Nack
``stall_end_renack_4``                       the same with 4 fills
``stall_end_renack_chain_4``                 the same under the chain-level policy
``stall_end_two_misses_0``                   ``stall_end_fills_ahead_0`` with a second
                                             transactional load miss, Nacked once and answered
                                             while the first retry is held
``stall_end_two_misses_4``                   the same with 4 fills
``stall_end_two_backpressure_seed4``         the same with 5 fills and REQ and RSP held in 40 %
                                             of the cycles, at seed 4
``stall_end_drain_0``                        the GetX of a transactional store's drain miss,
                                             Nacked once and answered with Data M, then the
                                             COMMIT and a load of the stored word
``stall_end_drain_4``                        the same with 4 fills
``stall_end_drain_chain_4``                  the same under the chain-level policy
``stall_end_upgrade_0``                      ``stall_end_drain_0`` with the Upgrade of a line
                                             held S, answered with Grant
``stall_end_upgrade_4``                      the same with 4 fills
``stall_end_upgrade_chain_4``                the same under the chain-level policy
``stall_end_futile_during_0``                ``stall_end_fills_ahead_0`` with an ABORT while the
                                             retry is held, after which ``FUTILE_STALL_CYCLES``
                                             must equal ``STALL_CYCLES``
``stall_end_futile_during_4``                the same with 4 fills
``stall_end_futile_after_0``                 ``stall_end_futile_during_0`` with the ABORT once
                                             the stall has ended
``stall_end_futile_after_4``                 the same with 4 fills
``stall_end_fill_gap_4``                     ``stall_end_fills_ahead_4`` with 40 idle cycles on
                                             DAT between the fills and the retry's Data
``stall_end_beat_gap_0``                     ``stall_end_fills_ahead_0`` with 40 idle cycles
                                             between the two beats of the retry's Data
``stall_end_beat_gap_4``                     ``stall_end_fills_ahead_4`` with 20 idle cycles
                                             between the two beats
``stall_end_snoop_stream``                   eight rounds of a transactional load miss Nacked
                                             once in an L1 set full of M lines, whose retry is
                                             held under a stream of one Inv per cycle, as
                                             described below
``stall_end_snoop_stream_gap``               the same with an Inv in nine cycles of ten
``stall_end_snoop_stream_fresh``             the same with Invs of lines not held only
``stall_end_snoop_stream_chain``             the same under the chain-level policy
``stall_end_snoop_stream_all_sets``          the same with Invs to every L1 set
``stall_end_snoop_stream_no_victim``         the same with no L1 set filled with M lines first
``stall_end_snoop_stream_ahead4``            the same with all four L1 sets full and the Data of
                                             a ninth line of each sent ahead of the retry's
``stall_random_seed1``                       random stalls at seed 1, described below, with REQ
                                             and RSP held in 30 % of the cycles
``stall_random_seed2``                       the same at seed 2, with REQ held in 50 % and RSP
                                             in 20 % of the cycles
``stall_random_seed3``                       the same at seed 3, with REQ held in 20 % and RSP
                                             in 50 % of the cycles
``stall_random_seed4``                       the same at seed 4, with REQ and RSP held in 30 %
                                             of the cycles, under the chain-level policy
``fwd_fill_l1_install``                      a plain FwdGetX of a read-set line held M, with the
                                             Data of two plain load misses of its L1 set 4 and
                                             8 cycles before its acceptance. The first RSP flit
                                             must be valid within 8 cycles (Section 12 of the
                                             Interface Specification), as described below
``fwd_fill_sweep_plain``                     the same over every alignment of the two Data that
                                             DAT can carry
``fwd_fill_sweep_ahead_one``                 the same with a plain FwdGetX of an M line accepted
                                             in the cycle before the forward
``fwd_fill_sweep_ahead_two``                 the same with two such forwards
``fwd_fill_sweep_nack``                      ``fwd_fill_sweep_plain`` with a transactional
                                             FwdGetX, which must be Nacked within 8 cycles
``fwd_fill_sweep_inv``                       ``fwd_fill_sweep_plain`` with a plain Inv, whose
                                             Ack is checked and its latency printed but not
                                             held to the limit
``fwdhunt_fabric_fill``                      the Data of a load miss of the L1 set or L2 set of
                                             the conflicting forward at every offset from 14
                                             cycles before to 6 after it, in five layouts of
                                             the L1 set, 210 rounds as described below
``fwdhunt_l2_fill``                          the same with the load of a line kept only in the
                                             L2, from 24 cycles before to 6 after, 310 rounds
``fwdhunt_miss_fill``                        the same with a load miss served by the home
``fwdhunt_random_seed1`` to                  150 random rounds at seeds 1 to 3
``fwdhunt_random_seed3``
``fwdhunt_random_seed13``                    300 random rounds at seed 13
``fwdhunt_random_seed4_sig``                 150 random rounds at seed 4 with
                                             ``CTRL.sig_enable`` set
``fwdhunt_pair_l2_fabric``                   the Data of a load miss of the forward's L2 set 3
                                             to 5 cycles before it and the load of a line kept
                                             only in the L2 in another L2 set of its L1 set 8
                                             to 12 cycles before, every pair, 15 rounds
``fwdhunt_grid_l2_fabric``                   the same with the Data from 10 cycles before to 2
                                             after and the load from 24 cycles before to the
                                             forward's cycle, 325 rounds
``fwdhunt_grid_fabric_l2``                   the load of a line of the forward's L2 set kept
                                             only in the L2, from 24 cycles before to the
                                             forward's cycle, and the Data of a load miss of
                                             another L2 set of its L1 set from 12 cycles
                                             before to 2 after, 375 rounds
``fwdhunt_busy_fabric``                      each own operation of the forward's L2 set over
                                             five offsets, three for a snoop, around those at
                                             which it holds SNP in the cycle after the forward,
                                             with the Data of a load miss of another L2 set of
                                             the L1 set at 7 offsets from 11 cycles before, 434
                                             rounds as described below
``fwdhunt_busy_fabric_sig``                  the same with ``CTRL.sig_enable`` set
``fwdhunt_busy_l2``                          the same with the load of a line kept only in the
                                             L2 at 7 offsets from 13 cycles before
``fwdhunt_busy_miss``                        the same with a load miss at 7 offsets from 23
                                             cycles before
``fwdhunt_answers``                          the Data of load misses of the forward's L2 set 2
                                             to 6 cycles before it and of another L2 set of its
                                             L1 set 4 to 12 cycles before, with a Nack and a
                                             winning transactional requester on a read-set and
                                             a write-set line and a plain requester on a
                                             write-set line, 225 rounds
``fwdhunt_ahead_set``                        a FwdGetS, FwdGetX or Inv of a held line of the
                                             forward's L1 set 2 or 3 cycles before it and a
                                             FwdGetX of a held line of its L2 set in the cycle
                                             before, with a fill of the L1 set from the L2 or
                                             the fabric swept from 16 or 14 cycles before to 2
                                             after, 216 rounds
``fwdhunt_same_line``                        the forward sent 0 to 4 cycles after the Nack at
                                             level 32 of an earlier transactional forward of
                                             its line, a FwdGetX for a read-set line and a
                                             FwdGetS for a write-set line, for every decision,
                                             with no or two forwards ahead, 60 rounds
``fwdhunt_slots``                            four or eight plain FwdGetX of M lines just ahead
                                             of the forward, with the Data of a load miss of its
                                             L1 set or L2 set or the load of a line of its L1
                                             set kept only in the L2, from 16 cycles before to
                                             2 after, Nacked or plain, 228 rounds
``fwdhunt_core``                             plain and transactional stores to the forwarded
                                             line from 12 cycles before to 4 after, and two
                                             load hits per cycle for 20 cycles from 22 cycles
                                             before to 2 after, alone and with the Data of a
                                             load miss of the L1 set or L2 set, 367 rounds
``fwdhunt_pass_miss``                        a load miss of the forward's L2 set at every
                                             offset of a lead of 40 snoops, from 44 cycles
                                             before the forward to its cycle, for each kind of
                                             lead, alone and behind an Inv of a line of that
                                             L2 set not held in the cycle before the forward,
                                             270 rounds
``fwdhunt_pass_store_miss``                  the same with a plain store to a line not held
``fwdhunt_pass_upgrade``                     the same with a plain store to a line held S
``fwdhunt_pass_push``                        the same with a transactional store to a line held
                                             M with W clear, which pushes the clean copy
``fwdhunt_pass_victim_clean``                the same with the Data of a load miss of another
                                             L2 set of the L1 set, which is full of clean lines
                                             of the forward's L2 set, so its victim is one of
                                             them
``fwdhunt_pass_victim_dirty``                the same with a full set of dirty lines
``fwdhunt_pass_victim_miss``                 ``fwdhunt_pass_victim_clean`` with loads of the
                                             full set 0 to 2 cycles after the load of the fill
                                             is answered
``fwdhunt_pass_victim_store``                ``fwdhunt_pass_victim_dirty`` with plain stores to
                                             the full set 0 to 2 cycles after the load of the
                                             fill is answered
``fwdhunt_upgrades``                         plain stores to the seven S lines of the forward's
                                             L2 set that fill its L1 set, 66 to 68 cycles
                                             before it under a lead of 70 Invs of S lines, and
                                             the Data of a load miss of the L1 set 46 to 64
                                             cycles before, whose fill takes one of them as its
                                             victim, 57 rounds
``fwdhunt_l2_evict``                         the forward's L2 set holding sixteen lines, the
                                             forward, seven lines of its full L1 set and eight
                                             lines kept only in the L2, so the Data or the load
                                             miss of one more line of that set takes an L2
                                             eviction, 284 rounds as described below
``fwdhunt_sweep_victim_reload``              a lead of 60 Invs of S lines, an L1 set full of
                                             clean lines of the forward's L2 set, the Data of a
                                             load miss of the L1 set from 64 to 2 cycles before
                                             the forward and loads of the full set 0 to 3
                                             cycles after the load of the fill is answered,
                                             252 rounds
``fwdhunt_sweep_victim_reload_inv``          the same behind an Inv of a line of the forward's
                                             L2 set not held in the cycle before the forward
============================================ ======================================================

The WR-1 tests fill one L2 set with sixteen owned lines and hold the PutAck
of every Put, so ten later misses of the set fill the eight writeback
entries, and the misses that find no writeback entry to reserve wait before
REQ. Every owned line not yet put must then be answered within 300 cycles,
and a FwdGetS, an Inv and a FwdGetX of lines whose Put waits must be answered
from the writeback entries, with the Put's data and state. The WR-2 test
holds the ownership request of a transactional store while its transaction
aborts, requires no restart until the request is answered and the restart
within the limit of that answer, then runs 255 more aborted transactions and
requires the commit of a new transaction.

The two ``live_`` tests check forward progress under home traffic that the
Interface Specification allows. In ``live_push_nack_stream`` the transaction
reads a line held M with W clear and then stores to it, while the home sends
a transactional FwdGetX of the line from a lower-ranked requester 2 cycles
after each Nack (``+snoop_gap`` sets the gap, and ``+random_gap`` draws it
from 0 to that value). The COMMIT must be answered OK within 4,000 cycles.
``live_compack_waits_putack`` starts as the WR-1 tests, answers a FwdGetX of
every Put line from the writeback entries and keeps the PutAcks held, as a
blocking home does while other cores hold those lines. A load of a line in
another L2 set must then be answered and its CompAck sent within 2,000
cycles. The checker of the L1 pipeline asserts that the clean mark of a push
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

The ``stall_end_`` tests hold the stall of a Nacked miss (Section 8.2 of the
Interface Specification) to its window while the retry waits behind other work
of the block. Plain stores first fill every way of L1 sets 0 to 3 with a line
in M, so each fill into those sets takes a dirty victim. ``BACKOFF_MIN`` and
``BACKOFF_MAX`` are both 4, and core 12 Nacks at level 40. The retry must
leave no earlier than ``BACKOFF_MIN`` cycles after the Nack (Section 6.5 of
the Interface Specification) and carry level 31 under the chain-level policy
and no level under requester-wins. The home holds it, collects the GetS of the
plain load misses, and sends their Data back to back with the retry's answer
last. With the Nack accepted on DAT in cycle n and the last DAT flit of the
retry's Data or Grant in cycle d, Section 10.3 of the Interface Specification
places the start of the stall in n+1 to n+8 and its end in d to d+32, so
``STALL_CYCLES`` must lie between d-n-8 and d+32-n. An ABORT accepted in cycle
a ends the stall at the abort point, at most 6 cycles later (Section 4.5 of
the Interface Specification), and the bounds become a-n-8 and a+6-n.
``STATUS`` is polled over APB from the retry on, and with two cycles of margin
for the read its ``stalled`` bit must be set in every read from n+10 to d-2
(a-2 with an ABORT) and clear from d+34 (a+8) on. The tests also check
``NACKS_RECEIVED`` exactly, every load answer, ``STATUS`` active and not
stalled once the stall has ended, and then the COMMIT, or after an ABORT the
restart cause and a ``FUTILE_STALL_CYCLES`` equal to ``STALL_CYCLES`` and
within the same bounds. A store may first send an ownership request, whose
Nack drops it without a stall, so the drain and Upgrade tests Nack each
request of the line until ``NACKS_RECEIVED`` shows that one was the drain
miss, and time the stall from that Nack.

In each round of ``stall_end_snoop_stream`` the home starts a stream of Invs
at the Nack, sent to the L1 sets other than that of the Nacked line. The Invs
first take 120 lines that the core holds S, each of which makes a lookup and
an update pass, and then lines not held. Round r holds the retry for 5r to
5r+4 cycles before the home answers it under the stream, which goes on until
well after d+32. The bounds of ``STALL_CYCLES`` are those of the other
``stall_end_`` tests, and the counter is read 40 cycles after d.
``STATUS.stalled`` must be set in every read from n+10 to d-1 and clear from
d+35 on. ``NACKS_RECEIVED`` and ``RETRIES`` must each grow by one, and the
transaction must commit.

``stall_random`` runs 10 transactions under a policy drawn from the seed,
unless ``+policy`` gives it, with ``BACKOFF_MIN`` drawn from 4 to 8 and
``BACKOFF_MAX`` from 8 to 64. Each transaction runs one to three episodes of
one to three transactional load misses, each Nacked by core 12 at level 40
either not at all (one in four) or one to three times. An episode adds up to
four plain load misses, whose Data the home holds until the next grant of a
transactional miss, or for at most 80 cycles, so that their fills queue ahead
of it, up to three plain stores to new lines, and in two episodes of three an
Inv stream in nine or ten cycles of ten. The home answers each transactional
GetS 0 to 24 cycles after it arrives. A miss first Nacked in cycle n and
granted in cycle d must be stalled in cycles n+8 to d-1 and may be stalled in
n+1 to d+32. ``STALL_CYCLES`` is read 40 cycles after the last grant of each
episode. Of the cycles that two successive reads cover, those that must be
stalled and those that may be give the lower and upper bound of its growth
between them. ``STATUS`` is read at intervals of one to four cycles, and its
``stalled`` bit must be set when the three cycles up to the read must all be
stalled and clear when none of them may be. Each miss must see exactly its
planned Nacks, ``NACKS_RECEIVED`` and ``RETRIES`` must each grow by the Nacks
of the transaction, every transaction must commit without an abort, and the
test fails when no window holds a stall.

The ``fwd_fill_`` tests reset the block before every round. The read-set line
is held M in L1 set 1, twelve other lines are held M in one L2 set each
outside that L1 set, and two plain load misses of L1 set 1 wait at the home,
line A in the L2 set of the read-set line and line B in another L2 set. The
snoop of the read-set line is accepted in cycle t. Plain FwdGetX of the twelve
M lines follow it at one per cycle, one or two of them ahead of it in
``fwd_fill_sweep_ahead_one`` and ``fwd_fill_sweep_ahead_two``, and must each
be answered AckData M with the line's data. The Data of A starts in cycle t+a
and that of B in t+b. The sweeps run every a from -8 to 0 and every b from -12
to 0 at least two cycles apart, because DAT carries the two beats of a message
back to back, which gives 91 alignments. A round whose snoop or Data were
accepted later than planned is run again with the Data or the forwards ahead
moved, for up to four attempts, and a sweep fails when an alignment was never
met. A plain FwdGetX must be answered AckData M and a plain Inv Ack, and both
must abort the transaction with ``CauseConflictNtx``. A transactional FwdGetX
from core 51 must be Nacked at level 32, as the conflict model gives, without
an abort. The Inv sweep prints the latency of each answer without holding it
to the limit, because Section 12 of the Interface Specification holds an Inv
to it only when the signature alone reports the conflict. Both loads must
return the home's data. RSP is always ready.

A ``fwdhunt_`` round times one conflicting forward, a FwdGetX of line X, which
is held M in L1 set 1 and L2 set 1 and is read (R) or written by a
transactional store (W) in the transaction. Its requester sets the expected
answer, listed below.

================================ ===========================================================
Requester                        Expected answer and outcome
================================ ===========================================================
core 9, transactional, no level  Nack at level 32, then the COMMIT answered OK
core 9, plain                    AckData, restart with ``CauseConflictNtx``
core 2, transactional, level 40  AckData, restart with ``CauseConflictTx``
================================ ===========================================================

The data of an AckData is the line before the transaction for a W line and the
current line for an R line. The round places the events of its plan at offsets
from the cycle in which the forward is offered. The events are the Data of a
load miss, the load of a line kept only in the L2, a load miss served by the
home, a plain store to a line not held or held S, a transactional store to a
line held M with W clear, an Inv, FwdGetS or FwdGetX of a held line, an Inv of
a line not held, loads of or stores to a full L1 set, two load hits per cycle
for 20 cycles, and a plain or transactional store to X. The line of an event
lies in L2 set 1, in another L2 set of L1 set 1, or in another L1 set. A plan
may also fill L1 set 1 with clean, dirty or S lines, in L2 set 1 or not, keep
lines of L2 set 1 only in the L2, and put a lead of 20 to 70 snoops of lines
in other L1 sets ahead of the forward (Invs of lines not held, Invs of S
lines, or plain FwdGetX of E lines), followed by plain FwdGetX of M lines. One
SNP is offered per cycle, ten plain FwdGetX of M lines follow the forward, and
RSP is always ready. Every round checks that the first RSP flit of the
forward's answer is valid within 8 cycles of its acceptance (Section 12 of the
Interface Specification), the answer to every other snoop and every load of
the round, and, after a committed store that orders the plain stores, the data
of every line as the home takes it back. The random plans hold one to three
events of any kind and place, at offsets from 24 cycles plus the lead before
the forward to 2 after it, or 1 to 4 cycles before it for a snoop. They fill
the L1 set in one plan of three, put forwards ahead in one of four and a lead
in one of three. Every test prints the latency of each round.

The five layouts of ``fwdhunt_fabric_fill``, ``fwdhunt_l2_fill`` and
``fwdhunt_miss_fill`` are a line in another L2 set of L1 set 1, a line in L2
set 1, the first with the L1 set full of clean lines and then of dirty lines,
and a line in L2 set 1 with the L1 set full of dirty lines of that L2 set.
Each offset runs once with a plain requester on an R line and once with the
next of a Nack on R, a plain requester on W, core 2 on R and a Nack on W, with
no or two forwards ahead in turn. The own operations of the ``fwdhunt_busy_``
tests are the Data of a load miss, the load of a line kept only in the L2, a
load miss, a plain store to a line not held or held S, a clean-copy push, an
Inv of a line not held and an Inv, FwdGetS or FwdGetX of a held line. The
``fwdhunt_pass_`` tests run each of the three kinds of lead, so their own
operation meets the forward after up to 40 snoops of the lead, more than the
25 snoop passes by which Section 6.5 of the Interface Specification bounds its
wait. ``fwdhunt_l2_evict`` sweeps the Data of a load miss of L2 set 1 from 20
cycles before the forward to 4 after with the L1 set dirty, once behind an Inv
of a line of the L2 set not held in the cycle before the forward and once with
the Data of a load miss of another L2 set of the L1 set 6 to 12 cycles before.
It then sweeps the Data from 50 cycles before to the forward's cycle with
clean lines under a lead of 40 Invs of S lines, and a load miss from 30 cycles
before to 2 after, both behind the Inv.

3.4 Corner cases
----------------

The corner cases are listed below with their directed tests.

============================ ==================================================================
Test                         Case
============================ ==================================================================
``corner_nack_underflow``    a Nack whose level underflows, with the Nacker at level 0 and with
                             ``INIT_LEVEL`` at 0
``corner_stale_level``       a request in flight that carries a stale level after its sender's
                             level changed
``corner_equal_level``       two stalled transactions at equal level, both orders of core ID
``corner_abort_retry_fill``  an abort while one L1 MSHR entry waits to retry and another has a
                             fill arriving
``corner_l2_evict_rset``     an L2 capacity eviction of a read-set line during a stall
============================ ==================================================================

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
rule of Section 10.3 of the Interface Specification. Each test first checks
the method on a commit, whose commit point is given exactly by its COMMIT
response. For the capacity causes the Data is sent once the counter shows the
abort, and the ``_fill_in_flight`` lines send it a few cycles after the
trigger instead. The test fails when the restart is raised more than 24
cycles after the later of that bound and the last DAT flit, when it is raised
before the last fill has drained, and, for the causes with a port event, when
the abort point lies more than 6 cycles after that event. It also checks the
restart cause and code, ``LAST_ABORT``, ``ABORTS_c`` and ``STATUS``, the
answers of the loads (``LdAborted`` for the transactional fills, ``LdOk``
with the memory value for the plain ones), and that loads and forwards after
the abort return the committed values of every written line.

3.6 Random snoop streams
------------------------

``snoop_random_seed1`` to ``snoop_random_seed8`` run the scenario
``snoop_random`` with seeds 1 to 8. Each runs 12 rounds on 16 fresh lines
each, held S, E or M. A round is plain, a Nack round or an abort round. In the
last two a transaction sets R and W on random lines and may first gain a level
of 32 to 35 by case 1 and case 4 Nacks. SNP is then offered at one per cycle
in random order, Inv to the S lines and FwdGetS or FwdGetX to the others, with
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

These tests cover Section 4 of the Design Review. Each runs under the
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
against the 8-cycle limit, and every answer must be one that Sections 6.6
and 9 of the Interface Specification allow for one of those three times. A
Nack leaves the fill, so the COMMIT must be answered OK and the line must then
hold the store. In ``fr1_plain_store_kept`` the FwdGetX that pulls the line
may still find the fill of the plain drain queued and cancel it. Its answer
then holds the L2 copy without the store, and the block must send a plain
GetX or Upgrade for the line, which the test serves as the home. A second
pull after its CompAck must find the store. Any other answer to a forward
must be AckData M with the L2 copy, which never holds a transactional store,
and an Inv is answered Ack. A plain store must then be in the answer or be
sent again, and reach the home. After an abort, plain loads must return the
value the home holds, and in ``fill_abort_no_leak`` a plain store to the line
must send a new request and a forward in the next transaction must find no
conflict and no speculative data. A FwdGetS that finds no W yet is answered
without a conflict, and the store must then ask for permission again before
its COMMIT is answered OK.

The other tests are listed below.

=========================== ==========================================================================
Test                        Stimulus
=========================== ==========================================================================
``fr2_tx_load_inv``         an Inv of a line whose transactional load fill is on its way, 2 to 10
                            cycles after the CompAck of a home fill, and for an L2 fill from 3
                            cycles before the load to 16 cycles after it. An Inv answered Ack with
                            no abort must leave the load with the writer's value.
``fr3_fwdgets_victim``      a plain FwdGetS of X 2 to 8 cycles after the CompAck of its plain store,
                            with the Data of line Z sent from 6 cycles before to 2 cycles after the
                            Grant and seven W lines in the set, 63 rounds. Every answer, load and
                            store must complete.
``fr4_l2_evict_capacity``   a Data of line Y 14 to 44 cycles after the release of an older store that
                            holds back the transactional drain of X, in steps of one cycle, 31 rounds.
                            X is held S in the L1. The other fifteen lines of its full L2 set were
                            read by the transaction and pushed out of the L1, so the L2 tracks them
                            and may evict only X before a tracked line. The L2 answers the drain from
                            its own copy with a permission fill. A round whose eviction probe of X
                            meets that fill queued, as the testbench reads it from the fill marks of
                            the L2, must take ``CauseL2Capacity``, and the test fails if no round
                            does. No Put may carry the speculative store.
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
                            requester-wins.
``fill_drain_rounds_tx``    the same with a transactional store, whose line has R clear
=========================== ==========================================================================

The ports show the same answers whether a snoop met the queued fill of its
line, came before the drain had looked the line up or came after the install.
``fill_upgrade_fwdgetx``, ``fill_upgrade_inv``, ``fill_drain_fwdgets``,
``fill_abort_no_leak``, ``fr1_plain_store_kept``, ``fr3_fwdgets_victim`` and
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

Each ``fill_drain_rounds`` round reads the cancel from the act that the snoop
handler offers to the L1 (``cancel_fill``) through the hierarchy, because the
ports show the same answer and the same new request whether the snoop cancels
the queued fill or takes the line before the drain has looked it up. The test
fails when no round has one. All other checks use the ports. A fill that was
cancelled must not have been answered with a Nack or with the store. A
cancelled plain store must be sent again as a plain GetX or Upgrade, which the
test serves as the home, and a FwdGetS of the next reader offered at once
after its CompAck must carry the store. One store may take at most two GetX or
Upgrade requests, the ownership request and the one after the snoop. That
bound follows from Sections 6.5, 6.6 and 9 of the Interface Specification
while the home answers the new request with Data or Grant, because the
CompAck waits for the install of the store. The specification does not bound
the Nacked retries of that request, and the test sends no Nack. A
transactional fill may be cancelled only by a decision that aborts the
transaction. The answer must then hold the L2 copy, and the dropped store must
send no request and must not reach the home. A Nack must leave the store for
the COMMIT, and a snoop without a conflict must make the transactional store
ask for permission again before its COMMIT. The plain load must be answered
``LdOk`` with the unwritten word, and every line is loaded again at the end of
its round. A plain store that an Inv finds installed is answered Ack without
its data, since a home sends an Inv only to a sharer. Such a round is taken
as landed when no request follows within 300 cycles, and its value is not
checked.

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
buffer), ``l2_snoop_meets_pute``, ``l2_snoop_meets_putm`` and
``l2_snoop_meets_putm_backpressure`` (the store buffer pointers),
``sr5_two_conflict_nack`` (the RSP answer order), ``fr4_l2_evict_capacity``
and ``fr4_l2_evict_capacity_wins`` (the eviction probe and the fill marks)
and the four ``fill_drain_rounds`` lines (the snoop act).

The make targets below run the netlist outside CI. Each runs the same test on
the RTL at the layout size first, and synthesizes the layout netlist when it
is missing or older than its sources.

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

DR-1 is the test of ``make gls`` because in some 300 cycles it has a
transactional load that misses and is filled by DAT, a store and a COMMIT, a
FwdGetX answered with the committed data, the conflict abort and its restart,
and a second fill and commit. The sixteen-subsystem testbench is several times
slower on sixteen netlists, so it runs in ``make gls-top`` alone, whose
netlist run of ``hot_counter`` needs about 4.2 GB of memory.

The ``xstart`` test asserts reset at time 0 and releases it after four
cycles. At every falling clock edge from the first one, the testbench checks
that no bit of the handshake outputs, 14 bits of 12 ports, is unknown
(``core_ld_ready_o``, ``core_ld_rsp_valid_o``, ``core_st_ready_o``,
``core_cmd_ready_o``, ``core_cmd_rsp_valid_o``, ``core_restart_valid_o``,
``apb_pready_o``, ``apb_pslverr_o``, ``fab_req_valid_o``, ``fab_snp_ready_o``,
``fab_rsp_valid_o`` and ``fab_dat_ready_o``). The test idles until cycle 300,
well past the L2 sweep, then reads and writes ``INIT_LEVEL``, runs DR-1 and
reads ``COMMITS``, which must have grown by two. The first unknown cycle of
each output is reported, and the test fails if fewer than 300 cycles were
checked. The plusarg ``+known`` adds the same check to any directed test.
``xstart`` is also part of ``make test`` at the testbench size, where the
simulator checks the RTL in four states and Verilator, with two states, checks
only the test's own results.

4. Coverage
===========

4.1 Line and branch coverage
----------------------------

Every Verilator model that ``make test`` builds carries line and branch
coverage of the files counted below and the cover groups of Section 4.2, and
each Verilator run leaves its coverage data with the digest of its sources.
``make coverage`` merges the data of every unit, directed and top-level test
and fails if a test left none or if its sources changed since it ran, so no
test is run twice. It counts the lines and branches of ``rtl/`` except the
bound checkers (``*_chk.sv``) and the macro models (``rtl/lib/macros``). A
branch is each arm of an ``if``, each case item and each side of a
conditional operator. Every other exclusion is a line of
``dv/cover/waivers.txt`` with its reason (Section 4.3). The target fails below
90 % of the lines or below 90 % of the branches, and reports both per unit.

``dv/coverage_scope.vlt`` turns line and branch coverage off in the
testbenches, the models, the bound checkers and the macro models, so these
points are not built into the models. The cover properties of the checkers
and the cover groups of ``dv/cover`` keep their user coverage. The full-size
lines run under the simulator only and leave no coverage data.

4.2 Cover groups
----------------

The cover points are SystemVerilog cover groups with plain crosses in
``dv/cover``. A cover module is bound to each unit by the testbenches, and
every module samples one shared instance of each group, because the coverage
file keeps the counts of only one instance per group. The groups are
collected under Verilator's user coverage, and ``make coverage`` reads the
hit count of every bin from the merged coverage file. Every bin must be hit
by the regression or be waived with its reason. The groups are listed below.

==================== ======================================================== ==============
Group                Bins                                                     Plan point
==================== ======================================================== ==============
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
                     Design Review
==================== ======================================================== ==============

A command row is taken when the command is accepted, from the depth and the
restart window of that cycle, and the two rows of the outermost COMMIT are
taken when its commit is done. A pair of ``order_cg`` is taken when both of
its events are valid at the CRU in a cycle in which it runs. A reset is taken
in its first cycle, from the valid signals of the cycle before, because the
block's own valid outputs drop as soon as the reset is asserted. Each group is
one shared instance, so the cost in the 16-subsystem model is one sampling
block per bound cover module and no new instance of a group.

The events of ``event_cg`` and ``race_cg`` are taken as listed below. A case
is taken from the levels of the receiver and the requester in the cycle of the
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

The cover points of the plan are listed below, and every point has a group.
CP-15 is taken only by the capacity causes of ``abort_cg``, which do not tell
a tracked L2 victim from one that the L1 holds with a set bit.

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
CP-9   each meeting case of Section 9 of the Interface Specification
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

4.3 Exclusions
--------------

``dv/cover/waivers.txt`` holds every exclusion with its reason, one a line. An
RTL waiver names its lines by their text, so it follows them when other lines
move, and ``make coverage`` stops on a waiver whose first text it cannot find
exactly once. A new point added inside a waived range is waived with it. The
17 waived cover bins and the waived RTL points are listed below.

============ ======= ======================================== ====================================
Kind         Entries Points                                   Reason
============ ======= ======================================== ====================================
cover bins   10      ``resolution_cg.case_policy_stalled``,   under requester-wins the receiver
                     cases 2 to 6 under requester-wins with   takes no level, so cases 2 to 6
                     the receiver running or stalled          cannot arise
cover bins   3       ``resolution_cg.case_outcome``, cases 2  the case table of Section 8.3 of the
                     and 3 with an abort and case 3b with a   Interface Specification allows one
                     Nack                                     outcome
cover bins   4       ``snoop_cg``, Inv with the L1 copy in E  the home sends an Inv only to a
                     or M, and Inv with W set                 sharer (Section 7.2 of the Interface
                                                              Specification), and W is set only on
                                                              an M line
RTL lines    2       the constant functions that choose the   evaluated at elaboration and never
                     macro tiling in ``bft_ram_1rw.sv`` and   run
                     ``bft_ram_1r1w.sv``
RTL branch   1       the row select of ``bft_ram_1rw.sv``     constant for one tiling
RTL branches 4       the default arms over the state          the registers are reset and never
                     registers of ``bft_core_port.sv``,       hold an unused code
                     ``bft_abort_commit.sv``,
                     ``bft_l1_mshr.sv`` and
                     ``bft_l2_update.sv``
============ ======= ======================================== ====================================

5. Workloads
============

The workloads are generated by ``dv/tests/gen_workloads.py`` at small sizes
into ``dv/tests/cases`` and read by the core models. Each is generated from a
fixed seed, so the files do not change between runs.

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
abort one another without end (``hot_counter_rw``). The core port has no
atomic operation, so the lock is taken inside a small transaction before the
body runs as plain accesses.

6. Formal Properties
====================

The properties below are proved by SymbiYosys on reduced harnesses, and
each is also written as concurrent SVA in the bound checker of its unit, so
simulation checks it too. ``make formal`` runs every job ``formal/*/*.sby``
side by side and fails unless every task of every job passes. Each job also
has a cover task, which must reach every cover property of its harness. The
jobs are listed below.

================= ==================================== ======================== ======================
Job               Properties                           Harness                  Engine and depth
================= ==================================== ======================== ======================
``cru``           Nack edges point from lower to       one CRU                  prove, abc pdr,
                  higher rank, a stalled level never                            unbounded. Cover,
                  rises, at most one CRU event per                              depth 24.
                  cycle
``chain``         no wait-for cycle of two or three    three CRUs on one        prove, abc pdr,
                  cores                                fabric, the L1 MSHR      unbounded. Cover,
                                                       stall lagging its Nack   depth 16.
                                                       by any number of cycles
``snoop``         no Ack or AckData hands a write-set  snoop handler with a     bmc, smtbmc with
                  line away, no AckData carries        one-line L1 and a free   Bitwuzla, bounded at
                  speculative data, no lookup of an    fabric                   depth 18. Cover, depth
                  ended transaction is decided, SNP is                          16.
                  held only under the fabric rules
``l1_mshr_retry`` no Nacked request is lost or         two L1 MSHR entries with prove, abc pdr,
                  duplicated, a stall runs from the    an L2 and pipeline       unbounded. Cover,
                  Nack to the report of Data or Grant  environment              depth 16.
                  or the first fill beat, and a drain
                  refused for want of an entry takes
                  the first entry that frees within
                  16 cycles
``abort_commit``  an abort leaves no speculative data  abort engine with a      prove, abc pdr,
                  visible                              reduced L1               unbounded. Cover,
                                                                                depth 24.
================= ==================================== ======================== ======================

The snoop proof is bounded, so it holds only for the first 18 cycles after
reset. Its harness moves the epoch by a free amount at each commit or abort,
so a transaction can run under the epoch value of an earlier one, and it ties
the lookup hold of the L2 arbiter low, so the hold is not part of any formal
job. The bound on the wait of a snoop update pass is not part of the job
either.

The wait-for proof leaves the delay from a Nack to the L1 MSHRs' stall free.
It relies on the L2 MSHRs' pending mark, which holds the stall from the
Nack's intake on DAT until the pipeline has passed the Nack on.

The drain proof leaves the offers of the drain free. A gap of more than 16
cycles between two offers ends the wait that it bounds, because the keep flag
of the L1 MSHRs lapses then.

6.1 Unit splits
---------------

A split of a unit into submodules must keep its logic, so each unit after its
split is proved equal to the same unit before it, with the unit as the top
module. ``make eq-unit UNIT=<unit> BASE=<revision>`` runs the equivalence
checker on one unit from a reset of two clock cycles, with the registers not
paired one to one. ``make eq-split`` runs the eqy jobs of ``formal/eq`` for
``bft_l1_pipe`` and ``bft_l2_pipe``, whose moved registers have new
hierarchical names that the equivalence checker does not pair.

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
with one copy it would be a free input beside the other. A partition that pdr
does not finish within 120 s is proved by k-induction (SymbiYosys smtbmc with
Bitwuzla, depth 2), which is a full proof when it passes. This applies to the
tag write data and to the recent-use flops.

The results of the split proofs are listed below. They compare the split
units with the units before the split on a revision that is not in the
history of this repository, and the split reached the repository in one
commit with a later change of the RTL, so neither target can repeat them here.
On the present RTL ``make eq-unit`` of ``bft_l1_mshr`` against the revision
before the split stops on a port of another width (``l2_l1_fill_i``) and gives
no proof. ``make eq-split`` has not been run from an empty build folder.

================ ============================================ ==========================
Unit             Checker                                      Result
================ ============================================ ==========================
``bft_snoop``    equivalence checker (``make eq-unit``)       equivalent
``bft_l1_mshr``  equivalence checker (``make eq-unit``)       equivalent
``bft_l2_mshr``  equivalence checker (``make eq-unit``)       equivalent
``bft_l1_pipe``  eqy jobs of ``make eq-split``, abc pdr       proved, 800 partitions
``bft_l2_pipe``  eqy jobs of ``make eq-split``, abc pdr and   proved, 332 partitions
                 k-induction
================ ============================================ ==========================

7. Protocol Models
==================

Two Rumur models check the protocol before and beside the RTL. ``make model``
runs them outside CI, in the eight configurations of its ``MODELS`` list. A
configuration fails when Rumur reports an error, a deadlock or a cover that is
not hit, or when the verifier uses more than 300 s of CPU on one core. The
configurations are made from the two model files by substituting constants,
and what each leaves out is stated below.

7.1 Message model
-----------------

The message model (``model/protocol.m``) follows the message set of the
Interface Specification with Nacks and levels, for three cores and two lines,
with levels reduced to 0 to 3 and an initial level of 2. Data values are
counted modulo their number, and each transaction makes two accesses. A
message that a state does not expect is an error. The model checks a single
writer per line, that every readable copy holds the last committed value, that
write-set lines are exclusive, that every wait-for edge points to a higher
rank, that a stalled level never changes, that the home never lists an
owner and sharers at once, that no other core can write a line of an active
transaction's read set, and that the system does not deadlock. The read set
is a ghost record of every line read by the transaction, whether the core
still holds it or not.

The model also covers the race of a snoop with a Put. A core answers a
forward that meets its waiting Put from the Put's data and an Inv with Ack,
and the home answers a Put from a core that is no longer the owner with
PutAck and drops its data. An invariant checks that a Put whose sender the
home still lists as owner carries the last committed value. Three cover
properties require a forward and an Inv that meet a waiting Put and a Put
served after its sender answered a forward.

With ``Signature`` set, a transaction's read-set line may leave its core. An
S line leaves without a message and an E or M line with a PutE or PutM that
carries keep-sharer in its ``tx`` field, and the line is inserted into the
core's signature. A Put of a line that hits the signature carries the flag
as well. The home lists the sender of a keep-sharer Put as a sharer when it
is the owner and otherwise acknowledges the Put without a change. An Inv or
FwdGetX of a line that hits the signature of an active transaction conflicts
and is decided by the six cases or by the requester-wins policy. With
``PlainLoads`` set, a transaction may also fetch a line of its signature
with a non-transactional load, which installs it without R, in E when no
other core is listed. The start states give both policies, each with an
exact signature and with one in which the two lines share every bit, so an
insert of either makes both hit and every snoop of the other line is a
false positive. Further invariants require every read-set line of an active
transaction to be held with R or to hit the signature, and the signature to
be empty outside a transaction. Nine covers require an Inv of a read-set
line that has left its core, a FwdGetS, a FwdGetX and an Inv that meet a
keep-sharer writeback, a keep-sharer Put served for its owner and one
served after a forward, a signature line fetched again in E without R, a
snoop that only a false positive can hit, and a non-transactional write of
a line in the signature.

The three configurations and what each leaves out are listed below.

==================== =============================================== =================================
Configuration        Size                                            Left out
==================== =============================================== =================================
``protocol_mixed``   two transactional cores and one                 a third transactional core
                     non-transactional core, evictions, three data
                     values, queues of three messages
``protocol_tx3``     three transactional cores, two data values,     evictions, so the Put covers hold
                     queues of two messages                          trivially
``protocol_sig``     two transactional cores and one                 a mix of transactions with the
                     non-transactional core, signature and plain     signature enabled and disabled,
                     loads, two data values, queues of two messages  evictions of lines outside the
                                                                     read set and the signature, a
                                                                     third transactional core
==================== =============================================== =================================

Only ``protocol_sig`` has the signature, so its covers hold trivially in the
other two. It also leaves out the following:

- the split of a core into L1 and L2, so R stands for both R and the
  tracked bit, and the two passes of an inclusion eviction, the probe that
  marks the line tracked, and the order of an insert and a snoop in the L2
  pipeline are not modeled (the pipeline model has no signature either),
- the L2 capacity abort of a line with W set, because a line with W set
  never leaves,
- S lines without R leaving their core, and plain loads of lines that do
  not hit the signature or that the core still holds,
- a false positive made by the bits of several other lines, because with
  two lines every false positive is the shared case,
- the enable bit, its latch at BEGIN, the victim order and the two counters.

Every configuration of the message model leaves out the following:

- an L2 and a fill victim, because the cores evict lines by choice,
- a request that follows its own Put on REQ, because a core accesses a line
  only after the PutAck of its Put, so a keep-sharer Put is never followed
  by a GetS of the same core before it is served,
- a request for a free line passing a request of the same core for a busy
  line, because the home serves the REQ queue of each core in order, which
  the Interface Specification does not require,
- a chain of four transactions, so the rule that a stalled level never rises
  is proved by the CRU formal jobs instead (Section 6).

7.2 Pipeline model
------------------

The pipeline model (``model/pipeline.m``) follows the L2 and snoop pipelines
cycle by cycle, with the L1 probe, drain and fill paths and one L1 set of one
or two ways. The L2 has one to three sets, and line l is placed in set l modulo
their number. The ways of all sets are held in one pool, and a set takes a
free way only while it holds fewer lines than its number of ways. Lookup
passes go ahead of update passes. The lookup offered in a cycle is a free
choice among the waiting entries, which includes every order that the
design's pick, moving on in every cycle, can give, so a look refused for its
line never holds the lookups of other lines. P0 waits while the set is in P1
or P2, except behind a snoop pass of another line in P2, whose write P1 then
reads.

The store of a missed drain is written by the L1 install of the fill that
answers its miss, with W set for a transactional store, and the store buffer
entry is then done. A fill that brings S, or a transactional store whose
transaction has ended, leaves the store to be sent again, and so does a fill
that a snoop has cancelled. A look of a held line with a permission fill on
its way is decided at once with the fill's set bits, while a look of a line
that the L1 does not hold waits for the install. A transactional miss of an
ended transaction that misses in the L2 is handed back at P2 and never
reaches REQ. Its entry is sent again only for a non-transactional load or
drain merged into it. A fill of an ended transaction is installed without set
bits whenever it arrives.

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
The model counts every fill of the set that waits to enter the L2 against a
claim, as the Interface Specification words the rule, where the design looks
only at the fill held for the pipeline.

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
act. The set bits of a granted fill are taken at the look, which is exact
because the lock keeps the fill from installing before the act.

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
No fill waits for a PutAck                      liveness, with ``HoldPutAcks``, so a held PutAck can always
                                                be released
Progress                                        Rumur's deadlock check
=============================================== ===========================================================

Each configuration must hit the fourteen covers of the model, except those it
cannot reach, which hold trivially there. They are acts due for two entries
at once, a missed drain written with the install of its fill, a look waiting
for that install, a miss of an ended transaction handed back, an operation
waiting behind a snoop pass of another line, dirty L1 data answered by beat,
a forward answered from the L2 before its act, a snoop of a held line decided
and not Nacked while its granted fill is queued, a Nack that leaves a granted
fill with a transactional store, a fill that takes the way pinned by its
request, a request without room waiting before REQ, an ownership request
dropped without room, an owned victim written back with the reserved entry,
and a fill of another line pending while a PutAck is held.

The five configurations are listed below. Each runs one transaction per round
except ``pipeline_three``, which has none. Other requests are those of other
cores, which the home sends to this core as snoops.

=================== ============================================== =========================================
Configuration       Size                                           Left out
=================== ============================================== =========================================
``pipeline_two``    two lines, one L1 way, one L2 set of two       writebacks
                    ways, two accesses, one other request,
                    ownership requests
``pipeline_evict``  three lines, one L1 way, one L2 set of two     other requests, ownership requests
                    ways, three accesses
``pipeline_hold``   three lines, one L1 way, one L2 set of one     other requests, ownership requests,
                    way, three accesses, every PutAck held         Upgrades and Grants
``pipeline_acts``   two lines, two L1 ways, two L2 sets of one     plain requests of other cores, L1 and L2
                    way, two accesses, two transactional other     victims, Upgrades and Grants
                    requests, ownership requests
``pipeline_three``  three lines, two L1 ways, three L2 sets of one transactions of this core, reads of
                    way, three accesses with one store, two other  other cores, a start with other cores as
                    transactional writes, ownership requests       sharers, a second store in a round, L2
                                                                   victims, Upgrades and Grants
=================== ============================================== =========================================

``pipeline_acts`` is the configuration with two probes in flight. It places
its two lines in different L2 sets, so the second lookup enters P0 in the
cycle after the first and is decided one cycle after it, and both probes can
hit in its L1 set of two ways. Two acts are due at
once only in ``pipeline_three``, which needs three lines and an L1 set of two
ways. It has no transaction, so the act of a conflicting decision is never
picked first while two acts are due. A claim needs a second way in the set,
so it is made only in ``pipeline_two`` and ``pipeline_evict``. With L2 sets of
one way every GetS or GetX reserves the entry and every drain of an S line is
sent as GetX. Writebacks occur only in ``pipeline_evict`` and
``pipeline_hold``, which have no request of another core, so a snoop never
meets a waiting Put in the pipeline model, and a request of another core that
waits for this core's CompAck while a PutAck is held is not explored. The
rule that an L2 eviction probe waits for a fill of a held line is checked by
the directed test ``fr4_l2_evict_capacity`` rather than by the model.

Every configuration also leaves out the following:

- the queue of ownership requests (a store that finds the register full sends
  none),
- the second load port and the depths of the load queue and store buffer (one
  load and one store are in flight),
- all but one L1 MSHR per line, all but one writeback entry and the limit of
  32 request entries,
- the L1 and L2 recent-use bits (a tie between victims goes either way, and
  arises only with more than one way per set),
- the CRU levels (a decision is Nack or abort by free choice), backoff timing,
  restart, reset and the sweep,
- the cycle between the install of a missed drain's store and its report to
  the store buffer,
- the L1 MSHRs taking a request back from their output register (the
  hand-back at P2 stands for both),
- the four answer slots and the rule that starts no other data answer in the
  cycle before the L1 data of a conflicting forward,
- the beats of L2 data, which reach the snoop entry whole one cycle after P2,
  so an answer from the L2 is raised in the same cycle as in the design,
- stalls of the fill unit for any cause other than the fill ahead, its victim
  and a probe lock,
- the state of other cores, which are abstract, and any round after the first
  from a cold start.

7.3 Results
-----------

The states and the user CPU time of the verifier in each configuration,
measured by ``make model`` with one thread, are listed below. Every
configuration found no error and hit every cover that it can reach.

=================== ============ ========
Configuration       States       CPU
=================== ============ ========
``protocol_mixed``  3,213,693    132 s
``protocol_tx3``    4,008,539    157 s
``protocol_sig``    3,498,202    175 s
``pipeline_two``    415,756      64 s
``pipeline_evict``  698,778      109 s
``pipeline_hold``   596,081      83 s
``pipeline_acts``   890,379      135 s
``pipeline_three``  758,437      117 s
=================== ============ ========

The CPU time of the pipeline configurations has been seen to vary by up to
a factor of three with the load of the machine, while the state counts do
not change. If ``pipeline_acts``
or ``pipeline_three`` runs past the limit, the ownership requests are the
part to cut, which ``pipeline_two`` keeps. If ``protocol_sig`` does, the
start states with shared signature bits are moved to a configuration of
their own.

``protocol_sig`` was also run with each of four faulty rules, and each run
failed on an invariant within 25 s of CPU. The rules were a Put flagged only
when its line has R, a home that ignores the flag, a snoop decision that
ignores the signature, and a home that lists the sender of every flagged
Put as a sharer. The first three let another core write a line of an
active read set, and the last lists an owner and a sharer at once.

The cases that the pipeline model found are written up in ``dv/tests/cases``
as ``model_push_response.txt``, ``model_fill_victim_drain.txt``,
``model_snoop_granted_fill.txt`` and ``model_inv_queued_fill.txt``. The first
is run by ``l1_pipe_push`` and ``dr3_push_vs_fwdgets``, and the last two by
the tests of Section 3.7.

8. Mutants
==========

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs. Each
row is a one-line fault of the RTL, given by its unit, file, line, class
(control or data path), operator, old text, new text and the test that must
kill it. ``dv/mutants/draw.py`` draws the lines from the units with a fixed
random source and a fixed list of operators, so a draw is repeatable, and rows
are only ever added.

``make mutants`` runs ``dv/mutants/run.py`` on the rows of every unit named in
``MUTANT_UNITS``, which lists all seven units of the table, and runs in CI.
Each row is applied to its own copy of ``rtl/``, ``dv/`` and ``doc/``, and its
test runs there under Verilator without coverage, with a wall-clock limit of
600 s. A row is killed when the test fails by a check, an assertion or the
hang check. A row whose line is gone, whose copy does not build, whose test
is missing or whose run hits the limit is not a kill, and it fails the target
as a surviving row does. A surviving row passes only if it is waived with a
reason in ``dv/mutants/mutants_waived.tsv``, and no such file exists.

The 30 rows of the table are spread over the units as listed below. Half of
them are control faults and half data path faults.

================ ==== ===============================================================
Unit             Rows Tests
================ ==== ===============================================================
``l2``           12   ``l2s_directed``, ``l2_random_tx``
``l1_pipe``      6    ``l1_pipe_random_tx``, ``l1sb_victim``, ``l1sb_push``
``l1_mshr``      3    ``l1m_random``, ``l1m_drain_merge``
``l2_mshr``      3    ``l2m_mixed``
``cru``          2    ``cru_rules_seed1``
``core_port``    2    ``core_port_random``
``store_buffer`` 2    ``sb_random``
================ ==== ===============================================================

9. Runs in and outside CI
=========================

CI runs ``.ci/run``, which installs the Debian packages that the flow needs
and runs the test command of the README, ``make lint test elab formal mutants
coverage``. The targets stop at the first failure. ``make test`` runs every
line of every ``tests.list`` under both simulators, with a wall-clock limit of
900 s per run, except the two full-size lines, which run under the simulator
only. A failing test named in the Known Issues is reported and does not fail
the run. The other checks run outside CI, by their own make targets or by
``dv/top/sweep_seeds.py``. ``make model`` needs Rumur, which ``.ci/run`` does
not install, and the targets from ``make synth`` to ``make eq-pnr`` need the
ASAP7 platform of the flow.

The checks and their state on the release RTL, the RTL of the revision that the
README's results name, are listed below.

================== ======= ==================================== ====================================
Check              Runs    Pass condition                       State on the release RTL
================== ======= ==================================== ====================================
``make lint``      CI      Verilator ``-Wall`` and slang pass   passed
                           at every build size, and the
                           register header is current
``make test``      CI      every run prints ``TEST PASSED``     passed, 752 runs
``make elab``      CI      no latch, loop, undriven or multiply passed
                           driven net at any build size
``make formal``    CI      every task of every job, Section 6   passed
``make mutants``   CI      every row killed, Section 8          passed, 30 of 30 killed
``make coverage``  CI      90 % of lines and of branches, every passed, 3,321 of 3,324 lines, 1,364
                           cover bin hit or waived, Section 4   of 1,369 branches and 171 of 171
                                                                bins
``make synth``     outside setup slack not negative at 2.5 ns   passed, +72.8 ps at full size and
                           at the full and layout sizes, before +160.1 ps at layout size
                           placement
``make gls``       outside Section 3.8                          passed
``make gls-x``     outside Section 3.8                          passed
``make gls-top``   outside Section 3.8                          passed
``make pnr``       outside every net routed, no DRC violation,  passed, +290.4 ps WC setup and
                           and no negative setup or hold slack  +11.2 ps BC hold at worst
                           at WC or BC
``make eq-pnr``    outside the routed netlist of ``make pnr``   passed
                           equal to the RTL
``make model``     outside every configuration of Section 7     passed
                           within 300 s of CPU
``make eq-unit``   outside the unit equal to the same unit at   no proof, Section 6.1
                           an earlier revision, Section 6.1
``make eq-split``  outside every eqy partition proved, Section  not run
                           6.1
seed sweep         outside Section 3.2.2                        500 of 500 runs on an older RTL
================== ======= ==================================== ====================================

10. CI Run Time
===============

The test runner of ``make test`` builds one Verilator model for each file
list and top, and every test of that list runs on it. Work is started longest
path first. A build is ranked by its own time and that of the longest run that
waits for it, a run by its own time, and ties go to the larger sum of work.
The times are those of the last run in the same build folder, kept in its
``times.json``. With no time recorded, a top-level build counts as 900 s and
its runs as 600 s each, and any other build as 1.2 s for each kilobyte of its
sources and its runs as 30 s. A fresh build folder, as in CI, therefore
starts the ``tb_top.f`` model first. A build compiles its C++ in half the
runner's jobs, and in at least two. The runner and the mutant runs take one
job for each core that they may use, and ``make`` passes ``nproc`` as
``JOBS``. Formal jobs run side by side, up to ``JOBS`` at a time.

The top-level models are compiled at ``-O1`` with loops of more than four
passes left rolled (``--unroll-count 4``), and the other models unoptimized.
The unit models are compiled as one C++ file each. Where ccache is installed,
the unit and directed models and the mutant copies are compiled through it,
with its cache in ``build/ccache``. ``.ci/run`` installs ccache, and CI starts
each run with an empty cache.

The directed testbench is converted without Verilator's gate pass
(``-fno-gate``), which took most of its conversion time on the one large
function that holds the directed tests and changed neither its output nor its
coverage data.

The two-core run time of ``.ci/run`` is given in the table below. It was
measured on a fresh clone with an empty HOME, held to two cores with
``JOBS=2`` and ``SIM_THREADS=2``, on a revision with 504 runs in ``make test``
and before the directed build lost its gate pass. The tests added since
(``l2s_pinned``, ``fwd_hold_latency_chain`` and ``fwd_hold_latency_wins``)
were not in it. CI allows a run 120 minutes.

=================================== ===========================
Figure                              Value
=================================== ===========================
Wall time of ``.ci/run``            4,184 s (69.7 minutes)
CPU time                            8,259 s
``make test``                       504 runs passed, 3,762 s
``make formal``                     every job passed, 136 s
``make mutants``                    30 of 30 killed, 258 s
``make lint``, ``elab``, coverage   28 s together
Model builds in ``make test``       3,786 s of CPU
Runs in ``make test``               3,676 s of CPU
=================================== ===========================

Within ``make test`` the ``tb_top.f`` model took 1,230 s of CPU to build and
the ``tb_top_layout.f`` model 1,416 s. Most of their C++ is the logic of the
16 subsystems, which Verilator writes once for each instance. Public ports on
``bft_top``, ``-fno-dfg-scoped``, ``--inline-mult 1`` and hierarchical
conversion of ``bft_top`` did not make the instances share code.
