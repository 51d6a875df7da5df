// =============================================================================
// tb_directed_fwdhold.svh : conflicting forwards under the snoop holds
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned HoldLines       = 8;
  localparam int unsigned HoldVictims     = 8;
  localparam int unsigned HoldInitLevel   = 32;
  localparam int unsigned HoldChainCycles = 3000;
  localparam int unsigned HoldWinsRounds  = 80;
  localparam int unsigned HoldVictimEvery = 12;
  localparam int unsigned HoldTail        = 16;
  localparam int unsigned HoldDrainLimit  = 400;
  localparam int unsigned HoldHeldTag     = 4000;
  localparam int unsigned HoldVictimTag   = 4100;
  localparam int unsigned HoldFreshTag    = 4200;
  localparam int unsigned HoldFillerTag   = 6000;

  // Lines of the transaction: a read-set line held S is snooped by Inv, one
  // held E by FwdGetX, and a write-set line by FwdGetX or FwdGetS
  typedef enum int {
    HeldReadShared,
    HeldReadOwned,
    HeldWriteTaken,
    HeldWriteShared
  } held_kind_e;

  typedef enum int {
    RoleHeld,
    RoleVictim,
    RoleFiller
  } hold_role_e;

  typedef struct {
    core_id_t id;
    level_t   level;
    logic     tx;
  } hold_requester_t;

  // ===========================================================================
  // State of the stream
  // ===========================================================================

  bit              hold_chain;
  int              hold_level;
  int              hold_filler_count;

  line_addr_t      held_line    [HoldLines];
  held_kind_e      held_kind    [HoldLines];
  line_data_t      held_value   [HoldLines];

  line_addr_t      victim_line  [HoldVictims];
  bit              victim_held  [HoldVictims];
  bit              victim_load  [HoldVictims];
  bit              reload_on;

  // Open snoops by line
  hold_role_e      open_role    [line_addr_t];
  int              open_index   [line_addr_t];
  int              open_number  [line_addr_t];
  msg_e            open_msg     [line_addr_t];
  hold_requester_t open_from    [line_addr_t];
  bit              open_timed   [line_addr_t];

  // Results
  int              hold_measured;
  int              hold_worst;
  int              hold_late;
  int              hold_under_arb;
  int              hold_under_update;
  int              hold_worst_arb;
  int              hold_worst_update;
  int              hold_untimed;
  int              hold_untimed_worst;
  int              hold_invs;
  int              hold_invs_worst;
  int              hold_answers;

  // ===========================================================================
  // Hold monitors
  // ===========================================================================

  // Each map holds the cycles in which its hold was high, read at the edge
  // that ends the cycle, so a forward's window of flight is looked up after
  // its answer.
  bit hold_watch;
  bit arb_hold_at    [int];
  bit update_hold_at [int];
  int snoop_busy_at  [int];
  int arb_hold_cycles;
  int arb_hold_rises;
  int update_hold_cycles;
  int update_hold_rises;
  int hold_snp_held;
  bit arb_hold_last;
  bit update_hold_last;

`ifndef BFT_TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && hold_watch) begin
      if (u_dut.u_l2_pipe.u_arb.hold_q) begin
        arb_hold_at[cycle] = 1'b1;
        arb_hold_cycles++;
        if (!arb_hold_last) arb_hold_rises++;
      end
      if (u_dut.u_snoop.u_look.update_first_q) begin
        update_hold_at[cycle] = 1'b1;
        update_hold_cycles++;
        if (!update_hold_last) update_hold_rises++;
      end
      snoop_busy_at[cycle] = $countones(u_dut.u_snoop.valid_q);
      arb_hold_last    = u_dut.u_l2_pipe.u_arb.hold_q;
      update_hold_last = u_dut.u_snoop.u_look.update_first_q;
      if (snp_valid && !snp_ready) hold_snp_held++;
    end
  end
`endif

  function automatic bit hold_high_in(bit update, int first, int last);
    for (int c = first; c <= last; c++) begin
      if (update ? update_hold_at.exists(c) : arb_hold_at.exists(c)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Context of a late answer: the last cycle of each hold up to the answer
  function automatic string hold_context(int accepted, int answered);
    int    arb_last    = -1;
    int    update_last = -1;
    string arb_text    = "more than 32 cycles before";
    string update_text = "more than 32 cycles before";
    for (int c = answered; c >= accepted - 32 && (arb_last < 0 || update_last < 0); c--) begin
      if (arb_last < 0 && arb_hold_at.exists(c)) arb_last = c;
      if (update_last < 0 && update_hold_at.exists(c)) update_last = c;
    end
    if (arb_last >= 0) arb_text = $sformatf("in %0d", arb_last);
    if (update_last >= 0) update_text = $sformatf("in %0d", update_last);
    return $sformatf("%0d snoop entries busy at acceptance, snoop-lookup hold last high %s, forced update last high %s",
                     snoop_busy_at.exists(accepted) ? snoop_busy_at[accepted] : -1, arb_text, update_text);
  endfunction

  // ===========================================================================
  // Setup
  // ===========================================================================

  // Half of the lines are snooped by Inv, which takes no data answer slot
  function automatic held_kind_e held_kind_of(int k);
    case (k % 8)
      1, 7:    return HeldReadOwned;
      3:       return HeldWriteTaken;
      5:       return HeldWriteShared;
      default: return HeldReadShared;
    endcase
  endfunction

  task automatic hold_start(bit chain);
    hold_chain         = chain;
    hold_level         = bft_conflict_pkg::NoLevel;
    hold_filler_count  = 0;
    hold_measured      = 0;
    hold_worst         = 0;
    hold_late          = 0;
    hold_under_arb     = 0;
    hold_under_update  = 0;
    hold_worst_arb     = 0;
    hold_worst_update  = 0;
    hold_untimed       = 0;
    hold_untimed_worst = 0;
    hold_invs          = 0;
    hold_invs_worst    = 0;
    hold_answers       = 0;
    arb_hold_cycles    = 0;
    arb_hold_rises     = 0;
    update_hold_cycles = 0;
    update_hold_rises  = 0;
    hold_snp_held      = 0;
    arb_hold_last      = 1'b0;
    update_hold_last   = 1'b0;
    arb_hold_at.delete();
    update_hold_at.delete();
    snoop_busy_at.delete();

    // The limit is measured with RSP always ready
    rsp_stall_percent = 0;
    rsp_hold          = 1'b0;

    apb_write(12'h000, {31'b0, chain});
    if (chain) note("policy chain-level");
    else note("policy requester-wins");

    // Held lines fill L1 sets 0 and 1, victims and misses use sets 2 and 3
    for (int k = 0; k < int'(HoldLines); k++) begin
      held_line[k] = line_at(HoldHeldTag + k, (k % 2) + 4 * ((k / 2) % 4));
      held_kind[k] = held_kind_of(k);
      if (held_kind[k] == HeldReadShared) gets_state[held_line[k]] = MesiS;
    end
    for (int v = 0; v < int'(HoldVictims); v++) begin
      victim_line[v] = line_at(HoldVictimTag + v, 2 + (v % 2) + 4 * (v / 2));
      victim_held[v] = 1'b0;
      victim_load[v] = 1'b0;
      if (v % 2 == 0) gets_state[victim_line[v]] = MesiS;
    end
    open_role.delete();
  endtask

  // Non-transactional fetch, then the set bits of the transaction
  task automatic hold_take_lines(int round);
    foreach (held_line[k]) begin
      fetch_line(held_line[k], "held line");
      held_value[k] = memory_of(held_line[k]);
    end
    command_expect(CmdBegin, CmdOk, 1, "begin");
    foreach (held_line[k]) begin
      if (held_kind[k] inside {HeldReadShared, HeldReadOwned}) begin
        load_expect(word_at(held_line[k], 1), 1'b1, word_of(held_value[k], 1), "read set");
      end else begin
        store(word_at(held_line[k], 0), {16'h4F1D, 16'(round), 16'(k), 16'h0001}, 1'b1);
      end
    end
    drain_wait();
  endtask

  // ===========================================================================
  // Sending
  // ===========================================================================

  function automatic void hold_open(hold_role_e role, int index, line_addr_t line, msg_e msg,
                                    hold_requester_t from, bit timed);
    open_role[line]   = role;
    open_index[line]  = index;
    open_msg[line]    = msg;
    open_from[line]   = from;
    open_timed[line]  = timed;
    open_number[line] = send_snp(msg, line, from.id, from.level, from.tx);
  endfunction

  function automatic msg_e held_snoop(int k, int turn);
    case (held_kind[k])
      HeldReadShared: return MsgInv;
      HeldReadOwned:  return MsgFwdGetX;
      HeldWriteTaken: return MsgFwdGetX;
      default:        return turn % 2 ? MsgFwdGetX : MsgFwdGetS;
    endcase
  endfunction

  // Requesters below this core's level, so every decision is a Nack at 32
  // under the chain-level policy once the first one has set the level
  function automatic hold_requester_t hold_requester(int turn);
    hold_requester_t from;
    from.tx = 1'b1;
    case (turn % 3)
      0:       begin from.id = HigherId; from.level = '0;      end
      1:       begin from.id = LowerId;  from.level = lvl(20); end
      default: begin from.id = NackerId; from.level = lvl(31); end
    endcase
    return from;
  endfunction

  function automatic void send_held(int k, int turn, bit timed);
    hold_open(RoleHeld, k, held_line[k], held_snoop(k, turn), hold_requester(turn), timed);
  endfunction

  // Inv of a line this core never fetched takes a lookup and no update
  function automatic void send_filler();
    hold_requester_t from = '{id: LowerId, level: '0, tx: 1'b0};
    line_addr_t      line = line_at(HoldFillerTag + hold_filler_count, hold_filler_count % 16);
    hold_filler_count++;
    hold_open(RoleFiller, 0, line, MsgInv, from, 1'b0);
  endfunction

  // Plain snoop of a line outside the transaction, which takes an update
  // pass: Inv of an S line, or FwdGetX of an E line with a data answer
  function automatic void send_victim(int v);
    hold_requester_t from = '{id: LowerId, level: '0, tx: 1'b0};
    hold_open(RoleVictim, v, victim_line[v], (v % 2 == 0) ? MsgInv : MsgFwdGetX, from, 1'b0);
  endfunction

  function automatic bit is_open(line_addr_t line);
    return open_role.exists(line);
  endfunction

  // ===========================================================================
  // Answers
  // ===========================================================================

  function automatic void close_open(line_addr_t line);
    open_role.delete(line);
    open_index.delete(line);
    open_number.delete(line);
    open_msg.delete(line);
    open_from.delete(line);
    open_timed.delete(line);
  endfunction

  // Answer after an abort, with the L2 copy for a write-set line
  function automatic void check_abort_answer(message_t m, int k, string what);
    msg_e msg = open_msg[m.addr];
    if (msg == MsgInv) begin
      if (m.msg != MsgAck) fail($sformatf("%s: Inv of a read-set line answered %s, expected Ack", what, msg_text(m)));
      return;
    end
    if (m.msg != MsgAckData || m.data != held_value[k]) begin
      fail($sformatf("%s: %s of line 0x%0h (%s) answered %s, word 0 0x%0h, expected AckData with word 0 0x%0h",
                     what, msg.name(), m.addr, held_kind[k].name(), msg_text(m), word_of(m.data, 0),
                     word_of(held_value[k], 0)));
    end else if (held_kind[k] == HeldReadOwned && m.state != MesiE) begin
      fail($sformatf("%s: FwdGetX of a clean read-set line answered in state %0d, expected E", what, m.state));
    end
  endfunction

  function automatic void take_held(message_t m, int accepted, bit conflicting);
    int                         k       = open_index[m.addr];
    hold_requester_t            from    = open_from[m.addr];
    msg_e                       msg     = open_msg[m.addr];
    int                         latency = m.cycle - accepted;
    bit                         in_arb;
    bit                         in_update;
    bft_conflict_pkg::outcome_t out;
    string                      what;

    what = $sformatf("%s of line 0x%0h (%s) from core %0d level %s, SNP %0d accepted in %0d",
                     msg.name(), m.addr, held_kind[k].name(), from.id, level_text(from.level),
                     open_number[m.addr], accepted);

    // Answer kind
    if (hold_chain) begin
      out = bft_conflict_pkg::receiver_decision(1'b1, HoldInitLevel, int'(OwnId), hold_level, 1'b0,
                                                int'(from.id), bft_conflict_pkg::level_of(from.level),
                                                from.tx);
      if (out.kind != bft_conflict_pkg::OutNack) begin
        fail($sformatf("%s: the model aborts, the stream is not set up as planned", what));
      end else begin
        hold_level = out.level;
        if (m.msg != MsgNack || m.level != lvl(out.level)) begin
          fail($sformatf("%s: answered %s in %0d, expected Nack level %0d", what, msg_text(m),
                         m.cycle, out.level));
        end
      end
    end else begin
      check_abort_answer(m, k, what);
    end
    home_after_snoop(m, msg);

    // Snoops decided after an abort
    if (!conflicting) begin
      hold_untimed++;
      if (latency > hold_untimed_worst) hold_untimed_worst = latency;
      return;
    end

    // The limit covers forwards, so an Inv is only counted
    if (msg == MsgInv) begin
      hold_invs++;
      if (latency > hold_invs_worst) hold_invs_worst = latency;
      return;
    end
    in_arb    = hold_high_in(1'b0, accepted, m.cycle);
    in_update = hold_high_in(1'b1, accepted, m.cycle);
    hold_measured++;
    if (latency > hold_worst) hold_worst = latency;
    if (in_arb) begin
      hold_under_arb++;
      if (latency > hold_worst_arb) hold_worst_arb = latency;
    end
    if (in_update) begin
      hold_under_update++;
      if (latency > hold_worst_update) hold_worst_update = latency;
    end
    if (latency > int'(SnoopLimit)) begin
      string arb_text    = "low";
      string update_text = "low";
      if (in_arb) arb_text = "high";
      if (in_update) update_text = "high";
      hold_late++;
      fail($sformatf("%s: first RSP flit in %0d, %0d cycles after acceptance, limit %0d, snoop-lookup hold %s and forced update %s in flight, %s",
                     what, m.cycle, latency, SnoopLimit, arb_text, update_text,
                     hold_context(accepted, m.cycle)));
    end
  endfunction

  function automatic void take_victim(message_t m);
    int   v   = open_index[m.addr];
    msg_e msg = open_msg[m.addr];
    if (msg == MsgInv && m.msg != MsgAck) begin
      fail($sformatf("Inv of S line 0x%0h outside the transaction answered %s", m.addr, msg_text(m)));
    end
    if (msg == MsgFwdGetX
        && (m.msg != MsgAckData || m.data != memory_of(m.addr) || m.state != MesiE)) begin
      fail($sformatf("FwdGetX of E line 0x%0h outside the transaction answered %s", m.addr, msg_text(m)));
    end
    home_after_snoop(m, msg);
    victim_held[v] = 1'b0;
  endfunction

  // Every answer waiting in the RSP queue for an open snoop of the stream.
  // The stream loops call it and send at the falling edge, after every
  // monitor and driver of the rising edge has run, so both simulators see
  // the same order.
  function automatic void hold_collect();
    for (int i = 0; i < rsp_q.size(); ) begin
      message_t m = rsp_q[i];
      int       accepted;
      if (!is_open(m.addr)) begin
        i++;
        continue;
      end
      rsp_q.delete(i);
      hold_answers++;
      accepted = snp_accept_q[open_number[m.addr]];
      case (open_role[m.addr])
        RoleHeld:   take_held(m, accepted, open_timed[m.addr]);
        RoleVictim: take_victim(m);
        default: begin
          if (m.msg != MsgAck) fail($sformatf("Inv of a line not held answered %s", msg_text(m)));
          home_after_snoop(m, MsgInv);
        end
      endcase
      close_open(m.addr);
    end
  endfunction

  task automatic hold_wait_answers(string what);
    int waited = 0;
    while (open_role.size() > 0) begin
      tick();
      hold_collect();
      if (++waited > int'(HoldDrainLimit)) begin
        foreach (open_role[line]) begin
          fail($sformatf("%s: %s of line 0x%0h, SNP %0d, not answered", what, open_msg[line].name(),
                         line, open_number[line]));
        end
        hang($sformatf("%s: %0d snoops not answered", what, open_role.size()));
      end
    end
  endtask

  // ===========================================================================
  // Victim reloads
  // ===========================================================================

  function automatic int reloads_open();
    int count = 0;
    foreach (victim_load[v]) count += victim_load[v];
    return count;
  endfunction

  // Each answered victim is loaded again on port 1. The load misses the L1
  // and the L2, so its request and then its fill wait to enter the L2
  // pipeline under the stream.
  task automatic victim_reloader();
    int         id;
    word_t      data;
    ld_status_e status;
    while (reload_on) begin
      int v = -1;
      for (int i = 0; i < int'(HoldVictims) && v < 0; i++) begin
        if (!victim_held[i] && !victim_load[i] && !is_open(victim_line[i])) v = i;
      end
      if (v < 0) begin
        tick();
        continue;
      end
      victim_load[v] = 1'b1;
      @(negedge clk);
      issue_load(1, word_at(victim_line[v], 0), 1'b0, id);
      wait_load(1, id, data, status);
      if (status != LdOk || data != word_of(memory_of(victim_line[v]), 0)) begin
        fail($sformatf("reload of victim line 0x%0h: %s 0x%0h", victim_line[v], status.name(), data));
      end
      victim_held[v] = 1'b1;
      victim_load[v] = 1'b0;
    end
  endtask

  // ===========================================================================
  // Summary
  // ===========================================================================

  task automatic hold_summary(string test);
    $display("%s: %0d conflicting forwards timed, worst %0d cycles (limit %0d), %0d late",
             test, hold_measured, hold_worst, SnoopLimit, hold_late);
    $display("%s: snoop-lookup hold high in %0d cycles (%0d times), %0d forwards in flight under it, worst %0d cycles",
             test, arb_hold_cycles, arb_hold_rises, hold_under_arb, hold_worst_arb);
    $display("%s: forced update pass high in %0d cycles (%0d times), %0d forwards in flight under it, worst %0d cycles",
             test, update_hold_cycles, update_hold_rises, hold_under_update, hold_worst_update);
    $display("%s: %0d Invs of read-set lines counted, worst %0d cycles, outside the limit of forwards",
             test, hold_invs, hold_invs_worst);
    $display("%s: %0d answers in all, %0d later snoops of held lines after an abort not timed (worst %0d cycles), SNP held %0d cycles",
             test, hold_answers, hold_untimed, hold_untimed_worst, hold_snp_held);
    if (hold_measured == 0) fail("no conflicting forward was timed");
    if (hold_under_arb == 0) begin
      fail("the snoop-lookup hold of the L2 arbiter was never high while a conflicting forward was in flight");
    end
    if (hold_under_update == 0) begin
      fail("the forced update pass of the snoop handler was never high while a conflicting forward was in flight");
    end
  endtask

  // ===========================================================================
  // Chain-level: one long stream of Nacked forwards
  // ===========================================================================

  // Every forward of a held line is Nacked, so the stream keeps one SNP
  // offered per cycle for as long as it runs. A slot whose held lines are all
  // open carries an Inv of a line not held. Every HoldVictimEvery slots a
  // victim snoop asks for an update pass, and the victim's reload misses
  // under the stream.
  task automatic hold_chain_stream();
    int start = cycle;
    int slot  = 0;
    int next  = 0;
    int turn  = 0;
    int after = 0;

    reload_on = 1'b1;
    fork
      victim_reloader();
    join_none

    tick();
    while (cycle < start + int'(HoldChainCycles)) begin
      @(negedge clk);
      hold_collect();
      if (snp_q.size() <= 1) begin
        bit sent = 1'b0;
        if (slot % int'(HoldVictimEvery) == 0) begin
          for (int i = 0; i < int'(HoldVictims) && !sent; i++) begin
            int v = (after + i) % int'(HoldVictims);
            if (victim_held[v] && !is_open(victim_line[v])) begin
              send_victim(v);
              after = v + 1;
              sent  = 1'b1;
            end
          end
        end
        for (int i = 0; i < int'(HoldLines) && !sent; i++) begin
          int k = (next + i) % int'(HoldLines);
          if (!is_open(held_line[k])) begin
            send_held(k, turn++, 1'b1);
            next = k + 1;
            sent = 1'b1;
          end
        end
        if (!sent) send_filler();
        slot++;
      end
      tick();
    end

    reload_on = 1'b0;
    hold_wait_answers("chain stream");
    while (reloads_open() != 0) tick();
  endtask

  task automatic fwd_hold_latency_chain();
`ifdef BFT_TB_NETLIST
    fail("the holds are read from the L2 arbiter and the snoop handler, which a netlist does not keep");
    return;
`endif

    hold_start(1'b1);
    foreach (victim_line[v]) begin
      fetch_line(victim_line[v], "victim line");
      victim_held[v] = 1'b1;
    end
    hold_take_lines(0);

    // First Nack gives this core its level
    hold_watch = 1'b1;
    send_held(1, 0, 1'b1);
    hold_wait_answers("first forward");
    if (hold_level != int'(HoldInitLevel)) fail($sformatf("level %0d after the first Nack", hold_level));

    hold_chain_stream();
    hold_watch = 1'b0;

    if (restart_q.size() != 0) fail($sformatf("abort under the stream, cause %s", restart_q[0].cause.name()));
    command_expect(CmdCommit, CmdOk, 0, "commit");
    hold_summary("fwd_hold_latency_chain");
    check_quiet("chain stream");
  endtask

  // ===========================================================================
  // Requester-wins: one burst per transaction
  // ===========================================================================

  // Under requester-wins the first conflicting decision aborts, and the
  // forwards decided after it find no transaction. Each round therefore
  // builds its own read and write set and times the first forward of its
  // burst. Pressure comes from Invs of lines not held, one per cycle, with a
  // load miss for the snoop-lookup hold or a plain Inv that takes an update
  // pass for the forced update. The burst follows after offset slots, swept
  // over the rounds so that it meets each hold at several points.
  task automatic hold_wins_round(int round, bit update, int offset);
    line_addr_t      extra  = line_at(HoldFreshTag + round, 2 + (round % 2) + 4 * ((round / 2) % 4));
    int              first  = 1 + 2 * ((round / 2) % (int'(HoldLines) / 2));
    int              slot   = 0;
    int              burst  = 0;
    int              tail   = 0;
    bit              issued = 1'b0;
    int              id;
    hold_requester_t from;
    word_t           data;
    ld_status_e      status;
    bit              seen;
    abort_cause_e    cause;

    if (update) begin
      gets_state[extra] = MesiS;
      fetch_line(extra, "update line");
    end
    hold_take_lines(round);

    // Pressure, burst and tail, one SNP offered per cycle
    @(negedge clk);
    if (!update) begin
      fork
        begin
          int ld_id;
          issue_load(1, word_at(extra, 0), 1'b0, ld_id);
          id     = ld_id;
          issued = 1'b1;
        end
      join_none
    end
    tick();
    while (burst < int'(HoldLines) || tail < int'(HoldTail)) begin
      @(negedge clk);
      hold_collect();
      if (snp_q.size() <= 1) begin
        if (update && slot == 0) begin
          from = '{id: LowerId, level: '0, tx: 1'b0};
          hold_open(RoleVictim, 0, extra, MsgInv, from, 1'b0);
        end else if (slot >= offset && burst < int'(HoldLines)) begin
          send_held((first + burst) % int'(HoldLines), round + burst, burst == 0);
          burst++;
        end else begin
          send_filler();
          if (burst == int'(HoldLines)) tail++;
        end
        slot++;
      end
      tick();
    end
    hold_wait_answers($sformatf("round %0d", round));

    // One abort, by the conflict
    wait_restart(ReqTimeout, seen, cause);
    if (!seen) fail($sformatf("round %0d: no restart after the conflicting burst", round));
    else if (cause != CauseConflictTx) fail($sformatf("round %0d: restart cause %s, expected CauseConflictTx",
                                                      round, cause.name()));
    if (!update) begin
      while (!issued) tick();
      wait_load(1, id, data, status);
      if (status != LdOk || data != word_of(memory_of(extra), 0)) begin
        fail($sformatf("round %0d: load of line 0x%0h: %s 0x%0h", round, extra, status.name(), data));
      end
    end
    expect_no_restart($sformatf("round %0d", round), 20);
    check_quiet($sformatf("round %0d", round));
  endtask

  task automatic fwd_hold_latency_wins();
`ifdef BFT_TB_NETLIST
    fail("the holds are read from the L2 arbiter and the snoop handler, which a netlist does not keep");
    return;
`endif

    hold_start(1'b0);
    hold_watch = 1'b1;
    for (int round = 0; round < int'(HoldWinsRounds); round++) begin
      bit update = round % 2;
      int offset = update ? (round / 2) % 20 : round / 2;
      hold_wins_round(round, update, offset);
    end
    hold_watch = 1'b0;
    hold_summary("fwd_hold_latency_wins");
  endtask
