// =============================================================================
// bft_store_buffer_chk.sv : store buffer assertions
// =============================================================================

module bft_store_buffer_chk
  import bft_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        init_done_i,
  input  logic                        abort_clear_i,
  input  logic                        tx_active_i,
  input  epoch_t                      tx_epoch_i,
  input  logic                        cp_sb_window_i,
  input  logic                        core_sb_st_valid_i,
  input  logic                        sb_core_st_ready_o,
  input  logic                        core_sb_st_tx_i,
  input  logic                        sb_apb_dropped_o,
  input  logic                        sb_l1_drain_valid_o,
  input  logic                        l1_sb_drain_ready_i,
  input  drain_req_t                  sb_l1_drain_o,
  input  logic                        l1_sb_drain_rsp_valid_i,
  input  drain_rsp_t                  l1_sb_drain_rsp_i,
  input  logic                        sb_l2_own_valid_o,
  input  logic                        l2_sb_own_ready_i,
  input  own_req_t                    sb_l2_own_o,
  input  logic                        sb_ac_own_pending_o,
  input  sb_ptr_t                     sb_l1_head_o,
  input  sb_ptr_t                     sb_l1_tail_o,
  input  sb_ptr_t                     send_q,
  input  logic [SbEntries-1:0]        sent_q,
  input  logic [SbEntries-1:0]        done_q,
  input  logic [SbEntries-1:0]        dead_q,
  input  logic [SbEntries-1:0]        occupied,
  input  logic [SbEntries-1:0]        own_want_q,
  input  logic [SbEntries-1:0]        own_sent_q,
  input  logic [SbEntries-1:0]        own_pending,
  input  logic [SbEntries-1:0]        own_busy_q,
  input  logic                        l1_sb_merge_valid_i,
  input  sb_ptr_t                     l1_sb_merge_ptr_i,
  input  logic                        fail_q,
  input  logic                        resend_q,
  input  sb_ptr_t                     rewind_q
);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  sb_ptr_t count;

  assign count = sb_l1_tail_o - sb_l1_head_o;

  no_ready_before_init : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_i |-> !sb_core_st_ready_o);

  // The occupancy flops match the entries from the head up to the tail
  logic [SbEntries-1:0]    occupied_ref;
  logic [SbPtrWidth-2:0]   position_ref [SbEntries];

  always_comb begin
    for (int unsigned entry = 0; entry < SbEntries; entry++) begin
      position_ref[entry] = (SbPtrWidth - 1)'(entry) - sb_l1_head_o[SbPtrWidth-2:0];
      occupied_ref[entry] = {1'b0, position_ref[entry]} < count;
    end
  end

  occupied_exact : assert property (@(posedge clk_i) disable iff (!rst_ni)
    occupied == occupied_ref);

  drain_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_l1_drain_valid_o && !l1_sb_drain_ready_i |=>
      sb_l1_drain_valid_o && $stable(sb_l1_drain_o));

  own_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_l2_own_valid_o && !l2_sb_own_ready_i |=>
      sb_l2_own_valid_o && $stable(sb_l2_own_o));

  // ===========================================================================
  // Dropped stores
  // ===========================================================================

  logic st_fire;
  logic st_drop;

  assign st_fire = core_sb_st_valid_i && sb_core_st_ready_o;
  assign st_drop = st_fire && core_sb_st_tx_i && (!tx_active_i || abort_clear_i || cp_sb_window_i);

  // A dropped store takes no entry and is counted exactly once
  dropped_not_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
    st_drop |=> (sb_l1_tail_o == $past(sb_l1_tail_o)));

  dropped_counted : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_apb_dropped_o == st_drop);

  // ===========================================================================
  // Ownership requests
  // ===========================================================================

  own_want_or_sent : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (own_want_q & own_sent_q) == '0);

  own_busy_sent : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (own_busy_q & ~own_sent_q) == '0);

  // A waiting entry is never passed over while the output register is free
  own_not_skipped : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (own_pending != '0) && (!sb_l2_own_valid_o || l2_sb_own_ready_i) &&
      !abort_clear_i |=> sb_l2_own_valid_o);

  // The restart waits while the output register holds a transactional request
  // of the ended epoch, until the L2 takes it
  own_pending_exact : assert property (@(posedge clk_i) disable iff (!rst_ni)
    sb_ac_own_pending_o == (sb_l2_own_valid_o && sb_l2_own_o.tx
                            && (epoch_t'(sb_l2_own_o.epoch + 1'b1) == tx_epoch_i)));

  // ===========================================================================
  // Pointers
  // ===========================================================================

  count_in_range : assert property (@(posedge clk_i) disable iff (!rst_ni)
    count <= sb_ptr_t'(SbEntries));

  head_steps_by_one : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ##1 (sb_l1_head_o != $past(sb_l1_head_o)) |-> (sb_l1_head_o == $past(sb_l1_head_o) + 1'b1));

  send_inside : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sb_ptr_t'(send_q - sb_l1_head_o)) <= count);

  sent_occupied : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sent_q & ~occupied) == '0);

  done_not_sent : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sent_q & done_q) == '0);

  // ===========================================================================
  // Drain answers in order
  // ===========================================================================

  sb_ptr_t     order_q [SbEntries];
  logic [4:0]  order_head_q;
  logic [4:0]  order_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q <= '0;
      order_tail_q <= '0;
    end else begin
      if (sb_l1_drain_valid_o && l1_sb_drain_ready_i) begin
        order_q[order_tail_q[3:0]] <= sb_l1_drain_o.ptr;
        order_tail_q               <= order_tail_q + 1'b1;
      end
      if (l1_sb_drain_rsp_valid_i) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  answer_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_sb_drain_rsp_valid_i |-> (order_head_q != order_tail_q));

  answer_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_sb_drain_rsp_valid_i |-> (l1_sb_drain_rsp_i.ptr == order_q[order_head_q[3:0]]));

  answer_for_sent : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_sb_drain_rsp_valid_i |-> sent_q[l1_sb_drain_rsp_i.ptr[3:0]]);

  // ===========================================================================
  // Missed entry written by its fill
  // ===========================================================================

  // The fill writes only the entry the store buffer waits to resend, before the resend
  merge_of_rewind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_sb_merge_valid_i |-> fail_q && !resend_q && (l1_sb_merge_ptr_i == rewind_q)
                            && !sent_q[l1_sb_merge_ptr_i[3:0]]
                            && occupied[l1_sb_merge_ptr_i[3:0]]);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  store_stalled : cover property (@(posedge clk_i) disable iff (!rst_ni)
    core_sb_st_valid_i && init_done_i && !sb_core_st_ready_o);
  full_seen     : cover property (@(posedge clk_i) disable iff (!rst_ni)
    count == sb_ptr_t'(SbEntries));
  wrap_seen     : cover property (@(posedge clk_i) disable iff (!rst_ni)
    sb_l1_tail_o[SbPtrWidth-1] != sb_l1_head_o[SbPtrWidth-1]);
  dead_sent     : cover property (@(posedge clk_i) disable iff (!rst_ni)
    sb_l1_drain_valid_o && l1_sb_drain_ready_i && dead_q[sb_l1_drain_o.ptr[3:0]]);
  own_backlog   : cover property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(own_pending) > 1);
  own_blocks    : cover property (@(posedge clk_i) disable iff (!rst_ni)
    init_done_i && !sb_l1_drain_valid_o && (own_busy_q != '0));
  merge_seen    : cover property (@(posedge clk_i) disable iff (!rst_ni)
    l1_sb_merge_valid_i);

endmodule

bind bft_store_buffer bft_store_buffer_chk u_store_buffer_chk (
  .clk_i                   (clk_i),
  .rst_ni                  (rst_ni),
  .init_done_i             (init_done_i),
  .abort_clear_i           (ac_gang_i.abort_clear),
  .tx_active_i             (tx_state_i.active),
  .tx_epoch_i              (tx_state_i.epoch),
  .cp_sb_window_i          (cp_sb_window_i),
  .core_sb_st_valid_i      (core_sb_st_valid_i),
  .sb_core_st_ready_o      (sb_core_st_ready_o),
  .core_sb_st_tx_i         (core_sb_st_i.tx),
  .sb_apb_dropped_o        (sb_apb_dropped_o),
  .sb_l1_drain_valid_o     (sb_l1_drain_valid_o),
  .l1_sb_drain_ready_i     (l1_sb_drain_ready_i),
  .sb_l1_drain_o           (sb_l1_drain_o),
  .l1_sb_drain_rsp_valid_i (l1_sb_drain_rsp_valid_i),
  .l1_sb_drain_rsp_i       (l1_sb_drain_rsp_i),
  .sb_l2_own_valid_o       (sb_l2_own_valid_o),
  .l2_sb_own_ready_i       (l2_sb_own_ready_i),
  .sb_l2_own_o             (sb_l2_own_o),
  .sb_ac_own_pending_o     (sb_ac_own_pending_o),
  .sb_l1_head_o            (sb_l1_head_o),
  .sb_l1_tail_o            (sb_l1_tail_o),
  .send_q                  (send_q),
  .sent_q                  (sent_q),
  .done_q                  (done_q),
  .dead_q                  (dead_q),
  .occupied                (occupied),
  .own_want_q              (own_want_q),
  .own_sent_q              (own_sent_q),
  .own_pending             (own_pending),
  .own_busy_q              (own_busy_q),
  .l1_sb_merge_valid_i     (l1_sb_merge_valid_i),
  .l1_sb_merge_ptr_i       (l1_sb_merge_ptr_i),
  .fail_q                  (fail_q),
  .resend_q                (resend_q),
  .rewind_q                (rewind_q)
);
