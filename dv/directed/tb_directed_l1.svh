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
      expect_restart(CauseExplicit, "abort");
      expect_req(line, m);
      note($sformatf("gap %0d: %s at %0d", gap, msg_text(m), m.cycle));

      command_expect(CmdBegin, CmdOk, 1, "second begin");
      command_timed(CmdCommit, 40, rsp, latency);
      if (latency < 0) begin
        held++;
        fail($sformatf("gap %0d: COMMIT held by the ownership request of the aborted transaction", gap));
        send_nack(line, NackerId, lvl(40));
        wait_command(rsp);
      end else begin
        if (latency > int'(CommitLimit)) fail($sformatf("gap %0d: COMMIT answered after %0d cycles", gap, latency));
        send_nack(line, NackerId, lvl(40));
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
