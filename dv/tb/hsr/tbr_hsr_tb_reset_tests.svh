// =============================================================================
// tbr_hsr_tb_reset_tests.svh : domain resets and power-up with a stopped receive clock
// =============================================================================

// ===========================================================================
// Background traffic that a test holds per source
// ===========================================================================

bit background_run;
bit background_hold[2];
bit background_host_hold;

// Frames of three ring nodes of its own on one port: long tagged frames
// through the ring, frames to the node and untagged frames. One frame is
// queued at a time, so a hold leaves at most the frame on the wire.
task automatic background_port(int port);
  int seq;
  seq = 100;
  while (background_run) begin
    bytes_t      frame;
    gmii_rx_item item;
    logic [47:0] source;
    int          choice;
    if (background_hold[port]) begin
      @(posedge core_clk);
      continue;
    end
    source = ring_mac(1 + 3 * port + seq % 3);
    choice = rng.range(0, 99);
    if (choice < 60) begin
      frame = hsr_tagged_frame(rng.chance(50) ? BCAST : OTHER_MAC, source, 16'(seq),
                               rng.range(300, 1200), 1 - port, 0, rng.chance(20));
    end else if (choice < 85) begin
      frame = hsr_tagged_frame(OWN_MAC, source, 16'(seq), rng.range(64, 400), 1 - port);
    end else begin
      frame = plain_frame(rng.chance(50) ? OWN_MAC : BCAST, source, seq, rng.range(64, 300));
    end
    seq++;
    item = send_frame(port, frame, "background");
    wait_done(item);
    wait_ns(real'(rng.range(200, 2500)));
  end
endtask

task automatic background_host();
  int ordinal;
  ordinal = 0;
  while (background_run) begin
    if (background_host_hold) begin
      @(posedge core_clk);
      continue;
    end
    void'(host_send(host_bytes(rng.chance(50) ? BCAST : OTHER_MAC, rng.range(100, 900), ordinal++),
                    rng.chance(30)));
    while (!host_source_idle()) @(posedge core_clk);
    wait_ns(real'(rng.range(1000, 6000)));
  end
endtask

task automatic start_background();
  ring.closed = 0;
  add_ring_nodes(6);
  background_run       = 1;
  background_hold      = '{0, 0};
  background_host_hold = 0;
  fork
    background_port(0);
    background_port(1);
    background_host();
  join_none
endtask

task automatic stop_background();
  background_run = 0;
  wait_ns(100.0);
  wait_idle();
  while (!host_source_idle()) @(posedge core_clk);
endtask

// no new frame on a port; the frame on the wire goes on
task automatic hold_port(int port);
  background_hold[port] = 1;
  while (rx_driver[port].pending.size() > 0) @(posedge core_clk);
endtask

// the host source between frames
task automatic hold_host_source();
  background_host_hold = 1;
  while (!host_source_idle()) @(posedge core_clk);
endtask

// the host source idle and every local frame sent
task automatic hold_host();
  hold_host_source();
  while (model.exp_q[0].size() + model.exp_q[1].size() + model.nrm_q[0].size()
         + model.nrm_q[1].size() > 0) begin
    @(posedge core_clk);
  end
endtask

// ===========================================================================
// Accesses in the first core cycle after a reset
// ===========================================================================

// An AXI4-Lite write and read, both offered from the edge that releases the
// reset, so the node sees them in its first cycle out of reset.
task automatic axil_first_cycle(logic [19:0] write_address, logic [31:0] write_data,
                                logic [19:0] read_address, output logic [31:0] read_data,
                                output logic [1:0] write_response,
                                output logic [1:0] read_response);
  axil_if.awvalid <= 1'b1;
  axil_if.awaddr  <= write_address;
  axil_if.wvalid  <= 1'b1;
  axil_if.wdata   <= write_data;
  axil_if.wstrb   <= 4'hF;
  axil_if.arvalid <= 1'b1;
  axil_if.araddr  <= read_address;
  fork
    begin
      do @(posedge core_clk); while (axil_if.awready !== 1'b1);
      axil_if.awvalid <= 1'b0;
    end
    begin
      do @(posedge core_clk); while (axil_if.wready !== 1'b1);
      axil_if.wvalid <= 1'b0;
      axil_if.bready <= 1'b1;
      do @(posedge core_clk); while (axil_if.bvalid !== 1'b1);
      write_response = axil_if.bresp;
      axil_if.bready <= 1'b0;
    end
    begin
      do @(posedge core_clk); while (axil_if.arready !== 1'b1);
      axil_if.arvalid <= 1'b0;
      axil_if.rready  <= 1'b1;
      do @(posedge core_clk); while (axil_if.rvalid !== 1'b1);
      read_data     = axil_if.rdata;
      read_response = axil_if.rresp;
      axil_if.rready <= 1'b0;
    end
  join
endtask

// A host frame whose first beat is offered from the edge that releases the
// reset. tready must stay low in that first cycle.
task automatic axis_first_cycle(host_tx_item item);
  int beats;
  beats = (item.data.size() + 3) / 4;
  for (int beat = 0; beat < beats; beat++) begin
    logic [31:0] word;
    logic [ 3:0] keep;
    word = '0;
    keep = '0;
    for (int lane = 0; lane < 4; lane++) begin
      if (4 * beat + lane < item.data.size()) begin
        word[8*lane+:8] = item.data[4*beat+lane];
        keep[lane]      = 1'b1;
      end
    end
    host_tx_if.tvalid <= 1'b1;
    host_tx_if.tdata  <= word;
    host_tx_if.tkeep  <= keep;
    host_tx_if.tlast  <= beat == beats - 1;
    host_tx_if.tuser  <= item.user;
    @(posedge core_clk);
    if (beat == 0) begin
      check(host_tx_if.tready === 1'b0,
            "AXI4-Stream TX tready high in the first cycle after reset");
      check(host_rx_if.tvalid === 1'b0,
            "AXI4-Stream RX tvalid high in the first cycle after reset");
    end
    while (host_tx_if.tready !== 1'b1) @(posedge core_clk);
    if (beat == 0) item.t_first = $realtime;
  end
  item.t_last = $realtime;
  item.done   = 1;
  host_tx_if.tvalid <= 1'b0;
  host_tx_if.tlast  <= 1'b0;
endtask

// ===========================================================================
// Core reset
// ===========================================================================

// Each port idle, or between its 30th and 250th byte after the SFD, and one
// of them busy. Every frame the ports send at this point has 300 bytes or
// more, so a cut lands well inside a frame and no frame ends at the reset.
function automatic bit cut_moment();
  for (int port = 0; port < 2; port++) begin
    if (tx_monitor[port].busy
        && !($realtime - tx_monitor[port].last_sfd >= 30.0 * BYTE_NS
             && $realtime - tx_monitor[port].last_sfd <= 250.0 * BYTE_NS)) begin
      return 0;
    end
  end
  return tx_monitor[0].busy || tx_monitor[1].busy;
endfunction

task automatic test_hsr_reset_core();
  host_tx_item    first_frame;
  gmii_rx_item    earlier;
  gmii_rx_item    again;
  logic    [31:0] value;
  logic    [ 1:0] write_response;
  logic    [ 1:0] read_response;
  realtime        limit;
  bit             busy_at_reset[2];
  int             seq;
  host_sink.ready_percent = 50;
  start_background();
  earlier = send_frame(PORT_A, hsr_tagged_frame(BCAST, ring_mac(8), 16'd77, 100, 1),
                       "before the reset");
  wait_done(earlier);
  check(decided(earlier, 1, 1), "stimulus: the frame before the reset is forwarded and delivered");
  wait_ns(30000.0);

  // The host must not be inside a frame at the reset, and no frame may be
  // waiting to start on a port. Long host frames keep both transmit ports
  // busy, and a long frame is on the wire of each receive port.
  hold_host_source();
  fork
    hold_port(0);
    hold_port(1);
  join
  for (int index = 0; index < 3; index++) void'(host_send(host_bytes(BCAST, 1000, 50 + index)));
  while (!host_source_idle()) @(posedge core_clk);
  limit = $realtime + 200000.0;
  seq   = 300;
  while (!(cut_moment() && rx_driver[0].current != null && rx_driver[1].current != null)
         && $realtime < limit) begin
    if (rx_driver[0].idle() && rx_driver[1].idle()) begin
      for (int port = 0; port < 2; port++) begin
        void'(send_frame(port, hsr_tagged_frame(BCAST, ring_mac(8), 16'(seq++), 1536, 1 - port),
                         "on the wire at the core reset"));
      end
      while (rx_driver[0].current == null || rx_driver[1].current == null) @(posedge core_clk);
    end
    @(posedge core_clk);
  end
  check(cut_moment() && rx_driver[0].current != null && rx_driver[1].current != null,
        "stimulus: frames on the wire of every port at the core reset");

  // the reset, with the frames on both ports cut
  @(posedge core_clk);
  busy_at_reset = '{tx_monitor[0].busy, tx_monitor[1].busy};
  core_rst_n <= 1'b0;
  model.core_in_reset = 1;
  for (int port = 0; port < 2; port++) begin
    tx_check[port].cut_allowed       = 1;
    tx_check[port].fragments_allowed = 1;
  end
  @(posedge core_clk);
  model.reset();
  for (int port = 0; port < 2; port++) tx_check[port].reset();
  repeat (6) @(posedge core_clk);

  // Until the settings are written again the node has MAC 0 and NetId 0.
  // The model keeps the own MAC only to tell the node's frames on the wire.
  model.settings.own_mac = OWN_MAC;
  first_frame      = new();
  first_frame.data = host_bytes(BCAST, 300, 9);
  first_frame.user = 12'h000;
  model.host_frame(first_frame, 0, 0, 8'h00);
  core_rst_n <= 1'b1;
  model.core_released($realtime);
  fork
    axil_first_cycle(reg_address("SCRATCH"), 32'h5A5A_0F0F, reg_address("ID"), value,
                     write_response, read_response);
    axis_first_cycle(first_frame);
  join
  check(write_response == AXI_RESP_OKAY && read_response == AXI_RESP_OKAY, $sformatf(
        "accesses in the first cycle after reset answered %0d and %0d", write_response,
        read_response));
  check(value == 32'h5442_4853, $sformatf("ID read in the first cycle after reset %08x", value));

  // the frames on the wire were cut
  for (int port = 0; port < 2; port++) begin
    check(!busy_at_reset[port] || tx_check[port].cuts + tx_check[port].fragments > 0, $sformatf(
          "port %s: the frame on the wire at the core reset was not cut", port_name(port)));
  end

  // the first frame leaves on both ports with sequence 0 and NetId 0
  limit = $realtime + 20000.0;
  while (model.pending_tx(0) + model.pending_tx(1) > 0 && $realtime < limit) @(posedge core_clk);
  check(model.pending_tx(0) + model.pending_tx(1) == 0,
        "the host frame of the first cycle after reset did not leave on both ports");
  reg_expect("SCRATCH", 32'h5A5A_0F0F);
  reg_expect("NODE_CTRL", 32'h0000_0103);
  reg_expect("RECEIVED_A", 32'h0);
  reg_expect("RECEIVED_B", 32'h0);
  configure_node();

  // the node table was cleared: the frame of before is new again
  wait_ns(1000.0);
  again = send_frame(PORT_A, hsr_tagged_frame(BCAST, ring_mac(8), 16'd77, 100, 1),
                     "after the reset");
  wait_done(again);
  check(decided(again, 1, 1), "stimulus: the frame after the reset is forwarded and delivered");

  // traffic again
  background_hold      = '{0, 0};
  background_host_hold = 0;
  wait_ns(30000.0);
  stop_background();
endtask

// ===========================================================================
// Receive reset
// ===========================================================================

// The node ends a frame at the receive reset that cuts it, long before the
// frame's last byte has passed on the wire, so the model is given the frame
// at the reset, and not again at its end.
class early_end extends rx_listener;
  hsr_model    model;
  gmii_rx_item taken_early;

  function new(hsr_model model);
    this.model = model;
  endfunction

  virtual function void frame_end(gmii_rx_item item);
    if (item == taken_early) return;
    model.frame_end(item);
  endfunction
endclass

// the frame as the node sees it when a reset cuts it at its current byte
function automatic gmii_rx_item cut_now(gmii_rx_item item);
  gmii_rx_item cut;
  cut            = new();
  cut.id         = item.id;
  cut.port       = item.port;
  cut.tag        = item.tag;
  cut.data       = item.data;
  cut.t_start    = item.t_start;
  cut.t_sfd      = item.t_sfd;
  cut.t_end      = $realtime;
  cut.started    = 1;
  cut.done       = 1;
  cut.reset_hit  = 1;
  cut.reset_byte = item.reset_byte;
  return cut;
endfunction

// A long frame on port P is cut at its 400th byte by a receive reset held
// to the end of the frame on the wire. It has started on port Q, so Q ends
// it with TX_ER. The next frame starts in the first receive cycle after the
// reset; the specification lets it be taken or ignored whole (the receive
// side waits for RX_DV low), so the test accepts either and says which. The
// frame at the minimum gap behind it must be taken. The cut frame wrote
// nothing into the node table: its good copies are forwarded and delivered
// as new.
task automatic reset_rx(int port);
  int          other;
  int          stomps;
  gmii_rx_item cut;
  gmii_rx_item first;
  gmii_rx_item next;
  hsr_host_expect first_entry;
  early_end    view;
  realtime     limit;
  bytes_t      frame;
  other = 1 - port;
  model.reset_guard_ns = 0.0;
  view  = new(model);
  rx_driver[port].listener = view;
  start_background();
  wait_ns(25000.0);

  // port Q idle, so the cut frame surely starts there
  hold_host();
  hold_port(port);
  while (!rx_driver[port].idle() || model.pending_tx(other) > 0 || tx_monitor[other].busy) begin
    @(posedge core_clk);
  end
  stomps    = ring.stomps_seen[other];
  frame     = hsr_tagged_frame(BCAST, ring_mac(7), 16'd500, 1000, other);
  cut       = send_frame(port, frame, "cut by a receive reset");
  cut.ifg   = 1;
  first     = send_frame(port, plain_frame(OWN_MAC, ring_mac(7), 3, 100),
                         "first cycle after the reset");
  next      = send_frame(port, hsr_tagged_frame(BCAST, ring_mac(7), 16'd501, 120, other),
                         "minimum gap after the reset");
  while (!cut.started) @(posedge core_clk);
  wait_ns((8 + 400) * BYTE_NS);
  if (port == 0) begin
    @(posedge rx_clk_a);
    rx_a_if.rst_n <= 1'b0;
    @(posedge rx_clk_a);
  end else begin
    @(posedge rx_clk_b);
    rx_b_if.rst_n <= 1'b0;
    @(posedge rx_clk_b);
  end
  view.taken_early = cut;
  model.frame_end(cut_now(cut));
  if (port == 0) begin
    while (!cut.done) @(posedge rx_clk_a);
    rx_a_if.rst_n <= 1'b1;
  end else begin
    while (!cut.done) @(posedge rx_clk_b);
    rx_b_if.rst_n <= 1'b1;
  end
  model.rx_reset_end[port] = $realtime;
  wait_done(next);
  check(cut.reset_hit && cut.reset_byte >= 390 && cut.reset_byte <= 410, $sformatf(
        "stimulus: receive reset at byte %0d of the long frame", cut.reset_byte));
  check(!first.reset_hit && first.t_start - model.rx_reset_end[port] < 2.0 * GMII_HALF_NS,
        "stimulus: the next frame starts in the first receive cycle after the reset");

  // the first frame: delivered whole, or not received at all
  first_entry = null;
  foreach (model.host_q[index]) begin
    if (model.host_q[index].item == first) first_entry = model.host_q[index];
  end
  limit = $realtime + 20000.0;
  while ($realtime < limit) begin
    bit next_waits;
    next_waits = 0;
    foreach (model.host_q[index]) if (model.host_q[index].item == next) next_waits = 1;
    if (!next_waits) break;
    @(posedge core_clk);
  end
  begin
    bit first_waits;
    first_waits = 0;
    foreach (model.host_q[index]) begin
      if (model.host_q[index].item == first) begin
        first_waits = 1;
        model.host_q.delete(index);
        break;
      end
    end
    if (first_waits && first_entry != null) begin
      $display("frame starting in the first receive cycle after the reset: not received");
      model.bump("RECEIVED", port, -1);
      model.bump("UNTAGGED", port, -1);
      model.bump("DELIVERED", port, -1);
      model.ring_words[port] -= 4 + (first_entry.data.size() + 3) / 4;
      model.ring_frames[port]--;
    end else begin
      $display("frame starting in the first receive cycle after the reset: received whole");
    end
  end
  wait_ns(3000.0);
  check(ring.stomps_seen[other] == stomps + 1, $sformatf(
        "the next node saw %0d stomped frames from port %s, expected one",
        ring.stomps_seen[other] - stomps, port_name(other)));

  // the good copies of the cut frame are new to the node table
  row(other, hsr_tagged_frame(BCAST, ring_mac(7), 16'd500, 200, port),
      "good copy on the other port", 1, 1);
  row(port, hsr_tagged_frame(BCAST, ring_mac(7), 16'd500, 200, other),
      "good copy on the same port", 1, 0);

  background_hold      = '{0, 0};
  background_host_hold = 0;
  wait_ns(25000.0);
  stop_background();
endtask

task automatic test_hsr_reset_rx_a();
  reset_rx(PORT_A);
endtask

task automatic test_hsr_reset_rx_b();
  reset_rx(PORT_B);
endtask

// ===========================================================================
// Transmit reset
// ===========================================================================

// Admission of the frames of one ingress port with the time its egress was
// down. The forward buffer decides at a frame's first word, which arrives
// about 70 ns after the SFD, while the model sees the frame at its end. The
// port comes up about 40 ns after the reset ends.
class admission_view extends rx_listener;
  hsr_model model;
  int       egress;
  realtime  down_from;
  realtime  down_until;

  function new(hsr_model model, int egress);
    this.model      = model;
    this.egress     = egress;
    this.down_from  = 1.0e12;
    this.down_until = 1.0e12;
  endfunction

  function bit near(realtime moment, realtime boundary);
    return moment > boundary - 60.0 && moment < boundary + 60.0;
  endfunction

  virtual function void frame_end(gmii_rx_item item);
    realtime first_word;
    bit      saved;
    first_word = item.t_sfd + 70.0;
    if (item.t_sfd > 0.0 && (near(first_word, down_from) || near(first_word, down_until))) begin
      fail($sformatf("stimulus: frame %0d starts where admission is not defined by the test",
                     item.id));
    end
    if (item.t_sfd > 0.0 && item.t_sfd < down_from && item.t_end > down_from) begin
      fail($sformatf("stimulus: frame %0d is being received when the port goes down", item.id));
    end
    saved = model.port_up[egress];
    model.port_up[egress] = !(first_word >= down_from && first_word < down_until);
    model.frame_end(item);
    model.port_up[egress] = saved;
  endfunction
endclass

// Port Q sends a long host frame, and a frame of port P arrives whole behind
// it. The transmit reset of Q cuts the forwarded frame at its 40th byte:
// the frame counts as dropped, the host frames waiting for Q count as sent,
// and a host frame stored during the reset leaves on P only. A frame that
// starts on P while Q is down is not admitted. In the first cycle after the
// reset a host frame is offered and a frame for Q starts on P; both leave on
// Q.
task automatic reset_tx(int port);
  int             other;
  admission_view  view;
  host_tx_item    long_frame;
  gmii_rx_item    waiting;
  gmii_rx_item    refused;
  gmii_rx_item    after;
  logic    [31:0] value;
  realtime        long_sfd;
  realtime        start;
  other = 1 - port;
  view  = new(model, port);
  rx_driver[other].listener = view;
  start_background();
  wait_ns(25000.0);

  hold_host();
  hold_port(other);
  while (!rx_driver[other].idle() || model.pending_tx(port) > 0 || tx_monitor[port].busy) begin
    @(posedge core_clk);
  end

  // a long host frame on Q, the forwarded frame arrives behind it
  start      = $realtime;
  long_frame = host_send(host_bytes(BCAST, 1500, 1));
  while (!(tx_monitor[port].busy && tx_monitor[port].last_sfd > start)) @(posedge core_clk);
  long_sfd = tx_monitor[port].last_sfd;
  waiting  = send_frame(other, hsr_tagged_frame(OTHER_MAC, ring_mac(8), 16'd900, 600, port),
                        "waits behind the host frame");
  wait_ns(500.0);
  void'(host_send(host_bytes(BCAST, 80, 2)));
  void'(host_send(host_bytes(OTHER_MAC, 90, 3)));
  wait_done(waiting);
  while (!(tx_monitor[port].busy && tx_monitor[port].last_sfd > long_sfd)) @(posedge core_clk);
  check(decided(waiting, 1, 0) && model.fwd_q[port].size() > 0,
        "stimulus: the frame behind is forwarded");
  wait_ns(40.0 * BYTE_NS);

  // the reset, 120 transmit cycles
  if (port == 0) @(posedge tx_clk_a);
  else @(posedge tx_clk_b);
  if (port == 0) tx_a_if.rst_n <= 1'b0;
  else tx_b_if.rst_n <= 1'b0;
  view.down_from = $realtime;
  model.port_up[port] = 0;
  tx_check[port].cut_allowed = 1;
  model.exp_q[port].delete();
  model.nrm_q[port].delete();

  // the cut frame launched its SFD, so it counts as sent, and its flush
  // drops it from the buffer
  tx_check[port].sent_fwd++;
  model.bump("FWD_DROPPED", other);
  fork
    begin
      wait_ns(40.0);
      refused = send_frame(other, hsr_tagged_frame(OTHER_MAC, ring_mac(8), 16'd901, 64, port),
                           "starts while the port is down");
    end
    begin
      wait_ns(100.0);
      void'(host_send(host_bytes(BCAST, 60, 4)));
    end
    begin
      wait_ns(150.0);
      reg_read("PORT_STATUS", value);
      check(value[port] == 1'b0 && value[other] == 1'b1, $sformatf(
            "PORT_STATUS %08x during the transmit reset of port %s", value, port_name(port)));
    end
  join
  if (port == 0) begin
    repeat (119) @(posedge tx_clk_a);
    tx_a_if.rst_n <= 1'b1;
  end else begin
    repeat (119) @(posedge tx_clk_b);
    tx_b_if.rst_n <= 1'b1;
  end
  view.down_until = $realtime + 40.0;
  model.port_up[port] = 1;
  void'(host_send(host_bytes(BCAST, 300, 5)));
  after = send_frame(other, hsr_tagged_frame(BCAST, ring_mac(8), 16'd902, 300, port),
                     "starts right after the reset");
  wait_done(after);
  check(tx_check[port].cuts == 1, $sformatf("port %s: %0d frames cut by the transmit reset",
                                             port_name(port), tx_check[port].cuts));
  check(!refused.reset_hit && decided(refused, 0, 0),
        "stimulus: the frame during the reset is refused");
  check(decided(after, 1, 1), "stimulus: the frame right after the reset is forwarded");
  wait_ns(3000.0);
  reg_read("PORT_STATUS", value);
  check(value[1:0] == 2'b11, $sformatf("PORT_STATUS %08x after the transmit reset", value));

  background_hold      = '{0, 0};
  background_host_hold = 0;
  wait_ns(25000.0);
  stop_background();
endtask

task automatic test_hsr_reset_tx_a();
  reset_tx(PORT_A);
endtask

task automatic test_hsr_reset_tx_b();
  reset_tx(PORT_B);
endtask

// ===========================================================================
// Power-up with one receive clock stopped
// ===========================================================================

// counters of the receive events of a port, as opposed to its transmit
string receive_counter_names[13] = '{
    "RECEIVED",
    "FORWARDED",
    "OWN_REMOVED",
    "FWD_DUP",
    "HOST_DUP",
    "NOT_ADMITTED",
    "UNTAGGED",
    "LSDU_ERR",
    "CRC_ERR",
    "RING_DROP",
    "DELIVERED",
    "FWD_DROPPED",
    "OVERSIZE_CUT"
};

// the port has received nothing: no receive count, an empty forward
// buffer and an empty host ring
task automatic check_port_silent(int port, string when);
  logic [31:0] value;
  foreach (receive_counter_names[index]) begin
    string name;
    name = model.counter_name(receive_counter_names[index], port);
    reg_read(name, value);
    check(value == 0, $sformatf("%s: %s reads %0d", when, name, value));
  end
  reg_read("FWD_FILL", value);
  check((port == PORT_A ? value[11:0] : value[27:16]) == 0, $sformatf(
        "%s: FWD_FILL reads %08x, the buffer of port %s is not empty", when, value,
        port_name(port)));
  reg_read(port == PORT_A ? "RING_STATUS_A" : "RING_STATUS_B", value);
  check(value == 0, $sformatf("%s: RING_STATUS_%s reads %08x", when, port_name(port), value));
endtask

// frames of every address class on a port, each after the one before it
task automatic powerup_traffic(int port, int count, int first_seq);
  logic [47:0] destinations[3];
  destinations = '{BCAST, OWN_MAC, OTHER_MAC};
  for (int index = 0; index < count; index++) begin
    bytes_t      frame;
    gmii_rx_item item;
    if (index % 4 == 3) begin
      frame = plain_frame(BCAST, ring_mac(1 + index % 4), index, rng.range(64, 400));
    end else begin
      frame = hsr_tagged_frame(destinations[index % 4], ring_mac(1 + index % 4),
                               16'(first_seq + index), rng.range(64, 600), 1 - port);
    end
    item = send_frame(port, frame, "power-up traffic");
    wait_done(item);
    wait_ns(real'(rng.range(200, 2000)));
  end
endtask

// The core leaves reset while the receive clock of port P has not ticked
// since power-up and its receive reset is low; the seed of the test line
// draws the node's power-up state. While the clock is stopped port P
// delivers nothing and port Q works. Once the clock runs and the reset ends,
// port P works as after any reset.
task automatic powerup_rx_stopped(int port);
  int other;
  other = 1 - port;
  check(stopped_rx_port == port, $sformatf(
        "stimulus: the receive clock of port %s is stopped from power-up on", port_name(port)));
  ring.closed = 0;
  add_ring_nodes(4);
  check_port_silent(port, "after the core reset");

  // port Q and the host while the clock of P is stopped
  void'(host_send(host_bytes(BCAST, 200, 1)));
  powerup_traffic(other, 12, 100);
  void'(host_send(host_bytes(OTHER_MAC, 400, 2), 1));
  powerup_traffic(other, 12, 200);
  wait_idle();
  check_port_silent(port, "receive clock stopped");

  // the clock starts under reset, and the reset ends
  wait_ns(real'(rng.range(1000, 10000)));
  start_rx_clock(port, rng.range(4, 12));
  wait_ns(1500.0);
  check_port_silent(port, "after the receive reset");

  // both ports, and pairs of the ring nodes
  row(port, hsr_tagged_frame(BCAST, ring_mac(1), 16'd300, 100, other), "broadcast", 1, 1);
  row(port, hsr_tagged_frame(OWN_MAC, ring_mac(2), 16'd301, 80, other), "to the node", 0, 1);
  row(port, hsr_tagged_frame(OTHER_MAC, ring_mac(3), 16'd302, 120, other), "to another node",
      1, 0);
  row(port, plain_frame(BCAST, ring_mac(4), 5, 90), "untagged broadcast", 0, 1);
  powerup_traffic(port, 8, 400);
  for (int index = 0; index < 8; index++) begin
    send_pair(1 + index % 4, index % 2 ? BCAST : OTHER_MAC, rng.range(64, 400),
              real'(rng.range(-1500, 1500)), 500 + index);
    wait_ns(real'(rng.range(1500, 3000)));
  end
  wait_idle();
endtask

task automatic test_hsr_powerup_rx_a();
  powerup_rx_stopped(PORT_A);
endtask

task automatic test_hsr_powerup_rx_b();
  powerup_rx_stopped(PORT_B);
endtask
