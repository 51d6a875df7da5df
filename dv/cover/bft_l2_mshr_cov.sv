// =============================================================================
// bft_l2_mshr_cov.sv : L2 request, writeback entry and Upgrade cover points
// =============================================================================

module bft_l2_mshr_cov
  import bft_pkg::*;
  import bft_cover_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic [L2MshrEntries-1:0] req_free,
  input  logic [WbEntries-1:0]     wb_free,
  input  logic                     upgrade_data
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (req_free == '0) begin
        cover_groups::events.sample(EventL2MshrFull);
        cover_groups::race.sample(RaceDr8);
      end
      if (upgrade_data) begin
        cover_groups::events.sample(EventUpgradeData);
      end
      if (wb_free == '0) begin
        cover_groups::events.sample(EventWritebackFull);
      end
    end
  end

endmodule

bind bft_l2_mshr bft_l2_mshr_cov u_bft_l2_mshr_cov (
  .clk_i    (clk_i),
  .rst_ni   (rst_ni),
  .req_free (req_free),
  .wb_free  (wb_free),
  .upgrade_data (dat_first && dat_is_data && (req_dat_hit != '0)
                 && (req_entry_q[dat_idx].req == bft_pkg::ReqUpgrade))
);
