// =============================================================================
// bft_snoop_look.sv : snoop lookup pass and L1 look
// =============================================================================

module bft_snoop_look
  import bft_pkg::*;
  import bft_l2_pkg::*;
(
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the active flag is needed here
  input  tx_state_t                                  tx_state_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry state
  input  logic [SnpEntries-1:0]                      new_entry,
  input  logic [SnpEntries-1:0]                      valid_q,
  /* verilator lint_off UNUSEDSIGNAL */
  // The requester fields go to the decision
  input  snp_req_t [SnpEntries-1:0]                  req_q,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [SnpEntries-1:0][SnpEntries-1:0]      after_q,
  input  logic [SnpEntries-1:0]                      issued_q,
  input  logic [SnpEntries-1:0]                      locked_q,
  input  logic [SnpEntries-1:0]                      update_q,
  input  logic [SnpEntries-1:0]                      dirty_q,
  input  logic [SnpEntries-1:0]                      l1_hit_q,
  input  logic [SnpEntries-1:0]                      upgrade_q,
  input  logic [SnpEntries-1:0]                      fill_wait_q,
  input  logic [SnpEntries-1:0]                      late_q,
  input  logic [SnpEntries-1:0]                      due_q,
  /* verilator lint_off UNUSEDSIGNAL */
  // An update pass needs only the L2 state
  input  snp_l2_result_t [SnpEntries-1:0]            l2_q,
  /* verilator lint_on UNUSEDSIGNAL */
  input  beat_t [SnpDataSlots-1:0][BeatsPerLine-1:0] slot_data_q,
  input  beat_t [BeatsPerLine-1:0]                   evict_data_q,
  output logic [SnpEntries-1:0]                      busy_line,
  output logic [SnpEntries-1:0]                      lookup_ready,
  output logic                                       update_soon,
  output logic [SnpEntries-1:0]                      lookup_fire,
  output logic [SnpEntries-1:0]                      update_fire,
  output logic [SnpEntries-1:0]                      live_q,
  output logic                                       stay_passed_q,

  // L1 probe look
  output logic                                       snp_l1_look_valid_o,
  input  logic                                       l1_snp_look_ready_i,
  output probe_look_t                                snp_l1_look_o,

  // L2 pipeline passes and line locks
  output logic                                       snp_l2p_pass_valid_o,
  input  logic                                       l2p_snp_pass_ready_i,
  output snp_pass_t                                  snp_l2p_pass_o,
  input  logic                                       l2p_snp_hold_i,
  output line_mark_t [SnpEntries-1:0]                snp_l2p_lock_o,
  input  busy_mark_t [BusyLines-1:0]                 l2p_snp_busy_i
);

  // ===========================================================================
  // S1: lookup and update passes into the L2 pipeline
  // ===========================================================================

  localparam int unsigned UpdateWait  = 8;
  localparam int unsigned PassedWidth = $clog2(UpdateWait);

  logic [SnpEntries-1:0]  lookup_pick;
  logic [SnpEntries-1:0]  update_ready;
  logic [SnpEntries-1:0]  update_pick;
  logic                   pass_fire;
  logic                   lookup_go;
  logic [PassedWidth-1:0] passed_q;
  logic                   update_first_q;
  snp_idx_t               lookup_idx;
  snp_idx_t               update_idx;

  // A line with an L1 fill on its way waits here, with no claim on the pipeline.
  // Snoops pass a permission fill, because the L1 normally holds its line and
  // the decision then counts the fill's set bits. L2 evictions, and snoops that
  // found the line absent from the L1, wait for every fill.
  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      busy_line[entry] = 1'b0;
      for (int mark = 0; mark < BusyLines; mark++) begin
        busy_line[entry] |= l2p_snp_busy_i[mark].valid
                         && (!l2p_snp_busy_i[mark].permission || fill_wait_q[entry]
                             || (req_q[entry].kind == KindEvict))
                         && (l2p_snp_busy_i[mark].line == req_q[entry].line);
      end
      lookup_ready[entry] = valid_q[entry] && !issued_q[entry] && (after_q[entry] == '0)
                         && !busy_line[entry];
      update_ready[entry] = update_q[entry];
    end
  end

  // The pick moves on when its lookup passes or the L1 refuses its look in a
  // second cycle running, because the L1 can hold one line for many cycles (a
  // missed drain, a fill). A lookup that only the pipeline refused is offered
  // again. Under a stream of one set the pipeline refuses every other cycle,
  // and moving on in those cycles would give every accepted pass to the same
  // entry.
  logic [SnpEntries-1:0] turn_pick;
  logic                  look_refused;
  logic                  look_refused_q;
  logic                  stay_q;
  logic [SnpEntries-1:0] stay_pick_q;

  assign look_refused = (lookup_ready != '0) && !l1_snp_look_ready_i;

  bft_rr_arb #(
    .Num (SnpEntries)
  ) u_lookup_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (lookup_ready),
    .advance_i (((lookup_fire & turn_pick) != '0) || (look_refused && look_refused_q)),
    .gnt_o     (turn_pick)
  );

  // A pick that did not pass stays picked in the next cycle, ahead of a snoop
  // that was taken behind it with a lower entry number. Otherwise one lost
  // pass can delay the older snoop by two. A due snoop goes ahead of it for
  // one cycle, and the older pick stays. SNP is then held until the older
  // pick passes, because under a stream of one set the pipeline refuses every
  // other pass and a new due snoop would take each of the others.
  logic                  stay_held;
  logic [SnpEntries-1:0] stay_next;
  logic                  stay_d;
  logic                  stay_passed;

  assign stay_held   = stay_q && ((stay_pick_q & lookup_ready) != '0);
  assign stay_next   = stay_held ? stay_pick_q : lookup_pick;
  assign stay_d      = ((stay_next & lookup_ready & ~lookup_fire) != '0)
                    && !(look_refused && look_refused_q);
  assign stay_passed = stay_held && (lookup_fire != '0) && ((lookup_fire & stay_pick_q) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_refused_q <= 1'b0;
      stay_q         <= 1'b0;
      stay_pick_q    <= '0;
      stay_passed_q  <= 1'b0;
    end else begin
      look_refused_q <= look_refused;
      stay_q         <= stay_d;
      stay_pick_q    <= stay_next;
      stay_passed_q  <= stay_d && (stay_passed || stay_passed_q);
    end
  end

  always_comb begin
    if ((late_q & lookup_ready) != '0) begin
      lookup_pick = late_q;
    end else if ((due_q & lookup_ready) != '0) begin
      lookup_pick = due_q;
    end else if (stay_held) begin
      lookup_pick = stay_pick_q;
    end else begin
      lookup_pick = turn_pick;
    end
  end

  bft_rr_arb #(
    .Num (SnpEntries)
  ) u_update_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (update_ready),
    .advance_i (update_fire != '0),
    .gnt_o     (update_pick)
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

  // A lookup goes ahead of waiting updates, because its answer may be a
  // conflicting forward with a latency limit. A stream of lookups can still
  // take every pass that the pipeline gives a set, so after UpdateWait lookup
  // passes with an update waiting, the next pass goes to an update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q       <= '0;
      update_first_q <= 1'b0;
    end else if (update_fire != '0) begin
      passed_q       <= '0;
      update_first_q <= 1'b0;
    end else if ((lookup_fire != '0) && (update_ready != '0)) begin
      passed_q       <= passed_q + 1'b1;
      update_first_q <= passed_q == PassedWidth'(UpdateWait - 1);
    end
  end

  // The next pass goes to an update if one waits now and this cycle may set
  // update_first_q, or if update_first_q is set and its update has not yet gone
  assign update_soon = update_first_q
                    || ((passed_q == PassedWidth'(UpdateWait - 1)) && (update_ready != '0));

  // The pipeline holds every lookup while a fill or L1 request it has passed
  // over too often waits, and updates then take the passes
  assign lookup_go = (lookup_ready != '0) && l1_snp_look_ready_i && !update_first_q
                  && !l2p_snp_hold_i && (late_q == '0);

  // A snoop taken while its set was busy starts its lookup two cycles later.
  // No snoop pass goes in between, because a pass then would count towards a
  // forced update or the lookup hold, or could take the set once more when
  // only a pass of the snoop's own line held it.
  logic update_held;

  assign update_held = late_q != '0;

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
          snp_l2p_pass_o.data       = {evict_data_q[1], evict_data_q[0]};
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
  assign snp_l2p_pass_valid_o = lookup_go || ((update_ready != '0) && !update_held);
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

endmodule
