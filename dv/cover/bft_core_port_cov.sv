// =============================================================================
// bft_core_port_cov.sv : nesting and restart window cover points
// =============================================================================

module bft_core_port_cov
  import bft_pkg::*;
  import bft_cover_pkg::*;
(
  input  logic     clk_i,
  input  logic     rst_ni,
  input  logic     cmd_accept,
  input  cmd_req_t core_cp_cmd_i,
  input  depth_t   depth_q,
  input  logic     in_window,
  input  logic     window_now,
  input  logic     need_abort
);

  logic begin_accept;

  assign begin_accept = cmd_accept && (core_cp_cmd_i.op == CmdBegin);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (begin_accept && !window_now && (depth_q == depth_t'(DepthMax - 1))) begin
        cover_groups::events.sample(EventDepth15);
      end
      if (begin_accept && need_abort) begin
        cover_groups::events.sample(EventNestingOverflow);
      end
      if (begin_accept && in_window) begin
        cover_groups::race.sample(RaceSr4);
      end
    end
  end

endmodule

bind bft_core_port bft_core_port_cov u_bft_core_port_cov (.*);
