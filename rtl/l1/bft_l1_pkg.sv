// =============================================================================
// bft_l1_pkg.sv : L1 pipeline line state and replacement helpers
// =============================================================================

package bft_l1_pkg;

  import bft_pkg::*;

  // ===========================================================================
  // Line state
  // ===========================================================================

  typedef struct packed {
    mesi_e state;
    logic  read_set;
    logic  write_set;
    logic  leaving;
  } way_state_t;

  typedef way_state_t [L1Ways-1:0] set_state_t;

  localparam int unsigned PlruWidth = L1Ways - 1;
  typedef logic [PlruWidth-1:0] plru_t;

  typedef logic [L1Ways-1:0] way_mask_t;

  // Addressed word of all eight ways
  typedef word_t [L1Ways-1:0] bank_row_t;

  // ===========================================================================
  // Load queue
  // ===========================================================================

  localparam int unsigned LoadSlotWidth = $clog2(LoadQueueDepth);
  localparam int unsigned LoadCands     = LoadQueueDepth + 1;

  typedef logic [LoadSlotWidth-1:0] load_slot_t;

  // A queued load with what was sampled at acceptance
  typedef struct packed {
    ld_req_t req;
    logic    tx_live;
    epoch_t  epoch;
    sb_ptr_t tail;
    logic    no_older;
  } load_entry_t;

  // What stage L1 keeps of a load
  typedef struct packed {
    ld_req_t req;
    logic    tx_live;
    epoch_t  epoch;
  } load_stage_t;

  // ===========================================================================
  // Tree pseudo-LRU
  // ===========================================================================

  // A node bit of one points the next victim at the upper half below it
  function automatic plru_t plru_touch(plru_t bits, l1_way_t way);
    plru_t result;
    result                        = bits;
    result[0]                     = ~way[2];
    result[1 + 32'(way[2])]       = ~way[1];
    result[3 + 32'(way[2:1])]     = ~way[0];
    return result;
  endfunction

  // Follows the tree but turns away from a subtree that holds no candidate
  function automatic l1_way_t plru_pick(plru_t bits, way_mask_t candidates);
    logic    upper;
    logic    lower;
    l1_way_t way;
    logic [1:0] pair;

    lower  = |candidates[3:0];
    upper  = |candidates[7:4];
    way[2] = bits[0] ? upper : !lower;

    lower  = |candidates[{way[2], 2'b00} +: 2];
    upper  = |candidates[{way[2], 2'b10} +: 2];
    way[1] = bits[1 + 32'(way[2])] ? upper : !lower;

    pair   = candidates[{way[2], way[1], 1'b0} +: 2];
    way[0] = bits[3 + 32'({way[2], way[1]})] ? pair[1] : !pair[0];
    return way;
  endfunction

  // Lowest set bit of a way mask
  function automatic l1_way_t way_first(way_mask_t mask);
    l1_way_t way;
    way = '0;
    for (int unsigned index = L1Ways; index > 0; index--) begin
      if (mask[index-1]) begin
        way = l1_way_t'(index - 1);
      end
    end
    return way;
  endfunction

endpackage
