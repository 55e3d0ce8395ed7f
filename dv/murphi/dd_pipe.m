-- =============================================================================
-- dd_pipe.m : duplicate-discard decision pipeline, cycle by cycle
-- =============================================================================

-- One rule is one clock cycle, with the stages of the RTL: request register
-- (R+1), arbitration and RAM read (R+2 to R+4), read bypass, match, decide,
-- update and write. The table takes an access at most every second cycle,
-- port A first, and a sweep only when no request is waiting or registered,
-- so a request waits at most two cycles. The read bypass takes the write of
-- the read's own cycle (the log) and the write in flight; the match stage
-- takes the write in flight; the decide stage takes the write of the access
-- ahead and judges the written entry at its own table time. The update
-- stage takes no bypass.
-- The table is the smallest where every request collides: one way in each
-- bank and one stash entry for four nodes, so it can also be full. The
-- record is a counter, so a lost or doubled update shows in the next
-- verdict. A golden table takes every access in decision order with its own
-- table time and predicts each verdict, which must come exactly LAT cycles
-- after its request.

const
  NODE_N  : 4;    -- source MACs, symmetric
  RAM_N   : 2;    -- RAM ways: one set of one way in each bank
  ENTRY_N : 3;    -- the RAM ways, then the stash entry
  STASH   : 2;
  TIME_N  : 3;    -- millisecond stamp modulus
  TICK_N  : 1;    -- ticks in one run
  FORGET  : 0;    -- live while age <= FORGET
  CNT_N   : 2;    -- a lost or doubled update flips the parity
  LAT     : 9;    -- request to verdict
  LAG_MAX : 2;    -- cycles a request may wait for the table

type
  mac_t   : scalarset(NODE_N);
  entry_t : 0..ENTRY_N-1;
  ram_t   : 0..RAM_N-1;
  time_t  : 0..TIME_N-1;
  cnt_t   : 0..CNT_N-1;
  port_t  : 0..1;
  mask_t  : array [entry_t] of boolean;
  kind_t  : enum { PORT, SWEEP };
  res_t   : enum { HIT, ALLOC, FULL };

  ent_t : record
    valid : boolean;
    mac   : mac_t;
    last  : time_t;
    cnt   : cnt_t;
  end;

  access_t : record
    v      : boolean;
    kind   : kind_t;
    port   : port_t;
    waited : boolean;
    mac    : mac_t;
    age    : 0..LAT;            -- cycles since the request
    ram    : array [ram_t] of ent_t;   -- read data, then the bypassed view
    -- match results
    valid  : mask_t;
    own    : mask_t;
    live   : mask_t;
    owne   : ent_t;
    now    : time_t;
  end;

  write_t : record
    v         : boolean;
    mac       : mac_t;
    fill      : mask_t;
    drop      : mask_t;
    data      : ent_t;
    now       : time_t;
  end;

var
  ram      : array [ram_t] of ent_t;
  stash    : ent_t;
  now      : time_t;
  ticks    : 0..TICK_N;

  req      : array [port_t] of access_t;   -- R+1
  pend     : array [port_t] of access_t;   -- arbitration
  busy     : boolean;                      -- an access was taken in the cycle before
  rd       : access_t;                     -- read bypass
  mt       : access_t;                     -- match
  dc       : access_t;                     -- decide
  up       : access_t;                     -- update
  wr       : write_t;                      -- write in flight
  lg       : write_t;                      -- write of the cycle before

  gold     : array [entry_t] of ent_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function age_of(last : time_t) : time_t;
begin
  return (now + TIME_N - last) % TIME_N;
end;

function age_at(t : time_t; last : time_t) : time_t;
begin
  return (t + TIME_N - last) % TIME_N;
end;

function no_entry() : ent_t;
var
  e : ent_t;
begin
  undefine e;
  e.valid := false;
  return e;
end;

function no_access() : access_t;
var
  a : access_t;
begin
  undefine a;
  a.v := false;
  return a;
end;

function no_write() : write_t;
var
  w : write_t;
begin
  undefine w;
  w.v := false;
  return w;
end;

function is_port(a : access_t) : boolean;
begin
  return a.v & a.kind = PORT;
end;

procedure age_up(var a : access_t);
begin
  if is_port(a) then
    if a.age >= LAT then error "a verdict is late"; endif;
    a.age := a.age + 1;
  endif;
end;

function stored_entry(e : entry_t) : ent_t;
begin
  if e = STASH then return stash; else return ram[e]; endif;
end;

-- a write on top of an entry view
function over(w : write_t; e : entry_t; x : ent_t) : ent_t;
var
  y : ent_t;
begin
  y := x;
  if w.v then
    if w.fill[e] then
      y := w.data;
    elsif w.drop[e] then
      y := no_entry();
    endif;
  endif;
  return y;
end;

-- golden table: one access at a time, at its own table time
procedure golden(var res : res_t; var cnt : cnt_t; a : access_t);
var
  hit  : boolean;
  e    : entry_t;
  live : boolean;
begin
  if a.kind = SWEEP then
    for i : entry_t do
      if gold[i].valid & age_at(a.now, gold[i].last) > FORGET then
        gold[i] := no_entry();
      endif;
    endfor;
    return;
  endif;

  hit := false;
  for i : entry_t do
    if gold[i].valid & gold[i].mac = a.mac & age_at(a.now, gold[i].last) <= FORGET then
      hit := true;
      e := i;
    endif;
  endfor;
  if hit then
    res := HIT;
    cnt := gold[e].cnt;
    if gold[e].cnt = 0 then gold[e].last := a.now; endif;
    gold[e].cnt := (gold[e].cnt + 1) % CNT_N;
    return;
  endif;

  -- the node's own expired entry goes
  for i : entry_t do
    if gold[i].valid & gold[i].mac = a.mac then gold[i] := no_entry(); endif;
  endfor;
  res := FULL;
  cnt := 0;
  for i : entry_t do
    live := gold[i].valid;
    if live then live := age_at(a.now, gold[i].last) <= FORGET; endif;
    if res = FULL & !live then
      res := ALLOC;
      gold[i].valid := true;
      gold[i].mac := a.mac;
      gold[i].last := a.now;
      gold[i].cnt := 0;
    endif;
  endfor;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  for b : ram_t do ram[b] := no_entry(); endfor;
  stash := no_entry();
  now := 0;
  ticks := 0;
  for p : port_t do
    req[p] := no_access();
    pend[p] := no_access();
  endfor;
  busy := false;
  rd := no_access();
  mt := no_access();
  dc := no_access();
  up := no_access();
  wr := no_write();
  lg := no_write();
  for i : entry_t do gold[i] := no_entry(); endfor;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

procedure cycle(req_a : access_t; req_b : access_t; sweep : boolean; tick : boolean);
var
  n_pend            : array [port_t] of access_t;
  n_rd, n_mt, n_dc  : access_t;
  n_up              : access_t;
  n_wr              : write_t;
  n_busy            : boolean;
  x                 : access_t;
  hit               : boolean;
  he                : entry_t;
  cur               : ent_t;
  res               : res_t;
  cnt, gcnt         : cnt_t;
  gres              : res_t;
  take_a, take_b    : boolean;
begin
  -- ------------------------------------------------------------- update
  -- works only on what the decide stage registered
  x := up;
  n_wr := no_write();
  if x.v then
    n_wr.v := false;
    for e : entry_t do n_wr.fill[e] := false; n_wr.drop[e] := false; endfor;
    n_wr.now := x.now;

    if x.kind = SWEEP then
      for e : entry_t do
        n_wr.drop[e] := x.valid[e] & !x.live[e];
        n_wr.v := n_wr.v | n_wr.drop[e];
      endfor;
      golden(gres, gcnt, x);
    else
      n_wr.mac := x.mac;
      hit := false;
      for e : entry_t do
        if x.own[e] & x.live[e] then
          if hit then error "two live entries hold one node"; endif;
          hit := true;
          he := e;
        endif;
      endfor;
      if hit then
        cur := x.owne;
        res := HIT;
        cnt := cur.cnt;
        n_wr.v := true;
        n_wr.fill[he] := true;
        n_wr.data := cur;
        n_wr.data.cnt := (cur.cnt + 1) % CNT_N;
        -- as in the window rules, whether a hit refreshes depends on the record
        if cur.cnt = 0 then n_wr.data.last := x.now; endif;
      else
        res := FULL;
        cnt := 0;
        for e : entry_t do
          if res = FULL & !(x.valid[e] & x.live[e]) then res := ALLOC; he := e; endif;
        endfor;
        if res = ALLOC then
          n_wr.v := true;
          n_wr.fill[he] := true;
          for e : entry_t do n_wr.drop[e] := x.own[e] & e != he; endfor;
          n_wr.data.valid := true;
          n_wr.data.mac := x.mac;
          n_wr.data.last := x.now;
          n_wr.data.cnt := 0;
        endif;
      endif;

      golden(gres, gcnt, x);
      if res != gres then error "verdict differs from the golden table"; endif;
      if res = HIT & cnt != gcnt then error "record differs from the golden table"; endif;
      -- this is cycle R + x.age + 1; the verdict is registered at its end and
      -- held in a line of LAG_MAX + 1 stages until R + LAT
      if x.age + 2 > LAT | LAT - (x.age + 2) > LAG_MAX then
        error "latency is not fixed";
      endif;
    endif;
    if !n_wr.v then n_wr := no_write(); endif;
  endif;

  -- ------------------------------------------------------------- decide
  -- the write of the access ahead, then the hit entry
  x := dc;
  if x.v then
    for e : entry_t do
      if wr.v then
        if wr.fill[e] then
          x.valid[e] := true;
          x.own[e] := false;
          if x.kind = PORT then x.own[e] := (wr.mac = x.mac); endif;
          x.live[e] := age_at(x.now, wr.data.last) <= FORGET;
          if x.own[e] & x.live[e] then x.owne := wr.data; endif;
        elsif wr.drop[e] then
          x.valid[e] := false;
          x.own[e] := false;
          x.live[e] := false;
        endif;
      endif;
    endfor;
  endif;
  age_up(x);
  n_up := x;

  -- -------------------------------------------------------------- match
  x := mt;
  if x.v then
    for e : entry_t do
      if e = STASH then
        cur := over(wr, e, stash);
      else
        cur := over(wr, e, x.ram[e]);
      endif;
      x.valid[e] := cur.valid;
      x.own[e] := false;
      x.live[e] := false;
      if cur.valid then
        if x.kind = PORT then x.own[e] := (cur.mac = x.mac); endif;
        x.live[e] := age_of(cur.last) <= FORGET;
        if x.own[e] then x.owne := cur; endif;
      endif;
    endfor;
    x.now := now;
    undefine x.ram;
  endif;
  age_up(x);
  n_dc := x;

  -- -------------------------------------------------------- read bypass
  x := rd;
  if x.v then
    for b : ram_t do
      x.ram[b] := over(wr, b, over(lg, b, x.ram[b]));
    endfor;
  endif;
  age_up(x);
  n_mt := x;

  -- --------------------------------------------------- arbitration, read
  n_pend := pend;
  take_a := pend[0].v & !busy;
  take_b := pend[1].v & !busy & !take_a;
  if take_a then
    n_rd := pend[0];
    n_pend[0] := no_access();
  elsif take_b then
    n_rd := pend[1];
    n_pend[1] := no_access();
  elsif sweep & !busy & !pend[0].v & !pend[1].v & !req[0].v & !req[1].v then
    n_rd := no_access();
    n_rd.v := true;
    n_rd.kind := SWEEP;
  else
    n_rd := no_access();
  endif;
  n_busy := n_rd.v;
  if n_rd.v then
    for b : ram_t do n_rd.ram[b] := ram[b]; endfor;
  endif;
  age_up(n_rd);
  for p : port_t do age_up(n_pend[p]); endfor;

  -- ------------------------------------------------------- request R+1
  for p : port_t do
    if req[p].v then
      if n_pend[p].v then error "a request was lost"; endif;
      n_pend[p] := req[p];
      n_pend[p].age := n_pend[p].age + 1;
    endif;
  endfor;
  req[0] := req_a;
  req[1] := req_b;

  -- ------------------------------------------------------------- write
  if wr.v then
    for b : ram_t do ram[b] := over(wr, b, ram[b]); endfor;
    stash := over(wr, STASH, stash);
  endif;
  lg := wr;
  wr := n_wr;
  up := n_up;
  dc := n_dc;
  mt := n_mt;
  rd := n_rd;
  pend := n_pend;
  busy := n_busy;

  -- ------------------------------------------------------------- time
  if tick then
    now := (now + 1) % TIME_N;
    ticks := ticks + 1;
  endif;
end;

-- =============================================================================
-- Inputs
-- =============================================================================

-- One access per port is in flight at a time, as on the receive interface,
-- where frame ends on one port are hundreds of cycles apart. The sweep is
-- likewise one at a time. Accesses of different sources still meet in every
-- stage, including back to back.
function port_busy(p : port_t) : boolean;
begin
  return req[p].v | pend[p].v | (is_port(rd) & rd.port = p) | (is_port(mt) & mt.port = p) |
         (is_port(dc) & dc.port = p) | (is_port(up) & up.port = p);
end;

function sweep_busy() : boolean;
begin
  return (rd.v & rd.kind = SWEEP) | (mt.v & mt.kind = SWEEP) | (dc.v & dc.kind = SWEEP) |
         (up.v & up.kind = SWEEP);
end;

-- A stamp must not wrap while an expired entry is still valid: the sweep
-- visits every set long before 65.5 s.
function tick_allowed() : boolean;
begin
  if ticks = TICK_N then return false; endif;
  for b : ram_t do
    if ram[b].valid & age_of(ram[b].last) >= TIME_N - 1 then return false; endif;
  endfor;
  if stash.valid & age_of(stash.last) >= TIME_N - 1 then return false; endif;
  for i : entry_t do
    if gold[i].valid & age_of(gold[i].last) >= TIME_N - 1 then return false; endif;
  endfor;
  return true;
end;

function request(p : port_t; m : mac_t) : access_t;
var
  a : access_t;
begin
  a := no_access();
  a.v := true;
  a.kind := PORT;
  a.port := p;
  a.waited := false;
  a.mac := m;
  a.age := 0;
  return a;
end;

ruleset sw : boolean do ruleset tk : boolean do
  rule "cycle"
    (!sw | !sweep_busy()) & (!tk | tick_allowed())
  ==>
  begin
    cycle(no_access(), no_access(), sw, tk);
  end;

  ruleset ma : mac_t do
    rule "cycle, port A ends a frame"
      !port_busy(0) & (!sw | !sweep_busy()) & (!tk | tick_allowed())
    ==>
    begin
      cycle(request(0, ma), no_access(), sw, tk);
    end;

    rule "cycle, port B ends a frame"
      !port_busy(1) & (!sw | !sweep_busy()) & (!tk | tick_allowed())
    ==>
    begin
      cycle(no_access(), request(1, ma), sw, tk);
    end;

    ruleset mb : mac_t do
      rule "cycle, both ports end a frame"
        !port_busy(0) & !port_busy(1) & (!sw | !sweep_busy()) & (!tk | tick_allowed())
      ==>
      begin
        cycle(request(0, ma), request(1, mb), sw, tk);
      end;
    endruleset;
  endruleset;
endruleset endruleset;

-- =============================================================================
-- Invariants
-- =============================================================================

function idle() : boolean;
begin
  return !req[0].v & !req[1].v & !pend[0].v & !pend[1].v & !rd.v & !mt.v & !dc.v & !up.v &
         !wr.v;
end;

function live_now(x : ent_t) : boolean;
begin
  if !x.valid then return false; endif;
  return age_of(x.last) <= FORGET;
end;

function ent_valid(e : entry_t) : boolean;
var
  x : ent_t;
begin
  x := stored_entry(e);
  return x.valid;
end;

function ent_mac(e : entry_t) : mac_t;
var
  x : ent_t;
begin
  x := stored_entry(e);
  return x.mac;
end;

function ent_same(e : entry_t) : boolean;
var
  x : ent_t;
begin
  x := stored_entry(e);
  if !live_now(gold[e]) then return !live_now(x); endif;
  return live_now(x) & x.mac = gold[e].mac & x.last = gold[e].last & x.cnt = gold[e].cnt;
end;

-- when nothing is in flight, the live entries are those of the golden table
invariant "idle table equals the golden table"
  !idle() | forall e : entry_t do ent_same(e) endforall;

invariant "one valid entry per node"
  forall i : entry_t do forall j : entry_t do
    i >= j | !ent_valid(i) | !ent_valid(j) | ent_mac(i) != ent_mac(j)
  endforall endforall;

invariant "no two accesses in neighbouring stages"
  !(rd.v & mt.v) & !(mt.v & dc.v) & !(dc.v & up.v);
