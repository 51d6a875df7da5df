==========================
Beaufort-HTM Design Review
==========================

1. Method
=========

The architecture was reviewed against the requirements before design work began, by working
concrete cases through it (operations meeting on the same state, full queues, errors and resets in
mid-operation) and by recomputing its budgets, and only faults that a failing case could show were
kept (DR rows). The unit contracts derived from the corrected architecture were reviewed in the
same way (SR rows). Faults found later by reading the RTL or by the tests are kept as WR rows once
a test had failed on them. The rule that decides a snoop of a held line without waiting for its
granted fill was reviewed before it was built (FR rows), and the RTL was read for waits that
nothing bounds (PR rows). Severity is critical for a case that loses a store, makes a speculative store visible
or lets a transaction commit a value that another core has replaced, high for any other loss of
data, break of serializability or hang, and medium for a missed performance target or a rule of
the Interface Specification broken without a hang.

2. Findings
===========

Every finding is listed in the following table with the tests and checks that cover it. They
are run by ``make test`` and ``make formal``, and none of them is listed as failing in the Known
Issues.

.. list-table::
   :header-rows: 1
   :widths: 7 40 9 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Transaction T1 increments counter X and commits, so X stays M in the L1 while the L2 holds
       the old value. T2 reads X, a non-transactional GetX aborts T2, and the answer taken from the
       L2 copy loses the increment of T1.
     - high
     - Only a line with W set is answered from the L2 copy after a snoop-caused abort. Every other
       line is answered as a forward without conflict, with the L1 data where the L1 holds it M.
     - ``dr1_committed_increment``, ``l2_directed``
   * - DR-2
     - A capacity abort invalidates eight W lines of one L1 set and line B refills way 0 in M. The
       L2 still records A0 in way 0, so a FwdGetX for A0 returns or destroys the data of B.
     - high
     - Probes and snoops use their own L1 tag copy and act only after a tag match. The L2 keeps
       only an L1-present hint, which may be stale.
     - ``dr2_capacity_abort_forward``, ``dr2_capacity_abort_forward_backpressure``,
       ``l1_pipe_capacity``, ``l2_directed``
   * - DR-3
     - A transactional store starts a clean-copy push of M line A, and a FwdGetS for A is served
       first, so both levels go to S. The push then makes A E and the store writes it while another
       core holds it S.
     - high
     - The L2 accepts a push only while the line is owned and in the L1, a probe cancels a pending
       push, and the store checks its permission again after the push.
     - ``dr3_push_vs_fwdgets``, ``l1sb_push``, ``l1_pipe_push``, ``l2_directed``
   * - DR-4
     - COMMIT is accepted in cycle t and the bits clear in t+1. A non-transactional FwdGetX of a W
       line resolves in t+1 and aborts, so the core sees the commit succeed while its writes are
       discarded.
     - high
     - The commit point is the commit event in the fixed event order of the conflict resolution
       unit. A snoop decided before it makes the COMMIT answer ABORTED, and one decided after it
       sees the transaction committed.
     - ``dr4_commit_vs_snoop``, ``dr4_commit_vs_snoop_backpressure``, ``abort_commit_seed1``,
       ``abort_commit_seed5``, ``cru_rules_seed1``, ``cru_rules_seed4``
   * - DR-5
     - An R-set L1 victim goes to the L2 and a snoop aborts the transaction one cycle later. The
       eviction then sets a tracked bit that nothing clears, and the idle core Nacks every later
       GetX of the line, so the requester hangs.
     - high
     - Victims carry the epoch of their transaction and set a tracked bit only while it is current.
       Conflicts exist only while a transaction is active.
     - ``dr5_rset_victim_abort``, ``l2_directed``
   * - DR-6
     - C sends an Upgrade for X, which C and D share. The GetX of B invalidates C, which
       acknowledges, but D Nacks, so the home keeps C listed and grants the Upgrade without data,
       and C writes a line it dropped.
     - high
     - An Inv that meets a pending Upgrade is acknowledged and the data is kept in a transient
       state that serves no load. A Grant makes the line M and a Data replaces it.
     - ``dr6_upgrade_grant``, ``dr6_upgrade_data``, ``dr6_upgrade_data_backpressure``,
       ``l2_directed``, ``l2s_directed``
   * - DR-7
     - A transactional load sets R in the cycle in which an Inv reads R clear and invalidates the
       line, so the read leaves the read set. An L2-hit fill in flight to the L1 is missed by an
       Inv in the same way.
     - high
     - A probe is atomic against loads. Loads of the line wait from the read of the set bits to the
       act, loads already in the pipeline count as R, and a snoop waits for an L1 fill of its line
       in flight.
     - ``dr7_txload_vs_inv``, ``dr7_l2_fill_vs_inv``, ``l1sb_probe_load``, ``l1sb_probe_fill``,
       ``l1_pipe_probe_load``, ``l1_pipe_probe_fill``, ``l2_directed``, the L2 checker
   * - DR-8
     - Every L2 request comes from one of the 16 L1 miss entries, so at most 16 of the 32 L2
       request entries can be used.
     - high
     - The store buffer sends ownership requests straight to the L2 and writebacks have 8 entries
       of their own. A store whose ownership request is still open is answered retry and waits in
       the store buffer, so it takes no miss entry that a load needs.
     - ``dr8_outstanding_peak``, ``dr8_outstanding_loads_first``, ``l2s_directed``
   * - DR-9
     - Tracked bits in flops take 16,384 bits at full size, four times the limit for flop arrays,
       and in a RAM they cannot be cleared within the 3-cycle commit.
     - high
     - Tracked bits are kept in the L2 state RAM with one current flag per L2 set in flops. Commit
       and abort clear the flags, and a tracked bit counts only while the flag of its set is set.
     - ``l2_directed``, ``dr5_rset_victim_abort``, ``corner_l2_evict_rset``
   * - DR-10
     - k FwdGetS messages answered with AckData are followed by a conflicting FwdGetX. Answered in
       order, its Nack leaves after 5 + k cycles, which misses the 8-cycle limit for k of 4 or
       more.
     - high
     - Answers without data pass queued data answers at each RSP message boundary, so answers for
       different lines may leave out of forward order.
     - ``dr10_conflict_latency``, ``l2_directed``, ``snoop_latency``, ``snoop_random_seed1`` to
       ``snoop_random_seed8``
   * - DR-11
     - With banks on address bits [4:3] and two in-order load ports, random loads collide in a
       quarter of the cycles, which limits the rate to 1.75 loads per cycle against the target of
       1.9.
     - high
     - Each load port has a four-entry queue, and a scheduler issues two bank-disjoint loads per
       cycle from both queues.
     - ``l1_pipe_throughput``, ``l1sb_throughput``, ``l1sb_banks``, ``throughput``
   * - SR-1
     - A probe takes a line between the permission check and the bank write of a store drain, so
       the store is written into a line the core no longer owns and is lost.
     - high
     - Probes are atomic against the drain too. A drain past its permission check writes before the
       probe reads the state, and an earlier drain waits and checks again.
     - ``sr1_drain_vs_fwdgetx``, ``sr1_drain_vs_fwdgetx_backpressure``, ``l1_pipe_probe_drain``
   * - SR-2
     - The line of an outstanding Upgrade is invalidated and the Upgrade is then Nacked. The data
       kept in the transient state stays, and a later Grant would make the stale copy M.
     - high
     - A Nack in the transient state invalidates the kept copy before the request entry frees, and
       every retry is sent as GetX.
     - ``dr6_upgrade_nack``, ``l2s_directed``
   * - SR-3
     - A snoop waits in the L2 pipeline for an L1 fill of its line, and the fill needs an L1
       eviction, which needs the L2 pipeline, so both wait forever.
     - high
     - The waiting snoop is parked outside the L2 pipeline, which goes on serving the eviction and
       other lines.
     - ``sr3_snoop_waits_fill``, ``sr3_snoop_waits_fill_backpressure``, ``l1_pipe_probe_fill``
   * - SR-4
     - A nested BEGIN is held while an abort is applied and is accepted as the BEGIN of a new outer
       transaction once the depth is 0, so the later COMMIT of the core commits work it believes
       aborted.
     - high
     - From the abort to the restart handshake every command is answered ABORTED and the depth
       stays 0.
     - ``sr4_nested_begin_abort``, ``core_port_random``, ``core_port_seed7``, ``restart_window``
   * - SR-5
     - A conflicting forward whose answer needs data waits behind the queued data answers of
       earlier forwards and misses the 8-cycle limit.
     - medium
     - The answer of a conflicting forward passes queued answers at the next message boundary, and
       no other data answer starts in the cycle before its L1 data arrives. Its L1 act goes ahead
       of the acts of earlier snoops.
     - ``sr5_conflict_data_latency``, ``sr5_conflict_l1_data_latency``, ``dr10_conflict_latency``,
       ``l2_directed``, ``snoop_random_seed1`` to ``snoop_random_seed8``
   * - WR-1
     - Eight Puts wait for their PutAcks and a ninth owned victim waits in the L2 writeback
       register for an entry. A FwdGetX of that line waits for a PutAck, so its answer, and SNP
       once the snoop entries fill, wait on the home.
     - high
     - An owned victim is read into the writeback register only while a writeback entry is free,
       and a snoop that meets a writeback entry is answered from it without waiting for the PutAck.
     - ``l2_snoop_meets_pute``, ``l2_snoop_meets_putm``, ``l2_snoop_meets_putm_backpressure``
   * - WR-2
     - The ownership request of a transactional store is still open when its transaction aborts,
       and 255 more transactions begin and abort. The 8-bit epoch returns to the value of the
       request, which then counts as pending work of the new transaction and holds its COMMIT.
     - high
     - Each L2 MSHR request entry has a current flag that is cleared at the first epoch change, and
       the pending flag and the Nack marks use it in place of an epoch compare. The restart also
       waits for every request of the aborted transaction, so no request stays open across the
       aborts.
     - ``l2_stale_request_epoch_wrap``, ``own_late_restart``
   * - WR-3
     - An L1 miss entry is Nacked again and again on a contended line, and every retry delay is
       drawn from the whole range between the bounds, so repeated Nacks do not spread the retries.
     - medium
     - The delay range grows with the Nacks of the entry, from an eighth of the span at the first
       Nack to the whole span from the fourth on (Interface Specification, Section 10.3).
     - ``backoff_bounds_counters``, ``l1m_backoff_growth``, every test of ``tb_l1_mshr``
   * - WR-4
     - A transactional store sends an ownership request and the transaction aborts before the
       request passes the L2 update stage. The L2 stamps the request with the next epoch, so the
       next COMMIT waits for the answer to the old request.
     - high
     - The ownership request carries the epoch of its store, and the L2 stamps its entry with it.
     - ``l1_own_after_abort``
   * - WR-5
     - A transactional load whose eight bytes all come from the store buffer is answered at once
       and sets no R bit. A transaction that reads a fallback lock as free from its own buffered
       release then commits while another core holds the lock.
     - high
     - Only a non-transactional load is answered from the store buffer alone. A transactional load
       hits or misses as usual, with the forwarded bytes merged into its answer.
     - ``bank_transfer``, ``l1_pipe_random_tx``
   * - WR-6
     - A drain meets an entry of its line that asks for write permission and holds no drain, in the
       cycle of the entry's install. The drain is taken but never woken, so the store buffer waits
       forever. Only the unit's own stimulus reaches this merge.
     - high
     - The L1 MSHRs refuse a drain in the cycle of the install of its entry, and the L1 pipeline
       replays it.
     - ``l1m_drain_merge``
   * - WR-7
     - A transactional load at stage L1 in the cycle of the commit pulse hits and is answered
       ``LdOk`` after the commit point, where ``LdAborted`` is required.
     - medium
     - The commit pulse counts as the end of the transaction at stage L1, as the abort pulse does.
     - No test of its own. The L1 pipeline unit tests pass with the fix.
   * - WR-8
     - A probe look locks a line in the cycle in which a fill chooses it as victim, the fill
       installs another line in that way, and the probe act then invalidates or downgrades the new
       line, which loses its data when it is M.
     - high
     - A victim taken by the L2 clears the hit of every lock of its way, and an act in the cycle of
       the hand-off is not applied. An invalidated victim is not offered.
     - ``l1sb_probe_random``, ``l1sb_probe_random_tx``
   * - WR-9
     - A plain store drains into a W line of the running transaction and is at stage D1 in the
       cycle of the commit pulse. Its write at D2 sets W after the commit, so a later abort
       invalidates a committed line.
     - high
     - A commit pulse at D1 clears the W mark of the write at D2.
     - ``l1sb_random_dense``
   * - WR-10
     - A snoop aborts a transaction while two held load misses and two L2 hits fill the L1, and the
       restart is raised 25 cycles after the last DAT flit, 26 under Verilator, against the limit
       of 24.
     - medium
     - An L1 miss entry counts as ended in the cycle of its install answer.
     - ``abort_conflict_tx``, ``abort_fallback_lock``
   * - WR-11
     - A second Inv round meets a line kept S after an Inv met its Upgrade, and frees the kept way.
       The Grant finds no line, CompAck still leaves, and the block asks the home for a line that
       the home records as owned.
     - high
     - An Inv with the Upgrade of its line pending keeps a line found in S or already kept.
     - ``l2_grant_after_abort``, ``reset_seed2``
   * - WR-12
     - An abort meets the Data of its misses and the L2 hits of its loads reaching the L1 together.
       The L1 installs one line at a time, and the restart comes 25 to 29 cycles after the later of
       the abort point and the last DAT flit, against 24.
     - medium
     - A request of the ended epoch leaves the fill status a cycle after the L2 has taken its last
       DAT flit or answered it, so the restart does not wait for L1 installs. Ended work is marked
       by flags, so a later install sets no bit.
     - ``abort_conflict_tx``, ``abort_fallback_lock``, ``abort_l1_capacity_fill_in_flight``,
       ``abort_many_fills``, ``abort_many_fills_victims``, formal ``abort_commit``
       (``restart_after_fills``), ``randinit``
   * - WR-13
     - The L1 MSHRs decide the status of a load answer when they load their answer register, so a
       transactional answer taken a cycle later, at or after an abort point, is ``LdOk`` where
       ``LdAborted`` is required.
     - medium
     - The L1 MSHRs flag a held answer whose transaction ends before it is taken, and the L1
       pipeline passes a flagged answer on as ``LdAborted`` with zero data.
     - ``abort_l2_capacity_fill_in_flight``, the answer check of every test of ``tb_l1_mshr``
   * - WR-14
     - A plain store misses on a line that other cores keep reading. The FwdGetS of the next reader
       locks the line as the woken drain reaches D0, the line goes back to S, and the store misses
       again, round after round.
     - high
     - The install of the fill of a missed drain writes the store, and the store buffer entry is
       done without being sent again.
     - ``l1_drain_after_grant``, ``zipf_mix``, ``hot_counter_rw``
   * - WR-15
     - Every L1 set holds M lines, plain loads fill the L2 fill queue, and transactional L2 hits
       wait behind them when the transaction aborts. Each counts for the restart until it has a
       queue entry, and the restart comes 57 cycles after the ABORT, against 30.
     - medium
     - A request of an ended transaction counts for the restart only from its L2 MSHR grant to its
       last DAT flit. Such a request that misses in the L2 is handed back to its L1 MSHR and never
       reaches the fabric.
     - ``abort_hits_behind_fills``, ``abort_misses_behind_fills``, ``l1m_abort_retry``,
       ``l1m_backpressure``, formal ``l1_mshr_retry``
   * - WR-16
     - Under the rule of the FR rows, a FwdGetS that follows each CompAck finds the Grant fill of a
       plain store not yet installed, takes the line and cancels the fill with the store, round
       after round.
     - high
     - The snoop handler holds a CompAck while an L1 fill of its line is queued or on its way, so
       the next snoop of the line comes after the install has written the store.
     - ``l1_drain_after_grant``
   * - WR-17
     - A Nacked transactional load is retried while plain load misses of full L1 sets are
       answered just ahead of it. The L1 installs one fill at a time, each with its victim, and
       the stall ends only when the first beat of the retry's fill reaches its L1 miss entry, so
       ``STALL_CYCLES`` grows by about 12 cycles for each fill ahead and passes the bound of 32
       cycles after the last DAT flit. A snoop stream that keeps the fill out of the L2 does the
       same.
     - medium
     - The L2 MSHRs report whether the answer of an L1 request is Data, Grant or a Nack, and the
       L1 miss entry ends its stall in the cycle after the last DAT flit of a Data or Grant.
     - ``stall_end_fills_ahead_0`` to ``stall_end_fills_ahead_8`` and the other ``stall_end_*``
       tests, ``stall_random_seed1`` to ``stall_random_seed4``, the L1 MSHR checker and proof
       (``l1_mshr_retry``)
   * - WR-18
     - A conflicting FwdGetX of a line held M in the L1 arrives while its L2 set is in the
       pipeline with another operation, so its lookup starts a cycle late, and an L1 fill of
       another line of its L1 set installs in the cycle of its look. The look is refused for a
       cycle and the answer leaves after 9 cycles. A request that left the writeback wait with
       16 passes counted could meet such a snoop with the lookup hold in the same way.
     - medium
     - An L1 install waits in a cycle in which a look of its set is offered, and SNP is held after
       it. The pass count of a request restarts while its line is in the writeback register, a
       late snoop keeps the cycle before its lookup free of snoop passes, and a waiting lookup pick
       is passed by a due snoop at most once.
     - ``fwd_fill_l1_install``, ``fwd_fill_sweep_plain``, ``fwd_fill_sweep_ahead_two``, the
       ``fwdhunt_*`` tests, the L1 pipeline checker (``no_install_in_look_set``), the snoop
       checker (``lookup_on_time``, ``lookup_start_bounded``), ``l2s_random``, ``l2s_beat_gaps``
   * - FR-1
     - A plain drain miss of line X, held S with R set, is answered from the M copy of the L2. A
       winning FwdGetX aborts the transaction and is answered from the L2 copy, and the queued fill
       then writes the store into a line the act invalidates.
     - critical
     - A decision other than Nack cancels the fill with its store, and the store drains again with
       a new request.
     - ``fr1_plain_store_kept``, ``fr1_plain_store_kept_wins``, ``l1sb_probe_fill``, formal
       ``snoop`` (``no_install_after_answer``), the L1 checker (``no_install_after_cancel``)
   * - FR-2
     - A transactional load misses on line X, absent from the L1. An Inv decided at once is
       answered Ack, and the fill then installs and answers the load with a value the writer has
       replaced, which the transaction can commit.
     - critical
     - Only a line that the L1 holds is decided at once. A snoop of a line not held waits for the
       install of its fill and finds R set.
     - ``fr2_tx_load_inv``, ``fr2_tx_load_inv_wins``, ``l1_pipe_probe_fill``, ``l1sb_probe_fill``,
       ``dr7_l2_fill_vs_inv``, the snoop checker (``redo_never_answers``)
   * - FR-3
     - The fill of a plain drain miss of line X waits behind the fill of line Z of the same set,
       which must take X as victim. A FwdGetS of X that waits for the fill of X deadlocks with the
       fill of Z.
     - high
     - The FwdGetS is decided at once and cancels the fill of X, which frees X for Z. The plain
       store drains again.
     - ``fr3_fwdgets_victim``, ``fr3_fwdgets_victim_wins``, the L1 checker
       (``no_install_under_lock``, ``victim_not_locked``), ``sr3_snoop_waits_fill``
   * - FR-4
     - A transactional store misses on line X, held S with R clear, and an L2 fill of line Y evicts
       X before the L1 install. A probe decided without the W bit of the queued fill evicts X with
       no abort, and the speculative store can reach the home.
     - critical
     - An L2 eviction probe waits for the L1 install of a queued fill of its line, so it sees W and
       takes the L2 capacity abort.
     - ``fr4_l2_evict_capacity``, ``fr4_l2_evict_capacity_wins``, the snoop checker
       (``no_probe_over_fill``)
   * - FR-5
     - A permission fill of held line X takes its first DAT flit in cycle c and a conflicting
       FwdGetX arrives near c. Its look is refused during the fill beats or waits for the install,
       and the answer misses the 8-cycle limit.
     - medium
     - A look of a held line is not refused during the beats of its permission fill, and every
       snoop entry can hold a probe lock.
     - ``fr5_forward_fill_beats``, ``fr5_forward_fill_beats_wins``, ``fill_four_locks``,
       ``bank_transfer_seed2``, ``bank_transfer_seed3``, ``bank_transfer_seed5``,
       ``bank_transfer_seed13``, ``zipf_mix``
   * - PR-1
     - A drain miss is the last of three hand-offs to the L1 miss entries and load misses take
       every entry that frees, so a store waits behind a steady stream of load misses.
     - high
     - A drain refused for want of an entry keeps the next entry that frees, and the keep lapses
       after 16 cycles without a drain offer.
     - ``l1_drain_behind_loads``, ``l1m_drain_kept``, the L1 MSHR checker and proof
       (``drain_wait_bound``)
   * - PR-2
     - A fill writes the L1 banks only in a cycle without a drain write, so plain stores that hit
       an M line, one per cycle, keep a fill out of the banks and its transaction stalled.
     - high
     - A fill beat refused by a drain write lowers the drain ready for a cycle, so the beat is
       written within three cycles.
     - ``progress_fill_behind_drains``, the L1 pipeline checker (``fill_write_wait_bound``,
       ``drain_hold_bound``)
   * - PR-3
     - The snoop handler gives an update pass only a pass that no lookup takes, so Nacked Invs of
       one L2 set at one every two cycles keep an update, and the L2 lock it holds, waiting.
     - high
     - After 8 lookup passes with an update waiting, the next pass is the update's, and waiting
       updates go in turn.
     - ``snoop_update_behind_stream``, the snoop checker (``update_wait_bounded``)
   * - PR-4
     - Snoop passes go first at P0, so the same stream keeps every L1 miss and fill of that L2 set
       out of the pipeline.
     - high
     - Once 16 snoop passes have gone past a waiting fill, L1 miss, L1 victim, clean-copy push or
       ownership request, the snoop handler holds its lookups until that operation is granted, so
       each waits for at most 25 passes. The count of an L1 miss or ownership request starts again
       while its line is in the writeback register.
     - ``snoop_update_behind_stream``, ``snoop_stream_victim_dirty``, ``snoop_stream_victim_stored``,
       ``snoop_stream_victim_clean``, ``snoop_stream_push``, ``snoop_stream_ownership``, the L2
       pipeline checker (``fill_starve_bounded``, ``req_starve_bounded``,
       ``victim_starve_bounded``, ``push_starve_bounded``, ``own_starve_bounded``)
   * - PR-5
     - An L2 eviction probe keeps one of the four data answer slots from its entry to its end, so
       SNP is held with three forwards in the slots.
     - medium
     - The L1 data of an eviction goes to a buffer of its own that feeds only the update pass, and
       only forwards take answer slots.
     - ``snp_hold_eviction_slot``, the snoop checker and proof (``snp_hold_allowed``)
   * - PR-6
     - A stream of one conflicting forward per cycle meets the snoop-lookup hold of the L2 arbiter
       or a forced update pass. Each pass given away leaves an accepted snoop waiting for its
       lookup, the wait lasts as long as the stream, and forwards are answered after up to 12
       cycles.
     - medium
     - SNP is held in every cycle in which an accepted snoop could not start its lookup in time:
       from the 15th snoop pass past a waiting operation, before a forced update pass, while two
       snoops wait and after an L1 fill waited for a look. The snoop due in a cycle is picked
       first, and SNP is held until a waiting pick that it passed has started, so every accepted
       snoop starts its lookup in the next cycle, or in the one after when its L2 set or line was
       still in the pipeline.
     - ``fwd_hold_latency_chain``, ``fwd_hold_latency_wins``, the snoop checker
       (``snp_hold_allowed``, ``lookup_start_bounded``, ``lookup_on_time``)
   * - PR-7
     - A GetS or GetX of a set pins a free way while a fill of that set waits in the L2 MSHRs
       behind the fill held for the pipeline, where the Interface Specification asks for a
       writeback reservation.
     - low
     - The L2 MSHRs show every entry whose answer waits to enter the L2, and no way is pinned
       while one of them belongs to the set.
     - ``l2s_pinned``, the L2 pipeline checker (``claim_without_waiting_fill``)
