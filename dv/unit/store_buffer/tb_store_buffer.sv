// =============================================================================
// tb_store_buffer.sv : store buffer against a drain and forwarding model
// =============================================================================

module tb_store_buffer;
  import bft_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  int unsigned seed         = 1;
  int unsigned stores_total = 3000;
  int unsigned miss_pct     = 8;
  int unsigned retry_pct    = 6;
  int unsigned merge_pct    = 40;
  int unsigned abort_pct    = 2;
  int unsigned ready_pct    = 70;
  int unsigned own_pct      = 0;
  int unsigned pool_words   = 12;
  int unsigned pool_lines   = 3;
  int unsigned long_wait    = 0;
  int unsigned resets       = 1;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  logic                          init_done;
  tx_state_t                     tx_state;
  gang_t                         gang;
  logic                          window;
  logic                          st_valid;
  logic                          st_ready;
  st_req_t                       st_req;
  logic     [NumLoadPorts-1:0]   fwd_valid;
  fwd_req_t [NumLoadPorts-1:0]   fwd_req;
  fwd_rsp_t [NumLoadPorts-1:0]   fwd_rsp;
  sb_ptr_t                       sb_tail;
  sb_ptr_t                       sb_head;
  logic                          drain_valid;
  logic                          drain_ready;
  drain_req_t                    drain;
  logic                          drain_rsp_valid;
  drain_rsp_t                    drain_rsp;
  logic                          wake;
  logic                          merge_valid;
  sb_ptr_t                       merge_ptr;
  logic                          own_valid;
  logic                          own_ready;
  own_req_t                      own;
  logic                          own_done_valid;
  line_addr_t                    own_done;
  logic                          tx_empty;
  logic                          own_pending;
  logic                          dropped;

  bft_store_buffer u_dut (
    .clk_i                   (clk),
    .rst_ni                  (rst_n),
    .init_done_i             (init_done),
    .tx_state_i              (tx_state),
    .ac_gang_i               (gang),
    .cp_sb_window_i          (window),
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
    .l1m_sb_wake_i           (wake),
    .l1_sb_merge_valid_i     (merge_valid),
    .l1_sb_merge_ptr_i       (merge_ptr),
    .sb_l2_own_valid_o       (own_valid),
    .l2_sb_own_ready_i       (own_ready),
    .sb_l2_own_o             (own),
    .l2_sb_own_done_valid_i  (own_done_valid),
    .l2_sb_own_done_i        (own_done),
    .sb_ac_tx_empty_o        (tx_empty),
    .sb_ac_own_pending_o     (own_pending),
    .sb_apb_dropped_o        (dropped)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ===========================================================================
  // Checking helpers
  // ===========================================================================

  int unsigned errors;
  int unsigned cycle;
  int unsigned checks;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > 400000) $fatal(1, "watchdog expired");
  end

  function automatic int unsigned chance(int unsigned percent);
    return (($urandom % 100) < percent) ? 1 : 0;
  endfunction

  // ===========================================================================
  // Reference model of the buffer contents
  // ===========================================================================

  typedef struct {
    word_addr_t addr;
    byte_mask_t mask;
    word_t      data;
    logic       tx;
    epoch_t     epoch;
    bit         dead;
    bit         finished;
    bit         own_sent;
    bit         own_want;
  } model_store_t;

  // Stores indexed by sequence number; ptr = seq mod 32
  model_store_t stores [int unsigned];
  int unsigned  seq_head;
  int unsigned  seq_tail;
  int unsigned  written_total;
  int unsigned  dropped_model;
  int unsigned  dropped_seen;

  // Flat memory written by DrainDone
  byte unsigned memory [word_addr_t][ByteMaskWidth];

  function automatic int unsigned seq_of(sb_ptr_t ptr);
    int unsigned seq;
    seq = seq_tail - 1;
    for (int unsigned back = 0; back < 32; back++) begin
      if (sb_ptr_t'(seq_tail - 1 - back) == ptr) return seq_tail - 1 - back;
    end
    return seq;
  endfunction

  function automatic bit model_tx_empty();
    for (int unsigned seq = seq_head; seq < seq_tail; seq++) begin
      if (stores[seq].tx && !stores[seq].dead && !stores[seq].finished) return 0;
    end
    return 1;
  endfunction

  // Youngest live older store per byte
  function automatic fwd_rsp_t model_forward(word_addr_t addr, int unsigned tail_seq,
                                             bit no_older);
    fwd_rsp_t result;
    result = '0;
    if (no_older) return result;
    for (int unsigned seq = seq_head; seq < tail_seq; seq++) begin
      if (!stores.exists(seq)) continue;
      if (stores[seq].dead || stores[seq].finished) continue;
      if (stores[seq].addr != addr) continue;
      for (int unsigned lane = 0; lane < ByteMaskWidth; lane++) begin
        if (stores[seq].mask[lane]) begin
          result.mask[lane]           = 1'b1;
          result.data[lane*8 +: 8]    = stores[seq].data[lane*8 +: 8];
        end
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // Transaction state driver
  // ===========================================================================

  bit          commit_now;
  int unsigned abort_wait;

  // Half of the aborts come from a command, whose window opens up to three
  // cycles before the abort pulse and stays open until the restart
  task automatic tx_step();
    gang_t previous;
    previous = gang;
    gang     = '0;
    if (previous.abort_clear || previous.commit_clear) begin
      tx_state.active = 1'b0;
      tx_state.epoch  = tx_state.epoch + 1'b1;
    end else if (!tx_state.active) begin
      if (window) window = !chance(30);
      else if (chance(10)) tx_state.active = 1'b1;
    end else if (window) begin
      if (abort_wait == 0) gang.abort_clear = 1'b1;
      else abort_wait--;
    end else if (chance(abort_pct)) begin
      if (chance(50)) begin
        window     = 1'b1;
        abort_wait = $urandom_range(3);
        if (abort_wait == 0) gang.abort_clear = 1'b1;
        else abort_wait--;
      end else begin
        gang.abort_clear = 1'b1;
      end
    end else if (commit_now) begin
      gang.commit_clear = 1'b1;
    end
  endtask

  function automatic bit store_dropped();
    return st_req.tx && (!tx_state.active || gang.abort_clear || window);
  endfunction

  // ===========================================================================
  // Core store driver
  // ===========================================================================

  int unsigned stores_sent;
  bit          stop_stores;
  word_addr_t  pool [];

  task automatic core_step();
    if (st_valid && !st_ready) return;
    st_valid <= 1'b0;
    if (stop_stores || (stores_sent >= stores_total) || !chance(60)) return;
    st_valid      <= 1'b1;
    st_req.addr   <= pool[$urandom % pool_words];
    st_req.mask   <= byte_mask_t'($urandom) | byte_mask_t'(chance(20) ? 8'hFF : 8'h00);
    st_req.data   <= {$urandom, $urandom};
    st_req.tx     <= chance(50);
    stores_sent++;
  endtask

  // ===========================================================================
  // L1 drain model
  // ===========================================================================

  localparam int unsigned DrainLatency = 3;

  drain_req_t  pipe_req   [DrainLatency];
  bit          accepted_valid;
  drain_req_t  accepted_req;
  bit          pipe_valid [DrainLatency];
  bit          squash;
  sb_ptr_t     squash_ptr;
  bit          miss_open;
  sb_ptr_t     miss_ptr;
  int          wake_timer;
  bit          wake_given;
  bit          miss_merge;
  int unsigned merges;

  // A transactional store is merged only while its transaction runs
  function automatic bit store_live(sb_ptr_t ptr);
    int unsigned seq;
    seq = seq_of(ptr);
    if (stores[seq].dead || stores[seq].finished) return 0;
    return !stores[seq].tx || (tx_state.active && !gang.abort_clear &&
                               (stores[seq].epoch == tx_state.epoch));
  endfunction

  // Answer of the drain leaving the model pipeline
  function automatic drain_status_e drain_answer(drain_req_t req);
    if (squash && (req.ptr != squash_ptr)) return DrainRetry;
    if (squash) squash = 0;
    if (req.tx && (req.dead ||
                   !(tx_state.active && !gang.abort_clear && (req.epoch == tx_state.epoch)))) begin
      return DrainDrop;
    end
    if (chance(miss_pct)) return DrainMiss;
    if (chance(retry_pct)) return DrainRetry;
    return DrainDone;
  endfunction

  task automatic drain_step();
    bit in_flight;
    drain_rsp_valid <= 1'b0;
    wake            <= 1'b0;
    merge_valid     <= 1'b0;
    if (pipe_valid[DrainLatency-1]) begin
      drain_rsp_t rsp;
      rsp.ptr    = pipe_req[DrainLatency-1].ptr;
      rsp.status = drain_answer(pipe_req[DrainLatency-1]);
      if ((rsp.status inside {DrainMiss, DrainRetry}) && !squash) begin
        squash     = 1;
        squash_ptr = rsp.ptr;
      end
      if (rsp.status == DrainMiss) begin
        miss_open  = 1;
        miss_ptr   = rsp.ptr;
        wake_timer = chance(20) ? 0 : int'($urandom % 16) + 1;
        miss_merge = (wake_timer > DrainLatency) && chance(merge_pct);
      end
      drain_rsp_valid <= 1'b1;
      drain_rsp       <= rsp;
    end
    if (miss_open && (wake_timer == 0)) begin
      wake      <= 1'b1;
      miss_open  = 0;
      // The fill may write the missed store with its install, which comes with the wake
      // and after the answers of the drains sent behind the miss. The L1 is always ready,
      // so no drain offered behind the miss is then still waiting. The L1 stops squashing,
      // since the store is never sent again.
      in_flight = accepted_valid || drain_valid;
      for (int stage = 0; stage < DrainLatency - 1; stage++) in_flight |= pipe_valid[stage];
      if (miss_merge && !in_flight && store_live(miss_ptr)) begin
        merge_valid <= 1'b1;
        merge_ptr   <= miss_ptr;
        squash       = 0;
        merges++;
      end
    end else if (miss_open) begin
      wake_timer--;
    end
    for (int stage = DrainLatency - 1; stage > 0; stage--) begin
      pipe_valid[stage] = pipe_valid[stage-1];
      pipe_req[stage]   = pipe_req[stage-1];
    end
    pipe_valid[0] = accepted_valid;
    pipe_req[0]   = accepted_req;
    accepted_valid = 0;
    drain_ready <= stop_stores ? 1'b1 : chance(ready_pct);
  endtask

  // ===========================================================================
  // L2 ownership model: every accepted request ends after a random time
  // ===========================================================================

  typedef struct {
    line_addr_t line;
    int         due;
  } own_open_t;

  own_open_t   own_open [$];
  int unsigned own_ends;

  always @(posedge clk) begin
    if (rst_n && own_valid && own_ready) begin
      own_open.push_back('{line: own.line, due: int'(cycle) + 1 + int'($urandom % 24)});
    end
  end

  task automatic own_done_step();
    own_done_valid <= 1'b0;
    if ((own_open.size() != 0) && (own_open[0].due <= int'(cycle))) begin
      own_done_valid <= 1'b1;
      own_done       <= own_open[0].line;
      void'(own_open.pop_front());
      own_ends++;
    end
  endtask

  // ===========================================================================
  // Load forwarding model
  // ===========================================================================

  typedef struct {
    word_addr_t  addr;
    sb_ptr_t     tail;
    int unsigned tail_seq;
    bit          no_older;
    int          wait_cycles;
  } model_load_t;

  model_load_t load_queue [NumLoadPorts][$];
  bit          expect_valid [NumLoadPorts];
  fwd_rsp_t    expect_rsp [NumLoadPorts];
  int unsigned present_tail_seq [NumLoadPorts];

  task automatic load_step();
    for (int port = 0; port < NumLoadPorts; port++) begin
      model_load_t load;
      fwd_valid[port] <= 1'b0;
      if (chance(40) && (load_queue[port].size() < 4)) begin
        load.addr        = pool[$urandom % pool_words];
        load.tail        = sb_tail;
        load.tail_seq    = seq_tail;
        load.no_older    = (sb_head == sb_tail);
        load.wait_cycles = long_wait && chance(10) ? int'($urandom % 120) : int'($urandom % 3);
        load_queue[port].push_back(load);
      end
      if ((load_queue[port].size() != 0) && (load_queue[port][0].wait_cycles <= 0)) begin
        load = load_queue[port].pop_front();
        fwd_valid[port]        <= 1'b1;
        fwd_req[port].addr     <= load.addr;
        fwd_req[port].tail     <= load.tail;
        fwd_req[port].no_older <= load.no_older;
        present_tail_seq[port]  = load.tail_seq;
      end
    end
  endtask

  // ===========================================================================
  // Monitor: checks against the model, then applies this cycle's events
  // ===========================================================================

  sb_ptr_t     prev_head;
  bit          prev_own_valid;
  bit          prev_own_fire;
  bit          own_expected;
  int unsigned own_expected_seq;
  bit          new_own_sent;
  bit          new_own_want;
  int unsigned own_requests;
  int unsigned own_waited;

  // Ownership step of the buffer, taken from the state before this edge. The oldest
  // live store still wanting ownership goes first. A new store goes straight out only
  // when none waits, and waits otherwise. Nothing leaves when the oldest waiting store
  // is transactional and the abort pulse is high.
  task automatic own_step();
    int unsigned first_seq;
    int unsigned candidate;
    bit          pending;
    bit          written;
    bit          needed;
    word_addr_t  addr;

    // Request loaded at the previous edge
    if (own_valid && (!prev_own_valid || prev_own_fire)) begin
      checks++;
      if (!own_expected) begin
        fail("ownership request without a waiting store");
      end else if ((own.line != word_to_line(stores[own_expected_seq].addr)) ||
                   (own.tx != stores[own_expected_seq].tx) ||
                   (own.epoch != stores[own_expected_seq].epoch)) begin
        fail($sformatf("ownership payload, expected store %0d", own_expected_seq));
      end
      own_requests++;
    end else if (own_expected) begin
      fail($sformatf("ownership request for store %0d skipped", own_expected_seq));
    end
    prev_own_valid = own_valid;
    prev_own_fire  = own_valid && own_ready;
    own_expected   = 0;

    first_seq = (sb_head != prev_head) ? seq_head + 1 : seq_head;
    pending   = 0;
    candidate = 0;
    for (int unsigned seq = first_seq; seq < seq_tail; seq++) begin
      if (stores[seq].own_want && !stores[seq].dead && !stores[seq].finished) begin
        pending   = 1;
        candidate = seq;
        break;
      end
    end

    written = st_valid && st_ready && !store_dropped();
    addr    = st_req.addr;
    needed  = written;
    for (int unsigned seq = first_seq; seq < seq_tail; seq++) begin
      if ((stores[seq].own_sent ||
           (stores[seq].own_want && !stores[seq].dead && !stores[seq].finished)) &&
          (word_to_line(stores[seq].addr) == word_to_line(addr))) needed = 0;
    end

    new_own_sent = 0;
    new_own_want = needed;
    if (!own_valid || own_ready) begin
      if (pending && !(stores[candidate].tx && gang.abort_clear)) begin
        own_expected               = 1;
        own_expected_seq           = candidate;
        stores[candidate].own_sent = 1;
        stores[candidate].own_want = 0;
      end else if (needed && !pending) begin
        own_expected     = 1;
        own_expected_seq = seq_tail;
        new_own_sent     = 1;
        new_own_want     = 0;
      end
    end
    if (new_own_want) own_waited++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      own_step();

      // Registered forwarding answers of last cycle's requests
      for (int port = 0; port < NumLoadPorts; port++) begin
        if (expect_valid[port]) begin
          checks++;
          if (fwd_rsp[port] !== expect_rsp[port]) begin
            fail($sformatf("port %0d forward %h/%h expected %h/%h", port,
                           fwd_rsp[port].data, fwd_rsp[port].mask,
                           expect_rsp[port].data, expect_rsp[port].mask));
          end
        end
        expect_valid[port] = fwd_valid[port];
        if (fwd_valid[port]) begin
          expect_rsp[port] = model_forward(fwd_req[port].addr, present_tail_seq[port],
                                           fwd_req[port].no_older);
        end
      end

      // Queued loads see the head reach their tail
      for (int port = 0; port < NumLoadPorts; port++) begin
        for (int index = 0; index < load_queue[port].size(); index++) begin
          if (sb_head == load_queue[port][index].tail) load_queue[port][index].no_older = 1;
          load_queue[port][index].wait_cycles--;
        end
      end

      if (tx_empty !== model_tx_empty()) fail($sformatf("tx_empty %0b", tx_empty));
      if (sb_tail != sb_ptr_t'(seq_tail)) begin
        fail($sformatf("tail %0d expected %0d", sb_tail, sb_ptr_t'(seq_tail)));
      end
      if (!init_done && st_ready) fail("store ready before init_done");
      if (dropped) dropped_seen++;

      // Missed store written by its fill
      if (merge_valid) begin
        int unsigned seq;
        seq = seq_of(merge_ptr);
        checks++;
        if (stores[seq].finished) fail($sformatf("merged store %0d already finished", seq));
        if (stores[seq].dead) fail($sformatf("dead store %0d merged", seq));
        for (int unsigned older = seq_head; older < seq; older++) begin
          if (!stores[older].finished && !stores[older].dead) begin
            fail($sformatf("store %0d merged before older store %0d", seq, older));
          end
        end
        for (int unsigned lane = 0; lane < ByteMaskWidth; lane++) begin
          if (stores[seq].mask[lane]) begin
            memory[stores[seq].addr][lane] = stores[seq].data[lane*8 +: 8];
          end
        end
        stores[seq].finished = 1;
      end

      // Drain answers and requests
      if (drain_rsp_valid && (drain_rsp.status inside {DrainDone, DrainDrop})) begin
        int unsigned seq;
        seq = seq_of(drain_rsp.ptr);
        if (stores[seq].finished) fail($sformatf("store %0d finished twice", seq));
        if (drain_rsp.status == DrainDone) begin
          if (stores[seq].dead) fail($sformatf("dead store %0d written", seq));
          for (int unsigned older = seq_head; older < seq; older++) begin
            if (!stores[older].finished && !stores[older].dead) begin
              fail($sformatf("store %0d written before older store %0d", seq, older));
            end
          end
          for (int unsigned lane = 0; lane < ByteMaskWidth; lane++) begin
            if (stores[seq].mask[lane]) begin
              memory[stores[seq].addr][lane] = stores[seq].data[lane*8 +: 8];
            end
          end
        end
        stores[seq].finished = 1;
      end
      if (drain_valid && drain_ready) begin
        int unsigned seq;
        accepted_valid = 1;
        accepted_req   = drain;
        seq = seq_of(drain.ptr);
        checks++;
        if ((seq < seq_head) || (seq >= seq_tail)) fail("drain of a free entry");
        else if ((drain.addr != stores[seq].addr) || (drain.mask != stores[seq].mask) ||
                 (drain.data != stores[seq].data) || (drain.tx != stores[seq].tx) ||
                 (drain.epoch != stores[seq].epoch)) begin
          fail($sformatf("drain payload of store %0d", seq));
        end
        if (stores[seq].finished) fail($sformatf("finished store %0d sent again", seq));
        if (drain.dead && !stores[seq].dead) fail($sformatf("live store %0d sent as dead", seq));
        if (miss_open && (drain.ptr == miss_ptr)) fail("missed store resent before the wake");
      end

      // The head moves by one entry at a time, and only past finished or dead stores
      if (sb_head != prev_head) begin
        if (sb_head != prev_head + 1'b1) fail("head moved by more than one entry");
        if (seq_head >= seq_tail) fail("head moved past the tail");
        else if (!stores[seq_head].finished && !stores[seq_head].dead) begin
          fail($sformatf("head moved past live store %0d", seq_head));
        end
        seq_head++;
      end
      prev_head = sb_head;

      // New store
      if (st_valid && st_ready) begin
        if (store_dropped()) begin
          dropped_model++;
        end else begin
          model_store_t entry;
          entry.addr     = st_req.addr;
          entry.mask     = st_req.mask;
          entry.data     = st_req.data;
          entry.tx       = st_req.tx;
          entry.epoch    = tx_state.epoch;
          entry.dead     = 0;
          entry.finished = 0;
          entry.own_sent = new_own_sent;
          entry.own_want = new_own_want;
          stores[seq_tail] = entry;
          seq_tail++;
          written_total++;
        end
      end

      if (gang.abort_clear) begin
        for (int unsigned seq = seq_head; seq < seq_tail; seq++) begin
          if (stores[seq].tx) stores[seq].dead = 1;
        end
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic reset_models();
    stores.delete();
    seq_head     = 0;
    seq_tail     = 0;
    squash       = 0;
    miss_open    = 0;
    miss_merge   = 0;
    prev_head    = '0;
    prev_own_valid = 0;
    prev_own_fire  = 0;
    own_expected   = 0;
    own_open.delete();
    foreach (pipe_valid[stage]) pipe_valid[stage] = 0;
    accepted_valid = 0;
    for (int port = 0; port < NumLoadPorts; port++) begin
      load_queue[port].delete();
      expect_valid[port] = 0;
    end
  endtask

  task automatic apply_reset(int unsigned hold_cycles);
    st_valid        <= 1'b0;
    own_done_valid  <= 1'b0;
    drain_rsp_valid <= 1'b0;
    wake            <= 1'b0;
    merge_valid     <= 1'b0;
    fwd_valid       <= '0;
    @(negedge clk);
    rst_n     <= 1'b0;
    init_done <= 1'b0;
    repeat (hold_cycles) @(negedge clk);
    reset_models();
    tx_state  <= '0;
    gang      <= '0;
    window    <= 1'b0;
    abort_wait = 0;
    rst_n     <= 1'b1;
  endtask

  int unsigned reset_at;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stores=%d", stores_total));
    void'($value$plusargs("miss_pct=%d", miss_pct));
    void'($value$plusargs("retry_pct=%d", retry_pct));
    void'($value$plusargs("merge_pct=%d", merge_pct));
    void'($value$plusargs("abort_pct=%d", abort_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("own_pct=%d", own_pct));
    void'($value$plusargs("pool=%d", pool_words));
    void'($value$plusargs("lines=%d", pool_lines));
    void'($value$plusargs("long_wait=%d", long_wait));
    void'($value$plusargs("resets=%d", resets));
    void'($urandom(seed));

    // Words spread over a few lines, so stores share words, bytes and lines
    if (own_pct == 0) own_pct = ready_pct;
    pool = new[pool_words];
    foreach (pool[word]) begin
      pool[word] = word_addr_t'('h1000 + (word % pool_lines) * 8 + (word / pool_lines));
    end

    st_valid    = 1'b0;
    st_req      = '0;
    fwd_valid   = '0;
    fwd_req     = '0;
    drain_ready = 1'b0;
    own_ready   = 1'b0;
    own_done_valid = 1'b0;
    own_done    = '0;
    wake        = 1'b0;
    merge_valid = 1'b0;
    merge_ptr   = '0;
    drain_rsp_valid = 1'b0;
    drain_rsp   = '0;
    tx_state    = '0;
    gang        = '0;
    window      = 1'b0;
    abort_wait  = 0;
    rst_n       = 1'b0;
    init_done   = 1'b0;
    reset_models();

    @(negedge clk);
    apply_reset(3);
    reset_at = (resets != 0) ? stores_total / 2 : stores_total + 1;

    fork
      // Raise init_done some cycles after every reset, with a store already waiting
      forever begin
        @(negedge clk);
        if (!init_done && rst_n) begin
          st_valid    <= 1'b1;
          st_req      <= '0;
          st_req.addr <= pool[0];
          st_req.mask <= 8'h0F;
          repeat (5) @(negedge clk);
          init_done <= 1'b1;
        end
      end
    join_none

    while (!stop_stores) begin
      @(negedge clk);
      if (!init_done) continue;
      commit_now = tx_empty && chance(5) && !(st_valid && st_req.tx);
      tx_step();
      core_step();
      drain_step();
      load_step();
      own_done_step();
      own_ready <= chance(own_pct);
      if (stores_sent == reset_at) begin
        reset_at = stores_total + 1;
        apply_reset(2);
      end
      if ((stores_sent >= stores_total) && !st_valid) stop_stores = 1;
    end

    // Drain out
    miss_pct  = 0;
    retry_pct = 0;
    repeat (300) begin
      @(negedge clk);
      if ((gang != '0) || (window && tx_state.active)) tx_step();
      core_step();
      drain_step();
      load_step();
      own_done_step();
      own_ready <= 1'b1;
    end

    if (seq_head != seq_tail) fail($sformatf("%0d stores left", seq_tail - seq_head));
    if (!tx_empty) fail("tx_empty low at the end");
    if (dropped_seen != dropped_model) begin
      fail($sformatf("dropped %0d expected %0d", dropped_seen, dropped_model));
    end
    $display("stores written %0d (%0d by a fill), dropped %0d, ownership requests %0d (%0d waited, %0d ended), checks %0d",
             written_total, merges, dropped_model, own_requests, own_waited, own_ends, checks);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
