// =============================================================================
// tb_l2_sys.sv : L2 side with home node, network and L1 models
// =============================================================================

module tb_l2_sys;

  import bft_pkg::*;
  import bft_l2_pkg::*;
  import bft_tb_pkg::*;

  localparam int unsigned L1Sets     = L1SetsTb;
  localparam int unsigned L2Sets     = L2SetsTb;
  localparam int unsigned L1SetWidth = $clog2(L1Sets);
  localparam int unsigned OwnCore    = 0;
  localparam int unsigned FirstLate  = 14;

  // ===========================================================================
  // Clock, reset, knobs
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  string       test_name;
  int unsigned seed;
  int unsigned run_cycles;

  // Traffic rates in percent
  int unsigned req_pct;
  int unsigned store_pct;
  int unsigned stall_pct;
  int unsigned tx_pct;
  int unsigned cru_nack_pct;
  int unsigned own_pct;
  int unsigned remote_pct;
  int unsigned remote_nack_pct;
  int unsigned line_tags;
  int unsigned set_span;
  bit          traffic_on;
  bit          mid_reset;
  bit          hold_l1_fill;
  bit          hold_req;
  bit          hold_dat;
  bit          trace_on;

  // Directed holds on the channels of this block
  bit          stall_req;
  bit          stall_rsp;
  bit          stall_dat;

  // ===========================================================================
  // DUT wiring
  // ===========================================================================

  logic            init_done;
  tx_state_t       tx_state;
  gang_t           ac_gang;

  logic            l1m_l2_req_valid;
  logic            l2_l1m_req_ready;
  l1_req_t         l1m_l2_req;
  logic            sb_l2_own_valid;
  logic            l2_sb_own_ready;
  own_req_t        sb_l2_own;
  logic            l2_sb_own_done_valid;
  line_addr_t      l2_sb_own_done;
  logic            l2_l1m_sent_valid;
  l1_mshr_idx_t    l2_l1m_sent;
  logic            l2_l1m_cancel_valid;
  l1_mshr_idx_t    l2_l1m_cancel;
  logic            l1_l2_victim_valid;
  logic            l2_l1_victim_ready;
  victim_t         l1_l2_victim;
  logic            l1_l2_push_valid;
  logic            l2_l1_push_ready;
  push_t           l1_l2_push;
  logic            l2_l1_push_rsp_valid;
  push_rsp_t       l2_l1_push_rsp;
  logic            l2_l1_fill_valid;
  logic            l1_l2_fill_ready;
  fill_t           l2_l1_fill;
  logic            l2_l1m_nack_valid;
  l1_mshr_idx_t    l2_l1m_nack;
  logic            l2p_l2m_alloc_valid;
  logic            l2m_l2p_alloc_ready;
  l2_alloc_t       l2p_l2m_alloc;
  line_addr_t      l2p_l2m_match_line;
  l2m_match_t      l2m_l2p_match;
  logic [L2MshrEntries-1:0]       l2m_l2p_fill_wait;
  line_addr_t [L2MshrEntries-1:0] l2m_l2p_fill_line;
  logic            l2m_l2p_fill_valid;
  logic            l2p_l2m_fill_ready;
  l2_fill_t        l2m_l2p_fill;
  logic            l2p_l2m_fill_done_valid;
  l2_mshr_idx_t    l2p_l2m_fill_done;
  logic            l2p_l2m_wb_valid;
  logic            l2m_l2p_wb_ready;
  wb_req_t         l2p_l2m_wb;
  logic            l2_ac_capacity;

  logic            fab_req_valid;
  logic            fab_req_ready;
  fab_flit_t       fab_req;
  logic            fab_dat_valid;
  logic            fab_dat_ready;
  fab_flit_t       fab_dat;
  logic            fab_snp_valid;
  logic            fab_snp_ready;
  fab_flit_t       fab_snp;
  logic            fab_rsp_valid;
  logic            fab_rsp_ready;
  fab_flit_t       fab_rsp;

  logic            snp_l1_look_valid;
  logic            l1_snp_look_ready;
  logic            look_ready_draw;
  probe_look_t     snp_l1_look;
  logic            l1_snp_look_valid;
  probe_look_rsp_t l1_snp_look;
  logic            snp_l1_act_valid;
  logic            l1_snp_act_ready;
  probe_act_t      snp_l1_act;
  logic            l1_snp_act_valid;
  probe_act_rsp_t  l1_snp_act;
  beat_t           l1_snp_act_beat;
  beat_t           act_beat_next;
  logic            snp_cru_decide_valid;
  logic            cru_snp_decide_ready;
  decide_req_t     snp_cru_decide;
  decide_rsp_t     cru_snp_decide;
  logic            snp_l2m_look_valid;
  line_addr_t      snp_l2m_look_line;
  l2m_look_rsp_t   l2m_snp_look;
  logic            l2m_snp_compack_valid;
  logic            snp_l2m_compack_ready;
  line_addr_t      l2m_snp_compack;
  logic            l2m_cru_nack_valid;
  logic            cru_l2m_nack_ready;
  nack_info_t      l2m_cru_nack;
  logic            l2m_cru_nack_pending;
  logic            l2m_l1m_answered_valid;
  l1_mshr_idx_t    l2m_l1m_answered;
  logic            l2m_l1m_answered_grant;
  logic            l2m_ac_tx_pending;
  logic            l2m_ac_fills_pending;

  logic                                snp_l2p_pass_valid;
  logic                                l2p_snp_pass_ready;
  logic                                l2p_snp_hold;
  logic                                l2p_snp_hold_soon;
  snp_pass_t                           snp_l2p_pass;
  line_mark_t [SnpEntries-1:0]         snp_l2p_lock;
  logic                                snp_l2p_arrive_valid;
  line_addr_t                          snp_l2p_arrive_line;
  logic [SnpEntries-1:0]               snp_l2p_lookup_wait;
  logic                                l2p_snp_arrive_late;
  logic                                snp_l1_read_hold;
  logic                                l2p_snp_look_valid;
  snp_look_t                           l2p_snp_look;
  logic [1:0]                          l2p_snp_beat_valid;
  snp_beat_t [1:0]                     l2p_snp_beat;
  busy_mark_t [BusyLines-1:0]          l2p_snp_busy;
  logic                                snp_l2p_cancel_valid;
  line_addr_t                          snp_l2p_cancel_line;
  logic                                l1_l2_installed;
  logic                                fill_install_now;
  logic                                l2p_snp_evict_valid;
  logic                                snp_l2p_evict_ready;
  line_addr_t                          l2p_snp_evict;
  logic                                snp_l2p_evict_done;
  logic                                snp_l2p_capacity;

  bft_l2_pipe #(
    .L1Sets (L1Sets),
    .L2Sets (L2Sets)
  ) u_l2_pipe (
    .clk_i                     (clk),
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
    .l1_l2_installed_i         (l1_l2_installed),
    .l1m_l2_tx_read_i          ('0),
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
    .l2_ac_capacity_o          (l2_ac_capacity),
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
  );

  bft_l2_mshr u_l2_mshr (
    .clk_i                     (clk),
    .rst_ni                    (rst_n),
    .init_done_i               (init_done),
    .core_id_i                 (core_id_t'(OwnCore)),
    .tx_state_i                (tx_state),
    .l2m_fab_req_valid_o       (fab_req_valid),
    .fab_l2m_req_ready_i       (fab_req_ready),
    .l2m_fab_req_o             (fab_req),
    .fab_l2m_dat_valid_i       (fab_dat_valid),
    .l2m_fab_dat_ready_o       (fab_dat_ready),
    .fab_l2m_dat_i             (fab_dat),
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
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .init_done_i             (init_done),
    .core_id_i               (core_id_t'(OwnCore)),
    .tx_state_i              (tx_state),
    .fab_snp_valid_i         (fab_snp_valid),
    .snp_fab_ready_o         (fab_snp_ready),
    .fab_snp_i               (fab_snp),
    .snp_fab_rsp_valid_o     (fab_rsp_valid),
    .fab_snp_rsp_ready_i     (fab_rsp_ready),
    .snp_fab_rsp_o           (fab_rsp),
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
    .l1_snp_fill_wait_i      (1'b0),
    .snp_cru_decide_valid_o  (snp_cru_decide_valid),
    .cru_snp_decide_ready_i  (cru_snp_decide_ready),
    .snp_cru_decide_o        (snp_cru_decide),
    .cru_snp_decide_i        (cru_snp_decide),
    .snp_l2m_look_valid_o    (snp_l2m_look_valid),
    .snp_l2m_look_line_o     (snp_l2m_look_line),
    .l2m_snp_look_i          (l2m_snp_look),
    .l2m_snp_compack_valid_i (l2m_snp_compack_valid),
    .snp_l2m_compack_ready_o (snp_l2m_compack_ready),
    .l2m_snp_compack_i       (l2m_snp_compack),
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
  );

  // ===========================================================================
  // Network and home; core 0 is this block, the others are agents
  // ===========================================================================

  logic      [NumCores-1:0] core_req_valid;
  logic      [NumCores-1:0] core_req_ready;
  fab_flit_t [NumCores-1:0] core_req;
  logic      [NumCores-1:0] core_snp_valid;
  logic      [NumCores-1:0] core_snp_ready;
  fab_flit_t [NumCores-1:0] core_snp;
  logic      [NumCores-1:0] core_rsp_valid;
  logic      [NumCores-1:0] core_rsp_ready;
  fab_flit_t [NumCores-1:0] core_rsp;
  logic      [NumCores-1:0] core_dat_valid;
  logic      [NumCores-1:0] core_dat_ready;
  fab_flit_t [NumCores-1:0] core_dat;

  logic      [NumCores-1:0] home_req_valid;
  logic      [NumCores-1:0] home_req_ready;
  fab_flit_t [NumCores-1:0] home_req;
  logic      [NumCores-1:0] home_snp_valid;
  logic      [NumCores-1:0] home_snp_ready;
  fab_flit_t [NumCores-1:0] home_snp;
  logic      [NumCores-1:0] home_rsp_valid;
  logic      [NumCores-1:0] home_rsp_ready;
  fab_flit_t [NumCores-1:0] home_rsp;
  logic      [NumCores-1:0] home_dat_valid;
  logic      [NumCores-1:0] home_dat_ready;
  fab_flit_t [NumCores-1:0] home_dat;

  // Agent side, driven by the per-cycle model
  logic      [NumCores-1:0] agent_req_valid;
  fab_flit_t [NumCores-1:0] agent_req;
  logic      [NumCores-1:0] agent_rsp_valid;
  fab_flit_t [NumCores-1:0] agent_rsp;

  logic req_gate;
  logic rsp_gate;
  logic dat_gate;

  assign req_gate = !hold_req && !stall_req;
  assign rsp_gate = !stall_rsp;
  // DAT is held between the beats of one Data only when gaps are asked for
  logic dat_mid;
  bit   beat_gaps;

  assign dat_gate = (!hold_dat && !stall_dat) || (dat_mid && !beat_gaps);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_mid <= 1'b0;
    end else if (fab_dat_valid && fab_dat_ready) begin
      dat_mid <= (fab_dat.hdr.msg == MsgData) && !fab_dat.hdr.beat;
    end
  end

  always_comb begin
    core_req_valid         = agent_req_valid;
    core_req               = agent_req;
    core_req_valid[OwnCore] = fab_req_valid && req_gate;
    core_req[OwnCore]       = fab_req;
    core_rsp_valid         = agent_rsp_valid;
    core_rsp               = agent_rsp;
    core_rsp_valid[OwnCore] = fab_rsp_valid && rsp_gate;
    core_rsp[OwnCore]       = fab_rsp;
    core_snp_ready         = '1;
    core_snp_ready[OwnCore] = fab_snp_ready;
    core_dat_ready         = '1;
    core_dat_ready[OwnCore] = fab_dat_ready && dat_gate;
  end

  assign fab_req_ready = core_req_ready[OwnCore] && req_gate;
  assign fab_rsp_ready = core_rsp_ready[OwnCore] && rsp_gate;
  assign fab_snp_valid = core_snp_valid[OwnCore];
  assign fab_snp       = core_snp[OwnCore];
  assign fab_dat_valid = core_dat_valid[OwnCore] && dat_gate;
  assign fab_dat       = core_dat[OwnCore];

  bft_tb_net u_net (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .core_req_valid_i (core_req_valid),
    .core_req_ready_o (core_req_ready),
    .core_req_i       (core_req),
    .core_snp_valid_o (core_snp_valid),
    .core_snp_ready_i (core_snp_ready),
    .core_snp_o       (core_snp),
    .core_rsp_valid_i (core_rsp_valid),
    .core_rsp_ready_o (core_rsp_ready),
    .core_rsp_i       (core_rsp),
    .core_dat_valid_o (core_dat_valid),
    .core_dat_ready_i (core_dat_ready),
    .core_dat_o       (core_dat),
    .home_req_valid_o (home_req_valid),
    .home_req_ready_i (home_req_ready),
    .home_req_o       (home_req),
    .home_snp_valid_i (home_snp_valid),
    .home_snp_ready_o (home_snp_ready),
    .home_snp_i       (home_snp),
    .home_rsp_valid_o (home_rsp_valid),
    .home_rsp_ready_i (home_rsp_ready),
    .home_rsp_o       (home_rsp),
    .home_dat_valid_i (home_dat_valid),
    .home_dat_ready_o (home_dat_ready),
    .home_dat_i       (home_dat)
  );

  bft_tb_home u_home (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .req_valid_i (home_req_valid),
    .req_ready_o (home_req_ready),
    .req_i       (home_req),
    .rsp_valid_i (home_rsp_valid),
    .rsp_ready_o (home_rsp_ready),
    .rsp_i       (home_rsp),
    .snp_valid_o (home_snp_valid),
    .snp_ready_i (home_snp_ready),
    .snp_o       (home_snp),
    .dat_valid_o (home_dat_valid),
    .dat_ready_i (home_dat_ready),
    .dat_o       (home_dat)
  );

  // ===========================================================================
  // Shared model state
  // ===========================================================================

  typedef struct {
    mesi_e      state;
    bit         read_set;
    bit         write_set;
    bit         leaving;
    line_data_t data;
  } l1_line_t;

  // Latest value of every line; a line never written holds the home's memory
  line_data_t  truth [line_addr_t];

  l1_line_t    l1 [line_addr_t];
  int unsigned l1_locks [line_addr_t];

  // Transaction model; the pulses are also driven in the cycle of an abort
  // decision, as the abort and commit engine does
  bit      tx_active;
  bit      tx_live;
  epoch_t  tx_epoch;
  bit      abort_now;
  bit      commit_now;
  bit      decide_abort;
  int unsigned capacity_delay;

  // Read-set lines held in the L2 only: sure ones, and every candidate
  bit          tracked_sure [line_addr_t];
  bit          tracked_maybe [line_addr_t];

  // Lines that left the L1 by a victim the L2 took with no fill of the line
  // queued; their hint is clear
  bit          hint_clear [line_addr_t];

  // Statistics and race coverage
  int unsigned stat_fills;
  int unsigned stat_fills_cancelled;
  int unsigned stat_look_over_fill;
  int unsigned stat_nacks_l1;
  int unsigned stat_nacks_cru;
  int unsigned stat_snoops;
  int unsigned stat_answers;
  int unsigned stat_wb;
  int unsigned stat_victims;
  int unsigned stat_pushes;
  int unsigned stat_push_ok;
  int unsigned stat_compacks;
  int unsigned stat_evict_probes;
  int unsigned stat_capacity;
  bit          capacity_seen;
  int unsigned stat_aborts;
  int unsigned stat_commits;
  int unsigned stat_cru_nacks;
  int unsigned stat_decides;
  int unsigned stat_reqs;
  int unsigned stat_puts;
  int unsigned race_fwd_wb;
  int unsigned race_stale_put;
  int unsigned race_inv_wb;
  int unsigned race_upgrade_inv;
  int unsigned race_upgrade_data;
  int unsigned race_upgrade_grant;
  int unsigned race_upgrade_nack;
  int unsigned race_inv_absent;
  int unsigned race_own_nack;
  int unsigned race_l1_nack;
  int unsigned peak_open;
  int unsigned peak_wb;

  function automatic line_data_t random_line();
    line_data_t data;
    for (int word = 0; word < LineWidth / 32; word++) begin
      data[word*32 +: 32] = $urandom();
    end
    return data;
  endfunction

  function automatic line_addr_t line_at(int unsigned set, int unsigned tag);
    line_addr_t line;
    line = '0;
    line[3:0] = 4'(set);
    line[LineAddrWidth-1:4] = (LineAddrWidth-4)'(tag) + 'h100;
    return line;
  endfunction

  function automatic line_addr_t random_addr();
    return line_at($urandom_range(set_span - 1, 0), $urandom_range(line_tags - 1, 0));
  endfunction

  function automatic line_data_t truth_of(line_addr_t line);
    if (!truth.exists(line)) begin
      truth[line] = home_memory.exists(line) ? home_memory[line] : init_line(line);
    end
    return truth[line];
  endfunction

  function automatic int unsigned l1_set_count(line_addr_t line);
    int unsigned count;
    count = 0;
    foreach (l1[other]) begin
      if (other[L1SetWidth-1:0] == line[L1SetWidth-1:0]) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit l1_locked(line_addr_t line);
    return l1_locks.exists(line) && (l1_locks[line] != 0);
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // ===========================================================================
  // Transaction state and conflict decision
  // ===========================================================================

  always_comb begin
    tx_state              = '0;
    tx_state.active       = tx_active;
    tx_state.epoch        = tx_epoch;
    tx_state.chain_policy = 1'b1;
    tx_state.init_level   = 6'd32;
    tx_state.level        = tx_active ? '{valid: 1'b1, value: 6'd32} : '0;
    ac_gang.commit_clear  = commit_now;
    ac_gang.abort_clear   = abort_now || decide_abort;
  end

  bit     cru_nack_draw;
  level_t cru_level_draw;

  // Combinational like the CRU
  always_comb begin
    cru_snp_decide_ready = rst_n && !commit_now && !abort_now;
    cru_snp_decide       = '0;
    decide_abort         = 1'b0;
    if (snp_cru_decide_valid && snp_cru_decide.conflict && tx_active) begin
      if (snp_cru_decide.req_tx && cru_nack_draw) begin
        cru_snp_decide.nack       = 1'b1;
        cru_snp_decide.nack_level = cru_level_draw;
      end else begin
        cru_snp_decide.abort_self = 1'b1;
        decide_abort              = !commit_now;
      end
    end
  end

  // ===========================================================================
  // Fabric records of this block
  // ===========================================================================

  typedef struct {
    msg_e            msg;
    longint unsigned accepted;
    bit              tx_live;
    epoch_t          epoch;
    bit              conflict;
    bit              look_done;
    bit              write_pending;
    bit              upgrade_open;
  } snoop_rec_t;

  typedef struct {
    origin_e      origin;
    l1_mshr_idx_t l1_idx;
    logic         tx;
    epoch_t       epoch;
    req_kind_e    req;
    logic         claim;
    logic         reserve;
  } alloc_rec_t;

  typedef struct {
    l1_mshr_idx_t    idx;
    longint unsigned due;
  } nack_due_t;

  snoop_rec_t  snoop_out [line_addr_t];
  msg_e        answer_msg [line_addr_t];
  alloc_rec_t  alloc_rec [line_addr_t];
  msg_e        open_req [line_addr_t];
  int unsigned open_put [line_addr_t];
  bit          put_stale [line_addr_t];
  int unsigned fill_passed [line_addr_t];
  nack_due_t   l1_nack_due [$];
  nack_info_t  cru_nack_due [$];
  int unsigned decide_nacks;
  int unsigned wb_held;
  bit          rsp_second;
  fab_flit_t   rsp_first;
  bit          alloc_open [line_addr_t];
  bit          l2_absent [line_addr_t];
  longint unsigned installed [line_addr_t];
  line_addr_t  last_wb_line;
  msg_e        last_fill_kind [line_addr_t];

  // ===========================================================================
  // Agents: the other cores of the fabric
  // ===========================================================================

  typedef logic [LineAddrWidth+CoreIdWidth-1:0] agent_key_t;

  typedef struct {
    mesi_e      state;
    bit         dirty;
    line_data_t data;
  } agent_line_t;

  typedef struct {
    bit         dirty;
    line_data_t data;
  } agent_wb_t;

  agent_line_t agent_held [agent_key_t];
  agent_wb_t   agent_wb [agent_key_t];
  bit          agent_open [NumCores];
  line_addr_t  agent_open_line [NumCores];
  msg_e        agent_open_msg [NumCores];
  bit          agent_write [NumCores];
  beat_t       agent_beat0 [NumCores];
  fab_flit_t   agent_req_queue [NumCores][$];
  fab_flit_t   agent_rsp_queue [NumCores][$];
  bit          agent_nack_line [agent_key_t];
  int unsigned agent_nack_level [agent_key_t];
  longint unsigned agent_done [agent_key_t];

  function automatic agent_key_t key_of(int core, line_addr_t line);
    return {core_id_t'(core), line};
  endfunction

  function automatic fab_flit_t agent_flit(int core, msg_e msg, line_addr_t line);
    fab_flit_t flit;
    flit             = '0;
    flit.hdr.msg     = msg;
    flit.hdr.addr    = line;
    flit.hdr.core_id = core_id_t'(core);
    return flit;
  endfunction

  function automatic void agent_send_line(int core, bit response, msg_e msg, line_addr_t line,
                                          mesi_e state, line_data_t data);
    fab_flit_t flit;
    for (int beat = 0; beat < BeatsPerLine; beat++) begin
      flit           = agent_flit(core, msg, line);
      flit.hdr.beat  = beat[0];
      flit.hdr.state = state;
      flit.data      = data[beat*BeatWidth+:BeatWidth];
      if (response) agent_rsp_queue[core].push_back(flit);
      else agent_req_queue[core].push_back(flit);
    end
  endfunction

  function automatic void agent_request(int core, msg_e msg, line_addr_t line, bit tx,
                                        bit write);
    fab_flit_t flit;
    flit          = agent_flit(core, msg, line);
    flit.hdr.tx   = tx;
    flit.hdr.level = tx ? '{valid: 1'b1, value: 6'($urandom_range(63, 0))} : '0;
    agent_open[core]      = 1;
    agent_open_line[core] = line;
    agent_open_msg[core]  = msg;
    agent_write[core]     = write;
    agent_req_queue[core].push_back(flit);
  endfunction

  function automatic void agent_evict(int core, line_addr_t line);
    agent_key_t key = key_of(core, line);
    agent_line_t held = agent_held[key];
    if (held.state inside {MesiE, MesiM}) begin
      if (held.dirty) begin
        agent_send_line(core, 0, MsgPutM, line, MesiM, held.data);
      end else begin
        fab_flit_t flit;
        flit           = agent_flit(core, MsgPutE, line);
        flit.hdr.state = MesiE;
        agent_req_queue[core].push_back(flit);
      end
      agent_wb[key] = '{dirty: held.dirty, data: held.data};
    end
    agent_held.delete(key);
  endfunction

  function automatic bit agent_idle();
    for (int core = 1; core < NumCores; core++) begin
      if (agent_open[core] || (agent_req_queue[core].size() != 0)
          || (agent_rsp_queue[core].size() != 0)) begin
        return 0;
      end
    end
    return agent_wb.size() == 0;
  endfunction

  // Traffic of one agent for one cycle
  function automatic void agent_step(int core);
    line_addr_t line;
    agent_key_t key;
    if (agent_open[core] || (agent_req_queue[core].size() != 0)) return;
    line = random_addr();
    key  = key_of(core, line);
    // The CompAck of the last request must reach the home before the next one
    if (agent_done.exists(key) && (cycle < agent_done[key] + 64)) return;
    if (agent_held.exists(key)) begin
      if ((agent_held[key].state inside {MesiE, MesiM}) && chance(50)) begin
        agent_held[key].state = MesiM;
        agent_held[key].dirty = 1;
        agent_held[key].data  = random_line();
        truth[line]           = agent_held[key].data;
      end else if (agent_held[key].state inside {MesiE, MesiM}) begin
        if (!agent_wb.exists(key)) agent_evict(core, line);
      end else if (chance(50)) begin
        agent_request(core, MsgGetX, line, chance(tx_pct != 0 ? 40 : 0), chance(70));
      end else begin
        agent_held.delete(key);
      end
    end else if (!agent_wb.exists(key)) begin
      agent_request(core, chance(50) ? MsgGetS : MsgGetX, line, chance(tx_pct != 0 ? 40 : 0),
                    chance(70));
    end
  endfunction

  // DAT and SNP flits taken by one agent
  function automatic void agent_dat(int core, fab_flit_t flit);
    line_addr_t line = flit.hdr.addr;
    agent_key_t key  = key_of(core, line);
    unique case (flit.hdr.msg)
      MsgData: begin
        if (!flit.hdr.beat) begin
          agent_beat0[core] = flit.data;
        end else begin
          line_data_t data;
          data = {flit.data, agent_beat0[core]};
          if (!agent_open[core] || (agent_open_line[core] != line)) begin
            fail($sformatf("agent %0d: Data %h without a request", core, line));
          end
          if (data != truth_of(line)) begin
            fail($sformatf("agent %0d: Data %h is not the latest value", core, line));
          end
          agent_held[key] = '{state: flit.hdr.state, dirty: 1'b0, data: data};
          if ((flit.hdr.state == MesiM) && agent_write[core]) begin
            agent_held[key].dirty = 1;
            agent_held[key].data  = random_line();
            truth[line]           = agent_held[key].data;
          end
          agent_open[core] = 0;
          agent_done[key]  = cycle;
          agent_rsp_queue[core].push_back(agent_flit(core, MsgCompAck, line));
        end
      end
      MsgNack: begin
        if (!agent_open[core] || (agent_open_line[core] != line)) begin
          fail($sformatf("agent %0d: Nack %h without a request", core, line));
        end
        agent_open[core] = 0;
      end
      MsgPutAck: begin
        if (!agent_wb.exists(key)) begin
          fail($sformatf("agent %0d: PutAck %h without a Put", core, line));
        end
        agent_wb.delete(key);
      end
      default: begin
        fail($sformatf("agent %0d: %s on DAT", core, flit.hdr.msg.name()));
      end
    endcase
  endfunction

  function automatic void agent_snp(int core, fab_flit_t flit);
    line_addr_t line = flit.hdr.addr;
    agent_key_t key  = key_of(core, line);
    bit         held = agent_held.exists(key);
    if (flit.hdr.tx && (agent_nack_line.exists(key) || chance(remote_nack_pct))) begin
      fab_flit_t nack;
      nack           = agent_flit(core, MsgNack, line);
      nack.hdr.level = '{valid: 1'b1, value: 6'($urandom_range(63, 0))};
      if (agent_nack_level.exists(key)) nack.hdr.level.value = 6'(agent_nack_level[key]);
      agent_rsp_queue[core].push_back(nack);
      agent_nack_line.delete(key);
      agent_nack_level.delete(key);
      return;
    end
    if (flit.hdr.msg == MsgInv) begin
      if (held && (agent_held[key].state != MesiS)) begin
        fail($sformatf("agent %0d: Inv %h of an owned line", core, line));
      end
      agent_held.delete(key);
      agent_rsp_queue[core].push_back(agent_flit(core, MsgAck, line));
    end else if (held && (agent_held[key].state inside {MesiE, MesiM})) begin
      agent_send_line(core, 1, MsgAckData, line, agent_held[key].dirty ? MesiM : MesiE,
                      agent_held[key].data);
      if (flit.hdr.msg == MsgFwdGetS) begin
        agent_held[key].state = MesiS;
        agent_held[key].dirty = 0;
      end else begin
        agent_held.delete(key);
      end
    end else if (agent_wb.exists(key)) begin
      agent_send_line(core, 1, MsgAckData, line, agent_wb[key].dirty ? MesiM : MesiE,
                      agent_wb[key].data);
    end else begin
      fail($sformatf("agent %0d: %s %h of a line not owned", core, flit.hdr.msg.name(), line));
    end
  endfunction

  // The L1 refuses a look in the install cycle of its line
  assign fill_install_now  = l2_l1_fill_valid && l1_l2_fill_ready && l2_l1_fill.beat;
  assign l1_snp_look_ready = look_ready_draw
                          && !(fill_install_now && (l2_l1_fill.line == snp_l1_look.line));

  // ===========================================================================
  // L1 models: requests, fills, victims, probes, stores, pushes
  // ===========================================================================

  typedef struct {
    bit         valid;
    line_addr_t line;
    req_kind_e  req;
    bit         tx;
    epoch_t     epoch;
  } l1m_entry_t;

  l1m_entry_t  l1m [L1MshrEntries];
  l1_req_t     l1_req_queue [$];
  own_req_t    own_queue [$];
  bit          fill_active;
  bit          fill_cancelled;
  line_addr_t  fill_line;
  beat_t       fill_beat0;
  bit          victim_busy;
  line_addr_t  victim_line;
  bit          push_busy;
  line_addr_t  push_line;
  bit          own_busy;
  line_addr_t  probe_line [SnpEntries];
  bit          probe_evict [SnpEntries];

  function automatic bit l1m_tx_write(line_addr_t line);
    for (int entry = 0; entry < L1MshrEntries; entry++) begin
      if (l1m[entry].valid && (l1m[entry].line == line) && (l1m[entry].req != ReqGetS)
          && l1m[entry].tx && (l1m[entry].epoch == tx_epoch)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit l1m_line_busy(line_addr_t line);
    for (int entry = 0; entry < L1MshrEntries; entry++) begin
      if (l1m[entry].valid && (l1m[entry].line == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int l1m_free();
    for (int entry = 0; entry < L1MshrEntries; entry++) begin
      if (!l1m[entry].valid) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // Enter an L1 MSHR request; it is driven on the channel in order
  function automatic int l1_request(line_addr_t line, req_kind_e req, bit tx);
    int idx;
    idx = l1m_free();
    if (idx < 0) return -1;
    l1m[idx] = '{valid: 1'b1, line: line, req: req, tx: tx, epoch: tx_epoch};
    l1_req_queue.push_back('{line: line, req: req, tx: tx, epoch: tx_epoch,
                             idx: l1_mshr_idx_t'(idx)});
    return idx;
  endfunction

  function automatic int unsigned open_count();
    return open_req.size();
  endfunction

  // ===========================================================================
  // Reset of every model
  // ===========================================================================

  task automatic models_reset();
    l1.delete();
    l1_locks.delete();
    truth.delete();
    tracked_sure.delete();
    tracked_maybe.delete();
    hint_clear.delete();
    snoop_out.delete();
    alloc_rec.delete();
    open_req.delete();
    open_put.delete();
    put_stale.delete();
    fill_passed.delete();
    l1_nack_due.delete();
    cru_nack_due.delete();
    l1_req_queue.delete();
    own_queue.delete();
    agent_held.delete();
    agent_wb.delete();
    agent_nack_line.delete();
    agent_nack_level.delete();
    agent_done.delete();
    last_fill_kind.delete();
    for (int core = 0; core < NumCores; core++) begin
      agent_open[core] = 0;
      agent_req_queue[core].delete();
      agent_rsp_queue[core].delete();
    end
    for (int entry = 0; entry < L1MshrEntries; entry++) begin
      l1m[entry].valid = 1'b0;
    end
    decide_nacks     = 0;
    wb_held          = 0;
    rsp_second       = 0;
    alloc_open.delete();
    l2_absent.delete();
    installed.delete();
    fill_active      = 0;
    fill_cancelled   = 0;
    l1_l2_installed <= 1'b0;
    victim_busy      = 0;
    push_busy        = 0;
    own_busy         = 0;
    tx_active        = 0;
    abort_now        = 0;
    commit_now       = 0;

    agent_req_valid       <= '0;
    agent_rsp_valid       <= '0;
    l1m_l2_req_valid      <= 1'b0;
    sb_l2_own_valid       <= 1'b0;
    l1_l2_victim_valid    <= 1'b0;
    l1_l2_push_valid      <= 1'b0;
    l1_l2_fill_ready      <= 1'b0;
    look_ready_draw       <= 1'b0;
    l1_snp_look_valid     <= 1'b0;
    l1_snp_act_ready      <= 1'b0;
    l1_snp_act_valid      <= 1'b0;
    cru_l2m_nack_ready    <= 1'b0;
  endtask

  // ===========================================================================
  // Per-cycle model
  // ===========================================================================

  int unsigned l1m_outstanding;

  always_comb begin
    l1m_outstanding = 0;
    for (int entry = 0; entry < L1MshrEntries; entry++) begin
      l1m_outstanding += l1m[entry].valid ? 1 : 0;
    end
  end

  // Every accepted ownership request is reported ended exactly once
  int unsigned own_open_count [line_addr_t];

  always @(posedge clk) begin
    if (!rst_n) begin
      own_open_count.delete();
    end else begin
      if (l2_sb_own_done_valid) begin
        if (!own_open_count.exists(l2_sb_own_done) || (own_open_count[l2_sb_own_done] == 0)) begin
          fail($sformatf("ownership end for %h without an open request", l2_sb_own_done));
        end else begin
          own_open_count[l2_sb_own_done]--;
        end
      end
      if (sb_l2_own_valid && l2_sb_own_ready) begin
        own_open_count[sb_l2_own.line] = own_open_count.exists(sb_l2_own.line) ?
                                         own_open_count[sb_l2_own.line] + 1 : 1;
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      models_reset();
    end else begin
      logic req_fire;
      logic own_fire;
      logic victim_fire;
      logic push_fire;
      logic fill_fire;
      logic alloc_fire;
      logic l2m_fill_fire;
      logic wb_fire;
      logic snp_fire;
      logic rsp_fire;
      logic dat_fire;
      logic freq_fire;
      logic look_fire;
      logic act_fire;
      logic decide_fire;
      logic cru_nack_fire;
      logic evict_fire;

      req_fire      = l1m_l2_req_valid && l2_l1m_req_ready;
      own_fire      = sb_l2_own_valid && l2_sb_own_ready;
      victim_fire   = l1_l2_victim_valid && l2_l1_victim_ready;
      push_fire     = l1_l2_push_valid && l2_l1_push_ready;
      fill_fire     = l2_l1_fill_valid && l1_l2_fill_ready;
      alloc_fire    = l2p_l2m_alloc_valid && l2m_l2p_alloc_ready;
      l2m_fill_fire = l2m_l2p_fill_valid && l2p_l2m_fill_ready;
      wb_fire       = l2p_l2m_wb_valid && l2m_l2p_wb_ready;
      snp_fire      = fab_snp_valid && fab_snp_ready;
      rsp_fire      = fab_rsp_valid && fab_rsp_ready;
      dat_fire      = fab_dat_valid && fab_dat_ready;
      freq_fire     = fab_req_valid && fab_req_ready;
      look_fire     = snp_l1_look_valid && l1_snp_look_ready;
      act_fire      = snp_l1_act_valid && l1_snp_act_ready;
      decide_fire   = snp_cru_decide_valid && cru_snp_decide_ready;
      cru_nack_fire = l2m_cru_nack_valid && cru_l2m_nack_ready;
      evict_fire    = l2p_snp_evict_valid && snp_l2p_evict_ready;

      if (trace_on) begin
        if (req_fire) $display("[%0d] L1 req %h %s idx %0d", cycle, l1m_l2_req.line, l1m_l2_req.req.name(), l1m_l2_req.idx);
        if (alloc_fire) $display("[%0d] alloc %h %s origin %0d", cycle, l2p_l2m_alloc.line, l2p_l2m_alloc.req.name(), l2p_l2m_alloc.origin);
        if (fill_fire) $display("[%0d] L1 fill %h idx %0d beat %0d", cycle, l2_l1_fill.line, l2_l1_fill.idx, l2_l1_fill.beat);
        if (l2m_fill_fire) $display("[%0d] L2 fill %h %s", cycle, l2m_l2p_fill.line, l2m_l2p_fill.kind.name());
        if (l2_l1m_nack_valid) $display("[%0d] L1 nack idx %0d", cycle, l2_l1m_nack);
        if (freq_fire) $display("[%0d] REQ %s %h beat %0d", cycle, fab_req.hdr.msg.name(), fab_req.hdr.addr, fab_req.hdr.beat);
        if (dat_fire) $display("[%0d] DAT %s %h beat %0d", cycle, fab_dat.hdr.msg.name(), fab_dat.hdr.addr, fab_dat.hdr.beat);
        if (snp_fire) $display("[%0d] SNP %s %h", cycle, fab_snp.hdr.msg.name(), fab_snp.hdr.addr);
        if (rsp_fire) $display("[%0d] RSP %s %h beat %0d", cycle, fab_rsp.hdr.msg.name(), fab_rsp.hdr.addr, fab_rsp.hdr.beat);
        if (victim_fire) $display("[%0d] victim %h %s", cycle, l1_l2_victim.line, l1_l2_victim.state.name());
        if (wb_fire) $display("[%0d] wb %h dirty %0d", cycle, l2p_l2m_wb.line, l2p_l2m_wb.dirty);
        if (evict_fire) $display("[%0d] evict probe %h", cycle, l2p_snp_evict);
        if (look_fire) $display("[%0d] look %h tag %0d", cycle, snp_l1_look.line, snp_l1_look.tag);
        if (act_fire) $display("[%0d] act %h tag %0d %s", cycle, probe_line[snp_l1_act.tag], snp_l1_act.tag, snp_l1_act.action.name());
        if (decide_fire) $display("[%0d] decide nack %0d abort %0d", cycle, cru_snp_decide.nack, cru_snp_decide.abort_self);
        if (ac_gang.abort_clear) $display("[%0d] abort", cycle);
        if (ac_gang.commit_clear) $display("[%0d] commit", cycle);
      end

      // -----------------------------------------------------------------------
      // L1 side transfers
      // -----------------------------------------------------------------------
      if (req_fire) begin
        // From here on the L2 may mark the line present again
        hint_clear.delete(l1m_l2_req.line);
        void'(l1_req_queue.pop_front());
        l1m_l2_req_valid <= 1'b0;
      end
      if (own_fire) begin
        sb_l2_own_valid <= 1'b0;
        own_busy = 0;
      end

      if (victim_fire) begin
        stat_victims++;
        if (l1.exists(victim_line) && l1[victim_line].leaving) begin
          if (l1[victim_line].state != MesiI) begin
            if (!l1m_line_busy(victim_line) && installed.exists(victim_line)
                && (cycle > installed[victim_line] + 8)) begin
              hint_clear[victim_line] = 1;
            end
            if (l1_l2_victim.read_set && tx_active && (l1_l2_victim.epoch == tx_epoch)) begin
              tracked_sure[victim_line] = 1;
            end
          end
          l1.delete(victim_line);
        end
        if (l1_l2_victim.read_set && tx_active && (l1_l2_victim.epoch == tx_epoch)) begin
          tracked_maybe[victim_line] = 1;
        end
        victim_busy = 0;
        l1_l2_victim_valid <= 1'b0;
      end

      if (push_fire) begin
        l1_l2_push_valid <= 1'b0;
      end
      if (l2_l1_push_rsp_valid) begin
        stat_pushes++;
        if (!push_busy || (l2_l1_push_rsp.line != push_line)) begin
          fail("push answer without a push");
        end else if (l2_l1_push_rsp.accepted) begin
          stat_push_ok++;
          if (l1.exists(push_line) && (l1[push_line].state == MesiM)
              && tx_active && !ac_gang.abort_clear && !ac_gang.commit_clear
              && !l1_locked(push_line)) begin
            l1[push_line].data      = random_line();
            l1[push_line].write_set = 1'b1;
          end
        end
        push_busy = 0;
      end

      if (fill_fire) begin
        l1_mshr_idx_t idx;
        idx = l2_l1_fill.idx;
        if (!l1m[idx].valid || (l1m[idx].line != l2_l1_fill.line)) begin
          fail($sformatf("fill for idle L1 MSHR %0d line %h", idx, l2_l1_fill.line));
        end else if (!l2_l1_fill.beat) begin
          if (fill_active) begin
            fail("fill beat 0 twice");
          end
          fill_active    = 1;
          fill_cancelled = l2_l1_fill.cancel;
          fill_line      = l2_l1_fill.line;
          fill_beat0     = l2_l1_fill.data;
        end else begin
          line_data_t data;
          if (!fill_active) begin
            fail("fill beat 1 without beat 0");
          end
          data = {l2_l1_fill.data, fill_beat0};
          fill_cancelled |= l2_l1_fill.cancel;
        end
        if (fill_fire && l2_l1_fill.beat && fill_cancelled) begin
          stat_fills_cancelled++;
          l1m[idx].valid = 1'b0;
          fill_active    = 0;
        end else if (fill_fire && l2_l1_fill.beat) begin
          line_data_t data;
          data = {l2_l1_fill.data, fill_beat0};
          if (data != truth_of(l2_l1_fill.line)) begin
            fail($sformatf("fill data of line %h is not the latest value", l2_l1_fill.line));
          end
          if ((l1m[idx].req != ReqGetS) && (l2_l1_fill.state != MesiE)) begin
            fail("write request filled without E");
          end
          l1[l2_l1_fill.line] = '{
            state:     l2_l1_fill.state,
            read_set:  l1m[idx].tx && tx_active && (l1m[idx].epoch == tx_epoch),
            write_set: 1'b0,
            leaving:   1'b0,
            data:      data
          };
          hint_clear.delete(l2_l1_fill.line);
          installed[l2_l1_fill.line] = cycle;
          l1m[idx].valid = 1'b0;
          fill_active    = 0;
          stat_fills++;
        end
      end

      if (l2_l1m_nack_valid) begin
        int found;
        found = -1;
        foreach (l1_nack_due[i]) begin
          if ((found < 0) && (l1_nack_due[i].idx == l2_l1m_nack)) found = i;
        end
        if (found < 0) begin
          fail($sformatf("L1 Nack for entry %0d without a Nack of its request", l2_l1m_nack));
        end else begin
          l1_nack_due.delete(found);
        end
        if (!l1m[l2_l1m_nack].valid) begin
          fail("Nack for an idle L1 MSHR entry");
        end
        l1m[l2_l1m_nack].valid = 1'b0;
        stat_nacks_l1++;
      end

      // A request of an ended transaction handed back instead of sent
      if (l2_l1m_cancel_valid) begin
        if (!l1m[l2_l1m_cancel].valid || !l1m[l2_l1m_cancel].tx) begin
          fail("hand-back for an idle or plain L1 MSHR entry");
        end
        l1m[l2_l1m_cancel].valid = 1'b0;
      end

      // -----------------------------------------------------------------------
      // Pipeline and MSHR hand-offs
      // -----------------------------------------------------------------------
      if (alloc_fire) begin
        alloc_open[l2p_l2m_alloc.line] = 1;
        alloc_rec[l2p_l2m_alloc.line] = '{
          origin:  l2p_l2m_alloc.origin,
          l1_idx:  l2p_l2m_alloc.l1_idx,
          tx:      l2p_l2m_alloc.tx,
          epoch:   l2p_l2m_alloc.epoch,
          req:     l2p_l2m_alloc.req,
          claim:   l2p_l2m_alloc.claim,
          reserve: l2p_l2m_alloc.reserve
        };
      end

      // The fill has passed the L2 update stage
      if (l2m_fill_fire && (l2m_l2p_fill.kind != L2FillNack)) begin
        fill_passed[l2m_l2p_fill.line] = fill_passed.exists(l2m_l2p_fill.line)
                                       ? fill_passed[l2m_l2p_fill.line] + 1 : 1;
      end

      if (wb_fire) begin
        if (l2p_l2m_wb.data != truth_of(l2p_l2m_wb.line)) begin
          fail($sformatf("writeback of line %h is not the latest value", l2p_l2m_wb.line));
        end
        if (l1.exists(l2p_l2m_wb.line) && (l1[l2p_l2m_wb.line].state != MesiI)) begin
          fail($sformatf("L2 victim %h still in the L1", l2p_l2m_wb.line));
        end
        stat_wb++;
        wb_held++;
        if (wb_held > peak_wb) peak_wb = wb_held;
        if (wb_held > WbEntries) begin
          fail($sformatf("%0d writebacks held, more than %0d", wb_held, WbEntries));
        end
        open_put[l2p_l2m_wb.line] = open_put.exists(l2p_l2m_wb.line)
                                  ? open_put[l2p_l2m_wb.line] + 1 : 1;
        tracked_sure.delete(l2p_l2m_wb.line);
      end

      // An inclusion probe never goes to a line whose hint is known clear
      if (evict_fire) begin
        stat_evict_probes++;
        if (hint_clear.exists(l2p_snp_evict) && !l1.exists(l2p_snp_evict)) begin
          fail($sformatf("L2 eviction probes line %h, which the L1 gave back", l2p_snp_evict));
        end
      end

      if (l2p_snp_look_valid && !l2p_snp_look.hit && !l2m_snp_look.wb_hit) begin
        l2_absent[snp_l2m_look_line] = 1;
      end
      if (wb_fire) begin
        last_wb_line = l2p_l2m_wb.line;
      end

      if (l2_ac_capacity && !capacity_seen) begin
        stat_capacity++;
      end
      capacity_seen = l2_ac_capacity;

      if (cru_nack_fire) begin
        int found;
        found = -1;
        foreach (cru_nack_due[i]) begin
          if ((found < 0) && (cru_nack_due[i] == l2m_cru_nack)) found = i;
        end
        if (found < 0) begin
          fail($sformatf("Nack to the CRU with no transactional L1 request Nacked (epoch %0d)",
                         l2m_cru_nack.epoch));
        end else begin
          cru_nack_due.delete(found);
        end
        stat_nacks_cru++;
      end

      // -----------------------------------------------------------------------
      // REQ of this block
      // -----------------------------------------------------------------------
      if (freq_fire) begin
        line_addr_t line;
        line = fab_req.hdr.addr;
        if (fab_req.hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade}) begin
          stat_reqs++;
          if (open_req.exists(line)) begin
            fail($sformatf("second request for line %h while %s is open", line,
                           open_req[line].name()));
          end
          open_req[line] = fab_req.hdr.msg;
          if (open_req.size() > peak_open) peak_open = open_req.size();
          if (open_req.size() > L2MshrEntries) begin
            fail($sformatf("%0d fabric requests open, more than %0d", open_req.size(),
                           L2MshrEntries));
          end
        end else if (!fab_req.hdr.beat || (fab_req.hdr.msg == MsgPutE)) begin
          stat_puts++;
          if (!open_put.exists(line)) begin
            fail($sformatf("%s %h with no writeback taken", fab_req.hdr.msg.name(), line));
          end
        end
      end

      // -----------------------------------------------------------------------
      // DAT of this block
      // -----------------------------------------------------------------------
      if (dat_fire) begin
        fab_flit_t  flit;
        line_addr_t line;
        flit = fab_dat;
        line = flit.hdr.addr;
        unique case (flit.hdr.msg)
          MsgData, MsgGrant: begin
            if (!open_req.exists(line)) begin
              fail($sformatf("%s %h with no request open", flit.hdr.msg.name(), line));
            end
            if (!flit.hdr.beat) begin
              last_fill_kind[line] = flit.hdr.msg;
            end
          end
          MsgNack: begin
            alloc_rec_t rec;
            if (!open_req.exists(line) || !alloc_rec.exists(line)) begin
              fail($sformatf("Nack %h with no request open", line));
            end else begin
              rec = alloc_rec[line];
              last_fill_kind[line] = MsgNack;
              if (rec.origin == OriginL1) begin
                race_l1_nack++;
                l1_nack_due.push_back('{idx: rec.l1_idx, due: cycle + 200});
                if (rec.tx && tx_active && (rec.epoch == tx_epoch)) begin
                  cru_nack_due.push_back('{
                    nacker_id:    flit.hdr.core_id,
                    nacker_level: flit.hdr.level,
                    sent_level:   '{valid: 1'b1, value: 6'd32},
                    tx:           1'b1,
                    epoch:        rec.epoch
                  });
                end
              end else begin
                race_own_nack++;
              end
              open_req.delete(line);
              alloc_open.delete(line);
            end
          end
          MsgPutAck: begin
            if (!open_put.exists(line)) begin
              fail($sformatf("PutAck %h with no writeback open", line));
            end else begin
              if (put_stale.exists(line)) begin
                race_stale_put++;
                put_stale.delete(line);
              end
              open_put[line]--;
              if (open_put[line] == 0) open_put.delete(line);
              wb_held--;
            end
          end
          default: begin
            fail($sformatf("%s on DAT", flit.hdr.msg.name()));
          end
        endcase
      end
      if (init_done && !fab_dat_ready) begin
        fail("DAT not ready after initialization");
      end

      // -----------------------------------------------------------------------
      // SNP and RSP of this block
      // -----------------------------------------------------------------------
      if (snp_fire) begin
        line_addr_t line;
        line = fab_snp.hdr.addr;
        if (snoop_out.exists(line)) begin
          fail($sformatf("second snoop of line %h", line));
        end
        snoop_out[line] = '{
          msg:           fab_snp.hdr.msg,
          accepted:      cycle,
          tx_live:       0,
          epoch:         tx_epoch,
          conflict:      0,
          look_done:     0,
          write_pending: 0,
          upgrade_open:  alloc_open.exists(line) && alloc_rec.exists(line)
                         && (alloc_rec[line].req == ReqUpgrade)
        };
        if (open_put.exists(line) && (fab_snp.hdr.msg == MsgInv)) begin
          race_inv_wb++;
        end
        if (open_put.exists(line) && (fab_snp.hdr.msg != MsgInv)) begin
          race_fwd_wb++;
          put_stale[line] = 1;
        end
        if (snoop_out[line].upgrade_open && (fab_snp.hdr.msg == MsgInv)) begin
          race_upgrade_inv++;
        end
        answer_msg.delete(line);
        stat_snoops++;
      end

      if (rsp_fire) begin
        fab_flit_t flit;
        flit = fab_rsp;
        if (rsp_second) begin
          if ((flit.hdr.msg != MsgAckData) || !flit.hdr.beat
              || (flit.hdr.addr != rsp_first.hdr.addr)) begin
            fail("data answer beats not back to back");
          end else begin
            line_data_t data;
            data = {flit.data, rsp_first.data};
            if (data != truth_of(flit.hdr.addr)) begin
              fail($sformatf("AckData of line %h is not the latest value (%h, expected %h)",
                             flit.hdr.addr, data[63:0], truth_of(flit.hdr.addr)[63:0]));
            end
            finish_snoop(flit.hdr.addr, MsgAckData);
          end
          rsp_second = 0;
        end else if (flit.hdr.beat) begin
          fail("answer starts with beat 1");
        end else if (flit.hdr.msg == MsgCompAck) begin
          line_addr_t line;
          line = flit.hdr.addr;
          stat_compacks++;
          if (!fill_passed.exists(line)) begin
            fail($sformatf("CompAck %h before its fill passed the L2 update stage", line));
          end else begin
            fill_passed[line]--;
            if (fill_passed[line] == 0) fill_passed.delete(line);
          end
          if (!open_req.exists(line)) begin
            fail($sformatf("CompAck %h with no request open", line));
          end else begin
            if ((open_req[line] == MsgUpgrade) && last_fill_kind.exists(line)) begin
              if (last_fill_kind[line] == MsgGrant) race_upgrade_grant++;
              else race_upgrade_data++;
            end
            open_req.delete(line);
            alloc_open.delete(line);
          end
        end else if (flit.hdr.msg == MsgAckData) begin
          rsp_first  = flit;
          rsp_second = 1;
        end else if (flit.hdr.msg inside {MsgAck, MsgNack}) begin
          if (flit.hdr.msg == MsgNack) begin
            if (decide_nacks == 0) begin
              fail("Nack without a Nack decision");
            end else begin
              decide_nacks--;
            end
          end
          finish_snoop(flit.hdr.addr, flit.hdr.msg);
        end else begin
          fail($sformatf("unexpected RSP message %s", flit.hdr.msg.name()));
        end
      end

      if (decide_fire) begin
        bit possible;
        stat_decides++;
        if (cru_snp_decide.nack) begin
          decide_nacks++;
          stat_cru_nacks++;
        end
        // Some live snoop must meet a line of the read or write set
        possible = 0;
        foreach (snoop_out[line]) begin
          // A granted write of a held line may count its transactional store as W
          if (tracked_maybe.exists(line) || snoop_out[line].conflict
              || snoop_out[line].write_pending
              || (l1.exists(line) && l1m_tx_write(line))) begin
            possible = 1;
          end
        end
        if (!possible) begin
          fail("conflict decision with no snoop of a read-set or write-set line");
        end
      end

      // -----------------------------------------------------------------------
      // L1 probe port
      // -----------------------------------------------------------------------
      l1_snp_look_valid <= 1'b0;
      l1_snp_act_valid  <= 1'b0;
      l1_snp_act_beat   <= act_beat_next;
      if (look_fire) begin
        probe_look_rsp_t rsp;
        line_addr_t      line;
        line = snp_l1_look.line;
        probe_line[snp_l1_look.tag] = line;
        if (fill_active && l2_l1_fill_valid && (l2_l1_fill.line == line)) begin
          stat_look_over_fill++;
        end
        rsp     = '0;
        rsp.tag = snp_l1_look.tag;
        if (l1.exists(line) && (l1[line].state != MesiI)) begin
          rsp.hit       = 1'b1;
          rsp.state     = l1[line].state;
          rsp.read_set  = l1[line].read_set;
          rsp.write_set = l1[line].write_set;
        end
        // The lookup takes the epoch of this cycle
        if (snoop_out.exists(line) && !snoop_out[line].look_done) begin
          snoop_out[line].look_done = 1;
          // The fill of a transactional write may install before the decision
          snoop_out[line].write_pending = rsp.hit && l1m_tx_write(line);
          snoop_out[line].tx_live   = tx_active && !ac_gang.abort_clear && !ac_gang.commit_clear;
          snoop_out[line].epoch     = tx_epoch;
          if (snoop_out[line].tx_live
              && ((rsp.hit && rsp.write_set)
                  || ((snoop_out[line].msg != MsgFwdGetS)
                      && ((rsp.hit && rsp.read_set) || tracked_sure.exists(line))))) begin
            snoop_out[line].conflict = 1;
          end
        end
        l1_locks[line] = l1_locked(line) ? l1_locks[line] + 1 : 1;
        l1_snp_look_valid <= 1'b1;
        l1_snp_look       <= rsp;
      end

      // Gang operations of the cycle that ends now. The epoch advances only
      // when a pulse ends an active transaction, as in the CRU.
      if (ac_gang.commit_clear) begin
        foreach (l1[line]) begin
          if (l1[line].write_set) begin
            truth[line] = l1[line].data;
          end
          l1[line].read_set  = 1'b0;
          l1[line].write_set = 1'b0;
        end
        tx_active <= 1'b0;
        tx_epoch  <= tx_epoch + (tx_active ? 1'b1 : 1'b0);
        tracked_sure.delete();
        tracked_maybe.delete();
        stat_commits++;
      end else if (ac_gang.abort_clear) begin
        foreach (l1[line]) begin
          if (l1[line].write_set && !l1[line].leaving) begin
            l1.delete(line);
          end else begin
            l1[line].read_set  = 1'b0;
            l1[line].write_set = 1'b0;
          end
        end
        tx_active <= 1'b0;
        tx_epoch  <= tx_epoch + (tx_active ? 1'b1 : 1'b0);
        tracked_sure.delete();
        tracked_maybe.delete();
        stat_aborts++;
      end
      commit_now <= 1'b0;
      abort_now  <= 1'b0;
      tx_live = tx_active && !ac_gang.commit_clear && !ac_gang.abort_clear;

      if (act_fire) begin
        probe_act_rsp_t rsp;
        line_addr_t     line;
        line    = probe_line[snp_l1_act.tag];
        rsp     = '0;
        rsp.tag = snp_l1_act.tag;
        if (l1.exists(line) && (l1[line].state != MesiI)) begin
          if (snp_l1_act.read_data && (l1[line].state == MesiM)) begin
            rsp.dirty     = 1'b1;
            rsp.data      = l1[line].data[BeatWidth-1:0];
            act_beat_next = l1[line].data[LineWidth-1:BeatWidth];
            if (l1[line].write_set && tx_active) begin
              fail($sformatf("speculative data of line %h handed out", line));
            end
          end
          if (snp_l1_act.action == ProbeInv) begin
            if (l1[line].leaving) begin
              l1[line].state = MesiI;
            end else begin
              l1.delete(line);
            end
          end else if (snp_l1_act.action == ProbeDowngrade) begin
            l1[line].state = MesiS;
          end
        end
        if (snp_l1_act.cancel_fill && fill_active && (fill_line == line)) begin
          fill_cancelled = 1;
        end
        if (l1_locked(line)) begin
          l1_locks[line] = l1_locks[line] - 1;
        end
        l1_snp_act_valid <= 1'b1;
        l1_snp_act       <= rsp;
      end

      // -----------------------------------------------------------------------
      // Agents
      // -----------------------------------------------------------------------
      for (int core = 1; core < NumCores; core++) begin
        if (agent_req_valid[core] && core_req_ready[core]) void'(agent_req_queue[core].pop_front());
        if (agent_rsp_valid[core] && core_rsp_ready[core]) void'(agent_rsp_queue[core].pop_front());
        if (core_dat_valid[core]) agent_dat(core, core_dat[core]);
        if (core_snp_valid[core]) agent_snp(core, core_snp[core]);
        if (traffic_on && chance(remote_pct)) agent_step(core);
      end

      // -----------------------------------------------------------------------
      // New traffic
      // -----------------------------------------------------------------------
      if (traffic_on) begin
        drive_traffic();
      end
      serve_traffic();

      // Channels of the L1 side and of the agents
      if (!l1m_l2_req_valid || req_fire) begin
        if (l1_req_queue.size() != 0) begin
          l1m_l2_req_valid <= 1'b1;
          l1m_l2_req       <= l1_req_queue[0];
        end
      end
      if (!own_busy && (own_queue.size() != 0)) begin
        own_busy = 1;
        sb_l2_own_valid <= 1'b1;
        sb_l2_own       <= own_queue.pop_front();
      end
      for (int core = 1; core < NumCores; core++) begin
        agent_req_valid[core] <= agent_req_queue[core].size() != 0;
        if (agent_req_queue[core].size() != 0) agent_req[core] <= agent_req_queue[core][0];
        agent_rsp_valid[core] <= agent_rsp_queue[core].size() != 0;
        if (agent_rsp_queue[core].size() != 0) agent_rsp[core] <= agent_rsp_queue[core][0];
      end

      // Expected hand-offs that never came
      foreach (l1_nack_due[i]) begin
        if (l1_nack_due[i].due < cycle) begin
          fail($sformatf("Nack of L1 entry %0d not handed to the L1", l1_nack_due[i].idx));
          l1_nack_due.delete(i);
          break;
        end
      end

      // Backpressure
      l1_l2_fill_ready   <= !chance(stall_pct) && fill_room() && !hold_l1_fill
                            && !(l2_l1_fill_valid && l2_l1_fill.beat && l1_locked(l2_l1_fill.line));
      l1_l2_installed   <= fill_fire && l2_l1_fill.beat;
      look_ready_draw    <= !chance(stall_pct);
      l1_snp_act_ready   <= !chance(stall_pct);
      cru_l2m_nack_ready <= !chance(stall_pct);
      stall_req          <= chance(stall_pct);
      stall_rsp          <= chance(stall_pct);
      stall_dat          <= chance(stall_pct);
      cru_nack_draw      <= chance(cru_nack_pct);
      cru_level_draw     <= '{valid: 1'b1, value: 6'($urandom_range(63, 0))};

      // Capacity abort after a few cycles
      if (l2_ac_capacity && tx_active) begin
        capacity_delay++;
        if (capacity_delay == 3) begin
          abort_now <= 1'b1;
          capacity_delay = 0;
        end
      end else begin
        capacity_delay = 0;
      end
    end
  end

  // ===========================================================================
  // Helpers of the per-cycle model
  // ===========================================================================

  function automatic int unsigned locked_count();
    int unsigned count;
    count = 0;
    foreach (l1_locks[line]) begin
      count += l1_locks[line];
    end
    return count;
  endfunction

  // The set of the pending fill must have room, or a victim is on its way
  function automatic bit fill_room();
    line_addr_t line;
    if (!l2_l1_fill_valid) begin
      return 1'b1;
    end
    line = l2_l1_fill.line;
    if (l1.exists(line) || fill_active) begin
      return 1'b1;
    end
    return (l1_set_count(line) < L1Ways) && !victim_busy;
  endfunction

  task automatic finish_snoop(line_addr_t line, msg_e msg);
    if (!snoop_out.exists(line)) begin
      fail($sformatf("answer %s for line %h with no snoop", msg.name(), line));
      return;
    end
    stat_answers++;
    answer_msg[line] = msg;
    if ((snoop_out[line].msg == MsgInv) && (msg == MsgAckData)) begin
      fail("Inv answered with data");
    end
    if ((snoop_out[line].msg != MsgInv) && (msg == MsgAck)) begin
      fail("forward answered without data");
    end
    // A read-set or write-set line met by the snoop is decided first
    if ((msg != MsgNack) && snoop_out[line].conflict && tx_active && snoop_out[line].tx_live
        && (tx_epoch == snoop_out[line].epoch) && !ac_gang.abort_clear) begin
      fail($sformatf("%s of line %h in the read or write set answered %s with no decision",
                     snoop_out[line].msg.name(), line, msg.name()));
    end
    if ((snoop_out[line].msg == MsgInv) && l2_absent.exists(line)) begin
      race_inv_absent++;
    end
    if ((msg != MsgNack) && (snoop_out[line].msg != MsgFwdGetS)) begin
      tracked_sure.delete(line);
    end
    snoop_out.delete(line);
    l2_absent.delete(line);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic line_addr_t pick_l1_line(bit owned_only);
    line_addr_t lines [$];
    foreach (l1[line]) begin
      if (!l1[line].leaving && !l1_locked(line) && !(push_busy && (line == push_line))
          && (!owned_only || (l1[line].state inside {MesiE, MesiM}))) begin
        lines.push_back(line);
      end
    end
    if (lines.size() == 0) begin
      return '1;
    end
    return lines[$urandom_range(lines.size() - 1, 0)];
  endfunction

  task automatic start_victim(line_addr_t fill_line, bit forced);
    line_addr_t lines [$];
    line_addr_t line;
    foreach (l1[other]) begin
      if ((other[L1SetWidth-1:0] == fill_line[L1SetWidth-1:0]) && !l1[other].leaving
          && !l1[other].write_set && !l1_locked(other) && !(push_busy && (other == push_line))
          && (forced || !l1m_line_busy(other))) begin
        lines.push_back(other);
      end
    end
    if ((lines.size() == 0) || (!forced && !chance(50))) begin
      return;
    end
    send_victim(lines[$urandom_range(lines.size() - 1, 0)]);
  endtask

  task automatic send_victim(line_addr_t line);
    l1[line].leaving = 1'b1;
    victim_busy      = 1;
    victim_line      = line;
    l1_l2_victim_valid <= 1'b1;
    l1_l2_victim       <= '{
      line:     line,
      state:    l1[line].state,
      read_set: l1[line].read_set,
      epoch:    tx_epoch,
      data:     (l1[line].state == MesiM) ? l1[line].data : '0
    };
  endtask

  task automatic drive_traffic();
    // L1 MSHR request
    if ((l1_req_queue.size() == 0) && chance(req_pct)) begin
      line_addr_t line;
      req_kind_e  req;
      line = random_addr();
      if (!l1m_line_busy(line)
          && !(l1.exists(line) && (l1[line].leaving || (l1[line].state != MesiS)))) begin
        req = l1.exists(line) ? ReqUpgrade : (chance(50) ? ReqGetS : ReqGetX);
        void'(l1_request(line, req, tx_live && chance(50)));
      end
    end

    // Ownership prefetch
    if ((own_queue.size() == 0) && !own_busy && chance(own_pct)) begin
      own_queue.push_back('{line: random_addr(), tx: tx_live, epoch: tx_epoch});
    end

    // Stores, pushes and transactional loads on resident lines
    if (chance(store_pct)) begin
      line_addr_t line;
      line = pick_l1_line(1'b1);
      if (line != '1) begin
        if (tx_live && chance(50)) begin
          if ((l1[line].state == MesiM) && !l1[line].write_set) begin
            if (!push_busy) begin
              push_busy = 1;
              push_line = line;
              l1_l2_push_valid <= 1'b1;
              l1_l2_push       <= '{line: line, data: l1[line].data};
            end
          end else begin
            l1[line].state     = MesiM;
            l1[line].write_set = 1'b1;
            l1[line].data      = random_line();
          end
        end else if (!l1[line].write_set) begin
          l1[line].state = MesiM;
          l1[line].data  = random_line();
          truth[line]    = l1[line].data;
        end
      end
    end
    if (tx_live && chance(store_pct)) begin
      line_addr_t line;
      line = pick_l1_line(1'b0);
      if (line != '1) begin
        l1[line].read_set = 1'b1;
      end
    end

    // Voluntary victims
    if (!victim_busy && chance(3)) begin
      start_victim(random_addr(), 1'b0);
    end

    // Transactions
    if (!tx_active && !abort_now && !commit_now && chance(tx_pct)) begin
      tx_active <= 1'b1;
    end else if (tx_active && !abort_now && !commit_now && !push_busy && chance(2)) begin
      commit_now <= 1'b1;
    end
  endtask

  task automatic serve_traffic();
    // Victim for a fill into a full set
    if (!victim_busy && l2_l1_fill_valid && !fill_active && !l1.exists(l2_l1_fill.line)
        && (l1_set_count(l2_l1_fill.line) >= L1Ways)) begin
      start_victim(l2_l1_fill.line, 1'b1);
    end
  endtask

  // ===========================================================================
  // Directed steps
  // ===========================================================================

  task automatic expect_that(bit condition, string msg);
    if (!condition) begin
      fail(msg);
    end
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until_done(int idx, line_addr_t line);
    fork
      begin
        while (l1m[idx].valid) @(negedge clk);
      end
      begin
        repeat (2000) @(negedge clk);
        fail($sformatf("request for line %h not answered", line));
      end
    join_any
    disable fork;
  endtask

  // Request a line from the L1 MSHR side and wait for its fill or Nack
  task automatic request(line_addr_t line, req_kind_e req, bit tx, output bit filled);
    int idx;
    @(negedge clk);
    idx = l1_request(line, req, tx);
    expect_that(idx >= 0, "no free L1 MSHR entry");
    if (idx < 0) return;
    wait_until_done(idx, line);
    filled = l1.exists(line) && !l1[line].leaving && (l1[line].state != MesiI);
  endtask

  task automatic fetch(line_addr_t line, req_kind_e req, bit tx = 1'b0);
    bit filled;
    request(line, req, tx, filled);
    expect_that(filled, $sformatf("line %h not filled", line));
  endtask

  // Give a line back from the L1
  task automatic give_back(line_addr_t line);
    @(negedge clk);
    while (victim_busy || l1_locked(line)) @(negedge clk);
    if (!l1.exists(line)) return;
    send_victim(line);
    while (victim_busy) @(negedge clk);
  endtask

  task automatic agent_get(int core, msg_e msg, line_addr_t line, bit tx = 1'b0,
                           bit write = 1'b1);
    @(negedge clk);
    agent_request(core, msg, line, tx, write);
  endtask

  task automatic wait_agent(int core);
    fork
      begin
        while (agent_open[core]) @(negedge clk);
      end
      begin
        repeat (2000) @(negedge clk);
        fail($sformatf("agent %0d request not answered", core));
      end
    join_any
    disable fork;
    wait_cycles(2);
  endtask

  task automatic wait_quiet(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!quiet() && (waited < limit)) begin
      @(negedge clk);
      waited++;
    end
    expect_that(quiet(), "traffic did not drain");
    wait_cycles(4);
  endtask

  task automatic tx_begin();
    @(negedge clk);
    tx_active = 1'b1;
  endtask

  task automatic tx_commit();
    @(negedge clk);
    commit_now = 1'b1;
    wait_cycles(2);
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  // 32 fabric requests with DAT held: 16 L1 misses and ownership requests
  task automatic test_requests_full();
    int unsigned allocated;
    $display("32 requests full");
    hold_dat = 1;
    for (int line = 0; line < L1MshrEntries; line++) begin
      @(negedge clk);
      void'(l1_request(line_at(line % L2Sets, 40 + line), ReqGetS, 1'b0));
    end
    for (int line = 0; line < 24; line++) begin
      @(negedge clk);
      own_queue.push_back('{line: line_at(line % L2Sets, 60 + line), tx: 1'b0, epoch: tx_epoch});
    end
    wait_cycles(400);
    expect_that(open_count() == L2MshrEntries,
                $sformatf("%0d fabric requests open with DAT held, %0d expected", open_count(),
                          L2MshrEntries));
    expect_that(!l2m_l2p_alloc_ready, "MSHR allocation ready with every entry in use");
    hold_dat = 0;
    wait_quiet(4000);
  endtask

  // 8 writebacks with REQ held; forwards meet the held writebacks
  task automatic test_writebacks_full();
    line_addr_t lines [$];
    line_addr_t evicted [$];
    int unsigned wb_before;
    int         idx;
    $display("8 writebacks full, forwards meeting writebacks, stale Puts");
    for (int tag = 0; tag < L2Ways; tag++) begin
      fetch(line_at(9, 100 + tag), ReqGetX);
      give_back(line_at(9, 100 + tag));
    end
    hold_dat = 1;
    for (int tag = 0; tag <= WbEntries; tag++) begin
      @(negedge clk);
      idx = l1_request(line_at(9, 120 + tag), ReqGetS, 1'b0);
    end
    // A GetS into a set with no free way leaves only with a writeback entry
    // reserved for its fill, so the ninth waits before REQ
    while (open_count() < WbEntries) @(negedge clk);
    wait_cycles(20);
    expect_that(open_count() == WbEntries,
                $sformatf("%0d GetS of a full set open, %0d writeback entries to reserve",
                          open_count(), WbEntries));
    @(negedge clk);
    hold_req  = 1;
    wb_before = stat_wb;
    hold_dat  = 0;
    wait_cycles(400);
    expect_that(stat_wb - wb_before == WbEntries,
                $sformatf("%0d writebacks taken with REQ held, %0d expected", stat_wb - wb_before,
                          WbEntries));
    expect_that(!l2m_l2p_wb_ready, "writeback ready with every entry in use");
    // Forwards for three held writebacks, answered from their data
    foreach (open_put[line]) evicted.push_back(line);
    for (int core = 1; core <= 3 && core <= evicted.size(); core++) begin
      agent_get(core, (core == 2) ? MsgGetS : MsgGetX, evicted[core-1]);
    end
    for (int core = 1; core <= 3 && core <= evicted.size(); core++) begin
      wait_agent(core);
    end
    // The FwdGetS left this block listed as a sharer: an Inv meets the Put
    if (evicted.size() >= 2) begin
      agent_get(4, MsgGetX, evicted[1]);
      wait_agent(4);
    end
    @(negedge clk);
    hold_req = 0;
    wait_quiet(4000);
  endtask

  // Upgrade of a shared line: Grant; Inv first then Data; Nack after the Inv
  task automatic test_upgrades();
    line_addr_t line;
    int         idx;
    $display("DR-6: Upgrade with Grant, Data after an Inv, Nack after an Inv");
    for (int round = 0; round < 3; round++) begin
      line = line_at(10, 20 + round);
      agent_get(1, MsgGetS, line);
      wait_agent(1);
      fetch(line, ReqGetS);
      expect_that(l1[line].state == MesiS, "line not shared");
      if (round == 0) begin
        fetch(line, ReqUpgrade);
        expect_that(last_fill_kind[line] == MsgGrant, "Upgrade of a shared line not granted");
      end else begin
        if (round == 2) begin
          tx_begin();
          agent_nack_line[key_of(2, line)] = 1;
        end
        @(negedge clk);
        hold_req = 1;
        idx = l1_request(line, ReqUpgrade, round == 2);
        while (!alloc_rec.exists(line) || (alloc_rec[line].req != ReqUpgrade)) @(negedge clk);
        agent_get(2, MsgGetX, line, 1'b0, 1'b1);
        wait_agent(2);
        expect_that(answer_msg.exists(line) && (answer_msg[line] == MsgAck),
                    "Inv with an Upgrade pending not acknowledged");
        @(negedge clk);
        hold_req = 0;
        wait_until_done(idx, line);
        if (round == 1) begin
          expect_that(last_fill_kind[line] == MsgData, "lost Upgrade not answered with Data");
          expect_that(l1.exists(line), "lost Upgrade not filled");
        end else begin
          expect_that(last_fill_kind[line] == MsgNack, "lost Upgrade not Nacked");
          race_upgrade_nack++;
          expect_that(!l1.exists(line), "Nacked Upgrade filled the L1");
          tx_commit();
          // The kept copy is gone: the line comes from the fabric with the
          // agent's value
          fetch(line, ReqGetS);
        end
      end
      wait_quiet(2000);
    end
  endtask

  // Nacked ownership request of a transaction: dropped, nothing handed on
  task automatic test_own_nack();
    line_addr_t  line;
    int unsigned own_nacks;
    int unsigned cru_nacks;
    $display("Nack of an ownership request");
    line = line_at(8, 70);
    agent_get(3, MsgGetX, line);
    wait_agent(3);
    tx_begin();
    own_nacks = race_own_nack;
    cru_nacks = stat_nacks_cru;
    agent_nack_line[key_of(3, line)] = 1;
    @(negedge clk);
    own_queue.push_back('{line: line, tx: 1'b1, epoch: tx_epoch});
    wait_quiet(2000);
    expect_that(race_own_nack == own_nacks + 1, "ownership request not Nacked once");
    expect_that(stat_nacks_cru == cru_nacks, "Nack of an ownership request handed to the CRU");
    tx_commit();
    wait_quiet(1000);
  endtask

  // A tracked line and a plain line snooped in consecutive cycles
  task automatic test_tracked_pair();
    line_addr_t tracked_line;
    line_addr_t plain_line;
    int unsigned decides;
    $display("Tracked and plain lines snooped back to back");
    for (int order = 0; order < 2; order++) begin
      tracked_line = line_at(11, 30 + order);
      plain_line   = line_at(12, 30 + order);
      fetch(plain_line, ReqGetS);
      tx_begin();
      fetch(tracked_line, ReqGetS, 1'b1);
      give_back(tracked_line);
      expect_that(tracked_sure.exists(tracked_line), "read-set victim not tracked");
      decides = stat_decides;
      @(negedge clk);
      if (order == 0) begin
        agent_request(1, MsgGetX, tracked_line, 1'b0, 1'b0);
        @(negedge clk);
        agent_request(2, MsgGetX, plain_line, 1'b0, 1'b0);
      end else begin
        agent_request(2, MsgGetX, plain_line, 1'b0, 1'b0);
        @(negedge clk);
        agent_request(1, MsgGetX, tracked_line, 1'b0, 1'b0);
      end
      wait_agent(1);
      wait_agent(2);
      expect_that(stat_decides == decides + 1, "tracked line snooped without exactly one decision");
      if (tx_active) tx_commit();
      wait_quiet(2000);
    end
  endtask

  // Two sharers Nack one GetX, first at different levels, then at one level
  task automatic test_nack_rank();
    line_addr_t line;
    bit         filled;
    $display("Nack relay with two Nackers, ranked by level and by core ID");
    for (int round = 0; round < 2; round++) begin
      line = line_at(7, 90 + round);
      agent_get(1, MsgGetS, line, 1'b0, 1'b0);
      wait_agent(1);
      agent_get(2, MsgGetS, line, 1'b0, 1'b0);
      wait_agent(2);
      tx_begin();
      agent_nack_line[key_of(1, line)]  = 1;
      agent_nack_level[key_of(1, line)] = 40;
      agent_nack_line[key_of(2, line)]  = 1;
      agent_nack_level[key_of(2, line)] = (round == 0) ? 41 : 40;
      request(line, ReqGetX, 1'b1, filled);
      expect_that(!filled, "GetX Nacked by both sharers filled the L1");
      expect_that(last_fill_kind.exists(line) && (last_fill_kind[line] == MsgNack),
                  "GetX with two Nackers not Nacked");
      tx_commit();
      wait_quiet(2000);
    end
  endtask

  // Fill queue: four fills wait for the L1, four more requests are buffered
  task automatic test_fill_queue();
    int unsigned taken;
    int          idx [10];
    $display("Fill queue and request buffer with the L1 fill held");
    for (int line = 0; line < 10; line++) begin
      fetch(line_at(line, 50), ReqGetS);
      give_back(line_at(line, 50));
    end
    wait_quiet(1000);
    hold_l1_fill = 1;
    taken = stat_reqs;
    // Spaced requests find the pipeline empty, so only the queue limits them
    for (int line = 0; line < 10; line++) begin
      @(negedge clk);
      idx[line] = l1_request(line_at(line, 50), ReqGetS, 1'b0);
      wait_cycles(8);
    end
    wait_cycles(100);
    expect_that(l1_req_queue.size() == 10 - 8,
                $sformatf("%0d L1 requests taken with the fill held, 8 expected",
                          10 - l1_req_queue.size()));
    expect_that(stat_reqs == taken, "L2 hit sent to the fabric");
    hold_l1_fill = 0;
    wait_quiet(2000);
  endtask

  // Recent-use order: the victim is never a way used since the last clear
  task automatic test_recent_use();
    line_addr_t recent [3];
    int unsigned wb_before;
    bit          hit;
    $display("Victim choice by recent use");
    for (int tag = 0; tag < L2Ways; tag++) begin
      fetch(line_at(13, 200 + tag), ReqGetX);
      give_back(line_at(13, 200 + tag));
    end
    recent[0] = line_at(13, 200 + L2Ways - 1);
    recent[1] = line_at(13, 200);
    recent[2] = line_at(13, 201);
    for (int touch = 1; touch < 3; touch++) begin
      fetch(recent[touch], ReqGetS);
      give_back(recent[touch]);
    end
    wait_quiet(1000);
    wb_before = stat_wb;
    fetch(line_at(13, 250), ReqGetS);
    wait_quiet(1000);
    expect_that(stat_wb == wb_before + 1, "no writeback for a fill into a full set");
    hit = 0;
    foreach (recent[touch]) begin
      if (last_wb_line == recent[touch]) hit = 1;
    end
    expect_that(!hit, $sformatf("victim %h was used since the recent-use bits were cleared",
                                last_wb_line));
  endtask

  // A victim given back while a fill of another line waits keeps no hint
  task automatic test_hint_clear();
    line_addr_t plain_line;
    line_addr_t other_line;
    $display("Hint cleared by a victim while another fill is queued");
    tx_begin();
    for (int tag = 0; tag < L2Ways - 1; tag++) begin
      fetch(line_at(14, 300 + tag), ReqGetS, 1'b1);
      give_back(line_at(14, 300 + tag));
    end
    plain_line = line_at(14, 340);
    other_line = line_at(15, 340);
    fetch(plain_line, ReqGetS);
    fetch(other_line, ReqGetS);
    give_back(other_line);
    wait_quiet(1000);
    @(negedge clk);
    hold_l1_fill = 1;
    void'(l1_request(other_line, ReqGetS, 1'b0));
    while (!l2_l1_fill_valid) @(negedge clk);
    give_back(plain_line);
    hold_l1_fill = 0;
    wait_quiet(1000);
    // The seventeenth line of the set takes the clean line, with no probe
    fetch(line_at(14, 341), ReqGetS);
    wait_quiet(1000);
    if (tx_active) tx_commit();
    wait_quiet(1000);
  endtask

  // A fill of the set waits behind the fill held for the pipeline, in another
  // set, while an ownership request of the set asks for room. The request
  // must reserve a writeback entry (or be dropped), never pin a free way.
  task automatic test_pinned_behind_fill();
    line_addr_t  held_line;
    line_addr_t  queued_line;
    line_addr_t  own_line;
    line_addr_t  hit_lines [FillQueueDepth];
    int unsigned waited;
    bit          queued;
    bit          own_ended;
    $display("No way pinned while a fill of the set waits behind the held fill");
    held_line   = line_at(6, 400);
    queued_line = line_at(5, 400);
    own_line    = line_at(5, 401);
    for (int hit = 0; hit < FillQueueDepth; hit++) begin
      hit_lines[hit] = line_at(8 + hit, 410);
      fetch(hit_lines[hit], ReqGetS);
      give_back(hit_lines[hit]);
    end
    wait_quiet(1000);

    // Two misses with their answers held, the one of the other set first
    hold_dat = 1;
    @(negedge clk);
    void'(l1_request(held_line, ReqGetS, 1'b0));
    while (!alloc_rec.exists(held_line)) @(negedge clk);
    wait_cycles(20);
    @(negedge clk);
    void'(l1_request(queued_line, ReqGetS, 1'b0));
    while (!alloc_rec.exists(queued_line)) @(negedge clk);
    wait_cycles(20);

    // L2 hits fill the queue to the L1, which then takes no fill
    hold_l1_fill = 1;
    for (int hit = 0; hit < FillQueueDepth; hit++) begin
      @(negedge clk);
      void'(l1_request(hit_lines[hit], ReqGetS, 1'b0));
    end
    wait_cycles(40);
    expect_that(u_l2_pipe.fq_free == '0, "fill queue to the L1 not full");

    // Both answers arrive: the first is held for the pipeline, the second queues
    hold_dat = 0;
    waited   = 0;
    queued   = 0;
    while (!queued && (waited < 400)) begin
      @(negedge clk);
      waited++;
      for (int entry = 0; entry < L2MshrEntries; entry++) begin
        queued |= u_l2_mshr.req_full[entry]
               && (u_l2_mshr.req_entry_q[entry].line == queued_line);
      end
    end
    expect_that(queued, "answer of the second miss not queued behind the held fill");
    expect_that(l2m_l2p_fill_valid && (l2m_l2p_fill.line == held_line),
                "answer of the first miss not held for the pipeline");

    // Ownership request of the queued fill's set, a miss with free ways left
    own_queue.push_back('{line: own_line, tx: 1'b0, epoch: tx_epoch});
    waited    = 0;
    own_ended = 0;
    while (!alloc_rec.exists(own_line) && !own_ended && (waited < 400)) begin
      @(negedge clk);
      waited++;
      own_ended = l2_sb_own_done_valid && (l2_sb_own_done == own_line);
    end
    expect_that(alloc_rec.exists(own_line) || own_ended, "ownership request never decided");
    if (alloc_rec.exists(own_line)) begin
      expect_that(!alloc_rec[own_line].claim,
                  "way pinned while a fill of the set waits to enter the L2");
      expect_that(alloc_rec[own_line].reserve, "ownership request without a writeback entry");
    end

    hold_l1_fill = 0;
    wait_quiet(2000);
  endtask

  // ===========================================================================
  // Access offered in the first cycle after reset
  // ===========================================================================

  // An L1 request is offered from the release on and must be taken once the
  // sweep of every set is done
  task automatic check_first_access();
    longint unsigned release_cycle;
    longint unsigned req_cycle;
    int              idx;
    @(negedge clk);
    release_cycle = cycle;
    idx = l1_request(line_at(1, 61), ReqGetS, 1'b0);
    while (!(l1m_l2_req_valid && l2_l1m_req_ready)) begin
      if (fab_snp_ready || l2_sb_own_ready || l2_l1_victim_ready || l2_l1_push_ready
          || fab_dat_ready) begin
        fail("port ready during the sweep");
      end
      @(negedge clk);
      if (cycle - release_cycle > L2Sets + 100) break;
    end
    req_cycle = cycle - release_cycle;
    $display("first L1 request taken %0d cycles after reset", req_cycle);
    expect_that((req_cycle >= L2Sets) && (req_cycle <= L2Sets + FirstLate),
                "L1 request not taken right after the sweep");
    wait_until_done(idx, line_at(1, 61));
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  function automatic bit quiet();
    return (l1m_outstanding == 0) && (l1_req_queue.size() == 0) && (own_queue.size() == 0)
        && (snoop_out.size() == 0) && (open_req.size() == 0) && (open_put.size() == 0)
        && (alloc_open.size() == 0)
        && !victim_busy && !push_busy && !own_busy && !l1m_l2_req_valid && !fab_rsp_valid
        && !fab_req_valid && agent_idle() && u_home.idle() && !l2m_snp_compack_valid
        && !l2m_l2p_fill_valid;
  endfunction

  task automatic reset_all(int unsigned cycles);
    rst_n <= 1'b0;
    traffic_on = 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Every model and the home start over with the block
  task automatic fresh();
    wait_cycles(2);
    reset_all(3);
    hold_req     = 0;
    hold_dat     = 0;
    hold_l1_fill = 0;
    check_first_access();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    void'($urandom(seed));
    trace_on     = $test$plusargs("trace");
    verbose      = 0;
    errors       = 0;
    cycle        = 0;
    req_pct      = 40;
    store_pct    = 20;
    stall_pct    = 20;
    tx_pct       = 0;
    cru_nack_pct = 50;
    own_pct      = 5;
    remote_pct   = 2;
    remote_nack_pct = 0;
    beat_gaps    = 0;
    line_tags    = 24;
    set_span     = 3;
    traffic_on   = 0;
    mid_reset    = 0;
    hold_l1_fill = 0;
    hold_req     = 0;
    hold_dat     = 0;
    tx_epoch     = '0;
    stall_pct_net = 20;
    max_delay_net = 3;

    unique case (test_name)
      "random": begin
      end
      "random_tx": begin
        tx_pct          = 5;
        remote_nack_pct = 20;
      end
      "random_reset": begin
        mid_reset = 1;
        tx_pct    = 5;
        remote_nack_pct = 10;
      end
      "pressure": begin
        tx_pct        = 10;
        set_span      = 1;
        line_tags     = 40;
        store_pct     = 40;
        stall_pct     = 40;
        stall_pct_net = 40;
        max_delay_net = 8;
        remote_nack_pct = 20;
      end
      "beat_gaps": begin
        tx_pct    = 5;
        beat_gaps = 1;
        stall_pct = 40;
      end
      "directed", "pinned": begin
        run_cycles    = 0;
        stall_pct     = 0;
        stall_pct_net = 0;
        max_delay_net = 0;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    check_first_access();

    if (mid_reset) begin
      traffic_on = 1;
      repeat (run_cycles / 3) @(posedge clk);
      reset_all(3);
      check_first_access();
    end

    if (test_name == "pinned") begin
      test_pinned_behind_fill();
    end
    if (test_name == "directed") begin
      test_requests_full();
      fresh();
      test_writebacks_full();
      fresh();
      test_upgrades();
      fresh();
      test_own_nack();
      fresh();
      test_tracked_pair();
      fresh();
      test_fill_queue();
      fresh();
      test_recent_use();
      fresh();
      test_hint_clear();
      fresh();
      test_nack_rank();
      expect_that(race_fwd_wb != 0, "no forward met a writeback");
      expect_that(race_stale_put != 0, "no stale Put acknowledged");
      expect_that(race_inv_wb != 0, "no Inv met a writeback");
      expect_that(race_upgrade_inv != 0, "no Inv met an Upgrade");
      expect_that(race_l1_nack != 0, "no Nack of an L1 request handed off");
      expect_that(peak_open == L2MshrEntries, "requests never reached every entry");
      expect_that(peak_wb == WbEntries, "writebacks never reached every entry");
    end
    traffic_on = run_cycles != 0;
    repeat (run_cycles) @(posedge clk);
    traffic_on = 0;
    tx_pct     = 0;
    fork
      begin
        while (!quiet()) @(posedge clk);
        repeat (20) @(posedge clk);
      end
      begin
        repeat (20000) @(posedge clk);
        $display("L1 MSHRs %0d, snoops %0d, open requests %0d, open Puts %0d, agents idle %0d, home idle %0d",
                 l1m_outstanding, snoop_out.size(), open_req.size(), open_put.size(),
                 agent_idle(), u_home.idle());
        foreach (open_req[line]) $display("  open %s %h", open_req[line].name(), line);
        foreach (snoop_out[line]) $display("  snoop %s %h", snoop_out[line].msg.name(), line);
        $fatal(1, "watchdog: traffic did not drain");
      end
    join_any
    disable fork;
    foreach (own_open_count[line]) begin
      if (own_open_count[line] != 0) fail($sformatf("ownership request for %h never reported ended", line));
    end
    if (l1_nack_due.size() != 0) fail("L1 Nack hand-offs missing at the end");
    if (cru_nack_due.size() != 0) fail("CRU Nack hand-offs missing at the end");

    $display("fills %0d, L1 Nacks %0d, CRU Nacks %0d, snoops %0d, answers %0d, writebacks %0d, victims %0d",
             stat_fills, stat_nacks_l1, stat_nacks_cru, stat_snoops, stat_answers, stat_wb,
             stat_victims);
    $display("requests %0d (peak %0d open), Puts %0d (peak %0d held), CompAcks %0d, probes %0d, capacity %0d",
             stat_reqs, peak_open, stat_puts, peak_wb, stat_compacks, stat_evict_probes,
             stat_capacity);
    $display("pushes %0d (%0d accepted), decisions %0d (%0d Nack), commits %0d, aborts %0d",
             stat_pushes, stat_push_ok, stat_decides, stat_cru_nacks, stat_commits, stat_aborts);
    $display("races: forward on writeback %0d, Inv on writeback %0d, stale Put %0d, Inv on Upgrade %0d, Inv on lost Upgrade then Nack %0d, Inv of absent line %0d",
             race_fwd_wb, race_inv_wb, race_stale_put, race_upgrade_inv, race_upgrade_nack,
             race_inv_absent);
    $display("Upgrades ended by Data %0d, by Grant %0d; Nacks of L1 requests %0d, of ownership requests %0d",
             race_upgrade_data, race_upgrade_grant, race_l1_nack, race_own_nack);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
