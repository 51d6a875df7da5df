// =============================================================================
// bft_l1_mshr_formal.sv : reduced L1 MSHR with L1 and L2 environment
// =============================================================================

module bft_l1_mshr_formal
  import bft_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic                        begin_tx,
  input  logic                        abort_tx,
  input  logic                        commit_tx,
  input  logic     [2:0]              miss_valid,
  input  miss_t    [2:0]              miss,
  input  logic                        fill_fire,
  input  fill_t                       fill,
  input  logic                        fill_done_valid,
  input  fill_done_t                  fill_done,
  input  logic                        nack_valid,
  input  l1_mshr_idx_t                nack_idx,
  input  logic                        sent_valid,
  input  l1_mshr_idx_t                sent_idx,
  input  logic                        cancel_valid,
  input  l1_mshr_idx_t                cancel_idx,
  input  logic                        answered_valid,
  input  l1_mshr_idx_t                answered_idx,
  input  logic                        answered_grant,
  input  backoff_t                    delay,
  input  logic     [NumLoadPorts-1:0] ans_ready
);

  localparam int unsigned Entries  = 2;
  localparam int unsigned LoadIds  = 2;
  localparam int unsigned Slots    = NumLoadPorts * LoadIds;
  localparam int unsigned DelayMax = 3;
  localparam int unsigned Slack    = 4;

  // ===========================================================================
  // Transaction state
  // ===========================================================================

  tx_state_t tx_state;
  gang_t     gang;
  logic      first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    gang              = '0;
    gang.abort_clear  = tx_state.active && abort_tx;
    gang.commit_clear = tx_state.active && !abort_tx && commit_tx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_state <= '0;
    end else if (gang.abort_clear || gang.commit_clear) begin
      tx_state.active <= 1'b0;
      tx_state.epoch  <= tx_state.epoch + 1'b1;
    end else if (begin_tx) begin
      tx_state.active <= 1'b1;
    end
  end

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [2:0]                  miss_ack;
  logic                        req_valid;
  l1_req_t                     req;
  logic [L1MshrEntries-1:0]    tx_read;
  logic [NumLoadPorts-1:0]     ans_valid;
  ld_rsp_t [NumLoadPorts-1:0]  ans;
  logic                        wake;
  logic                        stalled;
  logic                        tx_pending;
  logic                        fills_pending;
  logic                        retry;
  backoff_step_t               step;

  bft_l1_mshr #(
    .Entries (Entries),
    .LoadIds (LoadIds)
  ) u_dut (
    .clk_i                    (clk),
    .rst_ni                   (rst_n),
    .tx_state_i               (tx_state),
    .ac_gang_i                (gang),
    .l1_l1m_miss_valid_i      (miss_valid),
    .l1_l1m_miss_i            (miss),
    .l1m_l1_miss_ack_o        (miss_ack),
    .l1m_l2_req_valid_o       (req_valid),
    .l2_l1m_req_ready_i       (1'b1),
    .l1m_l2_req_o             (req),
    .l2_l1_fill_fire_i        (fill_fire),
    .l2_l1_fill_i             (fill),
    .l1m_l1_tx_read_o         (tx_read),
    .l1_l1m_fill_done_valid_i (fill_done_valid),
    .l1_l1m_fill_done_i       (fill_done),
    .l2m_l1m_nack_valid_i     (nack_valid),
    .l2m_l1m_nack_i           (nack_idx),
    .l2_l1m_sent_valid_i      (sent_valid),
    .l2_l1m_sent_i            (sent_idx),
    .l2_l1m_cancel_valid_i    (cancel_valid),
    .l2_l1m_cancel_i          (cancel_idx),
    .l2m_l1m_answered_valid_i (answered_valid),
    .l2m_l1m_answered_i       (answered_idx),
    .l2m_l1m_answered_grant_i (answered_grant),
    .l1m_bo_step_o            (step),
    .bo_l1m_delay_i           (delay),
    .l1m_l1_ans_valid_o       (ans_valid),
    .l1_l1m_ans_ready_i       (ans_ready),
    .l1m_l1_ans_o             (ans),
    .l1m_sb_wake_o            (wake),
    .l1m_cru_stalled_o        (stalled),
    .l1m_ac_tx_pending_o      (tx_pending),
    .l1m_ac_fills_pending_o   (fills_pending),
    .l1m_apb_retry_o          (retry)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic [Entries-1:0] env_out_q;
  logic [1:0]         env_beats_q [Entries];
  logic [Entries-1:0] env_done_q;
  logic [Entries-1:0] env_answered_q;
  logic [Entries-1:0] env_granted_q;
  logic [Slots-1:0]   env_pending_q;
  logic               env_drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_out_q      <= '0;
      env_done_q     <= '0;
      env_answered_q <= '0;
      env_granted_q  <= '0;
      env_pending_q <= '0;
      env_drain_q   <= 1'b0;
      for (int entry = 0; entry < Entries; entry++) env_beats_q[entry] <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (req_valid && (req.idx == l1_mshr_idx_t'(entry))) begin
          env_out_q[entry]      <= 1'b1;
          env_beats_q[entry]    <= '0;
          env_answered_q[entry] <= 1'b0;
          env_granted_q[entry]  <= 1'b0;
        end
        if (answered_valid && (answered_idx == l1_mshr_idx_t'(entry))) begin
          env_answered_q[entry] <= 1'b1;
          env_granted_q[entry]  <= answered_grant;
        end
        if (nack_valid && (nack_idx == l1_mshr_idx_t'(entry))) env_out_q[entry] <= 1'b0;
        if (cancel_valid && (cancel_idx == l1_mshr_idx_t'(entry))) env_out_q[entry] <= 1'b0;
        if (fill_fire && (fill.idx == l1_mshr_idx_t'(entry))) begin
          env_beats_q[entry] <= env_beats_q[entry] + 1'b1;
          if (env_beats_q[entry] == 2'd1) env_done_q[entry] <= 1'b1;
        end
        if (fill_done_valid && (fill_done.idx == l1_mshr_idx_t'(entry))) begin
          env_out_q[entry]  <= 1'b0;
          env_done_q[entry] <= 1'b0;
        end
      end
      for (int port = 0; port < NumLoadPorts; port++) begin
        if (miss_valid[port] && miss_ack[port]) begin
          env_pending_q[port*LoadIds+int'(miss[port].id[0])] <= 1'b1;
        end
        if (ans_valid[port] && ans_ready[port]) begin
          env_pending_q[port*LoadIds+int'(ans[port].id[0])] <= 1'b0;
        end
      end
      if (miss_valid[2] && miss_ack[2]) env_drain_q <= 1'b1;
      if (wake) env_drain_q <= 1'b0;
    end
  end

  reset_first : assume property (@(posedge clk) !first_q || !rst_n);
  reset_once  : assume property (@(posedge clk) first_q || rst_n);

  // Load and drain hand-offs over four lines and two IDs per port
  for (genvar port = 0; port < NumLoadPorts; port++) begin : gen_load_env
    load_shape : assume property (@(posedge clk)
      !miss_valid[port] ||
      ((miss[port].kind == MissLoad) && (miss[port].port == 1'(port)) &&
       (miss[port].id[LoadIdWidth-1:1] == '0) && (miss[port].line[LineAddrWidth-1:2] == '0) &&
       (miss[port].req == ReqGetS) && (miss[port].epoch == tx_state.epoch) &&
       !env_pending_q[port*LoadIds+int'(miss[port].id[0])]));
  end

  drain_shape : assume property (@(posedge clk)
    !miss_valid[2] ||
    ((miss[2].kind == MissDrain) && (miss[2].req != ReqGetS) &&
     (miss[2].line[LineAddrWidth-1:2] == '0) && (miss[2].epoch == tx_state.epoch) &&
     !env_drain_q));

  // The L2 answers only requests it holds, two beats in order or one Nack. A
  // fabric answer may be reported first, as Data or Grant before the beats and
  // as a Nack before the Nack, while an answer from the L2 copy has no report.
  beat_shape : assume property (@(posedge clk)
    !fill_fire ||
    ((fill.idx < l1_mshr_idx_t'(Entries)) && env_out_q[fill.idx[0]] &&
     (env_beats_q[fill.idx[0]] < 2'd2) && (fill.beat == env_beats_q[fill.idx[0]][0]) &&
     !(env_answered_q[fill.idx[0]] && !env_granted_q[fill.idx[0]])));

  nack_shape : assume property (@(posedge clk)
    !nack_valid ||
    ((nack_idx < l1_mshr_idx_t'(Entries)) && env_out_q[nack_idx[0]] &&
     (env_beats_q[nack_idx[0]] == 2'd0) && !(fill_fire && (fill.idx == nack_idx)) &&
     !env_granted_q[nack_idx[0]]));

  answer_shape : assume property (@(posedge clk)
    !answered_valid ||
    ((answered_idx < l1_mshr_idx_t'(Entries)) && env_out_q[answered_idx[0]] &&
     !env_answered_q[answered_idx[0]] && (env_beats_q[answered_idx[0]] == 2'd0) &&
     !(fill_fire && (fill.idx == answered_idx)) && !(nack_valid && (nack_idx == answered_idx)) &&
     !(cancel_valid && (cancel_idx == answered_idx))));

  // A request is handed back instead of any answer
  cancel_shape : assume property (@(posedge clk)
    !cancel_valid ||
    ((cancel_idx < l1_mshr_idx_t'(Entries)) && env_out_q[cancel_idx[0]] &&
     (env_beats_q[cancel_idx[0]] == 2'd0) && !(fill_fire && (fill.idx == cancel_idx)) &&
     !(nack_valid && (nack_idx == cancel_idx)) && !env_answered_q[cancel_idx[0]]));

  done_shape : assume property (@(posedge clk)
    !fill_done_valid ||
    ((fill_done.idx < l1_mshr_idx_t'(Entries)) && env_done_q[fill_done.idx[0]]));

  delay_bound : assume property (@(posedge clk) delay <= backoff_t'(DelayMax));

  // The engine commits only once no work of the transaction is outstanding
  commit_idle : assume property (@(posedge clk) !commit_tx || !tx_pending);

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [Entries-1:0] waiting_q;
  logic [Entries-1:0] ended_q;
  logic [Entries-1:0] between_q;
  logic [3:0]         waited_q [Entries];
  logic [3:0]         bound_q  [Entries];

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    logic fire;
    logic nack;
    logic beat;
    logic granted;

    assign fire = req_valid && (req.idx == l1_mshr_idx_t'(entry));
    assign nack = nack_valid && (nack_idx == l1_mshr_idx_t'(entry));
    assign beat = fill_fire && (fill.idx == l1_mshr_idx_t'(entry));
    assign granted = answered_valid && answered_grant && (answered_idx == l1_mshr_idx_t'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        waiting_q[entry] <= 1'b0;
        ended_q[entry]   <= 1'b0;
        between_q[entry] <= 1'b0;
        waited_q[entry]  <= '0;
        bound_q[entry]   <= '0;
      end else begin
        if (nack) begin
          waiting_q[entry] <= 1'b1;
          waited_q[entry]  <= '0;
          bound_q[entry]   <= 4'(delay);
          ended_q[entry]   <= !u_dut.live_tx[entry] && !u_dut.live_ntx[entry];
        end else if (fire || !u_dut.busy[entry]) begin
          waiting_q[entry] <= 1'b0;
        end else if (waiting_q[entry]) begin
          waited_q[entry] <= waited_q[entry] + 1'b1;
          ended_q[entry]  <= ended_q[entry] || (!u_dut.live_tx[entry] && !u_dut.live_ntx[entry]);
        end
        if (nack) begin
          between_q[entry] <= u_dut.live_tx[entry];
        end else if (granted || beat || gang.abort_clear || !u_dut.busy[entry]) begin
          between_q[entry] <= 1'b0;
        end
      end
    end

    // At most one request per Nack: none while one is outstanding
    no_duplicate : assert property (@(posedge clk) !rst_n || !(fire && env_out_q[entry]));

    // A Nacked entry that still has work asks again within delay plus slack
    no_loss : assert property (@(posedge clk)
      !rst_n || !waiting_q[entry] || (waited_q[entry] <= bound_q[entry] + 4'(Slack)));

    // It frees without asking again only after nothing needed the line
    free_when_ended : assert property (@(posedge clk)
      !rst_n || !(waiting_q[entry] && !u_dut.busy[entry]) || ended_q[entry]);

    retried      : cover property (@(posedge clk) rst_n && waiting_q[entry] && fire);
    freed_ended  : cover property (@(posedge clk) rst_n && waiting_q[entry] && !u_dut.busy[entry]);
    slow_retry   : cover property (@(posedge clk) rst_n && waiting_q[entry] && (waited_q[entry] == 4'd5));
    stall_ended  : cover property (@(posedge clk) rst_n && between_q[entry] && granted);

    for (genvar other = entry + 1; other < Entries; other++) begin : gen_pair
      one_entry_per_line : assert property (@(posedge clk)
        !rst_n || !(u_dut.busy[entry] && u_dut.busy[other] &&
                    (u_dut.line_q[entry] == u_dut.line_q[other])));
    end
  end

  // Loads of a freed entry have been released for their answers
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    loads_released : assert property (@(posedge clk)
      !rst_n || !(u_dut.slot_valid_q[slot] && !u_dut.slot_ready_q[slot]) ||
      u_dut.busy[u_dut.slot_entry_q[slot][0]]);
  end

  stalled_mirror : assert property (@(posedge clk) !rst_n || (stalled == (between_q != '0)));

  // ===========================================================================
  // Drain kept entry
  // ===========================================================================

  localparam int unsigned KeepCycles = 16;

  logic [Entries-1:0] free_vec;
  logic [Entries-1:0] load_alloc;
  logic               drain_line_busy;
  logic               starved;
  logic               drain_wait_q;
  logic [4:0]         drain_free_q;
  logic [4:0]         drain_idle_q;

  assign free_vec   = ~u_dut.busy;
  assign load_alloc = u_dut.alloc_now & ~u_dut.set_drain;

  always_comb begin
    drain_line_busy = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      drain_line_busy |= u_dut.busy[entry] && (u_dut.line_q[entry] == miss[2].line);
    end
  end

  assign starved = miss_valid[2] && !miss_ack[2] && !drain_line_busy && !u_dut.drain_held &&
                   !(miss_valid[0] && miss_ack[0] && (miss[0].line == miss[2].line)) &&
                   !(miss_valid[1] && miss_ack[1] && (miss[1].line == miss[2].line)) &&
                   ((free_vec & ~load_alloc) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_wait_q <= 1'b0;
      drain_free_q <= '0;
      drain_idle_q <= '0;
    end else if (miss_valid[2]) begin
      drain_wait_q <= starved;
      drain_idle_q <= '0;
      if (!drain_wait_q || !starved) begin
        drain_free_q <= '0;
      end else if ((free_vec != '0) && (drain_free_q != '1)) begin
        drain_free_q <= drain_free_q + 1'b1;
      end
    end else if (drain_wait_q) begin
      if ((free_vec != '0) && (drain_free_q != '1)) begin
        drain_free_q <= drain_free_q + 1'b1;
      end
      drain_idle_q <= drain_idle_q + 1'b1;
      if (drain_idle_q == 5'(KeepCycles - 1)) begin
        drain_wait_q <= 1'b0;
      end
    end
  end

  // A starved drain offered at least once per KeepCycles cycles takes the first entry to free
  drain_wait_bound : assert property (@(posedge clk)
    !rst_n || !drain_wait_q || (drain_free_q <= 5'(KeepCycles)));

  kept_no_load_alloc : assert property (@(posedge clk)
    !rst_n || !u_dut.drain_kept_q || (load_alloc == '0));

  kept_drain_taken : assert property (@(posedge clk)
    !rst_n || !(u_dut.drain_kept_q && miss_valid[2] && (free_vec != '0) && !drain_line_busy) ||
    miss_ack[2]);

  kept_drain : cover property (@(posedge clk) rst_n && u_dut.drain_kept_q && miss_valid[2] && miss_ack[2]);

  abort_meets_retry_and_fill : cover property (@(posedge clk)
    rst_n && gang.abort_clear && (waiting_q != '0) && fill_fire);

endmodule
