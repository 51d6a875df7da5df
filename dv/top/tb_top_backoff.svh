// =============================================================================
// tb_top_backoff.svh : Nack retry timing and APB edge accesses
// =============================================================================

  // ===========================================================================
  // Backoff bounds written at the APB port
  // ===========================================================================

  localparam int unsigned BackoffMinReset = 4;
  localparam int unsigned BackoffMaxReset = 64;
  localparam int unsigned RetrySlack      = 32;
  localparam int unsigned NackApplyLimit  = 8;

  typedef struct {
    longint unsigned from;
    int unsigned     minimum;
    int unsigned     maximum;
  } bound_step_t;

  bound_step_t bound_steps[NumCores][$];

  // Lowest BACKOFF_MIN and highest effective BACKOFF_MAX in force in [first, last]
  function automatic void retry_limits(int core, longint unsigned first, longint unsigned last,
                                       output int unsigned low, output int unsigned high);
    low  = '1;
    high = 0;
    foreach (bound_steps[core][i]) begin
      automatic bound_step_t     step    = bound_steps[core][i];
      automatic longint unsigned through = (i + 1 < bound_steps[core].size())
                                           ? bound_steps[core][i + 1].from - 1 : '1;
      if (step.from > last || through < first) continue;
      if (step.minimum < low) low = step.minimum;
      if (step.minimum > high) high = step.minimum;
      if (step.maximum > high) high = step.maximum;
    end
  endfunction

  // ===========================================================================
  // Retry timing at the REQ port
  // ===========================================================================

  // A Nacked GetS waiting for its retry. The ports cannot tell an ownership
  // request from a drain miss, and a Nacked ownership request is dropped while
  // the drain may send its own request at once, so only GetS is timed.
  typedef struct {
    longint unsigned nacked;
    int unsigned     nacks;
    bit              busy;
    bit              aborted;
  } retry_wait_t;

  // A request sent before a restart may belong to an aborted transaction
  typedef struct {
    msg_e            msg;
    longint unsigned restarts;
  } retry_request_t;

  retry_wait_t     retry_waits[NumCores][line_addr_t];
  retry_request_t  retry_open[NumCores][line_addr_t];
  int unsigned     retry_nacks[NumCores][line_addr_t];
  longint unsigned retry_restarts[NumCores];

  int unsigned     retries_timed;
  int unsigned     retries_quiet;
  int unsigned     retries_aborted;
  int unsigned     retries_beyond_reset;
  int unsigned     retry_nacks_other;
  int unsigned     retry_nacks_filled;
  int unsigned     retry_nacks_most;
  longint unsigned retry_least = '1;
  longint unsigned retry_most;
  longint unsigned retry_most_quiet;

  function automatic void time_retry(int core, line_addr_t line);
    retry_wait_t     pending = retry_waits[core][line];
    longint unsigned delay   = cycle - pending.nacked;
    int unsigned     low;
    int unsigned     high;

    // An abort cancels the retry, and a later GetS may be a new miss
    if (pending.aborted) begin
      retries_aborted++;
      return;
    end
    retry_limits(core, pending.nacked, pending.nacked + NackApplyLimit, low, high);
    retries_timed++;
    if (delay < retry_least) retry_least = delay;
    if (delay > retry_most) retry_most = delay;
    if (pending.nacks > retry_nacks_most) retry_nacks_most = pending.nacks;
    if (delay < low) begin
      fail($sformatf("core %0d: GetS %h retried %0d cycles after its Nack of cycle %0d, BACKOFF_MIN is %0d",
                     core, line, delay, pending.nacked, low));
    end
    if (pending.busy) return;

    retries_quiet++;
    if (delay > retry_most_quiet) retry_most_quiet = delay;
    if (delay > BackoffMaxReset + RetrySlack) retries_beyond_reset++;
    if (delay > high + RetrySlack) begin
      fail($sformatf("core %0d: GetS %h retried %0d cycles after its Nack of cycle %0d with REQ ready and no other traffic, limit %0d",
                     core, line, delay, pending.nacked, high + RetrySlack));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        retry_waits[core].delete();
        retry_open[core].delete();
        retry_nacks[core].delete();
        retry_restarts[core] = 0;
        bound_steps[core].delete();
        bound_steps[core].push_back('{0, BackoffMinReset, BackoffMaxReset});
      end
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        automatic bit         req_fire = req_valid[core] && req_ready[core];
        automatic bit         dat_fire = dat_valid[core] && dat_ready[core];
        automatic line_addr_t req_line = req_flit[core].hdr.addr;
        automatic line_addr_t dat_line = dat_flit[core].hdr.addr;
        automatic bit         traffic  = req_fire || dat_fire
                                         || (snp_valid[core] && snp_ready[core])
                                         || (rsp_valid[core] && rsp_ready[core])
                                         || (ld_valid_core[core] & ld_ready_core[core]) != '0
                                         || (st_valid[core] && st_ready[core])
                                         || (cmd_valid[core] && cmd_ready[core]);

        // Bound writes apply to delays sampled from the next cycle
        if (psel[core] && penable[core] && pready[core] && pwrite[core] && !pslverr[core]
            && paddr[core] inside {RegBackoffMin, RegBackoffMax}) begin
          automatic bound_step_t step = bound_steps[core][$];
          step.from = cycle + 1;
          if (paddr[core] == RegBackoffMin) step.minimum = pwdata[core][15:0];
          else step.maximum = pwdata[core][15:0];
          bound_steps[core].push_back(step);
        end

        // Retry of a Nacked GetS
        if (req_fire && req_flit[core].hdr.msg == MsgGetS && retry_waits[core].exists(req_line)) begin
          time_retry(core, req_line);
          retry_waits[core].delete(req_line);
        end

        // Waiting retries see this cycle
        if (restart_valid[core]) retry_restarts[core]++;
        foreach (retry_waits[core][line]) begin
          if (restart_valid[core]) retry_waits[core][line].aborted = 1;
          if (traffic || !req_ready[core]) retry_waits[core][line].busy = 1;
        end

        // Open requests and their answers
        if (req_fire && req_flit[core].hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade}) begin
          retry_open[core][req_line] = '{req_flit[core].hdr.msg, retry_restarts[core]};
        end
        if (dat_fire && dat_flit[core].hdr.msg inside {MsgData, MsgGrant}) begin
          if (retry_waits[core].exists(dat_line)) begin
            retry_nacks_filled++;
            retry_waits[core].delete(dat_line);
          end
          retry_open[core].delete(dat_line);
          retry_nacks[core].delete(dat_line);
        end
        if (dat_fire && dat_flit[core].hdr.msg == MsgNack) begin
          if (retry_open[core].exists(dat_line) && retry_open[core][dat_line].msg == MsgGetS) begin
            retry_nacks[core][dat_line] = retry_nacks[core].exists(dat_line)
                                          ? retry_nacks[core][dat_line] + 1 : 1;
            retry_waits[core][dat_line] = '{cycle, retry_nacks[core][dat_line], 0,
                                            retry_open[core][dat_line].restarts != retry_restarts[core]};
          end else begin
            retry_nacks_other++;
          end
          retry_open[core].delete(dat_line);
        end
      end
    end
  end

  function automatic void report_retries(string name);
    $display("RESULT %s: %0d GetS retries timed, %0d of them with REQ ready and no other traffic, %0d after an abort not timed",
             name, retries_timed, retries_quiet, retries_aborted);
    $display("RESULT %s: retry %0d to %0d cycles after the Nack, %0d at most when quiet, %0d quiet retries above %0d cycles, up to %0d Nacks of one miss",
             name, (retries_timed == 0) ? 0 : retry_least, retry_most, retry_most_quiet,
             retries_beyond_reset, BackoffMaxReset + RetrySlack, retry_nacks_most);
    $display("RESULT %s: %0d Nacks of GetX or Upgrade not timed, %0d Nacked GetS filled before a retry",
             name, retry_nacks_other, retry_nacks_filled);
  endfunction

  final report_retries("retry timing");

  // ===========================================================================
  // APB transfers
  // ===========================================================================

  logic [NumCores-1:0] apb_edge_setup;
  int unsigned         apb_edge_live;
  int unsigned         apb_edge_transfers;
  int unsigned         apb_edge_unmapped;

  // Transfers whose setup phase follows the initialization take no wait state
  always @(posedge clk) begin
    if (!rst_n) begin
      apb_edge_setup = '0;
      apb_edge_live  = 0;
    end else begin
      apb_edge_live++;
      for (int core = 0; core < NumCores; core++) begin
        if (psel[core] && penable[core] && apb_edge_setup[core] && !pready[core]) begin
          fail($sformatf("subsystem %0d: APB %s %h waits in its access phase", core,
                         pwrite[core] ? "write" : "read", paddr[core]));
        end
        if (psel[core] && penable[core] && pready[core]) begin
          apb_edge_transfers++;
          if (!regs_of(core).decoded(paddr[core])) begin
            apb_edge_unmapped++;
            if (!pslverr[core] || prdata[core] != '0) begin
              fail($sformatf("subsystem %0d: APB %s %h outside the map: PSLVERR %0d data %h", core,
                             pwrite[core] ? "write" : "read", paddr[core], pslverr[core],
                             prdata[core]));
            end
          end else if (pslverr[core]) begin
            fail($sformatf("subsystem %0d: APB %s %h raises PSLVERR", core,
                           pwrite[core] ? "write" : "read", paddr[core]));
          end
        end
        apb_edge_setup[core] = psel[core] && !penable[core] && apb_edge_live > TbL2Sets + 18;
      end
    end
  end

  // ===========================================================================
  // Nacked reads of a held write set
  // ===========================================================================

  function automatic line_addr_t backoff_line(int unsigned n);
    return line_addr_t'('h6000 + n);
  endfunction

  // Core 0 holds a transaction with W set on a few lines, and the requesters
  // read another word of them in transactions of their own. Core 0 has the
  // lowest ID, so it Nacks every FwdGetS until its commit.
  function automatic void hold_write_set(int unsigned lines, int unsigned hold);
    push_cmd(0, CmdBegin);
    for (int n = 0; n < lines; n++) begin
      push_store(0, {backoff_line(n), 3'd0}, word_t'(64'hBAC0_0000 + n), '1, 1'b1);
    end
    push_wait(0);
    push_idle(0, hold);
    push_cmd(0, CmdCommit);
  endfunction

  function automatic void read_write_set(int core, int unsigned lines);
    txn_body_t body;
    step_t     step = '{StepRead, {backoff_line(core % lines), 3'd1}, 0, '0};
    body.push_back(step);
    push_txn(core, add_txn(body));
  endfunction

  task automatic nack_rounds(int unsigned lines, int unsigned hold, int unsigned requesters);
    int unsigned commits = core_of(0).commits;
    hold_write_set(lines, hold);
    wait_cycles(300);
    for (int core = 1; core <= requesters; core++) read_write_set(core, lines);
    wait_idle();
    if (core_of(0).commits != commits + 1) fail("nack rounds: the transaction of core 0 did not commit");
  endtask

  task automatic set_backoff(int unsigned minimum, int unsigned maximum);
    for (int core = 0; core < NumCores; core++) begin
      push_apb_write(core, RegBackoffMin, word_t'(minimum));
      push_apb_write(core, RegBackoffMax, word_t'(maximum));
      push_apb_read(core, RegBackoffMin);
      push_apb_read(core, RegBackoffMax);
    end
    wait_idle();
  endtask

  task automatic test_backoff(string name, int unsigned minimum, int unsigned maximum,
                              int unsigned hold);
    word_t       final_memory[word_addr_t];
    int unsigned timed  = retries_timed;
    int unsigned quiet  = retries_quiet;
    int unsigned beyond = retries_beyond_reset;

    stall_pct_net = 0;
    set_backoff(minimum, maximum);
    nack_rounds(4, hold, NumCores - 1);
    void'(check_serializable(final_memory));
    check_final_memory(final_memory);

    report_retries(name);
    if (retries_timed == timed) fail($sformatf("%s: no retry was timed", name));
    if (retries_quiet == quiet) fail($sformatf("%s: no retry had REQ ready and no other traffic", name));

    // A delay drawn from the whole span shows the written maximum in use
    if (maximum > minimum && minimum + (maximum - minimum) / 2 > BackoffMaxReset + RetrySlack
        && retries_beyond_reset == beyond) begin
      fail($sformatf("%s: no quiet retry took more than %0d cycles with BACKOFF_MAX at %0d", name,
                     BackoffMaxReset + RetrySlack, maximum));
    end
    for (int core = 0; core < NumCores; core++) check_counters(core);
    wait_idle();
  endtask

  // Random traffic with the bounds of +backoff_min and +backoff_max, behind
  // one round of Nacked reads of the write set of core 0
  task automatic test_backoff_random();
    word_t       final_memory[word_addr_t];
    int unsigned minimum;
    int unsigned maximum;

    if (!$value$plusargs("backoff_min=%d", minimum) || !$value$plusargs("backoff_max=%d", maximum)) begin
      fail("backoff_random: +backoff_min and +backoff_max are needed");
      return;
    end
    set_backoff(minimum, maximum);
    hold_write_set(4, 1500);
    for (int core = 1; core < NumCores; core++) begin
      push_idle(core, 300);
      read_write_set(core, 4);
    end
    random_traffic(60, 56);
    wait_idle();
    void'(check_serializable(final_memory));
    check_final_memory(final_memory);
    report_retries("backoff_random");
    if (retries_timed == 0) fail("backoff_random: no retry was timed");
    for (int core = 0; core < NumCores; core++) check_counters(core);
    wait_idle();
  endtask

  // ===========================================================================
  // APB accesses outside the map
  // ===========================================================================

  task automatic test_apb_edges();
    int unsigned mapped[$] = '{RegCtrl, RegInitLevel, RegBackoffMin, RegBackoffMax, RegStatus,
                               RegLastAbort, RegCommits, RegNacksSent, RegNacksRecv, RegRetries,
                               RegStall, RegFutile, RegDropped, RegSigInserts, RegSigConflict};
    int unsigned holes[$]  = '{'h018, 'h01C, 'h020, 'h0FC, 'h124, 'h128, 'h12C, 'h150, 'h154,
                               'h200, 'h400, 'h408, 'h500, 'h800, 'h808, 'h900, 'hD00, 'hD34,
                               'hFFC, 'hFFF};
    int unsigned cores     = 4;
    int unsigned unmapped;
    int unsigned expected;

    for (int cause = 1; cause < NumCauses; cause++) mapped.push_back(RegAborts + 4 * (cause - 1));

    // Counters away from zero, and configuration away from its reset values
    nack_rounds(2, 600, cores - 1);
    for (int core = 0; core < cores; core++) begin
      push_cmd(core, CmdBegin);
      push_cmd(core, CmdAbort, sw_code_t'(8'h5C + core));
      push_idle(core, 60);
      push_store(core, private_word(core, 5), unique_data(core, 1), '1, 1'b1);
      push_wait(core);
      push_apb_write(core, RegInitLevel, word_t'(6'h15));
      push_apb_write(core, RegBackoffMin, word_t'(16'h0123));
      push_apb_write(core, RegBackoffMax, word_t'(16'h0456));
    end
    wait_idle();
    for (int core = 0; core < cores; core++) begin
      if (core_of(core).commits == 0 || core_of(core).aborts[CauseExplicit] == 0
          || core_of(core).dropped_stores == 0) begin
        fail($sformatf("apb_edges: core %0d has a zero commit, explicit abort or dropped store count",
                       core));
      end
    end
    if (cru_of(0).nacks_sent == 0) fail("apb_edges: core 0 sent no Nack");
    $display("RESULT apb_edges: before the edge accesses core 0 sent %0d Nacks, core 1 received %0d to %0d and retried %0d to %0d",
             cru_of(0).nacks_sent, cru_of(1).nacks_received.low, cru_of(1).nacks_received.high,
             cru_of(1).retries.low, cru_of(1).retries.high);

    // Misaligned offsets of every register, then holes and aliases of the 12-bit address.
    // CTRL is written with zero and the others with ones, so a write taken shows.
    unmapped = apb_edge_unmapped;
    for (int core = 0; core < cores; core++) begin
      foreach (mapped[i]) begin
        for (int offset = 1; offset < 4; offset++) begin
          push_apb_read(core, mapped[i] + offset);
          push_apb_write(core, mapped[i] + offset, (mapped[i] == RegCtrl) ? '0 : word_t'(32'hFFFF_FFFF));
        end
      end
      foreach (holes[i]) begin
        push_apb_read(core, holes[i]);
        push_apb_write(core, holes[i], word_t'(32'hFFFF_FFFF));
      end
      push_apb_write(core, RegStatus, word_t'(32'hFFFF_FFFF));
      push_apb_write(core, RegLastAbort, word_t'(32'hFFFF_FFFF));
    end
    wait_idle();
    expected = cores * 2 * (3 * mapped.size() + holes.size());
    if (apb_edge_unmapped - unmapped != expected) begin
      fail($sformatf("apb_edges: %0d transfers outside the map seen, %0d sent",
                     apb_edge_unmapped - unmapped, expected));
    end

    // Every register as it was
    for (int core = 0; core < cores; core++) begin
      push_apb_read(core, RegCtrl);
      push_apb_read(core, RegInitLevel);
      push_apb_read(core, RegBackoffMin);
      push_apb_read(core, RegBackoffMax);
      push_apb_read(core, RegLastAbort);
      check_counters(core);
    end
    wait_idle();
    $display("RESULT apb_edges: %0d transfers outside the map on %0d cores, %0d APB transfers checked in all",
             expected, cores, apb_edge_transfers);
  endtask
