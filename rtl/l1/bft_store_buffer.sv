// =============================================================================
// bft_store_buffer.sv : retired stores, forwarding, drain and ownership
// =============================================================================

module bft_store_buffer
  import bft_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          init_done_i,
  input  tx_state_t                     tx_state_i,
  input  gang_t                         ac_gang_i,

  // Core store port
  input  logic                          core_sb_st_valid_i,
  output logic                          sb_core_st_ready_o,
  input  st_req_t                       core_sb_st_i,

  // Forwarding to the load pipelines
  input  logic     [NumLoadPorts-1:0]   l1_sb_fwd_valid_i,
  input  fwd_req_t [NumLoadPorts-1:0]   l1_sb_fwd_i,
  output fwd_rsp_t [NumLoadPorts-1:0]   sb_l1_fwd_o,
  output sb_ptr_t                       sb_l1_tail_o,
  output sb_ptr_t                       sb_l1_head_o,

  // Drain to the L1
  output logic                          sb_l1_drain_valid_o,
  input  logic                          l1_sb_drain_ready_i,
  output drain_req_t                    sb_l1_drain_o,
  input  logic                          l1_sb_drain_rsp_valid_i,
  input  drain_rsp_t                    l1_sb_drain_rsp_i,
  input  logic                          l1m_sb_wake_i,

  // Ownership requests to the L2
  output logic                          sb_l2_own_valid_o,
  input  logic                          l2_sb_own_ready_i,
  output own_req_t                      sb_l2_own_o,

  // Status
  output logic                          sb_ac_tx_empty_o,
  output logic                          sb_apb_dropped_o
);
endmodule
