// =============================================================================
// bft_top.sv : Beaufort-HTM data-cache subsystem top level
// =============================================================================

module bft_top
  import bft_pkg::*;
#(
  parameter int unsigned L1Sets       = L1SetsFull,
  parameter int unsigned L2Sets       = L2SetsFull,
  parameter int unsigned ApbAddrWidth = 12
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  core_id_t                      core_id_i,

  // Core load ports
  input  logic     [NumLoadPorts-1:0]   core_ld_valid_i,
  output logic     [NumLoadPorts-1:0]   core_ld_ready_o,
  input  ld_req_t  [NumLoadPorts-1:0]   core_ld_req_i,
  output logic     [NumLoadPorts-1:0]   core_ld_rsp_valid_o,
  output ld_rsp_t  [NumLoadPorts-1:0]   core_ld_rsp_o,

  // Core store port
  input  logic                          core_st_valid_i,
  output logic                          core_st_ready_o,
  input  st_req_t                       core_st_req_i,

  // Core command port
  input  logic                          core_cmd_valid_i,
  output logic                          core_cmd_ready_o,
  input  cmd_req_t                      core_cmd_req_i,
  output logic                          core_cmd_rsp_valid_o,
  output cmd_rsp_t                      core_cmd_rsp_o,

  // Restart handshake
  output logic                          core_restart_valid_o,
  input  logic                          core_restart_ready_i,
  output restart_t                      core_restart_o,

  // APB slave
  input  logic                          apb_psel_i,
  input  logic                          apb_penable_i,
  input  logic                          apb_pwrite_i,
  input  logic     [ApbAddrWidth-1:0]   apb_paddr_i,
  input  logic     [31:0]               apb_pwdata_i,
  output logic                          apb_pready_o,
  output logic     [31:0]               apb_prdata_o,
  output logic                          apb_pslverr_o,

  // Fabric channels
  output logic                          fab_req_valid_o,
  input  logic                          fab_req_ready_i,
  output fab_flit_t                     fab_req_o,
  input  logic                          fab_snp_valid_i,
  output logic                          fab_snp_ready_o,
  input  fab_flit_t                     fab_snp_i,
  output logic                          fab_rsp_valid_o,
  input  logic                          fab_rsp_ready_i,
  output fab_flit_t                     fab_rsp_o,
  input  logic                          fab_dat_valid_i,
  output logic                          fab_dat_ready_o,
  input  fab_flit_t                     fab_dat_i
);

  // ===========================================================================
  // Reset and shared state
  // ===========================================================================

  logic      rst_n;
  logic      init_done;
  tx_state_t tx_state;
  gang_t     ac_gang;
  cfg_t      cfg;
  logic      apb_cru_sig_enable;

  bft_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // ===========================================================================
  // Internal channels
  // ===========================================================================

  // Core port to transaction units
  logic         cp_cru_begin_valid;
  logic         cru_cp_begin_ready;
  logic         cp_ac_commit_valid;
  logic         ac_cp_commit_ready;
  logic         ac_cp_commit_done_valid;
  logic         ac_cp_commit_done_ok;
  logic         cp_ac_abort_valid;
  logic         ac_cp_abort_ready;
  abort_req_t   cp_ac_abort;
  logic         ac_cp_abort_valid;
  abort_req_t   ac_cp_abort;
  logic         ac_cp_restart_valid;
  logic         cp_ac_restart_done;
  logic         cp_sb_window;
  depth_t       cp_apb_depth;
  abort_req_t   cp_apb_last_abort;

  // Conflict resolution unit
  logic         snp_cru_decide_valid;
  logic         cru_snp_decide_ready;
  decide_req_t  snp_cru_decide;
  decide_rsp_t  cru_snp_decide;
  logic         l2m_cru_nack_valid;
  logic         cru_l2m_nack_ready;
  nack_info_t   l2m_cru_nack;
  logic         l2m_cru_nack_pending;
  logic         l1m_cru_stalled;
  logic         ac_cru_commit_valid;
  logic         cru_ac_commit_ready;
  logic         ac_cru_abort_valid;
  logic         cru_ac_abort_ready;
  abort_cause_e ac_cru_abort_cause;
  logic         cru_ac_end_valid;
  tx_end_t      cru_ac_end;
  logic         cru_apb_nack_sent;
  logic         cru_apb_nack_received;

  // Abort and commit engine
  logic         l1_ac_capacity;
  logic         l2_ac_capacity;
  logic         sb_ac_tx_empty;
  logic         l1m_ac_tx_pending;
  logic         l2m_ac_tx_pending;
  logic         l1m_ac_fills_pending;
  logic         l2m_ac_fills_pending;
  logic         sb_ac_own_pending;
  logic         ac_apb_commit;
  logic         ac_apb_abort;
  abort_cause_e ac_apb_abort_cause;

  // Backoff
  backoff_step_t l1m_bo_step;
  backoff_t     bo_l1m_delay;
  logic         bo_apb_stall_cycle;
  logic         bo_apb_futile_valid;
  logic [CounterWidth-1:0] bo_apb_futile_cycles;

  // Store buffer and L1
  logic     [NumLoadPorts-1:0] l1_sb_fwd_valid;
  fwd_req_t [NumLoadPorts-1:0] l1_sb_fwd;
  fwd_rsp_t [NumLoadPorts-1:0] sb_l1_fwd;
  sb_ptr_t                     sb_l1_tail;
  sb_ptr_t                     sb_l1_head;
  logic                        sb_l1_drain_valid;
  logic                        l1_sb_drain_ready;
  drain_req_t                  sb_l1_drain;
  logic                        l1_sb_drain_rsp_valid;
  drain_rsp_t                  l1_sb_drain_rsp;
  logic                        l1_sb_merge_valid;
  sb_ptr_t                     l1_sb_merge_ptr;
  logic                        l1m_sb_wake;
  logic                        sb_apb_dropped;

  // L1 pipeline and L1 MSHRs
  logic     [2:0]              l1_l1m_miss_valid;
  miss_t    [2:0]              l1_l1m_miss;
  logic     [2:0]              l1m_l1_miss_ack;
  logic     [NumLoadPorts-1:0] l1m_l1_ans_valid;
  logic     [NumLoadPorts-1:0] l1_l1m_ans_ready;
  ld_rsp_t  [NumLoadPorts-1:0] l1m_l1_ans;
  logic     [NumLoadPorts-1:0] l1m_l1_ans_ended;
  logic [L1MshrEntries-1:0]    l1m_l1_tx_read;
  logic                        l1_l1m_fill_done_valid;
  fill_done_t                  l1_l1m_fill_done;
  logic                        l1m_apb_retry;

  // L1 to L2
  logic         l1m_l2_req_valid;
  logic         l2_l1m_req_ready;
  l1_req_t      l1m_l2_req;
  logic         sb_l2_own_valid;
  logic         l2_sb_own_ready;
  own_req_t     sb_l2_own;
  logic         l2_sb_own_done_valid;
  line_addr_t   l2_sb_own_done;
  logic         l1_l2_victim_valid;
  logic         l2_l1_victim_ready;
  victim_t      l1_l2_victim;
  logic         l1_l2_push_valid;
  logic         l2_l1_push_ready;
  push_t        l1_l2_push;
  logic         l2_l1_push_rsp_valid;
  push_rsp_t    l2_l1_push_rsp;
  logic         l2_l1_fill_valid;
  logic         l1_l2_fill_ready;
  fill_t        l2_l1_fill;
  logic         l2_l1m_nack_valid;
  l1_mshr_idx_t l2_l1m_nack;
  logic         l2_l1m_sent_valid;
  l1_mshr_idx_t l2_l1m_sent;
  logic         l2_l1m_cancel_valid;
  l1_mshr_idx_t l2_l1m_cancel;
  logic         l2m_l1m_answered_valid;
  l1_mshr_idx_t l2m_l1m_answered;
  logic         l2m_l1m_answered_grant;

  // L1 probe port
  logic            snp_l1_look_valid;
  logic            l1_snp_look_ready;
  probe_look_t     snp_l1_look;
  logic            l1_snp_look_valid;
  probe_look_rsp_t l1_snp_look;
  logic            snp_l1_act_valid;
  logic            l1_snp_act_ready;
  probe_act_t      snp_l1_act;
  logic            l1_snp_act_valid;
  probe_act_rsp_t  l1_snp_act;
  beat_t           l1_snp_act_beat;
  logic            snp_l1_read_hold;
  logic            l1_snp_fill_wait;

  // L2 pipeline and L2 MSHRs
  logic          l2p_l2m_alloc_valid;
  logic          l2m_l2p_alloc_ready;
  l2_alloc_t     l2p_l2m_alloc;
  line_addr_t    l2p_l2m_match_line;
  l2m_match_t    l2m_l2p_match;
  logic [L2MshrEntries-1:0] l2m_l2p_fill_wait;
  line_addr_t [L2MshrEntries-1:0] l2m_l2p_fill_line;
  logic          l2m_l2p_fill_valid;
  logic          l2p_l2m_fill_ready;
  l2_fill_t      l2m_l2p_fill;
  logic          l2p_l2m_fill_done_valid;
  l2_mshr_idx_t  l2p_l2m_fill_done;
  logic          l2p_l2m_wb_valid;
  logic          l2m_l2p_wb_ready;
  wb_req_t       l2p_l2m_wb;

  // Snoop handler and L2 MSHRs
  logic          snp_l2m_look_valid;
  line_addr_t    snp_l2m_look_line;
  l2m_look_rsp_t l2m_snp_look;
  logic          l2m_snp_compack_valid;
  logic          snp_l2m_compack_ready;
  line_addr_t    l2m_snp_compack;

  // ===========================================================================
  // Core port
  // ===========================================================================

  bft_core_port u_core_port (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_n),
    .init_done_i               (init_done),
    .core_cp_cmd_valid_i       (core_cmd_valid_i),
    .cp_core_cmd_ready_o       (core_cmd_ready_o),
    .core_cp_cmd_i             (core_cmd_req_i),
    .cp_core_cmd_valid_o       (core_cmd_rsp_valid_o),
    .cp_core_cmd_o             (core_cmd_rsp_o),
    .cp_core_restart_valid_o   (core_restart_valid_o),
    .core_cp_restart_ready_i   (core_restart_ready_i),
    .cp_core_restart_o         (core_restart_o),
    .tx_state_i                (tx_state),
    .cp_cru_begin_valid_o      (cp_cru_begin_valid),
    .cru_cp_begin_ready_i      (cru_cp_begin_ready),
    .cp_ac_commit_valid_o      (cp_ac_commit_valid),
    .ac_cp_commit_ready_i      (ac_cp_commit_ready),
    .ac_cp_commit_done_valid_i (ac_cp_commit_done_valid),
    .ac_cp_commit_done_ok_i    (ac_cp_commit_done_ok),
    .cp_ac_abort_valid_o       (cp_ac_abort_valid),
    .ac_cp_abort_ready_i       (ac_cp_abort_ready),
    .cp_ac_abort_o             (cp_ac_abort),
    .ac_cp_abort_valid_i       (ac_cp_abort_valid),
    .ac_cp_abort_i             (ac_cp_abort),
    .ac_cp_restart_valid_i     (ac_cp_restart_valid),
    .cp_ac_restart_done_o      (cp_ac_restart_done),
    .cp_sb_window_o            (cp_sb_window),
    .cp_apb_depth_o            (cp_apb_depth),
    .cp_apb_last_abort_o       (cp_apb_last_abort)
  );

  // ===========================================================================
  // Conflict resolution, abort and commit, backoff
  // ===========================================================================

  bft_cru u_cru (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_n),
    .core_id_i               (core_id_i),
    .cfg_i                   (cfg),
    .apb_cru_sig_enable_i    (apb_cru_sig_enable),
    .cp_cru_begin_valid_i    (cp_cru_begin_valid),
    .cru_cp_begin_ready_o    (cru_cp_begin_ready),
    .snp_cru_decide_valid_i  (snp_cru_decide_valid),
    .cru_snp_decide_ready_o  (cru_snp_decide_ready),
    .snp_cru_decide_i        (snp_cru_decide),
    .cru_snp_decide_o        (cru_snp_decide),
    .l2m_cru_nack_valid_i    (l2m_cru_nack_valid),
    .cru_l2m_nack_ready_o    (cru_l2m_nack_ready),
    .l2m_cru_nack_i          (l2m_cru_nack),
    .l2m_cru_nack_pending_i  (l2m_cru_nack_pending),
    .l1m_cru_stalled_i       (l1m_cru_stalled),
    .ac_cru_commit_valid_i   (ac_cru_commit_valid),
    .cru_ac_commit_ready_o   (cru_ac_commit_ready),
    .ac_cru_abort_valid_i    (ac_cru_abort_valid),
    .cru_ac_abort_ready_o    (cru_ac_abort_ready),
    .ac_cru_abort_cause_i    (ac_cru_abort_cause),
    .cru_ac_end_valid_o      (cru_ac_end_valid),
    .cru_ac_end_o            (cru_ac_end),
    .tx_state_o              (tx_state),
    .cru_apb_nack_sent_o     (cru_apb_nack_sent),
    .cru_apb_nack_received_o (cru_apb_nack_received)
  );

  bft_abort_commit u_abort_commit (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_n),
    .cp_ac_commit_valid_i      (cp_ac_commit_valid),
    .ac_cp_commit_ready_o      (ac_cp_commit_ready),
    .ac_cp_commit_done_valid_o (ac_cp_commit_done_valid),
    .ac_cp_commit_done_ok_o    (ac_cp_commit_done_ok),
    .cp_ac_abort_valid_i       (cp_ac_abort_valid),
    .ac_cp_abort_ready_o       (ac_cp_abort_ready),
    .cp_ac_abort_i             (cp_ac_abort),
    .ac_cp_abort_valid_o       (ac_cp_abort_valid),
    .ac_cp_abort_o             (ac_cp_abort),
    .ac_cp_restart_valid_o     (ac_cp_restart_valid),
    .cp_ac_restart_done_i      (cp_ac_restart_done),
    .l1_ac_capacity_i          (l1_ac_capacity),
    .l2_ac_capacity_i          (l2_ac_capacity),
    .sb_ac_tx_empty_i          (sb_ac_tx_empty),
    .l1m_ac_tx_pending_i       (l1m_ac_tx_pending),
    .l2m_ac_tx_pending_i       (l2m_ac_tx_pending),
    .l1m_ac_fills_pending_i    (l1m_ac_fills_pending),
    .l2m_ac_fills_pending_i    (l2m_ac_fills_pending),
    .sb_ac_own_pending_i       (sb_ac_own_pending),
    .ac_cru_commit_valid_o     (ac_cru_commit_valid),
    .cru_ac_commit_ready_i     (cru_ac_commit_ready),
    .ac_cru_abort_valid_o      (ac_cru_abort_valid),
    .cru_ac_abort_ready_i      (cru_ac_abort_ready),
    .ac_cru_abort_cause_o      (ac_cru_abort_cause),
    .cru_ac_end_valid_i        (cru_ac_end_valid),
    .cru_ac_end_i              (cru_ac_end),
    .tx_state_i                (tx_state),
    .ac_gang_o                 (ac_gang),
    .ac_apb_commit_o           (ac_apb_commit),
    .ac_apb_abort_o            (ac_apb_abort),
    .ac_apb_abort_cause_o      (ac_apb_abort_cause)
  );

  bft_backoff u_backoff (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .cfg_i                  (cfg),
    .tx_state_i             (tx_state),
    .cru_bo_end_valid_i     (cru_ac_end_valid),
    .cru_bo_end_i           (cru_ac_end),
    .l1m_bo_step_i          (l1m_bo_step),
    .bo_l1m_delay_o         (bo_l1m_delay),
    .bo_apb_stall_cycle_o   (bo_apb_stall_cycle),
    .bo_apb_futile_valid_o  (bo_apb_futile_valid),
    .bo_apb_futile_cycles_o (bo_apb_futile_cycles)
  );

  // ===========================================================================
  // L1 side
  // ===========================================================================

  bft_store_buffer u_store_buffer (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_n),
    .init_done_i             (init_done),
    .tx_state_i              (tx_state),
    .ac_gang_i               (ac_gang),
    .cp_sb_window_i          (cp_sb_window),
    .core_sb_st_valid_i      (core_st_valid_i),
    .sb_core_st_ready_o      (core_st_ready_o),
    .core_sb_st_i            (core_st_req_i),
    .l1_sb_fwd_valid_i       (l1_sb_fwd_valid),
    .l1_sb_fwd_i             (l1_sb_fwd),
    .sb_l1_fwd_o             (sb_l1_fwd),
    .sb_l1_tail_o            (sb_l1_tail),
    .sb_l1_head_o            (sb_l1_head),
    .sb_l1_drain_valid_o     (sb_l1_drain_valid),
    .l1_sb_drain_ready_i     (l1_sb_drain_ready),
    .sb_l1_drain_o           (sb_l1_drain),
    .l1_sb_drain_rsp_valid_i (l1_sb_drain_rsp_valid),
    .l1_sb_drain_rsp_i       (l1_sb_drain_rsp),
    .l1m_sb_wake_i           (l1m_sb_wake),
    .l1_sb_merge_valid_i     (l1_sb_merge_valid),
    .l1_sb_merge_ptr_i       (l1_sb_merge_ptr),
    .sb_l2_own_valid_o       (sb_l2_own_valid),
    .l2_sb_own_ready_i       (l2_sb_own_ready),
    .sb_l2_own_o             (sb_l2_own),
    .l2_sb_own_done_valid_i  (l2_sb_own_done_valid),
    .l2_sb_own_done_i        (l2_sb_own_done),
    .sb_ac_tx_empty_o        (sb_ac_tx_empty),
    .sb_ac_own_pending_o     (sb_ac_own_pending),
    .sb_apb_dropped_o        (sb_apb_dropped)
  );

  bft_l1_pipe #(
    .L1Sets (L1Sets)
  ) u_l1_pipe (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_n),
    .init_done_i              (init_done),
    .tx_state_i               (tx_state),
    .ac_gang_i                (ac_gang),
    .core_l1_ld_valid_i       (core_ld_valid_i),
    .l1_core_ld_ready_o       (core_ld_ready_o),
    .core_l1_ld_i             (core_ld_req_i),
    .l1_core_ld_valid_o       (core_ld_rsp_valid_o),
    .l1_core_ld_o             (core_ld_rsp_o),
    .l1_sb_fwd_valid_o        (l1_sb_fwd_valid),
    .l1_sb_fwd_o              (l1_sb_fwd),
    .sb_l1_fwd_i              (sb_l1_fwd),
    .sb_l1_tail_i             (sb_l1_tail),
    .sb_l1_head_i             (sb_l1_head),
    .sb_l1_drain_valid_i      (sb_l1_drain_valid),
    .l1_sb_drain_ready_o      (l1_sb_drain_ready),
    .sb_l1_drain_i            (sb_l1_drain),
    .l1_sb_drain_rsp_valid_o  (l1_sb_drain_rsp_valid),
    .l1_sb_drain_rsp_o        (l1_sb_drain_rsp),
    .l1_sb_merge_valid_o      (l1_sb_merge_valid),
    .l1_sb_merge_ptr_o        (l1_sb_merge_ptr),
    .l1_l1m_miss_valid_o      (l1_l1m_miss_valid),
    .l1_l1m_miss_o            (l1_l1m_miss),
    .l1m_l1_miss_ack_i        (l1m_l1_miss_ack),
    .l1m_l1_ans_valid_i       (l1m_l1_ans_valid),
    .l1_l1m_ans_ready_o       (l1_l1m_ans_ready),
    .l1m_l1_ans_i             (l1m_l1_ans),
    .l1m_l1_ans_ended_i       (l1m_l1_ans_ended),
    .l2_l1_fill_valid_i       (l2_l1_fill_valid),
    .l1_l2_fill_ready_o       (l1_l2_fill_ready),
    .l2_l1_fill_i             (l2_l1_fill),
    .l1m_l1_tx_read_i         (l1m_l1_tx_read),
    .l1_l1m_fill_done_valid_o (l1_l1m_fill_done_valid),
    .l1_l1m_fill_done_o       (l1_l1m_fill_done),
    .l1_l2_victim_valid_o     (l1_l2_victim_valid),
    .l2_l1_victim_ready_i     (l2_l1_victim_ready),
    .l1_l2_victim_o           (l1_l2_victim),
    .l1_l2_push_valid_o       (l1_l2_push_valid),
    .l2_l1_push_ready_i       (l2_l1_push_ready),
    .l1_l2_push_o             (l1_l2_push),
    .l2_l1_push_rsp_valid_i   (l2_l1_push_rsp_valid),
    .l2_l1_push_rsp_i         (l2_l1_push_rsp),
    .snp_l1_look_valid_i      (snp_l1_look_valid),
    .l1_snp_look_ready_o      (l1_snp_look_ready),
    .snp_l1_look_i            (snp_l1_look),
    .l1_snp_look_valid_o      (l1_snp_look_valid),
    .l1_snp_look_o            (l1_snp_look),
    .snp_l1_act_valid_i       (snp_l1_act_valid),
    .l1_snp_act_ready_o       (l1_snp_act_ready),
    .snp_l1_act_i             (snp_l1_act),
    .l1_snp_act_valid_o       (l1_snp_act_valid),
    .l1_snp_act_o             (l1_snp_act),
    .l1_snp_act_beat_o        (l1_snp_act_beat),
    .snp_l1_read_hold_i       (snp_l1_read_hold),
    .l1_snp_fill_wait_o       (l1_snp_fill_wait),
    .l1_ac_capacity_o         (l1_ac_capacity)
  );

  bft_l1_mshr u_l1_mshr (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_n),
    .tx_state_i               (tx_state),
    .ac_gang_i                (ac_gang),
    .l1_l1m_miss_valid_i      (l1_l1m_miss_valid),
    .l1_l1m_miss_i            (l1_l1m_miss),
    .l1m_l1_miss_ack_o        (l1m_l1_miss_ack),
    .l1m_l2_req_valid_o       (l1m_l2_req_valid),
    .l2_l1m_req_ready_i       (l2_l1m_req_ready),
    .l1m_l2_req_o             (l1m_l2_req),
    .l2_l1_fill_fire_i        (l2_l1_fill_valid & l1_l2_fill_ready),
    .l2_l1_fill_i             (l2_l1_fill),
    .l1m_l1_tx_read_o         (l1m_l1_tx_read),
    .l1_l1m_fill_done_valid_i (l1_l1m_fill_done_valid),
    .l1_l1m_fill_done_i       (l1_l1m_fill_done),
    .l2m_l1m_nack_valid_i     (l2_l1m_nack_valid),
    .l2m_l1m_nack_i           (l2_l1m_nack),
    .l2_l1m_sent_valid_i      (l2_l1m_sent_valid),
    .l2_l1m_sent_i            (l2_l1m_sent),
    .l2_l1m_cancel_valid_i    (l2_l1m_cancel_valid),
    .l2_l1m_cancel_i          (l2_l1m_cancel),
    .l2m_l1m_answered_valid_i (l2m_l1m_answered_valid),
    .l2m_l1m_answered_i       (l2m_l1m_answered),
    .l2m_l1m_answered_grant_i (l2m_l1m_answered_grant),
    .l1m_bo_step_o            (l1m_bo_step),
    .bo_l1m_delay_i           (bo_l1m_delay),
    .l1m_l1_ans_valid_o       (l1m_l1_ans_valid),
    .l1_l1m_ans_ready_i       (l1_l1m_ans_ready),
    .l1m_l1_ans_o             (l1m_l1_ans),
    .l1m_l1_ans_ended_o       (l1m_l1_ans_ended),
    .l1m_sb_wake_o            (l1m_sb_wake),
    .l1m_cru_stalled_o        (l1m_cru_stalled),
    .l1m_ac_tx_pending_o      (l1m_ac_tx_pending),
    .l1m_ac_fills_pending_o   (l1m_ac_fills_pending),
    .l1m_apb_retry_o          (l1m_apb_retry)
  );

  // ===========================================================================
  // L2 side
  // ===========================================================================

  // L2 pipeline and snoop handler private connection
  // (BEGIN l2p-snp signals)
  logic                                  snp_l2p_pass_valid;
  logic                                  l2p_snp_pass_ready;
  logic                                  l2p_snp_hold;
  logic                                  l2p_snp_hold_soon;
  bft_l2_pkg::snp_pass_t                 snp_l2p_pass;
  bft_l2_pkg::line_mark_t [bft_l2_pkg::SnpEntries-1:0] snp_l2p_lock;
  logic                                  snp_l2p_arrive_valid;
  line_addr_t                            snp_l2p_arrive_line;
  logic [bft_l2_pkg::SnpEntries-1:0]     snp_l2p_lookup_wait;
  logic                                  l2p_snp_arrive_late;
  logic                                  l2p_snp_look_valid;
  bft_l2_pkg::snp_look_t                 l2p_snp_look;
  logic [1:0]                            l2p_snp_beat_valid;
  bft_l2_pkg::snp_beat_t [1:0]           l2p_snp_beat;
  bft_l2_pkg::busy_mark_t [bft_l2_pkg::BusyLines-1:0] l2p_snp_busy;
  logic                                  snp_l2p_cancel_valid;
  line_addr_t                            snp_l2p_cancel_line;
  logic                                  l2p_snp_evict_valid;
  logic                                  snp_l2p_evict_ready;
  line_addr_t                            l2p_snp_evict;
  logic                                  snp_l2p_evict_done;
  logic                                  snp_l2p_capacity;
  // (END l2p-snp signals)

  bft_l2_pipe #(
    .L1Sets (L1Sets),
    .L2Sets (L2Sets)
  ) u_l2_pipe (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_n),
    .init_done_o               (init_done),
    .tx_state_i                (tx_state),
    .ac_gang_i                 (ac_gang),
    .l1m_l2_req_valid_i        (l1m_l2_req_valid),
    .l2_l1m_req_ready_o        (l2_l1m_req_ready),
    .l1m_l2_req_i              (l1m_l2_req),
    .sb_l2_own_valid_i         (sb_l2_own_valid),
    .l2_sb_own_ready_o         (l2_sb_own_ready),
    .sb_l2_own_i               (sb_l2_own),
    .l2_sb_own_done_valid_o    (l2_sb_own_done_valid),
    .l2_sb_own_done_o          (l2_sb_own_done),
    .l1_l2_victim_valid_i      (l1_l2_victim_valid),
    .l2_l1_victim_ready_o      (l2_l1_victim_ready),
    .l1_l2_victim_i            (l1_l2_victim),
    .l1_l2_push_valid_i        (l1_l2_push_valid),
    .l2_l1_push_ready_o        (l2_l1_push_ready),
    .l1_l2_push_i              (l1_l2_push),
    .l2_l1_push_rsp_valid_o    (l2_l1_push_rsp_valid),
    .l2_l1_push_rsp_o          (l2_l1_push_rsp),
    .l2_l1_fill_valid_o        (l2_l1_fill_valid),
    .l1_l2_fill_ready_i        (l1_l2_fill_ready),
    .l2_l1_fill_o              (l2_l1_fill),
    .l1_l2_installed_i         (l1_l1m_fill_done_valid),
    .l1m_l2_tx_read_i          (l1m_l1_tx_read),
    .l2_l1m_nack_valid_o       (l2_l1m_nack_valid),
    .l2_l1m_nack_o             (l2_l1m_nack),
    .l2_l1m_sent_valid_o       (l2_l1m_sent_valid),
    .l2_l1m_sent_o             (l2_l1m_sent),
    .l2_l1m_cancel_valid_o     (l2_l1m_cancel_valid),
    .l2_l1m_cancel_o           (l2_l1m_cancel),
    .l2p_l2m_alloc_valid_o     (l2p_l2m_alloc_valid),
    .l2m_l2p_alloc_ready_i     (l2m_l2p_alloc_ready),
    .l2p_l2m_alloc_o           (l2p_l2m_alloc),
    .l2p_l2m_match_line_o      (l2p_l2m_match_line),
    .l2m_l2p_match_i           (l2m_l2p_match),
    .l2m_l2p_fill_wait_i       (l2m_l2p_fill_wait),
    .l2m_l2p_fill_line_i       (l2m_l2p_fill_line),
    .l2m_l2p_fill_valid_i      (l2m_l2p_fill_valid),
    .l2p_l2m_fill_ready_o      (l2p_l2m_fill_ready),
    .l2m_l2p_fill_i            (l2m_l2p_fill),
    .l2p_l2m_fill_done_valid_o (l2p_l2m_fill_done_valid),
    .l2p_l2m_fill_done_o       (l2p_l2m_fill_done),
    .l2p_l2m_wb_valid_o        (l2p_l2m_wb_valid),
    .l2m_l2p_wb_ready_i        (l2m_l2p_wb_ready),
    .l2p_l2m_wb_o              (l2p_l2m_wb),
    .l2_ac_capacity_o          (l2_ac_capacity)
    // (BEGIN l2p-snp l2_pipe ports)
    ,
    .snp_l2p_pass_valid_i      (snp_l2p_pass_valid),
    .l2p_snp_pass_ready_o      (l2p_snp_pass_ready),
    .l2p_snp_hold_o            (l2p_snp_hold),
    .l2p_snp_hold_soon_o       (l2p_snp_hold_soon),
    .snp_l2p_pass_i            (snp_l2p_pass),
    .snp_l2p_lock_i            (snp_l2p_lock),
    .snp_l2p_arrive_valid_i    (snp_l2p_arrive_valid),
    .snp_l2p_arrive_line_i     (snp_l2p_arrive_line),
    .snp_l2p_lookup_wait_i     (snp_l2p_lookup_wait),
    .l2p_snp_arrive_late_o     (l2p_snp_arrive_late),
    .l2p_snp_look_valid_o      (l2p_snp_look_valid),
    .l2p_snp_look_o            (l2p_snp_look),
    .l2p_snp_beat_valid_o      (l2p_snp_beat_valid),
    .l2p_snp_beat_o            (l2p_snp_beat),
    .l2p_snp_busy_o            (l2p_snp_busy),
    .snp_l2p_cancel_valid_i    (snp_l2p_cancel_valid),
    .snp_l2p_cancel_line_i     (snp_l2p_cancel_line),
    .l2p_snp_evict_valid_o     (l2p_snp_evict_valid),
    .snp_l2p_evict_ready_i     (snp_l2p_evict_ready),
    .l2p_snp_evict_o           (l2p_snp_evict),
    .snp_l2p_evict_done_i      (snp_l2p_evict_done),
    .snp_l2p_capacity_i        (snp_l2p_capacity)
    // (END l2p-snp l2_pipe ports)
  );

  bft_l2_mshr u_l2_mshr (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_n),
    .init_done_i               (init_done),
    .core_id_i                 (core_id_i),
    .tx_state_i                (tx_state),
    .l2m_fab_req_valid_o       (fab_req_valid_o),
    .fab_l2m_req_ready_i       (fab_req_ready_i),
    .l2m_fab_req_o             (fab_req_o),
    .fab_l2m_dat_valid_i       (fab_dat_valid_i),
    .l2m_fab_dat_ready_o       (fab_dat_ready_o),
    .fab_l2m_dat_i             (fab_dat_i),
    .l2p_l2m_alloc_valid_i     (l2p_l2m_alloc_valid),
    .l2m_l2p_alloc_ready_o     (l2m_l2p_alloc_ready),
    .l2p_l2m_alloc_i           (l2p_l2m_alloc),
    .l2p_l2m_match_line_i      (l2p_l2m_match_line),
    .l2m_l2p_match_o           (l2m_l2p_match),
    .l2m_l2p_fill_wait_o       (l2m_l2p_fill_wait),
    .l2m_l2p_fill_line_o       (l2m_l2p_fill_line),
    .l2m_l2p_fill_valid_o      (l2m_l2p_fill_valid),
    .l2p_l2m_fill_ready_i      (l2p_l2m_fill_ready),
    .l2m_l2p_fill_o            (l2m_l2p_fill),
    .l2p_l2m_fill_done_valid_i (l2p_l2m_fill_done_valid),
    .l2p_l2m_fill_done_i       (l2p_l2m_fill_done),
    .l2p_l2m_wb_valid_i        (l2p_l2m_wb_valid),
    .l2m_l2p_wb_ready_o        (l2m_l2p_wb_ready),
    .l2p_l2m_wb_i              (l2p_l2m_wb),
    .snp_l2m_look_valid_i      (snp_l2m_look_valid),
    .snp_l2m_look_line_i       (snp_l2m_look_line),
    .l2m_snp_look_o            (l2m_snp_look),
    .l2m_snp_compack_valid_o   (l2m_snp_compack_valid),
    .snp_l2m_compack_ready_i   (snp_l2m_compack_ready),
    .l2m_snp_compack_o         (l2m_snp_compack),
    .l2m_cru_nack_valid_o      (l2m_cru_nack_valid),
    .cru_l2m_nack_ready_i      (cru_l2m_nack_ready),
    .l2m_cru_nack_o            (l2m_cru_nack),
    .l2m_cru_nack_pending_o    (l2m_cru_nack_pending),
    .l2m_l1m_answered_valid_o  (l2m_l1m_answered_valid),
    .l2m_l1m_answered_o        (l2m_l1m_answered),
    .l2m_l1m_answered_grant_o  (l2m_l1m_answered_grant),
    .l2m_ac_tx_pending_o       (l2m_ac_tx_pending),
    .l2m_ac_fills_pending_o    (l2m_ac_fills_pending)
  );

  bft_snoop u_snoop (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_n),
    .init_done_i             (init_done),
    .core_id_i               (core_id_i),
    .tx_state_i              (tx_state),
    .fab_snp_valid_i         (fab_snp_valid_i),
    .snp_fab_ready_o         (fab_snp_ready_o),
    .fab_snp_i               (fab_snp_i),
    .snp_fab_rsp_valid_o     (fab_rsp_valid_o),
    .fab_snp_rsp_ready_i     (fab_rsp_ready_i),
    .snp_fab_rsp_o           (fab_rsp_o),
    .snp_l1_look_valid_o     (snp_l1_look_valid),
    .l1_snp_look_ready_i     (l1_snp_look_ready),
    .snp_l1_look_o           (snp_l1_look),
    .l1_snp_look_valid_i     (l1_snp_look_valid),
    .l1_snp_look_i           (l1_snp_look),
    .snp_l1_act_valid_o      (snp_l1_act_valid),
    .l1_snp_act_ready_i      (l1_snp_act_ready),
    .snp_l1_act_o            (snp_l1_act),
    .l1_snp_act_valid_i      (l1_snp_act_valid),
    .l1_snp_act_i            (l1_snp_act),
    .l1_snp_act_beat_i       (l1_snp_act_beat),
    .snp_l1_read_hold_o      (snp_l1_read_hold),
    .l1_snp_fill_wait_i      (l1_snp_fill_wait),
    .snp_cru_decide_valid_o  (snp_cru_decide_valid),
    .cru_snp_decide_ready_i  (cru_snp_decide_ready),
    .snp_cru_decide_o        (snp_cru_decide),
    .cru_snp_decide_i        (cru_snp_decide),
    .snp_l2m_look_valid_o    (snp_l2m_look_valid),
    .snp_l2m_look_line_o     (snp_l2m_look_line),
    .l2m_snp_look_i          (l2m_snp_look),
    .l2m_snp_compack_valid_i (l2m_snp_compack_valid),
    .snp_l2m_compack_ready_o (snp_l2m_compack_ready),
    .l2m_snp_compack_i       (l2m_snp_compack)
    // (BEGIN l2p-snp snoop ports)
    ,
    .snp_l2p_pass_valid_o    (snp_l2p_pass_valid),
    .l2p_snp_pass_ready_i    (l2p_snp_pass_ready),
    .l2p_snp_hold_i          (l2p_snp_hold),
    .l2p_snp_hold_soon_i     (l2p_snp_hold_soon),
    .snp_l2p_pass_o          (snp_l2p_pass),
    .snp_l2p_lock_o          (snp_l2p_lock),
    .snp_l2p_arrive_valid_o  (snp_l2p_arrive_valid),
    .snp_l2p_arrive_line_o   (snp_l2p_arrive_line),
    .snp_l2p_lookup_wait_o   (snp_l2p_lookup_wait),
    .l2p_snp_arrive_late_i   (l2p_snp_arrive_late),
    .l2p_snp_look_valid_i    (l2p_snp_look_valid),
    .l2p_snp_look_i          (l2p_snp_look),
    .l2p_snp_beat_valid_i    (l2p_snp_beat_valid),
    .l2p_snp_beat_i          (l2p_snp_beat),
    .l2p_snp_busy_i          (l2p_snp_busy),
    .snp_l2p_cancel_valid_o  (snp_l2p_cancel_valid),
    .snp_l2p_cancel_line_o   (snp_l2p_cancel_line),
    .l2p_snp_evict_valid_i   (l2p_snp_evict_valid),
    .snp_l2p_evict_ready_o   (snp_l2p_evict_ready),
    .l2p_snp_evict_i         (l2p_snp_evict),
    .snp_l2p_evict_done_o    (snp_l2p_evict_done),
    .snp_l2p_capacity_o      (snp_l2p_capacity)
    // (END l2p-snp snoop ports)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  count_evt_t count_evt;

  always_comb begin
    count_evt               = '0;
    count_evt.commit_event  = ac_apb_commit;
    count_evt.abort_event   = ac_apb_abort;
    count_evt.abort_cause   = ac_apb_abort_cause;
    count_evt.nack_sent     = cru_apb_nack_sent;
    count_evt.nack_received = cru_apb_nack_received;
    count_evt.retry         = l1m_apb_retry;
    count_evt.stall_cycle   = bo_apb_stall_cycle;
    count_evt.futile_valid  = bo_apb_futile_valid;
    count_evt.futile_cycles = bo_apb_futile_cycles;
    count_evt.dropped_store = sb_apb_dropped;
  end

  bft_apb_regs #(
    .ApbAddrWidth (ApbAddrWidth)
  ) u_apb_regs (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .init_done_i          (init_done),
    .apb_psel_i           (apb_psel_i),
    .apb_penable_i        (apb_penable_i),
    .apb_pwrite_i         (apb_pwrite_i),
    .apb_paddr_i          (apb_paddr_i),
    .apb_pwdata_i         (apb_pwdata_i),
    .apb_pready_o         (apb_pready_o),
    .apb_prdata_o         (apb_prdata_o),
    .apb_pslverr_o        (apb_pslverr_o),
    .cfg_o                (cfg),
    .apb_cru_sig_enable_o (apb_cru_sig_enable),
    .tx_state_i           (tx_state),
    .cp_apb_depth_i       (cp_apb_depth),
    .cp_apb_last_abort_i  (cp_apb_last_abort),
    .evt_i                (count_evt)
  );

endmodule
