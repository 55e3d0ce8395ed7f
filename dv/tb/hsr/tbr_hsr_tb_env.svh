// =============================================================================
// tbr_hsr_tb_env.svh : agents, ring, resets, drain and end of test
// =============================================================================

// ===========================================================================
// Environment
// ===========================================================================

// Agents and checkers of the testbench, built once by build_env:
//   rx_driver[p]    GMII PHY of port p, frames queued with send_frame
//   tx_monitor[p]   GMII transmit monitor of port p, writes tx_port_a/b.pcap
//   tx_check[p]     scoreboard of port p against the model
//   ring            the rest of the ring (hsr_ring), carries what the node sends
//   host_source     AXI4-Stream TX, frames queued with host_send
//   host_sink       AXI4-Stream RX, tready random at host_sink.ready_percent
//   host_board      scoreboard of AXI4-Stream RX against the model
//   model           the node's reference model (hsr_model)
//   axil            AXI4-Lite master; reg_read, reg_write by name
// Tests are tasks test_<name> in the *_tests.svh files, dispatched by name
// from run_test. A test ends by returning; finish_test drains every queue,
// checks the counters and prints the result.

gmii_rx_driver      rx_driver  [2];
hsr_tx_monitor      tx_monitor [2];
hsr_tx_checker      tx_check   [2];
hsr_ring            ring;
axil_master         axil;
axis_sink           host_sink;
axis_source         host_source;
hsr_host_scoreboard host_board;
hsr_model           model;
pcap_writer         pcap       [2];

// own settings of the node in every test
localparam logic [47:0] OWN_MAC  = 48'h02_4E_00_00_00_01;
localparam logic [47:0] BCAST    = 48'hFF_FF_FF_FF_FF_FF;

// measurements a test asks for; each prints a MEASURE line at the end
bit measure_fwd;
bit measure_local;
bit measure_ingress;
bit measure_egress;
real egress_worst_ns;
bit check_counters_at_end = 1;

function automatic logic [47:0] ring_mac(int node);
  return 48'h02_5E_00_00_00_00 | 48'(node);
endfunction

task automatic build_env();
  define_registers();
  model          = new();
  rx_driver[0]   = new(rx_a_if, 0);
  rx_driver[1]   = new(rx_b_if, 1);
  ring           = new(model, rx_driver[0], rx_driver[1]);
  host_board     = new(model);
  axil           = new(axil_if);
  host_sink      = new(host_rx_if);
  host_source    = new(host_tx_if);
  host_source.gap_percent = 0;
  tx_monitor[0] = new(tx_a_if, 0, gmii_half[TX_A]);
  tx_monitor[1] = new(tx_b_if, 1, gmii_half[TX_B]);
  for (int port = 0; port < 2; port++) begin
    tx_check[port]   = new(model, port);
    model.port_checker[port] = tx_check[port];
    pcap[port]       = new({out_dir, port == 0 ? "/tx_port_a.pcap" : "/tx_port_b.pcap"});
    tx_monitor[port].pcap = pcap[port];
    tx_monitor[port].listeners.push_back(tx_check[port]);
    tx_monitor[port].listeners.push_back(ring);
    rx_driver[port].listener = model;
  end
  host_sink.listener = host_board;
  fork
    rx_driver[0].run();
    rx_driver[1].run();
    tx_monitor[0].run();
    tx_monitor[1].run();
    host_sink.run();
    host_source.run();
  join_none
endtask

// ===========================================================================
// Resets
// ===========================================================================

// Every domain starts in reset, the GMII domains leave it first. A receive
// clock stopped from power-up on keeps its reset low until start_rx_clock.
task automatic power_on_reset();
  core_rst_n    = 1'b0;
  rx_a_if.rst_n = 1'b0;
  rx_b_if.rst_n = 1'b0;
  tx_a_if.rst_n = 1'b0;
  tx_b_if.rst_n = 1'b0;
  axil.init();
  model.core_in_reset = 1;
  fork
    begin
      repeat (rng.range(40, 80)) @(posedge core_clk);
      core_rst_n <= 1'b1;
      model.core_released($realtime);
    end
    begin
      if (stopped_rx_port != PORT_A) begin
        repeat (rng.range(2, 4)) @(posedge rx_clk_a);
        rx_a_if.rst_n <= 1'b1;
      end
    end
    begin
      if (stopped_rx_port != PORT_B) begin
        repeat (rng.range(2, 4)) @(posedge rx_clk_b);
        rx_b_if.rst_n <= 1'b1;
      end
    end
    begin
      repeat (rng.range(2, 4)) @(posedge tx_clk_a);
      tx_a_if.rst_n <= 1'b1;
    end
    begin
      repeat (rng.range(2, 4)) @(posedge tx_clk_b);
      tx_b_if.rst_n <= 1'b1;
    end
  join
  model.rx_reset_end[0] = $realtime;
  model.rx_reset_end[1] = $realtime;
  wait_ns(1500.0);
endtask

// Holds the core in reset for the given number of core edges. The model
// returns to its reset state, and the node's settings are written again.
task automatic core_reset(int cycles);
  @(posedge core_clk);
  core_rst_n <= 1'b0;
  model.core_in_reset = 1;
  @(posedge core_clk);
  model.reset();
  for (int port = 0; port < 2; port++) tx_check[port].reset();
  repeat (cycles - 1) @(posedge core_clk);
  core_rst_n <= 1'b1;
  model.core_released($realtime);
  wait_ns(1500.0);
  configure_node();
endtask

// the receive clock stopped since power-up starts, and its reset ends
// after the given number of its edges
task automatic start_rx_clock(int port, int cycles);
  gmii_hold[port == PORT_A ? RX_A : RX_B] = 0;
  if (port == PORT_A) begin
    repeat (cycles) @(posedge rx_clk_a);
    rx_a_if.rst_n <= 1'b1;
  end else begin
    repeat (cycles) @(posedge rx_clk_b);
    rx_b_if.rst_n <= 1'b1;
  end
  model.rx_reset_end[port] = $realtime;
endtask

task automatic rx_reset(int port, int cycles);
  if (port == 0) begin
    @(posedge rx_clk_a);
    rx_a_if.rst_n <= 1'b0;
    repeat (cycles) @(posedge rx_clk_a);
    rx_a_if.rst_n <= 1'b1;
  end else begin
    @(posedge rx_clk_b);
    rx_b_if.rst_n <= 1'b0;
    repeat (cycles) @(posedge rx_clk_b);
    rx_b_if.rst_n <= 1'b1;
  end
  model.rx_reset_end[port] = $realtime;
endtask

// ===========================================================================
// Node settings of every test
// ===========================================================================

task automatic configure_node();
  set_own_mac(OWN_MAC);
  set_net_id(3'd5);
  set_filter(64'h0);
endtask

// ===========================================================================
// Stimulus
// ===========================================================================

// A frame on a port, at the first idle moment from 'at' (absolute) on. The
// preamble may be left out and the gap after the frame may be below the
// minimum, down to one idle byte.
function automatic gmii_rx_item send_frame(int port, bytes_t data, string tag = "",
                                           realtime at = 0.0, int ifg = 12, int preamble = 7);
  gmii_rx_item item;
  item            = new();
  item.data       = data;
  item.tag        = tag;
  item.ifg        = ifg;
  item.preamble   = preamble;
  item.not_before = at;
  ring.enqueue(port, item);
  return item;
endfunction

// a host frame on AXI4-Stream TX; user bits: tag [7:0], stamp [8], express [9]
function automatic host_tx_item host_send(bytes_t data, bit express = 0, bit ts_req = 0,
                                          logic [7:0] tag = 8'h00);
  host_tx_item item;
  item = host_source.queue_frame(data, {2'b00, express, ts_req, tag});
  model.host_frame(item, express, ts_req, tag);
  return item;
endfunction

// host frame bytes without FCS: DA, SA, EtherType and a payload
function automatic bytes_t host_bytes(logic [47:0] destination, int size, int ordinal,
                                      bit with_vlan = 0);
  bytes_t frame;
  frame = strip(plain_frame(destination, OWN_MAC, ordinal, size + 4, with_vlan), 4);
  return frame;
endfunction

// ===========================================================================
// Links of the ring
// ===========================================================================

// The link at the node's port breaks: its transmit clock stops, so the port
// goes down, and nothing is carried on it. The model takes the port as down
// once the node has seen the stopped clock.
task automatic break_link(int port);
  ring.link_up[port]           = 0;
  ring.link_down_at_node[port] = 1;
  gmii_hold[port == 0 ? TX_A : TX_B] = 1;
  wait_ns(1500.0);
  model.port_up[port] = 0;
endtask

task automatic restore_link(int port);
  gmii_hold[port == 0 ? TX_A : TX_B] = 0;
  ring.link_up[port]           = 1;
  ring.link_down_at_node[port] = 0;
  wait_ns(1500.0);
  model.port_up[port] = model.settings.port_enable[port];
endtask

// ===========================================================================
// Waiting
// ===========================================================================

task automatic wait_ns(real delay_ns);
  #(delay_ns);
endtask

function automatic bit host_source_idle();
  return host_source.pending.size() == 0
      && (host_source.current == null || host_source.current.done);
endfunction

function automatic bit all_idle();
  return rx_driver[0].idle() && rx_driver[1].idle() && host_source_idle()
      && tx_check[0].pending() == 0 && tx_check[1].pending() == 0
      && host_board.pending() == 0 && !tx_monitor[0].busy && !tx_monitor[1].busy;
endfunction

// waits until nothing is expected any more, or reports what is missing
task automatic drain(real timeout_ns = 400000.0);
  realtime limit;
  realtime quiet_since;
  limit       = $realtime + timeout_ns;
  quiet_since = $realtime;
  while ($realtime < limit) begin
    @(posedge core_clk);
    if (!all_idle()) quiet_since = $realtime;
    else if ($realtime - quiet_since > 3000.0) break;
  end
  if (!rx_driver[0].idle() || !rx_driver[1].idle()) fail("receive drivers still busy at the end");
  if (!host_source_idle()) fail("host frames still waiting on AXI4-Stream TX at the end");
  tx_check[0].report_pending();
  tx_check[1].report_pending();
  if (host_board.pending() > 0) host_board.report_pending();
endtask

// ===========================================================================
// End of test
// ===========================================================================

task automatic finish_test();
  drain();
  if (check_counters_at_end) check_counters();
  check(model.worst_unsent() < HOST_UNSENT_MAX, $sformatf(
        "a host frame was admitted while %0d stored frames were surely unsent",
        model.worst_unsent()));
  if (measure_egress) begin
    real worst_a;
    real worst_b;
    check_egress_stamps(0, worst_a);
    check_egress_stamps(1, worst_b);
    egress_worst_ns = worst_a > worst_b ? worst_a : worst_b;
  end
  pcap[0].close();
  pcap[1].close();
  $display("frames sent A %0d B %0d, on the wire A %0d B %0d, host packets %0d, carried A %0d B %0d, stomps seen A %0d B %0d",
           rx_driver[0].sent, rx_driver[1].sent, tx_monitor[0].count, tx_monitor[1].count,
           host_sink.packets, ring.carried[0], ring.carried[1], ring.stomps_seen[0],
           ring.stomps_seen[1]);
  $display("choice bounds: forwarded frames behind local ones A %0d B %0d, express behind forwarded A %0d B %0d",
           tx_check[0].fwd_waited, tx_check[1].fwd_waited, tx_check[0].exp_waited,
           tx_check[1].exp_waited);
  if (measure_fwd) begin
    check(tx_check[0].fwd_measured[0] + tx_check[1].fwd_measured[0] > 0,
          "no untagged forwarded frame was measured");
    $display("MEASURE hsr_fwd_sfd_untagged_ns %0.1f",
             tx_check[0].worst_fwd_ns[0] > tx_check[1].worst_fwd_ns[0] ?
             tx_check[0].worst_fwd_ns[0] : tx_check[1].worst_fwd_ns[0]);
    check(tx_check[0].fwd_measured[1] + tx_check[1].fwd_measured[1] > 0,
          "no VLAN-tagged forwarded frame was measured");
    $display("MEASURE hsr_fwd_sfd_vlan_ns %0.1f",
             tx_check[0].worst_fwd_ns[1] > tx_check[1].worst_fwd_ns[1] ?
             tx_check[0].worst_fwd_ns[1] : tx_check[1].worst_fwd_ns[1]);
  end
  if (measure_local) begin
    check(tx_check[0].local_measured > 0 && tx_check[1].local_measured > 0,
          "no local frame was measured on one of the ports");
    $display("MEASURE hsr_local_sfd_a_ns %0.1f", tx_check[0].worst_local_ns);
    $display("MEASURE hsr_local_sfd_b_ns %0.1f", tx_check[1].worst_local_ns);
  end
  if (measure_ingress) begin
    check(host_board.stamps_checked > 0, "no ingress stamp was checked");
    $display("MEASURE hsr_ingress_stamp_ns %0.3f", host_board.worst_stamp_ns);
  end
  if (measure_egress) $display("MEASURE hsr_egress_stamp_ns %0.3f", egress_worst_ns);
  if (errors_seen == 0 && checks_done > 0) begin
    $display("RESULT: PASS checks=%0d", checks_done);
  end else begin
    $display("RESULT: FAIL errors=%0d checks=%0d", errors_seen, checks_done);
  end
  $finish;
endtask
