// =============================================================================
// bft_abort_commit_chk.sv : assertions for the abort and commit engine
// =============================================================================

module bft_abort_commit_chk
  import bft_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         cp_ac_commit_valid_i,
  input logic         ac_cp_commit_ready_o,
  input logic         ac_cp_commit_done_valid_o,
  input logic         ac_cp_commit_done_ok_o,
  input logic         ac_cp_abort_valid_o,
  input abort_req_t   ac_cp_abort_o,
  input logic         ac_cp_restart_valid_o,
  input logic         cp_ac_restart_done_i,
  input logic         sb_ac_tx_empty_i,
  input logic         l1m_ac_tx_pending_i,
  input logic         l2m_ac_tx_pending_i,
  input logic         l1m_ac_fills_pending_i,
  input logic         l2m_ac_fills_pending_i,
  input logic         sb_ac_own_pending_i,
  input logic         ac_cru_commit_valid_o,
  input logic         cru_ac_commit_ready_i,
  input logic         ac_cru_abort_valid_o,
  input logic         cru_ac_abort_ready_i,
  input abort_cause_e ac_cru_abort_cause_o,
  input logic         cru_ac_end_valid_i,
  input tx_end_t      cru_ac_end_i,
  input tx_state_t    tx_state_i,
  input gang_t        ac_gang_o
);

  logic gang_any;
  logic commit_accept;
  logic commit_open_q;
  logic commit_point_q;

  assign gang_any      = ac_gang_o.commit_clear || ac_gang_o.abort_clear;
  assign commit_accept = cp_ac_commit_valid_i && ac_cp_commit_ready_o;

  // One COMMIT between acceptance and its answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_open_q <= 1'b0;
    end else if (commit_accept || ac_cp_commit_done_valid_o) begin
      commit_open_q <= commit_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_point_q <= 1'b0;
    end else begin
      commit_point_q <= ac_cru_commit_valid_o && cru_ac_commit_ready_i && cru_ac_end_valid_i
                        && (cru_ac_end_i.kind == EndCommit);
    end
  end

  // ===========================================================================
  // Gang operations
  // ===========================================================================

  gang_with_end : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ac_gang_o.commit_clear == (cru_ac_end_valid_i && (cru_ac_end_i.kind == EndCommit)))
    && (ac_gang_o.abort_clear == (cru_ac_end_valid_i && (cru_ac_end_i.kind == EndAbort))));

  gang_one_cycle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gang_any |=> !gang_any);

  gang_exclusive : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(ac_gang_o.commit_clear && ac_gang_o.abort_clear));

  // ===========================================================================
  // Commit
  // ===========================================================================

  commit_answered_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_cp_commit_done_valid_o |-> commit_open_q);

  commit_not_reaccepted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_accept |-> !commit_open_q || ac_cp_commit_done_valid_o);

  commit_ok_only_at_commit_point : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_cp_commit_done_valid_o && ac_cp_commit_done_ok_o |-> commit_point_q);

  commit_point_answered_ok : assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_point_q |-> ac_cp_commit_done_valid_o && ac_cp_commit_done_ok_o);

  commit_when_drained : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(ac_cru_commit_valid_o) |-> sb_ac_tx_empty_i && !l1m_ac_tx_pending_i
                                     && !l2m_ac_tx_pending_i);

  commit_valid_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_cru_commit_valid_o && !cru_ac_commit_ready_i && !cru_ac_end_valid_i
    |=> ac_cru_commit_valid_o);

  // ===========================================================================
  // Abort and restart
  // ===========================================================================

  abort_valid_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_cru_abort_valid_o && !cru_ac_abort_ready_i && !cru_ac_end_valid_i
    |=> ac_cru_abort_valid_o && $stable(ac_cru_abort_cause_o));

  abort_request_only_active : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_cru_abort_valid_o |-> tx_state_i.active);

  abort_notice_with_end : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_cp_abort_valid_o == ac_gang_o.abort_clear);

  abort_notice_has_cause : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_cp_abort_valid_o |-> ac_cp_abort_o.cause != CauseNone);

  restart_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_cp_restart_valid_o && !cp_ac_restart_done_i |=> ac_cp_restart_valid_o);

  restart_only_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_cp_restart_valid_o |-> !tx_state_i.active);

  // Every request of the aborted transaction is answered or dropped first, in
  // either cache or still in the store buffer output
  restart_after_fills : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(ac_cp_restart_valid_o) |-> !l1m_ac_fills_pending_i && !l2m_ac_fills_pending_i
                                     && !sb_ac_own_pending_i);

  // Unused inputs kept so the bind can connect by name
  logic unused_inputs;
  assign unused_inputs = ^{ac_cp_abort_o.code, tx_state_i.epoch, tx_state_i.level,
                           tx_state_i.stalled, tx_state_i.chain_policy, tx_state_i.init_level, tx_state_i.sig_enable,
                           cru_ac_end_i.cause};

endmodule

bind bft_abort_commit bft_abort_commit_chk u_bft_abort_commit_chk (.*);
