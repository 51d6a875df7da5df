// =============================================================================
// tb_l1_pipe.sv : L1 pipeline unit tests against neighbour models
// =============================================================================

module tb_l1_pipe;
  import bft_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned L1Sets         = L1SetsTb;
  localparam int unsigned SetWidth       = $clog2(L1Sets);
  localparam int unsigned NumIds         = 1 << LoadIdWidth;
  localparam int unsigned MaxPoolLines   = 64;
  localparam longint unsigned Watchdog   = 400000;
  localparam real         MinLoadRate    = 1.9;

  string       test_name;
  int unsigned seed;
  int unsigned num_ops;
  int unsigned stall_pct;
  int unsigned pool_lines;
  int unsigned tx_pct;
  int unsigned store_pct;
  int unsigned tx_store_pct;
  int unsigned probe_pct;
  int unsigned reset_at;
  bit          verbose;
  bit          fill_exclusive;
  int unsigned fill_delay_min;
  int unsigned push_delay_max;

  longint unsigned cycle;
  int unsigned     errors;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                               clk;
  logic                               rst_n;
  logic                               init_done;
  tx_state_t                          tx_state;
  gang_t                              gang;

  logic            [NumLoadPorts-1:0] ld_valid;
  logic            [NumLoadPorts-1:0] ld_ready;
  ld_req_t         [NumLoadPorts-1:0] ld_req;
  logic            [NumLoadPorts-1:0] ld_rsp_valid;
  ld_rsp_t         [NumLoadPorts-1:0] ld_rsp;

  logic            [NumLoadPorts-1:0] fwd_valid;
  fwd_req_t        [NumLoadPorts-1:0] fwd_req;
  fwd_rsp_t        [NumLoadPorts-1:0] fwd_rsp;
  sb_ptr_t                            sb_tail;
  sb_ptr_t                            sb_head;

  logic                               drain_valid;
  logic                               drain_ready;
  drain_req_t                         drain;
  logic                               drain_rsp_valid;
  drain_rsp_t                         drain_rsp;
  logic                               merge_valid;
  sb_ptr_t                            merge_ptr;

  logic            [2:0]              miss_valid;
  miss_t           [2:0]              miss;
  logic            [2:0]              miss_ack;

  logic            [NumLoadPorts-1:0] ans_valid;
  logic            [NumLoadPorts-1:0] ans_ready;
  ld_rsp_t         [NumLoadPorts-1:0] ans;

  logic                               fill_valid;
  logic                               fill_ready;
  fill_t                              fill;
  logic            [L1MshrEntries-1:0] tx_read;
  logic                               fill_done_valid;
  fill_done_t                         fill_done;

  logic                               victim_valid;
  logic                               victim_ready;
  victim_t                            victim;

  logic                               push_valid;
  logic                               push_ready;
  push_t                              push;
  logic                               push_rsp_valid;
  push_rsp_t                          push_rsp;

  logic                               look_valid;
  logic                               look_ready;
  probe_look_t                        look;
  logic                               look_rsp_valid;
  probe_look_rsp_t                    look_rsp;
  logic                               act_valid;
  logic                               act_ready;
  probe_act_t                         act;
  logic                               act_rsp_valid;
  probe_act_rsp_t                     act_rsp;
  beat_t                              act_beat;

  logic                               capacity;

  bft_l1_pipe #(
    .L1Sets (L1Sets)
  ) u_dut (
    .clk_i                    (clk),
    .rst_ni                   (rst_n),
    .init_done_i              (init_done),
    .tx_state_i               (tx_state),
    .ac_gang_i                (gang),
    .core_l1_ld_valid_i       (ld_valid),
    .l1_core_ld_ready_o       (ld_ready),
    .core_l1_ld_i             (ld_req),
    .l1_core_ld_valid_o       (ld_rsp_valid),
    .l1_core_ld_o             (ld_rsp),
    .l1_sb_fwd_valid_o        (fwd_valid),
    .l1_sb_fwd_o              (fwd_req),
    .sb_l1_fwd_i              (fwd_rsp),
    .sb_l1_tail_i             (sb_tail),
    .sb_l1_head_i             (sb_head),
    .sb_l1_drain_valid_i      (drain_valid),
    .l1_sb_drain_ready_o      (drain_ready),
    .sb_l1_drain_i            (drain),
    .l1_sb_drain_rsp_valid_o  (drain_rsp_valid),
    .l1_sb_drain_rsp_o        (drain_rsp),
    .l1_sb_merge_valid_o      (merge_valid),
    .l1_sb_merge_ptr_o        (merge_ptr),
    .l1_l1m_miss_valid_o      (miss_valid),
    .l1_l1m_miss_o            (miss),
    .l1m_l1_miss_ack_i        (miss_ack),
    .l1m_l1_ans_valid_i       (ans_valid),
    .l1_l1m_ans_ready_o       (ans_ready),
    .l1m_l1_ans_i             (ans),
    .l1m_l1_ans_ended_i       ('0),
    .l2_l1_fill_valid_i       (fill_valid),
    .l1_l2_fill_ready_o       (fill_ready),
    .l2_l1_fill_i             (fill),
    .l1m_l1_tx_read_i         (tx_read),
    .l1_l1m_fill_done_valid_o (fill_done_valid),
    .l1_l1m_fill_done_o       (fill_done),
    .l1_l2_victim_valid_o     (victim_valid),
    .l2_l1_victim_ready_i     (victim_ready),
    .l1_l2_victim_o           (victim),
    .l1_l2_push_valid_o       (push_valid),
    .l2_l1_push_ready_i       (push_ready),
    .l1_l2_push_o             (push),
    .l2_l1_push_rsp_valid_i   (push_rsp_valid),
    .l2_l1_push_rsp_i         (push_rsp),
    .snp_l1_look_valid_i      (look_valid),
    .l1_snp_look_ready_o      (look_ready),
    .snp_l1_look_i            (look),
    .l1_snp_look_valid_o      (look_rsp_valid),
    .l1_snp_look_o            (look_rsp),
    .snp_l1_act_valid_i       (act_valid),
    .l1_snp_act_ready_o       (act_ready),
    .snp_l1_act_i             (act),
    .l1_snp_act_valid_o       (act_rsp_valid),
    .l1_snp_act_o             (act_rsp),
    .l1_snp_act_beat_o        (act_beat),
    .snp_l1_read_hold_i       (1'b0),
    .l1_snp_fill_wait_o       (),
    .l1_ac_capacity_o         (capacity)
  );

  // ===========================================================================
  // Helpers
  // ===========================================================================

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic int unsigned chance();
    return $urandom_range(99);
  endfunction

  function automatic word_t init_word(word_addr_t addr);
    return {addr[31:0] ^ 32'h5a5a_0f0f, ~addr[31:0]};
  endfunction

  function automatic line_data_t init_line(line_addr_t line);
    line_data_t data;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      data[word*WordWidth +: WordWidth] = init_word({line, 3'(word)});
    end
    return data;
  endfunction

  function automatic word_t merge_bytes(word_t old_word, word_t new_word, byte_mask_t mask);
    word_t result;
    for (int unsigned index = 0; index < ByteMaskWidth; index++) begin
      result[index*8 +: 8] = mask[index] ? new_word[index*8 +: 8] : old_word[index*8 +: 8];
    end
    return result;
  endfunction

  // Pool of lines: tags spread over every set
  line_addr_t pool[MaxPoolLines];

  function automatic line_addr_t pool_line(int unsigned index);
    return pool[index % pool_lines];
  endfunction

  function automatic word_addr_t pool_word(int unsigned index, int unsigned word);
    return {pool_line(index), 3'(word)};
  endfunction

  task automatic fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endtask

  // ===========================================================================
  // Memory views
  // ===========================================================================

  // Values of a word in program order of this core, the first one the initial value
  word_t      history[word_addr_t][$];
  // Word values written into the L1 (drain answered DrainDone)
  word_t      written[word_addr_t];
  // Speculative words of the running transaction
  word_t      spec[word_addr_t];
  // Lines holding speculative words
  bit         spec_line[line_addr_t];
  // Words given a value by a transactional store of the running transaction
  bit         tx_word[word_addr_t];
  // L2 copy of every line the L1 does not own dirty
  line_data_t l2_copy[line_addr_t];

  function automatic word_t history_last(word_addr_t addr);
    if (!history.exists(addr)) begin
      history[addr].push_back(init_word(addr));
    end
    return history[addr][$];
  endfunction

  function automatic word_t written_word(word_addr_t addr);
    if (spec.exists(addr)) return spec[addr];
    if (written.exists(addr)) return written[addr];
    return init_word(addr);
  endfunction

  function automatic line_data_t written_line(line_addr_t line);
    line_data_t data;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      data[word*WordWidth +: WordWidth] = written_word({line, 3'(word)});
    end
    return data;
  endfunction

  function automatic line_data_t committed_line(line_addr_t line);
    line_data_t data;
    for (int unsigned word = 0; word < WordsPerLine; word++) begin
      word_addr_t addr = {line, 3'(word)};
      data[word*WordWidth +: WordWidth] = written.exists(addr) ? written[addr] : init_word(addr);
    end
    return data;
  endfunction

  function automatic line_data_t l2_line(line_addr_t line);
    if (!l2_copy.exists(line)) begin
      l2_copy[line] = init_line(line);
    end
    return l2_copy[line];
  endfunction

  task automatic clear_memory();
    history.delete();
    written.delete();
    spec.delete();
    spec_line.delete();
    tx_word.delete();
    l2_copy.delete();
  endtask

  // ===========================================================================
  // Transaction state
  // ===========================================================================

  logic   tx_active;
  epoch_t tx_epoch;
  logic   gang_commit_pulse;
  logic   gang_abort_pulse;

  always_comb begin
    tx_state              = '0;
    tx_state.active       = tx_active;
    tx_state.epoch        = tx_epoch;
    gang.commit_clear     = gang_commit_pulse;
    gang.abort_clear      = gang_abort_pulse;
  end

  // Commit waits for the transactional stores, as the abort and commit engine does
  function automatic bit sb_tx_pending();
    for (int unsigned offset = 0; offset < SbEntries; offset++) begin
      sb_ptr_t ptr;
      ptr = sb_ptr_t'(sb_head + offset);
      if ((sb_ptr_t'(ptr - sb_head) < sb_ptr_t'(sb_tail - sb_head))
          && !sb_entries[ptr[3:0]].done && sb_entries[ptr[3:0]].tx) begin
        return 1;
      end
    end
    foreach (store_queue[index]) begin
      if (store_queue[index].tx) return 1;
    end
    return 0;
  endfunction

  // Requests from the test: begin, commit, abort
  bit begin_request;
  bit commit_request;
  bit abort_request;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_active         <= 1'b0;
      tx_epoch          <= '0;
      gang_commit_pulse <= 1'b0;
      gang_abort_pulse  <= 1'b0;
    end else begin
      gang_commit_pulse <= 1'b0;
      gang_abort_pulse  <= 1'b0;
      if (gang_commit_pulse || gang_abort_pulse) begin
        tx_active <= 1'b0;
        tx_epoch  <= tx_epoch + 1'b1;
      end else if (abort_request && tx_active) begin
        gang_abort_pulse <= 1'b1;
        abort_request = 0;
      end else if (commit_request && tx_active && !sb_tx_pending()) begin
        gang_commit_pulse <= 1'b1;
        commit_request = 0;
      end else if (begin_request && !tx_active) begin
        tx_active <= 1'b1;
        begin_request = 0;
      end
      // Requests to end a transaction that has already ended lapse
      if (!tx_active) begin
        commit_request = 0;
        abort_request  = 0;
      end
    end
  end

  // Speculative words follow the gang operations
  always @(posedge clk) begin
    if (rst_n && gang_commit_pulse) begin
      foreach (spec[addr]) begin
        written[addr] = spec[addr];
      end
      spec.delete();
      spec_line.delete();
      tx_word.delete();
    end
    if (rst_n && gang_abort_pulse) begin
      foreach (spec[addr]) tx_word[addr] = 1;
      spec.delete();
      spec_line.delete();
      // The committed value, then the non-transactional stores still queued
      foreach (tx_word[addr]) begin
        word_t value;
        value = written.exists(addr) ? written[addr] : init_word(addr);
        for (int unsigned offset = 0; offset < SbEntries; offset++) begin
          sb_ptr_t ptr;
          ptr = sb_ptr_t'(sb_head + offset);
          if ((sb_ptr_t'(ptr - sb_head) < sb_ptr_t'(sb_tail - sb_head))
              && !sb_entries[ptr[3:0]].done && !sb_entries[ptr[3:0]].tx
              && (sb_entries[ptr[3:0]].addr == addr)) begin
            value = merge_bytes(value, sb_entries[ptr[3:0]].data, sb_entries[ptr[3:0]].mask);
          end
        end
        for (int unsigned port = 0; port < store_queue.size(); port++) begin
          if (!store_queue[port].tx && (store_queue[port].addr == addr)) begin
            value = merge_bytes(value, store_queue[port].data, store_queue[port].mask);
          end
        end
        history[addr].push_back(value);
      end
      tx_word.delete();
    end
  end

  // ===========================================================================
  // Store buffer model
  // ===========================================================================

  typedef struct {
    word_addr_t addr;
    byte_mask_t mask;
    word_t      data;
    logic       tx;
    epoch_t     epoch;
    bit         done;
    bit         dead;
    int unsigned sent;
  } sb_entry_t;

  sb_entry_t  sb_entries[SbEntries];
  sb_ptr_t    sb_send_ptr;
  int unsigned sb_in_flight;
  bit         sb_hold;
  // Misses not yet woken, counted like the store buffer does, dead entries included. A
  // wake may come ahead of its miss answer.
  int         sb_wait_wake;
  logic       sb_wake;
  int unsigned sb_drained;
  int unsigned sb_merged;
  int unsigned sb_squashed;

  // Stores waiting to enter the store buffer
  sb_entry_t  store_queue[$];

  function automatic int unsigned sb_count();
    return 32'(sb_ptr_t'(sb_tail - sb_head));
  endfunction

  function automatic bit sb_older(sb_ptr_t ptr, sb_ptr_t tail);
    // ptr is live and older than tail
    return (sb_ptr_t'(ptr - sb_head) < sb_ptr_t'(tail - sb_head));
  endfunction

  // Forwarding answer, registered like the store buffer's own
  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NumLoadPorts; port++) begin
      fwd_rsp_t answer;
      answer = '0;
      if (fwd_valid[port]) begin
        for (int unsigned offset = 0; offset < SbEntries; offset++) begin
          sb_ptr_t ptr;
          ptr = sb_ptr_t'(sb_head + offset);
          if (sb_older(ptr, fwd_req[port].tail)
              && !sb_entries[ptr[3:0]].done && !sb_entries[ptr[3:0]].dead
              && (sb_entries[ptr[3:0]].addr == fwd_req[port].addr)) begin
            answer.data = merge_bytes(answer.data, sb_entries[ptr[3:0]].data,
                                      sb_entries[ptr[3:0]].mask);
            answer.mask |= sb_entries[ptr[3:0]].mask;
          end
        end
      end
      fwd_rsp[port] <= answer;
    end
  end

  // Drain request from the model state after this edge; driven with nonblocking writes only
  task automatic sb_present(sb_ptr_t head, sb_ptr_t tail);
    drain_req_t request;
    request       = '0;
    request.addr  = sb_entries[sb_send_ptr[3:0]].addr;
    request.mask  = sb_entries[sb_send_ptr[3:0]].mask;
    request.data  = sb_entries[sb_send_ptr[3:0]].data;
    request.tx    = sb_entries[sb_send_ptr[3:0]].tx;
    request.epoch = sb_entries[sb_send_ptr[3:0]].epoch;
    request.ptr   = sb_send_ptr;
    drain       <= request;
    drain_valid <= !sb_hold && (sb_wait_wake <= 0) && (sb_send_ptr != tail)
                   && !sb_entries[sb_send_ptr[3:0]].done
                   && (sb_ptr_t'(sb_send_ptr - head) < sb_ptr_t'(tail - head));
  endtask

  // Entry, drain, answers, head; in that order within one edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_head      <= '0;
      drain_valid  <= 1'b0;
      drain        <= '0;
      sb_send_ptr  = '0;
      sb_in_flight = 0;
      sb_hold      = 0;
      sb_wait_wake = 0;
    end else begin
      sb_ptr_t head_next;
      head_next = sb_head;

      if (drain_valid && drain_ready) begin
        sb_entries[sb_send_ptr[3:0]].sent++;
        sb_send_ptr = sb_send_ptr + 1'b1;
        sb_in_flight++;
      end

      // An abort kills the transactional entries; those not sent are finished at once
      if (gang_abort_pulse) begin
        for (int unsigned offset = 0; offset < SbEntries; offset++) begin
          sb_ptr_t ptr;
          ptr = sb_ptr_t'(sb_head + offset);
          if ((sb_ptr_t'(ptr - sb_head) < sb_ptr_t'(sb_tail - sb_head))
              && sb_entries[ptr[3:0]].tx && !sb_entries[ptr[3:0]].done) begin
            sb_entries[ptr[3:0]].dead = 1;
            if (sb_entries[ptr[3:0]].sent == 0) begin
              sb_entries[ptr[3:0]].done = 1;
            end
          end
        end
      end

      if (drain_rsp_valid) begin
        sb_entry_t entry;
        entry = sb_entries[drain_rsp.ptr[3:0]];
        sb_in_flight--;
        sb_entries[drain_rsp.ptr[3:0]].sent--;
        if (entry.done) begin
          fail($sformatf("drain answer for finished entry %0d", drain_rsp.ptr));
        end
        if (entry.dead && (drain_rsp.status == DrainMiss)) begin
          sb_hold = 1;
          sb_wait_wake++;
        end else if (entry.dead) begin
          // Written before the abort and discarded by it, or dropped
          if (entry.sent == 1) sb_entries[drain_rsp.ptr[3:0]].done = 1;
        end else unique case (drain_rsp.status)
          DrainDone: begin
            word_t old_word;
            old_word = written_word(entry.addr);
            if (entry.tx || (tx_active && spec_line.exists(word_to_line(entry.addr)))) begin
              spec[entry.addr] = merge_bytes(old_word, entry.data, entry.mask);
              spec_line[word_to_line(entry.addr)] = 1;
            end else begin
              written[entry.addr] = merge_bytes(old_word, entry.data, entry.mask);
            end
            sb_entries[drain_rsp.ptr[3:0]].done = 1;
            sb_drained++;
          end
          DrainDrop: begin
            if (!entry.tx) begin
              fail("non-transactional store dropped");
            end
            sb_entries[drain_rsp.ptr[3:0]].done = 1;
          end
          DrainMiss: begin
            sb_hold = 1;
            sb_wait_wake++;
          end
          default: begin
            sb_hold = 1;
            sb_squashed++;
          end
        endcase
      end

      // A missed entry written by the install of its fill. One killed by the abort of this
      // edge was written with W set, so the abort discards it.
      if (merge_valid) begin
        sb_entry_t entry;
        entry = sb_entries[merge_ptr[3:0]];
        sb_merged++;
        if (entry.dead && gang_abort_pulse && (entry.sent == 0)) begin
          sb_entries[merge_ptr[3:0]].done = 1;
        end else if (entry.done || entry.dead || (entry.sent != 0) || (sb_wait_wake <= 0)) begin
          fail($sformatf("fill wrote entry %0d that is not a waiting miss (done %0b dead %0b sent %0d wait %0d)",
                         merge_ptr, entry.done, entry.dead, entry.sent, sb_wait_wake));
        end else begin
          if (entry.tx || (tx_active && spec_line.exists(word_to_line(entry.addr)))) begin
            spec[entry.addr] = merge_bytes(written_word(entry.addr), entry.data, entry.mask);
            spec_line[word_to_line(entry.addr)] = 1;
          end else begin
            written[entry.addr] = merge_bytes(written_word(entry.addr), entry.data, entry.mask);
          end
          sb_entries[merge_ptr[3:0]].done = 1;
          sb_drained++;
        end
      end

      // Resend from the oldest entry not done once every answer is back
      if (sb_hold && (sb_in_flight == 0) && (sb_wait_wake <= 0)) begin
        sb_hold     = 0;
        sb_send_ptr = sb_head;
        while ((sb_send_ptr != sb_tail) && sb_entries[sb_send_ptr[3:0]].done) begin
          sb_send_ptr = sb_send_ptr + 1'b1;
        end
      end
      if (sb_wake) begin
        sb_wait_wake--;
      end
      while (!sb_hold && (sb_send_ptr != sb_tail) && sb_entries[sb_send_ptr[3:0]].done) begin
        sb_send_ptr = sb_send_ptr + 1'b1;
      end

      while ((head_next != sb_tail) && sb_entries[head_next[3:0]].done) begin
        head_next = head_next + 1'b1;
      end
      if (sb_ptr_t'(sb_send_ptr - head_next) > sb_ptr_t'(sb_tail - head_next)) begin
        sb_send_ptr = head_next;
      end

      sb_head <= head_next;
      sb_present(head_next, sb_tail);
    end
  end

  // Stores enter between edges, so a load accepted at an edge is older
  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_tail <= '0;
    end else if ((store_queue.size() != 0) && (sb_count() < SbEntries)) begin
      sb_entry_t entry;
      entry      = store_queue.pop_front();
      entry.done = entry.tx && !tx_active;
      if (!entry.done) begin
        entry.epoch = tx_epoch;
        if (entry.tx) tx_word[entry.addr] = 1;
        history[entry.addr].push_back(merge_bytes(history_last(entry.addr), entry.data,
                                                  entry.mask));
      end
      sb_entries[sb_tail[3:0]] = entry;
      sb_tail <= sb_tail + 1'b1;
    end
  end


  // ===========================================================================
  // L1 MSHR model
  // ===========================================================================

  typedef struct {
    logic       port;
    load_id_t   id;
    logic [2:0] word;
    logic       tx;
    epoch_t     epoch;
    word_t      fwd_data;
    byte_mask_t fwd_mask;
  } merged_load_t;

  logic         mshr_valid[L1MshrEntries];
  line_addr_t   mshr_line[L1MshrEntries];
  req_kind_e    mshr_req[L1MshrEntries];
  bit           mshr_drain[L1MshrEntries];
  bit           mshr_sent[L1MshrEntries];
  int unsigned  mshr_delay[L1MshrEntries];
  line_data_t   mshr_data[L1MshrEntries];
  merged_load_t mshr_loads[L1MshrEntries][$];
  bit           mshr_tx[L1MshrEntries];
  epoch_t       mshr_tx_epoch[L1MshrEntries];
  bit           ack_allow[3];

  // Copies written with nonblocking assignments for the same-cycle acknowledge
  logic         mshr_valid_q[L1MshrEntries];
  line_addr_t   mshr_line_q[L1MshrEntries];
  req_kind_e    mshr_req_q[L1MshrEntries];
  bit           mshr_sent_q[L1MshrEntries];
  bit           mshr_tx_q[L1MshrEntries];
  epoch_t       mshr_tx_epoch_q[L1MshrEntries];

  task automatic mshr_publish();
    for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
      mshr_valid_q[entry]    <= mshr_valid[entry];
      mshr_line_q[entry]     <= mshr_line[entry];
      mshr_req_q[entry]      <= mshr_req[entry];
      mshr_sent_q[entry]     <= mshr_sent[entry];
      mshr_tx_q[entry]       <= mshr_tx[entry];
      mshr_tx_epoch_q[entry] <= mshr_tx_epoch[entry];
    end
  endtask

  // Line installed in every way, from the fill answers
  line_addr_t   way_line[L1Sets][L1Ways];

  // Fill beats to send, one line at a time
  fill_t        fill_queue[$];
  ld_rsp_t      answer_queue[NumLoadPorts][$];

  always_comb begin
    bit         taken[L1MshrEntries];
    int unsigned free_count;
    free_count = 0;
    for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
      taken[entry] = mshr_valid_q[entry];
      if (!mshr_valid_q[entry]) free_count++;
    end
    for (int unsigned index = 0; index < 3; index++) begin
      bit found;
      bit ok;
      found = 0;
      ok    = 0;
      for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
        if (mshr_valid_q[entry] && (mshr_line_q[entry] == miss[index].line)) begin
          found = 1;
          ok    = !mshr_sent_q[entry]
                  && ((miss[index].kind == MissLoad) || (mshr_req_q[entry] != ReqGetS));
        end
      end
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        if (miss_valid[earlier] && miss_ack[earlier] && (miss[earlier].line == miss[index].line)) begin
          found = 1;
          ok    = (miss[index].kind == MissLoad) || (miss[earlier].req != ReqGetS);
        end
      end
      if (!found && (free_count > 0)) begin
        ok = 1;
      end
      miss_ack[index] = miss_valid[index] && ok && ack_allow[index];
      if (miss_ack[index] && !found) begin
        free_count--;
      end
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
      tx_read[entry] = mshr_valid_q[entry] && mshr_tx_q[entry] && tx_active
                       && (mshr_tx_epoch_q[entry] == tx_epoch);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
        mshr_valid[entry] = 1'b0;
        mshr_sent[entry]  = 1'b0;
        mshr_tx[entry]    = 1'b0;
        mshr_loads[entry].delete();
      end
      fill_queue.delete();
      for (int unsigned port = 0; port < NumLoadPorts; port++) begin
        answer_queue[port].delete();
      end
      sb_wake <= 1'b0;
      mshr_publish();
    end else begin
      sb_wake <= 1'b0;
      for (int unsigned index = 0; index < 3; index++) begin
        ack_allow[index] <= (chance() >= stall_pct / 2);
      end

      // Hand-offs
      for (int unsigned index = 0; index < 3; index++) begin
        if (miss_valid[index] && miss_ack[index]) begin
          int target;
          target = -1;
          for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
            if (mshr_valid[entry] && (mshr_line[entry] == miss[index].line)) target = entry;
          end
          if (target < 0) begin
            for (int unsigned entry = L1MshrEntries; entry > 0; entry--) begin
              if (!mshr_valid[entry-1]) target = entry - 1;
            end
            mshr_valid[target] = 1'b1;
            mshr_line[target]  = miss[index].line;
            mshr_req[target]   = miss[index].req;
            mshr_drain[target] = 0;
            mshr_tx[target]    = 0;
            mshr_sent[target]  = 0;
            mshr_delay[target] = $urandom_range(fill_delay_min, fill_delay_min + 10);
          end else if (miss[index].req != ReqGetS) begin
            mshr_req[target] = miss[index].req;
          end
          if (miss[index].kind == MissDrain) begin
            mshr_drain[target] = 1;
          end else begin
            merged_load_t load;
            load.port     = miss[index].port;
            load.id       = miss[index].id;
            load.word     = miss[index].word;
            load.tx       = miss[index].tx;
            load.epoch    = miss[index].epoch;
            load.fwd_data = miss[index].fwd_data;
            load.fwd_mask = miss[index].fwd_mask;
            mshr_loads[target].push_back(load);
            if (load.tx) begin
              mshr_tx[target]       = 1;
              mshr_tx_epoch[target] = load.epoch;
            end
          end
        end
      end

      // Requests answered by the L2 after a delay
      for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
        if (mshr_valid[entry] && !mshr_sent[entry]) begin
          if (mshr_delay[entry] != 0) begin
            mshr_delay[entry]--;
          end else begin
            fill_t beat;
            mshr_sent[entry] = 1;
            mshr_data[entry] = l2_line(mshr_line[entry]);
            beat.idx   = l1_mshr_idx_t'(entry);
            beat.line  = mshr_line[entry];
            beat.kind  = FillData;
            beat.state = ((mshr_req[entry] != ReqGetS) || fill_exclusive) ? MesiE
                       : ((chance() < 50) ? MesiE : MesiS);
            beat.cancel = 1'b0;
            for (int unsigned half = 0; half < BeatsPerLine; half++) begin
              beat.beat = 1'(half);
              beat.data = mshr_data[entry][half*BeatWidth +: BeatWidth];
              fill_queue.push_back(beat);
            end
          end
        end
      end

      // Fill done: answer merged loads, wake a drain
      if (fill_done_valid) begin
        int unsigned entry;
        entry = fill_done.idx;
        if (!mshr_valid[entry] || !mshr_sent[entry]) begin
          fail($sformatf("fill done for idle entry %0d", entry));
        end
        for (int unsigned index = 0; index < mshr_loads[entry].size(); index++) begin
          merged_load_t load;
          ld_rsp_t      answer;
          word_t        fill_word;
          load      = mshr_loads[entry][index];
          fill_word = mshr_data[entry][load.word*WordWidth +: WordWidth];
          answer.id = load.id;
          if (load.tx && (!tx_active || (load.epoch != tx_epoch))) begin
            answer.status = LdAborted;
            answer.data   = '0;
          end else begin
            answer.status = LdOk;
            answer.data   = merge_bytes(fill_word, load.fwd_data, load.fwd_mask);
          end
          answer_queue[load.port].push_back(answer);
        end
        mshr_loads[entry].delete();
        way_line[mshr_line[entry][SetWidth-1:0]][fill_done.way] = mshr_line[entry];
        if (mshr_drain[entry]) begin
          sb_wake <= 1'b1;
          if (verbose) $display("[%0d] wake from entry %0d line %h", cycle, entry, mshr_line[entry]);
        end
        mshr_valid[entry] = 1'b0;
      end
      mshr_publish();
    end
  end

  // Fill beats with random gaps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
      fill       <= '0;
    end else begin
      if (fill_valid && fill_ready) begin
        fill_valid <= 1'b0;
      end
      if ((!fill_valid || fill_ready) && (fill_queue.size() != 0) && (chance() >= stall_pct)) begin
        fill       <= fill_queue.pop_front();
        fill_valid <= 1'b1;
      end
    end
  end

  // MSHR answers with random gaps
  for (genvar port = 0; port < NumLoadPorts; port++) begin : g_answer
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ans_valid[port] <= 1'b0;
        ans[port]       <= '0;
      end else begin
        if (ans_valid[port] && ans_ready[port]) begin
          ans_valid[port] <= 1'b0;
        end
        if ((!ans_valid[port] || ans_ready[port]) && (answer_queue[port].size() != 0)
            && (chance() >= stall_pct)) begin
          ans[port]       <= answer_queue[port].pop_front();
          ans_valid[port] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // L2 model: victims and pushes
  // ===========================================================================

  int unsigned victims_seen;
  int unsigned pushes_seen;
  bit          push_cancel;
  int unsigned push_wait;
  bit          push_pending;
  line_addr_t  push_line;
  bit          push_reject_all;
  bit          push_same_cycle;
  int unsigned pushes_answered_at_once;
  bit          push_force_at_once;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_ready   <= 1'b0;
      push_ready     <= 1'b0;
      push_rsp_valid <= 1'b0;
      push_pending   = 0;
      push_same_cycle = 0;
    end else begin
      victim_ready   <= (chance() >= stall_pct);
      push_ready     <= (chance() >= stall_pct) && !push_force_at_once;
      push_rsp_valid <= 1'b0;

      if (victim_valid && victim_ready) begin
        victims_seen++;
        if (victim.state == MesiM) begin
          if (victim.data != written_line(victim.line)) begin
            fail($sformatf("victim %h carries stale data", victim.line));
          end
          l2_copy[victim.line] = victim.data;
        end
        // An ended epoch is the L2's to ignore; the current one needs a running transaction
        if (victim.read_set && (victim.epoch == tx_epoch) && !tx_active) begin
          fail($sformatf("victim %h read set outside its transaction", victim.line));
        end
      end

      if (push_valid && push_ready) begin
        pushes_seen++;
        if (push.data != committed_line(push.line)) begin
          fail($sformatf("push %h does not carry the committed line", push.line));
        end
        if (push_same_cycle) begin
          // Answered together with the ready of this cycle
          l2_copy[push.line] = committed_line(push.line);
          push_same_cycle = 0;
          pushes_answered_at_once++;
        end else begin
          push_pending = 1;
          push_line    = push.line;
          push_cancel  = push_reject_all;
          push_wait    = $urandom_range(1, push_delay_max);
        end
      end else if (push_valid && !push_pending && (push_delay_max <= 6)
                   && (push_force_at_once || (chance() < 30))) begin
        // Take the push and answer it in one cycle
        push_ready        <= 1'b1;
        push_rsp_valid    <= 1'b1;
        push_rsp.line     <= push.line;
        push_rsp.accepted <= 1'b1;
        push_same_cycle = 1;
      end else if (push_pending) begin
        if (push_wait != 0) begin
          push_wait--;
        end else begin
          push_rsp_valid    <= 1'b1;
          push_rsp.line     <= push_line;
          push_rsp.accepted <= !push_cancel;
          if (!push_cancel) begin
            l2_copy[push_line] = committed_line(push_line);
          end
          push_pending = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Probe driver
  // ===========================================================================

  probe_tag_t probe_tag;
  bit         probe_busy;

  task automatic probe(input line_addr_t line, input probe_action_e action,
                       output probe_look_rsp_t look_answer, output probe_act_rsp_t act_answer,
                       input int unsigned gap = 0);
    line_data_t act_data;
    probe_busy = 1;
    look.tag   <= probe_tag;
    look.line  <= line;
    look_valid <= 1'b1;
    do @(posedge clk); while (!look_ready);
    look_valid <= 1'b0;
    @(posedge clk);
    while (!look_rsp_valid) @(posedge clk);
    look_answer = look_rsp;
    if (look_answer.tag != probe_tag) fail("look answer with the wrong tag");
    repeat (gap) @(posedge clk);
    // A conflict aborts the transaction before the action, as the snoop handler would
    if (tx_active && (look_answer.write_set
                      || (look_answer.read_set && (action == ProbeInv)))) begin
      abort_request = 1;
      while (tx_active) @(posedge clk);
    end
    act.tag         <= probe_tag;
    act.lock        <= look_answer.lock;
    act.line        <= line;
    act.way         <= look_answer.way;
    act.action      <= action;
    act.read_data   <= 1'b1;
    act.cancel_fill <= 1'b0;
    act_valid     <= 1'b1;
    do @(posedge clk); while (!act_ready);
    act_valid <= 1'b0;
    @(posedge clk);
    while (!act_rsp_valid) @(posedge clk);
    act_answer = act_rsp;
    if (act_answer.tag != probe_tag) fail("act answer with the wrong tag");
    act_data = '0;
    if (act_answer.dirty) begin
      @(posedge clk);
      act_data = {act_beat, act_answer.data};
    end
    probe_tag = probe_tag + 1'b1;

    // What the L2 does with the answer
    if (act_answer.dirty) begin
      if (act_data != written_line(line)) begin
        fail($sformatf("probe of %h returned stale data", line));
      end
      l2_copy[line] = act_data;
    end
    if (push_pending && (push_line == line) && (action != ProbeNone)) begin
      push_cancel = 1;
    end
    probe_busy = 0;
  endtask

  function automatic bit line_in_flight(line_addr_t line);
    for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
      if (mshr_valid[entry] && (mshr_line[entry] == line)) return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Core load driver and checker
  // ===========================================================================

  typedef struct {
    word_addr_t  addr;
    logic        tx;
    logic        tx_live;
    epoch_t      epoch;
    int unsigned version;
  } pending_load_t;

  typedef struct {
    word_addr_t addr;
    logic       tx;
  } load_cmd_t;

  load_cmd_t     load_queue[NumLoadPorts][$];
  bit            id_busy[NumLoadPorts][NumIds];
  pending_load_t pending[NumLoadPorts][NumIds];
  int unsigned   loads_sent;
  int unsigned   loads_done;
  int unsigned   loads_aborted;
  longint unsigned first_accept;
  longint unsigned last_answer;
  word_t         last_data[NumLoadPorts];
  ld_status_e    last_status[NumLoadPorts];

  load_id_t      next_id[NumLoadPorts];

  for (genvar port = 0; port < NumLoadPorts; port++) begin : g_core

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ld_valid[port] <= 1'b0;
        next_id[port] = '0;
        for (int unsigned id = 0; id < NumIds; id++) id_busy[port][id] = 0;
      end else begin
        // Answers
        if (ld_rsp_valid[port]) begin
          load_id_t id;
          id = ld_rsp[port].id;
          if (!id_busy[port][id]) begin
            fail($sformatf("port %0d answer for idle ID %0d", port, id));
          end else begin
            pending_load_t load;
            bit            seen;
            load = pending[port][id];
            if (ld_rsp[port].status == LdAborted) begin
              loads_aborted++;
              if (!load.tx || (load.tx_live && (load.epoch == tx_epoch) && tx_active
                               && !gang_abort_pulse && !gang_commit_pulse)) begin
                fail($sformatf("port %0d load %h answered LdAborted", port, load.addr));
              end
              if (ld_rsp[port].data != '0) fail("LdAborted with data");
            end else begin
              if (load.tx && !load.tx_live) begin
                fail($sformatf("port %0d tx load %h outside a transaction answered", port,
                               load.addr));
              end
              seen = 0;
              for (int unsigned version = load.version; version < history[load.addr].size();
                   version++) begin
                if (history[load.addr][version] == ld_rsp[port].data) seen = 1;
              end
              if (!seen) begin
                fail($sformatf("port %0d load %h returned %h, expected %h", port, load.addr,
                               ld_rsp[port].data, history[load.addr][load.version]));
              end
            end
            last_data[port]   = ld_rsp[port].data;
            last_status[port] = ld_rsp[port].status;
            id_busy[port][id] = 0;
            loads_done++;
            last_answer = cycle;
          end
        end

        // Acceptance
        if (ld_valid[port] && ld_ready[port]) begin
          pending_load_t load;
          load.addr    = ld_req[port].addr;
          load.tx      = ld_req[port].tx;
          load.tx_live = ld_req[port].tx && tx_active;
          load.epoch   = tx_epoch;
          void'(history_last(load.addr));
          load.version = history[load.addr].size() - 1;
          pending[port][ld_req[port].id] = load;
          id_busy[port][ld_req[port].id] = 1;
          ld_valid[port] <= 1'b0;
          if (loads_sent == 0) first_accept = cycle;
          loads_sent++;
        end

        // Next request, held until accepted
        if ((!ld_valid[port] || ld_ready[port]) && (load_queue[port].size() != 0)
            && !id_busy[port][next_id[port]] && (chance() >= stall_pct)) begin
          load_cmd_t command;
          command = load_queue[port].pop_front();
          ld_req[port].addr <= command.addr;
          ld_req[port].tx   <= command.tx;
          ld_req[port].id   <= next_id[port];
          ld_valid[port]    <= 1'b1;
          next_id[port] = next_id[port] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Event cycles for the ordering checks
  // ===========================================================================

  longint unsigned look_fire_cycle;
  longint unsigned act_fire_cycle;
  longint unsigned drain_done_cycle[SbEntries];
  longint unsigned answer_cycle[NumLoadPorts][NumIds];
  longint unsigned accept_cycle[NumLoadPorts][NumIds];

  always @(posedge clk) begin
    if (look_valid && look_ready) look_fire_cycle = cycle;
    if (act_valid && act_ready) act_fire_cycle = cycle;
    if (drain_rsp_valid && (drain_rsp.status == DrainDone)) begin
      drain_done_cycle[drain_rsp.ptr[3:0]] = cycle;
    end
    if (merge_valid) drain_done_cycle[merge_ptr[3:0]] = cycle;
    for (int unsigned port = 0; port < NumLoadPorts; port++) begin
      if (ld_rsp_valid[port]) answer_cycle[port][ld_rsp[port].id] = cycle;
      if (ld_valid[port] && ld_ready[port]) accept_cycle[port][ld_req[port].id] = cycle;
    end
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic load(int unsigned port, word_addr_t addr, logic tx = 1'b0);
    load_cmd_t command;
    command.addr = addr;
    command.tx   = tx;
    load_queue[port].push_back(command);
  endtask

  task automatic store(word_addr_t addr, word_t data, byte_mask_t mask = '1, logic tx = 1'b0);
    sb_entry_t entry;
    entry.addr  = addr;
    entry.mask  = mask;
    entry.data  = data;
    entry.tx    = tx;
    entry.epoch = '0;
    entry.done  = 0;
    entry.dead  = 0;
    entry.sent  = 0;
    store_queue.push_back(entry);
  endtask

  function automatic bit busy();
    bit result;
    result = (store_queue.size() != 0) || (sb_head != sb_tail) || (fill_queue.size() != 0)
             || fill_valid || push_pending || victim_valid || push_valid;
    for (int unsigned port = 0; port < NumLoadPorts; port++) begin
      result |= (load_queue[port].size() != 0) || ld_valid[port] || ans_valid[port]
                || (answer_queue[port].size() != 0);
      for (int unsigned id = 0; id < NumIds; id++) result |= id_busy[port][id];
    end
    for (int unsigned entry = 0; entry < L1MshrEntries; entry++) result |= mshr_valid[entry];
    return result;
  endfunction

  task automatic settle();
    do @(posedge clk); while (busy());
    repeat (4) @(posedge clk);
  endtask

  // Line state of a resident line, found through the drain tag copy
  function automatic int find_way(line_addr_t line);
    for (int unsigned way = 0; way < L1Ways; way++) begin
      if ((u_dut.u_state.state_q[line[SetWidth-1:0]][way] != MesiI)
          && (way_line[line[SetWidth-1:0]][way] == line)) begin
        return way;
      end
    end
    return -1;
  endfunction

  function automatic mesi_e line_state(line_addr_t line);
    int way;
    way = find_way(line);
    return (way < 0) ? MesiI : u_dut.u_state.state_q[line[SetWidth-1:0]][way];
  endfunction

  function automatic bit line_read_set(line_addr_t line);
    int way;
    way = find_way(line);
    return (way >= 0) && u_dut.u_state.read_set_q[line[SetWidth-1:0]][way];
  endfunction

  function automatic bit line_write_set(line_addr_t line);
    int way;
    way = find_way(line);
    return (way >= 0) && u_dut.u_state.write_set_q[line[SetWidth-1:0]][way];
  endfunction

  task automatic expect_state(line_addr_t line, mesi_e state, string what);
    if (line_state(line) != state) begin
      fail($sformatf("%s: line %h in %s, expected %s", what, line, line_state(line).name(),
                     state.name()));
    end
  endtask

  task automatic do_reset(int unsigned cycles);
    while (probe_busy) @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_memory();
    store_queue.delete();
    for (int unsigned port = 0; port < NumLoadPorts; port++) load_queue[port].delete();
    loads_sent = 0;
    loads_done = 0;
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Loads, misses, fills, hits, stores and forwarding on a few lines
  task automatic test_basic();
    line_addr_t line;
    line = pool_line(0);
    load(0, {line, 3'd1});
    settle();
    if (find_way(line) < 0) fail("first miss not installed");
    load(0, {line, 3'd2});
    load(1, {line, 3'd5});
    settle();

    // Hit latency with empty queues
    for (int unsigned port = 0; port < NumLoadPorts; port++) begin
      load_id_t id;
      id = next_id[port];
      load(port, {line, 3'(port + 3)});
      settle();
      if (answer_cycle[port][id] - accept_cycle[port][id] != 2) begin
        fail($sformatf("port %0d hit answered %0d cycles after acceptance", port,
                       answer_cycle[port][id] - accept_cycle[port][id]));
      end
    end

    store({line, 3'd2}, 64'h1111_2222_3333_4444);
    load(1, {line, 3'd2});
    settle();
    expect_state(line, MesiM, "store hit");

    // Forwarding from a store still in the buffer
    store({pool_line(1), 3'd0}, 64'hdead_beef_0000_0001, 8'h0f);
    load(0, {pool_line(1), 3'd0});
    settle();
    if (last_data[0] != merge_bytes(init_word({pool_line(1), 3'd0}), 64'hdead_beef_0000_0001,
                                    8'h0f)) begin
      fail("forwarded load value");
    end

    // Store to a shared line goes through an upgrade
    for (int unsigned index = 2; index < 8; index++) begin
      load(index % 2, pool_word(index, index));
    end
    settle();
    for (int unsigned index = 2; index < 8; index++) begin
      store(pool_word(index, 0), 64'(index) << 8);
    end
    settle();
    for (int unsigned index = 2; index < 8; index++) begin
      expect_state(pool_line(index), MesiM, "upgrade or write");
    end
  endtask

  // Random loads and stores with probes, commits and aborts
  task automatic test_random();
    int unsigned ops_done;
    ops_done = 0;
    while (ops_done < num_ops) begin
      @(posedge clk);
      if (reset_at != 0 && cycle == reset_at) begin
        do_reset(3);
        repeat (2) @(posedge clk);
      end
      if (load_queue[0].size() < 4 && chance() < 60) begin
        load(0, pool_word($urandom, $urandom), chance() < tx_pct);
        ops_done++;
      end
      if (load_queue[1].size() < 4 && chance() < 60) begin
        load(1, pool_word($urandom, $urandom), chance() < tx_pct);
        ops_done++;
      end
      if (store_queue.size() < 2 && chance() < store_pct) begin
        store(pool_word($urandom, $urandom), {$urandom, $urandom}, byte_mask_t'($urandom | 1),
              tx_active && (chance() < tx_store_pct));
        ops_done++;
      end
      if (chance() < 2) begin
        if (!tx_active) begin
          begin_request = 1;
        end else if (chance() < 70) begin
          commit_request = 1;
        end else begin
          abort_request = 1;
        end
      end
    end
    settle();
  endtask

  task automatic test_probe_random();
    fork
      test_random();
      begin
        probe_look_rsp_t look_answer;
        probe_act_rsp_t  act_answer;
        repeat (num_ops * 2) begin
          line_addr_t line;
          repeat ($urandom_range(5, 40)) @(posedge clk);
          line = pool_line($urandom);
          if (!line_in_flight(line)) begin
            probe(line, probe_action_e'($urandom_range(2)), look_answer, act_answer,
                  $urandom_range(3));
          end
        end
      end
    join_any
    disable fork;
    look_valid <= 1'b0;
    act_valid  <= 1'b0;
    settle();
  endtask

  // 4,096 hits to resident lines, half transactional, both ports
  task automatic test_throughput();
    int unsigned     lines;
    real             rate;
    longint unsigned cycles;
    stall_pct = 0;
    lines = L1Sets * 4;
    for (int unsigned index = 0; index < lines; index++) begin
      load(index % 2, pool_word(index, 0));
    end
    settle();
    for (int unsigned index = 0; index < lines; index++) begin
      if (find_way(pool_line(index)) < 0) fail("warm line not resident");
    end
    begin_request = 1;
    repeat (2) @(posedge clk);
    loads_sent = 0;
    loads_done = 0;
    for (int unsigned index = 0; index < 4096; index++) begin
      load(index % 2, pool_word($urandom_range(lines - 1), $urandom), index[1]);
    end
    wait (loads_done == 4096);
    cycles = last_answer - first_accept + 1;
    rate   = 4096.0 / real'(cycles);
    $display("load throughput: %0d loads in %0d cycles, %.3f loads per cycle", 4096, cycles,
             rate);
    if (rate < MinLoadRate) fail($sformatf("load throughput %.3f below %.1f", rate, MinLoadRate));
    commit_request = 1;
    settle();
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  task automatic wait_active(bit active);
    while (tx_active != active) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic start_tx();
    begin_request = 1;
    wait_active(1);
  endtask

  task automatic end_tx(bit commit);
    if (!tx_active) return;
    if (commit) commit_request = 1;
    else abort_request = 1;
    wait_active(0);
  endtask

  task automatic expect_load(int unsigned port, word_addr_t addr, word_t value, string what,
                             logic tx = 1'b0);
    load(port, addr, tx);
    settle();
    if ((last_status[port] != LdOk) || (last_data[port] != value)) begin
      fail($sformatf("%s: load %h gave %h (%s), expected %h", what, addr, last_data[port],
                     last_status[port].name(), value));
    end
  endtask

  // Clean-copy push before the first transactional write, then abort and commit
  task automatic test_push();
    line_addr_t first;
    line_addr_t second;
    word_t      committed;
    probe_look_rsp_t look_answer;
    probe_act_rsp_t  act_answer;
    first  = pool_line(0);
    second = pool_line(1);

    store({first, 3'd0}, 64'h0123_4567_89ab_cdef);
    settle();
    expect_state(first, MesiM, "non-transactional store");

    start_tx();
    push_force_at_once = 1;
    store({first, 3'd1}, 64'hface_0000_0000_0001, '1, 1'b1);
    settle();
    push_force_at_once = 0;
    if (pushes_seen != 1) fail($sformatf("%0d pushes, expected 1", pushes_seen));
    if (pushes_answered_at_once != 1) fail("push not answered in the cycle it was taken");
    if (!line_write_set(first)) fail("transactional store did not set W");
    expect_state(first, MesiM, "transactional store");
    if (l2_line(first) != committed_line(first)) fail("L2 copy after push");

    // A non-transactional store into the W line joins the transaction
    store({first, 3'd2}, 64'hface_0000_0000_0002);
    settle();
    expect_load(1, {first, 3'd1}, 64'hface_0000_0000_0001, "own speculative word", 1'b1);
    if (pushes_seen != 1) fail("second push for a W line");

    end_tx(0);
    expect_state(first, MesiI, "abort of a W line");
    expect_load(0, {first, 3'd0}, 64'h0123_4567_89ab_cdef, "committed word after abort");
    expect_load(0, {first, 3'd1}, init_word({first, 3'd1}), "discarded store");
    expect_load(1, {first, 3'd2}, init_word({first, 3'd2}), "discarded joined store");

    // A probe cancels a pending push; the store then upgrades and writes
    store({second, 3'd4}, 64'h5555_0000_0000_0004);
    settle();
    push_delay_max = 40;
    start_tx();
    committed = 64'h7777_0000_0000_0005;
    store({second, 3'd5}, committed, '1, 1'b1);
    wait (push_pending);
    probe(second, ProbeDowngrade, look_answer, act_answer);
    if (!act_answer.dirty) fail("downgrade of an M line returned no data");
    settle();
    push_delay_max = 6;
    if (!line_write_set(second)) fail("store after a cancelled push did not set W");
    end_tx(1);
    expect_load(0, {second, 3'd5}, committed, "committed store after cancelled push");
    expect_load(1, {second, 3'd4}, 64'h5555_0000_0000_0004, "older store kept");
  endtask

  // A probe meeting transactional loads of its line in flight
  task automatic test_probe_load();
    line_addr_t      line;
    probe_look_rsp_t look_answer;
    probe_act_rsp_t  act_answer;
    load_id_t        id;
    line = pool_line(2);
    for (int unsigned offset = 0; offset < 8; offset++) begin
      load(0, {line, 3'd3});
      settle();
      start_tx();
      id = next_id[0];
      load(0, {line, 3'(offset)}, 1'b1);
      while (!(ld_valid[0] && ld_ready[0])) @(posedge clk);
      repeat (offset / 2) @(posedge clk);
      probe(line, (offset % 2) ? ProbeInv : ProbeNone, look_answer, act_answer);
      settle();
      if (!look_answer.read_set && (answer_cycle[0][id] <= act_fire_cycle)) begin
        fail($sformatf("offset %0d: load answered inside the probe without R", offset));
      end
      if ((answer_cycle[0][id] > look_fire_cycle + 1) && (answer_cycle[0][id] <= act_fire_cycle))
      begin
        fail($sformatf("offset %0d: load of a locked line answered", offset));
      end
      end_tx(1);
    end
  endtask

  // A drain meeting a probe look of its line, look issued at every offset
  task automatic test_probe_drain();
    line_addr_t      line;
    probe_look_rsp_t look_answer;
    probe_act_rsp_t  act_answer;
    sb_ptr_t         ptr;
    word_t           value;
    int unsigned     saw_written;
    int unsigned     saw_clean;
    saw_written    = 0;
    saw_clean      = 0;
    fill_exclusive = 1;
    for (int unsigned offset = 0; offset < 10; offset++) begin
      line = pool_line(3 + 4 * offset);
      load(1, {line, 3'd0});
      settle();
      expect_state(line, MesiE, "exclusive fill");
      value = {32'(offset), 32'hc0de_0000};
      drain_done_cycle[sb_tail[3:0]] = '1;
      ptr = sb_tail;
      store({line, 3'(offset % 8)}, value);
      repeat (offset) @(posedge clk);
      probe(line, (offset % 3 == 2) ? ProbeNone : ((offset % 3) ? ProbeDowngrade : ProbeInv),
            look_answer, act_answer, 2);
      if ((look_answer.state == MesiM) != (drain_done_cycle[ptr[3:0]] <= look_fire_cycle + 1)) begin
        fail($sformatf("offset %0d: look saw %s, store done at %0d, look at %0d", offset,
                       look_answer.state.name(), drain_done_cycle[ptr[3:0]], look_fire_cycle));
      end
      if ((drain_done_cycle[ptr[3:0]] > look_fire_cycle + 1)
          && (drain_done_cycle[ptr[3:0]] <= act_fire_cycle)) begin
        fail($sformatf("offset %0d: store written into a locked line", offset));
      end
      if (look_answer.state == MesiM) saw_written++;
      else saw_clean++;
      if (verbose) begin
        $display("offset %0d: look at %0d saw %s, store done at %0d", offset, look_fire_cycle,
                 look_answer.state.name(), drain_done_cycle[ptr[3:0]]);
      end
      settle();
      expect_load(0, {line, 3'(offset % 8)}, value, "store after probe");
    end
    fill_exclusive = 0;
    if ((saw_written == 0) || (saw_clean == 0)) begin
      fail($sformatf("looks saw the store %0d times and missed it %0d times", saw_written,
                     saw_clean));
    end
  endtask

  // A drain miss of a transactional store, later stores squashed, then an abort drops it
  task automatic test_squash_abort();
    line_addr_t tx_line;
    line_addr_t plain_line;
    tx_line    = pool_line(9);
    plain_line = pool_line(10);
    load(0, {plain_line, 3'd0});
    settle();
    fill_delay_min = 40;
    start_tx();
    store({tx_line, 3'd1}, 64'h1111, '1, 1'b1);
    for (int unsigned index = 0; index < 4; index++) begin
      store({plain_line, 3'(index)}, 64'(index) + 64'h7000);
    end
    repeat (20) @(posedge clk);
    if (!u_dut.u_drain.squash_q) fail("later stores not held behind the drain miss");
    end_tx(0);
    fill_delay_min = 2;
    settle();
    if (u_dut.u_drain.squash_q) fail("squash held after its store was dropped");
    for (int unsigned index = 0; index < 4; index++) begin
      expect_load(index % 2, {plain_line, 3'(index)}, 64'(index) + 64'h7000, "store after drop");
    end
    expect_load(0, {tx_line, 3'd1}, init_word({tx_line, 3'd1}), "dropped store");
  endtask

  // A look of a line whose fill is on its way goes ahead, and the install waits
  // for the act that frees the line
  task automatic test_probe_fill();
    line_addr_t      line;
    probe_look_rsp_t look_answer;
    probe_act_rsp_t  act_answer;
    longint unsigned installed;
    l1_mshr_idx_t    idx;
    for (int unsigned round = 0; round < 6; round++) begin
      line = pool_line(11 + 4 * round);
      load(round % 2, {line, 3'(round)});
      while (!(fill_valid && fill_ready && (fill.line == line) && (fill.beat == 1'(round % 2))))
        @(posedge clk);
      idx       = fill.idx;
      installed = 0;
      fork
        begin
          probe(line, ProbeInv, look_answer, act_answer);
        end
        begin
          do @(posedge clk); while (!(fill_done_valid && (fill_done.idx == idx)));
          installed = cycle;
        end
      join
      settle();
      if (look_answer.hit) begin
        expect_state(line, MesiI, "line invalidated by the probe");
      end else begin
        if (installed <= act_fire_cycle) fail($sformatf("round %0d: install under the lock", round));
        if (find_way(line) < 0) fail($sformatf("round %0d: fill not installed", round));
      end
    end
  endtask

  // Every way of a set in the write set: capacity until the abort
  task automatic test_capacity();
    line_addr_t victim_line;
    load_id_t   id;
    start_tx();
    for (int unsigned way = 0; way < L1Ways; way++) begin
      store({pool_line(4 * way), 3'd1}, 64'(way) + 64'hcafe_0000, '1, 1'b1);
    end
    settle();
    for (int unsigned way = 0; way < L1Ways; way++) begin
      if (!line_write_set(pool_line(4 * way))) fail($sformatf("way %0d line not in W", way));
    end
    victim_line = pool_line(4 * L1Ways);
    id = next_id[0];
    load(0, {victim_line, 3'd2});
    repeat (60) @(posedge clk);
    if (!capacity) fail("capacity not signalled");
    if (!id_busy[0][id]) fail("load answered while its set is full of W lines");
    end_tx(0);
    repeat (2) @(posedge clk);
    if (capacity) fail("capacity held after the abort");
    settle();
    if (last_data[0] != init_word({victim_line, 3'd2})) fail("load after capacity abort");
    for (int unsigned way = 0; way < L1Ways; way++) begin
      expect_state(pool_line(4 * way), MesiI, "W line after abort");
    end
    expect_load(1, {pool_line(0), 3'd1}, init_word({pool_line(0), 3'd1}), "discarded W line");
  endtask

  // Read set from hits and fills, write set, commit and abort gang operations
  task automatic test_gang();
    line_addr_t hit_line;
    line_addr_t miss_line;
    line_addr_t plain_line;
    hit_line   = pool_line(5);
    miss_line  = pool_line(6);
    plain_line = pool_line(7);
    load(0, {hit_line, 3'd0});
    load(1, {plain_line, 3'd0});
    settle();

    start_tx();
    load(0, {hit_line, 3'd1}, 1'b1);
    load(1, {miss_line, 3'd2}, 1'b1);
    load(0, {plain_line, 3'd3});
    settle();
    if (!line_read_set(hit_line)) fail("transactional hit did not set R");
    if (!line_read_set(miss_line)) fail("transactional miss did not set R at install");
    if (line_read_set(plain_line)) fail("non-transactional load set R");
    store({hit_line, 3'd4}, 64'h0bad_f00d_0000_0004, '1, 1'b1);
    settle();
    if (!line_write_set(hit_line)) fail("transactional store did not set W");
    end_tx(1);
    if (line_read_set(hit_line) || line_read_set(miss_line) || line_write_set(hit_line)) begin
      fail("commit left R or W set");
    end
    expect_state(hit_line, MesiM, "committed W line");
    expect_load(1, {hit_line, 3'd4}, 64'h0bad_f00d_0000_0004, "committed store");

    // A transactional load outside a transaction and a dropped store
    load(0, {hit_line, 3'd4}, 1'b1);
    settle();
    if (last_status[0] != LdAborted) fail("transactional load outside a transaction");
    store({hit_line, 3'd5}, 64'h1, '1, 1'b1);
    settle();
    expect_load(0, {hit_line, 3'd5}, init_word({hit_line, 3'd5}), "dropped store");

    start_tx();
    load(0, {miss_line, 3'd0}, 1'b1);
    store({miss_line, 3'd0}, 64'h2, '1, 1'b1);
    settle();
    end_tx(0);
    if (line_read_set(miss_line) || line_write_set(miss_line)) fail("abort left R or W set");
    expect_state(miss_line, MesiI, "aborted W line");
    expect_load(1, {miss_line, 3'd0}, init_word({miss_line, 3'd0}), "aborted store");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  always @(posedge clk) begin
    if (verbose) begin
      for (int unsigned port = 0; port < NumLoadPorts; port++) begin
        if (ld_valid[port] && ld_ready[port])
          $display("[%0d] ld%0d accept %h id %0d tail %0d head %0d", cycle, port, ld_req[port].addr,
                   ld_req[port].id, sb_tail, sb_head);
        if (fwd_valid[port])
          $display("[%0d] fwd%0d %h tail %0d no_older %0d", cycle, port, fwd_req[port].addr,
                   fwd_req[port].tail, fwd_req[port].no_older);
        if (miss_valid[port])
          $display("[%0d] miss%0d %h ack %0d fwd %h/%h", cycle, port, miss[port].line,
                   miss_ack[port], miss[port].fwd_data, miss[port].fwd_mask);
        if (ld_rsp_valid[port])
          $display("[%0d] rsp%0d id %0d %h %s", cycle, port, ld_rsp[port].id, ld_rsp[port].data,
                   ld_rsp[port].status.name());
      end
      if (gang_commit_pulse || gang_abort_pulse)
        $display("[%0d] gang %s", cycle, gang_abort_pulse ? "abort" : "commit");
      if (drain_valid && drain_ready)
        $display("[%0d] drain %h ptr %0d tx %0d data %h mask %h", cycle, drain.addr, drain.ptr,
                 drain.tx, drain.data, drain.mask);
      if (drain_rsp_valid)
        $display("[%0d] drain rsp ptr %0d %s", cycle, drain_rsp.ptr, drain_rsp.status.name());
      if (miss_valid[2])
        $display("[%0d] drain miss %h ack %0d", cycle, miss[2].line, miss_ack[2]);
      if (fill_valid && fill_ready)
        $display("[%0d] fill idx %0d beat %0d %h", cycle, fill.idx, fill.beat, fill.line);
      if (fill_done_valid)
        $display("[%0d] fill done idx %0d way %0d", cycle, fill_done.idx, fill_done.way);
    end
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired after %0d cycles", cycle);
    end
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 3000;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 20;
    if (!$value$plusargs("lines=%d", pool_lines)) pool_lines = 24;
    if (!$value$plusargs("tx=%d", tx_pct)) tx_pct = 50;
    if (!$value$plusargs("stores=%d", store_pct)) store_pct = 30;
    if (!$value$plusargs("tx_stores=%d", tx_store_pct)) tx_store_pct = 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    push_delay_max = 6;
    fill_exclusive = 0;
    fill_delay_min = 2;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));

    for (int unsigned index = 0; index < MaxPoolLines; index++) begin
      pool[index] = {36'(index / L1Sets) + 36'h1000, 6'(0)} | line_addr_t'(index % L1Sets);
    end

    cycle         = 0;
    errors        = 0;
    probe_tag     = '0;
    probe_busy    = 0;
    look_valid    = 1'b0;
    act_valid     = 1'b0;
    look          = '0;
    act           = '0;
    push_rsp      = '0;
    ld_req        = '0;
    begin_request = 0;
    commit_request = 0;
    abort_request = 0;
    push_reject_all = 0;
    push_force_at_once = 0;
    init_done     = 1'b0;
    rst_n         = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    init_done <= 1'b1;
    @(posedge clk);

    case (test_name)
      "basic":        test_basic();
      "random":       test_random();
      "probe_random": test_probe_random();
      "throughput":   test_throughput();
      "push":         test_push();
      "probe_load":   test_probe_load();
      "probe_drain":  test_probe_drain();
      "capacity":     test_capacity();
      "squash_abort": test_squash_abort();
      "probe_fill":   test_probe_fill();
      "gang":         test_gang();
      default:        fail($sformatf("unknown test %s", test_name));
    endcase

    $display("loads %0d (aborted %0d), drains %0d (%0d by a fill), retries %0d, victims %0d, pushes %0d (%0d answered at once)",
             loads_done, loads_aborted, sb_drained, sb_merged, sb_squashed, victims_seen,
             pushes_seen, pushes_answered_at_once);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

endmodule
