// =============================================================================
// tb_directed_progress.svh : waits that a steady core stream can prolong
// =============================================================================

  // ===========================================================================
  // Store stream to a held line
  // ===========================================================================

  bit    store_stream_on;
  int    store_stream_sent;
  word_t store_stream_last [WordsPerLine];

  // Keeps the store port valid in every cycle with plain stores to the words
  // of one line. The queue is topped up by one store per cycle, which the
  // driver takes at the same rate, so no cycle goes without a store.
  task automatic stream_stores(line_addr_t line);
    int    word = 0;
    word_t value;
    while (store_stream_on) begin
      if (st_q.size() < 4) begin
        value = {16'h5A5A, 16'(word), 32'(store_stream_sent)};
        st_q.push_back('{addr: word_at(line, word), mask: '1, data: value, tx: 1'b0});
        st_pushed++;
        store_stream_last[word] = value;
        store_stream_sent++;
        word = (word + 1) % WordsPerLine;
      end
      tick();
    end
  endtask

  task automatic wait_store_port_idle();
    int waited = 0;
    while (st_q.size() > 0 || st_valid) begin
      tick();
      if (++waited > int'(ReqTimeout)) hang("store queue never emptied");
    end
  endtask

  // ===========================================================================
  // Stall of a granted miss behind a fill held by drains
  // ===========================================================================

  // A transactional load of line nacked is Nacked, so the transaction is
  // stalled. While a stream of plain stores hits line held, a plain load of
  // line first misses and its Data arrives, then the retried GetS of nacked
  // is answered with Data. The stall must end within StallEndLimit cycles of
  // the last DAT flit of that Data. The check reads STATUS over APB.
  localparam int unsigned StallEndLimit  = 32;
  localparam int unsigned StallReadAfter = StallEndLimit + 8;
  localparam int unsigned StreamHold     = 600;

  task automatic progress_fill_behind_drains();
    line_addr_t  held   = line_at(40, 1);
    line_addr_t  first  = line_at(41, 2);
    line_addr_t  nacked = line_at(42, 3);
    message_t    m;
    logic [31:0] status_reg;
    word_t       data;
    ld_status_e  status;
    int          first_id;
    int          nacked_id;
    int          granted;
    int          stall_end;
    int          waited;
    int          stall_cycles;

    // Line written once so that the L1 holds it in M
    store(word_at(held, 0), 64'h4848_0000_0000_0001, 1'b0);
    drain_wait();
    load_expect(word_at(held, 0), 1'b0, 64'h4848_0000_0000_0001, "held line in M");

    scripted[first]  = 1'b1;
    scripted[nacked] = 1'b1;
    command_expect(CmdBegin, CmdOk, 1, "begin");

    // Nacked transactional load, the transaction stalls
    issue_load(1, word_at(nacked, 1), 1'b1, nacked_id);
    expect_req(nacked, m);
    if (m.msg != MsgGetS) fail($sformatf("first request of the Nacked line is %s", m.msg.name()));
    send_nack(nacked, NackerId, lvl(40));
    wait_dat_idle();

    store_stream_on   = 1'b1;
    store_stream_sent = 0;
    fork
      stream_stores(held);
    join_none
    tick(20);

    // Plain load miss whose fill meets the store stream
    issue_load(0, word_at(first, 0), 1'b0, first_id);
    expect_req(first, m);
    send_data(first, MesiE, memory_of(first));
    wait_dat_idle();

    // Retry of the Nacked miss, granted with Data
    expect_req(nacked, m);
    if (m.msg != MsgGetS) fail($sformatf("retry of the Nacked line is %s", m.msg.name()));
    send_data(nacked, MesiE, memory_of(nacked));
    wait_dat_idle();
    granted = dat_last_cycle;

    while (cycle < granted + int'(StallReadAfter)) tick();
    apb_read(12'h010, status_reg);
    note($sformatf("STATUS 0x%0h read %0d cycles after the last DAT flit of the granted miss, %0d stores sent",
                   status_reg, cycle - granted, store_stream_sent));
    if (status_reg[12]) begin
      fail($sformatf("transaction still stalled %0d cycles after the last DAT flit of its granted miss, limit %0d",
                     cycle - granted, StallEndLimit));
    end

    // Keep the stream a while to see whether the wait ends on its own
    stall_end = -1;
    waited    = 0;
    while (waited < int'(StreamHold) && stall_end < 0) begin
      apb_read(12'h010, status_reg);
      if (!status_reg[12]) stall_end = cycle;
      waited = cycle - granted;
    end
    note($sformatf("plain load %s, transactional load %s, stall %s, %0d cycles after the grant with %0d stores sent",
                   ld_done[0][first_id] ? "answered" : "not answered",
                   ld_done[1][nacked_id] ? "answered" : "not answered",
                   (stall_end < 0) ? "not ended" : "ended", cycle - granted, store_stream_sent));

    // Stream ends, and every wait must clear
    store_stream_on = 1'b0;
    wait_store_port_idle();
    wait_load(0, first_id, data, status);
    if (status != LdOk || data != word_of(memory_of(first), 0)) begin
      fail($sformatf("plain load after the stream: %s 0x%0h", status.name(), data));
    end
    wait_load(1, nacked_id, data, status);
    if (status != LdOk || data != word_of(memory_of(nacked), 1)) begin
      fail($sformatf("transactional load after the stream: %s 0x%0h", status.name(), data));
    end
    note($sformatf("plain load answered in cycle %0d, transactional load in cycle %0d, %0d cycles after the grant",
                   ld_cycle[0][first_id], ld_cycle[1][nacked_id], ld_cycle[1][nacked_id] - granted));
    wait_compack(first);
    wait_compack(nacked);
    command_expect(CmdCommit, CmdOk, 0, "commit after the stream");
    drain_wait();
    apb_read(12'h13C, status_reg);
    stall_cycles = status_reg;
    note($sformatf("STALL_CYCLES %0d", stall_cycles));
    for (int word = 0; word < WordsPerLine; word++) begin
      if (store_stream_sent > word) begin
        load_expect(word_at(held, word), 1'b0, store_stream_last[word], "stream word after the stream");
      end
    end
    check_quiet("fill behind drains");
  endtask

  // ===========================================================================
  // Load miss of port 1 behind a stream of port 0 misses
  // ===========================================================================

  // Port 0 keeps all 16 L1 miss entries taken by plain load misses, and the
  // home answers the oldest one every StreamGap cycles. Two plain loads of
  // port 1 then miss on fresh lines of another bank. Each must reach REQ
  // before HandoffLimit further misses of port 0 have, which is one turnover
  // of the miss entries.
  localparam int unsigned HandoffLimit = 16;

  // Every load ID of the port is kept in use, so the port's queue holds a
  // miss whenever one of its entries has been answered
  task automatic stream_port_misses(int port, int first_tag);
    int tag = first_tag;
    int busy;
    int id;
    while (stream_on) begin
      busy = 0;
      for (int i = 0; i < (1 << LoadIdWidth); i++) busy += ld_busy[port][i];
      if (busy < (1 << LoadIdWidth)) begin
        line_addr_t line = line_at(tag, tag % 15);
        scripted[line] = 1'b1;
        issue_load(port, word_at(line, 0), 1'b0, id);
        tag += 2;
      end else begin
        tick();
      end
    end
  endtask

  function automatic int gets_between(line_addr_t skip_a, line_addr_t skip_b, int since,
                                      int last_cycle);
    int count = 0;
    foreach (req_log[i]) begin
      if (req_log[i].msg == MsgGetS && req_log[i].cycle >= since && req_log[i].cycle < last_cycle
          && req_log[i].addr != skip_a && req_log[i].addr != skip_b) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int gets_cycle(line_addr_t line, int since);
    foreach (req_log[i]) begin
      if (req_log[i].addr == line && req_log[i].cycle >= since && req_log[i].msg == MsgGetS) begin
        return req_log[i].cycle;
      end
    end
    return -1;
  endfunction

  task automatic progress_port1_behind_port0();
    line_addr_t lines [2];
    int         ids [2];
    int         sent [2];
    int         accepted;
    int         ahead;
    int         waited;
    word_t      data;
    ld_status_e status;

    lines[0] = line_at(3001, 5);
    lines[1] = line_at(3003, 9);

    stream_on          = 1'b1;
    stream_answered    = 0;
    stream_last_answer = 0;
    fork
      stream_port_misses(0, 2000);
    join_none
    tick(100);
    if (req_outstanding < 16) fail($sformatf("%0d load misses outstanding, expected 16", req_outstanding));
    fork
      stream_home();
    join_none

    accepted = cycle;
    foreach (lines[k]) begin
      scripted[lines[k]] = 1'b1;
      issue_load(1, word_at(lines[k], 1), 1'b0, ids[k]);
    end

    waited = 0;
    sent   = '{-1, -1};
    while ((sent[0] < 0 || sent[1] < 0) && waited < int'(StreamCycles)) begin
      tick();
      waited++;
      foreach (lines[k]) begin
        if (sent[k] < 0) sent[k] = gets_cycle(lines[k], accepted);
      end
    end

    foreach (lines[k]) begin
      if (sent[k] < 0) begin
        ahead = gets_between(lines[0], lines[1], accepted, cycle);
        fail($sformatf("port 1 miss of line 0x%0h not sent in %0d cycles, %0d port 0 misses sent meanwhile, limit %0d",
                       lines[k], waited, ahead, HandoffLimit));
      end else begin
        ahead = gets_between(lines[0], lines[1], accepted, sent[k]);
        note($sformatf("port 1 miss of line 0x%0h sent %0d cycles after its load, behind %0d port 0 misses",
                       lines[k], sent[k] - accepted, ahead));
        if (ahead > int'(HandoffLimit)) begin
          fail($sformatf("port 1 miss of line 0x%0h sent behind %0d port 0 misses, limit %0d",
                         lines[k], ahead, HandoffLimit));
        end
      end
    end

    // Stream ends, and the port 1 loads are answered
    stream_on = 1'b0;
    foreach (lines[k]) begin
      wait_load(1, ids[k], data, status);
      if (status != LdOk || data != word_of(memory_of(lines[k]), 1)) begin
        fail($sformatf("port 1 load of line 0x%0h: %s 0x%0h", lines[k], status.name(), data));
      end
      note($sformatf("port 1 load of line 0x%0h answered %0d cycles after its load, %0d after the last of %0d port 0 answers",
                     lines[k], ld_cycle[1][ids[k]] - accepted,
                     ld_cycle[1][ids[k]] - stream_last_answer, stream_answered));
    end
    waited = 0;
    while (loads_busy()) begin
      tick();
      if (++waited > 4 * int'(ReqTimeout)) hang("stream loads never answered");
    end
    check_quiet("port 1 behind port 0");
  endtask
