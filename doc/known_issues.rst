=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- ``bank_transfer_seed3@verilator``: under Verilator core 1 answers a conflicting FwdGetS of line 0x3002 (accepted in cycle 348) with a Nack after 13 cycles, against the limit of 8 (``make test`` at the revision with the L1 drain hold and the probe act change). The test passes under the simulator. It is the fault of ``bank_transfer`` below
- ``bank_transfer``: under the simulator core 8 answers a conflicting FwdGetS of line 0x3004 (a write-set line, accepted in cycle 504) with a Nack after 10 cycles, against the limit of 8, two cycles after the Nack of line 0x300f, whose forward, accepted one cycle later, waited in the L1 probe for the missed drain of 0x300f (Section 9 of the Interface Specification, its Grant came in cycle 495). The stall of the 0x3004 forward behind it was not traced further. In the same run core 2 restarts with ``CauseNackOrder`` at cycle 723, which the conflict model does not allow there; that second point was not traced. The test passed before the drain hold and the probe act change were combined. Under Verilator the test fails first on a ``CauseNackOrder`` restart of core 3 (cycle 732) that the conflict model does not allow, the second point above
- ``zipf_mix_seed2@verilator``: under Verilator core 0 reads register 0x134 as 1 at cycle 7178 where the conflict model allows 2 to 3. It showed once the core models' fallback acquire window was made to grow, which moved the timing of this run; the test passes under the simulator, and whether the counter or the model's bound is wrong was not traced
- run time: ``.ci/run`` took 2,489 s on the CI machine in its last run before the present build settings. With them, its ``make test`` step took 53 minutes (208 minutes of CPU) on this 8-core machine, which other work kept at a load average of 30 to 45 throughout. In that run the ``tb_top.f`` model was built in 1,990 s (1,557 s of CPU), the ``tb_top_layout.f`` model in 2,226 s (1,793 s of CPU) and the directed testbench in 1,974 s (628 s of CPU), the longest run was ``random_seed3`` under the simulator (447 s), and ``hot_counter_rw`` under Verilator reached the runner's 900 s wall-clock limit while it was failing. With the core models' growing acquire window it passes under Verilator in 36 s when run alone. The later steps (``make elab formal mutants coverage``) were then run on their own on the same tree and took 13.5 minutes. The time of ``.ci/run`` on an unloaded machine and on a 2-core machine was not measured, and ``hot_counter_rw`` stays a single run, which splitting into parts would need testbench support for
- coverage: none open. ``make coverage``, run over the data of the last ``make test`` on the final RTL, passed with 99.9 % of lines (2,718 of 2,721), 99.5 % of branches (1,154 of 1,160) and 171 of 171 cover bins hit, the groups of every cover point of the verification plan included
- mutants: none open. ``make mutants`` killed all 30 rows on the final RTL, and every unit's rows run in CI
- feature: place and route of the layout build (make pnr) and equivalence of the routed netlist: not yet built
- feature: gate-level simulation of the synthesized netlist from unknown state: not yet built

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- the snoop handler still compares 8-bit epochs, so the rule that work waiting from an earlier use of an epoch value never counts as current rests on its snoop entries not waiting across 256 epochs. It was not checked (found by reading, not run). The L1 MSHRs and the store buffer mark ended work by flags instead
- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is never a certain member, and a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and does not predict capacity aborts; the Nack-received, retry and stall counters are therefore checked against a range
- the timing of ``make synth`` is taken before placement, with an ideal clock and wires by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period; aimed at the full period the same RTL missed by 205 ps at full size in the backoff delay into the L1 MSHR, whose adders were then built as ripple chains, so the margin after layout is not shown. The last run, on the final RTL, met 2.5 ns by 80.3 ps at full size (L2 P2 operation register into the snoop act register) and 59.2 ps at layout size, the run before the L2 same-set bypass by 79.0 ps and 111.0 ps, an earlier one by 8.5 ps and 23.7 ps, and a path can move by tens of picoseconds between runs without a change of its own logic (the snoop act path into the L1 line state went from -39.6 ps to +22.2 ps after a change in the L1 MSHR alone)
- a coverage waiver names its RTL lines by their text, so an edit of a waived line makes ``make coverage`` stop on a waiver it cannot place, and a new point added inside a waived range is waived with it
- an L1 request of an aborted transaction that the L2 answers from its own copy counts for the restart until the L2 has placed its fill in the four-entry fill queue. With that queue full of fills that each need an L1 victim, the restart could come later than 24 cycles after the abort point (found by reading, not run). A request answered by the fabric stops counting a cycle after its last DAT flit
- the 8-cycle limit for a conflicting forward of a line held M in the L1 holds with one cycle to spare: its act waits at most one cycle for a line read, and RSP starts no other data answer in the cycle before its beat 0 arrives. It can be exceeded when its look waits because all four probe locks are held (an Inv in flight beside three forwards waiting for their line reads), or when two conflicting answers are ready in the same cycle (found by reading, not run)
- a forward of a line whose missed drain has just been filled waits in the L1 probe until that drain has passed its permission check (up to 16 cycles), so it can meet W and answer Nack after more than 8 cycles (9 were seen in ``reset_seed1`` and ``zipf_mix`` under the simulator). Section 12 of the Interface Specification leaves such a forward outside the 8-cycle target, together with one that waits for an L1 fill. That scope was written after those results were seen, and the conflict model leaves a write-set Nack untimed for 32 cycles after a fill that follows the line's first store, so fewer forwards are timed than before (in ``zipf_mix`` 8 where there were 10)
- the snoop handler picks its next lookup without regard to the L1 look ready, which depends on the looked line, so a look held for an L1 fill or for the missed drain of one line stops the lookups of every other line, for up to 16 cycles in the second case. Section 9 of the Interface Specification holds only probes of that line. Found with a copy of the pipeline model that picks lookups as the RTL does (not simulated). A conflicting forward of another line can then miss the 8-cycle target, which may be the stall of the 0x3004 forward in ``bank_transfer`` above
- ``make model`` fails in its configuration ``pipeline_acts`` on two covers (two acts due at once, a forward answered before its act). The pipeline model has one L2 set, so a second lookup enters P0 only as the first reaches P2, and the first act is taken before the second lookup is decided. Acts out of look order are therefore not explored, which needs a second L2 set in the model, and ``pipeline_acts`` runs without a transaction because with one it ran past five minutes of CPU
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
