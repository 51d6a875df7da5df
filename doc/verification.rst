==============================
Beaufort-HTM Verification Plan
==============================

1. Approach
===========

The block is verified against the Interface Specification alone. The
reference model, the home node, the network and the core models are written
from it by engineers who do not read the RTL, and where the specification and
the RTL disagree the specification decides which one is fixed. Expected values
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
                      load against the memory order of Section 2.2
Stores                drops outside a transaction, ``DROPPED_STORES``
Fabric                every message of the block against Section 6 of the specification, the
                      field values, the beat order, one request per line
Home node             the directory state and every error listed for the home model
Conflicts             the receiver decision from the SNP flit and the model's level, the
                      requester rule applied to each relayed Nack, the resulting level and
                      stall state, compared with ``STATUS``
Registers             every register value after reset, every counter at quiescence, and the
                      response of every APB transfer
Timing                the latency targets and the reset window of the specification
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
Non-transactional loads are checked against the values that were visible
between their acceptance and their response. A transaction that aborts is
checked only for not leaking its stores, which no other core may read.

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
test, and every test runs under both simulators.

=================== ============================ ==================================================
Testbench           Tests                        Checks
=================== ============================ ==================================================
``tb_core_port``    ``core_port_random``,        command table, restart window and handshake,
                    ``core_port_seed7``          nesting overflow, software codes, against a
                                                 command model
``tb_abort_commit`` ``abort_commit_seed1``,      commit latency, commit against a snoop decision,
                    ``abort_commit_seed5``       abort with fills outstanding, nesting, capacity,
                                                 withdrawn aborts
``tb_cru_smoke``    ``cru_smoke``                each receiver case and requester rule, directed
``tb_cru``          ``cru_rules_seed1``,         random decisions and Nacks against a model of the
                    ``cru_rules_seed4``          six cases, the requester rules and the event order
``tb_backoff``      ``backoff_bounds_counters``  retry delay within the bounds, stall and
                                                 futile-stall counts
``tb_apb_regs``     ``apb_regs_seed1``,          reset values, access, unmapped errors, counter
                    ``apb_regs_seed9``           saturation and clearing
``tb_store_buffer`` ``sb_random`` and four       program order, byte forwarding across the wrap,
                    directed mixes               drain resend, abort drops, miss wake
``tb_l1_pipe``      ``l1_pipe_basic`` and ten    hits, misses, forwarding, drains, push, probes
                    more                         against loads and drains, capacity, gang
                                                 operations, reset in traffic, throughput
``tb_l2_mshr``      ``l2m_mixed`` and four more  request and writeback entries, REQ fields, Nacks,
                                                 stale Puts, DAT stalls, random initial state
``tb_l2_snoop``     ``l2_random``,               L2 pipeline and snoop handler on the
                    ``l2_random_seed7``          non-transactional path
``tb_l1_mshr``      ``l1m_random`` and six more  merging, full table, fills, Nack backoff, abort
                                                 with retries pending, drain wake, backpressure
library             ``fifo_random``,             the shared cells
                    ``arb_random``,
                    ``lfsr_period``,
                    ``rst_sync_timing``,
                    ``ram_views``
=================== ============================ ==================================================

3.2 Top-level tests
-------------------

The top-level tests run ``tb_top`` with the plusarg ``+test=<name>``. They are
listed below. The first five measure the targets of the specification.

===================== =========================================================================
Test                  Checks
===================== =========================================================================
``throughput``        load throughput target on a resident hit stream, half transactional
``commit_latency``    commit response latency for write sets from 0 lines to the whole L1
``abort_latency``     restart latency after explicit, conflict and capacity aborts with fills
                      outstanding
``snoop_latency``     first RSP flit of a conflicting forward within 8 cycles in mixed streams
``contention``        hot counter on 16 cores, a commit in every 4,000-cycle window
``smoke``             non-transactional loads and stores end to end on one core
``bank_transfer``     bank transfer workload, conserved total, serializability
``hot_counter``       hot counter workload, final count (``hot_counter_rw`` under requester-wins)
``zipf_mix``          Zipf-skewed key mix, serializability
``random``            random transactional and plain traffic on 16 cores, two seeds
``randinit``          the random test from a random initial state of every flop
``races``             directed meeting cases of Section 9 of the specification (planned)
``corner``            the five corner cases of Section 3.4 (planned)
``restart_window``    commands and transactional accesses between abort and restart
``registers``         register map, reset values, errors, counter saturation and clearing
``reset``             reset in mid-traffic, and a transfer on every port in the first cycle
                      allowed after reset
===================== =========================================================================

Every top-level test drives random backpressure on REQ and RSP and random
delays on SNP and DAT. The random tests run at least two seeds.

3.3 Directed tests
------------------

The directed testbench ``tb_directed`` drives one subsystem through a scripted
fabric agent and core and APB drivers, so a race can be set up cycle by cycle.
Each design review case gets a scenario there, named after its row (for
instance ``dr1_committed_increment`` for DR-1).

3.4 Corner cases
----------------

The following corner cases are run as directed sequences in ``corner``.

- A Nack whose level underflows, with the Nacker at level 0 and with
  ``INIT_LEVEL`` at 0.
- A request in flight that carries a stale level after its sender's level
  changed.
- Two stalled transactions at equal level, both orders of core ID.
- An abort while one L1 MSHR entry waits to retry and another has a fill
  arriving.
- An L2 capacity eviction of a read-set line during a stall.

4. Cover Points
===============

The cover points are listed below. Each is a concurrent cover property in a
checker module or a counter in the reference model, and every one must be hit
by the regression.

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
``CauseConflictNtx``.

6. Formal Properties
====================

The properties below are proved by SymbiYosys on reduced controllers and
each is also written as concurrent SVA in the bound checker module of its
unit, so simulation checks it too. A bounded proof states its depth.

============================================ =========================== ==========================
Property                                     Harness                     Status
============================================ =========================== ==========================
Nack edges point from lower to higher rank   CRU                         proved, abc pdr
A stalled level never rises                  CRU                         proved, abc pdr
At most one CRU event per cycle              CRU                         proved, abc pdr
No wait-for cycle of two or three cores      three CRUs on one fabric    harness written, abc pdr
No core reads a write-set line before commit snoop handler, tiny caches  bounded, depth 24, in work
No Nacked request is lost or duplicated      L1 MSHRs with backoff       planned
An abort leaves no speculative data visible  abort engine, reduced L1    proved, abc pdr
============================================ =========================== ==========================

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

Both configurations were run by ``make model`` with no error found. The
mixed configuration explored 3,213,693 states in 115 s and the configuration
of three transactional cores 4,008,539 states in 146 s. The model was also run
on copies with deliberate faults. A Nack that leaves a kept Upgrade copy
readable (second review case 2) broke the single-writer invariant. A staller
whose level still rises while it is stalled was not caught: the freeze rule
matters only for a chain of four transactions, which three cores with one
transaction each cannot form. That rule is proved instead by the formal
harnesses of the conflict resolution unit (Section 6).

A second model, of the L2 and snoop pipelines cycle by cycle with their
tables and only the stalls and bypasses of the architecture, is planned. Each
counterexample found by either model becomes a directed test.

8. Status
=========

The state of each part of the plan is listed below.

=============================== ==================================================
Part                            State
=============================== ==================================================
Unit tests                      a testbench per unit, all 25 tests of the
                                last full run passed under both simulators
Reference model and home model  in progress
Directed tests                  27 scenarios, 21 pass under the simulator
                                (seed 1), the rest are known issues
Top-level tests                 ``tb_top`` in progress
Workload cases                  generator in progress
Formal proofs                   CRU and abort proved, two in work, one planned
Message model                   both configurations pass (``make model``)
Pipeline model                  planned
Coverage                        not yet run
=============================== ==================================================
