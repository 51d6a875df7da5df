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
- ``zipf_mix``: fails under the simulator at seed 1 if the abort and commit engine raises the restart in the cycle of the last install of an aborted transaction, a cycle earlier than it does now, and passes as the design stands. The failure is the one seen before on other revisions: core 6 reads the fallback lock word as 0x10 (cycle 9268) where the reference model expects 0, and earlier (cycle 984) core 7 answers an Inv with a Nack at level 33 in a transaction that began at level 32, where the conflict model allows only 32. The cause was not diagnosed, so an ordering or data fault is still open behind the timing
- ``hot_counter_rw@verilator``: the hot counter under the requester-wins policy takes 861 s under Verilator against the runner's 900 s wall-clock limit (the simulator finishes it in about 60 s), because its long abort-and-retry stretches take many cycles and the Verilator build is compiled without C++ optimization, so a slower machine fails it by time-out
- ``l2s_beat_gaps``: the L2 MSHR checker (property ``data_adjacent``) requires beat 1 of a Data in the cycle after beat 0 is taken, while the Interface Specification (Section 6.4) lets the home leave idle cycles between the beats; with the property off the same run passes every data check, so the MSHR logic takes the gap and the checker is too strict
- ``abort_conflict_tx@verilator``: the restart of an abort by a lost snoop conflict, with the Data of the held misses within 3 cycles of the SNP, is raised 24 cycles after the last DAT flit under the simulator, the limit. Under Verilator it was a cycle later than under the simulator before the L1 MSHR change, so it is expected at 25 against 24 (not run on this revision)
- ``abort_fallback_lock@verilator``: the same case after a plain Inv, 24 cycles under the simulator and not run under Verilator on this revision
- ``snoop_random_seed1``: a conflicting forward that aborts this core and is answered with data leaves its first RSP flit 9 cycles after SNP acceptance in a stream of one SNP per cycle, against the limit of 8. Conflicting forwards answered with a Nack stay within 7 cycles
- ``snoop_random_seed3``: the same, 12 cycles
- ``snoop_random_seed4``: the same, 12 cycles
- ``snoop_random_seed7``: the same, 9 cycles
- ``snoop_random_seed8``: the same, 11 cycles
- ``bank_transfer``: an Inv that meets a read-set line while the core's own Upgrade of that line is outstanding is answered Ack without a conflict decision, and the transaction later commits (seed 1, subsystem 3, the fallback lock word), so the fallback lock does not exclude that transaction
- ``randinit``: the Inv fault of ``bank_transfer`` (subsystem 1, the lock word), and a restart raised 25 cycles after the last DAT flit of a fill of the transaction it aborted, where Section 4.5 of the Interface Specification allows 24 (subsystem 11, a lost conflict with a load miss in flight)
- mutants: 2 of the 30 drawn faults survive their tests (M09 and M10 in the L1 fill victim choice), so the rows of the ``l1_pipe`` unit stay out of CI until each survivor has a test that kills it or is shown equivalent. Every row of the L2 units (``l2``, ``l2_mshr``) is killed (``dv/mutants/run.py --units l2,l2_mshr``, 15 of 15), and M27 of the L1 MSHRs is killed by ``l1m_drain_merge``
- ``l1m_random``: every ``tb_l1_mshr`` test but ``l1m_backpressure`` fails its retry check (a retry 1 to 3 cycles before the delay the testbench expects, or ``l1m_backoff_growth`` off its exact cycle). The L1 MSHRs load the retry count from the delay registered in the cycle before the Nack reaches the entry, while the growth step of that delay is taken from the Nacked entry only in the Nack cycle, so the delay used belongs to the step of the cycle before (found by reading, not fixed)
- ``l1m_full``: the retry delay fault of ``l1m_random``
- ``l1m_merge``: the retry delay fault of ``l1m_random``
- ``l1m_nack_backoff``: the retry delay fault of ``l1m_random``
- ``l1m_abort_retry``: the retry delay fault of ``l1m_random``
- ``l1m_drain_wake``: the retry delay fault of ``l1m_random``
- ``l1m_backoff_growth``: the retry delay fault of ``l1m_random``
- ``l1m_drain_merge``: the retry delay fault of ``l1m_random``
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
- the top-level conflict model sees only the ports, so it cannot tell when a store drains (a write-set line is never a certain member, and a FwdGetS that meets one is accepted with either answer), cannot tell an ownership request from a drain miss (a Nacked GetX or Upgrade is taken both as applied and as dropped), and does not predict capacity aborts; the Nack-received, retry and stall counters are therefore checked against a range
- the L1 and store buffer testbench fails with ``+test=random +probes=30 +lines=24 +tx_stores=70`` at seeds 8 and 29 (a clean-copy push taken at once after a probe although the probe took the line), on this revision and on the one before the probe act fix; not diagnosed, and these seeds are not in the test list
- the core port has no atomic operation, so the core models take the fallback lock inside a small transaction before running the body as plain accesses
