// =============================================================================
// tb_hsr_dd_tests.svh : scenarios of the HSR duplicate-discard testbench
// =============================================================================

function automatic logic [47:0] random_mac();
  return {$urandom(), $urandom()} & 48'hFEFF_FFFF_FFFF;
endfunction

// The scenario's own expectation, checked on the model's verdicts; every
// verdict of the design is checked against the model by the checker.
function automatic void expect_fwd(frame_c f, bit forward, bit refused, bit dup, string what);
  check(f.forward == forward && f.refused == refused && f.fwd_dup == dup, $sformatf(
        "%s: forward %0b refused %0b dup %0b, expected %0b %0b %0b",
        what,
        f.forward,
        f.refused,
        f.fwd_dup,
        forward,
        refused,
        dup
        ));
endfunction

function automatic void expect_host(frame_c f, bit deliver, bit dup, string what);
  check(f.deliver == deliver && f.host_dup == dup, $sformatf(
        "%s: deliver %0b dup %0b, expected %0b %0b", what, f.deliver, f.host_dup, deliver, dup));
endfunction

function automatic void expect_row(frame_c f, row_e row, string what);
  check(f.row == row, $sformatf("%s: row %s, expected %s", what, f.row.name(), row.name()));
endfunction

// both copies of one frame, port B skew cycles after port A at the frame end
task automatic send_pair(logic [47:0] mac, logic [15:0] seq, int skew, output frame_c fa,
                         output frame_c fb, input int len = 40);
  longint ea;
  fa = frame(0, mac, seq);
  fb = frame(1, mac, seq);
  ea = port_free(0) + len;
  if (ea < port_free(1) + len - skew) ea = port_free(1) + len - skew;
  if (ea < end_free(0, ea - len)) ea = end_free(0, ea - len);
  send_at(fa, ea - len, ea);
  send_at(fb, ea + skew - len, ea + skew);
endtask

// ===========================================================================
// First copies and duplicates
// ===========================================================================

task automatic t_first();
  logic [47:0] m;
  frame_c      f[8];
  m = 48'h0200_0000_0101;

  // first copy on A, its partner on B, then both copies coming round again
  f[0] = frame(0, m, 16'd10);
  one(f[0]);
  expect_fwd(f[0], 1, 0, 0, "first copy A forwarded");
  expect_host(f[0], 1, 0, "first copy A delivered");
  expect_row(f[0], ROW_N1, "first copy A new node");
  f[1] = frame(1, m, 16'd10);
  one(f[1]);
  expect_fwd(f[1], 1, 0, 0, "first copy B forwarded to A");
  expect_host(f[1], 0, 1, "copy B a host duplicate");
  f[2] = frame(0, m, 16'd10);
  one(f[2]);
  expect_fwd(f[2], 0, 0, 1, "returning copy A refused as sent on B");
  expect_host(f[2], 0, 1, "returning copy A a host duplicate");
  f[3] = frame(1, m, 16'd10);
  one(f[3]);
  expect_fwd(f[3], 0, 0, 1, "returning copy B refused as sent on A");

  // a copy that was not admitted leaves no mark
  f[4] = frame(0, m, 16'd11);
  f[4].admitted = 0;
  one(f[4]);
  expect_fwd(f[4], 0, 1, 0, "not admitted");
  expect_host(f[4], 1, 0, "not admitted, still delivered");
  f[5] = frame(0, m, 16'd11);
  one(f[5]);
  expect_fwd(f[5], 1, 0, 0, "next copy of a refused frame forwarded");

  // unicast to the node: no forward candidate, delivered once
  f[6] = frame(0, m, 16'd12);
  f[6].own_dst = 1;
  one(f[6]);
  expect_fwd(f[6], 0, 0, 0, "own unicast not a candidate");
  expect_host(f[6], 1, 0, "own unicast delivered");
  f[7] = frame(1, m, 16'd12);
  f[7].own_dst = 1;
  one(f[7]);
  expect_host(f[7], 0, 1, "own unicast second copy");

  // unicast to another node: forwarded, never delivered
  f[0] = frame(0, m, 16'd13);
  f[0].to_host = 0;
  one(f[0]);
  expect_fwd(f[0], 1, 0, 0, "other unicast forwarded");
  expect_host(f[0], 0, 0, "other unicast not for the host");
  f[1] = frame(1, m, 16'd13);
  f[1].to_host = 0;
  one(f[1]);
  expect_fwd(f[1], 1, 0, 0, "other unicast forwarded the other way");
  f[2] = frame(0, m, 16'd13);
  one(f[2]);
  expect_fwd(f[2], 0, 0, 1, "other unicast returning");

  // untagged and own frames skip the table
  for (int k = 0; k < 2; k++) begin
    f[k] = frame(k, m, 16'd14);
    f[k].has_tag = 0;
    one(f[k]);
    expect_fwd(f[k], 0, 0, 0, "untagged not a candidate");
    expect_host(f[k], 1, 0, "untagged delivered without duplicate discard");
  end
  f[2] = frame(0, 48'h0200_0000_00AA, 16'd15);
  f[2].own_src = 1;
  one(f[2]);
  expect_fwd(f[2], 0, 0, 0, "own frame not a candidate");
  f[3] = frame(1, m, 16'd16);
  f[3].accept = 0;
  one(f[3]);
  expect_fwd(f[3], 0, 0, 0, "disabled port not a candidate");

  // the window slides: sequences behind the window are not marked
  f[0] = frame(0, m, 16'd100);
  one(f[0]);
  expect_row(f[0], ROW_C4, "ahead moves the base");
  f[1] = frame(0, m, 16'd37);
  one(f[1]);
  expect_fwd(f[1], 1, 0, 0, "oldest number of the window, not sent");
  f[2] = frame(0, m, 16'd37);
  one(f[2]);
  expect_fwd(f[2], 0, 0, 1, "oldest number of the window, sent");
  f[3] = frame(0, m, 16'd36);
  one(f[3]);
  expect_fwd(f[3], 1, 0, 0, "behind the window not marked");
  expect_row(f[3], ROW_C5, "behind the window opens the trial");
  f[4] = frame(1, m, 16'd36);
  one(f[4]);
  expect_fwd(f[4], 1, 0, 0, "behind the window, first copy on B not marked");
  f[5] = frame(0, m, 16'd36);
  one(f[5]);
  expect_fwd(f[5], 0, 0, 1, "behind the window, seen on A in the trial");
  check_counters();
endtask

// ===========================================================================
// Bad frames
// ===========================================================================

task automatic t_bad();
  for (int port = 0; port < PORT_N; port++) begin
    logic [47:0] m;
    frame_c      fa;
    frame_c      fb;
    frame_c      bad;
    m = 48'h0200_0000_0200 + 48'(port);
    send_pair(m, 16'd1000, 3, fa, fb);
    drain();

    // a bad frame with a sequence that a bit error moved ahead
    bad = frame(port, m, 16'd1003);
    bad.good = 0;
    one(bad);
    expect_fwd(bad, 1, 0, 0, "bad frame still cut through");
    expect_host(bad, 0, 0, "bad frame not delivered");

    for (int s = 1001; s <= 1004; s++) begin
      send_pair(m, 16'(s), 0, fa, fb);
      drain();
      expect_fwd(fa, 1, 0, 0, $sformatf("good %0d on A after the bad frame", s));
      expect_fwd(fb, 1, 0, 0, $sformatf("good %0d on B after the bad frame", s));
      check(fa.deliver != fb.deliver, $sformatf("good %0d delivered once", s));
    end

    // bit 14 flipped: a bad frame 16,384 ahead clears nothing
    bad = frame(port, m, 16'(1004 ^ 16'h4000));
    bad.good = 0;
    one(bad);
    for (int s = 1001; s <= 1004; s++) begin
      fa = frame(1 - port, m, 16'(s));
      one(fa);
      expect_fwd(fa, 0, 0, 1, $sformatf("returning %0d still marked", s));
      expect_host(fa, 0, 1, $sformatf("returning %0d still a duplicate", s));
    end

    // a bad frame that the table has never seen enters no node
    bad = frame(port, 48'h0200_0000_02F0 + 48'(port), 16'd7);
    bad.good = 0;
    one(bad);
    fa = frame(port, 48'h0200_0000_02F0 + 48'(port), 16'd7);
    one(fa);
    expect_row(fa, ROW_N1, "node after its bad frame is new");
  end
  check_counters();
endtask

// ===========================================================================
// Sequence wrap
// ===========================================================================

task automatic t_wrap();
  logic [47:0] m;
  frame_c      fa;
  frame_c      fb;
  m = 48'h0200_0000_0300;
  for (int k = 0; k < 140; k++) begin
    logic [15:0] s;
    s = 16'(65470 + k);
    send_pair(m, s, (k % 7) - 3, fa, fb);
    drain();
    expect_fwd(fa, 1, 0, 0, $sformatf("wrap %0d on A", s));
    expect_fwd(fb, 1, 0, 0, $sformatf("wrap %0d on B", s));
    check(fa.deliver ^ fb.deliver, $sformatf("wrap %0d delivered once", s));
    if (k != 0) check(fa.row == ROW_C4 || fb.row == ROW_C4, $sformatf("wrap %0d moves ahead", s));
  end
  // a late copy across the wrap
  fa = frame(0, m, 16'(65470 + 139 - 40));
  one(fa);
  expect_fwd(fa, 0, 0, 1, "late copy across the wrap");
  check_counters();
endtask

// ===========================================================================
// Restart of a node
// ===========================================================================

task automatic t_restart();
  logic [47:0] m;
  frame_c      fa;
  frame_c      fb;

  // beyond the forget time: the node is new again
  m = 48'h0200_0000_0400;
  for (int s = 4990; s <= 5000; s++) begin
    send_pair(m, 16'(s), 2, fa, fb);
  end
  drain();
  advance_ms(401);
  for (int s = 0; s < 4; s++) begin
    send_pair(m, 16'(s), 2, fa, fb);
    drain();
    expect_host(fa, 1, 0, $sformatf("after forget, A%0d delivered", s));
    expect_host(fb, 0, 1, $sformatf("after forget, B%0d a duplicate", s));
  end
  check(model.row_hits.exists(ROW_N1), "restart beyond the forget time enters the node anew");

  // within the forget time, quiet: the other port confirms the trial
  m = 48'h0200_0000_0401;
  for (int s = 4990; s <= 5000; s++) begin
    send_pair(m, 16'(s), 2, fa, fb);
  end
  drain();
  advance_ms(150);
  fa = frame(0, m, 16'd0);
  one(fa);
  expect_row(fa, ROW_C5, "restart opens the trial");
  expect_host(fa, 1, 0, "restart A0 delivered");
  expect_fwd(fa, 1, 0, 0, "restart A0 forwarded");
  fa = frame(0, m, 16'd1);
  one(fa);
  expect_row(fa, ROW_C5, "restart A1 extends the trial");
  fb = frame(1, m, 16'd0);
  one(fb);
  expect_row(fb, ROW_C2, "B0 confirms");
  expect_host(fb, 0, 1, "B0 a duplicate");
  expect_fwd(fb, 1, 0, 0, "B0 forwarded on A");
  fb = frame(1, m, 16'd1);
  one(fb);
  expect_row(fb, ROW_C1, "B1 in the new window");
  expect_host(fb, 0, 1, "B1 a duplicate");
  for (int s = 2; s < 6; s++) begin
    send_pair(m, 16'(s), -4, fa, fb);
    drain();
    check(fa.deliver ^ fb.deliver, $sformatf("after confirm %0d delivered once", s));
  end

  // within the forget time and not quiet: followed in the trial
  m = 48'h0200_0000_0402;
  for (int s = 7000; s <= 7010; s++) begin
    send_pair(m, 16'(s), 1, fa, fb);
  end
  drain();
  advance_ms(30);
  for (int s = 0; s < 3; s++) begin
    send_pair(m, 16'(s), 5, fa, fb);
    drain();
    expect_row(fb, ROW_C3, $sformatf("quick restart B%0d in the trial", s));
    check(fa.deliver ^ fb.deliver, $sformatf("quick restart %0d delivered once", s));
  end
  advance_ms(80);
  send_pair(m, 16'd3, 5, fa, fb);
  drain();
  expect_row(fb, ROW_C2, "quiet node confirmed by B3");
  check(fa.deliver ^ fb.deliver, "quick restart 3 delivered once");
  check_counters();
endtask

// ===========================================================================
// Aging
// ===========================================================================

task automatic t_aging();
  tb_dd_pkg::mac_maker maker;
  frame_c              fa;
  frame_c              fb;
  logic        [47:0]  macs[$];
  maker = new();
  for (int k = 0; k < 12; k++) macs.push_back(maker.make(32'h0200_0500 + 32'(k), 8'h33, 8'h44));
  for (int k = 0; k < 20; k++) macs.push_back(random_mac());
  foreach (macs[k]) begin
    send_pair(macs[k], 16'(k), 0, fa, fb);
  end
  drain();
  check_counters();

  // half the nodes stay, the rest go past the forget time
  reg_write(ADDR_FORGET, 32'd50);
  advance_ms(30);
  for (int k = 0; k < macs.size(); k += 2) begin
    send_pair(macs[k], 16'(k + 1), 0, fa, fb);
  end
  drain();
  advance_ms(30);

  // an expired entry that the sweep has not removed yet is not found
  fa = frame(0, macs[1], 16'd2);
  one(fa);
  expect_row(fa, ROW_N1, "expired node is new");

  // a full sweep pass removes every expired entry
  wait_cycles(M_SETS * M_SWEEP_EVERY + 4096);
  check_counters();
  check(model.count[C_AGED] > 0, "entries aged out");
  advance_ms(60);
  wait_cycles(M_SETS * M_SWEEP_EVERY + 4096);
  check_counters();
  check(model.stash_used() == 0 && model.nodes.size() == 0, "all entries aged out");
  reg_write(ADDR_FORGET, 32'd400);
endtask

// ===========================================================================
// Colliding MACs
// ===========================================================================

task automatic t_collide();
  tb_dd_pkg::mac_maker maker;
  frame_c              fa;
  frame_c              fb;
  logic        [47:0]  macs[$];
  maker = new();

  // five MACs in one set of bank 0 spread over both banks
  for (int k = 0; k < 5; k++) begin
    logic [47:0] m;
    m = maker.make(32'h0200_0600 + 32'(k), 8'h10, 8'(8'h20 + k));
    send_pair(m, 16'd1, 1, fa, fb);
    drain();
    check(model.nodes[m].bank == ((k == 0) ? 0 : 1), $sformatf("one-set collision %0d placed", k));
    check(fa.deliver ^ fb.deliver, $sformatf("one-set collision %0d delivered once", k));
  end

  // 25 MACs on the same set of both banks: eight ways, 16 stash entries, full
  for (int k = 0; k < 25; k++) macs.push_back(maker.make(32'h0200_0700 + 32'(k), 8'h55, 8'h66));
  foreach (macs[k]) begin
    send_pair(macs[k], 16'(100 + k), 0, fa, fb);
    drain();
    if (k < 24) begin
      check(fa.deliver ^ fb.deliver, $sformatf("collision %0d delivered once", k));
      check(model.nodes[macs[k]].bank == ((k < 8) ? (k % 2) : 2), $sformatf(
            "collision %0d in bank %0d", k, model.nodes[macs[k]].bank));
    end else begin
      expect_row(fa, ROW_N2, "table full");
      expect_host(fb, 1, 0, "table full delivers every copy");
    end
  end
  check_counters();

  // every node keeps its window
  foreach (macs[k]) begin
    if (k < 24) begin
      fa = frame(0, macs[k], 16'(100 + k));
      one(fa);
      expect_fwd(fa, 0, 0, 1, $sformatf("collision %0d returning copy", k));
    end
  end
  for (int round = 1; round < 4; round++) begin
    foreach (macs[k]) begin
      send_pair(macs[k], 16'(100 + k + round), (k % 9) - 4, fa, fb);
    end
  end
  drain();
  check_counters();
endtask

// ===========================================================================
// Both ports at once
// ===========================================================================

// Frame ends of both ports at every skew from -8 to 8 cycles and every slot
// phase, with the headers of the next frames in the slots around them.
task automatic t_skew();
  logic [47:0] m;
  frame_c      fa;
  frame_c      fb;
  int          seq;
  longint      news;
  seq = 1;
  for (int skew = -8; skew <= 8; skew++) begin
    for (int offset = 0; offset < M_PERIOD; offset++) begin
      m = 48'h0200_0000_0700;
      wait_cycles(offset);
      send_pair(m, 16'(seq), skew, fa, fb, 30 + offset);
      drain();
      check(fa.deliver ^ fb.deliver, $sformatf("skew %0d offset %0d delivered once", skew, offset));
      check(!(fa.host_dup && fb.host_dup), $sformatf("skew %0d offset %0d one duplicate", skew,
                                                     offset));
      seq++;

      // a new node seen on both ports at once takes one entry
      news = model.count[C_NEW];
      m    = {32'h0200_0800, 16'(skew * M_PERIOD + offset + 100)};
      send_pair(m, 16'd5, skew, fa, fb, 24);
      drain();
      check(model.count[C_NEW] == news + 1, "new node on both ports enters once");
      check(fa.deliver ^ fb.deliver, $sformatf("new node skew %0d delivered once", skew));

      // the second copy stored only: the first was not kept by its ring
      m = 48'h0200_0000_0700;
      fa = frame(0, m, 16'(seq));
      fb = frame(1, m, 16'(seq));
      if (skew < 0) fb.stored = 0;
      else fa.stored = 0;
      begin
        longint ea;
        ea = port_free(0) + 30;
        if (ea < port_free(1) + 30 - skew) ea = port_free(1) + 30 - skew;
        send_at(fa, ea - 30, ea);
        send_at(fb, ea + skew - 30, ea + skew);
      end
      drain();
      check(fa.deliver ^ fb.deliver, $sformatf("skew %0d unstored copy, other delivered", skew));
      seq++;
    end
  end

  // header of one port in the slots around the frame end of the other
  m = 48'h0200_0000_0701;
  for (int skew = -12; skew <= 12; skew++) begin
    frame_c ret;
    longint e;
    seq++;
    fa  = frame(0, m, 16'(seq));
    e   = port_free(0) + 30;
    if (e < port_free(1) + 12) e = port_free(1) + 12;
    send_at(fa, e - 30, e);
    // a returning copy on B whose header meets A's frame end
    ret = frame(1, m, 16'(seq - 64));
    send_at(ret, e + skew, end_free(1, e + skew) > e + skew + 30 ? end_free(1, e + skew) :
            e + skew + 30);
    drain();
  end

  // A frame end on B that moves the base past a number that A has sent,
  // against the header of A's returning copy of that number, at every skew
  // and slot phase. The header forwards it exactly when it sees the move.
  m = 48'h0200_0000_0702;
  for (int skew = -12; skew <= 12; skew++) begin
    for (int offset = 0; offset < M_PERIOD; offset++) begin
      frame_c ret;
      longint e;
      seq += 100;
      fa = frame(0, m, 16'(seq));
      one(fa);
      wait_cycles(offset);
      fb = frame(1, m, 16'(seq + 64));
      e  = port_free(1) + 30;
      if (e < port_free(0) + 12 - skew) e = port_free(0) + 12 - skew;
      send_at(fb, e - 30, e);
      ret = frame(0, m, 16'(seq));
      send_at(ret, e + skew, end_free(0, e + skew) > e + skew + 30 ? end_free(0, e + skew) :
              e + skew + 30);
      drain();
      check(ret.forward != ret.fwd_dup, $sformatf("returning copy at skew %0d decided", skew));
    end
  end
  check_counters();
endtask

// ===========================================================================
// Sweep meeting an access
// ===========================================================================

// A node whose entry has expired comes back in the frame-end access just
// ahead of the sweep that visits its set, at each distance from it.
task automatic t_sweep_meet();
  tb_dd_pkg::mac_maker maker;
  frame_c              f;
  maker = new();
  reg_write(ADDR_FORGET, 32'd2);
  for (int round = 0; round < 24; round++) begin
    longint      due;
    longint      sweep;
    longint      index;
    int          distance;
    int          port;
    logic [47:0] m;

    // the next sweep far enough ahead, and the set it visits
    due = release_cycle + M_SWEEP_EVERY - 1;
    while (due < cycle + 1500) due += M_SWEEP_EVERY;
    sweep = due + 1;
    while (phase(sweep) != 2 * SRC_SWEEP) sweep++;
    index = (due - release_cycle - (M_SWEEP_EVERY - 1)) / M_SWEEP_EVERY;
    m     = maker.make(32'h0200_0D00 + 32'(round), 8'(index % M_SETS), 8'(index % M_SETS));

    // enter the node and let it expire
    f = frame(0, m, 16'd1);
    one(f);
    advance_ms(4);

    // its frame end is taken 14, 12, 4 or 2 cycles before the sweep, in the
    // frame-end slots of port A (4, 14) and port B (2, 12)
    case (round % 4)
      0:       distance = 2;
      1:       distance = 4;
      2:       distance = 12;
      default: distance = 14;
    endcase
    port = ((distance == 4) || (distance == 14)) ? 0 : 1;
    f        = frame(port, m, 16'd2);
    begin
      longint take;
      longint e;
      take = sweep - distance;
      e    = take - 2;
      while (take_cycle(SRC_END_A + port, e) != take && e > take - 20) e--;
      check(e - 30 >= port_free(port), "sweep meeting planned in time");
      send_at(f, e - 30, e);
    end
    drain();
    expect_row(f, ROW_N1, "expired node enters again next to the sweep");
    f = frame(port, m, 16'd3);
    one(f);
    expect_row(f, ROW_C4, "node entered next to the sweep is kept");
  end
  reg_write(ADDR_FORGET, 32'd400);
  check_counters();
endtask

// ===========================================================================
// Host ring that could not store
// ===========================================================================

task automatic t_stored();
  logic [47:0] m;
  frame_c      fa;
  frame_c      fb;
  m = 48'h0200_0000_0900;
  for (int s = 0; s < 8; s++) begin
    fa = frame(0, m, 16'(s));
    fa.stored = 0;
    one(fa);
    expect_host(fa, 0, 0, $sformatf("A%0d not stored", s));
    fb = frame(1, m, 16'(s));
    one(fb);
    expect_host(fb, 1, 0, $sformatf("B%0d delivered instead", s));
    fa = frame(0, m, 16'(s));
    one(fa);
    expect_host(fa, 0, 1, $sformatf("returning A%0d a duplicate", s));
  end
  // neither stored, then a third copy
  fa = frame(0, m, 16'd20);
  fa.stored = 0;
  fb = frame(1, m, 16'd20);
  fb.stored = 0;
  send(fa);
  send(fb);
  drain();
  fa = frame(0, m, 16'd20);
  one(fa);
  expect_host(fa, 1, 0, "third copy delivered when none was stored");
  check_counters();
endtask

// ===========================================================================
// Stomped and not forwarded frames
// ===========================================================================

task automatic t_stomp();
  logic [47:0] m;
  frame_c      f;
  m = 48'h0200_0000_0A00;
  for (int port = 0; port < PORT_N; port++) begin
    for (int s = 0; s < 3; s++) begin
      logic [15:0] seq;
      seq = 16'(port * 16 + s);

      // forwarded at its header, then stomped: no mark
      f = frame(port, m, seq);
      f.stomped = 1;
      one(f, 60);
      expect_fwd(f, 1, 0, 0, "stomped frame forwarded at its header");
      check(!f.forwarded, "stomped frame not flagged forwarded");
      f = frame(port, m, seq);
      one(f, 60);
      expect_fwd(f, 1, 0, 0, "copy after a stomped one forwarded");
      f = frame(port, m, seq);
      one(f, 60);
      expect_fwd(f, 0, 0, 1, "copy after a forwarded one refused");
    end

    // a frame so short that its end comes before its verdict is not marked
    f = frame(port, m, 16'(port * 16 + 8));
    one(f, 5);
    check(!f.forwarded, "short frame ends before its verdict");
    f = frame(port, m, 16'(port * 16 + 8));
    one(f, 60);
    expect_fwd(f, 1, 0, 0, "copy after an unmarked short frame");
  end
  check_counters();
endtask

// ===========================================================================
// Random population
// ===========================================================================

typedef struct {
  logic [47:0] mac;
  int          seq;
  bit          to_host;
} node_m_t;

// Every node sends on both ports with independent delays; frames are lost,
// refused, not stored, stomped, bad, returning or untagged at random, and
// nodes restart now and then.
task automatic t_random(int frames, int tick_every, int forget);
  node_m_t nodes[$];
  longint  cursor[PORT_N];
  int      delivered[string];
  reg_write(ADDR_FORGET, 32'(forget));
  set_tick_period(tick_every);
  for (int k = 0; k < 1024; k++) begin
    node_m_t n;
    n.mac     = random_mac();
    n.seq     = $urandom_range(0, 65535);
    n.to_host = $urandom_range(0, 3) != 0;
    nodes.push_back(n);
  end
  cursor[0] = cycle + 10;
  cursor[1] = cycle + 10;
  for (int k = 0; k < frames; k++) begin
    int     pick;
    logic [15:0] seq;
    pick = (k < 1024) ? k : $urandom_range(0, 1023);
    if ($urandom_range(0, 999) == 0) nodes[pick].seq = $urandom_range(0, 65535);
    seq = 16'(nodes[pick].seq);
    nodes[pick].seq++;
    for (int port = 0; port < PORT_N; port++) begin
      frame_c f;
      longint h;
      int     len;
      if ($urandom_range(0, 99) < 3) continue;
      f          = frame(port, nodes[pick].mac, seq);
      f.to_host  = nodes[pick].to_host;
      f.admitted = $urandom_range(0, 19) != 0;
      f.stored   = $urandom_range(0, 9) != 0;
      f.stomped  = $urandom_range(0, 49) == 0;
      f.good     = $urandom_range(0, 39) != 0;
      if (!f.good && $urandom_range(0, 1)) begin
        f.seq     = seq ^ (16'h1 << $urandom_range(0, 15));
        f.hdr_seq = f.seq;
      end
      f.has_tag  = $urandom_range(0, 99) != 0;
      f.own_dst = $urandom_range(0, 49) == 0;
      len       = $urandom_range(5, 300);
      cursor[port] += $urandom_range(20, 160);
      if (cursor[port] < cursor[1-port] - 400) cursor[port] = cursor[1-port] - 400;
      h = cursor[port];
      if (h < port_free(port)) h = port_free(port);
      send_at(f, h, end_free(port, h) > h + len ? end_free(port, h) : h + len);
      cursor[port] = f.end_cycle;

      // a copy that comes round again later on the same port
      if ($urandom_range(0, 29) == 0) begin
        frame_c r;
        r         = frame(port, f.src, seq);
        r.to_host = f.to_host;
        h         = port_free(port) + $urandom_range(0, 40);
        send_at(r, h, end_free(port, h) > h + 40 ? end_free(port, h) : h + 40);
        cursor[port] = r.end_cycle;
      end
    end
    // keep the schedule a few thousand cycles ahead of the simulation
    while (cursor[0] > cycle + 4000 && cursor[1] > cycle + 4000) @(posedge clk);
  end
  drain();
  set_tick_period(0);
  check_counters();
  $display("MEASURE hsr_dd_nodes_live %0d", model.live_nodes(ticks_upto(cycle)));
  $display("MEASURE hsr_dd_stash_used %0d", model.stash_used());
  foreach (model.row_hits[row]) $display("MEASURE hsr_dd_row_%s %0d", row.name(), model.row_hits[row]);
  check(model.row_hits.exists(ROW_C1) && model.row_hits.exists(ROW_C4) &&
        model.row_hits.exists(ROW_N1), "random traffic reaches rows N1, C1 and C4");
  reg_write(ADDR_FORGET, 32'd400);
endtask

// ===========================================================================
// Reset in mid-traffic
// ===========================================================================

task automatic t_reset();
  logic [47:0] m;
  frame_c      fa;
  frame_c      fb;
  m = 48'h0200_0000_0B00;
  for (int round = 0; round < 3; round++) begin
    for (int s = 0; s < 20; s++) send_pair(m, 16'(s), (s % 5) - 2, fa, fb, 25 + s);
    wait_cycles(300 + 97 * round);
    do_reset(2 + round);

    // requests in the first cycle after reset and during the clear
    fa = frame(0, m, 16'd3);
    fb = frame(1, m, 16'd3);
    send_at(fa, port_free(0), port_free(0) + 28);
    send_at(fb, port_free(1), port_free(1) + 28);
    check(fa.hdr_cycle <= release_cycle + 2, "request right after reset");
    drain();
    expect_fwd(fa, 1, 0, 0, "forward during the clear");
    expect_host(fa, 1, 0, "A delivered during the clear");
    expect_host(fb, 1, 0, "B delivered during the clear");
    fa = frame(0, m, 16'd3);
    send_at(fa, release_cycle + M_CLEAR - 30, release_cycle + M_CLEAR - 1);
    fb = frame(1, m, 16'd3);
    send_at(fb, release_cycle + M_CLEAR - 20, release_cycle + M_CLEAR);
    drain();
    expect_host(fa, 1, 0, "last request of the clear");
    expect_row(fb, ROW_N1, "first request after the clear");
    check_counters();
  end

  // a request in the very first cycle with reset released
  fa = frame(0, m, 16'd4);
  do_reset(3, fa);
  check(fa.hdr_cycle == release_cycle, "header in the first cycle after reset");
  drain();
  expect_fwd(fa, 1, 0, 0, "header in the first cycle after reset");
  wait_ready();
  send_pair(m, 16'd9, 0, fa, fb);
  drain();
  check(fa.deliver ^ fb.deliver, "table works after the reset");
  check_counters();
endtask

// ===========================================================================
// Registers
// ===========================================================================

task automatic t_regs();
  logic [31:0] rdata;
  frame_c      fa;
  frame_c      fb;
  check_reg(ADDR_FORGET, 32'd400, "FORGET reset");
  check_reg(ADDR_STASH_USED, 32'd0, "STASH_USED reset");
  check_reg(ADDR_OUT_OF_WINDOW, 32'd0, "OUT_OF_WINDOW reset");
  check_reg(ADDR_TABLE_FULL, 32'd0, "TABLE_FULL reset");
  check_reg(ADDR_NODE_NEW, 32'd0, "NODE_NEW reset");
  check_reg(ADDR_AGED_OUT, 32'd0, "AGED_OUT reset");
  reg_write(ADDR_FORGET, 32'd0, 1);
  reg_write(ADDR_FORGET, 32'd60001, 1);
  reg_write(ADDR_FORGET, 32'h0001_0010, 1);
  check_reg(ADDR_FORGET, 32'd400, "FORGET after refused writes");
  reg_write(ADDR_FORGET, 32'd60000);
  check_reg(ADDR_FORGET, 32'd60000, "FORGET maximum");
  reg_write(ADDR_FORGET, 32'd1);
  check_reg(ADDR_FORGET, 32'd1, "FORGET minimum");
  reg_write(ADDR_FORGET, 32'd400);
  reg_write(ADDR_STASH_USED, 32'h0, 1);
  begin
    logic [15:0] holes[7];
    holes = '{16'h0000, 16'h000C, 16'h0010, 16'h0018, 16'h0028, 16'h0100, 16'hFFFC};
    foreach (holes[i]) begin
      reg_read(holes[i], rdata, 1);
      check(rdata == 0, $sformatf("unmapped %h reads zero", holes[i]));
      reg_write(holes[i], 32'h1, 1);
    end
  end
  // address bits [1:0] are ignored
  reg_read(16'h0005, rdata);
  check(rdata == 32'd400, "FORGET through an unaligned address");

  // counters count and clear on a write of any value
  send_pair(48'h0200_0000_0C00, 16'd1, 0, fa, fb);
  send_pair(48'h0200_0000_0C01, 16'd1, 0, fa, fb);
  drain();
  check_counters();
  reg_write(ADDR_NODE_NEW, 32'h1234);
  model.count[C_NEW] = 0;
  check_counters();
  fa = frame(0, 48'h0200_0000_0C00, 16'd1000);
  one(fa);
  fa = frame(0, 48'h0200_0000_0C00, 16'd1);
  one(fa);
  check_counters();
  reg_write(ADDR_OUT_OF_WINDOW, 32'h0);
  model.count[C_OOW] = 0;
  check_counters();
endtask

// ===========================================================================
// Cases of the duplicate-discard models
// ===========================================================================

// a source that sent 4,990 to 5,000 on both ports, then ms of silence
task automatic old_stream(logic [47:0] m, longint ms);
  frame_c fa;
  frame_c fb;
  for (int s = 4990; s <= 5000; s++) send_pair(m, 16'(s), 2, fa, fb);
  drain();
  advance_ms(ms);
endtask

// M1: a restarted source leaves the ring before its trial is confirmed, so
// its copy forwarded from A comes back on A, lap after lap
task automatic t_model_m1();
  logic [47:0] m;
  frame_c      f;
  m = 48'h0200_0000_0D01;
  old_stream(m, 30);
  f = frame(0, m, 16'd0);
  one(f);
  expect_row(f, ROW_C5, "M1 A0 opens the trial");
  expect_fwd(f, 1, 0, 0, "M1 A0 forwarded");
  expect_host(f, 1, 0, "M1 A0 delivered");
  check(f.forwarded, "M1 A0 flagged forwarded");
  for (int lap = 1; lap <= 3; lap++) begin
    f = frame(0, m, 16'd0);
    one(f);
    expect_fwd(f, 0, 0, 1, $sformatf("M1 lap %0d of A0 a forward duplicate", lap));
    expect_host(f, 0, 1, $sformatf("M1 lap %0d of A0 a host duplicate", lap));
    expect_row(f, ROW_C3, $sformatf("M1 lap %0d of A0 in the trial", lap));
  end
  check_counters();
endtask

// M2: a quiet source restarts, port A's copy confirms the trial that port
// B's copy opened, then port B's forwarded copy comes back on B
task automatic t_model_m2();
  logic [47:0] m;
  frame_c      f;
  m = 48'h0200_0000_0D02;
  old_stream(m, 150);
  f = frame(1, m, 16'd0);
  one(f);
  expect_row(f, ROW_C5, "M2 B0 opens the trial");
  expect_fwd(f, 1, 0, 0, "M2 B0 forwarded");
  expect_host(f, 1, 0, "M2 B0 delivered");
  f = frame(0, m, 16'd0);
  one(f);
  expect_row(f, ROW_C2, "M2 A0 confirms");
  expect_fwd(f, 1, 0, 0, "M2 A0 forwarded");
  expect_host(f, 0, 1, "M2 confirm delivers nothing new");
  f = frame(1, m, 16'd0);
  one(f);
  expect_row(f, ROW_C1, "M2 returning B0 in the new window");
  expect_fwd(f, 0, 0, 1, "M2 returning B0 a forward duplicate");
  expect_host(f, 0, 1, "M2 returning B0 a host duplicate");
  f = frame(0, m, 16'd0);
  one(f);
  expect_fwd(f, 0, 0, 1, "M2 returning A0 a forward duplicate");
  check_counters();
endtask

// M3: the limit of the restart rules. Port B's copies of a new stream fall a
// window behind port A's, open the trial again and are delivered twice.
task automatic t_model_m3();
  logic [47:0] m;
  frame_c      fa;
  frame_c      fb;
  frame_c      late[$];
  longint      out_of_window;
  m = 48'h0200_0000_0D03;
  old_stream(m, 30);
  for (int s = 0; s < 5; s++) begin
    send_pair(m, 16'(s), 2, fa, fb);
    drain();
    check(fa.deliver ^ fb.deliver, $sformatf("M3 %0d delivered once", s));
  end
  for (int s = 5; s <= 70; s++) begin
    fa = frame(0, m, 16'(s));
    send(fa);
  end
  drain();
  expect_row(fa, ROW_C5, "M3 A70 moves the trial");
  out_of_window = model.count[C_OOW];
  for (int s = 5; s <= 70; s++) begin
    fb = frame(1, m, 16'(s));
    send(fb);
    late.push_back(fb);
  end
  drain();
  foreach (late[k]) begin
    expect_row(late[k], ROW_C5, $sformatf("M3 B%0d behind the trial", k + 5));
    expect_fwd(late[k], 1, 0, 0, $sformatf("M3 B%0d forwarded to A once", k + 5));
    expect_host(late[k], 1, 0, $sformatf("M3 B%0d delivered a second time", k + 5));
  end
  check(model.count[C_OOW] - out_of_window == 66, "M3 port B's late copies counted out of window");
  check_counters();
endtask

// M4: bad frames whose header moved ahead, then the good frames they name
task automatic t_model_m4();
  logic [47:0] m;
  frame_c      fa;
  frame_c      fb;
  frame_c      bad;
  m = 48'h0200_0000_0D04;
  send_pair(m, 16'd1000, 0, fa, fb);
  drain();
  bad = frame(0, m, 16'd1003);
  bad.good = 0;
  one(bad);
  expect_host(bad, 0, 0, "M4 bad 1,003 not delivered");
  bad = frame(0, m, 16'(1003 ^ 16'h4000));
  bad.good = 0;
  one(bad);
  expect_host(bad, 0, 0, "M4 bad 1,003 with bit 14 flipped not delivered");
  for (int s = 1001; s <= 1003; s++) begin
    send_pair(m, 16'(s), 0, fa, fb);
    drain();
    check(fa.row == ROW_C4 || fb.row == ROW_C4, $sformatf("M4 %0d moves the base", s));
    expect_fwd(fa, 1, 0, 0, $sformatf("M4 A%0d forwarded", s));
    expect_fwd(fb, 1, 0, 0, $sformatf("M4 B%0d forwarded", s));
    check((fa.deliver ^ fb.deliver) && (fa.host_dup ^ fb.host_dup),
          $sformatf("M4 %0d delivered once", s));
  end
  for (int s = 1001; s <= 1003; s++) begin
    fa = frame(0, m, 16'(s));
    one(fa);
    expect_fwd(fa, 0, 0, 1, $sformatf("M4 returning A%0d not forwarded again", s));
  end
  check_counters();
endtask

// M5: a copy that the ring could not store, then a refused copy
task automatic t_model_m5();
  logic [47:0] m;
  frame_c      fa;
  frame_c      fb;
  m = 48'h0200_0000_0D05;
  send_pair(m, 16'd9, 0, fa, fb);
  drain();
  fa = frame(0, m, 16'd10);
  fa.stored = 0;
  one(fa);
  expect_fwd(fa, 1, 0, 0, "M5 A10 forwarded");
  expect_host(fa, 0, 0, "M5 A10 not stored");
  fb = frame(1, m, 16'd10);
  one(fb);
  expect_fwd(fb, 1, 0, 0, "M5 B10 forwarded");
  expect_host(fb, 1, 0, "M5 B10 delivered");
  fa = frame(0, m, 16'd11);
  fa.admitted = 0;
  one(fa);
  expect_fwd(fa, 0, 1, 0, "M5 A11 refused");
  expect_host(fa, 1, 0, "M5 A11 delivered");
  fa = frame(0, m, 16'd11);
  one(fa);
  expect_fwd(fa, 1, 0, 0, "M5 second A11 forwarded to B");
  expect_host(fa, 0, 1, "M5 second A11 a host duplicate");
  check_counters();
endtask

// ===========================================================================
// Placement by set fill
// ===========================================================================

// Four nodes share a set of bank 0 and each has an empty set of its own in
// bank 1, so the emptier set puts the last three in bank 1. A fifth node on
// the same bank 0 set, whose bank 1 set is full, then still finds a way in
// bank 0 and takes no stash entry, which STASH_USED shows.
task automatic t_placement();
  tb_dd_pkg::mac_maker maker;
  frame_c              fa;
  frame_c              fb;
  logic        [47:0]  m;
  maker = new();

  // sets 30 of bank 0 and 40 of bank 1 full, then set 41 of bank 1 full
  for (int k = 0; k < 8; k++) begin
    send_pair(maker.make(32'h0200_0800 + 32'(k), 8'h30, 8'h40), 16'd1, 0, fa, fb);
    drain();
    check(fa.deliver ^ fb.deliver, $sformatf("filler %0d delivered once", k));
  end
  for (int k = 0; k < 4; k++) begin
    m = maker.make(32'h0200_0900 + 32'(k), 8'h30, 8'h41);
    send_pair(m, 16'd1, 0, fa, fb);
    drain();
    check(model.nodes[m].bank == 1, $sformatf("set 41 filler %0d in bank %0d", k,
                                              model.nodes[m].bank));
  end
  check_counters();

  // four nodes on set 31 of bank 0, each with an empty set in bank 1
  for (int k = 0; k < 4; k++) begin
    m = maker.make(32'h0200_0A00 + 32'(k), 8'h31, 8'(8'h50 + k));
    send_pair(m, 16'd1, 0, fa, fb);
    drain();
    check(model.nodes[m].bank == ((k == 0) ? 0 : 1), $sformatf(
          "spread node %0d in bank %0d", k, model.nodes[m].bank));
  end

  // set 31 of bank 0 has three free ways, set 41 of bank 1 none
  m = maker.make(32'h0200_0B00, 8'h31, 8'h41);
  send_pair(m, 16'd1, 0, fa, fb);
  drain();
  check(model.nodes[m].bank == 0, $sformatf("last node in bank %0d", model.nodes[m].bank));
  check(fa.deliver ^ fb.deliver, "last node delivered once");
  check(model.stash_used() == 0, "stimulus: no stash entry in use");
  check_counters();
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_test(string name);
  wait_ready();
  case (name)
    "first":    t_first();
    "bad":      t_bad();
    "wrap":     t_wrap();
    "restart":  t_restart();
    "aging":    t_aging();
    "collide":  t_collide();
    "placement": t_placement();
    "skew":     t_skew();
    "stored":   t_stored();
    "sweep_meet": t_sweep_meet();
    "stomp":    t_stomp();
    "random":   t_random(12000, 5000, 400);
    "random_aging": t_random(12000, 100, 3000);
    "reset":    t_reset();
    "regs":     t_regs();
    "model_m1": t_model_m1();
    "model_m2": t_model_m2();
    "model_m3": t_model_m3();
    "model_m4": t_model_m4();
    "model_m5": t_model_m5();
    default:    fail($sformatf("unknown test %s", name));
  endcase
endtask
