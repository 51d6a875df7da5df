// =============================================================================
// bft_rr_arb.sv : round-robin arbiter
// =============================================================================

module bft_rr_arb #(
  parameter int unsigned Num = 4
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic [Num-1:0] req_i,
  input  logic           advance_i,
  output logic [Num-1:0] gnt_o
);

  logic [Num-1:0] mask_q;
  logic [Num-1:0] masked_req;
  logic [Num-1:0] masked_gnt;
  logic [Num-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;

  bft_fp_arb #(
    .Num (Num)
  ) u_masked (
    .req_i (masked_req),
    .gnt_o (masked_gnt)
  );

  bft_fp_arb #(
    .Num (Num)
  ) u_plain (
    .req_i (req_i),
    .gnt_o (plain_gnt)
  );

  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;

  // Requesters above the last grant go first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (gnt_o != '0)) begin
      mask_q <= ~(((gnt_o - 1'b1) | gnt_o));
    end
  end

endmodule
