// =============================================================================
// bft_l2_pipe.sv : inclusive L2 tags, state, data and update pipeline
// =============================================================================

module bft_l2_pipe
  import bft_pkg::*;
  import bft_l2_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull,
  parameter int unsigned L2Sets = L2SetsFull
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  output logic                        init_done_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the active flag and the epoch are needed here
  input  tx_state_t                   tx_state_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  gang_t                       ac_gang_i,

  // L1 MSHR requests
  input  logic                        l1m_l2_req_valid_i,
  output logic                        l2_l1m_req_ready_o,
  input  l1_req_t                     l1m_l2_req_i,

  // Ownership requests from the store buffer
  input  logic                        sb_l2_own_valid_i,
  output logic                        l2_sb_own_ready_o,
  input  own_req_t                    sb_l2_own_i,
  output logic                        l2_sb_own_done_valid_o,
  output line_addr_t                  l2_sb_own_done_o,

  // L1 victims
  input  logic                        l1_l2_victim_valid_i,
  output logic                        l2_l1_victim_ready_o,
  input  victim_t                     l1_l2_victim_i,

  // Clean-copy push
  input  logic                        l1_l2_push_valid_i,
  output logic                        l2_l1_push_ready_o,
  input  push_t                       l1_l2_push_i,
  output logic                        l2_l1_push_rsp_valid_o,
  output push_rsp_t                   l2_l1_push_rsp_o,

  // Fills to the L1
  output logic                        l2_l1_fill_valid_o,
  input  logic                        l1_l2_fill_ready_i,
  output fill_t                       l2_l1_fill_o,
  input  logic                        l1_l2_installed_i,
  input  logic [L1MshrEntries-1:0]    l1m_l2_tx_read_i,

  // Nack for an L1 MSHR entry
  output logic                        l2_l1m_nack_valid_o,
  output l1_mshr_idx_t                l2_l1m_nack_o,

  // L1 MSHR request sent to the fabric, or handed back after its transaction ended
  output logic                        l2_l1m_sent_valid_o,
  output l1_mshr_idx_t                l2_l1m_sent_o,
  output logic                        l2_l1m_cancel_valid_o,
  output l1_mshr_idx_t                l2_l1m_cancel_o,

  // L2 MSHRs
  output logic                        l2p_l2m_alloc_valid_o,
  input  logic                        l2m_l2p_alloc_ready_i,
  output l2_alloc_t                   l2p_l2m_alloc_o,
  output line_addr_t                  l2p_l2m_match_line_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // A request may allocate while its line waits in the writeback buffer
  input  l2m_match_t                  l2m_l2p_match_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [L2MshrEntries-1:0]    l2m_l2p_fill_wait_i,
  input  line_addr_t [L2MshrEntries-1:0] l2m_l2p_fill_line_i,
  input  logic                        l2m_l2p_fill_valid_i,
  output logic                        l2p_l2m_fill_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // The transactional flag and epoch of a fill matter to the L1 MSHR only
  input  l2_fill_t                    l2m_l2p_fill_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                        l2p_l2m_fill_done_valid_o,
  output l2_mshr_idx_t                l2p_l2m_fill_done_o,
  output logic                        l2p_l2m_wb_valid_o,
  input  logic                        l2m_l2p_wb_ready_i,
  output wb_req_t                     l2p_l2m_wb_o,

  // Tracked or set-bit line chosen as victim
  output logic                        l2_ac_capacity_o,

  // Snoop handler passes and line locks
  input  logic                        snp_l2p_pass_valid_i,
  output logic                        l2p_snp_pass_ready_o,
  input  snp_pass_t                   snp_l2p_pass_i,
  output logic                        l2p_snp_hold_o,
  output logic                        l2p_snp_hold_soon_o,
  input  line_mark_t [SnpEntries-1:0] snp_l2p_lock_i,
  input  logic                        snp_l2p_arrive_valid_i,
  input  line_addr_t                  snp_l2p_arrive_line_i,
  input  logic [SnpEntries-1:0]       snp_l2p_lookup_wait_i,
  output logic                        l2p_snp_arrive_late_o,
  output logic                        l2p_snp_look_valid_o,
  output snp_look_t                   l2p_snp_look_o,
  output logic [1:0]                  l2p_snp_beat_valid_o,
  output snp_beat_t [1:0]             l2p_snp_beat_o,
  output busy_mark_t [BusyLines-1:0]  l2p_snp_busy_o,
  input  logic                        snp_l2p_cancel_valid_i,
  input  line_addr_t                  snp_l2p_cancel_line_i,

  // Inclusion victim probes through the snoop handler
  output logic                        l2p_snp_evict_valid_o,
  input  logic                        snp_l2p_evict_ready_i,
  output line_addr_t                  l2p_snp_evict_o,
  input  logic                        snp_l2p_evict_done_i,
  input  logic                        snp_l2p_capacity_i
);

  // ===========================================================================
  // Sizes and types
  // ===========================================================================

  localparam int unsigned SetWidth      = $clog2(L2Sets);
  localparam int unsigned TagWidth      = LineAddrWidth - SetWidth;
  localparam int unsigned FqPtrWidth    = $clog2(FillQueueDepth);
  localparam int unsigned FqCountWidth  = $clog2(FillQueueDepth + 1);

  typedef logic [SetWidth-1:0]      set_t;
  typedef logic [TagWidth-1:0]      tag_t;

  typedef struct packed {
    tag_t  tag;
    mesi_e state;
    logic  kept;
    logic  hint;
    logic  tracked;
    logic  inflight;
  } way_entry_t;

  typedef way_entry_t [L2Ways-1:0] set_entry_t;

  // Every line of an L2 set maps to one L1 set
  if (L1Sets > L2Sets) begin : gen_size_check
    $error("L1Sets must not exceed L2Sets");
  end

  localparam int unsigned NumOps = 6;

  /* verilator lint_off UNUSEDSIGNAL */
  // The helper takes the set field of the line
  function automatic set_t set_of(line_addr_t line);
    return line[SetWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  logic       p1_valid_q;
  l2_op_e        p1_op_q;
  line_addr_t p1_line_q;
  snp_pass_t  p1_pass_q;
  line_data_t p1_pass_data_q;

  logic       p2_valid_q;
  l2_op_e        p2_op_q;
  line_addr_t p2_line_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The line travels in p2_line_q and the data in p2_pass_data_q
  snp_pass_t  p2_pass_q;
  /* verilator lint_on UNUSEDSIGNAL */
  line_data_t p2_pass_data_q;
  snp_pass_t  p2_pass;
  set_entry_t p2_entries_q;
  logic       p2_hit_q;
  l2_way_t    p2_way_q;
  logic       p2_counted_q;
  logic       p2_current_q;
  victim_kind_e p2_victim_kind_q;
  l2_way_t    p2_victim_way_q;
  logic       p2_fill_pending_q;
  logic       p2_fill_read_q;
  logic       p2_fill_write_q;

  // ===========================================================================
  // Shared state
  // ===========================================================================

  logic                  init_done_q;
  logic                  fill_wait_q;
  logic                  capacity_q;
  logic                  evict_valid_q;
  line_addr_t            evict_line_q;
  logic                  wb_busy_q;
  line_addr_t            wb_line_q;
  logic                  gang_clear;

  logic [FqPtrWidth-1:0]    fq_alloc_ptr;
  busy_mark_t [FillMarks-1:0] fq_busy;
  logic [FillMarks-1:0]     fq_busy_read;
  logic [FillMarks-1:0]     fq_busy_write;
  logic [FqCountWidth-1:0]  fq_free;

  assign gang_clear = ac_gang_i.commit_clear || ac_gang_i.abort_clear;

  // ===========================================================================
  // L1 MSHR request buffer
  // ===========================================================================

  localparam int unsigned ReqBufDepth    = 4;
  localparam int unsigned ReqIdxWidth    = $clog2(ReqBufDepth);

  logic                   req_cand_valid;
  line_addr_t             req_cand_line;
  logic [ReqIdxWidth-1:0] req_cand_idx;
  logic [ReqIdxWidth-1:0] p1_req_idx_q;
  logic [ReqIdxWidth-1:0] p2_req_idx_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The line travels in p2_line_q
  l1_req_t                p2_req;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   p2_req_live;
  logic                   req_done;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the request buffer takes its grant from here
  logic [NumOps-1:0]      grant;
  /* verilator lint_on UNUSEDSIGNAL */

  bft_l2_req_buf #(
    .Depth (ReqBufDepth)
  ) u_req_buf (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (init_done_q),
    .tx_end_i           (gang_clear),
    .l1m_l2_req_valid_i (l1m_l2_req_valid_i),
    .l2_l1m_req_ready_o (l2_l1m_req_ready_o),
    .l1m_l2_req_i       (l1m_l2_req_i),
    .cand_valid_o       (req_cand_valid),
    .cand_line_o        (req_cand_line),
    .cand_idx_o         (req_cand_idx),
    .issue_i            (grant[OpReq]),
    .p2_valid_i         (p2_valid_q && (p2_op_q == OpReq)),
    .p2_idx_i           (p2_req_idx_q),
    .p2_done_i          (req_done),
    .p2_req_o           (p2_req),
    .p2_live_o          (p2_req_live)
  );

  // ===========================================================================
  // P0: candidates and arbitration
  // ===========================================================================

  logic [1:0]        fq_reserved;
  logic              fq_credit;
  logic              p0_fire;
  l2_op_e               p0_op;
  line_addr_t        p0_line;

  // Fill queue entries that P1 and P2 may still take
  assign fq_reserved = 2'(p1_valid_q && (p1_op_q inside {OpReq, OpFill}))
                     + 2'(p2_valid_q && (p2_op_q inside {OpReq, OpFill}));
  assign fq_credit   = fq_free > FqCountWidth'(fq_reserved);

  bft_l2_arb #(
    .L2Sets (L2Sets)
  ) u_arb (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (init_done_q),
    .snoop_valid_i      (snp_l2p_pass_valid_i),
    .snoop_line_i       (snp_l2p_pass_i.line),
    .fill_valid_i       (l2m_l2p_fill_valid_i),
    .fill_line_i        (l2m_l2p_fill_i.line),
    .victim_valid_i     (l1_l2_victim_valid_i),
    .victim_line_i      (l1_l2_victim_i.line),
    .push_valid_i       (l1_l2_push_valid_i),
    .push_line_i        (l1_l2_push_i.line),
    .req_valid_i        (req_cand_valid),
    .req_line_i         (req_cand_line),
    .own_valid_i        (sb_l2_own_valid_i),
    .own_line_i         (sb_l2_own_i.line),
    .fill_wait_i        (fill_wait_q),
    .fq_credit_i        (fq_credit),
    .p1_valid_i         (p1_valid_q),
    .p1_op_i            (p1_op_q),
    .p1_line_i          (p1_line_q),
    .p2_valid_i         (p2_valid_q),
    .p2_op_i            (p2_op_q),
    .p2_line_i          (p2_line_q),
    .wb_busy_i          (wb_busy_q),
    .wb_line_i          (wb_line_q),
    .lock_i             (snp_l2p_lock_i),
    .arrive_valid_i     (snp_l2p_arrive_valid_i),
    .arrive_line_i      (snp_l2p_arrive_line_i),
    .lookup_wait_i      (snp_l2p_lookup_wait_i),
    .grant_o            (grant),
    .p0_fire_o          (p0_fire),
    .p0_op_o            (p0_op),
    .p0_line_o          (p0_line),
    .pass_ready_o       (l2p_snp_pass_ready_o),
    .lookup_hold_o      (l2p_snp_hold_o),
    .lookup_hold_soon_o (l2p_snp_hold_soon_o),
    .arrive_late_o      (l2p_snp_arrive_late_o)
  );

  // ===========================================================================
  // Tag arrays, P1 compare and current flags
  // ===========================================================================

  logic       tag_we;
  set_entry_t tag_wdata;
  logic       touch;
  l2_way_t    touch_way;
  logic       mark_tracked;
  logic       p1_claim;

  // The fill payload is held on its channel until P2
  assign p1_claim = (p1_op_q == OpFill) && l2m_l2p_fill_i.claim;

  bft_l2_lookup #(
    .L2Sets (L2Sets)
  ) u_lookup (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .init_done_o      (init_done_q),
    .gang_clear_i     (gang_clear),
    .p0_fire_i        (p0_fire),
    .p0_line_i        (p0_line),
    .p1_valid_i       (p1_valid_q),
    .p1_line_i        (p1_line_q),
    .p1_claim_i       (p1_claim),
    .p2_valid_i       (p2_valid_q),
    .p2_op_i          (p2_op_q),
    .p2_pass_op_i     (p2_pass_q.op),
    .p2_line_i        (p2_line_q),
    .tag_we_i         (tag_we),
    .tag_wdata_i      (tag_wdata),
    .touch_i          (touch),
    .touch_way_i      (touch_way),
    .mark_tracked_i   (mark_tracked),
    .p2_entries_o     (p2_entries_q),
    .p2_hit_o         (p2_hit_q),
    .p2_way_o         (p2_way_q),
    .p2_counted_o     (p2_counted_q),
    .p2_current_o     (p2_current_q),
    .p2_victim_kind_o (p2_victim_kind_q),
    .p2_victim_way_o  (p2_victim_way_q)
  );

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Stage flops P1, P2
  // ===========================================================================

  // A granted L1 fill of the looked line, with the set bits of its install. No
  // fill of the line can be queued behind a lookup, which holds its line.
  logic p1_fill_pending;
  logic p1_fill_read;
  logic p1_fill_write;

  always_comb begin
    p1_fill_pending = 1'b0;
    p1_fill_read    = 1'b0;
    p1_fill_write   = 1'b0;
    for (int mark = 0; mark < FillMarks; mark++) begin
      if (fq_busy[mark].valid && (fq_busy[mark].line == p1_line_q)) begin
        p1_fill_pending = 1'b1;
        p1_fill_read   |= fq_busy_read[mark];
        p1_fill_write  |= fq_busy_write[mark];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_op_q    <= OpSnoop;
      p2_valid_q <= 1'b0;
      p2_op_q    <= OpSnoop;
    end else begin
      p1_valid_q <= p0_fire;
      p2_valid_q <= p1_valid_q;
      if (p0_fire) begin
        p1_op_q <= p0_op;
      end
      if (p1_valid_q) begin
        p2_op_q <= p1_op_q;
      end
    end
  end

  // The control fields of a snoop pass are reset with the stage, and its line
  // and data travel in registers without reset
  snp_pass_t pass_control;

  always_comb begin
    pass_control      = snp_l2p_pass_i;
    pass_control.line = '0;
    pass_control.data = '0;
  end

  // Stage indices, snoop passes and fill flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_req_idx_q      <= '0;
      p1_pass_q         <= '0;
      p2_req_idx_q      <= '0;
      p2_pass_q         <= '0;
      p2_fill_pending_q <= 1'b0;
      p2_fill_read_q    <= 1'b0;
      p2_fill_write_q   <= 1'b0;
    end else begin
      if (p0_fire) begin
        p1_req_idx_q <= req_cand_idx;
        p1_pass_q    <= pass_control;
      end
      if (p1_valid_q) begin
        p2_req_idx_q      <= p1_req_idx_q;
        p2_pass_q         <= p1_pass_q;
        p2_fill_pending_q <= p1_fill_pending;
        p2_fill_read_q    <= p1_fill_read;
        p2_fill_write_q   <= p1_fill_write;
      end
    end
  end

  // Stage lines and pass data
  always_ff @(posedge clk_i) begin
    if (p0_fire) begin
      p1_line_q      <= p0_line;
      p1_pass_data_q <= snp_l2p_pass_i.data;
    end
    if (p1_valid_q) begin
      p2_line_q      <= p1_line_q;
      p2_pass_data_q <= p1_pass_data_q;
    end
  end

  always_comb begin
    p2_pass      = p2_pass_q;
    p2_pass.line = p2_line_q;
    p2_pass.data = p2_pass_data_q;
  end

  // Fills of the set waiting in the L2 MSHRs. The entry lines are flops, so
  // the set compare is made in P1 and P2 only masks it with the waiting flags.
  // An entry allocated while the operation is in P1 cannot wait by P2.
  logic [L2MshrEntries-1:0] p1_fill_set;
  logic [L2MshrEntries-1:0] p2_fill_set_q;
  logic                     fill_set_waiting;

  always_comb begin
    for (int entry = 0; entry < L2MshrEntries; entry++) begin
      p1_fill_set[entry] = set_of(l2m_l2p_fill_line_i[entry]) == set_of(p1_line_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_fill_set_q <= '0;
    end else if (p1_valid_q) begin
      p2_fill_set_q <= p1_fill_set;
    end
  end

  assign fill_set_waiting = (p2_fill_set_q & l2m_l2p_fill_wait_i) != '0;

  // ===========================================================================
  // P2: state write, data start, allocation and answers
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // Views of one way; each use takes a few fields
  way_entry_t hit_entry;
  way_entry_t victim_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  set_t       p2_set;
  logic       consume;
  logic       want_alloc;
  l2_alloc_t  alloc;
  logic       fq_alloc;
  mesi_e      fq_state;
  logic       fq_permission;
  logic       fq_write;
  logic       fq_with_data;
  line_data_t fq_data;
  logic       ram_req;
  logic       ram_we;
  l2_way_t    ram_way;
  line_data_t ram_wdata;
  data_dest_e      dest;
  logic       wb_load;
  logic       fill_done;
  logic       nack_l1;
  logic       cancel_l1;
  logic       evict_load;
  logic       capacity_set;
  logic       fill_queued;

  assign p2_set       = set_of(p2_line_q);

  // An L1 victim that left before a refill of its line keeps the hint
  always_comb begin
    fill_queued = 1'b0;
    for (int mark = 0; mark < FillMarks; mark++) begin
      fill_queued |= fq_busy[mark].valid && (fq_busy[mark].line == p2_line_q);
    end
  end
  assign hit_entry    = p2_entries_q[p2_way_q];
  assign victim_entry = p2_entries_q[p2_victim_way_q];

  assign l2p_l2m_match_line_o = p2_line_q;

  bft_l2_update #(
    .L2Sets (L2Sets)
  ) u_update (
    .p2_valid_i        (p2_valid_q),
    .p2_op_i           (p2_op_q),
    .p2_line_i         (p2_line_q),
    .p2_pass_i         (p2_pass),
    .p2_entries_i      (p2_entries_q),
    .p2_hit_i          (p2_hit_q),
    .p2_way_i          (p2_way_q),
    .p2_current_i      (p2_current_q),
    .p2_victim_kind_i  (p2_victim_kind_q),
    .p2_victim_way_i   (p2_victim_way_q),
    .tx_state_i        (tx_state_i),
    .victim_i          (l1_l2_victim_i),
    .push_i            (l1_l2_push_i),
    .req_i             (p2_req),
    .req_live_i        (p2_req_live),
    .own_i             (sb_l2_own_i),
    .fill_held_i       (l2m_l2p_fill_valid_i),
    .fill_i            (l2m_l2p_fill_i),
    .match_i           (l2m_l2p_match_i),
    .alloc_ready_i     (l2m_l2p_alloc_ready_i),
    .fill_queued_i     (fill_queued),
    .fill_set_waiting_i (fill_set_waiting),
    .wb_busy_i         (wb_busy_q),
    .wb_room_i         (l2m_l2p_wb_ready_i),
    .evict_busy_i      (evict_valid_q || fill_wait_q),
    .tag_we_o          (tag_we),
    .tag_wdata_o       (tag_wdata),
    .touch_o           (touch),
    .touch_way_o       (touch_way),
    .consume_o         (consume),
    .mark_tracked_o    (mark_tracked),
    .want_alloc_o      (want_alloc),
    .alloc_o           (alloc),
    .fq_alloc_o        (fq_alloc),
    .fq_state_o        (fq_state),
    .fq_permission_o   (fq_permission),
    .fq_write_o        (fq_write),
    .fq_with_data_o    (fq_with_data),
    .fq_data_o         (fq_data),
    .ram_req_o         (ram_req),
    .ram_we_o          (ram_we),
    .ram_way_o         (ram_way),
    .ram_wdata_o       (ram_wdata),
    .dest_o            (dest),
    .wb_load_o         (wb_load),
    .fill_done_o       (fill_done),
    .nack_l1_o         (nack_l1),
    .cancel_l1_o       (cancel_l1),
    .evict_load_o      (evict_load),
    .capacity_set_o    (capacity_set)
  );

  // ===========================================================================
  // P2 outputs
  // ===========================================================================

  assign l2p_l2m_alloc_valid_o = want_alloc;
  assign l2p_l2m_alloc_o       = alloc;

  assign l2p_l2m_fill_ready_o  = consume && (p2_op_q == OpFill);
  assign l2_l1_victim_ready_o  = consume && (p2_op_q == OpVictim);
  assign l2_l1_push_ready_o    = consume && (p2_op_q == OpPush);
  assign req_done              = consume && (p2_op_q == OpReq);
  assign l2_sb_own_ready_o     = consume && (p2_op_q == OpOwn);

  assign l2p_l2m_fill_done_valid_o = fill_done;
  assign l2p_l2m_fill_done_o       = l2m_l2p_fill_i.idx;

  // Ownership request ended, by a drop at P2 or by the fill done of its entry
  logic       own_done_valid_q;
  line_addr_t own_done_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_done_valid_q <= 1'b0;
    end else begin
      own_done_valid_q <= (l2_sb_own_ready_o && !want_alloc) ||
                          (fill_done && (l2m_l2p_fill_i.origin == OriginOwn));
    end
  end

  always_ff @(posedge clk_i) begin
    own_done_line_q <= p2_line_q;
  end

  assign l2_sb_own_done_valid_o = own_done_valid_q;
  assign l2_sb_own_done_o       = own_done_line_q;

  assign l2_l1m_nack_valid_o = nack_l1;
  assign l2_l1m_nack_o       = l2m_l2p_fill_i.l1_idx;

  // L1 request sent to the fabric or handed back
  logic         sent_valid_q;
  logic         cancel_valid_q;
  l1_mshr_idx_t req_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_valid_q   <= 1'b0;
      cancel_valid_q <= 1'b0;
      req_idx_q      <= '0;
    end else begin
      sent_valid_q   <= want_alloc && (p2_op_q == OpReq);
      cancel_valid_q <= cancel_l1;
      if (p2_valid_q && (p2_op_q == OpReq)) begin
        req_idx_q <= p2_req.idx;
      end
    end
  end

  assign l2_l1m_sent_valid_o   = sent_valid_q;
  assign l2_l1m_sent_o         = req_idx_q;
  assign l2_l1m_cancel_valid_o = cancel_valid_q;
  assign l2_l1m_cancel_o       = req_idx_q;

  assign l2_l1_push_rsp_valid_o    = p2_valid_q && (p2_op_q == OpPush);
  assign l2_l1_push_rsp_o.line     = p2_line_q;
  assign l2_l1_push_rsp_o.accepted = tag_we;

  always_comb begin
    l2p_snp_look_o          = '0;
    l2p_snp_look_o.idx      = p2_pass_q.idx;
    l2p_snp_look_o.hit      = p2_hit_q;
    l2p_snp_look_o.state    = hit_entry.state;
    l2p_snp_look_o.hint     = hit_entry.hint;
    l2p_snp_look_o.tracked  = p2_counted_q;
    l2p_snp_look_o.fill_pending = p2_fill_pending_q;
    l2p_snp_look_o.fill_read    = p2_fill_read_q;
    l2p_snp_look_o.fill_write   = p2_fill_write_q;
  end

  assign l2p_snp_look_valid_o = p2_valid_q && (p2_op_q == OpSnoop)
                             && (p2_pass_q.op == SnpPassLookup);

  // ===========================================================================
  // Data arrays, beats and writeback register
  // ===========================================================================

  logic                  fq_beat0_valid;
  logic [FqPtrWidth-1:0] fq_beat0_ptr;
  beat_t                 fq_beat0_data;
  logic                  fq_beat1_valid;
  logic [FqPtrWidth-1:0] fq_beat1_ptr;
  beat_t                 fq_beat1_data;

  bft_l2_data #(
    .L2Sets (L2Sets)
  ) u_data (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .ram_req_i            (ram_req),
    .ram_we_i             (ram_we),
    .ram_addr_i           ({p2_set, ram_way}),
    .ram_wdata_i          (ram_wdata),
    .dest_i               (dest),
    .fill_ptr_i           (fq_alloc_ptr),
    .snoop_idx_i          (p2_pass_q.idx),
    .fill_beat0_valid_o   (fq_beat0_valid),
    .fill_beat0_ptr_o     (fq_beat0_ptr),
    .fill_beat0_data_o    (fq_beat0_data),
    .fill_beat1_valid_o   (fq_beat1_valid),
    .fill_beat1_ptr_o     (fq_beat1_ptr),
    .fill_beat1_data_o    (fq_beat1_data),
    .l2p_snp_beat_valid_o (l2p_snp_beat_valid_o),
    .l2p_snp_beat_o       (l2p_snp_beat_o),
    .wb_load_i            (wb_load),
    .wb_line_i            ({victim_entry.tag, p2_set}),
    .wb_dirty_i           (victim_entry.state == MesiM),
    .wb_busy_o            (wb_busy_q),
    .wb_line_o            (wb_line_q),
    .l2p_l2m_wb_valid_o   (l2p_l2m_wb_valid_o),
    .l2m_l2p_wb_ready_i   (l2m_l2p_wb_ready_i),
    .l2p_l2m_wb_o         (l2p_l2m_wb_o)
  );

  // ===========================================================================
  // Fill queue to the L1
  // ===========================================================================

  bft_l2_fill_queue #(
    .Depth (FillQueueDepth)
  ) u_fill_queue (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .tx_end_i           (gang_clear),
    .alloc_ptr_o        (fq_alloc_ptr),
    .free_o             (fq_free),
    .alloc_valid_i      (fq_alloc),
    .alloc_idx_i        ((p2_op_q == OpFill) ? l2m_l2p_fill_i.l1_idx : p2_req.idx),
    .alloc_line_i       (p2_line_q),
    .alloc_state_i      (fq_state),
    .alloc_permission_i (fq_permission),
    .alloc_write_i      (fq_write),
    .alloc_data_valid_i (fq_with_data),
    .alloc_data_i       (fq_data),
    .beat0_valid_i      (fq_beat0_valid),
    .beat0_ptr_i        (fq_beat0_ptr),
    .beat0_data_i       (fq_beat0_data),
    .beat1_valid_i      (fq_beat1_valid),
    .beat1_ptr_i        (fq_beat1_ptr),
    .beat1_data_i       (fq_beat1_data),
    .l2_l1_fill_valid_o (l2_l1_fill_valid_o),
    .l1_l2_fill_ready_i (l1_l2_fill_ready_i),
    .l2_l1_fill_o       (l2_l1_fill_o),
    .l1_l2_installed_i  (l1_l2_installed_i),
    .cancel_valid_i     (snp_l2p_cancel_valid_i),
    .cancel_line_i      (snp_l2p_cancel_line_i),
    .l1m_tx_read_i      (l1m_l2_tx_read_i),
    .busy_o             (fq_busy),
    .busy_read_o        (fq_busy_read),
    .busy_write_o       (fq_busy_write)
  );

  always_comb begin
    l2p_snp_busy_o                = '0;
    l2p_snp_busy_o[FillMarks-1:0] = fq_busy;
    l2p_snp_busy_o[BusyLines-1]   = '{valid: wb_busy_q, permission: 1'b0, line: wb_line_q};
  end

  // ===========================================================================
  // Inclusion probes and capacity
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_valid_q <= 1'b0;
    end else if (evict_load) begin
      evict_valid_q <= 1'b1;
    end else if (snp_l2p_evict_ready_i) begin
      evict_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (evict_load) begin
      evict_line_q <= {victim_entry.tag, p2_set};
    end
  end

  assign l2p_snp_evict_valid_o = evict_valid_q;
  assign l2p_snp_evict_o       = evict_line_q;

  // Fills wait for their inclusion probe, and retry while a capacity abort is
  // pending. A capacity request in the cycle of a gang clear is dropped because
  // the clear releases what the victim choice was waiting for.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wait_q <= 1'b0;
    end else if (evict_load) begin
      fill_wait_q <= 1'b1;
    end else if (snp_l2p_evict_done_i) begin
      fill_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capacity_q <= 1'b0;
    end else if (gang_clear || !tx_state_i.active) begin
      capacity_q <= 1'b0;
    end else if (capacity_set || snp_l2p_capacity_i) begin
      capacity_q <= 1'b1;
    end
  end

  assign l2_ac_capacity_o = capacity_q;

endmodule
