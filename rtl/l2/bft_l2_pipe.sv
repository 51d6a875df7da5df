// =============================================================================
// bft_l2_pipe.sv : inclusive L2 tags, state, data and update pipeline
// =============================================================================

module bft_l2_pipe
  import bft_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull,
  parameter int unsigned L2Sets = L2SetsFull
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  output logic            init_done_o,
  input  tx_state_t       tx_state_i,
  input  gang_t           ac_gang_i,

  // L1 MSHR requests
  input  logic            l1m_l2_req_valid_i,
  output logic            l2_l1m_req_ready_o,
  input  l1_req_t         l1m_l2_req_i,

  // Ownership requests from the store buffer
  input  logic            sb_l2_own_valid_i,
  output logic            l2_sb_own_ready_o,
  input  own_req_t        sb_l2_own_i,

  // L1 victims
  input  logic            l1_l2_victim_valid_i,
  output logic            l2_l1_victim_ready_o,
  input  victim_t         l1_l2_victim_i,

  // Clean-copy push
  input  logic            l1_l2_push_valid_i,
  output logic            l2_l1_push_ready_o,
  input  push_t           l1_l2_push_i,
  output logic            l2_l1_push_rsp_valid_o,
  output push_rsp_t       l2_l1_push_rsp_o,

  // Fills to the L1
  output logic            l2_l1_fill_valid_o,
  input  logic            l1_l2_fill_ready_i,
  output fill_t           l2_l1_fill_o,

  // Nack for an L1 MSHR entry
  output logic            l2_l1m_nack_valid_o,
  output l1_mshr_idx_t    l2_l1m_nack_o,

  // L2 MSHRs
  output logic            l2p_l2m_alloc_valid_o,
  input  logic            l2m_l2p_alloc_ready_i,
  output l2_alloc_t       l2p_l2m_alloc_o,
  output line_addr_t      l2p_l2m_match_line_o,
  input  l2m_match_t      l2m_l2p_match_i,
  input  logic            l2m_l2p_fill_valid_i,
  output logic            l2p_l2m_fill_ready_o,
  input  l2_fill_t        l2m_l2p_fill_i,
  output logic            l2p_l2m_fill_done_valid_o,
  output l2_mshr_idx_t    l2p_l2m_fill_done_o,
  output logic            l2p_l2m_wb_valid_o,
  input  logic            l2m_l2p_wb_ready_i,
  output wb_req_t         l2p_l2m_wb_o,

  // Tracked or set-bit line chosen as victim
  output logic            l2_ac_capacity_o

  // Snoop handler connection follows
);
endmodule
