-- =============================================================================
-- hsr_dd_msg.m : HSR duplicate discard, one source, two ring ports
-- =============================================================================

-- One source node numbers its frames modulo SEQ_N and sends each in both
-- directions around the ring, so one copy reaches port A and the other port
-- B. The path to a port is a FIFO. Each copy makes two accesses at this node:
-- the header access decides forwarding and writes nothing, and the frame-end
-- access writes when the frame is good. A port takes one frame at a time,
-- header then frame end, while the other port's accesses fall anywhere in
-- between. A copy that this node forwarded may come back on its own port
-- later, as a frame does whose source has left the ring and no longer
-- removes it.
--
-- One fault is allowed in a run: a copy lost, a bad frame (its header may
-- carry any sequence number), a copy not admitted to the forward buffer, a
-- copy the host ring could not store, a forwarded copy that comes back, or a
-- frame of another address class.
--
-- The node entry keeps the rules of the specification: base, a sent window
-- per port, the host window, and the trial of the restart rules with a seen
-- bit per port and a host bit. As in the RTL, the bit of sequence number s
-- sits at position s mod WIN_N (s mod TRIAL_N in the trial), and moving a
-- window clears the positions that it passes.
--
-- Time enters as two flags of the entry. quiet is set once the main window
-- has gone QUIET without a refresh, and tfresh is cleared once the trial has
-- gone LIFE without a decision. Every copy, a returning one included, arrives
-- within QUIET - LIFE, so QUIET and LIFE pass only with no copy in flight. A
-- node restarts only once the trial of its old stream has aged.

const
  SEQ_N    : 32;   -- sequence modulus
  HALF     : 16;   -- SEQ_N / 2
  WIN_N    : 4;    -- main window
  TRIAL_N  : 4;    -- trial window, as wide as the main window
  SKEW_N   : 2;    -- copies in flight on the path to one port
  AGED_N   : 5;    -- a copy falls less far behind the next frame
  EPOCH_N  : 2;    -- the first stream and one restart
  FAULT_N  : 1;    -- faults in one run
  GAP_N    : 8;    -- WIN_N + SKEW_N + 1 + FAULT_N

type
  seq_t   : 0..SEQ_N-1;
  port_t  : 0..1;
  epoch_t : 0..EPOCH_N-1;
  qidx_t  : 0..SKEW_N-1;
  qcnt_t  : 0..SKEW_N;
  verd_t  : enum { FORWARD, REFUSED, DUP };
  -- GROUP: a forward candidate for the host (multicast taken by the filter)
  -- OTHER: a forward candidate not for the host
  -- OWN:   addressed to this node's own unicast MAC, not a candidate
  kind_t  : enum { GROUP, OTHER, OWN };

  copy_t : record
    seq   : seq_t;
    epoch : epoch_t;
    kind  : kind_t;
  end;

  late_t : record
    valid : boolean;
    item  : copy_t;
  end;

  queue_t : record
    cnt  : qcnt_t;
    item : array [qidx_t] of copy_t;
  end;

  -- a frame between its header access and its frame-end access; a bad
  -- frame keeps nothing, because it writes nothing and is never sent
  rx_t : record
    valid    : boolean;
    bad      : boolean;
    hseq     : seq_t;     -- sequence number in the header of a bad frame
    item     : copy_t;
    fwd      : boolean;   -- the header verdict forwards it
  end;

  win_t   : array [0..WIN_N-1] of boolean;
  trial_t : array [0..TRIAL_N-1] of boolean;
  flags_t : array [epoch_t] of array [seq_t] of boolean;

  -- a copy of the node entry, for the check of a bad frame
  entry_t : record
    valid  : boolean;
    base   : seq_t;
    sent   : array [port_t] of win_t;
    host   : win_t;
    trial  : boolean;
    tbase  : seq_t;
    tseen  : array [port_t] of trial_t;
    thost  : trial_t;
    quiet  : boolean;
    tfresh : boolean;
  end;

var
  -- source and ring
  next_seq  : 0..0;   -- sequence numbers are kept relative to it
  last_sent : seq_t;
  epoch     : epoch_t;
  path      : array [port_t] of queue_t;
  back      : array [port_t] of late_t;   -- a copy coming back around the ring
  faults    : 0..FAULT_N;

  -- ports of this node
  rx        : array [port_t] of rx_t;

  -- node entry
  valid     : boolean;
  base      : seq_t;
  sent      : array [port_t] of win_t;   -- sent on that port
  host      : win_t;
  trial     : boolean;
  tbase     : seq_t;
  tseen     : array [port_t] of trial_t;   -- a good copy came in on that port
  thost     : trial_t;
  quiet     : boolean;   -- no main-window refresh for QUIET
  tfresh    : boolean;   -- a trial decision within LIFE

  -- ghost state
  host_done   : flags_t;                      -- a copy reached the host
  sent_done   : array [port_t] of flags_t;    -- a copy left on that port
  base_epoch  : epoch_t;
  tbase_epoch : epoch_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function dist(a : seq_t; b : seq_t) : seq_t;   -- (a - b) mod SEQ_N
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

function last_seq() : seq_t;
begin
  return dist(next_seq, 1);
end;

function recent(c : copy_t) : boolean;
begin
  return c.epoch = epoch & dist(last_seq(), c.seq) < WIN_N;
end;

function same(a : copy_t; b : copy_t) : boolean;
begin
  return a.seq = b.seq & a.epoch = b.epoch;
end;

function in_flight(c : copy_t) : boolean;
begin
  for p : port_t do
    for i : qidx_t do
      if i < path[p].cnt then
        if same(path[p].item[i], c) then return true; endif;
      endif;
    endfor;
    if back[p].valid then
      if same(back[p].item, c) then return true; endif;
    endif;
    if rx[p].valid & !rx[p].bad then
      if same(rx[p].item, c) then return true; endif;
    endif;
  endfor;
  return false;
end;

function any_in_flight() : boolean;
begin
  for p : port_t do
    if path[p].cnt > 0 | back[p].valid | rx[p].valid then return true; endif;
  endfor;
  return false;
end;

procedure clear_trial();
begin
  trial := false;
  undefine tbase;
  undefine tseen;
  undefine thost;
  undefine tbase_epoch;
  undefine tfresh;
end;

procedure pop(p : port_t);
begin
  for i : qidx_t do
    if i + 1 < path[p].cnt then
      path[p].item[i] := path[p].item[i + 1];
    endif;
  endfor;
  path[p].cnt := path[p].cnt - 1;
  undefine path[p].item[path[p].cnt];
end;

procedure retire(c : copy_t);
begin
  if !in_flight(c) then
    undefine host_done[c.epoch][c.seq];
    for p : port_t do undefine sent_done[p][c.epoch][c.seq]; endfor;
  endif;
end;

procedure rotate_flags(var f : flags_t; k : seq_t);
var
  old : flags_t;
begin
  old := f;
  for e : epoch_t do
    for v : seq_t do
      if isundefined(old[e][v]) then
        undefine f[e][dist(v, k)];
      else
        f[e][dist(v, k)] := old[e][v];
      endif;
    endfor;
  endfor;
end;

-- Sequence numbers are kept relative to the next one to send, which is always
-- zero, so states that differ only by a rotation of the sequence space are
-- one state.
procedure rotate(k : seq_t);
var
  prev   : array [port_t] of win_t;
  hprev  : win_t;
  tprev  : array [port_t] of trial_t;
  thprev : trial_t;
begin
  for p : port_t do
    for i : qidx_t do
      if i < path[p].cnt then
        path[p].item[i].seq := dist(path[p].item[i].seq, k);
      endif;
    endfor;
    if back[p].valid then back[p].item.seq := dist(back[p].item.seq, k); endif;
    if rx[p].valid & !rx[p].bad then
      rx[p].item.seq := dist(rx[p].item.seq, k);
    endif;
    if rx[p].valid & rx[p].bad then
      rx[p].hseq := dist(rx[p].hseq, k);
    endif;
  endfor;
  if !isundefined(last_sent) then last_sent := dist(last_sent, k); endif;
  if valid then
    base := dist(base, k);
    prev := sent;
    hprev := host;
    for i : 0..WIN_N-1 do
      for p : port_t do sent[p][dist(i, k) % WIN_N] := prev[p][i]; endfor;
      host[dist(i, k) % WIN_N] := hprev[i];
    endfor;
  endif;
  if trial then
    tbase := dist(tbase, k);
    tprev := tseen;
    thprev := thost;
    for i : 0..TRIAL_N-1 do
      for p : port_t do tseen[p][dist(i, k) % TRIAL_N] := tprev[p][i]; endfor;
      thost[dist(i, k) % TRIAL_N] := thprev[i];
    endfor;
  endif;
  rotate_flags(host_done, k);
  for p : port_t do rotate_flags(sent_done[p], k); endfor;
end;

procedure copy_bool(var dst : boolean; src : boolean);
begin
  if isundefined(src) then undefine dst; else dst := src; endif;
end;

procedure copy_seq(var dst : seq_t; src : seq_t);
begin
  if isundefined(src) then undefine dst; else dst := src; endif;
end;

function snapshot() : entry_t;
var
  e : entry_t;
begin
  copy_bool(e.valid, valid);
  copy_seq(e.base, base);
  copy_bool(e.trial, trial);
  copy_seq(e.tbase, tbase);
  copy_bool(e.quiet, quiet);
  copy_bool(e.tfresh, tfresh);
  for i : 0..WIN_N-1 do
    copy_bool(e.host[i], host[i]);
    for p : port_t do copy_bool(e.sent[p][i], sent[p][i]); endfor;
  endfor;
  for i : 0..TRIAL_N-1 do
    copy_bool(e.thost[i], thost[i]);
    for p : port_t do copy_bool(e.tseen[p][i], tseen[p][i]); endfor;
  endfor;
  return e;
end;

function eq_bool(a : boolean; b : boolean) : boolean;
begin
  if isundefined(a) | isundefined(b) then
    return isundefined(a) & isundefined(b);
  endif;
  return a = b;
end;

function eq_seq(a : seq_t; b : seq_t) : boolean;
begin
  if isundefined(a) | isundefined(b) then
    return isundefined(a) & isundefined(b);
  endif;
  return a = b;
end;

function same_entry(a : entry_t; b : entry_t) : boolean;
begin
  if !eq_bool(a.valid, b.valid) | !eq_seq(a.base, b.base) | !eq_bool(a.trial, b.trial) |
     !eq_seq(a.tbase, b.tbase) | !eq_bool(a.quiet, b.quiet) | !eq_bool(a.tfresh, b.tfresh) then
    return false;
  endif;
  for i : 0..WIN_N-1 do
    if !eq_bool(a.host[i], b.host[i]) then return false; endif;
    for p : port_t do
      if !eq_bool(a.sent[p][i], b.sent[p][i]) then return false; endif;
    endfor;
  endfor;
  for i : 0..TRIAL_N-1 do
    if !eq_bool(a.thost[i], b.thost[i]) then return false; endif;
    for p : port_t do
      if !eq_bool(a.tseen[p][i], b.tseen[p][i]) then return false; endif;
    endfor;
  endfor;
  return true;
end;

function trial_open() : boolean;
begin
  if !trial then return false; endif;
  return tfresh;
end;

-- =============================================================================
-- Header access: forwarding verdict, reads only
-- =============================================================================

function header_verdict(p : port_t; s : seq_t; admitted : boolean) : verd_t;
var
  marked : boolean;
begin
  marked := false;
  if valid then
    if dist(base, s) < WIN_N then
      marked := sent[1 - p][s % WIN_N];
    elsif trial_open() & dist(tbase, s) < TRIAL_N then
      -- Only a copy that was sent on q can come back on p, so a good copy
      -- seen on p in the trial counts as sent on q.
      marked := tseen[p][s % TRIAL_N];
    endif;
  endif;
  if marked then return DUP; endif;
  if admitted then return FORWARD; endif;
  return REFUSED;
end;

-- =============================================================================
-- Frame-end access of a good frame, one case per row of the table
-- =============================================================================

-- l is the port the frame came in on, q the port it was forwarded to. Returns
-- whether the frame is delivered to the host.
function frame_end(l : port_t; c : copy_t; good : boolean; fwd : boolean; st : boolean) : boolean;
var
  q            : port_t;
  a, d, ta, td : seq_t;
  pos          : 0..WIN_N-1;
  tpos         : 0..TRIAL_N-1;
  deliver      : boolean;
  fresh        : boolean;
begin
  if !good then return false; endif;
  if c.epoch > epoch then
    error "copy from a stream not yet started";
  endif;
  q := 1 - l;
  pos := c.seq % WIN_N;
  tpos := c.seq % TRIAL_N;

  if !valid then
    -- N1: new node
    valid := true;
    base := c.seq;
    base_epoch := c.epoch;
    for i : 0..WIN_N-1 do
      for p : port_t do sent[p][i] := false; endfor;
      host[i] := false;
    endfor;
    sent[q][pos] := fwd;
    host[pos] := st;
    clear_trial();
    quiet := false;
    return st;
  endif;

  a := dist(c.seq, base);
  d := dist(base, c.seq);
  fresh := trial_open();
  if fresh then
    ta := dist(c.seq, tbase);
    td := dist(tbase, c.seq);
  else
    ta := 0;
    td := TRIAL_N;
  endif;

  if d < WIN_N then
    -- C1: main window
    deliver := st & !host[pos];
    host[pos] := host[pos] | st;
    sent[q][pos] := sent[q][pos] | fwd;
    clear_trial();
    quiet := false;

  elsif fresh & td < TRIAL_N & tseen[q][tpos] & quiet then
    -- C2: the other port confirms a trial of a quiet node; the seen bits of
    -- each port become the sent window of the other
    if tbase_epoch <= base_epoch then
      error "a trial of an old stream was confirmed";
    endif;
    for i : 0..WIN_N-1 do
      if dist(tbase, i) % WIN_N < TRIAL_N then
        host[i] := thost[i % TRIAL_N];
        for p : port_t do sent[p][i] := tseen[1 - p][i % TRIAL_N]; endfor;
      else
        host[i] := false;
        for p : port_t do sent[p][i] := false; endfor;
      endif;
    endfor;
    base := tbase;
    base_epoch := tbase_epoch;
    deliver := st & !host[pos];
    host[pos] := host[pos] | st;
    sent[q][pos] := sent[q][pos] | fwd;
    clear_trial();
    quiet := false;

  elsif fresh & td < TRIAL_N then
    -- C3: trial window, no confirm
    deliver := st & !thost[tpos];
    tseen[l][tpos] := true;
    thost[tpos] := thost[tpos] | st;
    tfresh := true;

  elsif a >= 1 & a < HALF then
    -- C4: ahead, clear the positions passed
    if c.epoch < base_epoch then
      error "an older stream moved the window";
    endif;
    for i : 0..WIN_N-1 do
      if a >= WIN_N | (dist(i, base) % WIN_N >= 1 & dist(i, base) % WIN_N <= a) then
        for p : port_t do sent[p][i] := false; endfor;
        host[i] := false;
      endif;
    endfor;
    sent[q][pos] := fwd;
    host[pos] := st;
    base := c.seq;
    base_epoch := c.epoch;
    clear_trial();
    quiet := false;
    deliver := st;

  elsif d <= HALF then
    -- C5: behind the window, extend the trial or open a new one
    if fresh & ta >= 1 & ta < HALF then
      for i : 0..TRIAL_N-1 do
        if ta >= TRIAL_N | (dist(i, tbase) % TRIAL_N >= 1 & dist(i, tbase) % TRIAL_N <= ta) then
          for p : port_t do tseen[p][i] := false; endfor;
          thost[i] := false;
        endif;
      endfor;
    else
      trial := true;
      for i : 0..TRIAL_N-1 do
        for p : port_t do tseen[p][i] := false; endfor;
        thost[i] := false;
      endfor;
    endif;
    tbase := c.seq;
    tbase_epoch := c.epoch;
    tseen[l][tpos] := true;
    thost[tpos] := st;
    tfresh := true;
    deliver := st;

  else
    error "unexpected sequence distance";
  endif;
  return deliver;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  next_seq := 0;
  undefine last_sent;
  epoch := 0;
  faults := 0;
  for p : port_t do
    path[p].cnt := 0;
    undefine path[p].item;
    back[p].valid := false;
    undefine back[p].item;
    rx[p].valid := false;
    undefine rx[p].bad;
    undefine rx[p].hseq;
    undefine rx[p].item;
    undefine rx[p].fwd;
  endfor;
  valid := false;
  undefine quiet;
  undefine base;
  undefine sent;
  undefine host;
  undefine base_epoch;
  clear_trial();
  undefine host_done;
  undefine sent_done;
end;

-- =============================================================================
-- Source
-- =============================================================================

-- a copy falls at most AGED_N behind the next frame, and while a new stream
-- is not yet confirmed, less than a window
function too_old(c : copy_t) : boolean;
begin
  if c.epoch != epoch then return false; endif;
  if dist(next_seq, c.seq) >= AGED_N then return true; endif;
  return valid & base_epoch != epoch & dist(next_seq, c.seq) >= WIN_N;
end;

function can_send() : boolean;
var
  c : copy_t;
begin
  c.seq := next_seq;
  c.epoch := epoch;
  if in_flight(c) then return false; endif;
  -- a new stream comes no closer to the old window than its start until the
  -- node has been quiet, and then the next pair confirms it
  if valid & base_epoch != epoch & !quiet & dist(base, next_seq) < GAP_N then
    return false;
  endif;
  for p : port_t do
    if path[p].cnt >= SKEW_N then return false; endif;
    for i : qidx_t do
      if i < path[p].cnt then
        if too_old(path[p].item[i]) then return false; endif;
      endif;
    endfor;
    if back[p].valid then
      if too_old(back[p].item) then return false; endif;
    endif;
    if rx[p].valid & !rx[p].bad then
      if too_old(rx[p].item) then return false; endif;
    endif;
  endfor;
  return true;
end;

ruleset k : kind_t do
rule "send"
  can_send() & (k = GROUP | faults < FAULT_N)
==>
var
  c : copy_t;
begin
  c.seq := next_seq;
  c.epoch := epoch;
  c.kind := k;
  if k != GROUP then faults := faults + 1; endif;
  for p : port_t do
    path[p].item[path[p].cnt] := c;
    path[p].cnt := path[p].cnt + 1;
    sent_done[p][epoch][next_seq] := false;
  endfor;
  host_done[epoch][next_seq] := false;
  last_sent := next_seq;
  rotate(1);
end;
endruleset;

-- The new stream starts just far enough behind the window, half the number
-- space behind it, just ahead of it, or half the space ahead.
function restart_at(d : seq_t) : boolean;
begin
  return d = GAP_N | d = HALF | d = SEQ_N - 1 | d = HALF + 1;
end;

-- A short reboot keeps the entry. A reboot takes far longer than a trip
-- around the ring, so no copy of the old stream is in flight. The new stream
-- starts far enough from the window that it cannot reach it before the other
-- port confirms it (skew and one fault).
ruleset r : seq_t do
  rule "restart short"
    epoch < EPOCH_N - 1 & !any_in_flight() & !trial_open() &
    !isundefined(last_sent) & dist(last_sent, r) >= GAP_N &
    (!valid | restart_at(dist(base, r)))
  ==>
  begin
    epoch := epoch + 1;
    rotate(r);
  end;
endruleset;

-- A long reboot is silent for longer than the forget time: the entry expires.
rule "restart long"
  epoch < EPOCH_N - 1 & !any_in_flight()
==>
begin
  epoch := epoch + 1;
  undefine last_sent;
  valid := false;
  undefine quiet;
  undefine base;
  undefine sent;
  undefine host;
  undefine base_epoch;
  clear_trial();
end;

-- =============================================================================
-- Time
-- =============================================================================

rule "QUIET passes"
  valid & !quiet & !any_in_flight()
==>
begin
  quiet := true;
end;

rule "LIFE passes"
  trial & tfresh & !any_in_flight()
==>
begin
  tfresh := false;
end;

-- =============================================================================
-- Ring
-- =============================================================================

ruleset p : port_t do
  rule "lose"
    faults < FAULT_N & path[p].cnt > 0
  ==>
  var
    c : copy_t;
  begin
    c := path[p].item[0];
    pop(p);
    retire(c);
    faults := faults + 1;
  end;
endruleset;

-- =============================================================================
-- Header access
-- =============================================================================

function head_kind(p : port_t; from_back : boolean) : kind_t;
begin
  if from_back then
    if back[p].valid then return back[p].item.kind; endif;
  elsif path[p].cnt > 0 then
    return path[p].item[0].kind;
  endif;
  return GROUP;
end;

-- The frame comes from the path or, once, back around the ring. A bad frame
-- may carry any sequence number in its header.
ruleset p : port_t do ruleset from_back : boolean do
ruleset adm : boolean do ruleset bad : boolean do ruleset cs : seq_t do
  rule "header"
    !rx[p].valid &
    (from_back -> back[p].valid) & (!from_back -> path[p].cnt > 0) &
    (bad | cs = 0) & faults + (adm ? 0 : 1) + (bad ? 1 : 0) <= FAULT_N &
    (adm | head_kind(p, from_back) != OWN)
  ==>
  var
    c : copy_t;
    v : verd_t;
  begin
    if from_back then
      c := back[p].item;
      back[p].valid := false;
      undefine back[p].item;
    else
      c := path[p].item[0];
      pop(p);
    endif;
    if !adm then faults := faults + 1; endif;
    rx[p].valid := true;
    rx[p].bad := bad;
    if bad then
      -- the verdict of a corrupted header is taken and then stomped
      v := header_verdict(p, cs, adm);
      rx[p].hseq := cs;
      faults := faults + 1;
      retire(c);
    else
      rx[p].item := c;
      if c.kind = OWN then
        -- not a candidate: no header access
        rx[p].fwd := false;
      else
        v := header_verdict(p, c.seq, adm);
        rx[p].fwd := v = FORWARD;
        -- a good frame: no copy of it can leave port q between its header
        -- and its frame end, because only this port sends there
        if adm & !sent_done[1 - p][c.epoch][c.seq] & v != FORWARD then
          error "the first admitted good copy was not forwarded";
        endif;
      endif;
    endif;
  end;
endruleset endruleset endruleset endruleset endruleset;

-- =============================================================================
-- Frame-end access
-- =============================================================================

-- st: the host ring stored the frame. comes_back: the forwarded copy will
-- come back on this port.
ruleset p : port_t do ruleset st : boolean do ruleset comes_back : boolean do
  rule "frame end"
    rx[p].valid & !rx[p].bad & (st | rx[p].item.kind != OTHER) &
    faults + (st ? 0 : 1) + (comes_back ? 1 : 0) <= FAULT_N &
    (!comes_back | (!back[p].valid & rx[p].fwd))
  ==>
  var
    c        : copy_t;
    q        : port_t;
    fwd      : boolean;
    deliver  : boolean;
    was_sent : boolean;
    was_host : boolean;
    keep     : boolean;
  begin
    c := rx[p].item;
    q := 1 - p;
    if !st then faults := faults + 1; endif;
    keep := st & c.kind != OTHER;
    fwd := rx[p].fwd;
    was_sent := sent_done[q][c.epoch][c.seq];
    was_host := host_done[c.epoch][c.seq];
    deliver := frame_end(p, c, true, fwd, keep);

    -- ghost checks
    if fwd then
      if was_sent & recent(c) then
        error "a recent frame left a port twice";
      endif;
      sent_done[q][c.epoch][c.seq] := true;
    endif;
    if deliver then
      if !keep then error "a frame that was not kept was delivered"; endif;
      if was_host & recent(c) then
        error "a recent frame reached the host twice";
      endif;
      host_done[c.epoch][c.seq] := true;
    endif;
    if keep & !deliver & !was_host then
      error "the first stored copy was not delivered";
    endif;

    if comes_back then
      back[p].valid := true;
      back[p].item := c;
      faults := faults + 1;
    endif;

    rx[p].valid := false;
    undefine rx[p].bad;
    undefine rx[p].item;
    undefine rx[p].fwd;
    retire(c);
  end;
endruleset endruleset endruleset;

-- A bad frame, stomped or dropped, makes its frame-end access with whatever
-- sequence number its header carried, and with any forwarded and stored
-- flags.
ruleset p : port_t do ruleset fwd : boolean do ruleset st : boolean do
  rule "bad frame end"
    rx[p].valid & rx[p].bad
  ==>
  var
    c       : copy_t;
    before  : entry_t;
    deliver : boolean;
  begin
    c.seq := rx[p].hseq;
    c.epoch := epoch;
    c.kind := GROUP;
    before := snapshot();
    deliver := frame_end(p, c, false, fwd, st);
    if deliver then error "a bad frame was delivered"; endif;
    if !same_entry(before, snapshot()) then error "a bad frame changed the entry"; endif;
    rx[p].valid := false;
    undefine rx[p].bad;
    undefine rx[p].hseq;
  end;
endruleset endruleset endruleset;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "live copies stay within half the sequence space"
  forall p : port_t do forall i : qidx_t do
    i >= path[p].cnt | path[p].item[i].epoch != epoch |
    dist(last_seq(), path[p].item[i].seq) < HALF
  endforall endforall;

invariant "an open trial is between the window and half the space behind base"
  !trial | (dist(base, tbase) >= WIN_N & dist(base, tbase) <= HALF);
