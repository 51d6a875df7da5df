// =============================================================================
// bft_cru_chk.sv : assertions for the conflict resolution unit
// =============================================================================

module bft_cru_chk
  import bft_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input core_id_t     core_id_i,
  input logic         cp_cru_begin_valid_i,
  input logic         cru_cp_begin_ready_o,
  input logic         snp_cru_decide_valid_i,
  input logic         cru_snp_decide_ready_o,
  input decide_req_t  snp_cru_decide_i,
  input decide_rsp_t  cru_snp_decide_o,
  input logic         l2m_cru_nack_valid_i,
  input logic         cru_l2m_nack_ready_o,
  input nack_info_t   l2m_cru_nack_i,
  input logic         l2m_cru_nack_pending_i,
  input logic         l1m_cru_stalled_i,
  input logic         ac_cru_commit_valid_i,
  input logic         cru_ac_commit_ready_o,
  input logic         ac_cru_abort_valid_i,
  input logic         cru_ac_abort_ready_o,
  input logic         cru_ac_end_valid_o,
  input tx_end_t      cru_ac_end_o,
  input tx_state_t    tx_state_o,
  input logic         cru_apb_nack_received_o
);

  logic decide_fire;
  logic nack_fire;
  logic abort_fire;
  logic commit_fire;
  logic begin_fire;
  logic nack_current;
  logic nack_applies;

  assign decide_fire  = snp_cru_decide_valid_i && cru_snp_decide_ready_o;
  assign nack_fire    = l2m_cru_nack_valid_i && cru_l2m_nack_ready_o;
  assign abort_fire   = ac_cru_abort_valid_i && cru_ac_abort_ready_o;
  assign commit_fire  = ac_cru_commit_valid_i && cru_ac_commit_ready_o;
  assign begin_fire   = cp_cru_begin_valid_i && cru_cp_begin_ready_o;
  assign nack_current = tx_state_o.active && l2m_cru_nack_i.tx
                     && (l2m_cru_nack_i.epoch == tx_state_o.epoch);
  assign nack_applies = nack_fire && nack_current && tx_state_o.chain_policy;

  requester_wins_nack_keeps_state : assert property (@(posedge clk_i) disable iff (!rst_ni)
    nack_fire && !tx_state_o.chain_policy |-> !cru_ac_end_valid_o);

  // ===========================================================================
  // Event order
  // ===========================================================================

  one_event_per_cycle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({decide_fire, nack_fire, abort_fire, commit_fire, begin_fire}));

  nack_waits_for_decide : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_cru_decide_valid_i |-> !cru_l2m_nack_ready_o);

  abort_waits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (snp_cru_decide_valid_i || l2m_cru_nack_valid_i) |-> !cru_ac_abort_ready_o);

  commit_waits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (snp_cru_decide_valid_i || l2m_cru_nack_valid_i || ac_cru_abort_valid_i)
    |-> !cru_ac_commit_ready_o);

  begin_waits : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (snp_cru_decide_valid_i || l2m_cru_nack_valid_i || ac_cru_abort_valid_i
     || ac_cru_commit_valid_i) |-> !cru_cp_begin_ready_o);

  // ===========================================================================
  // Transaction state
  // ===========================================================================

  end_only_when_active : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cru_ac_end_valid_o |-> tx_state_o.active);

  end_advances_epoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cru_ac_end_valid_o |=> !tx_state_o.active && !tx_state_o.level.valid
                           && (tx_state_o.epoch == $past(tx_state_o.epoch) + 1'b1));

  epoch_stable_otherwise : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !cru_ac_end_valid_o |=> $stable(tx_state_o.epoch));

  begin_starts_without_level : assert property (@(posedge clk_i) disable iff (!rst_ni)
    begin_fire && !tx_state_o.active |=> tx_state_o.active && !tx_state_o.level.valid);

  requester_wins_has_no_level : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tx_state_o.chain_policy |-> !tx_state_o.level.valid);

  // Signature enable and policy change only at BEGIN
  latched_only_at_begin : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(begin_fire && !tx_state_o.active)
      |=> $stable(tx_state_o.sig_enable) && $stable(tx_state_o.chain_policy));

  stalled_only_when_active : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_state_o.stalled |-> tx_state_o.active);

  stalled_from_either_mshr : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_state_o.active |-> (tx_state_o.stalled == (l2m_cru_nack_pending_i || l1m_cru_stalled_i)));

  // A Nack of another epoch or of no transaction is taken and dropped
  stale_nack_ignored : assert property (@(posedge clk_i) disable iff (!rst_ni)
    nack_fire && !nack_current |-> !cru_ac_end_valid_o && !cru_apb_nack_received_o);

  stale_nack_keeps_level : assert property (@(posedge clk_i) disable iff (!rst_ni)
    nack_fire && !nack_current |=> $stable(tx_state_o.level));

  // ===========================================================================
  // Levels and Nack edges
  // ===========================================================================

  decide_exclusive : assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_fire |-> !(cru_snp_decide_o.nack && cru_snp_decide_o.abort_self));

  decide_abort_ends : assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_fire && cru_snp_decide_o.abort_self |-> cru_ac_end_valid_o
                                                  && (cru_ac_end_o.kind == EndAbort));

  nack_only_to_tx_under_chain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_fire && cru_snp_decide_o.nack |-> tx_state_o.active && tx_state_o.chain_policy
                                            && snp_cru_decide_i.req_tx
                                            && snp_cru_decide_i.conflict);

  // The Nacker outranks the request it stalls, and keeps the level it sent
  nack_edge_points_up : assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_fire && cru_snp_decide_o.nack
    |-> cru_snp_decide_o.nack_level.valid
        && rank_above(cru_snp_decide_o.nack_level, core_id_i,
                      snp_cru_decide_i.req_level, snp_cru_decide_i.req_core_id));

  nack_level_is_own : assert property (@(posedge clk_i) disable iff (!rst_ni)
    decide_fire && cru_snp_decide_o.nack |=> tx_state_o.level == $past(cru_snp_decide_o.nack_level));

  // A stalled requester stays ranked below its Nacker or aborts
  requester_below_nacker : assert property (@(posedge clk_i) disable iff (!rst_ni)
    nack_applies |=> !tx_state_o.active
                     || rank_above($past(l2m_cru_nack_i.nacker_level),
                                   $past(l2m_cru_nack_i.nacker_id),
                                   tx_state_o.level, core_id_i));

  stalled_level_frozen : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_state_o.stalled && tx_state_o.level.valid
    |=> (tx_state_o.epoch != $past(tx_state_o.epoch)) || $stable(tx_state_o.level));

  level_never_falls : assert property (@(posedge clk_i) disable iff (!rst_ni)
    tx_state_o.active && tx_state_o.level.valid
    |=> (tx_state_o.epoch != $past(tx_state_o.epoch))
        || (tx_state_o.level.valid && (tx_state_o.level.value >= $past(tx_state_o.level.value))));

  // Unused inputs kept so the bind can connect by name
  logic unused_inputs;
  assign unused_inputs = ^{l2m_cru_nack_i.sent_level, cru_ac_end_o.cause, tx_state_o.init_level, tx_state_o.sig_enable};

endmodule

bind bft_cru bft_cru_chk u_bft_cru_chk (.*);
