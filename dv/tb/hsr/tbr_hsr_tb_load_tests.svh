// =============================================================================
// tbr_hsr_tb_load_tests.svh : host bursts, express load, line rate, full buffers
// =============================================================================

// ===========================================================================
// Bursts on the wire of one port
// ===========================================================================

// one burst with an SFD, as the transmit monitor of a port saw it
class wire_burst;
  int          port;
  int          kind;      // KIND_FWD, KIND_EXP or KIND_NRM
  logic [47:0] source;
  int          seq;
  realtime     t_en;
  realtime     t_sfd;
  realtime     t_end;
  realtime     t_ready;   // forwarded frames: latest moment the verdict is out
  bit          good;      // FCS good and no TX_ER
  bit          tx_er;
  bytes_t      raw;
endclass

// Keeps every burst of one port in order. Local frames are told apart by
// the node's own source MAC, and their kind comes from the sequence numbers
// the test gave to express frames. The verdict time of a forwarded frame is
// that of the model's entry the checker has just matched.
class wire_log extends tx_listener;
  int          port;
  hsr_model    model;
  logic [47:0] own_mac;
  bit          express_seq[int];
  wire_burst   bursts[$];
  int          fragments;

  function new(hsr_model model, int port, logic [47:0] own_mac);
    this.model   = model;
    this.port    = port;
    this.own_mac = own_mac;
  endfunction

  virtual function void tx_frame(gmii_tx_frame frame);
    wire_burst burst;
    int        tag_at;
    if (frame.fragment) begin
      fragments++;
      return;
    end
    burst        = new();
    burst.port   = port;
    burst.raw    = frame.raw;
    burst.source = get48(frame.raw, 6);
    tag_at       = get16(frame.raw, 12) == VLAN_TPID ? 16 : 12;
    burst.seq    = int'(get16(frame.raw, tag_at + 4));
    burst.t_en   = frame.t_en;
    burst.t_sfd  = frame.t_sfd;
    burst.t_end  = frame.t_end;
    burst.tx_er  = frame.tx_er_seen;
    burst.good   = frame.fcs_good && !frame.tx_er_seen;
    if (burst.source == own_mac) begin
      burst.kind = express_seq.exists(burst.seq) ? KIND_EXP : KIND_NRM;
    end else begin
      burst.kind    = KIND_FWD;
      burst.t_ready = frame.t_en;
      for (int index = model.fwd_q[port].size() - 1; index >= 0; index--) begin
        if (model.fwd_q[port][index].sent && model.fwd_q[port][index].t_en == frame.t_en) begin
          burst.t_ready = model.fwd_q[port][index].t_ready;
          break;
        end
      end
    end
    bursts.push_back(burst);
  endfunction

  function int count(int kind, bit good_only = 1);
    int found;
    found = 0;
    foreach (bursts[index]) begin
      if (bursts[index].kind == kind && (bursts[index].good || !good_only)) found++;
    end
    return found;
  endfunction
endclass

wire_log port_log[2];

// the most words a buffer holds: an admitted frame on top of the admission fill
localparam int FILL_LIMIT = FWD_ADMIT_FILL + FRAME_MAX / 4;

task automatic attach_wire_logs();
  for (int port = 0; port < 2; port++) begin
    port_log[port] = new(model, port, OWN_MAC);
    tx_monitor[port].listeners.push_back(port_log[port]);
  end
endtask

// A host frame whose sequence number is noted for the wire logs. Every
// stored frame takes the next number, so the model's counter is the one the
// node gives it.
function automatic void local_send(bytes_t data, bit express = 0);
  if (port_log[0] != null && express && data.size() >= HOST_FRAME_MIN
      && data.size() <= HOST_FRAME_MAX) begin
    for (int port = 0; port < 2; port++) port_log[port].express_seq[model.host_seq] = 1;
  end
  void'(host_send(data, express));
endfunction

// ===========================================================================
// Receiving node: host window of one source by the frame-end rows
// ===========================================================================

// A node further along the ring that receives both copies of the local
// frames. It applies rows N1, C1 and C3 to C5 of the host window. The quiet
// time of 100 ms never passes in these tests, so row C2 cannot apply, and a
// trial once opened stays open.
class window_receiver;
  bit          known;
  logic [15:0] base;
  logic [63:0] host;
  bit          trial;
  logic [15:0] tbase;
  logic [63:0] thost;
  int          delivered[int];
  int          copies;
  int          discarded;
  int          out_of_window;

  function bit receive(logic [15:0] seq);
    logic [15:0] ahead;
    logic [15:0] behind;
    logic [15:0] trial_ahead;
    logic [15:0] trial_behind;
    bit          deliver;
    int          position;
    copies++;
    position = int'(seq[5:0]);
    if (!known) begin
      known    = 1;
      base     = seq;
      host     = '0;
      host[position] = 1'b1;
      deliver  = 1;
    end else begin
      ahead        = seq - base;
      behind       = base - seq;
      trial_ahead  = seq - tbase;
      trial_behind = tbase - seq;
      if (behind <= 16'd63) begin
        deliver        = !host[position];
        host[position] = 1'b1;
        trial          = 0;
      end else if (trial && trial_behind <= 16'd63) begin
        out_of_window++;
        deliver         = !thost[position];
        thost[position] = 1'b1;
      end else if (ahead >= 16'd1 && ahead <= 16'd32767) begin
        for (int step = 1; step <= 64 && step <= int'(ahead); step++) begin
          host[6'(base+16'(step))] = 1'b0;
        end
        base           = seq;
        host[position] = 1'b1;
        trial          = 0;
        deliver        = 1;
      end else begin
        out_of_window++;
        if (trial && trial_ahead >= 16'd1 && trial_ahead <= 16'd32767) begin
          for (int step = 1; step <= 64 && step <= int'(trial_ahead); step++) begin
            thost[6'(tbase+16'(step))] = 1'b0;
          end
        end else begin
          thost = '0;
          trial = 1;
        end
        tbase           = seq;
        thost[position] = 1'b1;
        deliver         = 1;
      end
    end
    if (deliver) begin
      if (delivered.exists(int'(seq))) delivered[int'(seq)]++;
      else delivered[int'(seq)] = 1;
    end else begin
      discarded++;
    end
    return deliver;
  endfunction
endclass

// local bursts of both ports in the order they ended
function automatic void local_bursts(ref wire_burst merged[$]);
  int next[2];
  merged.delete();
  next = '{0, 0};
  forever begin
    int pick;
    pick = -1;
    for (int port = 0; port < 2; port++) begin
      while (next[port] < port_log[port].bursts.size()
             && port_log[port].bursts[next[port]].kind == KIND_FWD) begin
        next[port]++;
      end
      if (next[port] < port_log[port].bursts.size()) begin
        realtime ends;
        ends = port_log[port].bursts[next[port]].t_end;
        if (pick < 0 || ends < port_log[pick].bursts[next[pick]].t_end) pick = port;
      end
    end
    if (pick < 0) break;
    merged.push_back(port_log[pick].bursts[next[pick]]);
    next[pick]++;
  end
endfunction

// ===========================================================================
// One port loaded by forwarding and a long host burst (review H2)
// ===========================================================================

// ring frames on port B only, forwarded to port A, one every 1.3 to 1.5 us
task automatic forward_load_a(int count);
  for (int index = 0; index < count; index++) begin
    ring.send(ring_mac(1 + index % 2), OTHER_MAC, rng.range(64, 96), 0.0, $realtime, 0, -1, 0, 1,
              "forward load");
    wait_ns(real'(rng.range(1300, 1500)));
  end
endtask

// Feeds both copies of every host frame, in the order they ended on the
// wire, to a receiving node, and checks that each frame reached its host
// exactly once and that no copy fell outside its window. Returns the
// largest distance between a copy and the newest copy already sent on the
// other port.
function automatic int receive_host_frames(int frames);
  window_receiver receiver;
  wire_burst      merged[$];
  int             highest[2];
  int             skew_max;
  receiver = new();
  local_bursts(merged);
  highest  = '{-1, -1};
  skew_max = 0;
  foreach (merged[index]) begin
    wire_burst burst;
    burst = merged[index];
    check(burst.good, $sformatf("local frame seq %0d on port %s ended bad", burst.seq,
                                port_name(burst.port)));
    void'(receiver.receive(16'(burst.seq)));
    if (highest[1-burst.port] - burst.seq > skew_max) skew_max = highest[1-burst.port] - burst.seq;
    if (burst.seq > highest[burst.port]) highest[burst.port] = burst.seq;
  end
  check(receiver.copies == 2 * frames, $sformatf(
        "receiving node got %0d copies of %0d host frames", receiver.copies, frames));
  for (int seq = 0; seq < frames; seq++) begin
    check(receiver.delivered.exists(seq) && receiver.delivered[seq] == 1, $sformatf(
          "receiving node delivered host frame seq %0d %0d times", seq,
          receiver.delivered.exists(seq) ? receiver.delivered[seq] : 0));
  end
  check(receiver.out_of_window == 0, $sformatf(
        "%0d copies fell outside the receiving node's window", receiver.out_of_window));
  check(skew_max <= WINDOW / 2, $sformatf(
        "the copies of a host frame left %0d sequence numbers apart", skew_max));
  $display("receiving node: %0d copies, %0d frames delivered, %0d copies discarded",
           receiver.copies, receiver.delivered.size(), receiver.discarded);
  return skew_max;
endfunction

// Port B receives ring frames that leave on port A, so port A sends the
// host's frames in turn with forwarded ones while port B sends only host
// frames. The host sends 160 short normal frames back to back.
task automatic test_hsr_host_burst();
  int          frames;
  int          unsent_max;
  int          skew_max;
  logic [31:0] value;
  bit          burst_done;
  frames     = 160;
  unsent_max = 0;
  burst_done = 0;
  ring.closed = 0;
  add_ring_nodes(2);
  attach_wire_logs();
  host_source.gap_percent = 0;
  fork
    forward_load_a(200);
    begin
      wait_ns(4000.0);
      for (int index = 0; index < frames; index++) begin
        local_send(host_bytes(BCAST, rng.range(14, 46), index));
      end
      wait_host_idle();
      burst_done = 1;
    end
    begin
      wait_ns(4000.0);
      while (!burst_done) begin
        reg_read("HOST_TX_UNSENT", value);
        check(value[6:0] <= HOST_UNSENT_MAX, $sformatf(
              "HOST_TX_UNSENT reads %0d, above %0d", value[6:0], HOST_UNSENT_MAX));
        if (value[6:0] > unsent_max) unsent_max = value[6:0];
        wait_ns(700.0);
      end
    end
  join
  wait_idle();
  drain();
  skew_max = receive_host_frames(frames);
  check(unsent_max >= HOST_UNSENT_MAX - 4, $sformatf(
        "stimulus: host frames not yet sent on both ports reached only %0d", unsent_max));
  check(port_log[0].count(KIND_FWD) >= 150, "stimulus: port A forwarded the load");
  $display("MEASURE hsr_host_burst_copy_skew_max %0d", skew_max);
  $display("MEASURE hsr_host_burst_unsent_max %0d", unsent_max);
endtask

// The same load, with express frames that overtake normal ones. The host
// sends a few normal frames and then a long run of express frames back to
// back, twice. Port B sends them as they come; port A sends an express
// frame ahead of every forwarded one, so a normal frame waits there.
task automatic test_hsr_host_burst_express();
  int frames;
  int skew_max;
  frames = 0;
  ring.closed = 0;
  add_ring_nodes(2);
  attach_wire_logs();
  host_source.gap_percent = 0;
  fork
    forward_load_a(260);
    begin
      wait_ns(4000.0);
      for (int round = 0; round < 2; round++) begin
        for (int index = 0; index < 4; index++) begin
          local_send(host_bytes(BCAST, rng.range(14, 46), frames++));
        end
        for (int index = 0; index < 100; index++) begin
          local_send(host_bytes(BCAST, rng.range(14, 46), frames++), 1);
        end
        wait_host_idle();
      end
    end
  join
  wait_idle();
  drain();
  skew_max = receive_host_frames(frames);
  check(port_log[0].count(KIND_FWD) >= 200, "stimulus: port A forwarded the load");
  $display("MEASURE hsr_host_burst_express_copy_skew_max %0d", skew_max);
endtask

// ===========================================================================
// Express frames back to back while the ring forwards (review H4)
// ===========================================================================

// ring frames on one port only, each followed by an idle time
task automatic forward_stream(int port, int count, int size_min, int size_max, int idle_min,
                              int idle_max, logic [47:0] destination, int first_node);
  for (int index = 0; index < count; index++) begin
    int size;
    size = rng.range(size_min, size_max);
    ring.send(ring_mac(first_node + index % 2), destination, size, $realtime, $realtime,
              rng.chance(20), -1, port == 0, port == 1, "ring load");
    wait_ns((size + 8) * BYTE_NS + real'(rng.range(idle_min, idle_max)));
  end
endtask

// Every forwarded frame starts within the bound of the choice rule: from
// the first choice at which it waits, at most the frame on the wire, one
// express and one normal frame, each with its 12-byte gap. The bursts
// between are the ones the wire shows, and the port must not idle while the
// frame waits.
function automatic void check_forward_wait(int port, ref real worst_wait_ns,
                                           ref real least_margin_ns, ref int behind_express,
                                           ref int behind_both);
  realtime previous_start;
  previous_start = -1.0e9;
  foreach (port_log[port].bursts[index]) begin
    wire_burst frame;
    realtime   from;
    realtime   latest;
    int        express;
    int        normal;
    int        earlier;
    frame = port_log[port].bursts[index];
    if (frame.kind != KIND_FWD) continue;
    from    = frame.t_ready > previous_start ? frame.t_ready : previous_start;
    express = 0;
    normal  = 0;

    // the burst on the wire at 'from', or the last one before it
    earlier = -1;
    for (int other = 0; other < index; other++) begin
      if (port_log[port].bursts[other].t_en <= from) earlier = other;
    end
    latest = from + 34.0;
    if (earlier >= 0 && port_log[port].bursts[earlier].t_end + 12.0 * BYTE_NS > latest) begin
      latest = port_log[port].bursts[earlier].t_end + 12.0 * BYTE_NS;
    end
    for (int other = earlier + 1; other < index; other++) begin
      wire_burst between;
      between = port_log[port].bursts[other];
      if (between.kind == KIND_EXP) express++;
      else if (between.kind == KIND_NRM) normal++;
      latest += between.t_end - between.t_en + 12.0 * BYTE_NS;
    end
    check(express <= 1 && normal <= 1, $sformatf(
          "port %s: forwarded frame at %0.1f ns waited for %0d express and %0d normal frames",
          port_name(port), frame.t_en, express, normal));
    check(frame.t_en <= latest + 3.0 * BYTE_NS, $sformatf(
          "port %s: forwarded frame started at %0.1f ns, %0.1f ns after its bound", port_name(port),
          frame.t_en, frame.t_en - latest));
    if (frame.t_en - from > worst_wait_ns) worst_wait_ns = frame.t_en - from;
    if (latest + 3.0 * BYTE_NS - frame.t_en < least_margin_ns) begin
      least_margin_ns = latest + 3.0 * BYTE_NS - frame.t_en;
    end
    if (express > 0) behind_express++;
    if (express > 0 && normal > 0) behind_both++;
    previous_start = frame.t_en;
  end
endfunction

// SFDs launched on a port since a moment
function automatic int sfds_since(int port, realtime from);
  int found;
  found = 0;
  foreach (port_log[port].bursts[index]) if (port_log[port].bursts[index].t_sfd > from) found++;
  if (tx_monitor[port].busy && tx_monitor[port].last_sfd > from) begin
    int last;
    last = port_log[port].bursts.size() - 1;
    if (last < 0 || tx_monitor[port].last_sfd > port_log[port].bursts[last].t_sfd) found++;
  end
  return found;
endfunction

// The longest wait the rule allows. A normal frame leaves port Q while two
// forwarded frames and a second normal frame arrive: the first forwarded
// frame has the turn, then the normal frame, and an express frame stored
// during it goes next, so the second forwarded frame waits for a normal and
// an express frame.
task automatic wait_both_kinds(int port);
  realtime start;
  while (!host_source_idle() || model.pending_tx(port) > 0 || tx_monitor[port].busy
         || !rx_driver[1-port].idle()) begin
    @(posedge core_clk);
  end
  wait_ns(500.0);
  start = $realtime;
  local_send(host_bytes(OTHER_MAC, 200, 1));
  while (sfds_since(port, start) < 1) @(posedge core_clk);
  for (int index = 0; index < 2; index++) begin
    ring.send(ring_mac(1 + port), OTHER_MAC, 64, $realtime, $realtime, 0, -1, port == 1, port == 0,
              "forwarded pair");
  end
  local_send(host_bytes(OTHER_MAC, 400, 2));
  while (sfds_since(port, start) < 3) @(posedge core_clk);
  local_send(host_bytes(OTHER_MAC, 100, 3), 1);
  wait_idle();
endtask

task automatic test_hsr_express_burst();
  real worst_wait_ns;
  real least_margin_ns;
  int  behind_express;
  int  behind_both;
  ring.closed = 0;
  add_ring_nodes(4);
  attach_wire_logs();
  host_source.gap_percent = 0;
  fork
    forward_stream(0, 46, 64, 600, 2700, 4000, OTHER_MAC, 1);
    forward_stream(1, 46, 64, 600, 2700, 4000, OTHER_MAC, 3);
    begin
      wait_ns(1000.0);
      // express frames back to back; now and then a normal frame, and a
      // pause that lets the express buffer run empty before more follow
      for (int index = 0; index < 140; index++) begin
        bit express;
        express = index % 5 != 4;
        local_send(host_bytes(index % 2 ? BCAST : OTHER_MAC, express ? rng.range(46, 300) :
                              rng.range(46, 400), index), express);
        if (!express && rng.chance(50)) begin
          wait_host_idle(20000.0);
          wait_ns(real'(rng.range(0, 1500)));
        end
      end
    end
  join
  wait_idle();
  for (int round = 0; round < 4; round++) begin
    wait_both_kinds(PORT_A);
    wait_both_kinds(PORT_B);
  end
  drain();
  worst_wait_ns   = 0.0;
  least_margin_ns = 1.0e9;
  behind_express  = 0;
  behind_both     = 0;
  for (int port = 0; port < 2; port++) begin
    check_forward_wait(port, worst_wait_ns, least_margin_ns, behind_express, behind_both);
    check(port_log[port].count(KIND_FWD) == 54, $sformatf(
          "port %s sent %0d forwarded frames of 54", port_name(port),
          port_log[port].count(KIND_FWD)));
    check(port_log[port].count(KIND_EXP) == 120, $sformatf(
          "port %s sent %0d express frames of 120", port_name(port),
          port_log[port].count(KIND_EXP)));
  end
  check(behind_express >= 20 && behind_both >= 8, $sformatf(
        "stimulus: %0d forwarded frames waited behind an express frame, %0d behind both kinds",
        behind_express, behind_both));
  $display("forwarded frames behind an express frame %0d, behind express and normal %0d",
           behind_express, behind_both);
  $display("MEASURE hsr_express_burst_fwd_wait_ns %0.1f", worst_wait_ns);
  $display("MEASURE hsr_express_burst_bound_margin_ns %0.1f", least_margin_ns);
endtask

// ===========================================================================
// Line rate in both directions, egress 200 ppm slower (review H5)
// ===========================================================================

// 64-byte frames at the minimum gap enter both ports at once. The clocks of
// tests.txt run both receive clocks 100 ppm fast and both transmit clocks
// 100 ppm slow. The burst length is set by +line_frames (default 3,000 per
// direction); the specification's figure of 500,000 frames is not
// simulated. No frame of the burst may be lost.
task automatic test_hsr_line_rate();
  int          frames;
  int          fill_max[2];
  int          lag_end[2];
  logic [31:0] value;
  gmii_rx_item first[2];
  gmii_rx_item last[2];
  realtime     start;
  if (!$value$plusargs("line_frames=%d", frames)) frames = 3000;
  check(gmii_half[TX_A] >= gmii_half[RX_B] * (1.0 + 199.0e-6)
        && gmii_half[TX_B] >= gmii_half[RX_A] * (1.0 + 199.0e-6),
        "stimulus: each transmit clock 200 ppm slower than the receive clock that feeds it");
  ring.closed = 0;
  add_ring_nodes(16);
  attach_wire_logs();
  max_cycles = max_cycles + longint'(real'(frames) * 84.0 * BYTE_NS / CORE_PERIOD_NS);
  start = $realtime + 200.0;
  for (int index = 0; index < frames; index++) begin
    for (int port = 0; port < 2; port++) begin
      gmii_rx_item item;
      logic [47:0] source;
      int          seq;
      source = ring_mac(1 + port * 8 + index % 8);
      seq    = (index / 8) % 65536;
      item   = send_frame(port, hsr_tagged_frame(OTHER_MAC, source, 16'(seq), 64, 1 - port),
                          "line rate", start);
      if (index == 0) first[port] = item;
      if (index == frames - 1) last[port] = item;
    end
  end
  fill_max = '{0, 0};
  while (!(rx_driver[0].idle() && rx_driver[1].idle())) begin
    reg_read("FWD_FILL", value);
    if (value[11:0] > fill_max[0]) fill_max[0] = value[11:0];
    if (value[27:16] > fill_max[1]) fill_max[1] = value[27:16];
    wait_ns(5000.0);
  end
  wait_idle();
  drain();

  for (int port = 0; port < 2; port++) begin
    int      sent;
    realtime out_first;
    realtime out_last;
    real     rate_in;
    real     rate_out;
    real     lag_frames;
    int      egress;
    string   direction;
    egress    = 1 - port;
    direction = port == 0 ? "a_to_b" : "b_to_a";
    sent      = 0;
    foreach (port_log[egress].bursts[index]) begin
      wire_burst burst;
      burst = port_log[egress].bursts[index];
      if (burst.kind != KIND_FWD) continue;
      check(burst.good, $sformatf("forwarded frame at %0.1f ns on %s ended bad", burst.t_en,
                                  port_name(egress)));
      if (sent == 0) out_first = burst.t_sfd;
      out_last = burst.t_sfd;
      sent++;
    end
    check(sent == frames, $sformatf("%0d of %0d frames of port %s forwarded to %s", sent, frames,
                                    port_name(port), port_name(egress)));
    reg_read(port == 0 ? "NOT_ADMITTED_A" : "NOT_ADMITTED_B", value);
    check(value == 0, $sformatf("port %s refused %0d frames of the burst", port_name(port), value));
    if (sent < 2) continue;
    rate_in    = real'(frames - 1) / ((last[port].t_sfd - first[port].t_sfd) * 1.0e-9);
    rate_out   = real'(sent - 1) / ((out_last - out_first) * 1.0e-9);
    lag_frames = (out_last - last[port].t_sfd) / (84.0 * BYTE_NS);
    // the egress falls one frame behind every 5,000 frames, on top of the
    // cut-through delay of less than one frame
    check(lag_frames <= real'(frames) / 5000.0 + 1.0, $sformatf(
          "port %s: the last frame left %0.2f frame times after it arrived", port_name(egress),
          lag_frames));
    $display("MEASURE hsr_line_rate_in_%s_fps %0.1f", direction, rate_in);
    $display("MEASURE hsr_line_rate_fwd_%s_fps %0.1f", direction, rate_out);
    $display("MEASURE hsr_line_rate_fwd_%s_ratio %0.6f", direction, rate_out / rate_in);
    $display("MEASURE hsr_line_rate_lag_%s_frames %0.3f", direction, lag_frames);
    $display("MEASURE hsr_line_rate_fill_%s_words %0d", direction, fill_max[port]);
  end
  $display("MEASURE hsr_line_rate_burst_frames %0d", frames);
endtask

// ===========================================================================
// Full forward buffers
// ===========================================================================

// Long frames near line rate into one port. Every sixth frame is addressed
// to the node and every sixth comes from the node's own MAC; neither is a
// forwarding candidate.
int     load_candidates[2];
bytes_t load_bytes[string];

task automatic buffer_load(int port);
  for (int index = 0; index < 30; index++) begin
    bytes_t      frame;
    gmii_rx_item item;
    logic [47:0] source;
    source = ring_mac(1 + port * 4 + index % 4);
    if (index % 6 == 5) begin
      frame = hsr_tagged_frame(OWN_MAC, source, 16'(1000 + index), 200, 1 - port);
      item  = send_frame(port, frame, "own unicast among the load");
    end else if (index % 6 == 2) begin
      frame = hsr_tagged_frame(BCAST, OWN_MAC, 16'(2000 + index), 120, 1 - port, 5);
      item  = send_frame(port, frame, "own frame among the load");
    end else begin
      frame = hsr_tagged_frame(index % 3 ? OTHER_MAC : BCAST, source, 16'(index),
                               rng.range(1000, 1536), 1 - port);
      item  = send_frame(port, frame, "long load");
      load_bytes[$sformatf("%012x.%0d", source, index)] = frame;
      load_candidates[port]++;
    end
    wait_done(item);
  end
endtask

// Long host frames keep both egress ports busy, so forwarded and normal
// frames alternate while both ingress ports run near line rate with long
// frames. Both buffers fill, admissions are refused, and every refused frame
// is counted once as not admitted. Frames that are not forwarding
// candidates pass among them and are never counted.
task automatic test_hsr_fwd_buffer_full();
  int          fill_max[2];
  int          sent;
  logic [31:0] value;
  bit          load_done;
  model.buffer_may_fill = 1;
  ring.closed = 0;
  add_ring_nodes(8);
  attach_wire_logs();
  host_source.gap_percent = 0;
  load_candidates = '{0, 0};
  fill_max        = '{0, 0};
  load_done  = 0;
  fork
    for (int index = 0; index < 30; index++) local_send(host_bytes(OTHER_MAC, 1518, index));
    buffer_load(0);
    buffer_load(1);
    begin
      wait_ns(2000.0);
      while (!load_done) begin
        reg_read("FWD_FILL", value);
        check(value[11:0] <= FILL_LIMIT && value[27:16] <= FILL_LIMIT, $sformatf(
              "FWD_FILL reads %08x, beyond an admitted frame", value));
        if (value[11:0] > fill_max[0]) fill_max[0] = value[11:0];
        if (value[27:16] > fill_max[1]) fill_max[1] = value[27:16];
        wait_ns(800.0);
        load_done = rx_driver[0].idle() && rx_driver[1].idle() && host_source_idle();
      end
    end
  join
  wait_idle();
  drain();

  // every forwarded frame whole and unchanged; every other candidate refused
  for (int port = 0; port < 2; port++) begin
    int egress;
    egress = 1 - port;
    sent   = 0;
    foreach (port_log[egress].bursts[index]) begin
      wire_burst burst;
      string     key;
      burst = port_log[egress].bursts[index];
      if (burst.kind != KIND_FWD) continue;
      key = $sformatf("%012x.%0d", burst.source, burst.seq);
      check(burst.good && load_bytes.exists(key) && same_bytes(burst.raw, load_bytes[key]),
            $sformatf("port %s: forwarded frame at %0.1f ns is not a frame of port %s unchanged",
                      port_name(egress), burst.t_en, port_name(port)));
      sent++;
    end
    reg_read(port == 0 ? "NOT_ADMITTED_A" : "NOT_ADMITTED_B", value);
    check(value == load_candidates[port] - sent, $sformatf(
          "NOT_ADMITTED_%s reads %0d; %0d candidates, %0d forwarded", port_name(port), value,
          load_candidates[port], sent));
    check(value > 0, $sformatf("stimulus: the buffer of port %s refused frames", port_name(port)));
    reg_read(port == 0 ? "FORWARDED_A" : "FORWARDED_B", value);
    check(value == sent, $sformatf("FORWARDED_%s reads %0d, %0d forwarded frames seen",
                                   port_name(port), value, sent));
    reg_read(port == 0 ? "FWD_DROPPED_A" : "FWD_DROPPED_B", value);
    check(value == 0, $sformatf("FWD_DROPPED_%s reads %0d with good frames only", port_name(port),
                                value));
    check(fill_max[port] > FWD_ADMIT_FILL - FRAME_MAX / 4, $sformatf(
          "stimulus: the buffer of port %s filled to %0d words only", port_name(port),
          fill_max[port]));
    $display("MEASURE hsr_fwd_full_fill_%s_words %0d", port == 0 ? "a" : "b", fill_max[port]);
  end

  // the refusals raised the sticky interrupt bit, and the buffers are empty
  reg_read("IRQ_STATUS", value);
  check(value[4] == 1'b1, $sformatf("IRQ_STATUS %08x: NOT_ADMITTED not set", value));
  reg_write("IRQ_STATUS", 32'h10);
  reg_expect("IRQ_STATUS", 32'h0, 32'h10);
  reg_expect("FWD_FILL", 32'h0);
endtask

// ===========================================================================
// A link lost and restored with a backlog
// ===========================================================================

// The link at port B breaks. The ring node beyond it keeps the copies it
// would have sent on that link and delivers them, back to back, once the
// link is up again. Each source's backlog stays inside the 64-frame window,
// so every frame still reaches the host exactly once.
task automatic test_hsr_link_backlog();
  bytes_t      backlog[$];
  logic [47:0] destinations[4];
  destinations = '{BCAST, OWN_MAC, OTHER_MAC, MCAST_HIT};
  add_ring_nodes(4);
  take_multicast(MCAST_HIT);
  for (int index = 0; index < 24; index++) begin
    send_pair(1 + index % 4, destinations[index % 4], rng.range(64, 400), rng.range(-1500, 1500));
    if (index % 3 == 0) local_send(host_bytes(BCAST, rng.range(14, 300), index), rng.chance(30));
    wait_ns(rng.range(1500, 3000));
  end
  wait_idle();

  // the link breaks; the copies for port B wait on the far side
  break_link(PORT_B);
  for (int index = 0; index < 120; index++) begin
    int          node;
    int          size;
    int          seq;
    logic [47:0] destination;
    node        = 1 + index % 4;
    size        = rng.range(64, 300);
    destination = destinations[rng.range(0, 3)];
    seq         = ring.next_seq[ring_mac(node)];
    ring.send(ring_mac(node), destination, size, $realtime + 100.0, 0.0, 0, seq, 1, 0, "link down");
    backlog.push_back(hsr_tagged_frame(destination, ring_mac(node), 16'(seq), size, 0));
    if (index % 8 == 0) local_send(host_bytes(BCAST, rng.range(14, 200), 100 + index));
    wait_ns((size + 20) * BYTE_NS + rng.range(100, 800));
  end
  wait_idle();
  restore_link(PORT_B);

  // the backlog at the minimum gap, then both links again
  foreach (backlog[index]) void'(send_frame(PORT_B, backlog[index], "backlog"));
  wait_idle();
  for (int index = 0; index < 16; index++) begin
    send_pair(1 + index % 4, destinations[index % 4], rng.range(64, 400), rng.range(-1500, 1500));
    wait_ns(rng.range(1500, 3000));
  end
  wait_idle();
  drain();
  check_delivered_once();
  check(model.counted("HOST_DUP", 1) >= 60, $sformatf(
        "stimulus: %0d backlog copies found already delivered", model.counted("HOST_DUP", 1)));
  check(model.counted("NOT_ADMITTED", 0) >= 30, "stimulus: frames for the broken link refused");
endtask

// every tagged frame delivered to the host exactly once
function automatic void check_delivered_once();
  int twice;
  twice = 0;
  foreach (host_board.delivered[key]) if (host_board.delivered[key] != 1) twice++;
  check(twice == 0, $sformatf("%0d frames reached the host more than once", twice));
  check(host_board.delivered.size() > 0, "stimulus: tagged frames reached the host");
endfunction

// ===========================================================================
// Random mix from random initial state
// ===========================================================================

// Both ports loaded with ring pairs, single frames, untagged frames and bad
// frames, host frames both ways, and both AXI4-Stream ports under
// backpressure that changes during the run. The seed of tests.txt draws
// everything, including the random start state of the node.
task automatic test_hsr_mix();
  logic [47:0] destinations[5];
  logic [31:0] value;
  bit          done;
  done         = 0;
  destinations = '{OWN_MAC, BCAST, MCAST_HIT, MCAST_MISS, OTHER_MAC};
  add_ring_nodes(8);
  take_multicast(MCAST_HIT);
  ring.delay_ns = '{real'(rng.range(3000, 9000)), real'(rng.range(3000, 9000))};
  host_sink.ready_percent = rng.range(20, 80);
  host_source.gap_percent = rng.range(0, 40);
  attach_wire_logs();
  rx_count = 1;
  fork
    begin
      for (int index = 0; index < 150; index++) begin
        logic [47:0] destination;
        int          choice;
        int          size;
        destination = destinations[rng.range(0, 4)];
        if (destination == OTHER_MAC && rng.chance(40)) destination = ring_mac(rng.range(1, 8));
        size   = rng.chance(70) ? rng.range(64, 400) : rng.range(401, 1518);
        choice = rng.range(0, 99);
        if (choice < 70) begin
          send_pair(rng.range(1, 8), destination, size, real'(rng.range(-4000, 4000)), -1,
                    rng.chance(25), 0.0);
        end else if (choice < 80) begin
          ring.send(ring_mac(rng.range(1, 8)), destination, size, $realtime, $realtime,
                    rng.chance(25), -1, rng.chance(50), 1);
        end else if (choice < 90) begin
          int port;
          port = rng.range(0, 1);
          void'(send_frame(port, plain_frame(destination, ring_mac(2),
                                             index, size, rng.chance(25)), "untagged"));
        end else begin
          bytes_t frame;
          int     port;
          port  = rng.range(0, 1);
          frame = hsr_tagged_frame(BCAST, ring_mac(rng.range(1, 8)), 16'(rng.range(0, 65535)), size,
                                   port);
          frame[rng.range(14, size - 1)] ^= 8'h20;
          void'(send_frame(port, frame, "bad CRC"));
        end
        wait_ns(real'(size) * BYTE_NS * real'(rng.range(60, 160)) / 100.0);
      end
      wait_idle();
      rx_count = 0;
      done     = 1;
    end
    begin
      for (int index = 0; index < 70; index++) begin
        int size;
        size = rng.chance(90) ? rng.range(14, 700) : rng.chance(50) ? rng.range(1, 13) :
            rng.range(1519, 1600);
        if (size < HOST_FRAME_MIN || size > HOST_FRAME_MAX) void'(host_send(host_raw(size, index)));
        else local_send(host_bytes(rng.chance(60) ? BCAST : ring_mac(rng.range(1, 8)), size, index),
                        rng.chance(30));
        wait_ns(real'(rng.range(200, 5000)));
      end
    end
    begin
      while (!done) begin
        wait_ns(real'(rng.range(5000, 20000)));
        host_sink.ready_percent = rng.range(20, 90);
        reg_read("HOST_TX_UNSENT", value);
        check(value[6:0] <= HOST_UNSENT_MAX, $sformatf("HOST_TX_UNSENT reads %0d", value[6:0]));
        reg_read("FWD_FILL", value);
        check(value[11:0] <= FILL_LIMIT && value[27:16] <= FILL_LIMIT, $sformatf(
              "FWD_FILL reads %08x", value));
      end
    end
  join
  wait_idle();
  host_sink.ready_percent = 100;
  drain();
  check_delivered_once();
  for (int port = 0; port < 2; port++) begin
    real load;
    load = 100.0 * real'(rx_busy[port]) / real'(rx_cycles[port]);
    check(load > 50.0, $sformatf("stimulus: port %s loaded to %0.1f %%", port_name(port), load));
    $display("MEASURE hsr_mix_load_%s_pct %0.1f", port == 0 ? "a" : "b", load);
  end
endtask

// receive cycles with RX_DV high, and all receive cycles, while a test
// loads the ports
longint rx_busy[2];
longint rx_cycles[2];
bit     rx_count;

always @(posedge rx_clk_a) if (rx_count) begin
  rx_cycles[0]++;
  if (rx_a_if.rx_dv === 1'b1) rx_busy[0]++;
end

always @(posedge rx_clk_b) if (rx_count) begin
  rx_cycles[1]++;
  if (rx_b_if.rx_dv === 1'b1) rx_busy[1]++;
end
