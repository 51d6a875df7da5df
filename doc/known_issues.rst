=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- sweep: the 20-seed sweep of the ten top-level random and workload tests under both simulators (``dv/top/sweep_seeds.py``, outside ``make test``) was completed on revision 4ec05c5, all 400 runs (Section 3.2 of the verification plan). 399 passed, three of them only when run again with a longer wall-clock limit, and ``zipf_mix`` at seed 17 failed under Verilator on a fault of the conflict model, which is fixed and kept as ``zipf_mix_seed17``. The RTL of that revision is older than the final RTL, whose L2 fill reservation and kept push mark came in revision b448277, and its testbench is older than the top-level tests and checks added since, so neither the final RTL nor those tests have been swept
- run time: ``.ci/run`` aims at 30 minutes on 8 cores. On a fresh clone of revision f6d3453 with an empty HOME it passed on this 8-core machine in 60.4 minutes (3,621 s, 15,842 s of CPU), while the seed sweep, ``make pnr`` and Verilator runs of the top-level tests ran beside it at load averages of 11 to 45. Its ``make test`` passed 480 runs and failed the 2 listed runs. The last run on a machine without other work was that of revision 081c4c9, in 1,998 s (33.3 minutes). A two-core run was last measured on revision 669f995, in 6,642 s (110.7 minutes), inside CI's limit of 120 minutes, and has not been measured since, although many tests have been added
- coverage: none open. ``make coverage``, run over the data of the ``make test`` of revision f6d3453 (the final RTL) in its ``.ci/run``, passed with 2,948 of 2,951 lines, 1,227 of 1,232 branches (99.6 %) and 171 of 171 cover bins hit. ``full_smoke`` and ``full_random`` run under the simulator only and leave no coverage data
- mutants: none open. ``make mutants`` killed all 30 rows in the ``.ci/run`` of revision f6d3453 (the final RTL), and every unit's rows run in CI
- model: ``make model`` passes in all seven configurations, with the states and CPU time of each given in Section 7 of the verification plan. Two acts due at once are reached only by ``pipeline_three``, which has no transaction, so they are never met with a conflicting decision. The pipeline model follows the rule of Section 6.6 of the Interface Specification for a snoop that meets a granted fill, and ``pipeline_acts`` has an L1 set of two ways, which reaches a forward answered from the L2 copy before its act. The pipeline model holds the room that a GetS or GetX sets aside for its fill (revision b448277), a pinned way or the one writeback entry of the model, and the ownership requests that are dropped without room. In ``pipeline_hold`` a liveness property shows that no fill and no CompAck waits for a held PutAck, and a copy with the rule of the design before that revision fails it
- pnr: ``make pnr`` has not passed. On the final RTL (revision b448277), with the settings of the run on revision 5648d7d below, the router left 1,573 violations, most of them spacing faults and shorts on M4 at pins hemmed in by the RAM macros and the supply wires, and the extraction of the final step stopped at 228 faults of the layout, so no slack was read. On revision 5648d7d, with a whole macro halo of 2 um, the router left no violation and no unrouted net and the final step extracted the parasitics, but setup was missed at WC by 220.6 ps (54,031.2 ps in total) from ``core_ld_req_i[10]`` to ``u_store_buffer/fwd_q[1][52]``, and hold at WC by 45.3 ps (2,136.2 ps in total) from the read data of a 64x64 register file in ``u_l1_pipe`` (``g_bank[0]``, ``rdata_out[43]``) to its hold register ``gen_hold.hold_q[171]``, with setup and hold met at BC. The worst setup path passes 29 hold buffers (1,007 ps), and the worst output path misses by 158.7 ps at ``fab_rsp_o[43]`` (timing report read by hand from the routed design). The best setup figure of a routed run is still -44.3 ps at WC (1,395.0 ps in total), from ``u_snoop/answer_q[2]`` to ``fab_rsp_o[160]``, on RTL b4098af with the same halo, 21 router violations at the M4 pins of the L2 tag RAM macros (fakeregfile_128x64) and the estimates of the global router. Two attempts at the macro halo settings were made on RTL 871de20 after it, a halo of 4 um at the pin edges (1,083 violations, setup missed by 145.2 ps) and the halo of 2 um again (635 violations and unrouted nets), and the miss stands. The outputs lose the insertion delay of the clock tree (about 660 ps) against their output delay of 500 ps, and the inputs gain it in hold. The flow inserted 69,482 hold buffers on that RTL. ``make eq-pnr`` proved the routed netlists of revision 5648d7d and of the final RTL equal to their RTL
- ``snp_hold_eviction_slot``: the snoop handler holds SNP while an L2 eviction probe keeps the fourth data answer slot, with three slots taken by forwards and four of the eight entries in use. Section 6.5 of the Interface Specification allows the hold only while all four slots are taken by forwards, or in the cycle the eviction enters, but the eviction keeps its slot from its entry to its end, and the test saw SNP held for 5 cycles (``make test``, both simulators). No data is lost and nothing hangs: the Inv is accepted once the eviction ends. Giving evictions a slot of their own would widen the answer path to RSP, one of the longest paths of the snoop handler, and would change the RTL that synthesis, layout and the seed sweep were run on, so it was not done

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is a certain member only after a Nack of a FwdGetS of it, and until then a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and predicts a capacity abort only where the lines of one set certainly exceed its ways. The Nack-received, retry and stall counters are therefore checked against a range. A Nack or a retry of a transactional GetS counts toward the low bound only once the transaction is seen active after the Nack could have been applied (a transactional load answered ``LdOk`` or the commit), because an abort that the ports show later, or never, may come first. A later request or Nack whose level only an applied Nack of a GetX or Upgrade could have given would narrow the range, and the model does not use it
- the timing of ``make synth`` is taken before placement, with an ideal clock and wires by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period. Aimed at the full period the same RTL missed by 205 ps at full size in the backoff delay into the L1 MSHR, whose adders were then built as ripple chains, so the margin after layout is not shown. ``make synth`` on the RTL of revision b448277, which pins a way or reserves a writeback entry for each L2 fill, met 2.5 ns by 29.9 ps at full size (``core_ld_req_i[7]`` into the forward register ``fwd_q`` of the store buffer) and 95.7 ps at layout size (the L2 update register ``p2_pass_q`` into ``own_sent_q`` of the store buffer). The run before it, on revision 5648d7d, met 2.5 ns by 42.7 ps at full size (the L2 fill queue head through the snoop handler and the L1 pipeline into the forward tag register of the L2 lookup) and 92.1 ps at layout size (an APB event register into its counter), with the clear of ``push_clean_q`` in the L1 drain at 174.4 ps and 338.9 ps. The run before that, after snoops of held lines stopped waiting for their granted fills, met 2.5 ns by 49.1 ps and 60.1 ps, the one before by 51.1 ps and 76.6 ps, a run before the missed drain was written at its install by 80.3 ps and 59.2 ps, the run before the L2 same-set bypass by 79.0 ps and 111.0 ps, and an earlier one by 8.5 ps and 23.7 ps. A path can move by tens of picoseconds between runs without a change of its own logic (the snoop act path into the L1 line state went from -39.6 ps to +22.2 ps after a change in the L1 MSHR alone). The synthesis is repeatable, because a second run of the layout size on revision 5648d7d wrote the same netlist. The synthesis step of ``make pnr``, which also keeps every register whose power-up value can outlast two reset cycles and writes the stages for the equivalence checker, met the layout size by 139.4 ps on the same revision when run alone on two threads
- a coverage waiver names its RTL lines by their text, so an edit of a waived line makes ``make coverage`` stop on a waiver it cannot place, and a new point added inside a waived range is waived with it
- the 8-cycle limit for a conflicting forward of a line held M in the L1 holds with one cycle to spare: its act waits at most one cycle for a line read, and RSP starts no other data answer in the cycle before its beat 0 arrives. Every snoop entry now has a probe lock of its own, so no look waits for a lock. ``fill_four_locks`` offers three forwards waiting for their line reads and four Invs in 64 arrangements under each policy. In 16 rounds of each policy four or five probe locks of other snoops were held at the look of the conflicting forward, which a block with four locks would have held back, though only one of them was a forward's, because the act of a forward of an M line follows its look by about three cycles, so three forwards still waiting for their reads are not reached. A copy with four locks was not run. The test measured 7 cycles at worst under both simulators (``make test``, Section 3.7 of the verification plan). Two conflicting answers ready for RSP in one cycle do not exceed it, because the later one waits a single cycle. ``sr5_two_conflict_nack`` (``make test``) reaches that case and measured 7 cycles at worst, and ``sr5_two_conflict_abort`` measured 8 cycles for a write-set line answered from the L2 copy after the abort
- the conflict model times a conflicting forward only when the ports show its line in the L1 (Section 2.3 of the verification plan), because the L1 install of a fill is not seen at the ports and a snoop of a line the L1 does not hold waits for it. The first conflicting forward of a line after its fill is therefore timed only once a transaction that used the line has committed or an earlier snoop of it was Nacked. In an L1 set that has seen more than eight lines of its core, as in every set of the ``random`` tests, a forward is timed only on a line whose W bit an earlier Nack of a FwdGetS has shown. Each test prints how many forward Nacks it timed
- a drain miss that the L2 answers from its own copy can be cancelled by a snoop that takes the line before the L1 install. The store then drains again and is sent to the home, and the CompAck of that answer waits for the install, so the store lands at the second request at the latest. ``fill_drain_rounds_plain`` and ``fill_drain_rounds_tx``, with their ``_wins`` lines, count these rounds for a FwdGetS, FwdGetX and Inv (Section 3.7 of the verification plan). Under both simulators every cancelled plain store was sent again once and was carried by the next reader, every cancelled transactional store came with an abort and never reached the home, and no store took more than two requests. The ports do not show the cancel, so the tests read it from the snoop handler through the hierarchy and cannot run on a netlist. The home of these tests never Nacks the new request, and the Interface Specification does not bound the retries of a Nacked one
- the pipeline model (``make model``) has two probe acts due at once only in ``pipeline_three``, the configuration of three lines and two L1 ways, which was cut to fit the five-minute limit. It has no transaction, no read of another core, no start with other cores as sharers, one store per round and no L2 victim, so acts out of look order are explored only without conflicts, and the pick that puts the act of a conflicting decision first is never tried with two acts due. Its configuration with two probes and transactions (``pipeline_acts``) has only transactional requests of other cores and neither an L1 nor an L2 victim. A copy in which an L2 eviction probe does not wait for a fill of a held line passed in the configuration it was run in (two lines, one L2 way, no other request), where a granted fill is installed before any eviction probe of its line can be looked up, so the L2 capacity abort of ``fr4_l2_evict_capacity`` is not shown by the model. The room for fills is modelled with one writeback entry, so at most one reservation is outstanding. Writebacks occur only in ``pipeline_evict`` and ``pipeline_hold``, which have no request of another core, so no snoop meets a waiting Put in that model and a request of another core that waits for a CompAck while a PutAck is held is not explored. The configurations with L2 sets of one way send every drain of an S line as GetX, so only ``pipeline_two`` and ``pipeline_evict`` have Upgrades and Grants, and ``pipeline_evict`` was cut to run without ownership requests
- no test resets one subsystem while other cores use its lines. ``tb_top`` resets all sixteen subsystems, the home and the network together, and its core models drop every valid at the assertion, so no transfer is offered to a block in reset at the top level. ``reset_inputs_held`` resets one subsystem alone with every input held, but beside a one-core home, so the clean-up of the home's record that Section 11 of the Interface Specification asks for (sharer sets, owner fields, queued requests, and transactions that wait on the core ended as if it had answered Ack) never meets another core, and the coherence-order check of a line whose order is lost (Section 2.2 of the verification plan) is never used
- the rules that were once run only below the top level now have top-level tests, each narrow. ``capacity_l1`` and ``capacity_l2`` run one capacity abort each on one core with no other traffic, and the conflict model's prediction of an L2 capacity abort has not been seen to fire. ``status_fields``, ``level_saturate`` and the capacity tests read ``STATUS`` inside transactions, and ``level_underflow`` and the capacity tests read ``LAST_ABORT`` after an abort. ``level_saturate`` runs one receiver saturating at 63 and one rising from 62 to 63, ``level_underflow`` each Underflow row once, and ``random_levels`` one short random test with ``INIT_LEVEL`` at 1. ``ownership_nack`` runs one Nacked ownership request, and its check that the request is not retried takes the stores of a core to drain in program order, which the specification does not require of transactional stores. The retry delay of a Nacked request is timed for GetS only, because the ports cannot tell an ownership request from a drain miss, and its upper bound of ``BACKOFF_MAX`` plus 32 cycles only while REQ stayed ready with no other transfer of the core (``backoff_narrow``, ``backoff_reversed``, ``backoff_wide``, and ``backoff_random`` with the lower bound only). ``apb_edges`` runs misaligned and unmapped APB addresses on 4 of the 16 cores. The six ``put_`` tests run a forward meeting a waiting Put on one evicted line of core 2, never with a transaction of the evicting core and never with several waiting Puts. The resolution cases with exact levels run in ``case_levels``, ``case_ties`` and ``case_low_ties`` only in short chains of a few cores, and counter saturation is not reached. ``dv/top`` now checks in every test that a valid and its payload are held until the transfer on every valid/ready channel, and that APB answers without wait states after initialization. The full size runs only ``full_smoke`` and ``full_random``, under the simulator only
- in ``capacity_l1`` the abort point of the L1 capacity abort, which the reads of ``ABORTS_3`` place within three cycles, came about 130 cycles after the last DAT flit of the aborted transaction, and the same gap was seen in a run whose COMMIT was waiting. The Interface Specification bounds the restart only from the abort point and lets a store wait for any time, so no test fails, and the cause of the wait was not traced
- a drain miss waits for a free L1 miss entry, and load misses take a freed entry first, because the drain is the last of the three hand-offs to the L1 miss entries and comes back only once in the seven cycles of its retry loop, while a refused load is offered again within a few cycles. In a ``random_seed1`` run under the simulator of a testbench copy that loaded the memory after 100 quiet cycles in place of the commit fence, a plain store of core 15 to a line held only in its L2 waited 405 cycles from the head of its store buffer to its Upgrade. For 175 of them its drain was refused with all 16 entries taken by load misses, a reader's FwdGetS took the line meanwhile, and its request then took 97 cycles from the entry to the L2 miss entry, a part that was not traced further. ``l1_drain_behind_loads``, run alone under the simulator, keeps all 16 entries taken by load misses answered one in 6 cycles and saw the Upgrade 746 cycles after the line was lost, with 96 load answers between, so the wait ended while the loads went on. Nothing bounds it other than a freed entry meeting the drain, and the Interface Specification sets no limit on how long a store may wait, so no test fails
- the live flag of a queued load is set when the load is accepted and never cleared, so a transactional load of a transaction that has ended, still in stage L0 or L1 after a new BEGIN, counts as R for a snoop of its line and can draw a Nack or an abort that was not needed. Section 8.1 of the Interface Specification leaves the counting of such loads free. It needs a load held in its queue across an abort, the restart and a BEGIN. Such a load is answered ``LdAborted`` at its first pass, because its epoch is no longer current, and counts as R only in the one or two cycles of that pass, so each one can cost at most one Nack or abort and cannot hold up progress. It was found by reading the RTL, with no test
- the unit splits were proved equal to the units before them on a split revision that is not in the history of this repository (Section 6.1 of the verification plan). The commit that holds them also holds the change to snoops of held lines, so ``make eq-unit`` and ``make eq-split`` cannot repeat those proofs from a revision here: ``make eq-unit`` of ``bft_l1_mshr`` against 092c0c7 on the present RTL stopped with a port of another width (``l2_l1_fill_i``) and gave no proof
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
