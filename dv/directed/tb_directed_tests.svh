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
  // Dispatch
  // ===========================================================================

  task automatic run_test(string name);
    case (name)
      "dr1_committed_increment": dr1_committed_increment();
      default: fail($sformatf("unknown test %s", name));
    endcase
  endtask
