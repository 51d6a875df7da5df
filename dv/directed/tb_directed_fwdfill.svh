// =============================================================================
// tb_directed_fwdfill.svh : conflicting forwards behind fills of their sets
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned FwdFillOwned     = 12;
  localparam int unsigned FwdFillSet       = 1;
  localparam int unsigned FwdFillOtherSet  = FwdFillSet + L1SetsTest;
  localparam int unsigned FwdFillLead      = 14;
  localparam int unsigned FwdFillFirstA    = 8;
  localparam int unsigned FwdFillFirstB    = 12;
  localparam int unsigned FwdFillAttempts  = 4;
  localparam int unsigned FwdFillInitLevel = 32;
  localparam int unsigned FwdFillOwnedTag  = 7600;
  localparam int unsigned FwdFillTargetTag = 7700;
  localparam int unsigned FwdFillSameTag   = 7710;
  localparam int unsigned FwdFillOtherTag  = 7720;

  localparam core_id_t    FwdFillWriterId  = 6'd51;

  // Snoop of the read-set line: a plain FwdGetX aborts, one from a
  // transactional requester is Nacked, a plain Inv aborts
  typedef enum int {
    FwdFillPlain,
    FwdFillNack,
    FwdFillInv
  } fwdfill_kind_e;

  // ===========================================================================
  // State
  // ===========================================================================

  line_addr_t fwdfill_owned   [FwdFillOwned];
  line_data_t fwdfill_value   [FwdFillOwned];
  line_addr_t fwdfill_target;
  line_data_t fwdfill_target_value;
  line_addr_t fwdfill_same;
  line_addr_t fwdfill_other;

  int         fwdfill_timed;
  int         fwdfill_worst;
  int         fwdfill_late;
  int         fwdfill_moved;
  int         fwdfill_rounds;
  int         fwdfill_latency_count [int];
  bit         fwdfill_late_pair     [int];
  bit         fwdfill_pair_seen     [int];

  // First DAT beat of each line, by cycle of acceptance
  int         fwdfill_dat_at  [line_addr_t];

  always @(posedge clk) begin
    if (rst_n && dat_valid && dat_ready && dat_flit.hdr.msg == MsgData && dat_flit.hdr.beat == 1'b0) begin
      fwdfill_dat_at[dat_flit.hdr.addr] = cycle;
    end
  end

  // ===========================================================================
  // Setup
  // ===========================================================================

  // The read-set line and both fills share one L1 set. The owned lines take
  // one L2 set each in the other L1 sets.
  function automatic void fwdfill_lines();
    int k = 0;
    fwdfill_target = line_at(FwdFillTargetTag, FwdFillSet);
    fwdfill_same   = line_at(FwdFillSameTag, FwdFillSet);
    fwdfill_other  = line_at(FwdFillOtherTag, FwdFillOtherSet);
    for (int set = 0; set < int'(L2SetsTest) && k < int'(FwdFillOwned); set++) begin
      if (set % int'(L1SetsTest) == int'(FwdFillSet)) continue;
      fwdfill_owned[k] = line_at(FwdFillOwnedTag + k, set);
      k++;
    end
  endfunction

  // Fresh block, the owned lines and the read-set line M in the L1, the
  // transaction reading that line, and both loads waiting for their Data
  task automatic fwdfill_prepare(int round, output int same_id, output int other_id);
    int         ids [FwdFillOwned + 1];
    word_t      data;
    ld_status_e status;
    message_t   request;

    reset_block();
    wait_ready();
    fwdfill_dat_at.delete();

    // Plain loads, then plain stores
    for (int k = 0; k < int'(FwdFillOwned); k++) issue_load(k % 2, word_at(fwdfill_owned[k], 0), 1'b0, ids[k]);
    issue_load(0, word_at(fwdfill_target, 0), 1'b0, ids[FwdFillOwned]);
    for (int k = 0; k < int'(FwdFillOwned); k++) begin
      wait_load(k % 2, ids[k], data, status);
      if (status != LdOk || data != word_of(memory_of(fwdfill_owned[k]), 0)) begin
        fail($sformatf("round %0d: load of line 0x%0h: %s 0x%0h", round, fwdfill_owned[k], status.name(), data));
      end
    end
    wait_load(0, ids[FwdFillOwned], data, status);
    if (status != LdOk || data != word_of(memory_of(fwdfill_target), 0)) begin
      fail($sformatf("round %0d: load of line 0x%0h: %s 0x%0h", round, fwdfill_target, status.name(), data));
    end

    for (int k = 0; k < int'(FwdFillOwned); k++) begin
      word_t stored = {16'hF1F1, 16'(round), 16'(k), 16'h0001};
      store(word_at(fwdfill_owned[k], 0), stored, 1'b0);
      fwdfill_value[k] = with_word(memory_of(fwdfill_owned[k]), 0, stored);
    end
    store(word_at(fwdfill_target, 0), {16'hF1F1, 16'(round), 16'h00FF, 16'h0001}, 1'b0);
    fwdfill_target_value = with_word(memory_of(fwdfill_target), 0, {16'hF1F1, 16'(round), 16'h00FF, 16'h0001});
    drain_wait(60);

    // Transactional load answered from the L1
    command_expect(CmdBegin, CmdOk, 1, $sformatf("round %0d: begin", round));
    load_expect(word_at(fwdfill_target, 1), 1'b1, word_of(fwdfill_target_value, 1),
                $sformatf("round %0d: read set", round));

    // Both misses leave REQ and wait for the home
    scripted[fwdfill_same]  = 1'b1;
    scripted[fwdfill_other] = 1'b1;
    issue_load(0, word_at(fwdfill_same, 2), 1'b0, same_id);
    issue_load(1, word_at(fwdfill_other, 2), 1'b0, other_id);
    expect_req(fwdfill_same, request);
    if (request.msg != MsgGetS || request.tx) fail($sformatf("round %0d: request %s", round, msg_text(request)));
    expect_req(fwdfill_other, request);
    if (request.msg != MsgGetS || request.tx) fail($sformatf("round %0d: request %s", round, msg_text(request)));
    tick(20);
  endtask

  // ===========================================================================
  // One alignment
  // ===========================================================================

  // The SNP of the read-set line is planned for cycle t, the first Data beat
  // of the same-set line A for t+a and of the other-set line B for t+b. Each
  // flit is queued at the falling edge of the cycle before its planned
  // acceptance. DAT carries the two beats of a message back to back, so when
  // the plans overlap the later Data follows the earlier one. The forwards
  // ahead are queued gap cycles before they are needed for t-2 and t-1. The
  // snoop of the read-set line and the stream behind it are queued together,
  // so SNP is offered in every cycle from t on.
  task automatic fwdfill_round(fwdfill_kind_e kind, int ahead, int gap, int a_offset,
                               int b_offset, bit verbose, output int a_seen, output int b_seen,
                               output int moved);
    int           same_id;
    int           other_id;
    int           planned;
    int           number;
    int           numbers [FwdFillOwned];
    int           accepted;
    int           latency;
    int           same_at;
    int           other_at;
    int           first;
    int           last;
    bit           seen;
    abort_cause_e cause;
    word_t        data;
    ld_status_e   status;
    message_t     answer;
    msg_e         msg;
    core_id_t     writer;
    logic         writer_tx;
    string        what;

    fwdfill_rounds++;
    fwdfill_prepare(fwdfill_rounds, same_id, other_id);

    msg       = (kind == FwdFillInv) ? MsgInv : MsgFwdGetX;
    writer    = FwdFillWriterId;
    writer_tx = (kind == FwdFillNack);

    @(negedge clk);
    planned = cycle + int'(FwdFillLead) + ahead + gap;
    first   = planned - 1 - ahead - gap;
    last    = planned + ((a_offset > b_offset) ? a_offset : b_offset) - 1;
    if (last < planned - 1) last = planned - 1;
    while (cycle <= last) begin
      if (cycle == planned + b_offset - 1) send_data(fwdfill_other, MesiE, memory_of(fwdfill_other));
      if (cycle == planned + a_offset - 1) send_data(fwdfill_same, MesiE, memory_of(fwdfill_same));
      if (cycle == first) begin
        for (int k = 0; k < ahead; k++) numbers[k] = send_snp(MsgFwdGetX, fwdfill_owned[k], writer, '0, 1'b0);
      end
      if (cycle == planned - 1) begin
        number = send_snp(msg, fwdfill_target, writer, '0, writer_tx);
        for (int k = ahead; k < int'(FwdFillOwned); k++) begin
          numbers[k] = send_snp(MsgFwdGetX, fwdfill_owned[k], writer, '0, 1'b0);
        end
      end
      @(negedge clk);
    end

    // Answer of the read-set line
    wait_snp_accepted(number, accepted);
    expect_rsp(fwdfill_target, answer);
    latency = answer.cycle - accepted;
    while (!fwdfill_dat_at.exists(fwdfill_same) || !fwdfill_dat_at.exists(fwdfill_other)) tick();
    same_at  = fwdfill_dat_at[fwdfill_same];
    other_at = fwdfill_dat_at[fwdfill_other];
    moved    = accepted - planned;
    what = $sformatf("%s of read-set line 0x%0h from core %0d tx %0b, SNP accepted in %0d (planned %0d), Data of line A 0x%0h at %s (planned %s), line B 0x%0h at %s (planned %s)",
                     msg.name(), fwdfill_target, writer, writer_tx, accepted, planned,
                     fwdfill_same, fwdfill_at(same_at - accepted), fwdfill_at(a_offset), fwdfill_other,
                     fwdfill_at(other_at - accepted), fwdfill_at(b_offset));
    for (int k = 0; k < ahead; k++) begin
      int ahead_at;
      wait_snp_accepted(numbers[k], ahead_at);
      what = {what, $sformatf(", FwdGetX ahead at %s", fwdfill_at(ahead_at - accepted))};
    end

    case (kind)
      FwdFillNack: begin
        bft_conflict_pkg::outcome_t out;
        out = bft_conflict_pkg::receiver_decision(1'b1, FwdFillInitLevel, int'(OwnId), bft_conflict_pkg::NoLevel, 1'b0,
                                                  int'(writer), bft_conflict_pkg::NoLevel, 1'b1);
        if (answer.msg != MsgNack || answer.level != lvl(out.level)) begin
          fail($sformatf("%s: answered %s, expected Nack level %0d", what, msg_text(answer), out.level));
        end
      end
      FwdFillInv: begin
        if (answer.msg != MsgAck) fail($sformatf("%s: answered %s, expected Ack", what, msg_text(answer)));
      end
      default: begin
        if (answer.msg != MsgAckData || answer.state != MesiM || answer.data != fwdfill_target_value) begin
          fail($sformatf("%s: answered %s, word 0 0x%0h, expected AckData M with word 0 0x%0h", what,
                         msg_text(answer), word_of(answer.data, 0), word_of(fwdfill_target_value, 0)));
        end
      end
    endcase
    home_after_snoop(answer, msg);

    // Latency against the conflicting-forward target
    a_seen = same_at - accepted;
    b_seen = other_at - accepted;
    fwdfill_pair_seen[fwdfill_pair(a_seen, b_seen)] = 1'b1;
    if (!fwdfill_latency_count.exists(latency)) fwdfill_latency_count[latency] = 0;
    fwdfill_latency_count[latency]++;
    if (kind != FwdFillInv) begin
      fwdfill_timed++;
      if (latency > fwdfill_worst) fwdfill_worst = latency;
      if (latency > int'(SnoopLimit)) begin
        fwdfill_late++;
        fwdfill_late_pair[fwdfill_pair(a_seen, b_seen)] = 1'b1;
        fail($sformatf("%s: first RSP flit valid in %0d, %0d cycles after acceptance, limit %0d",
                       what, answer.cycle, latency, SnoopLimit));
      end
    end
    if (verbose || latency > int'(SnoopLimit)) begin
      note($sformatf("%s: first RSP flit in %0d, %0d cycles", what, answer.cycle, latency));
    end

    // Forwards of the owned lines
    foreach (fwdfill_owned[k]) begin
      expect_rsp(fwdfill_owned[k], answer);
      if (answer.msg != MsgAckData || answer.state != MesiM || answer.data != fwdfill_value[k]) begin
        fail($sformatf("round %0d: FwdGetX of M line 0x%0h answered %s, word 0 0x%0h, expected AckData M word 0 0x%0h",
                       fwdfill_rounds, fwdfill_owned[k], msg_text(answer), word_of(answer.data, 0),
                       word_of(fwdfill_value[k], 0)));
      end
      home_after_snoop(answer, MsgFwdGetX);
    end

    // Restart by the plain writer, none after a Nack
    if (kind == FwdFillNack) begin
      expect_no_restart($sformatf("%s", what), 20);
    end else begin
      int waited = 0;
      while (restart_cycle_q.size() == 0 && waited++ < int'(ReqTimeout)) tick();
      if (verbose && restart_cycle_q.size() > 0) begin
        note($sformatf("%s: core_restart_valid_o rises in %0d", what, restart_cycle_q[0]));
      end
      wait_restart(ReqTimeout, seen, cause);
      if (!seen) fail($sformatf("%s: no restart", what));
      else if (cause != CauseConflictNtx) fail($sformatf("%s: restart cause %s, expected CauseConflictNtx",
                                                          what, cause.name()));
    end

    // Both loads get their lines
    wait_load(0, same_id, data, status);
    if (status != LdOk || data != word_of(memory_of(fwdfill_same), 2)) begin
      fail($sformatf("round %0d: load of line A 0x%0h: %s 0x%0h", fwdfill_rounds, fwdfill_same, status.name(), data));
    end
    wait_load(1, other_id, data, status);
    if (status != LdOk || data != word_of(memory_of(fwdfill_other), 2)) begin
      fail($sformatf("round %0d: load of line B 0x%0h: %s 0x%0h", fwdfill_rounds, fwdfill_other, status.name(), data));
    end
    wait_compack(fwdfill_same);
    wait_compack(fwdfill_other);
    check_quiet($sformatf("round %0d", fwdfill_rounds));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  function automatic void fwdfill_start();
    fwdfill_lines();
    fwdfill_timed  = 0;
    fwdfill_worst  = 0;
    fwdfill_late   = 0;
    fwdfill_moved  = 0;
    fwdfill_rounds = 0;
    fwdfill_latency_count.delete();
    fwdfill_late_pair.delete();
    fwdfill_pair_seen.delete();

    // The limit is measured with RSP always ready
    rsp_stall_percent = 0;
    rsp_hold          = 1'b0;
  endfunction

  function automatic string fwdfill_at(int offset);
    return (offset < 0) ? $sformatf("t-%0d", -offset) : $sformatf("t+%0d", offset);
  endfunction

  function automatic int fwdfill_pair(int a_offset, int b_offset);
    return (a_offset + 100) * 1000 + (b_offset + 100);
  endfunction

  // DAT carries the beats of one message back to back, so two Data that
  // start less than two cycles apart cannot be aligned
  function automatic bit fwdfill_overlap(int a_offset, int b_offset);
    return a_offset - b_offset < 2 && b_offset - a_offset < 2;
  endfunction

  function automatic void fwdfill_summary(string test, fwdfill_kind_e kind);
    string spread  = "";
    int    planned = 0;
    int    met     = 0;

    for (int b = -int'(FwdFillFirstB); b <= 0; b++) begin
      for (int a = -int'(FwdFillFirstA); a <= 0; a++) begin
        if (fwdfill_overlap(a, b)) continue;
        planned++;
        if (fwdfill_pair_seen.exists(fwdfill_pair(a, b))) met++;
        else if (test != "fwd_fill_l1_install") begin
          fail($sformatf("alignment of Data A at %s and Data B at %s never met", fwdfill_at(a), fwdfill_at(b)));
        end
      end
    end

    foreach (fwdfill_latency_count[latency]) begin
      spread = {spread, $sformatf(" %0d:%0d", latency, fwdfill_latency_count[latency])};
    end
    if (kind == FwdFillInv) begin
      $display("%s: %0d alignments run, Inv latencies (cycles:count)%s, outside the limit of forwards",
               test, fwdfill_rounds, spread);
    end else begin
      $display("%s: %0d rounds timed, worst %0d cycles (limit %0d), %0d rounds late in %0d alignments, latencies (cycles:count)%s",
               test, fwdfill_timed, fwdfill_worst, SnoopLimit, fwdfill_late, fwdfill_late_pair.size(), spread);
      if (fwdfill_timed == 0) fail("no conflicting forward was timed");
    end
    if (test != "fwd_fill_l1_install") begin
      $display("%s: %0d of the %0d alignments apart on DAT met, %0d rounds repeated",
               test, met, planned, fwdfill_moved);
    end
  endfunction

  // Line B at t-8, line A at t-4
  task automatic fwd_fill_l1_install();
    int a_seen;
    int b_seen;
    int moved;
    fwdfill_start();
    fwdfill_round(FwdFillPlain, 0, 0, -4, -8, 1'b1, a_seen, b_seen, moved);
    if (a_seen != -4 || b_seen != -8) fail("Data not at t-4 and t-8 of the forward");
    fwdfill_summary("fwd_fill_l1_install", FwdFillPlain);
  endtask

  // Every alignment of A from t-8 to t and B from t-12 to t. Where a snoop
  // ahead holds SNP and moves the forward, the round is run again with the
  // Data moved by as much.
  task automatic fwd_fill_sweep(string test, fwdfill_kind_e kind, int ahead);
    fwdfill_start();
    for (int b = -int'(FwdFillFirstB); b <= 0; b++) begin
      for (int a = -int'(FwdFillFirstA); a <= 0; a++) begin
        int shift = 0;
        int gap   = 0;
        for (int attempt = 0; attempt < int'(FwdFillAttempts); attempt++) begin
          int a_seen;
          int b_seen;
          int moved;
          fwdfill_round(kind, ahead, gap, a + shift, b + shift, 1'b0, a_seen, b_seen, moved);
          if ((a_seen == a && b_seen == b) || fwdfill_overlap(a, b)) break;
          fwdfill_moved++;
          if (ahead > 0 && moved > 0) gap += moved;
          else shift += a - a_seen;
          note($sformatf("alignment A %s B %s met as A %s B %s, SNP %0d cycles late, again with the forwards ahead %0d cycles earlier and the Data %0d cycles later",
                         fwdfill_at(a), fwdfill_at(b), fwdfill_at(a_seen), fwdfill_at(b_seen), moved, gap,
                         shift));
        end
      end
    end
    fwdfill_summary(test, kind);
  endtask

  task automatic fwd_fill_sweep_plain();
    fwd_fill_sweep("fwd_fill_sweep_plain", FwdFillPlain, 0);
  endtask

  task automatic fwd_fill_sweep_ahead_one();
    fwd_fill_sweep("fwd_fill_sweep_ahead_one", FwdFillPlain, 1);
  endtask

  task automatic fwd_fill_sweep_ahead_two();
    fwd_fill_sweep("fwd_fill_sweep_ahead_two", FwdFillPlain, 2);
  endtask

  task automatic fwd_fill_sweep_nack();
    fwd_fill_sweep("fwd_fill_sweep_nack", FwdFillNack, 0);
  endtask

  // Section 12 holds an Inv to the limit only for a conflict that the
  // signature alone reports, so this sweep checks the answers and counts
  // the latencies
  task automatic fwd_fill_sweep_inv();
    fwd_fill_sweep("fwd_fill_sweep_inv", FwdFillInv, 0);
  endtask
