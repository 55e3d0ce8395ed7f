// =============================================================================
// tbr_hsr_host_rx_strip.sv : HSR tag removal from one receive stream
// =============================================================================

module tbr_hsr_host_rx_strip
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // receive stream of the port
    input rx_word_t i_word,

    // the same frames without their tag, one cycle later
    output rx_word_t o_word,
    output logic     o_tagged
);

  localparam int unsigned IDX_W = 3;
  localparam logic [IDX_W-1:0] IDX_PAST = '1;

  // words that hold the EtherType, without and with a VLAN tag
  localparam logic [IDX_W-1:0] TYPE_WORD = IDX_W'(3);
  localparam logic [IDX_W-1:0] VLAN_TYPE_WORD = IDX_W'(4);

  localparam logic [2:0] WORD_BYTES = 3'd4;
  localparam logic [2:0] HALF_BYTES = 3'd2;

  typedef enum logic [1:0] {
    ST_PASS,  // words pass unchanged
    ST_HOLD,  // the word holds the sequence number and two frame bytes
    ST_SHIFT  // two bytes of the previous word are pending
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e               state_r;
  logic     [IDX_W-1:0] idx_r;
  logic                 vlan_r;
  logic     [     15:0] pend_r;
  rx_word_t             out_r;
  logic                 tagged_r;

  // ===========================================================================
  // Word decode
  // ===========================================================================

  logic     [IDX_W-1:0] idx;
  state_e               state_now;
  logic     [     15:0] type_field;
  logic                 type_hsr;
  logic                 type_vlan;
  logic                 tag_start;
  logic                 hold;
  logic                 shift;
  logic                 pass;
  logic     [      2:0] merged_bytes;

  assign idx = i_word.sof ? '0 : idx_r;
  assign state_now = i_word.sof ? ST_PASS : state_r;

  // first byte on the wire in the upper half, as the EtherType reads
  assign type_field = {i_word.data[7:0], i_word.data[15:8]};
  assign type_hsr = type_field == HSR_ETHERTYPE;
  assign type_vlan = type_field == HSR_VLAN_TPID;

  assign tag_start  = (state_now == ST_PASS) && type_hsr &&
                      ((idx == TYPE_WORD) || ((idx == VLAN_TYPE_WORD) && vlan_r));
  assign hold = state_now == ST_HOLD;
  assign shift = state_now == ST_SHIFT;
  assign pass = (state_now == ST_PASS) && !tag_start;

  // The end word of a shifted frame can hold up to six bytes. Bytes past the
  // fourth are FCS bytes, which the ring frees unread, so they are not
  // written and the end word still leaves one cycle after its input.
  assign merged_bytes = (i_word.nbytes > HALF_BYTES) ? WORD_BYTES : i_word.nbytes + HALF_BYTES;

  // ===========================================================================
  // Output word
  // ===========================================================================

  rx_word_t out_nxt;

  always_comb begin
    out_nxt = '0;
    if (i_word.valid) begin
      if (pass) begin
        out_nxt = i_word;
      end else if (shift) begin
        out_nxt.valid  = 1'b1;
        out_nxt.eof    = i_word.eof;
        out_nxt.nbytes = i_word.eof ? merged_bytes : WORD_BYTES;
        out_nxt.data   = {i_word.data[15:0], pend_r};
      end else if (i_word.eof) begin
        // a frame that ends inside its tag keeps its bytes after the tag
        out_nxt.valid  = 1'b1;
        out_nxt.eof    = 1'b1;
        out_nxt.nbytes = (hold && (i_word.nbytes > HALF_BYTES)) ? i_word.nbytes - HALF_BYTES : '0;
        out_nxt.data   = hold ? {16'b0, i_word.data[31:16]} : '0;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_PASS;
      idx_r    <= IDX_PAST;
      vlan_r   <= 1'b0;
      out_r    <= '0;
      tagged_r <= 1'b0;
    end else begin
      out_r <= out_nxt;

      if (i_word.valid) begin
        if (i_word.eof) begin
          state_r  <= ST_PASS;
          idx_r    <= IDX_PAST;
          tagged_r <= !pass;
        end else begin
          if (tag_start) state_r <= ST_HOLD;
          else if (hold) state_r <= ST_SHIFT;
          else state_r <= state_now;

          if (idx != IDX_PAST) idx_r <= idx + 1'b1;
          else idx_r <= IDX_PAST;
        end

        if (i_word.sof) vlan_r <= 1'b0;
        if ((idx == TYPE_WORD) && (state_now == ST_PASS)) vlan_r <= type_vlan;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_word.valid && (hold || shift)) pend_r <= i_word.data[31:16];
  end

  assign o_word   = out_r;
  assign o_tagged = tagged_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // the end word leaves exactly one cycle after the input end word
  a_end_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_word.valid && i_word.eof && i_rst_n) |=> (o_word.valid && o_word.eof));

  a_end_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_word.valid && o_word.eof) |-> $past(
      i_word.valid && i_word.eof
  ));

  // every output word follows an input word of the previous cycle
  a_word_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word.valid |-> $past(i_word.valid));

  // a start word passes unchanged, so the ring sees every frame start
  a_start_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_word.valid && i_word.sof && i_rst_n) |=> (o_word.valid && o_word.sof));

  // only an end word is short
  a_full_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_word.valid && !o_word.eof) |-> (o_word.nbytes == WORD_BYTES));

  // the tag is removed only after the source MAC
  a_tag_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_word.valid && tag_start) |-> (idx >= TYPE_WORD));
`endif

endmodule
