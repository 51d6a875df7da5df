// =============================================================================
// bft_l2_pipe_chk.sv : assertions for the L2 pipeline
// =============================================================================

module bft_l2_pipe_chk
  import bft_pkg::*;
  import bft_l2_pkg::*;
#(
  parameter int unsigned L2Sets = L2SetsFull,
  localparam int unsigned EntryWidth = LineAddrWidth - $clog2(L2Sets) + 6
) (
  input logic        clk_i,
  input logic        rst_ni,
  input logic        init_done_o,
  input tx_state_t   tx_state_i,

  input logic        l2_l1m_req_ready_o,
  input logic        l2_sb_own_ready_o,
  input logic        l2_l1_victim_ready_o,
  input logic        l1_l2_victim_valid_i,
  input victim_t     l1_l2_victim_i,
  input logic        l1_l2_push_valid_i,
  input logic        sb_l2_own_valid_i,
  input own_req_t    sb_l2_own_i,
  input logic        l2_l1_push_ready_o,
  input logic        l2_l1_push_rsp_valid_o,
  input logic        l2p_l2m_fill_ready_o,
  input logic        l2p_snp_pass_ready_o,

  input logic        l2_l1_fill_valid_o,
  input logic        l1_l2_fill_ready_i,
  input fill_t       l2_l1_fill_o,
  input logic        l2p_l2m_alloc_valid_o,
  input logic        l2m_l2p_alloc_ready_i,
  input logic        l2p_l2m_wb_valid_o,
  input logic        l2m_l2p_wb_ready_i,
  input wb_req_t     l2p_l2m_wb_o,
  input logic        l2p_snp_evict_valid_o,
  input logic        snp_l2p_evict_ready_i,
  input line_addr_t  l2p_snp_evict_o,

  input logic        p1_valid_q,
  input logic        p2_valid_q,
  input l2_op_e      p1_op_q,
  input line_addr_t  p1_line_q,
  input line_addr_t  p2_line_q,
  input logic        mark_tracked,
  input logic        fq_alloc,
  input logic [$clog2(FillQueueDepth+1)-1:0] fq_free,
  input busy_mark_t [FillMarks-1:0]          fq_busy,
  input logic        p0_fire,
  input logic [5:0]  grant,
  input logic        l2m_l2p_fill_valid_i,
  input logic        fill_wait_q,
  input logic        fq_credit,
  input logic        req_cand_valid,
  input line_addr_t  req_cand_line,
  input logic        wb_busy_q,
  input line_addr_t  wb_line_q,
  input l2_op_e      p0_op,
  input line_addr_t  p0_line,
  input l2_op_e      p2_op_q,
  input logic        p2_hit_q,
  input victim_kind_e p2_victim_kind_q,
  input l2_fill_t    l2m_l2p_fill_i,
  input logic        want_alloc,
  input logic [L2MshrEntries-1:0]    l2m_l2p_fill_wait_i,
  input line_addr_t [L2MshrEntries-1:0] l2m_l2p_fill_line_i,
  input l2_alloc_t   alloc,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the state of the victim entry and the line and kind of a pass are checked
  input logic [EntryWidth-1:0] victim_entry,
  input snp_pass_t   snp_l2p_pass_i
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SetWidth = $clog2(L2Sets);

  // ===========================================================================
  // Sweep
  // ===========================================================================

  closed_during_sweep : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !init_done_o |-> !(l2_l1m_req_ready_o || l2_sb_own_ready_o || l2_l1_victim_ready_o
                       || l2_l1_push_ready_o || l2p_l2m_fill_ready_o || l2p_snp_pass_ready_o
                       || l2_l1_fill_valid_o || l2p_l2m_alloc_valid_o || l2p_l2m_wb_valid_o));

  // ===========================================================================
  // Output handshakes
  // ===========================================================================

  // A held beat keeps its payload, except that a snoop may cancel its fill
  fill_t fill_offer_q;

  always_ff @(posedge clk_i) begin
    fill_offer_q <= l2_l1_fill_o;
  end

  fill_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2_l1_fill_valid_o && !l1_l2_fill_ready_i |=> l2_l1_fill_valid_o
      && ({l2_l1_fill_o[$bits(fill_t)-1:$bits(beat_t)+1], l2_l1_fill_o.data}
          == {fill_offer_q[$bits(fill_t)-1:$bits(beat_t)+1], fill_offer_q.data})
      && (l2_l1_fill_o.cancel || !fill_offer_q.cancel));

  wb_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2p_l2m_wb_valid_o && !l2m_l2p_wb_ready_i |=> l2p_l2m_wb_valid_o && $stable(l2p_l2m_wb_o));

  evict_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2p_snp_evict_valid_o && !snp_l2p_evict_ready_i
    |=> l2p_snp_evict_valid_o && $stable(l2p_snp_evict_o));

  // The allocation is offered only in a cycle the MSHRs can take it
  alloc_with_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2p_l2m_alloc_valid_o |-> l2m_l2p_alloc_ready_i);

  // A push is answered in the cycle it is taken, also when it is refused
  push_answered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2_l1_push_ready_o |-> l2_l1_push_rsp_valid_o);

  victim_taken_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2_l1_victim_ready_o |-> l1_l2_victim_valid_i);

  // ===========================================================================
  // Fill beats to the L1
  // ===========================================================================

  logic       beat_open_q;
  fill_t      beat_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_open_q  <= 1'b0;
      beat_first_q <= '0;
    end else if (l2_l1_fill_valid_o && l1_l2_fill_ready_i) begin
      beat_open_q  <= !l2_l1_fill_o.beat;
      beat_first_q <= l2_l1_fill_o;
    end
  end

  fill_beats_paired : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2_l1_fill_valid_o |-> (l2_l1_fill_o.beat == beat_open_q)
                        && (!beat_open_q || ((l2_l1_fill_o.idx == beat_first_q.idx)
                                             && (l2_l1_fill_o.line == beat_first_q.line))));

  fill_queue_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fq_alloc |-> fq_free != '0);

  // ===========================================================================
  // Order point and tracked bits
  // ===========================================================================

  // Two operations on one set are never in flight between read and write
  one_update_per_set : assert property (@(posedge clk_i) disable iff (!rst_ni)
    p1_valid_q && p2_valid_q |-> p1_line_q[SetWidth-1:0] != p2_line_q[SetWidth-1:0]);

  // Only another line issues beside a snoop pass of its set in P2
  issue_beside_snoop : assert property (@(posedge clk_i) disable iff (!rst_ni)
    p0_fire && p2_valid_q && (p0_line[SetWidth-1:0] == p2_line_q[SetWidth-1:0])
    |-> (p2_op_q == OpSnoop) && (p0_line != p2_line_q));

  // A snoop lookup never passes an L1 fill of its line that P2 has decided,
  // other than a permission fill that is queued or sent
  logic fill_of_line;

  always_comb begin
    fill_of_line = (p1_valid_q && (p1_line_q == snp_l2p_pass_i.line))
                || (p2_valid_q && (p2_line_q == snp_l2p_pass_i.line));
    for (int mark = 0; mark < FillMarks; mark++) begin
      fill_of_line |= fq_busy[mark].valid && !fq_busy[mark].permission
                   && (fq_busy[mark].line == snp_l2p_pass_i.line);
    end
  end

  snoop_behind_fill : assert property (@(posedge clk_i) disable iff (!rst_ni)
    p0_fire && (p0_op == OpSnoop) && (snp_l2p_pass_i.op == SnpPassLookup) |-> !fill_of_line);

  // ===========================================================================
  // Fills, L1 victims, pushes and L1 requests behind snoop passes
  // ===========================================================================

  // Lookups are held once StarvePasses snoop passes have gone past a waiting
  // candidate, and then only the updates of the snoop entries pass. One more
  // lookup can go in the first cycle of a wait that resumes after a gap.
  localparam int unsigned StarveBound = StarvePasses + SnpEntries + 1;

  logic [5:0] op_in_pipe;
  logic       fill_waiting;
  logic       victim_waiting;
  logic       push_waiting;
  logic       req_waiting;
  logic       own_waiting;
  logic [7:0] fill_passes_q;
  logic [7:0] victim_passes_q;
  logic [7:0] push_passes_q;
  logic [7:0] req_passes_q;
  logic [7:0] own_passes_q;

  // A victim, push or ownership request stays valid until it leaves P2
  always_comb begin
    op_in_pipe = '0;
    if (p1_valid_q) begin
      op_in_pipe[p1_op_q] = 1'b1;
    end
    if (p2_valid_q) begin
      op_in_pipe[p2_op_q] = 1'b1;
    end
  end

  assign fill_waiting   = l2m_l2p_fill_valid_i && !fill_wait_q && fq_credit && !grant[OpFill];
  assign victim_waiting = l1_l2_victim_valid_i && !grant[OpVictim] && !op_in_pipe[OpVictim];
  assign push_waiting   = l1_l2_push_valid_i && !grant[OpPush] && !op_in_pipe[OpPush];
  assign req_waiting    = req_cand_valid && fq_credit && !grant[OpReq]
                       && !(wb_busy_q && (wb_line_q == req_cand_line));
  assign own_waiting    = sb_l2_own_valid_i && !grant[OpOwn] && !op_in_pipe[OpOwn]
                       && !(wb_busy_q && (wb_line_q == sb_l2_own_i.line));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_passes_q   <= '0;
      victim_passes_q <= '0;
      push_passes_q   <= '0;
      req_passes_q    <= '0;
      own_passes_q    <= '0;
    end else begin
      fill_passes_q   <= !fill_waiting ? '0 : fill_passes_q + 8'(grant[OpSnoop]);
      victim_passes_q <= !victim_waiting ? '0 : victim_passes_q + 8'(grant[OpSnoop]);
      push_passes_q   <= !push_waiting ? '0 : push_passes_q + 8'(grant[OpSnoop]);
      req_passes_q    <= !req_waiting ? '0 : req_passes_q + 8'(grant[OpSnoop]);
      own_passes_q    <= !own_waiting ? '0 : own_passes_q + 8'(grant[OpSnoop]);
    end
  end

  fill_starve_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_passes_q <= 8'(StarveBound));

  victim_starve_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
    victim_passes_q <= 8'(StarveBound));

  push_starve_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_passes_q <= 8'(StarveBound));

  req_starve_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_passes_q <= 8'(StarveBound));

  own_starve_bounded : assert property (@(posedge clk_i) disable iff (!rst_ni)
    own_passes_q <= 8'(StarveBound));

  // ===========================================================================
  // Ways and writeback entries of new lines
  // ===========================================================================

  logic  p2_fill;
  mesi_e victim_state;

  assign p2_fill      = p2_valid_q && (p2_op_q == OpFill);
  assign victim_state = mesi_e'(victim_entry[5:4]);

  // A claimed fill finds the free way pinned for it
  claimed_fill_finds_way : assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2_fill && l2m_l2p_fill_i.claim |-> !p2_hit_q && (p2_victim_kind_q == VictimFree));

  // The fill register never waits for a writeback entry, which would need a PutAck
  fill_never_waits_for_writeback : assert property (@(posedge clk_i) disable iff (!rst_ni)
    p2_fill && (l2m_l2p_fill_i.kind == L2FillData) && !p2_hit_q
    && (p2_victim_kind_q == VictimClean) && (victim_state inside {MesiE, MesiM})
    |-> l2m_l2p_wb_ready_i && !l2m_l2p_fill_i.claim);

  // Every new line either claims a way or reserves a writeback entry
  alloc_claim_or_reserve : assert property (@(posedge clk_i) disable iff (!rst_ni)
    want_alloc |-> (alloc.req == ReqUpgrade) ? !alloc.claim && !alloc.reserve
                                             : (alloc.claim != alloc.reserve));

  // No free way is pinned while a fill of the set waits to enter the L2,
  // held for the pipeline or queued in the L2 MSHRs
  logic fill_of_set_waiting;

  always_comb begin
    fill_of_set_waiting = l2m_l2p_fill_valid_i
                       && (l2m_l2p_fill_i.line[SetWidth-1:0] == p2_line_q[SetWidth-1:0]);
    for (int entry = 0; entry < L2MshrEntries; entry++) begin
      fill_of_set_waiting |= l2m_l2p_fill_wait_i[entry]
                          && (l2m_l2p_fill_line_i[entry][SetWidth-1:0]
                              == p2_line_q[SetWidth-1:0]);
    end
  end

  claim_without_waiting_fill : assert property (@(posedge clk_i) disable iff (!rst_ni)
    want_alloc && alloc.claim |-> !fill_of_set_waiting);

  tracked_current_epoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_tracked |-> tx_state_i.active && l1_l2_victim_i.read_set
                  && (l1_l2_victim_i.epoch == tx_state_i.epoch));

endmodule

bind bft_l2_pipe bft_l2_pipe_chk #(
  .L2Sets (L2Sets)
) u_l2_pipe_chk (
  .*
);
