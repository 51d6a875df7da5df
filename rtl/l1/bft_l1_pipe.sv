// =============================================================================
// bft_l1_pipe.sv : L1 load pipelines, store drain, fills, victims, probes
// =============================================================================

module bft_l1_pipe
  import bft_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          init_done_i,
  input  tx_state_t                     tx_state_i,
  input  gang_t                         ac_gang_i,

  // Core load ports
  input  logic     [NumLoadPorts-1:0]   core_l1_ld_valid_i,
  output logic     [NumLoadPorts-1:0]   l1_core_ld_ready_o,
  input  ld_req_t  [NumLoadPorts-1:0]   core_l1_ld_i,
  output logic     [NumLoadPorts-1:0]   l1_core_ld_valid_o,
  output ld_rsp_t  [NumLoadPorts-1:0]   l1_core_ld_o,

  // Store buffer forwarding (request in L0, answer in L1)
  output logic     [NumLoadPorts-1:0]   l1_sb_fwd_valid_o,
  output fwd_req_t [NumLoadPorts-1:0]   l1_sb_fwd_o,
  input  fwd_rsp_t [NumLoadPorts-1:0]   sb_l1_fwd_i,
  input  sb_ptr_t                       sb_l1_tail_i,
  input  sb_ptr_t                       sb_l1_head_i,

  // Store buffer drain
  input  logic                          sb_l1_drain_valid_i,
  output logic                          l1_sb_drain_ready_o,
  input  drain_req_t                    sb_l1_drain_i,
  output logic                          l1_sb_drain_rsp_valid_o,
  output drain_rsp_t                    l1_sb_drain_rsp_o,

  // Miss hand-off: two load pipelines and the drain, accepted in the same cycle
  output logic     [2:0]                l1_l1m_miss_valid_o,
  output miss_t    [2:0]                l1_l1m_miss_o,
  input  logic     [2:0]                l1m_l1_miss_ack_i,

  // Load answers from the L1 MSHRs
  input  logic     [NumLoadPorts-1:0]   l1m_l1_ans_valid_i,
  output logic     [NumLoadPorts-1:0]   l1_l1m_ans_ready_o,
  input  ld_rsp_t  [NumLoadPorts-1:0]   l1m_l1_ans_i,

  // Fills from the L2
  input  logic                          l2_l1_fill_valid_i,
  output logic                          l1_l2_fill_ready_o,
  input  fill_t                         l2_l1_fill_i,
  input  logic [L1MshrEntries-1:0]      l1m_l1_tx_read_i,
  output logic                          l1_l1m_fill_done_valid_o,
  output fill_done_t                    l1_l1m_fill_done_o,

  // Victims to the L2
  output logic                          l1_l2_victim_valid_o,
  input  logic                          l2_l1_victim_ready_i,
  output victim_t                       l1_l2_victim_o,

  // Clean-copy push to the L2
  output logic                          l1_l2_push_valid_o,
  input  logic                          l2_l1_push_ready_i,
  output push_t                         l1_l2_push_o,
  input  logic                          l2_l1_push_rsp_valid_i,
  input  push_rsp_t                     l2_l1_push_rsp_i,

  // Probe port from the snoop handler
  input  logic                          snp_l1_look_valid_i,
  output logic                          l1_snp_look_ready_o,
  input  probe_look_t                   snp_l1_look_i,
  output logic                          l1_snp_look_valid_o,
  output probe_look_rsp_t               l1_snp_look_o,
  input  logic                          snp_l1_act_valid_i,
  output logic                          l1_snp_act_ready_o,
  input  probe_act_t                    snp_l1_act_i,
  output logic                          l1_snp_act_valid_o,
  output probe_act_rsp_t                l1_snp_act_o,

  // Every way of a set holds a write-set line
  output logic                          l1_ac_capacity_o
);
endmodule
