// =============================================================================
// tbr_hsr_host_rx.sv : HSR host receive rings and AXI4-Stream RX
// =============================================================================

module tbr_hsr_host_rx
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // receive ports
    input rx_word_t [PORT_N-1:0] i_rx_word,
    input hsr_hdr_t [PORT_N-1:0] i_hdr,
    input hsr_end_t [PORT_N-1:0] i_end,
    input logic     [PORT_N-1:0] i_fwd_forwarded,

    // duplicate discard
    output hsr_end_req_t      [PORT_N-1:0] o_end_req,
    input  hsr_host_verdict_t [PORT_N-1:0] i_host_verdict,

    // settings
    input logic [HOST_RING_FILL_W-1:0] i_headroom,

    // AXI4-Stream RX
    output logic                   o_axis_tvalid,
    input  logic                   i_axis_tready,
    output logic [AXIS_DATA_W-1:0] o_axis_tdata,
    output logic [AXIS_KEEP_W-1:0] o_axis_tkeep,
    output logic                   o_axis_tlast,

    // status and events
    output logic          [PORT_N-1:0][  HOST_RING_FILL_W-1:0] o_ring_fill,
    output logic          [PORT_N-1:0][HOST_RING_FRAMES_W-1:0] o_ring_frames,
    output hsr_rx_count_t [PORT_N-1:0]                         o_count
);

  localparam int unsigned FRAMES_MAX = 2 ** (HOST_RING_FRAMES_W - 1);
  localparam int unsigned INFO_WORDS = 2;
  localparam logic [LEN_W-1:0] TAG_LEN = LEN_W'(HSR_TAG_BYTES);

  // ===========================================================================
  // Ring inputs
  // ===========================================================================

  rx_word_t     [PORT_N-1:0]                       ring_word;
  logic         [PORT_N-1:0]                       ring_tagged;
  rx_end_t      [PORT_N-1:0]                       ring_end;
  cls_result_t  [PORT_N-1:0]                       ring_cls;
  logic         [PORT_N-1:0][INFO_WORDS-1:0][31:0] ring_info;
  dd_req_t      [PORT_N-1:0]                       ring_req;
  dd_verdict_t  [PORT_N-1:0]                       ring_verdict;
  count_event_t [PORT_N-1:0]                       ring_count;
  logic         [PORT_N-1:0]                       ring_ts_valid;
  tstamp_t      [PORT_N-1:0]                       ring_ts;

  // reader side
  logic         [PORT_N-1:0]                       accept;
  logic         [PORT_N-1:0]                       frame_ready;
  logic         [PORT_N-1:0]                       rd_req;
  logic         [PORT_N-1:0]                       rd_grant;
  logic         [PORT_N-1:0][          31:0]       rd_data;
  logic         [PORT_N-1:0]                       release_word;
  logic         [PORT_N-1:0]                       frame_done;

  // frame-end request fields, one cycle behind the end record
  logic         [PORT_N-1:0]                       req_access_r;
  logic         [PORT_N-1:0]                       req_good_r;
  logic         [PORT_N-1:0]                       req_forwarded_r;
  logic         [PORT_N-1:0]                       req_to_host_r;
  logic         [PORT_N-1:0]                       req_for_host_r;
  logic         [PORT_N-1:0][          47:0]       req_src_r;
  logic         [PORT_N-1:0][ HSR_SEQ_W-1:0]       req_seq_r;

  // host class of the frame, one cycle behind the header record
  logic         [PORT_N-1:0]                       cls_valid_r;
  logic         [PORT_N-1:0]                       cls_for_host_r;

  for (genvar port = 0; port < PORT_N; port++) begin : g_port
    hsr_hdr_t end_hdr;
    logic     hdr_for_host;
    logic     end_for_host;
    logic     end_access;
    logic     untagged;
    logic     unused_hdr;

    assign end_hdr = i_end[port].hdr;
    assign untagged = !end_hdr.has_tag;
    assign unused_hdr = ^end_hdr;

    // Only frames of an enabled port that are not the node's own returning
    // copies go to the host, whatever the verdict later says.
    assign hdr_for_host = i_hdr[port].to_host && i_hdr[port].accept &&
                          !(i_hdr[port].has_tag && i_hdr[port].own_src);
    assign end_access = end_hdr.accept && end_hdr.has_tag && !end_hdr.own_src;
    assign end_for_host = end_hdr.to_host && end_hdr.accept && !(end_hdr.has_tag && end_hdr.own_src);

    // tag removal
    tbr_hsr_host_rx_strip u_strip (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_word  (i_rx_word[port]),
        .o_word  (ring_word[port]),
        .o_tagged(ring_tagged[port])
    );

    // frame end, in the cycle of the stripped end word
    always_comb begin
      ring_end[port]        = '0;
      ring_end[port].valid  = i_end[port].valid;
      ring_end[port].status = i_end[port].status;
      ring_end[port].src    = end_hdr.src;
      ring_end[port].ts     = i_end[port].ts;
      ring_end[port].length = i_end[port].length;
      if (ring_tagged[port]) begin
        ring_end[port].length = (i_end[port].length > TAG_LEN) ? i_end[port].length - TAG_LEN : '0;
      end
    end

    // The host class reaches the ring one cycle after the header record, so
    // it comes from a register. A good frame always has it before its end.
    always_comb begin
      ring_cls[port]         = '0;
      ring_cls[port].valid   = cls_valid_r[port];
      ring_cls[port].to_host = cls_for_host_r[port];
    end

    // header words 0 and 1 apart from the length and port
    always_comb begin
      ring_info[port]           = '0;
      ring_info[port][0][17]    = untagged;
      ring_info[port][0][18]    = end_hdr.vlan;
      ring_info[port][0][19]    = i_end[port].lsdu_err;
      ring_info[port][0][23:20] = untagged ? '0 : end_hdr.path;
      ring_info[port][1][15:0]  = untagged ? '0 : end_hdr.seq;
    end

    always_comb begin
      ring_verdict[port]             = '0;
      ring_verdict[port].valid       = i_host_verdict[port].valid;
      ring_verdict[port].host_accept = i_host_verdict[port].deliver;
    end

    tbr_regs_ring #(
        .PORT      (port),
        .DEPTH     (HOST_RING_WORDS),
        .FRAMES_MAX(FRAMES_MAX),
        .HDR_INFO  (1'b1)
    ) u_ring (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_word       (ring_word[port]),
        .i_end        (ring_end[port]),
        .i_cls        (ring_cls[port]),
        .i_hdr_info   (ring_info[port]),
        .o_dd_req     (ring_req[port]),
        .i_verdict    (ring_verdict[port]),
        .i_headroom   (i_headroom),
        .o_count      (ring_count[port]),
        .o_ts_valid   (ring_ts_valid[port]),
        .o_ts         (ring_ts[port]),
        .o_fill       (o_ring_fill[port]),
        .o_frames     (o_ring_frames[port]),
        .o_accept     (accept[port]),
        .o_frame_ready(frame_ready[port]),
        .i_rd_req     (rd_req[port]),
        .o_rd_grant   (rd_grant[port]),
        .o_rd_data    (rd_data[port]),
        .i_release    (release_word[port]),
        .i_frame_done (frame_done[port])
    );

    // host class and frame-end request
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cls_valid_r[port] <= 1'b0;
      end else begin
        cls_valid_r[port] <= i_hdr[port].valid;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_hdr[port].valid) cls_for_host_r[port] <= hdr_for_host;

      if (i_end[port].valid) begin
        req_access_r[port] <= end_access;
        req_good_r[port] <= i_end[port].good;
        req_forwarded_r[port] <= i_fwd_forwarded[port];
        req_to_host_r[port] <= end_hdr.to_host;
        req_for_host_r[port] <= end_for_host;
        req_src_r[port] <= end_hdr.src;
        req_seq_r[port] <= end_hdr.seq;
      end
    end

    // The ring's stored flag is exact for good frames, whose class always
    // arrives before their end. A bad frame is never kept, so its flag is
    // formed here from the end record.
    always_comb begin
      o_end_req[port].valid     = ring_req[port].valid;
      o_end_req[port].access    = req_access_r[port];
      o_end_req[port].good      = req_good_r[port];
      o_end_req[port].forwarded = req_forwarded_r[port];
      o_end_req[port].to_host   = req_to_host_r[port];
      o_end_req[port].stored    = req_good_r[port] ? ring_req[port].stored : !req_for_host_r[port];
      o_end_req[port].src       = req_src_r[port];
      o_end_req[port].seq       = req_seq_r[port];
    end

    // events
    assign o_count[port].ring_drop = ring_count[port][CNT_HOST_DROP_ROOM] ||
                                     ring_count[port][CNT_HOST_DROP_HEADROOM];
    assign o_count[port].delivered = ring_count[port][CNT_HOST_PRP] ||
                                     ring_count[port][CNT_HOST_NON_PRP];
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
      .o_tvalid     (o_axis_tvalid),
      .i_tready     (i_axis_tready),
      .o_tdata      (o_axis_tdata),
      .o_tkeep      (o_axis_tkeep),
      .o_tlast      (o_axis_tlast)
  );

  // the request fields, counters and stamps that the PRP block uses
  logic unused_ring;
  assign unused_ring = ^{ring_req, ring_count, ring_ts_valid, ring_ts, i_hdr, i_end};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (HOST_RING_WORDS == RING_DEPTH_FULL && HOST_RING_FILL_W == FILL_W &&
            HOST_RING_FRAMES_W == FRAMES_W)
    else $error("tbr_hsr_host_rx: ring sizes differ from the shared ring status widths");
  end

  for (genvar port = 0; port < PORT_N; port++) begin : g_sva
    // the stripped end word meets the parse end record
    a_end_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_end[port].valid == (ring_word[port].valid && ring_word[port].eof));

    // the tag remover and the parser agree on every good frame
    a_tag_agrees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_end[port].valid && i_end[port].good) |->
        (ring_tagged[port] == i_end[port].hdr.has_tag));

    // a good frame has its host class before its end
    a_class_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_end[port].valid && i_end[port].good) |-> !cls_valid_r[port] && !i_hdr[port].valid);

    // one request per end record, exactly one cycle later
    a_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_end[port].valid && i_rst_n) |=> o_end_req[port].valid);

    a_request_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_end_req[port].valid |-> $past(
        i_end[port].valid
    ));
  end
`endif

endmodule
