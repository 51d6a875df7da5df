==========================
Beaufort-HTM Design Review
==========================

1. Method
=========

The architecture was reviewed before any design work against the
requirements and the architecture alone. Concrete cases were worked through
it step by step, with operations meeting on the same state, full queues,
errors and resets in mid-operation, and its budgets were recomputed. Only
faults that could be shown with a failing case were kept. The
architecture was fixed for every finding (DR rows). A second review, of the unit
contracts derived from the fixed architecture, found the cases of the SR rows,
which were fixed in the contracts and in the Interface Specification.
Faults and missing behaviour found later, by reading the RTL or by the tests,
are kept as WR rows once a test had failed on them before the fix, except
WR-7, which has no test of its own. A review
of the rule that decides a snoop of a held line without waiting for its
granted fill found the cases of the FR rows, which were fixed in that rule
before it was built. The FR rows are listed in Section 4 with their own
severity scale.

Severity is high for a case that loses or corrupts data, breaks
serializability or hangs, and medium for a missed performance target.

2. Findings
===========

Every finding is listed in the following table with the tests that cover
it. A failing test is marked as such. The measured figures in the table were
printed by the named tests, which ``make test`` runs, and the formal
properties named are checked by ``make formal``.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 30 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Transaction T1 increments counter X and commits, so X stays M in the
       L1 while the L2 holds the old value. T2 reads X, and a
       non-transactional GetX aborts T2. The answer taken from the L2 copy
       loses T1's increment.
     - high
     - Only a line with W set is answered from the L2 copy after a
       snoop-caused abort. Every other line is answered as a forward without
       conflict, with the L1 data when the L1 holds it in M.
     - ``dr1_committed_increment``, ``l2_directed``
   * - DR-2
     - A capacity abort invalidates eight W lines of one L1 set, and line B
       refills way 0 and becomes M. The L2 still records A0 in way 0, so a
       FwdGetX for A0 returns or destroys B's data.
     - high
     - Probes and snoops use their own L1 tag copy and act only after a tag
       match. The L2 keeps only an L1-present hint, which may be stale.
     - ``dr2_capacity_abort_forward`` and its backpressure variant,
       ``l1_pipe_capacity``, ``l2_directed``
   * - DR-3
     - A transactional store starts a clean-copy push of M line A. A FwdGetS
       for A is served first and both levels go to S. The push then makes A
       E and the store writes it while another core holds it S.
     - high
     - The L2 accepts a push only if the line is still owned and in the L1,
       a probe cancels a pending push, and the store checks permission again
       after the push.
     - ``dr3_push_vs_fwdgets`` (a FwdGetS 0 to 5 cycles after a
       transactional store to an M line), ``l1sb_push`` (a downgrade
       probe 0 to 7 cycles after the store, with the store buffer and
       every drain checked against the line's permission), ``l1_pipe_push`` and
       ``l2_directed`` pass.
   * - DR-4
     - COMMIT is accepted in cycle t and the bits clear in t+1. A
       non-transactional FwdGetX for a W line resolves in t+1 and aborts, so
       the core sees commit OK while its writes are discarded.
     - high
     - The commit point is the commit event in the conflict resolution
       unit's fixed event order. A snoop decision before it makes the COMMIT
       ABORTED, and one after it sees the transaction committed.
     - ``dr4_commit_vs_snoop`` and its backpressure variant,
       ``abort_commit_seed1``, ``abort_commit_seed5``, ``cru_rules_seed1``,
       ``cru_rules_seed4``
   * - DR-5
     - An R-set L1 victim goes to the L2 and a snoop aborts the transaction
       one cycle later. The eviction then sets a tracked bit that nothing
       clears, and the idle core Nacks every later GetX of the line, so the
       requester hangs.
     - high
     - Victims carry their transaction's epoch and set a tracked bit only
       while it is current. Conflicts exist only while a transaction is
       active.
     - ``dr5_rset_victim_abort``, ``l2_directed``
   * - DR-6
     - C sends an Upgrade for X, shared by C and D. B's GetX invalidates C,
       which acknowledges, but D Nacks, so the home keeps C listed. C's
       Upgrade is then granted without data and C writes a line it dropped.
     - high
     - An Inv that meets a pending Upgrade is acknowledged and the data is
       kept in a transient state that serves no load. Grant makes it M and
       Data replaces it.
     - ``dr6_upgrade_grant``, ``dr6_upgrade_data`` and its backpressure
       variant, ``l2_directed``, ``l2s_directed``
   * - DR-7
     - A transactional load sets R in the same cycle that an Inv reads R
       clear and invalidates the line, so the read leaves the read set. An
       L2-hit fill in flight to the L1 is missed by an Inv the same way.
     - high
     - A probe is atomic against loads. Loads of the line wait from the set
       bit read to the action, loads already in the pipeline count as R, and
       a snoop waits for an L1 fill of its line in flight.
     - ``dr7_txload_vs_inv``, ``dr7_l2_fill_vs_inv`` (the L2-hit fill
       half), ``l1sb_probe_load`` (the look from 2 cycles before to 3
       cycles after the load's acceptance, the same cycle included),
       ``l1sb_probe_fill`` (a look at either fill beat),
       ``l1_pipe_probe_load``, ``l1_pipe_probe_fill`` and
       ``l2_directed`` pass. The L2 checker asserts that no snoop lookup
       overtakes an L1 fill of its line.
   * - DR-8
     - Every L2 request came from one of the 16 L1 miss entries, so at most
       16 of the 32 L2 request entries could ever be used.
     - high
     - The store buffer sends ownership requests straight to the L2 and
       writebacks have their own 8 entries, so 16 load or drain misses and 16
       ownership requests fill the 32 entries. A store whose ownership
       request is still open is answered retry instead of miss and waits in
       the store buffer until the L2 reports the request ended, so it takes
       no miss entry that a load needs.
     - ``dr8_outstanding_peak`` (loads and stores started together) and
       ``dr8_outstanding_loads_first`` pass with 32 fabric requests
       outstanding (16 GetS, 16 GetX). ``l2s_directed`` fills the 32 entries
       at the L2 side.
   * - DR-9
     - Tracked bits in flops are 16,384 bits at full size, four times the
       flop array limit, and in a RAM they cannot be cleared within the
       3-cycle commit.
     - high
     - Tracked bits are kept in the L2 state RAM with one current flag per L2
       set in flops (1,024 bits). Commit and abort clear the flags, and a
       tracked bit counts only while its set's flag is set.
     - ``l2_directed`` (a read-set victim tracks only under the current epoch
       and a tracked line conflicts), ``dr5_rset_victim_abort``,
       ``corner_l2_evict_rset``
   * - DR-10
     - k FwdGetS messages answered with AckData are followed by a
       conflicting FwdGetX. Answered in order, its Nack leaves after 5 + k
       cycles, beyond 8 cycles for k of 4 or more.
     - high
     - Answers without data pass queued data answers at each RSP message
       boundary. Answers for different lines may leave out of forward order.
     - ``dr10_conflict_latency``, ``l2_directed``. The top-level
       ``snoop_latency`` test measured 4 cycles for a Nack answer, and the
       random streams ``snoop_random_seed1`` to ``_seed8`` at most 7.
   * - DR-11
     - With banks on address bits [4:3] and two in-order load ports, random
       loads collide in a quarter of the cycles, which limits the rate to
       1.75 loads per cycle, below the 1.9 target.
     - high
     - Each load port has a four-entry queue and a scheduler issues two
       bank-disjoint loads per cycle from both queues. The target is measured
       on random words of resident lines.
     - ``l1_pipe_throughput`` (1.979 loads per cycle), ``l1sb_throughput``
       (1.984 loads per cycle on random words, with the store buffer) and
       ``l1sb_banks`` (a bank conflict delays one of two loads, a shared row
       delays neither), and the top-level
       ``throughput`` test (1.982 loads per cycle, the worse of the two
       simulators)
   * - SR-1
     - A probe takes a line between a store drain's permission check and its
       bank write, so the write goes into a line the core no longer owns and
       the store is lost.
     - high
     - Probes are atomic against the drain too. A drain past its permission
       check writes before the probe reads the state, and a drain before it
       waits and checks again.
     - ``sr1_drain_vs_fwdgetx`` and its backpressure variant,
       ``l1_pipe_probe_drain``
   * - SR-2
     - An Upgrade's line is invalidated while it is outstanding and the
       Upgrade is then Nacked. The data kept in the transient state stays
       and a later Grant would make the stale copy M.
     - high
     - A Nack in the transient state invalidates the kept copy before the
       request entry frees, and every retry goes as GetX.
     - ``dr6_upgrade_nack``, ``l2s_directed``
   * - SR-3
     - A snoop waits in the L2 pipeline for an L1 fill of its line. The fill
       needs an L1 eviction, which needs the L2 pipeline, so both wait
       forever.
     - high
     - The waiting snoop is parked outside the L2 pipeline, which goes on
       serving the eviction and other lines.
     - ``sr3_snoop_waits_fill`` and its backpressure variant,
       ``l1_pipe_probe_fill``
   * - SR-4
     - A nested BEGIN is held while an abort is applied. Once the depth is 0
       it is accepted as the BEGIN of a new outer transaction, and the core's
       later COMMIT commits work it believes aborted.
     - high
     - From the abort to the restart handshake every command is answered
       ABORTED and the depth stays 0.
     - ``sr4_nested_begin_abort``, ``core_port_random``, ``core_port_seed7``,
       the top-level ``restart_window`` test
   * - SR-5
     - A conflicting forward whose answer needs data (the abort case) waits
       behind queued data answers of earlier forwards and misses the 8-cycle
       limit.
     - medium
     - The answer of a conflicting forward passes queued non-conflicting
       answers at the next message boundary, and no other data answer starts
       in the cycle before its L1 data arrives. Its L1 act goes ahead of the
       acts of earlier snoops, because an act names its probe lock, and a
       dirty act is answered by beats, beat 0 two cycles after the act.
     - ``sr5_conflict_data_latency`` passes with the first RSP flit 6 cycles
       after acceptance behind eight data answers, and ``dr10_conflict_latency``
       with 5. ``l2_directed`` covers the same case at unit level. The
       top-level ``snoop_latency`` test measures only conflicts answered with a
       Nack. The random streams ``snoop_random_seed1`` to ``_seed8`` pass
       under the simulator, the worst aborting forward answered after 7
       cycles.
   * - WR-1
     - Eight Puts wait for their PutAcks, and a ninth owned victim is read
       into the L2 writeback register, where it waits for a free writeback
       entry. A FwdGetX for that line waits outside the pipeline until a
       PutAck arrives, so its answer and, once the snoop entries fill, SNP
       itself wait on the home.
     - high
     - The pipeline reads an owned victim into the writeback register only
       while a writeback entry is free, so the fill waits instead. A snoop
       that meets a writeback entry is answered from it without waiting for
       the PutAck, and the Interface Specification states the race.
     - ``l2_snoop_meets_pute``, ``l2_snoop_meets_putm`` and its
       backpressure variant
   * - WR-2
     - The ownership request of a transactional store is still open when
       the transaction aborts, and 255 more transactions begin and abort.
       The 8-bit epoch then has the request's value again, the request counts
       as pending work of the new transaction, and its COMMIT waits for the
       old request's Data.
     - high
     - Each L2 MSHR request entry has a current flag that is cleared at the
       first epoch change, and the pending flag, the Nack report and the
       Nack pending mark use it instead of comparing epochs.
     - ``l2_stale_request_epoch_wrap``
   * - WR-3
     - A line is contended by several cores and the same L1 miss entry is
       Nacked again and again. Every retry delay is drawn from the whole
       range between the bounds, so repeated Nacks do not spread the retries
       further apart than the first one.
     - medium
     - The delay range grows with the Nacks of the entry, from an eighth of
       the span at the first Nack to the whole span from the fourth on
       (Interface Specification, Section 10.3). Each entry counts its own
       Nacks and the backoff unit keeps one uniform offset per step.
     - ``backoff_bounds_counters`` (range and spread of every step),
       ``l1m_backoff_growth`` (step of every Nack, retry at exactly its
       delay), the step and delay checks of every ``tb_l1_mshr`` test
   * - WR-4
     - A transactional store sends an ownership request, and the transaction
       aborts before the request passes the L2 update stage. The L2 stamps
       the request with the epoch current at that stage, which the next
       BEGIN keeps, so the held request counts as pending work of the next
       transaction, and its COMMIT waits until the home answers the old
       request.
     - high
     - The ownership request carries the epoch of its store, and the L2
       stamps its entry with it.
     - ``l1_own_after_abort`` (fails before the fix with every COMMIT held)
   * - WR-5
     - A transactional load whose eight bytes all come from the store buffer
       is answered at once and sets no R bit, and an absent line is not
       fetched. A later Inv of the line meets no conflict, so a transaction
       that read a fallback lock as free from its own buffered release goes
       on to commit while another core holds the lock.
     - high
     - Only a non-transactional load is answered from the store buffer
       alone. A transactional one hits or misses as usual, with the
       forwarded bytes merged into its answer.
     - top-level ``bank_transfer``, ``l1_pipe_random_tx``
   * - WR-6
     - A drain meets an entry of its line that asks for write permission
       and holds no drain, in the cycle in which the entry's line is
       installed. The drain is taken, but the entry releases its loads in
       that cycle without a wake, so the store buffer waits for the drain
       forever. The L1 pipeline hands over loads as GetS only, so only the
       unit's own stimulus reaches this merge.
     - high
     - The L1 MSHRs refuse a drain in the cycle of the entry's install, and
       the L1 pipeline replays it.
     - ``l1m_drain_merge``
   * - WR-7
     - A transactional load reaches stage L1 of a load pipeline in the cycle
       of the commit pulse and hits. It is answered ``LdOk`` after the commit
       point, where the Interface Specification requires ``LdAborted``.
     - medium
     - The commit pulse counts as the end of the transaction at stage L1, as
       the abort pulse does.
     - no test of its own. The L1 pipeline unit tests pass with the fix.
   * - WR-8
     - A probe look locks a line in the cycle in which a fill chooses that
       line as its victim. The L2 takes the victim, the fill installs another
       line in the same way, and the probe act then invalidates or downgrades
       the new line, which loses its data when it is M.
     - high
     - A victim taken by the L2 clears the hit of every lock of its way, so
       a later act finds the line absent, and an act in the cycle of the
       hand-off is not applied. An act on the victim before its offer changes
       the victim's state, and an invalidated victim is not offered.
     - ``l1sb_probe_random``, ``l1sb_probe_random_tx``
   * - WR-9
     - A plain store drains into a W line of the running transaction and is
       at stage D1 in the cycle of the commit pulse. Its write at D2 sets W
       after the commit, so a later abort would invalidate a committed line.
     - high
     - A commit pulse at D1 clears the W mark of the write at D2.
     - ``l1sb_random_dense``
   * - WR-10
     - A snoop aborts a transaction whose two held load misses get their
       Data within 3 cycles of the SNP, with two L2 hits in flight. The four
       L1 installs run one after the other, and the restart is raised 25
       cycles after the last DAT flit (26 under Verilator), against the
       limit of 24.
     - medium
     - An L1 miss entry counts as ended in the cycle of its install answer,
       so the restart is raised a cycle earlier. After this fix the same
       case took 24 cycles under the simulator. Raising the restart in the
       cycle of the last install as well gave 23, but made ``zipf_mix``
       fail, so it was taken back.
     - ``abort_conflict_tx``, ``abort_fallback_lock``
   * - WR-11
     - A line held S is kept without permission after an Inv meets its
       Upgrade, and a second Inv round, for a writer that other sharers
       Nack, meets the kept line. The snoop handler keeps only a line found
       in S, so the second round frees the kept way. The Grant that the
       home then sends finds no line, CompAck still leaves, and the block
       asks the home for a line that it records as owned and answers a
       FwdGetS with Ack.
     - high
     - An Inv with the Upgrade of its line pending keeps a line found in S
       or already kept.
     - ``l2_grant_after_abort``, top-level ``reset_seed2``
   * - WR-12
     - A snoop or an L1 capacity abort ends a transaction while the Data of
       its misses and the L2 hits of its loads reach the L1 together. The L1
       installs one line at a time, six cycles apart and more with a victim,
       the fill status of the last line falls a cycle after its install is
       reported, and the restart follows a cycle later still. The restart
       comes 25 to 29 cycles after the later of the abort point and the last
       DAT flit, against 24 in Section 4.5 of the Interface Specification.
     - medium
     - The L1 takes beat 0 of the next line in the cycle an install is
       reported, the L1 MSHRs drop a fill from the fill status in that cycle,
       and the abort and commit engine offers the restart in the cycle the
       status falls. A request of the ended epoch now leaves the fill status
       a cycle after the L2 has taken its last DAT flit or answered it from
       its own copy, so the restart no longer waits for L1 installs. The L1
       MSHR entries and load slots mark ended work by flags, so a fill
       installed after the restart sets no bit.
     - ``abort_conflict_tx``, ``abort_fallback_lock``,
       ``abort_l1_capacity_fill_in_flight``, ``abort_many_fills`` (restart 1
       cycle after the last DAT flit with eight fills, 31 before),
       ``abort_many_fills_victims``, formal ``abort_commit``
       (``restart_after_fills``), top-level ``randinit``
   * - WR-13
     - The L1 MSHRs decide the status of a load answer when they load their
       answer register. A transactional load decided ``LdOk`` and taken by
       the L1 pipeline a cycle later, in or after the cycle of an abort
       point, is answered ``LdOk`` after the end of its transaction, where
       Section 4.1 of the Interface Specification requires ``LdAborted``.
     - medium
     - The answer stays unchanged while held. The L1 MSHRs flag it when its
       transaction ends before it is taken, and the L1 pipeline passes a
       flagged answer on as ``LdAborted`` with zero data.
     - ``abort_l2_capacity_fill_in_flight`` (under Verilator), the answer
       check of every ``tb_l1_mshr`` test
   * - WR-14
     - A plain store misses on a line that other cores keep reading. The
       home sends the FwdGetS of the next reader as soon as the CompAck of
       the store's Upgrade arrives, and the snoop locks the line in the L1
       probe in the cycle the woken drain is at D0. The drain is retried, the
       line goes back to S, and the store misses again, round after round.
       A released fallback lock stays in the store buffer while other cores
       read it, as in ``zipf_mix`` under the simulator, whose final check gave
       up on the lock word after 64 loads.
     - high
     - The install of the fill of a missed drain's line writes the store, and
       the store buffer entry is done without being sent again, so no probe
       can take the line between the install and the store.
     - ``l1_drain_after_grant`` (the store never lands before the fix at
       offsets 0 to 5), top-level ``zipf_mix`` and ``hot_counter_rw`` under
       the simulator
   * - WR-15
     - Every L1 set holds M lines, so each L1 fill first evicts a dirty
       victim. Plain loads of L2 lines fill the four-entry L2 fill queue, and
       transactional loads that hit in the L2 wait behind them in the request
       buffer for a queue entry when the transaction aborts. Each of these
       requests counts for the restart until it has a queue entry, and the
       queue frees one entry per L1 install, about ten cycles apart. The
       restart comes 57 cycles after the ABORT is accepted, against 30.
     - medium
     - A request of an ended transaction counts for the restart only from
       the L2's report that it was given an MSHR until its last DAT flit.
       The request buffer flags each request of a live transaction and
       clears the flags at every commit and abort. A request whose flag is
       clear and that misses in the L2 is handed back to its L1 MSHR and
       never reaches the fabric, and the L1 MSHRs take back a transactional
       request still offered at the end of its transaction.
     - ``abort_hits_behind_fills`` (57 cycles before the fix, 4 after),
       ``abort_misses_behind_fills``, ``l1m_abort_retry``,
       ``l1m_backpressure``, formal ``l1_mshr_retry``
   * - WR-16
     - Under the rule of the FR rows (Section 4), a plain store misses on a line that
       other cores keep reading, and the home sends the FwdGetS of the next
       reader right after each CompAck. The FwdGetS finds the Grant's fill not
       yet installed, takes the line and cancels the fill with the store,
       round after round, so the store never lands.
     - high
     - The snoop handler holds a CompAck while an L1 fill of its line is
       queued or on its way, so the home sends the next snoop of the line only
       after the install has written the store.
     - ``l1_drain_after_grant`` (the store never landed at offset 0 before
       the fix)

3. L2 Races
===========

The races that the Interface Specification gives for the L2 side are run
against the home node model in ``tb_l2_sys``, together with the L2 pipeline,
the L2 MSHRs and the snoop handler. They are listed below with the tests that
cover them. Each random test prints how often it met each race.

======================================================= ======================================
Race                                                    Covered by
======================================================= ======================================
Forward meets a pending writeback, answered from its    ``l2s_directed`` (REQ held, three
data                                                    forwards), every random ``l2s`` test
Inv meets a pending writeback, answered Ack             ``l2s_directed``
Stale Put acknowledged after a forward took the line    ``l2s_directed``, every random ``l2s``
                                                        test
Inv meets an Upgrade, then Data (DR-6)                  ``l2s_directed``, ``l2s_random_tx``,
                                                        ``l2s_reset``, ``l2s_pressure``
Inv meets an Upgrade, then Nack (SR-2)                  ``l2s_directed``
Upgrade of a shared line granted                        ``l2s_directed``, every random ``l2s``
                                                        test
Inv for a line no longer held                           every random ``l2s`` test
Nack handed to the L1 MSHR and the CRU                  ``l2s_directed``, ``l2s_random_tx``,
                                                        ``l2s_reset``, ``l2s_pressure``
Nack of an ownership request dropped                    ``l2s_directed``, ``l2s_random_tx``,
                                                        ``l2s_reset``, ``l2s_pressure``
CompAck only after the fill passed the update stage     every ``l2s`` test
At most one request per line                            every ``l2s`` test, and the home model
32 requests outstanding (DR-8)                          ``l2s_directed``
8 writebacks outstanding                                ``l2s_directed``
Tracked and plain lines snooped back to back (DR-9)     ``l2s_directed``
Reset in mid-traffic                                    ``l2s_reset``, ``l2s_directed``
Data beats with idle cycles between them                ``l2s_beat_gaps``
======================================================= ======================================

4. Snoops of Lines with a Granted Fill
======================================

A forward or Inv of a line that the L1 holds, while the L2 has granted it a
permission fill that the L1 has not installed, is decided without waiting for
the install (Interface Specification, Sections 6.6, 8.1 and 9). A Nack leaves
the fill, and any other outcome cancels it together with its drain store. The
faults that this change must avoid are listed in the following table. In it,
critical marks a case that loses a store, makes a speculative store visible
or lets a transaction commit a value another core has replaced, and high a
hang or a missed 8-cycle target. Each test has a second line with the suffix
``_wins`` that runs it under the requester-wins policy. The results in the
last column are those of the RTL after the change, under both simulators,
with both policies, run through the test runner of ``make test`` on the
directed testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 30 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR-1
     - A plain store drains and misses on line X, which the L1 holds S with R
       set by the transaction, and the L2 answers the miss from its M copy. A
       FwdGetX that wins aborts the transaction and is answered from the L2
       copy. If the queued fill then installs and writes the store while the
       act invalidates X, the store is lost.
     - critical
     - A decision other than Nack cancels the fill with its store, whatever
       the store's flag, and the store drains again with a new request.
     - ``fr1_plain_store_kept`` (passes under both simulators),
       ``l1sb_probe_fill`` (permission rounds), formal ``snoop``
       (``no_install_after_answer``), the L1 checker
       (``no_install_after_cancel``)
   * - FR-2
     - A transactional load misses on line X, absent from the L1, and its
       fill is queued. An Inv decided at once is answered Ack, and the fill
       then installs, sets R and answers the load with the value that the
       writer replaced, which the transaction can commit.
     - critical
     - Only a line that the L1 holds is decided at once. A snoop of a line
       not held waits for the install of its fill, so it finds R set.
     - ``fr2_tx_load_inv`` (passes), ``l1_pipe_probe_fill``,
       ``l1sb_probe_fill``, ``dr7_l2_fill_vs_inv``, the snoop checker
       (``redo_never_answers``)
   * - FR-3
     - Line X is S in the L1 and M in the L2, and the fill of its plain drain
       miss waits behind the fill of line Z of the same set, which must take
       X as its victim because the seven other ways hold W. A FwdGetS of X
       that holds the line while waiting for X's fill deadlocks with Z's
       fill.
     - high (hang)
     - The FwdGetS is decided at once. It is not a Nack, so it cancels X's
       fill, and Z's fill takes X. The plain store drains again.
     - ``fr3_fwdgets_victim`` (passes), the L1 checker
       (``no_install_under_lock``, ``victim_not_locked``),
       ``sr3_snoop_waits_fill``
   * - FR-4
     - A transactional store misses on line X, held S with R clear, and the
       L2 answers from its M copy. An L2 fill of line Y evicts X before the
       L1 install. A probe decided without the W bit of the queued fill
       evicts X with no abort, and the speculative store can reach the home.
     - critical
     - An L2 eviction probe still waits for the L1 install of a queued fill
       of its line, so it sees W and takes the L2 capacity abort. No Put
       carries the speculative store.
     - ``fr4_l2_evict_capacity`` (passes on the RTL after the change under
       both simulators, and fails under the simulator on a copy whose
       eviction probe neither waits for the fill nor counts its set bits),
       the snoop checker (``no_probe_over_fill``)
   * - FR-5
     - A permission fill of held line X takes its first DAT flit in cycle c,
       and a conflicting FwdGetX is accepted a few cycles before or after c.
       Its look is refused while the fill's beats are written, or waits for
       the install, and the answer misses the 8-cycle target.
     - high
     - A look of a held line is not refused during the beats of its
       permission fill, and every snoop entry can hold a probe lock, so no
       look waits for a free lock.
     - ``fr5_forward_fill_beats`` (passes under both simulators),
       ``fill_four_locks`` (passes), and the top-level
       ``bank_transfer_seed2``, ``bank_transfer_seed3``,
       ``bank_transfer_seed5``, ``bank_transfer_seed13`` and ``zipf_mix``,
       which missed the target before the change

5. Forward Progress
===================

A reading of the RTL for waits that nothing bounds, and the directed tests
written for them, found the faults in the following table. Each one lets a
steady stream of other work hold back a request for as long as the stream
lasts, so high marks a possible hang, and medium a rule of the Interface
Specification broken without a hang. The results in the last column are those
of the final RTL, under both simulators, run through the test runner of
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 44 8 30 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR-1
     - A drain miss is the last of three hand-offs to the L1 miss entries,
       and load misses take every entry that frees, so a store waits behind
       a steady stream of load misses.
     - high (hang)
     - A drain refused for want of an entry keeps the next entry that
       frees. Load misses merge but do not allocate while it is kept, and
       the keep lapses after 16 cycles without a drain offer.
     - ``l1_drain_behind_loads``, ``l1m_drain_kept``, the L1 MSHR checker
       and proof (``drain_wait_bound``)
   * - PR-2
     - A fill writes the L1 banks only in a cycle without a drain write, so
       plain stores that hit an M line, one per cycle, keep a fill out of
       the banks and the transaction stalled.
     - high (hang)
     - A fill beat refused by a drain write lowers the drain ready for a
       cycle, so the beat writes within three cycles and the drain is held
       for at most three.
     - ``progress_fill_behind_drains``, the L1 pipeline checker
       (``fill_write_wait_bound``, ``drain_hold_bound``)
   * - PR-3
     - The snoop handler gives an update pass only a pass that no lookup
       takes, so Nacked Invs of one L2 set at one every two cycles keep an
       update, and the L2 lock it holds, waiting.
     - high (hang)
     - After 8 lookup passes with an update waiting, the next pass is the
       update's, and waiting updates go in turn.
     - ``snoop_update_behind_stream``, the snoop checker
       (``update_wait_bounded``)
   * - PR-4
     - Snoop passes go first at P0, so the same stream keeps every L1 miss
       and fill of that L2 set out of the pipeline.
     - high (hang)
     - Once 16 snoop passes have gone past a waiting fill or L1 request,
       the snoop handler holds its lookups until that operation is granted.
     - ``snoop_update_behind_stream``, the L2 pipeline checker
       (``fill_starve_bounded``, ``req_starve_bounded``)
   * - PR-5
     - An L2 eviction probe keeps one of the four data answer slots from its
       entry to its end, so SNP is held with three forwards in the slots.
     - medium
     - The L1 data of an eviction goes to a buffer of its own, which feeds
       only the update pass, and only forwards take answer slots.
     - ``snp_hold_eviction_slot``, the snoop checker and proof
       (``snp_hold_allowed``)
