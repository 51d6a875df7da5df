=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- ``bank_transfer_seed2@simulator``: core 4 answers a conflicting FwdGetX of line 0x3004 (accepted in cycle 508) with a Nack after 9 cycles, against the limit of 8. The line was held in the L1 with R set and no write permission. Its store had missed in the drain at cycle 504, the L2 answered that miss from its own M copy (Grant at 477), and the lookup of the forward waited for the L1 install of that fill in cycle 514, which writes the store and sets W. Section 12 of the Interface Specification binds such a forward, because its line is in the L1. Traced on internal signals (``make test`` on the revision with the missed drain written at the install). The test passes under Verilator
- ``zipf_mix@verilator``: core 0 answers a conflicting FwdGetX of line 0x3402 (accepted in cycle 254) with a Nack after 9 cycles, against the limit of 8 (``make test``). Not traced. The test passes under the simulator
- ``bank_transfer_seed3@verilator``: core 0 answers a conflicting FwdGetS of line 0x3003 (accepted in cycle 476) with a Nack after 12 cycles, against the limit of 8 (``make test``). Not traced. The test passes under the simulator
- ``bank_transfer_seed13@verilator``: core 11 answers a conflicting FwdGetS of line 0x300d (accepted in cycle 439) with a Nack after 9 cycles, against the limit of 8 (run on the model built by ``make test``). Not traced. The test passes under the simulator
- ``bank_transfer_seed5@simulator``: core 11 answers a conflicting FwdGetS of line 0x3002 (accepted in cycle 711) with a Nack after 10 cycles, against the limit of 8. Found by the sweep of the final revision. Not traced. The test passes under Verilator
- run time: ``.ci/run`` aims at 30 minutes on 8 cores. On a fresh clone of the final RTL (revision 081c4c9) with an empty HOME it passed on this 8-core machine in 1,998 s (33.3 minutes, 11,663 s of CPU), while a simulator sweep kept two of the cores busy. Its ``make test`` step built the ``tb_top.f`` model in 1,388 s and the directed testbench in 1,521 s of wall time, and those two builds set the length of the step. The landing run of the revision before took 1,972 s on the CI machine. That revision (669f995), before the present work order and unit build settings, held to two cores of this machine, passed in 6,642 s (110.7 minutes, 12,511 s of CPU), inside CI's limit of 120 minutes. It spent 80 minutes in ``make test`` (4,944 s of CPU for the 21 models and 4,054 s for the 344 runs), 4 s in ``make elab``, 3.4 minutes in ``make formal``, 26.4 minutes in ``make mutants`` and 4 s in ``make coverage``, and its longest single run was ``random_seed2_sim2`` under the simulator (230.5 s, 214.5 s of CPU). The present settings took the 18 unit models from 1,353 s to about 421 s of CPU. They were not run on two cores, so the two-core time of the final revision is not measured
- coverage: none open. ``make coverage``, run over the data of a ``make test`` of the final RTL, passed with 99.9 % of lines (2,801 of 2,804), 99.5 % of branches (1,193 of 1,199) and 171 of 171 cover bins hit, the groups of every cover point of the verification plan included
- mutants: none open. ``make mutants`` killed all 30 rows on the final RTL, and every unit's rows run in CI
- model: ``make model`` fails in its configuration ``pipeline_acts`` on two covers (two acts due at once, a forward answered with L2 data before its act). Its two lines are now in two L2 sets, so two lookups are decided in consecutive cycles, but the first act is still taken in the cycle the second is decided, because the model's L1 has one way and no line read can hold that act while both lines are looked at. Reaching the covers needs an L1 set of two ways and a third line, which was not built
- feature: place and route of the layout build (make pnr) and equivalence of the routed netlist: not yet built
- feature: gate-level simulation of the synthesized netlist from unknown state: not yet built

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is never a certain member, and a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and does not predict capacity aborts. The Nack-received, retry and stall counters are therefore checked against a range. A Nack or a retry of a transactional GetS counts toward the low bound only once the transaction is seen active after the Nack could have been applied (a transactional load answered ``LdOk`` or the commit), because an abort that the ports show later, or never, may come first. A later request or Nack whose level only an applied Nack of a GetX or Upgrade could have given would narrow the range, and the model does not use it
- the timing of ``make synth`` is taken before placement, with an ideal clock and wires by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period; aimed at the full period the same RTL missed by 205 ps at full size in the backoff delay into the L1 MSHR, whose adders were then built as ripple chains, so the margin after layout is not shown. The last run, on the final RTL, met 2.5 ns by 51.1 ps at full size (L2 fill queue into the L1 MSHR line register) and 76.6 ps at layout size, a run before the missed drain was written at its install by 80.3 ps and 59.2 ps, the run before the L2 same-set bypass by 79.0 ps and 111.0 ps, an earlier one by 8.5 ps and 23.7 ps, and a path can move by tens of picoseconds between runs without a change of its own logic (the snoop act path into the L1 line state went from -39.6 ps to +22.2 ps after a change in the L1 MSHR alone)
- a coverage waiver names its RTL lines by their text, so an edit of a waived line makes ``make coverage`` stop on a waiver it cannot place, and a new point added inside a waived range is waived with it
- the 8-cycle limit for a conflicting forward of a line held M in the L1 holds with one cycle to spare: its act waits at most one cycle for a line read, and RSP starts no other data answer in the cycle before its beat 0 arrives. It can be exceeded when its look waits because all four probe locks are held (an Inv in flight beside three forwards waiting for their line reads), which was found by reading and not run. Two conflicting answers ready for RSP in one cycle do not exceed it, because the later one waits a single cycle. ``sr5_two_conflict_nack`` (``make test``) reaches that case and measured 7 cycles at worst, and ``sr5_two_conflict_abort`` measured 8 cycles for a write-set line answered from the L2 copy after the abort
- the conflict model leaves a write-set Nack untimed for 16 cycles after a fill that follows the line's first store, because it cannot tell at the ports whether the line is in the L1. Section 12 of the Interface Specification binds a forward of a line held in the L1 while an Upgrade or a drain miss of it is answered by the L2, so the model can pass a forward that misses the target inside that window. The forward that fails ``bank_transfer_seed2`` came after the window had closed
- the pipeline model (``make model``) takes probe acts in look order, which is one of the orders the design may take, so acts out of look order are not explored by it. Its configuration with two probes (``pipeline_acts``) also has only transactional requests of other cores and no L2 victim
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
