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

  // Nack for an L1 MSHR entry
  output logic                        l2_l1m_nack_valid_o,
  output l1_mshr_idx_t                l2_l1m_nack_o,

  // L2 MSHRs
  output logic                        l2p_l2m_alloc_valid_o,
  input  logic                        l2m_l2p_alloc_ready_i,
  output l2_alloc_t                   l2p_l2m_alloc_o,
  output line_addr_t                  l2p_l2m_match_line_o,
  /* verilator lint_off UNUSEDSIGNAL */
  // A request may allocate while its line waits in the writeback buffer
  input  l2m_match_t                  l2m_l2p_match_i,
  /* verilator lint_on UNUSEDSIGNAL */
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
  input  line_mark_t [SnpEntries-1:0] snp_l2p_lock_i,
  output logic                        l2p_snp_look_valid_o,
  output snp_look_t                   l2p_snp_look_o,
  output logic [1:0]                  l2p_snp_beat_valid_o,
  output snp_beat_t [1:0]             l2p_snp_beat_o,
  output line_mark_t [BusyLines-1:0]  l2p_snp_busy_o,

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
  localparam int unsigned DataDepth     = L2Sets * L2Ways;
  localparam int unsigned DataAddrWidth = SetWidth + L2WayWidth;
  localparam int unsigned FqPtrWidth    = $clog2(FillQueueDepth);
  localparam int unsigned FqCountWidth  = $clog2(FillQueueDepth + 1);

  typedef logic [SetWidth-1:0]      set_t;
  typedef logic [TagWidth-1:0]      tag_t;
  typedef logic [DataAddrWidth-1:0] data_addr_t;

  typedef struct packed {
    tag_t  tag;
    mesi_e state;
    logic  kept;
    logic  hint;
    logic  tracked;
    logic  inflight;
  } way_entry_t;

  typedef way_entry_t [L2Ways-1:0] set_entry_t;

  localparam int unsigned SetBits = $bits(set_entry_t);

  // Every line of an L2 set maps to one L1 set
  if (L1Sets > L2Sets) begin : gen_size_check
    $error("L1Sets must not exceed L2Sets");
  end

  typedef enum logic [2:0] {
    OpSnoop  = 3'd0,
    OpFill   = 3'd1,
    OpVictim = 3'd2,
    OpPush   = 3'd3,
    OpReq    = 3'd4,
    OpOwn    = 3'd5
  } op_e;

  localparam int unsigned NumOps = 6;

  typedef enum logic [1:0] {
    DestNone  = 2'd0,
    DestFill  = 2'd1,
    DestSnoop = 2'd2,
    DestWb    = 2'd3
  } dest_e;

  /* verilator lint_off UNUSEDSIGNAL */
  // Each helper takes its own field of the line
  function automatic set_t set_of(line_addr_t line);
    return line[SetWidth-1:0];
  endfunction

  function automatic tag_t tag_of(line_addr_t line);
    return line[LineAddrWidth-1:SetWidth];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic owned(mesi_e state);
    return (state == MesiE) || (state == MesiM);
  endfunction

  // ===========================================================================
  // Tag sweep after reset
  // ===========================================================================

  logic init_done_q;
  set_t sweep_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_set_q <= '0;
    end else if (!init_done_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == set_t'(L2Sets - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  logic       p1_valid_q;
  op_e        p1_op_q;
  line_addr_t p1_line_q;
  snp_pass_t  p1_pass_q;

  logic       p2_valid_q;
  op_e        p2_op_q;
  line_addr_t p2_line_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The line travels in p2_line_q
  snp_pass_t  p2_pass_q;
  /* verilator lint_on UNUSEDSIGNAL */
  set_entry_t p2_entries_q;
  logic [L2Ways-1:0] p2_recent_q;
  logic       p2_hit_q;
  l2_way_t    p2_way_q;
  logic       p2_counted_q;
  logic       p2_current_q;
  victim_kind_e p2_victim_kind_q;
  l2_way_t    p2_victim_way_q;

  logic       p3_valid_q;
  dest_e      p3_dest_q;
  logic [FqPtrWidth-1:0] p3_ptr_q;
  snp_idx_t   p3_idx_q;
  logic       p3_ram_req_q;
  logic       p3_ram_we_q;
  data_addr_t p3_ram_addr_q;
  beat_t      p3_ram_wdata_q;

  logic       p4_valid_q;
  dest_e      p4_dest_q;
  logic [FqPtrWidth-1:0] p4_ptr_q;
  snp_idx_t   p4_idx_q;

  // ===========================================================================
  // Shared state
  // ===========================================================================

  logic [L2Sets-1:0]     current_q;
  logic                  fill_wait_q;
  logic                  capacity_q;
  logic                  evict_valid_q;
  line_addr_t            evict_line_q;
  logic                  wb_busy_q;
  logic [1:0]            wb_beats_q;
  line_addr_t            wb_line_q;
  logic                  wb_dirty_q;
  beat_t [1:0]           wb_data_q;
  logic                  gang_clear;

  logic [FqPtrWidth-1:0]    fq_alloc_ptr;
  line_mark_t [FillQueueDepth+1:0] fq_busy;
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
  logic                   req_done;
  logic [NumOps-1:0]      grant;

  bft_l2_req_buf #(
    .Depth (ReqBufDepth)
  ) u_req_buf (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_i        (init_done_q),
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
    .p2_req_o           (p2_req)
  );

  // ===========================================================================
  // P0: candidates and arbitration
  // ===========================================================================

  line_addr_t        cand_line [NumOps];
  logic [NumOps-1:0] cand_valid;
  logic [NumOps-1:0] cand_ok;
  logic [NumOps-1:0] op_busy;
  logic [1:0]        fq_reserved;
  logic              fq_credit;
  logic              p0_fire;
  op_e               p0_op;
  line_addr_t        p0_line;

  assign cand_line[OpSnoop]  = snp_l2p_pass_i.line;
  assign cand_line[OpFill]   = l2m_l2p_fill_i.line;
  assign cand_line[OpVictim] = l1_l2_victim_i.line;
  assign cand_line[OpPush]   = l1_l2_push_i.line;
  assign cand_line[OpReq]    = req_cand_line;
  assign cand_line[OpOwn]    = sb_l2_own_i.line;

  assign cand_valid[OpSnoop]  = snp_l2p_pass_valid_i;
  assign cand_valid[OpFill]   = l2m_l2p_fill_valid_i && !fill_wait_q && fq_credit;
  assign cand_valid[OpVictim] = l1_l2_victim_valid_i;
  assign cand_valid[OpPush]   = l1_l2_push_valid_i;
  assign cand_valid[OpReq]    = req_cand_valid && fq_credit;
  assign cand_valid[OpOwn]    = sb_l2_own_valid_i;

  // A channel that is answered in P2 has one operation in P1 or P2 at a time;
  // snoop passes and buffered L1 requests are not limited
  always_comb begin
    op_busy = '0;
    if (p1_valid_q) begin
      op_busy[p1_op_q] = 1'b1;
    end
    if (p2_valid_q) begin
      op_busy[p2_op_q] = 1'b1;
    end
    op_busy[OpSnoop] = 1'b0;
    op_busy[OpReq]   = 1'b0;
  end

  // Fill queue entries that P1 and P2 may still take
  assign fq_reserved = 2'(p1_valid_q && (p1_op_q inside {OpReq, OpFill}))
                     + 2'(p2_valid_q && (p2_op_q inside {OpReq, OpFill}));
  assign fq_credit   = fq_free > FqCountWidth'(fq_reserved);

  // Hazard and lock checks of every candidate. A request for a line that
  // still sits in the writeback register waits, so its PutM or PutE is sent
  // on REQ first.
  logic              req_in_wb;
  logic              own_in_wb;
  logic [NumOps-1:0] cand_same_set;
  logic [NumOps-1:0] cand_line_locked;
  logic [NumOps-1:0] cand_set_locked;

  assign req_in_wb = wb_busy_q && (wb_line_q == cand_line[OpReq]);
  assign own_in_wb = wb_busy_q && (wb_line_q == cand_line[OpOwn]);

  always_comb begin
    for (int op = 0; op < NumOps; op++) begin
      cand_same_set[op]    = (p1_valid_q && (set_of(p1_line_q) == set_of(cand_line[op])))
                          || (p2_valid_q && (set_of(p2_line_q) == set_of(cand_line[op])));
      cand_line_locked[op] = 1'b0;
      cand_set_locked[op]  = 1'b0;
      for (int entry = 0; entry < SnpEntries; entry++) begin
        cand_line_locked[op] |= snp_l2p_lock_i[entry].valid
                             && (snp_l2p_lock_i[entry].line == cand_line[op]);
        cand_set_locked[op]  |= snp_l2p_lock_i[entry].valid
                             && (set_of(snp_l2p_lock_i[entry].line) == set_of(cand_line[op]));
      end
    end
  end

  // An install may pick any line of its set, so fills wait while a snoop holds one
  always_comb begin
    for (int op = 0; op < NumOps; op++) begin
      cand_ok[op] = init_done_q && cand_valid[op] && !op_busy[op] && !cand_same_set[op];
    end
    cand_ok[OpFill]   &= !cand_set_locked[OpFill];
    cand_ok[OpVictim] &= !cand_line_locked[OpVictim];
    cand_ok[OpPush]   &= !cand_line_locked[OpPush];
    cand_ok[OpReq]    &= !cand_line_locked[OpReq] && !req_in_wb;
    cand_ok[OpOwn]    &= !cand_line_locked[OpOwn] && !own_in_wb;
  end

  bft_fp_arb #(
    .Num (NumOps)
  ) u_p0_arb (
    .req_i (cand_ok),
    .gnt_o (grant)
  );

  always_comb begin
    p0_op   = OpSnoop;
    p0_line = '0;
    for (int op = NumOps - 1; op >= 0; op--) begin
      if (grant[op]) begin
        p0_op = op_e'(op);
      end
      p0_line |= {LineAddrWidth{grant[op]}} & cand_line[op];
    end
  end

  assign p0_fire              = grant != '0;
  assign l2p_snp_pass_ready_o = init_done_q && !cand_same_set[OpSnoop];

  // ===========================================================================
  // Tag, state and recent-use arrays
  // ===========================================================================

  logic       tag_we;
  set_entry_t tag_wdata;
  set_entry_t tag_rdata;
  logic [L2Ways-1:0] recent_rdata;
  logic       recent_we;
  logic [L2Ways-1:0] recent_wdata;

  bft_ram_1r1w #(
    .Depth     (L2Sets),
    .Width     (SetBits),
    .MaskWidth (1)
  ) u_tag_ram (
    .clk_i     (clk_i),
    .rd_en_i   (p0_fire),
    .rd_addr_i (set_of(p0_line)),
    .rd_data_o (tag_rdata),
    .wr_en_i   (!init_done_q || tag_we),
    .wr_addr_i (init_done_q ? set_of(p2_line_q) : sweep_set_q),
    .wr_data_i (init_done_q ? tag_wdata : '0),
    .wr_mask_i (1'b1)
  );

  bft_ram_1r1w #(
    .Depth     (L2Sets),
    .Width     (L2Ways),
    .MaskWidth (1)
  ) u_recent_ram (
    .clk_i     (clk_i),
    .rd_en_i   (p0_fire),
    .rd_addr_i (set_of(p0_line)),
    .rd_data_o (recent_rdata),
    .wr_en_i   (!init_done_q || recent_we),
    .wr_addr_i (init_done_q ? set_of(p2_line_q) : sweep_set_q),
    .wr_data_i (init_done_q ? recent_wdata : '0),
    .wr_mask_i (1'b1)
  );

  // ===========================================================================
  // P1: compare and victim choice
  // ===========================================================================

  logic [L2Ways-1:0] p1_valid_ways;
  logic [L2Ways-1:0] p1_match;
  logic [L2Ways-1:0] p1_hint;
  logic [L2Ways-1:0] p1_counted;
  logic [L2Ways-1:0] p1_pinned;
  logic              p1_current;
  l2_way_t           p1_way;
  victim_kind_e      p1_victim_kind;
  l2_way_t           p1_victim_way;

  assign p1_current = current_q[set_of(p1_line_q)];

  always_comb begin
    p1_way = '0;
    for (int way = 0; way < L2Ways; way++) begin
      p1_valid_ways[way] = (tag_rdata[way].state != MesiI) || tag_rdata[way].kept;
      p1_match[way]      = p1_valid_ways[way] && (tag_rdata[way].tag == tag_of(p1_line_q));
      p1_hint[way]       = tag_rdata[way].hint;
      p1_counted[way]    = tag_rdata[way].tracked && p1_current;
      p1_pinned[way]     = tag_rdata[way].inflight || tag_rdata[way].kept;
      if (p1_match[way]) begin
        p1_way = l2_way_t'(way);
      end
    end
  end

  bft_l2_victim_sel u_victim_sel (
    .valid_i   (p1_valid_ways),
    .hint_i    (p1_hint),
    .counted_i (p1_counted),
    .pinned_i  (p1_pinned),
    .recent_i  (recent_rdata),
    .kind_o    (p1_victim_kind),
    .way_o     (p1_victim_way)
  );

  // ===========================================================================
  // Stage flops P1, P2
  // ===========================================================================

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

  always_ff @(posedge clk_i) begin
    if (p0_fire) begin
      p1_line_q    <= p0_line;
      p1_req_idx_q <= req_cand_idx;
      p1_pass_q <= snp_l2p_pass_i;
    end
    if (p1_valid_q) begin
      p2_req_idx_q     <= p1_req_idx_q;
      p2_line_q        <= p1_line_q;
      p2_pass_q        <= p1_pass_q;
      p2_entries_q     <= tag_rdata;
      p2_recent_q      <= recent_rdata;
      p2_hit_q         <= p1_match != '0;
      p2_way_q         <= p1_way;
      p2_counted_q     <= p1_counted[p1_way];
      p2_current_q     <= p1_current;
      p2_victim_kind_q <= p1_victim_kind;
      p2_victim_way_q  <= p1_victim_way;
    end
  end

  // ===========================================================================
  // P2: state write, data start, allocation and answers
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // Views of one way; each use takes a few fields
  way_entry_t hit_entry;
  way_entry_t victim_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  set_t       p2_set;
  l2_way_t    touch_way;
  logic       touch;
  logic       consume;
  logic       mark_tracked;
  logic       want_alloc;
  l2_alloc_t  alloc;
  logic       fq_alloc;
  mesi_e      fq_state;
  logic       fq_with_data;
  line_data_t fq_data;
  logic       ram_req;
  logic       ram_we;
  l2_way_t    ram_way;
  line_data_t ram_wdata;
  dest_e      dest;
  logic       wb_load;
  logic       fill_done;
  logic       nack_l1;
  logic       evict_load;
  logic       capacity_set;
  logic       l1_origin;
  logic       fill_queued;

  assign p2_set       = set_of(p2_line_q);

  // An L1 victim that left before a refill of its line keeps the hint
  always_comb begin
    fill_queued = 1'b0;
    for (int mark = 0; mark < FillQueueDepth + 2; mark++) begin
      fill_queued |= fq_busy[mark].valid && (fq_busy[mark].line == p2_line_q);
    end
  end
  assign hit_entry    = p2_entries_q[p2_way_q];
  assign victim_entry = p2_entries_q[p2_victim_way_q];
  assign l1_origin    = l2m_l2p_fill_i.origin == OriginL1;

  assign l2p_l2m_match_line_o = p2_line_q;

  always_comb begin
    tag_wdata       = p2_entries_q;
    tag_we          = 1'b0;
    touch           = 1'b0;
    touch_way       = p2_way_q;
    consume         = 1'b0;
    mark_tracked    = 1'b0;
    want_alloc      = 1'b0;
    alloc           = '0;
    alloc.line      = p2_line_q;
    fq_alloc        = 1'b0;
    fq_state        = MesiS;
    fq_with_data    = 1'b0;
    fq_data         = l2m_l2p_fill_i.data;
    ram_req         = 1'b0;
    ram_we          = 1'b0;
    ram_way         = p2_way_q;
    ram_wdata       = l2m_l2p_fill_i.data;
    dest            = DestNone;
    wb_load         = 1'b0;
    fill_done       = 1'b0;
    nack_l1         = 1'b0;
    evict_load      = 1'b0;
    capacity_set    = 1'b0;

    unique case (p2_op_q)
      // -----------------------------------------------------------------------
      // Snoop lookup and update
      // -----------------------------------------------------------------------
      OpSnoop: begin
        if (p2_pass_q.op == SnpPassLookup) begin
          if (p2_pass_q.read_data && p2_hit_q && (hit_entry.state != MesiI)) begin
            ram_req = 1'b1;
            dest    = DestSnoop;
          end
        end else if (p2_hit_q) begin
          tag_we                               = 1'b1;
          tag_wdata[p2_way_q].state            = p2_pass_q.state;
          tag_wdata[p2_way_q].kept             = p2_pass_q.kept;
          tag_wdata[p2_way_q].hint             = hit_entry.hint && !p2_pass_q.clear_hint;
          if ((p2_pass_q.state == MesiI) && !p2_pass_q.kept) begin
            tag_wdata[p2_way_q].hint     = 1'b0;
            tag_wdata[p2_way_q].tracked  = 1'b0;
            tag_wdata[p2_way_q].inflight = 1'b0;
          end
          if (p2_pass_q.write_data) begin
            ram_req   = 1'b1;
            ram_we    = 1'b1;
            ram_wdata = p2_pass_q.data;
          end
        end
      end

      // -----------------------------------------------------------------------
      // L1 victim: data when dirty, hint off, tracked when read in this epoch
      // -----------------------------------------------------------------------
      // A victim of a line that a probe has already taken out of the L1 finds
      // the hint clear and is dropped, because its payload is stale
      OpVictim: begin
        consume = 1'b1;
        if (p2_hit_q && hit_entry.hint) begin
          tag_we                    = 1'b1;
          tag_wdata[p2_way_q].hint  = fill_queued;
          if ((l1_l2_victim_i.state == MesiM) && owned(hit_entry.state)) begin
            tag_wdata[p2_way_q].state = MesiM;
            ram_req                   = 1'b1;
            ram_we                    = 1'b1;
            ram_wdata                 = l1_l2_victim_i.data;
          end
          if (l1_l2_victim_i.read_set && tx_state_i.active
              && (l1_l2_victim_i.epoch == tx_state_i.epoch)) begin
            mark_tracked = 1'b1;
            if (!p2_current_q) begin
              for (int way = 0; way < L2Ways; way++) begin
                tag_wdata[way].tracked = 1'b0;
              end
            end
            tag_wdata[p2_way_q].tracked = 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Push: only while owned and present in the L1
      // -----------------------------------------------------------------------
      OpPush: begin
        consume = 1'b1;
        if (p2_hit_q && !hit_entry.kept && hit_entry.hint && owned(hit_entry.state)) begin
          tag_we                    = 1'b1;
          tag_wdata[p2_way_q].state = MesiM;
          ram_req                   = 1'b1;
          ram_we                    = 1'b1;
          ram_wdata                 = l1_l2_push_i.data;
        end
      end

      // -----------------------------------------------------------------------
      // L1 request: answer from the L2 or allocate an MSHR
      // -----------------------------------------------------------------------
      OpReq: begin
        if (p2_hit_q && !hit_entry.kept
            && ((p2_req.req == ReqGetS) || owned(hit_entry.state))) begin
          consume                  = 1'b1;
          tag_we                   = 1'b1;
          tag_wdata[p2_way_q].hint = 1'b1;
          touch                    = 1'b1;
          fq_alloc                 = 1'b1;
          fq_state                 = owned(hit_entry.state) ? MesiE : MesiS;
          ram_req                  = 1'b1;
          dest                     = DestFill;
        end else if (!l2m_l2p_match_i.mshr_hit && l2m_l2p_alloc_ready_i) begin
          consume       = 1'b1;
          want_alloc    = 1'b1;
          alloc.tx      = p2_req.tx;
          alloc.epoch   = p2_req.epoch;
          alloc.origin  = OriginL1;
          alloc.l1_idx  = p2_req.idx;
          alloc.req     = (p2_req.req == ReqGetS) ? ReqGetS : ReqGetX;
          if (p2_hit_q && !hit_entry.kept && (p2_req.req != ReqGetS)) begin
            alloc.req                    = ReqUpgrade;
            tag_we                       = 1'b1;
            tag_wdata[p2_way_q].inflight = 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Ownership request: write-permission prefetch, dropped when not possible
      // -----------------------------------------------------------------------
      OpOwn: begin
        consume = 1'b1;
        if (!(p2_hit_q && !hit_entry.kept && owned(hit_entry.state))
            && !l2m_l2p_match_i.mshr_hit && l2m_l2p_alloc_ready_i) begin
          want_alloc   = 1'b1;
          alloc.tx     = sb_l2_own_i.tx;
          alloc.epoch  = tx_state_i.epoch;
          alloc.origin = OriginOwn;
          alloc.req    = ReqGetX;
          if (p2_hit_q && !hit_entry.kept) begin
            alloc.req                    = ReqUpgrade;
            tag_we                       = 1'b1;
            tag_wdata[p2_way_q].inflight = 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Fill from the L2 MSHRs
      // -----------------------------------------------------------------------
      OpFill: begin
        unique case (l2m_l2p_fill_i.kind)
          L2FillNack: begin
            consume   = 1'b1;
            fill_done = 1'b1;
            nack_l1   = l1_origin;
            if (p2_hit_q) begin
              tag_we                       = 1'b1;
              tag_wdata[p2_way_q].inflight = 1'b0;
              if (hit_entry.kept) begin
                tag_wdata[p2_way_q] = '0;
              end
            end
          end

          L2FillGrant: begin
            consume   = 1'b1;
            fill_done = 1'b1;
            if (p2_hit_q) begin
              tag_we                       = 1'b1;
              touch                        = 1'b1;
              tag_wdata[p2_way_q].state    = MesiM;
              tag_wdata[p2_way_q].kept     = 1'b0;
              tag_wdata[p2_way_q].inflight = 1'b0;
              if (l1_origin) begin
                tag_wdata[p2_way_q].hint = 1'b1;
                fq_alloc                 = 1'b1;
                fq_state                 = MesiE;
                ram_req                  = 1'b1;
                dest                     = DestFill;
              end
            end else begin
              nack_l1 = l1_origin;
            end
          end

          default: begin
            if (p2_hit_q || (p2_victim_kind_q == VictimFree)
                || ((p2_victim_kind_q == VictimClean) && (victim_entry.state == MesiS))) begin
              // Install over the line itself, a free way or a shared clean victim
              consume   = 1'b1;
              fill_done = 1'b1;
              touch     = 1'b1;
              tag_we    = 1'b1;
              ram_req   = 1'b1;
              ram_we    = 1'b1;
              if (!p2_hit_q) begin
                touch_way = p2_victim_way_q;
                ram_way   = p2_victim_way_q;
                tag_wdata[p2_victim_way_q] = '{
                  tag:      tag_of(p2_line_q),
                  state:    l2m_l2p_fill_i.state,
                  kept:     1'b0,
                  hint:     l1_origin,
                  tracked:  1'b0,
                  inflight: 1'b0
                };
              end else begin
                tag_wdata[p2_way_q].state    = l2m_l2p_fill_i.state;
                tag_wdata[p2_way_q].kept     = 1'b0;
                tag_wdata[p2_way_q].inflight = 1'b0;
                tag_wdata[p2_way_q].hint     = hit_entry.hint || l1_origin;
              end
              if (l1_origin) begin
                fq_alloc     = 1'b1;
                fq_with_data = 1'b1;
                fq_state     = owned(l2m_l2p_fill_i.state) ? MesiE : MesiS;
              end
            end else if (p2_victim_kind_q == VictimClean) begin
              // Owned victim: read it out to the writeback register, install on retry
              if (!wb_busy_q) begin
                wb_load                         = 1'b1;
                tag_we                          = 1'b1;
                tag_wdata[p2_victim_way_q]      = '0;
                ram_req                         = 1'b1;
                ram_way                         = p2_victim_way_q;
                dest                            = DestWb;
              end
            end else if (p2_victim_kind_q == VictimHinted) begin
              evict_load = !evict_valid_q && !fill_wait_q;
            end else if (p2_victim_kind_q == VictimTracked) begin
              capacity_set = 1'b1;
            end
          end
        endcase
      end

      default: begin
      end
    endcase

    if (!p2_valid_q) begin
      tag_we     = 1'b0;
      touch      = 1'b0;
      consume    = 1'b0;
      want_alloc = 1'b0;
      fq_alloc   = 1'b0;
      ram_req    = 1'b0;
      dest       = DestNone;
      wb_load    = 1'b0;
      fill_done  = 1'b0;
      nack_l1    = 1'b0;
      evict_load = 1'b0;
      capacity_set    = 1'b0;
        mark_tracked    = 1'b0;
    end
  end

  // Recent-use bits: set on use, the others clear once every way is set
  always_comb begin
    recent_wdata            = p2_recent_q;
    recent_wdata[touch_way] = 1'b1;
    if (recent_wdata == '1) begin
      recent_wdata            = '0;
      recent_wdata[touch_way] = 1'b1;
    end
  end

  assign recent_we = touch;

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

  assign l2_l1m_nack_valid_o = nack_l1;
  assign l2_l1m_nack_o       = l2m_l2p_fill_i.l1_idx;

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
  end

  assign l2p_snp_look_valid_o = p2_valid_q && (p2_op_q == OpSnoop)
                             && (p2_pass_q.op == SnpPassLookup);

  // ===========================================================================
  // Data arrays, one per beat: beat 0 in P2, beat 1 in P3
  // ===========================================================================

  beat_t ram0_rdata;
  beat_t ram1_rdata;

  bft_ram_1rw #(
    .Depth (DataDepth),
    .Width (BeatWidth)
  ) u_data_ram0 (
    .clk_i   (clk_i),
    .req_i   (ram_req),
    .we_i    (ram_we),
    .addr_i  ({p2_set, ram_way}),
    .wdata_i (ram_wdata[BeatWidth-1:0]),
    .rdata_o (ram0_rdata)
  );

  bft_ram_1rw #(
    .Depth (DataDepth),
    .Width (BeatWidth)
  ) u_data_ram1 (
    .clk_i   (clk_i),
    .req_i   (p3_ram_req_q),
    .we_i    (p3_ram_we_q),
    .addr_i  (p3_ram_addr_q),
    .wdata_i (p3_ram_wdata_q),
    .rdata_o (ram1_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q   <= 1'b0;
      p3_dest_q    <= DestNone;
      p3_ram_req_q <= 1'b0;
      p4_valid_q   <= 1'b0;
      p4_dest_q    <= DestNone;
    end else begin
      p3_valid_q   <= ram_req;
      p3_dest_q    <= dest;
      p3_ram_req_q <= ram_req;
      p4_valid_q   <= p3_valid_q;
      p4_dest_q    <= p3_dest_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_req) begin
      p3_ram_we_q    <= ram_we;
      p3_ram_addr_q  <= {p2_set, ram_way};
      p3_ram_wdata_q <= ram_wdata[LineWidth-1:BeatWidth];
      p3_ptr_q       <= fq_alloc_ptr;
      p3_idx_q       <= p2_pass_q.idx;
    end
    if (p3_valid_q) begin
      p4_ptr_q <= p3_ptr_q;
      p4_idx_q <= p3_idx_q;
    end
  end

  // ===========================================================================
  // Beats to the snoop handler
  // ===========================================================================

  assign l2p_snp_beat_valid_o[0] = p3_valid_q && (p3_dest_q == DestSnoop);
  assign l2p_snp_beat_valid_o[1] = p4_valid_q && (p4_dest_q == DestSnoop);
  assign l2p_snp_beat_o[0]       = '{idx: p3_idx_q, beat: 1'b0, data: ram0_rdata};
  assign l2p_snp_beat_o[1]       = '{idx: p4_idx_q, beat: 1'b1, data: ram1_rdata};

  // ===========================================================================
  // Fill queue to the L1
  // ===========================================================================

  bft_l2_fill_queue #(
    .Depth (FillQueueDepth)
  ) u_fill_queue (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .alloc_ptr_o        (fq_alloc_ptr),
    .free_o             (fq_free),
    .alloc_valid_i      (fq_alloc),
    .alloc_idx_i        ((p2_op_q == OpFill) ? l2m_l2p_fill_i.l1_idx : p2_req.idx),
    .alloc_line_i       (p2_line_q),
    .alloc_state_i      (fq_state),
    .alloc_data_valid_i (fq_with_data),
    .alloc_data_i       (fq_data),
    .beat0_valid_i      (p3_valid_q && (p3_dest_q == DestFill)),
    .beat0_ptr_i        (p3_ptr_q),
    .beat0_data_i       (ram0_rdata),
    .beat1_valid_i      (p4_valid_q && (p4_dest_q == DestFill)),
    .beat1_ptr_i        (p4_ptr_q),
    .beat1_data_i       (ram1_rdata),
    .l2_l1_fill_valid_o (l2_l1_fill_valid_o),
    .l1_l2_fill_ready_i (l1_l2_fill_ready_i),
    .l2_l1_fill_o       (l2_l1_fill_o),
    .busy_o             (fq_busy)
  );

  // ===========================================================================
  // Writeback register
  // ===========================================================================

  logic wb_send;

  assign wb_send = l2p_l2m_wb_valid_o && l2m_l2p_wb_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_busy_q  <= 1'b0;
      wb_beats_q <= '0;
    end else if (wb_load) begin
      wb_busy_q  <= 1'b1;
      wb_beats_q <= '0;
    end else begin
      if (wb_send) begin
        wb_busy_q <= 1'b0;
      end
      if (p3_valid_q && (p3_dest_q == DestWb)) begin
        wb_beats_q[0] <= 1'b1;
      end
      if (p4_valid_q && (p4_dest_q == DestWb)) begin
        wb_beats_q[1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_load) begin
      wb_line_q  <= {victim_entry.tag, p2_set};
      wb_dirty_q <= victim_entry.state == MesiM;
    end
    if (p3_valid_q && (p3_dest_q == DestWb)) begin
      wb_data_q[0] <= ram0_rdata;
    end
    if (p4_valid_q && (p4_dest_q == DestWb)) begin
      wb_data_q[1] <= ram1_rdata;
    end
  end

  assign l2p_l2m_wb_valid_o = wb_busy_q && (wb_beats_q == 2'b11);
  assign l2p_l2m_wb_o       = '{line: wb_line_q, dirty: wb_dirty_q, data: wb_data_q};

  always_comb begin
    l2p_snp_busy_o                     = '0;
    l2p_snp_busy_o[FillQueueDepth+1:0] = fq_busy;
    l2p_snp_busy_o[BusyLines-1]        = '{valid: wb_busy_q, line: wb_line_q};
  end

  // ===========================================================================
  // Current flags, inclusion probes and capacity
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
    end else if (gang_clear) begin
      current_q <= '0;
    end else if (mark_tracked) begin
      current_q[p2_set] <= 1'b1;
    end
  end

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
