// =============================================================================
// tbr_hsr_ring_tb_tests.svh : closed ring, a corrupted frame and a broken link
// =============================================================================

// ===========================================================================
// Expected path of every copy in a closed ring
// ===========================================================================

// Links a copy passes: LanId 1 copies leave on port B and go round the even
// links, LanId 0 copies leave on port A and go round the odd links. Each
// node forwards a copy to its other port until it reaches the node whose
// unicast MAC it carries, which takes it, or its source, which removes it.
function automatic void copy_path(int node, int frame, int lan_id, ref int on_link[LINKS]);
  int stop;
  int link;
  stop = cases.get_meta($sformatf("host_%0d_%0d", node, frame), "stop");
  for (int index = 0; index < LINKS; index++) on_link[index] = 0;
  link = lan_id ? tx_b_link(node) : tx_a_link(node);
  forever begin
    int receiver;
    on_link[link] = 1;
    receiver = link_receiver(link);
    if (receiver == node || receiver == stop) break;
    link = lan_id ? tx_b_link(receiver) : tx_a_link(receiver);
  end
endfunction

function automatic bit for_host(int source, int frame, int node);
  return (cases.get_meta($sformatf("host_%0d_%0d", source, frame), "to") >> node & 1) != 0;
endfunction

// every host frame sent reached each host it is for exactly once, and no
// other host
function automatic void check_deliveries(int frames[NODES]);
  for (int node = 0; node < NODES; node++) begin
    for (int source = 0; source < NODES; source++) begin
      for (int frame = 0; frame < frames[source]; frame++) begin
        int want;
        want = source != node && for_host(source, frame, node);
        check(delivered[node][source][frame] == want, $sformatf(
              "node %0d: frame %0d of node %0d delivered %0d times, expected %0d", node, frame,
              source, delivered[node][source][frame], want));
      end
    end
  end
endfunction

// Every copy passed exactly the links of its path, once each, and the
// counters of every node agree with the paths: what each port received,
// forwarded and removed as its own, and what reached the host.
task automatic check_closed_ring(int frames[NODES]);
  longint values  [string];
  longint received[NODES][2];
  longint own     [NODES][2];
  longint forward [NODES][2];
  longint to_host [NODES][2];
  longint local_sent[NODES];
  int     wanted  [NODES];
  for (int node = 0; node < NODES; node++) begin
    received[node] = '{0, 0};
    own[node]      = '{0, 0};
    forward[node]  = '{0, 0};
    to_host[node]  = '{0, 0};
    wanted[node]   = 0;
  end
  for (int source = 0; source < NODES; source++) begin
    for (int frame = 0; frame < frames[source]; frame++) begin
      for (int lan_id = 0; lan_id < 2; lan_id++) begin
        int on_link[LINKS];
        copy_path(source, frame, lan_id, on_link);
        for (int link = 0; link < LINKS; link++) begin
          int receiver;
          int port;
          check(seen_on_link[link][source][frame][lan_id] == on_link[link], $sformatf(
                "link %s: node %0d frame %0d LanId %0d passed %0d times, expected %0d",
                link_name(link), source, frame, lan_id, seen_on_link[link][source][frame][lan_id],
                on_link[link]));
          if (!on_link[link]) continue;
          receiver = link_receiver(link);
          port     = link % 2 == 0 ? 0 : 1;
          received[receiver][port]++;
          if (receiver == source) own[receiver][port]++;
          else if (for_host(source, frame, receiver)) to_host[receiver][port]++;
          if (link_sender(link) != source) forward[link_sender(link)][port]++;
        end
      end
      for (int node = 0; node < NODES; node++) begin
        if (node != source && for_host(source, frame, node)) wanted[node]++;
      end
    end
  end
  for (int node = 0; node < NODES; node++) begin
    read_counters(node, values);
    expect_counter(node, values, "RECEIVED_A", received[node][0]);
    expect_counter(node, values, "RECEIVED_B", received[node][1]);
    expect_counter(node, values, "OWN_REMOVED_A", own[node][0]);
    expect_counter(node, values, "OWN_REMOVED_B", own[node][1]);
    expect_counter(node, values, "FORWARDED_A", forward[node][0]);
    expect_counter(node, values, "FORWARDED_B", forward[node][1]);
    expect_counter(node, values, "SENT_FWD_A", forward[node][1]);
    expect_counter(node, values, "SENT_FWD_B", forward[node][0]);
    expect_counter(node, values, "SENT_LOCAL_A", frames[node]);
    expect_counter(node, values, "SENT_LOCAL_B", frames[node]);
    expect_counter(node, values, "HOST_TX_STORED", frames[node]);
    expect_counter(node, values, "DELIVERED_A", delivered_on[node][0]);
    expect_counter(node, values, "DELIVERED_B", delivered_on[node][1]);
    expect_counter(node, values, "HOST_DUP_A", to_host[node][0] - delivered_on[node][0]);
    expect_counter(node, values, "HOST_DUP_B", to_host[node][1] - delivered_on[node][1]);
    expect_counter(node, values, "NODE_NEW", NODES - 1);
    check(delivered_on[node][0] + delivered_on[node][1] == wanted[node], $sformatf(
          "node %0d: %0d frames delivered, %0d are for it", node,
          delivered_on[node][0] + delivered_on[node][1], wanted[node]));
    foreach (counter_names[index]) begin
      string name;
      name = counter_names[index];
      if (never_counted(name)) begin
        expect_counter(node, values, {name, "_A"}, 0);
        expect_counter(node, values, {name, "_B"}, 0);
      end
    end
    expect_counter(node, values, "HOST_TX_DROP_SIZE", 0);
  end
endtask

// counters that stay at zero in a closed ring of good frames
function automatic bit never_counted(string name);
  string names[9];
  names = '{"FWD_DUP", "NOT_ADMITTED", "STOMPED", "UNTAGGED", "LSDU_ERR", "CRC_ERR", "RING_DROP",
            "FWD_DROPPED", "OVERSIZE_CUT"};
  foreach (names[index]) if (names[index] == name) return 1;
  return 0;
endfunction

// ===========================================================================
// Closed ring
// ===========================================================================

// Each node's host sends its frames while the others do. Then node 0's
// last frame is corrupted on the link to node 1: node 1 has started it on
// port B and stomps it, node 2 takes it as a bad frame, so neither delivers
// that copy, and both deliver the good copy that comes the other way.
task automatic test_hsr_ring3_closed();
  int     frames[NODES];
  longint counts_before[NODES][string];
  longint counts_after[NODES][string];
  longint snapshot[string];
  int     stomped_by_2;
  frames = '{FRAMES - 1, FRAMES, FRAMES};
  fork
    send_host_frames(0, 0, frames[0] - 1, 2000, 6000);
    send_host_frames(1, 0, frames[1] - 1, 2000, 6000);
    send_host_frames(2, 0, frames[2] - 1, 2000, 6000);
  join
  wait_ring_idle();
  check_deliveries(frames);
  check_closed_ring(frames);

  // the corrupted frame
  for (int node = 0; node < NODES; node++) begin
    read_counters(node, snapshot);
    counts_before[node] = snapshot;
  end
  faults_allowed = 1;
  corrupt_node   = 0;
  corrupt_frame  = FRAMES - 1;
  corrupt_byte   = 100;
  corrupt_at[tx_b_link(0)] = corrupt_byte;
  send_host_frames(0, FRAMES - 1, FRAMES - 1, 0, 0);
  wait_ring_idle();
  frames[0] = FRAMES;
  check(corrupted[tx_b_link(0)] == 1, "stimulus: the frame was corrupted on the link");
  check_deliveries(frames);
  for (int node = 0; node < NODES; node++) begin
    read_counters(node, snapshot);
    counts_after[node] = snapshot;
  end
  check(stomps[tx_b_link(1)] == 1, $sformatf("node 1 stomped %0d frames", stomps[tx_b_link(1)]));
  stomped_by_2 = stomps[tx_b_link(2)];
  check(stomped_by_2 <= 1, $sformatf("node 2 stomped %0d frames", stomped_by_2));
  $display("node 2 %s the stomped frame", stomped_by_2 ? "forwarded and stomped" : "dropped");
  for (int node = 0; node < NODES; node++) begin
    longint delta[string];
    longint first_counts[string];
    longint last_counts[string];
    first_counts = counts_before[node];
    last_counts  = counts_after[node];
    foreach (last_counts[name]) delta[name] = 0;
    case (node)
      0: begin
        delta["SENT_LOCAL_A"]   = 1;
        delta["SENT_LOCAL_B"]   = 1;
        delta["HOST_TX_STORED"] = 1;
        delta["RECEIVED_B"]     = 1;
        delta["OWN_REMOVED_B"]  = 1;
        delta["RECEIVED_A"]     = stomped_by_2;
        delta["CRC_ERR_A"]      = stomped_by_2;
      end
      1: begin
        delta["RECEIVED_A"]  = 1;
        delta["CRC_ERR_A"]   = 1;
        delta["SENT_FWD_B"]  = 1;
        delta["STOMPED_B"]   = 1;
        delta["RECEIVED_B"]  = 1;
        delta["DELIVERED_B"] = 1;
        delta["FORWARDED_B"] = 1;
        delta["SENT_FWD_A"]  = 1;
      end
      default: begin
        delta["RECEIVED_A"]    = 1;
        delta["CRC_ERR_A"]     = 1;
        delta["SENT_FWD_B"]    = stomped_by_2;
        delta["STOMPED_B"]     = stomped_by_2;
        delta["FWD_DROPPED_A"] = 1 - stomped_by_2;
        delta["RECEIVED_B"]    = 1;
        delta["DELIVERED_B"]   = 1;
        delta["FORWARDED_B"]   = 1;
        delta["SENT_FWD_A"]    = 1;
      end
    endcase
    foreach (delta[name]) begin
      check(last_counts[name] - first_counts[name] == delta[name], $sformatf(
            "node %0d: counter %s rose by %0d for the corrupted frame, expected %0d", node, name,
            last_counts[name] - first_counts[name], delta[name]));
    end
  end
endtask

// ===========================================================================
// A broken link
// ===========================================================================

// both links of a pair idle or at least 24 bytes into a frame, so a cut
// leaves a burst that still holds its HSR tag
function automatic bit cut_moment(int pair);
  for (int link = 2 * pair; link < 2 * pair + 2; link++) begin
    if (in_burst[link] && after_sfd[link] && burst_bytes[link] < 24) return 0;
  end
  return 1;
endfunction

// The link between node 0 port B and node 1 port A breaks while every node
// sends: the receivers see idle at once and both transmit clocks stop, so
// both ports go down. Every frame still reaches every host it is for
// exactly once over the other path. The link is restored and the rest of the
// frames use both paths again.
task automatic test_hsr_ring3_break();
  int          frames[NODES];
  logic [31:0] value;
  longint      values[string];
  frames = '{FRAMES, FRAMES, FRAMES};
  fork
    send_host_frames(0, 0, FRAMES - 1, 1500, 5000);
    send_host_frames(1, 0, FRAMES - 1, 1500, 5000);
    send_host_frames(2, 0, FRAMES - 1, 1500, 5000);
    begin
      while (host_sent[0] < 12) @(posedge core_clk[0]);
      while (!cut_moment(0)) @(posedge link_clk[0]);
      faults_allowed = 1;
      link_cut[0]    = 1;
      link_cut[1]    = 1;
      #(4.0 * 2.0 * GMII_HALF_NS);
      link_hold[0] = 1;
      link_hold[1] = 1;
      #(3000.0);
      reg_read(0, "PORT_STATUS", value);
      check(value[1:0] == 2'b01, $sformatf("node 0: PORT_STATUS %08x with port B's link broken",
                                           value));
      reg_read(1, "PORT_STATUS", value);
      check(value[1:0] == 2'b10, $sformatf("node 1: PORT_STATUS %08x with port A's link broken",
                                           value));
      while (host_sent[0] < 28) @(posedge core_clk[0]);
      link_hold[0]    = 0;
      link_hold[1]    = 0;
      link_restore[0] = 1;
      link_restore[1] = 1;
      #(3000.0);
      reg_read(0, "PORT_STATUS", value);
      check(value[1:0] == 2'b11, $sformatf("node 0: PORT_STATUS %08x with the link restored",
                                           value));
      reg_read(1, "PORT_STATUS", value);
      check(value[1:0] == 2'b11, $sformatf("node 1: PORT_STATUS %08x with the link restored",
                                           value));
      #(20000.0);
      faults_allowed = 0;
    end
  join
  wait_ring_idle();
  check_deliveries(frames);
  read_counters(0, values);
  check(values["NOT_ADMITTED_A"] > 0, "stimulus: node 0 refused frames for its broken port B");
  read_counters(1, values);
  check(values["NOT_ADMITTED_B"] > 0, "stimulus: node 1 refused frames for its broken port A");
endtask

// ===========================================================================
// A bad frame of a source outside the ring
// ===========================================================================

// Node 0's first frame, a broadcast, has a bit of its source MAC flipped on
// the link to node 1, so it arrives with a bad FCS and the source of no
// node. Node 1 has started it and stomps it so that the next node drops it.
// No node can take it as its own, and a bad frame marks no window, so the
// test requires that it passes each link at most once; the good copy that
// goes the other way reaches both other hosts.
task automatic test_hsr_ring3_stomp_alien();
  int frames[NODES];
  int passes;
  frames         = '{1, 0, 0};
  faults_allowed = 1;
  corrupt_node   = 0;
  corrupt_frame  = 0;
  corrupt_byte   = 10;
  corrupt_at[tx_b_link(0)] = corrupt_byte;
  send_host_frames(0, 0, 0, 0, 0);
  #(30000.0);
  check(corrupted[tx_b_link(0)] == 1, "stimulus: the frame was corrupted on the link");
  check_deliveries(frames);
  passes = 0;
  for (int link = 0; link < LINKS; link++) begin
    check(stomps[link] <= 1, $sformatf("link %s carried the bad frame %0d times in 30 us",
                                       link_name(link), stomps[link]));
    passes += stomps[link];
  end
  $display("MEASURE hsr_ring3_stomp_alien_passes_30us %0d", passes);
endtask
