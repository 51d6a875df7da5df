// =============================================================================
// bft_cru_formal.sv : proof harness for the conflict resolution unit
// =============================================================================

module bft_cru_formal
  import bft_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input core_id_t     core_id_i,
  input cfg_t         cfg_i,
  input logic         cp_cru_begin_valid_i,
  input logic         snp_cru_decide_valid_i,
  input decide_req_t  snp_cru_decide_i,
  input logic         l2m_cru_nack_valid_i,
  input nack_info_t   l2m_cru_nack_i,
  input logic         l2m_cru_nack_pending_i,
  input logic         l1m_cru_stalled_i,
  input logic         ac_cru_commit_valid_i,
  input logic         ac_cru_abort_valid_i,
  input abort_cause_e ac_cru_abort_cause_i
);

  logic         begin_ready;
  logic         decide_ready;
  decide_rsp_t  decide_rsp;
  logic         nack_ready;
  logic         commit_ready;
  logic         abort_ready;
  logic         end_valid;
  tx_end_t      end_info;
  tx_state_t    tx_state;
  logic         nack_sent;
  logic         nack_received;

  bft_cru u_cru (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .core_id_i               (core_id_i),
    .cfg_i                   (cfg_i),
    .cp_cru_begin_valid_i    (cp_cru_begin_valid_i),
    .cru_cp_begin_ready_o    (begin_ready),
    .snp_cru_decide_valid_i  (snp_cru_decide_valid_i),
    .cru_snp_decide_ready_o  (decide_ready),
    .snp_cru_decide_i        (snp_cru_decide_i),
    .cru_snp_decide_o        (decide_rsp),
    .l2m_cru_nack_valid_i    (l2m_cru_nack_valid_i),
    .cru_l2m_nack_ready_o    (nack_ready),
    .l2m_cru_nack_i          (l2m_cru_nack_i),
    .l2m_cru_nack_pending_i  (l2m_cru_nack_pending_i),
    .l1m_cru_stalled_i       (l1m_cru_stalled_i),
    .ac_cru_commit_valid_i   (ac_cru_commit_valid_i),
    .cru_ac_commit_ready_o   (commit_ready),
    .ac_cru_abort_valid_i    (ac_cru_abort_valid_i),
    .cru_ac_abort_ready_o    (abort_ready),
    .ac_cru_abort_cause_i    (ac_cru_abort_cause_i),
    .cru_ac_end_valid_o      (end_valid),
    .cru_ac_end_o            (end_info),
    .tx_state_o              (tx_state),
    .cru_apb_nack_sent_o     (nack_sent),
    .cru_apb_nack_received_o (nack_received)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic     started_q = 1'b0;
  core_id_t core_id_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    core_id_q <= core_id_i;
  end

  // Reset in the first cycle, and a fixed core ID
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q || (core_id_i == core_id_q));

  // ===========================================================================
  // Auxiliary state
  // ===========================================================================

  logic decide_fire;
  logic nack_fire;
  logic nack_current;
  logic nack_applies;
  logic checked_q;

  assign decide_fire  = snp_cru_decide_valid_i && decide_ready;
  assign nack_fire    = l2m_cru_nack_valid_i && nack_ready;
  assign nack_current = tx_state.active && l2m_cru_nack_i.tx
                     && (l2m_cru_nack_i.epoch == tx_state.epoch);
  assign nack_applies = nack_fire && nack_current && tx_state.chain_policy;

  logic     nack_applied_q;
  level_t   nacker_level_q;
  core_id_t nacker_id_q;
  logic     nack_sent_q;
  level_t   nack_level_q;
  logic     stalled_with_level_q;
  logic     active_with_level_q;
  logic     stale_nack_q;
  logic     active_q;
  level_t   level_q;
  epoch_t   epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checked_q            <= 1'b0;
      nack_applied_q       <= 1'b0;
      nacker_level_q       <= '0;
      nacker_id_q          <= '0;
      nack_sent_q          <= 1'b0;
      nack_level_q         <= '0;
      stalled_with_level_q <= 1'b0;
      active_with_level_q  <= 1'b0;
      stale_nack_q         <= 1'b0;
      active_q             <= 1'b0;
      level_q              <= '0;
      epoch_q              <= '0;
    end else begin
      checked_q            <= 1'b1;
      nack_applied_q       <= nack_applies;
      nacker_level_q       <= l2m_cru_nack_i.nacker_level;
      nacker_id_q          <= l2m_cru_nack_i.nacker_id;
      nack_sent_q          <= decide_fire && decide_rsp.nack;
      nack_level_q         <= decide_rsp.nack_level;
      stalled_with_level_q <= tx_state.stalled && tx_state.level.valid;
      active_with_level_q  <= tx_state.active && tx_state.level.valid;
      stale_nack_q         <= nack_fire && !nack_current;
      active_q             <= tx_state.active;
      level_q              <= tx_state.level;
      epoch_q              <= tx_state.epoch;
    end
  end

  logic same_tx;

  assign same_tx = checked_q && (tx_state.epoch == epoch_q);

  // ===========================================================================
  // Properties
  // ===========================================================================

  // Every Nack edge points from lower to higher rank
  nack_edge_sender : assert property (@(posedge clk_i)
    !(rst_ni && decide_fire && decide_rsp.nack)
    || (decide_rsp.nack_level.valid
        && rank_above(decide_rsp.nack_level, core_id_i,
                      snp_cru_decide_i.req_level, snp_cru_decide_i.req_core_id)));

  nack_edge_sender_level : assert property (@(posedge clk_i)
    !(rst_ni && nack_sent_q) || (tx_state.level == nack_level_q));

  nack_edge_requester : assert property (@(posedge clk_i)
    !(rst_ni && nack_applied_q) || !tx_state.active
    || rank_above(nacker_level_q, nacker_id_q, tx_state.level, core_id_i));

  // A stalled transaction's level never rises
  stalled_level_frozen : assert property (@(posedge clk_i)
    !(rst_ni && stalled_with_level_q) || !same_tx || (tx_state.level == level_q));

  // A staller's level never falls, so edges into it stay upward
  level_never_falls : assert property (@(posedge clk_i)
    !(rst_ni && active_with_level_q) || !same_tx
    || (tx_state.level.valid && (tx_state.level.value >= level_q.value)));

  // The L2 hand-off alone stalls the transaction
  handoff_stalls : assert property (@(posedge clk_i)
    !(rst_ni && tx_state.active && l2m_cru_nack_pending_i) || tx_state.stalled);

  // A Nack of an ended epoch, or with no transaction, is dropped
  stale_nack_no_end : assert property (@(posedge clk_i)
    !(rst_ni && nack_fire && !nack_current) || (!end_valid && !nack_received));

  stale_nack_no_change : assert property (@(posedge clk_i)
    !(rst_ni && stale_nack_q) || (same_tx && (tx_state.level == level_q)
                                   && (tx_state.active == active_q)));

  logic [4:0] fired;

  assign fired = {decide_fire, nack_fire, ac_cru_abort_valid_i && abort_ready,
                  ac_cru_commit_valid_i && commit_ready, cp_cru_begin_valid_i && begin_ready};

  one_event_per_cycle : assert property (@(posedge clk_i)
    !rst_ni || ((fired & (fired - 1'b1)) == '0));

  // ===========================================================================
  // Reachability
  // ===========================================================================

  nack_while_stalled : cover property (@(posedge clk_i)
    rst_ni && tx_state.stalled && tx_state.level.valid && decide_fire && decide_rsp.nack);

  staller_raised : cover property (@(posedge clk_i)
    rst_ni && active_with_level_q && same_tx && (tx_state.level.value > level_q.value));

  ended_epoch_nack_dropped : cover property (@(posedge clk_i)
    rst_ni && nack_fire && tx_state.active && (l2m_cru_nack_i.epoch != tx_state.epoch));

  requester_kept_level : cover property (@(posedge clk_i)
    rst_ni && nack_applied_q && tx_state.active && tx_state.level.valid);

endmodule
