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
  /* verilator lint_off UNUSEDSIGNAL */
  // The way of the L1 copy is the L1's own business
  input  probe_look_rsp_t             l1_snp_look_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                        snp_l1_act_valid_o,
  input  logic                        l1_snp_act_ready_i,
  output probe_act_t                  snp_l1_act_o,
  input  logic                        l1_snp_act_valid_i,
  input  probe_act_rsp_t              l1_snp_act_i,
  input  beat_t                       l1_snp_act_beat_i,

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
  output line_mark_t [SnpEntries-1:0] snp_l2p_lock_o,
  input  logic                        l2p_snp_look_valid_i,
  input  snp_look_t                   l2p_snp_look_i,
  input  logic [1:0]                  l2p_snp_beat_valid_i,
  input  snp_beat_t [1:0]             l2p_snp_beat_i,
  input  line_mark_t [BusyLines-1:0]  l2p_snp_busy_i,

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

  typedef enum logic [1:0] {
    KindFwdGetS = 2'd0,
    KindFwdGetX = 2'd1,
    KindInv     = 2'd2,
    KindEvict   = 2'd3
  } kind_e;

  typedef struct packed {
    kind_e      kind;
    line_addr_t line;
    core_id_t   core_id;
    logic       tx;
    level_t     level;
    snp_slot_t  slot;
  } request_t;

  typedef struct packed {
    logic  hit;
    mesi_e state;
    logic  hint;
    logic  tracked;
  } l2_result_t;

  logic [SnpEntries-1:0]  valid_q;
  request_t               req_q [SnpEntries];
  logic [SnpEntries-1:0]  after_q [SnpEntries];
  logic [SnpEntries-1:0]  live_q;
  l2_result_t             l2_q [SnpEntries];
  logic [SnpEntries-1:0]  l1_hit_q;
  logic [SnpEntries-1:0]  l1_read_q;
  logic [SnpEntries-1:0]  l1_write_q;
  logic [SnpEntries-1:0]  l1_modified_q;
  logic [SnpEntries-1:0]  issued_q;
  logic [SnpEntries-1:0]  locked_q;
  logic [SnpEntries-1:0]  l2_done_q;
  logic [SnpEntries-1:0]  l1_done_q;
  logic [SnpEntries-1:0]  decided_q;
  logic [SnpEntries-1:0]  abort_wait_q;
  logic [SnpEntries-1:0]  lost_q;
  logic [SnpEntries-1:0]  nack_q;
  logic [SnpEntries-1:0]  conflict_q;
  logic [SnpEntries-1:0]  capacity_q;
  logic [SnpEntries-1:0]  act_sent_q;
  logic [SnpEntries-1:0]  act_done_q;
  logic [SnpEntries-1:0]  dirty_q;
  logic [SnpEntries-1:0]  wb_hit_q;
  logic [SnpEntries-1:0]  wb_dirty_q;
  logic [SnpEntries-1:0]  upgrade_q;
  logic [SnpEntries-1:0]  update_q;
  logic [SnpEntries-1:0]  answer_q;
  logic [SnpEntries-1:0]  answer_data_q;
  logic [SnpEntries-1:0]  answered_q;
  logic [1:0]             beats_q [SnpEntries];
  level_t                 nack_level_q [SnpEntries];
  probe_lock_t            lock_q [SnpEntries];
  logic [SnpDataSlots-1:0] slot_busy_q;
  beat_t                  slot_data_q [SnpDataSlots][BeatsPerLine];

  // ===========================================================================
  // S0: accept one SNP flit or one inclusion probe per cycle
  // ===========================================================================

  logic [SnpEntries-1:0]   free_entry;
  logic [SnpEntries-1:0]   new_entry;
  logic [SnpDataSlots-1:0] new_slot;
  snp_slot_t               new_slot_idx;
  logic                    room;
  logic                    snp_take;
  logic                    evict_take;
  logic                    accept;
  request_t                new_req;
  logic [SnpEntries-1:0]   finish;

  bft_fp_arb #(
    .Num (SnpEntries)
  ) u_entry_arb (
    .req_i (~valid_q),
    .gnt_o (free_entry)
  );

  bft_fp_arb #(
    .Num (SnpDataSlots)
  ) u_slot_arb (
    .req_i (~slot_busy_q),
    .gnt_o (new_slot)
  );

  always_comb begin
    new_slot_idx = '0;
    for (int slot = SnpDataSlots - 1; slot >= 0; slot--) begin
      if (new_slot[slot]) begin
        new_slot_idx = snp_slot_t'(slot);
      end
    end
  end

  // Inclusion probes go first; SNP is held only while no answer slot is free
  assign room                  = init_done_i && (valid_q != '1) && (slot_busy_q != '1);
  assign snp_l2p_evict_ready_o = room;
  assign snp_fab_ready_o       = room && !l2p_snp_evict_valid_i;
  assign evict_take            = l2p_snp_evict_valid_i && room;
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
  // S1: lookup pass into the L2 pipeline, lookups first
  // ===========================================================================

  logic [SnpEntries-1:0] busy_line;
  logic [SnpEntries-1:0] lookup_ready;
  logic [SnpEntries-1:0] lookup_pick;
  logic [SnpEntries-1:0] update_ready;
  logic [SnpEntries-1:0] update_pick;
  logic [SnpEntries-1:0] lookup_fire;
  logic [SnpEntries-1:0] update_fire;
  logic                  pass_fire;
  logic                  lookup_go;
  snp_idx_t              lookup_idx;
  snp_idx_t              update_idx;

  // A line with an L1 fill on its way waits here, with no claim on the pipeline
  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      busy_line[entry] = 1'b0;
      for (int mark = 0; mark < BusyLines; mark++) begin
        busy_line[entry] |= l2p_snp_busy_i[mark].valid
                         && (l2p_snp_busy_i[mark].line == req_q[entry].line);
      end
      lookup_ready[entry] = valid_q[entry] && !issued_q[entry] && (after_q[entry] == '0)
                         && !busy_line[entry];
      update_ready[entry] = update_q[entry];
    end
  end

  // The pick moves on in every cycle, also when its look or pass is refused.
  // The L1 and the L2 pipeline hold lookups of single lines (a missed drain, a
  // fill, a same-set pass), and such a line must not hold back the others.
  bft_rr_arb #(
    .Num (SnpEntries)
  ) u_lookup_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (lookup_ready),
    .advance_i (lookup_ready != '0),
    .gnt_o     (lookup_pick)
  );

  bft_fp_arb #(
    .Num (SnpEntries)
  ) u_update_arb (
    .req_i (update_ready),
    .gnt_o (update_pick)
  );

  always_comb begin
    lookup_idx = '0;
    update_idx = '0;
    for (int entry = SnpEntries - 1; entry >= 0; entry--) begin
      if (lookup_pick[entry]) begin
        lookup_idx = snp_idx_t'(entry);
      end
      if (update_pick[entry]) begin
        update_idx = snp_idx_t'(entry);
      end
    end
  end

  // A lookup goes ahead of queued updates because its answer may be a
  // conflicting forward with a latency limit. Updates cannot starve, since
  // every entry passes its lookup once.
  assign lookup_go = (lookup_ready != '0) && l1_snp_look_ready_i;

  always_comb begin
    snp_l2p_pass_o = '0;
    if (!lookup_go && (update_ready != '0)) begin
      snp_l2p_pass_o.op         = SnpPassUpdate;
      snp_l2p_pass_o.idx        = update_idx;
      snp_l2p_pass_o.line       = req_q[update_idx].line;
      snp_l2p_pass_o.write_data = dirty_q[update_idx]
                               && (req_q[update_idx].kind inside {KindFwdGetS, KindEvict});
      snp_l2p_pass_o.data       = {slot_data_q[req_q[update_idx].slot][1],
                                   slot_data_q[req_q[update_idx].slot][0]};
      snp_l2p_pass_o.clear_hint = !l1_hit_q[update_idx];
      unique case (req_q[update_idx].kind)
        KindFwdGetS: begin
          snp_l2p_pass_o.state = MesiS;
        end
        KindEvict: begin
          snp_l2p_pass_o.state      = dirty_q[update_idx] ? MesiM : l2_q[update_idx].state;
          snp_l2p_pass_o.clear_hint = 1'b1;
        end
        KindInv: begin
          snp_l2p_pass_o.state = MesiI;
          // A hit in state I is a line kept by an earlier Inv round, and it
          // stays kept while the Upgrade waits
          snp_l2p_pass_o.kept  = upgrade_q[update_idx]
                              && (l2_q[update_idx].state inside {MesiS, MesiI});
        end
        default: begin
          snp_l2p_pass_o.state = MesiI;
        end
      endcase
    end else begin
      snp_l2p_pass_o.op        = SnpPassLookup;
      snp_l2p_pass_o.idx       = lookup_idx;
      snp_l2p_pass_o.line      = req_q[lookup_idx].line;
      snp_l2p_pass_o.read_data = req_q[lookup_idx].kind inside {KindFwdGetS, KindFwdGetX};
    end
  end

  // The lookup pass and the L1 look go together, so both are offered only in a
  // cycle in which both sides are ready; neither ready depends on these valids
  assign snp_l2p_pass_valid_o = lookup_go || (update_ready != '0);
  assign snp_l1_look_valid_o  = lookup_go && l2p_snp_pass_ready_i;
  assign snp_l1_look_o        = '{tag: lookup_idx, line: req_q[lookup_idx].line};
  assign pass_fire            = snp_l2p_pass_valid_o && l2p_snp_pass_ready_i;
  assign update_fire          = (pass_fire && !lookup_go) ? update_pick : '0;
  assign lookup_fire          = snp_l1_look_valid_o ? lookup_pick : '0;

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      snp_l2p_lock_o[entry] = '{valid: locked_q[entry], line: req_q[entry].line};
    end
  end

  // ===========================================================================
  // Transaction of each lookup
  // ===========================================================================

  logic active_last_q;
  logic tx_end;

  // The L1 and L2 results of an entry count only for the transaction running
  // at its lookup. The flag falls at the next commit or abort point and is not
  // raised again, so results held across any number of epochs never match.
  assign tx_end = active_last_q && !tx_state_i.active;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_last_q <= 1'b0;
      live_q        <= '0;
    end else begin
      active_last_q <= tx_state_i.active;
      live_q        <= ((tx_end ? '0 : live_q) & ~new_entry) | lookup_fire;
    end
  end

  // ===========================================================================
  // S3: conflict check and decision
  // ===========================================================================

  logic [SnpEntries-1:0] bits_live;
  logic [SnpEntries-1:0] l2_arrive;
  logic [SnpEntries-1:0] tracked;
  logic [SnpEntries-1:0] is_evict;
  logic [SnpEntries-1:0] conflict;
  logic [SnpEntries-1:0] decide_ready;
  logic [SnpEntries-1:0] cru_pick;
  logic [SnpEntries-1:0] plain_decide;
  logic [SnpEntries-1:0] cru_decide;
  snp_idx_t              cru_idx;

  // The L2 result is used in the cycle it arrives
  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      l2_arrive[entry]  = l2p_snp_look_valid_i && (l2p_snp_look_i.idx == snp_idx_t'(entry));
      tracked[entry]    = l2_arrive[entry] ? (l2p_snp_look_i.hit && l2p_snp_look_i.tracked)
                                           : (l2_q[entry].hit && l2_q[entry].tracked);
      is_evict[entry]   = req_q[entry].kind == KindEvict;
      bits_live[entry]  = tx_state_i.active && live_q[entry];
      unique case (req_q[entry].kind)
        KindFwdGetS: conflict[entry] = l1_hit_q[entry] && l1_write_q[entry];
        KindEvict:   conflict[entry] = l1_hit_q[entry]
                                    && (l1_read_q[entry] || l1_write_q[entry]);
        default:     conflict[entry] = (l1_hit_q[entry]
                                        && (l1_read_q[entry] || l1_write_q[entry]))
                                    || tracked[entry];
      endcase
      conflict[entry]     &= bits_live[entry];
      decide_ready[entry]  = valid_q[entry] && l1_done_q[entry]
                          && (l2_done_q[entry] || l2_arrive[entry]) && !decided_q[entry];
    end
  end

  bft_fp_arb #(
    .Num (SnpEntries)
  ) u_cru_arb (
    .req_i (decide_ready & conflict & ~is_evict),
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
  assign plain_decide = decide_ready & ~(conflict & ~is_evict);

  // ===========================================================================
  // S4: act on the L1, conflicting forwards first, answer, update the L2
  // ===========================================================================

  logic [SnpEntries-1:0] proceed;
  logic [SnpEntries-1:0] decide_now;
  logic [SnpEntries-1:0] act_wanted;
  logic [SnpEntries-1:0] act_urgent;
  logic [SnpEntries-1:0] act_pick_urgent;
  logic [SnpEntries-1:0] act_pick_plain;
  logic [SnpEntries-1:0] act_pick;
  logic [SnpEntries-1:0] act_nack;
  logic [SnpEntries-1:0] act_capacity;
  probe_act_t            act_next;
  logic                  act_next_modified;
  logic                  act_fire;
  logic                  act_valid_q;
  probe_act_t            act_q;
  logic                  act_urgent_q;
  logic                  act_modified_q;
  logic [1:0]            urgent_read_q;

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
      act_capacity[entry] = plain_decide[entry] ? conflict[entry] : capacity_q[entry];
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
        act_next.read_data = (req_q[entry].kind != KindInv) && !act_nack[entry]
                          && !act_capacity[entry];
        if (l1_hit_q[entry] && !act_nack[entry] && !act_capacity[entry]) begin
          act_next.action = (req_q[entry].kind == KindFwdGetS) ? ProbeDowngrade : ProbeInv;
        end
        act_next_modified = l1_modified_q[entry];
      end
    end
  end

  assign snp_l1_act_valid_o = act_valid_q;
  assign snp_l1_act_o       = act_q;
  assign act_fire           = act_valid_q && l1_snp_act_ready_i;

  // The L1 data of a conflicting forward arrives two cycles after its act,
  // and RSP starts no other data answer in that cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_valid_q   <= 1'b0;
      urgent_read_q <= '0;
    end else begin
      act_valid_q   <= act_pick != '0;
      urgent_read_q <= {urgent_read_q[0],
                        act_fire && act_urgent_q && act_modified_q && act_q.read_data};
    end
  end

  always_ff @(posedge clk_i) begin
    act_q          <= act_next;
    act_urgent_q   <= act_urgent != '0;
    act_modified_q <= act_next_modified;
  end

  // ===========================================================================
  // L2 MSHR and writeback look-up, in the cycle the L2 result arrives
  // ===========================================================================

  // The writeback line data comes back one cycle later and only for forwards
  assign snp_l2m_look_line_o  = req_q[l2p_snp_look_i.idx].line;
  assign snp_l2m_look_valid_o = l2p_snp_look_valid_i
                             && (req_q[l2p_snp_look_i.idx].kind inside {KindFwdGetS, KindFwdGetX});

  // ===========================================================================
  // RSP channel
  // ===========================================================================

  line_addr_t [SnpEntries-1:0]          entry_line;
  snp_slot_t [SnpEntries-1:0]           entry_slot;
  level_t [SnpEntries-1:0]              entry_nack_level;
  logic [SnpEntries-1:0]                entry_dirty;
  beat_t [SnpDataSlots-1:0][BeatsPerLine-1:0] slot_data;
  logic [SnpEntries-1:0]                send;
  /* verilator lint_off UNUSEDSIGNAL */
  // The checker reads the message on offer
  snp_idx_t                             choice_idx;
  logic                                 choice_compack;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      entry_line[entry]       = req_q[entry].line;
      entry_slot[entry]       = req_q[entry].slot;
      entry_nack_level[entry] = nack_level_q[entry];
      entry_dirty[entry]      = dirty_q[entry] || wb_dirty_q[entry]
                             || (l2_q[entry].hit && (l2_q[entry].state == MesiM));
    end
    for (int slot = 0; slot < SnpDataSlots; slot++) begin
      slot_data[slot][0] = slot_data_q[slot][0];
      slot_data[slot][1] = slot_data_q[slot][1];
    end
  end

  bft_snoop_rsp u_rsp (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .core_id_i               (core_id_i),
    .answer_i                (answer_q),
    .answer_data_i           (answer_data_q),
    .urgent_i                (conflict_q),
    .urgent_soon_i           (urgent_read_q[1]),
    .nack_i                  (nack_q),
    .nack_level_i            (entry_nack_level),
    .dirty_i                 (entry_dirty),
    .line_i                  (entry_line),
    .slot_i                  (entry_slot),
    .slot_data_i             (slot_data),
    .send_o                  (send),
    .choice_idx_o            (choice_idx),
    .choice_compack_o        (choice_compack),
    .l2m_snp_compack_valid_i (l2m_snp_compack_valid_i),
    .snp_l2m_compack_ready_o (snp_l2m_compack_ready_o),
    .l2m_snp_compack_i       (l2m_snp_compack_i),
    .snp_fab_rsp_valid_o     (snp_fab_rsp_valid_o),
    .fab_snp_rsp_ready_i     (fab_snp_rsp_ready_i),
    .snp_fab_rsp_o           (snp_fab_rsp_o)
  );

  assign snp_l2p_evict_done_o = (finish & is_evict) != '0;
  assign snp_l2p_capacity_o   = (plain_decide & conflict & is_evict) != '0;

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  logic [SnpEntries-1:0] needs_update;
  logic [SnpEntries-1:0] expect_beats;
  logic [SnpEntries-1:0] holds_data;
  logic [SnpEntries-1:0] is_forward;
  logic [SnpEntries-1:0] raise_dataless;
  logic [SnpEntries-1:0] raise_data;
  logic [SnpEntries-1:0] act_arrive;
  logic [SnpEntries-1:0] act_end;
  logic [1:0]            beats_now [SnpEntries];
  logic                  beat_next_q;
  snp_idx_t              beat_idx_q;

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      is_forward[entry]   = req_q[entry].kind inside {KindFwdGetS, KindFwdGetX};
      needs_update[entry] = l2_q[entry].hit && !nack_q[entry] && !capacity_q[entry];
      holds_data[entry]   = (l2_q[entry].hit && (l2_q[entry].state != MesiI)) || wb_hit_q[entry];
      expect_beats[entry] = is_forward[entry] && l2_q[entry].hit && (l2_q[entry].state != MesiI);
      raise_dataless[entry] = proceed[entry] && !answered_q[entry] && !nack_q[entry]
                           && !is_evict[entry] && !(is_forward[entry] && holds_data[entry]);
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
                         && holds_data[entry]
                         && (act_done_q[entry] || act_arrive[entry] || !l1_modified_q[entry]
                             || (lost_q[entry] && l1_write_q[entry]))
                         && (!expect_beats[entry] || (beats_now[entry] == 2'b11));
      finish[entry]       = valid_q[entry] && decided_q[entry] && act_done_q[entry]
                         && !locked_q[entry] && !update_q[entry] && !answer_q[entry]
                         && (answered_q[entry] || is_evict[entry]);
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
            after_q[entry][other] <= valid_q[other] && !finish[other]
                                  && (req_q[other].line == new_req.line);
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
          capacity_q[entry] <= conflict[entry];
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
      end
    end
  end

  // Payload
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      if (new_entry[entry]) begin
        req_q[entry] <= new_req;
      end
      if (l2p_snp_look_valid_i && (l2p_snp_look_i.idx == snp_idx_t'(entry))) begin
        l2_q[entry] <= '{
          hit:     l2p_snp_look_i.hit,
          state:   l2p_snp_look_i.state,
          hint:    l2p_snp_look_i.hint,
          tracked: l2p_snp_look_i.tracked
        };
      end
      if (l1_snp_look_valid_i && (l1_snp_look_i.tag == snp_idx_t'(entry))) begin
        lock_q[entry]        <= l1_snp_look_i.lock;
        l1_hit_q[entry]      <= l1_snp_look_i.hit;
        l1_read_q[entry]     <= l1_snp_look_i.read_set;
        l1_write_q[entry]    <= l1_snp_look_i.write_set;
        l1_modified_q[entry] <= l1_snp_look_i.hit && (l1_snp_look_i.state == MesiM);
      end
      if (cru_decide[entry]) begin
        nack_level_q[entry] <= cru_snp_decide_i.nack_level;
      end
    end
  end

  // ===========================================================================
  // Answer slots
  // ===========================================================================

  logic [SnpDataSlots-1:0] slot_take;
  logic [SnpDataSlots-1:0] slot_free;
  snp_slot_t               look_slot;
  snp_slot_t               act_slot;
  snp_slot_t               beat_slot;
  logic                    look_wb_q;
  snp_slot_t               look_wb_slot_q;

  assign look_slot = req_q[l2p_snp_look_i.idx].slot;
  assign act_slot  = req_q[l1_snp_act_i.tag].slot;
  assign beat_slot = req_q[beat_idx_q].slot;

  always_comb begin
    slot_take = '0;
    if (accept && !(snp_take && (new_req.kind == KindInv))) begin
      slot_take = new_slot;
    end
    slot_free = '0;
    for (int entry = 0; entry < SnpEntries; entry++) begin
      if (finish[entry] && (req_q[entry].kind != KindInv)) begin
        slot_free[req_q[entry].slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      look_wb_q   <= 1'b0;
    end else begin
      slot_busy_q <= (slot_busy_q & ~slot_free) | slot_take;
      look_wb_q   <= snp_l2m_look_valid_o && l2m_snp_look_i.wb_hit && !l2p_snp_look_i.hit;
    end
  end

  // An answer raised from a writeback hit leaves no earlier than the cycle
  // after this write
  always_ff @(posedge clk_i) begin
    if (snp_l2m_look_valid_o) begin
      look_wb_slot_q <= look_slot;
    end
    beat_idx_q <= l1_snp_act_i.tag;
  end

  // L1 data replaces the L2 copy when the L1 held the line modified
  always_ff @(posedge clk_i) begin
    if (l2p_snp_beat_valid_i[0] && !dirty_q[l2p_snp_beat_i[0].idx]) begin
      slot_data_q[req_q[l2p_snp_beat_i[0].idx].slot][0] <= l2p_snp_beat_i[0].data;
    end
    if (l2p_snp_beat_valid_i[1] && !dirty_q[l2p_snp_beat_i[1].idx]) begin
      slot_data_q[req_q[l2p_snp_beat_i[1].idx].slot][1] <= l2p_snp_beat_i[1].data;
    end
    if (look_wb_q) begin
      slot_data_q[look_wb_slot_q][0] <= l2m_snp_look_i.wb_data[BeatWidth-1:0];
      slot_data_q[look_wb_slot_q][1] <= l2m_snp_look_i.wb_data[LineWidth-1:BeatWidth];
    end
    if (l1_snp_act_valid_i && l1_snp_act_i.dirty && (req_q[l1_snp_act_i.tag].kind != KindInv)) begin
      slot_data_q[act_slot][0] <= l1_snp_act_i.data;
    end
    if (beat_next_q && (req_q[beat_idx_q].kind != KindInv)) begin
      slot_data_q[beat_slot][1] <= l1_snp_act_beat_i;
    end
  end

endmodule
