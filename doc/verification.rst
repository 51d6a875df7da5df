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
test, and every test runs under both simulators. There are 51 unit tests.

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
                    ``cru_rules_seed4``              six cases, the requester rules and the event order
``tb_backoff``      ``backoff_bounds_counters``      retry delay within the bounds, stall and
                                                     futile-stall counts
``tb_apb_regs``     ``apb_regs_seed1``,              reset values, access, unmapped errors, counter
                    ``apb_regs_seed9``               saturation and clearing
``tb_store_buffer`` ``sb_random``,                   program order, byte forwarding across the wrap,
                    ``sb_forward_wrap``,             drain resend, abort drops, miss wake
                    ``sb_forward_bytes``,
                    ``sb_abort_mix``,
                    ``sb_miss_wake``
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
``tb_l1_mshr``      ``l1m_random``, ``l1m_full``,    merging, full table, fills, Nack backoff, abort
                    ``l1m_merge``,                   with retries pending, drain wake, backpressure
                    ``l1m_nack_backoff``,
                    ``l1m_abort_retry``,
                    ``l1m_drain_wake``,
                    ``l1m_backpressure``
``tb_l2_snoop``     ``l2_random``, ``l2_random_tx``, L2 pipeline and snoop handler, transactional
                    ``l2_random_reset``,             snoops, reset in traffic from a random state,
                    ``l2_random_pressure``,          traffic on one set, the design review cases
                    ``l2_directed``                  DR-1 to DR-10 at unit level, one SNP per cycle
``tb_l2_mshr``      ``l2m_mixed``, ``l2m_sparse``,   request and writeback entries, REQ fields, Nacks,
                    ``l2m_contended``,               stale Puts, DAT stalls, random initial state
                    ``l2m_nack_heavy``,
                    ``l2m_random_init``
library             ``fifo_random``,                 the shared cells
                    ``arb_random``,
                    ``lfsr_period``,
                    ``rst_sync_timing``,
                    ``ram_views``
=================== ================================ ==================================================

3.2 Top-level tests
-------------------

The top-level tests run ``tb_top`` with the plusarg ``+test=<name>`` and a
fixed ``+seed``. They are listed below. The five tests from ``contention`` to
``snoop_latency`` measure the targets of the specification.

==================== =========================================================================
Test                 Checks
==================== =========================================================================
``smoke``            non-transactional loads and stores end to end on one core
``random_seed1``,    random transactional and plain traffic on 16 cores
``random_seed2``
``randinit``         the random test from a random initial state of every flop
``reset_seed1``,     reset in mid-traffic, and a transfer on every port in the first cycle
``reset_seed2``      allowed after reset
``registers``        register map, reset values, errors, counter saturation and clearing
``restart_window``   commands and transactional accesses between abort and restart
``unused_op``        command op value 3 inside and outside a transaction
``bank_transfer``    bank transfer workload, conserved total, serializability
``hot_counter``      hot counter workload, final count
``hot_counter_rw``   hot counter workload under the requester-wins policy (``+policy=0``)
``zipf_mix``         Zipf-skewed key mix, serializability
``contention``       hot counter on 16 cores, a commit in every 4,000-cycle window
``throughput``       load throughput target on a resident hit stream, half transactional
``commit_latency``   commit response latency for write sets from 0 lines to the whole L1
``abort_latency``    restart latency after explicit, conflict and capacity aborts with fills
                     outstanding
``snoop_latency``    first RSP flit of a conflicting forward answered with a Nack within 8
                     cycles in mixed streams
==================== =========================================================================

Every top-level test drives random backpressure on REQ and RSP and random
delays on SNP and DAT. The meeting cases of Section 9 of the specification
and the corner cases of Section 3.4 are run in ``tb_directed`` instead.

3.3 Directed tests
------------------

The directed testbench ``tb_directed`` drives one subsystem through a scripted
fabric agent and core and APB drivers, so a race can be set up cycle by cycle.
Each design review case has a scenario there, named after its row (for
instance ``dr1_committed_increment`` for DR-1). Most scenarios sweep the
offset between the two racing events over several cycles. The 28 tests of
``dv/directed/tests.list`` are listed below.

=============================================== ==================================================
Tests                                           Case
=============================================== ==================================================
``dr1_committed_increment``                     DR-1
``dr2_capacity_abort_forward``                  DR-2, also with REQ and RSP stalls of 30 %
``dr3_push_vs_fwdgets``                         DR-3
``dr4_commit_vs_snoop``                         DR-4, also with stalls
``dr5_rset_victim_abort``                       DR-5
``dr6_upgrade_grant``, ``dr6_upgrade_data``     DR-6, the data variant also with stalls
``dr6_upgrade_nack``                            SR-2
``dr7_txload_vs_inv``, ``dr7_l2_fill_vs_inv``   DR-7, load in the pipeline and L2 fill in flight
``dr8_outstanding_peak``                        DR-8
``dr10_conflict_latency``                       DR-10
``sr1_drain_vs_fwdgetx``                        SR-1, also with stalls
``sr3_snoop_waits_fill``                        SR-3, also with stalls
``sr4_nested_begin_abort``                      SR-4
``sr5_conflict_data_latency``                   SR-5
``corner_nack_underflow`` and four more         the corner cases of Section 3.4
``reset_mid_traffic``, ``reset_first_access``   reset in traffic, first access after the sweep
=============================================== ==================================================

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

4. Coverage
===========

4.1 Line and branch coverage
----------------------------

Every Verilator model that ``make test`` builds carries line and branch
coverage and the cover groups of Section 4.2, and each Verilator run leaves
its coverage data with the digest of its sources. ``make coverage`` merges
the data of every unit, directed and top-level test and fails if a test left
none or if its sources changed since it ran, so no test is run twice. It
counts the lines and branches of ``rtl/`` except the bound checkers
(``*_chk.sv``) and the macro models (``rtl/lib/macros``). A branch is each arm
of an ``if``, each case item and each side of a conditional operator. Every
other exclusion is a line of ``dv/cover/waivers.txt`` with its reason. The
target fails below 90 % of the lines or below 90 % of the branches, and
reports both per unit.

``make coverage`` has not yet been run over the whole suite, because the
16-subsystem model was not built with coverage in the time given. The figures
below are those of its script (``dv/cover/coverage.py``) over the Verilator
runs of the 82 unit and directed tests of ``make test`` (seed 1), without the
18 top-level tests. ``dr8_outstanding_peak`` failed as listed in the known
issues and left no data. Every cover bin that is not waived was hit.

============== =============== ========== =============== ==========
Unit           Lines           Line %     Branches        Branch %
============== =============== ========== =============== ==========
abort_commit   101 of 101      100.0      48 of 48        100.0
apb_regs       75 of 76        98.7       35 of 36        97.2
backoff        37 of 37        100.0      21 of 21        100.0
core_port      90 of 90        100.0      48 of 48        100.0
cru            114 of 114      100.0      47 of 47        100.0
l1_mshr        267 of 267      100.0      107 of 107      100.0
l1_pipe        576 of 578      99.7       242 of 244      99.2
l2_mshr        232 of 232      100.0      100 of 100      100.0
l2_pipe        471 of 476      98.9       178 of 183      97.3
lib            58 of 58        100.0      47 of 47        100.0
snoop          318 of 318      100.0      116 of 116      100.0
store_buffer   146 of 146      100.0      59 of 59        100.0
top            12 of 12        100.0      0 of 0          none
Total          2,497 of 2,505  99.7       1,048 of 1,056  99.2
============== =============== ========== =============== ==========

The points still missed are an L1 fill that finds its line locked by a probe
and a fill of a leaving line, the choice of a tracked L2 victim and its
capacity abort, one snoop update branch of the L2 pipeline, and counter
saturation in the register block.

4.2 Cover groups
----------------

The cover points are SystemVerilog cover groups with plain crosses in
``dv/cover``. A cover module is bound to each unit by the testbenches, and
every module samples one shared instance of each group, because the coverage
file keeps the counts of only one instance per group. The groups are
collected under Verilator's user coverage, and ``make coverage`` reads the
hit count of every bin from the merged coverage file. Every bin must be hit
by the regression or be waived with its reason. The groups are listed below.

==================== ======================================================== ==========
Group                Bins                                                     Plan point
==================== ======================================================== ==========
``resolution_cg``    receiver case 1, 2, 3, 3b, 4, 5 and 6 crossed with the   CP-4, CP-5
                     policy and with the receiver stalled or running, and
                     crossed with the outcome (Nack or abort)
``requester_cg``     each requester rule row, the two underflow rows apart    CP-6
``abort_cg``         abort causes 1 to 8                                      CP-3
``snoop_cg``         FwdGetS, FwdGetX and Inv crossed with the L1 state, and  CP-9
                     crossed with the R and W bits of the line
``event_cg``         level saturated at 63, the five corner cases of Section  CP-2 (BEGIN
                     3.4, depth 15, nesting overflow, all 16 L1 MSHRs, all    at depth 15),
                     32 L2 MSHRs, all 8 writeback entries, a full store       CP-5, CP-16
                     buffer and a full load queue
``race_cg``          the races DR-1 to DR-8, DR-10 and SR-1 to SR-5 of the    CP-8, CP-9
                     design review
==================== ======================================================== ==========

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
======================= ===================================================================

The plan's cover points are listed below. Points without a group are not yet
collected and are listed in ``doc/known_issues.rst``.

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
No Nacked request is lost or duplicated      two L1 MSHR entries with an L2 proved, abc pdr
                                             and pipeline environment
An abort leaves no speculative data visible  abort engine, reduced L1       proved, abc pdr
============================================ ============================== ==============================

The wait-for proof leaves the delay from a Nack to the L1 MSHRs' stall free.
It relies on the L2 MSHRs' pending mark, which holds the stall from the
Nack's intake on DAT until the pipeline has passed the Nack on. With that mark
tied low the proof fails at step 8.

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

A second model (``model/pipeline.m``) follows the L2 and snoop pipelines
cycle by cycle, with the L1 probe, drain and fill paths, one L1 set and one L2
set of two lines each. ``make model`` runs it in two configurations: two lines
with two accesses and one request of another core per round, and three lines
with three accesses and none. They explored 335,166 and 819,431 states in 38 s
and 94 s with no error. It has given two cases, written up in
``dv/tests/cases``. In the first, a clean-copy push answered in the cycle the
L2 takes it was lost by the drain. The RTL takes that answer, so the model was
corrected to match, and ``l1_pipe_push`` and ``dr3_push_vs_fwdgets`` cover
it. In the second, a fill victim is chosen in the cycle a transactional store
passes D1, which the design avoids by holding the drains of that set. Two
deliberate faults were caught by the model: the probe lock dropped against
the drain, and a tracked bit set without the epoch check.

The pipeline model leaves out the ownership requests of the store buffer, the
second load port and the depths of the load queue and store buffer (one load
and one store are in flight), all but one L1 MSHR per line and one writeback
entry, the RSP beats, the L2 recent-use bits (a tie between victims goes
either way), the CRU levels (a decision is Nack or abort by free choice),
backoff timing, restart, reset and the sweep. Other cores are abstract, and
each round runs one transaction from a cold start. It also predates two later
changes of the snoop handler: lookup passes ahead of update passes, and early
data answers of forwards whose L1 copy was not M.

8. Status
=========

The state of each part of the plan is listed below.

=============================== ====================================================
Part                            State
=============================== ====================================================
Unit tests                      12 testbenches with 51 tests
Reference model and home model  written (``dv/model``, ``dv/lib``), used by
                                ``tb_top``
Directed tests                  28 tests, 24 pass under both simulators (seed 1),
                                and the other 4 are known issues
Top-level tests                 ``tb_top`` with 18 tests. In the latest run under
                                the simulator ``hot_counter_rw`` stopped at the
                                watchdog after 29 commits. ``throughput``
                                measured 1.984 loads per cycle,
                                ``commit_latency`` 2 cycles, ``abort_latency``
                                5 cycles from the ABORT and ``snoop_latency`` 4
                                cycles for a Nack answer.
Workload cases                  generated (``dv/tests/gen_workloads.py``)
Formal proofs                   six proved, one bounded
Message model                   both configurations pass (``make model``)
Pipeline model                  both configurations pass (``make model``)
Mutation runs                   draw and run scripts written, no table yet
Coverage                        99.7 % of lines and 99.2 % of branches over
                                the unit and directed tests, every cover bin
                                hit or waived; not yet run with the top-level
                                tests (Section 4.1)
=============================== ====================================================
