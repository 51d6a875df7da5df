// =============================================================================
// bft_tb_net.sv : per-core fabric channels between subsystems and home
// =============================================================================

module bft_tb_net
  import bft_pkg::*;
  import bft_tb_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // Subsystem side
  input  logic      [NumCores-1:0] core_req_valid_i,
  output logic      [NumCores-1:0] core_req_ready_o,
  input  fab_flit_t [NumCores-1:0] core_req_i,
  output logic      [NumCores-1:0] core_snp_valid_o,
  input  logic      [NumCores-1:0] core_snp_ready_i,
  output fab_flit_t [NumCores-1:0] core_snp_o,
  input  logic      [NumCores-1:0] core_rsp_valid_i,
  output logic      [NumCores-1:0] core_rsp_ready_o,
  input  fab_flit_t [NumCores-1:0] core_rsp_i,
  output logic      [NumCores-1:0] core_dat_valid_o,
  input  logic      [NumCores-1:0] core_dat_ready_i,
  output fab_flit_t [NumCores-1:0] core_dat_o,

  // Home side
  output logic      [NumCores-1:0] home_req_valid_o,
  input  logic      [NumCores-1:0] home_req_ready_i,
  output fab_flit_t [NumCores-1:0] home_req_o,
  input  logic      [NumCores-1:0] home_snp_valid_i,
  output logic      [NumCores-1:0] home_snp_ready_o,
  input  fab_flit_t [NumCores-1:0] home_snp_i,
  output logic      [NumCores-1:0] home_rsp_valid_o,
  input  logic      [NumCores-1:0] home_rsp_ready_i,
  output fab_flit_t [NumCores-1:0] home_rsp_o,
  input  logic      [NumCores-1:0] home_dat_valid_i,
  output logic      [NumCores-1:0] home_dat_ready_o,
  input  fab_flit_t [NumCores-1:0] home_dat_i
);

  // A test may reset the channels of one core alone, which discards every
  // flit in flight to and from it
  logic [NumCores-1:0] core_rst_n = '1;
  logic [NumCores-1:0] chan_rst_n;

  always @(rst_ni or core_rst_n) chan_rst_n = {NumCores{rst_ni}} & core_rst_n;

  for (genvar core = 0; core < NumCores; core++) begin : gen_core

    bft_tb_chan u_req (
      .clk_i       (clk_i),
      .rst_ni      (chan_rst_n[core]),
      .in_valid_i  (core_req_valid_i[core]),
      .in_ready_o  (core_req_ready_o[core]),
      .in_flit_i   (core_req_i[core]),
      .out_valid_o (home_req_valid_o[core]),
      .out_ready_i (home_req_ready_i[core]),
      .out_flit_o  (home_req_o[core])
    );

    bft_tb_chan u_snp (
      .clk_i       (clk_i),
      .rst_ni      (chan_rst_n[core]),
      .in_valid_i  (home_snp_valid_i[core]),
      .in_ready_o  (home_snp_ready_o[core]),
      .in_flit_i   (home_snp_i[core]),
      .out_valid_o (core_snp_valid_o[core]),
      .out_ready_i (core_snp_ready_i[core]),
      .out_flit_o  (core_snp_o[core])
    );

    bft_tb_chan u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (chan_rst_n[core]),
      .in_valid_i  (core_rsp_valid_i[core]),
      .in_ready_o  (core_rsp_ready_o[core]),
      .in_flit_i   (core_rsp_i[core]),
      .out_valid_o (home_rsp_valid_o[core]),
      .out_ready_i (home_rsp_ready_i[core]),
      .out_flit_o  (home_rsp_o[core])
    );

    bft_tb_chan u_dat (
      .clk_i       (clk_i),
      .rst_ni      (chan_rst_n[core]),
      .in_valid_i  (home_dat_valid_i[core]),
      .in_ready_o  (home_dat_ready_o[core]),
      .in_flit_i   (home_dat_i[core]),
      .out_valid_o (core_dat_valid_o[core]),
      .out_ready_i (core_dat_ready_i[core]),
      .out_flit_o  (core_dat_o[core])
    );

  end

endmodule
