// =============================================================================
// bft_cru.sv : chain level register and conflict decisions
// =============================================================================

module bft_cru
  import bft_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  core_id_t     core_id_i,
  input  cfg_t         cfg_i,
  // Left open, the signature stays off
  input  logic         apb_cru_sig_enable_i = 1'b0,

  // Begin event (depth 0 to 1)
  input  logic         cp_cru_begin_valid_i,
  output logic         cru_cp_begin_ready_o,

  // Snoop decision, applied in the cycle of valid and ready
  input  logic         snp_cru_decide_valid_i,
  output logic         cru_snp_decide_ready_o,
  input  decide_req_t  snp_cru_decide_i,
  output decide_rsp_t  cru_snp_decide_o,

  // Nack received for one of this core's requests
  input  logic         l2m_cru_nack_valid_i,
  output logic         cru_l2m_nack_ready_o,
  input  nack_info_t   l2m_cru_nack_i,

  // Stall status from the L2 and L1 MSHRs
  input  logic         l2m_cru_nack_pending_i,
  input  logic         l1m_cru_stalled_i,

  // Commit and other aborts from the abort and commit engine
  input  logic         ac_cru_commit_valid_i,
  output logic         cru_ac_commit_ready_o,
  input  logic         ac_cru_abort_valid_i,
  output logic         cru_ac_abort_ready_o,
  input  abort_cause_e ac_cru_abort_cause_i,

  // Transaction end, in the cycle it is applied
  output logic         cru_ac_end_valid_o,
  output tx_end_t      cru_ac_end_o,

  output tx_state_t    tx_state_o,

  // Counter pulses
  output logic         cru_apb_nack_sent_o,
  output logic         cru_apb_nack_received_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  logic                  run_q;
  logic                  active_q;
  epoch_t                epoch_q;
  level_t                level_q;
  logic                  policy_q;
  logic                  sig_enable_q;
  logic [LevelWidth-1:0] init_level_q;

  logic                  stalled;

  // ===========================================================================
  // Event arbitration
  // ===========================================================================

  logic decide_fire;
  logic nack_fire;
  logic abort_fire;
  logic commit_fire;
  logic begin_fire;

  // Fixed priority: snoop decision, received Nack, abort, commit, begin
  assign cru_snp_decide_ready_o = run_q;
  assign cru_l2m_nack_ready_o   = run_q && !snp_cru_decide_valid_i;
  assign cru_ac_abort_ready_o   = cru_l2m_nack_ready_o && !l2m_cru_nack_valid_i;
  assign cru_ac_commit_ready_o  = cru_ac_abort_ready_o && !ac_cru_abort_valid_i;
  assign cru_cp_begin_ready_o   = cru_ac_commit_ready_o && !ac_cru_commit_valid_i;

  assign decide_fire = snp_cru_decide_valid_i && cru_snp_decide_ready_o;
  assign nack_fire   = l2m_cru_nack_valid_i && cru_l2m_nack_ready_o;
  assign abort_fire  = ac_cru_abort_valid_i && cru_ac_abort_ready_o;
  assign commit_fire = ac_cru_commit_valid_i && cru_ac_commit_ready_o;
  assign begin_fire  = cp_cru_begin_valid_i && cru_cp_begin_ready_o;

  // ===========================================================================
  // Receiver side: snoop conflict decision
  // ===========================================================================

  logic         decide_abort;
  abort_cause_e decide_cause;
  logic         decide_nack;
  level_t       decide_level;

  level_t       requester_level;
  logic         id_wins;
  logic         own_staller;

  assign requester_level = snp_cru_decide_i.req_level;
  assign id_wins         = core_id_i < snp_cru_decide_i.req_core_id;
  assign own_staller     = level_q.value >= init_level_q;

  always_comb begin
    decide_abort = 1'b0;
    decide_cause = CauseConflictTx;
    decide_nack  = 1'b0;
    decide_level = level_q;

    if (snp_cru_decide_i.conflict && active_q) begin
      if (!snp_cru_decide_i.req_tx) begin
        decide_abort = 1'b1;
        decide_cause = CauseConflictNtx;
      end else if (!policy_q) begin
        decide_abort = 1'b1;
      end else if (!level_q.valid && !requester_level.valid) begin
        // Case 1
        decide_nack  = id_wins;
        decide_abort = !id_wins;
        decide_level = '{valid: 1'b1, value: init_level_q};
      end else if (!requester_level.valid) begin
        // Cases 2 and 3
        decide_nack = 1'b1;
      end else if (!level_q.valid) begin
        // Case 3b
        decide_abort = 1'b1;
      end else if (level_q.value == requester_level.value) begin
        // Case 4 raises the level unless stalled or saturated; case 5 keeps it
        decide_nack  = id_wins;
        decide_abort = !id_wins;
        if (own_staller && !stalled && (level_q.value != LevelWidth'(LevelMax))) begin
          decide_level.value = level_q.value + 1'b1;
        end
      end else begin
        // Case 6
        decide_nack  = level_q.value > requester_level.value;
        decide_abort = !decide_nack;
      end
    end
  end

  always_comb begin
    cru_snp_decide_o            = '0;
    cru_snp_decide_o.nack       = decide_nack;
    cru_snp_decide_o.abort_self = decide_abort;
    cru_snp_decide_o.nack_level = decide_nack ? decide_level : '0;
  end

  // ===========================================================================
  // Requester side: received Nack
  // ===========================================================================

  level_t                nacker_level;
  level_t                sent_level;
  logic                  case5_loser;
  logic                  nack_applies;
  logic                  nack_levels;
  logic [LevelWidth-1:0] nack_base;
  logic                  nack_abort;
  abort_cause_e          nack_cause;
  level_t                nack_new_level;

  assign nacker_level = l2m_cru_nack_i.nacker_level;
  assign sent_level   = l2m_cru_nack_i.sent_level;

  // A Nack can wait here across an abort and a new BEGIN, so its epoch is
  // checked again. Nacks of ended transactions change nothing, and under
  // requester-wins a Nack takes no level.
  assign nack_applies = active_q && l2m_cru_nack_i.tx && (l2m_cru_nack_i.epoch == epoch_q);
  assign nack_levels  = nack_applies && policy_q;

  // The value of a Nack level without its valid bit counts as zero
  always_comb begin
    nack_base = init_level_q;
    if (!nacker_level.valid) begin
      nack_base = '0;
    end else if (nacker_level.value < init_level_q) begin
      nack_base = nacker_level.value;
    end
  end

  // Equal-level loser: the request left with the Nacker's own stalled level
  assign case5_loser = level_q.valid
                    && (sent_level == level_q)
                    && (nacker_level == level_q)
                    && (level_q.value < init_level_q);

  always_comb begin
    nack_abort     = 1'b0;
    nack_cause     = CauseNackOrder;
    nack_new_level = level_q;

    if (!level_q.valid) begin
      // Enter one level below min(Nacker level, initial level)
      if (nack_base == '0) begin
        nack_abort = 1'b1;
        nack_cause = CauseUnderflow;
      end else begin
        nack_new_level = '{valid: 1'b1, value: nack_base - 1'b1};
      end
    end else if (!rank_above(nacker_level, l2m_cru_nack_i.nacker_id, level_q, core_id_i)) begin
      // A request that left with a stale level can arrive here ranked above its Nacker
      nack_abort = 1'b1;
    end else if (case5_loser) begin
      nack_abort = 1'b1;
    end
  end

  // ===========================================================================
  // Event application
  // ===========================================================================

  logic         end_valid;
  tx_end_t      end_info;
  level_t       level_d;
  logic         level_en;

  always_comb begin
    end_valid      = 1'b0;
    end_info       = '{kind: EndCommit, cause: CauseNone};
    level_d        = level_q;
    level_en       = 1'b0;

    if (decide_fire) begin
      if (decide_abort) begin
        end_valid = 1'b1;
        end_info  = '{kind: EndAbort, cause: decide_cause};
      end else if (decide_nack) begin
        level_d  = decide_level;
        level_en = 1'b1;
      end
    end else if (nack_fire && nack_levels) begin
      if (nack_abort) begin
        end_valid = 1'b1;
        end_info  = '{kind: EndAbort, cause: nack_cause};
      end else begin
        level_d  = nack_new_level;
        level_en = 1'b1;
      end
    end else if (abort_fire && active_q) begin
      end_valid = 1'b1;
      end_info  = '{kind: EndAbort, cause: ac_cru_abort_cause_i};
    end else if (commit_fire && active_q) begin
      end_valid = 1'b1;
      end_info  = '{kind: EndCommit, cause: CauseNone};
    end
  end

  assign cru_ac_end_valid_o = end_valid;
  assign cru_ac_end_o       = end_info;

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic begin_apply;

  assign begin_apply = begin_fire && !active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (end_valid || begin_apply) begin
      active_q <= begin_apply;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (end_valid) begin
      epoch_q <= epoch_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '0;
    end else if (end_valid || begin_apply) begin
      level_q <= '0;
    end else if (level_en) begin
      level_q <= level_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      policy_q     <= 1'b0;
      sig_enable_q <= 1'b0;
      init_level_q <= '0;
    end else if (begin_apply) begin
      policy_q     <= cfg_i.chain_policy;
      sig_enable_q <= apb_cru_sig_enable_i;
      init_level_q <= cfg_i.init_level;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The L2 MSHRs hold the stall from the Nack until the L1 MSHRs show it
  assign stalled = active_q && (l2m_cru_nack_pending_i || l1m_cru_stalled_i);

  always_comb begin
    tx_state_o              = '0;
    tx_state_o.active       = active_q;
    tx_state_o.epoch        = epoch_q;
    tx_state_o.level        = level_q;
    tx_state_o.stalled      = stalled;
    tx_state_o.chain_policy = policy_q;
    tx_state_o.init_level   = init_level_q;
    tx_state_o.sig_enable   = sig_enable_q;
  end

  assign cru_apb_nack_sent_o     = decide_fire && decide_nack;
  assign cru_apb_nack_received_o = nack_fire && nack_applies;

  // Backoff bounds are used by the backoff unit
  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.backoff_min, cfg_i.backoff_max};

endmodule
