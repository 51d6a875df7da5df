// =============================================================================
// tb_directed_stallstream.svh : stall extent under snoop streams and backpressure
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  // A stall begins from 1 to StreamStallStartLate cycles after its Nack is
  // accepted on DAT, and ends from 0 to StallEndLimit cycles after the last
  // DAT flit of the granted retry. STATUS and the counters are read over APB,
  // and a read in cycle r is taken to show the state of cycle r-2 at the
  // earliest.
  localparam int unsigned StreamStallStartLate   = 8;
  localparam int unsigned StreamStallReadLag     = 2;
  localparam int unsigned StreamStallTail        = StallEndLimit + StreamStallReadLag + 6;
  localparam int unsigned StreamStallSetTag      = 30000;
  localparam int unsigned StreamStallNackedTag   = 29000;
  localparam int unsigned StreamStallInvHold     = 20;
  localparam int unsigned StreamStallRounds      = 8;
  localparam int unsigned StreamStallHoldStep    = 5;
  localparam int unsigned StreamStallSharedLines = 120;

  localparam logic [11:0] StreamRegCtrl        = 12'h000;
  localparam logic [11:0] StreamRegBackoffMin  = 12'h008;
  localparam logic [11:0] StreamRegBackoffMax  = 12'h00C;
  localparam logic [11:0] StreamRegStatus      = 12'h010;
  localparam logic [11:0] StreamRegNacksRecv   = 12'h134;
  localparam logic [11:0] StreamRegRetries     = 12'h138;
  localparam logic [11:0] StreamRegStallCycles = 12'h13C;

  // ===========================================================================
  // Register access
  // ===========================================================================

  int stream_stall_status_cycle [$];
  bit stream_stall_status_value [$];

  // Access cycle of the APB transfer just completed
  task automatic stream_stall_read(logic [11:0] addr, output logic [31:0] value, output int accessed);
    apb_read(addr, value);
    accessed = cycle - 1;
  endtask

  task automatic stream_stall_clear(output int accessed);
    apb_write(StreamRegStallCycles, 32'h0);
    accessed = cycle - 1;
  endtask

  task automatic stream_stall_poll_once();
    logic [31:0] value;
    int          accessed;
    stream_stall_read(StreamRegStatus, value, accessed);
    if (!value[0]) fail($sformatf("STATUS 0x%0h read in %0d, transaction not active", value, accessed));
    stream_stall_status_cycle.push_back(accessed);
    stream_stall_status_value.push_back(value[12]);
  endtask

  // STATUS.stalled must read 1 where every cycle of the read lag lies inside
  // the certain part of the stall, and 0 once the latest end is past
  function automatic void stream_stall_status_check(string what, int nacked, int granted, int since);
    int must_from = nacked + int'(StreamStallStartLate) + int'(StreamStallReadLag);
    int must_to   = granted - 1;
    int clear_at  = granted + int'(StallEndLimit) + int'(StreamStallReadLag) + 1;
    int ones      = 0;
    int zeros     = 0;
    int last_one  = -1;
    foreach (stream_stall_status_cycle[i]) begin
      int at = stream_stall_status_cycle[i];
      if (at < since) continue;
      if (stream_stall_status_value[i]) begin
        ones++;
        last_one = at;
      end else begin
        zeros++;
      end
      if (at >= must_from && at <= must_to && !stream_stall_status_value[i]) begin
        fail($sformatf("%s: STATUS.stalled 0 in %0d, Nack accepted in %0d, last DAT flit of the grant in %0d, stall certain from %0d to %0d",
                       what, at, nacked, granted, nacked + int'(StreamStallStartLate), granted - 1));
      end
      if (at >= clear_at && stream_stall_status_value[i]) begin
        fail($sformatf("%s: STATUS.stalled 1 in %0d, %0d cycles after the last DAT flit of the grant in %0d, limit %0d",
                       what, at, at - granted, granted, StallEndLimit));
      end
    end
    note($sformatf("%s: STATUS read %0d times, stalled in %0d, last read stalled in %0d (%0d after the last DAT flit)",
                   what, ones + zeros, ones, last_one, last_one < 0 ? 0 : last_one - granted));
  endfunction

  // Counted stall cycles against the extent bounds of one stall
  function automatic void stream_stall_count_check(string what, int counted, int nacked, int granted);
    int lower = granted - (nacked + int'(StreamStallStartLate));
    int upper = granted + int'(StallEndLimit) - (nacked + 1) + 1;
    if (lower < 0) lower = 0;
    note($sformatf("%s: STALL_CYCLES %0d, Nack accepted in %0d, last DAT flit of the grant in %0d, bounds %0d to %0d",
                   what, counted, nacked, granted, lower, upper));
    if (counted > upper) begin
      fail($sformatf("%s: STALL_CYCLES %0d above %0d, Nack accepted in %0d, last DAT flit of the grant in %0d, end limit %0d cycles",
                     what, counted, upper, nacked, granted, StallEndLimit));
    end
    if (counted < lower) begin
      fail($sformatf("%s: STALL_CYCLES %0d below %0d, Nack accepted in %0d, last DAT flit of the grant in %0d",
                     what, counted, lower, nacked, granted));
    end
  endfunction

  // ===========================================================================
  // Inv stream of shared lines
  // ===========================================================================

  // An Inv of a line held S makes a lookup pass and an update pass, so a
  // stream of them can keep the update passes going after the lookup hold
  // has started. Once the shared lines are used up the stream goes on with
  // fresh lines, which make one pass each.
  localparam int unsigned StreamStallShareTag   = 32000;
  localparam int unsigned StreamStallFreshTag   = 40000;
  localparam int unsigned StreamStallShareBatch = 12;

  line_addr_t stream_stall_shared [$];
  bit         stream_stall_inv_on;
  bit         stream_stall_inv_done;
  int         stream_stall_inv_per_ten;
  int         stream_stall_inv_sent;
  int         stream_stall_inv_fresh = 0;
  int         stream_stall_inv_avoid;
  msg_e       stream_stall_inv_kind [line_addr_t];

  // Stream lines go round the L1 sets, skipping avoid unless it is negative
  function automatic int stream_stall_inv_set(int avoid, int number);
    if (avoid < 0) return number % L1SetsTest;
    return (avoid + 1 + number % (L1SetsTest - 1)) % L1SetsTest;
  endfunction

  function automatic void stream_stall_inv_collect();
    for (int i = 0; i < rsp_q.size(); ) begin
      message_t m = rsp_q[i];
      if (!stream_stall_inv_kind.exists(m.addr)) begin
        i++;
        continue;
      end
      if (m.msg != MsgAck) fail($sformatf("stream Inv answered %s", msg_text(m)));
      home_after_snoop(m, MsgInv);
      stream_stall_inv_kind.delete(m.addr);
      rsp_q.delete(i);
    end
  endfunction

  // Plain loads leave the lines S in this core, outside every L1 set avoided
  task automatic stream_stall_share_lines(int count, int avoid, int tag);
    int ids [$];
    int made = 0;
    stream_stall_shared.delete();
    while (made < count) begin
      ids.delete();
      for (int b = 0; b < int'(StreamStallShareBatch) && made < count; b++) begin
        int         set  = stream_stall_inv_set(avoid, made);
        line_addr_t line = line_in(tag + made, set, made / L1SetsTest);
        int         id;
        gets_state[line] = MesiS;
        issue_load(0, word_at(line, 0), 1'b0, id);
        ids.push_back(id);
        stream_stall_shared.push_back(line);
        made++;
      end
      foreach (ids[k]) begin
        word_t      data;
        ld_status_e status;
        wait_load(0, ids[k], data, status);
        if (status != LdOk) fail("plain load of a shared line answered LdAborted");
      end
    end
    tick(20);
  endtask

  task automatic stream_stall_invs();
    int slot   = 0;
    int waited = 0;
    stream_stall_inv_done = 1'b0;
    while (stream_stall_inv_on || stream_stall_inv_kind.size() > 0) begin
      @(negedge clk);
      stream_stall_inv_collect();
      if (stream_stall_inv_on && snp_q.size() <= 1) begin
        if (slot % 10 < stream_stall_inv_per_ten) begin
          line_addr_t line;
          if (stream_stall_shared.size() > 0) begin
            line = stream_stall_shared.pop_front();
          end else begin
            int set = stream_stall_inv_set(stream_stall_inv_avoid, stream_stall_inv_fresh);
            line = line_in(StreamStallFreshTag + stream_stall_inv_fresh, set, stream_stall_inv_fresh / L1SetsTest);
            stream_stall_inv_fresh++;
          end
          stream_stall_inv_kind[line] = MsgInv;
          void'(send_snp(MsgInv, line, LowerId, '0, 1'b0));
          stream_stall_inv_sent++;
        end
        slot++;
      end
      if (!stream_stall_inv_on && ++waited > int'(StarveDrainLimit)) begin
        hang($sformatf("%0d stream Invs not answered", stream_stall_inv_kind.size()));
      end
      tick();
    end
    stream_stall_inv_done = 1'b1;
  endtask

  task automatic stream_stall_inv_begin(int avoid, int per_ten = 0);
    stream_stall_inv_avoid   = avoid;
    stream_stall_inv_sent    = 0;
    stream_stall_inv_on      = 1'b1;
    stream_stall_inv_per_ten = per_ten > 0 ? per_ten : ($test$plusargs("stream_gap") ? 9 : 10);
    note($sformatf("stream of Invs in %0d cycles of 10, %0d of shared lines first",
                   stream_stall_inv_per_ten, stream_stall_shared.size()));
    fork
      stream_stall_invs();
    join_none
  endtask

  task automatic stream_stall_inv_end();
    stream_stall_inv_on = 1'b0;
    while (!stream_stall_inv_done) tick();
  endtask

  // ===========================================================================
  // Stall end of a retried miss under a snoop stream
  // ===========================================================================

  // Plain stores fill every way of the first L1 sets with M lines, so a plain
  // load of a ninth line of each set needs a victim before its fill installs
  task automatic stream_stall_fill_sets(int sets, int ahead, int tag, output line_addr_t ninth [$]);
    ninth.delete();
    for (int set = 0; set < sets; set++) begin
      for (int way = 0; way < 8; way++) begin
        line_addr_t line = line_in(tag + 16 * set + way, set, way);
        store(word_at(line, 0), {16'h57A1, 8'(set), 8'(way), 32'h1}, 1'b0);
      end
      if (set < ahead) ninth.push_back(line_in(tag + 16 * set + 8, set, 0));
    end
    if (sets > 0) store_barrier(line_in(tag + 16 * (sets - 1) + 7, sets - 1, 7), 64'h57A1_0000_0000_0BA7);
    tick(20);
  endtask

  function automatic int stream_stall_requests_of(line_addr_t line);
    int count = 0;
    foreach (script_req_q[i]) count += (script_req_q[i].addr == line);
    return count;
  endfunction

  int stream_stall_worst_end;
  int stream_stall_worst_count;
  int stream_stall_late_rounds;

  // The transactional load of line nacked is Nacked once. Its L1 set is
  // full of M lines unless full is 0, so its fill needs a victim. An Inv
  // stream outside that L1 set runs from the Nack until well past the stall
  // bound, and the home holds the retry for a given number of cycles and
  // answers it under the stream, after the Data of any ninth lines that wait
  // in the L1 ahead of it.
  task automatic stream_stall_round(int round, string stream, int full, int ahead, int hold);
    int          nacked_set = full > 0 ? full - 1 : 1;
    line_addr_t  nacked     = line_in(StreamStallNackedTag + round, nacked_set, 3);
    line_addr_t  ninth [$];
    int          ninth_id [$];
    string       what = $sformatf("round %0d", round);
    message_t    m;
    int          id;
    int          cleared;
    int          nack_at;
    int          retry_at;
    int          granted;
    int          accessed;
    int          since;
    int          last_stalled;
    logic [31:0] value;
    logic [31:0] nacks_before;
    logic [31:0] retries_before;
    word_t       data;
    ld_status_e  status;
    int          avoid      = $test$plusargs("stream_all_sets") ? -1 : nacked_set;

    if (stream == "shared") stream_stall_share_lines(StreamStallSharedLines, avoid, StreamStallShareTag + 256 * round);
    stream_stall_fill_sets(full, ahead, StreamStallSetTag + 64 * round, ninth);
    apb_read(StreamRegNacksRecv, nacks_before);
    apb_read(StreamRegRetries, retries_before);

    scripted[nacked] = 1'b1;
    foreach (ninth[k]) scripted[ninth[k]] = 1'b1;
    command_expect(CmdBegin, CmdOk, 1, "begin");
    stream_stall_clear(cleared);

    // First request of the line is Nacked
    issue_load(1, word_at(nacked, 2), 1'b1, id);
    expect_req(nacked, m);
    if (m.msg != MsgGetS || !m.tx) fail($sformatf("%s: transactional miss sent %s", what, msg_text(m)));
    send_nack(nacked, NackerId, lvl(40));
    wait_dat_idle();
    nack_at = dat_last_cycle;
    since   = cycle;
    stream_stall_status_cycle.delete();
    stream_stall_status_value.delete();

    // Stream up, retry held by the home while STATUS is polled
    stream_stall_inv_begin(avoid);
    while (script_req_q.size() == 0 || stream_stall_requests_of(nacked) == 0) begin
      stream_stall_poll_once();
      if (cycle > nack_at + int'(ReqTimeout)) hang("retry of the Nacked line never sent");
    end
    expect_req(nacked, m);
    retry_at = m.cycle;
    if (m.msg != MsgGetS || !m.tx) fail($sformatf("%s: retry sent %s", what, msg_text(m)));
    while (cycle < retry_at + hold) stream_stall_poll_once();

    // Ninth lines miss and their Data go first
    foreach (ninth[k]) begin
      int nid;
      issue_load(0, word_at(ninth[k], 1), 1'b0, nid);
      ninth_id.push_back(nid);
    end
    foreach (ninth[k]) begin
      while (stream_stall_requests_of(ninth[k]) == 0) begin
        stream_stall_poll_once();
        if (cycle > retry_at + hold + int'(ReqTimeout)) hang($sformatf("%s: no request of ninth line 0x%0h", what, ninth[k]));
      end
      expect_req(ninth[k], m);
      send_data(ninth[k], MesiE, memory_of(ninth[k]));
    end
    while (dat_q.size() > 0) stream_stall_poll_once();

    send_data(nacked, MesiE, memory_of(nacked));
    wait_dat_idle();
    granted = dat_last_cycle;

    // Stream kept up past the latest stall end
    while (cycle < granted + int'(StreamStallTail)) stream_stall_poll_once();
    stream_stall_read(StreamRegStallCycles, value, accessed);
    stream_stall_poll_once();
    if (stream_stall_status_value[$]) begin
      fail($sformatf("%s: still stalled when STALL_CYCLES %0d was read in %0d, %0d cycles after the last DAT flit in %0d",
                     what, value, accessed, accessed - granted, granted));
    end
    stream_stall_count_check(what, value, nack_at, granted);
    stream_stall_status_check(what, nack_at, granted, since);
    last_stalled = -1;
    foreach (stream_stall_status_cycle[i]) if (stream_stall_status_value[i]) last_stalled = stream_stall_status_cycle[i];
    note($sformatf("%s: retry sent in %0d and held %0d cycles, %0d fills ahead, %0d stream Invs sent, transactional load %s",
                   what, retry_at, hold, ninth.size(), stream_stall_inv_sent,
                   ld_done[1][id] ? $sformatf("answered %0d cycles after the last DAT flit", ld_cycle[1][id] - granted)
                                  : "not answered by the counter read"));
    if (last_stalled - granted > stream_stall_worst_end) stream_stall_worst_end = last_stalled - granted;
    if (int'(value) - (granted + int'(StallEndLimit) - nack_at) > stream_stall_worst_count) begin
      stream_stall_worst_count = int'(value) - (granted + int'(StallEndLimit) - nack_at);
    end
    if (int'(value) > granted + int'(StallEndLimit) - nack_at) stream_stall_late_rounds++;

    while (cycle < granted + int'(StreamStallTail) + int'(StreamStallInvHold)) tick();
    stream_stall_inv_end();

    // Loads answered, transaction commits
    wait_load(1, id, data, status);
    if (status != LdOk || data != word_of(memory_of(nacked), 2)) begin
      fail($sformatf("%s: transactional load of the Nacked line: %s 0x%0h", what, status.name(), data));
    end
    foreach (ninth[k]) begin
      wait_load(0, ninth_id[k], data, status);
      if (status != LdOk || data != word_of(memory_of(ninth[k]), 1)) begin
        fail($sformatf("%s: plain load of ninth line 0x%0h: %s 0x%0h", what, ninth[k], status.name(), data));
      end
    end
    wait_compack(nacked);
    foreach (ninth[k]) wait_compack(ninth[k]);
    apb_read(StreamRegNacksRecv, value);
    if (value != nacks_before + 1) fail($sformatf("%s: NACKS_RECEIVED grew by %0d, expected 1", what, value - nacks_before));
    apb_read(StreamRegRetries, value);
    if (value != retries_before + 1) fail($sformatf("%s: RETRIES grew by %0d, expected 1", what, value - retries_before));
    command_expect(CmdCommit, CmdOk, 0, "commit");
    check_quiet(what);

    // Later Puts of these lines go to the home model
    foreach (ninth[k]) scripted.delete(ninth[k]);
    scripted.delete(nacked);
  endtask

  // Rounds sweep the hold of the retry under the stream
  task automatic stall_end_snoop_stream();
    string policy;
    string stream;
    bit    chain;
    int    ahead  = 0;
    int    full;
    int    rounds = StreamStallRounds;

    stream_seed();
    if (!$value$plusargs("policy=%s", policy)) policy = "wins";
    if (!$value$plusargs("stream=%s", stream)) stream = "shared";
    chain = (policy == "chain");
    void'($value$plusargs("ahead=%d", ahead));
    void'($value$plusargs("rounds=%d", rounds));
    if (ahead > int'(L1SetsTest)) ahead = L1SetsTest;
    if (!$value$plusargs("full=%d", full)) full = 1;
    if (full < ahead) full = ahead;
    if (full > int'(L1SetsTest)) full = L1SetsTest;
    note($sformatf("policy %s, %0d L1 sets full of M lines, %0d L1 fills queued ahead of the retry, Invs of %s lines, %0d rounds",
                   chain ? "chain-level" : "requester-wins", full, ahead, stream, rounds));

    apb_write(StreamRegCtrl, {31'b0, chain});
    apb_write(StreamRegBackoffMin, 32'd4);
    apb_write(StreamRegBackoffMax, 32'd4);
    stream_stall_worst_end   = -1000;
    stream_stall_worst_count = -1000;
    stream_stall_late_rounds = 0;
    for (int round = 0; round < rounds; round++) begin
      stream_stall_round(round, stream, full, ahead, round * int'(StreamStallHoldStep) + stream_pick(0, StreamStallHoldStep - 1));
    end
    $display("stall_end_snoop_stream: %0d rounds, latest STATUS.stalled %0d cycles after the last DAT flit, STALL_CYCLES at most %0d from its upper bound, %0d rounds above it",
             rounds, stream_stall_worst_end, stream_stall_worst_count, stream_stall_late_rounds);
  endtask

  // ===========================================================================
  // Random stalls under backpressure, queued fills and snoops
  // ===========================================================================

  // Each transaction runs episodes of transactional load misses, some of
  // them Nacked once or more, with plain misses whose Data the home sends
  // ahead of the next grant, plain stores and an Inv stream at times. After
  // every grant of an episode plus the end limit, STALL_CYCLES is read, and
  // the change since the previous read is held to the cycles that must and
  // may be stalled in the window that the two reads cover.
  localparam int unsigned RandomStallTransactions = 10;
  localparam int unsigned RandomStallEpisodesMax  = 3;
  localparam int unsigned RandomStallMissesMax    = 3;
  localparam int unsigned RandomStallFillsMax     = 4;
  localparam int unsigned RandomStallStoresMax    = 3;
  localparam int unsigned RandomStallNacksMax     = 3;
  localparam int unsigned RandomStallDelayMax     = 24;
  localparam int unsigned RandomStallFillHold     = 80;
  localparam int unsigned RandomStallSharedLines  = 40;
  localparam int unsigned RandomStallTxTag        = 50000;
  localparam int unsigned RandomStallFillTag      = 60000;
  localparam int unsigned RandomStallStoreTag     = 70000;
  localparam int unsigned RandomStallShareTag     = 80000;
  localparam int unsigned RandomStallNackerLevel  = 40;

  typedef struct {
    line_addr_t line;
    int         nacks;
    int         first_nack;
    int         granted;
  } random_stall_miss_t;

  typedef struct {
    int         due;
    line_addr_t line;
    bit         nack;
  } random_stall_answer_t;

  bit                   random_stall_on;
  bit                   random_stall_apb_lock;
  bit                   random_stall_poll_on;
  bit                   random_stall_poll_idle;
  int                   random_stall_miss_index [line_addr_t];
  random_stall_miss_t   random_stall_misses [$];
  int                   random_stall_planned [line_addr_t];
  int                   random_stall_nacks_sent [line_addr_t];
  bit                   random_stall_fill [line_addr_t];
  message_t             random_stall_held [$];
  int                   random_stall_held_since [$];
  random_stall_answer_t random_stall_due [$];
  int                   random_stall_tag;
  int                   random_stall_last_read;
  logic [31:0]          random_stall_last_value;
  int                   random_stall_windows;
  int                   random_stall_stalls;
  int                   random_stall_polls;
  int                   random_stall_worst_upper;
  int                   random_stall_worst_lower;

  // Nack and grant cycles of the transactional misses, as seen on DAT
  always @(posedge clk) begin
    if (rst_n && random_stall_on && dat_valid && dat_ready
        && random_stall_miss_index.exists(dat_flit.hdr.addr)) begin
      automatic int index = random_stall_miss_index[dat_flit.hdr.addr];
      if (dat_flit.hdr.msg == MsgNack) begin
        if (random_stall_misses[index].nacks == 0) random_stall_misses[index].first_nack = cycle;
        random_stall_misses[index].nacks++;
      end else if (dat_flit.hdr.msg == MsgGrant || (dat_flit.hdr.msg == MsgData && dat_flit.hdr.beat)) begin
        random_stall_misses[index].granted = cycle;
      end
    end
  end

  // ===========================================================================
  // Home of the random test
  // ===========================================================================

  // Plain Data held for a grant go out just ahead of it, so their L1 fills
  // queue in front of the granted one
  function automatic void random_stall_release_held();
    while (random_stall_held.size() > 0) begin
      message_t m = random_stall_held.pop_front();
      void'(random_stall_held_since.pop_front());
      send_data(m.addr, MesiE, memory_of(m.addr));
    end
  endfunction

  task automatic random_stall_server();
    message_t m;
    while (random_stall_on) begin
      tick();
      while (script_req_q.size() > 0) begin
        m = script_req_q.pop_front();
        if (m.msg == MsgGetS && random_stall_miss_index.exists(m.addr)) begin
          random_stall_answer_t answer;
          if (!m.tx) fail($sformatf("transactional miss sent %s", msg_text(m)));
          answer.due  = cycle + stream_pick(0, RandomStallDelayMax);
          answer.line = m.addr;
          answer.nack = random_stall_nacks_sent[m.addr] < random_stall_planned[m.addr];
          if (answer.nack) random_stall_nacks_sent[m.addr]++;
          random_stall_due.push_back(answer);
        end else if (m.msg == MsgGetS && random_stall_fill.exists(m.addr)) begin
          random_stall_held.push_back(m);
          random_stall_held_since.push_back(cycle);
        end else begin
          serve_auto(m);
        end
      end
      for (int i = 0; i < random_stall_due.size(); ) begin
        if (random_stall_due[i].due <= cycle) begin
          if (random_stall_due[i].nack) begin
            send_nack(random_stall_due[i].line, NackerId, lvl(RandomStallNackerLevel));
          end else begin
            random_stall_release_held();
            send_data(random_stall_due[i].line, MesiE, memory_of(random_stall_due[i].line));
          end
          random_stall_due.delete(i);
        end else begin
          i++;
        end
      end
      if (random_stall_held.size() > 0 && cycle - random_stall_held_since[0] > int'(RandomStallFillHold)) random_stall_release_held();
    end
  endtask

  // ===========================================================================
  // Bounds from the port events
  // ===========================================================================

  // A miss Nacked first in n and granted in d is stalled in n+8 to d-1 for
  // certain and may be stalled in n+1 to d+32
  function automatic bit random_stall_must(int at);
    foreach (random_stall_misses[i]) begin
      if (random_stall_misses[i].nacks > 0 && random_stall_misses[i].granted >= 0
          && at >= random_stall_misses[i].first_nack + int'(StreamStallStartLate) && at <= random_stall_misses[i].granted - 1) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit random_stall_may(int at);
    foreach (random_stall_misses[i]) begin
      if (random_stall_misses[i].nacks > 0 && at >= random_stall_misses[i].first_nack + 1
          && (random_stall_misses[i].granted < 0 || at <= random_stall_misses[i].granted + int'(StallEndLimit))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void random_stall_window_check(int first, int last, int counted, string what);
    int lower = 0;
    int upper = 0;
    for (int at = first; at <= last; at++) begin
      lower += random_stall_must(at);
      upper += random_stall_may(at);
    end
    random_stall_windows++;
    if (upper > 0) begin
      random_stall_stalls++;
      if (counted - upper > random_stall_worst_upper) random_stall_worst_upper = counted - upper;
      if (lower - counted > random_stall_worst_lower) random_stall_worst_lower = lower - counted;
      note($sformatf("%s: STALL_CYCLES grew by %0d over cycles %0d to %0d, bounds %0d to %0d",
                     what, counted, first, last, lower, upper));
    end
    if (counted > upper) begin
      fail($sformatf("%s: STALL_CYCLES grew by %0d over cycles %0d to %0d, above %0d cycles that may be stalled",
                     what, counted, first, last, upper));
    end
    if (counted < lower) begin
      fail($sformatf("%s: STALL_CYCLES grew by %0d over cycles %0d to %0d, below %0d cycles that must be stalled",
                     what, counted, first, last, lower));
    end
  endfunction

  function automatic void random_stall_status_check(string what);
    foreach (stream_stall_status_cycle[i]) begin
      int  at       = stream_stall_status_cycle[i];
      bit  all_must = 1'b1;
      bit  any_may  = 1'b0;
      for (int c = at - int'(StreamStallReadLag); c <= at; c++) begin
        all_must &= random_stall_must(c);
        any_may  |= random_stall_may(c);
      end
      random_stall_polls++;
      if (all_must && !stream_stall_status_value[i]) begin
        fail($sformatf("%s: STATUS.stalled 0 in %0d, inside the certain stall of a Nacked miss", what, at));
      end
      if (!any_may && stream_stall_status_value[i]) begin
        fail($sformatf("%s: STATUS.stalled 1 in %0d, outside every stall a Nack allows", what, at));
      end
    end
    stream_stall_status_cycle.delete();
    stream_stall_status_value.delete();
  endfunction

  // ===========================================================================
  // APB shared by the STATUS poll and the counter reads
  // ===========================================================================

  task automatic random_stall_poller();
    random_stall_poll_idle = 1'b0;
    while (random_stall_poll_on) begin
      if (!random_stall_apb_lock) begin
        random_stall_apb_lock = 1'b1;
        stream_stall_poll_once();
        random_stall_apb_lock = 1'b0;
      end
      tick(stream_pick(1, 4));
    end
    random_stall_poll_idle = 1'b1;
  endtask

  task automatic random_stall_poll_start();
    random_stall_poll_on = 1'b1;
    fork
      random_stall_poller();
    join_none
  endtask

  task automatic random_stall_poll_stop();
    random_stall_poll_on = 1'b0;
    while (!random_stall_poll_idle) tick();
  endtask

  task automatic random_stall_read(logic [11:0] addr, output logic [31:0] value, output int accessed);
    while (random_stall_apb_lock) tick();
    random_stall_apb_lock = 1'b1;
    stream_stall_read(addr, value, accessed);
    random_stall_apb_lock = 1'b0;
  endtask

  task automatic random_stall_counter_read(string what);
    logic [31:0] value;
    int          accessed;
    random_stall_read(StreamRegStallCycles, value, accessed);
    random_stall_window_check(random_stall_last_read - 1, accessed - 2, int'(value - random_stall_last_value), what);
    random_stall_last_read  = accessed;
    random_stall_last_value = value;
  endtask

  // ===========================================================================
  // Episodes and transactions
  // ===========================================================================

  function automatic line_addr_t random_stall_line(int base);
    line_addr_t line = line_in(base + random_stall_tag, stream_pick(0, L1SetsTest - 1), stream_pick(0, 3));
    random_stall_tag++;
    return line;
  endfunction

  task automatic random_stall_episode(int transaction, int episode);
    string      what    = $sformatf("transaction %0d episode %0d", transaction, episode);
    int         misses  = stream_pick(1, RandomStallMissesMax);
    int         fills   = stream_pick(0, RandomStallFillsMax);
    int         stores  = stream_pick(0, RandomStallStoresMax);
    bit         stream  = stream_pick(0, 2) != 0;
    line_addr_t tx_lines [$];
    int         tx_ports [$];
    int         tx_ids [$];
    int         tx_words [$];
    line_addr_t fill_lines [$];
    int         fill_ids [$];
    int         last_grant;
    int         waited;
    word_t      data;
    ld_status_e status;

    note($sformatf("%s: %0d transactional misses, %0d plain misses held for a grant, %0d plain stores, %s",
                   what, misses, fills, stores, stream ? "Inv stream" : "no stream"));
    if (stream) stream_stall_inv_begin(stream_pick(0, 1) ? -1 : stream_pick(0, L1SetsTest - 1), stream_pick(9, 10));
    tick(stream_pick(0, 30));

    // Plain stores to new lines, so that later fills find M victims
    for (int k = 0; k < stores; k++) begin
      store(word_at(random_stall_line(RandomStallStoreTag), 0), {16'h5EA1, 16'(transaction), 16'(episode), 16'(k)}, 1'b0);
    end

    // Transactional misses, with their Nacks planned
    for (int k = 0; k < misses; k++) begin
      line_addr_t line = random_stall_line(RandomStallTxTag);
      random_stall_miss_t miss = '{line: line, nacks: 0, first_nack: -1, granted: -1};
      scripted[line]        = 1'b1;
      random_stall_planned[line]    = stream_pick(0, 3) == 0 ? 0 : stream_pick(1, RandomStallNacksMax);
      random_stall_nacks_sent[line] = 0;
      random_stall_miss_index[line] = random_stall_misses.size();
      random_stall_misses.push_back(miss);
      tx_lines.push_back(line);
    end

    // Plain misses whose Data wait for the next grant
    for (int k = 0; k < fills; k++) begin
      line_addr_t line = random_stall_line(RandomStallFillTag);
      scripted[line]  = 1'b1;
      random_stall_fill[line] = 1'b1;
      fill_lines.push_back(line);
    end

    // Loads issued in a random order with random gaps
    begin
      int order [$];
      for (int k = 0; k < misses + fills; k++) order.insert(stream_pick(0, order.size()), k);
      foreach (order[i]) begin
        int id;
        if (order[i] < misses) begin
          int port = stream_pick(0, 1);
          int word = stream_pick(0, 7);
          issue_load(port, word_at(tx_lines[order[i]], word), 1'b1, id);
          tx_ports.push_back(port);
          tx_words.push_back(word);
          tx_ids.push_back(id);
        end else begin
          issue_load(0, word_at(fill_lines[order[i] - misses], 3), 1'b0, id);
          fill_ids.push_back(id);
        end
        tick(stream_pick(0, 12));
      end
      // Map the answers back to the lines in issue order
      begin
        line_addr_t tx_sorted [$];
        line_addr_t fill_sorted [$];
        foreach (order[i]) begin
          if (order[i] < misses) tx_sorted.push_back(tx_lines[order[i]]);
          else fill_sorted.push_back(fill_lines[order[i] - misses]);
        end
        tx_lines   = tx_sorted;
        fill_lines = fill_sorted;
      end
    end

    // Every load answered
    foreach (tx_lines[k]) begin
      wait_load(tx_ports[k], tx_ids[k], data, status);
      if (status != LdOk || data != word_of(memory_of(tx_lines[k]), tx_words[k])) begin
        fail($sformatf("%s: transactional load of line 0x%0h: %s 0x%0h", what, tx_lines[k], status.name(), data));
      end
    end
    foreach (fill_lines[k]) begin
      wait_load(0, fill_ids[k], data, status);
      if (status != LdOk || data != word_of(memory_of(fill_lines[k]), 3)) begin
        fail($sformatf("%s: plain load of line 0x%0h: %s 0x%0h", what, fill_lines[k], status.name(), data));
      end
    end
    foreach (tx_lines[k]) wait_compack(tx_lines[k]);
    foreach (fill_lines[k]) wait_compack(fill_lines[k]);

    // Read once the latest stall end is past
    last_grant = 0;
    foreach (tx_lines[k]) begin
      int index = random_stall_miss_index[tx_lines[k]];
      if (random_stall_misses[index].granted > last_grant) last_grant = random_stall_misses[index].granted;
    end
    while (cycle < last_grant + int'(StreamStallTail)) tick();
    random_stall_counter_read(what);
    if (stream) stream_stall_inv_end();

    foreach (tx_lines[k]) begin
      int index = random_stall_miss_index[tx_lines[k]];
      note($sformatf("%s: line 0x%0h Nacked %0d times, first Nack in %0d, granted in %0d",
                     what, tx_lines[k], random_stall_misses[index].nacks, random_stall_misses[index].first_nack,
                     random_stall_misses[index].granted));
      if (random_stall_misses[index].nacks != random_stall_planned[tx_lines[k]]) begin
        fail($sformatf("%s: line 0x%0h Nacked %0d times, %0d planned", what, tx_lines[k],
                       random_stall_misses[index].nacks, random_stall_planned[tx_lines[k]]));
      end
    end

    // Later Puts of these lines go to the home model
    foreach (tx_lines[k]) scripted.delete(tx_lines[k]);
    foreach (fill_lines[k]) begin
      scripted.delete(fill_lines[k]);
      random_stall_fill.delete(fill_lines[k]);
    end
  endtask

  task automatic random_stall_transaction(int transaction);
    string       what = $sformatf("transaction %0d", transaction);
    int          episodes = stream_pick(1, RandomStallEpisodesMax);
    int          nacks_planned = 0;
    int          first_miss = random_stall_misses.size();
    logic [31:0] nacks_before;
    logic [31:0] retries_before;
    logic [31:0] value;
    int          accessed;
    bit          seen;
    abort_cause_e cause;

    stream_stall_share_lines(RandomStallSharedLines, -1, RandomStallShareTag + 64 * transaction);
    random_stall_read(StreamRegNacksRecv, nacks_before, accessed);
    random_stall_read(StreamRegRetries, retries_before, accessed);
    command_expect(CmdBegin, CmdOk, 1, "begin");
    random_stall_poll_start();
    for (int episode = 0; episode < episodes; episode++) random_stall_episode(transaction, episode);
    random_stall_poll_stop();
    random_stall_status_check(what);

    for (int i = first_miss; i < random_stall_misses.size(); i++) nacks_planned += random_stall_misses[i].nacks;
    random_stall_read(StreamRegNacksRecv, value, accessed);
    if (value - nacks_before != nacks_planned) begin
      fail($sformatf("%s: NACKS_RECEIVED grew by %0d, %0d Nacks sent", what, value - nacks_before, nacks_planned));
    end
    random_stall_read(StreamRegRetries, value, accessed);
    if (value - retries_before != nacks_planned) begin
      fail($sformatf("%s: RETRIES grew by %0d, %0d Nacks sent", what, value - retries_before, nacks_planned));
    end
    wait_restart(0, seen, cause);
    if (seen) fail($sformatf("%s: aborted with %s", what, cause.name()));
    command_expect(CmdCommit, CmdOk, 0, "commit");
  endtask

  task automatic stall_random();
    string policy;
    int    transactions = RandomStallTransactions;

    stream_seed();
    if (!$value$plusargs("policy=%s", policy)) policy = stream_pick(0, 1) ? "chain" : "wins";
    void'($value$plusargs("transactions=%d", transactions));
    note($sformatf("policy %s, REQ stalled %0d%%, RSP stalled %0d%%, %0d transactions",
                   policy, req_stall_percent, rsp_stall_percent, transactions));
    apb_write(StreamRegCtrl, {31'b0, policy == "chain"});
    apb_write(StreamRegBackoffMin, 32'(stream_pick(4, 8)));
    apb_write(StreamRegBackoffMax, 32'(stream_pick(8, 64)));

    random_stall_on          = 1'b1;
    random_stall_apb_lock    = 1'b0;
    random_stall_poll_idle   = 1'b1;
    random_stall_tag         = 0;
    random_stall_windows     = 0;
    random_stall_stalls      = 0;
    random_stall_polls       = 0;
    random_stall_worst_upper = -1000;
    random_stall_worst_lower = -1000;
    stream_stall_status_cycle.delete();
    stream_stall_status_value.delete();
    fork
      random_stall_server();
    join_none
    random_stall_read(StreamRegStallCycles, random_stall_last_value, random_stall_last_read);

    for (int transaction = 0; transaction < transactions; transaction++) random_stall_transaction(transaction);
    random_stall_counter_read("after the last commit");

    $display("stall_random: %0d windows read, %0d with a stall, STALL_CYCLES at most %0d above the upper bound and %0d below the lower, %0d STATUS reads checked",
             random_stall_windows, random_stall_stalls, random_stall_worst_upper, random_stall_worst_lower, random_stall_polls);
    if (random_stall_stalls == 0) fail("no stall measured");
    random_stall_on = 1'b0;
    tick(4);
    check_quiet("random stalls");
  endtask
