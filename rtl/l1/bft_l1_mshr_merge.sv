// =============================================================================
// bft_l1_mshr_merge.sv : L1 miss hand-off, merge and allocation
// =============================================================================

module bft_l1_mshr_merge
  import bft_pkg::*;
  import bft_l1_mshr_pkg::*;
#(
  parameter  int unsigned Entries     = L1MshrEntries,
  localparam int unsigned NumHandoffs = 3
) (
  // Only the epoch is compared here
  /* verilator lint_off UNUSEDSIGNAL */
  input  tx_state_t                     tx_state_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          tx_live_i,

  // Miss hand-off from the L1 pipelines
  input  logic     [NumHandoffs-1:0]    l1_l1m_miss_valid_i,
  input  miss_t    [NumHandoffs-1:0]    l1_l1m_miss_i,

  // Entry conditions
  input  logic     [Entries-1:0]        busy_i,
  input  logic     [Entries-1:0]        free_vec_i,
  input  line_addr_t [Entries-1:0]      line_i,
  input  logic     [Entries-1:0]        load_ok_i,
  input  logic     [Entries-1:0]        drain_ok_i,
  input  logic                          drain_held_i,
  input  logic                          drain_kept_i,

  // Decision of each hand-off
  output logic     [NumHandoffs-1:0]    is_load_o,
  output logic     [NumHandoffs-1:0]    ack_o,
  output logic     [Entries-1:0]        target_o [NumHandoffs],
  output logic                          drain_starved_o,

  // Effect on each entry
  output logic     [Entries-1:0]        alloc_now_o,
  output logic     [Entries-1:0]        set_ntx_o,
  output logic     [Entries-1:0]        set_tx_o,
  output logic     [Entries-1:0]        set_drain_o,
  output miss_t                         alloc_miss_o [Entries],
  output logic                          drain_tx_o,
  output epoch_t                        drain_epoch_o
);

  typedef logic [Entries-1:0] entry_vec_t;

  // ===========================================================================
  // Free entry picks
  // ===========================================================================

  entry_vec_t first_free;
  entry_vec_t second_free;
  entry_vec_t third_free;

  bft_fp_arb #(
    .Num (Entries)
  ) u_first_free (
    .req_i (free_vec_i),
    .gnt_o (first_free)
  );

  bft_fp_arb #(
    .Num (Entries)
  ) u_second_free (
    .req_i (free_vec_i & ~first_free),
    .gnt_o (second_free)
  );

  bft_fp_arb #(
    .Num (Entries)
  ) u_third_free (
    .req_i (free_vec_i & ~first_free & ~second_free),
    .gnt_o (third_free)
  );

  // ===========================================================================
  // Hand-off decisions
  // ===========================================================================

  entry_vec_t                   match  [NumHandoffs];
  entry_vec_t                   alloc  [NumHandoffs];
  entry_vec_t                   target [NumHandoffs];
  logic       [NumHandoffs-1:0] is_load;
  logic       [NumHandoffs-1:0] allocates;
  logic       [NumHandoffs-1:0] ack;

  // Hand-offs are taken in index order. A later one that names the line of an earlier
  // allocation merges into it when both are loads and waits otherwise. While an entry is
  // kept for a drain, load misses join existing entries only, so the drain takes the next
  // entry to free instead of losing it to loads that come back sooner.
  logic starved;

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
        match[handoff][entry] = busy_i[entry] && (line_i[entry] == line);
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

    assign ack_hit   = is_load[handoff] ? ((match[handoff] & load_ok_i) != '0) :
                                          (!drain_held_i && ((match[handoff] & drain_ok_i) != '0));
    assign ack_alloc = !sibling_block && (free_pick != '0) &&
                       (is_load[handoff] ? !drain_kept_i : !drain_held_i);

    assign alloc[handoff]     = free_pick;
    assign allocates[handoff] = l1_l1m_miss_valid_i[handoff] && !hit && !sibling_merge &&
                                ack_alloc;
    assign ack[handoff]       = l1_l1m_miss_valid_i[handoff] &&
                                (hit ? ack_hit : (sibling_merge || ack_alloc));
    assign target[handoff]    = hit           ? match[handoff] :
                                sibling_merge ? sibling_target : free_pick;

    if (handoff == NumHandoffs - 1) begin : gen_starved
      assign starved = l1_l1m_miss_valid_i[handoff] && !hit && !sibling_block && !drain_held_i &&
                       (free_pick == '0);
    end
  end

  // ===========================================================================
  // Per-entry effect of the hand-offs
  // ===========================================================================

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
          end else if (current(l1_l1m_miss_i[handoff].epoch, tx_live_i, tx_state_i.epoch)) begin
            set_tx[entry] = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign is_load_o       = is_load;
  assign ack_o           = ack;
  assign target_o        = target;
  assign drain_starved_o = starved;
  assign alloc_now_o     = alloc_now;
  assign set_ntx_o       = set_ntx;
  assign set_tx_o        = set_tx;
  assign set_drain_o     = set_drain;
  assign alloc_miss_o    = alloc_miss;
  assign drain_tx_o      = drain_tx;
  assign drain_epoch_o   = drain_epoch;

endmodule
