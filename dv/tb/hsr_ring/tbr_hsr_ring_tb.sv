// =============================================================================
// tbr_hsr_ring_tb.sv : three HSR nodes joined in a ring
// =============================================================================

module tbr_hsr_ring_tb;

  import tbr_pkg::AXI_RESP_OKAY;
  import tbr_tb_pkg::*;

  timeunit 1ns; timeprecision 1fs;

  // ===========================================================================
  // Ring shape
  // ===========================================================================

  // Port B of node n is joined to port A of node n+1. Link direction 2n
  // carries node n port B to node n+1 port A, direction 2n+1 carries node
  // n+1 port A to node n port B. The clock of a direction is the sender's
  // transmit clock and the receiver's receive clock.
  localparam int NODES = 3;
  localparam int LINKS = 2 * NODES;

  function automatic int tx_a_link(int node);
    return 2 * ((node + NODES - 1) % NODES) + 1;
  endfunction

  function automatic int tx_b_link(int node);
    return 2 * node;
  endfunction

  function automatic int rx_a_link(int node);
    return 2 * ((node + NODES - 1) % NODES);
  endfunction

  function automatic int rx_b_link(int node);
    return 2 * node + 1;
  endfunction

  // node that sends on a link direction, and the port it sends from
  function automatic int link_sender(int link);
    return link % 2 == 0 ? link / 2 : (link / 2 + 1) % NODES;
  endfunction

  function automatic int link_receiver(int link);
    return link % 2 == 0 ? (link / 2 + 1) % NODES : link / 2;
  endfunction

  function automatic string link_name(int link);
    if (link % 2 == 0) return $sformatf("n%0db_to_n%0da", link_sender(link), link_receiver(link));
    return $sformatf("n%0da_to_n%0db", link_sender(link), link_receiver(link));
  endfunction

  // ===========================================================================
  // Clocks
  // ===========================================================================

  localparam real CORE_HALF_NS = 0.869565;
  localparam real GMII_HALF_NS = 4.0;

  logic core_clk   [NODES];
  logic link_clk   [LINKS];
  real  core_half  [NODES];
  real  core_phase [NODES];
  real  link_half  [LINKS];
  real  link_phase [LINKS];
  bit   link_hold  [LINKS];  // a held clock keeps its level
  bit   clocks_set;

  // every link clock within ±100 ppm and every core clock within ±20 ppm,
  // at random phases
  task automatic start_clocks();
    for (int node = 0; node < NODES; node++) begin
      core_clk[node]   = 1'b0;
      core_half[node]  = CORE_HALF_NS * (1.0 + real'(rng.range(-200, 200)) * 1.0e-7);
      core_phase[node] = rng.uniform() * 2.0 * CORE_HALF_NS;
    end
    for (int link = 0; link < LINKS; link++) begin
      link_clk[link]   = 1'b0;
      link_half[link]  = GMII_HALF_NS * (1.0 + real'(rng.range(-1000, 1000)) * 1.0e-7);
      link_phase[link] = rng.uniform() * 2.0 * GMII_HALF_NS;
      $display("link %s: half period %0.6f ns", link_name(link), link_half[link]);
    end
    clocks_set = 1;
  endtask

  for (genvar n = 0; n < NODES; n++) begin : g_core_clock
    initial begin
      wait (clocks_set);
      #(core_phase[n]);
      forever begin
        core_clk[n] = ~core_clk[n];
        #(core_half[n]);
      end
    end
  end

  for (genvar d = 0; d < LINKS; d++) begin : g_link_clock
    initial begin
      wait (clocks_set);
      #(link_phase[d]);
      forever begin
        if (!link_hold[d]) link_clk[d] = ~link_clk[d];
        #(link_half[d]);
      end
    end
  end

  // ===========================================================================
  // Links
  // ===========================================================================

  logic [7:0] txd      [LINKS];
  logic       tx_en    [LINKS];
  logic       tx_er    [LINKS];
  logic [7:0] rxd      [LINKS];
  logic       rx_dv    [LINKS];
  logic       rx_er    [LINKS];
  logic       tx_rst_n [LINKS];
  logic       rx_rst_n [LINKS];
  logic       core_rst_n[NODES];

  // A cut link carries nothing. A restored link carries again from the
  // first idle byte of its sender, so the receiver never sees half a burst.
  bit         link_cut    [LINKS];
  bit         link_restore[LINKS];
  // byte after the SFD of the next burst that the link flips, -1 for none
  int         corrupt_at  [LINKS];
  int         corrupted   [LINKS];

  // monitor state of each direction, read by the tests
  bit         in_burst    [LINKS];
  bit         after_sfd   [LINKS];
  int         burst_bytes [LINKS];

  // ===========================================================================
  // Nodes
  // ===========================================================================

  virtual tbr_axil_if axil_vif   [NODES];
  virtual tbr_axis_if host_rx_vif[NODES];
  virtual tbr_axis_if host_tx_vif[NODES];
  logic               irq        [NODES];
  int                 vifs_set;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    localparam int TX_A = 2 * ((n + NODES - 1) % NODES) + 1;
    localparam int TX_B = 2 * n;
    localparam int RX_A = 2 * ((n + NODES - 1) % NODES);
    localparam int RX_B = 2 * n + 1;

    tbr_axil_if axil_if (.clk(core_clk[n]));
    tbr_axis_if host_rx_if (.clk(core_clk[n]));
    tbr_axis_if host_tx_if (.clk(core_clk[n]));

    assign axil_if.rst_n    = core_rst_n[n];
    assign host_rx_if.rst_n = core_rst_n[n];
    assign host_tx_if.rst_n = core_rst_n[n];

    tbr_hsr u_node (
        .i_clk            (core_clk[n]),
        .i_rst_n          (core_rst_n[n]),
        .i_gmii_rx_clk_a  (link_clk[RX_A]),
        .i_gmii_rx_rst_n_a(rx_rst_n[RX_A]),
        .i_gmii_rxd_a     (rxd[RX_A]),
        .i_gmii_rx_dv_a   (rx_dv[RX_A]),
        .i_gmii_rx_er_a   (rx_er[RX_A]),
        .i_gmii_rx_clk_b  (link_clk[RX_B]),
        .i_gmii_rx_rst_n_b(rx_rst_n[RX_B]),
        .i_gmii_rxd_b     (rxd[RX_B]),
        .i_gmii_rx_dv_b   (rx_dv[RX_B]),
        .i_gmii_rx_er_b   (rx_er[RX_B]),
        .i_gmii_tx_clk_a  (link_clk[TX_A]),
        .i_gmii_tx_rst_n_a(tx_rst_n[TX_A]),
        .o_gmii_txd_a     (txd[TX_A]),
        .o_gmii_tx_en_a   (tx_en[TX_A]),
        .o_gmii_tx_er_a   (tx_er[TX_A]),
        .i_gmii_tx_clk_b  (link_clk[TX_B]),
        .i_gmii_tx_rst_n_b(tx_rst_n[TX_B]),
        .o_gmii_txd_b     (txd[TX_B]),
        .o_gmii_tx_en_b   (tx_en[TX_B]),
        .o_gmii_tx_er_b   (tx_er[TX_B]),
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
        .o_irq            (irq[n])
    );

    initial begin
      axil_vif[n]    = axil_if;
      host_rx_vif[n] = host_rx_if;
      host_tx_vif[n] = host_tx_if;
      vifs_set++;
    end
  end

  // ===========================================================================
  // Link directions: wire, monitor and capture
  // ===========================================================================

  for (genvar d = 0; d < LINKS; d++) begin : g_link
    bytes_t  raw;
    int      preamble;
    int      er_at;
    int      er_bytes;
    realtime t_en;
    realtime t_sfd;
    bit      flipped;

    // The sender's outputs settle after the rising edge; the link passes
    // them on at the falling edge, and the monitor samples them there.
    always @(negedge link_clk[d]) begin
      logic [7:0] data;
      realtime    edge_time;
      edge_time = $realtime - link_half[d];
      data      = txd[d];

      if (tx_en[d] === 1'b1) begin
        if (!in_burst[d]) begin
          in_burst[d]    = 1;
          after_sfd[d]   = 0;
          burst_bytes[d] = 0;
          raw.delete();
          preamble = 0;
          er_at    = -1;
          er_bytes = 0;
          t_en     = edge_time;
          flipped  = 0;
        end
        if (tx_er[d] === 1'b1) begin
          if (er_at < 0) er_at = raw.size();
          er_bytes++;
        end
        if (after_sfd[d]) begin
          raw.push_back(txd[d]);
          if (corrupt_at[d] == burst_bytes[d]) begin
            data           = data ^ 8'h01;
            corrupt_at[d]  = -1;
            corrupted[d]++;
            flipped = 1;
          end
          burst_bytes[d]++;
        end else if (txd[d] === 8'hD5 && preamble > 0) begin
          after_sfd[d] = 1;
          t_sfd        = edge_time;
        end else if (txd[d] === 8'h55) begin
          preamble++;
        end else begin
          fail($sformatf("link %s: byte %02x in the preamble", link_name(d), txd[d]));
        end
      end else begin
        if (tx_er[d] === 1'b1) fail($sformatf("link %s: TX_ER without TX_EN", link_name(d)));
        if (in_burst[d]) begin
          in_burst[d] = 0;
          link_burst(d, raw, preamble, after_sfd[d], er_at, er_bytes, t_en, t_sfd, edge_time,
                     flipped);
        end
        if (link_restore[d]) begin
          link_cut[d]     = 0;
          link_restore[d] = 0;
        end
      end

      if (link_cut[d]) begin
        rxd[d]   <= 8'h00;
        rx_dv[d] <= 1'b0;
        rx_er[d] <= 1'b0;
      end else begin
        rxd[d]   <= data;
        rx_dv[d] <= tx_en[d];
        rx_er[d] <= tx_er[d];
      end
    end
  end

  // ===========================================================================
  // Environment and tests
  // ===========================================================================

  string           test_name;
  string           out_dir;
  longint unsigned cycle;
  longint unsigned max_cycles;

  always @(posedge core_clk[0]) begin
    cycle++;
    if (max_cycles != 0 && cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d core cycles without the test ending", cycle);
    end
  end

  `include "tbr_hsr_tb_regs_map.svh"
  `include "tbr_hsr_ring_tb_env.svh"
  `include "tbr_hsr_ring_tb_tests.svh"

  task automatic run_test(string name);
    case (name)
      "hsr_ring3_closed": test_hsr_ring3_closed();
      "hsr_ring3_break":  test_hsr_ring3_break();
      "hsr_ring3_stomp_alien": test_hsr_ring3_stomp_alien();
      default:            $fatal(1, "no test named %s", name);
    endcase
  endtask

  initial begin
    int unsigned seed;
    seed = $urandom();
    rng  = new(seed);
    if (!$value$plusargs("test=%s", test_name)) test_name = "hsr_ring3_closed";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = "build/tb_hsr_ring";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3_000_000;
    $display("test %s, seed %0d, output in %s", test_name, seed, out_dir);
    start_clocks();
    wait (vifs_set == NODES);
    build_env();
    power_on_reset();
    configure_nodes();
    run_test(test_name);
    finish_test();
  end

endmodule
