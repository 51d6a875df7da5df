=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- ``dr8_outstanding_peak``: 31 fabric requests outstanding at the peak (15 GetS, 16 GetX) where 32 are expected when loads and stores start together. The first store drains at once, misses, and holds one of the 16 L1 miss entries while its request waits in the L2 behind the ownership request of its line, so one load miss is refused. The Interface Specification does not make 31 the peak: the drain could wait in the store buffer until the ownership request of its store has ended, but the L2 does not report that end to the store buffer. With the loads issued first, ``dr8_outstanding_loads_first`` reaches 32
- ``hot_counter_rw@verilator``: the hot counter under the requester-wins policy took 861 s under Verilator against the runner's 900 s wall-clock limit (the simulator finishes it in about 60 s), with the C++ of the model compiled unoptimized. The run-time code is now compiled at -O1, but the test has not been run again on this revision, so it stays listed until a run shows it well inside the limit
- ``snoop_random_seed4``: a conflicting forward that aborts this core, for a line held M in the L1 without W, leaves its first RSP flit 12 cycles after SNP acceptance in a stream of one SNP per cycle, against the limit of 8, because its answer needs the L1 act, which waits behind the acts of earlier snoops. Conflicting forwards answered with a Nack stay within 7 cycles
- ``snoop_random_seed7``: a conflicting forward that aborts this core leaves its first RSP flit 9 cycles after SNP acceptance, because its lookup waits two cycles behind earlier lookups and its answer then waits for the two beats of a data answer already on RSP
- ``bank_transfer``: a transactional load of the fallback lock word, answered while the core's own plain store of that word was still in the store buffer, leaves the line out of the read set, so a later Inv is answered Ack without a conflict decision and the transaction commits (seed 1, subsystem 3), and the fallback lock does not exclude that transaction. In the same run a conflicting FwdGetX of a write-set line granted 16 cycles earlier is answered Nack 11 cycles after its acceptance (subsystem 0, cycle 898), against the 8 cycles of Section 12, unless the Grant's L1 update takes longer than the model's 16-cycle settling rule assumes
- ``randinit``: the read-set fault of ``bank_transfer`` (subsystem 1), and a restart raised 25 cycles after the last DAT flit of a fill of the transaction it aborted, where Section 4.5 of the Interface Specification allows 24 (subsystem 11, a lost conflict with a load miss in flight)
- ``random_seed3``: the same two faults as ``randinit``, which runs the same traffic (subsystems 1 and 11)
- ``reset_seed1``: the read-set fault of ``bank_transfer`` met by a FwdGetX (subsystem 12, after the reset)
- ``l2_grant_after_abort@verilator``: passes under the simulator, but the Verilator model of the directed testbench was not built on this revision in the time given to it, so the test has not yet run under Verilator
- ``reset_seed2``: the read-set fault of ``bank_transfer`` (subsystem 7). The test passes under the simulator on this revision, but it has not been run under Verilator since, so it stays listed
- ``abort_l1_capacity_fill_in_flight``: with the Data of the held misses accepted 3 to 4 cycles before an L1 capacity abort point, the restart is raised 28 cycles (29 under the simulator) after the abort point, against the limit of 24
- ``abort_l2_capacity_fill_in_flight``: under Verilator a transactional load whose L2 hit fill runs across an L2 capacity abort is answered ``LdOk`` one cycle after the abort point, where ``LdAborted`` is required. The simulator's timing answers it ``LdAborted`` and passes
- run time: the C++ of the 16-subsystem Verilator model with coverage (about 180 MB) took 28 minutes to compile at -O1 with two jobs on a machine shared with other builds (built by hand with the flags of ``make test``), and the Verilator run times of the top-level tests at -O1 were not measured, so the time of ``.ci/run`` on a 2-core machine is not known
- feature: cover points CP-1, CP-7, CP-10 to CP-14 and CP-17 to CP-22 of the verification plan, and COMMIT and ABORT at depth 0 of CP-2: not yet built as cover groups
- coverage: ``make coverage`` has not yet been run over the whole suite, because the 16-subsystem Verilator model with coverage and C++ optimization was not built on the shared machine in the time given to it. Over the unit and directed tests alone its script measured 99.7 % of lines and 99.2 % of branches with every cover bin hit or waived, so the top-level tests can only add to it, but the target itself has not passed yet
- ``zipf_mix``: fails under the simulator at seed 1 if the abort and commit engine raises the restart in the cycle of the last install of an aborted transaction, a cycle earlier than it does now, and passes as the design stands. The failure is the one seen before on other revisions: core 6 reads the fallback lock word as 0x10 (cycle 9268) where the reference model expects 0, and earlier (cycle 984) core 7 answers an Inv with a Nack at level 33 in a transaction that began at level 32, where the conflict model allows only 32. The cause was not diagnosed, so an ordering or data fault is still open behind the timing
- ``abort_conflict_tx@verilator``: the restart of an abort by a lost snoop conflict, with the Data of the held misses within 3 cycles of the SNP, is raised 24 cycles after the last DAT flit under the simulator, the limit. Under Verilator it was a cycle later than under the simulator before the L1 MSHR change, so it is expected at 25 against 24 (not run on this revision)
- ``abort_fallback_lock@verilator``: the same case after a plain Inv, 24 cycles under the simulator and not run under Verilator on this revision
- ``l1m_random``: every ``tb_l1_mshr`` test but ``l1m_backpressure`` fails its retry check (a retry 1 to 3 cycles before the delay the testbench expects, or ``l1m_backoff_growth`` off its exact cycle). The L1 MSHRs load the retry count from the delay registered in the cycle before the Nack reaches the entry, while the growth step of that delay is taken from the Nacked entry only in the Nack cycle, so the delay used belongs to the step of the cycle before (found by reading, not fixed)
- ``l1m_full``: the retry delay fault of ``l1m_random``
- ``l1m_merge``: the retry delay fault of ``l1m_random``
- ``l1m_nack_backoff``: the retry delay fault of ``l1m_random``
- ``l1m_abort_retry``: the retry delay fault of ``l1m_random``
- ``l1m_drain_wake``: the retry delay fault of ``l1m_random``
- ``l1m_backoff_growth``: the retry delay fault of ``l1m_random``
- ``l1m_drain_merge``: the retry delay fault of ``l1m_random``
- mutants: every drawn fault is killed by its test. M09 and M10 in the L1 fill victim choice are killed by ``l1sb_victim``, and M24 (no clean-copy push) by ``l1sb_push``, which took over from ``l1_pipe_random_tx`` when that test stopped killing it on this revision. ``dv/mutants/run.py --units l1_pipe,store_buffer`` killed the other 7 rows of those units, and M24 was killed by ``l1sb_push`` on a copy outside the script. Every row of the L2 units (``l2``, ``l2_mshr``) is killed (``dv/mutants/run.py --units l2,l2_mshr``, 15 of 15), and M27 of the L1 MSHRs is killed by ``l1m_drain_merge``. The ``l1_pipe`` unit is not yet among the units that CI runs
- feature: place and route of the layout build (make pnr) and equivalence of the routed netlist: not yet built
- feature: gate-level simulation of the synthesized netlist from unknown state: not yet built

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- the L1 MSHRs, the store buffer and the snoop handler still compare 8-bit epochs, so the rule that work waiting from an earlier use of an epoch value never counts as current rests on that work not waiting across 256 epochs. For the L1 MSHRs the restart waits for every transactional fill of an ended epoch, which bounds it; the store buffer and the snoop handler were not checked (found by reading, not run)
- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is never a certain member, and a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and does not predict capacity aborts; the Nack-received, retry and stall counters are therefore checked against a range
- ``RETRIES`` reads below the conflict model's low bound in ``bank_transfer`` run with the simulator's seed 2 (subsystem 8 reads 0, at least 1 expected) and seed 3 (subsystem 6 reads 5, at least 6 expected). The runner sets the simulator's seed to 1, so no line of ``dv/top/tests.list`` repeats it, and whether the model's bound or the counter is wrong was not diagnosed
- ``zipf_mix`` failed once under Verilator on an earlier revision (core 6 read the fallback lock word as 0x10, the value core 15 wrote when it took the lock, where the reference model expected 0 after the release); it passes under both simulators on this revision, and the cause was not diagnosed
- the timing of ``make synth`` is taken before placement, with an ideal clock and wires by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period; aimed at the full period the same RTL missed by 205 ps at full size in the backoff delay into the L1 MSHR, whose adders were then built as ripple chains, so the margin after layout is not shown
- a coverage waiver names its RTL lines by their text, so an edit of a waived line makes ``make coverage`` stop on a waiver it cannot place, and a new point added inside a waived range is waived with it
- the L1 and store buffer testbench fails with ``+test=random +probes=30 +lines=24 +tx_stores=70`` at seeds 8 and 29 (a clean-copy push taken at once after a probe although the probe took the line), on this revision and on the one before the probe act fix; not diagnosed, and these seeds are not in the test list
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
