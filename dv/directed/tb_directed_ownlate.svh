// =============================================================================
// tb_directed_ownlate.svh : restart behind a late ownership request
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned OwnLateOffsets = 24;
  localparam int unsigned OwnLateHold    = 300;
  localparam int unsigned OwnLateWait    = 600;
  localparam int unsigned OwnLateTag     = 7400;

  // ===========================================================================
  // Ownership request still inside the block at the abort
  // ===========================================================================

  // A transactional store to a line not held asks for ownership while an Inv
  // stream keeps the L2 busy. An Inv of a read-set line from a plain writer
  // then aborts the transaction, "offset" cycles after the store. The home
  // holds the GetX or Upgrade of the stored line and answers it later. The
  // abort point comes before the Inv answer, so the last DAT flit is the later
  // of the two events of the restart budget.
  task automatic ownlate_round(int offset, inout int late);
    int         set     = 3;
    line_addr_t target  = line_in(OwnLateTag + 2 * offset, set, offset);
    line_addr_t read    = line_in(OwnLateTag + 2 * offset + 1, set + 1, offset);
    core_id_t   writer  = 6'd3;
    string      what    = $sformatf("offset %0d", offset);
    message_t   request;
    message_t   answer;
    bit         asked;
    int         number;
    int         stored;
    int         accepted;
    int         waited;
    int         last_dat;
    int         restart_cycle;

    gets_state[read] = MesiS;
    fetch_line(read, "shared read-set line");
    scripted[target] = 1'b1;
    drain_wait();

    command_expect(CmdBegin, CmdOk, 1, $sformatf("%s: begin", what));
    load_expect(word_at(read, 0), 1'b1, word_of(memory_of(read), 0), $sformatf("%s: read set", what));

    starve_begin(set);
    store(word_at(target, 1), {32'h0E1A_7E00, 32'(offset)}, 1'b1);
    stored = st_accept_cycle;
    tick(offset);
    number = send_snp(MsgInv, read, writer, '0, 1'b0);
    wait_snp_accepted(number, accepted);
    expect_rsp(read, answer);
    if (answer.msg != MsgAck) fail($sformatf("%s: Inv of the read-set line answered %s", what, msg_text(answer)));
    home_after_snoop(answer, MsgInv);

    // Request of the stored line, if the block did not drop it
    asked  = 1'b0;
    waited = 0;
    while (!asked && waited < int'(OwnLateWait)) begin
      foreach (script_req_q[i]) begin
        if (script_req_q[i].addr == target) begin
          request = script_req_q[i];
          script_req_q.delete(i);
          asked = 1'b1;
          break;
        end
      end
      if (!asked) begin
        tick();
        waited++;
      end
    end
    starve_end();

    if (!asked) begin
      note($sformatf("%s: store in cycle %0d, Inv accepted in cycle %0d, no request of the stored line",
                     what, stored, accepted));
      expect_restart(CauseConflictNtx, what);
      return;
    end
    if (!(request.msg inside {MsgGetX, MsgUpgrade}) || !request.tx) begin
      fail($sformatf("%s: request %s, expected a transactional GetX or Upgrade", what, msg_text(request)));
    end
    if (request.cycle > accepted) late++;

    tick(OwnLateHold);
    memory[target] = pattern(target, 5);
    send_data(target, MesiM, memory_of(target));
    wait_dat_idle();
    last_dat = dat_last_cycle;
    wait_compack(target);
    dir_owner[target] = 1'b1;

    waited = 0;
    while (restart_cycle_q.size() == 0) begin
      tick();
      if (++waited > int'(ReqTimeout)) begin
        hang($sformatf("%s: no restart", what));
        return;
      end
    end
    restart_cycle = restart_cycle_q[0];
    expect_restart(CauseConflictNtx, what);

    note($sformatf("%s: store in cycle %0d, Inv accepted in cycle %0d, %s in cycle %0d, last DAT flit in cycle %0d, restart in cycle %0d",
                   what, stored, accepted, request.msg.name(), request.cycle, last_dat, restart_cycle));
    if (restart_cycle <= last_dat) begin
      fail($sformatf("%s: restart in cycle %0d, before the last DAT flit in cycle %0d answering the %s sent in cycle %0d",
                     what, restart_cycle, last_dat, request.msg.name(), request.cycle));
    end else if (restart_cycle - last_dat > int'(AbortLimit)) begin
      fail($sformatf("%s: restart %0d cycles after the last DAT flit (limit %0d)",
                     what, restart_cycle - last_dat, AbortLimit));
    end
  endtask

  task automatic ownlate_sweep();
    int late = 0;

    stream_seed();
    for (int offset = 0; offset < int'(OwnLateOffsets); offset++) begin
      ownlate_round(offset, late);
      expect_no_restart($sformatf("offset %0d", offset), 20);
    end
    note($sformatf("%0d of %0d requests left REQ after the Inv was accepted", late, OwnLateOffsets));
    if (late == 0) fail("no request of the stored line left REQ after the abort");
    check_quiet("late ownership requests");
  endtask
