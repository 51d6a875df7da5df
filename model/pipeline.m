-- =============================================================================
-- pipeline.m : L2 and snoop pipelines, cycle level
-- =============================================================================

-- =============================================================================
-- Constants
-- =============================================================================

const
  NumLines   : 2;     -- lines of the one L1 set
  L1Ways     : 1;     -- ways of the L1 set
  L2Sets     : 1;     -- line l is in L2 set l mod L2Sets
  L2Ways     : 2;     -- ways of each L2 set
  NumValues  : 3;     -- data values, counted modulo their number
  Accesses   : 2;     -- loads and stores of the core per round
  FabBudget  : 1;     -- requests of other cores per round
  NumTx      : 1;     -- transactions per round
  SnpEntries : 2;
  NumLocks   : 2;
  FqDepth    : 2;
  ReqDepth   : 3;
  RspDepth   : 2;
  SnpDepth   : 2;
  PlainOthers : true;  -- other cores also make non-transactional requests
  OtherReads  : true;  -- other cores also read
  SharedStart : true;  -- other cores may start as sharers of every line
  Stores     : Accesses;  -- stores of the core per round
  OwnRequests : true;  -- each store sends an ownership request
  HoldPutAcks : false; -- the home holds every PutAck until the fills are done

-- =============================================================================
-- Types
-- =============================================================================

type
  line_t  : 0..NumLines-1;
  way_t   : scalarset(L2Sets * L2Ways);  -- ways of every set, held in one pool
  l1way_t : 0..L1Ways-1;
  value_t : 0..NumValues-1;
  epoch_t : 0..1;
  entry_t : 0..SnpEntries-1;
  entry_set_t : array [entry_t] of boolean;

  mesi_e  : enum { MI, MS, ME, MM };
  req_e   : enum { ReqGetS, ReqGetX, ReqUpgrade };

  -- L1 side
  l1_line_t : record
    state   : mesi_e;
    line    : line_t;
    value   : value_t;
    rset    : boolean;
    wset    : boolean;
    leaving : boolean;
  end;

  ld_stage_e : enum { LdIdle, LdQueue, LdL0, LdL1, LdMiss };

  load_t : record
    stage : ld_stage_e;
    line  : line_t;
    tx    : boolean;
    epoch : epoch_t;
  end;

  sb_stage_e : enum { SbIdle, SbReady, SbD1, SbD2, SbMiss };
  dec_e      : enum { DecRetry, DecWrite, DecMiss, DecDrop };

  store_t : record
    stage      : sb_stage_e;
    line       : line_t;
    tx         : boolean;
    epoch      : epoch_t;
    decision   : dec_e;
    tx_write   : boolean;
    abort_seen : boolean;
  end;

  push_e : enum { PushIdle, PushRead, PushSend, PushWait };

  push_t : record
    state : push_e;
    line  : line_t;
    value : value_t;
    clean : boolean;
  end;

  fu_e : enum { FuIdle, FuChoose, FuVictim, FuSend, FuWrite };

  fill_unit_t : record
    state : fu_e;
    way   : l1way_t;
    line  : line_t;
    mesi  : mesi_e;
    value : value_t;
  end;

  victim_t : record
    valid : boolean;
    line  : line_t;
    mesi  : mesi_e;
    rset  : boolean;
    epoch : epoch_t;
    value : value_t;
  end;

  fq_entry_t : record
    line  : line_t;
    mesi  : mesi_e;
    value : value_t;
    ready : boolean;
  end;

  fq_t : record
    count : 0..FqDepth;
    slot  : array [0..FqDepth-1] of fq_entry_t;
  end;

  l1m_e : enum { MFree, MSend, MWait, MNacked };

  l1m_t : record
    state : l1m_e;
    req   : req_e;
    ld    : boolean;
    st    : boolean;
    tx    : boolean;
    epoch : epoch_t;
  end;

  -- L2 side
  l2_way_t : record
    state    : mesi_e;
    kept     : boolean;
    hint     : boolean;
    tracked  : boolean;
    inflight : boolean;
    line     : line_t;
    value    : value_t;
  end;

  op_e    : enum { OpLook, OpUpdate, OpFill, OpVictim, OpPush, OpReq, OpOwn };
  vkind_e : enum { VictimNone, VictimFree, VictimClean, VictimHinted, VictimTracked };
  dest_e  : enum { DestFill, DestSnoop, DestWb };

  stage_t : record
    valid   : boolean;
    op      : op_e;
    line    : line_t;
    idx     : entry_t;
    ustate  : mesi_e;
    ukept   : boolean;
    uclear  : boolean;
    uwrite  : boolean;
    uvalue  : value_t;
    hit     : boolean;
    way     : way_t;
    vkind   : vkind_e;
    vway    : way_t;
    current : boolean;
    counted : boolean;
  end;

  p3_t : record
    valid : boolean;
    dest  : dest_e;
    idx   : entry_t;
    value : value_t;
  end;

  wbr_t : record
    busy  : boolean;
    ready : boolean;
    line  : line_t;
    dirty : boolean;
    value : value_t;
  end;

  wbe_t : record
    valid : boolean;
    line  : line_t;
    dirty : boolean;
    value : value_t;
    held  : boolean;  -- the home holds its PutAck
  end;

  own_t : record
    valid : boolean;
    line  : line_t;
    tx    : boolean;
    epoch : epoch_t;
  end;

  room_e : enum { RoomNone, RoomUpgrade, RoomClaim, RoomReserve };

  dat_e : enum { DatNone, DatData, DatGrant, DatNack };

  l2m_t : record
    valid   : boolean;
    req     : req_e;
    tx      : boolean;
    epoch   : epoch_t;
    dat     : dat_e;
    mesi    : mesi_e;
    value   : value_t;
    compack : boolean;
    own     : boolean;  -- ownership request, no L1 fill
    claim   : boolean;  -- a free way is pinned for the fill
    reserve : boolean;  -- the writeback entry is reserved for the victim
  end;

  -- Snoop handler
  kind_e : enum { KindFwdGetS, KindFwdGetX, KindInv, KindEvict };

  snp_t : record
    valid       : boolean;
    kind        : kind_e;
    line        : line_t;
    tx          : boolean;
    after       : array [entry_t] of boolean;
    issued      : boolean;
    locked      : boolean;
    l1lock      : boolean;
    epoch       : epoch_t;
    l2_done     : boolean;
    l2_hit      : boolean;
    l2_state    : mesi_e;
    l2_tracked  : boolean;
    wb_hit      : boolean;
    upgrade     : boolean;
    l1_done     : boolean;
    l1_hit      : boolean;
    l1_r        : boolean;
    l1_w        : boolean;
    l1_m        : boolean;
    fill        : boolean;
    fill_r      : boolean;
    fill_w      : boolean;
    decided     : boolean;
    nack        : boolean;
    abort_wait  : boolean;
    abort_epoch : epoch_t;
    conflict    : boolean;
    capacity    : boolean;
    act_sent    : boolean;
    act_done    : boolean;
    dirty       : boolean;
    update      : boolean;
    answer      : boolean;
    answer_data : boolean;
    answered    : boolean;
    beats       : boolean;
    value       : value_t;
    value1      : value_t;
  end;

  look_t : record
    valid : boolean;
    idx   : entry_t;
    line  : line_t;
  end;

  -- Act offered from registers, and its answers
  act_t : record
    valid : boolean;
    idx   : entry_t;
  end;

  act_read_t : record
    valid : boolean;
    third : boolean;
    idx   : entry_t;
    value : value_t;
  end;

  beat_t : record
    valid : boolean;
    idx   : entry_t;
    value : value_t;
  end;

  -- Second beat of a data answer on RSP
  rsp_beat_t : record
    valid : boolean;
    idx   : entry_t;
    value : value_t;
  end;

  -- Fabric
  msg_e : enum { GetS, GetX, Upgrade, PutM, PutE, Ack, AckData, Nack, CompAck };

  msg_t : record
    kind   : msg_e;
    line   : line_t;
    tx     : boolean;
    value  : value_t;
    value1 : value_t;
  end;

  req_q_t : record
    count : 0..ReqDepth;
    slot  : array [0..ReqDepth-1] of msg_t;
  end;

  rsp_q_t : record
    count : 0..RspDepth;
    slot  : array [0..RspDepth-1] of msg_t;
  end;

  snp_msg_t : record
    kind : kind_e;
    line : line_t;
    tx   : boolean;
  end;

  snp_q_t : record
    count : 0..SnpDepth;
    slot  : array [0..SnpDepth-1] of snp_msg_t;
  end;

  blk_e    : enum { HI, HS, HO };
  others_e : enum { ONone, OShare, OOwn };
  busy_e   : enum { HIdle, HBlock, HSnoop };

  home_t : record
    blk    : blk_e;
    others : others_e;
    busy   : busy_e;
    skind  : kind_e;
    stx    : boolean;
  end;

  sys_t : record
    -- transaction state
    active     : boolean;
    epoch      : epoch_t;
    commit_req : boolean;
    l1cap      : boolean;
    l2cap      : boolean;
    -- L1
    l1         : array [l1way_t] of l1_line_t;
    ld         : load_t;
    sb         : store_t;
    own        : own_t;
    push       : push_t;
    fu         : fill_unit_t;
    victim     : victim_t;
    fq         : fq_t;
    l1m        : array [line_t] of l1m_t;
    look       : look_t;
    act        : act_t;
    act_ans    : act_t;
    act_read   : act_read_t;
    act_beat   : beat_t;
    rd_second  : boolean;
    -- L2
    way        : array [way_t] of l2_way_t;
    current    : boolean;
    p1         : stage_t;
    p2         : stage_t;
    p3         : p3_t;
    wbr        : wbr_t;
    wbe        : wbe_t;
    l2m        : array [line_t] of l2m_t;
    fill_wait  : boolean;
    evict      : boolean;
    evict_line : line_t;
    snp        : array [entry_t] of snp_t;
    rsp_beat   : rsp_beat_t;
    -- fabric
    req_q      : req_q_t;
    rsp_q      : rsp_q_t;
    snp_q      : snp_q_t;
    home       : array [line_t] of home_t;
    -- budgets and ghosts
    acc_left   : 0..Accesses;
    tx_left    : 0..NumTx;
    fab_left   : 0..FabBudget;
    st_left    : 0..Stores;
    golden     : array [line_t] of value_t;
    rs         : array [line_t] of boolean;
    ws         : array [line_t] of boolean;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  s : sys_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function owned(m : mesi_e) : boolean;
begin
  return m = ME | m = MM;
end;

function way_valid(w : l2_way_t) : boolean;
begin
  return w.state != MI | w.kept;
end;

function l1_has(o : sys_t; l : line_t) : boolean;
begin
  for v : l1way_t do
    if o.l1[v].state != MI then
      if o.l1[v].line = l then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Way holding line l, for a line that the L1 holds
function l1w(o : sys_t; l : line_t) : l1way_t;
begin
  for v : l1way_t do
    if o.l1[v].state != MI then
      if o.l1[v].line = l then return v; endif;
    endif;
  endfor;
  return 0;
end;

function l1_leaving(o : sys_t; l : line_t) : boolean;
begin
  return l1_has(o, l) & o.l1[l1w(o, l)].leaving;
end;


function same_set(a : line_t; b : line_t) : boolean;
begin
  return a % L2Sets = b % L2Sets;
end;

-- A free way pinned for a fill is in flight and names the line of its request
function pinned_free(w : l2_way_t) : boolean;
begin
  return !way_valid(w) & w.inflight;
end;

function way_used(w : l2_way_t) : boolean;
begin
  return way_valid(w) | w.inflight;
end;

function set_used(o : sys_t; l : line_t) : 0..L2Sets * L2Ways;
var c : 0..L2Sets * L2Ways;
begin
  c := 0;
  for w : way_t do
    if way_used(o.way[w]) then
      if same_set(o.way[w].line, l) then c := c + 1; endif;
    endif;
  endfor;
  return c;
end;

-- A free way of the pool counts for a set only while the set has one left
function set_full(o : sys_t; l : line_t) : boolean;
begin
  return set_used(o, l) >= L2Ways;
end;

-- A line of the set that a fill could still take as its victim
function victim_line(w : l2_way_t; l : line_t) : boolean;
begin
  return way_valid(w) & same_set(w.line, l) & !w.inflight & !w.kept;
end;

-- An Upgrade pins its own way only while the set keeps another way for fills
function spare_way(o : sys_t; l : line_t; hw : way_t) : boolean;
begin
  return !set_full(o, l) |
         exists w : way_t do w != hw & victim_line(o.way[w], l) endexists;
end;

-- A claim takes one free way and must leave another
function spare_victim(o : sys_t; l : line_t) : boolean;
begin
  return set_used(o, l) + 2 <= L2Ways |
         exists w : way_t do victim_line(o.way[w], l) endexists;
end;

function fill_waiting(o : sys_t; l : line_t) : boolean;
begin
  return exists k : line_t do
    same_set(k, l) & o.l2m[k].valid & o.l2m[k].dat != DatNone
  endexists;
end;

-- The one writeback entry is reserved while free, unreserved and with the
-- writeback register empty
function wb_spare(o : sys_t) : boolean;
begin
  return !o.wbe.valid & !o.wbr.busy &
         forall k : line_t do !(o.l2m[k].valid & o.l2m[k].reserve) endforall;
end;

-- Room for the fill of a new request, decided in P2
function room(o : sys_t; p : stage_t; upgrade : boolean) : room_e;
begin
  if p.hit then
    if upgrade & !o.way[p.way].kept & spare_way(o, p.line, p.way) then return RoomUpgrade; endif;
  elsif p.vkind = VictimFree & spare_victim(o, p.line) & !fill_waiting(o, p.line) then
    return RoomClaim;
  endif;
  if wb_spare(o) then return RoomReserve; endif;
  return RoomNone;
end;

-- Lines held by a probe lock of the L1, from the look to the act
function locked_line(o : sys_t; l : line_t) : boolean;
begin
  for e : entry_t do
    if o.snp[e].valid then
      if o.snp[e].l1lock & o.snp[e].line = l then return true; endif;
    endif;
  endfor;
  return false;
end;

function l1locks(o : sys_t) : 0..SnpEntries;
var c : 0..SnpEntries;
begin
  c := 0;
  for e : entry_t do
    if o.snp[e].valid then
      if o.snp[e].l1lock then c := c + 1; endif;
    endif;
  endfor;
  return c;
end;

-- Lines held by a snoop entry from its lookup pass to its update pass
function snp_locked(o : sys_t; l : line_t) : boolean;
begin
  for e : entry_t do
    if o.snp[e].valid then
      if o.snp[e].locked & o.snp[e].line = l then return true; endif;
    endif;
  endfor;
  return false;
end;

function snp_any_locked(o : sys_t) : boolean;
begin
  for e : entry_t do
    if o.snp[e].valid then
      if o.snp[e].locked then return true; endif;
    endif;
  endfor;
  return false;
end;

function snp_busy(o : sys_t; l : line_t) : boolean;
begin
  for e : entry_t do
    if o.snp[e].valid then
      if o.snp[e].line = l then return true; endif;
    endif;
  endfor;
  return false;
end;

function in_pipe(o : sys_t; l : line_t) : boolean;
begin
  return (o.p1.valid & o.p1.line = l) | (o.p2.valid & o.p2.line = l);
end;

function fq_has(o : sys_t; l : line_t) : boolean;
begin
  for i : 0..FqDepth-1 do
    if i < o.fq.count then
      if o.fq.slot[i].line = l then return true; endif;
    endif;
  endfor;
  return false;
end;

-- Lines with an L1 fill on its way, which snoops wait for
function fill_busy(o : sys_t; l : line_t) : boolean;
begin
  return fq_has(o, l) | (o.fu.state != FuIdle & o.fu.line = l);
end;

-- A held line whose permission fill is granted but not installed
function held_fill(o : sys_t; l : line_t) : boolean;
begin
  return l1_has(o, l) & fill_busy(o, l);
end;

-- Snoops of a held line go ahead of its fill, eviction probes never do
function waits_fill(o : sys_t; k : kind_e; l : line_t) : boolean;
begin
  return fill_busy(o, l) & (k = KindEvict | !l1_has(o, l));
end;

-- Ways a fill may take as its victim
function victim_ok(o : sys_t; v : l1way_t) : boolean;
begin
  if o.l1[v].state = MI | o.l1[v].leaving | o.l1[v].wset then return false; endif;
  if locked_line(o, o.l1[v].line) then return false; endif;
  if o.sb.stage = SbD2 & o.sb.decision = DecWrite & o.sb.line = o.l1[v].line then return false; endif;
  return !(o.push.state != PushIdle & o.push.line = o.l1[v].line);
end;

function l1_free(o : sys_t) : boolean;
begin
  return exists v : l1way_t do o.l1[v].state = MI & !o.l1[v].leaving endexists;
end;

-- A victim choice between two ways
function l1_tie(o : sys_t) : boolean;
begin
  return o.fu.state = FuChoose & !l1_has(o, o.fu.line) & !l1_free(o) &
         exists v : l1way_t do exists u : l1way_t do
           v != u & victim_ok(o, v) & victim_ok(o, u)
         endexists endexists;
end;

-- Loads and drains of the set wait while the fill chooses its way or finishes
function set_hold(o : sys_t) : boolean;
begin
  return o.fu.state = FuChoose | o.fu.state = FuWrite;
end;

function tx_live(o : sys_t; e : epoch_t) : boolean;
begin
  return o.active & o.epoch = e;
end;

function next_value(v : value_t) : value_t;
begin
  return (v + 1) % NumValues;
end;

procedure clear_way(var w : l2_way_t);
begin
  w.state := MI;
  w.kept := false;
  w.hint := false;
  w.tracked := false;
  w.inflight := false;
  undefine w.line;
  undefine w.value;
end;

procedure clear_l1(var l : l1_line_t);
begin
  l.state := MI;
  l.rset := false;
  l.wset := false;
  l.leaving := false;
  undefine l.line;
  undefine l.value;
end;

procedure clear_stage(var p : stage_t);
begin
  undefine p;
  p.valid := false;
end;

procedure clear_entry(var e : snp_t);
begin
  undefine e;
  e.valid := false;
end;

procedure clear_l1m(var m : l1m_t);
begin
  undefine m;
  m.state := MFree;
end;

procedure clear_l2m(var m : l2m_t);
begin
  undefine m;
  m.valid := false;
end;

-- Fill done: the CompAck is due and the room taken for the fill is given back
procedure fill_done(var t : sys_t; l : line_t);
begin
  t.l2m[l].dat := DatNone;
  t.l2m[l].compack := true;
  t.l2m[l].claim := false;
  t.l2m[l].reserve := false;
end;

procedure clear_load(var l : load_t);
begin
  undefine l;
  l.stage := LdIdle;
end;

procedure clear_store(var t : store_t);
begin
  undefine t;
  t.stage := SbIdle;
end;

procedure pop_fq(var q : fq_t);
begin
  for i : 0..FqDepth-2 do q.slot[i] := q.slot[i+1]; endfor;
  undefine q.slot[FqDepth-1];
  q.count := q.count - 1;
end;

procedure push_req(var q : req_q_t; m : msg_t);
begin
  if q.count = ReqDepth then error "REQ overflow"; endif;
  q.slot[q.count] := m;
  q.count := q.count + 1;
end;

procedure push_rsp(var q : rsp_q_t; m : msg_t);
begin
  if q.count = RspDepth then error "RSP overflow"; endif;
  q.slot[q.count] := m;
  q.count := q.count + 1;
end;

function make_msg(k : msg_e; l : line_t) : msg_t;
var m : msg_t;
begin
  undefine m;
  m.kind := k;
  m.line := l;
  m.tx := false;
  return m;
end;

-- Load answered LdOk: checks the value and records the read set
procedure load_ok(var t : sys_t; o : sys_t; l : line_t; v : value_t; own_spec : boolean);
begin
  if !own_spec & v != o.golden[l] then error "load returns a stale value"; endif;
  if o.ld.tx then
    if !tx_live(o, o.ld.epoch) then error "LdOk for an ended transaction"; endif;
    t.rs[l] := true;
  endif;
  clear_load(t.ld);
end;

-- =============================================================================
-- Start state
-- =============================================================================

procedure initialize();
begin
  undefine s;
  s.active := false;
  s.epoch := 0;
  s.commit_req := false;
  s.l1cap := false;
  s.l2cap := false;
  for v : l1way_t do clear_l1(s.l1[v]); endfor;
  clear_load(s.ld);
  clear_store(s.sb);
  undefine s.own;
  s.own.valid := false;
  undefine s.push;
  s.push.state := PushIdle;
  undefine s.fu;
  s.fu.state := FuIdle;
  undefine s.victim;
  s.victim.valid := false;
  s.fq.count := 0;
  for l : line_t do
    clear_l1m(s.l1m[l]);
    clear_l2m(s.l2m[l]);
    s.golden[l] := 0;
    s.rs[l] := false;
    s.ws[l] := false;
    s.home[l].blk := HI;
    s.home[l].others := ONone;
    s.home[l].busy := HIdle;
  endfor;
  undefine s.look;
  s.look.valid := false;
  undefine s.act;
  s.act.valid := false;
  undefine s.act_ans;
  s.act_ans.valid := false;
  undefine s.act_read;
  s.act_read.valid := false;
  undefine s.act_beat;
  s.act_beat.valid := false;
  s.rd_second := false;
  undefine s.rsp_beat;
  s.rsp_beat.valid := false;
  for w : way_t do clear_way(s.way[w]); endfor;
  s.current := false;
  clear_stage(s.p1);
  clear_stage(s.p2);
  undefine s.p3;
  s.p3.valid := false;
  undefine s.wbr;
  s.wbr.busy := false;
  undefine s.wbe;
  s.wbe.valid := false;
  s.fill_wait := false;
  s.evict := false;
  for e : entry_t do clear_entry(s.snp[e]); endfor;
  s.req_q.count := 0;
  s.rsp_q.count := 0;
  s.snp_q.count := 0;
  s.acc_left := Accesses;
  s.tx_left := NumTx;
  s.fab_left := FabBudget;
  s.st_left := Stores;
end;

-- Other cores may start as sharers of every line
ruleset shared : boolean do
startstate "start"
  initialize();
  if shared & SharedStart then
    for l : line_t do s.home[l].others := OShare; endfor;
  endif;
endstartstate;
endruleset;

-- =============================================================================
-- Core
-- =============================================================================

rule "begin"
  !s.active & s.tx_left > 0
==>
  s.active := true;
  s.tx_left := 0;
endrule;

ruleset l : line_t do

  rule "load"
    s.ld.stage = LdIdle & s.acc_left > 0
  ==>
    s.ld.stage := LdQueue;
    s.ld.line := l;
    s.ld.tx := s.active;
    s.ld.epoch := s.epoch;
    s.acc_left := s.acc_left - 1;
  endrule;

  rule "store"
    s.sb.stage = SbIdle & s.acc_left > 0 & s.st_left > 0
  ==>
    clear_store(s.sb);
    s.sb.stage := SbReady;
    s.sb.line := l;
    s.sb.tx := s.active;
    s.sb.epoch := s.epoch;
    s.acc_left := s.acc_left - 1;
    -- counted only where it limits, so it adds no states otherwise
    if Stores < Accesses then s.st_left := s.st_left - 1; endif;
    if OwnRequests & !s.own.valid then
      s.own.valid := true;
      s.own.line := l;
      s.own.tx := s.active;
      s.own.epoch := s.epoch;
    endif;
  endrule;

  -- Retry of a Nacked miss after its backoff delay
  rule "backoff"
    s.l1m[l].state = MNacked
  ==>
    s.l1m[l].state := MSend;
  endrule;

endruleset;

rule "commit"
  s.active & !s.commit_req & s.ld.stage = LdIdle
==>
  s.commit_req := true;
endrule;

-- =============================================================================
-- Home and other cores
-- =============================================================================

ruleset l : line_t; write : boolean; tx : boolean do
  rule "other request"
    s.fab_left > 0 & s.home[l].busy = HIdle & s.snp_q.count < SnpDepth & (tx | PlainOthers) &
    (write | OtherReads)
  ==>
  var h : home_t; m : snp_msg_t;
  begin
    h := s.home[l];
    s.fab_left := s.fab_left - 1;
    if h.blk = HO | (h.blk = HS & write) then
      m.line := l;
      m.tx := tx;
      if h.blk = HS then
        m.kind := KindInv;
      elsif write then
        m.kind := KindFwdGetX;
      else
        m.kind := KindFwdGetS;
      endif;
      s.snp_q.slot[s.snp_q.count] := m;
      s.snp_q.count := s.snp_q.count + 1;
      s.home[l].busy := HSnoop;
      s.home[l].skind := m.kind;
      s.home[l].stx := tx;
    elsif write then
      if s.active & (s.rs[l] | s.ws[l]) then error "transaction line taken without a snoop"; endif;
      s.home[l].others := OOwn;
      s.golden[l] := next_value(s.golden[l]);
    else
      s.home[l].others := OShare;
    endif;
  endrule;
endruleset;

-- Requests are served per line in arrival order. A Nack goes only to a
-- transactional request while another core holds the line.
function is_put(m : msg_t) : boolean;
begin
  return m.kind = PutM | m.kind = PutE;
end;

function may_nack(m : msg_t) : boolean;
begin
  return !is_put(m) & m.tx & s.home[m.line].others != ONone;
end;

-- Every request that has left on REQ is done, except one queued behind the
-- held Put of its own line
function fills_done(o : sys_t) : boolean;
begin
  return forall l : line_t do
    o.l2m[l].valid -> (o.wbe.valid & o.wbe.line = l)
  endforall;
end;

-- A held PutAck is released only once no fill and no CompAck is left that
-- could wait for it. The liveness property below fails if that point cannot
-- be reached.
rule "release held PutAck"
  s.wbe.valid & s.wbe.held & fills_done(s)
==>
  s.wbe.held := false;
endrule;

ruleset i : 0..ReqDepth-1; nack : boolean do
  rule "home request"
    i < s.req_q.count & s.home[s.req_q.slot[i].line].busy = HIdle &
    (!nack | may_nack(s.req_q.slot[i])) &
    !(is_put(s.req_q.slot[i]) & s.wbe.valid & s.wbe.held) &
    (forall j : 0..ReqDepth-1 do j < i -> s.req_q.slot[j].line != s.req_q.slot[i].line endforall)
  ==>
  var m : msg_t; l : line_t;
  begin
    m := s.req_q.slot[i];
    l := m.line;
    for j : 0..ReqDepth-2 do
      if j >= i then s.req_q.slot[j] := s.req_q.slot[j+1]; endif;
    endfor;
    undefine s.req_q.slot[ReqDepth-1];
    s.req_q.count := s.req_q.count - 1;

    if m.kind = PutM | m.kind = PutE then
      if s.home[l].blk = HO then
        if m.kind = PutM & m.value != s.golden[l] then error "PutM of a stale value"; endif;
        s.home[l].blk := HI;
      endif;
      if !s.wbe.valid | s.wbe.line != l then error "PutAck without a writeback"; endif;
      undefine s.wbe;
      s.wbe.valid := false;
    else
      if s.home[l].blk = HO then error "request from the owner"; endif;
      if !s.l2m[l].valid | s.l2m[l].dat != DatNone then error "request without an MSHR"; endif;
      if nack then
        s.l2m[l].dat := DatNack;
      elsif m.kind = Upgrade & s.home[l].blk = HS then
        s.l2m[l].dat := DatGrant;
        s.l2m[l].mesi := MM;
        s.home[l].blk := HO;
        s.home[l].others := ONone;
        s.home[l].busy := HBlock;
      else
        s.l2m[l].dat := DatData;
        s.l2m[l].value := s.golden[l];
        if m.kind = GetS & s.home[l].others != ONone then
          s.l2m[l].mesi := MS;
          s.home[l].blk := HS;
          s.home[l].others := OShare;
        else
          s.l2m[l].mesi := (m.kind = GetS) ? ME : MM;
          s.home[l].blk := HO;
          s.home[l].others := ONone;
        endif;
        s.home[l].busy := HBlock;
      endif;
    endif;
  endrule;
endruleset;

-- An Inv round of a transactional requester may still fail on another sharer's Nack
ruleset third : boolean do
  rule "home answer"
    s.rsp_q.count > 0 &
    (!third | (s.rsp_q.slot[0].kind = Ack & s.home[s.rsp_q.slot[0].line].busy = HSnoop &
               s.home[s.rsp_q.slot[0].line].stx))
  ==>
  var m : msg_t; l : line_t; h : home_t;
  begin
    m := s.rsp_q.slot[0];
    l := m.line;
    h := s.home[l];
    for j : 0..RspDepth-2 do s.rsp_q.slot[j] := s.rsp_q.slot[j+1]; endfor;
    undefine s.rsp_q.slot[RspDepth-1];
    s.rsp_q.count := s.rsp_q.count - 1;

    if m.kind = CompAck then
      if h.busy != HBlock then error "unexpected CompAck"; endif;
      s.home[l].busy := HIdle;
    else

    if h.busy != HSnoop then error "unexpected snoop answer"; endif;
    if m.kind = Ack & h.skind != KindInv then error "Ack in answer to a forward"; endif;
    if m.kind = AckData & h.skind = KindInv then error "AckData in answer to Inv"; endif;
    if m.kind = Nack & !h.stx then error "Nack to a non-transactional requester"; endif;
    if m.kind = AckData & (m.value != s.golden[l] | m.value1 != s.golden[l]) then
      error "answer carries a stale or speculative value";
    endif;
    s.home[l].busy := HIdle;
    undefine s.home[l].skind;
    undefine s.home[l].stx;

    if m.kind = Nack | (third & h.stx & h.skind = KindInv) then
      -- nothing changes
    elsif h.skind = KindFwdGetS then
      if s.active & s.ws[l] then error "write-set line handed to a reader"; endif;
      s.home[l].blk := HS;
      s.home[l].others := OShare;
    else
      if s.active & s.rs[l] then error "read-set line lost while active"; endif;
      if s.active & s.ws[l] then error "write-set line handed to a writer"; endif;
      s.home[l].blk := HI;
      s.home[l].others := OOwn;
      s.golden[l] := next_value(s.golden[l]);
    endif;
    endif;
  endrule;
endruleset;

-- =============================================================================
-- Clock
-- =============================================================================

function work(o : sys_t) : boolean;
begin
  if o.ld.stage != LdIdle & o.ld.stage != LdMiss then return true; endif;
  if o.sb.stage != SbIdle & o.sb.stage != SbMiss then return true; endif;
  if o.push.state != PushIdle | o.fu.state != FuIdle | o.victim.valid | o.fq.count > 0 |
     o.own.valid then
    return true;
  endif;
  if o.look.valid | o.act.valid | o.act_ans.valid | o.act_read.valid | o.act_beat.valid | o.rd_second then
    return true;
  endif;
  if o.rsp_beat.valid then return true; endif;
  if o.p1.valid | o.p2.valid | o.p3.valid | o.wbr.busy | o.evict | o.snp_q.count > 0 then
    return true;
  endif;
  if o.commit_req | o.l1cap | o.l2cap then return true; endif;
  for l : line_t do
    if o.l1m[l].state = MSend then return true; endif;
    if o.l2m[l].valid & (o.l2m[l].dat != DatNone | o.l2m[l].compack) then return true; endif;
  endfor;
  for e : entry_t do
    if o.snp[e].valid then return true; endif;
  endfor;
  return false;
end;

function tx_pending(o : sys_t) : boolean;
begin
  if o.sb.stage != SbIdle & o.sb.tx then return true; endif;
  for l : line_t do
    if o.l1m[l].state != MFree & o.l1m[l].tx then return true; endif;
    if o.l2m[l].valid & o.l2m[l].tx & !o.l2m[l].own then return true; endif;
  endfor;
  return false;
end;

function proceed(o : sys_t; e : entry_t) : boolean;
begin
  return o.snp[e].decided & !(o.snp[e].abort_wait & o.epoch = o.snp[e].abort_epoch);
end;

function is_forward(k : kind_e) : boolean;
begin
  return k = KindFwdGetS | k = KindFwdGetX;
end;

function holds_data(n : snp_t) : boolean;
begin
  return n.l2_done & ((n.l2_hit & n.l2_state != MI) | n.wb_hit);
end;

-- P0 waits while the set is in P1 or P2, except behind a snoop pass of another
-- line in P2, whose write P1 takes from the bypass
function p0_free(o : sys_t; l : line_t) : boolean;
begin
  return !(o.p1.valid & same_set(o.p1.line, l)) &
         (!(o.p2.valid & same_set(o.p2.line, l)) |
          ((o.p2.op = OpLook | o.p2.op = OpUpdate) & o.p2.line != l));
end;

-- Snoop lookup waiting, with no writeback of its line in the L2 and no fill
-- that it must wait for
function lookup_ready(o : sys_t; e : entry_t) : boolean;
begin
  return o.snp[e].valid & !o.snp[e].issued &
         !(o.wbr.busy & o.wbr.line = o.snp[e].line) &
         !waits_fill(o, o.snp[e].kind, o.snp[e].line) &
         (forall f : entry_t do !o.snp[e].after[f] endforall);
end;

-- L1 look ready: a free lock
function look_ready(o : sys_t) : boolean;
begin
  return l1locks(o) < NumLocks;
end;

-- The lookup pick moves on in every cycle, so any waiting entry may be the
-- one offered. The choice is taken only with two waiting.
function look_ok(o : sys_t; choice : entry_t) : boolean;
begin
  if exists e : entry_t do lookup_ready(o, e) endexists then
    return lookup_ready(o, choice);
  endif;
  return choice = 0;
end;

-- ---------------------------------------------------------------------------
-- Decision and act pick, shared by the clock rule and its guard
-- ---------------------------------------------------------------------------

function l2_arrives(o : sys_t; e : entry_t) : boolean;
begin
  return o.p2.valid & o.p2.op = OpLook & o.p2.idx = e;
end;

function decide_ready(o : sys_t; e : entry_t) : boolean;
begin
  return o.snp[e].valid & o.snp[e].l1_done & (o.snp[e].l2_done | l2_arrives(o, e)) &
         !o.snp[e].decided;
end;

function snp_conflict(o : sys_t; e : entry_t) : boolean;
var n : snp_t; tracked : boolean; c : boolean;
begin
  n := o.snp[e];
  if l2_arrives(o, e) then
    tracked := o.p2.hit & o.p2.counted;
  else
    tracked := n.l2_done & n.l2_hit & n.l2_tracked;
  endif;
  if n.kind = KindFwdGetS then
    c := n.l1_hit & (n.l1_w | n.fill_w);
  elsif n.kind = KindEvict then
    c := n.l1_hit & (n.l1_r | n.l1_w);
  else
    c := (n.l1_hit & (n.l1_r | n.l1_w | n.fill_r | n.fill_w)) | tracked;
  endif;
  return c & n.issued & tx_live(o, n.epoch);
end;

-- The CRU takes one conflict per cycle, the lowest entry first
function cru_takes(o : sys_t; e : entry_t) : boolean;
begin
  if !(decide_ready(o, e) & snp_conflict(o, e) & o.snp[e].kind != KindEvict) then
    return false;
  endif;
  for f : entry_t do
    if f < e then
      if decide_ready(o, f) & snp_conflict(o, f) & o.snp[f].kind != KindEvict then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- Acts that may be picked for the next cycle: those of conflicting decisions
-- first, the others in any order
function act_cands(o : sys_t) : entry_set_t;
var
  wanted : entry_set_t;
  urgent : entry_set_t;
  ready  : boolean;
  clash  : boolean;
  taken  : boolean;
  cru    : boolean;
begin
  taken := false;
  for e : entry_t do
    ready := decide_ready(o, e);
    clash := false;
    if ready then clash := snp_conflict(o, e) & o.snp[e].kind != KindEvict; endif;
    cru := ready & clash & !taken;
    if cru then taken := true; endif;
    wanted[e] := o.snp[e].valid & !o.snp[e].act_sent &
                 (o.snp[e].decided | cru | (ready & !clash)) &
                 !(o.act.valid & !o.rd_second & o.act.idx = e);
    urgent[e] := wanted[e] & (o.snp[e].conflict | cru);
  endfor;
  if exists e : entry_t do urgent[e] endexists then
    return urgent;
  endif;
  return wanted;
end;

-- With no act wanted only choice 0 is taken, so the choice adds no copies
function act_ok(o : sys_t; choice : entry_t) : boolean;
var c : entry_set_t;
begin
  c := act_cands(o);
  if exists e : entry_t do c[e] endexists then
    return c[choice];
  endif;
  return choice = 0;
end;

-- A Nack or abort choice only where the CRU decides or a Nack arrives
function nack_matters(o : sys_t) : boolean;
var l : line_t;
begin
  if exists e : entry_t do cru_takes(o, e) & o.snp[e].tx endexists then return true; endif;
  if o.p2.valid & o.p2.op = OpFill then
    l := o.p2.line;
    return o.l2m[l].dat = DatNack & o.l1m[l].state = MWait & o.l2m[l].tx &
           tx_live(o, o.l2m[l].epoch);
  endif;
  return false;
end;

-- New L2 MSHR and its request on REQ, with the room taken for its fill
procedure allocate(var t : sys_t; o : sys_t; p : stage_t; gets : boolean; tx : boolean;
                   epoch : epoch_t; own : boolean);
var l : line_t; r : room_e; msg : msg_t;
begin
  l := p.line;
  r := room(o, p, !gets);
  t.l2m[l].valid := true;
  t.l2m[l].tx := tx;
  t.l2m[l].epoch := epoch;
  t.l2m[l].dat := DatNone;
  t.l2m[l].compack := false;
  t.l2m[l].own := own;
  t.l2m[l].claim := r = RoomClaim;
  t.l2m[l].reserve := r = RoomReserve;
  t.l2m[l].req := gets ? ReqGetS : ReqGetX;
  msg := make_msg(gets ? GetS : GetX, l);
  switch r
  case RoomUpgrade:
    t.l2m[l].req := ReqUpgrade;
    t.way[p.way].inflight := true;
    msg.kind := Upgrade;
  case RoomClaim:
    clear_way(t.way[p.vway]);
    t.way[p.vway].inflight := true;
    t.way[p.vway].line := l;
  else
  endswitch;
  msg.tx := tx;
  push_req(t.req_q, msg);
end;

function wb_handover(o : sys_t) : boolean;
begin
  return o.wbr.busy & o.wbr.ready & !o.wbe.valid & o.req_q.count < ReqDepth;
end;

-- nack_pick serves the CRU decision and the requester rule of a Nack, last_way
-- and l1_last break a tie between L2 and L1 victim ways, act_choice names the
-- act picked for the next cycle and look_choice the lookup offered in this
-- one. Each is taken only where it matters. Free ways are alike, so with one
-- way per set no victim choice is a tie.
ruleset nack_pick : boolean; last_way : boolean; l1_last : boolean; act_choice : entry_t;
        look_choice : entry_t do
rule "clock"
  (!last_way | (s.p1.valid & L2Ways > 1)) &
  (!l1_last | l1_tie(s)) &
  (act_choice = 0 | (s.snp[act_choice].valid & !s.snp[act_choice].act_sent)) &
  work(s) &
  act_ok(s, act_choice) &
  look_ok(s, look_choice) &
  (!nack_pick | nack_matters(s))
==>
var
  o            : sys_t;
  gang_abort   : boolean;
  gang_commit  : boolean;
  event        : boolean;
  l2_arrive    : boolean;
  arrive_idx   : entry_t;
  look_fire    : boolean;
  look_idx     : entry_t;
  pass_fire    : boolean;
  cru_done     : boolean;
  p            : stage_t;
  w            : way_t;
  hit          : boolean;
  n            : snp_t;
  l            : line_t;
  act_line     : line_t;
  act_way      : l1way_t;
  v            : l1way_t;
  act_fire     : boolean;
  act_arrive   : array [entry_t] of boolean;
  act_end      : array [entry_t] of boolean;
  act_dirty    : array [entry_t] of boolean;
  act_hit      : boolean;
  act_set      : entry_set_t;
  rd_start     : boolean;
  lookup_go    : boolean;
  chosen       : boolean;
  finishing    : array [entry_t] of boolean;
  mark_tracked : boolean;
  nack_event   : boolean;
  nack_abort   : boolean;
  cancel       : array [line_t] of boolean;
  found        : boolean;
  kind         : vkind_e;
  msg          : msg_t;
  holds        : boolean;
  writable     : boolean;
  dec          : dec_e;
  d1_hold      : boolean;
  fill_q       : fq_entry_t;
  credit       : boolean;
  set_r        : boolean;
  cand         : array [way_t] of boolean;
  keep_retry   : boolean;
  own          : boolean;
  claimed      : boolean;
begin
  o := s;
  gang_abort := false;
  gang_commit := false;
  mark_tracked := false;
  nack_event := false;
  nack_abort := false;
  for k : line_t do cancel[k] := false; endfor;

  -- ===========================================================================
  -- L2 P2 lookup result, used by S3 in the same cycle
  -- ===========================================================================

  l2_arrive := o.p2.valid & o.p2.op = OpLook;
  if l2_arrive then
    arrive_idx := o.p2.idx;
    n := o.snp[arrive_idx];
    s.snp[arrive_idx].l2_done := true;
    s.snp[arrive_idx].l2_hit := o.p2.hit;
    if o.p2.hit then
      s.snp[arrive_idx].l2_state := o.way[o.p2.way].state;
      s.snp[arrive_idx].l2_tracked := o.p2.counted;
    else
      s.snp[arrive_idx].l2_state := MI;
      s.snp[arrive_idx].l2_tracked := false;
    endif;
    s.snp[arrive_idx].wb_hit := !o.p2.hit & o.wbe.valid & o.wbe.line = n.line;
    if !o.p2.hit & o.wbe.valid & o.wbe.line = n.line & is_forward(n.kind) then
      s.snp[arrive_idx].value := o.wbe.value;
      s.snp[arrive_idx].value1 := o.wbe.value;
    endif;
    s.snp[arrive_idx].upgrade := o.l2m[n.line].valid & o.l2m[n.line].req = ReqUpgrade;
  endif;

  -- ===========================================================================
  -- S3: conflict check and the CRU decision
  -- ===========================================================================

  cru_done := false;
  for e : entry_t do
    if decide_ready(o, e) then
      if snp_conflict(o, e) & o.snp[e].kind != KindEvict then
        if cru_takes(o, e) then
          cru_done := true;
          s.snp[e].decided := true;
          s.snp[e].conflict := true;
          s.snp[e].capacity := false;
          s.snp[e].abort_epoch := o.epoch;
          if o.snp[e].tx & nack_pick then
            s.snp[e].nack := true;
            s.snp[e].abort_wait := false;
            s.snp[e].answer := true;
            s.snp[e].answer_data := false;
            s.snp[e].answered := true;
          else
            s.snp[e].nack := false;
            s.snp[e].abort_wait := true;
            gang_abort := true;
            if o.snp[e].fill then cancel[o.snp[e].line] := true; endif;
          endif;
        endif;
      else
        if o.snp[e].fill & o.snp[e].kind != KindEvict then cancel[o.snp[e].line] := true; endif;
        s.snp[e].decided := true;
        s.snp[e].conflict := false;
        s.snp[e].nack := false;
        s.snp[e].abort_wait := false;
        s.snp[e].capacity := snp_conflict(o, e);
        if snp_conflict(o, e) then s.l2cap := true; endif;
      endif;
    endif;
  endfor;

  -- ===========================================================================
  -- S4: act taken from the registered pick, and its answers
  -- ===========================================================================

  for e : entry_t do
    act_arrive[e] := false;
    act_end[e] := false;
    act_dirty[e] := false;
  endfor;
  rd_start := false;

  -- answer of an act without data, one cycle after it
  if o.act_ans.valid then
    act_arrive[o.act_ans.idx] := true;
    act_end[o.act_ans.idx] := true;
    undefine s.act_ans;
    s.act_ans.valid := false;
  endif;

  -- dirty answer: beat 0 when the line read ends, beat 1 a cycle later
  if o.act_beat.valid then
    act_end[o.act_beat.idx] := true;
    act_dirty[o.act_beat.idx] := true;
    if o.snp[o.act_beat.idx].kind != KindInv then
      s.snp[o.act_beat.idx].value1 := o.act_beat.value;
    endif;
    undefine s.act_beat;
    s.act_beat.valid := false;
  endif;
  if o.act_read.valid then
    if o.act_read.third then
      act_arrive[o.act_read.idx] := true;
      s.snp[o.act_read.idx].dirty := true;
      if o.snp[o.act_read.idx].kind != KindInv then
        s.snp[o.act_read.idx].value := o.act_read.value;
      endif;
      s.act_beat.valid := true;
      s.act_beat.idx := o.act_read.idx;
      s.act_beat.value := o.act_read.value;
      undefine s.act_read;
      s.act_read.valid := false;
    else
      s.act_read.third := true;
    endif;
  endif;

  -- The L1 takes no act in the second cycle of a line read
  act_fire := o.act.valid & !o.rd_second;
  act_hit := false;
  if act_fire then
    n := o.snp[o.act.idx];
    act_line := n.line;
    act_way := l1w(o, act_line);
    act_hit := n.l1_hit & l1_has(o, act_line) &
               !(o.p2.valid & o.p2.op = OpVictim & o.p2.line = act_line & o.l1[act_way].leaving);
    s.snp[o.act.idx].act_sent := true;
    s.snp[o.act.idx].l1lock := false;
    if act_hit & o.l1[act_way].state = MM & n.kind != KindInv & !n.nack & !n.capacity then
      rd_start := true;
      s.act_read.valid := true;
      s.act_read.third := false;
      s.act_read.idx := o.act.idx;
      s.act_read.value := o.l1[act_way].value;
    else
      s.act_ans.valid := true;
      s.act_ans.idx := o.act.idx;
    endif;
  endif;

  -- next act, conflicting forwards first, any order among the rest
  act_set := act_cands(o);
  if exists e : entry_t do act_set[e] endexists then
    s.act.valid := true;
    s.act.idx := act_choice;
  else
    undefine s.act;
    s.act.valid := false;
  endif;

  for e : entry_t do
    n := o.snp[e];
    if act_arrive[e] then
      s.snp[e].act_done := true;
    endif;
    -- the update waits for the last beat of dirty data
    if act_end[e] then
      if (n.l2_hit & !n.nack & !n.capacity) | (act_dirty[e] & n.kind = KindFwdGetS) then
        s.snp[e].update := true;
      else
        s.snp[e].locked := false;
      endif;
    endif;
  endfor;

  -- ===========================================================================
  -- Answers and finish
  -- ===========================================================================

  for e : entry_t do
    n := o.snp[e];
    if n.valid then
      holds := holds_data(n);
      if proceed(o, e) & !n.answered & !n.nack & n.kind != KindEvict &
         !(is_forward(n.kind) & holds) then
        s.snp[e].answered := true;
        s.snp[e].answer := true;
        s.snp[e].answer_data := false;
      endif;
      -- An L1 copy that was not M at the look adds no data, and neither does a
      -- write-set copy that the decision's abort has discarded, so these
      -- answers may leave before the act.
      if proceed(o, e) & !n.answered & is_forward(n.kind) & holds &
         (n.act_done | act_arrive[e] | !n.l1_m | (n.conflict & !n.nack & n.l1_w)) &
         (!(n.l2_hit & n.l2_state != MI) | n.beats) then
        s.snp[e].answered := true;
        s.snp[e].answer := true;
        s.snp[e].answer_data := true;
      endif;
      if n.decided & n.abort_wait & proceed(o, e) then
        s.snp[e].abort_wait := false;
      endif;
    endif;
  endfor;

  -- RSP: at a message boundary conflicting answers first, then answers
  -- without data and CompAck, then the other data answers. Beat 1 of a data
  -- answer is read from its slot in the cycle after beat 0.
  if o.rsp_beat.valid then
    msg := make_msg(AckData, o.snp[o.rsp_beat.idx].line);
    msg.value := o.rsp_beat.value;
    msg.value1 := o.snp[o.rsp_beat.idx].value1;
    push_rsp(s.rsp_q, msg);
    s.snp[o.rsp_beat.idx].answer := false;
    undefine s.rsp_beat;
    s.rsp_beat.valid := false;
  elsif o.rsp_q.count < RspDepth then
    chosen := false;
    for pass : 0..2 do
      for e : entry_t do
        n := o.snp[e];
        if !chosen & n.valid & n.answer &
           ((pass = 0 & n.conflict) | (pass = 1 & !n.answer_data) | pass = 2) then
          chosen := true;
          if n.answer_data then
            s.rsp_beat.valid := true;
            s.rsp_beat.idx := e;
            s.rsp_beat.value := n.value;
          else
            push_rsp(s.rsp_q, make_msg(n.nack ? Nack : Ack, n.line));
            s.snp[e].answer := false;
          endif;
        endif;
      endfor;
      if pass = 1 then
        for k : line_t do
          if !chosen & o.l2m[k].valid & o.l2m[k].compack then
            chosen := true;
            push_rsp(s.rsp_q, make_msg(CompAck, k));
            clear_l2m(s.l2m[k]);
          endif;
        endfor;
      endif;
    endfor;
  endif;

  for e : entry_t do
    n := o.snp[e];
    finishing[e] := false;
    if n.valid & n.decided & n.act_done & !n.locked & !n.update & !n.answer &
       (n.answered | n.kind = KindEvict) then
      finishing[e] := true;
      if n.kind = KindEvict then
        s.fill_wait := false;
      endif;
      clear_entry(s.snp[e]);
      for f : entry_t do
        if s.snp[f].valid then s.snp[f].after[e] := false; endif;
      endfor;
    endif;
  endfor;

  -- ===========================================================================
  -- L1 look answer, one cycle after the look
  -- ===========================================================================

  if o.look.valid then
    l := o.look.line;
    hit := l1_has(o, l);
    v := l1w(o, l);
    s.snp[o.look.idx].l1_done := true;
    s.snp[o.look.idx].l1_hit := hit;
    s.snp[o.look.idx].l1_r := (hit & o.l1[v].rset) |
      ((o.ld.stage = LdL0 | o.ld.stage = LdL1) & o.ld.tx & o.ld.line = l & tx_live(o, o.ld.epoch));
    s.snp[o.look.idx].l1_w := hit & o.l1[v].wset;
    s.snp[o.look.idx].l1_m := hit & o.l1[v].state = MM;
    s.snp[o.look.idx].fill := held_fill(o, l);
    s.snp[o.look.idx].fill_r := held_fill(o, l) & o.l1m[l].state != MFree & o.l1m[l].ld &
      o.ld.stage = LdMiss & o.ld.line = l & o.ld.tx & tx_live(o, o.ld.epoch);
    s.snp[o.look.idx].fill_w := held_fill(o, l) & o.l1m[l].state != MFree & o.l1m[l].st &
      o.sb.stage = SbMiss & o.sb.line = l & o.sb.tx & tx_live(o, o.sb.epoch);
    undefine s.look;
    s.look.valid := false;
  endif;

  -- ===========================================================================
  -- L2 P3: second beat
  -- ===========================================================================

  if o.p3.valid then
    if o.p3.dest = DestFill then
      for i : 0..FqDepth-1 do
        if i < s.fq.count then s.fq.slot[i].ready := true; endif;
      endfor;
    elsif o.p3.dest = DestSnoop then
      s.snp[o.p3.idx].beats := true;
      if !s.snp[o.p3.idx].dirty then
        s.snp[o.p3.idx].value := o.p3.value;
        s.snp[o.p3.idx].value1 := o.p3.value;
      endif;
    else
      s.wbr.ready := true;
    endif;
    undefine s.p3;
    s.p3.valid := false;
  endif;

  -- ===========================================================================
  -- L2 P2: state write, data, allocation and answers
  -- ===========================================================================

  if o.p2.valid then
    p := o.p2;
    l := p.line;
    if p.hit then w := p.way; endif;
    switch p.op

    case OpLook:
      if o.snp[p.idx].kind != KindInv & o.snp[p.idx].kind != KindEvict & p.hit then
        if o.way[w].state != MI then
          s.p3.valid := true;
          s.p3.dest := DestSnoop;
          s.p3.idx := p.idx;
          s.p3.value := o.way[w].value;
        endif;
      endif;

    case OpUpdate:
      if p.hit then
        s.way[w].state := p.ustate;
        s.way[w].kept := p.ukept;
        s.way[w].hint := o.way[w].hint & !p.uclear;
        if p.uwrite then s.way[w].value := p.uvalue; endif;
        if p.ustate = MI & !p.ukept then
          clear_way(s.way[w]);
        endif;
      endif;

    -- A victim whose line a probe has already taken finds the hint clear
    case OpVictim:
      if p.hit & o.way[w].hint then
        s.way[w].hint := fill_busy(o, l);
        if o.victim.mesi = MM & owned(o.way[w].state) then
          s.way[w].state := MM;
          s.way[w].value := o.victim.value;
        endif;
        if o.victim.rset & tx_live(o, o.victim.epoch) then
          mark_tracked := true;
          if !p.current then
            for v : way_t do s.way[v].tracked := false; endfor;
          endif;
          s.way[w].tracked := true;
        endif;
      endif;
      undefine s.victim;
      s.victim.valid := false;
      -- victim gone from the L1
      if o.l1[o.fu.way].leaving then
        clear_l1(s.l1[o.fu.way]);
      endif;
      s.fu.state := FuWrite;

    case OpPush:
      if p.hit & !o.way[w].kept & o.way[w].hint & owned(o.way[w].state) then
        s.way[w].state := MM;
        s.way[w].value := o.push.value;
        if o.push.clean & l1_has(o, l) then
          if o.l1[l1w(o, l)].state = MM then s.l1[l1w(o, l)].state := ME; endif;
        endif;
      endif;
      -- The answer leaves with the ready of P2, and the drain takes it in
      -- PushSend as well as in PushWait
      undefine s.push;
      s.push.state := PushIdle;

    case OpReq:
      if p.hit & !o.way[w].kept & (o.l1m[l].req = ReqGetS | owned(o.way[w].state)) then
        s.way[w].hint := true;
        fill_q.line := l;
        fill_q.mesi := owned(o.way[w].state) ? ME : MS;
        fill_q.value := o.way[w].value;
        fill_q.ready := false;
        s.fq.slot[s.fq.count] := fill_q;
        s.fq.count := s.fq.count + 1;
        s.p3.valid := true;
        s.p3.dest := DestFill;
        s.l1m[l].state := MWait;
      elsif o.l1m[l].tx & !tx_live(o, o.l1m[l].epoch) then
        -- handed back: an ended transaction sends nothing on REQ, and the
        -- entry is sent again only for its non-transactional work
        keep_retry := (o.l1m[l].ld & o.ld.stage = LdMiss & !o.ld.tx) |
                      (o.l1m[l].st & o.sb.stage != SbIdle & o.sb.line = l & !o.sb.tx);
        if keep_retry then
          s.l1m[l].tx := false;
        else
          if o.l1m[l].ld & o.ld.stage = LdMiss then clear_load(s.ld); endif;
          if o.l1m[l].st & o.sb.stage = SbMiss & o.sb.line = l then clear_store(s.sb); endif;
          clear_l1m(s.l1m[l]);
        endif;
      elsif !o.l2m[l].valid & o.req_q.count < ReqDepth &
            room(o, p, o.l1m[l].req != ReqGetS) != RoomNone then
        s.l1m[l].state := MWait;
        allocate(s, o, p, o.l1m[l].req = ReqGetS, o.l1m[l].tx, o.l1m[l].epoch, false);
      endif;
      -- a request without room for its fill waits before REQ

    -- An ownership request is consumed in every case and dropped without room
    case OpOwn:
      undefine s.own;
      s.own.valid := false;
      if !(p.hit & !o.way[w].kept & owned(o.way[w].state)) & !o.l2m[l].valid &
         o.req_q.count < ReqDepth & room(o, p, true) != RoomNone then
        allocate(s, o, p, false, o.own.tx, o.own.epoch, true);
      endif;

    case OpFill:
      own := o.l2m[l].own;
      if o.l2m[l].claim & (p.hit | p.vkind != VictimFree) then
        error "claimed fill without its pinned way";
      endif;
      switch o.l2m[l].dat
      case DatNack:
        if p.hit then
          s.way[w].inflight := false;
          if o.way[w].kept then clear_way(s.way[w]); endif;
        elsif o.l2m[l].claim then
          clear_way(s.way[p.vway]);
        endif;
        if !own & o.l1m[l].state = MWait then
          s.l1m[l].state := MNacked;
          if o.l2m[l].tx & tx_live(o, o.l2m[l].epoch) then
            nack_event := true;
            nack_abort := !nack_pick;
          else
            -- ended transaction: retried only for non-transactional work
            keep_retry := (o.l1m[l].ld & o.ld.stage = LdMiss & !o.ld.tx) |
                          (o.l1m[l].st & o.sb.stage != SbIdle & o.sb.line = l & !o.sb.tx);
            if keep_retry then
              s.l1m[l].tx := false;
            else
              if o.l1m[l].ld & o.ld.stage = LdMiss then clear_load(s.ld); endif;
              if o.l1m[l].st & o.sb.stage = SbMiss & o.sb.line = l then clear_store(s.sb); endif;
              clear_l1m(s.l1m[l]);
            endif;
          endif;
        endif;
        clear_l2m(s.l2m[l]);
      case DatGrant:
        fill_done(s, l);
        if p.hit then
          if o.way[w].value != o.golden[l] then error "Grant makes a stale copy M"; endif;
          s.way[w].state := MM;
          s.way[w].kept := false;
          s.way[w].inflight := false;
          if !own then
            s.way[w].hint := true;
            fill_q.line := l;
            fill_q.mesi := ME;
            fill_q.value := o.way[w].value;
            fill_q.ready := false;
            s.fq.slot[s.fq.count] := fill_q;
            s.fq.count := s.fq.count + 1;
            s.p3.valid := true;
            s.p3.dest := DestFill;
          endif;
        else
          error "Grant without a kept copy";
        endif;
      case DatData:
        kind := p.vkind;
        if p.hit | kind = VictimFree | (kind = VictimClean & o.way[p.vway].state = MS) then
          if !p.hit then w := p.vway; endif;
          fill_done(s, l);
          s.way[w].state := o.l2m[l].mesi;
          s.way[w].kept := false;
          s.way[w].inflight := false;
          s.way[w].line := l;
          s.way[w].value := o.l2m[l].value;
          if !p.hit then
            s.way[w].hint := false;
            s.way[w].tracked := false;
          endif;
          if !own then
            s.way[w].hint := true;
            fill_q.line := l;
            fill_q.mesi := owned(o.l2m[l].mesi) ? ME : MS;
            fill_q.value := o.l2m[l].value;
            fill_q.ready := true;
            s.fq.slot[s.fq.count] := fill_q;
            s.fq.count := s.fq.count + 1;
          endif;
        elsif kind = VictimClean then
          -- owned victim: the request holds the writeback entry, which is free
          if !o.l2m[l].reserve then error "owned victim of a fill without a reserved entry"; endif;
          if o.wbr.busy | o.wbe.valid then error "fill waits for a writeback entry"; endif;
          s.wbr.busy := true;
          s.wbr.ready := false;
          s.wbr.line := o.way[p.vway].line;
          s.wbr.dirty := o.way[p.vway].state = MM;
          s.wbr.value := o.way[p.vway].value;
          clear_way(s.way[p.vway]);
          s.p3.valid := true;
          s.p3.dest := DestWb;
        elsif kind = VictimHinted then
          if !o.evict & !o.fill_wait then
            s.evict := true;
            s.evict_line := o.way[p.vway].line;
            s.fill_wait := true;
          endif;
        elsif kind = VictimTracked then
          s.l2cap := true;
        endif;
      else
        error "fill without a DAT message";
      endswitch;

    endswitch;
  endif;

  if mark_tracked then s.current := true; endif;

  -- ===========================================================================
  -- L2 P1: tag compare and victim choice
  -- ===========================================================================

  clear_stage(s.p2);
  if o.p1.valid then
    p := o.p1;
    p.hit := false;
    p.current := o.current;
    for v : way_t do
      if way_valid(o.way[v]) & o.way[v].line = p.line then
        p.hit := true;
        p.way := v;
      endif;
    endfor;
    if p.hit then
      p.counted := o.way[p.way].tracked & o.current;
    else
      undefine p.way;
      p.counted := false;
    endif;

    -- victim classes in order, a tie goes either way, and a claimed fill takes
    -- only its pinned way
    claimed := p.op = OpFill & o.l2m[p.line].valid & o.l2m[p.line].claim;
    p.vkind := VictimNone;
    for pass : 0..3 do
      if p.vkind = VictimNone then
        for v : way_t do
          if pass = 0 & claimed then
            found := pinned_free(o.way[v]) & o.way[v].line = p.line;
          elsif pass = 0 then
            -- the pool way that P2 fills or pins for another set is not free
            found := !way_used(o.way[v]) & !set_full(o, p.line) &
                     !(o.p2.valid & (o.p2.op = OpFill | o.p2.op = OpReq | o.p2.op = OpOwn) &
                       !o.p2.hit & o.p2.vkind = VictimFree & o.p2.vway = v);
          elsif !way_valid(o.way[v]) then
            found := false;
          elsif same_set(o.way[v].line, p.line) & !o.way[v].inflight & !o.way[v].kept then
            if pass = 1 then
              found := !o.way[v].hint & !(o.way[v].tracked & o.current);
            elsif pass = 2 then
              found := o.way[v].hint & !(o.way[v].tracked & o.current);
            else
              found := o.way[v].tracked & o.current;
            endif;
          else
            found := false;
          endif;
          cand[v] := found;
        endfor;
        if exists v : way_t do cand[v] endexists then
          switch pass
          case 0: p.vkind := VictimFree;
          case 1: p.vkind := VictimClean;
          case 2: p.vkind := VictimHinted;
          else    p.vkind := VictimTracked;
          endswitch;
          chosen := false;
          for v : way_t do
            if cand[v] & (last_way | !chosen) then
              p.vway := v;
              chosen := true;
            endif;
          endfor;
        endif;
      endif;
    endfor;
    if p.vkind = VictimNone then undefine p.vway; endif;
    s.p2 := p;
  endif;

  -- ===========================================================================
  -- L2 P0 and S1: arbitration, snoop passes first
  -- ===========================================================================

  clear_stage(s.p1);
  look_fire := false;
  pass_fire := false;
  credit := o.fq.count < FqDepth;

  -- lookup pass together with the L1 look, ahead of update passes
  lookup_go := false;
  if lookup_ready(o, look_choice) then
    if look_ready(o) then
      lookup_go := true;
      look_idx := look_choice;
    endif;
  endif;
  if lookup_go then
    n := o.snp[look_idx];
    if p0_free(o, n.line) then
      pass_fire := true;
      look_fire := true;
      s.snp[look_idx].issued := true;
      s.snp[look_idx].locked := true;
      s.snp[look_idx].l1lock := true;
      s.snp[look_idx].epoch := o.epoch;
      clear_stage(p);
      p.valid := true;
      p.op := OpLook;
      p.line := n.line;
      p.idx := look_idx;
      s.p1 := p;
      s.look.valid := true;
      s.look.idx := look_idx;
      s.look.line := n.line;
    endif;
  else
    -- update pass
    for e : entry_t do
      n := o.snp[e];
      if !pass_fire & n.valid & n.update & p0_free(o, n.line) then
        pass_fire := true;
        s.snp[e].update := false;
        s.snp[e].locked := false;
        p.valid := true;
        p.op := OpUpdate;
        p.line := n.line;
        p.idx := e;
        p.uclear := !n.l1_hit;
        p.ukept := false;
        p.uwrite := n.dirty & (n.kind = KindFwdGetS | n.kind = KindEvict);
        if p.uwrite then p.uvalue := n.value; else undefine p.uvalue; endif;
        switch n.kind
        case KindFwdGetS:
          p.ustate := MS;
        case KindEvict:
          p.ustate := n.dirty ? MM : n.l2_state;
          p.uclear := true;
        case KindInv:
          -- a hit in I is a copy kept by an earlier Inv round, and it stays kept
          p.ustate := MI;
          p.ukept := n.upgrade & (n.l2_state = MS | n.l2_state = MI);
        else
          p.ustate := MI;
        endswitch;
        s.p1 := p;
      endif;
    endfor;
  endif;

  -- fills, victims and pushes, then L1 misses
  if !pass_fire then
    clear_stage(p);
    for k : line_t do
      if !pass_fire & o.l2m[k].valid & o.l2m[k].dat != DatNone & !o.fill_wait & credit &
         !snp_any_locked(o) & p0_free(o, k) then
        pass_fire := true;
        p.op := OpFill;
        p.line := k;
      endif;
    endfor;
    if !pass_fire & o.fu.state = FuSend & o.victim.valid then
      if !snp_locked(o, o.victim.line) & p0_free(o, o.victim.line) then
        pass_fire := true;
        p.op := OpVictim;
        p.line := o.victim.line;
      endif;
    endif;
    if !pass_fire & o.push.state = PushSend then
      if !snp_locked(o, o.push.line) & p0_free(o, o.push.line) then
        pass_fire := true;
        p.op := OpPush;
        p.line := o.push.line;
      endif;
    endif;
    -- a request waits while its line is in the writeback register, so the Put
    -- leaves on REQ first
    for k : line_t do
      if !pass_fire & o.l1m[k].state = MSend & credit & !snp_locked(o, k) & p0_free(o, k) &
         !(o.wbr.busy & o.wbr.line = k) then
        pass_fire := true;
        p.op := OpReq;
        p.line := k;
      endif;
    endfor;
    if !pass_fire & o.own.valid then
      if !snp_locked(o, o.own.line) & p0_free(o, o.own.line) &
         !(o.wbr.busy & o.wbr.line = o.own.line) then
        pass_fire := true;
        p.op := OpOwn;
        p.line := o.own.line;
      endif;
    endif;
    if pass_fire then
      p.valid := true;
      s.p1 := p;
    endif;
  endif;

  -- ===========================================================================
  -- S0: accept one SNP message or one inclusion probe
  -- ===========================================================================

  found := false;
  for e : entry_t do
    if !found & !o.snp[e].valid & (o.evict | o.snp_q.count > 0) then
      found := true;
      clear_entry(s.snp[e]);
      s.snp[e].valid := true;
      if o.evict then
        s.snp[e].kind := KindEvict;
        s.snp[e].line := o.evict_line;
        s.snp[e].tx := false;
        s.evict := false;
        undefine s.evict_line;
      else
        s.snp[e].kind := o.snp_q.slot[0].kind;
        s.snp[e].line := o.snp_q.slot[0].line;
        s.snp[e].tx := o.snp_q.slot[0].tx;
        for j : 0..SnpDepth-1 do
          if j < SnpDepth-1 then s.snp_q.slot[j] := s.snp_q.slot[j+1]; endif;
        endfor;
        undefine s.snp_q.slot[SnpDepth-1];
        s.snp_q.count := s.snp_q.count - 1;
      endif;
      for f : entry_t do
        s.snp[e].after[f] := o.snp[f].valid & !finishing[f] & o.snp[f].line = s.snp[e].line;
      endfor;
      s.snp[e].issued := false;
      s.snp[e].locked := false;
      s.snp[e].l2_done := false;
      s.snp[e].l1_done := false;
      s.snp[e].decided := false;
      s.snp[e].act_done := false;
      s.snp[e].update := false;
      s.snp[e].answer := false;
      s.snp[e].answered := false;
      s.snp[e].beats := false;
      s.snp[e].dirty := false;
      s.snp[e].nack := false;
      s.snp[e].capacity := false;
      s.snp[e].conflict := false;
      s.snp[e].abort_wait := false;
      s.snp[e].wb_hit := false;
      s.snp[e].l1lock := false;
      s.snp[e].act_sent := false;
      s.snp[e].fill := false;
      s.snp[e].fill_r := false;
      s.snp[e].fill_w := false;
    endif;
  endfor;

  -- ===========================================================================
  -- Writeback register to the writeback entry
  -- ===========================================================================

  if wb_handover(o) then
    s.wbe.valid := true;
    s.wbe.held := HoldPutAcks;
    s.wbe.line := o.wbr.line;
    s.wbe.dirty := o.wbr.dirty;
    s.wbe.value := o.wbr.value;
    msg := make_msg(o.wbr.dirty ? PutM : PutE, o.wbr.line);
    msg.value := o.wbr.value;
    push_req(s.req_q, msg);
    undefine s.wbr;
    s.wbr.busy := false;
  endif;

  -- ===========================================================================
  -- CRU: Nack and other aborts, then commit
  -- ===========================================================================

  event := cru_done;
  if nack_event & nack_abort & !gang_abort then
    gang_abort := true;
  endif;
  event := event | nack_event;
  if !event & o.active & (o.l1cap | o.l2cap) then
    event := true;
    gang_abort := true;
  endif;
  if !event & o.active & o.commit_req & !tx_pending(o) then
    event := true;
    gang_commit := true;
  endif;

  -- ===========================================================================
  -- L1 fill unit
  -- ===========================================================================

  switch o.fu.state
  case FuIdle:
    if o.fq.count > 0 then
      if o.fq.slot[0].ready then
        s.fu.state := FuChoose;
        s.fu.line := o.fq.slot[0].line;
        s.fu.mesi := o.fq.slot[0].mesi;
        s.fu.value := o.fq.slot[0].value;
        pop_fq(s.fq);
      endif;
    endif;
  case FuChoose:
    if locked_line(o, o.fu.line) | (look_fire & o.snp[look_idx].line = o.fu.line) then
      -- the install waits for the act of a probe of its line
    elsif l1_has(o, o.fu.line) then
      if !l1_leaving(o, o.fu.line) then
        s.fu.state := FuWrite;
        s.fu.way := l1w(o, o.fu.line);
      endif;
    elsif l1_free(o) then
      chosen := false;
      for u : l1way_t do
        if !chosen & o.l1[u].state = MI & !o.l1[u].leaving then
          chosen := true;
          s.fu.way := u;
        endif;
      endfor;
      s.fu.state := FuWrite;
    elsif forall u : l1way_t do o.l1[u].wset endforall then
      if o.active then s.l1cap := true; endif;
    elsif exists u : l1way_t do victim_ok(o, u) endexists then
      -- a way with a probe lock, a drain write or a push is skipped, and a tie
      -- between two ways goes either way
      chosen := false;
      for u : l1way_t do
        if victim_ok(o, u) & (l1_last | !chosen) then
          chosen := true;
          s.fu.way := u;
        endif;
      endfor;
      s.l1[s.fu.way].leaving := true;
      s.victim.line := o.l1[s.fu.way].line;
      s.fu.state := FuVictim;
    endif;
  case FuVictim:
    -- an M victim waits for the line read, which an act takes first
    v := o.fu.way;
    if o.l1[v].state != MM | !(o.rd_second | rd_start) then
      if o.l1[v].state = MM then rd_start := true; endif;
      s.victim.valid := true;
      s.victim.mesi := o.l1[v].state;
      s.victim.rset := o.l1[v].rset;
      s.victim.epoch := o.epoch;
      if o.l1[v].state = MM then s.victim.value := o.l1[v].value; endif;
      s.fu.state := FuSend;
    endif;
  case FuSend:
    -- the L2 takes the victim in P2
  case FuWrite:
    l := o.fu.line;
    set_r := o.l1m[l].state != MFree & o.l1m[l].ld & o.ld.stage = LdMiss & o.ld.tx &
             tx_live(o, o.ld.epoch);
    v := o.fu.way;
    s.l1[v].state := o.fu.mesi;
    s.l1[v].line := l;
    s.l1[v].value := o.fu.value;
    -- an install over the line itself keeps its set bits
    s.l1[v].rset := set_r | (l1_has(o, l) & o.l1[v].rset);
    s.l1[v].wset := l1_has(o, l) & o.l1[v].wset;
    s.l1[v].leaving := false;
    undefine s.fu;
    s.fu.state := FuIdle;
    -- fill done: answer the merged load, write the missed drain's store
    if o.l1m[l].state != MFree then
      if o.l1m[l].ld & o.ld.stage = LdMiss then
        if o.ld.tx & !tx_live(o, o.ld.epoch) then
          clear_load(s.ld);
        else
          load_ok(s, o, l, o.fu.value, false);
        endif;
      endif;
      -- the st mark of an ended transaction's store outlives the store
      if o.l1m[l].st & o.sb.stage = SbMiss & o.sb.line = l then
        -- An S fill or an ended transaction leaves the store to be sent again
        if owned(o.fu.mesi) & !(o.sb.tx & !tx_live(o, o.sb.epoch)) then
          if o.home[l].blk != HO then error "store lost: written by a fill without ownership"; endif;
          s.l1[v].state := MM;
          s.l1[v].value := next_value(o.fu.value);
          if o.sb.tx then
            -- an abort in this cycle invalidates the line with the gang
            s.l1[v].wset := true;
            s.ws[l] := true;
          else
            s.golden[l] := next_value(o.fu.value);
          endif;
          clear_store(s.sb);
        else
          s.sb.stage := SbReady;
        endif;
      endif;
      clear_l1m(s.l1m[l]);
    endif;
  endswitch;

  -- ===========================================================================
  -- Granted fills cancelled by a snoop decision
  -- ===========================================================================

  for k : line_t do
    if cancel[k] then
      for i : 0..FqDepth-1 do
        if i < s.fq.count then
          if s.fq.slot[i].line = k then
            for j : 0..FqDepth-2 do
              if j >= i then s.fq.slot[j] := s.fq.slot[j+1]; endif;
            endfor;
            undefine s.fq.slot[FqDepth-1];
            s.fq.count := s.fq.count - 1;
          endif;
        endif;
      endfor;
      if s.fu.state != FuIdle & s.fu.line = k then
        if s.fu.state != FuChoose then error "cancel of a fill past its way choice"; endif;
        undefine s.fu;
        s.fu.state := FuIdle;
      endif;
      if s.l1m[k].state != MFree then
        if s.l1m[k].st & s.sb.stage = SbMiss & s.sb.line = k then s.sb.stage := SbReady; endif;
        if s.l1m[k].ld & s.ld.stage = LdMiss & s.ld.line = k then s.ld.stage := LdQueue; endif;
        clear_l1m(s.l1m[k]);
      endif;
    endif;
  endfor;

  -- ===========================================================================
  -- L1 load pipeline
  -- ===========================================================================

  switch o.ld.stage
  case LdQueue:
    if !locked_line(o, o.ld.line) & !fill_busy(o, o.ld.line) & !set_hold(o) &
       !l1_leaving(o, o.ld.line) then
      s.ld.stage := LdL0;
    endif;
  case LdL0:
    s.ld.stage := LdL1;
  case LdL1:
    l := o.ld.line;
    if o.ld.tx & (!tx_live(o, o.ld.epoch) | gang_abort) then
      clear_load(s.ld);
    elsif locked_line(o, l) | fill_busy(o, l) | set_hold(o) | l1_leaving(o, l) then
      s.ld.stage := LdQueue;
    elsif l1_has(o, l) then
      v := l1w(o, l);
      load_ok(s, o, l, o.l1[v].value, o.l1[v].wset);
      if o.ld.tx & !gang_abort & !gang_commit then s.l1[v].rset := true; endif;
    elsif s.l1m[l].state = MFree then
      -- an entry freed in this cycle is not merged into
      s.l1m[l].state := MSend;
      s.l1m[l].req := ReqGetS;
      s.l1m[l].ld := true;
      s.l1m[l].st := false;
      s.l1m[l].tx := o.ld.tx;
      s.l1m[l].epoch := o.ld.epoch;
      s.ld.stage := LdMiss;
    else
      s.l1m[l].ld := true;
      s.ld.stage := LdMiss;
    endif;
  else
  endswitch;

  -- ===========================================================================
  -- Store drain D0 to D2 and the clean-copy push
  -- ===========================================================================

  switch o.sb.stage
  case SbReady:
    l := o.sb.line;
    if !locked_line(o, l) & !fill_busy(o, l) & !set_hold(o) & o.push.state = PushIdle &
       !l1_leaving(o, l) then
      s.sb.stage := SbD1;
    endif;
  case SbD1:
    l := o.sb.line;
    hit := l1_has(o, l);
    v := l1w(o, l);
    d1_hold := locked_line(o, l) | (look_fire & o.snp[look_idx].line = l) | fill_busy(o, l) |
               set_hold(o);
    writable := hit & owned(o.l1[v].state);
    if o.sb.tx & !tx_live(o, o.sb.epoch) then
      dec := DecDrop;
    elsif d1_hold | o.push.state != PushIdle | (hit & o.l1[v].leaving) then
      dec := DecRetry;
    elsif writable then
      if o.sb.tx & o.l1[v].state = MM & !o.l1[v].wset then
        dec := DecRetry;
        s.push.state := PushRead;
        s.push.line := l;
        s.push.clean := true;
      else
        dec := DecWrite;
      endif;
    elsif s.l1m[l].state = MFree then
      dec := DecMiss;
      s.l1m[l].state := MSend;
      s.l1m[l].req := hit ? ReqUpgrade : ReqGetX;
      s.l1m[l].ld := false;
      s.l1m[l].st := true;
      s.l1m[l].tx := o.sb.tx;
      s.l1m[l].epoch := o.sb.epoch;
    elsif s.l1m[l].req != ReqGetS then
      dec := DecMiss;
      s.l1m[l].st := true;
    else
      dec := DecRetry;
    endif;
    s.sb.stage := SbD2;
    s.sb.decision := dec;
    s.sb.tx_write := o.sb.tx | (hit & o.l1[v].wset & o.active);
    s.sb.abort_seen := gang_abort;
  case SbD2:
    l := o.sb.line;
    dec := o.sb.decision;
    if dec = DecWrite & o.sb.tx_write & (o.sb.abort_seen | gang_abort) then
      dec := o.sb.tx ? DecDrop : DecRetry;
    endif;
    switch dec
    case DecWrite:
      v := l1w(o, l);
      if !l1_has(o, l) | !owned(o.l1[v].state) | o.home[l].blk != HO then
        error "store written without ownership";
      endif;
      s.l1[v].state := MM;
      s.l1[v].value := next_value(o.l1[v].value);
      if o.sb.tx_write then
        if !gang_abort & !gang_commit then
          s.l1[v].wset := true;
          s.ws[l] := true;
        endif;
      else
        s.golden[l] := next_value(o.l1[v].value);
      endif;
      clear_store(s.sb);
    case DecMiss:
      -- a miss whose entry was freed meanwhile is sent again
      if s.l1m[l].state != MFree & s.l1m[l].st then
        s.sb.stage := SbMiss;
      else
        s.sb.stage := SbReady;
      endif;
    case DecDrop:
      clear_store(s.sb);
    else
      s.sb.stage := SbReady;
    endswitch;
  else
  endswitch;

  if o.push.state = PushRead & !(o.rd_second | rd_start) then
    if !l1_has(o, o.push.line) then error "push of a line not in the L1"; endif;
    rd_start := true;
    s.push.value := o.l1[l1w(o, o.push.line)].value;
    s.push.state := PushSend;
  endif;
  s.rd_second := rd_start;

  -- A probe act on the line keeps the answer from marking it clean
  if act_hit & o.push.state != PushIdle then
    if o.push.line = act_line then s.push.clean := false; endif;
  endif;

  -- ===========================================================================
  -- L1 probe act, applied after the other state writes
  -- ===========================================================================

  if act_hit then
    n := o.snp[o.act.idx];
    if l1_has(s, act_line) & !n.nack & !n.capacity then
      v := l1w(s, act_line);
      if n.kind = KindFwdGetS then
        s.l1[v].state := MS;
      else
        clear_l1(s.l1[v]);
      endif;
    endif;
  endif;

  -- ===========================================================================
  -- Gang operations at the end of the cycle
  -- ===========================================================================

  if gang_commit | gang_abort then
    for u : l1way_t do
      if gang_commit then
        if s.l1[u].state != MI & s.l1[u].wset then s.golden[s.l1[u].line] := s.l1[u].value; endif;
      elsif s.l1[u].state != MI & s.l1[u].wset then
        if s.l1[u].leaving then error "leaving line with W set"; endif;
        clear_l1(s.l1[u]);
      endif;
      s.l1[u].rset := false;
      s.l1[u].wset := false;
    endfor;
    s.current := false;
    s.active := false;
    s.commit_req := false;
    s.l1cap := false;
    s.l2cap := false;
    s.epoch := (o.epoch + 1) % 2;
    for k : line_t do
      s.rs[k] := false;
      s.ws[k] := false;
    endfor;
    if gang_abort then
      if s.sb.stage != SbIdle & s.sb.stage != SbD1 & s.sb.stage != SbD2 & s.sb.tx then
        clear_store(s.sb);
      endif;
      for k : line_t do
        if s.l1m[k].state = MNacked & s.l1m[k].tx & !(s.l1m[k].st & s.sb.stage = SbMiss) &
           !(s.l1m[k].ld & s.ld.stage = LdMiss & !s.ld.tx) then
          if s.l1m[k].ld & s.ld.stage = LdMiss then clear_load(s.ld); endif;
          clear_l1m(s.l1m[k]);
        endif;
      endfor;
    endif;
  endif;
  if !s.active then s.l2cap := false; endif;
endrule;
endruleset;

-- =============================================================================
-- Completion: start a new round, so only a stuck state counts as deadlock
-- =============================================================================

ruleset shared : boolean do
rule "finished"
  s.acc_left = 0 & s.tx_left = 0 & s.fab_left = 0 & !s.active & !work(s) &
  s.ld.stage = LdIdle & s.sb.stage = SbIdle & s.req_q.count = 0 & s.rsp_q.count = 0 &
  !s.wbe.valid &
  forall l : line_t do
    s.l1m[l].state = MFree & !s.l2m[l].valid & s.home[l].busy = HIdle
  endforall
==>
  initialize();
  if shared & SharedStart then
    for l : line_t do s.home[l].others := OShare; endfor;
  endif;
endrule;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "owned copies only with the home's ownership"
  forall l : line_t do
    forall v : l1way_t do
      ((s.l1[v].state = ME | s.l1[v].state = MM) & s.l1[v].line = l) ->
        s.home[l].blk = HO | snp_busy(s, l)
    endforall &
    forall w : way_t do
      (owned(s.way[w].state) & s.way[w].line = l) ->
        s.home[l].blk = HO | snp_busy(s, l) | in_pipe(s, l)
    endforall
  endforall;

invariant "owned L1 fills only with the home's ownership"
  forall i : 0..FqDepth-1 do
    (i < s.fq.count & owned(s.fq.slot[i].mesi)) ->
      (s.home[s.fq.slot[i].line].blk = HO | snp_busy(s, s.fq.slot[i].line))
  endforall &
  ((s.fu.state != FuIdle & owned(s.fu.mesi)) -> (s.home[s.fu.line].blk = HO | snp_busy(s, s.fu.line)));

invariant "queued L1 fills hold the last committed value"
  forall i : 0..FqDepth-1 do
    (i < s.fq.count & !snp_busy(s, s.fq.slot[i].line)) ->
      s.fq.slot[i].value = s.golden[s.fq.slot[i].line]
  endforall &
  ((s.fu.state != FuIdle & !snp_busy(s, s.fu.line)) -> s.fu.value = s.golden[s.fu.line]);

invariant "write-set lines stay in the L1 until the transaction ends"
  forall l : line_t do
    (s.active & s.ws[l]) -> (l1_has(s, l) & s.l1[l1w(s, l)].wset)
  endforall;

invariant "writebacks of an owned line carry the last committed value"
  ((s.wbr.busy & s.wbr.dirty & s.home[s.wbr.line].blk = HO) -> s.wbr.value = s.golden[s.wbr.line]) &
  ((s.wbe.valid & s.wbe.dirty & s.home[s.wbe.line].blk = HO) -> s.wbe.value = s.golden[s.wbe.line]);

invariant "L1 copies are included in the L2"
  forall v : l1way_t do
    s.l1[v].state != MI ->
      exists w : way_t do way_valid(s.way[w]) & s.way[w].line = s.l1[v].line endexists
  endforall;

invariant "readable L1 copies hold the last committed value"
  forall v : l1way_t do
    (s.l1[v].state != MI & !s.l1[v].wset & !snp_busy(s, s.l1[v].line)) ->
      s.l1[v].value = s.golden[s.l1[v].line]
  endforall;

invariant "L2 copies hold the last committed value"
  forall w : way_t do
    (s.way[w].state != MI & !locked_line(s, s.way[w].line) &
     !(exists v : l1way_t do s.l1[v].state = MM & s.l1[v].line = s.way[w].line endexists) &
     !(s.victim.valid & s.victim.line = s.way[w].line) &
     !(s.fu.state = FuSend & s.victim.line = s.way[w].line) &
     !snp_busy(s, s.way[w].line) &
     !in_pipe(s, s.way[w].line)) ->
      s.way[w].value = s.golden[s.way[w].line]
  endforall;

invariant "write-set lines keep the value before the transaction in the L2"
  forall v : l1way_t do
    (s.l1[v].state != MI & s.l1[v].wset) ->
      (s.active & s.l1[v].state = MM &
       exists w : way_t do
         owned(s.way[w].state) & s.way[w].line = s.l1[v].line &
         s.way[w].value = s.golden[s.l1[v].line]
       endexists)
  endforall;

invariant "read-set bits only in the active transaction"
  forall v : l1way_t do
    (s.l1[v].state != MI & s.l1[v].rset) -> (s.active & s.rs[s.l1[v].line])
  endforall;

invariant "counted tracked bits belong to the active read set"
  forall w : way_t do
    (way_valid(s.way[w]) & s.way[w].tracked & s.current) -> (s.active & s.rs[s.way[w].line])
  endforall;

invariant "acts name a held lock whose look has answered"
  s.act.valid ->
    (s.snp[s.act.idx].valid & s.snp[s.act.idx].l1lock & s.snp[s.act.idx].l1_done &
     !s.snp[s.act.idx].act_sent);

invariant "a held probe lock keeps its line out of the drain write"
  forall e : entry_t do
    (s.snp[e].valid & s.snp[e].l1lock) ->
      !(s.sb.stage = SbD2 & s.sb.decision = DecWrite & s.sb.line = s.snp[e].line &
        s.snp[e].l1_done)
  endforall;

-- =============================================================================
-- Covers: each must be reached, or the run reports an error. Two probes hold
-- locks at once only with two requests of other cores, and without requests
-- of other cores there are no forwards, no aborts by conflict and no miss
-- waits behind a snoop pass, and without transactions no Nack, so those
-- covers hold trivially in smaller configurations. The configuration with
-- held PutAcks has one L2 way, so it has no granted fill of a held line.
-- =============================================================================

-- Two acts are due at once only when a line read holds the first act in the
-- cycle the second probe decides. The victim choice skips the ways of earlier
-- looks, so that read is a push of a third line, or the victim read of an M
-- line looked up in the cycle that the fill of a third line chooses it.
cover "two acts due at once"
  FabBudget < 2 | NumLines < 3 |
  exists e : entry_t do exists f : entry_t do
    e != f &
    s.snp[e].valid & s.snp[e].decided & !s.snp[e].act_sent &
    s.snp[f].valid & s.snp[f].decided & !s.snp[f].act_sent
  endexists endexists;

cover "missed drain written with the install of its fill"
  s.fu.state = FuWrite & s.sb.stage = SbMiss & s.sb.line = s.fu.line & owned(s.fu.mesi);

cover "look waits for the install of a missed drain's fill"
  FabBudget = 0 |
  s.fu.state != FuIdle & s.sb.stage = SbMiss & s.sb.line = s.fu.line &
  exists e : entry_t do s.snp[e].valid & !s.snp[e].issued & s.snp[e].line = s.fu.line endexists;

cover "miss of an ended transaction handed back"
  NumTx = 0 | FabBudget = 0 |
  s.p2.valid & s.p2.op = OpReq & !s.p2.hit & s.l1m[s.p2.line].tx &
  !tx_live(s, s.l1m[s.p2.line].epoch);

cover "operation of another line waits for P0 behind a snoop pass in P2"
  FabBudget = 0 |
  s.p2.valid & (s.p2.op = OpLook | s.p2.op = OpUpdate) & !s.p1.valid &
  exists k : line_t do
    k != s.p2.line &
    (s.l1m[k].state = MSend |
     exists e : entry_t do s.snp[e].valid & s.snp[e].update & s.snp[e].line = k endexists)
  endexists;

cover "dirty L1 data answered beat by beat"
  FabBudget = 0 |
  s.rsp_beat.valid & s.snp[s.rsp_beat.idx].dirty;

cover "snoop of a held line decided with its granted fill queued"
  FabBudget = 0 | HoldPutAcks |
  exists e : entry_t do
    s.snp[e].valid & s.snp[e].decided & s.snp[e].fill & !s.snp[e].nack
  endexists;

cover "Nack leaves a granted fill with a transactional store"
  NumTx = 0 | FabBudget = 0 | HoldPutAcks |
  exists e : entry_t do
    s.snp[e].valid & s.snp[e].decided & s.snp[e].fill & s.snp[e].nack & s.snp[e].fill_w
  endexists;

cover "forward answered with L2 data before its act"
  FabBudget < 2 |
  exists e : entry_t do
    s.snp[e].valid & s.snp[e].answer & s.snp[e].answer_data & !s.snp[e].act_done &
    s.snp[e].l1_hit
  endexists;

-- =============================================================================
-- Room for fills
-- =============================================================================

invariant "the writeback register never waits for a PutAck"
  s.wbr.busy -> !s.wbe.valid;

invariant "a pinned free way belongs to a claimed request of its line"
  forall w : way_t do
    pinned_free(s.way[w]) -> (s.l2m[s.way[w].line].valid & s.l2m[s.way[w].line].claim)
  endforall;

-- A held PutAck must be released, which needs every request that has left on
-- REQ to finish
liveness "no fill or CompAck waits for a held PutAck"
  !(s.wbe.valid & s.wbe.held);

cover "fill takes the way pinned by its request"
  L2Ways < 2 |
  s.p2.valid & s.p2.op = OpFill & s.l2m[s.p2.line].claim & s.l2m[s.p2.line].dat = DatData;

cover "request without room waits before REQ"
  s.p2.valid & s.p2.op = OpReq & !s.l2m[s.p2.line].valid &
  !(s.p2.hit & !s.way[s.p2.way].kept &
    (s.l1m[s.p2.line].req = ReqGetS | owned(s.way[s.p2.way].state))) &
  !(s.l1m[s.p2.line].tx & !tx_live(s, s.l1m[s.p2.line].epoch)) &
  room(s, s.p2, s.l1m[s.p2.line].req != ReqGetS) = RoomNone;

cover "ownership request dropped without room"
  !OwnRequests |
  s.p2.valid & s.p2.op = OpOwn & !s.l2m[s.p2.line].valid &
  !(s.p2.hit & !s.way[s.p2.way].kept & owned(s.way[s.p2.way].state)) &
  room(s, s.p2, true) = RoomNone;

cover "owned victim written back with the reserved entry"
  NumLines <= L2Sets * L2Ways |
  s.p2.valid & s.p2.op = OpFill & !s.p2.hit & s.p2.vkind = VictimClean &
  s.l2m[s.p2.line].dat = DatData & owned(s.way[s.p2.vway].state);

cover "fill of another line pending while a PutAck is held"
  NumLines <= L2Sets * L2Ways | !HoldPutAcks |
  s.wbe.valid & s.wbe.held &
  exists l : line_t do l != s.wbe.line & s.l2m[l].valid endexists;
