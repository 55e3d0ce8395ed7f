// =============================================================================
// tbr_hsr_tb_host_tests.svh : host transmit and receive, stamps and the ring
// =============================================================================

// ===========================================================================
// Host frames
// ===========================================================================

// a host frame of any length, also below the 14 bytes of a header
function automatic bytes_t host_raw(int size, int ordinal);
  bytes_t frame;
  for (int index = 0; index < size; index++) frame.push_back(8'(ordinal * 5 + index));
  if (size >= 12) put48(frame, 6, OWN_MAC);
  if (size >= 6) put48(frame, 0, BCAST);
  return frame;
endfunction

// A frame of 24 bytes whose last beat has a tkeep the stream drives here
// directly; the node takes it whole and drops it.
task automatic send_bad_keep(logic [3:0] keep);
  bytes_t frame;
  frame = host_bytes(BCAST, 24, 9);
  wait_host_idle();
  @(posedge core_clk);
  for (int beat = 0; beat < 6; beat++) begin
    host_tx_if.tvalid <= 1'b1;
    host_tx_if.tdata  <= {frame[4*beat+3], frame[4*beat+2], frame[4*beat+1], frame[4*beat]};
    host_tx_if.tkeep  <= beat == 5 ? keep : 4'hF;
    host_tx_if.tlast  <= beat == 5;
    host_tx_if.tuser  <= '0;
    do @(posedge core_clk); while (host_tx_if.tready !== 1'b1);
  end
  host_tx_if.tvalid <= 1'b0;
  host_tx_if.tlast  <= 1'b0;
  model.bump("HOST_TX_DROP_SIZE", -1);
  wait_ns(2000.0);
endtask

task automatic wait_host_idle(real timeout_ns = 400000.0);
  realtime limit;
  limit = $realtime + timeout_ns;
  while (!host_source_idle() && $realtime < limit) @(posedge core_clk);
  wait_ns(3000.0);
endtask

// ===========================================================================
// Host transmit of express and normal frames on both ports
// ===========================================================================

task automatic test_hsr_host_tx();
  int sizes[16];
  int tag;
  measure_egress = 1;
  sizes = '{14, 15, 16, 17, 18, 40, 53, 54, 55, 60, 61, 100, 333, 1000, 1517, 1518};
  add_ring_nodes(3);
  set_phy_delays(0, 0, 11, 230);
  tag = 1;

  // every size alone, express and normal, a few with a stamp
  foreach (sizes[index]) begin
    bit express;
    bit stamp;
    express = index % 3 == 1;
    stamp   = index % 4 == 0 && tag < 8;
    void'(host_send(host_bytes(index % 2 ? BCAST : OTHER_MAC, sizes[index], index,
                               sizes[index] >= 22 && index % 2 == 0), express, stamp,
                    8'(stamp ? tag : 0)));
    if (stamp) tag++;
    wait_ns(2500.0);
  end

  // 0x8100 at bytes 12 and 13 of the shortest frames with a VLAN tag; at 14
  // and 15 bytes the sent frame carries 0x8100 with no TCI behind the HSR
  // tag, which the capture check's dissector takes as malformed
  for (int size = 16; size <= 17; size++) begin
    bytes_t frame;
    frame = host_raw(size, size);
    put16(frame, 12, 16'h8100);
    void'(host_send(frame));
    wait_ns(2500.0);
  end

  // a last beat whose tkeep gives no length: dropped as a size error
  send_bad_keep(4'h5);
  send_bad_keep(4'h2);

  // frames of a size the node drops
  void'(host_send(host_raw(13, 1)));
  void'(host_send(host_raw(1, 2)));
  void'(host_send(host_raw(1519, 3)));
  void'(host_send(host_raw(1700, 4), 1));
  void'(host_send(host_bytes(BCAST, 70, 5), 1, 1, 8'(tag++)));
  wait_host_idle();

  // express and normal frames among forwarded traffic in both directions
  fork
    for (int index = 0; index < 40; index++) begin
      send_pair(1 + index % 3, index % 2 ? OTHER_MAC : BCAST, rng.range(64, 600),
                rng.range(-2000, 2000), -1, index % 4 == 0);
      wait_ns(rng.range(1500, 4000));
    end
    for (int index = 0; index < 36; index++) begin
      bit express;
      bit stamp;
      express = rng.chance(40);
      stamp   = index % 6 == 0 && tag < 15;
      void'(host_send(host_bytes(rng.chance(50) ? BCAST : OTHER_MAC, rng.range(14, 700),
                                 100 + index), express, stamp, 8'(stamp ? tag : 0)));
      if (stamp) tag++;
      if (rng.chance(50)) wait_ns(rng.range(100, 3000));
    end
  join
  wait_idle();
  check(model.counted("HOST_TX_DROP_SIZE", -1) == 6, "stimulus: host frames dropped for size");
endtask

// ===========================================================================
// Last host beat to SFD on both ports, idle ports
// ===========================================================================

task automatic test_hsr_host_latency();
  int sizes[8];
  measure_local = 1;
  tx_check[0].measure_local = 1;
  tx_check[1].measure_local = 1;
  sizes = '{14, 20, 46, 60, 64, 200, 1000, 1518};
  for (int round = 0; round < 3; round++) begin
    foreach (sizes[index]) begin
      void'(host_send(host_bytes(BCAST, sizes[index], index, index % 3 == 2 && sizes[index] >= 22),
                      (index + round) % 2));
      wait_ns(sizes[index] * BYTE_NS + 3000.0 + rng.range(0, 100));
    end
  end
endtask

// ===========================================================================
// Ingress and egress stamps
// ===========================================================================

task automatic test_hsr_stamps();
  int tag;
  measure_ingress = 1;
  measure_egress  = 1;
  add_ring_nodes(2);
  set_phy_delays(37, 412, 0, 0);
  for (int index = 0; index < 30; index++) begin
    row(index % 2, hsr_tagged_frame(OWN_MAC, ring_mac(1 + index % 2), 16'(index),
                                    rng.range(64, 300), index % 2), "stamped", 0, 1);
    wait_ns(rng.uniform() * 40.0);
  end
  set_phy_delays(0, 0, 0, 0);
  for (int index = 0; index < 10; index++) begin
    row(index % 2, plain_frame(OWN_MAC, ring_mac(1), index, 64), "untagged, stamped", 0, 1);
  end

  // egress stamps, with and without PHY delay
  tag = 1;
  for (int index = 0; index < 14; index++) begin
    if (index == 7) begin
      wait_host_idle();
      check_egress_stamps(0, egress_worst_ns);
      check_egress_stamps(1, egress_worst_ns);
      set_phy_delays(0, 0, 25, 601);
    end
    void'(host_send(host_bytes(BCAST, rng.range(14, 200), index), index % 2, 1, 8'(tag++)));
    wait_ns(2000.0 + rng.uniform() * 50.0);
  end
  wait_host_idle();
endtask

// ===========================================================================
// Host backpressure on both AXI4-Stream ports
// ===========================================================================

task automatic test_hsr_backpressure();
  add_ring_nodes(4);
  take_multicast(MCAST_HIT);
  host_sink.ready_percent   = 25;
  host_source.gap_percent   = 50;
  fork
    for (int index = 0; index < 60; index++) begin
      logic [47:0] destinations[3];
      destinations = '{OWN_MAC, BCAST, MCAST_HIT};
      send_pair(1 + index % 4, destinations[index % 3], rng.range(64, 500),
                rng.range(-1500, 1500), -1, index % 5 == 0);
      wait_ns(rng.range(1500, 4000));
    end
    for (int index = 0; index < 40; index++) begin
      void'(host_send(host_bytes(BCAST, rng.range(14, 800), index), rng.chance(30)));
      if (rng.chance(60)) wait_ns(rng.range(200, 4000));
    end
  join
  wait_idle();
  host_sink.ready_percent = 100;
endtask

// ===========================================================================
// Full host rings
// ===========================================================================

task automatic fill_rings(int frames, int size);
  host_sink.hold  = 1;
  model.host_held = 1;
  wait_ns(100.0);
  for (int index = 0; index < frames; index++) begin
    send_pair(1 + index % 2, index % 2 ? OWN_MAC : BCAST, size, 0.0, -1, 0, 20.0);
    void'(send_frame(index % 2, plain_frame(OWN_MAC, ring_mac(3), index, size), "untagged"));
    wait_ns(2.0 * (size + 20) * BYTE_NS);
  end
  wait_idle();
  check(model.counted("RING_DROP", 0) > 0 && model.counted("RING_DROP", 1) > 0,
        "stimulus: both rings full");
  host_sink.hold = 0;
  while (host_board.pending() > 0) @(posedge core_clk);
  wait_ns(2000.0);
  model.host_held = 0;
endtask

// The headroom at the exact fill of the next frame, and one word below it.
// A tagged frame of 110 bytes takes 4 + 25 words once committed and is
// judged at 4 + 26 words with its FCS.
task automatic headroom_edge();
  int steps[3];
  host_sink.hold  = 1;
  model.host_held = 1;
  wait_ns(100.0);
  for (int index = 0; index < 5; index++) begin
    row(index % 2, hsr_tagged_frame(OWN_MAC, ring_mac(1), 16'(4000 + index), 110, index % 2),
        "ring fill", 0, 1);
  end
  steps = '{0, -1, 0};
  for (int round = 0; round < 3; round++) begin
    for (int port = 0; port < 2; port++) begin
      set_headroom(model.ring_words[port] + 4 + 26 + steps[round]);
      row(port, hsr_tagged_frame(OWN_MAC, ring_mac(2), 16'(4100 + 2 * round + port), 110, port),
          steps[round] == 0 ? "fill at the headroom" : "fill one word over the headroom", 0,
          steps[round] == 0);
    end
  end
  host_sink.hold = 0;
  while (host_board.pending() > 0) @(posedge core_clk);
  wait_ns(2000.0);
  model.host_held = 0;
  set_headroom(HEADROOM_WORDS);
endtask

task automatic test_hsr_ring_full();
  logic [31:0] value;
  add_ring_nodes(3);
  headroom_edge();
  fill_rings(100, 200);
  reg_expect("RING_STATUS_A", 0);
  reg_expect("RING_STATUS_B", 0);

  // with the headroom above the ring, the ring's size is the limit
  set_headroom(8000);
  fill_rings(100, 300);
  set_headroom(HEADROOM_WORDS);

  // frames after the full rings are delivered again
  for (int index = 0; index < 10; index++) begin
    send_pair(1, BCAST, 128, 500.0);
    wait_ns(3000.0);
  end
endtask

// ===========================================================================
// The ring: other nodes' traffic, own frames returning, a broken link
// ===========================================================================

task automatic ring_traffic(int count, bit host);
  fork
    for (int index = 0; index < count; index++) begin
      logic [47:0] destinations[5];
      destinations = '{OWN_MAC, BCAST, MCAST_HIT, OTHER_MAC, ring_mac(1 + (index + 2) % 6)};
      send_pair(1 + index % 6, destinations[rng.range(0, 4)], rng.range(64, 900),
                rng.range(-3000, 3000), -1, rng.chance(25));
      wait_ns(rng.range(800, 3000));
    end
    if (host) begin
      for (int index = 0; index < count / 2; index++) begin
        void'(host_send(host_bytes(rng.chance(50) ? BCAST : ring_mac(2), rng.range(14, 600),
                                   index), rng.chance(30)));
        wait_ns(rng.range(500, 5000));
      end
    end
  join
  wait_idle();
  drain();
endtask

task automatic test_hsr_ring();
  add_ring_nodes(6);
  take_multicast(MCAST_HIT);
  ring.delay_ns = '{9000.0, 7000.0};
  ring_traffic(60, 1);
  check(ring.own_carried[0] > 0 && ring.own_carried[1] > 0,
        "stimulus: the node's own frames came back around the ring");

  // the link at port B breaks: only port A carries frames
  reg_expect("PORT_STATUS", 32'h3, 32'h3);
  break_link(PORT_B);
  reg_expect("PORT_STATUS", 32'h1, 32'h3);
  ring_traffic(30, 1);
  restore_link(PORT_B);
  wait_ns(3000.0);
  ring_traffic(30, 1);

  // a break elsewhere in the ring: both ports up, nothing comes around
  ring.closed = 0;
  ring_traffic(20, 1);
  ring.closed = 1;
  ring_traffic(20, 0);
endtask
