// =============================================================================
// tbr_hsr_tx_head.sv : two-word head buffer of one source stream
// =============================================================================

module tbr_hsr_tx_head
  import tbr_hsr_pkg::*;
  import tbr_hsr_tx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_fetch,

    // source stream
    input  logic      i_valid,
    input  hsr_word_t i_word,
    output logic      o_ready,
    output logic      o_take,

    // to the shaper
    output logic      o_valid,
    output hsr_word_t o_word,
    output logic      o_frame,
    input  logic      i_pop
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  logic      [HEAD_W-1:0] count_r;
  logic                   in_frame_r;
  hsr_word_t              head_r;
  hsr_word_t              next_r;

  logic                   take;
  logic                   keep;
  logic                   to_head;

  // ===========================================================================
  // Intake
  // ===========================================================================

  // A word taken outside a frame without sof is the rest of a frame cut by a
  // port down, and is dropped.
  assign o_ready = i_fetch && (count_r != HEAD_W'(HEAD_DEPTH));
  assign take    = i_valid && o_ready;
  assign keep    = take && (i_word.sof || in_frame_r);
  assign o_take  = take;

  // the new word lands in the first entry that is free after the pop
  assign to_head = (count_r == '0) || ((count_r == HEAD_W'(1)) && i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      in_frame_r <= 1'b0;
    end else if (i_flush) begin
      count_r    <= '0;
      in_frame_r <= 1'b0;
    end else begin
      count_r <= count_r + HEAD_W'(keep) - HEAD_W'(i_pop);
      if (keep) in_frame_r <= !i_word.eof;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pop) head_r <= next_r;
    if (keep && to_head) head_r <= i_word;
    if (keep && !to_head) next_r <= i_word;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign o_valid = (count_r != '0);
  assign o_word  = head_r;
  assign o_frame = (count_r == HEAD_W'(HEAD_DEPTH)) && head_r.sof;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= HEAD_W'(HEAD_DEPTH));
`endif

endmodule
