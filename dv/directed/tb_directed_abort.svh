// =============================================================================
// tb_directed_abort.svh : abort to restart latency of each abort cause
// =============================================================================

  // ===========================================================================
  // Abort point from the ABORTS counter
  // ===========================================================================

  localparam int unsigned AbortLimit = 24;
  localparam int unsigned EventLimit = 6;

  int counted_low;
  int counted_high;
  bit abort_poll_stop;
  bit abort_poll_done;
  int dat_nack_cycle;

  always @(posedge clk) begin
    if (rst_n && dat_valid && dat_ready && dat_flit.hdr.msg == MsgNack) dat_nack_cycle = cycle;
  end

  function automatic logic [11:0] aborts_offset(abort_cause_e cause);
    return 12'h104 + 12'(4 * (int'(cause) - 1));
  endfunction

  // Reads run back to back, one every two cycles. A read in cycle r shows
  // the aborts up to cycle r-2, so the last read without the abort and the
  // first read with it bound the abort point within two cycles.
  task automatic poll_counter(logic [11:0] offset, logic [31:0] count_before);
    int last_without = -1;
    counted_low  = -1;
    counted_high = -1;
    abort_poll_done  = 1'b0;
    while (!abort_poll_stop) begin
      apb_psel    <= 1'b1;
      apb_penable <= 1'b0;
      apb_pwrite  <= 1'b0;
      apb_paddr   <= offset;
      tick();
      apb_penable <= 1'b1;
      do tick(); while (!apb_pready);
      if (apb_prdata != count_before) begin
        counted_high = cycle - 2;
        counted_low  = last_without < 0 ? -1 : last_without - 1;
        break;
      end
      last_without = cycle;
    end
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
    tick();
    abort_poll_done = 1'b1;
  endtask

  int cmd_rsp_last;

  always @(posedge clk) begin
    if (rst_n && cmd_rsp_valid) cmd_rsp_last = cycle;
  end

  // The COMMIT response comes exactly 2 cycles after the commit point, so a
  // commit checks that the counters bound an event as the tests assume.
  task automatic counter_probe_check();
    logic [31:0] count_before;
    int          point;
    apb_read(12'h100, count_before);
    command_expect(CmdBegin, CmdOk, 1, "probe begin");
    abort_poll_stop = 1'b0;
    fork
      poll_counter(12'h100, count_before);
    join_none
    tick(6);
    command_expect(CmdCommit, CmdOk, 0, "probe commit");
    point = cmd_rsp_last - 2;
    begin
      int waited = 0;
      while (!abort_poll_done && waited++ < 20) tick();
    end
    abort_poll_stop = 1'b1;
    while (!abort_poll_done) tick();
    note($sformatf("commit point %0d from the COMMIT response, %0d to %0d from COMMITS", point, counted_low,
                   counted_high));
    if (point < counted_low || point > counted_high) begin
      fail($sformatf("COMMITS places the commit point in cycles %0d to %0d, the response in cycle %0d",
                     counted_low, counted_high, point));
    end
  endtask

  // ===========================================================================
  // Abort with fills outstanding
  // ===========================================================================

  task automatic abort_case(abort_cause_e cause);
    // L1 set 0: lines written and read by the transaction
    line_addr_t  committed   = line_at(600, 0);
    line_addr_t  clean       = line_at(601, 4);
    line_addr_t  read_only   = line_at(602, 8);
    line_addr_t  read_write  = line_at(603, 12);
    // L1 set 1: lines in the L2 only
    line_addr_t  l2_tx       = line_at(604, 5);
    line_addr_t  l2_ntx      = line_at(605, 9);
    // L1 set 3: fabric fills, Nacked miss, lock
    line_addr_t  fab_tx      = line_at(620, 3);
    line_addr_t  fab_ntx     = line_at(621, 7);
    line_addr_t  nacked      = line_at(622, 11);
    line_addr_t  lock        = line_at(623, 15);
    // L1 set 2: capacity
    line_addr_t  wset        [8];
    line_addr_t  ninth       = line_at(640, 2);
    line_addr_t  tracked     [16];
    line_addr_t  seventeenth = line_at(690, 10);

    word_t       committed_word = 64'hC0C0_0000_0000_0001;
    word_t       spec_word      = 64'h5BEC_0000_0000_0000;
    line_data_t  committed_line;
    int          event_cycle;
    line_addr_t  snooped;
    message_t    m;
    message_t    answer;
    int          latency;
    int          ids_fab [2];
    int          ids_l2  [2];
    int          id_extra;
    int          last_dat;
    int          restart_cycle;
    int          start;
    restart_t    payload;
    sw_code_t    code = (cause == CauseExplicit) ? 8'hA7 : 8'h00;
    bit          port_event = !(cause inside {CauseL1Capacity, CauseL2Capacity});
    bit          snoop_cause = cause inside {CauseConflictTx, CauseConflictNtx};
    word_t       data;
    ld_status_e  status;
    logic [31:0] count_before;
    logic [31:0] value;
    string       what = cause.name();
    int          fill_delay;
    bit          fill_timed;

    fill_timed = $value$plusargs("fill_delay=%d", fill_delay);
    if (!fill_timed) fill_delay = 0;
    for (int k = 0; k < 8; k++) wset[k] = line_at(630 + k, 2 + 4 * (k % 4));
    for (int k = 0; k < 16; k++) tracked[k] = line_at(650 + k, 10);
    event_cycle = -1;
    snooped     = '0;

    // -------------------------------------------------------------------------
    // Committed state before the transaction
    // -------------------------------------------------------------------------

    counter_probe_check();
    if (cause == CauseUnderflow) apb_write(12'h004, 32'h0);
    store(word_at(committed, 0), committed_word, 1'b0);
    committed_line = with_word(memory_of(committed), 0, committed_word);
    fetch_line(clean, "clean line");
    fetch_line(l2_tx, "L2 line");
    fetch_line(l2_ntx, "L2 line");
    for (int k = 0; k < 8; k++) fetch_line(line_at(610 + k, 13), "L1 filler");
    gets_state[lock] = MesiS;
    fetch_line(lock, "lock");
    if (cause == CauseL1Capacity) fetch_line(ninth, "ninth line");
    scripted[fab_tx]  = 1'b1;
    scripted[fab_ntx] = 1'b1;
    scripted[nacked]  = 1'b1;
    if (cause == CauseL2Capacity) scripted[seventeenth] = 1'b1;
    drain_wait();

    // -------------------------------------------------------------------------
    // Read and write sets
    // -------------------------------------------------------------------------

    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(read_only, 0), 1'b1, word_of(memory_of(read_only), 0), "read set");
    load_expect(word_at(lock, 0), 1'b1, word_of(memory_of(lock), 0), "lock read");
    load_expect(word_at(read_write, 0), 1'b1, word_of(memory_of(read_write), 0), "read-write line");
    store(word_at(committed, 0), spec_word + 1, 1'b1);
    store(word_at(clean, 1), spec_word + 2, 1'b1);
    store(word_at(read_write, 3), spec_word + 3, 1'b1);
    store(word_at(clean, 2), spec_word + 4, 1'b0);
    load_expect(word_at(committed, 0), 1'b1, spec_word + 1, "own store");

    case (cause)
      CauseL1Capacity: begin
        for (int k = 0; k < 8; k++) store(word_at(wset[k], 0), spec_word + 16 + k, 1'b1);
        drain_wait(400);
      end
      CauseL2Capacity: begin
        for (int k = 0; k < 16; k++) begin
          load_expect(word_at(tracked[k], 0), 1'b1, word_of(memory_of(tracked[k]), 0), "tracked line");
        end
        // Read-set fillers of other L2 sets push the tracked lines out of the L1
        for (int k = 0; k < 16; k++) begin
          line_addr_t filler = line_at(670 + k, k % 3 == 0 ? 2 : (k % 3 == 1 ? 6 : 14));
          load_expect(word_at(filler, 0), 1'b1, word_of(memory_of(filler), 0), "read-set filler");
        end
      end
      CauseUnderflow, CauseNackOrder: begin
        issue_load(0, word_at(nacked, 0), 1'b1, id_extra);
        expect_req(nacked, m);
        if (m.msg != MsgGetS || !m.tx || m.level != '0) fail($sformatf("%s: Nacked miss %s", what, msg_text(m)));
      end
      default: ;
    endcase
    if (cause == CauseNackOrder) begin
      // Case 1 against a higher core ID gives this core L_init
      snoop_and_answer(MsgFwdGetX, read_only, HigherId, '0, 1'b1, answer, latency);
      if (answer.msg != MsgNack || answer.level != lvl(32)) fail($sformatf("%s: case 1 answer %s", what, msg_text(answer)));
    end
    if (cause == CauseNesting) begin
      for (int d = 2; d <= 15; d++) command_expect(CmdBegin, CmdOk, d, "inner begin");
    end
    drain_wait(60);
    if (restart_q.size() != 0 || restart_valid) fail($sformatf("%s: abort before the trigger", what));

    // -------------------------------------------------------------------------
    // Fabric fills outstanding
    // -------------------------------------------------------------------------

    issue_load(0, word_at(fab_tx, 1), 1'b1, ids_fab[0]);
    issue_load(1, word_at(fab_ntx, 1), 1'b0, ids_fab[1]);
    expect_req(fab_tx, m);
    if (m.msg != MsgGetS || !m.tx) fail($sformatf("%s: transactional fill request %s", what, msg_text(m)));
    expect_req(fab_ntx, m);
    if (m.msg != MsgGetS || m.tx) fail($sformatf("%s: plain fill request %s", what, msg_text(m)));

    apb_read(aborts_offset(cause), count_before);
    abort_poll_stop = 1'b0;
    fork
      poll_counter(aborts_offset(cause), count_before);
    join_none
    tick(6);

    // -------------------------------------------------------------------------
    // Trigger, with L2 hits issued in the same cycle
    // -------------------------------------------------------------------------

    dat_nack_cycle = -1;
    fork
      begin
        int number;
        case (cause)
          CauseConflictTx: begin
            snooped = read_write;
            number = send_snp(MsgFwdGetX, read_write, LowerId, '0, 1'b1);
            wait_snp_accepted(number, event_cycle);
          end
          CauseConflictNtx: begin
            snooped = lock;
            number = send_snp(MsgInv, lock, HigherId, '0, 1'b0);
            wait_snp_accepted(number, event_cycle);
          end
          CauseUnderflow: begin
            send_nack(nacked, NackerId, lvl(40));
            while (dat_nack_cycle < 0) tick();
            event_cycle = dat_nack_cycle;
          end
          CauseNackOrder: begin
            send_nack(nacked, NackerId, lvl(20));
            while (dat_nack_cycle < 0) tick();
            event_cycle = dat_nack_cycle;
          end
          CauseExplicit: begin
            command_expect(CmdAbort, CmdAborted, 0, "explicit abort", code);
            event_cycle = cmd_accept_cycle;
          end
          CauseNesting: begin
            command_expect(CmdBegin, CmdAborted, 0, "sixteenth begin");
            event_cycle = cmd_accept_cycle;
          end
          CauseL1Capacity: begin
            issue_load(1, word_at(ninth, 0), 1'b0, id_extra);
          end
          CauseL2Capacity: begin
            issue_load(1, word_at(seventeenth, 0), 1'b0, id_extra);
            expect_req(seventeenth, m);
            send_data(seventeenth, MesiE, memory_of(seventeenth));
          end
          default: fail($sformatf("no trigger for %s", what));
        endcase
      end
      begin
        if (cause == CauseL1Capacity) tick(4);
        fork
          issue_load(0, word_at(l2_tx, 2), 1'b1, ids_l2[0]);
          issue_load(1, word_at(l2_ntx, 2), 1'b0, ids_l2[1]);
        join
      end
      begin
        if (port_event || fill_timed) begin
          if (cause inside {CauseUnderflow, CauseNackOrder}) while (dat_nack_cycle < 0) tick();
          tick(fill_delay);
          send_data(fab_ntx, MesiE, memory_of(fab_ntx));
          send_data(fab_tx, MesiE, memory_of(fab_tx));
        end
      end
    join

    // Capacity aborts have no port event, so the fills are sent once the
    // counter has shown the abort, which keeps them outstanding at its point.
    // With fill_delay they follow the trigger instead.
    if (!port_event && !fill_timed) begin
      int waited = 0;
      while (counted_high < 0 && waited++ < ReqTimeout) tick();
      if (counted_high < 0) hang($sformatf("%s: ABORTS_%0d never counted the abort", what, int'(cause)));
      send_data(fab_ntx, MesiE, memory_of(fab_ntx));
      send_data(fab_tx, MesiE, memory_of(fab_tx));
    end
    wait_dat_idle();
    last_dat = dat_last_cycle;

    // -------------------------------------------------------------------------
    // Restart
    // -------------------------------------------------------------------------

    begin
      int waited = 0;
      while (restart_q.size() == 0) begin
        tick();
        if (++waited > ReqTimeout) hang($sformatf("%s: no restart", what));
      end
    end
    payload       = restart_q.pop_front();
    restart_cycle = restart_cycle_q.pop_front();
    begin
      int waited = 0;
      while (counted_high < 0 && waited++ < 100) tick();
    end
    abort_poll_stop = 1'b1;
    while (!abort_poll_done) tick();

    if (payload.cause != cause || payload.code != code) begin
      fail($sformatf("%s: restart cause %s code 0x%0h, expected code 0x%0h", what, payload.cause.name(),
                     payload.code, code));
    end
    if (counted_high < 0) begin
      fail($sformatf("%s: ABORTS_%0d never counted the abort", what, int'(cause)));
    end else begin
      start = counted_high > last_dat ? counted_high : last_dat;
      $display("%s: abort point in cycles %0d to %0d, event %0d, last DAT %0d, restart valid %0d: %0d cycles after the later of the abort point and the last DAT flit (limit %0d)",
               what, counted_low, counted_high, event_cycle, last_dat, restart_cycle,
               restart_cycle - start, AbortLimit);
      if (restart_cycle - start > int'(AbortLimit)) begin
        fail($sformatf("%s: restart %0d cycles after the later of the abort point and the last DAT flit",
                       what, restart_cycle - start));
      end
    end
    if (restart_cycle <= last_dat) fail($sformatf("%s: restart raised with a fill outstanding", what));
    if (port_event) begin
      int bound = event_cycle + int'(AbortLimit + EventLimit);
      if (last_dat + int'(AbortLimit) > bound) bound = last_dat + int'(AbortLimit);
      if (restart_cycle > bound) fail($sformatf("%s: restart in cycle %0d, after cycle %0d", what, restart_cycle, bound));
      if (counted_low > event_cycle + int'(EventLimit)) begin
        fail($sformatf("%s: abort point after cycle %0d, more than %0d cycles after its event", what,
                       counted_low, EventLimit));
      end
    end

    // -------------------------------------------------------------------------
    // Loads of the outstanding fills
    // -------------------------------------------------------------------------

    wait_load(0, ids_fab[0], data, status);
    if (status != LdAborted) fail($sformatf("%s: transactional load of a fill after the abort answered LdOk", what));
    wait_load(1, ids_fab[1], data, status);
    if (status != LdOk || data != word_of(memory_of(fab_ntx), 1)) fail($sformatf("%s: plain load of a fill: %s 0x%0h", what, status.name(), data));
    wait_load(0, ids_l2[0], data, status);
    if (status == LdOk && data != word_of(memory_of(l2_tx), 2)) fail($sformatf("%s: L2 hit load data 0x%0h", what, data));
    if (status == LdOk && counted_high >= 0 && ld_cycle[0][ids_l2[0]] > counted_high) begin
      fail($sformatf("%s: transactional L2 hit answered LdOk in cycle %0d, after the abort point", what, ld_cycle[0][ids_l2[0]]));
    end
    if (status == LdAborted && ld_cycle[0][ids_l2[0]] < counted_low) begin
      fail($sformatf("%s: transactional L2 hit answered LdAborted before the abort point", what));
    end
    note($sformatf("%s: transactional L2 hit answered %s in cycle %0d", what, status.name(), ld_cycle[0][ids_l2[0]]));
    wait_load(1, ids_l2[1], data, status);
    if (status != LdOk || data != word_of(memory_of(l2_ntx), 2)) fail($sformatf("%s: plain L2 hit load: %s 0x%0h", what, status.name(), data));
    case (cause)
      CauseUnderflow, CauseNackOrder: begin
        wait_load(0, id_extra, data, status);
        if (status != LdAborted) fail($sformatf("%s: Nacked load answered LdOk", what));
      end
      CauseL1Capacity: begin
        wait_load(1, id_extra, data, status);
        if (status != LdOk || data != word_of(memory_of(ninth), 0)) fail($sformatf("%s: capacity fill load %s 0x%0h", what, status.name(), data));
      end
      CauseL2Capacity: begin
        wait_load(1, id_extra, data, status);
        if (status != LdOk || data != word_of(memory_of(seventeenth), 0)) fail($sformatf("%s: capacity fill load %s 0x%0h", what, status.name(), data));
        wait_compack(seventeenth);
      end
      default: ;
    endcase
    wait_compack(fab_tx);
    wait_compack(fab_ntx);

    // -------------------------------------------------------------------------
    // Answer of the aborting snoop
    // -------------------------------------------------------------------------

    if (snoop_cause) begin
      expect_rsp(snooped, answer);
      home_after_snoop(answer, cause == CauseConflictTx ? MsgFwdGetX : MsgInv);
      if (cause == CauseConflictTx) begin
        if (answer.msg != MsgAckData || answer.data != memory_of(read_write) || answer.state != MesiE) begin
          fail($sformatf("%s: aborting forward answered %s word 3 0x%0h", what, msg_text(answer), word_of(answer.data, 3)));
        end
      end else if (answer.msg != MsgAck) begin
        fail($sformatf("%s: aborting Inv answered %s", what, msg_text(answer)));
      end
    end

    // -------------------------------------------------------------------------
    // Committed values only
    // -------------------------------------------------------------------------

    tick(20);
    apb_read(12'h014, value);
    if (value[3:0] != cause || value[15:8] != code) fail($sformatf("%s: LAST_ABORT 0x%0h", what, value));
    apb_read(aborts_offset(cause), value);
    if (value != count_before + 1) fail($sformatf("%s: ABORTS_%0d reads %0d", what, int'(cause), value));
    apb_read(12'h010, value);
    if (value != 0) fail($sformatf("%s: STATUS 0x%0h after the restart", what, value));

    load_expect(word_at(committed, 0), 1'b0, committed_word, "committed word after the abort");
    load_expect(word_at(clean, 1), 1'b0, word_of(memory_of(clean), 1), "clean line after the abort");
    load_expect(word_at(clean, 2), 1'b0, word_of(memory_of(clean), 2), "plain store into a W line");
    if (cause != CauseConflictTx) begin
      load_expect(word_at(read_write, 3), 1'b0, word_of(memory_of(read_write), 3), "read-write line after the abort");
    end
    if (cause == CauseL1Capacity) begin
      for (int k = 0; k < 8; k++) begin
        load_expect(word_at(wset[k], 0), 1'b0, word_of(memory_of(wset[k]), 0), "capacity W line");
      end
    end

    snoop_and_answer(MsgFwdGetX, committed, HigherId, '0, 1'b0, answer, latency);
    if (answer.msg != MsgAckData || answer.data != committed_line || answer.state != MesiM) begin
      fail($sformatf("%s: committed line answered %s word 0 0x%0h", what, msg_text(answer), word_of(answer.data, 0)));
    end
    snoop_and_answer(MsgFwdGetS, clean, HigherId, '0, 1'b1, answer, latency);
    if (answer.msg != MsgAckData || answer.data != memory_of(clean) || answer.state != MesiE) begin
      fail($sformatf("%s: clean line answered %s words 1 and 2 0x%0h 0x%0h", what, msg_text(answer),
                     word_of(answer.data, 1), word_of(answer.data, 2)));
    end
    if (cause != CauseConflictTx) begin
      snoop_and_answer(MsgFwdGetX, read_write, HigherId, lvl(50), 1'b1, answer, latency);
      if (answer.msg != MsgAckData || answer.data != memory_of(read_write) || answer.state != MesiE) begin
        fail($sformatf("%s: read-write line answered %s word 3 0x%0h", what, msg_text(answer), word_of(answer.data, 3)));
      end
    end
    if (cause == CauseL1Capacity) begin
      for (int k = 0; k < 8; k++) begin
        snoop_and_answer(MsgFwdGetX, wset[k], HigherId, '0, 1'b0, answer, latency);
        if (answer.msg != MsgAckData || answer.data != memory_of(wset[k])) begin
          fail($sformatf("%s: capacity W line %0d answered %s word 0 0x%0h", what, k, msg_text(answer), word_of(answer.data, 0)));
        end
      end
    end

    // Nacked miss is not retried, and a new transaction runs
    if (cause inside {CauseUnderflow, CauseNackOrder}) begin
      tick(300);
      if (request_sent(nacked, MsgGetS, event_cycle)) fail($sformatf("%s: transactional miss retried after the abort", what));
    end
    command_expect(CmdBegin, CmdOk, 1, "begin after the restart");
    load_expect(word_at(read_only, 1), 1'b1, word_of(memory_of(read_only), 1), "read after the restart");
    command_expect(CmdCommit, CmdOk, 0, "commit after the restart");
    check_quiet(what);
  endtask

  // ===========================================================================
  // Restart behind a queue of fills
  // ===========================================================================

  // Misses of eight lines are answered back to back after an ABORT, the last one a
  // transactional fill. The L1 installs a line every five cycles and the Data
  // messages arrive every two, so the last fill of the transaction reaches the L1
  // well after its DAT flit. With dirty_victims every fill first evicts an M line.
  task automatic abort_many_fills(bit dirty_victims = 1'b0);
    localparam int unsigned Lines = 8;
    line_addr_t lines  [Lines];
    logic       tx     [Lines];
    int         ids    [Lines];
    message_t   m;
    int         event_cycle;
    int         last_dat;
    int         restart_cycle;
    int         bound;
    restart_t   payload;
    word_t      data;
    ld_status_e status;

    for (int k = 0; k < Lines; k++) begin
      lines[k] = line_at(720 + k, k);
      tx[k]    = (k % 3 != 0);
      scripted[lines[k]] = 1'b1;
    end
    if (dirty_victims) begin
      for (int k = 0; k < 32; k++) store(word_at(line_at(740 + k, k % 16), 0), 64'hD1D1_0000 + k, 1'b0);
      drain_wait(400);
    end

    command_expect(CmdBegin, CmdOk, 1, "begin");
    for (int k = 0; k < Lines; k++) issue_load(k % 2, word_at(lines[k], 1), tx[k], ids[k]);
    for (int k = 0; k < Lines; k++) begin
      expect_req(lines[k], m);
      if (m.msg != MsgGetS || m.tx != tx[k]) fail($sformatf("many fills: request %0d %s", k, msg_text(m)));
    end
    drain_wait(10);
    if (restart_q.size() != 0 || restart_valid) fail("many fills: restart before the abort");

    command_expect(CmdAbort, CmdAborted, 0, "abort with fills outstanding", 8'h3C);
    event_cycle = cmd_accept_cycle;
    for (int k = 0; k < Lines; k++) send_data(lines[k], MesiE, memory_of(lines[k]));
    wait_dat_idle();
    last_dat = dat_last_cycle;

    begin
      int waited = 0;
      while (restart_q.size() == 0) begin
        tick();
        if (++waited > ReqTimeout) hang("many fills: no restart");
      end
    end
    payload       = restart_q.pop_front();
    restart_cycle = restart_cycle_q.pop_front();
    if (payload.cause != CauseExplicit || payload.code != 8'h3C) begin
      fail($sformatf("many fills: restart cause %s code 0x%0h", payload.cause.name(), payload.code));
    end
    bound = event_cycle + int'(AbortLimit + EventLimit);
    if (last_dat + int'(AbortLimit) > bound) bound = last_dat + int'(AbortLimit);
    $display("many fills: ABORT accepted %0d, last DAT %0d, restart valid %0d: %0d cycles after the last DAT flit (limit %0d)",
             event_cycle, last_dat, restart_cycle, restart_cycle - last_dat, AbortLimit);
    if (restart_cycle <= last_dat) fail("many fills: restart raised with a fill outstanding");
    if (restart_cycle > bound) fail($sformatf("many fills: restart in cycle %0d, after cycle %0d", restart_cycle, bound));

    for (int k = 0; k < Lines; k++) begin
      wait_load(k % 2, ids[k], data, status);
      if (tx[k] && status != LdAborted) fail($sformatf("many fills: transactional load %0d answered LdOk", k));
      if (!tx[k] && (status != LdOk || data != word_of(memory_of(lines[k]), 1))) begin
        fail($sformatf("many fills: plain load %0d %s 0x%0h", k, status.name(), data));
      end
    end
    for (int k = 0; k < Lines; k++) wait_compack(lines[k]);

    command_expect(CmdBegin, CmdOk, 1, "begin after the restart");
    for (int k = 0; k < Lines; k++) begin
      load_expect(word_at(lines[k], 2), 1'b1, word_of(memory_of(lines[k]), 2), "read after the restart");
    end
    command_expect(CmdCommit, CmdOk, 0, "commit after the restart");
    check_quiet("many fills");
  endtask

  // ===========================================================================
  // Restart behind a full fill queue
  // ===========================================================================

  // Every L1 set is first filled with M lines, so each L1 fill evicts a dirty
  // victim. Plain loads of L2 lines then fill the L2 fill queue, and loads of
  // the transaction that hit in the L2 wait behind them for a queue entry when
  // the ABORT is taken. No DAT flit answers the transaction, so the restart is
  // bound by the ABORT acceptance alone. With misses the loads of the
  // transaction are to lines the L2 does not hold, and none of them may reach
  // REQ after the abort.
  task automatic abort_hits_behind_fills(bit misses = 1'b0);
    localparam int unsigned Queued = 6;
    localparam int unsigned Hits   = 5;
    localparam int unsigned Lines  = Queued + Hits;
    line_addr_t lines  [Lines];
    logic       tx     [Lines];
    int         ids    [Lines];
    int         event_cycle;
    int         restart_cycle;
    int         bound;
    int         waiting_tx;
    restart_t   payload;
    word_t      data;
    ld_status_e status;
    string      what = misses ? "misses behind fills" : "hits behind fills";

    for (int k = 0; k < Lines; k++) begin
      lines[k] = line_at(800 + k, k);
      tx[k]    = (k >= Queued);
      if (misses && tx[k]) lines[k] = line_at(900 + k, k);
      else fetch_line(lines[k], "L2 line");
    end
    for (int k = 0; k < 64; k++) store(word_at(line_at(840 + k, k % 16), 0), 64'hD2D2_0000 + k, 1'b0);
    drain_wait(400);
    // From here on every load must hit in the L2
    for (int k = 0; k < Lines; k++) scripted[lines[k]] = 1'b1;

    command_expect(CmdBegin, CmdOk, 1, "begin");
    for (int k = 0; k < Lines; k++) issue_load(k % 2, word_at(lines[k], 1), tx[k], ids[k]);
    tick(6);

    waiting_tx = 0;
`ifdef BFT_TB_NETLIST
    fail($sformatf("%s: reads registers that a netlist does not keep", what));
`else
    for (int e = 0; e < 4; e++) begin
      if (u_dut.u_l2_pipe.u_req_buf.valid_q[e] && u_dut.u_l2_pipe.u_req_buf.req_q[e].tx) waiting_tx++;
    end
    if (u_dut.u_l1_mshr.u_req.req_valid_q && u_dut.u_l1_mshr.u_req.req_out_q.tx) waiting_tx++;
    note($sformatf("%s: fill queue credit %0b, %0d transactional requests waiting", what,
                   u_dut.u_l2_pipe.fq_credit, waiting_tx));
    if (u_dut.u_l2_pipe.fq_credit || waiting_tx == 0 || script_req_q.size() != 0) begin
      fail($sformatf("%s: fill queue not full with requests of the transaction behind it", what));
    end
`endif

    command_expect(CmdAbort, CmdAborted, 0, "abort behind the fill queue", 8'h5A);
    event_cycle = cmd_accept_cycle;
    begin
      int waited = 0;
      while (restart_q.size() == 0) begin
        tick();
        if (++waited > ReqTimeout) hang($sformatf("%s: no restart", what));
      end
    end
    payload       = restart_q.pop_front();
    restart_cycle = restart_cycle_q.pop_front();
    if (payload.cause != CauseExplicit || payload.code != 8'h5A) begin
      fail($sformatf("%s: restart cause %s code 0x%0h", what, payload.cause.name(), payload.code));
    end
    bound = event_cycle + int'(AbortLimit + EventLimit);
    note($sformatf("%s: ABORT accepted %0d, restart valid %0d, %0d cycles (limit %0d)", what,
                   event_cycle, restart_cycle, restart_cycle - event_cycle, AbortLimit + EventLimit));
    if (restart_cycle > bound) fail($sformatf("%s: restart in cycle %0d, after cycle %0d", what, restart_cycle, bound));

    for (int k = 0; k < Lines; k++) begin
      wait_load(k % 2, ids[k], data, status);
      if (tx[k] && status != LdAborted) fail($sformatf("%s: transactional load %0d answered LdOk", what, k));
      if (!tx[k] && (status != LdOk || data != word_of(memory_of(lines[k]), 1))) begin
        fail($sformatf("%s: plain load %0d %s 0x%0h", what, k, status.name(), data));
      end
    end

    if (script_req_q.size() != 0) fail($sformatf("%s: %s after the abort", what, msg_text(script_req_q[0])));
    for (int k = 0; k < Lines; k++) scripted[lines[k]] = 1'b0;

    command_expect(CmdBegin, CmdOk, 1, "begin after the restart");
    for (int k = 0; k < Lines; k++) begin
      load_expect(word_at(lines[k], 2), 1'b1, word_of(memory_of(lines[k]), 2), "read after the restart");
    end
    command_expect(CmdCommit, CmdOk, 0, "commit after the restart");
    check_quiet(what);
  endtask
