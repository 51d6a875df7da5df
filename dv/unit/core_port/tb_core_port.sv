// =============================================================================
// tb_core_port.sv : core port random test with engine model
// =============================================================================

module tb_core_port;
  import bft_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned WatchdogCycles = 400000;

  int unsigned seed;
  int unsigned num_commands;
  int unsigned resets_left;
  bit          verbose;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic       clk;
  logic       rst_n;
  logic       init_done;
  logic       core_cmd_valid;
  logic       core_cmd_ready;
  cmd_req_t   core_cmd;
  logic       cmd_rsp_valid;
  cmd_rsp_t   cmd_rsp;
  logic       restart_valid;
  logic       restart_ready;
  restart_t   restart;
  tx_state_t  tx_state;
  logic       begin_valid;
  logic       begin_ready;
  logic       commit_valid;
  logic       commit_ready;
  logic       commit_done_valid;
  logic       commit_done_ok;
  logic       abort_req_valid;
  logic       abort_req_ready;
  abort_req_t abort_req;
  logic       notice_valid;
  abort_req_t notice;
  logic       permit_valid;
  logic       restart_done;
  depth_t     depth;
  abort_req_t last_abort;

  bft_core_port u_dut (
    .clk_i                     (clk),
    .rst_ni                    (rst_n),
    .init_done_i               (init_done),
    .core_cp_cmd_valid_i       (core_cmd_valid),
    .cp_core_cmd_ready_o       (core_cmd_ready),
    .core_cp_cmd_i             (core_cmd),
    .cp_core_cmd_valid_o       (cmd_rsp_valid),
    .cp_core_cmd_o             (cmd_rsp),
    .cp_core_restart_valid_o   (restart_valid),
    .core_cp_restart_ready_i   (restart_ready),
    .cp_core_restart_o         (restart),
    .tx_state_i                (tx_state),
    .cp_cru_begin_valid_o      (begin_valid),
    .cru_cp_begin_ready_i      (begin_ready),
    .cp_ac_commit_valid_o      (commit_valid),
    .ac_cp_commit_ready_i      (commit_ready),
    .ac_cp_commit_done_valid_i (commit_done_valid),
    .ac_cp_commit_done_ok_i    (commit_done_ok),
    .cp_ac_abort_valid_o       (abort_req_valid),
    .ac_cp_abort_ready_i       (abort_req_ready),
    .cp_ac_abort_o             (abort_req),
    .ac_cp_abort_valid_i       (notice_valid),
    .ac_cp_abort_i             (notice),
    .ac_cp_restart_valid_i     (permit_valid),
    .cp_ac_restart_done_o      (restart_done),
    .cp_apb_depth_o            (depth),
    .cp_apb_last_abort_o       (last_abort)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Errors and coverage
  // ===========================================================================

  int unsigned errors;
  int unsigned cycle;
  int unsigned commands_done;
  int unsigned hits [3][DepthMax+1];
  int unsigned window_answers;
  int unsigned window_aborts;
  int unsigned commits_ok;
  int unsigned commits_aborted;
  int unsigned restarts;
  int unsigned race_notices;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic int unsigned chance(int unsigned percent);
    return (($urandom % 100) < percent) ? 1 : 0;
  endfunction

  // ===========================================================================
  // Engine and CRU model
  // ===========================================================================

  logic       active_m;
  int         notice_timer;
  abort_req_t notice_next;
  int         commit_timer;
  int         permit_timer;
  int unsigned abort_rate;
  int unsigned begin_bias;
  bit          permit_hold;
  bit          notice_inject;
  cmd_req_t    script [$];

  // ===========================================================================
  // Expected answers
  // ===========================================================================

  typedef enum int {
    ReqNone,
    ReqBegin,
    ReqCommit,
    ReqAbort
  } req_kind_e;

  depth_t     depth_m;
  logic       window_m;
  logic       notice_seen_m;
  abort_req_t notice_m;
  logic       pending_m;
  req_kind_e  req_m;
  logic       req_done_m;
  abort_req_t req_abort_m;
  cmd_rsp_t   rsp_m;
  logic       rsp_from_done_m;
  logic       rsp_ready_m;

  // ===========================================================================
  // Main loop
  // ===========================================================================

  task automatic reset_models();
    active_m        = 1'b0;
    notice_timer    = -1;
    commit_timer    = -1;
    permit_timer    = -1;
    depth_m         = '0;
    window_m        = 1'b0;
    notice_seen_m   = 1'b0;
    pending_m       = 1'b0;
    req_m           = ReqNone;
    req_done_m      = 1'b0;
    rsp_from_done_m = 1'b0;
    rsp_ready_m     = 1'b0;
    core_cmd_valid    <= 1'b0;
    begin_ready       <= 1'b0;
    commit_ready      <= 1'b0;
    commit_done_valid <= 1'b0;
    commit_done_ok    <= 1'b0;
    abort_req_ready   <= 1'b0;
    notice_valid      <= 1'b0;
    notice            <= '0;
    permit_valid      <= 1'b0;
    restart_ready     <= 1'b0;
    tx_state          <= '0;
  endtask

  // Expected action of a command accepted in this cycle
  task automatic expect_command(cmd_req_t command, logic notice_now);
    hits[int'(command.op)][depth_m]++;
    pending_m       = 1'b1;
    req_m           = ReqNone;
    req_done_m      = 1'b0;
    rsp_from_done_m = 1'b0;
    rsp_ready_m     = 1'b1;

    if (window_m) begin
      rsp_m = '{status: CmdAborted, depth: '0};
      window_answers++;
    end else if ((command.op == CmdBegin) && (depth_m == 0)) begin
      req_m       = ReqBegin;
      rsp_ready_m = 1'b0;
      rsp_m       = '{status: CmdOk, depth: depth_t'(1)};
    end else if ((command.op == CmdCommit) && (depth_m == 1)) begin
      req_m           = ReqCommit;
      rsp_ready_m     = 1'b0;
      rsp_from_done_m = 1'b1;
    end else if ((depth_m != 0) &&
                 ((command.op == CmdAbort) ||
                  ((command.op == CmdBegin) && (depth_m == depth_t'(DepthMax))))) begin
      req_m       = ReqAbort;
      req_abort_m = (command.op == CmdAbort) ? '{cause: CauseExplicit, code: command.code}
                                             : '{cause: CauseNesting, code: '0};
      rsp_ready_m = 1'b0;
      rsp_m       = '{status: CmdAborted, depth: '0};
      depth_m     = '0;
      window_m    = 1'b1;
    end else if (notice_now) begin
      rsp_m = '{status: CmdAborted, depth: '0};
      race_notices++;
    end else if (depth_m == 0) begin
      rsp_m = '{status: CmdError, depth: '0};
    end else if (command.op == CmdBegin) begin
      depth_m++;
      rsp_m = '{status: CmdOk, depth: depth_m};
    end else begin
      depth_m--;
      rsp_m = '{status: CmdOk, depth: depth_m};
    end
  endtask

  task automatic check_cycle();
    logic notice_now;
    notice_now = notice_valid;
    if (depth !== depth_m) fail($sformatf("depth %0d, expected %0d", depth, depth_m));

    if (commit_done_valid) begin
      if (!rsp_from_done_m || !req_done_m) fail("commit done without request");
      rsp_m       = '{status: commit_done_ok ? CmdOk : CmdAborted, depth: '0};
      rsp_ready_m = 1'b1;
      depth_m     = '0;
      if (commit_done_ok) commits_ok++;
      else commits_aborted++;
    end

    // Response
    if (cmd_rsp_valid) begin
      if (!pending_m) begin
        fail("response without command");
      end else if (!rsp_ready_m) begin
        fail("response before its request completed");
      end else if (cmd_rsp !== rsp_m) begin
        fail($sformatf("response status %0d depth %0d, expected status %0d depth %0d",
                       cmd_rsp.status, cmd_rsp.depth, rsp_m.status, rsp_m.depth));
      end
      pending_m = 1'b0;
    end

    // Command acceptance
    if (core_cmd_valid && core_cmd_ready) begin
      if (pending_m) fail("command accepted while one is outstanding");
      if (!init_done) fail("command accepted before init_done");
      expect_command(core_cmd, notice_now);
      if (verbose) $display("%0d accept op %0d depth %0d window %0d notice %0d", cycle, core_cmd.op, depth, window_m, notice_now);
      commands_done++;
      core_cmd_valid <= 1'b0;
    end

    // Neighbour requests
    if (begin_valid && begin_ready) begin
      if ((req_m != ReqBegin) || req_done_m) fail("unexpected begin event");
      req_done_m  = 1'b1;
      rsp_ready_m = 1'b1;
      active_m    = 1'b1;
      depth_m     = depth_t'(1);
    end
    if (commit_valid && commit_ready) begin
      if ((req_m != ReqCommit) || req_done_m) fail("unexpected commit request");
      req_done_m   = 1'b1;
      commit_timer = $urandom_range(4, 0);
    end
    if (abort_req_valid && abort_req_ready) begin
      if ((req_m != ReqAbort) || req_done_m) fail("unexpected abort request");
      if (abort_req != req_abort_m) fail("abort request payload");
      req_done_m  = 1'b1;
      rsp_ready_m = 1'b1;

      // Dropped by the engine when the transaction has already ended
      if (active_m && !notice_now && (notice_timer < 0)) begin
        notice_timer = $urandom_range(3, 0);
        notice_next  = abort_req;
      end
    end
    // Abort notice
    if (notice_now) begin
      if (verbose) $display("%0d notice", cycle);
      depth_m       = '0;
      window_m      = 1'b1;
      notice_seen_m = 1'b1;
      notice_m      = notice;
      permit_timer  = $urandom_range(30, 0);
      if (notice.cause != CauseExplicit && notice.cause != CauseNesting) window_aborts++;
    end

    // Restart handshake
    if (restart_valid) begin
      if (!notice_seen_m || !permit_valid) fail("restart before notice and permission");
      if (restart != restart_t'(notice_m)) fail("restart cause");
    end
    if (restart_valid && restart_ready) begin
      if (!restart_done) fail("restart done missing");
      window_m      = 1'b0;
      notice_seen_m = 1'b0;
      restarts++;
      if (verbose) $display("%0d restart", cycle);
    end else if (restart_done) begin
      fail("restart done without handshake");
    end
  endtask

  task automatic drive_cycle();
    logic     notice_drive;
    logic     done_drive;
    cmd_req_t command;

    tx_state <= '{active: active_m, default: '0};

    // Commit point or abort first
    notice_drive = 1'b0;
    done_drive   = 1'b0;
    if (notice_timer == 0) begin
      notice_drive = 1'b1;
      notice      <= notice_next;
      notice_timer = -1;
    end else if (notice_timer > 0) begin
      notice_timer--;
    end else if (active_m && notice_inject) begin
      notice_drive  = 1'b1;
      notice_inject = 1'b0;
      notice       <= '{cause: CauseConflictTx, code: '0};
    end else if (active_m && chance(1) && (($urandom % 100) < abort_rate)) begin
      notice_drive = 1'b1;
      notice      <= '{cause: abort_cause_e'($urandom_range(6, 1)), code: '0};
    end
    if (commit_timer == 0) begin
      done_drive      = 1'b1;
      commit_done_ok <= active_m && !notice_drive;
      if (active_m && !notice_drive) active_m = 1'b0;
      commit_timer    = -1;
    end else if (commit_timer > 0) begin
      commit_timer--;
    end
    notice_valid      <= notice_drive;
    commit_done_valid <= done_drive;
    if (notice_drive) active_m = 1'b0;

    // Restart permission
    if ((permit_timer == 0) && !permit_hold) begin
      permit_valid <= 1'b1;
      permit_timer  = -1;
    end else if ((permit_timer > 0) && !permit_hold) begin
      permit_timer--;
    end
    if (restart_done) permit_valid <= 1'b0;

    // Ready backpressure
    begin_ready     <= chance(60);
    commit_ready    <= chance(60);
    abort_req_ready <= chance(60);
    restart_ready   <= chance(50);

    // Core driver
    if ((!core_cmd_valid || (core_cmd_valid && core_cmd_ready)) && (script.size() != 0)) begin
      core_cmd       <= script.pop_front();
      core_cmd_valid <= 1'b1;
    end else if ((!core_cmd_valid || (core_cmd_valid && core_cmd_ready)) && chance(45) &&
                 (commands_done < num_commands) && (abort_rate != 0)) begin
      if (chance(begin_bias)) command.op = CmdBegin;
      else if (chance(85)) command.op = CmdCommit;
      else command.op = CmdAbort;
      command.code    = 8'($urandom);
      core_cmd       <= command;
      core_cmd_valid <= 1'b1;
    end
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
    if (!init_done) begin
      if (core_cmd_ready) fail("ready before init_done");
      if (chance(10)) init_done <= 1'b1;
      drive_cycle();
    end else begin
      check_cycle();
      drive_cycle();
    end
  endtask

  task automatic run_script(cmd_req_t commands [$]);
    script = commands;
    do step(); while ((script.size() != 0) || core_cmd_valid || pending_m);
  endtask

  task automatic wait_restart();
    do step(); while (window_m);
  endtask

  task automatic directed();
    int unsigned answers_before;
    int unsigned restarts_before;
    int unsigned commits_before;
    cmd_req_t    nest [$];

    abort_rate = 0;

    // Abort with the restart withheld, commands answered across it
    run_script('{'{CmdBegin, 8'h0}, '{CmdBegin, 8'h0}, '{CmdBegin, 8'h0}});
    if (depth_m != 3) fail("directed: depth after three BEGINs");
    permit_hold   = 1'b1;
    notice_inject = 1'b1;
    do step(); while (!window_m);
    answers_before  = window_answers;
    restarts_before = restarts;
    run_script('{'{CmdBegin, 8'h0}, '{CmdCommit, 8'h0}, '{CmdAbort, 8'h11},
                 '{CmdBegin, 8'h0}, '{CmdCommit, 8'h0}, '{CmdCommit, 8'h0}});
    repeat (40) step();
    if (window_answers - answers_before != 6) fail("directed: commands inside the window");
    if (restarts != restarts_before) fail("directed: restart before permission");
    permit_hold = 1'b0;
    wait_restart();

    // New transaction after the handshake
    commits_before = commits_ok;
    run_script('{'{CmdBegin, 8'h0}, '{CmdCommit, 8'h0}});
    if (commits_ok != commits_before + 1) fail("directed: commit after restart");

    // Nesting overflow
    for (int level = 0; level <= DepthMax; level++) nest.push_back('{CmdBegin, 8'h0});
    run_script(nest);
    wait_restart();
    if (notice_m.cause != CauseNesting) fail("directed: nesting cause");

    // Explicit abort with its code, then errors at depth zero
    run_script('{'{CmdBegin, 8'h0}, '{CmdBegin, 8'h0}, '{CmdAbort, 8'hA5}});
    wait_restart();
    if (notice_m != '{cause: CauseExplicit, code: 8'hA5}) fail("directed: explicit code");
    run_script('{'{CmdCommit, 8'h0}, '{CmdAbort, 8'h3C}});
    $display("directed cases done at cycle %0d", cycle);

    abort_rate = 30;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    int unsigned reset_at;
    bit          all_hit;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("commands=%d", num_commands)) num_commands = 20000;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    errors      = 0;
    cycle       = 0;
    resets_left = 3;
    abort_rate  = 30;
    begin_bias  = 60;
    permit_hold   = 1'b0;
    notice_inject = 1'b0;

    rst_n     = 1'b0;
    init_done = 1'b0;
    reset_models();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    directed();

    reset_at = cycle + $urandom_range(8000, 2000);
    while (commands_done < num_commands || pending_m) begin
      // Bias changes so deep nests and quick ends both appear
      if ((cycle % 1500) == 0) begin
        begin_bias = $urandom_range(90, 40);
        abort_rate = $urandom_range(60, 1);
      end

      // Reset in mid-traffic
      if ((resets_left != 0) && (cycle == reset_at)) begin
        resets_left--;
        if (verbose) $display("%0d reset", cycle);
        reset_at = cycle + $urandom_range(8000, 2000);
        @(posedge clk);
        cycle++;
        rst_n <= 1'b0;
        init_done <= 1'b0;
        reset_models();
        repeat ($urandom_range(3, 1)) @(posedge clk);
        if (core_cmd_ready) fail("ready during reset");
        rst_n <= 1'b1;
        continue;
      end

      step();
    end

    // Coverage
    all_hit = 1'b1;
    for (int op = 0; op < 3; op++) begin
      for (int level = 0; level <= DepthMax; level++) begin
        if (hits[op][level] == 0) begin
          all_hit = 1'b0;
          $display("not covered: op %0d at depth %0d", op, level);
        end
      end
    end
    if (!all_hit) fail("command and depth coverage incomplete");
    if (window_answers == 0) fail("no command answered inside an abort window");
    if (commits_aborted == 0 || commits_ok == 0) fail("commit outcomes not both seen");
    if (restarts == 0) fail("no restart handshake");

    $display("commands %0d, commits ok %0d aborted %0d, window answers %0d, restarts %0d, same-cycle notices %0d",
             commands_done, commits_ok, commits_aborted, window_answers, restarts, race_notices);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

endmodule
