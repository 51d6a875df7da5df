-- =============================================================================
-- protocol.m : directory MESI with Nacks and chain levels, message level
-- =============================================================================

-- =============================================================================
-- Constants
-- =============================================================================

const
  NumCores   : 3;
  NumLines   : 2;
  LevelMax   : 3;     -- reduced level width
  LevelInit  : 2;     -- staller levels 2..3, stalled levels 0..1
  NumValues  : 3;     -- data values modulo 3
  QueueDepth : 3;     -- per channel per core
  TxAccesses : 2;     -- accesses per transaction
  NumTxCores : 2;     -- cores below this run transactions, the others non-transactional stores
  Evictions  : true;  -- voluntary PutM/PutE of idle E and M lines
  Signature  : false; -- read-set signature and keep-sharer Puts
  PlainLoads : false; -- transactions also make non-transactional loads

-- =============================================================================
-- Types
-- =============================================================================

type
  core_t  : 0..NumCores-1;
  line_t  : 0..NumLines-1;
  value_t : 0..NumValues-1;
  level_v : 0..LevelMax;

  level_t : record
    valid : boolean;
    value : level_v;
  end;

  msg_e : enum {
    GetS, GetX, Upgrade, PutM, PutE,
    FwdGetS, FwdGetX, Inv,
    Ack, AckData, Nack, CompAck,
    Data, Grant, PutAck
  };

  msg_t : record
    kind  : msg_e;
    line  : line_t;
    core  : core_t;      -- sender; requester on SNP; Nacker on a relayed Nack
    level : level_t;
    tx    : boolean;     -- keep-sharer on PutM and PutE
    value : value_t;
    excl  : boolean;     -- Data grants E
    txid  : 0..3;        -- ghost: transaction instance of a Nacker
  end;

  queue_t : record
    count : 0..QueueDepth;
    slot  : array [0..QueueDepth-1] of msg_t;
  end;

  state_e : enum { StI, StS, StE, StM, StT };   -- StT: Inv met a pending Upgrade

  cline_t : record
    state     : state_e;
    committed : value_t;
    spec      : value_t;
    rset      : boolean;
    wset      : boolean;
    wb        : boolean;     -- writeback waiting for PutAck
    wb_value  : value_t;
  end;

  req_e : enum { ReqNone, ReqGetS, ReqGetX, ReqUpgrade };

  role_e : enum { RoleTx, RoleNtx };

  core_rec_t : record
    role        : role_e;
    lines       : array [line_t] of cline_t;
    busy        : boolean;   -- one access at a time
    busy_line   : line_t;
    busy_store  : boolean;
    busy_tx     : boolean;
    pending     : req_e;     -- request in flight for busy_line
    retry       : boolean;   -- Nacked, waiting to resend
    done        : boolean;   -- budget used
    active      : boolean;
    level       : level_t;
    stalled     : boolean;
    stall_level : level_t;
    nacker      : core_t;    -- wait-for edge while stalled
    nacker_txid : 0..3;
    txid        : 0..3;      -- ghost: transaction instance
    acc_left    : 0..TxAccesses;
    sig         : array [line_t] of boolean;   -- lines that hit the signature
    read        : array [line_t] of boolean;   -- ghost: read set of the transaction
  end;

  home_line_t : record
    memory  : value_t;
    owner_v : boolean;
    owner   : core_t;
    sharers : array [core_t] of boolean;
    busy    : boolean;
    req     : msg_t;
    waiting : array [core_t] of boolean;
    nacked  : boolean;
    best    : msg_t;
    data_v  : boolean;
    data    : value_t;
    compack : boolean;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  core       : array [core_t] of core_rec_t;
  home       : array [line_t] of home_line_t;
  req_q      : array [core_t] of queue_t;
  snp_q      : array [core_t] of queue_t;
  rsp_q      : array [core_t] of queue_t;
  dat_q      : array [core_t] of queue_t;
  golden     : array [line_t] of value_t;
  chain      : boolean;
  sig_shared : boolean;   -- the two lines share their signature bits

-- =============================================================================
-- Helpers
-- =============================================================================

-- Rank (level, -core): true when a ranks below b
function rank_below(a_level : level_t; a : core_t; b_level : level_t; b : core_t) : boolean;
begin
  if a_level.valid != b_level.valid then return b_level.valid; endif;
  if a_level.valid & a_level.value != b_level.value then return a_level.value < b_level.value; endif;
  return a > b;
end;

procedure push(var q : queue_t; m : msg_t);
begin
  if q.count = QueueDepth then error "channel overflow"; endif;
  q.slot[q.count] := m;
  q.count := q.count + 1;
end;

procedure pop(var q : queue_t);
begin
  for i : 0..QueueDepth-2 do q.slot[i] := q.slot[i+1]; endfor;
  undefine q.slot[QueueDepth-1];
  q.count := q.count - 1;
end;

function make_msg(kind : msg_e; line : line_t; c : core_t) : msg_t;
var m : msg_t;
begin
  undefine m;
  m.kind := kind;
  m.line := line;
  m.core := c;
  m.level.valid := false;
  m.level.value := 0;
  m.tx := false;
  m.value := 0;
  m.excl := false;
  m.txid := 0;
  return m;
end;

function no_level() : level_t;
var l : level_t;
begin
  l.valid := false;
  l.value := 0;
  return l;
end;

-- A line leaves with R set. With shared bits, the insert sets the bits of both lines
procedure insert(c : core_t; l : line_t);
begin
  for k : line_t do
    if k = l | sig_shared then core[c].sig[k] := true; endif;
  endfor;
end;

-- Transaction end: abort discards W data, both clear set bits and the level
procedure end_tx(c : core_t; commit : boolean);
begin
  for l : line_t do
    if core[c].lines[l].wset then
      if commit then
        core[c].lines[l].committed := core[c].lines[l].spec;
        golden[l] := core[c].lines[l].spec;
      endif;
      undefine core[c].lines[l].spec;
    endif;
    core[c].lines[l].rset := false;
    core[c].lines[l].wset := false;
    core[c].sig[l] := false;
    core[c].read[l] := false;
  endfor;
  core[c].active := false;
  core[c].level := no_level();
  core[c].stalled := false;
  undefine core[c].stall_level;
  undefine core[c].nacker;
  undefine core[c].nacker_txid;
  core[c].done := true;
  -- a Nacked access of an ended transaction is not retried
  if core[c].busy & core[c].busy_tx & core[c].pending = ReqNone then
    core[c].busy := false;
    core[c].retry := false;
    undefine core[c].busy_line;
    undefine core[c].busy_store;
    undefine core[c].busy_tx;
  endif;
end;

-- Access completes once the line has enough permission
procedure perform(c : core_t; l : line_t);
begin
  if core[c].busy_tx & !core[c].active then
    -- ended transaction: nothing recorded
  elsif core[c].busy_store then
    if core[c].busy_tx then
      if !core[c].lines[l].wset then
        core[c].lines[l].spec := core[c].lines[l].committed;
      endif;
      core[c].lines[l].spec := (core[c].lines[l].spec + 1) % NumValues;
      core[c].lines[l].wset := true;
    else
      core[c].lines[l].committed := (core[c].lines[l].committed + 1) % NumValues;
      golden[l] := core[c].lines[l].committed;
    endif;
    core[c].lines[l].state := StM;
  else
    if core[c].busy_tx then
      core[c].lines[l].rset := true;
      core[c].read[l] := true;
    endif;
  endif;
  if core[c].role = RoleNtx then core[c].done := true; endif;
  core[c].busy := false;
  core[c].retry := false;
  undefine core[c].busy_line;
  undefine core[c].busy_store;
  undefine core[c].busy_tx;
  if core[c].stalled then
    core[c].stalled := false;
    undefine core[c].stall_level;
    undefine core[c].nacker;
    undefine core[c].nacker_txid;
  endif;
end;

procedure send_request(c : core_t);
var m : msg_t; l : line_t;
begin
  l := core[c].busy_line;
  if !core[c].busy_store then
    m := make_msg(GetS, l, c);
    core[c].pending := ReqGetS;
  elsif core[c].lines[l].state = StS then
    m := make_msg(Upgrade, l, c);
    core[c].pending := ReqUpgrade;
  else
    m := make_msg(GetX, l, c);
    core[c].pending := ReqGetX;
  endif;
  m.tx := core[c].busy_tx;
  if chain & core[c].busy_tx then m.level := core[c].level; endif;
  push(req_q[c], m);
  core[c].retry := false;
end;

-- =============================================================================
-- Start state
-- =============================================================================

procedure initialize();
begin
  undefine core; undefine home;
  undefine req_q; undefine snp_q; undefine rsp_q; undefine dat_q;
  for l : line_t do
    golden[l] := 0;
    home[l].memory := 0;
    home[l].owner_v := false;
    home[l].busy := false;
    home[l].nacked := false;
    home[l].data_v := false;
    home[l].compack := false;
    for k : core_t do home[l].sharers[k] := false; home[l].waiting[k] := false; endfor;
  endfor;
  for c : core_t do
    req_q[c].count := 0; snp_q[c].count := 0; rsp_q[c].count := 0; dat_q[c].count := 0;
    core[c].role := (c < NumTxCores) ? RoleTx : RoleNtx;
    for l : line_t do
      core[c].lines[l].state := StI;
      core[c].lines[l].committed := 0;
      core[c].lines[l].rset := false;
      core[c].lines[l].wset := false;
      core[c].lines[l].wb := false;
      core[c].sig[l] := false;
      core[c].read[l] := false;
    endfor;
    core[c].busy := false;
    core[c].pending := ReqNone;
    core[c].retry := false;
    core[c].done := false;
    core[c].active := false;
    core[c].level := no_level();
    core[c].stalled := false;
    core[c].txid := 0;
    core[c].acc_left := 0;
  endfor;
end;

ruleset policy : boolean; shared_bits : boolean do
startstate "start"
  initialize();
  chain := policy;
  sig_shared := Signature & shared_bits;
endstartstate;
endruleset;

-- =============================================================================
-- Core actions
-- =============================================================================

ruleset c : core_t do

  rule "begin"
    core[c].role = RoleTx & !core[c].done & !core[c].active & !core[c].busy
  ==>
    core[c].active := true;
    core[c].txid := (core[c].txid + 1) % 4;
    core[c].level := no_level();
    core[c].acc_left := TxAccesses;
  endrule;

  ruleset l : line_t; store : boolean; plain : boolean do
    rule "access"
      !core[c].busy & !core[c].done & !core[c].lines[l].wb &
      ((core[c].role = RoleTx & core[c].active & core[c].acc_left > 0 &
        (!plain | (PlainLoads & !store & core[c].sig[l] & core[c].lines[l].state = StI))) |
       (core[c].role = RoleNtx & store & !plain))
    ==>
      core[c].busy := true;
      core[c].busy_line := l;
      core[c].busy_store := store;
      core[c].busy_tx := core[c].role = RoleTx & !plain;
      if core[c].role = RoleTx then core[c].acc_left := core[c].acc_left - 1; endif;
      if (store & (core[c].lines[l].state = StE | core[c].lines[l].state = StM)) |
         (!store & core[c].lines[l].state != StI & core[c].lines[l].state != StT) then
        perform(c, l);
      else
        send_request(c);
      endif;
    endrule;
  endruleset;

  rule "commit"
    core[c].active & !core[c].busy
  ==>
    end_tx(c, true);
  endrule;

  rule "retry"
    core[c].busy & core[c].retry & core[c].pending = ReqNone & req_q[c].count < QueueDepth
  ==>
    send_request(c);
  endrule;

  -- Without the signature only idle E and M lines leave. With it, only lines
  -- that leave into the signature or hit it, an S line silently.
  ruleset l : line_t do
    rule "evict"
      Evictions & !core[c].lines[l].wset & !(core[c].busy & core[c].busy_line = l) &
      ((core[c].lines[l].state = StE | core[c].lines[l].state = StM) &
       req_q[c].count < QueueDepth &
       (Signature & (core[c].lines[l].rset | core[c].sig[l]) | !Signature & !core[c].lines[l].rset) |
       Signature & core[c].lines[l].state = StS & core[c].lines[l].rset)
    ==>
    var m : msg_t;
    begin
      if core[c].lines[l].state = StS then
        insert(c, l);
      else
        m := make_msg((core[c].lines[l].state = StM) ? PutM : PutE, l, c);
        m.value := core[c].lines[l].committed;
        m.tx := core[c].lines[l].rset | core[c].sig[l];
        if core[c].lines[l].rset then insert(c, l); endif;
        push(req_q[c], m);
        core[c].lines[l].wb := true;
        core[c].lines[l].wb_value := core[c].lines[l].committed;
      endif;
      core[c].lines[l].state := StI;
      core[c].lines[l].rset := false;
      undefine core[c].lines[l].committed;
    endrule;
  endruleset;

endruleset;

-- =============================================================================
-- Home node
-- =============================================================================

procedure home_grant(l : line_t);
var m : msg_t; r : core_t;
begin
  r := home[l].req.core;
  if home[l].req.kind = GetS then
    m := make_msg(Data, l, r);
    m.value := home[l].memory;
    m.excl := true;
    for k : core_t do
      if home[l].sharers[k] & k != r then m.excl := false; endif;
    endfor;
    if m.excl then
      home[l].owner_v := true;
      home[l].owner := r;
      for k : core_t do home[l].sharers[k] := false; endfor;
    else
      home[l].sharers[r] := true;
    endif;
  elsif home[l].req.kind = Upgrade & home[l].sharers[r] then
    m := make_msg(Grant, l, r);
    home[l].owner_v := true;
    home[l].owner := r;
    for k : core_t do home[l].sharers[k] := false; endfor;
  else
    m := make_msg(Data, l, r);
    m.value := home[l].memory;
    m.excl := true;
    home[l].owner_v := true;
    home[l].owner := r;
    for k : core_t do home[l].sharers[k] := false; endfor;
  endif;
  push(dat_q[r], m);
  home[l].compack := true;
end;

ruleset c : core_t do

  rule "home request"
    req_q[c].count > 0 & !home[req_q[c].slot[0].line].busy & dat_q[c].count < QueueDepth
  ==>
  var m : msg_t; f : msg_t; l : line_t; others : boolean;
  begin
    m := req_q[c].slot[0];
    l := m.line;
    pop(req_q[c]);
    if m.kind = PutM | m.kind = PutE then
      if home[l].owner_v & home[l].owner = c then
        if m.kind = PutM then home[l].memory := m.value; endif;
        home[l].owner_v := false;
        undefine home[l].owner;
        if m.tx then home[l].sharers[c] := true; endif;
      endif;
      push(dat_q[c], make_msg(PutAck, l, c));
    else
      home[l].busy := true;
      home[l].req := m;
      home[l].nacked := false;
      home[l].data_v := false;
      if home[l].owner_v then
        if home[l].owner = c then error "request from the owner"; endif;
        f := m;
        f.kind := (m.kind = GetS) ? FwdGetS : FwdGetX;
        push(snp_q[home[l].owner], f);
        home[l].waiting[home[l].owner] := true;
      elsif m.kind = GetS then
        home_grant(l);
      else
        others := false;
        for k : core_t do
          if home[l].sharers[k] & k != c then
            f := m;
            f.kind := Inv;
            push(snp_q[k], f);
            home[l].waiting[k] := true;
            others := true;
          endif;
        endfor;
        if !others then home_grant(l); endif;
      endif;
    endif;
  endrule;

  rule "home answer"
    rsp_q[c].count > 0
  ==>
  var m : msg_t; l : line_t; pending : boolean; relay : msg_t; r : core_t;
  begin
    m := rsp_q[c].slot[0];
    l := m.line;
    pop(rsp_q[c]);
    if m.kind = CompAck then
      if !home[l].compack | home[l].req.core != c then error "unexpected CompAck"; endif;
      home[l].compack := false;
      home[l].busy := false;
      undefine home[l].req;
    else
      if !home[l].busy | !home[l].waiting[c] then error "unexpected snoop answer"; endif;
      home[l].waiting[c] := false;
      if m.kind = AckData then
        home[l].memory := m.value;
        home[l].data_v := true;
      elsif m.kind = Nack then
        if !home[l].nacked | rank_below(m.level, c, home[l].best.level, home[l].best.core) then
          home[l].best := m;
        endif;
        home[l].nacked := true;
      endif;
      pending := false;
      for k : core_t do
        if home[l].waiting[k] then pending := true; endif;
      endfor;
      if !pending then
        r := home[l].req.core;
        if home[l].nacked then
          -- relay the lowest-ranked Nack, sharers and owner unchanged
          relay := home[l].best;
          relay.line := l;
          push(dat_q[r], relay);
          home[l].busy := false;
          undefine home[l].req;
          undefine home[l].best;
          home[l].nacked := false;
          home[l].data_v := false;
        else
          if home[l].owner_v then
            if !home[l].data_v then error "owner answered without data"; endif;
            if home[l].req.kind = GetS then
              home[l].sharers[home[l].owner] := true;
            endif;
            home[l].owner_v := false;
            undefine home[l].owner;
          endif;
          home[l].data_v := false;
          home_grant(l);
        endif;
      endif;
    endif;
  endrule;

endruleset;

-- =============================================================================
-- Core side: snoops and data
-- =============================================================================

ruleset k : core_t do

  rule "snoop"
    snp_q[k].count > 0 & rsp_q[k].count < QueueDepth
  ==>
  var m : msg_t; a : msg_t; l : line_t; j : core_t; conflict : boolean;
      lose : boolean; nack : boolean; st : state_e;
  begin
    m := snp_q[k].slot[0];
    l := m.line;
    j := m.core;
    pop(snp_q[k]);
    conflict := core[k].active &
                (((m.kind = Inv | m.kind = FwdGetX) &
                  (core[k].lines[l].rset | core[k].lines[l].wset | core[k].sig[l])) |
                 (m.kind = FwdGetS & core[k].lines[l].wset));
    lose := false;
    nack := false;
    if conflict then
      if !m.tx | !chain then
        lose := true;
      elsif !core[k].level.valid & !m.level.valid then
        -- case 1
        if k < j then core[k].level.valid := true; core[k].level.value := LevelInit; nack := true;
        else lose := true; endif;
      elsif core[k].level.valid & !m.level.valid then
        -- cases 2 and 3
        nack := true;
      elsif !core[k].level.valid & m.level.valid then
        -- case 3b
        lose := true;
      elsif core[k].level.value = m.level.value then
        if k < j then
          -- case 4 raises a staller's level unless stalled; case 5 keeps it
          if core[k].level.value >= LevelInit & !core[k].stalled & core[k].level.value < LevelMax then
            core[k].level.value := core[k].level.value + 1;
          endif;
          nack := true;
        else
          lose := true;
        endif;
      else
        -- case 6
        if core[k].level.value > m.level.value then nack := true; else lose := true; endif;
      endif;
    endif;

    if lose then end_tx(k, false); endif;

    if nack then
      a := make_msg(Nack, l, k);
      a.level := core[k].level;
      a.txid := core[k].txid;
      push(rsp_q[k], a);
    else
      st := core[k].lines[l].state;
      if m.kind = Inv then
        if st = StS then
          if core[k].busy & core[k].busy_line = l & core[k].pending = ReqUpgrade then
            core[k].lines[l].state := StT;
          else
            core[k].lines[l].state := StI;
            undefine core[k].lines[l].committed;
          endif;
        elsif st = StE | st = StM then
          error "Inv to an owner";
        endif;
        core[k].lines[l].rset := false;
        push(rsp_q[k], make_msg(Ack, l, k));
      else
        a := make_msg(AckData, l, k);
        if st = StE | st = StM then
          a.value := core[k].lines[l].committed;
          if m.kind = FwdGetS then
            core[k].lines[l].state := StS;
          else
            core[k].lines[l].state := StI;
            core[k].lines[l].rset := false;
            undefine core[k].lines[l].committed;
          endif;
        elsif core[k].lines[l].wb then
          a.value := core[k].lines[l].wb_value;
        else
          error "forward to a core that holds no copy";
        endif;
        push(rsp_q[k], a);
      endif;
    endif;
  endrule;

  rule "data"
    dat_q[k].count > 0 & rsp_q[k].count < QueueDepth
  ==>
  var m : msg_t; l : line_t; new_level : 0..LevelMax; limit : 0..LevelMax; lose : boolean;
  begin
    m := dat_q[k].slot[0];
    l := m.line;
    pop(dat_q[k]);
    if m.kind = PutAck then
      if !core[k].lines[l].wb then error "unexpected PutAck"; endif;
      core[k].lines[l].wb := false;
      undefine core[k].lines[l].wb_value;
    else
      if !core[k].busy | core[k].busy_line != l | core[k].pending = ReqNone then
        error "unexpected answer";
      endif;
      if m.kind = Data | m.kind = Grant then
        if m.kind = Grant then
          if core[k].pending != ReqUpgrade then error "Grant without Upgrade"; endif;
          if core[k].lines[l].state != StS & core[k].lines[l].state != StT then
            error "Grant without a kept copy";
          endif;
          if core[k].lines[l].committed != golden[l] then error "Grant of stale data"; endif;
          core[k].lines[l].state := StE;
        else
          core[k].lines[l].state := m.excl ? StE : StS;
          core[k].lines[l].committed := m.value;
        endif;
        core[k].pending := ReqNone;
        push(rsp_q[k], make_msg(CompAck, l, k));
        if core[k].busy_tx & !core[k].active then
          core[k].busy := false;
          core[k].retry := false;
          undefine core[k].busy_line;
          undefine core[k].busy_store;
          undefine core[k].busy_tx;
        else
          perform(k, l);
        endif;
      elsif m.kind = Nack then
        core[k].pending := ReqNone;
        if core[k].lines[l].state = StT then
          core[k].lines[l].state := StI;
          undefine core[k].lines[l].committed;
        endif;
        if !core[k].busy_tx then error "Nack to a non-transactional request"; endif;
        if !chain then error "Nack under requester-wins"; endif;
        if !core[k].active then
          core[k].busy := false;
          core[k].retry := false;
          undefine core[k].busy_line;
          undefine core[k].busy_store;
          undefine core[k].busy_tx;
        else
          lose := false;
          if !m.level.valid then error "Nack without a level"; endif;
          if !core[k].level.valid then
            limit := (m.level.value < LevelInit) ? m.level.value : LevelInit;
            if limit = 0 then
              lose := true;
            else
              core[k].level.valid := true;
              core[k].level.value := limit - 1;
            endif;
          elsif core[k].level.value = m.level.value & core[k].level.value < LevelInit then
            lose := true;
          elsif !rank_below(core[k].level, k, m.level, m.core) then
            lose := true;
          endif;
          if lose then
            end_tx(k, false);
          else
            core[k].stalled := true;
            core[k].stall_level := core[k].level;
            core[k].nacker := m.core;
            core[k].nacker_txid := m.txid;
            core[k].retry := true;
          endif;
        endif;
      else
        error "unexpected message on DAT";
      endif;
    endif;
  endrule;

endruleset;

-- =============================================================================
-- Completion: start over, so only a stuck state counts as deadlock
-- =============================================================================

rule "finished"
  forall c : core_t do
    core[c].done & !core[c].busy & req_q[c].count = 0 & snp_q[c].count = 0 &
    rsp_q[c].count = 0 & dat_q[c].count = 0 &
    forall l : line_t do !core[c].lines[l].wb endforall
  endforall &
  forall l : line_t do !home[l].busy endforall
==>
  initialize();
endrule;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "single writer"
  forall l : line_t do
    forall a : core_t do
      (core[a].lines[l].state = StE | core[a].lines[l].state = StM) ->
      forall b : core_t do
        a != b -> (core[b].lines[l].state = StI | core[b].lines[l].state = StT)
      endforall
    endforall
  endforall;

invariant "readable copies hold the last committed value"
  forall c : core_t do
    forall l : line_t do
      (core[c].lines[l].state = StS | core[c].lines[l].state = StE | core[c].lines[l].state = StM) ->
      core[c].lines[l].committed = golden[l]
    endforall
  endforall;

invariant "write-set lines are exclusive"
  forall c : core_t do
    forall l : line_t do
      core[c].lines[l].wset -> (core[c].active & core[c].lines[l].state = StM)
    endforall
  endforall;

invariant "every wait-for edge points to a higher rank"
  forall c : core_t do
    (core[c].stalled & core[core[c].nacker].active &
     core[core[c].nacker].txid = core[c].nacker_txid) ->
      rank_below(core[c].level, c, core[core[c].nacker].level, core[c].nacker)
  endforall;

invariant "a Put of the listed owner carries the last committed value"
  forall c : core_t do
    forall l : line_t do
      (core[c].lines[l].wb & home[l].owner_v & home[l].owner = c) ->
      core[c].lines[l].wb_value = golden[l]
    endforall
  endforall;

-- Races of a snoop with a Put that waits for its PutAck. A cover that is not
-- hit is an error; a configuration without evictions has no writebacks.
cover "forward meets a writeback"
  !Evictions |
  exists c : core_t do
    snp_q[c].count > 0 & snp_q[c].slot[0].kind != Inv &
    core[c].lines[snp_q[c].slot[0].line].wb
  endexists;

cover "Inv meets a writeback"
  !Evictions |
  exists c : core_t do
    snp_q[c].count > 0 & snp_q[c].slot[0].kind = Inv &
    core[c].lines[snp_q[c].slot[0].line].wb
  endexists;

cover "Put served after its owner answered a forward"
  !Evictions |
  exists c : core_t do
    req_q[c].count > 0 &
    (req_q[c].slot[0].kind = PutM | req_q[c].slot[0].kind = PutE) &
    !home[req_q[c].slot[0].line].busy &
    !(home[req_q[c].slot[0].line].owner_v & home[req_q[c].slot[0].line].owner = c)
  endexists;

invariant "a stalled level never changes"
  forall c : core_t do
    core[c].stalled -> (core[c].level.valid & core[c].level.value = core[c].stall_level.value)
  endforall;

-- =============================================================================
-- Read-set signature
-- =============================================================================

invariant "a line of an active read set is writable in no other core"
  forall c : core_t do
    forall l : line_t do
      (core[c].active & core[c].read[l]) ->
      forall k : core_t do
        k != c -> (core[k].lines[l].state != StE & core[k].lines[l].state != StM)
      endforall
    endforall
  endforall;

invariant "an active read-set line is held with R or hits the signature"
  forall c : core_t do
    forall l : line_t do
      (core[c].active & core[c].read[l]) -> (core[c].lines[l].rset | core[c].sig[l])
    endforall
  endforall;

invariant "the signature is empty outside a transaction"
  forall c : core_t do
    forall l : line_t do
      core[c].sig[l] -> core[c].active
    endforall
  endforall;

cover "Inv of a read-set line that has left its core"
  !Signature |
  exists c : core_t do
    snp_q[c].count > 0 & snp_q[c].slot[0].kind = Inv & core[c].active &
    core[c].read[snp_q[c].slot[0].line] &
    core[c].lines[snp_q[c].slot[0].line].state = StI &
    !core[c].lines[snp_q[c].slot[0].line].wb
  endexists;

cover "FwdGetS meets a keep-sharer writeback"
  !Signature |
  exists c : core_t do
    snp_q[c].count > 0 & snp_q[c].slot[0].kind = FwdGetS &
    core[c].lines[snp_q[c].slot[0].line].wb & core[c].sig[snp_q[c].slot[0].line]
  endexists;

cover "FwdGetX meets a keep-sharer writeback"
  !Signature |
  exists c : core_t do
    snp_q[c].count > 0 & snp_q[c].slot[0].kind = FwdGetX &
    core[c].lines[snp_q[c].slot[0].line].wb & core[c].sig[snp_q[c].slot[0].line]
  endexists;

cover "Inv meets a keep-sharer writeback"
  !Signature |
  exists c : core_t do
    snp_q[c].count > 0 & snp_q[c].slot[0].kind = Inv &
    core[c].lines[snp_q[c].slot[0].line].wb & core[c].sig[snp_q[c].slot[0].line]
  endexists;

cover "keep-sharer Put served for its owner"
  !Signature |
  exists c : core_t do
    req_q[c].count > 0 &
    (req_q[c].slot[0].kind = PutM | req_q[c].slot[0].kind = PutE) & req_q[c].slot[0].tx &
    !home[req_q[c].slot[0].line].busy &
    home[req_q[c].slot[0].line].owner_v & home[req_q[c].slot[0].line].owner = c
  endexists;

cover "keep-sharer Put served after its owner answered a forward"
  !Signature |
  exists c : core_t do
    req_q[c].count > 0 &
    (req_q[c].slot[0].kind = PutM | req_q[c].slot[0].kind = PutE) & req_q[c].slot[0].tx &
    !home[req_q[c].slot[0].line].busy &
    !(home[req_q[c].slot[0].line].owner_v & home[req_q[c].slot[0].line].owner = c)
  endexists;

cover "signature line fetched again in E without R"
  !Signature | !PlainLoads |
  exists c : core_t do
    exists l : line_t do
      core[c].active & core[c].sig[l] & core[c].lines[l].state = StE & !core[c].lines[l].rset
    endexists
  endexists;

cover "snoop of a line that only a false positive of the signature holds"
  !Signature |
  exists c : core_t do
    snp_q[c].count > 0 & snp_q[c].slot[0].kind != FwdGetS & core[c].active &
    core[c].sig[snp_q[c].slot[0].line] & !core[c].read[snp_q[c].slot[0].line]
  endexists;

cover "non-transactional write meets a line in the signature"
  !Signature | NumTxCores = NumCores |
  exists c : core_t do
    snp_q[c].count > 0 & snp_q[c].slot[0].kind != FwdGetS & !snp_q[c].slot[0].tx &
    core[c].active & core[c].sig[snp_q[c].slot[0].line] &
    !core[c].lines[snp_q[c].slot[0].line].rset
  endexists;

invariant "the home lists an owner or sharers, never both"
  forall l : line_t do
    home[l].owner_v -> forall k : core_t do !home[l].sharers[k] endforall
  endforall;
