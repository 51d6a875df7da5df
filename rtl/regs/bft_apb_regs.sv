// =============================================================================
// bft_apb_regs.sv : configuration, status and counter registers
// =============================================================================

module bft_apb_regs
  import bft_pkg::*;
#(
  parameter int unsigned ApbAddrWidth = 12
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    init_done_i,

  // APB slave
  input  logic                    apb_psel_i,
  input  logic                    apb_penable_i,
  input  logic                    apb_pwrite_i,
  input  logic [ApbAddrWidth-1:0] apb_paddr_i,
  input  logic [31:0]             apb_pwdata_i,
  output logic                    apb_pready_o,
  output logic [31:0]             apb_prdata_o,
  output logic                    apb_pslverr_o,

  output cfg_t                    cfg_o,

  // Status
  input  tx_state_t               tx_state_i,
  input  depth_t                  cp_apb_depth_i,
  input  abort_req_t              cp_apb_last_abort_i,

  // Counter events
  input  count_evt_t              evt_i
);
endmodule
