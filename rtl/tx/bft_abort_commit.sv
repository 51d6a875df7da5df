// =============================================================================
// bft_abort_commit.sv : commit and abort sequencing, gang operations
// =============================================================================

module bft_abort_commit
  import bft_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,

  // Core port requests
  input  logic         cp_ac_commit_valid_i,
  output logic         ac_cp_commit_ready_o,
  output logic         ac_cp_commit_done_valid_o,
  output logic         ac_cp_commit_done_ok_o,
  input  logic         cp_ac_abort_valid_i,
  output logic         ac_cp_abort_ready_o,
  input  abort_req_t   cp_ac_abort_i,

  // Abort notice and restart permission to the core port
  output logic         ac_cp_abort_valid_o,
  output abort_req_t   ac_cp_abort_o,
  output logic         ac_cp_restart_valid_o,
  input  logic         cp_ac_restart_done_i,

  // Capacity aborts
  input  logic         l1_ac_capacity_i,
  input  logic         l2_ac_capacity_i,

  // Drain state for commit and restart
  input  logic         sb_ac_tx_empty_i,
  input  logic         l1m_ac_tx_pending_i,
  input  logic         l2m_ac_tx_pending_i,
  input  logic         l1m_ac_fills_pending_i,
  input  logic         l2m_ac_fills_pending_i,
  input  logic         sb_ac_own_pending_i,

  // Conflict resolution unit
  output logic         ac_cru_commit_valid_o,
  input  logic         cru_ac_commit_ready_i,
  output logic         ac_cru_abort_valid_o,
  input  logic         cru_ac_abort_ready_i,
  output abort_cause_e ac_cru_abort_cause_o,
  input  logic         cru_ac_end_valid_i,
  input  tx_end_t      cru_ac_end_i,

  input  tx_state_t    tx_state_i,

  // One-cycle gang operations
  output gang_t        ac_gang_o,

  // Counter pulses
  output logic         ac_apb_commit_o,
  output logic         ac_apb_abort_o,
  output abort_cause_e ac_apb_abort_cause_o
);

  // Cycles after an abort before the fill status is trusted. The L1 MSHRs mark
  // entries of the ended epoch only once the new epoch is visible to them.
  localparam int unsigned SettleCycles  = 2;
  localparam int unsigned SettleWidth   = $clog2(SettleCycles + 1);

  typedef enum logic [1:0] {
    RestartIdle   = 2'd0,
    RestartSettle = 2'd1,
    RestartDrain  = 2'd2,
    RestartOffer  = 2'd3
  } restart_state_e;

  // ===========================================================================
  // Transaction end
  // ===========================================================================

  logic end_commit;
  logic end_abort;

  assign end_commit = cru_ac_end_valid_i && (cru_ac_end_i.kind == EndCommit);
  assign end_abort  = cru_ac_end_valid_i && (cru_ac_end_i.kind == EndAbort);

  logic run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Commit
  // ===========================================================================

  logic commit_pending_q;
  logic commit_held_q;
  logic commit_done_valid_q;
  logic commit_done_ok_q;

  logic commit_request;
  logic drained;
  logic commit_fire;
  logic commit_resolve;
  logic commit_ok;

  assign ac_cp_commit_ready_o = run_q && !commit_pending_q;

  assign commit_request = commit_pending_q || (cp_ac_commit_valid_i && ac_cp_commit_ready_o);
  assign drained        = sb_ac_tx_empty_i && !l1m_ac_tx_pending_i && !l2m_ac_tx_pending_i;

  // Once offered, the commit stays valid until taken, even if a drain signal drops
  assign ac_cru_commit_valid_o = commit_request && tx_state_i.active && (drained || commit_held_q);
  assign commit_fire           = ac_cru_commit_valid_o && cru_ac_commit_ready_i;

  // The commit point is the cycle the CRU takes the commit. An abort applied
  // before it, or a transaction already gone, answers the COMMIT as aborted.
  always_comb begin
    commit_resolve = 1'b0;
    commit_ok      = 1'b0;
    if (commit_request) begin
      if (commit_fire) begin
        commit_resolve = 1'b1;
        commit_ok      = end_commit;
      end else if (end_abort || !tx_state_i.active) begin
        commit_resolve = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      commit_held_q    <= 1'b0;
    end else begin
      commit_pending_q <= commit_request && !commit_resolve;
      commit_held_q    <= ac_cru_commit_valid_o && !commit_resolve;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_done_valid_q <= 1'b0;
      commit_done_ok_q    <= 1'b0;
    end else begin
      commit_done_valid_q <= commit_resolve;
      commit_done_ok_q    <= commit_resolve && commit_ok;
    end
  end

  assign ac_cp_commit_done_valid_o = commit_done_valid_q;
  assign ac_cp_commit_done_ok_o    = commit_done_ok_q;

  // ===========================================================================
  // Abort requests
  // ===========================================================================

  logic         abort_valid_q;
  abort_cause_e abort_cause_q;
  sw_code_t     abort_code_q;
  logic         l1_capacity_seen_q;
  logic         l2_capacity_seen_q;

  logic         abort_fire;
  logic         core_abort_take;
  logic         l1_capacity_request;
  logic         l2_capacity_request;
  logic         abort_load;
  abort_cause_e abort_cause_d;
  sw_code_t     abort_code_d;

  assign ac_cp_abort_ready_o = run_q && !abort_valid_q;
  assign core_abort_take     = cp_ac_abort_valid_i && ac_cp_abort_ready_o;
  assign abort_fire          = abort_valid_q && cru_ac_abort_ready_i;

  // One capacity abort per episode of the level signal within a transaction
  assign l1_capacity_request = l1_ac_capacity_i && !l1_capacity_seen_q;
  assign l2_capacity_request = l2_ac_capacity_i && !l2_capacity_seen_q;

  // Source priority: core port, L1 capacity, L2 capacity
  always_comb begin
    abort_load    = 1'b0;
    abort_cause_d = cp_ac_abort_i.cause;
    abort_code_d  = (cp_ac_abort_i.cause == CauseExplicit) ? cp_ac_abort_i.code : '0;
    if (!abort_valid_q && tx_state_i.active && !cru_ac_end_valid_i) begin
      if (core_abort_take) begin
        abort_load = 1'b1;
      end else if (l1_capacity_request) begin
        abort_load    = 1'b1;
        abort_cause_d = CauseL1Capacity;
        abort_code_d  = '0;
      end else if (l2_capacity_request) begin
        abort_load    = 1'b1;
        abort_cause_d = CauseL2Capacity;
        abort_code_d  = '0;
      end
    end
  end

  // A request still waiting when another event ends the transaction is
  // withdrawn, so it can never hit the next transaction.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
    end else if (abort_fire || cru_ac_end_valid_i) begin
      abort_valid_q <= 1'b0;
    end else if (abort_load) begin
      abort_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_cause_q <= CauseNone;
      abort_code_q  <= '0;
    end else if (abort_load) begin
      abort_cause_q <= abort_cause_d;
      abort_code_q  <= abort_code_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_capacity_seen_q <= 1'b0;
      l2_capacity_seen_q <= 1'b0;
    end else begin
      l1_capacity_seen_q <= l1_ac_capacity_i && !cru_ac_end_valid_i
                         && (l1_capacity_seen_q
                             || (abort_load && (abort_cause_d == CauseL1Capacity)));
      l2_capacity_seen_q <= l2_ac_capacity_i && !cru_ac_end_valid_i
                         && (l2_capacity_seen_q
                             || (abort_load && (abort_cause_d == CauseL2Capacity)));
    end
  end

  assign ac_cru_abort_valid_o = abort_valid_q;
  assign ac_cru_abort_cause_o = abort_cause_q;

  // ===========================================================================
  // Abort notice and gang operations
  // ===========================================================================

  always_comb begin
    ac_cp_abort_o       = '0;
    ac_cp_abort_o.cause = cru_ac_end_i.cause;
    ac_cp_abort_o.code  = abort_fire ? abort_code_q : '0;
  end

  assign ac_cp_abort_valid_o = end_abort;

  always_comb begin
    ac_gang_o              = '0;
    ac_gang_o.commit_clear = end_commit;
    ac_gang_o.abort_clear  = end_abort;
  end

  // ===========================================================================
  // Restart
  // ===========================================================================

  restart_state_e             restart_state_q;
  restart_state_e             restart_state_d;
  logic [SettleWidth-1:0]     settle_count_q;
  logic                       fills_pending;

  assign fills_pending = l1m_ac_fills_pending_i || l2m_ac_fills_pending_i || sb_ac_own_pending_i;

  always_comb begin
    restart_state_d = restart_state_q;
    unique case (restart_state_q)
      RestartIdle: ;
      RestartSettle: begin
        if (settle_count_q == '0) begin
          restart_state_d = RestartDrain;
        end
      end
      RestartDrain: begin
        if (!fills_pending) begin
          restart_state_d = cp_ac_restart_done_i ? RestartIdle : RestartOffer;
        end
      end
      RestartOffer: begin
        if (cp_ac_restart_done_i) begin
          restart_state_d = RestartIdle;
        end
      end
      default: restart_state_d = RestartIdle;
    endcase
    if (end_abort) begin
      restart_state_d = RestartSettle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_state_q <= RestartIdle;
    end else begin
      restart_state_q <= restart_state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_count_q <= '0;
    end else if (end_abort) begin
      settle_count_q <= SettleWidth'(SettleCycles - 1);
    end else if (settle_count_q != '0) begin
      settle_count_q <= settle_count_q - 1'b1;
    end
  end

  // Offered in the cycle the fill status falls, not one later, to keep the
  // restart inside its budget after a queue of installs
  assign ac_cp_restart_valid_o = (restart_state_q == RestartOffer)
                              || ((restart_state_q == RestartDrain) && !fills_pending);

  // ===========================================================================
  // Counter pulses
  // ===========================================================================

  assign ac_apb_commit_o      = end_commit;
  assign ac_apb_abort_o       = end_abort;
  assign ac_apb_abort_cause_o = cru_ac_end_i.cause;

  // Only the active flag of the broadcast state is needed here
  logic unused_tx_state;
  assign unused_tx_state = ^{tx_state_i.epoch, tx_state_i.level, tx_state_i.stalled,
                             tx_state_i.chain_policy, tx_state_i.init_level, tx_state_i.sig_enable};

endmodule
