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
- ``hot_counter_rw@verilator``: the hot counter under the requester-wins policy took 861 s under Verilator against the runner's 900 s wall-clock limit (the simulator finishes it in about 60 s), with the C++ of the model compiled unoptimized. The run-time code is now compiled at -O1, but the test has not been run again on this revision, so it stays listed until a run shows it well inside the limit
- run time: the C++ of the 16-subsystem Verilator model with coverage (about 180 MB) took 28 minutes to compile at -O1 with two jobs on a machine shared with other builds (built by hand with the flags of ``make test``), and the Verilator run times of the top-level tests at -O1 were not measured, so the time of ``.ci/run`` on a 2-core machine is not known
- mutants: 8 of the 30 drawn faults survive their tests (M01, M06, M11, M12 and M20 in the L2 pipeline and snoop handler, M09 and M10 in the L1 fill victim choice, M27 in the L1 MSHR drain hand-off), so the rows of those three units stay out of CI until each survivor has a test that kills it or is shown equivalent
- feature: cover points CP-1, CP-7, CP-10 to CP-14 and CP-17 to CP-22 of the verification plan, and COMMIT and ABORT at depth 0 of CP-2: not yet built as cover groups
- coverage: ``make coverage`` has not yet been run over the whole suite, because the 16-subsystem Verilator model with coverage and C++ optimization was not built on the shared machine in the time given to it. Over the unit and directed tests alone its script measured 99.7 % of lines and 99.2 % of branches with every cover bin hit or waived, so the top-level tests can only add to it, but the target itself has not passed yet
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
- the top-level reference model does not predict individual conflict decisions or the Nack, retry and stall counters under the chain-level policy; these are checked by the conflict resolution unit's own testbench and proofs
- ``zipf_mix`` failed once under Verilator on an earlier revision (core 6 read the fallback lock word as 0x10, the value core 15 wrote when it took the lock, where the reference model expected 0 after the release); it passes under both simulators on this revision, and the cause was not diagnosed
- a coverage waiver names its RTL line by number, so an edit that moves a waived line either leaves the waiver matching no point, which fails ``make coverage``, or makes it waive a neighbouring point of the same kind without notice
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
