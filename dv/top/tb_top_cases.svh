// =============================================================================
// tb_top_cases.svh : resolution cases, policies and counters on tb_top
// =============================================================================

  // ===========================================================================
  // Port records
  // ===========================================================================

  localparam int unsigned CaseTimeout = 4000;
  localparam int unsigned CaseDrain   = 40;
  localparam int unsigned CaseApply   = 12;
  localparam int          CaseInit    = 32;

  typedef enum int {
    CaseReq,
    CaseRsp,
    CaseDat
  } case_channel_e;

  typedef struct {
    msg_e            msg;
    line_addr_t      line;
    int              core_id;
    int              level;
    bit              tx;
    longint unsigned offered;
    longint unsigned seen;
  } case_flit_t;

  typedef struct {
    bit              write;
    int unsigned     addr;
    logic [31:0]     data;
    longint unsigned seen;
  } case_apb_t;

  typedef struct {
    word_addr_t      addr;
    ld_status_e      status;
    word_t           data;
    longint unsigned seen;
  } case_load_t;

  typedef struct {
    restart_t        restart;
    longint unsigned seen;
  } case_restart_t;

  bit                  case_recording;
  case_flit_t          case_flits[NumCores][3][$];
  case_restart_t       case_restarts[NumCores][$];
  case_apb_t           case_apb[NumCores][$];
  case_load_t          case_loads[NumCores][$];
  int unsigned         case_loads_ok[NumCores];
  int unsigned         case_checks;
  logic [NumCores-1:0] case_rsp_beat;
  logic [NumCores-1:0] case_req_waiting;
  longint unsigned     case_req_offered[NumCores];

  function automatic case_flit_t case_record(fab_flit_t flit, longint unsigned offered);
    case_flit_t record;
    record.msg     = flit.hdr.msg;
    record.line    = flit.hdr.addr;
    record.core_id = int'(flit.hdr.core_id);
    record.level   = level_of(flit.hdr.level);
    record.tx      = flit.hdr.tx;
    record.offered = offered;
    record.seen    = cycle;
    return record;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      case_rsp_beat    = '0;
      case_req_waiting = '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        for (int port = 0; port < NumLoadPorts; port++) begin
          if (ld_rsp_valid[core][port] && ld_rsp[core][port].status == LdOk) case_loads_ok[core]++;
          if (ld_rsp_valid[core][port] && case_recording) begin
            automatic case_load_t answer;
            answer.addr   = load_seen[core][port][ld_rsp[core][port].id].addr;
            answer.status = ld_rsp[core][port].status;
            answer.data   = ld_rsp[core][port].data;
            answer.seen   = cycle;
            case_loads[core].push_back(answer);
          end
        end

        // REQ with the cycle it was first offered
        if (req_valid[core] && !case_req_waiting[core]) case_req_offered[core] = cycle;
        case_req_waiting[core] = req_valid[core] && !req_ready[core];
        if (req_valid[core] && req_ready[core] && case_recording) begin
          case_flits[core][CaseReq].push_back(case_record(req_flit[core], case_req_offered[core]));
        end

        // First flit of every RSP message
        if (rsp_valid[core] && rsp_ready[core]) begin
          if (!case_rsp_beat[core] && case_recording) begin
            case_flits[core][CaseRsp].push_back(case_record(rsp_flit[core], cycle));
          end
          case_rsp_beat[core] = two_flit(rsp_flit[core].hdr.msg) && !rsp_flit[core].hdr.beat;
        end

        // Last flit of every DAT message
        if (dat_valid[core] && dat_ready[core] && case_recording
            && !(dat_flit[core].hdr.msg == MsgData && !dat_flit[core].hdr.beat)) begin
          case_flits[core][CaseDat].push_back(case_record(dat_flit[core], cycle));
        end

        if (restart_valid[core] && restart_ready[core] && case_recording) begin
          case_restarts[core].push_back('{restart[core], cycle});
        end

        // APB access phase
        if (psel[core] && penable[core] && pready[core] && case_recording) begin
          automatic case_apb_t transfer;
          transfer.write = pwrite[core];
          transfer.addr  = int'(paddr[core]);
          transfer.data  = pwrite[core] ? pwdata[core] : prdata[core];
          transfer.seen  = cycle;
          case_apb[core].push_back(transfer);
        end
      end
    end
  end

  // ===========================================================================
  // Waits on the records
  // ===========================================================================

  // MsgNone stands for any answer to a SNP message
  function automatic bit case_find(int core, case_channel_e channel, line_addr_t line, msg_e msg,
                                   longint unsigned since, output case_flit_t found);
    found = '{MsgNone, line, 0, NoLevel, 0, 0, 0};
    for (int i = 0; i < case_flits[core][channel].size(); i++) begin
      automatic case_flit_t record = case_flits[core][channel][i];
      if (record.line != line || record.seen < since) continue;
      if ((msg == MsgNone) ? (record.msg inside {MsgAck, MsgAckData, MsgNack})
                           : (record.msg == msg)) begin
        found = record;
        return 1;
      end
    end
    return 0;
  endfunction

  task automatic case_wait(string what, int core, case_channel_e channel, line_addr_t line,
                           msg_e msg, longint unsigned since, output case_flit_t found);
    longint unsigned limit = cycle + CaseTimeout;
    while (!case_find(core, channel, line, msg, since, found)) begin
      if (cycle > limit) begin
        fail($sformatf("%s: core %0d showed no %s of line %h in %0d cycles", what, core,
                       (msg == MsgNone) ? "answer" : msg.name(), line, CaseTimeout));
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic case_wait_restart(string what, int core, longint unsigned since,
                                   output case_restart_t found);
    longint unsigned limit = cycle + CaseTimeout;
    found = '{'0, 0};
    forever begin
      for (int i = 0; i < case_restarts[core].size(); i++) begin
        if (case_restarts[core][i].seen >= since) begin
          found = case_restarts[core][i];
          return;
        end
      end
      if (cycle > limit) begin
        fail($sformatf("%s: core %0d raised no restart in %0d cycles", what, core, CaseTimeout));
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic case_wait_load(string what, int core, word_addr_t addr, longint unsigned since,
                                output case_load_t found);
    longint unsigned limit = cycle + CaseTimeout;
    found = '{addr, LdAborted, '0, 0};
    forever begin
      for (int i = 0; i < case_loads[core].size(); i++) begin
        if (case_loads[core][i].addr == addr && case_loads[core][i].seen >= since) begin
          found = case_loads[core][i];
          return;
        end
      end
      if (cycle > limit) begin
        fail($sformatf("%s: core %0d answered no load of %h in %0d cycles", what, core, addr,
                       CaseTimeout));
        return;
      end
      @(posedge clk);
    end
  endtask

  // An APB transfer through the core model, with the cycle of its access phase
  task automatic case_apb_transfer(int core, bit write, int unsigned addr, logic [31:0] value,
                                   output logic [31:0] data, output longint unsigned seen);
    longint unsigned since = cycle;
    longint unsigned limit = cycle + CaseTimeout;
    if (write) push_apb_write(core, addr, word_t'(value));
    else push_apb_read(core, addr);
    data = 'x;
    seen = 0;
    forever begin
      for (int i = 0; i < case_apb[core].size(); i++) begin
        if (case_apb[core][i].write == write && case_apb[core][i].addr == addr
            && case_apb[core][i].seen >= since) begin
          data = case_apb[core][i].data;
          seen = case_apb[core][i].seen;
          return;
        end
      end
      if (cycle > limit) begin
        fail($sformatf("core %0d made no APB %s of %h in %0d cycles", core,
                       write ? "write" : "read", addr, CaseTimeout));
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic case_read(int core, int unsigned addr, output logic [31:0] data,
                           output longint unsigned seen);
    case_apb_transfer(core, 0, addr, '0, data, seen);
  endtask

  task automatic case_write(int core, int unsigned addr, logic [31:0] value,
                            output longint unsigned seen);
    logic [31:0] data;
    case_apb_transfer(core, 1, addr, value, data, seen);
  endtask

  // ===========================================================================
  // Expected values
  // ===========================================================================

  function automatic logic [31:0] case_status(int level, bit stalled);
    logic [31:0] value = '0;
    value[0]    = 1'b1;
    value[4:1]  = 4'd1;
    value[5]    = level != NoLevel;
    value[11:6] = (level == NoLevel) ? 6'd0 : 6'(level);
    value[12]   = stalled;
    return value;
  endfunction

  function automatic string case_level_name(int level);
    return (level == NoLevel) ? "no level" : $sformatf("level %0d", level);
  endfunction

  // The receiver row of Section 8.3 through the conflict model, against the
  // value the test derives from the case table
  function automatic void case_table(string what, int init, int receiver, int receiver_level,
                                     bit stalled, int requester, int requester_level,
                                     outcome_kind_e kind, int level);
    outcome_t out = receiver_decision(1'b1, init, receiver, receiver_level, stalled, requester,
                                      requester_level, 1'b1);
    if (out.kind != kind || (kind == OutNack && out.level != level)) begin
      fail($sformatf("%s: the conflict model gives %s at %0d, the case table %s at %0d", what,
                     out.kind.name(), out.level, kind.name(), level));
    end
  endfunction

  // The requester rules of Section 8.4 through the conflict model
  function automatic void case_rule(string what, int init, int requester, int requester_level,
                                    int nacker, int nacker_level, int request_level,
                                    outcome_kind_e kind, int level, abort_cause_e cause);
    outcome_t out = requester_rule(init, requester, requester_level, nacker, nacker_level,
                                   request_level);
    if (out.kind != kind || (kind == OutNone && out.level != level)
        || (kind == OutAbort && out.cause != cause)) begin
      fail($sformatf("%s: the requester rules of the conflict model give %s, level %0d, %s",
                     what, out.kind.name(), out.level, out.cause.name()));
    end
  endfunction

  task automatic case_expect_status(string what, int core, int level, bit stalled);
    logic [31:0]     data;
    longint unsigned seen;
    case_checks++;
    case_read(core, RegStatus, data, seen);
    if (data !== case_status(level, stalled)) begin
      fail($sformatf("%s: STATUS of core %0d is %h, expected %h (active, depth 1, %s, stalled %0d)",
                     what, core, data, case_status(level, stalled), case_level_name(level),
                     stalled));
    end
  endtask

  task automatic case_expect_register(string what, int core, int unsigned addr,
                                      longint unsigned low, longint unsigned high);
    logic [31:0]     data;
    longint unsigned seen;
    case_checks++;
    case_read(core, addr, data, seen);
    if ($isunknown(data) || data < low || data > high) begin
      fail($sformatf("%s: register %h of core %0d reads %0d, expected %0d to %0d", what, addr,
                     core, data, low, high));
    end else if (low != high) begin
      $display("RESULT %s: register %h of core %0d reads %0d, allowed %0d to %0d", what, addr,
               core, data, low, high);
    end
  endtask

  task automatic case_expect_count(string what, int core, int unsigned addr,
                                   longint unsigned count);
    case_expect_register(what, core, addr, count, count);
  endtask

  // ===========================================================================
  // Scenario steps
  // ===========================================================================

  function automatic line_addr_t case_line(int unsigned n);
    return line_addr_t'('h6000 + n);
  endfunction

  function automatic word_addr_t case_word(line_addr_t line);
    return {line, 3'd0};
  endfunction

  function automatic word_t case_data(int core, line_addr_t line);
    return {8'(core), 8'hCA, 16'(line), 32'h5EED_0000 + 32'(core)};
  endfunction

  // With BACKOFF_MAX equal to BACKOFF_MIN the span is zero, so every retry
  // delay is exactly this many cycles
  function automatic void case_backoff(int core, int unsigned delay);
    push_apb_write(core, RegBackoffMin, word_t'(delay));
    push_apb_write(core, RegBackoffMax, word_t'(delay));
  endfunction

  // A transactional store to a line the core does not hold. Its CompAck
  // follows the L1 install of the fill. The fill may have answered an
  // ownership request ahead of the drain, which then hits without a message,
  // so CaseDrain more cycles are given before the line counts as written.
  task automatic case_own(int core, line_addr_t line);
    longint unsigned since = cycle;
    case_flit_t      found;
    push_store(core, case_word(line), case_data(core, line), '1, 1'b1);
    case_wait("write set", core, CaseRsp, line, MsgCompAck, since, found);
    wait_cycles(CaseDrain);
  endtask

  // A transactional load of a line in the receiver's write set. Its GetS must
  // carry the requester's level, and the receiver's answer is returned.
  task automatic case_request(string what, int requester, int receiver, line_addr_t line,
                              int level, output case_flit_t request, output case_flit_t answer);
    longint unsigned since = cycle;
    push_load(requester, case_word(line), 1'b1);
    case_wait(what, requester, CaseReq, line, MsgGetS, since, request);
    if (request.msg == MsgGetS && (request.level != level || !request.tx)) begin
      fail($sformatf("%s: GetS %h of core %0d carries %s and tx %0d, expected %s and tx 1", what,
                     line, requester, case_level_name(request.level), request.tx,
                     case_level_name(level)));
    end
    case_wait(what, receiver, CaseRsp, line, MsgNone, since, answer);
  endtask

  // The receiver Nacks at the level, the home relays the Nack with the
  // receiver's ID, and the requester applies it within 8 cycles of its DAT flit
  task automatic case_expect_nack(string what, int requester, int receiver, case_flit_t answer,
                                  int level);
    case_flit_t relayed;
    case_checks++;
    if (answer.msg != MsgNack || answer.level != level) begin
      fail($sformatf("%s: core %0d answered %s with %s, expected Nack at level %0d", what,
                     receiver, answer.msg.name(), case_level_name(answer.level), level));
      return;
    end
    case_wait(what, requester, CaseDat, answer.line, MsgNack, answer.seen, relayed);
    if (relayed.msg == MsgNack && (relayed.core_id != receiver || relayed.level != level)) begin
      fail($sformatf("%s: the relayed Nack carries core %0d at %s, expected core %0d at %0d",
                     what, relayed.core_id, case_level_name(relayed.level), receiver, level));
    end
    wait_cycles(CaseApply);
  endtask

  // The receiver aborts, answers from the L2 copy and restarts with the cause
  task automatic case_expect_abort(string what, int receiver, case_flit_t request,
                                   case_flit_t answer, abort_cause_e cause);
    case_restart_t   found;
    logic [31:0]     data;
    longint unsigned seen;
    case_checks++;
    if (answer.msg != MsgAckData) begin
      fail($sformatf("%s: core %0d answered %s, expected AckData after its abort", what,
                     receiver, answer.msg.name()));
    end
    case_wait_restart(what, receiver, request.seen, found);
    if (found.restart.cause != cause || found.restart.code != '0) begin
      fail($sformatf("%s: core %0d restarted with %s code %0d, expected %s code 0", what,
                     receiver, found.restart.cause.name(), found.restart.code, cause.name()));
    end
    wait_cycles(4);
    case_read(receiver, RegLastAbort, data, seen);
    if (data !== 32'(cause)) begin
      fail($sformatf("%s: LAST_ABORT of core %0d reads %h, expected %h", what, receiver, data,
                     32'(cause)));
    end
  endtask

  // The requester's answer to the load of the line
  task automatic case_expect_load(string what, int core, line_addr_t line, longint unsigned since,
                                  ld_status_e status, word_t data);
    case_load_t found;
    case_checks++;
    case_wait_load(what, core, case_word(line), since, found);
    if (found.status != status || (status == LdOk && found.data != data)) begin
      fail($sformatf("%s: core %0d load %h answered %s %h, expected %s %h", what, core,
                     case_word(line), found.status.name(), found.data, status.name(), data));
    end
  endtask

  // The retry of a Nacked GetS, with the level it must carry
  task automatic case_expect_retry(string what, int core, line_addr_t line, longint unsigned nacked,
                                   int level, output case_flit_t retry);
    case_checks++;
    case_wait(what, core, CaseReq, line, MsgGetS, nacked, retry);
    if (retry.msg == MsgGetS && (retry.level != level || !retry.tx)) begin
      fail($sformatf("%s: retried GetS %h of core %0d carries %s and tx %0d, expected %s and tx 1",
                     what, line, core, case_level_name(retry.level), retry.tx,
                     case_level_name(level)));
    end
  endtask

  // Aborted stall cycles all count in both counters, so they must be equal
  task automatic case_expect_futile(string what, int core);
    logic [31:0]     stall;
    logic [31:0]     futile;
    longint unsigned seen;
    case_checks++;
    case_read(core, RegStall, stall, seen);
    case_read(core, RegFutile, futile, seen);
    if (stall == 0 || futile !== stall) begin
      fail($sformatf("%s: core %0d counts %0d stall and %0d futile stall cycles, expected equal and not zero",
                     what, core, stall, futile));
    end
  endtask

  function automatic void case_report(string name, longint unsigned start);
    $display("RESULT %s: %0d checks of levels, answers and counters in %0d cycles", name,
             case_checks, cycle - start);
  endfunction

  // ===========================================================================
  // Cases 1, 2, 3, 3b and 6 in one chain of levels
  // ===========================================================================

  task automatic test_case_levels();
    int         a  = 3;
    int         b  = 8;
    int         c  = 1;
    int         d  = 2;
    int         e  = 0;
    line_addr_t x1 = case_line(0);
    line_addr_t x2 = case_line(1);
    line_addr_t x3 = case_line(2);
    line_addr_t v1 = case_line(3);
    line_addr_t t1 = case_line(4);
    line_addr_t u1 = case_line(5);
    case_flit_t request;
    case_flit_t answer;
    case_flit_t retry_b;
    case_flit_t retry_c;
    longint unsigned nacked_b;
    longint unsigned nacked_c;
    longint unsigned since;
    longint unsigned start = cycle;

    // Retries wait until every receiver of the chain has committed
    case_recording = 1;
    case_backoff(b, 1000);
    case_backoff(c, 1000);
    case_backoff(d, 1000);
    push_cmd(a, CmdBegin);
    push_cmd(b, CmdBegin);
    push_cmd(c, CmdBegin);
    push_cmd(d, CmdBegin);
    push_cmd(e, CmdBegin);
    fork
      case_own(a, x1);
      case_own(a, x2);
      case_own(a, x3);
      case_own(b, v1);
      case_own(d, t1);
      case_own(e, u1);
    join
    since = cycle;

    // Case 1: neither has a level and c_a = 3 < c_b = 8, so a takes L_init = 32
    // and Nacks at 32. b has no level and N = 32 >= L_init, so it takes 31.
    case_table("case 1 Nack", CaseInit, a, NoLevel, 0, b, NoLevel, OutNack, 32);
    case_rule("case 1 Nack", CaseInit, b, NoLevel, a, 32, NoLevel, OutNone, 31, CauseNone);
    case_request("case 1 Nack", b, a, x1, NoLevel, request, answer);
    case_expect_nack("case 1 Nack", b, a, answer, 32);
    nacked_b = answer.seen;
    case_expect_status("case 1 Nack", a, 32, 0);
    case_expect_status("case 1 Nack", b, 31, 1);

    // Case 2: L_a = 32 >= L_init and c has no level, so a Nacks at 32 although
    // c_a = 3 > c_c = 1. c has no level and N = 32 >= L_init, so it takes 31.
    case_table("case 2", CaseInit, a, 32, 0, c, NoLevel, OutNack, 32);
    case_rule("case 2", CaseInit, c, NoLevel, a, 32, NoLevel, OutNone, 31, CauseNone);
    case_request("case 2", c, a, x2, NoLevel, request, answer);
    case_expect_nack("case 2", c, a, answer, 32);
    nacked_c = answer.seen;
    case_expect_status("case 2", a, 32, 0);
    case_expect_status("case 2", c, 31, 1);

    // Case 3: L_b = 31 < L_init and d has no level, so b Nacks at 31 although
    // c_b = 8 > c_d = 2. d has no level and N = 31 < L_init, so it takes N - 1 = 30.
    case_table("case 3", CaseInit, b, 31, 1, d, NoLevel, OutNack, 31);
    case_rule("case 3", CaseInit, d, NoLevel, b, 31, NoLevel, OutNone, 30, CauseNone);
    case_request("case 3", d, b, v1, NoLevel, request, answer);
    case_expect_nack("case 3", d, b, answer, 31);
    case_expect_status("case 3", b, 31, 1);
    case_expect_status("case 3", d, 30, 1);

    // Case 3b: e has no level and d has 30, so e aborts although c_e = 0 < c_d = 2.
    // The answer carries the L2 copy, which holds the memory value.
    case_table("case 3b", CaseInit, e, NoLevel, 0, d, 30, OutAbort, 0);
    case_request("case 3b", d, e, u1, 30, request, answer);
    case_expect_abort("case 3b", e, request, answer, CauseConflictTx);
    case_expect_load("case 3b", d, u1, request.seen, LdOk, init_word(case_word(u1)));

    // Case 6: L_a = 32 > L_d = 30, so a Nacks at 32 although c_a = 3 > c_d = 2.
    // d ranks below the Nacker and keeps 30.
    case_table("case 6 Nack", CaseInit, a, 32, 0, d, 30, OutNack, 32);
    case_rule("case 6 Nack", CaseInit, d, 30, a, 32, 30, OutNone, 30, CauseNone);
    case_request("case 6 Nack", d, a, x3, 30, request, answer);
    case_expect_nack("case 6 Nack", d, a, answer, 32);
    case_expect_status("case 6 Nack", d, 30, 1);

    // Case 6: L_d = 30 < L_b = 31, so d aborts although c_d = 2 < c_b = 8. Its
    // misses waiting for a retry are cancelled and answered LdAborted.
    case_table("case 6 abort", CaseInit, d, 30, 1, b, 31, OutAbort, 0);
    case_request("case 6 abort", b, d, t1, 31, request, answer);
    case_expect_abort("case 6 abort", d, request, answer, CauseConflictTx);
    case_expect_load("case 6 abort", b, t1, request.seen, LdOk, init_word(case_word(t1)));
    case_expect_load("case 6 abort", d, v1, since, LdAborted, '0);
    case_expect_load("case 6 abort", d, x3, since, LdAborted, '0);

    // a commits, and the retries carry the levels the Nacks gave
    push_cmd(a, CmdCommit);
    case_expect_retry("case 1 retry", b, x1, nacked_b, 31, retry_b);
    case_expect_retry("case 2 retry", c, x2, nacked_c, 31, retry_c);
    case_expect_load("case 1 retry", b, x1, since, LdOk, case_data(a, x1));
    case_expect_load("case 2 retry", c, x2, since, LdOk, case_data(a, x2));
    push_cmd(b, CmdCommit);
    push_cmd(c, CmdCommit);
    wait_idle();

    // Nacks sent: a three, b one. Nacks received: b and c one each, d two.
    // Only b and c retry, because the abort of d cancels its retries.
    case_expect_count("counters", a, RegNacksSent, 3);
    case_expect_count("counters", a, RegCommits, 1);
    case_expect_count("counters", b, RegNacksSent, 1);
    case_expect_count("counters", b, RegNacksRecv, 1);
    case_expect_count("counters", b, RegRetries, 1);
    case_expect_count("counters", b, RegCommits, 1);
    case_expect_count("counters", c, RegNacksRecv, 1);
    case_expect_count("counters", c, RegRetries, 1);
    case_expect_count("counters", c, RegCommits, 1);
    case_expect_count("counters", d, RegNacksSent, 0);
    case_expect_count("counters", d, RegNacksRecv, 2);
    case_expect_count("counters", d, RegRetries, 0);
    case_expect_count("counters", d, RegAborts, 1);
    case_expect_futile("counters", d);
    case_expect_count("counters", e, RegNacksSent, 0);
    case_expect_count("counters", e, RegAborts, 1);
    case_expect_count("counters", e, RegFutile, 0);
    wait_idle();
    case_report("case_levels", start);
  endtask

  // ===========================================================================
  // Core-ID order in cases 1 and 4
  // ===========================================================================

  // A core that Nacks a requester without a level takes L_init = 32 by case 1,
  // which needs c_winner < c_helper. The helper takes 31 and retries late.
  task automatic case_win(string what, int winner, int helper, line_addr_t line);
    case_flit_t request;
    case_flit_t answer;
    case_request(what, helper, winner, line, NoLevel, request, answer);
    case_expect_nack(what, helper, winner, answer, 32);
  endtask

  task automatic case_tie_abort_case1();
    int         receiver  = 10;
    int         requester = 5;
    line_addr_t w1        = case_line(16);
    case_flit_t request;
    case_flit_t answer;

    push_cmd(receiver, CmdBegin);
    push_cmd(requester, CmdBegin);
    case_own(receiver, w1);

    // Case 1: neither has a level and c_receiver = 10 > c_requester = 5, so the
    // receiver aborts and the requester reads the memory value
    case_table("case 1 abort", CaseInit, receiver, NoLevel, 0, requester, NoLevel, OutAbort, 0);
    case_request("case 1 abort", requester, receiver, w1, NoLevel, request, answer);
    case_expect_abort("case 1 abort", receiver, request, answer, CauseConflictTx);
    case_expect_load("case 1 abort", requester, w1, request.seen, LdOk, init_word(case_word(w1)));
    push_cmd(requester, CmdCommit);
  endtask

  task automatic case_tie_nack_case4();
    int         first   = 0;
    int         second  = 1;
    int         third   = 2;
    line_addr_t y1      = case_line(17);
    line_addr_t y1b     = case_line(18);
    line_addr_t y2      = case_line(19);
    line_addr_t y2b     = case_line(20);
    line_addr_t y3      = case_line(21);
    case_flit_t request;
    case_flit_t answer;
    case_flit_t retry;
    longint unsigned nacked_second;
    longint unsigned nacked_third;
    longint unsigned since = cycle;

    // second retries after first commits, third after second commits
    case_backoff(second, 200);
    case_backoff(third, 600);
    push_cmd(first, CmdBegin);
    push_cmd(second, CmdBegin);
    push_cmd(third, CmdBegin);
    fork
      case_own(first, y1);
      case_own(first, y1b);
      case_own(second, y2);
      case_own(second, y2b);
      case_own(third, y3);
    join
    fork
      case_win("case 4 setup", first, 11, y1);
      case_win("case 4 setup", second, 12, y2);
      case_win("case 4 setup", third, 13, y3);
    join

    // Case 4: L_first = L_second = 32 >= L_init and c_first = 0 < c_second = 1, so
    // first rises to 33 and Nacks at 33. second ranks below the Nacker and keeps 32.
    case_table("case 4 Nack", CaseInit, first, 32, 0, second, 32, OutNack, 33);
    case_rule("case 4 Nack", CaseInit, second, 32, first, 33, 32, OutNone, 32, CauseNone);
    case_request("case 4 Nack", second, first, y1b, 32, request, answer);
    case_expect_nack("case 4 Nack", second, first, answer, 33);
    nacked_second = answer.seen;
    case_expect_status("case 4 Nack", first, 33, 0);
    case_expect_status("case 4 Nack", second, 32, 1);

    // Case 4 with a stalled receiver: L_second = L_third = 32, c_second = 1 < c_third = 2,
    // and second waits for its retry, so it Nacks at 32 without rising. third
    // ranks below the Nacker and keeps 32.
    case_table("case 4 stalled", CaseInit, second, 32, 1, third, 32, OutNack, 32);
    case_rule("case 4 stalled", CaseInit, third, 32, second, 32, 32, OutNone, 32, CauseNone);
    case_request("case 4 stalled", third, second, y2b, 32, request, answer);
    case_expect_nack("case 4 stalled", third, second, answer, 32);
    nacked_third = answer.seen;
    case_expect_status("case 4 stalled", second, 32, 1);
    case_expect_status("case 4 stalled", third, 32, 1);

    // The retries carry the kept level once the receiver before has committed
    push_cmd(first, CmdCommit);
    case_expect_retry("case 4 retry", second, y1b, nacked_second, 32, retry);
    case_expect_load("case 4 retry", second, y1b, since, LdOk, case_data(first, y1b));
    push_cmd(second, CmdCommit);
    case_expect_retry("case 4 retry", third, y2b, nacked_third, 32, retry);
    case_expect_load("case 4 retry", third, y2b, since, LdOk, case_data(second, y2b));
    push_cmd(third, CmdCommit);
    for (int helper = 11; helper <= 13; helper++) push_cmd(helper, CmdCommit);
  endtask

  task automatic case_tie_abort_case4();
    int         receiver  = 4;
    int         requester = 3;
    line_addr_t z1        = case_line(22);
    line_addr_t z1b       = case_line(23);
    line_addr_t z2        = case_line(24);
    case_flit_t request;
    case_flit_t answer;

    push_cmd(receiver, CmdBegin);
    push_cmd(requester, CmdBegin);
    fork
      case_own(receiver, z1);
      case_own(receiver, z1b);
      case_own(requester, z2);
    join
    fork
      case_win("case 4 setup", receiver, 14, z1);
      case_win("case 4 setup", requester, 15, z2);
    join

    // Case 4: L_receiver = L_requester = 32 >= L_init and c_receiver = 4 >
    // c_requester = 3, so the receiver aborts
    case_table("case 4 abort", CaseInit, receiver, 32, 0, requester, 32, OutAbort, 0);
    case_request("case 4 abort", requester, receiver, z1b, 32, request, answer);
    case_expect_abort("case 4 abort", receiver, request, answer, CauseConflictTx);
    case_expect_load("case 4 abort", requester, z1b, request.seen, LdOk,
                     init_word(case_word(z1b)));
    case_expect_status("case 4 abort", requester, 32, 0);
    push_cmd(requester, CmdCommit);
    for (int helper = 14; helper <= 15; helper++) push_cmd(helper, CmdCommit);
  endtask

  task automatic test_case_ties();
    longint unsigned start = cycle;

    // Helpers retry after their winners have committed
    case_recording = 1;
    for (int helper = 11; helper <= 15; helper++) begin
      case_backoff(helper, 1500);
      push_cmd(helper, CmdBegin);
    end
    fork
      case_tie_abort_case1();
      case_tie_nack_case4();
      case_tie_abort_case4();
    join
    wait_idle();

    // Nacks sent: cores 0 and 1 two each, 2, 3 and 4 one each
    case_expect_count("counters", 0, RegNacksSent, 2);
    case_expect_count("counters", 1, RegNacksSent, 2);
    case_expect_count("counters", 1, RegNacksRecv, 1);
    case_expect_count("counters", 1, RegRetries, 1);
    case_expect_count("counters", 2, RegNacksSent, 1);
    case_expect_count("counters", 2, RegNacksRecv, 1);
    case_expect_count("counters", 2, RegRetries, 1);
    case_expect_count("counters", 3, RegNacksSent, 1);
    case_expect_count("counters", 3, RegNacksRecv, 0);
    case_expect_count("counters", 4, RegNacksSent, 1);
    case_expect_count("counters", 4, RegAborts, 1);
    case_expect_count("counters", 10, RegAborts, 1);
    case_expect_count("counters", 10, RegNacksSent, 0);
    for (int helper = 11; helper <= 15; helper++) begin
      case_expect_count("counters", helper, RegNacksRecv, 1);
      case_expect_count("counters", helper, RegRetries, 1);
      case_expect_count("counters", helper, RegCommits, 1);
    end
    for (int core = 0; core <= 5; core++) begin
      case_expect_count("counters", core, RegCommits, (core == 4) ? 0 : 1);
    end
    wait_idle();
    case_report("case_ties", start);
  endtask

  // ===========================================================================
  // Case 5 between two stalled levels
  // ===========================================================================

  // Both cores take 31 from a Nack of a lower-ID core without a level (case 1,
  // N = 32 >= L_init gives L_init - 1), and each Nacker commits at once. Then
  // the requester loads a write-set line of the receiver at equal levels.
  task automatic case_equal_stalled(string what, int receiver, int requester, int receiver_nacker,
                                    int requester_nacker, int base, output case_flit_t request,
                                    output case_flit_t answer);
    line_addr_t own   = case_line(base);
    line_addr_t first = case_line(base + 1);
    line_addr_t other = case_line(base + 2);

    push_cmd(receiver, CmdBegin);
    push_cmd(requester, CmdBegin);
    push_cmd(receiver_nacker, CmdBegin);
    push_cmd(requester_nacker, CmdBegin);
    fork
      case_own(receiver, own);
      case_own(receiver_nacker, first);
      case_own(requester_nacker, other);
    join
    fork
      begin
        case_win(what, receiver_nacker, receiver, first);
        push_cmd(receiver_nacker, CmdCommit);
      end
      begin
        case_win(what, requester_nacker, requester, other);
        push_cmd(requester_nacker, CmdCommit);
      end
    join
    case_expect_status(what, receiver, 31, 1);
    case_expect_status(what, requester, 31, 1);
    case_request(what, requester, receiver, own, 31, request, answer);
  endtask

  task automatic case_five_nack();
    int         receiver  = 6;
    int         requester = 9;
    case_flit_t request;
    case_flit_t answer;
    case_restart_t   found;
    logic [31:0]     data;
    longint unsigned seen;

    // The receiver's retry follows its Nacker's commit, the requester's comes
    // after its abort and is cancelled by it
    case_backoff(receiver, 200);
    case_backoff(requester, 600);

    // Case 5: L_receiver = L_requester = 31 < L_init and c_receiver = 6 < c_requester = 9,
    // so the receiver Nacks at 31. For the requester L = N = S = 31 < L_init, so it
    // aborts with CauseNackOrder.
    case_table("case 5 Nack", CaseInit, receiver, 31, 1, requester, 31, OutNack, 31);
    case_rule("case 5 Nack", CaseInit, requester, 31, receiver, 31, 31, OutAbort, 0,
              CauseNackOrder);
    case_equal_stalled("case 5 Nack", receiver, requester, 4, 5, 32, request, answer);
    case_expect_nack("case 5 Nack", requester, receiver, answer, 31);
    case_wait_restart("case 5 Nack", requester, request.seen, found);
    if (found.restart.cause != CauseNackOrder || found.restart.code != '0) begin
      fail($sformatf("case 5 Nack: core %0d restarted with %s code %0d, expected CauseNackOrder",
                     requester, found.restart.cause.name(), found.restart.code));
    end
    wait_cycles(4);
    case_read(requester, RegLastAbort, data, seen);
    if (data !== 32'(CauseNackOrder)) begin
      fail($sformatf("case 5 Nack: LAST_ABORT of core %0d reads %h, expected %h", requester, data,
                     32'(CauseNackOrder)));
    end
    case_expect_load("case 5 Nack", requester, case_line(32), request.seen, LdAborted, '0);
    case_expect_status("case 5 Nack", receiver, 31, 1);
    push_cmd(receiver, CmdCommit);
  endtask

  task automatic case_five_abort();
    int         receiver  = 12;
    int         requester = 7;
    case_flit_t request;
    case_flit_t answer;

    case_backoff(receiver, 600);
    case_backoff(requester, 200);

    // Case 5: L_receiver = L_requester = 31 < L_init and c_receiver = 12 > c_requester = 7,
    // so the receiver aborts
    case_table("case 5 abort", CaseInit, receiver, 31, 1, requester, 31, OutAbort, 0);
    case_equal_stalled("case 5 abort", receiver, requester, 2, 3, 40, request, answer);
    case_expect_abort("case 5 abort", receiver, request, answer, CauseConflictTx);
    case_expect_load("case 5 abort", requester, case_line(40), request.seen, LdOk,
                     init_word(case_word(case_line(40))));
    push_cmd(requester, CmdCommit);
  endtask

  task automatic test_case_low_ties();
    longint unsigned start = cycle;

    case_recording = 1;
    fork
      case_five_nack();
      case_five_abort();
    join
    wait_idle();

    // The Nack that aborts core 9 is applied in the cycle of its abort point,
    // which Section 10.3 does not place before it, so it may go uncounted
    case_expect_count("counters", 6, RegNacksSent, 1);
    case_expect_count("counters", 6, RegNacksRecv, 1);
    case_expect_count("counters", 6, RegRetries, 1);
    case_expect_count("counters", 6, RegCommits, 1);
    case_expect_register("counters", 9, RegNacksRecv, 1, 2);
    case_expect_count("counters", 9, RegRetries, 0);
    case_expect_count("counters", 9, RegAborts + 4 * (CauseNackOrder - 1), 1);
    case_expect_futile("counters", 9);
    case_expect_count("counters", 12, RegNacksRecv, 1);
    case_expect_count("counters", 12, RegRetries, 0);
    case_expect_count("counters", 12, RegAborts, 1);
    case_expect_futile("counters", 12);
    case_expect_count("counters", 7, RegNacksSent, 0);
    case_expect_count("counters", 7, RegNacksRecv, 1);
    case_expect_count("counters", 7, RegRetries, 1);
    case_expect_count("counters", 7, RegCommits, 1);
    for (int nacker = 2; nacker <= 5; nacker++) begin
      case_expect_count("counters", nacker, RegNacksSent, 1);
      case_expect_count("counters", nacker, RegCommits, 1);
    end
    wait_idle();
    case_report("case_low_ties", start);
  endtask

  // ===========================================================================
  // Policy and initial level latched at BEGIN, and mixed policies
  // ===========================================================================

  // INIT_LEVEL written inside a transaction applies from the next BEGIN
  task automatic case_latch_init();
    int         receiver = 1;
    int         early    = 9;
    int         late     = 10;
    line_addr_t first    = case_line(48);
    line_addr_t second   = case_line(49);
    case_flit_t request;
    case_flit_t answer;
    case_flit_t retry;
    longint unsigned seen;
    longint unsigned since = cycle;

    case_backoff(early, 300);
    case_backoff(late, 300);
    push_cmd(receiver, CmdBegin);
    push_cmd(early, CmdBegin);
    push_cmd(late, CmdBegin);
    case_own(receiver, first);
    case_write(receiver, RegInitLevel, 20, seen);

    // Case 1 with L_init = 32 latched before the write: c_receiver = 1 < c_early = 9,
    // so the receiver takes 32 and Nacks at 32
    case_table("INIT_LEVEL latched", CaseInit, receiver, NoLevel, 0, early, NoLevel, OutNack, 32);
    case_request("INIT_LEVEL latched", early, receiver, first, NoLevel, request, answer);
    case_expect_nack("INIT_LEVEL latched", early, receiver, answer, 32);
    case_expect_status("INIT_LEVEL latched", receiver, 32, 0);
    push_cmd(receiver, CmdCommit);
    push_cmd(early, CmdCommit);

    // Case 1 with L_init = 20 latched at the next BEGIN: the receiver takes 20 and
    // Nacks at 20. late has no level and N = 20 is below its own L_init of 32,
    // so it takes N - 1 = 19.
    push_cmd(receiver, CmdBegin);
    case_own(receiver, second);
    case_table("INIT_LEVEL next", 20, receiver, NoLevel, 0, late, NoLevel, OutNack, 20);
    case_rule("INIT_LEVEL next", CaseInit, late, NoLevel, receiver, 20, NoLevel, OutNone, 19,
              CauseNone);
    case_request("INIT_LEVEL next", late, receiver, second, NoLevel, request, answer);
    case_expect_nack("INIT_LEVEL next", late, receiver, answer, 20);
    case_expect_status("INIT_LEVEL next", receiver, 20, 0);
    case_expect_status("INIT_LEVEL next", late, 19, 1);
    push_cmd(receiver, CmdCommit);
    case_expect_retry("INIT_LEVEL next", late, second, answer.seen, 19, retry);
    case_expect_load("INIT_LEVEL next", late, second, since, LdOk, case_data(receiver, second));
    push_cmd(late, CmdCommit);
    push_apb_write(receiver, RegInitLevel, word_t'(CaseInit));
  endtask

  // CTRL.policy written inside a transaction applies from the next BEGIN
  task automatic case_latch_policy();
    int         receiver = 2;
    int         early    = 11;
    int         late     = 12;
    line_addr_t first    = case_line(50);
    line_addr_t second   = case_line(51);
    case_flit_t request;
    case_flit_t answer;
    longint unsigned seen;

    case_backoff(early, 300);
    push_cmd(receiver, CmdBegin);
    push_cmd(early, CmdBegin);
    push_cmd(late, CmdBegin);
    case_own(receiver, first);
    case_write(receiver, RegCtrl, 0, seen);

    // Case 1 under the chain-level policy latched before the write
    case_request("CTRL latched", early, receiver, first, NoLevel, request, answer);
    case_expect_nack("CTRL latched", early, receiver, answer, 32);
    push_cmd(receiver, CmdCommit);
    push_cmd(early, CmdCommit);

    // Under the requester-wins policy latched at the next BEGIN the receiver
    // holds no level and aborts, although c_receiver = 2 < c_late = 12
    push_cmd(receiver, CmdBegin);
    case_own(receiver, second);
    case_expect_status("CTRL next", receiver, NoLevel, 0);
    case_request("CTRL next", late, receiver, second, NoLevel, request, answer);
    case_expect_abort("CTRL next", receiver, request, answer, CauseConflictTx);
    case_expect_load("CTRL next", late, second, request.seen, LdOk, init_word(case_word(second)));
    push_cmd(late, CmdCommit);
    push_apb_write(receiver, RegCtrl, 1);
  endtask

  // A requester-wins core Nacked by a chain-level core keeps no level, stalls,
  // counts the Nack and retries after its backoff delay
  task automatic case_mixed_policy();
    int         receiver  = 3;
    int         requester = 13;
    line_addr_t line      = case_line(52);
    case_flit_t request;
    case_flit_t answer;
    case_flit_t relayed;
    case_flit_t retry;
    case_flit_t data;
    longint unsigned seen;
    longint unsigned since = cycle;

    case_write(requester, RegCtrl, 0, seen);
    case_backoff(requester, 150);
    push_cmd(requester, CmdBegin);
    push_cmd(receiver, CmdBegin);
    case_own(receiver, line);
    case_expect_status("mixed policy", requester, NoLevel, 0);

    // Case 1 at the chain-level receiver: c_receiver = 3 < c_requester = 13, so it
    // takes 32 and Nacks at 32
    case_request("mixed policy", requester, receiver, line, NoLevel, request, answer);
    case_expect_nack("mixed policy", requester, receiver, answer, 32);
    void'(case_find(requester, CaseDat, line, MsgNack, answer.seen, relayed));
    case_expect_status("mixed policy", requester, NoLevel, 1);
    case_expect_status("mixed policy", receiver, 32, 0);
    push_cmd(receiver, CmdCommit);

    // The retry leaves no earlier than BACKOFF_MIN after the Nack and, with
    // nothing else on REQ, is offered by BACKOFF_MAX + 32
    case_expect_retry("mixed policy", requester, line, answer.seen, NoLevel, retry);
    if (retry.msg == MsgGetS && (retry.seen < relayed.seen + 150
                                 || retry.offered > relayed.seen + 150 + 32)) begin
      fail($sformatf("mixed policy: retry offered at %0d and sent at %0d after the Nack at %0d, backoff 150",
                     retry.offered, retry.seen, relayed.seen));
    end
    case_expect_load("mixed policy", requester, line, since, LdOk, case_data(receiver, line));
    case_wait("mixed policy", requester, CaseDat, line, MsgData, retry.seen, data);
    push_cmd(requester, CmdCommit);
    wait_cycles(40);

    // The stall starts 1 to 8 cycles after the Nack and ends 0 to 32 cycles
    // after the last DAT flit of the Data
    case_expect_count("mixed policy", requester, RegNacksRecv, 1);
    case_expect_count("mixed policy", requester, RegRetries, 1);
    case_expect_register("mixed policy", requester, RegStall, data.seen - relayed.seen - 8,
                         data.seen - relayed.seen + 32);
    case_expect_count("mixed policy", requester, RegFutile, 0);
    case_expect_count("mixed policy", requester, RegCommits, 1);
    case_expect_count("mixed policy", receiver, RegNacksSent, 1);
    push_apb_write(requester, RegCtrl, 1);
  endtask

  task automatic test_policy_rules();
    longint unsigned start = cycle;

    case_recording = 1;
    fork
      case_latch_init();
      case_latch_policy();
      case_mixed_policy();
    join
    wait_idle();
    case_expect_count("counters", 1, RegNacksSent, 2);
    case_expect_count("counters", 1, RegCommits, 2);
    case_expect_count("counters", 2, RegNacksSent, 1);
    case_expect_count("counters", 2, RegCommits, 1);
    case_expect_count("counters", 2, RegAborts, 1);
    for (int core = 9; core <= 12; core++) begin
      case_expect_count("counters", core, RegNacksRecv, (core == 12) ? 0 : 1);
      case_expect_count("counters", core, RegCommits, 1);
    end
    wait_idle();
    case_report("policy_rules", start);
  endtask

  // ===========================================================================
  // Clearing writes to the counters
  // ===========================================================================

  // A stall counts one event in every cycle, so a clearing write in cycle w
  // followed by a read in cycle r, both inside the stall, reads the events of
  // cycles w-1 to r-2, which is r - w
  task automatic case_clear_in_stall(int core, longint unsigned cleared);
    logic [31:0]     data;
    longint unsigned seen;

    // The model adds a stall to its bound only when the stall ends, so the
    // bound is opened for this read, which is checked exactly here
    cru_of(core).stall_cycles.high = 64'h1_0000_0000;
    case_read(core, RegStall, data, seen);
    case_checks++;
    if (data !== 32'(seen - cleared)) begin
      fail($sformatf("counter clear: STALL_CYCLES cleared at %0d and read at %0d is %0d, expected %0d",
                     cleared, seen, data, seen - cleared));
    end
  endtask

  task automatic test_counter_clear();
    int         receiver  = 5;
    int         requester = 6;
    int         winner    = 7;
    int         loser     = 9;
    line_addr_t line      = case_line(56);
    line_addr_t lost      = case_line(57);
    case_flit_t request;
    case_flit_t answer;
    logic [31:0]     data;
    longint unsigned seen;
    longint unsigned cleared;
    longint unsigned start = cycle;

    // The retry comes long after the reads inside the stall
    case_recording = 1;
    case_backoff(requester, 500);
    push_cmd(receiver, CmdBegin);
    push_cmd(requester, CmdBegin);
    push_cmd(winner, CmdBegin);
    push_cmd(loser, CmdBegin);
    fork
      case_own(receiver, line);
      case_own(loser, lost);
    join

    // Case 1 both ways: c_receiver = 5 < c_requester = 6 gives a Nack, and
    // c_loser = 9 > c_winner = 7 an abort
    fork
      begin
        case_request("counter clear", requester, receiver, line, NoLevel, request, answer);
        case_expect_nack("counter clear", requester, receiver, answer, 32);
      end
      begin
        case_flit_t lost_request;
        case_flit_t lost_answer;
        case_request("counter clear", winner, loser, lost, NoLevel, lost_request, lost_answer);
        case_expect_abort("counter clear", loser, lost_request, lost_answer, CauseConflictTx);
      end
    join

    // The stall began at most 8 cycles after the Nack, so it covers w-1 on
    wait_cycles(20);
    case_write(requester, RegStall, 0, cleared);
    wait_cycles(10);
    case_clear_in_stall(requester, cleared);
    wait_cycles(37);
    case_clear_in_stall(requester, cleared);
    push_cmd(receiver, CmdCommit);
    push_cmd(requester, CmdCommit);
    push_cmd(winner, CmdCommit);
    wait_idle();

    // Counters that are not zero, each cleared by a write of any value
    case_expect_count("counter clear", receiver, RegNacksSent, 1);
    case_expect_count("counter clear", receiver, RegCommits, 1);
    case_expect_count("counter clear", requester, RegNacksRecv, 1);
    case_expect_count("counter clear", requester, RegRetries, 1);
    case_expect_count("counter clear", loser, RegAborts, 1);
    case_expect_count("counter clear", winner, RegCommits, 1);
    case_write(receiver, RegNacksSent, 32'hFFFF_FFFF, seen);
    case_write(receiver, RegCommits, 0, seen);
    case_write(requester, RegNacksRecv, 32'h1, seen);
    case_write(requester, RegRetries, 32'h8000_0000, seen);
    case_write(requester, RegStall, 0, seen);
    case_write(loser, RegAborts, 32'h5A5A_5A5A, seen);
    case_write(winner, RegCommits, 32'h1, seen);
    case_expect_count("counter clear", receiver, RegNacksSent, 0);
    case_expect_count("counter clear", receiver, RegCommits, 0);
    case_expect_count("counter clear", requester, RegNacksRecv, 0);
    case_expect_count("counter clear", requester, RegRetries, 0);
    case_expect_count("counter clear", requester, RegStall, 0);
    case_expect_count("counter clear", loser, RegAborts, 0);
    case_expect_count("counter clear", winner, RegCommits, 0);
    wait_idle();
    case_report("counter_clear", start);
  endtask
