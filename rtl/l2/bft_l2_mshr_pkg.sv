// =============================================================================
// bft_l2_mshr_pkg.sv : L2 MSHR entry formats and index encoders
// =============================================================================

package bft_l2_mshr_pkg;

  import bft_pkg::*;

  // ===========================================================================
  // Entry formats
  // ===========================================================================

  localparam int unsigned WbIdxWidth = $clog2(WbEntries);

  typedef logic [WbIdxWidth-1:0]    wb_idx_t;
  typedef logic [L2MshrEntries-1:0] req_vec_t;
  typedef logic [WbEntries-1:0]     wb_vec_t;

  typedef enum logic [3:0] {
    ReqFree   = 4'd0,
    ReqSend   = 4'd1,
    ReqWait   = 4'd2,
    ReqRecv   = 4'd3,
    ReqFull   = 4'd4,
    ReqFill   = 4'd5,
    ReqAck    = 4'd6,
    ReqAckOut = 4'd7,
    ReqDone   = 4'd8
  } req_phase_e;

  typedef enum logic [1:0] {
    WbFree = 2'd0,
    WbSend = 2'd1,
    WbWait = 2'd2
  } wb_phase_e;

  typedef struct packed {
    line_addr_t   line;
    req_kind_e    req;
    logic         tx;
    epoch_t       epoch;
    origin_e      origin;
    l1_mshr_idx_t l1_idx;
    logic         claim;
  } req_entry_t;

  // Fill hand-off register, with the line data read from the buffer
  typedef struct packed {
    l2_mshr_idx_t  idx;
    line_addr_t    line;
    l2_fill_kind_e kind;
    mesi_e         state;
    logic          tx;
    epoch_t        epoch;
    origin_e       origin;
    l1_mshr_idx_t  l1_idx;
    logic          claim;
  } fill_meta_t;

  // Nacker identity kept until the conflict resolution unit takes it
  typedef struct packed {
    core_id_t core_id;
    level_t   level;
  } nacker_t;

  // ===========================================================================
  // One-hot encoders
  // ===========================================================================

  function automatic l2_mshr_idx_t req_encode(req_vec_t onehot);
    l2_mshr_idx_t idx;
    idx = '0;
    for (int i = 0; i < L2MshrEntries; i++) begin
      if (onehot[i]) begin
        idx |= l2_mshr_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic wb_idx_t wb_encode(wb_vec_t onehot);
    wb_idx_t idx;
    idx = '0;
    for (int k = 0; k < WbEntries; k++) begin
      if (onehot[k]) begin
        idx |= wb_idx_t'(k);
      end
    end
    return idx;
  endfunction

endpackage
