// =============================================================================
// bft_fp_arb.sv : fixed-priority arbiter, lowest index first
// =============================================================================

module bft_fp_arb #(
  parameter int unsigned Num = 4
) (
  input  logic [Num-1:0] req_i,
  output logic [Num-1:0] gnt_o
);

  assign gnt_o = req_i & ~(req_i - 1'b1);

endmodule
