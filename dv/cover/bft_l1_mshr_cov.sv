// =============================================================================
// bft_l1_mshr_cov.sv : L1 miss entry cover points
// =============================================================================

module bft_l1_mshr_cov
  import bft_pkg::*;
  import bft_cover_pkg::*;
#(
  parameter int unsigned Entries = L1MshrEntries
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  gang_t              ac_gang_i,
  input  logic [Entries-1:0] busy,
  input  logic [Entries-1:0] nacked_q,
  input  logic               l2_l1_fill_fire_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (busy == '1) begin
        cover_groups::events.sample(EventL1MshrFull);
      end
      if (ac_gang_i.abort_clear && (nacked_q != '0) && l2_l1_fill_fire_i) begin
        cover_groups::events.sample(EventAbortRetryFill);
      end
    end
  end

endmodule

bind bft_l1_mshr bft_l1_mshr_cov #(
  .Entries (Entries)
) u_bft_l1_mshr_cov (
  .clk_i             (clk_i),
  .rst_ni            (rst_ni),
  .ac_gang_i         (ac_gang_i),
  .busy              (busy),
  .nacked_q          (nacked_q),
  .l2_l1_fill_fire_i (l2_l1_fill_fire_i)
);
