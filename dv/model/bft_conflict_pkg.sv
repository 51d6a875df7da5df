// =============================================================================
// bft_conflict_pkg.sv : conflict decisions, levels and CRU counters
// =============================================================================

package bft_conflict_pkg;

  import bft_pkg::*;
  import bft_tb_pkg::*;
  import bft_ref_pkg::*;

  localparam longint unsigned Never    = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int unsigned     LevelTop = 63;

  // Delays the Interface Specification allows between a port event and its
  // effect inside the block (Section 10.3 for the stall window)
  localparam int unsigned StallStartMax  = 8;
  localparam int unsigned StallEndMax    = 32;
  localparam int unsigned LevelSettle    = 16;
  localparam int unsigned ForwardLimit   = 8;

  localparam int unsigned AbortPortLimit = 30;
  localparam int unsigned AbortPointLimit = 24;

  // L1 and L2 sets of the build under test
  int unsigned l1_sets = 4;
  int unsigned l2_sets = 16;


  // ===========================================================================
  // Levels and rank
  // ===========================================================================

  // Level values as ints, -1 for no level
  localparam int NoLevel = -1;

  function automatic bit has(int values[$], int value);
    foreach (values[i]) if (values[i] == value) return 1;
    return 0;
  endfunction

  function automatic int level_of(level_t level);
    return level.valid ? int'(level.value) : NoLevel;
  endfunction

  // Rank (L, -core ID): true when a ranks strictly above b
  function automatic bit ranks_above(int a_level, int a_core, int b_level, int b_core);
    if (a_level != b_level) return a_level > b_level;
    return a_core < b_core;
  endfunction

  typedef enum int {
    OutNone,
    OutNack,
    OutAbort
  } outcome_kind_e;

  typedef struct {
    outcome_kind_e kind;
    int            level;
    abort_cause_e  cause;
  } outcome_t;

  // Receiver decision of Section 8.3 for one receiver level
  function automatic outcome_t receiver_decision(bit chain, int init, int own_core, int own_level,
                                                 bit stalled, int requester, int requester_level,
                                                 bit requester_tx);
    outcome_t out;
    out.kind  = OutAbort;
    out.level = own_level;
    out.cause = requester_tx ? CauseConflictTx : CauseConflictNtx;
    if (!requester_tx || !chain) return out;
    if (own_level == NoLevel && requester_level == NoLevel) begin
      if (own_core < requester) out = '{OutNack, init, CauseNone};
    end else if (requester_level == NoLevel) begin
      out = '{OutNack, own_level, CauseNone};
    end else if (own_level == NoLevel) begin
      return out;
    end else if (own_level == requester_level && own_level >= init) begin
      if (own_core < requester) begin
        out = '{OutNack, stalled ? own_level : ((own_level < LevelTop) ? own_level + 1 : LevelTop),
                CauseNone};
      end
    end else if (own_level == requester_level) begin
      if (own_core < requester) out = '{OutNack, own_level, CauseNone};
    end else if (own_level > requester_level) begin
      out = '{OutNack, own_level, CauseNone};
    end
    return out;
  endfunction

  // Requester rules of Section 8.4: the new level, or an abort
  function automatic outcome_t requester_rule(int init, int own_core, int own_level,
                                              int nacker, int nacker_level, int request_level);
    outcome_t out;
    out = '{OutNone, own_level, CauseNone};
    if (nacker_level == NoLevel) nacker_level = 0;
    if (own_level == NoLevel && nacker_level >= init) begin
      if (init == 0) out = '{OutAbort, own_level, CauseUnderflow};
      else out.level = init - 1;
    end else if (own_level == NoLevel) begin
      if (nacker_level == 0) out = '{OutAbort, own_level, CauseUnderflow};
      else out.level = nacker_level - 1;
    end else if (own_level == nacker_level && request_level == own_level && own_level < init) begin
      out = '{OutAbort, own_level, CauseNackOrder};
    end else if (ranks_above(own_level, own_core, nacker_level, nacker)) begin
      out = '{OutAbort, own_level, CauseNackOrder};
    end
    return out;
  endfunction

  // ===========================================================================
  // Counter bounds
  // ===========================================================================

  typedef struct {
    longint unsigned low;
    longint unsigned high;
  } bound_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
  } span_t;

  // Cycles covered by a set of closed spans
  function automatic longint unsigned union_length(span_t spans[$]);
    longint unsigned total = 0;
    longint unsigned reach = 0;
    bit              any   = 0;
    spans.sort(s) with (s.first);
    foreach (spans[i]) begin
      if (spans[i].last < spans[i].first) continue;
      if (!any || spans[i].first > reach) begin
        total += spans[i].last - spans[i].first + 1;
        reach = spans[i].last;
        any   = 1;
      end else if (spans[i].last > reach) begin
        total += spans[i].last - reach;
        reach = spans[i].last;
      end
    end
    return total;
  endfunction

  // ===========================================================================
  // One subsystem
  // ===========================================================================

  typedef struct {
    msg_e            msg;
    bit              tx;
    int              level;
    longint unsigned sent;
    longint unsigned tx_serial;
  } request_t;

  typedef struct {
    msg_e            msg;
    int              requester;
    int              requester_level;
    bit              requester_tx;
    longint unsigned accepted;
    longint unsigned rsp_held;
  } snoop_t;

  typedef struct {
    longint unsigned accepted;
    int              nacker;
    int              nacker_level;
    int              request_level;
  } received_nack_t;

  typedef struct {
    line_addr_t      line;
    bit              sure;
    bit              load;
    longint unsigned nacked;
    longint unsigned granted;
    bit              open;
  } stall_t;

  class cru_model;
    int          core;
    int unsigned unchecked;
    int unsigned decisions;

    // Transaction record
    bit              open;
    bit              begun;
    longint unsigned tx_serial;
    longint unsigned start_low;
    longint unsigned start_high;
    longint unsigned end_low;
    longint unsigned commit_accepted;
    longint unsigned previous_end;
    bit              chain;
    int              init;
    bit              doomed;
    longint unsigned doom_event;
    string           doom_reason;
    abort_cause_e    doom_cause;
    longint unsigned doom_seen;
    logic [15:0]     causes;
    logic [15:0]     doom_causes;
    longint unsigned conflict_event;
    longint unsigned conflict_answer;
    longint unsigned nack_event;
    longint unsigned command_event;

    // Level hypotheses and levels that an observation may still show
    int              levels[$];
    int              settling[$];
    longint unsigned settle_until[$];

    // Read and write sets: sure members and possible members
    longint unsigned read_sure[line_addr_t];
    longint unsigned read_maybe[line_addr_t];
    longint unsigned write_maybe[line_addr_t];

    // L1 residence: the cycle since which the ports show a line in the L1, the
    // Nack of a FwdGetS that shows W set, and the lines accessed in each set
    longint unsigned held[line_addr_t];
    longint unsigned write_shown[line_addr_t];
    longint unsigned write_shown_serial[line_addr_t];
    bit              accessed[line_addr_t];
    int unsigned     l1_count[int];
    bit              tx_touched[line_addr_t];
    int unsigned     tx_loads_pending[line_addr_t];
    longint unsigned tx_load_answered[line_addr_t];

    // Lines certain to hold R or W at the commit point of the open
    // transaction, by L1 set for W and by L2 set for either bit
    bit              capacity_write[line_addr_t];
    bit              capacity_member[line_addr_t];
    int unsigned     capacity_l1[int];
    int unsigned     capacity_l2[int];
    bit              capacity_due;
    string           capacity_reason;
    int unsigned     capacity_predicted;
    int unsigned     capacity_taken;

    // Stores a load may still take from the store buffer
    longint unsigned plain_store[word_addr_t];
    longint unsigned tx_store[word_addr_t];
    longint unsigned drained_before;
    longint unsigned last_tx_store;

    // Fabric
    request_t        requests[line_addr_t];
    snoop_t          snoops[line_addr_t];
    bit              nacked_line[line_addr_t];
    bit              nacked_sure[line_addr_t];
    bit              nacked_load[line_addr_t];
    longint unsigned nacked_serial[line_addr_t];
    stall_t          stalls[$];
    received_nack_t  recent_nacks[$];
    longint unsigned last_dat;

    // Certain counter events held until the transaction is seen active after
    // them, since an abort the ports do not show may come first
    longint unsigned held_nacks[$];
    longint unsigned held_retries[$];

    // Counters
    longint unsigned nacks_sent;
    bound_t          nacks_received;
    bound_t          retries;
    bound_t          stall_cycles;
    bound_t          futile_cycles;
    longint unsigned forward_worst;
    longint unsigned abort_worst;
    int unsigned     forwards_timed;
    int unsigned     forward_nacks;
    int unsigned     forward_nacks_timed;

    function new(int index);
      core = index;
      reset();
    endfunction

    function void reset();
      open            = 0;
      begun           = 0;
      previous_end    = 0;
      doomed          = 0;
      causes          = '0;
      levels.delete();
      levels.push_back(NoLevel);
      settling.delete();
      settle_until.delete();
      read_sure.delete();
      read_maybe.delete();
      write_maybe.delete();
      held.delete();
      write_shown.delete();
      write_shown_serial.delete();
      accessed.delete();
      l1_count.delete();
      tx_touched.delete();
      tx_loads_pending.delete();
      tx_load_answered.delete();
      clear_capacity();
      plain_store.delete();
      tx_store.delete();
      drained_before  = 0;
      last_tx_store   = 0;
      requests.delete();
      snoops.delete();
      nacked_line.delete();
      nacked_sure.delete();
      nacked_load.delete();
      nacked_serial.delete();
      stalls.delete();
      recent_nacks.delete();
      held_nacks.delete();
      held_retries.delete();
      last_dat        = 0;
      clear_counts();
    endfunction

    function void clear_counts();
      nacks_sent     = 0;
      nacks_received = '{0, 0};
      retries        = '{0, 0};
      stall_cycles   = '{0, 0};
      futile_cycles  = '{0, 0};
    endfunction

    function void error(string text);
      fail($sformatf("conflict model, core %0d: %s", core, text));
    endfunction

    // -------------------------------------------------------------------------
    // Transaction state
    // -------------------------------------------------------------------------

    // Active in every cycle of [first, last]
    function bit sure_active(longint unsigned first, longint unsigned last);
      return open && begun && start_high < first && !doomed && end_low > last
             && commit_accepted > last;
    endfunction

    function bit maybe_active(longint unsigned first, longint unsigned last);
      return open && start_low <= last;
    endfunction

    // A decision in [first, last] may belong to the transaction before this one
    function bit straddles(longint unsigned first);
      return previous_end != 0 && first <= previous_end;
    endfunction

    function void begin_accepted(bit chain_policy, int init_level);
      open            = 1;
      begun           = 0;
      tx_serial++;
      start_low       = cycle;
      start_high      = Never;
      end_low         = Never;
      commit_accepted = Never;
      chain           = chain_policy;
      init            = init_level;
      doomed          = 0;
      causes          = '0;
      doom_causes     = '0;
      conflict_event  = 0;
      conflict_answer = 0;
      nack_event      = 0;
      command_event   = 0;
      levels.delete();
      levels.push_back(NoLevel);
      settling.delete();
      settle_until.delete();
      read_sure.delete();
      read_maybe.delete();
      write_maybe.delete();
      tx_touched.delete();
      clear_capacity();
      last_tx_store   = 0;
      stalls.delete();
      recent_nacks.delete();
      held_nacks.delete();
      held_retries.delete();
    endfunction

    // The transaction was active in cycle seen: a held Nack applied by then
    // and a held retry sent by then are certain
    function void alive(longint unsigned seen);
      for (int i = held_nacks.size() - 1; i >= 0; i--) begin
        if (held_nacks[i] + StallStartMax <= seen) begin
          nacks_received.low++;
          held_nacks.delete(i);
        end
      end
      for (int i = held_retries.size() - 1; i >= 0; i--) begin
        if (held_retries[i] <= seen) begin
          retries.low++;
          held_retries.delete(i);
        end
      end
    endfunction

    function void begin_answered(bit ok);
      if (!open) return;
      if (ok) begin
        begun      = 1;
        start_high = cycle;
      end else begin
        open = 0;
      end
    endfunction

    function void abort_command_accepted();
      if (open && end_low == Never) begin
        end_low       = cycle;
        command_event = cycle;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Capacity
    // -------------------------------------------------------------------------

    function void clear_capacity();
      capacity_write.delete();
      capacity_member.delete();
      capacity_l1.delete();
      capacity_l2.delete();
      capacity_due    = 0;
      capacity_reason = "";
    endfunction

    // A commit needs every transactional store written into the L1 with W set,
    // and a W line leaves the L1 only by an abort, so more W lines than ways in
    // one L1 set make an abort certain before the commit point. Every line of
    // an L2 set maps to one L1 set, and a line with R or W set keeps its L2
    // way, in the L1 or as a tracked line, so more such lines than L2 ways do
    // the same.
    function void capacity_line(line_addr_t line, bit write);
      int l1 = l1_set(line);
      int l2 = int'(line % l2_sets);
      if (write && !capacity_write.exists(line)) begin
        capacity_write[line] = 1;
        capacity_l1[l1]++;
        if (capacity_l1[l1] > L1Ways) capacity_predict($sformatf("%0d W lines in L1 set %0d", capacity_l1[l1], l1));
      end
      if (!capacity_member.exists(line)) begin
        capacity_member[line] = 1;
        capacity_l2[l2]++;
        if (capacity_l2[l2] > L2Ways) capacity_predict($sformatf("%0d R or W lines in L2 set %0d", capacity_l2[l2], l2));
      end
    endfunction

    function void capacity_predict(string reason);
      if (capacity_due) return;
      if (verbose) $display("[%0d] conflict model, core %0d: capacity abort due, %s", cycle, core, reason);
      capacity_due    = 1;
      capacity_reason = reason;
      capacity_predicted++;
    endfunction

    function void commit_accepted_now();
      if (open && commit_accepted == Never) commit_accepted = cycle;
    endfunction

    function void doom(abort_cause_e cause, longint unsigned event_cycle, logic [15:0] earlier,
                       string reason);
      if (doomed) return;
      if (verbose) $display("[%0d] conflict model, core %0d: abort due, %s", cycle, core, reason);
      doomed      = 1;
      doom_reason = reason;
      doom_cause  = cause;
      doom_seen   = cycle;
      doom_event  = event_cycle;
      doom_causes = earlier | (16'(1) << cause) | (16'(1) << CauseL1Capacity)
                    | (16'(1) << CauseL2Capacity);
      if (command_event != 0) doom_causes |= (16'(1) << CauseExplicit) | (16'(1) << CauseNesting);
    endfunction

    // Stall spans of the ended transaction, bounded by its end
    function void close_stalls(longint unsigned end_first, longint unsigned end_last, bit aborted);
      span_t           sure_spans[$];
      span_t           maybe_spans[$];
      longint unsigned low;
      longint unsigned high;
      foreach (stalls[i]) begin
        automatic stall_t s     = stalls[i];
        automatic span_t  sure  = '{s.nacked + StallStartMax, s.open ? end_first : s.granted};
        automatic span_t  maybe = '{s.nacked + 1, s.open ? end_last : s.granted + StallEndMax};
        if (sure.last > end_first) sure.last = end_first;
        if (maybe.last > end_last) maybe.last = end_last;
        if (s.sure) sure_spans.push_back(sure);
        maybe_spans.push_back(maybe);
      end
      low  = union_length(sure_spans);
      high = union_length(maybe_spans);
      stall_cycles.low  += low;
      stall_cycles.high += high;
      if (aborted) begin
        futile_cycles.low  += low;
        futile_cycles.high += high;
      end
      stalls.delete();
    endfunction

    function void commit_answered(bit ok);
      if (!open) return;
      if (ok) begin
        if (doomed) error($sformatf("commit answered OK after %s", doom_reason));
        if (capacity_due) error($sformatf("commit answered OK with %s", capacity_reason));
        alive(cycle - 2);
        close_stalls(cycle - 2, cycle - 2, 0);
        if (last_tx_store >= drained_before) drained_before = last_tx_store + 1;

        // Every request of the transaction is done and its stores are written
        // into the L1 by the commit point
        foreach (tx_touched[line]) show_held(line);
        previous_end = cycle - 2;
        open         = 0;
      end
    endfunction

    // The restart is raised: the cause must be one the model allowed
    function void restart_raised(abort_cause_e cause, longint unsigned raised);
      logic [15:0]     allowed;
      longint unsigned event_cycle;
      longint unsigned start;
      int unsigned     limit = AbortPortLimit;
      int              pending[$];
      bit              pending_abort;
      longint unsigned pending_accepted;

      // The abort invalidates every W line and drops the transactional stores
      foreach (write_maybe[line]) drop_held(line);
      tx_store.delete();
      if (!open) begin
        // An abort in the restart window of a command abort is checked by the command model
        previous_end = raised;
        return;
      end

      if (capacity_due && cause inside {CauseL1Capacity, CauseL2Capacity}) capacity_taken++;

      // A lost conflict is answered after the abort, so its SNP may still be unanswered
      pending_levels(pending, pending_abort, pending_accepted);
      allowed = doomed ? doom_causes
                       : (causes | (16'(1) << CauseL1Capacity) | (16'(1) << CauseL2Capacity)
                          | (16'(1) << CauseExplicit) | (16'(1) << CauseNesting));
      if (pending_abort) allowed |= (16'(1) << CauseConflictTx) | (16'(1) << CauseConflictNtx);
      if (!allowed[cause]) begin
        error($sformatf("restart cause %s, the model allows %b%s", cause.name(), allowed,
                        doomed ? $sformatf(" after %s", doom_reason) : ""));
      end

      // Abort latency. A lost conflict is timed from its answer, which follows the
      // abort point, against the 24 cycles the specification gives from that point.
      // The others are timed from their port event against its 30 cycles. A
      // capacity abort is not timed, because its fill may be answered by the L2
      // or follow a store drain, and the ports bound neither.
      event_cycle = 0;
      case (cause)
        CauseExplicit, CauseNesting: event_cycle = command_event;
        CauseUnderflow, CauseNackOrder: event_cycle = nack_event;
        CauseConflictTx, CauseConflictNtx: begin
          if (conflict_answer != 0 && !(pending_abort && pending_accepted > conflict_event)) begin
            event_cycle = conflict_answer;
            limit       = AbortPointLimit;
          end
        end
        default: ;
      endcase
      start = (last_dat > event_cycle) ? last_dat : event_cycle;
      if (event_cycle != 0 && raised >= start) begin
        if (raised - start > abort_worst) abort_worst = raised - start;
        if (raised - start > limit) begin
          error($sformatf("restart %s raised %0d cycles after the later of its event (%0d) and the last DAT flit (%0d), limit %0d",
                          cause.name(), raised - start, event_cycle, last_dat, limit));
        end
      end
      // The abort point lies after the event of a predicted abort or an abort command
      if (doomed && cause == doom_cause) close_stalls(doom_event, raised, 1);
      else if (cause inside {CauseExplicit, CauseNesting} && command_event != 0) close_stalls(command_event, raised, 1);
      else close_stalls(start_high, raised, 1);
      held_nacks.delete();
      held_retries.delete();
      previous_end = raised;
      open         = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Level hypotheses
    // -------------------------------------------------------------------------

    function void drop_settled();
      for (int i = settling.size() - 1; i >= 0; i--) begin
        if (settle_until[i] < cycle) begin
          settling.delete(i);
          settle_until.delete(i);
        end
      end
    endfunction

    function bit settling_has(int level);
      foreach (settling[i]) if (settling[i] == level) return 1;
      return 0;
    endfunction

    function void allowed_levels(output int allowed[$]);
      drop_settled();
      allowed = levels;
      foreach (settling[i]) begin
        if (!has(allowed, settling[i])) allowed.push_back(settling[i]);
      end
    endfunction

    function void set_levels(int next[$], int unsigned settle = LevelSettle);
      foreach (levels[i]) begin
        if (!has(next, levels[i]) && settle != 0) begin
          settling.push_back(levels[i]);
          settle_until.push_back(cycle + settle);
        end
      end
      levels = next.unique();
    endfunction

    // Levels that the decision on a SNP message not yet answered may give
    function void pending_levels(output int found[$], output bit abort_possible,
                                 output longint unsigned accepted);
      int allowed[$];
      found.delete();
      abort_possible = 0;
      accepted       = 0;
      if (!open) return;
      allowed_levels(allowed);
      foreach (snoops[line]) begin
        automatic snoop_t s      = snoops[line];
        automatic bit     member = (s.msg == MsgFwdGetS) ? write_maybe.exists(line)
                                   : (read_maybe.exists(line) || write_maybe.exists(line));
        if (!member) continue;
        foreach (allowed[i]) begin
          for (int stalled = 0; stalled < 2; stalled++) begin
            automatic outcome_t out = receiver_decision(chain, init, core, allowed[i], stalled,
                                                        s.requester, s.requester_level,
                                                        s.requester_tx);
            if (out.kind == OutNack) begin
              found.push_back(out.level);
            end else if (out.cause == CauseConflictTx || out.cause == CauseConflictNtx) begin
              abort_possible = 1;
              if (s.accepted > accepted) accepted = s.accepted;
            end
          end
        end
      end
    endfunction

    // A level seen at a port: every hypothesis but the seen one is dropped
    function void observe_level(int level, string where);
      int allowed[$];
      allowed_levels(allowed);
      if (!has(allowed, level) && level == NoLevel) begin
        // A request without a level shows that the transaction has already ended
        doom(CauseL1Capacity, cycle, causes,
             $sformatf("%s offered without a level at %0d", where, cycle));
        return;
      end
      if (!has(allowed, level)) begin
        automatic int              pending[$];
        automatic bit              abort_possible;
        automatic longint unsigned accepted;
        pending_levels(pending, abort_possible, accepted);
        if (has(pending, level)) return;
        error($sformatf("%s carries level %0d, the model allows %p", where, level, allowed));
        levels.delete();
        levels.push_back(level);
        return;
      end
      if (has(levels, level) && !settling_has(level)) begin
        levels.delete();
        levels.push_back(level);
      end
    endfunction

    // -------------------------------------------------------------------------
    // Stall state
    // -------------------------------------------------------------------------

    function bit stall_sure(longint unsigned first, longint unsigned last);
      foreach (stalls[i]) begin
        if (stalls[i].sure && stalls[i].nacked + StallStartMax <= first
            && (stalls[i].open || stalls[i].granted >= last)) return 1;
      end
      return 0;
    endfunction

    function bit stall_maybe(longint unsigned first, longint unsigned last);
      foreach (stalls[i]) begin
        if (stalls[i].nacked < last
            && (stalls[i].open || stalls[i].granted + StallEndMax >= first)) return 1;
      end
      return 0;
    endfunction

    // -------------------------------------------------------------------------
    // Core ports
    // -------------------------------------------------------------------------

    // Returns whether the store buffer may answer the whole load
    function bit load_accepted(word_addr_t addr, bit tx);
      line_addr_t line = word_to_line(addr);
      access_line(line);
      if (tx && open) read_maybe[line] = cycle;
      if (tx) tx_loads_pending[line]++;
      return (plain_store.exists(addr) && plain_store[addr] >= drained_before)
             || (tx_store.exists(addr) && open && tx_store[addr] == tx_serial);
    endfunction

    // A load answered from the fill of its line may come before the L1
    // install, so only the commit shows its line in the L1, and only when the
    // store buffer cannot have answered it alone
    function void load_answered(word_addr_t addr, bit tx, bit ok, bit buffered);
      line_addr_t line = word_to_line(addr);
      if (tx && tx_loads_pending.exists(line) && tx_loads_pending[line] != 0) begin
        tx_loads_pending[line]--;
        tx_load_answered[line] = cycle;
      end
      if (tx && ok && !buffered && open && begun) tx_touched[line] = 1;
      if (verbose && tx) $display("[%0d] conflict model, core %0d: load %h tx answered %0d", cycle, core, addr, ok);
      if (tx && ok && !buffered && open && begun) capacity_line(line, 0);
      if (tx && ok && open && begun) begin
        read_sure[line]  = cycle;
        read_maybe[line] = cycle;
        alive(cycle - 1);
      end
    endfunction

    function void store_accepted(word_addr_t addr, bit tx);
      line_addr_t line = word_to_line(addr);
      access_line(line);
      if (open && (tx || write_maybe.exists(line))) write_maybe[line] = cycle;
      if (tx && open && begun && start_high < cycle) begin
        tx_store[addr]   = tx_serial;
        last_tx_store    = cycle;
        tx_touched[line] = 1;
        if (commit_accepted > cycle) capacity_line(line, 1);
      end else if (!tx) begin
        plain_store[addr] = cycle;
      end
    endfunction

    // -------------------------------------------------------------------------
    // L1 residence
    // -------------------------------------------------------------------------

    // Lines enter the L1 only through this core's own accesses, and a fill
    // evicts only from a full set, so a set that has seen at most L1Ways lines
    // since reset never evicts. Its L2 sets hold no more lines than that, so
    // the L2 never evicts them either.
    function void access_line(line_addr_t line);
      if (accessed.exists(line)) return;
      accessed[line] = 1;
      l1_count[l1_set(line)]++;
    endfunction

    function int l1_set(line_addr_t line);
      return int'(line % l1_sets);
    endfunction

    function bit l1_crowded(line_addr_t line);
      return l1_count.exists(l1_set(line)) && l1_count[l1_set(line)] > L1Ways;
    endfunction

    function void show_held(line_addr_t line);
      if (!held.exists(line)) held[line] = cycle;
    endfunction

    function void drop_held(line_addr_t line);
      held.delete(line);
    endfunction

    // The line was in the L1 in cycle when. A W bit shown by a Nack holds the
    // line until the transaction ends, whatever the set has seen.
    function bit held_at(line_addr_t line, longint unsigned when);
      if (write_sure(line, when)) return 1;
      return held.exists(line) && held[line] <= when && !l1_crowded(line);
    endfunction

    // W set before cycle when, in the open transaction
    function bit write_sure(line_addr_t line, longint unsigned when);
      return write_shown.exists(line) && write_shown[line] < when && open
             && write_shown_serial[line] == tx_serial;
    endfunction

    // -------------------------------------------------------------------------
    // Fabric
    // -------------------------------------------------------------------------

    // A request first offered on REQ carries the level of that cycle
    function void request_offered(fab_flit_t flit);
      int level = level_of(flit.hdr.level);
      if (!(flit.hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade})) return;
      if (flit.hdr.tx && open && begun && chain && !doomed && start_high < cycle) begin
        observe_level(level, $sformatf("%s %h", flit.hdr.msg.name(), flit.hdr.addr));
      end else if (level != NoLevel && !(open && chain)) begin
        error($sformatf("%s %h carries level %0d outside a chain-level transaction",
                        flit.hdr.msg.name(), flit.hdr.addr, level));
      end
    endfunction

    function void request_sent(fab_flit_t flit);
      request_t entry;
      line_addr_t line = flit.hdr.addr;
      if (flit.hdr.msg inside {MsgPutM, MsgPutE}) drop_held(line);
      if (!(flit.hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade})) return;
      // An ownership request may leave for a line whose load miss waits to retry,
      // so only a GetS after a Nacked GetS is a certain retry. The end of the
      // transaction cancels the retry, so a GetS of a later one is a new miss.
      if (nacked_line.exists(line)) begin
        retries.high++;
        if ((flit.hdr.msg == MsgGetS) == nacked_load[line]) begin
          if (nacked_sure[line] && sure_active(cycle, cycle) && open
              && nacked_serial[line] == tx_serial) begin
            held_retries.push_back(cycle);
          end
          nacked_line.delete(line);
          nacked_sure.delete(line);
          nacked_load.delete(line);
          nacked_serial.delete(line);
        end
      end
      entry.msg       = flit.hdr.msg;
      entry.tx        = flit.hdr.tx;
      entry.level     = level_of(flit.hdr.level);
      entry.sent      = cycle;
      entry.tx_serial = open ? tx_serial : 0;
      requests[line]  = entry;
    endfunction

    function void snoop_accepted(fab_flit_t flit);
      snoop_t entry;
      entry.msg             = flit.hdr.msg;
      entry.requester       = flit.hdr.core_id;
      entry.requester_level = level_of(flit.hdr.level);
      entry.requester_tx    = flit.hdr.tx;
      entry.accepted        = cycle;
      entry.rsp_held        = 0;
      snoops[flit.hdr.addr] = entry;
    endfunction

    // RSP held by backpressure does not count against the forward limit
    function void rsp_held();
      foreach (snoops[line]) snoops[line].rsp_held++;
    endfunction

    // The first flit of the answer to a SNP message is valid
    function void answer_offered(fab_flit_t flit);
      line_addr_t      line = flit.hdr.addr;
      snoop_t          s;
      bit              member_sure;
      bit              member_maybe;
      bit              active_sure;
      bit              active_maybe;
      bit              stalled_sure;
      bit              stalled_maybe;
      int              allowed[$];
      outcome_t        outcomes[$];
      bit              none_allowed;
      bit              abort_allowed;
      bit              nack_allowed;
      abort_cause_e    abort_cause;
      int              nack_levels[$];
      longint unsigned latency;

      if (!snoops.exists(line)) begin
        error($sformatf("%s %h answers no SNP message", flit.hdr.msg.name(), line));
        return;
      end
      s = snoops[line];
      snoops.delete(line);
      if (flit.hdr.msg == MsgNack) nacks_sent++;
      decisions++;

      if (s.msg == MsgFwdGetS) begin
        member_sure  = write_sure(line, s.accepted);
        member_maybe = write_maybe.exists(line);
      end else begin
        member_sure  = (read_sure.exists(line) && read_sure[line] < s.accepted)
                       || write_sure(line, s.accepted);
        member_maybe = read_maybe.exists(line) || write_maybe.exists(line);
      end
      active_sure  = sure_active(s.accepted, cycle);
      active_maybe = maybe_active(s.accepted, cycle) || straddles(s.accepted);

      // Forward latency of a conflict on a line the L1 holds. Every Nack is a
      // conflict, and any other answer is one when membership and activity are
      // certain.
      if (s.msg != MsgInv && ((active_sure && member_sure) || flit.hdr.msg == MsgNack)) begin
        automatic bit timed = held_at(line, s.accepted);
        if (flit.hdr.msg == MsgNack) begin
          forward_nacks++;
          if (timed) forward_nacks_timed++;
        end
        if (timed) begin
          latency = cycle - s.accepted - s.rsp_held;
          forwards_timed++;
          if (latency > forward_worst) forward_worst = latency;
          if (latency > ForwardLimit) begin
            error($sformatf("conflicting %s %h accepted at %0d answered %s after %0d cycles, limit %0d",
                            s.msg.name(), line, s.accepted, flit.hdr.msg.name(), latency,
                            ForwardLimit));
          end
        end
      end

      // A Nack leaves the line as it was. An Ack or AckData of FwdGetX or Inv
      // leaves it invalid, and a FwdGetS leaves it shared.
      if (flit.hdr.msg != MsgNack && s.msg != MsgFwdGetS) drop_held(line);

      // A Nack found set bits in the L1, in a granted fill of a line the L1
      // holds, or in a fill the snoop waited for, so the line is in the L1 from
      // now. A transactional load in the L1 pipeline may count as R before its
      // miss has a fill, so a Nack that may have counted one shows nothing.
      if (flit.hdr.msg == MsgNack
          && (s.msg == MsgFwdGetS
              || !((tx_loads_pending.exists(line) && tx_loads_pending[line] != 0)
                   || (tx_load_answered.exists(line) && tx_load_answered[line] >= s.accepted)))) begin
        show_held(line);
      end

      if (straddles(s.accepted) && flit.hdr.msg == MsgNack) begin
        // The decision may belong to the ended transaction
        unchecked++;
        return;
      end

      none_allowed  = !(active_sure && member_sure);
      nack_allowed  = 0;
      abort_allowed = 0;
      abort_cause   = s.requester_tx ? CauseConflictTx : CauseConflictNtx;
      if (active_maybe && member_maybe && open) begin
        allowed_levels(allowed);
        stalled_sure  = stall_sure(s.accepted, cycle);
        stalled_maybe = stall_maybe(s.accepted, cycle);
        foreach (allowed[i]) begin
          for (int stalled = 0; stalled < 2; stalled++) begin
            automatic outcome_t out;
            if (stalled == 0 && stalled_sure) continue;
            if (stalled == 1 && !stalled_maybe) continue;
            out = receiver_decision(chain, init, core, allowed[i], stalled, s.requester,
                                    s.requester_level, s.requester_tx);
            if (out.kind == OutNack) begin
              nack_allowed = 1;
              nack_levels.push_back(out.level);
            end else begin
              abort_allowed = 1;
            end
          end
        end
      end

      if (flit.hdr.msg == MsgNack) begin
        automatic int level = level_of(flit.hdr.level);
        if (!nack_allowed || !has(nack_levels, level)) begin
          error($sformatf("Nack %h at level %0d to %s of core %0d (level %0d, tx %0d), the model allows %s",
                          line, level, s.msg.name(), s.requester, s.requester_level,
                          s.requester_tx, nack_allowed ? $sformatf("Nack at %p", nack_levels)
                                                       : "no Nack"));
        end
        // Decisions on two lines can leave RSP out of their order, so the level
        // before the last change stays allowed for a while, and a late Nack that
        // shows only that level leaves the current one alone
        if (has(levels, level) || !settling_has(level)) begin
          automatic int next[$];
          next.push_back(level);
          set_levels(next);
        end
        if (s.msg == MsgFwdGetS && open && !write_sure(line, Never)) begin
          write_shown[line]        = cycle;
          write_shown_serial[line] = tx_serial;
        end
        nack_after_decision(s.accepted, level);
        return;
      end

      // Ack or AckData: no conflict, a lost conflict, or a transaction already ended
      // A SNP message accepted before the abort was seen may have been decided first
      if (abort_allowed && doomed && s.accepted <= doom_seen) doom_causes |= 16'(1) << abort_cause;
      if (abort_allowed) begin
        causes |= 16'(1) << abort_cause;
        conflict_event  = s.accepted;
        conflict_answer = cycle;
      end
      if (!none_allowed) begin
        automatic string reason = $sformatf("%s answered %s to %s %h of core %0d accepted at %0d",
                                            abort_allowed ? "a lost conflict" : "a conflict",
                                            flit.hdr.msg.name(), s.msg.name(), line, s.requester,
                                            s.accepted);
        doom(abort_allowed ? abort_cause : CauseL1Capacity, s.accepted, causes, reason);
      end
    endfunction

    // A received Nack is applied up to StallStartMax cycles after its DAT
    // flit, so it may meet the level of a decision on a SNP message accepted
    // up to then
    function void nack_after_decision(longint unsigned accepted, int level);
      for (int i = recent_nacks.size() - 1; i >= 0; i--) begin
        automatic received_nack_t r = recent_nacks[i];
        automatic outcome_t       out;
        if (r.accepted + StallStartMax < accepted) continue;
        out = requester_rule(init, core, level, r.nacker, r.nacker_level, r.request_level);
        if (out.kind == OutAbort) begin
          allow_cause(out.cause, r.accepted);
          if (r.accepted > nack_event) nack_event = r.accepted;
        end
      end
      drop_recent_nacks();
    endfunction

    // A Nack can no longer meet a decision once every SNP message still
    // unanswered was accepted after its application window
    function void drop_recent_nacks();
      longint unsigned oldest = cycle;
      foreach (snoops[line]) if (snoops[line].accepted < oldest) oldest = snoops[line].accepted;
      for (int i = recent_nacks.size() - 1; i >= 0; i--) begin
        if (recent_nacks[i].accepted + StallStartMax < oldest) recent_nacks.delete(i);
      end
    endfunction

    // A cause that one order of two events inside the block gives
    function void allow_cause(abort_cause_e cause, longint unsigned event_cycle);
      causes |= 16'(1) << cause;
      if (doomed && event_cycle <= doom_seen) doom_causes |= 16'(1) << cause;
    endfunction

    function void dat_accepted(fab_flit_t flit);
      line_addr_t line = flit.hdr.addr;
      last_dat = cycle;
      if (flit.hdr.msg inside {MsgData, MsgGrant}) begin
        if (flit.hdr.msg == MsgGrant || flit.hdr.beat) begin
          foreach (stalls[i]) begin
            if (stalls[i].open && stalls[i].line == line) begin
              stalls[i].open    = 0;
              stalls[i].granted = cycle;
            end
          end
          requests.delete(line);
        end
      end else if (flit.hdr.msg == MsgNack) begin
        // A Nack of an Upgrade invalidates a line kept without permission
        if (requests.exists(line) && requests[line].msg != MsgGetS) drop_held(line);
        nack_received(flit);
      end
    endfunction

    function void nack_received(fab_flit_t flit);
      line_addr_t  line = flit.hdr.addr;
      request_t    request;
      bit          applies_sure;
      bit          applies_maybe;
      int          current[$];
      int          next[$];
      bit          abort_possible = 0;
      bit          keep_possible  = 0;
      abort_cause_e cause = CauseNone;
      stall_t      stall;
      int          pending[$];
      bit          pending_abort;
      longint unsigned pending_accepted;
      received_nack_t received;

      if (!requests.exists(line)) begin
        error($sformatf("Nack %h with no request outstanding", line));
        return;
      end
      request = requests[line];
      requests.delete(line);
      nacked_line[line]   = 1;
      nacked_load[line]   = request.msg == MsgGetS;
      nacked_serial[line] = tx_serial;

      // Only a transactional load or drain miss of the active transaction is applied
      applies_maybe = request.tx && open && request.tx_serial == tx_serial;
      applies_sure  = applies_maybe && request.msg == MsgGetS && sure_active(cycle, cycle)
                      && request.sent > start_high;
      nacked_sure[line] = applies_sure;
      if (!applies_maybe) return;

      nacks_received.high++;
      if (applies_sure) held_nacks.push_back(cycle);
      stall.line    = line;
      stall.sure    = applies_sure;
      stall.load    = request.msg == MsgGetS;
      stall.nacked  = cycle;
      stall.granted = Never;
      stall.open    = 1;
      stalls.push_back(stall);
      if (!chain) return;

      allowed_levels(current);
      if (!applies_sure) next = levels;
      foreach (current[i]) begin
        automatic outcome_t out = requester_rule(init, core, current[i], flit.hdr.core_id,
                                                 level_of(flit.hdr.level), request.level);
        if (out.kind == OutAbort) begin
          abort_possible = 1;
          cause          = out.cause;
          causes |= 16'(1) << out.cause;
        end else begin
          keep_possible = 1;
          next.push_back(out.level);
        end
      end
      if (abort_possible) nack_event = cycle;

      // A SNP message accepted earlier may be decided before this Nack is
      // applied, and its answer then sets the level that the Nack meets
      pending_levels(pending, pending_abort, pending_accepted);
      foreach (pending[i]) begin
        automatic outcome_t out = requester_rule(init, core, pending[i], flit.hdr.core_id,
                                                 level_of(flit.hdr.level), request.level);
        if (out.kind == OutAbort) begin
          allow_cause(out.cause, cycle);
          nack_event = cycle;
        end else begin
          keep_possible = 1;
        end
      end
      received.accepted      = cycle;
      received.nacker        = flit.hdr.core_id;
      received.nacker_level  = level_of(flit.hdr.level);
      received.request_level = request.level;
      recent_nacks.push_back(received);

      if (applies_sure && !keep_possible) begin
        doom(cause, cycle, causes, $sformatf("a Nack %h from core %0d at level %0d accepted at %0d",
                                             line, flit.hdr.core_id, level_of(flit.hdr.level),
                                             cycle));
      end else if (next.size() != 0) begin
        set_levels(next);
      end
    endfunction

  endclass

  cru_model cru_models[NumCores];

  function automatic cru_model cru_of(int core);
    if (cru_models[core] == null) cru_models[core] = new(core);
    return cru_models[core];
  endfunction

endpackage
