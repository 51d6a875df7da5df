// =============================================================================
// bft_l2_mshr_chk.sv : assertions for the L2 MSHRs
// =============================================================================

module bft_l2_mshr_chk
  import bft_pkg::*;
(
  input logic                     clk_i,
  input logic                     rst_ni,
  input logic                     init_done_i,
  input tx_state_t                tx_state_i,

  input logic                     l2m_fab_req_valid_o,
  input logic                     fab_l2m_req_ready_i,
  input fab_flit_t                l2m_fab_req_o,
  input logic                     fab_l2m_dat_valid_i,
  input logic                     l2m_fab_dat_ready_o,
  input fab_flit_t                fab_l2m_dat_i,

  input logic                     l2p_l2m_alloc_valid_i,
  input logic                     l2m_l2p_alloc_ready_o,
  input l2_alloc_t                l2p_l2m_alloc_i,
  input logic                     l2m_l2p_fill_valid_o,
  input logic                     l2p_l2m_fill_ready_i,
  input l2_fill_t                 l2m_l2p_fill_o,
  input logic                     l2p_l2m_fill_done_valid_i,
  input l2_mshr_idx_t             l2p_l2m_fill_done_i,
  input logic                     l2p_l2m_wb_valid_i,
  input logic                     l2m_l2p_wb_ready_o,
  input wb_req_t                  l2p_l2m_wb_i,

  input logic                     l2m_snp_compack_valid_o,
  input logic                     snp_l2m_compack_ready_i,
  input line_addr_t               l2m_snp_compack_o,
  input logic                     l2m_cru_nack_valid_o,
  input logic                     cru_l2m_nack_ready_i,
  input nack_info_t               l2m_cru_nack_o,
  input logic                     l2m_cru_nack_pending_o,
  input logic                     l2m_l1m_answered_valid_o,
  input logic                     l2m_l1m_answered_grant_o,
  input logic                     l2m_ac_tx_pending_o,
  input logic                     l2m_ac_fills_pending_o,

  // Internal decode of the unit
  input logic [L2MshrEntries-1:0] alloc_onehot,
  input logic [WbEntries-1:0]     wb_onehot,
  input logic [L2MshrEntries-1:0] req_free,
  input logic [WbEntries-1:0]     wb_free,
  input logic [L2MshrEntries-1:0] req_dat_hit,
  input logic [WbEntries-1:0]     wb_dat_hit,
  input logic [L2MshrIdxWidth-1:0] ack_out_idx_q
);

  // ===========================================================================
  // Handshake events
  // ===========================================================================

  logic req_take;
  logic dat_take;
  logic alloc_take;
  logic wb_take;
  logic fill_take;
  logic ack_take;
  logic dat_response;
  logic dat_answer_end;
  logic dat_putack;

  assign req_take     = l2m_fab_req_valid_o && fab_l2m_req_ready_i;
  assign dat_take     = fab_l2m_dat_valid_i && l2m_fab_dat_ready_o;
  assign alloc_take   = l2p_l2m_alloc_valid_i && l2m_l2p_alloc_ready_o;
  assign wb_take      = l2p_l2m_wb_valid_i && l2m_l2p_wb_ready_o;
  assign fill_take    = l2m_l2p_fill_valid_o && l2p_l2m_fill_ready_i;
  assign ack_take     = l2m_snp_compack_valid_o && snp_l2m_compack_ready_i;
  assign dat_putack   = dat_take && (fab_l2m_dat_i.hdr.msg == MsgPutAck);
  assign dat_response = dat_take && ((fab_l2m_dat_i.hdr.msg == MsgGrant)
                                     || (fab_l2m_dat_i.hdr.msg == MsgNack)
                                     || ((fab_l2m_dat_i.hdr.msg == MsgData)
                                         && !fab_l2m_dat_i.hdr.beat));
  assign dat_answer_end = dat_take && ((fab_l2m_dat_i.hdr.msg == MsgGrant)
                                       || (fab_l2m_dat_i.hdr.msg == MsgNack)
                                       || ((fab_l2m_dat_i.hdr.msg == MsgData)
                                           && fab_l2m_dat_i.hdr.beat));

  // ===========================================================================
  // Shadow of entry lines and owed CompAcks
  // ===========================================================================

  line_addr_t                 req_line_q [L2MshrEntries];
  line_addr_t                 wb_line_q  [WbEntries];
  logic [L2MshrEntries-1:0]   granted_q;
  logic [L2MshrEntries-1:0]   handed_q;
  logic [L2MshrEntries-1:0]   owed_q;
  logic [L2MshrEntries-1:0]   alloc_same_line;
  logic [WbEntries-1:0]       wb_same_line;
  logic [L2MshrIdxWidth-1:0]  dat_idx;

  always_comb begin
    dat_idx = '0;
    for (int i = 0; i < L2MshrEntries; i++) begin
      alloc_same_line[i] = !req_free[i] && (req_line_q[i] == l2p_l2m_alloc_i.line);
      if (req_dat_hit[i]) begin
        dat_idx = L2MshrIdxWidth'(i);
      end
    end
    for (int k = 0; k < WbEntries; k++) begin
      wb_same_line[k] = !wb_free[k] && (wb_line_q[k] == l2p_l2m_wb_i.line);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < L2MshrEntries; i++) begin
      if (alloc_take && alloc_onehot[i]) begin
        req_line_q[i] <= l2p_l2m_alloc_i.line;
      end
    end
    for (int k = 0; k < WbEntries; k++) begin
      if (wb_take && wb_onehot[k]) begin
        wb_line_q[k] <= l2p_l2m_wb_i.line;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
      handed_q  <= '0;
      owed_q    <= '0;
    end else begin
      if (dat_response) begin
        granted_q[dat_idx] <= (fab_l2m_dat_i.hdr.msg != MsgNack);
      end
      if (fill_take) begin
        handed_q[l2m_l2p_fill_o.idx] <= 1'b1;
      end
      if (l2p_l2m_fill_done_valid_i) begin
        handed_q[l2p_l2m_fill_done_i] <= 1'b0;
        owed_q[l2p_l2m_fill_done_i]   <= granted_q[l2p_l2m_fill_done_i];
      end
      if (ack_take) begin
        owed_q[ack_out_idx_q] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Channel handshakes
  // ===========================================================================

  req_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_fab_req_valid_o && !fab_l2m_req_ready_i
    |=> l2m_fab_req_valid_o && $stable(l2m_fab_req_o));

  dat_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fab_l2m_dat_valid_i && !l2m_fab_dat_ready_o
    |=> fab_l2m_dat_valid_i && $stable(fab_l2m_dat_i));

  alloc_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2p_l2m_alloc_valid_i && !l2m_l2p_alloc_ready_o
    |=> l2p_l2m_alloc_valid_i && $stable(l2p_l2m_alloc_i));

  wb_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2p_l2m_wb_valid_i && !l2m_l2p_wb_ready_o
    |=> l2p_l2m_wb_valid_i && $stable(l2p_l2m_wb_i));

  fill_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_l2p_fill_valid_o && !l2p_l2m_fill_ready_i
    |=> l2m_l2p_fill_valid_o && $stable(l2m_l2p_fill_o));

  compack_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_snp_compack_valid_o && !snp_l2m_compack_ready_i
    |=> l2m_snp_compack_valid_o && $stable(l2m_snp_compack_o));

  cru_nack_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_cru_nack_valid_o && !cru_l2m_nack_ready_i
    |=> l2m_cru_nack_valid_o && $stable(l2m_cru_nack_o));

  ready_after_init : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_i |-> !l2m_l2p_alloc_ready_o && !l2m_l2p_wb_ready_o && !l2m_fab_dat_ready_o);

  // DAT never waits once init is done
  dat_always_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_done_i |-> l2m_fab_dat_ready_o);

  status_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({l2m_fab_req_valid_o, l2m_fab_dat_ready_o, l2m_l2p_fill_valid_o,
                 l2m_snp_compack_valid_o, l2m_cru_nack_valid_o, l2m_cru_nack_pending_o,
                 l2m_ac_tx_pending_o, l2m_ac_fills_pending_o}));

  // ===========================================================================
  // Message framing
  // ===========================================================================

  // PutM beats leave back to back with nothing between them
  putm_adjacent : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_take && (l2m_fab_req_o.hdr.msg == MsgPutM) && !l2m_fab_req_o.hdr.beat
    |=> l2m_fab_req_valid_o && (l2m_fab_req_o.hdr.msg == MsgPutM) && l2m_fab_req_o.hdr.beat
        && (l2m_fab_req_o.hdr.addr == $past(l2m_fab_req_o.hdr.addr)));

  req_second_beat_putm : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_fab_req_valid_o && l2m_fab_req_o.hdr.beat |-> (l2m_fab_req_o.hdr.msg == MsgPutM));

  // The home may leave idle cycles between the beats of a Data, but no other
  // DAT flit
  logic       data_open_q;
  line_addr_t data_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_open_q <= 1'b0;
    end else if (dat_take) begin
      data_open_q <= (fab_l2m_dat_i.hdr.msg == MsgData) && !fab_l2m_dat_i.hdr.beat;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_take) begin
      data_line_q <= fab_l2m_dat_i.hdr.addr;
    end
  end

  data_beats_paired : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_take && data_open_q
    |-> (fab_l2m_dat_i.hdr.msg == MsgData) && fab_l2m_dat_i.hdr.beat
        && (fab_l2m_dat_i.hdr.addr == data_line_q));

  // ===========================================================================
  // Request level
  // ===========================================================================

  logic   req_held_q;
  level_t live_level;
  logic   req_is_request;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_held_q <= 1'b0;
    end else begin
      req_held_q <= l2m_fab_req_valid_o && !fab_l2m_req_ready_i;
    end
  end

  assign live_level     = (tx_state_i.active && tx_state_i.chain_policy && tx_state_i.level.valid)
                          ? tx_state_i.level : '0;
  assign req_is_request = l2m_fab_req_o.hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade};

  // Later cycles of the same offer are covered by req_stable
  req_level_first_offer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_fab_req_valid_o && !req_held_q && req_is_request
    |-> (l2m_fab_req_o.hdr.level == live_level));

  put_level_zero : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_fab_req_valid_o && !req_is_request |-> (l2m_fab_req_o.hdr.level == '0));

  // ===========================================================================
  // Entry invariants
  // ===========================================================================

  one_entry_per_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_take |-> (alloc_same_line == '0));

  one_writeback_per_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_take |-> (wb_same_line == '0));

  response_matches_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_response |-> $onehot(req_dat_hit));

  second_beat_matches_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_take && (fab_l2m_dat_i.hdr.msg == MsgData) && fab_l2m_dat_i.hdr.beat |-> $onehot(req_dat_hit));

  putack_matches_writeback : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dat_putack |-> $onehot(wb_dat_hit));

  // Done may come in the cycle the fill is taken
  fill_done_after_fill : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2p_l2m_fill_done_valid_i
    |-> handed_q[l2p_l2m_fill_done_i] || (fill_take && (l2m_l2p_fill_o.idx == l2p_l2m_fill_done_i)));

  compack_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_take |-> owed_q[ack_out_idx_q] && (req_line_q[ack_out_idx_q] == l2m_snp_compack_o));

  no_compack_left : assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_take |-> ((owed_q & alloc_onehot) == '0));

  fill_kind_legal : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_l2p_fill_valid_o |-> (l2m_l2p_fill_o.kind != 2'd3));

  // ===========================================================================
  // Nack hand-over
  // ===========================================================================

  nack_report_tx : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_cru_nack_valid_o |-> l2m_cru_nack_o.tx);

  nack_pending_only_active : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_cru_nack_pending_o |-> tx_state_i.active);

  nack_pending_rises_at_nack : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !l2m_cru_nack_pending_o ##1 l2m_cru_nack_pending_o
    |-> $past(dat_take && (fab_l2m_dat_i.hdr.msg == MsgNack)));

  // The answer report of an L1 request, which ends its stall when it is Data or
  // Grant, follows the last DAT flit by one cycle
  answer_report_at_last_flit : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_l1m_answered_valid_o |-> $past(dat_answer_end));

  answer_grant_not_nack : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_l1m_answered_valid_o |->
      (l2m_l1m_answered_grant_o == $past(fab_l2m_dat_i.hdr.msg != MsgNack)));

  // The stall may end only when the pipeline passes the Nack on, or when the
  // transaction ends
  nack_pending_falls_at_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_cru_nack_pending_o ##1 !l2m_cru_nack_pending_o
    |-> $past(l2p_l2m_fill_done_valid_i) || !tx_state_i.active
        || (tx_state_i.epoch != $past(tx_state_i.epoch)));

  // ===========================================================================
  // Requests of the ended epoch
  // ===========================================================================

  // Age of each entry's epoch: 0 current, 1 the epoch just ended, 2 older
  localparam logic [1:0] AgeCurrent = 2'd0;
  localparam logic [1:0] AgeEnded   = 2'd1;
  localparam logic [1:0] AgeOlder   = 2'd2;

  logic [1:0]               age_q [L2MshrEntries];
  logic [1:0]               age_now [L2MshrEntries];
  logic [L2MshrEntries-1:0] tx_q;
  logic [L2MshrEntries-1:0] unanswered_q;
  logic [L2MshrEntries-1:0] ended_waiting;
  epoch_t                   epoch_seen_q;
  logic                     epoch_moved;

  assign epoch_moved = (tx_state_i.epoch != epoch_seen_q);

  always_comb begin
    for (int i = 0; i < L2MshrEntries; i++) begin
      age_now[i]       = (epoch_moved && (age_q[i] != AgeOlder)) ? age_q[i] + 2'd1 : age_q[i];
      ended_waiting[i] = unanswered_q[i] && tx_q[i] && (age_now[i] == AgeEnded);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_seen_q <= '0;
      tx_q         <= '0;
      unanswered_q <= '0;
      for (int i = 0; i < L2MshrEntries; i++) begin
        age_q[i] <= AgeOlder;
      end
    end else begin
      epoch_seen_q <= tx_state_i.epoch;
      for (int i = 0; i < L2MshrEntries; i++) begin
        age_q[i] <= age_now[i];
      end
      if (dat_answer_end) begin
        unanswered_q[dat_idx] <= 1'b0;
      end
      for (int i = 0; i < L2MshrEntries; i++) begin
        if (alloc_take && alloc_onehot[i]) begin
          tx_q[i]         <= l2p_l2m_alloc_i.tx;
          unanswered_q[i] <= 1'b1;
          if (l2p_l2m_alloc_i.epoch == tx_state_i.epoch) begin
            age_q[i] <= AgeCurrent;
          end else if (l2p_l2m_alloc_i.epoch == epoch_t'(tx_state_i.epoch - 1'b1)) begin
            age_q[i] <= AgeEnded;
          end else begin
            age_q[i] <= AgeOlder;
          end
        end
      end
    end
  end

  // The restart waits on exactly these requests, ownership requests included
  fills_pending_exact : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2m_ac_fills_pending_o == (ended_waiting != '0));

  // Unused inputs kept so the bind can connect by name
  logic unused_inputs;
  assign unused_inputs = ^{tx_state_i.stalled, tx_state_i.init_level, tx_state_i.sig_enable};

endmodule

bind bft_l2_mshr bft_l2_mshr_chk u_bft_l2_mshr_chk (.*);
