// =============================================================================
// bft_top_cov.sv : fabric message and reset cover points
// =============================================================================

module bft_top_cov
  import bft_pkg::*;
  import bft_cover_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic [NumLoadPorts-1:0] core_ld_valid_i,
  input  logic                    core_st_valid_i,
  input  logic                    core_cmd_valid_i,
  input  logic                    fab_req_valid_o,
  input  logic                    fab_req_ready_i,
  input  fab_flit_t               fab_req_o,
  input  logic                    fab_snp_valid_i,
  input  logic                    fab_snp_ready_o,
  input  fab_flit_t               fab_snp_i,
  input  logic                    fab_rsp_valid_o,
  input  logic                    fab_rsp_ready_i,
  input  fab_flit_t               fab_rsp_o,
  input  logic                    fab_dat_valid_i,
  input  logic                    fab_dat_ready_o,
  input  fab_flit_t               fab_dat_i
);

  function automatic fabric_msg_e received(msg_e msg);
    return (msg == MsgNack) ? FabNackReceived : fabric_msg_e'(msg);
  endfunction

  // Channels busy in the cycle before each reset. The block's valid outputs
  // drop as soon as the reset is asserted, so the first reset cycle is too late.
  logic             reset_seen_q;
  logic [ChanDat:0] busy;
  logic [ChanDat:0] busy_q;

  assign busy = {fab_dat_valid_i, fab_rsp_valid_o, fab_snp_valid_i, fab_req_valid_o,
                 core_cmd_valid_i, core_st_valid_i, (core_ld_valid_i != '0)};

  always @(posedge clk_i) begin
    reset_seen_q <= !rst_ni;
    busy_q       <= busy;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (fab_req_valid_o && fab_req_ready_i) begin
        cover_groups::fabric.sample(fabric_msg_e'(fab_req_o.hdr.msg));
      end
      if (fab_snp_valid_i && fab_snp_ready_o) begin
        cover_groups::fabric.sample(received(fab_snp_i.hdr.msg));
      end
      if (fab_rsp_valid_o && fab_rsp_ready_i) begin
        cover_groups::fabric.sample(fabric_msg_e'(fab_rsp_o.hdr.msg));
      end
      if (fab_dat_valid_i && fab_dat_ready_o) begin
        cover_groups::fabric.sample(received(fab_dat_i.hdr.msg));
      end
    end else if (!reset_seen_q) begin
      for (int channel = ChanLoad; channel <= ChanDat; channel++) begin
        if (busy_q[channel]) begin
          cover_groups::resets.sample(channel_e'(channel));
        end
      end
    end
  end

endmodule

bind bft_top bft_top_cov u_bft_top_cov (.*);
