// =============================================================================
// bft_store_buffer_cov.sv : store buffer occupancy and dropped store cover points
// =============================================================================

module bft_store_buffer_cov
  import bft_pkg::*;
  import bft_cover_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  input  sb_ptr_t count,
  input  logic    tx_store_outside
);

  always @(posedge clk_i) begin
    if (rst_ni && (count == sb_ptr_t'(SbEntries))) begin
      cover_groups::events.sample(EventStoreBufferFull);
    end
    if (rst_ni && tx_store_outside) begin
      cover_groups::events.sample(EventTxStoreOutside);
    end
  end

endmodule

bind bft_store_buffer bft_store_buffer_cov u_bft_store_buffer_cov (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .count  (count),
  .tx_store_outside (st_fire && core_sb_st_i.tx && !tx_state_i.active)
);
