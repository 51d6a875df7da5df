// =============================================================================
// bft_l1_mshr_chk.sv : L1 MSHR assertions
// =============================================================================

module bft_l1_mshr_chk
  import bft_pkg::*;
#(
  parameter int unsigned Entries    = L1MshrEntries,
  parameter int unsigned LoadIds    = 1 << LoadIdWidth,
  parameter int unsigned Slack      = Entries + 4,
  parameter int unsigned KeepCycles = 16
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  gang_t                       ac_gang_i,
  input  logic [2:0]                  l1_l1m_miss_valid_i,
  input  miss_t [2:0]                 l1_l1m_miss_i,
  input  logic [2:0]                  l1m_l1_miss_ack_o,
  input  logic                        l1m_l2_req_valid_o,
  input  logic                        l2_l1m_req_ready_i,
  input  l1_req_t                     l1m_l2_req_o,
  input  logic                        l2_l1_fill_fire_i,
  input  fill_t                       l2_l1_fill_i,
  input  logic                        l1_l1m_fill_done_valid_i,
  input  fill_done_t                  l1_l1m_fill_done_i,
  input  logic                        l2m_l1m_nack_valid_i,
  input  l1_mshr_idx_t                l2m_l1m_nack_i,
  input  logic                        l2_l1m_sent_valid_i,
  input  l1_mshr_idx_t                l2_l1m_sent_i,
  input  logic                        l2_l1m_cancel_valid_i,
  input  l1_mshr_idx_t                l2_l1m_cancel_i,
  input  logic                        l2m_l1m_answered_valid_i,
  input  l1_mshr_idx_t                l2m_l1m_answered_i,
  input  logic                        l2m_l1m_answered_grant_i,
  input  backoff_t                    bo_l1m_delay_i,
  input  logic [NumLoadPorts-1:0]     l1m_l1_ans_valid_o,
  input  logic [NumLoadPorts-1:0]     l1_l1m_ans_ready_i,
  input  ld_rsp_t [NumLoadPorts-1:0]  l1m_l1_ans_o,
  input  logic [NumLoadPorts-1:0]     l1m_l1_ans_ended_o,
  input  logic                        l1m_cru_stalled_o,
  input  logic                        l1m_sb_wake_o,
  input  logic [Entries-1:0]          busy,
  input  logic [Entries-1:0]          live_tx,
  input  logic [Entries-1:0]          live_ntx,
  input  line_addr_t [Entries-1:0]    line_q,
  input  logic                        has_drain_q [Entries],
  input  logic [Entries-1:0]          alloc_now,
  input  logic [Entries-1:0]          set_drain,
  input  logic                        drain_kept_q,
  input  logic [NumLoadPorts*LoadIds-1:0] slot_valid_q,
  input  logic [NumLoadPorts*LoadIds-1:0] slot_ready_q,
  input  l1_mshr_idx_t [NumLoadPorts*LoadIds-1:0] slot_entry_q
);

  localparam int unsigned Slots = NumLoadPorts * LoadIds;

  logic req_fire;
  logic req_withdraw;

  assign req_fire     = l1m_l2_req_valid_o && l2_l1m_req_ready_i;
  assign req_withdraw = l1m_l2_req_valid_o && !l2_l1m_req_ready_i && l1m_l2_req_o.tx &&
                        (ac_gang_i.abort_clear || ac_gang_i.commit_clear);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  // A transactional request is taken back at the end of its transaction
  request_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1m_l2_req_valid_o && !l2_l1m_req_ready_i && !req_withdraw |=>
      l1m_l2_req_valid_o && $stable(l1m_l2_req_o));

  request_withdrawn : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_withdraw |=> !l1m_l2_req_valid_o);

  for (genvar port = 0; port < NumLoadPorts; port++) begin : gen_port
    answer_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1m_l1_ans_valid_o[port] && !l1_l1m_ans_ready_i[port] |=>
        l1m_l1_ans_valid_o[port] && $stable(l1m_l1_ans_o[port]));

    // Only a held LdOk answer is flagged, and the flag stays until it is taken
    answer_ended_ok : assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1m_l1_ans_ended_o[port] |-> l1m_l1_ans_valid_o[port] &&
                                   (l1m_l1_ans_o[port].status == LdOk));

    answer_ended_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1m_l1_ans_ended_o[port] && !l1_l1m_ans_ready_i[port] |=> l1m_l1_ans_ended_o[port]);
  end

  // ===========================================================================
  // Loads answered exactly once
  // ===========================================================================

  logic [Slots-1:0] pending_q;

  function automatic int unsigned slot_of(logic port, load_id_t id);
    return (int'(port) * LoadIds) + (int'(id) % LoadIds);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned handoff = 0; handoff < NumLoadPorts; handoff++) begin
        if (l1_l1m_miss_valid_i[handoff] && l1m_l1_miss_ack_o[handoff] &&
            (l1_l1m_miss_i[handoff].kind == MissLoad)) begin
          pending_q[slot_of(l1_l1m_miss_i[handoff].port, l1_l1m_miss_i[handoff].id)] <= 1'b1;
        end
      end
      for (int unsigned port = 0; port < NumLoadPorts; port++) begin
        if (l1m_l1_ans_valid_o[port] && l1_l1m_ans_ready_i[port]) begin
          pending_q[slot_of(1'(port), l1m_l1_ans_o[port].id)] <= 1'b0;
        end
      end
    end
  end

  for (genvar handoff = 0; handoff < NumLoadPorts; handoff++) begin : gen_load_once
    load_kind : assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1_l1m_miss_valid_i[handoff] |-> (l1_l1m_miss_i[handoff].kind == MissLoad));

    load_id_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1_l1m_miss_valid_i[handoff] && l1m_l1_miss_ack_o[handoff] |->
        !pending_q[slot_of(l1_l1m_miss_i[handoff].port, l1_l1m_miss_i[handoff].id)]);

    // The slot fields load on the offer alone
    offer_slot_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1_l1m_miss_valid_i[handoff] |->
        !slot_valid_q[slot_of(l1_l1m_miss_i[handoff].port, l1_l1m_miss_i[handoff].id)]);
  end

  drain_kind : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_l1m_miss_valid_i[2] |-> (l1_l1m_miss_i[2].kind == MissDrain));

  for (genvar port = 0; port < NumLoadPorts; port++) begin : gen_answer_once
    answer_owed : assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1m_l1_ans_valid_o[port] |-> pending_q[slot_of(1'(port), l1m_l1_ans_o[port].id)]);
  end

  // A load still waiting for its fill always belongs to a live entry
  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    slot_has_entry : assert property (@(posedge clk_i) disable iff (!rst_ni)
      slot_valid_q[slot] && !slot_ready_q[slot] |-> busy[slot_entry_q[slot]]);
  end

  // ===========================================================================
  // Entries and requests
  // ===========================================================================

  logic [Entries-1:0] out_q;
  logic [Entries-1:0] waiting_q;
  logic [Entries-1:0] between_q;
  backoff_t           bound_q [Entries];
  backoff_t           waited_q [Entries];
  logic               path_free;

  // Cycles in which the request register could take a new request
  assign path_free = !l1m_l2_req_valid_o || l2_l1m_req_ready_i;

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    logic fire;
    logic nack;
    logic beat;
    logic done;
    logic sent;
    logic cancel;
    logic taken_back;
    logic answered;
    logic granted;

    assign fire = req_fire && (l1m_l2_req_o.idx == l1_mshr_idx_t'(entry));
    assign nack = l2m_l1m_nack_valid_i && (l2m_l1m_nack_i == l1_mshr_idx_t'(entry));
    assign beat = l2_l1_fill_fire_i && (l2_l1_fill_i.idx == l1_mshr_idx_t'(entry));
    assign done = l1_l1m_fill_done_valid_i && (l1_l1m_fill_done_i.idx == l1_mshr_idx_t'(entry));
    assign sent = l2_l1m_sent_valid_i && (l2_l1m_sent_i == l1_mshr_idx_t'(entry));
    assign cancel = l2_l1m_cancel_valid_i && (l2_l1m_cancel_i == l1_mshr_idx_t'(entry));
    assign taken_back = req_withdraw && (l1m_l2_req_o.idx == l1_mshr_idx_t'(entry));
    assign answered = l2m_l1m_answered_valid_i && (l2m_l1m_answered_i == l1_mshr_idx_t'(entry));
    assign granted  = answered && l2m_l1m_answered_grant_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_q[entry]     <= 1'b0;
        waiting_q[entry] <= 1'b0;
        between_q[entry] <= 1'b0;
        bound_q[entry]   <= '0;
        waited_q[entry]  <= '0;
      end else begin
        if (fire || nack || done || cancel) begin
          out_q[entry] <= fire;
        end
        if (nack) begin
          waiting_q[entry] <= 1'b1;
          bound_q[entry]   <= bo_l1m_delay_i;
          waited_q[entry]  <= '0;
        end else if (fire || taken_back || !busy[entry]) begin
          waiting_q[entry] <= 1'b0;
        end else if (waiting_q[entry] && path_free) begin
          waited_q[entry] <= waited_q[entry] + 1'b1;
        end
        if (nack) begin
          between_q[entry] <= live_tx[entry];
        end else if (granted || beat || ac_gang_i.abort_clear || !busy[entry]) begin
          between_q[entry] <= 1'b0;
        end
      end
    end

    // One request per entry at a time, so no Nack is answered by two requests
    one_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
      fire |-> !out_q[entry]);

    nack_for_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
      nack |-> out_q[entry]);

    beat_for_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat |-> out_q[entry]);

    sent_for_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
      sent |-> out_q[entry]);

    cancel_for_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
      cancel |-> out_q[entry]);

    answer_for_request : assert property (@(posedge clk_i) disable iff (!rst_ni)
      answered |-> out_q[entry]);

    // A Nacked entry asks again within its delay and a fixed slack
    retry_in_time : assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q[entry] |-> (32'(waited_q[entry]) <= 32'(bound_q[entry]) + Slack));

    // It frees without asking again only when nothing needs the line any more
    free_when_ended : assert property (@(posedge clk_i) disable iff (!rst_ni)
      waiting_q[entry] && busy[entry] && !nack ##1 !busy[entry] |->
        $past(!live_tx[entry] && !live_ntx[entry]));

    for (genvar other = entry + 1; other < Entries; other++) begin : gen_pair
      one_entry_per_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(busy[entry] && busy[other] && (line_q[entry] == line_q[other])));
    end
  end

  stalled_mirror : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1m_cru_stalled_o == (between_q != '0));

  // ===========================================================================
  // Drain
  // ===========================================================================

  logic [Entries-1:0] drain_vec;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      drain_vec[entry] = busy[entry] && has_drain_q[entry];
    end
  end

  one_drain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(drain_vec));

  wake_for_drain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1m_sb_wake_o |-> (drain_vec != '0));

  // ===========================================================================
  // Drain wait for a free entry
  // ===========================================================================

  logic [Entries-1:0] free_vec;
  logic [Entries-1:0] load_alloc;
  logic               drain_offer;
  logic               drain_taken;
  logic               drain_line_busy;
  logic               drain_line_loaded;
  logic               starved;

  assign free_vec    = ~busy;
  assign load_alloc  = alloc_now & ~set_drain;
  assign drain_offer = l1_l1m_miss_valid_i[2];
  assign drain_taken = drain_offer && l1m_l1_miss_ack_o[2];

  always_comb begin
    drain_line_busy   = 1'b0;
    drain_line_loaded = 1'b0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      drain_line_busy |= busy[entry] && (line_q[entry] == l1_l1m_miss_i[2].line);
    end
    for (int unsigned handoff = 0; handoff < NumLoadPorts; handoff++) begin
      drain_line_loaded |= l1_l1m_miss_valid_i[handoff] && l1m_l1_miss_ack_o[handoff] &&
                           (l1_l1m_miss_i[handoff].line == l1_l1m_miss_i[2].line);
    end
  end

  // Refused only because the loads of the cycle left no entry free
  assign starved = drain_offer && !l1m_l1_miss_ack_o[2] && !drain_line_busy &&
                   !drain_line_loaded && (drain_vec == '0) && ((free_vec & ~load_alloc) == '0);

  logic        wait_q;
  int unsigned wait_free_q;
  int unsigned wait_idle_q;

  // From a starved drain to its allocation, counting the cycles in which an entry was free
  // and the drain took none. A gap of more than KeepCycles between offers ends the wait.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q      <= 1'b0;
      wait_free_q <= 0;
      wait_idle_q <= 0;
    end else if (drain_offer) begin
      wait_q      <= starved;
      wait_idle_q <= 0;
      if (!wait_q || !starved) begin
        wait_free_q <= 0;
      end else if (free_vec != '0) begin
        wait_free_q <= wait_free_q + 1;
      end
    end else if (wait_q) begin
      if (free_vec != '0) begin
        wait_free_q <= wait_free_q + 1;
      end
      wait_idle_q <= wait_idle_q + 1;
      if (wait_idle_q + 1 == KeepCycles) begin
        wait_q <= 1'b0;
      end
    end
  end

  drain_wait_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_q |-> (wait_free_q <= KeepCycles));

  kept_after_starved : assert property (@(posedge clk_i) disable iff (!rst_ni)
    starved |=> drain_kept_q);

  kept_no_load_alloc : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_kept_q |-> (load_alloc == '0));

  kept_drain_taken : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_kept_q && drain_offer && (free_vec != '0) && !drain_line_busy |-> l1m_l1_miss_ack_o[2]);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  logic [Entries-1:0] backoff_vec;

  assign backoff_vec = waiting_q & busy & ~out_q;

  all_busy            : cover property (@(posedge clk_i) disable iff (!rst_ni) &busy);
  three_handoffs      : cover property (@(posedge clk_i) disable iff (!rst_ni)
    &(l1_l1m_miss_valid_i & l1m_l1_miss_ack_o));
  abort_retry_fill    : cover property (@(posedge clk_i) disable iff (!rst_ni)
    ac_gang_i.abort_clear && (backoff_vec != '0) && l2_l1_fill_fire_i);
  refused_handoff     : cover property (@(posedge clk_i) disable iff (!rst_ni)
    l1_l1m_miss_valid_i[0] && !l1m_l1_miss_ack_o[0]);
  request_returned    : cover property (@(posedge clk_i) disable iff (!rst_ni)
    l2_l1m_cancel_valid_i);
  request_taken_back  : cover property (@(posedge clk_i) disable iff (!rst_ni) req_withdraw);
  kept_drain          : cover property (@(posedge clk_i) disable iff (!rst_ni)
    drain_kept_q && drain_taken);

endmodule

bind bft_l1_mshr bft_l1_mshr_chk #(
  .Entries    (Entries),
  .LoadIds    (LoadIds),
  .KeepCycles (KeepCycles)
) u_l1_mshr_chk (
  .clk_i                    (clk_i),
  .rst_ni                   (rst_ni),
  .ac_gang_i                (ac_gang_i),
  .l1_l1m_miss_valid_i      (l1_l1m_miss_valid_i),
  .l1_l1m_miss_i            (l1_l1m_miss_i),
  .l1m_l1_miss_ack_o        (l1m_l1_miss_ack_o),
  .l1m_l2_req_valid_o       (l1m_l2_req_valid_o),
  .l2_l1m_req_ready_i       (l2_l1m_req_ready_i),
  .l1m_l2_req_o             (l1m_l2_req_o),
  .l2_l1_fill_fire_i        (l2_l1_fill_fire_i),
  .l2_l1_fill_i             (l2_l1_fill_i),
  .l1_l1m_fill_done_valid_i (l1_l1m_fill_done_valid_i),
  .l1_l1m_fill_done_i       (l1_l1m_fill_done_i),
  .l2m_l1m_nack_valid_i     (l2m_l1m_nack_valid_i),
  .l2m_l1m_nack_i           (l2m_l1m_nack_i),
  .l2_l1m_sent_valid_i      (l2_l1m_sent_valid_i),
  .l2_l1m_sent_i            (l2_l1m_sent_i),
  .l2_l1m_cancel_valid_i    (l2_l1m_cancel_valid_i),
  .l2_l1m_cancel_i          (l2_l1m_cancel_i),
  .l2m_l1m_answered_valid_i (l2m_l1m_answered_valid_i),
  .l2m_l1m_answered_i       (l2m_l1m_answered_i),
  .l2m_l1m_answered_grant_i (l2m_l1m_answered_grant_i),
  .bo_l1m_delay_i           (bo_l1m_delay_i),
  .l1m_l1_ans_valid_o       (l1m_l1_ans_valid_o),
  .l1_l1m_ans_ready_i       (l1_l1m_ans_ready_i),
  .l1m_l1_ans_o             (l1m_l1_ans_o),
  .l1m_l1_ans_ended_o       (l1m_l1_ans_ended_o),
  .l1m_cru_stalled_o        (l1m_cru_stalled_o),
  .l1m_sb_wake_o            (l1m_sb_wake_o),
  .busy                     (busy),
  .live_tx                  (live_tx),
  .live_ntx                 (live_ntx),
  .line_q                   (line_q),
  .has_drain_q              (has_drain_q),
  .alloc_now                (alloc_now),
  .set_drain                (set_drain),
  .drain_kept_q             (drain_kept_q),
  .slot_valid_q             (slot_valid_q),
  .slot_ready_q             (slot_ready_q),
  .slot_entry_q             (slot_entry_q)
);
