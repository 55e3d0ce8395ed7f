// =============================================================================
// tbr_prp_tb_tx_tests.svh : top-level tests of the transmit path
// =============================================================================

// ===========================================================================
// Helpers
// ===========================================================================

int host_tx_ordinal;
int host_tx_next_seq;

// queues a host frame and the frames each LAN is expected to send for it
task automatic host_send(bytes_t data, logic [1:0] lans, bit no_rct = 0, bit stamp = 0,
                         logic [7:0] tag = 0);
  host_tx_expect        item;
  logic          [11:0] user;
  user      = {tag, stamp, no_rct, lans};
  item      = new();
  item.id   = host_tx_ordinal++;
  item.data = data;
  item.user = user;
  item.seq  = no_rct ? -1 : host_tx_next_seq;
  if (data.size() >= 14 && data.size() <= 1518 && lans != 0) begin
    if (!no_rct) host_tx_next_seq = (host_tx_next_seq + 1) % 65536;
    if (lans[0]) tx_check.host_queue_a.push_back(item);
    if (lans[1]) tx_check.host_queue_b.push_back(item);
  end
  void'(host_source.queue_frame(data, user));
endtask

task automatic wait_tx_idle(real timeout_ns = 2000000.0);
  realtime limit;
  limit = $realtime + timeout_ns;
  while (host_source.pending.size() > 0 || tx_check.pending_host() > 0) begin
    @(posedge core_clk);
    if ($realtime > limit) begin
      fail($sformatf(
           "%0d host frames never sent, %0d not taken by the block",
           tx_check.pending_host(),
           host_source.pending.size()
           ));
      if (host_source.current != null && !host_source.current.done) begin
        $display("  host frame in progress: %0d bytes, tuser %03x",
                 host_source.current.data.size(), host_source.current.user);
      end
      break;
    end
  end
  wait_ns(2000.0);
endtask

task automatic check_tx_counters(int host_frames, int host_errors);
  reg_expect("TX.TX_FRAMES_A", tx_check.sfds[0]);
  reg_expect("TX.TX_FRAMES_B", tx_check.sfds[1]);
  reg_expect("TX.FRAGMENTS_A", tx_check.fragments[0]);
  reg_expect("TX.FRAGMENTS_B", tx_check.fragments[1]);
  reg_expect("TX.UNDERRUNS_A", 0);
  reg_expect("TX.UNDERRUNS_B", 0);
  reg_expect("TX.HOST_FRAMES", host_frames);
  reg_expect("TX.HOST_ERRORS", host_errors);
endtask

// ===========================================================================
// Trip input to the first SFD on both LANs
// ===========================================================================

task automatic test_tx_trip_latency();
  lans_up();
  pub_setup(0, "tpl_small", 2'b11, 64'd1_000_000, 64'd8_000_000, 2, 0);
  pub_setup(1, "tpl_large", 2'b11, 64'd1_000_000, 64'd8_000_000, 2, 5);
  pub_setup(2, "tpl_tagged", 2'b01, 64'd1_000_000, 64'd8_000_000, 3, 7);
  for (int round = 0; round < 24; round++) begin
    int trip_input;
    trip_input = (round % 3 == 0) ? 0 : ((round % 3 == 1) ? 5 : 7);
    wait_ns(real'(rng.range(9000, 14000)) + rng.uniform() * 8.0);
    trip_pulse(trip_input, real'(rng.range(5, 200)));
  end
  wait_ns(5000.0);
  check(tx_check.first_copies == 24 + 16, $sformatf(
        "%0d first copies seen, 40 expected", tx_check.first_copies));
  $display("MEASURE trip_to_sfd_ns %0.1f ns (target 400)", tx_check.worst_trip_ns);
  check_tx_counters(0, 0);
endtask

// ===========================================================================
// Copies 1 to 20 against their ideal times
// ===========================================================================

task automatic test_tx_copy_timing();
  lans_up();
  pub_setup(4, "tpl_medium", 2'b11, 64'd4_000, 64'd256_000, 2, 3);
  set_ptp_time(32'h5F00_0000, 30'd100_000_000);
  wait_ns(1000.0 + rng.uniform() * 50.0);
  trip_pulse(3, 30.0);

  // PTP time stepped backward while copies are pending moves none of them
  wait_ns(130_000.0);
  reg_write("CLK.STEP_NS", -32'sd300_000_000);
  sync_ptp_offset();

  // copy 20 is due 3,836 us after the event
  wait_ns(3_836_000.0 - 130_000.0 + 10_000.0);
  check(tx_check.copies_checked >= 40, $sformatf(
        "%0d copies checked, copies 1 to 20 on both LANs expected", tx_check.copies_checked));
  $display("MEASURE copy_timing_error_ns %0.2f ns (target 16)", tx_check.worst_copy_ns);
  check_tx_counters(0, 0);
endtask

// ===========================================================================
// Host frames
// ===========================================================================

task automatic test_tx_host();
  int host_frames;
  int host_errors;
  host_frames = 0;
  host_errors = 0;
  lans_up();
  host_source.gap_percent = 30;
  for (int index = 0; index < 60; index++) begin
    bytes_t       data;
    int           size;
    logic   [1:0] lans;
    bit           no_rct;
    size = (index < 4) ? 14 + index : rng.range(14, 1518);
    if (index == 4) size = 1518;
    lans   = 2'(rng.range(1, 3));
    no_rct = rng.chance(20);
    data   = ethernet(48'h01_0C_CD_04_00_01, node_mac(200 + index), 16'h88B5, size - 14, 8'(index));
    host_send(data, lans, no_rct);
    host_frames++;
  end

  // frames the host path drops
  begin
    bytes_t data;
    data = ethernet(HOST_MAC, node_mac(250), 16'h88B5, 1519 - 14);
    host_send(data, 2'b11);
    data = ethernet(HOST_MAC, node_mac(251), 16'h88B5, 0);
    data = strip(data, 1);
    host_send(data, 2'b11);
    host_errors += 2;
  end
  wait_tx_idle();
  check_tx_counters(host_frames, host_errors);
endtask

// ===========================================================================
// Egress stamp accuracy
// ===========================================================================

task automatic test_tx_stamp();
  int          delays      [3] = '{0, 29, 400};
  real         worst_ns;
  logic [31:0] tag;
  logic [31:0] nanoseconds;
  logic [31:0] seconds;

  worst_ns = 0.0;
  lans_up();
  set_ptp_time(32'h0000_1000, 30'd999_999_000);
  foreach (delays[step]) begin
    reg_write("TX.PHY_DELAY_A", delays[step]);
    reg_write("TX.PHY_DELAY_B", delays[step] + 7);
    tx_check.phy_delay_ns[0] = delays[step];
    tx_check.phy_delay_ns[1] = delays[step] + 7;
    for (int index = 0; index < 40; index++) begin
      bytes_t data;
      data = ethernet(HOST_MAC, node_mac(300), 16'h88B5, rng.range(46, 200), 8'(index));
      host_send(data, 2'b11, 0, 1, 8'(index));
      wait_tx_idle();
      wait_ns(real'(rng.range(0, 100)));
      for (int port = 0; port < 2; port++) begin
        realtime launch;
        longint  stamp;
        real     error_ns;
        reg_read(port == 0 ? "TX.TS_A_TAG" : "TX.TS_B_TAG", tag);
        reg_read(port == 0 ? "TX.TS_A_NS" : "TX.TS_B_NS", nanoseconds);
        reg_read(port == 0 ? "TX.TS_A_SEC_LO" : "TX.TS_B_SEC_LO", seconds);
        check(tag[31] && !tag[30] && tag[7:0] == 8'(index), $sformatf(
              "LAN %0d egress stamp entry %08x, tag %0d expected", port, tag, index));
        if ((port == 0 ? tx_check.stamp_time_a.size() : tx_check.stamp_time_b.size()) == 0) begin
          fail("egress stamp without a sent frame");
          continue;
        end
        launch   = (port == 0) ? tx_check.stamp_time_a.pop_front() :
                                 tx_check.stamp_time_b.pop_front();
        stamp = longint'(seconds) * 64'd1_000_000_000 + longint'(nanoseconds[29:0]);
        error_ns = real'(stamp - model.clock.ptp_offset_ns) - model.clock.mono_at(launch) -
            real'(tx_check.phy_delay_ns[port]);
        if ((error_ns < 0 ? -error_ns : error_ns) > worst_ns) begin
          worst_ns = error_ns < 0 ? -error_ns : error_ns;
        end
        check(error_ns <= 4.0 && error_ns >= -4.0, $sformatf(
              "LAN %0d egress stamp off by %0.3f ns", port, error_ns));
      end
    end
  end
  $display("MEASURE tx_stamp_error_ns %0.3f ns (target 4)", worst_ns);
endtask

// ===========================================================================
// stNum and sqNum wrap of a publication
// ===========================================================================

task automatic test_tx_wrap();
  lans_up();
  pub_setup(6, "tpl_small", 2'b11, 64'd20_000, 64'd80_000, 2, 4);

  // a preset state just below the wrap of sqNum, resumed without an event
  reg_write("PUB.DISABLE", 6);
  wait_ns(200.0);
  reg_write("PUB.STG_ST_NUM", 32'hFFFF_FFFF);
  reg_write("PUB.STG_SQ_NUM", 32'hFFFF_FFFE);
  reg_write("PUB.PRESET", 6);
  reg_write("PUB.ENABLE", 6);
  tx_check.resume(6, 32'hFFFF_FFFF, 32'hFFFF_FFFE);
  reg_write("PUB.RESUME", 6);
  wait_ns(250_000.0);
  check(tx_check.pubs[6].next_sq[0] > 2 && tx_check.pubs[6].next_sq[1] > 2,
        "sqNum did not pass its wrap");

  // events: stNum passes 0xFFFFFFFF to 1, and then goes to 2
  trip_pulse(4, 40.0);
  wait_ns(100_000.0);
  trip_pulse(4, 40.0);
  wait_ns(50_000.0);
  check(tx_check.pubs[6].stnum == 2, "stNum did not pass its wrap");
  check_tx_counters(0, 0);
endtask

// ===========================================================================
// Transmit and core resets in the middle of a frame on the wire
// ===========================================================================

task automatic wait_tx_start(int port, real timeout_ns = 100000.0);
  realtime limit;
  limit = $realtime + timeout_ns;
  while ((port == 0 ? tx_a_if.tx_en : tx_b_if.tx_en) !== 1'b1) begin
    @(posedge core_clk);
    if ($realtime > limit) $fatal(1, "LAN %0d never started a frame", port);
  end
endtask

task automatic send_host_pairs(int count, int size);
  for (int index = 0; index < count; index++) begin
    host_send(ethernet(HOST_MAC, node_mac(500 + index), 16'h88B5, size - 14, 8'(index)), 2'b11);
  end
  wait_tx_idle();
endtask

task automatic test_tx_resets();
  logic [31:0] status;
  lans_up();
  send_host_pairs(3, 200);

  // a transmit reset of LAN A cuts its frame; LAN B sends its copy whole
  for (int port = 0; port < 2; port++) begin
    for (int length = 0; length < 2; length++) begin
      host_send(ethernet(HOST_MAC, node_mac(520), 16'h88B5, 1400, 8'(port)), 2'b11);
      wait_tx_start(port);
      wait_ns(3000.0);
      tx_check.allow_cut(port);
      tx_reset(port, length == 0 ? 1 : 4);
      wait_tx_idle();
      check(tx_check.cuts[port] == length + 1, $sformatf(
            "LAN %0d frame not cut by its transmit reset", port));
      reg_read("TX.LAN_STATUS", status);
      check(status[1:0] == 2'b11, $sformatf("LAN_STATUS %08x after a transmit reset", status));
      reg_read("TX.IRQ_STATUS", status);
      check(status[4+port], $sformatf("DOWN bit of LAN %0d not set by its reset", port));
      reg_write("TX.IRQ_STATUS", 32'h30);
      send_host_pairs(2, 100);
    end
  end

  // a core reset cuts both frames, and both LANs stay down until enabled
  host_send(ethernet(HOST_MAC, node_mac(530), 16'h88B5, 1400, 8'h33), 2'b11);
  wait_tx_start(0);
  wait_tx_start(1);
  wait_ns(2000.0);
  tx_check.allow_cut(0);
  tx_check.allow_cut(1);
  core_reset(3);
  wait_ns(2000.0);
  tx_check.core_reset();
  host_tx_next_seq = 0;
  reg_expect("TX.LAN_STATUS", 32'h0, 32'h3);
  check(tx_check.cuts[0] == 3 && tx_check.cuts[1] == 3, "frames not cut by the core reset");
  lans_up();
  send_host_pairs(4, 300);
  check_tx_counters(4, 0);
endtask

// ===========================================================================
// TX_FRAMES read while a frame is on the wire, and soon after its SFD
// ===========================================================================

// cycles of doc/interface/tx.rst from an SFD to its count in TX_FRAMES
localparam int TX_FRAMES_BOUND = 4;

// the time at which the SFD appears on GMII: tx_en high with 0xD5
task automatic wait_tx_sfd(int port, output realtime sfd);
  if (port == 0) begin
    do @(tx_a_if.txd or tx_a_if.tx_en); while (!(tx_a_if.tx_en === 1'b1 && tx_a_if.txd === 8'hD5));
  end else begin
    do @(tx_b_if.txd or tx_b_if.tx_en); while (!(tx_b_if.tx_en === 1'b1 && tx_b_if.txd === 8'hD5));
  end
  sfd = $realtime;
endtask

task automatic test_tx_frames_sfd();
  logic [31:0] value;
  int          worst;
  lans_up();
  for (int round = 0; round < 4; round++) begin
    int port;
    bit on_wire;
    port = round % 2;
    host_send(ethernet(HOST_MAC, node_mac(540 + round), 16'h88B5, 1500, 8'(round)), 2'(1 << port));
    wait_tx_start(port);
    wait_ns(2000.0);
    reg_read(port == 0 ? "TX.TX_FRAMES_A" : "TX.TX_FRAMES_B", value);
    on_wire = (port == 0 ? tx_a_if.tx_en : tx_b_if.tx_en) === 1'b1;
    check(on_wire && tx_check.sfds[port] == round / 2 + 1, $sformatf(
          "stimulus: LAN %0d frame %0d not on the wire during the read", port, round));
    check(value == tx_check.sfds[port], $sformatf(
          "LAN %0d: TX_FRAMES reads %0d with frame %0d on the wire, %0d SFDs launched", port, value,
          round, tx_check.sfds[port]));
    wait_tx_idle();
  end

  // A read that takes the counter exactly TX_FRAMES_BOUND core edges after
  // the SFD. The address is driven on edge TX_FRAMES_BOUND - 3 after the SFD
  // and taken on the next; the access starts in that cycle, valid rises one
  // edge later and window 6 reads the counter in the cycle after, which
  // begins at edge TX_FRAMES_BOUND. The probe gives the edge at which the
  // count moved, for the measured figure only.
  worst = 0;
  for (int round = 0; round < 24; round++) begin
    int            port;
    int            counted;
    int            delay;
    realtime       sfd;
    logic    [1:0] response;
    port    = round % 2;
    counted = tx_check.sfds[port] + 1;
    wait_ns(real'(rng.range(0, 40)) + rng.uniform() * 8.0);
    host_send(ethernet(HOST_MAC, node_mac(560 + round), 16'h88B5, 46 + 3 * round, 8'(round)),
              2'(1 << port));
    wait_tx_sfd(port, sfd);
    @(posedge core_clk);
    if ($realtime == sfd) @(posedge core_clk);
    repeat (TX_FRAMES_BOUND - 4) @(posedge core_clk);
    axil.read(reg_address(port == 0 ? "TX.TX_FRAMES_A" : "TX.TX_FRAMES_B"), value, response, 1);
    check(response == AXI_RESP_OKAY && value == counted, $sformatf(
          "LAN %0d: TX_FRAMES read %0d cycles after an SFD returns %0d, not %0d", port,
          TX_FRAMES_BOUND, value, counted));
    check(probe_event_at[PROBE_TX][port] > sfd, "stimulus: no count of the SFD seen");
    delay = int'($ceil((probe_event_at[PROBE_TX][port] - sfd) / (2.0 * CORE_HALF_NS)));
    if (delay > worst) worst = delay;
    wait_tx_idle();
  end
  $display("MEASURE tx_frames_sfd_cycles %0d", worst);
  check_tx_counters(28, 0);
endtask

// ===========================================================================
// Transmit resets soon after the SFD: one count and one stamp per SFD
// ===========================================================================

// The egress stamp FIFO of a LAN against the SFDs that its monitor saw from
// burst 'first' on. Every frame of the round carries the tag given.
task automatic check_sfd_stamps(int port, int first, logic [7:0] tag, string what);
  realtime     launches   [$];
  logic [31:0] entry;
  logic [31:0] nanoseconds;
  logic [31:0] seconds;
  string       lan;
  lan = port == 0 ? "A" : "B";
  for (int index = first; index < tx_monitor[port].frames.size(); index++) begin
    if (tx_monitor[port].frames[index].t_sfd > 0.0) begin
      launches.push_back(tx_monitor[port].frames[index].t_sfd);
    end
  end

  // the FIFO holds 16 entries, so more reads than that would find it empty
  for (int reads = 0; reads < 18; reads++) begin
    longint  stamp;
    real     error_ns;
    realtime launch;
    reg_read({"TX.TS_", lan, "_TAG"}, entry);
    if (!entry[31]) break;
    reg_read({"TX.TS_", lan, "_NS"}, nanoseconds);
    reg_read({"TX.TS_", lan, "_SEC_LO"}, seconds);
    stamp = longint'(seconds) * 64'd1_000_000_000 + longint'(nanoseconds[29:0]);
    check(!entry[30], $sformatf("LAN %s %s: stamp entry %08x with LOST set", lan, what, entry));
    if (launches.size() == 0) begin
      fail($sformatf(
           "LAN %s %s: stamp entry %08x at %0d ns of PTP time, no SFD launched for it",
           lan,
           what,
           entry,
           stamp
           ));
      continue;
    end
    launch   = launches.pop_front();
    error_ns = real'(stamp - model.clock.ptp_offset_ns) - model.clock.mono_at(launch);
    check(entry[7:0] == tag && error_ns <= 4.0 && error_ns >= -4.0, $sformatf(
          "LAN %s %s: stamp entry %08x off by %0.3f ns from the SFD at %0.3f ns, tag %0d expected",
          lan, what, entry, error_ns, launch, tag));
  end
  check(launches.size() == 0, $sformatf(
        "LAN %s %s: %0d SFDs launched without a stamp", lan, what, launches.size()));
endtask

task automatic test_tx_reset_sfd();
  logic [31:0] status;
  int          rounds;
  int          host_frames;
  int          first      [2];
  int          sfds       [2];
  logic [31:0] counted    [2];
  lans_up();
  set_ptp_time(32'h0000_2000, 30'd0);
  rounds      = 20;
  host_frames = 0;
  counted     = '{0, 0};

  // A host frame with ts_req on both LANs; the transmit reset of one LAN
  // is first sampled low on the edge that would launch byte 'offset' of its
  // burst, the first preamble byte being byte 0, so the SFD (byte 7) has
  // always left. The first rounds cut right behind the SFD.
  for (int round = 0; round < rounds; round++) begin
    int           port;
    int           offset;
    int           cycles;
    string        what;
    gmii_tx_frame cut;
    port   = round % 2;
    offset = (round < 4) ? 8 + round / 2 : rng.range(8, 200);
    cycles = rng.range(1, 3);
    what   = $sformatf("round %0d, reset of %0d cycles at byte %0d", round, cycles, offset);
    foreach (first[lan]) first[lan] = tx_monitor[lan].frames.size();
    sfds = tx_check.sfds;
    host_send(ethernet(HOST_MAC, node_mac(580 + round), 16'h88B5, rng.range(200, 600) - 14,
                       8'(round)), 2'b11, 0, 1, 8'(round));
    host_frames++;

    // the edge that launched the first preamble byte is the last rising
    // edge before this falling one
    wait_tx_start(port);
    if (port == 0) @(negedge tx_clk_a);
    else @(negedge tx_clk_b);
    repeat (offset - 2) begin
      if (port == 0) @(posedge tx_clk_a);
      else @(posedge tx_clk_b);
    end
    tx_check.allow_cut(port);
    tx_reset(port, cycles);
    wait_tx_idle();

    // the burst ends at the first reset edge
    cut = null;
    if (tx_monitor[port].frames.size() > first[port]) cut = tx_monitor[port].frames[first[port]];
    check(cut != null && cut.t_sfd > 0.0 && cut.raw.size() == offset - 8, $sformatf(
          "LAN %0d %s: %0d bytes sent after the SFD, %0d expected", port, what,
          cut == null ? -1 : cut.raw.size(), offset - 8));
    check(tx_check.cuts[port] == round / 2 + 1, $sformatf(
          "LAN %0d %s: frame not cut by the reset", port, what));

    // both LANs up again, and the reset LAN reported down
    reg_read("TX.LAN_STATUS", status);
    check(status[1:0] == 2'b11, $sformatf("LAN_STATUS %08x after %s", status, what));
    reg_read("TX.IRQ_STATUS", status);
    check(status[4+port] && !status[5-port], $sformatf(
          "IRQ_STATUS %08x after %s on LAN %0d", status, what, port));
    reg_write("TX.IRQ_STATUS", 32'h30);

    // counts of the round and stamps against the SFDs seen on the wire
    for (int lan = 0; lan < 2; lan++) begin
      logic [31:0] count;
      reg_read(lan == 0 ? "TX.TX_FRAMES_A" : "TX.TX_FRAMES_B", count);
      check(count - counted[lan] == tx_check.sfds[lan] - sfds[lan], $sformatf(
            "LAN %0d %s: TX_FRAMES rose by %0d, %0d SFDs launched", lan, what,
            count - counted[lan], tx_check.sfds[lan] - sfds[lan]));
      counted[lan] = count;
    end
    check_sfd_stamps(0, first[0], 8'(round), what);
    check_sfd_stamps(1, first[1], 8'(round), what);
  end

  // whole frames on both LANs afterwards
  send_host_pairs(4, 300);
  host_frames += 4;
  check(tx_check.cuts[0] == rounds / 2 && tx_check.cuts[1] == rounds / 2, $sformatf(
        "%0d cuts on LAN A and %0d on LAN B, %0d each expected", tx_check.cuts[0],
        tx_check.cuts[1], rounds / 2));
  check_tx_counters(host_frames, 0);
endtask
