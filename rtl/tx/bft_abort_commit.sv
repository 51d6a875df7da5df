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
endmodule
