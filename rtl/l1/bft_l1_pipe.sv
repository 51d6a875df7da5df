// =============================================================================
// bft_l1_pipe.sv : L1 load pipelines, store drain, fills, victims, probes
// =============================================================================

module bft_l1_pipe
  import bft_pkg::*;
  import bft_l1_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          init_done_i,
  input  tx_state_t                     tx_state_i,
  input  gang_t                         ac_gang_i,

  // Core load ports
  input  logic     [NumLoadPorts-1:0]   core_l1_ld_valid_i,
  output logic     [NumLoadPorts-1:0]   l1_core_ld_ready_o,
  input  ld_req_t  [NumLoadPorts-1:0]   core_l1_ld_i,
  output logic     [NumLoadPorts-1:0]   l1_core_ld_valid_o,
  output ld_rsp_t  [NumLoadPorts-1:0]   l1_core_ld_o,

  // Store buffer forwarding (request in L0, answer in L1)
  output logic     [NumLoadPorts-1:0]   l1_sb_fwd_valid_o,
  output fwd_req_t [NumLoadPorts-1:0]   l1_sb_fwd_o,
  input  fwd_rsp_t [NumLoadPorts-1:0]   sb_l1_fwd_i,
  input  sb_ptr_t                       sb_l1_tail_i,
  input  sb_ptr_t                       sb_l1_head_i,

  // Store buffer drain
  input  logic                          sb_l1_drain_valid_i,
  output logic                          l1_sb_drain_ready_o,
  input  drain_req_t                    sb_l1_drain_i,
  output logic                          l1_sb_drain_rsp_valid_o,
  output drain_rsp_t                    l1_sb_drain_rsp_o,
  output logic                          l1_sb_merge_valid_o,
  output sb_ptr_t                       l1_sb_merge_ptr_o,

  // Miss hand-off of both load pipelines and the drain
  output logic     [2:0]                l1_l1m_miss_valid_o,
  output miss_t    [2:0]                l1_l1m_miss_o,
  input  logic     [2:0]                l1m_l1_miss_ack_i,

  // Load answers from the L1 MSHRs
  input  logic     [NumLoadPorts-1:0]   l1m_l1_ans_valid_i,
  output logic     [NumLoadPorts-1:0]   l1_l1m_ans_ready_o,
  input  ld_rsp_t  [NumLoadPorts-1:0]   l1m_l1_ans_i,
  input  logic     [NumLoadPorts-1:0]   l1m_l1_ans_ended_i,

  // Fills from the L2
  input  logic                          l2_l1_fill_valid_i,
  output logic                          l1_l2_fill_ready_o,
  input  fill_t                         l2_l1_fill_i,
  input  logic [L1MshrEntries-1:0]      l1m_l1_tx_read_i,
  output logic                          l1_l1m_fill_done_valid_o,
  output fill_done_t                    l1_l1m_fill_done_o,

  // Victims to the L2
  output logic                          l1_l2_victim_valid_o,
  input  logic                          l2_l1_victim_ready_i,
  output victim_t                       l1_l2_victim_o,

  // Clean-copy push to the L2
  output logic                          l1_l2_push_valid_o,
  input  logic                          l2_l1_push_ready_i,
  output push_t                         l1_l2_push_o,
  input  logic                          l2_l1_push_rsp_valid_i,
  input  push_rsp_t                     l2_l1_push_rsp_i,

  // Probe port from the snoop handler
  input  logic                          snp_l1_look_valid_i,
  output logic                          l1_snp_look_ready_o,
  input  probe_look_t                   snp_l1_look_i,
  output logic                          l1_snp_look_valid_o,
  output probe_look_rsp_t               l1_snp_look_o,
  input  logic                          snp_l1_act_valid_i,
  output logic                          l1_snp_act_ready_o,
  input  probe_act_t                    snp_l1_act_i,
  output logic                          l1_snp_act_valid_o,
  output probe_act_rsp_t                l1_snp_act_o,
  output beat_t                         l1_snp_act_beat_o,
  input  logic                          snp_l1_read_hold_i,
  output logic                          l1_snp_fill_wait_o,

  // Every way of a set holds a write-set line
  output logic                          l1_ac_capacity_o
);

  localparam int unsigned SetWidth    = (L1Sets > 1) ? $clog2(L1Sets) : 1;
  localparam int unsigned TagWidth    = LineAddrWidth - SetWidth;
  localparam int unsigned NumLocks    = ProbeLocks;
  localparam int unsigned RowWidth    = SetWidth + 1;
  localparam int unsigned NumTagCopy  = 4;
  localparam int unsigned NumReads    = 6;
  localparam int unsigned BankWidth   = L1Ways * WordWidth;
  localparam int unsigned BankMask    = L1Ways * ByteMaskWidth;

  // Tag copies
  localparam int unsigned CopyDrain   = 2;
  localparam int unsigned CopyProbe   = 3;

  // Line state read ports
  localparam int unsigned ReadDrain   = 2;
  localparam int unsigned ReadLook    = 3;
  localparam int unsigned ReadFill    = 4;
  localparam int unsigned ReadAct     = 5;

  // Line read requesters, highest priority first
  localparam int unsigned NumLineRd   = 3;
  localparam int unsigned LineRdAct   = 0;
  localparam int unsigned LineRdFill  = 1;
  localparam int unsigned LineRdPush  = 2;

  typedef logic [SetWidth-1:0]             set_t;
  typedef logic [TagWidth-1:0]             tag_t;
  typedef logic [L1Ways-1:0][TagWidth-1:0] tag_row_t;

  // ===========================================================================
  // Declarations
  // ===========================================================================

  // Issued loads
  logic        [NumLoadPorts-1:0]                               issue_valid;
  word_addr_t  [NumLoadPorts-1:0]                               issue_addr;

  // Arrays
  logic        [NumTagCopy-1:0]                                 tag_rd_en;
  set_t        [NumTagCopy-1:0]                                 tag_rd_set;
  tag_row_t    [NumTagCopy-1:0]                                 tag_rd_data;
  logic                                                         tag_wr_valid;
  tag_t                                                         tag_wr_tag;
  logic        [L1Banks-1:0]                                    bank_rd_en;
  logic        [L1Banks-1:0][RowWidth-1:0]                      bank_rd_row;
  bank_row_t   [L1Banks-1:0]                                    bank_rd_data;
  logic        [L1Banks-1:0]                                    bank_wr_en;
  logic        [L1Banks-1:0][RowWidth-1:0]                      bank_wr_row;
  logic        [L1Banks-1:0][BankWidth-1:0]                     bank_wr_data;
  logic        [L1Banks-1:0][BankMask-1:0]                      bank_wr_mask;

  // Line state
  set_t        [NumReads-1:0]                                   state_rd_set;
  set_state_t  [NumReads-1:0]                                   state_rd;
  plru_t                                                        fill_plru;
  logic        [NumLoadPorts-1:0]                               load_hit_valid;
  set_t        [NumLoadPorts-1:0]                               load_hit_set;
  l1_way_t     [NumLoadPorts-1:0]                               load_hit_way;
  logic        [NumLoadPorts-1:0]                               load_hit_read_set;

  // Fill
  logic        fill_tag_rd_en;
  set_t        fill_set;
  line_addr_t  fill_line;
  l1_way_t     fill_way;
  logic        fill_busy;
  logic        fill_set_hold;
  logic        fill_tag_busy;
  logic        install_due;
  logic        fill_line_locked;
  logic        fill_line_locked_q;
  logic        fill_end_valid;
  way_mask_t   fill_ways_locked;
  way_mask_t   fill_ways_busy;
  logic        fill_bank_wr_valid;
  logic        fill_wr_pending;
  logic        fill_wr_refused;
  logic        fill_bank_wr_half;
  l1_way_t     fill_bank_wr_way;
  beat_t       fill_bank_wr_data;
  logic        leave_valid;
  l1_way_t     leave_way;
  logic        gone_valid;
  logic        install_valid;
  mesi_e       install_state;
  logic        install_read_set;
  logic        install_write_set;
  logic        drop_valid;

  // Missed drain written by the fill
  logic        merge_armed;
  line_addr_t  merge_line;
  logic [WordIdxWidth-1:0] merge_word;
  word_t       merge_data;
  byte_mask_t  merge_mask;
  logic        merge_tx;
  logic        merge_install;
  logic        merge_kill;

  // Drain
  logic        drain_tag_rd_en;
  set_t        drain_tag_rd_set;
  set_t        d1_set;
  line_addr_t  d1_line;
  logic        d1_hold;
  logic        drain_wr_valid;
  set_t        drain_wr_set;
  logic        drain_wr_half;
  logic [1:0]  drain_wr_bank;
  l1_way_t     drain_wr_way;
  word_t       drain_wr_data;
  byte_mask_t  drain_wr_mask;
  logic        drain_wr_set_w;
  logic        d2_busy;
  set_t        d2_set;
  l1_way_t     d2_way;
  logic        push_busy;
  set_t        push_set;
  l1_way_t     push_way;
  logic        clean_valid;

  // Probe
  logic        probe_tag_rd_en;
  set_t        probe_tag_rd_set;
  set_t        look_set;
  line_addr_t  look_line;
  logic        look_pending_read;
  logic        install_look;
  logic        fill_tag_wait_q;
  logic        fill_line_rd_req;
  logic        push_line_rd_req;
  set_t        act_set;
  logic        act_apply;
  l1_way_t     act_way;
  probe_action_e act_action;
  logic        act_cancel;
  line_addr_t  act_line;
  logic        look_fire;
  logic        [NumLocks-1:0] lock_valid;
  line_addr_t  [NumLocks-1:0] lock_line;
  logic        [NumLocks-1:0] lock_hit;
  l1_way_t     [NumLocks-1:0] lock_way;

  // Line reads
  logic        [NumLineRd-1:0] line_rd_req;
  logic        [NumLineRd-1:0] line_rd_gnt;
  logic        [NumLineRd-1:0] line_rd_done;
  set_t        [NumLineRd-1:0] line_rd_req_set;
  l1_way_t     [NumLineRd-1:0] line_rd_req_way;
  logic        line_rd_start;
  logic        line_rd_idle;
  logic        line_rd_second;
  line_data_t  line_rd_data;

  // ===========================================================================
  // Load pipelines
  // ===========================================================================

  bft_l1_load #(
    .L1Sets (L1Sets)
  ) u_load (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_i         (init_done_i),
    .tx_active_i         (tx_state_i.active),
    .tx_epoch_i          (tx_state_i.epoch),
    .abort_clear_i       (ac_gang_i.abort_clear),
    .commit_clear_i      (ac_gang_i.commit_clear),
    .core_l1_ld_valid_i  (core_l1_ld_valid_i),
    .l1_core_ld_ready_o  (l1_core_ld_ready_o),
    .core_l1_ld_i        (core_l1_ld_i),
    .l1_core_ld_valid_o  (l1_core_ld_valid_o),
    .l1_core_ld_o        (l1_core_ld_o),
    .l1_sb_fwd_valid_o   (l1_sb_fwd_valid_o),
    .l1_sb_fwd_o         (l1_sb_fwd_o),
    .sb_l1_fwd_i         (sb_l1_fwd_i),
    .sb_l1_tail_i        (sb_l1_tail_i),
    .sb_l1_head_i        (sb_l1_head_i),
    .l1_l1m_miss_valid_o (l1_l1m_miss_valid_o[NumLoadPorts-1:0]),
    .l1_l1m_miss_o       (l1_l1m_miss_o[NumLoadPorts-1:0]),
    .l1m_l1_miss_ack_i   (l1m_l1_miss_ack_i[NumLoadPorts-1:0]),
    .l1m_l1_ans_valid_i  (l1m_l1_ans_valid_i),
    .l1_l1m_ans_ready_o  (l1_l1m_ans_ready_o),
    .l1m_l1_ans_i        (l1m_l1_ans_i),
    .l1m_l1_ans_ended_i  (l1m_l1_ans_ended_i),
    .line_rd_start_i     (line_rd_start),
    .line_rd_second_i    (line_rd_second),
    .issue_valid_o       (issue_valid),
    .issue_addr_o        (issue_addr),
    .tag_rd_en_o         (tag_rd_en[NumLoadPorts-1:0]),
    .tag_rd_set_o        (tag_rd_set[NumLoadPorts-1:0]),
    .tag_rd_data_i       (tag_rd_data[NumLoadPorts-1:0]),
    .bank_rd_data_i      (bank_rd_data),
    .state_rd_set_o      (state_rd_set[NumLoadPorts-1:0]),
    .state_rd_i          (state_rd[NumLoadPorts-1:0]),
    .load_hit_valid_o    (load_hit_valid),
    .load_hit_set_o      (load_hit_set),
    .load_hit_way_o      (load_hit_way),
    .load_hit_read_set_o (load_hit_read_set),
    .lock_valid_i        (lock_valid),
    .lock_line_i         (lock_line),
    .fill_busy_i         (fill_busy),
    .fill_line_i         (fill_line),
    .fill_set_hold_i     (fill_set_hold),
    .fill_set_i          (fill_set),
    .look_line_i         (look_line),
    .look_pending_read_o (look_pending_read)
  );

  // ===========================================================================
  // Tag copies and data banks
  // ===========================================================================

  assign tag_rd_en[CopyDrain]  = drain_tag_rd_en;
  assign tag_rd_set[CopyDrain] = drain_tag_rd_set;
  assign tag_rd_en[CopyProbe]  = fill_tag_rd_en || probe_tag_rd_en;
  assign tag_rd_set[CopyProbe] = probe_tag_rd_en ? probe_tag_rd_set : fill_set;

  bft_l1_bank_ports #(
    .L1Sets    (L1Sets),
    .NumLineRd (NumLineRd)
  ) u_bank_ports (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .issue_valid_i     (issue_valid),
    .issue_addr_i      (issue_addr),
    .line_rd_req_i     (line_rd_req),
    .line_rd_req_set_i (line_rd_req_set),
    .line_rd_req_way_i (line_rd_req_way),
    .line_rd_gnt_o     (line_rd_gnt),
    .line_rd_done_o    (line_rd_done),
    .line_rd_data_o    (line_rd_data),
    .line_rd_idle_o    (line_rd_idle),
    .line_rd_start_o   (line_rd_start),
    .line_rd_second_o  (line_rd_second),
    .fill_wr_valid_i   (fill_bank_wr_valid),
    .fill_wr_set_i     (fill_set),
    .fill_wr_half_i    (fill_bank_wr_half),
    .fill_wr_way_i     (fill_bank_wr_way),
    .fill_wr_data_i    (fill_bank_wr_data),
    .drain_wr_valid_i  (drain_wr_valid),
    .drain_wr_set_i    (drain_wr_set),
    .drain_wr_half_i   (drain_wr_half),
    .drain_wr_bank_i   (drain_wr_bank),
    .drain_wr_way_i    (drain_wr_way),
    .drain_wr_data_i   (drain_wr_data),
    .drain_wr_mask_i   (drain_wr_mask),
    .bank_rd_en_o      (bank_rd_en),
    .bank_rd_row_o     (bank_rd_row),
    .bank_rd_data_i    (bank_rd_data),
    .bank_wr_en_o      (bank_wr_en),
    .bank_wr_row_o     (bank_wr_row),
    .bank_wr_data_o    (bank_wr_data),
    .bank_wr_mask_o    (bank_wr_mask)
  );

  // RAM macros stay at this level, so their instance names do not change with
  // the logic around them
  for (genvar copy = 0; copy < NumTagCopy; copy++) begin : g_tag
    bft_ram_1r1w #(
      .Depth     (L1Sets),
      .Width     (L1Ways * TagWidth),
      .MaskWidth (L1Ways)
    ) u_tag (
      .clk_i     (clk_i),
      .rd_en_i   (tag_rd_en[copy]),
      .rd_addr_i (tag_rd_set[copy]),
      .rd_data_o (tag_rd_data[copy]),
      .wr_en_i   (tag_wr_valid),
      .wr_addr_i (fill_set),
      .wr_data_i ({L1Ways{tag_wr_tag}}),
      .wr_mask_i (way_mask_t'(1) << fill_way)
    );
  end

  for (genvar bank = 0; bank < L1Banks; bank++) begin : g_bank
    bft_ram_1r1w #(
      .Depth     (2 * L1Sets),
      .Width     (BankWidth),
      .MaskWidth (BankMask)
    ) u_bank (
      .clk_i     (clk_i),
      .rd_en_i   (bank_rd_en[bank]),
      .rd_addr_i (bank_rd_row[bank]),
      .rd_data_o (bank_rd_data[bank]),
      .wr_en_i   (bank_wr_en[bank]),
      .wr_addr_i (bank_wr_row[bank]),
      .wr_data_i (bank_wr_data[bank]),
      .wr_mask_i (bank_wr_mask[bank])
    );
  end

  // ===========================================================================
  // Line state
  // ===========================================================================

  assign state_rd_set[ReadDrain] = d1_set;
  assign state_rd_set[ReadLook]  = look_set;
  assign state_rd_set[ReadFill]  = fill_set;
  assign state_rd_set[ReadAct]   = act_set;

  bft_l1_state #(
    .L1Sets   (L1Sets),
    .NumReads (NumReads)
  ) u_state (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ac_gang_i           (ac_gang_i),
    .rd_set_i            (state_rd_set),
    .rd_state_o          (state_rd),
    .plru_set_i          (fill_set),
    .plru_o              (fill_plru),
    .load_hit_valid_i    (load_hit_valid),
    .load_hit_set_i      (load_hit_set),
    .load_hit_way_i      (load_hit_way),
    .load_hit_read_set_i (load_hit_read_set),
    .drain_write_valid_i (drain_wr_valid),
    .drain_write_set_i   (drain_wr_set),
    .drain_write_way_i   (drain_wr_way),
    .drain_write_set_w_i (drain_wr_set_w),
    .leave_valid_i       (leave_valid),
    .leave_set_i         (fill_set),
    .leave_way_i         (leave_way),
    .gone_valid_i        (gone_valid),
    .gone_set_i          (fill_set),
    .gone_way_i          (fill_way),
    .install_valid_i     (install_valid),
    .install_set_i       (fill_set),
    .install_way_i       (fill_way),
    .install_state_i     (install_state),
    .install_read_set_i  (install_read_set),
    .install_write_set_i (install_write_set),
    .drop_valid_i        (drop_valid),
    .act_valid_i         (act_apply),
    .act_set_i           (act_set),
    .act_way_i           (act_way),
    .act_action_i        (act_action),
    .clean_valid_i       (clean_valid),
    .clean_set_i         (push_set),
    .clean_way_i         (push_way)
  );

  // ===========================================================================
  // Fill and victim
  // ===========================================================================

  always_comb begin
    fill_line_locked = 1'b0;
    fill_ways_locked = '0;
    fill_ways_busy   = '0;
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      fill_line_locked |= lock_valid[lock] && (lock_line[lock] == fill_line);
      if (lock_hit[lock] && (lock_line[lock][SetWidth-1:0] == fill_set)) begin
        fill_ways_locked[lock_way[lock]] = 1'b1;
      end
    end
    if (d2_busy && (d2_set == fill_set)) begin
      fill_ways_busy[d2_way] = 1'b1;
    end
    if (push_busy && (push_set == fill_set)) begin
      fill_ways_busy[push_way] = 1'b1;
    end
  end

  // Registered for the install, which waits while a probe holds its line. A
  // look of this cycle counts, and a lock freed this cycle still counts once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_line_locked_q <= 1'b0;
    end else begin
      fill_line_locked_q <= fill_line_locked
                            || (look_fire && (snp_l1_look_i.line == fill_line));
    end
  end

  bft_l1_fill #(
    .L1Sets (L1Sets)
  ) u_fill (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .init_done_i              (init_done_i),
    .tx_active_i              (tx_state_i.active),
    .tx_epoch_i               (tx_state_i.epoch),
    .gang_clear_i             (ac_gang_i.commit_clear || ac_gang_i.abort_clear),
    .abort_clear_i            (ac_gang_i.abort_clear),
    .l2_l1_fill_valid_i       (l2_l1_fill_valid_i),
    .l1_l2_fill_ready_o       (l1_l2_fill_ready_o),
    .l2_l1_fill_i             (l2_l1_fill_i),
    .l1m_l1_tx_read_i         (l1m_l1_tx_read_i),
    .l1_l1m_fill_done_valid_o (l1_l1m_fill_done_valid_o),
    .l1_l1m_fill_done_o       (l1_l1m_fill_done_o),
    .tag_rd_en_o              (fill_tag_rd_en),
    .tag_rd_taken_i           (look_fire),
    .fill_set_o               (fill_set),
    .tag_rd_data_i            (tag_rd_data[CopyProbe]),
    .set_state_i              (state_rd[ReadFill]),
    .plru_i                   (fill_plru),
    .line_locked_i            (fill_line_locked),
    .line_locked_q_i          (fill_line_locked_q),
    .install_held_i           (install_look),
    .ways_locked_i            (fill_ways_locked),
    .ways_busy_i              (fill_ways_busy),
    .merge_armed_i            (merge_armed),
    .merge_line_i             (merge_line),
    .merge_word_i             (merge_word),
    .merge_data_i             (merge_data),
    .merge_mask_i             (merge_mask),
    .merge_tx_i               (merge_tx),
    .merge_install_o          (merge_install),
    .merge_kill_o             (merge_kill),
    .act_valid_i              (act_apply),
    .act_set_i                (act_set),
    .act_way_i                (act_way),
    .act_action_i             (act_action),
    .act_cancel_i             (act_cancel),
    .act_line_i               (act_line),
    .line_rd_req_o            (fill_line_rd_req),
    .line_rd_way_o            (line_rd_req_way[LineRdFill]),
    .line_rd_gnt_i            (line_rd_gnt[LineRdFill]),
    .line_rd_done_i           (line_rd_done[LineRdFill]),
    .line_rd_data_i           (line_rd_data),
    .l1_l2_victim_valid_o     (l1_l2_victim_valid_o),
    .l2_l1_victim_ready_i     (l2_l1_victim_ready_i),
    .l1_l2_victim_o           (l1_l2_victim_o),
    .bank_wr_stall_i          (drain_wr_valid),
    .bank_wr_pending_o        (fill_wr_pending),
    .bank_wr_valid_o          (fill_bank_wr_valid),
    .bank_wr_half_o           (fill_bank_wr_half),
    .bank_wr_way_o            (fill_bank_wr_way),
    .bank_wr_data_o           (fill_bank_wr_data),
    .tag_wr_valid_o           (tag_wr_valid),
    .tag_wr_tag_o             (tag_wr_tag),
    .leave_valid_o            (leave_valid),
    .leave_way_o              (leave_way),
    .gone_valid_o             (gone_valid),
    .install_valid_o          (install_valid),
    .end_valid_o              (fill_end_valid),
    .install_state_o          (install_state),
    .install_read_set_o       (install_read_set),
    .install_write_set_o      (install_write_set),
    .drop_valid_o             (drop_valid),
    .fill_way_o               (fill_way),
    .fill_busy_o              (fill_busy),
    .fill_line_o              (fill_line),
    .fill_set_hold_o          (fill_set_hold),
    .fill_tag_busy_o          (fill_tag_busy),
    .install_due_o            (install_due),
    .l1_ac_capacity_o         (l1_ac_capacity_o)
  );

  assign line_rd_req_set[LineRdFill] = fill_set;

  // A fill beat refused by a drain write holds off new drains for a cycle
  assign fill_wr_refused = fill_wr_pending && drain_wr_valid;

  // ===========================================================================
  // Store drain and push
  // ===========================================================================

  always_comb begin
    d1_hold = (look_fire && (snp_l1_look_i.line == d1_line))
              || (fill_busy && (fill_line == d1_line))
              || (fill_set_hold && (fill_set == d1_set));
    for (int unsigned lock = 0; lock < NumLocks; lock++) begin
      d1_hold |= lock_valid[lock] && (lock_line[lock] == d1_line);
    end
  end

  bft_l1_drain #(
    .L1Sets (L1Sets)
  ) u_drain (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .init_done_i             (init_done_i),
    .tx_active_i             (tx_state_i.active),
    .tx_epoch_i              (tx_state_i.epoch),
    .abort_clear_i           (ac_gang_i.abort_clear),
    .commit_clear_i          (ac_gang_i.commit_clear),
    .fill_wr_refused_i       (fill_wr_refused),
    .sb_l1_drain_valid_i     (sb_l1_drain_valid_i),
    .l1_sb_drain_ready_o     (l1_sb_drain_ready_o),
    .sb_l1_drain_i           (sb_l1_drain_i),
    .l1_sb_drain_rsp_valid_o (l1_sb_drain_rsp_valid_o),
    .l1_sb_drain_rsp_o       (l1_sb_drain_rsp_o),
    .sb_l1_tail_i            (sb_l1_tail_i),
    .sb_l1_head_i            (sb_l1_head_i),
    .tag_rd_en_o             (drain_tag_rd_en),
    .tag_rd_set_o            (drain_tag_rd_set),
    .tag_rd_data_i           (tag_rd_data[CopyDrain]),
    .d1_set_o                (d1_set),
    .d1_line_o               (d1_line),
    .set_state_i             (state_rd[ReadDrain]),
    .d1_hold_i               (d1_hold),
    .miss_valid_o            (l1_l1m_miss_valid_o[2]),
    .miss_o                  (l1_l1m_miss_o[2]),
    .miss_ack_i              (l1m_l1_miss_ack_i[2]),
    .bank_wr_valid_o         (drain_wr_valid),
    .bank_wr_set_o           (drain_wr_set),
    .bank_wr_half_o          (drain_wr_half),
    .bank_wr_bank_o          (drain_wr_bank),
    .bank_wr_way_o           (drain_wr_way),
    .bank_wr_data_o          (drain_wr_data),
    .bank_wr_mask_o          (drain_wr_mask),
    .state_wr_set_w_o        (drain_wr_set_w),
    .d2_busy_o               (d2_busy),
    .d2_set_o                (d2_set),
    .d2_way_o                (d2_way),
    .push_busy_o             (push_busy),
    .push_set_o              (push_set),
    .push_way_o              (push_way),
    .merge_armed_o           (merge_armed),
    .merge_line_o            (merge_line),
    .merge_word_o            (merge_word),
    .merge_data_o            (merge_data),
    .merge_mask_o            (merge_mask),
    .merge_tx_o              (merge_tx),
    .merge_install_i         (merge_install),
    .merge_kill_i            (merge_kill),
    .fill_end_valid_i        (fill_end_valid),
    .fill_end_line_i         (fill_line),
    .l1_sb_merge_valid_o     (l1_sb_merge_valid_o),
    .l1_sb_merge_ptr_o       (l1_sb_merge_ptr_o),
    .act_valid_i             (act_apply),
    .act_set_i               (act_set),
    .act_way_i               (act_way),
    .act_action_i            (act_action),
    .line_rd_req_o           (push_line_rd_req),
    .line_rd_gnt_i           (line_rd_gnt[LineRdPush]),
    .line_rd_done_i          (line_rd_done[LineRdPush]),
    .line_rd_data_i          (line_rd_data),
    .l1_l2_push_valid_o      (l1_l2_push_valid_o),
    .l2_l1_push_ready_i      (l2_l1_push_ready_i),
    .l1_l2_push_o            (l1_l2_push_o),
    .l2_l1_push_rsp_valid_i  (l2_l1_push_rsp_valid_i),
    .l2_l1_push_rsp_i        (l2_l1_push_rsp_i),
    .clean_valid_o           (clean_valid)
  );

  // A line read started now would make the act of a conflicting forward
  // decided now wait, so victim and push reads hold off for the cycle
  assign line_rd_req[LineRdFill] = fill_line_rd_req && !snp_l1_read_hold_i;
  assign line_rd_req[LineRdPush] = push_line_rd_req && !snp_l1_read_hold_i;

  assign line_rd_req_set[LineRdPush] = push_set;
  assign line_rd_req_way[LineRdPush] = push_way;

  // ===========================================================================
  // Probe port
  // ===========================================================================

  // A look takes the shared tag copy ahead of the fill's tag read and ahead of
  // an install of its set, whose tag write would change the set under the read.
  // An offered look always finds a free lock, so its valid stands for the fire
  // and keeps the ready off the install path.
  assign install_look = snp_l1_look_valid_i && (snp_l1_look_i.line[SetWidth-1:0] == fill_set);

  // The snoop handler holds SNP while a fill waits for the tag copy or for a
  // look of its set, so the looks run out within a few cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_tag_wait_q <= 1'b0;
    end else begin
      fill_tag_wait_q <= (fill_tag_busy && look_fire) || (install_due && install_look);
    end
  end

  assign l1_snp_fill_wait_o = fill_tag_wait_q;

  bft_l1_probe #(
    .L1Sets (L1Sets)
  ) u_probe (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_i         (init_done_i),
    .snp_l1_look_valid_i (snp_l1_look_valid_i),
    .l1_snp_look_ready_o (l1_snp_look_ready_o),
    .snp_l1_look_i       (snp_l1_look_i),
    .l1_snp_look_valid_o (l1_snp_look_valid_o),
    .l1_snp_look_o       (l1_snp_look_o),
    .snp_l1_act_valid_i  (snp_l1_act_valid_i),
    .l1_snp_act_ready_o  (l1_snp_act_ready_o),
    .snp_l1_act_i        (snp_l1_act_i),
    .l1_snp_act_valid_o  (l1_snp_act_valid_o),
    .l1_snp_act_o        (l1_snp_act_o),
    .l1_snp_act_beat_o   (l1_snp_act_beat_o),
    .tag_rd_en_o         (probe_tag_rd_en),
    .tag_rd_set_o        (probe_tag_rd_set),
    .tag_rd_data_i       (tag_rd_data[CopyProbe]),
    .look_set_o          (look_set),
    .look_line_o         (look_line),
    .look_state_i        (state_rd[ReadLook]),
    .look_pending_read_i (look_pending_read),
    .act_set_o           (act_set),
    .act_state_i         (state_rd[ReadAct]),
    .gone_valid_i        (gone_valid),
    .gone_set_i          (fill_set),
    .gone_way_i          (fill_way),
    .lock_valid_o        (lock_valid),
    .lock_line_o         (lock_line),
    .lock_hit_o          (lock_hit),
    .lock_way_o          (lock_way),
    .look_fire_o         (look_fire),
    .act_apply_o         (act_apply),
    .act_way_o           (act_way),
    .act_action_o        (act_action),
    .act_cancel_o        (act_cancel),
    .act_line_o          (act_line),
    .line_rd_idle_i      (line_rd_idle),
    .line_rd_req_o       (line_rd_req[LineRdAct]),
    .line_rd_way_o       (line_rd_req_way[LineRdAct]),
    .line_rd_done_i      (line_rd_done[LineRdAct]),
    .line_rd_data_i      (line_rd_data)
  );

  assign line_rd_req_set[LineRdAct] = act_set;

  // Levels and policy belong to the conflict logic, not to the L1
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_tx_state;
  assign unused_tx_state = ^{tx_state_i.level, tx_state_i.stalled, tx_state_i.chain_policy,
                             tx_state_i.init_level, tx_state_i.sig_enable};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
