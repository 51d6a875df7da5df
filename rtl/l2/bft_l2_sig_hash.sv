// =============================================================================
// bft_l2_sig_hash.sv : H3 bank indices of a line
// =============================================================================

module bft_l2_sig_hash
  import bft_pkg::*;
  import bft_sig_pkg::*;
#(
  parameter int unsigned SigBanks     = 4,
  parameter int unsigned SigIndexBits = 9
) (
  input  line_addr_t                            line_i,
  output logic [SigBanks-1:0][SigIndexBits-1:0] index_o
);

  // Each bank takes the first masks of its row of the table
  if ((SigBanks > SigMaskBanks) || (SigIndexBits > SigMaskBits)) begin : gen_table_check
    $error("signature size exceeds the mask table");
  end

  if (SigMaskWidth != LineAddrWidth) begin : gen_width_check
    $error("signature masks do not match the line address width");
  end

  // ===========================================================================
  // Parity tree per index bit
  // ===========================================================================

  always_comb begin
    for (int unsigned bank = 0; bank < SigBanks; bank++) begin
      for (int unsigned bit_index = 0; bit_index < SigIndexBits; bit_index++) begin
        index_o[bank][bit_index] = ^(line_i & SigMasks[bank][bit_index]);
      end
    end
  end

endmodule
