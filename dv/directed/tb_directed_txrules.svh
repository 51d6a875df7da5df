// =============================================================================
// tb_directed_txrules.svh : restart, request level and dropped store rules
// =============================================================================

  // ===========================================================================
  // REQ first offer
  // ===========================================================================

  typedef struct {
    msg_e       msg;
    line_addr_t addr;
    level_t     level;
    logic       tx;
    int         offered;
  } offer_t;

  typedef struct {
    int     from;
    level_t old_level;
    level_t new_level;
  } level_span_t;

  offer_t      offer_log   [$];
  level_span_t level_spans [$];
  bit          offer_open;
  fab_hdr_t    offer_hdr;

  always @(posedge clk) begin
    if (!rst_n) begin
      offer_open = 1'b0;
    end else if (req_valid) begin
      if (!offer_open) begin
        offer_open = 1'b1;
        offer_hdr  = req_flit.hdr;
        if (req_flit.hdr.beat == 1'b0) begin
          offer_log.push_back('{msg: req_flit.hdr.msg, addr: req_flit.hdr.addr,
                                level: req_flit.hdr.level, tx: req_flit.hdr.tx, offered: cycle});
        end
      end else if (req_flit.hdr != offer_hdr) begin
        fail($sformatf("REQ %s header changed before its transfer", offer_hdr.msg.name()));
      end
      if (req_ready) offer_open = 1'b0;
    end
  end

  function automatic bit find_offer(line_addr_t line, msg_e msg, int since, output offer_t found);
    foreach (offer_log[i]) begin
      if (offer_log[i].addr == line && offer_log[i].msg == msg && offer_log[i].offered >= since) begin
        found = offer_log[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Level timeline
  // ===========================================================================

  // From cycle "from" a request may carry either level. Spans are added in
  // the order of their first cycle.
  function automatic void allow_level(int from, level_t old_level, level_t new_level);
    level_spans.push_back('{from: from, old_level: old_level, new_level: new_level});
  endfunction

  // Inside a span with two levels the change happens once, so no request
  // may carry the old level after one has carried the new level.
  function automatic int check_levels(int since, string what);
    int checked = 0;
    bit moved [int];
    foreach (offer_log[i]) begin
      offer_t      o = offer_log[i];
      level_span_t span;
      int          index = -1;
      if (o.offered < since || !(o.msg inside {MsgGetS, MsgGetX, MsgUpgrade})) continue;
      foreach (level_spans[s]) begin
        if (level_spans[s].from <= o.offered) index = s;
      end
      if (index < 0) begin
        fail($sformatf("%s: no expected level for %s offered in cycle %0d", what, o.msg.name(), o.offered));
        continue;
      end
      span = level_spans[index];
      checked++;
      if (o.level != span.old_level && o.level != span.new_level) begin
        fail($sformatf("%s: %s line 0x%0h first offered in cycle %0d carries level %s (valid %0b), expected %s",
                       what, o.msg.name(), o.addr, o.offered, level_text(o.level), o.level.valid,
                       span.old_level == span.new_level ? level_text(span.new_level)
                                                 : {level_text(span.old_level), " or ", level_text(span.new_level)}));
      end else if (span.old_level != span.new_level) begin
        if (o.level == span.new_level) begin
          moved[index] = 1'b1;
        end else if (moved.exists(index)) begin
          fail($sformatf("%s: %s line 0x%0h first offered in cycle %0d carries level %s after a request with level %s",
                         what, o.msg.name(), o.addr, o.offered, level_text(o.level), level_text(span.new_level)));
        end
      end
    end
    level_spans.delete();
    return checked;
  endfunction

  // ===========================================================================
  // Shared steps
  // ===========================================================================

  localparam level_t NoLevel = '0;

  // Cycles from the acceptance of a plain load miss to the first offer of
  // its GetS, with REQ idle
  task automatic miss_offer_delay(line_addr_t line, output int delay);
    offer_t     o;
    int         id;
    word_t      data;
    ld_status_e status;
    issue_load(0, word_at(line, 0), 1'b0, id);
    wait_load(0, id, data, status);
    if (!find_offer(line, MsgGetS, ld_accept_cycle[0], o)) begin
      fail("calibration miss sent no GetS");
      delay = 4;
    end else begin
      delay = o.offered - ld_accept_cycle[0];
    end
    note($sformatf("plain load miss offered on REQ %0d cycles after its acceptance", delay));
  endtask

  // The load is accepted "gap" cycles after the command when both ports
  // are ready
  task automatic command_and_load(cmd_op_e op, sw_code_t code, int gap, line_addr_t line,
                                  output cmd_rsp_t rsp, output int id);
    fork
      begin
        if (gap < 0) tick(-gap);
        command(op, rsp, code);
      end
      begin
        if (gap > 0) tick(gap);
        issue_load(0, word_at(line, 0), 1'b0, id);
      end
    join
  endtask

  // Case 1 against a transactional FwdGetX of a higher core ID gives L_init
  task automatic take_init_level(line_addr_t line, output int accepted, output int answered);
    message_t answer;
    int       number;
    number = send_snp(MsgFwdGetX, line, HigherId, NoLevel, 1'b1);
    wait_snp_accepted(number, accepted);
    expect_rsp(line, answer);
    home_after_snoop(answer, MsgFwdGetX);
    answered = answer.cycle;
    if (answer.msg != MsgNack || answer.level != lvl(32)) begin
      fail($sformatf("case 1 answer %s, expected Nack at level 32", msg_text(answer)));
    end
  endtask

  task automatic expect_plain_load(int id, line_addr_t line, string what);
    word_t      data;
    ld_status_e status;
    wait_load(0, id, data, status);
    if (status != LdOk || data != word_of(memory_of(line), 0)) begin
      fail($sformatf("%s: plain load answered %s 0x%0h", what, status.name(), data));
    end
  endtask

  task automatic poll_stop();
    abort_poll_stop = 1'b1;
    while (!abort_poll_done) tick();
  endtask

  // ===========================================================================
  // Level of a request offered after the commit point
  // ===========================================================================

  task automatic txr_level_after_commit();
    line_addr_t held = line_at(7000, 1);
    int         delay;
    int         hits = 0;

    fetch_line(held, "read-set line");
    miss_offer_delay(line_at(7001, 2), delay);

    for (int target = -4; target <= 4; target++) begin
      line_addr_t fresh = line_at(7010 + target, (target + 8) % 16);
      string      what  = "GetS around a commit point";
      int         start = cycle;
      int         accepted;
      int         answered;
      int         point;
      int         id;
      cmd_rsp_t   rsp;
      offer_t     o;

      command_expect(CmdBegin, CmdOk, 1, "begin");
      load_expect(word_at(held, 0), 1'b1, word_of(memory_of(held), 0), "read set");
      take_init_level(held, accepted, answered);

      command_and_load(CmdCommit, '0, target - delay, fresh, rsp, id);
      if (rsp.status != CmdOk || rsp.depth != 0) fail($sformatf("%s: COMMIT answered %s", what, rsp.status.name()));
      point = cmd_rsp_last - 2;
      expect_plain_load(id, fresh, what);

      allow_level(start, NoLevel, NoLevel);
      allow_level(accepted, NoLevel, lvl(32));
      allow_level(answered + 1, lvl(32), lvl(32));
      allow_level(point, lvl(32), NoLevel);
      allow_level(point + 1, NoLevel, NoLevel);
      if (find_offer(fresh, MsgGetS, start, o)) begin
        what = $sformatf("GetS offered %0d cycles after the commit point", o.offered - point);
        note($sformatf("%s: COMMIT accepted in cycle %0d, commit point %0d, GetS offered in cycle %0d with level %s",
                       what, cmd_accept_cycle, point, o.offered, level_text(o.level)));
        if (o.offered == point + 1) hits++;
      end else begin
        fail($sformatf("%s: no GetS for the plain load", what));
      end
      void'(check_levels(start, what));
    end
    if (hits == 0) fail("no GetS was first offered in the cycle after a commit point");
    check_quiet("level after commit");
  endtask

  // ===========================================================================
  // Level of a request offered after an abort point
  // ===========================================================================

  // The abort point is bounded by the ABORTS counter, read every two
  // cycles. The reads start on both cycle phases, so the bound is tight for
  // half of the targets.
  task automatic txr_level_after_abort(abort_cause_e cause);
    line_addr_t  held   = line_at(7100, 1);
    logic [11:0] offset = aborts_offset(cause);
    int          delay;
    int          hits = 0;
    int          iteration = 0;

    fetch_line(held, "read-set line");
    miss_offer_delay(line_at(7101, 2), delay);

    for (int phase = 0; phase < 2; phase++) begin
      for (int target = -2; target <= 8; target++) begin
        line_addr_t  fresh = line_at(7110 + iteration, iteration % 16);
        string       name  = cause == CauseNesting ? "the sixteenth BEGIN" : "ABORT";
        string       what  = $sformatf("GetS around %s", name);
        int          start = cycle;
        int          accepted;
        int          answered;
        int          aborted;
        int          cleared;
        int          id;
        cmd_rsp_t    rsp;
        offer_t      o;
        logic [31:0] count_before;

        iteration++;
        command_expect(CmdBegin, CmdOk, 1, "begin");
        if (cause == CauseNesting) begin
          for (int d = 2; d <= 15; d++) command_expect(CmdBegin, CmdOk, d, "inner begin");
        end
        load_expect(word_at(held, 0), 1'b1, word_of(memory_of(held), 0), "read set");
        take_init_level(held, accepted, answered);

        apb_read(offset, count_before);
        abort_poll_stop = 1'b0;
        fork
          poll_counter(offset, count_before);
        join_none
        tick(4 + phase);

        command_and_load(cause == CauseNesting ? CmdBegin : CmdAbort, cause == CauseNesting ? 8'h00 : 8'h03,
                         target - delay, fresh, rsp, id);
        aborted = cmd_accept_cycle;
        if (rsp.status != CmdAborted || rsp.depth != 0) fail($sformatf("%s: command answered %s", what, rsp.status.name()));
        expect_plain_load(id, fresh, what);
        expect_restart(cause, what);
        begin
          int waited = 0;
          while (counted_high < 0 && waited++ < 100) tick();
        end
        poll_stop();
        if (counted_high < 0) begin
          fail($sformatf("%s: ABORTS_%0d never counted the abort", what, int'(cause)));
          cleared = aborted + int'(EventLimit) + 1;
        end else begin
          cleared = counted_high + 1;
        end

        allow_level(start, NoLevel, NoLevel);
        allow_level(accepted, NoLevel, lvl(32));
        allow_level(answered + 1, lvl(32), lvl(32));
        allow_level(aborted, lvl(32), NoLevel);
        allow_level(cleared, NoLevel, NoLevel);
        if (find_offer(fresh, MsgGetS, start, o)) begin
          what = $sformatf("GetS offered %0d cycles after %s, reads on phase %0d", o.offered - aborted, name, phase);
          note($sformatf("%s: command accepted in cycle %0d, abort point in cycles %0d to %0d, GetS offered in cycle %0d with level %s",
                         what, aborted, counted_low, counted_high, o.offered, level_text(o.level)));
          if (o.offered == cleared) hits++;
        end else begin
          fail($sformatf("%s: no GetS for the plain load", what));
        end
        void'(check_levels(start, what));
      end
    end
    if (hits == 0) fail("no GetS was first offered in the first cycle known to follow the abort point");
    check_quiet("level after abort");
  endtask

  // ===========================================================================
  // Level of a request offered just after a level change
  // ===========================================================================

  task automatic txr_level_on_change();
    line_addr_t held   = line_at(7200, 1);
    int         delay;
    int         iteration = 0;

    fetch_line(held, "read-set line");
    miss_offer_delay(line_at(7201, 2), delay);

    // Snoop decision of case 1, which gives L_init
    for (int target = -2; target <= 9; target++) begin
      line_addr_t fresh = line_at(7210 + iteration, iteration % 16);
      string      what  = "GetS around a case 1 FwdGetX";
      int         gap   = target - delay;
      int         start = cycle;
      int         accepted;
      int         answered;
      int         id;
      offer_t     o;

      iteration++;
      command_expect(CmdBegin, CmdOk, 1, "begin");
      load_expect(word_at(held, 0), 1'b1, word_of(memory_of(held), 0), "read set");
      fork
        begin
          if (gap < 0) tick(-gap);
          take_init_level(held, accepted, answered);
        end
        begin
          if (gap > 0) tick(gap);
          issue_load(0, word_at(fresh, 0), 1'b0, id);
        end
      join
      expect_plain_load(id, fresh, what);
      command_expect(CmdCommit, CmdOk, 0, "commit");

      allow_level(start, NoLevel, NoLevel);
      allow_level(accepted, NoLevel, lvl(32));
      allow_level(answered + 1, lvl(32), lvl(32));
      allow_level(cmd_rsp_last - 2, lvl(32), NoLevel);
      allow_level(cmd_rsp_last - 1, NoLevel, NoLevel);
      if (find_offer(fresh, MsgGetS, start, o)) begin
        what = $sformatf("GetS offered %0d cycles after a case 1 FwdGetX", o.offered - accepted);
        note($sformatf("%s: FwdGetX accepted in cycle %0d, Nack sent in cycle %0d, GetS offered in cycle %0d with level %s",
                       what, accepted, answered, o.offered, level_text(o.level)));
      end else begin
        fail($sformatf("%s: no GetS for the plain load", what));
      end
      void'(check_levels(start, what));
    end

    // Received Nack without a level, which gives L_init - 1
    apb_write(12'h008, 32'd40);
    apb_write(12'h00C, 32'd40);
    for (int target = -2; target <= 11; target++) begin
      line_addr_t nacked = line_at(7240 + iteration, iteration % 16);
      line_addr_t fresh  = line_at(7270 + iteration, (iteration + 5) % 16);
      string      what   = "GetS around a relayed Nack";
      int         gap    = target - delay;
      int         start  = cycle;
      int         nack_cycle;
      int         id;
      int         id_nacked;
      offer_t     o;
      message_t   m;
      word_t      data;
      ld_status_e status;

      iteration++;
      scripted[nacked] = 1'b1;
      command_expect(CmdBegin, CmdOk, 1, "begin");
      issue_load(1, word_at(nacked, 0), 1'b1, id_nacked);
      expect_req(nacked, m);
      dat_nack_cycle = -1;
      fork
        begin
          if (gap < 0) tick(-gap);
          send_nack(nacked, NackerId, lvl(40));
          while (dat_nack_cycle < 0) tick();
          nack_cycle = dat_nack_cycle;
        end
        begin
          if (gap > 0) tick(gap);
          issue_load(0, word_at(fresh, 0), 1'b0, id);
        end
      join
      expect_plain_load(id, fresh, what);
      expect_req(nacked, m);
      if (m.msg != MsgGetS || !m.tx) fail($sformatf("%s: retry %s", what, msg_text(m)));
      send_data(nacked, MesiE, memory_of(nacked));
      wait_load(1, id_nacked, data, status);
      if (status != LdOk) fail($sformatf("%s: retried transactional load answered LdAborted", what));
      wait_compack(nacked);
      command_expect(CmdCommit, CmdOk, 0, "commit");

      allow_level(start, NoLevel, NoLevel);
      allow_level(nack_cycle + 2, NoLevel, lvl(31));
      allow_level(nack_cycle + 9, lvl(31), lvl(31));
      allow_level(cmd_rsp_last - 2, lvl(31), NoLevel);
      allow_level(cmd_rsp_last - 1, NoLevel, NoLevel);
      if (find_offer(fresh, MsgGetS, start, o)) begin
        what = $sformatf("GetS offered %0d cycles after a relayed Nack", o.offered - nack_cycle);
        note($sformatf("%s: Nack accepted in cycle %0d, GetS offered in cycle %0d with level %s", what,
                       nack_cycle, o.offered, level_text(o.level)));
      end else begin
        fail($sformatf("%s: no GetS for the plain load", what));
      end
      void'(check_levels(start, what));
    end
    check_quiet("level on change");
  endtask

  // ===========================================================================
  // Restart after a late answer to a request of the aborted transaction
  // ===========================================================================

  // The request is held at the home for "hold" cycles after the abort and
  // then answered with Data or a Nack. The restart must follow the last DAT
  // flit of that answer.
  task automatic txr_restart_late(string request, bit nack);
    line_addr_t  target = line_at(7300, 6);
    line_addr_t  other  = line_at(7301, 7);
    core_id_t    writer = 6'd3;
    int          hold   = (request == "getx") ? 400 : 300;
    string       what   = $sformatf("%s answered by %s", request, nack ? "Nack" : "Data");
    message_t    m;
    message_t    answer;
    line_addr_t  snooped;
    int          number;
    int          accepted;
    int          id;
    int          last_dat;
    int          restart_cycle;
    int          start;
    msg_e        expected;
    word_t       data;
    ld_status_e  status;
    logic [31:0] count_before;

    gets_state[target] = MesiS;
    gets_state[other]  = MesiS;
    if (request == "upgrade") fetch_line(target, "shared copy");
    fetch_line(other, "shared read-set line");
    scripted[target] = 1'b1;
    drain_wait();

    command_expect(CmdBegin, CmdOk, 1, "begin");
    case (request)
      "upgrade": begin
        load_expect(word_at(target, 0), 1'b1, word_of(memory_of(target), 0), "read of the shared line");
        store(word_at(target, 1), 64'h7E57_0000_0000_0003, 1'b1);
        expected = MsgUpgrade;
        snooped  = target;
      end
      "getx": begin
        load_expect(word_at(other, 0), 1'b1, word_of(memory_of(other), 0), "read set");
        store(word_at(target, 1), 64'h7E57_0000_0000_0003, 1'b1);
        expected = MsgGetX;
        snooped  = other;
      end
      default: begin
        load_expect(word_at(other, 0), 1'b1, word_of(memory_of(other), 0), "read set");
        issue_load(0, word_at(target, 1), 1'b1, id);
        expected = MsgGetS;
        snooped  = other;
      end
    endcase
    expect_req(target, m);
    if (m.msg != expected || !m.tx) fail($sformatf("%s: request %s, expected transactional %s", what, msg_text(m), expected.name()));

    // Plain Inv of a read-set line from a writer the home served first
    apb_read(aborts_offset(CauseConflictNtx), count_before);
    abort_poll_stop = 1'b0;
    fork
      poll_counter(aborts_offset(CauseConflictNtx), count_before);
    join_none
    tick(4);
    number = send_snp(MsgInv, snooped, writer, NoLevel, 1'b0);
    wait_snp_accepted(number, accepted);
    expect_answer(snooped, MsgAck, answer, what);
    home_after_snoop(answer, MsgInv);

    tick(hold);
    if (nack) begin
      send_nack(target, NackerId, lvl(40));
    end else begin
      memory[target] = pattern(target, 4);
      send_data(target, request == "load" ? MesiE : MesiM, memory_of(target));
    end
    wait_dat_idle();
    last_dat = dat_last_cycle;
    if (!nack) wait_compack(target);

    begin
      int waited = 0;
      while (restart_cycle_q.size() == 0) begin
        tick();
        if (++waited > ReqTimeout) hang($sformatf("%s: no restart", what));
      end
    end
    restart_cycle = restart_cycle_q[0];
    expect_restart(CauseConflictNtx, what);
    begin
      int waited = 0;
      while (counted_high < 0 && waited++ < 100) tick();
    end
    poll_stop();

    $display("%s: %s sent in cycle %0d, Inv accepted in cycle %0d, abort point in cycles %0d to %0d, last DAT flit in cycle %0d, restart raised in cycle %0d",
             what, expected.name(), m.cycle, accepted, counted_low, counted_high, last_dat, restart_cycle);
    if (restart_cycle <= last_dat) begin
      fail($sformatf("%s: restart raised in cycle %0d, before the last DAT flit in cycle %0d answering the %s",
                     what, restart_cycle, last_dat, expected.name()));
    end
    if (counted_high < 0) begin
      fail($sformatf("%s: ABORTS_2 never counted the abort", what));
    end else begin
      start = counted_high > last_dat ? counted_high : last_dat;
      if (restart_cycle - start > int'(AbortLimit)) begin
        fail($sformatf("%s: restart raised %0d cycles after the later of the abort point and the last DAT flit (limit %0d)",
                       what, restart_cycle - start, AbortLimit));
      end
    end
    if (request == "load") begin
      wait_load(0, id, data, status);
      if (status != LdAborted) fail($sformatf("%s: transactional load of the aborted transaction answered LdOk", what));
    end
    expect_no_restart(what);
    check_quiet(what);
  endtask

  // ===========================================================================
  // Transactional stores in the restart window of a command abort
  // ===========================================================================

  localparam logic [11:0] DroppedStores = 12'h144;

  task automatic txr_dropped_window(abort_cause_e cause);
    line_addr_t  line    = line_at(7400, 3);
    bit          seen    [4];
    logic [31:0] count_before;
    logic [31:0] count_after;
    cmd_op_e     op      = cause == CauseNesting ? CmdBegin : CmdAbort;
    sw_code_t    code    = cause == CauseNesting ? 8'h00 : 8'h03;

    fetch_line(line, "stored line");
    // The store is pushed "push" cycles after the command, and the gap is
    // taken from the accept cycles
    for (int push = 0; push <= 6; push++) begin
      string    what;
      cmd_rsp_t rsp;
      int       command_cycle;
      int       store_cycle;
      int       restart_cycle;
      int       gap;

      command_expect(CmdBegin, CmdOk, 1, "begin");
      if (cause == CauseNesting) begin
        for (int d = 2; d <= 15; d++) command_expect(CmdBegin, CmdOk, d, "inner begin");
      end
      apb_read(DroppedStores, count_before);
      fork
        command(op, rsp, code);
        begin
          tick(push);
          store(word_at(line, push), 64'hD0D0_0000_0000_0000 + push, 1'b1);
          store_cycle = st_accept_cycle;
        end
      join
      command_cycle = cmd_accept_cycle;
      gap  = store_cycle - command_cycle;
      what = $sformatf("store accepted %0d cycles after %s", gap, op == CmdBegin ? "the sixteenth BEGIN" : "ABORT");
      if (rsp.status != CmdAborted || rsp.depth != 0) fail($sformatf("%s: %s answered %s", what, op.name(), rsp.status.name()));
      while (restart_cycle_q.size() == 0) tick();
      restart_cycle = restart_cycle_q[0];
      expect_restart(cause, what);
      tick(20);
      apb_read(DroppedStores, count_after);

      $display("%s: command accepted in cycle %0d, store in cycle %0d, restart raised in cycle %0d, DROPPED_STORES %0d to %0d",
               what, command_cycle, store_cycle, restart_cycle, count_before, count_after);
      if (gap < 0) continue;
      if (gap <= 3) seen[gap] = 1'b1;
      if (count_after - count_before != 32'd1) begin
        fail($sformatf("%s: DROPPED_STORES grew by %0d, expected 1", what, count_after - count_before));
      end
    end
    foreach (seen[k]) begin
      if (!seen[k]) fail($sformatf("no store was accepted %0d cycles after the command", k));
    end

    // Inside a new transaction the store is kept and not counted
    apb_read(DroppedStores, count_before);
    command_expect(CmdBegin, CmdOk, 1, "begin after the restart");
    store(word_at(line, 6), 64'hD0D0_0000_0000_0006, 1'b1);
    command_expect(CmdCommit, CmdOk, 0, "commit");
    tick(20);
    apb_read(DroppedStores, count_after);
    if (count_after != count_before) fail($sformatf("store of a new transaction counted: DROPPED_STORES %0d to %0d", count_before, count_after));
    load_expect(word_at(line, 6), 1'b0, 64'hD0D0_0000_0000_0006, "committed store");
    check_quiet("dropped stores");
  endtask
