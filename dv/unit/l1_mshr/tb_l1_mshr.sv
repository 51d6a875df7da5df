// =============================================================================
// tb_l1_mshr.sv : L1 MSHRs against L1 pipeline and L2 models
// =============================================================================

module tb_l1_mshr;
  import bft_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================

  int unsigned seed        = 1;
  int unsigned loads_total = 4000;
  int unsigned lines_used  = 6;
  int unsigned load_pct    = 50;
  int unsigned drain_pct   = 10;
  int unsigned drop_pct    = 0;
  int unsigned nack_pct    = 20;
  int unsigned abort_pct   = 1;
  int unsigned ready_pct   = 70;
  int unsigned fill_delay  = 12;
  int unsigned min_delay   = 0;
  int unsigned max_delay   = 8;
  int unsigned load_getx_pct = 0;
  bit          exact_retry = 0;
  int unsigned need_steps  = 0;
  int unsigned need_merges = 0;
  int unsigned need_kept   = 0;
  int unsigned resets      = 1;

  localparam int unsigned NumIds = 1 << LoadIdWidth;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  tx_state_t                     tx_state;
  gang_t                         gang;
  logic     [2:0]                miss_valid;
  miss_t    [2:0]                miss;
  logic     [2:0]                miss_ack;
  logic                          req_valid;
  logic                          req_ready;
  l1_req_t                       req;
  logic                          fill_fire;
  fill_t                         fill;
  logic [L1MshrEntries-1:0]      tx_read;
  logic                          fill_done_valid;
  fill_done_t                    fill_done;
  logic                          nack_valid;
  l1_mshr_idx_t                  nack_idx;
  logic                          answered_valid;
  l1_mshr_idx_t                  answered_idx;
  logic                          answered_grant;
  logic                          sent_valid;
  l1_mshr_idx_t                  sent_idx;
  logic                          cancel_valid;
  l1_mshr_idx_t                  cancel_idx;
  backoff_step_t                 bo_step;
  backoff_t                      delay;
  logic     [NumLoadPorts-1:0]   ans_valid;
  logic     [NumLoadPorts-1:0]   ans_ready;
  ld_rsp_t  [NumLoadPorts-1:0]   ans;
  logic     [NumLoadPorts-1:0]   ans_ended;
  logic                          wake;
  logic                          stalled;
  logic                          tx_pending;
  logic                          fills_pending;
  logic                          retry;

  bft_l1_mshr u_dut (
    .clk_i                    (clk),
    .rst_ni                   (rst_n),
    .tx_state_i               (tx_state),
    .ac_gang_i                (gang),
    .l1_l1m_miss_valid_i      (miss_valid),
    .l1_l1m_miss_i            (miss),
    .l1m_l1_miss_ack_o        (miss_ack),
    .l1m_l2_req_valid_o       (req_valid),
    .l2_l1m_req_ready_i       (req_ready),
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
    .l1m_bo_step_o            (bo_step),
    .bo_l1m_delay_i           (delay),
    .l1m_l1_ans_valid_o       (ans_valid),
    .l1_l1m_ans_ready_i       (ans_ready),
    .l1m_l1_ans_o             (ans),
    .l1m_l1_ans_ended_o       (ans_ended),
    .l1m_sb_wake_o            (wake),
    .l1m_cru_stalled_o        (stalled),
    .l1m_ac_tx_pending_o      (tx_pending),
    .l1m_ac_fills_pending_o   (fills_pending),
    .l1m_apb_retry_o          (retry)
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

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > 400000) $fatal(1, "watchdog expired");
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic word_t line_word(line_addr_t line, int unsigned word);
    return {line[23:0], 8'(word), 32'hC0DE_0000 | 32'(line[15:0] * 7)};
  endfunction

  function automatic line_addr_t pool_line(int unsigned index);
    return line_addr_t'('h4_0000 + index * 'h101);
  endfunction

  // ===========================================================================
  // Transaction state
  // ===========================================================================

  int unsigned aborts;
  int unsigned commits;
  int unsigned ended_at [epoch_t];

  function automatic bit epoch_current(epoch_t epoch);
    return tx_state.active && (epoch == tx_state.epoch) && !gang.abort_clear;
  endfunction

  task automatic tx_step();
    gang_t previous;
    previous = gang;
    gang     = '0;
    if (previous.abort_clear || previous.commit_clear) begin
      tx_state.active = 1'b0;
      tx_state.epoch  = tx_state.epoch + 1'b1;
    end else if (!tx_state.active) begin
      if (chance(5)) tx_state.active = 1'b1;
    end else if (chance(abort_pct)) begin
      gang.abort_clear = 1'b1;
      aborts++;
    end else if (!tx_pending && chance(3)) begin
      gang.commit_clear = 1'b1;
      commits++;
    end
  endtask

  // ===========================================================================
  // L1 pipeline model: load and drain misses
  // ===========================================================================

  typedef enum {
    LoadWaiting,
    LoadHeld,
    LoadReleased
  } load_phase_e;

  typedef struct {
    miss_t       miss;
    load_phase_e phase;
    int unsigned ended;
  } load_rec_t;

  load_rec_t   loads [NumLoadPorts][NumIds];
  bit          busy_id [NumLoadPorts][NumIds];
  bit          offer_valid [NumLoadPorts];
  int unsigned offer_id [NumLoadPorts];
  int unsigned loads_made;
  int unsigned loads_answered;
  int unsigned aborted_answers;

  bit          drain_busy;
  bit          drain_acked;
  bit          drain_ended;
  miss_t       drain_miss;
  int unsigned drains_done;
  int unsigned drains_dropped;

  task automatic l1_step();
    for (int port = 0; port < NumLoadPorts; port++) begin
      miss_valid[port] = 1'b0;
      if (!offer_valid[port] && (loads_made < loads_total) && chance(load_pct)) begin
        int unsigned id;
        id = $urandom % NumIds;
        if (!busy_id[port][id]) begin
          miss_t m;
          m          = '0;
          m.line     = pool_line($urandom % lines_used);
          m.word     = 3'($urandom);
          m.kind     = MissLoad;
          m.req      = chance(load_getx_pct) ? ReqGetX : ReqGetS;
          m.port     = 1'(port);
          m.id       = load_id_t'(id);
          m.tx       = tx_state.active ? chance(60) : chance(3);
          m.epoch    = tx_state.epoch;
          m.fwd_mask = chance(30) ? byte_mask_t'($urandom) : '0;
          m.fwd_data = {$urandom, $urandom};
          busy_id[port][id]      = 1;
          loads[port][id].miss   = m;
          loads[port][id].phase  = LoadWaiting;
          loads[port][id].ended  = 0;
          offer_valid[port]      = 1;
          offer_id[port]         = id;
          loads_made++;
        end
      end
      if (offer_valid[port] && chance(80)) begin
        miss_valid[port] = 1'b1;
        miss[port]       = loads[port][offer_id[port]].miss;
      end
    end

    miss_valid[2] = 1'b0;
    if (!drain_busy && (loads_made < loads_total) && chance(drain_pct)) begin
      drain_miss       = '0;
      drain_miss.line  = pool_line($urandom % lines_used);
      drain_miss.kind  = MissDrain;
      drain_miss.req   = chance(50) ? ReqGetX : ReqUpgrade;
      drain_miss.tx    = tx_state.active ? chance(50) : chance(3);
      drain_miss.epoch = tx_state.epoch;
      drain_busy       = 1;
      drain_acked      = 0;
    end
    // A drain not yet taken may stop, as when its store gets permission another way
    if (drain_busy && !drain_acked && chance(drop_pct)) begin
      drain_busy = 0;
      drains_dropped++;
    end
    if (drain_busy && !drain_acked && chance(70)) begin
      miss_valid[2] = 1'b1;
      miss[2]       = drain_miss;
    end
  endtask

  // ===========================================================================
  // Backoff model
  // ===========================================================================

  // The delay offered for the Nack of this cycle follows the step the entry
  // reports. Step s draws from the span of the bounds divided by 2 to the 3 - s.
  backoff_t step_delay [BackoffSteps];

  function automatic int unsigned step_span(int unsigned step);
    int unsigned span;
    span = (max_delay > min_delay) ? max_delay - min_delay : 0;
    return span >> (BackoffSteps - 1 - step);
  endfunction

  assign delay = step_delay[bo_step];

  // ===========================================================================
  // L2 model
  // ===========================================================================

  typedef struct {
    l1_req_t     req;
    int unsigned due;
    int unsigned beats;
    int unsigned sent_cycle;
    bit          noticed;
    bit          answered;
    bit          nack_answer;
  } outstanding_t;

  outstanding_t outstanding [$];
  l1_mshr_idx_t done_queue [$];
  bit           entry_out [L1MshrEntries];
  bit           entry_answered [L1MshrEntries];
  bit           entry_noticed [L1MshrEntries];
  line_addr_t   entry_line [L1MshrEntries];
  bit           entry_nacked [L1MshrEntries];
  req_kind_e    entry_req [L1MshrEntries];
  bit           entry_sending [L1MshrEntries];
  bit           sent_tx [L1MshrEntries];
  epoch_t       sent_epoch [L1MshrEntries];
  int unsigned  nack_due [L1MshrEntries];
  int unsigned  nack_count [L1MshrEntries];
  int unsigned  nack_cycle [L1MshrEntries];
  int unsigned  nack_delay [L1MshrEntries];
  bit           ended_since_nack [L1MshrEntries];
  int unsigned  step_seen [BackoffSteps];
  int unsigned  exact_retries;
  int unsigned  drain_merges;
  int unsigned  kept_drains;
  int unsigned  keeps_ended;
  bit           prev_kept;
  bit           prev_drain_taken;
  int unsigned  wake_cycle;
  int unsigned  requests;
  int unsigned  nacks;
  int unsigned  retries_seen;
  int unsigned  corner_hits;
  int unsigned  withdrawn;
  int unsigned  returned;
  int unsigned  need_corner;

  task automatic l2_step();
    int unsigned pick;
    bit          beat_sent;
    fill_fire       = 1'b0;
    nack_valid      = 1'b0;
    answered_valid    = 1'b0;
    answered_grant    = 1'b0;
    sent_valid      = 1'b0;
    cancel_valid    = 1'b0;
    fill_done_valid = 1'b0;
    beat_sent       = 0;

    // Each request is first reported as sent to the fabric, or, once its
    // transaction has ended, may be handed back instead
    for (int index = 0; index < outstanding.size(); index++) begin
      if (outstanding[index].noticed) continue;
      if (outstanding[index].req.tx && !cancel_valid &&
          (!tx_state.active || (tx_state.epoch != outstanding[index].req.epoch)) && chance(50)) begin
        cancel_valid = 1'b1;
        cancel_idx   = outstanding[index].req.idx;
        outstanding.delete(index);
        break;
      end
      if (!sent_valid && chance(70)) begin
        sent_valid = 1'b1;
        sent_idx   = outstanding[index].req.idx;
        outstanding[index].noticed = 1;
        break;
      end
    end

    // Fill done from the L1, in order of last beats
    if ((done_queue.size() != 0) && chance(60)) begin
      fill_done_valid     = 1'b1;
      fill_done.idx       = done_queue.pop_front();
      fill_done.installed = 1'b1;
      fill_done.way       = '0;
    end

    // One beat or one Nack each per cycle, oldest due first. The answer of a
    // request is reported at least one cycle before its first beat or its Nack,
    // and the report tells the two apart. A transactional request is Nacked
    // with the odds of a Nack drawn against a beat in each cycle.
    for (int index = 0; index < outstanding.size(); index++) begin
      if ((outstanding[index].due > cycle) || !outstanding[index].noticed) continue;
      if (sent_valid && (sent_idx == outstanding[index].req.idx)) continue;
      if (!outstanding[index].answered) begin
        if (!answered_valid && chance(70)) begin
          bit nack_answer;
          nack_answer = 0;
          if (outstanding[index].req.tx) begin
            forever begin
              if (chance(nack_pct)) begin
                nack_answer = 1;
                break;
              end
              if (chance(70)) break;
            end
          end
          answered_valid = 1'b1;
          answered_idx   = outstanding[index].req.idx;
          answered_grant = !nack_answer;
          outstanding[index].answered    = 1;
          outstanding[index].nack_answer = nack_answer;
          outstanding[index].due    = cycle + 1 + ($urandom % 3);
          break;
        end
        continue;
      end
      if (outstanding[index].nack_answer) begin
        if (nack_valid) continue;
        nack_valid = 1'b1;
        nack_idx   = outstanding[index].req.idx;
        outstanding.delete(index);
        break;
      end
      if (!beat_sent && chance(70)) begin
        int unsigned beat;
        beat       = outstanding[index].beats;
        fill_fire  = 1'b1;
        fill.idx   = outstanding[index].req.idx;
        fill.line  = outstanding[index].req.line;
        fill.kind  = FillData;
        fill.beat  = 1'(beat);
        fill.state = MesiE;
        for (int word = 0; word < 4; word++) begin
          fill.data[word*64 +: 64] = line_word(outstanding[index].req.line, beat * 4 + word);
        end
        beat_sent = 1;
        outstanding[index].beats++;
        outstanding[index].due = cycle + ($urandom % 3);
        if (outstanding[index].beats == BeatsPerLine) begin
          done_queue.push_back(outstanding[index].req.idx);
          outstanding.delete(index);
        end
        break;
      end
    end

    req_ready = chance(ready_pct);
    for (int unsigned step = 0; step < BackoffSteps; step++) begin
      step_delay[step] = backoff_t'(min_delay + ($urandom % (step_span(step) + 1)));
    end
    for (int port = 0; port < NumLoadPorts; port++) ans_ready[port] = chance(80);
  endtask

  // ===========================================================================
  // Model queries
  // ===========================================================================

  // Work that still needs the line: any non-transactional load or drain, or
  // transactional work of the current transaction
  function automatic bit live_now(epoch_t epoch, bit with_gang);
    return tx_state.active && (epoch == tx_state.epoch) && !(with_gang && gang.abort_clear);
  endfunction

  function automatic bit live_work(line_addr_t line, bit tx_only, bit with_gang = 1);
    for (int port = 0; port < NumLoadPorts; port++) begin
      for (int id = 0; id < NumIds; id++) begin
        if (busy_id[port][id] && (loads[port][id].phase == LoadHeld) &&
            (loads[port][id].miss.line == line)) begin
          if (loads[port][id].miss.tx ?
              ((loads[port][id].ended == 0) && live_now(loads[port][id].miss.epoch, with_gang)) :
              !tx_only) begin
            return 1;
          end
        end
      end
    end
    if (drain_busy && drain_acked && (drain_miss.line == line)) begin
      if (drain_miss.tx ? (!drain_ended && live_now(drain_miss.epoch, with_gang)) : !tx_only) return 1;
    end
    return 0;
  endfunction

  function automatic bit model_tx_pending();
    for (int port = 0; port < NumLoadPorts; port++) begin
      for (int id = 0; id < NumIds; id++) begin
        if (busy_id[port][id] && (loads[port][id].phase != LoadWaiting) &&
            loads[port][id].miss.tx && (loads[port][id].ended == 0) &&
            tx_state.active && (loads[port][id].miss.epoch == tx_state.epoch) &&
            !(ans_valid[port] && (ans[port].id == load_id_t'(id)))) begin
          return 1;
        end
      end
    end
    if (drain_busy && drain_acked && drain_miss.tx && !drain_ended && tx_state.active &&
        (drain_miss.epoch == tx_state.epoch)) begin
      return 1;
    end
    return 0;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  bit           expect_stalled [L1MshrEntries];
  bit           prev_stalled;
  bit           held_req_valid;
  l1_req_t      held_req;
  bit           held_ans_valid [NumLoadPorts];
  ld_rsp_t      held_ans [NumLoadPorts];
  bit           prev_req_held;
  bit           taken_back_valid;
  l1_mshr_idx_t taken_back_idx;

  always @(posedge clk) begin
    if (rst_n) begin
      // Stall status follows the Nacks of the cycle before
      begin
        bit any;
        any = 0;
        foreach (expect_stalled[entry]) any |= expect_stalled[entry];
        if (stalled !== any) fail($sformatf("stalled %0b expected %0b", stalled, any));
      end

      if (tx_pending !== model_tx_pending()) begin
        fail($sformatf("tx_pending %0b", tx_pending));
      end

      // Handshakes hold
      // A transactional request is taken back at the end of its transaction
      if (held_req_valid && (!req_valid || (req !== held_req))) fail("request dropped");
      held_req_valid = req_valid && !req_ready;
      held_req       = req;
      if (req_valid && !req_ready && req.tx && (gang.abort_clear || gang.commit_clear)) begin
        held_req_valid = 0;
      end
      for (int port = 0; port < NumLoadPorts; port++) begin
        if (held_ans_valid[port] && (!ans_valid[port] || (ans[port] !== held_ans[port]))) begin
          fail("answer dropped");
        end
        held_ans_valid[port] = ans_valid[port] && !ans_ready[port];
        held_ans[port]       = ans[port];
      end

      // Fills outstanding for ended epochs
      begin
        bit pending;
        pending = 0;
        foreach (entry_out[entry]) begin
          if (entry_out[entry] && sent_tx[entry] && (sent_epoch[entry] != tx_state.epoch) &&
              (entry_noticed[entry] || (sent_valid && (sent_idx == l1_mshr_idx_t'(entry)))) &&
              !entry_answered[entry] && !(answered_valid && (answered_idx == l1_mshr_idx_t'(entry)))) begin
            pending = 1;
          end
        end
        if (fills_pending !== pending) fail($sformatf("fills_pending %0b", fills_pending));
        if (answered_valid) entry_answered[answered_idx] = 1;
        if (sent_valid) entry_noticed[sent_idx] = 1;
        if (cancel_valid) begin
          entry_out[cancel_idx]     = 0;
          entry_sending[cancel_idx] = 0;
          returned++;
        end
      end

      // Drain merge: a drain that meets a working entry of its line that asks for write
      // permission is taken, unless a drain is still held or the entry is Nacked or
      // installed now
      if (miss_valid[2] && !miss_ack[2] && (wake_cycle + 1 != cycle)) begin
        foreach (entry_out[entry]) begin
          if (entry_out[entry] && (entry_line[entry] == miss[2].line) &&
              (entry_req[entry] != ReqGetS) && !(nack_valid && (nack_idx == l1_mshr_idx_t'(entry))) &&
              !(fill_done_valid && (fill_done.idx == l1_mshr_idx_t'(entry)))) begin
            fail($sformatf("drain of line %h refused by entry %0d asking %s", miss[2].line, entry,
                           entry_req[entry].name()));
          end
        end
      end
      if (miss_valid[2] && miss_ack[2]) begin
        foreach (entry_out[entry]) begin
          if (entry_out[entry] && (entry_line[entry] == miss[2].line)) drain_merges++;
        end
        if (u_dut.drain_kept_q) kept_drains++;
      end
      if (prev_kept && !u_dut.drain_kept_q && !prev_drain_taken) keeps_ended++;
      prev_kept        = u_dut.drain_kept_q;
      prev_drain_taken = miss_valid[2] && miss_ack[2];

      // Requests: a retry appears only for work that still needs the line, and not
      // before its delay has run out while the transaction of the Nack goes on
      if (req_valid && !prev_req_held && entry_nacked[req.idx] && !live_work(req.line, 0, 0)) begin
        fail($sformatf("retry of entry %0d with no live work", req.idx));
      end
      if (req_valid && !prev_req_held && entry_nacked[req.idx] && !ended_since_nack[req.idx]) begin
        int unsigned due;
        due = nack_cycle[req.idx] + nack_delay[req.idx] + 2;
        if (cycle < due) begin
          fail($sformatf("retry of entry %0d at %0d, before its delay %0d ran out at %0d", req.idx,
                         cycle, nack_delay[req.idx], due));
        end else if (exact_retry && (cycle != due)) begin
          fail($sformatf("retry of entry %0d at %0d, expected at %0d", req.idx, cycle, due));
        end else if (cycle == due) begin
          exact_retries++;
        end
      end
      // A request taken back reaches its entry in the next cycle, which then frees or
      // sends again for the work it holds, a load merged in the cycle of the take-back
      // included. A send after its Nack is still a retry.
      if (taken_back_valid) entry_sending[taken_back_idx] = 0;
      taken_back_valid = 0;
      if (req_valid) entry_sending[req.idx] = 1;
      if (req_valid && !req_ready && req.tx && (gang.abort_clear || gang.commit_clear)) begin
        taken_back_valid = 1;
        taken_back_idx   = req.idx;
        withdrawn++;
      end
      prev_req_held = req_valid && !req_ready;
      if (req_valid && req_ready) begin
        requests++;
        if (entry_out[req.idx]) fail($sformatf("second request of entry %0d", req.idx));
        foreach (entry_out[entry]) begin
          if (entry_out[entry] && (entry_line[entry] == req.line)) begin
            fail($sformatf("line %h requested by entries %0d and %0d", req.line, entry, req.idx));
          end
        end
        if (entry_nacked[req.idx]) begin
          retries_seen++;
          if (!retry) fail("retry pulse missing");
        end else if (retry) begin
          fail("retry pulse on a first request");
        end
        if (!entry_nacked[req.idx]) nack_count[req.idx] = 0;
        entry_req[req.idx]     = req.req;
        entry_out[req.idx]     = 1;
        entry_sending[req.idx] = 0;
        entry_line[req.idx]    = req.line;
        entry_nacked[req.idx] = 0;
        sent_tx[req.idx]      = req.tx;
        sent_epoch[req.idx]   = req.epoch;
        outstanding.push_back('{req: req, due: cycle + 1 + ($urandom % fill_delay),
                                beats: 0, sent_cycle: cycle, noticed: 0, answered: 0,
                                nack_answer: 0});
        entry_answered[req.idx] = 0;
        entry_noticed[req.idx]  = 0;
      end else if (retry) begin
        fail("retry pulse without a request");
      end

      // A Nacked entry with nothing left that needs the line frees without a retry
      foreach (entry_nacked[entry]) begin
        if (entry_nacked[entry] && !entry_sending[entry] && !live_work(entry_line[entry], 0)) begin
          entry_nacked[entry] = 0;
        end
      end

      // Nack
      if (nack_valid) begin
        int unsigned step;
        step = (nack_count[nack_idx] < BackoffSteps) ? nack_count[nack_idx] : BackoffSteps - 1;
        if (bo_step !== backoff_step_t'(step)) begin
          fail($sformatf("Nack %0d of entry %0d asks step %0d, expected %0d", nack_count[nack_idx] + 1,
                         nack_idx, bo_step, step));
        end
        step_seen[step]++;
        nack_count[nack_idx]++;
        nack_cycle[nack_idx]       = cycle;
        nack_delay[nack_idx]       = delay;
        ended_since_nack[nack_idx] = !live_work(entry_line[nack_idx], 1);
        nacks++;
        entry_out[nack_idx]     = 0;
        entry_nacked[nack_idx]  = live_work(entry_line[nack_idx], 0);
        expect_stalled[nack_idx] = live_work(entry_line[nack_idx], 1);
      end

      // Beats
      if (fill_fire) begin
        expect_stalled[fill.idx] = 0;
      end

      // Data or Grant taken from DAT ends the stall before the fill reaches the entry
      if (answered_valid && answered_grant) begin
        expect_stalled[answered_idx] = 0;
      end

      // Install: the merged loads wait for their answers, transactional ones set R
      if (fill_done_valid) begin
        line_addr_t line;
        line = entry_line[fill_done.idx];
        if (tx_read[fill_done.idx] !== live_work_tx_loads(line)) begin
          fail($sformatf("tx_read of entry %0d is %0b", fill_done.idx, tx_read[fill_done.idx]));
        end
        entry_out[fill_done.idx] = 0;
        for (int port = 0; port < NumLoadPorts; port++) begin
          for (int id = 0; id < NumIds; id++) begin
            if (busy_id[port][id] && (loads[port][id].phase == LoadHeld) &&
                (loads[port][id].miss.line == line)) begin
              loads[port][id].phase = LoadReleased;
            end
          end
        end
      end

      // Abort while one entry waits to retry and another receives its fill
      if (gang.abort_clear && fill_fire) begin
        foreach (entry_nacked[entry]) begin
          if (entry_nacked[entry] && !entry_sending[entry] && (l1_mshr_idx_t'(entry) != fill.idx)) begin
            corner_hits++;
            break;
          end
        end
      end

      if (gang.abort_clear || gang.commit_clear) begin
        foreach (ended_since_nack[entry]) ended_since_nack[entry] = 1;
      end

      if (gang.abort_clear) begin
        foreach (expect_stalled[entry]) expect_stalled[entry] = 0;
        for (int port = 0; port < NumLoadPorts; port++) begin
          for (int id = 0; id < NumIds; id++) begin
            if (busy_id[port][id] && loads[port][id].miss.tx &&
                (loads[port][id].miss.epoch == tx_state.epoch) && (loads[port][id].ended == 0)) begin
              loads[port][id].ended = cycle;
            end
          end
        end
      end

      // Answers
      for (int port = 0; port < NumLoadPorts; port++) begin
        if (ans_valid[port] && ans_ready[port]) begin
          int unsigned id;
          load_rec_t   rec;
          word_t       expected;
          ld_status_e  status;
          id     = ans[port].id;
          status = ans_ended[port] ? LdAborted : ans[port].status;
          rec = loads[port][id];
          if (!busy_id[port][id] || (rec.phase == LoadWaiting)) begin
            fail($sformatf("answer for port %0d id %0d that is not outstanding", port, id));
          end else begin
            for (int lane = 0; lane < ByteMaskWidth; lane++) begin
              expected[lane*8 +: 8] = rec.miss.fwd_mask[lane] ? rec.miss.fwd_data[lane*8 +: 8] :
                                      line_word(rec.miss.line, rec.miss.word)[lane*8 +: 8];
            end
            if (status == LdAborted) begin
              aborted_answers++;
              if (!rec.miss.tx) fail("non-transactional load answered ABORTED");
              if ((rec.ended == 0) && epoch_current(rec.miss.epoch) && !gang.commit_clear) begin
                fail($sformatf("load %0d/%0d aborted while its transaction is live", port, id));
              end
              if (!ans_ended[port] && (ans[port].data != '0)) fail("aborted answer carries data");
            end else begin
              if (rec.phase != LoadReleased) fail($sformatf("load %0d/%0d answered before its fill", port, id));
              if (ans[port].data !== expected) begin
                fail($sformatf("load %0d/%0d data %h expected %h", port, id, ans[port].data, expected));
              end
              // Taken in or after the cycle its transaction ended, so answered after the end
              if (rec.miss.tx && (rec.ended != 0)) begin
                fail($sformatf("load %0d/%0d answered OK after its transaction ended", port, id));
              end
            end
            busy_id[port][id] = 0;
            loads_answered++;
          end
        end
      end

      // Hand-offs
      for (int port = 0; port < NumLoadPorts; port++) begin
        if (miss_valid[port] && miss_ack[port]) begin
          loads[port][offer_id[port]].phase = LoadHeld;
          offer_valid[port] = 0;
          if (!epoch_current(loads[port][offer_id[port]].miss.epoch) &&
              loads[port][offer_id[port]].miss.tx) begin
            loads[port][offer_id[port]].ended = cycle;
          end
        end
      end
      // A transactional drain taken outside a live transaction, or in the cycle
      // of its end, never counts as live
      if (miss_valid[2] && miss_ack[2]) begin
        drain_acked = 1;
        drain_ended = !(tx_state.active && !gang.abort_clear && !gang.commit_clear);
      end else if (drain_busy && drain_acked && (gang.abort_clear || gang.commit_clear)) begin
        drain_ended = 1;
      end

      if (wake) begin
        wake_cycle = cycle;
        if (!drain_busy || !drain_acked) fail("wake without a drain");
        drain_busy = 0;
        drains_done++;
      end
    end
  end

  function automatic bit live_work_tx_loads(line_addr_t line);
    for (int port = 0; port < NumLoadPorts; port++) begin
      for (int id = 0; id < NumIds; id++) begin
        if (busy_id[port][id] && (loads[port][id].phase == LoadHeld) &&
            (loads[port][id].miss.line == line) && loads[port][id].miss.tx &&
            (loads[port][id].ended == 0) && epoch_current(loads[port][id].miss.epoch)) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic reset_models();
    outstanding.delete();
    done_queue.delete();
    foreach (entry_out[entry]) begin
      entry_out[entry]      = 0;
      entry_nacked[entry]   = 0;
      entry_sending[entry]  = 0;
      expect_stalled[entry] = 0;
    end
    for (int port = 0; port < NumLoadPorts; port++) begin
      for (int id = 0; id < NumIds; id++) busy_id[port][id] = 0;
      offer_valid[port]    = 0;
      held_ans_valid[port] = 0;
    end
    held_req_valid = 0;
    drain_busy     = 0;
    prev_req_held    = 0;
    taken_back_valid = 0;
  endtask

  task automatic drive_idle();
    miss_valid      = '0;
    miss            = '0;
    req_ready       = 1'b0;
    fill_fire       = 1'b0;
    fill            = '0;
    fill_done_valid = 1'b0;
    fill_done       = '0;
    nack_valid      = 1'b0;
    nack_idx        = '0;
    answered_valid    = 1'b0;
    answered_idx      = '0;
    answered_grant    = 1'b0;
    sent_valid      = 1'b0;
    sent_idx        = '0;
    cancel_valid    = 1'b0;
    cancel_idx      = '0;
    foreach (step_delay[step]) step_delay[step] = '0;
    ans_ready       = '0;
  endtask

  int unsigned reset_at;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("loads=%d", loads_total));
    void'($value$plusargs("lines=%d", lines_used));
    void'($value$plusargs("load_pct=%d", load_pct));
    void'($value$plusargs("drain_pct=%d", drain_pct));
    void'($value$plusargs("drop_pct=%d", drop_pct));
    void'($value$plusargs("nack_pct=%d", nack_pct));
    void'($value$plusargs("abort_pct=%d", abort_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("fill_delay=%d", fill_delay));
    void'($value$plusargs("min_delay=%d", min_delay));
    void'($value$plusargs("max_delay=%d", max_delay));
    void'($value$plusargs("load_getx_pct=%d", load_getx_pct));
    void'($value$plusargs("need_steps=%d", need_steps));
    void'($value$plusargs("need_merges=%d", need_merges));
    void'($value$plusargs("need_kept=%d", need_kept));
    exact_retry = $test$plusargs("exact_retry");
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("need_corner=%d", need_corner));
    void'($urandom(seed));

    drive_idle();
    tx_state = '0;
    gang     = '0;
    rst_n    = 1'b0;
    reset_models();
    repeat (3) @(negedge clk);
    rst_n    = 1'b1;
    reset_at = (resets != 0) ? loads_total / 2 : loads_total + 1;

    while ((loads_made < loads_total) || (loads_answered < loads_made) || drain_busy) begin
      @(negedge clk);
      tx_step();
      l1_step();
      l2_step();
      if (loads_made == reset_at) begin
        reset_at = loads_total + 1;
        rst_n    = 1'b0;
        drive_idle();
        @(negedge clk);
        reset_models();
        loads_answered = loads_made;
        tx_state = '0;
        gang     = '0;
        rst_n    = 1'b1;
      end
      if (cycle > 300000) break;
    end

    repeat (20) @(negedge clk);
    if (loads_answered != loads_made) begin
      fail($sformatf("%0d of %0d loads answered", loads_answered, loads_made));
    end
    if (stalled || tx_pending || fills_pending || req_valid || (ans_valid != '0)) begin
      fail("status not idle at the end");
    end
    if (corner_hits < need_corner) fail("no abort met a pending retry and an arriving fill");
    foreach (step_seen[step]) begin
      if (step_seen[step] < need_steps) fail($sformatf("%0d Nacks at step %0d", step_seen[step], step));
    end
    if (drain_merges < need_merges) fail($sformatf("%0d drains merged into an entry", drain_merges));
    if (kept_drains < need_kept) fail($sformatf("%0d drains took a kept entry", kept_drains));
    $display("Nacks by step %0d %0d %0d %0d, retries at exactly their delay %0d, drain merges %0d",
             step_seen[0], step_seen[1], step_seen[2], step_seen[3], exact_retries, drain_merges);
    $display("drains taken from a keep %0d, drains dropped %0d, keeps ended without a take %0d", kept_drains,
             drains_dropped, keeps_ended);
    $display("loads %0d, aborted answers %0d, drains %0d, requests %0d, nacks %0d, retries %0d, aborts %0d, commits %0d, abort corners %0d",
             loads_made, aborted_answers, drains_done, requests, nacks, retries_seen, aborts, commits,
             corner_hits);
    $display("requests taken back %0d, returned by the L2 %0d", withdrawn, returned);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
