// =============================================================================
// tbr_gmii_rx.sv : GMII receive port
// =============================================================================

module tbr_gmii_rx
  import tbr_pkg::*;
  import tbr_gmii_rx_pkg::*;
#(
    parameter logic [3:0] LAN_ID = LAN_ID_A,

    // A start word leaves more than SOF_SPACING cycles after the previous
    // header. The default lets the classification of that header out before
    // the next frame starts.
    parameter int unsigned SOF_SPACING = CLS_LAT_MAX
) (
    // rx domain
    input logic       i_rx_clk,
    input logic       i_rx_rst_n,
    input logic [7:0] i_rxd,
    input logic       i_rx_dv,
    input logic       i_rx_er,

    // core domain
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  ptp_time_t                   i_ptp_time,
    input  logic      [PHY_DELAY_W-1:0] i_phy_delay_ns,
    output rx_word_t                    o_word,
    output rx_hdr_t                     o_hdr,
    output rx_end_t                     o_end
);

  logic       wr_valid;
  fifo_word_t wr_data;
  logic       wr_ready;
  logic       wr_flush;
  logic       rd_valid;
  fifo_word_t rd_data;
  logic       rd_ready;
  logic       rd_flush;
  logic       sfd_toggle;
  logic       stamp_busy;
  logic       stamp_tag;
  tstamp_t    stamp;

  // ===========================================================================
  // Receive side
  // ===========================================================================

  tbr_gmii_rx_mac u_mac (
      .i_clk       (i_rx_clk),
      .i_rst_n     (i_rx_rst_n),
      .i_rxd       (i_rxd),
      .i_rx_dv     (i_rx_dv),
      .i_rx_er     (i_rx_er),
      .o_wr_valid  (wr_valid),
      .o_wr_data   (wr_data),
      .i_wr_ready  (wr_ready),
      .i_wr_flush  (wr_flush),
      .o_sfd_toggle(sfd_toggle)
  );

  // ===========================================================================
  // Crossing
  // ===========================================================================

  tbr_async_fifo #(
      .WIDTH (FIFO_W),
      .DEPTH (FIFO_DEPTH),
      .STAGES(SYNC_STAGES)
  ) u_fifo (
      .i_wr_clk  (i_rx_clk),
      .i_wr_rst_n(i_rx_rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_data (wr_data),
      .o_wr_ready(wr_ready),
      .o_wr_flush(wr_flush),
      .i_rd_clk  (i_clk),
      .i_rd_rst_n(i_rst_n),
      .o_rd_valid(rd_valid),
      .o_rd_data (rd_data),
      .i_rd_ready(rd_ready),
      .o_rd_flush(rd_flush)
  );

  // ===========================================================================
  // Core side
  // ===========================================================================

  tbr_gmii_rx_stamp u_stamp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_sfd_toggle  (sfd_toggle),
      .i_ptp_time    (i_ptp_time),
      .i_phy_delay_ns(i_phy_delay_ns),
      .i_tag         (stamp_tag),
      .o_stamp       (stamp),
      .o_busy        (stamp_busy)
  );

  tbr_gmii_rx_core #(
      .LAN_ID     (LAN_ID),
      .SOF_SPACING(SOF_SPACING)
  ) u_core (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_valid  (rd_valid),
      .i_rd_data   (rd_data),
      .o_rd_ready  (rd_ready),
      .i_rd_flush  (rd_flush),
      .i_stamp_busy(stamp_busy),
      .o_stamp_tag (stamp_tag),
      .i_stamp     (stamp),
      .o_word      (o_word),
      .o_hdr       (o_hdr),
      .o_end       (o_end)
  );

endmodule
