// =============================================================================
// tb_directed_snooppick.svh : snoop update pass behind a lookup stream
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned PickSet         = 6;
  localparam int unsigned PickLines       = 6;
  localparam int unsigned PickVictimSlot  = 20;
  localparam int unsigned PickStreamHold  = 400;

  // The set takes one pass every two cycles under the stream, so 32 cycles
  // are twice the 8 lookup passes after which a waiting update goes first
  localparam int unsigned PickUpdateLimit = 32;

  // The load misses in the L1 and the L2 and waits at P0 twice, once as an L1
  // request and once as the fill of the answer. Each wait ends within 25 snoop
  // passes, one every two cycles, and 40 cycles cover the miss path and the
  // home round trip without the stream. The netlist build has no RTL package,
  // so the bound is written out.
  localparam int unsigned PickStarvePasses = 25;
  localparam int unsigned PickLoadLimit    = 2 * 2 * PickStarvePasses + 40;

  // ===========================================================================
  // Update pass of the watched line
  // ===========================================================================

  line_addr_t pick_line;
  bit         pick_watch;
  int         pick_entry;
  int         pick_ready;
  int         pick_issued;
  int         pick_passed;
  int         pick_peak;
  int         pick_held;

`ifndef BFT_TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && pick_watch) begin
      if ($countones(u_dut.u_snoop.valid_q) > pick_peak) begin
        pick_peak = $countones(u_dut.u_snoop.valid_q);
      end
      if (snp_valid && !snp_ready) pick_held++;
      if (pick_entry < 0) begin
        for (int entry = 0; entry < $bits(u_dut.u_snoop.valid_q); entry++) begin
          if (u_dut.u_snoop.valid_q[entry] && u_dut.u_snoop.update_q[entry]
              && (u_dut.u_snoop.req_q[entry].line == pick_line)) begin
            pick_entry = entry;
            pick_ready = cycle;
          end
        end
      end else if (pick_issued < 0) begin
        if (u_dut.u_snoop.update_fire[pick_entry]) begin
          pick_issued = cycle;
        end else if (u_dut.u_snoop.lookup_fire != '0) begin
          pick_passed++;
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Inv stream at one SNP every two cycles
  // ===========================================================================

  bit pick_stream_on;
  bit pick_stream_done;
  int pick_stream_first;
  int pick_stream_sent;
  int pick_stream_skips;
  int pick_late_skips;
  int pick_load_issued;
  int pick_victim_number;

  // Every stream Inv meets a read-set line from a requester without a level,
  // so it is answered Nack and changes nothing. One slot carries a plain Inv
  // of the victim line instead, which needs an L2 update pass.
  task automatic stream_nacked_invs(line_addr_t lines [PickLines], line_addr_t victim,
                                    level_t nack_level);
    bit open [PickLines];
    bit waiting = 1'b0;
    int slot = 0;
    int next = 0;
    int number;

    // Slots start at a clock edge, as every later one does
    foreach (open[k]) open[k] = 1'b0;
    tick();
    while (pick_stream_on || waiting) begin

      // Stream answers
      for (int i = rsp_q.size() - 1; i >= 0; i--) begin
        for (int k = 0; k < int'(PickLines); k++) begin
          if (rsp_q[i].addr == lines[k]) begin
            if (rsp_q[i].msg != MsgNack || rsp_q[i].level != nack_level) begin
              fail($sformatf("stream Inv answered %s, expected Nack level %s", msg_text(rsp_q[i]),
                             level_text(nack_level)));
            end
            open[k] = 1'b0;
            rsp_q.delete(i);
            break;
          end
        end
      end
      waiting = 1'b0;
      foreach (open[k]) waiting |= open[k];

      // Next slot
      if (pick_stream_on && (cycle % 2 == 0)) begin
        if (slot == int'(PickVictimSlot)) begin
          pick_victim_number = send_snp(MsgInv, victim, LowerId, '0, 1'b0);
          pick_stream_sent++;
        end else if (open[next]) begin
          if (pick_load_issued < 0) pick_stream_skips++;
          else pick_late_skips++;
        end else begin
          number = send_snp(MsgInv, lines[next], HigherId, '0, 1'b1);
          if (pick_stream_first < 0) pick_stream_first = number;
          open[next] = 1'b1;
          next = (next + 1) % int'(PickLines);
          pick_stream_sent++;
        end
        slot++;
      end
      tick();
    end
    pick_stream_done = 1'b1;
  endtask

  // ===========================================================================
  // Update of an Inv behind the stream
  // ===========================================================================

  // The stream lines and the victim share one L2 set, so the pipeline takes a
  // snoop pass of the set in every other cycle only, and the stream lookups
  // use each of them. The Inv of the victim line is answered Ack at once, and
  // its update pass must follow within PickUpdateLimit cycles while the stream
  // goes on. A load of the victim line after the answer must be served within
  // PickLoadLimit cycles, also while the stream goes on.
  task automatic snoop_update_behind_stream();
    line_addr_t lines [PickLines];
    line_addr_t victim = line_at(530, PickSet);
    level_t     nack_level = lvl(32);
    message_t   answer;
    int         number;
    int         accepted;
    int         answered;
    int         id;
    int         gaps;
    int         issued;
    word_t      data;
    ld_status_e status;

`ifdef BFT_TB_NETLIST
    fail("the update pass is read from the snoop handler, which a netlist does not keep");
    return;
`endif

    // Lines held S, the stream lines in the read set
    foreach (lines[k]) begin
      lines[k] = line_at(520 + k, PickSet);
      gets_state[lines[k]] = MesiS;
      fetch_line(lines[k], "stream line");
    end
    gets_state[victim] = MesiS;
    fetch_line(victim, "victim line");
    command_expect(CmdBegin, CmdOk, 1, "begin");
    foreach (lines[k]) begin
      load_expect(word_at(lines[k], 0), 1'b1, word_of(memory_of(lines[k]), 0), "read set");
    end

    // First Nack gives this core its level
    number = send_snp(MsgInv, lines[0], HigherId, '0, 1'b1);
    wait_snp_accepted(number, accepted);
    expect_rsp(lines[0], answer);
    if (answer.msg != MsgNack || answer.level != nack_level) begin
      fail($sformatf("first Inv answered %s, expected Nack level %s", msg_text(answer),
                     level_text(nack_level)));
    end
    if (restart_q.size() != 0) fail("abort before the stream");

    // Stream with the victim Inv in one of its slots
    pick_line          = victim;
    pick_entry         = -1;
    pick_ready         = -1;
    pick_issued        = -1;
    pick_passed        = 0;
    pick_peak          = 0;
    pick_held          = 0;
    pick_watch         = 1'b1;
    pick_stream_first  = -1;
    pick_stream_sent   = 0;
    pick_stream_skips  = 0;
    pick_late_skips    = 0;
    pick_load_issued   = -1;
    pick_victim_number = -1;
    pick_stream_done   = 1'b0;
    pick_stream_on     = 1'b1;
    fork
      stream_nacked_invs(lines, victim, nack_level);
    join_none
    while (pick_victim_number < 0) tick();
    expect_rsp(victim, answer);
    answered = answer.cycle;
    if (answer.msg != MsgAck) fail($sformatf("victim Inv answered %s", msg_text(answer)));
    home_after_snoop(answer, MsgInv);

    // Load of the victim line while the stream runs
    issue_load(0, word_at(victim, 0), 1'b0, id);
    issued = cycle;
    pick_load_issued = issued;
    while (cycle < answered + int'(PickStreamHold)) tick();
    note($sformatf("victim Ack in cycle %0d, update ready in %0d, issued in %0d after %0d lookup passes, load issued in %0d and %s, %0d entries at most, SNP held %0d cycles",
                   answered, pick_ready, pick_issued, pick_passed, issued,
                   ld_done[0][id] ? $sformatf("answered in %0d", ld_cycle[0][id]) : "not answered",
                   pick_peak, pick_held));

    // Load bound under the stream
    if (!ld_done[0][id]) begin
      fail($sformatf("load of the victim line not answered in %0d cycles of the stream, limit %0d",
                     cycle - issued, PickLoadLimit));
    end else if (ld_cycle[0][id] - issued > int'(PickLoadLimit)) begin
      fail($sformatf("load of the victim line answered %0d cycles after its issue, limit %0d",
                     ld_cycle[0][id] - issued, PickLoadLimit));
    end

    // Stream ends
    pick_stream_on = 1'b0;
    while (!pick_stream_done) tick();
    pick_watch = 1'b0;
    wait_load(0, id, data, status);
    if (status != LdOk || data != word_of(memory_of(victim), 0)) begin
      fail($sformatf("load of the victim line: %s 0x%0h", status.name(), data));
    end
    note($sformatf("stream of %0d SNP messages, %0d slots skipped, %0d after the load issue, load answered in cycle %0d",
                   pick_stream_sent, pick_stream_skips, pick_late_skips, ld_cycle[0][id]));

    // Stream cadence up to the load, after which held lookups slow the stream
    gaps = 0;
    for (int k = pick_stream_first + 1; k < pick_stream_first + pick_stream_sent; k++) begin
      if (snp_accept_q[k] > issued) break;
      if (snp_accept_q[k] - snp_accept_q[k - 1] != 2) begin
        note($sformatf("stream SNP %0d accepted %0d cycles after the one before", k,
                       snp_accept_q[k] - snp_accept_q[k - 1]));
        gaps++;
      end
    end
    if (gaps != 0 || pick_stream_skips != 0) begin
      fail($sformatf("stream not kept at one SNP every two cycles: %0d gaps, %0d slots skipped",
                     gaps, pick_stream_skips));
    end

    // Update bound
    if (pick_ready < 0) begin
      fail("the victim Inv never waited for an update pass");
    end else if (pick_issued < 0) begin
      fail($sformatf("update pass of the victim line not issued in %0d cycles of the stream, %0d lookup passes went first",
                     cycle - pick_ready, pick_passed));
    end else if (pick_issued - pick_ready > int'(PickUpdateLimit)) begin
      fail($sformatf("update pass of the victim line issued %0d cycles after it was ready, limit %0d",
                     pick_issued - pick_ready, PickUpdateLimit));
    end

    command_expect(CmdCommit, CmdOk, 0, "commit");
    check_quiet("update behind stream");
  endtask
