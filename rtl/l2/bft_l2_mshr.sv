// =============================================================================
// bft_l2_mshr.sv : fabric requests, writebacks and Data/Grant/Nack intake
// =============================================================================

module bft_l2_mshr
  import bft_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            init_done_i,
  input  core_id_t        core_id_i,
  input  tx_state_t       tx_state_i,

  // Fabric REQ and DAT
  output logic            l2m_fab_req_valid_o,
  input  logic            fab_l2m_req_ready_i,
  output fab_flit_t       l2m_fab_req_o,
  input  logic            fab_l2m_dat_valid_i,
  output logic            l2m_fab_dat_ready_o,
  input  fab_flit_t       fab_l2m_dat_i,

  // Allocation and line match from the L2 pipeline
  input  logic            l2p_l2m_alloc_valid_i,
  output logic            l2m_l2p_alloc_ready_o,
  input  l2_alloc_t       l2p_l2m_alloc_i,
  input  line_addr_t      l2p_l2m_match_line_i,
  output l2m_match_t      l2m_l2p_match_o,

  // Fills to the L2 pipeline
  output logic            l2m_l2p_fill_valid_o,
  input  logic            l2p_l2m_fill_ready_i,
  output l2_fill_t        l2m_l2p_fill_o,
  input  logic            l2p_l2m_fill_done_valid_i,
  input  l2_mshr_idx_t    l2p_l2m_fill_done_i,

  // Writebacks from the L2 pipeline
  input  logic            l2p_l2m_wb_valid_i,
  output logic            l2m_l2p_wb_ready_o,
  input  wb_req_t         l2p_l2m_wb_i,

  // Snoop handler look-up and CompAck
  input  line_addr_t      snp_l2m_look_line_i,
  output l2m_look_rsp_t   l2m_snp_look_o,
  output logic            l2m_snp_compack_valid_o,
  input  logic            snp_l2m_compack_ready_i,
  output line_addr_t      l2m_snp_compack_o,

  // Received Nacks to the conflict resolution unit
  output logic            l2m_cru_nack_valid_o,
  input  logic            cru_l2m_nack_ready_i,
  output nack_info_t      l2m_cru_nack_o,

  // Status
  output logic            l2m_ac_tx_pending_o
);
endmodule
