// =============================================================================
// bft_tb_core.sv : core model for load, store, command and APB ports
// =============================================================================

module bft_tb_core
  import bft_pkg::*;
  import bft_tb_pkg::*;
  import bft_ref_pkg::*;
  import bft_conflict_pkg::*;
#(
  parameter int unsigned Core         = 0,
  parameter int unsigned ApbAddrWidth = 12
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  output logic    [NumLoadPorts-1:0]  ld_valid_o,
  input  logic    [NumLoadPorts-1:0]  ld_ready_i,
  output ld_req_t [NumLoadPorts-1:0]  ld_req_o,
  input  logic    [NumLoadPorts-1:0]  ld_rsp_valid_i,
  input  ld_rsp_t [NumLoadPorts-1:0]  ld_rsp_i,

  output logic                        st_valid_o,
  input  logic                        st_ready_i,
  output st_req_t                     st_req_o,

  output logic                        cmd_valid_o,
  input  logic                        cmd_ready_i,
  output cmd_req_t                    cmd_req_o,
  input  logic                        cmd_rsp_valid_i,
  input  cmd_rsp_t                    cmd_rsp_i,

  input  logic                        restart_valid_i,
  output logic                        restart_ready_o,
  input  restart_t                    restart_i,

  output logic                        apb_psel_o,
  output logic                        apb_penable_o,
  output logic                        apb_pwrite_o,
  output logic    [ApbAddrWidth-1:0]  apb_paddr_o,
  output logic    [31:0]              apb_pwdata_o,
  input  logic                        apb_pready_i,
  input  logic    [31:0]              apb_prdata_i,
  input  logic                        apb_pslverr_i
);

  // ===========================================================================
  // State
  // ===========================================================================

  typedef struct {
    word_addr_t addr;
    logic       tx;
    int         tag;
  } load_item_t;

  typedef struct {
    bit              busy;
    load_item_t      item;
    longint unsigned accepted;
    bit              outside_tx;
  } load_slot_t;

  typedef struct {
    ld_status_e status;
    word_t      data;
  } load_result_t;

  load_item_t   load_queue[NumLoadPorts][$];
  load_slot_t   load_slots[NumLoadPorts][MaxInFlight];
  load_result_t load_results[int];
  st_req_t      store_queue[$];
  cmd_req_t     cmd_sent[$];
  bit           cmd_request;
  cmd_req_t     cmd_payload;
  cmd_rsp_t     cmd_last_rsp;
  int unsigned  cmd_answers;
  int unsigned  restarts;
  restart_t     last_restart;
  int           next_tag;
  int unsigned  generation;
  int unsigned  loads_in_flight;
  int unsigned  restart_wait;
  st_req_t      tx_stores[$];

  // Measurements
  bit              measuring;
  longint unsigned first_accept;
  longint unsigned last_response;
  longint unsigned loads_answered;
  longint unsigned commit_latency_max;
  longint unsigned commit_sent_cycle;
  longint unsigned abort_sent_cycle;
  longint unsigned abort_cycle;

  core_model model           = core_of(Core);
  apb_model  registers_model = regs_of(Core);

  function automatic bit queues_empty();
    return load_queue[0].size() == 0 && load_queue[1].size() == 0 && loads_in_flight == 0
           && store_queue.size() == 0 && !st_valid_o && ld_valid_o == '0;
  endfunction

  // ===========================================================================
  // Port driver and monitor
  // ===========================================================================

  bit in_reset;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni && !in_reset) begin
      in_reset        = 1;
      ld_valid_o      <= '0;
      ld_req_o        <= '0;
      st_valid_o      <= 1'b0;
      st_req_o        <= '0;
      cmd_valid_o     <= 1'b0;
      cmd_req_o       <= '0;
      restart_ready_o <= 1'b0;
      for (int p = 0; p < NumLoadPorts; p++) begin
        load_queue[p].delete();
        for (int i = 0; i < MaxInFlight; i++) load_slots[p][i].busy = 0;
      end
      store_queue.delete();
      cmd_sent.delete();
      load_results.delete();
      cmd_request     = 0;
      loads_in_flight = 0;
      restart_wait    = 0;
      generation++;
      model.reset();
    end else if (!rst_ni) begin
      ld_valid_o      <= '0;
      st_valid_o      <= 1'b0;
      cmd_valid_o     <= 1'b0;
      restart_ready_o <= 1'b0;
    end else begin
      in_reset = 0;

      // Load ports
      for (int p = 0; p < NumLoadPorts; p++) begin
        if (ld_rsp_valid_i[p]) take_load_response(p, ld_rsp_i[p]);
        if (ld_valid_o[p] && ld_ready_i[p]) begin
          load_slot_t slot;
          slot.busy       = 1;
          slot.item       = load_queue[p].pop_front();
          slot.accepted   = cycle;
          slot.outside_tx = !model.active() || model.restart_due;
          if (measuring && first_accept == 0) first_accept = cycle;
          load_slots[p][ld_req_o[p].id] = slot;
          loads_in_flight++;
        end
        if (!(ld_valid_o[p] && !ld_ready_i[p])) begin
          automatic int free_id = -1;
          for (int i = MaxInFlight - 1; i >= 0; i--) if (!load_slots[p][i].busy) free_id = i;
          if (load_queue[p].size() != 0 && free_id >= 0
              && $urandom_range(99, 0) >= stall_pct_core) begin
            ld_valid_o[p]   <= 1'b1;
            ld_req_o[p].addr <= load_queue[p][0].addr;
            ld_req_o[p].tx   <= load_queue[p][0].tx;
            ld_req_o[p].id   <= load_id_t'(free_id);
            load_slots[p][free_id].busy = 1;
            load_slots[p][free_id].item = load_queue[p][0];
          end else begin
            ld_valid_o[p] <= 1'b0;
          end
        end
      end

      // Store port
      if (st_valid_o && st_ready_i) begin
        if (!st_req_o.tx) record_store(Core, st_req_o);
        else if (!model.active()) model.dropped_stores++;
        else tx_stores.push_back(st_req_o);
        void'(store_queue.pop_front());
        progress++;
      end
      if (!(st_valid_o && !st_ready_i)) begin
        if (store_queue.size() != 0 && $urandom_range(99, 0) >= stall_pct_core) begin
          st_valid_o <= 1'b1;
          st_req_o   <= store_queue[0];
        end else begin
          st_valid_o <= 1'b0;
        end
      end

      // Command port: responses come in order with no backpressure
      if (cmd_rsp_valid_i) begin
        string why;
        if (cmd_sent.size() == 0) begin
          fail($sformatf("core %0d: command response with no command", Core));
        end else begin
          automatic cmd_req_t request = cmd_sent.pop_front();
          if (request.op == CmdCommit && model.depth == 1) begin
            if (cycle - commit_sent_cycle > commit_latency_max) begin
              commit_latency_max = cycle - commit_sent_cycle;
            end
          end
          if (verbose) begin
            $display("[%0d] core %0d: %s answered %s depth %0d", cycle, Core, request.op.name(),
                     cmd_rsp_i.status.name(), cmd_rsp_i.depth);
          end
          if (!model.command(request, cmd_rsp_i, why)) fail($sformatf("core %0d: %s", Core, why));

          // Transactional stores become visible at the commit point
          if (request.op == CmdCommit && cmd_rsp_i.status == CmdOk && cmd_rsp_i.depth == 0) begin
            foreach (tx_stores[i]) record_store(Core, tx_stores[i]);
          end
          if (cmd_rsp_i.depth == 0) tx_stores.delete();
          cmd_last_rsp = cmd_rsp_i;
          cmd_answers++;
          progress++;
        end
      end
      if (cmd_valid_o && cmd_ready_i) begin
        cmd_sent.push_back(cmd_req_o);
        if (cmd_req_o.op == CmdCommit) commit_sent_cycle = cycle;
        if (cmd_req_o.op == CmdAbort) abort_sent_cycle = cycle;
        cmd_valid_o <= 1'b0;
        cmd_request = 0;
      end else if (cmd_request && !cmd_valid_o) begin
        cmd_valid_o <= 1'b1;
        cmd_req_o   <= cmd_payload;
      end

      // Restart handshake, answered only with no command in flight
      if (restart_valid_i && restart_ready_o) begin
        string why;
        if (!model.restart(restart_i, why)) begin
          fail($sformatf("core %0d: %s", Core, why));
        end
        if (verbose) $display("[%0d] core %0d: restart %s", cycle, Core, restart_i.cause.name());
        last_restart = restart_i;
        tx_stores.delete();
        registers_model.last_abort = {16'h0, restart_i.code, 4'h0, restart_i.cause};
        restarts++;
        progress++;
        restart_ready_o <= 1'b0;
        restart_wait = 0;
      end else if (restart_valid_i) begin
        if (restart_wait == 0) begin
          if (!model.active() && !model.restart_due) begin
            fail($sformatf("core %0d: restart %s with no transaction", Core,
                           restart_i.cause.name()));
          end
          abort_cycle = cycle;
          model.abort_noticed();
        end
        restart_wait++;
        restart_ready_o <= !cmd_request && !cmd_valid_o && cmd_sent.size() == 0
                           && !hold_restart[Core] && $urandom_range(99, 0) >= stall_pct_core;
      end else begin
        restart_ready_o <= 1'b0;
      end
    end
  end

  function automatic void take_load_response(int port, ld_rsp_t response);
    load_slot_t   slot = load_slots[port][response.id];
    load_result_t result;
    string        why;

    if (!slot.busy || (ld_valid_o[port] && ld_req_o[port].id == response.id)) begin
      fail($sformatf("core %0d: load response on port %0d for idle ID %0d", Core, port,
                     response.id));
      return;
    end
    load_slots[port][response.id].busy = 0;
    loads_in_flight--;
    loads_answered++;
    last_response = cycle;
    progress++;

    if (!slot.item.tx) begin
      if (response.status != LdOk) begin
        fail($sformatf("core %0d: plain load %h answered %s", Core, slot.item.addr,
                       response.status.name()));
      end else if (!check_ordered_load(Core, slot.item.addr, slot.accepted, response.data, why)) begin
        fail($sformatf("core %0d: load %h = %h: %s", Core, slot.item.addr, response.data, why));
      end else if (stale_copy(Core, slot.item.addr, slot.accepted)) begin
        fail($sformatf("core %0d: load %h accepted at %0d answered %h with no copy since cycle %0d",
                       Core, slot.item.addr, slot.accepted, response.data,
                       copy_lost[Core][word_to_line(slot.item.addr)]));
      end
    end else begin
      if (response.status == LdAborted && response.data != '0) begin
        fail($sformatf("core %0d: aborted load %h carries data %h", Core, slot.item.addr,
                       response.data));
      end
      if (slot.outside_tx && response.status == LdOk) begin
        fail($sformatf("core %0d: transactional load %h outside a transaction answered OK",
                       Core, slot.item.addr));
      end
    end
    result.status = response.status;
    result.data   = response.data;
    if (slot.item.tag >= 0) load_results[slot.item.tag] = result;
  endfunction

  // ===========================================================================
  // Program steps
  // ===========================================================================

  task automatic tick();
    @(posedge clk_i);
  endtask

  function automatic int queue_load(word_addr_t addr, logic tx, int port, bit want_result);
    load_item_t item;
    item.addr = addr;
    item.tx   = tx;
    item.tag  = want_result ? next_tag : -1;
    next_tag++;
    if (port < 0) port = (load_queue[0].size() <= load_queue[1].size()) ? 0 : 1;
    load_queue[port].push_back(item);
    return item.tag;
  endfunction

  task automatic load_wait(word_addr_t addr, logic tx, output load_result_t result, output bit lost);
    int          tag  = queue_load(addr, tx, -1, 1);
    int unsigned mine = generation;
    lost = 0;
    while (!load_results.exists(tag)) begin
      tick();
      if (generation != mine) begin
        lost = 1;
        return;
      end
    end
    result = load_results[tag];
    load_results.delete(tag);
  endtask

  task automatic store(word_addr_t addr, word_t data, byte_mask_t mask, logic tx);
    st_req_t request;
    request.addr = addr;
    request.data = data;
    request.mask = mask;
    request.tx   = tx;
    store_queue.push_back(request);
  endtask

  task automatic drain(output bit lost);
    int unsigned mine = generation;
    lost = 0;
    while (!queues_empty()) begin
      tick();
      if (generation != mine) begin
        lost = 1;
        return;
      end
    end
  endtask

  task automatic command(cmd_op_e op, sw_code_t code, output cmd_rsp_t response, output bit lost);
    int unsigned mine    = generation;
    int unsigned answers = cmd_answers;
    drain(lost);
    if (lost) return;
    cmd_payload.op   = op;
    cmd_payload.code = code;
    cmd_request      = 1;
    while (cmd_answers == answers) begin
      tick();
      if (generation != mine) begin
        lost = 1;
        return;
      end
    end
    response = cmd_last_rsp;
  endtask

  task automatic wait_restart(int unsigned seen, output bit lost);
    int unsigned mine = generation;
    lost = 0;
    while (restarts == seen) begin
      tick();
      if (generation != mine) begin
        lost = 1;
        return;
      end
    end
  endtask

  task automatic apb_transfer(bit write, int unsigned addr, logic [31:0] data,
                              output logic [31:0] read_data, output bit error);
    apb_psel_o    <= 1'b1;
    apb_penable_o <= 1'b0;
    apb_pwrite_o  <= write;
    apb_paddr_o   <= ApbAddrWidth'(addr);
    apb_pwdata_o  <= data;
    tick();
    apb_penable_o <= 1'b1;
    do tick(); while (!apb_pready_i);
    read_data     = apb_prdata_i;
    error         = apb_pslverr_i;
    apb_psel_o    <= 1'b0;
    apb_penable_o <= 1'b0;
    progress++;
  endtask

  // ===========================================================================
  // Counters predicted by the conflict model
  // ===========================================================================

  function automatic bit cru_counter(int unsigned addr);
    return addr inside {RegNacksSent, RegNacksRecv, RegRetries, RegStall, RegFutile};
  endfunction

  function automatic bound_t cru_bound(int unsigned addr);
    cru_model cru = cru_of(Core);
    case (addr)
      RegNacksSent: return '{cru.nacks_sent, cru.nacks_sent};
      RegNacksRecv: return cru.nacks_received;
      RegRetries:   return cru.retries;
      RegStall:     return cru.stall_cycles;
      default:      return cru.futile_cycles;
    endcase
  endfunction

  // A read taken while the core has no transaction and no stall open counts
  // every stall cycle of the model's spans, so its value becomes the new
  // exact base and the next read is held to the stalls after it alone
  function automatic void check_cru_counter(int unsigned addr, logic [31:0] read_data, bit error);
    cru_model cru   = cru_of(Core);
    bound_t   bound = cru_bound(addr);
    if (error || read_data < bound.low || read_data > bound.high) begin
      fail($sformatf("core %0d: APB read %h = %0d PSLVERR %0d, the conflict model allows %0d to %0d",
                     Core, addr, read_data, error, bound.low, bound.high));
    end
    if (error || cru.open || cru.stalls.size() != 0) return;
    case (addr)
      RegStall:  cru.stall_cycles  = '{read_data, read_data};
      RegFutile: cru.futile_cycles = '{read_data, read_data};
      default: ;
    endcase
  endfunction

  // With +stall_reads each transaction attempt is followed by reads of the
  // stall counters, so every window holds the stalls of one attempt
  bit              stall_reads;
  int unsigned     stall_windows;
  int unsigned     stall_windows_stalled;
  longint unsigned stall_least_margin;

  initial begin
    stall_reads           = $test$plusargs("stall_reads");
    stall_windows         = 0;
    stall_windows_stalled = 0;
    stall_least_margin    = Never;
  end

  final begin
    if (stall_reads) begin
      $display("RESULT stall reads, core %0d: %0d windows read, %0d with a stall, least margin to the upper bound %0d",
               Core, stall_windows, stall_windows_stalled, stall_least_margin);
    end
  end

  task automatic read_stall_counters();
    logic [31:0] read_data;
    bit          error;
    bound_t      bound;
    apb_transfer(0, RegStall, '0, read_data, error);
    bound = cru_bound(RegStall);
    stall_windows++;
    if (bound.high > bound.low) begin
      stall_windows_stalled++;
      if (read_data <= bound.high && bound.high - read_data < stall_least_margin) begin
        stall_least_margin = bound.high - read_data;
      end
    end
    check_cru_counter(RegStall, read_data, error);
    apb_transfer(0, RegFutile, '0, read_data, error);
    check_cru_counter(RegFutile, read_data, error);
  endtask

  function automatic void clear_cru_counter(int unsigned addr);
    cru_model cru = cru_of(Core);
    case (addr)
      RegNacksSent: cru.nacks_sent = 0;
      RegNacksRecv: begin
        cru.nacks_received = '{0, 0};
        cru.held_nacks.delete();
      end
      RegRetries: begin
        cru.retries = '{0, 0};
        cru.held_retries.delete();
      end
      RegStall:     cru.stall_cycles = '{0, 0};
      RegFutile:    cru.futile_cycles = '{0, 0};
      default: ;
    endcase
  endfunction

  // ===========================================================================
  // Transactions with retry and fallback lock
  // ===========================================================================

  task automatic spin_on_lock(output bit lost);
    load_result_t result;
    forever begin
      load_wait(lock_addr, 1'b0, result, lost);
      if (lost || result.data == '0) return;
      if (result.data > NumCores) begin
        fail($sformatf("core %0d: lock word holds %h", Core, result.data));
        return;
      end
      repeat ($urandom_range(32, 8)) tick();
    end
  endtask

  // One attempt of a body between BEGIN and COMMIT
  task automatic attempt(txn_body_t body, bit acquire, output bit done, output bit lock_busy,
                         output bit lost);
    access_t      accesses[$];
    word_t        regs[NumRegs];
    load_result_t result;
    cmd_rsp_t     response;
    int unsigned  seen = restarts;
    access_t      access;

    done      = 0;
    lock_busy = 0;
    foreach (regs[r]) regs[r] = '0;

    command(CmdBegin, '0, response, lost);
    if (lost) return;
    if (response.status != CmdOk) begin
      if (restarts == seen) wait_restart(seen, lost);
      return;
    end

    // Subscribe to the fallback lock
    load_wait(lock_addr, 1'b1, result, lost);
    if (lost) return;
    if (result.status == LdOk) begin
      access = '{lock_addr, result.data, 0};
      accesses.push_back(access);
      if (result.data != '0) begin
        lock_busy = 1;
        command(CmdAbort, 8'h4C, response, lost);
        if (!lost && restarts == seen) wait_restart(seen, lost);
        return;
      end
    end
    if (acquire) begin
      store(lock_addr, word_t'(Core + 1), '1, 1'b1);
      access = '{lock_addr, word_t'(Core + 1), 1};
      accesses.push_back(access);
    end

    foreach (body[s]) begin
      if (acquire || result.status != LdOk || restarts != seen) break;
      if (body[s].kind == StepRead) begin
        load_wait(body[s].addr, 1'b1, result, lost);
        if (lost) return;
        if (result.status == LdOk) begin
          regs[body[s].reg_index] = result.data;
          regs[ZeroReg] = '0;
          access = '{body[s].addr, result.data, 0};
          accesses.push_back(access);
        end
      end else begin
        word_t value = regs[body[s].reg_index] + body[s].add;
        store(body[s].addr, value, '1, 1'b1);
        access = '{body[s].addr, value, 1};
        accesses.push_back(access);
      end
    end

    if (result.status == LdOk && restarts == seen) begin
      command(CmdCommit, '0, response, lost);
      if (lost) return;
      if (response.status == CmdOk) begin
        record_commit(commit_stamp(Core), Core, accesses);
        done = 1;
        return;
      end
    end
    drain(lost);
    if (!lost && restarts == seen) wait_restart(seen, lost);
  endtask

  task automatic run_txn(txn_body_t body, output bit lost);
    bit done;
    bit lock_busy;
    lost = 0;

    for (int unsigned tries = 0; tries < max_retries; tries++) begin
      attempt(body, 0, done, lock_busy, lost);
      if (!lost && stall_reads) read_stall_counters();
      if (lost || done) return;
      if (lock_busy) spin_on_lock(lost);
      else repeat ($urandom_range(8 << tries, 0)) tick();
      if (lost) return;
    end

    // Fallback: take the lock in a short transaction, then run the body plainly.
    // The window grows with each lost acquire, because under requester-wins
    // acquires of several cores can abort one another for ever.
    for (int unsigned acquires = 0; ; acquires++) begin
      attempt(body, 1, done, lock_busy, lost);
      if (!lost && stall_reads) read_stall_counters();
      if (lost || done) break;
      if (lock_busy) spin_on_lock(lost);
      else repeat ($urandom_range(16 << ((acquires < 6) ? acquires : 6), 0)) tick();
      if (lost) return;
    end
    begin
      access_t         accesses[$];
      access_t         access;
      word_t           regs[NumRegs];
      load_result_t    result;
      longint unsigned stamp = commit_stamp(Core, 1);
      foreach (regs[r]) regs[r] = '0;
      foreach (body[s]) begin
        if (body[s].kind == StepRead) begin
          load_wait(body[s].addr, 1'b0, result, lost);
          if (lost) return;
          regs[body[s].reg_index] = result.data;
          regs[ZeroReg] = '0;
          access = '{body[s].addr, result.data, 0};
        end else begin
          word_t value = regs[body[s].reg_index] + body[s].add;
          store(body[s].addr, value, '1, 1'b0);
          access = '{body[s].addr, value, 1};
        end
        accesses.push_back(access);
      end
      store(lock_addr, '0, '1, 1'b0);
      access = '{lock_addr, '0, 1};
      accesses.push_back(access);
      record_commit(stamp, Core, accesses);
    end
  endtask

  // ===========================================================================
  // Program thread
  // ===========================================================================

  initial begin
    apb_psel_o    = 1'b0;
    apb_penable_o = 1'b0;
    apb_pwrite_o  = 1'b0;
    apb_paddr_o   = '0;
    apb_pwdata_o  = '0;
    forever begin
      op_t         op;
      bit          lost;
      cmd_rsp_t    response;
      logic [31:0] read_data;
      bit          error;

      tick();
      if (program_queue[Core].size() == 0) begin
        core_done[Core] = rst_ni && queues_empty() && cmd_sent.size() == 0 && !cmd_request;
        continue;
      end

      // Port requests may be queued in reset so they wait from the first cycle after it
      if (!rst_ni && !(program_queue[Core][0].kind inside {OpLoad, OpStore, OpApbRead,
                                                           OpApbWrite})) continue;
      core_done[Core] = 0;

      // Plain loads and stores are handed to the ports without waiting, up to a
      // few per port, so both load ports can issue every cycle
      while (program_queue[Core].size() != 0 && program_queue[Core][0].kind inside {OpLoad, OpStore}
             && load_queue[0].size() < 4 && load_queue[1].size() < 4 && store_queue.size() < 4) begin
        op = program_queue[Core].pop_front();
        if (op.kind == OpLoad) void'(queue_load(op.addr, op.tx, op.port, 0));
        else store(op.addr, op.data, op.mask, op.tx);
      end
      if (program_queue[Core].size() == 0 || program_queue[Core][0].kind inside {OpLoad, OpStore}) begin
        continue;
      end
      op = program_queue[Core].pop_front();
      if (verbose) $display("[%0d] core %0d: %s %h %h", cycle, Core, op.kind.name(), op.addr, op.data);

      case (op.kind)
        OpLoad: void'(queue_load(op.addr, op.tx, op.port, 0));
        OpStore: store(op.addr, op.data, op.mask, op.tx);
        OpWait: drain(lost);
        OpIdle: repeat (op.count) tick();
        OpCmd: command(op.cmd, op.code, response, lost);
        OpTxn: run_txn(txn_table[op.count], lost);
        OpExpectLoad: begin
          load_result_t result;
          automatic int unsigned tries = 0;
          do begin
            load_wait(op.addr, op.tx, result, lost);
            tries++;
          end while (!lost && result.data != op.data && tries < op.count);
          if (!lost && (result.data != op.data || result.status != LdOk)) begin
            fail($sformatf("core %0d: %s load %h = %h %s, expected %h", Core,
                           op.tx ? "transactional" : "plain", op.addr, result.data,
                           result.status.name(), op.data));
          end
        end
        OpApbWrite: begin
          apb_transfer(1, op.addr, op.data[31:0], read_data, error);
          if (error != !registers_model.decoded(op.addr)) begin
            fail($sformatf("core %0d: APB write %h PSLVERR %0d", Core, op.addr, error));
          end
          registers_model.write(op.addr, op.data[31:0], model);
          clear_cru_counter(op.addr);
        end
        OpApbRead: begin
          bit          known;
          automatic logic [31:0] expected = registers_model.read(op.addr, model, known);
          apb_transfer(0, op.addr, '0, read_data, error);
          if (!registers_model.decoded(op.addr)) begin
            if (!error || read_data != '0) begin
              fail($sformatf("core %0d: APB read %h of a hole: PSLVERR %0d data %h", Core,
                             op.addr, error, read_data));
            end
          end else if (cru_counter(op.addr)) begin
            check_cru_counter(op.addr, read_data, error);
          end else if (error || (known && read_data != expected)) begin
            fail($sformatf("core %0d: APB read %h = %h PSLVERR %0d, expected %h", Core,
                           op.addr, read_data, error, expected));
          end
        end
        default: ;
      endcase
    end
  end

endmodule
