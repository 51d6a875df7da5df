// =============================================================================
// tb_directed_l1.svh : directed tests of the L1 side
// =============================================================================

  // ===========================================================================
  // Ownership request of an aborted transaction
  // ===========================================================================

  // Command with the cycles from its acceptance to its response, or -1 when no
  // response came within the limit
  task automatic command_timed(cmd_op_e op, int limit, output cmd_rsp_t rsp, output int latency);
    int waited = 0;
    int ticket;
    while (cmd_lock) tick();
    cmd_lock = 1'b1;
    ticket = cmd_accepted;
    cmd_q.push_back('{op: op, code: '0});
    while (cmd_accepted <= ticket) begin
      tick();
      if (++waited > ReqTimeout) hang($sformatf("%s never accepted", op.name()));
    end
    waited  = 0;
    latency = -1;
    while (cmd_rsp_q.size() == 0 && waited <= limit) begin
      tick();
      waited++;
    end
    if (cmd_rsp_q.size() != 0) begin
      rsp     = cmd_rsp_q.pop_front();
      latency = cmd_rsp_cycle_q.pop_front() - cmd_accept_cycle;
      cmd_lock = 1'b0;
    end
  endtask

  task automatic wait_command(output cmd_rsp_t rsp);
    int waited = 0;
    while (cmd_rsp_q.size() == 0) begin
      tick();
      if (++waited > ReqTimeout) hang("command never answered");
    end
    rsp = cmd_rsp_q.pop_front();
    void'(cmd_rsp_cycle_q.pop_front());
    cmd_lock = 1'b0;
  endtask

  // A transactional store sends an ownership request for its line, and an
  // ABORT follows it at a gap of 0 to 2 cycles, so the request reaches the L2
  // around the abort point and leaves REQ while no transaction is active. The
  // home holds it. The next transaction has no store or request of its own, so
  // its COMMIT is answered within the commit limit. With a longer gap the drain
  // of the store misses too, and the restart waits for the home.
  task automatic l1_own_after_abort();
    line_addr_t  line;
    message_t    m;
    cmd_rsp_t    rsp;
    int          latency;
    int          held;
    bit          answered;

    held = 0;
    for (int gap = 0; gap < 3; gap++) begin
      line = line_at(240 + gap, 7);
      scripted[line] = 1'b1;
      command_expect(CmdBegin, CmdOk, 1, "first begin");
      fork
        store(word_at(line, 0), 64'h5150_0000 + gap, 1'b1);
        begin
          tick(gap);
          command_expect(CmdAbort, CmdAborted, 0, "abort", 8'(gap));
        end
      join
      expect_req(line, m);
      note($sformatf("gap %0d: %s at %0d", gap, msg_text(m), m.cycle));

      // The restart waits for the answer once the request has an L2 MSHR
      tick(30);
      answered = (restart_q.size() == 0);
      if (answered) begin
        send_nack(line, NackerId, lvl(40));
        restart_within(m.cycle, "abort");
      end
      expect_restart(CauseExplicit, "abort");
      note($sformatf("gap %0d: restart %s the Nack", gap, answered ? "after" : "before"));

      command_expect(CmdBegin, CmdOk, 1, "second begin");
      command_timed(CmdCommit, 40, rsp, latency);
      if (latency < 0) begin
        held++;
        fail($sformatf("gap %0d: COMMIT held by the ownership request of the aborted transaction", gap));
        if (!answered) send_nack(line, NackerId, lvl(40));
        wait_command(rsp);
      end else begin
        if (latency > int'(CommitLimit)) fail($sformatf("gap %0d: COMMIT answered after %0d cycles", gap, latency));
        if (!answered) send_nack(line, NackerId, lvl(40));
      end
      if (rsp.status != CmdOk || rsp.depth != 0) fail($sformatf("gap %0d: COMMIT answered %s", gap, rsp.status.name()));
      wait_dat_idle();
      tick(20);
      if (request_sent(line, MsgGetX, m.cycle + 1)) fail($sformatf("gap %0d: Nacked ownership request retried", gap));
    end
    note($sformatf("%0d of 3 commits held", held));
    check_quiet("own after abort");
  endtask

  // ===========================================================================
  // Store drain after its Grant and a forward from a reader
  // ===========================================================================

  // A plain store to a shared line misses, and the home answers each of its
  // requests with Grant or Data. A reader's FwdGetS follows each CompAck after
  // 0 to 6 cycles, as the home serves the next queued GetS of the line. The
  // first round may be lost to the ownership request, whose CompAck can leave
  // before the drain's own L2 look-up, but the FwdGetS of the second round
  // must carry the store.
  task automatic l1_drain_after_grant();
    for (int offset = 0; offset <= 6; offset++) begin
      line_addr_t line   = line_at(700 + offset, 6);
      word_t      value  = 64'h7171_0000 + offset;
      int         rounds = 0;
      bit         landed = 1'b0;
      message_t   m;
      message_t   answer;
      int         number;
      int         accepted;
      int         latency;

      gets_state[line] = MesiS;
      fetch_line(line, "shared copy");
      scripted[line] = 1'b1;
      store(word_at(line, 2), value, 1'b0);

      while (!landed && rounds < 6) begin
        expect_req(line, m);
        if (m.msg == MsgNone) break;
        rounds++;
        if (m.msg == MsgUpgrade) send_grant(line);
        else send_data(line, MesiM, memory_of(line));
        dir_owner[line]  = 1'b1;
        dir_sharer[line] = 1'b0;
        wait_compack(line);
        tick(offset);
        number = send_snp(MsgFwdGetS, line, HigherId, '0, 1'b0);
        wait_snp_accepted(number, accepted);
        expect_answer(line, MsgAckData, answer, $sformatf("offset %0d round %0d", offset, rounds));
        home_after_snoop(answer, MsgFwdGetS);
        landed = (word_of(answer.data, 2) == value);
      end
      note($sformatf("offset %0d: %0d rounds, store %s", offset, rounds,
                     landed ? "carried by the last FwdGetS" : "not carried"));
      if (!landed) begin
        fail($sformatf("offset %0d: the store did not land in %0d rounds", offset, rounds));
      end else if (rounds > 2) begin
        fail($sformatf("offset %0d: the store landed only in round %0d", offset, rounds));
      end

      // Leftover requests are served and the value must reach the home
      scripted[line] = 1'b0;
      serve_scripted(60);
      drain_wait(200);
      if (!landed) begin
        snoop_and_answer(MsgFwdGetS, line, HigherId, '0, 1'b0, answer, latency);
      end
      if (word_of(memory_of(line), 2) != value) begin
        fail($sformatf("offset %0d: home sees word 2 as 0x%0h", offset, word_of(memory_of(line), 2)));
      end
      load_expect(word_at(line, 2), 1'b0, value, "load after the rounds");
    end
    check_quiet("drain after grant");
  endtask

  // ===========================================================================
  // Store drain behind a stream of load misses
  // ===========================================================================

  // Plain loads to fresh lines keep all 16 L1 miss entries taken, with more
  // loads queued on both ports, while a plain store waits for an entry for its
  // drain miss. Its ownership request takes the store line to the L2 in M, and
  // a reader's FwdGetS then takes it away, so the drain needs an Upgrade. The
  // home answers the oldest load miss every StreamGap cycles from StreamGap
  // cycles after the answer to the FwdGetS, and the first entry frees about 20
  // cycles after that answer. The drain must take that entry, so its request
  // must leave REQ within DrainWait cycles of the answer, which allows one
  // keep window of the L1 MSHRs (16 cycles) and about 10 cycles from the
  // allocation to REQ. A drain that only wins an entry once the loads stop can
  // wait for as long as the core keeps missing.
  localparam int unsigned StreamCycles = 3000;
  localparam int unsigned StreamGap    = 6;
  localparam int unsigned StreamBusy   = 12;
  localparam int unsigned DrainWait    = 48;

  bit stream_on;
  int stream_answered;
  int stream_last_answer;

  task automatic stream_loads(int port, int first_tag);
    int tag = first_tag;
    int busy;
    int id;
    while (stream_on) begin
      busy = 0;
      for (int i = 0; i < 16; i++) busy += ld_busy[port][i];
      if (busy < int'(StreamBusy)) begin
        line_addr_t line = line_at(tag, tag % 15);
        scripted[line] = 1'b1;
        issue_load(port, word_at(line, 0), 1'b0, id);
        tag += 2;
      end else begin
        tick();
      end
    end
  endtask

  function automatic bit loads_busy();
    for (int p = 0; p < NumLoadPorts; p++) begin
      for (int i = 0; i < 16; i++) begin
        if (ld_busy[p][i]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic stream_home();
    message_t m;
    while (stream_on || loads_busy() || script_req_q.size() > 0) begin
      tick(StreamGap);
      if (script_req_q.size() > 0) begin
        m = script_req_q.pop_front();
        serve_auto(m);
        if (m.msg == MsgGetS) begin
          stream_answered++;
          stream_last_answer = cycle;
        end
      end
    end
  endtask

  function automatic bit store_request(line_addr_t line, int since, output message_t m);
    foreach (req_log[i]) begin
      if (req_log[i].addr == line && req_log[i].cycle >= since
          && req_log[i].msg inside {MsgGetX, MsgUpgrade}) begin
        m = req_log[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic l1_drain_behind_loads();
    line_addr_t line  = line_at(900, 15);
    word_t      value = 64'h5757_0000_0000_0001;
    message_t   answer;
    message_t   m;
    int         lost;
    int         latency;
    int         waited;
    bit         sent;

    stream_on          = 1'b1;
    stream_answered    = 0;
    stream_last_answer = 0;
    fork
      stream_loads(0, 2000);
      stream_loads(1, 2001);
    join_none
    tick(100);
    if (req_outstanding < 16) fail($sformatf("%0d load misses outstanding, expected 16", req_outstanding));

    // Ownership request, then the line is lost to a reader
    store(word_at(line, 3), value, 1'b0);
    waited = 0;
    while (!request_sent(line, MsgGetX, 0)) begin
      tick();
      if (++waited > int'(ReqTimeout)) hang("no ownership request for the store line");
    end
    tick(20);
    wait_compack(line);
    snoop_and_answer(MsgFwdGetS, line, HigherId, '0, 1'b0, answer, latency);
    if (answer.msg != MsgAckData) fail($sformatf("FwdGetS answered %s", answer.msg.name()));
    lost = answer.cycle;

    fork
      stream_home();
    join_none
    waited = 0;
    while (!store_request(line, lost, m) && waited < int'(StreamCycles)) begin
      tick();
      waited++;
    end
    sent = store_request(line, lost, m);
    if (sent) begin
      note($sformatf("%s of the store line %0d cycles after the line was lost, with %0d load answers between",
                     m.msg.name(), m.cycle - lost, stream_answered));
      if (m.cycle - lost > int'(DrainWait)) begin
        fail($sformatf("%s of the store line %0d cycles after the line was lost, limit %0d",
                       m.msg.name(), m.cycle - lost, DrainWait));
      end
    end else begin
      fail($sformatf("no request of the store line in %0d cycles of load misses (%0d answered)",
                     StreamCycles, stream_answered));
    end

    // Stream ends, and the queued loads are answered
    stream_on = 1'b0;
    waited = 0;
    while (!store_request(line, lost, m)) begin
      tick();
      if (++waited > 4 * int'(ReqTimeout)) hang("no request of the store line after the stream");
    end
    if (!sent) begin
      note($sformatf("%s of the store line %0d cycles after the line was lost, %0d after the last of %0d load answers",
                     m.msg.name(), m.cycle - lost, m.cycle - stream_last_answer, stream_answered));
    end
    tick(20);
    wait_compack(line);
    waited = 0;
    while (loads_busy()) begin
      tick();
      if (++waited > 4 * int'(ReqTimeout)) hang("stream loads never answered");
    end
    load_expect(word_at(line, 3), 1'b0, value, "load of the store word");
    check_quiet("drain behind loads");
  endtask
