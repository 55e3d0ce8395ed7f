// =============================================================================
// tbr_prp_tb_gate_tests.svh : top-level test also run on the netlist
// =============================================================================

// ===========================================================================
// One trip to both LANs, one PRP pair to the host
// ===========================================================================

// Kept short, as every core cycle of the netlist costs far more than one of
// the RTL. The receive pair and the publication overlap in time.
task automatic test_gate_smoke();
  bytes_t frame;
  lans_up();
  pub_setup(0, "tpl_small", 2'b11, 64'd1_000_000, 64'd8_000_000, 2, 0);

  frame = cases.get("udp_prp");
  void'(rx_driver[0].queue_frame(frame, 7, 12, "udp_prp"));
  void'(rx_driver[1].queue_frame(retag_lan(frame, 1), 7, 12, "udp_prp"));

  wait_ns(500.0 + rng.uniform() * 8.0);
  trip_pulse(0, 60.0);
  wait_ns(3000.0);
  check(tx_check.first_copies == 2, $sformatf(
        "%0d first copies seen, one on each LAN expected", tx_check.first_copies));
  $display("MEASURE trip_to_sfd_ns %0.1f ns (target 400)", tx_check.worst_trip_ns);

  drain();
  check(scoreboard.matched == 1, $sformatf(
        "%0d frames reached the host, the one PRP pair expected", scoreboard.matched));
  check_tx_counters(0, 0);
  $display("MEASURE gate_smoke_simulated_us %0.1f us before the end checks", $realtime / 1000.0);
endtask
