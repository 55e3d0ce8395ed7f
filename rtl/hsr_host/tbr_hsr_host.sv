// =============================================================================
// tbr_hsr_host.sv : HSR host transmit buffers and receive rings
// =============================================================================

module tbr_hsr_host
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
(
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,

  // AXI4-Stream TX, host to node
  input  logic                                    i_axis_tx_tvalid,
  output logic                                    o_axis_tx_tready,
  input  logic              [AXIS_DATA_W-1:0]     i_axis_tx_tdata,
  input  logic              [AXIS_KEEP_W-1:0]     i_axis_tx_tkeep,
  input  logic                                    i_axis_tx_tlast,
  input  logic              [AXIS_USER_W-1:0]     i_axis_tx_tuser,

  // AXI4-Stream RX, node to host
  output logic                                    o_axis_rx_tvalid,
  input  logic                                    i_axis_rx_tready,
  output logic              [AXIS_DATA_W-1:0]     o_axis_rx_tdata,
  output logic              [AXIS_KEEP_W-1:0]     o_axis_rx_tkeep,
  output logic                                    o_axis_rx_tlast,

  // local frames to the transmit ports, indexed by the egress port
  input  logic              [PORT_N-1:0]          i_up,
  output logic              [PORT_N-1:0]          o_exp_queued,
  output logic              [PORT_N-1:0]          o_exp_valid,
  output hsr_word_t         [PORT_N-1:0]          o_exp_word,
  output hsr_local_desc_t   [PORT_N-1:0]          o_exp_desc,
  input  logic              [PORT_N-1:0]          i_exp_ready,
  output logic              [PORT_N-1:0]          o_nrm_queued,
  output logic              [PORT_N-1:0]          o_nrm_valid,
  output hsr_word_t         [PORT_N-1:0]          o_nrm_word,
  output hsr_local_desc_t   [PORT_N-1:0]          o_nrm_desc,
  input  logic              [PORT_N-1:0]          i_nrm_ready,

  // receive ports and duplicate discard
  input  rx_word_t          [PORT_N-1:0]          i_rx_word,
  input  hsr_hdr_t          [PORT_N-1:0]          i_hdr,
  input  hsr_end_t          [PORT_N-1:0]          i_end,
  input  logic              [PORT_N-1:0]          i_fwd_forwarded,
  output hsr_end_req_t      [PORT_N-1:0]          o_end_req,
  input  hsr_host_verdict_t [PORT_N-1:0]          i_host_verdict,

  // settings, status and events
  input  logic              [HOST_RING_FILL_W-1:0] i_headroom,
  output hsr_host_status_t                        o_status,
  output hsr_rx_count_t     [PORT_N-1:0]          o_rx_count,
  output hsr_htx_count_t                          o_htx_count
);

  // ===========================================================================
  // Transmit buffers
  // ===========================================================================

  tbr_hsr_host_tx u_tx (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_axis_tvalid (i_axis_tx_tvalid),
    .o_axis_tready (o_axis_tx_tready),
    .i_axis_tdata  (i_axis_tx_tdata),
    .i_axis_tkeep  (i_axis_tx_tkeep),
    .i_axis_tlast  (i_axis_tx_tlast),
    .i_axis_tuser  (i_axis_tx_tuser),
    .i_up          (i_up),
    .o_exp_queued  (o_exp_queued),
    .o_exp_valid   (o_exp_valid),
    .o_exp_word    (o_exp_word),
    .o_exp_desc    (o_exp_desc),
    .i_exp_ready   (i_exp_ready),
    .o_nrm_queued  (o_nrm_queued),
    .o_nrm_valid   (o_nrm_valid),
    .o_nrm_word    (o_nrm_word),
    .o_nrm_desc    (o_nrm_desc),
    .i_nrm_ready   (i_nrm_ready),
    .o_exp_fill    (o_status.exp_fill),
    .o_nrm_fill    (o_status.nrm_fill),
    .o_unsent      (o_status.unsent),
    .o_count       (o_htx_count)
  );

  // ===========================================================================
  // Receive rings
  // ===========================================================================

  tbr_hsr_host_rx u_rx (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rx_word       (i_rx_word),
    .i_hdr           (i_hdr),
    .i_end           (i_end),
    .i_fwd_forwarded (i_fwd_forwarded),
    .o_end_req       (o_end_req),
    .i_host_verdict  (i_host_verdict),
    .i_headroom      (i_headroom),
    .o_axis_tvalid   (o_axis_rx_tvalid),
    .i_axis_tready   (i_axis_rx_tready),
    .o_axis_tdata    (o_axis_rx_tdata),
    .o_axis_tkeep    (o_axis_rx_tkeep),
    .o_axis_tlast    (o_axis_rx_tlast),
    .o_ring_fill     (o_status.ring_fill),
    .o_ring_frames   (o_status.ring_frames),
    .o_count         (o_rx_count)
  );

endmodule
