// =============================================================================
// bft_l1_fill.sv : L1 fill install, way choice and victim hand-off
// =============================================================================

module bft_l1_fill
  import bft_pkg::*;
  import bft_l1_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull,
  localparam int unsigned SetWidth = (L1Sets > 1) ? $clog2(L1Sets) : 1,
  localparam int unsigned TagWidth = LineAddrWidth - SetWidth
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           init_done_i,
  input  logic                           tx_active_i,
  input  epoch_t                         tx_epoch_i,
  input  logic                           gang_clear_i,
  input  logic                           abort_clear_i,

  // Fill beats from the L2
  input  logic                           l2_l1_fill_valid_i,
  output logic                           l1_l2_fill_ready_o,
  input  fill_t                          l2_l1_fill_i,
  input  logic [L1MshrEntries-1:0]       l1m_l1_tx_read_i,
  output logic                           l1_l1m_fill_done_valid_o,
  output fill_done_t                     l1_l1m_fill_done_o,

  // Tag look-up on the probe tag copy, data one cycle later
  output logic                           tag_rd_en_o,
  input  logic                           tag_rd_taken_i,
  output logic [SetWidth-1:0]            fill_set_o,
  input  logic [L1Ways-1:0][TagWidth-1:0] tag_rd_data_i,

  // Line state of the fill set
  input  set_state_t                     set_state_i,
  input  plru_t                          plru_i,
  input  logic                           line_locked_i,
  input  logic                           line_locked_q_i,
  input  logic                           install_held_i,
  input  way_mask_t                      ways_locked_i,
  input  way_mask_t                      ways_busy_i,

  // Missed drain written with the install of its line
  input  logic                           merge_armed_i,
  input  line_addr_t                     merge_line_i,
  input  logic [WordIdxWidth-1:0]        merge_word_i,
  input  word_t                          merge_data_i,
  input  byte_mask_t                     merge_mask_i,
  input  logic                           merge_tx_i,
  output logic                           merge_install_o,
  output logic                           merge_kill_o,

  // Probe action on the victim before its offer, and a fill cancelled by a probe
  input  logic                           act_valid_i,
  input  logic [SetWidth-1:0]            act_set_i,
  input  l1_way_t                        act_way_i,
  input  probe_action_e                  act_action_i,
  input  logic                           act_cancel_i,
  input  line_addr_t                     act_line_i,

  // Victim line read
  output logic                           line_rd_req_o,
  output l1_way_t                        line_rd_way_o,
  input  logic                           line_rd_gnt_i,
  input  logic                           line_rd_done_i,
  input  line_data_t                     line_rd_data_i,

  // Victims to the L2
  output logic                           l1_l2_victim_valid_o,
  input  logic                           l2_l1_victim_ready_i,
  output victim_t                        l1_l2_victim_o,

  // Bank and tag writes
  input  logic                           bank_wr_stall_i,
  output logic                           bank_wr_pending_o,
  output logic                           bank_wr_valid_o,
  output logic                           bank_wr_half_o,
  output l1_way_t                        bank_wr_way_o,
  output beat_t                          bank_wr_data_o,
  output logic                           tag_wr_valid_o,
  output logic [TagWidth-1:0]            tag_wr_tag_o,

  // Line state updates
  output logic                           leave_valid_o,
  output l1_way_t                        leave_way_o,
  output logic                           gone_valid_o,
  output logic                           install_valid_o,
  output logic                           end_valid_o,
  output mesi_e                          install_state_o,
  output logic                           install_read_set_o,
  output logic                           install_write_set_o,
  output logic                           drop_valid_o,
  output l1_way_t                        fill_way_o,

  // Hazard view for loads, drains and probes
  output logic                           fill_busy_o,
  output line_addr_t                     fill_line_o,
  output logic                           fill_set_hold_o,
  output logic                           fill_tag_busy_o,
  output logic                           install_due_o,

  output logic                           l1_ac_capacity_o
);

  typedef enum logic [2:0] {
    FillIdle       = 3'd0,
    FillLookup     = 3'd1,
    FillChoose     = 3'd2,
    FillVictim     = 3'd3,
    FillVictimRead = 3'd4,
    FillVictimSend = 3'd5,
    FillWrite      = 3'd6,
    FillDone       = 3'd7
  } fill_state_e;

  // ===========================================================================
  // Registers
  // ===========================================================================

  fill_state_e         state_q;
  fill_state_e         state_d;
  line_addr_t          line_q;
  l1_mshr_idx_t        idx_q;
  mesi_e               grant_q;
  beat_t [BeatsPerLine-1:0] beat_q;
  logic                beat1_have_q;
  logic                second_q;
  logic                swap_q;
  logic                wr_half;
  logic                cancel_q;
  l1_way_t             way_q;
  logic [L1Ways-1:0][TagWidth-1:0] set_tags_q;
  logic                victim_read_pending_q;
  line_addr_t          victim_line_q;
  mesi_e               victim_state_q;
  logic                victim_read_set_q;
  epoch_t              victim_epoch_q;
  line_data_t          victim_data_q;
  logic                capacity_q;
  logic                done_valid_q;

  logic                fill_start;
  logic                beat_fire;
  logic                tag_match_any;
  l1_way_t             tag_match_way;
  way_mask_t           tag_match;
  way_mask_t           unusable;
  way_mask_t           free_ways;
  way_mask_t           evictable;
  way_mask_t           evictable_clean;
  way_mask_t           write_set_ways;
  logic                all_write_set;
  l1_way_t             victim_way;
  logic                write_fire;
  logic                victim_act;
  logic                victim_dropped;

  assign fill_set_o  = line_q[SetWidth-1:0];
  assign fill_line_o = line_q;
  assign fill_way_o  = way_q;

  // ===========================================================================
  // Beat intake
  // ===========================================================================

  // The next fill's first beat is taken in the done cycle, whose beats are both
  // written by then. Its line is seen from the lookup on, as from idle.
  assign fill_start         = (state_q == FillIdle) || (state_q == FillDone);
  assign l1_l2_fill_ready_o = init_done_i && (fill_start || !beat1_have_q);
  assign beat_fire          = l2_l1_fill_valid_i && l1_l2_fill_ready_o;

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      beat_q[l2_l1_fill_i.beat] <= l2_l1_fill_i.data;
    end
  end

  // The line is compared with the armed drain in every cycle, idle or not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q  <= '0;
      idx_q   <= '0;
      grant_q <= MesiI;
    end else if (beat_fire && fill_start) begin
      line_q  <= l2_l1_fill_i.line;
      idx_q   <= l2_l1_fill_i.idx;
      grant_q <= l2_l1_fill_i.state;
    end
  end

  // ===========================================================================
  // Way choice
  // ===========================================================================

  always_comb begin
    for (int unsigned way = 0; way < L1Ways; way++) begin
      tag_match[way] = (set_state_i[way].state != MesiI)
                       && (tag_rd_data_i[way] == line_q[LineAddrWidth-1:SetWidth]);
      unusable[way]  = ways_locked_i[way] || ways_busy_i[way] || set_state_i[way].leaving;
      free_ways[way] = (set_state_i[way].state == MesiI) && !unusable[way];
      write_set_ways[way] = set_state_i[way].write_set;
      evictable[way] = (set_state_i[way].state != MesiI) && !set_state_i[way].write_set
                       && !unusable[way];
      evictable_clean[way] = evictable[way] && !set_state_i[way].read_set;
    end
    tag_match_any = |tag_match;
    tag_match_way = way_first(tag_match);
    all_write_set = &write_set_ways;
    victim_way    = plru_pick(plru_i, (evictable_clean != '0) ? evictable_clean : evictable);
  end

  // ===========================================================================
  // Missed drain merge
  // ===========================================================================

  logic  merge_hit_q;
  logic  merge_written_q;
  logic  merge_tainted_q;
  logic  kill_q;
  logic  merge_sel;
  logic  merged;
  beat_t merged_beat;

  // Compared a cycle ahead of use. The drain is armed before the fill of its line
  // starts, and a fill takes at least two cycles from its first beat to a write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_hit_q <= 1'b0;
    end else begin
      merge_hit_q <= merge_armed_i && (merge_line_i == line_q) && (grant_q != MesiS);
    end
  end

  // The beat with the store is written last, together with the install, so an
  // earlier beat write leaves the held line's data as it was
  assign wr_half   = second_q ^ swap_q;
  assign merge_sel = (state_q == FillWrite) && merge_hit_q && !cancel_q
                     && (wr_half == merge_word_i[WordIdxWidth-1]);
  assign merged    = merge_written_q || merge_sel;

  always_comb begin
    merged_beat = beat_q[wr_half];
    for (int unsigned lane = 0; lane < ByteMaskWidth; lane++) begin
      if (merge_mask_i[lane]) begin
        merged_beat[32'(merge_word_i[1:0])*WordWidth + lane*8 +: 8] = merge_data_i[lane*8 +: 8];
      end
    end
  end

  // A transactional store merged into a beat before or with an abort belongs to the
  // aborted transaction. The line is then dropped in the cycle after its install,
  // while loads, drains and looks of it still wait for the fill.
  assign merge_install_o = write_fire && second_q && merged && !cancel_q;
  assign merge_kill_o    = merge_install_o && merge_tx_i && (merge_tainted_q || abort_clear_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_written_q <= 1'b0;
      merge_tainted_q <= 1'b0;
      swap_q          <= 1'b0;
      kill_q          <= 1'b0;
    end else begin
      if (state_q == FillChoose) begin
        merge_written_q <= 1'b0;
        merge_tainted_q <= abort_clear_i;
        swap_q          <= merge_hit_q && !merge_word_i[WordIdxWidth-1];
      end else begin
        if (write_fire && merge_sel) begin
          merge_written_q <= 1'b1;
        end
        if (abort_clear_i) begin
          merge_tainted_q <= 1'b1;
        end
      end
      kill_q <= merge_kill_o;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // Both beats are in before the first write. The install waits while a probe
  // holds the line, so a probe decides on the state before the install and
  // can still cancel it. The lock flag is registered and a cycle late to clear.
  // The install also gives its cycle to a look of its set, which reads the tag
  // copy before the tag write and would otherwise have to wait a cycle.
  // A cancelled fill writes nothing and only steps through to its done.
  assign write_fire = (state_q == FillWrite) && beat1_have_q
                      && (cancel_q || (!bank_wr_stall_i
                                       && !(second_q && (line_locked_q_i || install_held_i))));

  // Beat due for its bank write
  assign bank_wr_pending_o = (state_q == FillWrite) && beat1_have_q && !cancel_q;

  // ===========================================================================
  // Cancel by a probe that took the held line
  // ===========================================================================

  // The cancel reaches a fill whose first beat arrives in the same cycle by the
  // beat's line, and a queued fill by the flag on its beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_q <= 1'b0;
    end else if (beat_fire && fill_start) begin
      cancel_q <= l2_l1_fill_i.cancel || (act_cancel_i && (act_line_i == l2_l1_fill_i.line));
    end else if (!fill_start) begin
      cancel_q <= cancel_q || (beat_fire && l2_l1_fill_i.cancel)
                  || (act_cancel_i && (act_line_i == line_q));
    end
  end

  // A probe act on the victim before the offer changes its payload, and an
  // invalidated victim is not offered at all. Once offered it keeps its payload.
  assign victim_act     = act_valid_i && (act_set_i == fill_set_o) && (act_way_i == way_q)
                          && ((state_q == FillVictim) || (state_q == FillVictimRead));
  assign victim_dropped = (victim_state_q == MesiI);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      FillIdle: begin
        if (beat_fire) begin
          state_d = FillLookup;
        end
      end
      FillLookup: begin
        if (!tag_rd_taken_i) begin
          state_d = FillChoose;
        end
      end
      FillChoose: begin
        if (cancel_q) begin
          state_d = FillWrite;
        end else if (line_locked_i) begin
          state_d = FillLookup;
        end else if (tag_match_any) begin
          state_d = set_state_i[tag_match_way].leaving ? FillLookup : FillWrite;
        end else if (free_ways != '0) begin
          state_d = FillWrite;
        end else if (evictable != '0) begin
          state_d = FillVictim;
        end else begin
          state_d = FillLookup;
        end
      end
      FillVictim: begin
        state_d = (set_state_i[way_q].state == MesiM) ? FillVictimRead : FillVictimSend;
      end
      FillVictimRead: begin
        if (line_rd_done_i) begin
          state_d = FillVictimSend;
        end
      end
      FillVictimSend: begin
        if (l2_l1_victim_ready_i || victim_dropped) begin
          state_d = FillWrite;
        end
      end
      FillWrite: begin
        if (write_fire && second_q) begin
          state_d = FillDone;
        end
      end
      FillDone: begin
        state_d = beat_fire ? FillLookup : FillIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q               <= FillIdle;
      beat1_have_q          <= 1'b0;
      second_q              <= 1'b0;
      victim_read_pending_q <= 1'b0;
      capacity_q            <= 1'b0;
      done_valid_q          <= 1'b0;
    end else begin
      state_q      <= state_d;
      done_valid_q <= (state_q == FillWrite) && (state_d == FillDone);

      if (beat_fire && l2_l1_fill_i.beat) begin
        beat1_have_q <= 1'b1;
      end else if (state_q == FillDone) begin
        beat1_have_q <= 1'b0;
      end

      if (state_q == FillChoose) begin
        second_q <= 1'b0;
      end else if (write_fire) begin
        second_q <= 1'b1;
      end

      if ((state_q == FillVictim) && (state_d == FillVictimRead)) begin
        victim_read_pending_q <= 1'b1;
      end else if (line_rd_gnt_i) begin
        victim_read_pending_q <= 1'b0;
      end

      // Held until the write set is cleared
      if (gang_clear_i) begin
        capacity_q <= 1'b0;
      end else if (state_q == FillChoose) begin
        capacity_q <= !cancel_q && !line_locked_i && !tag_match_any && all_write_set;
      end
    end
  end

  // Way and victim state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_q <= '0;
    end else if (state_q == FillChoose) begin
      way_q <= tag_match_any ? tag_match_way
               : (free_ways != '0) ? way_first(free_ways) : victim_way;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_state_q    <= MesiI;
      victim_read_set_q <= 1'b0;
      victim_epoch_q    <= '0;
    end else begin
      if (state_q == FillVictim) begin
        victim_read_set_q <= set_state_i[way_q].read_set;
        victim_epoch_q    <= tx_epoch_i;
      end
      if (victim_act && (act_action_i == ProbeInv)) begin
        victim_state_q <= MesiI;
      end else if (victim_act && (act_action_i == ProbeDowngrade)
                   && (set_state_i[way_q].state != MesiI)) begin
        victim_state_q <= MesiS;
      end else if (state_q == FillVictim) begin
        victim_state_q <= set_state_i[way_q].state;
      end
    end
  end

  // Tags and victim payload
  always_ff @(posedge clk_i) begin
    if (state_q == FillChoose) begin
      set_tags_q <= tag_rd_data_i;
    end
    if (state_q == FillVictim) begin
      // The victim tag is picked a cycle after the way choice, off its path
      victim_line_q <= {set_tags_q[way_q], line_q[SetWidth-1:0]};
      victim_data_q <= '0;
    end else if ((state_q == FillVictimRead) && line_rd_done_i) begin
      victim_data_q <= line_rd_data_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign tag_rd_en_o   = (state_q == FillLookup) && !tag_rd_taken_i;
  assign line_rd_req_o = victim_read_pending_q;
  assign line_rd_way_o = way_q;

  assign l1_l2_victim_valid_o = (state_q == FillVictimSend) && !victim_dropped;
  assign l1_l2_victim_o       = '{
    line:     victim_line_q,
    state:    victim_state_q,
    read_set: victim_read_set_q,
    epoch:    victim_epoch_q,
    data:     victim_data_q
  };

  assign leave_valid_o = (state_q == FillChoose) && (state_d == FillVictim);
  assign leave_way_o   = victim_way;
  assign gone_valid_o  = (state_q == FillVictimSend) && (l2_l1_victim_ready_i || victim_dropped);

  assign bank_wr_valid_o = write_fire && !cancel_q;
  assign bank_wr_half_o  = wr_half;
  assign bank_wr_way_o   = way_q;
  assign bank_wr_data_o  = merge_sel ? merged_beat : beat_q[wr_half];

  assign tag_wr_valid_o     = write_fire && second_q && !cancel_q;
  assign tag_wr_tag_o       = line_q[LineAddrWidth-1:SetWidth];
  assign install_valid_o    = write_fire && second_q && !cancel_q;
  assign end_valid_o        = write_fire && second_q;
  assign install_state_o    = merged ? MesiM : grant_q;
  assign install_read_set_o = l1m_l1_tx_read_i[idx_q] && tx_active_i;

  assign install_write_set_o = merged && merge_tx_i && !merge_tainted_q;
  assign drop_valid_o        = kill_q;

  assign l1_l1m_fill_done_valid_o     = done_valid_q;
  assign l1_l1m_fill_done_o.idx       = idx_q;
  assign l1_l1m_fill_done_o.installed = !cancel_q;
  assign l1_l1m_fill_done_o.way       = way_q;

  assign fill_busy_o     = (state_q != FillIdle);
  assign fill_set_hold_o = (state_q == FillChoose) || (state_q == FillDone);
  assign fill_tag_busy_o = (state_q == FillLookup);
  assign install_due_o   = (state_q == FillWrite) && beat1_have_q && second_q && !cancel_q;

  assign l1_ac_capacity_o = capacity_q;

  // The L2 sends the L1 data fills only, never a grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_kind;
  assign unused_kind = l2_l1_fill_i.kind;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
