// =============================================================================
// bft_cover_pkg.sv : cover groups of the verification plan
// =============================================================================

package bft_cover_pkg;

  import bft_pkg::*;

  // ===========================================================================
  // Sampled values
  // ===========================================================================

  // Receiver cases of the chain-level policy, from the levels alone
  typedef enum logic [2:0] {
    Case1  = 3'd0,
    Case2  = 3'd1,
    Case3  = 3'd2,
    Case3b = 3'd3,
    Case4  = 3'd4,
    Case5  = 3'd5,
    Case6  = 3'd6
  } resolution_case_e;

  // Requester rows, in table order, with the two underflow outcomes apart
  typedef enum logic [2:0] {
    RowHighNacker     = 3'd0,
    RowHighUnderflow  = 3'd1,
    RowLowNacker      = 3'd2,
    RowLowUnderflow   = 3'd3,
    RowEqualLoser     = 3'd4,
    RowStaleLevel     = 3'd5,
    RowKeep           = 3'd6
  } requester_row_e;

  typedef enum logic [1:0] {
    SnpFwdGetS = 2'd0,
    SnpFwdGetX = 2'd1,
    SnpInv     = 2'd2
  } snoop_msg_e;

  typedef enum logic [4:0] {
    EventLevelSaturated   = 5'd0,
    EventStaleLevel       = 5'd1,
    EventEqualStalled     = 5'd2,
    EventAbortRetryFill   = 5'd3,
    EventEvictReadStalled = 5'd4,
    EventDepth15          = 5'd5,
    EventNestingOverflow  = 5'd6,
    EventL1MshrFull       = 5'd7,
    EventL2MshrFull       = 5'd8,
    EventWritebackFull    = 5'd9,
    EventStoreBufferFull  = 5'd10,
    EventLoadQueueFull    = 5'd11,
    EventUpgradeData      = 5'd12,
    EventUpgradeGrantKept = 5'd13,
    EventForwardPutM      = 5'd14,
    EventForwardPutE      = 5'd15,
    EventSnoopHeld        = 5'd16,
    EventTxLoadOutside    = 5'd17,
    EventTxStoreOutside   = 5'd18,
    EventPlainStoreWrite  = 5'd19,
    EventCounterSaturated = 5'd20,
    EventCounterClearHit  = 5'd21,
    EventApbUnmapped      = 5'd22,
    EventApbMisaligned    = 5'd23,
    EventNackersLevel     = 5'd24,
    EventNackersCoreId    = 5'd25
  } cover_event_e;

  // Rows of the command table, in table order
  typedef enum logic [3:0] {
    RowBeginStart    = 4'd0,
    RowBeginCount    = 4'd1,
    RowBeginNesting  = 4'd2,
    RowCommitError   = 4'd3,
    RowCommitCount   = 4'd4,
    RowCommitOk      = 4'd5,
    RowCommitAborted = 4'd6,
    RowAbortError    = 4'd7,
    RowAbortExplicit = 4'd8,
    RowWindow        = 4'd9
  } command_row_e;

  // Two CRU events ready in one cycle, the earlier one first
  typedef enum logic [3:0] {
    PairDecideNack   = 4'd0,
    PairDecideAbort  = 4'd1,
    PairDecideCommit = 4'd2,
    PairDecideBegin  = 4'd3,
    PairNackAbort    = 4'd4,
    PairNackCommit   = 4'd5,
    PairNackBegin    = 4'd6,
    PairAbortCommit  = 4'd7,
    PairAbortBegin   = 4'd8,
    PairCommitBegin  = 4'd9
  } event_pair_e;

  // Fabric messages as sent or received, coded as msg_e except the received
  // Nack, which takes the unused code 0
  typedef enum logic [3:0] {
    FabNackReceived = 4'd0,
    FabGetS         = 4'd1,
    FabGetX         = 4'd2,
    FabUpgrade      = 4'd3,
    FabPutM         = 4'd4,
    FabPutE         = 4'd5,
    FabFwdGetS      = 4'd6,
    FabFwdGetX      = 4'd7,
    FabInv          = 4'd8,
    FabAck          = 4'd9,
    FabAckData      = 4'd10,
    FabNackSent     = 4'd11,
    FabCompAck      = 4'd12,
    FabData         = 4'd13,
    FabGrant        = 4'd14,
    FabPutAck       = 4'd15
  } fabric_msg_e;

  typedef enum logic [2:0] {
    ChanLoad    = 3'd0,
    ChanStore   = 3'd1,
    ChanCommand = 3'd2,
    ChanReq     = 3'd3,
    ChanSnp     = 3'd4,
    ChanRsp     = 3'd5,
    ChanDat     = 3'd6
  } channel_e;

  typedef enum logic [3:0] {
    RaceDr1 = 4'd0,
    RaceDr2 = 4'd1,
    RaceDr3 = 4'd2,
    RaceDr4 = 4'd3,
    RaceDr5 = 4'd4,
    RaceDr6 = 4'd5,
    RaceDr7 = 4'd6,
    RaceDr8 = 4'd7,
    RaceDr10 = 4'd8,
    RaceSr1 = 4'd9,
    RaceSr2 = 4'd10,
    RaceSr3 = 4'd11,
    RaceSr4 = 4'd12,
    RaceSr5 = 4'd13
  } race_e;

  // ===========================================================================
  // Conflict resolution
  // ===========================================================================

  covergroup resolution_cg with function sample (
    resolution_case_e resolution_case,
    logic             chain_policy,
    logic             stalled,
    logic             nack
  );
    case_cp: coverpoint resolution_case {
      bins case1  = {Case1};
      bins case2  = {Case2};
      bins case3  = {Case3};
      bins case3b = {Case3b};
      bins case4  = {Case4};
      bins case5  = {Case5};
      bins case6  = {Case6};
    }
    policy_cp: coverpoint chain_policy {
      bins requester_wins = {1'b0};
      bins chain_level    = {1'b1};
    }
    stalled_cp: coverpoint stalled {
      bins running = {1'b0};
      bins stalled = {1'b1};
    }
    outcome_cp: coverpoint nack {
      bins abort = {1'b0};
      bins nack  = {1'b1};
    }
    case_policy_stalled: cross case_cp, policy_cp, stalled_cp;
    case_outcome: cross case_cp, outcome_cp;
  endgroup

  covergroup requester_cg with function sample (requester_row_e row);
    row_cp: coverpoint row {
      bins high_nacker     = {RowHighNacker};
      bins high_underflow  = {RowHighUnderflow};
      bins low_nacker      = {RowLowNacker};
      bins low_underflow   = {RowLowUnderflow};
      bins equal_loser     = {RowEqualLoser};
      bins stale_level     = {RowStaleLevel};
      bins keep            = {RowKeep};
    }
  endgroup

  covergroup abort_cg with function sample (abort_cause_e cause);
    cause_cp: coverpoint cause {
      bins conflict_tx  = {CauseConflictTx};
      bins conflict_ntx = {CauseConflictNtx};
      bins l1_capacity  = {CauseL1Capacity};
      bins l2_capacity  = {CauseL2Capacity};
      bins underflow    = {CauseUnderflow};
      bins nack_order   = {CauseNackOrder};
      bins nesting      = {CauseNesting};
      bins explicit     = {CauseExplicit};
    }
  endgroup

  // ===========================================================================
  // Snoops against the L1 line
  // ===========================================================================

  covergroup snoop_cg with function sample (
    snoop_msg_e msg,
    mesi_e      state,
    logic       read_set,
    logic       write_set
  );
    msg_cp: coverpoint msg {
      bins fwd_gets = {SnpFwdGetS};
      bins fwd_getx = {SnpFwdGetX};
      bins inv      = {SnpInv};
    }
    state_cp: coverpoint state {
      bins invalid   = {MesiI};
      bins shared    = {MesiS};
      bins exclusive = {MesiE};
      bins modified  = {MesiM};
    }
    read_cp: coverpoint read_set {
      bins clear = {1'b0};
      bins set   = {1'b1};
    }
    write_cp: coverpoint write_set {
      bins clear = {1'b0};
      bins set   = {1'b1};
    }
    msg_state: cross msg_cp, state_cp;
    msg_bits: cross msg_cp, read_cp, write_cp;
  endgroup

  // ===========================================================================
  // Commands, same-cycle events, fabric messages and reset
  // ===========================================================================

  covergroup command_cg with function sample (command_row_e row);
    row_cp: coverpoint row {
      bins begin_start    = {RowBeginStart};
      bins begin_count    = {RowBeginCount};
      bins begin_nesting  = {RowBeginNesting};
      bins commit_error   = {RowCommitError};
      bins commit_count   = {RowCommitCount};
      bins commit_ok      = {RowCommitOk};
      bins commit_aborted = {RowCommitAborted};
      bins abort_error    = {RowAbortError};
      bins abort_explicit = {RowAbortExplicit};
      bins window         = {RowWindow};
    }
  endgroup

  covergroup order_cg with function sample (event_pair_e pair);
    pair_cp: coverpoint pair {
      bins decide_nack   = {PairDecideNack};
      bins decide_abort  = {PairDecideAbort};
      bins decide_commit = {PairDecideCommit};
      bins decide_begin  = {PairDecideBegin};
      bins nack_abort    = {PairNackAbort};
      bins nack_commit   = {PairNackCommit};
      bins nack_begin    = {PairNackBegin};
      bins abort_commit  = {PairAbortCommit};
      bins abort_begin   = {PairAbortBegin};
      bins commit_begin  = {PairCommitBegin};
    }
  endgroup

  covergroup fabric_cg with function sample (fabric_msg_e msg);
    msg_cp: coverpoint msg {
      bins get_s         = {FabGetS};
      bins get_x         = {FabGetX};
      bins upgrade       = {FabUpgrade};
      bins put_m         = {FabPutM};
      bins put_e         = {FabPutE};
      bins fwd_get_s     = {FabFwdGetS};
      bins fwd_get_x     = {FabFwdGetX};
      bins inv           = {FabInv};
      bins ack           = {FabAck};
      bins ack_data      = {FabAckData};
      bins nack_sent     = {FabNackSent};
      bins comp_ack      = {FabCompAck};
      bins data          = {FabData};
      bins grant         = {FabGrant};
      bins nack_received = {FabNackReceived};
      bins put_ack       = {FabPutAck};
    }
  endgroup

  covergroup reset_cg with function sample (channel_e channel);
    channel_cp: coverpoint channel {
      bins load    = {ChanLoad};
      bins store   = {ChanStore};
      bins command = {ChanCommand};
      bins req     = {ChanReq};
      bins snp     = {ChanSnp};
      bins rsp     = {ChanRsp};
      bins dat     = {ChanDat};
    }
  endgroup

  // ===========================================================================
  // Corner cases, limits and design review races
  // ===========================================================================

  covergroup event_cg with function sample (cover_event_e event_id);
    event_cp: coverpoint event_id {
      bins level_saturated    = {EventLevelSaturated};
      bins stale_level        = {EventStaleLevel};
      bins equal_stalled      = {EventEqualStalled};
      bins abort_retry_fill   = {EventAbortRetryFill};
      bins evict_read_stalled = {EventEvictReadStalled};
      bins depth_15           = {EventDepth15};
      bins nesting_overflow   = {EventNestingOverflow};
      bins l1_mshr_full       = {EventL1MshrFull};
      bins l2_mshr_full       = {EventL2MshrFull};
      bins writeback_full     = {EventWritebackFull};
      bins store_buffer_full  = {EventStoreBufferFull};
      bins load_queue_full    = {EventLoadQueueFull};
      bins upgrade_data       = {EventUpgradeData};
      bins upgrade_grant_kept = {EventUpgradeGrantKept};
      bins forward_putm       = {EventForwardPutM};
      bins forward_pute       = {EventForwardPutE};
      bins snoop_held         = {EventSnoopHeld};
      bins tx_load_outside    = {EventTxLoadOutside};
      bins tx_store_outside   = {EventTxStoreOutside};
      bins plain_store_write  = {EventPlainStoreWrite};
      bins counter_saturated  = {EventCounterSaturated};
      bins counter_clear_hit  = {EventCounterClearHit};
      bins apb_unmapped       = {EventApbUnmapped};
      bins apb_misaligned     = {EventApbMisaligned};
      bins nackers_level      = {EventNackersLevel};
      bins nackers_core_id    = {EventNackersCoreId};
    }
  endgroup

  covergroup race_cg with function sample (race_e race);
    race_cp: coverpoint race {
      bins dr1  = {RaceDr1};
      bins dr2  = {RaceDr2};
      bins dr3  = {RaceDr3};
      bins dr4  = {RaceDr4};
      bins dr5  = {RaceDr5};
      bins dr6  = {RaceDr6};
      bins dr7  = {RaceDr7};
      bins dr8  = {RaceDr8};
      bins dr10 = {RaceDr10};
      bins sr1  = {RaceSr1};
      bins sr2  = {RaceSr2};
      bins sr3  = {RaceSr3};
      bins sr4  = {RaceSr4};
      bins sr5  = {RaceSr5};
    }
  endgroup

  // ===========================================================================
  // One instance of each group
  // ===========================================================================

  // The coverage file names a bin after its group alone and keeps the counts
  // of only one instance per group, so every bound cover module samples these
  // shared instances instead of owning its own.
  class cover_groups;
    static resolution_cg resolution = new();
    static requester_cg  requester  = new();
    static abort_cg      abort_cause = new();
    static snoop_cg      snoop      = new();
    static event_cg      events     = new();
    static race_cg       race       = new();
    static command_cg    command    = new();
    static order_cg      order      = new();
    static fabric_cg     fabric     = new();
    static reset_cg      resets     = new();
  endclass

endpackage
