// =============================================================================
// bft_snoop_formal.sv : snoop handler with a one-line L1 and free fabric
// =============================================================================

module bft_snoop_formal
  import bft_pkg::*;
  import bft_l2_pkg::*;
(
  input logic     clk,

  // Free choices of the environment
  input logic     snp_new,
  input logic [1:0] snp_kind,
  input logic     snp_on_x,
  input logic     snp_req_tx,
  input level_t   snp_level,
  input logic     rsp_ready,
  input logic     look_ready,
  input logic     act_ready,
  input logic     pass_ready,
  input logic     arrive_late,
  input logic     fill_wait,
  input logic     l2_hit_other,
  input logic     l2_tracked,
  input logic     l2_modified,
  input logic     cru_nack,
  input level_t   cru_level,
  input logic     tx_begin,
  input logic     tx_commit,
  input epoch_t   epoch_step,
  input logic     tx_store,
  input logic     evict_new,
  input logic     evict_on_x,
  input logic     compack_new,
  input logic     wb_hit,
  input logic     upgrade_pending,
  input logic     fill_busy,
  input logic     x_start_shared,
  input logic     x_fill_new,
  input logic     x_fill_tx,
  input logic     x_fill_install
);

  // ===========================================================================
  // Lines and reset
  // ===========================================================================

  localparam line_addr_t LineX = 42'h1;
  localparam line_addr_t LineY = 42'h2;

  logic rst_n;
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q;

  // ===========================================================================
  // Device under proof
  // ===========================================================================

  tx_state_t                   tx_state;
  logic                        snp_valid_q;
  fab_flit_t                   snp_flit_q;
  logic                        snp_ready;
  logic                        rsp_valid;
  fab_flit_t                   rsp;
  logic                        look_valid;
  probe_look_t                 look;
  logic                        look_rsp_valid_q;
  probe_look_rsp_t             look_rsp_q;
  logic                        act_valid;
  probe_act_t                  act;
  logic                        act_rsp_valid_q;
  probe_act_rsp_t              act_rsp_q;
  beat_t                       act_beat_q;
  logic                        decide_valid;
  decide_req_t                 decide;
  decide_rsp_t                 decision;
  line_addr_t                  wb_look_line;
  l2m_look_rsp_t               wb_look;
  logic                        compack_valid_q;
  logic                        compack_ready;
  logic                        pass_valid;
  snp_pass_t                   pass;
  line_mark_t [SnpEntries-1:0] locks;
  logic [2:0]                  stage_valid_q;
  snp_idx_t                    stage_idx_q [3];
  line_addr_t                  stage_line_q [3];
  logic [2:0]                  stage_read_q;
  logic                        look_l2_valid;
  snp_look_t                   look_l2;
  logic [1:0]                  beat_valid;
  snp_beat_t [1:0]             beats;
  busy_mark_t [BusyLines-1:0]  busy;
  logic                        cancel_valid;
  line_addr_t                  cancel_line;
  logic                        evict_valid_q;
  line_addr_t                  evict_line_q;
  logic                        evict_ready;
  logic                        evict_done;
  logic                        capacity;

  bft_snoop u_snoop (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .init_done_i             (1'b1),
    .core_id_i               (6'd9),
    .tx_state_i              (tx_state),
    .fab_snp_valid_i         (snp_valid_q),
    .snp_fab_ready_o         (snp_ready),
    .fab_snp_i               (snp_flit_q),
    .snp_fab_rsp_valid_o     (rsp_valid),
    .fab_snp_rsp_ready_i     (rsp_ready),
    .snp_fab_rsp_o           (rsp),
    .snp_l1_look_valid_o     (look_valid),
    .l1_snp_look_ready_i     (look_ready),
    .snp_l1_look_o           (look),
    .l1_snp_look_valid_i     (look_rsp_valid_q),
    .l1_snp_look_i           (look_rsp_q),
    .snp_l1_act_valid_o      (act_valid),
    .l1_snp_act_ready_i      (act_ready),
    .snp_l1_act_o            (act),
    .l1_snp_act_valid_i      (act_rsp_valid_q),
    .l1_snp_act_i            (act_rsp_q),
    .l1_snp_act_beat_i       (act_beat_q),
    .snp_l1_read_hold_o      (),
    .l1_snp_fill_wait_i      (fill_wait),
    .snp_cru_decide_valid_o  (decide_valid),
    .cru_snp_decide_ready_i  (1'b1),
    .snp_cru_decide_o        (decide),
    .cru_snp_decide_i        (decision),
    .snp_l2m_look_valid_o    (),
    .snp_l2m_look_line_o     (wb_look_line),
    .l2m_snp_look_i          (wb_look),
    .l2m_snp_compack_valid_i (compack_valid_q),
    .snp_l2m_compack_ready_o (compack_ready),
    .l2m_snp_compack_i       (LineY),
    .snp_l2p_pass_valid_o    (pass_valid),
    .l2p_snp_pass_ready_i    (pass_ready),
    .l2p_snp_hold_i          (1'b0),
    .l2p_snp_hold_soon_i     (1'b0),
    .snp_l2p_pass_o          (pass),
    .snp_l2p_lock_o          (locks),
    .snp_l2p_arrive_valid_o  (),
    .snp_l2p_arrive_line_o   (),
    .snp_l2p_lookup_wait_o   (),
    .l2p_snp_arrive_late_i   (arrive_late),
    .l2p_snp_look_valid_i    (look_l2_valid),
    .l2p_snp_look_i          (look_l2),
    .l2p_snp_beat_valid_i    (beat_valid),
    .l2p_snp_beat_i          (beats),
    .l2p_snp_busy_i          (busy),
    .snp_l2p_cancel_valid_o  (cancel_valid),
    .snp_l2p_cancel_line_o   (cancel_line),
    .l2p_snp_evict_valid_i   (evict_valid_q),
    .snp_l2p_evict_ready_o   (evict_ready),
    .l2p_snp_evict_i         (evict_line_q),
    .snp_l2p_evict_done_o    (evict_done),
    .snp_l2p_capacity_o      (capacity)
  );

  // ===========================================================================
  // Transaction and conflict decisions
  // ===========================================================================

  logic   active_q;
  epoch_t epoch_q;
  logic   x_fill_q;
  logic   x_fill_tx_q;
  logic [1:0] x_outstanding_q;
  logic   abort_fire;
  logic   commit_fire;

  always_comb begin
    tx_state        = '0;
    tx_state.active = active_q;
    tx_state.epoch  = epoch_q;
    decision        = '0;
    if (decide_valid && decide.conflict && active_q) begin
      if (cru_nack && decide.req_tx) begin
        decision.nack       = 1'b1;
        decision.nack_level = '{valid: 1'b1, value: cru_level.value};
      end else begin
        decision.abort_self = 1'b1;
      end
    end
  end

  // No transactional drain store is outstanding at a commit
  assign abort_fire  = decide_valid && decision.abort_self;
  assign commit_fire = active_q && tx_commit && !decide_valid && !(x_fill_q && x_fill_tx_q);

  // The epoch moves by a free amount at each end, which stands for any number
  // of short transactions in between, 256 of them included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      epoch_q  <= '0;
    end else if (abort_fire || commit_fire) begin
      active_q <= 1'b0;
      epoch_q  <= epoch_q + epoch_step;
    end else if (!active_q && tx_begin) begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // One-line L1: line X with its write-set bit, line Y never present
  // ===========================================================================

  logic       x_present_q;
  mesi_e      x_state_q;
  logic       x_write_q;
  logic       x_fill_fire;
  logic       x_cancel;
  logic       x_given_q;
  logic [3:0] x_locks_q;
  line_addr_t act_line_q [SnpEntries];
  logic       act_on_x;

  assign act_on_x = act_line_q[act.tag] == LineX;

  // A granted permission fill of the held line X, with a transactional store
  // or not. It installs only while no probe holds X, and a probe that takes X
  // cancels it. It is granted only while no snoop of X is open, as the home
  // and the L2 line lock ensure.
  logic x_l2_locked;

  always_comb begin
    x_l2_locked = 1'b0;
    for (int entry = 0; entry < SnpEntries; entry++) begin
      x_l2_locked |= locks[entry].valid && (locks[entry].line == LineX);
    end
  end

  assign x_cancel    = act_valid && act_ready && act_on_x && act.cancel_fill;
  assign x_fill_fire = x_fill_q && x_fill_install && (x_locks_q == '0) && !x_cancel
                    && !(look_valid && look_ready && (look.line == LineX));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_fill_q    <= 1'b0;
      x_fill_tx_q <= 1'b0;
    end else if (x_cancel || x_fill_fire) begin
      x_fill_q    <= 1'b0;
      x_fill_tx_q <= 1'b0;
    end else if (!x_fill_q && x_fill_new && x_present_q && (x_state_q == MesiS)
                 && !x_l2_locked && (x_outstanding_q == '0)) begin
      x_fill_q    <= 1'b1;
      x_fill_tx_q <= x_fill_tx && active_q && !abort_fire && !commit_fire;
    end else if (abort_fire || commit_fire) begin
      x_fill_tx_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_present_q      <= 1'b1;
      x_state_q        <= x_start_shared ? MesiS : MesiM;
      x_write_q        <= 1'b0;
      x_locks_q        <= '0;
      look_rsp_valid_q <= 1'b0;
      act_rsp_valid_q  <= 1'b0;
    end else begin
      look_rsp_valid_q <= look_valid && look_ready;
      act_rsp_valid_q  <= act_valid && act_ready;

      if (look_valid && look_ready) begin
        act_line_q[look.tag] <= look.line;
        look_rsp_q           <= '0;
        look_rsp_q.tag       <= look.tag;
        look_rsp_q.lock      <= probe_lock_t'(look.tag);
        if ((look.line == LineX) && x_present_q) begin
          look_rsp_q.hit       <= 1'b1;
          look_rsp_q.state     <= x_state_q;
          look_rsp_q.write_set <= x_write_q;
        end
      end

      // Locks follow the looks and acts of line X. A store in the cycle of a
      // look is ordered before it by the L1, so the model blocks it instead.
      if ((look_valid && look_ready && (look.line == LineX))
          != (act_valid && act_ready && act_on_x)) begin
        x_locks_q <= (look_valid && look_ready && (look.line == LineX)) ? x_locks_q + 1'b1
                                                                          : x_locks_q - 1'b1;
      end

      // Act against the state of this cycle; speculative data is marked in
      // bit 0 of both beats, and beat 1 follows a dirty answer
      act_beat_q <= act_rsp_q.data;
      if (act_valid && act_ready) begin
        act_rsp_q     <= '0;
        act_rsp_q.tag <= act.tag;
        if (act_on_x && x_present_q && act.read_data && (x_state_q == MesiM)) begin
          act_rsp_q.dirty   <= 1'b1;
          act_rsp_q.data[0] <= x_write_q && active_q;
        end
      end

      // Probe action and gang clear in one cycle: the act sees the state
      // before the gang, as the L1 applies both at the clock edge
      if (act_valid && act_ready && act_on_x && x_present_q && (act.action == ProbeInv)) begin
        x_present_q <= 1'b0;
        x_write_q   <= 1'b0;
      end else if (abort_fire && x_write_q) begin
        x_present_q <= 1'b0;
        x_write_q   <= 1'b0;
      end else if (abort_fire || commit_fire) begin
        x_write_q <= 1'b0;
        if (act_valid && act_ready && act_on_x && x_present_q
            && (act.action == ProbeDowngrade)) begin
          x_state_q <= MesiS;
        end
      end else if (act_valid && act_ready && act_on_x && x_present_q
                   && (act.action == ProbeDowngrade)) begin
        x_state_q <= MesiS;
      end else if (x_fill_fire) begin
        x_state_q <= MesiM;
        x_write_q <= x_fill_tx_q;
      end else if (tx_store && active_q && x_present_q && (x_locks_q == '0)
                   && !(look_valid && look_ready && (look.line == LineX))
                   && (x_state_q != MesiS)) begin
        x_write_q <= 1'b1;
        x_state_q <= MesiM;
      end
    end
  end

  // ===========================================================================
  // L2 pipeline stand-in: result in P2, committed beats in P3 and P4
  // ===========================================================================

  logic lookup_fire;

  assign lookup_fire = pass_valid && pass_ready && (pass.op == SnpPassLookup);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[1:0], lookup_fire};
    end
    stage_idx_q[0]  <= pass.idx;
    stage_line_q[0] <= pass.line;
    stage_read_q[0] <= pass.read_data;
    for (int stage = 1; stage < 3; stage++) begin
      stage_idx_q[stage]  <= stage_idx_q[stage-1];
      stage_line_q[stage] <= stage_line_q[stage-1];
      stage_read_q[stage] <= stage_read_q[stage-1];
    end
  end

  // The L2 is inclusive, so line X is present there while the L1 holds it
  logic l2_hit;

  assign l2_hit        = (stage_line_q[1] == LineX) ? (x_present_q || l2_hit_other) : l2_hit_other;
  assign look_l2_valid = stage_valid_q[1];

  always_comb begin
    look_l2         = '0;
    look_l2.idx     = stage_idx_q[1];
    look_l2.hit     = l2_hit;
    look_l2.state   = l2_modified ? MesiM : MesiE;
    look_l2.tracked = l2_tracked;
    if (stage_line_q[1] == LineX) begin
      look_l2.fill_pending = x_fill_q;
      look_l2.fill_write   = x_fill_q && x_fill_tx_q;
    end
  end

  // A lookup with a hit reads the committed copy, whose bit 0 is clear
  logic [2:0] stage_hit_q;

  always_ff @(posedge clk) begin
    stage_hit_q <= {stage_hit_q[1:0], look_l2_valid && l2_hit};
  end

  assign beat_valid[0] = stage_valid_q[2] && stage_read_q[2] && stage_hit_q[1];
  assign beat_valid[1] = 1'b0;
  assign beats[0]      = '{idx: stage_idx_q[2], beat: 1'b0, data: '0};
  assign beats[1]      = '{idx: stage_idx_q[2], beat: 1'b1, data: '0};

  always_comb begin
    busy    = '0;
    busy[0] = '{valid: fill_busy, permission: 1'b0, line: LineY};
    busy[1] = '{valid: x_fill_q, permission: 1'b1, line: LineX};
    wb_look          = '0;
    wb_look.wb_hit   = wb_hit;
    wb_look.mshr_hit = upgrade_pending;
    wb_look.mshr_req = ReqUpgrade;
  end

  // ===========================================================================
  // SNP, evictions and CompAck with their valids held until taken
  // ===========================================================================

  logic [1:0] y_outstanding_q;
  logic       snp_take;
  logic       answer_done;
  line_addr_t next_line;

  assign snp_take    = snp_valid_q && snp_ready;
  assign answer_done = rsp_valid && rsp_ready && (rsp.hdr.msg != MsgCompAck)
                    && ((rsp.hdr.msg != MsgAckData) || rsp.hdr.beat);
  assign next_line   = snp_on_x ? LineX : LineY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_valid_q     <= 1'b0;
      x_outstanding_q <= '0;
      y_outstanding_q <= '0;
      evict_valid_q   <= 1'b0;
      compack_valid_q <= 1'b0;
    end else begin
      if (snp_take) begin
        snp_valid_q <= 1'b0;
      end
      // The home sends one SNP message per line at a time
      if ((!snp_valid_q || snp_take) && snp_new
          && ((snp_on_x ? x_outstanding_q : y_outstanding_q) == '0)
          && !(snp_valid_q && (snp_flit_q.hdr.addr == next_line))) begin
        snp_valid_q              <= 1'b1;
        snp_flit_q               <= '0;
        snp_flit_q.hdr.addr      <= next_line;
        snp_flit_q.hdr.tx        <= snp_req_tx;
        snp_flit_q.hdr.level     <= snp_level;
        snp_flit_q.hdr.core_id   <= 6'd20;
        snp_flit_q.hdr.msg       <= (snp_kind == 2'd0) ? MsgFwdGetS
                                  : (snp_kind == 2'd1) ? MsgFwdGetX : MsgInv;
      end
      if (snp_take && (snp_flit_q.hdr.addr == LineX) && !(answer_done && (rsp.hdr.addr == LineX))) begin
        x_outstanding_q <= x_outstanding_q + 1'b1;
      end else if (!snp_take && answer_done && (rsp.hdr.addr == LineX)) begin
        x_outstanding_q <= x_outstanding_q - 1'b1;
      end
      if (snp_take && (snp_flit_q.hdr.addr == LineY) && !(answer_done && (rsp.hdr.addr == LineY))) begin
        y_outstanding_q <= y_outstanding_q + 1'b1;
      end else if (!(snp_take && (snp_flit_q.hdr.addr == LineY)) && answer_done
                   && (rsp.hdr.addr == LineY)) begin
        y_outstanding_q <= y_outstanding_q - 1'b1;
      end

      if (evict_valid_q && evict_ready) begin
        evict_valid_q <= 1'b0;
      end else if (!evict_valid_q && evict_new) begin
        evict_valid_q <= 1'b1;
        evict_line_q  <= evict_on_x ? LineX : LineY;
      end
      if (compack_valid_q && compack_ready) begin
        compack_valid_q <= 1'b0;
      end else if (!compack_valid_q && compack_new) begin
        compack_valid_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // SNP hold
  // ===========================================================================

  // Held only for a full entry table, four forwards in the answer slots, the
  // cycle an eviction enters, a lookup backlog, a forced update pass due, an
  // L1 fill waiting for the tag copy or a waiting pick passed by a due lookup.
  // The pipeline's lookup hold is tied low here.
  logic [SnpEntries-1:0] forward_held;

  always_comb begin
    for (int entry = 0; entry < SnpEntries; entry++) begin
      forward_held[entry] = u_snoop.valid_q[entry]
                         && (u_snoop.req_q[entry].kind inside {KindFwdGetS, KindFwdGetX});
    end
  end

  snp_hold_allowed : assert property (@(posedge clk)
    !(rst_n && !snp_ready && (u_snoop.valid_q != '1) && ($countones(forward_held) < SnpDataSlots)
      && !(evict_valid_q && evict_ready) && !u_snoop.u_entry.backlog_q && !u_snoop.update_soon
      && !fill_wait && !u_snoop.stay_passed_q));

  // ===========================================================================
  // No other core reads a write-set line before commit
  // ===========================================================================

  logic hands_x_away;
  logic speculative_out;

  assign hands_x_away    = rst_n && rsp_valid && (rsp.hdr.addr == LineX)
                        && ((rsp.hdr.msg == MsgAck) || (rsp.hdr.msg == MsgAckData));
  assign speculative_out = rst_n && rsp_valid && (rsp.hdr.msg == MsgAckData)
                        && rsp.data[0];

  no_answer_over_write_set : assert property (@(posedge clk)
    !(hands_x_away && (x_write_q || x_fill_tx_q) && active_q));

  // A fill of X never installs once an answer has handed X away
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_given_q <= 1'b0;
    end else if (hands_x_away && x_fill_q) begin
      x_given_q <= 1'b1;
    end else if (!x_fill_q) begin
      x_given_q <= 1'b0;
    end
  end

  no_install_after_answer : assert property (@(posedge clk)
    !(rst_n && x_given_q && x_fill_fire));

  cancel_only_granted_fill : assert property (@(posedge clk)
    !(rst_n && act_valid && act_ready && act.cancel_fill && !(act_on_x && x_fill_q)));

  cancel_matches_l2 : assert property (@(posedge clk)
    !(rst_n && cancel_valid && (cancel_line != LineX)));

  fill_cancelled : cover property (@(posedge clk) rst_n && x_cancel);

  nack_over_fill : cover property (@(posedge clk)
    rst_n && rsp_valid && (rsp.hdr.addr == LineX) && (rsp.hdr.msg == MsgNack) && x_fill_q
    && x_fill_tx_q);

  no_speculative_data : assert property (@(posedge clk) !speculative_out);

  // ===========================================================================
  // Lookups of an ended transaction never ask for a decision
  // ===========================================================================

  logic [1:0] look_current_q;
  logic       ended_q;
  epoch_t     ended_epoch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_current_q <= '0;
      ended_q        <= 1'b0;
    end else if (abort_fire || commit_fire) begin
      look_current_q <= '0;
      ended_q        <= 1'b1;
      ended_epoch_q  <= epoch_q;
    end else if (look_valid && look_ready) begin
      look_current_q[look.line == LineY] <= 1'b1;
    end
  end

  decide_from_current_look : assert property (@(posedge clk)
    !(rst_n && decide_valid && (look_current_q == '0)));

  decide_under_reused_epoch : cover property (@(posedge clk)
    rst_n && decide_valid && ended_q && (epoch_q == ended_epoch_q));

  // Reachability of the abort and Nack answers for line X
  logic aborted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted_q <= 1'b0;
    end else if (abort_fire) begin
      aborted_q <= 1'b1;
    end
  end

  answer_after_abort : cover property (@(posedge clk)
    hands_x_away && aborted_q && (rsp.hdr.msg == MsgAckData));

  nack_for_x : cover property (@(posedge clk)
    rst_n && rsp_valid && (rsp.hdr.addr == LineX) && (rsp.hdr.msg == MsgNack));

endmodule
