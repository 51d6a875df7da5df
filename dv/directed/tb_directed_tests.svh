// =============================================================================
// tb_directed_tests.svh : directed race scenarios of tb_directed
// =============================================================================

  // ===========================================================================
  // DR-1 committed increment under a non-transactional FwdGetX
  // ===========================================================================

  task automatic dr1_committed_increment();
    line_addr_t line = line_at(1, 0);
    word_t      old_value;
    word_t      new_value;
    message_t   answer;
    int         latency;

    old_value = word_of(memory_of(line), 0);
    new_value = old_value + 1;

    // T1 increments and commits
    command_expect(CmdBegin, CmdOk, 1, "T1 begin");
    load_expect(word_at(line, 0), 1'b1, old_value, "T1 read");
    store(word_at(line, 0), new_value, 1'b1);
    command_expect(CmdCommit, CmdOk, 0, "T1 commit");

    // T2 reads, then a non-transactional writer takes the line
    command_expect(CmdBegin, CmdOk, 1, "T2 begin");
    load_expect(word_at(line, 0), 1'b1, new_value, "T2 read");
    snoop_and_answer(MsgFwdGetX, line, HigherId, '0, 1'b0, answer, latency);
    if (answer.msg != MsgAckData) begin
      fail($sformatf("FwdGetX answered %s", answer.msg.name()));
    end else if (answer.data != with_word(pattern(line, 0), 0, new_value)) begin
      fail($sformatf("AckData word 0 is 0x%0h, expected the committed 0x%0h",
                     word_of(answer.data, 0), new_value));
    end
    if (answer.state != MesiM) fail("AckData of a line written in the L1 is not M");
    expect_restart(CauseConflictNtx, "T2 abort");

    // Line comes back from the home with the increment
    command_expect(CmdBegin, CmdOk, 1, "T3 begin");
    load_expect(word_at(line, 0), 1'b1, new_value, "T3 read");
    command_expect(CmdCommit, CmdOk, 0, "T3 commit");
    check_quiet("dr1");
  endtask

  // ===========================================================================
  // Start from unknown state: idle, then registers and DR-1
  // ===========================================================================

  task automatic xstart();
    logic [31:0] commits_before;
    logic [31:0] value;

    while (cycle < int'(IdleCycles)) tick();
    note("idle cycles done");

    apb_read(12'h004, value);
    if (value != 32'd32) fail($sformatf("initial level register reads 0x%0h, expected 0x20", value));
    apb_write(12'h004, value);
    apb_read(12'h100, commits_before);

    dr1_committed_increment();

    apb_read(12'h100, value);
    if (value != commits_before + 2) begin
      fail($sformatf("commit counter went from %0d to %0d, expected 2 more", commits_before, value));
    end
  endtask

  // ===========================================================================
  // Shared steps
  // ===========================================================================

  // Scripted requests are served as the one-core home would, for a while
  task automatic serve_scripted(int cycles);
    message_t m;
    repeat (cycles) begin
      tick();
      while (script_req_q.size() > 0) begin
        m = script_req_q.pop_front();
        serve_auto(m);
      end
    end
  endtask

  task automatic wait_compack(line_addr_t line, int timeout = ReqTimeout);
    int waited = 0;
    while (compack_due.exists(line) && compack_due[line] > 0) begin
      tick();
      if (++waited > timeout) begin
        hang($sformatf("no CompAck for line 0x%0h", line));
        return;
      end
    end
  endtask

  function automatic bit permission_sent(line_addr_t line, int since);
    foreach (req_log[i]) begin
      if (req_log[i].addr == line && req_log[i].cycle >= since
          && req_log[i].msg inside {MsgGetX, MsgUpgrade}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit request_sent(line_addr_t line, msg_e msg, int since);
    foreach (req_log[i]) begin
      if (req_log[i].addr == line && req_log[i].cycle >= since && req_log[i].msg == msg) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int count_requests(msg_e msg);
    int count = 0;
    foreach (script_req_q[i]) count += (script_req_q[i].msg == msg);
    return count;
  endfunction

  task automatic expect_answer(line_addr_t line, msg_e msg, output message_t answer, input string what);
    expect_rsp(line, answer);
    if (answer.msg != msg) fail($sformatf("%s: answered %s, expected %s", what, answer.msg.name(), msg.name()));
  endtask

  task automatic restart_within(int event_cycle, string what);
    int waited = 0;
    int start;
    while (restart_cycle_q.size() == 0) begin
      tick();
      if (++waited > ReqTimeout) begin
        hang($sformatf("%s: no restart", what));
        return;
      end
    end
    start = event_cycle > dat_last_cycle ? event_cycle : dat_last_cycle;
    note($sformatf("%s: restart raised %0d cycles after the later of the event and the last DAT flit",
                   what, restart_cycle_q[0] - start));
    if (restart_cycle_q[0] - start > int'(RestartLimit)) begin
      fail($sformatf("%s: restart after %0d cycles", what, restart_cycle_q[0] - start));
    end
  endtask

  // ===========================================================================
  // DR-2 forward for a line freed by a capacity abort
  // ===========================================================================

  task automatic dr2_capacity_abort_forward();
    line_addr_t written [8];
    line_addr_t refill = line_at(9, 0);
    word_t      value  = 64'hB0B0_0000_0000_0001;
    message_t   answer;
    int         latency;

    command_expect(CmdBegin, CmdOk, 1, "begin");
    for (int k = 0; k < 8; k++) begin
      written[k] = line_at(k + 1, 0);
      store(word_at(written[k], 1), 64'hC0DE_0000 + k, 1'b1);
    end
    drain_wait(200);

    // Ninth line of the set finds every way with W set
    load_expect(word_at(refill, 0), 1'b0, word_of(memory_of(refill), 0), "refill load");
    expect_restart(CauseL1Capacity, "capacity abort");

    // Refilled line becomes M
    store(word_at(refill, 2), value, 1'b0);
    drain_wait();

    // Old lines answer with their value before the transaction
    for (int k = 0; k < 8; k++) begin
      snoop_and_answer(MsgFwdGetX, written[k], HigherId, '0, 1'b0, answer, latency);
      if (answer.msg != MsgAckData) begin
        fail($sformatf("FwdGetX of old line %0d answered %s", k, answer.msg.name()));
      end else if (answer.data != pattern(written[k], 0)) begin
        fail($sformatf("old line %0d: word 1 0x%0h, word 2 0x%0h", k, word_of(answer.data, 1),
                       word_of(answer.data, 2)));
      end
    end

    load_expect(word_at(refill, 2), 1'b0, value, "refilled line after forwards");
    snoop_and_answer(MsgFwdGetX, refill, HigherId, '0, 1'b0, answer, latency);
    if (answer.msg != MsgAckData || answer.data != with_word(pattern(refill, 0), 2, value)) begin
      fail($sformatf("refilled line forward: %s word 2 0x%0h", answer.msg.name(), word_of(answer.data, 2)));
    end
    if (answer.state != MesiM) fail("refilled line written in the L1 is not answered M");
    check_quiet("dr2");
  endtask

  // ===========================================================================
  // DR-3 clean-copy push racing a FwdGetS
  // ===========================================================================

  task automatic dr3_push_vs_fwdgets();
    for (int offset = 5; offset >= 0; offset--) begin
      line_addr_t  line      = line_at(20 + offset, 1);
      word_t       committed = 64'h1111_0000 + offset;
      word_t       written   = 64'h2222_0000 + offset;
      message_t    answer;
      cmd_rsp_t    rsp;
      int          number;
      int          accepted;
      bit          aborted;
      logic [31:0] status_reg;

      store(word_at(line, 0), committed, 1'b0);
      drain_wait();
      command_expect(CmdBegin, CmdOk, 1, "begin");

      fork
        store(word_at(line, 0), written, 1'b1);
        begin
          tick(offset);
          number = send_snp(MsgFwdGetS, line, HigherId, '0, 1'b0);
        end
      join
      wait_snp_accepted(number, accepted);
      expect_answer(line, MsgAckData, answer, $sformatf("offset %0d", offset));
      home_after_snoop(answer, MsgFwdGetS);
      if (word_of(answer.data, 0) != committed) begin
        fail($sformatf("offset %0d: FwdGetS answered 0x%0h, expected the committed 0x%0h", offset,
                       word_of(answer.data, 0), committed));
      end

      tick(40);
      apb_read(12'h010, status_reg);
      note($sformatf("offset %0d: STATUS 0x%0h, restart %0b before COMMIT", offset, status_reg,
                     restart_valid || restart_q.size() > 0));
      command(CmdCommit, rsp);
      tick(40);
      aborted = restart_q.size() > 0;
      note($sformatf("offset %0d: COMMIT %s, restart %0b", offset, rsp.status.name(), aborted));
      if (rsp.status == CmdOk) begin
        if (aborted) fail($sformatf("offset %0d: COMMIT OK and a restart", offset));
        if (!permission_sent(line, accepted)) begin
          fail($sformatf("offset %0d: store committed into a line held S without a new request", offset));
        end
        load_expect(word_at(line, 0), 1'b0, written, "committed value");
      end else if (rsp.status == CmdAborted && rsp.depth == 0) begin
        expect_restart(CauseConflictNtx, "push race abort");
        load_expect(word_at(line, 0), 1'b0, committed, "value after abort");
      end else begin
        fail($sformatf("offset %0d: COMMIT answered %s", offset, rsp.status.name()));
      end
    end
    check_quiet("dr3");
  endtask

  // ===========================================================================
  // DR-4 COMMIT and a conflicting snoop in one window
  // ===========================================================================

  task automatic dr4_commit_vs_snoop();
    for (int offset = -3; offset <= 4; offset++) begin
      int         round    = offset + 3;
      line_addr_t line     = line_at(40 + round, 2);
      word_t      original = word_of(memory_of(line), 0);
      word_t      written  = 64'h4444_0000 + round;
      message_t   answer;
      cmd_rsp_t   rsp;
      int         number;
      int         accepted;

      fetch_line(line, "fetch");
      command_expect(CmdBegin, CmdOk, 1, "begin");
      store(word_at(line, 0), written, 1'b1);
      drain_wait(30);

      fork
        begin
          if (offset > 0) tick(offset);
          command(CmdCommit, rsp);
        end
        begin
          if (offset < 0) tick(-offset);
          number = send_snp(MsgFwdGetX, line, HigherId, '0, 1'b0);
          wait_snp_accepted(number, accepted);
          expect_answer(line, MsgAckData, answer, $sformatf("offset %0d", offset));
          home_after_snoop(answer, MsgFwdGetX);
        end
      join

      note($sformatf("offset %0d: COMMIT %s, answer word 0x%0h", offset, rsp.status.name(),
                     word_of(answer.data, 0)));
      if (rsp.status == CmdOk && rsp.depth == 0) begin
        if (word_of(answer.data, 0) != written) fail($sformatf("offset %0d: COMMIT OK, answer lacks the store", offset));
        expect_no_restart($sformatf("offset %0d", offset), 40);
      end else if (rsp.status == CmdAborted && rsp.depth == 0) begin
        if (word_of(answer.data, 0) != original) fail($sformatf("offset %0d: COMMIT ABORTED, answer has the store", offset));
        expect_restart(CauseConflictNtx, $sformatf("offset %0d", offset));
      end else begin
        fail($sformatf("offset %0d: COMMIT answered %s depth %0d", offset, rsp.status.name(), rsp.depth));
      end
    end
    check_quiet("dr4");
  endtask

  // ===========================================================================
  // DR-5 read-set victim, then an abort
  // ===========================================================================

  task automatic dr5_rset_victim_abort();
    for (int round = 0; round < 2; round++) begin
      line_addr_t kept  = line_at(50 + 20 * round, 3);
      line_addr_t other = line_at(51 + 20 * round, 3);
      word_t      data;
      ld_status_e status;
      message_t   answer;
      int         latency;

      command_expect(CmdBegin, CmdOk, 1, "begin");
      load_expect(word_at(kept, 0), 1'b1, word_of(memory_of(kept), 0), "read kept");
      load_expect(word_at(other, 0), 1'b1, word_of(memory_of(other), 0), "read other");

      // Eight more lines of the L1 set push the read-set lines out
      for (int k = 0; k < 8; k++) begin
        line_addr_t filler = line_at(52 + 20 * round + k, 3);
        int         id;
        issue_load(k % 2, word_at(filler, 0), 1'b0, id);
      end

      if (round == 0) begin
        snoop_and_answer(MsgFwdGetX, other, HigherId, '0, 1'b0, answer, latency);
        if (answer.msg != MsgAckData || answer.data != memory_of(other)) fail("aborting forward answer");
        expect_restart(CauseConflictNtx, "snoop abort");
      end else begin
        command_expect(CmdAbort, CmdAborted, 0, "explicit abort", 8'h33);
        expect_restart(CauseExplicit, "explicit abort");
      end
      tick(100);

      // The idle core must not Nack
      snoop_and_answer(MsgFwdGetX, kept, HigherId, '0, 1'b1, answer, latency);
      if (answer.msg != MsgAckData) fail($sformatf("round %0d: idle core answered %s", round, answer.msg.name()));
      else if (answer.data != pattern(kept, 0)) fail("idle core answer data");
      snoop_and_answer(MsgFwdGetX, line_at(52 + 20 * round, 3), HigherId, lvl(40), 1'b1, answer, latency);
      if (answer.msg != MsgAckData) fail($sformatf("round %0d: idle core answered %s", round, answer.msg.name()));
    end
    command_expect(CmdBegin, CmdOk, 1, "begin after");
    command_expect(CmdCommit, CmdOk, 0, "commit after");
    check_quiet("dr5");
  endtask

  // ===========================================================================
  // DR-6 and SR-2 Upgrade meeting an Inv
  // ===========================================================================

  task automatic dr6_upgrade(string variant);
    line_addr_t  line    = line_at(60, 4);
    line_data_t  kept    = pattern(line, 0);
    line_data_t  current = pattern(line, 7);
    word_t       value   = 64'h6666_0000_0000_0006;
    logic        tx      = (variant == "nack");
    message_t    m;
    message_t    answer;
    int          latency;
    int          nacked;
    int          id;
    word_t       data;
    ld_status_e  status;
    logic [31:0] status_reg;

    gets_state[line] = MesiS;
    fetch_line(line, "shared copy");
    scripted[line] = 1'b1;

    if (tx) command_expect(CmdBegin, CmdOk, 1, "begin");
    store(word_at(line, 0), value, tx);
    expect_req(line, m);
    if (m.msg != MsgUpgrade) fail($sformatf("store to an S line sent %s", m.msg.name()));
    if (m.tx != tx || m.level != '0) fail($sformatf("Upgrade fields: %s", msg_text(m)));

    // Another writer invalidates the shared copy
    snoop_and_answer(MsgInv, line, HigherId, '0, 1'b0, answer, latency);
    if (answer.msg != MsgAck) fail($sformatf("Inv under an Upgrade answered %s", answer.msg.name()));
    memory[line] = current;

    case (variant)
      "grant": begin
        send_grant(line);
        wait_compack(line);
        load_expect(word_at(line, 1), 1'b0, word_of(kept, 1), "kept data after Grant");
        load_expect(word_at(line, 0), 1'b0, value, "store after Grant");
        current = kept;
      end
      "data": begin
        send_data(line, MesiM, current);
        wait_compack(line);
        load_expect(word_at(line, 1), 1'b0, word_of(current, 1), "new data after Data");
        load_expect(word_at(line, 0), 1'b0, value, "store after Data");
      end
      default: begin
        send_nack(line, NackerId, lvl(40));
        wait_dat_idle();
        nacked = dat_last_cycle;
        // The store waits in the store buffer until its ownership request has ended, so
        // its drain miss leaves after the Nack. The load is issued once that request is
        // seen and joins it. Issued earlier, it could send a GetS first, which the
        // interface also allows.
        expect_req(line, m);
        issue_load(1, word_at(line, 1), 1'b0, id);
        if (m.msg != MsgGetX) fail($sformatf("retry after a Nack of a lost Upgrade is %s", m.msg.name()));

        // A Nacked drain miss takes L_init - 1 and waits for the backoff. A
        // Nacked ownership request is dropped, so the drain miss that follows
        // may leave at once and without a level.
        apb_read(12'h010, status_reg);
        note($sformatf("request after the Nack: %s, %0d cycles later, STATUS 0x%0h", msg_text(m),
                       m.cycle - nacked, status_reg));
        if (m.level == lvl(31)) begin
          if (m.cycle - nacked < 4 || m.cycle - nacked > 64 + 32) begin
            fail($sformatf("retry %0d cycles after the Nack", m.cycle - nacked));
          end
        end else if (m.level != '0 || status_reg[5]) begin
          fail($sformatf("request level %s with STATUS 0x%0h", level_text(m.level), status_reg));
        end
        if (ld_done[1][id] && ld_data[1][id] == word_of(kept, 1)) fail("load served from the copy kept without permission");
        tick(10);
        send_data(line, MesiM, current);
        wait_compack(line);
        wait_load(1, id, data, status);
        if (status != LdOk || data != word_of(current, 1)) begin
          fail($sformatf("load after the Nack returned 0x%0h, expected 0x%0h", data, word_of(current, 1)));
        end
        command_expect(CmdCommit, CmdOk, 0, "commit");
      end
    endcase

    dir_owner[line] = 1'b1;
    snoop_and_answer(MsgFwdGetX, line, HigherId, '0, 1'b0, answer, latency);
    if (answer.msg != MsgAckData || answer.data != with_word(current, 0, value)) begin
      fail($sformatf("final FwdGetX: %s word 0 0x%0h word 1 0x%0h", answer.msg.name(),
                     word_of(answer.data, 0), word_of(answer.data, 1)));
    end
    check_quiet("dr6");
  endtask

  // ===========================================================================
  // DR-7 transactional load racing an Inv
  // ===========================================================================

  task automatic dr7_txload_vs_inv(bit from_l2 = 1'b0);
    int first = from_l2 ? -12 : -3;
    int last  = from_l2 ? 3 : 9;
    for (int offset = first; offset <= last; offset++) begin
      line_addr_t line = line_at((from_l2 ? 90 : 70) + offset - first, 5);
      line_data_t after = pattern(line, 9);
      message_t   answer;
      int         number;
      int         accepted;
      int         id;
      word_t      data;
      ld_status_e status;
      bit         aborted;
      bit         fetched;

      gets_state[line] = MesiS;
      fetch_line(line, "shared copy");

      // Eight lines of other L2 sets push the line out of the L1 set
      if (from_l2) begin
        for (int k = 0; k < 8; k++) begin
          line_addr_t filler = line_at(400 + k, k % 2 == 0 ? 9 : 13);
          load_expect(word_at(filler, 0), 1'b0, word_of(memory_of(filler), 0), "filler");
        end
      end
      command_expect(CmdBegin, CmdOk, 1, "begin");

      fork
        begin
          if (offset > 0) tick(offset);
          issue_load(0, word_at(line, 1), 1'b1, id);
        end
        begin
          if (offset < 0) tick(-offset);
          number = send_snp(MsgInv, line, HigherId, '0, 1'b0);
        end
      join
      wait_snp_accepted(number, accepted);
      expect_answer(line, MsgAck, answer, $sformatf("offset %0d", offset));
      home_after_snoop(answer, MsgInv);
      memory[line] = after;
      gets_state.delete(line);

      wait_load(0, id, data, status);
      tick(60);
      aborted = restart_q.size() > 0;
      fetched = request_sent(line, MsgGetS, accepted);
      note($sformatf("offset %0d: load %s 0x%0h in cycle %0d, Inv accepted in cycle %0d, abort %0b, refetch %0b",
                     offset, status.name(), data, ld_cycle[0][id], accepted, aborted, fetched));
      if (aborted) begin
        expect_restart(CauseConflictNtx, $sformatf("offset %0d", offset));
      end else begin
        if (status != LdOk) fail($sformatf("offset %0d: LdAborted without an abort", offset));
        if (!fetched) fail($sformatf("offset %0d: load kept a line the Inv removed, without an abort", offset));
        else if (data != word_of(after, 1)) fail($sformatf("offset %0d: refetched load 0x%0h", offset, data));
        command_expect(CmdCommit, CmdOk, 0, "commit");
      end
    end
    check_quiet("dr7");
  endtask

  // ===========================================================================
  // DR-8 peak outstanding fabric requests
  // ===========================================================================

  // With loads_first the stores start once every load miss holds an L1 MSHR, so no drain
  // miss competes with the loads for one
  task automatic dr8_outstanding_peak(bit loads_first = 1'b0);
    line_addr_t loaded [16];
    line_addr_t stored [16];
    int         ids    [16];
    word_t      data;
    ld_status_e status;
    int         peak;

    for (int k = 0; k < 16; k++) begin
      loaded[k] = line_at(80 + k, k);
      stored[k] = line_at(100 + k, k);
      scripted[loaded[k]] = 1'b1;
      scripted[stored[k]] = 1'b1;
    end
    req_peak = req_outstanding;

    fork
      for (int k = 0; k < 16; k += 2) issue_load(0, word_at(loaded[k], 0), 1'b0, ids[k]);
      for (int k = 1; k < 16; k += 2) issue_load(1, word_at(loaded[k], 0), 1'b0, ids[k]);
      begin
        if (loads_first) tick(60);
        for (int k = 0; k < 16; k++) store(word_at(stored[k], 0), 64'h8888_0000 + k, 1'b0);
      end
    join_none
    tick(300);

    peak = req_peak;
    $display("DR-8 peak outstanding requests on REQ before any answer: %0d (expected 32), %0d GetS and %0d GetX",
             peak, count_requests(MsgGetS), count_requests(MsgGetX));
    if (peak != 32) fail($sformatf("peak outstanding requests %0d, expected 32", peak));

    serve_scripted(1000);
    wait fork;
    for (int k = 0; k < 16; k++) begin
      wait_load(k % 2, ids[k], data, status);
      if (status != LdOk || data != word_of(memory_of(loaded[k]), 0)) fail($sformatf("load %0d data", k));
    end
    for (int k = 0; k < 16; k++) begin
      load_expect(word_at(stored[k], 0), 1'b0, 64'h8888_0000 + k, "stored line");
    end
    check_quiet("dr8");
  endtask

  // ===========================================================================
  // DR-10 and SR-5 conflicting forward behind data answers
  // ===========================================================================

  task automatic dr10_conflict_latency(bit needs_data);
    line_addr_t shared [8];
    line_addr_t target = line_at(140, 6);
    message_t   answer;
    int         number;
    int         accepted;
    int         latency;

    for (int k = 0; k < 8; k++) begin
      shared[k] = line_at(120 + k, k);
      fetch_line(shared[k], "owned line");
    end
    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(target, 0), 1'b1, word_of(memory_of(target), 0), "read set");
    tick(10);

    for (int k = 0; k < 8; k++) void'(send_snp(MsgFwdGetS, shared[k], HigherId, '0, 1'b0));
    number = send_snp(MsgFwdGetX, target, HigherId, '0, !needs_data);
    wait_snp_accepted(number, accepted);
    expect_rsp(target, answer);
    latency = answer.cycle - accepted;
    $display("%s: conflicting forward answered %0d cycles after its SNP acceptance (limit %0d)",
             needs_data ? "SR-5" : "DR-10", latency, SnoopLimit);
    if (latency > int'(SnoopLimit)) fail($sformatf("conflicting forward answered after %0d cycles", latency));

    if (needs_data) begin
      if (answer.msg != MsgAckData || answer.data != memory_of(target)) fail($sformatf("aborting answer %s", msg_text(answer)));
      home_after_snoop(answer, MsgFwdGetX);
      expect_restart(CauseConflictNtx, "non-transactional writer");
    end else begin
      if (answer.msg != MsgNack) fail($sformatf("conflict answered %s", answer.msg.name()));
      else if (answer.level != lvl(32)) fail($sformatf("Nack level %s, expected 32", level_text(answer.level)));
    end

    for (int k = 0; k < 8; k++) begin
      expect_answer(shared[k], MsgAckData, answer, "FwdGetS");
      if (answer.data != memory_of(shared[k]) || answer.state != MesiE) fail($sformatf("FwdGetS answer %0d", k));
      home_after_snoop(answer, MsgFwdGetS);
    end
    if (!needs_data) command_expect(CmdCommit, CmdOk, 0, "commit");
    check_quiet("dr10");
  endtask

  // SR-5 with the aborting forward's answer from the L1: modified lines ahead
  task automatic sr5_conflict_l1_data_latency();
    line_addr_t owned [8];
    line_data_t value [8];
    line_addr_t target = line_at(141, 5);
    line_data_t target_value;
    message_t   answer;
    int         number;
    int         accepted;
    int         latency;

    for (int k = 0; k < 8; k++) begin
      word_t stored = {16'h5E50, 16'(k), 32'h0000_0001};
      owned[k] = line_at(128 + k, k);
      fetch_line(owned[k], "owned line");
      store(word_at(owned[k], 0), stored, 1'b0);
      value[k] = with_word(memory_of(owned[k]), 0, stored);
    end
    fetch_line(target, "target line");
    store(word_at(target, 0), 64'h5E50_00FF_0000_0001, 1'b0);
    target_value = with_word(memory_of(target), 0, 64'h5E50_00FF_0000_0001);
    drain_wait();
    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(target, 1), 1'b1, word_of(target_value, 1), "read set");
    tick(10);

    for (int k = 0; k < 8; k++) void'(send_snp(MsgFwdGetX, owned[k], HigherId, '0, 1'b0));
    number = send_snp(MsgFwdGetX, target, HigherId, '0, 1'b0);
    wait_snp_accepted(number, accepted);
    expect_rsp(target, answer);
    latency = answer.cycle - accepted;
    $display("SR-5: conflicting forward of a modified line answered %0d cycles after its SNP acceptance (limit %0d)",
             latency, SnoopLimit);
    if (latency > int'(SnoopLimit)) fail($sformatf("conflicting forward answered after %0d cycles", latency));
    if (answer.msg != MsgAckData || answer.data != target_value || answer.state != MesiM) begin
      fail($sformatf("aborting answer %s", msg_text(answer)));
    end
    home_after_snoop(answer, MsgFwdGetX);
    expect_restart(CauseConflictNtx, "non-transactional writer");

    for (int k = 0; k < 8; k++) begin
      expect_answer(owned[k], MsgAckData, answer, "FwdGetX");
      if (answer.data != value[k] || answer.state != MesiM) fail($sformatf("FwdGetX answer %0d", k));
      home_after_snoop(answer, MsgFwdGetX);
    end
    check_quiet("sr5");
  endtask

  // ===========================================================================
  // SR-5 two conflicting forwards among data answers
  // ===========================================================================

  // Cycles in which two conflicting answers wait for RSP together
  int two_urgent_cycles;

`ifndef BFT_TB_NETLIST
  always @(posedge clk) begin
    if (!rst_n) begin
      two_urgent_cycles <= 0;
    end else if ($countones(u_dut.u_snoop.u_rsp.urgent_ready) > 1) begin
      two_urgent_cycles <= two_urgent_cycles + 1;
    end
  end
`endif

  // Two lines of the transaction are forwarded back to back after forwards of
  // owned lines and Invs of lines not held, at several offsets, so that in
  // some rounds the first answer waits for the second beat of a data answer
  // and both conflicting answers wait for RSP in one cycle. The Invs take no
  // answer slot, which keeps SNP open. The owned lines are held M in odd
  // rounds and E in even ones, so their data comes from the L1 or the L2.
  // The first line has R set and is Nacked. The second is Nacked too, or
  // with abort_second it has W set, its requester is non-transactional, and
  // the L2 copy is answered after the abort. When that abort is decided
  // first, the first line no longer conflicts and its answer is not timed.
  task automatic sr5_two_conflict_latency(bit abort_second);
    int worst = 0;
    int both  = 0;

    for (int round = 0; round < 64; round++) begin
      bit         modified = round[0];
      int         lead     = 1 + (round / 2) % 4;
      int         spacer   = round / 8;
      line_addr_t owned [6];
      line_data_t value [6];
      line_addr_t absent [8];
      line_addr_t target [2];
      line_data_t target_value [2];
      int         number [2];
      int         accepted [2];
      int         latency [2];
      message_t   answer;
      int         next;

      for (int k = 0; k < 8; k++) absent[k] = line_at(900 + 8 * round + k, k);
      for (int k = 0; k < 6; k++) begin
        word_t stored = {16'h5E52, 8'(round), 8'(k), 32'h0000_0001};
        owned[k] = line_at(200 + 12 * round + k, k);
        fetch_line(owned[k], "owned line");
        value[k] = memory_of(owned[k]);
        if (modified) begin
          store(word_at(owned[k], 0), stored, 1'b0);
          value[k] = with_word(value[k], 0, stored);
        end
      end
      for (int i = 0; i < 2; i++) begin
        target[i] = line_at(206 + 12 * round + i, 10 + i);
        fetch_line(target[i], "target line");
        target_value[i] = memory_of(target[i]);
      end
      drain_wait();
      command_expect(CmdBegin, CmdOk, 1, "begin");
      load_expect(word_at(target[0], 1), 1'b1, word_of(target_value[0], 1), "read set");
      if (abort_second) begin
        store(word_at(target[1], 0), {16'h5E52, 8'(round), 8'hFF, 32'h0000_0001}, 1'b1);
      end else begin
        load_expect(word_at(target[1], 1), 1'b1, word_of(target_value[1], 1), "read set");
      end
      tick(10);

      next = 0;
      for (int k = 0; k < lead; k++) void'(send_snp(MsgFwdGetX, owned[next++], HigherId, '0, 1'b0));
      for (int k = 0; k < spacer; k++) void'(send_snp(MsgInv, absent[k], HigherId, '0, 1'b0));
      number[0] = send_snp(MsgFwdGetX, target[0], HigherId, '0, 1'b1);
      number[1] = send_snp(MsgFwdGetX, target[1], HigherId, '0, !abort_second);
      while (next < 6) void'(send_snp(MsgFwdGetX, owned[next++], HigherId, '0, 1'b0));

      for (int i = 0; i < 2; i++) begin
        bit timed;
        wait_snp_accepted(number[i], accepted[i]);
        expect_rsp(target[i], answer);
        latency[i] = answer.cycle - accepted[i];
        timed      = 1'b1;
        if (i == 1 && abort_second) begin
          if (answer.msg != MsgAckData || answer.data != target_value[1]) begin
            fail($sformatf("round %0d: aborting answer %s", round, msg_text(answer)));
          end
        end else if (i == 0 && abort_second && answer.msg == MsgAckData) begin
          timed = 1'b0;
          if (answer.data != target_value[0]) fail($sformatf("round %0d: forward data", round));
        end else if (answer.msg != MsgNack || answer.level != lvl(32)) begin
          fail($sformatf("round %0d: conflict %0d answered %s", round, i, msg_text(answer)));
        end
        if (timed) begin
          worst = (latency[i] > worst) ? latency[i] : worst;
          both += i;
          if (latency[i] > int'(SnoopLimit)) begin
            fail($sformatf("round %0d: conflicting forward %0d answered after %0d cycles", round,
                           i, latency[i]));
          end
        end else begin
          both--;
        end
        home_after_snoop(answer, MsgFwdGetX);
      end
      $display("SR-5 round %0d, %0d %s forwards and %0d Invs ahead: answered after %0d and %0d cycles",
               round, lead, modified ? "M" : "E", spacer, latency[0], latency[1]);

      for (int k = 0; k < spacer; k++) expect_answer(absent[k], MsgAck, answer, "Inv");
      for (int k = 0; k < 6; k++) begin
        expect_answer(owned[k], MsgAckData, answer, "FwdGetX");
        if (answer.data != value[k] || answer.state != (modified ? MesiM : MesiE)) begin
          fail($sformatf("FwdGetX answer %0d", k));
        end
        home_after_snoop(answer, MsgFwdGetX);
      end
      if (abort_second) begin
        expect_restart(CauseConflictNtx, "non-transactional writer");
      end else begin
        command_expect(CmdCommit, CmdOk, 0, "commit");
      end
      check_quiet("sr5 two conflicts");
    end
    $display("SR-5: %0d rounds with two conflicting forwards, worst answer %0d cycles after SNP acceptance (limit %0d), %0d cycles with both answers waiting",
             both, worst, SnoopLimit, two_urgent_cycles);
    if (both == 0) fail("no round had both forwards conflict");
    if (!abort_second && two_urgent_cycles == 0) begin
      fail("no round had both conflicting answers waiting in one cycle");
    end
  endtask

  // ===========================================================================
  // SR-1 store drain and FwdGetX on one line
  // ===========================================================================

  task automatic sr1_drain_vs_fwdgetx();
    for (int offset = -3; offset <= 7; offset++) begin
      int         round = offset + 3;
      line_addr_t line  = line_at(150 + round, 7);
      word_t      value = 64'h5151_0000 + round;
      message_t   answer;
      int         number;
      int         accepted;
      int         latency;

      fetch_line(line, "owned line");
      fork
        begin
          if (offset < 0) tick(-offset);
          store(word_at(line, 3), value, 1'b0);
        end
        begin
          if (offset > 0) tick(offset);
          number = send_snp(MsgFwdGetX, line, HigherId, '0, 1'b0);
        end
      join
      wait_snp_accepted(number, accepted);
      expect_answer(line, MsgAckData, answer, $sformatf("offset %0d", offset));
      home_after_snoop(answer, MsgFwdGetX);
      note($sformatf("offset %0d: forward %s the store", offset,
                     word_of(answer.data, 3) == value ? "carries" : "precedes"));
      if (word_of(answer.data, 3) != value && word_of(answer.data, 3) != word_of(pattern(line, 0), 3)) begin
        fail($sformatf("offset %0d: forward data word 3 0x%0h", offset, word_of(answer.data, 3)));
      end

      // Value must reach the home either way
      drain_wait(60);
      load_expect(word_at(line, 3), 1'b0, value, "load after the race");
      snoop_and_answer(MsgFwdGetX, line, HigherId, '0, 1'b0, answer, latency);
      if (answer.msg != MsgAckData || word_of(answer.data, 3) != value) begin
        fail($sformatf("offset %0d: store lost, home sees 0x%0h", offset, word_of(answer.data, 3)));
      end
    end
    check_quiet("sr1");
  endtask

  // ===========================================================================
  // SR-3 snoop meeting an L1 fill that waits for its victim
  // ===========================================================================

  task automatic sr3_snoop_waits_fill();
    line_addr_t dirty [8];

    for (int k = 0; k < 8; k++) dirty[k] = line_at(161 + k, 8);

    for (int offset = 0; offset < 5; offset++) begin
      line_addr_t line = line_at(170 + offset, 8);
      message_t   answer;
      int         latency;
      int         id;
      word_t      data;
      ld_status_e status;

      // Line in the L2 only, every L1 way dirty
      fetch_line(line, "line to evict");
      for (int k = 0; k < 8; k++) store(word_at(dirty[k], 0), 64'h3333_0000 + 16 * offset + k, 1'b0);
      drain_wait(100);

      issue_load(0, word_at(line, 2), 1'b0, id);
      tick(offset);
      snoop_and_answer(MsgFwdGetX, line, HigherId, '0, 1'b0, answer, latency);
      if (answer.msg != MsgAckData || answer.data != pattern(line, 0)) begin
        fail($sformatf("offset %0d: answer %s", offset, msg_text(answer)));
      end
      wait_load(0, id, data, status);
      if (status != LdOk || data != word_of(pattern(line, 0), 2)) fail($sformatf("offset %0d: load 0x%0h", offset, data));
    end
    for (int k = 0; k < 8; k++) load_expect(word_at(dirty[k], 0), 1'b0, 64'h3333_0000 + 16 * 4 + k, "dirty line");
    check_quiet("sr3");
  endtask

  // ===========================================================================
  // SR-4 nested BEGIN while an abort waits for fills
  // ===========================================================================

  task automatic sr4_nested_begin_abort();
    line_addr_t first  = line_at(180, 9);
    line_addr_t second = line_at(181, 10);
    message_t   m;
    int         ids [2];
    int         aborted_at;
    word_t      data;
    ld_status_e status;

    scripted[first]  = 1'b1;
    scripted[second] = 1'b1;
    restart_auto = 1'b0;

    command_expect(CmdBegin, CmdOk, 1, "outer begin");
    issue_load(0, word_at(first, 0), 1'b1, ids[0]);
    issue_load(1, word_at(second, 0), 1'b1, ids[1]);
    expect_req(first, m);
    expect_req(second, m);
    command_expect(CmdBegin, CmdOk, 2, "inner begin");
    command_expect(CmdAbort, CmdAborted, 0, "abort", 8'h5A);
    aborted_at = cmd_accept_cycle;

    // Restart window with fills outstanding
    command_expect(CmdBegin, CmdAborted, 0, "nested begin in the window");
    command_expect(CmdCommit, CmdAborted, 0, "commit in the window");
    tick(60);
    if (restart_valid) fail("restart raised while fills are outstanding");

    send_data(first, MesiE, memory_of(first));
    tick(5);
    send_data(second, MesiE, memory_of(second));
    wait_dat_idle();
    for (int p = 0; p < 2; p++) begin
      wait_load(p, ids[p], data, status);
      if (status != LdAborted) fail($sformatf("transactional load %0d of the aborted transaction answered LdOk", p));
    end
    wait_compack(first);
    wait_compack(second);

    begin
      int waited = 0;
      while (!restart_valid && waited < 200) begin
        tick();
        waited++;
      end
    end
    if (!restart_valid) fail("no restart");
    else begin
      int start = aborted_at > dat_last_cycle ? aborted_at : dat_last_cycle;
      note($sformatf("restart %0d cycles after the later of ABORT and the last DAT flit", restart_first - start));
      if (restart_first - start > int'(RestartLimit)) fail("restart late");
      if (restart.cause != CauseExplicit || restart.code != 8'h5A) fail("restart payload");
    end
    command_expect(CmdBegin, CmdAborted, 0, "begin before the handshake");

    restart_auto = 1'b1;
    expect_restart(CauseExplicit, "handshake");
    command_expect(CmdBegin, CmdOk, 1, "new outer begin");
    load_expect(word_at(first, 0), 1'b1, word_of(memory_of(first), 0), "read in the new transaction");
    command_expect(CmdCommit, CmdOk, 0, "commit");
    check_quiet("sr4");
  endtask

  // ===========================================================================
  // Corner cases of the level rules
  // ===========================================================================

  task automatic nacked_tx_load(line_addr_t line, core_id_t nacker, level_t level, output int id,
                                output int nack_cycle);
    message_t m;
    scripted[line] = 1'b1;
    issue_load(0, word_at(line, 0), 1'b1, id);
    expect_req(line, m);
    if (m.msg != MsgGetS || !m.tx) fail($sformatf("transactional miss sent %s", msg_text(m)));
    send_nack(line, nacker, level);
    wait_dat_idle();
    nack_cycle = dat_last_cycle;
  endtask

  task automatic corner_nack_underflow();
    int          id;
    int          nacked;
    word_t       data;
    ld_status_e  status;
    logic [31:0] value;

    // Initial level 0, Nacker above it
    apb_write(12'h004, 32'h0);
    command_expect(CmdBegin, CmdOk, 1, "begin");
    nacked_tx_load(line_at(190, 11), NackerId, lvl(40), id, nacked);
    restart_within(nacked, "underflow from L_init 0");
    expect_restart(CauseUnderflow, "underflow from L_init 0");
    wait_load(0, id, data, status);
    if (status != LdAborted) fail("Nacked load of an aborted transaction answered LdOk");

    // Nacker at level 0
    apb_write(12'h004, 32'd32);
    command_expect(CmdBegin, CmdOk, 1, "begin");
    nacked_tx_load(line_at(191, 11), NackerId, lvl(0), id, nacked);
    restart_within(nacked, "underflow from a level 0 Nacker");
    expect_restart(CauseUnderflow, "underflow from a level 0 Nacker");
    wait_load(0, id, data, status);
    if (status != LdAborted) fail("Nacked load of an aborted transaction answered LdOk");

    tick(200);
    apb_read(12'h114, value);
    if (value != 2) fail($sformatf("ABORTS_5 reads %0d", value));
    apb_read(12'h014, value);
    if (value[3:0] != CauseUnderflow) fail($sformatf("LAST_ABORT reads 0x%0h", value));
    check_quiet("underflow");
  endtask

  task automatic corner_stale_level();
    line_addr_t  read_line = line_at(195, 12);
    line_addr_t  line      = line_at(196, 13);
    message_t    m;
    message_t    answer;
    int          latency;
    int          id;
    word_t       data;
    ld_status_e  status;
    logic [31:0] value;

    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(read_line, 0), 1'b1, word_of(memory_of(read_line), 0), "read set");

    // Miss leaves without a level
    scripted[line] = 1'b1;
    issue_load(1, word_at(line, 0), 1'b1, id);
    expect_req(line, m);
    if (m.level != '0) fail($sformatf("first miss carries level %s", level_text(m.level)));

    // Case 1 gives this core L_init
    snoop_and_answer(MsgFwdGetX, read_line, HigherId, '0, 1'b1, answer, latency);
    if (answer.msg != MsgNack || answer.level != lvl(32)) fail($sformatf("case 1 answer %s", msg_text(answer)));
    apb_read(12'h010, value);
    if (!value[5] || value[11:6] != 32) fail($sformatf("STATUS 0x%0h after case 1", value));

    // Nack of the stale request from a lower Nacker
    send_nack(line, NackerId, lvl(20));
    wait_dat_idle();
    restart_within(dat_last_cycle, "stale level");
    expect_restart(CauseNackOrder, "stale level");
    wait_load(1, id, data, status);
    if (status != LdAborted) fail("stale-level load answered LdOk");
    tick(200);
    check_quiet("stale level");
  endtask

  task automatic corner_equal_level();
    line_addr_t  read_line = line_at(200, 14);
    line_addr_t  line      = line_at(201, 15);
    message_t    m;
    message_t    answer;
    int          latency;
    int          id;
    int          nacked;
    word_t       data;
    ld_status_e  status;
    logic [31:0] value;

    apb_write(12'h008, 32'd20);
    apb_write(12'h00C, 32'd20);
    gets_state[read_line] = MesiS;
    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(read_line, 0), 1'b1, word_of(memory_of(read_line), 0), "read set");

    // First Nack makes the level L_init - 1 and stalls
    nacked_tx_load(line, NackerId, lvl(32), id, nacked);
    expect_req(line, m);
    if (m.msg != MsgGetS || m.level != lvl(31) || !m.tx) fail($sformatf("retry %s", msg_text(m)));
    if (m.cycle - nacked < 20 || m.cycle - nacked > 20 + 32) fail($sformatf("retry %0d cycles after the Nack", m.cycle - nacked));
    apb_read(12'h010, value);
    if (!value[12] || value[11:6] != 31) fail($sformatf("STATUS 0x%0h while stalled", value));

    // Stalled receiver at an equal level below L_init against a higher core ID
    snoop_and_answer(MsgInv, read_line, HigherId, lvl(31), 1'b1, answer, latency);
    if (answer.msg != MsgNack || answer.level != lvl(31)) fail($sformatf("case 5 answer %s", msg_text(answer)));

    // Equal-level loser
    send_nack(line, NackerId, lvl(31));
    wait_dat_idle();
    restart_within(dat_last_cycle, "equal level");
    expect_restart(CauseNackOrder, "equal level");
    wait_load(0, id, data, status);
    if (status != LdAborted) fail("equal-level load answered LdOk");

    // Equal level against a lower core ID aborts the receiver
    command_expect(CmdBegin, CmdOk, 1, "second begin");
    load_expect(word_at(read_line, 1), 1'b1, word_of(memory_of(read_line), 1), "read set again");
    nacked_tx_load(line_at(202, 15), NackerId, lvl(32), id, nacked);
    snoop_and_answer(MsgInv, read_line, LowerId, lvl(31), 1'b1, answer, latency);
    if (answer.msg != MsgAck) fail($sformatf("case 5 loser answered %s", answer.msg.name()));
    expect_restart(CauseConflictTx, "case 5 loser");
    tick(200);
    check_quiet("equal level");
  endtask

  task automatic corner_abort_retry_fill();
    line_addr_t retried = line_at(210, 9);
    line_addr_t filled  = line_at(211, 10);
    line_addr_t kept    = line_at(212, 11);
    message_t   m;
    int         id;
    int         other;
    int         nacked;
    word_t      data;
    ld_status_e status;

    apb_write(12'h008, 32'd300);
    apb_write(12'h00C, 32'd300);
    scripted[filled] = 1'b1;

    // Retry pending on one entry, fill arriving on another, abort in between
    command_expect(CmdBegin, CmdOk, 1, "begin");
    issue_load(1, word_at(filled, 0), 1'b1, other);
    expect_req(filled, m);
    nacked_tx_load(retried, NackerId, lvl(40), id, nacked);
    fork
      send_data(filled, MesiE, memory_of(filled));
      command_expect(CmdAbort, CmdAborted, 0, "abort", 8'h77);
    join
    wait_dat_idle();
    wait_compack(filled);
    restart_within(cmd_accept_cycle, "abort with a retry pending");
    expect_restart(CauseExplicit, "abort with a retry pending");
    wait_load(0, id, data, status);
    if (status != LdAborted) fail("load waiting for a retry answered LdOk");
    wait_load(1, other, data, status);
    note($sformatf("load of the arriving fill answered %s", status.name()));
    if (status == LdOk && data != word_of(memory_of(filled), 0)) fail("arriving fill data");
    tick(400);
    if (request_sent(retried, MsgGetS, nacked + 1)) fail("retry of a transactional miss not cancelled");

    // A non-transactional load in the entry keeps the retry
    command_expect(CmdBegin, CmdOk, 1, "second begin");
    scripted[kept] = 1'b1;
    issue_load(0, word_at(kept, 0), 1'b1, id);
    issue_load(1, word_at(kept, 1), 1'b0, other);
    expect_req(kept, m);
    send_nack(kept, NackerId, lvl(40));
    wait_dat_idle();
    command_expect(CmdAbort, CmdAborted, 0, "second abort", 8'h78);
    expect_req(kept, m, 800);
    if (m.msg != MsgGetS || m.tx || m.level != '0) fail($sformatf("kept retry %s", msg_text(m)));
    send_data(kept, MesiE, memory_of(kept));
    wait_load(0, id, data, status);
    if (status != LdAborted) fail("transactional load of the kept entry answered LdOk");
    wait_load(1, other, data, status);
    if (status != LdOk || data != word_of(memory_of(kept), 1)) fail("non-transactional load of the kept entry");
    expect_restart(CauseExplicit, "second abort");
    check_quiet("abort retry fill");
  endtask

  task automatic corner_l2_evict_rset();
    line_addr_t stalled = line_at(220, 9);
    line_addr_t extra   = line_at(240, 10);
    int         id;
    int         nacked;
    word_t      data;
    ld_status_e status;

    apb_write(12'h008, 32'd3000);
    apb_write(12'h00C, 32'd3000);
    command_expect(CmdBegin, CmdOk, 1, "begin");
    nacked_tx_load(stalled, NackerId, lvl(40), id, nacked);

    // Sixteen read-set lines fill one L2 set
    for (int k = 0; k < 16; k++) begin
      line_addr_t line = line_at(221 + k, 10);
      load_expect(word_at(line, 0), 1'b1, word_of(memory_of(line), 0), "read set");
    end
    if (restart_q.size() != 0) fail("abort before the L2 set was full");

    load_expect(word_at(extra, 0), 1'b0, word_of(memory_of(extra), 0), "seventeenth line");
    expect_restart(CauseL2Capacity, "L2 capacity");
    wait_load(0, id, data, status);
    if (status != LdAborted) fail("stalled load answered LdOk");
    tick(200);
    if (request_sent(stalled, MsgGetS, nacked + 1)) fail("retry of the stalled miss not cancelled");
    check_quiet("l2 capacity");
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================

  task automatic reset_mid_traffic();
    bit         stop = 1'b0;
    cmd_rsp_t   rsp;

    command_expect(CmdBegin, CmdOk, 1, "begin");
    fork
      for (int k = 0; k < 12 && !stop; k++) begin
        int id;
        issue_load(k % 2, word_at(line_at(250 + k, k), 0), k % 3 == 0, id);
      end
      for (int k = 0; k < 12 && !stop; k++) store(word_at(line_at(270 + k, k), 1), 64'h7000 + k, k % 2 == 0);
      begin
        tick(6);
        void'(send_snp(MsgInv, line_at(290, 3), HigherId, '0, 1'b0));
        void'(send_snp(MsgInv, line_at(291, 5), HigherId, '0, 1'b0));
      end
    join_none
    tick(25);
    stop = 1'b1;
    reset_block();
    wait fork;

    // Valid outputs stay low through the sweep
    while (cycle < int'(FirstCycle)) begin
      tick();
      if (req_valid || rsp_valid || |ld_rsp_valid || cmd_rsp_valid || restart_valid) fail("valid output during the sweep");
    end
    wait_ready();

    command_expect(CmdCommit, CmdError, 0, "commit after reset");
    command_expect(CmdBegin, CmdOk, 1, "begin after reset");
    for (int k = 0; k < 4; k++) begin
      load_expect(word_at(line_at(250 + k, k), 0), 1'b1, word_of(memory_of(line_at(250 + k, k)), 0), "load after reset");
    end
    store(word_at(line_at(250, 0), 2), 64'h9999, 1'b1);
    command_expect(CmdCommit, CmdOk, 0, "commit after reset");
    load_expect(word_at(line_at(250, 0), 2), 1'b0, 64'h9999, "committed store");
    check_quiet("reset");
  endtask

  // Every core and fabric channel valid in the cycle before the reset. REQ and
  // RSP are held, the others are offered two cycles ahead of the reset edge.
  task automatic reset_every_channel();
    line_addr_t filled_line = line_at(320, 1);
    line_addr_t held_line   = line_at(321, 2);
    line_addr_t probe_line  = line_at(322, 3);
    message_t   m;
    int         id;
    int         waited = 0;

    scripted[filled_line] = 1'b1;
    issue_load(0, word_at(filled_line, 0), 1'b0, id);
    expect_req(filled_line, m);

    rsp_stall_percent = 100;
    void'(send_snp(MsgInv, probe_line, HigherId, '0, 1'b0));
    while (!rsp_valid && waited++ < ReqTimeout) tick();
    req_hold = 1'b1;
    issue_load(1, word_at(held_line, 0), 1'b0, id);
    waited = 0;
    while (!req_valid && waited++ < ReqTimeout) tick();
    if (!rsp_valid || !req_valid) fail("REQ or RSP not held valid");

    @(negedge clk);
    ld_q[0].push_back('{addr: word_at(line_at(323, 0), 0), id: 4'd9, tx: 1'b0});
    st_q.push_back('{addr: word_at(line_at(324, 1), 0), mask: '1, data: 64'h5151, tx: 1'b0});
    cmd_q.push_back('{op: CmdBegin, code: '0});
    void'(send_snp(MsgInv, line_at(325, 2), HigherId, '0, 1'b0));
    send_data(filled_line, MesiE, memory_of(filled_line));
    tick(2);
    reset_block();
    rsp_stall_percent = 0;
    req_hold          = 1'b0;
    if (busy_before_reset != '1) begin
      fail($sformatf("channels valid before the reset %b, every one expected", busy_before_reset));
    end

    wait_ready();
    command_expect(CmdBegin, CmdOk, 1, "begin after reset");
    load_expect(word_at(held_line, 0), 1'b1, word_of(memory_of(held_line), 0), "load after reset");
    store(word_at(held_line, 1), 64'h7171, 1'b1);
    command_expect(CmdCommit, CmdOk, 0, "commit after reset");
    load_expect(word_at(held_line, 1), 1'b0, 64'h7171, "committed store");
    check_quiet("reset");
  endtask

  task automatic reset_first_access();
    int accepted_load [2] = '{-1, -1};
    int accepted_store = -1;
    int accepted_cmd   = -1;
    int accepted_snp   = -1;
    int accepted_apb   = -1;
    int dat_up         = -1;
    line_addr_t line   = line_at(300, 1);
    message_t answer;

    reset_block(4, 1'b0);
    ld_q[0].push_back('{addr: word_at(line, 0), id: 4'd0, tx: 1'b0});
    ld_q[1].push_back('{addr: word_at(line_at(301, 2), 0), id: 4'd0, tx: 1'b0});
    ld_busy[0][0] = 1'b1;
    ld_busy[1][0] = 1'b1;
    st_q.push_back('{addr: word_at(line_at(302, 3), 0), mask: '1, data: 64'hF00D, tx: 1'b0});
    cmd_q.push_back('{op: CmdBegin, code: '0});
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = 12'h000;
    void'(send_snp(MsgInv, line_at(303, 4), HigherId, '0, 1'b0));
    rst_n = 1'b1;

    // Valid is raised at the first edge out of reset and held until taken
    while (cycle < int'(LatestCycle) + 4) begin
      @(posedge clk);
      if (cycle == 0) apb_penable <= 1'b1;
      if (cycle < int'(FirstCycle)
          && (|ld_ready || st_ready || cmd_ready || snp_ready || dat_ready || apb_pready)) begin
        fail($sformatf("ready before cycle %0d", FirstCycle));
      end
      if (snp_valid && snp_ready && accepted_snp < 0) accepted_snp = cycle;
      if (apb_psel && apb_penable && apb_pready) begin
        accepted_apb = cycle;
        apb_psel    <= 1'b0;
        apb_penable <= 1'b0;
        if (apb_prdata != 32'h1) fail($sformatf("CTRL reads 0x%0h", apb_prdata));
      end
      if (dat_ready && dat_up < 0) dat_up = cycle;
    end
    accepted_load  = ld_accept_cycle;
    accepted_store = st_accept_cycle;
    accepted_cmd   = cmd_accept_cycle;

    $display("first accepting cycles: load %0d %0d, store %0d, command %0d, SNP %0d, APB %0d, DAT ready %0d",
             accepted_load[0], accepted_load[1], accepted_store, accepted_cmd, accepted_snp, accepted_apb, dat_up);
    foreach (accepted_load[p]) begin
      if (accepted_load[p] < int'(FirstCycle) || accepted_load[p] > int'(LatestCycle)) fail($sformatf("load port %0d", p));
    end
    if (accepted_store < int'(FirstCycle) || accepted_store > int'(LatestCycle)) fail("store port");
    if (accepted_cmd < int'(FirstCycle) || accepted_cmd > int'(LatestCycle)) fail("command port");
    if (accepted_snp < int'(FirstCycle) || accepted_snp > int'(LatestCycle)) fail("SNP port");
    if (accepted_apb < int'(FirstCycle) || accepted_apb > int'(LatestCycle)) fail("APB");
    if (dat_up < int'(FirstCycle) || dat_up > int'(LatestCycle)) fail("DAT ready");

    // Each access completes
    expect_answer(line_at(303, 4), MsgAck, answer, "Inv after reset");
    begin
      word_t      data;
      ld_status_e status;
      wait_load(0, 0, data, status);
      if (status != LdOk || data != word_of(memory_of(line), 0)) fail("first load");
      wait_load(1, 0, data, status);
      if (status != LdOk || data != word_of(memory_of(line_at(301, 2)), 0)) fail("first load of port 1");
    end
    while (cmd_rsp_q.size() == 0) tick();
    if (cmd_rsp_q[0].status != CmdOk || cmd_rsp_q[0].depth != 1) fail("first BEGIN response");
    void'(cmd_rsp_q.pop_front());
    void'(cmd_rsp_cycle_q.pop_front());
    command_expect(CmdCommit, CmdOk, 0, "commit");
    load_expect(word_at(line_at(302, 3), 0), 1'b0, 64'hF00D, "first store");
    check_quiet("first access");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================

  task automatic run_test(string name);
    case (name)
      "abort_conflict_tx":         abort_case(CauseConflictTx);
      "abort_fallback_lock":       abort_case(CauseConflictNtx);
      "abort_l1_capacity":         abort_case(CauseL1Capacity);
      "abort_l2_capacity":         abort_case(CauseL2Capacity);
      "abort_nack_underflow":      abort_case(CauseUnderflow);
      "abort_nack_order":          abort_case(CauseNackOrder);
      "abort_nesting":             abort_case(CauseNesting);
      "abort_explicit":            abort_case(CauseExplicit);
      "abort_many_fills":          abort_many_fills();
      "abort_many_fills_victims":  abort_many_fills(1'b1);
      "abort_hits_behind_fills":   abort_hits_behind_fills();
      "abort_misses_behind_fills": abort_hits_behind_fills(1'b1);
      "snoop_random":              snoop_random();
      "snp_hold_eviction_slot":    snp_hold_eviction_slot();
      "snoop_update_behind_stream": snoop_update_behind_stream();
      "fwd_hold_latency_chain":    fwd_hold_latency_chain();
      "fwd_hold_latency_wins":     fwd_hold_latency_wins();
      "dr1_committed_increment":   dr1_committed_increment();
      "xstart":                    xstart();
      "dr2_capacity_abort_forward": dr2_capacity_abort_forward();
      "dr3_push_vs_fwdgets":       dr3_push_vs_fwdgets();
      "dr4_commit_vs_snoop":       dr4_commit_vs_snoop();
      "dr5_rset_victim_abort":     dr5_rset_victim_abort();
      "dr6_upgrade_grant":         dr6_upgrade("grant");
      "dr6_upgrade_data":          dr6_upgrade("data");
      "dr6_upgrade_nack":          dr6_upgrade("nack");
      "dr7_txload_vs_inv":         dr7_txload_vs_inv();
      "dr7_l2_fill_vs_inv":        dr7_txload_vs_inv(1'b1);
      "dr8_outstanding_peak":      dr8_outstanding_peak();
      "dr8_outstanding_loads_first": dr8_outstanding_peak(1'b1);
      "dr10_conflict_latency":     dr10_conflict_latency(1'b0);
      "sr5_conflict_data_latency": dr10_conflict_latency(1'b1);
      "sr5_conflict_l1_data_latency": sr5_conflict_l1_data_latency();
      "sr5_two_conflict_nack":     sr5_two_conflict_latency(1'b0);
      "sr5_two_conflict_abort":    sr5_two_conflict_latency(1'b1);
      "sr1_drain_vs_fwdgetx":      sr1_drain_vs_fwdgetx();
      "sr3_snoop_waits_fill":      sr3_snoop_waits_fill();
      "sr4_nested_begin_abort":    sr4_nested_begin_abort();
      "corner_nack_underflow":     corner_nack_underflow();
      "corner_stale_level":        corner_stale_level();
      "corner_equal_level":        corner_equal_level();
      "corner_abort_retry_fill":   corner_abort_retry_fill();
      "corner_l2_evict_rset":      corner_l2_evict_rset();
      "reset_mid_traffic":         reset_mid_traffic();
      "reset_first_access":        reset_first_access();
      "reset_every_channel":       reset_every_channel();
      "reset_inputs_held":         reset_inputs_held();
      "l2_snoop_meets_putm":       l2_snoop_meets_writeback(1'b1);
      "l2_snoop_meets_pute":       l2_snoop_meets_writeback(1'b0);
      "l2_stale_request_epoch_wrap": l2_stale_request_epoch_wrap();
      "l2_grant_after_abort":        l2_grant_after_abort();
      "l1_own_after_abort":        l1_own_after_abort();
      "l1_drain_after_grant":      l1_drain_after_grant();
      "l1_drain_behind_loads":     l1_drain_behind_loads();
      "fill_upgrade_fwdgetx":      granted_fill_test(MsgFwdGetX, 1'b1, 1'b1, 1'b0, 2000);
      "fill_upgrade_inv":          granted_fill_test(MsgInv, 1'b1, 1'b1, 1'b0, 2100);
      "fill_drain_fwdgets":        granted_fill_test(MsgFwdGetS, 1'b0, 1'b1, 1'b0, 2200);
      "fill_abort_no_leak":        granted_fill_test(MsgFwdGetS, 1'b0, 1'b1, 1'b1, 2300);
      "fill_four_locks":           fill_four_locks();
      "fr1_plain_store_kept":      granted_fill_test(MsgFwdGetX, 1'b1, 1'b0, 1'b0, 2600);
      "fr2_tx_load_inv":           fr2_tx_load_inv();
      "fr3_fwdgets_victim":        fr3_fwdgets_victim();
      "fr4_l2_evict_capacity":     fr4_l2_evict_capacity();
      "fr5_forward_fill_beats":    fr5_forward_fill_beats();
      "fill_drain_rounds_plain":   drain_rounds_test(1'b0);
      "fill_drain_rounds_tx":      drain_rounds_test(1'b1);
      "live_push_nack_stream":     live_push_nack_stream();
      "live_compack_waits_putack": live_compack_waits_putack();
      "progress_fill_behind_drains": progress_fill_behind_drains();
      "progress_port1_behind_port0": progress_port1_behind_port0();
      "snoop_stream_victim_dirty": snoop_stream_starve(StarveVictimDirty);
      "snoop_stream_victim_stored": snoop_stream_starve(StarveVictimStored);
      "snoop_stream_victim_clean": snoop_stream_starve(StarveVictimClean);
      "snoop_stream_push":         snoop_stream_starve(StarvePush);
      "snoop_stream_ownership":    snoop_stream_starve(StarveOwnership);
      "snoop_stream_conflict_latency": snoop_stream_conflict_latency();
      "txr_restart_upgrade_data":  txr_restart_late("upgrade", 1'b0);
      "txr_restart_upgrade_nack":  txr_restart_late("upgrade", 1'b1);
      "txr_restart_getx_data":     txr_restart_late("getx", 1'b0);
      "txr_restart_getx_nack":     txr_restart_late("getx", 1'b1);
      "txr_restart_load_data":     txr_restart_late("load", 1'b0);
      "txr_restart_load_nack":     txr_restart_late("load", 1'b1);
      "txr_level_after_commit":    txr_level_after_commit();
      "txr_level_after_abort":     txr_level_after_abort(CauseExplicit);
      "txr_level_after_nesting":   txr_level_after_abort(CauseNesting);
      "txr_level_on_change":       txr_level_on_change();
      "txr_dropped_abort":         txr_dropped_window(CauseExplicit);
      "txr_dropped_nesting":       txr_dropped_window(CauseNesting);
      "own_late_restart":          ownlate_sweep();
      "stall_end_fills_ahead":     stall_end_test("load");
      "stall_end_two_misses":      stall_end_test("two");
      "stall_end_drain":           stall_end_test("drain");
      "stall_end_upgrade":         stall_end_test("upgrade");
      "stall_end_futile_during":   stall_end_test("load", "during");
      "stall_end_futile_after":    stall_end_test("load", "after");
      "stall_end_snoop_stream":    stall_end_snoop_stream();
      "stall_random":              stall_random();
      "fwd_fill_l1_install":       fwd_fill_l1_install();
      "fwd_fill_sweep_plain":      fwd_fill_sweep_plain();
      "fwd_fill_sweep_ahead_one":  fwd_fill_sweep_ahead_one();
      "fwd_fill_sweep_ahead_two":  fwd_fill_sweep_ahead_two();
      "fwd_fill_sweep_nack":       fwd_fill_sweep_nack();
      "fwd_fill_sweep_inv":        fwd_fill_sweep_inv();
      "fwdhunt_fabric_fill":       fwdhunt_fill(EvFabric, "fwdhunt_fabric_fill");
      "fwdhunt_l2_fill":           fwdhunt_fill(EvL2, "fwdhunt_l2_fill");
      "fwdhunt_miss_fill":         fwdhunt_fill(EvLoadMiss, "fwdhunt_miss_fill");
      "fwdhunt_random":            fwdhunt_random("fwdhunt_random");
      "fwdhunt_sweep":             fwdhunt_sweep();
      "fwdhunt_busy_fabric":       fwdhunt_busy(EvFabric, "fwdhunt_busy_fabric");
      "fwdhunt_busy_l2":           fwdhunt_busy(EvL2, "fwdhunt_busy_l2");
      "fwdhunt_busy_miss":         fwdhunt_busy(EvLoadMiss, "fwdhunt_busy_miss");
      "fwdhunt_pass_miss":         fwdhunt_pass(EvLoadMiss, 1'b0, 1'b0, EvNone, "fwdhunt_pass_miss");
      "fwdhunt_pass_store_miss":   fwdhunt_pass(EvOwnMiss, 1'b0, 1'b0, EvNone, "fwdhunt_pass_store_miss");
      "fwdhunt_pass_upgrade":      fwdhunt_pass(EvUpgrade, 1'b0, 1'b0, EvNone, "fwdhunt_pass_upgrade");
      "fwdhunt_pass_push":         fwdhunt_pass(EvPush, 1'b0, 1'b0, EvNone, "fwdhunt_pass_push");
      "fwdhunt_pass_victim_clean": fwdhunt_pass(EvFabric, 1'b1, 1'b0, EvNone, "fwdhunt_pass_victim_clean");
      "fwdhunt_pass_victim_dirty": fwdhunt_pass(EvFabric, 1'b1, 1'b1, EvNone, "fwdhunt_pass_victim_dirty");
      "fwdhunt_pass_victim_miss":  fwdhunt_pass(EvFabric, 1'b1, 1'b0, EvReloadAfter, "fwdhunt_pass_victim_miss");
      "fwdhunt_pass_victim_store": fwdhunt_pass(EvFabric, 1'b1, 1'b1, EvRestoreAfter, "fwdhunt_pass_victim_store");
      "fwdhunt_upgrades":          fwdhunt_upgrades("fwdhunt_upgrades");
      "fwdhunt_same_line":         fwdhunt_same_line("fwdhunt_same_line");
      "fwdhunt_slots":             fwdhunt_slots("fwdhunt_slots");
      "fwdhunt_core":              fwdhunt_core("fwdhunt_core");
      "fwdhunt_answers":           fwdhunt_answers("fwdhunt_answers");
      "fwdhunt_ahead_set":         fwdhunt_ahead_set("fwdhunt_ahead_set");
      "fwdhunt_l2_evict":          fwdhunt_l2_evict("fwdhunt_l2_evict");
      "fwdhunt_pair_l2_fabric":    fwdhunt_grid(EvFabric, PlaceSameL2, -5, -3, EvL2, PlaceSameL1, -12, -8, "fwdhunt_pair_l2_fabric");
      "fwdhunt_grid_l2_fabric":    fwdhunt_grid(EvFabric, PlaceSameL2, -10, 2, EvL2, PlaceSameL1, -24, 0, "fwdhunt_grid_l2_fabric");
      "fwdhunt_grid_fabric_l2":    fwdhunt_grid(EvL2, PlaceSameL2, -24, 0, EvFabric, PlaceSameL1, -12, 2, "fwdhunt_grid_fabric_l2");
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
