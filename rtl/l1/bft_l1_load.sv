// =============================================================================
// bft_l1_load.sv : load queues, scheduler and both load pipelines
// =============================================================================

module bft_l1_load
  import bft_pkg::*;
  import bft_l1_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull,
  localparam int unsigned SetWidth = (L1Sets > 1) ? $clog2(L1Sets) : 1,
  localparam int unsigned TagWidth = LineAddrWidth - SetWidth,
  localparam int unsigned NumLocks = ProbeLocks
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  logic                                                    init_done_i,
  input  logic                                                    tx_active_i,
  input  epoch_t                                                  tx_epoch_i,
  input  logic                                                    abort_clear_i,
  input  logic                                                    commit_clear_i,

  // Core load ports
  input  logic       [NumLoadPorts-1:0]                           core_l1_ld_valid_i,
  output logic       [NumLoadPorts-1:0]                           l1_core_ld_ready_o,
  input  ld_req_t    [NumLoadPorts-1:0]                           core_l1_ld_i,
  output logic       [NumLoadPorts-1:0]                           l1_core_ld_valid_o,
  output ld_rsp_t    [NumLoadPorts-1:0]                           l1_core_ld_o,

  // Store buffer forwarding (request in L0, answer in L1)
  output logic       [NumLoadPorts-1:0]                           l1_sb_fwd_valid_o,
  output fwd_req_t   [NumLoadPorts-1:0]                           l1_sb_fwd_o,
  input  fwd_rsp_t   [NumLoadPorts-1:0]                           sb_l1_fwd_i,
  input  sb_ptr_t                                                 sb_l1_tail_i,
  input  sb_ptr_t                                                 sb_l1_head_i,

  // Miss hand-off
  output logic       [NumLoadPorts-1:0]                           l1_l1m_miss_valid_o,
  output miss_t      [NumLoadPorts-1:0]                           l1_l1m_miss_o,
  input  logic       [NumLoadPorts-1:0]                           l1m_l1_miss_ack_i,

  // Load answers from the L1 MSHRs
  input  logic       [NumLoadPorts-1:0]                           l1m_l1_ans_valid_i,
  output logic       [NumLoadPorts-1:0]                           l1_l1m_ans_ready_o,
  input  ld_rsp_t    [NumLoadPorts-1:0]                           l1m_l1_ans_i,
  input  logic       [NumLoadPorts-1:0]                           l1m_l1_ans_ended_i,

  // Line read holding the banks
  input  logic                                                    line_rd_start_i,
  input  logic                                                    line_rd_second_i,

  // Tag copies and bank rows of the issued loads
  output logic       [NumLoadPorts-1:0]                           issue_valid_o,
  output word_addr_t [NumLoadPorts-1:0]                           issue_addr_o,
  output logic       [NumLoadPorts-1:0]                           tag_rd_en_o,
  output logic       [NumLoadPorts-1:0][SetWidth-1:0]             tag_rd_set_o,
  input  logic       [NumLoadPorts-1:0][L1Ways-1:0][TagWidth-1:0] tag_rd_data_i,
  input  bank_row_t  [L1Banks-1:0]                                bank_rd_data_i,

  // Line state of stage L1 and the hits it records
  output logic       [NumLoadPorts-1:0][SetWidth-1:0]             state_rd_set_o,
  input  set_state_t [NumLoadPorts-1:0]                           state_rd_i,
  output logic       [NumLoadPorts-1:0]                           load_hit_valid_o,
  output logic       [NumLoadPorts-1:0][SetWidth-1:0]             load_hit_set_o,
  output l1_way_t    [NumLoadPorts-1:0]                           load_hit_way_o,
  output logic       [NumLoadPorts-1:0]                           load_hit_read_set_o,

  // Lines held by probe locks and the fill
  input  logic       [NumLocks-1:0]                               lock_valid_i,
  input  line_addr_t [NumLocks-1:0]                               lock_line_i,
  input  logic                                                    fill_busy_i,
  input  line_addr_t                                              fill_line_i,
  input  logic                                                    fill_set_hold_i,
  input  logic       [SetWidth-1:0]                               fill_set_i,

  // Loads of the looked line in the pipeline
  input  line_addr_t                                              look_line_i,
  output logic                                                    look_pending_read_o
);

  typedef logic [SetWidth-1:0] set_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Load queues and issue
  logic        [NumLoadPorts-1:0][LoadCands-1:0]                cand_valid;
  load_entry_t [NumLoadPorts-1:0][LoadCands-1:0]                cand_entry;
  logic        [NumLoadPorts-1:0][LoadCands-1:0][LoadCands-1:0] cand_older;
  logic        [NumLoadPorts-1:0]                               issue_hold;
  logic        [NumLoadPorts-1:0]                               issue_valid;
  logic        [NumLoadPorts-1:0][LoadCands-1:0]                issue_onehot;
  load_slot_t  [NumLoadPorts-1:0]                               issue_slot;
  load_entry_t [NumLoadPorts-1:0]                               issue_entry;
  logic        [NumLoadPorts-1:0]                               retire_valid;
  logic        [NumLoadPorts-1:0]                               replay_valid;

  // Load stage L1
  logic        [NumLoadPorts-1:0]                               l1_valid_q;
  load_stage_t [NumLoadPorts-1:0]                               l1_entry_q;
  load_slot_t  [NumLoadPorts-1:0]                               l1_slot_q;
  logic                                                         abort_seen_q;

  // ===========================================================================
  // Load queues and scheduler
  // ===========================================================================

  for (genvar port = 0; port < NumLoadPorts; port++) begin : g_ldq
    bft_l1_ldq u_ldq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .tx_active_i        (tx_active_i),
      .tx_epoch_i         (tx_epoch_i),
      .core_l1_ld_valid_i (core_l1_ld_valid_i[port]),
      .l1_core_ld_ready_o (l1_core_ld_ready_o[port]),
      .core_l1_ld_i       (core_l1_ld_i[port]),
      .sb_l1_tail_i       (sb_l1_tail_i),
      .sb_l1_head_i       (sb_l1_head_i),
      .cand_valid_o       (cand_valid[port]),
      .cand_entry_o       (cand_entry[port]),
      .cand_older_o       (cand_older[port]),
      .issue_valid_i      (issue_valid[port]),
      .issue_onehot_i     (issue_onehot[port]),
      .issue_slot_o       (issue_slot[port]),
      .issue_entry_o      (issue_entry[port]),
      .retire_valid_i     (retire_valid[port]),
      .retire_slot_i      (l1_slot_q[port]),
      .replay_valid_i     (replay_valid[port]),
      .replay_slot_i      (l1_slot_q[port])
    );

    // An MSHR answer that waits takes the response slot of the next cycle
    assign issue_hold[port] = !init_done_i || line_rd_start_i || line_rd_second_i
                              || (l1m_l1_ans_valid_i[port] && l1_valid_q[port]);
  end

  bft_l1_sched #(
    .L1Sets (L1Sets)
  ) u_sched (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cand_valid_i   (cand_valid),
    .cand_entry_i   (cand_entry),
    .cand_older_i   (cand_older),
    .hold_i         (issue_hold),
    .issue_valid_o  (issue_valid),
    .issue_onehot_o (issue_onehot)
  );

  // ===========================================================================
  // Stage L0 reads and forwarding request
  // ===========================================================================

  for (genvar port = 0; port < NumLoadPorts; port++) begin : g_l0
    assign issue_valid_o[port] = issue_valid[port];
    assign issue_addr_o[port]  = issue_entry[port].req.addr;
    assign tag_rd_en_o[port]   = issue_valid[port];
    assign tag_rd_set_o[port]  = issue_entry[port].req.addr[WordIdxWidth +: SetWidth];

    assign l1_sb_fwd_valid_o[port]       = issue_valid[port];
    assign l1_sb_fwd_o[port].addr        = issue_entry[port].req.addr;
    assign l1_sb_fwd_o[port].tail        = issue_entry[port].tail;
    assign l1_sb_fwd_o[port].no_older    = issue_entry[port].no_older;
  end

  // Stage L1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_valid_q   <= '0;
      abort_seen_q <= 1'b0;
    end else begin
      l1_valid_q   <= issue_valid;
      abort_seen_q <= abort_clear_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_entry_q <= '0;
      l1_slot_q  <= '0;
    end else begin
      for (int unsigned port = 0; port < NumLoadPorts; port++) begin
        if (issue_valid[port]) begin
          l1_entry_q[port].req     <= issue_entry[port].req;
          l1_entry_q[port].tx_live <= issue_entry[port].tx_live;
          l1_entry_q[port].epoch   <= issue_entry[port].epoch;
          l1_slot_q[port]          <= issue_slot[port];
        end
      end
    end
  end

  // ===========================================================================
  // Stage L1 hit, merge and miss hand-off
  // ===========================================================================

  logic       [NumLoadPorts-1:0] load_respond;
  ld_rsp_t    [NumLoadPorts-1:0] load_rsp;
  logic       [NumLoadPorts-1:0] l1_tx_pending;
  line_addr_t [NumLoadPorts-1:0] l1_line;

  for (genvar port = 0; port < NumLoadPorts; port++) begin : g_l1
    load_stage_t load;
    set_t        set;
    way_mask_t   hit_ways;
    logic        hit;
    l1_way_t     hit_way;
    word_t       line_word;
    word_t       merged;
    fwd_rsp_t    forward;
    logic        aborted;
    logic        full_forward;
    logic        forward_only;
    logic        stale_forward;
    logic        locked;
    logic        wait_line;
    logic        miss;

    assign load                 = l1_entry_q[port];
    assign l1_line[port]        = word_to_line(load.req.addr);
    assign set                  = l1_line[port][SetWidth-1:0];
    assign state_rd_set_o[port] = set;
    assign forward              = sb_l1_fwd_i[port];

    always_comb begin
      for (int unsigned way = 0; way < L1Ways; way++) begin
        hit_ways[way] = (state_rd_i[port][way].state != MesiI)
                        && (tag_rd_data_i[port][way] == l1_line[port][LineAddrWidth-1:SetWidth]);
      end
      hit       = |hit_ways;
      hit_way   = way_first(hit_ways);
      line_word = bank_rd_data_i[load.req.addr[1:0]][hit_way];
      for (int unsigned byte_index = 0; byte_index < ByteMaskWidth; byte_index++) begin
        merged[byte_index*8 +: 8] = forward.mask[byte_index]
                                    ? forward.data[byte_index*8 +: 8]
                                    : line_word[byte_index*8 +: 8];
      end
      locked = 1'b0;
      for (int unsigned lock = 0; lock < NumLocks; lock++) begin
        locked |= lock_valid_i[lock] && (lock_line_i[lock] == l1_line[port]);
      end
    end

    // A transactional load still here at the commit point is answered after it
    assign aborted      = load.req.tx && (!load.tx_live || !tx_active_i
                                          || (load.epoch != tx_epoch_i)
                                          || abort_clear_i || commit_clear_i);
    // Bytes forwarded in the cycle of an abort may come from the dropped transactional
    // stores, so such a load is issued again rather than answered or handed off
    assign stale_forward = abort_seen_q && (forward.mask != '0);
    assign full_forward  = &forward.mask;
    // Only a plain load is answered from the store buffer alone. A transactional one
    // still hits or misses, so its line joins the read set.
    assign forward_only  = full_forward && !load.req.tx;
    assign wait_line     = stale_forward || locked
                           || (fill_busy_i && (fill_line_i == l1_line[port]))
                           || (fill_set_hold_i && (fill_set_i == set))
                           || (hit && state_rd_i[port][hit_way].leaving);
    assign miss          = !aborted && !forward_only && !wait_line && !hit;

    assign load_respond[port] = l1_valid_q[port]
                                && (aborted || (forward_only && !stale_forward)
                                    || (hit && !wait_line));
    assign l1_l1m_miss_valid_o[port] = l1_valid_q[port] && miss;
    assign retire_valid[port]  = load_respond[port]
                                 || (l1_valid_q[port] && miss && l1m_l1_miss_ack_i[port]);
    assign replay_valid[port]  = l1_valid_q[port] && !load_respond[port] && !retire_valid[port];

    assign load_hit_valid_o[port]    = l1_valid_q[port] && !aborted && !forward_only
                                       && hit && !wait_line;
    assign load_hit_set_o[port]      = set;
    assign load_hit_way_o[port]      = hit_way;
    assign load_hit_read_set_o[port] = load.req.tx;

    assign load_rsp[port].id     = load.req.id;
    assign load_rsp[port].data   = aborted ? '0 : (forward_only ? forward.data : merged);
    assign load_rsp[port].status = aborted ? LdAborted : LdOk;

    always_comb begin
      l1_l1m_miss_o[port]          = '0;
      l1_l1m_miss_o[port].line     = l1_line[port];
      l1_l1m_miss_o[port].word     = load.req.addr[WordIdxWidth-1:0];
      l1_l1m_miss_o[port].kind     = MissLoad;
      l1_l1m_miss_o[port].req      = ReqGetS;
      l1_l1m_miss_o[port].port     = 1'(port);
      l1_l1m_miss_o[port].id       = load.req.id;
      l1_l1m_miss_o[port].tx       = load.req.tx;
      l1_l1m_miss_o[port].epoch    = load.epoch;
      l1_l1m_miss_o[port].fwd_data = forward.data;
      l1_l1m_miss_o[port].fwd_mask = forward.mask;
    end

    assign l1_tx_pending[port] = l1_valid_q[port] && load.tx_live;
  end

  // ===========================================================================
  // Stage L2 responses
  // ===========================================================================

  for (genvar port = 0; port < NumLoadPorts; port++) begin : g_l2
    logic ans_fire;

    assign l1_l1m_ans_ready_o[port] = init_done_i && !l1_valid_q[port];
    assign ans_fire                 = l1m_l1_ans_valid_i[port] && l1_l1m_ans_ready_o[port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        l1_core_ld_valid_o[port] <= 1'b0;
      end else begin
        l1_core_ld_valid_o[port] <= load_respond[port] || ans_fire;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        l1_core_ld_o[port] <= '0;
      end else if (load_respond[port]) begin
        l1_core_ld_o[port] <= load_rsp[port];
      end else if (ans_fire) begin
        l1_core_ld_o[port] <= l1m_l1_ans_i[port];
        if (l1m_l1_ans_ended_i[port]) begin
          l1_core_ld_o[port].status <= LdAborted;
          l1_core_ld_o[port].data   <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Loads of the looked line
  // ===========================================================================

  // Transactional loads of the looked line still in L0 or L1 count as read
  always_comb begin
    look_pending_read_o = 1'b0;
    for (int unsigned port = 0; port < NumLoadPorts; port++) begin
      look_pending_read_o |= l1_tx_pending[port] && (l1_line[port] == look_line_i);
      look_pending_read_o |= issue_valid[port] && issue_entry[port].tx_live
                             && (word_to_line(issue_entry[port].req.addr) == look_line_i);
    end
  end

endmodule
