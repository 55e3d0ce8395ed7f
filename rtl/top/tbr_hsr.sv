// =============================================================================
// tbr_hsr.sv : HSR ring node top level
// =============================================================================

module tbr_hsr
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_tx_pkg::stamp_t;
(
  // core clock domain
  input  logic                     i_clk,
  input  logic                     i_rst_n,

  // GMII receive, port A
  input  logic                     i_gmii_rx_clk_a,
  input  logic                     i_gmii_rx_rst_n_a,
  input  logic [7:0]               i_gmii_rxd_a,
  input  logic                     i_gmii_rx_dv_a,
  input  logic                     i_gmii_rx_er_a,

  // GMII receive, port B
  input  logic                     i_gmii_rx_clk_b,
  input  logic                     i_gmii_rx_rst_n_b,
  input  logic [7:0]               i_gmii_rxd_b,
  input  logic                     i_gmii_rx_dv_b,
  input  logic                     i_gmii_rx_er_b,

  // GMII transmit, port A
  input  logic                     i_gmii_tx_clk_a,
  input  logic                     i_gmii_tx_rst_n_a,
  output logic [7:0]               o_gmii_txd_a,
  output logic                     o_gmii_tx_en_a,
  output logic                     o_gmii_tx_er_a,

  // GMII transmit, port B
  input  logic                     i_gmii_tx_clk_b,
  input  logic                     i_gmii_tx_rst_n_b,
  output logic [7:0]               o_gmii_txd_b,
  output logic                     o_gmii_tx_en_b,
  output logic                     o_gmii_tx_er_b,

  // AXI4-Lite slave
  input  logic                     i_axil_awvalid,
  output logic                     o_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]   i_axil_awaddr,
  input  logic                     i_axil_wvalid,
  output logic                     o_axil_wready,
  input  logic [AXIL_DATA_W-1:0]   i_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
  output logic                     o_axil_bvalid,
  input  logic                     i_axil_bready,
  output logic [1:0]               o_axil_bresp,
  input  logic                     i_axil_arvalid,
  output logic                     o_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]   i_axil_araddr,
  output logic                     o_axil_rvalid,
  input  logic                     i_axil_rready,
  output logic [AXIL_DATA_W-1:0]   o_axil_rdata,
  output logic [1:0]               o_axil_rresp,

  // AXI4-Stream TX, host to node
  input  logic                     i_axis_tx_tvalid,
  output logic                     o_axis_tx_tready,
  input  logic [AXIS_DATA_W-1:0]   i_axis_tx_tdata,
  input  logic [AXIS_KEEP_W-1:0]   i_axis_tx_tkeep,
  input  logic                     i_axis_tx_tlast,
  input  logic [AXIS_USER_W-1:0]   i_axis_tx_tuser,

  // AXI4-Stream RX, node to host
  output logic                     o_axis_rx_tvalid,
  input  logic                     i_axis_rx_tready,
  output logic [AXIS_DATA_W-1:0]   o_axis_rx_tdata,
  output logic [AXIS_KEEP_W-1:0]   o_axis_rx_tkeep,
  output logic                     o_axis_rx_tlast,

  output logic                     o_irq
);

  // ===========================================================================
  // Internal buses
  // ===========================================================================

  cfg_req_t                                 clk_cfg_req;
  cfg_rsp_t                                 clk_cfg_rsp;
  cfg_req_t                                 dd_cfg_req;
  cfg_rsp_t                                 dd_cfg_rsp;
  hsr_cfg_t                                 cfg;

  ptp_time_t                                ptp_time;
  mono_time_t                               mono_time;
  logic                                     tick_us;
  logic                                     tick_ms;

  logic              [PORT_N-1:0][15:0]     rx_phy_delay_ns;
  logic              [PORT_N-1:0][15:0]     tx_phy_delay_ns;
  rx_word_t          [PORT_N-1:0]           rx_word;
  rx_hdr_t           [PORT_N-1:0]           rx_hdr;
  rx_end_t           [PORT_N-1:0]           rx_end;

  hsr_hdr_t          [PORT_N-1:0]           hdr;
  hsr_end_t          [PORT_N-1:0]           frame_end;
  hsr_fwd_verdict_t  [PORT_N-1:0]           fwd_verdict;
  hsr_end_req_t      [PORT_N-1:0]           end_req;
  hsr_host_verdict_t [PORT_N-1:0]           host_verdict;

  // forward paths, indexed by the ingress port
  logic              [PORT_N-1:0]           fwd_admitted;
  logic              [PORT_N-1:0]           fwd_end_valid;
  logic              [PORT_N-1:0]           fwd_end_forwarded;
  logic              [PORT_N-1:0]           fwd_queued;
  logic              [PORT_N-1:0]           fwd_valid;
  hsr_word_t         [PORT_N-1:0]           fwd_word;
  logic              [PORT_N-1:0]           fwd_ready;
  logic              [PORT_N-1:0][FWD_ADDR_W:0] fwd_fill;

  // local frames, indexed by the egress port
  logic              [PORT_N-1:0]           exp_queued;
  logic              [PORT_N-1:0]           exp_valid;
  hsr_word_t         [PORT_N-1:0]           exp_word;
  hsr_local_desc_t   [PORT_N-1:0]           exp_desc;
  logic              [PORT_N-1:0]           exp_ready;
  logic              [PORT_N-1:0]           nrm_queued;
  logic              [PORT_N-1:0]           nrm_valid;
  hsr_word_t         [PORT_N-1:0]           nrm_word;
  hsr_local_desc_t   [PORT_N-1:0]           nrm_desc;
  logic              [PORT_N-1:0]           nrm_ready;

  logic              [PORT_N-1:0]           port_up;
  logic              [PORT_N-1:0]           stamp_pop;
  logic              [PORT_N-1:0]           stamp_valid;
  logic              [PORT_N-1:0]           stamp_lost;
  stamp_t            [PORT_N-1:0]           stamp;
  logic              [PORT_N-1:0]           stamp_not_empty;

  hsr_host_status_t                         host_status;
  logic              [HOST_RING_FILL_W-1:0] headroom;

  hsr_parse_count_t  [PORT_N-1:0]           parse_count;
  hsr_dd_count_t     [PORT_N-1:0]           dd_count;
  hsr_fwd_count_t    [PORT_N-1:0]           fwd_count;
  hsr_tx_count_t     [PORT_N-1:0]           tx_count;
  hsr_rx_count_t     [PORT_N-1:0]           rx_count;
  hsr_htx_count_t                           htx_count;

  // ===========================================================================
  // Time
  // ===========================================================================

  tbr_clk u_clk (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (clk_cfg_req),
    .o_cfg       (clk_cfg_rsp),
    .o_ptp_time  (ptp_time),
    .o_mono_time (mono_time),
    .o_tick_us   (tick_us),
    .o_tick_ms   (tick_ms)
  );

  // the monotonic time and the microsecond tick serve no unit of the node
  logic unused_time;
  assign unused_time = ^{mono_time, tick_us};

  // ===========================================================================
  // Receive ports and parsers
  // ===========================================================================

  tbr_gmii_rx #(
    .LAN_ID      (LAN_ID_A),
    .SOF_SPACING (HSR_SOF_SPACING)
  ) u_gmii_rx_a (
    .i_rx_clk       (i_gmii_rx_clk_a),
    .i_rx_rst_n     (i_gmii_rx_rst_n_a),
    .i_rxd          (i_gmii_rxd_a),
    .i_rx_dv        (i_gmii_rx_dv_a),
    .i_rx_er        (i_gmii_rx_er_a),
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ptp_time     (ptp_time),
    .i_phy_delay_ns (rx_phy_delay_ns[PORT_A]),
    .o_word         (rx_word[PORT_A]),
    .o_hdr          (rx_hdr[PORT_A]),
    .o_end          (rx_end[PORT_A])
  );

  tbr_gmii_rx #(
    .LAN_ID      (LAN_ID_B),
    .SOF_SPACING (HSR_SOF_SPACING)
  ) u_gmii_rx_b (
    .i_rx_clk       (i_gmii_rx_clk_b),
    .i_rx_rst_n     (i_gmii_rx_rst_n_b),
    .i_rxd          (i_gmii_rxd_b),
    .i_rx_dv        (i_gmii_rx_dv_b),
    .i_rx_er        (i_gmii_rx_er_b),
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_ptp_time     (ptp_time),
    .i_phy_delay_ns (rx_phy_delay_ns[PORT_B]),
    .o_word         (rx_word[PORT_B]),
    .o_hdr          (rx_hdr[PORT_B]),
    .o_end          (rx_end[PORT_B])
  );

  for (genvar port = 0; port < PORT_N; port++) begin : g_parse
    tbr_hsr_parse #(
      .PORT (port)
    ) u_parse (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cfg   (cfg),
      .i_hdr   (rx_hdr[port]),
      .i_end   (rx_end[port]),
      .o_hdr   (hdr[port]),
      .o_end   (frame_end[port]),
      .o_count (parse_count[port])
    );
  end

  // ===========================================================================
  // Duplicate discard
  // ===========================================================================

  tbr_hsr_dd u_dd (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (dd_cfg_req),
    .o_cfg          (dd_cfg_rsp),
    .i_tick_ms      (tick_ms),
    .i_hdr          (hdr),
    .i_admitted     (fwd_admitted),
    .o_fwd_verdict  (fwd_verdict),
    .i_end_req      (end_req),
    .o_host_verdict (host_verdict),
    .o_count        (dd_count)
  );

  // ===========================================================================
  // Forward paths: port A to port B, and port B to port A
  // ===========================================================================

  for (genvar port = 0; port < PORT_N; port++) begin : g_fwd
    localparam int unsigned EGRESS = PORT_N - 1 - port;

    tbr_hsr_fwd u_fwd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (cfg.fwd_enable && cfg.port_enable[port]),
      .i_egress_up     (port_up[EGRESS]),
      .i_word          (rx_word[port]),
      .i_end           (rx_end[port]),
      .o_admitted      (fwd_admitted[port]),
      .i_verdict       (fwd_verdict[port]),
      .o_end_valid     (fwd_end_valid[port]),
      .o_end_forwarded (fwd_end_forwarded[port]),
      .o_queued        (fwd_queued[port]),
      .o_valid         (fwd_valid[port]),
      .o_word          (fwd_word[port]),
      .i_ready         (fwd_ready[port]),
      .o_fill          (fwd_fill[port]),
      .o_count         (fwd_count[port])
    );
  end

  // ===========================================================================
  // Transmit ports
  // ===========================================================================

  tbr_hsr_tx #(
    .PORT (PORT_A)
  ) u_tx_a (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_enable          (cfg.port_enable[PORT_A]),
    .i_net_id          (cfg.net_id),
    .i_ptp_time        (ptp_time),
    .i_phy_delay_ns    (tx_phy_delay_ns[PORT_A]),
    .i_fwd_queued      (fwd_queued[PORT_B]),
    .i_fwd_valid       (fwd_valid[PORT_B]),
    .i_fwd_word        (fwd_word[PORT_B]),
    .o_fwd_ready       (fwd_ready[PORT_B]),
    .i_exp_queued      (exp_queued[PORT_A]),
    .i_exp_valid       (exp_valid[PORT_A]),
    .i_exp_word        (exp_word[PORT_A]),
    .i_exp_desc        (exp_desc[PORT_A]),
    .o_exp_ready       (exp_ready[PORT_A]),
    .i_nrm_queued      (nrm_queued[PORT_A]),
    .i_nrm_valid       (nrm_valid[PORT_A]),
    .i_nrm_word        (nrm_word[PORT_A]),
    .i_nrm_desc        (nrm_desc[PORT_A]),
    .o_nrm_ready       (nrm_ready[PORT_A]),
    .o_up              (port_up[PORT_A]),
    .i_stamp_pop       (stamp_pop[PORT_A]),
    .o_stamp_valid     (stamp_valid[PORT_A]),
    .o_stamp_lost      (stamp_lost[PORT_A]),
    .o_stamp           (stamp[PORT_A]),
    .o_stamp_not_empty (stamp_not_empty[PORT_A]),
    .o_count           (tx_count[PORT_A]),
    .i_tx_clk          (i_gmii_tx_clk_a),
    .i_tx_rst_n        (i_gmii_tx_rst_n_a),
    .o_txd             (o_gmii_txd_a),
    .o_tx_en           (o_gmii_tx_en_a),
    .o_tx_er           (o_gmii_tx_er_a)
  );

  tbr_hsr_tx #(
    .PORT (PORT_B)
  ) u_tx_b (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_enable          (cfg.port_enable[PORT_B]),
    .i_net_id          (cfg.net_id),
    .i_ptp_time        (ptp_time),
    .i_phy_delay_ns    (tx_phy_delay_ns[PORT_B]),
    .i_fwd_queued      (fwd_queued[PORT_A]),
    .i_fwd_valid       (fwd_valid[PORT_A]),
    .i_fwd_word        (fwd_word[PORT_A]),
    .o_fwd_ready       (fwd_ready[PORT_A]),
    .i_exp_queued      (exp_queued[PORT_B]),
    .i_exp_valid       (exp_valid[PORT_B]),
    .i_exp_word        (exp_word[PORT_B]),
    .i_exp_desc        (exp_desc[PORT_B]),
    .o_exp_ready       (exp_ready[PORT_B]),
    .i_nrm_queued      (nrm_queued[PORT_B]),
    .i_nrm_valid       (nrm_valid[PORT_B]),
    .i_nrm_word        (nrm_word[PORT_B]),
    .i_nrm_desc        (nrm_desc[PORT_B]),
    .o_nrm_ready       (nrm_ready[PORT_B]),
    .o_up              (port_up[PORT_B]),
    .i_stamp_pop       (stamp_pop[PORT_B]),
    .o_stamp_valid     (stamp_valid[PORT_B]),
    .o_stamp_lost      (stamp_lost[PORT_B]),
    .o_stamp           (stamp[PORT_B]),
    .o_stamp_not_empty (stamp_not_empty[PORT_B]),
    .o_count           (tx_count[PORT_B]),
    .i_tx_clk          (i_gmii_tx_clk_b),
    .i_tx_rst_n        (i_gmii_tx_rst_n_b),
    .o_txd             (o_gmii_txd_b),
    .o_tx_en           (o_gmii_tx_en_b),
    .o_tx_er           (o_gmii_tx_er_b)
  );

  // ===========================================================================
  // Host transmit buffers and receive rings
  // ===========================================================================

  tbr_hsr_host u_host (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_axis_tx_tvalid(i_axis_tx_tvalid),
    .o_axis_tx_tready(o_axis_tx_tready),
    .i_axis_tx_tdata (i_axis_tx_tdata),
    .i_axis_tx_tkeep (i_axis_tx_tkeep),
    .i_axis_tx_tlast (i_axis_tx_tlast),
    .i_axis_tx_tuser (i_axis_tx_tuser),
    .o_axis_rx_tvalid(o_axis_rx_tvalid),
    .i_axis_rx_tready(i_axis_rx_tready),
    .o_axis_rx_tdata (o_axis_rx_tdata),
    .o_axis_rx_tkeep (o_axis_rx_tkeep),
    .o_axis_rx_tlast (o_axis_rx_tlast),
    .i_up            (port_up),
    .o_exp_queued    (exp_queued),
    .o_exp_valid     (exp_valid),
    .o_exp_word      (exp_word),
    .o_exp_desc      (exp_desc),
    .i_exp_ready     (exp_ready),
    .o_nrm_queued    (nrm_queued),
    .o_nrm_valid     (nrm_valid),
    .o_nrm_word      (nrm_word),
    .o_nrm_desc      (nrm_desc),
    .i_nrm_ready     (nrm_ready),
    .i_rx_word       (rx_word),
    .i_hdr           (hdr),
    .i_end           (frame_end),
    .i_fwd_forwarded (fwd_end_forwarded),
    .o_end_req       (end_req),
    .i_host_verdict  (host_verdict),
    .i_headroom      (headroom),
    .o_status        (host_status),
    .o_rx_count      (rx_count),
    .o_htx_count     (htx_count)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  tbr_hsr_regs u_regs (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_axil_awvalid    (i_axil_awvalid),
    .o_axil_awready    (o_axil_awready),
    .i_axil_awaddr     (i_axil_awaddr),
    .i_axil_wvalid     (i_axil_wvalid),
    .o_axil_wready     (o_axil_wready),
    .i_axil_wdata      (i_axil_wdata),
    .i_axil_wstrb      (i_axil_wstrb),
    .o_axil_bvalid     (o_axil_bvalid),
    .i_axil_bready     (i_axil_bready),
    .o_axil_bresp      (o_axil_bresp),
    .i_axil_arvalid    (i_axil_arvalid),
    .o_axil_arready    (o_axil_arready),
    .i_axil_araddr     (i_axil_araddr),
    .o_axil_rvalid     (o_axil_rvalid),
    .i_axil_rready     (i_axil_rready),
    .o_axil_rdata      (o_axil_rdata),
    .o_axil_rresp      (o_axil_rresp),
    .o_clk_cfg         (clk_cfg_req),
    .i_clk_cfg         (clk_cfg_rsp),
    .o_dd_cfg          (dd_cfg_req),
    .i_dd_cfg          (dd_cfg_rsp),
    .o_cfg             (cfg),
    .o_rx_phy_delay_ns (rx_phy_delay_ns),
    .o_tx_phy_delay_ns (tx_phy_delay_ns),
    .o_headroom        (headroom),
    .i_ptp_time        (ptp_time),
    .i_up              (port_up),
    .i_fwd_fill        (fwd_fill),
    .i_host_status     (host_status),
    .o_stamp_pop       (stamp_pop),
    .i_stamp_valid     (stamp_valid),
    .i_stamp_lost      (stamp_lost),
    .i_stamp           (stamp),
    .i_stamp_not_empty (stamp_not_empty),
    .i_parse_count     (parse_count),
    .i_dd_count        (dd_count),
    .i_fwd_count       (fwd_count),
    .i_tx_count        (tx_count),
    .i_rx_count        (rx_count),
    .i_htx_count       (htx_count),
    .o_irq             (o_irq)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the receive ports space header and end records as duplicate discard needs
  initial begin
    assert ((HSR_SOF_SPACING + 1 >= HSR_HDR_LAT) && (tbr_gmii_rx_pkg::END_SPACING >= HSR_END_LAT))
    else $error("tbr_hsr: receive record spacing below the duplicate-discard request spacing");
  end

  // requests of the last HSR_HDR_LAT and HSR_END_LAT cycles, newest in bit 0
  logic [PORT_N-1:0][HSR_HDR_LAT-1:0] sva_hdr_r;
  logic [PORT_N-1:0][HSR_HDR_LAT-1:0] sva_admit_r;
  logic [PORT_N-1:0][HSR_END_LAT-1:0] sva_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sva_hdr_r   <= '0;
      sva_admit_r <= '0;
      sva_end_r   <= '0;
    end else begin
      for (int port = 0; port < PORT_N; port++) begin
        sva_hdr_r[port]   <= {sva_hdr_r[port][HSR_HDR_LAT-2:0], hdr[port].valid};
        sva_admit_r[port] <= {sva_admit_r[port][HSR_HDR_LAT-2:0], fwd_admitted[port]};
        sva_end_r[port]   <= {sva_end_r[port][HSR_END_LAT-2:0], end_req[port].valid};
      end
    end
  end

  for (genvar port = 0; port < PORT_N; port++) begin : g_sva
    // every header record gets its forwarding verdict a fixed time later
    a_fwd_verdict_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_verdict[port].valid == sva_hdr_r[port][HSR_HDR_LAT-1]);

    // one frame-end request per end record, and its verdict a fixed time later
    a_end_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_end[port].valid |=> end_req[port].valid);

    a_host_verdict_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      host_verdict[port].valid == sva_end_r[port][HSR_END_LAT-1]);

    // only an admitted frame is forwarded
    a_no_forward_unadmitted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_verdict[port].valid && fwd_verdict[port].forward |-> sva_admit_r[port][HSR_HDR_LAT-1]);

    // the forward path reports every frame end together with the parser
    a_fwd_end_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_end_valid[port] == frame_end[port].valid);
  end
`endif

endmodule
