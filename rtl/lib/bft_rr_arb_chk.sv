// =============================================================================
// bft_rr_arb_chk.sv : assertions for the round-robin arbiter
// =============================================================================

module bft_rr_arb_chk #(
  parameter int unsigned Num = 4,
  localparam int unsigned WaitWidth = $clog2(Num + 1)
) (
  input logic           clk_i,
  input logic           rst_ni,
  input logic [Num-1:0] req_i,
  input logic           advance_i,
  input logic [Num-1:0] gnt_o
);

  one_hot_grant : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(gnt_o));

  grant_to_requester : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt_o & ~req_i) == '0);

  grant_when_requested : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (req_i != '0) |-> (gnt_o != '0));

  // ===========================================================================
  // Starvation
  // ===========================================================================

  // Advances that passed over each waiting requester
  logic [WaitWidth-1:0] waited_q [Num];

  for (genvar index = 0; index < Num; index++) begin : gen_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q[index] <= '0;
      end else if (!req_i[index] || (advance_i && gnt_o[index])) begin
        waited_q[index] <= '0;
      end else if (advance_i) begin
        waited_q[index] <= waited_q[index] + 1'b1;
      end
    end

    no_starvation : assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(waited_q[index]) < Num);
  end

endmodule

bind bft_rr_arb bft_rr_arb_chk #(
  .Num (Num)
) u_bft_rr_arb_chk (.*);
