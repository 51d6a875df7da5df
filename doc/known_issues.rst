=========================
Beaufort-HTM Known Issues
=========================

A failing test is listed as a bullet that starts with the test name in literal quotes, then a
colon and the reason. The test runner reads these bullets and reports the failure of such a test
without failing ``make test``. Every other item starts with a short label.

1. Features Not Yet Built
=========================

The feature below is specified but not yet built.

- feature: read-set signature: not yet built. ``CTRL.sig_enable`` is latched at BEGIN and the counters ``SIG_INSERTS`` and ``SIG_CONFLICTS`` are mapped, but the filter is not instantiated in the L2 pipeline, so no line is inserted, no snoop reports a signature hit, no Put carries the keep-sharer flag and both counters read 0.

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or from the models, and no test fails on them. Where a test or run would show one, it is named.

- conflict model: the top-level conflict model sees only the ports, so it cannot tell when a store drains or tell an ownership request from a drain miss, and it checks the Nack-received, retry and stall counters against a range. A miscount inside that range is caught only by the exact counter checks of ``level_saturate``, ``level_underflow`` and the tests from ``case_levels`` to ``counter_clear``.
- forward timing: the conflict model times a conflicting forward only when the ports show its line in the L1, so the first forward of a line after its fill is not timed, and in ``random_seed1`` to ``random_seed3`` only lines whose W bit an earlier Nack has shown are timed. Each top-level test prints how many forward Nacks it timed, which shows how much of its stream was checked.
- forward margin: the 8-cycle limit for a conflicting forward of a line held M in the L1 holds with no cycle to spare when its lookup starts a cycle late because its L2 set or its line is still in the pipeline. ``sr5_conflict_l1_data_latency`` and ``fwd_fill_l1_install`` measure exactly 8 cycles, as do most rounds of ``fwdhunt_ahead_set``, and ``fwd_hold_latency_chain`` measures 8 for a Nack. Every other wait of the lookup is foreseen by the SNP hold, so any further wait is a fault.
- synthesis timing: ``make synth`` times the design before placement, with an ideal clock and wires estimated by fan-out, and meets 2.5 ns only with synthesis aimed at nine tenths of the period. Its worst paths also move by up to about 250 ps after RTL changes elsewhere, so the full size, which is not laid out, has only this estimate of its margin. A layout of the full size would show it.
- coverage waivers: a waiver in ``dv/cover/waivers.txt`` names its RTL lines by their text, so an edit of a waived line stops ``make coverage``, and a new point added inside a waived range is waived with it. No run shows the second case, which needs a reading of the waived ranges after each RTL change.
- drain cancel: a drain miss that the L2 answers from its own copy is cancelled by a snoop that takes the line before the L1 install, and the store drains again to the home. ``fill_drain_rounds_plain`` and ``fill_drain_rounds_tx`` show at most two requests per store, but their home never Nacks the second request, the Interface Specification does not bound the retries of a Nacked one, and the tests read the cancel through the hierarchy, so they cannot run on a netlist.
- serial drain misses: the store buffer sends nothing after a drain miss until its wake, so drain misses go one at a time about 16 cycles apart, and the L1 capacity abort of ``capacity_l1`` comes 129 to 131 cycles after the last DAT flit while nine stores drain. No limit of the Interface Specification is broken, and letting several drain misses wait at once would shorten the wait.
- pipeline model: the pipeline model of ``make model`` has two probe acts due at once only in ``pipeline_three``, which has no transaction, it holds at most one fill reservation because it has one writeback entry, and no snoop in it meets a waiting Put. A configuration with transactions, two acts due and a snoop of a waiting Put, run within the five-minute limit, would show these cases. The model does not show the L2 capacity abort of ``fr4_l2_evict_capacity``.
- one-core reset: one subsystem is reset alone only in ``reset_one_sharer``, ``reset_one_owner`` and ``reset_one_random``, always subsystem 5, one reset at a time and never while a command or an APB transfer of the core is in flight, and after the release only the load and store ports and DAT ready are checked against the first-access window. A test that resets a core with a COMMIT in flight would show the dropped response, and only ``reset_inputs_held`` offers transfers to a block in reset.
- narrow top-level tests: no capacity abort runs beside transactions of other cores or snoops of its own lines, no drain miss is Nacked, the retry delay is timed for GetS only, counter saturation is not reached, and the full size runs only ``full_smoke`` and ``full_random`` under the simulator. Wider top-level tests of these rules would show faults that the unit tests miss.
- stale load: the live flag of a queued load is never cleared, so a transactional load held in its queue across an abort, the restart and a BEGIN counts as R for one or two cycles at its first pass and can draw one unneeded Nack or abort. Section 8.1 of the Interface Specification leaves this free, and a directed test that snoops the line of such a load would show it.
- split proofs: the proofs that the unit splits kept the logic were made on a revision outside the history of this repository, and neither ``make eq-unit`` nor ``make eq-split`` can repeat them from a revision here.
- atomics: the core port has no atomic operation, so the core models take the fallback lock inside a small transaction and then run the body as plain accesses.
- holds in formal: the snoop-lookup hold of the L2 arbiter and the forced update pass are checked in simulation (``fwd_hold_latency_chain``, ``fwd_hold_latency_wins``, ``snoop_update_behind_stream``) but in no formal job, whose harness ties the hold low. A formal job with the hold free would show a fault outside the simulated streams.
- restart epoch match: the restart waits for ownership requests and L2 request entries whose epoch is the one before the current epoch, which is exact only because no transaction begins while the restart waits and a transactional request enters the block only in a running transaction. No assertion checks that no older request is left when the 8-bit epoch could wrap.
- stale request test: the restart now waits for every request of the aborted transaction, so ``l2_stale_request_epoch_wrap`` can no longer hold a request open across the 256 aborts of the WR-2 case. It checks the wait and the aborts after it, and only the L2 checker's current-flag assertions still cover the stale entry.
- late miss at abort: a transactional L1 miss that has not yet reached the L2 at the abort point is held back by the L1 MSHR fill status, but no directed test aligns such a miss with an abort under a snoop stream.
- dropped stores in the top-level model: the core model of the top-level testbench predicts a dropped store only at depth 0, so a top-level test would miss a wrong count of stores accepted with an ABORT. The directed tests ``txr_dropped_abort`` and ``txr_dropped_nesting`` check that window.
- stream gap tests: the four ``snoop_stream_*_gap`` lines meet their limits by a wide margin, so they would show only a loss of the snoop pass bound far beyond 25 passes at nine Invs in ten cycles.
- stall end from the L2 copy: a Nacked miss whose retry the L2 answers from its own copy ends its stall at the first beat of its L1 fill, which can wait behind other L1 fills and snoop passes. Section 10.3 of the Interface Specification allows this until its loads are answered, and no test times such a stall.
- stall reads in the top-level model: the core model closes a stall that no Data or Grant ends only at the end of its transaction, and a Nacked load whose line is granted through another request of the line at that grant plus 32 cycles, so the first is checked against a looser bound than Section 10.3 gives and the second could report a false failure. The directed ``stall_end_*`` and ``stall_random_*`` tests time the fabric-answered stalls exactly.
- forward hunt windows: the offsets of the ``fwdhunt_busy_*``, ``fwdhunt_core`` and ``fwdhunt_pass_*`` rounds were chosen around the cycles that were late before the snoop lookup changes, so a later change of the pipeline timing may move a late alignment outside them. The ``fwdhunt_random_*`` seeds draw offsets over wider ranges.
- snoop checker hold flag: the SNP hold after a waiting lookup pick was passed by a due snoop is taken from the handler's own flag, and the snoop checker only checks when that flag may rise and stay, so an extra hold of that kind is not caught. The SNP-hold assertion of the snoop formal job reads the same flag.
- L1 MSHR proof: the proof harness assumes that the answer report of the L2 MSHRs comes only for a request that is out, that no Nack report follows a Data or Grant report and that no beat follows a Nack report. The L2 MSHR checker asserts the timing and kind of the report in simulation, and no proof covers that side.
