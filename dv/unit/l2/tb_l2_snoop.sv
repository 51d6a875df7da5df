// =============================================================================
// tb_l2_snoop.sv : L2 pipeline and snoop handler against L1 and home models
// =============================================================================

module tb_l2_snoop;

  import bft_pkg::*;
  import bft_l2_pkg::*;

  localparam int unsigned L1Sets      = L1SetsTb;
  localparam int unsigned L2Sets      = L2SetsTb;
  localparam int unsigned L1SetWidth  = $clog2(L1Sets);
  localparam int unsigned StubEntries = 32;
  localparam int unsigned StubWb      = 8;
  localparam core_id_t    OwnCore     = 6'd5;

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
  int unsigned errors;
  longint unsigned cycle;

  // Traffic rates in percent
  int unsigned req_pct;
  int unsigned snp_pct;
  int unsigned store_pct;
  int unsigned stall_pct;
  int unsigned nack_pct;
  int unsigned tx_pct;
  int unsigned cru_nack_pct;
  int unsigned own_pct;
  int unsigned line_tags;
  int unsigned set_span;
  bit          traffic_on;
  bit          mid_reset;
  bit          auto_home;
  l2_fill_kind_e forced_answer [line_addr_t];
  mesi_e       forced_state [line_addr_t];
  bit          hold_l1_fill;
  bit          hold_look;
  req_kind_e   last_alloc [line_addr_t];
  bit          trace_on;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endtask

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

  logic            fab_snp_valid;
  logic            snp_fab_ready;
  fab_flit_t       fab_snp;
  logic            snp_fab_rsp_valid;
  logic            fab_snp_rsp_ready;
  fab_flit_t       snp_fab_rsp;
  logic            snp_l1_look_valid;
  logic            l1_snp_look_ready;
  logic            look_ready_draw;
  logic            look_block;
  line_addr_t      look_block_line;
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
  line_addr_t      snp_l2m_look_line;
  l2m_look_rsp_t   l2m_snp_look;
  logic            l2m_snp_compack_valid;
  logic            snp_l2m_compack_ready;
  line_addr_t      l2m_snp_compack;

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

  bft_snoop u_snoop (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .init_done_i             (init_done),
    .core_id_i               (OwnCore),
    .tx_state_i              (tx_state),
    .fab_snp_valid_i         (fab_snp_valid),
    .snp_fab_ready_o         (snp_fab_ready),
    .fab_snp_i               (fab_snp),
    .snp_fab_rsp_valid_o     (snp_fab_rsp_valid),
    .fab_snp_rsp_ready_i     (fab_snp_rsp_ready),
    .snp_fab_rsp_o           (snp_fab_rsp),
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
  // Shared model state
  // ===========================================================================

  typedef struct {
    mesi_e      state;
    bit         read_set;
    bit         write_set;
    bit         leaving;
    line_data_t data;
  } l1_line_t;

  typedef enum int {
    HomeNone,
    HomeSharer,
    HomeOwner
  } home_view_e;

  // Committed value of every line, the home's memory, the home's view of us
  line_data_t truth [line_addr_t];
  line_data_t memory [line_addr_t];
  home_view_e home_view [line_addr_t];
  int unsigned home_busy [line_addr_t];
  int unsigned snoop_busy [line_addr_t];

  l1_line_t    l1 [line_addr_t];
  int unsigned l1_locks [line_addr_t];

  // Transaction model; the pulses are also driven in the cycle of an abort
  // decision, as the abort and commit engine does. The epoch advances only
  // when a pulse ends an active transaction, as in the CRU, so a capacity
  // abort that comes after a commit leaves it alone.
  bit      tx_active;
  bit      tx_live;
  epoch_t  tx_epoch;
  bit      abort_now;
  bit      commit_now;
  bit      decide_abort;
  int unsigned capacity_delay;

  // Statistics
  int unsigned stat_fills;
  int unsigned stat_fills_cancelled;
  int unsigned stat_look_over_fill;
  int unsigned stat_nacks_l1;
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
  int unsigned worst_conflict_latency;

  function automatic line_data_t random_line();
    line_data_t data;
    for (int word = 0; word < LineWidth / 32; word++) begin
      data[word*32 +: 32] = $urandom();
    end
    return data;
  endfunction

  function automatic line_addr_t random_addr();
    line_addr_t line;
    line = '0;
    line[3:0] = 4'($urandom_range(set_span - 1, 0));
    line[LineAddrWidth-1:4] = (LineAddrWidth-4)'($urandom_range(line_tags - 1, 0)) + 'h100;
    return line;
  endfunction

  function automatic line_data_t truth_of(line_addr_t line);
    if (!truth.exists(line)) begin
      truth[line]  = {LineWidth/32{line[31:0] ^ 32'h5a5a0000}};
      memory[line] = truth[line];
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
  // Transaction state and gang operations
  // ===========================================================================

  always_comb begin
    tx_state              = '0;
    tx_state.active       = tx_active;
    tx_state.epoch        = tx_epoch;
    tx_state.chain_policy = 1'b1;
    tx_state.init_level   = 6'd32;
    ac_gang.commit_clear  = commit_now;
    ac_gang.abort_clear   = abort_now || decide_abort;
  end

  // The L1 refuses looks of one line, as it does for a missed drain
  assign fill_install_now  = l2_l1_fill_valid && l1_l2_fill_ready && l2_l1_fill.beat;
  assign l1_snp_look_ready = look_ready_draw
                          && !(look_block && (snp_l1_look.line == look_block_line))
                          && !(fill_install_now && (l2_l1_fill.line == snp_l1_look.line));

  // Conflict decision: combinational like the CRU
  bit     cru_nack_draw;
  level_t cru_level_draw;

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
  // L2 MSHR and home stub
  // ===========================================================================

  typedef struct packed {
    logic          valid;
    logic          filled;
    line_addr_t    line;
    req_kind_e     req;
    origin_e       origin;
    l1_mshr_idx_t  l1_idx;
    logic          tx;
    epoch_t        epoch;
    logic [15:0]   due;
    logic          was_sharer;
    logic          claim;
    logic          reserve;
  } stub_entry_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic       dirty;
    line_data_t data;
    logic [15:0] due;
  } stub_wb_t;

  stub_entry_t stub [StubEntries];
  stub_wb_t    stub_wb [StubWb];

  // Match and look-up are combinational, as in the L2 MSHR, and the line
  // data of a look-up follows one cycle later
  line_data_t stub_look_data;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < StubWb; entry++) begin
      if (stub_wb[entry].valid && (stub_wb[entry].line == snp_l2m_look_line)) begin
        stub_look_data <= stub_wb[entry].data;
      end
    end
  end

  // A reservation holds a writeback entry until its fill is done. The ready
  // below is registered, so one more entry is kept back, and it is never
  // stalled while a reserved fill may need it.
  always_comb begin
    l2m_l2p_match          = '0;
    l2m_l2p_match.wb_spare = wb_free_count > reserve_count + 1;
    l2m_snp_look           = '0;
    for (int entry = 0; entry < StubEntries; entry++) begin
      if (stub[entry].valid && (stub[entry].line == l2p_l2m_match_line)) begin
        l2m_l2p_match.mshr_hit = 1'b1;
      end
      if (stub[entry].valid && (stub[entry].line == snp_l2m_look_line)) begin
        l2m_snp_look.mshr_hit = 1'b1;
        l2m_snp_look.mshr_req = stub[entry].req;
      end
    end
    for (int entry = 0; entry < StubWb; entry++) begin
      if (stub_wb[entry].valid && (stub_wb[entry].line == l2p_l2m_match_line)) begin
        l2m_l2p_match.wb_hit = 1'b1;
      end
      if (stub_wb[entry].valid && (stub_wb[entry].line == snp_l2m_look_line)) begin
        l2m_snp_look.wb_hit   = 1'b1;
        l2m_snp_look.wb_dirty = stub_wb[entry].dirty;
      end
    end
    l2m_snp_look.wb_data = stub_look_data;
  end

  // The stub answers one request at a time, so the only waiting fill is the
  // one held for the pipeline
  always_comb begin
    for (int entry = 0; entry < L2MshrEntries; entry++) begin
      l2m_l2p_fill_wait[entry] = stub[entry].valid && stub[entry].filled;
      l2m_l2p_fill_line[entry] = stub[entry].line;
    end
  end

  function automatic bit wb_pending(line_addr_t line);
    for (int entry = 0; entry < StubWb; entry++) begin
      if (stub_wb[entry].valid && (stub_wb[entry].line == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit stub_line_busy(line_addr_t line);
    for (int entry = 0; entry < StubEntries; entry++) begin
      if (stub[entry].valid && (stub[entry].line == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  int unsigned stub_free_count;
  int unsigned wb_free_count;
  int unsigned reserve_count;

  always_comb begin
    stub_free_count = 0;
    reserve_count   = 0;
    for (int entry = 0; entry < StubEntries; entry++) begin
      stub_free_count += stub[entry].valid ? 0 : 1;
      reserve_count   += (stub[entry].valid && stub[entry].reserve) ? 1 : 0;
    end
    wb_free_count = 0;
    for (int entry = 0; entry < StubWb; entry++) begin
      wb_free_count += stub_wb[entry].valid ? 0 : 1;
    end
  end

  // CompAck queue
  line_addr_t compack_queue [$];

  // ===========================================================================
  // Snoop tracking
  // ===========================================================================

  typedef struct {
    msg_e            msg;
    line_addr_t      line;
    longint unsigned accepted;
    bit              expect_conflict;
  } snoop_rec_t;

  snoop_rec_t  snoop_out [line_addr_t];
  msg_e        answer_msg [line_addr_t];
  line_data_t  answer_data [line_addr_t];
  int unsigned answer_latency [line_addr_t];
  int unsigned decide_nacks;
  bit          dr6_inv [line_addr_t];
  msg_e        after_act [line_addr_t];
  fab_flit_t   snp_queue [$];
  bit          rsp_second;
  fab_flit_t   rsp_first;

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
  bit          fill_active;
  bit          fill_cancelled;
  line_addr_t  fill_line;
  beat_t       fill_beat0;
  bit          victim_busy;
  line_addr_t  victim_line;
  bit          push_busy;
  line_addr_t  push_line;
  line_data_t  push_data;
  probe_look_rsp_t look_rsp_next;
  bit          look_rsp_pending;
  bit          look_held;
  probe_look_rsp_t held_look;
  probe_act_rsp_t  act_rsp_next;
  bit          act_rsp_pending;
  line_addr_t  probe_line [SnpEntries];
  bit          own_busy;

  function automatic bit l1m_line_busy(line_addr_t line);
    for (int entry = 0; entry < L1MshrEntries; entry++) begin
      if (l1m[entry].valid && (l1m[entry].line == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Reset of every model
  // ===========================================================================

  task automatic models_reset();
    l1.delete();
    l1_locks.delete();
    home_busy.delete();
    snoop_busy.delete();
    snoop_out.delete();
    decide_nacks = 0;
    dr6_inv.delete();
    after_act.delete();
    snp_queue.delete();
    compack_queue.delete();
    foreach (truth[line]) begin
      truth[line] = memory[line];
    end
    foreach (home_view[line]) begin
      home_view[line] = HomeNone;
    end
    for (int entry = 0; entry < StubEntries; entry++) begin
      stub[entry] = '0;
    end
    for (int entry = 0; entry < StubWb; entry++) begin
      stub_wb[entry] = '0;
    end
    for (int entry = 0; entry < L1MshrEntries; entry++) begin
      l1m[entry].valid = 1'b0;
    end
    fill_active      = 0;
    fill_cancelled   = 0;
    l1_l2_installed <= 1'b0;
    victim_busy      = 0;
    push_busy        = 0;
    own_busy         = 0;
    look_rsp_pending = 0;
    look_held = 0;
    act_rsp_pending  = 0;
    rsp_second       = 0;
    tx_active        = 0;
    abort_now        = 0;
    commit_now       = 0;

    l1m_l2_req_valid      <= 1'b0;
    sb_l2_own_valid       <= 1'b0;
    l1_l2_victim_valid    <= 1'b0;
    l1_l2_push_valid      <= 1'b0;
    l1_l2_fill_ready      <= 1'b0;
    l2m_l2p_alloc_ready   <= 1'b0;
    l2m_l2p_fill_valid    <= 1'b0;
    l2m_l2p_wb_ready      <= 1'b0;
    fab_snp_valid         <= 1'b0;
    fab_snp_rsp_ready     <= 1'b0;
    look_ready_draw       <= 1'b0;
    l1_snp_look_valid     <= 1'b0;
    l1_snp_act_ready      <= 1'b0;
    l1_snp_act_valid      <= 1'b0;
    l2m_snp_compack_valid <= 1'b0;
  endtask

  // ===========================================================================
  // Per-cycle model
  // ===========================================================================

  int unsigned l1m_outstanding;
  int unsigned rsp_gap;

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
      // -----------------------------------------------------------------------
      // Transfers of the cycle that ends now
      // -----------------------------------------------------------------------
      logic         req_fire;
      logic         own_fire;
      logic         victim_fire;
      logic         push_fire;
      logic         fill_fire;
      logic         alloc_fire;
      logic         l2m_fill_fire;
      logic         wb_fire;
      logic         snp_fire;
      logic         rsp_fire;
      logic         look_fire;
      logic         act_fire;
      logic         decide_fire;
      logic         compack_fire;

      req_fire      = l1m_l2_req_valid && l2_l1m_req_ready;
      own_fire      = sb_l2_own_valid && l2_sb_own_ready;
      victim_fire   = l1_l2_victim_valid && l2_l1_victim_ready;
      push_fire     = l1_l2_push_valid && l2_l1_push_ready;
      fill_fire     = l2_l1_fill_valid && l1_l2_fill_ready;
      alloc_fire    = l2p_l2m_alloc_valid && l2m_l2p_alloc_ready;
      l2m_fill_fire = l2m_l2p_fill_valid && l2p_l2m_fill_ready;
      wb_fire       = l2p_l2m_wb_valid && l2m_l2p_wb_ready;
      snp_fire      = fab_snp_valid && snp_fab_ready;
      rsp_fire      = snp_fab_rsp_valid && fab_snp_rsp_ready;
      look_fire     = snp_l1_look_valid && l1_snp_look_ready;
      act_fire      = snp_l1_act_valid && l1_snp_act_ready;
      decide_fire   = snp_cru_decide_valid && cru_snp_decide_ready;
      compack_fire  = l2m_snp_compack_valid && snp_l2m_compack_ready;

      if (trace_on) begin
        if (req_fire) $display("[%0d] req %h %s idx %0d", cycle, l1m_l2_req.line, l1m_l2_req.req.name(), l1m_l2_req.idx);
        if (alloc_fire) $display("[%0d] alloc %h %s", cycle, l2p_l2m_alloc.line, l2p_l2m_alloc.req.name());
        if (fill_fire) $display("[%0d] L1 fill %h idx %0d beat %0d", cycle, l2_l1_fill.line, l2_l1_fill.idx, l2_l1_fill.beat);
        if (l2m_fill_fire) $display("[%0d] l2m fill %h %s", cycle, l2m_l2p_fill.line, l2m_l2p_fill.kind.name());
        if (l2_l1m_nack_valid) $display("[%0d] nack idx %0d", cycle, l2_l1m_nack);
        if (snp_fire) $display("[%0d] snp %s %h", cycle, fab_snp.hdr.msg.name(), fab_snp.hdr.addr);
        if (rsp_fire) $display("[%0d] rsp %s %h beat %0d offer %b open %0d", cycle, snp_fab_rsp.hdr.msg.name(), snp_fab_rsp.hdr.addr, snp_fab_rsp.hdr.beat, u_snoop.u_rsp.offer_q, u_snoop.u_rsp.open_q);
        if (snp_fab_rsp_valid && !fab_snp_rsp_ready) $display("[%0d] rsp wait %s %h offer %b finish %b", cycle, snp_fab_rsp.hdr.msg.name(), snp_fab_rsp.hdr.addr, u_snoop.u_rsp.offer_q, u_snoop.finish);
        if (victim_fire) $display("[%0d] victim %h %s", cycle, l1_l2_victim.line, l1_l2_victim.state.name());
        if (wb_fire) $display("[%0d] wb %h dirty %0d", cycle, l2p_l2m_wb.line, l2p_l2m_wb.dirty);
        if (l2p_snp_evict_valid && snp_l2p_evict_ready) $display("[%0d] evict probe %h", cycle, l2p_snp_evict);
        if (look_fire) $display("[%0d] look %h tag %0d", cycle, snp_l1_look.line, snp_l1_look.tag);
        if (act_fire) $display("[%0d] act %h tag %0d %s rd %0d", cycle, probe_line[snp_l1_act.tag], snp_l1_act.tag, snp_l1_act.action.name(), snp_l1_act.read_data);
        if (l2_l1_push_rsp_valid) $display("[%0d] push rsp %h %0d", cycle, l2_l1_push_rsp.line, l2_l1_push_rsp.accepted);
        if (ac_gang.abort_clear) $display("[%0d] abort", cycle);
        if (ac_gang.commit_clear) $display("[%0d] commit", cycle);
      end

      // Requests leave their channels
      if (req_fire) begin
        l1m_l2_req_valid <= 1'b0;
      end
      if (own_fire) begin
        sb_l2_own_valid <= 1'b0;
        own_busy = 0;
      end

      // Victim accepted: the line leaves the L1
      if (victim_fire) begin
        stat_victims++;
        if (l1.exists(victim_line) && l1[victim_line].leaving) begin
          l1.delete(victim_line);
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

      // Fill beats to the L1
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
            fail($sformatf("fill data of line %h differs from the committed value",
                           l2_l1_fill.line));
          end
          if ((l1m[idx].req != ReqGetS) && (l2_l1_fill.state != MesiE)) begin
            fail("write request filled without E");
          end
          if (!(l2_l1_fill.state inside {MesiS, MesiE})) begin
            fail("fill state other than S or E");
          end
          l1[l2_l1_fill.line] = '{
            state:     l2_l1_fill.state,
            read_set:  l1m[idx].tx && tx_active && (l1m[idx].epoch == tx_epoch),
            write_set: 1'b0,
            leaving:   1'b0,
            data:      data
          };
          l1m[idx].valid = 1'b0;
          fill_active    = 0;
          stat_fills++;
        end
      end

      if (l2_l1m_nack_valid) begin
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

      // L2 MSHR stub
      if (alloc_fire) begin
        int slot;
        slot = -1;
        for (int entry = 0; entry < StubEntries; entry++) begin
          if (!stub[entry].valid && (slot < 0)) begin
            slot = entry;
          end
          if (stub[entry].valid && (stub[entry].line == l2p_l2m_alloc.line)) begin
            fail($sformatf("second MSHR for line %h", l2p_l2m_alloc.line));
          end
        end
        if (slot < 0) begin
          fail("MSHR allocation while full");
        end else begin
          stub[slot] <= '{
            valid:      1'b1,
            filled:     1'b0,
            line:       l2p_l2m_alloc.line,
            req:        l2p_l2m_alloc.req,
            origin:     l2p_l2m_alloc.origin,
            l1_idx:     l2p_l2m_alloc.l1_idx,
            tx:         l2p_l2m_alloc.tx,
            epoch:      l2p_l2m_alloc.epoch,
            due:        16'(cycle + $urandom_range(30, 4)),
            was_sharer: home_view.exists(l2p_l2m_alloc.line)
                        && (home_view[l2p_l2m_alloc.line] != HomeNone),
            claim:      l2p_l2m_alloc.claim,
            reserve:    l2p_l2m_alloc.reserve
          };
          home_busy[l2p_l2m_alloc.line] = 1;
          last_alloc[l2p_l2m_alloc.line] = l2p_l2m_alloc.req;
        end
      end

      if (l2m_fill_fire) begin
        l2m_l2p_fill_valid <= 1'b0;
        stub[l2m_l2p_fill.idx].filled <= 1'b1;
      end

      if (l2p_l2m_fill_done_valid) begin
        l2_mshr_idx_t idx;
        idx = l2p_l2m_fill_done;
        if (!stub[idx].valid) begin
          fail("fill done for an idle MSHR");
        end
        stub[idx].valid <= 1'b0;
        if (l2m_l2p_fill.kind != L2FillNack) begin
          compack_queue.push_back(stub[idx].line);
        end else begin
          home_busy.delete(stub[idx].line);
        end
      end

      if (wb_fire) begin
        int slot;
        slot = -1;
        for (int entry = 0; entry < StubWb; entry++) begin
          if (!stub_wb[entry].valid && (slot < 0)) begin
            slot = entry;
          end
        end
        if (l2p_l2m_wb.data != truth_of(l2p_l2m_wb.line)) begin
          fail($sformatf("writeback of line %h differs from the committed value",
                         l2p_l2m_wb.line));
        end
        if (l1.exists(l2p_l2m_wb.line) && (l1[l2p_l2m_wb.line].state != MesiI)) begin
          fail($sformatf("L2 victim %h still in the L1", l2p_l2m_wb.line));
        end
        stat_wb++;
        stub_wb[slot] <= '{
          valid: 1'b1,
          line:  l2p_l2m_wb.line,
          dirty: l2p_l2m_wb.dirty,
          data:  l2p_l2m_wb.data,
          due:   16'(cycle + $urandom_range(20, 3))
        };
      end

      // PutAck: the home takes the data and forgets us as owner
      for (int entry = 0; entry < StubWb; entry++) begin
        if (stub_wb[entry].valid && (stub_wb[entry].due == 16'(cycle))
            && !snoop_busy.exists(stub_wb[entry].line)) begin
          if (home_view[stub_wb[entry].line] == HomeOwner) begin
            memory[stub_wb[entry].line]    = stub_wb[entry].data;
            home_view[stub_wb[entry].line] = HomeNone;
          end
          stub_wb[entry].valid <= 1'b0;
        end else if (stub_wb[entry].valid && (stub_wb[entry].due == 16'(cycle))) begin
          stub_wb[entry].due <= stub_wb[entry].due + 1'b1;
        end
      end

      if (l2p_snp_evict_valid && snp_l2p_evict_ready) begin
        stat_evict_probes++;
      end
      if (l2_ac_capacity && !capacity_seen) begin
        stat_capacity++;
      end
      capacity_seen = l2_ac_capacity;

      if (compack_fire) begin
        l2m_snp_compack_valid <= 1'b0;
      end

      // -----------------------------------------------------------------------
      // Snoops and answers
      // -----------------------------------------------------------------------
      if (snp_fire) begin
        snoop_out[fab_snp.hdr.addr] = '{
          msg:             fab_snp.hdr.msg,
          line:            fab_snp.hdr.addr,
          accepted:        cycle,
          expect_conflict: 1'b0
        };
        void'(snp_queue.pop_front());
        stat_snoops++;
      end
      if (!fab_snp_valid || snp_fire) begin
        fab_snp_valid <= snp_queue.size() != 0;
        if (snp_queue.size() != 0) begin
          fab_snp <= snp_queue[0];
        end
      end

      if (rsp_fire) begin
        fab_flit_t flit;
        flit = snp_fab_rsp;
        if (!flit.hdr.beat && (flit.hdr.msg != MsgCompAck) && snoop_out.exists(flit.hdr.addr)) begin
          answer_latency[flit.hdr.addr] = int'(cycle - snoop_out[flit.hdr.addr].accepted);
        end
        if (rsp_second) begin
          if ((flit.hdr.msg != MsgAckData) || !flit.hdr.beat
              || (flit.hdr.addr != rsp_first.hdr.addr)) begin
            fail("data answer beats not back to back");
          end else begin
            line_data_t data;
            data = {flit.data, rsp_first.data};
            if (data != truth_of(flit.hdr.addr)) begin
              fail($sformatf("AckData of line %h is not the committed value", flit.hdr.addr));
            end
            memory[flit.hdr.addr] = data;
            finish_snoop(flit.hdr.addr, MsgAckData);
          end
          rsp_second = 0;
        end else if (flit.hdr.beat) begin
          fail("answer starts with beat 1");
        end else if (flit.hdr.msg == MsgCompAck) begin
          stat_compacks++;
          // The stub frees an entry at fill done, so a later request of the
          // line may be open while this CompAck waits, and the home stays busy
          if (!stub_line_busy(flit.hdr.addr)) begin
            home_busy.delete(flit.hdr.addr);
          end
        end else if (flit.hdr.msg == MsgAckData) begin
          rsp_first  = flit;
          rsp_second = 1;
        end else if (flit.hdr.msg inside {MsgAck, MsgNack}) begin
          if (flit.hdr.msg == MsgNack) begin
            if ((decide_nacks == 0) || (flit.hdr.core_id != OwnCore)) begin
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
        stat_decides++;
        if (cru_snp_decide.nack) begin
          decide_nacks++;
          stat_cru_nacks++;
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
        if (l1.exists(line)) begin
          rsp.hit       = 1'b1;
          rsp.state     = l1[line].state;
          rsp.read_set  = l1[line].read_set;
          rsp.write_set = l1[line].write_set;
        end
        l1_locks[line] = l1_locked(line) ? l1_locks[line] + 1 : 1;
        if (hold_look) begin
          held_look = rsp;
          look_held = 1;
        end else begin
          l1_snp_look_valid <= 1'b1;
          l1_snp_look       <= rsp;
        end
      end else if (look_held && !hold_look) begin
        l1_snp_look_valid <= 1'b1;
        l1_snp_look       <= held_look;
        look_held = 0;
      end

      // Gang operations of the cycle that ends now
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
        if (l1.exists(line)) begin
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
        if (!l1_locked(line) && after_act.exists(line)) begin
          check_l1_after(line, after_act[line]);
          after_act.delete(line);
        end
        l1_snp_act_valid <= 1'b1;
        l1_snp_act       <= rsp;
      end

      // -----------------------------------------------------------------------
      // New traffic
      // -----------------------------------------------------------------------
      if (traffic_on) begin
        drive_traffic(req_fire);
        drive_snoops();
      end
      serve_traffic();

      // CompAck through the snoop handler
      if (!l2m_snp_compack_valid || compack_fire) begin
        if (compack_queue.size() != 0) begin
          l2m_snp_compack_valid <= 1'b1;
          l2m_snp_compack       <= compack_queue.pop_front();
          stat_compacks         += 0;
        end
      end

      // Backpressure
      l1_l2_fill_ready  <= !chance(stall_pct) && fill_room() && !hold_l1_fill
                           && !(l2_l1_fill_valid && l2_l1_fill.beat && l1_locked(l2_l1_fill.line));
      l1_l2_installed   <= fill_fire && l2_l1_fill.beat;
      l2m_l2p_alloc_ready <= !chance(stall_pct) && (stub_free_count > 1);
      l2m_l2p_wb_ready  <= (!chance(stall_pct) || (reserve_count != 0)) && (wb_free_count > 1);
      fab_snp_rsp_ready <= !chance(stall_pct);
      look_ready_draw   <= !chance(stall_pct);
      l1_snp_act_ready  <= !chance(stall_pct);
      cru_nack_draw     <= chance(cru_nack_pct);
      cru_level_draw    <= '{valid: 1'b1, value: 6'($urandom_range(63, 0))};

      // L1 capacity abort of a fill whose set holds written lines only. The
      // drain phase runs no commits, so without it the fill would wait forever.
      if (tx_active && !commit_now && l1_capacity_full()) begin
        abort_now <= 1'b1;
      end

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

  // Every way of the pending fill's set holds a line with W set that is not
  // leaving, so the fill can take no way
  function automatic bit l1_capacity_full();
    line_addr_t line;
    if (!l2_l1_fill_valid || fill_active || victim_busy) begin
      return 1'b0;
    end
    line = l2_l1_fill.line;
    if (l1.exists(line) || (l1_set_count(line) < L1Ways)) begin
      return 1'b0;
    end
    foreach (l1[other]) begin
      if ((other[L1SetWidth-1:0] == line[L1SetWidth-1:0])
          && (l1[other].leaving || !l1[other].write_set)) begin
        return 1'b0;
      end
    end
    return 1'b1;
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

  task automatic check_l1_after(line_addr_t line, msg_e msg);
    if (l1.exists(line) && (l1[line].state != MesiI)
        && ((msg != MsgFwdGetS) || (l1[line].state != MesiS))) begin
      fail($sformatf("line %h still held in the L1 after %s", line, msg.name()));
    end
  endtask

  task automatic finish_snoop(line_addr_t line, msg_e msg);
    if (!snoop_out.exists(line)) begin
      fail($sformatf("answer %s for line %h with no snoop", msg.name(), line));
      return;
    end
    stat_answers++;
    answer_msg[line] = msg;
    if (msg == MsgAckData) begin
      answer_data[line] = {snp_fab_rsp.data, rsp_first.data};
    end
    if ((snoop_out[line].msg == MsgInv) && (msg == MsgAckData)) begin
      fail("Inv answered with data");
    end
    if (msg == MsgNack) begin
      int unsigned latency;
      latency = int'(cycle - snoop_out[line].accepted);
      if (latency > worst_conflict_latency) begin
        worst_conflict_latency = latency;
      end
    end else begin
      // An answer may leave while the probe still holds the L1 line locked
      if (l1_locked(line)) begin
        after_act[line] = snoop_out[line].msg;
      end else begin
        check_l1_after(line, snoop_out[line].msg);
      end
      unique case (snoop_out[line].msg)
        MsgFwdGetS: home_view[line] = HomeSharer;
        default: begin
          home_view[line] = HomeNone;
          if (snoop_out[line].msg == MsgFwdGetX) begin
            // The requester writes the line
            truth[line]  = random_line();
            memory[line] = truth[line];
          end
        end
      endcase
    end
    snoop_out.delete(line);
    snoop_busy.delete(line);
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
    line = lines[$urandom_range(lines.size() - 1, 0)];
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

  task automatic drive_traffic(logic req_fire);
    // L1 MSHR request
    if ((!l1m_l2_req_valid || req_fire) && chance(req_pct)) begin
      int         idx;
      line_addr_t line;
      req_kind_e  req;
      idx  = -1;
      for (int entry = 0; entry < L1MshrEntries; entry++) begin
        if (!l1m[entry].valid && (idx < 0)) begin
          idx = entry;
        end
      end
      line = random_addr();
      if ((idx >= 0) && !l1m_line_busy(line)
          && !(l1.exists(line) && (l1[line].leaving || (l1[line].state != MesiS)))) begin
        req = l1.exists(line) ? ReqUpgrade : (chance(50) ? ReqGetS : ReqGetX);
        l1m[idx] = '{
          valid: 1'b1,
          line:  line,
          req:   req,
          tx:    tx_live && chance(50),
          epoch: tx_epoch
        };
        l1m_l2_req_valid <= 1'b1;
        l1m_l2_req       <= '{
          line:  line,
          req:   req,
          tx:    l1m[idx].tx,
          epoch: tx_epoch,
          idx:   l1_mshr_idx_t'(idx)
        };
      end
    end

    // Ownership prefetch
    if (!own_busy && chance(own_pct)) begin
      own_busy = 1;
      sb_l2_own_valid <= 1'b1;
      sb_l2_own       <= '{line: random_addr(), tx: tx_live, epoch: tx_state.epoch};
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
            if (trace_on) $display("[%0d] tx store %h", cycle, line);
          end
        end else if (!l1[line].write_set) begin
          l1[line].state = MesiM;
          l1[line].data  = random_line();
          truth[line]    = l1[line].data;
          if (trace_on) $display("[%0d] store %h", cycle, line);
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
    if (!victim_busy && chance(2)) begin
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

    // Home answers to MSHR requests, one at a time
    if (!l2m_l2p_fill_valid) begin
      for (int entry = 0; entry < StubEntries; entry++) begin
        if (stub[entry].valid && !stub[entry].filled && (stub[entry].due <= 16'(cycle))
            && (auto_home || forced_answer.exists(stub[entry].line))
            && !wb_pending(stub[entry].line) && !snoop_busy.exists(stub[entry].line)
            && !l2m_l2p_fill_valid) begin
          l2_fill_t fill;
          line_addr_t line;
          line         = stub[entry].line;
          fill         = '0;
          fill.idx     = l2_mshr_idx_t'(entry);
          fill.line    = line;
          fill.tx      = stub[entry].tx;
          fill.epoch   = stub[entry].epoch;
          fill.origin  = stub[entry].origin;
          fill.l1_idx  = stub[entry].l1_idx;
          fill.claim   = stub[entry].claim;
          fill.data    = memory.exists(line) ? memory[line] : truth_of(line);
          if (forced_answer.exists(line)) begin
            fill.kind  = forced_answer[line];
            fill.state = forced_state.exists(line) ? forced_state[line] : MesiE;
            if (fill.kind == L2FillGrant) begin
              home_view[line] = HomeOwner;
            end else if (fill.kind == L2FillData) begin
              home_view[line] = (fill.state == MesiS) ? HomeSharer : HomeOwner;
            end
            forced_answer.delete(line);
          end else if (chance(nack_pct)) begin
            fill.kind = L2FillNack;
          end else if ((stub[entry].req == ReqUpgrade)
                       && ((home_view.exists(line) && (home_view[line] == HomeSharer))
                           || (dr6_inv.exists(line) && chance(50)))) begin
            fill.kind = L2FillGrant;
            home_view[line] = HomeOwner;
          end else begin
            fill.kind = L2FillData;
            if (stub[entry].req == ReqGetS) begin
              fill.state = chance(50) ? MesiS : MesiE;
            end else begin
              fill.state = chance(20) ? MesiM : MesiE;
            end
            home_view[line] = (fill.state == MesiS) ? HomeSharer : HomeOwner;
          end
          dr6_inv.delete(line);
          l2m_l2p_fill_valid <= 1'b1;
          l2m_l2p_fill       <= fill;
          stub[entry].filled <= 1'b1;
          break;
        end
      end
    end

  endtask

  task automatic drive_snoops();
    if (!fab_snp_valid && (snp_queue.size() == 0) && chance(snp_pct)) begin
      line_addr_t line;
      bit         upgrade_wait;
      line = random_addr();
      void'(truth_of(line));
      upgrade_wait = 0;
      for (int entry = 0; entry < StubEntries; entry++) begin
        if (stub[entry].valid && (stub[entry].line == line) && (stub[entry].req == ReqUpgrade)
            && !stub[entry].filled) begin
          upgrade_wait = 1;
        end
      end
      if (!snoop_busy.exists(line) && !home_view.exists(line)) begin
        home_view[line] = HomeNone;
      end
      if (!snoop_busy.exists(line)
          && (!home_busy.exists(line)
              || (upgrade_wait && (home_view[line] == HomeSharer) && chance(30)))) begin
        fab_flit_t flit;
        flit              = '0;
        flit.hdr.addr     = line;
        flit.hdr.core_id  = 6'($urandom_range(63, 6));
        flit.hdr.tx       = chance(70);
        flit.hdr.level    = '{valid: chance(50), value: 6'($urandom_range(63, 0))};
        unique case (home_view[line])
          HomeOwner:  flit.hdr.msg = chance(50) ? MsgFwdGetS : MsgFwdGetX;
          default:    flit.hdr.msg = MsgInv;
        endcase
        if (home_busy.exists(line)) begin
          dr6_inv[line] = 1;
        end
        snoop_busy[line] = 1;
        snp_queue.push_back(flit);
      end
    end
  endtask

  // ===========================================================================
  // Directed steps
  // ===========================================================================

  function automatic line_addr_t line_at(int unsigned set, int unsigned tag);
    line_addr_t line;
    line = '0;
    line[3:0] = 4'(set);
    line[LineAddrWidth-1:4] = (LineAddrWidth-4)'(tag) + 'h200;
    return line;
  endfunction

  task automatic expect_that(bit condition, string msg);
    if (!condition) begin
      fail(msg);
    end
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Request a line from the L1 MSHR side and wait for its fill or Nack
  task automatic request(line_addr_t line, req_kind_e req, bit tx, output bit filled);
    int idx;
    @(negedge clk);
    while (l1m_l2_req_valid) @(negedge clk);
    idx = -1;
    for (int entry = 0; entry < L1MshrEntries; entry++) begin
      if (!l1m[entry].valid && (idx < 0)) begin
        idx = entry;
      end
    end
    l1m[idx] = '{valid: 1'b1, line: line, req: req, tx: tx, epoch: tx_epoch};
    l1m_l2_req_valid = 1'b1;
    l1m_l2_req       = '{line: line, req: req, tx: tx, epoch: tx_epoch,
                         idx: l1_mshr_idx_t'(idx)};
    fork
      begin
        while (l1m[idx].valid) @(negedge clk);
      end
      begin
        repeat (400) @(negedge clk);
        fail($sformatf("request for line %h not answered", line));
      end
    join_any
    disable fork;
    filled = l1.exists(line) && !l1[line].leaving && (l1[line].state != MesiI);
  endtask

  task automatic fetch(line_addr_t line, req_kind_e req, mesi_e state);
    bit filled;
    forced_answer[line] = L2FillData;
    forced_state[line]  = state;
    request(line, req, 1'b0, filled);
    expect_that(filled, $sformatf("line %h not filled", line));
  endtask

  task automatic snoop(msg_e msg, line_addr_t line, bit req_tx);
    fab_flit_t flit;
    @(negedge clk);
    flit             = '0;
    flit.hdr.msg     = msg;
    flit.hdr.addr    = line;
    flit.hdr.core_id = 6'd40;
    flit.hdr.tx      = req_tx;
    flit.hdr.level   = '{valid: 1'b1, value: 6'd3};
    answer_msg.delete(line);
    snoop_busy[line] = 1;
    snp_queue.push_back(flit);
  endtask

  task automatic wait_answer(line_addr_t line);
    fork
      begin
        while (!answer_msg.exists(line)) @(negedge clk);
      end
      begin
        repeat (400) @(negedge clk);
        fail($sformatf("snoop of line %h not answered", line));
      end
    join_any
    disable fork;
    wait_cycles(4);
  endtask

  task automatic store(line_addr_t line, bit tx);
    @(negedge clk);
    l1[line].state = MesiM;
    l1[line].data  = random_line();
    if (tx) begin
      l1[line].write_set = 1'b1;
    end else begin
      truth[line] = l1[line].data;
    end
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

  task automatic tx_abort();
    @(negedge clk);
    abort_now = 1'b1;
    wait_cycles(2);
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  // Committed M line read by a later transaction, non-transactional FwdGetX
  task automatic test_dr1();
    line_addr_t line;
    int unsigned aborts;
    line = line_at(0, 1);
    fetch(line, ReqGetX, MesiE);
    tx_begin();
    store(line, 1'b1);
    tx_commit();
    expect_that(truth[line] == l1[line].data, "commit did not take the store");
    tx_begin();
    @(negedge clk);
    l1[line].read_set = 1'b1;
    aborts = stat_aborts;
    snoop(MsgFwdGetX, line, 1'b0);
    wait_answer(line);
    expect_that(stat_aborts == aborts + 1, "conflict did not abort");
    expect_that(answer_msg[line] == MsgAckData, "FwdGetX not answered with data");
    expect_that(!l1.exists(line), "line kept in the L1");
  endtask

  // Snoop holds the line, a push that arrives during the lookup is refused
  task automatic test_dr3();
    line_addr_t line;
    int unsigned accepted;
    line = line_at(1, 2);
    fetch(line, ReqGetX, MesiE);
    store(line, 1'b0);
    tx_begin();
    accepted = stat_push_ok;
    snoop(MsgFwdGetS, line, 1'b1);
    while (!(snp_l1_look_valid && l1_snp_look_ready && (snp_l1_look.line == line))) begin
      @(negedge clk);
    end
    @(negedge clk);
    push_busy = 1;
    push_line = line;
    l1_l2_push_valid = 1'b1;
    l1_l2_push       = '{line: line, data: l1[line].data};
    wait_answer(line);
    while (push_busy) @(negedge clk);
    expect_that(stat_push_ok == accepted, "push accepted after the snoop took the line");
    expect_that(answer_msg[line] == MsgAckData, "FwdGetS not answered with data");
    expect_that(l1[line].state == MesiS, "L1 copy not shared");
    tx_commit();
  endtask

  // Read-set victim of an ended epoch tracks nothing; of the current one it does
  task automatic test_dr5();
    line_addr_t line;
    int unsigned decides;
    for (int round = 0; round < 2; round++) begin
      line = line_at(2, 3 + round);
      fetch(line, ReqGetS, MesiS);
      tx_begin();
      @(negedge clk);
      l1[line].read_set  = 1'b1;
      l1[line].leaving   = 1'b1;
      victim_busy        = 1;
      victim_line        = line;
      l1_l2_victim_valid = 1'b1;
      l1_l2_victim       = '{line: line, state: l1[line].state, read_set: 1'b1,
                             epoch: tx_epoch, data: '0};
      if (round == 0) begin
        abort_now = 1'b1;
      end
      while (victim_busy) @(negedge clk);
      wait_cycles(2);
      if (round == 0) begin
        tx_begin();
      end
      decides = stat_decides;
      cru_nack_pct = 100;
      snoop(MsgInv, line, 1'b1);
      wait_answer(line);
      if (round == 0) begin
        expect_that(stat_decides == decides, "stale tracked bit counted");
        expect_that(answer_msg[line] == MsgAck, "Inv not acknowledged");
      end else begin
        expect_that(stat_decides == decides + 1, "tracked line did not conflict");
        expect_that(answer_msg[line] == MsgNack, "tracked line not defended");
      end
      tx_commit();
    end
  endtask

  // Inv meets a shared line with an Upgrade pending; Grant, Nack or Data follows
  task automatic test_dr6();
    line_addr_t    line;
    l2_fill_kind_e kinds [3];
    bit            filled;
    kinds = '{L2FillGrant, L2FillNack, L2FillData};
    auto_home = 0;
    foreach (kinds[round]) begin
      line = line_at(3, 5 + round);
      fetch(line, ReqGetS, MesiS);
      last_alloc.delete(line);
      fork
        request(line, ReqUpgrade, 1'b0, filled);
        begin
          while (!last_alloc.exists(line)) @(negedge clk);
          expect_that(last_alloc[line] == ReqUpgrade, "shared line not upgraded");
          snoop(MsgInv, line, 1'b0);
          wait_answer(line);
          expect_that(answer_msg[line] == MsgAck, "Inv with Upgrade pending not acknowledged");
          if (kinds[round] == L2FillData) begin
            truth[line]  = random_line();
            memory[line] = truth[line];
          end
          forced_answer[line] = kinds[round];
          forced_state[line]  = MesiM;
        end
      join
      if (kinds[round] == L2FillNack) begin
        expect_that(!filled, "Nacked Upgrade filled the L1");
        forced_answer[line] = L2FillData;
        forced_state[line]  = MesiE;
        last_alloc.delete(line);
        request(line, ReqUpgrade, 1'b0, filled);
        expect_that(last_alloc[line] == ReqGetX, "retry after a lost line not sent as GetX");
      end
      expect_that(filled, "upgraded line not filled");
      snoop(MsgFwdGetX, line, 1'b0);
      wait_answer(line);
      expect_that(answer_msg[line] == MsgAckData, "owned line not answered with data");
    end
    auto_home = 1;
  endtask

  // Snoop of a line whose L1 fill is still queued waits; other lines go on
  task automatic test_dr7();
    line_addr_t line;
    line_addr_t other;
    bit         filled;
    line  = line_at(4, 8);
    other = line_at(5, 9);
    hold_l1_fill = 1;
    forced_answer[line] = L2FillData;
    forced_state[line]  = MesiS;
    fork
      request(line, ReqGetS, 1'b0, filled);
      // The CompAck waits for the L1 install, so the snoops come while the home
      // still waits for it, as a snoop from another source of the line would
      begin
        while (!l2_l1_fill_valid || (l2_l1_fill.line != line)) @(negedge clk);
        snoop(MsgInv, line, 1'b0);
        snoop(MsgInv, other, 1'b0);
        wait_answer(other);
        expect_that(!answer_msg.exists(line), "snoop passed the queued L1 fill");
        wait_cycles(10);
        expect_that(!answer_msg.exists(line), "snoop passed the queued L1 fill");
        hold_l1_fill = 0;
        wait_answer(line);
        expect_that(answer_msg[line] == MsgAck, "Inv after the fill not acknowledged");
      end
    join
    expect_that(filled || !l1.exists(line), "fill lost");
    expect_that(!l1.exists(line), "line kept in the L1 after Inv");
  endtask

  // Conflicting forward behind a stream of data answers
  task automatic test_dr10(bit req_tx);
    line_addr_t owned [6];
    line_addr_t target;
    int unsigned worst;
    stall_pct = 0;
    foreach (owned[index]) begin
      owned[index] = line_at(6 + (index % 2), 10 + index);
      fetch(owned[index], ReqGetX, MesiE);
      store(owned[index], 1'b0);
    end
    target = line_at(8, 20);
    fetch(target, ReqGetS, MesiE);
    tx_begin();
    @(negedge clk);
    l1[target].read_set = 1'b1;
    cru_nack_pct = 100;
    foreach (owned[index]) begin
      snoop(MsgFwdGetS, owned[index], 1'b1);
    end
    snoop(MsgFwdGetX, target, req_tx);
    wait_answer(target);
    foreach (owned[index]) begin
      wait_answer(owned[index]);
    end
    worst = answer_latency[target];
    $display("conflicting %s forward behind %0d data answers: first RSP flit %0d cycles after acceptance",
             req_tx ? "transactional" : "non-transactional", $size(owned), worst);
    expect_that(worst <= 8, "conflicting forward answered later than 8 cycles");
    expect_that(answer_msg[target] == (req_tx ? MsgNack : MsgAckData), "wrong conflict answer");
    if (req_tx) begin
      tx_commit();
    end
    stall_pct = 20;
  endtask

  // The L1 look of a FwdGetS that met W is answered 256 epochs later, in a
  // transaction running under the same epoch value, and must not conflict
  task automatic test_epoch_wrap();
    line_addr_t  line;
    int unsigned decides;
    epoch_t      start;
    stall_pct = 0;
    line = line_at(12, 30);
    fetch(line, ReqGetX, MesiE);
    tx_begin();
    store(line, 1'b1);
    start        = tx_epoch;
    decides      = stat_decides;
    cru_nack_pct = 100;
    hold_look    = 1;
    snoop(MsgFwdGetS, line, 1'b1);
    while (!look_held) @(negedge clk);
    tx_commit();
    for (int round = 1; round < 256; round++) begin
      tx_begin();
      tx_commit();
    end
    expect_that(tx_epoch == start, "epoch did not come back to its value");
    tx_begin();
    hold_look = 0;
    wait_answer(line);
    expect_that(stat_decides == decides, "look of an ended transaction taken as current");
    expect_that(answer_msg[line] == MsgAckData, "FwdGetS of an M line not answered with data");
    tx_commit();
    stall_pct = 20;
  endtask

  // A conflicting forward behind a forward whose look the L1 refuses. Invs
  // of lines not held go first, so that each round meets other entries and
  // another lookup pick order.
  task automatic test_look_block();
    line_addr_t held;
    line_addr_t target;
    line_addr_t absent;
    int unsigned worst;
    stall_pct = 0;
    worst     = 0;
    for (int round = 0; round < 6; round++) begin
      held   = line_at(13, 31 + 2 * round);
      target = line_at(14, 32 + 2 * round);
      fetch(held, ReqGetX, MesiE);
      fetch(target, ReqGetS, MesiE);
      tx_begin();
      @(negedge clk);
      l1[target].read_set = 1'b1;
      cru_nack_pct        = 100;
      look_block_line     = held;
      look_block          = 1'b1;
      for (int index = 0; index < round; index++) begin
        absent = line_at(15, 80 + 8 * round + index);
        void'(truth_of(absent));
        snoop(MsgInv, absent, 1'b0);
      end
      snoop(MsgFwdGetS, held, 1'b1);
      snoop(MsgFwdGetX, target, 1'b1);
      wait_answer(target);
      worst = (answer_latency[target] > worst) ? answer_latency[target] : worst;
      expect_that(answer_latency[target] <= 8,
                  $sformatf("round %0d: conflicting forward held behind a refused look", round));
      expect_that(answer_msg[target] == MsgNack, "wrong conflict answer");
      look_block = 1'b0;
      wait_answer(held);
      expect_that(answer_msg[held] == MsgAckData, "FwdGetS of an owned line not answered with data");
      for (int index = 0; index < round; index++) begin
        wait_answer(line_at(15, 80 + 8 * round + index));
      end
      tx_commit();
    end
    $display("conflicting forward behind a refused look: first RSP flit %0d cycles after acceptance at worst",
             worst);
    stall_pct = 20;
  endtask

  // One Inv per cycle to lines not held, with RSP and the L1 always ready
  task automatic test_inv_rate();
    longint unsigned first;
    longint unsigned last;
    int unsigned     count;
    stall_pct = 0;
    wait_cycles(4);
    @(negedge clk);
    for (int index = 0; index < 48; index++) begin
      fab_flit_t flit;
      flit          = '0;
      flit.hdr.msg  = MsgInv;
      flit.hdr.addr = line_at(index % 16, 100 + index);
      answer_msg.delete(flit.hdr.addr);
      snoop_busy[flit.hdr.addr] = 1;
      snp_queue.push_back(flit);
    end
    first = 0;
    last  = 0;
    count = 0;
    for (int guard = 0; (guard < 400) && (count < 48); guard++) begin
      @(negedge clk);
      if (fab_snp_valid && snp_fab_ready) begin
        if (count == 0) begin
          first = cycle;
        end
        count++;
        last = cycle;
      end
    end
    $display("%0d Inv accepted in %0d cycles", count, last - first + 1);
    expect_that(last - first + 1 <= 52, "SNP not taken at one per cycle");
    for (int index = 0; index < 48; index++) begin
      wait_answer(line_at(index % 16, 100 + index));
    end
    stall_pct = 20;
  endtask

  // Stale hint after an abort: the probe finds the line gone from the L1
  task automatic test_dr2();
    line_addr_t line;
    int unsigned decides;
    line = line_at(9, 21);
    fetch(line, ReqGetX, MesiE);
    tx_begin();
    store(line, 1'b1);
    tx_abort();
    expect_that(!l1.exists(line), "write-set line survived the abort");
    tx_begin();
    decides = stat_decides;
    snoop(MsgFwdGetX, line, 1'b1);
    wait_answer(line);
    expect_that(stat_decides == decides, "aborted line still conflicts");
    expect_that(answer_msg[line] == MsgAckData, "owned line not answered from the L2");
    tx_commit();
  endtask

  // Every way of one set wanted by an ownership request, then Data for a
  // seventeenth line of the set ahead of every Grant
  task automatic test_pinned_set();
    line_addr_t lines [L2Ways + 1];
    int unsigned upgrades;
    bit          filled;
    auto_home = 0;
    stall_pct = 0;
    foreach (lines[index]) begin
      lines[index] = line_at(11, 40 + index);
    end
    for (int index = 0; index < L2Ways; index++) begin
      fetch(lines[index], ReqGetS, MesiS);
    end

    upgrades = 0;
    for (int index = 0; index < L2Ways; index++) begin
      @(negedge clk);
      last_alloc.delete(lines[index]);
      own_busy        = 1;
      sb_l2_own_valid = 1'b1;
      sb_l2_own       = '{line: lines[index], tx: 1'b0, epoch: tx_state.epoch};
      while (own_busy) @(negedge clk);
      wait_cycles(4);
      expect_that(last_alloc.exists(lines[index]), "ownership request dropped");
      upgrades += (last_alloc[lines[index]] == ReqUpgrade) ? 1 : 0;
    end
    expect_that(upgrades == L2Ways - 1, $sformatf("%0d Upgrades pin the whole set", upgrades));

    forced_answer[lines[L2Ways]] = L2FillData;
    forced_state[lines[L2Ways]]  = MesiE;
    request(lines[L2Ways], ReqGetS, 1'b0, filled);
    expect_that(filled, "fill into a pinned set not installed");

    for (int index = 0; index < L2Ways; index++) begin
      forced_answer[lines[index]] = (last_alloc[lines[index]] == ReqUpgrade) ? L2FillGrant
                                                                             : L2FillData;
      forced_state[lines[index]]  = MesiM;
    end
    fork
      begin
        while (stub_free_count != StubEntries) @(negedge clk);
      end
      begin
        repeat (2000) @(negedge clk);
        fail("ownership requests of the pinned set not served");
      end
    join_any
    disable fork;
    auto_home = 1;
    stall_pct = 20;
  endtask

  // ===========================================================================
  // Access offered in the first cycle after reset
  // ===========================================================================

  // SNP and an L1 request are offered from cycle 0 and must be taken once the
  // sweep is done, within a few cycles
  task automatic check_first_access();
    longint unsigned release_cycle;
    longint unsigned snp_cycle;
    longint unsigned req_cycle;
    fab_flit_t       flit;
    bit              filled;
    @(negedge clk);
    release_cycle = cycle;
    flit          = '0;
    flit.hdr.msg  = MsgInv;
    flit.hdr.addr = line_at(0, 60);
    snoop_busy[flit.hdr.addr] = 1;
    snp_queue.push_back(flit);
    snp_cycle = 0;
    req_cycle = 0;
    fork
      request(line_at(1, 61), ReqGetS, 1'b0, filled);
      begin
        while (!(fab_snp_valid && snp_fab_ready)) begin
          if (l2_l1m_req_ready || snp_fab_ready || l2p_l2m_fill_ready || l2_l1_victim_ready
              || l2_l1_push_ready || l2_sb_own_ready) begin
            fail("port ready during the sweep");
          end
          @(negedge clk);
        end
        snp_cycle = cycle - release_cycle;
      end
      begin
        while (!(l1m_l2_req_valid && l2_l1m_req_ready)) @(negedge clk);
        req_cycle = cycle - release_cycle;
      end
    join
    $display("first SNP taken %0d cycles after reset, first L1 request %0d", snp_cycle, req_cycle);
    expect_that((snp_cycle >= L2Sets) && (snp_cycle <= L2Sets + 14), "SNP not taken right after the sweep");
    expect_that((req_cycle >= L2Sets) && (req_cycle <= L2Sets + 14), "L1 request not taken right after the sweep");
    wait_answer(flit.hdr.addr);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  function automatic bit quiet();
    return (l1m_outstanding == 0) && (stub_free_count == StubEntries) && (snoop_out.size() == 0)
        && !fab_snp_valid && (compack_queue.size() == 0) && !l2m_snp_compack_valid
        && !victim_busy && !push_busy && !own_busy && !l1m_l2_req_valid && !snp_fab_rsp_valid;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    void'($urandom(seed));
    trace_on = $test$plusargs("trace");
    errors       = 0;
    cycle        = 0;
    req_pct      = 40;
    snp_pct      = 30;
    store_pct    = 20;
    stall_pct    = 20;
    nack_pct     = 10;
    tx_pct       = 0;
    cru_nack_pct = 50;
    own_pct      = 5;
    line_tags    = 24;
    set_span     = 2;
    traffic_on   = 0;
    mid_reset    = 0;
    auto_home    = 1;
    hold_l1_fill = 0;
    hold_look    = 0;
    look_block   = 1'b0;
    look_block_line = '0;
    tx_epoch     = '0;
    decide_nacks = 0;
    worst_conflict_latency = 0;
    capacity_delay = 0;

    unique case (test_name)
      "random": begin
      end
      "random_tx": begin
        tx_pct = 5;
      end
      "random_reset": begin
        mid_reset = 1;
        tx_pct    = 5;
      end
      "random_pressure": begin
        tx_pct    = 10;
        set_span  = 1;
        line_tags = 40;
        store_pct = 40;
        snp_pct   = 5;
      end
      "directed": begin
        run_cycles = 0;
      end
      default: begin
        $fatal(1, "unknown test %s", test_name);
      end
    endcase

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    if (mid_reset) begin
      wait (init_done);
      traffic_on = 1;
      repeat (run_cycles / 3) @(posedge clk);
      rst_n <= 1'b0;
      traffic_on = 0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      check_first_access();
    end

    wait (init_done);
    if (test_name == "directed") begin
      $display("DR-1");
      test_dr1();
      $display("DR-3");
      test_dr3();
      $display("DR-5");
      test_dr5();
      $display("DR-6 and Nack of an Upgrade of a lost line");
      test_dr6();
      $display("DR-7 and snoop behind an L1 fill");
      test_dr7();
      $display("DR-10 and conflicting forward latency");
      test_dr10(1'b1);
      test_dr10(1'b0);
      $display("DR-2 stale hint");
      test_dr2();
      $display("Look refused for one line");
      test_look_block();
      $display("Look held across 256 epochs");
      test_epoch_wrap();
      $display("SNP rate");
      test_inv_rate();
      $display("Fill into a set with every way pinned");
      test_pinned_set();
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
        $display("L1 MSHRs %0d, stub free %0d, snoops %0d, CompAcks %0d, victim %0d, push %0d, own %0d, req %0d",
                 l1m_outstanding, stub_free_count, snoop_out.size(), compack_queue.size(),
                 victim_busy, push_busy, own_busy, l1m_l2_req_valid);
        foreach (l1m[entry]) begin
          if (l1m[entry].valid) begin
            $display("  L1 MSHR %0d line %h req %s", entry, l1m[entry].line, l1m[entry].req.name());
          end
        end
        foreach (snoop_out[line]) begin
          $display("  snoop %s line %h", snoop_out[line].msg.name(), line);
        end
        $display("  l2m fill %0d line %h kind %s, L1 fill %0d line %h ready %0d, fill wait %0d evict %0d",
                 l2m_l2p_fill_valid, l2m_l2p_fill.line, l2m_l2p_fill.kind.name(), l2_l1_fill_valid,
                 l2_l1_fill.line, l1_l2_fill_ready, u_l2_pipe.fill_wait_q, u_l2_pipe.evict_valid_q);
        $display("  wb busy %0d beats %b, snoop valid %b", u_l2_pipe.wb_busy_q, 2'b0,
                 u_snoop.valid_q);
        foreach (stub[entry]) begin
          if (stub[entry].valid) begin
            $display("  stub %0d line %h req %s filled %0d due %0d", entry, stub[entry].line,
                     stub[entry].req.name(), stub[entry].filled, stub[entry].due);
          end
        end
        $fatal(1, "watchdog: traffic did not drain");
      end
    join_any
    disable fork;

    foreach (own_open_count[line]) begin
      if (own_open_count[line] != 0) fail($sformatf("ownership request for %h never reported ended", line));
    end
    $display("fills %0d, L1 Nacks %0d, snoops %0d, answers %0d, writebacks %0d, L1 victims %0d",
             stat_fills, stat_nacks_l1, stat_snoops, stat_answers, stat_wb, stat_victims);
    $display("inclusion probes %0d, capacity aborts %0d", stat_evict_probes, stat_capacity);
    $display("pushes %0d (%0d accepted), CompAcks %0d, decisions %0d (%0d Nack), commits %0d, aborts %0d",
             stat_pushes, stat_push_ok, stat_compacks, stat_decides, stat_cru_nacks,
             stat_commits, stat_aborts);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
