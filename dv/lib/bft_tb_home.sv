// =============================================================================
// bft_tb_home.sv : behavioural blocking directory home node
// =============================================================================

module bft_tb_home
  import bft_pkg::*;
  import bft_tb_pkg::*;
  import bft_ref_pkg::requester_wins_all;
  import bft_ref_pkg::order_grant;
  import bft_ref_pkg::order_release;
  import bft_cover_pkg::cover_groups;
  import bft_cover_pkg::EventNackersLevel;
  import bft_cover_pkg::EventNackersCoreId;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,

  input  logic      [NumCores-1:0] req_valid_i,
  output logic      [NumCores-1:0] req_ready_o,
  input  fab_flit_t [NumCores-1:0] req_i,

  input  logic      [NumCores-1:0] rsp_valid_i,
  output logic      [NumCores-1:0] rsp_ready_o,
  input  fab_flit_t [NumCores-1:0] rsp_i,

  output logic      [NumCores-1:0] snp_valid_o,
  input  logic      [NumCores-1:0] snp_ready_i,
  output fab_flit_t [NumCores-1:0] snp_o,

  output logic      [NumCores-1:0] dat_valid_o,
  input  logic      [NumCores-1:0] dat_ready_i,
  output fab_flit_t [NumCores-1:0] dat_o
);

  // ===========================================================================
  // Directory
  // ===========================================================================

  typedef enum int {
    DirI,
    DirS,
    DirOwned
  } dir_state_e;

  typedef struct {
    fab_hdr_t   hdr;
    int         sender;
    line_data_t data;
  } message_t;

  typedef struct {
    dir_state_e          state;
    logic [NumCores-1:0] sharers;
    int                  owner;
    bit                  busy;
    message_t            request;
    bit                  grant_only;
    logic [NumCores-1:0] waiting;
    bit                  nacked;
    fab_hdr_t            nack_hdr;
    bit                  owner_answered_data;
    bit                  wait_comp_ack;
    bit                  requester_gone;
    dir_state_e          next_state;
    logic [NumCores-1:0] next_sharers;
    int                  next_owner;
  } dir_entry_t;

  dir_entry_t directory[line_addr_t];
  // Cores that gave a line away by AckData and may still send a Put of it
  logic [NumCores-1:0] late_put[line_addr_t];
  message_t   pending[$];
  message_t   req_partial[NumCores];
  message_t   rsp_partial[NumCores];
  fab_flit_t  snp_queue[NumCores][$];
  fab_flit_t  dat_queue[NumCores][$];

  // A test may hold the Puts of a core. The first Put and every later REQ
  // message of that core then wait here, in arrival order, until the hold is
  // cleared, as if the home had not yet taken them from REQ.
  bit         put_hold[NumCores];
  message_t   put_parked[NumCores][$];

  // A test may also hold the SNP messages of a core, as the home may delay
  // its own flits
  bit         snp_hold[NumCores];

  function automatic dir_entry_t empty_entry();
    dir_entry_t entry;
    entry.state               = DirI;
    entry.sharers             = '0;
    entry.owner               = -1;
    entry.busy                = 0;
    entry.grant_only          = 0;
    entry.waiting             = '0;
    entry.nacked              = 0;
    entry.nack_hdr            = '0;
    entry.owner_answered_data = 0;
    entry.wait_comp_ack       = 0;
    entry.requester_gone      = 0;
    entry.next_state          = DirI;
    entry.next_sharers        = '0;
    entry.next_owner          = -1;
    return entry;
  endfunction

  function automatic line_data_t read_memory(line_addr_t line);
    if (home_memory.exists(line)) return home_memory[line];
    return init_line(line);
  endfunction

  function automatic bit idle();
    if (pending.size() != 0) return 0;
    foreach (put_parked[core]) if (put_parked[core].size() != 0) return 0;
    foreach (directory[line]) begin
      if (directory[line].busy) return 0;
    end
    return 1;
  endfunction

  // What the resets of single cores cleared
  int unsigned cleared_answers;
  int unsigned cleared_queued;
  int unsigned cleared_served;
  int unsigned cleared_sharers;
  int unsigned cleared_owners;
  int unsigned cleared_flits;

  // Probes for tests that hold a core's snoops
  function automatic bit waits_on(line_addr_t line, int core);
    return directory.exists(line) && directory[line].busy && directory[line].waiting[core];
  endfunction

  function automatic bit serves(line_addr_t line, int core);
    return directory.exists(line) && directory[line].busy && directory[line].request.sender == core;
  endfunction

  function automatic int unsigned queued(line_addr_t line, int core);
    int unsigned count = 0;
    foreach (pending[i]) if (pending[i].hdr.addr == line && pending[i].sender == core) count++;
    return count;
  endfunction

  // ===========================================================================
  // Outgoing messages
  // ===========================================================================

  function automatic void send_snoop(int target, msg_e msg, message_t request);
    fab_flit_t flit;
    flit             = '0;
    flit.hdr.msg     = msg;
    flit.hdr.addr    = request.hdr.addr;
    flit.hdr.core_id = core_id_t'(request.sender);
    flit.hdr.level   = request.hdr.level;
    flit.hdr.tx      = request.hdr.tx;
    snp_queue[target].push_back(flit);
  endfunction

  function automatic void send_data(message_t request, mesi_e state, line_data_t data);
    fab_flit_t flit;
    if (state != MesiS) order_grant(request.hdr.addr, request.sender);
    for (int beat = 0; beat < BeatsPerLine; beat++) begin
      flit             = '0;
      flit.hdr.msg     = MsgData;
      flit.hdr.addr    = request.hdr.addr;
      flit.hdr.beat    = beat[0];
      flit.hdr.state   = state;
      flit.data        = data[beat*BeatWidth+:BeatWidth];
      dat_queue[request.sender].push_back(flit);
    end
  endfunction

  // Grant and PutAck carry only the line, a relayed Nack also the Nacker
  function automatic void send_single(int target, msg_e msg, line_addr_t line, fab_hdr_t nacker);
    fab_flit_t flit;
    flit           = '0;
    flit.hdr.msg   = msg;
    flit.hdr.addr  = line;
    flit.hdr.state = (msg == MsgGrant) ? MesiM : MesiI;
    if (msg == MsgNack) begin
      flit.hdr.core_id = nacker.core_id;
      flit.hdr.level   = nacker.level;
    end
    dat_queue[target].push_back(flit);
  endfunction

  // ===========================================================================
  // Request start
  // ===========================================================================

  function automatic void start_request(message_t request);
    line_addr_t          line   = request.hdr.addr;
    int                  sender = request.sender;
    dir_entry_t          entry  = directory.exists(line) ? directory[line] : empty_entry();
    logic [NumCores-1:0] others;

    if (verbose) begin
      $display("[%0d] home: %s %h from core %0d, %s sharers %h owner %0d", cycle,
               request.hdr.msg.name(), line, sender, entry.state.name(), entry.sharers, entry.owner);
    end
    entry.request             = request;
    entry.nacked              = 0;
    entry.owner_answered_data = 0;
    entry.waiting             = '0;
    entry.grant_only          = 0;
    entry.requester_gone      = 0;

    case (request.hdr.msg)
      MsgPutM, MsgPutE: begin
        if (entry.state == DirOwned && entry.owner == sender) begin
          order_release(line, sender, (request.hdr.msg == MsgPutM) ? request.data
                                                                   : read_memory(line));
          if (request.hdr.msg == MsgPutM) home_memory[line] = request.data;
          entry.state   = DirI;
          entry.owner   = -1;
          entry.sharers = '0;
        end else if (!late_put.exists(line) || !late_put[line][sender]) begin
          fail($sformatf("home: %s %h from core %0d, which neither owns the line nor gave it away",
                         request.hdr.msg.name(), line, sender));
        end
        if (late_put.exists(line)) late_put[line][sender] = 1'b0;
        send_single(sender, MsgPutAck, line, request.hdr);
      end

      MsgGetS: begin
        entry.busy = 1;
        if (entry.state == DirOwned) begin
          if (entry.owner == sender) fail($sformatf("home: GetS %h from its owner %0d", line, sender));
          entry.waiting[entry.owner] = 1'b1;
          send_snoop(entry.owner, MsgFwdGetS, request);
        end else if (entry.state == DirS && (entry.sharers & ~(NumCores'(1) << sender)) != '0) begin
          send_data(request, MesiS, read_memory(line));
          entry.wait_comp_ack = 1;
          entry.next_state    = DirS;
          entry.next_sharers  = entry.sharers | (NumCores'(1) << sender);
          entry.next_owner    = -1;
        end else begin
          send_data(request, MesiE, read_memory(line));
          entry.wait_comp_ack = 1;
          entry.next_state    = DirOwned;
          entry.next_sharers  = '0;
          entry.next_owner    = sender;
        end
      end

      MsgGetX, MsgUpgrade: begin
        entry.busy       = 1;
        entry.grant_only = (request.hdr.msg == MsgUpgrade) && (entry.state == DirS)
                           && entry.sharers[sender];
        if (entry.state == DirOwned) begin
          if (entry.owner == sender) fail($sformatf("home: %s %h from its owner %0d",
                                                    request.hdr.msg.name(), line, sender));
          entry.waiting[entry.owner] = 1'b1;
          send_snoop(entry.owner, MsgFwdGetX, request);
        end else begin
          others = (entry.state == DirS) ? (entry.sharers & ~(NumCores'(1) << sender)) : '0;
          if (others != '0) begin
            entry.waiting = others;
            for (int core = 0; core < NumCores; core++) begin
              if (others[core]) send_snoop(core, MsgInv, request);
            end
          end else begin
            entry = finish_exclusive(entry);
          end
        end
      end

      default: fail($sformatf("home: %s on REQ from core %0d", request.hdr.msg.name(), sender));
    endcase
    directory[line] = entry;
  endfunction

  function automatic dir_entry_t finish_exclusive(dir_entry_t entry);
    line_addr_t line = entry.request.hdr.addr;
    if (entry.grant_only) begin
      order_grant(line, entry.request.sender);
      send_single(entry.request.sender, MsgGrant, line, entry.request.hdr);
    end else begin
      send_data(entry.request, MesiM, read_memory(line));
    end
    entry.wait_comp_ack = 1;
    entry.next_state    = DirOwned;
    entry.next_sharers  = '0;
    entry.next_owner    = entry.request.sender;
    return entry;
  endfunction

  // ===========================================================================
  // Snoop answers and CompAck
  // ===========================================================================

  function automatic void take_response(message_t response);
    line_addr_t line   = response.hdr.addr;
    int         sender = response.sender;
    dir_entry_t entry;

    if (!directory.exists(line) || !directory[line].busy) begin
      fail($sformatf("home: %s %h from core %0d for an idle line",
                     response.hdr.msg.name(), line, sender));
      return;
    end
    entry = directory[line];

    if (response.hdr.msg == MsgCompAck) begin
      if (!entry.wait_comp_ack || entry.request.sender != sender) begin
        fail($sformatf("home: unexpected CompAck %h from core %0d", line, sender));
        return;
      end
      entry.state         = entry.next_state;
      entry.sharers       = entry.next_sharers;
      entry.owner         = entry.next_owner;
      entry.busy          = 0;
      entry.wait_comp_ack = 0;
      directory[line]     = entry;
      if (late_put.exists(line)) late_put[line][sender] = 1'b0;
      return;
    end

    if (!(response.hdr.msg inside {MsgAck, MsgAckData, MsgNack}) || !entry.waiting[sender]) begin
      fail($sformatf("home: unexpected %s %h from core %0d",
                     response.hdr.msg.name(), line, sender));
      return;
    end
    entry.waiting[sender] = 1'b0;

    case (response.hdr.msg)
      MsgNack: begin
        if (!response.hdr.level.valid) begin
          fail($sformatf("home: Nack %h from core %0d without a level", line, sender));
        end
        if (!entry.request.hdr.tx) begin
          fail($sformatf("home: Nack %h from core %0d to a non-transactional request",
                         line, sender));
        end
        if (requester_wins_all) begin
          fail($sformatf("home: Nack %h from core %0d under the requester-wins policy",
                         line, sender));
        end
        // Second Nacker of one round, ranked by level or by core ID
        if (entry.nacked) begin
          cover_groups::events.sample((entry.nack_hdr.level == response.hdr.level)
                                      ? EventNackersCoreId : EventNackersLevel);
        end
        if (!entry.nacked || rank_above(entry.nack_hdr.level, entry.nack_hdr.core_id,
                                        response.hdr.level, response.hdr.core_id)) begin
          entry.nack_hdr = response.hdr;
        end
        entry.nacked = 1;
      end
      MsgAckData: begin
        if (entry.state == DirOwned) begin
          order_release(line, sender, response.data);
          home_memory[line]         = response.data;
          entry.owner_answered_data = 1;
          if (!late_put.exists(line)) late_put[line] = '0;
          late_put[line][sender] = 1'b1;
        end else begin
          fail($sformatf("home: AckData %h from core %0d answers an Inv", line, sender));
        end
      end
      default: begin
        if (entry.state == DirOwned) begin
          fail($sformatf("home: Ack %h from core %0d answers a forward", line, sender));
        end
      end
    endcase

    if (entry.waiting == '0) entry = finish_round(entry);
    directory[line] = entry;
  endfunction

  // Every SNP message of the transaction has been answered
  function automatic dir_entry_t finish_round(dir_entry_t entry);
    line_addr_t line = entry.request.hdr.addr;

    if (entry.nacked) begin
      // Relay the lowest-ranked Nacker and leave sharers and owner as they were
      if (!entry.requester_gone) send_single(entry.request.sender, MsgNack, line, entry.nack_hdr);
      entry.busy = 0;
    end else if (entry.requester_gone) begin
      // The snoops took or downgraded every other copy, and nothing goes to the requester
      if (entry.request.hdr.msg == MsgGetS && entry.owner_answered_data) begin
        entry.sharers = NumCores'(1) << entry.owner;
        entry.state   = DirS;
      end else begin
        entry.sharers = '0;
        entry.state   = DirI;
      end
      entry.owner = -1;
      entry.busy  = 0;
    end else if (entry.request.hdr.msg == MsgGetS && entry.owner_answered_data) begin
      send_data(entry.request, MesiS, read_memory(line));
      entry.wait_comp_ack = 1;
      entry.next_state    = DirS;
      entry.next_sharers  = NumCores'(1) << entry.request.sender;
      entry.next_sharers[entry.owner] = 1'b1;
      entry.next_owner    = -1;
    end else if (entry.request.hdr.msg == MsgGetS) begin
      // The owner was reset before it answered, so the memory copy is served
      send_data(entry.request, MesiE, read_memory(line));
      entry.wait_comp_ack = 1;
      entry.next_state    = DirOwned;
      entry.next_sharers  = '0;
      entry.next_owner    = entry.request.sender;
    end else begin
      entry = finish_exclusive(entry);
    end
    return entry;
  endfunction

  // ===========================================================================
  // Reset of one subsystem
  // ===========================================================================

  function automatic dir_state_e state_of(int owner, logic [NumCores-1:0] sharers);
    if (owner >= 0) return DirOwned;
    return (sharers != '0) ? DirS : DirI;
  endfunction

  // The core is taken out of every sharer set and owner field, its queued
  // requests and flits are dropped, and a transaction that waits on it goes on
  // as if it had answered Ack. A copy it owned is lost: its period of the
  // coherence order closes with the memory data, which the next grant serves.
  function automatic void clear_core(int core);
    line_addr_t lines[$];

    for (int index = pending.size() - 1; index >= 0; index--) begin
      if (pending[index].sender == core) begin
        pending.delete(index);
        cleared_queued++;
      end
    end
    cleared_queued += put_parked[core].size();
    cleared_flits  += snp_queue[core].size() + dat_queue[core].size();
    put_parked[core].delete();
    snp_queue[core].delete();
    dat_queue[core].delete();
    req_partial[core].hdr.beat = 1'b1;
    rsp_partial[core].hdr.beat = 1'b1;
    foreach (late_put[line]) late_put[line][core] = 1'b0;

    foreach (directory[line]) lines.push_back(line);
    foreach (lines[i]) begin
      automatic line_addr_t line  = lines[i];
      automatic dir_entry_t entry = directory[line];

      order_release(line, core, read_memory(line));
      if (entry.sharers[core]) cleared_sharers++;
      if (entry.owner == core || entry.next_owner == core) cleared_owners++;
      entry.sharers[core]      = 1'b0;
      entry.next_sharers[core] = 1'b0;
      if (entry.owner == core) entry.owner = -1;
      if (entry.next_owner == core) entry.next_owner = -1;
      entry.state = state_of(entry.owner, entry.sharers);
      if (entry.wait_comp_ack) entry.next_state = state_of(entry.next_owner, entry.next_sharers);

      // Its own request in service never takes its answer
      if (entry.busy && entry.request.sender == core
          && entry.request.hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade}) begin
        cleared_served++;
        if (entry.wait_comp_ack) begin
          entry.state         = entry.next_state;
          entry.sharers       = entry.next_sharers;
          entry.owner         = entry.next_owner;
          entry.busy          = 0;
          entry.wait_comp_ack = 0;
        end else begin
          entry.requester_gone = 1;
        end
      end

      // Another core's request waiting for its answer
      if (entry.busy && entry.waiting[core]) begin
        cleared_answers++;
        entry.waiting[core] = 1'b0;
        if (entry.waiting == '0) entry = finish_round(entry);
      end
      directory[line] = entry;
    end
    if (verbose) $display("[%0d] home: core %0d cleared", cycle, core);
  endfunction

  // ===========================================================================
  // Field rules
  // ===========================================================================

  function automatic void check_fields(bit response, fab_flit_t flit, int sender);
    fab_hdr_t hdr      = flit.hdr;
    bit       level_ok = 1;
    bit       tx_ok    = 1;
    bit       beat_ok  = 1;
    bit       state_ok = 1;
    bit       data_ok  = 1;
    string    name     = hdr.msg.name();

    if (!response && !(hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade, MsgPutM, MsgPutE})
        || response && !(hdr.msg inside {MsgAck, MsgAckData, MsgNack, MsgCompAck})) begin
      fail($sformatf("home: code %0d on %s from core %0d", hdr.msg, response ? "RSP" : "REQ",
                     sender));
      return;
    end
    if (hdr.core_id != core_id_t'(sender)) begin
      fail($sformatf("home: %s from core %0d carries core ID %0d", name, sender, hdr.core_id));
    end
    case (hdr.msg)
      MsgGetS, MsgGetX, MsgUpgrade: begin
        level_ok = requester_wins_all ? hdr.level == '0 : (hdr.level.valid || hdr.level.value == '0);
        beat_ok  = !hdr.beat;
        state_ok = hdr.state == MesiI;
        data_ok  = flit.data == '0;
      end
      MsgPutM, MsgAckData: begin
        level_ok = hdr.level == '0;
        tx_ok    = !hdr.tx;
        state_ok = hdr.msg == MsgPutM ? hdr.state == MesiM : hdr.state inside {MesiM, MesiE};
      end
      MsgPutE: begin
        level_ok = hdr.level == '0;
        tx_ok    = !hdr.tx;
        beat_ok  = !hdr.beat;
        state_ok = hdr.state == MesiE;
        data_ok  = flit.data == '0;
      end
      MsgNack: begin
        tx_ok    = !hdr.tx;
        beat_ok  = !hdr.beat;
        state_ok = hdr.state == MesiI;
        data_ok  = flit.data == '0;
      end
      default: begin
        level_ok = hdr.level == '0;
        tx_ok    = !hdr.tx;
        beat_ok  = !hdr.beat;
        state_ok = hdr.state == MesiI;
        data_ok  = flit.data == '0;
      end
    endcase
    if (!(level_ok && tx_ok && beat_ok && state_ok && data_ok)) begin
      fail($sformatf("home: %s %h from core %0d has a bad field (level %0d tx %0d beat %0d state %0d data %0d)",
                     name, hdr.addr, sender, level_ok, tx_ok, beat_ok, state_ok, data_ok));
    end
  endfunction

  // One GetS, GetX or Upgrade per line and core, queued or in service. One
  // that waits only for the core's CompAck is done on the core's side, and
  // its CompAck may still be behind the next request on another channel.
  function automatic bit request_open(int sender, line_addr_t line);
    foreach (pending[i]) begin
      if (pending[i].sender == sender && pending[i].hdr.addr == line
          && pending[i].hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade}) return 1;
    end
    foreach (put_parked[sender][i]) begin
      if (put_parked[sender][i].hdr.addr == line
          && put_parked[sender][i].hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade}) return 1;
    end
    if (directory.exists(line) && directory[line].busy && directory[line].request.sender == sender
        && directory[line].request.hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade}
        && !directory[line].wait_comp_ack && !directory[line].requester_gone) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Flit assembly and queues
  // ===========================================================================

  function automatic bit collect(bit response, fab_flit_t flit, int sender,
                                 output message_t whole);
    message_t partial     = response ? rsp_partial[sender] : req_partial[sender];
    bit       in_message  = !partial.hdr.beat;
    bit       second_beat = two_flit(flit.hdr.msg) && flit.hdr.beat;
    bit       complete    = 1;

    if (in_message && !(second_beat && partial.hdr.msg == flit.hdr.msg
                        && partial.hdr.addr == flit.hdr.addr)) begin
      fail($sformatf("home: %s beat %0d from core %0d inside %s %h", flit.hdr.msg.name(),
                     flit.hdr.beat, sender, partial.hdr.msg.name(), partial.hdr.addr));
    end else if (!in_message && second_beat) begin
      fail($sformatf("home: second beat of %s %h from core %0d without its first",
                     flit.hdr.msg.name(), flit.hdr.addr, sender));
    end

    if (two_flit(flit.hdr.msg) && !flit.hdr.beat) begin
      partial.hdr                 = flit.hdr;
      partial.sender              = sender;
      partial.data[BeatWidth-1:0] = flit.data;
      complete                    = 0;
    end else if (second_beat) begin
      whole                             = partial;
      whole.data[LineWidth-1:BeatWidth] = flit.data;
      partial.hdr.beat                  = 1'b1;
    end else begin
      whole.hdr    = flit.hdr;
      whole.sender = sender;
      whole.data   = '0;
    end

    if (response) rsp_partial[sender] = partial;
    else req_partial[sender] = partial;
    return complete;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      directory.delete();
      late_put.delete();
      pending.delete();
      for (int core = 0; core < NumCores; core++) begin
        snp_queue[core].delete();
        dat_queue[core].delete();
        put_parked[core].delete();
        req_partial[core].hdr.beat = 1'b1;
        rsp_partial[core].hdr.beat = 1'b1;
      end
      req_ready_o <= '0;
      rsp_ready_o <= '0;
      snp_valid_o <= '0;
      dat_valid_o <= '0;
      snp_o       <= '0;
      dat_o       <= '0;
    end else begin
      message_t   whole;
      line_addr_t blocked[$];

      blocked.delete();
      // Answers first, then new requests
      for (int core = 0; core < NumCores; core++) begin
        if (rsp_valid_i[core] && rsp_ready_o[core]) begin
          check_fields(1, rsp_i[core], core);
          if (collect(1, rsp_i[core], core, whole)) take_response(whole);
        end
      end
      for (int core = 0; core < NumCores; core++) begin
        if (req_valid_i[core] && req_ready_o[core]) begin
          check_fields(0, req_i[core], core);
          if (req_i[core].hdr.msg inside {MsgGetS, MsgGetX, MsgUpgrade}
              && request_open(core, req_i[core].hdr.addr)) begin
            fail($sformatf("home: second %s %h from core %0d while one is open",
                           req_i[core].hdr.msg.name(), req_i[core].hdr.addr, core));
          end
          if (collect(0, req_i[core], core, whole)) begin
            if (put_parked[core].size() != 0
                || (put_hold[core] && whole.hdr.msg inside {MsgPutM, MsgPutE})) begin
              put_parked[core].push_back(whole);
            end else begin
              pending.push_back(whole);
            end
          end
        end
      end

      // Held messages join the queues once their core's hold is cleared
      for (int core = 0; core < NumCores; core++) begin
        while (!put_hold[core] && put_parked[core].size() != 0) begin
          pending.push_back(put_parked[core].pop_front());
        end
      end

      // Start the oldest request of every idle line
      for (int index = 0; index < pending.size(); index++) begin
        automatic line_addr_t line = pending[index].hdr.addr;
        automatic bit         skip = directory.exists(line) && directory[line].busy;
        foreach (blocked[b]) if (blocked[b] == line) skip = 1;
        if (skip) begin
          blocked.push_back(line);
        end else begin
          blocked.push_back(line);
          start_request(pending[index]);
          pending.delete(index);
          index--;
        end
      end

      // Outputs
      for (int core = 0; core < NumCores; core++) begin
        if (snp_valid_o[core] && snp_ready_i[core]) void'(snp_queue[core].pop_front());
        if (dat_valid_o[core] && dat_ready_i[core]) void'(dat_queue[core].pop_front());
        snp_valid_o[core] <= snp_queue[core].size() != 0 && !snp_hold[core];
        dat_valid_o[core] <= dat_queue[core].size() != 0;
        if (snp_queue[core].size() != 0) snp_o[core] <= snp_queue[core][0];
        if (dat_queue[core].size() != 0) dat_o[core] <= dat_queue[core][0];
      end
      req_ready_o <= '1;
      rsp_ready_o <= '1;
    end
  end

endmodule
