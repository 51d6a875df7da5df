// =============================================================================
// tb_cru_smoke.sv : directed smoke test of the conflict resolution unit
// =============================================================================

module tb_cru_smoke;
  import bft_pkg::*;

  localparam int unsigned WatchdogCycles = 2000;
  localparam core_id_t    OwnId          = 6'd5;

  // ===========================================================================
  // DUT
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
  logic         l2m_pending;
  logic         l1m_stalled;
  logic         commit_valid;
  logic         commit_ready;
  logic         abort_valid;
  logic         abort_ready;
  abort_cause_e abort_cause;
  logic         end_valid;
  tx_end_t      end_info;
  tx_state_t    tx_state;
  logic         nack_sent;
  logic         nack_received;

  bft_cru u_dut (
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
    .l2m_cru_nack_pending_i  (l2m_pending),
    .l1m_cru_stalled_i       (l1m_stalled),
    .ac_cru_commit_valid_i   (commit_valid),
    .cru_ac_commit_ready_o   (commit_ready),
    .ac_cru_abort_valid_i    (abort_valid),
    .cru_ac_abort_ready_o    (abort_ready),
    .ac_cru_abort_cause_i    (abort_cause),
    .cru_ac_end_valid_o      (end_valid),
    .cru_ac_end_o            (end_info),
    .tx_state_o              (tx_state),
    .cru_apb_nack_sent_o     (nack_sent),
    .cru_apb_nack_received_o (nack_received)
  );

  // ===========================================================================
  // Clock, watchdog, checks
  // ===========================================================================

  int unsigned cycle;
  int unsigned errors;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
    end
  end

  function automatic level_t lvl(int value);
    if (value < 0) begin
      return '0;
    end
    return '{valid: 1'b1, value: LevelWidth'(value)};
  endfunction

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic idle_inputs();
    begin_valid  = 1'b0;
    decide_valid = 1'b0;
    decide_req   = '0;
    nack_valid   = 1'b0;
    nack_info    = '0;
    commit_valid = 1'b0;
    abort_valid  = 1'b0;
    abort_cause  = CauseNone;
  endtask

  // ===========================================================================
  // Events
  // ===========================================================================

  task automatic start_tx(input bit chain, input int init_level);
    epoch_t epoch;
    epoch              = tx_state.epoch;
    l2m_pending        = 1'b0;
    cfg.chain_policy   = chain;
    cfg.init_level     = LevelWidth'(init_level);
    begin_valid        = 1'b1;
    #1;
    check(begin_ready, "begin not ready");
    @(posedge clk);
    #1;
    begin_valid = 1'b0;
    check(tx_state.active, "begin did not activate");
    check(!tx_state.level.valid, "level valid after begin");
    check(tx_state.epoch == epoch, "begin changed the epoch");
    check(tx_state.chain_policy == chain, "policy not latched");
  endtask

  // A snoop decision and its expected answer; expected level -1 means no level
  task automatic decide(input bit req_tx, input int req_id, input int req_level,
                        input bit exp_nack, input bit exp_abort, input abort_cause_e exp_cause,
                        input int exp_level, input string what);
    epoch_t epoch;
    epoch                  = tx_state.epoch;
    decide_valid           = 1'b1;
    decide_req.conflict    = 1'b1;
    decide_req.req_tx      = req_tx;
    decide_req.req_core_id = core_id_t'(req_id);
    decide_req.req_level   = lvl(req_level);
    #1;
    check(decide_rsp.nack == exp_nack, {what, ": nack"});
    check(decide_rsp.abort_self == exp_abort, {what, ": abort"});
    check(nack_sent == exp_nack, {what, ": nack counter pulse"});
    check(end_valid == exp_abort, {what, ": end"});
    if (exp_abort) begin
      check(end_info.kind == EndAbort && end_info.cause == exp_cause, {what, ": abort cause"});
    end
    if (exp_nack) begin
      check(decide_rsp.nack_level == lvl(exp_level), {what, ": Nack level"});
    end
    @(posedge clk);
    #1;
    decide_valid = 1'b0;
    if (exp_abort) begin
      check(!tx_state.active && tx_state.epoch == epoch + 1'b1, {what, ": state after abort"});
    end else begin
      check(tx_state.active, {what, ": still active"});
      check(tx_state.level == lvl(exp_level), {what, ": level after"});
    end
  endtask

  // The L2 MSHRs raise their hand-off stall at DAT intake, before the report
  // reaches the unit, and keep it after the Nack has been taken
  task automatic nack(input int nacker_id, input int nacker_level, input int sent_level,
                      input bit exp_abort, input abort_cause_e exp_cause, input int exp_level,
                      input string what);
    l2m_pending            = 1'b1;
    nack_valid             = 1'b1;
    nack_info.nacker_id    = core_id_t'(nacker_id);
    nack_info.nacker_level = lvl(nacker_level);
    nack_info.sent_level   = lvl(sent_level);
    nack_info.tx           = 1'b1;
    nack_info.epoch        = tx_state.epoch;
    #1;
    check(nack_ready, {what, ": Nack not ready"});
    check(nack_received, {what, ": received pulse"});
    check(end_valid == exp_abort, {what, ": end"});
    if (exp_abort) begin
      check(end_info.kind == EndAbort && end_info.cause == exp_cause, {what, ": abort cause"});
    end
    @(posedge clk);
    #1;
    nack_valid = 1'b0;
    if (exp_abort) begin
      check(!tx_state.active, {what, ": not aborted"});
    end else begin
      check(tx_state.active && tx_state.level == lvl(exp_level), {what, ": level after"});
      check(tx_state.stalled, {what, ": not stalled after Nack"});
    end
  endtask

  // A Nack of another epoch or of no transaction is taken and changes nothing
  task automatic stale_nack(input epoch_t epoch, input int nacker_level, input string what);
    tx_state_t saved;
    saved                  = tx_state;
    nack_valid             = 1'b1;
    nack_info.nacker_id    = core_id_t'(1);
    nack_info.nacker_level = lvl(nacker_level);
    nack_info.sent_level   = lvl(-1);
    nack_info.tx           = 1'b1;
    nack_info.epoch        = epoch;
    #1;
    check(nack_ready, {what, ": Nack not ready"});
    check(!nack_received, {what, ": counted"});
    check(!end_valid, {what, ": ended the transaction"});
    @(posedge clk);
    #1;
    nack_valid = 1'b0;
    check(tx_state == saved, {what, ": transaction state changed"});
  endtask

  task automatic handoff_done();
    l2m_pending = 1'b0;
    #1;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cycle  = 0;
    errors = 0;
    cfg    = '0;
    idle_inputs();
    l1m_stalled = 1'b0;
    l2m_pending = 1'b0;
    rst_n       = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    check(!begin_ready && !decide_ready && !nack_ready, "ready during reset");
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    check(!tx_state.active && !tx_state.level.valid && tx_state.epoch == '0, "reset state");

    // Receiver cases under the chain policy, initial level 32
    start_tx(1'b1, 32);
    decide(1, 9, -1, 1, 0, CauseNone, 32, "case 1 winner");
    decide(1, 9, 32, 1, 0, CauseNone, 33, "case 4 winner raises");
    decide(1, 9, -1, 1, 0, CauseNone, 33, "case 2");
    decide(1, 2, 33, 0, 1, CauseConflictTx, 0, "case 4 loser");

    start_tx(1'b1, 32);
    decide(1, 2, -1, 0, 1, CauseConflictTx, 0, "case 1 loser");

    start_tx(1'b1, 32);
    decide(1, 3, 7, 0, 1, CauseConflictTx, 0, "case 3b");

    // Requester side: enter below the Nacker, then receiver cases 3, 5 and 6
    start_tx(1'b1, 32);
    nack(1, 10, -1, 0, CauseNone, 9, "enter below stalled Nacker");
    decide(1, 9, -1, 1, 0, CauseNone, 9, "case 3");
    decide(1, 9, 9, 1, 0, CauseNone, 9, "case 5 winner");
    decide(1, 0, 4, 1, 0, CauseNone, 9, "case 6 winner");
    decide(1, 63, 9, 1, 0, CauseNone, 9, "case 5 winner, high id");
    decide(1, 3, 9, 0, 1, CauseConflictTx, 0, "case 5 loser");

    start_tx(1'b1, 32);
    nack(0, 40, -1, 0, CauseNone, 31, "enter below initial level");
    nack(0, 45, 31, 0, CauseNone, 31, "ranked below Nacker keeps level");
    nack(2, 31, 31, 1, CauseNackOrder, 0, "case 5 requester loses");

    start_tx(1'b1, 32);
    nack(0, 40, -1, 0, CauseNone, 31, "enter below initial level");
    nack(9, 31, 31, 1, CauseNackOrder, 0, "equal level Nacker ranked below");

    start_tx(1'b1, 32);
    nack(1, 20, -1, 0, CauseNone, 19, "enter at 19");
    nack(1, 12, -1, 1, CauseNackOrder, 0, "stale level above Nacker");

    start_tx(1'b1, 32);
    nack(1, 0, -1, 1, CauseUnderflow, 0, "underflow");

    start_tx(1'b1, 32);
    nack(1, -1, -1, 1, CauseUnderflow, 0, "Nack without a level underflows");

    start_tx(1'b1, 0);
    decide(1, 9, -1, 1, 0, CauseNone, 0, "case 1 at initial level 0");
    nack(1, 5, -1, 0, CauseNone, 0, "level kept when ranked below");
    decide(1, 2, 5, 0, 1, CauseConflictTx, 0, "case 6 loser");

    // Frozen while stalled
    start_tx(1'b1, 32);
    decide(1, 9, -1, 1, 0, CauseNone, 32, "enter at initial level");
    l1m_stalled = 1'b1;
    #1;
    check(tx_state.stalled, "L1 MSHR stall not shown");
    decide(1, 9, 32, 1, 0, CauseNone, 32, "case 4 while stalled keeps level");
    l1m_stalled = 1'b0;
    @(posedge clk);
    #1;
    decide(1, 9, 32, 1, 0, CauseNone, 33, "case 4 after the stall raises");

    // L2 hand-off stall alone, and the switch to the L1 stall in one cycle
    nack(0, 50, 33, 0, CauseNone, 33, "stalled by Nack");
    decide(1, 9, 33, 1, 0, CauseNone, 33, "case 4 frozen by Nack");
    handoff_done();
    l1m_stalled = 1'b1;
    #1;
    check(tx_state.stalled, "stall lost when the L1 MSHRs take over");
    repeat (3) @(posedge clk);
    #1;
    l1m_stalled = 1'b0;
    #1;
    check(!tx_state.stalled, "stall not released after the grant");
    decide(1, 9, 33, 1, 0, CauseNone, 34, "case 4 after the stall raises again");

    // Entry A stalled in the L1, entry B Nacked. A is granted while B's Nack
    // waits 20 cycles behind the L2 pipeline, and the level must not rise.
    l1m_stalled = 1'b1;
    @(posedge clk);
    #1;
    nack(0, 50, 34, 0, CauseNone, 34, "Nack of B while A is stalled");
    l1m_stalled = 1'b0;
    #1;
    check(tx_state.stalled, "stall lost at the grant of A");
    repeat (20) @(posedge clk);
    #1;
    check(tx_state.stalled, "stall lost while B waits for the pipeline");
    decide(1, 9, 34, 1, 0, CauseNone, 34, "case 4 frozen while B waits");
    handoff_done();
    l1m_stalled = 1'b1;
    @(posedge clk);
    #1;
    decide(1, 9, 34, 1, 0, CauseNone, 34, "case 4 frozen while B is in the L1");
    l1m_stalled = 1'b0;
    #1;
    decide(1, 9, 34, 1, 0, CauseNone, 35, "case 4 after the grant of B");

    // A Nack that waited across an abort and a new BEGIN is dropped
    begin
      epoch_t old_epoch;
      old_epoch = tx_state.epoch;
      abort_valid = 1'b1;
      abort_cause = CauseExplicit;
      @(posedge clk);
      #1;
      abort_valid = 1'b0;
      check(!tx_state.active, "engine abort");
      stale_nack(old_epoch, 0, "Nack with no transaction");
      start_tx(1'b1, 32);
      stale_nack(old_epoch, 0, "Nack of the aborted epoch");
      check(!tx_state.stalled, "stalled by a dropped Nack");
      decide(1, 9, -1, 1, 0, CauseNone, 32, "case 1 after a dropped Nack");
      stale_nack(old_epoch, 40, "Nack of the aborted epoch with a level");
      check(tx_state.level == lvl(32), "level changed by a dropped Nack");
    end

    // Back to a raised level for the saturation case
    decide(1, 9, 32, 1, 0, CauseNone, 33, "case 4 raises after the dropped Nacks");

    // Saturation at the top level
    decide(1, 2, 63, 0, 1, CauseConflictTx, 0, "case 6 loser");
    check(!tx_state.stalled, "stall after abort");
    start_tx(1'b1, 63);
    decide(1, 9, -1, 1, 0, CauseNone, 63, "case 1 at 63");
    decide(1, 9, 63, 1, 0, CauseNone, 63, "case 4 saturates");

    // Non-transactional requester always wins
    decide(0, 63, -1, 0, 1, CauseConflictNtx, 0, "non-transactional requester");

    // Requester-wins policy
    start_tx(1'b0, 32);
    nack(0, 40, -1, 0, CauseNone, -1, "Nack under requester-wins takes no level");
    decide(1, 63, -1, 0, 1, CauseConflictTx, 0, "requester-wins conflict");

    // No conflict, and a decision while idle
    decide_valid        = 1'b1;
    decide_req          = '0;
    decide_req.conflict = 1'b1;
    decide_req.req_tx   = 1'b1;
    #1;
    check(!decide_rsp.nack && !decide_rsp.abort_self && !end_valid, "decision while idle");
    @(posedge clk);
    #1;
    idle_inputs();

    // Event priority: everything at once
    start_tx(1'b1, 32);
    decide_valid        = 1'b1;
    decide_req          = '0;
    nack_valid          = 1'b1;
    nack_info           = '0;
    abort_valid         = 1'b1;
    abort_cause         = CauseExplicit;
    commit_valid        = 1'b1;
    begin_valid         = 1'b1;
    #1;
    check(decide_ready && !nack_ready && !abort_ready && !commit_ready && !begin_ready,
          "priority with a decision");
    decide_valid = 1'b0;
    #1;
    check(nack_ready && !abort_ready && !commit_ready && !begin_ready, "priority with a Nack");
    nack_valid = 1'b0;
    #1;
    check(abort_ready && !commit_ready && !begin_ready, "priority with an abort");
    check(end_valid && end_info.kind == EndAbort && end_info.cause == CauseExplicit,
          "abort from the engine");
    abort_valid = 1'b0;
    #1;
    check(commit_ready && !begin_ready, "priority with a commit");
    check(end_valid && end_info.kind == EndCommit, "commit end");
    @(posedge clk);
    #1;
    check(!tx_state.active, "commit ended the transaction");
    idle_inputs();
    @(posedge clk);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
    $finish;
  end

endmodule
