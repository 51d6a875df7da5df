// =============================================================================
// bft_backoff_chk.sv : assertions for the backoff unit
// =============================================================================

module bft_backoff_chk
  import bft_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  input cfg_t                    cfg_i,
  input tx_state_t               tx_state_i,
  input logic                    cru_bo_end_valid_i,
  input tx_end_t                 cru_bo_end_i,
  input backoff_step_t           l1m_bo_step_i,
  input backoff_t                bo_l1m_delay_o,
  input logic                    bo_apb_stall_cycle_o,
  input logic                    bo_apb_futile_valid_o,
  input logic [CounterWidth-1:0] bo_apb_futile_cycles_o
);

  // ===========================================================================
  // Delay bounds
  // ===========================================================================

  // Upper end of the range of the step, the span divided by 8, 4, 2 or 1
  logic [BackoffWidth:0] span;
  logic [BackoffWidth:0] high;

  assign span = (cfg_i.backoff_max > cfg_i.backoff_min) ? cfg_i.backoff_max - cfg_i.backoff_min : '0;
  assign high = cfg_i.backoff_min + (span >> (BackoffSteps - 1 - l1m_bo_step_i));

  delay_in_bounds : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bo_l1m_delay_o >= cfg_i.backoff_min) && ({1'b0, bo_l1m_delay_o} <= high));

  // ===========================================================================
  // Counter pulses
  // ===========================================================================

  // The first cycle after reset has no meaningful past
  stall_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) |-> bo_apb_stall_cycle_o == $past(tx_state_i.active && tx_state_i.stalled));

  futile_after_abort : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $past(rst_ni) |-> bo_apb_futile_valid_o == $past(cru_bo_end_valid_i && (cru_bo_end_i.kind == EndAbort)));

  end_while_active : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cru_bo_end_valid_i |-> tx_state_i.active);

  logic unused_inputs;
  assign unused_inputs = ^{bo_apb_futile_cycles_o, cru_bo_end_i.cause, cfg_i, tx_state_i};

endmodule

bind bft_backoff bft_backoff_chk u_bft_backoff_chk (.*);
