// =============================================================================
// tbr_prp_tb_env.svh : agents, resets, drain and end of test
// =============================================================================

// ===========================================================================
// Construction
// ===========================================================================

task automatic build_env();
  define_registers();
  model                  = new();
  scoreboard             = new(model);
  rx_driver[0]           = new(rx_a_if, 0);
  rx_driver[1]           = new(rx_b_if, 1);
  tx_monitor[0]          = new(tx_a_if, 0, gmii_half[TX_A]);
  tx_monitor[1]          = new(tx_b_if, 1, gmii_half[TX_B]);
  tx_monitor[0].pcap     = new({out_dir, "/tx_lan_a.pcap"});
  tx_monitor[1].pcap     = new({out_dir, "/tx_lan_b.pcap"});
  axil                   = new(axil_if);
  host_sink              = new(host_rx_if);
  host_source            = new(host_tx_if);
  tx_check               = new(model.clock);
  tx_monitor[0].listener = tx_check;
  tx_monitor[1].listener = tx_check;
  cases_tx               = new();
  cases_tx.load("dv/tests/cases/tx_templates.hex");
  rx_driver[0].listener = model;
  rx_driver[1].listener = model;
  host_sink.listener    = scoreboard;
  cases                 = new();
  cases.load("dv/tests/cases/rx_frames.hex");
  cases.load("dv/tests/cases/sub_frames.hex");
  cases.load("dv/tests/cases/dd_macs.hex");
  trip = '0;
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

// Every domain starts in reset and leaves it at its own random edge. A
// domain whose clock is held stays in reset until the test releases it.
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
      repeat (rng.range(16, 64)) @(posedge core_clk);
      core_rst_n <= 1'b1;
      model.core_released($realtime);
    end
    if (!gmii_hold[RX_A]) begin
      repeat (rng.range(2, 12)) @(posedge rx_clk_a);
      rx_a_if.rst_n <= 1'b1;
    end
    if (!gmii_hold[RX_B]) begin
      repeat (rng.range(2, 12)) @(posedge rx_clk_b);
      rx_b_if.rst_n <= 1'b1;
    end
    if (!gmii_hold[TX_A]) begin
      repeat (rng.range(2, 12)) @(posedge tx_clk_a);
      tx_a_if.rst_n <= 1'b1;
    end
    if (!gmii_hold[TX_B]) begin
      repeat (rng.range(2, 12)) @(posedge tx_clk_b);
      tx_b_if.rst_n <= 1'b1;
    end
  join
  model.rx_reset_end[0] = $realtime;
  model.rx_reset_end[1] = $realtime;
  wait_ns(1500.0);
endtask

// Holds the core in reset for the given number of core edges. The access
// given is issued in the first cycle in which the reset is released.
task automatic core_reset(int cycles, bit read_after = 1);
  logic [31:0] value;
  @(posedge core_clk);
  core_rst_n <= 1'b0;
  model.core_in_reset = 1;
  @(posedge core_clk);
  model.reset();
  repeat (cycles - 1) @(posedge core_clk);
  core_rst_n <= 1'b1;
  model.core_released($realtime);
  if (read_after) first_access_after_reset("core");
endtask

task automatic rx_reset(int port, int cycles, bit read_after = 1);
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
  if (read_after) begin
    @(posedge core_clk);
    first_access_after_reset(port == 0 ? "rx A" : "rx B");
  end
endtask

task automatic tx_reset(int port, int cycles, bit read_after = 1);
  if (port == 0) begin
    @(posedge tx_clk_a);
    tx_a_if.rst_n <= 1'b0;
    repeat (cycles) @(posedge tx_clk_a);
    tx_a_if.rst_n <= 1'b1;
  end else begin
    @(posedge tx_clk_b);
    tx_b_if.rst_n <= 1'b0;
    repeat (cycles) @(posedge tx_clk_b);
    tx_b_if.rst_n <= 1'b1;
  end
  if (read_after) begin
    @(posedge core_clk);
    first_access_after_reset(port == 0 ? "tx A" : "tx B");
  end
endtask

// A read with its address valid in the current cycle and no delay. The
// caller is on the core edge at which the reset was released.
task automatic first_access_after_reset(string which);
  logic [31:0] pattern;
  logic [31:0] value;
  logic [31:0] identity;
  logic [ 1:0] write_response;
  logic [ 1:0] read_response;
  logic [ 1:0] identity_response;

  // a write and a read of one register offered in the same cycle: the write
  // is executed first, so the read returns the new value
  pattern = rng.next32();
  fork
    axil.write(reg_address("SCRATCH"), pattern, write_response, 4'hF, 1);
    axil.read(reg_address("SCRATCH"), value, read_response, 1);
  join
  check(write_response == AXI_RESP_OKAY && read_response == AXI_RESP_OKAY && value == pattern,
        $sformatf(
        "first access after the %s reset: SCRATCH read %08x, written %08x", which, value, pattern));
  axil.read(reg_address("ID"), identity, identity_response);
  check(identity_response == AXI_RESP_OKAY && identity == 32'h5442_5250, $sformatf(
        "ID read after the %s reset answered %0d with %08x", which, identity_response, identity));
endtask

// ===========================================================================
// Trip-logic model
// ===========================================================================

// A trip rises at a moment unrelated to any clock and stays high for the
// given time; the model takes the pin edge as the event time.
task automatic trip_pulse(int trip_input, real width_ns = 50.0);
  trip[trip_input] = 1'b1;
  tx_check.trip_edge(trip_input, $realtime);
  #(width_ns);
  trip[trip_input] = 1'b0;
endtask

// ===========================================================================
// Waiting
// ===========================================================================

task automatic wait_ns(real delay_ns);
  #(delay_ns);
endtask

task automatic wait_rx_idle(real timeout_ns = 1.0e6);
  realtime limit;
  limit = $realtime + timeout_ns;
  while (!(rx_driver[0].idle() && rx_driver[1].idle())) begin
    @(posedge core_clk);
    if ($realtime > limit) $fatal(1, "receive drivers still busy after %0.0f ns", timeout_ns);
  end
endtask

// waits until the host has every expected frame, or reports what is missing
task automatic drain(real timeout_ns = 200000.0);
  realtime limit;
  wait_rx_idle();
  limit = $realtime + timeout_ns;
  while (scoreboard.pending() > 0 && $realtime < limit) @(posedge core_clk);
  wait_ns(2000.0);
  if (scoreboard.pending() > 0) scoreboard.report_pending();
endtask

// ===========================================================================
// End of test
// ===========================================================================

bit check_counters_at_end = 1;

// ===========================================================================
// Summary
// ===========================================================================

task automatic finish_test();
  drain();
  if (check_counters_at_end) check_counters();
  tx_monitor[0].pcap.close();
  tx_monitor[1].pcap.close();
  $display("host frames matched %0d, frames sent A %0d B %0d, host packets %0d, cut %0d",
           scoreboard.matched, rx_driver[0].sent, rx_driver[1].sent, host_sink.packets,
           scoreboard.cut);
  if (errors_seen == 0 && checks_done > 0) begin
    $display("RESULT: PASS checks=%0d", checks_done);
  end else begin
    $display("RESULT: FAIL errors=%0d checks=%0d", errors_seen, checks_done);
  end
  $finish;
endtask
