// =============================================================================
// bft_l1_ldq.sv : four-entry load queue of one load port
// =============================================================================

module bft_l1_ldq
  import bft_pkg::*;
  import bft_l1_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 init_done_i,
  input  logic                                 tx_active_i,
  input  epoch_t                               tx_epoch_i,

  // Core load port
  input  logic                                 core_l1_ld_valid_i,
  output logic                                 l1_core_ld_ready_o,
  input  ld_req_t                              core_l1_ld_i,

  // Store buffer pointers
  input  sb_ptr_t                              sb_l1_tail_i,
  input  sb_ptr_t                              sb_l1_head_i,

  // Candidates for the scheduler, the incoming load last
  output logic        [LoadCands-1:0]                cand_valid_o,
  output load_entry_t [LoadCands-1:0]                cand_entry_o,
  output logic        [LoadCands-1:0][LoadCands-1:0] cand_older_o,

  // Issue of one candidate
  input  logic                                 issue_valid_i,
  input  logic        [LoadCands-1:0]          issue_onehot_i,
  output load_slot_t                           issue_slot_o,
  output load_entry_t                          issue_entry_o,

  // Outcome in stage L1
  input  logic                                 retire_valid_i,
  input  load_slot_t                           retire_slot_i,
  input  logic                                 replay_valid_i,
  input  load_slot_t                           replay_slot_i
);

  localparam int unsigned Incoming = LoadQueueDepth;

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic        [LoadQueueDepth-1:0]                     valid_q;
  logic        [LoadQueueDepth-1:0]                     in_flight_q;
  load_entry_t [LoadQueueDepth-1:0]                     entry_q;
  // Entry j was accepted before entry i
  logic        [LoadQueueDepth-1:0][LoadQueueDepth-1:0] older_q;

  logic        accept;
  load_slot_t  alloc_slot;
  load_entry_t incoming;

  assign l1_core_ld_ready_o = init_done_i && !(&valid_q);
  assign accept             = core_l1_ld_valid_i && l1_core_ld_ready_o;

  always_comb begin
    alloc_slot = '0;
    for (int unsigned slot = LoadQueueDepth; slot > 0; slot--) begin
      if (!valid_q[slot-1]) begin
        alloc_slot = load_slot_t'(slot - 1);
      end
    end
  end

  always_comb begin
    incoming          = '0;
    incoming.req      = core_l1_ld_i;
    incoming.tx_live  = core_l1_ld_i.tx && tx_active_i;
    incoming.epoch    = tx_epoch_i;
    incoming.tail     = sb_l1_tail_i;
    incoming.no_older = (sb_l1_head_i == sb_l1_tail_i);
  end

  // ===========================================================================
  // Candidates
  // ===========================================================================

  always_comb begin
    cand_older_o = '0;
    for (int unsigned slot = 0; slot < LoadQueueDepth; slot++) begin
      cand_valid_o[slot] = valid_q[slot] && !in_flight_q[slot];
      cand_entry_o[slot] = entry_q[slot];
      for (int unsigned other = 0; other < LoadQueueDepth; other++) begin
        cand_older_o[slot][other] = older_q[slot][other] && valid_q[other];
      end
      cand_older_o[Incoming][slot] = valid_q[slot];
    end
    cand_valid_o[Incoming] = accept;
    cand_entry_o[Incoming] = incoming;
  end

  always_comb begin
    issue_slot_o  = alloc_slot;
    issue_entry_o = incoming;
    for (int unsigned slot = 0; slot < LoadQueueDepth; slot++) begin
      if (issue_onehot_i[slot]) begin
        issue_slot_o  = load_slot_t'(slot);
        issue_entry_o = entry_q[slot];
      end
    end
  end

  // ===========================================================================
  // Entry update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      in_flight_q <= '0;
      older_q     <= '0;
    end else begin
      if (retire_valid_i) begin
        valid_q[retire_slot_i]     <= 1'b0;
        in_flight_q[retire_slot_i] <= 1'b0;
      end
      if (replay_valid_i) begin
        in_flight_q[replay_slot_i] <= 1'b0;
      end
      for (int unsigned slot = 0; slot < LoadQueueDepth; slot++) begin
        if (issue_valid_i && issue_onehot_i[slot]) begin
          in_flight_q[slot] <= 1'b1;
        end
      end
      if (accept) begin
        for (int unsigned slot = 0; slot < LoadQueueDepth; slot++) begin
          older_q[slot][alloc_slot] <= 1'b0;
        end
        valid_q[alloc_slot]     <= 1'b1;
        in_flight_q[alloc_slot] <= issue_valid_i && issue_onehot_i[Incoming];
        older_q[alloc_slot]     <= valid_q;
      end
    end
  end

  // Payload and the store-buffer drain watch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < LoadQueueDepth; slot++) begin
        if (accept && (alloc_slot == load_slot_t'(slot))) begin
          entry_q[slot] <= incoming;
        end else if (valid_q[slot] && (sb_l1_head_i == entry_q[slot].tail)) begin
          entry_q[slot].no_older <= 1'b1;
        end
      end
    end
  end

endmodule
