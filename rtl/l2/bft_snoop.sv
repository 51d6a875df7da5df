// =============================================================================
// bft_snoop.sv : forward and invalidation handling, RSP channel
// =============================================================================

module bft_snoop
  import bft_pkg::*;
  import bft_l2_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        init_done_i,
  input  core_id_t                    core_id_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the active flag is needed here
  input  tx_state_t                   tx_state_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Fabric SNP and RSP
  input  logic                        fab_snp_valid_i,
  output logic                        snp_fab_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // SNP flits carry no data
  input  fab_flit_t                   fab_snp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                        snp_fab_rsp_valid_o,
  input  logic                        fab_snp_rsp_ready_i,
  output fab_flit_t                   snp_fab_rsp_o,

  // L1 probe port
  output logic                        snp_l1_look_valid_o,
  input  logic                        l1_snp_look_ready_i,
  output probe_look_t                 snp_l1_look_o,
  input  logic                        l1_snp_look_valid_i,
  input  probe_look_rsp_t             l1_snp_look_i,
  output logic                        snp_l1_act_valid_o,
  input  logic                        l1_snp_act_ready_i,
  output probe_act_t                  snp_l1_act_o,
  input  logic                        l1_snp_act_valid_i,
  input  probe_act_rsp_t              l1_snp_act_i,
  input  beat_t                       l1_snp_act_beat_i,
  output logic                        snp_l1_read_hold_o,
  input  logic                        l1_snp_fill_wait_i,

  // Conflict decision
  output logic                        snp_cru_decide_valid_o,
  input  logic                        cru_snp_decide_ready_i,
  output decide_req_t                 snp_cru_decide_o,
  input  decide_rsp_t                 cru_snp_decide_i,

  // L2 MSHR look-up and CompAck
  output logic                        snp_l2m_look_valid_o,
  output line_addr_t                  snp_l2m_look_line_o,
  input  l2m_look_rsp_t               l2m_snp_look_i,
  input  logic                        l2m_snp_compack_valid_i,
  output logic                        snp_l2m_compack_ready_o,
  input  line_addr_t                  l2m_snp_compack_i,

  // L2 pipeline passes and line locks
  output logic                        snp_l2p_pass_valid_o,
  input  logic                        l2p_snp_pass_ready_i,
  output snp_pass_t                   snp_l2p_pass_o,
  input  logic                        l2p_snp_hold_i,
  input  logic                        l2p_snp_hold_soon_i,
  output line_mark_t [SnpEntries-1:0] snp_l2p_lock_o,
  output logic                        snp_l2p_arrive_valid_o,
  output line_addr_t                  snp_l2p_arrive_line_o,
  output logic [SnpEntries-1:0]       snp_l2p_lookup_wait_o,
  input  logic                        l2p_snp_arrive_late_i,
  input  logic                        l2p_snp_look_valid_i,
  input  snp_look_t                   l2p_snp_look_i,
  input  logic [1:0]                  l2p_snp_beat_valid_i,
  input  snp_beat_t [1:0]             l2p_snp_beat_i,
  input  busy_mark_t [BusyLines-1:0]  l2p_snp_busy_i,
  output logic                        snp_l2p_cancel_valid_o,
  output line_addr_t                  snp_l2p_cancel_line_o,

  // Inclusion victim probes for the L2 pipeline
  input  logic                        l2p_snp_evict_valid_i,
  output logic                        snp_l2p_evict_ready_o,
  input  line_addr_t                  l2p_snp_evict_i,
  output logic                        snp_l2p_evict_done_o,
  output logic                        snp_l2p_capacity_o
);

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic [SnpEntries-1:0]                      valid_q;
  snp_req_t [SnpEntries-1:0]                  req_q;
  logic [SnpEntries-1:0][SnpEntries-1:0]      after_q;
  logic [SnpEntries-1:0]                      live_q;
  snp_l2_result_t [SnpEntries-1:0]            l2_q;
  logic [SnpEntries-1:0]                      l1_hit_q;
  logic [SnpEntries-1:0]                      l1_read_q;
  logic [SnpEntries-1:0]                      l1_write_q;
  logic [SnpEntries-1:0]                      l1_modified_q;
  logic [SnpEntries-1:0]                      issued_q;
  logic [SnpEntries-1:0]                      locked_q;
  logic [SnpEntries-1:0]                      l2_done_q;
  logic [SnpEntries-1:0]                      l1_done_q;
  logic [SnpEntries-1:0]                      decided_q;
  logic [SnpEntries-1:0]                      abort_wait_q;
  logic [SnpEntries-1:0]                      nack_q;
  logic [SnpEntries-1:0]                      conflict_q;
  logic [SnpEntries-1:0]                      capacity_q;
  logic [SnpEntries-1:0]                      redo_q;
  logic [SnpEntries-1:0]                      fill_wait_q;
  l1_way_t [SnpEntries-1:0]                   l1_way_q;
  logic [SnpEntries-1:0]                      act_sent_q;
  logic [SnpEntries-1:0]                      dirty_q;
  logic [SnpEntries-1:0]                      wb_dirty_q;
  logic [SnpEntries-1:0]                      upgrade_q;
  logic [SnpEntries-1:0]                      update_q;
  logic [SnpEntries-1:0]                      answer_q;
  logic [SnpEntries-1:0]                      answer_data_q;
  level_t [SnpEntries-1:0]                    nack_level_q;
  probe_lock_t [SnpEntries-1:0]               lock_q;
  logic                                       beat_next_q;
  logic [SnpDataSlots-1:0]                    slot_busy_q;
  beat_t [SnpDataSlots-1:0][BeatsPerLine-1:0] slot_data_q;
  beat_t [BeatsPerLine-1:0]                   evict_data_q;
  snp_slot_t                                  new_slot_idx;
  snp_idx_t                                   beat_idx_q;
  logic                                       snp_take;
  logic [SnpEntries-1:0]                      new_entry;
  logic [SnpEntries-1:0]                      late_q;
  logic [SnpEntries-1:0]                      due_q;
  snp_req_t                                   new_req;
  logic [SnpEntries-1:0]                      finish;
  logic [SnpEntries-1:0]                      answer_raise;
  logic [SnpEntries-1:0]                      answer_raise_data;
  beat_t [SnpDataSlots-1:0][BeatsPerLine-1:0] slot_data_next;

  // Stage results
  logic [SnpEntries-1:0] lookup_ready;
  logic                  update_soon;
  logic                  stay_passed_q;
  logic [SnpEntries-1:0] lookup_fire;
  logic [SnpEntries-1:0] update_fire;
  logic [SnpEntries-1:0] is_evict;
  logic [SnpEntries-1:0] conflict;
  logic [SnpEntries-1:0] redo;
  logic [SnpEntries-1:0] cru_decide;
  logic [SnpEntries-1:0] plain_decide;
  logic [SnpEntries-1:0] proceed;
  logic                  act_fire;
  probe_act_t            act_q;
  logic [SnpEntries-1:0] send;

  logic                  urgent_read_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The checker and the cover points read these
  logic [SnpEntries-1:0] busy_line;
  snp_idx_t              cru_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Entry table, S0 allocation and entry updates
  // ===========================================================================

  bft_snoop_entry u_entry (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .init_done_i           (init_done_i),
    .fab_snp_valid_i       (fab_snp_valid_i),
    .snp_fab_ready_o       (snp_fab_ready_o),
    .fab_snp_i             (fab_snp_i),
    .l2p_snp_evict_valid_i (l2p_snp_evict_valid_i),
    .snp_l2p_evict_ready_o (snp_l2p_evict_ready_o),
    .l2p_snp_evict_i       (l2p_snp_evict_i),
    .l2p_snp_hold_soon_i   (l2p_snp_hold_soon_i),
    .l2p_snp_arrive_late_i (l2p_snp_arrive_late_i),
    .l1_snp_fill_wait_i    (l1_snp_fill_wait_i),
    .l2p_snp_look_valid_i  (l2p_snp_look_valid_i),
    .l2p_snp_look_i        (l2p_snp_look_i),
    .l2m_snp_look_i        (l2m_snp_look_i),
    .l2p_snp_beat_valid_i  (l2p_snp_beat_valid_i),
    .l2p_snp_beat_i        (l2p_snp_beat_i),
    .l1_snp_look_valid_i   (l1_snp_look_valid_i),
    .l1_snp_look_i         (l1_snp_look_i),
    .l1_snp_act_valid_i    (l1_snp_act_valid_i),
    .l1_snp_act_i          (l1_snp_act_i),
    .cru_snp_decide_i      (cru_snp_decide_i),
    .slot_busy_q           (slot_busy_q),
    .new_slot_idx          (new_slot_idx),
    .beat_idx_q            (beat_idx_q),
    .lookup_ready          (lookup_ready),
    .update_soon           (update_soon),
    .stay_passed_q         (stay_passed_q),
    .lookup_fire           (lookup_fire),
    .update_fire           (update_fire),
    .is_evict              (is_evict),
    .conflict              (conflict),
    .redo                  (redo),
    .cru_decide            (cru_decide),
    .plain_decide          (plain_decide),
    .proceed               (proceed),
    .act_fire              (act_fire),
    .act_q                 (act_q),
    .send                  (send),
    .snp_take              (snp_take),
    .new_entry             (new_entry),
    .late_q                (late_q),
    .due_q                 (due_q),
    .new_req               (new_req),
    .finish                (finish),
    .answer_raise          (answer_raise),
    .answer_raise_data     (answer_raise_data),
    .valid_q               (valid_q),
    .req_q                 (req_q),
    .after_q               (after_q),
    .l2_q                  (l2_q),
    .l1_hit_q              (l1_hit_q),
    .l1_read_q             (l1_read_q),
    .l1_write_q            (l1_write_q),
    .l1_modified_q         (l1_modified_q),
    .issued_q              (issued_q),
    .locked_q              (locked_q),
    .l2_done_q             (l2_done_q),
    .l1_done_q             (l1_done_q),
    .decided_q             (decided_q),
    .abort_wait_q          (abort_wait_q),
    .nack_q                (nack_q),
    .conflict_q            (conflict_q),
    .capacity_q            (capacity_q),
    .redo_q                (redo_q),
    .fill_wait_q           (fill_wait_q),
    .l1_way_q              (l1_way_q),
    .act_sent_q            (act_sent_q),
    .dirty_q               (dirty_q),
    .wb_dirty_q            (wb_dirty_q),
    .upgrade_q             (upgrade_q),
    .update_q              (update_q),
    .answer_q              (answer_q),
    .answer_data_q         (answer_data_q),
    .nack_level_q          (nack_level_q),
    .lock_q                (lock_q),
    .beat_next_q           (beat_next_q)
  );

  // ===========================================================================
  // S1: lookup pass into the L2 pipeline and L1 look
  // ===========================================================================

  bft_snoop_look u_look (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .tx_state_i           (tx_state_i),
    .new_entry            (new_entry),
    .valid_q              (valid_q),
    .req_q                (req_q),
    .after_q              (after_q),
    .issued_q             (issued_q),
    .locked_q             (locked_q),
    .update_q             (update_q),
    .dirty_q              (dirty_q),
    .l1_hit_q             (l1_hit_q),
    .upgrade_q            (upgrade_q),
    .fill_wait_q          (fill_wait_q),
    .late_q               (late_q),
    .due_q                (due_q),
    .l2_q                 (l2_q),
    .slot_data_q          (slot_data_q),
    .evict_data_q         (evict_data_q),
    .busy_line            (busy_line),
    .lookup_ready         (lookup_ready),
    .update_soon          (update_soon),
    .lookup_fire          (lookup_fire),
    .update_fire          (update_fire),
    .live_q               (live_q),
    .stay_passed_q        (stay_passed_q),
    .snp_l1_look_valid_o  (snp_l1_look_valid_o),
    .l1_snp_look_ready_i  (l1_snp_look_ready_i),
    .snp_l1_look_o        (snp_l1_look_o),
    .snp_l2p_pass_valid_o (snp_l2p_pass_valid_o),
    .l2p_snp_pass_ready_i (l2p_snp_pass_ready_i),
    .l2p_snp_hold_i       (l2p_snp_hold_i),
    .snp_l2p_pass_o       (snp_l2p_pass_o),
    .snp_l2p_lock_o       (snp_l2p_lock_o),
    .l2p_snp_busy_i       (l2p_snp_busy_i)
  );

  // ===========================================================================
  // S3 and S4: conflict decision and L1 act
  // ===========================================================================

  bft_snoop_decide u_decide (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .tx_state_i             (tx_state_i),
    .valid_q                (valid_q),
    .req_q                  (req_q),
    .l2_q                   (l2_q),
    .live_q                 (live_q),
    .l1_hit_q               (l1_hit_q),
    .l1_read_q              (l1_read_q),
    .l1_write_q             (l1_write_q),
    .l1_modified_q          (l1_modified_q),
    .l1_done_q              (l1_done_q),
    .l2_done_q              (l2_done_q),
    .decided_q              (decided_q),
    .abort_wait_q           (abort_wait_q),
    .act_sent_q             (act_sent_q),
    .conflict_q             (conflict_q),
    .nack_q                 (nack_q),
    .capacity_q             (capacity_q),
    .redo_q                 (redo_q),
    .lock_q                 (lock_q),
    .l1_way_q               (l1_way_q),
    .is_evict               (is_evict),
    .conflict               (conflict),
    .redo                   (redo),
    .cru_decide             (cru_decide),
    .plain_decide           (plain_decide),
    .cru_idx                (cru_idx),
    .proceed                (proceed),
    .act_fire               (act_fire),
    .act_q                  (act_q),
    .urgent_read_q          (urgent_read_q),
    .l2p_snp_look_valid_i   (l2p_snp_look_valid_i),
    .l2p_snp_look_i         (l2p_snp_look_i),
    .snp_cru_decide_valid_o (snp_cru_decide_valid_o),
    .cru_snp_decide_ready_i (cru_snp_decide_ready_i),
    .snp_cru_decide_o       (snp_cru_decide_o),
    .cru_snp_decide_i       (cru_snp_decide_i),
    .snp_l1_act_valid_o     (snp_l1_act_valid_o),
    .l1_snp_act_ready_i     (l1_snp_act_ready_i),
    .snp_l1_act_o           (snp_l1_act_o),
    .snp_l1_read_hold_o     (snp_l1_read_hold_o)
  );

  // ===========================================================================
  // Answer slots and writeback look-up
  // ===========================================================================

  bft_snoop_slot u_slot (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .snp_take             (snp_take),
    .new_req              (new_req),
    .finish               (finish),
    .req_q                (req_q),
    .dirty_q              (dirty_q),
    .beat_next_q          (beat_next_q),
    .new_slot_idx         (new_slot_idx),
    .slot_busy_q          (slot_busy_q),
    .slot_data_q          (slot_data_q),
    .slot_data_next       (slot_data_next),
    .evict_data_q         (evict_data_q),
    .beat_idx_q           (beat_idx_q),
    .l2p_snp_look_valid_i (l2p_snp_look_valid_i),
    .l2p_snp_look_i       (l2p_snp_look_i),
    .l2p_snp_beat_valid_i (l2p_snp_beat_valid_i),
    .l2p_snp_beat_i       (l2p_snp_beat_i),
    .snp_l2m_look_valid_o (snp_l2m_look_valid_o),
    .snp_l2m_look_line_o  (snp_l2m_look_line_o),
    .l2m_snp_look_i       (l2m_snp_look_i),
    .l1_snp_act_valid_i   (l1_snp_act_valid_i),
    .l1_snp_act_i         (l1_snp_act_i),
    .l1_snp_act_beat_i    (l1_snp_act_beat_i)
  );

  // ===========================================================================
  // RSP channel
  // ===========================================================================

  // RSP picks its next message a cycle ahead, so it sees the entry fields as
  // they will be in the next cycle
  line_addr_t [SnpEntries-1:0] entry_line;
  snp_slot_t [SnpEntries-1:0]  entry_slot;
  logic [SnpEntries-1:0]       nack_now;
  logic [SnpEntries-1:0]       entry_nack;
  level_t [SnpEntries-1:0]     entry_nack_level;
  logic [SnpEntries-1:0]       entry_dirty;
  logic [SnpEntries-1:0]       act_arrive;
  logic [SnpEntries-1:0]       l1_dirty_next;
  /* verilator lint_off UNUSEDSIGNAL */
  // The checker reads the message on offer
  snp_idx_t                    choice_idx;
  logic                        choice_compack;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      act_arrive[entry]       = l1_snp_act_valid_i && (l1_snp_act_i.tag == snp_idx_t'(entry));
      l1_dirty_next[entry]    = act_arrive[entry] ? l1_snp_act_i.dirty : dirty_q[entry];
      entry_line[entry]       = req_q[entry].line;
      entry_slot[entry]       = req_q[entry].slot;
      nack_now[entry]         = cru_decide[entry] && cru_snp_decide_i.nack;
      entry_nack[entry]       = nack_q[entry] || nack_now[entry];
      entry_nack_level[entry] = cru_decide[entry] ? cru_snp_decide_i.nack_level
                                                  : nack_level_q[entry];
      entry_dirty[entry]      = l1_dirty_next[entry] || wb_dirty_q[entry]
                             || (l2_q[entry].hit && (l2_q[entry].state == MesiM));
    end
  end

  // A CompAck waits while the L1 fill of its line is on its way. The home then
  // sends the next snoop of the line only after the install, which has written
  // the store of a missed drain, so readers cannot keep taking the line from it.
  // Only a new choice waits, because an offered message is held until taken.
  logic compack_hold;

  always_comb begin
    compack_hold = 1'b0;
    for (int mark = 0; mark < FillMarks; mark++) begin
      compack_hold |= l2p_snp_busy_i[mark].valid
                   && (l2p_snp_busy_i[mark].line == l2m_snp_compack_i);
    end
  end

  bft_snoop_rsp u_rsp (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .core_id_i               (core_id_i),
    .answer_i                (answer_q),
    .answer_data_i           (answer_data_q),
    .raise_i                 (answer_raise),
    .raise_data_i            (answer_raise_data),
    .urgent_i                (conflict_q),
    .urgent_soon_i           (urgent_read_q),
    .nack_now_i              (nack_now),
    .nack_i                  (entry_nack),
    .nack_level_i            (entry_nack_level),
    .dirty_i                 (entry_dirty),
    .line_i                  (entry_line),
    .slot_i                  (entry_slot),
    .slot_data_i             (slot_data_next),
    .send_o                  (send),
    .choice_idx_o            (choice_idx),
    .choice_compack_o        (choice_compack),
    .l2m_snp_compack_valid_i (l2m_snp_compack_valid_i && !compack_hold),
    .snp_l2m_compack_ready_o (snp_l2m_compack_ready_o),
    .l2m_snp_compack_i       (l2m_snp_compack_i),
    .snp_fab_rsp_valid_o     (snp_fab_rsp_valid_o),
    .fab_snp_rsp_ready_i     (fab_snp_rsp_ready_i),
    .snp_fab_rsp_o           (snp_fab_rsp_o)
  );

  // The arbiter keeps other operations off the sets these snoops look up next
  assign snp_l2p_arrive_valid_o = snp_take;
  assign snp_l2p_arrive_line_o  = fab_snp_i.hdr.addr;
  assign snp_l2p_lookup_wait_o  = lookup_ready;

  assign snp_l2p_evict_done_o = (finish & is_evict) != '0;
  assign snp_l2p_capacity_o   = (plain_decide & conflict & is_evict & ~redo) != '0;

  // Taking a held line cancels its granted fill in the fill queue too
  assign snp_l2p_cancel_valid_o = act_fire && act_q.cancel_fill;
  assign snp_l2p_cancel_line_o  = act_q.line;

endmodule
