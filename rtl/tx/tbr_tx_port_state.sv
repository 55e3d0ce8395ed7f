// =============================================================================
// tbr_tx_port_state.sv : transmit flags, clock monitor and up state
// =============================================================================

module tbr_tx_port_state #(
    parameter int unsigned FLAG_STAGES  = 2,
    parameter int unsigned ALIVE_CYCLES = tbr_tx_pkg::ALIVE_CYCLES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // flags and reset from the transmit clock domain
    input logic i_req_toggle,
    input logic i_sfd_toggle,
    input logic i_underrun_toggle,
    input logic i_clk_toggle,
    input logic i_tx_rst_n,

    // transmit FIFO, write side
    input  logic i_fifo_flush,
    output logic o_fifo_rst_n,

    // state
    output logic o_up,
    output logic o_down,
    output logic o_flush,
    output logic o_clk_alive,

    // events
    output logic o_request,
    output logic o_sfd,
    output logic o_underrun
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int unsigned TX_RST_STAGES = FLAG_STAGES + 1;
  localparam int unsigned ALIVE_W = $clog2(ALIVE_CYCLES + 1);

  typedef struct packed {
    logic clk;
    logic underrun;
    logic sfd;
    logic req;
  } flags_t;

  // flags
  flags_t               flag_async;
  flags_t               flag_sync;
  flags_t               flag_prev_r;
  flags_t               flag_edge;
  logic   [ALIVE_W-1:0] alive_cnt_r;
  logic                 clk_alive;
  logic                 tx_rst_sync_n;

  // up state
  logic                 up_r;
  logic                 fifo_rst_r;
  logic                 cause_down;
  logic                 going_down;

  // ===========================================================================
  // Flags from the transmit side
  // ===========================================================================

  assign flag_async = '{
          clk: i_clk_toggle,
          underrun: i_underrun_toggle,
          sfd: i_sfd_toggle,
          req: i_req_toggle
      };

  tbr_sync #(
      .WIDTH ($bits(flags_t)),
      .STAGES(FLAG_STAGES)
  ) u_flag_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(flag_async),
      .o_sync (flag_sync)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flag_prev_r <= '0;
    else flag_prev_r <= flag_sync;
  end

  assign flag_edge  = flag_sync ^ flag_prev_r;

  // the SFD edge is used in the cycle it appears, which fixes the stamp latency
  assign o_request  = flag_edge.req;
  assign o_sfd      = flag_edge.sfd && up_r;
  assign o_underrun = flag_edge.underrun && up_r;

  // transmit clock monitor
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alive_cnt_r <= ALIVE_W'(ALIVE_CYCLES);
    end else if (flag_edge.clk) begin
      alive_cnt_r <= '0;
    end else if (alive_cnt_r != ALIVE_W'(ALIVE_CYCLES)) begin
      alive_cnt_r <= alive_cnt_r + 1'b1;
    end
  end

  assign clk_alive = (alive_cnt_r != ALIVE_W'(ALIVE_CYCLES));

  // The transmit reset takes the port down through one stage more than the
  // flags, so an SFD launched just before the reset still counts, and the
  // flags' return to zero one transmit cycle later finds the port down.
  tbr_sync #(
      .WIDTH (1),
      .STAGES(TX_RST_STAGES)
  ) u_tx_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_tx_rst_n),
      .o_sync (tx_rst_sync_n)
  );

  // ===========================================================================
  // Up state
  // ===========================================================================

  assign cause_down = !i_enable || !clk_alive || !tx_rst_sync_n || i_fifo_flush || fifo_rst_r;
  assign going_down = up_r && cause_down;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r       <= 1'b0;
      fifo_rst_r <= 1'b0;
    end else begin
      fifo_rst_r <= going_down;
      if (going_down) up_r <= 1'b0;
      else if (!up_r && !cause_down) up_r <= 1'b1;
    end
  end

  // resetting the write side starts the flush handshake, which also reaches a
  // transmitter whose clock has stopped once the clock returns
  assign o_fifo_rst_n = i_rst_n && !fifo_rst_r;
  assign o_up         = up_r;
  assign o_down       = going_down;
  assign o_flush      = !up_r || going_down;
  assign o_clk_alive  = clk_alive;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the port is down from the cycle after the transmit reset is seen
  a_down_in_tx_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tx_rst_sync_n |=> !up_r);
`endif

endmodule
