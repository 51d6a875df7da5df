// =============================================================================
// bft_core_port.sv : command port, nesting and restart handshake
// =============================================================================

module bft_core_port
  import bft_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        init_done_i,

  // Core command channel
  input  logic        core_cp_cmd_valid_i,
  output logic        cp_core_cmd_ready_o,
  input  cmd_req_t    core_cp_cmd_i,
  output logic        cp_core_cmd_valid_o,
  output cmd_rsp_t    cp_core_cmd_o,

  // Restart handshake
  output logic        cp_core_restart_valid_o,
  input  logic        core_cp_restart_ready_i,
  output restart_t    cp_core_restart_o,

  input  tx_state_t   tx_state_i,

  // Begin event to the conflict resolution unit
  output logic        cp_cru_begin_valid_o,
  input  logic        cru_cp_begin_ready_i,

  // Commit and abort requests to the abort and commit engine
  output logic        cp_ac_commit_valid_o,
  input  logic        ac_cp_commit_ready_i,
  input  logic        ac_cp_commit_done_valid_i,
  input  logic        ac_cp_commit_done_ok_i,
  output logic        cp_ac_abort_valid_o,
  input  logic        ac_cp_abort_ready_i,
  output abort_req_t  cp_ac_abort_o,

  // Abort notice, restart permission and handshake completion
  input  logic        ac_cp_abort_valid_i,
  input  abort_req_t  ac_cp_abort_i,
  input  logic        ac_cp_restart_valid_i,
  output logic        cp_ac_restart_done_o,

  // Status for the register block
  output depth_t      cp_apb_depth_o,
  output abort_req_t  cp_apb_last_abort_o
);
endmodule
