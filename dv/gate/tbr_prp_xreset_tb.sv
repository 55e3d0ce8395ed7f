// =============================================================================
// tbr_prp_xreset_tb.sv : control outputs known after reset from X
// =============================================================================

module tbr_prp_xreset_tb;

  timeunit 1ns; timeprecision 1fs;

  import tbr_pkg::*;

  // ===========================================================================
  // Clocks
  // ===========================================================================

  localparam real CORE_HALF_NS = 0.869565;
  localparam real GMII_HALF_NS = 4.0;

  // core cycles checked once every reset has ended
  localparam int CHECK_CYCLES = 400;

  logic core_clk = 1'b0;
  logic rx_clk_a = 1'b0;
  logic rx_clk_b = 1'b0;
  logic tx_clk_a = 1'b0;
  logic tx_clk_b = 1'b0;

  // The GMII clocks start at unrelated phases, and +gmii_start_ns delays
  // them all, as a PHY clock that starts late.
  real  gmii_start_ns;

  initial begin
    if (!$value$plusargs("gmii_start_ns=%f", gmii_start_ns)) gmii_start_ns = 0.0;
    fork
      forever #(CORE_HALF_NS) core_clk = ~core_clk;
      begin
        #(gmii_start_ns + 1.3);
        forever #(GMII_HALF_NS) rx_clk_a = ~rx_clk_a;
      end
      begin
        #(gmii_start_ns + 2.9);
        forever #(GMII_HALF_NS * 1.0001) rx_clk_b = ~rx_clk_b;
      end
      begin
        #(gmii_start_ns + 0.7);
        forever #(GMII_HALF_NS * 0.9999) tx_clk_a = ~tx_clk_a;
      end
      begin
        #(gmii_start_ns + 3.7);
        forever #(GMII_HALF_NS) tx_clk_b = ~tx_clk_b;
      end
    join_none
  end

  // ===========================================================================
  // DUT with idle inputs
  // ===========================================================================

  logic                                  core_rst_n = 1'b0;
  logic                                  rx_rst_n_a = 1'b0;
  logic                                  rx_rst_n_b = 1'b0;
  logic                                  tx_rst_n_a = 1'b0;
  logic                                  tx_rst_n_b = 1'b0;

  logic [            7:0]                txd_a;
  logic                                  tx_en_a;
  logic                                  tx_er_a;
  logic [            7:0]                txd_b;
  logic                                  tx_en_b;
  logic                                  tx_er_b;
  logic                                  awready;
  logic                                  wready;
  logic                                  bvalid;
  logic [            1:0]                bresp;
  logic                                  arready;
  logic                                  rvalid;
  logic [AXIL_DATA_W-1:0]                rdata;
  logic [            1:0]                rresp;
  logic                                  tx_tready;
  logic                                  rx_tvalid;
  logic [AXIS_DATA_W-1:0]                rx_tdata;
  logic [AXIS_KEEP_W-1:0]                rx_tkeep;
  logic                                  rx_tlast;
  logic [      SUB_N-1:0][ MEMBER_N-1:0] sub_data;
  logic [      SUB_N-1:0][QUALITY_W-1:0] sub_quality;
  logic                                  irq;

  tbr_prp dut (
      .i_clk            (core_clk),
      .i_rst_n          (core_rst_n),
      .i_gmii_rx_clk_a  (rx_clk_a),
      .i_gmii_rx_rst_n_a(rx_rst_n_a),
      .i_gmii_rxd_a     (8'h00),
      .i_gmii_rx_dv_a   (1'b0),
      .i_gmii_rx_er_a   (1'b0),
      .i_gmii_rx_clk_b  (rx_clk_b),
      .i_gmii_rx_rst_n_b(rx_rst_n_b),
      .i_gmii_rxd_b     (8'h00),
      .i_gmii_rx_dv_b   (1'b0),
      .i_gmii_rx_er_b   (1'b0),
      .i_gmii_tx_clk_a  (tx_clk_a),
      .i_gmii_tx_rst_n_a(tx_rst_n_a),
      .o_gmii_txd_a     (txd_a),
      .o_gmii_tx_en_a   (tx_en_a),
      .o_gmii_tx_er_a   (tx_er_a),
      .i_gmii_tx_clk_b  (tx_clk_b),
      .i_gmii_tx_rst_n_b(tx_rst_n_b),
      .o_gmii_txd_b     (txd_b),
      .o_gmii_tx_en_b   (tx_en_b),
      .o_gmii_tx_er_b   (tx_er_b),
      .i_axil_awvalid   (1'b0),
      .o_axil_awready   (awready),
      .i_axil_awaddr    ('0),
      .i_axil_wvalid    (1'b0),
      .o_axil_wready    (wready),
      .i_axil_wdata     ('0),
      .i_axil_wstrb     ('0),
      .o_axil_bvalid    (bvalid),
      .i_axil_bready    (1'b1),
      .o_axil_bresp     (bresp),
      .i_axil_arvalid   (1'b0),
      .o_axil_arready   (arready),
      .i_axil_araddr    ('0),
      .o_axil_rvalid    (rvalid),
      .i_axil_rready    (1'b1),
      .o_axil_rdata     (rdata),
      .o_axil_rresp     (rresp),
      .i_axis_tx_tvalid (1'b0),
      .o_axis_tx_tready (tx_tready),
      .i_axis_tx_tdata  ('0),
      .i_axis_tx_tkeep  ('0),
      .i_axis_tx_tlast  (1'b0),
      .i_axis_tx_tuser  ('0),
      .o_axis_rx_tvalid (rx_tvalid),
      .i_axis_rx_tready (1'b1),
      .o_axis_rx_tdata  (rx_tdata),
      .o_axis_rx_tkeep  (rx_tkeep),
      .o_axis_rx_tlast  (rx_tlast),
      .i_trip           ('0),
      .o_sub_data       (sub_data),
      .o_sub_quality    (sub_quality),
      .o_irq            (irq)
  );

  // ===========================================================================
  // Resets
  // ===========================================================================

  // Every reset is held for the given number of edges of its own clock (the
  // specification allows one) and released on an edge of that clock. The
  // core and GMII counts can be set apart.
  int       reset_cycles;
  int       core_cycles;
  int       gmii_cycles;
  bit       free_order;
  bit [3:0] gmii_ticked = '0;

  // ===========================================================================
  // Checks
  // ===========================================================================

  int errors;
  int checks;
  bit reported[string];

  function automatic void expect_known(string port, bit is_known);
    checks++;
    if (!is_known && !reported.exists(port)) begin
      reported[port] = 1'b1;
      errors++;
      $display("ERROR: %0.3f ns: control output %s is unknown", $realtime, port);
    end
  endfunction

  // sampled mid-cycle, away from the edges of the core clock
  task automatic check_core_outputs();
    expect_known("o_axil_awready", !$isunknown(awready));
    expect_known("o_axil_wready", !$isunknown(wready));
    expect_known("o_axil_bvalid", !$isunknown(bvalid));
    expect_known("o_axil_bresp", !$isunknown(bresp));
    expect_known("o_axil_arready", !$isunknown(arready));
    expect_known("o_axil_rvalid", !$isunknown(rvalid));
    expect_known("o_axil_rresp", !$isunknown(rresp));
    expect_known("o_axis_tx_tready", !$isunknown(tx_tready));
    expect_known("o_axis_rx_tvalid", !$isunknown(rx_tvalid));
    expect_known("o_irq", !$isunknown(irq));
    expect_known("o_sub_quality", !$isunknown(sub_quality));
  endtask

  task automatic check_tx_outputs();
    expect_known("o_gmii_tx_en_a", !$isunknown(tx_en_a));
    expect_known("o_gmii_tx_er_a", !$isunknown(tx_er_a));
    expect_known("o_gmii_tx_en_b", !$isunknown(tx_en_b));
    expect_known("o_gmii_tx_er_b", !$isunknown(tx_er_b));
  endtask

  // data outputs are qualified by a control output, so an unknown one is
  // only counted
  function automatic int unknown_bits(logic [4095:0] value);
    int count;
    count = 0;
    foreach (value[index]) count += $isunknown(value[index]);
    return count;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    if (!$value$plusargs("core_reset_cycles=%d", core_cycles)) core_cycles = reset_cycles;
    if (!$value$plusargs("gmii_reset_cycles=%d", gmii_cycles)) gmii_cycles = reset_cycles;
    free_order = $test$plusargs("free_order");
    $display("all resets held from an unknown state: core %0d, GMII %0d edges of their own clocks",
             core_cycles, gmii_cycles);
    if (gmii_start_ns > 0.0) $display("GMII clocks start after %0.1f ns", gmii_start_ns);

    // The power-up order releases the core only after every GMII clock has
    // ticked under its own reset; +free_order drops that wait.
    fork
      begin
        repeat (core_cycles) @(posedge core_clk);
        if (!free_order && (gmii_ticked != '1)) begin
          wait (gmii_ticked == '1);
          @(posedge core_clk);
        end
        core_rst_n <= 1'b1;
      end
      begin
        @(posedge rx_clk_a) gmii_ticked[0] = 1'b1;
        repeat (gmii_cycles - 1) @(posedge rx_clk_a);
        rx_rst_n_a <= 1'b1;
      end
      begin
        @(posedge rx_clk_b) gmii_ticked[1] = 1'b1;
        repeat (gmii_cycles - 1) @(posedge rx_clk_b);
        rx_rst_n_b <= 1'b1;
      end
      begin
        @(posedge tx_clk_a) gmii_ticked[2] = 1'b1;
        repeat (gmii_cycles - 1) @(posedge tx_clk_a);
        tx_rst_n_a <= 1'b1;
      end
      begin
        @(posedge tx_clk_b) gmii_ticked[3] = 1'b1;
        repeat (gmii_cycles - 1) @(posedge tx_clk_b);
        tx_rst_n_b <= 1'b1;
      end
    join
    $display("%0.3f ns: every reset has ended", $realtime);

    // the first core edge after the last release, then every mid-cycle
    @(posedge core_clk);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge core_clk);
      check_core_outputs();
      if (cycle % 4 == 0) check_tx_outputs();
    end

    $display("unknown bits of data outputs at the end: txd %0d, rdata %0d, rx tdata %0d",
             unknown_bits(4096'({txd_a, txd_b})), unknown_bits(4096'(rdata)), unknown_bits(
             4096'({rx_tdata, rx_tkeep, rx_tlast})));
    $display("unknown bits of o_sub_data at the end: %0d of %0d", unknown_bits(4096'(sub_data)),
             SUB_N * MEMBER_N);
    if (errors == 0 && checks > 0) $display("RESULT: PASS checks=%0d", checks);
    else $error("RESULT: FAIL errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
