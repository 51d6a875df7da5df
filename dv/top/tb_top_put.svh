// =============================================================================
// tb_top_put.svh : handshake hold checks and forwards meeting a waiting Put
// =============================================================================

  // ===========================================================================
  // Handshake hold
  // ===========================================================================

  typedef enum int {
    HoldReq,
    HoldRsp,
    HoldRestart,
    HoldSnp,
    HoldDat,
    HoldLoad0,
    HoldLoad1,
    HoldStore,
    HoldCmd,
    HoldApb,
    HoldPorts
  } hold_port_e;

  localparam int unsigned HoldWidth = $bits(fab_flit_t);

  string                hold_names[HoldPorts] = '{"REQ", "RSP", "restart", "SNP", "DAT",
                                                  "load port 0", "load port 1", "store",
                                                  "command", "APB"};
  bit                   hold_open[NumCores][HoldPorts];
  logic [HoldWidth-1:0] hold_payload[NumCores][HoldPorts];
  longint unsigned      hold_first[NumCores][HoldPorts];
  longint unsigned      hold_cycles[HoldPorts];
  int unsigned          hold_released;
  longint unsigned      apb_waits_checked;

  // A valid offered without its ready stays up, with its payload, until the transfer
  function automatic void hold_track(int core, hold_port_e port, logic valid, logic ready,
                                     logic [HoldWidth-1:0] payload);
    if (hold_open[core][port]) begin
      hold_cycles[port]++;
      if (valid !== 1'b1) begin
        fail($sformatf("subsystem %0d %s: valid dropped before the transfer, offered since cycle %0d",
                       core, hold_names[port], hold_first[core][port]));
      end else if (payload !== hold_payload[core][port]) begin
        fail($sformatf("subsystem %0d %s: payload changed before the transfer, offered since cycle %0d as %h, now %h",
                       core, hold_names[port], hold_first[core][port],
                       hold_payload[core][port], payload));
      end
    end else if (valid === 1'b1) begin
      hold_first[core][port] = cycle;
    end
    hold_open[core][port]    = valid === 1'b1 && ready !== 1'b1;
    hold_payload[core][port] = payload;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (hold_open[core, port]) hold_open[core][port] = 0;
      hold_released = 0;
    end else begin
      hold_released++;
      for (int core = 0; core < NumCores; core++) begin
        automatic bit [HoldPorts-1:0] offered;

        // Most ports are idle in most cycles, so only offers and open holds are tracked
        offered[HoldReq]     = req_valid[core] === 1'b1;
        offered[HoldRsp]     = rsp_valid[core] === 1'b1;
        offered[HoldRestart] = restart_valid[core] === 1'b1;
        offered[HoldSnp]     = snp_valid[core] === 1'b1;
        offered[HoldDat]     = dat_valid[core] === 1'b1;
        offered[HoldLoad0]   = ld_valid_core[core][0] === 1'b1;
        offered[HoldLoad1]   = ld_valid_core[core][1] === 1'b1;
        offered[HoldStore]   = st_valid[core] === 1'b1;
        offered[HoldCmd]     = cmd_valid[core] === 1'b1;
        offered[HoldApb]     = psel[core] === 1'b1 && penable[core] === 1'b1;
        for (int port = 0; port < HoldPorts; port++) offered[port] |= hold_open[core][port];

        // Outputs of the block
        if (offered[HoldReq]) hold_track(core, HoldReq, req_valid[core], req_ready[core], req_flit[core]);
        if (offered[HoldRsp]) hold_track(core, HoldRsp, rsp_valid[core], rsp_ready[core], rsp_flit[core]);
        if (offered[HoldRestart]) begin
          hold_track(core, HoldRestart, restart_valid[core], restart_ready[core],
                     HoldWidth'(restart[core]));
        end

        // Neighbours, which the same rule binds
        if (offered[HoldSnp]) hold_track(core, HoldSnp, snp_valid[core], snp_ready[core], snp_flit[core]);
        if (offered[HoldDat]) hold_track(core, HoldDat, dat_valid[core], dat_ready[core], dat_flit[core]);
        for (int port = 0; port < NumLoadPorts; port++) begin
          if (offered[HoldLoad0 + port]) begin
            hold_track(core, hold_port_e'(HoldLoad0 + port), ld_valid_core[core][port],
                       ld_ready_core[core][port], HoldWidth'(ld_req[core][port]));
          end
        end
        if (offered[HoldStore]) begin
          hold_track(core, HoldStore, st_valid[core], st_ready[core], HoldWidth'(st_req[core]));
        end
        if (offered[HoldCmd]) begin
          hold_track(core, HoldCmd, cmd_valid[core], cmd_ready[core], HoldWidth'(cmd_req[core]));
        end
        if (offered[HoldApb]) begin
          hold_track(core, HoldApb, psel[core] && penable[core], pready[core],
                     HoldWidth'({pwrite[core], paddr[core], pwdata[core]}));
        end

        // APB has no wait state once initialization is done, after cycle L2Sets + 16
        if (hold_released > TbL2Sets + 18 && psel[core] === 1'b1 && penable[core] === 1'b1) begin
          apb_waits_checked++;
          if (pready[core] !== 1'b1) begin
            fail($sformatf("subsystem %0d APB: access phase without PREADY in cycle %0d",
                           core, int'(hold_released) - 2));
          end
        end
      end
    end
  end

  final begin
    $display("RESULT handshake hold: cycles held without ready on REQ %0d, RSP %0d, restart %0d, SNP %0d, DAT %0d, loads %0d, store %0d, command %0d, APB access phases %0d",
             hold_cycles[HoldReq], hold_cycles[HoldRsp], hold_cycles[HoldRestart],
             hold_cycles[HoldSnp], hold_cycles[HoldDat],
             hold_cycles[HoldLoad0] + hold_cycles[HoldLoad1], hold_cycles[HoldStore],
             hold_cycles[HoldCmd], apb_waits_checked);
  end

  // ===========================================================================
  // Forwards meeting a waiting Put
  // ===========================================================================

  localparam int unsigned PutSet    = 5;
  localparam int unsigned PutOwner  = 2;
  localparam int unsigned PutReader = 6;
  localparam int unsigned PutWriter = 11;

  // The specification gives no bound for these answers. The limit only ends a
  // run in which the block waits for the PutAck that the home holds.
  localparam int unsigned PutWaitLimit = 2000;

  typedef struct {
    msg_e            snoop;
    longint unsigned accepted;
    bit              answered;
    bit              complete;
    msg_e            answer;
    mesi_e           state;
    line_data_t      data;
    longint unsigned answer_cycle;
    longint unsigned put_sent;
    longint unsigned put_acked;
  } put_meeting_t;

  bit              put_watch;
  bit              put_seen;
  line_addr_t      put_victim;
  msg_e            put_kind;
  longint unsigned put_offered;
  longint unsigned put_sent;
  longint unsigned put_acked;
  longint unsigned put_fill_sent;
  int unsigned     puts_sent;
  line_data_t      put_data;
  line_data_t      put_data_expected;
  put_meeting_t    put_meetings[$];

  // Lines of one L2 set, and so of one L1 set, at every build size
  function automatic line_addr_t put_line(int unsigned n);
    return line_addr_t'('h5000 + TbL2Sets * n + PutSet);
  endfunction

  function automatic word_addr_t put_word(line_addr_t line, int unsigned word);
    return {line, 3'(word)};
  endfunction

  // Each word at the reset with every logged store applied in acceptance order
  function automatic line_data_t put_logged_line(line_addr_t line);
    line_data_t value;
    for (int w = 0; w < WordsPerLine; w++) begin
      automatic word_addr_t addr = put_word(line, w);
      automatic word_t      data = base_word(addr);
      if (write_log.exists(addr)) begin
        foreach (write_log[addr][i]) data = apply_mask(data, write_log[addr][i].data,
                                                      write_log[addr][i].mask);
      end
      value[w*WordWidth+:WordWidth] = data;
    end
    return value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && put_watch) begin
      automatic fab_flit_t req = req_flit[PutOwner];
      automatic fab_flit_t snp = snp_flit[PutOwner];
      automatic fab_flit_t rsp = rsp_flit[PutOwner];
      automatic fab_flit_t dat = dat_flit[PutOwner];

      // Puts of the owner on REQ
      if (req_valid[PutOwner] && req.hdr.msg inside {MsgPutM, MsgPutE}) begin
        if (!put_seen) begin
          put_seen    = 1;
          put_victim  = req.hdr.addr;
          put_kind    = req.hdr.msg;
          put_offered = cycle;
        end
        if (req_ready[PutOwner]) begin
          if (req.hdr.addr == put_victim) put_data[req.hdr.beat*BeatWidth+:BeatWidth] = req.data;
          if (!two_flit(req.hdr.msg) || req.hdr.beat) begin
            puts_sent++;
            if (req.hdr.addr == put_victim) put_sent = cycle;
          end
        end
      end
      if (req_valid[PutOwner] && req_ready[PutOwner] && req.hdr.msg == MsgGetS
          && req.hdr.addr == put_line(16)) begin
        put_fill_sent = cycle;
      end

      // Snoops of the victim and their answers, one at a time from a blocking home
      if (put_seen && snp_valid[PutOwner] && snp_ready[PutOwner] && snp.hdr.addr == put_victim) begin
        automatic put_meeting_t meeting;
        meeting.snoop    = snp.hdr.msg;
        meeting.accepted = cycle;
        meeting.answered = 0;
        meeting.complete = 0;
        put_meetings.push_back(meeting);
      end
      if (put_seen && rsp_valid[PutOwner] && rsp_ready[PutOwner] && rsp.hdr.addr == put_victim
          && rsp.hdr.msg != MsgCompAck) begin
        automatic int index = -1;
        if (rsp.hdr.beat) begin
          foreach (put_meetings[i]) if (put_meetings[i].answered) index = i;
        end else begin
          foreach (put_meetings[i]) if (index < 0 && !put_meetings[i].answered) index = i;
        end
        if (index < 0) begin
          fail($sformatf("put: %s %h from core %0d answers no SNP message", rsp.hdr.msg.name(),
                         rsp.hdr.addr, PutOwner));
        end else if (!rsp.hdr.beat) begin
          put_meetings[index].answered     = 1;
          put_meetings[index].complete     = !two_flit(rsp.hdr.msg);
          put_meetings[index].answer       = rsp.hdr.msg;
          put_meetings[index].state        = rsp.hdr.state;
          put_meetings[index].answer_cycle = cycle;
          put_meetings[index].put_sent     = put_sent;
          put_meetings[index].put_acked    = put_acked;
          put_meetings[index].data         = '0;
          put_meetings[index].data[BeatWidth-1:0] = rsp.data;
        end else begin
          put_meetings[index].data[LineWidth-1:BeatWidth] = rsp.data;
          put_meetings[index].complete = 1;
        end
      end

      if (put_seen && dat_valid[PutOwner] && dat_ready[PutOwner] && dat.hdr.msg == MsgPutAck
          && dat.hdr.addr == put_victim) begin
        put_acked = cycle;
      end
    end
  end

  // Lets the Put go and stops the test after a failure, so the run can end
  task automatic put_give_up(string why);
    fail($sformatf("put: %s", why));
    release u_net.gen_core[PutOwner].u_req.in_ready_o;
    u_home.put_hold[PutOwner] = 0;
    put_watch = 0;
  endtask

  // The answer to meeting index, waited for while the Put is held
  task automatic put_answer(int index, msg_e snoop, bit offered, output bit ok);
    put_meeting_t    meeting;
    msg_e            answer = (snoop == MsgInv) ? MsgAck : MsgAckData;
    mesi_e           state  = (snoop == MsgInv) ? MesiI : (put_kind == MsgPutM) ? MesiM : MesiE;
    line_data_t      line   = (snoop == MsgInv) ? '0 : put_data_expected;
    ok = 0;
    for (int unsigned waited = 0; !(put_meetings.size() > index && put_meetings[index].complete);
         waited++) begin
      if (waited == PutWaitLimit) begin
        put_give_up($sformatf("no answer to a %s of %h within %0d cycles while its %s waits",
                              snoop.name(), put_victim, PutWaitLimit, put_kind.name()));
        return;
      end
      @(posedge clk);
    end
    meeting = put_meetings[index];
    $display("RESULT put: %s %h accepted at %0d answered %s %s at %0d, %s offered at %0d %s",
             meeting.snoop.name(), put_victim, meeting.accepted, meeting.answer.name(),
             meeting.state.name(), meeting.answer_cycle, put_kind.name(), put_offered,
             offered ? "and still on REQ" : "sent on REQ and held by the home");
    if (meeting.snoop != snoop) begin
      put_give_up($sformatf("meeting %0d is a %s, the test expects a %s", index,
                            meeting.snoop.name(), snoop.name()));
      return;
    end
    if (meeting.answer != answer || meeting.state != state || meeting.data != line) begin
      fail($sformatf("put: %s of %h meeting a waiting %s answered %s %s, expected %s %s, data %s",
                     snoop.name(), put_victim, put_kind.name(), meeting.answer.name(),
                     meeting.state.name(), answer.name(), state.name(),
                     (meeting.data == line) ? "as expected" : "not the buffered line"));
      if (meeting.data != line) begin
        $display("put: answered data %h", meeting.data);
        $display("put: expected data %h", line);
      end
    end
    if (meeting.put_acked != 0) begin
      fail($sformatf("put: the PutAck of %h reached the core before the answer to its %s",
                     put_victim, snoop.name()));
    end
    if (offered && meeting.put_sent != 0) begin
      fail($sformatf("put: the %s of %h left REQ at %0d before the answer, with REQ held",
                     put_kind.name(), put_victim, meeting.put_sent));
    end
    if (!offered && !(meeting.put_sent != 0 && meeting.put_sent < meeting.accepted)) begin
      fail($sformatf("put: the %s of %h had not left REQ when the %s was accepted at %0d",
                     put_kind.name(), put_victim, snoop.name(), meeting.accepted));
    end
    ok = 1;
  endtask

  // One plain store made visible by a transaction of one store on a private line
  task automatic put_store_visible(int core, word_addr_t addr, word_t data);
    push_store(core, addr, data);
    push_cmd(core, CmdBegin);
    push_store(core, private_word(core, 126), unique_data(core, 'hFFFE), '1, 1'b1);
    push_cmd(core, CmdCommit);
  endtask

  // The owner fills one L2 set with 16 lines, written when dirty is set and
  // only loaded otherwise, and a 17th load evicts one of them with a Put. The
  // home holds that Put, or with offered set the REQ channel of the owner
  // holds it at the port, while a reader's request is forwarded to the owner.
  // A FwdGetS is followed by an Inv from a writer, which the owner, still
  // listed as a sharer, must answer Ack.
  task automatic test_put_wait(bit dirty, msg_e forward, bit offered);
    int unsigned victim = 0;
    word_t       exact[word_addr_t];
    word_t       value;
    bit          ok;

    // Sixteen owned lines of one set
    for (int n = 0; n < 16; n++) begin
      if (dirty) push_store(PutOwner, put_word(put_line(n), n % 8), unique_data(PutOwner, n));
      else push_load(PutOwner, put_word(put_line(n), n % 8), 1'b0, -1);
    end
    if (dirty) put_store_visible(PutOwner, put_word(put_line(0), 7), unique_data(PutOwner, 100));
    push_wait(PutOwner);
    wait_idle();

    // The 17th line evicts one of them
    put_watch     = 1;
    put_seen      = 0;
    put_sent      = 0;
    put_acked     = 0;
    put_fill_sent = 0;
    puts_sent     = 0;
    put_meetings.delete();
    if (!offered) u_home.put_hold[PutOwner] = 1;
    push_load(PutOwner, put_word(put_line(16), 0), 1'b0, -1);
    if (offered) begin
      for (int unsigned waited = 0; put_fill_sent == 0; waited++) begin
        if (waited == PutWaitLimit) begin
          put_give_up("the GetS of the 17th line did not leave REQ");
          return;
        end
        @(posedge clk);
      end
      force u_net.gen_core[PutOwner].u_req.in_ready_o = 1'b0;
    end
    for (int unsigned waited = 0; !put_seen; waited++) begin
      if (waited == PutWaitLimit) begin
        put_give_up("no Put after the fill of the 17th line of the set");
        return;
      end
      @(posedge clk);
    end
    if (offered && put_sent != 0) begin
      put_give_up($sformatf("the %s of %h left REQ at %0d, before REQ was held", put_kind.name(),
                            put_victim, put_sent));
      return;
    end
    for (int unsigned waited = 0; !offered && u_home.put_parked[PutOwner].size() == 0; waited++) begin
      if (waited == PutWaitLimit) begin
        put_give_up($sformatf("the %s of %h did not reach the home", put_kind.name(), put_victim));
        return;
      end
      @(posedge clk);
    end
    while (victim < 16 && put_line(victim) != put_victim) victim++;
    if (victim == 16 || put_kind != (dirty ? MsgPutM : MsgPutE)) begin
      put_give_up($sformatf("%s %h offered, expected %s of a line of the set", put_kind.name(),
                            put_victim, dirty ? "PutM" : "PutE"));
      return;
    end
    put_data_expected = put_logged_line(put_victim);

    // The forward meets the waiting Put
    if (forward == MsgFwdGetS) begin
      push_expect_load(PutReader, put_word(put_victim, 0), put_data_expected[WordWidth-1:0], 1'b0, 1);
      put_answer(0, MsgFwdGetS, offered, ok);
      if (!ok) return;

      // The owner is still listed as a sharer, so a write sends it an Inv
      put_store_visible(PutWriter, put_word(put_victim, 1), unique_data(PutWriter, 1));
      put_answer(1, MsgInv, offered, ok);
      if (!ok) return;
    end else begin
      put_store_visible(PutReader, put_word(put_victim, 1), unique_data(PutReader, 1));
      put_answer(0, MsgFwdGetX, offered, ok);
      if (!ok) return;
    end

    // The Put is then served from a core that is no longer the owner
    if (offered) release u_net.gen_core[PutOwner].u_req.in_ready_o;
    else u_home.put_hold[PutOwner] = 0;
    for (int unsigned waited = 0; put_acked == 0; waited++) begin
      if (waited == PutWaitLimit) begin
        put_give_up($sformatf("no PutAck of %h after the hold ended", put_victim));
        return;
      end
      @(posedge clk);
    end
    if (puts_sent != 1) fail($sformatf("put: %0d Puts sent by core %0d, expected 1", puts_sent, PutOwner));
    if (put_kind == MsgPutM && put_data != put_data_expected) begin
      fail($sformatf("put: the PutM of %h does not carry the evicted line", put_victim));
    end
    if (put_meetings.size() != ((forward == MsgFwdGetS) ? 2 : 1)) begin
      fail($sformatf("put: %0d SNP messages of %h reached core %0d", put_meetings.size(),
                     put_victim, PutOwner));
    end
    wait_idle();
    put_watch = 0;

    // Every core reads the line as the later stores left it, the owner first
    for (int w = 0; w < WordsPerLine; w++) begin
      value = put_logged_line(put_victim)[w*WordWidth+:WordWidth];
      exact[put_word(put_victim, w)] = value;
      push_expect_load(PutOwner, put_word(put_victim, w), value, 1'b0, 1);
    end
    wait_idle();
    for (int w = 0; w < WordsPerLine; w++) begin
      push_expect_load(PutReader, put_word(put_victim, w), exact[put_word(put_victim, w)], 1'b0, 1);
    end
    wait_idle();
    check_final_memory(exact);
    $display("RESULT put: %s of line %0d of the set, %0d meetings, PutAck at %0d",
             put_kind.name(), victim, put_meetings.size(), put_acked);
  endtask
