// =============================================================================
// bft_pkg.sv : shared sizes, message formats and channel structs
// =============================================================================

package bft_pkg;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned PaWidth        = 48;
  localparam int unsigned LineOffWidth   = 6;
  localparam int unsigned LineAddrWidth  = PaWidth - LineOffWidth;
  localparam int unsigned WordAddrWidth  = PaWidth - 3;
  localparam int unsigned WordWidth      = 64;
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned WordsPerLine   = 8;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned WordIdxWidth   = 3;
  localparam int unsigned BeatWidth      = 256;
  localparam int unsigned BeatsPerLine   = 2;
  localparam int unsigned LineWidth      = BeatWidth * BeatsPerLine;
  localparam int unsigned ByteMaskWidth  = WordWidth / 8;

  localparam int unsigned CoreIdWidth    = 6;
  localparam int unsigned LevelWidth     = 6;
  localparam int unsigned LevelMax       = (1 << LevelWidth) - 1;
  localparam int unsigned EpochWidth     = 8;
  localparam int unsigned SwCodeWidth    = 8;
  localparam int unsigned DepthWidth     = 4;
  localparam int unsigned DepthMax       = 15;

  localparam int unsigned NumLoadPorts   = 2;
  localparam int unsigned LoadIdWidth    = 4;
  localparam int unsigned LoadQueueDepth = 4;

  localparam int unsigned L1Ways         = 8;
  localparam int unsigned L1WayWidth     = 3;
  localparam int unsigned L1Banks        = 4;
  localparam int unsigned L2Ways         = 16;
  localparam int unsigned L2WayWidth     = 4;

  localparam int unsigned L1MshrEntries  = 16;
  localparam int unsigned L1MshrIdxWidth = 4;
  localparam int unsigned L2MshrEntries  = 32;
  localparam int unsigned L2MshrIdxWidth = 5;
  localparam int unsigned WbEntries      = 8;
  localparam int unsigned SbEntries      = 16;
  localparam int unsigned SbPtrWidth     = 5;

  localparam int unsigned BackoffWidth   = 16;
  localparam int unsigned BackoffSteps   = 4;
  localparam int unsigned BackoffStepWidth = 2;
  localparam int unsigned CounterWidth   = 32;

  // ---------------------------------------------------------------------------
  // Build sizes (sets)
  // ---------------------------------------------------------------------------

  // Each build uses one pair, the testbench and layout configs the others
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned L1SetsFull     = 128;
  localparam int unsigned L2SetsFull     = 1024;
  localparam int unsigned L1SetsLayout   = 32;
  localparam int unsigned L2SetsLayout   = 128;
  localparam int unsigned L1SetsTb       = 4;
  localparam int unsigned L2SetsTb       = 16;
  /* verilator lint_on UNUSEDPARAM */

  // Flop arrays at or below this size, RAM macros above it
  localparam int unsigned RamFlopMaxBits = 4096;

  // ===========================================================================
  // Scalar types
  // ===========================================================================

  typedef logic [LineAddrWidth-1:0]  line_addr_t;
  typedef logic [WordAddrWidth-1:0]  word_addr_t;
  typedef logic [WordWidth-1:0]      word_t;
  typedef logic [ByteMaskWidth-1:0]  byte_mask_t;
  typedef logic [BeatWidth-1:0]      beat_t;
  typedef logic [LineWidth-1:0]      line_data_t;
  typedef logic [CoreIdWidth-1:0]    core_id_t;
  typedef logic [EpochWidth-1:0]     epoch_t;
  typedef logic [SwCodeWidth-1:0]    sw_code_t;
  typedef logic [DepthWidth-1:0]     depth_t;
  typedef logic [LoadIdWidth-1:0]    load_id_t;
  typedef logic [SbPtrWidth-1:0]     sb_ptr_t;
  typedef logic [L1MshrIdxWidth-1:0] l1_mshr_idx_t;
  typedef logic [L2MshrIdxWidth-1:0] l2_mshr_idx_t;
  typedef logic [L1WayWidth-1:0]     l1_way_t;
  typedef logic [L2WayWidth-1:0]     l2_way_t;
  typedef logic [BackoffWidth-1:0]   backoff_t;
  typedef logic [BackoffStepWidth-1:0] backoff_step_t;

  // Chain level: valid bit and value
  typedef struct packed {
    logic                  valid;
    logic [LevelWidth-1:0] value;
  } level_t;

  typedef enum logic [1:0] {
    MesiI = 2'd0,
    MesiS = 2'd1,
    MesiE = 2'd2,
    MesiM = 2'd3
  } mesi_e;

  typedef enum logic [3:0] {
    CauseNone        = 4'd0,
    CauseConflictTx  = 4'd1,
    CauseConflictNtx = 4'd2,
    CauseL1Capacity  = 4'd3,
    CauseL2Capacity  = 4'd4,
    CauseUnderflow   = 4'd5,
    CauseNackOrder   = 4'd6,
    CauseNesting     = 4'd7,
    CauseExplicit    = 4'd8
  } abort_cause_e;

  // Count of cause codes, for tables indexed by cause
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned NumCauses = 9;
  /* verilator lint_on UNUSEDPARAM */

  // ===========================================================================
  // Core port
  // ===========================================================================

  typedef struct packed {
    word_addr_t addr;
    load_id_t   id;
    logic       tx;
  } ld_req_t;

  typedef enum logic {
    LdOk      = 1'b0,
    LdAborted = 1'b1
  } ld_status_e;

  typedef struct packed {
    load_id_t   id;
    word_t      data;
    ld_status_e status;
  } ld_rsp_t;

  typedef struct packed {
    word_addr_t addr;
    byte_mask_t mask;
    word_t      data;
    logic       tx;
  } st_req_t;

  typedef enum logic [1:0] {
    CmdBegin  = 2'd0,
    CmdCommit = 2'd1,
    CmdAbort  = 2'd2
  } cmd_op_e;

  typedef struct packed {
    cmd_op_e  op;
    sw_code_t code;
  } cmd_req_t;

  typedef enum logic [1:0] {
    CmdOk      = 2'd0,
    CmdAborted = 2'd1,
    CmdError   = 2'd2
  } cmd_status_e;

  typedef struct packed {
    cmd_status_e status;
    depth_t      depth;
  } cmd_rsp_t;

  typedef struct packed {
    abort_cause_e cause;
    sw_code_t     code;
  } restart_t;

  // ===========================================================================
  // Fabric messages
  // ===========================================================================

  typedef enum logic [3:0] {
    MsgNone     = 4'd0,
    MsgGetS     = 4'd1,
    MsgGetX     = 4'd2,
    MsgUpgrade  = 4'd3,
    MsgPutM     = 4'd4,
    MsgPutE     = 4'd5,
    MsgFwdGetS  = 4'd6,
    MsgFwdGetX  = 4'd7,
    MsgInv      = 4'd8,
    MsgAck      = 4'd9,
    MsgAckData  = 4'd10,
    MsgNack     = 4'd11,
    MsgCompAck  = 4'd12,
    MsgData     = 4'd13,
    MsgGrant    = 4'd14,
    MsgPutAck   = 4'd15
  } msg_e;

  // Header of every flit on REQ, SNP, RSP and DAT
  typedef struct packed {
    msg_e       msg;
    line_addr_t addr;
    core_id_t   core_id;
    level_t     level;
    logic       tx;
    logic       beat;
    mesi_e      state;
  } fab_hdr_t;

  typedef struct packed {
    fab_hdr_t hdr;
    beat_t    data;
  } fab_flit_t;

  // ===========================================================================
  // Configuration and transaction state
  // ===========================================================================

  typedef struct packed {
    logic                  chain_policy;
    logic [LevelWidth-1:0] init_level;
    backoff_t              backoff_min;
    backoff_t              backoff_max;
  } cfg_t;

  // Broadcast from the conflict resolution unit
  typedef struct packed {
    logic                  active;
    epoch_t                epoch;
    level_t                level;
    logic                  stalled;
    logic                  chain_policy;
    logic [LevelWidth-1:0] init_level;
    logic                  sig_enable;
  } tx_state_t;

  // One-cycle gang operations at the commit point or abort
  typedef struct packed {
    logic commit_clear;
    logic abort_clear;
  } gang_t;

  // ===========================================================================
  // Core port, conflict resolution, abort and commit
  // ===========================================================================

  typedef struct packed {
    abort_cause_e cause;
    sw_code_t     code;
  } abort_req_t;

  typedef enum logic {
    EndCommit = 1'b0,
    EndAbort  = 1'b1
  } end_kind_e;

  typedef struct packed {
    end_kind_e    kind;
    abort_cause_e cause;
  } tx_end_t;

  // Snoop decision request: applied in the cycle it is accepted
  typedef struct packed {
    logic     conflict;
    logic     req_tx;
    core_id_t req_core_id;
    level_t   req_level;
  } decide_req_t;

  typedef struct packed {
    logic   nack;
    logic   abort_self;
    level_t nack_level;
  } decide_rsp_t;

  // Nack received for a request of this core
  typedef struct packed {
    core_id_t nacker_id;
    level_t   nacker_level;
    level_t   sent_level;
    logic     tx;
    epoch_t   epoch;
  } nack_info_t;

  // ===========================================================================
  // L1 pipeline, store buffer and L1 MSHRs
  // ===========================================================================

  typedef struct packed {
    word_addr_t addr;
    sb_ptr_t    tail;
    logic       no_older;
  } fwd_req_t;

  typedef struct packed {
    word_t      data;
    byte_mask_t mask;
  } fwd_rsp_t;

  typedef struct packed {
    word_addr_t addr;
    byte_mask_t mask;
    word_t      data;
    logic       tx;
    epoch_t     epoch;
    sb_ptr_t    ptr;
    logic       own_open;
    logic       dead;
  } drain_req_t;

  typedef enum logic [1:0] {
    DrainDone  = 2'd0,
    DrainMiss  = 2'd1,
    DrainRetry = 2'd2,
    DrainDrop  = 2'd3
  } drain_status_e;

  typedef struct packed {
    sb_ptr_t       ptr;
    drain_status_e status;
  } drain_rsp_t;

  typedef enum logic {
    MissLoad  = 1'b0,
    MissDrain = 1'b1
  } miss_kind_e;

  typedef enum logic [1:0] {
    ReqGetS    = 2'd0,
    ReqGetX    = 2'd1,
    ReqUpgrade = 2'd2
  } req_kind_e;

  // Miss hand-off from an L1 pipeline stage to the L1 MSHRs
  typedef struct packed {
    line_addr_t                line;
    logic [WordIdxWidth-1:0]   word;
    miss_kind_e                kind;
    req_kind_e                 req;
    logic                      port;
    load_id_t                  id;
    logic                      tx;
    epoch_t                    epoch;
    word_t                     fwd_data;
    byte_mask_t                fwd_mask;
  } miss_t;

  // L1 MSHR request to the L2
  typedef struct packed {
    line_addr_t   line;
    req_kind_e    req;
    logic         tx;
    epoch_t       epoch;
    l1_mshr_idx_t idx;
  } l1_req_t;

  typedef enum logic {
    FillData  = 1'b0,
    FillGrant = 1'b1
  } fill_kind_e;

  // L2 to L1 fill beat; a Grant is one flit without data
  typedef struct packed {
    l1_mshr_idx_t idx;
    line_addr_t   line;
    fill_kind_e   kind;
    logic         beat;
    mesi_e        state;
    logic         cancel;
    beat_t        data;
  } fill_t;

  typedef struct packed {
    l1_mshr_idx_t idx;
    logic         installed;
    l1_way_t      way;
  } fill_done_t;

  // L1 victim handed to the L2
  typedef struct packed {
    line_addr_t line;
    mesi_e      state;
    logic       read_set;
    epoch_t     epoch;
    line_data_t data;
  } victim_t;

  // Clean-copy push of an M line before its first transactional write
  typedef struct packed {
    line_addr_t line;
    line_data_t data;
  } push_t;

  typedef struct packed {
    line_addr_t line;
    logic       accepted;
  } push_rsp_t;

  // Ownership request from the store buffer
  typedef struct packed {
    line_addr_t line;
    logic       tx;
    epoch_t     epoch;
  } own_req_t;

  // ---------------------------------------------------------------------------
  // L1 probe port: lookup locks the line, act names its lock, applies and unlocks
  // ---------------------------------------------------------------------------

  localparam int unsigned ProbeTagWidth  = 3;
  localparam int unsigned ProbeLocks     = 1 << ProbeTagWidth;
  localparam int unsigned ProbeLockWidth = $clog2(ProbeLocks);
  typedef logic [ProbeTagWidth-1:0]  probe_tag_t;
  typedef logic [ProbeLockWidth-1:0] probe_lock_t;

  typedef enum logic [1:0] {
    ProbeNone      = 2'd0,
    ProbeInv       = 2'd1,
    ProbeDowngrade = 2'd2
  } probe_action_e;

  typedef struct packed {
    probe_tag_t tag;
    line_addr_t line;
  } probe_look_t;

  typedef struct packed {
    probe_tag_t  tag;
    probe_lock_t lock;
    logic        hit;
    l1_way_t     way;
    mesi_e       state;
    logic        read_set;
    logic        write_set;
  } probe_look_rsp_t;

  // The line and way repeat the look answer, so the act reaches the line state
  // without a lock table read. A cancel also drops the L1 fill of the line.
  typedef struct packed {
    probe_tag_t    tag;
    probe_lock_t   lock;
    line_addr_t    line;
    l1_way_t       way;
    probe_action_e action;
    logic          read_data;
    logic          cancel_fill;
  } probe_act_t;

  // A dirty answer carries beat 0, and beat 1 follows in the next cycle
  typedef struct packed {
    probe_tag_t tag;
    logic       dirty;
    beat_t      data;
  } probe_act_rsp_t;

  // ===========================================================================
  // L2 pipeline and L2 MSHRs
  // ===========================================================================

  typedef enum logic [1:0] {
    OriginL1   = 2'd0,
    OriginOwn  = 2'd1
  } origin_e;

  typedef struct packed {
    line_addr_t   line;
    req_kind_e    req;
    logic         tx;
    epoch_t       epoch;
    origin_e      origin;
    l1_mshr_idx_t l1_idx;
    logic         claim;
    logic         reserve;
  } l2_alloc_t;

  typedef enum logic [1:0] {
    L2FillData  = 2'd0,
    L2FillGrant = 2'd1,
    L2FillNack  = 2'd2
  } l2_fill_kind_e;

  // Data, Grant or Nack from the fabric, whole line, handed to the L2 pipeline
  typedef struct packed {
    l2_mshr_idx_t  idx;
    line_addr_t    line;
    l2_fill_kind_e kind;
    mesi_e        state;
    logic         tx;
    epoch_t       epoch;
    origin_e      origin;
    l1_mshr_idx_t l1_idx;
    logic         claim;
    line_data_t   data;
  } l2_fill_t;

  // L2 victim written back through the writeback buffer
  typedef struct packed {
    line_addr_t line;
    logic       dirty;
    line_data_t data;
  } wb_req_t;

  // Line match for the L2 pipeline, and a writeback entry free and not reserved
  typedef struct packed {
    logic mshr_hit;
    logic wb_hit;
    logic wb_spare;
  } l2m_match_t;

  typedef struct packed {
    logic         wb_hit;
    logic         wb_dirty;
    line_data_t   wb_data;
    logic         mshr_hit;
    req_kind_e    mshr_req;
  } l2m_look_rsp_t;

  // ===========================================================================
  // Counter events
  // ===========================================================================

  typedef struct packed {
    logic                 commit_event;
    logic                 abort_event;
    abort_cause_e         abort_cause;
    logic                 nack_sent;
    logic                 nack_received;
    logic                 retry;
    logic                 stall_cycle;
    logic                 futile_valid;
    logic [CounterWidth-1:0] futile_cycles;
    logic                 dropped_store;
    logic                 sig_insert;
    logic                 sig_conflict;
  } count_evt_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // The word index bits are dropped on purpose
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic line_addr_t word_to_line(word_addr_t addr);
    return addr[WordAddrWidth-1:WordIdxWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Rank (level, -core id): true when a outranks b
  function automatic logic rank_above(level_t a_level, core_id_t a_id,
                                      level_t b_level, core_id_t b_id);
    if (a_level.valid != b_level.valid) return a_level.valid;
    if (a_level.valid && (a_level.value != b_level.value)) return a_level.value > b_level.value;
    return a_id < b_id;
  endfunction

endpackage
