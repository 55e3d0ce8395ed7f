// =============================================================================
// tbr_hsr_tb_rules_tests.svh : smoke test and the rows of the frame rules
// =============================================================================

// ===========================================================================
// Helpers of every test
// ===========================================================================

localparam logic [47:0] MCAST_HIT  = 48'h01_15_4E_00_01_00;  // filter index 59, taken
localparam logic [47:0] MCAST_MISS = 48'h01_00_5E_00_00_01;  // filter index 1, not taken
localparam logic [47:0] OTHER_MAC  = 48'h02_77_00_00_00_99;  // no node of the ring

task automatic wait_done(gmii_rx_item item, real timeout_ns = 200000.0);
  realtime limit;
  limit = $realtime + timeout_ns;
  while (!item.done) begin
    @(posedge core_clk);
    if ($realtime > limit) $fatal(1, "frame %0d on port %0d never finished", item.id, item.port);
  end
endtask

// the model's decision for a frame: forwarded, delivered
function automatic bit decided(gmii_rx_item item, bit forward, bit deliver);
  string key;
  key = model.item_key(item);
  if (!model.forward_of.exists(key)) return 0;
  return model.forward_of[key] == forward && model.deliver_of[key] == deliver;
endfunction

// ring nodes 1 to 'count', present in the ring
task automatic add_ring_nodes(int count);
  for (int node = 1; node <= count; node++) ring.add_node(ring_mac(node));
endtask

// One frame on a port and the outcome that the frame rules give it; the
// model's decision is checked against the row, so a test covers the rows it
// names.
task automatic row(int port, bytes_t data, string what, bit want_forward, bit want_host);
  gmii_rx_item item;
  item = send_frame(port, data, what);
  wait_done(item);
  check(decided(item, want_forward, want_host), $sformatf(
        "stimulus: %s on %s: model forward %0d host %0d, row gives %0d %0d", what,
        port_name(port), model.forward_of[model.item_key(item)],
        model.deliver_of[model.item_key(item)], want_forward, want_host));
  wait_ns(1500.0);
endtask

// ===========================================================================
// Smoke: a few frames each way and a host frame
// ===========================================================================

task automatic test_hsr_smoke();
  host_tx_item host_item;
  add_ring_nodes(2);
  row(PORT_A, hsr_tagged_frame(BCAST, ring_mac(1), 16'd10, 80), "broadcast", 1, 1);
  row(PORT_B, hsr_tagged_frame(OWN_MAC, ring_mac(2), 16'd20, 64), "to the node", 0, 1);
  row(PORT_B, hsr_tagged_frame(OTHER_MAC, ring_mac(2), 16'd21, 120), "to another node", 1, 0);
  host_item = host_send(host_bytes(BCAST, 60, 1));
  wait_ns(3000.0);
  host_item = host_send(host_bytes(OTHER_MAC, 100, 2), 1);
endtask

// ===========================================================================
// Every row of the frame rules
// ===========================================================================

task automatic rules_rows(bit with_vlan);
  int size;
  int seq;
  add_ring_nodes(4);
  take_multicast(MCAST_HIT);
  check(mcast_index(MCAST_HIT) == 59 && mcast_index(MCAST_MISS) == 1
        && !model.settings.mcast_filter[1], "stimulus: filter indices of the test addresses");
  seq = 100;
  for (int port = 0; port < 2; port++) begin
    logic [47:0] source;
    source = ring_mac(1 + port);

    // tagged frames by address class
    for (int pass = 0; pass < 2; pass++) begin
      size = pass == 0 ? 64 + (with_vlan ? 4 : 0) : rng.range(90, 400);
      row(port, hsr_tagged_frame(OWN_MAC, source, 16'(seq++), size, port, 0, with_vlan),
          "tagged, own unicast", 0, 1);
      row(port, hsr_tagged_frame(OTHER_MAC, source, 16'(seq++), size, port, 0, with_vlan),
          "tagged, other unicast", 1, 0);
      row(port, hsr_tagged_frame(ring_mac(4), source, 16'(seq++), size, port, 0, with_vlan),
          "tagged, unicast to a ring node", 1, 0);
      row(port, hsr_tagged_frame(MCAST_HIT, source, 16'(seq++), size, port, 0, with_vlan),
          "tagged, multicast taken by the filter", 1, 1);
      row(port, hsr_tagged_frame(MCAST_MISS, source, 16'(seq++), size, port, 0, with_vlan),
          "tagged, multicast missed by the filter", 1, 0);
      row(port, hsr_tagged_frame(BCAST, source, 16'(seq++), size, port, 0, with_vlan),
          "tagged, broadcast", 1, 1);
    end

    // untagged frames: to the host when addressed, never forwarded
    size = rng.range(64, 300) + (with_vlan ? 4 : 0);
    row(port, plain_frame(OWN_MAC, source, seq++, size, with_vlan), "untagged, own unicast", 0, 1);
    row(port, plain_frame(BCAST, source, seq++, size, with_vlan), "untagged, broadcast", 0, 1);
    row(port, plain_frame(MCAST_HIT, source, seq++, size, with_vlan),
        "untagged, multicast taken", 0, 1);
    row(port, plain_frame(MCAST_MISS, source, seq++, size, with_vlan),
        "untagged, multicast missed", 0, 0);
    row(port, plain_frame(OTHER_MAC, source, seq++, size, with_vlan),
        "untagged, other unicast", 0, 0);
    row(port, plain_frame(BCAST, OWN_MAC, seq++, size, with_vlan),
        "untagged, own source, broadcast", 0, 1);

    // supervision frames follow the multicast rows
    row(port, supervision_frame(source, 16'(seq++), 16'(seq), port, 8'h00, with_vlan),
        "supervision, filter taken", 1, 1);
    row(port, supervision_frame(source, 16'(seq++), 16'(seq), port, 8'h01, with_vlan),
        "supervision, filter missed", 1, 0);

    // own frames returning from the ring
    row(port, hsr_tagged_frame(BCAST, OWN_MAC, 16'(seq++), 90, port, 5, with_vlan),
        "own frame, broadcast", 0, 0);
    row(port, hsr_tagged_frame(OWN_MAC, OWN_MAC, 16'(seq++), 64, port, 5, with_vlan),
        "own frame, own unicast", 0, 0);
    row(port, hsr_tagged_frame(OTHER_MAC, OWN_MAC, 16'(seq++), 200, port, 5, with_vlan),
        "own frame, other unicast", 0, 0);

    // LSDU size mismatch: flagged to the host, otherwise as any frame
    row(port, hsr_tagged_frame(OWN_MAC, source, 16'(seq++), 100, port, 0, with_vlan, 16'h6005,
                               16'h88B5, 4), "LSDU mismatch, own unicast", 0, 1);
    row(port, hsr_tagged_frame(BCAST, source, 16'(seq++), 150, port, 0, with_vlan, 16'h6005,
                               16'h88B5, -2), "LSDU mismatch, broadcast", 1, 1);
    row(port, hsr_tagged_frame(OTHER_MAC, source, 16'(seq++), 300, port, 0, with_vlan, 16'h6005,
                               16'h88B5, 100), "LSDU mismatch, other unicast", 1, 0);
    row(port, hsr_tagged_frame(BCAST, source, 16'(seq++), 80, port, 0, !with_vlan),
        "tag rule of the other VLAN case", 1, 1);
  end

  // a disabled port: counted as received only
  set_node_ctrl(0, 1, 1);
  wait_ns(2000.0);
  row(PORT_A, hsr_tagged_frame(BCAST, ring_mac(1), 16'(seq++), 100, 0, 0, with_vlan),
      "port A disabled, broadcast", 0, 0);
  row(PORT_A, hsr_tagged_frame(OWN_MAC, ring_mac(1), 16'(seq++), 100, 0, 0, with_vlan),
      "port A disabled, own unicast", 0, 0);
  row(PORT_B, hsr_tagged_frame(OWN_MAC, ring_mac(2), 16'(seq++), 100, 1, 0, with_vlan),
      "port B with port A disabled, own unicast", 0, 1);
  row(PORT_B, hsr_tagged_frame(BCAST, ring_mac(2), 16'(seq++), 100, 1, 0, with_vlan),
      "port B with port A disabled, broadcast", 0, 1);
  check(model.counted("NOT_ADMITTED", 1) == 1, "stimulus: port A down refuses port B's frame");
  void'(host_send(host_bytes(BCAST, 80, 1, with_vlan)));
  wait_ns(3000.0);
  set_node_ctrl(1, 1, 1);
  wait_ns(2000.0);

  // forwarding disabled: candidates are refused, the host rows stay
  set_node_ctrl(1, 1, 0);
  wait_ns(500.0);
  row(PORT_A, hsr_tagged_frame(BCAST, ring_mac(1), 16'(seq++), 100, 0, 0, with_vlan),
      "forwarding off, broadcast", 0, 1);
  row(PORT_B, hsr_tagged_frame(OTHER_MAC, ring_mac(2), 16'(seq++), 100, 1, 0, with_vlan),
      "forwarding off, other unicast", 0, 0);
  set_node_ctrl(1, 1, 1);
  wait_ns(500.0);
  row(PORT_B, hsr_tagged_frame(OTHER_MAC, ring_mac(2), 16'(seq++), 100, 1, 0, with_vlan),
      "forwarding on again", 1, 0);

  // a frame with a CRC error is stomped or dropped, never delivered
  begin
    bytes_t frame;
    frame = hsr_tagged_frame(BCAST, ring_mac(3), 16'(seq++), 400, 0, 0, with_vlan);
    frame[200] ^= 8'h10;
    row(PORT_A, frame, "CRC error, broadcast", 1, 0);
  end
  // the own MAC and the filter take effect with their high words only
  wait_ns(2000.0);
  reg_write("MAC_LO", 32'h0000_0077);
  reg_write("MCAST_LO", 32'h0000_0002);
  row(PORT_A, hsr_tagged_frame({OWN_MAC[47:32], 32'h0000_0077}, ring_mac(1), 16'(seq++), 100,
                               0, 0, with_vlan), "own MAC staged, not in force", 1, 0);
  row(PORT_A, hsr_tagged_frame(MCAST_MISS, ring_mac(1), 16'(seq++), 100, 0, 0, with_vlan),
      "filter bit staged, not in force", 1, 0);
  reg_expect("MAC_LO", 32'h0000_0077);
  reg_write("MAC_HI", {16'h0, OWN_MAC[47:32]});
  reg_write("MCAST_HI", model.settings.mcast_filter[63:32]);
  model.settings.own_mac      = {OWN_MAC[47:32], 32'h0000_0077};
  model.settings.mcast_filter = {model.settings.mcast_filter[63:32], 32'h0000_0002};
  row(PORT_A, hsr_tagged_frame({OWN_MAC[47:32], 32'h0000_0077}, ring_mac(1), 16'(seq++), 100,
                               0, 0, with_vlan), "own MAC in force", 0, 1);
  row(PORT_A, hsr_tagged_frame(MCAST_MISS, ring_mac(1), 16'(seq++), 100, 0, 0, with_vlan),
      "filter bit in force", 1, 1);
  set_own_mac(OWN_MAC);
  check(model.counted("OWN_REMOVED", 0) >= 3 && model.counted("OWN_REMOVED", 1) >= 3,
        "stimulus: own frames removed on both ports");
  check(model.counted("LSDU_ERR", 0) >= 3 && model.counted("LSDU_ERR", 1) >= 3,
        "stimulus: LSDU mismatches on both ports");
endtask

task automatic test_hsr_rules();
  rules_rows(0);
endtask

task automatic test_hsr_rules_vlan();
  rules_rows(1);
endtask

// ===========================================================================
// Generated cases: the rows and local frames of a second implementation
// ===========================================================================

// The frames of dv/tests/cases/hsr carry the outcome that the generator's own
// reading of the rules gives them; the model must agree with it, and the
// node with the model.
task automatic test_hsr_cases();
  frame_library rules;
  frame_library local_cases;
  rules       = new();
  local_cases = new();
  rules.load("dv/tests/cases/hsr/rules.hex");
  local_cases.load("dv/tests/cases/hsr/local.hex");
  add_ring_nodes(2);
  take_multicast(MCAST_HIT);

  // host frames first, so their sequence numbers count from zero
  foreach (local_cases.names[index]) begin
    string  name;
    string  base;
    bytes_t host;
    name = local_cases.names[index];
    if (name.len() < 5 || name.substr(name.len() - 5, name.len() - 1) != "_host") continue;
    base = name.substr(0, name.len() - 6);
    host = local_cases.get(name);
    for (int port = 0; port < 2; port++) begin
      check(same_bytes(local_frame(host, 3'd5, port, 16'(local_cases.get_meta(name, "seq"))),
                       local_cases.get({base, port == 0 ? "_a" : "_b"})), $sformatf(
            "testbench local frame of %s on %s differs from the generator's", base,
            port_name(port)));
    end
    void'(host_send(host, index % 3 == 0));
    wait_ns(host.size() * BYTE_NS + 2500.0);
  end
  wait_host_idle();

  foreach (rules.names[index]) begin
    string  name;
    bytes_t frame;
    name  = rules.names[index];
    frame = rules.get(name);
    check(fcs_ok(frame), $sformatf("case %s: testbench CRC differs from the generator's FCS", name));
    check(mcast_index(get48(frame, 0)) == rules.get_meta(name, "index"), $sformatf(
          "case %s: filter index %0d, the generator's %0d", name, mcast_index(get48(frame, 0)),
          rules.get_meta(name, "index")));
    row(rules.get_meta(name, "port"), frame, name, rules.get_meta(name, "forward"),
        rules.get_meta(name, "host"));
  end
endtask
