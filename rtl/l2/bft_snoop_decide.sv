// =============================================================================
// bft_snoop_decide.sv : snoop conflict decision and L1 act
// =============================================================================

module bft_snoop_decide
  import bft_pkg::*;
  import bft_l2_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the active flag is needed here
  input  tx_state_t                       tx_state_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry state
  input  logic [SnpEntries-1:0]           valid_q,
  /* verilator lint_off UNUSEDSIGNAL */
  // The line and slot go to the passes and answers
  input  snp_req_t [SnpEntries-1:0]       req_q,
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // The conflict needs only the hit, tracked and fill flags
  input  snp_l2_result_t [SnpEntries-1:0] l2_q,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [SnpEntries-1:0]           live_q,
  input  logic [SnpEntries-1:0]           l1_hit_q,
  input  logic [SnpEntries-1:0]           l1_read_q,
  input  logic [SnpEntries-1:0]           l1_write_q,
  input  logic [SnpEntries-1:0]           l1_modified_q,
  input  logic [SnpEntries-1:0]           l1_done_q,
  input  logic [SnpEntries-1:0]           l2_done_q,
  input  logic [SnpEntries-1:0]           decided_q,
  input  logic [SnpEntries-1:0]           abort_wait_q,
  input  logic [SnpEntries-1:0]           act_sent_q,
  input  logic [SnpEntries-1:0]           conflict_q,
  input  logic [SnpEntries-1:0]           nack_q,
  input  logic [SnpEntries-1:0]           capacity_q,
  input  logic [SnpEntries-1:0]           redo_q,
  input  probe_lock_t [SnpEntries-1:0]    lock_q,
  input  l1_way_t [SnpEntries-1:0]        l1_way_q,
  output logic [SnpEntries-1:0]           is_evict,
  output logic [SnpEntries-1:0]           conflict,
  output logic [SnpEntries-1:0]           redo,
  output logic [SnpEntries-1:0]           cru_decide,
  output logic [SnpEntries-1:0]           plain_decide,
  output snp_idx_t                        cru_idx,
  output logic [SnpEntries-1:0]           proceed,
  output logic                            act_fire,
  output probe_act_t                      act_q,
  output logic                            urgent_read_q,

  // L2 result
  input  logic                            l2p_snp_look_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // The L2 state and hint are kept in the entry
  input  snp_look_t                       l2p_snp_look_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Conflict decision
  output logic                            snp_cru_decide_valid_o,
  input  logic                            cru_snp_decide_ready_i,
  output decide_req_t                     snp_cru_decide_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // The abort and Nack level are kept in the entry
  input  decide_rsp_t                     cru_snp_decide_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // L1 probe act
  output logic                            snp_l1_act_valid_o,
  input  logic                            l1_snp_act_ready_i,
  output probe_act_t                      snp_l1_act_o,
  output logic                            snp_l1_read_hold_o
);

  // ===========================================================================
  // S3: conflict check and decision
  // ===========================================================================

  logic [SnpEntries-1:0] bits_live;
  logic [SnpEntries-1:0] l2_arrive;
  logic [SnpEntries-1:0] tracked;
  logic [SnpEntries-1:0] fill_pending;
  logic [SnpEntries-1:0] fill_read;
  logic [SnpEntries-1:0] fill_write;
  logic [SnpEntries-1:0] read_set;
  logic [SnpEntries-1:0] write_set;
  logic [SnpEntries-1:0] decide_ready;
  logic [SnpEntries-1:0] cru_pick;

  // The L2 result is used in the cycle it arrives
  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      l2_arrive[entry]  = l2p_snp_look_valid_i && (l2p_snp_look_i.idx == snp_idx_t'(entry));
      tracked[entry]      = l2_arrive[entry] ? (l2p_snp_look_i.hit && l2p_snp_look_i.tracked)
                                             : (l2_q[entry].hit && l2_q[entry].tracked);
      fill_pending[entry] = l2_arrive[entry] ? l2p_snp_look_i.fill_pending
                                             : l2_q[entry].fill_pending;
      fill_read[entry]    = l2_arrive[entry] ? l2p_snp_look_i.fill_read : l2_q[entry].fill_read;
      fill_write[entry]   = l2_arrive[entry] ? l2p_snp_look_i.fill_write : l2_q[entry].fill_write;
      // A held line counts the set bits that its granted fill will install
      read_set[entry]     = l1_hit_q[entry]
                         && (l1_read_q[entry] || (fill_pending[entry] && fill_read[entry]));
      write_set[entry]    = l1_hit_q[entry]
                         && (l1_write_q[entry] || (fill_pending[entry] && fill_write[entry]));
      is_evict[entry]     = req_q[entry].kind == KindEvict;
      bits_live[entry]    = tx_state_i.active && live_q[entry];
      unique case (req_q[entry].kind)
        KindFwdGetS: conflict[entry] = write_set[entry];
        KindEvict:   conflict[entry] = read_set[entry] || write_set[entry];
        default:     conflict[entry] = read_set[entry] || write_set[entry] || tracked[entry];
      endcase
      conflict[entry]     &= bits_live[entry];
      // A line absent from the L1 with a fill on its way is looked up again
      // after the install
      redo[entry]          = fill_pending[entry] && !l1_hit_q[entry];
      decide_ready[entry]  = valid_q[entry] && l1_done_q[entry]
                          && (l2_done_q[entry] || l2_arrive[entry]) && !decided_q[entry];
    end
  end

  bft_fp_arb #(
    .Num (SnpEntries)
  ) u_cru_arb (
    .req_i (decide_ready & conflict & ~is_evict & ~redo),
    .gnt_o (cru_pick)
  );

  always_comb begin
    cru_idx = '0;
    for (int entry = SnpEntries - 1; entry >= 0; entry--) begin
      if (cru_pick[entry]) begin
        cru_idx = snp_idx_t'(entry);
      end
    end
  end

  assign snp_cru_decide_valid_o           = cru_pick != '0;
  assign snp_cru_decide_o.conflict        = 1'b1;
  assign snp_cru_decide_o.req_tx          = req_q[cru_idx].tx;
  assign snp_cru_decide_o.req_core_id     = req_q[cru_idx].core_id;
  assign snp_cru_decide_o.req_level       = req_q[cru_idx].level;
  assign cru_decide   = (snp_cru_decide_valid_o && cru_snp_decide_ready_i) ? cru_pick : '0;
  assign plain_decide = decide_ready & ~(conflict & ~is_evict & ~redo);

  // ===========================================================================
  // S4: act on the L1, conflicting forwards first, answer, update the L2
  // ===========================================================================

  logic [SnpEntries-1:0] decide_now;
  logic [SnpEntries-1:0] act_wanted;
  logic [SnpEntries-1:0] act_urgent;
  logic [SnpEntries-1:0] act_pick_urgent;
  logic [SnpEntries-1:0] act_pick_plain;
  logic [SnpEntries-1:0] act_pick;
  logic [SnpEntries-1:0] act_nack;
  logic [SnpEntries-1:0] act_capacity;
  logic [SnpEntries-1:0] act_redo;
  logic [SnpEntries-1:0] act_take;
  probe_act_t            act_next;
  logic                  act_next_modified;
  logic                  act_valid_q;
  logic                  act_urgent_q;
  logic                  act_modified_q;

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      proceed[entry] = decided_q[entry] && !(abort_wait_q[entry] && tx_state_i.active);
    end
  end

  // The act is picked a cycle ahead, so the L1 state is reached from flops.
  // An abort decided now has ended its transaction by the next cycle, so a
  // decision taken now counts.
  assign decide_now = cru_decide | plain_decide;

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      act_wanted[entry]   = valid_q[entry] && !act_sent_q[entry]
                         && (decided_q[entry] || decide_now[entry])
                         && !(act_fire && (act_q.tag == snp_idx_t'(entry)));
      act_urgent[entry]   = act_wanted[entry] && (conflict_q[entry] || cru_decide[entry]);
      act_nack[entry]     = cru_decide[entry] ? cru_snp_decide_i.nack : nack_q[entry];
      act_capacity[entry] = plain_decide[entry] ? (conflict[entry] && !redo[entry])
                                                : capacity_q[entry];
      act_redo[entry]     = plain_decide[entry] ? redo[entry] : redo_q[entry];
      act_take[entry]     = l1_hit_q[entry] && !act_nack[entry] && !act_capacity[entry]
                         && !act_redo[entry];
    end
  end

  bft_fp_arb #(
    .Num (SnpEntries)
  ) u_act_urgent_arb (
    .req_i (act_urgent),
    .gnt_o (act_pick_urgent)
  );

  bft_rr_arb #(
    .Num (SnpEntries)
  ) u_act_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (act_wanted),
    .advance_i (act_fire),
    .gnt_o     (act_pick_plain)
  );

  assign act_pick = (act_urgent != '0) ? act_pick_urgent : act_pick_plain;

  always_comb begin
    act_next          = '0;
    act_next_modified = 1'b0;
    for (int entry = 0; entry < SnpEntries; entry++) begin
      if (act_pick[entry]) begin
        act_next.tag       = snp_idx_t'(entry);
        act_next.lock      = lock_q[entry];
        act_next.line      = req_q[entry].line;
        act_next.way       = l1_way_q[entry];
        act_next.read_data = (req_q[entry].kind != KindInv) && !act_nack[entry]
                          && !act_capacity[entry] && !act_redo[entry];
        if (act_take[entry]) begin
          act_next.action = (req_q[entry].kind == KindFwdGetS) ? ProbeDowngrade : ProbeInv;
        end
        // Taking a held line drops its granted fill, whose store the answer from
        // the L2 copy does not carry
        act_next.cancel_fill = act_take[entry] && fill_pending[entry] && !is_evict[entry];
        act_next_modified    = l1_modified_q[entry];
      end
    end
  end

  // A forward of a modified L1 line whose L2 result arrives now may be decided
  // a conflict now, and its act then reads the line in the next cycle. No other
  // line read starts in this cycle, so that act does not wait out its second
  // cycle, and only a conflicting act is offered.
  logic read_hold;

  always_comb begin
    read_hold = 1'b0;
    for (int entry = 0; entry < SnpEntries; entry++) begin
      read_hold |= l2_arrive[entry] && live_q[entry] && l1_modified_q[entry]
                && (req_q[entry].kind inside {KindFwdGetS, KindFwdGetX});
    end
    read_hold &= tx_state_i.active;
  end

  assign snp_l1_read_hold_o = read_hold;
  assign snp_l1_act_valid_o = act_valid_q && !(read_hold && !act_urgent_q);
  assign snp_l1_act_o       = act_q;
  assign act_fire           = snp_l1_act_valid_o && l1_snp_act_ready_i;

  // The L1 data of a conflicting forward arrives two cycles after its act.
  // RSP loads no other data answer in the cycle between.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q   <= 1'b0;
      urgent_read_q <= 1'b0;
    end else begin
      act_valid_q   <= act_pick != '0;
      urgent_read_q <= act_fire && act_urgent_q && act_modified_q && act_q.read_data;
    end
  end

  // The act payload also loads in the cycle its valid falls, so it reads zero
  // while no act is offered
  logic act_load;

  assign act_load = (act_pick != '0) || act_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_q          <= '0;
      act_urgent_q   <= 1'b0;
      act_modified_q <= 1'b0;
    end else if (act_load) begin
      act_q          <= act_next;
      act_urgent_q   <= act_urgent != '0;
      act_modified_q <= act_next_modified;
    end
  end

endmodule
