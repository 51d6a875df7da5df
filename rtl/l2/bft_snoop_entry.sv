// =============================================================================
// bft_snoop_entry.sv : snoop entry table, allocation and updates
// =============================================================================

module bft_snoop_entry
  import bft_pkg::*;
  import bft_l2_pkg::*;
(
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic                                  init_done_i,

  // Fabric SNP and inclusion probes
  input  logic                                  fab_snp_valid_i,
  output logic                                  snp_fab_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // SNP flits carry no data
  input  fab_flit_t                             fab_snp_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                  l2p_snp_evict_valid_i,
  output logic                                  snp_l2p_evict_ready_o,
  input  line_addr_t                            l2p_snp_evict_i,
  input  logic                                  l2p_snp_hold_soon_i,
  input  logic                                  l2p_snp_arrive_late_i,
  input  logic                                  l1_snp_fill_wait_i,

  // Results of the L2, the L2 MSHRs, the L1 and the decision
  input  logic                                  l2p_snp_look_valid_i,
  input  snp_look_t                             l2p_snp_look_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // The writeback data goes to the answer slots
  input  l2m_look_rsp_t                         l2m_snp_look_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [1:0]                            l2p_snp_beat_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Beat data goes to the answer slots
  input  snp_beat_t [1:0]                       l2p_snp_beat_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                  l1_snp_look_valid_i,
  input  probe_look_rsp_t                       l1_snp_look_i,
  input  logic                                  l1_snp_act_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Act data goes to the answer slots
  input  probe_act_rsp_t                        l1_snp_act_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  decide_rsp_t                           cru_snp_decide_i,

  // Answer slots
  input  logic [SnpDataSlots-1:0]               slot_busy_q,
  input  snp_slot_t                             new_slot_idx,
  input  snp_idx_t                              beat_idx_q,

  // Progress of the other stages
  input  logic [SnpEntries-1:0]                 lookup_ready,
  input  logic                                  update_soon,
  input  logic                                  stay_passed_q,
  input  logic [SnpEntries-1:0]                 lookup_fire,
  input  logic [SnpEntries-1:0]                 update_fire,
  input  logic [SnpEntries-1:0]                 is_evict,
  input  logic [SnpEntries-1:0]                 conflict,
  input  logic [SnpEntries-1:0]                 redo,
  input  logic [SnpEntries-1:0]                 cru_decide,
  input  logic [SnpEntries-1:0]                 plain_decide,
  input  logic [SnpEntries-1:0]                 proceed,
  input  logic                                  act_fire,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the tag of the act on offer is needed here
  input  probe_act_t                            act_q,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [SnpEntries-1:0]                 send,

  // Allocation
  output logic                                  snp_take,
  output logic [SnpEntries-1:0]                 new_entry,
  output logic [SnpEntries-1:0]                 late_q,
  output logic [SnpEntries-1:0]                 due_q,
  output snp_req_t                              new_req,
  output logic [SnpEntries-1:0]                 finish,
  output logic [SnpEntries-1:0]                 answer_raise,
  output logic [SnpEntries-1:0]                 answer_raise_data,

  // Entry state
  output logic [SnpEntries-1:0]                 valid_q,
  output snp_req_t [SnpEntries-1:0]             req_q,
  output logic [SnpEntries-1:0][SnpEntries-1:0] after_q,
  output snp_l2_result_t [SnpEntries-1:0]       l2_q,
  output logic [SnpEntries-1:0]                 l1_hit_q,
  output logic [SnpEntries-1:0]                 l1_read_q,
  output logic [SnpEntries-1:0]                 l1_write_q,
  output logic [SnpEntries-1:0]                 l1_modified_q,
  output logic [SnpEntries-1:0]                 issued_q,
  output logic [SnpEntries-1:0]                 locked_q,
  output logic [SnpEntries-1:0]                 l2_done_q,
  output logic [SnpEntries-1:0]                 l1_done_q,
  output logic [SnpEntries-1:0]                 decided_q,
  output logic [SnpEntries-1:0]                 abort_wait_q,
  output logic [SnpEntries-1:0]                 nack_q,
  output logic [SnpEntries-1:0]                 conflict_q,
  output logic [SnpEntries-1:0]                 capacity_q,
  output logic [SnpEntries-1:0]                 redo_q,
  output logic [SnpEntries-1:0]                 fill_wait_q,
  output l1_way_t [SnpEntries-1:0]              l1_way_q,
  output logic [SnpEntries-1:0]                 act_sent_q,
  output logic [SnpEntries-1:0]                 dirty_q,
  output logic [SnpEntries-1:0]                 wb_dirty_q,
  output logic [SnpEntries-1:0]                 upgrade_q,
  output logic [SnpEntries-1:0]                 update_q,
  output logic [SnpEntries-1:0]                 answer_q,
  output logic [SnpEntries-1:0]                 answer_data_q,
  output level_t [SnpEntries-1:0]               nack_level_q,
  output probe_lock_t [SnpEntries-1:0]          lock_q,
  output logic                                  beat_next_q
);

  // ===========================================================================
  // S0: accept one SNP flit or one inclusion probe per cycle
  // ===========================================================================

  logic [SnpEntries-1:0] free_entry;
  logic                  room;
  logic                  accept;
  logic                  evict_held;
  logic                  evict_take;
  logic [SnpEntries-1:0] new_behind;
  logic [SnpEntries-1:0] lookup_left;
  logic                  lookup_seen;
  logic                  lookup_backlog;
  logic                  backlog_q;

  bft_fp_arb #(
    .Num (SnpEntries)
  ) u_entry_arb (
    .req_i (~valid_q),
    .gnt_o (free_entry)
  );

  // Inclusion probes go first. They take no answer slot and keep their L1 data
  // in the one eviction buffer, so a second probe waits for the first to end.
  assign room                  = init_done_i && (valid_q != '1);
  assign evict_held            = (valid_q & is_evict) != '0;
  assign snp_l2p_evict_ready_o = room && !evict_held;
  assign evict_take            = l2p_snp_evict_valid_i && snp_l2p_evict_ready_o;
  assign snp_fab_ready_o       = room && (slot_busy_q != '1) && !evict_take && !backlog_q
                              && !update_soon && !l2p_snp_hold_soon_i && !l1_snp_fill_wait_i
                              && !stay_passed_q;
  assign snp_take              = fab_snp_valid_i && snp_fab_ready_o;
  assign accept                = evict_take || snp_take;
  assign new_entry             = accept ? free_entry : '0;

  always_comb begin
    new_req         = '0;
    new_req.slot    = new_slot_idx;
    if (evict_take) begin
      new_req.kind = KindEvict;
      new_req.line = l2p_snp_evict_i;
    end else begin
      new_req.line    = fab_snp_i.hdr.addr;
      new_req.core_id = fab_snp_i.hdr.core_id;
      new_req.tx      = fab_snp_i.hdr.tx;
      new_req.level   = fab_snp_i.hdr.level;
      unique case (fab_snp_i.hdr.msg)
        MsgFwdGetS: new_req.kind = KindFwdGetS;
        MsgFwdGetX: new_req.kind = KindFwdGetX;
        default:    new_req.kind = KindInv;
      endcase
    end
  end

  // ===========================================================================
  // Lookup backlog
  // ===========================================================================

  // One lookup pass goes per cycle, so a snoop taken while another lookup
  // would still wait in the next cycle starts late. Count the lookups left
  // this cycle and the new entry, unless it is ordered behind an entry of its
  // line, and hold SNP in the next cycle when two or more would wait. A new
  // entry whose set the pipeline will hold in the next cycle already waits
  // there alone, so it holds SNP by itself.
  always_comb begin
    for (int other = 0; other < SnpEntries; other++) begin
      new_behind[other] = valid_q[other] && !finish[other] && (req_q[other].line == new_req.line);
    end
  end

  assign lookup_left = lookup_ready & ~lookup_fire;

  always_comb begin
    lookup_seen    = accept && (new_behind == '0);
    lookup_backlog = snp_take && (new_behind == '0) && l2p_snp_arrive_late_i;
    for (int entry = 0; entry < SnpEntries; entry++) begin
      lookup_backlog |= lookup_seen && lookup_left[entry];
      lookup_seen    |= lookup_left[entry];
    end
  end

  // Mark the entry whose lookup is due in the next cycle, so that no snoop
  // freed by the end of an earlier one takes its pass. A snoop that starts
  // late is due a cycle later and has no cycle to spare, so it is marked for
  // the cycle in between as well, in which the look stage keeps the lookup
  // pass free.
  logic starts_late;

  assign starts_late = snp_take && (new_behind == '0) && l2p_snp_arrive_late_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= 1'b0;
      late_q    <= '0;
      due_q     <= '0;
    end else begin
      backlog_q <= lookup_backlog;
      late_q    <= starts_late ? new_entry : '0;
      due_q     <= (late_q != '0) ? late_q
                 : (accept && (new_behind == '0) && !starts_late) ? new_entry : '0;
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  logic [SnpEntries-1:0] lost_q;
  logic [SnpEntries-1:0] act_done_q;
  logic [SnpEntries-1:0] wb_hit_q;
  logic [SnpEntries-1:0] answered_q;
  logic [1:0]            beats_q [SnpEntries];
  logic [SnpEntries-1:0] needs_update;
  logic [SnpEntries-1:0] expect_beats;
  logic [SnpEntries-1:0] holds_data;
  logic [SnpEntries-1:0] is_forward;
  logic [SnpEntries-1:0] raise_dataless;
  logic [SnpEntries-1:0] raise_data;
  logic [SnpEntries-1:0] act_arrive;
  logic [SnpEntries-1:0] act_end;
  logic [1:0]            beats_now [SnpEntries];

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      is_forward[entry]   = req_q[entry].kind inside {KindFwdGetS, KindFwdGetX};
      needs_update[entry] = l2_q[entry].hit && !nack_q[entry] && !capacity_q[entry]
                         && !redo_q[entry];
      holds_data[entry]   = (l2_q[entry].hit && (l2_q[entry].state != MesiI)) || wb_hit_q[entry];
      expect_beats[entry] = is_forward[entry] && l2_q[entry].hit && (l2_q[entry].state != MesiI);
      raise_dataless[entry] = proceed[entry] && !answered_q[entry] && !nack_q[entry]
                           && !redo_q[entry] && !is_evict[entry]
                           && !(is_forward[entry] && holds_data[entry]);
      beats_now[entry]    = beats_q[entry]
                         | {l2p_snp_beat_valid_i[1] && (l2p_snp_beat_i[1].idx == snp_idx_t'(entry)),
                            l2p_snp_beat_valid_i[0] && (l2p_snp_beat_i[0].idx == snp_idx_t'(entry))};
      act_arrive[entry]   = l1_snp_act_valid_i && (l1_snp_act_i.tag == snp_idx_t'(entry));
      act_end[entry]      = (act_arrive[entry] && !l1_snp_act_i.dirty)
                         || (beat_next_q && (beat_idx_q == snp_idx_t'(entry)));
      // The answer may leave with beat 0 of the L1 data, because beat 1 is in
      // its slot a cycle later. An L1 copy that is not modified adds no data,
      // so the answer may leave before the act. Neither does a copy with W set
      // once the decision has aborted its transaction, because the abort
      // discards it and the L2 copy is answered. The line stays locked against
      // loads and drains until the act.
      raise_data[entry]   = proceed[entry] && !answered_q[entry] && is_forward[entry]
                         && holds_data[entry] && !redo_q[entry]
                         && (act_done_q[entry] || act_arrive[entry] || !l1_modified_q[entry]
                             || (lost_q[entry] && l1_write_q[entry]))
                         && (!expect_beats[entry] || (beats_now[entry] == 2'b11));
      answer_raise[entry]      = raise_dataless[entry] || raise_data[entry];
      answer_raise_data[entry] = raise_data[entry];
      finish[entry]       = valid_q[entry] && decided_q[entry] && act_done_q[entry]
                         && !redo_q[entry] && !locked_q[entry] && !update_q[entry]
                         && !answer_q[entry] && (answered_q[entry] || is_evict[entry]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      issued_q      <= '0;
      locked_q      <= '0;
      l2_done_q     <= '0;
      l1_done_q     <= '0;
      decided_q     <= '0;
      abort_wait_q  <= '0;
      lost_q        <= '0;
      nack_q        <= '0;
      conflict_q    <= '0;
      capacity_q    <= '0;
      redo_q        <= '0;
      fill_wait_q   <= '0;
      act_sent_q    <= '0;
      act_done_q    <= '0;
      dirty_q       <= '0;
      wb_hit_q      <= '0;
      wb_dirty_q    <= '0;
      upgrade_q     <= '0;
      update_q      <= '0;
      answer_q      <= '0;
      answer_data_q <= '0;
      answered_q    <= '0;
      beat_next_q   <= 1'b0;
      for (int entry = 0; entry < SnpEntries; entry++) begin
        after_q[entry] <= '0;
        beats_q[entry] <= '0;
      end
    end else begin
      beat_next_q <= l1_snp_act_valid_i && l1_snp_act_i.dirty;
      for (int entry = 0; entry < SnpEntries; entry++) begin
        // Allocation, ordered behind every live entry of the same line
        if (new_entry[entry]) begin
          valid_q[entry]       <= 1'b1;
          issued_q[entry]      <= 1'b0;
          locked_q[entry]      <= 1'b0;
          l2_done_q[entry]     <= 1'b0;
          l1_done_q[entry]     <= 1'b0;
          decided_q[entry]     <= 1'b0;
          abort_wait_q[entry]  <= 1'b0;
          lost_q[entry]        <= 1'b0;
          nack_q[entry]        <= 1'b0;
          conflict_q[entry]    <= 1'b0;
          capacity_q[entry]    <= 1'b0;
          redo_q[entry]        <= 1'b0;
          fill_wait_q[entry]   <= 1'b0;
          act_sent_q[entry]    <= 1'b0;
          act_done_q[entry]    <= 1'b0;
          dirty_q[entry]       <= 1'b0;
          wb_hit_q[entry]      <= 1'b0;
          wb_dirty_q[entry]    <= 1'b0;
          upgrade_q[entry]     <= 1'b0;
          update_q[entry]      <= 1'b0;
          answer_q[entry]      <= 1'b0;
          answer_data_q[entry] <= 1'b0;
          answered_q[entry]    <= 1'b0;
          beats_q[entry]       <= '0;
          for (int other = 0; other < SnpEntries; other++) begin
            after_q[entry][other] <= new_behind[other];
          end
        end else begin
          for (int other = 0; other < SnpEntries; other++) begin
            if (finish[other]) begin
              after_q[entry][other] <= 1'b0;
            end
          end
        end

        // Lookup pass
        if (lookup_fire[entry]) begin
          issued_q[entry] <= 1'b1;
          locked_q[entry] <= 1'b1;
        end

        // L2 result with the writeback and MSHR look-up
        if (l2p_snp_look_valid_i && (l2p_snp_look_i.idx == snp_idx_t'(entry))) begin
          l2_done_q[entry]  <= 1'b1;
          wb_hit_q[entry]   <= l2m_snp_look_i.wb_hit && !l2p_snp_look_i.hit;
          wb_dirty_q[entry] <= l2m_snp_look_i.wb_dirty && !l2p_snp_look_i.hit;
          upgrade_q[entry]  <= l2m_snp_look_i.mshr_hit && (l2m_snp_look_i.mshr_req == ReqUpgrade);
        end
        if (l2p_snp_beat_valid_i[0] && (l2p_snp_beat_i[0].idx == snp_idx_t'(entry))) begin
          beats_q[entry][0] <= 1'b1;
        end
        if (l2p_snp_beat_valid_i[1] && (l2p_snp_beat_i[1].idx == snp_idx_t'(entry))) begin
          beats_q[entry][1] <= 1'b1;
        end

        // L1 result
        if (l1_snp_look_valid_i && (l1_snp_look_i.tag == snp_idx_t'(entry))) begin
          l1_done_q[entry] <= 1'b1;
        end

        // Decision: Nack, abort first, or go ahead
        if (cru_decide[entry]) begin
          decided_q[entry]    <= 1'b1;
          conflict_q[entry]   <= 1'b1;
          nack_q[entry]       <= cru_snp_decide_i.nack;
          abort_wait_q[entry] <= cru_snp_decide_i.abort_self;
          lost_q[entry]       <= cru_snp_decide_i.abort_self;
          if (cru_snp_decide_i.nack) begin
            answer_q[entry]   <= 1'b1;
            answered_q[entry] <= 1'b1;
          end
        end else if (plain_decide[entry]) begin
          decided_q[entry]  <= 1'b1;
          capacity_q[entry] <= conflict[entry] && !redo[entry];
          redo_q[entry]     <= redo[entry];
        end

        if (raise_dataless[entry] || raise_data[entry]) begin
          answered_q[entry]    <= 1'b1;
          answer_q[entry]      <= 1'b1;
          answer_data_q[entry] <= raise_data[entry];
        end
        if (abort_wait_q[entry] && proceed[entry]) begin
          abort_wait_q[entry] <= 1'b0;
        end

        // L1 act answered: the data answer can go, and the L2 update once
        // the last beat of dirty data is in
        if (act_fire && (act_q.tag == snp_idx_t'(entry))) begin
          act_sent_q[entry] <= 1'b1;
        end
        if (act_arrive[entry]) begin
          act_done_q[entry] <= 1'b1;
          dirty_q[entry]    <= l1_snp_act_i.dirty;
        end
        if (act_end[entry]) begin
          if (needs_update[entry] || (dirty_q[entry] && (req_q[entry].kind == KindFwdGetS))) begin
            update_q[entry] <= 1'b1;
          end else begin
            locked_q[entry] <= 1'b0;
          end
        end
        if (update_fire[entry]) begin
          update_q[entry] <= 1'b0;
          locked_q[entry] <= 1'b0;
        end
        if (send[entry]) begin
          answer_q[entry] <= 1'b0;
        end
        if (finish[entry]) begin
          valid_q[entry] <= 1'b0;
        end

        // Both locks are free again, and the lookup waits for every fill of the line
        if (act_end[entry] && redo_q[entry]) begin
          redo_q[entry]      <= 1'b0;
          fill_wait_q[entry] <= 1'b1;
          issued_q[entry]    <= 1'b0;
          l2_done_q[entry]   <= 1'b0;
          l1_done_q[entry]   <= 1'b0;
          decided_q[entry]   <= 1'b0;
          act_sent_q[entry]  <= 1'b0;
          act_done_q[entry]  <= 1'b0;
          beats_q[entry]     <= '0;
        end
      end
    end
  end

  // Request and lookup results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q         <= '0;
      l2_q          <= '0;
      lock_q        <= '0;
      l1_hit_q      <= '0;
      l1_way_q      <= '0;
      l1_read_q     <= '0;
      l1_write_q    <= '0;
      l1_modified_q <= '0;
    end else begin
      for (int entry = 0; entry < SnpEntries; entry++) begin
        if (new_entry[entry]) begin
          req_q[entry] <= new_req;
        end
        if (l2p_snp_look_valid_i && (l2p_snp_look_i.idx == snp_idx_t'(entry))) begin
          l2_q[entry] <= '{
            hit:          l2p_snp_look_i.hit,
            state:        l2p_snp_look_i.state,
            hint:         l2p_snp_look_i.hint,
            tracked:      l2p_snp_look_i.tracked,
            fill_pending: l2p_snp_look_i.fill_pending,
            fill_read:    l2p_snp_look_i.fill_read,
            fill_write:   l2p_snp_look_i.fill_write
          };
        end
        if (l1_snp_look_valid_i && (l1_snp_look_i.tag == snp_idx_t'(entry))) begin
          lock_q[entry]        <= l1_snp_look_i.lock;
          l1_hit_q[entry]      <= l1_snp_look_i.hit;
          l1_way_q[entry]      <= l1_snp_look_i.way;
          l1_read_q[entry]     <= l1_snp_look_i.read_set;
          l1_write_q[entry]    <= l1_snp_look_i.write_set;
          l1_modified_q[entry] <= l1_snp_look_i.hit && (l1_snp_look_i.state == MesiM);
        end
      end
    end
  end

  // Nack level
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      if (cru_decide[entry]) begin
        nack_level_q[entry] <= cru_snp_decide_i.nack_level;
      end
    end
  end

endmodule
