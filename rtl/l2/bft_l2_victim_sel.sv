// =============================================================================
// bft_l2_victim_sel.sv : L2 way choice for an install
// =============================================================================

module bft_l2_victim_sel
  import bft_pkg::*;
  import bft_l2_pkg::*;
(
  input  logic [L2Ways-1:0] valid_i,
  input  logic [L2Ways-1:0] hint_i,
  input  logic [L2Ways-1:0] counted_i,
  input  logic [L2Ways-1:0] pinned_i,
  input  logic [L2Ways-1:0] recent_i,
  input  logic              claim_i,
  output victim_kind_e      kind_o,
  output l2_way_t           way_o
);

  // ===========================================================================
  // Candidate classes
  // ===========================================================================

  logic [L2Ways-1:0] free_ways;
  logic [L2Ways-1:0] clean_ways;
  logic [L2Ways-1:0] hinted_ways;
  logic [L2Ways-1:0] tracked_ways;

  // A free way pinned by a claim is taken only by a fill that claimed one
  assign free_ways    = ~valid_i & (claim_i ? pinned_i : ~pinned_i);
  assign clean_ways   = valid_i & ~hint_i & ~counted_i & ~pinned_i;
  assign hinted_ways  = valid_i & hint_i & ~counted_i & ~pinned_i;
  assign tracked_ways = valid_i & counted_i & ~pinned_i;

  // Lowest set way, preferring ways not recently used
  function automatic l2_way_t pick(logic [L2Ways-1:0] ways);
    logic [L2Ways-1:0] old_ways;
    old_ways = ways & ~recent_i;
    if (old_ways == '0) begin
      old_ways = ways;
    end
    pick = '0;
    for (int way = L2Ways - 1; way >= 0; way--) begin
      if (old_ways[way]) begin
        pick = l2_way_t'(way);
      end
    end
  endfunction

  // ===========================================================================
  // Choice: free, clean, hinted, tracked
  // ===========================================================================

  always_comb begin
    kind_o = VictimNone;
    way_o  = '0;
    if (free_ways != '0) begin
      kind_o = VictimFree;
      way_o  = pick(free_ways);
    end else if (clean_ways != '0) begin
      kind_o = VictimClean;
      way_o  = pick(clean_ways);
    end else if (hinted_ways != '0) begin
      kind_o = VictimHinted;
      way_o  = pick(hinted_ways);
    end else if (tracked_ways != '0) begin
      kind_o = VictimTracked;
      way_o  = pick(tracked_ways);
    end
  end

endmodule
