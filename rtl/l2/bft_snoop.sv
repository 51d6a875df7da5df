// =============================================================================
// bft_snoop.sv : forward and invalidation handling, RSP channel
// =============================================================================

module bft_snoop
  import bft_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic            init_done_i,
  input  core_id_t        core_id_i,
  input  tx_state_t       tx_state_i,

  // Fabric SNP and RSP
  input  logic            fab_snp_valid_i,
  output logic            snp_fab_ready_o,
  input  fab_flit_t       fab_snp_i,
  output logic            snp_fab_rsp_valid_o,
  input  logic            fab_snp_rsp_ready_i,
  output fab_flit_t       snp_fab_rsp_o,

  // L1 probe port
  output logic            snp_l1_look_valid_o,
  input  logic            l1_snp_look_ready_i,
  output probe_look_t     snp_l1_look_o,
  input  logic            l1_snp_look_valid_i,
  input  probe_look_rsp_t l1_snp_look_i,
  output logic            snp_l1_act_valid_o,
  input  logic            l1_snp_act_ready_i,
  output probe_act_t      snp_l1_act_o,
  input  logic            l1_snp_act_valid_i,
  input  probe_act_rsp_t  l1_snp_act_i,

  // Conflict decision
  output logic            snp_cru_decide_valid_o,
  input  logic            cru_snp_decide_ready_i,
  output decide_req_t     snp_cru_decide_o,
  input  decide_rsp_t     cru_snp_decide_i,

  // L2 MSHR look-up and CompAck
  output line_addr_t      snp_l2m_look_line_o,
  input  l2m_look_rsp_t   l2m_snp_look_i,
  input  logic            l2m_snp_compack_valid_i,
  output logic            snp_l2m_compack_ready_o,
  input  line_addr_t      l2m_snp_compack_i

  // L2 pipeline connection follows
);
endmodule
