// =============================================================================
// tb_directed_reset.svh : reset with every input held through it
// =============================================================================

  // ===========================================================================
  // Port checks from the assertion to the end of the sweep
  // ===========================================================================

  bit held_window;
  bit dat_held;
  int held_samples;
  int held_faults;

  function automatic void check_reset_outputs(string when);
    logic [5:0] readies = {|ld_ready, st_ready, cmd_ready, snp_ready, dat_ready, apb_pready};
    logic [4:0] valids  = {|ld_rsp_valid, cmd_rsp_valid, restart_valid, req_valid, rsp_valid};

    held_samples++;
    if (readies !== '0 || valids !== '0 || apb_prdata !== '0 || apb_pslverr !== 1'b0) begin
      held_faults++;
      if (held_faults <= 8) begin
        fail($sformatf("%s: ready %b (load, store, command, SNP, DAT, APB), valid %b (load response, command response, restart, REQ, RSP), APB read data 0x%0h, error %b",
                       when, readies, valids, apb_prdata, apb_pslverr));
      end
    end
  endfunction

  function automatic logic [9:0] held_inputs();
    return {ld_valid, st_valid, cmd_valid, snp_valid, dat_valid || !dat_held, apb_psel,
            restart_ready, req_ready, rsp_ready};
  endfunction

  // Sampled at both edges, because the assertion acts at once
  always @(posedge clk or negedge clk) begin
    if (held_window && (!rst_n || cycle < int'(FirstCycle))) begin
      check_reset_outputs(rst_n ? "sweep" : "reset");
      if (!rst_n && held_inputs() !== '1) begin
        fail($sformatf("inputs %b (load, store, command, SNP, DAT, APB select, restart ready, REQ ready, RSP ready) not all held high in reset",
                       held_inputs()));
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  task automatic expect_register(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] value;
    apb_read(addr, value);
    if (value !== expected) begin
      fail($sformatf("%s: register 0x%03h reads 0x%0h, expected 0x%0h", what, addr, value, expected));
    end
  endtask

  task automatic expect_counter_set(logic [11:0] addr, string what);
    logic [31:0] value;
    apb_read(addr, value);
    if (value == '0) fail($sformatf("%s: counter 0x%03h is still zero", what, addr));
  endtask

  // Configuration written and counters raised, so that the reset has to clear them
  task automatic registers_away_from_reset(line_addr_t dropped_line);
    apb_write(12'h000, 32'h0);
    apb_write(12'h004, 32'd5);
    apb_write(12'h008, 32'd7);
    apb_write(12'h00C, 32'd9);
    store(word_at(dropped_line, 7), 64'hD0D0, 1'b1);
    command_expect(CmdBegin, CmdOk, 1, "begin");
    command_expect(CmdCommit, CmdOk, 0, "commit");
    command_expect(CmdBegin, CmdOk, 1, "begin");
    command_expect(CmdAbort, CmdAborted, 0, "abort", 8'h3C);
    expect_restart(CauseExplicit, "explicit abort");

    expect_register(12'h000, 32'h0, "before the reset");
    expect_register(12'h004, 32'd5, "before the reset");
    expect_register(12'h008, 32'd7, "before the reset");
    expect_register(12'h00C, 32'd9, "before the reset");
    expect_register(12'h014, 32'h3C08, "before the reset");
    expect_counter_set(12'h100, "before the reset");
    expect_counter_set(12'h120, "before the reset");
    expect_counter_set(12'h144, "before the reset");
  endtask

  task automatic registers_at_reset_values(string what);
    logic [31:0] value;

    expect_register(12'h004, 32'h20, what);
    expect_register(12'h008, 32'h4, what);
    expect_register(12'h00C, 32'h40, what);
    expect_register(12'h010, 32'h0, what);
    expect_register(12'h014, 32'h0, what);
    for (int offset = 'h100; offset <= 'h120; offset += 4) expect_register(12'(offset), '0, what);
    for (int offset = 'h130; offset <= 'h144; offset += 4) expect_register(12'(offset), '0, what);

    // Error responses
    apb_access(1'b0, 12'h124, '0, value, 1'b1);
    apb_access(1'b0, 12'h006, '0, value, 1'b1);
    apb_access(1'b1, 12'h128, 32'hFFFF_FFFF, value, 1'b1);
  endtask

  // ===========================================================================
  // Reset with inputs held
  // ===========================================================================

  // Round 0 resets a transaction at depth 2 and round 1 a restart that the
  // core has not taken, and asserts the reset once more during the sweep that
  // follows. In both the core, the APB master and the home offer a
  // transfer on every input channel from the assertion on, and REQ and RSP
  // are held valid by backpressure up to it. The DAT flit is dropped at the
  // release, as the flits in flight to a core reset alone must be.
  task automatic reset_inputs_held();
    for (int round = 0; round < 2; round++) reset_held_round(round);
  endtask

  task automatic reset_held_round(int round);
    line_addr_t  read_line  = line_at(340 + 8 * round, 1);
    line_addr_t  write_line = line_at(341 + 8 * round, 2);
    line_addr_t  miss_line  = line_at(342 + 8 * round, 3);
    line_addr_t  store_line = line_at(343 + 8 * round, 0);
    line_addr_t  idle_line  = line_at(344 + 8 * round, 1);
    string       what       = (round == 0) ? "transaction at depth 2" : "restart not taken";
    int          stall      = rsp_stall_percent;
    int          held_id [NumLoadPorts];
    int          miss_id;
    int          waited;
    int          accepted_apb = -1;
    int          accepted_snp;
    int          dat_up = -1;
    bit          again  = 1'b0;
    ld_req_t     held_load [NumLoadPorts];
    word_t       data;
    ld_status_e  status;
    cmd_rsp_t    rsp;
    message_t    answer;
    logic [31:0] value;

    note($sformatf("round %0d: %s", round, what));
    registers_away_from_reset(store_line);

    // Read set, write set and the state that the round resets
    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(read_line, 0), 1'b1, word_of(memory_of(read_line), 0), "read-set load");
    store(word_at(write_line, 0), 64'h5BEC_0000 + round, 1'b1);
    drain_wait();
    if (round == 0) begin
      command_expect(CmdBegin, CmdOk, 2, "nested begin");
      expect_register(12'h010, 32'h5, "STATUS at depth 2");
    end else begin
      restart_auto = 1'b0;
      command_expect(CmdAbort, CmdAborted, 0, "abort", 8'h77);
      waited = 0;
      while (!restart_valid && waited++ < ReqTimeout) tick();
      if (!restart_valid) fail("restart not raised before the reset");
    end

    // A miss held on REQ and an answer held on RSP
    req_hold = 1'b1;
    issue_load(0, word_at(miss_line, 0), 1'b0, miss_id);
    rsp_stall_percent = 100;
    void'(send_snp(MsgInv, idle_line, HigherId, '0, 1'b0));
    waited = 0;
    while (!(req_valid && rsp_valid) && waited++ < ReqTimeout) tick();
    if (!req_valid || !rsp_valid) fail("REQ or RSP not held valid before the reset");

    // Assertion, with a transfer offered on every input
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    agent_clear = 1'b1;
    hold_inputs = 1'b1;
    forget_ports();
    req_hold          = 1'b0;
    rsp_stall_percent = stall;
    restart_auto      = 1'b1;

    held_id[0]   = (miss_id + 1) % 16;
    held_id[1]   = 6;
    held_load[0] = '{addr: word_at(read_line, 1), id: load_id_t'(held_id[0]), tx: 1'b0};
    held_load[1] = '{addr: word_at(miss_line, 2), id: load_id_t'(held_id[1]), tx: 1'b0};
    for (int p = 0; p < NumLoadPorts; p++) begin
      ld_q[p].push_back(held_load[p]);
      ld_pushed[p]           = 1;
      ld_busy[p][held_id[p]] = 1'b1;
    end
    ld_valid  <= '1;
    ld_req    <= {held_load[1], held_load[0]};
    st_q.push_back('{addr: word_at(store_line, 2), mask: '1, data: 64'h5EED_0000 + round, tx: 1'b0});
    st_pushed  = 1;
    st_valid  <= 1'b1;
    st_req    <= st_q[0];
    cmd_lock   = 1'b1;
    cmd_q.push_back('{op: CmdCommit, code: '0});
    cmd_valid <= 1'b1;
    cmd_req   <= cmd_q[0];
    void'(send_snp(MsgInv, write_line, HigherId, '0, 1'b1));
    snp_valid <= 1'b1;
    snp_flit  <= snp_q[0];
    dat_valid <= 1'b1;
    dat_flit  <= make_flit(MsgData, miss_line, '0, '0, 1'b0, 1'b0, MesiE, '0);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= 1'b0;
    apb_paddr   <= 12'h000;
    apb_pwdata  <= '0;
    req_ready     <= 1'b1;
    rsp_ready     <= 1'b1;
    restart_ready <= 1'b1;

    #1;
    check_reset_outputs("one time unit after the assertion");
    held_samples = 0;
    held_faults  = 0;
    held_window  = 1'b1;
    dat_held     = 1'b1;

    // Release, with the DAT flit discarded
    repeat (6) @(negedge clk);
    agent_clear = 1'b0;
    rst_n       = 1'b1;
    dat_valid  <= 1'b0;
    dat_held    = 1'b0;

    while (cycle < int'(LatestCycle) + 4) begin
      @(posedge clk);
      if (cycle == 0) apb_penable <= 1'b1;

      // Round 1 asserts the reset again in the middle of the sweep
      if (round == 1 && !again && cycle == 8) begin
        @(negedge clk);
        held_window    = 1'b0;
        rst_n          = 1'b0;
        req_ready     <= 1'b1;
        rsp_ready     <= 1'b1;
        restart_ready <= 1'b1;
        again          = 1'b1;
        #1;
        check_reset_outputs("one time unit after the second assertion");
        held_window = 1'b1;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        continue;
      end
      if (apb_psel && apb_penable && apb_pready && accepted_apb < 0) begin
        accepted_apb = cycle;
        apb_psel    <= 1'b0;
        apb_penable <= 1'b0;
        if (apb_pslverr !== 1'b0 || apb_prdata !== 32'h1) begin
          fail($sformatf("held read of CTRL returns 0x%0h, error %b, expected the reset value 0x1",
                         apb_prdata, apb_pslverr));
        end
      end
      if (dat_ready && dat_up < 0) dat_up = cycle;
    end
    held_window = 1'b0;
    hold_inputs = 1'b0;
    accepted_snp = (snp_accept_q.size() > 0) ? snp_accept_q[0] : -1;

    note($sformatf("%0d samples in reset and sweep, first accepting cycles: load %0d %0d, store %0d, command %0d, SNP %0d, APB %0d, DAT ready %0d",
                   held_samples, ld_accept_cycle[0], ld_accept_cycle[1], st_accept_cycle,
                   cmd_accept_cycle, accepted_snp, accepted_apb, dat_up));
    if (held_samples < 2 * (6 + int'(FirstCycle)) - 2) begin
      fail($sformatf("only %0d samples in reset and sweep", held_samples));
    end
    foreach (ld_accept_cycle[p]) begin
      if (ld_accept_cycle[p] < int'(FirstCycle) || ld_accept_cycle[p] > int'(LatestCycle)) begin
        fail($sformatf("held load of port %0d accepted in cycle %0d", p, ld_accept_cycle[p]));
      end
    end
    if (st_accept_cycle < int'(FirstCycle) || st_accept_cycle > int'(LatestCycle)) fail("held store");
    if (cmd_accept_cycle < int'(FirstCycle) || cmd_accept_cycle > int'(LatestCycle)) fail("held command");
    if (accepted_snp < int'(FirstCycle) || accepted_snp > int'(LatestCycle)) fail("held SNP");
    if (accepted_apb < int'(FirstCycle) || accepted_apb > int'(LatestCycle)) fail("held APB read");
    if (dat_up < int'(FirstCycle) || dat_up > int'(LatestCycle)) fail("DAT ready");

    // Held transfers after the release
    expect_answer(write_line, MsgAck, answer, "transactional Inv of the write-set line");
    home_after_snoop(answer, MsgInv);
    wait_command(rsp);
    if (rsp.status != CmdError || rsp.depth != 0) begin
      fail($sformatf("held COMMIT answered %s depth %0d, expected CmdError depth 0",
                     rsp.status.name(), rsp.depth));
    end
    wait_load(0, held_id[0], data, status);
    if (status != LdOk || data != word_of(memory_of(read_line), 1)) fail("held load of port 0");
    wait_load(1, held_id[1], data, status);
    if (status != LdOk || data != word_of(memory_of(miss_line), 2)) fail("held load of port 1");

    registers_at_reset_values($sformatf("round %0d after the reset", round));

    // Traffic after the reset
    load_expect(word_at(write_line, 0), 1'b0, word_of(memory_of(write_line), 0),
                "write-set line without its store");
    command_expect(CmdBegin, CmdOk, 1, "begin after the reset");
    expect_register(12'h010, 32'h3, "STATUS at depth 1");
    load_expect(word_at(read_line, 2), 1'b1, word_of(memory_of(read_line), 2),
                "transactional load after the reset");
    store(word_at(write_line, 3), 64'hC0DE_0000 + round, 1'b1);
    command_expect(CmdCommit, CmdOk, 0, "commit after the reset");
    load_expect(word_at(write_line, 3), 1'b0, 64'hC0DE_0000 + round, "committed store");
    load_expect(word_at(store_line, 2), 1'b0, 64'h5EED_0000 + round, "store held through the reset");
    expect_register(12'h100, 32'h1, "COMMITS after the reset");
    expect_no_restart("after the reset");
    check_quiet("reset with inputs held");
  endtask
