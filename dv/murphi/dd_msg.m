-- =============================================================================
-- dd_msg.m : duplicate discard, one node on two LANs
-- =============================================================================

-- The sender numbers its frames modulo SEQ_N and sends each on both LANs. A
-- LAN is a FIFO that may hold a backlog while it is out. The receiver keeps
-- one node entry as the decision rules of the specification give it: the main
-- window with a seen and a stored bit per sequence number, and the trial
-- window with a seen bit per LAN and a stored bit. As in the RTL, the bit of
-- sequence number s sits at position s mod WIN_N (s mod TRIAL_N in the trial
-- window), and moving a window clears the positions that it passes.
--
-- Time enters as two flags of the entry. quiet is set once the main window
-- has gone QUIET without a refresh, and tfresh is cleared once the trial has
-- gone LIFE without a decision. The LAN delay, a backlog or a late copy
-- included, stays under QUIET - LIFE, so QUIET passes only with no copy in
-- flight. The skew of the two copies of a frame stays under LIFE, so LIFE
-- passes only with no copy in flight on a LAN that is up. A node restarts only
-- once the trial of its old stream has aged.

const
  SEQ_N   : 32;   -- sequence modulus
  HALF    : 16;   -- SEQ_N / 2
  WIN_N   : 4;    -- main window
  TRIAL_N : 4;    -- trial window, as wide as the main window
  SKEW_N  : 4;    -- live copies in flight on one LAN
  QUEUE_N : 4;    -- LAN queue, as deep as SKEW_N
  BACKLOG : 2;    -- backlog of a LAN that is out
  AGED_N  : 7;    -- a copy, backlog or late, falls less far behind the next frame
  EPOCH_N : 2;    -- the first stream and one restart
  LOSS_N  : 1;    -- copies lost in one run
  OUTAGE_N: 1;    -- LAN outages in one run
  HOLD_N  : 1;    -- pairs held back late on both LANs

type
  seq_t   : 0..SEQ_N-1;
  lan_t   : 0..1;
  epoch_t : 0..EPOCH_N-1;
  qidx_t  : 0..QUEUE_N-1;
  qcnt_t  : 0..QUEUE_N;

  copy_t : record
    seq   : seq_t;
    epoch : epoch_t;
  end;

  late_t : record
    valid : boolean;
    item  : copy_t;
  end;

  queue_t : record
    cnt    : qcnt_t;
    passed : boolean;   -- the head has been passed once already
    item   : array [qidx_t] of copy_t;
  end;

  win_t   : array [0..WIN_N-1] of boolean;
  trial_t : array [0..TRIAL_N-1] of boolean;
  flags_t : array [epoch_t] of array [seq_t] of boolean;

var
  -- sender and LANs
  next_seq  : 0..0;   -- sequence numbers are kept relative to it
  last_sent : seq_t;
  epoch     : epoch_t;
  outage    : array [lan_t] of boolean;
  outage_n  : 0..OUTAGE_N;
  loss_n    : 0..LOSS_N;
  lan       : array [lan_t] of queue_t;
  late      : array [lan_t] of late_t;   -- a copy overtaken by any number of others
  hold_n    : 0..HOLD_N;

  -- receiver node entry
  valid     : boolean;
  base      : seq_t;
  seen      : win_t;
  stored    : win_t;
  trial     : boolean;
  tbase     : seq_t;
  tseen     : array [lan_t] of trial_t;
  tstored   : trial_t;
  quiet     : boolean;   -- no main-window refresh for QUIET
  tfresh    : boolean;   -- a trial decision within LIFE

  -- ghost state
  host_done   : flags_t;   -- a copy of the frame reached the host ring
  sub_done    : flags_t;   -- a copy of the frame reached supervision
  base_epoch  : epoch_t;   -- stream that set the main window
  tbase_epoch : epoch_t;   -- stream that set the trial base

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

function in_flight(c : copy_t) : boolean;
begin
  for l : lan_t do
    for i : qidx_t do
      if i < lan[l].cnt then
        if lan[l].item[i].seq = c.seq & lan[l].item[i].epoch = c.epoch then
          return true;
        endif;
      endif;
    endfor;
    if late[l].valid & late[l].item.seq = c.seq & late[l].item.epoch = c.epoch then
      return true;
    endif;
  endfor;
  return false;
end;

function any_in_flight() : boolean;
begin
  for l : lan_t do
    if lan[l].cnt > 0 | late[l].valid then return true; endif;
  endfor;
  return false;
end;

function up_in_flight() : boolean;
begin
  for l : lan_t do
    if !outage[l] & lan[l].cnt > 0 then return true; endif;
    if late[l].valid then return true; endif;
  endfor;
  return false;
end;

procedure refresh();
begin
  quiet := false;
end;

procedure clear_trial();
begin
  trial := false;
  undefine tbase;
  undefine tseen;
  undefine tstored;
  undefine tbase_epoch;
  undefine tfresh;
end;

procedure pop(l : lan_t; pos : qidx_t);
begin
  for i : qidx_t do
    if i >= pos & i + 1 < lan[l].cnt then
      lan[l].item[i] := lan[l].item[i + 1];
    endif;
  endfor;
  lan[l].cnt := lan[l].cnt - 1;
  undefine lan[l].item[lan[l].cnt];
end;

procedure retire(c : copy_t);
begin
  if !in_flight(c) then
    undefine host_done[c.epoch][c.seq];
    undefine sub_done[c.epoch][c.seq];
  endif;
end;

-- Sequence numbers are kept relative to the next one to send, which is always
-- zero, so states that differ only by a rotation of the sequence space are
-- one state.
procedure rotate(k : seq_t);
var
  hd     : flags_t;
  sd     : flags_t;
  prev   : win_t;
  sprev  : win_t;
  tprev  : array [lan_t] of trial_t;
  tsprev : trial_t;
begin
  for l : lan_t do
    for i : qidx_t do
      if i < lan[l].cnt then
        lan[l].item[i].seq := dist(lan[l].item[i].seq, k);
      endif;
    endfor;
    if late[l].valid then late[l].item.seq := dist(late[l].item.seq, k); endif;
  endfor;
  if !isundefined(last_sent) then last_sent := dist(last_sent, k); endif;
  if valid then
    base := dist(base, k);
    prev := seen;
    sprev := stored;
    for i : 0..WIN_N-1 do
      seen[dist(i, k) % WIN_N] := prev[i];
      stored[dist(i, k) % WIN_N] := sprev[i];
    endfor;
  endif;
  if trial then
    tbase := dist(tbase, k);
    tprev := tseen;
    tsprev := tstored;
    for i : 0..TRIAL_N-1 do
      for l : lan_t do tseen[l][dist(i, k) % TRIAL_N] := tprev[l][i]; endfor;
      tstored[dist(i, k) % TRIAL_N] := tsprev[i];
    endfor;
  endif;
  hd := host_done;
  sd := sub_done;
  for e : epoch_t do
    for v : seq_t do
      if isundefined(hd[e][v]) then
        undefine host_done[e][dist(v, k)];
      else
        host_done[e][dist(v, k)] := hd[e][v];
      endif;
      if isundefined(sd[e][v]) then
        undefine sub_done[e][dist(v, k)];
      else
        sub_done[e][dist(v, k)] := sd[e][v];
      endif;
    endfor;
  endfor;
end;

-- =============================================================================
-- Receiver decision, one case per row of the table
-- =============================================================================

procedure decide(l : lan_t; c : copy_t; st : boolean);
var
  a, d, ta, td : seq_t;
  pos          : 0..WIN_N-1;
  tpos         : 0..TRIAL_N-1;
  sub_acc      : boolean;
  host_acc     : boolean;
  tany         : trial_t;
  fresh        : boolean;
begin
  if c.epoch > epoch then
    error "copy from a stream not yet started";
  endif;
  pos := c.seq % WIN_N;
  tpos := c.seq % TRIAL_N;

  if !valid then
    -- N1: new node
    valid := true;
    base := c.seq;
    base_epoch := c.epoch;
    for i : 0..WIN_N-1 do seen[i] := false; stored[i] := false; endfor;
    seen[pos] := true;
    stored[pos] := st;
    clear_trial();
    refresh();
    sub_acc := true;
    host_acc := true;
  else
    a := dist(c.seq, base);
    d := dist(base, c.seq);
    -- a trial without a decision for LIFE counts as closed
    fresh := trial;
    if trial then fresh := tfresh; endif;
    if fresh then
      ta := dist(c.seq, tbase);
      td := dist(tbase, c.seq);
    else
      ta := 0;
      td := TRIAL_N;
    endif;

    if d < WIN_N then
      -- C1: main window
      sub_acc := !seen[pos];
      host_acc := !stored[pos];
      seen[pos] := true;
      stored[pos] := stored[pos] | st;
      clear_trial();
      refresh();

    elsif fresh & td < TRIAL_N & tseen[1 - l][tpos] & quiet then
      -- C2: the other LAN confirms a trial of a quiet node, the trial becomes
      -- the main window
      if tbase_epoch <= base_epoch then
        error "a trial of an old stream was confirmed";
      endif;
      for i : 0..TRIAL_N-1 do tany[i] := tseen[0][i] | tseen[1][i]; endfor;
      for i : 0..WIN_N-1 do
        if dist(tbase, i) % WIN_N < TRIAL_N then
          seen[i] := tany[i % TRIAL_N];
          stored[i] := tstored[i % TRIAL_N];
        else
          seen[i] := false;
          stored[i] := false;
        endif;
      endfor;
      base := tbase;
      base_epoch := tbase_epoch;
      sub_acc := !seen[pos];
      host_acc := !stored[pos];
      seen[pos] := true;
      stored[pos] := stored[pos] | st;
      clear_trial();
      refresh();

    elsif fresh & td < TRIAL_N then
      -- C3: trial window, no confirm
      sub_acc := !(tseen[0][tpos] | tseen[1][tpos]);
      host_acc := !tstored[tpos];
      tseen[l][tpos] := true;
      tstored[tpos] := tstored[tpos] | st;
      tfresh := true;

    elsif a >= 1 & a < HALF then
      -- C4: ahead, clear the positions passed
      if c.epoch < base_epoch then
        error "an older stream moved the window";
      endif;
      for i : 0..WIN_N-1 do
        if a >= WIN_N | (dist(i, base) % WIN_N >= 1 & dist(i, base) % WIN_N <= a) then
          seen[i] := false;
          stored[i] := false;
        endif;
      endfor;
      seen[pos] := true;
      stored[pos] := st;
      base := c.seq;
      base_epoch := c.epoch;
      clear_trial();
      refresh();
      sub_acc := true;
      host_acc := true;

    elsif d <= HALF then
      -- C5: behind the window, extend the trial or open a new one
      if fresh & ta >= 1 & ta < HALF then
        for i : 0..TRIAL_N-1 do
          if ta >= TRIAL_N | (dist(i, tbase) % TRIAL_N >= 1 & dist(i, tbase) % TRIAL_N <= ta) then
            tseen[0][i] := false;
            tseen[1][i] := false;
            tstored[i] := false;
          endif;
        endfor;
      else
        trial := true;
        for i : 0..TRIAL_N-1 do
          tseen[0][i] := false;
          tseen[1][i] := false;
          tstored[i] := false;
        endfor;
      endif;
      tbase := c.seq;
      tbase_epoch := c.epoch;
      tseen[l][tpos] := true;
      tstored[tpos] := st;
      tfresh := true;
      sub_acc := true;
      host_acc := true;

    else
      error "unexpected sequence distance";
    endif;
  endif;

  -- ghost checks
  if host_acc & st then
    if host_done[c.epoch][c.seq] & recent(c) then
      error "a recent frame reached the host twice";
    endif;
    host_done[c.epoch][c.seq] := true;
  endif;
  if st & !host_acc & !host_done[c.epoch][c.seq] then
    error "the first stored copy did not reach the host";
  endif;
  if sub_acc then
    if sub_done[c.epoch][c.seq] & recent(c) then
      error "a recent frame reached supervision twice";
    endif;
    sub_done[c.epoch][c.seq] := true;
  endif;
  if !sub_acc & !sub_done[c.epoch][c.seq] then
    error "the first copy did not reach supervision";
  endif;
end;

-- =============================================================================
-- Start
-- =============================================================================

startstate
begin
  next_seq := 0;
  undefine last_sent;
  epoch := 0;
  outage_n := 0;
  loss_n := 0;
  hold_n := 0;
  for l : lan_t do
    outage[l] := false;
    lan[l].cnt := 0;
    lan[l].passed := false;
    undefine lan[l].item;
    late[l].valid := false;
    undefine late[l].item;
  endfor;
  valid := false;
  undefine quiet;
  undefine base;
  undefine seen;
  undefine stored;
  undefine base_epoch;
  clear_trial();
  undefine host_done;
  undefine sub_done;
end;

-- =============================================================================
-- Sender
-- =============================================================================

function can_send() : boolean;
var
  c : copy_t;
begin
  c.seq := next_seq;
  c.epoch := epoch;
  if in_flight(c) then return false; endif;
  -- a new stream comes no closer to the old window than its start until the
  -- node has been quiet, and then the next pair confirms it
  if valid & base_epoch != epoch & !quiet & dist(base, next_seq) < WIN_N + SKEW_N + 1 + LOSS_N then
    return false;
  endif;
  for l : lan_t do
    if !outage[l] & lan[l].cnt >= SKEW_N then return false; endif;
    -- a copy falls at most AGED_N behind, a backlog or late copy included
    if late[l].valid then
      if late[l].item.epoch = epoch & dist(next_seq, late[l].item.seq) >= AGED_N then
        return false;
      endif;
    endif;
    if lan[l].cnt > 0 then
      if lan[l].item[0].epoch = epoch & dist(next_seq, lan[l].item[0].seq) >= AGED_N then
        return false;
      endif;
    endif;
    -- keep every live copy within half the sequence space of the newest, and
    -- while a new stream is not yet confirmed, within the window
    for i : qidx_t do
      if i < lan[l].cnt then
        if lan[l].item[i].epoch = epoch & dist(next_seq, lan[l].item[i].seq) >= HALF - 1 then
          return false;
        endif;
        if lan[l].item[i].epoch = epoch & valid & base_epoch != epoch &
           dist(next_seq, lan[l].item[i].seq) >= WIN_N then
          return false;
        endif;
      endif;
    endfor;
  endfor;
  return true;
end;

rule "send"
  can_send()
==>
var
  c : copy_t;
begin
  c.seq := next_seq;
  c.epoch := epoch;
  -- a LAN that is out keeps a backlog of BACKLOG copies and drops the rest
  for l : lan_t do
    if !outage[l] | lan[l].cnt < BACKLOG then
      lan[l].item[lan[l].cnt] := c;
      lan[l].cnt := lan[l].cnt + 1;
    endif;
  endfor;
  host_done[epoch][next_seq] := false;
  sub_done[epoch][next_seq] := false;
  last_sent := next_seq;
  rotate(1);
end;

-- A short reboot keeps the receiver entry. A reboot takes far longer than the
-- LAN delay, so no copy of the old stream is in flight. The new stream starts
-- far enough from the window that it cannot reach it before the other LAN
-- confirms it (skew, one pass and one loss). The node may restart before or
-- after QUIET has passed, but LIFE after the last old copy that fell behind
-- the window.
ruleset r : seq_t do
  rule "restart short"
    epoch < EPOCH_N - 1 & lan[0].cnt = 0 & lan[1].cnt = 0 & !outage[0] & !outage[1] &
    hold_n = 0 & !(trial & tfresh) &
    !isundefined(last_sent) & dist(last_sent, r) >= WIN_N + SKEW_N + 1 + LOSS_N &
    (!valid | dist(base, r) >= WIN_N + SKEW_N + 1 + LOSS_N)
  ==>
  begin
    epoch := epoch + 1;
    rotate(r);
  end;
endruleset;

-- A long reboot is silent for longer than the forget time: the entry expires,
-- and the first new sequence number does not matter.
rule "restart long"
    epoch < EPOCH_N - 1 & lan[0].cnt = 0 & lan[1].cnt = 0 & hold_n = 0
  ==>
  begin
    epoch := epoch + 1;
    undefine last_sent;
    valid := false;
    undefine quiet;
    undefine base;
    undefine seen;
    undefine stored;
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
    trial & tfresh & !up_in_flight()
  ==>
  begin
    tfresh := false;
  end;

-- =============================================================================
-- LANs
-- =============================================================================

-- both copies of a frame of the running stream are held back and overtaken by
-- any number of later copies
rule "hold back pair"
  hold_n < HOLD_N & outage_n = 0 & epoch = 0 & valid & base_epoch = epoch &
  lan[0].cnt > 0 & lan[1].cnt > 0 & lan[0].item[0].epoch = epoch &
  lan[1].item[0].epoch = epoch & lan[0].item[0].seq = lan[1].item[0].seq
==>
begin
  for l : lan_t do
    late[l].valid := true;
    late[l].item := lan[l].item[0];
    pop(l, 0);
    lan[l].passed := false;
  endfor;
  hold_n := hold_n + 1;
end;

ruleset l : lan_t do
  -- an outage does not overlap the start of a new stream, whose copies must
  -- stay within the trial window of each other
  rule "outage starts"
    outage_n < OUTAGE_N & !outage[0] & !outage[1] & valid & base_epoch = epoch & !trial &
    hold_n = 0 & epoch = 0
  ==>
  begin
    outage[l] := true;
    outage_n := outage_n + 1;
  end;

  rule "outage ends"
    outage[l]
  ==>
  begin
    outage[l] := false;
  end;

  -- the head, or the copy behind it when both belong to one stream; a copy
  -- is passed at most once
  ruleset pos : 0..1 do
    ruleset st : boolean do
      rule "deliver"
        !outage[l] & pos < lan[l].cnt &
        (pos = 0 | (lan[l].item[0].epoch = lan[l].item[1].epoch & !lan[l].passed))
      ==>
      var
        c : copy_t;
      begin
        c := lan[l].item[pos];
        decide(l, c, st);
        pop(l, pos);
        retire(c);
        lan[l].passed := (pos = 1);
      end;
    endruleset;
  endruleset;

  ruleset st : boolean do
    rule "late copy arrives"
      late[l].valid & !outage[l]
    ==>
    var
      c : copy_t;
    begin
      c := late[l].item;
      late[l].valid := false;
      undefine late[l].item;
      decide(l, c, st);
      retire(c);
    end;
  endruleset;

  rule "lose"
    loss_n < LOSS_N & lan[l].cnt > 0 & hold_n = 0 & outage_n = 0
  ==>
  var
    c : copy_t;
  begin
    c := lan[l].item[0];
    pop(l, 0);
    retire(c);
    lan[l].passed := false;
    loss_n := loss_n + 1;
  end;
endruleset;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "live copies stay within half the sequence space"
  forall l : lan_t do forall i : qidx_t do
    i >= lan[l].cnt | lan[l].item[i].epoch != epoch |
    dist(last_seq(), lan[l].item[i].seq) < HALF
  endforall endforall;

invariant "an open trial is between the window and half the space behind base"
  !trial | (dist(base, tbase) >= WIN_N & dist(base, tbase) <= HALF);
