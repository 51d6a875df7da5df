// =============================================================================
// bft_l1_mshr.sv : L1 miss entries, merging and Nack retry
// =============================================================================

module bft_l1_mshr
  import bft_pkg::*;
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
  localparam int unsigned IdWidth     = (LoadIds > 1) ? $clog2(LoadIds) : 1;
  localparam int unsigned Slots       = NumLoadPorts * LoadIds;
  localparam int unsigned SlotWidth   = $clog2(Slots);
  localparam int unsigned EntryWidth  = (Entries > 1) ? $clog2(Entries) : 1;

  typedef logic [Entries-1:0]     entry_vec_t;
  typedef logic [Slots-1:0]       slot_vec_t;
  typedef logic [SlotWidth-1:0]   slot_idx_t;
  typedef logic [EntryWidth-1:0]  entry_idx_t;

  typedef enum logic [2:0] {
    EntryFree    = 3'd0,
    EntryPend    = 3'd1,
    EntrySent    = 3'd2,
    EntryFill    = 3'd3,
    EntryBackoff = 3'd4,
    EntrySettle  = 3'd5
  } entry_state_e;

  // Work of the current transaction
  function automatic logic current(epoch_t epoch, logic tx_live, epoch_t tx_epoch);
    return tx_live && (epoch == tx_epoch);
  endfunction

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

      // A load merges only before the first beat, so every word it needs is still to come.
      // Nothing merges in the cycle of a Nack or a hand-back, which may free the entry, and
      // a drain not in the cycle of the install, whose release would miss its wake.
      load_ok[entry]  = !dying[entry] && !nack_now[entry] && !cancel_now[entry] &&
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

  entry_vec_t first_free;
  entry_vec_t second_free;
  entry_vec_t third_free;

  bft_fp_arb #(
    .Num (Entries)
  ) u_first_free (
    .req_i (free_vec),
    .gnt_o (first_free)
  );

  bft_fp_arb #(
    .Num (Entries)
  ) u_second_free (
    .req_i (free_vec & ~first_free),
    .gnt_o (second_free)
  );

  bft_fp_arb #(
    .Num (Entries)
  ) u_third_free (
    .req_i (free_vec & ~first_free & ~second_free),
    .gnt_o (third_free)
  );

  entry_vec_t                   match  [NumHandoffs];
  entry_vec_t                   alloc  [NumHandoffs];
  entry_vec_t                   target [NumHandoffs];
  logic       [NumHandoffs-1:0] is_load;
  logic       [NumHandoffs-1:0] allocates;
  logic       [NumHandoffs-1:0] ack;

  // Hand-offs are taken in index order. A later one that names the line of an earlier
  // allocation merges into it when both are loads and waits otherwise.
  for (genvar handoff = 0; handoff < NumHandoffs; handoff++) begin : gen_handoff
    line_addr_t line;
    logic       hit;
    logic       sibling_merge;
    logic       sibling_block;
    entry_vec_t sibling_target;
    logic [1:0] alloc_count;
    entry_vec_t free_pick;
    logic       ack_hit;
    logic       ack_alloc;

    assign line             = l1_l1m_miss_i[handoff].line;
    assign is_load[handoff] = (l1_l1m_miss_i[handoff].kind == MissLoad);

    always_comb begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        match[handoff][entry] = busy[entry] && (line_q[entry] == line);
      end
    end

    assign hit = (match[handoff] != '0);

    always_comb begin
      alloc_count    = '0;
      sibling_merge  = 1'b0;
      sibling_block  = 1'b0;
      sibling_target = '0;
      for (int earlier = 0; earlier < int'(handoff); earlier++) begin
        alloc_count += 2'(allocates[earlier]);
        if (allocates[earlier] && (l1_l1m_miss_i[earlier].line == line)) begin
          if (is_load[earlier] && is_load[handoff]) begin
            sibling_merge  = 1'b1;
            sibling_target = alloc[earlier];
          end else begin
            sibling_block = 1'b1;
          end
        end
      end
    end

    always_comb begin
      unique case (alloc_count)
        2'd0:    free_pick = first_free;
        2'd1:    free_pick = second_free;
        default: free_pick = third_free;
      endcase
    end

    assign ack_hit   = is_load[handoff] ? ((match[handoff] & load_ok) != '0) :
                                          (!drain_held && ((match[handoff] & drain_ok) != '0));
    assign ack_alloc = !sibling_block && (free_pick != '0) && (is_load[handoff] || !drain_held);

    assign alloc[handoff]     = free_pick;
    assign allocates[handoff] = l1_l1m_miss_valid_i[handoff] && !hit && !sibling_merge &&
                                ack_alloc;
    assign ack[handoff]       = l1_l1m_miss_valid_i[handoff] &&
                                (hit ? ack_hit : (sibling_merge || ack_alloc));
    assign target[handoff]    = hit           ? match[handoff] :
                                sibling_merge ? sibling_target : free_pick;
  end

  assign l1m_l1_miss_ack_o = ack;

  // Per-entry effect of the hand-offs
  entry_vec_t alloc_now;
  entry_vec_t set_ntx;
  entry_vec_t set_tx;
  entry_vec_t set_drain;
  miss_t      alloc_miss   [Entries];
  logic       drain_tx;
  epoch_t     drain_epoch;

  always_comb begin
    drain_tx    = 1'b0;
    drain_epoch = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      alloc_now[entry]    = 1'b0;
      set_ntx[entry]      = 1'b0;
      set_tx[entry]       = 1'b0;
      set_drain[entry]    = 1'b0;
      alloc_miss[entry]   = l1_l1m_miss_i[0];
      for (int unsigned handoff = 0; handoff < NumHandoffs; handoff++) begin
        if (ack[handoff] && target[handoff][entry]) begin
          if (allocates[handoff]) begin
            alloc_now[entry]  = 1'b1;
            alloc_miss[entry] = l1_l1m_miss_i[handoff];
          end
          if (!is_load[handoff]) begin
            set_drain[entry] = 1'b1;
            drain_tx         = l1_l1m_miss_i[handoff].tx;
            drain_epoch      = l1_l1m_miss_i[handoff].epoch;
          end else if (!l1_l1m_miss_i[handoff].tx) begin
            set_ntx[entry] = 1'b1;
          end else if (current(l1_l1m_miss_i[handoff].epoch, tx_live, tx_state_i.epoch)) begin
            set_tx[entry] = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Request to the L2
  // ===========================================================================

  logic         req_valid_q;
  l1_req_t      req_out_q;
  logic         req_retry_q;
  logic         req_load;
  logic         withdraw;
  entry_vec_t   req_cand;
  entry_vec_t   req_grant;
  entry_idx_t   req_idx;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      req_cand[entry] = (state_q[entry] == EntryPend) && !dying[entry];
    end
  end

  assign req_load = (req_cand != '0) && (!req_valid_q || l2_l1m_req_ready_i);

  // A transactional request still offered when its transaction ends is taken
  // back and handed to its entry in the next cycle, as if the L2 had returned
  // it, so the L2 never has to tell an ended request by its epoch. At a commit
  // no transactional request can be waiting, and one loaded at an abort pulse
  // is already plain.
  assign withdraw = tx_end && req_valid_q && req_out_q.tx && !l2_l1m_req_ready_i;

  bft_rr_arb #(
    .Num (Entries)
  ) u_req_arb (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_i     (req_cand),
    .advance_i (req_load),
    .gnt_o     (req_grant)
  );

  always_comb begin
    req_idx = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (req_grant[entry]) begin
        req_idx = entry_idx_t'(entry);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (l2_l1m_req_ready_i || withdraw) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdrawn_q <= 1'b0;
    end else begin
      withdrawn_q <= withdraw;
    end
  end

  always_ff @(posedge clk_i) begin
    withdrawn_idx_q <= req_out_q.idx;
  end

  always_ff @(posedge clk_i) begin
    if (req_load) begin
      req_out_q.line  <= line_q[req_idx];
      req_out_q.req   <= req_q[req_idx];
      req_out_q.tx    <= live_tx[req_idx];
      req_out_q.epoch <= tx_state_i.epoch;
      req_out_q.idx   <= l1_mshr_idx_t'(req_idx);
      req_retry_q     <= retried_q[req_idx];
    end
  end

  assign l1m_l2_req_valid_o = req_valid_q;
  assign l1m_l2_req_o       = req_out_q;
  assign l1m_apb_retry_o    = req_valid_q && l2_l1m_req_ready_i && req_retry_q;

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
    always_ff @(posedge clk_i) begin
      if (nack_now[entry]) begin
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

    // Stalled from a Nack of live transactional work until the first beat
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        nacked_q[entry] <= 1'b0;
      end else if (nack_now[entry]) begin
        nacked_q[entry] <= live_tx[entry];
      end else begin
        nacked_q[entry] <= nacked_q[entry] && live_tx[entry] && !beat_now[entry];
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
        req_q[entry]  <= alloc_miss[entry].req;
      end
      if (set_drain[entry]) begin
        drain_tx_q[entry] <= drain_tx;
      end
      if (sent_now) begin
        sent_tx_q[entry] <= live_tx[entry];
      end
    end
  end

  // ===========================================================================
  // Load table
  // ===========================================================================

  // One slot per port and load ID, so every load that can be outstanding has a place
  slot_vec_t                   slot_valid_q;
  slot_vec_t                   slot_ready_q;
  slot_vec_t                   slot_dead_q;
  l1_mshr_idx_t [Slots-1:0]    slot_entry_q;
  logic [WordIdxWidth-1:0]     slot_word_q  [Slots];
  logic                        slot_tx_q    [Slots];
  word_t                       slot_data_q  [Slots];
  byte_mask_t                  slot_mask_q  [Slots];

  slot_vec_t  slot_offer;
  slot_vec_t  slot_write;
  slot_vec_t  slot_answer;
  miss_t      slot_miss    [Slots];
  l1_mshr_idx_t slot_target [Slots];

  function automatic l1_mshr_idx_t encode_entry(entry_vec_t onehot);
    l1_mshr_idx_t index;
    index = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (onehot[entry]) begin
        index = l1_mshr_idx_t'(entry);
      end
    end
    return index;
  endfunction

  function automatic slot_idx_t slot_of(logic port, load_id_t id);
    load_id_t low;
    low = id & load_id_t'(LoadIds - 1);
    return (port ? slot_idx_t'(LoadIds) : '0) + slot_idx_t'(low);
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      slot_offer[slot]  = 1'b0;
      slot_write[slot]  = 1'b0;
      slot_miss[slot]   = l1_l1m_miss_i[0];
      slot_target[slot] = '0;
      for (int unsigned handoff = 0; handoff < NumHandoffs; handoff++) begin
        if (l1_l1m_miss_valid_i[handoff] && is_load[handoff] &&
            (slot_of(l1_l1m_miss_i[handoff].port, l1_l1m_miss_i[handoff].id) ==
             slot_idx_t'(slot))) begin
          slot_offer[slot]  = 1'b1;
          slot_write[slot]  = ack[handoff];
          slot_miss[slot]   = l1_l1m_miss_i[handoff];
          slot_target[slot] = encode_entry(target[handoff]);
        end
      end
    end
  end

  // Fill word of each slot's entry and beat
  localparam int unsigned WordsPerBeat = BeatWidth / WordWidth;

  word_t fill_word [WordsPerBeat];
  word_t beat_word [Slots];
  logic  slot_beat [Slots];

  always_comb begin
    for (int unsigned word = 0; word < WordsPerBeat; word++) begin
      fill_word[word] = l2_l1_fill_i.data[word*WordWidth +: WordWidth];
    end
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      beat_word[slot] = fill_word[slot_word_q[slot][1:0]];
      slot_beat[slot] = l2_l1_fill_fire_i && slot_valid_q[slot] && !slot_ready_q[slot] &&
                        (l2_l1_fill_i.idx == slot_entry_q[slot]) &&
                        (l2_l1_fill_i.beat == slot_word_q[slot][WordIdxWidth-1]);
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    logic released;

    always_comb begin
      released = 1'b0;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (release_now[entry] && (slot_entry_q[slot] == l1_mshr_idx_t'(entry))) begin
          released = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[slot] <= 1'b0;
        slot_ready_q[slot] <= 1'b0;
        slot_dead_q[slot]  <= 1'b0;
      end else if (slot_write[slot]) begin
        slot_valid_q[slot] <= 1'b1;
        slot_ready_q[slot] <= 1'b0;
        slot_dead_q[slot]  <= slot_miss[slot].tx &&
                              (!current(slot_miss[slot].epoch, tx_live, tx_state_i.epoch) ||
                               tx_end);
      end else begin
        if (slot_answer[slot]) begin
          slot_valid_q[slot] <= 1'b0;
          slot_ready_q[slot] <= 1'b0;
        end else if (slot_valid_q[slot] && released) begin
          slot_ready_q[slot] <= 1'b1;
        end
        if (tx_end && slot_tx_q[slot]) begin
          slot_dead_q[slot] <= 1'b1;
        end
      end
    end

    // The fields load on every offer, acknowledged or not, to keep the abort and the
    // merge decision off the enable of the data flops. An offered slot is always free.
    always_ff @(posedge clk_i) begin
      if (slot_offer[slot]) begin
        slot_entry_q[slot] <= slot_target[slot];
        slot_word_q[slot]  <= slot_miss[slot].word;
        slot_tx_q[slot]    <= slot_miss[slot].tx;
        slot_data_q[slot]  <= slot_miss[slot].fwd_data;
        slot_mask_q[slot]  <= slot_miss[slot].fwd_mask;
      end else if (slot_beat[slot]) begin
        // Forwarded bytes win over the fill
        for (int unsigned lane = 0; lane < ByteMaskWidth; lane++) begin
          if (!slot_mask_q[slot][lane]) begin
            slot_data_q[slot][lane*8 +: 8] <= beat_word[slot][lane*8 +: 8];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Load answers
  // ===========================================================================

  logic    [NumLoadPorts-1:0] ans_valid_q;
  ld_rsp_t                    ans_q [NumLoadPorts];
  logic    [NumLoadPorts-1:0] ans_live_q;
  logic    [NumLoadPorts-1:0] ans_ended_q;

  for (genvar port = 0; port < NumLoadPorts; port++) begin : gen_answer
    logic [LoadIds-1:0] cand;
    logic [LoadIds-1:0] grant;
    logic               load;
    logic [IdWidth-1:0] pick_id;
    slot_idx_t          pick;

    always_comb begin
      for (int unsigned id = 0; id < LoadIds; id++) begin
        cand[id] = slot_valid_q[port*LoadIds+id] && slot_ready_q[port*LoadIds+id];
      end
    end

    assign load = (cand != '0) && (!ans_valid_q[port] || l1_l1m_ans_ready_i[port]);

    bft_rr_arb #(
      .Num (LoadIds)
    ) u_ans_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .req_i     (cand),
      .advance_i (load),
      .gnt_o     (grant)
    );

    always_comb begin
      pick_id = '0;
      for (int unsigned id = 0; id < LoadIds; id++) begin
        if (grant[id]) begin
          pick_id = IdWidth'(id);
        end
      end
    end

    assign pick = slot_idx_t'(port * LoadIds) + slot_idx_t'(pick_id);

    assign slot_answer[port*LoadIds +: LoadIds] = load ? grant : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ans_valid_q[port] <= 1'b0;
      end else if (load) begin
        ans_valid_q[port] <= 1'b1;
      end else if (l1_l1m_ans_ready_i[port]) begin
        ans_valid_q[port] <= 1'b0;
      end
    end

    // A transactional load of an ended transaction is answered ABORTED with zero data.
    // One taken while no transaction was live stays ABORTED even if a new transaction
    // has since begun under the same epoch number.
    always_ff @(posedge clk_i) begin
      if (load) begin
        ans_q[port].id <= load_id_t'(pick_id);
        if (slot_dead_q[pick] || (slot_tx_q[pick] && !tx_live)) begin
          ans_q[port].status <= LdAborted;
          ans_q[port].data   <= '0;
        end else begin
          ans_q[port].status <= LdOk;
          ans_q[port].data   <= slot_data_q[pick];
        end
      end
    end

    // A transactional answer given as LdOk is held stable, so the end of its
    // transaction while it waits, or in the cycle it is taken, is flagged beside
    // it and the L1 pipeline answers it LdAborted.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ans_live_q[port]  <= 1'b0;
        ans_ended_q[port] <= 1'b0;
      end else if (load) begin
        ans_live_q[port]  <= slot_tx_q[pick] && !slot_dead_q[pick] && tx_live;
        ans_ended_q[port] <= 1'b0;
      end else if (ans_valid_q[port] && tx_end) begin
        ans_ended_q[port] <= 1'b1;
      end
    end

    assign l1m_l1_ans_valid_o[port] = ans_valid_q[port];
    assign l1m_l1_ans_o[port]       = ans_q[port];
    assign l1m_l1_ans_ended_o[port] = ans_valid_q[port] && ans_live_q[port] &&
                                      (ans_ended_q[port] || tx_end);
  end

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
