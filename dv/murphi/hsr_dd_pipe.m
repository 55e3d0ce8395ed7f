-- =============================================================================
-- hsr_dd_pipe.m : HSR duplicate-discard table pipeline, cycle by cycle
-- =============================================================================

-- One rule is one clock cycle. A slot counter runs from 0 to 9: the RAMs are
-- read in even cycles, each the slot of one source (header of port A, header
-- of port B, frame end of port A, frame end of port B, sweep), and written in
-- odd ones. An access taken in cycle A has the stages of the RTL: read (A),
-- read bypass (A + 1) with the write of the access taken in A - 4, match
-- (A + 2) with the stash read after that write, decide (A + 3) with the write
-- of the access taken in A - 2 and its row register, update (A + 4) from
-- registers only, and write (A + 5). A header access reads only. A frame
-- end here is one with access and good set; any other request takes its
-- slot and reads nothing, as an empty slot does.
--
-- The table is the smallest where every request collides: one way in each
-- bank and one stash entry for four nodes, so it can also be full. The
-- record is a counter, so a lost or doubled update shows in the next
-- verdict, and the row of the window rules is a function of the record and
-- of a bit of the access, so a row taken from the wrong entry shows too. A
-- golden table takes every access in slot order with its own table time and
-- predicts each verdict.

const
  NODE_N     : 4;    -- source MACs, symmetric
  RAM_N      : 2;    -- RAM ways: one set of one way in each bank
  ENTRY_N    : 3;    -- the RAM ways, then the stash entry
  STASH      : 2;
  SLOT_N     : 10;   -- slot counter period
  SWEEP_SLOT : 8;
  TIME_N     : 4;    -- millisecond stamp modulus
  TICK_N     : 2;    -- ticks in one run
  FORGET     : 1;    -- live while age <= FORGET
  CNT_N      : 2;    -- a lost or doubled update flips the parity

type
  mac_t   : scalarset(NODE_N);
  entry_t : 0..ENTRY_N-1;
  ram_t   : 0..RAM_N-1;
  time_t  : 0..TIME_N-1;
  cnt_t   : 0..CNT_N-1;
  port_t  : 0..1;
  slot_t  : 0..SLOT_N-1;
  mask_t  : array [entry_t] of boolean;
  kind_t  : enum { HEADER, FRAME_END, SWEEP };
  res_t   : enum { HIT, ALLOC, FULL, NONE };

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
    mac    : mac_t;
    key    : boolean;                  -- the access's part of the row
    ram    : array [ram_t] of ent_t;   -- read data, then the bypassed view
    -- match and decide results
    valid  : mask_t;
    own    : mask_t;
    live   : mask_t;
    owne   : ent_t;
    row    : boolean;
    now    : time_t;
    -- row register of the write ahead, formed in its update stage
    wrow   : boolean;
  end;

  write_t : record
    v    : boolean;
    mac  : mac_t;
    fill : mask_t;
    drop : mask_t;
    data : ent_t;
  end;

var
  ram    : array [ram_t] of ent_t;
  stash  : ent_t;
  now    : time_t;
  ticks  : 0..TICK_N;
  slot   : slot_t;

  rd     : access_t;                     -- read bypass
  mt     : access_t;                     -- match
  dc     : access_t;                     -- decide
  up     : access_t;                     -- update
  wr     : write_t;                      -- write

  gold   : array [entry_t] of ent_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function age_at(t : time_t; last : time_t) : time_t;
begin
  return (t + TIME_N - last) % TIME_N;
end;

function age_of(last : time_t) : time_t;
begin
  return age_at(now, last);
end;

-- the window row that an access takes from a node entry
function row_of(e : ent_t; key : boolean) : boolean;
begin
  return (e.cnt = 1) != key;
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

-- the source whose read slot this is
function slot_of(a : access_t) : slot_t;
begin
  if a.kind = HEADER then return 2 * a.port; endif;
  return 4 + 2 * a.port;
end;

-- golden table: one access at a time, at its own table time
procedure golden(var res : res_t; var cnt : cnt_t; var row : boolean; a : access_t);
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
    row := row_of(gold[e], a.key);
    if a.kind = FRAME_END then
      if !row then gold[e].last := a.now; endif;
      gold[e].cnt := (gold[e].cnt + 1) % CNT_N;
    endif;
    return;
  endif;

  cnt := 0;
  row := false;
  if a.kind = HEADER then
    res := NONE;
    return;
  endif;

  -- the node's own expired entry goes
  for i : entry_t do
    if gold[i].valid & gold[i].mac = a.mac then gold[i] := no_entry(); endif;
  endfor;
  res := FULL;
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
  slot := 0;
  rd := no_access();
  mt := no_access();
  dc := no_access();
  up := no_access();
  wr := no_write();
  for i : entry_t do gold[i] := no_entry(); endfor;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

procedure cycle(take : access_t; tick : boolean);
var
  n_rd   : access_t;
  n_mt   : access_t;
  n_dc   : access_t;
  n_up   : access_t;
  n_wr   : write_t;
  x      : access_t;
  hit    : boolean;
  he     : entry_t;
  cur    : ent_t;
  res    : res_t;
  cnt    : cnt_t;
  row    : boolean;
  gres   : res_t;
  gcnt   : cnt_t;
  grow   : boolean;
begin
  if wr.v & slot % 2 = 0 then error "a write in a read cycle"; endif;

  -- ------------------------------------------------------------- update
  -- works only on what the decide stage registered
  x := up;
  n_wr := no_write();
  if x.v then
    n_wr.v := false;
    for e : entry_t do n_wr.fill[e] := false; n_wr.drop[e] := false; endfor;

    if x.kind = SWEEP then
      for e : entry_t do
        n_wr.drop[e] := x.valid[e] & !x.live[e];
        n_wr.v := n_wr.v | n_wr.drop[e];
      endfor;
      golden(gres, gcnt, grow, x);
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
      cnt := 0;
      row := false;
      if hit then
        cur := x.owne;
        res := HIT;
        cnt := cur.cnt;
        row := x.row;
        if x.kind = FRAME_END then
          n_wr.v := true;
          n_wr.fill[he] := true;
          n_wr.data := cur;
          n_wr.data.cnt := (cur.cnt + 1) % CNT_N;
          -- as in the window rules, whether a hit refreshes depends on the row
          if !row then n_wr.data.last := x.now; endif;
        endif;
      elsif x.kind = HEADER then
        res := NONE;
      else
        res := FULL;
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

      golden(gres, gcnt, grow, x);
      if res != gres then error "verdict differs from the golden table"; endif;
      if res = HIT & cnt != gcnt then error "record differs from the golden table"; endif;
      if res = HIT & row != grow then error "row differs from the golden table"; endif;
    endif;
    if !n_wr.v then n_wr := no_write(); endif;
  endif;

  -- ------------------------------------------------------------- decide
  -- the write of the access taken two cycles ahead, judged at this access's
  -- table time, with the row that access formed for it
  x := dc;
  if x.v then
    for e : entry_t do
      if wr.v then
        if wr.fill[e] then
          x.valid[e] := true;
          x.own[e] := false;
          if x.kind != SWEEP then x.own[e] := (wr.mac = x.mac); endif;
          x.live[e] := age_at(x.now, wr.data.last) <= FORGET;
          if x.own[e] & x.live[e] then
            x.owne := wr.data;
            x.row := x.wrow;
          endif;
        elsif wr.drop[e] then
          x.valid[e] := false;
          x.own[e] := false;
          x.live[e] := false;
        endif;
      endif;
    endfor;
    undefine x.wrow;
  endif;
  n_up := x;

  -- -------------------------------------------------------------- match
  -- no write falls in this cycle; the stash is read after the write of the
  -- access taken in A - 4
  x := mt;
  if x.v then
    for e : entry_t do
      if e = STASH then
        cur := stash;
      else
        cur := x.ram[e];
      endif;
      x.valid[e] := cur.valid;
      x.own[e] := false;
      x.live[e] := false;
      if cur.valid then
        if x.kind != SWEEP then x.own[e] := (cur.mac = x.mac); endif;
        x.live[e] := age_of(cur.last) <= FORGET;
        if x.own[e] & x.live[e] then
          x.owne := cur;
          x.row := row_of(cur, x.key);
        endif;
      endif;
    endfor;
    x.now := now;
    undefine x.ram;
    -- row register formed by the update stage for this access
    if n_wr.v & x.kind != SWEEP then
      for e : entry_t do
        if n_wr.fill[e] then x.wrow := row_of(n_wr.data, x.key); endif;
      endfor;
    endif;
  endif;
  n_dc := x;

  -- -------------------------------------------------------- read bypass
  x := rd;
  if x.v then
    for b : ram_t do
      x.ram[b] := over(wr, b, x.ram[b]);
    endfor;
  endif;
  n_mt := x;

  -- ------------------------------------------------------------- read
  n_rd := take;
  if n_rd.v then
    if slot % 2 = 1 then error "a read in a write cycle"; endif;
    if n_rd.kind != SWEEP & slot_of(n_rd) != slot then error "an access outside its slot"; endif;
    for b : ram_t do n_rd.ram[b] := ram[b]; endfor;
  endif;

  -- ------------------------------------------------------------- write
  if wr.v then
    for b : ram_t do ram[b] := over(wr, b, ram[b]); endfor;
    stash := over(wr, STASH, stash);
  endif;
  wr := n_wr;
  up := n_up;
  dc := n_dc;
  mt := n_mt;
  rd := n_rd;
  slot := (slot + 1) % SLOT_N;

  -- ------------------------------------------------------------- time
  if tick then
    now := (now + 1) % TIME_N;
    ticks := ticks + 1;
  endif;
end;

-- =============================================================================
-- Inputs
-- =============================================================================

-- A request made in cycle R waits from R + 2 for the slot of its source,
-- which no other source takes, and the table sees nothing of it before that
-- slot. So each access is taken here in its slot, as if made in A - 2.
-- A port has one access in flight at a time: its header and its frame end
-- are at least about 170 cycles apart, and so are a frame end and the next
-- header. Accesses of different ports still meet in every stage. A sweep is
-- due in any sweep slot.
function port_busy(p : port_t) : boolean;
begin
  return (rd.v & rd.kind != SWEEP & rd.port = p) | (mt.v & mt.kind != SWEEP & mt.port = p) |
         (dc.v & dc.kind != SWEEP & dc.port = p) | (up.v & up.kind != SWEEP & up.port = p);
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

function request(p : port_t; k : kind_t; m : mac_t; key : boolean) : access_t;
var
  a : access_t;
begin
  a := no_access();
  a.v := true;
  a.kind := k;
  a.port := p;
  a.mac := m;
  a.key := key;
  return a;
end;

ruleset tk : boolean do
  rule "cycle"
    !tk | tick_allowed()
  ==>
  begin
    cycle(no_access(), tk);
  end;

  rule "cycle, sweep"
    slot = SWEEP_SLOT & (!tk | tick_allowed())
  ==>
  var
    a : access_t;
  begin
    a := no_access();
    a.v := true;
    a.kind := SWEEP;
    cycle(a, tk);
  end;

  ruleset p : port_t do ruleset k : kind_t do ruleset m : mac_t do ruleset y : boolean do
    rule "cycle, access"
      k != SWEEP & slot = slot_of(request(p, k, m, y)) & !port_busy(p) & (!tk | tick_allowed())
    ==>
    begin
      cycle(request(p, k, m, y), tk);
    end;
  endruleset endruleset endruleset endruleset;
endruleset;

-- =============================================================================
-- Invariants
-- =============================================================================

function idle() : boolean;
begin
  return !rd.v & !mt.v & !dc.v & !up.v & !wr.v;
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

invariant "reads in even cycles only"
  !rd.v | slot % 2 = 1;
