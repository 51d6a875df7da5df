// =============================================================================
// tb_cru.sv : conflict resolution unit against an independent model
// =============================================================================

module tb_cru;

  import bft_pkg::*;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic         clk;
  logic         rst_n;
  core_id_t     core_id;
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
  logic         stalled_in;
  logic         commit_valid;
  logic         commit_ready;
  logic         abort_valid;
  logic         abort_ready;
  abort_cause_e abort_cause;
  logic         end_valid;
  tx_end_t      end_info;
  tx_state_t    state;
  logic         nack_sent_pulse;
  logic         nack_received_pulse;

  bft_cru u_dut (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .core_id_i               (core_id),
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
    .l1m_cru_stalled_i       (stalled_in),
    .ac_cru_commit_valid_i   (commit_valid),
    .cru_ac_commit_ready_o   (commit_ready),
    .ac_cru_abort_valid_i    (abort_valid),
    .cru_ac_abort_ready_o    (abort_ready),
    .ac_cru_abort_cause_i    (abort_cause),
    .cru_ac_end_valid_o      (end_valid),
    .cru_ac_end_o            (end_info),
    .tx_state_o              (state),
    .cru_apb_nack_sent_o     (nack_sent_pulse),
    .cru_apb_nack_received_o (nack_received_pulse)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef enum int {
    CovNoConflict,
    CovIdle,
    CovNtx,
    CovRequesterWins,
    Cov1Win,
    Cov1Lose,
    Cov2,
    Cov3,
    Cov3b,
    Cov4Win,
    Cov4Saturate,
    Cov4Stalled,
    Cov4Lose,
    Cov5Win,
    Cov5Lose,
    Cov6Win,
    Cov6Lose,
    CovRowInit,
    CovRowInitUnderflow,
    CovRowLevel,
    CovRowLevelUnderflow,
    CovRowEqual,
    CovRowStale,
    CovRowKeep,
    CovNackEnded,
    CovNackRequesterWins,
    CovNackNonTx,
    CovCommit,
    CovAbort,
    CovBegin,
    CovPairSnoopNack,
    CovPairSnoopAbort,
    CovPairSnoopCommit,
    CovPairSnoopBegin,
    CovPairNackAbort,
    CovPairNackCommit,
    CovPairNackBegin,
    CovPairAbortCommit,
    CovPairAbortBegin,
    CovPairCommitBegin,
    CovCount
  } cover_e;

  int unsigned covered[CovCount];

  bit                    model_active;
  level_t                model_level;
  epoch_t                model_epoch;
  bit                    model_policy;
  logic [LevelWidth-1:0] model_init;
  int unsigned           nacks_sent_expected;
  int unsigned           nacks_received_expected;
  int unsigned           nacks_sent_seen;
  int unsigned           nacks_received_seen;
  int unsigned           errors;
  int unsigned           events;
  bit                    verbose;

  function automatic void fail(string text);
    errors++;
    $error("[%0t] %s", $time, text);
  endfunction

  function automatic void model_reset();
    model_active = 0;
    model_level  = '0;
    model_epoch  = '0;
    model_policy = 0;
    model_init   = '0;
  endfunction

  function automatic void end_transaction();
    model_active = 0;
    model_level  = '0;
    model_epoch  = model_epoch + 1;
  endfunction

  // Receiver decision; returns the expected answer and the end cause (CauseNone if none)
  function automatic decide_rsp_t decide(decide_req_t request, bit stalled,
                                         output abort_cause_e cause);
    decide_rsp_t answer = '0;
    level_t      li     = model_level;
    level_t      lj     = request.req_level;
    bit          lower  = core_id < request.req_core_id;

    cause = CauseNone;
    if (!model_active) begin
      covered[CovIdle]++;
      return answer;
    end
    if (!request.conflict) begin
      covered[CovNoConflict]++;
      return answer;
    end
    if (!request.req_tx) begin
      covered[CovNtx]++;
      cause = CauseConflictNtx;
    end else if (!model_policy) begin
      covered[CovRequesterWins]++;
      cause = CauseConflictTx;
    end else if (!li.valid && !lj.valid) begin
      covered[lower ? Cov1Win : Cov1Lose]++;
      if (lower) model_level = '{1'b1, model_init};
      else cause = CauseConflictTx;
    end else if (li.valid && !lj.valid) begin
      covered[(li.value >= model_init) ? Cov2 : Cov3]++;
    end else if (!li.valid) begin
      covered[Cov3b]++;
      cause = CauseConflictTx;
    end else if (li.value == lj.value && li.value >= model_init) begin
      if (!lower) begin
        covered[Cov4Lose]++;
        cause = CauseConflictTx;
      end else if (stalled) begin
        covered[Cov4Stalled]++;
      end else begin
        covered[(li.value == LevelMax) ? Cov4Saturate : Cov4Win]++;
        if (li.value != LevelMax) model_level.value = li.value + 1;
      end
    end else if (li.value == lj.value) begin
      covered[lower ? Cov5Win : Cov5Lose]++;
      if (!lower) cause = CauseConflictTx;
    end else begin
      covered[(li.value > lj.value) ? Cov6Win : Cov6Lose]++;
      if (li.value < lj.value) cause = CauseConflictTx;
    end

    if (cause != CauseNone) begin
      answer.abort_self = 1'b1;
      end_transaction();
    end else begin
      answer.nack       = 1'b1;
      answer.nack_level = model_level;
      nacks_sent_expected++;
    end
    return answer;
  endfunction

  // Requester rules for a relayed Nack; returns the end cause (CauseNone if none)
  function automatic abort_cause_e take_nack(nack_info_t info);
    level_t n = info.nacker_level;
    level_t s = info.sent_level;
    level_t l = model_level;

    if (!model_active) begin
      covered[CovNackEnded]++;
      return CauseNone;
    end
    if (!info.tx) begin
      covered[CovNackNonTx]++;
      return CauseNone;
    end
    nacks_received_expected++;
    if (!model_policy) begin
      covered[CovNackRequesterWins]++;
      return CauseNone;
    end

    if (!l.valid && n.value >= model_init) begin
      covered[(model_init == 0) ? CovRowInitUnderflow : CovRowInit]++;
      if (model_init == 0) return CauseUnderflow;
      model_level = '{1'b1, model_init - 1};
    end else if (!l.valid) begin
      covered[(n.value == 0) ? CovRowLevelUnderflow : CovRowLevel]++;
      if (n.value == 0) return CauseUnderflow;
      model_level = '{1'b1, n.value - 1};
    end else if (l.value == n.value && s.valid && s.value == l.value && l.value < model_init) begin
      covered[CovRowEqual]++;
      return CauseNackOrder;
    end else if (rank_above(l, core_id, n, info.nacker_id)) begin
      covered[CovRowStale]++;
      return CauseNackOrder;
    end else begin
      covered[CovRowKeep]++;
    end
    return CauseNone;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  bit          stalled_history[2];
  decide_rsp_t expected_rsp;
  bit          check_rsp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      stalled_history = '{0, 0};
    end else begin
      automatic abort_cause_e cause = CauseNone;
      automatic end_kind_e    kind  = EndAbort;
      automatic bit           ended = 0;
      automatic int unsigned  applied = 0;
      automatic logic [4:0]   offered = {begin_valid, commit_valid, abort_valid, nack_valid, decide_valid};

      // Higher sources hold off lower ones
      if (nack_ready && decide_valid) fail("Nack accepted beside a snoop decision");
      if (abort_ready && (decide_valid || nack_valid)) fail("abort accepted beside a higher event");
      if (commit_ready && (decide_valid || nack_valid || abort_valid)) begin
        fail("commit accepted beside a higher event");
      end
      if (begin_ready && (decide_valid || nack_valid || abort_valid || commit_valid)) begin
        fail("begin accepted beside a higher event");
      end

      // Pairs offered together
      if (offered[0] && offered[1]) covered[CovPairSnoopNack]++;
      if (offered[0] && offered[2]) covered[CovPairSnoopAbort]++;
      if (offered[0] && offered[3]) covered[CovPairSnoopCommit]++;
      if (offered[0] && offered[4]) covered[CovPairSnoopBegin]++;
      if (offered[1] && offered[2]) covered[CovPairNackAbort]++;
      if (offered[1] && offered[3]) covered[CovPairNackCommit]++;
      if (offered[1] && offered[4]) covered[CovPairNackBegin]++;
      if (offered[2] && offered[3]) covered[CovPairAbortCommit]++;
      if (offered[2] && offered[4]) covered[CovPairAbortBegin]++;
      if (offered[3] && offered[4]) covered[CovPairCommitBegin]++;

      // A stalled level never rises; where the stall is not settled both answers pass
      if (decide_valid && decide_ready) begin
        automatic decide_rsp_t answer;
        automatic bit stable      = (stalled_history[0] == stalled_in) && (stalled_history[1] == stalled_in);
        automatic bit must_freeze = (stable && stalled_in) || state.stalled;
        automatic bit must_raise  = stable && !stalled_in && !state.stalled;
        applied++;
        if (!must_freeze && !must_raise) begin
          automatic level_t      saved_level  = model_level;
          automatic bit          saved_active = model_active;
          automatic epoch_t      saved_epoch  = model_epoch;
          automatic int unsigned saved_sent   = nacks_sent_expected;
          answer = decide(decide_req, 1'b1, cause);
          if (decide_rsp.nack_level != answer.nack_level || !answer.nack) begin
            model_level         = saved_level;
            model_active        = saved_active;
            model_epoch         = saved_epoch;
            nacks_sent_expected = saved_sent;
            answer = decide(decide_req, 1'b0, cause);
          end
        end else begin
          answer = decide(decide_req, must_freeze, cause);
        end
        if (decide_rsp.nack != answer.nack || decide_rsp.abort_self != answer.abort_self
            || (answer.nack && decide_rsp.nack_level != answer.nack_level)) begin
          fail($sformatf("decision for %p: got %p, expected %p", decide_req, decide_rsp, answer));
          model_level = decide_rsp.nack ? decide_rsp.nack_level : model_level;
        end
        ended = cause != CauseNone;
      end
      if (nack_valid && nack_ready) begin
        applied++;
        cause = take_nack(nack_info);
        if (cause != CauseNone) begin
          end_transaction();
          ended = 1;
        end
      end
      if (abort_valid && abort_ready) begin
        applied++;
        covered[CovAbort]++;
        if (model_active) begin
          cause = abort_cause;
          end_transaction();
          ended = 1;
        end
      end
      if (commit_valid && commit_ready) begin
        applied++;
        covered[CovCommit]++;
        if (model_active) begin
          kind  = EndCommit;
          end_transaction();
          ended = 1;
        end
      end
      if (begin_valid && begin_ready) begin
        applied++;
        covered[CovBegin]++;
        model_active = 1;
        model_level  = '0;
        model_policy = cfg.chain_policy;
        model_init   = cfg.init_level;
      end
      if (verbose && (applied != 0 || stalled_in != stalled_history[0])) begin
        $display("[%0t] ready %b offered %b applied %0d stall %0d active %0d level %p end %0d %s state %p",
                 $time, {begin_ready, commit_ready, abort_ready, nack_ready, decide_ready}, offered, applied, stalled_in, model_active, model_level, end_valid,
                 end_info.cause.name(), state);
      end
      if (applied > 1) fail($sformatf("%0d events applied in one cycle", applied));
      if (applied != 0) events++;

      // End pulse in the cycle the event is applied
      if (end_valid != ended) begin
        fail($sformatf("end valid %0d, expected %0d", end_valid, ended));
      end else if (ended && (end_info.kind != kind || (kind == EndAbort && end_info.cause != cause))) begin
        fail($sformatf("end %s %s, expected %s %s", end_info.kind.name(), end_info.cause.name(),
                       kind.name(), cause.name()));
      end

      if (nack_sent_pulse) nacks_sent_seen++;
      if (nack_received_pulse) nacks_received_seen++;
      stalled_history[1] = stalled_history[0];
      stalled_history[0] = stalled_in;
    end
  end

  // Broadcast state matches the model from the cycle after each event
  always @(negedge clk) begin
    if (rst_n) begin
      if (state.active != model_active || state.level != model_level
          || state.epoch != model_epoch
          || (model_active && (state.chain_policy != model_policy
                               || state.init_level != model_init))) begin
        fail($sformatf("tx_state %p, expected active %0d level %p epoch %0d policy %0d init %0d",
                       state, model_active, model_level, model_epoch, model_policy, model_init));
        model_active = state.active;
        model_level  = state.level;
        model_epoch  = state.epoch;
      end
      if (model_active && stalled_in && stalled_history[0] && stalled_history[1]
          && !state.stalled) begin
        fail("stall input held but tx_state.stalled is clear");
      end
      if (!model_active && state.stalled) fail("tx_state.stalled set with no transaction");
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  typedef struct {
    bit           use_decide;
    decide_req_t  decide;
    bit           use_nack;
    nack_info_t   nack;
    bit           use_abort;
    abort_cause_e cause;
    bit           use_commit;
    bit           use_begin;
  } step_t;

  task automatic idle_inputs();
    begin_valid  <= 1'b0;
    decide_valid <= 1'b0;
    nack_valid   <= 1'b0;
    commit_valid <= 1'b0;
    abort_valid  <= 1'b0;
    decide_req   <= '0;
    nack_info    <= '0;
    abort_cause  <= CauseNone;
  endtask

  // Offers every event of a step at once and holds each until accepted. Inputs
  // change on the falling edge, after the monitor has moved the model.
  task automatic run_step(step_t step);
    bit          pending_decide = step.use_decide;
    bit          pending_nack   = step.use_nack;
    bit          pending_abort  = step.use_abort;
    bit          pending_commit = step.use_commit;
    bit          pending_begin  = step.use_begin;
    int unsigned wait_cycles    = 0;

    @(negedge clk);
    decide_req   <= step.decide;
    nack_info    <= step.nack;
    nack_info.epoch <= model_epoch;
    abort_cause  <= step.cause;
    while (pending_decide || pending_nack || pending_abort || pending_commit || pending_begin) begin
      decide_valid <= pending_decide;
      nack_valid   <= pending_nack;
      abort_valid  <= pending_abort;
      commit_valid <= pending_commit;
      begin_valid  <= pending_begin;
      @(posedge clk);
      if (decide_valid && decide_ready) pending_decide = 0;
      if (nack_valid && nack_ready) pending_nack = 0;
      if (abort_valid && abort_ready) pending_abort = 0;
      if (commit_valid && commit_ready) pending_commit = 0;
      if (begin_valid && begin_ready) pending_begin = 0;
      @(negedge clk);

      // The engine withdraws a commit or abort once the transaction has ended
      if (!model_active) begin
        pending_commit = 0;
        pending_abort  = 0;
      end
      if (++wait_cycles > 50) begin
        $fatal(1, "watchdog: events not accepted for 50 cycles");
      end
    end
    idle_inputs();
  endtask

  function automatic step_t no_step();
    step_t step;
    step.use_decide = 0;
    step.decide     = '0;
    step.use_nack   = 0;
    step.nack       = '0;
    step.use_abort  = 0;
    step.cause      = CauseExplicit;
    step.use_commit = 0;
    step.use_begin  = 0;
    return step;
  endfunction

  function automatic level_t level(int value);
    if (value < 0) return '0;
    return '{1'b1, 6'(value)};
  endfunction

  task automatic snoop(bit conflict, bit tx, int requester, int requester_level);
    step_t step = no_step();
    if (requester == core_id) requester = requester ^ 1;
    step.use_decide          = 1;
    step.decide.conflict     = conflict;
    step.decide.req_tx       = tx;
    step.decide.req_core_id  = core_id_t'(requester);
    step.decide.req_level    = level(requester_level);
    run_step(step);
  endtask

  task automatic nack(int nacker, int nacker_level, int sent_level, bit tx = 1);
    step_t step = no_step();
    if (nacker == core_id) nacker = nacker ^ 1;
    step.use_nack          = 1;
    step.nack.nacker_id    = core_id_t'(nacker);
    step.nack.nacker_level = level(nacker_level);
    step.nack.sent_level   = level(sent_level);
    step.nack.tx           = tx;
    run_step(step);
  endtask

  task automatic start(bit policy = 1, int init = 32);
    step_t step = no_step();
    if (model_active) finish(0);
    cfg.chain_policy <= policy;
    cfg.init_level   <= 6'(init);
    repeat (2) @(posedge clk);
    step.use_begin = 1;
    run_step(step);
    idle_inputs();
    @(posedge clk);
  endtask

  task automatic finish(bit commit);
    step_t step = no_step();
    if (commit) step.use_commit = 1;
    else step.use_abort = 1;
    step.cause = CauseExplicit;
    if (model_active) run_step(step);
    idle_inputs();
    @(posedge clk);
  endtask

  // Raises the level to value through case 1 and case 4 wins
  task automatic climb_to(int value, int init);
    snoop(1, 1, 63, -1);
    for (int l = init; l < value; l++) snoop(1, 1, 63, l);
  endtask

  task automatic set_stalled(bit value);
    stalled_in <= value;
    repeat (3) @(posedge clk);
  endtask

  task automatic do_reset(int id);
    rst_n      <= 1'b0;
    core_id    <= core_id_t'(id);
    stalled_in <= 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic directed(int init);
    // Case 1 both ways, case 3b, outside a transaction
    snoop(1, 1, 60, -1);
    start(1, init);
    snoop(0, 1, 60, -1);
    snoop(1, 1, 60, -1);
    finish(1);
    start(1, init);
    snoop(1, 1, 1, -1);
    start(1, init);
    snoop(1, 1, 60, init);
    start(1, init);
    snoop(1, 0, 60, -1);

    // Case 2, case 4 up to saturation, case 6 both ways
    start(1, init);
    climb_to(LevelMax, init);
    snoop(1, 1, 60, -1);
    snoop(1, 1, 60, LevelMax);
    snoop(1, 1, 60, 0);
    snoop(1, 1, 1, LevelMax);
    finish(1);

    // Case 4 stalled, case 4 lost to a lower core ID
    start(1, init);
    snoop(1, 1, 60, -1);
    set_stalled(1);
    snoop(1, 1, 60, init);
    set_stalled(0);
    snoop(1, 1, 60, init);
    snoop(1, 1, 1, init + ((init < LevelMax) ? 1 : 0));
    set_stalled(0);

    // Case 3 and case 5 with a stalled level from a Nack
    if (init > 0) begin
      start(1, init);
      nack(1, init, -1);
      snoop(1, 1, 60, -1);
      snoop(1, 1, 60, init - 1);
      snoop(1, 1, 1, init - 1);
    end

    // Requester rows: initial level, Nacker level, underflow, equal level, stale level
    start(1, init);
    nack(1, init, -1);
    nack(1, LevelMax, init - 1);
    finish(0);
    if (init > 0) begin
      start(1, init);
      nack(1, init - 1, -1);
      nack(1, (init > 1) ? init - 2 : 0, init - 2);
      finish(0);
      start(1, init);
      nack(1, 0, -1);
      start(1, init);
      nack(1, init - 1, -1);
      nack(1, init - 2 >= 0 ? init - 2 : 0, init - 2 >= 0 ? init - 2 : 0);
      finish(0);
      start(1, init);
      nack(60, init, -1);
      nack(60, init - 1, init - 1);
      finish(0);
    end
    start(1, init);
    snoop(1, 1, 60, -1);
    nack(1, init, -1);
    start(1, init);
    snoop(1, 1, 60, -1);
    nack(60, (init > 0) ? init - 1 : 0, -1);
    start(1, init);
    nack(60, LevelMax, 5, 0);
    finish(1);

    // Requester-wins: every conflict aborts, Nacks change nothing
    start(0, init);
    nack(1, init, -1);
    snoop(1, 1, 60, -1);
    start(0, init);
    snoop(1, 0, 60, -1);
    finish(1);
    nack(1, 5, -1);
  endtask

  // Abort, commit and begin offered together. The abort ends the transaction
  // first, the commit is then withdrawn, and the begin starts the next one.
  task automatic end_and_begin(bit use_abort, bit use_commit, bit use_decide);
    step_t step = no_step();
    start(1, 32);
    step.use_abort  = use_abort;
    step.use_commit = use_commit;
    step.use_begin  = 1;
    step.cause      = CauseL2Capacity;
    step.use_decide          = use_decide;
    step.decide.conflict     = 1'b1;
    step.decide.req_tx       = 1'b1;
    step.decide.req_core_id  = core_id_t'(core_id + 1);
    run_step(step);
    idle_inputs();
    @(posedge clk);
  endtask

  task automatic same_cycle_ends();
    end_and_begin(1, 1, 0);
    end_and_begin(1, 0, 0);
    end_and_begin(0, 1, 0);
    end_and_begin(1, 1, 1);
    end_and_begin(0, 1, 1);
    finish(0);
  endtask

  // ===========================================================================
  // Random events, several offered in one cycle
  // ===========================================================================

  function automatic int pick_level();
    int choice = $urandom_range(9, 0);
    if (choice == 0) return -1;
    if (choice == 1) return 0;
    if (choice == 2) return LevelMax;
    if (choice < 6) return int'(model_init) + $urandom_range(2, 0) - 1;
    return $urandom_range(LevelMax, 0);
  endfunction

  task automatic random_events(int unsigned count);
    for (int unsigned n = 0; n < count; n++) begin
      step_t step = no_step();
      int    init = ($urandom_range(3, 0) == 0) ? $urandom_range(LevelMax, 0) : 32;
      int    lvl;

      @(negedge clk);
      // Configuration changes only between transactions, two cycles ahead of BEGIN
      if (!model_active && $urandom_range(3, 0) == 0) begin
        cfg.chain_policy <= ($urandom_range(7, 0) != 0);
        cfg.init_level   <= 6'(init);
        repeat (2) @(posedge clk);
      end
      stalled_in <= ($urandom_range(3, 0) == 0);

      step.use_decide = $urandom_range(2, 0) == 0;
      step.use_nack   = $urandom_range(3, 0) == 0;
      step.use_abort  = model_active && $urandom_range(9, 0) == 0;
      step.use_commit = model_active && !step.use_abort && $urandom_range(7, 0) == 0;
      step.use_begin  = !model_active && $urandom_range(2, 0) != 0;

      step.decide.conflict    = $urandom_range(5, 0) != 0;
      step.decide.req_tx      = $urandom_range(7, 0) != 0;
      step.decide.req_core_id = core_id_t'($urandom_range(LevelMax, 0));
      lvl                     = pick_level();
      step.decide.req_level   = level(lvl);
      if (!step.decide.req_tx) step.decide.req_level = '0;
      if (step.decide.req_core_id == core_id) step.decide.req_core_id = core_id + 1;

      step.nack.nacker_id    = core_id_t'($urandom_range(LevelMax, 0));
      step.nack.nacker_level = level(($urandom_range(1, 0) == 0) ? int'(model_level.value)
                                                                  : $urandom_range(LevelMax, 0));
      step.nack.sent_level   = ($urandom_range(1, 0) == 0) ? model_level : level(pick_level());
      step.nack.tx           = $urandom_range(7, 0) != 0;
      if (step.nack.nacker_id == core_id) step.nack.nacker_id = core_id + 1;
      step.cause = abort_cause_e'($urandom_range(8, 3));
      if (step.cause inside {CauseUnderflow, CauseNackOrder}) step.cause = CauseL2Capacity;

      run_step(step);
      idle_inputs();
      repeat ($urandom_range(2, 0)) @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    automatic int unsigned seed     = 1;
    automatic int          ids[3]   = '{5, 0, 63};
    automatic int          inits[4] = '{32, 0, 63, 1};

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    verbose = $test$plusargs("verbose");
    cfg = '{chain_policy: 1'b1, init_level: 6'd32, backoff_min: 16'd4, backoff_max: 16'd64};
    rst_n = 1'b0;
    model_reset();
    idle_inputs();
    stalled_in = 1'b0;
    core_id    = '0;

    fork
      begin
        repeat (200000) @(posedge clk);
        $fatal(1, "watchdog: test did not finish");
      end
    join_none

    foreach (ids[i]) begin
      do_reset(ids[i]);
      foreach (inits[j]) directed(inits[j]);
      same_cycle_ends();
      random_events(1500);
    end

    // Reset with a transaction active and a stall set
    start(1, 32);
    snoop(1, 1, 60, -1);
    stalled_in <= 1'b1;
    do_reset(7);
    random_events(500);
    repeat (4) @(posedge clk);

    // Counter pulses may trail their event by a cycle
    if (nacks_sent_seen != nacks_sent_expected) begin
      fail($sformatf("%0d Nack-sent pulses, expected %0d", nacks_sent_seen, nacks_sent_expected));
    end
    if (nacks_received_seen != nacks_received_expected) begin
      fail($sformatf("%0d Nack-received pulses, expected %0d", nacks_received_seen,
                     nacks_received_expected));
    end
    for (int c = 0; c < CovCount; c++) begin
      automatic cover_e point = cover_e'(c);
      $display("cover %s %0d", point.name(), covered[c]);
      if (covered[c] == 0) fail($sformatf("cover point %s never hit", point.name()));
    end
    $display("%0d events applied", events);

    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
