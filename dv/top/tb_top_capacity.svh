// =============================================================================
// tb_top_capacity.svh : capacity aborts, STATUS and LAST_ABORT tests
// =============================================================================

  // ===========================================================================
  // Restart and STATUS monitors
  // ===========================================================================

  // L2 size for the capacity prediction of the conflict model
  initial l2_sets = TbL2Sets;

  // LAST_ABORT holds the latest abort from its abort point, so a read inside
  // the restart window already shows the abort whose restart is raised
  bit          last_abort_early;
  abort_cause_e restart_causes[NumCores][$];
  logic [NumCores-1:0] restart_raised_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      restart_raised_q = '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (restart_valid[core] && !restart_raised_q[core]) begin
          restart_causes[core].push_back(restart[core].cause);
          if (last_abort_early) begin
            regs_of(core).last_abort = {16'h0, restart[core].code, 4'h0, restart[core].cause};
          end
        end
        restart_raised_q[core] = restart_valid[core] && !restart_ready[core];
      end
    end
  end

  bit          status_watch;
  int unsigned status_active_reads;
  int unsigned status_idle_reads;
  int unsigned status_ended_reads;
  int unsigned status_level_exact;
  int unsigned status_stall_exact;

  // A STATUS read against the command model and the conflict model. While a
  // transaction is open the fields must match its depth, one of the possible
  // levels and the stall state, or read as zero once an abort may have come.
  function automatic void check_status(int core, logic [31:0] value);
    core_model   command = core_of(core);
    cru_model    model   = cru_of(core);
    int          allowed[$];
    int          level;
    bit          ended;
    string       why;

    if (!command.active()) begin
      status_idle_reads++;
      if (value != '0) fail($sformatf("core %0d: STATUS %h with no transaction active", core, value));
      return;
    end

    ended = model.doomed || model.capacity_due || model.causes != '0;
    if (value == '0 && ended) begin
      status_ended_reads++;
      return;
    end

    status_active_reads++;
    model.allowed_levels(allowed);
    level = value[5] ? int'(value[11:6]) : NoLevel;
    if (value[31:13] != '0) why = "reserved bits set";
    else if (!value[0]) why = "active clear";
    else if (value[4:1] != 4'(command.depth)) why = $sformatf("depth %0d, expected %0d", value[4:1], command.depth);
    else if (!value[5] && value[11:6] != '0) why = "level value without its valid bit";
    else if (!has(allowed, level)) why = $sformatf("level %0d, the model allows %p", level, allowed);
    else if (!value[12] && model.stall_sure(cycle, cycle)) why = "stalled clear during a certain stall";
    else if (value[12] && !model.stall_maybe(cycle, cycle)) why = "stalled set with no Nacked miss";
    if (why != "") begin
      fail($sformatf("core %0d: STATUS %h: %s", core, value, why));
      return;
    end
    if (allowed.size() == 1 && allowed[0] != NoLevel) status_level_exact++;
    if (model.stall_sure(cycle, cycle)) status_stall_exact++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && status_watch) begin
      for (int core = 0; core < NumCores; core++) begin
        if (psel[core] && penable[core] && pready[core] && !pwrite[core]
            && paddr[core] == ApbAddrWidth'(RegStatus)) begin
          check_status(core, prdata[core]);
        end
      end
    end
  end

  // ABORTS_c read back to back while an abort is due places its abort point:
  // after the last read that does not show it, and at least two cycles before
  // the first read that does
  int              poll_core = -1;
  int unsigned     poll_address;
  longint unsigned poll_base;
  longint unsigned poll_old;
  longint unsigned poll_new;
  longint unsigned poll_restart;
  longint unsigned poll_last_dat;
  int unsigned     poll_count;

  always @(posedge clk) begin
    if (rst_n && poll_core >= 0) begin
      if (psel[poll_core] && penable[poll_core] && pready[poll_core] && !pwrite[poll_core]
          && paddr[poll_core] == ApbAddrWidth'(poll_address)) begin
        if (prdata[poll_core] == poll_base && poll_new == 0) poll_old = cycle;
        else if (prdata[poll_core] == poll_base + 1 && poll_new == 0) poll_new = cycle;
        else if (prdata[poll_core] != poll_base + 1) begin
          fail($sformatf("core %0d: APB read %h = %0d while one abort is due after %0d", poll_core,
                         poll_address, prdata[poll_core], poll_base));
        end
      end
      if (dat_valid[poll_core] && dat_ready[poll_core] && poll_restart == 0) poll_last_dat = cycle;
      if (restart_valid[poll_core] && poll_restart == 0) poll_restart = cycle;
    end
  end

  // The counter is read by the monitor alone until the restart is taken
  function automatic void start_poll(int core, abort_cause_e cause);
    poll_core     = core;
    poll_address  = RegAborts + 4 * (int'(cause) - 1);
    poll_base     = core_of(core).aborts[cause];
    poll_old      = 0;
    poll_new      = 0;
    poll_restart  = 0;
    poll_last_dat = 0;
    poll_count    = 0;
    regs_of(core).exact_counts = 0;
  endfunction

  function automatic void push_polls(int core, int unsigned count);
    for (int n = 0; n < count; n++) push_apb_read(core, poll_address);
    poll_count += count;
  endfunction

  // Restart no later than 24 cycles after the later of the abort point and the last DAT flit
  function automatic void check_poll(string what);
    longint unsigned latest;
    regs_of(poll_core).exact_counts = 1;
    if (poll_new == 0) begin
      fail($sformatf("%s: %0d reads of ABORTS did not show the abort", what, poll_count));
    end else if (poll_restart == 0) begin
      fail($sformatf("%s: no restart raised", what));
    end else begin
      latest = (poll_new - 2 > poll_last_dat) ? poll_new - 2 : poll_last_dat;
      $display("RESULT %s: abort point in cycles %0d to %0d, last DAT flit %0d, restart raised %0d, %0d cycles after the latest allowed start (limit 24)",
               what, poll_old - 1, poll_new - 2, poll_last_dat, poll_restart,
               longint'(poll_restart) - longint'(latest));
      if (poll_restart > latest + AbortPointLimit) begin
        fail($sformatf("%s: restart raised %0d cycles after the later of the abort point bound %0d and the last DAT flit %0d",
                       what, poll_restart - latest, poll_new - 2, poll_last_dat));
      end
      if (poll_old != 0 && poll_restart + 1 < poll_old) begin
        fail($sformatf("%s: restart raised in cycle %0d, before the abort point", what, poll_restart));
      end
    end
    poll_core = -1;
  endfunction

  function automatic void report_status_reads();
    int unsigned predicted = 0;
    int unsigned taken     = 0;
    for (int core = 0; core < NumCores; core++) begin
      predicted += cru_of(core).capacity_predicted;
      taken     += cru_of(core).capacity_taken;
    end
    $display("RESULT capacity: %0d aborts predicted by the conflict model, %0d of them restarted with a capacity cause",
             predicted, taken);
    $display("RESULT status: %0d reads with a transaction active, %0d with its abort possible and no transaction shown, %0d with none active, %0d with one level predicted, %0d in a certain stall",
             status_active_reads, status_ended_reads, status_idle_reads, status_level_exact,
             status_stall_exact);
  endfunction

  // ===========================================================================
  // Addresses and expectations
  // ===========================================================================

  // Line n of one L1 set, spread over the L2 sets of that L1 set
  function automatic word_addr_t l1_set_word(int unsigned set, int unsigned n);
    return {line_addr_t'('h6000 + set + TbL1Sets * n), 3'(n % WordsPerLine)};
  endfunction

  // Line n of one L2 set
  function automatic word_addr_t l2_set_word(int unsigned set, int unsigned n);
    return {line_addr_t'('h6800 + set + TbL2Sets * n), 3'(n % WordsPerLine)};
  endfunction

  localparam int unsigned PollReads = 100;

  function automatic word_t capacity_data(int unsigned round, int unsigned n);
    return {8'hCA, 8'(round), 16'(n), 32'h5EED_0000 + 32'(n)};
  endfunction

  typedef struct {
    int unsigned commits;
    int unsigned restarts;
    int unsigned aborts[NumCauses];
  } tally_t;

  function automatic tally_t tally(int core);
    tally_t now;
    now.commits  = core_of(core).commits;
    now.restarts = restart_causes[core].size();
    now.aborts   = core_of(core).aborts;
    return now;
  endfunction

  // The last command was the outermost COMMIT, answered OK, and nothing aborted
  function automatic void expect_committed(int core, tally_t baseline, cmd_rsp_t last, string what);
    tally_t now = tally(core);
    if (last.status != CmdOk || last.depth != 0) begin
      fail($sformatf("%s: COMMIT answered %s depth %0d, expected OK", what, last.status.name(),
                     last.depth));
    end
    if (now.commits != baseline.commits + 1) begin
      fail($sformatf("%s: %0d commits, expected %0d", what, now.commits, baseline.commits + 1));
    end
    if (now.restarts != baseline.restarts) begin
      fail($sformatf("%s: restart raised with cause %s", what, restart_causes[core][$].name()));
    end
  endfunction

  // The last command was the outermost COMMIT, answered ABORTED, and exactly
  // one restart with the cause followed
  function automatic void expect_aborted(int core, tally_t baseline, cmd_rsp_t last,
                                         abort_cause_e cause, string what);
    tally_t now = tally(core);
    if (last.status != CmdAborted || last.depth != 0) begin
      fail($sformatf("%s: COMMIT answered %s depth %0d, expected ABORTED", what,
                     last.status.name(), last.depth));
    end
    if (now.commits != baseline.commits) begin
      fail($sformatf("%s: %0d commits, expected %0d", what, now.commits, baseline.commits));
    end
    if (now.restarts != baseline.restarts + 1) begin
      fail($sformatf("%s: %0d restarts raised, expected 1", what, now.restarts - baseline.restarts));
    end else if (restart_causes[core][$] != cause) begin
      fail($sformatf("%s: restart cause %s, expected %s", what, restart_causes[core][$].name(),
                     cause.name()));
    end
    for (int c = 1; c < NumCauses; c++) begin
      automatic int unsigned expected = baseline.aborts[c] + ((c == int'(cause)) ? 1 : 0);
      if (now.aborts[c] != expected) begin
        fail($sformatf("%s: %0d restarts with cause %0d, expected %0d", what, now.aborts[c], c,
                       expected));
      end
    end
  endfunction

  // LAST_ABORT, the counters of the cause and of commits, and STATUS
  task automatic read_abort_registers(int core, abort_cause_e cause);
    push_apb_read(core, RegLastAbort);
    push_apb_read(core, RegAborts + 4 * (int'(cause) - 1));
    push_apb_read(core, RegCommits);
    push_apb_read(core, RegStatus);
  endtask

  function automatic void expect_last_abort(int core, abort_cause_e cause, string what);
    logic [31:0] expected = {16'h0, 8'h0, 4'h0, 4'(cause)};
    if (regs_of(core).last_abort != expected) begin
      fail($sformatf("%s: LAST_ABORT model %h, expected %h", what, regs_of(core).last_abort,
                     expected));
    end
  endfunction

  // ===========================================================================
  // L1 capacity
  // ===========================================================================

  task automatic test_capacity_l1();
    localparam int Core   = 0;
    localparam int Reader = 1;
    localparam int Set    = 1;
    word_addr_t    words[L1Ways + 1];
    tally_t        baseline;

    foreach (words[n]) words[n] = l1_set_word(Set, n);
    status_watch     = 1;
    last_abort_early = 1;

    // Eight lines of one set fit its ways and commit
    baseline = tally(Core);
    push_cmd(Core, CmdBegin);
    push_apb_read(Core, RegStatus);
    for (int n = 0; n < L1Ways; n++) push_store(Core, words[n], capacity_data(1, n), '1, 1'b1);
    push_wait(Core);
    push_apb_read(Core, RegStatus);
    push_cmd(Core, CmdCommit);
    push_apb_read(Core, RegStatus);
    wait_idle();
    expect_committed(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, "capacity_l1 eight lines");
    for (int n = 0; n < L1Ways; n++) push_expect_load(Reader, words[n], capacity_data(1, n), 1'b0, 1);
    wait_idle();

    // A ninth line, which no cache holds, is filled into a set of eight W lines
    baseline = tally(Core);
    start_poll(Core, CauseL1Capacity);
    hold_restart[Core] = 1;
    push_cmd(Core, CmdBegin);
    push_cmd(Core, CmdBegin);
    push_apb_read(Core, RegStatus);
    push_cmd(Core, CmdCommit);
    push_apb_read(Core, RegStatus);
    for (int n = 0; n <= L1Ways; n++) push_store(Core, words[n], capacity_data(2, n), '1, 1'b1);
    push_polls(Core, PollReads);
    push_cmd(Core, CmdCommit);
    push_idle(Core, 20);
    push_apb_read(Core, RegStatus);
    push_apb_read(Core, RegLastAbort);
    wait_idle();
    if (!restart_valid[Core]) fail("capacity_l1: restart not raised after the ninth line");
    hold_restart[Core] = 0;
    wait_cycles(20);
    check_poll("capacity_l1");
    expect_aborted(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, CauseL1Capacity,
                   "capacity_l1 nine lines");
    expect_last_abort(Core, CauseL1Capacity, "capacity_l1");
    read_abort_registers(Core, CauseL1Capacity);

    // The aborted stores are seen by neither core
    for (int n = 0; n <= L1Ways; n++) begin
      automatic word_t kept = (n < L1Ways) ? capacity_data(1, n) : init_word(words[n]);
      push_expect_load(Core, words[n], kept, 1'b0, 1);
      push_expect_load(Reader, words[n], kept, 1'b0, 1);
    end
    wait_idle();

    // After the restart the eight lines commit again
    baseline = tally(Core);
    push_cmd(Core, CmdBegin);
    for (int n = 0; n < L1Ways; n++) push_store(Core, words[n], capacity_data(3, n), '1, 1'b1);
    push_cmd(Core, CmdCommit);
    wait_idle();
    expect_committed(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, "capacity_l1 after restart");
    for (int n = 0; n < L1Ways; n++) push_expect_load(Reader, words[n], capacity_data(3, n), 1'b0, 1);
    wait_idle();
    check_counters(Core);
    wait_idle();
    report_status_reads();
  endtask

  // ===========================================================================
  // L2 capacity
  // ===========================================================================

  task automatic test_capacity_l2();
    localparam int Core   = 0;
    localparam int Reader = 1;
    localparam int Set    = 2;
    word_addr_t    words[L2Ways + 1];
    tally_t        baseline;

    foreach (words[n]) words[n] = l2_set_word(Set, n);
    status_watch     = 1;
    last_abort_early = 1;

    // Sixteen read-set lines of one L2 set fit its ways, half of them tracked
    // after their L1 eviction, and commit
    baseline = tally(Core);
    push_cmd(Core, CmdBegin);
    push_apb_read(Core, RegStatus);
    for (int n = 0; n < L2Ways; n++) push_expect_load(Core, words[n], init_word(words[n]), 1'b1, 1);
    push_apb_read(Core, RegStatus);
    push_cmd(Core, CmdCommit);
    push_apb_read(Core, RegStatus);
    wait_idle();
    expect_committed(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, "capacity_l2 sixteen lines");

    // The same sixteen lines read again and a seventeenth line written
    baseline = tally(Core);
    start_poll(Core, CauseL2Capacity);
    hold_restart[Core] = 1;
    push_cmd(Core, CmdBegin);
    push_apb_read(Core, RegStatus);
    for (int n = 0; n < L2Ways; n++) push_load(Core, words[n], 1'b1, n % 2);
    push_store(Core, words[L2Ways], capacity_data(1, L2Ways), '1, 1'b1);
    push_polls(Core, PollReads);
    push_cmd(Core, CmdCommit);
    push_idle(Core, 20);
    push_apb_read(Core, RegStatus);
    push_apb_read(Core, RegLastAbort);
    wait_idle();
    if (!restart_valid[Core]) fail("capacity_l2: restart not raised after the seventeenth line");
    hold_restart[Core] = 0;
    wait_cycles(20);
    check_poll("capacity_l2");
    expect_aborted(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, CauseL2Capacity,
                   "capacity_l2 seventeen lines");
    expect_last_abort(Core, CauseL2Capacity, "capacity_l2");
    read_abort_registers(Core, CauseL2Capacity);

    // The aborted store is seen by neither core
    push_expect_load(Core, words[L2Ways], init_word(words[L2Ways]), 1'b0, 1);
    push_expect_load(Reader, words[L2Ways], init_word(words[L2Ways]), 1'b0, 1);
    wait_idle();

    // A new transaction starts after the restart
    baseline = tally(Core);
    push_cmd(Core, CmdBegin);
    push_apb_read(Core, RegStatus);
    push_cmd(Core, CmdCommit);
    wait_idle();
    expect_committed(Core, baseline, gen_core[Core].u_core.cmd_last_rsp, "capacity_l2 after restart");
    check_counters(Core);
    wait_idle();
    report_status_reads();
  endtask

  // ===========================================================================
  // STATUS with a level and a stall
  // ===========================================================================

  // Core 2 writes a line and Nacks the FwdGetS of core 3, which ranks lower,
  // so core 2 takes the initial level and core 3 one below it, stalled until
  // core 2 commits
  task automatic test_status_fields();
    localparam int Holder    = 2;
    localparam int Requester = 3;
    word_addr_t    line_word = l1_set_word(0, 0);
    tally_t        holder_before;
    tally_t        requester_before;

    status_watch     = 1;
    holder_before    = tally(Holder);
    requester_before = tally(Requester);

    push_cmd(Holder, CmdBegin);
    push_apb_read(Holder, RegStatus);
    push_store(Holder, line_word, capacity_data(4, 0), '1, 1'b1);
    push_wait(Holder);
    push_idle(Holder, 350);
    push_apb_read(Holder, RegStatus);
    push_cmd(Holder, CmdCommit);
    push_apb_read(Holder, RegStatus);

    push_idle(Requester, 100);
    push_cmd(Requester, CmdBegin);
    push_load(Requester, line_word, 1'b1, 0);
    push_idle(Requester, 150);
    push_apb_read(Requester, RegStatus);
    push_wait(Requester);
    push_cmd(Requester, CmdCommit);
    push_apb_read(Requester, RegStatus);
    wait_idle();

    expect_committed(Holder, holder_before, gen_core[Holder].u_core.cmd_last_rsp,
                     "status_fields holder");
    expect_committed(Requester, requester_before, gen_core[Requester].u_core.cmd_last_rsp,
                     "status_fields requester");
    push_expect_load(Requester, line_word, capacity_data(4, 0), 1'b0, 1);
    wait_idle();
    check_counters(Holder);
    check_counters(Requester);
    wait_idle();
    report_status_reads();

    // Both levels and the stall must have been predicted, or the reads checked little
    if (status_level_exact < 2) begin
      fail($sformatf("status_fields: %0d STATUS reads with one level predicted, expected 2",
                     status_level_exact));
    end
    if (status_stall_exact < 1) fail("status_fields: no STATUS read in a certain stall");
  endtask
