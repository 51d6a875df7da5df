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
- ``hot_counter_rw@verilator``: the hot counter under the requester-wins policy takes 861 s under Verilator against the runner's 900 s wall-clock limit (the simulator finishes it in about 60 s), because its long abort-and-retry stretches take many cycles and the Verilator build is compiled without C++ optimization, so a slower machine fails it by time-out
- mutants: 5 of the 30 drawn faults survive their tests (M01, M06, M11, M12 and M20 in the L2 pipeline and snoop handler), so the rows of that unit stay out of CI until each survivor has a test that kills it or is shown equivalent. M09 and M10 in the L1 fill victim choice are killed by ``l1sb_victim``, and every row of the L1 pipeline and the store buffer was killed by ``dv/mutants/run.py --units l1_pipe,store_buffer``, but the L1 pipeline is not yet among the units that CI runs
- ``l1sb_commit_load``: a transactional hit still queued at the commit point is answered LdOk after the commit, where the Interface Specification requires LdAborted (Section 5.2). Loads around an abort are answered correctly
- ``l1sb_random_dense``: a plain store written into a W line in the commit cycle joins the write set after the commit has cleared it, so W stays set with no transaction active and the L1 checker's ``no_set_bits_outside_tx`` fails; a later abort would invalidate a committed line
- ``l1sb_probe_victim``: a probe look locks a line, the line is chosen and taken as a fill's victim, and the probe act then invalidates or downgrades the new line that the fill installs in the same way (seen under Verilator; the simulator's random stream does not reach it)
- feature: line and branch coverage run (make coverage): not yet built
- feature: full-size synthesis and timing (make synth): not yet built
- feature: place and route of the layout build (make pnr) and equivalence of the routed netlist: not yet built
- feature: gate-level simulation of the synthesized netlist from unknown state: not yet built

2. Weaknesses Found by Analysis
===============================

The points below were found by reading the design or by the models and have
no failing test yet. Each is a line and a reason.

- the RAM macro models hold their read data until the next read, and the tiled wrappers rely on it; the platform's own models drive unknown values when not reading, so the wrappers may need a hold register (no gate-level run yet)
- the L1 MSHRs, the store buffer and the snoop handler still compare 8-bit epochs, so the rule that work waiting from an earlier use of an epoch value never counts as current rests on that work not waiting across 256 epochs. For the L1 MSHRs the restart waits for every transactional fill of an ended epoch, which bounds it; the store buffer and the snoop handler were not checked (found by reading, not run)
- the 8-cycle limit for a conflicting forward answered with data was measured at 6 cycles behind 8 data answers (``sr5_conflict_data_latency``), but no bound under every mix of traffic has been shown; a forward that also waits for two same-set pipeline operations is estimated near 8 cycles
- the top-level reference model does not predict individual conflict decisions or the Nack, retry and stall counters under the chain-level policy; these are checked by the conflict resolution unit's own testbench and proofs
- ``zipf_mix`` failed once under Verilator on an earlier revision (core 6 read the fallback lock word as 0x10, the value core 15 wrote when it took the lock, where the reference model expected 0 after the release); it passes under both simulators on this revision. The likely cause is the fully forwarded transactional load that set no R bit (design review WR-5), which the same lock word showed in ``bank_transfer``; ``zipf_mix`` was not rerun under Verilator since that fix
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
