// =============================================================================
// bft_l1_pipe_chk.sv : assertions for the L1 pipeline
// =============================================================================

module bft_l1_pipe_chk
  import bft_pkg::*;
#(
  parameter int unsigned L1Sets = L1SetsFull,
  localparam int unsigned SetWidth = (L1Sets > 1) ? $clog2(L1Sets) : 1,
  localparam int unsigned TagWidth = LineAddrWidth - SetWidth
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input tx_state_t                      tx_state_i,
  input gang_t                          ac_gang_i,

  // Core load ports
  input logic     [NumLoadPorts-1:0]    core_l1_ld_valid_i,
  input logic     [NumLoadPorts-1:0]    l1_core_ld_ready_o,
  input ld_req_t  [NumLoadPorts-1:0]    core_l1_ld_i,
  input logic     [NumLoadPorts-1:0]    l1_core_ld_valid_o,
  input ld_rsp_t  [NumLoadPorts-1:0]    l1_core_ld_o,

  // Drain
  input logic                           sb_l1_drain_valid_i,
  input logic                           l1_sb_drain_ready_o,
  input drain_req_t                     sb_l1_drain_i,
  input logic                           l1_sb_drain_rsp_valid_o,
  input drain_rsp_t                     l1_sb_drain_rsp_o,

  // Fill, victim, push
  input logic                           l2_l1_fill_valid_i,
  input logic                           l1_l2_fill_ready_o,
  input fill_t                          l2_l1_fill_i,
  input logic                           l1_l2_victim_valid_o,
  input logic                           l2_l1_victim_ready_i,
  input victim_t                        l1_l2_victim_o,
  input logic                           l1_l2_push_valid_o,
  input logic                           l2_l1_push_ready_i,
  input push_t                          l1_l2_push_o,

  // Probe port
  input logic                           snp_l1_look_valid_i,
  input logic                           l1_snp_look_ready_o,
  input probe_look_t                    snp_l1_look_i,
  input logic                           l1_snp_look_valid_o,
  input probe_look_rsp_t                l1_snp_look_o,
  input logic                           snp_l1_act_valid_i,
  input logic                           l1_snp_act_ready_o,
  input probe_act_t                     snp_l1_act_i,
  input logic                           l1_snp_act_valid_o,
  input probe_act_rsp_t                 l1_snp_act_o,
  input logic                           l1_ac_capacity_o,

  // Line state and tag writes inside the pipeline
  input mesi_e [L1Sets-1:0][L1Ways-1:0] state_q,
  input logic  [L1Sets-1:0][L1Ways-1:0] read_set_q,
  input logic  [L1Sets-1:0][L1Ways-1:0] write_set_q,
  input logic  [L1Sets-1:0][L1Ways-1:0] leaving_q,
  input logic                           leave_valid,
  input logic                           gone_valid,
  input logic [SetWidth-1:0]            fill_set,
  input l1_way_t                        leave_way,
  input l1_way_t                        fill_way,
  input logic                           tag_wr_valid,
  input logic [TagWidth-1:0]            tag_wr_tag,
  input logic                           install_valid,
  input logic                           fill_end_valid,
  input logic                           fill_busy,
  input line_addr_t                     fill_line,
  input logic [L1Ways-1:0]              fill_ways_locked,

  // Probe locks and fill cancels
  input logic [ProbeLocks-1:0]          lock_valid,
  input line_addr_t [ProbeLocks-1:0]    lock_line,
  input l1_way_t [ProbeLocks-1:0]       lock_way,
  input logic                           act_cancel,
  input line_addr_t                     act_line,

  // Probe act and the clean-copy push
  input logic                           act_apply,
  input logic [SetWidth-1:0]            act_set,
  input l1_way_t                        act_way,
  input probe_action_e                  act_action,
  input logic                           push_busy,
  input logic [SetWidth-1:0]            push_set,
  input l1_way_t                        push_way,
  input logic                           push_clean,

  // Missed drain written by its fill
  input logic                           merge_install,
  input logic                           merge_kill,
  input logic                           drop_valid,
  input logic                           drain_d1_valid,
  input logic                           drain_d2_valid,

  // Fill beat writes against drain writes
  input logic                           fill_wr_pending,
  input logic                           fill_wr_valid,
  input logic                           fill_second,
  input logic                           fill_line_locked_q,
  input logic                           install_look,

  // Line reads held for a conflicting act
  input logic                           snp_l1_read_hold_i,
  input logic                           fill_line_rd_gnt,
  input logic                           push_line_rd_gnt
);

  localparam int unsigned NumIds = 1 << LoadIdWidth;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  victim_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_l2_victim_valid_o && !l2_l1_victim_ready_i |=>
      l1_l2_victim_valid_o && $stable(l1_l2_victim_o));

  push_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_l2_push_valid_o && !l2_l1_push_ready_i |=> l1_l2_push_valid_o && $stable(l1_l2_push_o));

  // Neighbours: held requests and ordered fill beats. A held beat keeps its
  // payload, except that a snoop may cancel its fill.
  fill_t fill_offer_q;

  always_ff @(posedge clk_i) begin
    fill_offer_q <= l2_l1_fill_i;
  end

  fill_input_stable : assume property (@(posedge clk_i) disable iff (!rst_ni)
    l2_l1_fill_valid_i && !l1_l2_fill_ready_o |=> l2_l1_fill_valid_i
      && ({l2_l1_fill_i[$bits(fill_t)-1:$bits(beat_t)+1], l2_l1_fill_i.data}
          == {fill_offer_q[$bits(fill_t)-1:$bits(beat_t)+1], fill_offer_q.data})
      && (l2_l1_fill_i.cancel || !fill_offer_q.cancel));

  look_input_stable : assume property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l1_look_valid_i && !l1_snp_look_ready_o |=>
      snp_l1_look_valid_i && $stable(snp_l1_look_i));

  drain_input_stable : assume property (@(posedge clk_i) disable iff (!rst_ni)
    sb_l1_drain_valid_i && !l1_sb_drain_ready_o |=>
      sb_l1_drain_valid_i && $stable(sb_l1_drain_i));

  // ===========================================================================
  // One answer per accepted load
  // ===========================================================================

  logic [NumLoadPorts-1:0][NumIds-1:0] load_open_q;

  for (genvar port = 0; port < NumLoadPorts; port++) begin : g_port
    logic accept;
    assign accept = core_l1_ld_valid_i[port] && l1_core_ld_ready_o[port];

    load_stable : assume property (@(posedge clk_i) disable iff (!rst_ni)
      core_l1_ld_valid_i[port] && !l1_core_ld_ready_o[port] |=>
        core_l1_ld_valid_i[port] && $stable(core_l1_ld_i[port]));

    load_id_free : assume property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> !load_open_q[port][core_l1_ld_i[port].id]);

    answer_expected : assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1_core_ld_valid_o[port] |-> load_open_q[port][l1_core_ld_o[port].id]);

    aborted_no_data : assert property (@(posedge clk_i) disable iff (!rst_ni)
      l1_core_ld_valid_o[port] && (l1_core_ld_o[port].status == LdAborted) |->
        (l1_core_ld_o[port].data == '0));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        load_open_q[port] <= '0;
      end else begin
        if (l1_core_ld_valid_o[port]) begin
          load_open_q[port][l1_core_ld_o[port].id] <= 1'b0;
        end
        if (accept) begin
          load_open_q[port][core_l1_ld_i[port].id] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Drain answers in order
  // ===========================================================================

  localparam int unsigned DrainSlots = 4;

  sb_ptr_t [DrainSlots-1:0] drain_ptr_q;
  logic [1:0]               drain_rd_q;
  logic [1:0]               drain_wr_q;
  logic [2:0]               drain_count_q;
  logic                     drain_accept;

  assign drain_accept = sb_l1_drain_valid_i && l1_sb_drain_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_rd_q    <= '0;
      drain_wr_q    <= '0;
      drain_count_q <= '0;
    end else begin
      if (drain_accept) begin
        drain_ptr_q[drain_wr_q] <= sb_l1_drain_i.ptr;
        drain_wr_q              <= drain_wr_q + 1'b1;
      end
      if (l1_sb_drain_rsp_valid_o) begin
        drain_rd_q <= drain_rd_q + 1'b1;
      end
      drain_count_q <= drain_count_q + 3'(drain_accept) - 3'(l1_sb_drain_rsp_valid_o);
    end
  end

  drain_answer_in_order : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_sb_drain_rsp_valid_o |->
      (drain_count_q != '0) && (l1_sb_drain_rsp_o.ptr == drain_ptr_q[drain_rd_q]));

  drain_answer_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_count_q <= 3'd3);

  // ===========================================================================
  // Line state invariants
  // ===========================================================================

  logic [TagWidth-1:0] tag_shadow_q [L1Sets][L1Ways];
  logic                set_bits_outside;
  logic                write_not_modified;
  logic                duplicate_tag;

  always_ff @(posedge clk_i) begin
    if (tag_wr_valid) begin
      tag_shadow_q[fill_set][fill_way] <= tag_wr_tag;
    end
  end

  always_comb begin
    set_bits_outside   = 1'b0;
    write_not_modified = 1'b0;
    duplicate_tag      = 1'b0;
    for (int unsigned set = 0; set < L1Sets; set++) begin
      for (int unsigned way = 0; way < L1Ways; way++) begin
        set_bits_outside   |= read_set_q[set][way] || write_set_q[set][way];
        write_not_modified |= write_set_q[set][way] && (state_q[set][way] != MesiM);
        for (int unsigned other = way + 1; other < L1Ways; other++) begin
          duplicate_tag |= (state_q[set][way] != MesiI) && (state_q[set][other] != MesiI)
                           && (tag_shadow_q[set][way] == tag_shadow_q[set][other]);
        end
      end
    end
  end

  no_set_bits_outside_tx : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !tx_state_i.active |-> !set_bits_outside);

  write_set_is_modified : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_not_modified);

  one_way_per_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !duplicate_tag);

  // ===========================================================================
  // Abort leaves no speculative line
  // ===========================================================================

  logic [L1Sets-1:0][L1Ways-1:0] write_set_at_abort_q;
  logic                          abort_seen_q;
  logic                          speculative_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_seen_q <= 1'b0;
    end else begin
      abort_seen_q <= ac_gang_i.abort_clear;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ac_gang_i.abort_clear) begin
      write_set_at_abort_q <= write_set_q;
    end
  end

  always_comb begin
    speculative_left = 1'b0;
    for (int unsigned set = 0; set < L1Sets; set++) begin
      for (int unsigned way = 0; way < L1Ways; way++) begin
        speculative_left |= write_set_at_abort_q[set][way] && (state_q[set][way] != MesiI);
      end
    end
  end

  abort_leaves_no_speculative_line : assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_seen_q |-> !speculative_left && !set_bits_outside);

  // ===========================================================================
  // Victims and capacity
  // ===========================================================================

  leave_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave_valid |-> !leaving_q[fill_set][leave_way] && !write_set_q[fill_set][leave_way]
                    && (state_q[fill_set][leave_way] != MesiI));

  gone_was_leaving : assert property (@(posedge clk_i) disable iff (!rst_ni)
    gone_valid |-> leaving_q[fill_set][fill_way]);

  // The squash of later drains ends with the merge, so none may be in flight then
  merge_no_drain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_install |-> !drain_d1_valid && !drain_d2_valid);

  drop_after_kill : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drop_valid |-> $past(merge_kill));

  merge_sets_m : assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_install && !merge_kill |=> (state_q[$past(fill_set)][$past(fill_way)] == MesiM));

  capacity_all_write_set : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_ac_capacity_o |-> (write_set_q[fill_set] == '1));

  // ===========================================================================
  // Fill beat wait for the bank write ports
  // ===========================================================================

  // Cycles in a row that a due fill beat waits for drain writes alone. The wait
  // of the install beat for a probe lock or a look is not counted and restarts
  // the count.
  localparam int unsigned FillWrWaitMax = 3;

  logic       fill_wr_blocked;
  logic [2:0] fill_wr_wait_q;

  assign fill_wr_blocked = fill_wr_pending && !fill_wr_valid
                           && !(fill_second && (fill_line_locked_q || install_look));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_wr_wait_q <= '0;
    end else if (!fill_wr_blocked) begin
      fill_wr_wait_q <= '0;
    end else if (fill_wr_wait_q != '1) begin
      fill_wr_wait_q <= fill_wr_wait_q + 1'b1;
    end
  end

  fill_write_wait_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_wr_blocked |-> (fill_wr_wait_q < 3'(FillWrWaitMax)));

  // New drains are held off for as few cycles in a row, so fills cannot stop them
  localparam int unsigned DrainHoldMax = 3;

  logic       drain_ready_seen_q;
  logic [2:0] drain_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_ready_seen_q <= 1'b0;
      drain_hold_q       <= '0;
    end else begin
      drain_ready_seen_q <= drain_ready_seen_q || l1_sb_drain_ready_o;
      if (l1_sb_drain_ready_o || !drain_ready_seen_q) begin
        drain_hold_q <= '0;
      end else if (drain_hold_q != '1) begin
        drain_hold_q <= drain_hold_q + 1'b1;
      end
    end
  end

  drain_hold_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
    drain_ready_seen_q && !l1_sb_drain_ready_o |-> (drain_hold_q < 3'(DrainHoldMax)));

  // ===========================================================================
  // Probe locks
  // ===========================================================================

  probe_tag_t [ProbeLocks-1:0] lock_tag_q;
  logic [ProbeLocks-1:0]       lock_held_q;
  logic                        look_answer_due_q;
  logic                        read_end_due_q;
  logic                        look_fire;
  logic                        act_fire;

  assign look_fire = snp_l1_look_valid_i && l1_snp_look_ready_o;
  assign act_fire  = snp_l1_act_valid_i && l1_snp_act_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_held_q       <= '0;
      look_answer_due_q <= 1'b0;
      read_end_due_q    <= 1'b0;
    end else begin
      look_answer_due_q <= look_fire;
      read_end_due_q    <= l1_snp_act_valid_o && l1_snp_act_o.dirty;
      for (int lock = 0; lock < ProbeLocks; lock++) begin
        if (l1_snp_look_valid_o && (l1_snp_look_o.lock == probe_lock_t'(lock))) begin
          lock_held_q[lock] <= 1'b1;
          lock_tag_q[lock]  <= l1_snp_look_o.tag;
        end else if (act_fire && (snp_l1_act_i.lock == probe_lock_t'(lock))) begin
          lock_held_q[lock] <= 1'b0;
        end
      end
    end
  end

  look_answer_next_cycle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_snp_look_valid_o == look_answer_due_q);

  look_takes_free_lock : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_snp_look_valid_o |-> !lock_held_q[l1_snp_look_o.lock]);

  // The snoop handler acts only on an answered look, naming its lock
  act_names_its_lock : assume property (@(posedge clk_i) disable iff (!rst_ni)
    act_fire |-> lock_held_q[snp_l1_act_i.lock]
                 && (lock_tag_q[snp_l1_act_i.lock] == snp_l1_act_i.tag));

  // A dirty answer's beat 1 follows on its own output, so the next answer
  // may come in that cycle, never in the cycle of the read's end
  dirty_answer_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_end_due_q |-> !(l1_snp_act_valid_o && l1_snp_act_o.dirty));

  act_data_only_dirty : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_snp_act_valid_o && !l1_snp_act_o.dirty |-> (l1_snp_act_o.data == '0));

  look_write_set_is_modified : assert property (@(posedge clk_i) disable iff (!rst_ni)
    l1_snp_look_valid_o && l1_snp_look_o.write_set |-> (l1_snp_look_o.state == MesiM));

  // Fill beats of one line arrive in order
  logic         beat_open_q;
  l1_mshr_idx_t beat_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_open_q <= 1'b0;
    end else if (l2_l1_fill_valid_i && l1_l2_fill_ready_o) begin
      beat_open_q <= !l2_l1_fill_i.beat;
      beat_idx_q  <= l2_l1_fill_i.idx;
    end
  end

  fill_beats_paired : assume property (@(posedge clk_i) disable iff (!rst_ni)
    l2_l1_fill_valid_i && l1_l2_fill_ready_o |->
      (l2_l1_fill_i.beat == beat_open_q) && (!beat_open_q || (l2_l1_fill_i.idx == beat_idx_q)));

  // ===========================================================================
  // Probe locks and the install of a granted fill
  // ===========================================================================

  logic fill_line_locked;

  always_comb begin
    fill_line_locked = 1'b0;
    for (int lock = 0; lock < ProbeLocks; lock++) begin
      fill_line_locked |= lock_valid[lock] && (lock_line[lock] == fill_line);
    end
  end

  // Every snoop entry can hold a lock, so a look never waits for one
  look_finds_free_lock : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l1_look_valid_i |-> (lock_valid != '1));

  // No install writes the set of a look in the same cycle
  no_install_in_look_set : assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_valid |-> !install_look);

  // No probe holds a line lock across the install of that line
  no_install_under_lock : assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_valid |-> !fill_line_locked);

  // The victim choice skips a way that holds a probe lock
  victim_not_locked : assert property (@(posedge clk_i) disable iff (!rst_ni)
    leave_valid |-> !fill_ways_locked[leave_way]);

  // The act repeats the line and way of its lock
  act_matches_lock : assume property (@(posedge clk_i) disable iff (!rst_ni)
    act_fire |-> (snp_l1_act_i.line == lock_line[snp_l1_act_i.lock])
                 && (snp_l1_act_i.way == lock_way[snp_l1_act_i.lock]));

  // A fill cancelled by a probe installs neither permission nor store
  logic       cancelled_q;
  line_addr_t cancelled_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancelled_q <= 1'b0;
    end else if (act_cancel && fill_busy && (act_line == fill_line)) begin
      cancelled_q      <= 1'b1;
      cancelled_line_q <= act_line;
    end else if (fill_end_valid) begin
      cancelled_q <= 1'b0;
    end
  end

  no_install_after_cancel : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cancelled_q && (cancelled_line_q == fill_line) |-> !install_valid && !merge_install);

  // ===========================================================================
  // Clean mark of a push
  // ===========================================================================

  logic act_on_push;

  assign act_on_push = act_apply && push_busy && (act_set == push_set) && (act_way == push_way);

  // An act that leaves the line unchanged keeps the mark, one that takes or
  // downgrades it clears the mark
  push_mark_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_busy && push_clean && !(act_on_push && (act_action != ProbeNone)) |=> push_clean);

  push_mark_cleared : assert property (@(posedge clk_i) disable iff (!rst_ni)
    act_on_push && (act_action != ProbeNone) |=> !push_clean);

  // ===========================================================================
  // Line reads under the snoop read hold
  // ===========================================================================

  // No victim or push read starts while the act of a conflicting forward may
  // be decided, so that act finds the line read free in the next cycle
  no_read_under_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_l1_read_hold_i |-> !fill_line_rd_gnt && !push_line_rd_gnt);

  logic unused_inputs;
  assign unused_inputs = ^{tx_state_i, l1_sb_drain_rsp_o.status, l1_snp_look_o.tag, l1_snp_look_o.hit, l1_snp_look_o.way,
                           l1_snp_look_o.read_set, l1_snp_act_o.tag, l2_l1_fill_i.data};

endmodule

bind bft_l1_pipe bft_l1_pipe_chk #(
  .L1Sets (L1Sets)
) u_bft_l1_pipe_chk (
  .clk_i                   (clk_i),
  .rst_ni                  (rst_ni),
  .tx_state_i              (tx_state_i),
  .ac_gang_i               (ac_gang_i),
  .core_l1_ld_valid_i      (core_l1_ld_valid_i),
  .l1_core_ld_ready_o      (l1_core_ld_ready_o),
  .core_l1_ld_i            (core_l1_ld_i),
  .l1_core_ld_valid_o      (l1_core_ld_valid_o),
  .l1_core_ld_o            (l1_core_ld_o),
  .sb_l1_drain_valid_i     (sb_l1_drain_valid_i),
  .l1_sb_drain_ready_o     (l1_sb_drain_ready_o),
  .sb_l1_drain_i           (sb_l1_drain_i),
  .l1_sb_drain_rsp_valid_o (l1_sb_drain_rsp_valid_o),
  .l1_sb_drain_rsp_o       (l1_sb_drain_rsp_o),
  .l2_l1_fill_valid_i      (l2_l1_fill_valid_i),
  .l1_l2_fill_ready_o      (l1_l2_fill_ready_o),
  .l2_l1_fill_i            (l2_l1_fill_i),
  .l1_l2_victim_valid_o    (l1_l2_victim_valid_o),
  .l2_l1_victim_ready_i    (l2_l1_victim_ready_i),
  .l1_l2_victim_o          (l1_l2_victim_o),
  .l1_l2_push_valid_o      (l1_l2_push_valid_o),
  .l2_l1_push_ready_i      (l2_l1_push_ready_i),
  .l1_l2_push_o            (l1_l2_push_o),
  .snp_l1_look_valid_i     (snp_l1_look_valid_i),
  .l1_snp_look_ready_o     (l1_snp_look_ready_o),
  .snp_l1_look_i           (snp_l1_look_i),
  .l1_snp_look_valid_o     (l1_snp_look_valid_o),
  .l1_snp_look_o           (l1_snp_look_o),
  .snp_l1_act_valid_i      (snp_l1_act_valid_i),
  .l1_snp_act_ready_o      (l1_snp_act_ready_o),
  .snp_l1_act_i            (snp_l1_act_i),
  .l1_snp_act_valid_o      (l1_snp_act_valid_o),
  .l1_snp_act_o            (l1_snp_act_o),
  .l1_ac_capacity_o        (l1_ac_capacity_o),
  .state_q                 (u_state.state_q),
  .read_set_q              (u_state.read_set_q),
  .write_set_q             (u_state.write_set_q),
  .leaving_q               (u_state.leaving_q),
  .leave_valid             (leave_valid),
  .gone_valid              (gone_valid),
  .fill_set                (fill_set),
  .leave_way               (leave_way),
  .fill_way                (fill_way),
  .tag_wr_valid            (tag_wr_valid),
  .tag_wr_tag              (tag_wr_tag),
  .install_valid           (install_valid),
  .fill_end_valid          (fill_end_valid),
  .fill_busy               (fill_busy),
  .fill_line               (fill_line),
  .fill_ways_locked        (fill_ways_locked),
  .lock_valid              (lock_valid),
  .lock_line               (lock_line),
  .lock_way                (lock_way),
  .act_cancel              (act_cancel),
  .act_line                (act_line),
  .act_apply               (act_apply),
  .act_set                 (act_set),
  .act_way                 (act_way),
  .act_action              (act_action),
  .push_busy               (push_busy),
  .push_set                (push_set),
  .push_way                (push_way),
  .push_clean              (u_drain.push_clean_q),
  .merge_install           (merge_install),
  .merge_kill              (merge_kill),
  .drop_valid              (drop_valid),
  .drain_d1_valid          (u_drain.d1_valid_q),
  .drain_d2_valid          (u_drain.d2_valid_q),
  .fill_wr_pending         (fill_wr_pending),
  .fill_wr_valid           (fill_bank_wr_valid),
  .fill_second             (u_fill.second_q),
  .fill_line_locked_q      (fill_line_locked_q),
  .install_look            (install_look),
  .snp_l1_read_hold_i      (snp_l1_read_hold_i),
  .fill_line_rd_gnt        (line_rd_gnt[LineRdFill]),
  .push_line_rd_gnt        (line_rd_gnt[LineRdPush])
);
