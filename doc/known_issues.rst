=========================
Beaufort-HTM Known Issues
=========================

1. Open Issues
==============

Each failing test, missed target and feature not yet built is kept below as
one bullet line of the form "- ``<test-name>``: <reason>", which the test
runner reads. A feature not yet built is listed as "- feature: <what>: not yet
built".

- ``dr8_outstanding_peak``: 31 fabric requests outstanding at the peak (15 GetS, 16 GetX) where 32 are expected when loads and stores start together, because the drain miss of the first store takes one of the 16 L1 miss entries and a load miss is refused. With the loads issued first, ``dr8_outstanding_loads_first`` reaches 32
- ``hot_counter_rw@verilator``: the hot counter under the requester-wins policy takes 861 s under Verilator against the runner's 900 s wall-clock limit (the simulator finishes it in about 60 s), because its long abort-and-retry stretches take many cycles and the Verilator build is compiled without C++ optimization, so a slower machine fails it by time-out
- ``bank_transfer``: a transactional load of the fallback lock word, answered while the core's own plain store of that word was still in the store buffer, leaves the line out of the read set, so a later Inv is answered Ack without a conflict decision and the transaction commits (seed 1, subsystem 3), and the fallback lock does not exclude that transaction. In the same run a conflicting FwdGetX of a write-set line granted 16 cycles earlier is answered Nack 11 cycles after its acceptance (subsystem 0, cycle 898), against the 8 cycles of Section 12, unless the Grant's L1 update takes longer than the model's 16-cycle settling rule assumes
- ``randinit``: the read-set fault of ``bank_transfer`` (subsystem 1), and a restart raised 25 cycles after the last DAT flit of a fill of the transaction it aborted, where Section 4.5 of the Interface Specification allows 24 (subsystem 11, a lost conflict with a load miss in flight)
- ``random_seed3``: the same two faults as ``randinit``, which runs the same traffic (subsystems 1 and 11)
- ``reset_seed1``: the read-set fault of ``bank_transfer`` met by a FwdGetX (subsystem 12, after the reset)
- ``reset_seed2``: the read-set fault of ``bank_transfer`` (subsystem 7), and a FwdGetS answered Ack by a subsystem that the home records as owner after a Grant to the Upgrade of an aborted transaction (subsystem 7)
- mutants: 8 of the 30 drawn faults survive their tests (M01, M06, M11, M12 and M20 in the L2 pipeline and snoop handler, M09 and M10 in the L1 fill victim choice, M27 in the L1 MSHR drain hand-off), so the rows of those three units stay out of CI until each survivor has a test that kills it or is shown equivalent
- feature: line and branch coverage run (make coverage): not yet built
- feature: full-size synthesis and timing (make synth): not yet built
- feature: place and route of the layout build (make pnr) and equivalence of the routed netlist: not yet built
- feature: gate-level simulation of the synthesized netlist from unknown state: not yet built

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- SNP acceptance can wait on the home: a snoop whose line sits in the L2 writeback register waits outside the pipeline until the writeback entry is acknowledged, so SNP may be held until a later PutAck arrives on DAT
- a transactional request sent while no transaction is active carries the epoch that the next BEGIN keeps, so a Nack of it that arrives after that BEGIN is applied to the new transaction (found by reading, not run)
- epochs are 8 bits: an L2 MSHR entry still waiting for its Nack hand-off exactly 256 epochs later would match again
- the RAM macro models hold their read data until the next read, and the tiled wrappers rely on it; the platform's own models drive unknown values when not reading, so the wrappers may need a hold register (no gate-level run yet)
- the eight writeback lines of the L2 MSHRs are 4,440 bits of flops, above the 4,096-bit limit for flop arrays, because the snoop look-up and the REQ flit read a whole line in the same cycle
- the 8-cycle limit for a conflicting forward answered with data was measured at 6 cycles behind 8 data answers (``sr5_conflict_data_latency``), but no bound under every mix of traffic has been shown; a forward that also waits for two same-set pipeline operations is estimated near 8 cycles
- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is never a certain member, and a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and does not predict capacity aborts; the Nack-received, retry and stall counters are therefore checked against a range
- ``RETRIES`` reads below the conflict model's low bound in ``bank_transfer`` run with the simulator's seed 2 (subsystem 8 reads 0, at least 1 expected) and seed 3 (subsystem 6 reads 5, at least 6 expected). The runner sets the simulator's seed to 1, so no line of ``dv/top/tests.list`` repeats it, and whether the model's bound or the counter is wrong was not diagnosed
- ``zipf_mix`` failed once under Verilator on an earlier revision (core 6 read the fallback lock word as 0x10, the value core 15 wrote when it took the lock, where the reference model expected 0 after the release); it passes under both simulators on this revision, and the cause was not diagnosed
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
