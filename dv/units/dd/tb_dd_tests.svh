// =============================================================================
// tb_dd_tests.svh : scenarios of the duplicate-discard testbench
// =============================================================================

function automatic logic [47:0] random_mac();
  return {$urandom(), $urandom()} & 48'hFEFF_FFFF_FFFF;
endfunction

// explicit outcome of the spec's examples, checked on the model's verdict
task automatic expect_last(int port, bit exp_sub, bit exp_host, string what);
  check(seen_v[port].sub == exp_sub && seen_v[port].host == exp_host, $sformatf(
        "%s: sub %0b host %0b, expected %0b %0b",
        what,
        seen_v[port].sub,
        seen_v[port].host,
        exp_sub,
        exp_host
        ));
endtask

// ===========================================================================
// Registers
// ===========================================================================

task automatic t_regs();
  logic [31:0] rdata;
  check_reg(ADDR_CTRL, 32'h1, "CTRL reset");
  check_reg(ADDR_FORGET, 32'd400, "FORGET reset");
  check_reg(ADDR_STASH_USED, 32'd0, "STASH_USED reset");
  check_reg(ADDR_DUPLICATE, 32'd0, "DUPLICATE reset");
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
  reg_write(ADDR_CTRL, 32'hFFFF_FFFE);
  check_reg(ADDR_CTRL, 32'h0, "CTRL reserved bits");
  reg_write(ADDR_CTRL, 32'h1);
  reg_write(ADDR_STASH_USED, 32'h0, 1);
  reg_read(16'h000C, rdata, 1);
  check(rdata == 0, "unimplemented read returns zero");
  reg_write(16'h000C, 32'h1, 1);
  reg_read(16'h0028, rdata, 1);
  reg_read(16'hFFFC, rdata, 1);
  reg_write(16'h0100, 32'h1, 1);
  // address bits [1:0] are ignored
  reg_read(16'h0005, rdata);
  check(rdata == 32'd400, "FORGET through an unaligned address");

  // counters count, clear on write and count an event after the clear
  send_pair(48'h0200_0000_0001, 16'd1, 0);
  send_pair(48'h0200_0000_0001, 16'd1, 0);
  check_counters();
  reg_write(ADDR_DUPLICATE, 32'h0);
  model.count[C_DUP] = 0;
  check_counters();
  reg_write(ADDR_NODE_NEW, 32'h1234);
  model.count[C_NEW] = 0;
  check_counters();
endtask

// ===========================================================================
// Case rows
// ===========================================================================

task automatic t_rows();
  logic [47:0] m;
  m = 48'h0200_0000_1000;

  // N1 and C1
  one(0, m, 100, 1, 1, 1, "N1 new node");
  one(1, m, 100, 1, 0, 0, "C1 second copy");
  one(0, m, 98, 1, 1, 1, "C1 older number not seen");
  one(1, m, 98, 1, 0, 0, "C1 older number seen");
  one(0, m, 37, 1, 1, 1, "C1 oldest number of the window");

  // C4 by one and by more than the window
  one(0, m, 101, 1, 1, 1, "C4 ahead by one");
  one(1, m, 101, 1, 0, 0, "C1 after C4");
  one(1, m, 37, 1, 1, 1, "C5 fell out of the window");
  one(0, m, 300, 1, 1, 1, "C4 ahead by 199");

  // C3 and C2, the node quiet since its last live frame
  advance_ms(M_QUIET);
  one(1, m, 101, 1, 1, 1, "C5 opens a trial");

  one(1, m, 101, 1, 0, 0, "C3 repeat on the same LAN");
  one(1, m, 102, 1, 1, 1, "C5 trial moves ahead");
  one(0, m, 101, 1, 0, 0, "C2 other LAN confirms");
  one(0, m, 102, 1, 0, 0, "C1 after the confirm");
  one(1, m, 103, 1, 1, 1, "C4 after the confirm");
  one(0, m, 300, 1, 1, 1, "C5 old window number");

  // a trial that falls behind its own window opens anew
  one(0, m, 1000, 1, 1, 1, "C4");
  advance_ms(M_QUIET);
  one(0, m, 500, 1, 1, 1, "C5 opens");
  one(0, m, 400, 1, 1, 1, "C5 behind the trial reopens");
  one(1, m, 500, 1, 1, 1, "C5 500 fell out of the trial");
  one(0, m, 500, 1, 0, 0, "C2 LAN B confirms 500");

  // half the number space: 32,767 ahead, 32,768 behind
  one(0, m, 500 + 32767, 1, 1, 1, "C4 at 32,767");
  one(0, m, 500 + 32767 - 32768, 1, 1, 1, "C5 at 32,768 behind");

  // a live copy clears the trial
  one(1, m, 500 + 32767, 1, 0, 0, "C1 clears the trial");
  one(1, m, 500 + 32767 - 32768, 1, 1, 1, "C5 reopens after the clear");
endtask

// ===========================================================================
// Stored bits (S2)
// ===========================================================================

task automatic t_s2();
  logic   [47:0] m;
  longint        t0;
  m = 48'h0200_0000_2000;
  one(0, m, 7, 1, 1, 1, "S2 state 7 on A");
  one(1, m, 7, 1, 0, 0, "S2 state 7 on B");
  drain();

  // B 10 us (5,750 cycles) behind A; ring A full for states 8 and 9
  t0 = cycle + 10;
  send_at(0, t0, make_req(m, 8, 4'hA, 1, 0));
  send_at(0, t0 + 1000, make_req(m, 9, 4'hA, 1, 0));
  send_at(1, t0 + 5750, make_req(m, 8, 4'hB, 1, 1));
  send_at(1, t0 + 6750, make_req(m, 9, 4'hB, 1, 1));
  while (cycle < t0 + 5750 + M_LATENCY + 1) @(posedge clk);
  expect_last(1, 0, 1, "S2 B copy of state 8 goes to the host only");
  while (cycle < t0 + 6750 + M_LATENCY + 1) @(posedge clk);
  expect_last(1, 0, 1, "S2 B copy of state 9 goes to the host only");
  drain();

  // a third copy finds both bits set
  one(0, m, 8, 1, 0, 0, "S2 repeat of state 8");
  one(0, m, 10, 1, 1, 1, "S2 state 10 on A");
  one(1, m, 10, 0, 0, 0, "S2 state 10 on B");

  // B not stored, A stored later in the trial window
  one(0, m, 10000, 1, 1, 1, "S2 move far ahead");
  one(1, m, 2000, 0, 1, 1, "S2 C5 not stored");
  one(1, m, 2000, 1, 0, 1, "S2 C3 stored copy");
  one(0, m, 2000, 1, 0, 0, "S2 C2 both bits set");
endtask

// ===========================================================================
// Restart with LAN skew (S5)
// ===========================================================================

task automatic t_s5();
  logic   [47:0] m;
  longint        t0;
  m = 48'h0200_0000_3000;
  for (int s = 4990; s <= 5000; s++) send_pair(m, 16'(s), 0);
  advance_ms(M_QUIET);

  // restart at 0, one frame every 1,500 cycles, B 12 us (6,900 cycles) behind
  t0 = cycle + 10;
  for (int s = 0; s < 12; s++) begin
    send_at(0, t0 + s * 1500, make_req(m, 16'(s), 4'hA, 1, 1));
    send_at(1, t0 + s * 1500 + 6900, make_req(m, 16'(s), 4'hB, 1, 1));
  end
  for (int s = 0; s < 12; s++) begin
    while (cycle < t0 + s * 1500 + M_LATENCY + 1) @(posedge clk);
    expect_last(0, 1, 1, $sformatf("S5 A%0d delivered", s));
  end
  drain();
endtask

// the per-request S5 check: B copies are discarded
task automatic t_s5_b();
  logic   [47:0] m;
  longint        t0;
  m = 48'h0200_0000_3100;
  for (int s = 4990; s <= 5000; s++) send_pair(m, 16'(s), 0);
  drain();
  t0 = cycle + 10;
  for (int s = 0; s < 8; s++) begin
    send_at(0, t0 + s * 1500, make_req(m, 16'(s), 4'hA, 1, 1));
    send_at(1, t0 + s * 1500 + 6900, make_req(m, 16'(s), 4'hB, 1, 1));
  end
  for (int s = 0; s < 8; s++) begin
    while (cycle < t0 + s * 1500 + 6900 + M_LATENCY + 1) @(posedge clk);
    expect_last(1, 0, 0, $sformatf("S5 B%0d discarded", s));
  end
  drain();
endtask

// ===========================================================================
// PRP test, wrong LAN, bad frames and enable
// ===========================================================================

task automatic t_prp();
  logic [47:0] m;
  m = 48'h0200_0000_4000;
  send_at(0, cycle + 2, make_req(m, 5, 4'hA, 1, 1, 64, 0, 0));
  drain();
  check(!seen_v[0].prp && seen_v[0].sub && seen_v[0].host, "bad suffix passes as non-PRP");
  send_at(0, cycle + 2, make_req(m, 5, 4'hA, 1, 1, 68, 1));
  drain();
  check(seen_v[0].prp, "tagged LSDUsize L - 22");
  begin
    dd_req_t r;
    r                = make_req(m, 6, 4'hA, 1, 1, 64);
    r.trailer[27:16] = 12'd47;
    send_at(0, cycle + 2, r);
    drain();
    check(!seen_v[0].prp && seen_v[0].seq == 0 && seen_v[0].lan_id == 0, "LSDUsize off by one");
    r                = make_req(m, 6, 4'hA, 1, 1, 17);
    r.trailer[27:16] = 12'hFFF;
    send_at(0, cycle + 2, r);
    drain();
    check(!seen_v[0].prp, "frame of 17 bytes");
    r                = make_req(m, 6, 4'hA, 1, 1, 18);
    r.trailer[27:16] = 12'h0;
    send_at(0, cycle + 2, r);
    drain();
    check(seen_v[0].prp, "frame of 18 bytes with LSDUsize 0");
  end
  // wrong LanId is processed as a frame of its port
  send_at(0, cycle + 2, make_req(m, 20, 4'hB, 1, 1));
  drain();
  check(seen_v[0].prp && seen_v[0].wrong && seen_v[0].sub, "wrong LAN processed");
  send_at(1, cycle + 2, make_req(m, 20, 4'h5, 1, 1));
  drain();
  check(seen_v[1].wrong && !seen_v[1].sub, "wrong LAN duplicate");
  // bad frames touch nothing
  send_at(0, cycle + 2, make_req(m, 21, 4'hA, 0, 1));
  drain();
  check(!seen_v[0].sub && !seen_v[0].host && seen_v[0].prp, "bad frame refused");
  one(1, m, 21, 1, 1, 1, "after a bad frame the number is new");
  check_counters();

  // disabled: both accepts, table untouched
  reg_write(ADDR_CTRL, 32'h0);
  one(0, m, 21, 1, 1, 1, "disabled: duplicate accepted");
  one(0, m, 22, 1, 1, 1, "disabled: new number");
  reg_write(ADDR_CTRL, 32'h1);
  one(1, m, 21, 1, 0, 0, "enabled: old state kept");
  one(1, m, 22, 1, 1, 1, "enabled: number sent while disabled is new");
  check_counters();
endtask

// ===========================================================================
// Sequence wrap
// ===========================================================================

task automatic t_wrap();
  logic [47:0] m;
  m = 48'h0200_0000_5000;
  for (int s = 65450; s < 65536 + 20; s++) send_pair(m, 16'(s), (s % 5) - 2);
  drain();
  one(1, m, 65534, 1, 0, 0, "late copy across the wrap");
  one(0, m, 65535 - 40, 1, 0, 0, "old copy across the wrap");
  one(0, m, 16'(65536 + 19 - 63), 1, 0, 0, "oldest window number after the wrap");
  one(0, m, 16'(65536 + 19 - 64), 1, 1, 1, "first number behind the window");
  check_counters();
endtask

// ===========================================================================
// Same frame on both ports at skews 0 to 8
// ===========================================================================

task automatic t_skew();
  for (int skew = -8; skew <= 8; skew++) begin
    logic [47:0] m;
    m = random_mac();
    for (int s = 0; s < 6; s++) begin
      int first;
      first = (skew < 0) ? 1 : 0;
      send_pair(m, 16'(1000 + s), skew);
      drain();
      check(
          seen_v[first].sub && seen_v[first].host && !seen_v[1-first].sub && !seen_v[1-first].host,
          $sformatf("skew %0d seq %0d: first copy only", skew, s));
    end
    // a different node and this one meet in the pipeline
    begin
      logic [47:0] other;
      other = random_mac();
      send_at(0, last_req[0] + M_SPACING, make_req(m, 2000, 4'hA, 1, 1));
      send_at(1, last_req[0] + (skew < 0 ? -skew : skew), make_req(other, 7, 4'hB, 1, 1));
      drain();
    end
  end
  check_counters();
endtask

// ===========================================================================
// Colliding MACs
// ===========================================================================

task automatic t_collide();
  logic [47:0] row   [$];
  logic [47:0] both  [$];
  logic [31:0] rdata;

  // six MACs in one set of bank 0
  for (int i = 0; i < 6; i++) row.push_back(maker.make(32'h0200_1000 + i, 8'h5A, 8'(i * 37)));
  foreach (row[i]) send_pair(row[i], 16'd10, 0);
  foreach (row[i]) send_pair(row[i], 16'd11, 3);
  foreach (row[i]) send_pair(row[i], 16'd10, -2);
  drain();
  check_reg(ADDR_STASH_USED, 32'(model.stash_used()), "STASH_USED after six in one set");

  // 25 MACs in one set of each bank: eight ways, sixteen stash entries, one full
  for (int i = 0; i < 25; i++) both.push_back(maker.make(32'h0200_2000 + i, 8'hC3, 8'h3C));
  foreach (both[i]) send_pair(both[i], 16'd500, 0);
  drain();
  check_reg(ADDR_STASH_USED, 32'd16, "STASH_USED full");
  check(model.count[C_FULL] == 2, "25th node finds the table full on both copies");
  for (int s = 501; s < 504; s++) begin
    foreach (both[i]) send_pair(both[i], 16'(s), (i % 9) - 4);
  end
  drain();
  check_counters();

  // a node whose bank-0 set is full goes to bank 1
  begin
    logic [47:0] m;
    m = maker.make(32'h0200_3000, 8'hC3, 8'h11);
    send_pair(m, 5, 0);
    send_pair(m, 5, 1);
    drain();
  end

  // after the forget time the old nodes count as free
  reg_write(ADDR_FORGET, 32'd3);
  advance_ms(4);
  for (int i = 0; i < 6; i++) begin
    logic [47:0] m;
    m = maker.make(32'h0200_4000 + i, 8'hC3, 8'h3C);
    send_pair(m, 16'd1, 0);
  end
  drain();
  foreach (both[i]) send_pair(both[i], 16'd600, 0);
  drain();
  check_counters();
  reg_write(ADDR_FORGET, 32'd400);
endtask

// ===========================================================================
// A population of 1,024 nodes
// ===========================================================================

task automatic t_population(int rounds);
  logic [47:0] macs[1024];
  logic [15:0] seqs[1024];
  foreach (macs[i]) begin
    macs[i] = random_mac();
    seqs[i] = 16'($urandom());
  end
  for (int r = 0; r < rounds; r++) begin
    foreach (macs[i]) begin
      int skew;
      skew = $urandom_range(0, 20) - 10;
      send_pair(macs[i], seqs[i], skew, $urandom_range(0, 9) != 0, $urandom_range(0, 9) != 0);
      seqs[i] = seqs[i] + 1;
    end
  end
  drain();
  check_reg(ADDR_STASH_USED, 32'(model.stash_used()), "STASH_USED of the population");
  check_counters();
  $display("population: %0d entries, %0d in the stash, %0d table full", model.valid_entries(),
           model.stash_used(), model.count[C_FULL]);
endtask

// ===========================================================================
// Reboot within and beyond the forget time
// ===========================================================================

task automatic t_reboot();
  logic [47:0] m;
  m = 48'h0200_0000_6000;
  for (int s = 3000; s < 3010; s++) send_pair(m, 16'(s), 1);
  drain();
  advance_ms(100);
  // within the forget time: the other LAN confirms
  for (int s = 0; s < 10; s++) begin
    send_pair(m, 16'(s), 2);
    drain();
    check(seen_v[0].sub && !seen_v[1].sub, $sformatf("reboot within forget, pair %0d once", s));
  end
  // beyond the forget time: new node
  advance_ms(401);
  for (int s = 0; s < 5; s++) begin
    send_pair(m, 16'(100 + s), -1);
    drain();
    check(seen_v[1].sub && !seen_v[0].sub, $sformatf("reboot beyond forget, pair %0d once", s));
  end
  // a restart seen on one LAN only is delivered and never refreshes
  for (int s = 0; s < 20; s++) one(0, m, 16'(40000 + s), 1, 1, 1, "one-LAN restart");
  advance_ms(399);
  one(0, m, 16'(40020), 1, 1, 1, "one-LAN restart after 399 ms");
  advance_ms(2);
  one(0, m, 16'(40021), 1, 1, 1, "node expired and new");
  one(1, m, 16'(40021), 1, 0, 0, "new window works");
  check_counters();
endtask

// ===========================================================================
// Backlog of a returning LAN
// ===========================================================================

task automatic t_backlog();
  logic [47:0] m;
  m = 48'h0200_0000_7000;
  for (int s = 0; s < 200; s++) begin
    send_one(0, m, 16'(s));
    if (s < 80) send_one(1, m, 16'(s));
  end
  drain();
  // B returns with frames 80 to 199 late, live pairs continue
  for (int s = 80; s < 200; s++) begin
    send_one(1, m, 16'(s));
    send_pair(m, 16'(200 + s - 80), 0);
  end
  drain();
  one(1, m, 16'(200 + 119), 1, 0, 0, "window was not moved back");
  one(0, m, 16'(200 + 60), 1, 0, 0, "older live number still seen");
  check_counters();
endtask

// ===========================================================================
// Aging sweep with a fast tick
// ===========================================================================

// an expired entry met by a port access before the sweep reaches its set is
// replaced, and only the sweep counts entries as aged out
task automatic t_aged_access();
  logic [47:0] node;
  node = maker.make(32'h0500_0000, 8'hF0, 8'hF1);
  reg_write(ADDR_FORGET, 32'd5);
  reg_write(ADDR_AGED_OUT, 0);
  send_pair(node, 16'd0, 0);
  drain();
  set_tick_period(50);
  wait_cycles(50 * 8);
  set_tick_period(0);
  send_pair(node, 16'd100, 0);
  drain();
  check_reg(ADDR_AGED_OUT, 32'd0, "a port access does not count an expired entry as aged out");
  check_counters();
endtask

task automatic t_aging();
  logic [47:0] nodes [$];
  logic [31:0] rdata;
  reg_write(ADDR_FORGET, 32'd5);
  for (int i = 0; i < 20; i++) nodes.push_back(maker.make(32'h0300_0000 + i, 8'h21, 8'h12));
  for (int i = 0; i < 30; i++) nodes.push_back(random_mac());
  foreach (nodes[i]) send_pair(nodes[i], 16'(i), 0);
  drain();
  check_reg(ADDR_STASH_USED, 32'd12, "stash holds the colliding nodes");
  reg_write(ADDR_AGED_OUT, 0);
  check(model.valid_entries() == 50, "fifty entries");
  // one tick every 50 cycles for a whole sweep of 256 sets
  set_tick_period(50);
  wait_cycles(256 * 2048 + 4096);
  set_tick_period(0);
  wait_cycles(10);
  check_reg(ADDR_AGED_OUT, 32'd50, "every entry aged out");
  check_reg(ADDR_STASH_USED, 32'd0, "stash empty");
  foreach (nodes[i]) send_pair(nodes[i], 16'(i), 0);
  check_counters();
  reg_write(ADDR_FORGET, 32'd400);
endtask

// ===========================================================================
// Last-seen stamps across their wrap
// ===========================================================================

// Without the sweep, a node silent for 65,536 ms would look like one seen
// 10 ms ago, and its old numbers would be discarded.
task automatic t_stamp_wrap();
  logic [47:0] nodes[$];
  for (int i = 0; i < 20; i++) nodes.push_back(maker.make(32'h0400_0000 + i, 8'h44, 8'h55));
  for (int i = 0; i < 20; i++) nodes.push_back(random_mac());
  foreach (nodes[i]) send_pair(nodes[i], 16'(i), 0);
  drain();
  advance_ms(65536 + 10, 20);
  foreach (nodes[i]) begin
    one(1, nodes[i], 16'(i), 1, 1, 1, $sformatf("node %0d is new after 65,546 ms", i));
  end
  check_reg(ADDR_AGED_OUT, 32'd40, "every entry aged out before the wrap");
  check_counters();
endtask

// ===========================================================================
// Random traffic
// ===========================================================================

task automatic t_random(int steps, int node_n);
  logic [47:0] macs[$];
  logic [15:0] seqs[$];
  for (int i = 0; i < node_n; i++) begin
    if (i % 4 == 0) macs.push_back(maker.make($urandom(), 8'h77, 8'($urandom())));
    else macs.push_back(random_mac());
    seqs.push_back(16'($urandom()));
  end
  reg_write(ADDR_FORGET, 32'($urandom_range(3, 40)));
  set_tick_period($urandom_range(100, 3000));
  for (int step = 0; step < steps; step++) begin
    int      i;
    int      kind;
    int      skew;
    dd_req_t r;
    i = $urandom_range(0, node_n - 1);
    kind = $urandom_range(0, 99);
    skew = ($urandom_range(0, 3) == 0) ?
        ($urandom_range(0, 4000) - 2000) : ($urandom_range(0, 16) - 8);
    if (kind < 55) begin
      send_pair(macs[i], seqs[i], skew, $urandom_range(0, 5) != 0, $urandom_range(0, 5) != 0);
      seqs[i] += 1;
    end else if (kind < 65) begin
      send_one($urandom_range(0, 1), macs[i], seqs[i], $urandom_range(0, 3) != 0);
      seqs[i] += 1;
    end else if (kind < 72) begin
      send_pair(macs[i], 16'(seqs[i] - $urandom_range(1, 100)), skew);
    end else if (kind < 76) begin
      seqs[i] = seqs[i] + 16'($urandom_range(10, 40000));
    end else if (kind < 80) begin
      seqs[i] = 16'($urandom());
    end else if (kind < 85) begin
      r = make_req(
          macs[i],
          seqs[i],
          ($urandom_range(
              0, 1
          ) != 0) ? 4'hA : 4'hB,
          $urandom_range(
              0, 3
          ) != 0,
          $urandom_range(
              0, 1
          ),
          $urandom_range(
              60, 200
          ),
          $urandom_range(
              0, 1
          ),
          $urandom_range(
              0, 1)
      );
      send_at($urandom_range(0, 1), cycle + 2, r);
    end else if (kind < 90) begin
      r = make_req(macs[i], seqs[i], ($urandom_range(0, 1) != 0) ? 4'hA : 4'hB, 0, 1);
      send_at($urandom_range(0, 1), cycle + 2 + $urandom_range(0, 3), r);
    end else if (kind < 98) begin
      send_pair(macs[i], seqs[i], 0);
      send_pair(macs[i], seqs[i], 0);
      seqs[i] += 1;
    end else if (kind < 99) begin
      drain();
      reg_write(ADDR_CTRL, 32'($urandom_range(0, 3) != 0));
    end else begin
      int forget;
      drain();
      // a larger value would revive entries that the sweep may or may not
      // have removed yet, which the specification leaves open
      forget = $urandom_range(3, 40);
      if (forget <= model.forget || model.expired_entries(ticks_upto(cycle + 4)) == 0) begin
        reg_write(ADDR_FORGET, 32'(forget));
      end
    end
    if ($urandom_range(0, 9) == 0) wait_cycles($urandom_range(0, 200));
  end
  drain();
  set_tick_period(0);
  reg_write(ADDR_CTRL, 32'h1);
  check_counters();
endtask

// ===========================================================================
// Reset in the middle of traffic
// ===========================================================================

task automatic t_reset();
  logic [47:0] m;
  m = 48'h0200_0000_8000;
  for (int round = 0; round < 3; round++) begin
    for (int s = 0; s < 30; s++) send_pair(m, 16'(s), $urandom_range(0, 6) - 3);
    wait_cycles($urandom_range(100, 600));
    do_reset($urandom_range(1, 5));
    check_counters();
    // requests in the clear time pass
    for (int s = 0; s < 4; s++) send_pair(m, 16'(s), 0);
    drain();
    check(seen_v[0].sub && seen_v[1].sub, "both copies pass while the table is cleared");
    wait_ready();
    for (int s = 0; s < 10; s++) send_pair(m, 16'(s), 1);
    drain();
    check_counters();
  end
endtask

// ===========================================================================
// Stash use of random populations, on the model's placement
// ===========================================================================

task automatic t_overflow_mc(int populations);
  int hist [17];
  int most;
  foreach (hist[i]) hist[i] = 0;
  most = 0;
  for (int p = 0; p < populations; p++) begin
    int used;
    model.reset();
    for (int n = 0; n < 1024; n++) begin
      bit sub;
      bit host;
      model.table_decide(0, random_mac(), 0, 1, 0, sub, host);
    end
    used = model.stash_used();
    hist[used]++;
    if (used > most) most = used;
    check(model.count[C_FULL] == 0, "a population of 1,024 found the table full");
  end
  for (int i = 0; i <= 16; i++) begin
    if (hist[i] != 0)
      $display("stash entries %0d: %0d of %0d populations", i, hist[i], populations);
  end
  $display("MEASURE dd_stash_populations %0d populations (most stash entries used %0d)",
           populations - hist[0], most);
  model.reset();
endtask

// ===========================================================================
// Cases found by the message model
// ===========================================================================

task automatic t_model_cases();
  logic [47:0] m;

  // A new stream across half the number space with a passed copy: 33,768 is
  // behind base 1,001 and opens the trial, 33,767 is ahead but falls in the
  // trial window, so the trial rows come first and no frame is delivered twice.
  m = 48'h0200_0000_8000;
  send_pair(m, 16'd1001, 0);
  advance_ms(M_QUIET);
  one(0, m, 16'(1001 + 32768), 1, 1, 1, "half space: C5 opens the trial");
  one(1, m, 16'(1001 + 32767), 1, 1, 1, "half space: C3 before C4");
  one(1, m, 16'(1001 + 32768), 1, 0, 0, "half space: C2 confirms");
  one(0, m, 16'(1001 + 32767), 1, 0, 0, "half space: C1 after the confirm");

  // A trial left by a one-LAN backlog is closed by the next live frame, so a
  // later restart confirms its own numbers and reaches 4,900 as a new frame.
  m = 48'h0200_0000_8100;
  for (int s = 4990; s <= 5000; s++) send_pair(m, 16'(s), 0);
  drain();
  one(1, m, 16'd4900, 1, 1, 1, "backlog: C5 opens a trial");
  one(0, m, 16'd5001, 1, 1, 1, "backlog: C4 closes the trial");
  one(1, m, 16'd5001, 1, 0, 0, "backlog: live copy");
  advance_ms(M_QUIET);
  one(0, m, 16'd4895, 1, 1, 1, "restart: C5 opens a new trial");
  one(1, m, 16'd4895, 1, 0, 0, "restart: C2 confirms 4,895");
  for (int s = 4896; s <= 4900; s++) begin
    one(0, m, 16'(s), 1, 1, 1, $sformatf("restart: %0d delivered", s));
    one(1, m, 16'(s), 1, 0, 0, $sformatf("restart: %0d once", s));
  end

  // Limit: a restart inside the window within the forget time meets the old
  // seen and stored bits and is discarded.
  m = 48'h0200_0000_8200;
  for (int s = 4990; s <= 5000; s++) send_pair(m, 16'(s), 0);
  drain();
  one(0, m, 16'd4995, 1, 0, 0, "limit: restart inside the window is discarded");

  // Limit: an old-stream copy lost on LAN A and late on LAN B after a restart
  // moves the window ahead and closes the trial; frame 0 is delivered twice.
  m = 48'h0200_0000_8300;
  for (int s = 4990; s <= 5000; s++) send_pair(m, 16'(s), 0);
  drain();
  one(0, m, 16'd0, 1, 1, 1, "late old copy: C5 opens the trial");
  one(1, m, 16'd5001, 1, 1, 1, "late old copy: C4 closes it");
  one(1, m, 16'd0, 1, 1, 1, "late old copy: frame 0 again");
  one(0, m, 16'd1, 1, 1, 1, "late old copy: C5 moves the trial");
  one(1, m, 16'd1, 1, 0, 0, "late old copy: C2 confirms");

  // Limit: a restart with LAN B a whole window behind; B0 falls behind the
  // trial, opens it again and is delivered again.
  m = 48'h0200_0000_8400;
  for (int s = 4990; s <= 5000; s++) send_pair(m, 16'(s), 0);
  drain();
  for (int s = 0; s <= 64; s++) one(0, m, 16'(s), 1, 1, 1, $sformatf("skew 64: A%0d", s));
  one(1, m, 16'd0, 1, 1, 1, "skew 64: B0 delivered again");
  check_counters();
endtask

// ===========================================================================
// Restart at LAN skews up to the window
// ===========================================================================

// The lagging LAN delivers frame n after the leading LAN has delivered frame
// n + skew. Every frame of the old and the new stream must reach the host and
// supervision exactly once, from the leading LAN. Each skew runs once with the
// node quiet before it restarts, so the lagging LAN confirms the trial, and
// once right after the old stream, so the trial is followed unconfirmed.
task automatic t_restart_skew();
  int skews[4] = '{15, 16, 40, 63};
  foreach (skews[k]) begin
    for (int scenario = 0; scenario < 2 * PORT_N; scenario++) begin
      int          lead;
      bit          quiet;
      logic [47:0] m;
      int          skew;
      int          length;
      int          host_n [int];
      int          sub_n  [int];
      longint      at;
      lead   = scenario % PORT_N;
      quiet  = scenario / PORT_N;
      skew   = skews[k];
      length = skew + 40;
      m      = random_mac();
      log_q.delete();
      for (int s = 4990; s <= 5000; s++) send_pair(m, 16'(s), 0);
      drain();
      if (quiet) advance_ms(M_QUIET);
      log_q.delete();

      at = cycle + 4;
      for (int s = 0; s <= skew; s++) begin
        send_at(lead, at, make_req(m, 16'(s), lead == 0 ? 4'hA : 4'hB, 1, 1));
        at = last_req[lead] + M_SPACING;
      end
      for (int s = 0; s < length; s++) begin
        send_at(1 - lead, at, make_req(m, 16'(s), lead == 0 ? 4'hB : 4'hA, 1, 1));
        if (s + skew + 1 < length) begin
          send_at(lead, at + 1 + (s % 9), make_req(m, 16'(s + skew + 1), lead == 0 ? 4'hA : 4'hB,
                                               1, 1));
        end
        at = last_req[1-lead] + M_SPACING;
      end
      drain();

      foreach (log_q[i]) begin
        int s;
        s = log_q[i].v.seq;
        check(log_q[i].v.prp, "restart: PRP frame");
        if (!host_n.exists(s)) begin
          host_n[s] = 0;
          sub_n[s]  = 0;
        end
        host_n[s] += log_q[i].v.host;
        sub_n[s]  += log_q[i].v.sub;
        if (log_q[i].port == lead) begin
          check(log_q[i].v.host && log_q[i].v.sub, $sformatf(
                "skew %0d lead %0d quiet %0d: leading copy of %0d refused", skew, lead, quiet, s));
        end
      end
      for (int s = 0; s < length; s++) begin
        check(host_n.exists(s) && host_n[s] == 1 && sub_n[s] == 1, $sformatf(
              "skew %0d lead %0d quiet %0d: frame %0d reached the host %0d and supervision %0d times",
              skew,
              lead,
              quiet,
              s,
              host_n.exists(s) ? host_n[s] : 0,
              sub_n.exists(s) ? sub_n[s] : 0
              ));
      end
    end
  end
  check_counters();
endtask

// ===========================================================================
// PRP test with the VLAN tag flag
// ===========================================================================

// A frame whose LSDUsize fits only the rule of the other tag state is no PRP
// frame and touches no node entry; the same frames with the right flag are.
task automatic t_vlan();
  logic [47:0] m;
  logic [31:0] nodes;
  dd_req_t     r;
  m = 48'h0200_0000_9000;
  reg_read(ADDR_NODE_NEW, nodes);

  r      = make_req(m, 7, 4'hA, 1, 1, 68, 0);
  r.vlan = 1'b1;
  send_at(0, cycle + 2, r);
  drain();
  check(!seen_v[0].prp && seen_v[0].sub && seen_v[0].host && seen_v[0].seq == 0,
        "tagged frame with the untagged LSDUsize passes as non-PRP");
  r      = make_req(m, 7, 4'hB, 1, 1, 68, 1);
  r.vlan = 1'b0;
  send_at(1, cycle + 2, r);
  drain();
  check(!seen_v[1].prp && seen_v[1].sub && seen_v[1].host && seen_v[1].seq == 0,
        "untagged frame with the tagged LSDUsize passes as non-PRP");
  check(model.valid_entries() == 0, "model: no entry after non-PRP frames");
  check_reg(ADDR_NODE_NEW, nodes, "NODE_NEW after non-PRP frames");
  check_reg(ADDR_STASH_USED, 0, "STASH_USED after non-PRP frames");

  // the node is still new, so both numbers are taken as first copies
  send_at(0, cycle + 2, make_req(m, 7, 4'hA, 1, 1, 68, 1));
  drain();
  check(seen_v[0].prp && seen_v[0].sub && seen_v[0].host && seen_v[0].seq == 7,
        "tagged frame with the tagged LSDUsize is a new PRP node");
  check_reg(ADDR_NODE_NEW, nodes + 1, "NODE_NEW after the tagged frame");
  send_at(1, cycle + 2, make_req(m, 7, 4'hB, 1, 1, 68, 0));
  drain();
  check(seen_v[1].prp && !seen_v[1].sub && !seen_v[1].host,
        "untagged frame with the untagged LSDUsize is its duplicate");
  check_counters();
endtask

// ===========================================================================
// Late pair, stale trial and restart before the node is quiet
// ===========================================================================

// Both copies of frame 1,000 come 100 frames late while the node is live. The
// first opens a trial and is delivered again, as any frame behind the window
// is, and the second must not confirm it: the window stays at 1,100, so the
// late copy of 1,100 and the frames after it are delivered once.
task automatic t_late_pair();
  logic [47:0] m;
  m = 48'h0200_0000_9000;
  for (int s = 1000; s < 1100; s++) send_pair(m, 16'(s), 0);
  send_one(0, m, 16'd1100);
  drain();
  one(0, m, 16'd1000, 1, 1, 1, "late pair: A copy behind the window");
  one(1, m, 16'd1000, 1, 0, 0, "late pair: B copy is a duplicate");
  one(1, m, 16'd1100, 1, 0, 0, "late pair: B copy of 1,100 is still a duplicate");
  one(0, m, 16'd1101, 1, 1, 1, "late pair: next frame on A");
  one(1, m, 16'd1101, 1, 0, 0, "late pair: next frame on B");

  // the same with LAN B first
  for (int s = 1102; s < 1200; s++) send_pair(m, 16'(s), 0);
  drain();
  one(1, m, 16'd1110, 1, 1, 1, "late pair B first: B copy behind the window");
  one(0, m, 16'd1110, 1, 0, 0, "late pair B first: A copy is a duplicate");
  one(0, m, 16'd1199, 1, 0, 0, "late pair B first: window stayed at 1,199");
  check_counters();
endtask

// LAN B returns with a backlog tail after the node has gone silent, which
// leaves a trial of old numbers with LAN B's bits. The node reboots after
// more than the quiet time and restarts at a number inside that trial, first
// on LAN A. The trial has had no decision for longer than its life, so the
// first copy opens a new trial instead of confirming the old one.
task automatic t_stale_trial();
  logic [47:0] m;
  m = 48'h0200_0000_9100;
  for (int s = 5000; s < 5100; s++) send_pair(m, 16'(s), 0);
  drain();
  for (int s = 4990; s < 5000; s++) one(1, m, 16'(s), 1, 1, 1, "backlog tail on B");
  advance_ms(M_QUIET + 50);
  one(0, m, 16'd4995, 1, 1, 1, "restart: A4995 reaches host and supervision");
  one(1, m, 16'd4995, 1, 0, 0, "restart: B4995 confirms");
  for (int s = 4996; s < 5010; s++) begin
    one(0, m, 16'(s), 1, 1, 1, $sformatf("restart: A%0d delivered", s));
    one(1, m, 16'(s), 1, 0, 0, $sformatf("restart: B%0d once", s));
  end

  // a trial of the same kind within its life still counts
  for (int s = 5010; s < 5110; s++) send_pair(m, 16'(s), 0);
  drain();
  advance_ms(M_QUIET);
  one(1, m, 16'd4000, 1, 1, 1, "restart within the trial life: B opens the trial");
  advance_ms(M_TRIAL_LIFE);
  one(0, m, 16'd4000, 1, 0, 0, "restart within the trial life: A confirms");
  one(0, m, 16'd4001, 1, 1, 1, "restart within the trial life: next frame");
  check_counters();
endtask

// A node restarts without the quiet time, LAN B two frames behind. Its trial
// is followed with each pair delivered once, and once the main window has
// been quiet for the quiet time the next copy of the lagging LAN confirms it.
// Ticks come between the frames, well inside the trial life.
task automatic t_quick_restart();
  logic [47:0] m;
  m = 48'h0200_0000_9200;
  for (int s = 3000; s < 3010; s++) send_pair(m, 16'(s), 0);
  drain();
  for (int s = 0; s < 30; s++) begin
    send_one(0, m, 16'(s));
    drain();
    check(seen_v[0].sub && seen_v[0].host, $sformatf("quick restart: A%0d delivered", s));
    if (s >= 2) begin
      send_one(1, m, 16'(s - 2));
      drain();
      check(!seen_v[1].sub && !seen_v[1].host, $sformatf("quick restart: B%0d discarded", s - 2));
    end
    advance_ms(6);
  end
  check(model.row_hits.exists(ROW_C2) && model.row_hits[ROW_C2] == 1,
        "quick restart: the trial was confirmed once");
  one(1, m, 16'd28, 1, 0, 0, "quick restart: B28 discarded");
  one(1, m, 16'd30, 1, 1, 1, "quick restart: B30 delivered in the main window");
  check_counters();
endtask

// ===========================================================================
// Far frame and copy of the pair decided in one cycle
// ===========================================================================

// Each case starts from a reset, so the unit's own watcher takes the pair s
// that both LANs send in one cycle. LAN far_port then sends s + jump and the
// other LAN the copy of s again, lag cycles later. The expected verdicts and
// counters are those of the rule table. Port A is decided first in a cycle,
// so with both frames in one cycle and the far frame on LAN B, the copy is
// decided first and meets the window at s (C1). Otherwise the far frame moves
// base to s + jump (C4), and the copy is delivered again when that leaves it
// 64 or more behind (C5) and is a duplicate when not (C1).
task automatic far_case(int far_port, int jump, int lag, logic [15:0] s);
  logic   [47:0] m;
  logic   [15:0] far;
  logic   [ 3:0] far_lan;
  logic   [ 3:0] copy_lan;
  longint        at;
  bit            again;
  int            host_n   [2];
  int            sub_n    [2];
  string         what;
  m        = 48'h0200_0000_A000;
  far      = s + 16'(jump);
  far_lan  = (far_port == PORT_A) ? 4'hA : 4'hB;
  copy_lan = (far_port == PORT_A) ? 4'hB : 4'hA;
  again    = !((far_port == PORT_B) && (lag == 0)) && (jump >= 64);
  what     = $sformatf("far %0d on port %0d, copy of %0d %0d cycles later", far, far_port, s, lag);
  host_n   = '{0, 0};
  sub_n    = '{0, 0};

  do_reset();
  wait_ready();
  log_q.delete();
  send_pair(m, s, 0);
  at = cycle + 2;
  for (int port = 0; port < PORT_N; port++) begin
    if (last_req[port] + M_SPACING > at) at = last_req[port] + M_SPACING;
  end
  send_at(far_port, at, make_req(m, far, far_lan, 1, 1));
  send_at(1 - far_port, at + lag, make_req(m, s, copy_lan, 1, 1));
  drain();

  // deliveries of the design
  foreach (log_q[i]) begin
    check(log_q[i].v.prp && ((log_q[i].v.seq == s) || (log_q[i].v.seq == far)),
          $sformatf("%s: verdict of an unknown frame %0d", what, log_q[i].v.seq));
    if (log_q[i].v.seq == s) begin
      host_n[0] += log_q[i].v.host;
      sub_n[0]  += log_q[i].v.sub;
    end else begin
      host_n[1] += log_q[i].v.host;
      sub_n[1]  += log_q[i].v.sub;
    end
  end
  check(log_q.size() == 4, $sformatf("%s: %0d verdicts", what, log_q.size()));
  check(host_n[0] == 1 + again && sub_n[0] == 1 + again, $sformatf(
        "%s: %0d reached the host %0d and supervision %0d times, expected %0d",
        what,
        s,
        host_n[0],
        sub_n[0],
        1 + again
        ));
  check(host_n[1] == 1 && sub_n[1] == 1, $sformatf(
        "%s: %0d reached the host %0d and supervision %0d times, expected 1",
        what,
        far,
        host_n[1],
        sub_n[1]
        ));

  // N1 and C1 for the pair, then C4 and C5 or C1 and C4
  check_counters();
  check_reg(ADDR_NODE_NEW, 32'd1, {what, ": NODE_NEW"});
  check_reg(ADDR_DUPLICATE, again ? 32'd1 : 32'd2, {what, ": DUPLICATE"});
  check_reg(ADDR_OUT_OF_WINDOW, again ? 32'd1 : 32'd0, {what, ": OUT_OF_WINDOW"});
endtask

// The first frames after a reset: s on LAN A and s + jump on LAN B in one
// cycle, so the watcher takes s from port A and port B's frame is decided
// right after it. A later copy of s on LAN A is delivered again when s + jump
// left it 64 or more behind (N1, C4, C5) and is a duplicate when not (N1, C4,
// C1).
task automatic pick_case(int jump);
  logic  [47:0] m;
  logic  [15:0] s;
  bit           again;
  int           host_n;
  int           sub_n;
  string        what;
  m      = 48'h0200_0000_A100;
  s      = 16'd2000;
  again  = jump >= 64;
  what   = $sformatf("first frames %0d and %0d", s, s + 16'(jump));
  host_n = 0;
  sub_n  = 0;

  do_reset();
  wait_ready();
  log_q.delete();
  send_at(PORT_A, cycle + 2, make_req(m, s, 4'hA, 1, 1));
  send_at(PORT_B, cycle + 2, make_req(m, s + 16'(jump), 4'hB, 1, 1));
  send_at(PORT_A, cycle + 2 + M_SPACING, make_req(m, s, 4'hA, 1, 1));
  drain();

  foreach (log_q[i]) begin
    check(log_q[i].v.prp, $sformatf("%s: PRP frame", what));
    if (log_q[i].v.seq == s) begin
      host_n += log_q[i].v.host;
      sub_n  += log_q[i].v.sub;
    end else begin
      check(log_q[i].v.host && log_q[i].v.sub, $sformatf("%s: B frame refused", what));
    end
  end
  check(log_q.size() == 3, $sformatf("%s: %0d verdicts", what, log_q.size()));
  check(host_n == 1 + again && sub_n == 1 + again, $sformatf(
        "%s: %0d reached the host %0d and supervision %0d times, expected %0d",
        what,
        s,
        host_n,
        sub_n,
        1 + again
        ));
  check_counters();
  check_reg(ADDR_NODE_NEW, 32'd1, {what, ": NODE_NEW"});
  check_reg(ADDR_DUPLICATE, again ? 32'd0 : 32'd1, {what, ": DUPLICATE"});
  check_reg(ADDR_OUT_OF_WINDOW, again ? 32'd1 : 32'd0, {what, ": OUT_OF_WINDOW"});
endtask

task automatic t_far_same_cycle();
  // far frame on A, copy on B in the same cycle
  far_case(PORT_A, 64, 0, 16'd1000);
  far_case(PORT_A, 65, 0, 16'd1000);
  far_case(PORT_A, 64, 0, 16'd65500);

  // a jump inside the window, and the copy a cycle or a request spacing later
  far_case(PORT_A, 63, 0, 16'd1000);
  far_case(PORT_A, 64, 1, 16'd1000);
  far_case(PORT_A, 64, M_SPACING, 16'd1000);

  // far frame on B: in the same cycle the copy on A comes first
  far_case(PORT_B, 64, 0, 16'd1000);
  far_case(PORT_B, 65, 0, 16'd1000);
  far_case(PORT_B, 64, 1, 16'd1000);

  // far frame on B in the cycle that picks the pair on A
  pick_case(64);
  pick_case(65);
  pick_case(63);
endtask

// ===========================================================================
// Dispatch
// ===========================================================================

task automatic run_test(string name);
  maker = new();
  wait_ready();
  case (name)
    "regs":        t_regs();
    "directed": begin
      t_rows();
      t_s2();
      t_s5();
      t_s5_b();
      t_prp();
      t_wrap();
      check_counters();
    end
    "skew":        t_skew();
    "model_cases": t_model_cases();
    "collide":     t_collide();
    "population":  t_population(6);
    "reboot":      t_reboot();
    "restart_skew": t_restart_skew();
    "vlan":        t_vlan();
    "late_pair":   t_late_pair();
    "stale_trial": t_stale_trial();
    "quick_restart": t_quick_restart();
    "far_same_cycle": t_far_same_cycle();
    "backlog":     t_backlog();
    "aging":       t_aging();
    "aged_access": t_aged_access();
    "stamp_wrap":  t_stamp_wrap();
    "random":      t_random(20000, 24);
    "random_big":  t_random(20000, 300);
    "reset":       t_reset();
    "overflow_mc": t_overflow_mc(15000);
    default:       fail($sformatf("unknown test %s", name));
  endcase
endtask
