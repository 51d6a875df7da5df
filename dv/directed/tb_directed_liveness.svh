// =============================================================================
// tb_directed_liveness.svh : forward-progress tests under legal home traffic
// =============================================================================

  // ===========================================================================
  // Clean-copy push under a stream of Nacked forwards
  // ===========================================================================

  int unsigned push_starts;
  int unsigned push_accepts;
  int unsigned push_cleans;

`ifndef BFT_TB_NETLIST
  always @(posedge clk) begin
    if (rst_n && u_dut.u_l1_pipe.u_drain.push_start) begin
      push_starts++;
    end
    if (rst_n && u_dut.u_l1_pipe.u_drain.push_answer
        && u_dut.u_l1_pipe.u_drain.l2_l1_push_rsp_i.accepted) begin
      push_accepts++;
    end
    if (rst_n && u_dut.u_l1_pipe.u_drain.clean_valid_o) begin
      push_cleans++;
    end
  end
`endif

  // Requesters of lower rank than this core retry a line that this core has
  // read. The home has several of them queued, so it sends the next FwdGetX a
  // few cycles after each Nack. Every Nack act reaches the line while the
  // transactional store to it pushes its clean copy. With +random_gap the gap
  // is drawn from 0 to +snoop_gap cycles.
  task automatic live_push_nack_stream();
    line_addr_t line      = line_at(30, 3);
    word_t      committed = 64'h5151_0000_0000_0001;
    word_t      written   = 64'h5252_0000_0000_0002;
    int         gap       = 2;
    bit         jitter    = $test$plusargs("random_gap");
    int         limit     = 4000;
    int         waited    = 0;
    int         nacks     = 0;
    bit         stream_on = 1'b1;
    bit         answered  = 1'b0;
    cmd_rsp_t   rsp;

    void'($value$plusargs("snoop_gap=%d", gap));

    // Line held M with W clear and then read by the transaction
    store(word_at(line, 0), committed, 1'b0);
    drain_wait();
    command_expect(CmdBegin, CmdOk, 1, "begin");
    load_expect(word_at(line, 1), 1'b1, word_of(memory_of(line), 1), "transactional load");

    fork
      begin : stream
        message_t answer;
        int       latency;
        int       round = 0;
        while (stream_on) begin
          core_id_t requester = core_id_t'(HigherId + (round % 4));
          level_t   level     = (round < 4) ? level_t'('0) : lvl(31);
          snoop_and_answer(MsgFwdGetX, line, requester, level, 1'b1, answer, latency);
          // Data answers only once the transaction has ended, and the COMMIT
          // status then tells whether it committed
          if (answer.msg == MsgNack) begin
            nacks++;
          end else begin
            stream_on = 1'b0;
          end
          round++;
          tick(jitter ? $urandom_range(gap) : gap);
        end
      end
      begin : core
        store(word_at(line, 0), written, 1'b1);
        cmd_q.push_back('{op: CmdCommit, code: '0});
        while (cmd_rsp_q.size() == 0 && waited < limit) begin
          tick();
          waited++;
        end
        answered  = cmd_rsp_q.size() > 0;
        stream_on = 1'b0;
      end
    join

    note($sformatf("gap %0d: %0d Nacks, %0d pushes, %0d taken by the L2, %0d marked clean",
                   gap, nacks, push_starts, push_accepts, push_cleans));
    note($sformatf("COMMIT %s after %0d cycles", answered ? "answered" : "not answered", waited));
    if (!answered) begin
      hang($sformatf("COMMIT not answered within %0d cycles while its store pushed the line %0d times",
                     limit, push_starts));
    end
    rsp = cmd_rsp_q.pop_front();
    void'(cmd_rsp_cycle_q.pop_front());
    if (rsp.status != CmdOk) fail($sformatf("COMMIT answered %s", rsp.status.name()));
  endtask

  // ===========================================================================
  // CompAck of a fill behind a fill that waits for a PutAck
  // ===========================================================================

  // Every Put line is taken by another core whose transaction is still open at
  // the home, so the home holds each PutAck until that core's CompAck arrives.
  // That core waits in the same way for a PutAck of a line whose transaction
  // ends only with a CompAck of this core. The fill of an unrelated line, with
  // free ways in its L2 set, must still be installed and acknowledged.
  task automatic live_compack_waits_putack();
    line_addr_t other  = line_at(600, 3);
    int         limit  = 2000;
    int         waited = 0;
    int         id;
    bit         acked;

    own_old_lines(1'b0);
    start_new_misses(1'b0);
    foreach (wb_puts[i]) begin
      answer_without_putack(MsgFwdGetX, wb_old_index(wb_puts[i].addr), 1'b0, "Put line taken");
    end

    issue_load(0, word_at(other, 0), 1'b0, id);
    do begin
      tick();
      waited++;
      acked = compack_due.exists(other) && (compack_due[other] == 0);
    end while (!acked && waited < limit);

    note($sformatf("%0d PutAcks held, Data of line 0x%0h %s, load %s, CompAck %s after %0d cycles",
                   wb_puts.size(), other, compack_due.exists(other) ? "sent" : "not sent",
                   ld_done[0][id] ? "answered" : "not answered", acked ? "sent" : "not sent",
                   waited));
`ifndef BFT_TB_NETLIST
    note($sformatf("fill held for the pipeline: line 0x%0h, writeback entries free %0b",
                   u_dut.u_l2_mshr.l2m_l2p_fill_o.line, u_dut.u_l2_mshr.l2m_l2p_wb_ready_o));
`endif
    if (!acked) begin
      hang($sformatf("no CompAck for line 0x%0h within %0d cycles while %0d PutAcks are held",
                     other, limit, wb_puts.size()));
    end
    release_writebacks(1'b0);
    wait_new_lines();
    serve_scripted(100);
    check_quiet("CompAck behind a held fill");
  endtask
