// =============================================================================
// tb_directed_fwdhunt.svh : conflicting forward of an L1 line against own work
// =============================================================================

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned HuntSet        = 1;
  localparam int unsigned HuntWays       = 8;
  localparam int unsigned HuntEvents     = 4;
  localparam int unsigned HuntAfter      = 10;
  localparam int unsigned HuntTail       = 12;
  localparam int unsigned HuntTagBase    = 30000;
  localparam int unsigned HuntInitLevel  = 32;

  // Decision of the forward: Nack to a losing transactional requester, or an
  // abort with a data answer for a plain requester or a transactional one at
  // level 40, which wins with or without a level of this core
  typedef enum int {
    HuntNack,
    HuntPlain,
    HuntTxWins
  } hunt_answer_e;

  // Own work and snoops placed around the forward
  typedef enum int {
    EvNone,
    EvFabric,
    EvL2,
    EvLoadMiss,
    EvPush,
    EvOwnMiss,
    EvUpgrade,
    EvSnoopHeld,
    EvSnoopAbsent,
    EvReload,
    EvRestore,
    EvReloadAfter,
    EvRestoreAfter,
    EvHotLoads,
    EvTargetTx,
    EvTargetPlain
  } hunt_event_e;

  // Line of an event: in the L2 set of the forward, in another L2 set of its
  // L1 set, or in another L1 set
  typedef enum int {
    PlaceSameL2,
    PlaceSameL1,
    PlaceOtherL1
  } hunt_place_e;

  typedef struct {
    hunt_event_e kind;
    hunt_place_e place;
    msg_e        msg;
    int          offset;
  } hunt_event_t;

  typedef struct {
    hunt_answer_e answer;
    bit           write;
    bit           full;
    bit           dirty;
    bit           full_same;
    bit           shared;
    int           l2_only;
    msg_e         first_msg;
    int           first_gap;
    int           lead;
    int           lead_kind;
    int           ahead;
    int           count;
    hunt_event_t  events [HuntEvents];
  } hunt_plan_t;

  // SNP roles in a window
  typedef enum int {
    RoleLead,
    RoleAhead,
    RoleEvent,
    RoleTarget,
    RoleAfter
  } hunt_role_e;

  // ===========================================================================
  // Generator
  // ===========================================================================

  // Own generator, so a seed gives the same offsets under both simulators
  logic [63:0] hunt_state;

  function automatic void hunt_seed();
    hunt_state = 64'h4A17_F00D_0000_0001 ^ (64'(seed) << 24);
  endfunction

  function automatic int hunt_pick(int low, int high);
    hunt_state ^= hunt_state << 13;
    hunt_state ^= hunt_state >> 7;
    hunt_state ^= hunt_state << 17;
    return low + int'(hunt_state[62:32] % 64'(high - low + 1));
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  int         hunt_tag;
  line_data_t hunt_value    [line_addr_t];
  line_data_t hunt_alt      [line_addr_t];
  bit         hunt_mine     [line_addr_t];

  // Results of a test
  int         hunt_rounds;
  int         hunt_timed;
  int         hunt_worst;
  int         hunt_late;
  int         hunt_void;
  int         hunt_histogram [32];
  string      hunt_late_text [$];

  // Port events of the window
  bit         hunt_watch;
  int         hunt_dat_at   [line_addr_t];
  int         hunt_ld_at    [line_addr_t];
  int         hunt_st_at    [line_addr_t];
  int         hunt_snp_held;
  bit         hunt_held_at  [int];
  int         hunt_late_look;

  always @(posedge clk) begin
    if (rst_n && hunt_watch) begin
      if (dat_valid && dat_ready && dat_flit.hdr.beat == 1'b0 && !hunt_dat_at.exists(dat_flit.hdr.addr)) begin
        hunt_dat_at[dat_flit.hdr.addr] = cycle;
      end
      for (int p = 0; p < NumLoadPorts; p++) begin
        if (ld_valid[p] && ld_ready[p] && !hunt_ld_at.exists(ld_req[p].addr[WordAddrWidth-1:WordIdxWidth])) begin
          hunt_ld_at[ld_req[p].addr[WordAddrWidth-1:WordIdxWidth]] = cycle;
        end
      end
      if (st_valid && st_ready && !hunt_st_at.exists(st_req.addr[WordAddrWidth-1:WordIdxWidth])) begin
        hunt_st_at[st_req.addr[WordAddrWidth-1:WordIdxWidth]] = cycle;
      end
      if (snp_valid && !snp_ready) begin
        hunt_snp_held++;
        hunt_held_at[cycle] = 1'b1;
      end
      if (hunt_trace) hunt_trace_cycle();
    end
  end

  // Load hits of the window are checked as they are answered, because
  // their IDs are reused within the window
  bit         hunt_hot_valid [NumLoadPorts][16];
  word_t      hunt_hot_data  [NumLoadPorts][16];
  line_addr_t hunt_hot_line  [NumLoadPorts][16];
  int         hunt_hot_count;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NumLoadPorts; p++) begin
        if (ld_rsp_valid[p] && hunt_hot_valid[p][ld_rsp[p].id]) begin
          hunt_hot_valid[p][ld_rsp[p].id] = 1'b0;
          hunt_hot_count++;
          if (!hunt_hot_at.exists(hunt_hot_line[p][ld_rsp[p].id])) hunt_hot_at[hunt_hot_line[p][ld_rsp[p].id]] = cycle;
          if (ld_rsp[p].status != LdOk || ld_rsp[p].data != hunt_hot_data[p][ld_rsp[p].id]) begin
            fail($sformatf("load hit of line 0x%0h on port %0d answered %s 0x%0h, expected 0x%0h",
                           hunt_hot_line[p][ld_rsp[p].id], p, ld_rsp[p].status.name(), ld_rsp[p].data,
                           hunt_hot_data[p][ld_rsp[p].id]));
          end
        end
      end
    end
  end

  // Load of the window, checked by the monitor above
  int         hunt_hot_at    [line_addr_t];

  function automatic void hunt_watch_load(int port, line_addr_t line, int word);
    int id = hunt_issue(port, line, 1'b0, word);
    hunt_hot_valid[port][id] = 1'b1;
    hunt_hot_data[port][id]  = word_of(hunt_value[line], word);
    hunt_hot_line[port][id]  = line;
  endfunction

  function automatic bit hunt_hot_open();
    foreach (hunt_hot_valid[p, i]) if (hunt_hot_valid[p][i]) return 1'b1;
    return 1'b0;
  endfunction

  // Port activity of each cycle of the window, with +hunt_trace
  bit hunt_trace;

  function automatic void hunt_trace_cycle();
    string text = "";
    if (snp_valid) text = {text, $sformatf(" SNP %s 0x%0h%s", snp_flit.hdr.msg.name(), snp_flit.hdr.addr,
                                           snp_ready ? "" : " held")};
    if (dat_valid && dat_ready) text = {text, $sformatf(" DAT %s 0x%0h beat %0d", dat_flit.hdr.msg.name(),
                                                        dat_flit.hdr.addr, dat_flit.hdr.beat)};
    if (rsp_valid) text = {text, $sformatf(" RSP %s 0x%0h beat %0d", rsp_flit.hdr.msg.name(), rsp_flit.hdr.addr,
                                           rsp_flit.hdr.beat)};
    if (req_valid) text = {text, $sformatf(" REQ %s 0x%0h%s", req_flit.hdr.msg.name(), req_flit.hdr.addr,
                                           req_ready ? "" : " held")};
    for (int p = 0; p < NumLoadPorts; p++) begin
      if (ld_valid[p] && ld_ready[p]) text = {text, $sformatf(" LD%0d line 0x%0h", p, ld_req[p].addr[WordAddrWidth-1:WordIdxWidth])};
      if (ld_rsp_valid[p]) text = {text, $sformatf(" LDRSP%0d id %0d", p, ld_rsp[p].id)};
    end
    if (st_valid && st_ready) text = {text, $sformatf(" ST line 0x%0h tx %0b", st_req.addr[WordAddrWidth-1:WordIdxWidth], st_req.tx)};
    if (restart_valid) text = {text, $sformatf(" RESTART %s", restart.cause.name())};
    if (text != "") $display("[%0d]%s", cycle, text);
  endfunction

  // ===========================================================================
  // Lines
  // ===========================================================================

  function automatic line_addr_t hunt_new_line(int l1_set, int slice);
    line_addr_t line = line_in(HuntTagBase + hunt_tag, l1_set, slice);
    hunt_tag++;
    return line;
  endfunction

  // X sits in slice 0 of its L1 set, so its L2 set is HuntSet
  function automatic line_addr_t hunt_place_line(hunt_place_e place);
    case (place)
      PlaceSameL2: return hunt_new_line(HuntSet, 0);
      PlaceSameL1: return hunt_new_line(HuntSet, 1 + hunt_tag % 3);
      default:     return hunt_new_line((HuntSet + 1 + hunt_tag % 3) % L1SetsTest, hunt_tag % 4);
    endcase
  endfunction

  function automatic word_t hunt_word(line_addr_t line, int kind);
    return {8'hF7, 8'(kind), 16'(line >> 4), 32'(line)};
  endfunction

  // Loads without waiting for acceptance, so a batch fills both queues
  function automatic int hunt_issue(int port, line_addr_t line, logic tx, int word = 0);
    int id = ld_next[port];
    while (ld_busy[port][id]) id = (id + 1) % 16;
    ld_next[port] = (id + 1) % 16;
    ld_busy[port][id] = 1'b1;
    ld_done[port][id] = 1'b0;
    ld_pushed[port]++;
    ld_q[port].push_back('{addr: word_at(line, word), id: load_id_t'(id), tx: tx});
    return id;
  endfunction

  function automatic void hunt_store_now(line_addr_t line, int word, word_t value, logic tx);
    st_pushed++;
    st_q.push_back('{addr: word_at(line, word), mask: '1, data: value, tx: tx});
  endfunction

  task automatic hunt_check_load(int port, int id, line_addr_t line, string what, int word = 0);
    word_t      data;
    ld_status_e status;
    wait_load(port, id, data, status);
    if (status != LdOk || data != word_of(hunt_value[line], word)) begin
      fail($sformatf("%s: load of word %0d of line 0x%0h answered %s 0x%0h, expected 0x%0h", what, word, line,
                     status.name(), data, word_of(hunt_value[line], word)));
    end
  endtask

  // Plain loads of a batch, at most twelve on each port at once
  task automatic hunt_load_batch(line_addr_t lines[$], string what);
    int ids   [$];
    int ports [$];
    foreach (lines[i]) begin
      if (!hunt_value.exists(lines[i])) hunt_value[lines[i]] = memory_of(lines[i]);
      hunt_mine[lines[i]] = 1'b1;
    end
    for (int first = 0; first < lines.size(); first += 24) begin
      ids.delete();
      ports.delete();
      for (int i = first; i < lines.size() && i < first + 24; i++) begin
        ports.push_back(i % 2);
        ids.push_back(hunt_issue(i % 2, lines[i], 1'b0));
      end
      foreach (ids[k]) hunt_check_load(ports[k], ids[k], lines[first + k], what);
    end
  endtask

  // Loaded, then written by a plain store that hits the E copy
  task automatic hunt_own_batch(line_addr_t lines[$], bit dirty, string what);
    hunt_load_batch(lines, what);
    if (!dirty) return;
    foreach (lines[i]) begin
      word_t value = hunt_word(lines[i], 1);
      hunt_store_now(lines[i], 0, value, 1'b0);
      hunt_value[lines[i]] = with_word(hunt_value[lines[i]], 0, value);
    end
    while (st_q.size() > 0) tick();
    tick(24);
  endtask

  // Stores become visible in program order, so once a committed
  // transactional store is written every older plain store is too
  task automatic hunt_barrier();
    line_addr_t line  = hunt_new_line((HuntSet + 2) % L1SetsTest, 3);
    word_t      value = hunt_word(line, 6);
    while (st_q.size() > 0) tick();
    hunt_mine[line]  = 1'b1;
    hunt_value[line] = with_word(memory_of(line), 0, value);
    command_expect(CmdBegin, CmdOk, 1, "barrier begin");
    store(word_at(line, 0), value, 1'b1);
    command_expect(CmdCommit, CmdOk, 0, "barrier commit");
    tick(8);
  endtask

  function automatic string hunt_word_diff(line_data_t seen, line_data_t expected);
    string text = "";
    for (int w = 0; w < WordsPerLine; w++) begin
      if (word_of(seen, w) != word_of(expected, w)) begin
        text = {text, $sformatf(" word %0d 0x%0h expected 0x%0h", w, word_of(seen, w), word_of(expected, w))};
      end
    end
    return text;
  endfunction

  // Every line of the round is taken back by the home, so the next round
  // starts with empty sets
  task automatic hunt_clear(string what);
    line_addr_t lines [$];
    message_t   answer;
    foreach (hunt_mine[line]) begin
      bit owner  = dir_owner.exists(line) && dir_owner[line];
      bit sharer = dir_sharer.exists(line) && dir_sharer[line];
      scripted[line] = 1'b0;
      if (owner || sharer) begin
        lines.push_back(line);
        void'(send_snp(owner ? MsgFwdGetX : MsgInv, line, HigherId, '0, 1'b0));
      end
    end
    foreach (lines[i]) begin
      line_addr_t line  = lines[i];
      bit         owner = dir_owner[line];
      expect_rsp(line, answer);
      if (owner && hunt_alt.exists(line) && answer.data == hunt_alt[line]) hunt_value[line] = hunt_alt[line];
      if (owner && (answer.msg != MsgAckData || answer.data != hunt_value[line])) begin
        fail($sformatf("%s: FwdGetX of line 0x%0h answered %s, expected AckData,%s", what, line, msg_text(answer),
                       hunt_word_diff(answer.data, hunt_value[line])));
      end
      if (!owner && answer.msg != MsgAck) fail($sformatf("%s: Inv of S line 0x%0h answered %s", what, line, msg_text(answer)));
      home_after_snoop(answer, owner ? MsgFwdGetX : MsgInv);
    end
    hunt_mine.delete();
    hunt_value.delete();
    hunt_alt.delete();
  endtask

  // Lines left only in the L2: sixteen fresh lines of the L1 set after them
  // replace every way under the tree pseudo-LRU, then the home takes those
  task automatic hunt_l2_only(line_addr_t keep[$]);
    line_addr_t fillers [$];
    message_t   answer;
    if (keep.size() == 0) return;
    hunt_load_batch(keep, "line kept in the L2");
    for (int i = 0; i < 2 * int'(HuntWays) - keep.size(); i++) begin
      line_addr_t filler = hunt_new_line(HuntSet, 1 + i % 3);
      line_addr_t one [$];
      one.push_back(filler);
      fillers.push_back(filler);
      hunt_load_batch(one, "filler");
    end
    foreach (fillers[i]) void'(send_snp(MsgFwdGetX, fillers[i], HigherId, '0, 1'b0));
    foreach (fillers[i]) begin
      expect_rsp(fillers[i], answer);
      if (answer.msg != MsgAckData) fail($sformatf("FwdGetX of filler 0x%0h answered %s", fillers[i], msg_text(answer)));
      home_after_snoop(answer, MsgFwdGetX);
      hunt_mine.delete(fillers[i]);
      hunt_value.delete(fillers[i]);
    end
  endtask

  // ===========================================================================
  // Plans
  // ===========================================================================

  function automatic hunt_plan_t hunt_plan(hunt_answer_e answer, bit write);
    hunt_plan_t plan;
    plan.answer    = answer;
    plan.write     = write;
    plan.full      = 1'b0;
    plan.dirty     = 1'b0;
    plan.full_same = 1'b0;
    plan.shared    = 1'b0;
    plan.l2_only   = 0;
    plan.first_msg = MsgNone;
    plan.first_gap = 0;
    plan.lead      = 0;
    plan.lead_kind = 0;
    plan.ahead     = 0;
    plan.count     = 0;
    foreach (plan.events[e]) plan.events[e] = '{kind: EvNone, place: PlaceSameL1, msg: MsgInv, offset: 0};
    return plan;
  endfunction

  function automatic void hunt_add(ref hunt_plan_t plan, input hunt_event_e kind, hunt_place_e place,
                                   int offset, msg_e msg = MsgInv);
    plan.events[plan.count] = '{kind: kind, place: place, msg: msg, offset: offset};
    plan.count++;
  endfunction

  function automatic string hunt_answer_text(hunt_answer_e answer);
    case (answer)
      HuntNack:   return "Nack";
      HuntPlain:  return "plain";
      default:    return "tx-wins";
    endcase
  endfunction

  function automatic string hunt_place_text(hunt_place_e place);
    case (place)
      PlaceSameL2: return "same L2 set";
      PlaceSameL1: return "same L1 set";
      default:     return "other L1 set";
    endcase
  endfunction

  function automatic string hunt_event_text(hunt_event_t ev);
    string text;
    case (ev.kind)
      EvFabric:      text = "fabric fill";
      EvL2:          text = "L2 fill";
      EvLoadMiss:    text = "load miss";
      EvPush:        text = "clean-copy push";
      EvOwnMiss:     text = "store miss";
      EvUpgrade:     text = "Upgrade";
      EvSnoopHeld:   text = $sformatf("%s of a held line", ev.msg.name());
      EvSnoopAbsent: text = "Inv of a line not held";
      EvReload:      text = "reload of the full set";
      EvRestore:     text = "stores to the full set";
      EvReloadAfter:  text = "reload of the full set after the fill";
      EvRestoreAfter: text = "stores to the full set after the fill";
      EvHotLoads:    text = "two load hits a cycle for 20 cycles";
      EvTargetTx:    text = "transactional store to the forwarded line";
      EvTargetPlain: text = "plain store to the forwarded line";
      default:       text = "none";
    endcase
    return $sformatf("%s (%s) at %0d", text, hunt_place_text(ev.place), ev.offset);
  endfunction

  // Lead of the window: Invs of lines not held take a lookup pass each, Invs
  // of S lines and FwdGetX of E lines take a lookup and an update pass
  function automatic string hunt_lead_text(int kind);
    case (kind)
      0:       return "Invs of lines not held";
      1:       return "Invs of S lines";
      default: return "FwdGetX of E lines";
    endcase
  endfunction

  function automatic string hunt_plan_text(hunt_plan_t plan);
    string text = $sformatf("%s %s", hunt_answer_text(plan.answer), plan.write ? "W" : "R");
    if (plan.full) text = {text, $sformatf(", full %s set%s", plan.shared ? "shared" : plan.dirty ? "dirty" : "clean",
                                           plan.full_same ? " in the L2 set" : "")};
    if (plan.l2_only > 0) text = {text, $sformatf(", %0d lines of the L2 set only in the L2", plan.l2_only)};
    if (plan.lead > 0) text = {text, $sformatf(", lead of %0d %s", plan.lead, hunt_lead_text(plan.lead_kind))};
    text = {text, $sformatf(", %0d forwards ahead", plan.ahead)};
    if (plan.first_msg != MsgNone) begin
      text = {text, $sformatf(", sent %0d cycles after the Nack of a %s of the line", plan.first_gap,
                              plan.first_msg.name())};
    end
    for (int e = 0; e < plan.count; e++) text = {text, ", ", hunt_event_text(plan.events[e])};
    return text;
  endfunction

  // ===========================================================================
  // Round
  // ===========================================================================

  // SNP flits of the window in the order offered
  int           plan_rel    [$];
  line_addr_t   plan_line   [$];
  msg_e         plan_msg    [$];
  hunt_role_e   plan_role   [$];
  int           plan_number [$];

  function automatic void hunt_snp_plan(int rel, line_addr_t line, msg_e msg, hunt_role_e role);
    int at = plan_rel.size();
    while (at > 0 && plan_rel[at-1] > rel) at--;
    plan_rel.insert(at, rel);
    plan_line.insert(at, line);
    plan_msg.insert(at, msg);
    plan_role.insert(at, role);
  endfunction

  // Answers are taken from the RSP queue as they arrive and applied to the
  // home at once, so a request that follows an answer finds the home
  // already changed
  msg_e       hunt_open [line_addr_t];
  message_t   hunt_got  [line_addr_t];

  function automatic void hunt_collect();
    for (int i = 0; i < rsp_q.size(); ) begin
      message_t m = rsp_q[i];
      if (!hunt_open.exists(m.addr) || hunt_got.exists(m.addr)) begin
        i++;
        continue;
      end
      rsp_q.delete(i);
      hunt_got[m.addr] = m;
      home_after_snoop(m, hunt_open[m.addr]);
      if (hunt_open[m.addr] == MsgFwdGetS && m.msg == MsgAckData) dir_sharer[m.addr] = 1'b1;
    end
  endfunction

  task automatic hunt_round(int round, hunt_plan_t plan, string test);
    line_addr_t target;
    line_addr_t ev_line    [HuntEvents];
    line_addr_t full_lines [$];
    line_addr_t stream     [$];
    line_addr_t lead_lines [$];
    line_addr_t hot_lines  [$];
    line_addr_t first_fill;
    bit         plain_target;
    bit         tx_target;
    word_t      plain_value;
    line_addr_t keep       [$];
    line_addr_t batch      [$];
    line_addr_t fabric     [$];
    line_addr_t written    [line_addr_t];
    int         in_set;
    int         fills;
    int         lead_cycles;
    int         start;
    int         next;
    int         target_number;
    int         fill_answered;
    int         first_number;
    int         first_at;
    bit         first_sent;
    bit         first_answered;
    bit         fill_seen;
    int         after_at;
    int         accepted;
    int         latency;
    message_t   m;
    word_t      tx_value;
    core_id_t   from_id;
    logic       from_tx;
    level_t     from_level;
    line_data_t original;
    string      what;
    string      seen_text;

    hunt_rounds++;
    plan_rel.delete();
    plan_line.delete();
    plan_msg.delete();
    plan_role.delete();
    plan_number.delete();
    hunt_dat_at.delete();
    hunt_hot_at.delete();
    hunt_ld_at.delete();
    hunt_st_at.delete();

    // Lines kept only in the L2 come first, while the L1 set is empty
    for (int e = 0; e < plan.count; e++) begin
      ev_line[e]  = hunt_place_line(plan.events[e].place);
      if (plan.events[e].kind == EvL2) keep.push_back(ev_line[e]);
    end
    for (int i = 0; i < plan.l2_only; i++) keep.push_back(hunt_new_line(HuntSet, 0));
    hunt_l2_only(keep);

    // The forwarded line, held M
    target = hunt_new_line(HuntSet, 0);
    batch.delete();
    batch.push_back(target);
    hunt_own_batch(batch, 1'b1, "forwarded line");

    // Lines of the events that must be held before the window
    in_set = 1;
    fills  = 0;
    for (int e = 0; e < plan.count; e++) begin
      line_addr_t line = ev_line[e];
      bit         here = plan.events[e].place != PlaceOtherL1;
      batch.delete();
      batch.push_back(line);
      case (plan.events[e].kind)
        EvPush: begin
          hunt_own_batch(batch, 1'b1, "pushed line");
          in_set += here;
        end
        EvUpgrade: begin
          gets_state[line] = MesiS;
          hunt_load_batch(batch, "shared line");
          in_set += here;
        end
        EvSnoopHeld: begin
          if (plan.events[e].msg == MsgInv) gets_state[line] = MesiS;
          hunt_own_batch(batch, plan.events[e].msg != MsgInv, "snooped line");
          in_set += here;
        end
        EvFabric, EvL2, EvLoadMiss: fills += here;
        EvHotLoads: in_set += 2 * here;
        default: ;
      endcase
    end

    // The full set takes a victim for every fill of the window
    if (plan.full) begin
      batch.delete();
      for (int i = in_set; i < int'(HuntWays); i++) begin
        line_addr_t line = plan.full_same ? hunt_new_line(HuntSet, 0) : hunt_new_line(HuntSet, 1 + i % 3);
        batch.push_back(line);
        full_lines.push_back(line);
        if (plan.shared) gets_state[line] = MesiS;
      end
      hunt_own_batch(batch, plan.dirty && !plan.shared, "line of the full set");
    end else if (in_set + fills > int'(HuntWays)) begin
      fail($sformatf("%s round %0d: %0d lines and %0d fills for one L1 set", test, round, in_set, fills));
    end

    // Lines of the lead, ahead of the lines of the forwards in the L1
    for (int i = 0; i < plan.lead; i++) begin
      line_addr_t line = hunt_new_line((HuntSet + 1 + i % 3) % L1SetsTest, i % 4);
      lead_lines.push_back(line);
      if (plan.lead_kind == 1) gets_state[line] = MesiS;
    end
    if (plan.lead_kind != 0) hunt_load_batch(lead_lines, "line of the lead");

    // Forwards ahead and after, of M lines in the other L1 sets
    for (int i = 0; i < plan.ahead + int'(HuntAfter); i++) begin
      stream.push_back(hunt_new_line((HuntSet + 1 + i % 3) % L1SetsTest, i / 3));
    end
    hunt_own_batch(stream, 1'b1, "stream line");

    // Lines read by the load hits, two of the L1 set of the forward or of
    // another L1 set
    for (int e = 0; e < plan.count; e++) begin
      if (plan.events[e].kind == EvHotLoads) begin
        batch.delete();
        for (int i = 0; i < 2; i++) begin
          line_addr_t line = plan.events[e].place == PlaceOtherL1 ? hunt_new_line((HuntSet + 2) % L1SetsTest, i)
                                                                 : hunt_new_line(HuntSet, 2 + i);
          batch.push_back(line);
          hot_lines.push_back(line);
        end
        hunt_own_batch(batch, 1'b1, "line of the load hits");
      end
    end

    // Transaction, with the forwarded line accessed last in its set
    command_expect(CmdBegin, CmdOk, 1, "begin");
    if (plan.write) begin
      tx_value = hunt_word(target, 2);
      original = hunt_value[target];
      store(word_at(target, 2), tx_value, 1'b1);
      tick(40);
      load_expect(word_at(target, 3), 1'b0, word_of(hunt_value[target], 3), "forwarded line");
    end else begin
      load_expect(word_at(target, 1), 1'b1, word_of(hunt_value[target], 1), "read set");
      tick(10);
    end

    // Misses answered by the test in the window
    for (int e = 0; e < plan.count; e++) begin
      if (plan.events[e].kind == EvFabric) begin
        line_addr_t line = ev_line[e];
        scripted[line]   = 1'b1;
        hunt_mine[line]  = 1'b1;
        hunt_value[line] = memory_of(line);
        hunt_watch_load(e % 2, line, 0);
        if (fabric.size() == 0) first_fill = line;
        expect_req(line, m);
        if (m.msg != MsgGetS) fail($sformatf("%s round %0d: %s for a load miss", test, round, msg_text(m)));
        fabric.push_back(line);
      end
    end
    tick(8);

    // SNP flits of the window
    for (int i = 0; i < plan.lead; i++) begin
      hunt_snp_plan(-plan.lead - plan.ahead + i, lead_lines[i], plan.lead_kind == 2 ? MsgFwdGetX : MsgInv, RoleLead);
    end
    for (int i = 0; i < plan.ahead; i++) hunt_snp_plan(-plan.ahead + i, stream[i], MsgFwdGetX, RoleAhead);
    for (int e = 0; e < plan.count; e++) begin
      if (plan.events[e].kind inside {EvSnoopHeld, EvSnoopAbsent}) begin
        hunt_snp_plan(plan.events[e].offset, ev_line[e], plan.events[e].msg, RoleEvent);
      end
    end
    hunt_snp_plan(0, target, MsgFwdGetX, RoleTarget);
    for (int i = 0; i < int'(HuntAfter); i++) begin
      hunt_snp_plan(1 + i, stream[plan.ahead + i], MsgFwdGetX, RoleAfter);
    end

    lead_cycles = plan.lead + plan.ahead;
    for (int e = 0; e < plan.count; e++) begin
      if (-plan.events[e].offset > lead_cycles) lead_cycles = -plan.events[e].offset;
    end
    lead_cycles += 1;

    // Window: each step runs at the falling edge of the cycle before its
    // relative cycle, so a flit queued there is offered in that cycle
    case (plan.answer)
      HuntNack:   begin from_id = HigherId; from_tx = 1'b1; from_level = '0;      end
      HuntPlain:  begin from_id = HigherId; from_tx = 1'b0; from_level = '0;      end
      default:    begin from_id = LowerId;  from_tx = 1'b1; from_level = lvl(40); end
    endcase
    @(negedge clk);
    start         = cycle + 1 + lead_cycles;
    next          = 0;
    target_number = -1;
    fill_answered = 0;
    fill_seen     = 1'b0;
    first_sent     = 1'b0;
    plain_target   = 1'b0;
    tx_target      = 1'b0;
    plain_value    = '0;
    first_answered = 1'b0;
    first_at       = 0;
    after_at      = -1000;
    hunt_snp_held = 0;
    hunt_held_at.delete();
    hunt_watch    = 1'b1;
    for (int rel = -lead_cycles; next < plan_rel.size() || rel <= int'(HuntTail); rel++) begin
      // A Nacked snoop of the same line goes first, and the forward follows
      // its answer, as a blocking home sends it
      if (plan.first_msg != MsgNone && !first_sent && next < plan_rel.size() && plan_role[next] == RoleTarget
          && plan_rel[next] <= rel && snp_q.size() <= 1) begin
        first_number = send_snp(plan.first_msg, target, HigherId, '0, 1'b1);
        first_sent   = 1'b1;
      end
      if (first_sent && !first_answered) begin
        foreach (rsp_q[i]) begin
          if (rsp_q[i].addr == target && !first_answered) begin
            m = rsp_q[i];
            rsp_q.delete(i);
            first_answered = 1'b1;
            first_at       = rel;
            if (m.msg != MsgNack || m.level != lvl(HuntInitLevel)) begin
              fail($sformatf("%s round %0d: %s of line 0x%0h from a transactional requester answered %s, expected Nack level %0d",
                             test, round, plan.first_msg.name(), target, msg_text(m), HuntInitLevel));
            end
            break;
          end
        end
      end
      if (next < plan_rel.size() && plan_rel[next] <= rel && snp_q.size() <= 1
          && (plan.first_msg == MsgNone || plan_role[next] != RoleTarget
              || first_answered && rel >= first_at + plan.first_gap)) begin
        bit       tx     = plan_role[next] == RoleTarget ? from_tx : 1'b0;
        core_id_t id     = plan_role[next] == RoleTarget ? from_id : HigherId;
        level_t   level  = plan_role[next] == RoleTarget ? from_level : '0;
        int       number = send_snp(plan_msg[next], plan_line[next], id, level, tx);
        hunt_open[plan_line[next]] = plan_msg[next];
        plan_number.push_back(number);
        if (plan_role[next] == RoleTarget) target_number = number;
        next++;
      end
      // The full set is touched again a given number of cycles after the
      // load of the first fill is answered, which is when its victim leaves
      if (!fill_seen && fabric.size() > 0 && hunt_hot_at.exists(first_fill)) begin
        fill_seen     = 1'b1;
        fill_answered = rel;
      end
      for (int e = 0; e < plan.count; e++) begin
        line_addr_t line = ev_line[e];
        hunt_event_e kind = plan.events[e].kind;
        if (kind inside {EvReloadAfter, EvRestoreAfter}) begin
          if (!fill_seen || fill_answered + plan.events[e].offset != rel) continue;
          kind = kind == EvReloadAfter ? EvReload : EvRestore;
          after_at = start + rel;
        end else if (plan.events[e].offset != rel) begin
          continue;
        end
        case (kind)
          EvFabric: begin
            send_data(line, MesiE, memory_of(line));
            dir_owner[line] = 1'b1;
            scripted[line]  = 1'b0;
          end
          EvL2, EvLoadMiss: begin
            int port = e % 2;
            hunt_mine[line] = 1'b1;
            if (!hunt_value.exists(line)) hunt_value[line] = memory_of(line);
            hunt_watch_load(port, line, 0);
          end
          EvPush: begin
            word_t value = hunt_word(line, 3);
            hunt_store_now(line, 1, value, 1'b1);
            written[line] = line;
          end
          EvOwnMiss, EvUpgrade: begin
            word_t value = hunt_word(line, 4);
            hunt_mine[line] = 1'b1;
            if (!hunt_value.exists(line)) hunt_value[line] = memory_of(line);
            hunt_store_now(line, 0, value, 1'b0);
            hunt_value[line] = with_word(hunt_value[line], 0, value);
          end
          EvReload: begin
            foreach (full_lines[i]) begin
              hunt_watch_load(i % 2, full_lines[i], 0);
            end
          end
          EvRestore: begin
            foreach (full_lines[i]) begin
              word_t value = hunt_word(full_lines[i], 5);
              hunt_store_now(full_lines[i], 0, value, 1'b0);
              hunt_value[full_lines[i]] = with_word(hunt_value[full_lines[i]], 0, value);
            end
          end
          EvTargetTx: begin
            hunt_store_now(target, 4, hunt_word(target, 7), 1'b1);
            tx_target = 1'b1;
          end
          EvTargetPlain: begin
            plain_value = hunt_word(target, 8);
            hunt_store_now(target, 5, plain_value, 1'b0);
            plain_target = 1'b1;
          end
          default: ;
        endcase
      end
      for (int e = 0; e < plan.count; e++) begin
        if (plan.events[e].kind == EvHotLoads && rel >= plan.events[e].offset && rel < plan.events[e].offset + 20) begin
          for (int p = 0; p < NumLoadPorts; p++) begin
            int busy = 0;
            foreach (ld_busy[p][i]) busy += ld_busy[p][i];
            if (busy < 8) begin
              line_addr_t line = hot_lines[((rel + p) % 2 + 2) % 2];
              int         word = ((2 * rel + p) % 8 + 8) % 8;
              hunt_watch_load(p, line, word);
            end
          end
        end
      end
      hunt_collect();
      @(negedge clk);
    end

    // Answers of the window
    wait_snp_accepted(target_number, accepted);
    for (int i = 0; i < plan_rel.size(); i++) begin
      line_addr_t line   = plan_line[i];
      int         waited = 0;
      while (!hunt_got.exists(line)) begin
        tick();
        hunt_collect();
        if (++waited > int'(ReqTimeout)) hang($sformatf("%s round %0d: no answer for line 0x%0h", test, round, line));
      end
      m = hunt_got[line];
      if (plan_role[i] == RoleTarget) begin
        latency = m.cycle - accepted;
        what    = $sformatf("%s round %0d: FwdGetX of line 0x%0h (%s), SNP accepted in %0d",
                            test, round, line, hunt_plan_text(plan), accepted);
        if (plan.answer == HuntNack) begin
          if (m.msg != MsgNack || m.level != lvl(HuntInitLevel)) begin
            fail($sformatf("%s: answered %s, expected Nack level %0d", what, msg_text(m), HuntInitLevel));
          end
        end else begin
          line_data_t expected = plan.write ? original : hunt_value[line];
          line_data_t stored   = with_word(expected, 5, plain_value);
          if (plain_target && m.data == stored) expected = stored;
          if (m.msg != MsgAckData || m.data != expected) begin
            fail($sformatf("%s: answered %s, expected AckData,%s", what, msg_text(m),
                           hunt_word_diff(m.data, expected)));
          end
          hunt_value[line] = expected;
        end
      end else if (plan_msg[i] == MsgInv) begin
        if (m.msg != MsgAck) fail($sformatf("%s round %0d: Inv of line 0x%0h answered %s", test, round, line, msg_text(m)));
      end else begin
        if (m.msg != MsgAckData || m.data != hunt_value[line]) begin
          fail($sformatf("%s round %0d: %s of line 0x%0h answered %s, expected AckData,%s", test, round,
                         plan_msg[i].name(), line, msg_text(m), hunt_word_diff(m.data, hunt_value[line])));
        end
      end
    end
    hunt_open.delete();
    hunt_got.delete();
    hunt_watch = 1'b0;

    // Actual offsets of the events against the acceptance of the forward
    seen_text = "";
    for (int e = 0; e < plan.count; e++) begin
      line_addr_t line = ev_line[e];
      int         at   = -1000;
      case (plan.events[e].kind)
        EvFabric:                       if (hunt_dat_at.exists(line)) at = hunt_dat_at[line];
        EvL2, EvLoadMiss:               if (hunt_ld_at.exists(line)) at = hunt_ld_at[line];
        EvPush, EvOwnMiss, EvUpgrade:   if (hunt_st_at.exists(line)) at = hunt_st_at[line];
        EvSnoopHeld, EvSnoopAbsent: begin
          foreach (plan_line[i]) if (plan_line[i] == line) at = snp_accept_q[plan_number[i]];
        end
        EvReloadAfter, EvRestoreAfter:  at = after_at;
        default:                        at = start + plan.events[e].offset;
      endcase
      seen_text = {seen_text, $sformatf(" %s t%s%0d", hunt_event_text(plan.events[e]),
                                        at >= accepted ? "+" : "", at - accepted)};
    end

    hunt_timed++;
    if (latency >= 0 && latency < 32) hunt_histogram[latency]++;
    if (latency > hunt_worst) hunt_worst = latency;
    if (plan.first_msg != MsgNone) begin
      seen_text = {seen_text, $sformatf(" first SNP of the line accepted t%0d", snp_accept_q[first_number] - accepted)};
    end

    // SNP held in the cycle after the forward, as when its L2 set is busy
    if (hunt_held_at.exists(accepted + 1)) begin
      hunt_late_look++;
      seen_text = {seen_text, " SNP held t+1"};
    end
    $display("%s round %0d: %s, SNP offered in %0d accepted in %0d, first RSP flit in %0d, %0d cycles (limit %0d), SNP held %0d cycles, seen:%s",
             test, round, hunt_plan_text(plan), start, accepted, latency + accepted, latency, SnoopLimit,
             hunt_snp_held, seen_text);
    if (latency > int'(SnoopLimit)) begin
      hunt_late++;
      hunt_late_text.push_back($sformatf("round %0d, %0d cycles:%s", round, latency, seen_text));
      fail($sformatf("%s: first RSP flit in %0d, %0d cycles after acceptance, limit %0d, seen:%s",
                     what, latency + accepted, latency, SnoopLimit, seen_text));
    end

    // Outcome of the transaction
    if (plan.answer == HuntNack) begin
      command_expect(CmdCommit, CmdOk, 0, "commit");
      if (plan.write) hunt_value[target] = with_word(hunt_value[target], 2, tx_value);
      if (tx_target) hunt_value[target] = with_word(hunt_value[target], 4, hunt_word(target, 7));
      foreach (written[line]) hunt_value[line] = with_word(hunt_value[line], 1, hunt_word(line, 3));
    end else begin
      expect_restart(plan.answer == HuntPlain ? CauseConflictNtx : CauseConflictTx, what);
    end

    // Loads of the window, then the stores
    begin
      int waited = 0;
      while (hunt_hot_open()) begin
        tick();
        if (++waited > int'(ReqTimeout)) begin
          foreach (hunt_hot_valid[p, i]) begin
            if (hunt_hot_valid[p][i]) fail($sformatf("load hit of line 0x%0h on port %0d ID %0d never answered",
                                                     hunt_hot_line[p][i], p, i));
          end
          hang("load hits not answered");
        end
      end
    end
    for (int e = 0; e < plan.count; e++) begin
      if (plan.events[e].kind == EvL2 && request_sent(ev_line[e], MsgGetS, start - lead_cycles)) begin
        hunt_void++;
        note($sformatf("round %0d: line 0x%0h kept for an L2 fill was requested from the home", round, ev_line[e]));
      end
    end
    // A plain store written into a line with W set is discarded with the
    // transaction, so it is lost or kept as it meets the abort
    if (plain_target) begin
      if ((plan.write || tx_target) && plan.answer != HuntNack) hunt_alt[target] = hunt_value[target];
      hunt_value[target] = with_word(hunt_value[target], 5, plain_value);
    end
    hunt_barrier();
    hunt_clear(test);
    expect_no_restart($sformatf("%s round %0d", test, round), 10);
    check_quiet($sformatf("%s round %0d", test, round));
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // With +sig the transactions begin with CTRL.sig_enable set, under which
  // the limit holds as well
  task automatic hunt_start();
    hunt_seed();
    if ($test$plusargs("sig")) begin
      apb_write(12'h000, 32'h3);
      note("CTRL.sig_enable set");
    end
    hunt_tag          = 0;
    hunt_rounds       = 0;
    hunt_timed        = 0;
    hunt_worst        = 0;
    hunt_late         = 0;
    hunt_void         = 0;
    hunt_late_look    = 0;
    hunt_hot_count    = 0;
    hunt_trace        = $test$plusargs("hunt_trace");
    rsp_stall_percent = 0;
    rsp_hold          = 1'b0;
    foreach (hunt_histogram[i]) hunt_histogram[i] = 0;
    hunt_late_text.delete();
    hunt_value.delete();
    hunt_mine.delete();
  endtask

  task automatic hunt_summary(string test);
    string spread = "";
    for (int i = 0; i < 32; i++) begin
      if (hunt_histogram[i] > 0) spread = {spread, $sformatf(" %0d:%0d", i, hunt_histogram[i])};
    end
    $display("%s: %0d rounds, %0d conflicting forwards timed, worst %0d cycles (limit %0d), %0d late, latencies%s",
             test, hunt_rounds, hunt_timed, hunt_worst, SnoopLimit, hunt_late, spread);
    $display("%s: SNP held in the cycle after the forward in %0d rounds", test, hunt_late_look);
    foreach (hunt_late_text[i]) $display("%s: late %s", test, hunt_late_text[i]);
    if (hunt_hot_count > 0) $display("%s: %0d loads of the windows checked", test, hunt_hot_count);
    if (hunt_void > 0) $display("%s: %0d L2 fills went to the home", test, hunt_void);
    if (hunt_timed == 0) fail("no conflicting forward was timed");
  endtask

  // One fill into the L1 set of the forward at every offset. Each offset is
  // run with a plain requester on a read-set line, whose data answer is the
  // slowest, and once more with another requester or a write-set line.
  function automatic hunt_plan_t hunt_rotate(int round, int turn);
    case (turn % 4)
      0:       return hunt_plan(HuntNack, 1'b0);
      1:       return hunt_plan(HuntPlain, 1'b1);
      2:       return hunt_plan(HuntTxWins, 1'b0);
      default: return hunt_plan(HuntNack, 1'b1);
    endcase
  endfunction

  task automatic fwdhunt_fill(hunt_event_e kind, string test);
    int first = kind == EvFabric ? -14 : -24;
    int last  = 6;
    int round = 0;
    int turn  = 0;
    hunt_start();
    for (int variant = 0; variant < 5; variant++) begin
      for (int offset = first; offset <= last; offset++) begin
        for (int pass = 0; pass < 2; pass++) begin
          hunt_plan_t plan;
          if (pass == 0) begin
            plan = hunt_plan(HuntPlain, 1'b0);
          end else begin
            plan = hunt_rotate(round, turn);
            turn++;
          end
          case (variant)
            0: hunt_add(plan, kind, PlaceSameL1, offset);
            1: hunt_add(plan, kind, PlaceSameL2, offset);
            2: begin plan.full = 1'b1; plan.dirty = 1'b0; hunt_add(plan, kind, PlaceSameL1, offset); end
            3: begin plan.full = 1'b1; plan.dirty = 1'b1; hunt_add(plan, kind, PlaceSameL1, offset); end
            default: begin
              plan.full = 1'b1; plan.dirty = 1'b1; plan.full_same = 1'b1;
              hunt_add(plan, kind, PlaceSameL2, offset);
            end
          endcase
          plan.ahead = ((offset + pass) % 2 == 0) ? 0 : 2;
          hunt_round(round++, plan, test);
        end
      end
    end
    hunt_summary(test);
  endtask

  // Random plans: one to three events of any kind and place at random
  // offsets, with or without a lead, forwards ahead and a full L1 set
  function automatic hunt_event_t hunt_random_event(int lead);
    hunt_event_e kinds [13] = '{EvFabric, EvL2, EvLoadMiss, EvPush, EvOwnMiss, EvUpgrade, EvSnoopHeld,
                                EvSnoopAbsent, EvFabric, EvL2, EvHotLoads, EvTargetTx, EvTargetPlain};
    msg_e        msgs  [3]  = '{MsgInv, MsgFwdGetS, MsgFwdGetX};
    hunt_event_t ev;
    ev.kind   = kinds[hunt_pick(0, 12)];
    ev.place  = hunt_place_e'(hunt_pick(0, 2));
    ev.msg    = msgs[hunt_pick(0, 2)];
    ev.offset = hunt_pick(-24 - lead, 2);
    if (ev.kind inside {EvSnoopHeld, EvSnoopAbsent}) ev.offset = hunt_pick(-4, -1);
    if (ev.kind == EvSnoopAbsent) ev.msg = MsgInv;
    if (ev.kind == EvL2 && ev.place == PlaceOtherL1) ev.place = PlaceSameL1;
    return ev;
  endfunction

  task automatic fwdhunt_random(string test);
    int rounds = 150;
    void'($value$plusargs("rounds=%d", rounds));
    hunt_start();
    for (int round = 0; round < rounds; round++) begin
      hunt_plan_t plan   = hunt_plan(hunt_answer_e'(hunt_pick(0, 2)), hunt_pick(0, 2) == 0);
      int         events = hunt_pick(1, 3);
      int         fills  = 0;
      plan.full      = hunt_pick(0, 2) == 0;
      plan.dirty     = hunt_pick(0, 1);
      plan.full_same = plan.full && hunt_pick(0, 1);
      plan.shared    = plan.full && hunt_pick(0, 3) == 0;
      plan.ahead     = hunt_pick(0, 3) == 0 ? 2 * hunt_pick(1, 4) : 0;
      plan.lead      = hunt_pick(0, 2) == 0 ? hunt_pick(20, 60) : 0;
      plan.lead_kind = hunt_pick(0, 2);
      for (int e = 0; e < events; e++) begin
        hunt_event_t ev = hunt_random_event(plan.lead);
        // Events that hold a line of the L1 set or fill it stay within its ways
        if (!plan.full && ev.place != PlaceOtherL1) begin
          if (fills >= 4) ev.place = PlaceOtherL1;
          fills++;
        end
        hunt_add(plan, ev.kind, ev.place, ev.offset, ev.msg);
      end
      if (plan.full && plan.events[0].kind == EvFabric && hunt_pick(0, 1) == 0) begin
        hunt_add(plan, hunt_pick(0, 1) ? EvReloadAfter : EvRestoreAfter, PlaceSameL1, hunt_pick(0, 4));
      end
      hunt_round(round, plan, test);
    end
    hunt_summary(test);
  endtask

  // Two events over a grid of offsets, with a plain requester on a
  // read-set line and no forward ahead
  task automatic hunt_grid(hunt_event_e kind_a, hunt_place_e place_a, int first_a, int last_a,
                           hunt_event_e kind_b, hunt_place_e place_b, int first_b, int last_b,
                           string test, ref int round);
    for (int a = first_a; a <= last_a; a++) begin
      for (int b = first_b; b <= last_b; b++) begin
        hunt_plan_t plan = hunt_plan(HuntPlain, 1'b0);
        hunt_add(plan, kind_a, place_a, a);
        if (kind_b != EvNone) hunt_add(plan, kind_b, place_b, b);
        hunt_round(round++, plan, test);
      end
    end
  endtask

  task automatic fwdhunt_grid(hunt_event_e kind_a, hunt_place_e place_a, int first_a, int last_a,
                              hunt_event_e kind_b, hunt_place_e place_b, int first_b, int last_b,
                              string test);
    int round = 0;
    hunt_start();
    hunt_grid(kind_a, place_a, first_a, last_a, kind_b, place_b, first_b, last_b, test, round);
    hunt_summary(test);
  endtask

  // Stores of the core to the forwarded line and load hits in every cycle,
  // alone and with a fill of the L1 set or of the L2 set of the forward
  task automatic fwdhunt_core(string test);
    int round = 0;
    hunt_start();
    hunt_grid(EvTargetPlain, PlaceSameL2, -12, 4, EvNone, PlaceSameL1, 0, 0, test, round);
    hunt_grid(EvTargetTx, PlaceSameL2, -12, 4, EvNone, PlaceSameL1, 0, 0, test, round);
    hunt_grid(EvHotLoads, PlaceSameL1, -22, 2, EvNone, PlaceSameL1, 0, 0, test, round);
    hunt_grid(EvHotLoads, PlaceOtherL1, -22, 2, EvNone, PlaceSameL1, 0, 0, test, round);
    hunt_grid(EvTargetPlain, PlaceSameL2, -6, 2, EvFabric, PlaceSameL1, -11, -6, test, round);
    hunt_grid(EvTargetTx, PlaceSameL2, -6, 2, EvFabric, PlaceSameL1, -11, -6, test, round);
    hunt_grid(EvTargetPlain, PlaceSameL2, -6, 2, EvFabric, PlaceSameL2, -6, -2, test, round);
    hunt_grid(EvTargetTx, PlaceSameL2, -6, 2, EvFabric, PlaceSameL2, -6, -2, test, round);
    hunt_grid(EvHotLoads, PlaceSameL1, -14, 2, EvFabric, PlaceSameL2, -6, -2, test, round);
    hunt_summary(test);
  endtask

  // ===========================================================================
  // Sweeps set by plusargs
  // ===========================================================================

  function automatic hunt_event_e hunt_kind_arg(string name);
    case (name)
      "fabric":       return EvFabric;
      "l2":           return EvL2;
      "miss":         return EvLoadMiss;
      "push":         return EvPush;
      "own":          return EvOwnMiss;
      "upgrade":      return EvUpgrade;
      "snoop_held":   return EvSnoopHeld;
      "snoop_absent": return EvSnoopAbsent;
      "reload":       return EvReload;
      "restore":      return EvRestore;
      "reload_after": return EvReloadAfter;
      "restore_after": return EvRestoreAfter;
      "hot":          return EvHotLoads;
      "target_tx":    return EvTargetTx;
      "target_plain": return EvTargetPlain;
      "none":         return EvNone;
      default: begin
        fail($sformatf("unknown event %s", name));
        return EvNone;
      end
    endcase
  endfunction

  function automatic hunt_place_e hunt_place_arg(string name);
    case (name)
      "same_l2":  return PlaceSameL2;
      "same_l1":  return PlaceSameL1;
      "other_l1": return PlaceOtherL1;
      default: begin
        fail($sformatf("unknown place %s", name));
        return PlaceSameL1;
      end
    endcase
  endfunction

  function automatic msg_e hunt_msg_arg(string name);
    case (name)
      "fwdgets": return MsgFwdGetS;
      "fwdgetx": return MsgFwdGetX;
      default:   return MsgInv;
    endcase
  endfunction

  typedef struct {
    hunt_event_e kind;
    hunt_place_e place;
    msg_e        msg;
    int          first;
    int          last;
  } hunt_axis_t;

  function automatic hunt_axis_t hunt_axis_arg(string prefix);
    hunt_axis_t axis;
    string      text;
    axis.kind  = EvNone;
    axis.place = PlaceSameL1;
    axis.msg   = MsgInv;
    axis.first = 0;
    axis.last  = 0;
    if ($value$plusargs({prefix, "=%s"}, text)) axis.kind = hunt_kind_arg(text);
    if ($value$plusargs({prefix, "_place=%s"}, text)) axis.place = hunt_place_arg(text);
    if ($value$plusargs({prefix, "_msg=%s"}, text)) axis.msg = hunt_msg_arg(text);
    void'($value$plusargs({prefix, "_first=%d"}, axis.first));
    void'($value$plusargs({prefix, "_last=%d"}, axis.last));
    return axis;
  endfunction

  // One or two events over every pair of offsets. +answer picks the
  // decision (plain, nack, txwins, or both: plain and then one of the others).
  task automatic fwdhunt_sweep();
    hunt_axis_t a = hunt_axis_arg("a");
    hunt_axis_t b = hunt_axis_arg("b");
    hunt_axis_t c = hunt_axis_arg("c");
    int         spread = 1000;
    string      answer = "plain";
    string      test   = "fwdhunt_sweep";
    int         round  = 0;
    int         turn   = 0;
    int         ahead  = 0;
    int         lead   = 0;
    int         passes;
    void'($value$plusargs("answer=%s", answer));
    void'($value$plusargs("name=%s", test));
    void'($value$plusargs("ahead=%d", ahead));
    void'($value$plusargs("lead=%d", lead));
    void'($value$plusargs("spread=%d", spread));
    passes = answer == "both" ? 2 : 1;
    if (b.kind == EvNone) begin
      b.first = 0;
      b.last  = 0;
    end
    hunt_start();
    for (int oa = a.first; oa <= a.last; oa++) begin
      for (int ob = b.first; ob <= b.last; ob++) begin
        if (b.kind != EvNone && (ob < oa || ob > oa + spread) && spread < 1000) continue;
        for (int pass = 0; pass < passes; pass++) begin
          hunt_plan_t plan;
          case (answer)
            "nack":   plan = hunt_plan(HuntNack, 1'b0);
            "txwins": plan = hunt_plan(HuntTxWins, 1'b0);
            "both": begin
              if (pass == 0) begin
                plan = hunt_plan(HuntPlain, 1'b0);
              end else begin
                plan = hunt_rotate(round, turn);
                turn++;
              end
            end
            default:  plan = hunt_plan(HuntPlain, 1'b0);
          endcase
          if ($test$plusargs("write")) plan.write = 1'b1;
          plan.full      = $test$plusargs("full");
          plan.dirty     = $test$plusargs("dirty");
          plan.full_same = $test$plusargs("full_same");
          plan.shared    = $test$plusargs("shared");
          void'($value$plusargs("l2_only=%d", plan.l2_only));
          plan.ahead     = ahead;
          plan.lead      = lead;
          void'($value$plusargs("lead_kind=%d", plan.lead_kind));
          if (a.kind != EvNone) hunt_add(plan, a.kind, a.place, oa, a.msg);
          if (b.kind != EvNone) hunt_add(plan, b.kind, b.place, ob, b.msg);
          if (c.kind != EvNone) hunt_add(plan, c.kind, c.place, c.first, c.msg);
          hunt_round(round++, plan, test);
        end
      end
    end
    hunt_summary(test);
  endtask

  // ===========================================================================
  // Busy L2 set and an install into the L1 set
  // ===========================================================================

  // Each own operation of the L2 set of the forward is placed over a window
  // of offsets around those that hold SNP in the cycle after the forward,
  // which are the cycles in which it keeps the lookup of the forward a cycle
  // late, and the fill of another L2 set of the L1 set is swept around the
  // offsets at which its install meets the L1 look of the forward.
  typedef struct {
    hunt_event_e kind;
    msg_e        msg;
    int          first;
    int          last;
  } hunt_window_t;

  task automatic fwdhunt_busy(hunt_event_e fill, string test);
    hunt_window_t windows [$];
    int           fill_first;
    int           round = 0;
    case (fill)
      EvFabric: fill_first = -11;
      EvL2:     fill_first = -13;
      default:  fill_first = -23;
    endcase
    windows.push_back('{kind: EvFabric,      msg: MsgInv,     first: -6,  last: -2});
    windows.push_back('{kind: EvL2,          msg: MsgInv,     first: -7,  last: -3});
    windows.push_back('{kind: EvLoadMiss,    msg: MsgInv,     first: -18, last: -14});
    windows.push_back('{kind: EvLoadMiss,    msg: MsgInv,     first: -7,  last: -3});
    windows.push_back('{kind: EvOwnMiss,     msg: MsgInv,     first: -15, last: -11});
    windows.push_back('{kind: EvOwnMiss,     msg: MsgInv,     first: -4,  last: 0});
    windows.push_back('{kind: EvUpgrade,     msg: MsgInv,     first: -14, last: -10});
    windows.push_back('{kind: EvUpgrade,     msg: MsgInv,     first: -4,  last: 0});
    windows.push_back('{kind: EvPush,        msg: MsgInv,     first: -9,  last: -5});
    windows.push_back('{kind: EvPush,        msg: MsgInv,     first: -4,  last: 0});
    windows.push_back('{kind: EvSnoopAbsent, msg: MsgInv,     first: -3,  last: -1});
    windows.push_back('{kind: EvSnoopHeld,   msg: MsgInv,     first: -3,  last: -1});
    windows.push_back('{kind: EvSnoopHeld,   msg: MsgFwdGetS, first: -3,  last: -1});
    windows.push_back('{kind: EvSnoopHeld,   msg: MsgFwdGetX, first: -3,  last: -1});
    hunt_start();
    foreach (windows[w]) begin
      for (int busy = windows[w].first; busy <= windows[w].last; busy++) begin
        for (int offset = fill_first; offset <= fill_first + 6; offset++) begin
          hunt_plan_t plan = hunt_plan(HuntPlain, 1'b0);
          hunt_add(plan, windows[w].kind, PlaceSameL2, busy, windows[w].msg);
          hunt_add(plan, fill, PlaceSameL1, offset);
          hunt_round(round++, plan, test);
        end
      end
    end
    hunt_summary(test);
  endtask

  // ===========================================================================
  // Own work passed by a snoop stream
  // ===========================================================================

  // The forward closes a lead of snoops, one offered per cycle, and one own
  // operation of its L2 set starts at every offset of the lead, so that it
  // has been passed by 15, 16 or up to 25 snoop passes when the forward is
  // accepted. The lead is made of Invs of lines not held (a lookup pass
  // each), Invs of S lines (a lookup and an update pass each) or plain
  // FwdGetX of E lines (the same two passes and a data answer each). Each
  // offset runs once more behind an Inv of another
  // line of the L2 set just ahead of the forward, which holds its lookup a
  // cycle.
  localparam int unsigned HuntPassLead = 40;

  task automatic fwdhunt_pass(hunt_event_e kind, bit full, bit dirty, hunt_event_e after, string test);
    int round = 0;
    hunt_start();
    for (int lead_kind = 0; lead_kind <= 2; lead_kind++) begin
      for (int ahead = 0; ahead < 2; ahead++) begin
        for (int offset = -int'(HuntPassLead) - 4; offset <= 0; offset++) begin
          hunt_plan_t plan = hunt_plan(HuntPlain, 1'b0);
          plan.lead      = HuntPassLead;
          plan.lead_kind = lead_kind;
          plan.full      = full;
          plan.dirty     = dirty;
          plan.full_same = full;
          hunt_add(plan, kind, full ? PlaceSameL1 : PlaceSameL2, offset);
          if (after != EvNone) hunt_add(plan, after, PlaceSameL1, round % 3);
          if (ahead) hunt_add(plan, EvSnoopAbsent, PlaceSameL2, -1);
          hunt_round(round++, plan, test);
        end
      end
    end
    hunt_summary(test);
  endtask

  // Plain stores to the seven S lines of the L2 set of the forward drain
  // one Upgrade at a time under a lead of Invs of S lines, while a fill of
  // the L1 set takes one of them as its victim
  task automatic fwdhunt_upgrades(string test);
    int round = 0;
    hunt_start();
    for (int stores = -68; stores <= -66; stores++) begin
      for (int fill = -64; fill <= -46; fill++) begin
        hunt_plan_t plan = hunt_plan(HuntPlain, 1'b0);
        plan.lead      = 70;
        plan.lead_kind = 1;
        plan.full      = 1'b1;
        plan.full_same = 1'b1;
        plan.shared    = 1'b1;
        hunt_add(plan, EvFabric, PlaceSameL1, fill);
        hunt_add(plan, EvRestore, PlaceSameL1, stores);
        hunt_round(round++, plan, test);
      end
    end
    hunt_summary(test);
  endtask

  // ===========================================================================
  // Snoops of the same line and full data answer slots
  // ===========================================================================

  // A transactional requester that loses is Nacked, and the home sends the
  // conflicting forward from 0 to 4 cycles after that Nack. A write-set line
  // is first met by a FwdGetS, a read-set line by a FwdGetX.
  task automatic fwdhunt_same_line(string test);
    int round = 0;
    hunt_start();
    for (int write = 0; write < 2; write++) begin
      for (int answer = 0; answer < 3; answer++) begin
        for (int gap = 0; gap <= 4; gap++) begin
          for (int ahead = 0; ahead <= 2; ahead += 2) begin
            hunt_plan_t plan = hunt_plan(hunt_answer_e'(answer), write);
            plan.first_msg = write ? MsgFwdGetS : MsgFwdGetX;
            plan.first_gap = gap;
            plan.ahead     = ahead;
            hunt_round(round++, plan, test);
          end
        end
      end
    end
    hunt_summary(test);
  endtask

  // Forwards needing data answers just ahead take the data answer slots,
  // and a fill of the L1 set or of the L2 set of the forward comes at every
  // offset
  task automatic fwdhunt_slots(string test);
    int round = 0;
    hunt_start();
    for (int ahead = 4; ahead <= 8; ahead += 4) begin
      for (int variant = 0; variant < 3; variant++) begin
        for (int offset = -16; offset <= 2; offset++) begin
          for (int answer = 0; answer < 2; answer++) begin
            hunt_plan_t plan = hunt_plan(answer ? HuntNack : HuntPlain, 1'b0);
            plan.ahead = ahead;
            case (variant)
              0:       hunt_add(plan, EvFabric, PlaceSameL1, offset);
              1:       hunt_add(plan, EvFabric, PlaceSameL2, offset);
              default: hunt_add(plan, EvL2, PlaceSameL1, offset);
            endcase
            hunt_round(round++, plan, test);
          end
        end
      end
    end
    hunt_summary(test);
  endtask

  // The busy L2 set and the install into the L1 set of the busy tests, for
  // every decision and for a read-set and a write-set line
  task automatic fwdhunt_answers(string test);
    int round = 0;
    hunt_start();
    for (int variant = 0; variant < 5; variant++) begin
      for (int busy = -6; busy <= -2; busy++) begin
        for (int offset = -12; offset <= -4; offset++) begin
          hunt_plan_t plan;
          case (variant)
            0:       plan = hunt_plan(HuntNack, 1'b0);
            1:       plan = hunt_plan(HuntNack, 1'b1);
            2:       plan = hunt_plan(HuntPlain, 1'b1);
            3:       plan = hunt_plan(HuntTxWins, 1'b0);
            default: plan = hunt_plan(HuntTxWins, 1'b1);
          endcase
          hunt_add(plan, EvFabric, PlaceSameL2, busy);
          hunt_add(plan, EvFabric, PlaceSameL1, offset);
          hunt_round(round++, plan, test);
        end
      end
    end
    hunt_summary(test);
  endtask

  // Two snoops of held lines just ahead of the forward, one of its L1 set
  // and a FwdGetX of its L2 set in the cycle before it, with a fill of the
  // L1 set swept around them
  task automatic fwdhunt_ahead_set(string test);
    msg_e        msgs  [3] = '{MsgFwdGetS, MsgFwdGetX, MsgInv};
    hunt_event_e fills [2] = '{EvL2, EvFabric};
    int          round = 0;
    hunt_start();
    foreach (msgs[m]) begin
      for (int ahead = -3; ahead <= -2; ahead++) begin
        foreach (fills[f]) begin
          for (int offset = fills[f] == EvL2 ? -16 : -14; offset <= 2; offset++) begin
            hunt_plan_t plan = hunt_plan(HuntPlain, 1'b0);
            hunt_add(plan, EvSnoopHeld, PlaceSameL1, ahead, msgs[m]);
            hunt_add(plan, EvSnoopHeld, PlaceSameL2, -1, MsgFwdGetX);
            hunt_add(plan, fills[f], PlaceSameL1, offset);
            hunt_round(round++, plan, test);
          end
        end
      end
    end
    hunt_summary(test);
  endtask

  // ===========================================================================
  // L2 evictions
  // ===========================================================================

  // The L2 set of the forward holds sixteen lines: the forward, seven lines
  // of its full L1 set and eight lines left only in the L2. A fill or a miss
  // of one more line of that L2 set needs an L2 victim, whose eviction takes
  // the snoop path. It is swept alone behind an Inv of the L2 set just ahead
  // of the forward, with a fill of the L1 set, and under a lead of Invs.
  task automatic hunt_evict_sweep(hunt_event_e kind, int first, int last, bit dirty, int lead,
                                  hunt_event_e second, int second_first, int second_last, bit inv,
                                  string test, ref int round);
    for (int offset = first; offset <= last; offset++) begin
      for (int other = second_first; other <= second_last; other++) begin
        hunt_plan_t plan = hunt_plan(HuntPlain, 1'b0);
        plan.l2_only   = 8;
        plan.full      = 1'b1;
        plan.full_same = 1'b1;
        plan.dirty     = dirty;
        plan.lead      = lead;
        plan.lead_kind = 1;
        hunt_add(plan, kind, PlaceSameL2, offset);
        if (second != EvNone) hunt_add(plan, second, PlaceSameL1, other);
        if (inv) hunt_add(plan, EvSnoopAbsent, PlaceSameL2, -1);
        hunt_round(round++, plan, test);
      end
    end
  endtask

  task automatic fwdhunt_l2_evict(string test);
    int round = 0;
    hunt_start();
    hunt_evict_sweep(EvFabric, -20, 4, 1'b1, 0, EvNone, 0, 0, 1'b1, test, round);
    hunt_evict_sweep(EvFabric, -20, 4, 1'b1, 0, EvFabric, -12, -6, 1'b0, test, round);
    hunt_evict_sweep(EvFabric, -50, 0, 1'b0, 40, EvNone, 0, 0, 1'b1, test, round);
    hunt_evict_sweep(EvLoadMiss, -30, 2, 1'b0, 0, EvNone, 0, 0, 1'b1, test, round);
    hunt_summary(test);
  endtask
