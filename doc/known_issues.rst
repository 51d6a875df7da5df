=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- ``bank_transfer@verilator``: under Verilator core 0 answers a conflicting FwdGetS of line 0x3003 (accepted in cycle 337) with a Nack after 9 cycles, against the limit of 8, with no other SNP in flight. The transactional Upgrade of that line (sent in cycle 279) was granted in cycle 299 and its CompAck sent in 306, most likely for the ownership request of a store, and the Nack shows W set. The look therefore most likely waited for the L1 fill of the later drain miss of the line, which the L2 answers without a port message and Section 12 of the Interface Specification leaves outside the target. The conflict model times the forward because 38 cycles had passed since the Grant. This was read from the port trace (``+verbose``), and the L1 signals were not traced. The test passes under the simulator (15 conflicting forwards timed, worst 5 cycles), where it failed before the L1 wrote missed drains with their fill
- ``zipf_mix@simulator``: core 12 reads register 0x134 as 0 at cycles 7898 and 7956 where the conflict model allows 1 to 2. The only Nacked GetS of core 12, which the model takes as surely applied, is the transactional GetS of line 0x3402 (sent in cycle 327, Nack in 350), but core 12 lost a conflict on an Inv accepted in cycle 346 (Ack in 351, restart in 353), so its abort point may come before that Nack (traced with ``+verbose``, the model was not changed). It showed once the L1 wrote missed drains with their fill, which moved the timing of this run
- ``zipf_mix_seed2@verilator``: under Verilator core 0 reads register 0x134 as 1 at cycle 7178 where the conflict model allowed 2 to 3. The model was wrong. It counted as certain the Nack of a transactional GetS of 0x3416 (accepted in cycle 551), although an Inv of 0x340d accepted in cycle 548 was lost (answered Ack in cycle 553), and that abort may be applied before the Nack, which then belongs to an ended transaction and is not counted. The model now counts a Nack as certain only once the transaction is seen active after the Nack could have been applied. With it the test passes under the simulator, and it was not run again under Verilator
- run time: the last landing run of ``.ci/run`` took 1,972 s on the 8-core CI machine, against an aim of 30 minutes. A run of ``.ci/run`` on a fresh clone of the revision before the present work order and unit build settings, held to two cores of this machine, passed in 6,642 s (12,511 s of CPU), 9 minutes inside CI's limit of 120 minutes. It spent 80 minutes in ``make test`` (4,944 s of CPU for the 21 models and 4,054 s for the 344 runs), 4 s in ``make elab``, 3.4 minutes in ``make formal``, 26.4 minutes in ``make mutants`` and 4 s in ``make coverage``. Its longest single run was ``random_seed2_sim2`` under the simulator (214.5 s of CPU). The present settings took the 18 unit models from 1,353 s to about 421 s of CPU, and all 83 unit tests passed with them (Section 9 of the Verification Plan). The five mutant rows of ``cru`` and ``l2_mshr`` took 127.8 s of CPU in ``make mutants`` against about 502 s for the builds of their models before, and all were killed. The top-level models keep their settings. Of the top-level tests only ``smoke`` was run with the present runner (it passed under Verilator), on a ``tb_top.f`` model built through ccache, which the runner no longer does for the top level. ``.ci/run`` was not run with the present settings on 2 or on 8 cores, so their effect on its total time is not measured
- ``bank_transfer_seed2@verilator``: under Verilator core 9 answers a conflicting FwdGetS of line 0x300e (a write-set line, accepted in cycle 508) with a Nack after 15 cycles, against the limit of 8, with no other SNP message, fill of the line or RSP backpressure in that time; its last fill was the Grant of cycle 433. Found by the 20-seed sweep on 669f995. The test passes under the simulator once the conflict model's NACKS_RECEIVED bound is fixed
- ``random_seed6_sim6@verilator``: under Verilator core 6 answers a conflicting FwdGetS of line 0x1002 (accepted in cycle 5799) with a Nack after 15 cycles, against the limit of 8, the fault of ``bank_transfer_seed2@verilator``. Found by the 20-seed sweep on 669f995; seed 6 was not run under the simulator
- ``randinit_seed6_sim6@verilator``: fails exactly as ``random_seed6_sim6@verilator``
- ``bank_transfer_seed6@verilator``: under Verilator core 10 reads NACKS_RECEIVED (0x134) as 3 at cycle 8414 where the conflict model allowed exactly 4. The sweep ran the conflict model before its NACKS_RECEIVED fix, which may explain it; the run was not repeated with the fix and was not traced. Seed 6 was not run under the simulator
- coverage: none open. ``make coverage``, run over the data of the last ``make test`` on the final RTL, passed with 99.9 % of lines (2,718 of 2,721), 99.5 % of branches (1,154 of 1,160) and 171 of 171 cover bins hit, the groups of every cover point of the verification plan included
- mutants: none open. ``make mutants`` killed all 30 rows on the final RTL, and every unit's rows run in CI
- model: ``make model`` fails in its configuration ``pipeline_acts`` on two covers (two acts due at once, a forward answered with L2 data before its act). Its two lines are now in two L2 sets, so two lookups are decided in consecutive cycles, but the first act is still taken in the cycle the second is decided, because the model's L1 has one way and no line read can hold that act while both lines are looked at. Reaching the covers needs an L1 set of two ways and a third line, which was not built
- feature: place and route of the layout build (make pnr) and equivalence of the routed netlist: not yet built
- feature: gate-level simulation of the synthesized netlist from unknown state: not yet built

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is never a certain member, and a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and does not predict capacity aborts. The Nack-received, retry and stall counters are therefore checked against a range. A Nack or a retry of a transactional GetS counts toward the low bound only once the transaction is seen active after the Nack could have been applied (a transactional load answered ``LdOk`` or the commit), because an abort that the ports show later, or never, may come first. A later request or Nack whose level only an applied Nack of a GetX or Upgrade could have given would narrow the range, and the model does not use it
- the timing of ``make synth`` is taken before placement, with an ideal clock and wires by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period; aimed at the full period the same RTL missed by 205 ps at full size in the backoff delay into the L1 MSHR, whose adders were then built as ripple chains, so the margin after layout is not shown. The last run, on the final RTL, met 2.5 ns by 80.3 ps at full size (L2 P2 operation register into the snoop act register) and 59.2 ps at layout size, the run before the L2 same-set bypass by 79.0 ps and 111.0 ps, an earlier one by 8.5 ps and 23.7 ps, and a path can move by tens of picoseconds between runs without a change of its own logic (the snoop act path into the L1 line state went from -39.6 ps to +22.2 ps after a change in the L1 MSHR alone)
- a coverage waiver names its RTL lines by their text, so an edit of a waived line makes ``make coverage`` stop on a waiver it cannot place, and a new point added inside a waived range is waived with it
- the 8-cycle limit for a conflicting forward of a line held M in the L1 holds with one cycle to spare: its act waits at most one cycle for a line read, and RSP starts no other data answer in the cycle before its beat 0 arrives. It can be exceeded when its look waits because all four probe locks are held (an Inv in flight beside three forwards waiting for their line reads), which was found by reading and not run. Two conflicting answers ready for RSP in one cycle do not exceed it, because the later one waits a single cycle. ``sr5_two_conflict_nack`` (``make test``) reaches that case and measured 7 cycles at worst, and ``sr5_two_conflict_abort`` measured 8 cycles for a write-set line answered from the L2 copy after the abort
- the conflict model leaves a write-set Nack untimed for 16 cycles after a fill that follows the line's first store, because the L1 fill of a drain miss that the L2 answers, which writes the store and sets W, is not seen at the ports. A later fill of that kind is not covered by the window, and a forward that waits for it is timed although Section 12 of the Interface Specification leaves it outside the target (``bank_transfer@verilator`` above is most likely such a case)
- the pipeline model (``make model``) takes probe acts in look order, which is one of the orders the design may take, so acts out of look order are not explored by it. Its configuration with two probes (``pipeline_acts``) also has only transactional requests of other cores and no L2 victim
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
