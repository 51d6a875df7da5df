// =============================================================================
// bft_l2_signature_chk.sv : assertions for the read-set signature
// =============================================================================

module bft_l2_signature_chk
  import bft_pkg::*;
  import bft_sig_pkg::*;
#(
  parameter  int unsigned SigBanks     = 4,
  parameter  int unsigned SigBankBits  = 512,
  localparam int unsigned SigIndexBits = $clog2(SigBankBits)
) (
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic                                  ac_sig_clear_i,
  input logic                                  l2p_sig_insert_valid_p2_i,
  input line_addr_t                            l2p_sig_insert_line_p2_i,
  input logic                                  sig_apb_inserted_p2_o,
  input line_addr_t                            l2p_sig_look_line_p1_i,
  input logic                                  sig_l2p_look_hit_p1_o,
  input logic [SigBanks-1:0][SigIndexBits-1:0] l2p_sig_look_index_p1_i,
  input logic                                  sig_l2p_index_hit_p1_o,
  input logic [SigBanks-1:0][SigIndexBits-1:0] insert_index,
  input logic [SigBanks-1:0][SigIndexBits-1:0] look_index,
  input logic [SigBanks-1:0][SigBankBits-1:0]  bits_q
);

  typedef logic [SigBanks-1:0][SigIndexBits-1:0] sig_index_t;
  typedef logic [SigBanks-1:0][SigBankBits-1:0]  sig_bits_t;

  // ===========================================================================
  // Mirror of the hash and the filter
  // ===========================================================================

  // Parity taken bit by bit from the package table
  function automatic sig_index_t mirror_index(line_addr_t line);
    sig_index_t index;
    for (int unsigned bank = 0; bank < SigBanks; bank++) begin
      for (int unsigned bit_index = 0; bit_index < SigIndexBits; bit_index++) begin
        logic parity;
        parity = 1'b0;
        for (int unsigned address = 0; address < LineAddrWidth; address++) begin
          if (SigMasks[bank][bit_index][address]) begin
            parity = parity ^ line[address];
          end
        end
        index[bank][bit_index] = parity;
      end
    end
    return index;
  endfunction

  function automatic logic mirror_hit(sig_bits_t bits, sig_index_t index);
    for (int unsigned bank = 0; bank < SigBanks; bank++) begin
      if (!bits[bank][index[bank]]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Next filter state of an insert, before any clear
  function automatic sig_bits_t mirror_insert(sig_bits_t bits, sig_index_t index);
    for (int unsigned bank = 0; bank < SigBanks; bank++) begin
      bits[bank][index[bank]] = 1'b1;
    end
    return bits;
  endfunction

  logic insert_fire;

  assign insert_fire = l2p_sig_insert_valid_p2_i && !ac_sig_clear_i;

  // ===========================================================================
  // Hash
  // ===========================================================================

  insert_index_parity : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2p_sig_insert_valid_p2_i |-> insert_index == mirror_index(l2p_sig_insert_line_p2_i));

  look_index_parity : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(l2p_sig_look_line_p1_i) |-> look_index == mirror_index(l2p_sig_look_line_p1_i));

  // ===========================================================================
  // Filter state
  // ===========================================================================

  inserted_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sig_apb_inserted_p2_o == insert_fire);

  // Flops whose start value is random see no reset edge when the reset is
  // low from time zero, so they clear at the first clock edge in reset
  reset_empties : assert property (@(posedge clk_i)
    !rst_ni |=> bits_q == '0);

  clear_empties : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ac_sig_clear_i |=> bits_q == '0);

  // Without a clear the filter gains exactly the bits of the insert
  next_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !ac_sig_clear_i |=> bits_q == (($past(l2p_sig_insert_valid_p2_i))
                                   ? mirror_insert($past(bits_q), $past(insert_index))
                                   : $past(bits_q)));

  insert_seen_next : assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_fire |=> mirror_hit(bits_q, mirror_index($past(l2p_sig_insert_line_p2_i))));

  look_hit_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(look_index) |-> sig_l2p_look_hit_p1_o == mirror_hit(bits_q, look_index));

  index_hit_matches : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(l2p_sig_look_index_p1_i)
    |-> sig_l2p_index_hit_p1_o == mirror_hit(bits_q, l2p_sig_look_index_p1_i));

  // ===========================================================================
  // Inserted lines hit until a clear
  // ===========================================================================

  bit inserted_lines [line_addr_t];
  bit inserted_indices [sig_index_t];

  function automatic void remember(line_addr_t line);
    inserted_lines[line] = 1'b1;
    inserted_indices[mirror_index(line)] = 1'b1;
  endfunction

  // Lookups are compared here, before the sets move, as the concurrent
  // assertions would sample the sets after this block updates them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inserted_lines.delete();
      inserted_indices.delete();
    end else begin
      if (!$isunknown(l2p_sig_look_line_p1_i)
          && inserted_lines.exists(l2p_sig_look_line_p1_i)) begin
        inserted_line_hits : assert (sig_l2p_look_hit_p1_o)
        else $error("inserted line %h misses", l2p_sig_look_line_p1_i);
      end
      if (!$isunknown(l2p_sig_look_index_p1_i)
          && inserted_indices.exists(l2p_sig_look_index_p1_i)) begin
        inserted_index_hits : assert (sig_l2p_index_hit_p1_o)
        else $error("indices %h of an inserted line miss", l2p_sig_look_index_p1_i);
      end
      if (ac_sig_clear_i) begin
        inserted_lines.delete();
        inserted_indices.delete();
      end else if (insert_fire) begin
        remember(l2p_sig_insert_line_p2_i);
      end
    end
  end

endmodule

bind bft_l2_signature bft_l2_signature_chk #(
  .SigBanks    (SigBanks),
  .SigBankBits (SigBankBits)
) u_l2_signature_chk (
  .*
);
