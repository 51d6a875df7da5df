=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- ``fr1_plain_store_kept@verilator``: not yet run under Verilator after its check was corrected to the outcomes of Section 9 of the Interface Specification. It passes under the simulator
- ``fr1_plain_store_kept_wins@verilator``: not yet run under Verilator after the check of its pair was corrected to the outcomes of Section 9 of the Interface Specification. It passes under the simulator, and it passed under Verilator with the check before the correction
- ``fr4_l2_evict_capacity``: the case is not reached, so the test fails. In 16 rounds the Data of line Y came 13 to 43 cycles after the release of the older store that holds back the transactional drain of line X. Up to 25 cycles the L2 evicted X before the drain had looked it up (PutM without the store, then a new GetX, and the store committed), and later it evicted another line. No round evicted X while its fill from the L2 copy was queued, so the L2 capacity abort of that case is not checked. No Put carried the speculative store (RTL before the change, simulator, and Verilator with 6 rounds evicting X before its drain). After the change it still fails the same way under the simulator
- ``fr4_l2_evict_capacity_wins``: the same under requester-wins (simulator and Verilator). After the change it still fails the same way under the simulator
- sweep: the 20-seed sweep of the top-level random and workload tests under both simulators has not been completed on any one revision. On the RTL of revision 4003d2f a sweep of both simulators was stopped after two runs under the simulator, and a second sweep under the simulator alone after 34 runs (seeds 1 to 3 and four tests of seed 4), all passed. No seed was swept under Verilator (Section 3.2 of the verification plan)
- run time: ``.ci/run`` aims at 30 minutes on 8 cores. On a fresh clone of revision b529ca5 with an empty HOME it passed on this 8-core machine in 57.4 minutes, while place and route, gate-level simulation, equivalence runs and the test runs of other work kept the load average between 20 and 78 for most of that time, so the figure is not that of an idle machine. Its lint and ``make test`` steps ended after 50 minutes (404 runs passed, 6 listed failures), and ``make elab``, ``make formal``, ``make mutants`` and ``make coverage`` took the last 7.5 minutes together. The last run on a machine without other work was that of revision 081c4c9, in 1,998 s (33.3 minutes, 11,663 s of CPU), with the ``tb_top.f`` model built in 1,388 s and the directed testbench in 1,521 s of wall time. A two-core run was last measured on revision 669f995, in 6,642 s (110.7 minutes), inside CI's limit of 120 minutes, and has not been measured since
- coverage: none open. ``make coverage``, run over the data of the ``make test`` of revision b529ca5 (the RTL of this revision), passed with 2,909 of 2,910 lines, 1,219 of 1,223 branches (99.7 %) and 171 of 171 cover bins hit
- mutants: none open. ``make mutants`` killed all 30 rows on revision b529ca5 (the RTL of this revision), and every unit's rows run in CI
- model: ``make model`` passes in all six configurations, with the states and CPU time of each given in Section 7 of the verification plan. Two acts due at once are reached only by ``pipeline_three``, which has no transaction, so they are never met with a conflicting decision. The pipeline model follows the rule of Section 6.6 of the Interface Specification for a snoop that meets a granted fill, and ``pipeline_acts`` has an L1 set of two ways, which reaches a forward answered from the L2 copy before its act
- pnr: ``make pnr`` does not pass. The router leaves violations at the M4 pins of the L2 tag RAM macros (fakeregfile_128x64), and the extraction of the final step then stops at the shorts, so the step fails and no report of the corners is written by it. The best run (RTL b4098af, a whole macro halo of 2 um) left 21 violations and no unrouted net, and timed with the estimates of the global router it missed setup at WC by 44.3 ps (1,395.0 ps in total) on the path from ``u_snoop/answer_q[2]`` to ``fab_rsp_o[160]``, with setup met at BC and hold met at both corners. On RTL 871de20 a halo of 4 um at the pin edges left 1,083 violations and missed setup at WC by 145.2 ps from ``u_snoop/u_rsp.u_dataless_arb.mask_q[1]`` to ``fab_rsp_o[231]``, and hold by 1.8 ps at WC from the read data of a 64x64 register file in ``u_l1_pipe`` to its hold register. With the halo of 2 um again on RTL 871de20 the router left 635 violations and unrouted nets, and after global routing setup missed by 20.4 ps from ``u_snoop/u_entry.answer_q[3]`` to ``fab_rsp_o[225]``. The outputs lose the insertion delay of the clock tree (about 660 ps) against their output delay of 500 ps, and the inputs gain it in hold, which took up to 24,000 hold buffers

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- the clear of ``push_clean_q`` in the L1 drain compares a probe action with ``push_set_q`` and ``push_way_q``, which have no reset, and in a cycle that starts a push it compares with the previous push's set and way, so an action on the new push's line in that cycle does not clear it (found by reading, not run). On sixteen copies of the layout netlist (``make gls-top``, revisions e93035a and 0329ed9) ``hot_counter`` failed on it: in cycle 3300 the first push of subsystem 5 started (set 0, way 1) beside an action on set 0, way 0, ``push_clean_q`` became unknown at the edge that begins cycle 3301 where the RTL, which takes the unknown condition of its ``if`` as false, has 1, the unknown value reached the L1 line state of set 0 at the push answer (cycle 3309) and the L1 MSHRs, and ``core_st_ready_o``, ``core_cmd_ready_o`` and ``core_cmd_rsp_valid_o`` were unknown from cycle 3315 and ``fab_req_valid_o`` from cycle 3317, expected 0 or 1. On revision b529ca5 the same test passes on the netlists (not traced), and the comparison is unchanged
- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is a certain member only after a Nack of a FwdGetS of it, and until then a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and does not predict capacity aborts. The Nack-received, retry and stall counters are therefore checked against a range. A Nack or a retry of a transactional GetS counts toward the low bound only once the transaction is seen active after the Nack could have been applied (a transactional load answered ``LdOk`` or the commit), because an abort that the ports show later, or never, may come first. A later request or Nack whose level only an applied Nack of a GetX or Upgrade could have given would narrow the range, and the model does not use it
- the timing of ``make synth`` is taken before placement, with an ideal clock and wires by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period; aimed at the full period the same RTL missed by 205 ps at full size in the backoff delay into the L1 MSHR, whose adders were then built as ripple chains, so the margin after layout is not shown. The last run, after snoops of held lines stopped waiting for their granted fills, met 2.5 ns by 49.1 ps at full size (store buffer head into its ownership register) and 60.1 ps at layout size (load request into the store buffer forwarding register), with the snoop act path into the L1 line state at 279.5 ps. The run before it met 2.5 ns by 51.1 ps and 76.6 ps, a run before the missed drain was written at its install by 80.3 ps and 59.2 ps, the run before the L2 same-set bypass by 79.0 ps and 111.0 ps, an earlier one by 8.5 ps and 23.7 ps, and a path can move by tens of picoseconds between runs without a change of its own logic (the snoop act path into the L1 line state went from -39.6 ps to +22.2 ps after a change in the L1 MSHR alone)
- a coverage waiver names its RTL lines by their text, so an edit of a waived line makes ``make coverage`` stop on a waiver it cannot place, and a new point added inside a waived range is waived with it
- the 8-cycle limit for a conflicting forward of a line held M in the L1 holds with one cycle to spare: its act waits at most one cycle for a line read, and RSP starts no other data answer in the cycle before its beat 0 arrives. Every snoop entry now has a probe lock of its own, so no look waits for a lock. ``fill_four_locks`` offers a stream of an Inv beside three forwards waiting for their line reads in 64 arrangements under each policy and measured 7 cycles at worst under both simulators on the RTL with four locks. Two conflicting answers ready for RSP in one cycle do not exceed it, because the later one waits a single cycle. ``sr5_two_conflict_nack`` (``make test``) reaches that case and measured 7 cycles at worst, and ``sr5_two_conflict_abort`` measured 8 cycles for a write-set line answered from the L2 copy after the abort
- the conflict model times a conflicting forward only when the ports show its line in the L1 (Section 2.3 of the verification plan), because the L1 install of a fill is not seen at the ports and a snoop of a line the L1 does not hold waits for it. The first conflicting forward of a line after its fill is therefore timed only once a transaction that used the line has committed or an earlier snoop of it was Nacked. In an L1 set that has seen more than eight lines of its core, as in every set of the ``random`` tests, a forward is timed only on a line whose W bit an earlier Nack of a FwdGetS has shown. Each test prints how many forward Nacks it timed
- a drain miss that the L2 answers from its own copy can be cancelled by a snoop that takes the line before the L1 install. The store then drains again and is sent to the home, and the CompAck of that answer waits for the install, so the store lands at the second request at the latest. This was found by reading, and no test counts the rounds of such a store
- the pipeline model (``make model``) has two probe acts due at once only in ``pipeline_three``, the configuration of three lines and two L1 ways, which was cut to fit the five-minute limit. It has no transaction, no read of another core, no start with other cores as sharers, one store per round and no L2 victim, so acts out of look order are explored only without conflicts, and the pick that puts the act of a conflicting decision first is never tried with two acts due. Its configuration with two probes and transactions (``pipeline_acts``) has only transactional requests of other cores and neither an L1 nor an L2 victim. A copy in which an L2 eviction probe does not wait for a fill of a held line passed in the configuration it was run in (two lines, one L2 way, no other request), where a granted fill is installed before any eviction probe of its line can be looked up, so the L2 capacity abort of ``fr4_l2_evict_capacity`` is not shown by the model
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
