// =============================================================================
// bft_l1_mshr.sv : L1 MSHR entries, Nack backoff and status
// =============================================================================

module bft_l1_mshr
  import bft_pkg::*;
  import bft_l1_mshr_pkg::*;
#(
  parameter int unsigned Entries = L1MshrEntries,
  parameter int unsigned LoadIds = 1 << LoadIdWidth
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Level and stall bits are the CRU's own business here
  /* verilator lint_off UNUSEDSIGNAL */
  input  tx_state_t                     tx_state_i,
  input  gang_t                         ac_gang_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Miss hand-off from the L1 pipelines
  input  logic     [2:0]                l1_l1m_miss_valid_i,
  input  miss_t    [2:0]                l1_l1m_miss_i,
  output logic     [2:0]                l1m_l1_miss_ack_o,

  // Requests to the L2
  output logic                          l1m_l2_req_valid_o,
  input  logic                          l2_l1m_req_ready_i,
  output l1_req_t                       l1m_l2_req_o,

  // Fill beats as accepted by the L1 pipeline
  input  logic                          l2_l1_fill_fire_i,
  // The L1 pipeline alone uses the line, state, way and install flag
  /* verilator lint_off UNUSEDSIGNAL */
  input  fill_t                         l2_l1_fill_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [L1MshrEntries-1:0]      l1m_l1_tx_read_o,
  input  logic                          l1_l1m_fill_done_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  fill_done_t                    l1_l1m_fill_done_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Nack for an entry
  input  logic                          l2m_l1m_nack_valid_i,
  input  l1_mshr_idx_t                  l2m_l1m_nack_i,

  // Request sent to the fabric, handed back by the L2, or answered by the fabric
  input  logic                          l2_l1m_sent_valid_i,
  input  l1_mshr_idx_t                  l2_l1m_sent_i,
  input  logic                          l2_l1m_cancel_valid_i,
  input  l1_mshr_idx_t                  l2_l1m_cancel_i,
  input  logic                          l2m_l1m_answered_valid_i,
  input  l1_mshr_idx_t                  l2m_l1m_answered_i,
  input  logic                          l2m_l1m_answered_grant_i,

  // Retry delay for the growth step of the Nacked entry
  output backoff_step_t                 l1m_bo_step_o,
  input  backoff_t                      bo_l1m_delay_i,

  // Load answers
  output logic     [NumLoadPorts-1:0]   l1m_l1_ans_valid_o,
  input  logic     [NumLoadPorts-1:0]   l1_l1m_ans_ready_i,
  output ld_rsp_t  [NumLoadPorts-1:0]   l1m_l1_ans_o,
  output logic     [NumLoadPorts-1:0]   l1m_l1_ans_ended_o,

  // Drain miss resolved
  output logic                          l1m_sb_wake_o,

  // Status
  output logic                          l1m_cru_stalled_o,
  output logic                          l1m_ac_tx_pending_o,
  output logic                          l1m_ac_fills_pending_o,
  output logic                          l1m_apb_retry_o
);

  localparam int unsigned NumHandoffs = 3;
  localparam int unsigned Slots       = NumLoadPorts * LoadIds;
  localparam int unsigned KeepCycles  = 16;

  typedef logic [Entries-1:0]     entry_vec_t;
  typedef logic [Slots-1:0]       slot_vec_t;

  typedef enum logic [2:0] {
    EntryFree    = 3'd0,
    EntryPend    = 3'd1,
    EntrySent    = 3'd2,
    EntryFill    = 3'd3,
    EntryBackoff = 3'd4,
    EntrySettle  = 3'd5
  } entry_state_e;

  // The abort pulse already counts as the end of the transaction. Transactional
  // work is marked ended by flags at either gang pulse, so waiting work never
  // compares its epoch again.
  logic tx_live;
  logic tx_end;

  assign tx_live = tx_state_i.active && !ac_gang_i.abort_clear;
  assign tx_end  = ac_gang_i.abort_clear || ac_gang_i.commit_clear;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  entry_state_e state_q        [Entries];
  line_addr_t   [Entries-1:0] line_q;
  req_kind_e    req_q          [Entries];
  backoff_t     count_q        [Entries];
  logic         ntx_load_q     [Entries];
  logic         tx_load_q      [Entries];
  logic         has_drain_q    [Entries];
  logic         drain_tx_q     [Entries];
  logic         drain_live_q   [Entries];
  logic         sent_tx_q      [Entries];
  logic         sent_live_q    [Entries];
  logic         fabric_q       [Entries];
  logic         answered_q     [Entries];
  logic         retried_q      [Entries];
  backoff_step_t nacks_q       [Entries];
  entry_vec_t   nacked_q;

  // ===========================================================================
  // Per-entry conditions
  // ===========================================================================

  entry_vec_t busy;
  entry_vec_t working;
  entry_vec_t free_vec;
  entry_vec_t live_tx;
  entry_vec_t live_ntx;
  entry_vec_t dying;
  entry_vec_t beat_now;
  entry_vec_t done_now;
  entry_vec_t nack_now;
  entry_vec_t returned_now;
  entry_vec_t cancel_now;
  entry_vec_t fabric_now;
  entry_vec_t answered_now;
  entry_vec_t granted_now;
  entry_vec_t load_ok;
  entry_vec_t drain_ok;
  logic       drain_held;

  // Request taken back from the L2 at a transaction end
  logic         withdrawn_q;
  l1_mshr_idx_t withdrawn_idx_q;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      busy[entry]     = (state_q[entry] != EntryFree);
      working[entry]  = (state_q[entry] != EntryFree) && (state_q[entry] != EntrySettle);
      free_vec[entry] = (state_q[entry] == EntryFree);

      live_tx[entry]  = tx_live &&
                        (tx_load_q[entry] || (has_drain_q[entry] && drain_live_q[entry]));
      live_ntx[entry] = ntx_load_q[entry] || (has_drain_q[entry] && !drain_tx_q[entry]);

      // Nothing left that needs the line, so the entry frees instead of sending
      dying[entry]    = ((state_q[entry] == EntryPend) || (state_q[entry] == EntryBackoff)) &&
                        !live_tx[entry] && !live_ntx[entry];

      beat_now[entry] = l2_l1_fill_fire_i && (l2_l1_fill_i.idx == l1_mshr_idx_t'(entry));
      done_now[entry] = l1_l1m_fill_done_valid_i &&
                        (l1_l1m_fill_done_i.idx == l1_mshr_idx_t'(entry));
      nack_now[entry] = l2m_l1m_nack_valid_i && (l2m_l1m_nack_i == l1_mshr_idx_t'(entry));
      returned_now[entry] = l2_l1m_cancel_valid_i && (l2_l1m_cancel_i == l1_mshr_idx_t'(entry));
      cancel_now[entry]   = returned_now[entry] ||
                            (withdrawn_q && (withdrawn_idx_q == l1_mshr_idx_t'(entry)));
      fabric_now[entry] = l2_l1m_sent_valid_i && (l2_l1m_sent_i == l1_mshr_idx_t'(entry));
      answered_now[entry] = l2m_l1m_answered_valid_i &&
                            (l2m_l1m_answered_i == l1_mshr_idx_t'(entry));
      granted_now[entry]  = answered_now[entry] && l2m_l1m_answered_grant_i;

      // A load merges only before the first beat, so every word it needs is still to come,
      // and only into a GetS entry, because a snoop may cancel the fill of a drain's entry
      // and that data is then older than the line. Nothing merges in the cycle of a Nack or
      // a hand-back, which may free the entry, and a drain not in the cycle of the install,
      // whose release would miss its wake.
      load_ok[entry]  = !dying[entry] && !nack_now[entry] && !cancel_now[entry] &&
                        (req_q[entry] == ReqGetS) &&
                        ((state_q[entry] == EntryPend) || (state_q[entry] == EntryBackoff) ||
                         ((state_q[entry] == EntrySent) && !beat_now[entry]));
      drain_ok[entry] = working[entry] && !dying[entry] && !nack_now[entry] &&
                        !cancel_now[entry] && !done_now[entry] && (req_q[entry] != ReqGetS);
    end
  end

  always_comb begin
    drain_held = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      drain_held |= busy[entry] && has_drain_q[entry];
    end
  end

  // ===========================================================================
  // Miss hand-off
  // ===========================================================================

  logic       [NumHandoffs-1:0] is_load;
  logic       [NumHandoffs-1:0] ack;
  entry_vec_t                   target [NumHandoffs];
  entry_vec_t                   alloc_now;
  entry_vec_t                   set_ntx;
  entry_vec_t                   set_tx;
  entry_vec_t                   set_drain;
  miss_t                        alloc_miss [Entries];
  logic                         drain_tx;
  epoch_t                       drain_epoch;
  logic                         drain_starved;
  logic                         drain_kept_q;

  bft_l1_mshr_merge #(
    .Entries (Entries)
  ) u_merge (
    .tx_state_i          (tx_state_i),
    .tx_live_i           (tx_live),
    .l1_l1m_miss_valid_i (l1_l1m_miss_valid_i),
    .l1_l1m_miss_i       (l1_l1m_miss_i),
    .busy_i              (busy),
    .free_vec_i          (free_vec),
    .line_i              (line_q),
    .load_ok_i           (load_ok),
    .drain_ok_i          (drain_ok),
    .drain_held_i        (drain_held),
    .drain_kept_i        (drain_kept_q),
    .is_load_o           (is_load),
    .ack_o               (ack),
    .target_o            (target),
    .drain_starved_o     (drain_starved),
    .alloc_now_o         (alloc_now),
    .set_ntx_o           (set_ntx),
    .set_tx_o            (set_tx),
    .set_drain_o         (set_drain),
    .alloc_miss_o        (alloc_miss),
    .drain_tx_o          (drain_tx),
    .drain_epoch_o       (drain_epoch)
  );

  assign l1m_l1_miss_ack_o = ack;

  // ===========================================================================
  // Entry kept for a starved drain
  // ===========================================================================

  // Each drain offer sets the keep if it finds no entry free and clears it otherwise.
  // A refused drain is offered again once per retry loop of the store drain, so the
  // keep lapses after KeepCycles cycles without an offer, when the store has been
  // written or dropped or waits for something other than an entry.
  typedef logic [$clog2(KeepCycles)-1:0] keep_count_t;

  keep_count_t keep_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_kept_q <= 1'b0;
      keep_idle_q  <= '0;
    end else if (l1_l1m_miss_valid_i[2]) begin
      drain_kept_q <= drain_starved;
      keep_idle_q  <= '0;
    end else if (drain_kept_q) begin
      if (keep_idle_q == keep_count_t'(KeepCycles - 1)) begin
        drain_kept_q <= 1'b0;
      end
      keep_idle_q <= keep_idle_q + 1'b1;
    end
  end

  // ===========================================================================
  // Request to the L2
  // ===========================================================================

  logic         req_load;
  entry_vec_t   req_cand;
  entry_vec_t   req_grant;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      req_cand[entry] = (state_q[entry] == EntryPend) && !dying[entry];
    end
  end

  bft_l1_mshr_req #(
    .Entries (Entries)
  ) u_req (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .tx_state_i         (tx_state_i),
    .tx_end_i           (tx_end),
    .req_cand_i         (req_cand),
    .line_i             (line_q),
    .req_i              (req_q),
    .live_tx_i          (live_tx),
    .retried_i          (retried_q),
    .l1m_l2_req_valid_o (l1m_l2_req_valid_o),
    .l2_l1m_req_ready_i (l2_l1m_req_ready_i),
    .l1m_l2_req_o       (l1m_l2_req_o),
    .l1m_apb_retry_o    (l1m_apb_retry_o),
    .req_load_o         (req_load),
    .req_grant_o        (req_grant),
    .withdrawn_o        (withdrawn_q),
    .withdrawn_idx_o    (withdrawn_idx_q)
  );

  // ===========================================================================
  // Entry transitions
  // ===========================================================================

  entry_vec_t release_now;

  // The retry delay depends on the growth step of the Nacked entry, so it is
  // taken in the cycle of the Nack
  logic short_delay;

  assign short_delay = (bo_l1m_delay_i == '0);

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    logic sent_now;

    assign sent_now = req_load && req_grant[entry];

    // Loads are released at the install, or at once when nothing needs the line
    assign release_now[entry] = done_now[entry] || dying[entry] ||
                                ((nack_now[entry] || cancel_now[entry]) &&
                                 (state_q[entry] == EntrySent) &&
                                 !live_tx[entry] && !live_ntx[entry]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[entry] <= EntryFree;
      end else begin
        unique case (state_q[entry])
          EntryFree: begin
            if (alloc_now[entry]) begin
              state_q[entry] <= EntryPend;
            end
          end
          EntryPend: begin
            if (dying[entry]) begin
              state_q[entry] <= EntryFree;
            end else if (sent_now) begin
              state_q[entry] <= EntrySent;
            end
          end
          // A returned request is sent again at once for the work still live
          EntrySent: begin
            if (cancel_now[entry]) begin
              state_q[entry] <= (live_tx[entry] || live_ntx[entry]) ? EntryPend : EntryFree;
            end else if (nack_now[entry]) begin
              if (live_tx[entry]) begin
                state_q[entry] <= short_delay ? EntryPend : EntryBackoff;
              end else if (live_ntx[entry]) begin
                state_q[entry] <= EntryPend;
              end else begin
                state_q[entry] <= EntryFree;
              end
            end else if (beat_now[entry]) begin
              state_q[entry] <= EntryFill;
            end
          end
          EntryFill: begin
            if (done_now[entry]) begin
              state_q[entry] <= EntrySettle;
            end
          end
          EntryBackoff: begin
            // An ended transaction cancels the wait
            if (dying[entry]) begin
              state_q[entry] <= EntryFree;
            end else if (!live_tx[entry] || (count_q[entry] == backoff_t'(1))) begin
              state_q[entry] <= EntryPend;
            end
          end
          // Held one cycle after the install, so a load that read the tags just
          // before it is refused and replays as a hit instead of allocating again
          EntrySettle: begin
            state_q[entry] <= EntryFree;
          end
          default: begin
            state_q[entry] <= EntryFree;
          end
        endcase
      end
    end

    // Backoff count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[entry] <= '0;
      end else if (nack_now[entry]) begin
        count_q[entry] <= bo_l1m_delay_i;
      end else if (state_q[entry] == EntryBackoff) begin
        count_q[entry] <= count_q[entry] - 1'b1;
      end
    end

    // Nacks of this miss so far, which set the growth step of its next delay
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        nacks_q[entry] <= '0;
      end else if (alloc_now[entry] || returned_now[entry]) begin
        nacks_q[entry] <= '0;
      end else if (nack_now[entry] && (nacks_q[entry] != backoff_step_t'(BackoffSteps - 1))) begin
        nacks_q[entry] <= nacks_q[entry] + 1'b1;
      end
    end

    // Stalled from a Nack of live transactional work until the grant. A fill can
    // wait long behind other L1 fills and snoop passes, so a fabric answer ends
    // the stall at its DAT report, and only a fill from the L2 copy at its first beat.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        nacked_q[entry] <= 1'b0;
      end else if (nack_now[entry]) begin
        nacked_q[entry] <= live_tx[entry];
      end else begin
        nacked_q[entry] <= nacked_q[entry] && live_tx[entry] && !granted_now[entry] &&
                           !beat_now[entry];
      end
    end

    // Work held by the entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ntx_load_q[entry]   <= 1'b0;
        tx_load_q[entry]    <= 1'b0;
        has_drain_q[entry]  <= 1'b0;
        drain_live_q[entry] <= 1'b0;
        sent_live_q[entry]  <= 1'b0;
        fabric_q[entry]     <= 1'b0;
        answered_q[entry]   <= 1'b0;
        retried_q[entry]    <= 1'b0;
      end else begin
        if (alloc_now[entry] || set_ntx[entry]) begin
          ntx_load_q[entry] <= set_ntx[entry];
        end
        if (tx_end) begin
          tx_load_q[entry] <= 1'b0;
        end else if (alloc_now[entry] || set_tx[entry]) begin
          tx_load_q[entry] <= set_tx[entry];
        end
        if (alloc_now[entry] || set_drain[entry]) begin
          has_drain_q[entry] <= set_drain[entry];
        end
        if (tx_end) begin
          drain_live_q[entry] <= 1'b0;
        end else if (alloc_now[entry] || set_drain[entry]) begin
          drain_live_q[entry] <= set_drain[entry] && drain_tx &&
                                 current(drain_epoch, tx_live, tx_state_i.epoch);
        end
        if (tx_end) begin
          sent_live_q[entry] <= 1'b0;
        end else if (sent_now) begin
          sent_live_q[entry] <= live_tx[entry];
        end
        if (alloc_now[entry] || sent_now) begin
          fabric_q[entry]   <= 1'b0;
          answered_q[entry] <= 1'b0;
        end else begin
          if (fabric_now[entry]) begin
            fabric_q[entry] <= 1'b1;
          end
          if (answered_now[entry]) begin
            answered_q[entry] <= 1'b1;
          end
        end
        // A retry returned by the L2 has been counted, one taken back has not
        if (alloc_now[entry] || nack_now[entry] || returned_now[entry]) begin
          retried_q[entry] <= nack_now[entry];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_now[entry]) begin
        line_q[entry] <= alloc_miss[entry].line;
      end
    end

    // Request kind and the transaction flags of the drain and of the sent request
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_q[entry]      <= ReqGetS;
        drain_tx_q[entry] <= 1'b0;
        sent_tx_q[entry]  <= 1'b0;
      end else begin
        if (alloc_now[entry]) begin
          req_q[entry] <= alloc_miss[entry].req;
        end
        if (set_drain[entry]) begin
          drain_tx_q[entry] <= drain_tx;
        end
        if (sent_now) begin
          sent_tx_q[entry] <= live_tx[entry];
        end
      end
    end
  end

  // ===========================================================================
  // Load slots and answers
  // ===========================================================================

  slot_vec_t                slot_valid_q;
  slot_vec_t                slot_dead_q;
  logic                     slot_tx_q [Slots];
  /* verilator lint_off UNUSEDSIGNAL */
  // The bound checker and the formal harness read these
  slot_vec_t                slot_ready_q;
  l1_mshr_idx_t [Slots-1:0] slot_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_l1_mshr_load #(
    .Entries (Entries),
    .LoadIds (LoadIds)
  ) u_load (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .tx_state_i          (tx_state_i),
    .tx_live_i           (tx_live),
    .tx_end_i            (tx_end),
    .l1_l1m_miss_valid_i (l1_l1m_miss_valid_i),
    .l1_l1m_miss_i       (l1_l1m_miss_i),
    .is_load_i           (is_load),
    .ack_i               (ack),
    .target_i            (target),
    .l2_l1_fill_fire_i   (l2_l1_fill_fire_i),
    .l2_l1_fill_i        (l2_l1_fill_i),
    .release_now_i       (release_now),
    .l1m_l1_ans_valid_o  (l1m_l1_ans_valid_o),
    .l1_l1m_ans_ready_i  (l1_l1m_ans_ready_i),
    .l1m_l1_ans_o        (l1m_l1_ans_o),
    .l1m_l1_ans_ended_o  (l1m_l1_ans_ended_o),
    .slot_valid_o        (slot_valid_q),
    .slot_ready_o        (slot_ready_q),
    .slot_dead_o         (slot_dead_q),
    .slot_entry_o        (slot_entry_q),
    .slot_tx_o           (slot_tx_q)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  logic wake;
  logic tx_pending;
  logic fills_pending;

  // The commit and abort status leaves out the gang pulse, which the engine derives
  // from it in the same cycle. A request of an ended transaction counts only from
  // the L2's report that it went to the fabric until its last DAT flit. The L2
  // answers the others from its own copy or hands them back, and their fills set
  // no bit.
  always_comb begin
    wake             = 1'b0;
    tx_pending       = 1'b0;
    fills_pending    = 1'b0;
    l1m_l1_tx_read_o = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      wake |= release_now[entry] && has_drain_q[entry];
      tx_pending |= working[entry] &&
                    (tx_load_q[entry] || (has_drain_q[entry] && drain_live_q[entry]));
      fills_pending |= (state_q[entry] == EntrySent) &&
                       (fabric_q[entry] || fabric_now[entry]) &&
                       !answered_q[entry] && !answered_now[entry] &&
                       sent_tx_q[entry] && !sent_live_q[entry];
      l1m_l1_tx_read_o[entry] = busy[entry] && tx_load_q[entry] && tx_live;
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      tx_pending |= slot_valid_q[slot] && slot_tx_q[slot] && !slot_dead_q[slot];
    end
  end

  // Growth step of the Nacked entry
  always_comb begin
    l1m_bo_step_o = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (nack_now[entry]) begin
        l1m_bo_step_o = nacks_q[entry];
      end
    end
  end

  assign l1m_sb_wake_o          = wake;
  assign l1m_cru_stalled_o      = (nacked_q != '0);
  assign l1m_ac_tx_pending_o    = tx_pending;
  assign l1m_ac_fills_pending_o = fills_pending;

endmodule
