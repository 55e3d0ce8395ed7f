// =============================================================================
// tbr_hsr_tb_fwd_tests.svh : cut-through, stomps, full buffers and latency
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
