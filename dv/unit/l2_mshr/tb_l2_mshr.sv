// =============================================================================
// tb_l2_mshr.sv : L2 MSHR testbench with pipeline driver and home stub
// =============================================================================

module tb_l2_mshr;
  import bft_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned ReqLines    = 96;
  localparam int unsigned WbLines     = 24;
  localparam line_addr_t  ReqBase     = 42'h0_0000_1000;
  localparam line_addr_t  WbBase      = 42'h0_0000_8000;
  localparam core_id_t    OwnCoreId   = 6'd9;
  localparam int unsigned InitCycles  = 6;
  localparam int unsigned ResetCycles = 3;

  typedef enum int {
    ModeFill,
    ModeStale,
    ModeHold,
    ModeRelease,
    ModeRandom,
    ModeReset,
    ModeStaleReport,
    ModeDrain
  } mode_e;

  int unsigned seed      = 1;
  int unsigned cycles    = 6000;
  int unsigned nack_pct  = 20;
  int unsigned wb_pct    = 15;
  int unsigned alloc_pct = 40;
  int unsigned ready_pct = 70;
  int unsigned max_delay = 40;

  // ===========================================================================
  // Clock and DUT
  // ===========================================================================

  logic          clk = 1'b0;
  logic          rst_n;
  logic          init_done;
  tx_state_t     tx_state;

  logic          req_valid;
  logic          req_ready;
  fab_flit_t     req_flit;
  logic          dat_valid;
  logic          dat_ready;
  fab_flit_t     dat_flit;
  logic          alloc_valid;
  logic          alloc_ready;
  l2_alloc_t     alloc;
  line_addr_t    match_line;
  l2m_match_t    match;
  logic          fill_valid;
  logic          fill_ready;
  l2_fill_t      fill;
  logic          fill_done_valid;
  l2_mshr_idx_t  fill_done;
  logic          wb_valid;
  logic          wb_ready;
  wb_req_t       wb;
  logic          look_valid;
  line_addr_t    look_line;
  l2m_look_rsp_t look;
  logic          look_data_due;
  line_data_t    look_data_expect;
  logic          compack_valid;
  logic          compack_ready;
  line_addr_t    compack;
  logic          cru_valid;
  logic          cru_ready;
  nack_info_t    cru_nack;
  logic          nack_pending;
  logic          tx_pending;
  logic          fills_pending;

  always #5 clk = ~clk;

  bft_l2_mshr u_dut (
    .clk_i                     (clk),
    .rst_ni                    (rst_n),
    .init_done_i               (init_done),
    .core_id_i                 (OwnCoreId),
    .tx_state_i                (tx_state),
    .l2m_fab_req_valid_o       (req_valid),
    .fab_l2m_req_ready_i       (req_ready),
    .l2m_fab_req_o             (req_flit),
    .fab_l2m_dat_valid_i       (dat_valid),
    .l2m_fab_dat_ready_o       (dat_ready),
    .fab_l2m_dat_i             (dat_flit),
    .l2p_l2m_alloc_valid_i     (alloc_valid),
    .l2m_l2p_alloc_ready_o     (alloc_ready),
    .l2p_l2m_alloc_i           (alloc),
    .l2p_l2m_match_line_i      (match_line),
    .l2m_l2p_match_o           (match),
    .l2m_l2p_fill_valid_o      (fill_valid),
    .l2p_l2m_fill_ready_i      (fill_ready),
    .l2m_l2p_fill_o            (fill),
    .l2p_l2m_fill_done_valid_i (fill_done_valid),
    .l2p_l2m_fill_done_i       (fill_done),
    .l2p_l2m_wb_valid_i        (wb_valid),
    .l2m_l2p_wb_ready_o        (wb_ready),
    .l2p_l2m_wb_i              (wb),
    .snp_l2m_look_valid_i      (look_valid),
    .snp_l2m_look_line_i       (look_line),
    .l2m_snp_look_o            (look),
    .l2m_snp_compack_valid_o   (compack_valid),
    .snp_l2m_compack_ready_i   (compack_ready),
    .l2m_snp_compack_o         (compack),
    .l2m_cru_nack_valid_o      (cru_valid),
    .cru_l2m_nack_ready_i      (cru_ready),
    .l2m_cru_nack_o            (cru_nack),
    .l2m_cru_nack_pending_o    (nack_pending),
    .l2m_l1m_answered_valid_o  (answered_valid),
    .l2m_l1m_answered_o        (answered_idx),
    .l2m_l1m_answered_grant_o  (answered_grant),
    .l2m_ac_tx_pending_o       (tx_pending),
    .l2m_ac_fills_pending_o    (fills_pending)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef enum int {
    PhaseSend,
    PhaseWait,
    PhaseAnswered,
    PhaseDone,
    PhaseNackFree
  } phase_e;

  typedef struct {
    l2_alloc_t     alloc;
    phase_e        phase;
    bit            follow_put;
    bit [127:0]    levels;
    level_t        sent_level;
    l2_fill_kind_e kind;
    mesi_e         state;
    line_data_t    data;
    int            idx;
    int            passed;
    bit            cru_wait;
    bit            handoff;
    bit            answered;
    longint        report_cycle;
  } req_model_t;

  typedef struct {
    wb_req_t entry;
    int      sent;
    int      passed;
  } wb_model_t;

  typedef struct {
    line_addr_t line;
    msg_e       msg;
    mesi_e      state;
    core_id_t   nacker_id;
    level_t     nacker_level;
    longint     due;
    line_data_t data;
  } answer_t;

  typedef struct {
    l2_mshr_idx_t idx;
    longint       due;
  } done_t;

  req_model_t reqs [line_addr_t];

  // Answer of an L1 request, reported a cycle after its last DAT flit
  logic         answered_valid;
  l1_mshr_idx_t answered_idx;
  logic         answered_grant;
  bit           answered_due;
  l1_mshr_idx_t answered_due_idx;
  bit           answered_due_grant;
  int unsigned  answered_seen;

  function automatic void answer_done(line_addr_t line, bit grant);
    if (reqs.exists(line)) begin
      reqs[line].answered = 1'b1;
    end
    if (reqs.exists(line) && (reqs[line].alloc.origin == OriginL1)) begin
      answered_due       = 1'b1;
      answered_due_idx   = reqs[line].alloc.l1_idx;
      answered_due_grant = grant;
    end
  endfunction
  wb_model_t  wbs [line_addr_t];
  answer_t    answers [$];
  done_t      dones [$];
  nack_info_t cru_expect [$];
  line_addr_t cru_lines [$];
  int         nack_count;

  answer_t    dat_current;
  bit         dat_busy;
  bit         dat_second;

  mode_e      mode;
  longint     cycle;
  longint     mode_start;
  int         errors;
  int         peak;
  int         completed;
  int         nacks_to_cru;
  int         nacks_dropped;
  int         puts_done;
  int         look_wb_hits;
  int         resets_done;
  int         followed_puts;
  int         held_putacks;
  int         held_fills;
  int         fills_taken;
  int         stale_looks;
  int         dat_wait;
  int         dat_wait_max;
  bit         hold_answers;
  bit         hold_putacks;
  bit         stale_started;
  bit         lone_put_offered;
  longint     stale_cycle;
  int         same_cycle_follows;
  line_addr_t stale_line;
  bit         first_after_init;
  bit         was_init;
  bit         hold_reports;
  bit         hold_tx;
  int         tx_script;
  longint     handoff_gap_max;
  int         stale_reports;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic line_data_t random_line_data();
    line_data_t data;
    for (int w = 0; w < LineWidth / 32; w++) begin
      data[w*32+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic level_t expected_stamp();
    if (tx_state.active && tx_state.chain_policy && tx_state.level.valid) begin
      return tx_state.level;
    end
    return '0;
  endfunction

  function automatic int open_count();
    int count = 0;
    foreach (reqs[line]) begin
      if (reqs[line].phase != PhaseNackFree) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit look_open(line_addr_t line);
    return reqs.exists(line) && (reqs[line].phase inside {PhaseSend, PhaseWait, PhaseAnswered});
  endfunction

  function automatic msg_e request_msg(req_kind_e kind);
    case (kind)
      ReqGetX:    return MsgGetX;
      ReqUpgrade: return MsgUpgrade;
      default:    return MsgGetS;
    endcase
  endfunction

  task automatic fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endtask

  task automatic clear_model();
    reqs.delete();
    wbs.delete();
    answers.delete();
    dones.delete();
    cru_expect.delete();
    cru_lines.delete();
    dat_busy     = 1'b0;
    dat_second   = 1'b0;
  endtask

  // ===========================================================================
  // Checks of combinational outputs against the reference state
  // ===========================================================================

  task automatic check_outputs();
    bit         expect_hit;
    bit         expect_pending;
    line_addr_t line;

    // Pipeline match
    line = match_line;
    if (reqs.exists(line) && (reqs[line].phase == PhaseNackFree)) begin
      if (!match.mshr_hit && reqs[line].cru_wait) begin
        fail($sformatf("Nacked line %h freed before its report was taken", line));
      end else if (!match.mshr_hit) begin
        reqs.delete(line);
      end
    end else if (match.mshr_hit != reqs.exists(line)) begin
      fail($sformatf("match mshr_hit %0b for line %h", match.mshr_hit, line));
    end
    if (match.wb_hit != wbs.exists(line)) begin
      fail($sformatf("match wb_hit %0b for line %h", match.wb_hit, line));
    end

    // Snoop look-up, its line data one cycle after a valid look-up
    if (look_data_due && (look.wb_data != look_data_expect)) begin
      fail("look wb data one cycle after the look-up");
    end
    look_data_due = 1'b0;
    line       = look_line;
    expect_hit = look_open(line);
    if (look.mshr_hit != expect_hit) begin
      fail($sformatf("look mshr_hit %0b for line %h", look.mshr_hit, line));
    end else if (expect_hit && (look.mshr_req != reqs[line].alloc.req)) begin
      fail($sformatf("look mshr_req %0d for line %h", look.mshr_req, line));
    end
    if (wbs.exists(line) && (line == stale_line) && (wbs[line].sent == 2)) begin
      stale_looks++;
    end
    if (look.wb_hit != wbs.exists(line)) begin
      fail($sformatf("look wb_hit %0b for line %h", look.wb_hit, line));
    end else if (look.wb_hit) begin
      look_wb_hits++;
      if (look.wb_dirty != wbs[line].entry.dirty) begin
        fail($sformatf("look wb dirty for line %h", line));
      end
      if (look_valid) begin
        look_data_due    = 1'b1;
        look_data_expect = wbs[line].entry.data;
      end
    end

    // Transaction pending
    expect_pending = 1'b0;
    foreach (reqs[l]) begin
      if (look_open(l) && reqs[l].alloc.tx && (reqs[l].alloc.epoch == tx_state.epoch)) begin
        expect_pending = tx_state.active;
      end
    end
    if (tx_pending != expect_pending) begin
      fail($sformatf("tx_pending %0b, expected %0b", tx_pending, expect_pending));
    end

    // Unanswered transactional requests of the ended epoch
    expect_pending = 1'b0;
    foreach (reqs[l]) begin
      if (!reqs[l].answered && reqs[l].alloc.tx && (reqs[l].alloc.epoch == tx_state.epoch - 8'd1)) begin
        expect_pending = 1'b1;
      end
    end
    if (fills_pending != expect_pending) begin
      fail($sformatf("fills_pending %0b, expected %0b", fills_pending, expect_pending));
    end

    // Nack hand-off stall
    expect_pending = 1'b0;
    foreach (reqs[l]) begin
      if (reqs[l].handoff && (reqs[l].alloc.epoch == tx_state.epoch)) begin
        expect_pending = tx_state.active;
      end
    end
    if (nack_pending != expect_pending) begin
      fail($sformatf("nack_pending %0b, expected %0b", nack_pending, expect_pending));
    end

    // Allocation ready
    if (init_done) begin
      if ((open_count() == L2MshrEntries) && alloc_ready) begin
        fail("alloc ready with every entry open");
      end
      if ((reqs.size() < L2MshrEntries) && !alloc_ready) begin
        fail("alloc not ready with a free entry");
      end
      if ((wbs.size() < WbEntries) != wb_ready) begin
        fail($sformatf("wb ready %0b with %0d writebacks", wb_ready, wbs.size()));
      end
    end
  endtask

  // ===========================================================================
  // Events of the cycle that just ended
  // ===========================================================================

  task automatic take_req();
    line_addr_t line = req_flit.hdr.addr;
    level_t     level;
    answer_t    answer;

    if (req_flit.hdr.core_id != OwnCoreId) begin
      fail("REQ core ID");
    end
    if ((req_flit.hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade})
        && ((req_flit.hdr.beat != 1'b0) || (req_flit.hdr.state != MesiI) || (req_flit.data != '0))) begin
      fail($sformatf("request for line %h has a field that must be zero", line));
    end
    if ((req_flit.hdr.msg inside {MsgPutM, MsgPutE})
        && ((req_flit.hdr.level != '0) || (req_flit.hdr.tx != 1'b0)
            || (req_flit.hdr.state != ((req_flit.hdr.msg == MsgPutM) ? MesiM : MesiE))
            || ((req_flit.hdr.msg == MsgPutE) && (req_flit.data != '0)))) begin
      fail($sformatf("Put for line %h has a wrong field", line));
    end
    if (!(req_flit.hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade, MsgPutM, MsgPutE})) begin
      fail($sformatf("message %0d on REQ", req_flit.hdr.msg));
    end

    // Writebacks, counted against every unblocked request still waiting
    if (req_flit.hdr.msg inside {MsgPutM, MsgPutE}) begin
      if (!req_flit.hdr.beat) begin
        foreach (reqs[l]) begin
          if ((reqs[l].phase == PhaseSend)
              && !(reqs[l].follow_put && wbs.exists(l) && (wbs[l].sent == 0))) begin
            reqs[l].passed++;
            if (reqs[l].passed > L2MshrEntries + 1) begin
              fail($sformatf("request for line %h starved by Puts", l));
            end
          end
        end
      end
      if (!wbs.exists(line)) begin
        fail($sformatf("Put for line %h without writeback", line));
        return;
      end
      if ((req_flit.hdr.msg == MsgPutM) != wbs[line].entry.dirty) begin
        fail($sformatf("Put kind for line %h", line));
      end
      if (req_flit.hdr.msg == MsgPutM) begin
        if (req_flit.hdr.beat != (wbs[line].sent == 1)) begin
          fail($sformatf("PutM beat order for line %h", line));
        end
        if (req_flit.data != wbs[line].entry.data[req_flit.hdr.beat*BeatWidth+:BeatWidth]) begin
          fail($sformatf("PutM data for line %h", line));
        end
        wbs[line].sent++;
      end else begin
        wbs[line].sent = 2;
      end
      if (wbs[line].sent == 2) begin
        answer.line = line;
        answer.msg  = MsgPutAck;
        answer.due  = cycle + $urandom_range(max_delay);
        if (line == stale_line) begin
          answer.due = cycle + 40;
        end
        answers.push_back(answer);
      end
      return;
    end

    // Requests, counted against every Put still waiting
    foreach (wbs[l]) begin
      if (wbs[l].sent == 0) begin
        wbs[l].passed++;
        if (wbs[l].passed > WbEntries + 1) begin
          fail($sformatf("Put for line %h starved by requests", l));
        end
      end
    end
    if (!reqs.exists(line) || (reqs[line].phase != PhaseSend)) begin
      fail($sformatf("request for line %h not waiting to be sent", line));
      return;
    end
    if (req_flit.hdr.msg != request_msg(reqs[line].alloc.req)) begin
      fail($sformatf("request kind for line %h", line));
    end
    if (req_flit.hdr.tx != reqs[line].alloc.tx) begin
      fail($sformatf("request tx flag for line %h", line));
    end
    level = req_flit.hdr.level;
    if (!reqs[line].levels[level]) begin
      fail($sformatf("request level %h for line %h never current", level, line));
    end
    if (reqs[line].follow_put) begin
      followed_puts++;
      if (wbs.exists(line) && (wbs[line].sent == 0)) begin
        fail($sformatf("request for line %h overtook its Put", line));
      end
    end
    reqs[line].phase      = PhaseWait;
    reqs[line].sent_level = level;

    // Home answer
    answer.line = line;
    answer.due  = cycle + 1 + $urandom_range(max_delay);
    answer.data = random_line_data();
    if (chance(nack_pct)) begin
      answer.msg          = MsgNack;
      answer.state        = MesiI;
      // Nacker IDs rotate so that waiting reports are told apart
      nack_count++;
      answer.nacker_id    = core_id_t'(nack_count % 64);
      answer.nacker_level = level_t'($urandom_range(127));
    end else if ((reqs[line].alloc.req == ReqUpgrade) && chance(75)) begin
      answer.msg   = MsgGrant;
      answer.state = MesiM;
    end else begin
      answer.msg   = MsgData;
      answer.state = (reqs[line].alloc.req == ReqGetS) ? (chance(50) ? MesiS : MesiE) : MesiM;
    end
    answers.push_back(answer);
  endtask

  task automatic take_dat();
    line_addr_t line = dat_flit.hdr.addr;
    nack_info_t info;

    if (dat_flit.hdr.msg == MsgPutAck) begin
      if (!wbs.exists(line) || (wbs[line].sent != 2)) begin
        fail($sformatf("PutAck for line %h not expected", line));
      end
      wbs.delete(line);
      puts_done++;
      if (mode == ModeHold) begin
        held_putacks++;
      end
      dat_busy = 1'b0;
      return;
    end
    if (dat_flit.hdr.msg == MsgData && dat_flit.hdr.beat) begin
      dat_busy   = 1'b0;
      dat_second = 1'b0;
      answer_done(line, 1'b1);
      return;
    end

    // First flit of a response
    if (!reqs.exists(line) || (reqs[line].phase != PhaseWait)) begin
      fail($sformatf("response for line %h without a request", line));
      dat_busy = 1'b0;
      return;
    end
    reqs[line].phase = PhaseAnswered;
    reqs[line].state = dat_current.state;
    reqs[line].data  = dat_current.data;
    case (dat_flit.hdr.msg)
      MsgData:  reqs[line].kind = L2FillData;
      MsgGrant: reqs[line].kind = L2FillGrant;
      default:  reqs[line].kind = L2FillNack;
    endcase
    if (dat_flit.hdr.msg == MsgData) begin
      dat_second = 1'b1;
    end else begin
      dat_busy = 1'b0;
      answer_done(line, dat_flit.hdr.msg != MsgNack);
    end
    if (dat_flit.hdr.msg == MsgNack) begin
      if ((reqs[line].alloc.origin == OriginL1) && reqs[line].alloc.tx && tx_state.active
          && (reqs[line].alloc.epoch == tx_state.epoch)) begin
        info.nacker_id    = dat_current.nacker_id;
        info.nacker_level = dat_current.nacker_level;
        info.sent_level   = reqs[line].sent_level;
        info.tx           = 1'b1;
        info.epoch        = reqs[line].alloc.epoch;
        cru_expect.push_back(info);
        cru_lines.push_back(line);
        reqs[line].cru_wait     = 1'b1;
        reqs[line].handoff      = 1'b1;
        reqs[line].report_cycle = -1;
        nacks_to_cru++;
      end else begin
        nacks_dropped++;
      end
    end
  endtask

  task automatic take_fill();
    line_addr_t line = fill.line;
    done_t      done;

    if (!reqs.exists(line) || (reqs[line].phase != PhaseAnswered)) begin
      fail($sformatf("fill for line %h without an answer", line));
      return;
    end
    if ((fill.kind != reqs[line].kind) || (fill.state != reqs[line].state)) begin
      fail($sformatf("fill kind or state for line %h", line));
    end
    if ((fill.tx != reqs[line].alloc.tx) || (fill.epoch != reqs[line].alloc.epoch)
        || (fill.origin != reqs[line].alloc.origin) || (fill.l1_idx != reqs[line].alloc.l1_idx)) begin
      fail($sformatf("fill request fields for line %h", line));
    end
    if ((fill.kind == L2FillData) && (fill.data != reqs[line].data)) begin
      fail($sformatf("fill data for line %h", line));
    end
    reqs[line].idx = int'(fill.idx);
    if (!(fill_done_valid && (fill_done == fill.idx))) begin
      done.idx = fill.idx;
      done.due = cycle + $urandom_range(8);
      dones.push_back(done);
    end
  endtask

  task automatic apply_fill_done();
    bit found = 1'b0;
    foreach (reqs[line]) begin
      if ((reqs[line].phase == PhaseAnswered) && (reqs[line].idx == int'(fill_done))) begin
        found            = 1'b1;
        reqs[line].phase = (reqs[line].kind == L2FillNack) ? PhaseNackFree : PhaseDone;
        if (reqs[line].handoff && (reqs[line].report_cycle >= 0)
            && (cycle - reqs[line].report_cycle > handoff_gap_max)) begin
          handoff_gap_max = cycle - reqs[line].report_cycle;
        end
        reqs[line].handoff = 1'b0;
        if (reqs[line].kind == L2FillNack) begin
          completed++;
        end
      end
    end
    if (!found) begin
      fail($sformatf("fill done for entry %0d without a fill", fill_done));
    end
  endtask

  task automatic take_compack();
    if (!reqs.exists(compack) || (reqs[compack].phase != PhaseDone)) begin
      fail($sformatf("CompAck for line %h not owed", compack));
      return;
    end
    reqs.delete(compack);
    completed++;
  endtask

  task automatic take_cru();
    int hit = -1;
    foreach (cru_expect[n]) begin
      if ((hit < 0) && (cru_expect[n] == cru_nack)) begin
        hit = n;
      end
    end
    if (hit < 0) begin
      fail($sformatf("unexpected Nack report %p", cru_nack));
    end else begin
      if (reqs.exists(cru_lines[hit])) begin
        reqs[cru_lines[hit]].cru_wait     = 1'b0;
        reqs[cru_lines[hit]].report_cycle = cycle;
      end
      if (cru_nack.epoch != tx_state.epoch) begin
        stale_reports++;
      end
      cru_expect.delete(hit);
      cru_lines.delete(hit);
    end
  endtask

  // ===========================================================================
  // Drivers for the next cycle
  // ===========================================================================

  function automatic line_addr_t pick_request_line();
    line_addr_t line;
    for (int tries = 0; tries < 8; tries++) begin
      line = ReqBase + line_addr_t'($urandom_range(ReqLines - 1) * 64 + $urandom_range(3));
      if (!reqs.exists(line) && !wbs.exists(line)) begin
        return line;
      end
    end
    return '1;
  endfunction

  function automatic line_addr_t pick_wb_line();
    line_addr_t line;
    for (int tries = 0; tries < 8; tries++) begin
      line = WbBase + line_addr_t'($urandom_range(WbLines - 1));
      if (!reqs.exists(line) && !wbs.exists(line)) begin
        return line;
      end
    end
    return '1;
  endfunction

  task automatic new_alloc(line_addr_t line);
    l2_alloc_t next;
    next.line   = line;
    next.origin = chance(30) ? OriginOwn : OriginL1;
    if (next.origin == OriginOwn) begin
      next.req    = chance(50) ? ReqGetX : ReqUpgrade;
      next.l1_idx = '0;
    end else begin
      next.req    = req_kind_e'($urandom_range(2));
      next.l1_idx = l1_mshr_idx_t'($urandom_range(15));
    end
    next.tx    = chance(60);
    next.epoch = chance(85) ? tx_state.epoch : tx_state.epoch - 8'd1;
    // A new line either claims a way or reserves a writeback entry
    next.reserve = (next.req != ReqUpgrade) && chance(50);
    next.claim   = (next.req != ReqUpgrade) && !next.reserve;
    alloc_valid <= 1'b1;
    alloc       <= next;
  endtask

  task automatic drive_alloc(bit taken);
    line_addr_t line;
    bit         busy = alloc_valid && !taken;

    if (busy) begin
      return;
    end
    alloc_valid <= 1'b0;
    case (mode)
      ModeFill: begin
        line = pick_request_line();
        if (line != '1) begin
          new_alloc(line);
        end
      end
      ModeRandom, ModeHold, ModeStaleReport: begin
        if (chance((mode == ModeHold) ? 80 : alloc_pct)) begin
          line = pick_request_line();
          if (chance(10)) begin
            foreach (wbs[l]) begin
              if (!reqs.exists(l) && (wbs[l].sent == 0)) begin
                line = l;
              end
            end
          end
          if (line != '1) begin
            new_alloc(line);
          end
        end
      end
      default: begin
      end
    endcase
  endtask

  task automatic drive_wb(bit taken);
    wb_req_t    next;
    line_addr_t line;

    if (wb_valid && !taken) begin
      return;
    end
    wb_valid <= 1'b0;
    if ((mode inside {ModeRandom, ModeHold}) && chance(wb_pct)) begin
      line = pick_wb_line();
      if ((line != '1) && !wbs.exists(line)) begin
        next.line  = line;
        next.dirty = chance(60);
        next.data  = random_line_data();
        wb_valid <= 1'b1;
        wb       <= next;
      end
    end
  endtask

  // A lone Put first, so that REQ arbitration favours requests next. Then a
  // writeback and a request of one line in the same cycle, with REQ held so
  // that both wait together.
  task automatic drive_stale();
    wb_req_t next;

    if ((mode != ModeStale) || stale_started || alloc_valid || wb_valid
        || (reqs.size() >= L2MshrEntries)) begin
      return;
    end
    if (!lone_put_offered) begin
      next.line  = stale_line + 1;
      next.dirty = 1'b0;
      next.data  = '0;
      wb_valid <= 1'b1;
      wb       <= next;
      lone_put_offered = 1'b1;
      return;
    end
    if (wbs.exists(stale_line + 1) && (wbs[stale_line + 1].sent != 2)) begin
      return;
    end
    next.line  = stale_line;
    next.dirty = 1'b1;
    next.data  = random_line_data();
    wb_valid <= 1'b1;
    wb       <= next;
    new_alloc(stale_line);
    stale_started = 1'b1;
    stale_cycle   = cycle;
  endtask

  task automatic drive_dat(bit taken);
    int        pick = -1;
    fab_flit_t flit;

    if (dat_valid && !taken) begin
      return;
    end
    dat_valid <= 1'b0;

    // Second beat of Data follows at once
    if (dat_second) begin
      flit          = dat_flit;
      flit.hdr.beat = 1'b1;
      flit.data     = dat_current.data[BeatWidth+:BeatWidth];
      dat_valid <= 1'b1;
      dat_flit  <= flit;
      return;
    end
    if (dat_busy || chance(20)) begin
      return;
    end
    foreach (answers[n]) begin
      if ((pick < 0) && (answers[n].due <= cycle)
          && !(hold_answers && (answers[n].msg != MsgPutAck))
          && !(hold_putacks && (answers[n].msg == MsgPutAck))) begin
        pick = n;
      end
    end
    if (pick < 0) begin
      return;
    end
    dat_current = answers[pick];
    answers.delete(pick);
    dat_busy = 1'b1;

    flit           = '0;
    flit.hdr.msg   = dat_current.msg;
    flit.hdr.addr  = dat_current.line;
    flit.hdr.state = dat_current.state;
    if (dat_current.msg == MsgNack) begin
      flit.hdr.core_id = dat_current.nacker_id;
      flit.hdr.level   = dat_current.nacker_level;
    end
    if (dat_current.msg == MsgData) begin
      flit.data = dat_current.data[0+:BeatWidth];
    end
    dat_valid <= 1'b1;
    dat_flit  <= flit;
  endtask

  // A fill still offered next cycle may be taken and finished in that cycle,
  // as the pipeline does for a Nack or Grant
  task automatic drive_fill(bit taken);
    int pick = -1;
    fill_done_valid <= 1'b0;
    fill_ready      <= chance(ready_pct);
    if (mode == ModeHold) begin
      fill_ready <= 1'b0;
      return;
    end
    if (mode == ModeRelease) begin
      fill_ready <= 1'b1;
    end
    if (fill_valid && !taken && chance(30)) begin
      fill_ready      <= 1'b1;
      fill_done_valid <= 1'b1;
      fill_done       <= fill.idx;
      return;
    end
    foreach (dones[n]) begin
      if ((pick < 0) && (dones[n].due <= cycle)) begin
        pick = n;
      end
    end
    if (pick >= 0) begin
      fill_done_valid <= 1'b1;
      fill_done       <= dones[pick].idx;
      dones.delete(pick);
    end
  endtask

  task automatic drive_tx_state();
    tx_state_t next = tx_state;
    if (tx_script == 2) begin
      next.active  = 1'b0;
      next.epoch   = next.epoch + 8'd1;
      next.level   = '0;
      next.stalled = 1'b0;
      tx_script    = 1;
    end else if (tx_script == 1) begin
      next.active = 1'b1;
      tx_script   = 0;
    end else if (chance(1) && !hold_tx) begin
      if (next.active) begin
        // The level is left behind at times, and must still not be sent
        next.active      = 1'b0;
        next.epoch       = next.epoch + 8'd1;
        next.level       = chance(50) ? '0 : next.level;
        next.stalled     = 1'b0;
      end else begin
        next.active       = 1'b1;
        next.chain_policy = chance(75);
      end
    end
    if (next.active && chance(3)) begin
      next.level = level_t'($urandom_range(127));
    end
    tx_state <= next;
  endtask

  task automatic drive_looks();
    int         n;
    line_addr_t line;

    // Match line: retire lines whose Nacked entry may still be held
    line = ReqBase + line_addr_t'($urandom_range(ReqLines - 1) * 64);
    foreach (reqs[l]) begin
      if (chance(5)) begin
        line = l;
      end
    end
    foreach (reqs[l]) begin
      if ((reqs[l].phase == PhaseNackFree) && (chance(50) || !reqs[l].cru_wait)) begin
        line = l;
      end
    end
    match_line <= line;

    // Look line: writebacks and open requests get most looks
    look_valid <= chance(50);
    if (mode == ModeStale) begin
      look_line <= stale_line;
      return;
    end
    line = WbBase + line_addr_t'($urandom_range(WbLines - 1));
    n    = $urandom_range(3);
    if (n == 0) begin
      foreach (reqs[l]) begin
        if (chance(20)) begin
          line = l;
        end
      end
    end
    look_line <= line;
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================

  task automatic step();
    bit req_take;
    bit dat_take;
    bit alloc_take;
    bit wb_take;
    bit fill_take;
    bit ack_take;
    bit cru_take;
    int open;
    req_model_t entry;

    // Longest DAT flit wait for ready
    dat_wait = (dat_valid && !dat_ready && init_done) ? dat_wait + 1 : 0;
    if (dat_wait > dat_wait_max) begin
      dat_wait_max = dat_wait;
    end

    req_take   = req_valid && req_ready;
    dat_take   = dat_valid && dat_ready;
    alloc_take = alloc_valid && alloc_ready;
    wb_take    = wb_valid && wb_ready;
    fill_take  = fill_valid && fill_ready;
    ack_take   = compack_valid && compack_ready;
    cru_take   = cru_valid && cru_ready;

    // Answer reports of the DAT flits of the cycle before
    if (init_done && ((answered_valid !== answered_due) ||
                      (answered_due && ((answered_idx !== answered_due_idx) ||
                                        (answered_grant !== answered_due_grant))))) begin
      fail($sformatf("answer report %0b entry %0d grant %0b, expected %0b entry %0d grant %0b",
                     answered_valid, answered_idx, answered_grant, answered_due, answered_due_idx,
                     answered_due_grant));
    end
    if (answered_valid) answered_seen++;
    answered_due = 1'b0;

    // Reset and initialization windows accept nothing
    if (!init_done) begin
      look_data_due = 1'b0;
      if (alloc_ready || wb_ready || dat_ready || req_valid || fill_valid || compack_valid
          || cru_valid) begin
        fail("activity before init done");
      end
    end else begin
      check_outputs();
      if (first_after_init) begin
        if (!alloc_take || !wb_take) begin
          fail("access in the first cycle after init not taken");
        end
        first_after_init = 1'b0;
      end
    end

    // Sample stamp levels for requests still waiting to be sent
    foreach (reqs[line]) begin
      if (reqs[line].phase == PhaseSend) begin
        reqs[line].levels[expected_stamp()] = 1'b1;
      end
    end

    // Events
    if (req_take) begin
      take_req();
    end
    if (dat_take) begin
      take_dat();
    end
    if (fill_take) begin
      take_fill();
      fills_taken++;
    end
    if (fill_done_valid) begin
      apply_fill_done();
    end
    if (ack_take) begin
      take_compack();
    end
    if (cru_take) begin
      take_cru();
    end
    if (wb_take) begin
      wbs[wb.line].entry = wb;
      wbs[wb.line].sent   = 0;
      wbs[wb.line].passed = 0;
      if (alloc_take && (alloc.line == wb.line)) begin
        same_cycle_follows++;
      end
    end
    if (alloc_take) begin
      entry.alloc      = alloc;
      entry.phase      = PhaseSend;
      entry.idx        = -1;
      entry.follow_put = wbs.exists(alloc.line) && (wbs[alloc.line].sent == 0);
      entry.levels     = '0;
      entry.passed     = 0;
      entry.cru_wait   = 1'b0;
      entry.handoff    = 1'b0;
      entry.answered   = 1'b0;
      entry.report_cycle = -1;
      entry.levels[expected_stamp()] = 1'b1;
      reqs[alloc.line] = entry;
    end

    open = open_count();
    if (open > peak) begin
      peak = open;
    end

    // Drivers
    drive_alloc(alloc_take);
    drive_wb(wb_take);
    drive_stale();
    drive_dat(dat_take);
    drive_fill(fill_take);
    drive_tx_state();
    drive_looks();
    req_ready     <= ((mode == ModeStale) && stale_started && (cycle < stale_cycle + 6))
                     ? 1'b0 : chance(ready_pct);
    compack_ready <= chance(ready_pct);
    cru_ready     <= hold_reports ? 1'b0 : chance(ready_pct);
  endtask

  task automatic start_mode(mode_e next);
    mode       = next;
    mode_start = cycle;
    $display("cycle %0d: mode %s", cycle, next.name());
  endtask

  task automatic quiet_inputs();
    alloc_valid     <= 1'b0;
    wb_valid        <= 1'b0;
    dat_valid       <= 1'b0;
    fill_done_valid <= 1'b0;
    req_ready       <= 1'b0;
    fill_ready      <= 1'b0;
    compack_ready   <= 1'b0;
    cru_ready       <= 1'b0;
  endtask

  // Reset held for a few cycles, then the init window, then a request and a
  // writeback waiting in the first cycle after init
  task automatic do_reset();
    wb_req_t first_wb;
    rst_n     <= 1'b0;
    init_done <= 1'b0;
    quiet_inputs();
    clear_model();
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    repeat (InitCycles) begin
      @(posedge clk);
      cycle++;
      step();
    end
    clear_model();
    init_done        <= 1'b1;
    first_after_init = 1'b1;
    new_alloc(pick_request_line());
    first_wb.line  = pick_wb_line();
    first_wb.dirty = 1'b1;
    first_wb.data  = random_line_data();
    wb_valid <= 1'b1;
    wb       <= first_wb;
    resets_done++;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("nack_pct=%d", nack_pct));
    void'($value$plusargs("wb_pct=%d", wb_pct));
    void'($value$plusargs("alloc_pct=%d", alloc_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($urandom(seed));
    $display("seed %0d cycles %0d nack_pct %0d wb_pct %0d", seed, cycles, nack_pct, wb_pct);

    errors       = 0;
    fills_taken  = 0;
    same_cycle_follows = 0;
    stale_started = 1'b0;
    stale_cycle   = 0;
    nack_count   = 0;
    peak         = 0;
    dat_wait     = 0;
    dat_wait_max = 0;
    cycle        = 0;
    hold_answers = 1'b0;
    hold_putacks = 1'b0;
    hold_reports = 1'b0;
    hold_tx      = 1'b0;
    tx_script    = 0;
    handoff_gap_max = 0;
    stale_reports   = 0;
    stale_line   = WbBase + line_addr_t'(WbLines + 5);
    tx_state     <= '0;
    match_line   <= '0;
    look_line    <= '0;
    look_valid   <= 1'b0;
    look_data_due = 1'b0;
    alloc        <= '0;
    wb           <= '0;
    dat_flit     <= '0;
    fill_done    <= '0;
    mode         = ModeReset;
    first_after_init = 1'b0;

    do_reset();

    // Every entry in flight at once
    start_mode(ModeFill);
    hold_answers = 1'b1;
    while ((open_count() < L2MshrEntries) || (reqs.size() != open_count())
           || (cycle < mode_start + 200)) begin
      @(posedge clk);
      cycle++;
      step();
      if (cycle > mode_start + 2000) begin
        $fatal(1, "entries never all in flight");
      end
    end
    $display("cycle %0d: %0d requests in flight", cycle, open_count());
    hold_answers = 1'b0;

    // Put held at the home while the line is requested again and looked up
    start_mode(ModeStale);
    hold_putacks = 1'b0;
    stale_started    = 1'b0;
    lone_put_offered = 1'b0;
    while (!stale_started || (cycle < stale_cycle + 4) || wbs.exists(stale_line)
           || reqs.exists(stale_line)) begin
      @(posedge clk);
      cycle++;
      step();
      if (cycle > mode_start + 2000) begin
        $fatal(1, "stale Put case never finished");
      end
    end

    // Pipeline takes no fill while answers and PutAcks keep arriving
    // A running transaction throughout, so that its Nacks are reported and
    // then wait behind the held fills
    start_mode(ModeHold);
    held_putacks = 0;
    hold_tx      = 1'b1;
    if (!tx_state.active) begin
      tx_script = 1;
    end
    while (cycle < mode_start + 400) begin
      @(posedge clk);
      cycle++;
      step();
    end
    held_fills = 0;
    foreach (reqs[l]) begin
      if ((reqs[l].phase == PhaseAnswered) && (reqs[l].idx < 0)) begin
        held_fills++;
      end
    end
    $display("cycle %0d: %0d fills held, %0d PutAcks taken meanwhile", cycle, held_fills,
             held_putacks);
    if ((held_fills < L2MshrEntries / 2) || (held_putacks == 0)) begin
      fail("held fills did not fill the buffer or PutAcks were not taken");
    end

    // Held fills leave one per cycle once the pipeline takes them
    start_mode(ModeRelease);
    fills_taken = 0;
    while (cycle < mode_start + held_fills + 3) begin
      @(posedge clk);
      cycle++;
      step();
    end
    $display("cycle %0d: %0d fills taken in %0d cycles", cycle, fills_taken, held_fills + 3);
    if (fills_taken < held_fills) begin
      fail("held fills not handed one per cycle");
    end
    $display("longest wait from a taken Nack report to its hand-off: %0d cycles",
             handoff_gap_max);

    // A Nack report held while its transaction aborts and a new one begins.
    // Older reports may sit in front of it, so the case is tried again.
    start_mode(ModeStaleReport);
    hold_tx = 1'b1;
    for (int attempt = 0; (attempt < 20) && (stale_reports == 0); attempt++) begin
      longint wait_start;
      hold_reports = 1'b0;
      if (!tx_state.active) begin
        tx_script = 1;
      end
      repeat (20) begin
        @(posedge clk);
        cycle++;
        step();
      end
      hold_reports = 1'b1;
      wait_start   = cycle;
      while (!(cru_valid && tx_state.active && (cru_nack.epoch == tx_state.epoch))
             && (cycle < wait_start + 300)) begin
        @(posedge clk);
        cycle++;
        step();
      end
      tx_script = 2;
      repeat (4) begin
        @(posedge clk);
        cycle++;
        step();
      end
      hold_reports = 1'b0;
      repeat (20) begin
        @(posedge clk);
        cycle++;
        step();
      end
    end
    hold_tx = 1'b0;
    $display("cycle %0d: %0d Nack reports taken after their epoch ended", cycle, stale_reports);
    if (stale_reports == 0) begin
      fail("no Nack report left the unit after its epoch ended");
    end

    // Random traffic with a reset in the middle
    start_mode(ModeRandom);
    while (cycle < mode_start + cycles / 2) begin
      @(posedge clk);
      cycle++;
      step();
    end
    start_mode(ModeReset);
    do_reset();
    start_mode(ModeRandom);
    while (cycle < mode_start + cycles / 2) begin
      @(posedge clk);
      cycle++;
      step();
    end

    // Drain
    start_mode(ModeDrain);
    while ((reqs.size() != 0) || (wbs.size() != 0) || (cru_expect.size() != 0)) begin
      @(posedge clk);
      cycle++;
      step();
      if (cycle > mode_start + 5000) begin
        $fatal(1, "drain never finished: %0d requests, %0d writebacks, %0d reports",
               reqs.size(), wbs.size(), cru_expect.size());
      end
    end
    repeat (4) begin
      @(posedge clk);
      cycle++;
      step();
    end
    if (req_valid || fill_valid || compack_valid || cru_valid || tx_pending || nack_pending
        || fills_pending) begin
      fail("unit not idle after drain");
    end

    $display("peak requests in flight: %0d", peak);
    $display("requests sent behind their own Put: %0d, looks of the held stale Put: %0d",
             followed_puts, stale_looks);
    $display("writeback and request of one line taken together: %0d", same_cycle_follows);
    $display("longest DAT stall: %0d cycles", dat_wait_max);
    $display("completed %0d, Nacks to CRU %0d, dropped %0d, Puts %0d, look wb hits %0d, resets %0d",
             completed, nacks_to_cru, nacks_dropped, puts_done, look_wb_hits, resets_done);
    if (peak != L2MshrEntries) begin
      fail("peak below the entry count");
    end
    if (dat_wait_max != 0) begin
      fail("DAT stalled after init");
    end
    if ((followed_puts == 0) || (stale_looks == 0) || (same_cycle_follows == 0)) begin
      fail("stale Put case not exercised");
    end
    if (handoff_gap_max <= 8) begin
      fail("no Nack hand-off waited over 8 cycles after its report was taken");
    end
    $display("answer reports %0d", answered_seen);
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
