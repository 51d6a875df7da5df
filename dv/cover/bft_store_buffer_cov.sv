// =============================================================================
// bft_store_buffer_cov.sv : store buffer occupancy cover point
// =============================================================================

module bft_store_buffer_cov
  import bft_pkg::*;
  import bft_cover_pkg::*;
(
  input  logic    clk_i,
  input  logic    rst_ni,
  input  sb_ptr_t count
);

  always @(posedge clk_i) begin
    if (rst_ni && (count == sb_ptr_t'(SbEntries))) begin
      cover_groups::events.sample(EventStoreBufferFull);
    end
  end

endmodule

bind bft_store_buffer bft_store_buffer_cov u_bft_store_buffer_cov (
  .clk_i  (clk_i),
  .rst_ni (rst_ni),
  .count  (count)
);
