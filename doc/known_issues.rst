=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- sweep: the 20-seed sweep of the ten top-level random and workload tests under both simulators (``dv/top/sweep_seeds.py``, outside ``make test``) was completed on revision 4ec05c5, all 400 runs (Section 3.2 of the verification plan). 399 passed, three of them only when run again with a longer wall-clock limit, and ``zipf_mix`` at seed 17 failed under Verilator on a fault of the conflict model, which is fixed and kept as ``zipf_mix_seed17``. The RTL of that revision is older than the L2 fill reservation and kept push mark of revision b448277 and than the final RTL of revision 15c87a3. On revision ffaccfb, whose RTL lacks only the lookup hold of the L2 arbiter, the ten tests passed at seeds 1 and 2 under the simulator, with seed 3 of two of them, before the sweep was stopped, and on the final RTL (revision 15c87a3) the ten passed at seeds 3 and 4 under the simulator, 20 runs. The top-level tests added before this revision's RTL changes were swept on revision 5185d73 (RTL of revision b448277) under the simulator alone, 30 tests on seeds 2 to 20, and all 570 runs passed. ``registers`` and ``unused_op`` draw from no seed and were not swept, and ``snoop_latency``, one of the 30, was found to draw from none either. None of the 30 was run under Verilator at another seed, and ``full_smoke`` and ``full_random`` have not been swept
- run time: ``.ci/run`` aims at 30 minutes on 8 cores. On a fresh clone of revision 475a92d (the final RTL) with an empty HOME it ran on this 8-core machine for 53 minutes up to the end of ``make test``, while a second check, ``make pnr`` and gate-level runs ran beside it at load averages of 10 to 50. Its ``make test`` passed 502 runs and failed ``randinit`` and ``randinit_seed4_sim4`` under Verilator on a fault of the testbench (below), so ``.ci/run`` stopped there, and ``make formal``, ``make mutants`` and ``make coverage`` were then run by hand in the same clone and took 5.8 minutes. The last whole run on a machine without other work was that of revision 081c4c9, in 1,998 s (33.3 minutes). A two-core run was last measured on revision 669f995, in 6,642 s (110.7 minutes), inside CI's limit of 120 minutes, and has not been measured since, although many tests have been added
- coverage: none open. ``make coverage``, run over the data of the ``make test`` of revision 475a92d (the final RTL) with the two failed ``randinit`` runs under Verilator taken as known failures, passed with 2,998 of 3,001 lines, 1,249 of 1,254 branches (99.6 %) and 171 of 171 cover bins hit. ``full_smoke`` and ``full_random`` run under the simulator only and leave no coverage data
- mutants: none open. ``make mutants`` killed all 30 rows in the clone of revision 475a92d (the final RTL), and every unit's rows run in CI
- model: ``make model`` passes in all seven configurations, with the states and CPU time of each given in Section 7 of the verification plan. Two acts due at once are reached only by ``pipeline_three``, which has no transaction, so they are never met with a conflicting decision. The pipeline model follows the rule of Section 6.6 of the Interface Specification for a snoop that meets a granted fill, and ``pipeline_acts`` has an L1 set of two ways, which reaches a forward answered from the L2 copy before its act. The pipeline model holds the room that a GetS or GetX sets aside for its fill (revision b448277), a pinned way or the one writeback entry of the model, and the ownership requests that are dropped without room. In ``pipeline_hold`` a liveness property shows that no fill and no CompAck waits for a held PutAck, and a copy with the rule of the design before that revision fails it
- pnr: ``make pnr`` has not passed. On the final RTL (revision 15c87a3), with the settings of this revision (run 9 in Section 3.1 of the README), detailed routing stopped after 8 rounds with 2,128 violations, 2,045 of them on M4 where pins meet the supply wires beside the RAM macros, and with unrouted nets, so no slack was read and no routed netlist was written for ``make eq-pnr``. Its netlist after global routing was proved equal to the final RTL by the script of ``make eq-pnr`` run by hand (Section 3.1 of the README). On revision b448277 with the settings of run 8 in Section 3.1 of the README, which are the present settings with the RAM macros also moved onto the M3 tracks, the worst setup slack at WC was -7.5 ps (18.8 ps in total) from ``u_l2_mshr/u_msg.ack_out_line_q[41]`` through the answer logic of ``u_snoop`` to ``fab_rsp_o[60]``, hold was met at WC, and hold at BC was missed by 0.2 ps at ``fab_rsp_o[161]``, all on the estimates of the global router. The router left 731 violations, 724 of them M4 spacing faults at the pin edges of two L2 tag RAM macros (``fakeregfile_128x64``), where the pin wires run about 40 nm into the macro, and the flow stopped on unrouted nets after detailed routing. Run 7 (core at 30 %, M3 and M5 capacity cut beside the macro pins, ports on ``core_clk``) left 406 violations of the same kind at two other tag macros and missed setup at WC by 241.6 ps at ``fab_rsp_o[84]``. The tag macros have also been the place of the violations of runs 1 to 4. The outputs at BC are held against the latency of the clock tree at WC, so the hold repair puts buffers on output paths (five, 133 ps, on the worst setup path). ``make eq-pnr`` proved the routed netlists of revision 5648d7d and of run 6 on the final RTL equal to their RTL, and the routed netlist of run 7 was not checked

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is a certain member only after a Nack of a FwdGetS of it, and until then a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and predicts a capacity abort only where the lines of one set certainly exceed its ways. The Nack-received, retry and stall counters are therefore checked against a range. A Nack or a retry of a transactional GetS counts toward the low bound only once the transaction is seen active after the Nack could have been applied (a transactional load answered ``LdOk`` or the commit), because an abort that the ports show later, or never, may come first. A later request or Nack whose level only an applied Nack of a GetX or Upgrade could have given would narrow the range, and the model does not use it
- the timing of ``make synth`` is taken before placement, with an ideal clock and wires by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period. Aimed at the full period the same RTL missed by 205 ps at full size in the backoff delay into the L1 MSHR, whose adders were then built as ripple chains, so the margin after layout is not shown. ``make synth`` on the final RTL (revision 15c87a3) met 2.5 ns by 68.4 ps at full size (the L2 fill queue head into ``p1_line_q`` of the L2 pipeline) and 162.4 ps at layout size (the backoff minimum register into ``state_q`` of the L1 MSHRs). On revision ffaccfb, without the lookup hold of the L2 arbiter, it met 2.5 ns by 38.0 ps and 147.0 ps, and on revision 497389f, without the snoop update bound as well, by 89.1 ps and 21.6 ps. ``make synth`` on the RTL with the eviction buffer of the snoop handler alone met 2.5 ns by 41.2 ps at full size (the backoff minimum register into ``state_q`` of the L1 MSHRs) and 133.9 ps at layout size (``core_id_i`` into the L1 MSHRs). Its worst paths to ``fab_rsp_o`` start at the L2 fill queue head, with 452.1 ps at full size and 573.6 ps at layout size, against 493.0 ps and 551.2 ps in a run on revision b448277 made beside it, although the RSP answer mux was not changed. ``make synth`` on the RTL of revision b448277, which pins a way or reserves a writeback entry for each L2 fill, met 2.5 ns by 29.9 ps at full size (``core_ld_req_i[7]`` into the forward register ``fwd_q`` of the store buffer) and 95.7 ps at layout size (the L2 update register ``p2_pass_q`` into ``own_sent_q`` of the store buffer). The run before it, on revision 5648d7d, met 2.5 ns by 42.7 ps at full size (the L2 fill queue head through the snoop handler and the L1 pipeline into the forward tag register of the L2 lookup) and 92.1 ps at layout size (an APB event register into its counter), with the clear of ``push_clean_q`` in the L1 drain at 174.4 ps and 338.9 ps. The run before that, after snoops of held lines stopped waiting for their granted fills, met 2.5 ns by 49.1 ps and 60.1 ps, the one before by 51.1 ps and 76.6 ps, a run before the missed drain was written at its install by 80.3 ps and 59.2 ps, the run before the L2 same-set bypass by 79.0 ps and 111.0 ps, and an earlier one by 8.5 ps and 23.7 ps. A path can move by tens of picoseconds between runs without a change of its own logic (the snoop act path into the L1 line state went from -39.6 ps to +22.2 ps after a change in the L1 MSHR alone). The synthesis is repeatable, because a second run of the layout size on revision 5648d7d wrote the same netlist. The synthesis step of ``make pnr``, which also keeps every register whose power-up value can outlast two reset cycles and writes the stages for the equivalence checker, met the layout size by 139.4 ps on the same revision when run alone on two threads
- a coverage waiver names its RTL lines by their text, so an edit of a waived line makes ``make coverage`` stop on a waiver it cannot place, and a new point added inside a waived range is waived with it
- the 8-cycle limit for a conflicting forward of a line held M in the L1 holds with one cycle to spare: its act waits at most one cycle for a line read, and RSP starts no other data answer in the cycle before its beat 0 arrives. Every snoop entry now has a probe lock of its own, so no look waits for a lock. ``fill_four_locks`` offers three forwards waiting for their line reads and four Invs in 64 arrangements under each policy. In 16 rounds of each policy four or five probe locks of other snoops were held at the look of the conflicting forward, which a block with four locks would have held back, though only one of them was a forward's, because the act of a forward of an M line follows its look by about three cycles, so three forwards still waiting for their reads are not reached. A copy with four locks was not run. The test measured 7 cycles at worst under both simulators (``make test``, Section 3.7 of the verification plan). Two conflicting answers ready for RSP in one cycle do not exceed it, because the later one waits a single cycle. ``sr5_two_conflict_nack`` (``make test``) reaches that case and measured 7 cycles at worst, and ``sr5_two_conflict_abort`` measured 8 cycles for a write-set line answered from the L2 copy after the abort
- the conflict model times a conflicting forward only when the ports show its line in the L1 (Section 2.3 of the verification plan), because the L1 install of a fill is not seen at the ports and a snoop of a line the L1 does not hold waits for it. The first conflicting forward of a line after its fill is therefore timed only once a transaction that used the line has committed or an earlier snoop of it was Nacked. In an L1 set that has seen more than eight lines of its core, as in every set of the ``random`` tests, a forward is timed only on a line whose W bit an earlier Nack of a FwdGetS has shown. Each test prints how many forward Nacks it timed
- a drain miss that the L2 answers from its own copy can be cancelled by a snoop that takes the line before the L1 install. The store then drains again and is sent to the home, and the CompAck of that answer waits for the install, so the store lands at the second request at the latest. ``fill_drain_rounds_plain`` and ``fill_drain_rounds_tx``, with their ``_wins`` lines, count these rounds for a FwdGetS, FwdGetX and Inv (Section 3.7 of the verification plan). Under both simulators every cancelled plain store was sent again once and was carried by the next reader, every cancelled transactional store came with an abort and never reached the home, and no store took more than two requests. The ports do not show the cancel, so the tests read it from the snoop handler through the hierarchy and cannot run on a netlist. The home of these tests never Nacks the new request, and the Interface Specification does not bound the retries of a Nacked one
- the pipeline model (``make model``) has two probe acts due at once only in ``pipeline_three``, the configuration of three lines and two L1 ways, which was cut to fit the five-minute limit. It has no transaction, no read of another core, no start with other cores as sharers, one store per round and no L2 victim, so acts out of look order are explored only without conflicts, and the pick that puts the act of a conflicting decision first is never tried with two acts due. Its configuration with two probes and transactions (``pipeline_acts``) has only transactional requests of other cores and neither an L1 nor an L2 victim. A copy in which an L2 eviction probe does not wait for a fill of a held line passed in the configuration it was run in (two lines, one L2 way, no other request), where a granted fill is installed before any eviction probe of its line can be looked up, so the L2 capacity abort of ``fr4_l2_evict_capacity`` is not shown by the model. The room for fills is modelled with one writeback entry, so at most one reservation is outstanding. Writebacks occur only in ``pipeline_evict`` and ``pipeline_hold``, which have no request of another core, so no snoop meets a waiting Put in that model and a request of another core that waits for a CompAck while a PutAck is held is not explored. The configurations with L2 sets of one way send every drain of an S line as GetX, so only ``pipeline_two`` and ``pipeline_evict`` have Upgrades and Grants, and ``pipeline_evict`` was cut to run without ownership requests
- one subsystem is reset alone while the other cores use its lines only in ``reset_one_sharer``, ``reset_one_owner`` and ``reset_one_random`` (Section 3.2 of the verification plan), always subsystem 5, one reset at a time, for 4 to 24 cycles. Their seed-1 lines were run under the simulator only, through the test runner of ``make test``, and the Verilator model with them has not been built. In those three runs the home clean-up of Section 11 of the Interface Specification took 17 answers of the reset core as Ack, dropped 2 of its queued requests, ended 2 of its own requests in service, one of them waiting for an Inv answer, and removed 18 sharer and 12 owner entries, and the lost-order rule of Section 2.2 of the verification plan checked 74 plain loads. A reset is applied only while no command of the core is in flight, so a commit point whose response the reset drops is never met, and no APB transfer of the reset core is cut by a reset. Every line that the reset core had stored to is then checked by the lost-order rule alone, on every core for the rest of the test, and in the final memory against any store or the memory at reset. After the release only the load and store ports and DAT ready are held to the first-access window of Section 11, not SNP, the command port or APB. The reset core of ``reset_one_random`` never writes word 7 of a pool line and runs its transactions without retries or the fallback lock, so they are not replayed for serializability. The core models still drop every valid at the assertion, so no transfer is offered to a block in reset at the top level, which only ``reset_inputs_held`` does, beside a one-core home
- the rules that were once run only below the top level now have top-level tests, each narrow. ``capacity_l1``, ``capacity_l2`` and ``capacity_l2_sure`` run one capacity abort each on one core with no other traffic, and ``capacity_l1_busy`` runs the L1 one beside plain traffic of three other cores, followed by a transaction within the ways that commits. The conflict model predicts the abort in ``capacity_l1``, ``capacity_l2_sure`` and ``capacity_l1_busy``, and the last two require it, but not in ``capacity_l2``, whose last store can be accepted before its loads are answered. No capacity abort is run beside transactions of other cores or snoops of its own lines. ``status_fields``, ``level_saturate`` and the capacity tests read ``STATUS`` inside transactions, and ``level_underflow`` and the capacity tests read ``LAST_ABORT`` after an abort. ``level_saturate`` runs one receiver saturating at 63 and one rising from 62 to 63, ``level_underflow`` each Underflow row once, and ``random_levels`` one short random test with ``INIT_LEVEL`` at 1. ``ownership_nack`` runs one Nacked ownership request, beside a store to a line no other core holds, and no Nack of a drain miss. The home holds that Nack until the Nacker has committed, so its checks hold in either drain order of the two stores. Its check that the request is not retried needs the drain of the line to ask within ``BACKOFF_MIN`` of the Nack, and fails otherwise, and an ownership request sent again sooner than that, after which the drain finds the line owned, would not be told apart from the drain's own request. The retry delay of a Nacked request is timed for GetS only, because the ports cannot tell an ownership request from a drain miss, and its upper bound of ``BACKOFF_MAX`` plus 32 cycles only while REQ stayed ready with no other transfer of the core (``backoff_narrow``, ``backoff_reversed``, ``backoff_wide``, and ``backoff_random`` with the lower bound only). ``apb_edges`` runs misaligned and unmapped APB addresses on 4 of the 16 cores. The six ``put_`` tests run a forward meeting a waiting Put on one evicted line of core 2 with no transaction on that core. ``put_several`` holds three Puts of one L2 set at the home at once, meets them with two FwdGetS, a FwdGetX and an Inv from four other cores, and runs a transaction of core 2 on lines of other sets that commits before the Puts are served. The home holds the fills of its three GetS on DAT until all three have left, because it holds every later REQ message of core 2 behind the first Put, and several Puts are never held at the REQ port as the ``put_offer_`` tests hold one. The resolution cases with exact levels run in ``case_levels``, ``case_ties`` and ``case_low_ties`` only in short chains of a few cores, and counter saturation is not reached. ``dv/top`` now checks in every test that a valid and its payload are held until the transfer on every valid/ready channel, and that APB answers without wait states after initialization. The full size runs only ``full_smoke`` and ``full_random``, under the simulator only
- in ``capacity_l1`` (``make test``, under the simulator) the reads of ``ABORTS_3`` place the abort point of the L1 capacity abort in cycles 790 to 792, 129 to 131 cycles after the last DAT flit of the aborted transaction (cycle 661). The wait lies in the store drain, not in the abort. The ownership requests of the nine stores left REQ in cycles 621 to 645 and were answered by cycle 661, but they install their lines in the L2 only, and the L1 held the eight older lines in S after the loads of core 1, so each store drained as a miss that the L2 answered from its own copy. The store buffer drains in program order and sends nothing after a miss until its wake, so the nine drain misses came one after another, the first in cycle 650, the second in cycle 667 and the rest every 16 cycles (2 cycles to the L2 request, 5 to the first fill beat, 5 to the install that writes the store and wakes the store buffer, and 4 to the next permission check). The ninth miss, in cycle 779, gave the only fill that could find the set full. Its first beat arrived in cycle 786, its way choice found all eight ways with W set in cycle 788, the abort was applied in cycle 790 and the restart raised in cycle 793. These cycles were read from a run of the test under the simulator with a trace bound into the hierarchy, which is not kept in the repository. A waiting COMMIT cannot end the transaction sooner, because the commit waits until every transactional store has been written. The Interface Specification sets no limit on how long a store waits, and the restart came within 24 cycles of the later of the abort point and the last DAT flit, so this is the intended behaviour and no test fails. Letting several drain misses wait at once would shorten it
- in a ``random_seed1`` run under the simulator of a testbench copy that loaded the memory after 100 quiet cycles in place of the commit fence, the request of a drain miss of core 15 took 97 cycles from its L1 miss entry to the L2 miss entry, a part that was not traced. That run was made before the L1 MSHRs kept a freed entry for a drain refused for want of one, and it has not been repeated since
- the live flag of a queued load is set when the load is accepted and never cleared, so a transactional load of a transaction that has ended, still in stage L0 or L1 after a new BEGIN, counts as R for a snoop of its line and can draw a Nack or an abort that was not needed. Section 8.1 of the Interface Specification leaves the counting of such loads free. It needs a load held in its queue across an abort, the restart and a BEGIN. Such a load is answered ``LdAborted`` at its first pass, because its epoch is no longer current, and counts as R only in the one or two cycles of that pass, so each one can cost at most one Nack or abort and cannot hold up progress. It was found by reading the RTL, with no test
- the unit splits were proved equal to the units before them on a split revision that is not in the history of this repository (Section 6.1 of the verification plan). The commit that holds them also holds the change to snoops of held lines, so ``make eq-unit`` and ``make eq-split`` cannot repeat those proofs from a revision here: ``make eq-unit`` of ``bft_l1_mshr`` against 092c0c7 on the present RTL stopped with a port of another width (``l2_l1_fill_i``) and gave no proof
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
- the snoop handler gives an update pass the pass ahead of lookups once 8 lookup passes have gone while an update waits, and takes waiting updates in turn, so an update waits behind at most 7 other update passes and 64 lookup passes (``update_wait_bounded`` in the snoop checker). Before this, a home that sent Invs of read-set lines answered Nack at one every two cycles, all in one L2 set, used every pass that the pipeline gave that set, and an Inv of another line of the set waited for its update for as long as the stream lasted. ``snoop_update_behind_stream`` (``make test``) runs that stream and failed on the RTL of revision 47063b7 under the simulator, with the update issued only after the 400-cycle stream had ended, 199 lookup passes later. On revision 4ccc68b it sees the update 17 cycles after it became ready, behind 8 lookup passes, under both simulators. In a run of that test with the update change alone (not kept as a revision), the lookup that the update displaced then waited 12 cycles while the newer lookups of the stream went first, because the lookup pick moved on also in the cycles in which the pipeline refused the set. A lookup that only the pipeline refused therefore now stays picked. The pass given to an update delays the lookup it displaces by one or two cycles. None of ``fill_four_locks``, ``sr5_*`` or ``snoop_random_*`` gave an update the pass ahead of a lookup in a run under the simulator with a trace of that case added (not kept). On revision 4ccc68b they measured at worst 7 cycles (``fill_four_locks`` and ``snoop_random_*``), 6 cycles (``sr5_two_conflict_nack``) and 8 cycles (``sr5_two_conflict_abort``) under both simulators, so the effect of such a pass on the 8-cycle limit of a conflicting forward is not measured. The bound is not part of the snoop formal job, because a cover run at the job's depth of 16 cycles (outside the job) reached only one lookup pass while an update waited
- the L2 arbiter holds the lookups of the snoop handler once 16 snoop passes have been granted while a fill or L1 miss was valid and refused, so such an operation is passed by at most 25 snoop passes (``fill_starve_bounded`` and ``req_starve_bounded`` in the L2 pipeline checker). Before this, in ``snoop_update_behind_stream`` the plain load of the victim line, issued in cycle 313 after its Inv was answered, was answered only in cycle 736, after the stream had ended. The test now fails when that load takes more than 140 cycles, and it failed in that way on the RTL of revision ffaccfb under the simulator. With the hold the load was answered in cycle 405, 92 cycles after its issue, under the simulator. The stream then skipped 7 slots after the load, because held lookups delay the Nack answers, so the test checks the stream cadence only up to the load. On this RTL ``fill_four_locks``, the ``sr5_`` tests, ``snoop_random_seed1`` to ``snoop_random_seed8`` and the L2 unit tests passed under the simulator with the worst conflicting forward figures unchanged (6 to 8 cycles), and ``make synth`` met 2.5 ns by 68.4 ps at full size and 162.4 ps at layout size. The hold is not part of any formal job, whose harness ties it low, and a trace under the simulator saw it never raised in ``sr5_conflict_data_latency`` and ``sr5_conflict_l1_data_latency``, while the other latency tests were not traced, so its effect on the 8-cycle limit is not measured
- Section 6.5 of the Interface Specification lets a GetS or GetX pin a free way of its L2 set only while no fill of the set is waiting to enter the L2, but the L2 looks only at the one fill held for its pipeline, not at fills of the set further back in the fill queue, so it can pin a way where the specification would reserve a writeback entry. The held fill is the one in the hand-off register of the L2 MSHRs, which keeps a fill that has written its victim back until it installs, and every other fill of the set has a pinned way, its own kept or pinned line, or an unused writeback reservation, so by a reading of the L2 RTL the narrower check does not make a fill or a CompAck wait for a PutAck, and the difference shows only as a request that leaves on REQ where the specification would have it wait or reserve. That argument was not checked by a run or a proof. The pipeline model follows the specification and passes (``make model``), and the design's rule was not modelled. No test tells the two rules apart
