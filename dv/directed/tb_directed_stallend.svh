// =============================================================================
// tb_directed_stallend.svh : end of a Nack stall behind queued L1 fills
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned StallStartWindow = 8;
  localparam int unsigned StallEndWindow   = 32;
  localparam int unsigned StallAbortWindow = 6;
  localparam int unsigned StallReadMargin  = 2;
  localparam int unsigned StallIdleCycles  = 60;
  localparam int unsigned StallBackoff     = 4;
  localparam int unsigned StallMaxFills    = 8;
  localparam int unsigned StallSets        = 4;
  localparam int unsigned StallTag         = 7800;
  localparam int unsigned StallNackerLevel = 40;

  typedef struct {
    int          cycle;
    logic [31:0] value;
  } stall_read_t;

  stall_read_t stall_reads [$];
  bit          stall_poll_on;
  bit          stall_poll_busy;

  // ===========================================================================
  // Lines and setup
  // ===========================================================================

  // Two ways of each L1 set share an L2 set
  function automatic line_addr_t stall_way_line(int l1_set, int way);
    return line_in(StallTag + way, l1_set, way);
  endfunction

  function automatic line_addr_t stall_fill_line(int k);
    return line_in(StallTag + 16 + k, k % StallSets, k / StallSets + 1);
  endfunction

  function automatic int stall_lines_requested(int since);
    bit seen [line_addr_t];
    foreach (req_log[i]) begin
      if (req_log[i].cycle >= since && req_log[i].msg inside {MsgGetX, MsgUpgrade}) begin
        seen[req_log[i].addr] = 1'b1;
      end
    end
    return seen.size();
  endfunction

  // Plain stores make every way of the first four L1 sets a line held in M
  task automatic stall_fill_sets();
    int start  = cycle;
    int waited = 0;

    for (int s = 0; s < int'(StallSets); s++) begin
      for (int w = 0; w < int'(L1Ways); w++) begin
        store(word_at(stall_way_line(s, w), 0), {16'h57A1, 16'(s), 16'(w), 16'h0}, 1'b0);
      end
    end

    while (stall_lines_requested(start) < int'(StallSets * L1Ways) || req_outstanding > 0
           || dat_q.size() > 0) begin
      tick();
      if (++waited > 4 * int'(ReqTimeout)) hang("stores of the full sets never drained");
    end
    tick(100);
  endtask

  // ===========================================================================
  // STATUS poll
  // ===========================================================================

  // The access cycle of each read is one before the cycle apb_read returns in
  task automatic stall_poll();
    logic [31:0] value;
    stall_poll_busy = 1'b1;
    while (stall_poll_on) begin
      apb_read(12'h010, value);
      stall_reads.push_back('{cycle: cycle - 1, value: value});
    end
    stall_poll_busy = 1'b0;
  endtask

  task automatic stall_poll_start();
    stall_reads.delete();
    stall_poll_on = 1'b1;
    fork
      stall_poll();
    join_none
    tick();
  endtask

  task automatic stall_poll_stop();
    stall_poll_on = 1'b0;
    while (stall_poll_busy) tick();
  endtask

  // STATUS.stalled must be set in every read from held_from to held_to and
  // clear in every read from free_from on. The margin of StallReadMargin
  // cycles on each side covers the register stage of the read.
  function automatic void stall_poll_check(line_addr_t line, int held_from, int held_to,
                                           int free_from, int end_event, string end_what);
    int  last_stalled = -1;
    bit  early_seen   = 1'b0;
    bit  late_seen    = 1'b0;

    foreach (stall_reads[i]) begin
      int read_cycle = stall_reads[i].cycle;
      bit stalled    = stall_reads[i].value[12];
      if (stalled) last_stalled = read_cycle;
      if (!stalled && read_cycle >= held_from && read_cycle <= held_to && !early_seen) begin
        early_seen = 1'b1;
        fail($sformatf("line 0x%0h: STATUS.stalled clear in cycle %0d, the stall must hold from cycle %0d to %0d (%s in cycle %0d)",
                       line, read_cycle, held_from, held_to, end_what, end_event));
      end
      if (stalled && read_cycle >= free_from && !late_seen) begin
        late_seen = 1'b1;
        fail($sformatf("line 0x%0h: STATUS.stalled set in cycle %0d, %0d cycles after the %s in cycle %0d, the stall must end by cycle %0d",
                       line, read_cycle, read_cycle - end_event, end_what, end_event,
                       free_from - int'(StallReadMargin)));
      end
    end
    note($sformatf("line 0x%0h: %0d STATUS reads, last read with stalled set in cycle %0d, %0d cycles after the %s",
                   line, stall_reads.size(), last_stalled, last_stalled - end_event, end_what));
    if (stall_reads.size() == 0 || stall_reads[$].cycle < free_from) begin
      fail($sformatf("line 0x%0h: STATUS not read after cycle %0d", line, free_from));
    end
  endfunction

  // ===========================================================================
  // Nacked drain miss
  // ===========================================================================

  // A store may first send an ownership request for its line, whose Nack
  // drops it without a stall. Each request is Nacked until NACKS_RECEIVED
  // shows that one was the drain miss, and that Nack begins the stall.
  task automatic stall_nack_drain(line_addr_t line, msg_e msg, output int nack_cycle);
    message_t    m;
    logic [31:0] counted;
    int          previous = 0;

    nack_cycle = -1;
    for (int attempt = 0; attempt < 3; attempt++) begin
      expect_req(line, m);
      if (m.msg != msg || !m.tx) fail($sformatf("line 0x%0h: store request %s, expected %s", line, msg_text(m), msg.name()));
      send_nack(line, NackerId, lvl(StallNackerLevel));
      wait_dat_idle();
      tick(StallStartWindow + StallReadMargin);
      apb_read(12'h134, counted);
      if (counted > previous) begin
        nack_cycle = dat_last_cycle;
        note($sformatf("line 0x%0h: Nack %0d of the store's requests stalls, accepted in cycle %0d",
                       line, attempt + 1, nack_cycle));
        return;
      end
      previous = counted;
    end
    hang($sformatf("line 0x%0h: no Nack of the store's drain miss counted in NACKS_RECEIVED", line));
  endtask

  // Data whose second beat follows the first after beat_gap idle cycles
  task automatic stall_send_data(line_addr_t line, mesi_e state, int beat_gap);
    line_data_t data = memory_of(line);
    if (beat_gap == 0) begin
      send_data(line, state, data);
      return;
    end
    dat_q.push_back(make_flit(MsgData, line, '0, '0, 1'b0, 1'b0, state, data[0+:BeatWidth]));
    wait_dat_idle();
    tick(beat_gap);
    dat_q.push_back(make_flit(MsgData, line, '0, '0, 1'b0, 1'b1, state, data[BeatWidth+:BeatWidth]));
    if (!compack_due.exists(line)) compack_due[line] = 0;
    compack_due[line]++;
  endtask

  // ===========================================================================
  // Stall end behind queued fills
  // ===========================================================================

  // The first Nack of a transactional load or drain miss stalls the
  // transaction. The home holds the retry, answers plain load misses of
  // lines in full L1 sets, and then the retry, so the retry's fill waits
  // behind fills ahead in the L1. STALL_CYCLES must lie between the shortest
  // and the longest stall that the port cycles allow. Kinds: load, two (a
  // second Nacked load answered ahead of the fills), drain (GetX of a
  // transactional store) and upgrade (Grant of a transactional store's
  // Upgrade). abort_at is none, during (ABORT while the retry is held) or
  // after (ABORT once the stall has ended). The home may leave fill_gap idle
  // cycles before the retry's answer and beat_gap between its two beats, and
  // Nacks a load miss nacks times in all.
  task automatic stall_end_round(string kind, int fills, bit chain, string abort_at, int fill_gap,
                                 int beat_gap, int nacks);
    line_addr_t  nacked      = line_in(StallTag + 32, 2, 3);
    line_addr_t  early       = line_in(StallTag + 33, 3, 2);
    line_addr_t  stored      = line_in(StallTag + 34, 1, 1);
    word_t       store_value = 64'h5A11_E0D0_0000_0001;
    bit          storing     = kind == "drain" || kind == "upgrade";
    line_addr_t  target;
    line_addr_t  filled  [StallMaxFills];
    int          fill_id [StallMaxFills];
    message_t    m;
    message_t    retry;
    msg_e        retry_msg;
    level_t      retry_level;
    int          nacked_id;
    int          early_id;
    int          nack_cycle;
    int          last_dat;
    int          abort_cycle;
    int          low;
    int          high;
    int          stall_cycles;
    int          futile;
    int          counted;
    logic [31:0] value;
    logic [31:0] status_reg;
    word_t       data;
    ld_status_e  status;

    target      = storing ? stored : nacked;
    retry_msg   = kind == "upgrade" ? MsgUpgrade : (kind == "drain" ? MsgGetX : MsgGetS);
    retry_level = chain ? lvl(31) : '0;
    abort_cycle = -1;
    note($sformatf("%s miss of line 0x%0h, %0d fills ahead, %s policy, abort %s, fill gap %0d, beat gap %0d",
                   kind, target, fills, chain ? "chain-level" : "requester-wins", abort_at, fill_gap, beat_gap));

    // Registers
    apb_write(12'h000, chain ? 32'h1 : 32'h0);
    apb_write(12'h008, StallBackoff);
    apb_write(12'h00C, StallBackoff);

    // Full L1 sets, and a shared copy for the Upgrade
    stall_fill_sets();
    if (kind == "upgrade") begin
      gets_state[stored] = MesiS;
      fetch_line(stored, "shared line of the Upgrade");
      wait_compack(stored);
    end
    scripted[target] = 1'b1;
    if (kind == "two") scripted[early] = 1'b1;
    for (int k = 0; k < fills; k++) begin
      filled[k] = stall_fill_line(k);
      scripted[filled[k]] = 1'b1;
    end

    command_expect(CmdBegin, CmdOk, 1, "begin");
    apb_write(12'h13C, 32'h0);
    apb_write(12'h140, 32'h0);
    apb_write(12'h134, 32'h0);

    // Nacked miss
    if (storing) begin
      store(word_at(stored, 1), store_value, 1'b1);
      stall_nack_drain(stored, retry_msg, nack_cycle);
    end else begin
      issue_load(0, word_at(nacked, 0), 1'b1, nacked_id);
      expect_req(nacked, m);
      if (m.msg != MsgGetS || !m.tx) fail($sformatf("line 0x%0h: transactional miss sent %s", nacked, msg_text(m)));
      send_nack(nacked, NackerId, lvl(StallNackerLevel));
      wait_dat_idle();
      nack_cycle = dat_last_cycle;

      // Retries Nacked again, the stall goes on from the first Nack
      for (int n = 1; n < nacks; n++) begin
        expect_req(nacked, m);
        if (m.msg != MsgGetS || !m.tx) fail($sformatf("line 0x%0h: retry %0d sent %s", nacked, n, msg_text(m)));
        send_nack(nacked, NackerId, lvl(StallNackerLevel));
        wait_dat_idle();
      end
    end

    // Retry held by the home
    expect_req(target, retry);
    if (retry.msg != retry_msg || !retry.tx || retry.level != retry_level) begin
      fail($sformatf("line 0x%0h: retry %s, expected %s with level %s", target, msg_text(retry),
                     retry_msg.name(), level_text(retry_level)));
    end
    if (retry.cycle < nack_cycle + int'(StallBackoff)) begin
      fail($sformatf("line 0x%0h: retry in cycle %0d, %0d cycles after the Nack, limit %0d", target,
                     retry.cycle, retry.cycle - nack_cycle, StallBackoff));
    end
    stall_poll_start();

    // Second Nacked load, retried and answered ahead of the fills
    if (kind == "two") begin
      issue_load(0, word_at(early, 0), 1'b1, early_id);
      expect_req(early, m);
      if (m.msg != MsgGetS || !m.tx) fail($sformatf("line 0x%0h: second miss sent %s", early, msg_text(m)));
      send_nack(early, NackerId, lvl(StallNackerLevel));
      wait_dat_idle();
      expect_req(early, m);
      send_data(early, MesiE, memory_of(early));
      wait_dat_idle();
    end

    // Plain load misses in the full sets
    for (int k = 0; k < fills; k++) issue_load(1, word_at(filled[k], 0), 1'b0, fill_id[k]);
    for (int k = 0; k < fills; k++) begin
      expect_req(filled[k], m);
      if (m.msg != MsgGetS || m.tx) fail($sformatf("line 0x%0h: plain miss sent %s", filled[k], msg_text(m)));
    end

    if (abort_at == "during") begin
      command_expect(CmdAbort, CmdAborted, 0, "abort while stalled", 8'h5A);
      abort_cycle = cmd_accept_cycle;
    end

    // Fills, then the retry's answer behind them
    for (int k = 0; k < fills; k++) send_data(filled[k], MesiE, memory_of(filled[k]));
    if (fill_gap > 0) begin
      wait_dat_idle();
      tick(fill_gap);
    end
    case (kind)
      "upgrade": send_grant(stored);
      "drain":   stall_send_data(stored, MesiM, beat_gap);
      default:   stall_send_data(nacked, MesiE, beat_gap);
    endcase
    wait_dat_idle();
    last_dat = dat_last_cycle;
    note($sformatf("line 0x%0h: Nack accepted in cycle %0d, retry sent in cycle %0d, last DAT flit of its answer in cycle %0d",
                   target, nack_cycle, retry.cycle, last_dat));

    // Every load answered
    for (int k = 0; k < fills; k++) begin
      wait_load(1, fill_id[k], data, status);
      if (status != LdOk || data != word_of(memory_of(filled[k]), 0)) begin
        fail($sformatf("line 0x%0h: plain load answered %s 0x%0h", filled[k], status.name(), data));
      end
    end
    if (!storing) begin
      wait_load(0, nacked_id, data, status);
      if (abort_cycle >= 0) begin
        if (status != LdAborted) fail($sformatf("line 0x%0h: load of the aborted transaction answered LdOk", nacked));
      end else if (status != LdOk || data != word_of(memory_of(nacked), 0)) begin
        fail($sformatf("line 0x%0h: transactional load answered %s 0x%0h", nacked, status.name(), data));
      end
      note($sformatf("line 0x%0h: transactional load answered in cycle %0d, %0d cycles after the last DAT flit",
                     nacked, ld_cycle[0][nacked_id], ld_cycle[0][nacked_id] - last_dat));
    end
    if (kind == "two") begin
      wait_load(0, early_id, data, status);
      if (status != LdOk || data != word_of(memory_of(early), 0)) begin
        fail($sformatf("line 0x%0h: second transactional load answered %s 0x%0h", early, status.name(), data));
      end
    end
    for (int k = 0; k < fills; k++) wait_compack(filled[k]);
    wait_compack(target);
    if (abort_cycle >= 0) expect_restart(CauseExplicit, "abort while stalled");

    tick(StallIdleCycles);
    while (cycle < last_dat + int'(StallEndWindow + StallIdleCycles)) tick();
    stall_poll_stop();

    // Bounds from the port cycles
    if (abort_cycle >= 0) begin
      low  = abort_cycle - nack_cycle - int'(StallStartWindow);
      high = abort_cycle + int'(StallAbortWindow) - nack_cycle;
      stall_poll_check(target, nack_cycle + int'(StallStartWindow + StallReadMargin),
                       abort_cycle - int'(StallReadMargin),
                       abort_cycle + int'(StallAbortWindow + StallReadMargin), abort_cycle,
                       "acceptance of the ABORT");
    end else begin
      low  = last_dat - nack_cycle - int'(StallStartWindow);
      high = last_dat + int'(StallEndWindow) - nack_cycle;
      stall_poll_check(target, nack_cycle + int'(StallStartWindow + StallReadMargin),
                       last_dat - int'(StallReadMargin),
                       last_dat + int'(StallEndWindow + StallReadMargin), last_dat,
                       "last DAT flit of the retry's answer");
    end

    apb_read(12'h13C, value);
    stall_cycles = value;
    apb_read(12'h010, status_reg);
    apb_read(12'h134, value);
    counted = (storing ? 1 : nacks) + (kind == "two");
    if (value != counted) fail($sformatf("line 0x%0h: NACKS_RECEIVED %0d, expected %0d", target, value, counted));
    note($sformatf("line 0x%0h: STALL_CYCLES %0d, bound %0d to %0d, STATUS 0x%0h", target, stall_cycles,
                   low, high, status_reg));
    if (stall_cycles < low || stall_cycles > high) begin
      fail($sformatf("line 0x%0h: STALL_CYCLES %0d, Nack accepted in cycle %0d, last DAT flit of the retry's answer in cycle %0d, bound %0d to %0d",
                     target, stall_cycles, nack_cycle, last_dat, low, high));
    end
    if (abort_cycle < 0 && (!status_reg[0] || status_reg[12])) begin
      fail($sformatf("line 0x%0h: STATUS 0x%0h %0d cycles after the last DAT flit, expected active and not stalled",
                     target, status_reg, cycle - last_dat));
    end

    // Abort after the stall
    if (abort_at == "after") begin
      command_expect(CmdAbort, CmdAborted, 0, "abort after the stall", 8'h5B);
      expect_restart(CauseExplicit, "abort after the stall");
      tick(10);
    end

    // Futile stall cycles
    if (abort_at != "none") begin
      apb_read(12'h140, value);
      futile = value;
      apb_read(12'h13C, value);
      note($sformatf("line 0x%0h: FUTILE_STALL_CYCLES %0d, STALL_CYCLES %0d", target, futile, value));
      if (futile != int'(value)) begin
        fail($sformatf("line 0x%0h: FUTILE_STALL_CYCLES %0d after the abort, STALL_CYCLES %0d", target, futile, value));
      end
      if (futile < low || futile > high) begin
        fail($sformatf("line 0x%0h: FUTILE_STALL_CYCLES %0d, Nack accepted in cycle %0d, last DAT flit in cycle %0d, abort accepted in cycle %0d, bound %0d to %0d",
                       target, futile, nack_cycle, last_dat, abort_cycle < 0 ? cmd_accept_cycle : abort_cycle,
                       low, high));
      end
    end else begin
      command_expect(CmdCommit, CmdOk, 0, "commit");
      if (storing) begin
        drain_wait();
        load_expect(word_at(stored, 1), 1'b0, store_value, "stored word after the commit");
      end
    end
    check_quiet("stall end");
  endtask

  task automatic stall_end_test(string kind, string abort_at = "none");
    int    fills;
    int    fill_gap;
    int    beat_gap;
    int    nacks;
    string policy;
    if (!$value$plusargs("fills=%d", fills)) fills = 4;
    if (!$value$plusargs("policy=%s", policy)) policy = "wins";
    if (!$value$plusargs("fill_gap=%d", fill_gap)) fill_gap = 0;
    if (!$value$plusargs("beat_gap=%d", beat_gap)) beat_gap = 0;
    if (!$value$plusargs("nacks=%d", nacks)) nacks = 1;
    if (fills < 0 || fills > int'(StallMaxFills) || nacks < 1) begin
      fail($sformatf("+fills=%0d outside 0 to %0d or +nacks=%0d below 1", fills, StallMaxFills, nacks));
      return;
    end
    stall_end_round(kind, fills, policy == "chain", abort_at, fill_gap, beat_gap, nacks);
  endtask
