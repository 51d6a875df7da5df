// =============================================================================
// bft_cru_cov.sv : conflict resolution cover points
// =============================================================================

module bft_cru_cov
  import bft_pkg::*;
  import bft_cover_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         run_q,
  input  logic         active_q,
  input  logic         policy_q,
  input  level_t       level_q,
  input  logic [LevelWidth-1:0] init_level_q,
  input  logic         stalled,
  input  logic         decide_fire,
  input  decide_req_t  snp_cru_decide_i,
  input  logic         decide_nack,
  input  logic         nack_fire,
  input  logic         nack_levels,
  input  nack_info_t   l2m_cru_nack_i,
  input  logic         nack_abort,
  input  logic [LevelWidth-1:0] nack_base,
  input  logic         case5_loser,
  input  logic         abort_fire,
  input  abort_cause_e ac_cru_abort_cause_i,
  input  logic         ac_cru_commit_valid_i,
  input  logic         end_valid,
  input  tx_end_t      end_info,
  input  logic         snp_cru_decide_valid_i,
  input  logic         l2m_cru_nack_valid_i,
  input  logic         ac_cru_abort_valid_i,
  input  logic         cp_cru_begin_valid_i
);

  // ===========================================================================
  // Receiver case
  // ===========================================================================

  logic             own_staller;
  level_t           requester_level;
  resolution_case_e resolution_case;
  logic             decision;

  assign own_staller     = level_q.value >= init_level_q;
  assign requester_level = snp_cru_decide_i.req_level;
  assign decision        = decide_fire && snp_cru_decide_i.conflict && active_q
                        && snp_cru_decide_i.req_tx;

  always_comb begin
    if (!level_q.valid && !requester_level.valid) begin
      resolution_case = Case1;
    end else if (!requester_level.valid) begin
      resolution_case = own_staller ? Case2 : Case3;
    end else if (!level_q.valid) begin
      resolution_case = Case3b;
    end else if (level_q.value == requester_level.value) begin
      resolution_case = own_staller ? Case4 : Case5;
    end else begin
      resolution_case = Case6;
    end
  end

  // ===========================================================================
  // Requester row
  // ===========================================================================

  level_t         nacker_level;
  logic           high_nacker;
  requester_row_e row;

  assign nacker_level = l2m_cru_nack_i.nacker_level;
  assign high_nacker  = nacker_level.valid && (nacker_level.value >= init_level_q);

  always_comb begin
    if (!level_q.valid && high_nacker) begin
      row = (nack_base == '0) ? RowHighUnderflow : RowHighNacker;
    end else if (!level_q.valid) begin
      row = (nack_base == '0) ? RowLowUnderflow : RowLowNacker;
    end else if (case5_loser) begin
      row = RowEqualLoser;
    end else if (nack_abort) begin
      row = RowStaleLevel;
    end else begin
      row = RowKeep;
    end
  end

  // ===========================================================================
  // Same-cycle events
  // ===========================================================================

  logic decide_ready;
  logic nack_ready;
  logic abort_ready;
  logic commit_ready;
  logic begin_ready;

  assign decide_ready = run_q && snp_cru_decide_valid_i;
  assign nack_ready   = run_q && l2m_cru_nack_valid_i;
  assign abort_ready  = run_q && ac_cru_abort_valid_i;
  assign commit_ready = run_q && ac_cru_commit_valid_i;
  assign begin_ready  = run_q && cp_cru_begin_valid_i;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (decide_ready && nack_ready) begin
        cover_groups::order.sample(PairDecideNack);
      end
      if (decide_ready && abort_ready) begin
        cover_groups::order.sample(PairDecideAbort);
      end
      if (decide_ready && commit_ready) begin
        cover_groups::order.sample(PairDecideCommit);
      end
      if (decide_ready && begin_ready) begin
        cover_groups::order.sample(PairDecideBegin);
      end
      if (nack_ready && abort_ready) begin
        cover_groups::order.sample(PairNackAbort);
      end
      if (nack_ready && commit_ready) begin
        cover_groups::order.sample(PairNackCommit);
      end
      if (nack_ready && begin_ready) begin
        cover_groups::order.sample(PairNackBegin);
      end
      if (abort_ready && commit_ready) begin
        cover_groups::order.sample(PairAbortCommit);
      end
      if (abort_ready && begin_ready) begin
        cover_groups::order.sample(PairAbortBegin);
      end
      if (commit_ready && begin_ready) begin
        cover_groups::order.sample(PairCommitBegin);
      end
    end
  end

  // ===========================================================================
  // Sampling
  // ===========================================================================

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (decision) begin
        cover_groups::resolution.sample(resolution_case, policy_q, stalled, decide_nack);
        if ((resolution_case == Case4) && decide_nack && !stalled
            && (level_q.value == LevelWidth'(LevelMax))) begin
          cover_groups::events.sample(EventLevelSaturated);
        end
        if ((resolution_case == Case5) && stalled) begin
          cover_groups::events.sample(EventEqualStalled);
        end
        if (ac_cru_commit_valid_i) begin
          cover_groups::race.sample(RaceDr4);
        end
      end
      if (nack_fire && nack_levels) begin
        cover_groups::requester.sample(row);
        if (level_q.valid && (l2m_cru_nack_i.sent_level != level_q)) begin
          cover_groups::events.sample(EventStaleLevel);
        end
      end
      if (abort_fire && active_q && (ac_cru_abort_cause_i == CauseL2Capacity) && stalled) begin
        cover_groups::events.sample(EventEvictReadStalled);
      end
      if (end_valid && (end_info.kind == EndAbort)) begin
        cover_groups::abort_cause.sample(end_info.cause);
      end
    end
  end

endmodule

bind bft_cru bft_cru_cov u_bft_cru_cov (.*);
