// =============================================================================
// bft_cru.sv : chain level register and conflict decisions
// =============================================================================

module bft_cru
  import bft_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  core_id_t     core_id_i,
  input  cfg_t         cfg_i,

  // Begin event (depth 0 to 1)
  input  logic         cp_cru_begin_valid_i,
  output logic         cru_cp_begin_ready_o,

  // Snoop decision, applied in the cycle of valid and ready
  input  logic         snp_cru_decide_valid_i,
  output logic         cru_snp_decide_ready_o,
  input  decide_req_t  snp_cru_decide_i,
  output decide_rsp_t  cru_snp_decide_o,

  // Nack received for one of this core's requests
  input  logic         l2m_cru_nack_valid_i,
  output logic         cru_l2m_nack_ready_o,
  input  nack_info_t   l2m_cru_nack_i,

  // Stall status from the L1 MSHRs
  input  logic         l1m_cru_stalled_i,

  // Commit and other aborts from the abort and commit engine
  input  logic         ac_cru_commit_valid_i,
  output logic         cru_ac_commit_ready_o,
  input  logic         ac_cru_abort_valid_i,
  output logic         cru_ac_abort_ready_o,
  input  abort_cause_e ac_cru_abort_cause_i,

  // Transaction end, in the cycle it is applied
  output logic         cru_ac_end_valid_o,
  output tx_end_t      cru_ac_end_o,

  output tx_state_t    tx_state_o,

  // Counter pulses
  output logic         cru_apb_nack_sent_o,
  output logic         cru_apb_nack_received_o
);
endmodule
