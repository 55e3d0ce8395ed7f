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

// ===========================================================================
// Restarts against the header rule of the trial and the confirm
// ===========================================================================

// One copy of a frame of ring node 'node' on a port, with the forwarding,
// delivery and row that the spec's rows give it.
task automatic restart_row(int port, int node, int seq, bit want_forward, bit want_host,
                           string want_row, string what, int size = 100);
  row(port, hsr_tagged_frame(BCAST, ring_mac(node), 16'(seq), size, 1 - port), what,
      want_forward, want_host);
  check(model.last_row.name() == {"ROW_", want_row}, $sformatf(
        "stimulus: %s on %s decided in %s, the spec gives %s", what, port_name(port),
        model.last_row.name(), want_row));
endtask

// A source restarts within the quiet time. Port A opens the trial, port B's
// copies arrive before the confirm, then the source has been quiet and port
// B confirms. Copies seen in the trial are marked on both sides of the
// confirm.
task automatic test_hsr_dd_restart_trial();
  host_board.stamp_check = 0;
  add_ring_nodes(2);
  set_rate_ns(255);
  node_run(1, 5000, 12, 1000.0, BCAST);

  // trial opened by A, B's copy inside it
  restart_row(PORT_A, 1, 0, 1, 1, "C5", "first frame after the restart");
  restart_row(PORT_B, 1, 0, 1, 0, "C3", "B copy in the trial");
  restart_row(PORT_B, 1, 0, 0, 0, "C3", "B copy again, seen on B");
  restart_row(PORT_A, 1, 0, 0, 0, "C3", "A copy again, seen on A");

  // the trial lives on A alone until the source has been quiet
  for (int seq = 1; seq <= 8; seq++) begin
    wait_ms(15);
    restart_row(PORT_A, 1, seq, 1, 1, "C5", "trial frame on A");
  end
  restart_row(PORT_B, 1, 8, 1, 0, "C2", "B copy confirms");

  // after the confirm the seen bits of each port are the sent window of the other
  restart_row(PORT_B, 1, 0, 0, 0, "C1", "B copy seen on B before the confirm");
  restart_row(PORT_A, 1, 0, 0, 0, "C1", "A copy seen on A before the confirm");
  restart_row(PORT_B, 1, 3, 1, 0, "C1", "B copy never seen on B");
  restart_row(PORT_A, 1, 3, 0, 0, "C1", "A copy seen on A in the trial");
  restart_row(PORT_A, 1, 8, 0, 0, "C1", "A copy of the confirmed frame");
  restart_row(PORT_B, 1, 8, 0, 0, "C1", "B copy of the confirmed frame");
  restart_row(PORT_B, 1, 9, 1, 1, "C4", "next frame on B");
  restart_row(PORT_A, 1, 9, 1, 0, "C1", "next frame on A");
  check(model.counted("FWD_DUP", 0) == 4 && model.counted("FWD_DUP", 1) == 3,
        "stimulus: forward duplicates of the trial on both ports");
endtask

// M1: a restarted source leaves the ring before the confirm, and the copy
// forwarded from A comes back on A through the ring, then twice more.
task automatic test_hsr_dd_restart_m1();
  bytes_t      frame;
  int          carried;
  longint      fwd_dup;
  longint      host_dup;
  host_board.stamp_check = 0;
  add_ring_nodes(2);
  set_rate_ns(255);
  node_run(1, 5000, 12, 1000.0, BCAST);
  ring.leave(ring_mac(1));

  carried  = ring.carried[1];
  fwd_dup  = model.counted("FWD_DUP", 0);
  host_dup = model.counted("HOST_DUP", 0);
  restart_row(PORT_A, 1, 0, 1, 1, "C5", "first frame after the restart");
  wait_idle();
  check(ring.carried[1] == carried + 1, "stimulus: the forwarded copy came round once");
  check(model.last_row == ROW_C3 && model.counted("FWD_DUP", 0) == fwd_dup + 1
        && model.counted("HOST_DUP", 0) == host_dup + 1,
        "stimulus: the returning copy is a forward and a host duplicate");

  frame = hsr_tagged_frame(BCAST, ring_mac(1), 16'd0, 100, 1);
  for (int round = 0; round < 2; round++) row(PORT_A, frame, "copy back on A again", 0, 0);
  check(ring.carried[1] == carried + 1, "stimulus: nothing more went round");
endtask

// M2: a quiet source restarts, B's copy opens the trial and A's copy confirms
// it. Both have left through the ring and come back on their own ports.
task automatic test_hsr_dd_restart_m2();
  host_board.stamp_check = 0;
  add_ring_nodes(2);
  set_rate_ns(255);
  node_run(1, 5000, 12, 1000.0, BCAST);
  wait_ms(150);
  ring.leave(ring_mac(1));

  // B's copy 1,000 ns ahead of A's; each comes back about 4,000 ns later
  send_pair(1, BCAST, 100, -1000.0, 0);
  wait_idle();
  check(dd_rows_seen("C5") && dd_rows_seen("C2"), "stimulus: trial opened by B, confirmed by A");
  check(ring.carried[0] == 1 && ring.carried[1] == 1,
        "stimulus: each forwarded copy went round once");
  check(model.counted("FWD_DUP", 0) == 1 && model.counted("FWD_DUP", 1) == 1,
        "stimulus: each returning copy is a forward duplicate");
  check(model.counted("DELIVERED", 0) + model.counted("DELIVERED", 1) == 13,
        "stimulus: the restarted frame delivered once");

  // one returning copy by hand on B after the confirm
  row(PORT_B, hsr_tagged_frame(BCAST, ring_mac(1), 16'd0, 100, 0), "B copy back on B", 0, 0);
endtask

// M3: the limit of the restart rules. B's copies fall more than a window
// behind A's during the trial and are delivered a second time.
task automatic test_hsr_dd_restart_m3();
  gmii_rx_item items_b[$];
  longint      delivered_b;
  longint      forwarded;
  host_board.stamp_check = 0;
  add_ring_nodes(2);
  set_rate_ns(255);
  node_run(1, 5000, 12, 1000.0, BCAST);

  for (int seq = 0; seq < 5; seq++) begin
    send_pair(1, BCAST, 64, 1000.0, seq);
    wait_ns(3000.0);
  end
  wait_idle();
  for (int seq = 5; seq <= 70; seq++) begin
    void'(send_frame(PORT_A, hsr_tagged_frame(BCAST, ring_mac(1), 16'(seq), 64, 1), "A ahead"));
  end
  wait_idle();
  delivered_b = model.counted("DELIVERED", 1);
  for (int seq = 5; seq <= 70; seq++) begin
    items_b.push_back(send_frame(PORT_B, hsr_tagged_frame(BCAST, ring_mac(1), 16'(seq), 64, 0),
                                 "B behind"));
  end
  wait_idle();
  forwarded = 0;
  foreach (items_b[index]) if (decided(items_b[index], 1, 1)) forwarded++;
  check(forwarded == 66, $sformatf(
        "stimulus: %0d of B's 66 late copies forwarded and delivered a second time", forwarded));
  check(model.counted("DELIVERED", 1) == delivered_b + 66, "stimulus: B's late copies delivered");
endtask

// M4: bad frames of a known source whose headers carry a sequence ahead
// write nothing.
task automatic test_hsr_dd_restart_m4();
  bytes_t frame;
  add_ring_nodes(2);
  node_run(1, 990, 11, 1000.0, BCAST);
  for (int index = 0; index < 2; index++) begin
    frame = hsr_tagged_frame(BCAST, ring_mac(1), index ? 16'(1003 ^ 16'h4000) : 16'd1003, 300, 1);
    frame[frame.size()-1] ^= 8'h01;
    row(PORT_A, frame, "bad CRC ahead", 1, 0);
  end
  for (int seq = 1001; seq <= 1003; seq++) begin
    restart_row(PORT_A, 1, seq, 1, 1, "C4", "good frame on A");
    restart_row(PORT_B, 1, seq, 1, 0, "C1", "good frame on B");
  end
endtask

// M5: an unstored copy lets the other port's copy through to the host, and
// a refused copy leaves no mark.
task automatic test_hsr_dd_restart_m5();
  add_ring_nodes(2);
  node_run(1, 0, 10, 1000.0, OWN_MAC);

  // ring A holds two frames, ring B none: frame 10 fits only in ring B
  host_sink.hold  = 1;
  model.host_held = 1;
  wait_ns(100.0);
  restart_row(PORT_A, 2, 100, 1, 1, "N1", "fill of ring A");
  restart_row(PORT_A, 2, 101, 1, 1, "C4", "fill of ring A");
  set_headroom(48);
  restart_row(PORT_A, 1, 10, 1, 0, "C4", "frame 10 not stored on A");
  restart_row(PORT_B, 1, 10, 1, 1, "C1", "frame 10 stored on B");
  host_sink.hold = 0;
  while (host_board.pending() > 0) @(posedge core_clk);
  wait_ns(2000.0);
  model.host_held = 0;
  set_headroom(HEADROOM_WORDS);

  // frame 11 refused on A, then a second copy on A forwarded
  set_node_ctrl(1, 1, 0);
  restart_row(PORT_A, 1, 11, 0, 1, "C4", "frame 11 refused");
  set_node_ctrl(1, 1, 1);
  restart_row(PORT_A, 1, 11, 1, 0, "C1", "frame 11 again on A");
  restart_row(PORT_B, 1, 11, 1, 0, "C1", "frame 11 on B");
endtask

// The window moves on B while a copy on A that was already sent is on the
// wire. Its verdict comes from the table at its header, before the move.
task automatic test_hsr_dd_restart_window_move();
  gmii_rx_item long_copy;
  gmii_rx_item mover;
  realtime     start;
  add_ring_nodes(2);
  restart_row(PORT_A, 1, 200, 1, 1, "N1", "first copy on A");

  start     = $realtime + 200.0;
  long_copy = send_frame(PORT_A, hsr_tagged_frame(BCAST, ring_mac(1), 16'd200, 1400, 1),
                         "copy again, long", start);
  mover     = send_frame(PORT_B, hsr_tagged_frame(BCAST, ring_mac(1), 16'd300, 64, 0),
                         "100 ahead", start + 3000.0);
  wait_done(long_copy);
  wait_ns(2000.0);
  check(mover.t_end > long_copy.t_sfd + 1000.0 && mover.t_end < long_copy.t_end - 1000.0,
        "stimulus: the window moved while the long copy was on the wire");
  check(decided(mover, 1, 1), "stimulus: the frame ahead is forwarded and delivered");
  check(decided(long_copy, 0, 1) && model.last_row == ROW_C5,
        "stimulus: the long copy is a forward duplicate and delivered behind the window");
endtask
