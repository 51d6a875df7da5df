// =============================================================================
// bft_apb_regs_cov.sv : register access and counter cover points
// =============================================================================

module bft_apb_regs_cov
  import bft_pkg::*;
  import bft_regs_pkg::*;
  import bft_cover_pkg::*;
#(
  parameter int unsigned ApbAddrWidth = 12,
  parameter int unsigned CountWidth   = CounterWidth
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   access,
  input  logic                                   mapped,
  input  logic [ApbAddrWidth-1:0]                apb_paddr_i,
  input  logic [NumCounters-1:0]                 count_clear,
  input  logic [NumCounters-1:0][CountWidth-1:0] count_add,
  input  logic [NumCounters-1:0][CountWidth-1:0] count_q
);

  logic saturating;
  logic clear_hit;

  // A counter saturates when its sum carries out
  always_comb begin
    saturating = 1'b0;
    clear_hit  = 1'b0;
    for (int index = 0; index < NumCounters; index++) begin
      saturating |= !count_clear[index] && (count_add[index] != '0)
                    && ((({1'b0, count_q[index]} + {1'b0, count_add[index]}) >> CountWidth) != '0);
      clear_hit  |= count_clear[index] && (count_add[index] != '0);
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (saturating) begin
        cover_groups::events.sample(EventCounterSaturated);
      end
      if (clear_hit) begin
        cover_groups::events.sample(EventCounterClearHit);
      end
      if (access && !mapped && (apb_paddr_i[1:0] == '0)) begin
        cover_groups::events.sample(EventApbUnmapped);
      end
      if (access && !mapped && (apb_paddr_i[1:0] != '0)) begin
        cover_groups::events.sample(EventApbMisaligned);
      end
    end
  end

endmodule

bind bft_apb_regs bft_apb_regs_cov #(
  .ApbAddrWidth (ApbAddrWidth),
  .CountWidth   (CountWidth)
) u_bft_apb_regs_cov (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .access      (access),
  .mapped      (mapped),
  .apb_paddr_i (apb_paddr_i),
  .count_clear (count_clear),
  .count_add   (count_add),
  .count_q     (count_q)
);
