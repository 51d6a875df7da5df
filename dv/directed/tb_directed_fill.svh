// =============================================================================
// tb_directed_fill.svh : snoops of lines with a granted permission fill
// =============================================================================

  // ===========================================================================
  // Policy, requesters and port monitors
  // ===========================================================================

  localparam int unsigned InitLevel = 32;

  typedef struct {
    core_id_t id;
    logic     tx;
  } requester_t;

  bit fill_chain;

  // Conflicts reached and the worst conflicting forward
  int fill_conflicts;
  int fill_quiet;
  int fill_worst;
  int fill_late;

  // Rounds whose snoop met the queued fill of a held line
  int fill_rounds;
  int fill_reached;
  int fill_cancelled;

  task automatic fill_policy();
    string policy;
    if (!$value$plusargs("policy=%s", policy)) policy = "chain";
    fill_chain = (policy != "wins");
    apb_write(12'h000, {31'b0, fill_chain});
    fill_conflicts = 0;
    fill_quiet     = 0;
    fill_worst     = 0;
    fill_late      = 0;
    fill_rounds    = 0;
    fill_reached   = 0;
    fill_cancelled = 0;
    note($sformatf("policy %s", fill_chain ? "chain-level" : "requester-wins"));
  endtask

  // A Nack requester loses case 1 and the others win it. Under requester-wins
  // every conflict aborts.
  function automatic void fill_requesters(output requester_t list[$]);
    list.delete();
    if (fill_chain) list.push_back('{id: HigherId, tx: 1'b1});
    list.push_back('{id: fill_chain ? LowerId : HigherId, tx: 1'b1});
    list.push_back('{id: HigherId, tx: 1'b0});
  endfunction

  function automatic bft_conflict_pkg::outcome_t fill_decision(requester_t who);
    return bft_conflict_pkg::receiver_decision(fill_chain, InitLevel, int'(OwnId),
                                               bft_conflict_pkg::NoLevel, 1'b0, int'(who.id),
                                               bft_conflict_pkg::NoLevel, who.tx);
  endfunction

  function automatic string who_text(requester_t who);
    return $sformatf("core %0d %s", who.id, who.tx ? "tx" : "plain");
  endfunction

  int dat_first_accept [line_addr_t];
  int compack_accept   [line_addr_t];

  always @(posedge clk) begin
    if (rst_n && dat_valid && dat_ready && !dat_flit.hdr.beat
        && dat_flit.hdr.msg inside {MsgData, MsgGrant}) begin
      dat_first_accept[dat_flit.hdr.addr] = cycle;
    end
    if (rst_n && rsp_valid && rsp_ready && rsp_flit.hdr.msg == MsgCompAck) begin
      compack_accept[rsp_flit.hdr.addr] = cycle;
    end
  end

  // ===========================================================================
  // Snoop handler monitors
  // ===========================================================================

  // The ports show the same answers whether a snoop met a queued fill or the
  // line before or after it, so the decision and the act are read through the
  // hierarchy. Each map keeps the last cycle per line, so a round reads it
  // right after the answer, before another snoop of the line is sent.
  int fill_met    [line_addr_t];
  int fill_cancel [line_addr_t];

`ifndef BFT_TB_NETLIST
  always @(posedge clk) begin
    if (rst_n) begin
      for (int entry = 0; entry < bft_l2_pkg::SnpEntries; entry++) begin
        if ((u_dut.u_snoop.u_decide.cru_decide[entry] || u_dut.u_snoop.u_decide.plain_decide[entry])
            && u_dut.u_snoop.u_decide.fill_pending[entry] && u_dut.u_snoop.u_decide.l1_hit_q[entry]
            && !u_dut.u_snoop.u_decide.is_evict[entry]) begin
          fill_met[u_dut.u_snoop.u_decide.req_q[entry].line] = cycle;
        end
      end
      if (u_dut.u_snoop.snp_l1_act_valid_o && u_dut.u_snoop.l1_snp_act_ready_i
          && u_dut.u_snoop.snp_l1_act_o.cancel_fill) begin
        fill_cancel[u_dut.u_snoop.snp_l1_act_o.line] = cycle;
      end
    end
  end
`endif

  function automatic bit met_since(line_addr_t line, int since);
    return fill_met.exists(line) && fill_met[line] >= since;
  endfunction

  function automatic bit cancelled_since(line_addr_t line, int since);
    return fill_cancel.exists(line) && fill_cancel[line] >= since;
  endfunction

  function automatic void fill_reach(line_addr_t line, int accepted);
    fill_rounds++;
    if (met_since(line, accepted)) fill_reached++;
    if (cancelled_since(line, accepted)) fill_cancelled++;
  endfunction

  // A sweep in which no round met the queued fill has not run the checks of
  // that case and fails
  task automatic reach_summary(string test, bit need_cancel = 1'b0);
`ifdef BFT_TB_NETLIST
    fail("the snoop decision and act are not kept in a netlist");
`endif
    $display("%s: %0d of %0d rounds decided the snoop with the fill of the held line queued, %0d cancelled it",
             test, fill_reached, fill_rounds, fill_cancelled);
    if (fill_reached == 0) fail("no snoop met the queued fill of its line, the case is not checked");
    if (need_cancel && fill_cancelled == 0) fail("no snoop cancelled the queued fill of its line, the case is not checked");
  endtask

  // Conflicting forward timed, an Inv only counted
  function automatic void fill_timed(int latency, string what, bit forward = 1'b1);
    fill_conflicts++;
    if (!forward) return;
    if (latency > fill_worst) fill_worst = latency;
    if (latency > int'(SnoopLimit)) begin
      fill_late++;
      fail($sformatf("%s: conflicting forward answered %0d cycles after its SNP acceptance, limit %0d",
                     what, latency, SnoopLimit));
    end
  endfunction

  task automatic fill_summary(string test, bit need_conflict = 1'b1);
    $display("%s: %0d conflicting forwards timed, worst %0d cycles, %0d past %0d; %0d snoops without a conflict",
             test, fill_conflicts, fill_worst, fill_late, SnoopLimit, fill_quiet);
    if (need_conflict && fill_conflicts == 0) fail("no round reached a conflict");
  endtask

  task automatic wait_restart(int cycles, output bit seen, output abort_cause_e cause);
    int waited = 0;
    while (restart_q.size() == 0 && waited < cycles) begin
      tick();
      waited++;
    end
    seen  = restart_q.size() > 0;
    cause = seen ? restart_q[0].cause : CauseNone;
    if (seen) begin
      void'(restart_q.pop_front());
      void'(restart_cycle_q.pop_front());
    end
  endtask

  // Line pulled to the home by a plain FwdGetX while this core owns it
  task automatic pull_line(line_addr_t line, output line_data_t data, input string what);
    message_t answer;
    int       latency;
    snoop_and_answer(MsgFwdGetX, line, HigherId, '0, 1'b0, answer, latency);
    data = answer.data;
    if (answer.msg != MsgAckData) fail($sformatf("%s: pulling FwdGetX answered %s", what, answer.msg.name()));
  endtask

  // Shared line with a store whose Upgrade the home grants
  task automatic granted_store(line_addr_t line, word_t value, logic tx, bit read_first,
                               output int granted, input string what);
    message_t m;
    gets_state[line] = MesiS;
    fetch_line(line, "shared copy");
    gets_state.delete(line);
    scripted[line] = 1'b1;
    command_expect(CmdBegin, CmdOk, 1, "begin");
    if (read_first) load_expect(word_at(line, 1), 1'b1, word_of(memory_of(line), 1), "read set");
    store(word_at(line, 0), value, tx);
    expect_req(line, m);
    if (m.msg != MsgUpgrade || m.tx != tx) fail($sformatf("%s: store to a shared line sent %s", what, msg_text(m)));
    send_grant(line);
    dir_owner[line]  = 1'b1;
    dir_sharer[line] = 1'b0;
    wait_compack(line);
    granted = compack_accept[line];
  endtask

  // ===========================================================================
  // Snoop after the Grant of a store's Upgrade
  // ===========================================================================

  // The snoop follows the CompAck, as a blocking home sends it, at a range of
  // offsets, so that some rounds meet the L1 fill queued behind the Grant and
  // others the installed line. With read_first the line has R set and every
  // snoop conflicts. Without it the conflict comes from the W bit of the
  // transactional drain, which an early FwdGetS may pass before the drain has
  // looked up the L2, and the drain must then ask again. With deep an abort
  // is followed by checks that the line was left shared, without the store
  // and without permission.
  task automatic granted_fill_round(msg_e snoop, bit read_first, logic store_tx, bit deep,
                                    requester_t who, int offset, int tag, int l2_set);
    line_addr_t                 line     = line_at(tag, l2_set);
    line_data_t                 old_line = memory_of(line);
    line_data_t                 new_line = pattern(line, 9);
    word_t                      value    = {16'h6F11, 8'(tag), 8'(offset), 32'h0000_00AA};
    string                      what     = $sformatf("%s of line 0x%0h from %s, offset %0d",
                                                     snoop.name(), line, who_text(who), offset);
    bft_conflict_pkg::outcome_t expected = fill_decision(who);
    message_t                   answer;
    line_data_t                 pulled;
    int                         granted;
    int                         number;
    int                         accepted;
    int                         latency;
    bit                         aborted;
    bit                         carried;
    bit                         asked;
    abort_cause_e               cause;

    granted_store(line, value, store_tx, read_first, granted, what);
    tick(offset);
    number = send_snp(snoop, line, who.id, '0, who.tx);
    wait_snp_accepted(number, accepted);
    expect_rsp(line, answer);
    fill_reach(line, accepted);
    latency = answer.cycle - accepted;

    // Nack: the fill is left alone and the store commits
    if (answer.msg == MsgNack) begin
      note($sformatf("%s: Grant in cycle %0d, CompAck in %0d, SNP in %0d, Nack level %s after %0d cycles",
                     what, dat_first_accept[line], granted, accepted, level_text(answer.level), latency));
      if (expected.kind != bft_conflict_pkg::OutNack || answer.level != lvl(expected.level)) begin
        fail($sformatf("%s: answered %s, expected %s", what, msg_text(answer), expected.kind.name()));
      end
      fill_timed(latency, what, snoop != MsgInv);
      command_expect(CmdCommit, CmdOk, 0, $sformatf("%s commit", what));
      pull_line(line, pulled, what);
      if (pulled != with_word(old_line, 0, value)) store_drained_again(line, old_line, value, pulled, what);
      scripted[line] = 1'b0;
      check_quiet(what);
      return;
    end

    // Ack or AckData: the line is taken, with or without an abort
    home_after_snoop(answer, snoop);
    if (snoop == MsgInv) memory[line] = new_line;
    carried = (answer.msg == MsgAckData) && word_of(answer.data, 0) == value;
    if (answer.msg == MsgAckData && store_tx && carried) begin
      fail($sformatf("%s: answer carries the speculative store 0x%0h", what, value));
    end
    if (answer.msg == MsgAckData && word_of(answer.data, 1) != word_of(old_line, 1)) begin
      fail($sformatf("%s: answer word 1 0x%0h, expected 0x%0h", what, word_of(answer.data, 1),
                     word_of(old_line, 1)));
    end
    if (answer.msg == MsgAckData && answer.state != MesiM) begin
      fail($sformatf("%s: AckData of a granted line in state %s, expected M", what, answer.state.name()));
    end
    scripted[line] = 1'b0;
    wait_restart(80, aborted, cause);
    note($sformatf("%s: Grant in cycle %0d, CompAck in %0d, SNP in %0d, %s %s after %0d cycles, abort %0b %s, store %s",
                   what, dat_first_accept[line], granted, accepted, answer.msg.name(), answer.state.name(),
                   latency, aborted, cause.name(), carried ? "carried" : "not carried"));

    if (aborted) begin
      if (expected.kind != bft_conflict_pkg::OutAbort) begin
        fail($sformatf("%s: aborted with %s, the requester loses", what, cause.name()));
      end else if (cause != expected.cause) begin
        fail($sformatf("%s: abort cause %s, expected %s", what, cause.name(), expected.cause.name()));
      end
      fill_timed(latency, what, snoop != MsgInv);
    end else if (read_first) begin
      cmd_rsp_t rsp;
      fail($sformatf("%s: read-set line answered %s without an abort", what, answer.msg.name()));
      command(CmdCommit, rsp);
      return;
    end else begin
      fill_quiet++;
      command_expect(CmdCommit, CmdOk, 0, $sformatf("%s commit", what));
    end
    drain_wait(150);
    asked = permission_sent(line, accepted);

    if (!store_tx) begin
      // A plain store is kept: in the answer or after its drain asks again
      if (!carried) begin
        if (!asked) begin
          fail($sformatf("%s: plain store 0x%0h lost, not in the answer and never requested again", what, value));
        end else begin
          pull_line(line, pulled, what);
          if (word_of(pulled, 0) != value) fail($sformatf("%s: store lost, home gets 0x%0h", what, word_of(pulled, 0)));
        end
      end
    end else if (!aborted) begin
      // The store of the running transaction needs permission again
      if (!asked) fail($sformatf("%s: committed into a line given away, without a new request", what));
      else begin
        pull_line(line, pulled, what);
        if (word_of(pulled, 0) != value) fail($sformatf("%s: committed store missing, home gets 0x%0h", what, word_of(pulled, 0)));
      end
    end else begin
      load_expect(word_at(line, 0), 1'b0, word_of(memory_of(line), 0), $sformatf("%s plain load after the abort", what));
      load_expect(word_at(line, 1), 1'b0, word_of(memory_of(line), 1), $sformatf("%s plain load after the abort", what));
      if (deep && snoop == MsgFwdGetS) fill_after_abort(line, value, what);
    end
    check_quiet(what);
  endtask

  // A pull that meets the queued fill of a plain drain may cancel it and take
  // the L2 copy. The store must then come back through a new request of this
  // core, so the home serves it and pulls the line once more.
  task automatic store_drained_again(line_addr_t line, line_data_t old_line, word_t value,
                                     line_data_t pulled, string what);
    message_t   m;
    line_data_t again;

    if (pulled != old_line) begin
      fail($sformatf("%s: pulled line word 0 0x%0h word 1 0x%0h, expected 0x%0h or the L2 copy 0x%0h, word 1 0x%0h",
                     what, word_of(pulled, 0), word_of(pulled, 1), value, word_of(old_line, 0),
                     word_of(old_line, 1)));
      return;
    end
    note($sformatf("%s: pull answered from the L2 copy, store expected in a new request", what));

    expect_req(line, m);
    if (!(m.msg inside {MsgGetX, MsgUpgrade}) || m.tx || m.level != '0) begin
      fail($sformatf("%s: store drained again with %s, expected a plain GetX or Upgrade", what, msg_text(m)));
      return;
    end
    serve_auto(m);
    wait_compack(line);

    pull_line(line, again, what);
    if (again != with_word(old_line, 0, value)) begin
      fail($sformatf("%s: line pulled after the new request word 0 0x%0h word 1 0x%0h, expected 0x%0h 0x%0h",
                     what, word_of(again, 0), word_of(again, 1), value, word_of(old_line, 1)));
    end
  endtask

  // After an aborting FwdGetS the line is shared and holds the value before
  // the transaction. A plain store needs an Upgrade, and a forward in the next
  // transaction finds no conflict and no speculative data.
  task automatic fill_after_abort(line_addr_t line, word_t value, string what);
    word_t        plain    = {16'h6F12, 48'h0000_0000_0033};
    line_data_t   old_line = memory_of(line);
    message_t     answer;
    int           latency;
    int           since    = cycle;
    bit           aborted;
    abort_cause_e cause;

    if (req_log.size() > 0) since = req_log[req_log.size() - 1].cycle + 1;
    store(word_at(line, 3), plain, 1'b0);
    drain_wait(100);
    if (!permission_sent(line, since)) fail($sformatf("%s: plain store after the abort wrote without a request", what));

    command_expect(CmdBegin, CmdOk, 1, "next begin");
    snoop_and_answer(MsgFwdGetX, line, LowerId, '0, 1'b1, answer, latency);
    if (answer.msg != MsgAckData) begin
      fail($sformatf("%s: next transaction answered %s", what, msg_text(answer)));
    end else begin
      if (word_of(answer.data, 0) == value) fail($sformatf("%s: speculative store visible after the abort", what));
      if (answer.data != with_word(old_line, 3, plain)) begin
        fail($sformatf("%s: forward after the abort word 0 0x%0h word 3 0x%0h, expected 0x%0h 0x%0h", what,
                       word_of(answer.data, 0), word_of(answer.data, 3), word_of(old_line, 0), plain));
      end
    end
    wait_restart(40, aborted, cause);
    if (aborted) fail($sformatf("%s: line conflicts in the next transaction, cause %s", what, cause.name()));
    else command_expect(CmdCommit, CmdOk, 0, "next commit");
  endtask

  task automatic granted_fill_test(msg_e snoop, bit read_first, logic store_tx, bit deep, int tag_base);
    requester_t who [$];
    int         tag = tag_base;
    fill_policy();
    fill_requesters(who);
    foreach (who[i]) begin
      if (deep && fill_decision(who[i]).kind != bft_conflict_pkg::OutAbort) continue;
      for (int offset = 0; offset <= 20; offset++) begin
        granted_fill_round(snoop, read_first, store_tx, deep, who[i], offset, tag, tag % 16);
        tag++;
      end
    end
    fill_summary(test_name);
    reach_summary(test_name, deep);
  endtask

  // ===========================================================================
  // FR-2 transactional load fill and an Inv
  // ===========================================================================

  // The line is absent from the L1 and its fill is on the way: from the home,
  // the Inv following the CompAck, or from the L2, the Inv around the load.
  // An Inv answered Ack without an abort must leave the load with the new
  // value, never with the one the writer replaced.
  task automatic fr2_round(bit from_l2, requester_t who, int offset, int tag);
    line_addr_t                 line     = line_at(tag, 5 + 4 * (tag % 3));
    line_data_t                 old_line = memory_of(line);
    line_data_t                 new_line = pattern(line, 9);
    string                      what     = $sformatf("%s %s offset %0d", from_l2 ? "L2 fill" : "home fill",
                                                     who_text(who), offset);
    bft_conflict_pkg::outcome_t expected = fill_decision(who);
    message_t                   m;
    message_t                   answer;
    int                         id;
    int                         number;
    int                         accepted;
    int                         latency;
    word_t                      data;
    ld_status_e                 status;
    bit                         aborted;
    abort_cause_e               cause;
    bit                         fetched;

    if (from_l2) begin
      gets_state[line] = MesiS;
      fetch_line(line, "shared copy");
      for (int k = 0; k < 8; k++) begin
        line_addr_t filler = line_at(3000 + 8 * tag + k, k % 2 == 0 ? 1 + 4 * (tag % 3) : 13);
        if (line_at(tag, 5 + 4 * (tag % 3)) == filler) continue;
        load_expect(word_at(filler, 0), 1'b0, word_of(memory_of(filler), 0), "filler");
      end
    end
    gets_state[line] = MesiS;
    scripted[line]   = 1'b1;
    command_expect(CmdBegin, CmdOk, 1, "begin");

    if (from_l2) begin
      fork
        begin
          if (offset > 0) tick(offset);
          issue_load(0, word_at(line, 1), 1'b1, id);
        end
        begin
          if (offset < 0) tick(-offset);
          number = send_snp(MsgInv, line, who.id, '0, who.tx);
        end
      join
    end else begin
      issue_load(0, word_at(line, 1), 1'b1, id);
      expect_req(line, m);
      if (m.msg != MsgGetS || !m.tx) fail($sformatf("%s: transactional miss sent %s", what, msg_text(m)));
      dir_sharer[line] = 1'b1;
      send_data(line, MesiS, old_line);
      wait_compack(line);
      tick(offset);
      number = send_snp(MsgInv, line, who.id, '0, who.tx);
    end
    wait_snp_accepted(number, accepted);
    expect_rsp(line, answer);
    latency = answer.cycle - accepted;
    if (answer.msg == MsgAck) begin
      home_after_snoop(answer, MsgInv);
      memory[line] = new_line;
    end
    gets_state.delete(line);
    scripted[line] = 1'b0;
    serve_scripted(1);

    wait_load(0, id, data, status);
    wait_restart(80, aborted, cause);
    fetched = request_sent(line, MsgGetS, accepted);
    note($sformatf("%s: Inv answered %s after %0d cycles, load %s 0x%0h, abort %0b %s, fetched again %0b",
                   what, answer.msg.name(), latency, status.name(), data, aborted, cause.name(), fetched));

    if (answer.msg == MsgNack) begin
      fill_conflicts++;
      if (expected.kind != bft_conflict_pkg::OutNack || answer.level != lvl(expected.level)) begin
        fail($sformatf("%s: answered %s, expected %s", what, msg_text(answer), expected.kind.name()));
      end
      if (status != LdOk || data != word_of(old_line, 1)) fail($sformatf("%s: load after the Nack 0x%0h", what, data));
      command_expect(CmdCommit, CmdOk, 0, "commit");
    end else if (aborted) begin
      fill_conflicts++;
      if (expected.kind != bft_conflict_pkg::OutAbort || cause != expected.cause) begin
        fail($sformatf("%s: abort cause %s, expected %s", what, cause.name(), expected.kind.name()));
      end
    end else begin
      fill_quiet++;
      if (status != LdOk) fail($sformatf("%s: load answered LdAborted without an abort", what));
      else if (data != word_of(new_line, 1)) begin
        fail($sformatf("%s: Inv acknowledged, load kept 0x%0h, the writer stored 0x%0h", what, data,
                       word_of(new_line, 1)));
      end
      command_expect(CmdCommit, CmdOk, 0, "commit");
    end
    load_expect(word_at(line, 1), 1'b0, word_of(memory_of(line), 1), $sformatf("%s plain load", what));
    check_quiet(what);
  endtask

  task automatic fr2_tx_load_inv();
    requester_t who [$];
    int         tag = 2400;
    fill_policy();
    fill_requesters(who);
    foreach (who[i]) begin
      for (int offset = 0; offset <= 8; offset++) fr2_round(1'b0, who[i], offset, tag++);
      for (int offset = -16; offset <= 3; offset++) fr2_round(1'b1, who[i], offset, tag++);
    end
    fill_summary(test_name);
  endtask

  // ===========================================================================
  // FR-3 FwdGetS of a line whose fill waits behind a fill of its victim taker
  // ===========================================================================

  // Seven lines of the L1 set hold W, so a fill of Z into the set must take
  // the eighth way, line X. X is shared, its plain store is granted just
  // before or after the Data of Z, and a plain FwdGetS of X follows the
  // CompAck. Every answer, load and the store must come through.
  task automatic fr3_round(int gap, int offset, int round);
    line_addr_t   written [7];
    line_addr_t   line  = line_at(3200 + 16 * round, 6);
    line_addr_t   taker = line_at(3201 + 16 * round, 10);
    word_t        value = {16'h6F13, 8'(round), 8'(gap + 4), 32'h0000_0001};
    string        what  = $sformatf("gap %0d offset %0d", gap, offset);
    message_t     m;
    message_t     answer;
    line_data_t   pulled;
    int           id;
    int           granted;
    int           number;
    int           accepted;
    int           latency;
    word_t        data;
    ld_status_e   status;
    bit           aborted;
    abort_cause_e cause;

    command_expect(CmdBegin, CmdOk, 1, "begin");
    for (int k = 0; k < 7; k++) begin
      written[k] = line_at(3202 + 16 * round + k, 2 + 4 * (k % 4));
      store(word_at(written[k], 2), {16'h5700, 8'(round), 8'(k), 32'h0}, 1'b1);
    end
    drain_wait(150);
    gets_state[line] = MesiS;
    fetch_line(line, "shared copy");
    gets_state.delete(line);
    scripted[line]  = 1'b1;
    scripted[taker] = 1'b1;

    store(word_at(line, 0), value, 1'b0);
    expect_req(line, m);
    if (m.msg != MsgUpgrade) fail($sformatf("%s: plain store to a shared line sent %s", what, msg_text(m)));
    issue_load(1, word_at(taker, 3), 1'b0, id);
    expect_req(taker, m);
    if (m.msg != MsgGetS) fail($sformatf("%s: load miss sent %s", what, msg_text(m)));

    fork
      begin
        if (gap > 0) tick(gap);
        send_grant(line);
        dir_owner[line]  = 1'b1;
        dir_sharer[line] = 1'b0;
      end
      begin
        if (gap < 0) tick(-gap);
        send_data(taker, MesiE, memory_of(taker));
        dir_owner[taker] = 1'b1;
      end
    join
    wait_compack(line);
    granted = compack_accept[line];
    tick(offset);
    number = send_snp(MsgFwdGetS, line, HigherId, '0, 1'b0);
    wait_snp_accepted(number, accepted);
    expect_rsp(line, answer);
    fill_reach(line, accepted);
    latency = answer.cycle - accepted;
    if (answer.msg != MsgAckData) fail($sformatf("%s: FwdGetS answered %s", what, msg_text(answer)));
    home_after_snoop(answer, MsgFwdGetS);
    scripted[line]  = 1'b0;
    scripted[taker] = 1'b0;
    wait_load(1, id, data, status);
    if (status != LdOk || data != word_of(memory_of(taker), 3)) fail($sformatf("%s: load of Z answered 0x%0h", what, data));
    wait_compack(taker);
    drain_wait(150);
    wait_restart(1, aborted, cause);
    if (aborted) fail($sformatf("%s: abort %s", what, cause.name()));
    command_expect(CmdCommit, CmdOk, 0, "commit");
    note($sformatf("%s: SNP %0d cycles after the CompAck, answered after %0d cycles, store %s, Z loaded in cycle %0d",
                   what, accepted - granted, latency,
                   word_of(answer.data, 0) == value ? "carried" : "not carried", ld_cycle[1][id]));

    if (word_of(answer.data, 0) != value) begin
      if (!permission_sent(line, accepted)) begin
        fail($sformatf("%s: store neither answered nor requested again", what));
      end else begin
        pull_line(line, pulled, what);
        if (word_of(pulled, 0) != value) fail($sformatf("%s: store lost, home gets 0x%0h", what, word_of(pulled, 0)));
      end
    end
    check_quiet(what);
  endtask

  task automatic fr3_fwdgets_victim();
    int round = 0;
    fill_policy();
    for (int gap = -2; gap <= 6; gap++) begin
      for (int offset = 0; offset <= 6; offset++) fr3_round(gap, offset, round++);
    end
    fill_summary(test_name, 1'b0);
    reach_summary(test_name);
  endtask

  // ===========================================================================
  // FR-4 L2 eviction of a line with a transactional drain fill queued
  // ===========================================================================

  // Eviction probe of line X from the cycle the snoop handler takes it to its
  // end, whether a fill of X toward the L1 was on its way meanwhile, and the
  // L2 answer to the drain of X
  typedef enum int {Fr4Kept, Fr4Before, Fr4Queued, Fr4After} fr4_evict_e;

  line_addr_t fr4_line;
  int         fr4_answer_cycle;
  int         fr4_probe_cycle;
  bit         fr4_probe_open;
  bit         fr4_probe_queued;

`ifndef BFT_TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && u_dut.u_l2_pipe.fq_alloc && u_dut.u_l2_pipe.p2_line_q == fr4_line
        && fr4_answer_cycle < 0) begin
      fr4_answer_cycle = cycle;
    end
    if (rst_n && u_dut.l2p_snp_evict_valid && u_dut.snp_l2p_evict_ready
        && u_dut.l2p_snp_evict == fr4_line && fr4_probe_cycle < 0) begin
      fr4_probe_cycle = cycle;
      fr4_probe_open  = 1'b1;
    end
    if (rst_n && fr4_probe_open) begin
      for (int mark = 0; mark < bft_l2_pkg::FillMarks; mark++) begin
        fr4_probe_queued |= u_dut.u_l2_pipe.fq_busy[mark].valid
                         && u_dut.u_l2_pipe.fq_busy[mark].line == fr4_line;
      end
      if (u_dut.snp_l2p_evict_done) fr4_probe_open = 1'b0;
    end
  end
`endif

  // Line X and fifteen other lines fill one L2 set of a block fresh from
  // reset. The transaction reads the other fifteen and then eight lines of
  // other L2 sets that share the L1 set, which push them out of the L1, so the
  // L2 tracks all fifteen. X is loaded last, without R, and is the only line
  // of its L2 set that the L1 holds, which makes it the only victim the L2 may
  // take before a tracked line. An older plain store whose miss the home holds
  // keeps the transactional store to X in the store buffer while its
  // ownership request is granted in the L2. The home then releases the older
  // store, and the Data of a sixteenth line Y of the set follows at a range of
  // gaps around the drain of X, which the L2 answers from its own copy with a
  // permission fill. An eviction of X with that fill queued must wait for the
  // install and take the capacity abort, an eviction before the drain makes
  // the drain ask the home again, and no Put may carry the speculative store.
  task automatic fr4_round(int gap, int round, output fr4_evict_e kind);
    int           base     = 3600 + 32 * round;
    int           l2_set   = 5;
    line_addr_t   line     = line_at(base, l2_set);
    line_addr_t   third    = line_at(base + 1, l2_set);
    line_addr_t   blocker  = line_at(base + 20, 6);
    line_addr_t   others   [15];
    line_addr_t   pushers  [8];
    line_data_t   old_line = memory_of(line);
    word_t        value    = {16'h6F14, 8'(round), 8'(gap), 32'h0000_0002};
    string        what     = $sformatf("gap %0d", gap);
    string        puts     = "";
    message_t     m;
    line_data_t   pulled;
    int           id;
    int           put_index = -1;
    int           first_req;
    bit           asked     = 1'b0;
    word_t        data;
    ld_status_e   status;
    bit           aborted;
    abort_cause_e cause;

    reset_block();
    wait_ready();
    apb_write(12'h000, {31'b0, fill_chain});
    for (int k = 0; k < 15; k++) others[k] = line_at(base + 2 + k, l2_set);
    for (int k = 0; k < 8; k++) pushers[k] = line_at(base + 21 + k, k % 2 == 0 ? 9 : 13);

    // Tracked lines of the set, then X held S
    command_expect(CmdBegin, CmdOk, 1, "begin");
    foreach (others[k]) begin
      load_expect(word_at(others[k], 1), 1'b1, word_of(memory_of(others[k]), 1), "read of the L2 set");
    end
    foreach (pushers[k]) begin
      load_expect(word_at(pushers[k], 1), 1'b1, word_of(memory_of(pushers[k]), 1), "read of the L1 set");
    end
    gets_state[line] = MesiS;
    fetch_line(line, "shared copy");
    gets_state.delete(line);
    drain_wait(40);

    fr4_line          = line;
    fr4_answer_cycle  = -1;
    fr4_probe_cycle   = -1;
    fr4_probe_open    = 1'b0;
    fr4_probe_queued  = 1'b0;
    scripted[line]    = 1'b1;
    scripted[third]   = 1'b1;
    scripted[blocker] = 1'b1;
    first_req = req_log.size();

    store(word_at(blocker, 0), {16'h6F17, 48'(round)}, 1'b0);
    expect_req(blocker, m);
    store(word_at(line, 0), value, 1'b1);
    expect_req(line, m);
    if (m.msg != MsgUpgrade || !m.tx) fail($sformatf("%s: transactional store sent %s", what, msg_text(m)));
    send_grant(line);
    dir_owner[line]  = 1'b1;
    dir_sharer[line] = 1'b0;
    wait_compack(line);
    scripted[line] = 1'b0;
    issue_load(1, word_at(third, 0), 1'b0, id);
    expect_req(third, m);

    fork
      begin
        send_data(blocker, MesiM, memory_of(blocker));
        dir_owner[blocker] = 1'b1;
      end
      begin
        tick(gap);
        send_data(third, MesiE, memory_of(third));
        dir_owner[third] = 1'b1;
      end
    join
    wait_compack(blocker);
    wait_compack(third);
    scripted[blocker] = 1'b0;
    scripted[third]   = 1'b0;
    wait_restart(120, aborted, cause);
    wait_load(1, id, data, status);
    if (status != LdOk || data != word_of(memory_of(third), 0)) fail($sformatf("%s: load of Y answered 0x%0h", what, data));
    drain_wait(100);

    // Puts and new requests of X
    for (int i = first_req; i < req_log.size(); i++) begin
      if (req_log[i].addr == line && put_index >= 0 && req_log[i].msg inside {MsgGetX, MsgUpgrade}) asked = 1'b1;
      if (!(req_log[i].msg inside {MsgPutM, MsgPutE})) continue;
      puts = {puts, $sformatf(" %s 0x%0h", req_log[i].msg.name(), req_log[i].addr)};
      if (req_log[i].addr != line) continue;
      put_index = i;
      if (req_log[i].msg == MsgPutM && word_of(req_log[i].data, 0) == value) begin
        fail($sformatf("%s: PutM of X carries the speculative store 0x%0h", what, value));
      end
    end

    if (fr4_probe_cycle < 0) kind = Fr4Kept;
    else if (fr4_probe_queued) kind = Fr4Queued;
    else if (fr4_answer_cycle < 0 || fr4_probe_cycle < fr4_answer_cycle) kind = Fr4Before;
    else kind = Fr4After;
    note($sformatf("%s: older store released in cycle %0d, Y Data in cycle %0d, drain answered in %0d, X probed in %0d (%s), abort %0b %s, Puts:%s",
                   what, dat_first_accept[blocker], dat_first_accept[third], fr4_answer_cycle,
                   fr4_probe_cycle, kind.name(), aborted, cause.name(), puts));

    if (kind == Fr4Queued && !aborted) fail($sformatf("%s: X evicted with its fill queued and no abort", what));
    if (kind == Fr4After && !aborted) fail($sformatf("%s: X evicted after its install with no abort", what));
    if (aborted) begin
      if (cause != CauseL2Capacity) fail($sformatf("%s: abort cause %s, expected L2 capacity", what, cause.name()));
      if (word_of(memory_of(line), 0) == value) fail($sformatf("%s: speculative store reached the home", what));
      load_expect(word_at(line, 0), 1'b0, word_of(old_line, 0), $sformatf("%s plain load after the abort", what));
    end else begin
      if (put_index >= 0 && !asked) fail($sformatf("%s: X evicted with no abort and no new request for its store", what));
      command_expect(CmdCommit, CmdOk, 0, "commit");
      pull_line(line, pulled, what);
      if (word_of(pulled, 0) != value) fail($sformatf("%s: committed store missing, home gets 0x%0h", what, word_of(pulled, 0)));
    end
    check_quiet(what);
  endtask

  // The victim choice of the L2 decides which rounds evict X with its fill
  // queued, so a sweep in which none does has not run the check and fails
  task automatic fr4_l2_evict_capacity();
    int         count [4] = '{default: 0};
    fr4_evict_e kind;
    int         round = 0;
    fill_policy();
`ifdef BFT_TB_NETLIST
    fail("the eviction probe and the fill marks are not kept in a netlist");
`endif
    for (int gap = 14; gap <= 44; gap++) begin
      fr4_round(gap, round++, kind);
      count[kind]++;
    end
    $display("%s: X evicted with its fill queued in %0d rounds, after its install in %0d, before its drain in %0d, kept in %0d",
             test_name, count[Fr4Queued], count[Fr4After], count[Fr4Before], count[Fr4Kept]);
    if (count[Fr4Queued] == 0) fail("no round evicted X while its fill was queued, the capacity abort is not checked");
  endtask

  // ===========================================================================
  // FR-5 forward around the first DAT beat of a permission fill
  // ===========================================================================

  // The line has R set and its transactional store waits for an Upgrade. The
  // home answers with Grant or with Data, and a FwdGetX is accepted from 2
  // cycles before to 23 cycles after the first DAT flit, which covers the
  // L1 install of the fill. An aborting forward is run with Data only,
  // because a Grant that follows it would find no line.
  task automatic fr5_round(requester_t who, bit with_data, int skew, int tag);
    line_addr_t                 line     = line_at(tag, 2 + 4 * (tag % 4));
    line_data_t                 old_line = memory_of(line);
    word_t                      value    = {16'h6F15, 8'(tag), 8'(skew + 4), 32'h0000_0003};
    string                      what     = $sformatf("%s to line 0x%0h, FwdGetX from %s, skew %0d",
                                                     with_data ? "Data" : "Grant", line, who_text(who), skew);
    bft_conflict_pkg::outcome_t expected = fill_decision(who);
    message_t                   m;
    message_t                   answer;
    line_data_t                 pulled;
    int                         number;
    int                         accepted;
    int                         latency;
    bit                         aborted;
    abort_cause_e               cause;

    gets_state[line] = MesiS;
    fetch_line(line, "shared copy");
    gets_state.delete(line);
    scripted[line] = 1'b1;
    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(line, 1), 1'b1, word_of(old_line, 1), "read set");
    store(word_at(line, 0), value, 1'b1);
    expect_req(line, m);
    if (m.msg != MsgUpgrade || !m.tx) fail($sformatf("%s: transactional store sent %s", what, msg_text(m)));
    tick(4);

    fork
      begin
        if (skew > 0) tick(skew);
        number = send_snp(MsgFwdGetX, line, who.id, '0, who.tx);
      end
      begin
        if (skew < 0) tick(-skew);
        if (with_data) send_data(line, MesiM, old_line);
        else send_grant(line);
        dir_owner[line]  = 1'b1;
        dir_sharer[line] = 1'b0;
      end
    join
    wait_snp_accepted(number, accepted);
    expect_rsp(line, answer);
    fill_reach(line, accepted);
    latency = answer.cycle - accepted;
    wait_compack(line);
    note($sformatf("%s: first DAT flit in cycle %0d, SNP in %0d (%0d after it), %s after %0d cycles",
                   what, dat_first_accept[line], accepted, accepted - dat_first_accept[line],
                   answer.msg.name(), latency));
    fill_timed(latency, what);

    if (answer.msg == MsgNack) begin
      if (expected.kind != bft_conflict_pkg::OutNack || answer.level != lvl(expected.level)) begin
        fail($sformatf("%s: answered %s, expected %s", what, msg_text(answer), expected.kind.name()));
      end
      command_expect(CmdCommit, CmdOk, 0, "commit");
      pull_line(line, pulled, what);
      if (pulled != with_word(old_line, 0, value)) begin
        fail($sformatf("%s: committed line word 0 0x%0h word 1 0x%0h", what, word_of(pulled, 0), word_of(pulled, 1)));
      end
    end else begin
      if (answer.msg != MsgAckData) fail($sformatf("%s: forward answered %s", what, msg_text(answer)));
      else if (answer.data != old_line) begin
        fail($sformatf("%s: answer word 0 0x%0h word 1 0x%0h, expected the line before the transaction",
                       what, word_of(answer.data, 0), word_of(answer.data, 1)));
      end
      home_after_snoop(answer, MsgFwdGetX);
      wait_restart(80, aborted, cause);
      if (!aborted) fail($sformatf("%s: read-set line given away without an abort", what));
      else if (expected.kind != bft_conflict_pkg::OutAbort || cause != expected.cause) begin
        fail($sformatf("%s: abort cause %s, expected %s", what, cause.name(), expected.kind.name()));
      end
      scripted[line] = 1'b0;
      drain_wait(60);
      load_expect(word_at(line, 0), 1'b0, word_of(old_line, 0), $sformatf("%s plain load after the abort", what));
    end
    scripted[line] = 1'b0;
    check_quiet(what);
  endtask

  task automatic fr5_forward_fill_beats();
    requester_t who [$];
    int         tag = 4400;
    fill_policy();
    fill_requesters(who);
    foreach (who[i]) begin
      bit nack = fill_decision(who[i]).kind == bft_conflict_pkg::OutNack;
      for (int skew = -3; skew <= 24; skew++) begin
        fr5_round(who[i], 1'b1, skew, tag++);
        if (nack) fr5_round(who[i], 1'b0, skew, tag++);
      end
    end
    fill_summary(test_name);
    reach_summary(test_name);
  endtask

  // ===========================================================================
  // Conflicting forward behind three forwards and four Invs
  // ===========================================================================

  localparam int unsigned LocksNeeded = 4;
  localparam int unsigned LateInvs    = 3;

  // Probe locks of other snoops, and of forwards among them, held when the
  // conflicting forward is looked up
  line_addr_t locks_target;
  bit         locks_forward [line_addr_t];
  int         locks_held;
  int         locks_forwards;
  int         locks_rounds;
  int         locks_most;

`ifndef BFT_TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && locks_held < 0 && u_dut.u_l1_pipe.u_probe.look_fire
        && u_dut.u_l1_pipe.u_probe.snp_l1_look_i.line == locks_target) begin
      locks_held     = 0;
      locks_forwards = 0;
      for (int lock = 0; lock < ProbeLocks; lock++) begin
        if (u_dut.u_l1_pipe.u_probe.valid_q[lock]) begin
          locks_held++;
          if (locks_forward.exists(u_dut.u_l1_pipe.u_probe.lock_q[lock].line)) locks_forwards++;
        end
      end
    end
  end
`endif

  // Three forwards of lines held M or E, whose answers need line reads, and
  // an Inv of a shared line, or of a line whose fill is still on its way,
  // are offered at one per cycle after none or two other forwards. Three more
  // Invs of shared lines follow. They take no answer slot, so the snoops ahead
  // of the conflicting forward of a read-set line can hold more probe locks
  // than the four answer slots allow forwards. The forward must be answered
  // within the 8-cycle limit.
  task automatic four_locks_round(requester_t who, int inv_position, bit modified, bit inv_waits,
                                  int lead, int round);
    line_addr_t                 owned [5];
    line_data_t                 value [5];
    line_addr_t                 late  [LateInvs];
    line_addr_t                 shared   = line_at(5000 + 16 * round + 3, 3);
    line_addr_t                 target   = line_at(5000 + 16 * round + 4, 8 + (round % 4));
    line_data_t                 target_value;
    string                      what     = $sformatf("%s lead %0d Inv %0d %s%s", who_text(who), lead,
                                                     inv_position, modified ? "M" : "E",
                                                     inv_waits ? " fill" : "");
    bft_conflict_pkg::outcome_t expected = fill_decision(who);
    message_t                   m;
    message_t                   answer;
    int                         target_number;
    int                         accepted;
    int                         latency;
    int                         id;
    int                         next     = 0;
    bit                         aborted;
    abort_cause_e               cause;

    for (int k = 0; k < 3 + lead; k++) begin
      owned[k] = line_at(5000 + 16 * round + (k < 3 ? k : k + 2), 4 + k);
      fetch_line(owned[k], "owned line");
      value[k] = memory_of(owned[k]);
      if (modified) begin
        word_t stored = {16'h6F16, 8'(round), 8'(k), 32'h0000_0004};
        store(word_at(owned[k], 0), stored, 1'b0);
        value[k] = with_word(value[k], 0, stored);
      end
    end
    fetch_line(target, "target line");
    target_value = memory_of(target);
    drain_wait();
    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(target, 1), 1'b1, word_of(target_value, 1), "read set");

    foreach (late[j]) begin
      late[j] = line_at(5000 + 16 * round + 7 + j, 12 + j);
      gets_state[late[j]] = MesiS;
      fetch_line(late[j], "shared line");
      gets_state.delete(late[j]);
    end
    gets_state[shared] = MesiS;
    if (inv_waits) begin
      scripted[shared] = 1'b1;
      issue_load(1, word_at(shared, 0), 1'b0, id);
      expect_req(shared, m);
      send_data(shared, MesiS, memory_of(shared));
      dir_sharer[shared] = 1'b1;
      wait_compack(shared);
      scripted[shared] = 1'b0;
    end else begin
      fetch_line(shared, "shared line");
      tick(10);
    end
    gets_state.delete(shared);

    // Snoop stream at one per cycle
    for (int slot = 0; slot < 4 + lead; slot++) begin
      if (slot == inv_position + lead) void'(send_snp(MsgInv, shared, HigherId, '0, 1'b0));
      else void'(send_snp(MsgFwdGetX, owned[next++], HigherId, '0, 1'b0));
    end
    foreach (late[j]) void'(send_snp(MsgInv, late[j], HigherId, '0, 1'b0));
    locks_forward.delete();
    for (int k = 0; k < 3 + lead; k++) locks_forward[owned[k]] = 1'b1;
    locks_target  = target;
    locks_held    = -1;
    target_number = send_snp(MsgFwdGetX, target, who.id, '0, who.tx);
    wait_snp_accepted(target_number, accepted);
    expect_rsp(target, answer);
    latency = answer.cycle - accepted;
    fill_timed(latency, what);
    if (locks_held >= int'(LocksNeeded) && locks_forwards > 0) locks_rounds++;
    if (locks_held > locks_most) locks_most = locks_held;

    if (answer.msg == MsgNack) begin
      if (expected.kind != bft_conflict_pkg::OutNack || answer.level != lvl(expected.level)) begin
        fail($sformatf("%s: answered %s, expected %s", what, msg_text(answer), expected.kind.name()));
      end
    end else begin
      if (answer.msg != MsgAckData || answer.data != target_value) begin
        fail($sformatf("%s: aborting forward answered %s word 1 0x%0h", what, msg_text(answer),
                       word_of(answer.data, 1)));
      end
      home_after_snoop(answer, MsgFwdGetX);
    end
    expect_answer(shared, MsgAck, answer, $sformatf("%s Inv", what));
    home_after_snoop(answer, MsgInv);
    foreach (late[j]) begin
      expect_answer(late[j], MsgAck, answer, $sformatf("%s late Inv %0d", what, j));
      home_after_snoop(answer, MsgInv);
    end
    for (int k = 0; k < 3 + lead; k++) begin
      expect_answer(owned[k], MsgAckData, answer, $sformatf("%s forward %0d", what, k));
      if (answer.data != value[k] || answer.state != (modified ? MesiM : MesiE)) begin
        fail($sformatf("%s: forward %0d answered %s word 0 0x%0h", what, k, msg_text(answer), word_of(answer.data, 0)));
      end
      home_after_snoop(answer, MsgFwdGetX);
    end
    if (inv_waits) begin
      word_t      data;
      ld_status_e status;
      wait_load(1, id, data, status);
      if (status != LdOk || data != word_of(pattern(shared, 0), 0)) fail($sformatf("%s: load of the Inv line", what));
    end

    wait_restart(60, aborted, cause);
    note($sformatf("%s: SNP in cycle %0d, %0d other probe locks held at its look (%0d of forwards), conflicting forward answered after %0d cycles, abort %0b %s",
                   what, accepted, locks_held, locks_forwards, latency, aborted, cause.name()));
    if (expected.kind == bft_conflict_pkg::OutNack) begin
      if (aborted) fail($sformatf("%s: abort %s after a Nack", what, cause.name()));
      else command_expect(CmdCommit, CmdOk, 0, "commit");
    end else if (!aborted || cause != expected.cause) begin
      fail($sformatf("%s: abort %0b cause %s, expected %s", what, aborted, cause.name(), expected.cause.name()));
    end
    check_quiet(what);
  endtask

  task automatic fill_four_locks();
    requester_t who [$];
    int         round = 0;
    fill_policy();
    fill_requesters(who);
    locks_rounds = 0;
    locks_most   = -1;
`ifdef BFT_TB_NETLIST
    fail("the probe locks are not kept in a netlist");
`endif
    foreach (who[i]) begin
      if (!who[i].tx && fill_chain) continue;
      for (int lead = 0; lead <= 2; lead += 2) begin
        for (int position = 0; position < 4; position++) begin
          for (int kind = 0; kind < 4; kind++) begin
            four_locks_round(who[i], position, kind[0], kind[1], lead, round++);
          end
        end
      end
    end
    fill_summary(test_name);
    $display("%s: %0d of %0d rounds held %0d or more other probe locks at the look of the conflicting forward, at most %0d",
             test_name, locks_rounds, round, LocksNeeded, locks_most);
    if (locks_rounds == 0) fail($sformatf("no round held %0d other probe locks at the conflicting look, the case is not checked",
                                          LocksNeeded));
  endtask

  // ===========================================================================
  // Drain miss answered from the L2 copy and taken by a snoop
  // ===========================================================================

  localparam int unsigned DrainRequests  = 2;
  localparam int unsigned DrainInvWait   = 300;
  localparam int          DrainFirst     = 20;
  localparam int          DrainLast      = 56;

  int drain_taken;
  int drain_early;
  int drain_landed;
  int drain_most;

  // Line X is shared and a store to it waits in the store buffer behind an
  // older plain store whose GetX the home holds. The ownership request of the
  // store is granted, so the L2 holds X in M and the L1 in S. The home then
  // releases the older store, and the snoop of X follows at the offset, before,
  // during or after the drain of X that the L2 answers from its own copy. A
  // plain load of X is issued with the snoop. A plain store that an Inv finds
  // installed is acknowledged without its data, as the home sends an Inv only
  // to a sharer, so such a round is known by the absence of a new request
  // within DrainInvWait cycles and its value is not checked.
  task automatic drain_round(logic store_tx, msg_e snoop, requester_t who, int offset, int round);
    line_addr_t                 line     = line_at(6000 + 4 * round, round % 16);
    line_addr_t                 blocker  = line_at(6001 + 4 * round, (round + 7) % 16);
    line_data_t                 old_line = memory_of(line);
    word_t                      value    = {16'h6F19, 8'(round), 8'(offset), 31'h0, store_tx};
    string                      what     = $sformatf("%s store, %s of line 0x%0h from %s, offset %0d",
                                                     store_tx ? "tx" : "plain", snoop.name(), line,
                                                     who_text(who), offset);
    bft_conflict_pkg::outcome_t expected = fill_decision(who);
    message_t                   m;
    message_t                   answer;
    line_data_t                 pulled;
    int                         requests = 0;
    int                         number;
    int                         accepted;
    int                         latency;
    int                         id;
    int                         waited   = 0;
    word_t                      data;
    ld_status_e                 status;
    bit                         aborted;
    bit                         carried;
    bit                         cancelled;
    bit                         pending;
    bit                         optional;
    bit                         unseen   = 1'b0;
    abort_cause_e               cause;
    string                      cancel_text;
    string                      store_text;

    // Shared line, older store held at the home
    gets_state[line] = MesiS;
    fetch_line(line, "shared copy");
    scripted[line]    = 1'b1;
    scripted[blocker] = 1'b1;
    if (store_tx) command_expect(CmdBegin, CmdOk, 1, "begin");
    store(word_at(blocker, 0), {16'h6F1A, 48'(round)}, 1'b0);
    expect_req(blocker, m);
    if (m.msg != MsgGetX) fail($sformatf("%s: older store sent %s", what, msg_text(m)));
    store(word_at(line, 0), value, store_tx);

    // Ownership request granted into the L2
    expect_req(line, m);
    requests++;
    if (m.msg != MsgUpgrade || m.tx != store_tx) begin
      fail($sformatf("%s: store to a shared line sent %s", what, msg_text(m)));
    end
    send_grant(line);
    dir_owner[line]  = 1'b1;
    dir_sharer[line] = 1'b0;
    wait_compack(line);

    // Older store released, snoop and load at the offset
    send_data(blocker, MesiM, memory_of(blocker));
    dir_owner[blocker] = 1'b1;
    tick(offset);
    number = send_snp(snoop, line, who.id, '0, who.tx);
    issue_load(1, word_at(line, 1), 1'b0, id);
    wait_snp_accepted(number, accepted);
    expect_rsp(line, answer);
    latency   = answer.cycle - accepted;
    cancelled = cancelled_since(line, accepted);
    carried   = answer.msg == MsgAckData && word_of(answer.data, 0) == value;
    home_after_snoop(answer, snoop);

    // Answer and decision
    if (answer.msg == MsgAckData) begin
      if (answer.state != MesiM) fail($sformatf("%s: AckData in state %s, expected M", what, answer.state.name()));
      if (!carried && answer.data != old_line) begin
        fail($sformatf("%s: answer word 0 0x%0h word 1 0x%0h, expected the store 0x%0h or the L2 copy",
                       what, word_of(answer.data, 0), word_of(answer.data, 1), value));
      end
      if (carried && answer.data != with_word(old_line, 0, value)) begin
        fail($sformatf("%s: answer word 1 0x%0h, expected 0x%0h", what, word_of(answer.data, 1),
                       word_of(old_line, 1)));
      end
      if (carried && store_tx) fail($sformatf("%s: answer carries the speculative store 0x%0h", what, value));
    end
    if (cancelled && answer.msg == MsgNack) fail($sformatf("%s: Nack cancelled the fill", what));
    if (cancelled && carried) fail($sformatf("%s: fill cancelled, answer carries its store", what));

    wait_restart(80, aborted, cause);
    if (answer.msg == MsgNack) begin
      if (expected.kind != bft_conflict_pkg::OutNack || answer.level != lvl(expected.level)) begin
        fail($sformatf("%s: answered %s, expected %s", what, msg_text(answer), expected.kind.name()));
      end
      if (aborted) fail($sformatf("%s: abort %s after a Nack", what, cause.name()));
      fill_timed(latency, what, snoop != MsgInv);
    end else if (aborted) begin
      if (!store_tx) fail($sformatf("%s: abort %s without a transaction", what, cause.name()));
      else if (expected.kind != bft_conflict_pkg::OutAbort || cause != expected.cause) begin
        fail($sformatf("%s: abort cause %s, expected %s", what, cause.name(), expected.kind.name()));
      end
      fill_timed(latency, what, snoop != MsgInv);
    end else begin
      fill_quiet++;
      if (store_tx && cancelled) fail($sformatf("%s: fill of a transactional store cancelled without a conflict", what));
    end

    // Requests of the line until the load is answered and a store taken by
    // the snoop has been served again
    pending  = !carried && answer.msg != MsgNack && !aborted;
    optional = pending && snoop == MsgInv && !store_tx && !cancelled;
    while (pending || !ld_done[1][id]) begin
      int found = -1;
      foreach (script_req_q[i]) if (found < 0 && script_req_q[i].addr == line) found = i;
      if (found < 0) begin
        tick();
        waited++;
        if (optional && pending && waited > int'(DrainInvWait)) begin
          pending = 1'b0;
          unseen  = 1'b1;
        end
        if (waited > int'(ReqTimeout)) hang($sformatf("%s: %s", what, pending ? "store never sent again" : "load never answered"));
        continue;
      end
      m = script_req_q[found];
      script_req_q.delete(found);
      if (m.msg inside {MsgGetX, MsgUpgrade}) begin
        requests++;
        if (!pending) fail($sformatf("%s: %s for a store that %s", what, msg_text(m), aborted ? "was dropped" : "landed"));
        if (m.tx != store_tx) fail($sformatf("%s: store sent again with %s", what, msg_text(m)));
        serve_auto(m);
        wait_compack(line);
        pending = 1'b0;
        if (store_tx) begin
          command_expect(CmdCommit, CmdOk, 0, $sformatf("%s commit", what));
          pull_line(line, pulled, what);
          if (word_of(pulled, 0) != value) fail($sformatf("%s: committed store missing, home gets 0x%0h", what, word_of(pulled, 0)));
        end else begin
          // The next reader follows the CompAck at once
          message_t reader;
          int       reader_latency;
          snoop_and_answer(MsgFwdGetS, line, HigherId, '0, 1'b0, reader, reader_latency);
          if (reader.msg != MsgAckData || word_of(reader.data, 0) != value) begin
            fail($sformatf("%s: reader after the new request answered %s word 0 0x%0h, expected 0x%0h",
                           what, reader.msg.name(), word_of(reader.data, 0), value));
          end
        end
      end else if (m.msg == MsgGetS) begin
        serve_auto(m);
      end else begin
        fail($sformatf("%s: unexpected %s", what, msg_text(m)));
      end
    end
    wait_load(1, id, data, status);
    if (status != LdOk || data != word_of(old_line, 1)) begin
      fail($sformatf("%s: load of word 1 answered %s 0x%0h", what, status.name(), data));
    end

    // Nack: the fill keeps the store for the commit
    if (answer.msg == MsgNack) begin
      command_expect(CmdCommit, CmdOk, 0, $sformatf("%s commit", what));
      pull_line(line, pulled, what);
      if (pulled != with_word(old_line, 0, value)) begin
        fail($sformatf("%s: committed line word 0 0x%0h word 1 0x%0h", what, word_of(pulled, 0), word_of(pulled, 1)));
      end
    end

    gets_state.delete(line);
    scripted[line]    = 1'b0;
    scripted[blocker] = 1'b0;
    serve_scripted(2);
    wait_compack(blocker);
    drain_wait(60);
    if (aborted) begin
      if (permission_sent(line, accepted)) fail($sformatf("%s: dropped store asked for permission", what));
      if (word_of(memory_of(line), 0) == value) fail($sformatf("%s: speculative store reached the home", what));
    end else if (!unseen && word_of(memory_of(line), 0) != value) begin
      fail($sformatf("%s: home holds word 0 0x%0h, expected the store 0x%0h", what,
                     word_of(memory_of(line), 0), value));
    end
    load_expect(word_at(line, 0), 1'b0, word_of(memory_of(line), 0), $sformatf("%s plain load", what));

    if (requests > drain_most) drain_most = requests;
    if (requests > int'(DrainRequests)) begin
      fail($sformatf("%s: store took %0d requests, at most %0d", what, requests, DrainRequests));
    end
    if (cancelled) drain_taken++;
    else if (carried || unseen || answer.msg == MsgNack || aborted) drain_landed++;
    else drain_early++;
    cancel_text = cancelled ? $sformatf("in %0d", fill_cancel[line]) : "none";
    if (carried) store_text = "carried";
    else if (unseen) store_text = "landed before the Inv";
    else store_text = "not carried";
    note($sformatf("%s: Data of the older store in cycle %0d, its CompAck in %0d, SNP in %0d, cancel %s, %s %s after %0d cycles, abort %0b %s, store %s, %0d requests",
                   what, dat_first_accept[blocker], compack_accept[blocker], accepted, cancel_text,
                   answer.msg.name(), answer.state.name(), latency, aborted, cause.name(), store_text,
                   requests));
    check_quiet(what);
  endtask

  task automatic drain_rounds_test(logic store_tx);
    requester_t who [$];
    msg_e       snoops [3] = '{MsgFwdGetS, MsgFwdGetX, MsgInv};
    int         round = 0;
    string      fate;
    fill_policy();
    fill_requesters(who);
    drain_taken   = 0;
    drain_early   = 0;
    drain_landed  = 0;
    drain_most    = 0;
`ifdef BFT_TB_NETLIST
    fail("the snoop act is not kept in a netlist");
`endif
    foreach (snoops[s]) begin
      foreach (who[i]) begin
        for (int offset = DrainFirst; offset <= DrainLast; offset++) begin
          drain_round(store_tx, snoops[s], who[i], offset, round++);
        end
      end
    end
    fate = store_tx ? "dropped with the abort" : "sent again";
    fill_summary(test_name, store_tx);
    $display("%s: %0d rounds, fill cancelled by the snoop in %0d (store %s), line taken before the drain looked it up in %0d, store landed or dropped without a cancel in %0d, at most %0d requests for one store",
             test_name, round, drain_taken, fate, drain_early, drain_landed, drain_most);
    if (drain_taken == 0) fail("no round cancelled the fill of the drain, the case is not checked");
  endtask
