// =============================================================================
// tbr_hsr_host_tx_reader.sv : one port's word stream from one buffer
// =============================================================================

module tbr_hsr_host_tx_reader
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
#(
    parameter int unsigned WORDS     = HOST_NRM_WORDS,
    parameter int unsigned ADDR_W    = 12,
    parameter int unsigned IDX_W     = 6,
    parameter int unsigned BYTES_MAX = HSR_HOST_MAX
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_up,
    input logic i_slot,

    // buffer state
    input  logic [ IDX_W-1:0] i_stored_idx,
    input  logic [ IDX_W-1:0] i_stored_idx_nxt,
    input  logic [ADDR_W-1:0] i_tail_nxt,
    output logic [ IDX_W-1:0] o_fetch_idx,
    input  logic [ LEN_W-1:0] i_fetch_length,
    output logic [ IDX_W-1:0] o_done_idx,

    // RAM read
    output logic              o_read,
    output logic [ADDR_W-1:0] o_read_addr,
    input  logic [      31:0] i_rdata,

    // word stream
    output logic      o_queued,
    output logic      o_valid,
    output hsr_word_t o_word,
    input  logic      i_ready
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int unsigned FRAME_WORDS_MAX = (BYTES_MAX + 3) / 4;
  localparam int unsigned LEFT_W = $clog2(FRAME_WORDS_MAX + 1);
  localparam int unsigned OUT_N = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_N + 1);

  // fetch position
  logic      [    IDX_W-1:0] fetch_idx_r;
  logic      [    IDX_W-1:0] done_idx_r;
  logic      [   ADDR_W-1:0] addr_r;
  logic                      active_r;
  logic      [   LEFT_W-1:0] left_r;
  logic                      first_r;
  logic      [          2:0] last_nbytes_r;
  logic      [  OUT_CNT_W:0] out_pending;
  logic                      setup;
  logic                      read;

  // read in flight
  logic                      flight_r;
  logic                      flight_sof_r;
  logic                      flight_eof_r;
  logic      [          2:0] flight_nbytes_r;

  // output FIFO
  hsr_word_t [    OUT_N-1:0] out_r;
  logic      [OUT_CNT_W-1:0] out_count_r;
  logic                      out_head_r;
  logic                      out_tail_r;
  logic                      push;
  logic                      pop;

  // ===========================================================================
  // Fetch
  // ===========================================================================

  assign setup = !active_r && (fetch_idx_r != i_stored_idx);

  // A read is issued only when the FIFO can take its word, counting the one
  // in flight, so a word returned by the RAM always finds a place.
  assign out_pending = (OUT_CNT_W + 1)'(out_count_r) + (OUT_CNT_W + 1)'(flight_r);
  assign read = i_up && i_slot && active_r && (out_pending < (OUT_CNT_W + 1)'(OUT_N));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_idx_r <= '0;
      addr_r      <= '0;
      active_r    <= 1'b0;
      left_r      <= '0;
      first_r     <= 1'b0;
    end else if (!i_up) begin
      fetch_idx_r <= i_stored_idx_nxt;
      addr_r      <= i_tail_nxt;
      active_r    <= 1'b0;
    end else if (setup) begin
      fetch_idx_r <= fetch_idx_r + 1'b1;
      active_r    <= 1'b1;
      left_r      <= LEFT_W'((i_fetch_length + LEN_W'(3)) >> 2);
      first_r     <= 1'b1;
    end else if (read) begin
      addr_r  <= (addr_r == ADDR_W'(WORDS - 1)) ? '0 : addr_r + 1'b1;
      left_r  <= left_r - 1'b1;
      first_r <= 1'b0;
      if (left_r == LEFT_W'(1)) active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (setup) last_nbytes_r <= (i_fetch_length[1:0] == 2'd0) ? 3'd4 : {1'b0, i_fetch_length[1:0]};
  end

  // ===========================================================================
  // Read in flight
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= 1'b0;
    end else begin
      flight_r <= read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      flight_sof_r    <= first_r;
      flight_eof_r    <= (left_r == LEFT_W'(1));
      flight_nbytes_r <= (left_r == LEFT_W'(1)) ? last_nbytes_r : 3'd4;
    end
  end

  // ===========================================================================
  // Output FIFO
  // ===========================================================================

  assign push = flight_r && i_up;
  assign pop  = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_count_r <= '0;
      out_head_r  <= 1'b0;
      out_tail_r  <= 1'b0;
      done_idx_r  <= '0;
    end else if (!i_up) begin
      out_count_r <= '0;
      out_head_r  <= 1'b0;
      out_tail_r  <= 1'b0;
      done_idx_r  <= i_stored_idx_nxt;
    end else begin
      out_count_r <= out_count_r + OUT_CNT_W'(push) - OUT_CNT_W'(pop);
      if (push) out_tail_r <= !out_tail_r;
      if (pop) out_head_r <= !out_head_r;
      if (pop && o_word.eof) done_idx_r <= done_idx_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      out_r[out_tail_r].sof    <= flight_sof_r;
      out_r[out_tail_r].eof    <= flight_eof_r;
      out_r[out_tail_r].nbytes <= flight_nbytes_r;
      out_r[out_tail_r].stomp  <= 1'b0;
      out_r[out_tail_r].data   <= i_rdata;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_fetch_idx = fetch_idx_r;
  assign o_done_idx  = done_idx_r;
  assign o_read      = read;
  assign o_read_addr = addr_r;
  assign o_queued    = i_up && (done_idx_r != i_stored_idx);
  assign o_valid     = i_up && (out_count_r != '0);
  assign o_word      = out_r[out_head_r];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    out_count_r <= OUT_CNT_W'(OUT_N) && !(push && !pop && out_count_r == OUT_CNT_W'(OUT_N)));

  a_out_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> out_count_r != '0);

  // a frame is fetched only once it is stored
  a_fetch_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (IDX_W'(fetch_idx_r - done_idx_r) <= IDX_W'(i_stored_idx - done_idx_r)));

  // an offered word waits unchanged for ready
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready && i_up |=> !i_up || (o_valid && $stable(
      o_word
  )));

  a_read_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) addr_r < ADDR_W'(WORDS));
`endif

endmodule
