// =============================================================================
// bft_backoff.sv : retry delay and progress counters
// =============================================================================

module bft_backoff
  import bft_pkg::*;
(
  input  logic      clk_i,
  input  logic      rst_ni,
  input  cfg_t      cfg_i,
  input  tx_state_t tx_state_i,

  // Transaction end
  input  logic      cru_bo_end_valid_i,
  input  tx_end_t   cru_bo_end_i,

  // Delay for the next retry, in [backoff_min, backoff_max]
  output backoff_t  bo_l1m_delay_o,

  // Counter pulses
  output logic      bo_apb_stall_cycle_o,
  output logic      bo_apb_futile_valid_o,
  output logic [CounterWidth-1:0] bo_apb_futile_cycles_o
);
endmodule
