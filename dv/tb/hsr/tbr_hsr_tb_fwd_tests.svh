// =============================================================================
// tbr_hsr_tb_fwd_tests.svh : cut-through, stomps, full buffers, latency and backlogs
// =============================================================================

// ===========================================================================
// Bad frames during cut-through: the next node sees the stomp
// ===========================================================================

// a frame on a port with a receive reset at byte 'at' of its data
task automatic send_aborted(int port, bytes_t frame, int at, string tag);
  gmii_rx_item item;
  item = send_frame(port, frame, tag);
  while (!item.started) @(posedge core_clk);
  wait_ns((8 + at) * BYTE_NS);
  rx_reset(port, 2);
  wait_done(item);
  check(item.reset_hit && item.reset_byte >= 24, $sformatf(
        "stimulus: receive reset at byte %0d of the frame", item.reset_byte));
  wait_ns(1500.0);
endtask

task automatic test_hsr_stomp();
  int     seq;
  bytes_t frame;
  add_ring_nodes(4);
  seq  = 300;
  for (int round = 0; round < 2; round++) begin
    for (int port = 0; port < 2; port++) begin
      int          size;
      gmii_rx_item item;
      size = round == 0 ? 600 : rng.range(200, 1500);

      // CRC error
      frame = hsr_tagged_frame(BCAST, ring_mac(1 + port), 16'(seq++), size, port);
      frame[size/2] ^= 8'h04;
      row(port, frame, "CRC error during cut-through", 1, 0);
      row(port, hsr_tagged_frame(BCAST, ring_mac(1 + port), 16'(seq++), 100, port),
          "good frame after the CRC error", 1, 1);

      // RX_ER in the middle of the frame
      item        = new();
      item.data   = hsr_tagged_frame(OTHER_MAC, ring_mac(1 + port), 16'(seq++), size, port);
      item.er_at  = size / 2;
      item.er_len = 3;
      item.tag    = "RX_ER during cut-through";
      ring.enqueue(port, item);
      wait_done(item);
      check(decided(item, 1, 0), "stimulus: the RX_ER frame is a forward candidate");
      wait_ns(1500.0);
      row(port, hsr_tagged_frame(OTHER_MAC, ring_mac(1 + port), 16'(seq++), 100, port),
          "good frame after RX_ER", 1, 0);

      // a receive reset ends the frame with an abort
      send_aborted(port, hsr_tagged_frame(BCAST, ring_mac(1 + port), 16'(seq++), size, port),
                   size / 2, "aborted during cut-through");
      row(port, hsr_tagged_frame(BCAST, ring_mac(1 + port), 16'(seq++), 100, port),
          "good frame after the abort", 1, 1);

      // short bad frames may be dropped before they start
      frame = hsr_tagged_frame(BCAST, ring_mac(1 + port), 16'(seq++), 64, port);
      frame[63] ^= 8'h01;
      row(port, frame, "short frame with a CRC error", 1, 0);
      frame = hsr_tagged_frame(BCAST, ring_mac(1 + port), 16'(seq++), 66, port);
      row(port, strip(frame, 6), "runt", 1, 0);
      wait_ns(1000.0);
    end
  end
  // an oversize frame on an idle egress is stomped at 1,536 bytes
  for (int port = 0; port < 2; port++) begin
    row(port, hsr_tagged_frame(BCAST, ring_mac(3), 16'(seq++), 1600 + 40 * port, port),
        "oversize during cut-through", 1, 0);
    row(port, hsr_tagged_frame(BCAST, ring_mac(3), 16'(seq++), 1536, port), "largest frame", 1,
        1);
  end
  wait_idle();
  $display("bad frames surely started: on A %0d, on B %0d", model.must_count[0], model.must_count[1]);
  check(model.must_count[0] >= 7 && model.must_count[1] >= 7,
        "stimulus: long bad frames on an idle egress");
  for (int port = 0; port < 2; port++) begin
    check(ring.stomps_seen[port] >= model.must_count[port], $sformatf(
          "the next node saw %0d stomped frames on port %s, %0d surely started",
          ring.stomps_seen[port], port_name(port), model.must_count[port]));
  end
endtask

// ===========================================================================
// Oversize frames into a nearly full forward buffer
// ===========================================================================

// Port B sends the host's normal frames in turn with the frames forwarded
// from port A, so the buffer of A fills while A runs at line rate.
task automatic test_hsr_oversize_full();
  int          max_fill;
  logic [31:0] value;
  model.buffer_may_fill = 1;
  add_ring_nodes(4);
  for (int index = 0; index < 40; index++) void'(host_send(host_bytes(OTHER_MAC, 1518, index)));
  wait_ns(2000.0);
  for (int index = 0; index < 60; index++) begin
    int size;
    size = index % 5 == 4 ? rng.range(1537, 1700) : rng.range(1000, 1536);
    ring.send(ring_mac(1 + index % 4), OTHER_MAC, size, $realtime, 0.0, 0, -1, 1, 0,
              size > 1536 ? "oversize" : "long");
  end
  max_fill = 0;
  while (!rx_driver[0].idle()) begin
    reg_read("FWD_FILL", value);
    if (value[11:0] > max_fill) max_fill = value[11:0];
    check(value[11:0] <= 2048 && value[27:16] <= 2048, $sformatf(
          "FWD_FILL reads %08x, more than the buffer", value));
    wait_ns(500.0);
  end
  wait_idle();
  $display("forward buffer of port A filled to %0d words at most", max_fill);
  check(max_fill > 1400, "stimulus: the forward buffer of port A came near full");
  drain();
  check(model.counted("NOT_ADMITTED", 0) + model.counted("DROP_OR_REFUSE", 0) > 0,
        "stimulus: admissions refused by the full buffer");
  check(model.counted("OVERSIZE_CUT", 0) + model.counted("OVERSIZE_MAYBE", 0) > 0,
        "stimulus: oversize frames held by the buffer");
endtask

// ===========================================================================
// SFD in to SFD out with an idle egress
// ===========================================================================

task automatic test_hsr_fwd_latency();
  int sizes[6];
  measure_fwd = 1;
  sizes = '{64, 65, 67, 100, 500, 1518};
  add_ring_nodes(2);
  for (int round = 0; round < 4; round++) begin
    for (int port = 0; port < 2; port++) begin
      foreach (sizes[index]) begin
        bit with_vlan;
        with_vlan = (index + round) % 2;
        row(port, hsr_tagged_frame(round % 2 ? BCAST : OTHER_MAC, ring_mac(1 + port),
                                   16'(round * 20 + index), sizes[index] + (with_vlan ? 4 : 0),
                                   port, 0, with_vlan), with_vlan ? "VLAN-tagged" : "untagged",
            1, round % 2);
        wait_ns(rng.range(0, 300));
      end
    end
  end
endtask

// ===========================================================================
// Forwarding after a receive backlog
// ===========================================================================

// Each round is a burst of one-byte frames without preamble, a few idle
// bytes apart, and a tagged broadcast frame without preamble behind it. The
// receive port releases them later as a backlog. A one-byte frame always
// ends before its verdict and is dropped and counted. The tagged frame may
// end before its verdict too: it may be dropped, and is then counted. The
// normal frames behind the rounds must all be forwarded and delivered.
// Twelve one-byte frames leave about 12 words in the 16-word receive FIFO,
// so no round overflows it.
task automatic backlog_rounds(int port, int rounds, int short_min, int short_max, int short_gap,
                              int later);
  int          other;
  int          seq;
  int          shorts_sent;
  int          backlog;
  int          total;
  gmii_rx_item item;
  gmii_rx_item last_item;
  logic [31:0] forwarded;
  logic [31:0] dropped;
  logic [31:0] delivered;
  other       = 1 - port;
  seq         = 1000;
  shorts_sent = 0;
  add_ring_nodes(4);

  // the rounds, queued back to back
  for (int round = 0; round < rounds; round++) begin
    int shorts;
    int size;
    shorts = rng.range(short_min, short_max);
    size   = rng.range(64, 94);
    for (int index = 0; index < shorts; index++) begin
      bytes_t runt;
      runt.push_back(8'(rng.range(0, 255)));
      void'(send_frame(port, runt, $sformatf("round %0d one-byte frame %0d", round, index), 0.0,
                       short_gap, 0));
    end
    shorts_sent += shorts;
    item = send_frame(port, hsr_tagged_frame(BCAST, ring_mac(1 + round % 4), 16'(seq++), size,
                                             other), $sformatf("round %0d tagged", round), 0.0,
                      12, 0);
    model.from_backlog[model.item_key(item)] = 1;
    $display("round %0d: %0d one-byte frames %0d idle bytes apart, tagged frame of %0d bytes",
             round, shorts, short_gap, size);
  end

  // normal frames at the minimum gap
  for (int index = 0; index < later; index++) begin
    last_item = send_frame(port, hsr_tagged_frame(BCAST, ring_mac(1 + index % 4), 16'(seq++),
                                                  rng.range(64, 300), other),
                           $sformatf("later %0d", index));
  end
  wait_done(last_item);
  wait_idle();
  drain();

  // each frame forwarded once, or dropped and counted
  backlog = shorts_sent + rounds;
  total   = backlog + later;
  reg_read(port == PORT_A ? "FORWARDED_A" : "FORWARDED_B", forwarded);
  reg_read(port == PORT_A ? "FWD_DROPPED_A" : "FWD_DROPPED_B", dropped);
  reg_read(port == PORT_A ? "DELIVERED_A" : "DELIVERED_B", delivered);
  $display("port %s: %0d frames dropped of %0d in the backlog, %0d forwarded, %0d delivered",
           port_name(port), dropped, backlog, forwarded, delivered);
  check(dropped <= backlog, $sformatf("%0d frames dropped, only %0d came from a backlog", dropped,
                                      backlog));
  check(forwarded + dropped == total, $sformatf(
        "%0d frames forwarded and %0d dropped, %0d received", forwarded, dropped, total));
  check(forwarded >= later, $sformatf("%0d frames forwarded, %0d normal frames after the backlog",
                                      forwarded, later));
  check(delivered == rounds + later, $sformatf("%0d frames delivered to the host, %0d sent",
                                               delivered, rounds + later));
  check_delivered_once();
endtask

task automatic test_hsr_rx_backlog_a();
  backlog_rounds(PORT_A, 6, 2, 12, 1, 20);
endtask

task automatic test_hsr_rx_backlog_b();
  backlog_rounds(PORT_B, 6, 2, 12, 1, 20);
endtask

// one round of ten one-byte frames three idle bytes apart, at the receive
// clock alignment that the test line sets
task automatic test_hsr_rx_backlog_short_a();
  backlog_rounds(PORT_A, 1, 10, 10, 3, 10);
endtask

task automatic test_hsr_rx_backlog_short_b();
  backlog_rounds(PORT_B, 1, 10, 10, 3, 10);
endtask
