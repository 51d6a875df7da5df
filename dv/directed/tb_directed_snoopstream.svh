// =============================================================================
// tb_directed_snoopstream.svh : own work and conflicting forwards under SNP streams
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  // A waiting L1 miss or fabric fill is passed by at most 25 snoop passes. The
  // stream offers one Inv per cycle, or nine in ten cycles, and each Inv of a
  // line not held makes one lookup pass, so one wait lasts at most
  // 25 * 10 / per_ten cycles (25 or 28). The same bound is taken for an L1
  // victim, a clean-copy push and an ownership request. 40 cycles cover the
  // miss path, the home round trip and the commit without the stream.
  localparam int unsigned StarvePasses     = 25;
  localparam int unsigned StarveAllowance  = 40;
  localparam int unsigned StarveLead       = 40;
  localparam int unsigned StarveLeadSpread = 15;
  localparam int unsigned StarveTail       = 30;
  localparam int unsigned StarveSetTag     = 7100;
  localparam int unsigned StarveStreamTag  = 20000;
  localparam int unsigned StarveDrainLimit = 1000;

  // Lines of the conflicting-forward stream
  localparam int unsigned ConflictOwned    = 24;
  localparam int unsigned ConflictRead     = 4;
  localparam int unsigned ConflictRounds   = 8;
  localparam int unsigned ConflictWays     = 8;
  localparam int unsigned ConflictLoadsMin = 6;
  localparam int unsigned ConflictLoadsMax = 15;
  localparam int unsigned ConflictOwnedTag = 9000;
  localparam int unsigned ConflictNewTag   = 12000;

  typedef enum int {
    StarveVictimDirty,
    StarveVictimStored,
    StarveVictimClean,
    StarvePush,
    StarveOwnership
  } starve_kind_e;

  // Own generator, so a seed gives the same stream under both simulators
  logic [63:0] stream_state;

  function automatic void stream_seed();
    stream_state = 64'h5EED_0000_0000_0001 ^ (64'(seed) << 20);
  endfunction

  function automatic int stream_pick(int low, int high);
    stream_state ^= stream_state << 13;
    stream_state ^= stream_state >> 7;
    stream_state ^= stream_state << 17;
    return low + int'(stream_state[62:32] % 64'(high - low + 1));
  endfunction

  // Line of one L1 set, in one of the L2 sets that map to it
  function automatic line_addr_t line_in(int tag, int l1_set, int slice);
    int slices = L2SetsTest / L1SetsTest;
    return line_addr_t'(tag * L2SetsTest + (slice % slices) * L1SetsTest + l1_set);
  endfunction

  function automatic int l1_set_of(line_addr_t line);
    return int'(line % L1SetsTest);
  endfunction

  // ===========================================================================
  // Port monitors
  // ===========================================================================

  int starve_compack_at [line_addr_t];
  bit starve_watch;
  int starve_valid_cycles;
  int starve_idle_cycles;
  int starve_accepts;

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready && rsp_flit.hdr.msg == MsgCompAck) begin
      starve_compack_at[rsp_flit.hdr.addr] = cycle;
    end
    if (rst_n && starve_watch) begin
      if (snp_valid) starve_valid_cycles++;
      else starve_idle_cycles++;
      if (snp_valid && snp_ready) starve_accepts++;
    end
  end

  function automatic int req_cycle_of(line_addr_t line, msg_e msg, int since);
    foreach (req_log[i]) begin
      if (req_log[i].addr == line && req_log[i].msg == msg && req_log[i].cycle >= since) begin
        return req_log[i].cycle;
      end
    end
    return -1;
  endfunction

  // Stores become visible in program order, so once a committed
  // transactional store to the line is answered every older plain store has
  // been written into the L1. A GetX with its CompAck alone is not enough,
  // because it may answer the ownership request while the drain still waits.
  task automatic store_barrier(line_addr_t line, word_t value);
    command_expect(CmdBegin, CmdOk, 1, "barrier begin");
    store(word_at(line, 7), value, 1'b1);
    command_expect(CmdCommit, CmdOk, 0, "barrier commit");
  endtask

  // ===========================================================================
  // Inv stream
  // ===========================================================================

  bit starve_on;
  bit starve_done;
  int starve_avoid;
  int starve_per_ten;
  int starve_sent;
  bit starve_open [line_addr_t];

  function automatic void starve_collect();
    for (int i = 0; i < rsp_q.size(); ) begin
      message_t m = rsp_q[i];
      if (!starve_open.exists(m.addr)) begin
        i++;
        continue;
      end
      if (m.msg != MsgAck) fail($sformatf("stream Inv of a line not held answered %s", msg_text(m)));
      starve_open.delete(m.addr);
      rsp_q.delete(i);
    end
  endfunction

  // Fresh lines of the L1 sets other than starve_avoid. The queue is topped
  // up to two flits at the falling edge, so SNP stays valid in every cycle,
  // and a skipped top-up leaves exactly one cycle without an Inv.
  task automatic starve_stream();
    int slot  = 0;
    int waited = 0;

    starve_done = 1'b0;
    while (starve_on || starve_open.size() > 0) begin
      @(negedge clk);
      starve_collect();
      if (starve_on && snp_q.size() <= 1) begin
        if (slot % 10 < starve_per_ten) begin
          int         set  = (starve_avoid + 1 + starve_sent % (L1SetsTest - 1)) % L1SetsTest;
          line_addr_t line = line_in(StarveStreamTag + starve_sent, set, starve_sent / 3);
          starve_open[line] = 1'b1;
          void'(send_snp(MsgInv, line, LowerId, '0, 1'b0));
          starve_sent++;
        end
        slot++;
      end
      if (!starve_on && ++waited > int'(StarveDrainLimit)) begin
        hang($sformatf("%0d stream Invs not answered", starve_open.size()));
      end
      tick();
    end
    starve_done = 1'b1;
  endtask

  task automatic starve_begin(int avoid);
    starve_avoid   = avoid;
    starve_sent    = 0;
    starve_on      = 1'b1;
    starve_per_ten = 10;
    if ($test$plusargs("stream_gap")) starve_per_ten = 9;
    note($sformatf("stream of Invs in %0d cycles of 10", starve_per_ten));
    fork
      starve_stream();
    join_none
    tick(StarveLead + stream_pick(0, StarveLeadSpread));
  endtask

  int starve_stopped;

  task automatic starve_end();
    starve_on      = 1'b0;
    starve_stopped = cycle;
    while (!starve_done) tick();
  endtask

  // Stream kept up over the measured window
  function automatic void starve_window_check(int first, int last);
    int window = last - first + 1;
    int idle   = window - (window * starve_per_ten) / 10 + 1;
    note($sformatf("cycles %0d to %0d: SNP valid in %0d, idle in %0d, %0d Invs accepted",
                   first, last, starve_valid_cycles, starve_idle_cycles, starve_accepts));
    if (starve_per_ten == 10 && starve_idle_cycles != 0) begin
      fail($sformatf("stream left SNP idle in %0d cycles of the window", starve_idle_cycles));
    end else if (starve_idle_cycles > idle) begin
      fail($sformatf("stream left SNP idle in %0d cycles of the window, at most %0d planned",
                     starve_idle_cycles, idle));
    end
  endfunction

  // ===========================================================================
  // Own work behind the stream
  // ===========================================================================

  function automatic int starve_wait_cycles();
    return (int'(StarvePasses) * 10 + starve_per_ten - 1) / starve_per_ten;
  endfunction

  function automatic void starve_by(string what, int happened, int start, int limit);
    if (happened < 0) begin
      fail($sformatf("%s: not seen in %0d cycles of the stream, limit %0d", what, cycle - start, limit));
    end else if (happened - start > limit) begin
      fail($sformatf("%s: %0d cycles after the start in %0d, limit %0d", what, happened - start,
                     start, limit));
    end else begin
      note($sformatf("%s: %0d cycles after the start in %0d, limit %0d", what, happened - start,
                     start, limit));
    end
  endfunction

  // Eight lines fill one L1 set, and a load of a ninth line of the set must
  // send its victim to the L2 before its fill installs. The lines are loaded
  // and left E, loaded and then written, or written by store misses.
  task automatic starve_victim(bit dirty, bit by_miss = 1'b0);
    int         set = 1;
    line_addr_t lines [8];
    line_addr_t ninth = line_in(StarveSetTag + 8, set, stream_pick(0, 3));
    int         id;
    int         accepted;
    int         wait_cycles;
    int         deadline;
    int         gets_at;
    word_t      data;
    ld_status_e status;

    for (int k = 0; k < 8; k++) begin
      lines[k] = line_in(StarveSetTag + k, set, k);
      if (!by_miss) fetch_line(lines[k], "line of the set");
      if (dirty) store(word_at(lines[k], 0), {16'h57A4, 16'(k), 32'h1}, 1'b0);
    end
    if (dirty) store_barrier(lines[7], 64'h57A4_0000_0000_0BA7);
    tick(20);

    starve_begin(set);
    wait_cycles = starve_wait_cycles();
    starve_compack_at.delete(ninth);
    issue_load(0, word_at(ninth, 0), 1'b0, id);
    accepted = ld_accept_cycle[0];

    // Miss, fill and victim each wait once
    deadline = accepted + 3 * wait_cycles + int'(StarveAllowance);
    starve_valid_cycles = 0;
    starve_idle_cycles  = 0;
    starve_accepts      = 0;
    starve_watch        = 1'b1;
    while (cycle < deadline) tick();
    starve_watch = 1'b0;
    tick(StarveTail);
    starve_window_check(accepted, deadline);

    gets_at = req_cycle_of(ninth, MsgGetS, accepted);
    starve_by("GetS of the ninth line", gets_at, accepted, wait_cycles + int'(StarveAllowance));
    starve_by("CompAck of the ninth line",
              starve_compack_at.exists(ninth) ? starve_compack_at[ninth] : -1, accepted,
              3 * wait_cycles + int'(StarveAllowance));
    starve_by("load answer of the ninth line", ld_done[0][id] ? ld_cycle[0][id] : -1, accepted,
              3 * wait_cycles + int'(StarveAllowance));

    starve_end();
    wait_load(0, id, data, status);
    tick(4);
    note($sformatf("stream stopped in %0d, GetS in %0d, CompAck in %0d, load answered in %0d",
                   starve_stopped, req_cycle_of(ninth, MsgGetS, accepted),
                   starve_compack_at.exists(ninth) ? starve_compack_at[ninth] : -1, ld_cycle[0][id]));
    if (status != LdOk || data != word_of(memory_of(ninth), 0)) begin
      fail($sformatf("load of the ninth line: %s 0x%0h", status.name(), data));
    end
    for (int k = 0; k < 8; k++) begin
      word_t expected = dirty ? {16'h57A4, 16'(k), 32'h1} : word_of(memory_of(lines[k]), 0);
      load_expect(word_at(lines[k], 0), 1'b0, expected, "line of the full set");
    end
    check_quiet("victim behind the stream");
  endtask

  // A transactional store needs a clean-copy push of its M line, or an
  // ownership request for a line not held, before the COMMIT can be applied
  task automatic starve_commit(bit push);
    int         set   = 2;
    line_addr_t line  = line_in(StarveSetTag + 20 + push, set, 1);
    word_t      plain = 64'h57A4_0000_0000_00A1;
    word_t      value = 64'h57A4_0000_0000_00B2;
    int         stored;
    int         accepted;
    int         wait_cycles;
    int         commit_limit;
    int         deadline;
    int         answered;
    int         getx_at;
    int         ticket;
    cmd_rsp_t   rsp;

    if (push) begin
      store(word_at(line, 0), plain, 1'b0);
      store_barrier(line, 64'h57A4_0000_0000_0BA7);
      tick(20);
    end
    command_expect(CmdBegin, CmdOk, 1, "begin");

    starve_begin(set);
    wait_cycles = starve_wait_cycles();
    store(word_at(line, 0), value, 1'b1);
    stored = st_accept_cycle;
    ticket = cmd_accepted;
    cmd_q.push_back('{op: CmdCommit, code: '0});
    while (cmd_accepted <= ticket) tick();
    accepted = cmd_accept_cycle;

    // A push waits once. An ownership request, its fill and the drain that
    // looks up the L2 again wait once each.
    commit_limit = (push ? 1 : 3) * wait_cycles + int'(StarveAllowance);
    deadline     = accepted + commit_limit;
    starve_valid_cycles = 0;
    starve_idle_cycles  = 0;
    starve_accepts      = 0;
    starve_watch        = 1'b1;
    while (cycle < deadline) tick();
    starve_watch = 1'b0;
    tick(StarveTail);
    starve_window_check(accepted, deadline);

    answered = cmd_rsp_cycle_q.size() > 0 ? cmd_rsp_cycle_q[0] : -1;
    if (!push) begin
      getx_at = req_cycle_of(line, MsgGetX, stored);
      starve_by("GetX of the stored line", getx_at, stored, wait_cycles + int'(StarveAllowance));
    end
    starve_by("COMMIT response", answered, accepted, commit_limit);

    starve_end();
    while (cmd_rsp_q.size() == 0) begin
      tick();
      if (cycle > deadline + int'(ReqTimeout)) hang("COMMIT never answered");
    end
    rsp = cmd_rsp_q.pop_front();
    if (push) begin
      note($sformatf("stream stopped in %0d, COMMIT answered in %0d", starve_stopped, cmd_rsp_cycle_q[0]));
    end else begin
      note($sformatf("stream stopped in %0d, COMMIT answered in %0d, GetX of the line in %0d",
                     starve_stopped, cmd_rsp_cycle_q[0], req_cycle_of(line, MsgGetX, stored)));
    end
    void'(cmd_rsp_cycle_q.pop_front());
    if (rsp.status != CmdOk || rsp.depth != 0) begin
      fail($sformatf("COMMIT answered %s depth %0d", rsp.status.name(), rsp.depth));
    end
    load_expect(word_at(line, 0), 1'b0, value, "committed store");
    check_quiet(push ? "push behind the stream" : "ownership behind the stream");
  endtask

  task automatic snoop_stream_starve(starve_kind_e kind);
    stream_seed();
    case (kind)
      StarveVictimDirty: starve_victim(1'b1);
      StarveVictimStored: starve_victim(1'b1, 1'b1);
      StarveVictimClean: starve_victim(1'b0);
      StarvePush:        starve_commit(1'b1);
      default:           starve_commit(1'b0);
    endcase
  endtask

  // ===========================================================================
  // Conflicting forward among data answers and L1 fills
  // ===========================================================================

  int         cf_held [];
  int         cf_loads_open;
  int         cf_loads_target;
  int         cf_new_count;
  bit         cf_loader_on;
  int         cf_delay_max;
  mesi_e      cf_state   [line_addr_t];
  line_data_t cf_value   [line_addr_t];
  int         cf_fill_due [line_addr_t];
  line_addr_t cf_hold_line;
  bit         cf_hold_asked;
  int         cf_worst;
  int         cf_late;
  int         cf_timed;
  int         cf_same_set;
  int         cf_in_flight;

  // Data flits of new lines, as cycle and line
  int         cf_dat_cycle [$];
  line_addr_t cf_dat_line  [$];

  always @(posedge clk) begin
    if (rst_n && cf_loader_on && dat_valid && dat_ready && dat_flit.hdr.msg == MsgData) begin
      cf_dat_cycle.push_back(cycle);
      cf_dat_line.push_back(dat_flit.hdr.addr);
    end
  end

  // Fill of the L2 set of the forward just ahead, accepted on DAT from four
  // cycles before that forward to the cycle after it
  function automatic bit cf_fill_near(line_addr_t ahead, int ahead_cycle);
    foreach (cf_dat_cycle[i]) begin
      if (cf_dat_line[i] % L2SetsTest == ahead % L2SetsTest
          && cf_dat_cycle[i] >= ahead_cycle - 4 && cf_dat_cycle[i] <= ahead_cycle + 1) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int cf_fills_between(int first, int last);
    int count = 0;
    foreach (cf_dat_cycle[i]) count += (cf_dat_cycle[i] >= first && cf_dat_cycle[i] <= last);
    return count;
  endfunction

  // New lines are answered Data E after a random delay, so L1 fills keep
  // arriving while the forwards are in flight
  task automatic cf_server();
    message_t m;
    while (cf_loader_on || cf_loads_open > 0 || cf_fill_due.size() > 0 || script_req_q.size() > 0) begin
      tick();
      while (script_req_q.size() > 0) begin
        m = script_req_q.pop_front();
        if (m.msg != MsgGetS) fail($sformatf("new line requested by %s", msg_text(m)));
        if (m.addr == cf_hold_line) cf_hold_asked = 1'b1;
        else cf_fill_due[m.addr] = cycle + stream_pick(0, cf_delay_max);
      end
      foreach (cf_fill_due[line]) begin
        if (cf_fill_due[line] <= cycle) begin
          send_data(line, MesiE, memory_of(line));
          cf_fill_due.delete(line);
          break;
        end
      end
    end
  endtask

  // Plain load of a new line, checked when it is answered
  task automatic cf_load(int port, int set, int slice, output line_addr_t line);
    int id;
    line = line_in(ConflictNewTag + cf_new_count, set, slice);
    cf_new_count++;
    cf_held[set]++;
    cf_loads_open++;
    scripted[line] = 1'b1;
    issue_load(port, word_at(line, 0), 1'b0, id);
    fork
      begin
        word_t      data;
        ld_status_e status;
        line_addr_t loaded = line;
        int         on     = port;
        int         ticket = id;
        wait_load(on, ticket, data, status);
        if (status != LdOk || data != word_of(memory_of(loaded), 0)) begin
          fail($sformatf("load of new line 0x%0h: %s 0x%0h", loaded, status.name(), data));
        end
        cf_state[loaded] = MesiE;
        cf_value[loaded] = memory_of(loaded);
        cf_loads_open--;
      end
    join_none
  endtask

  // The L1 sets are never overfilled, so no line of the transaction is
  // evicted before its forward
  task automatic cf_loader(int port);
    int sets [$];
    while (cf_loader_on) begin
      sets.delete();
      @(negedge clk);
      for (int s = 0; s < L1SetsTest; s++) begin
        if (cf_held[s] < int'(ConflictWays)) sets.push_back(s);
      end
      if (sets.size() == 0 || cf_loads_open >= cf_loads_target) continue;
      begin
        line_addr_t line;
        cf_load(port, sets[stream_pick(0, sets.size() - 1)], stream_pick(0, 3), line);
      end
    end
  endtask

  // Every line left in the L1 is taken by the home, FwdGetX for E and M and
  // Inv for S, so the next round starts with empty sets
  task automatic cf_clear(int round);
    line_addr_t lines [$];
    message_t   answer;

    foreach (cf_state[line]) begin
      lines.push_back(line);
      void'(send_snp(cf_state[line] == MesiS ? MsgInv : MsgFwdGetX, line, HigherId, '0, 1'b0));
    end
    foreach (lines[i]) begin
      line_addr_t line = lines[i];
      expect_rsp(line, answer);
      if (cf_state[line] == MesiS) begin
        if (answer.msg != MsgAck) fail($sformatf("round %0d: Inv of an S line answered %s", round, msg_text(answer)));
        home_after_snoop(answer, MsgInv);
      end else begin
        if (answer.msg != MsgAckData || answer.state != cf_state[line] || answer.data != cf_value[line]) begin
          fail($sformatf("round %0d: FwdGetX of a line held %s answered %s", round,
                         cf_state[line].name(), msg_text(answer)));
        end
        home_after_snoop(answer, MsgFwdGetX);
      end
      cf_state.delete(line);
      cf_value.delete(line);
    end
    foreach (cf_held[s]) cf_held[s] = 0;
  endtask

  task automatic cf_round(int round);
    line_addr_t owned [ConflictOwned];
    line_addr_t order [$];
    msg_e       kinds [$];
    int         numbers [$];
    int         position;
    int         target;
    int         lead;
    bit         seen;
    abort_cause_e cause;
    message_t   answer;

    // Plain stores make the lines M, six in each L1 set of the test size
    cf_held = new[L1SetsTest];
    foreach (cf_held[s]) cf_held[s] = 0;
    for (int k = 0; k < int'(ConflictOwned); k++) begin
      word_t stored = {16'hCF57, 8'(round), 8'(k), 32'h1};
      int    set    = k % L1SetsTest;
      owned[k] = line_in(ConflictOwnedTag + 32 * round + k, set, k / L1SetsTest);
      store(word_at(owned[k], 0), stored, 1'b0);
      cf_state[owned[k]] = MesiM;
      cf_value[owned[k]] = with_word(memory_of(owned[k]), 0, stored);
      cf_held[set]++;
    end
    store_barrier(owned[ConflictOwned-1], 64'hCF57_0000_0000_0BA7);
    cf_value[owned[ConflictOwned-1]] = with_word(cf_value[owned[ConflictOwned-1]], 7, 64'hCF57_0000_0000_0BA7);
    tick(20);

    // The transaction reads one line of each L1 set
    command_expect(CmdBegin, CmdOk, 1, "begin");
    for (int k = 0; k < int'(ConflictRead); k++) begin
      load_expect(word_at(owned[k], 1), 1'b1, word_of(cf_value[owned[k]], 1), "read set");
    end

    // Forwards of the other lines in random order, FwdGetX or FwdGetS, with
    // the plain FwdGetX of one read-set line among them
    for (int k = int'(ConflictRead); k < int'(ConflictOwned); k++) begin
      order.insert(stream_pick(0, order.size()), owned[k]);
    end
    foreach (order[i]) kinds.push_back(stream_pick(0, 1) ? MsgFwdGetX : MsgFwdGetS);
    target   = stream_pick(0, ConflictRead - 1);
    position = stream_pick(1, order.size());
    order.insert(position, owned[target]);
    kinds.insert(position, MsgFwdGetX);

    // Loads of new lines, then the burst after a random lead
    cf_loads_target = stream_pick(ConflictLoadsMin, ConflictLoadsMax);
    cf_delay_max    = stream_pick(0, 24);
    lead            = stream_pick(0, 24);
    cf_loader_on    = 1'b1;
    cf_hold_asked   = 1'b0;
    cf_hold_line    = '1;
    fork
      cf_server();
    join_none

    // The fill of one new line in the L2 set of the forward ahead of the
    // conflicting one is held until that forward is near acceptance
    begin
      line_addr_t ahead = order[position - 1];
      line_addr_t line;
      cf_hold_line = line_in(ConflictNewTag + cf_new_count, l1_set_of(ahead),
                             int'(ahead % L2SetsTest) / L1SetsTest);
      cf_load(0, l1_set_of(ahead), int'(ahead % L2SetsTest) / L1SetsTest, line);
    end
    fork
      cf_loader(0);
      cf_loader(1);
    join_none
    tick(lead);
    foreach (order[i]) numbers.push_back(send_snp(kinds[i], order[i], HigherId, '0, 1'b0));
    fork
      begin
        int back  = stream_pick(0, position - 1 < 2 ? position - 1 : 2);
        int delay = stream_pick(0, 2);
        while (snp_accept_q.size() <= numbers[position - 1 - back]) tick();
        tick(delay);
        while (!cf_hold_asked) tick();
        cf_fill_due[cf_hold_line] = cycle;
      end
    join_none

    // Answers in the order sent. The FwdGetX answers free L1 ways for more
    // new lines.
    foreach (order[i]) begin
      line_addr_t line = order[i];
      int         accepted;
      int         latency;
      wait_snp_accepted(numbers[i], accepted);
      expect_rsp(line, answer);
      latency = answer.cycle - accepted;
      if (answer.msg != MsgAckData || answer.state != MesiM || answer.data != cf_value[line]) begin
        fail($sformatf("round %0d: %s of M line 0x%0h answered %s, word 0 0x%0h, expected AckData M word 0 0x%0h",
                       round, kinds[i].name(), line, msg_text(answer), word_of(answer.data, 0),
                       word_of(cf_value[line], 0)));
      end
      home_after_snoop(answer, kinds[i]);
      if (kinds[i] == MsgFwdGetX) begin
        cf_held[l1_set_of(line)]--;
        cf_state.delete(line);
        cf_value.delete(line);
      end else begin
        cf_state[line] = MesiS;
      end
      if (i == position) begin
        bit near   = 1'b0;
        int flight = cf_fills_between(accepted, answer.cycle);
        if (i > 0) near = cf_fill_near(order[i-1], snp_accept_q[numbers[i-1]]);
        cf_timed++;
        cf_same_set  += near;
        cf_in_flight += (flight > 0);
        if (latency > cf_worst) cf_worst = latency;
        note($sformatf("round %0d: conflicting FwdGetX of read-set line 0x%0h, forward %0d of %0d, accepted in %0d, first RSP flit in %0d, %0d cycles (limit %0d), %0d loads kept open, fill delay up to %0d, fill of the L2 set ahead %0d, %0d Data flits in flight",
                       round, line, position, order.size(), accepted, answer.cycle, latency,
                       SnoopLimit, cf_loads_target, cf_delay_max, near, flight));
        if (latency > int'(SnoopLimit)) begin
          cf_late++;
          fail($sformatf("round %0d: conflicting FwdGetX of read-set line 0x%0h accepted in %0d, first RSP flit in %0d, %0d cycles after acceptance, limit %0d",
                         round, line, accepted, answer.cycle, latency, SnoopLimit));
        end
      end
    end

    // One abort, by the plain writer
    wait_restart(ReqTimeout, seen, cause);
    if (!seen) fail($sformatf("round %0d: no restart after the conflicting forward", round));
    else if (cause != CauseConflictNtx) begin
      fail($sformatf("round %0d: restart cause %s, expected CauseConflictNtx", round, cause.name()));
    end

    cf_loader_on = 1'b0;
    while (cf_loads_open > 0 || cf_fill_due.size() > 0) tick();
    tick(4);
    cf_clear(round);
    expect_no_restart($sformatf("round %0d", round), 20);
    check_quiet($sformatf("round %0d", round));
  endtask

  task automatic snoop_stream_conflict_latency();
    int rounds = ConflictRounds;
    void'($value$plusargs("rounds=%d", rounds));
    stream_seed();
    cf_worst     = 0;
    cf_late      = 0;
    cf_timed     = 0;
    cf_new_count = 0;

    // The limit is measured with RSP always ready
    rsp_stall_percent = 0;
    rsp_hold          = 1'b0;

    cf_same_set  = 0;
    cf_in_flight = 0;
    for (int round = 0; round < rounds; round++) begin
      cf_dat_cycle.delete();
      cf_dat_line.delete();
      cf_round(round);
    end
    $display("snoop_stream_conflict_latency: %0d conflicting forwards timed, worst %0d cycles (limit %0d), %0d late",
             cf_timed, cf_worst, SnoopLimit, cf_late);
    $display("snoop_stream_conflict_latency: %0d behind a fill of the L2 set of the forward ahead, %0d with Data flits in flight",
             cf_same_set, cf_in_flight);
    if (cf_in_flight == 0) fail("no L1 fill arrived while a conflicting forward was in flight");
    if (cf_same_set == 0) fail("no fill of the L2 set of the forward ahead arrived with it");
    if (cf_timed != rounds) fail($sformatf("%0d conflicting forwards timed, expected %0d", cf_timed, rounds));
  endtask
