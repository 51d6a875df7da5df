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
- ``hot_counter_rw@verilator``: not rerun after the L1 drain fix of WR-14 (design review), because the 16-subsystem Verilator build did not finish on the loaded machine. Before it, core 1 read the fallback lock word (0x70000) as 7 at cycle 176142 where the reference model expects 0, the symptom of WR-14 (a release store kept out of the L1 by readers of its line), which was diagnosed in ``zipf_mix`` under the simulator. The test passes under the simulator on this revision
- ``snoop_random_seed4``: a conflicting forward that aborts this core, for a line held M in the L1 without W, leaves its first RSP flit 12 cycles after SNP acceptance in a stream of one SNP per cycle, against the limit of 8, because its answer needs the L1 act, which waits behind the acts of earlier snoops. The L1 probe takes acts in look order and one act with a line read at a time, so behind two forwards of M lines the answer leaves 12 cycles after its SNP. Its act can go first only with the probe locks freed out of order and the act naming its lock, which was not built. Conflicting forwards answered with a Nack stay within 7 cycles
- ``snoop_random_seed7``: a conflicting forward that aborts this core leaves its first RSP flit 9 cycles after SNP acceptance, because its lookup waits two cycles behind earlier lookups and its answer then waits for the two beats of a data answer already on RSP
- ``layout_random@verilator``: the conflict model saw a conflicting FwdGetX (core 10, line 0x1008, accepted in cycle 24893) answered with AckData 11 cycles after acceptance, against the limit of 8, in the layout build with the RAM macro models; the late answer of a conflicting forward that needs data is the fault of ``snoop_random_seed4``, and the test passes under the simulator
- ``zipf_mix@verilator``: not rerun after the L1 drain fix of WR-14 and the conflict model's retry count, because the 16-subsystem Verilator build did not finish on the loaded machine. Before them the test failed under Verilator on ``RETRIES`` (core 9 read 2, the model allowed 3 to 29), the model fault fixed with the retry count. The test passes under the simulator on this revision
- ``bank_transfer_seed3@verilator``: not run under Verilator. Under the simulator subsystem 8 answered a conflicting FwdGetX of a write-set line with a Nack 10 cycles after SNP acceptance, against the limit of 8, the line's Grant having come 22 cycles and its CompAck 12 cycles before the SNP. On the revision with the L1 drain hold (WR-14) and the conflict model's rule for write-set Nacks after a fill the test passes under the simulator, with 16 forwards timed and the worst at 5 cycles. Which revision showed the 10-cycle Nack, and whether it was a forward waiting for the L1 fill of a missed drain, was not traced
- ``random_seed1``: under the simulator, with the timing changed by the L1 drain hold (WR-14), subsystem 6 raises the restart of a lost plain conflict (``CauseConflictNtx``) in cycle 1872, 26 cycles after the last DAT flit (cycle 1846), against the 24 cycles of Section 4.5 of the Interface Specification. That flit is the Grant of the aborted transaction's drain miss, whose CompAck left 18 cycles later, behind two snoops of the subsystem, and whose L1 install followed 9 cycles after that; the hold itself started only after the install. It is the restart-latency fault of ``random_seed12``. The same tree without the hold passes; not run under Verilator
- ``random_seed12``: under the simulator subsystem 6 raises the restart of a lost plain conflict (``CauseConflictNtx``) 26 cycles after its SNP answer, which leaves after the abort point, and 38 cycles after its last DAT flit, against the 24 cycles of Section 4.5 of the Interface Specification; not run under Verilator
- ``randinit_seed12``: the failure of ``random_seed12``, at the same cycles. Its line carries no ``random_init``, so under the simulator the test starts from unknown values rather than random ones and runs as ``random_seed12``; not run under Verilator
- run time: on this 8-core machine the C++ of each 16-subsystem Verilator model with coverage (about 180 MB, compiled at -O1) took about 12 minutes after its conversion, and ``make test`` took about 31 minutes, its last run being ``hot_counter_rw`` under Verilator, about 10 minutes on its own; the time of ``.ci/run`` on a 2-core machine was not measured
- coverage: ``make coverage`` did not run to its end in this revision's full run, which was stopped after ``make test``. Its script, run over the data that run left (unit and directed tests) and the top-level data of the run before on the same RTL, measured 99.9 % of lines (2,604 of 2,607), 99.5 % of branches (1,109 of 1,115) and 114 of 114 cover bins hit
- mutants: none open. ``make mutants`` killed all 30 rows on the last RTL, and every unit's rows now run in CI
- coverage: the cover groups of CP-1, CP-7, CP-10 to CP-14 and CP-17 to CP-22 and the depth-0 rows of CP-2 were hit in every bin by the unit and directed tests alone (``dv/cover/coverage.py --filter``), but ``make coverage`` has not been run over the whole suite with them, so the target itself has not been seen to pass
- feature: place and route of the layout build (make pnr) and equivalence of the routed netlist: not yet built
- feature: gate-level simulation of the synthesized netlist from unknown state: not yet built

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- the L1 MSHRs, the store buffer and the snoop handler still compare 8-bit epochs, so the rule that work waiting from an earlier use of an epoch value never counts as current rests on that work not waiting across 256 epochs. For the L1 MSHRs the restart waits for every transactional fill of an ended epoch, which bounds it; the store buffer and the snoop handler were not checked (found by reading, not run)
- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is never a certain member, and a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and does not predict capacity aborts; the Nack-received, retry and stall counters are therefore checked against a range
- the timing of ``make synth`` is taken before placement, with an ideal clock and wires by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period; aimed at the full period the same RTL missed by 205 ps at full size in the backoff delay into the L1 MSHR, whose adders were then built as ripple chains, so the margin after layout is not shown
- a coverage waiver names its RTL lines by their text, so an edit of a waived line makes ``make coverage`` stop on a waiver it cannot place, and a new point added inside a waived range is waived with it
- the L1 and store buffer testbench fails with ``+test=random +probes=30 +lines=24 +tx_stores=70`` at seeds 8 and 29 (a clean-copy push taken at once after a probe although the probe took the line), on this revision and on the one before the probe act fix; not diagnosed, and these seeds are not in the test list
- the restart limit of Section 4.5 of the Interface Specification holds only while few fills wait ahead of the aborted transaction's last fill: the L1 installs one line every five cycles, more with a victim, and the restart waits for every fill of the ended epoch, so with about three or more other fills queued in the L2 fill queue when the last DAT flit is accepted the restart can come later than 24 cycles after it (found by reading, not run). ``abort_l1_capacity_fill_in_flight``, with three other fills ahead and one victim, measures exactly 24 cycles under the simulator
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
