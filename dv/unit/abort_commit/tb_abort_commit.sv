// =============================================================================
// tb_abort_commit.sv : abort and commit engine with the CRU
// =============================================================================

module tb_abort_commit;
  import bft_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned CommitBudget   = 3;
  localparam int unsigned RestartBudget  = 24;
  localparam core_id_t    OwnId          = 6'd4;

  // ===========================================================================
  // DUT: engine and conflict resolution unit
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  cfg_t         cfg;

  logic         begin_valid;
  logic         begin_ready;
  logic         decide_valid;
  logic         decide_ready;
  decide_req_t  decide_req;
  decide_rsp_t  decide_rsp;
  logic         nack_valid;
  logic         nack_ready;
  nack_info_t   nack_info;
  logic         l1m_stalled;

  logic         commit_valid;
  logic         commit_ready;
  logic         done_valid;
  logic         done_ok;
  logic         abort_req_valid;
  logic         abort_req_ready;
  abort_req_t   abort_req;
  logic         notice_valid;
  abort_req_t   notice;
  logic         restart_valid;
  logic         restart_done;
  logic         l1_capacity;
  logic         l2_capacity;
  logic         sb_tx_empty;
  logic         l1m_tx_pending;
  logic         l2m_tx_pending;
  logic         l1m_fills_pending;
  logic         l2m_fills_pending;
  logic         sb_own_pending;

  logic         cru_commit_valid;
  logic         cru_commit_ready;
  logic         cru_abort_valid;
  logic         cru_abort_ready;
  abort_cause_e cru_abort_cause;
  logic         end_valid;
  tx_end_t      end_info;
  tx_state_t    tx_state;
  gang_t        gang;
  logic         count_commit;
  logic         count_abort;
  abort_cause_e count_cause;
  logic         nack_sent;
  logic         nack_received;

  bft_cru u_cru (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .core_id_i               (OwnId),
    .cfg_i                   (cfg),
    .cp_cru_begin_valid_i    (begin_valid),
    .cru_cp_begin_ready_o    (begin_ready),
    .snp_cru_decide_valid_i  (decide_valid),
    .cru_snp_decide_ready_o  (decide_ready),
    .snp_cru_decide_i        (decide_req),
    .cru_snp_decide_o        (decide_rsp),
    .l2m_cru_nack_valid_i    (nack_valid),
    .cru_l2m_nack_ready_o    (nack_ready),
    .l2m_cru_nack_i          (nack_info),
    .l2m_cru_nack_pending_i  (1'b0),
    .l1m_cru_stalled_i       (l1m_stalled),
    .ac_cru_commit_valid_i   (cru_commit_valid),
    .cru_ac_commit_ready_o   (cru_commit_ready),
    .ac_cru_abort_valid_i    (cru_abort_valid),
    .cru_ac_abort_ready_o    (cru_abort_ready),
    .ac_cru_abort_cause_i    (cru_abort_cause),
    .cru_ac_end_valid_o      (end_valid),
    .cru_ac_end_o            (end_info),
    .tx_state_o              (tx_state),
    .cru_apb_nack_sent_o     (nack_sent),
    .cru_apb_nack_received_o (nack_received)
  );

  bft_abort_commit u_dut (
    .clk_i                     (clk),
    .rst_ni                    (rst_n),
    .cp_ac_commit_valid_i      (commit_valid),
    .ac_cp_commit_ready_o      (commit_ready),
    .ac_cp_commit_done_valid_o (done_valid),
    .ac_cp_commit_done_ok_o    (done_ok),
    .cp_ac_abort_valid_i       (abort_req_valid),
    .ac_cp_abort_ready_o       (abort_req_ready),
    .cp_ac_abort_i             (abort_req),
    .ac_cp_abort_valid_o       (notice_valid),
    .ac_cp_abort_o             (notice),
    .ac_cp_restart_valid_o     (restart_valid),
    .cp_ac_restart_done_i      (restart_done),
    .l1_ac_capacity_i          (l1_capacity),
    .l2_ac_capacity_i          (l2_capacity),
    .sb_ac_tx_empty_i          (sb_tx_empty),
    .l1m_ac_tx_pending_i       (l1m_tx_pending),
    .l2m_ac_tx_pending_i       (l2m_tx_pending),
    .l1m_ac_fills_pending_i    (l1m_fills_pending),
    .l2m_ac_fills_pending_i    (l2m_fills_pending),
    .sb_ac_own_pending_i       (sb_own_pending),
    .ac_cru_commit_valid_o     (cru_commit_valid),
    .cru_ac_commit_ready_i     (cru_commit_ready),
    .ac_cru_abort_valid_o      (cru_abort_valid),
    .cru_ac_abort_ready_i      (cru_abort_ready),
    .ac_cru_abort_cause_o      (cru_abort_cause),
    .cru_ac_end_valid_i        (end_valid),
    .cru_ac_end_i              (end_info),
    .tx_state_i                (tx_state),
    .ac_gang_o                 (gang),
    .ac_apb_commit_o           (count_commit),
    .ac_apb_abort_o            (count_abort),
    .ac_apb_abort_cause_o      (count_cause)
  );

  // ===========================================================================
  // Clock, watchdog, bookkeeping
  // ===========================================================================

  int unsigned cycle;
  int unsigned errors;
  int unsigned seed;
  int unsigned random_ops;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
    end
  end

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // Event log, sampled at the falling edge once inputs and outputs are settled
  int unsigned  notices;
  abort_req_t   last_notice;
  int unsigned  last_notice_cycle;
  int unsigned  dones;
  logic         last_done_ok;
  int unsigned  last_done_cycle;
  int unsigned  commit_points;
  int unsigned  last_commit_point;

  always @(negedge clk) begin
    if (rst_n) begin
      if (notice_valid) begin
        notices++;
        last_notice       = notice;
        last_notice_cycle = cycle;
        check(gang.abort_clear && count_abort && count_cause == notice.cause,
              "abort notice without gang pulse and count");
      end
      if (done_valid) begin
        dones++;
        last_done_ok    = done_ok;
        last_done_cycle = cycle;
      end
      if (gang.commit_clear) begin
        commit_points++;
        last_commit_point = cycle;
        check(count_commit, "commit point not counted");
      end
    end
  end

  // Core-side restart acceptance with a random delay
  logic restart_accept_random;
  logic restart_hold;

  always @(posedge clk) begin
    #2;
    restart_accept_random = ($urandom % 3) == 0;
  end

  assign restart_done = restart_valid && (restart_accept_random && !restart_hold);

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  task automatic idle_inputs();
    begin_valid       = 1'b0;
    decide_valid      = 1'b0;
    decide_req        = '0;
    nack_valid        = 1'b0;
    nack_info         = '0;
    l1m_stalled       = 1'b0;
    commit_valid      = 1'b0;
    abort_req_valid   = 1'b0;
    abort_req         = '0;
    l1_capacity       = 1'b0;
    l2_capacity       = 1'b0;
    sb_tx_empty       = 1'b1;
    l1m_tx_pending    = 1'b0;
    l2m_tx_pending    = 1'b0;
    l1m_fills_pending = 1'b0;
    l2m_fills_pending = 1'b0;
    sb_own_pending    = 1'b0;
    restart_hold      = 1'b1;
  endtask

  task automatic step(input int unsigned count = 1);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle_inputs();
    step(3);
    check(!commit_ready && !abort_req_ready && !restart_valid && !done_valid,
          "ready or restart during reset");
    rst_n = 1'b1;
    step(1);
  endtask

  task automatic start_tx();
    begin_valid = 1'b1;
    while (!begin_ready) step();
    step();
    begin_valid = 1'b0;
    check(tx_state.active, "begin did not start a transaction");
  endtask

  // Waits for the restart permission, counting from the given cycle
  task automatic finish_restart(input int unsigned from_cycle, input string what);
    int unsigned waited;
    waited = 0;
    while (!restart_valid && waited < 100) begin
      step();
      waited++;
    end
    check(restart_valid, {what, ": no restart"});
    check(cycle - from_cycle <= RestartBudget,
          $sformatf("%s: restart %0d cycles after the last fill", what, cycle - from_cycle));
    restart_hold = 1'b0;
    while (restart_valid) step();
    restart_hold = 1'b1;
  endtask

  // Commit once drained; returns the cycles from acceptance to response
  task automatic commit_request(output int unsigned accept_cycle);
    commit_valid = 1'b1;
    #1;
    while (!commit_ready) begin
      step();
    end
    accept_cycle = cycle;
    step();
    commit_valid = 1'b0;
  endtask

  task automatic wait_done(input int unsigned limit, input string what);
    int unsigned start;
    int unsigned previous;
    start  = cycle;
    previous = dones;
    while (dones == previous && cycle - start < limit) step();
    check(dones == previous + 1, {what, ": COMMIT not answered"});
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  task automatic test_commit_drained();
    int unsigned accept_cycle;
    epoch_t      epoch;
    start_tx();
    epoch = tx_state.epoch;
    commit_request(accept_cycle);
    wait_done(10, "drained commit");
    check(last_done_ok, "drained commit answered aborted");
    check(last_commit_point == accept_cycle, "commit point not in the acceptance cycle");
    check(last_done_cycle - accept_cycle <= CommitBudget,
          $sformatf("commit answered after %0d cycles", last_done_cycle - accept_cycle));
    check(!tx_state.active && tx_state.epoch == epoch + 1'b1, "state after commit");
    step(2);
    check(dones == 1 || last_done_cycle != cycle, "COMMIT answered twice");
  endtask

  task automatic test_commit_held(input int which);
    int unsigned accept_cycle;
    int unsigned previous;
    int unsigned release_cycle;
    start_tx();
    case (which)
      0: sb_tx_empty = 1'b0;
      1: l1m_tx_pending = 1'b1;
      default: l2m_tx_pending = 1'b1;
    endcase
    previous = dones;
    commit_request(accept_cycle);
    repeat (10) begin
      check(!cru_commit_valid && !gang.commit_clear, "commit applied while work is pending");
      step();
    end
    check(dones == previous && tx_state.active, "commit answered while work is pending");
    release_cycle = cycle;
    sb_tx_empty    = 1'b1;
    l1m_tx_pending = 1'b0;
    l2m_tx_pending = 1'b0;
    wait_done(10, "held commit");
    check(last_done_ok, "held commit answered aborted");
    check(last_commit_point == release_cycle, "held commit not applied once drained");
    check(last_done_cycle - release_cycle <= CommitBudget, "held commit response late");
  endtask

  // A snoop decision and a commit in one cycle: the decision goes first
  task automatic test_commit_vs_snoop(input bit conflict);
    int unsigned accept_cycle;
    int unsigned before_notices;
    start_tx();
    before_notices         = notices;
    decide_valid           = 1'b1;
    decide_req.conflict    = conflict;
    decide_req.req_tx      = 1'b1;
    decide_req.req_core_id = 6'd1;
    decide_req.req_level   = '0;
    commit_request(accept_cycle);
    decide_valid = 1'b0;
    wait_done(10, "commit against snoop");
    if (conflict) begin
      check(!last_done_ok, "commit after a same-cycle snoop abort answered OK");
      check(notices == before_notices + 1 && last_notice.cause == CauseConflictTx
            && last_notice_cycle == accept_cycle, "snoop abort notice");
      finish_restart(last_notice_cycle, "snoop abort");
    end else begin
      check(last_done_ok, "commit after a non-conflicting decision answered aborted");
      check(last_commit_point == accept_cycle + 1, "commit not applied the cycle after");
    end
  endtask

  // Fills of the aborted epoch in the L1 MSHRs, requests in the L2 MSHRs, or
  // an ownership request in the store buffer output (source 0, 1 and 2)
  task automatic test_abort_fills(input int unsigned fill_cycles, input int unsigned code,
                                  input int unsigned source);
    int unsigned before_notices;
    int unsigned last_fill;
    start_tx();
    before_notices    = notices;
    l1m_fills_pending = (fill_cycles != 0) && (source == 0);
    l2m_fills_pending = (fill_cycles != 0) && (source == 1);
    sb_own_pending    = (fill_cycles != 0) && (source == 2);
    abort_req_valid = 1'b1;
    abort_req       = '{cause: CauseExplicit, code: sw_code_t'(code)};
    #1;
    while (!abort_req_ready) step();
    step();
    abort_req_valid = 1'b0;
    while (notices == before_notices) step();
    check(last_notice.cause == CauseExplicit && last_notice.code == sw_code_t'(code),
          "explicit abort notice");
    check(!tx_state.active, "explicit abort did not end the transaction");
    last_fill = last_notice_cycle;
    if (fill_cycles != 0) begin
      repeat (fill_cycles) begin
        check(!restart_valid, "restart while a fill of the aborted epoch is pending");
        step();
      end
      l1m_fills_pending = 1'b0;
      l2m_fills_pending = 1'b0;
      sb_own_pending    = 1'b0;
      last_fill         = cycle;
    end
    finish_restart(last_fill, "abort with fills");
  endtask

  task automatic test_nesting();
    int unsigned before_notices;
    start_tx();
    before_notices  = notices;
    abort_req_valid = 1'b1;
    abort_req       = '{cause: CauseNesting, code: 8'hA5};
    #1;
    while (!abort_req_ready) step();
    step();
    abort_req_valid = 1'b0;
    while (notices == before_notices) step();
    check(last_notice.cause == CauseNesting && last_notice.code == '0, "nesting abort notice");
    finish_restart(last_notice_cycle, "nesting abort");
  endtask

  // One abort per capacity episode, none outside a transaction
  task automatic test_capacity(input bit level2);
    int unsigned before_notices;
    before_notices = notices;
    if (level2) l2_capacity = 1'b1;
    else l1_capacity = 1'b1;
    step(6);
    check(notices == before_notices, "capacity abort outside a transaction");
    l1_capacity = 1'b0;
    l2_capacity = 1'b0;
    step();

    start_tx();
    before_notices = notices;
    if (level2) l2_capacity = 1'b1;
    else l1_capacity = 1'b1;
    step(12);
    check(notices == before_notices + 1, "capacity episode did not abort exactly once");
    check(last_notice.cause == (level2 ? CauseL2Capacity : CauseL1Capacity)
          && last_notice.code == '0, "capacity abort cause");
    l1_capacity = 1'b0;
    l2_capacity = 1'b0;
    finish_restart(last_notice_cycle, "capacity abort");
  endtask

  // An explicit abort waiting behind a snoop abort is withdrawn
  task automatic test_abort_withdrawn();
    int unsigned before_notices;
    start_tx();
    before_notices         = notices;
    decide_valid           = 1'b1;
    decide_req.conflict    = 1'b0;
    decide_req.req_tx      = 1'b1;
    decide_req.req_core_id = 6'd1;
    abort_req_valid        = 1'b1;
    abort_req              = '{cause: CauseExplicit, code: 8'h11};
    step();
    abort_req_valid = 1'b0;
    step(2);
    check(cru_abort_valid, "explicit abort not waiting behind decisions");
    decide_req.conflict = 1'b1;
    step();
    decide_valid = 1'b0;
    step(3);
    check(notices == before_notices + 1 && last_notice.cause == CauseConflictTx,
          "withdrawn abort applied");
    check(!cru_abort_valid, "abort request not withdrawn");
    finish_restart(last_notice_cycle, "withdrawn abort");
    start_tx();
    step(4);
    check(tx_state.active, "withdrawn abort hit the next transaction");
    abort_req_valid = 1'b1;
    abort_req       = '{cause: CauseExplicit, code: 8'h22};
    step();
    abort_req_valid = 1'b0;
    step(3);
    finish_restart(last_notice_cycle, "cleanup abort");
  endtask

  // ===========================================================================
  // Random traffic with backpressure and resets
  // ===========================================================================

  int unsigned open_commits;
  logic        in_window;

  int unsigned window_start;
  int unsigned window_aborts;
  int unsigned window_restarts;

  // Restart window, as the core port keeps it: no BEGIN until the handshake.
  // The restart must come within the budget of the abort or the last fill.
  always @(negedge clk) begin
    if (!rst_n) begin
      in_window       <= 1'b0;
      window_aborts   <= 0;
      window_restarts <= 0;
    end else begin
      if (notice_valid) begin
        check(!in_window, "abort inside the restart window");
        in_window     <= 1'b1;
        window_start  <= cycle;
        window_aborts <= window_aborts + 1;
      end else if (restart_valid && restart_done) begin
        in_window       <= 1'b0;
        window_restarts <= window_restarts + 1;
      end
      if (in_window && (l1m_fills_pending || l2m_fills_pending || sb_own_pending) && !restart_valid) begin
        window_start <= cycle;
      end
      if (in_window && !restart_valid && (cycle - window_start > RestartBudget)) begin
        check(1'b0, "restart later than its budget");
      end
      if (restart_valid) begin
        check(in_window, "restart outside the restart window");
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      open_commits <= 0;
    end else begin
      if (commit_valid && commit_ready && !done_valid) open_commits <= open_commits + 1;
      if (done_valid && !(commit_valid && commit_ready)) open_commits <= open_commits - 1;
      if (done_valid) check(open_commits != 0 || (commit_valid && commit_ready),
                            "COMMIT answered without a request");
    end
  end

  task automatic test_random(input int unsigned ops);
    int unsigned op;
    for (op = 0; op < ops; op++) begin
      step();
      if (op % 997 == 500) begin
        rst_n = 1'b0;
        idle_inputs();
        step();
        rst_n = 1'b1;
        continue;
      end
      begin_valid  = !tx_state.active && !in_window && ($urandom % 4 == 0);
      decide_valid = ($urandom % 6) == 0;
      decide_req   = '{conflict: ($urandom % 2) == 0, req_tx: ($urandom % 4) != 0,
                       req_core_id: core_id_t'($urandom), req_level: level_t'($urandom)};
      nack_valid   = ($urandom % 10) == 0;
      nack_info    = '{nacker_id: core_id_t'($urandom), nacker_level: level_t'($urandom),
                       sent_level: level_t'($urandom), tx: 1'b1, epoch: tx_state.epoch};
      l1m_stalled  = ($urandom % 3) == 0;
      if (!commit_valid || commit_ready) begin
        commit_valid = tx_state.active && (open_commits == 0) && ($urandom % 8 == 0);
      end
      if (!abort_req_valid || abort_req_ready) begin
        abort_req_valid = tx_state.active && ($urandom % 40 == 0);
        abort_req       = '{cause: CauseExplicit, code: sw_code_t'($urandom)};
      end
      l1_capacity       = ($urandom % 30) == 0 ? !l1_capacity : l1_capacity;
      l2_capacity       = ($urandom % 30) == 0 ? !l2_capacity : l2_capacity;
      sb_tx_empty       = ($urandom % 4) != 0;
      l1m_tx_pending    = ($urandom % 5) == 0;
      l2m_tx_pending    = ($urandom % 5) == 0;
      l1m_fills_pending = ($urandom % 3) == 0;
      l2m_fills_pending = ($urandom % 4) == 0;
      sb_own_pending    = ($urandom % 6) == 0;
      restart_hold      = ($urandom % 2) == 0;
      cfg.chain_policy = ($urandom % 4) != 0;
    end
    step();
    idle_inputs();
    restart_hold = 1'b0;
    step(40);
    check(!in_window && window_aborts == window_restarts,
          $sformatf("%0d aborts but %0d restarts", window_aborts, window_restarts));
    restart_hold = 1'b1;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", random_ops)) random_ops = 20000;
    void'($urandom(seed));
    cycle        = 0;
    errors       = 0;
    notices      = 0;
    dones        = 0;
    cfg          = '0;
    cfg.chain_policy = 1'b1;
    cfg.init_level   = 6'd32;
    do_reset();

    test_commit_drained();
    for (int which = 0; which < 3; which++) test_commit_held(which);
    test_commit_vs_snoop(1'b1);
    test_commit_vs_snoop(1'b0);
    test_abort_fills(0, 8'h5A, 0);
    test_abort_fills(1, 8'h01, 0);
    test_abort_fills(37, 8'hC3, 0);
    test_abort_fills(1, 8'h02, 1);
    test_abort_fills(300, 8'h3C, 1);
    test_abort_fills(1, 8'h03, 2);
    test_abort_fills(120, 8'h4B, 2);
    test_nesting();
    test_capacity(1'b0);
    test_capacity(1'b1);
    test_abort_withdrawn();

    // First cycle after a reset: a BEGIN and a COMMIT are taken at once
    do_reset();
    test_commit_drained();

    test_random(random_ops);

    $display("commit points %0d, aborts %0d, COMMIT answers %0d", commit_points, notices, dones);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
    $finish;
  end

endmodule
