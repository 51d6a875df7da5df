// =============================================================================
// bft_l2_pkg.sv : structs between the L2 pipeline and snoop handler
// =============================================================================

package bft_l2_pkg;

  import bft_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SnpEntries     = 1 << ProbeTagWidth;
  localparam int unsigned SnpIdxWidth    = ProbeTagWidth;
  localparam int unsigned SnpDataSlots   = 4;
  localparam int unsigned SnpSlotWidth   = 2;
  localparam int unsigned FillQueueDepth = 4;

  // Busy lines: fill queue entries, the fill sent to the L1 and not yet
  // installed, the writeback register
  localparam int unsigned FillMarks      = FillQueueDepth + 1;
  localparam int unsigned BusyLines      = FillMarks + 1;

  typedef logic [SnpIdxWidth-1:0]  snp_idx_t;
  typedef logic [SnpSlotWidth-1:0] snp_slot_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } line_mark_t;

  // A permission fill gives write permission to a line that the L1 held when
  // it asked. Snoops of such a line do not wait for the install.
  typedef struct packed {
    logic       valid;
    logic       permission;
    line_addr_t line;
  } busy_mark_t;

  // ===========================================================================
  // Snoop passes through the L2 pipeline
  // ===========================================================================

  typedef enum logic {
    SnpPassLookup = 1'b0,
    SnpPassUpdate = 1'b1
  } snp_pass_e;

  // A lookup locks the line until its update pass (or the release) is issued
  typedef struct packed {
    snp_pass_e  op;
    snp_idx_t   idx;
    line_addr_t line;
    logic       read_data;
    mesi_e      state;
    logic       kept;
    logic       clear_hint;
    logic       write_data;
    line_data_t data;
  } snp_pass_t;

  // The fill fields describe an L1 fill of the line that is granted and not
  // yet installed, with the set bits that its install would write
  typedef struct packed {
    snp_idx_t idx;
    logic     hit;
    mesi_e    state;
    logic     hint;
    logic     tracked;
    logic     fill_pending;
    logic     fill_read;
    logic     fill_write;
  } snp_look_t;

  typedef struct packed {
    snp_idx_t idx;
    logic     beat;
    beat_t    data;
  } snp_beat_t;

  // ===========================================================================
  // Snoop entries
  // ===========================================================================

  typedef enum logic [1:0] {
    KindFwdGetS = 2'd0,
    KindFwdGetX = 2'd1,
    KindInv     = 2'd2,
    KindEvict   = 2'd3
  } snp_kind_e;

  typedef struct packed {
    snp_kind_e  kind;
    line_addr_t line;
    core_id_t   core_id;
    logic       tx;
    level_t     level;
    snp_slot_t  slot;
  } snp_req_t;

  typedef struct packed {
    logic  hit;
    mesi_e state;
    logic  hint;
    logic  tracked;
    logic  fill_pending;
    logic  fill_read;
    logic  fill_write;
  } snp_l2_result_t;

  // ===========================================================================
  // L2 pipeline operations
  // ===========================================================================

  typedef enum logic [2:0] {
    OpSnoop  = 3'd0,
    OpFill   = 3'd1,
    OpVictim = 3'd2,
    OpPush   = 3'd3,
    OpReq    = 3'd4,
    OpOwn    = 3'd5
  } l2_op_e;

  // Snoop passes granted past a waiting fill or L1 request before lookups are held
  localparam int unsigned StarvePasses = 16;

  // ===========================================================================
  // Data beats read in P3 and P4
  // ===========================================================================

  typedef enum logic [1:0] {
    DestNone  = 2'd0,
    DestFill  = 2'd1,
    DestSnoop = 2'd2,
    DestWb    = 2'd3
  } data_dest_e;

  // ===========================================================================
  // Victim choice
  // ===========================================================================

  typedef enum logic [2:0] {
    VictimFree    = 3'd0,
    VictimClean   = 3'd1,
    VictimHinted  = 3'd2,
    VictimTracked = 3'd3,
    VictimNone    = 3'd4
  } victim_kind_e;

endpackage
