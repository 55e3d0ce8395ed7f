// =============================================================================
// tbr_async_fifo.sv : Gray-pointer async FIFO with reset flush handshake
// =============================================================================

module tbr_async_fifo #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned STAGES = 2
) (
    // write side
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_ready,
    output logic             o_wr_flush,

    // read side
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_rd_ready,
    output logic             o_rd_flush
);

  localparam int unsigned PTR_W = $clog2(DEPTH) + 1;
  localparam int unsigned SETTLE = STAGES + 1;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  // handshake bits as sent to the far side: request, ask, acknowledge
  localparam int unsigned HS_W = 3;

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic [   WIDTH-1:0] mem_r         [DEPTH];

  // ===========================================================================
  // Write side
  // ===========================================================================

  // read-side state, declared here for the write side's synchronizers
  logic [   PTR_W-1:0] rd_bin_r;
  logic [   PTR_W-1:0] rd_gray_r;
  logic [   PTR_W-1:0] wr_gray_rsync;
  logic                rd_req_r;
  logic                rd_ask_r;
  logic                rd_low_r;
  logic                rd_ack_r;
  logic                wr_rst_rsync;
  logic                wr_req_rsync;
  logic                wr_ask_rsync;
  logic                wr_ack_rsync;
  logic                wr_asked;
  logic                rd_answered;
  logic [SETTLE_W-1:0] rd_settle_r;
  logic                rd_clear;
  logic                rd_pop;
  logic [   PTR_W-1:0] rd_bin_nxt;

  logic [   PTR_W-1:0] wr_bin_r;
  logic [   PTR_W-1:0] wr_gray_r;
  logic [   PTR_W-1:0] rd_gray_wsync;
  logic                wr_req_r;
  logic                wr_ask_r;
  logic                wr_low_r;
  logic                wr_ack_r;
  logic                rd_rst_wsync;
  logic                rd_req_wsync;
  logic                rd_ask_wsync;
  logic                rd_ack_wsync;
  logic                rd_asked;
  logic                wr_answered;
  logic [SETTLE_W-1:0] wr_settle_r;
  logic                wr_clear;
  logic                wr_full;
  logic                wr_push;
  logic [   PTR_W-1:0] wr_bin_nxt;

  tbr_sync #(
      .WIDTH (PTR_W),
      .STAGES(STAGES)
  ) u_rd_gray_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_gray_r),
      .o_sync (rd_gray_wsync)
  );

  tbr_sync #(
      .WIDTH (HS_W),
      .STAGES(STAGES)
  ) u_rd_hs_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async({rd_req_r, rd_ask_r, rd_ack_r}),
      .o_sync ({rd_req_wsync, rd_ask_wsync, rd_ack_wsync})
  );

  // While the far side is seen in reset nothing is learned from its handshake
  // and it is not acknowledged, so this side stays known while the far clock
  // has not ticked, also in a netlist from unknown values. The reset value 1
  // also covers the cycles after this side's reset in which the handshake
  // synchronizer still holds its reset value rather than far samples.
  tbr_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_rd_rst_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(!i_rd_rst_n),
      .o_sync (rd_rst_wsync)
  );

  // A reset raises req and drops ask for its own cycles. The request is
  // answered only by a far acknowledge seen high after one seen low since the
  // reset (low), so an acknowledge left high by power-up or by an earlier
  // request never ends a flush. A high seen before any low drops ask until the
  // far side lets its acknowledge fall. A reset never drops req, so the far
  // side stays in its flush meanwhile. Pointers are cleared on an answer and
  // on the first sight of an asked far request, never by a reset.
  assign rd_asked    = !rd_rst_wsync && rd_req_wsync && rd_ask_wsync;
  assign wr_answered = wr_req_r && wr_ask_r && wr_low_r && rd_ack_wsync;
  assign wr_clear    = wr_answered || (rd_asked && !wr_ack_r);

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_req_r    <= 1'b1;
      wr_ask_r    <= 1'b0;
      wr_low_r    <= 1'b0;
      wr_ack_r    <= 1'b0;
      wr_settle_r <= SETTLE_W'(SETTLE);
    end else begin
      wr_req_r <= wr_req_r && !wr_answered;
      wr_ask_r <= wr_req_r && !wr_answered && (rd_rst_wsync || wr_low_r || !rd_ack_wsync);
      wr_low_r <= !rd_rst_wsync && wr_req_r && !wr_answered && (wr_low_r || !rd_ack_wsync);
      wr_ack_r <= rd_asked;

      // pointer synchronizers settle before the flush ends
      if (wr_req_r || wr_ack_r || rd_req_wsync) wr_settle_r <= SETTLE_W'(SETTLE);
      else if (wr_settle_r != '0) wr_settle_r <= wr_settle_r - 1'b1;
    end
  end

  assign o_wr_flush = wr_req_r || wr_ack_r || rd_req_wsync || (wr_settle_r != '0);
  assign wr_full    = (wr_gray_r == {~rd_gray_wsync[PTR_W-1:PTR_W-2], rd_gray_wsync[PTR_W-3:0]});
  assign o_wr_ready = !o_wr_flush && !wr_full;
  assign wr_push    = i_wr_valid && o_wr_ready;
  assign wr_bin_nxt = wr_bin_r + 1'b1;

  always_ff @(posedge i_wr_clk) begin
    if (wr_clear) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else if (wr_push) begin
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= wr_bin_nxt ^ (wr_bin_nxt >> 1);
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) mem_r[wr_bin_r[PTR_W-2:0]] <= i_wr_data;
  end

  // ===========================================================================
  // Read side
  // ===========================================================================

  tbr_sync #(
      .WIDTH (PTR_W),
      .STAGES(STAGES)
  ) u_wr_gray_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_gray_r),
      .o_sync (wr_gray_rsync)
  );

  tbr_sync #(
      .WIDTH (HS_W),
      .STAGES(STAGES)
  ) u_wr_hs_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async({wr_req_r, wr_ask_r, wr_ack_r}),
      .o_sync ({wr_req_rsync, wr_ask_rsync, wr_ack_rsync})
  );

  tbr_sync #(
      .STAGES     (STAGES),
      .RESET_VALUE(1'b1)
  ) u_wr_rst_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(!i_wr_rst_n),
      .o_sync (wr_rst_rsync)
  );

  assign wr_asked    = !wr_rst_rsync && wr_req_rsync && wr_ask_rsync;
  assign rd_answered = rd_req_r && rd_ask_r && rd_low_r && wr_ack_rsync;
  assign rd_clear    = rd_answered || (wr_asked && !rd_ack_r);

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_req_r    <= 1'b1;
      rd_ask_r    <= 1'b0;
      rd_low_r    <= 1'b0;
      rd_ack_r    <= 1'b0;
      rd_settle_r <= SETTLE_W'(SETTLE);
    end else begin
      rd_req_r <= rd_req_r && !rd_answered;
      rd_ask_r <= rd_req_r && !rd_answered && (wr_rst_rsync || rd_low_r || !wr_ack_rsync);
      rd_low_r <= !wr_rst_rsync && rd_req_r && !rd_answered && (rd_low_r || !wr_ack_rsync);
      rd_ack_r <= wr_asked;

      if (rd_req_r || rd_ack_r || wr_req_rsync) rd_settle_r <= SETTLE_W'(SETTLE);
      else if (rd_settle_r != '0) rd_settle_r <= rd_settle_r - 1'b1;
    end
  end

  assign o_rd_flush = rd_req_r || rd_ack_r || wr_req_rsync || (rd_settle_r != '0);
  assign o_rd_valid = !o_rd_flush && (rd_gray_r != wr_gray_rsync);
  assign o_rd_data  = mem_r[rd_bin_r[PTR_W-2:0]];
  assign rd_pop     = o_rd_valid && i_rd_ready;
  assign rd_bin_nxt = rd_bin_r + 1'b1;

  always_ff @(posedge i_rd_clk) begin
    if (rd_clear) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else if (rd_pop) begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= rd_bin_nxt ^ (rd_bin_nxt >> 1);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 4 && (DEPTH & (DEPTH - 1)) == 0)
    else $error("tbr_async_fifo: depth %0d is not a power of two", DEPTH);
  end

  // a pushed word never meets a flush or a full FIFO
  a_push_safe :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n) wr_push |-> !o_wr_flush && !wr_full);

  // no word is handed out while a flush is in progress
  a_pop_safe :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n) o_rd_valid |-> !o_rd_flush);

  // the write Gray pointer moves by at most one bit per write clock
  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || o_wr_flush) $onehot0(
      wr_gray_r ^ $past(wr_gray_r)
  ));

  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || o_rd_flush) $onehot0(
      rd_gray_r ^ $past(rd_gray_r)
  ));

  // The checks below start from the sampled reset input as well, so an edge
  // that ends a one-cycle reset does not check the state from before it.

  // a request is asked only while pending
  a_wr_ask_pending :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    i_wr_rst_n && wr_ask_r |-> wr_req_r);

  a_rd_ask_pending :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    i_rd_rst_n && rd_ask_r |-> rd_req_r);

  // low is learned only from a low far acknowledge
  a_wr_low_seen :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    i_wr_rst_n && !wr_low_r && rd_ack_wsync |=> !wr_low_r);

  a_rd_low_seen :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    i_rd_rst_n && !rd_low_r && wr_ack_rsync |=> !rd_low_r);

  // a high acknowledge seen before any low drops ask
  a_wr_ask_dropped :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    i_wr_rst_n && !rd_rst_wsync && !wr_low_r && rd_ack_wsync |=> !wr_ask_r);

  a_rd_ask_dropped :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    i_rd_rst_n && !wr_rst_rsync && !rd_low_r && wr_ack_rsync |=> !rd_ask_r);

  // a request ends only on a high acknowledge after a low one
  a_wr_req_answered :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    i_wr_rst_n && wr_req_r && !(wr_ask_r && wr_low_r && rd_ack_wsync) |=> wr_req_r);

  a_rd_req_answered :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    i_rd_rst_n && rd_req_r && !(rd_ask_r && rd_low_r && wr_ack_rsync) |=> rd_req_r);

  // the acknowledge answers only an asked request
  a_wr_ack_asked :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    i_wr_rst_n && !wr_ack_r && !rd_asked |=> !wr_ack_r);

  a_rd_ack_asked :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    i_rd_rst_n && !rd_ack_r && !wr_asked |=> !rd_ack_r);

  // pointers are cleared only inside a flush, and a flush ends at zero
  a_wr_clear_in_flush :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    i_wr_rst_n && wr_clear |-> o_wr_flush);

  a_rd_clear_in_flush :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    i_rd_rst_n && rd_clear |-> o_rd_flush);

  a_wr_flush_ends_empty :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    i_wr_rst_n && o_wr_flush ##1 !o_wr_flush |-> (wr_bin_r == '0));

  a_rd_flush_ends_empty :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    i_rd_rst_n && o_rd_flush ##1 !o_rd_flush |-> (rd_bin_r == '0));

  // a far side seen in reset teaches nothing and is not acknowledged
  a_wr_far_reset :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
    i_wr_rst_n && rd_rst_wsync |=> !wr_low_r && !wr_ack_r);

  a_rd_far_reset :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
    i_rd_rst_n && wr_rst_rsync |=> !rd_low_r && !rd_ack_r);
`endif

endmodule
