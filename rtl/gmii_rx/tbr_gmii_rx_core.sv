// =============================================================================
// tbr_gmii_rx_core.sv : receive stream, header extract and frame end
// =============================================================================

module tbr_gmii_rx_core
  import tbr_pkg::*;
  import tbr_gmii_rx_pkg::*;
#(
    parameter  logic        [3:0] LAN_ID        = LAN_ID_A,
    parameter  int unsigned       SOF_SPACING   = CLS_LAT_MAX,
    localparam int unsigned       SOF_SPACING_W = $clog2(SOF_SPACING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // FIFO read side
    input  logic       i_rd_valid,
    input  fifo_word_t i_rd_data,
    output logic       o_rd_ready,
    input  logic       i_rd_flush,

    // stamps
    input  logic    i_stamp_busy,
    output logic    o_stamp_tag,
    input  tstamp_t i_stamp,

    output rx_word_t o_word,
    output rx_hdr_t  o_hdr,
    output rx_end_t  o_end
);

  // ===========================================================================
  // Read stage
  // ===========================================================================

  logic                           word_valid_r;
  fifo_word_t                     word_r;
  logic                           word_tpid_r;
  logic                           start_r;
  logic       [    HDR_WORDS-1:0] slot_r;
  logic       [    HDR_WORDS-1:0] slot_nxt;
  logic       [   WORD_IDX_W-1:0] idx_after;
  logic                           close_pend_r;
  logic       [END_SPACING_W-1:0] gap_r;
  logic       [SOF_SPACING_W-1:0] sof_gap_r;
  logic                           head_eof;
  logic                           head_sof;
  logic                           end_clear;
  logic                           sof_clear;
  logic                           pop;

  // An end word waits for its stamp and for the end-record spacing. The
  // spacing is checked one cycle ahead because the word is processed in the
  // cycle after the pop. The stamp wait only acts after the core clock has
  // stopped, because the toggle otherwise leads the end word by two rx cycles.
  // A start word waits until the previous header is SOF_SPACING cycles old.
  // Any word in the read stage may fire a header, so a start word never
  // follows one directly.
  assign head_eof = i_rd_valid && i_rd_data.eof;
  assign head_sof = i_rd_valid && i_rd_data.sof;
  assign end_clear = (gap_r <= END_SPACING_W'(1)) && !(word_valid_r && word_r.eof);
  assign sof_clear = (sof_gap_r == '0) && !word_valid_r;
  assign o_rd_ready = !close_pend_r && (!head_eof || (end_clear && !i_stamp_busy))
                      && (!head_sof || sof_clear);
  assign pop = i_rd_valid && o_rd_ready;

  // The header word that a popped word fills is decoded as it is read, so
  // the header mux and the header fire start from registers.
  always_comb begin
    for (int i = 0; i < HDR_WORDS; i++) begin
      slot_nxt[i] = pop && (i_rd_data.sof ? (i == 0) : (idx_after == WORD_IDX_W'(i)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      start_r      <= 1'b0;
      slot_r       <= '0;
    end else begin
      word_valid_r <= pop;
      start_r      <= pop && i_rd_data.sof;
      slot_r       <= slot_nxt;
    end
  end

  // the VLAN type test of bytes 12 and 13 is made as the word is read
  always_ff @(posedge i_clk) begin
    if (pop) begin
      word_r      <= i_rd_data;
      word_tpid_r <= {i_rd_data.data[7:0], i_rd_data.data[15:8]} == TPID_VLAN;
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================

  logic                  open_r;
  logic                  hdr_done_r;
  logic [WORD_IDX_W-1:0] idx_r;
  logic [     LEN_W-1:0] len_r;
  logic [          31:0] hdr_word_r  [  HDR_WORDS];
  logic [          31:0] hist_r      [ HIST_WORDS];
  logic                  tag_r;
  logic                  vlan_r;

  logic                  close_now;
  logic                  abort_fire;
  logic                  word_fire;
  logic                  hdr_fire;
  logic                  end_fire;
  logic                  start;
  logic [WORD_IDX_W-1:0] idx;
  logic [     LEN_W-1:0] len_nxt;
  logic [           2:0] tail_bytes;
  logic [          31:0] hdr_word_nxt[  HDR_WORDS];
  logic [          31:0] hist_cur    [ HIST_WORDS];
  logic [          31:0] tail_word;
  logic [           7:0] hbyte       [HDR_WORDS*4];
  logic                  vlan_tagged;

  // an open frame is closed once the flush has emptied the read stage
  assign close_now  = i_rd_flush && open_r && !word_valid_r;
  assign abort_fire = close_pend_r && (gap_r == '0);
  assign word_fire  = word_valid_r;
  assign start      = start_r;
  assign idx        = start ? '0 : idx_r;
  assign idx_after  = !word_fire ? idx_r : (idx == 3'd7) ? idx : idx + 3'd1;
  assign len_nxt    = (start ? '0 : len_r) + LEN_W'(word_r.nbytes);

  always_comb begin
    for (int i = 0; i < HDR_WORDS; i++) begin
      if (slot_r[i]) hdr_word_nxt[i] = word_r.data;
      else if (start) hdr_word_nxt[i] = '0;
      else hdr_word_nxt[i] = hdr_word_r[i];
    end
    for (int i = 0; i < HIST_WORDS; i++) begin
      hist_cur[i] = start ? '0 : hist_r[i];
    end
    for (int i = 0; i < HDR_WORDS * 4; i++) begin
      hbyte[i] = hdr_word_nxt[i/4][(i%4)*8+:8];
    end
  end

  // Bytes 12 and 13 are tested from the word register or from vlan_r, which
  // holds the test of the stored header word, never from the header mux.
  always_comb begin
    if (start) vlan_tagged = 1'b0;
    else if (slot_r[3]) vlan_tagged = word_tpid_r;
    else vlan_tagged = vlan_r;
  end

  assign hdr_fire = (word_fire && !(hdr_done_r && !start) && word_r.eof)
                  || (!hdr_done_r && ((slot_r[4] && !vlan_tagged) || slot_r[5] || abort_fire));
  assign end_fire = (word_fire && word_r.eof) || abort_fire;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      hdr_done_r   <= 1'b0;
      vlan_r       <= 1'b0;
      close_pend_r <= 1'b0;
      gap_r        <= '0;
      sof_gap_r    <= '0;
    end else begin
      if (word_fire) begin
        open_r     <= !word_r.eof;
        hdr_done_r <= !word_r.eof && (hdr_fire || (hdr_done_r && !start));
        vlan_r     <= vlan_tagged;
      end else if (close_now) begin
        open_r <= 1'b0;
      end

      if (close_now) close_pend_r <= 1'b1;
      else if (abort_fire) close_pend_r <= 1'b0;

      if (end_fire) gap_r <= END_SPACING_W'(END_SPACING - 1);
      else if (gap_r != '0) gap_r <= gap_r - 1'b1;

      if (hdr_fire) sof_gap_r <= SOF_SPACING_W'(SOF_SPACING - 1);
      else if (sof_gap_r != '0) sof_gap_r <= sof_gap_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_fire) begin
      idx_r      <= idx_after;
      len_r      <= len_nxt;
      hdr_word_r <= hdr_word_nxt;
      hist_r     <= '{word_r.data, hist_cur[0], hist_cur[1]};
      tag_r      <= word_r.tag;
    end
  end

  // ===========================================================================
  // Header extract
  // ===========================================================================

  rx_hdr_t hdr_nxt;

  always_comb begin
    hdr_nxt         = '0;
    hdr_nxt.valid   = hdr_fire;
    hdr_nxt.key.dst = {hbyte[0], hbyte[1], hbyte[2], hbyte[3], hbyte[4], hbyte[5]};
    hdr_nxt.src     = {hbyte[6], hbyte[7], hbyte[8], hbyte[9], hbyte[10], hbyte[11]};
    if (vlan_tagged) begin
      hdr_nxt.key.vlan      = 1'b1;
      hdr_nxt.key.pcp       = hbyte[14][7:5];
      hdr_nxt.key.vid       = {hbyte[14][3:0], hbyte[15]};
      hdr_nxt.key.ethertype = {hbyte[16], hbyte[17]};
      hdr_nxt.key.payload   = {hbyte[18], hbyte[19], hbyte[20], hbyte[21]};
    end else begin
      hdr_nxt.key.ethertype = {hbyte[12], hbyte[13]};
      hdr_nxt.key.payload   = {hbyte[14], hbyte[15], hbyte[16], hbyte[17]};
    end
  end

  // ===========================================================================
  // Frame-end record
  // ===========================================================================

  rx_end_t         end_nxt;
  logic    [127:0] tail;

  // the last bytes carried, oldest first from bit 0; an abort end adds none
  assign tail_word   = word_fire ? word_r.data : '0;
  assign tail_bytes  = word_fire ? word_r.nbytes : 3'd0;
  assign tail        = {tail_word, hist_cur[0], hist_cur[1], hist_cur[2]};
  assign o_stamp_tag = word_fire ? word_r.tag : tag_r;

  always_comb begin
    end_nxt        = '0;
    end_nxt.valid  = end_fire;
    end_nxt.length = word_fire ? len_nxt : len_r;
    end_nxt.src    = hdr_nxt.src;
    end_nxt.ts     = i_stamp;
    if (abort_fire) begin
      end_nxt.status.abort = 1'b1;
    end else begin
      end_nxt.status.overflow = word_r.status.overflow;
      end_nxt.status.oversize = word_r.status.oversize;
      end_nxt.status.runt     = word_r.status.runt;
      end_nxt.status.rx_er    = word_r.status.rx_er;
      end_nxt.status.crc_err  = word_r.status.crc_err;
    end
    for (int k = 0; k < 6; k++) begin
      case (tail_bytes)
        3'd1:    end_nxt.trailer[47-8*k-:8] = tail[(3+k)*8+:8];
        3'd2:    end_nxt.trailer[47-8*k-:8] = tail[(4+k)*8+:8];
        3'd3:    end_nxt.trailer[47-8*k-:8] = tail[(5+k)*8+:8];
        3'd4:    end_nxt.trailer[47-8*k-:8] = tail[(6+k)*8+:8];
        default: end_nxt.trailer[47-8*k-:8] = tail[(2+k)*8+:8];
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  rx_word_t word_nxt;

  always_comb begin
    word_nxt        = '0;
    word_nxt.valid  = word_fire || abort_fire;
    word_nxt.sof    = word_fire && word_r.sof;
    word_nxt.eof    = end_fire;
    word_nxt.nbytes = tail_bytes;
    word_nxt.data   = tail_word;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_word.valid <= 1'b0;
      o_hdr.valid  <= 1'b0;
      o_end.valid  <= 1'b0;
    end else begin
      o_word.valid <= word_nxt.valid;
      o_hdr.valid  <= hdr_nxt.valid;
      o_end.valid  <= end_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    {o_word.sof, o_word.eof, o_word.nbytes, o_word.data} <= {
      word_nxt.sof, word_nxt.eof, word_nxt.nbytes, word_nxt.data
    };
    if (hdr_nxt.valid) begin
      o_hdr.src <= hdr_nxt.src;
      o_hdr.key <= hdr_nxt.key;
    end
    if (end_nxt.valid) begin
      o_end.length  <= end_nxt.length;
      o_end.status  <= end_nxt.status;
      o_end.trailer <= end_nxt.trailer;
      o_end.src     <= end_nxt.src;
      o_end.ts      <= end_nxt.ts;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic out_open_r;
  logic out_hdr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_open_r <= 1'b0;
      out_hdr_r  <= 1'b0;
    end else if (o_word.valid) begin
      out_open_r <= !o_word.eof;
      out_hdr_r  <= !o_word.eof && (o_hdr.valid || (out_hdr_r && !o_word.sof));
    end
  end

  initial begin
    assert (LAN_ID == LAN_ID_A || LAN_ID == LAN_ID_B)
    else $error("tbr_gmii_rx: LAN_ID %h is neither LAN A nor LAN B", LAN_ID);
    assert (SOF_SPACING >= 1)
    else $error("tbr_gmii_rx: SOF_SPACING %0d below 1", SOF_SPACING);
  end

  // no sof inside a frame, no word outside one
  a_sof_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word.valid |-> (o_word.sof == !out_open_r))
  else $error("LAN %h: stream framing broken", LAN_ID);

  // every end word comes with its frame-end record and nothing else does
  a_end_with_eof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end.valid == (o_word.valid && o_word.eof))
  else $error("LAN %h: end record not on the eof word", LAN_ID);

  // one header per frame, at the latest with its end word
  a_hdr_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hdr.valid |-> (o_word.valid && !(out_hdr_r && !o_word.sof)))
  else $error("LAN %h: second header in a frame", LAN_ID);

  a_hdr_by_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_word.valid && o_word.eof) |-> (o_hdr.valid || (out_hdr_r && !o_word.sof)))
  else $error("LAN %h: frame ended without a header", LAN_ID);

  // byte counts: full words inside, 1 to 4 on the end, 0 only on an abort
  a_nbytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word.valid |-> (!o_word.eof ? (o_word.nbytes == 3'd4) :
                      o_end.status.abort ? (o_word.nbytes == 3'd0) :
                      (o_word.nbytes inside {[3'd1 : 3'd4]})))
  else $error("LAN %h: bad byte count", LAN_ID);

  // at most one frame-end record outstanding downstream
  a_end_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end.valid |=> !o_end.valid [* END_SPACING - 1])
  else $error("LAN %h: frame-end records too close", LAN_ID);

  // a start word keeps the spacing after the previous header
  logic [SOF_SPACING_W:0] since_hdr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) since_hdr_r <= '1;
    else if (o_hdr.valid) since_hdr_r <= '0;
    else if (since_hdr_r != '1) since_hdr_r <= since_hdr_r + 1'b1;
  end

  a_sof_after_hdr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_word.valid && o_word.sof) |-> (since_hdr_r >= (SOF_SPACING_W + 1)'(SOF_SPACING)))
  else $error("LAN %h: start word too close to the previous header", LAN_ID);

  // a header comes with or after its start word, so headers keep the spacing too
  a_hdr_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hdr.valid |=> !o_hdr.valid [* SOF_SPACING])
  else $error("LAN %h: headers too close", LAN_ID);

  // the decoded start and header slot follow the read stage
  logic [HDR_WORDS-1:0] slot_expect;

  always_comb begin
    for (int i = 0; i < HDR_WORDS; i++) slot_expect[i] = word_valid_r && (idx == WORD_IDX_W'(i));
  end

  a_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_r == (word_valid_r && word_r.sof));

  a_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_r == slot_expect);

  // the held VLAN test follows the stored header word of an open frame
  a_vlan_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_r |-> (vlan_r == ({hdr_word_r[3][7:0], hdr_word_r[3][15:8]} == TPID_VLAN)));

  // a frame never exceeds the cut length
  a_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end.valid |-> (o_end.length <= LEN_W'(FRAME_MAX)));
`endif

endmodule
