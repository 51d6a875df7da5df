// =============================================================================
// bft_ref_pkg.sv : transaction-level reference model and checkers
// =============================================================================

package bft_ref_pkg;

  import bft_pkg::*;
  import bft_tb_pkg::*;

  // ===========================================================================
  // Memory order of plain loads and stores
  // ===========================================================================

  // Every store accepted at a store port, in acceptance order
  typedef struct {
    int              core;
    longint unsigned accepted;
    word_t           data;
    byte_mask_t      mask;
    logic            tx;
  } write_t;

  write_t write_log[word_addr_t][$];

  // Home memory at the last reset; lines absent here hold init_line()
  line_data_t base_memory[line_addr_t];

  function automatic word_t base_word(word_addr_t addr);
    line_addr_t line = word_to_line(addr);
    if (base_memory.exists(line)) return base_memory[line][addr[WordIdxWidth-1:0]*WordWidth+:WordWidth];
    return init_word(addr);
  endfunction

  // Cycles at which a core gave up its copy of a line (Ack or AckData to Inv
  // or FwdGetX) and last received one (Data or Grant)
  longint unsigned copy_lost[NumCores][line_addr_t];
  longint unsigned copy_filled[NumCores][line_addr_t];

  // Coherence order of a line, as the home grants ownership. Period 0 is the
  // memory at the last reset; each later period runs from a grant of E or M to
  // the owner's release, whose data is the line at the end of the period.
  typedef struct {
    int              owner;
    longint unsigned granted;
    longint unsigned released;
    bit              ended;
    line_data_t      data;
  } period_t;

  period_t periods[line_addr_t][$];

  // Indices into write_log of each core's stores to a word
  int own_stores[word_addr_t][int][$];

  // Lines whose order was lost, checked against any store instead
  bit order_lost[line_addr_t];

  // Latest position each core has read of each byte, with the answer cycle
  typedef struct {
    longint unsigned answered;
    longint unsigned position;
  } read_mark_t;

  read_mark_t read_marks[NumCores][word_addr_t][ByteMaskWidth][$];

  // Plain loads checked, and those with a release before their acceptance
  int unsigned ordered_loads;
  int unsigned ordered_after_release;

  function automatic void reset_memory_order();
    write_log.delete();
    own_stores.delete();
    periods.delete();
    order_lost.delete();
    base_memory = home_memory;
    foreach (copy_lost[core]) begin
      copy_lost[core].delete();
      copy_filled[core].delete();
      read_marks[core].delete();
    end
  endfunction

  function automatic void order_grant(line_addr_t line, int owner);
    period_t period;
    period.owner    = owner;
    period.granted  = cycle;
    period.released = 0;
    period.ended    = 0;
    period.data     = '0;
    periods[line].push_back(period);
  endfunction

  function automatic void order_release(line_addr_t line, int owner, line_data_t data);
    int last;
    if (!periods.exists(line) || periods[line].size() == 0) return;
    last = periods[line].size() - 1;
    if (periods[line][last].owner != owner || periods[line][last].ended) return;
    periods[line][last].ended    = 1;
    periods[line][last].released = cycle;
    periods[line][last].data     = data;
  endfunction

  // Positions in the order: store i of period j at (2j) * Span + i + 1, the
  // release of period j at (2j + 1) * Span, the memory at the reset at Span
  localparam longint unsigned Span = 64'h1_0000_0000;

  // Every position of the order at which byte b of addr may hold value
  function automatic void positions_of(word_addr_t addr, int b, byte value,
                                       output longint unsigned found[$]);
    line_addr_t line = word_to_line(addr);
    int         word = int'(addr[WordIdxWidth-1:0]);
    found.delete();
    if (base_word(addr)[b*8+:8] == value) found.push_back(Span);
    if (!periods.exists(line)) return;
    foreach (periods[line][j]) begin
      automatic period_t         period  = periods[line][j];
      automatic longint unsigned earlier = 0;
      if (period.ended && period.data[word*WordWidth+b*8+:8] == value) begin
        found.push_back((2 * (j + 1) + 1) * Span);
      end

      // Stores of the owner accepted before the release, back to its previous period
      for (int k = j - 1; k >= 0; k--) begin
        if (periods[line][k].owner == period.owner) begin
          earlier = periods[line][k].granted;
          break;
        end
      end
      if (!own_stores.exists(addr) || !own_stores[addr].exists(period.owner)) continue;
      foreach (own_stores[addr][period.owner][n]) begin
        automatic int     index = own_stores[addr][period.owner][n];
        automatic write_t entry = write_log[addr][index];
        if (entry.accepted < earlier) continue;
        if (period.ended && entry.accepted >= period.released) break;
        if (entry.mask[b] && entry.data[b*8+:8] == value) begin
          found.push_back(2 * (j + 1) * Span + index + 1);
        end
      end
    end
  endfunction

  // Earliest position of an own store, in the first period of its core that
  // began after the core's previous period and was not released before the
  // store. None exists while the core has not owned the line since the store,
  // so the store cannot have left the store buffer.
  function automatic bit own_store_position(word_addr_t addr, int core, int index,
                                            output longint unsigned position);
    line_addr_t      line     = word_to_line(addr);
    write_t          entry    = write_log[addr][index];
    longint unsigned earlier  = 0;
    position = 0;
    if (!periods.exists(line)) return 0;
    foreach (periods[line][j]) begin
      automatic period_t period = periods[line][j];
      if (period.owner != core) continue;
      if (entry.accepted >= earlier && !(period.ended && entry.accepted >= period.released)) begin
        position = 2 * (j + 1) * Span + index + 1;
        return 1;
      end
      earlier = period.granted;
    end
    return 0;
  endfunction

  // A plain load against the coherence order of its word. The value must not
  // have been overwritten by a release before the load was accepted, and must
  // not lie before a value the same core read by the acceptance.
  function automatic bit check_ordered_load(int core, word_addr_t addr, longint unsigned accepted,
                                            word_t data, output string why);
    line_addr_t      line   = word_to_line(addr);
    longint unsigned floor  = Span;
    if (order_lost.exists(line)) return check_plain_load(core, addr, accepted, data, why);

    // Latest release before the acceptance
    if (periods.exists(line)) begin
      foreach (periods[line][j]) begin
        if (periods[line][j].ended && periods[line][j].released < accepted) begin
          floor = (2 * (j + 1) + 1) * Span;
        end
      end
    end

    ordered_loads++;
    if (floor > Span) ordered_after_release++;
    for (int b = 0; b < ByteMaskWidth; b++) begin
      automatic byte             value     = data[b*8+:8];
      automatic bit              own_found = 0;
      automatic byte             own_value;
      automatic longint unsigned found[$];
      automatic longint unsigned lowest    = '1;
      automatic longint unsigned highest   = 0;
      automatic longint unsigned seen      = 0;
      automatic int              own_index = 0;
      automatic longint unsigned own_floor = 0;

      // The youngest older own store may still be forwarded by the store buffer
      if (own_stores.exists(addr) && own_stores[addr].exists(core)) begin
        foreach (own_stores[addr][core][n]) begin
          automatic write_t entry = write_log[addr][own_stores[addr][core][n]];
          if (entry.accepted >= accepted) break;
          if (entry.mask[b]) begin
            own_found = 1;
            own_value = entry.data[b*8+:8];
            own_index = own_stores[addr][core][n];
          end
        end
      end
      if (own_found && own_value == value) continue;

      // Otherwise the own store must have left the store buffer, and the value
      // must not lie before it. A committed store is logged at its response,
      // which can follow a release of the line, so only plain stores count.
      if (own_found && !write_log[addr][own_index].tx) begin
        if (!own_store_position(addr, core, own_index, own_floor)) begin
          why = $sformatf("byte %0d is %02h, but the own store of %02h accepted at %0d is still in the store buffer",
                          b, value, own_value, write_log[addr][own_index].accepted);
          return 0;
        end
      end

      positions_of(addr, b, value, found);
      if (found.size() == 0) begin
        why = $sformatf("byte %0d is %02h, which no store or release of the line holds", b, value);
        return 0;
      end
      foreach (found[i]) begin
        if (found[i] < lowest) lowest = found[i];
        if (found[i] > highest) highest = found[i];
      end
      if (highest < floor) begin
        why = $sformatf("byte %0d is %02h, overwritten by the release at position %0h before cycle %0d",
                        b, value, floor, accepted);
        return 0;
      end
      if (highest < own_floor) begin
        why = $sformatf("byte %0d is %02h at position %0h or before, older than the own store of %02h at position %0h",
                        b, value, highest, own_value, own_floor);
        return 0;
      end
      foreach (read_marks[core][addr][b][i]) begin
        if (read_marks[core][addr][b][i].answered < accepted
            && read_marks[core][addr][b][i].position > seen) begin
          seen = read_marks[core][addr][b][i].position;
        end
      end
      if (highest < seen) begin
        why = $sformatf("byte %0d is %02h at position %0h or before, after this core read position %0h",
                        b, value, highest, seen);
        return 0;
      end
      read_marks[core][addr][b].push_back('{cycle, lowest});
      if (read_marks[core][addr][b].size() > 8) void'(read_marks[core][addr][b].pop_front());
    end
    return 1;
  endfunction

  // A plain load accepted after its core gave up the line, answered before a
  // new copy arrived, read a stale copy. Words with an own store are skipped
  // because the store buffer may still forward them.
  function automatic bit stale_copy(int core, word_addr_t addr, longint unsigned accepted);
    line_addr_t      line = word_to_line(addr);
    longint unsigned lost;
    if (!copy_lost[core].exists(line)) return 0;
    lost = copy_lost[core][line];
    if (accepted <= lost) return 0;
    if (copy_filled[core].exists(line) && copy_filled[core][line] > lost) return 0;
    if (write_log.exists(addr)) begin
      for (int i = 0; i < write_log[addr].size(); i++) begin
        if (write_log[addr][i].core == core) return 0;
      end
    end
    return 1;
  endfunction

  function automatic void record_store(int core, st_req_t request);
    write_t entry;
    entry.core     = core;
    entry.accepted = cycle;
    entry.data     = request.data;
    entry.mask     = request.mask;
    entry.tx       = request.tx;
    write_log[request.addr].push_back(entry);
    own_stores[request.addr][core].push_back(write_log[request.addr].size() - 1);
  endfunction

  // A plain load returns, byte by byte, the youngest older store of its own core
  // or a store of another core. With no older own store the value at the last
  // reset is also allowed. A same-cycle own store is younger than the load.
  function automatic bit check_plain_load(int core, word_addr_t addr, longint unsigned accepted,
                                          word_t data, output string why);
    for (int b = 0; b < ByteMaskWidth; b++) begin
      byte allowed[$];
      bit  own_found = 0;
      byte own_value;
      byte value = data[b*8+:8];
      bit  hit = 0;

      if (write_log.exists(addr)) begin
        for (int i = 0; i < write_log[addr].size(); i++) begin
          automatic write_t entry = write_log[addr][i];
          if (!entry.mask[b]) continue;
          if (entry.core == core) begin
            if (entry.accepted < accepted) begin
              own_found = 1;
              own_value = entry.data[b*8+:8];
            end
          end else begin
            allowed.push_back(entry.data[b*8+:8]);
          end
        end
      end
      if (own_found) allowed.push_back(own_value);
      else allowed.push_back(base_word(addr)[b*8+:8]);

      foreach (allowed[i]) if (allowed[i] == value) hit = 1;
      if (!hit) begin
        why = $sformatf("byte %0d is %02h, allowed %p", b, value, allowed);
        return 0;
      end
    end
    return 1;
  endfunction

  // ===========================================================================
  // Command port and transaction state of one core
  // ===========================================================================

  typedef struct {
    cmd_status_e status;
    depth_t      depth;
  } cmd_outcome_t;

  class core_model;
    int          core;
    int unsigned depth;
    bit          abort_seen;
    bit          restart_due;
    abort_cause_e expect_cause;
    sw_code_t     expect_code;
    bit           cause_fixed;
    bit           requester_wins;
    bit           drops_uncertain;
    bit           async_aborts;

    int unsigned commits;
    int unsigned aborts[NumCauses];
    int unsigned dropped_stores;

    function new(int core_index);
      core = core_index;
      reset();
      clear_counts();
    endfunction

    function void reset();
      depth        = 0;
      abort_seen   = 0;
      restart_due  = 0;
      cause_fixed  = 0;
      expect_cause = CauseNone;
      expect_code  = '0;
    endfunction

    function void clear_counts();
      commits         = 0;
      dropped_stores  = 0;
      drops_uncertain = 0;
      foreach (aborts[c]) aborts[c] = 0;
    endfunction

    function bit active();
      return depth != 0;
    endfunction

    // Check a command response and move the model
    function bit command(cmd_req_t request, cmd_rsp_t response, output string why);
      cmd_outcome_t allowed[$];
      cmd_outcome_t outcome;
      bit           hit = 0;

      case (request.op)
        CmdBegin: begin
          if (restart_due) allowed.push_back('{CmdAborted, 0});
          else if (depth == DepthMax) allowed.push_back('{CmdAborted, 0});
          else if (depth == 0) allowed.push_back('{CmdOk, 1});
          else begin
            allowed.push_back('{CmdOk, depth_t'(depth + 1)});
            allowed.push_back('{CmdAborted, 0});
          end
        end
        CmdCommit: begin
          if (restart_due) allowed.push_back('{CmdAborted, 0});
          else if (depth == 0) allowed.push_back('{CmdError, 0});
          else begin
            allowed.push_back('{CmdOk, depth_t'(depth - 1)});
            allowed.push_back('{CmdAborted, 0});
          end
        end
        CmdAbort: begin
          if (restart_due) allowed.push_back('{CmdAborted, 0});
          else if (depth == 0) allowed.push_back('{CmdError, 0});
          else allowed.push_back('{CmdAborted, 0});
        end
        default: begin
          if (restart_due) allowed.push_back('{CmdAborted, 0});
          else allowed.push_back('{CmdError, depth_t'(depth)});
          if (depth != 0 && !restart_due) allowed.push_back('{CmdAborted, 0});
        end
      endcase

      foreach (allowed[i]) begin
        if (allowed[i].status == response.status && allowed[i].depth == response.depth) hit = 1;
      end
      if (!hit) begin
        why = $sformatf("%s at depth %0d answered %s depth %0d, allowed %p", request.op.name(),
                        depth, response.status.name(), response.depth, allowed);
        return 0;
      end

      // Explicit and nesting aborts fix the cause unless another abort came first
      if (response.status == CmdAborted && !restart_due && depth != 0) begin
        if (!abort_seen && request.op inside {CmdBegin, CmdCommit, CmdAbort}) begin
          cause_fixed  = (request.op == CmdAbort) || (request.op == CmdBegin && depth == DepthMax);
          expect_cause = (request.op == CmdAbort) ? CauseExplicit : CauseNesting;
          expect_code  = (request.op == CmdAbort) ? request.code : '0;
        end
        restart_due = 1;
      end
      if (response.status == CmdOk) begin
        if (request.op == CmdCommit && depth == 1) commits++;
        depth = response.depth;
      end else if (response.status == CmdAborted) begin
        depth = 0;
      end
      return 1;
    endfunction

    // The restart handshake ends every abort, seen or not by a command
    function bit restart(restart_t info, output string why);
      aborts[info.cause]++;
      if (!cause_fixed) drops_uncertain = 1;
      if (info.cause == CauseNone || int'(info.cause) >= NumCauses) begin
        why = $sformatf("restart with cause %0d", info.cause);
        return 0;
      end
      // With conflicts possible, an abort ahead of the command keeps its own cause
      if (cause_fixed && async_aborts && info.cause inside {CauseConflictTx, CauseConflictNtx,
          CauseL1Capacity, CauseL2Capacity, CauseUnderflow, CauseNackOrder}) begin
        cause_fixed = 0;
      end
      if (cause_fixed && (info.cause != expect_cause || info.code != expect_code)) begin
        why = $sformatf("restart cause %s code %0d, expected %s code %0d",
                        info.cause.name(), info.code, expect_cause.name(), expect_code);
        cause_fixed = 0;
        return 0;
      end
      if (!cause_fixed && info.cause inside {CauseNesting, CauseExplicit}) begin
        why = $sformatf("restart cause %s with no such command", info.cause.name());
        return 0;
      end
      if (requester_wins && info.cause inside {CauseUnderflow, CauseNackOrder}) begin
        why = $sformatf("restart cause %s under the requester-wins policy", info.cause.name());
        return 0;
      end
      depth       = 0;
      abort_seen  = 0;
      restart_due = 0;
      cause_fixed = 0;
      return 1;
    endfunction

    function void abort_noticed();
      abort_seen  = 1;
      restart_due = 1;
      depth       = 0;
    endfunction
  endclass

  core_model cores[NumCores];

  // ===========================================================================
  // APB registers
  // ===========================================================================

  localparam int unsigned RegCtrl        = 'h000;
  localparam int unsigned RegInitLevel   = 'h004;
  localparam int unsigned RegBackoffMin  = 'h008;
  localparam int unsigned RegBackoffMax  = 'h00C;
  localparam int unsigned RegStatus      = 'h010;
  localparam int unsigned RegLastAbort   = 'h014;
  localparam int unsigned RegCommits     = 'h100;
  localparam int unsigned RegAborts      = 'h104;
  localparam int unsigned RegNacksSent   = 'h130;
  localparam int unsigned RegNacksRecv   = 'h134;
  localparam int unsigned RegRetries     = 'h138;
  localparam int unsigned RegStall       = 'h13C;
  localparam int unsigned RegFutile      = 'h140;
  localparam int unsigned RegDropped     = 'h144;
  localparam int unsigned RegSigInserts  = 'h148;
  localparam int unsigned RegSigConflict = 'h14C;

  // Under requester-wins no Nack is sent, received or retried
  bit requester_wins_all;

  class apb_model;
    logic [31:0] ctrl;
    logic [31:0] init_level;
    logic [31:0] backoff_min;
    logic [31:0] backoff_max;
    logic [31:0] last_abort;
    bit          exact_counts;
    bit          sig_used;

    function new();
      reset();
    endfunction

    function void reset();
      ctrl         = 32'h1;
      init_level   = 32'd32;
      backoff_min  = 32'd4;
      backoff_max  = 32'd64;
      last_abort   = '0;
      exact_counts = 1;
      sig_used     = 0;
    endfunction

    function bit decoded(int unsigned addr);
      if (addr inside {RegCtrl, RegInitLevel, RegBackoffMin, RegBackoffMax, RegStatus,
                       RegLastAbort}) return 1;
      if (addr > RegAborts + 4 * (NumCauses - 2) && addr < RegNacksSent) return 0;
      return addr >= RegCommits && addr <= RegSigConflict && addr[1:0] == 2'b00;
    endfunction

    function void write(int unsigned addr, logic [31:0] data, core_model state);
      if (!decoded(addr)) return;
      case (addr)
        RegCtrl:       ctrl        = data & 32'h3;
        RegInitLevel:  init_level  = data & 32'h3F;
        RegBackoffMin: backoff_min = data & 32'hFFFF;
        RegBackoffMax: backoff_max = data & 32'hFFFF;
        default: begin
          if (addr == RegCommits) state.commits = 0;
          else if (addr >= RegAborts && addr < RegNacksSent) state.aborts[(addr - RegAborts) / 4 + 1] = 0;
          else if (addr == RegDropped) state.dropped_stores = 0;
        end
      endcase
    endfunction

    // Expected read data; known is cleared where the model cannot tell
    function logic [31:0] read(int unsigned addr, core_model state, output bit known);
      known = 1;
      case (addr)
        RegCtrl:       return ctrl;
        RegInitLevel:  return init_level;
        RegBackoffMin: return backoff_min;
        RegBackoffMax: return backoff_max;
        RegStatus: begin
          known = !state.active();
          return '0;
        end
        RegLastAbort:  return last_abort;
        RegCommits:    begin
          known = exact_counts;
          return state.commits;
        end
        RegDropped:    begin
          known = exact_counts && !state.drops_uncertain;
          return state.dropped_stores;
        end
        default: begin
          if (addr >= RegAborts && addr < RegNacksSent) begin
            known = exact_counts;
            return state.aborts[(addr - RegAborts) / 4 + 1];
          end
          // Signature counters stay at zero until a transaction begins with the enable set
          if (addr inside {RegSigInserts, RegSigConflict}) begin
            known = !sig_used;
            return '0;
          end
          known = exact_counts && requester_wins_all;
          return '0;
        end
      endcase
    endfunction
  endclass

  apb_model registers[NumCores];

  // Models are made on first use, so no process depends on initial block order
  function automatic apb_model regs_of(int core);
    if (registers[core] == null) registers[core] = new();
    return registers[core];
  endfunction

  function automatic core_model core_of(int core);
    if (cores[core] == null) cores[core] = new(core);
    return cores[core];
  endfunction

  // ===========================================================================
  // Serializability of committed transactions
  // ===========================================================================

  typedef struct {
    word_addr_t addr;
    word_t      data;
    bit         write;
  } access_t;

  typedef struct {
    longint unsigned stamp;
    int              core;
    access_t         accesses[$];
  } committed_t;

  committed_t committed[$];

  // Commits of one cycle replay in core ID order; a fallback body follows its lock
  localparam int unsigned StampsPerCycle = 2 * NumCores;

  function automatic longint unsigned commit_stamp(int core, bit fallback_body = 0);
    return cycle * StampsPerCycle + 2 * core + fallback_body;
  endfunction

  function automatic void record_commit(longint unsigned stamp, int core, access_t accesses[$]);
    committed_t entry;
    entry.stamp    = stamp;
    entry.core     = core;
    entry.accesses = accesses;
    committed.push_back(entry);
    if (stamp / StampsPerCycle > last_commit && last_commit != 0) begin
      if (stamp / StampsPerCycle - last_commit > max_commit_gap) begin
        max_commit_gap = stamp / StampsPerCycle - last_commit;
      end
    end
    last_commit = stamp / StampsPerCycle;
  endfunction

  // Replay in commit order on flat memory, counting mismatches
  function automatic int unsigned check_serializable(ref word_t final_memory[word_addr_t]);
    int unsigned mismatches = 0;
    committed_t  ordered[$] = committed;
    ordered.sort(entry) with (entry.stamp);
    final_memory.delete();
    foreach (ordered[t]) begin
      foreach (ordered[t].accesses[a]) begin
        access_t access = ordered[t].accesses[a];
        word_t   current = final_memory.exists(access.addr) ? final_memory[access.addr]
                                                             : base_word(access.addr);
        if (access.write) begin
          final_memory[access.addr] = access.data;
        end else if (access.data != current) begin
          mismatches++;
          if (mismatches <= 10) begin
            fail($sformatf("serializability: core %0d commit at %0d read %h = %h, replay has %h",
                           ordered[t].core, ordered[t].stamp / StampsPerCycle, access.addr,
                           access.data,
                           current));
          end
        end
      end
    end
    return mismatches;
  endfunction

endpackage
