// =============================================================================
// tbr_hsr_tb_dd_tests.svh : duplicate discard, sequence rules and restarts
// =============================================================================

// ===========================================================================
// Pairs of a ring node
// ===========================================================================

// both copies of one frame of a ring node, port B's copy 'skew_ns' after
// port A's (negative: before), starting 'lead_ns' from now
task automatic send_pair(int node, logic [47:0] destination, int size, real skew_ns,
                         int seq = -1, bit with_vlan = 0, real lead_ns = 100.0);
  realtime start;
  start = $realtime + lead_ns + (skew_ns < 0 ? -skew_ns : 0.0);
  ring.send(ring_mac(node), destination, size, start, start + skew_ns, with_vlan, seq);
endtask

task automatic wait_idle(real timeout_ns = 400000.0);
  realtime limit;
  limit = $realtime + timeout_ns;
  while (!(rx_driver[0].idle() && rx_driver[1].idle()) && $realtime < limit) @(posedge core_clk);
  wait_ns(3000.0);
endtask

// ===========================================================================
// Duplicate discard of the second copy on the host and forward paths
// ===========================================================================

task automatic test_hsr_dup_discard();
  real         skews[10];
  logic [47:0] destinations[4];
  bytes_t      frame;
  gmii_rx_item item;
  skews        = '{-3000.0, -600.0, -16.0, 0.0, 4.0, 9.0, 40.0, 600.0, 3000.0, 12000.0};
  destinations = '{OWN_MAC, BCAST, MCAST_HIT, OTHER_MAC};
  add_ring_nodes(4);
  take_multicast(MCAST_HIT);

  // both copies of every frame, at skews from before to well after
  foreach (skews[index]) begin
    foreach (destinations[kind]) begin
      send_pair(1 + kind, destinations[kind], rng.range(64, 400), skews[index]);
      wait_ns(rng.range(3000, 5000));
    end
  end
  wait_idle();
  check(model.counted("HOST_DUP", 0) + model.counted("HOST_DUP", 1) >= 20,
        "stimulus: second copies discarded for the host");

  // the same frame twice on one port: the second is neither forwarded nor
  // delivered
  for (int port = 0; port < 2; port++) begin
    frame = hsr_tagged_frame(BCAST, ring_mac(2), 16'(900 + port), 200, port);
    item  = send_frame(port, frame, "first copy");
    wait_done(item);
    wait_ns(2000.0);
    item = send_frame(port, frame, "second copy, same port");
    wait_done(item);
    check(decided(item, 0, 0),
          "stimulus: the second copy on one port is a duplicate on both paths");
    wait_ns(2000.0);
  end

  // the copy of the other port after the first has been forwarded: each
  // port forwards the frame once
  frame = hsr_tagged_frame(BCAST, ring_mac(3), 16'd950, 120, 0);
  item  = send_frame(PORT_A, frame, "A copy");
  wait_done(item);
  wait_ns(1000.0);
  item = send_frame(PORT_B, hsr_tagged_frame(BCAST, ring_mac(3), 16'd950, 120, 1), "B copy");
  wait_done(item);
  check(decided(item, 1, 0),
        "stimulus: the other port's copy is forwarded and not delivered");
  wait_ns(2000.0);
  check(model.counted("FWD_DUP", 0) > 0 && model.counted("FWD_DUP", 1) > 0,
        "stimulus: forward duplicates on both ports");
endtask

// ===========================================================================
// A bad frame with a corrupted sequence changes no window
// ===========================================================================

task automatic test_hsr_bad_seq();
  int      bad_offsets[4];
  bytes_t  frame;
  add_ring_nodes(4);
  bad_offsets = '{2000, -5000, 3, 40000};
  for (int port = 0; port < 2; port++) begin
    int seq;
    int node;
    node = 1 + port;
    seq  = 1000;
    for (int round = 0; round < 4; round++) begin
      // good frames to the host and through the ring
      for (int index = 0; index < 4; index++) begin
        row(port, hsr_tagged_frame(index % 2 ? OWN_MAC : BCAST, ring_mac(node), 16'(seq), 100,
                                   port), "good frame", index % 2 == 0, 1);
        seq++;
      end

      // a long and a short bad frame that carry another node's sequence
      foreach (bad_offsets[index]) begin
        frame = hsr_tagged_frame(BCAST, ring_mac(node), 16'(seq + bad_offsets[index]),
                                 index % 2 ? 64 : 500, port);
        frame[frame.size()-1] ^= 8'h01;
        void'(send_frame(port, frame, "bad CRC, corrupted sequence"));
      end
      wait_idle();
      frame = hsr_tagged_frame(OWN_MAC, ring_mac(node), 16'(seq + 3), 300, port);
      frame[40] ^= 8'h80;
      row(port, frame, "bad CRC, a sequence still to come", 0, 0);
    end

    // the sequences the bad frames named are still new
    for (int index = 0; index < 8; index++) begin
      row(port, hsr_tagged_frame(BCAST, ring_mac(node), 16'(seq), 80, port), "good after bad", 1,
          1);
      seq++;
    end
  end
endtask

// ===========================================================================
// Sequence wrap
// ===========================================================================

task automatic test_hsr_seq_wrap();
  add_ring_nodes(3);
  for (int step = 0; step < 24; step++) begin
    int seq;
    seq = (65530 + step) % 65536;
    send_pair(1, step % 3 ? BCAST : OWN_MAC, rng.range(64, 200), step % 2 ? 700.0 : -700.0, seq);
    send_pair(2, OTHER_MAC, 64, 300.0, (65520 + 3 * step) % 65536);
    wait_ns(4000.0);
  end

  // a jump ahead across the wrap, then the window moves on from there
  for (int step = 0; step < 8; step++) begin
    send_pair(3, BCAST, 100, 200.0, (65500 + 50 * step) % 65536);
    wait_ns(3000.0);
  end
  wait_idle();
endtask

// ===========================================================================
// A ring node that restarts its sequence
// ===========================================================================

// The rate of the time base is raised so that the quiet time, the trial life
// and the forget time pass in reach of a simulation; stamps are then coarse
// and not checked.
task automatic node_run(int node, int first, int count, real skew_ns, logic [47:0] destination);
  for (int index = 0; index < count; index++) begin
    send_pair(node, destination, rng.range(64, 160), skew_ns, (first + index) % 65536);
    wait_ns(3000.0);
  end
  wait_idle();
endtask

task automatic wait_ms(int table_ms);
  wait_ns(model.clock.sim_span(real'(table_ms) * 1.0e6));
endtask

task automatic test_hsr_restart();
  host_board.stamp_check = 0;
  add_ring_nodes(4);
  set_rate_ns(255);

  // the nodes run at high numbers
  node_run(1, 5000, 12, 1000.0, BCAST);
  node_run(2, 3000, 12, -1000.0, OWN_MAC);

  // node 1 restarts after 150 ms of silence: the first copy opens the trial,
  // the other port's copy confirms it
  wait_ms(150);
  node_run(1, 0, 12, 1000.0, BCAST);
  check(dd_rows_seen("C5") && dd_rows_seen("C2"), "stimulus: trial opened and confirmed");

  // node 2 restarts at once: followed in the trial until it has been quiet
  node_run(2, 10, 8, -1000.0, OWN_MAC);
  wait_ms(120);
  node_run(2, 18, 8, -1000.0, OWN_MAC);

  // node 3 stops for longer than the forget time and starts as a new node
  node_run(3, 700, 6, 800.0, BCAST);
  set_forget(40);
  wait_ms(45);
  node_run(3, 0, 6, 800.0, BCAST);
  set_forget(400);
  check(model.counted("DD.NODE_NEW", -1) >= 4, "stimulus: an expired node entered again");
endtask

// rows of the frame-end decisions seen so far
function automatic bit dd_rows_seen(string name);
  foreach (model.rows_log[index]) begin
    if (model.rows_log[index].name() == {"ROW_", name}) return 1;
  end
  return 0;
endfunction

// ===========================================================================
// A frame circulating after its source left the ring
// ===========================================================================

task automatic test_hsr_circulating();
  add_ring_nodes(4);
  ring.delay_ns = '{6000.0, 6000.0};

  // the source is in the ring: its own frames come back to it and go
  for (int index = 0; index < 4; index++) begin
    send_pair(1, BCAST, 200, 500.0);
    wait_ns(3000.0);
  end
  wait_idle();
  check(ring.removed >= 8, "stimulus: frames removed by their source");

  // node 2 leaves the ring once it has sent; its frames come around to this
  // node again and are removed here, as already sent
  send_pair(2, BCAST, 300, 0.0);
  send_pair(3, OTHER_MAC, 150, 400.0);
  ring.leave(ring_mac(2));
  ring.leave(ring_mac(3));
  wait_ns(4000.0);
  wait_idle();
  check(model.counted("FWD_DUP", 0) >= 2 && model.counted("FWD_DUP", 1) >= 2,
        "stimulus: circulating frames removed on both ports");

  // a frame whose source left before it sent the second copy of a pair
  send_pair(4, OWN_MAC, 100, 2000.0);
  ring.leave(ring_mac(4));
  wait_idle();
endtask
