// =============================================================================
// tb_top_levels.svh : chain levels at their edges on the ports
// =============================================================================

  // ===========================================================================
  // Port record
  // ===========================================================================

  typedef struct {
    longint unsigned offered;
    msg_e            msg;
    line_addr_t      line;
    level_t          level;
    logic            tx;
  } edge_request_t;

  typedef struct {
    longint unsigned accepted;
    longint unsigned offered;
    line_addr_t      line;
    msg_e            snoop;
    int              requester;
    level_t          requester_level;
    msg_e            answer;
    level_t          level;
  } edge_answer_t;

  typedef struct {
    longint unsigned accepted;
    msg_e            msg;
    line_addr_t      line;
    int              nacker;
    level_t          level;
  } edge_dat_t;

  bit                  edge_watch;
  edge_request_t       edge_requests[NumCores][$];
  edge_answer_t        edge_snoops[NumCores][line_addr_t];
  edge_answer_t        edge_answers[NumCores][$];
  edge_dat_t           edge_dats[NumCores][$];
  restart_t            edge_restarts[NumCores][$];
  logic [31:0]         edge_reads[NumCores][int unsigned][$];
  logic [NumCores-1:0] edge_req_held;
  logic [NumCores-1:0] edge_rsp_busy;
  logic [NumCores-1:0] edge_rsp_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_req_held = '0;
      edge_rsp_busy = '0;
      edge_rsp_seen = '0;
    end else if (edge_watch) begin
      for (int core = 0; core < NumCores; core++) begin

        // Requests with the level of their first offer
        if (req_valid[core] && !edge_req_held[core]
            && req_flit[core].hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade}) begin
          edge_requests[core].push_back('{cycle, req_flit[core].hdr.msg, req_flit[core].hdr.addr,
                                          req_flit[core].hdr.level, req_flit[core].hdr.tx});
        end
        edge_req_held[core] = req_valid[core] && !req_ready[core];

        // Snoops and the first flit of their answers
        if (snp_valid[core] && snp_ready[core]) begin
          automatic edge_answer_t entry;
          entry.accepted        = cycle;
          entry.line            = snp_flit[core].hdr.addr;
          entry.snoop           = snp_flit[core].hdr.msg;
          entry.requester       = snp_flit[core].hdr.core_id;
          entry.requester_level = snp_flit[core].hdr.level;
          edge_snoops[core][snp_flit[core].hdr.addr] = entry;
        end
        if (rsp_valid[core] && !edge_rsp_busy[core] && !edge_rsp_seen[core]
            && rsp_flit[core].hdr.msg inside {MsgAck, MsgAckData, MsgNack}
            && edge_snoops[core].exists(rsp_flit[core].hdr.addr)) begin
          automatic edge_answer_t entry = edge_snoops[core][rsp_flit[core].hdr.addr];
          entry.offered = cycle;
          entry.answer  = rsp_flit[core].hdr.msg;
          entry.level   = rsp_flit[core].hdr.level;
          edge_answers[core].push_back(entry);
          edge_snoops[core].delete(rsp_flit[core].hdr.addr);
          edge_rsp_seen[core] = 1'b1;
        end
        if (rsp_valid[core] && rsp_ready[core]) begin
          edge_rsp_busy[core] = two_flit(rsp_flit[core].hdr.msg) && !rsp_flit[core].hdr.beat;
          edge_rsp_seen[core] = 1'b0;
        end

        // Relayed Nacks and the last flit of each grant
        if (dat_valid[core] && dat_ready[core]
            && (dat_flit[core].hdr.msg inside {MsgNack, MsgGrant}
                || (dat_flit[core].hdr.msg == MsgData && dat_flit[core].hdr.beat))) begin
          edge_dats[core].push_back('{cycle, dat_flit[core].hdr.msg, dat_flit[core].hdr.addr,
                                      dat_flit[core].hdr.core_id, dat_flit[core].hdr.level});
        end

        if (restart_valid[core] && restart_ready[core]) edge_restarts[core].push_back(restart[core]);
        if (psel[core] && penable[core] && pready[core] && !pwrite[core]) begin
          edge_reads[core][int'(paddr[core])].push_back(prdata[core]);
        end
      end
    end
  end

  function automatic void edge_clear();
    for (int core = 0; core < NumCores; core++) begin
      edge_requests[core].delete();
      edge_snoops[core].delete();
      edge_answers[core].delete();
      edge_dats[core].delete();
      edge_restarts[core].delete();
      edge_reads[core].delete();
    end
  endfunction

  // ===========================================================================
  // Expectations
  // ===========================================================================

  function automatic level_t edge_level(int value);
    level_t level = '0;
    if (value >= 0) begin
      level.valid = 1'b1;
      level.value = 6'(value);
    end
    return level;
  endfunction

  function automatic string edge_level_text(level_t level);
    if (!level.valid) return (level == '0) ? "none" : $sformatf("none with value %0d", level.value);
    return $sformatf("%0d", level.value);
  endfunction

  // First relayed Nack of a line to a core, or Never
  function automatic longint unsigned edge_first_nack(int core, line_addr_t line);
    foreach (edge_dats[core][i]) begin
      if (edge_dats[core][i].msg == MsgNack && edge_dats[core][i].line == line) begin
        return edge_dats[core][i].accepted;
      end
    end
    return Never;
  endfunction

  function automatic int edge_count_dats(int core, line_addr_t line, msg_e msg);
    int count = 0;
    foreach (edge_dats[core][i]) begin
      if (edge_dats[core][i].msg == msg && edge_dats[core][i].line == line) count++;
    end
    return count;
  endfunction

  // Every request of the line offered in [first, last] carries the level, and
  // at least one was offered
  function automatic void edge_expect_requests(string name, int core, line_addr_t line,
                                               longint unsigned first, longint unsigned last,
                                               int value);
    int seen = 0;
    foreach (edge_requests[core][i]) begin
      automatic edge_request_t request = edge_requests[core][i];
      if (request.line != line || request.offered < first || request.offered > last) continue;
      seen++;
      if (request.level != edge_level(value)) begin
        fail($sformatf("%s: core %0d %s %h offered at %0d carries level %s, expected %s", name,
                       core, request.msg.name(), line, request.offered,
                       edge_level_text(request.level), edge_level_text(edge_level(value))));
      end
    end
    if (seen == 0) begin
      fail($sformatf("%s: core %0d offered no request of %h from %0d to %0d", name, core, line,
                     first, last));
    end
  endfunction

  // Every answer of a receiver to a requester's snoops of the line is a Nack
  // at the level, and at least one came
  function automatic void edge_expect_nacks(string name, int receiver, int requester,
                                            line_addr_t line, int value);
    int seen = 0;
    foreach (edge_answers[receiver][i]) begin
      automatic edge_answer_t answer = edge_answers[receiver][i];
      if (answer.line != line || answer.requester != requester) continue;
      seen++;
      if (answer.answer != MsgNack || answer.level != edge_level(value)) begin
        fail($sformatf("%s: core %0d answered %s of core %0d (level %s) for %h with %s at level %s, expected a Nack at %s",
                       name, receiver, answer.snoop.name(), requester,
                       edge_level_text(answer.requester_level), line, answer.answer.name(),
                       edge_level_text(answer.level), edge_level_text(edge_level(value))));
      end
    end
    if (seen == 0) begin
      fail($sformatf("%s: core %0d answered no snoop of core %0d for %h", name, receiver,
                     requester, line));
    end
  endfunction

  function automatic logic [31:0] edge_status(bit active, int depth, int level, bit stalled);
    logic [31:0] value = '0;
    value[0]    = active;
    value[4:1]  = 4'(depth);
    value[5]    = level >= 0;
    value[11:6] = (level >= 0) ? 6'(level) : 6'd0;
    value[12]   = stalled;
    return value;
  endfunction

  // ===========================================================================
  // Waits
  // ===========================================================================

  localparam int unsigned EdgeTimeout = 3000;

  task automatic edge_wait_answer(string name, int receiver, int requester, line_addr_t line);
    for (int unsigned n = 0; n < EdgeTimeout; n++) begin
      foreach (edge_answers[receiver][i]) begin
        if (edge_answers[receiver][i].line == line
            && edge_answers[receiver][i].requester == requester) return;
      end
      @(posedge clk);
    end
    fail($sformatf("%s: core %0d gave no answer to core %0d for %h in %0d cycles", name, receiver,
                   requester, line, EdgeTimeout));
  endtask

  task automatic edge_wait_dat(string name, int core, line_addr_t line, msg_e msg);
    for (int unsigned n = 0; n < EdgeTimeout; n++) begin
      if (edge_count_dats(core, line, msg) != 0) return;
      @(posedge clk);
    end
    fail($sformatf("%s: core %0d received no %s of %h in %0d cycles", name, core, msg.name(),
                   line, EdgeTimeout));
  endtask

  task automatic edge_wait_grant(string name, int core, line_addr_t line,
                                 output longint unsigned granted);
    granted = Never;
    for (int unsigned n = 0; n < EdgeTimeout; n++) begin
      foreach (edge_dats[core][i]) begin
        if (edge_dats[core][i].line == line && edge_dats[core][i].msg != MsgNack) begin
          granted = edge_dats[core][i].accepted;
          return;
        end
      end
      @(posedge clk);
    end
    fail($sformatf("%s: core %0d received no grant of %h in %0d cycles", name, core, line,
                   EdgeTimeout));
  endtask

  task automatic edge_wait_restart(string name, int core);
    for (int unsigned n = 0; n < EdgeTimeout; n++) begin
      if (edge_restarts[core].size() != 0) return;
      @(posedge clk);
    end
    fail($sformatf("%s: core %0d took no restart in %0d cycles", name, core, EdgeTimeout));
  endtask

  task automatic edge_wait_count(string name, int core, line_addr_t line, msg_e msg,
                                 int unsigned count);
    for (int unsigned n = 0; n < EdgeTimeout; n++) begin
      if (edge_count_dats(core, line, msg) >= count) return;
      @(posedge clk);
    end
    fail($sformatf("%s: core %0d received fewer than %0d %s of %h in %0d cycles", name, core,
                   count, msg.name(), line, EdgeTimeout));
  endtask

  task automatic edge_wait_commits(string name, int core, int unsigned count);
    for (int unsigned n = 0; n < EdgeTimeout; n++) begin
      if (core_of(core).commits >= count) return;
      @(posedge clk);
    end
    fail($sformatf("%s: core %0d has not committed %0d transactions in %0d cycles", name, core,
                   count, EdgeTimeout));
  endtask

  // One APB read through the core model, which also checks it, and its data
  task automatic edge_read(string name, int core, int unsigned addr, output logic [31:0] value);
    int unsigned earlier = edge_reads[core].exists(addr) ? edge_reads[core][addr].size() : 0;
    value = 'x;
    push_apb_read(core, addr);
    for (int unsigned n = 0; n < EdgeTimeout; n++) begin
      @(posedge clk);
      if (edge_reads[core].exists(addr) && edge_reads[core][addr].size() > earlier) begin
        value = edge_reads[core][addr][$];
        return;
      end
    end
    fail($sformatf("%s: core %0d read of %h not done in %0d cycles", name, core, addr,
                   EdgeTimeout));
  endtask

  task automatic edge_expect_register(string name, int core, int unsigned addr, string what,
                                      logic [31:0] expected);
    logic [31:0] value;
    edge_read(name, core, addr, value);
    if (value !== expected) begin
      fail($sformatf("%s: core %0d %s reads %h, expected %h", name, core, what, value, expected));
    end
  endtask

  // ===========================================================================
  // Common checks
  // ===========================================================================

  function automatic int edge_count_requests(int core, line_addr_t line, longint unsigned first,
                                             longint unsigned last);
    int count = 0;
    foreach (edge_requests[core][i]) begin
      if (edge_requests[core][i].line == line && edge_requests[core][i].offered >= first
          && edge_requests[core][i].offered <= last) count++;
    end
    return count;
  endfunction

  function automatic void edge_expect_no_restart(string name, int core);
    if (edge_restarts[core].size() != 0) begin
      fail($sformatf("%s: core %0d took a restart with cause %s", name, core,
                     edge_restarts[core][0].cause.name()));
    end
  endfunction

  function automatic void edge_expect_commits(string name, int core, int unsigned count);
    if (core_of(core).commits != count) begin
      fail($sformatf("%s: core %0d committed %0d transactions, expected %0d", name, core,
                     core_of(core).commits, count));
    end
  endfunction

  // With no abort every relayed Nack of a transactional load miss is applied
  // and counted, and every request after the first of a line is a retry
  task automatic edge_expect_load_counts(string name, int core, line_addr_t lines[$]);
    int unsigned nacks   = 0;
    int unsigned retries = 0;
    foreach (lines[i]) begin
      automatic int requests = edge_count_requests(core, lines[i], 0, Never);
      nacks += edge_count_dats(core, lines[i], MsgNack);
      if (requests > 0) retries += requests - 1;
    end
    edge_expect_register(name, core, RegNacksRecv, "NACKS_RECEIVED", nacks);
    edge_expect_register(name, core, RegRetries, "RETRIES", retries);
  endtask

  // ===========================================================================
  // Case 4 at level 63
  // ===========================================================================

  // Cores 1, 2, 5, 6 and 7 latch L_init 63 and core 3 latches 62. Cores 1, 2
  // and 3 write lines B, A and C, and the others read them, so each writer
  // takes its L_init in case 1 and each reader L_init - 1 or N - 1. Core 2 at
  // 63 then reads B of core 1 at 63 (a raise that saturates), and core 5 at
  // 62 reads C of core 3 at 62 (a raise to 63).
  task automatic test_level_saturate();
    string           name = "level_saturate";
    line_addr_t      a    = pool_line(1);
    line_addr_t      b    = pool_line(2);
    line_addr_t      c    = pool_line(3);
    int              top_cores[5] = '{1, 2, 5, 6, 7};
    int              all_cores[6] = '{1, 2, 3, 5, 6, 7};
    longint unsigned nacked_b5;
    longint unsigned nacked_a6;
    longint unsigned nacked_c7;
    longint unsigned raised;
    longint unsigned held;

    edge_clear();
    edge_watch = 1;

    // Initial levels, latched at the next BEGIN
    foreach (top_cores[i]) push_apb_write(top_cores[i], RegInitLevel, word_t'(63));
    push_apb_write(3, RegInitLevel, word_t'(62));
    foreach (all_cores[i]) push_apb_read(all_cores[i], RegInitLevel);
    wait_idle();

    // Write sets
    push_cmd(1, CmdBegin);
    push_store(1, {b, 3'd0}, 64'hB1, '1, 1'b1);
    push_cmd(2, CmdBegin);
    push_store(2, {a, 3'd0}, 64'hA2, '1, 1'b1);
    push_cmd(3, CmdBegin);
    push_store(3, {c, 3'd0}, 64'hC3, '1, 1'b1);
    for (int core = 1; core <= 3; core++) push_wait(core);
    wait_idle();
    wait_cycles(200);

    // Case 1 gives each writer its L_init
    push_cmd(5, CmdBegin);
    push_load(5, {b, 3'd1}, 1'b1);
    push_cmd(6, CmdBegin);
    push_load(6, {a, 3'd1}, 1'b1);
    push_cmd(7, CmdBegin);
    push_load(7, {c, 3'd1}, 1'b1);
    edge_wait_answer(name, 1, 5, b);
    edge_wait_answer(name, 2, 6, a);
    edge_wait_answer(name, 3, 7, c);
    edge_wait_dat(name, 5, b, MsgNack);
    edge_wait_dat(name, 6, a, MsgNack);
    edge_wait_dat(name, 7, c, MsgNack);
    nacked_b5 = edge_first_nack(5, b);
    nacked_a6 = edge_first_nack(6, a);
    nacked_c7 = edge_first_nack(7, c);
    wait_cycles(StallStartMax + 1);

    // Equal levels at and below the top
    push_load(2, {b, 3'd1}, 1'b1);
    push_load(5, {c, 3'd1}, 1'b1);
    edge_wait_answer(name, 1, 2, b);
    edge_wait_answer(name, 3, 5, c);
    foreach (edge_answers[3][i]) begin
      if (edge_answers[3][i].requester == 5) begin
        raised = edge_answers[3][i].offered;
        break;
      end
    end
    edge_wait_dat(name, 2, b, MsgNack);
    edge_wait_dat(name, 5, c, MsgNack);
    wait_cycles(StallStartMax + 1);

    // Levels and stall bits while every reader waits for a retry
    edge_expect_register(name, 1, RegStatus, "STATUS", edge_status(1, 1, 63, 0));
    edge_expect_register(name, 2, RegStatus, "STATUS", edge_status(1, 1, 63, 1));
    edge_expect_register(name, 3, RegStatus, "STATUS", edge_status(1, 1, 63, 0));
    edge_expect_register(name, 5, RegStatus, "STATUS", edge_status(1, 1, 62, 1));
    edge_expect_register(name, 6, RegStatus, "STATUS", edge_status(1, 1, 62, 1));
    edge_expect_register(name, 7, RegStatus, "STATUS", edge_status(1, 1, 61, 1));
    wait_cycles(200);

    // Every answer so far is a Nack
    held = cycle;
    edge_expect_nacks(name, 1, 5, b, 63);
    edge_expect_nacks(name, 1, 2, b, 63);
    edge_expect_nacks(name, 2, 6, a, 63);
    edge_expect_nacks(name, 3, 5, c, 63);
    foreach (edge_answers[3][i]) begin
      automatic edge_answer_t answer = edge_answers[3][i];
      automatic int           value  = (answer.offered < raised) ? 62 : 63;
      if (answer.requester != 7) continue;
      if (answer.answer != MsgNack || answer.level != edge_level(value)) begin
        fail($sformatf("%s: core 3 answered core 7 for %h at %0d with %s at level %s, expected a Nack at %0d",
                       name, c, answer.offered, answer.answer.name(),
                       edge_level_text(answer.level), value));
      end
    end

    // Requests: none before the first Nack, then the level of the requester rules
    edge_expect_requests(name, 5, b, 0, nacked_b5, -1);
    edge_expect_requests(name, 6, a, 0, nacked_a6, -1);
    edge_expect_requests(name, 7, c, 0, nacked_c7, -1);
    edge_expect_requests(name, 5, b, nacked_b5 + StallStartMax + 1, held, 62);
    edge_expect_requests(name, 6, a, nacked_a6 + StallStartMax + 1, held, 62);
    edge_expect_requests(name, 7, c, nacked_c7 + StallStartMax + 1, held, 61);
    edge_expect_requests(name, 2, b, 0, held, 63);
    edge_expect_requests(name, 5, c, 0, held, 62);

    // Commits release B and C first, then A
    push_cmd(1, CmdCommit);
    push_cmd(3, CmdCommit);
    push_cmd(2, CmdCommit);
    push_cmd(5, CmdCommit);
    push_cmd(6, CmdCommit);
    push_cmd(7, CmdCommit);
    wait_idle();
    foreach (all_cores[i]) begin
      edge_expect_no_restart(name, all_cores[i]);
      edge_expect_commits(name, all_cores[i], 1);
    end
    edge_expect_load_counts(name, 2, '{b});
    edge_expect_load_counts(name, 5, '{b, c});
    edge_expect_load_counts(name, 6, '{a});
    edge_expect_load_counts(name, 7, '{c});
    foreach (all_cores[i]) begin
      edge_expect_register(name, all_cores[i], RegStatus, "STATUS", edge_status(0, 0, -1, 0));
    end
    edge_watch = 0;
    $display("RESULT %s: %0d Nacks of %h relayed to core 2, %0d of %h to core 5", name,
             edge_count_dats(2, b, MsgNack), b, edge_count_dats(5, c, MsgNack), c);
  endtask

  // ===========================================================================
  // Underflow
  // ===========================================================================

  // Core 8 latches L_init 0 and reads line D, which core 4 writes, so the case
  // 1 Nack of core 4 at 32 meets the first underflow row. Core 10 reads line
  // E, which core 9 writes with L_init 0, so core 9 Nacks at level 0 and core
  // 10 meets the second row. A shortest retry delay above the 8 cycles in which
  // a Nack is applied keeps the cancelled retry off REQ.
  task automatic test_level_underflow();
    string           name    = "level_underflow";
    line_addr_t      d       = pool_line(6);
    line_addr_t      e       = pool_line(7);
    int              cores[4] = '{4, 8, 9, 10};
    longint unsigned restarted;

    edge_clear();
    edge_watch = 1;
    push_apb_write(8, RegInitLevel, word_t'(0));
    push_apb_write(9, RegInitLevel, word_t'(0));
    push_apb_write(8, RegBackoffMin, word_t'(16));
    push_apb_write(10, RegBackoffMin, word_t'(16));
    wait_idle();

    push_cmd(4, CmdBegin);
    push_store(4, {d, 3'd0}, 64'hD4, '1, 1'b1);
    push_wait(4);
    push_cmd(9, CmdBegin);
    push_store(9, {e, 3'd0}, 64'hE9, '1, 1'b1);
    push_wait(9);
    wait_idle();
    wait_cycles(200);

    push_cmd(8, CmdBegin);
    push_load(8, {d, 3'd1}, 1'b1);
    push_wait(8);
    push_cmd(10, CmdBegin);
    push_load(10, {e, 3'd1}, 1'b1);
    push_wait(10);
    edge_wait_restart(name, 8);
    edge_wait_restart(name, 10);
    wait_idle();
    wait_cycles(100);
    restarted = cycle;

    // Nack levels, one request each without a level, and the abort cause
    edge_expect_nacks(name, 4, 8, d, 32);
    edge_expect_nacks(name, 9, 10, e, 0);
    edge_expect_requests(name, 8, d, 0, restarted, -1);
    edge_expect_requests(name, 10, e, 0, restarted, -1);
    foreach (cores[i]) begin
      automatic int          core = cores[i];
      automatic line_addr_t  line = (core == 8) ? d : e;
      if (core == 4 || core == 9) begin
        edge_expect_no_restart(name, core);
        continue;
      end
      if (edge_count_requests(core, line, 0, restarted) != 1) begin
        fail($sformatf("%s: core %0d sent %0d requests of %h, expected one", name, core,
                       edge_count_requests(core, line, 0, restarted), line));
      end
      if (edge_restarts[core].size() != 1) begin
        fail($sformatf("%s: core %0d took %0d restarts, expected one", name, core,
                       edge_restarts[core].size()));
      end else if (edge_restarts[core][0].cause != CauseUnderflow
                   || edge_restarts[core][0].code != '0) begin
        fail($sformatf("%s: core %0d restarted with %s code %0d, expected CauseUnderflow code 0",
                       name, core, edge_restarts[core][0].cause.name(),
                       edge_restarts[core][0].code));
      end
      edge_expect_register(name, core, RegLastAbort, "LAST_ABORT", 32'(CauseUnderflow));
      edge_expect_register(name, core, RegAborts + 4 * (CauseUnderflow - 1), "ABORTS_5", 1);
      edge_expect_register(name, core, RegStatus, "STATUS", edge_status(0, 0, -1, 0));
    end

    // The writers commit, then each reader commits a new attempt
    push_cmd(4, CmdCommit);
    push_cmd(9, CmdCommit);
    wait_idle();
    push_cmd(8, CmdBegin);
    push_load(8, {d, 3'd1}, 1'b1);
    push_cmd(8, CmdCommit);
    push_cmd(10, CmdBegin);
    push_load(10, {e, 3'd1}, 1'b1);
    push_cmd(10, CmdCommit);
    wait_idle();
    foreach (cores[i]) edge_expect_commits(name, cores[i], 1);
    edge_expect_register(name, 8, RegLastAbort, "LAST_ABORT", 32'(CauseUnderflow));
    edge_expect_register(name, 10, RegAborts + 4 * (CauseUnderflow - 1), "ABORTS_5", 1);
    edge_watch = 0;
    $display("RESULT %s: cores 8 and 10 restarted with %s and %s", name,
             edge_restarts[8].size() ? edge_restarts[8][0].cause.name() : "none",
             edge_restarts[10].size() ? edge_restarts[10][0].cause.name() : "none");
  endtask

  // ===========================================================================
  // Nacked ownership request
  // ===========================================================================

  // Core 12 stores to line Q, which core 9 has read with L_init 0, and then to
  // line P, which no other core holds. Core 9 Nacks the first request of Q at
  // level 0, and the requester rules would abort core 12 for it (Underflow),
  // so a core 12 that runs on shows an ownership request. Transactional stores
  // may drain in either order, so the home holds every DAT flit to core 12
  // until core 9 has committed, and every later request of Q or P is granted.
  // The drain of Q then asks once, before a retry could leave, and any
  // further request of Q is a retry.
  task automatic test_ownership_nack();
    localparam int unsigned Backoff = 200;
    string           name    = "ownership_nack";
    line_addr_t      p       = pool_line(4);
    line_addr_t      q       = pool_line(5);
    longint unsigned nacked;
    longint unsigned drained = Never;
    longint unsigned granted = Never;
    longint unsigned asked   = Never;
    logic [31:0]     value;

    edge_clear();
    edge_watch = 1;
    push_apb_write(9, RegInitLevel, word_t'(0));
    push_apb_write(12, RegBackoffMin, word_t'(Backoff));
    push_apb_write(12, RegBackoffMax, word_t'(Backoff));
    wait_idle();

    push_cmd(9, CmdBegin);
    push_load(9, {q, 3'd1}, 1'b1);
    push_wait(9);
    wait_idle();

    // Answers to core 12 wait in the home while core 9 reads Q
    force u_net.gen_core[12].u_dat.in_ready_o = 1'b0;
    push_cmd(12, CmdBegin);
    push_store(12, {q, 3'd0}, 64'h12A1, '1, 1'b1);
    push_store(12, {p, 3'd0}, 64'h12A0, '1, 1'b1);
    push_wait(12);
    edge_wait_answer(name, 9, 12, q);
    wait_cycles(100);
    edge_expect_nacks(name, 9, 12, q, 0);
    if (edge_count_requests(12, q, 0, cycle) != 1) begin
      fail($sformatf("%s: core 12 sent %0d requests of %h while the Nack of the first was held, expected one",
                     name, edge_count_requests(12, q, 0, cycle), q));
    end
    push_cmd(9, CmdCommit);
    edge_wait_commits(name, 9, 1);
    release u_net.gen_core[12].u_dat.in_ready_o;

    // One request of Q without a level, Nacked at level 0 and not applied, then the drain of Q
    edge_wait_dat(name, 12, q, MsgNack);
    nacked = edge_first_nack(12, q);
    edge_wait_grant(name, 12, q, drained);
    edge_wait_grant(name, 12, p, granted);
    while (cycle < nacked + Backoff + 32 + 100) @(posedge clk);
    edge_expect_requests(name, 12, q, 0, nacked, -1);
    foreach (edge_requests[12][i]) begin
      if (edge_requests[12][i].line == q && edge_requests[12][i].offered > nacked) begin
        asked = edge_requests[12][i].offered;
        break;
      end
    end
    if (asked == Never || asked > drained) begin
      fail($sformatf("%s: core 12 offered no request of %h between its Nack at %0d and its grant at %0d",
                     name, q, nacked, drained));
    end else if (asked >= nacked + Backoff) begin
      fail($sformatf("%s: the drain of %h asked %0d cycles after the Nack, no earlier than a retry, so the two are not told apart",
                     name, q, asked - nacked));
    end
    foreach (edge_requests[12][i]) begin
      if (edge_requests[12][i].line == q && (!edge_requests[12][i].tx
                                             || edge_requests[12][i].msg == MsgGetS)) begin
        fail($sformatf("%s: core 12 asked for %h with a %s tx %0d", name, q,
                       edge_requests[12][i].msg.name(), edge_requests[12][i].tx));
      end
    end
    edge_expect_no_restart(name, 12);
    push_cmd(12, CmdCommit);
    wait_idle();

    // No retry of Q at any time, and the Nack of Q is not counted
    if (edge_count_requests(12, q, nacked + 1, Never) != 1) begin
      fail($sformatf("%s: core 12 sent %0d requests of %h after its Nack at %0d, expected the one of its drain",
                     name, edge_count_requests(12, q, nacked + 1, Never), q, nacked));
    end
    edge_expect_no_restart(name, 12);
    edge_expect_commits(name, 12, 1);
    edge_read(name, 12, RegNacksRecv, value);
    if (value != 0) fail($sformatf("%s: core 12 NACKS_RECEIVED reads %0d, expected 0", name, value));
    push_expect_load(10, {q, 3'd0}, 64'h12A1, 1'b0, 1);
    push_expect_load(10, {p, 3'd0}, 64'h12A0, 1'b0, 1);
    wait_idle();
    edge_watch = 0;
    $display("RESULT %s: request of %h Nacked at %0d, its drain asked %0d cycles later and was granted at %0d, %h granted at %0d, NACKS_RECEIVED %0d",
             name, q, nacked, asked - nacked, drained, p, granted, value);
  endtask

  // ===========================================================================
  // Random traffic with another L_init
  // ===========================================================================

  // Mostly short transactions on eight lines, so that Nacks and the level
  // rules come often, with plain traffic on the other words of those lines
  task automatic test_random_levels();
    word_t           final_memory[word_addr_t];
    int unsigned     init_level;
    int unsigned     aborts[NumCauses];
    longint unsigned nacks = 0;
    longint unsigned start = cycle;

    if (!$value$plusargs("init_level=%d", init_level) || init_level > 63) begin
      fail("random_levels: +init_level=<0 to 63> is missing");
      return;
    end
    for (int core = 0; core < NumCores; core++) begin
      push_apb_write(core, RegInitLevel, word_t'(init_level));
      push_apb_read(core, RegInitLevel);
      core_of(core).async_aborts = 1;
    end
    wait_idle();

    for (int core = 0; core < NumCores; core++) begin
      for (int n = 0; n < 3; n++) begin
        automatic int unsigned choice = $urandom_range(99, 0);
        automatic word_addr_t  addr   = pool_word($urandom_range(7, 0), $urandom_range(6, 0));
        if (choice < 50) push_random_txn(core, 8);
        else if (choice < 75) push_load(core, addr, 1'b0, -1);
        else push_store(core, addr, unique_data(core, n));
      end
      push_wait(core);
    end
    wait_idle();

    for (int core = 0; core < NumCores; core++) begin
      foreach (aborts[cause]) aborts[cause] += core_of(core).aborts[cause];
      nacks += cru_of(core).nacks_sent;
    end
    void'(check_serializable(final_memory));
    check_final_memory(final_memory);
    for (int core = 0; core < NumCores; core++) check_counters(core);
    wait_idle();
    $display("RESULT random_levels: INIT_LEVEL %0d, %0d commits and %0d Nacks in %0d cycles, aborts by cause %p",
             init_level, committed.size(), nacks, cycle - start, aborts);
  endtask
