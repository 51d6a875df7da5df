// =============================================================================
// tb_directed_l2.svh : L2 writeback and MSHR epoch scenarios
// =============================================================================

  // ===========================================================================
  // Shared steps
  // ===========================================================================

  localparam int unsigned WbSet      = 7;
  localparam int unsigned WbOldTag   = 400;
  localparam int unsigned WbNewTag   = 440;
  localparam int unsigned WbNewLines = 10;
  localparam int unsigned WbAnswer   = 300;

  line_addr_t wb_old_lines [16];
  line_addr_t wb_new_lines [WbNewLines];
  int         wb_new_ids   [WbNewLines];
  message_t   wb_puts      [$];

  function automatic word_t wb_value(int k);
    return 64'hD0D0_0000_0000_0000 | word_t'(k);
  endfunction

  function automatic line_data_t wb_line_data(int k, bit dirty);
    line_data_t data = pattern(wb_old_lines[k], 0);
    return dirty ? with_word(data, 1, wb_value(k)) : data;
  endfunction

  function automatic int wb_old_index(line_addr_t line);
    foreach (wb_old_lines[k]) begin
      if (wb_old_lines[k] == line) return k;
    end
    return -1;
  endfunction

  // The store buffer is read through the hierarchy, so a store still waiting
  // to drain is not mistaken for a quiet fabric
  task automatic wait_fabric_idle(int quiet = 50);
    int still   = 0;
    int waited  = 0;
`ifdef BFT_TB_NETLIST
    hang("the store buffer pointers are not kept in a netlist");
`endif
    while (still < quiet) begin
      tick();
      still = (req_outstanding == 0 && auto_req_q.size() == 0 && dat_q.size() == 0
               && st_q.size() == 0
`ifndef BFT_TB_NETLIST
               && u_dut.u_store_buffer.sb_l1_head_o == u_dut.u_store_buffer.sb_l1_tail_o
`endif
               ) ? still + 1 : 0;
      if (++waited > 4 * ReqTimeout) hang("fabric never idle");
    end
  endtask

  // Sixteen owned lines fill one L2 set, and their Puts are held by the test
  task automatic own_old_lines(bit dirty);
    for (int k = 0; k < 16; k++) begin
      wb_old_lines[k] = line_at(WbOldTag + k, WbSet);
      if (dirty) begin
        store(word_at(wb_old_lines[k], 1), wb_value(k), 1'b0);
      end else begin
        fetch_line(wb_old_lines[k], "owned line");
      end
    end
    wait_fabric_idle();
    foreach (wb_old_lines[k]) scripted[wb_old_lines[k]] = 1'b1;
  endtask

  // Ten misses of other lines of the set need victims: eight Puts fill the
  // writeback entries and the later fills wait for a PutAck
  task automatic start_new_misses(bit dirty);
    message_t m;

    for (int k = 0; k < int'(WbNewLines); k++) begin
      wb_new_lines[k] = line_at(WbNewTag + k, WbSet);
      issue_load(k % 2, word_at(wb_new_lines[k], 0), 1'b0, wb_new_ids[k]);
    end
    tick(400);

    wb_puts.delete();
    while (script_req_q.size() > 0) begin
      m = script_req_q.pop_front();
      if (wb_old_index(m.addr) < 0 || m.msg != (dirty ? MsgPutM : MsgPutE)) begin
        fail($sformatf("expected a Put of an owned line, REQ %s", msg_text(m)));
      end else if (dirty && m.data != wb_line_data(wb_old_index(m.addr), 1'b1)) begin
        fail($sformatf("PutM of line 0x%0h carries word 1 0x%0h", m.addr, word_of(m.data, 1)));
      end
      wb_puts.push_back(m);
    end
    if (wb_puts.size() != int'(WbEntries)) begin
      fail($sformatf("%0d Puts wait for PutAck, expected %0d", wb_puts.size(), WbEntries));
    end
  endtask

  function automatic bit put_sent(line_addr_t line);
    foreach (wb_puts[i]) begin
      if (wb_puts[i].addr == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A snoop must be answered while every PutAck is still held
  task automatic answer_without_putack(msg_e msg, int k, bit dirty, string what);
    message_t answer;
    int       number;
    int       accepted;
    mesi_e    state;

    number = send_snp(msg, wb_old_lines[k], HigherId, '0, 1'b0);
    wait_snp_accepted(number, accepted);
    expect_rsp(wb_old_lines[k], answer, WbAnswer);
    home_after_snoop(answer, msg);
    state = dirty ? MesiM : MesiE;
    if (msg == MsgInv) begin
      if (answer.msg != MsgAck) fail($sformatf("%s: Inv answered %s", what, answer.msg.name()));
    end else if (answer.msg != MsgAckData) begin
      fail($sformatf("%s: %s answered %s", what, msg.name(), answer.msg.name()));
    end else begin
      if (answer.data != wb_line_data(k, dirty)) begin
        fail($sformatf("%s: AckData of line 0x%0h carries wrong data", what, wb_old_lines[k]));
      end
      if (answer.state != state) begin
        fail($sformatf("%s: AckData state %0d, expected %0d", what, answer.state, state));
      end
    end
  endtask

  // PutAcks in order, the home keeping the data of a Put from the owner only
  task automatic release_writebacks(bit dirty);
    foreach (wb_puts[i]) begin
      line_addr_t line = wb_puts[i].addr;
      if (dir_owner.exists(line) && dir_owner[line]) begin
        if (wb_puts[i].msg == MsgPutM) memory[line] = wb_puts[i].data;
        dir_owner[line] = 1'b0;
      end
      send_putack(line);
    end
    wb_puts.delete();
    foreach (wb_old_lines[k]) scripted[wb_old_lines[k]] = 1'b0;
  endtask

  task automatic wait_new_lines();
    word_t      data;
    ld_status_e status;
    for (int k = 0; k < int'(WbNewLines); k++) begin
      wait_load(k % 2, wb_new_ids[k], data, status);
      if (status != LdOk || data != word_of(memory_of(wb_new_lines[k]), 0)) begin
        fail($sformatf("load of line 0x%0h answered %s 0x%0h", wb_new_lines[k], status.name(), data));
      end
    end
  endtask

  // ===========================================================================
  // Snoops of lines on their way out, answered before the PutAck
  // ===========================================================================

  task automatic l2_snoop_meets_writeback(bit dirty);
    int in_l2 [$];
    int in_wb [$];

    own_old_lines(dirty);
    start_new_misses(dirty);
    foreach (wb_old_lines[k]) begin
      if (put_sent(wb_old_lines[k])) in_wb.push_back(k);
      else in_l2.push_back(k);
    end

    // Owned lines not yet put, one of which may be the next victim
    foreach (in_l2[i]) begin
      answer_without_putack(MsgFwdGetX, in_l2[i], dirty, "line not yet put");
    end

    // Lines whose Put waits for its PutAck
    if (in_wb.size() >= 3) begin
      answer_without_putack(MsgFwdGetS, in_wb[0], dirty, "FwdGetS meets a Put");
      answer_without_putack(MsgInv, in_wb[1], dirty, "Inv meets a Put");
      answer_without_putack(MsgFwdGetX, in_wb[2], dirty, "FwdGetX meets a Put");
    end

    release_writebacks(dirty);
    wait_new_lines();
    serve_scripted(100);
    check_quiet("snoop meets writeback");
  endtask

  // ===========================================================================
  // Request of an ended transaction still open 256 epochs later
  // ===========================================================================

  // The home holds the ownership request of a transactional store while the
  // transaction aborts, and the restart must wait for its Data. 255 more
  // transactions then begin and abort, so the epoch has its old value again,
  // and the commit of the next transaction must not wait. An older
  // non-transactional store whose miss is held keeps the transactional store
  // from draining, so no L1 miss of it holds the restart.
  task automatic l2_stale_request_epoch_wrap();
    line_addr_t held = line_at(501, 2);
    line_addr_t line = line_at(500, 1);
    message_t   request;
    message_t   held_request;
    int         abort_cycle;

    scripted[held] = 1'b1;
    scripted[line] = 1'b1;
    command_expect(CmdBegin, CmdOk, 1, "begin");
    store(word_at(held, 0), 64'h1111, 1'b0);
    expect_req(held, held_request);
    store(word_at(line, 0), 64'h5A5A, 1'b1);
    expect_req(line, request);
    if (!(request.msg inside {MsgGetX, MsgUpgrade}) || !request.tx) begin
      fail($sformatf("transactional store sent %s", msg_text(request)));
    end

    command_expect(CmdAbort, CmdAborted, 0, "abort 0", 8'h5A);
    abort_cycle = cycle;
    expect_no_restart("abort 0 with the ownership request held", 400);
    send_data(line, MesiM, memory_of(line));
    dir_owner[line] = 1'b1;
    restart_within(abort_cycle, "abort 0");
    expect_restart(CauseExplicit, "abort 0");
    wait_compack(line);

    for (int k = 1; k < (1 << EpochWidth); k++) begin
      command_expect(CmdBegin, CmdOk, 1, $sformatf("begin %0d", k));
      command_expect(CmdAbort, CmdAborted, 0, $sformatf("abort %0d", k), 8'h5A);
      expect_restart(CauseExplicit, $sformatf("abort %0d", k));
    end

    command_expect(CmdBegin, CmdOk, 1, "begin after the wrap");
    command_expect(CmdCommit, CmdOk, 0, "commit after the wrap");

    send_data(held, MesiM, memory_of(held));
    dir_owner[held] = 1'b1;
    wait_compack(held);
    scripted[held] = 1'b0;
    scripted[line] = 1'b0;
    serve_scripted(200);
    load_expect(word_at(held, 0), 1'b0, 64'h1111, "held store");
    check_quiet("stale request epoch wrap");
  endtask

  // ===========================================================================
  // Grant to the Upgrade of an aborted transaction
  // ===========================================================================

  // The line is in the read set and its transactional store waits for an
  // Upgrade. A plain Inv aborts the transaction and is answered Ack, so the
  // line is kept without permission. A second Inv round, for a writer that
  // other sharers Nack, finds the line kept. The home still lists the block
  // as a sharer and serves the Upgrade with a Grant, after which the block
  // owns the line holding its kept data.
  task automatic l2_grant_after_abort();
    line_addr_t line  = line_at(520, 5);
    line_data_t kept  = pattern(line, 0);
    word_t      value = 64'h7171_0000_0000_0007;
    message_t   m;
    message_t   answer;
    int         latency;

    gets_state[line] = MesiS;
    fetch_line(line, "shared copy");
    scripted[line] = 1'b1;

    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(line, 1), 1'b1, word_of(kept, 1), "read set");
    store(word_at(line, 0), 64'h5A5A, 1'b1);
    expect_req(line, m);
    if (m.msg != MsgUpgrade || !m.tx) fail($sformatf("transactional store sent %s", msg_text(m)));

    snoop_and_answer(MsgInv, line, HigherId, '0, 1'b0, answer, latency);
    if (answer.msg != MsgAck) fail($sformatf("conflicting Inv answered %s", answer.msg.name()));
    tick(20);
    snoop_and_answer(MsgInv, line, LowerId, '0, 1'b0, answer, latency);
    if (answer.msg != MsgAck) fail($sformatf("second Inv answered %s", answer.msg.name()));
    tick(20);

    // The restart may wait for the Grant, which is a fill of the ended epoch
    send_grant(line);
    wait_compack(line);
    expect_restart(CauseConflictNtx, "plain Inv");
    dir_owner[line] = 1'b1;
    scripted[line]  = 1'b0;

    // Owner: a plain load and store need no request
    load_expect(word_at(line, 1), 1'b0, word_of(kept, 1), "kept data after Grant");
    store(word_at(line, 0), value, 1'b0);
    drain_wait();
    if (script_req_q.size() != 0) fail($sformatf("owner sent %s", msg_text(script_req_q[0])));

    snoop_and_answer(MsgFwdGetS, line, LowerId, '0, 1'b0, answer, latency);
    if (answer.msg != MsgAckData || answer.data != with_word(kept, 0, value)) begin
      fail($sformatf("FwdGetS to the owner: %s word 0 0x%0h word 1 0x%0h", answer.msg.name(),
                     word_of(answer.data, 0), word_of(answer.data, 1)));
    end
    check_quiet("Grant after abort");
  endtask
