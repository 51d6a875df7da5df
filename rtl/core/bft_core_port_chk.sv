// =============================================================================
// bft_core_port_chk.sv : assertions for the core port
// =============================================================================

module bft_core_port_chk
  import bft_pkg::*;
(
  input logic       clk_i,
  input logic       rst_ni,
  input logic       init_done_i,
  input logic       core_cp_cmd_valid_i,
  input logic       cp_core_cmd_ready_o,
  input cmd_req_t   core_cp_cmd_i,
  input logic       cp_core_cmd_valid_o,
  input cmd_rsp_t   cp_core_cmd_o,
  input logic       cp_core_restart_valid_o,
  input logic       core_cp_restart_ready_i,
  input restart_t   cp_core_restart_o,
  input tx_state_t  tx_state_i,
  input logic       cp_cru_begin_valid_o,
  input logic       cru_cp_begin_ready_i,
  input logic       cp_ac_commit_valid_o,
  input logic       ac_cp_commit_ready_i,
  input logic       ac_cp_commit_done_valid_i,
  input logic       ac_cp_commit_done_ok_i,
  input logic       cp_ac_abort_valid_o,
  input logic       ac_cp_abort_ready_i,
  input abort_req_t cp_ac_abort_o,
  input logic       ac_cp_abort_valid_i,
  input abort_req_t ac_cp_abort_i,
  input logic       ac_cp_restart_valid_i,
  input logic       cp_ac_restart_done_o,
  input depth_t     cp_apb_depth_o,
  input abort_req_t cp_apb_last_abort_o
);

  // ===========================================================================
  // Outstanding commands
  // ===========================================================================

  logic cmd_accept;
  logic outstanding_q;

  assign cmd_accept = core_cp_cmd_valid_i && cp_core_cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 1'b0;
    end else if (cmd_accept || cp_core_cmd_valid_o) begin
      outstanding_q <= cmd_accept;
    end
  end

  // ===========================================================================
  // Command channel
  // ===========================================================================

  ready_after_init : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_i |-> !cp_core_cmd_ready_o);

  // One response for every accepted command, in order
  response_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_core_cmd_valid_o |-> outstanding_q);

  accept_when_answered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_accept |-> !outstanding_q || cp_core_cmd_valid_o);

  depth_in_response : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_core_cmd_valid_o |-> cp_core_cmd_o.depth == cp_apb_depth_o);

  aborted_at_depth_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_core_cmd_valid_o && (cp_core_cmd_o.status == CmdAborted) |-> cp_core_cmd_o.depth == '0);

  // Op 3 is legal at the port and answered with an error
  unknown_op_seen : cover property (@(posedge clk_i) disable iff (!rst_ni)
    cmd_accept && !(core_cp_cmd_i.op inside {CmdBegin, CmdCommit, CmdAbort}));

  // ===========================================================================
  // Neighbour requests
  // ===========================================================================

  one_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({cp_cru_begin_valid_o, cp_ac_commit_valid_o, cp_ac_abort_valid_o}));

  begin_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_cru_begin_valid_o && !cru_cp_begin_ready_i |=> cp_cru_begin_valid_o);

  commit_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_ac_commit_valid_o && !ac_cp_commit_ready_i |=> cp_ac_commit_valid_o);

  abort_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_ac_abort_valid_o && !ac_cp_abort_ready_i |=> cp_ac_abort_valid_o && $stable(cp_ac_abort_o));

  begin_from_depth_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_cru_begin_valid_o |-> cp_apb_depth_o == '0);

  // An abort notice may empty the nest while the request waits
  commit_from_depth_one : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(cp_ac_commit_valid_o) |-> cp_apb_depth_o == depth_t'(1));

  abort_cause_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_ac_abort_valid_o |-> cp_ac_abort_o.cause inside {CauseExplicit, CauseNesting});

  // ===========================================================================
  // Restart handshake
  // ===========================================================================

  restart_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_core_restart_valid_o && !core_cp_restart_ready_i |=>
      cp_core_restart_valid_o && $stable(cp_core_restart_o));

  restart_permitted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_core_restart_valid_o |-> ac_cp_restart_valid_i);

  restart_done_on_handshake : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_ac_restart_done_o == (cp_core_restart_valid_o && core_cp_restart_ready_i));

  restart_cause_is_last : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_core_restart_valid_o |-> cp_core_restart_o == restart_t'(cp_apb_last_abort_o));

  // ===========================================================================
  // Neighbour behaviour assumed here
  // ===========================================================================

  begin_activates : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cp_cru_begin_valid_o && cru_cp_begin_ready_i |=> tx_state_i.active);

  // Unused inputs kept so the bind can connect by name
  logic unused_inputs;
  assign unused_inputs = ^{core_cp_cmd_i.code, ac_cp_commit_done_valid_i, ac_cp_commit_done_ok_i,
                           ac_cp_abort_valid_i, ac_cp_abort_i, tx_state_i};

endmodule

bind bft_core_port bft_core_port_chk u_bft_core_port_chk (.*);
