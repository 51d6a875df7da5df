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
- ``zipf_mix``: fails under the simulator at seed 1 on this revision, as it once did under Verilator on an earlier one: core 6 reads the fallback lock word as 0x10 at cycle 10715 where the reference model expects 0 after core 15's release. In the trace core 15 answers core 6's FwdGetS with AckData 0x10 between the Grant of its Upgrade and a second Upgrade of the same line. The test passes with either the growing retry delay or the forwarding fix of design review WR-5 taken out, which only moves the timing, so the cause is open
- ``hot_counter_rw@verilator``: the hot counter under the requester-wins policy took 861 s under Verilator against the runner's 900 s wall-clock limit (the simulator finishes it in about 60 s), with the C++ of the model compiled unoptimized. The run-time code is now compiled at -O1, but the test has not been run again on this revision, so it stays listed until a run shows it well inside the limit
- ``abort_conflict_tx``: the restart of an abort by a lost snoop conflict is raised 26 cycles (25 under the simulator) after the later of the abort point and the last DAT flit, against the limit of 24, when the Data of the transaction's held misses arrives within 3 cycles of the SNP. With the Data 12 cycles later (``abort_conflict_tx_late_fill``) it takes 16, and every other cause takes 16 to 23
- ``abort_fallback_lock``: the same late restart after a plain Inv aborts the transaction that read the lock line, 26 cycles (25 under the simulator) against 24
- ``snoop_random_seed4``: a conflicting forward that aborts this core, for a line held M in the L1 without W, leaves its first RSP flit 12 cycles after SNP acceptance in a stream of one SNP per cycle, against the limit of 8, because its answer needs the L1 act, which waits behind the acts of earlier snoops. Conflicting forwards answered with a Nack stay within 7 cycles
- ``snoop_random_seed7``: a conflicting forward that aborts this core leaves its first RSP flit 9 cycles after SNP acceptance, because its lookup waits two cycles behind earlier lookups and its answer then waits for the two beats of a data answer already on RSP
- ``bank_transfer``: a transactional load of the fallback lock word, answered while the core's own plain store of that word was still in the store buffer, leaves the line out of the read set, so a later Inv is answered Ack without a conflict decision and the transaction commits (seed 1, subsystem 3), and the fallback lock does not exclude that transaction. In the same run a conflicting FwdGetX of a write-set line granted 16 cycles earlier is answered Nack 11 cycles after its acceptance (subsystem 0, cycle 898), against the 8 cycles of Section 12, unless the Grant's L1 update takes longer than the model's 16-cycle settling rule assumes
- ``randinit``: the read-set fault of ``bank_transfer`` (subsystem 1), and a restart raised 25 cycles after the last DAT flit of a fill of the transaction it aborted, where Section 4.5 of the Interface Specification allows 24 (subsystem 11, a lost conflict with a load miss in flight)
- ``l1sb_random_dense``: a plain store written into a W line in the commit cycle joins the write set after the commit has cleared it, so W stays set with no transaction active and the L1 checker's ``no_set_bits_outside_tx`` fails; a later abort would invalidate a committed line
- ``l1sb_probe_victim``: a probe look locks a line, the line is chosen and taken as a fill's victim, and the probe act then invalidates or downgrades the new line that the fill installs in the same way (seen under Verilator; the simulator's random stream does not reach it)
- ``random_seed3``: the same two faults as ``randinit``, which runs the same traffic (subsystems 1 and 11)
- ``reset_seed1``: the read-set fault of ``bank_transfer`` met by a FwdGetX (subsystem 12, after the reset)
- ``reset_seed2``: the read-set fault of ``bank_transfer`` (subsystem 7), and a FwdGetS answered Ack by a subsystem that the home records as owner after a Grant to the Upgrade of an aborted transaction (subsystem 7)
- ``abort_l1_capacity_fill_in_flight``: with the Data of the held misses accepted 3 to 4 cycles before an L1 capacity abort point, the restart is raised 28 cycles (29 under the simulator) after the abort point, against the limit of 24
- ``abort_l2_capacity_fill_in_flight``: under Verilator a transactional load whose L2 hit fill runs across an L2 capacity abort is answered ``LdOk`` one cycle after the abort point, where ``LdAborted`` is required. The simulator's timing answers it ``LdAborted`` and passes
- run time: the C++ of the 16-subsystem Verilator model with coverage (about 180 MB) took 28 minutes to compile at -O1 with two jobs on a machine shared with other builds (built by hand with the flags of ``make test``), and the Verilator run times of the top-level tests at -O1 were not measured, so the time of ``.ci/run`` on a 2-core machine is not known
- coverage: ``make coverage`` has not yet been run over the whole suite, because the 16-subsystem Verilator model with coverage and C++ optimization was not built on the shared machine in the time given to it. Over the unit and directed tests alone its script measured 99.7 % of lines and 99.2 % of branches with every cover bin hit or waived, so the top-level tests can only add to it, but the target itself has not passed yet
- mutants: every drawn fault is killed by its test. M09 and M10 in the L1 fill victim choice are killed by ``l1sb_victim``, and M24 (no clean-copy push) by ``l1sb_push``, which took over from ``l1_pipe_random_tx`` when that test stopped killing it on this revision. ``dv/mutants/run.py --units l1_pipe,store_buffer`` killed the other 7 rows of those units, and M24 was killed by ``l1sb_push`` on a copy outside the script. Every row of the L2 units (``l2``, ``l2_mshr``) is killed (``dv/mutants/run.py --units l2,l2_mshr``, 15 of 15), and M27 of the L1 MSHRs is killed by ``l1m_drain_merge``. The ``l1_pipe`` unit is not yet among the units that CI runs
- coverage: the cover groups of CP-1, CP-7, CP-10 to CP-14 and CP-17 to CP-22 and the depth-0 rows of CP-2 have been run with coverage only by ``core_port_random``, ``cru_rules_seed1``, ``apb_regs_seed1``, ``sb_random``, ``l2s_random``, ``l2s_directed`` and ``l1sb_random`` (``dv/cover/coverage.py --filter``). Those hit every command row, seven of the ten pairs of ``order_cg``, the Upgrade served as GetX, a forward that meets a PutM, the SNP held for an answer slot, a transactional load and a transactional store outside a transaction, counter saturation, a clear in an event cycle, and unmapped and misaligned APB accesses. Not yet seen hit are the pairs abort and commit, abort and begin, and commit and begin (the CRU testbench never offers two of those together), a forward that meets a PutE, the Grant to a kept Upgrade line, both Nack relay bins of the home model, a plain store into a W line (which ``l1sb_random_dense`` reaches but, failing, leaves no data), and every bin of ``fabric_cg`` and ``reset_cg``, which are bound to the top level and need the directed or top-level tests. ``make coverage`` will fail on any of these that the full suite does not hit
- feature: place and route of the layout build (make pnr) and equivalence of the routed netlist: not yet built
- feature: gate-level simulation of the synthesized netlist from unknown state: not yet built

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- a probe act applies to the way recorded at its look, so when a fill takes the looked line as its victim in the look cycle and installs another line in that way before the act, the act invalidates or downgrades the new line (seen by the L1 pipeline testbench of another branch, not fixed: clearing the lock's hit when the victim leaves also needs the L2 to order that victim against the snoop)
- the L1 MSHRs, the store buffer and the snoop handler still compare 8-bit epochs, so the rule that work waiting from an earlier use of an epoch value never counts as current rests on that work not waiting across 256 epochs. For the L1 MSHRs the restart waits for every transactional fill of an ended epoch, which bounds it; the store buffer and the snoop handler were not checked (found by reading, not run)
- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is never a certain member, and a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and does not predict capacity aborts; the Nack-received, retry and stall counters are therefore checked against a range
- ``RETRIES`` reads below the conflict model's low bound in ``bank_transfer`` run with the simulator's seed 2 (subsystem 8 reads 0, at least 1 expected) and seed 3 (subsystem 6 reads 5, at least 6 expected). The runner sets the simulator's seed to 1, so no line of ``dv/top/tests.list`` repeats it, and whether the model's bound or the counter is wrong was not diagnosed
- ``zipf_mix`` failed once under Verilator on an earlier revision (core 6 read the fallback lock word as 0x10, the value core 15 wrote when it took the lock, where the reference model expected 0 after the release); it passes under both simulators on this revision, and the cause was not diagnosed
- the timing of ``make synth`` is taken before placement, with an ideal clock and wires by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period; aimed at the full period the same RTL missed by 205 ps at full size in the backoff delay into the L1 MSHR, whose adders were then built as ripple chains, so the margin after layout is not shown
- a coverage waiver names its RTL lines by their text, so an edit of a waived line makes ``make coverage`` stop on a waiver it cannot place, and a new point added inside a waived range is waived with it
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
