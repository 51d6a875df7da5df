// =============================================================================
// tb_top_onereset.svh : one subsystem reset while the others run
// =============================================================================

  // ===========================================================================
  // Reset of one subsystem
  // ===========================================================================

  localparam int          OneResetCore    = 5;
  localparam int unsigned OneResetWait    = 4000;
  localparam int unsigned OneResetPorts   = 3;
  localparam int unsigned OneResetSettled = TbL2Sets + 18;
  localparam int unsigned OneResetPool    = 24;

  bit              one_reset_seen[NumCores];
  bit              one_reset_timed[NumCores];
  int unsigned     one_reset_since[NumCores];
  int              one_reset_first[NumCores][OneResetPorts];
  int unsigned     one_reset_count;
  int unsigned     one_reset_timed_count;
  int unsigned     one_reset_first_latest;
  int unsigned     one_reset_lost_loads;
  int unsigned     one_reset_ghosts;
  int unsigned     one_reset_net_flits;

  // The stores of a transaction cut short by the reset never commit
  for (genvar core = 0; core < NumCores; core++) begin : gen_one_reset
    always @(negedge core_rst_n[core]) gen_core[core].u_core.tx_stores.delete();
  end

  // The monitors keep per-core state across the flits of a message, which
  // the reset cuts short. The ports never showed which stores of the core
  // reached memory, so every line it stored to loses its order, and its
  // earlier stores count as those of another core from now on.
  function automatic void forget_subsystem(int core);
    int ghost = NumCores + core;

    rsp_in_message[core] = 1'b0;
    rsp_timed[core]      = 1'b0;
    snoop_accepted[core].delete();
    snoop_kind[core].delete();
    cmd_seen[core].delete();
    req_offered[core]    = 1'b0;
    rsp_busy[core]       = 1'b0;
    rsp_answered[core]   = 1'b0;
    restart_seen[core]   = 1'b0;
    for (int port = 0; port < HoldPorts; port++) hold_open[core][port] = 0;
    case_rsp_beat[core]  = 1'b0;
    edge_req_held[core]  = 1'b0;
    edge_rsp_busy[core]  = 1'b0;
    edge_rsp_seen[core]  = 1'b0;
    retry_waits[core].delete();
    retry_open[core].delete();
    retry_nacks[core].delete();
    bound_steps[core].push_back('{cycle, BackoffMinReset, BackoffMaxReset});

    // Models
    cru_of(core).reset();
    core_of(core).reset();
    core_of(core).clear_counts();
    regs_of(core).reset();
    copy_lost[core].delete();
    copy_filled[core].delete();

    // Store record
    foreach (write_log[addr]) begin
      automatic bit own = 0;
      foreach (write_log[addr][i]) begin
        if (write_log[addr][i].core == core) begin
          write_log[addr][i].core = ghost;
          own = 1;
          one_reset_ghosts++;
        end
      end
      if (!own) continue;
      order_lost[word_to_line(addr)] = 1;
      if (own_stores[addr].exists(core)) begin
        foreach (own_stores[addr][core][n]) begin
          own_stores[addr][ghost].push_back(own_stores[addr][core][n]);
        end
        own_stores[addr].delete(core);
      end
    end
  endfunction

  // Flits of the reset core still in the network
  function automatic int unsigned net_flits(int core);
    if (core != OneResetCore) return 0;
    return u_net.gen_core[OneResetCore].u_req.queue.size()
           + u_net.gen_core[OneResetCore].u_snp.queue.size()
           + u_net.gen_core[OneResetCore].u_rsp.queue.size()
           + u_net.gen_core[OneResetCore].u_dat.queue.size();
  endfunction

  // Reset is asserted and released at a falling clock edge, so every
  // process of the next rising edge sees the same state
  task automatic assert_subsystem_reset(int core, bit timed = 0);
    @(negedge clk);
    one_reset_net_flits += net_flits(core);
    core_rst_n[core]       = 1'b0;
    u_net.core_rst_n[core] = 1'b0;
    core_settled[core]     = 1'b0;
    one_reset_seen[core]   = 1;
    one_reset_timed[core]  = timed;
    program_queue[core].delete();
    u_home.clear_core(core);
    forget_subsystem(core);
    one_reset_count++;
    if (verbose) $display("[%0d] subsystem %0d reset alone", cycle, core);
  endtask

  task automatic release_subsystem_reset(int core);
    @(negedge clk);
    core_rst_n[core]       = 1'b1;
    u_net.core_rst_n[core] = 1'b1;
  endtask

  // ===========================================================================
  // Ports of a subsystem in its own reset and sweep
  // ===========================================================================

  function automatic bit raised_any(int core);
    return ld_ready_core[core] != '0 || st_ready[core] || cmd_ready[core] || snp_ready[core]
           || dat_ready[core] || pready[core] || ld_rsp_valid[core] != '0 || cmd_rsp_valid[core]
           || restart_valid[core] || req_valid[core] || rsp_valid[core];
  endfunction

  always @(posedge clk) begin
    for (int core = 0; core < NumCores; core++) begin
      if (!one_reset_seen[core]) continue;
      if (!core_rst_n[core]) begin
        one_reset_since[core] = 0;
        for (int port = 0; port < OneResetPorts; port++) one_reset_first[core][port] = -1;
      end else if (one_reset_since[core] <= OneResetSettled) begin
        one_reset_since[core]++;
      end

      // Cycle k after the release is seen at count k + 2
      if (!core_rst_n[core] || one_reset_since[core] <= TbL2Sets + 2) begin
        if (raised_any(core)) begin
          fail($sformatf("subsystem %0d raises a ready or valid %s", core,
                         core_rst_n[core] ? $sformatf("in cycle %0d of its sweep",
                                                      int'(one_reset_since[core]) - 2)
                                          : "in its own reset"));
        end
      end

      // First access of the load and store ports, which waited from cycle 0
      if (core_rst_n[core] && one_reset_since[core] <= OneResetSettled) begin
        automatic logic [OneResetPorts-1:0] accepted = {st_valid[core] && st_ready[core],
                                                        ld_valid_core[core] & ld_ready_core[core]};
        for (int port = 0; port < OneResetPorts; port++) begin
          if (accepted[port] && one_reset_first[core][port] < 0) begin
            one_reset_first[core][port] = int'(one_reset_since[core]) - 2;
          end
        end
        if (one_reset_since[core] == OneResetSettled) begin
          core_settled[core] = 1'b1;
          if (one_reset_timed[core]) begin
            one_reset_timed_count++;
            if (!dat_ready[core]) begin
              fail($sformatf("subsystem %0d: DAT ready still low in cycle %0d after its reset", core,
                             TbL2Sets + 16));
            end
            for (int port = 0; port < OneResetPorts; port++) begin
              if (one_reset_first[core][port] < 0) begin
                fail($sformatf("subsystem %0d: port %0d has not accepted by cycle %0d after its reset",
                               core, port, TbL2Sets + 16));
              end else if (one_reset_first[core][port] > one_reset_first_latest) begin
                one_reset_first_latest = one_reset_first[core][port];
              end
            end
          end
        end
      end
    end
  end

  // Plain loads that the lost-order rule checked
  always @(posedge clk) begin
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < NumLoadPorts; port++) begin
        if (rst_n && ld_rsp_valid[core][port] && ld_rsp[core][port].status == LdOk) begin
          automatic load_seen_t seen = load_seen[core][port][ld_rsp[core][port].id];
          if (!seen.tx && order_lost.exists(word_to_line(seen.addr))) one_reset_lost_loads++;
        end
      end
    end
  end

  // ===========================================================================
  // Waits
  // ===========================================================================

  task automatic wait_idle_within(int unsigned limit, string what);
    int unsigned waited = 0;
    bit          all_done;
    do begin
      @(posedge clk);
      waited++;
      all_done = u_home.idle();
      for (int core = 0; core < NumCores; core++) begin
        if (!core_done[core] || program_queue[core].size() != 0) all_done = 0;
      end
    end while (!all_done && waited < limit);
    if (!all_done) fail($sformatf("%s: requests still open after %0d cycles", what, limit));
    wait_cycles(4);
  endtask

  // A single commit shows every older store of the core written into the L1
  task automatic fence_core(int core, string what);
    int unsigned commits = core_of(core).commits;
    push_cmd(core, CmdBegin);
    push_store(core, private_word(core, 126), unique_data(core, 'hFFFE), '1, 1'b1);
    push_cmd(core, CmdCommit);
    wait_idle_within(OneResetWait, what);
    if (core_of(core).commits != commits + 1) fail($sformatf("%s: the fence of core %0d did not commit",
                                                             what, core));
  endtask

  // The home holds every line of the list with a transaction that waits on the core
  task automatic wait_home_waits(line_addr_t lines[$], int core, string what);
    bit all_waiting;
    for (int unsigned waited = 0; waited < OneResetWait; waited++) begin
      all_waiting = 1;
      foreach (lines[i]) if (!u_home.waits_on(lines[i], core)) all_waiting = 0;
      if (all_waiting) return;
      @(posedge clk);
    end
    fail($sformatf("%s: the home never waited on core %0d for every line", what, core));
  endtask

  task automatic wait_home_queued(line_addr_t line, int core, string what);
    for (int unsigned waited = 0; waited < OneResetWait; waited++) begin
      if (u_home.queued(line, core) != 0) return;
      @(posedge clk);
    end
    fail($sformatf("%s: no request of core %0d for line %h queued at the home", what, core, line));
  endtask

  function automatic void report_one_reset(string name);
    automatic int unsigned lost_lines = order_lost.size();
    $display("RESULT %s: %0d resets of subsystem %0d, %0d timed to the first access (latest cycle %0d, limit %0d)",
             name, one_reset_count, OneResetCore, one_reset_timed_count, one_reset_first_latest,
             TbL2Sets + 16);
    $display("RESULT %s: %0d lines lost their order, %0d stores taken from the reset core, %0d plain loads checked by the lost-order rule",
             name, lost_lines, one_reset_ghosts, one_reset_lost_loads);
    $display("RESULT %s: home clean-up took %0d answers as Ack, dropped %0d queued requests, ended %0d own requests in service, removed %0d sharer and %0d owner entries, dropped %0d flits in the home and %0d in the network",
             name, u_home.cleared_answers, u_home.cleared_queued, u_home.cleared_served,
             u_home.cleared_sharers, u_home.cleared_owners, u_home.cleared_flits,
             one_reset_net_flits);
  endfunction

  // ===========================================================================
  // Lines held in S and E
  // ===========================================================================

  function automatic line_addr_t one_shared_line(int unsigned n);
    return pool_line(n);
  endfunction

  function automatic line_addr_t one_alone_line(int unsigned n);
    return pool_line(8 + n);
  endfunction

  function automatic word_addr_t line_word(line_addr_t line, int unsigned word);
    return {line, 3'(word)};
  endfunction

  function automatic void expect_init(int core, word_addr_t addr);
    push_expect_load(core, addr, init_word(addr));
  endfunction

  localparam int unsigned OneLines = 4;

  // Cores that store to the shared lines and read the lines held alone
  function automatic int sharer_writer(int unsigned n);
    return (n < 2) ? 6 + n : 10 + n;
  endfunction

  function automatic int alone_reader(int unsigned n);
    return 8 + n;
  endfunction

  task automatic test_reset_one_sharer();
    localparam int Reset = OneResetCore;
    line_addr_t    held[$];
    word_t         written[word_addr_t];

    stall_pct_core = 0;

    // S copies shared with cores 1 to 3, and E copies of lines no other core has read
    for (int n = 0; n < OneLines; n++) begin
      expect_init(Reset, line_word(one_shared_line(n), 0));
      expect_init(Reset, line_word(one_alone_line(n), 0));
    end
    wait_idle_within(OneResetWait, "reset_one_sharer copies");
    for (int core = 1; core <= 3; core++) begin
      for (int n = 0; n < OneLines; n++) push_load(core, line_word(one_shared_line(n), 0));
    end
    wait_idle_within(OneResetWait, "reset_one_sharer sharers");

    // An Inv and a FwdGetS of every line wait on the held core
    u_home.snp_hold[Reset] = 1;
    for (int n = 0; n < OneLines; n++) begin
      automatic word_addr_t store_word = line_word(one_shared_line(n), 1);
      written[store_word] = unique_data(sharer_writer(n), n);
      push_store(sharer_writer(n), store_word, written[store_word]);
      push_load(alone_reader(n), line_word(one_alone_line(n), 1));
      held.push_back(one_shared_line(n));
      held.push_back(one_alone_line(n));
    end
    wait_home_waits(held, Reset, "reset_one_sharer");

    // Requests queued behind them
    push_load(14, line_word(one_shared_line(0), 1));
    push_load(15, line_word(one_alone_line(0), 2));
    wait_home_queued(one_shared_line(0), 14, "reset_one_sharer");
    wait_home_queued(one_alone_line(0), 15, "reset_one_sharer");

    // Loads and a store wait at the ports of the reset core from cycle 0
    assert_subsystem_reset(Reset, 1);
    push_load(Reset, line_word(one_shared_line(0), 1), 1'b0, 0);
    push_load(Reset, line_word(one_alone_line(1), 1), 1'b0, 1);
    written[private_word(Reset, 1)] = unique_data(Reset, 1);
    push_store(Reset, private_word(Reset, 1), written[private_word(Reset, 1)]);
    wait_cycles(ResetCycles + $urandom_range(8, 0));
    release_subsystem_reset(Reset);
    u_home.snp_hold[Reset] = 0;
    wait_idle_within(OneResetWait, "reset_one_sharer requests waiting on the reset core");

    // Every store is seen by the other cores and by the core that was reset
    foreach (written[addr]) begin
      push_expect_load(1, addr, written[addr]);
      push_expect_load(Reset, addr, written[addr]);
    end
    for (int n = 0; n < OneLines; n++) begin
      expect_init(Reset, line_word(one_alone_line(n), 1));
    end
    wait_idle_within(OneResetWait, "reset_one_sharer loads after the reset");

    // Other cores write every line again, and the reset core reads them
    for (int n = 0; n < OneLines; n++) begin
      automatic word_addr_t shared_word = line_word(one_shared_line(n), 2);
      automatic word_addr_t alone_word  = line_word(one_alone_line(n), 3);
      written[shared_word] = unique_data(2, 16 + n);
      written[alone_word]  = unique_data(alone_reader(n), 16 + n);
      push_store(2, shared_word, written[shared_word]);
      push_store(alone_reader(n), alone_word, written[alone_word]);
    end
    wait_idle_within(OneResetWait, "reset_one_sharer stores after the reset");
    foreach (written[addr]) push_expect_load(Reset, addr, written[addr]);
    wait_idle_within(OneResetWait, "reset_one_sharer reads of the reset core");

    // A second reset at a random point of a burst of the same requests, unheld
    for (int n = 0; n < OneLines; n++) begin
      push_load(Reset, line_word(one_shared_line(n), 4));
      push_load(Reset, line_word(one_alone_line(n), 4));
    end
    wait_idle_within(OneResetWait, "reset_one_sharer second copies");
    for (int n = 0; n < OneLines; n++) begin
      automatic word_addr_t shared_word = line_word(one_shared_line(n), 5);
      automatic word_addr_t alone_word  = line_word(one_alone_line(n), 5);
      written[shared_word] = unique_data(sharer_writer(n), 32 + n);
      written[alone_word]  = unique_data(3, 32 + n);
      push_idle(sharer_writer(n), $urandom_range(40, 0));
      push_store(sharer_writer(n), shared_word, written[shared_word]);
      push_idle(3, $urandom_range(10, 0));
      push_store(3, alone_word, written[alone_word]);
      push_idle(alone_reader(n), $urandom_range(40, 0));
      push_load(alone_reader(n), line_word(one_alone_line(n), 6));
    end
    wait_cycles($urandom_range(40, 0));
    assert_subsystem_reset(Reset);
    wait_cycles(ResetCycles);
    release_subsystem_reset(Reset);
    wait_idle_within(OneResetWait, "reset_one_sharer burst");
    foreach (written[addr]) begin
      if (addr == private_word(Reset, 1)) continue;
      push_expect_load(Reset, addr, written[addr]);
      push_expect_load(4, addr, written[addr]);
    end
    wait_idle_within(OneResetWait, "reset_one_sharer loads after the second reset");

    // No data of these lines may be lost, so none of them loses its order
    for (int n = 0; n < OneLines; n++) begin
      if (order_lost.exists(one_shared_line(n)) || order_lost.exists(one_alone_line(n))) begin
        fail($sformatf("reset_one_sharer: line %0d of the test lost its order", n));
      end
    end
    check_counters(Reset);
    wait_idle_within(OneResetWait, "reset_one_sharer counters");
    report_one_reset("reset_one_sharer");
  endtask

  // ===========================================================================
  // Lines held in M with requests queued behind them
  // ===========================================================================

  function automatic line_addr_t one_owned_line(int unsigned n);
    return pool_line(4 + n);
  endfunction

  task automatic test_reset_one_owner();
    localparam int Reset       = OneResetCore;
    localparam int OtherOwner  = 10;
    localparam int HeldSharer  = 12;
    line_addr_t    owned[$];
    line_addr_t    held[$];
    line_addr_t    other_line  = pool_line(20);
    line_addr_t    shared_line = pool_line(21);
    word_t         written[word_addr_t];
    word_t         final_memory[word_addr_t];
    word_t         counter     = init_word(line_word(one_owned_line(2), 7));
    int unsigned   txn_commits;
    step_t         step;
    txn_body_t     body;

    for (int n = 0; n < OneLines; n++) owned.push_back(one_owned_line(n));

    // M copies in the reset core, one line in M in another core, one line shared
    for (int n = 0; n < OneLines; n++) begin
      for (int word = 0; word < 7; word++) begin
        push_store(Reset, line_word(owned[n], word), unique_data(Reset, 8 * n + word));
      end
    end
    fence_core(Reset, "reset_one_owner");
    written[line_word(other_line, 0)] = unique_data(OtherOwner, 1);
    push_store(OtherOwner, line_word(other_line, 0), written[line_word(other_line, 0)]);
    fence_core(OtherOwner, "reset_one_owner");
    push_load(HeldSharer, line_word(shared_line, 0));
    push_load(13, line_word(shared_line, 0));
    wait_idle_within(OneResetWait, "reset_one_owner copies");

    // A forward of every M line waits on the reset core, with requests queued behind
    u_home.snp_hold[Reset] = 1;
    push_load(2, line_word(owned[0], 1));
    written[line_word(owned[1], 2)] = unique_data(6, 2);
    push_store(6, line_word(owned[1], 2), written[line_word(owned[1], 2)]);
    step = '{StepRead, line_word(owned[2], 7), 0, '0};
    body.push_back(step);
    step = '{StepWrite, line_word(owned[2], 7), 0, word_t'(1)};
    body.push_back(step);
    txn_commits = core_of(7).commits;
    push_txn(7, add_txn(body));
    written[line_word(owned[3], 4)] = unique_data(9, 4);
    push_store(9, line_word(owned[3], 4), written[line_word(owned[3], 4)]);
    wait_home_waits(owned, Reset, "reset_one_owner");
    written[line_word(owned[0], 1)] = unique_data(3, 1);
    push_store(3, line_word(owned[0], 1), written[line_word(owned[0], 1)]);
    push_load(4, line_word(owned[0], 1));
    push_load(14, line_word(owned[1], 2));
    written[line_word(owned[1], 3)] = unique_data(15, 3);
    push_store(15, line_word(owned[1], 3), written[line_word(owned[1], 3)]);
    push_load(8, line_word(owned[2], 7));
    wait_home_queued(owned[0], 3, "reset_one_owner");
    wait_home_queued(owned[0], 4, "reset_one_owner");
    wait_home_queued(owned[1], 14, "reset_one_owner");
    wait_home_queued(owned[1], 15, "reset_one_owner");
    wait_home_queued(owned[2], 8, "reset_one_owner");

    // A request of the reset core queued behind a forward to another core,
    // and one in service waiting for an Inv answer
    u_home.snp_hold[OtherOwner] = 1;
    u_home.snp_hold[HeldSharer] = 1;
    push_load(11, line_word(other_line, 0));
    held.push_back(other_line);
    wait_home_waits(held, OtherOwner, "reset_one_owner");
    push_load(Reset, line_word(other_line, 0));
    wait_home_queued(other_line, Reset, "reset_one_owner");
    push_store(Reset, line_word(shared_line, 1), unique_data(Reset, 99));
    held.delete();
    held.push_back(shared_line);
    wait_home_waits(held, HeldSharer, "reset_one_owner");
    if (!u_home.serves(shared_line, Reset)) fail("reset_one_owner: the GetX of the reset core is not in service");

    // The queued requests must complete while the core is in reset and after it
    assert_subsystem_reset(Reset, 1);
    push_load(Reset, line_word(other_line, 0), 1'b0, 0);
    push_load(Reset, line_word(owned[3], 4), 1'b0, 1);
    push_store(Reset, private_word(Reset, 2), unique_data(Reset, 2));
    wait_cycles(ResetCycles);
    u_home.snp_hold[OtherOwner] = 0;
    u_home.snp_hold[HeldSharer] = 0;
    wait_cycles($urandom_range(8, 0));
    release_subsystem_reset(Reset);
    u_home.snp_hold[Reset] = 0;
    wait_idle_within(OneResetWait, "reset_one_owner queued requests");
    if (core_of(7).commits != txn_commits + 1) fail("reset_one_owner: the transaction of core 7 did not commit");

    // Only stores made after the reset are checked as values. The store of the
    // reset core to the shared line was still in its store buffer, so it is gone.
    written[line_word(owned[2], 7)]   = counter + 1;
    written[line_word(shared_line, 1)] = init_word(line_word(shared_line, 1));
    foreach (written[addr]) begin
      push_expect_load(13, addr, written[addr]);
      push_expect_load(Reset, addr, written[addr]);
    end
    wait_idle_within(OneResetWait, "reset_one_owner loads after the reset");

    // The reset core owns the lines again, and another core reads its new data
    for (int n = 0; n < OneLines; n++) begin
      written[line_word(owned[n], 6)] = unique_data(Reset, 64 + n);
      push_store(Reset, line_word(owned[n], 6), written[line_word(owned[n], 6)]);
    end
    fence_core(Reset, "reset_one_owner");
    for (int n = 0; n < OneLines; n++) begin
      push_expect_load(2, line_word(owned[n], 6), written[line_word(owned[n], 6)], 1'b0, 1);
    end
    wait_idle_within(OneResetWait, "reset_one_owner reads of the new data");

    for (int n = 0; n < OneLines; n++) begin
      if (!order_lost.exists(owned[n])) fail($sformatf("reset_one_owner: M line %h kept its order", owned[n]));
    end
    if (one_reset_lost_loads == 0) fail("reset_one_owner: no load was checked by the lost-order rule");
    void'(check_serializable(final_memory));
    check_counters(Reset);
    wait_idle_within(OneResetWait, "reset_one_owner counters");
    report_one_reset("reset_one_owner");
  endtask

  // ===========================================================================
  // Random traffic with repeated resets of one subsystem
  // ===========================================================================

  // The reset core stores only to words 0 to 6 of eight lines and to its own
  // lines, so the lines it never writes keep their order and the
  // transactions of the other cores on word 7 keep their values. Its
  // transactions are plain BEGIN and COMMIT, since the fallback lock of a
  // retried one could be lost in a reset.
  function automatic void one_reset_traffic(int core, int unsigned ops);
    for (int unsigned n = 0; n < ops; n++) begin
      automatic int unsigned choice = $urandom_range(99, 0);
      automatic word_addr_t  target = ($urandom_range(3, 0) == 0)
                                      ? private_word(core, $urandom_range(63, 0))
                                      : pool_word($urandom_range(7, 0), $urandom_range(6, 0));
      if (choice < 5) begin
        push_cmd(core, CmdBegin);
        push_load(core, pool_word($urandom_range(OneResetPool - 1, 0), $urandom_range(6, 0)), 1'b1);
        push_store(core, target, unique_data(core, 'h8000 + n), '1, 1'b1);
        push_cmd(core, CmdCommit);
      end else if (choice < 55) begin
        push_load(core, pool_word($urandom_range(OneResetPool - 1, 0), $urandom_range(7, 0)));
      end else if (choice < 90) begin
        push_store(core, target, unique_data(core, 'h4000 + n),
                   ($urandom_range(3, 0) == 0) ? byte_mask_t'($urandom_range(255, 1)) : '1);
      end else begin
        push_wait(core);
      end
    end
    push_wait(core);
  endfunction

  task automatic test_reset_one_random();
    localparam int Reset  = OneResetCore;
    word_t         final_memory[word_addr_t];
    int unsigned   resets = $urandom_range(3, 2);

    random_traffic(30, OneResetPool);
    program_queue[Reset].delete();
    one_reset_traffic(Reset, 30);

    for (int unsigned round = 0; round < resets; round++) begin
      automatic int unsigned waited = 0;
      wait_cycles($urandom_range(500, 150));

      // A commit point whose response the reset would drop is not seen by the models
      do begin
        @(negedge clk);
        waited++;
      end while ((cmd_seen[Reset].size() != 0 || cmd_valid[Reset]) && waited < OneResetWait);
      if (waited >= OneResetWait) fail("reset_one_random: the reset core never left its commands");
      assert_subsystem_reset(Reset);
      wait_cycles($urandom_range(24, 4));
      release_subsystem_reset(Reset);
      one_reset_traffic(Reset, 25);
    end
    wait_idle();

    void'(check_serializable(final_memory));
    check_final_memory(final_memory);
    for (int core = 0; core < NumCores; core++) check_counters(core);
    wait_idle();
    $display("RESULT reset_one_random: %0d transactions committed", committed.size());
    report_one_reset("reset_one_random");
  endtask
