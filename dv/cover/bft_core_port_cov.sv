// =============================================================================
// bft_core_port_cov.sv : command, nesting and restart window cover points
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
  input  logic     need_begin,
  input  logic     need_commit,
  input  logic     need_abort,
  input  logic     at_depth_zero,
  input  logic     ac_cp_commit_done_valid_i,
  input  logic     ac_cp_commit_done_ok_i
);

  logic begin_accept;

  assign begin_accept = cmd_accept && (core_cp_cmd_i.op == CmdBegin);

  // ===========================================================================
  // Command row
  // ===========================================================================

  // A row is taken at acceptance in the order the port decides it, except for
  // the outermost COMMIT, whose row is known only when the commit is done
  logic         row_valid;
  command_row_e row;

  always_comb begin
    row_valid = cmd_accept && !need_commit;
    row       = RowWindow;
    if (need_begin) begin
      row = RowBeginStart;
    end else if (need_abort) begin
      row = (core_cp_cmd_i.op == CmdAbort) ? RowAbortExplicit : RowBeginNesting;
    end else if (window_now) begin
      row = RowWindow;
    end else if (core_cp_cmd_i.op == CmdBegin) begin
      row = RowBeginCount;
    end else if (core_cp_cmd_i.op == CmdCommit) begin
      row = at_depth_zero ? RowCommitError : RowCommitCount;
    end else if (core_cp_cmd_i.op == CmdAbort) begin
      row = RowAbortError;
    end else begin
      row_valid = 1'b0;
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (begin_accept && !window_now && (depth_q == depth_t'(DepthMax - 1))) begin
        cover_groups::events.sample(EventDepth15);
      end
      if (begin_accept && need_abort) begin
        cover_groups::events.sample(EventNestingOverflow);
      end
      if (row_valid) begin
        cover_groups::command.sample(row);
      end
      if (ac_cp_commit_done_valid_i) begin
        cover_groups::command.sample(ac_cp_commit_done_ok_i ? RowCommitOk : RowCommitAborted);
      end
      if (begin_accept && in_window) begin
        cover_groups::race.sample(RaceSr4);
      end
    end
  end

endmodule

bind bft_core_port bft_core_port_cov u_bft_core_port_cov (.*);
