// =============================================================================
// tb_top_wide.svh : capacity aborts under traffic and several waiting Puts
// =============================================================================

  // ===========================================================================
  // Shared helpers
  // ===========================================================================

  // Plain loads and stores of the shared pool on the given cores, with short gaps
  task automatic wide_plain_traffic(int cores[$], int unsigned ops_per_core);
    foreach (cores[i]) begin
      for (int unsigned n = 0; n < ops_per_core; n++) begin
        automatic int unsigned choice = $urandom_range(99, 0);
        automatic word_addr_t  addr   = pool_word($urandom_range(15, 0), $urandom_range(6, 0));
        if (choice < 45) push_load(cores[i], addr, 1'b0, -1);
        else if (choice < 85) push_store(cores[i], addr, unique_data(cores[i], n));
        else if (choice < 95) begin
          push_store(cores[i], addr, unique_data(cores[i], n), byte_mask_t'($urandom_range(255, 1)));
        end else push_idle(cores[i], $urandom_range(20, 1));
      end
      push_wait(cores[i]);
    end
  endtask

  // REQ and DAT transfers of the traffic cores from the aborting BEGIN to the restart
  bit                  wide_traffic_window;
  logic [NumCores-1:0] wide_traffic_cores;
  int                  wide_traffic_core;
  int unsigned         wide_traffic_flits;

  always @(posedge clk) begin
    if (rst_n && wide_traffic_window) begin
      for (int core = 0; core < NumCores; core++) begin
        if (!wide_traffic_cores[core]) continue;
        if (req_valid[core] && req_ready[core]) wide_traffic_flits++;
        if (dat_valid[core] && dat_ready[core]) wide_traffic_flits++;
      end
      if (restart_valid[wide_traffic_core]) wide_traffic_window = 0;
    end
  end

  function automatic void wide_expect_prediction(int core, int unsigned predicted,
                                                 int unsigned taken, string what);
    $display("RESULT %s: %0d capacity aborts predicted by the conflict model on core %0d, %0d restarted with a capacity cause",
             what, cru_of(core).capacity_predicted - predicted, core,
             cru_of(core).capacity_taken - taken);
    if (cru_of(core).capacity_predicted == predicted) begin
      fail($sformatf("%s: the conflict model predicted no capacity abort", what));
    end
    if (cru_of(core).capacity_taken == taken) begin
      fail($sformatf("%s: no predicted capacity abort restarted with a capacity cause", what));
    end
  endfunction

  // ===========================================================================
  // L2 capacity abort that the conflict model predicts
  // ===========================================================================

  // Every transactional load is answered before the last store is offered, so
  // the model holds twelve certain read-set lines and five write-set lines of
  // one L2 set when the seventeenth line arrives
  task automatic test_capacity_l2_sure();
    string              name    = "capacity_l2_sure";
    localparam int      Core    = 0;
    localparam int      Reader  = 1;
    localparam int      Set     = 6;
    localparam int      Loads   = 12;
    word_addr_t         words[L2Ways + 1];
    word_t              exact[word_addr_t];
    tally_t             baseline;
    int unsigned        predicted;
    int unsigned        taken;

    foreach (words[n]) words[n] = l2_set_word(Set, n);
    status_watch     = 1;
    last_abort_early = 1;

    // Sixteen lines of the set, then a seventeenth
    baseline  = tally(Core);
    predicted = cru_of(Core).capacity_predicted;
    taken     = cru_of(Core).capacity_taken;
    start_poll(Core, CauseL2Capacity);
    hold_restart[Core] = 1;
    push_cmd(Core, CmdBegin);
    for (int n = 0; n < Loads; n++) push_expect_load(Core, words[n], init_word(words[n]), 1'b1, 1);
    for (int n = Loads; n < L2Ways; n++) push_store(Core, words[n], capacity_data(5, n), '1, 1'b1);
    push_wait(Core);
    push_apb_read(Core, RegStatus);
    push_store(Core, words[L2Ways], capacity_data(5, L2Ways), '1, 1'b1);
    push_polls(Core, PollReads);
    push_cmd(Core, CmdCommit);
    push_idle(Core, 20);
    push_apb_read(Core, RegStatus);
    push_apb_read(Core, RegLastAbort);
    wait_idle();
    if (!restart_valid[Core]) fail($sformatf("%s: restart not raised after the seventeenth line", name));
    hold_restart[Core] = 0;
    wait_cycles(20);
    check_poll(name);
    expect_aborted(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, CauseL2Capacity, name);
    expect_last_abort(Core, CauseL2Capacity, name);
    read_abort_registers(Core, CauseL2Capacity);
    wide_expect_prediction(Core, predicted, taken, name);

    // None of the five aborted stores is seen
    for (int n = Loads; n <= L2Ways; n++) begin
      push_expect_load(Core, words[n], init_word(words[n]), 1'b0, 1);
      push_expect_load(Reader, words[n], init_word(words[n]), 1'b0, 1);
    end
    wait_idle();

    // Sixteen lines fit the ways and commit after the restart
    baseline = tally(Core);
    push_cmd(Core, CmdBegin);
    for (int n = 0; n < Loads; n++) push_expect_load(Core, words[n], init_word(words[n]), 1'b1, 1);
    for (int n = Loads; n < L2Ways; n++) push_store(Core, words[n], capacity_data(6, n), '1, 1'b1);
    push_apb_read(Core, RegStatus);
    push_cmd(Core, CmdCommit);
    wait_idle();
    expect_committed(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, {name, " after restart"});
    for (int n = Loads; n < L2Ways; n++) exact[words[n]] = capacity_data(6, n);
    exact[words[L2Ways]] = init_word(words[L2Ways]);
    check_final_memory(exact);
    check_counters(Core);
    wait_idle();
    report_status_reads();
  endtask

  // ===========================================================================
  // L1 capacity abort beside plain traffic
  // ===========================================================================

  task automatic test_capacity_l1_busy();
    string              name   = "capacity_l1_busy";
    localparam int      Core   = 0;
    localparam int      Reader = 1;
    localparam int      Set    = 3;
    int                 traffic[$] = '{3, 4, 5};
    word_addr_t         words[L1Ways + 1];
    word_addr_t         others[2];
    word_t              exact[word_addr_t];
    tally_t             baseline;
    int unsigned        predicted;
    int unsigned        taken;

    foreach (words[n]) words[n] = l1_set_word(Set, n);
    foreach (others[n]) others[n] = l1_set_word(0, n);
    status_watch        = 1;
    last_abort_early    = 1;
    wide_traffic_cores  = '0;
    foreach (traffic[i]) wide_traffic_cores[traffic[i]] = 1'b1;
    wide_traffic_core   = Core;

    // Eight lines of one set commit
    wide_plain_traffic(traffic, 25);
    baseline = tally(Core);
    push_cmd(Core, CmdBegin);
    for (int n = 0; n < L1Ways; n++) push_store(Core, words[n], capacity_data(7, n), '1, 1'b1);
    push_wait(Core);
    push_apb_read(Core, RegStatus);
    push_cmd(Core, CmdCommit);
    wait_idle();
    expect_committed(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, {name, " eight lines"});

    // A ninth line aborts while the other cores keep missing
    wide_plain_traffic(traffic, 50);
    baseline  = tally(Core);
    predicted = cru_of(Core).capacity_predicted;
    taken     = cru_of(Core).capacity_taken;
    wide_traffic_flits  = 0;
    wide_traffic_window = 1;
    start_poll(Core, CauseL1Capacity);
    hold_restart[Core] = 1;
    push_cmd(Core, CmdBegin);
    push_apb_read(Core, RegStatus);
    for (int n = 0; n <= L1Ways; n++) push_store(Core, words[n], capacity_data(8, n), '1, 1'b1);
    push_polls(Core, PollReads);
    push_cmd(Core, CmdCommit);
    push_idle(Core, 20);
    push_apb_read(Core, RegStatus);
    push_apb_read(Core, RegLastAbort);
    wait_idle();
    if (!restart_valid[Core]) fail($sformatf("%s: restart not raised after the ninth line", name));
    hold_restart[Core] = 0;
    wait_cycles(20);
    wide_traffic_window = 0;
    check_poll(name);
    expect_aborted(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, CauseL1Capacity, name);
    expect_last_abort(Core, CauseL1Capacity, name);
    read_abort_registers(Core, CauseL1Capacity);
    wide_expect_prediction(Core, predicted, taken, name);
    $display("RESULT %s: %0d REQ and DAT flits of cores %0d, %0d and %0d between the aborted BEGIN and its restart",
             name, wide_traffic_flits, traffic[0], traffic[1], traffic[2]);
    if (wide_traffic_flits == 0) fail($sformatf("%s: no traffic of the other cores met the abort", name));

    // The aborted stores are seen by neither core
    for (int n = 0; n <= L1Ways; n++) begin
      automatic word_t kept = (n < L1Ways) ? capacity_data(7, n) : init_word(words[n]);
      push_expect_load(Core, words[n], kept, 1'b0, 1);
      push_expect_load(Reader, words[n], kept, 1'b0, 1);
    end
    wait_idle();

    // Eight lines of the set, one of them the ninth, and two reads of another set commit
    wide_plain_traffic(traffic, 25);
    baseline = tally(Core);
    push_cmd(Core, CmdBegin);
    foreach (others[n]) push_expect_load(Core, others[n], init_word(others[n]), 1'b1, 1);
    for (int n = 1; n <= L1Ways; n++) push_store(Core, words[n], capacity_data(9, n), '1, 1'b1);
    push_apb_read(Core, RegStatus);
    push_cmd(Core, CmdCommit);
    wait_idle();
    expect_committed(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, {name, " after restart"});
    exact[words[0]] = capacity_data(7, 0);
    for (int n = 1; n <= L1Ways; n++) exact[words[n]] = capacity_data(9, n);
    check_final_memory(exact);
    check_counters(Core);
    wait_idle();
    report_status_reads();
  endtask

  // ===========================================================================
  // Several waiting Puts
  // ===========================================================================

  localparam int unsigned WideFills     = 3;
  localparam int          WideReaderA   = 6;
  localparam int          WideWriterA   = 11;
  localparam int          WideWriterB   = 7;
  localparam int          WideReaderC   = 8;

  typedef struct {
    msg_e            kind;
    int unsigned     count;
    longint unsigned sent;
    longint unsigned acked;
    line_data_t      data;
    line_data_t      expected;
  } wide_put_t;

  bit              wide_put_watch;
  int unsigned     wide_fill_requests;
  int unsigned     wide_other_requests;
  int unsigned     wide_puts_sent;
  line_addr_t      wide_victims[$];
  wide_put_t       wide_puts[line_addr_t];
  put_meeting_t    wide_meetings[line_addr_t][$];

  function automatic bit wide_fill_line(line_addr_t line);
    for (int n = 16; n < 16 + WideFills; n++) if (line == put_line(n)) return 1;
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && wide_put_watch) begin
      automatic fab_flit_t req = req_flit[PutOwner];
      automatic fab_flit_t snp = snp_flit[PutOwner];
      automatic fab_flit_t rsp = rsp_flit[PutOwner];
      automatic fab_flit_t dat = dat_flit[PutOwner];

      // Requests and Puts of the owner, counted once per message
      if (req_valid[PutOwner] && req_ready[PutOwner]) begin
        if (req.hdr.msg inside {MsgPutM, MsgPutE}) begin
          if (!wide_puts.exists(req.hdr.addr)) begin
            automatic wide_put_t entry;
            entry.kind  = req.hdr.msg;
            entry.count = 0;
            entry.sent  = 0;
            entry.acked = 0;
            entry.data  = '0;
            wide_puts[req.hdr.addr] = entry;
            wide_victims.push_back(req.hdr.addr);
          end
          wide_puts[req.hdr.addr].data[req.hdr.beat*BeatWidth+:BeatWidth] = req.data;
          if (!two_flit(req.hdr.msg) || req.hdr.beat) begin
            wide_puts[req.hdr.addr].count++;
            wide_puts[req.hdr.addr].sent = cycle;
            wide_puts_sent++;
          end
        end else if (req.hdr.msg == MsgGetS && wide_fill_line(req.hdr.addr)) begin
          wide_fill_requests++;
        end else begin
          wide_other_requests++;
        end
      end

      // Snoops of a line with a Put and their answers
      if (snp_valid[PutOwner] && snp_ready[PutOwner] && wide_puts.exists(snp.hdr.addr)) begin
        automatic put_meeting_t meeting;
        meeting.snoop    = snp.hdr.msg;
        meeting.accepted = cycle;
        meeting.answered = 0;
        meeting.complete = 0;
        wide_meetings[snp.hdr.addr].push_back(meeting);
      end
      if (rsp_valid[PutOwner] && rsp_ready[PutOwner] && rsp.hdr.msg != MsgCompAck
          && wide_meetings.exists(rsp.hdr.addr)) begin
        automatic int index = -1;
        foreach (wide_meetings[rsp.hdr.addr][i]) begin
          if (rsp.hdr.beat && wide_meetings[rsp.hdr.addr][i].answered
              && !wide_meetings[rsp.hdr.addr][i].complete) index = i;
          if (!rsp.hdr.beat && index < 0 && !wide_meetings[rsp.hdr.addr][i].answered) index = i;
        end
        if (index < 0) begin
          fail($sformatf("put_several: %s %h beat %0d from core %0d answers no SNP message",
                         rsp.hdr.msg.name(), rsp.hdr.addr, rsp.hdr.beat, PutOwner));
        end else if (!rsp.hdr.beat) begin
          wide_meetings[rsp.hdr.addr][index].answered     = 1;
          wide_meetings[rsp.hdr.addr][index].complete     = !two_flit(rsp.hdr.msg);
          wide_meetings[rsp.hdr.addr][index].answer       = rsp.hdr.msg;
          wide_meetings[rsp.hdr.addr][index].state        = rsp.hdr.state;
          wide_meetings[rsp.hdr.addr][index].answer_cycle = cycle;
          wide_meetings[rsp.hdr.addr][index].put_sent     = wide_puts[rsp.hdr.addr].sent;
          wide_meetings[rsp.hdr.addr][index].put_acked    = wide_puts[rsp.hdr.addr].acked;
          wide_meetings[rsp.hdr.addr][index].data         = '0;
          wide_meetings[rsp.hdr.addr][index].data[BeatWidth-1:0] = rsp.data;
        end else begin
          wide_meetings[rsp.hdr.addr][index].data[LineWidth-1:BeatWidth] = rsp.data;
          wide_meetings[rsp.hdr.addr][index].complete = 1;
        end
      end

      if (dat_valid[PutOwner] && dat_ready[PutOwner] && dat.hdr.msg == MsgPutAck
          && wide_puts.exists(dat.hdr.addr)) begin
        wide_puts[dat.hdr.addr].acked = cycle;
      end
    end
  end

  function automatic int unsigned wide_answered(line_addr_t line);
    int unsigned count = 0;
    if (!wide_meetings.exists(line)) return 0;
    foreach (wide_meetings[line][i]) if (wide_meetings[line][i].complete) count++;
    return count;
  endfunction

  // Lets every hold go after a failure, so the run can end
  task automatic wide_put_give_up(string why);
    fail($sformatf("put_several: %s", why));
    release u_net.gen_core[PutOwner].u_dat.in_ready_o;
    u_home.put_hold[PutOwner] = 0;
    wide_put_watch = 0;
  endtask

  // Waits up to PutWaitLimit cycles for count answers of a victim
  task automatic wide_wait_answers(line_addr_t line, int unsigned count, output bit ok);
    ok = 0;
    for (int unsigned waited = 0; wide_answered(line) < count; waited++) begin
      if (waited == PutWaitLimit) begin
        wide_put_give_up($sformatf("%0d of %0d answers for %h within %0d cycles while its %s waits",
                                   wide_answered(line), count, line, PutWaitLimit,
                                   wide_puts[line].kind.name()));
        return;
      end
      @(posedge clk);
    end
    ok = 1;
  endtask

  // One answer against Section 6.6: AckData of the buffered line in the state
  // of its Put for a forward, Ack for an Inv, both before the PutAck and after
  // the Put had reached the home
  function automatic void wide_check_meeting(line_addr_t line, int index, msg_e snoop);
    put_meeting_t meeting  = wide_meetings[line][index];
    wide_put_t    put      = wide_puts[line];
    msg_e         answer   = (snoop == MsgInv) ? MsgAck : MsgAckData;
    mesi_e        state    = (snoop == MsgInv) ? MesiI : (put.kind == MsgPutM) ? MesiM : MesiE;
    line_data_t   expected = (snoop == MsgInv) ? '0 : put.expected;

    $display("RESULT put_several: %s %h accepted at %0d answered %s %s at %0d, its %s sent at %0d",
             meeting.snoop.name(), line, meeting.accepted, meeting.answer.name(),
             meeting.state.name(), meeting.answer_cycle, put.kind.name(), meeting.put_sent);
    if (meeting.snoop != snoop) begin
      fail($sformatf("put_several: SNP %0d of %h is a %s, expected a %s", index, line,
                     meeting.snoop.name(), snoop.name()));
      return;
    end
    if (meeting.answer != answer || meeting.state != state || meeting.data != expected) begin
      fail($sformatf("put_several: %s of %h meeting a waiting %s answered %s %s, expected %s %s, data %s",
                     snoop.name(), line, put.kind.name(), meeting.answer.name(),
                     meeting.state.name(), answer.name(), state.name(),
                     (meeting.data == expected) ? "as expected" : "not the buffered line"));
    end
    if (meeting.put_acked != 0) begin
      fail($sformatf("put_several: the PutAck of %h reached the core before the answer to its %s",
                     line, snoop.name()));
    end
    if (meeting.put_sent == 0 || meeting.put_sent >= meeting.accepted) begin
      fail($sformatf("put_several: the %s of %h had not left REQ when the %s was accepted at %0d",
                     put.kind.name(), line, snoop.name(), meeting.accepted));
    end
  endfunction

  // Core 2 fills one L2 set with 16 written lines and loads three more at
  // once, inside a transaction on lines of other sets. The fills of the three
  // are held on DAT until their GetS have all left, because the home holds
  // every REQ message behind the first Put. Three cores then take the victims
  // while the Puts wait, and the transaction commits before they are served.
  task automatic test_put_several();
    string            name  = "put_several";
    localparam int    Owner = PutOwner;
    word_addr_t       tx_lines[3];
    word_t            exact[word_addr_t];
    line_addr_t       victim[WideFills];
    tally_t           baseline;
    int unsigned      answers;
    bit               ok;

    tx_lines[0] = private_word(Owner, 0);
    tx_lines[1] = private_word(Owner, 16);
    tx_lines[2] = private_word(Owner, 24);

    // Sixteen dirty lines of the set and three owned lines of other sets
    for (int n = 0; n < 16; n++) push_store(Owner, put_word(put_line(n), n % 8), unique_data(Owner, n));
    foreach (tx_lines[i]) push_store(Owner, tx_lines[i], unique_data(Owner, 200 + i));
    put_store_visible(Owner, put_word(put_line(0), 7), unique_data(Owner, 100));
    push_wait(Owner);
    wait_idle();

    // Three fills of the set requested together inside the transaction
    wide_put_watch      = 1;
    wide_fill_requests  = 0;
    wide_other_requests = 0;
    wide_puts_sent      = 0;
    wide_victims.delete();
    wide_puts.delete();
    wide_meetings.delete();
    u_home.put_hold[Owner] = 1;
    force u_net.gen_core[Owner].u_dat.in_ready_o = 1'b0;
    baseline = tally(Owner);
    push_cmd(Owner, CmdBegin);
    foreach (tx_lines[i]) begin
      push_expect_load(Owner, tx_lines[i] + 1, init_word(tx_lines[i] + 1), 1'b1, 1);
    end
    for (int n = 16; n < 16 + WideFills; n++) push_load(Owner, put_word(put_line(n), 0), 1'b0, -1);
    foreach (tx_lines[i]) push_store(Owner, tx_lines[i] + 2, unique_data(Owner, 300 + i), '1, 1'b1);
    for (int unsigned waited = 0; wide_fill_requests < WideFills; waited++) begin
      if (waited == PutWaitLimit) begin
        wide_put_give_up($sformatf("%0d of %0d GetS of the set left REQ with their fills held",
                                   wide_fill_requests, WideFills));
        return;
      end
      @(posedge clk);
    end
    release u_net.gen_core[Owner].u_dat.in_ready_o;

    // Each fill evicts one line of the set, whose Put the home holds
    for (int unsigned waited = 0; u_home.put_parked[Owner].size() < WideFills; waited++) begin
      if (waited == PutWaitLimit) begin
        wide_put_give_up($sformatf("%0d Puts sent and %0d REQ messages held by the home after %0d fills",
                                   wide_puts_sent, u_home.put_parked[Owner].size(), WideFills));
        return;
      end
      @(posedge clk);
    end
    wait_cycles(10);
    if (wide_victims.size() != WideFills || u_home.put_parked[Owner].size() != WideFills
        || wide_other_requests != 0) begin
      wide_put_give_up($sformatf("%0d Puts of %0d lines, %0d other requests and %0d held messages, expected one Put for each of %0d fills",
                                 wide_puts_sent, wide_victims.size(), wide_other_requests,
                                 u_home.put_parked[Owner].size(), WideFills));
      return;
    end
    foreach (wide_victims[i]) begin
      automatic bit in_set = 0;
      for (int n = 0; n < 16 + WideFills; n++) if (put_line(n) == wide_victims[i]) in_set = 1;
      if (!in_set) begin
        wide_put_give_up($sformatf("%s of %h, a line outside the set", wide_puts[wide_victims[i]].kind.name(),
                                   wide_victims[i]));
        return;
      end
      victim[i] = wide_victims[i];
      wide_puts[victim[i]].expected = put_logged_line(victim[i]);
    end

    // Forwards of every victim from three cores, then an Inv of the first
    push_expect_load(WideReaderA, put_word(victim[0], 0), wide_puts[victim[0]].expected[WordWidth-1:0],
                     1'b0, 1);
    put_store_visible(WideWriterB, put_word(victim[1], 1), unique_data(WideWriterB, 1));
    push_expect_load(WideReaderC, put_word(victim[2], 2),
                     wide_puts[victim[2]].expected[2*WordWidth+:WordWidth], 1'b0, 1);
    wide_wait_answers(victim[0], 1, ok);
    if (!ok) return;
    put_store_visible(WideWriterA, put_word(victim[0], 3), unique_data(WideWriterA, 3));
    wide_wait_answers(victim[0], 2, ok);
    if (!ok) return;
    wide_wait_answers(victim[1], 1, ok);
    if (!ok) return;
    wide_wait_answers(victim[2], 1, ok);
    if (!ok) return;
    wide_check_meeting(victim[0], 0, MsgFwdGetS);
    wide_check_meeting(victim[0], 1, MsgInv);
    wide_check_meeting(victim[1], 0, MsgFwdGetX);
    wide_check_meeting(victim[2], 0, MsgFwdGetS);

    // The transaction needs no request, so it commits while the Puts wait
    answers = gen_core[Owner].u_core.cmd_answers;
    push_cmd(Owner, CmdCommit);
    for (int unsigned waited = 0; gen_core[Owner].u_core.cmd_answers == answers; waited++) begin
      if (waited == PutWaitLimit) begin
        wide_put_give_up("the COMMIT of the evicting core was not answered while its Puts waited");
        return;
      end
      @(posedge clk);
    end
    expect_committed(Owner, baseline, gen_core[Owner].u_core.cmd_last_rsp, {name, " transaction"});
    foreach (victim[i]) begin
      if (wide_puts[victim[i]].acked != 0) fail($sformatf("%s: PutAck of %h before the hold ended", name, victim[i]));
    end

    // The home then serves each Put from a core that no longer owns its line
    u_home.put_hold[Owner] = 0;
    foreach (victim[i]) begin
      for (int unsigned waited = 0; wide_puts[victim[i]].acked == 0; waited++) begin
        if (waited == PutWaitLimit) begin
          wide_put_give_up($sformatf("no PutAck of %h after the hold ended", victim[i]));
          return;
        end
        @(posedge clk);
      end
    end
    wait_idle();
    wide_put_watch = 0;
    foreach (victim[i]) begin
      automatic wide_put_t put = wide_puts[victim[i]];
      if (put.count != 1) fail($sformatf("%s: %0d Puts of %h, expected 1", name, put.count, victim[i]));
      if (put.kind == MsgPutM && put.data != put.expected) begin
        fail($sformatf("%s: the PutM of %h does not carry the evicted line", name, victim[i]));
      end
    end
    if (wide_puts_sent != WideFills) fail($sformatf("%s: %0d Puts sent, expected %0d", name, wide_puts_sent, WideFills));
    if (wide_meetings[victim[0]].size() != 2 || wide_meetings[victim[1]].size() != 1
        || wide_meetings[victim[2]].size() != 1) begin
      fail($sformatf("%s: %0d, %0d and %0d SNP messages of the victims, expected 2, 1 and 1", name,
                     wide_meetings[victim[0]].size(), wide_meetings[victim[1]].size(),
                     wide_meetings[victim[2]].size()));
    end

    // Every victim and transaction line as the logged stores left it, the owner first
    foreach (victim[i]) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        exact[put_word(victim[i], w)] = put_logged_line(victim[i])[w*WordWidth+:WordWidth];
      end
    end
    foreach (tx_lines[i]) begin
      for (int w = 0; w < 3; w++) begin
        exact[tx_lines[i] + w] = put_logged_line(word_to_line(tx_lines[i]))[w*WordWidth+:WordWidth];
      end
    end
    foreach (exact[addr]) push_expect_load(Owner, addr, exact[addr], 1'b0, 1);
    wait_idle();
    foreach (exact[addr]) push_expect_load(WideReaderA, addr, exact[addr], 1'b0, 1);
    wait_idle();
    check_final_memory(exact);
    $display("RESULT %s: %s, %s and %s of lines %h, %h and %h, PutAcks at %0d, %0d and %0d",
             name, wide_puts[victim[0]].kind.name(), wide_puts[victim[1]].kind.name(),
             wide_puts[victim[2]].kind.name(), victim[0], victim[1], victim[2],
             wide_puts[victim[0]].acked, wide_puts[victim[1]].acked, wide_puts[victim[2]].acked);
  endtask
