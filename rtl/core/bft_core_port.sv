// =============================================================================
// bft_core_port.sv : command port, nesting and restart handshake
// =============================================================================

module bft_core_port
  import bft_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        init_done_i,

  // Core command channel
  input  logic        core_cp_cmd_valid_i,
  output logic        cp_core_cmd_ready_o,
  input  cmd_req_t    core_cp_cmd_i,
  output logic        cp_core_cmd_valid_o,
  output cmd_rsp_t    cp_core_cmd_o,

  // Restart handshake
  output logic        cp_core_restart_valid_o,
  input  logic        core_cp_restart_ready_i,
  output restart_t    cp_core_restart_o,

  input  tx_state_t   tx_state_i,

  // Begin event to the conflict resolution unit
  output logic        cp_cru_begin_valid_o,
  input  logic        cru_cp_begin_ready_i,

  // Commit and abort requests to the abort and commit engine
  output logic        cp_ac_commit_valid_o,
  input  logic        ac_cp_commit_ready_i,
  input  logic        ac_cp_commit_done_valid_i,
  input  logic        ac_cp_commit_done_ok_i,
  output logic        cp_ac_abort_valid_o,
  input  logic        ac_cp_abort_ready_i,
  output abort_req_t  cp_ac_abort_o,

  // Abort notice, restart permission, handshake completion and window
  input  logic        ac_cp_abort_valid_i,
  input  abort_req_t  ac_cp_abort_i,
  input  logic        ac_cp_restart_valid_i,
  output logic        cp_ac_restart_done_o,
  output logic        cp_sb_window_o,

  // Status for the register block
  output depth_t      cp_apb_depth_o,
  output abort_req_t  cp_apb_last_abort_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef enum logic [2:0] {
    CmdIdle       = 3'd0,
    CmdHoldBegin  = 3'd1,
    CmdHoldCommit = 3'd2,
    CmdWaitCommit = 3'd3,
    CmdHoldAbort  = 3'd4
  } cmd_state_e;

  // Abort window: from an abort notice, or from accepting a command that asks
  // for an abort, to the restart handshake. It opens at acceptance because a
  // notice of another cause can overtake the request and the engine drops it.
  typedef enum logic [1:0] {
    RestartNone   = 2'd0,
    RestartNotice = 2'd1,
    RestartWait   = 2'd2
  } restart_state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  cmd_state_e     cmd_state_q;
  cmd_state_e     cmd_state_d;
  restart_state_e restart_state_q;
  restart_state_e restart_state_d;
  depth_t         depth_q;
  depth_t         depth_d;
  abort_req_t     abort_req_q;
  abort_req_t     last_abort_q;
  logic           rsp_valid_q;
  logic           rsp_valid_d;
  cmd_rsp_t       rsp_q;
  cmd_rsp_t       rsp_d;

  // ===========================================================================
  // Command decode
  // ===========================================================================

  logic       cmd_accept;
  logic       in_window;
  logic       window_now;
  logic       at_depth_zero;
  logic       at_depth_max;
  logic       need_begin;
  logic       need_commit;
  logic       need_abort;
  abort_req_t new_abort_req;

  assign cp_core_cmd_ready_o = init_done_i && (cmd_state_q == CmdIdle);
  assign cmd_accept          = core_cp_cmd_valid_i && cp_core_cmd_ready_o;

  assign in_window     = (restart_state_q != RestartNone);
  assign at_depth_zero = (depth_q == '0);
  assign at_depth_max  = (depth_q == depth_t'(DepthMax));

  // Requests to the neighbours are decided from flops only. The notice of this
  // cycle is left out on purpose, because the engine's notice may depend on
  // these requests through the conflict resolution unit.
  assign need_begin  = (core_cp_cmd_i.op == CmdBegin) && !in_window && at_depth_zero;
  assign need_commit = (core_cp_cmd_i.op == CmdCommit) && !in_window && (depth_q == depth_t'(1));
  assign need_abort  = !in_window && !at_depth_zero &&
                       ((core_cp_cmd_i.op == CmdAbort) ||
                        ((core_cp_cmd_i.op == CmdBegin) && at_depth_max));

  // Local answers also count a notice arriving in the acceptance cycle
  assign window_now = in_window || ac_cp_abort_valid_i;

  always_comb begin
    new_abort_req.cause = (core_cp_cmd_i.op == CmdAbort) ? CauseExplicit : CauseNesting;
    new_abort_req.code  = (core_cp_cmd_i.op == CmdAbort) ? core_cp_cmd_i.code : '0;
  end

  // ===========================================================================
  // Neighbour requests
  // ===========================================================================

  // A request is raised in the acceptance cycle and then held from flops
  logic begin_fire;
  logic commit_fire;
  logic abort_fire;

  assign cp_cru_begin_valid_o = (cmd_accept && need_begin) || (cmd_state_q == CmdHoldBegin);
  assign cp_ac_commit_valid_o = (cmd_accept && need_commit) || (cmd_state_q == CmdHoldCommit);
  assign cp_ac_abort_valid_o  = (cmd_accept && need_abort) || (cmd_state_q == CmdHoldAbort);
  assign cp_ac_abort_o        = (cmd_state_q == CmdHoldAbort) ? abort_req_q : new_abort_req;

  assign begin_fire  = cp_cru_begin_valid_o && cru_cp_begin_ready_i;
  assign commit_fire = cp_ac_commit_valid_o && ac_cp_commit_ready_i;
  assign abort_fire  = cp_ac_abort_valid_o && ac_cp_abort_ready_i;

  // ===========================================================================
  // Command sequencer
  // ===========================================================================

  always_comb begin
    cmd_state_d = cmd_state_q;
    depth_d     = depth_q;
    rsp_valid_d = 1'b0;
    rsp_d       = rsp_q;

    unique case (cmd_state_q)
      CmdIdle: begin
        if (cmd_accept) begin
          rsp_valid_d = 1'b1;
          rsp_d       = '{status: CmdOk, depth: depth_q};

          // Outermost begin
          if (need_begin) begin
            if (begin_fire) begin
              depth_d     = depth_t'(1);
              rsp_d.depth = depth_t'(1);
            end else begin
              rsp_valid_d = 1'b0;
              cmd_state_d = CmdHoldBegin;
            end

          // Outermost commit
          end else if (need_commit) begin
            rsp_valid_d = 1'b0;
            cmd_state_d = commit_fire ? CmdWaitCommit : CmdHoldCommit;

          // Explicit or nesting abort
          end else if (need_abort) begin
            depth_d = '0;
            rsp_d   = '{status: CmdAborted, depth: '0};
            if (!abort_fire) begin
              rsp_valid_d = 1'b0;
              cmd_state_d = CmdHoldAbort;
            end

          // Answered here
          end else if (window_now) begin
            rsp_d = '{status: CmdAborted, depth: '0};
          end else if (at_depth_zero || !(core_cp_cmd_i.op inside {CmdBegin, CmdCommit})) begin
            rsp_d.status = CmdError;
          end else if (core_cp_cmd_i.op == CmdBegin) begin
            depth_d     = depth_q + 1'b1;
            rsp_d.depth = depth_q + 1'b1;
          end else begin
            depth_d     = depth_q - 1'b1;
            rsp_d.depth = depth_q - 1'b1;
          end
        end
      end

      CmdHoldBegin: begin
        if (begin_fire) begin
          depth_d     = depth_t'(1);
          rsp_valid_d = 1'b1;
          rsp_d       = '{status: CmdOk, depth: depth_t'(1)};
          cmd_state_d = CmdIdle;
        end
      end

      CmdHoldCommit: begin
        if (commit_fire) begin
          cmd_state_d = CmdWaitCommit;
        end
      end

      CmdWaitCommit: begin
        if (ac_cp_commit_done_valid_i) begin
          depth_d     = '0;
          rsp_valid_d = 1'b1;
          rsp_d       = '{status: ac_cp_commit_done_ok_i ? CmdOk : CmdAborted, depth: '0};
          cmd_state_d = CmdIdle;
        end
      end

      CmdHoldAbort: begin
        if (abort_fire) begin
          rsp_valid_d = 1'b1;
          rsp_d       = '{status: CmdAborted, depth: '0};
          cmd_state_d = CmdIdle;
        end
      end

      default: cmd_state_d = CmdIdle;
    endcase

    // Every abort empties the nest
    if (ac_cp_abort_valid_i) begin
      depth_d = '0;
    end
  end

  // ===========================================================================
  // Restart handshake
  // ===========================================================================

  logic restart_fire;

  assign cp_core_restart_valid_o = (restart_state_q == RestartWait) && ac_cp_restart_valid_i;
  assign cp_core_restart_o       = '{cause: last_abort_q.cause, code: last_abort_q.code};
  assign restart_fire            = cp_core_restart_valid_o && core_cp_restart_ready_i;
  assign cp_ac_restart_done_o    = restart_fire;

  // Restart window to the store buffer, open already in the cycle a command
  // abort is accepted
  assign cp_sb_window_o = in_window || (cmd_accept && need_abort);

  always_comb begin
    restart_state_d = restart_state_q;
    if (ac_cp_abort_valid_i) begin
      restart_state_d = RestartWait;
    end else if (cmd_accept && need_abort) begin
      restart_state_d = RestartNotice;
    end else if (restart_fire) begin
      restart_state_d = RestartNone;
    end
  end

  // ===========================================================================
  // Flops
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q     <= CmdIdle;
      restart_state_q <= RestartNone;
      depth_q         <= '0;
      rsp_valid_q     <= 1'b0;
      rsp_q           <= '{status: CmdOk, depth: '0};
      abort_req_q     <= '{cause: CauseNone, code: '0};
      last_abort_q    <= '{cause: CauseNone, code: '0};
    end else begin
      cmd_state_q     <= cmd_state_d;
      restart_state_q <= restart_state_d;
      depth_q         <= depth_d;
      rsp_valid_q     <= rsp_valid_d;
      if (rsp_valid_d) begin
        rsp_q <= rsp_d;
      end
      if (cmd_accept && need_abort) begin
        abort_req_q <= new_abort_req;
      end
      if (ac_cp_abort_valid_i) begin
        last_abort_q <= ac_cp_abort_i;
      end
    end
  end

  assign cp_core_cmd_valid_o = rsp_valid_q;
  assign cp_core_cmd_o       = rsp_q;
  assign cp_apb_depth_o      = depth_q;
  assign cp_apb_last_abort_o = last_abort_q;

  // The transaction state is watched by the bound checker only
  logic unused_tx_state;
  assign unused_tx_state = ^tx_state_i;

endmodule
