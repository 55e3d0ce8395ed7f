// =============================================================================
// tbr_hsr_ring_tb_env.svh : host agents, link scoreboard and node settings
// =============================================================================

// ===========================================================================
// Settings of the nodes, as the frame generator assumes them
// ===========================================================================

localparam logic [47:0] MCAST_A     = 48'h01_15_4E_00_01_00;  // filter index 59
localparam logic [47:0] MCAST_B     = 48'h01_00_5E_00_00_01;  // filter index 1
localparam int          MCAST_A_BIT = 59;
localparam int          MCAST_B_BIT = 1;
localparam int          FRAMES      = 40;    // host frames of each node in ring.hex
localparam string       CASE_FILE   = "dv/tests/cases/hsr/ring.hex";

function automatic logic [47:0] node_mac(int node);
  return 48'h02_4E_00_00_10_00 | 48'(node);
endfunction

function automatic logic [2:0] node_net_id(int node);
  return 3'(node + 1);
endfunction

function automatic logic [63:0] node_filter(int node);
  logic [63:0] filter;
  filter = '0;
  if (node >= 1) filter[MCAST_A_BIT] = 1'b1;
  if (node >= 2) filter[MCAST_B_BIT] = 1'b1;
  return filter;
endfunction

function automatic int node_of(logic [47:0] mac);
  for (int node = 0; node < NODES; node++) if (node_mac(node) == mac) return node;
  return -1;
endfunction

// ===========================================================================
// Agents
// ===========================================================================

frame_library cases;
axil_master   axil       [NODES];
axis_source   host_source[NODES];
axis_sink     host_sink  [NODES];
pcap_writer   pcap       [LINKS];

// host frames each node has stored so far; frame K has sequence K
int           host_sent  [NODES];

// what the test lets happen on a link: stomped and cut bursts
bit           faults_allowed;

// ===========================================================================
// Scoreboard of the links
// ===========================================================================

// appearances of each copy on each link: [link][node][frame][LanId]
int  seen_on_link[LINKS][NODES][FRAMES][2];
int  stomps      [LINKS];
int  cuts        [LINKS];
int  fragments   [LINKS];
int  good_bursts [LINKS];

// the node, frame and LanId of a burst, from its source MAC and HSR tag
function automatic bit identify(bytes_t raw, output int node, output int frame, output int lan_id);
  int tag_at;
  node   = node_of(get48(raw, 6));
  tag_at = get16(raw, 12) == 16'h8100 ? 16 : 12;
  frame  = int'(get16(raw, tag_at + 4));
  lan_id = raw.size() > tag_at + 2 ? int'(raw[tag_at+2][4]) : 0;
  return node >= 0 && frame < FRAMES && get16(raw, tag_at) == 16'h892F && raw.size() > tag_at + 5;
endfunction

function automatic bytes_t wire_case(int node, int frame, int lan_id);
  return cases.get($sformatf("wire_%0d_%0d_%s", node, frame, lan_id ? "b" : "a"));
endfunction

// Every burst with an SFD goes into the link's capture file. A good burst
// must be the generator's frame for its source, sequence and LanId, byte
// for byte, and on a link of its direction: LanId 1 copies travel on the
// even links, LanId 0 copies on the odd ones. A bad burst is allowed only
// where the test makes one, and its bytes up to the last must still be
// those of a known frame.
function automatic void link_burst(int link, bytes_t raw, int preamble, bit had_sfd, int er_at,
                                   int er_bytes, realtime t_en, realtime t_sfd, realtime t_end,
                                   bit flipped);
  int     node;
  int     frame;
  int     lan_id;
  bit     known;
  bytes_t wanted_bytes;
  bit     good;
  if (!had_sfd || raw.size() < 5) begin
    fragments[link]++;
    check(faults_allowed || preamble == 7, $sformatf(
          "link %s: burst of %0d preamble bytes without a frame at %0.1f ns", link_name(link),
          preamble, t_en));
    return;
  end
  pcap[link].write(t_sfd, strip(raw, 4));
  check(preamble == 7, $sformatf("link %s: preamble of %0d bytes at %0.1f ns", link_name(link),
                                 preamble, t_en));
  known = identify(raw, node, frame, lan_id);
  good  = er_bytes == 0 && fcs_ok(raw);
  if (known) wanted_bytes = wire_case(node, frame, lan_id);

  if (good) begin
    good_bursts[link]++;
    check(known, $sformatf("link %s: good frame of no node at %0.1f ns: %s", link_name(link), t_en,
                           hex_of(raw, 24)));
    if (!known) return;
    check(same_bytes(raw, wanted_bytes), $sformatf(
          "link %s: frame %0d of node %0d LanId %0d differs from the generator's: %s",
          link_name(link), frame, node, lan_id, hex_of(raw, 40)));
    check(lan_id == (link % 2 == 0), $sformatf(
          "link %s: LanId %0d copy of node %0d frame %0d travels against its direction",
          link_name(link), lan_id, node, frame));
    seen_on_link[link][node][frame][lan_id]++;
    check(seen_on_link[link][node][frame][lan_id] == 1, $sformatf(
          "link %s: node %0d frame %0d LanId %0d passed %0d times", link_name(link), node, frame,
          lan_id, seen_on_link[link][node][frame][lan_id]));
    return;
  end

  // a stomped frame ends with TX_ER on its last byte only; a cut one has
  // neither TX_ER nor a good FCS
  if (er_bytes > 0) begin
    stomps[link]++;
    check(er_bytes == 1 && er_at == raw.size() - 1, $sformatf(
          "link %s: TX_ER on %0d bytes from byte %0d of %0d", link_name(link), er_bytes, er_at,
          raw.size()));
  end else begin
    cuts[link]++;
  end
  check(faults_allowed, $sformatf("link %s: %s frame of %0d bytes at %0.1f ns: %s", link_name(link),
                                  er_bytes > 0 ? "stomped" : "cut", raw.size(), t_en,
                                  hex_of(raw, 24)));
  if (known) begin
    int limit;
    limit = raw.size() - 1 < wanted_bytes.size() ? raw.size() - 1 : wanted_bytes.size();
    for (int index = 0; index < limit; index++) begin
      if (raw[index] !== wanted_bytes[index]
          && !(flipped || corrupted_frame(link, node, frame, index))) begin
        fail($sformatf("link %s: bad frame of node %0d frame %0d differs at byte %0d",
                       link_name(link), node, frame, index));
        break;
      end
    end
  end
endfunction

// the frame the test corrupted on purpose, and the byte it flipped
int corrupt_node  = -1;
int corrupt_frame = -1;
int corrupt_byte  = -1;

function automatic bit corrupted_frame(int link, int node, int frame, int index);
  return node == corrupt_node && frame == corrupt_frame && index == corrupt_byte;
endfunction

// ===========================================================================
// Scoreboard of each node's host
// ===========================================================================

int delivered  [NODES][NODES][FRAMES];
int delivered_on[NODES][2];

class ring_host_board extends host_listener;
  int           node;
  frame_library cases;
  int           packets;

  function new(int node, frame_library cases);
    this.node  = node;
    this.cases = cases;
  endfunction

  virtual function void host_beat(logic [31:0] data, bit first, bit last);
  endfunction

  virtual function void host_cut(host_packet packet);
    fail($sformatf("node %0d: host packet cut", node));
  endfunction

  virtual function void host_frame(host_packet packet);
    logic [31:0] header[4];
    bytes_t      data;
    int          source;
    int          frame;
    int          lan_id;
    int          port;
    bytes_t      wanted_bytes;
    packets++;
    if (packet.words.size() < 5) begin
      fail($sformatf("node %0d: host packet of %0d words", node, packet.words.size()));
      return;
    end
    for (int index = 0; index < 4; index++) header[index] = packet.words[index];
    for (int word = 4; word < packet.words.size(); word++) begin
      for (int lane = 0; lane < 4; lane++) begin
        if (word < packet.words.size() - 1 || packet.last_keep[lane]) begin
          data.push_back(packet.words[word][8*lane+:8]);
        end
      end
    end
    source = node_of(get48(data, 6));
    frame  = int'(header[1][15:0]);
    lan_id = int'(header[0][20]);
    port   = int'(header[0][16]);
    if (source < 0 || source == node || frame >= FRAMES || header[1][31:16] != 0) begin
      fail($sformatf("node %0d: host frame of no other node: header %08x %08x, %s", node, header[0],
                     header[1], hex_of(data, 24)));
      return;
    end
    check(cases.get_meta($sformatf("host_%0d_%0d", source, frame), "to") >> node & 1, $sformatf(
          "node %0d: frame %0d of node %0d is not for its host", node, frame, source));
    wanted_bytes = cases.get($sformatf("deliver_%0d_%0d", source, frame));
    check(same_bytes(data, wanted_bytes), $sformatf(
          "node %0d: frame %0d of node %0d delivered as %s, expected %s", node, frame, source,
          hex_of(data, 32), hex_of(wanted_bytes, 32)));
    check(header[0][15:0] == data.size() && header[0][17] == 1'b0 && header[0][19] == 1'b0
          && header[0][18] == cases.get_meta($sformatf("deliver_%0d_%0d", source, frame), "vlan")
          && header[0][23:21] == node_net_id(source) && header[0][31:24] == 0, $sformatf(
          "node %0d: host header word 0 %08x for frame %0d of node %0d", node, header[0], frame,
          source));

    // a LanId 0 copy left its source on port A and travels on the odd links,
    // so it arrives on port B; a LanId 1 copy arrives on port A
    check(port == 1 - lan_id, $sformatf("node %0d: LanId %0d copy delivered from port %0d", node,
                                        lan_id, port));
    check(header[2][31:30] == 2'b00 && header[2][29:0] < 30'd1_000_000_000, $sformatf(
          "node %0d: stamp word %08x", node, header[2]));
    delivered[node][source][frame]++;
    delivered_on[node][port]++;
    check(delivered[node][source][frame] == 1, $sformatf(
          "node %0d: frame %0d of node %0d delivered %0d times", node, frame, source,
          delivered[node][source][frame]));
  endfunction
endclass

ring_host_board host_board[NODES];

// ===========================================================================
// Build, reset and settings
// ===========================================================================

task automatic build_env();
  define_registers();
  cases = new();
  cases.load(CASE_FILE);
  for (int link = 0; link < LINKS; link++) begin
    pcap[link]       = new({out_dir, "/", link_name(link), ".pcap"});
    corrupt_at[link] = -1;
  end
  for (int node = 0; node < NODES; node++) begin
    axil[node]        = new(axil_vif[node]);
    host_source[node] = new(host_tx_vif[node]);
    host_sink[node]   = new(host_rx_vif[node]);
    host_board[node]  = new(node, cases);
    host_sink[node].listener = host_board[node];
    host_source[node].gap_percent = 0;
  end
  fork
    host_source[0].run();
    host_source[1].run();
    host_source[2].run();
    host_sink[0].run();
    host_sink[1].run();
    host_sink[2].run();
  join_none
endtask

// every domain starts in reset; the link domains leave it first, the cores
// once every link clock has ticked
task automatic power_on_reset();
  for (int node = 0; node < NODES; node++) begin
    core_rst_n[node] = 1'b0;
    axil[node].init();
  end
  for (int link = 0; link < LINKS; link++) begin
    tx_rst_n[link] = 1'b0;
    rx_rst_n[link] = 1'b0;
  end
  fork
    release_link_reset(0);
    release_link_reset(1);
    release_link_reset(2);
    release_link_reset(3);
    release_link_reset(4);
    release_link_reset(5);
  join
  #(200.0);
  fork
    release_core_reset(0);
    release_core_reset(1);
    release_core_reset(2);
  join
  #(1500.0);
endtask

task automatic release_link_reset(int link);
  repeat (rng.range(2, 4)) @(posedge link_clk[link]);
  tx_rst_n[link] <= 1'b1;
  rx_rst_n[link] <= 1'b1;
endtask

task automatic release_core_reset(int node);
  repeat (rng.range(10, 40)) @(posedge core_clk[node]);
  core_rst_n[node] <= 1'b1;
endtask

task automatic reg_write(int node, string name, logic [31:0] value);
  logic [1:0] response;
  axil[node].write(reg_map[name], value, response);
  check(response == AXI_RESP_OKAY, $sformatf("node %0d: write of %s answered %0d", node, name,
                                             response));
endtask

task automatic reg_read(int node, string name, output logic [31:0] value);
  logic [1:0] response;
  axil[node].read(reg_map[name], value, response);
  check(response == AXI_RESP_OKAY, $sformatf("node %0d: read of %s answered %0d", node, name,
                                             response));
endtask

task automatic configure_nodes();
  for (int node = 0; node < NODES; node++) begin
    logic [47:0] mac;
    logic [63:0] filter;
    mac    = node_mac(node);
    filter = node_filter(node);
    reg_write(node, "MAC_LO", mac[31:0]);
    reg_write(node, "MAC_HI", {16'h0, mac[47:32]});
    reg_write(node, "NET_ID", {29'h0, node_net_id(node)});
    reg_write(node, "MCAST_LO", filter[31:0]);
    reg_write(node, "MCAST_HI", filter[63:32]);
  end
endtask

// ===========================================================================
// Host traffic
// ===========================================================================

// host frames first to last of a node, each after a random idle time
task automatic send_host_frames(int node, int first, int last, int idle_min, int idle_max);
  for (int frame = first; frame <= last; frame++) begin
    string       name;
    host_tx_item item;
    name = $sformatf("host_%0d_%0d", node, frame);
    check(host_sent[node] == frame, $sformatf("node %0d: host frame %0d out of order", node,
                                              frame));
    item = host_source[node].queue_frame(cases.get(name),
                                         {2'b00, cases.get_meta(name, "express") != 0, 9'h000});
    host_sent[node]++;
    while (!item.done) @(posedge core_clk[node]);
    #(real'(rng.range(idle_min, idle_max)));
  end
endtask

function automatic bit links_idle();
  for (int link = 0; link < LINKS; link++) if (in_burst[link]) return 0;
  return 1;
endfunction

// waits until no link has carried a burst for 5 us
task automatic wait_ring_idle(real timeout_ns = 500000.0);
  realtime limit;
  realtime quiet_since;
  limit       = $realtime + timeout_ns;
  quiet_since = $realtime;
  while ($realtime < limit) begin
    @(posedge core_clk[0]);
    if (!links_idle()) quiet_since = $realtime;
    else if ($realtime - quiet_since > 5000.0) break;
  end
  check($realtime < limit, "the ring did not fall idle");
endtask

// ===========================================================================
// Counters
// ===========================================================================

string counter_names[18] = '{
    "RECEIVED", "FORWARDED", "OWN_REMOVED", "FWD_DUP", "HOST_DUP", "NOT_ADMITTED", "STOMPED",
    "UNTAGGED", "LSDU_ERR", "CRC_ERR", "RING_DROP", "DELIVERED", "FWD_DROPPED", "OVERSIZE_CUT",
    "SENT_FWD", "SENT_LOCAL", "HOST_TX_STORED", "HOST_TX_DROP_SIZE"
};

// counters of one node by name, port counters with the suffix _A and _B
task automatic read_counters(int node, ref longint values[string]);
  logic [31:0] value;
  values.delete();
  foreach (counter_names[index]) begin
    string name;
    name = counter_names[index];
    if (name == "HOST_TX_STORED" || name == "HOST_TX_DROP_SIZE") begin
      reg_read(node, name, value);
      values[name] = value;
    end else begin
      reg_read(node, {name, "_A"}, value);
      values[{name, "_A"}] = value;
      reg_read(node, {name, "_B"}, value);
      values[{name, "_B"}] = value;
    end
  end
  reg_read(node, "DD.NODE_NEW", value);
  values["NODE_NEW"] = value;
endtask

function automatic void expect_counter(int node, longint values[string], string name, longint want);
  check(values.exists(name) && values[name] == want, $sformatf(
        "node %0d: counter %s reads %0d, expected %0d", node, name,
        values.exists(name) ? values[name] : -1, want));
endfunction

// ===========================================================================
// End of test
// ===========================================================================

task automatic finish_test();
  foreach (pcap[link]) pcap[link].close();
  for (int link = 0; link < LINKS; link++) begin
    $display("link %s: %0d good, %0d stomped, %0d cut, %0d fragments", link_name(link),
             good_bursts[link], stomps[link], cuts[link], fragments[link]);
  end
  for (int node = 0; node < NODES; node++) begin
    $display("node %0d: %0d host frames sent, %0d delivered to its host", node, host_sent[node],
             host_board[node].packets);
  end
  if (errors_seen == 0 && checks_done > 0) begin
    $display("RESULT: PASS checks=%0d", checks_done);
  end else begin
    $display("RESULT: FAIL errors=%0d checks=%0d", errors_seen, checks_done);
  end
  $finish;
endtask
