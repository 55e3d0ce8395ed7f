// =============================================================================
// tbr_dd_stream_sva.sv : at-most-once delivery of a node stream
// =============================================================================

// Bound into every tbr_dd. The first good PRP frame after reset picks the
// watched (node, sequence number) pair, as the unit's own assertions do. The
// pair must reach the host and supervision at most once while it stays in
// its window: every later PRP frame of the node is at most WIN_N - 1 behind
// the highest number received from the node since the pick, or less than
// half the number space ahead of it, and that highest number is at most
// WIN_N - 1 ahead of the watched one. The table must also stay in use, no
// node may find it full and no tick may age the node out. These are the
// stream and the property of the duplicate-discard proofs.
module tbr_dd_stream_sva
  import tbr_pkg::*;
  import tbr_dd_pkg::*;
#(
    parameter int unsigned LATENCY = 9
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_tick_ms,
    input dd_req_t     [PORT_N-1:0] i_req,
    input dd_verdict_t [PORT_N-1:0] i_verdict,
    input logic                     i_enable,
    input logic                     i_clear,
    input logic                     i_full,
    input logic        [TIME_W-1:0] i_forget
);

  localparam int unsigned HALF = 1 << (SEQ_W - 1);

  // ===========================================================================
  // Requests as they meet their verdicts
  // ===========================================================================

  typedef struct packed {
    logic             valid;
    logic             prp;
    logic             stored;
    logic [47:0]      src;
    logic [SEQ_W-1:0] seq;
  } frame_t;

  frame_t [PORT_N-1:0][LATENCY-1:0] frame_r;
  frame_t [PORT_N-1:0]              out;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORT_N; port++) begin
      frame_r[port][0].valid <= i_rst_n && i_req[port].valid;
      frame_r[port][0].prp    <= i_req[port].good &&
          (i_req[port].trailer[15:0] == PRP_SUFFIX) &&
          (13'(i_req[port].trailer[27:16]) ==
           13'(i_req[port].length) - (i_req[port].vlan ? 13'd22 : 13'd18));
      frame_r[port][0].stored <= i_req[port].stored;
      frame_r[port][0].src <= i_req[port].src;
      frame_r[port][0].seq <= SEQ_W'(i_req[port].trailer[47:32]);
      for (int stage = 1; stage < LATENCY; stage++) frame_r[port][stage] <= frame_r[port][stage-1];
    end
  end

  always_comb begin
    for (int port = 0; port < PORT_N; port++) begin
      out[port]       = frame_r[port][LATENCY-1];
      out[port].valid = out[port].valid && i_verdict[port].valid && out[port].prp;
    end
  end

  // ===========================================================================
  // Watched pair and stream, port A's verdict before port B's
  // ===========================================================================

  logic              picked_r;
  logic              armed_r;
  logic [      47:0] watch_src_r;
  logic [ SEQ_W-1:0] watch_seq_r;
  logic [ SEQ_W-1:0] top_r;
  logic [TIME_W-1:0] ticks_r;
  logic              host_done_r;
  logic              sub_done_r;

  logic [PORT_N-1:0] node;
  logic [PORT_N-1:0] hit;
  logic [PORT_N-1:0] host_now;
  logic [PORT_N-1:0] sub_now;
  logic [PORT_N-1:0] host_before;
  logic [PORT_N-1:0] sub_before;
  logic [PORT_N-1:0] armed_before;
  logic              picked;
  logic              armed;
  logic [      47:0] watch_src;
  logic [ SEQ_W-1:0] watch_seq;
  logic [ SEQ_W-1:0] top;
  logic              host_done;
  logic              sub_done;

  always_comb begin
    picked    = picked_r;
    armed     = armed_r;
    watch_src = watch_src_r;
    watch_seq = watch_seq_r;
    top       = top_r;
    host_done = host_done_r;
    sub_done  = sub_done_r;
    for (int port = 0; port < PORT_N; port++) begin
      if (!picked && out[port].valid) begin
        picked    = 1'b1;
        armed     = 1'b1;
        watch_src = out[port].src;
        watch_seq = out[port].seq;
        top       = out[port].seq;
      end
      node[port] = picked && out[port].valid && (out[port].src == watch_src);
      hit[port] = node[port] && (out[port].seq == watch_seq);
      host_now[port] = hit[port] && i_verdict[port].host_accept && out[port].stored;
      sub_now[port] = hit[port] && i_verdict[port].sub_accept;
      host_before[port] = host_done;
      sub_before[port] = sub_done;
      armed_before[port] = armed;
      if (node[port]) begin
        if ((SEQ_W'(out[port].seq - top) != '0) && (SEQ_W'(out[port].seq - top) < SEQ_W'(HALF))) begin
          top = out[port].seq;
        end else if (SEQ_W'(top - out[port].seq) > SEQ_W'(WIN_N - 1)) begin
          armed = 1'b0;
        end
        if (SEQ_W'(top - watch_seq) > SEQ_W'(WIN_N - 1)) armed = 1'b0;
      end
      host_done = host_done || host_now[port];
      sub_done  = sub_done || sub_now[port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      picked_r    <= 1'b0;
      armed_r     <= 1'b0;
      ticks_r     <= '0;
      host_done_r <= 1'b0;
      sub_done_r  <= 1'b0;
    end else begin
      picked_r    <= picked;
      armed_r     <= armed;
      watch_src_r <= watch_src;
      watch_seq_r <= watch_seq;
      top_r       <= top;
      host_done_r <= host_done;
      sub_done_r  <= sub_done;

      if (|node) ticks_r <= '0;
      else if (i_tick_ms && (ticks_r != '1)) ticks_r <= ticks_r + 1'b1;

      if (!i_enable || i_clear || i_full || ((ticks_r + 16'd2) >= i_forget)) armed_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar port = 0; port < PORT_N; port++) begin : g_port_sva
    a_host_once_stream :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_before[port] && host_now[port] |-> !host_before[port]);

    a_sub_once_stream :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_before[port] && sub_now[port] |-> !sub_before[port]);
  end

endmodule

bind tbr_dd tbr_dd_stream_sva #(
    .LATENCY(LATENCY)
) u_stream_sva (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_tick_ms(i_tick_ms),
    .i_req    (i_req),
    .i_verdict(o_verdict),
    .i_enable (enable),
    .i_clear  (clear),
    .i_full   (event_r[CNT_TABLE_FULL]),
    .i_forget (forget)
);
