// =============================================================================
// tb_l1_sb.sv : L1 pipeline and store buffer against miss and L2 models
// =============================================================================

module tb_l1_sb;
  import bft_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned L1Sets       = L1SetsTb;
  localparam int unsigned SetWidth     = $clog2(L1Sets);
  localparam int unsigned NumIds       = 1 << LoadIdWidth;
  localparam int unsigned MaxPoolLines = 64;
  localparam int unsigned SettleWindow = 3;
  localparam longint unsigned Watchdog = 400000;
  localparam real         MinLoadRate  = 1.9;

  string       test_name;
  int unsigned seed;
  int unsigned num_ops;
  int unsigned stall_pct;
  int unsigned pool_lines;
  int unsigned tx_pct;
  int unsigned store_pct;
  int unsigned tx_store_pct;
  int unsigned probe_gap;
  int unsigned commit_pct;
  int unsigned reset_at;
  bit          verbose;
  bit          fill_exclusive;
  bit          fill_shared;
  int unsigned fill_delay_min;
  int unsigned push_delay_max;
  int unsigned push_delay_min = 1;

  longint unsigned cycle;
  int unsigned     errors;

  // ===========================================================================
  // Units under test
  // ===========================================================================

  logic                                clk;
  logic                                rst_n;
  logic                                init_done;
  tx_state_t                           tx_state;
  gang_t                               gang;

  logic            [NumLoadPorts-1:0]  ld_valid;
  logic            [NumLoadPorts-1:0]  ld_ready;
  ld_req_t         [NumLoadPorts-1:0]  ld_req;
  logic            [NumLoadPorts-1:0]  ld_rsp_valid;
  ld_rsp_t         [NumLoadPorts-1:0]  ld_rsp;

  logic                                st_valid;
  logic                                st_ready;
  st_req_t                             st_req;

  logic            [NumLoadPorts-1:0]  fwd_valid;
  fwd_req_t        [NumLoadPorts-1:0]  fwd_req;
  fwd_rsp_t        [NumLoadPorts-1:0]  fwd_rsp;
  sb_ptr_t                             sb_tail;
  sb_ptr_t                             sb_head;

  logic                                drain_valid;
  logic                                drain_ready;
  drain_req_t                          drain;
  logic                                drain_rsp_valid;
  drain_rsp_t                          drain_rsp;
  logic                                merge_valid;
  sb_ptr_t                             merge_ptr;
  logic                                sb_wake;

  logic                                own_valid;
  logic                                own_ready;
  own_req_t                            own;
  logic                                own_done_valid;
  line_addr_t                          own_done;
  logic                                sb_tx_empty;
  logic                                sb_own_pending;
  logic                                sb_dropped;

  logic            [2:0]               miss_valid;
  miss_t           [2:0]               miss;
  logic            [2:0]               miss_ack;

  logic            [NumLoadPorts-1:0]  ans_valid;
  logic            [NumLoadPorts-1:0]  ans_ready;
  ld_rsp_t         [NumLoadPorts-1:0]  ans;

  logic                                fill_valid;
  logic                                fill_ready;
  fill_t                               fill;
  logic            [L1MshrEntries-1:0] tx_read;
  logic                                fill_done_valid;
  fill_done_t                          fill_done;

  logic                                victim_valid;
  logic                                victim_ready;
  victim_t                             victim;

  logic                                push_valid;
  logic                                push_ready;
  push_t                               push;
  logic                                push_rsp_valid;
  push_rsp_t                           push_rsp;

  logic                                look_valid;
  logic                                look_ready;
  probe_look_t                         look;
  logic                                look_rsp_valid;
  probe_look_rsp_t                     look_rsp;
  logic                                act_valid;
  logic                                act_ready;
  probe_act_t                          act;
  logic                                act_rsp_valid;
  probe_act_rsp_t                      act_rsp;
  beat_t                               act_beat;

  logic                                capacity;

  bft_l1_pipe #(
    .L1Sets (L1Sets)
  ) u_pipe (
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

  bft_store_buffer u_sb (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .init_done_i             (init_done),
    .tx_state_i              (tx_state),
    .ac_gang_i               (gang),
    // Aborts here come as gang pulses only, with no command window
    .cp_sb_window_i          (1'b0),
    .core_sb_st_valid_i      (st_valid),
    .sb_core_st_ready_o      (st_ready),
    .core_sb_st_i            (st_req),
    .l1_sb_fwd_valid_i       (fwd_valid),
    .l1_sb_fwd_i             (fwd_req),
    .sb_l1_fwd_o             (fwd_rsp),
    .sb_l1_tail_o            (sb_tail),
    .sb_l1_head_o            (sb_head),
    .sb_l1_drain_valid_o     (drain_valid),
    .l1_sb_drain_ready_i     (drain_ready),
    .sb_l1_drain_o           (drain),
    .l1_sb_drain_rsp_valid_i (drain_rsp_valid),
    .l1_sb_drain_rsp_i       (drain_rsp),
    .l1m_sb_wake_i           (sb_wake),
    .l1_sb_merge_valid_i     (merge_valid),
    .l1_sb_merge_ptr_i       (merge_ptr),
    .sb_l2_own_valid_o       (own_valid),
    .l2_sb_own_ready_i       (own_ready),
    .sb_l2_own_o             (own),
    .l2_sb_own_done_valid_i  (own_done_valid),
    .l2_sb_own_done_i        (own_done),
    .sb_ac_tx_empty_o        (sb_tx_empty),
    .sb_ac_own_pending_o     (sb_own_pending),
    .sb_apb_dropped_o        (sb_dropped)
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

  function automatic int unsigned set_of(line_addr_t line);
    return 32'(line[SetWidth-1:0]);
  endfunction

  // Pool of lines, entry k in set k mod L1Sets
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

  // One value of a word in program order, with the cycle it became the newest
  typedef struct {
    word_t  value;
    longint since;
  } version_t;

  version_t   history[word_addr_t][$];
  // Word values written into the L1 (drain answered DrainDone)
  word_t      written[word_addr_t];
  // Speculative words of the running transaction
  word_t      spec[word_addr_t];
  // Words given a value by a store of the running transaction
  bit         tx_word[word_addr_t];
  // L2 copy of every line the L1 does not own dirty
  line_data_t l2_copy[line_addr_t];

  function automatic void history_init(word_addr_t addr);
    version_t first;
    if (!history.exists(addr)) begin
      first.value = init_word(addr);
      first.since = -1;
      history[addr].push_back(first);
    end
  endfunction

  function automatic void history_push(word_addr_t addr, word_t value);
    version_t next;
    history_init(addr);
    next.value = value;
    next.since = longint'(cycle);
    history[addr].push_back(next);
  endfunction

  function automatic word_t history_last(word_addr_t addr);
    history_init(addr);
    return history[addr][$].value;
  endfunction

  // Oldest version a load accepted in cycle accepted may return
  function automatic int unsigned history_index(word_addr_t addr, longint accepted);
    int unsigned index;
    history_init(addr);
    index = 0;
    for (int unsigned version = 0; version < history[addr].size(); version++) begin
      if (history[addr][version].since < accepted) index = version;
    end
    return index;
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

  // ===========================================================================
  // L1 contents model
  // ===========================================================================

  typedef struct {
    bit         valid;
    line_addr_t line;
    mesi_e      state;
    bit         read_set;
    bit         write_set;
    bit         leaving;
  } model_way_t;

  function automatic model_way_t empty_way();
    model_way_t way;
    way.valid     = 0;
    way.line      = '0;
    way.state     = MesiI;
    way.read_set  = 0;
    way.write_set = 0;
    way.leaving   = 0;
    return way;
  endfunction

  model_way_t l1_model[L1Sets][L1Ways];
  longint     set_changed[L1Sets];
  longint     line_installed[line_addr_t];

  function automatic void model_touch(line_addr_t line);
    set_changed[set_of(line)] = longint'(cycle);
  endfunction

  function automatic int model_find(line_addr_t line);
    for (int unsigned way = 0; way < L1Ways; way++) begin
      if (l1_model[set_of(line)][way].valid && (l1_model[set_of(line)][way].line == line)) begin
        return way;
      end
    end
    return -1;
  endfunction

  function automatic mesi_e model_state(line_addr_t line);
    int way;
    way = model_find(line);
    return (way < 0) ? MesiI : l1_model[set_of(line)][way].state;
  endfunction

  function automatic bit model_read_set(line_addr_t line);
    int way;
    way = model_find(line);
    return (way >= 0) && l1_model[set_of(line)][way].read_set;
  endfunction

  function automatic bit model_write_set(line_addr_t line);
    int way;
    way = model_find(line);
    return (way >= 0) && l1_model[set_of(line)][way].write_set;
  endfunction

  function automatic void model_clear();
    for (int unsigned set = 0; set < L1Sets; set++) begin
      set_changed[set] = longint'(cycle);
      for (int unsigned way = 0; way < L1Ways; way++) begin
        l1_model[set][way] = empty_way();
      end
    end
  endfunction

  function automatic bit set_settled(int unsigned set, longint at);
    return (set_changed[set] + SettleWindow < at);
  endfunction

  // ===========================================================================
  // Transaction state, the abort and commit engine's part
  // ===========================================================================

  logic   tx_active;
  epoch_t tx_epoch;
  logic   gang_commit_pulse;
  logic   gang_abort_pulse;
  bit     capacity_taken;
  int unsigned capacity_aborts;

  always_comb begin
    tx_state          = '0;
    tx_state.active   = tx_active;
    tx_state.epoch    = tx_epoch;
    gang.commit_clear = gang_commit_pulse;
    gang.abort_clear  = gang_abort_pulse;
  end

  bit begin_request;
  bit commit_request;
  bit abort_request;

  // Requests of the current epoch still with the L1 MSHRs
  function automatic bit tx_miss_pending();
    return tx_read != '0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_active         <= 1'b0;
      tx_epoch          <= '0;
      gang_commit_pulse <= 1'b0;
      gang_abort_pulse  <= 1'b0;
      capacity_taken = 0;
    end else begin
      gang_commit_pulse <= 1'b0;
      gang_abort_pulse  <= 1'b0;
      if (!capacity) capacity_taken = 0;
      if (gang_commit_pulse || gang_abort_pulse) begin
        tx_active <= 1'b0;
        tx_epoch  <= tx_epoch + 1'b1;
      end else if (abort_request && tx_active) begin
        gang_abort_pulse <= 1'b1;
        abort_request = 0;
      end else if (capacity && tx_active && !capacity_taken) begin
        gang_abort_pulse <= 1'b1;
        capacity_taken = 1;
        capacity_aborts++;
      end else if (commit_request && tx_active && sb_tx_empty && !tx_miss_pending()
                   && !(st_valid && st_req.tx)) begin
        gang_commit_pulse <= 1'b1;
        commit_request = 0;
      end else if (begin_request && !tx_active) begin
        tx_active <= 1'b1;
        begin_request = 0;
      end
      if (!tx_active) begin
        commit_request = 0;
        abort_request  = 0;
      end
    end
  end

  // ===========================================================================
  // Store port driver and store buffer shadow
  // ===========================================================================

  typedef enum {
    EntryLive,
    EntryDead,
    EntryDone
  } entry_state_e;

  typedef struct {
    word_addr_t   addr;
    byte_mask_t   mask;
    word_t        data;
    logic         tx;
    epoch_t       epoch;
    longint       accepted;
    entry_state_e state;
    bit           mapped;
    int           in_flight;
  } shadow_t;

  st_req_t     store_queue[$];
  shadow_t     shadow[$];
  int          ptr_map[sb_ptr_t];
  drain_req_t  ptr_req[sb_ptr_t];
  int unsigned stores_accepted;
  int unsigned stores_dropped;
  int unsigned dropped_seen;
  int unsigned drains_done;
  int unsigned drain_retries;
  int unsigned drain_misses;
  int unsigned drains_merged;
  int unsigned own_seen;
  bit          store_line[line_addr_t];
  longint      st_accept_cycle;

  // Program order of first drains: the oldest entry not yet drained
  function automatic int shadow_map(drain_req_t request);
    for (int unsigned index = 0; index < shadow.size(); index++) begin
      if (shadow[index].mapped || (shadow[index].state == EntryDone)) continue;
      if ((shadow[index].addr == request.addr) && (shadow[index].mask == request.mask)
          && (shadow[index].data == request.data) && (shadow[index].tx == request.tx)) begin
        shadow[index].mapped = 1;
        return index;
      end
      // An entry an abort dropped before it was sent is never drained
      if (shadow[index].state == EntryDead) continue;
      return -1;
    end
    return -1;
  endfunction

  // Value of a word after an abort: committed value, then queued plain stores
  function automatic word_t abort_value(word_addr_t addr);
    word_t value;
    value = written.exists(addr) ? written[addr] : init_word(addr);
    foreach (shadow[index]) begin
      if ((shadow[index].state == EntryLive) && !shadow[index].tx
          && (shadow[index].addr == addr)) begin
        value = merge_bytes(value, shadow[index].data, shadow[index].mask);
      end
    end
    return value;
  endfunction

  function automatic bit shadow_tx_live(longint limit);
    foreach (shadow[index]) begin
      if ((shadow[index].state == EntryLive) && shadow[index].tx
          && (shadow[index].accepted < limit)) return 1;
    end
    return 0;
  endfunction

  // The open-ownership and dead flags may change between sends of one entry
  function automatic bit same_store(drain_req_t first, drain_req_t second);
    first.own_open  = 1'b0;
    second.own_open = 1'b0;
    first.dead      = 1'b0;
    second.dead     = 1'b0;
    return first == second;
  endfunction

  // A store written into the L1, by its drain or by the fill of its missed line
  task automatic store_written(int index, sb_ptr_t ptr);
    shadow_t    entry;
    line_addr_t line;
    int         way;
    entry = shadow[index];
    line  = word_to_line(entry.addr);
    way  = model_find(line);
    if (entry.state == EntryLive) begin
      word_t old_word;
      bit    joins;
      if ((way < 0) || !(l1_model[set_of(line)][way].state inside {MesiE, MesiM})) begin
        fail($sformatf("store to %h written while the line is %s", entry.addr,
                       model_state(line).name()));
      end
      joins    = tx_active && model_write_set(line);
      old_word = written_word(entry.addr);
      // A gang pulse at this edge clears the W bit the write set, or drops the line
      if ((entry.tx && (entry.epoch == tx_epoch) && tx_active) || joins) begin
        spec[entry.addr] = merge_bytes(old_word, entry.data, entry.mask);
        tx_word[entry.addr] = 1;
        if ((way >= 0) && !gang_commit_pulse) begin
          l1_model[set_of(line)][way].write_set = 1'b1;
        end
      end else if (entry.tx) begin
        fail($sformatf("store of an ended transaction to %h written", entry.addr));
      end else begin
        written[entry.addr] = merge_bytes(old_word, entry.data, entry.mask);
      end
      if (way >= 0) l1_model[set_of(line)][way].state = MesiM;
      if ((way >= 0) && gang_abort_pulse && l1_model[set_of(line)][way].write_set) begin
        l1_model[set_of(line)][way] = empty_way();
      end
      model_touch(line);
    end
    drains_done++;
    shadow[index].state = EntryDone;
    ptr_map.delete(ptr);
  endtask

  // Store acceptance, drain answers and gang operations, in that order within an edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid <= 1'b0;
      st_req   <= '0;
    end else begin
      // Acceptance
      if (st_valid && st_ready) begin
        shadow_t entry;
        entry.addr     = st_req.addr;
        entry.mask     = st_req.mask;
        entry.data     = st_req.data;
        entry.tx       = st_req.tx;
        entry.epoch    = tx_epoch;
        entry.accepted = longint'(cycle);
        entry.mapped   = 0;
        entry.in_flight = 0;
        st_accept_cycle = longint'(cycle);
        stores_accepted++;
        // A store with the abort pulse is inside the restart window
        if (st_req.tx && (!tx_active || gang_abort_pulse)) begin
          stores_dropped++;
        end else begin
          entry.state = EntryLive;
          shadow.push_back(entry);
          if (st_req.tx) tx_word[st_req.addr] = 1;
          store_line[word_to_line(st_req.addr)] = 1;
          history_push(st_req.addr, merge_bytes(history_last(st_req.addr), st_req.data,
                                                st_req.mask));
        end
        st_valid <= 1'b0;
      end

      // Drain handshake: program order of first sends, payload of the entry
      if (drain_valid && drain_ready) begin
        int index;
        index = ptr_map.exists(drain.ptr) ? ptr_map[drain.ptr] : -1;
        if (ptr_map.exists(drain.ptr) && same_store(ptr_req[drain.ptr], drain)) begin
          if (index >= 0) shadow[index].in_flight++;
        end else if ((index >= 0) && (shadow[index].state == EntryLive)) begin
          fail($sformatf("resent drain ptr %0d changed its payload", drain.ptr));
        end else begin
          index = shadow_map(drain);
          if (index < 0) begin
            fail($sformatf("drain of %h ptr %0d out of program order or unknown", drain.addr,
                           drain.ptr));
          end else begin
            ptr_map[drain.ptr] = index;
            ptr_req[drain.ptr] = drain;
            shadow[index].in_flight++;
          end
        end
      end

      // Drain answers
      if (drain_rsp_valid) begin
        if (!ptr_map.exists(drain_rsp.ptr)) begin
          fail($sformatf("drain answer for unsent ptr %0d", drain_rsp.ptr));
        end else if (ptr_map[drain_rsp.ptr] < 0) begin
          // A dropped entry resent once more after it left
          if (drain_rsp.status inside {DrainDone, DrainDrop}) ptr_map.delete(drain_rsp.ptr);
        end else begin
          int      index;
          shadow_t entry;
          index = ptr_map[drain_rsp.ptr];
          entry = shadow[index];
          shadow[index].in_flight--;
          unique case (drain_rsp.status)
            DrainDone: begin
              store_written(index, drain_rsp.ptr);
            end
            DrainDrop: begin
              if (!entry.tx) fail($sformatf("plain store to %h dropped", entry.addr));
              if ((entry.state == EntryLive) && tx_active && (entry.epoch == tx_epoch)) begin
                fail($sformatf("store of the running transaction to %h dropped", entry.addr));
              end
              shadow[index].state = EntryDone;
              ptr_map.delete(drain_rsp.ptr);
            end
            DrainMiss: begin
              drain_misses++;
            end
            default: begin
              drain_retries++;
            end
          endcase
        end
      end

      // Gang operations
      if (gang_commit_pulse) begin
        foreach (spec[addr]) written[addr] = spec[addr];
        spec.delete();
        tx_word.delete();
        foreach (shadow[index]) begin
          if (shadow[index].tx && (shadow[index].state == EntryLive)) begin
            fail($sformatf("commit with a store to %h still in the buffer", shadow[index].addr));
          end
        end
      end
      if (gang_abort_pulse) begin
        foreach (shadow[index]) begin
          if (shadow[index].tx && (shadow[index].state == EntryLive)) begin
            shadow[index].state = EntryDead;
            if (!shadow[index].mapped) shadow[index].state = EntryDone;
          end
        end
        foreach (spec[addr]) tx_word[addr] = 1;
        spec.delete();
        foreach (tx_word[addr]) history_push(addr, abort_value(addr));
        tx_word.delete();
      end

      // Entries leave the shadow once done and older than every live one
      // An entry an abort dropped leaves once its last send is answered
      while ((shadow.size() != 0) && ((shadow[0].state == EntryDone)
                                      || ((shadow[0].state == EntryDead)
                                          && (shadow[0].in_flight == 0)))) begin
        void'(shadow.pop_front());
        foreach (ptr_map[ptr]) ptr_map[ptr] = ptr_map[ptr] - 1;
      end

      // Next store, held until accepted
      if ((!st_valid || st_ready) && (store_queue.size() != 0) && (chance() >= stall_pct)) begin
        st_req   <= store_queue.pop_front();
        st_valid <= 1'b1;
      end
    end
  end

  // The empty flag covers every transactional store accepted in an earlier cycle
  always @(posedge clk) begin
    if (rst_n && init_done && sb_tx_empty && shadow_tx_live(longint'(cycle))) begin
      fail("store buffer reports no transactional store while one is live");
    end
  end

  // Dropped-store pulses and ownership requests. Every accepted request ends
  // after a random time, one end report per cycle.
  line_addr_t own_open_line [$];
  longint     own_open_due  [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_ready      <= 1'b0;
      own_done_valid <= 1'b0;
      own_open_line.delete();
      own_open_due.delete();
    end else begin
      if (sb_dropped) dropped_seen++;
      own_done_valid <= 1'b0;
      if ((own_open_due.size() != 0) && (own_open_due[0] <= longint'(cycle))) begin
        own_done_valid <= 1'b1;
        own_done       <= own_open_line.pop_front();
        void'(own_open_due.pop_front());
      end
      if (own_valid && own_ready) begin
        own_seen++;
        if (!store_line.exists(own.line)) begin
          fail($sformatf("ownership request for %h, a line no store wrote", own.line));
        end
        own_open_line.push_back(own.line);
        own_open_due.push_back(longint'(cycle) + 1 + longint'(chance() % 20));
      end
      own_ready <= (chance() >= stall_pct);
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
  bit           mshr_cancelled[L1MshrEntries];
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

  fill_t        fill_queue[$];
  ld_rsp_t      answer_queue[NumLoadPorts][$];
  int unsigned  misses_seen;

  // Merge into an entry not yet sent, refuse a drain meeting a GetS entry
  always_comb begin
    bit          found;
    bit          ok;
    int unsigned free_count;
    free_count = 0;
    for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
      if (!mshr_valid_q[entry]) free_count++;
    end
    for (int unsigned index = 0; index < 3; index++) begin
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
        if (miss_valid[earlier] && miss_ack[earlier] && (miss[earlier].line == miss[index].line))
        begin
          found = 1;
          ok    = (miss[index].kind == MissLoad) || (miss[earlier].req != ReqGetS);
        end
      end
      if (!found && (free_count > 0)) ok = 1;
      miss_ack[index] = miss_valid[index] && ok && ack_allow[index];
      if (miss_ack[index] && !found) free_count--;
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
      for (int unsigned port = 0; port < NumLoadPorts; port++) answer_queue[port].delete();
      sb_wake <= 1'b0;
      for (int unsigned index = 0; index < 3; index++) ack_allow[index] <= 1'b0;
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
          misses_seen++;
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
            mshr_cancelled[target] = 0;
            mshr_tx[target]    = 0;
            mshr_sent[target]  = 0;
            mshr_delay[target] = $urandom_range(fill_delay_min, fill_delay_min + 10);
          end else if (miss[index].req != ReqGetS) begin
            mshr_req[target] = miss[index].req;
          end
          if (miss[index].kind == MissDrain) begin
            mshr_drain[target] = 1;
            if (index != 2) fail("drain miss on a load hand-off");
          end else begin
            merged_load_t load;
            load.port     = miss[index].port;
            load.id       = miss[index].id;
            load.word     = miss[index].word;
            load.tx       = miss[index].tx;
            load.epoch    = miss[index].epoch;
            load.fwd_data = miss[index].fwd_data;
            load.fwd_mask = miss[index].fwd_mask;
            if (load.port != 1'(index)) fail("load miss on the other port's hand-off");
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
                       : (fill_shared || (chance() < 50)) ? MesiS : MesiE;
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
        if (!fill_done.installed && !mshr_cancelled[entry]) fail("fill done without install");
        mshr_cancelled[entry] = 0;
        foreach (mshr_loads[entry][index]) begin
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
        if (mshr_drain[entry]) sb_wake <= 1'b1;
        mshr_valid[entry] = 1'b0;
      end
      mshr_publish();
    end
  end

  // Fill beats with random gaps, beat 0 then beat 1 of one line
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
      fill       <= '0;
    end else begin
      if (fill_valid && fill_ready) fill_valid <= 1'b0;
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
        if (ans_valid[port] && ans_ready[port]) ans_valid[port] <= 1'b0;
        if ((!ans_valid[port] || ans_ready[port]) && (answer_queue[port].size() != 0)
            && (chance() >= stall_pct)) begin
          ans[port]       <= answer_queue[port].pop_front();
          ans_valid[port] <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Fills and victims against the contents model
  // ===========================================================================

  typedef struct {
    bit          active;
    line_addr_t  line;
    mesi_e       state;
    longint      chosen;
    model_way_t  ways[L1Ways];
    bit          capacity;
    bit          victim_sent;
    line_addr_t  victim_line;
    bit          victim_read_set;
  } fill_watch_t;

  fill_watch_t watch;
  bit          locked;
  line_addr_t  locked_line;
  line_addr_t  act_line;
  mesi_e       act_prev_state;
  longint      act_fire_cycle;
  int unsigned victims_seen;
  int unsigned victims_checked;
  int unsigned fills_done;
  int unsigned fills_cancelled;
  line_addr_t  last_victim;
  int          last_fill_way;
  bit          victim_offered;
  mesi_e       offer_state;
  line_data_t  offer_data;
  bit          offer_invalidated;

  // Victim choice: invalid first, never W, R clear before R set
  task automatic check_victim_choice(int unsigned way);
    bit any_invalid;
    bit any_clean;
    bit present;
    any_invalid = 0;
    any_clean   = 0;
    present     = 0;
    for (int unsigned other = 0; other < L1Ways; other++) begin
      if (!watch.ways[other].valid) any_invalid = 1;
      else if (!watch.ways[other].write_set && !watch.ways[other].read_set) any_clean = 1;
      if (watch.ways[other].valid && (watch.ways[other].line == watch.line)) present = 1;
    end
    // The choice may come some cycles after the first beat: the set must hold still
    if (present || !set_settled(set_of(watch.line), watch.chosen)) return;
    victims_checked++;
    if (watch.capacity) begin
      if (watch.victim_sent) fail($sformatf("fill of %h sent a victim from a set of W lines",
                                            watch.line));
      if (l1_model[set_of(watch.line)][way].valid) begin
        fail($sformatf("fill of %h installed over valid way %0d after the capacity abort",
                       watch.line, way));
      end
      return;
    end
    if (watch.ways[way].valid) begin
      if (any_invalid) begin
        fail($sformatf("fill of %h took valid way %0d while a way was invalid", watch.line, way));
      end
      if (watch.ways[way].write_set) begin
        fail($sformatf("fill of %h took way %0d, a W line", watch.line, way));
      end
      if (verbose) begin
        for (int unsigned other = 0; other < L1Ways; other++) begin
          $display("  way %0d: valid %0d %h %s R %0d W %0d leaving %0d", other,
                   watch.ways[other].valid, watch.ways[other].line,
                   watch.ways[other].state.name(), watch.ways[other].read_set,
                   watch.ways[other].write_set, watch.ways[other].leaving);
        end
      end
      if (watch.ways[way].read_set && any_clean) begin
        fail($sformatf("fill of %h took R line in way %0d while an R-clear way was free",
                       watch.line, way));
      end
      if (!watch.victim_sent) begin
        fail($sformatf("fill of %h replaced %h without a victim", watch.line,
                       watch.ways[way].line));
      end else if (watch.victim_line != watch.ways[way].line) begin
        fail($sformatf("victim %h is not the line %h of the chosen way %0d", watch.victim_line,
                       watch.ways[way].line, way));
      end else if (watch.victim_read_set != watch.ways[way].read_set) begin
        fail($sformatf("victim %h R %0d, model %0d", watch.victim_line, watch.victim_read_set,
                       watch.ways[way].read_set));
      end
    end else if (watch.victim_sent) begin
      fail($sformatf("fill of %h sent victim %h for an invalid way", watch.line,
                     watch.victim_line));
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch.active = 0;
      victim_offered = 0;
      victim_ready <= 1'b0;
    end else begin
      victim_ready <= (chance() >= stall_pct);

      // A victim keeps the payload of its offer, whatever a probe does after it
      if (victim_valid && !victim_offered) begin
        int way;
        victim_offered = 1;
        way            = model_find(victim.line);
        offer_state    = (way < 0) ? MesiI : l1_model[set_of(victim.line)][way].state;
        if ((act_line == victim.line) && (act_fire_cycle == longint'(cycle))) begin
          offer_state = act_prev_state;
        end
        offer_data     = written_line(victim.line);
        if (verbose) $display("[%0d] victim offer %h %s", cycle, victim.line, victim.state.name());
      end

      // Victims: one per fill, payload against the model
      if (victim_valid && victim_ready) begin
        int way;
        victim_offered = 0;
        victims_seen++;
        last_victim = victim.line;
        if (!watch.active) begin
          fail($sformatf("victim %h outside a fill", victim.line));
        end else begin
          if (watch.victim_sent) fail("second victim for one fill");
          watch.victim_sent     = 1;
          watch.victim_line     = victim.line;
          watch.victim_read_set = victim.read_set;
          if (set_of(victim.line) != set_of(watch.line)) fail("victim of another set");
        end
        way = model_find(victim.line);
        if (offer_invalidated) begin
          offer_invalidated = 0;
          if (way >= 0) fail($sformatf("victim %h still resident after its act", victim.line));
        end else if ((way < 0) && (act_line == victim.line) && (act_fire_cycle == longint'(cycle))) begin
          // An act in the same edge has already taken the line out of the model
        end else if (way < 0) begin
          fail($sformatf("victim %h not resident", victim.line));
        end else begin
          if (l1_model[set_of(victim.line)][way].write_set) fail("victim with W set");
          if (victim.state != offer_state) begin
            fail($sformatf("victim %h state %s, model %s", victim.line, victim.state.name(),
                           offer_state.name()));
          end
          // Visible to probes until the L2 takes it, which is now
          l1_model[set_of(victim.line)][way] = empty_way();
        end
        if (victim.state == MesiM) begin
          if (victim.data != offer_data) begin
            fail($sformatf("victim %h carries stale data", victim.line));
          end
          l2_copy[victim.line] = victim.data;
        end
        if (victim.read_set && (victim.epoch == tx_epoch) && !tx_active) begin
          fail($sformatf("victim %h read set outside its transaction", victim.line));
        end
      end

      // Install
      if (fill_done_valid) begin
        int unsigned set;
        int          old_way;
        bit          keep_read;
        fills_done++;
        if (!watch.active) begin
          fail("fill done without a fill");
        end else if (!fill_done.installed) begin
          fills_cancelled++;
          watch.active = 0;
        end else begin
          set = set_of(watch.line);
          check_victim_choice(fill_done.way);
          // An upgrade fill of a resident line keeps its set bits
          old_way   = model_find(watch.line);
          keep_read = 0;
          if (old_way >= 0) begin
            keep_read = l1_model[set][old_way].read_set;
            if (l1_model[set][old_way].write_set) fail("fill of a W line");
            l1_model[set][old_way] = empty_way();
          end
          l1_model[set][fill_done.way]           = empty_way();
          l1_model[set][fill_done.way].valid     = 1'b1;
          l1_model[set][fill_done.way].line      = watch.line;
          l1_model[set][fill_done.way].state     = watch.state;
          l1_model[set][fill_done.way].read_set  = (tx_read[fill_done.idx] || keep_read)
                                                   && !gang_commit_pulse && !gang_abort_pulse;
          line_installed[watch.line] = longint'(cycle);
          last_fill_way = fill_done.way;
          model_touch(watch.line);
          if (u_pipe.drop_valid) begin
            l1_model[set][fill_done.way] = empty_way();
          end
          // The missed drain written with this install, applied after it. A transactional
          // one met by an abort before the install is dropped with its line in this cycle.
          // A transactional one met by the abort of this edge set W, so the abort takes its
          // line, and the abort may already have taken the entry out of the shadow.
          if (merge_valid && gang_abort_pulse
              && (!ptr_map.exists(merge_ptr) || (ptr_map[merge_ptr] < 0)
                  || shadow[ptr_map[merge_ptr]].tx)) begin
            drains_merged++;
            l1_model[set][fill_done.way] = empty_way();
          end else if (merge_valid) begin
            if (!ptr_map.exists(merge_ptr) || (ptr_map[merge_ptr] < 0)) begin
              fail($sformatf("fill wrote unsent or finished ptr %0d", merge_ptr));
            end else if (shadow[ptr_map[merge_ptr]].in_flight != 0) begin
              fail($sformatf("fill wrote ptr %0d while its drain is in flight", merge_ptr));
            end else begin
              drains_merged++;
              store_written(ptr_map[merge_ptr], merge_ptr);
            end
          end
          watch.active = 0;
        end
      end

      if (merge_valid && !fill_done_valid) fail("missed drain written without an install");

      // First beat: the way is chosen against this state. It can come in the cycle
      // the previous fill reports its install, which is applied above.
      if (fill_valid && fill_ready && (fill.beat == 1'b0)) begin
        if (watch.active) fail("fill beat 0 before the previous fill installed");
        watch.active      = 1;
        watch.line        = fill.line;
        watch.state       = fill.state;
        watch.chosen      = longint'(cycle);
        watch.ways        = l1_model[set_of(fill.line)];
        watch.victim_sent = 0;
        watch.capacity    = 1;
        for (int unsigned way = 0; way < L1Ways; way++) begin
          if (!watch.ways[way].valid || !watch.ways[way].write_set) watch.capacity = 0;
        end
      end

      // Set bits follow the gang operations
      if (gang_commit_pulse || gang_abort_pulse) begin
        for (int unsigned set = 0; set < L1Sets; set++) begin
          for (int unsigned way = 0; way < L1Ways; way++) begin
            if (gang_abort_pulse && l1_model[set][way].write_set) begin
              l1_model[set][way] = empty_way();
            end
            l1_model[set][way].read_set  = 1'b0;
            l1_model[set][way].write_set = 1'b0;
          end
          set_changed[set] = longint'(cycle);
        end
      end
    end
  end

  // ===========================================================================
  // L2 model: clean-copy pushes
  // ===========================================================================

  int unsigned pushes_seen;
  int unsigned pushes_cancelled;
  int unsigned pushes_answered_at_once;
  bit          push_cancel;
  int unsigned push_wait;
  bit          push_pending;
  line_addr_t  push_line;
  bit          push_same_cycle;
  bit          push_force_at_once;
  bit          push_lost;
  bit          push_touched;

  // The L1 model still holds the line in M
  function automatic bit model_owned(line_addr_t line);
    int way;
    way = model_find(line);
    return (way >= 0) && (l1_model[set_of(line)][way].state == MesiM);
  endfunction

  // A taken push leaves the L1 copy clean against the L2
  function automatic void push_clean(line_addr_t line);
    int way;
    way = model_find(line);
    if ((way >= 0) && (l1_model[set_of(line)][way].state == MesiM)) begin
      l1_model[set_of(line)][way].state = MesiE;
      model_touch(line);
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ready     <= 1'b0;
      push_rsp_valid <= 1'b0;
      push_rsp       <= '0;
      push_pending    = 0;
      push_same_cycle = 0;
      push_touched    = 0;
    end else begin
      push_ready     <= (chance() >= stall_pct) && !push_force_at_once;
      push_rsp_valid <= 1'b0;

      if (push_valid && push_ready) begin
        int way;
        pushes_seen++;
        // A push offered before a probe is still taken, and the L2 refuses it
        way = model_find(push.line);
        push_lost = (way < 0) || (l1_model[set_of(push.line)][way].state != MesiM);
        if (model_write_set(push.line)) fail($sformatf("push of %h with W set", push.line));
        if (push.data != committed_line(push.line)) begin
          fail($sformatf("push %h does not carry the committed line", push.line));
        end
        if (push_same_cycle) begin
          if (push_lost) fail($sformatf("push of %h taken at once after a probe", push.line));
          l2_copy[push.line] = push.data;
          if (!push_touched) push_clean(push.line);
          push_touched = 0;
          push_same_cycle = 0;
          pushes_answered_at_once++;
        end else begin
          push_pending = 1;
          push_line    = push.line;
          push_cancel  = push_lost;
          push_wait    = $urandom_range(push_delay_min, push_delay_max);
        end
      end else if (push_valid && !push_pending && (push_delay_max <= 6)
                   && !(look_valid && (look.line == push.line))
                   && !(locked && (locked_line == push.line))
                   && model_owned(push.line)
                   && (push_force_at_once || (chance() < 30))) begin
        // Take the push and answer it in the same cycle. A push offered before a
        // probe act is still offered after it, and is then refused the usual way.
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
            if (!push_touched) push_clean(push_line);
          end else begin
            pushes_cancelled++;
          end
          push_pending = 0;
          push_touched = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Probe driver
  // ===========================================================================

  probe_tag_t  probe_tag;
  bit          probe_busy;
  int unsigned probes_done;
  int unsigned looks_checked;
  longint      look_fire_cycle;

  // Model state around the look: either side of one edge is allowed
  model_way_t  look_snap[3];
  bit          look_snap_hit[3];

  task automatic snap_look(int unsigned slot, line_addr_t line);
    int way;
    way = model_find(line);
    look_snap_hit[slot] = (way >= 0);
    look_snap[slot]     = empty_way();
    if (way >= 0) look_snap[slot] = l1_model[set_of(line)][way];
  endtask

  function automatic bit look_matches(int unsigned slot, probe_look_rsp_t answer);
    if (answer.hit != look_snap_hit[slot]) return 0;
    if (!answer.hit) return 1;
    return (answer.state == look_snap[slot].state)
           && (answer.write_set == look_snap[slot].write_set)
           && (answer.read_set || !look_snap[slot].read_set);
  endfunction

  // A look, then a conflict abort as the snoop handler would, then the act
  task automatic probe(input line_addr_t line, input probe_action_e action,
                       output probe_look_rsp_t look_answer, output probe_act_rsp_t act_answer,
                       input int unsigned gap = 0, input bit conflicts = 1,
                       input bit cancel = 0);
    bit         check_look;
    line_data_t act_data;
    probe_busy = 1;
    look.tag   <= probe_tag;
    look.line  <= line;
    look_valid <= 1'b1;
    do begin
      @(negedge clk);
      snap_look(2, line);
      @(posedge clk);
    end while (!look_ready);
    look_fire_cycle = longint'(cycle);
    look_valid <= 1'b0;
    check_look = !(line_installed.exists(line) && (line_installed[line] + 4 > look_fire_cycle))
                 && !(watch.active && (watch.line == line));
    @(negedge clk);
    snap_look(0, line);
    locked_line = line;
    locked      = 1;
    @(posedge clk);
    while (!look_rsp_valid) @(posedge clk);
    look_answer = look_rsp;
    @(negedge clk);
    snap_look(1, line);
    if (look_answer.tag != probe_tag) fail("look answer with the wrong tag");
    if (check_look) begin
      looks_checked++;
      if (!look_matches(0, look_answer) && !look_matches(1, look_answer)
          && !look_matches(2, look_answer)) begin
        fail($sformatf("look of %h: hit %0d %s R %0d W %0d, model hit %0d %s R %0d W %0d", line,
                       look_answer.hit, look_answer.state.name(), look_answer.read_set,
                       look_answer.write_set, look_snap_hit[1], look_snap[1].state.name(),
                       look_snap[1].read_set, look_snap[1].write_set));
      end
    end
    @(posedge clk);
    repeat (gap) @(posedge clk);
    if (conflicts && tx_active && (look_answer.write_set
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
    act.cancel_fill <= cancel;
    act_valid     <= 1'b1;
    do @(posedge clk); while (!act_ready);
    act_fire_cycle = longint'(cycle);
    act_valid <= 1'b0;
    if (cancel) begin
      for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
        if (mshr_valid[entry] && (mshr_line[entry] == line)) mshr_cancelled[entry] = 1;
      end
    end

    // The act applies at this edge, and finds the line absent if the L2
    // takes it as a victim at the same edge
    begin
      int way;
      way = model_find(line);
      act_line       = line;
      act_prev_state = (way < 0) ? MesiI : l1_model[set_of(line)][way].state;
      if (victim_valid && victim_ready && (victim.line == line)) way = -1;
      // An offered victim keeps its payload, and the L2 drops it once the act
      // has taken the line
      if (victim_valid && !victim_ready && (victim.line == line) && (way >= 0)
          && (action == ProbeInv)) begin
        offer_invalidated = 1;
      end
      if (way >= 0) begin
        if (action == ProbeInv) begin
          l1_model[set_of(line)][way] = empty_way();
        end else if (action == ProbeDowngrade) begin
          l1_model[set_of(line)][way].state = MesiS;
        end
      end
      model_touch(line);
      if (push_pending && (push_line == line) && (action != ProbeNone)) push_cancel = 1;
      // Any act on the line while its push is in flight, from its start in the
      // drain, leaves the line M after an accepted push (the design's own rule,
      // seen through the drain's push state)
      if ((way >= 0) && u_pipe.u_drain.push_busy_o && (u_pipe.u_drain.push_line_q == line)) begin
        push_touched = 1;
      end
    end
    locked = 0;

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
    if (act_answer.dirty) begin
      if (act_data != written_line(line)) begin
        fail($sformatf("probe of %h returned stale data", line));
      end
      if (action != ProbeNone) l2_copy[line] = act_data;
    end
    probes_done++;
    probe_busy = 0;
  endtask

  function automatic bit line_in_flight(line_addr_t line);
    for (int unsigned entry = 0; entry < L1MshrEntries; entry++) begin
      if (mshr_valid[entry] && (mshr_line[entry] == line)) return 1;
    end
    return watch.active && (watch.line == line);
  endfunction

  // No store is written into a locked line after the look has read it
  always @(posedge clk) begin
    if (locked && drain_rsp_valid && (drain_rsp.status == DrainDone)
        && ptr_map.exists(drain_rsp.ptr) && (ptr_map[drain_rsp.ptr] >= 0)
        && (word_to_line(shadow[ptr_map[drain_rsp.ptr]].addr) == locked_line)
        && (longint'(cycle) > look_fire_cycle + 1)) begin
      fail($sformatf("store written into locked line %h", locked_line));
    end
  end

  // ===========================================================================
  // Core load driver and checker
  // ===========================================================================

  typedef struct {
    word_addr_t addr;
    logic       tx;
    logic       tx_live;
    epoch_t     epoch;
    longint     accepted;
    bit         missed;
  } pending_load_t;

  typedef struct {
    word_addr_t addr;
    logic       tx;
  } load_cmd_t;

  load_cmd_t       load_queue[NumLoadPorts][$];
  bit              id_busy[NumLoadPorts][NumIds];
  pending_load_t   pending[NumLoadPorts][NumIds];
  int unsigned     loads_sent;
  int unsigned     loads_done;
  int unsigned     loads_aborted;
  longint unsigned first_accept;
  longint unsigned last_answer;
  word_t           last_data[NumLoadPorts];
  ld_status_e      last_status[NumLoadPorts];
  longint          answer_cycle[NumLoadPorts][NumIds];
  longint          accept_cycle[NumLoadPorts][NumIds];
  load_id_t        next_id[NumLoadPorts];
  int unsigned     loads_answered[NumLoadPorts];

  for (genvar port = 0; port < NumLoadPorts; port++) begin : g_core
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ld_valid[port] <= 1'b0;
        next_id[port] = '0;
        for (int unsigned id = 0; id < NumIds; id++) id_busy[port][id] = 0;
      end else begin
        // Misses handed off
        if (miss_valid[port] && miss_ack[port] && id_busy[port][miss[port].id]) begin
          pending[port][miss[port].id].missed = 1;
        end

        // Answers
        if (ld_rsp_valid[port]) begin
          load_id_t id;
          id = ld_rsp[port].id;
          if (!id_busy[port][id]) begin
            fail($sformatf("port %0d answer for idle ID %0d", port, id));
          end else begin
            pending_load_t load;
            bit            seen;
            int unsigned   first;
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
              if (load.tx && !load.missed && ((load.epoch != tx_epoch) || !tx_active)) begin
                fail($sformatf("port %0d tx load %h answered LdOk after its transaction",
                               port, load.addr));
              end
              first = history_index(load.addr, load.accepted);
              seen  = 0;
              for (int unsigned version = first; version < history[load.addr].size();
                   version++) begin
                if (history[load.addr][version].value == ld_rsp[port].data) seen = 1;
              end
              if (!seen) begin
                fail($sformatf("port %0d load %h returned %h, expected %h", port, load.addr,
                               ld_rsp[port].data, history[load.addr][first].value));
              end
              // A transactional load answered LdOk is in the read set
              if (load.tx && tx_active && (load.epoch == tx_epoch) && !gang_commit_pulse
                  && !gang_abort_pulse) begin
                int way;
                way = model_find(word_to_line(load.addr));
                if (way >= 0) begin
                  l1_model[set_of(word_to_line(load.addr))][way].read_set = 1'b1;
                  model_touch(word_to_line(load.addr));
                end
              end
            end
            last_data[port]   = ld_rsp[port].data;
            last_status[port] = ld_rsp[port].status;
            answer_cycle[port][id] = longint'(cycle);
            loads_answered[port]++;
            id_busy[port][id] = 0;
            loads_done++;
            last_answer = cycle;
          end
        end

        // Acceptance
        if (ld_valid[port] && ld_ready[port]) begin
          pending_load_t load;
          load.addr     = ld_req[port].addr;
          load.tx       = ld_req[port].tx;
          load.tx_live  = ld_req[port].tx && tx_active;
          load.epoch    = tx_epoch;
          load.accepted = longint'(cycle);
          load.missed   = 0;
          history_init(load.addr);
          pending[port][ld_req[port].id] = load;
          id_busy[port][ld_req[port].id] = 1;
          accept_cycle[port][ld_req[port].id] = longint'(cycle);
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
  // Test steps
  // ===========================================================================

  task automatic load(int unsigned port, word_addr_t addr, logic tx = 1'b0);
    load_cmd_t command;
    command.addr = addr;
    command.tx   = tx;
    load_queue[port].push_back(command);
  endtask

  task automatic store(word_addr_t addr, word_t data, byte_mask_t mask = '1, logic tx = 1'b0);
    st_req_t request;
    request.addr = addr;
    request.mask = mask;
    request.data = data;
    request.tx   = tx;
    store_queue.push_back(request);
  endtask

  function automatic bit busy();
    bit result;
    result = (store_queue.size() != 0) || st_valid || (sb_head != sb_tail)
             || (fill_queue.size() != 0) || fill_valid || push_pending || victim_valid
             || push_valid || watch.active;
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

  task automatic expect_state(line_addr_t line, mesi_e state, string what);
    if (model_state(line) != state) begin
      fail($sformatf("%s: line %h model %s, expected %s", what, line, model_state(line).name(),
                     state.name()));
    end
  endtask

  // A load whose expected value is the newest one, with nothing else in flight
  task automatic expect_load(int unsigned port, word_addr_t addr, string what,
                             logic tx = 1'b0);
    word_t value;
    load(port, addr, tx);
    settle();
    value = history_last(addr);
    if ((last_status[port] != LdOk) || (last_data[port] != value)) begin
      fail($sformatf("%s: load %h gave %h (%s), expected %h", what, addr, last_data[port],
                     last_status[port].name(), value));
    end
  endtask

  // Look and act without a conflict decision, to read the line's bits
  task automatic peek(line_addr_t line, output probe_look_rsp_t look_answer);
    probe_act_rsp_t act_answer;
    probe(line, ProbeNone, look_answer, act_answer, 0, 0);
  endtask

  // Reset with the initialization held low, as the L2 sweep does
  task automatic do_reset(int unsigned cycles, int unsigned sweep);
    while (probe_busy) @(posedge clk);
    rst_n     <= 1'b0;
    init_done <= 1'b0;
    repeat (cycles) @(posedge clk);
    history.delete();
    written.delete();
    spec.delete();
    tx_word.delete();
    l2_copy.delete();
    shadow.delete();
    ptr_map.delete();
    ptr_req.delete();
    store_queue.delete();
    line_installed.delete();
    for (int unsigned port = 0; port < NumLoadPorts; port++) load_queue[port].delete();
    model_clear();
    loads_sent     = 0;
    loads_done     = 0;
    begin_request  = 0;
    commit_request = 0;
    abort_request  = 0;
    push_pending   = 0;
    rst_n <= 1'b1;
    repeat (sweep) @(posedge clk);
    init_done <= 1'b1;
  endtask

  // ===========================================================================
  // Random tests
  // ===========================================================================

  bit commit_wanted;

  function automatic bit tx_loads_outstanding();
    for (int unsigned port = 0; port < NumLoadPorts; port++) begin
      foreach (load_queue[port][index]) if (load_queue[port][index].tx) return 1;
      if (ld_valid[port] && ld_req[port].tx) return 1;
      foreach (store_queue[index]) if (store_queue[index].tx) return 1;
      if (st_valid && st_req.tx) return 1;
      for (int unsigned id = 0; id < NumIds; id++) begin
        if (id_busy[port][id] && pending[port][id].tx) return 1;
      end
    end
    return 0;
  endfunction

  task automatic random_traffic();
    int unsigned ops_done;
    ops_done = 0;
    while (ops_done < num_ops) begin
      @(posedge clk);
      if ((reset_at != 0) && (cycle == reset_at)) begin
        do_reset(3, 4);
        repeat (2) @(posedge clk);
      end
      for (int unsigned port = 0; port < NumLoadPorts; port++) begin
        if ((load_queue[port].size() < 4) && (chance() < 60)) begin
          load(port, pool_word($urandom, $urandom),
               !commit_wanted && !commit_request && (chance() < tx_pct));
          ops_done++;
        end
      end
      if ((store_queue.size() < 2) && (chance() < store_pct)) begin
        store(pool_word($urandom, $urandom), {$urandom, $urandom}, byte_mask_t'($urandom | 1),
              tx_active && !commit_request && !commit_wanted && (chance() < tx_store_pct));
        ops_done++;
      end
      if (chance() < 2) begin
        if (!tx_active) begin
          begin_request = 1;
        end else if (chance() < commit_pct) begin
          commit_wanted = 1;
        end else begin
          abort_request = 1;
        end
      end
      // The core commits once its transactional loads are answered and its stores issued
      if (commit_wanted && !tx_loads_outstanding()) begin
        commit_request = 1;
        commit_wanted  = 0;
      end
      if (!tx_active) commit_wanted = 0;
    end
    commit_wanted = 1;
    while (tx_active && tx_loads_outstanding()) @(posedge clk);
    commit_request = 1;
    settle();
  endtask

  task automatic test_random();
    if (probe_gap == 0) begin
      random_traffic();
    end else begin
      fork
        random_traffic();
        begin
          probe_look_rsp_t look_answer;
          probe_act_rsp_t  act_answer;
          forever begin
            line_addr_t line;
            repeat ($urandom_range(probe_gap / 2, probe_gap)) @(posedge clk);
            line = pool_line($urandom);
            if (!line_in_flight(line) && rst_n && init_done) begin
              probe(line, probe_action_e'($urandom_range(2)), look_answer, act_answer,
                    $urandom_range(3));
            end
          end
        end
      join_any
      disable fork;
      look_valid <= 1'b0;
      act_valid  <= 1'b0;
      probe_busy = 0;
      locked     = 0;
      settle();
    end
  endtask

  // 4,096 loads of random words of resident lines, half transactional, both ports
  task automatic test_throughput();
    int unsigned     lines;
    real             rate;
    longint unsigned cycles;
    stall_pct = 0;
    lines = L1Sets * 4;
    for (int unsigned index = 0; index < lines; index++) load(index % 2, pool_word(index, 0));
    settle();
    for (int unsigned index = 0; index < lines; index++) begin
      if (model_find(pool_line(index)) < 0) fail("warm line not resident");
    end
    start_tx();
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
    if (loads_aborted != 0) fail("transactional load of a live transaction aborted");
    end_tx(1);
    settle();
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  // Misses, merging, hits with their latency, stores and the write set
  task automatic test_basic();
    line_addr_t line;
    line = pool_line(0);
    load(0, {line, 3'd1});
    load(1, {line, 3'd6});
    load(0, {line, 3'd2});
    settle();
    if (model_find(line) < 0) fail("first miss not installed");
    if (misses_seen == 0) fail("no miss handed off");
    if (fills_done != 1) fail($sformatf("%0d fills for one line, misses not merged", fills_done));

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
    settle();
    expect_state(line, MesiM, "store hit");
    expect_load(1, {line, 3'd2}, "store written");

    // Stores to shared lines go through an upgrade
    for (int unsigned index = 1; index < 8; index++) load(index % 2, pool_word(index, index));
    settle();
    for (int unsigned index = 1; index < 8; index++) store(pool_word(index, 0), 64'(index) << 8);
    settle();
    for (int unsigned index = 1; index < 8; index++) begin
      expect_state(pool_line(index), MesiM, "upgrade or write");
      expect_load(index % 2, pool_word(index, 0), "store after upgrade");
    end
  endtask

  // Two loads in one cycle: same row, same bank on another row, other banks
  task automatic test_banks();
    line_addr_t first;
    line_addr_t second;
    word_addr_t pair[4][2];
    int unsigned expect_late[4];
    stall_pct = 0;
    first  = pool_line(0);
    second = pool_line(4);
    load(0, {first, 3'd0});
    load(1, {second, 3'd0});
    settle();
    pair[0] = '{{first, 3'd1}, {second, 3'd1}};
    pair[1] = '{{first, 3'd2}, {first, 3'd2}};
    pair[2] = '{{first, 3'd3}, {first, 3'd7}};
    pair[3] = '{{first, 3'd0}, {second, 3'd5}};
    expect_late = '{0, 0, 1, 0};
    for (int unsigned index = 0; index < 4; index++) begin
      load_id_t id[2];
      longint   late[2];
      for (int unsigned port = 0; port < 2; port++) id[port] = next_id[port];
      load(0, pair[index][0]);
      load(1, pair[index][1]);
      settle();
      if (accept_cycle[0][id[0]] != accept_cycle[1][id[1]]) begin
        fail($sformatf("case %0d: loads accepted in different cycles", index));
      end
      for (int unsigned port = 0; port < 2; port++) begin
        late[port] = answer_cycle[port][id[port]] - accept_cycle[port][id[port]];
      end
      if (expect_late[index] == 0) begin
        if ((late[0] != 2) || (late[1] != 2)) begin
          fail($sformatf("case %0d: answered after %0d and %0d cycles, expected 2", index,
                         late[0], late[1]));
        end
      end else if (!(((late[0] == 2) && (late[1] > 2)) || ((late[1] == 2) && (late[0] > 2)))) begin
        fail($sformatf("case %0d: bank conflict answered after %0d and %0d cycles", index,
                       late[0], late[1]));
      end
    end
  endtask

  // Forwarding: held stores of several masks, youngest older store per byte
  task automatic test_forward();
    line_addr_t blocker;
    line_addr_t line;
    line_addr_t absent;
    word_addr_t addr;
    word_t      expected;
    word_t      base;
    int unsigned count;
    probe_look_rsp_t look_answer;
    stall_pct      = 0;
    blocker        = pool_line(1);
    line           = pool_line(2);
    absent         = pool_line(6);
    addr           = {line, 3'd5};
    fill_delay_min = 80;
    load(0, addr);
    settle();
    base = history_last(addr);

    // A miss at the head of the buffer keeps the later stores in it
    store({blocker, 3'd0}, 64'h0101_0101_0101_0101);
    store(addr, 64'h1111_1111_1111_1111, 8'h0f);
    store(addr, 64'h2222_2222_2222_2222, 8'h3c);
    store(addr, 64'h3333_3333_3333_3333, 8'h81);
    store({absent, 3'd3}, 64'h4444_4444_4444_4444, 8'hff);
    while (store_queue.size() != 0 || st_valid) @(posedge clk);
    repeat (2) @(posedge clk);
    expected = merge_bytes(base, 64'h1111_1111_1111_1111, 8'h0f);
    expected = merge_bytes(expected, 64'h2222_2222_2222_2222, 8'h3c);
    expected = merge_bytes(expected, 64'h3333_3333_3333_3333, 8'h81);
    for (int unsigned port = 0; port < 2; port++) begin
      count = loads_answered[port];
      load(port, addr);
      while (loads_answered[port] == count) @(posedge clk);
      if (last_data[port] != expected) begin
        fail($sformatf("port %0d forwarded %h, expected %h", port, last_data[port], expected));
      end
    end

    // A full mask answers a line that is not resident
    count = loads_answered[1];
    load(1, {absent, 3'd3});
    while (loads_answered[1] == count) @(posedge clk);
    if (last_data[1] != 64'h4444_4444_4444_4444) fail("full-mask forward of an absent line");

    // A store accepted with a load is younger than it
    load(0, addr);
    store(addr, 64'h5555_5555_5555_5555, 8'hff);
    settle();
    if (accept_cycle[0][next_id[0] - 1'b1] == st_accept_cycle) begin
      if (last_data[0] != expected) begin
        fail($sformatf("load saw the store of its own cycle: %h", last_data[0]));
      end
    end else begin
      fail("store and load not accepted in one cycle");
    end
    fill_delay_min = 2;
    expect_load(1, addr, "word after the drains");

    // Transactional loads fully forwarded still mark their lines read, resident or absent
    fill_delay_min = 80;
    start_tx();
    store({pool_line(9), 3'd0}, 64'h0909_0909_0909_0909);
    store({line, 3'd6}, 64'h6666_6666_6666_6666);
    store({pool_line(10), 3'd1}, 64'h1010_1010_1010_1010);
    while (store_queue.size() != 0 || st_valid) @(posedge clk);
    repeat (2) @(posedge clk);
    count = loads_answered[0];
    load(0, {line, 3'd6}, 1'b1);
    load(1, {pool_line(10), 3'd1}, 1'b1);
    while (loads_answered[0] == count) @(posedge clk);
    if (last_data[0] != 64'h6666_6666_6666_6666) fail("transactional full forward value");
    peek(line, look_answer);
    if (!look_answer.read_set) fail("transactional load fully forwarded left R clear");
    settle();
    if (last_data[1] != 64'h1010_1010_1010_1010) fail("transactional forward of an absent line");
    peek(pool_line(10), look_answer);
    if (!look_answer.hit || !look_answer.read_set) begin
      fail("transactional load fully forwarded from an absent line left it unread");
    end
    end_tx(1);
    fill_delay_min = 2;
  endtask

  // Clean-copy push answered at once, cancelled by a probe, and swept against a downgrade
  task automatic test_push();
    line_addr_t      first;
    line_addr_t      second;
    probe_look_rsp_t look_answer;
    probe_act_rsp_t  act_answer;
    int unsigned     pushes_before;
    int unsigned     raced_pushes;
    raced_pushes = 0;
    first  = pool_line(0);
    second = pool_line(1);

    store({first, 3'd0}, 64'h0123_4567_89ab_cdef);
    settle();
    expect_state(first, MesiM, "plain store");

    start_tx();
    push_force_at_once = 1;
    store({first, 3'd1}, 64'hface_0000_0000_0001, '1, 1'b1);
    settle();
    push_force_at_once = 0;
    if (pushes_seen != 1) fail($sformatf("%0d pushes, expected 1", pushes_seen));
    if (pushes_answered_at_once != 1) fail("push not answered in the cycle it was taken");
    if (!model_write_set(first)) fail("transactional store did not set W");
    peek(first, look_answer);
    if (!look_answer.write_set) fail("look of the written line shows W clear");
    if (l2_line(first) != committed_line(first)) fail("L2 copy after push");

    // A plain store into the W line joins the transaction
    store({first, 3'd2}, 64'hface_0000_0000_0002);
    settle();
    expect_load(1, {first, 3'd1}, "own speculative word", 1'b1);
    if (pushes_seen != 1) fail("second push for a W line");
    end_tx(0);
    expect_state(first, MesiI, "abort of a W line");
    expect_load(0, {first, 3'd0}, "committed word after abort");
    expect_load(0, {first, 3'd1}, "discarded store");
    expect_load(1, {first, 3'd2}, "discarded joined store");

    // A probe cancels a pending push, and the store checks permission again
    store({second, 3'd4}, 64'h5555_0000_0000_0004);
    settle();
    // The push answer waits long enough for the look and the act to come first
    push_delay_min = 30;
    push_delay_max = 40;
    start_tx();
    store({second, 3'd5}, 64'h7777_0000_0000_0005, '1, 1'b1);
    wait (push_pending);
    probe(second, ProbeDowngrade, look_answer, act_answer);
    if (!act_answer.dirty) fail("downgrade of an M line returned no data");
    settle();
    push_delay_min = 1;
    push_delay_max = 6;
    if (pushes_cancelled == 0) fail("push not cancelled");
    if (!model_write_set(second)) fail("store after a cancelled push did not set W");
    end_tx(1);
    expect_load(0, {second, 3'd5}, "committed store after cancelled push");
    expect_load(1, {second, 3'd4}, "older store kept");

    // A downgrade 0 to 7 cycles after a transactional store to an M line
    for (int unsigned offset = 0; offset < 8; offset++) begin
      line_addr_t line;
      line = pool_line(8 + offset);
      store({line, 3'd0}, 64'(offset) << 16);
      settle();
      expect_state(line, MesiM, "plain store before the push");
      push_delay_max = 1 + offset % 4;
      pushes_before  = pushes_seen;
      start_tx();
      store({line, 3'(offset)}, 64'hd3d3_0000_0000_0000 | 64'(offset), '1, 1'b1);
      while (!(st_valid && st_ready)) @(posedge clk);
      repeat (offset) @(posedge clk);
      probe(line, ProbeDowngrade, look_answer, act_answer);
      settle();
      end_tx(1);
      push_delay_max = 6;
      if (pushes_seen != pushes_before) raced_pushes++;
      expect_load(offset % 2, {line, 3'(offset)}, "store raced by a downgrade");
      expect_load(offset % 2, {line, 3'd0}, "older word raced by a downgrade");
    end
    if ((raced_pushes == 0) || (raced_pushes == 8)) begin
      fail($sformatf("downgrade sweep pushed in %0d of 8 offsets", raced_pushes));
    end
  endtask

  // A transactional load and a look of its line, the look from 2 cycles before to 3 after
  task automatic test_probe_load();
    line_addr_t      line;
    probe_look_rsp_t look_answer;
    probe_act_rsp_t  act_answer;
    load_id_t        id;
    stall_pct = 0;
    for (int round = 0; round < 12; round++) begin
      int offset;
      probe_action_e action;
      offset = round % 6 - 2;
      action = (round < 6) ? ProbeInv : ProbeNone;
      line   = pool_line(2 + 4 * (round % 3));
      load(1, {line, 3'd3});
      settle();
      start_tx();
      id = next_id[0];
      // The load is taken two edges after it is queued, the look one edge after
      fork
        begin
          if (offset < -1) repeat (-offset - 1) @(posedge clk);
          load(0, {line, 3'(round % 8)}, 1'b1);
        end
        begin
          if (offset >= -1) repeat (offset + 1) @(posedge clk);
          probe(line, action, look_answer, act_answer);
        end
      join
      settle();
      if (verbose) begin
        $display("offset %0d: accepted %0d look %0d act %0d answered %0d R %0d", offset,
                 accept_cycle[0][id], look_fire_cycle, act_fire_cycle, answer_cycle[0][id],
                 look_answer.read_set);
      end
      if (last_status[0] == LdOk) begin
        if (!look_answer.read_set && (answer_cycle[0][id] <= act_fire_cycle)) begin
          fail($sformatf("offset %0d: load answered inside the probe without R", offset));
        end
        if ((answer_cycle[0][id] > look_fire_cycle + 2) && (answer_cycle[0][id] <= act_fire_cycle))
        begin
          fail($sformatf("offset %0d: load of a locked line answered", offset));
        end
        if ((answer_cycle[0][id] > act_fire_cycle) && tx_active && !model_read_set(line)) begin
          fail($sformatf("offset %0d: load after the probe left R clear", offset));
        end
      end
      end_tx(1);
    end
  endtask

  // A look of a line whose fill is on its way goes ahead. The install of a line
  // absent from the L1 waits for the act. A permission fill of a held line is
  // cancelled with its store by an act that takes the line, and a Nack leaves it.
  task automatic test_probe_fill();
    line_addr_t      line;
    probe_look_rsp_t look_answer;
    probe_act_rsp_t  act_answer;
    word_t           value;
    probe_action_e   action;
    int unsigned     cancelled_before;
    for (int unsigned round = 0; round < 8; round++) begin
      line = pool_line(11 + 4 * round);
      if (round >= 4) start_tx();
      load(round % 2, {line, 3'(round)}, round >= 4);
      while (!(fill_valid && fill_ready && (fill.line == line) && (fill.beat == 1'(round % 2))))
        @(posedge clk);
      probe(line, ProbeInv, look_answer, act_answer, 0, 1);
      settle();
      if (!look_answer.hit) begin
        if (!line_installed.exists(line) || (line_installed[line] <= act_fire_cycle)) begin
          fail($sformatf("round %0d: fill installed under the probe's lock", round));
        end
        if (model_find(line) < 0) fail($sformatf("round %0d: fill not installed", round));
      end else begin
        expect_state(line, MesiI, "line invalidated by the probe");
      end
      if ((round >= 4) && (last_status[round % 2] == LdOk) && !look_answer.read_set
          && (answer_cycle[round % 2][next_id[round % 2] - 1'b1] <= act_fire_cycle)) begin
        fail($sformatf("round %0d: transactional fill answered without R at the look", round));
      end
      end_tx(1);
    end

    fill_shared = 1;
    for (int unsigned round = 0; round < 9; round++) begin
      line   = pool_line(1 + 4 * round);
      value  = 64'h5eed_0000 + 64'(round);
      action = (round % 3 == 0) ? ProbeInv : ((round % 3 == 1) ? ProbeDowngrade : ProbeNone);
      load(0, {line, 3'd0});
      settle();
      expect_state(line, MesiS, "shared copy");
      cancelled_before = fills_cancelled;
      store({line, 3'(round % 8)}, value);
      while (!(fill_valid && fill_ready && (fill.line == line) && (fill.beat == 1'(round % 2))))
        @(posedge clk);
      probe(line, action, look_answer, act_answer, 0, 0, action != ProbeNone);
      if (!look_answer.hit || (look_answer.state != MesiS)) begin
        fail($sformatf("permission round %0d: look of the held line saw %s", round,
                       look_answer.state.name()));
      end
      settle();
      if ((action != ProbeNone) && (fills_cancelled == cancelled_before)) begin
        fail($sformatf("permission round %0d: cancelled fill installed", round));
      end
      if ((action == ProbeNone) && (fills_cancelled != cancelled_before)) begin
        fail($sformatf("permission round %0d: fill cancelled by a Nack", round));
      end
      expect_state(line, MesiM, "store landed after the probe");
      expect_load(1, {line, 3'(round % 8)}, "store after the probe");
    end
    fill_shared = 0;
  endtask

  // A drain meeting a look of its line at every offset
  task automatic test_probe_drain();
    line_addr_t      line;
    probe_look_rsp_t look_answer;
    probe_act_rsp_t  act_answer;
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
      store({line, 3'(offset % 8)}, {32'(offset), 32'hc0de_0000});
      while (!(st_valid && st_ready)) @(posedge clk);
      repeat (offset) @(posedge clk);
      probe(line, (offset % 3 == 2) ? ProbeNone : ((offset % 3) ? ProbeDowngrade : ProbeInv),
            look_answer, act_answer, 2);
      if (look_answer.state == MesiM) saw_written++;
      else saw_clean++;
      settle();
      expect_load(0, {line, 3'(offset % 8)}, "store after probe");
    end
    fill_exclusive = 0;
    if ((saw_written == 0) || (saw_clean == 0)) begin
      fail($sformatf("looks saw the store %0d times and missed it %0d times", saw_written,
                     saw_clean));
    end
  endtask

  // Victim choice on one set at a time, with the tree pseudo-LRU of the installs
  bit [L1Ways-2:0] plru;

  function automatic void plru_use(int unsigned way);
    plru[0]                  = ~way[2];
    plru[1 + way[2]]         = ~way[1];
    plru[3 + 2 * way[2] + way[1]] = ~way[0];
  endfunction

  function automatic int unsigned plru_victim();
    int unsigned way;
    way = 0;
    way[2] = plru[0];
    way[1] = plru[1 + way[2]];
    way[0] = plru[3 + 2 * way[2] + way[1]];
    return way;
  endfunction

  task automatic fill_line(int unsigned port, line_addr_t line, logic tx = 1'b0);
    load(port, {line, 3'(port)}, tx);
    settle();
    if (model_find(line) < 0) fail($sformatf("line %h not installed", line));
  endtask

  task automatic test_victim();
    line_addr_t      lines[12];
    probe_look_rsp_t look_answer;
    int unsigned     expected;
    int unsigned     clean_way;
    fill_exclusive = 1;

    // Installs alone: the victim is the least recently installed by the tree
    for (int unsigned index = 0; index < 12; index++) lines[index] = pool_line(4 * index);
    for (int unsigned index = 0; index < 8; index++) begin
      fill_line(index % 2, lines[index]);
      plru_use(last_fill_way);
    end
    for (int unsigned index = 8; index < 12; index++) begin
      expected = plru_victim();
      fill_line(index % 2, lines[index]);
      if (last_fill_way != int'(expected)) begin
        fail($sformatf("install %0d took way %0d, pseudo-LRU way %0d", index, last_fill_way,
                       expected));
      end
      plru_use(last_fill_way);
    end

    // Seven R lines and one R-clear line used last: the R-clear one leaves
    for (int unsigned index = 0; index < 8; index++) lines[index] = pool_line(1 + 4 * index);
    for (int unsigned index = 0; index < 8; index++) fill_line(index % 2, lines[index]);
    start_tx();
    for (int unsigned index = 0; index < 7; index++) load(index % 2, {lines[index], 3'd2}, 1'b1);
    settle();
    load(1, {lines[7], 3'd4});
    settle();
    for (int unsigned index = 0; index < 8; index++) begin
      if (model_read_set(lines[index]) != (index < 7)) fail("read set before the victim");
    end
    clean_way = model_find(lines[7]);
    fill_line(0, pool_line(1 + 4 * 8));
    if (last_victim != lines[7]) begin
      fail($sformatf("victim %h, expected the only R-clear line %h", last_victim, lines[7]));
    end
    if (last_fill_way != int'(clean_way)) fail("install not in the R-clear way");
    end_tx(1);

    // Seven W lines and one R line: the R line leaves
    for (int unsigned index = 0; index < 8; index++) lines[index] = pool_line(2 + 4 * index);
    for (int unsigned index = 0; index < 8; index++) fill_line(index % 2, lines[index]);
    start_tx();
    for (int unsigned index = 1; index < 8; index++) begin
      store({lines[index], 3'd1}, 64'hbeef_0000 | 64'(index), '1, 1'b1);
    end
    load(0, {lines[0], 3'd6}, 1'b1);
    settle();
    for (int unsigned index = 1; index < 8; index++) begin
      if (!model_write_set(lines[index])) fail("write set before the victim");
    end
    peek(lines[3], look_answer);
    if (!look_answer.write_set) fail("look shows W clear on a written line");
    fill_line(1, pool_line(2 + 4 * 8));
    if (last_victim != lines[0]) begin
      fail($sformatf("victim %h, expected the only line without W %h", last_victim, lines[0]));
    end
    end_tx(1);
    for (int unsigned index = 1; index < 8; index++) begin
      expect_load(index % 2, {lines[index], 3'd1}, "committed W line");
    end
    fill_exclusive = 0;
  endtask

  // Every way of a set in the write set: capacity, abort, then the fill installs
  task automatic test_capacity();
    line_addr_t full_line;
    load_id_t   id;
    int unsigned aborts_before;
    start_tx();
    for (int unsigned way = 0; way < L1Ways; way++) begin
      store({pool_line(4 * way), 3'd1}, 64'(way) + 64'hcafe_0000, '1, 1'b1);
    end
    settle();
    for (int unsigned way = 0; way < L1Ways; way++) begin
      if (!model_write_set(pool_line(4 * way))) fail($sformatf("way %0d line not in W", way));
    end
    full_line     = pool_line(4 * L1Ways);
    id            = next_id[0];
    aborts_before = capacity_aborts;
    load(0, {full_line, 3'd2});
    while (!capacity && (cycle < Watchdog)) @(posedge clk);
    if (victims_seen != 0) fail("victim sent from a set of W lines");
    wait_active(0);
    if (capacity_aborts != aborts_before + 1) fail("no capacity abort");
    repeat (2) @(posedge clk);
    if (capacity) fail("capacity held after the abort");
    settle();
    if (last_data[0] != history_last({full_line, 3'd2})) fail("load after capacity abort");
    for (int unsigned way = 0; way < L1Ways; way++) begin
      expect_state(pool_line(4 * way), MesiI, "W line after abort");
      expect_load(way % 2, {pool_line(4 * way), 3'd1}, "discarded W line");
    end
    if (model_read_set(full_line) || model_write_set(full_line)) fail("set bits after capacity");
  endtask

  // Read and write sets from hits and fills, commit gang clear, abort gang invalidate
  task automatic test_gang();
    line_addr_t      hit_line;
    line_addr_t      miss_line;
    line_addr_t      plain_line;
    probe_look_rsp_t look_answer;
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
    peek(hit_line, look_answer);
    if (!look_answer.read_set) fail("transactional hit did not set R");
    peek(miss_line, look_answer);
    if (!look_answer.read_set) fail("transactional miss did not set R at install");
    peek(plain_line, look_answer);
    if (look_answer.read_set) fail("plain load set R");
    store({hit_line, 3'd4}, 64'h0bad_f00d_0000_0004, '1, 1'b1);
    store({plain_line, 3'd4}, 64'h0bad_f00d_0000_0005);
    settle();
    peek(hit_line, look_answer);
    if (!look_answer.write_set) fail("transactional store did not set W");
    peek(plain_line, look_answer);
    if (look_answer.write_set) fail("plain store set W");
    end_tx(1);
    foreach (pool[index]) begin
      if (index < pool_lines && model_find(pool_line(index)) >= 0) begin
        peek(pool_line(index), look_answer);
        if (look_answer.read_set || look_answer.write_set) fail("commit left R or W set");
      end
    end
    expect_state(hit_line, MesiM, "committed W line");
    expect_load(1, {hit_line, 3'd4}, "committed store");

    // Transactional load and store outside a transaction
    load(0, {hit_line, 3'd4}, 1'b1);
    settle();
    if (last_status[0] != LdAborted) fail("transactional load outside a transaction");
    store({hit_line, 3'd5}, 64'h1, '1, 1'b1);
    settle();
    expect_load(0, {hit_line, 3'd5}, "dropped store");
    if (stores_dropped != 1) fail("dropped store not counted");

    start_tx();
    load(0, {miss_line, 3'd0}, 1'b1);
    store({miss_line, 3'd0}, 64'h2, '1, 1'b1);
    store({plain_line, 3'd6}, 64'h3, '1, 1'b1);
    settle();
    end_tx(0);
    peek(plain_line, look_answer);
    if (look_answer.hit) fail("abort left a W line valid");
    peek(hit_line, look_answer);
    if (!look_answer.hit || look_answer.read_set) fail("abort touched a line outside the sets");
    expect_state(miss_line, MesiI, "aborted W line");
    expect_load(1, {miss_line, 3'd0}, "aborted store");
    expect_load(0, {plain_line, 3'd4}, "committed word of an aborted line");
  endtask

  // COMMIT with transactional hits still queued: those answered after it are LdAborted
  task automatic test_commit_load();
    line_addr_t line;
    stall_pct = 0;
    line = pool_line(3);
    load(0, {line, 3'd0});
    settle();
    for (int unsigned offset = 0; offset < 8; offset++) begin
      start_tx();
      for (int unsigned index = 0; index < 6; index++) begin
        load(index % 2, {line, 3'(index)}, 1'b1);
      end
      repeat (offset) @(posedge clk);
      commit_request = 1;
      settle();
      end_tx(1);
    end
  endtask

  // Valid held from before the reset release: first accesses after initialization
  task automatic test_reset_first();
    word_addr_t addr;
    longint     released;
    for (int unsigned round = 0; round < 3; round++) begin
      addr = pool_word(round, round);
      load(0, pool_word(4 + round, 1));
      load(1, pool_word(8 + round, 2));
      store(pool_word(12 + round, 3), 64'h600d_0000 | 64'(round));
      repeat (20 + 7 * round) @(posedge clk);
      rst_n     <= 1'b0;
      init_done <= 1'b0;
      repeat (3) @(posedge clk);
      history.delete();
      written.delete();
      spec.delete();
      tx_word.delete();
      l2_copy.delete();
      shadow.delete();
      ptr_map.delete();
      ptr_req.delete();
      line_installed.delete();
      model_clear();
      loads_sent = 0;
      loads_done = 0;
      rst_n      <= 1'b1;
      @(posedge clk);
      // Requests wait at the ports through the sweep
      load(0, addr);
      load(1, addr);
      store(addr, 64'hf1f1_0000_0000_0000 | 64'(round), 8'hf0);
      repeat (6) @(posedge clk);
      init_done <= 1'b1;
      released = longint'(cycle) + 1;
      @(posedge clk);
      while (!(st_valid && st_ready) && (longint'(cycle) < released + 4)) @(posedge clk);
      if (longint'(cycle) > released + 1) fail("store not taken in the first cycle after initialization");
      settle();
      if (accept_cycle[0][next_id[0] - 1'b1] != released) begin
        fail($sformatf("load accepted %0d cycles after initialization",
                       accept_cycle[0][next_id[0] - 1'b1] - released));
      end
      expect_load(1, addr, "word after the first store");
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  always @(posedge clk) begin
    if (verbose) begin
      for (int unsigned port = 0; port < NumLoadPorts; port++) begin
        if (ld_valid[port] && ld_ready[port])
          $display("[%0d] ld%0d accept %h id %0d tx %0d", cycle, port, ld_req[port].addr,
                   ld_req[port].id, ld_req[port].tx);
        if (ld_rsp_valid[port])
          $display("[%0d] rsp%0d id %0d %h %s", cycle, port, ld_rsp[port].id, ld_rsp[port].data,
                   ld_rsp[port].status.name());
      end
      if (st_valid && st_ready)
        $display("[%0d] store %h %h/%h tx %0d", cycle, st_req.addr, st_req.data, st_req.mask,
                 st_req.tx);
      if (gang_commit_pulse || gang_abort_pulse)
        $display("[%0d] gang %s", cycle, gang_abort_pulse ? "abort" : "commit");
      if (drain_valid && drain_ready)
        $display("[%0d] drain %h ptr %0d tx %0d", cycle, drain.addr, drain.ptr, drain.tx);
      if (drain_rsp_valid)
        $display("[%0d] drain rsp ptr %0d %s", cycle, drain_rsp.ptr, drain_rsp.status.name());
      if (fill_valid && fill_ready)
        $display("[%0d] fill idx %0d beat %0d %h %s", cycle, fill.idx, fill.beat, fill.line, fill.state.name());
      if (fill_done_valid)
        $display("[%0d] fill done idx %0d way %0d", cycle, fill_done.idx, fill_done.way);
      if (push_valid && push_ready)
        $display("[%0d] push %h", cycle, push.line);
      if (push_rsp_valid)
        $display("[%0d] push answer %h accepted %0d", cycle, push_rsp.line, push_rsp.accepted);
      if (look_valid && look_ready)
        $display("[%0d] look %h", cycle, look.line);
      if (act_valid && act_ready)
        $display("[%0d] act %s", cycle, act.action.name());
      if (victim_valid && victim_ready)
        $display("[%0d] victim %h %s R %0d", cycle, victim.line, victim.state.name(),
                 victim.read_set);
    end
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", num_ops)) num_ops = 3000;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 20;
    if (!$value$plusargs("lines=%d", pool_lines)) pool_lines = 48;
    if (!$value$plusargs("tx=%d", tx_pct)) tx_pct = 50;
    if (!$value$plusargs("stores=%d", store_pct)) store_pct = 30;
    if (!$value$plusargs("tx_stores=%d", tx_store_pct)) tx_store_pct = 40;
    if (!$value$plusargs("probes=%d", probe_gap)) probe_gap = 0;
    if (!$value$plusargs("commits=%d", commit_pct)) commit_pct = 70;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    push_delay_max = 6;
    fill_exclusive = 0;
    fill_delay_min = 2;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));

    for (int unsigned index = 0; index < MaxPoolLines; index++) begin
      pool[index] = {36'(index / L1Sets) + 36'h1000, 6'(0)} | line_addr_t'(index % L1Sets);
    end

    cycle              = 0;
    errors             = 0;
    probe_tag          = '0;
    probe_busy         = 0;
    locked             = 0;
    look_valid         = 1'b0;
    act_valid          = 1'b0;
    look               = '0;
    act                = '0;
    ld_req             = '0;
    begin_request      = 0;
    commit_wanted      = 0;
    commit_request     = 0;
    abort_request      = 0;
    push_force_at_once = 0;
    last_fill_way      = -1;
    model_clear();
    init_done          = 1'b0;
    rst_n              = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    init_done <= 1'b1;
    @(posedge clk);

    case (test_name)
      "basic":       test_basic();
      "banks":       test_banks();
      "forward":     test_forward();
      "random":      test_random();
      "throughput":  test_throughput();
      "push":        test_push();
      "probe_load":  test_probe_load();
      "probe_fill":  test_probe_fill();
      "probe_drain": test_probe_drain();
      "victim":      test_victim();
      "capacity":    test_capacity();
      "gang":        test_gang();
      "reset_first": test_reset_first();
      "commit_load": test_commit_load();
      default:       fail($sformatf("unknown test %s", test_name));
    endcase

    if (dropped_seen != stores_dropped) begin
      fail($sformatf("%0d dropped-store pulses for %0d dropped stores", dropped_seen,
                     stores_dropped));
    end
    $display("loads %0d (aborted %0d), stores %0d (dropped %0d), drains %0d (%0d by a fill), misses %0d",
             loads_done, loads_aborted, stores_accepted, stores_dropped, drains_done,
             drains_merged, drain_misses);
    $display("retries %0d, fills %0d, victims %0d (%0d checked), pushes %0d (%0d at once, %0d cancelled)",
             drain_retries, fills_done, victims_seen, victims_checked, pushes_seen,
             pushes_answered_at_once, pushes_cancelled);
    $display("probes %0d (%0d looks checked), ownership requests %0d, capacity aborts %0d",
             probes_done, looks_checked, own_seen, capacity_aborts);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

endmodule
