// =============================================================================
// tbr_regs_rxbuf.sv : host receive buffer, two rings and reader
// =============================================================================

module tbr_regs_rxbuf
  import tbr_pkg::*;
  import tbr_regs_pkg::*;
#(
    parameter int unsigned DEPTH      = RING_DEPTH_FULL,
    parameter int unsigned FRAMES_MAX = FRAMES_MAX_FULL
) (
    input logic i_clk,
    input logic i_rst_n,

    // receive ports
    input  rx_word_t    [PORT_N-1:0] i_rx_word,
    input  rx_end_t     [PORT_N-1:0] i_rx_end,
    input  cls_result_t [PORT_N-1:0] i_cls,
    output dd_req_t     [PORT_N-1:0] o_dd_req,
    input  dd_verdict_t [PORT_N-1:0] i_verdict,

    // settings, events and status
    input  logic         [FILL_W-1:0]               i_headroom,
    output count_event_t [PORT_N-1:0]               o_count,
    output logic         [PORT_N-1:0]               o_ts_valid,
    output tstamp_t      [PORT_N-1:0]               o_ts,
    output logic         [PORT_N-1:0][  FILL_W-1:0] o_fill,
    output logic         [PORT_N-1:0][FRAMES_W-1:0] o_frames,

    // AXI4-Stream receive frames
    output logic                   o_tvalid,
    input  logic                   i_tready,
    output logic [AXIS_DATA_W-1:0] o_tdata,
    output logic [AXIS_KEEP_W-1:0] o_tkeep,
    output logic                   o_tlast
);

  logic [PORT_N-1:0]       accept;
  logic [PORT_N-1:0]       frame_ready;
  logic [PORT_N-1:0]       rd_req;
  logic [PORT_N-1:0]       rd_grant;
  logic [PORT_N-1:0][31:0] rd_data;
  logic [PORT_N-1:0]       release_word;
  logic [PORT_N-1:0]       frame_done;

  // ===========================================================================
  // Rings
  // ===========================================================================

  for (genvar port = 0; port < PORT_N; port++) begin : g_ring
    tbr_regs_ring #(
        .PORT      (port),
        .DEPTH     (DEPTH),
        .FRAMES_MAX(FRAMES_MAX)
    ) u_ring (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_word       (i_rx_word[port]),
        .i_end        (i_rx_end[port]),
        .i_cls        (i_cls[port]),
        .i_hdr_info   ('0),
        .o_dd_req     (o_dd_req[port]),
        .i_verdict    (i_verdict[port]),
        .i_headroom   (i_headroom),
        .o_count      (o_count[port]),
        .o_ts_valid   (o_ts_valid[port]),
        .o_ts         (o_ts[port]),
        .o_fill       (o_fill[port]),
        .o_frames     (o_frames[port]),
        .o_accept     (accept[port]),
        .o_frame_ready(frame_ready[port]),
        .i_rd_req     (rd_req[port]),
        .o_rd_grant   (rd_grant[port]),
        .o_rd_data    (rd_data[port]),
        .i_release    (release_word[port]),
        .i_frame_done (frame_done[port])
    );
  end

  // ===========================================================================
  // Reader
  // ===========================================================================

  tbr_regs_reader #(
      .TAG_DEPTH(2 * FRAMES_MAX)
  ) u_reader (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_accept     (accept),
      .i_frame_ready(frame_ready),
      .o_rd_req     (rd_req),
      .i_rd_grant   (rd_grant),
      .i_rd_data    (rd_data),
      .o_release    (release_word),
      .o_frame_done (frame_done),
      .o_tvalid     (o_tvalid),
      .i_tready     (i_tready),
      .o_tdata      (o_tdata),
      .o_tkeep      (o_tkeep),
      .o_tlast      (o_tlast)
  );

endmodule
