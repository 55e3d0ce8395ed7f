// =============================================================================
// tbr_hsr_tx_shaper.sv : tag insertion, pad and 64-bit packing of a frame
// =============================================================================

module tbr_hsr_tx_shaper
  import tbr_pkg::*;
  import tbr_hsr_pkg::*;
  import tbr_hsr_tx_pkg::*;
#(
    parameter logic LAN_ID = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // frame start, in the cycle of the choice
    input  logic                 i_start,
    input  src_e                 i_src,
    input  logic [    LEN_W-1:0] i_length,
    input  logic [HSR_SEQ_W-1:0] i_seq,
    input  logic [ NET_ID_W-1:0] i_net_id,
    input  logic                 i_abandon,
    output logic                 o_idle,

    // head word of the chosen source
    input  logic      i_head_valid,
    input  hsr_word_t i_head_word,
    output logic      o_head_pop,

    // transmit FIFO, write side
    output logic         o_fifo_valid,
    output hsr_tx_word_t o_fifo_data,
    input  logic         i_fifo_ready
);

  // ===========================================================================
  // Declarations
  // ===========================================================================

  localparam int unsigned ACC_W = 56;  // seven bytes waiting for a full word
  localparam int unsigned MERGE_W = ACC_W + 32;
  localparam int unsigned SUM_W = 4;

  typedef enum logic [1:0] {
    S_IDLE,
    S_DATA,
    S_TAIL,
    S_NONE
  } state_e;

  typedef enum logic [1:0] {
    TAG_WAIT,
    TAG_SEQ,
    TAG_DONE
  } tag_e;

  // frame
  state_e                        state_r;
  logic                          local_r;
  tag_e                          tag_r;
  logic                          vlan_r;
  logic                          eof_r;
  logic         [  WORD_K_W-1:0] word_k_r;
  logic         [     LEN_W-1:0] sent_r;
  logic         [     LEN_W-1:0] length_r;
  logic         [ HSR_SEQ_W-1:0] seq_r;
  logic         [HSR_PATH_W-1:0] path_r;
  logic         [HSR_LSDU_W-1:0] lsdu_plain_r;
  logic         [HSR_LSDU_W-1:0] lsdu_vlan_r;
  logic                          tail_stomp_r;

  // chunk
  logic                          vlan_word;
  logic                          tag_first_due;
  logic         [HSR_LSDU_W-1:0] lsdu;
  logic         [     LEN_W-1:0] pad_left;
  logic         [          31:0] byte_mask;
  logic                          chunk_valid;
  chunk_t                        chunk;
  logic                          chunk_head;
  logic                          take;

  // packer
  logic         [     ACC_W-1:0] acc_r;
  logic         [           2:0] cnt_r;
  logic         [   MERGE_W-1:0] merged;
  logic         [     SUM_W-1:0] sum;
  logic                          advance;
  logic                          out_valid_r;
  hsr_tx_word_t                  out_r;

  // ===========================================================================
  // Frame start
  // ===========================================================================

  assign o_idle = (state_r == S_IDLE);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      local_r  <= (i_src == SRC_EXP) || (i_src == SRC_NRM);
      length_r <= i_length;
      seq_r    <= i_seq;
      path_r   <= {i_net_id, LAN_ID};
    end
  end

  // the tag is due three words after the start at the earliest
  always_ff @(posedge i_clk) begin
    lsdu_plain_r <= lsdu_of(length_r, 1'b0);
    lsdu_vlan_r  <= lsdu_of(length_r, 1'b1);
  end

  // ===========================================================================
  // Chunk selection
  // ===========================================================================

  // bytes 12 and 13 of the host frame are 0x81 0x00 and byte 15 follows
  assign vlan_word = (i_head_word.data[15:0] == {HSR_VLAN_TPID[7:0], HSR_VLAN_TPID[15:8]}) &&
                     (!i_head_word.eof || (i_head_word.nbytes == 3'd4));

  assign tag_first_due = local_r && (tag_r == TAG_WAIT) &&
                       (((word_k_r == WORD_K_W'(TAG_WORD)) && i_head_valid && !vlan_word) ||
                        ((word_k_r == WORD_K_W'(TAG_WORD_VLAN)) && vlan_r));

  assign lsdu = vlan_r ? lsdu_vlan_r : lsdu_plain_r;
  assign pad_left = LEN_W'(HSR_PAD_END) - sent_r;

  always_comb begin
    case (i_head_word.nbytes)
      3'd1:    byte_mask = 32'h0000_00FF;
      3'd2:    byte_mask = 32'h0000_FFFF;
      3'd3:    byte_mask = 32'h00FF_FFFF;
      default: byte_mask = 32'hFFFF_FFFF;
    endcase
    if (!i_head_word.eof) byte_mask = 32'hFFFF_FFFF;
  end

  always_comb begin
    chunk_valid = 1'b0;
    chunk_head  = 1'b0;
    chunk       = '0;
    if (state_r == S_DATA && !i_abandon) begin
      if (tag_first_due) begin
        // EtherType and path with LSDU size
        chunk_valid  = 1'b1;
        chunk.nbytes = 3'd4;
        chunk.data   = {lsdu[7:0], path_r, lsdu[11:8], HSR_ETHERTYPE[7:0], HSR_ETHERTYPE[15:8]};
      end else if (local_r && tag_r == TAG_SEQ) begin
        // sequence number
        chunk_valid  = 1'b1;
        chunk.nbytes = 3'd2;
        chunk.data   = {16'h0000, seq_r[7:0], seq_r[15:8]};
      end else if (!eof_r && i_head_valid) begin
        chunk_valid = 1'b1;
        chunk_head  = 1'b1;
        chunk.stomp = i_head_word.eof && i_head_word.stomp;
        if (i_head_word.eof && i_head_word.nbytes == 3'd0) begin
          // a stomped end without bytes still sends one byte under TX_ER
          chunk.nbytes = 3'd1;
        end else begin
          chunk.nbytes = i_head_word.eof ? i_head_word.nbytes : 3'd4;
          chunk.data   = i_head_word.data & byte_mask;
        end
        chunk.last = i_head_word.eof &&
                     (!local_r || (sent_r + LEN_W'(chunk.nbytes) >= LEN_W'(HSR_PAD_END)));
      end else if (local_r && eof_r) begin
        // zero pad up to 60 bytes
        chunk_valid  = 1'b1;
        chunk.nbytes = (pad_left > LEN_W'(4)) ? 3'd4 : 3'(pad_left);
        chunk.last   = (pad_left <= LEN_W'(4));
      end
    end
  end

  assign advance    = !out_valid_r || i_fifo_ready;
  assign take       = chunk_valid && advance;
  assign o_head_pop = take && chunk_head;

  // ===========================================================================
  // Frame state
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= S_IDLE;
      tag_r        <= TAG_WAIT;
      vlan_r       <= 1'b0;
      eof_r        <= 1'b0;
      word_k_r     <= '0;
      sent_r       <= '0;
      tail_stomp_r <= 1'b0;
    end else if (i_flush) begin
      state_r <= S_IDLE;
    end else begin
      case (state_r)
        S_IDLE: begin
          if (i_start) begin
            state_r  <= (i_src == SRC_NONE) ? S_NONE : S_DATA;
            tag_r    <= TAG_WAIT;
            vlan_r   <= 1'b0;
            eof_r    <= 1'b0;
            word_k_r <= '0;
            sent_r   <= '0;
          end
        end

        S_DATA: begin
          if (i_abandon) begin
            state_r <= S_NONE;
          end else if (take) begin
            sent_r <= sent_r + LEN_W'(chunk.nbytes);
            if (tag_first_due) tag_r <= TAG_SEQ;
            else if (tag_r == TAG_SEQ && local_r) tag_r <= TAG_DONE;
            if (chunk_head) begin
              if (word_k_r != WORD_K_W'(TAG_WORD_VLAN)) word_k_r <= word_k_r + 1'b1;
              if (word_k_r == WORD_K_W'(TAG_WORD) && tag_r == TAG_WAIT && vlan_word) begin
                vlan_r <= 1'b1;
              end
              if (i_head_word.eof) eof_r <= 1'b1;
            end
            if (chunk.last) begin
              tail_stomp_r <= chunk.stomp;
              state_r      <= (sum > SUM_W'(8)) ? S_TAIL : S_IDLE;
            end
          end
        end

        default: begin
          if (advance) state_r <= S_IDLE;
        end
      endcase
    end
  end

  // ===========================================================================
  // Packer
  // ===========================================================================

  assign merged = ({{ACC_W{1'b0}}, chunk.data} << {cnt_r, 3'b000}) | {32'h0, acc_r};
  assign sum    = SUM_W'(cnt_r) + SUM_W'(chunk.nbytes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      cnt_r <= '0;
    end else if (i_flush || i_start) begin
      acc_r <= '0;
      cnt_r <= '0;
    end else if (take) begin
      if (sum >= SUM_W'(8)) begin
        acc_r <= ACC_W'(merged[MERGE_W-1:64]);
        cnt_r <= 3'(sum - SUM_W'(8));
      end else if (chunk.last) begin
        acc_r <= '0;
        cnt_r <= '0;
      end else begin
        acc_r <= merged[ACC_W-1:0];
        cnt_r <= 3'(sum);
      end
    end else if (state_r == S_TAIL && advance) begin
      acc_r <= '0;
      cnt_r <= '0;
    end
  end

  // ===========================================================================
  // Output word
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (i_flush) begin
      out_valid_r <= 1'b0;
    end else if (take && (sum >= SUM_W'(8) || chunk.last)) begin
      out_valid_r <= 1'b1;
    end else if ((state_r == S_TAIL || state_r == S_NONE) && advance) begin
      out_valid_r <= 1'b1;
    end else if (i_fifo_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      out_r.raw      <= !local_r;
      out_r.stomp    <= chunk.last && chunk.stomp && (sum <= SUM_W'(8));
      out_r.none     <= 1'b0;
      out_r.last     <= chunk.last && (sum <= SUM_W'(8));
      out_r.bytes_m1 <= (sum >= SUM_W'(8)) ? 3'd7 : 3'(sum - SUM_W'(1));
      out_r.data     <= merged[63:0];
    end else if (state_r == S_TAIL && advance) begin
      out_r.raw      <= !local_r;
      out_r.stomp    <= tail_stomp_r;
      out_r.none     <= 1'b0;
      out_r.last     <= 1'b1;
      out_r.bytes_m1 <= cnt_r - 1'b1;
      out_r.data     <= {8'h00, acc_r};
    end else if (state_r == S_NONE && advance) begin
      out_r <= '{raw: 1'b0, stomp: 1'b0, none: 1'b1, last: 1'b1, bytes_m1: 3'd0, data: '0};
    end
  end

  assign o_fifo_valid = out_valid_r;
  assign o_fifo_data  = out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // a local frame is at least 14 bytes and its stream ends where its length says
  a_local_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DATA && local_r && word_k_r == '0) |-> (length_r >= LEN_W'(HSR_HOST_MIN)));

  a_local_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && chunk_head && local_r && i_head_word.eof) |->
      (sent_r + LEN_W'(chunk.nbytes) ==
       length_r + ((tag_r == TAG_DONE) ? LEN_W'(HSR_TAG_BYTES) : LEN_W'(0))));

  // the first word of a frame is its sof word, later words are not
  a_sof_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_head_pop |-> (i_head_word.sof == (sent_r == '0)));

  // a forwarded frame is abandoned only before its first word
  a_abandon_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_DATA && i_abandon) |-> (sent_r == '0 && cnt_r == '0));

  // the sequence bytes never end a frame
  a_tag_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && !chunk_head && tag_r == TAG_SEQ) |-> !chunk.last);
`endif

endmodule
