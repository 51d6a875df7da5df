// =============================================================================
// bft_l1_mshr.sv : L1 miss entries, merging and Nack retry
// =============================================================================

module bft_l1_mshr
  import bft_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  tx_state_t                     tx_state_i,
  input  gang_t                         ac_gang_i,

  // Miss hand-off from the L1 pipelines
  input  logic     [2:0]                l1_l1m_miss_valid_i,
  input  miss_t    [2:0]                l1_l1m_miss_i,
  output logic     [2:0]                l1m_l1_miss_ack_o,

  // Requests to the L2
  output logic                          l1m_l2_req_valid_o,
  input  logic                          l2_l1m_req_ready_i,
  output l1_req_t                       l1m_l2_req_o,

  // Fill beats as accepted by the L1 pipeline
  input  logic                          l2_l1_fill_fire_i,
  input  fill_t                         l2_l1_fill_i,
  output logic [L1MshrEntries-1:0]      l1m_l1_tx_read_o,
  input  logic                          l1_l1m_fill_done_valid_i,
  input  fill_done_t                    l1_l1m_fill_done_i,

  // Nack for an entry
  input  logic                          l2m_l1m_nack_valid_i,
  input  l1_mshr_idx_t                  l2m_l1m_nack_i,

  input  backoff_t                      bo_l1m_delay_i,

  // Load answers
  output logic     [NumLoadPorts-1:0]   l1m_l1_ans_valid_o,
  input  logic     [NumLoadPorts-1:0]   l1_l1m_ans_ready_i,
  output ld_rsp_t  [NumLoadPorts-1:0]   l1m_l1_ans_o,

  // Drain miss resolved
  output logic                          l1m_sb_wake_o,

  // Status
  output logic                          l1m_cru_stalled_o,
  output logic                          l1m_ac_tx_pending_o,
  output logic                          l1m_ac_fills_pending_o,
  output logic                          l1m_apb_retry_o
);
endmodule
