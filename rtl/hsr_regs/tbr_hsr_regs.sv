// =============================================================================
// tbr_hsr_regs.sv : HSR node AXI4-Lite registers and cfg bus
// =============================================================================

module tbr_hsr_regs
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_tx_pkg::stamp_t;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic                     i_axil_awvalid,
    output logic                     o_axil_awready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                     i_axil_wvalid,
    output logic                     o_axil_wready,
    input  logic [  AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] i_axil_wstrb,
    output logic                     o_axil_bvalid,
    input  logic                     i_axil_bready,
    output logic [              1:0] o_axil_bresp,
    input  logic                     i_axil_arvalid,
    output logic                     o_axil_arready,
    input  logic [  AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                     o_axil_rvalid,
    input  logic                     i_axil_rready,
    output logic [  AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [              1:0] o_axil_rresp,

    // configuration bus of windows 1 and 2
    output cfg_req_t o_clk_cfg,
    input  cfg_rsp_t i_clk_cfg,
    output cfg_req_t o_dd_cfg,
    input  cfg_rsp_t i_dd_cfg,

    // settings
    output hsr_cfg_t                              o_cfg,
    output logic     [          PORT_N-1:0][15:0] o_rx_phy_delay_ns,
    output logic     [          PORT_N-1:0][15:0] o_tx_phy_delay_ns,
    output logic     [HOST_RING_FILL_W-1:0]       o_headroom,

    // status
    input ptp_time_t                                   i_ptp_time,
    input logic             [PORT_N-1:0]               i_up,
    input logic             [PORT_N-1:0][FWD_ADDR_W:0] i_fwd_fill,
    input hsr_host_status_t                            i_host_status,

    // egress stamp FIFOs
    output logic   [PORT_N-1:0] o_stamp_pop,
    input  logic   [PORT_N-1:0] i_stamp_valid,
    input  logic   [PORT_N-1:0] i_stamp_lost,
    input  stamp_t [PORT_N-1:0] i_stamp,
    input  logic   [PORT_N-1:0] i_stamp_not_empty,

    // count events
    input hsr_parse_count_t [PORT_N-1:0] i_parse_count,
    input hsr_dd_count_t    [PORT_N-1:0] i_dd_count,
    input hsr_fwd_count_t   [PORT_N-1:0] i_fwd_count,
    input hsr_tx_count_t    [PORT_N-1:0] i_tx_count,
    input hsr_rx_count_t    [PORT_N-1:0] i_rx_count,
    input hsr_htx_count_t                i_htx_count,

    output logic o_irq
);

  // windows 0 (this unit), 1 (tbr_clk) and 2 (tbr_hsr_dd)
  localparam int unsigned WIN_N = 3;

  logic                      loc_valid;
  logic                      loc_write;
  logic     [CFG_ADDR_W-1:0] loc_addr;
  logic     [          31:0] loc_wdata;
  logic     [          31:0] loc_rdata;
  logic                      loc_err;
  cfg_req_t [     WIN_N-1:1] cfg_req;
  cfg_rsp_t [     WIN_N-1:1] cfg_rsp;

  // ===========================================================================
  // AXI4-Lite and configuration bus
  // ===========================================================================

  tbr_regs_axil #(
      .WIN_N(WIN_N)
  ) u_axil (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_awvalid  (i_axil_awvalid),
      .o_awready  (o_axil_awready),
      .i_awaddr   (i_axil_awaddr),
      .i_wvalid   (i_axil_wvalid),
      .o_wready   (o_axil_wready),
      .i_wdata    (i_axil_wdata),
      .i_wstrb    (i_axil_wstrb),
      .o_bvalid   (o_axil_bvalid),
      .i_bready   (i_axil_bready),
      .o_bresp    (o_axil_bresp),
      .i_arvalid  (i_axil_arvalid),
      .o_arready  (o_axil_arready),
      .i_araddr   (i_axil_araddr),
      .o_rvalid   (o_axil_rvalid),
      .i_rready   (i_axil_rready),
      .o_rdata    (o_axil_rdata),
      .o_rresp    (o_axil_rresp),
      .o_loc_valid(loc_valid),
      .o_loc_write(loc_write),
      .o_loc_addr (loc_addr),
      .o_loc_wdata(loc_wdata),
      .i_loc_rdata(loc_rdata),
      .i_loc_err  (loc_err),
      .o_cfg      (cfg_req),
      .i_cfg      (cfg_rsp)
  );

  assign o_clk_cfg             = cfg_req[HSR_UNIT_CLK];
  assign o_dd_cfg              = cfg_req[HSR_UNIT_DD];
  assign cfg_rsp[HSR_UNIT_CLK] = i_clk_cfg;
  assign cfg_rsp[HSR_UNIT_DD]  = i_dd_cfg;

  // ===========================================================================
  // Window 0
  // ===========================================================================

  tbr_hsr_regs_file u_file (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_loc_valid      (loc_valid),
      .i_loc_write      (loc_write),
      .i_loc_addr       (loc_addr),
      .i_loc_wdata      (loc_wdata),
      .o_loc_rdata      (loc_rdata),
      .o_loc_err        (loc_err),
      .o_cfg            (o_cfg),
      .o_rx_phy_delay_ns(o_rx_phy_delay_ns),
      .o_tx_phy_delay_ns(o_tx_phy_delay_ns),
      .o_headroom       (o_headroom),
      .i_up             (i_up),
      .i_fwd_fill       (i_fwd_fill),
      .i_host_status    (i_host_status),
      .o_stamp_pop      (o_stamp_pop),
      .i_stamp_valid    (i_stamp_valid),
      .i_stamp_lost     (i_stamp_lost),
      .i_stamp          (i_stamp),
      .i_stamp_not_empty(i_stamp_not_empty),
      .i_parse_count    (i_parse_count),
      .i_dd_count       (i_dd_count),
      .i_fwd_count      (i_fwd_count),
      .i_tx_count       (i_tx_count),
      .i_rx_count       (i_rx_count),
      .i_htx_count      (i_htx_count),
      .o_irq            (o_irq)
  );

  // the time base is read through window 1
  logic unused_time;
  assign unused_time = ^i_ptp_time;

endmodule
