// =============================================================================
// tbr_prp.sv : PRP network engine top level
// =============================================================================

module tbr_prp
  import tbr_pkg::*;
(
  // core clock domain
  input  logic                               i_clk,
  input  logic                               i_rst_n,

  // GMII receive, LAN A
  input  logic                               i_gmii_rx_clk_a,
  input  logic                               i_gmii_rx_rst_n_a,
  input  logic [7:0]                         i_gmii_rxd_a,
  input  logic                               i_gmii_rx_dv_a,
  input  logic                               i_gmii_rx_er_a,

  // GMII receive, LAN B
  input  logic                               i_gmii_rx_clk_b,
  input  logic                               i_gmii_rx_rst_n_b,
  input  logic [7:0]                         i_gmii_rxd_b,
  input  logic                               i_gmii_rx_dv_b,
  input  logic                               i_gmii_rx_er_b,

  // GMII transmit, LAN A
  input  logic                               i_gmii_tx_clk_a,
  input  logic                               i_gmii_tx_rst_n_a,
  output logic [7:0]                         o_gmii_txd_a,
  output logic                               o_gmii_tx_en_a,
  output logic                               o_gmii_tx_er_a,

  // GMII transmit, LAN B
  input  logic                               i_gmii_tx_clk_b,
  input  logic                               i_gmii_tx_rst_n_b,
  output logic [7:0]                         o_gmii_txd_b,
  output logic                               o_gmii_tx_en_b,
  output logic                               o_gmii_tx_er_b,

  // AXI4-Lite slave
  input  logic                               i_axil_awvalid,
  output logic                               o_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]             i_axil_awaddr,
  input  logic                               i_axil_wvalid,
  output logic                               o_axil_wready,
  input  logic [AXIL_DATA_W-1:0]             i_axil_wdata,
  input  logic [AXIL_DATA_W/8-1:0]           i_axil_wstrb,
  output logic                               o_axil_bvalid,
  input  logic                               i_axil_bready,
  output logic [1:0]                         o_axil_bresp,
  input  logic                               i_axil_arvalid,
  output logic                               o_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]             i_axil_araddr,
  output logic                               o_axil_rvalid,
  input  logic                               i_axil_rready,
  output logic [AXIL_DATA_W-1:0]             o_axil_rdata,
  output logic [1:0]                         o_axil_rresp,

  // AXI4-Stream TX, host to block
  input  logic                               i_axis_tx_tvalid,
  output logic                               o_axis_tx_tready,
  input  logic [AXIS_DATA_W-1:0]             i_axis_tx_tdata,
  input  logic [AXIS_KEEP_W-1:0]             i_axis_tx_tkeep,
  input  logic                               i_axis_tx_tlast,
  input  logic [AXIS_USER_W-1:0]             i_axis_tx_tuser,

  // AXI4-Stream RX, block to host
  output logic                               o_axis_rx_tvalid,
  input  logic                               i_axis_rx_tready,
  output logic [AXIS_DATA_W-1:0]             o_axis_rx_tdata,
  output logic [AXIS_KEEP_W-1:0]             o_axis_rx_tkeep,
  output logic                               o_axis_rx_tlast,

  // trip inputs, asynchronous
  input  logic [TRIP_N-1:0]                  i_trip,

  // protection outputs
  output logic [SUB_N-1:0][MEMBER_N-1:0]     o_sub_data,
  output logic [SUB_N-1:0][QUALITY_W-1:0]    o_sub_quality,

  output logic                               o_irq
);

  // ===========================================================================
  // Internal buses
  // ===========================================================================

  cfg_req_t    [UNIT_N-1:1] cfg_req;
  cfg_rsp_t    [UNIT_N-1:1] cfg_rsp;

  ptp_time_t                ptp_time;
  mono_time_t               mono_time;
  logic                     tick_us;
  logic                     tick_ms;

  rx_word_t    [PORT_N-1:0] rx_word;
  rx_hdr_t     [PORT_N-1:0] rx_hdr;
  rx_end_t     [PORT_N-1:0] rx_end;
  cls_result_t [PORT_N-1:0] cls_result;
  dd_req_t     [PORT_N-1:0] ring_dd_req;
  dd_req_t     [PORT_N-1:0] dd_req;
  dd_verdict_t [PORT_N-1:0] dd_verdict;
  logic        [PORT_N-1:0][15:0] rx_phy_delay_ns;

  logic                     dispatch_valid;
  logic                     dispatch_ready;
  dispatch_t                dispatch;
  cancel_t                  cancel;

  logic        [IRQ_N-1:0]  irq_src;

  // ===========================================================================
  // Time
  // ===========================================================================

  tbr_clk u_clk (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (cfg_req[UNIT_CLK]),
    .o_cfg       (cfg_rsp[UNIT_CLK]),
    .o_ptp_time  (ptp_time),
    .o_mono_time (mono_time),
    .o_tick_us   (tick_us),
    .o_tick_ms   (tick_ms)
  );

  // ===========================================================================
  // Receive ports
  // ===========================================================================

  tbr_gmii_rx #(
    .LAN_ID (LAN_ID_A)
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
    .LAN_ID (LAN_ID_B)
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

  // ===========================================================================
  // Classification and duplicate discard
  // ===========================================================================

  tbr_classify u_classify (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_cfg    (cfg_req[UNIT_CLASSIFY]),
    .o_cfg    (cfg_rsp[UNIT_CLASSIFY]),
    .i_hdr    (rx_hdr),
    .o_result (cls_result)
  );

  tbr_dd_tag u_dd_tag (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_hdr   (rx_hdr),
    .i_req   (ring_dd_req),
    .o_req   (dd_req)
  );

  tbr_dd u_dd (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_cfg     (cfg_req[UNIT_DD]),
    .o_cfg     (cfg_rsp[UNIT_DD]),
    .i_tick_ms (tick_ms),
    .i_req     (dd_req),
    .o_verdict (dd_verdict)
  );

  // ===========================================================================
  // Subscription supervision
  // ===========================================================================

  tbr_gsub u_gsub (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cfg_req[UNIT_GSUB]),
    .o_cfg         (cfg_rsp[UNIT_GSUB]),
    .i_rx_word     (rx_word),
    .i_rx_end      (rx_end),
    .i_cls         (cls_result),
    .i_verdict     (dd_verdict),
    .i_ptp_time    (ptp_time),
    .i_mono_time   (mono_time),
    .i_tick_us     (tick_us),
    .o_sub_data    (o_sub_data),
    .o_sub_quality (o_sub_quality),
    .o_irq         (irq_src[IRQ_SUB])
  );

  // ===========================================================================
  // Publication and transmit
  // ===========================================================================

  tbr_gpub u_gpub (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_cfg            (cfg_req[UNIT_GPUB]),
    .o_cfg            (cfg_rsp[UNIT_GPUB]),
    .i_trip           (i_trip),
    .i_ptp_time       (ptp_time),
    .i_mono_time      (mono_time),
    .o_dispatch_valid (dispatch_valid),
    .i_dispatch_ready (dispatch_ready),
    .o_dispatch       (dispatch),
    .o_cancel         (cancel)
  );

  tbr_tx u_tx (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_cfg             (cfg_req[UNIT_TX]),
    .o_cfg             (cfg_rsp[UNIT_TX]),
    .i_ptp_time        (ptp_time),
    .i_dispatch_valid  (dispatch_valid),
    .o_dispatch_ready  (dispatch_ready),
    .i_dispatch        (dispatch),
    .i_cancel          (cancel),
    .i_axis_tvalid     (i_axis_tx_tvalid),
    .o_axis_tready     (o_axis_tx_tready),
    .i_axis_tdata      (i_axis_tx_tdata),
    .i_axis_tkeep      (i_axis_tx_tkeep),
    .i_axis_tlast      (i_axis_tx_tlast),
    .i_axis_tuser      (i_axis_tx_tuser),
    .i_gmii_tx_clk_a   (i_gmii_tx_clk_a),
    .i_gmii_tx_rst_n_a (i_gmii_tx_rst_n_a),
    .o_gmii_txd_a      (o_gmii_txd_a),
    .o_gmii_tx_en_a    (o_gmii_tx_en_a),
    .o_gmii_tx_er_a    (o_gmii_tx_er_a),
    .i_gmii_tx_clk_b   (i_gmii_tx_clk_b),
    .i_gmii_tx_rst_n_b (i_gmii_tx_rst_n_b),
    .o_gmii_txd_b      (o_gmii_txd_b),
    .o_gmii_tx_en_b    (o_gmii_tx_en_b),
    .o_gmii_tx_er_b    (o_gmii_tx_er_b),
    .o_irq             (irq_src[IRQ_TX])
  );

  // ===========================================================================
  // Registers and host receive buffer
  // ===========================================================================

  tbr_regs u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_axil_awvalid   (i_axil_awvalid),
    .o_axil_awready   (o_axil_awready),
    .i_axil_awaddr    (i_axil_awaddr),
    .i_axil_wvalid    (i_axil_wvalid),
    .o_axil_wready    (o_axil_wready),
    .i_axil_wdata     (i_axil_wdata),
    .i_axil_wstrb     (i_axil_wstrb),
    .o_axil_bvalid    (o_axil_bvalid),
    .i_axil_bready    (i_axil_bready),
    .o_axil_bresp     (o_axil_bresp),
    .i_axil_arvalid   (i_axil_arvalid),
    .o_axil_arready   (o_axil_arready),
    .i_axil_araddr    (i_axil_araddr),
    .o_axil_rvalid    (o_axil_rvalid),
    .i_axil_rready    (i_axil_rready),
    .o_axil_rdata     (o_axil_rdata),
    .o_axil_rresp     (o_axil_rresp),
    .o_axis_tvalid    (o_axis_rx_tvalid),
    .i_axis_tready    (i_axis_rx_tready),
    .o_axis_tdata     (o_axis_rx_tdata),
    .o_axis_tkeep     (o_axis_rx_tkeep),
    .o_axis_tlast     (o_axis_rx_tlast),
    .o_cfg            (cfg_req),
    .i_cfg            (cfg_rsp),
    .i_rx_word        (rx_word),
    .i_rx_end         (rx_end),
    .i_cls            (cls_result),
    .o_dd_req         (ring_dd_req),
    .i_verdict        (dd_verdict),
    .o_phy_delay_ns   (rx_phy_delay_ns),
    .i_irq            (irq_src),
    .o_irq            (o_irq)
  );

endmodule
