// =============================================================================
// tbr_hsr_tb.sv : top-level testbench of the HSR node
// =============================================================================

module tbr_hsr_tb;

  import tbr_pkg::AXI_RESP_OKAY;
  import tbr_pkg::AXI_RESP_SLVERR;
  import tbr_pkg::AXI_RESP_DECERR;
  import tbr_tb_pkg::*;
  import tbr_hsr_model_pkg::*;

  timeunit 1ns; timeprecision 1fs;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  localparam real CORE_HALF_NS = 0.869565;
  localparam real GMII_HALF_NS = 4.0;

  localparam int RX_A = 0;
  localparam int RX_B = 1;
  localparam int TX_A = 2;
  localparam int TX_B = 3;

  logic core_clk;
  logic rx_clk_a;
  logic rx_clk_b;
  logic tx_clk_a;
  logic tx_clk_b;

  real  gmii_ppm  [4];
  real  gmii_phase[4];
  real  gmii_half [4];
  bit   gmii_hold [4];  // a held clock keeps its level
  int   stopped_rx_port = -1;  // receive clock that does not run from power-up on

  task automatic run_clock(int index);
    #(gmii_phase[index]);
    forever begin
      if (!gmii_hold[index]) begin
        case (index)
          RX_A:    rx_clk_a = ~rx_clk_a;
          RX_B:    rx_clk_b = ~rx_clk_b;
          TX_A:    tx_clk_a = ~tx_clk_a;
          default: tx_clk_b = ~tx_clk_b;
        endcase
      end
      #(gmii_half[index]);
    end
  endtask

  // every GMII clock within ±100 ppm at a random phase, or as +ppm_* and
  // +phase_* set them; +rx_stopped=a or b holds that receive clock
  task automatic start_clocks();
    string names[4];
    string stopped;
    names    = '{"rx_a", "rx_b", "tx_a", "tx_b"};
    if ($value$plusargs("rx_stopped=%s", stopped)) begin
      stopped_rx_port = stopped == "b" ? RX_B : RX_A;
      gmii_hold[stopped_rx_port] = 1;
      $display("clock rx_%s: stopped from power-up on", stopped);
    end
    core_clk = 1'b0;
    rx_clk_a = 1'b0;
    rx_clk_b = 1'b0;
    tx_clk_a = 1'b0;
    tx_clk_b = 1'b0;
    for (int index = 0; index < 4; index++) begin
      real value;
      gmii_ppm[index]   = real'(rng.range(-1000, 1000)) / 10.0;
      gmii_phase[index] = rng.uniform() * 2.0 * GMII_HALF_NS;
      if ($value$plusargs({"ppm_", names[index], "=%f"}, value)) gmii_ppm[index] = value;
      if ($value$plusargs({"phase_", names[index], "=%f"}, value)) gmii_phase[index] = value;
      gmii_half[index] = GMII_HALF_NS * (1.0 + gmii_ppm[index] * 1.0e-6);
      $display("clock %s: %0.1f ppm, half period %0.6f ns, phase %0.3f ns", names[index],
               gmii_ppm[index], gmii_half[index], gmii_phase[index]);
    end
    fork
      forever #(CORE_HALF_NS) core_clk = ~core_clk;
      run_clock(RX_A);
      run_clock(RX_B);
      run_clock(TX_A);
      run_clock(TX_B);
    join_none
  endtask

  // ===========================================================================
  // Interfaces and DUT
  // ===========================================================================

  tbr_gmii_rx_if rx_a_if (.clk(rx_clk_a));
  tbr_gmii_rx_if rx_b_if (.clk(rx_clk_b));
  tbr_gmii_tx_if tx_a_if (.clk(tx_clk_a));
  tbr_gmii_tx_if tx_b_if (.clk(tx_clk_b));
  tbr_axil_if axil_if (.clk(core_clk));
  tbr_axis_if host_rx_if (.clk(core_clk));
  tbr_axis_if host_tx_if (.clk(core_clk));

  logic core_rst_n;
  logic irq;

  assign axil_if.rst_n    = core_rst_n;
  assign host_rx_if.rst_n = core_rst_n;
  assign host_tx_if.rst_n = core_rst_n;

  tbr_hsr dut (
      .i_clk            (core_clk),
      .i_rst_n          (core_rst_n),
      .i_gmii_rx_clk_a  (rx_clk_a),
      .i_gmii_rx_rst_n_a(rx_a_if.rst_n),
      .i_gmii_rxd_a     (rx_a_if.rxd),
      .i_gmii_rx_dv_a   (rx_a_if.rx_dv),
      .i_gmii_rx_er_a   (rx_a_if.rx_er),
      .i_gmii_rx_clk_b  (rx_clk_b),
      .i_gmii_rx_rst_n_b(rx_b_if.rst_n),
      .i_gmii_rxd_b     (rx_b_if.rxd),
      .i_gmii_rx_dv_b   (rx_b_if.rx_dv),
      .i_gmii_rx_er_b   (rx_b_if.rx_er),
      .i_gmii_tx_clk_a  (tx_clk_a),
      .i_gmii_tx_rst_n_a(tx_a_if.rst_n),
      .o_gmii_txd_a     (tx_a_if.txd),
      .o_gmii_tx_en_a   (tx_a_if.tx_en),
      .o_gmii_tx_er_a   (tx_a_if.tx_er),
      .i_gmii_tx_clk_b  (tx_clk_b),
      .i_gmii_tx_rst_n_b(tx_b_if.rst_n),
      .o_gmii_txd_b     (tx_b_if.txd),
      .o_gmii_tx_en_b   (tx_b_if.tx_en),
      .o_gmii_tx_er_b   (tx_b_if.tx_er),
      .i_axil_awvalid   (axil_if.awvalid),
      .o_axil_awready   (axil_if.awready),
      .i_axil_awaddr    (axil_if.awaddr),
      .i_axil_wvalid    (axil_if.wvalid),
      .o_axil_wready    (axil_if.wready),
      .i_axil_wdata     (axil_if.wdata),
      .i_axil_wstrb     (axil_if.wstrb),
      .o_axil_bvalid    (axil_if.bvalid),
      .i_axil_bready    (axil_if.bready),
      .o_axil_bresp     (axil_if.bresp),
      .i_axil_arvalid   (axil_if.arvalid),
      .o_axil_arready   (axil_if.arready),
      .i_axil_araddr    (axil_if.araddr),
      .o_axil_rvalid    (axil_if.rvalid),
      .i_axil_rready    (axil_if.rready),
      .o_axil_rdata     (axil_if.rdata),
      .o_axil_rresp     (axil_if.rresp),
      .i_axis_tx_tvalid (host_tx_if.tvalid),
      .o_axis_tx_tready (host_tx_if.tready),
      .i_axis_tx_tdata  (host_tx_if.tdata),
      .i_axis_tx_tkeep  (host_tx_if.tkeep),
      .i_axis_tx_tlast  (host_tx_if.tlast),
      .i_axis_tx_tuser  (host_tx_if.tuser),
      .o_axis_rx_tvalid (host_rx_if.tvalid),
      .i_axis_rx_tready (host_rx_if.tready),
      .o_axis_rx_tdata  (host_rx_if.tdata),
      .o_axis_rx_tkeep  (host_rx_if.tkeep),
      .o_axis_rx_tlast  (host_rx_if.tlast),
      .o_irq            (irq)
  );

  // ===========================================================================
  // Watchdog and reset-state checks
  // ===========================================================================

  longint unsigned cycle;
  longint unsigned max_cycles;
  // starts high, so the first edge of the power-on reset is never checked
  logic            core_rst_q = 1'b1;

  always @(posedge core_clk) begin
    cycle++;
    if (max_cycles != 0 && cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d core cycles without the test ending", cycle);
    end
  end

  // no transfer is offered or taken while the core is in reset
  always @(posedge core_clk) begin
    if (core_rst_n === 1'b0 && core_rst_q === 1'b0) begin
      check(axil_if.awready !== 1'b1 && axil_if.wready !== 1'b1 && axil_if.arready !== 1'b1,
            "AXI4-Lite ready high during core reset");
      check(host_tx_if.tready !== 1'b1, "AXI4-Stream TX tready high during core reset");
      check(host_rx_if.tvalid !== 1'b1, "AXI4-Stream RX tvalid high during core reset");
    end
    if (core_rst_n === 1'b1 && core_rst_q === 1'b1) begin
      if ($isunknown({axil_if.awready, axil_if.wready, axil_if.arready, axil_if.bvalid,
                      axil_if.rvalid, host_tx_if.tready, host_rx_if.tvalid, irq})) begin
        fail("unknown value on a handshake output after reset");
      end
      if ($isunknown({tx_a_if.tx_en, tx_b_if.tx_en})) fail("unknown TX_EN after reset");
    end
    core_rst_q <= core_rst_n;
  end

  // ===========================================================================
  // Environment and tests
  // ===========================================================================

  string test_name;
  string out_dir;

  `include "tbr_hsr_tb_env.svh"
  `include "tbr_hsr_tb_regs.svh"
  `include "tbr_hsr_tb_rules_tests.svh"
  `include "tbr_hsr_tb_dd_tests.svh"
  `include "tbr_hsr_tb_fwd_tests.svh"
  `include "tbr_hsr_tb_host_tests.svh"
  `include "tbr_hsr_tb_load_tests.svh"
  `include "tbr_hsr_tb_reset_tests.svh"

  // test by name
  task automatic run_test(string name);
    case (name)
      "hsr_smoke":          test_hsr_smoke();
      "hsr_rules":          test_hsr_rules();
      "hsr_rules_vlan":     test_hsr_rules_vlan();
      "hsr_cases":          test_hsr_cases();
      "hsr_dup_discard":    test_hsr_dup_discard();
      "hsr_bad_seq":        test_hsr_bad_seq();
      "hsr_seq_wrap":       test_hsr_seq_wrap();
      "hsr_restart":        test_hsr_restart();
      "hsr_circulating":    test_hsr_circulating();
      "hsr_dd_restart_trial": test_hsr_dd_restart_trial();
      "hsr_dd_restart_m1":  test_hsr_dd_restart_m1();
      "hsr_dd_restart_m2":  test_hsr_dd_restart_m2();
      "hsr_dd_restart_m3":  test_hsr_dd_restart_m3();
      "hsr_dd_restart_m4":  test_hsr_dd_restart_m4();
      "hsr_dd_restart_m5":  test_hsr_dd_restart_m5();
      "hsr_dd_restart_window_move": test_hsr_dd_restart_window_move();
      "hsr_stomp":          test_hsr_stomp();
      "hsr_oversize_full":  test_hsr_oversize_full();
      "hsr_fwd_latency":    test_hsr_fwd_latency();
      "hsr_rx_backlog_a":   test_hsr_rx_backlog_a();
      "hsr_rx_backlog_b":   test_hsr_rx_backlog_b();
      "hsr_rx_backlog_short_a": test_hsr_rx_backlog_short_a();
      "hsr_rx_backlog_short_b": test_hsr_rx_backlog_short_b();
      "hsr_host_tx":        test_hsr_host_tx();
      "hsr_host_latency":   test_hsr_host_latency();
      "hsr_stamps":         test_hsr_stamps();
      "hsr_backpressure":   test_hsr_backpressure();
      "hsr_ring_full":      test_hsr_ring_full();
      "hsr_ring":           test_hsr_ring();
      "hsr_host_burst":     test_hsr_host_burst();
      "hsr_host_burst_express": test_hsr_host_burst_express();
      "hsr_express_burst":  test_hsr_express_burst();
      "hsr_line_rate":      test_hsr_line_rate();
      "hsr_fwd_buffer_full": test_hsr_fwd_buffer_full();
      "hsr_link_backlog":   test_hsr_link_backlog();
      "hsr_mix":            test_hsr_mix();
      "hsr_reset_core":     test_hsr_reset_core();
      "hsr_reset_rx_a":     test_hsr_reset_rx_a();
      "hsr_reset_rx_b":     test_hsr_reset_rx_b();
      "hsr_reset_tx_a":     test_hsr_reset_tx_a();
      "hsr_reset_tx_b":     test_hsr_reset_tx_b();
      "hsr_powerup_rx_a":   test_hsr_powerup_rx_a();
      "hsr_powerup_rx_b":   test_hsr_powerup_rx_b();
      default:              $fatal(1, "no test named %s", name);
    endcase
  endtask

  initial begin
    int unsigned seed;
    seed = $urandom();
    rng  = new(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "hsr_smoke";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = "build/tb_hsr";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    $display("test %s, seed %0d, output in %s", test_name, seed, out_dir);

    start_clocks();
    build_env();
    power_on_reset();
    configure_node();
    run_test(test_name);
    finish_test();
  end

endmodule
