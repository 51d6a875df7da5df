// =============================================================================
// bft_l2_signature.sv : read-set signature, parallel Bloom filter in flops
// =============================================================================

module bft_l2_signature
  import bft_pkg::*;
#(
  parameter  int unsigned SigBanks     = 4,
  parameter  int unsigned SigBankBits  = 512,
  localparam int unsigned SigIndexBits = $clog2(SigBankBits)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // Commit or abort
  input  logic                                  ac_sig_clear_i,

  // Insert from the update stage
  input  logic                                  l2p_sig_insert_valid_p2_i,
  input  line_addr_t                            l2p_sig_insert_line_p2_i,
  output logic                                  sig_apb_inserted_p2_o,

  // Lookup by line in the compare stage
  input  line_addr_t                            l2p_sig_look_line_p1_i,
  output logic                                  sig_l2p_look_hit_p1_o,

  // Lookup by bank indices hashed a cycle ahead
  input  logic [SigBanks-1:0][SigIndexBits-1:0] l2p_sig_look_index_p1_i,
  output logic                                  sig_l2p_index_hit_p1_o
);

  if (SigBankBits != (1 << SigIndexBits)) begin : gen_size_check
    $error("SigBankBits must be a power of two");
  end

  typedef logic [SigBanks-1:0][SigIndexBits-1:0] sig_index_t;
  typedef logic [SigBankBits-1:0]                sig_bank_t;

  // ===========================================================================
  // Hashes
  // ===========================================================================

  sig_index_t insert_index;
  sig_index_t look_index;

  bft_l2_sig_hash #(
    .SigBanks     (SigBanks),
    .SigIndexBits (SigIndexBits)
  ) u_insert_hash (
    .line_i  (l2p_sig_insert_line_p2_i),
    .index_o (insert_index)
  );

  bft_l2_sig_hash #(
    .SigBanks     (SigBanks),
    .SigIndexBits (SigIndexBits)
  ) u_look_hash (
    .line_i  (l2p_sig_look_line_p1_i),
    .index_o (look_index)
  );

  // ===========================================================================
  // Filter bits
  // ===========================================================================

  sig_bank_t [SigBanks-1:0] bits_q;
  logic                     insert_fire;

  // Clear wins, because an insert in the cycle of the clear belongs to the
  // transaction that ends
  assign insert_fire = l2p_sig_insert_valid_p2_i && !ac_sig_clear_i;

  // An insert is seen by lookups from the next cycle on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else if (ac_sig_clear_i) begin
      bits_q <= '0;
    end else if (insert_fire) begin
      for (int unsigned bank = 0; bank < SigBanks; bank++) begin
        bits_q[bank][insert_index[bank]] <= 1'b1;
      end
    end
  end

  assign sig_apb_inserted_p2_o = insert_fire;

  // ===========================================================================
  // Lookups
  // ===========================================================================

  // One bit select per bank, hit when every bank has its bit set
  always_comb begin
    sig_l2p_look_hit_p1_o  = 1'b1;
    sig_l2p_index_hit_p1_o = 1'b1;
    for (int unsigned bank = 0; bank < SigBanks; bank++) begin
      sig_l2p_look_hit_p1_o  &= bits_q[bank][look_index[bank]];
      sig_l2p_index_hit_p1_o &= bits_q[bank][l2p_sig_look_index_p1_i[bank]];
    end
  end

endmodule
