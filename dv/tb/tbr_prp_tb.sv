// =============================================================================
// tbr_prp_tb.sv : top-level testbench of tbr_prp
// =============================================================================

module tbr_prp_tb;

  import tbr_pkg::*;
  import tbr_tb_pkg::*;
  import tbr_tb_model_pkg::*;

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

  task automatic start_clocks();
    string names[4];
    names    = '{"rx_a", "rx_b", "tx_a", "tx_b"};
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

      // a clock held from time zero, until the test releases it
      if ($test$plusargs({"held_", names[index]})) begin
        gmii_hold[index] = 1;
        $display("clock %s: held from time zero", names[index]);
      end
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

  logic                             core_rst_n;
  logic [TRIP_N-1:0]                trip;
  logic [ SUB_N-1:0][ MEMBER_N-1:0] sub_data;
  logic [ SUB_N-1:0][QUALITY_W-1:0] sub_quality;
  logic                             irq;

  assign axil_if.rst_n    = core_rst_n;
  assign host_rx_if.rst_n = core_rst_n;
  assign host_tx_if.rst_n = core_rst_n;

  tbr_prp dut (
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
      .i_trip           (trip),
      .o_sub_data       (sub_data),
      .o_sub_quality    (sub_quality),
      .o_irq            (irq)
  );

  // ===========================================================================
  // Watchdog and reset-state checks
  // ===========================================================================

  longint unsigned cycle;
  longint unsigned max_cycles;
  // starts high, so the first edge of the power-on reset is never checked
  // whatever start state the simulator gives the testbench
  logic            core_rst_q = 1'b1;

  always @(posedge core_clk) begin
    cycle++;
    if (max_cycles != 0 && cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d core cycles without the test ending", cycle);
    end
  end

  // no transfer is offered or taken while the core is in reset; the first
  // edge of a reset still shows the outputs of the cycle before
  always @(posedge core_clk) begin
    logic [7:0] handshakes;
    if (core_rst_n === 1'b0 && core_rst_q === 1'b0) begin
      check(axil_if.awready !== 1'b1 && axil_if.wready !== 1'b1 && axil_if.arready !== 1'b1,
            "AXI4-Lite ready high during core reset");
      check(host_tx_if.tready !== 1'b1, "AXI4-Stream TX tready high during core reset");
      check(host_rx_if.tvalid !== 1'b1, "AXI4-Stream RX tvalid high during core reset");
    end
    if (core_rst_n === 1'b1 && core_rst_q === 1'b1) begin
      handshakes = {
        axil_if.awready,
        axil_if.wready,
        axil_if.arready,
        axil_if.bvalid,
        axil_if.rvalid,
        host_tx_if.tready,
        host_rx_if.tvalid,
        irq
      };
      if ($isunknown(handshakes)) begin
        fail("unknown value on a handshake output after reset");
      end
    end
    core_rst_q <= core_rst_n;
  end

  // ===========================================================================
  // Agents, model and scoreboard
  // ===========================================================================

  gmii_rx_driver  rx_driver   [2];
  gmii_tx_monitor tx_monitor  [2];
  axil_master     axil;
  axis_sink       host_sink;
  axis_source     host_source;
  rx_model        model;
  host_scoreboard scoreboard;
  frame_library   cases;
  frame_library   cases_tx;
  tx_model        tx_check;
  string          test_name;
  string          out_dir;

  `include "tbr_prp_tb_regs.svh"
  `include "tbr_prp_tb_env.svh"
  `include "tbr_prp_tb_rx_tests.svh"
  `include "tbr_prp_tb_tx_tests.svh"
  `include "tbr_prp_tb_tx2_tests.svh"
  `include "tbr_prp_tb_fw_tests.svh"
  `include "tbr_prp_tb_sub_tests.svh"
  `include "tbr_prp_tb_rx2_tests.svh"
  `include "tbr_prp_tb_sub2_tests.svh"
  `include "tbr_prp_tb_sub3_tests.svh"
  `include "tbr_prp_tb_mix_tests.svh"
  `include "tbr_prp_tb_cov_tests.svh"
  `include "tbr_prp_tb_gate_tests.svh"
  `include "tbr_prp_tb_access_tests.svh"

  // test by name
  task automatic run_test(string name);
    case (name)
      "rx_smoke":         test_rx_smoke();
      "rx_line_rate":     test_rx_line_rate();
      "rx_prp_skew":      test_rx_prp_skew();
      "rx_headroom":      test_rx_headroom();
      "rx_seq_wrap":      test_rx_seq_wrap();
      "rx_backlog":       test_rx_backlog();
      "rx_errors":        test_rx_errors();
      "rx_resets":        test_rx_resets();
      "rx_random":        test_rx_random();
      "rx_stamp":         test_rx_stamp();
      "rx_dd_population": test_rx_dd_population();
      "rx_dd_collide":    test_rx_dd_collide();
      "rx_reboot":        test_rx_reboot();
      "tx_trip_latency":  test_tx_trip_latency();
      "tx_copy_timing":   test_tx_copy_timing();
      "tx_host":          test_tx_host();
      "tx_stamp":         test_tx_stamp();
      "tx_wrap":          test_tx_wrap();
      "tx_resets":        test_tx_resets();
      "tx_frames_sfd":    test_tx_frames_sfd();
      "tx_reset_sfd":     test_tx_reset_sfd();
      "tx_express_load":  test_tx_express_load();
      "tx_full_size":     test_tx_full_size();
      "tx_outage":        test_tx_outage();
      "tx_tpl_rewrite":   test_tx_tpl_rewrite();
      "tx_lan_disable":   test_tx_lan_disable();
      "tx_reset_domains": test_tx_reset_domains();
      "fw_view":          test_fw_view();
      "sub_supervision":  test_sub_supervision();
      "rx_vlan_rule":     test_rx_vlan_rule();
      "rx_reboot_skew":   test_rx_reboot_skew();
      "rx_time_steps":    test_rx_time_steps();
      "rx_dd_late_pair":  test_rx_dd_late_pair();
      "rx_dd_same_cycle": test_rx_dd_same_cycle();
      "rx_clock_late":    test_rx_clock_late();
      "ring_full":        test_ring_full();
      "rx_irq":           test_rx_irq();
      "rx_last_stamp":    test_rx_last_stamp();
      "sub_full":         test_sub_full();
      "sub_evq_overflow": test_sub_evq_overflow();
      "sub_reconfig":     test_sub_reconfig();
      "sub_core_reset":   test_sub_core_reset();
      "sub_start_lost":   test_sub_start_lost();
      "sub_nested_header": test_sub_nested_header();
      "sub_evq_burst":    test_sub_evq_burst();
      "sub_element_ends": test_sub_element_ends();
      "sub_counter_clear": test_sub_counter_clear();
      "mix_random":       test_mix_random();
      "cov_axil_errors":  test_cov_axil_errors();
      "cov_pub_readback": test_cov_pub_readback();
      "regs_map":         test_regs_map();
      "regs_wo_read":     test_regs_wo_read();
      "regs_clear_event": test_regs_clear_event();
      "gate_smoke":       test_gate_smoke();
      default:            $fatal(1, "no test named %s", name);
    endcase
  endtask

  initial begin
    int unsigned seed;
    seed = $urandom();
    rng  = new(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "rx_smoke";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = "build/tb";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4_000_000;
    $display("test %s, seed %0d, output in %s", test_name, seed, out_dir);

    start_clocks();
    build_env();
    power_on_reset();
    run_test(test_name);
    finish_test();
  end

endmodule
