// =============================================================================
// tb_directed_snoop.svh : random SNP streams against the answer rules
// =============================================================================

  // ===========================================================================
  // Line model
  // ===========================================================================

  // Every conflict of a Nack burst loses to this core and leaves its level at
  // L_init or above, and an abort burst holds one conflict and no other
  // snoop that conflicts, so the expected answers do not depend on the order
  // in which the block applies the decisions.
  typedef enum int {
    BurstPlain,
    BurstNack,
    BurstAbort
  } burst_mode_e;

  typedef struct {
    line_addr_t line;
    mesi_e      held;
    bit         dirty;
    bit         read;
    bit         written;
    line_data_t value;
    msg_e       msg;
    core_id_t   requester;
    level_t     level;
    logic       tx;
    bit         conflict;
    bit         snooped;
    int         number;
  } snoop_line_t;

  localparam int unsigned SnoopLines = 16;

  // Own generator, so a seed gives the same stream under both simulators
  logic [63:0] snoop_state;

  function automatic int pick(int low, int high);
    snoop_state ^= snoop_state << 13;
    snoop_state ^= snoop_state >> 7;
    snoop_state ^= snoop_state << 17;
    return low + int'(snoop_state[62:32] % 64'(high - low + 1));
  endfunction

  int snoop_measured;
  int snoop_worst;
  int snoop_late;

  function automatic bit snoop_conflicts(snoop_line_t entry);
    if (entry.msg == MsgFwdGetS) return entry.written;
    return entry.read || entry.written;
  endfunction

  // Requester that loses to this core without changing its level
  function automatic void nack_requester(inout snoop_line_t entry, input level_t own);
    entry.tx = 1'b1;
    if (!own.valid || pick(0, 1) == 0) begin
      entry.level     = '0;
      entry.requester = core_id_t'(own.valid ? pick(0, 15) : pick(6, 15));
      if (entry.requester == OwnId) entry.requester = HigherId;
    end else begin
      entry.level     = lvl(pick(0, own.value - 1));
      entry.requester = core_id_t'(pick(0, 15));
    end
  endfunction

  // Requester that wins, with the cause it gives
  function automatic abort_cause_e win_requester(inout snoop_line_t entry, input level_t own);
    if (pick(0, 1) == 0) begin
      entry.tx        = 1'b0;
      entry.level     = '0;
      entry.requester = core_id_t'(pick(0, 15));
      if (entry.requester == OwnId) entry.requester = LowerId;
      return CauseConflictNtx;
    end
    entry.tx = 1'b1;
    if (!own.valid) begin
      if (pick(0, 1) == 0) begin
        entry.level     = lvl(pick(0, 63));
        entry.requester = core_id_t'(pick(0, 15));
        if (entry.requester == OwnId) entry.requester = HigherId;
      end else begin
        entry.level     = '0;
        entry.requester = core_id_t'(pick(0, OwnId - 1));
      end
    end else if (own.value < 63 && pick(0, 1) == 0) begin
      entry.level     = lvl(pick(own.value + 1, 63));
      entry.requester = core_id_t'(pick(0, 15));
      if (entry.requester == OwnId) entry.requester = HigherId;
    end else begin
      entry.level     = own;
      entry.requester = core_id_t'(pick(0, OwnId - 1));
    end
    return CauseConflictTx;
  endfunction

  function automatic void plain_requester(inout snoop_line_t entry);
    entry.tx        = pick(0, 1);
    entry.level     = entry.tx && pick(0, 1) ? lvl(pick(0, 63)) : '0;
    entry.requester = core_id_t'(pick(0, 15));
    if (entry.requester == OwnId) entry.requester = HigherId;
  endfunction

  // ===========================================================================
  // Answer check
  // ===========================================================================

  task automatic snoop_check(inout snoop_line_t entry, input bit nack, input level_t nack_level,
                             input string what);
    message_t answer;
    int       accepted;
    int       latency;

    wait_snp_accepted(entry.number, accepted);
    expect_rsp(entry.line, answer);
    latency = answer.cycle - accepted;
    home_after_snoop(answer, entry.msg);
    if (entry.conflict && entry.msg != MsgInv) begin
      snoop_measured++;
      if (latency > snoop_worst) snoop_worst = latency;
      if (latency > int'(SnoopLimit)) begin
        snoop_late++;
        note($sformatf("%s: conflicting %s of line 0x%0h held %s R %0b W %0b, SNP %0d, answered %s %0d cycles after its SNP acceptance",
                       what, entry.msg.name(), entry.line, entry.held.name(), entry.read, entry.written,
                       entry.number, answer.msg.name(), latency));
      end
    end
    if (answer.core_id != OwnId) fail($sformatf("%s: answer core ID %0d", what, answer.core_id));

    if (nack) begin
      if (answer.msg != MsgNack || answer.level != nack_level) begin
        fail($sformatf("%s: %s from core %0d level %s tx %0b to a line R %0b W %0b answered %s, expected Nack level %s",
                       what, entry.msg.name(), entry.requester, level_text(entry.level), entry.tx,
                       entry.read, entry.written, msg_text(answer), level_text(nack_level)));
      end
      return;
    end

    entry.snooped = 1'b1;
    if (entry.msg == MsgInv) begin
      if (answer.msg != MsgAck) fail($sformatf("%s: Inv of an S line answered %s", what, msg_text(answer)));
      entry.held = MesiI;
      return;
    end
    if (answer.msg != MsgAckData || answer.data != entry.value
        || answer.state != (entry.dirty ? MesiM : MesiE)) begin
      fail($sformatf("%s: %s of a line held %s dirty %0b R %0b W %0b answered %s, word 0 0x%0h word 1 0x%0h, expected 0x%0h 0x%0h",
                     what, entry.msg.name(), entry.held.name(), entry.dirty, entry.read, entry.written,
                     msg_text(answer), word_of(answer.data, 0), word_of(answer.data, 1),
                     word_of(entry.value, 0), word_of(entry.value, 1)));
    end
    entry.held  = entry.msg == MsgFwdGetS ? MesiS : MesiI;
    entry.dirty = 1'b0;
  endtask

  // ===========================================================================
  // Random rounds
  // ===========================================================================

  task automatic snoop_round(int round);
    snoop_line_t  lines [SnoopLines];
    line_addr_t   level_line = line_at(1000 + 32 * round + 16, 3);
    burst_mode_e  mode = burst_mode_e'(pick(0, 2));
    bit           active = mode != BurstPlain;
    level_t       own = '0;
    level_t       expected_level;
    abort_cause_e cause = CauseNone;
    int           aborter = -1;
    int           raises;
    int           order [$];
    bit           any_nack = 1'b0;
    message_t     answer;
    int           latency;
    logic [31:0]  value;
    string        what = $sformatf("round %0d %s", round, mode.name());

    // -------------------------------------------------------------------------
    // Lines in S, E and M, with R and W in a transaction
    // -------------------------------------------------------------------------

    for (int k = 0; k < int'(SnoopLines); k++) begin
      int kind = pick(0, 2);
      lines[k].line    = line_at(1000 + 32 * round + k, k);
      lines[k].held    = kind == 0 ? MesiS : (kind == 1 ? MesiE : MesiM);
      lines[k].dirty   = lines[k].held == MesiM;
      lines[k].value   = memory_of(lines[k].line);
      lines[k].read    = active && pick(0, 1);
      lines[k].written = active && lines[k].held != MesiS && pick(0, 1);
      lines[k].snooped = 1'b0;
      if (lines[k].held == MesiS) gets_state[lines[k].line] = MesiS;
      fetch_line(lines[k].line, "pool line");
      if (lines[k].held == MesiM) begin
        word_t stored = {16'h4D00, 16'(round), 16'(k), 16'h0001};
        store(word_at(lines[k].line, 0), stored, 1'b0);
        lines[k].value = with_word(lines[k].value, 0, stored);
      end
    end
    drain_wait();

    if (active) begin
      command_expect(CmdBegin, CmdOk, 1, "begin");
      fetch_line(level_line, "level line");
      load_expect(word_at(level_line, 1), 1'b1, word_of(memory_of(level_line), 1), "level line read");
      for (int k = 0; k < int'(SnoopLines); k++) begin
        if (lines[k].read) load_expect(word_at(lines[k].line, 0), 1'b1, word_of(lines[k].value, 0), "read set");
        if (lines[k].written) store(word_at(lines[k].line, 1), {16'h5700, 16'(round), 16'(k), 16'h0002}, 1'b1);
      end

      // Level before the burst, from case 1 and case 4 Nacks
      case (pick(0, 2))
        0: raises = -1;
        1: raises = 0;
        default: raises = pick(1, 3);
      endcase
      for (int step = 0; step <= raises; step++) begin
        int number;
        int accepted;
        number = send_snp(MsgFwdGetX, level_line, HigherId, own, 1'b1);
        wait_snp_accepted(number, accepted);
        expect_rsp(level_line, answer);
        latency = answer.cycle - accepted;
        snoop_measured++;
        if (latency > snoop_worst) snoop_worst = latency;
        if (latency > int'(SnoopLimit)) begin
          snoop_late++;
          note($sformatf("%s: level step answered %0d cycles after its SNP acceptance", what, latency));
        end
        own = own.valid ? lvl(own.value + 1) : lvl(32);
        if (answer.msg != MsgNack || answer.level != own) begin
          fail($sformatf("%s: level step answered %s, expected Nack level %s", what, msg_text(answer), level_text(own)));
        end
      end
      drain_wait(60);
    end

    // -------------------------------------------------------------------------
    // Burst
    // -------------------------------------------------------------------------

    for (int k = 0; k < int'(SnoopLines); k++) begin
      if (lines[k].held == MesiS) lines[k].msg = MsgInv;
      else lines[k].msg = pick(0, 1) ? MsgFwdGetS : MsgFwdGetX;
      lines[k].conflict = active && snoop_conflicts(lines[k]);
    end
    if (mode == BurstAbort) begin
      int candidates [$];
      for (int k = 0; k < int'(SnoopLines); k++) if (lines[k].conflict) candidates.push_back(k);
      if (candidates.size() == 0) begin
        for (int k = 0; k < int'(SnoopLines); k++) if (lines[k].read) candidates.push_back(k);
        if (candidates.size() == 0) begin
          load_expect(word_at(lines[0].line, 0), 1'b1, word_of(lines[0].value, 0), "read set");
          lines[0].read = 1'b1;
          candidates.push_back(0);
        end
        aborter = candidates[pick(0, candidates.size() - 1)];
        if (lines[aborter].msg == MsgFwdGetS) lines[aborter].msg = MsgFwdGetX;
        lines[aborter].conflict = 1'b1;
      end else begin
        aborter = candidates[pick(0, candidates.size() - 1)];
      end
      cause = win_requester(lines[aborter], own);
    end

    for (int k = 0; k < int'(SnoopLines); k++) begin
      if (k == aborter) continue;
      if (mode == BurstAbort && lines[k].conflict) continue;
      if (lines[k].conflict) nack_requester(lines[k], own);
      else plain_requester(lines[k]);
      order.push_back(k);
    end
    if (aborter >= 0) order.push_back(aborter);
    for (int i = order.size() - 1; i > 0; i--) begin
      int j    = pick(0, i);
      int swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end

    foreach (order[i]) begin
      snoop_line_t entry = lines[order[i]];
      lines[order[i]].number = send_snp(entry.msg, entry.line, entry.requester, entry.level, entry.tx);
    end

    expected_level = own.valid ? own : lvl(32);
    foreach (order[i]) begin
      int k    = order[i];
      bit nack = mode == BurstNack && lines[k].conflict;
      snoop_check(lines[k], nack, expected_level, what);
      any_nack |= nack;
    end

    // -------------------------------------------------------------------------
    // End of the transaction
    // -------------------------------------------------------------------------

    if (mode == BurstAbort) begin
      expect_restart(cause, what);
    end else if (active) begin
      if (any_nack) own = expected_level;
      apb_read(12'h010, value);
      if (value[5] != own.valid || value[11:6] != (own.valid ? own.value : 0)) begin
        fail($sformatf("%s: STATUS 0x%0h, expected level %s", what, value, level_text(own)));
      end
      command_expect(CmdCommit, CmdOk, 0, "commit");
      for (int k = 0; k < int'(SnoopLines); k++) begin
        if (lines[k].written && !lines[k].snooped) begin
          lines[k].value = with_word(lines[k].value, 1, {16'h5700, 16'(round), 16'(k), 16'h0002});
          lines[k].dirty = 1'b1;
        end
      end
    end
    note($sformatf("%s: mode %s, level %s, %0d snoops, cause %s", what, mode.name(), level_text(own),
                   order.size(), cause.name()));

    // Every line holds its committed value
    for (int k = 0; k < int'(SnoopLines); k++) begin
      load_expect(word_at(lines[k].line, 0), 1'b0, word_of(lines[k].value, 0), $sformatf("%s line %0d word 0", what, k));
      load_expect(word_at(lines[k].line, 1), 1'b0, word_of(lines[k].value, 1), $sformatf("%s line %0d word 1", what, k));
    end
    check_quiet(what);
  endtask

  task automatic snoop_random();
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 12;
    rsp_stall_percent = 0;
    snoop_state       = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    snoop_measured    = 0;
    snoop_worst       = 0;
    snoop_late        = 0;
    for (int round = 0; round < rounds; round++) snoop_round(round);
    $display("snoop_random seed %0d: %0d conflicting forwards measured, worst %0d cycles, %0d past the limit of %0d",
             seed, snoop_measured, snoop_worst, snoop_late, SnoopLimit);
    if (snoop_late > 0) begin
      fail($sformatf("%0d conflicting forwards answered past %0d cycles, the latest after %0d", snoop_late,
                     SnoopLimit, snoop_worst));
    end
  endtask

  // ===========================================================================
  // SNP hold while an L2 eviction takes an answer slot
  // ===========================================================================

  int evict_slot_entry;
  int evict_slot_done;
  int evict_slot_held;
  int evict_slot_entries;
  int evict_slot_slots;
  bit evict_slot_watch;
  bit evict_slot_count;

`ifndef BFT_TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && evict_slot_watch) begin
      if (u_dut.l2p_snp_evict_valid && u_dut.snp_l2p_evict_ready && evict_slot_entry < 0) begin
        evict_slot_entry = cycle;
      end
      if (u_dut.snp_l2p_evict_done && evict_slot_entry >= 0 && evict_slot_done < 0) begin
        evict_slot_done = cycle;
      end
      if (evict_slot_count && snp_valid && !snp_ready) begin
        evict_slot_held++;
        evict_slot_entries = $countones(u_dut.u_snoop.valid_q);
        evict_slot_slots   = $countones(u_dut.u_snoop.slot_busy_q);
      end
    end
  end
`endif

  // Three FwdGetS answers wait on a held RSP, so three answer slots are taken
  // by forwards. A seventeenth line of a full L2 set then sends an eviction
  // probe through the snoop path, and an Inv is offered once it has entered.
  // SNP may be held only in the cycle the eviction enters.
  task automatic snp_hold_eviction_slot();
    line_addr_t forwards [3];
    line_addr_t full_set [16];
    line_addr_t extra    = line_at(440, 10);
    line_addr_t inv_line = line_at(410, 3);
    int         numbers  [3];
    int         inv_number;
    int         accepted;
    int         waited   = 0;
    int         id;
    message_t   answer;
    word_t      data;
    ld_status_e status;

`ifdef BFT_TB_NETLIST
    fail("the eviction probe is not kept in a netlist");
    return;
`endif
    foreach (forwards[k]) begin
      forwards[k] = line_at(400 + k, 1);
      fetch_line(forwards[k], "owned line");
    end

    // Read set of sixteen lines, so the L2 set has no clean way
    command_expect(CmdBegin, CmdOk, 1, "begin");
    foreach (full_set[k]) begin
      full_set[k] = line_at(420 + k, 10);
      load_expect(word_at(full_set[k], 0), 1'b1, word_of(memory_of(full_set[k]), 0), "read set");
    end
    if (restart_q.size() != 0) fail("abort before the L2 set was full");

    // Forward answers held
    rsp_hold = 1'b1;
    foreach (forwards[k]) numbers[k] = send_snp(MsgFwdGetS, forwards[k], HigherId, '0, 1'b0);
    wait_snp_accepted(numbers[2], accepted);
    tick(12);

    // Eviction probe, then the Inv
    evict_slot_entry   = -1;
    evict_slot_done    = -1;
    evict_slot_held    = 0;
    evict_slot_entries = 0;
    evict_slot_slots   = 0;
    evict_slot_count   = 1'b0;
    evict_slot_watch   = 1'b1;
    issue_load(0, word_at(extra, 0), 1'b0, id);
    while (evict_slot_entry < 0) begin
      tick();
      if (++waited > ReqTimeout) begin
        hang("no eviction probe entered the snoop handler");
        return;
      end
    end
    inv_number = send_snp(MsgInv, inv_line, HigherId, '0, 1'b0);
    tick();
    evict_slot_count = 1'b1;
    wait_snp_accepted(inv_number, accepted);
    tick();
    evict_slot_count = 1'b0;
    evict_slot_watch = 1'b0;
    note($sformatf("eviction entered in cycle %0d and ended in %0d, Inv accepted in %0d, SNP held %0d cycles with %0d entries and %0d slots in use",
                   evict_slot_entry, evict_slot_done, accepted, evict_slot_held, evict_slot_entries,
                   evict_slot_slots));
    if (rsp_valid && rsp_flit.hdr.msg != MsgAckData) fail("an answer other than the forwards' waits on RSP");
    if (evict_slot_held > 1) begin
      fail($sformatf("SNP held %0d cycles while three answer slots were taken by forwards and %0d of 8 entries were in use",
                     evict_slot_held, evict_slot_entries));
    end

    // Answers and the capacity abort
    rsp_hold = 1'b0;
    foreach (forwards[k]) begin
      expect_rsp(forwards[k], answer);
      if (answer.msg != MsgAckData) fail($sformatf("FwdGetS answered %s", answer.msg.name()));
      home_after_snoop(answer, MsgFwdGetS);
    end
    expect_rsp(inv_line, answer);
    if (answer.msg != MsgAck) fail($sformatf("Inv answered %s", answer.msg.name()));
    home_after_snoop(answer, MsgInv);
    expect_restart(CauseL2Capacity, "L2 capacity");
    wait_load(0, id, data, status);
    if (status != LdOk || data != word_of(memory_of(extra), 0)) fail("load of the seventeenth line");
    check_quiet("eviction slot");
  endtask
