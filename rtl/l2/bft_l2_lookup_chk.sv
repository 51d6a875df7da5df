// =============================================================================
// bft_l2_lookup_chk.sv : assertions for the L2 tag lookup
// =============================================================================

module bft_l2_lookup_chk (
  input logic clk_i,
  input logic rst_ni,
  input logic tag_we_i,
  input logic fwd_tag_q
);

  // ===========================================================================
  // Same-set bypass
  // ===========================================================================

  bypass_after_write : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fwd_tag_q |-> $past(tag_we_i));

endmodule

bind bft_l2_lookup bft_l2_lookup_chk u_l2_lookup_chk (
  .*
);
