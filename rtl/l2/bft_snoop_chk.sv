// =============================================================================
// bft_snoop_chk.sv : assertions for the snoop handler
// =============================================================================

module bft_snoop_chk
  import bft_pkg::*;
  import bft_l2_pkg::*;
(
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        init_done_i,
  input tx_state_t                   tx_state_i,

  input logic                        fab_snp_valid_i,
  input logic                        snp_fab_ready_o,
  input fab_flit_t                   fab_snp_i,
  input logic                        snp_fab_rsp_valid_o,
  input logic                        fab_snp_rsp_ready_i,
  input fab_flit_t                   snp_fab_rsp_o,

  input logic                        snp_l1_look_valid_o,
  input logic                        l1_snp_look_ready_i,
  input probe_look_t                 snp_l1_look_o,
  input logic                        snp_l1_act_valid_o,
  input logic                        l1_snp_act_ready_i,
  input probe_act_t                  snp_l1_act_o,
  input logic                        snp_cru_decide_valid_o,
  input logic                        l2m_snp_compack_valid_i,
  input logic                        snp_l2m_compack_ready_o,
  input busy_mark_t [BusyLines-1:0]  l2p_snp_busy_i,
  input line_mark_t [SnpEntries-1:0] snp_l2p_lock_o,
  input logic                        l2p_snp_evict_valid_i,
  input logic                        snp_l2p_evict_ready_o,

  input logic                        l2p_snp_pass_ready_i,
  input logic                        l2p_snp_hold_i,
  input logic                        l2p_snp_hold_soon_i,
  input logic                        l2p_snp_arrive_late_i,
  input logic                        l1_snp_fill_wait_i,
  input logic [SnpEntries-1:0]       valid_q,
  input snp_req_t [SnpEntries-1:0]   req_q,
  input logic [SnpDataSlots-1:0]     slot_busy_q,
  input logic [SnpEntries-1:0]       proceed,
  input logic [SnpEntries-1:0]       act_sent_q,
  input logic [SnpEntries-1:0]       locked_q,
  input logic [SnpEntries-1:0]       l1_hit_q,
  input logic [SnpEntries-1:0]       l1_write_q,
  input logic [SnpEntries-1:0]       live_q,
  input logic                        snp_take,
  input logic [SnpEntries-1:0]       new_entry,
  input snp_req_t                    new_req,
  input logic [SnpEntries-1:0]       finish,
  input logic [SnpEntries-1:0]       lookup_ready,
  input logic                        update_soon,
  input logic [SnpEntries-1:0]       lookup_fire,
  input logic [SnpEntries-1:0]       update_fire,
  input logic [SnpEntries-1:0]       update_q,
  input logic [SnpEntries-1:0]       is_evict,
  input logic [SnpEntries-1:0]       fill_wait_q,
  input logic [SnpEntries-1:0]       nack_q,
  input logic [SnpEntries-1:0]       redo_q,
  input logic [SnpEntries-1:0]       decided_q,
  input logic [SnpEntries-1:0]       send,
  input snp_idx_t                    cru_idx,
  input snp_idx_t                    choice_idx,
  input logic                        choice_compack,
  input logic                        stay_passed_q
);

  // ===========================================================================
  // Reset, sweep and handshakes
  // ===========================================================================

  snp_closed_during_sweep : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_i |-> !snp_fab_ready_o && !snp_fab_rsp_valid_o && !snp_l1_look_valid_o);

  rsp_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_fab_rsp_valid_o && !fab_snp_rsp_ready_i
    |=> snp_fab_rsp_valid_o && $stable(snp_fab_rsp_o));

  look_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l1_look_valid_o && !l1_snp_look_ready_i
    |=> snp_l1_look_valid_o && $stable(snp_l1_look_o));

  // An act offer may change while it waits, but only to another entry that
  // has been decided, has proceeded and still holds its L1 lock
  act_of_decided_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l1_act_valid_o |-> valid_q[snp_l1_act_o.tag] && proceed[snp_l1_act_o.tag]
                           && !act_sent_q[snp_l1_act_o.tag] && locked_q[snp_l1_act_o.tag]);

  // The L1 look and the lookup pass move together
  look_with_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l1_look_valid_o |-> l1_snp_look_ready_i && l2p_snp_pass_ready_i);

  compack_taken_when_offered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l2m_compack_ready_o |-> l2m_snp_compack_valid_i);

  // ===========================================================================
  // RSP messages: beats back to back, one answer per accepted SNP
  // ===========================================================================

  logic       data_open_q;
  line_addr_t data_line_q;
  int unsigned pending_q;
  logic       rsp_fire;
  logic       answer_done;

  assign rsp_fire    = snp_fab_rsp_valid_o && fab_snp_rsp_ready_i;
  assign answer_done = rsp_fire && (snp_fab_rsp_o.hdr.msg != MsgCompAck)
                    && ((snp_fab_rsp_o.hdr.msg != MsgAckData) || snp_fab_rsp_o.hdr.beat);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_open_q <= 1'b0;
      data_line_q <= '0;
      pending_q   <= 0;
    end else begin
      if (rsp_fire) begin
        data_open_q <= (snp_fab_rsp_o.hdr.msg == MsgAckData) && !snp_fab_rsp_o.hdr.beat;
        data_line_q <= snp_fab_rsp_o.hdr.addr;
      end
      pending_q <= pending_q + ((fab_snp_valid_i && snp_fab_ready_o) ? 1 : 0)
                             - (answer_done ? 1 : 0);
    end
  end

  data_not_interleaved : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_fab_rsp_valid_o && data_open_q
    |-> (snp_fab_rsp_o.hdr.msg == MsgAckData) && snp_fab_rsp_o.hdr.beat
        && (snp_fab_rsp_o.hdr.addr == data_line_q));

  data_starts_with_beat0 : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_fab_rsp_valid_o && !data_open_q |-> !snp_fab_rsp_o.hdr.beat);

  answer_has_snoop : assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_done |-> pending_q != 0);

  snp_accept_only_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fab_snp_valid_i && snp_fab_ready_o
    |-> fab_snp_i.hdr.msg inside {MsgFwdGetS, MsgFwdGetX, MsgInv});

  // ===========================================================================
  // SNP hold and answer slots
  // ===========================================================================

  logic [SnpEntries-1:0] forward_held;
  logic [SnpEntries-1:0] evict_held;
  logic                  slot_shared;
  logic                  slot_not_busy;

  always_comb begin
    slot_shared   = 1'b0;
    slot_not_busy = 1'b0;
    for (int entry = 0; entry < SnpEntries; entry++) begin
      forward_held[entry] = valid_q[entry] && (req_q[entry].kind inside {KindFwdGetS, KindFwdGetX});
      evict_held[entry]   = valid_q[entry] && (req_q[entry].kind == KindEvict);
      slot_not_busy      |= forward_held[entry] && !slot_busy_q[req_q[entry].slot];
    end
    for (int first = 0; first < SnpEntries; first++) begin
      for (int second = first + 1; second < SnpEntries; second++) begin
        slot_shared |= forward_held[first] && forward_held[second]
                    && (req_q[first].slot == req_q[second].slot);
      end
    end
  end

  // Two or more lookups waiting at the end of a cycle, counting a new entry
  // that no live entry of its line holds back, or such a new SNP entry whose
  // set the pipeline holds in the next cycle
  logic [SnpEntries-1:0] line_live;
  logic                  backlog_q;
  logic                  snp_hold_due;

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      line_live[entry] = valid_q[entry] && !finish[entry] && (req_q[entry].line == new_req.line);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= 1'b0;
    end else begin
      backlog_q <= ($countones(lookup_ready & ~lookup_fire)
                    + ((new_entry != '0) && (line_live == '0) ? 1 : 0) >= 2)
                || (snp_take && (line_live == '0) && l2p_snp_arrive_late_i);
    end
  end

  // After initialization SNP is held exactly for a full entry table, four
  // forwards in the answer slots, an L2 eviction entering, a lookup backlog,
  // a forced update pass due, a snoop-lookup hold of the pipeline due, an L1
  // fill that waited for the tag copy, or a waiting lookup passed by a due one
  assign snp_hold_due = (valid_q == '1) || ($countones(forward_held) >= SnpDataSlots)
                     || (l2p_snp_evict_valid_i && snp_l2p_evict_ready_o)
                     || backlog_q || update_soon || l2p_snp_hold_soon_i || l1_snp_fill_wait_i
                     || stay_passed_q;

  // The passed-lookup hold starts only after a cycle in which one lookup
  // passed while another, left waiting in the cycle before, was still ready
  logic [SnpEntries-1:0] left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else begin
      left_q <= lookup_ready & ~lookup_fire;
    end
  end

  stay_passed_after_pass : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(stay_passed_q)
    |-> $past((lookup_fire != '0) && ((left_q & lookup_ready & ~lookup_fire) != '0)));

  // The hold ends once no lookup waits
  stay_passed_needs_waiter : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stay_passed_q |-> $past((lookup_ready & ~lookup_fire) != '0));

  snp_hold_allowed : assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_done_i |-> snp_fab_ready_o == !snp_hold_due);

  // A snoop is taken only when no lookup hold can meet it in the next cycle
  snp_taken_before_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_take |-> !l2p_snp_hold_i && !l2p_snp_hold_soon_i && !update_soon);

  // A snoop that can start its lookup in the cycle after it was taken waits at
  // most LookupSlack cycles more than the passes lost while it waits, a lost
  // pass being a cycle with a lookup ready and none started. The slack covers
  // an older lookup left by a lost pass and one freed by the end of an earlier
  // snoop of its line. The bound is not kept once the L1 has refused looks in
  // two cycles running, because the pick then moves on to later snoops.
  localparam int unsigned LookupSlack = 2;

  logic [SnpEntries-1:0] timed_q;
  logic [SnpEntries-1:0] first_q;
  int unsigned           look_wait_q [SnpEntries];
  int unsigned           look_lost_q [SnpEntries];
  logic                  pass_lost;
  logic                  look_refused;
  logic                  look_refused_q;

  assign pass_lost    = (lookup_ready != '0) && (lookup_fire == '0);
  assign look_refused = (lookup_ready != '0) && !l1_snp_look_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_refused_q <= 1'b0;
    end else begin
      look_refused_q <= look_refused;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_q <= '0;
      first_q <= '0;
      for (int entry = 0; entry < SnpEntries; entry++) begin
        look_wait_q[entry] <= 0;
        look_lost_q[entry] <= 0;
      end
    end else begin
      for (int entry = 0; entry < SnpEntries; entry++) begin
        if (new_entry[entry]) begin
          timed_q[entry]     <= snp_take;
          first_q[entry]     <= 1'b1;
          look_wait_q[entry] <= 0;
          look_lost_q[entry] <= 0;
        end else begin
          first_q[entry] <= 1'b0;
          if (lookup_fire[entry] || (first_q[entry] && !lookup_ready[entry])
              || (look_refused && look_refused_q)) begin
            timed_q[entry] <= 1'b0;
          end
          if (timed_q[entry] && lookup_ready[entry] && !lookup_fire[entry]) begin
            look_wait_q[entry] <= look_wait_q[entry] + 1;
            look_lost_q[entry] <= look_lost_q[entry] + (pass_lost ? 1 : 0);
          end
        end
      end
    end
  end

  for (genvar entry = 0; entry < SnpEntries; entry++) begin : g_look_wait
    lookup_start_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
      timed_q[entry] && !first_q[entry] |-> look_wait_q[entry] <= look_lost_q[entry] + LookupSlack);
  end

  // A snoop taken with no live entry of its line starts its lookup in the
  // next cycle, or two cycles later when its set was busy, unless the L1
  // refuses the look
  logic [SnpEntries-1:0] late_take_q;
  logic [SnpEntries-1:0] due_take_q;
  logic                  take_late;

  assign take_late = snp_take && l2p_snp_arrive_late_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_take_q <= '0;
      due_take_q  <= '0;
    end else begin
      late_take_q <= (snp_take && (line_live == '0) && take_late) ? new_entry : '0;
      due_take_q  <= (snp_take && (line_live == '0) && !take_late) ? new_entry : late_take_q;
    end
  end

  lookup_on_time : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((due_take_q & lookup_ready) != '0) && l1_snp_look_ready_i
    |-> ((due_take_q & lookup_fire) != '0));

  // Every busy slot belongs to exactly one forward
  slots_match_forwards : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($countones(slot_busy_q) == $countones(forward_held)) && !slot_shared && !slot_not_busy);

  one_eviction_buffer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(evict_held) <= 1);

  // ===========================================================================
  // Probes and line locks
  // ===========================================================================

  // Only a snoop passes a permission fill. An L2 eviction, and a snoop that
  // found its line absent from the L1, wait for every fill of the line.
  logic look_meets_fill;

  always_comb begin
    look_meets_fill = 1'b0;
    for (int mark = 0; mark < BusyLines; mark++) begin
      look_meets_fill |= l2p_snp_busy_i[mark].valid
                      && (!l2p_snp_busy_i[mark].permission || is_evict[snp_l1_look_o.tag]
                          || fill_wait_q[snp_l1_look_o.tag])
                      && (l2p_snp_busy_i[mark].line == snp_l1_look_o.line);
    end
  end

  no_probe_over_fill : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l1_look_valid_o && l1_snp_look_ready_i |-> !look_meets_fill);

  // A fill is cancelled only by a decision that takes a line the L1 holds
  cancel_takes_held_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l1_act_valid_o && snp_l1_act_o.cancel_fill
    |-> l1_hit_q[snp_l1_act_o.tag] && !nack_q[snp_l1_act_o.tag]
        && !is_evict[snp_l1_act_o.tag] && !redo_q[snp_l1_act_o.tag]);

  // A line absent from the L1 with a fill on its way is never answered early
  redo_never_answers : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (send & redo_q) == '0);

  redo_decided : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (redo_q & ~decided_q) == '0);

  logic double_lock;

  always_comb begin
    double_lock = 1'b0;
    for (int first = 0; first < SnpEntries; first++) begin
      for (int second = first + 1; second < SnpEntries; second++) begin
        double_lock |= snp_l2p_lock_o[first].valid && snp_l2p_lock_o[second].valid
                    && (snp_l2p_lock_o[first].line == snp_l2p_lock_o[second].line);
      end
    end
  end

  one_update_per_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !double_lock);

  decide_only_in_transaction : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_cru_decide_valid_o |-> tx_state_i.active);

  // ===========================================================================
  // Update passes
  // ===========================================================================

  // At most UpdateLookups lookup passes go between two update passes while an
  // update waits, and waiting updates are taken in turn. An update therefore
  // waits behind at most SnpEntries - 1 other update passes and
  // SnpEntries * UpdateLookups lookup passes.
  localparam int unsigned UpdateLookups = 8;

  int unsigned lookups_between_q;
  int unsigned update_lookups_q [SnpEntries];
  int unsigned update_others_q  [SnpEntries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookups_between_q <= 0;
      for (int entry = 0; entry < SnpEntries; entry++) begin
        update_lookups_q[entry] <= 0;
        update_others_q[entry]  <= 0;
      end
    end else begin
      if (update_fire != '0) begin
        lookups_between_q <= 0;
      end else if ((lookup_fire != '0) && (update_q != '0)) begin
        lookups_between_q <= lookups_between_q + 1;
      end
      for (int entry = 0; entry < SnpEntries; entry++) begin
        if (!update_q[entry] || update_fire[entry]) begin
          update_lookups_q[entry] <= 0;
          update_others_q[entry]  <= 0;
        end else begin
          update_lookups_q[entry] <= update_lookups_q[entry] + ((lookup_fire != '0) ? 1 : 0);
          update_others_q[entry]  <= update_others_q[entry] + ((update_fire != '0) ? 1 : 0);
        end
      end
    end
  end

  lookups_between_updates : assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookups_between_q <= UpdateLookups);

  for (genvar entry = 0; entry < SnpEntries; entry++) begin : g_update
    update_wait_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (update_lookups_q[entry] <= SnpEntries * UpdateLookups)
      && (update_others_q[entry] < SnpEntries));
  end

  // ===========================================================================
  // No other core reads a write-set line before commit
  // ===========================================================================

  // The line was seen with W set by its look, in the transaction still running
  function automatic logic write_live(snp_idx_t idx);
    return l1_hit_q[idx] && l1_write_q[idx] && tx_state_i.active && live_q[idx];
  endfunction

  no_answer_over_write_set : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_fab_rsp_valid_o && !choice_compack
    && (snp_fab_rsp_o.hdr.msg inside {MsgAck, MsgAckData}) |-> !write_live(choice_idx));

  no_speculative_read : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l1_act_valid_o && snp_l1_act_o.read_data |-> !write_live(snp_l1_act_o.tag));

  // ===========================================================================
  // Results of an ended transaction never match
  // ===========================================================================

  // Epoch advances are counted here without wrapping, apart from the flag of
  // the design, so a lookup that is 256 epochs old is told apart
  logic [31:0] epochs_q;
  logic [31:0] look_epochs_q [SnpEntries];
  epoch_t      epoch_seen_q;
  logic        epoch_step;
  logic [31:0] epochs_now;

  assign epoch_step = tx_state_i.epoch != epoch_seen_q;
  assign epochs_now = epochs_q + (epoch_step ? 32'd1 : 32'd0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epochs_q     <= '0;
      epoch_seen_q <= '0;
    end else begin
      epochs_q     <= epochs_now;
      epoch_seen_q <= tx_state_i.epoch;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      if (lookup_fire[entry]) begin
        look_epochs_q[entry] <= epochs_now;
      end
    end
  end

  decide_only_current_lookup : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_cru_decide_valid_o |-> look_epochs_q[cru_idx] == epochs_now);

  for (genvar entry = 0; entry < SnpEntries; entry++) begin : g_live
    live_only_current_lookup : assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[entry] && live_q[entry] && tx_state_i.active
      |-> look_epochs_q[entry] == epochs_now);
  end

endmodule

bind bft_snoop bft_snoop_chk u_snoop_chk (
  .*
);
