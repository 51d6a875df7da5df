// =============================================================================
// bft_lfsr_chk.sv : assertions for the LFSR
// =============================================================================

module bft_lfsr_chk (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        en_i,
  input logic [15:0] value_o
);

  never_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    value_o != '0);

  held_when_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !en_i |=> $stable(value_o));

endmodule

bind bft_lfsr bft_lfsr_chk u_bft_lfsr_chk (.*);
